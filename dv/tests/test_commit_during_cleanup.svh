task test_commit_during_cleanup();
  tb_command first;
  tb_command second;
  tb_command third;
  ref_tuple_rule_t rule;
  longint unsigned done_cycle;
  int unsigned drained_at;
  bit chosen[int unsigned];
  int unsigned pick;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(60, 16);

  for (int n = 0; n < 100; n++) begin
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    stream_pool.push_back(key_for_rule(rule));
    stream_pool.push_back(random_key(16));
  end

  // a slow output keeps keys of the old generation in flight, so cleanup lasts
  ready_percent = 30;
  stall_percent = 30;
  hitless_observe_start();
  hitless_stream_start();
  repeat (50) @(posedge vif.clk);

  for (int n = 0; n < 8; n++) begin
    do pick = $urandom_range(model.tuple_rules.size() - 1);
    while (chosen.exists(pick) || model.tuple_rules[pick].in_cam);
    chosen[pick] = 1'b1;
    rule = model.tuple_rules[pick];
    cmd_issue(cmd_delete(rule.tuple, key_for_rule(rule), rule.rule_id));
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(16), 16'($urandom()), cza_action_e'($urandom_range(2)),
                      20'(hitless_rule_id())));
    if (outstanding.size() >= 4) rsp_collect();
  end
  cmd_issue(cmd_set_default(12'd5, ACTION_LOG));
  rsp_drain();

  // the second commit reaches the processor while the first one's cleanup still runs
  first = cmd_commit();
  second = cmd_commit();
  cmd_issue(first);
  cmd_issue(second);
  rsp_drain();
  hitless_wait_cleanup(done_cycle);

  // a third commit with nothing staged, at full output rate
  ready_percent = 100;
  stall_percent = 0;
  third = cmd_commit();
  cmd_issue(third);
  rsp_drain();
  hitless_wait_cleanup(done_cycle);
  hitless_finish_stream(300);

  $display("commit counts %0d, %0d and %0d", first.result, second.result, third.result);
  if (first.status != STATUS_OK || second.status != STATUS_OK || third.status != STATUS_OK)
    tb_error($sformatf("statuses %0d, %0d, %0d", first.status, second.status, third.status));
  if (second.result < first.result || third.result < second.result) tb_error("commit counts go down");

  // the second flip waits for the last key of the generation the first commit retired
  if (first.result > 0 && first.result <= accepted_at_emit.size()) begin
    drained_at = accepted_at_emit[first.result-1];
    $display("keys accepted when the old generation drained %0d, second flip after key %0d", drained_at,
             second.result);
    if (second.result < drained_at)
      tb_error($sformatf("second commit flipped at key %0d, before the old generation drained at key %0d",
                         second.result, drained_at));
  end else begin
    tb_error($sformatf("first commit count %0d outside the %0d results seen", first.result, accepted_at_emit.size()));
  end
endtask
