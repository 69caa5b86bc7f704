module cza_update_engine
  import cza_pkg::*;
  import cza_update_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type axil_req_t = cza_axil_req_t,
  parameter type axil_rsp_t = cza_axil_rsp_t,
  parameter type bank_req_t = cza_bank_req_t,
  parameter type bank_rsp_t = cza_bank_rsp_t,
  localparam int unsigned TUPLES = CFG.tuples,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned CAM = CFG.cam_entries
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  axil_req_t                   axil_req_i,
  output axil_rsp_t                   axil_rsp_o,
  input  logic                        key_accept_i,
  input  logic                        key_accept_generation_i,
  input  logic                        key_emit_i,
  input  logic                        key_emit_generation_i,
  output logic                        generation_o,
  output logic                        init_busy_o,
  output cza_tuple_cfg_t [TUPLES-1:0] tuple_cfg_o,
  output logic                        bloom_write_valid_o,
  output logic                        bloom_write_all_o,
  output cza_bloom_write_t            bloom_write_o,
  output logic                        default_write_valid_o,
  output cza_default_write_t          default_write_o,
  output logic                        cam_write_valid_o,
  output cza_cam_write_t              cam_write_o,
  input  logic [CAM-1:0][1:0]         cam_entry_valid_i,
  output logic [CAM_W-1:0]            cam_read_index_o,
  input  cza_cam_entry_t              cam_read_entry_i,
  output logic [BANKS-1:0]            bank_req_valid_o,
  output bank_req_t [BANKS-1:0]       bank_req_o,
  input  logic [BANKS-1:0]            bank_req_ready_i,
  input  logic [BANKS-1:0]            bank_rsp_valid_i,
  input  bank_rsp_t [BANKS-1:0]       bank_rsp_i,
  input  cza_count_events_t           count_events_i
);

  logic cmd_valid;
  cza_cmd_t cmd;
  logic cmd_ready;
  logic rsp_valid;
  cza_rsp_t rsp;
  logic rsp_ready;
  cza_engine_status_t status;
  cza_engine_status_t processor_status;

  logic init_busy;
  logic [15:0] init_progress;
  logic init_bloom_valid;
  cza_bloom_write_t init_bloom_write;
  logic counter_clear_valid;
  logic [WORD_W-1:0] counter_clear_word;
  logic init_default_valid;
  cza_default_write_t init_default_write;

  logic processor_default_valid;
  cza_default_write_t processor_default_write;

  logic op_valid;
  logic op_ready;
  logic op_increment;
  logic [TUPLE_W-1:0] op_tuple;
  cza_bloom_index_t op_index;
  logic op_done;
  logic counter_bloom_valid;
  cza_bloom_write_t counter_bloom_write;

  cza_cmd_frontend #(
    .CFG(CFG),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t),
    .cmd_t(cza_cmd_t),
    .rsp_t(cza_rsp_t)
  ) u_frontend (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axil_req_i(axil_req_i),
    .axil_rsp_o(axil_rsp_o),
    .cmd_valid_o(cmd_valid),
    .cmd_o(cmd),
    .cmd_ready_i(cmd_ready),
    .rsp_valid_i(rsp_valid),
    .rsp_i(rsp),
    .rsp_ready_o(rsp_ready),
    .status_i(status),
    .count_events_i(count_events_i)
  );

  cza_init_walk #(
    .CFG(CFG),
    .bloom_write_t(cza_bloom_write_t),
    .default_write_t(cza_default_write_t)
  ) u_init_walk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .busy_o(init_busy),
    .progress_o(init_progress),
    .bloom_write_valid_o(init_bloom_valid),
    .bloom_write_o(init_bloom_write),
    .counter_clear_valid_o(counter_clear_valid),
    .counter_clear_word_o(counter_clear_word),
    .default_write_valid_o(init_default_valid),
    .default_write_o(init_default_write)
  );

  cza_cmd_processor #(
    .CFG(CFG),
    .cmd_t(cza_cmd_t),
    .rsp_t(cza_rsp_t),
    .bank_req_t(bank_req_t),
    .bank_rsp_t(bank_rsp_t),
    .cam_write_t(cza_cam_write_t),
    .default_write_t(cza_default_write_t)
  ) u_processor (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_busy_i(init_busy),
    .cmd_valid_i(cmd_valid),
    .cmd_i(cmd),
    .cmd_ready_o(cmd_ready),
    .rsp_valid_o(rsp_valid),
    .rsp_o(rsp),
    .rsp_ready_i(rsp_ready),
    .status_o(processor_status),
    .key_accept_i(key_accept_i),
    .key_accept_generation_i(key_accept_generation_i),
    .key_emit_i(key_emit_i),
    .key_emit_generation_i(key_emit_generation_i),
    .generation_o(generation_o),
    .tuple_cfg_o(tuple_cfg_o),
    .default_write_valid_o(processor_default_valid),
    .default_write_o(processor_default_write),
    .cam_write_valid_o(cam_write_valid_o),
    .cam_write_o(cam_write_o),
    .cam_entry_valid_i(cam_entry_valid_i),
    .cam_read_index_o(cam_read_index_o),
    .cam_read_entry_i(cam_read_entry_i),
    .op_valid_o(op_valid),
    .op_ready_i(op_ready),
    .op_increment_o(op_increment),
    .op_tuple_o(op_tuple),
    .op_index_o(op_index),
    .op_done_i(op_done),
    .bank_req_valid_o(bank_req_valid_o),
    .bank_req_o(bank_req_o),
    .bank_req_ready_i(bank_req_ready_i),
    .bank_rsp_valid_i(bank_rsp_valid_i),
    .bank_rsp_i(bank_rsp_i)
  );

  cza_bloom_counters #(
    .CFG(CFG),
    .write_t(cza_bloom_write_t)
  ) u_counters (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_valid_i(counter_clear_valid),
    .clear_word_i(counter_clear_word),
    .op_valid_i(op_valid),
    .op_ready_o(op_ready),
    .op_increment_i(op_increment),
    .op_tuple_i(op_tuple),
    .op_index_i(op_index),
    .op_done_o(op_done),
    .bloom_write_valid_o(counter_bloom_valid),
    .bloom_write_o(counter_bloom_write)
  );

  // the walk owns the write ports until it finishes
  assign bloom_write_valid_o = init_bloom_valid || counter_bloom_valid;
  assign bloom_write_all_o = init_bloom_valid;
  assign bloom_write_o = init_bloom_valid ? init_bloom_write : counter_bloom_write;
  assign default_write_valid_o = init_default_valid || processor_default_valid;
  assign default_write_o = init_default_valid ? init_default_write : processor_default_write;
  assign init_busy_o = init_busy;

  always_comb begin
    status = processor_status;
    status.init_busy = init_busy;
    status.init_progress = init_progress;
  end

`ifndef SYNTHESIS
  bloom_writers_apart_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(init_bloom_valid && counter_bloom_valid));
  default_writers_apart_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(init_default_valid && processor_default_valid));
  no_ops_during_init_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_busy |-> !op_valid && (bank_req_valid_o == '0) && !cam_write_valid_o);
  one_response_per_command_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid |-> rsp_ready);
`endif

endmodule
