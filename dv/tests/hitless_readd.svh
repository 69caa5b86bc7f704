task test_hitless_readd();
  int unsigned tuple;
  int unsigned x;
  int unsigned r;
  longint unsigned done_cycle;
  cza_key_t a_key;
  cza_key_t b_key;
  cza_key_t n_key;
  cza_key_t m_key;
  tb_command n_add;
  tb_command m_add;
  tb_command step;
  tb_command commit;
  ref_tuple_rule_t rule;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(100, 8);
  hitless_reserve_model();
  tuple = hitless_wide_tuple(48);
  x = hitless_free_bucket(1'b0);
  r = hitless_free_bucket(1'b1);

  a_key = random_key(8);
  b_key = random_key(8);
  cmd_run(cmd_add(tuple, a_key, 16'd700, ACTION_ALLOW, 20'd1001));
  cmd_run(cmd_add(tuple, b_key, 16'd700, ACTION_ALLOW, 20'd1002));
  commit_run();
  n_key = hitless_pair_key(tuple, x, r, 12'd1, no_goals);
  m_key = hitless_pair_key(tuple, x, r, 12'd2, no_goals);

  for (int n = 0; n < 50; n++) begin
    stream_pool.push_back((random_key(8) & ~model.tuple_mask[tuple]) | (a_key & model.tuple_mask[tuple]));
    stream_pool.push_back((random_key(8) & ~model.tuple_mask[tuple]) | (b_key & model.tuple_mask[tuple]));
    stream_pool.push_back((random_key(8) & ~model.tuple_mask[tuple]) | (n_key & model.tuple_mask[tuple]));
    stream_pool.push_back((random_key(8) & ~model.tuple_mask[tuple]) | (m_key & model.tuple_mask[tuple]));
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    stream_pool.push_back(key_for_rule(rule));
  end
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);

  // A deleted and re-added unchanged, B re-added with a new action and priority
  cmd_expect(cmd_delete(tuple, a_key, 20'd1001), STATUS_OK);
  cmd_run(cmd_add(tuple, a_key, 16'd700, ACTION_ALLOW, 20'd1001));
  cmd_expect(cmd_delete(tuple, b_key, 20'd1002), STATUS_OK);
  cmd_run(cmd_add(tuple, b_key, 16'd710, ACTION_DENY, 20'd1002));

  // N added and deleted, and M takes its slot at once
  n_add = cmd_add(tuple, n_key, 16'd800, ACTION_LOG, 20'd1003);
  cmd_run(n_add);
  hitless_expect_location(n_add, "N", x, 1'b0);
  step = cmd_delete(tuple, n_key, 20'd1003);
  cmd_expect(step, STATUS_OK);
  cmd_expect(cmd_delete(tuple, n_key, 20'd1003), STATUS_NOT_FOUND);
  m_add = cmd_add(tuple, m_key, 16'd800, ACTION_DENY, 20'd1004);
  cmd_run(m_add);
  hitless_expect_location(m_add, "M in N's slot", x, 1'b0);
  repeat (200) @(posedge vif.clk);
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  repeat (300) @(posedge vif.clk);

  // the re-added rules are single live entries after cleanup
  cmd_expect(cmd_delete(tuple, a_key, 20'd1001), STATUS_OK);
  cmd_expect(cmd_delete(tuple, a_key, 20'd1001), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete(tuple, b_key, 20'd1002), STATUS_OK);
  cmd_expect(cmd_delete(tuple, b_key, 20'd1002), STATUS_NOT_FOUND);
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  status_run();
  hitless_finish_stream(300);
endtask
