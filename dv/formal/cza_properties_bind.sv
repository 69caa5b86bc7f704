bind cza_acl_top cza_properties_sva #(
  .CFG(CFG)
) u_properties (
  .clk_i(clk_i),
  .rst_ni(rst_n),
  .key_accept_i(key_accept),
  .accept_seq_i(alloc_seq),
  .accept_generation_i(generation),
  .probe_valid_i(u_bank_dispatch.probe_valid_o),
  .probe_i(u_bank_dispatch.probe_o),
  .bloom_valid_i(bloom_valid),
  .bloom_tag_i(bloom_tag),
  .positive_i(positive),
  .buckets_i(buckets),
  .tuple_cfg_i(tuple_cfg),
  .update_valid_i(update_valid),
  .update_i(update),
  .generation_i(generation),
  .bloom_write_valid_i(u_bloom_filter.write_valid_q),
  .bloom_write_all_i(u_bloom_filter.write_all_q),
  .bloom_write_i(u_bloom_filter.write_q),
  .result_valid_i(result_valid_o),
  .result_ready_i(result_ready_i),
  .emit_i(emit),
  .emit_seq_i(u_reorder_resolve.output_head.seq)
);
