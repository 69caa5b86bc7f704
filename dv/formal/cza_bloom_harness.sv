module cza_bloom_harness
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_PROOF
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   key_valid_i,
  input  logic                   emit_i,
  input  logic                   emit_generation_i,
  input  logic [CFG.banks-1:0]   issue_i,
  input  logic [CFG.cam_entries-1:0][1:0] cam_entry_valid_i,
  input  cza_cam_entry_t         cam_read_entry_i,
  input  logic [CFG.banks*2-1:0][HASH_A_W-1:0] watch_hash_i,
  input  logic [1:0]             start_valid_i [CFG.banks][CFG.rows][2],
  input  cza_slot_t              start_data_i [CFG.banks][CFG.rows][2],
  input  logic [HASH_A_W-1:0]    start_hash_i [CFG.banks][CFG.rows][2]
);

  localparam int unsigned TUPLES = CFG.tuples;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned ROWS = CFG.rows;
  localparam int unsigned CAM = CFG.cam_entries;
  localparam int unsigned WORDS = CFG.bloom_words;
  localparam int unsigned SLOTS = BANKS * ROWS * 2;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned HISTORY = 4;
  localparam int unsigned POOL_W = 8;

  // reset for one cycle at the start
  logic started_q;

  cza_formal_reset u_reset (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_o(started_q)
  );

  // engine
  logic generation;
  logic init_busy;
  cza_tuple_cfg_t [TUPLES-1:0] tuple_cfg;
  logic bloom_write_valid;
  logic bloom_write_all;
  cza_bloom_write_t bloom_write;
  logic default_write_valid;
  cza_default_write_t default_write;
  logic cam_write_valid;
  cza_cam_write_t cam_write;
  logic [CAM_W-1:0] cam_read_index;
  logic [BANKS-1:0] bank_req_valid;
  cza_bank_req_t [BANKS-1:0] bank_req;
  logic [BANKS-1:0] bank_req_ready;
  logic [BANKS-1:0] bank_rsp_valid;
  cza_bank_rsp_t [BANKS-1:0] bank_rsp;
  cza_axil_rsp_t axil_rsp;
  logic key_accept;
  logic emit;

  cza_update_engine #(
    .CFG(CFG)
  ) u_update_engine (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axil_req_i('0),
    .axil_rsp_o(axil_rsp),
    .key_accept_i(key_accept),
    .key_accept_generation_i(generation),
    .key_emit_i(emit),
    .key_emit_generation_i(emit_generation_i),
    .generation_o(generation),
    .init_busy_o(init_busy),
    .tuple_cfg_o(tuple_cfg),
    .bloom_write_valid_o(bloom_write_valid),
    .bloom_write_all_o(bloom_write_all),
    .bloom_write_o(bloom_write),
    .default_write_valid_o(default_write_valid),
    .default_write_o(default_write),
    .cam_write_valid_o(cam_write_valid),
    .cam_write_o(cam_write),
    .cam_entry_valid_i(cam_entry_valid_i),
    .cam_read_index_o(cam_read_index),
    .cam_read_entry_i(cam_read_entry_i),
    .bank_req_valid_o(bank_req_valid),
    .bank_req_o(bank_req),
    .bank_req_ready_i(bank_req_ready),
    .bank_rsp_valid_i(bank_rsp_valid),
    .bank_rsp_i(bank_rsp),
    .count_events_i('0)
  );

  // The command processor's command input and response ready are cut, so any command
  // sequence arrives at any time, malformed ones included. The CAM's valid bits and read
  // entry are free inputs, because the CAM holds no Bloom state.
  //
  // The initialisation walk is cut to finished with no writes, so the Bloom and counter arrays
  // keep their free initial contents, which are constrained below. Cleared arrays are one
  // of the allowed starts.
  always_comb begin
    assume (!u_update_engine.init_busy);
    assume (!u_update_engine.init_bloom_valid);
    assume (!u_update_engine.counter_clear_valid);
    assume (!u_update_engine.init_default_valid);
  end

  // Keys are accepted whenever offered, because credits and reorder entries only stop keys,
  // and each is stamped with the active generation. A key can be emitted at any time after its
  // acceptance, which covers every delay of the lookup pipeline.
  logic [1:0][POOL_W-1:0] pool_q;

  assign key_accept = key_valid_i && !init_busy;
  assign emit = emit_i;

  always_comb begin
    if (emit_i) begin
      assume (pool_q[emit_generation_i] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_q <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        pool_q[g] <= pool_q[g] + POOL_W'(key_accept && (generation == 1'(g)))
                     - POOL_W'(emit_i && (emit_generation_i == 1'(g)));
      end
    end
  end

  // The Bloom arrays take the engine's writes and no lookups. A lookup reads its word at least
  // one cycle after its acceptance, so bits that stay set while its generation is active or
  // has keys in flight are seen by every key of that generation.
  logic bloom_valid;
  cza_key_tag_t bloom_tag;
  logic [TUPLES-1:0] positive;
  cza_bucket_pair_t [TUPLES-1:0] buckets;

  cza_bloom_filter #(
    .CFG(CFG)
  ) u_bloom_filter (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(1'b0),
    .in_tag_i('0),
    .in_hash_i('0),
    .out_valid_o(bloom_valid),
    .out_tag_o(bloom_tag),
    .out_positive_o(positive),
    .out_buckets_o(buckets),
    .write_valid_i(bloom_write_valid),
    .write_all_i(bloom_write_all),
    .write_i(bloom_write)
  );

  // Update slot of each bank, as in the dispatcher but issued at any free time, which covers
  // every window and probe load.
  logic [BANKS-1:0] slot_valid_q;
  cza_bank_req_t [BANKS-1:0] slot_q;
  logic [BANKS-1:0] update_valid_q;
  cza_bank_req_t [BANKS-1:0] update_q;
  logic [BANKS-1:0] issue;

  assign bank_req_ready = ~slot_valid_q;
  assign issue = slot_valid_q & issue_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      update_valid_q <= '0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~issue) | (bank_req_valid & ~slot_valid_q);
      update_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BANKS; b++) begin
      if (bank_req_valid[b] && !slot_valid_q[b]) begin
        slot_q[b] <= bank_req[b];
      end
      if (issue[b]) begin
        update_q[b] <= slot_q[b];
      end
    end
  end

  // The banks are never reset, so their valid bits and slot contents start free. Their
  // update pipeline starts empty, which the reset would otherwise give.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic room;
    logic result_valid;
    cza_bank_result_t result;
    logic match_valid;
    logic match;

    cza_entry_compare #(
      .CFG(CFG)
    ) u_entry_compare (
      .clk_i(clk_i),
      .rst_ni(1'b1),
      .probe_valid_i(1'b0),
      .probe_i('0),
      .room_o(room),
      .update_valid_i(update_valid_q[b]),
      .update_i(update_q[b]),
      .update_rsp_valid_o(bank_rsp_valid[b]),
      .update_rsp_o(bank_rsp[b]),
      .result_valid_o(result_valid),
      .result_o(result),
      .result_pop_i(1'b0),
      .probe_match_valid_o(match_valid),
      .probe_match_o(match)
    );

    always_comb begin
      if (!started_q) begin
        assume (!u_entry_compare.compare_update_q);
        assume (!u_entry_compare.pick_update_q);
        assume (!u_entry_compare.response_valid_q);
      end
    end
  end

  // every slot and its contents
  logic [1:0] slot_valid [BANKS][ROWS][2];
  cza_slot_t slot_data [BANKS][ROWS][2];

  for (genvar b = 0; b < BANKS; b++) begin : g_slot_bank
    for (genvar r = 0; r < ROWS; r++) begin : g_slot_row
      for (genvar s = 0; s < 2; s++) begin : g_slot
        assign slot_valid[b][r][s] = g_bank[b].u_entry_compare.valid_q[r][s];
        assign slot_data[b][r][s] = g_bank[b].u_entry_compare.g_slot[s].u_slot_ram.g_model.memory[r];
      end
    end
  end

  // Bloom words and counter words
  logic [BLOOM_BITS-1:0] bloom_word [TUPLES][WORDS];
  logic [BLOOM_BITS*COUNTER_W-1:0] counter_word [TUPLES][WORDS];

  for (genvar t = 0; t < TUPLES; t++) begin : g_array_tuple
    for (genvar w = 0; w < WORDS; w++) begin : g_array_word
      assign bloom_word[t][w] = u_bloom_filter.g_tuple[t].u_bloom_ram.g_model.memory[w];
      assign counter_word[t][w] =
        u_update_engine.u_counters.g_tuple[t].u_counters.g_model.memory[w];
    end
  end

  // The start table is copied into inputs held constant, so the invariant below is worked out
  // once for the whole trace instead of once per cycle.
  logic [1:0] start_valid_q [BANKS][ROWS][2];
  cza_slot_t start_data_q [BANKS][ROWS][2];

  always_ff @(posedge clk_i) begin
    start_valid_q <= start_valid_i;
    start_data_q <= start_data_i;
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (started_q) begin
            assume (start_valid_i[b][r][s] == start_valid_q[b][r][s]);
            assume (start_data_i[b][r][s] == start_data_q[b][r][s]);
          end else begin
            assume (start_valid_i[b][r][s] == slot_valid[b][r][s]);
            assume (start_data_i[b][r][s] == slot_data[b][r][s]);
          end
        end
      end
    end
  end

  // The command processor's hash unit is cut, and the hash becomes an arbitrary function:
  // two applications to one masked key and tuple agree whenever the property can depend on
  // it. That covers H3, and it spares the solver from proving two xor networks equal. Hash a
  // of every stored key at the start is a free constant, equal for equal keys.
  logic [HASH_A_W-1:0] start_hash_q [BANKS][ROWS][2];

  always_ff @(posedge clk_i) begin
    start_hash_q <= start_hash_i;
  end

  function automatic logic same_rule(input cza_key_t key_a, input logic [TUPLE_W-1:0] tuple_a,
                                     input cza_key_t key_b, input logic [TUPLE_W-1:0] tuple_b);
    return (key_a == key_b) && (tuple_a == tuple_b);
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (started_q) begin
            assume (start_hash_i[b][r][s] == start_hash_q[b][r][s]);
          end
          for (int unsigned b2 = 0; b2 < BANKS; b2++) begin
            for (int unsigned r2 = 0; r2 < ROWS; r2++) begin
              for (int unsigned s2 = 0; s2 < 2; s2++) begin
                if (!started_q && ((b2 * ROWS + r2) * 2 + s2 > (b * ROWS + r) * 2 + s)
                    && same_rule(start_data_i[b][r][s].key, start_data_i[b][r][s].tuple,
                                 start_data_i[b2][r2][s2].key, start_data_i[b2][r2][s2].tuple)) begin
                  assume (start_hash_i[b][r][s] == start_hash_i[b2][r2][s2]);
                end
              end
            end
          end
        end
      end
    end
  end

  cza_bloom_index_t start_index [BANKS][ROWS][2];

  for (genvar b = 0; b < BANKS; b++) begin : g_start_bank
    for (genvar r = 0; r < ROWS; r++) begin : g_start_row
      for (genvar s = 0; s < 2; s++) begin : g_start_slot
        assign start_index[b][r][s] = cza_bloom_index(start_hash_i[b][r][s], WORDS);
      end
    end
  end

  // the processor's hash applications, the last few distinct ones kept
  cza_key_t command_key;
  logic [TUPLE_W-1:0] command_tuple;
  logic [HASH_W-1:0] command_hash;
  cza_key_t [HISTORY-1:0] history_key_q;
  logic [HISTORY-1:0][TUPLE_W-1:0] history_tuple_q;
  logic [HISTORY-1:0][HASH_W-1:0] history_hash_q;
  logic [HISTORY-1:0] history_valid_q;
  logic history_push;

  assign command_key = u_update_engine.u_processor.u_table_update.masked_key;
  assign command_tuple = u_update_engine.u_processor.u_table_update.hash_tuple;
  assign command_hash = u_update_engine.u_processor.u_table_update.hash;
  assign history_push = !history_valid_q[0]
                        || !same_rule(command_key, command_tuple, history_key_q[0], history_tuple_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else if (history_push) begin
      history_valid_q <= {history_valid_q[HISTORY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (history_push) begin
      history_key_q <= {history_key_q[HISTORY-2:0], command_key};
      history_tuple_q <= {history_tuple_q[HISTORY-2:0], command_tuple};
      history_hash_q <= {history_hash_q[HISTORY-2:0], command_hash};
    end
  end

  // The processor reads its hash only after the key and tuple have been held for the unit's
  // two stages, so tying the output to the present input matches the unit at that read.
  function automatic logic agrees(input cza_key_t key, input logic [TUPLE_W-1:0] tuple,
                                  input logic [HASH_W-1:0] value, input logic check_b);
    logic result;
    result = 1'b1;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (same_rule(key, tuple, start_data_i[b][r][s].key, start_data_i[b][r][s].tuple)
              && (value[HASH_A_W-1:0] != start_hash_i[b][r][s])) begin
            result = 1'b0;
          end
        end
      end
    end
    for (int unsigned m = 0; m < HISTORY; m++) begin
      if (history_valid_q[m] && same_rule(key, tuple, history_key_q[m], history_tuple_q[m])
          && ((value[HASH_A_W-1:0] != history_hash_q[m][HASH_A_W-1:0])
              || (check_b && (value != history_hash_q[m])))) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  always_comb begin
    assume (agrees(command_key, command_tuple, command_hash, 1'b1));
  end

  // One Bloom bit is watched, bit 0 of word 0 of tuple 0. The hash is free, and the arrays
  // treat every tuple, word and bit alike, so it stands for every bit.
  function automatic logic names_watched(input logic [TUPLE_W-1:0] tuple,
                                         input cza_bloom_index_t index);
    return (tuple == '0) && (index.word == '0)
           && ((index.position[0] == '0) || (index.position[1] == '0)
               || (index.position[2] == '0));
  endfunction

  logic watched_bit;
  logic [COUNTER_W-1:0] watched_counter;
  logic [SLOT_COUNT_W-1:0] naming;

  assign watched_bit = bloom_word[0][0][0];
  assign watched_counter = counter_word[0][0][COUNTER_W-1:0];

  // The start is a quiet engine over any table that meets the invariant at the watched bit:
  // it is set if a live slot names it, and its counter is saturated or at least the number of
  // live slots that name it. Every other bit and counter is free.
  always_comb begin
    naming = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if ((start_valid_i[b][r][s] != '0)
              && names_watched(start_data_i[b][r][s].tuple, start_index[b][r][s])) begin
            naming = naming + 1'b1;
          end
        end
      end
    end
    if (!started_q) begin
      if (naming != '0) begin
        assume (watched_bit);
      end
      assume ((watched_counter == '1) || (SLOT_COUNT_W'(watched_counter) >= naming));
    end
  end

  // Row 0 of every bank and slot is checked. Rows are picked only by hash b, which is free
  // here, so row 0 stands for every row, while banks and slots differ in placement order.
  localparam int unsigned WATCHED = BANKS * 2;

  logic [1:0] needed;
  logic [WATCHED-1:0] watch_reached;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      needed[g] = (generation == 1'(g)) || (pool_q[g] != '0);
    end
  end

  for (genvar k = 0; k < WATCHED; k++) begin : g_watch
    localparam int unsigned BANK = k / 2;
    localparam int unsigned SLOT = k % 2;

    logic [1:0] valid;
    cza_slot_t data;

    assign valid = slot_valid[BANK][0][SLOT];
    assign data = slot_data[BANK][0][SLOT];

    // hash a of the present contents, from the same function
    always_comb begin
      assume (agrees(data.key, data.tuple, HASH_W'(watch_hash_i[k]), 1'b0));
    end

    assign watch_reached[k] = ((valid & needed) != '0)
                              && names_watched(data.tuple, cza_bloom_index(watch_hash_i[k], WORDS));
  end

  // the watched bit has been cleared by a counter reaching zero
  logic cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= 1'b0;
    end else if (bloom_write_valid && !bloom_write_all && (bloom_write.tuple == '0)
                 && (bloom_write.word == '0) && bloom_write.mask[0] && !bloom_write.data[0]) begin
      cleared_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
`ifdef CZA_PROVE_BLOOM
      if (watch_reached != '0) begin
        assert (watched_bit);
      end
`endif
`ifdef CZA_COVER_BLOOM
      cover (watch_reached[0] && (pool_q != '0));
      cover (watch_reached[WATCHED-1]);
      cover (cleared_q);
`endif
    end
  end

endmodule
