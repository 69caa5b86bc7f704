module cza_ct_bank #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter int unsigned BANK_INDEX = 0,
  localparam int unsigned OCCUPANCY_W = cza_ct_pkg::ct_clog2(2 * CFG.rows * 4 + 1),
  localparam int unsigned FREE_W = cza_ct_pkg::ct_clog2(CFG.result_fifo_depth + 1),
  localparam int unsigned EVENT_FREE_W = cza_ct_pkg::ct_clog2(CFG.event_buffer_depth + 1)
) (
  input  logic                                clk_i,
  // the reset also disables the assertions, which verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input  logic                                packet_valid_i,
  input  cza_ct_pkg::cza_ct_packet_t          packet_i,
  output logic                                packet_pop_o,

  input  logic                                maint_allow_i,
  output logic                                maint_issue_o,

  input  logic                                scan_valid_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]        scan_row_i,
  output logic                                scan_ready_o,

  input  logic                                cmd_valid_i,
  input  cza_ct_pkg::cza_ct_maint_req_t       cmd_i,
  output logic                                cmd_ready_o,
  output logic                                cmd_rsp_valid_o,
  output cza_ct_pkg::cza_ct_maint_rsp_t       cmd_rsp_o,

  output logic                                result_valid_o,
  output cza_ct_pkg::cza_ct_bank_result_t     result_o,
  input  logic [FREE_W-1:0]                   result_free_i,

  output logic                                event_valid_o,
  output cza_ct_pkg::cza_ct_event_t           event_o,
  input  logic [EVENT_FREE_W-1:0]             event_free_i,

  input  logic [cza_ct_pkg::TICK_W-1:0]       tick_i,
  input  cza_ct_pkg::cza_ct_timeouts_t        timeouts_i,
  input  logic                                loose_i,
  input  cza_ct_pkg::cza_ct_flush_t           flush_i,

  output logic                                init_busy_o,
  output logic [cza_ct_pkg::ROW_W:0]          init_row_o,
  output logic [OCCUPANCY_W-1:0]              occupancy_o,
  output cza_ct_pkg::cza_ct_bank_counts_t     counts_o,
  output logic                                flush_removed_o,
  output logic                                busy_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  localparam int unsigned ADDR_W = ct_clog2(CFG.rows);
  localparam int unsigned EVENT_QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_COUNT_W = $clog2(EVENT_QUEUE_DEPTH + 1);
  localparam int unsigned PENDING_W = QUEUE_COUNT_W + 1;

  // stages: issue reads both ways, C compares, U updates, W writes back
  logic issue;
  cza_ct_op_t issue_op;
  logic issue_replay;

  logic c_valid;
  cza_ct_op_t c_op;
  logic replay;
  logic u_valid;
  cza_ct_op_t u_op;
  cza_ct_pair_t u_rows;
  cza_ct_location_t u_location;
  logic w_valid;
  cza_ct_op_t w_op;
  cza_ct_pair_t w_rows;
  logic [WAYS-1:0] w_write;
  cza_ct_location_t w_location;
  logic w_result_valid;
  cza_ct_bank_result_t w_result;
  logic w_response_valid;
  cza_ct_maint_rsp_t w_response;
  logic w_created;
  logic [RESIDENTS-1:0] w_removed;

  cza_ct_pair_t read_data;
  cza_ct_pair_t source_rows;
  cza_ct_location_t source_location;

  logic update_retire;
  cza_ct_pair_t update_rows;
  logic [WAYS-1:0] update_write;
  cza_ct_location_t update_location;
  cza_ct_entry_t update_entry;
  logic update_relocate;
  logic update_result_valid;
  cza_ct_bank_result_t update_result;
  logic update_response_valid;
  cza_ct_maint_rsp_t update_response;
  logic update_create_event;
  cza_ct_event_t update_event;
  logic update_created;
  logic [RESIDENTS-1:0] update_removed;
  logic [RESIDENTS-1:0] update_expired;

  logic relocate_start;
  logic relocate_busy;
  logic [WAYS-1:0] relocate_enable;
  logic [WAYS-1:0] relocate_write;
  logic [WAYS-1:0][ADDR_W-1:0] relocate_address;
  logic [WAYS-1:0] relocate_far;
  logic far_load;
  cza_ct_pair_t far_rows;
  logic near_load;
  logic near_way;
  cza_ct_row_t near_row;
  logic relocate_event_valid;
  cza_ct_event_t relocate_event;
  logic relocate_flush_removed;
  logic relocate_removed;
  logic relocate_done;
  logic relocate_created;
  cza_ct_handle_t relocate_handle;
  cza_ct_entry_t relocate_entry;
  cza_ct_kind_e relocate_kind;
  logic [SEQ_W-1:0] relocate_seq;

  logic [WAYS-1:0] ram_write;
  logic [WAYS-1:0][ADDR_W-1:0] room_address;
  logic [WAYS-1:0][CFG.rows-1:0] room;
  logic [WAYS-1:0] room_value;

  logic init_busy;

  logic event_push;
  cza_ct_event_t event_push_data;
  logic batch_load;
  logic batch_busy;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [PENDING_W-1:0] events_pending;
  logic [1:0] events_recent;
  logic results_out;
  logic expired_pulse;

  logic [OCCUPANCY_W-1:0] occupancy;

  cza_ct_timeouts_t timeouts_q;
  logic loose_q;

  // settings
  // the timeouts and loose pickup are registered in every bank, so that the control register
  // drives one flop per bank rather than the loads of every bank across the die
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeouts_q <= TIMEOUTS_RESET;
      loose_q <= 1'b0;
    end else begin
      timeouts_q <= timeouts_i;
      loose_q <= loose_i;
    end
  end

  // issue
  cza_ct_bank_issue #(
    .CFG(CFG),
    .QUEUE_DEPTH(EVENT_QUEUE_DEPTH)
  ) u_issue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .packet_valid_i(packet_valid_i),
    .packet_i(packet_i),
    .maint_allow_i(maint_allow_i),
    .scan_valid_i(scan_valid_i),
    .scan_row_i(scan_row_i),
    .cmd_valid_i(cmd_valid_i),
    .cmd_i(cmd_i),
    .hold_i(init_busy || relocate_busy || relocate_start),
    .replay_i(replay),
    .c_valid_i(c_valid),
    .c_op_i(c_op),
    .u_valid_i(u_valid),
    .u_op_i(u_op),
    .w_valid_i(w_valid),
    .w_op_i(w_op),
    .w_write_i(w_write),
    .relocate_packet_i(relocate_busy && relocate_kind == KIND_PACKET),
    .relocate_busy_i(relocate_busy),
    .result_free_i(result_free_i),
    .results_out_i({results_out, result_valid_o}),
    .event_free_i(event_free_i),
    .events_pending_i(events_pending),
    .events_recent_i({events_recent, event_valid_o}),
    .queue_count_i(queue_count),
    .batch_busy_i(batch_busy),
    .issue_o(issue),
    .op_o(issue_op),
    .replay_o(issue_replay),
    .packet_pop_o(packet_pop_o),
    .scan_ready_o(scan_ready_o),
    .cmd_ready_o(cmd_ready_o),
    .maint_issue_o(maint_issue_o)
  );

  // way rams, compare and the update stage rows
  cza_ct_bank_read #(
    .CFG(CFG)
  ) u_read (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .issue_i(issue),
    .issue_op_i(issue_op),
    .c_valid_i(c_valid),
    .c_op_i(c_op),
    .replay_i(replay),
    .w_valid_i(w_valid),
    .w_op_i(w_op),
    .w_write_i(w_write),
    .w_rows_i(w_rows),
    .relocate_start_i(relocate_start),
    .relocate_busy_i(relocate_busy),
    .relocate_enable_i(relocate_enable),
    .relocate_write_i(relocate_write),
    .relocate_address_i(relocate_address),
    .relocate_far_i(relocate_far),
    .far_load_i(far_load),
    .far_rows_i(far_rows),
    .read_data_o(read_data),
    .u_rows_o(u_rows),
    .u_location_o(u_location),
    .ram_write_o(ram_write),
    .room_address_o(room_address),
    .room_value_o(room_value),
    .init_busy_o(init_busy),
    .init_row_o(init_row_o)
  );

  cza_ct_room_flags #(
    .CFG(CFG)
  ) u_room (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(ram_write),
    .address_i(room_address),
    .room_i(room_value),
    .room_o(room)
  );

  // update: rows from the ram, or from the operation one or two ahead
  for (genvar way = 0; way < WAYS; way++) begin : g_forward
    cza_ct_bank_forward u_forward (
      .clk_i(clk_i),
      .u_valid_i(u_valid),
      .source_i(u_op.source),
      .u_row_i(u_rows[way]),
      .update_row_i(update_rows[way]),
      .relocate_start_i(relocate_start),
      .near_load_i(near_load && near_way == way[0]),
      .near_row_i(near_row),
      .w_valid_i(w_valid),
      .source_row_o(source_rows[way]),
      .w_row_o(w_rows[way])
    );
  end

  cza_ct_bank_update #(
    .BANK_INDEX(BANK_INDEX)
  ) u_update (
    .valid_i(u_valid),
    .op_i(u_op),
    .rows_i(source_rows),
    .location_i(source_location),
    .tick_i(tick_i),
    .timeouts_i(timeouts_q),
    .loose_i(loose_q),
    .retire_o(update_retire),
    .rows_o(update_rows),
    .write_o(update_write),
    .location_o(update_location),
    .new_entry_o(update_entry),
    .relocate_o(update_relocate),
    .result_valid_o(update_result_valid),
    .result_o(update_result),
    .response_valid_o(update_response_valid),
    .response_o(update_response),
    .create_event_o(update_create_event),
    .event_o(update_event),
    .created_o(update_created),
    .removed_o(update_removed),
    .expired_o(update_expired)
  );

  assign relocate_start = u_valid && update_relocate;

  // pipeline registers
  cza_ct_bank_stages u_stages (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .issue_i(issue),
    .issue_op_i(issue_op),
    .issue_replay_i(issue_replay),
    .relocate_start_i(relocate_start),
    .update_retire_i(update_retire),
    .update_write_i(update_write),
    .update_result_valid_i(update_result_valid),
    .update_result_i(update_result),
    .update_response_valid_i(update_response_valid),
    .update_response_i(update_response),
    .update_create_event_i(update_create_event),
    .update_event_i(update_event),
    .update_created_i(update_created),
    .update_removed_i(update_removed),
    .update_location_i(update_location),
    .u_location_i(u_location),
    .relocate_event_valid_i(relocate_event_valid),
    .relocate_event_i(relocate_event),
    .c_valid_o(c_valid),
    .c_op_o(c_op),
    .replay_o(replay),
    .u_valid_o(u_valid),
    .u_op_o(u_op),
    .w_valid_o(w_valid),
    .w_op_o(w_op),
    .w_write_o(w_write),
    .w_result_valid_o(w_result_valid),
    .w_result_o(w_result),
    .w_response_valid_o(w_response_valid),
    .w_response_o(w_response),
    .w_created_o(w_created),
    .w_removed_o(w_removed),
    .w_location_o(w_location),
    .source_location_o(source_location),
    .relocate_kind_o(relocate_kind),
    .relocate_seq_o(relocate_seq),
    .event_push_o(event_push),
    .event_push_data_o(event_push_data)
  );

  // relocation
  cza_ct_relocate #(
    .CFG(CFG),
    .BANK_INDEX(BANK_INDEX)
  ) u_relocate (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(relocate_start),
    .row0_i(u_op.row0),
    .row1_i(u_op.row1),
    .entry_i(update_entry),
    .event_i(u_op.kind == KIND_PACKET),
    .near_i(w_rows),
    .read_data_i(read_data),
    .room_i(room),
    .tick_i(tick_i),
    .timeouts_i(timeouts_q),
    .flush_i(flush_i),
    .busy_o(relocate_busy),
    .ram_enable_o(relocate_enable),
    .ram_write_o(relocate_write),
    .ram_address_o(relocate_address),
    .ram_far_o(relocate_far),
    .far_load_o(far_load),
    .far_rows_o(far_rows),
    .near_load_o(near_load),
    .near_way_o(near_way),
    .near_row_o(near_row),
    .event_valid_o(relocate_event_valid),
    .event_o(relocate_event),
    .flush_removed_o(relocate_flush_removed),
    .removed_o(relocate_removed),
    .done_o(relocate_done),
    .created_o(relocate_created),
    .handle_o(relocate_handle),
    .entry_o(relocate_entry)
  );

  // every scan row pair loads the batch, which is empty then, so that the expiry test does
  // not reach the load enables of the batch rows
  assign batch_load = u_valid && u_op.kind == KIND_SCAN;

  cza_ct_bank_events #(
    .BANK_INDEX(BANK_INDEX),
    .QUEUE_DEPTH(EVENT_QUEUE_DEPTH)
  ) u_events (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .batch_load_i(batch_load),
    .batch_rows_i(source_rows),
    .batch_mask_i(update_expired),
    .batch_row_i(u_op.row0),
    .push_i(event_push),
    .push_event_i(event_push_data),
    .event_valid_o(event_valid_o),
    .event_o(event_o),
    .expired_o(expired_pulse),
    .batch_busy_o(batch_busy),
    .queue_count_o(queue_count),
    .pending_o(events_pending)
  );

  // results, responses, counters and occupancy
  cza_ct_bank_retire #(
    .CFG(CFG)
  ) u_retire (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .w_valid_i(w_valid),
    .w_result_valid_i(w_result_valid),
    .w_result_i(w_result),
    .w_response_valid_i(w_response_valid),
    .w_response_i(w_response),
    .w_created_i(w_created),
    .w_removed_i(w_removed),
    .relocate_done_i(relocate_done),
    .relocate_kind_i(relocate_kind),
    .relocate_seq_i(relocate_seq),
    .relocate_created_i(relocate_created),
    .relocate_handle_i(relocate_handle),
    .relocate_entry_i(relocate_entry),
    .relocate_removed_i(relocate_removed),
    .relocate_flush_removed_i(relocate_flush_removed),
    .expired_i(expired_pulse),
    .event_valid_i(event_valid_o),
    .result_valid_o(result_valid_o),
    .result_o(result_o),
    .cmd_rsp_valid_o(cmd_rsp_valid_o),
    .cmd_rsp_o(cmd_rsp_o),
    .counts_o(counts_o),
    .flush_removed_o(flush_removed_o),
    .occupancy_o(occupancy),
    .events_recent_o(events_recent),
    .results_out_o(results_out)
  );

  assign init_busy_o = init_busy;
  assign occupancy_o = occupancy;
  assign busy_o = c_valid || u_valid || w_valid || replay || relocate_busy;

`ifndef SYNTHESIS
  logic [RESIDENTS-1:0] key_matches;

  always_comb begin
    for (int unsigned r = 0; r < RESIDENTS; r++) begin
      key_matches[r] = source_rows[r / SLOTS][r % SLOTS].valid
                       && source_rows[r / SLOTS][r % SLOTS].key == u_op.key;
    end
  end

  key_in_one_slot_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_valid && ct_has_key(u_op) |-> $countones(key_matches) <= 1);
  location_holds_key_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_valid && ct_has_key(u_op) |-> source_location.present == (key_matches != '0));
  one_writer_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_busy |-> !w_valid && !u_valid && !(c_valid && !replay));
  no_issue_in_relocation_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_busy || init_busy |-> !issue);
  occupancy_bounded_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(occupancy) <= 2 * CFG.rows * SLOTS);
  result_room_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o |-> result_free_i != '0);
  location_matches_rows_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid && w_location.present && ct_has_key(w_op)
    |-> w_rows[w_location.way][w_location.slot].valid
        && w_rows[w_location.way][w_location.slot].key == w_op.key);
`endif

endmodule
