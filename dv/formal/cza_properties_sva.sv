module cza_properties_sva
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  localparam int unsigned TUPLES = CFG.tuples,
  localparam int unsigned BANKS = CFG.banks
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          key_accept_i,
  input logic [SEQ_W-1:0]              accept_seq_i,
  input logic                          accept_generation_i,
  input logic [BANKS-1:0]              probe_valid_i,
  input cza_probe_t [BANKS-1:0]        probe_i,
  input logic                          bloom_valid_i,
  input cza_key_tag_t                  bloom_tag_i,
  input logic [TUPLES-1:0]             positive_i,
  input cza_bucket_pair_t [TUPLES-1:0] buckets_i,
  input cza_tuple_cfg_t [TUPLES-1:0]   tuple_cfg_i,
  input logic [BANKS-1:0]              update_valid_i,
  input cza_bank_req_t [BANKS-1:0]     update_i,
  input logic                          generation_i,
  input logic                          bloom_write_valid_i,
  input logic                          bloom_write_all_i,
  input cza_bloom_write_t              bloom_write_i,
  input logic                          result_valid_i,
  input logic                          result_ready_i,
  input logic                          emit_i,
  input logic [SEQ_W-1:0]              emit_seq_i
);

  localparam int unsigned ROWS = CFG.rows;
  localparam int unsigned WORDS = CFG.bloom_words;
  localparam int unsigned ENTRIES = CFG.reorder_entries;
  localparam int unsigned COUNT_W = 32;

  // a key can send one probe per tuple to one bank, and the 64-cycle bound is promised for any
  // key stream only where the queueing bound stays below it
  localparam int unsigned QUEUE_WORK = CFG.queue_depth + 1 + 8 * TUPLES;
  localparam int unsigned QUEUE_BOUND = 7 + (16 * QUEUE_WORK + 14) / 15 + 12;
  localparam int unsigned LATENCY_BOUND = (QUEUE_BOUND > 64) ? QUEUE_BOUND : 64;

  // accepted and emitted keys
  logic [COUNT_W-1:0] accepted_q;
  logic [COUNT_W-1:0] emitted_q;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] cycle_q;
  logic [COUNT_W-1:0] accept_cycle_q [ENTRIES];
  logic accept_generation_q [ENTRIES];
  logic [COUNT_W-1:0] oldest_age;
  logic stalled_q;

  assign in_flight = accepted_q - emitted_q;
  assign oldest_age = cycle_q - accept_cycle_q[SEQ_W'(emitted_q)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      emitted_q <= '0;
      cycle_q <= '0;
      stalled_q <= 1'b0;
    end else begin
      accepted_q <= accepted_q + COUNT_W'(key_accept_i);
      emitted_q <= emitted_q + COUNT_W'(emit_i);
      cycle_q <= cycle_q + 1'b1;
      if (result_valid_i && !result_ready_i) begin
        stalled_q <= 1'b1;
      end else if (in_flight == '0) begin
        stalled_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_accept_i) begin
      accept_cycle_q[accept_seq_i] <= cycle_q;
      accept_generation_q[accept_seq_i] <= accept_generation_i;
    end
  end

  // slot shadow from the update accesses at the bank port
  logic [1:0] slot_valid_q [BANKS][ROWS][2];
  logic [TUPLE_W-1:0] slot_tuple_q [BANKS][ROWS][2];
  cza_key_t slot_key_q [BANKS][ROWS][2];
  cza_bloom_index_t slot_index_q [BANKS][ROWS][2];
  logic [TUPLES-1:0] bloom_missed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          slot_valid_q[b][r][0] <= '0;
          slot_valid_q[b][r][1] <= '0;
        end
      end
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (update_valid_i[b]) begin
          unique case (update_i[b].op)
            BANK_OP_WRITE, BANK_OP_VALID_WRITE: begin
              slot_valid_q[b][update_i[b].row][update_i[b].slot] <= update_i[b].valid;
            end
            BANK_OP_SETTLE: begin
              slot_valid_q[b][update_i[b].row][update_i[b].slot]
                <= {2{slot_valid_q[b][update_i[b].row][update_i[b].slot][update_i[b].generation]}};
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (update_valid_i[b] && (update_i[b].op == BANK_OP_WRITE)) begin
        slot_tuple_q[b][update_i[b].row][update_i[b].slot] <= update_i[b].data.tuple;
        slot_key_q[b][update_i[b].row][update_i[b].slot] <= update_i[b].data.key;
        slot_index_q[b][update_i[b].row][update_i[b].slot]
          <= cza_bloom_index(HASH_A_W'(cza_h3(update_i[b].data.key, update_i[b].data.tuple)), WORDS);
      end
    end
  end

  // Bloom array shadow from the masked write port
  logic [BLOOM_BITS-1:0] bloom_q [TUPLES][WORDS];

  always_ff @(posedge clk_i) begin
    if (bloom_write_valid_i) begin
      for (int unsigned t = 0; t < TUPLES; t++) begin
        if (bloom_write_all_i || (32'(bloom_write_i.tuple) == t)) begin
          bloom_q[t][bloom_write_i.word] <= (bloom_q[t][bloom_write_i.word] & ~bloom_write_i.mask)
                                            | (bloom_write_i.data & bloom_write_i.mask);
        end
      end
    end
  end

  // Bloom invariant: every slot valid in the active generation has the three bits of its
  // stored key set. It is checked where it can break, at a counter write that clears bits and
  // at a generation flip, because a scan of every slot in every cycle is too slow.
  logic generation_q;
  logic clear_hit_q;
  logic flip_hit_q;

  function automatic logic names_bit(input cza_bloom_index_t index, input logic [BIT_W-1:0] bit_index);
    return (index.position[0] == bit_index) || (index.position[1] == bit_index)
           || (index.position[2] == bit_index);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= 1'b0;
      clear_hit_q <= 1'b0;
      flip_hit_q <= 1'b0;
    end else begin
      generation_q <= generation_i;
      clear_hit_q <= 1'b0;
      flip_hit_q <= 1'b0;
      if (bloom_write_valid_i && !bloom_write_all_i
          && ((bloom_write_i.mask & ~bloom_write_i.data) != '0)) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          for (int unsigned r = 0; r < ROWS; r++) begin
            for (int unsigned s = 0; s < 2; s++) begin
              if (slot_valid_q[b][r][s][generation_i]
                  && (slot_tuple_q[b][r][s] == bloom_write_i.tuple)
                  && (slot_index_q[b][r][s].word == bloom_write_i.word)) begin
                for (int unsigned p = 0; p < BLOOM_BITS; p++) begin
                  if (bloom_write_i.mask[p] && !bloom_write_i.data[p]
                      && names_bit(slot_index_q[b][r][s], BIT_W'(p))) begin
                    clear_hit_q <= 1'b1;
                  end
                end
              end
            end
          end
        end
      end
      if (generation_i != generation_q) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          for (int unsigned r = 0; r < ROWS; r++) begin
            for (int unsigned s = 0; s < 2; s++) begin
              if (slot_valid_q[b][r][s][generation_i] && (32'(slot_tuple_q[b][r][s]) < TUPLES)) begin
                for (int unsigned p = 0; p < 3; p++) begin
                  if (!bloom_q[slot_tuple_q[b][r][s]][slot_index_q[b][r][s].word]
                               [slot_index_q[b][r][s].position[p]]) begin
                    flip_hit_q <= 1'b1;
                  end
                end
              end
            end
          end
        end
      end
    end
  end

  // a live entry sits in one of its two candidate buckets, so only those four slots are checked
  function automatic logic slot_matches(input cza_bucket_t bucket, input logic slot,
                                        input int unsigned tuple, input cza_key_tag_t tag,
                                        input cza_tuple_cfg_t tuple_cfg);
    return slot_valid_q[bucket.bank][bucket.row][slot][tag.generation]
           && (32'(slot_tuple_q[bucket.bank][bucket.row][slot]) == tuple)
           && (slot_key_q[bucket.bank][bucket.row][slot] == cza_mask_key(tag.key, tuple_cfg));
  endfunction

  always_comb begin
    bloom_missed = '0;
    for (int unsigned t = 0; t < TUPLES; t++) begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (slot_matches(buckets_i[t].left, 1'(s), t, bloom_tag_i, tuple_cfg_i[t])
            || slot_matches(buckets_i[t].right, 1'(s), t, bloom_tag_i, tuple_cfg_i[t])) begin
          bloom_missed[t] = !positive_i[t];
        end
      end
    end
  end

  // every probe carries its key's generation
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    probe_generation_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_i[b] |-> (probe_i[b].generation == accept_generation_q[probe_i[b].seq]));

    probe_in_flight_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_i[b] |-> (COUNT_W'(SEQ_W'(probe_i[b].seq - SEQ_W'(emitted_q))) < in_flight));
  end

  // no Bloom negative for a live matching entry
  bloom_no_false_negative_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bloom_valid_i |-> (bloom_missed == '0));

  bloom_clear_keeps_live_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_hit_q);

  bloom_set_at_flip_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flip_hit_q);

  // one result per key, in order; a key leaves its reorder entry for the tournament before it
  // is emitted, so the tournament and output buffer add at most sixteen keys
  in_flight_bound_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight <= COUNT_W'(ENTRIES + 16));

  emit_accepted_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_i |-> (in_flight != '0));

  emit_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_i |-> (emit_seq_i == SEQ_W'(emitted_q)));

  // latency bound while the output has not stalled since the engine was last empty
  latency_bound_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_flight != '0) && !stalled_q |-> (oldest_age <= COUNT_W'(LATENCY_BOUND)));

endmodule
