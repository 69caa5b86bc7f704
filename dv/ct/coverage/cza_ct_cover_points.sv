module cza_ct_bank_points
  import cza_ct_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,

  // update stage
  input logic                  packet_i,
  input logic                  command_i,
  input logic                  present_i,
  input logic [7:0]            protocol_i,
  input logic [3:0]            state_i,
  input cza_ct_flags_t         flags_i,
  input logic                  reply_i,
  input logic                  loose_i,
  input logic                  commit_i,
  input logic                  result_valid_i,
  input cza_ct_result_status_e status_i,
  input logic                  created_i,
  input logic                  scan_expired_i,
  input logic                  batch_behind_queue_i,

  // relocation
  input logic                  relocate_start_i,
  input logic                  relocate_busy_i,
  input logic [1:0]            relocate_read_i,
  input logic [1:0]            relocate_write_i,
  input logic                  relocate_done_i,
  input logic                  relocate_created_i,
  input logic                  relocate_removed_i,
  input logic                  relocate_expired_i,
  input logic                  relocate_flushed_i,

  // issue
  input logic                  forward_write_i,
  input logic                  forward_last_i,
  input logic                  replay_i,
  input logic                  packet_valid_i,
  input logic                  scan_issue_i,
  input logic                  command_issue_i,
  input logic                  scan_room_wait_i
);

  logic [2:0] flag_class;
  logic tcp_hit;
  logic tcp_miss;
  logic invalid;
  logic searched_q;
  logic removed_q;
  logic expired_q;
  logic flushed_q;
  logic [4:0] searches_q;
  logic wrote_q;
  logic relocate_moved;
  logic deep;

  // flag class in the order of the specification: rst, syn-ack, syn, fin, ack, none
  always_comb begin
    if (flags_i.rst) begin
      flag_class = 3'd4;
    end else if (flags_i.syn && flags_i.ack) begin
      flag_class = 3'd1;
    end else if (flags_i.syn) begin
      flag_class = 3'd0;
    end else if (flags_i.fin) begin
      flag_class = 3'd2;
    end else if (flags_i.ack) begin
      flag_class = 3'd3;
    end else begin
      flag_class = 3'd5;
    end
  end

  assign tcp_hit = packet_i && present_i && (protocol_i == 8'd6)
                   && (state_i >= 4'd1) && (state_i <= 4'd9);
  assign tcp_miss = packet_i && !present_i && commit_i && (protocol_i == 8'd6);
  assign invalid = result_valid_i && (status_i == RESULT_INVALID);

  // outcome of the running relocation: a search reads both ways at once, a removal is
  // remembered until the end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searched_q <= 1'b0;
      removed_q <= 1'b0;
      expired_q <= 1'b0;
      flushed_q <= 1'b0;
      searches_q <= '0;
      wrote_q <= 1'b0;
    end else if (relocate_start_i && !relocate_busy_i) begin
      searched_q <= 1'b0;
      removed_q <= 1'b0;
      expired_q <= 1'b0;
      flushed_q <= 1'b0;
      searches_q <= '0;
      wrote_q <= 1'b0;
    end else if (relocate_busy_i) begin
      if ((relocate_read_i == 2'b11) && (relocate_write_i == 2'b00)) begin
        searched_q <= 1'b1;
        if (searches_q != '1) searches_q <= searches_q + 1'b1;
      end
      if (relocate_write_i != 2'b00) begin
        wrote_q <= 1'b1;
      end
      if (relocate_removed_i) begin
        removed_q <= 1'b1;
        expired_q <= relocate_expired_i;
        flushed_q <= relocate_flushed_i;
      end
    end
  end

  // the near write covers one way when the resident was removed and both ways otherwise, and
  // ends the relocation when the resident or the second-level entry was removed; the far write
  // ends every other path, one way when the third-level entry was removed
  assign relocate_moved = relocate_done_i && relocate_created_i;

  // a two-step path reads both ways in 5 cycles, a three-step path or none in 20 or more
  assign deep = searches_q >= 5'd12;

  // tcp table rows, original direction
  tcp_original_syn_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && !reply_i && (flag_class == 3'd0));
  tcp_original_syn_ack_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && !reply_i && (flag_class == 3'd1));
  tcp_original_fin_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && !reply_i && (flag_class == 3'd2));
  tcp_original_ack_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && !reply_i && (flag_class == 3'd3));
  tcp_original_rst_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && !reply_i && (flag_class == 3'd4));
  tcp_original_none_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && !reply_i && (flag_class == 3'd5));

  // tcp table rows, reply direction
  tcp_reply_syn_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && reply_i && (flag_class == 3'd0));
  tcp_reply_syn_ack_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && reply_i && (flag_class == 3'd1));
  tcp_reply_fin_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && reply_i && (flag_class == 3'd2));
  tcp_reply_ack_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && reply_i && (flag_class == 3'd3));
  tcp_reply_rst_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && reply_i && (flag_class == 3'd4));
  tcp_reply_none_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_hit && reply_i && (flag_class == 3'd5));

  // invalid packets of each class that the tables refuse, loose pickup off and on
  invalid_syn_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && !loose_i && (flag_class == 3'd0));
  invalid_syn_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && loose_i && (flag_class == 3'd0));
  invalid_syn_ack_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && !loose_i && (flag_class == 3'd1));
  invalid_syn_ack_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && loose_i && (flag_class == 3'd1));
  invalid_fin_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && !loose_i && (flag_class == 3'd2));
  invalid_fin_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && loose_i && (flag_class == 3'd2));
  invalid_ack_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && !loose_i && (flag_class == 3'd3));
  invalid_ack_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && loose_i && (flag_class == 3'd3));
  invalid_none_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && !loose_i && (flag_class == 3'd5));
  invalid_none_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    invalid && loose_i && (flag_class == 3'd5));

  // committing tcp misses of each class, loose pickup off and on
  miss_syn_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && !loose_i && (flag_class == 3'd0));
  miss_syn_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && loose_i && (flag_class == 3'd0));
  miss_syn_ack_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && !loose_i && (flag_class == 3'd1));
  miss_syn_ack_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && loose_i && (flag_class == 3'd1));
  miss_fin_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && !loose_i && (flag_class == 3'd2));
  miss_fin_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && loose_i && (flag_class == 3'd2));
  miss_ack_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && !loose_i && (flag_class == 3'd3));
  miss_ack_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && loose_i && (flag_class == 3'd3));
  miss_rst_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && !loose_i && (flag_class == 3'd4));
  miss_rst_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && loose_i && (flag_class == 3'd4));
  miss_none_strict_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && !loose_i && (flag_class == 3'd5));
  miss_none_loose_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tcp_miss && loose_i && (flag_class == 3'd5));

  // creation
  create_packet_free_slot_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    packet_i && created_i);
  create_other_protocol_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    packet_i && created_i && (protocol_i != 8'd6));
  insert_free_slot_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    command_i && created_i);
  scan_expiry_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    scan_expired_i);
  expiry_batch_behind_queue_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    batch_behind_queue_i);

  // relocation outcomes
  relocation_one_step_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_moved && !removed_q && !searched_q);
  relocation_two_steps_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_moved && !removed_q && searched_q && !deep);
  relocation_three_steps_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_moved && deep);
  relocation_expires_resident_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_moved && removed_q && expired_q && !wrote_q && (relocate_write_i != 2'b11));
  relocation_flushes_resident_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_moved && removed_q && flushed_q && !wrote_q && (relocate_write_i != 2'b11));
  relocation_removes_second_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_moved && removed_q && !wrote_q && (relocate_write_i == 2'b11));
  relocation_expires_third_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_moved && deep && removed_q && expired_q && wrote_q);
  relocation_flushes_third_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_moved && deep && removed_q && flushed_q && wrote_q);
  relocation_no_path_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    relocate_done_i && !relocate_created_i);

  // issue
  forward_from_write_back_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    forward_write_i);
  forward_from_last_write_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    forward_last_i);
  replay_after_relocation_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    replay_i);
  scan_slot_with_packets_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    scan_issue_i && packet_valid_i);
  command_slot_with_packets_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    command_issue_i && packet_valid_i);
  idle_scan_waits_for_events_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    scan_room_wait_i);

endmodule

module cza_ct_block_points
  import cza_ct_pkg::*;
#(
  parameter int unsigned BANKS = 8,
  parameter int unsigned QUEUE_COUNT_W = 4,
  parameter int unsigned RESULT_FREE_W = 4,
  parameter int unsigned EVENT_LEVEL_W = 7,
  parameter int unsigned QUEUE_DEPTH = 8,
  parameter int unsigned EVENT_FIFO_ENTRIES = 64
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic                                  rst_n_i,
  input logic                                  result_valid_i,
  input logic                                  result_ready_i,
  input cza_ct_result_status_e                 status_i,
  input logic [BANKS-1:0][QUEUE_COUNT_W-1:0]   queue_count_i,
  input logic [BANKS-1:0][RESULT_FREE_W-1:0]   result_free_i,
  input logic [EVENT_LEVEL_W-1:0]              event_level_i,
  input logic [1:0]                            drops_i,
  input logic                                  requests_i,
  input logic                                  command_open_i,
  input logic                                  flush_i
);

  logic taken;
  logic [BANKS-1:0] relocate_busy;
  logic relocating;
  logic queue_full;
  logic result_fifo_full;
  logic reset_seen_q = 1'b0;
  logic requests_q = 1'b0;
  logic command_open_q = 1'b0;
  logic flush_q = 1'b0;
  logic relocating_q = 1'b0;

  assign taken = result_valid_i && result_ready_i;

  // relocations run inside the banks of the bound top
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_point
    assign relocate_busy[b] = g_bank[b].u_bank.u_relocate.busy_o;
  end

  assign relocating = relocate_busy != '0;

  always_comb begin
    queue_full = 1'b0;
    result_fifo_full = 1'b0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      queue_full |= 32'(queue_count_i[b]) == QUEUE_DEPTH;
      result_fifo_full |= result_free_i[b] == '0;
    end
  end

  // state in the cycle before a reset; the random state before the first reset counts for
  // nothing
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    requests_q <= reset_seen_q && rst_ni && requests_i;
    command_open_q <= reset_seen_q && rst_ni && command_open_i;
    flush_q <= reset_seen_q && rst_ni && flush_i;
    relocating_q <= reset_seen_q && rst_ni && relocating;
  end

  // results
  result_hit_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    taken && (status_i == RESULT_HIT));
  result_created_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    taken && (status_i == RESULT_CREATED));
  result_miss_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    taken && (status_i == RESULT_MISS));
  result_full_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    taken && (status_i == RESULT_FULL));
  result_invalid_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    taken && (status_i == RESULT_INVALID));

  // full queues
  bank_queue_full_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    queue_full);
  result_fifo_full_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    result_fifo_full);
  event_fifo_full_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    32'(event_level_i) == EVENT_FIFO_ENTRIES);

  // events dropped
  create_event_dropped_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    drops_i[0]);
  expire_event_dropped_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    drops_i[1]);

  // reset phases
  reset_with_requests_c: cover property (@(posedge clk_i)
    !rst_ni && requests_q);
  reset_in_command_payload_c: cover property (@(posedge clk_i)
    !rst_ni && command_open_q);
  reset_in_flush_c: cover property (@(posedge clk_i)
    !rst_ni && flush_q);
  reset_in_relocation_c: cover property (@(posedge clk_i)
    !rst_ni && relocating_q);

endmodule

module cza_ct_command_points
  import cza_ct_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  start_i,
  input logic [OPCODE_W-1:0]   opcode_i,
  input logic                  zone_only_i,
  input logic                  response_i,
  input cza_ct_status_e        status_i,
  input logic                  entry_valid_i
);

  logic [OPCODE_W-1:0] opcode_q;
  logic zone_only_q;
  logic ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opcode_q <= '0;
      zone_only_q <= 1'b0;
    end else if (start_i) begin
      opcode_q <= opcode_i;
      zone_only_q <= zone_only_i;
    end
  end

  assign ok = response_i && (status_i == STATUS_OK);

  // commands answered OK
  insert_ok_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_q == OPCODE_INSERT));
  delete_ok_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_q == OPCODE_DELETE));
  lookup_ok_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_q == OPCODE_LOOKUP));
  set_mark_ok_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_q == OPCODE_SET_MARK));
  read_used_slot_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_q == OPCODE_READ) && entry_valid_i);
  read_free_slot_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_q == OPCODE_READ) && !entry_valid_i);
  flush_table_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_q == OPCODE_FLUSH) && !zone_only_q);
  flush_zone_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_q == OPCODE_FLUSH) && zone_only_q);

  // other statuses
  insert_exists_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_EXISTS) && (opcode_q == OPCODE_INSERT));
  insert_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_FULL) && (opcode_q == OPCODE_INSERT));
  delete_not_found_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_NOT_FOUND) && (opcode_q == OPCODE_DELETE));
  lookup_not_found_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_NOT_FOUND) && (opcode_q == OPCODE_LOOKUP));
  set_mark_not_found_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_NOT_FOUND) && (opcode_q == OPCODE_SET_MARK));
  status_bad_opcode_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_BAD_OPCODE));
  status_bad_length_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_BAD_LENGTH));
  status_bad_argument_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_BAD_ARGUMENT));
  status_aborted_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_ABORTED));

endmodule

module cza_ct_register_points
  import cza_ct_pkg::*;
#(
  parameter int unsigned INFLIGHT_W = 7,
  parameter int unsigned OCCUPANCY_W = 15
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       write_i,
  input logic [AXIL_ADDR_W-1:0]     write_address_i,
  input logic                       write_error_i,
  input logic                       cmd_full_i,
  input logic                       stray_i,
  input logic                       enable_i,
  input logic [INFLIGHT_W-1:0]      inflight_i,
  input logic [OCCUPANCY_W-1:0]     occupancy_i,
  input logic                       rsp_pop_i,
  input logic [31:0]                rsp_word_i
);

  logic matrix_write;
  logic running;
  logic [3:0] words_left_q;
  logic [3:0] words_q;

  assign matrix_write = write_i && write_address_i[11] && (write_address_i[1:0] == 2'b00)
                        && (32'(write_address_i[10:2]) < KEY_W);
  assign running = enable_i && (occupancy_i != '0);

  // words left of the response being read, taken from each header word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_left_q <= '0;
      words_q <= '0;
    end else if (rsp_pop_i) begin
      if (words_left_q == '0) begin
        words_left_q <= rsp_word_i[11:8];
        words_q <= rsp_word_i[11:8];
      end else begin
        words_left_q <= words_left_q - 1'b1;
      end
    end
  end

  // hash matrix
  matrix_write_refused_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    matrix_write && write_error_i);
  matrix_write_accepted_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    matrix_write && !write_error_i);

  // aging settings changed while entries age
  tick_period_change_running_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_i && (write_address_i == REG_TICK_PERIOD) && !write_error_i && running);
  tick_period_refused_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_i && (write_address_i == REG_TICK_PERIOD) && write_error_i);
  timeout_change_running_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_i && (write_address_i[11:6] == REG_TIMEOUT[11:6]) && (write_address_i[1:0] == 2'b00)
    && !write_error_i && running);

  // command words
  command_fifo_overflow_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_i && ((write_address_i == REG_CMD_HEADER) || (write_address_i == REG_CMD_DATA)) && cmd_full_i);
  stray_payload_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    stray_i);
  multi_word_response_under_traffic_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_pop_i && (words_left_q != '0) && (words_q > 4'd1) && (inflight_i != '0));

endmodule

bind cza_ct_bank cza_ct_bank_points u_bank_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .packet_i(u_update.valid_i && (u_update.op_i.kind == cza_ct_bank_pkg::KIND_PACKET)),
  .command_i(u_update.valid_i && (u_update.op_i.kind == cza_ct_bank_pkg::KIND_COMMAND)),
  .present_i(u_update.location_i.present),
  .protocol_i(u_update.u_tcp.protocol_i),
  .state_i(u_update.u_tcp.state_i),
  .flags_i(u_update.u_tcp.flags_i),
  .reply_i(u_update.u_tcp.reply_i),
  .loose_i(u_update.u_tcp.loose_i),
  .commit_i(u_update.op_i.commit),
  .result_valid_i(u_update.valid_i && u_update.result_valid_o),
  .status_i(u_update.result_o.result.status),
  .created_i(u_update.created_o),
  .scan_expired_i(u_update.valid_i && (u_update.op_i.kind == cza_ct_bank_pkg::KIND_SCAN)
                  && (u_update.expired_o != '0)),
  .batch_behind_queue_i(u_events.batch_load_i && (u_events.push_i || (u_events.queue_count_o > 1))),
  .relocate_start_i(u_relocate.start_i),
  .relocate_busy_i(u_relocate.busy_o),
  .relocate_read_i(u_relocate.ram_enable_o),
  .relocate_write_i(u_relocate.ram_write_o),
  .relocate_done_i(u_relocate.done_o),
  .relocate_created_i(u_relocate.created_o),
  .relocate_removed_i(u_relocate.removed_o),
  .relocate_expired_i(u_relocate.event_valid_o && (u_relocate.event_o.kind == cza_ct_pkg::EVENT_EXPIRE)),
  .relocate_flushed_i(u_relocate.flush_removed_o),
  .forward_write_i(u_issue.issue_o && (u_issue.op_o.source == cza_ct_bank_pkg::SOURCE_WRITE)),
  .forward_last_i(u_issue.issue_o && (u_issue.op_o.source == cza_ct_bank_pkg::SOURCE_LAST)),
  .replay_i(u_issue.replay_o),
  .packet_valid_i(packet_valid_i),
  .scan_issue_i(scan_ready_o),
  .command_issue_i(cmd_ready_o),
  .scan_room_wait_i(scan_valid_i && maint_allow_i && !packet_valid_i && !scan_ready_o
                    && !u_issue.batch_busy_i && (32'(event_free_i) < 32'(cza_ct_bank_pkg::RESIDENTS)))
);

bind cza_ct_top cza_ct_block_points #(
  .BANKS(CFG.banks),
  .QUEUE_COUNT_W(QUEUE_COUNT_W),
  .RESULT_FREE_W(RESULT_FREE_W),
  .EVENT_LEVEL_W(EVENT_LEVEL_W),
  .QUEUE_DEPTH(CFG.queue_depth),
  .EVENT_FIFO_ENTRIES(CFG.event_fifo_entries)
) u_block_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .rst_n_i(rst_n),
  .result_valid_i(result_valid_o),
  .result_ready_i(result_ready_i),
  .status_i(result_o.status),
  .queue_count_i(queue_count),
  .result_free_i(result_free),
  .event_level_i(event_level),
  .drops_i(drops),
  .requests_i(inflight != '0),
  .command_open_i(u_frontend.u_parser.open_o),
  .flush_i(flush.active)
);

bind cza_ct_cmd_proc cza_ct_command_points u_command_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .start_i(cmd_valid_i && cmd_ready_o),
  .opcode_i(cmd_i.opcode),
  .zone_only_i(cmd_i.payload[0][0]),
  .response_i(rsp_valid_o),
  .status_i(rsp_o.status),
  .entry_valid_i(rsp_o.result[0][0])
);

bind cza_ct_regs cza_ct_register_points #(
  .INFLIGHT_W(INFLIGHT_W),
  .OCCUPANCY_W(OCCUPANCY_W)
) u_register_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .write_i(write_i),
  .write_address_i(write_address_i),
  .write_error_i(write_error_o),
  .cmd_full_i(cmd_full_i),
  .stray_i(framing_error_i),
  .enable_i(enable_o),
  .inflight_i(inflight_i),
  .occupancy_i(occupancy_i),
  .rsp_pop_i(rsp_pop_o),
  .rsp_word_i(rsp_word_i)
);
