module cza_lint_top
  import cza_pkg::*;
#(
  parameter int unsigned TUPLES = 32,
  parameter int unsigned BANKS = 16,
  parameter int unsigned CAM_ENTRIES = 64
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          key_valid_i,
  output logic          key_ready_o,
  input  cza_key_t      key_i,
  output logic          result_valid_o,
  input  logic          result_ready_i,
  output cza_result_t   result_o,
  input  cza_axil_req_t axil_req_i,
  output cza_axil_rsp_t axil_rsp_o
);

  // two banks select the proof build
  function automatic cza_cfg_t build_cfg();
    cza_cfg_t cfg;
    cfg = (BANKS == 2) ? CZA_CFG_PROOF : CZA_CFG_SHIPPED;
    cfg.tuples = TUPLES;
    cfg.banks = BANKS;
    cfg.cam_entries = CAM_ENTRIES;
    return cfg;
  endfunction

  cza_acl_top #(
    .CFG(build_cfg())
  ) u_acl (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .key_valid_i(key_valid_i),
    .key_ready_o(key_ready_o),
    .key_i(key_i),
    .result_valid_o(result_valid_o),
    .result_ready_i(result_ready_i),
    .result_o(result_o),
    .axil_req_i(axil_req_i),
    .axil_rsp_o(axil_rsp_o)
  );

endmodule
