module cza_ct_packet_queue
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter int unsigned DEPTH = CFG.queue_depth,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               push_i,
  input  cza_ct_packet_t     push_data_i,
  input  logic               pop_i,
  output cza_ct_packet_t     pop_data_o,
  output logic               empty_o,
  output logic               full_o,
  output logic [COUNT_W-1:0] count_o
);

  cza_fifo #(
    .data_t(cza_ct_packet_t),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(push_i),
    .push_data_i(push_data_i),
    .pop_i(pop_i),
    .pop_data_o(pop_data_o),
    .empty_o(empty_o),
    .full_o(full_o),
    .count_o(count_o)
  );

endmodule
