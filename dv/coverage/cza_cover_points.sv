module cza_command_points
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic                      command_start_i,
  input logic                      response_i,
  input logic [OPCODE_W-1:0]       opcode_i,
  input cza_status_e               status_i,
  input logic                      tuple_rule_to_cam_i,
  input logic                      commit_in_cleanup_i,
  input logic                      touched_full_i,
  input logic                      response_stall_i,
  input logic [BANKS-1:0]          bank_req_valid_i,
  input cza_bank_req_t [BANKS-1:0] bank_req_i,
  input logic                      cam_write_i,
  input logic                      counter_op_i,
  input logic                      default_write_i
);

  logic bank_write;
  logic changed_q;
  logic ok;

  always_comb begin
    bank_write = 1'b0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_write |= bank_req_valid_i[b] && !(bank_req_i[b].op inside {BANK_OP_SEARCH, BANK_OP_READ});
    end
  end

  // any table, cam, counter or default write since the command was taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q <= 1'b0;
    end else if (command_start_i) begin
      changed_q <= 1'b0;
    end else if (bank_write || cam_write_i || counter_op_i || default_write_i) begin
      changed_q <= 1'b1;
    end
  end

  assign ok = response_i && (status_i == STATUS_OK);

  // opcodes answered OK
  opcode_add_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_i == OPCODE_ADD));
  opcode_add_ternary_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_i == OPCODE_ADD_TERNARY));
  opcode_delete_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_i == OPCODE_DELETE));
  opcode_delete_ternary_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_i == OPCODE_DELETE_TERNARY));
  opcode_set_tuple_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_i == OPCODE_SET_TUPLE));
  opcode_set_default_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_i == OPCODE_SET_DEFAULT));
  opcode_commit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_i == OPCODE_COMMIT));
  opcode_status_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ok && (opcode_i == OPCODE_STATUS));

  // response statuses
  status_ok_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_OK));
  status_bad_opcode_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_BAD_OPCODE));
  status_bad_length_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_BAD_LENGTH));
  status_bad_argument_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_BAD_ARGUMENT));
  status_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_FULL));
  status_transaction_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_TRANSACTION_FULL));
  status_not_found_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_NOT_FOUND));
  status_tuple_busy_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_TUPLE_BUSY));
  status_aborted_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_ABORTED));

  // placement
  add_to_cam_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tuple_rule_to_cam_i);
  full_unchanged_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_i && (status_i == STATUS_FULL) && (opcode_i == OPCODE_ADD) && !changed_q);

  // transactions
  second_commit_in_cleanup_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    commit_in_cleanup_i);
  touched_list_full_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    touched_full_i);

  // responses
  response_fifo_full_stall_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response_stall_i);

endmodule

module cza_relocation_points (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       chain_found_i,
  input logic [7:0] cursor_i,
  input logic       done_i,
  input logic       found_i
);

  logic [1:0] depth_q;

  // nodes 2 to 5 move one resident, 6 to 13 two and 14 to 29 three
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
    end else if (chain_found_i) begin
      depth_q <= (cursor_i < 8'd6) ? 2'd1 : ((cursor_i < 8'd14) ? 2'd2 : 2'd3);
    end
  end

  relocation_depth_one_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_i && found_i && (depth_q == 2'd1));
  relocation_depth_two_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_i && found_i && (depth_q == 2'd2));
  relocation_depth_three_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    done_i && found_i && (depth_q == 2'd3));

endmodule

module cza_counter_points (
  input logic clk_i,
  input logic rst_ni,
  input logic saturate_i,
  input logic hold_i
);

  counter_saturates_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    saturate_i);
  saturated_counter_kept_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    hold_i);

endmodule

module cza_bloom_points (
  input logic clk_i,
  input logic rst_ni,
  input logic collision_positive_i
);

  bloom_collision_positive_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    collision_positive_i);

endmodule

module cza_dispatch_points
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic                  active_i,
  input logic [BANKS-1:0][1:0] pending_i,
  input logic [BANKS-1:0]      bank_room_i
);

  logic [BANKS-1:0] update_delays_probe;
  logic [BANKS-1:0] queue_stall;

  // the bank queues sit in the channels of the bound dispatcher
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_point
    assign update_delays_probe[b] = g_bank[b].u_channel.update_issue
                                    && (g_bank[b].u_channel.count_q != '0) && bank_room_i[b];
    assign queue_stall[b] = active_i && (pending_i[b] != '0) && !g_bank[b].u_channel.room_one;
  end

  update_delays_probe_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    update_delays_probe != '0);
  queue_full_stall_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    queue_stall != '0);

endmodule

module cza_lookup_points
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         rst_n_i,
  input logic                         key_valid_i,
  input logic                         key_ready_i,
  input logic                         reorder_free_i,
  input logic                         credits_out_i,
  input logic                         result_valid_i,
  input logic                         result_ready_i,
  input logic [SEQ_W:0]               reorder_count_i,
  input logic                         flip_i,
  input logic                         cleanup_busy_i,
  input logic [BANKS-1:0]             bank_pop_i,
  input cza_bank_result_t [BANKS-1:0] bank_result_i
);

  localparam int unsigned ENTRIES = CFG.reorder_entries;

  logic [BANKS-1:0] queue_busy;
  logic [BANKS-1:0] in_bank_tie;
  logic across_bank_tie;
  logic reset_seen_q = 1'b0;
  logic cleanup_traffic_q = 1'b0;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_point
    assign queue_busy[b] = u_bank_dispatch.g_bank[b].u_channel.count_q != '0;

    // a running best and a new match of one key from another tuple
    assign in_bank_tie[b] = g_bank[b].u_entry_compare.merge_probe_q
                            && g_bank[b].u_entry_compare.merge_candidate_q.hit
                            && g_bank[b].u_entry_compare.best_q.hit
                            && (g_bank[b].u_entry_compare.merge_candidate_q.prio
                                == g_bank[b].u_entry_compare.best_q.prio)
                            && (g_bank[b].u_entry_compare.merge_candidate_q.rule_id
                                != g_bank[b].u_entry_compare.best_q.rule_id);
  end

  always_comb begin
    across_bank_tie = 1'b0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned c = b + 1; c < BANKS; c++) begin
        across_bank_tie |= bank_pop_i[b] && bank_pop_i[c] && bank_result_i[b].result.hit
                           && bank_result_i[c].result.hit
                           && (bank_result_i[b].result.prio == bank_result_i[c].result.prio)
                           && (bank_result_i[b].result.rule_id != bank_result_i[c].result.rule_id);
      end
    end
  end

  // cleanup with keys in flight, sampled before the reset; state before the first reset is
  // random in simulation, so nothing counts until a reset has been seen
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    cleanup_traffic_q <= reset_seen_q && rst_ni && cleanup_busy_i
                         && ((reorder_count_i != '0) || key_valid_i);
  end

  // key acceptance
  reorder_full_holds_key_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    key_valid_i && !key_ready_i && !reorder_free_i);
  credits_out_holds_key_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    key_valid_i && !key_ready_i && credits_out_i);

  // results
  backpressure_reorder_half_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    result_valid_i && !result_ready_i && (32'(reorder_count_i) > ENTRIES / 2));
  equal_priority_in_bank_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    in_bank_tie != '0);
  equal_priority_across_banks_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    across_bank_tie);

  // updates under traffic
  commit_with_queued_key_c: cover property (@(posedge clk_i) disable iff (!rst_n_i)
    flip_i && (queue_busy != '0));
  reset_in_cleanup_c: cover property (@(posedge clk_i)
    !rst_ni && cleanup_traffic_q);

endmodule

bind cza_cmd_processor cza_command_points #(
  .CFG(CFG)
) u_command_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .command_start_i(cmd_valid_i && cmd_ready_o),
  .response_i(rsp_valid_o && rsp_ready_i),
  .opcode_i(opcode),
  .status_i(rsp_o.status),
  .tuple_rule_to_cam_i((state == PROC_CAM_ADD) && (opcode == OPCODE_ADD)),
  .commit_in_cleanup_i(cleanup_busy && cmd_valid_i && (cmd_i.opcode == OPCODE_COMMIT)),
  .touched_full_i(touched_full),
  .response_stall_i(cmd_valid_i && !rsp_ready_i),
  .bank_req_valid_i(bank_req_valid_o),
  .bank_req_i(bank_req_o),
  .cam_write_i(cam_write_valid_o),
  .counter_op_i(op_valid_o),
  .default_write_i(default_write_valid_o)
);

// an add that finds its rule valid only in the current generation, a delete of this transaction
module cza_readd_points (
  input logic clk_i,
  input logic rst_ni,
  input logic readd_i
);

  readd_in_transaction_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    readd_i);

endmodule

bind cza_table_update cza_readd_points u_readd_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .readd_i((state == TABLE_PLACE) && add_i
           && ((channel_rsp[0].match[0] && (channel_rsp[0].valid[0] == {1'b0, 1'b1} << generation_i))
               || (channel_rsp[0].match[1] && (channel_rsp[0].valid[1] == {1'b0, 1'b1} << generation_i))
               || (channel_rsp[1].match[0] && (channel_rsp[1].valid[0] == {1'b0, 1'b1} << generation_i))
               || (channel_rsp[1].match[1] && (channel_rsp[1].valid[1] == {1'b0, 1'b1} << generation_i))))
);

bind cza_relocation cza_relocation_points u_relocation_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .chain_found_i((state == RELOCATION_SEARCH_WAIT) && rsp_valid_i && (free != '0)),
  .cursor_i(8'(cursor)),
  .done_i(done_o),
  .found_i(found_o)
);

bind cza_bloom_counters cza_counter_points u_counter_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .saturate_i((state_q == OP_UPDATE) && increment_q
              && ((counter_old[0] == 4'd14) || (counter_old[1] == 4'd14) || (counter_old[2] == 4'd14))),
  .hold_i((state_q == OP_UPDATE) && !increment_q
          && ((counter_old[0] == 4'd15) || (counter_old[1] == 4'd15) || (counter_old[2] == 4'd15)))
);

bind cza_bloom_filter cza_bloom_points u_bloom_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .collision_positive_i(read_valid_q && ((collision_q & positive) != '0))
);

bind cza_bank_dispatch cza_dispatch_points #(
  .CFG(CFG)
) u_dispatch_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .active_i(active),
  .pending_i(pending_q),
  .bank_room_i(bank_room_i)
);

bind cza_acl_top cza_lookup_points #(
  .CFG(CFG)
) u_lookup_points (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .rst_n_i(rst_n),
  .key_valid_i(key_valid_i),
  .key_ready_i(key_ready_o),
  .reorder_free_i(reorder_free),
  .credits_out_i(32'(credit_count) == KEY_CREDITS),
  .result_valid_i(result_valid_o),
  .result_ready_i(result_ready_i),
  .reorder_count_i(u_reorder_resolve.count_q),
  .flip_i(u_update_engine.u_processor.flip),
  .cleanup_busy_i(u_update_engine.u_processor.cleanup_busy),
  .bank_pop_i(u_reorder_resolve.bank_pop_o),
  .bank_result_i(bank_result)
);
