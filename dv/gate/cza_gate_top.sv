module cza_gate_top
  import cza_pkg::*;
#(
  parameter int TUPLES = 8,
  parameter int BANKS = 4,
  parameter int CAM_ENTRIES = 16
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              key_valid_i,
  output logic                              key_ready_o,
  input  logic [$bits(cza_key_t)-1:0]       key_i,
  output logic                              result_valid_o,
  input  logic                              result_ready_i,
  output logic [$bits(cza_result_t)-1:0]    result_o,
  input  logic [$bits(cza_axil_req_t)-1:0]  axil_req_i,
  output logic [$bits(cza_axil_rsp_t)-1:0]  axil_rsp_o
);

  function automatic cza_cfg_t gate_cfg();
    cza_cfg_t cfg;
    cfg = CZA_CFG_SHIPPED;
    cfg.tuples = TUPLES;
    cfg.banks = BANKS;
    cfg.cam_entries = CAM_ENTRIES;
    return cfg;
  endfunction

  cza_acl_top #(
    .CFG(gate_cfg())
  ) u_acl (
    .clk_i,
    .rst_ni,
    .key_valid_i,
    .key_ready_o,
    .key_i,
    .result_valid_o,
    .result_ready_i,
    .result_o,
    .axil_req_i,
    .axil_rsp_o
  );

endmodule
