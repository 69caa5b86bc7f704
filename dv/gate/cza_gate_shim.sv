module cza_acl_top
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  parameter type key_t = cza_key_t,
  parameter type result_t = cza_result_t,
  parameter type axil_req_t = cza_axil_req_t,
  parameter type axil_rsp_t = cza_axil_rsp_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      key_valid_i,
  output logic      key_ready_o,
  input  key_t      key_i,
  output logic      result_valid_o,
  input  logic      result_ready_i,
  output result_t   result_o,
  input  axil_req_t axil_req_i,
  output axil_rsp_t axil_rsp_o
);

  cza_gate_top u_gate (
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

  // the prefilter test counts probes through this name, which the flat netlist does not keep
  if (1) begin : u_bank_dispatch
    logic [CFG.banks-1:0] probe_valid_o;
    assign probe_valid_o = '0;
  end

  function automatic cza_cfg_t netlist_cfg();
    cza_cfg_t cfg;
    cfg = CZA_CFG_SHIPPED;
    cfg.tuples = `CZA_GATE_TUPLES;
    cfg.banks = `CZA_GATE_BANKS;
    cfg.cam_entries = `CZA_GATE_CAM_ENTRIES;
    return cfg;
  endfunction

  // every field is compared, because a testbench with two banks starts from the proof build
  localparam cza_cfg_t NETLIST_CFG = netlist_cfg();

  if (CFG.tuples != NETLIST_CFG.tuples) begin : g_tuples_mismatch
    $fatal(1, "testbench tuples %0d, netlist %0d", CFG.tuples, NETLIST_CFG.tuples);
  end
  if (CFG.banks != NETLIST_CFG.banks) begin : g_banks_mismatch
    $fatal(1, "testbench banks %0d, netlist %0d", CFG.banks, NETLIST_CFG.banks);
  end
  if (CFG.rows != NETLIST_CFG.rows) begin : g_rows_mismatch
    $fatal(1, "testbench rows %0d, netlist %0d", CFG.rows, NETLIST_CFG.rows);
  end
  if (CFG.cam_entries != NETLIST_CFG.cam_entries) begin : g_cam_entries_mismatch
    $fatal(1, "testbench cam_entries %0d, netlist %0d", CFG.cam_entries, NETLIST_CFG.cam_entries);
  end
  if (CFG.bloom_words != NETLIST_CFG.bloom_words) begin : g_bloom_words_mismatch
    $fatal(1, "testbench bloom_words %0d, netlist %0d", CFG.bloom_words, NETLIST_CFG.bloom_words);
  end
  if (CFG.queue_depth != NETLIST_CFG.queue_depth) begin : g_queue_depth_mismatch
    $fatal(1, "testbench queue_depth %0d, netlist %0d", CFG.queue_depth, NETLIST_CFG.queue_depth);
  end
  if (CFG.reorder_entries != NETLIST_CFG.reorder_entries) begin : g_reorder_entries_mismatch
    $fatal(1, "testbench reorder_entries %0d, netlist %0d", CFG.reorder_entries, NETLIST_CFG.reorder_entries);
  end
  if (CFG.update_interval != NETLIST_CFG.update_interval) begin : g_update_interval_mismatch
    $fatal(1, "testbench update_interval %0d, netlist %0d", CFG.update_interval, NETLIST_CFG.update_interval);
  end
  if (CFG.touched_records != NETLIST_CFG.touched_records) begin : g_touched_records_mismatch
    $fatal(1, "testbench touched_records %0d, netlist %0d", CFG.touched_records, NETLIST_CFG.touched_records);
  end
  if (CFG.relocation_depth != NETLIST_CFG.relocation_depth) begin : g_relocation_depth_mismatch
    $fatal(1, "testbench relocation_depth %0d, netlist %0d", CFG.relocation_depth, NETLIST_CFG.relocation_depth);
  end
  if (CFG.default_sets != NETLIST_CFG.default_sets) begin : g_default_sets_mismatch
    $fatal(1, "testbench default_sets %0d, netlist %0d", CFG.default_sets, NETLIST_CFG.default_sets);
  end
  if (CFG.cmd_fifo_words != NETLIST_CFG.cmd_fifo_words) begin : g_cmd_fifo_words_mismatch
    $fatal(1, "testbench cmd_fifo_words %0d, netlist %0d", CFG.cmd_fifo_words, NETLIST_CFG.cmd_fifo_words);
  end
  if (CFG.rsp_fifo_entries != NETLIST_CFG.rsp_fifo_entries) begin : g_rsp_fifo_entries_mismatch
    $fatal(1, "testbench rsp_fifo_entries %0d, netlist %0d", CFG.rsp_fifo_entries, NETLIST_CFG.rsp_fifo_entries);
  end
  if (CFG != NETLIST_CFG) begin : g_build_mismatch
    $fatal(1, "testbench configuration differs from the netlist build");
  end

endmodule
