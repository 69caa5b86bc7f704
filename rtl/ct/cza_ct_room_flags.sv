module cza_ct_room_flags #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned ADDR_W = cza_ct_pkg::ct_clog2(CFG.rows)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic [cza_ct_pkg::WAYS-1:0]           write_i,
  input  logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0] address_i,
  input  logic [cza_ct_pkg::WAYS-1:0]           room_i,
  output logic [cza_ct_pkg::WAYS-1:0][CFG.rows-1:0] room_o
);

  import cza_ct_pkg::*;

  // a row has room when a slot is free, and reset leaves every row empty
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        room_o[way] <= '1;
      end else if (write_i[way]) begin
        room_o[way][address_i[way]] <= room_i[way];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar way = 0; way < WAYS; way++) begin : g_check
    address_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i[way] |-> (32'(address_i[way]) < CFG.rows));
  end
`endif

endmodule
