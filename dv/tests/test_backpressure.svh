task test_backpressure();
  cza_key_t keys[$];
  cza_key_t mask;
  ref_tuple_rule_t rule;
  ref_tuple_rule_t victims[$];

  tb_start();
  set_tuples(TUPLES);
  for (int unsigned i = 0; i < 400; i++) begin
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(8), 16'($urandom()), cza_action_e'($urandom_range(2)),
                      20'(i + 1)));
    if (outstanding.size() >= 4) rsp_collect();
  end
  for (int unsigned i = 0; i < 6; i++) begin
    mask = random_key(8) & random_key(8) & random_key(8);
    mask.set_id = '1;
    cmd_issue(cmd_add_ternary(random_key(8), mask, 16'($urandom()), cza_action_e'($urandom_range(2)), 20'(1000 + i)));
  end
  rsp_drain();
  commit_run();

  for (int unsigned i = 0; i < 3000; i++) begin
    if ($urandom_range(99) < 60) begin
      rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
      keys.push_back(key_for_rule(rule));
    end else begin
      keys.push_back(random_key(8));
    end
  end
  for (int unsigned i = 0; i < 40; i++) victims.push_back(model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)]);

  // staged changes and a commit while keys wait behind a stalled output
  ready_percent = 50;
  stall_percent = 5;
  void'($value$plusargs("READY=%d", ready_percent));
  void'($value$plusargs("STALL=%d", stall_percent));
  $display("[%0d] traffic with backpressure", cycle);
  fork
    send_keys(keys, 20, 6);
    begin
      repeat (300) @(posedge vif.clk);
      foreach (victims[i]) begin
        cmd_issue(cmd_delete(victims[i].tuple, victims[i].key, victims[i].rule_id));
        rsp_drain();
      end
      for (int unsigned i = 0; i < 40; i++) begin
        cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(8), 16'($urandom()),
                          cza_action_e'($urandom_range(2)), 20'(2000 + i)));
        if (outstanding.size() >= 4) rsp_collect();
      end
      for (int unsigned s = 0; s < 8; s++) cmd_issue(cmd_set_default(12'(s), cza_action_e'($urandom_range(2))));
      rsp_drain();
      $display("[%0d] commit during traffic", cycle);
      commit_run();
      $display("[%0d] commit answered", cycle);
    end
  join
  wait_results(2000000);
  ready_percent = 100;
  stall_percent = 0;
  status_run();
  $display("keys %0d, hits %0d", checked, hits);
  if (checked != keys.size()) tb_error($sformatf("%0d of %0d keys checked", checked, keys.size()));
endtask
