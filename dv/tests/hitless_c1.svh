task test_hitless_c1();
  localparam logic [11:0] SET = 12'd5;
  longint unsigned done_cycle;
  tb_command commit;
  cza_key_t value;
  int unsigned allowed;
  int unsigned set_keys;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(100, 4);

  // keys of the set miss every rule: they are outside the sets the rules use
  for (int n = 0; n < 200; n++) begin
    value = random_key(1);
    value.set_id = SET;
    stream_pool.push_back(value);
  end
  for (int n = 0; n < 50; n++) stream_pool.push_back(random_key(4));
  hitless_observe_start();
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);

  // allow, then deny, with slot records between and after
  cmd_issue(cmd_set_default(SET, ACTION_ALLOW));
  for (int n = 0; n < 6; n++) begin
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(4), 16'($urandom()), ACTION_LOG, 20'(hitless_rule_id())));
    if (outstanding.size() >= 4) rsp_collect();
  end
  cmd_issue(cmd_set_default(SET, ACTION_DENY));
  cmd_issue(cmd_set_default(12'd6, ACTION_LOG));
  cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(4), 16'($urandom()), ACTION_LOG, 20'(hitless_rule_id())));
  rsp_drain();
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  repeat (300) @(posedge vif.clk);

  // flip back onto the field that cleanup wrote
  cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(4), 16'($urandom()), ACTION_LOG, 20'(hitless_rule_id())));
  rsp_drain();
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  repeat (300) @(posedge vif.clk);
  hitless_finish_stream(100);

  allowed = 0;
  set_keys = 0;
  foreach (observed_result[i]) begin
    if (i < observed_set.size() && observed_set[i] == SET) begin
      set_keys++;
      if (observed_result[i].action == ACTION_ALLOW) allowed++;
    end
  end
  $display("keys of set %0d: %0d, allowed %0d", SET, set_keys, allowed);
  if (set_keys == 0) tb_error("no key of the set was seen");
  if (allowed != 0) tb_error($sformatf("%0d keys of set %0d were allowed", allowed, SET));
endtask
