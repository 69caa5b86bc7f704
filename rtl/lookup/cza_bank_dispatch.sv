module cza_bank_dispatch
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type key_tag_t = cza_pkg::cza_key_tag_t,
  parameter type probe_t = cza_pkg::cza_probe_t,
  parameter type bank_req_t = cza_pkg::cza_bank_req_t,
  localparam int unsigned TUPLES = CFG.tuples,
  localparam int unsigned BANKS = CFG.banks
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             in_valid_i,
  input  key_tag_t                         in_tag_i,
  input  logic [TUPLES-1:0]                in_positive_i,
  input  cza_bucket_pair_t [TUPLES-1:0]    in_buckets_i,
  input  cza_tuple_cfg_t [TUPLES-1:0]      tuple_cfg_i,
  output logic                             key_done_o,
  output logic                             dispatch_valid_o,
  output logic [SEQ_W-1:0]                 dispatch_seq_o,
  output logic [BANKS-1:0]                 dispatch_mask_o,
  output logic [BANKS-1:0]                 probe_valid_o,
  output probe_t [BANKS-1:0]               probe_o,
  input  logic [BANKS-1:0]                 bank_room_i,
  output logic [BANKS-1:0]                 update_valid_o,
  output bank_req_t [BANKS-1:0]            update_o,
  input  logic [BANKS-1:0]                 update_req_valid_i,
  input  bank_req_t [BANKS-1:0]            update_req_i,
  output logic [BANKS-1:0]                 update_req_ready_o
);

  localparam int unsigned HALF = BANKS / 2;
  localparam int unsigned CREDITS = KEY_CREDITS;
  localparam int unsigned STAGED = 2;
  localparam int unsigned BUFFER_KEYS = CREDITS - STAGED;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_KEYS + 1);
  localparam int unsigned INTERVAL = CFG.update_interval;
  localparam int unsigned TREE = 2 ** $clog2(TUPLES);
  localparam int unsigned LEVELS = 5;
  localparam int unsigned PENDING_W = 2;
  localparam logic [PENDING_W-1:0] PENDING_MANY = 2'd3;

  typedef logic [BANKS-1:0][TUPLES-1:0] bank_vector_t;
  typedef logic [BANKS-1:0][PENDING_W-1:0] bank_count_t;

  typedef struct packed {
    key_tag_t tag;
    logic [TUPLES-1:0] positive;
    cza_bucket_pair_t [TUPLES-1:0] buckets;
    bank_count_t pending;
  } key_entry_t;

  // the helpers take whole structs and read only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */

  // one-hot bank decode of every tuple and side
  function automatic bank_vector_t bank_probes(input logic [TUPLES-1:0] positive,
                                               input cza_bucket_pair_t [TUPLES-1:0] buckets);
    bank_vector_t probes;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned t = 0; t < TUPLES; t++) begin
        if (b < HALF) begin
          probes[b][t] = positive[t] && (buckets[t].left.bank == BANK_W'(b));
        end else begin
          probes[b][t] = positive[t] && (buckets[t].right.bank == BANK_W'(b));
        end
      end
    end
    return probes;
  endfunction

  // thermometer count of a vector, bit k set when more than k requests are set
  function automatic logic [LEVELS-1:0] count_levels(input logic [TUPLES-1:0] request);
    logic [TREE-1:0][LEVELS:0] node;
    logic [LEVELS:0] merged;
    for (int unsigned i = 0; i < TREE; i++) begin
      node[i] = {{LEVELS{1'b0}}, 1'b1};
      if (i < TUPLES) begin
        node[i][1] = request[i];
      end
    end
    for (int unsigned width = TREE; width > 1; width = width / 2) begin
      for (int unsigned i = 0; i < width / 2; i++) begin
        merged = '0;
        for (int unsigned k = 0; k <= LEVELS; k++) begin
          for (int unsigned j = 0; j <= k; j++) begin
            merged[k] = merged[k] | (node[2*i][j] & node[2*i+1][k-j]);
          end
        end
        node[i] = merged;
      end
    end
    return node[0][LEVELS:1];
  endfunction

  function automatic logic [PENDING_W-1:0] saturate_pending(input logic [LEVELS-1:0] levels);
    return levels[2] ? PENDING_MANY : (levels[1] ? 2'd2 : (levels[0] ? 2'd1 : 2'd0));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  key_entry_t in_entry;
  bank_vector_t in_probes;
  key_entry_t buffer_head;
  key_entry_t load_entry;
  key_entry_t staged_q [STAGED];
  key_tag_t current_tag;
  logic [1:0][TUPLES-1:0][ROW_W-1:0] current_rows;
  logic [STAGED-1:0] staged_valid_q;
  logic head_q;
  logic active;
  logic other_valid;
  logic tail;
  logic tail_free;
  logic bypass;
  logic buffer_push;
  logic buffer_pop;
  logic buffer_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // full and count feed only the checks
  logic buffer_full;
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load;
  logic done;
  bank_vector_t remaining_q;
  bank_vector_t remaining_d;
  bank_count_t pending_q;
  bank_count_t pending_d;
  bank_count_t pending_kept;
  bank_vector_t granted;
  logic [BANKS-1:0] more;
  logic [BANKS-1:0] bank_taken;
  logic [BANKS-1:0] mask_q;

  // input buffer
  // the per-bank probe counts are taken here, so a key can be done in its first cycle
  // without a population count in the dispatch loop
  assign in_probes = bank_probes(in_positive_i, in_buckets_i);

  always_comb begin
    in_entry.tag = in_tag_i;
    in_entry.positive = in_positive_i;
    in_entry.buckets = in_buckets_i;
    for (int unsigned b = 0; b < BANKS; b++) begin
      in_entry.pending[b] = saturate_pending(count_levels(in_probes[b]));
    end
  end

  assign bypass = in_valid_i && buffer_empty && tail_free;
  assign buffer_push = in_valid_i && !bypass;
  assign buffer_pop = !buffer_empty && tail_free;

  cza_fifo #(
    .data_t(key_entry_t),
    .DEPTH(BUFFER_KEYS)
  ) u_input_buffer (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(buffer_push),
    .push_data_i(in_entry),
    .pop_i(buffer_pop),
    .pop_data_o(buffer_head),
    .empty_o(buffer_empty),
    .full_o(buffer_full),
    .count_o(buffer_count)
  );

  // staged pair
  // the key in dispatch stays in its slot and only the head pointer moves when it is done,
  // because a late load enable on the whole key would not meet timing. the second slot is
  // one of the seven keys buffered ahead of dispatch
  assign active = staged_valid_q[head_q];
  assign other_valid = staged_valid_q[!head_q];
  assign current_tag = staged_q[head_q].tag;
  assign tail = active ? !head_q : head_q;
  assign tail_free = !staged_valid_q[tail];
  assign load = buffer_pop || bypass;
  assign load_entry = buffer_empty ? in_entry : buffer_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q <= '0;
      head_q <= 1'b0;
    end else begin
      if (load) begin
        staged_valid_q[tail] <= 1'b1;
      end
      if (done) begin
        staged_valid_q[head_q] <= 1'b0;
        head_q <= !head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      staged_q[tail] <= load_entry;
    end
  end

  // bucket rows of the key in dispatch, left half then right half
  always_comb begin
    for (int unsigned t = 0; t < TUPLES; t++) begin
      current_rows[0][t] = staged_q[head_q].buckets[t].left.row;
      current_rows[1][t] = staged_q[head_q].buckets[t].right.row;
    end
  end

  // remaining probes of the key in dispatch
  always_comb begin
    if (active && !done) begin
      remaining_d = remaining_q & ~granted;
      pending_d = pending_kept;
    end else if (active && other_valid) begin
      remaining_d = bank_probes(staged_q[!head_q].positive, staged_q[!head_q].buckets);
      pending_d = staged_q[!head_q].pending;
    end else if (load) begin
      remaining_d = bank_probes(load_entry.positive, load_entry.buckets);
      pending_d = load_entry.pending;
    end else begin
      remaining_d = '0;
      pending_d = '0;
    end
  end

  assign done = active && !(|more);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      pending_q <= '0;
      mask_q <= '0;
    end else begin
      remaining_q <= remaining_d;
      pending_q <= pending_d;
      mask_q <= done ? '0 : (mask_q | bank_taken);
    end
  end

  // key done and bank mask
  assign key_done_o = done;
  assign dispatch_valid_o = done;
  assign dispatch_seq_o = current_tag.seq;
  assign dispatch_mask_o = mask_q | bank_taken;

  // per bank: probe count and channel
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam bit RIGHT = (b >= HALF);

    logic [LEVELS-1:0] levels;

    assign levels = count_levels(remaining_q[b]);

    cza_dispatch_channel #(
      .CFG(CFG),
      .key_tag_t(key_tag_t),
      .probe_t(probe_t),
      .bank_req_t(bank_req_t)
    ) u_channel (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(active),
      .tag_i(current_tag),
      .rows_i(current_rows[RIGHT]),
      .tuple_cfg_i(tuple_cfg_i),
      .remaining_i(remaining_q[b]),
      .pending_i(pending_q[b]),
      .levels_i(levels),
      .granted_o(granted[b]),
      .pending_o(pending_kept[b]),
      .more_o(more[b]),
      .taken_o(bank_taken[b]),
      .bank_room_i(bank_room_i[b]),
      .probe_valid_o(probe_valid_o[b]),
      .probe_o(probe_o[b]),
      .update_req_valid_i(update_req_valid_i[b]),
      .update_req_i(update_req_i[b]),
      .update_req_ready_o(update_req_ready_o[b]),
      .update_valid_o(update_valid_o[b]),
      .update_o(update_o[b])
    );
  end

`ifndef SYNTHESIS
  // sizes the dispatch logic relies on
  if ((BANKS % 2) != 0 || TUPLES < 2 || INTERVAL < 2) begin : g_size_check
    $error("bank count must be even, tuples and update interval at least two");
  end

  logic [SEQ_W-1:0] last_seq_q;
  logic seq_seen_q;
  logic [$clog2(CREDITS + 2)-1:0] keys_held_q;
  logic [BANKS-1:0] closed_q;
  logic [BANKS-1:0] pushed_last;

  // model state for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seq_q <= '0;
      seq_seen_q <= 1'b0;
      keys_held_q <= '0;
      closed_q <= '0;
    end else begin
      if (dispatch_valid_o) begin
        last_seq_q <= dispatch_seq_o;
        seq_seen_q <= 1'b1;
      end
      keys_held_q <= keys_held_q + ($clog2(CREDITS + 2))'(in_valid_i)
                     - ($clog2(CREDITS + 2))'(key_done_o);
      closed_q <= done ? '0 : (closed_q | pushed_last);
    end
  end

  // input buffer and staged pair
  buffer_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    buffer_push |-> !buffer_full || buffer_pop);
  buffer_count_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(buffer_count) <= BUFFER_KEYS);
  staged_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    other_valid |-> active);
  buffer_drains_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !buffer_empty |-> active);
  credits_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(keys_held_q) <= CREDITS);

  // key done and dispatch order
  done_after_arrival_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_done_o |-> (keys_held_q != '0));
  dispatch_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_o && seq_seen_q |-> (dispatch_seq_o == last_seq_q + SEQ_W'(1)));
  idle_clear_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !active |-> (remaining_q == '0) && (pending_q == '0) && (mask_q == '0));

  for (genvar t = 0; t < TUPLES; t++) begin : g_tuple_check
    bucket_halves_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_positive_i[t] |->
      (32'(in_buckets_i[t].left.bank) < HALF) && (32'(in_buckets_i[t].right.bank) >= HALF)
      && (32'(in_buckets_i[t].right.bank) < BANKS));
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    assign pushed_last[b] = (g_bank[b].u_channel.push_first
                             && g_bank[b].u_channel.probe_first.last)
                            || (g_bank[b].u_channel.push_second
                                && g_bank[b].u_channel.probe_second.last);

    // saturated count against the vector
    pending_count_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(pending_q[b]) == (($countones(remaining_q[b]) > 3) ? 3 : $countones(remaining_q[b])));

    // one last probe per bank and key
    last_once_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (g_bank[b].u_channel.push_first || g_bank[b].u_channel.push_second) |-> !closed_q[b]);
    last_per_key_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      done |-> (dispatch_mask_o[b] == (closed_q[b] || pushed_last[b])));
  end
`endif

endmodule
