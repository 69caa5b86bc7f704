module cza_generation
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  localparam int unsigned FLIGHT_W = $clog2(CFG.reorder_entries + 1) + 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                key_accept_i,
  input  logic                key_accept_generation_i,
  input  logic                key_emit_i,
  input  logic                key_emit_generation_i,
  input  logic                flip_i,
  output logic                generation_o,
  output logic [31:0]         accepted_next_o,
  output logic [31:0]         emitted_o,
  output logic                old_drained_o
);

  logic [1:0][FLIGHT_W-1:0] in_flight;
  logic [31:0] accepted;
  logic [31:0] emitted;

  // keys accepted in the flip cycle carry the old generation and are counted before the flip
  assign accepted_next_o = accepted + 32'(key_accept_i);
  assign emitted_o = emitted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_o <= 1'b0;
      accepted <= '0;
      emitted <= '0;
      in_flight <= '0;
      old_drained_o <= 1'b1;
    end else begin
      if (flip_i) begin
        generation_o <= !generation_o;
      end
      accepted <= accepted_next_o;
      emitted <= emitted + 32'(key_emit_i);
      for (int g = 0; g < 2; g++) begin
        in_flight[g] <= in_flight[g]
                        + FLIGHT_W'(key_accept_i && (key_accept_generation_i == 1'(g)))
                        - FLIGHT_W'(key_emit_i && (key_emit_generation_i == 1'(g)));
      end
      old_drained_o <= (in_flight[!generation_o] == '0) && !flip_i;
    end
  end

`ifndef SYNTHESIS
  for (genvar g = 0; g < 2; g++) begin : g_count
    no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_emit_i && (key_emit_generation_i == 1'(g))
        |-> (in_flight[g] != '0) || (key_accept_i && (key_accept_generation_i == 1'(g))));
    // a result leaves its reorder entry before it is emitted, so the output buffer and the
    // tournament add up to sixteen keys to the reorder entries
    no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(in_flight[g]) <= CFG.reorder_entries + 16);
  end
  stamp_is_active_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_accept_i |-> (key_accept_generation_i == generation_o));
  emitted_behind_accepted_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $signed(accepted - emitted) >= 0);
`endif

endmodule
