module cza_bloom_harness
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_PROOF
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   key_valid_i,
  input  cza_key_t               key_i,
  input  logic                   emit_i,
  input  logic                   emit_generation_i,
  input  logic [CFG.banks-1:0]   issue_i,
  input  logic [CFG.cam_entries-1:0][1:0] cam_entry_valid_i,
  input  cza_cam_entry_t         cam_read_entry_i,
  input  logic [BANK_W-1:0]      watch_bank_i,
  input  logic [ROW_W-1:0]       watch_row_i,
  input  logic                   watch_slot_i,
  input  logic [1:0][BANK_W-1:0] witness_bank_i,
  input  logic [1:0][ROW_W-1:0]  witness_row_i,
  input  logic [1:0]             witness_slot_i
);

  localparam int unsigned TUPLES = CFG.tuples;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned ROWS = CFG.rows;
  localparam int unsigned CAM = CFG.cam_entries;
  localparam int unsigned WORDS = CFG.bloom_words;
  localparam int unsigned WITNESSES = 2;
  localparam int unsigned LOOKUP_STAGES = 5;
  localparam int unsigned POOL_W = 8;

  // the engine's own reset, taken for one cycle at the start
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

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

  // The initialisation walk is cut to finished with no writes, so the Bloom and counter arrays
  // keep their free initial contents, which are constrained below. Cleared arrays are one
  // of the allowed starts.
  always_comb begin
    assume (!u_update_engine.init_busy);
    assume (!u_update_engine.init_bloom_valid);
    assume (!u_update_engine.counter_clear_valid);
    assume (!u_update_engine.init_default_valid);
  end

  // lookup front: accept register, mask-and-hash and the Bloom filter. Keys are accepted
  // whenever offered, because credits and reorder entries only stop keys.
  logic accept_valid;
  cza_key_tag_t accept_tag;
  logic hash_valid;
  cza_key_tag_t hash_tag;
  logic [TUPLES-1:0][HASH_W-1:0] hash;
  logic bloom_valid;
  cza_key_tag_t bloom_tag;
  logic [TUPLES-1:0] positive;
  cza_bucket_pair_t [TUPLES-1:0] buckets;

  assign key_accept = key_valid_i && !init_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_valid <= 1'b0;
    end else begin
      accept_valid <= key_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_accept) begin
      accept_tag.seq <= '0;
      accept_tag.generation <= generation;
      accept_tag.key <= key_i;
    end
  end

  cza_mask_hash #(
    .CFG(CFG)
  ) u_mask_hash (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(accept_valid),
    .in_tag_i(accept_tag),
    .tuple_cfg_i(tuple_cfg),
    .out_valid_o(hash_valid),
    .out_tag_o(hash_tag),
    .out_hash_o(hash)
  );

  cza_bloom_filter #(
    .CFG(CFG)
  ) u_bloom_filter (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(hash_valid),
    .in_tag_i(hash_tag),
    .in_hash_i(hash),
    .out_valid_o(bloom_valid),
    .out_tag_o(bloom_tag),
    .out_positive_o(positive),
    .out_buckets_o(buckets),
    .write_valid_i(bloom_write_valid),
    .write_all_i(bloom_write_all),
    .write_i(bloom_write)
  );

  // Keys past the Bloom filter wait in a pool per generation until emitted. Emission is free
  // otherwise, which covers every order and delay of the dispatcher, banks and reorder.
  logic [1:0][POOL_W-1:0] pool_q;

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
        pool_q[g] <= pool_q[g] + POOL_W'(bloom_valid && (bloom_tag.generation == 1'(g)))
                     - POOL_W'(emit_i && (emit_generation_i == 1'(g)));
      end
    end
  end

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

  // hash a as a parity per bit, which the solver takes far better than the shift-and-xor loop
  typedef logic [HASH_A_W-1:0][KEY_W-1:0] columns_t;

  function automatic columns_t hash_a_columns();
    columns_t columns;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      for (int unsigned b = 0; b < HASH_A_W; b++) begin
        columns[b][i] = H3_MATRIX[i][b];
      end
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = hash_a_columns();

  function automatic logic [HASH_A_W-1:0] hash_a(input cza_key_t key,
                                                 input logic [TUPLE_W-1:0] tuple);
    logic [HASH_A_W-1:0] value;
    for (int unsigned b = 0; b < HASH_A_W; b++) begin
      value[b] = ^(key & COLUMNS[b]);
    end
    return value ^ H3_CONSTANTS[tuple][HASH_A_W-1:0];
  endfunction

  // the watched slot and two witness slots, held from the start
  logic [BANK_W-1:0] watch_bank_q;
  logic [ROW_W-1:0] watch_row_q;
  logic watch_slot_q;
  logic [1:0][BANK_W-1:0] witness_bank_q;
  logic [1:0][ROW_W-1:0] witness_row_q;
  logic [1:0] witness_slot_q;

  always_ff @(posedge clk_i) begin
    watch_bank_q <= watch_bank_i;
    watch_row_q <= watch_row_i;
    watch_slot_q <= watch_slot_i;
    witness_bank_q <= witness_bank_i;
    witness_row_q <= witness_row_i;
    witness_slot_q <= witness_slot_i;
  end

  always_comb begin
    assume (32'(watch_bank_i) < BANKS);
    assume (32'(watch_row_i) < ROWS);
    for (int unsigned k = 0; k < WITNESSES; k++) begin
      assume (32'(witness_bank_i[k]) < BANKS);
      assume (32'(witness_row_i[k]) < ROWS);
      assume ({witness_bank_i[k], witness_row_i[k], witness_slot_i[k]}
              != {watch_bank_i, watch_row_i, watch_slot_i});
    end
    assume ({witness_bank_i[0], witness_row_i[0], witness_slot_i[0]}
            != {witness_bank_i[1], witness_row_i[1], witness_slot_i[1]});
    if (started_q) begin
      assume (watch_bank_i == watch_bank_q);
      assume (watch_row_i == watch_row_q);
      assume (watch_slot_i == watch_slot_q);
      assume (witness_bank_i == witness_bank_q);
      assume (witness_row_i == witness_row_q);
      assume (witness_slot_i == witness_slot_q);
    end
  end

  function automatic logic [1:0] valid_at(input logic [BANK_W-1:0] bank,
                                          input logic [ROW_W-1:0] row, input logic slot);
    logic [1:0] valid;
    valid = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if ((32'(bank) == b) && (32'(row) == r) && (32'(slot) == s)) begin
            valid = slot_valid[b][r][s];
          end
        end
      end
    end
    return valid;
  endfunction

  function automatic cza_slot_t data_at(input logic [BANK_W-1:0] bank,
                                        input logic [ROW_W-1:0] row, input logic slot);
    cza_slot_t data;
    data = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if ((32'(bank) == b) && (32'(row) == r) && (32'(slot) == s)) begin
            data = slot_data[b][r][s];
          end
        end
      end
    end
    return data;
  endfunction

  logic [1:0] watch_valid;
  cza_slot_t watch_data;
  cza_bloom_index_t watch_index;
  logic watch_tuple_ok;
  logic [WITNESSES-1:0][1:0] witness_valid;
  cza_slot_t [WITNESSES-1:0] witness_data;
  cza_bloom_index_t [WITNESSES-1:0] witness_index;

  assign watch_valid = valid_at(watch_bank_i, watch_row_i, watch_slot_i);
  assign watch_data = data_at(watch_bank_i, watch_row_i, watch_slot_i);
  assign watch_index = cza_bloom_index(hash_a(watch_data.key, watch_data.tuple), WORDS);
  assign watch_tuple_ok = 32'(watch_data.tuple) < TUPLES;

  for (genvar k = 0; k < WITNESSES; k++) begin : g_witness
    assign witness_valid[k] = valid_at(witness_bank_i[k], witness_row_i[k], witness_slot_i[k]);
    assign witness_data[k] = data_at(witness_bank_i[k], witness_row_i[k], witness_slot_i[k]);
    assign witness_index[k] = cza_bloom_index(hash_a(witness_data[k].key, witness_data[k].tuple),
                                              WORDS);
  end

  // the watched slot's Bloom bits and counters, and the witnesses that name each bit
  logic [2:0][1:0] naming;
  logic [2:0][COUNTER_W-1:0] watch_counter;
  logic [2:0] watch_bit;

  always_comb begin
    for (int unsigned p = 0; p < 3; p++) begin
      naming[p] = '0;
      for (int unsigned k = 0; k < WITNESSES; k++) begin
        if ((witness_valid[k] != '0) && (witness_data[k].tuple == watch_data.tuple)
            && (witness_index[k].word == watch_index.word)
            && ((witness_index[k].position[0] == watch_index.position[p])
                || (witness_index[k].position[1] == watch_index.position[p])
                || (witness_index[k].position[2] == watch_index.position[p]))) begin
          naming[p] = naming[p] + 1'b1;
        end
      end
      watch_counter[p] = '0;
      watch_bit[p] = 1'b0;
      for (int unsigned t = 0; t < TUPLES; t++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          if ((32'(watch_data.tuple) == t) && (32'(watch_index.word) == w)) begin
            watch_counter[p] = counter_word[t][w][COUNTER_W*watch_index.position[p]+:COUNTER_W];
            watch_bit[p] = bloom_word[t][w][watch_index.position[p]];
          end
        end
      end
    end
  end

  // The start is a quiet engine over a table that meets the invariant at the watched slot:
  // each of its Bloom bits is set, and each counter is saturated or at least the number of
  // live slots of the tuple that name that bit. Only the watched slot and the two witness
  // slots are counted, so these starts include every table that meets the invariant.
  always_comb begin
    if (!started_q && (watch_valid != '0) && watch_tuple_ok) begin
      for (int unsigned p = 0; p < 3; p++) begin
        assume (watch_bit[p]);
        assume ((watch_counter[p] == '1) || (watch_counter[p] > COUNTER_W'(naming[p])));
      end
    end
  end

  // the tuple masks that each key was masked with, to the Bloom output
  cza_tuple_cfg_t [LOOKUP_STAGES-1:0][TUPLES-1:0] mask_cfg_q;

  always_ff @(posedge clk_i) begin
    mask_cfg_q[0] <= tuple_cfg;
    for (int unsigned i = 1; i < LOOKUP_STAGES; i++) begin
      mask_cfg_q[i] <= mask_cfg_q[i-1];
    end
  end

  logic check;

  assign check = bloom_valid && watch_valid[bloom_tag.generation] && watch_tuple_ok
                 && (watch_data.key
                     == cza_mask_key(bloom_tag.key, mask_cfg_q[LOOKUP_STAGES-1][watch_data.tuple]));

  // a Bloom bit has been cleared since the start
  logic cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= 1'b0;
    end else if (bloom_write_valid && ((bloom_write.mask & ~bloom_write.data) != '0)) begin
      cleared_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
`ifdef CZA_PROVE_BLOOM
      if (check) begin
        assert (positive[watch_data.tuple]);
      end
`endif
`ifdef CZA_COVER_BLOOM
      cover (check);
      cover (check && cleared_q);
`endif
    end
  end

endmodule
