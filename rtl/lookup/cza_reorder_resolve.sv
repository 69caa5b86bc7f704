module cza_reorder_resolve
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type bank_result_t = cza_pkg::cza_bank_result_t,
  parameter type result_t = cza_pkg::cza_result_t,
  localparam int unsigned BANKS = CFG.banks
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     alloc_i,
  input  logic                     alloc_generation_i,
  output logic [SEQ_W-1:0]         alloc_seq_o,
  output logic                     free_o,
  input  logic                     default_valid_i,
  input  logic [SEQ_W-1:0]         default_seq_i,
  input  cza_action_e              default_action_i,
  input  logic                     cam_valid_i,
  input  logic [SEQ_W-1:0]         cam_seq_i,
  input  result_t                  cam_result_i,
  input  logic                     dispatch_valid_i,
  input  logic [SEQ_W-1:0]         dispatch_seq_i,
  input  logic [BANKS-1:0]         dispatch_mask_i,
  input  logic [BANKS-1:0]         bank_valid_i,
  input  bank_result_t [BANKS-1:0] bank_result_i,
  output logic [BANKS-1:0]         bank_pop_o,
  output logic                     result_valid_o,
  input  logic                     result_ready_i,
  output result_t                  result_o,
  output logic                     emit_o,
  output logic                     emit_generation_o
);

  localparam int unsigned ENTRIES = CFG.reorder_entries;
  localparam int unsigned COUNT_W = SEQ_W + 1;
  localparam int unsigned CANDIDATES = BANKS + 1;
  localparam int unsigned LEVELS = $clog2(CANDIDATES);
  // capture stage plus the tournament
  localparam int unsigned PIPELINE_STAGES = 1 + LEVELS;
  // two more than the pipeline to complete a key every cycle, because a credit returns the cycle
  // after its pop and the push takes a cycle
  localparam int unsigned OUTPUT_DEPTH = PIPELINE_STAGES + 2;
  localparam int unsigned OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);

  if (ENTRIES != (1 << SEQ_W)) begin : g_check_entries
    $error("the reorder buffer must have exactly one entry per seq value");
  end

  typedef struct packed {
    logic default_done;
    logic cam_done;
    logic dispatched;
  } flags_t;

  typedef struct packed {
    logic generation;
    cza_action_e default_action;
    result_t cam_result;
    logic [BANKS-1:0] bank_mask;
  } fields_t;

  typedef struct packed {
    flags_t flags;
    fields_t fields;
  } entry_t;

  typedef struct packed {
    logic alloc;
    logic [SEQ_W-1:0] alloc_seq;
    logic alloc_generation;
    logic default_valid;
    logic [SEQ_W-1:0] default_seq;
    cza_action_e default_action;
    logic cam_valid;
    logic [SEQ_W-1:0] cam_seq;
    result_t cam_result;
    logic dispatch_valid;
    logic [SEQ_W-1:0] dispatch_seq;
    logic [BANKS-1:0] dispatch_mask;
  } update_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic generation;
    cza_action_e default_action;
  } tag_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic generation;
    result_t result;
  } output_t;

  function automatic entry_t apply_update(input entry_t entry, input update_t update,
                                          input logic [SEQ_W-1:0] seq);
    entry_t updated;
    updated = entry;
    if (update.alloc && (update.alloc_seq == seq)) begin
      updated.flags = '0;
      updated.fields.generation = update.alloc_generation;
    end
    if (update.default_valid && (update.default_seq == seq)) begin
      updated.flags.default_done = 1'b1;
      updated.fields.default_action = update.default_action;
    end
    if (update.cam_valid && (update.cam_seq == seq)) begin
      updated.flags.cam_done = 1'b1;
      updated.fields.cam_result = update.cam_result;
    end
    if (update.dispatch_valid && (update.dispatch_seq == seq)) begin
      updated.flags.dispatched = 1'b1;
      updated.fields.bank_mask = update.dispatch_mask;
    end
    return updated;
  endfunction

  update_t update;

  logic [SEQ_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic free_q;

  flags_t entry_flags_q[ENTRIES];
  fields_t entry_fields_q[ENTRIES];
  entry_t entry_next[ENTRIES];

  logic [SEQ_W-1:0] head_seq_q;
  logic [SEQ_W-1:0] next_seq_q;
  logic [SEQ_W-1:0] after_seq_q;
  entry_t head_q;
  entry_t next_q;
  entry_t after_entry;

  logic banks_ready;
  logic room;
  logic complete;
  logic [OUTPUT_COUNT_W-1:0] credit_q;

  logic capture_valid_q;
  tag_t capture_tag_q;
  result_t [CANDIDATES-1:0] capture_result_q;

  logic best_valid;
  tag_t best_tag;
  result_t best_result;
  output_t resolved;

  output_t output_head;
  logic output_empty;
  logic output_full;
  logic [OUTPUT_COUNT_W-1:0] output_count;

  // this cycle's writes
  always_comb begin
    update.alloc = alloc_i;
    update.alloc_seq = tail_q;
    update.alloc_generation = alloc_generation_i;
    update.default_valid = default_valid_i;
    update.default_seq = default_seq_i;
    update.default_action = default_action_i;
    update.cam_valid = cam_valid_i;
    update.cam_seq = cam_seq_i;
    update.cam_result = cam_result_i;
    update.dispatch_valid = dispatch_valid_i;
    update.dispatch_seq = dispatch_seq_i;
    update.dispatch_mask = dispatch_mask_i;
  end

  // allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      count_q <= '0;
      free_q <= 1'b1;
    end else begin
      tail_q <= tail_q + SEQ_W'(alloc_i);
      count_q <= count_q + COUNT_W'(alloc_i) - COUNT_W'(complete);
      free_q <= complete || (32'(count_q) < ENTRIES - 1)
                || ((32'(count_q) == ENTRIES - 1) && !alloc_i);
    end
  end

  assign alloc_seq_o = tail_q;
  assign free_o = free_q;

  // entry array, where the flags of a freed entry are cleared to keep a prefetch of an
  // unallocated entry from showing stale completion
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      entry_next[i] = apply_update({entry_flags_q[i], entry_fields_q[i]}, update, SEQ_W'(i));
      if (complete && (head_seq_q == SEQ_W'(i))) begin
        entry_next[i].flags = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        entry_flags_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        entry_flags_q[i] <= entry_next[i].flags;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      entry_fields_q[i] <= entry_next[i].fields;
    end
  end

  // head and next head copies keep the entry read mux out of the completion check
  assign after_entry = {entry_flags_q[after_seq_q], entry_fields_q[after_seq_q]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_seq_q <= SEQ_W'(0);
      next_seq_q <= SEQ_W'(1);
      after_seq_q <= SEQ_W'(2);
      head_q <= '0;
      next_q <= '0;
    end else if (complete) begin
      head_seq_q <= next_seq_q;
      next_seq_q <= after_seq_q;
      after_seq_q <= after_seq_q + 1'b1;
      head_q <= apply_update(next_q, update, next_seq_q);
      next_q <= apply_update(after_entry, update, after_seq_q);
    end else begin
      head_q <= apply_update(head_q, update, head_seq_q);
      next_q <= apply_update(next_q, update, next_seq_q);
    end
  end

  // head completion
  assign banks_ready = ((head_q.fields.bank_mask & ~bank_valid_i) == '0);
  assign room = (credit_q != '0);
  assign complete = head_q.flags.default_done && head_q.flags.cam_done
                    && head_q.flags.dispatched && banks_ready && room;
  assign bank_pop_o = complete ? head_q.fields.bank_mask : '0;

  // one credit per result in the tournament or the output fifo
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= OUTPUT_COUNT_W'(OUTPUT_DEPTH);
    end else begin
      credit_q <= credit_q - OUTPUT_COUNT_W'(complete) + OUTPUT_COUNT_W'(emit_o);
    end
  end

  // capture the head results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= complete;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      capture_result_q[b] <= head_q.fields.bank_mask[b] ? bank_result_i[b].result : '0;
    end
    capture_result_q[BANKS] <= head_q.fields.cam_result;
    capture_tag_q.seq <= head_seq_q;
    capture_tag_q.generation <= head_q.fields.generation;
    capture_tag_q.default_action <= head_q.fields.default_action;
  end

  // tournament
  cza_max_tree #(
    .result_t(result_t),
    .tag_t(tag_t),
    .LEAVES(CANDIDATES)
  ) u_tournament (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(capture_valid_q),
    .in_tag_i(capture_tag_q),
    .in_result_i(capture_result_q),
    .out_valid_o(best_valid),
    .out_tag_o(best_tag),
    .out_result_o(best_result)
  );

  // miss takes the default
  always_comb begin
    resolved.seq = best_tag.seq;
    resolved.generation = best_tag.generation;
    resolved.result = best_result;
    if (!best_result.hit) begin
      resolved.result = '0;
      resolved.result.action = best_tag.default_action;
    end
  end

  // output buffer
  cza_fifo #(
    .data_t(output_t),
    .DEPTH(OUTPUT_DEPTH)
  ) u_output (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(best_valid),
    .push_data_i(resolved),
    .pop_i(emit_o),
    .pop_data_o(output_head),
    .empty_o(output_empty),
    .full_o(output_full),
    .count_o(output_count)
  );

  assign result_valid_o = !output_empty;
  assign result_o = output_head.result;
  assign emit_o = result_valid_o && result_ready_i;
  assign emit_generation_o = output_head.generation;

`ifndef SYNTHESIS
  logic [SEQ_W-1:0] expected_emit_seq_q;
  logic [OUTPUT_COUNT_W-1:0] in_flight_q;

  function automatic logic allocated(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] head,
                                     input logic [COUNT_W-1:0] count);
    logic [SEQ_W-1:0] offset;
    offset = seq - head;
    return ({1'b0, offset} < count);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_emit_seq_q <= '0;
      in_flight_q <= '0;
    end else begin
      expected_emit_seq_q <= expected_emit_seq_q + SEQ_W'(emit_o);
      in_flight_q <= in_flight_q + OUTPUT_COUNT_W'(complete) - OUTPUT_COUNT_W'(best_valid);
    end
  end

  alloc_when_free_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> free_o);

  free_exact_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_o == (32'(count_q) < ENTRIES));

  default_allocated_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    default_valid_i |-> allocated(default_seq_i, head_seq_q, count_q));

  cam_allocated_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cam_valid_i |-> allocated(cam_seq_i, head_seq_q, count_q));

  dispatch_allocated_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_i |-> allocated(dispatch_seq_i, head_seq_q, count_q));

  default_once_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    default_valid_i |-> !entry_flags_q[default_seq_i].default_done);

  cam_once_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cam_valid_i |-> !entry_flags_q[cam_seq_i].cam_done);

  dispatch_once_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_i |-> !entry_flags_q[dispatch_seq_i].dispatched);

  head_copy_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q != '0) |-> (head_q.flags == entry_flags_q[head_seq_q])
                        && (head_q.fields.generation == entry_fields_q[head_seq_q].generation));

  next_copy_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(count_q) >= 2) |-> (next_q.flags == entry_flags_q[next_seq_q])
                            && (next_q.fields.generation == entry_fields_q[next_seq_q].generation));

  free_head_clear_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == '0) |-> (head_q.flags == '0));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_assert
    bank_seq_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_q.flags.dispatched && head_q.fields.bank_mask[b] && bank_valid_i[b]
      |-> (bank_result_i[b].seq == head_seq_q));

    bank_pop_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_pop_o[b] |-> bank_valid_i[b]);
  end

  output_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_o |-> (output_head.seq == expected_emit_seq_q));

  output_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    best_valid |-> (!output_full || emit_o));

  output_credit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(credit_q) + 32'(output_count) + 32'(in_flight_q)) == OUTPUT_DEPTH);

  result_hold_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o));
`endif

endmodule
