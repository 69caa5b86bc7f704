task test_hitless_r5();
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  tb_command commit;
  real throughput;
  ref_tuple_rule_t rule;
  cza_action_e action;
  int unsigned switched;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(200, 16);

  // mostly misses, spread over the sets whose defaults change
  for (int n = 0; n < 2000; n++) stream_pool.push_back(random_key(16));
  for (int n = 0; n < 200; n++) begin
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    stream_pool.push_back(key_for_rule(rule));
  end
  hitless_observe_start();
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);
  measure_start();

  // new defaults, then an unrelated transaction that flips back onto the field cleanup wrote,
  // then half of the sets back to deny
  for (int unsigned round = 0; round < 3; round++) begin
    start_cycle = cycle;
    for (int unsigned s = 0; s < 16; s++) begin
      if (round == 1) break;
      if (round == 2 && s % 2 == 1) continue;
      action = (round == 2) ? ACTION_DENY : cza_action_e'((s % 2 == 0) ? ACTION_ALLOW : ACTION_LOG);
      cmd_issue(cmd_set_default(12'(s), action));
      if (outstanding.size() >= 4) rsp_collect();
    end
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(16), 16'($urandom()), ACTION_LOG, 20'(hitless_rule_id())));
    rsp_drain();
    hitless_run_commit(commit);
    hitless_wait_cleanup(done_cycle);
    $display("round %0d: commit count %0d, cleanup done %0d cycles after the first command", round, commit.result,
             done_cycle - start_cycle);
    repeat (300) @(posedge vif.clk);
  end
  throughput = measure_stop();
  hitless_finish_stream(100);

  // misses of every round's changed sets must have changed
  switched = 0;
  foreach (observed_result[i]) if (!observed_result[i].hit && observed_result[i].action != ACTION_DENY) switched++;
  $display("FIGURE r5_throughput=%0.3f keys/clock", throughput);
  $display("misses with a changed default %0d", switched);
  if (switched == 0) tb_error("no miss took a changed default");
  if (throughput < 0.90) tb_error($sformatf("throughput %0.3f below 0.90", throughput));
endtask
