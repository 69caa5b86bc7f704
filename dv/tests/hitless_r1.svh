task test_hitless_r1();
  int unsigned tuple;
  int unsigned x;
  int unsigned r;
  int unsigned r1;
  int unsigned r2;
  int unsigned l1;
  int unsigned l3;
  int unsigned y_left;
  int unsigned y_right;
  longint unsigned done_cycle;
  logic [21:0] y_hash;
  logic [21:0] n_hash;
  ref_bloom_t y_bloom;
  ref_bloom_t n_bloom;
  int unsigned shared;
  hitless_goal_t bloom_goals[$];
  cza_key_t y_key;
  cza_key_t e_key;
  cza_key_t n_key;
  cza_key_t d_key;
  cza_key_t k_key;
  tb_command y_add;
  tb_command e_add;
  tb_command a_add;
  tb_command c_adds[$];
  tb_command b_adds[$];
  tb_command n_add;
  tb_command d_add;
  tb_command k_add;
  tb_command step;
  tb_command commit;

  tb_start();
  set_tuples(TUPLES);
  tuple = hitless_wide_tuple(64);
  x = hitless_free_bucket(1'b0);
  l1 = hitless_free_bucket(1'b0);
  l3 = hitless_free_bucket(1'b0);
  y_left = hitless_free_bucket(1'b0);
  r = hitless_free_bucket(1'b1);
  r1 = hitless_free_bucket(1'b1);
  r2 = hitless_free_bucket(1'b1);
  y_right = hitless_free_bucket(1'b1);

  // committed: Y, E in X slot 0 with alternate R1, A in X slot 1 with a full alternate,
  // and R full of entries whose alternates are full
  y_key = hitless_pair_key(tuple, y_left, y_right, 12'd1, no_goals);
  e_key = hitless_pair_key(tuple, x, r1, 12'd2, no_goals);
  y_add = cmd_add(tuple, y_key, 16'd900, ACTION_ALLOW, 20'd11);
  e_add = cmd_add(tuple, e_key, 16'd800, ACTION_LOG, 20'd12);
  for (int n = 0; n < 4; n++) c_adds.push_back(cmd_add(tuple, hitless_pair_key(tuple, l3, r2, 12'(n), no_goals), 16'd100,
                                                       ACTION_DENY, 20'(20 + n)));
  a_add = cmd_add(tuple, hitless_pair_key(tuple, x, r2, 12'd3, no_goals), 16'd100, ACTION_DENY, 20'd30);
  for (int n = 0; n < 4; n++) b_adds.push_back(cmd_add(tuple, hitless_pair_key(tuple, l1, r, 12'(n), no_goals), 16'd100,
                                                       ACTION_DENY, 20'(40 + n)));
  cmd_run(y_add);
  cmd_run(e_add);
  foreach (c_adds[i]) cmd_run(c_adds[i]);
  cmd_run(a_add);
  foreach (b_adds[i]) cmd_run(b_adds[i]);
  hitless_expect_location(y_add, "Y", y_left, 1'b0);
  hitless_expect_location(e_add, "E", x, 1'b0);
  hitless_expect_location(c_adds[0], "C0", l3, 1'b0);
  hitless_expect_location(c_adds[1], "C1", r2, 1'b0);
  hitless_expect_location(c_adds[2], "C2", l3, 1'b1);
  hitless_expect_location(c_adds[3], "C3", r2, 1'b1);
  hitless_expect_location(a_add, "A", x, 1'b1);
  hitless_expect_location(b_adds[0], "B0", l1, 1'b0);
  hitless_expect_location(b_adds[1], "B1", r, 1'b0);
  hitless_expect_location(b_adds[2], "B2", l1, 1'b1);
  hitless_expect_location(b_adds[3], "B3", r, 1'b1);
  commit_run();
  hitless_wait_cleanup(done_cycle);

  // N shares Y's Bloom word and first bit position, and lands in R1 slot 0
  y_hash = hitless_hash_a(tuple, y_key);
  bloom_goals.push_back(hitless_bloom_goal(tuple, y_hash));
  n_key = hitless_pair_key(tuple, x, r1, 12'd4, bloom_goals);
  n_hash = hitless_hash_a(tuple, n_key);
  y_bloom = ref_bloom(y_hash, CFG.bloom_words);
  n_bloom = ref_bloom(n_hash, CFG.bloom_words);
  shared = 0;
  foreach (y_bloom.position[i]) foreach (n_bloom.position[j]) if (y_bloom.position[i] == n_bloom.position[j]) shared++;
  if (y_bloom.word != n_bloom.word || shared == 0) tb_error("N does not share a Bloom bit with Y");
  $display("Y and N share Bloom word %0d and %0d bit positions", y_bloom.word, shared);
  d_key = hitless_pair_key(tuple, x, r1, 12'd5, no_goals);
  k_key = hitless_pair_key(tuple, x, r, 12'd6, no_goals);

  // keys for every rule involved, under an unbroken stream
  for (int n = 0; n < 40; n++) begin
    stream_pool.push_back((random_key(1) & ~model.tuple_mask[tuple]) | (y_key & model.tuple_mask[tuple]));
    stream_pool.push_back((random_key(1) & ~model.tuple_mask[tuple]) | (e_key & model.tuple_mask[tuple]));
    stream_pool.push_back((random_key(1) & ~model.tuple_mask[tuple]) | (n_key & model.tuple_mask[tuple]));
    stream_pool.push_back((random_key(1) & ~model.tuple_mask[tuple]) | (d_key & model.tuple_mask[tuple]));
    stream_pool.push_back(k_key);
    stream_pool.push_back(random_key(8));
  end
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);

  // add N, fill R1 slot 1 with D, delete N, move E into N's slot, delete E
  n_add = cmd_add(tuple, n_key, 16'd950, ACTION_LOG, 20'd50);
  cmd_run(n_add);
  hitless_expect_location(n_add, "N", r1, 1'b0);
  d_add = cmd_add(tuple, d_key, 16'd200, ACTION_ALLOW, 20'd51);
  cmd_run(d_add);
  hitless_expect_location(d_add, "D", r1, 1'b1);
  step = cmd_delete(tuple, n_key, 20'd50);
  cmd_expect(step, STATUS_OK);
  k_add = cmd_add(tuple, k_key, 16'd300, ACTION_ALLOW, 20'd52);
  cmd_run(k_add);
  hitless_expect_location(k_add, "K after moving E", x, 1'b0);
  step = cmd_delete(tuple, e_key, 20'd12);
  cmd_expect(step, STATUS_OK);
  hitless_expect_location(step, "delete of E after its move", r1, 1'b0);
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);

  // Y's keys after cleanup
  stream_pool.delete();
  for (int n = 0; n < 40; n++) stream_pool.push_back((random_key(1) & ~model.tuple_mask[tuple]) | (y_key & model.tuple_mask[tuple]));
  hitless_finish_stream(400);
  if (model.lookup(y_key, model.generation).rule_id != 20'd11) tb_error("model lost Y");
endtask
