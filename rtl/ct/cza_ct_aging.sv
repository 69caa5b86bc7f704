module cza_ct_aging
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned ROWS = CFG.rows
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic [31:0]                 tick_period_i,
  input  logic                        period_write_i,
  input  logic                        init_busy_i,
  output logic [TICK_W-1:0]           tick_o,
  output logic                        tick_advance_o,
  output logic [BANKS-1:0]            scan_valid_o,
  output logic [BANKS-1:0][ROW_W-1:0] scan_row_o,
  input  logic [BANKS-1:0]            scan_ready_i,
  output logic                        pass_active_o
);

  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  logic load_q;
  logic [31:0] remaining_q;
  logic last_cycle_q;
  logic fire;
  logic advance_q;
  logic [TICK_W-1:0] tick_q;
  logic pass_start;
  logic [BANKS-1:0] active_q;
  logic [BANKS-1:0][ROW_W-1:0] row_q;

  // prescaler
  // the counter runs down to one, and the one is detected a cycle early from the two so that no
  // 32-bit compare sits behind the decrement; the load cycle is the first cycle of its period
  assign fire = last_cycle_q && !load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b1;
      remaining_q <= '0;
      last_cycle_q <= 1'b0;
    end else begin
      load_q <= period_write_i;
      if (load_q) begin
        remaining_q <= tick_period_i - 32'd1;
      end else if (fire) begin
        remaining_q <= tick_period_i;
      end else begin
        remaining_q <= remaining_q - 32'd1;
      end
      last_cycle_q <= load_q ? (tick_period_i == 32'd2) : (remaining_q == 32'd2);
    end
  end

  // tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q <= 1'b0;
      tick_q <= '0;
    end else begin
      advance_q <= fire;
      if (fire) begin
        tick_q <= tick_q + 1'b1;
      end
    end
  end

  assign tick_o = tick_q;
  assign tick_advance_o = advance_q;

  // scan row pointers
  assign pass_start = advance_q && !init_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      row_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (pass_start) begin
          active_q[b] <= 1'b1;
          row_q[b] <= '0;
        end else if (active_q[b] && scan_ready_i[b]) begin
          active_q[b] <= (row_q[b] != LAST_ROW);
          row_q[b] <= row_q[b] + 1'b1;
        end
      end
    end
  end

  assign scan_valid_o = active_q;
  assign scan_row_o = row_q;
  assign pass_active_o = |active_q;

`ifndef SYNTHESIS
  period_at_least_minimum_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tick_period_i >= ct_min_tick_period(ROWS));
  counter_never_zero_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_q |-> (remaining_q != '0));
  advance_is_pulse_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_q |=> !advance_q);
  no_pass_in_init_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_busy_i |-> !pass_active_o);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    pass_ends_before_tick_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_q |-> !active_q[b]);
    scan_row_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_o[b] |-> (32'(scan_row_o[b]) < ROWS));
    scan_held_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_o[b] && !scan_ready_i[b] && !pass_start
        |=> scan_valid_o[b] && $stable(scan_row_o[b]));
  end
`endif

endmodule
