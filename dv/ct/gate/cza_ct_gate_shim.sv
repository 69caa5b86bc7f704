module cza_ct_top
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter type req_t = cza_ct_pkg::cza_ct_req_t,
  parameter type result_t = cza_ct_pkg::cza_ct_result_t,
  parameter type event_t = cza_ct_pkg::cza_ct_event_t,
  parameter type axil_req_t = cza_ct_pkg::cza_ct_axil_req_t,
  parameter type axil_rsp_t = cza_ct_pkg::cza_ct_axil_rsp_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      req_valid_i,
  output logic      req_ready_o,
  input  req_t      req_i,
  output logic      result_valid_o,
  input  logic      result_ready_i,
  output result_t   result_o,
  output logic      event_valid_o,
  input  logic      event_ready_i,
  output event_t    event_o,
  input  axil_req_t axil_req_i,
  output axil_rsp_t axil_rsp_o
);

  cza_ct_gate_top u_gate (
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

  function automatic cza_ct_cfg_t netlist_cfg();
    cza_ct_cfg_t cfg;
    cfg = CT_CFG_SHIPPED;
    cfg.banks = `CZA_CT_GATE_BANKS;
    cfg.rows = `CZA_CT_GATE_ROWS;
    cfg.event_fifo_entries = `CZA_CT_GATE_EVENT_FIFO;
    cfg.inflight = `CZA_CT_GATE_INFLIGHT;
    return cfg;
  endfunction

  localparam cza_ct_cfg_t NETLIST_CFG = netlist_cfg();

  // the build stops on the first field that differs from the netlist
  if (CFG.banks != NETLIST_CFG.banks) begin : g_banks_mismatch
    $fatal(1, "testbench banks %0d, netlist %0d", CFG.banks, NETLIST_CFG.banks);
  end
  if (CFG.rows != NETLIST_CFG.rows) begin : g_rows_mismatch
    $fatal(1, "testbench rows %0d, netlist %0d", CFG.rows, NETLIST_CFG.rows);
  end
  if (CFG.queue_depth != NETLIST_CFG.queue_depth) begin : g_queue_depth_mismatch
    $fatal(1, "testbench queue_depth %0d, netlist %0d", CFG.queue_depth, NETLIST_CFG.queue_depth);
  end
  if (CFG.inflight != NETLIST_CFG.inflight) begin : g_inflight_mismatch
    $fatal(1, "testbench inflight %0d, netlist %0d", CFG.inflight, NETLIST_CFG.inflight);
  end
  if (CFG.result_fifo_depth != NETLIST_CFG.result_fifo_depth) begin : g_result_fifo_depth_mismatch
    $fatal(1, "testbench result_fifo_depth %0d, netlist %0d", CFG.result_fifo_depth,
           NETLIST_CFG.result_fifo_depth);
  end
  if (CFG.event_buffer_depth != NETLIST_CFG.event_buffer_depth) begin : g_event_buffer_depth_mismatch
    $fatal(1, "testbench event_buffer_depth %0d, netlist %0d", CFG.event_buffer_depth,
           NETLIST_CFG.event_buffer_depth);
  end
  if (CFG.event_fifo_entries != NETLIST_CFG.event_fifo_entries) begin : g_event_fifo_entries_mismatch
    $fatal(1, "testbench event_fifo_entries %0d, netlist %0d", CFG.event_fifo_entries,
           NETLIST_CFG.event_fifo_entries);
  end
  if (CFG.cmd_fifo_words != NETLIST_CFG.cmd_fifo_words) begin : g_cmd_fifo_words_mismatch
    $fatal(1, "testbench cmd_fifo_words %0d, netlist %0d", CFG.cmd_fifo_words, NETLIST_CFG.cmd_fifo_words);
  end
  if (CFG.rsp_fifo_words != NETLIST_CFG.rsp_fifo_words) begin : g_rsp_fifo_words_mismatch
    $fatal(1, "testbench rsp_fifo_words %0d, netlist %0d", CFG.rsp_fifo_words, NETLIST_CFG.rsp_fifo_words);
  end
  if (CFG != NETLIST_CFG) begin : g_build_mismatch
    $fatal(1, "testbench configuration differs from the netlist build");
  end

endmodule
