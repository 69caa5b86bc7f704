task test_hitless_reset_cleanup();
  cza_key_t keys[$];
  cza_key_t probe[$];
  ref_tuple_rule_t rule;
  tb_command commit;
  logic [31:0] value;
  logic [31:0] state;
  cza_axil_resp_e resp;
  longint unsigned release_cycle;
  bit chosen[int unsigned];
  int unsigned pick;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(300, 8);
  for (int n = 0; n < 500; n++) begin
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    keys.push_back(key_for_rule(rule));
  end
  stream_pool = keys;
  hitless_stream_start();

  // a transaction with many records, so cleanup has a long walk
  for (int n = 0; n < 100; n++) begin
    do pick = $urandom_range(model.tuple_rules.size() - 1);
    while (chosen.exists(pick) || model.tuple_rules[pick].in_cam);
    chosen[pick] = 1'b1;
    rule = model.tuple_rules[pick];
    cmd_issue(cmd_delete(rule.tuple, key_for_rule(rule), rule.rule_id));
    if (outstanding.size() >= 4) rsp_collect();
  end
  for (int n = 0; n < 40; n++) begin
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(8), 16'($urandom()), ACTION_LOG, 20'(hitless_rule_id())));
    if (outstanding.size() >= 4) rsp_collect();
  end
  for (int n = 0; n < 8; n++) cmd_issue(cmd_set_default(12'(n), ACTION_ALLOW));
  rsp_drain();

  // hold the output so old-generation keys stay in flight across the flip
  ready_percent = 0;
  repeat (100) @(posedge vif.clk);
  hitless_run_commit(commit);
  reg_read(REG_STATE, state);
  if (!state[2]) tb_error("cleanup already finished with old keys held in flight");
  ready_percent = 100;
  repeat (20 + $urandom_range(40)) @(posedge vif.clk);
  reg_read(REG_STATE, state);
  if (!state[2]) tb_error("cleanup finished before the reset could hit it");

  // reset with the stream running
  #0.3;
  vif.rst_n = 1'b0;
  stream_on = 1'b0;
  vif.key_valid = 1'b0;
  vif.aw_valid = 1'b0;
  vif.w_valid = 1'b0;
  vif.ar_valid = 1'b0;
  if (accepted == emitted) tb_error("no key in flight at reset");
  repeat (3) @(posedge vif.clk);
  while (stream_running) @(posedge vif.clk);
  sb_clear();
  model.reset();
  hits = 0;
  cmd_free_estimate = 0;

  // a key and a register read in the first cycle after reset
  @(negedge vif.clk);
  vif.rst_n = 1'b1;
  release_cycle = cycle;
  probe.push_back(keys[0]);
  fork
    send_keys(probe);
    begin
      axil_read(REG_TABLE_USED, value, resp);
      if (resp != AXIL_OKAY || value != 0)
        tb_error($sformatf("TABLE_USED after reset answered %0d with %0d", resp, value));
      if (cycle - release_cycle > 20) tb_error($sformatf("register read took %0d cycles", cycle - release_cycle));
    end
  join
  if (cycle - release_cycle < CFG.bloom_words)
    tb_error($sformatf("key accepted %0d cycles after reset, before the walk", cycle - release_cycle));
  wait_results();

  // empty engine: every old key misses with deny
  reg_read(REG_STATE, state);
  if (state[3:0] != 4'b0000) tb_error($sformatf("STATE after the walk 0x%08h", state));
  reg_read(REG_CAM_USED, value);
  if (value != 0) tb_error($sformatf("CAM_USED %0d after reset", value));
  reg_read(REG_TOUCHED_USED, value);
  if (value != 0) tb_error($sformatf("TOUCHED_USED %0d after reset", value));
  reg_read(REG_RSP_LEVEL, value);
  if (value != 0) tb_error($sformatf("RSP_LEVEL %0d after reset", value));
  send_keys(keys);
  wait_results();
  if (hits != 0) tb_error($sformatf("%0d hits on an empty engine", hits));

  // normal operation afterwards
  set_tuples(TUPLES);
  hitless_load(200, 8);
  status_run();
  keys.delete();
  for (int unsigned i = 0; i < 1000; i++) begin
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    keys.push_back(($urandom_range(1) == 0) ? key_for_rule(rule) : random_key(8));
  end
  send_keys(keys);
  wait_results();
  if (checked != accepted) tb_error($sformatf("%0d of %0d keys checked", checked, accepted));
  if (hits == 0) tb_error("no hits after reset and reload");
  $display("keys %0d, hits %0d", checked, hits);
endtask
