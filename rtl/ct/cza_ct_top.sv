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

  localparam int unsigned BANKS = CFG.banks;
  // the credit loop is six cycles, so six credits keep one request per clock with one per stage
  localparam int unsigned PRE_DISPATCH_CREDITS = 6;
  localparam int unsigned INFLIGHT_W = ct_clog2(CFG.inflight + 1);
  localparam int unsigned QUEUE_COUNT_W = ct_clog2(CFG.queue_depth + 1);
  localparam int unsigned RESULT_FREE_W = ct_clog2(CFG.result_fifo_depth + 1);
  localparam int unsigned EVENT_FREE_W = ct_clog2(CFG.event_buffer_depth + 1);
  localparam int unsigned EVENT_LEVEL_W = ct_clog2(CFG.event_fifo_entries + 1);
  localparam int unsigned BANK_COUNT_W = ct_clog2(BANKS + 1);
  localparam int unsigned BANK_OCCUPANCY_W = ct_clog2(WAYS * CFG.rows * SLOTS + 1);
  localparam int unsigned RSP_ROOM_W = ct_clog2(CFG.rsp_fifo_words + 1);

  logic rst_n;
  logic init_busy_q;

  // control
  logic enable;
  logic loose;
  logic create_enable;
  logic expire_enable;
  logic [31:0] tick_period;
  logic period_write;
  cza_ct_timeouts_t timeouts;
  cza_ct_matrix_t matrix;
  logic [TICK_W-1:0] tick;

  // packet path
  logic canon_valid;
  cza_ct_canon_t canon;
  logic [INFLIGHT_W-1:0] inflight;
  logic accepted;
  logic hashed_valid;
  logic [HASH_W-1:0] hash;
  cza_ct_canon_t hashed_canon;
  cza_ct_packet_t hashed_packet;
  logic dispatched;
  logic seq_push;
  logic [BANK_W-1:0] seq_bank;
  logic result_taken;

  // per bank
  logic [BANKS-1:0] packet_valid;
  cza_ct_packet_t [BANKS-1:0] packet;
  logic [BANKS-1:0] packet_pop;
  logic [BANKS-1:0] maint_allow;
  logic [BANKS-1:0] maint_issue;
  logic [BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic [BANKS-1:0] scan_valid;
  logic [BANKS-1:0][ROW_W-1:0] scan_row;
  logic [BANKS-1:0] scan_ready;
  logic [BANKS-1:0] maint_valid;
  cza_ct_maint_req_t [BANKS-1:0] maint;
  logic [BANKS-1:0] maint_ready;
  logic [BANKS-1:0] maint_rsp_valid;
  cza_ct_maint_rsp_t [BANKS-1:0] maint_rsp;
  logic [BANKS-1:0] bank_result_valid;
  cza_ct_bank_result_t [BANKS-1:0] bank_result;
  logic [BANKS-1:0][RESULT_FREE_W-1:0] result_free;
  logic [BANKS-1:0] bank_event_valid;
  cza_ct_event_t [BANKS-1:0] bank_event;
  logic [BANKS-1:0][EVENT_FREE_W-1:0] event_free;
  logic [BANKS-1:0] bank_init_busy;
  logic [BANKS-1:0][ROW_W:0] bank_init_row;
  logic [BANKS-1:0][BANK_OCCUPANCY_W-1:0] bank_occupancy;
  cza_ct_bank_counts_t [BANKS-1:0] bank_counts;
  logic [BANKS-1:0] flush_removed;

  // commands
  logic cmd_valid;
  cza_ct_cmd_t cmd;
  logic cmd_ready;
  logic rsp_valid;
  cza_ct_rsp_t rsp;
  logic [RSP_ROOM_W-1:0] rsp_room;
  logic command_key_valid;
  cza_ct_key_t command_key;
  logic command_hash_valid;
  logic [HASH_W-1:0] command_hash;
  /* verilator lint_off UNUSEDSIGNAL */
  logic command_hash_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  cza_ct_flush_t flush;
  logic command_busy;
  logic rsp_pushed;
  logic rsp_error;

  // events
  logic [BANK_COUNT_W-1:0] create_drops;
  logic [BANK_COUNT_W-1:0] expire_drops;
  logic [EVENT_LEVEL_W-1:0] event_level;
  logic delivered;

  // status outputs that only a debug probe reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic tick_advance;
  logic pass_active;
  logic [EVENT_KINDS-1:0] drops;
  logic [BANKS-1:0] bank_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // reset release
  cza_reset_sync u_reset_sync (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // the walk flag comes up with the reset, so nothing is accepted before the banks report
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
    end else begin
      init_busy_q <= |bank_init_busy;
    end
  end

  // key intake and hash
  cza_ct_intake #(
    .CFG(CFG),
    .CT_PRE_DISPATCH_CREDITS(PRE_DISPATCH_CREDITS)
  ) u_intake (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .req_valid_i(req_valid_i),
    .req_i(req_i),
    .req_ready_o(req_ready_o),
    .enable_i(enable),
    .init_busy_i(init_busy_q),
    .dispatched_i(dispatched),
    .result_taken_i(result_taken),
    .canon_valid_o(canon_valid),
    .canon_o(canon),
    .inflight_o(inflight),
    .accepted_o(accepted)
  );

  cza_ct_hash #(
    .tag_t(cza_ct_canon_t)
  ) u_hash (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .in_valid_i(canon_valid),
    .key_i(canon.key),
    .tag_i(canon),
    .matrix_i(matrix),
    .out_valid_o(hashed_valid),
    .hash_o(hash),
    .tag_o(hashed_canon)
  );

  always_comb begin
    hashed_packet.seq = hashed_canon.seq;
    hashed_packet.key = hashed_canon.key;
    hashed_packet.swapped = hashed_canon.swapped;
    hashed_packet.flags = hashed_canon.flags;
    hashed_packet.commit = hashed_canon.commit;
    hashed_packet.mark = hashed_canon.mark;
    hashed_packet.bank = ct_hash_bank(hash, BANKS);
    hashed_packet.row0 = ct_hash_row0(hash, CFG.rows);
    hashed_packet.row1 = ct_hash_row1(hash, CFG.rows);
  end

  // command key hash
  cza_ct_hash #(
    .tag_t(logic)
  ) u_cmd_hash (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .in_valid_i(command_key_valid),
    .key_i(command_key),
    .tag_i(1'b0),
    .matrix_i(matrix),
    .out_valid_o(command_hash_valid),
    .hash_o(command_hash),
    .tag_o(command_hash_tag)
  );

  // dispatcher
  cza_ct_dispatch #(
    .CFG(CFG),
    .CT_PRE_DISPATCH_CREDITS(PRE_DISPATCH_CREDITS)
  ) u_dispatch (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .hashed_valid_i(hashed_valid),
    .hashed_i(hashed_packet),
    .packet_valid_o(packet_valid),
    .packet_o(packet),
    .packet_pop_i(packet_pop),
    .dispatched_o(dispatched),
    .seq_push_o(seq_push),
    .seq_bank_o(seq_bank),
    .maint_allow_o(maint_allow),
    .maint_issue_i(maint_issue),
    .queue_count_o(queue_count)
  );

  // banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cza_ct_bank #(
      .CFG(CFG),
      .BANK_INDEX(b)
    ) u_bank (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .packet_valid_i(packet_valid[b]),
      .packet_i(packet[b]),
      .packet_pop_o(packet_pop[b]),
      .maint_allow_i(maint_allow[b]),
      .maint_issue_o(maint_issue[b]),
      .scan_valid_i(scan_valid[b]),
      .scan_row_i(scan_row[b]),
      .scan_ready_o(scan_ready[b]),
      .cmd_valid_i(maint_valid[b]),
      .cmd_i(maint[b]),
      .cmd_ready_o(maint_ready[b]),
      .cmd_rsp_valid_o(maint_rsp_valid[b]),
      .cmd_rsp_o(maint_rsp[b]),
      .result_valid_o(bank_result_valid[b]),
      .result_o(bank_result[b]),
      .result_free_i(result_free[b]),
      .event_valid_o(bank_event_valid[b]),
      .event_o(bank_event[b]),
      .event_free_i(event_free[b]),
      .tick_i(tick),
      .timeouts_i(timeouts),
      .loose_i(loose),
      .flush_i(flush),
      .init_busy_o(bank_init_busy[b]),
      .init_row_o(bank_init_row[b]),
      .occupancy_o(bank_occupancy[b]),
      .counts_o(bank_counts[b]),
      .flush_removed_o(flush_removed[b]),
      .busy_o(bank_busy[b])
    );
  end

  // in-order results
  cza_ct_resolve #(
    .CFG(CFG)
  ) u_resolve (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .bank_result_valid_i(bank_result_valid),
    .bank_result_i(bank_result),
    .result_free_o(result_free),
    .seq_push_i(seq_push),
    .seq_bank_i(seq_bank),
    .result_valid_o(result_valid_o),
    .result_o(result_o),
    .result_ready_i(result_ready_i),
    .result_taken_o(result_taken)
  );

  // aging
  cza_ct_aging #(
    .CFG(CFG)
  ) u_aging (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .tick_period_i(tick_period),
    .period_write_i(period_write),
    .init_busy_i(init_busy_q),
    .tick_o(tick),
    .tick_advance_o(tick_advance),
    .scan_valid_o(scan_valid),
    .scan_row_o(scan_row),
    .scan_ready_i(scan_ready),
    .pass_active_o(pass_active)
  );

  // events
  cza_ct_events #(
    .CFG(CFG),
    .event_t(event_t)
  ) u_events (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .bank_event_valid_i(bank_event_valid),
    .bank_event_i(bank_event),
    .event_free_o(event_free),
    .create_enable_i(create_enable),
    .expire_enable_i(expire_enable),
    .event_valid_o(event_valid_o),
    .event_o(event_o),
    .event_ready_i(event_ready_i),
    .drop_o(drops),
    .create_drops_o(create_drops),
    .expire_drops_o(expire_drops),
    .fifo_level_o(event_level),
    .delivered_o(delivered)
  );

  // command processor
  cza_ct_cmd_proc #(
    .CFG(CFG)
  ) u_cmd_proc (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .init_busy_i(init_busy_q),
    .cmd_valid_i(cmd_valid),
    .cmd_i(cmd),
    .cmd_ready_o(cmd_ready),
    .rsp_valid_o(rsp_valid),
    .rsp_o(rsp),
    .rsp_room_i(rsp_room),
    .key_valid_o(command_key_valid),
    .key_o(command_key),
    .hash_valid_i(command_hash_valid),
    .hash_i(command_hash),
    .maint_valid_o(maint_valid),
    .maint_o(maint),
    .maint_ready_i(maint_ready),
    .maint_rsp_valid_i(maint_rsp_valid),
    .maint_rsp_i(maint_rsp),
    .flush_removed_i(flush_removed),
    .flush_o(flush),
    .busy_o(command_busy),
    .rsp_pushed_o(rsp_pushed),
    .rsp_error_o(rsp_error)
  );

  // bus, registers, command and response fifos
  cza_ct_cmd_frontend #(
    .CFG(CFG),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_frontend (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .axil_req_i(axil_req_i),
    .axil_rsp_o(axil_rsp_o),
    .cmd_valid_o(cmd_valid),
    .cmd_o(cmd),
    .cmd_ready_i(cmd_ready),
    .rsp_valid_i(rsp_valid),
    .rsp_i(rsp),
    .rsp_room_o(rsp_room),
    .enable_o(enable),
    .loose_o(loose),
    .create_enable_o(create_enable),
    .expire_enable_o(expire_enable),
    .tick_period_o(tick_period),
    .period_write_o(period_write),
    .timeouts_o(timeouts),
    .matrix_o(matrix),
    .init_busy_i(init_busy_q),
    .init_row_i(bank_init_row[0]),
    .inflight_i(inflight),
    .bank_occupancy_i(bank_occupancy),
    .event_level_i(event_level),
    .tick_i(tick),
    .flush_active_i(flush.active),
    .command_busy_i(command_busy),
    .accepted_i(accepted),
    .bank_counts_i(bank_counts),
    .create_drops_i(create_drops),
    .expire_drops_i(expire_drops),
    .delivered_i(delivered),
    .command_done_i(rsp_pushed),
    .command_error_i(rsp_error)
  );

`ifndef SYNTHESIS
  // banks walk together, and every queued packet is a request in flight
  init_together_a: assert property (@(posedge clk_i) disable iff (!rst_n)
    (bank_init_busy == '0) || (bank_init_busy == '1));
  no_accept_in_init_a: assert property (@(posedge clk_i) disable iff (!rst_n)
    init_busy_q |-> !(req_valid_i && req_ready_o));
  queues_empty_when_idle_a: assert property (@(posedge clk_i) disable iff (!rst_n)
    inflight == '0 |-> queue_count == '0);
  flush_removal_a: assert property (@(posedge clk_i) disable iff (!rst_n)
    !flush.active |-> !(|flush_removed));

  for (genvar b = 1; b < BANKS; b++) begin : g_walk_check
    walk_in_step_a: assert property (@(posedge clk_i) disable iff (!rst_n)
      bank_init_row[b] == bank_init_row[0]);
  end
`endif

endmodule
