module cza_entry_compare
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type probe_t = cza_pkg::cza_probe_t,
  parameter type bank_req_t = cza_pkg::cza_bank_req_t,
  parameter type bank_rsp_t = cza_pkg::cza_bank_rsp_t,
  parameter type bank_result_t = cza_pkg::cza_bank_result_t
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         probe_valid_i,
  input  probe_t       probe_i,
  output logic         room_o,
  input  logic         update_valid_i,
  input  bank_req_t    update_i,
  output logic         update_rsp_valid_o,
  output bank_rsp_t    update_rsp_o,
  output logic         result_valid_o,
  output bank_result_t result_o,
  input  logic         result_pop_i,
  output logic         probe_match_valid_o,
  output logic         probe_match_o
);

  localparam int unsigned ROWS = CFG.rows;
  localparam int unsigned ROW_ADDRESS_W = cza_clog2(ROWS);
  localparam int unsigned SLOT_W = $bits(cza_slot_t);
  localparam int unsigned RESULT_DEPTH = 8;
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned PENDING_W = RESULT_COUNT_W + 2;
  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned CHUNKS = (KEY_W + CHUNK_W - 1) / CHUNK_W;

  // valid bits of one slot, indexed by generation, and of one row, indexed by slot
  typedef logic [1:0] slot_valid_t;
  typedef slot_valid_t [1:0] row_valid_t;

  typedef struct packed {
    cza_action_e action;
    logic [PRIO_W-1:0] prio;
    logic [RULE_W-1:0] rule_id;
  } entry_t;

  // issue
  logic [ROW_ADDRESS_W-1:0] issue_row;
  logic [ROW_ADDRESS_W-1:0] update_row;
  row_valid_t issue_valid;
  cza_key_t probe_masked_key;
  logic [1:0] ram_enable;
  logic ram_write;
  cza_slot_t [1:0] slot_read;
  logic valid_update;
  row_valid_t valid_q [ROWS];

  // compare stage
  logic compare_probe_q;
  logic compare_update_q;
  cza_bank_op_e compare_op_q;
  logic compare_slot_q;
  logic compare_generation_q;
  logic compare_last_q;
  logic [SEQ_W-1:0] compare_seq_q;
  logic [TUPLE_W-1:0] compare_tuple_q;
  logic [RULE_W-1:0] compare_rule_id_q;
  cza_key_t compare_key_q;
  row_valid_t compare_valid_q;
  logic [1:0][CHUNKS-1:0] chunk_equal;

  // pick stage
  logic pick_probe_q;
  logic pick_update_q;
  cza_bank_op_e pick_op_q;
  logic pick_last_q;
  logic [SEQ_W-1:0] pick_seq_q;
  row_valid_t pick_valid_q;
  logic [1:0] pick_live_q;
  logic [1:0] pick_tuple_equal_q;
  logic [1:0] pick_rule_equal_q;
  logic [1:0][CHUNKS-1:0] pick_chunk_equal_q;
  entry_t [1:0] pick_entry_q;
  logic [1:0][ALT_W-1:0] pick_alternate_q;
  cza_slot_t pick_data_q;
  logic [1:0] same_entry;
  logic [1:0] probe_match;
  logic [1:0] search_match;
  logic take_second;
  cza_result_t candidate;

  // merge stage
  logic merge_probe_q;
  logic merge_last_q;
  logic [SEQ_W-1:0] merge_seq_q;
  cza_result_t merge_candidate_q;
  cza_result_t best_q;
  cza_result_t merged;

  // update response
  logic response_valid_q;
  bank_rsp_t response_q;

  // result queue
  logic push;
  bank_result_t push_data;
  logic result_empty;
  logic result_full;
  logic [RESULT_COUNT_W-1:0] result_count;
  logic [PENDING_W-1:0] pending_next;
  logic room_q;

  // row and ram port
  assign issue_row = probe_valid_i ? ROW_ADDRESS_W'(probe_i.row) : update_row;
  assign update_row = ROW_ADDRESS_W'(update_i.row);
  assign issue_valid = valid_q[issue_row];
  assign probe_masked_key = cza_mask_key(probe_i.key, probe_i.tuple_cfg);

  always_comb begin
    ram_enable = '0;
    ram_write = 1'b0;
    if (probe_valid_i) begin
      ram_enable = '1;
    end else if (update_valid_i) begin
      unique case (update_i.op)
        BANK_OP_SEARCH, BANK_OP_READ: begin
          ram_enable = '1;
        end
        BANK_OP_WRITE: begin
          ram_enable[update_i.slot] = 1'b1;
          ram_write = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    cza_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(SLOT_W)
    ) u_slot_ram (
      .clk_i(clk_i),
      .enable_i(ram_enable[s]),
      .write_i(ram_write),
      .address_i(issue_row),
      .write_data_i(update_i.data),
      .read_data_o(slot_read[s])
    );
  end

  // valid bits, written in the same cycle as the slot contents
  assign valid_update = update_valid_i
                        && (update_i.op inside {BANK_OP_WRITE, BANK_OP_VALID_WRITE, BANK_OP_SETTLE});

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[r] <= '0;
      end else if (valid_update && (update_row == ROW_ADDRESS_W'(r))) begin
        if (update_i.op == BANK_OP_SETTLE) begin
          valid_q[r][update_i.slot] <= {2{valid_q[r][update_i.slot][update_i.generation]}};
        end else begin
          valid_q[r][update_i.slot] <= update_i.valid;
        end
      end
    end
  end

  // compare stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_probe_q <= 1'b0;
      compare_update_q <= 1'b0;
    end else begin
      compare_probe_q <= probe_valid_i;
      compare_update_q <= update_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_valid_i) begin
      compare_generation_q <= probe_i.generation;
      compare_last_q <= probe_i.last;
      compare_seq_q <= probe_i.seq;
      compare_tuple_q <= probe_i.tuple;
      compare_key_q <= probe_masked_key;
      compare_valid_q <= issue_valid;
    end else if (update_valid_i) begin
      compare_op_q <= update_i.op;
      compare_slot_q <= update_i.slot;
      compare_tuple_q <= update_i.data.tuple;
      compare_rule_id_q <= update_i.data.rule_id;
      compare_key_q <= update_i.data.key;
      compare_valid_q <= issue_valid;
    end
  end

  // key equality in chunks, reduced in the pick stage
  for (genvar s = 0; s < 2; s++) begin : g_compare
    logic [CHUNKS*CHUNK_W-1:0] key_same;

    assign key_same = ~((CHUNKS * CHUNK_W)'(slot_read[s].key ^ compare_key_q));

    for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
      assign chunk_equal[s][c] = &key_same[c*CHUNK_W+:CHUNK_W];
    end
  end

  // pick stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_probe_q <= 1'b0;
      pick_update_q <= 1'b0;
    end else begin
      pick_probe_q <= compare_probe_q;
      pick_update_q <= compare_update_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_probe_q || compare_update_q) begin
      pick_valid_q <= compare_valid_q;
      pick_chunk_equal_q <= chunk_equal;
      for (int unsigned s = 0; s < 2; s++) begin
        pick_tuple_equal_q[s] <= slot_read[s].tuple == compare_tuple_q;
      end
    end
    if (compare_probe_q) begin
      pick_last_q <= compare_last_q;
      pick_seq_q <= compare_seq_q;
      for (int unsigned s = 0; s < 2; s++) begin
        pick_live_q[s] <= compare_valid_q[s][compare_generation_q];
        pick_entry_q[s].action <= slot_read[s].action;
        pick_entry_q[s].prio <= slot_read[s].prio;
        pick_entry_q[s].rule_id <= slot_read[s].rule_id;
      end
    end
    if (compare_update_q) begin
      pick_op_q <= compare_op_q;
      pick_data_q <= slot_read[compare_slot_q];
      for (int unsigned s = 0; s < 2; s++) begin
        pick_rule_equal_q[s] <= slot_read[s].rule_id == compare_rule_id_q;
        pick_alternate_q[s] <= slot_read[s].alternate;
      end
    end
  end

  // slot matches and the better slot
  for (genvar s = 0; s < 2; s++) begin : g_match
    assign same_entry[s] = pick_tuple_equal_q[s] && (&pick_chunk_equal_q[s]);
    assign probe_match[s] = same_entry[s] && pick_live_q[s];
    assign search_match[s] = same_entry[s] && pick_rule_equal_q[s];
  end

  assign take_second = probe_match[1]
                       && (!probe_match[0]
                           || ({pick_entry_q[1].prio, ~pick_entry_q[1].rule_id}
                               > {pick_entry_q[0].prio, ~pick_entry_q[0].rule_id}));

  always_comb begin
    candidate = '0;
    if (|probe_match) begin
      candidate.hit = 1'b1;
      candidate.action = pick_entry_q[take_second].action;
      candidate.prio = pick_entry_q[take_second].prio;
      candidate.rule_id = pick_entry_q[take_second].rule_id;
    end
  end

  // merge stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_probe_q <= 1'b0;
    end else begin
      merge_probe_q <= pick_probe_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_probe_q) begin
      merge_last_q <= pick_last_q;
      merge_seq_q <= pick_seq_q;
      merge_candidate_q <= candidate;
    end
  end

  // update response, with the valid bits as they were before the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= pick_update_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_update_q) begin
      response_q.op <= pick_op_q;
      response_q.valid <= pick_valid_q;
      response_q.match <= search_match;
      response_q.alternate <= pick_alternate_q;
      response_q.data <= pick_data_q;
    end
  end

  assign update_rsp_valid_o = response_valid_q;
  assign update_rsp_o = response_q;

  // probe outcome for the status counters
  assign probe_match_valid_o = merge_probe_q;
  assign probe_match_o = merge_candidate_q.hit;

  // running best of the current key
  assign merged = (cza_rank(merge_candidate_q) > cza_rank(best_q)) ? merge_candidate_q : best_q;
  assign push = merge_probe_q && merge_last_q;

  always_comb begin
    push_data = '0;
    push_data.seq = merge_seq_q;
    push_data.result = merged;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '0;
    end else if (merge_probe_q) begin
      best_q <= merge_last_q ? '0 : merged;
    end
  end

  // result queue
  cza_fifo #(
    .data_t(bank_result_t),
    .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(push),
    .push_data_i(push_data),
    .pop_i(result_pop_i),
    .pop_data_o(result_o),
    .empty_o(result_empty),
    .full_o(result_full),
    .count_o(result_count)
  );

  assign result_valid_o = !result_empty;

  // results held or still to be pushed by last probes in the pipeline; room leaves space for
  // two more, because the dispatcher pops on room and its issue register adds a cycle
  assign pending_next = PENDING_W'(result_count)
                        + PENDING_W'(push)
                        - PENDING_W'(result_pop_i)
                        + PENDING_W'(probe_valid_i && probe_i.last)
                        + PENDING_W'(compare_probe_q && compare_last_q)
                        + PENDING_W'(pick_probe_q && pick_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= pending_next < PENDING_W'(RESULT_DEPTH - 1);
    end
  end

  assign room_o = room_q;

`ifndef SYNTHESIS
  logic pushed_before_q;
  logic [SEQ_W-1:0] pushed_seq_q;
  logic key_open_q;
  logic [SEQ_W-1:0] key_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_before_q <= 1'b0;
      pushed_seq_q <= '0;
      key_open_q <= 1'b0;
      key_seq_q <= '0;
    end else begin
      if (push) begin
        pushed_before_q <= 1'b1;
        pushed_seq_q <= merge_seq_q;
      end
      if (merge_probe_q) begin
        key_open_q <= !merge_last_q;
        key_seq_q <= merge_seq_q;
      end
    end
  end

  probe_needs_room_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_valid_i |-> $past(room_o));
  one_access_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(probe_valid_i && update_valid_i));
  probe_row_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_valid_i |-> (32'(probe_i.row) < ROWS));
  update_row_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid_i |-> (32'(update_i.row) < ROWS));
  update_op_known_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid_i |-> (update_i.op inside {BANK_OP_SEARCH, BANK_OP_READ, BANK_OP_WRITE,
                                             BANK_OP_VALID_WRITE, BANK_OP_SETTLE}));
  result_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> !result_full);
  result_pop_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_pop_i |-> result_valid_o);
  // a seq comes back only after its entry was freed, so only a result still queued is a duplicate
  result_seq_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && pushed_before_q && !result_empty |-> (merge_seq_q != pushed_seq_q));
  probe_key_contiguous_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_probe_q && key_open_q |-> (merge_seq_q == key_seq_q));
  response_latency_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid_i |-> ##3 update_rsp_valid_o);
`endif

endmodule
