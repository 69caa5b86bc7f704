module cza_acl_top
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  parameter type key_t = cza_key_t,
  parameter type result_t = cza_result_t,
  parameter type axil_req_t = cza_axil_req_t,
  parameter type axil_rsp_t = cza_axil_rsp_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      key_valid_i,
  output logic      key_ready_o,
  input  key_t      key_i,
  output logic      result_valid_o,
  input  logic      result_ready_i,
  output result_t   result_o,
  input  axil_req_t axil_req_i,
  output axil_rsp_t axil_rsp_o
);

  localparam int unsigned TUPLES = CFG.tuples;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned CAM = CFG.cam_entries;
  localparam int unsigned CREDITS = KEY_CREDITS;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  logic rst_n;

  // engine side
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
  logic [CAM-1:0][1:0] cam_entry_valid;
  logic [CAM_W-1:0] cam_read_index;
  cza_cam_entry_t cam_read_entry;
  logic [BANKS-1:0] bank_req_valid;
  cza_bank_req_t [BANKS-1:0] bank_req;
  logic [BANKS-1:0] bank_req_ready;
  logic [BANKS-1:0] bank_rsp_valid;
  cza_bank_rsp_t [BANKS-1:0] bank_rsp;

  // lookup side
  logic key_accept;
  logic accept_valid;
  cza_key_tag_t accept_tag;
  logic [SEQ_W-1:0] alloc_seq;
  logic reorder_free;
  logic credit_ok;
  logic [CREDIT_W-1:0] credit_count;
  logic [CREDIT_W-1:0] credit_count_next;
  logic default_valid;
  logic [SEQ_W-1:0] default_seq;
  cza_action_e default_action;
  logic hash_valid;
  cza_key_tag_t hash_tag;
  logic [TUPLES-1:0][HASH_W-1:0] hash;
  logic bloom_valid;
  cza_key_tag_t bloom_tag;
  logic [TUPLES-1:0] positive;
  cza_bucket_pair_t [TUPLES-1:0] buckets;
  logic key_done;
  logic dispatch_valid;
  logic [SEQ_W-1:0] dispatch_seq;
  logic [BANKS-1:0] dispatch_mask;
  logic [BANKS-1:0] probe_valid;
  cza_probe_t [BANKS-1:0] probe;
  logic [BANKS-1:0] bank_room;
  logic [BANKS-1:0] update_valid;
  cza_bank_req_t [BANKS-1:0] update;
  logic [BANKS-1:0] bank_result_valid;
  cza_bank_result_t [BANKS-1:0] bank_result;
  logic [BANKS-1:0] bank_pop;
  logic cam_valid;
  logic [SEQ_W-1:0] cam_seq;
  cza_result_t cam_result;
  logic emit;
  logic emit_generation;

  // status counter events
  logic [BANKS-1:0] probe_match_valid;
  logic [BANKS-1:0] probe_match;
  cza_update_pkg::cza_count_events_t count_events;

  cza_reset_sync u_reset_sync (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // acceptance
  assign key_ready_o = credit_ok && reorder_free;
  assign key_accept = key_valid_i && key_ready_o;
  assign credit_count_next = credit_count + CREDIT_W'(key_accept) - CREDIT_W'(key_done);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      credit_count <= '0;
      credit_ok <= 1'b0;
      accept_valid <= 1'b0;
    end else begin
      credit_count <= credit_count_next;
      credit_ok <= !init_busy && (32'(credit_count_next) < CREDITS);
      accept_valid <= key_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_accept) begin
      accept_tag.seq <= alloc_seq;
      accept_tag.generation <= generation;
      accept_tag.key <= key_i;
    end
  end

  // default action of the key's set and generation
  cza_default_table #(
    .CFG(CFG)
  ) u_default_table (
    .clk_i(clk_i),
    .read_i(accept_valid),
    .read_set_i(accept_tag.key.set_id),
    .read_generation_i(accept_tag.generation),
    .read_action_o(default_action),
    .write_valid_i(default_write_valid),
    .write_i(default_write)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      default_valid <= 1'b0;
    end else begin
      default_valid <= accept_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_valid) begin
      default_seq <= accept_tag.seq;
    end
  end

  cza_mask_hash #(
    .CFG(CFG)
  ) u_mask_hash (
    .clk_i(clk_i),
    .rst_ni(rst_n),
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
    .rst_ni(rst_n),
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

  cza_bank_dispatch #(
    .CFG(CFG)
  ) u_bank_dispatch (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .in_valid_i(bloom_valid),
    .in_tag_i(bloom_tag),
    .in_positive_i(positive),
    .in_buckets_i(buckets),
    .tuple_cfg_i(tuple_cfg),
    .key_done_o(key_done),
    .dispatch_valid_o(dispatch_valid),
    .dispatch_seq_o(dispatch_seq),
    .dispatch_mask_o(dispatch_mask),
    .probe_valid_o(probe_valid),
    .probe_o(probe),
    .bank_room_i(bank_room),
    .update_valid_o(update_valid),
    .update_o(update),
    .update_req_valid_i(bank_req_valid),
    .update_req_i(bank_req),
    .update_req_ready_o(bank_req_ready)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cza_entry_compare #(
      .CFG(CFG)
    ) u_entry_compare (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .probe_valid_i(probe_valid[b]),
      .probe_i(probe[b]),
      .room_o(bank_room[b]),
      .update_valid_i(update_valid[b]),
      .update_i(update[b]),
      .update_rsp_valid_o(bank_rsp_valid[b]),
      .update_rsp_o(bank_rsp[b]),
      .result_valid_o(bank_result_valid[b]),
      .result_o(bank_result[b]),
      .result_pop_i(bank_pop[b]),
      .probe_match_valid_o(probe_match_valid[b]),
      .probe_match_o(probe_match[b])
    );
  end

  cza_overflow_cam #(
    .CFG(CFG)
  ) u_overflow_cam (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .search_valid_i(accept_valid),
    .search_tag_i(accept_tag),
    .result_valid_o(cam_valid),
    .result_seq_o(cam_seq),
    .result_o(cam_result),
    .write_valid_i(cam_write_valid),
    .write_i(cam_write),
    .entry_valid_o(cam_entry_valid),
    .read_index_i(cam_read_index),
    .read_entry_o(cam_read_entry)
  );

  cza_reorder_resolve #(
    .CFG(CFG),
    .result_t(result_t)
  ) u_reorder_resolve (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .alloc_i(key_accept),
    .alloc_generation_i(generation),
    .alloc_seq_o(alloc_seq),
    .free_o(reorder_free),
    .default_valid_i(default_valid),
    .default_seq_i(default_seq),
    .default_action_i(default_action),
    .cam_valid_i(cam_valid),
    .cam_seq_i(cam_seq),
    .cam_result_i(cam_result),
    .dispatch_valid_i(dispatch_valid),
    .dispatch_seq_i(dispatch_seq),
    .dispatch_mask_i(dispatch_mask),
    .bank_valid_i(bank_result_valid),
    .bank_result_i(bank_result),
    .bank_pop_o(bank_pop),
    .result_valid_o(result_valid_o),
    .result_ready_i(result_ready_i),
    .result_o(result_o),
    .emit_o(emit),
    .emit_generation_o(emit_generation)
  );

  cza_update_engine #(
    .CFG(CFG),
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_update_engine (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .axil_req_i(axil_req_i),
    .axil_rsp_o(axil_rsp_o),
    .key_accept_i(key_accept),
    .key_accept_generation_i(generation),
    .key_emit_i(emit),
    .key_emit_generation_i(emit_generation),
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
    .cam_entry_valid_i(cam_entry_valid),
    .cam_read_index_o(cam_read_index),
    .cam_read_entry_i(cam_read_entry),
    .bank_req_valid_o(bank_req_valid),
    .bank_req_o(bank_req),
    .bank_req_ready_i(bank_req_ready),
    .bank_rsp_valid_i(bank_rsp_valid),
    .bank_rsp_i(bank_rsp),
    .count_events_i(count_events)
  );

  always_comb begin
    count_events = '0;
    count_events.key_accept = key_accept;
    count_events.result_taken = emit;
    count_events.result_hit = result_o.hit;
    count_events.cam_valid = cam_valid;
    count_events.cam_hit = cam_result.hit;
    count_events.probe_valid[BANKS-1:0] = probe_match_valid;
    count_events.probe_match[BANKS-1:0] = probe_match;
  end

  // configuration limits
  function automatic bit power_of_two(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  if ((CFG.tuples == 0) || (CFG.tuples > MAX_TUPLES)) begin : g_tuples_check
    $error("tuples must be 1 to %0d", MAX_TUPLES);
  end
  if ((CFG.banks < 2) || (CFG.banks > MAX_BANKS) || (CFG.banks % 2 != 0)) begin : g_banks_check
    $error("banks must be even, 2 to %0d", MAX_BANKS);
  end
  if ((CFG.cam_entries == 0) || (CFG.cam_entries > MAX_CAM)) begin : g_cam_check
    $error("CAM entries must be 1 to %0d", MAX_CAM);
  end
  if (!power_of_two(CFG.rows) || (CFG.rows > 2 ** ROW_W)) begin : g_rows_check
    $error("rows per bank must be a power of two up to %0d", 2 ** ROW_W);
  end
  if (!power_of_two(CFG.bloom_words) || (CFG.bloom_words > 2 ** WORD_W)) begin : g_bloom_check
    $error("Bloom words must be a power of two up to %0d", 2 ** WORD_W);
  end
  if (!power_of_two(CFG.default_sets) || (CFG.default_sets > 2 ** SET_W)) begin : g_sets_check
    $error("default-table sets must be a power of two up to %0d", 2 ** SET_W);
  end
  if ((CFG.relocation_depth == 0) || (CFG.relocation_depth > 3)) begin : g_depth_check
    $error("relocation depth must be 1 to 3");
  end

`ifndef SYNTHESIS
  // credits
  credit_bound_a: assert property (@(posedge clk_i) disable iff (!rst_n)
    32'(credit_count) <= CREDITS);
  no_key_during_init_a: assert property (@(posedge clk_i) disable iff (!rst_n)
    init_busy |-> !key_accept);
  done_needs_key_a: assert property (@(posedge clk_i) disable iff (!rst_n)
    key_done |-> (credit_count != '0));
`endif

endmodule
