task test_hitless_commit_queued();
  hitless_goal_t goals[$];
  hitless_goal_t trial[$];
  int unsigned order[$];
  int unsigned chosen[$];
  int unsigned best;
  logic [15:0] best_prio;
  longint unsigned done_cycle;
  cza_key_t base;
  cza_key_t target;
  cza_key_t found;
  tb_command adds[$];
  tb_command commit;
  real throughput;
  int unsigned banks_hit;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(200, 8);

  // one key whose candidate buckets sit in bank 0 and bank B/2 for as many tuples as possible
  base = random_key(1);
  base.set_id = 12'd9;
  target = base;
  for (int unsigned t = 0; t < TUPLES; t++) order.push_back(t);
  order.shuffle();
  foreach (order[i]) begin
    if (chosen.size() >= 16) break;
    trial = goals;
    trial.push_back(hitless_bucket_goal(order[i], 0, 0, 1'b0));
    trial.push_back(hitless_bucket_goal(order[i], BANKS / 2, 0, 1'b0));
    if (hitless_solve(trial, base, found)) begin
      goals = trial;
      target = found;
      chosen.push_back(order[i]);
    end
  end
  $display("FIGURE queued_tuples=%0d", chosen.size());
  if (chosen.size() < 10) tb_error($sformatf("only %0d tuples share the bank pair", chosen.size()));

  foreach (chosen[i]) adds.push_back(cmd_add(chosen[i], target, 16'(100 + 10 * i), cza_action_e'($urandom_range(2)),
                                             20'(2000 + i)));
  foreach (adds[i]) cmd_run(adds[i]);
  banks_hit = 0;
  foreach (adds[i]) if (adds[i].status == STATUS_OK && !adds[i].result[31] &&
                         (32'(adds[i].result[13:10]) == 0 || 32'(adds[i].result[13:10]) == BANKS / 2)) banks_hit++;
  if (banks_hit != adds.size()) tb_error($sformatf("%0d of %0d rules in banks 0 and %0d", banks_hit, adds.size(), BANKS / 2));
  commit_run();

  // the target key sends a probe per tuple to each of the two banks, so their queues stay full
  for (int n = 0; n < 9; n++) stream_pool.push_back(target);
  stream_pool.push_back(random_key(8));
  hitless_stream_start();
  measure_start();
  repeat (300) @(posedge vif.clk);

  // the best rule goes, a better one and a worse one arrive, and set 9 changes its default
  best = adds.size() - 1;
  best_prio = 16'(100 + 10 * best);
  cmd_expect(cmd_delete(chosen[best], target, 20'(2000 + best)), STATUS_OK);
  cmd_run(cmd_add(chosen[0], target, best_prio + 16'd5, ACTION_LOG, 20'(3000)));
  cmd_run(cmd_add(chosen[1], target, 16'd50, ACTION_ALLOW, 20'(3001)));
  cmd_run(cmd_set_default(12'd9, ACTION_ALLOW));
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  repeat (300) @(posedge vif.clk);

  // a second flip back, also under a full queue
  cmd_expect(cmd_delete(chosen[0], target, 20'(3000)), STATUS_OK);
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  throughput = measure_stop();
  hitless_finish_stream(300);
  $display("FIGURE queued_throughput=%0.3f keys/clock", throughput);
endtask
