// one key streamed every cycle reads one Bloom word while adds write that word, so reads and
// writes meet on it
task test_bloom_collision();
  localparam int unsigned RULES = 8;
  cza_key_t stream_key;
  cza_key_t candidate;
  cza_key_t keys[$];
  cza_key_t rules[$];
  ref_bloom_t target;
  ref_bloom_t index;
  int unsigned tuple;

  tb_start();
  set_tuples(TUPLES);
  tuple = $urandom_range(TUPLES - 1);
  stream_key = random_key(16);
  target = ref_bloom(ref_hash_a(ref_hash(stream_key & model.tuple_mask[tuple], tuple)), CFG.bloom_words);
  while (rules.size() < RULES) begin
    candidate = random_key(16);
    index = ref_bloom(ref_hash_a(ref_hash(candidate & model.tuple_mask[tuple], tuple)), CFG.bloom_words);
    if (index.word == target.word) rules.push_back(candidate);
  end
  rules.push_back(stream_key);
  repeat (6000) keys.push_back(stream_key);

  fork
    send_keys(keys);
    begin
      foreach (rules[i]) cmd_run(cmd_add(tuple, rules[i], 16'(50 + i), cza_action_e'(i % 3), 20'(3000 + i)));
      commit_run();
      foreach (rules[i]) cmd_run(cmd_delete(tuple, rules[i], 20'(3000 + i)));
      commit_run();
    end
  join
  wait_results();
  if (checked != keys.size()) tb_error($sformatf("%0d of %0d keys checked", checked, keys.size()));
endtask
