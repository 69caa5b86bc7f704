module cza_bloom_datapath_harness
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_PROOF
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              op_valid_i,
  input  logic                              op_increment_i,
  input  logic [TUPLE_W-1:0]                op_tuple_i,
  input  cza_bloom_index_t                  op_index_i,
  input  logic                              read_valid_i,
  input  logic [CFG.tuples-1:0][HASH_W-1:0] read_hash_i
);

  localparam int unsigned TUPLES = CFG.tuples;
  localparam int unsigned WORDS = CFG.bloom_words;
  localparam int unsigned LIVE_W = 5;
  localparam logic [LIVE_W-1:0] MANY = LIVE_W'(16);

  typedef logic [COUNTER_W-1:0] counter_t;

  localparam counter_t COUNTER_MAX = '1;

  // counter state encoding of cza_bloom_counters
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_SELECT = 3'd2;
  localparam logic [2:0] STATE_UPDATE = 3'd3;
  localparam logic [2:0] STATE_WRITE = 3'd4;

  // reset for one cycle at the start
  logic started_q;

  cza_formal_reset u_reset (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_o(started_q)
  );

  // Counters and filter are joined as in the update engine once the initialisation walk has
  // finished, so the walk's clears and all-tuple writes are not driven here.
  logic op_ready;
  logic op_done;
  logic op_take;
  logic bloom_write_valid;
  cza_bloom_write_t bloom_write;

  assign op_take = op_valid_i && op_ready;

  cza_bloom_counters #(
    .CFG(CFG)
  ) u_counters (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_valid_i(1'b0),
    .clear_word_i('0),
    .op_valid_i(op_valid_i),
    .op_ready_o(op_ready),
    .op_increment_i(op_increment_i),
    .op_tuple_i(op_tuple_i),
    .op_index_i(op_index_i),
    .op_done_o(op_done),
    .bloom_write_valid_o(bloom_write_valid),
    .bloom_write_o(bloom_write)
  );

  logic out_valid;
  cza_key_tag_t out_tag;
  logic [TUPLES-1:0] out_positive;
  cza_bucket_pair_t [TUPLES-1:0] out_buckets;

  cza_bloom_filter #(
    .CFG(CFG)
  ) u_bloom_filter (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(read_valid_i),
    .in_tag_i('0),
    .in_hash_i(read_hash_i),
    .out_valid_o(out_valid),
    .out_tag_o(out_tag),
    .out_positive_o(out_positive),
    .out_buckets_o(out_buckets),
    .write_valid_i(bloom_write_valid),
    .write_all_i(1'b0),
    .write_i(bloom_write)
  );

  // operations on any tuple, word and three distinct bits, a superset of what hash a gives
  always_comb begin
    if (op_valid_i) begin
      assume (32'(op_tuple_i) < TUPLES);
      assume (32'(op_index_i.word) < WORDS);
      assume (op_index_i.position[0] != op_index_i.position[1]);
      assume (op_index_i.position[0] != op_index_i.position[2]);
      assume (op_index_i.position[1] != op_index_i.position[2]);
    end
  end

  // The watched index is bits 0, 1 and 2 of word 0 of tuple 0, which hash a of zero names.
  // Both units treat every tuple, word and bit position alike and the operations are free,
  // so any other index is the same check under a renaming.
  localparam cza_bloom_index_t WATCH_INDEX = cza_bloom_index('0, WORDS);

  function automatic logic names_word(input logic [TUPLE_W-1:0] tuple, input logic [WORD_W-1:0] word);
    return (tuple == '0) && (word == '0);
  endfunction

  function automatic counter_t counter_next(input counter_t value, input logic increment);
    if (value == COUNTER_MAX) begin
      return COUNTER_MAX;
    end else if (increment) begin
      return value + 1'b1;
    end else if (value == '0) begin
      return '0;
    end else begin
      return value - 1'b1;
    end
  endfunction

  // watched words
  logic [BLOOM_BITS-1:0] watched_bloom_word;
  logic [BLOOM_BITS*COUNTER_W-1:0] watched_counter_word;
  logic [BLOOM_BITS*COUNTER_W-1:0] watched_read_word;

  assign watched_bloom_word = u_bloom_filter.g_tuple[0].u_bloom_ram.g_model.memory[0];
  assign watched_counter_word = u_counters.g_tuple[0].u_counters.g_model.memory[0];
  assign watched_read_word = u_counters.read_data[0];

  // write request registered in the filter
  logic held_write_valid;
  cza_bloom_write_t held_write;

  assign held_write_valid = u_bloom_filter.write_valid_q;
  assign held_write = u_bloom_filter.write_q;

  always_comb begin
    if (started_q && rst_ni && held_write_valid) begin
      assert (!u_bloom_filter.write_all_q);
    end
  end

  // counter operation under way
  logic [2:0] state;
  logic busy;
  logic op_increment;
  logic [TUPLE_W-1:0] op_tuple;
  cza_bloom_index_t op_held;

  assign state = u_counters.state_q;
  assign busy = (state != STATE_IDLE);
  assign op_increment = u_counters.increment_q;
  assign op_tuple = u_counters.tuple_q;
  assign op_held = u_counters.index_q;

  // the held operation stays in range
  always_comb begin
    if (started_q && rst_ni && (busy || op_done)) begin
      assert ((32'(op_tuple) < TUPLES) && (32'(op_held.word) < WORDS));
      assert ((op_held.position[0] != op_held.position[1])
              && (op_held.position[0] != op_held.position[2])
              && (op_held.position[1] != op_held.position[2]));
    end
  end

  // Each watched bit keeps the number of live entries that name it. An entry is live from the
  // cycle after its increment is done until its decrement is taken. A count of 16 stands for
  // 16 or more and no longer moves, because the counter must then be saturated.
  logic [2:0][LIVE_W-1:0] live_q;
  logic [2:0] live;

  for (genvar k = 0; k < 3; k++) begin : g_watch
    localparam logic [BIT_W-1:0] POSITION = WATCH_INDEX.position[k];

    logic named_take;
    logic named_held;
    logic added;
    logic removed;
    logic [1:0] slot;
    counter_t counter;
    counter_t counter_target;
    logic [LIVE_W-1:0] live_target;
    logic bit_now;
    logic bit_landed;
    logic bit_final;

    assign named_take = names_word(op_tuple_i, op_index_i.word)
                        && ((op_index_i.position[0] == POSITION) || (op_index_i.position[1] == POSITION)
                            || (op_index_i.position[2] == POSITION));
    assign named_held = names_word(op_tuple, op_held.word)
                        && ((op_held.position[0] == POSITION) || (op_held.position[1] == POSITION)
                            || (op_held.position[2] == POSITION));
    assign slot = (op_held.position[0] == POSITION) ? 2'd0
                  : (op_held.position[1] == POSITION) ? 2'd1 : 2'd2;
    assign added = op_done && op_increment && named_held;
    assign removed = op_take && !op_increment_i && named_take;

    // a decrement follows the increment of its own entry
    always_comb begin
      if (op_take && !op_increment_i && named_take) begin
        assume (live_q[k] != '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && (live_q[k] != MANY)) begin
        live_q[k] <= live_q[k] + LIVE_W'(added) - LIVE_W'(removed);
      end
    end

    assign live[k] = (live_q[k] != '0);

    assign counter = watched_counter_word[COUNTER_W*POSITION+:COUNTER_W];
    assign bit_now = watched_bloom_word[POSITION];

    // the counter and live count once the operation under way has finished
    assign counter_target = (busy && named_held) ? counter_next(counter, op_increment) : counter;
    assign live_target = ((live_q[k] != MANY) && ((busy && named_held && op_increment) || added))
                         ? live_q[k] + 1'b1 : live_q[k];

    // the bit once the request registered in the filter and then the one at its input land
    assign bit_landed = (held_write_valid && names_word(held_write.tuple, held_write.word)
                         && held_write.mask[POSITION]) ? held_write.data[POSITION] : bit_now;
    assign bit_final = (bloom_write_valid && names_word(bloom_write.tuple, bloom_write.word)
                        && bloom_write.mask[POSITION]) ? bloom_write.data[POSITION] : bit_landed;

    // any start that meets the invariants
    always_comb begin
      if (!started_q) begin
        assume (live_q[k] <= MANY);
        assume ((counter == COUNTER_MAX) || ({1'b0, counter} >= live_q[k]));
        if (counter != '0) begin
          assume (bit_now);
        end
      end
    end

`ifndef CZA_COVER_BLOOM
    // invariants
    always_comb begin
      if (started_q && rst_ni) begin
        assert (live_q[k] <= MANY);
        assert ((counter_target == COUNTER_MAX) || ({1'b0, counter_target} >= live_target));
        if (counter != '0) begin
          assert (bit_final);
        end
        if (live_q[k] != '0) begin
          assert (bit_landed);
        end
        if ((state == STATE_SELECT) && names_word(op_tuple, op_held.word)) begin
          assert (watched_read_word[COUNTER_W*POSITION+:COUNTER_W] == counter);
        end
        if (((state == STATE_UPDATE) || (state == STATE_WRITE)) && names_word(op_tuple, op_held.word)) begin
          assert (u_counters.word_q[COUNTER_W*POSITION+:COUNTER_W] == counter);
        end
        if ((state == STATE_WRITE) && named_held) begin
          assert (u_counters.counter_q[slot] == counter_next(counter, op_increment));
          assert (u_counters.bloom_mask_q[POSITION] == (op_increment || (counter == counter_t'(1))));
        end
      end
    end
`endif
  end

  // read of the watched index with all three bits live
  logic read_watched;
  logic [1:0] check_q;

  assign read_watched = read_valid_i
                        && (cza_bloom_index(read_hash_i[0][HASH_A_W-1:0], WORDS) == WATCH_INDEX)
                        && (live == 3'b111);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
    end else begin
      check_q <= {check_q[0], read_watched};
    end
  end

  // A read of the watched index started while all three bits are live is reported positive.
  // The prove tasks close this by k-induction, so it holds in every reachable cycle of the
  // proof and shipped builds, with no depth limit. When an entry is live is the update
  // engine's side of the contract, and it is not checked here.
  always_comb begin
    if (started_q && rst_ni) begin
`ifndef CZA_COVER_BLOOM
      if (check_q[1]) begin
        assert (out_valid && out_positive[0]);
      end
      if (u_counters.op_ready_q) begin
        assert (!busy);
      end
`else
      cover (check_q[1] && (live_q[0] == LIVE_W'(1)));
      cover (check_q[1] && u_bloom_filter.collision_q[0]);
      cover ((state == STATE_WRITE) && g_watch[0].named_held && op_increment
             && (g_watch[0].counter == COUNTER_MAX - 1'b1));
      cover ((state == STATE_WRITE) && g_watch[0].named_held && !op_increment
             && (g_watch[0].counter == COUNTER_MAX) && (live_q[0] == MANY));
      cover ((state == STATE_WRITE) && g_watch[0].named_held && !op_increment
             && (g_watch[0].counter == counter_t'(1)));
`endif
    end
  end

endmodule
