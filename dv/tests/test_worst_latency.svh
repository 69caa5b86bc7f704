task test_worst_latency();
  int unsigned key_total;
  int unsigned stream;
  int unsigned bit_index;
  int unsigned steps;
  int unsigned next_id;
  logic [309:0] bits;
  logic [309:0] masks[32];
  ref_hash_t hashes[32];
  cza_key_t found[$];
  cza_key_t keys[$];
  cza_key_t candidate;
  real throughput;

  key_total = (CFG.rows < 64) ? 4 : 16;
  stream = 600;
  tb_start();
  set_tuples(TUPLES);
  for (int t = 0; t < TUPLES; t++) masks[t] = model.tuple_mask[t];

  // random walk until every tuple maps the key to banks 0 and B/2
  while (found.size() < key_total) begin
    candidate = random_key(4);
    for (int t = 0; t < TUPLES; t++) hashes[t] = ref_hash(candidate & model.tuple_mask[t], t);
    steps = 0;
    while (!same_pair(hashes) && steps < 4_000_000) begin
      bit_index = $urandom_range(297);
      bits = candidate;
      bits[bit_index] = !bits[bit_index];
      candidate = bits;
      for (int t = 0; t < TUPLES; t++) if (masks[t][bit_index]) hashes[t] ^= h3_matrix[bit_index];
      steps++;
    end
    if (!same_pair(hashes)) tb_fail("no key found for the bank pair");
    found.push_back(candidate);
  end

  // a rule in every tuple for every key
  next_id = 1;
  foreach (found[k]) begin
    for (int t = 0; t < TUPLES; t++) begin
      cmd_issue(cmd_add(t, found[k], 16'($urandom()), cza_action_e'($urandom_range(2)), 20'(next_id++)));
      if (outstanding.size() >= 4) rsp_collect();
    end
  end
  rsp_drain();
  commit_run();
  status_run();

  for (int unsigned i = 0; i < stream; i++) keys.push_back(found[$urandom_range(found.size() - 1)]);
  ready_percent = 100;
  measure_start();
  send_keys(keys);
  throughput = measure_stop();
  wait_results();
  $display("FIGURE throughput=%0.3f keys/clock", throughput);
  $display("FIGURE latency_max=%0d cycles", latency_max);
  if (checked != stream) tb_error($sformatf("%0d of %0d keys checked", checked, stream));
  if (latency_max > 64) tb_error($sformatf("latency %0d above 64", latency_max));
endtask

function bit same_pair(ref_hash_t hashes[32]);
  ref_buckets_t pair;
  for (int t = 0; t < TUPLES; t++) begin
    pair = ref_buckets(ref_hash_b(hashes[t]), BANKS, CFG.rows);
    if (pair.left_bank != 0 || pair.right_bank != BANKS / 2) return 1'b0;
  end
  return 1'b1;
endfunction
