task test_counter_saturation();
  localparam int unsigned RULES = 20;
  cza_key_t rules[$];
  cza_key_t keys[$];
  cza_key_t candidate;
  ref_bloom_t target;
  ref_bloom_t index;
  int unsigned tries;
  logic [31:0] value;

  tb_start();
  set_tuples(TUPLES);

  // rules of tuple 0 that all count on one bloom bit, more of them than a counter holds
  target = ref_bloom(ref_hash_a(ref_hash(random_key(4096) & model.tuple_mask[0], 0)), CFG.bloom_words);
  tries = 0;
  while (rules.size() < RULES) begin
    candidate = random_key(4096);
    index = ref_bloom(ref_hash_a(ref_hash(candidate & model.tuple_mask[0], 0)), CFG.bloom_words);
    if (index.word == target.word && target.position[0] inside {index.position[0], index.position[1], index.position[2]})
      rules.push_back(candidate);
    if (++tries > 5_000_000) tb_fail("no rules found for one counter");
  end
  $display("[%0d] %0d rules on word %0d bit %0d after %0d keys", cycle, RULES, target.word, target.position[0], tries);

  // the counter saturates during the adds and stays saturated through the deletes
  foreach (rules[i]) cmd_issue(cmd_add(0, rules[i], 16'(100 + i), cza_action_e'(i % 3), 20'(1000 + i)));
  rsp_drain();
  commit_run();
  counter_keys(rules, keys);
  send_keys(keys, 10, 3);
  wait_results();

  foreach (rules[i]) cmd_issue(cmd_delete(0, rules[i], 20'(1000 + i)));
  rsp_drain();
  commit_run();
  status_run();
  reg_read(REG_TABLE_USED, value);
  if (value != 0) tb_error($sformatf("TABLE_USED %0d after every rule was deleted", value));
  counter_keys(rules, keys);
  send_keys(keys, 10, 3);
  wait_results();

  // rules added again over the saturated counter
  for (int i = 0; i < 3; i++) cmd_run(cmd_add(0, rules[i], 16'(200 + i), ACTION_LOG, 20'(2000 + i)));
  commit_run();
  counter_keys(rules, keys);
  send_keys(keys, 10, 3);
  wait_results();
  if (checked != accepted) tb_error($sformatf("%0d of %0d keys checked", checked, accepted));
endtask

function void counter_keys(cza_key_t rules[$], ref cza_key_t keys[$]);
  keys.delete();
  foreach (rules[i]) begin
    keys.push_back(rules[i]);
    keys.push_back((random_key(4096) & ~model.tuple_mask[0]) | (rules[i] & model.tuple_mask[0]));
    keys.push_back(random_key(4096));
  end
endfunction
