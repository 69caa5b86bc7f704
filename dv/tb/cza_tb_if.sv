interface cza_tb_if (
  input logic clk
);

  import cza_pkg::*;

  logic rst_n = 1'b1;

  // a falling edge before the first clock edge, so flops with random initial state reset at once
  initial #0.1 rst_n = 1'b0;
  logic key_valid = 1'b0;
  logic key_ready;
  cza_key_t key = '0;
  logic result_valid;
  logic result_ready = 1'b1;
  cza_result_t result;

  logic aw_valid = 1'b0;
  logic [AXIL_ADDR_W-1:0] aw_addr = '0;
  logic w_valid = 1'b0;
  logic [31:0] w_data = '0;
  logic ar_valid = 1'b0;
  logic [AXIL_ADDR_W-1:0] ar_addr = '0;
  cza_axil_req_t axil_req;
  cza_axil_rsp_t axil_rsp;

  always_comb begin
    axil_req = '0;
    axil_req.aw_valid = aw_valid;
    axil_req.aw_addr = aw_addr;
    axil_req.w_valid = w_valid;
    axil_req.w_data = w_data;
    axil_req.w_strb = 4'hf;
    axil_req.b_ready = 1'b1;
    axil_req.ar_valid = ar_valid;
    axil_req.ar_addr = ar_addr;
    axil_req.r_ready = 1'b1;
  end

endinterface
