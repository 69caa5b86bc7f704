task test_line_rate();
  int unsigned rules;
  int unsigned key_count;
  cza_key_t keys[$];
  ref_tuple_rule_t rule;
  real throughput;
  longint unsigned limit;

  rules = 12288;
  key_count = 4096;
  void'($value$plusargs("RULES=%d", rules));
  void'($value$plusargs("KEYS=%d", key_count));
  if (!$value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = 400 * rules + 100 * key_count + 500000;

  tb_start();
  set_tuples(TUPLES);

  // load in transactions that fit the touched list
  for (int unsigned i = 0; i < rules; i++) begin
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(64), 16'($urandom()), cza_action_e'($urandom_range(2)),
                      20'(i + 1)));
    if (outstanding.size() >= 4) rsp_collect();
    if (touched + outstanding.size() + 2 >= CFG.touched_records) begin
      rsp_drain();
      commit_run();
    end
  end
  rsp_drain();
  commit_run();
  status_run();
  $display("rules loaded %0d, CAM %0d, answered FULL %0d", model.tuple_rules.size(), model.cam_entries(),
           full_answers);

  // 60 percent of the keys hit a loaded rule
  for (int unsigned i = 0; i < key_count; i++) begin
    if ($urandom_range(99) < 60 && model.tuple_rules.size() > 0) begin
      rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
      keys.push_back(key_for_rule(rule));
    end else begin
      keys.push_back(random_key(64));
    end
  end

  ready_percent = 100;
  $display("[%0d] %0d keys at line rate", cycle, key_count);
  measure_start();
  send_keys(keys);
  throughput = measure_stop();
  wait_results();
  $display("FIGURE throughput=%0.3f keys/clock", throughput);
  $display("FIGURE latency_max=%0d cycles", latency_max);
  $display("keys %0d, hits %0d", checked, hits);
  if (checked != key_count) tb_error($sformatf("%0d of %0d keys checked", checked, key_count));
  if (throughput < 0.95) tb_error($sformatf("throughput %0.3f below 0.95", throughput));
  if (latency_max > 64) tb_error($sformatf("latency %0d above 64", latency_max));
endtask
