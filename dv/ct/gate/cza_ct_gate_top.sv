module cza_ct_gate_top
  import cza_ct_pkg::*;
#(
  parameter int unsigned BANKS = 8,
  parameter int unsigned ROWS = 256,
  parameter int unsigned EVENT_FIFO = 64,
  parameter int unsigned INFLIGHT = 64
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                req_valid_i,
  output logic                                req_ready_o,
  input  logic [$bits(cza_ct_req_t)-1:0]      req_i,
  output logic                                result_valid_o,
  input  logic                                result_ready_i,
  output logic [$bits(cza_ct_result_t)-1:0]   result_o,
  output logic                                event_valid_o,
  input  logic                                event_ready_i,
  output logic [$bits(cza_ct_event_t)-1:0]    event_o,
  input  logic [$bits(cza_ct_axil_req_t)-1:0] axil_req_i,
  output logic [$bits(cza_ct_axil_rsp_t)-1:0] axil_rsp_o
);

  // the fields that the testbench can set, the others at their shipped values
  function automatic cza_ct_cfg_t gate_cfg();
    cza_ct_cfg_t cfg;
    cfg = CT_CFG_SHIPPED;
    cfg.banks = BANKS;
    cfg.rows = ROWS;
    cfg.event_fifo_entries = EVENT_FIFO;
    cfg.inflight = INFLIGHT;
    return cfg;
  endfunction

  cza_ct_top #(
    .CFG(gate_cfg())
  ) u_ct (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_i(req_i),
    .result_valid_o(result_valid_o),
    .result_ready_i(result_ready_i),
    .result_o(result_o),
    .event_valid_o(event_valid_o),
    .event_ready_i(event_ready_i),
    .event_o(event_o),
    .axil_req_i(axil_req_i),
    .axil_rsp_o(axil_rsp_o)
  );

endmodule
