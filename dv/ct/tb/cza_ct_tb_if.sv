interface cza_ct_tb_if (
  input logic clk
);

  import cza_ct_pkg::*;

  // reset is asserted from time zero, so the flops with random initial state reset at the
  // first clock edge
  logic rst_n = 1'b0;
  logic first_edge_done = 1'b0;

  always @(posedge clk) first_edge_done <= 1'b1;

  logic req_valid = 1'b0;
  logic req_ready;
  cza_ct_req_t req = '0;
  logic result_valid;
  logic result_ready = 1'b0;
  cza_ct_result_t result;
  logic event_valid;
  logic event_ready = 1'b0;
  cza_ct_event_t event_data;
  cza_ct_axil_req_t axil_req = '0;
  cza_ct_axil_rsp_t axil_rsp;

endinterface
