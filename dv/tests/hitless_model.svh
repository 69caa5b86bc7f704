task test_hitless_model_1();
  test_hitless_r1();
endtask

// move E into the slot that a same-transaction add left, with R re-added or C never re-added
task hitless_model_move(bit readd);
  hitless_layout_t layout;
  cza_key_t r_key;
  cza_key_t d_key;
  cza_key_t k_key;
  tb_command first;
  tb_command again;
  tb_command d_add;
  tb_command k_add;
  tb_command step;
  tb_command commit;
  longint unsigned done_cycle;

  tb_start();
  set_tuples(TUPLES);
  hitless_move_layout(layout);
  r_key = hitless_pair_key(layout.tuple, layout.x, layout.r1, 12'd4, no_goals);
  d_key = hitless_pair_key(layout.tuple, layout.x, layout.r1, 12'd5, no_goals);
  k_key = hitless_pair_key(layout.tuple, layout.x, layout.r, 12'd6, no_goals);
  for (int n = 0; n < 40; n++) begin
    stream_pool.push_back(hitless_key_of(layout.tuple, layout.e_key));
    stream_pool.push_back(hitless_key_of(layout.tuple, r_key));
    stream_pool.push_back(hitless_key_of(layout.tuple, d_key));
    stream_pool.push_back(hitless_key_of(layout.tuple, k_key));
    stream_pool.push_back(random_key(8));
  end
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);

  first = cmd_add(layout.tuple, r_key, 16'd950, ACTION_ALLOW, 20'd70);
  cmd_run(first);
  hitless_expect_location(first, "R", layout.r1, 1'b0);
  cmd_expect(cmd_delete(layout.tuple, r_key, 20'd70), STATUS_OK);
  if (readd) begin
    // D takes the freed slot so that R comes back in slot 1, then D leaves again
    d_add = cmd_add(layout.tuple, d_key, 16'd200, ACTION_LOG, 20'd71);
    cmd_run(d_add);
    hitless_expect_location(d_add, "D", layout.r1, 1'b0);
    again = cmd_add(layout.tuple, r_key, 16'd950, ACTION_ALLOW, 20'd70);
    cmd_run(again);
    hitless_expect_location(again, "R again", layout.r1, 1'b1);
    cmd_expect(cmd_delete(layout.tuple, d_key, 20'd71), STATUS_OK);
  end else begin
    d_add = cmd_add(layout.tuple, d_key, 16'd200, ACTION_LOG, 20'd71);
    cmd_run(d_add);
    hitless_expect_location(d_add, "D", layout.r1, 1'b0);
    cmd_expect(cmd_delete(layout.tuple, d_key, 20'd71), STATUS_OK);
    d_add = cmd_add(layout.tuple, d_key, 16'd200, ACTION_LOG, 20'd72);
    cmd_run(d_add);
    hitless_expect_location(d_add, "D in slot 0", layout.r1, 1'b0);
    d_add = cmd_add(layout.tuple, hitless_pair_key(layout.tuple, layout.x, layout.r1, 12'd7, no_goals), 16'd200, ACTION_LOG,
                    20'd73);
    cmd_run(d_add);
    hitless_expect_location(d_add, "second D", layout.r1, 1'b1);
    cmd_expect(cmd_delete(layout.tuple, d_key, 20'd72), STATUS_OK);
  end

  // the only way to place K is to move E into slot 0 of R1
  k_add = cmd_add(layout.tuple, k_key, 16'd300, ACTION_ALLOW, 20'd74);
  cmd_run(k_add);
  hitless_expect_location(k_add, "K after moving E", layout.x, 1'b0);
  step = cmd_delete(layout.tuple, layout.e_key, layout.e_rule);
  cmd_expect(step, STATUS_OK);
  hitless_expect_location(step, "delete of E after its move", layout.r1, 1'b0);
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  hitless_finish_stream(400);
endtask

task test_hitless_model_2();
  hitless_model_move(1'b1);
endtask

task test_hitless_model_3();
  hitless_model_move(1'b0);
endtask

task test_hitless_model_4();
  int unsigned chosen[$];
  cza_key_t target;
  real rate_first;
  real staged;
  real rate_last;
  tb_command commit;
  longint unsigned done_cycle;

  tb_start();
  set_tuples(TUPLES);
  hitless_bank_key(16, 12'd1, target, chosen);
  if (chosen.size() < 10) tb_error($sformatf("only %0d tuples share the bank pair", chosen.size()));
  hitless_probe_rate(target, 400, rate_first);

  // add and delete in one transaction; the adds set Bloom bits at once
  foreach (chosen[i]) cmd_run(cmd_add(chosen[i], target, 16'(100 + i), ACTION_ALLOW, 20'(600 + i)));
  hitless_probe_rate(target, 400, staged);
  foreach (chosen[i]) cmd_expect(cmd_delete(chosen[i], target, 20'(600 + i)), STATUS_OK);
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  hitless_probe_rate(target, 400, rate_last);
  $display("FIGURE model_4_rate_empty=%0.3f keys/clock", rate_first);
  $display("FIGURE model_4_rate_staged=%0.3f keys/clock", staged);
  $display("FIGURE model_4_rate_cleaned=%0.3f keys/clock", rate_last);
  if (staged > 0.5) tb_error($sformatf("rate %0.3f with %0d positive tuples: the probe count is not visible", staged,
                                       chosen.size()));
  if (rate_last < 0.9) tb_error($sformatf("rate %0.3f after cleanup: Bloom bits of deleted rules stayed set", rate_last));
endtask

task test_hitless_model_5();
  test_hitless_c1();
endtask

task test_hitless_model_6();
  int unsigned chosen[$];
  cza_key_t target;
  cza_key_t partner[$];
  hitless_goal_t goals[$];
  real rate_first;
  real rate_last;
  tb_command commit;
  longint unsigned done_cycle;
  ref_bloom_t first;
  ref_bloom_t second;
  cza_key_t found;
  cza_key_t base;

  tb_start();
  set_tuples(TUPLES);
  hitless_bank_key(16, 12'd1, target, chosen);
  if (chosen.size() < 10) tb_error($sformatf("only %0d tuples share the bank pair", chosen.size()));

  // in every tuple a second rule whose hash A picks the same Bloom word
  foreach (chosen[i]) begin
    goals.delete();
    goals.push_back(hitless_bloom_goal(chosen[i], hitless_hash_a(chosen[i], target)));
    goals[0].care[12:7] = '0;
    goals[0].want[12:7] = '0;
    base = random_key(1);
    base.set_id = 12'd2;
    if (!hitless_solve(goals, base, found)) tb_error($sformatf("no partner key in tuple %0d", chosen[i]));
    first = ref_bloom(hitless_hash_a(chosen[i], target), CFG.bloom_words);
    second = ref_bloom(hitless_hash_a(chosen[i], found), CFG.bloom_words);
    if (first.word != second.word) tb_error("partner key picks another Bloom word");
    partner.push_back(found);
  end
  foreach (chosen[i]) begin
    cmd_run(cmd_add(chosen[i], target, 16'(100 + i), ACTION_ALLOW, 20'(600 + i)));
    cmd_run(cmd_add(chosen[i], partner[i], 16'(100 + i), ACTION_LOG, 20'(700 + i)));
  end
  commit_run();
  hitless_wait_cleanup(done_cycle);
  hitless_probe_rate(target, 400, rate_first);

  // both deletes of one word are walked back to back
  foreach (chosen[i]) begin
    cmd_expect(cmd_delete(chosen[i], target, 20'(600 + i)), STATUS_OK);
    cmd_expect(cmd_delete(chosen[i], partner[i], 20'(700 + i)), STATUS_OK);
  end
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  hitless_probe_rate(target, 400, rate_last);
  $display("FIGURE model_6_rate_live=%0.3f keys/clock", rate_first);
  $display("FIGURE model_6_rate_cleaned=%0.3f keys/clock", rate_last);
  if (rate_first > 0.5) tb_error($sformatf("rate %0.3f with live rules: the probe count is not visible", rate_first));
  if (rate_last < 0.9) tb_error($sformatf("rate %0.3f after cleanup: Bloom bits of deleted rules stayed set", rate_last));

  // one of them again, added and deleted
  cmd_run(cmd_add(chosen[0], target, 16'd100, ACTION_ALLOW, 20'd600));
  commit_run();
  hitless_wait_cleanup(done_cycle);
  cmd_expect(cmd_delete(chosen[0], target, 20'd600), STATUS_OK);
  commit_run();
  hitless_wait_cleanup(done_cycle);
  stream_pool.delete();
  stream_pool.push_back(target);
  stream_pool.push_back(partner[0]);
  stream_pool.push_back(random_key(4));
  hitless_stream_start();
  hitless_finish_stream(300);
endtask

task test_hitless_model_7();
  hitless_layout_t layout;
  tb_command commit;
  logic [31:0] state;
  longint unsigned done_cycle;

  tb_start();
  set_tuples(TUPLES);
  hitless_move_layout(layout);
  for (int n = 0; n < 20; n++) stream_pool.push_back(hitless_key_of(layout.tuple, layout.e_key));
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);
  cmd_expect(cmd_delete(layout.tuple, layout.e_key, layout.e_rule), STATUS_OK);

  // the output stalls as the commit is written, so the keys around the edge wait
  commit = cmd_commit();
  ready_percent = 0;
  cmd_issue(commit);
  rsp_drain();
  $display("[%0d] commit answered, key count %0d", cycle, commit.result);
  repeat (300) @(posedge vif.clk);
  reg_read(REG_STATE, state);
  if (!state[2]) tb_error("cleanup finished with keys of the old generation held at the output");
  if (commit.result == 0 || commit.result >= accepted)
    tb_error($sformatf("commit count %0d with %0d keys accepted: no key on both sides of the edge", commit.result,
                       accepted));
  ready_percent = 100;
  hitless_wait_cleanup(done_cycle);
  hitless_finish_stream(300);
endtask

task test_hitless_model_8();
  hitless_layout_t layout;
  cza_key_t k_key;
  tb_command k_add;
  tb_command commit;
  logic [31:0] level;
  longint unsigned done_cycle;

  tb_start();
  set_tuples(TUPLES);
  hitless_move_layout(layout);
  k_key = hitless_pair_key(layout.tuple, layout.x, layout.r, 12'd6, no_goals);
  for (int n = 0; n < 20; n++) stream_pool.push_back(hitless_key_of(layout.tuple, layout.e_key));
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);

  // the move of E cannot finish while keys from rate_first its copy are held at the output
  ready_percent = 0;
  repeat (20) @(posedge vif.clk);
  k_add = cmd_add(layout.tuple, k_key, 16'd300, ACTION_ALLOW, 20'd74);
  cmd_issue(k_add);
  repeat (600) @(posedge vif.clk);
  reg_read(REG_RSP_LEVEL, level);
  if (level != 0) tb_error("the forced move finished with keys from rate_first its copy still held");
  ready_percent = 100;
  rsp_drain();
  hitless_expect_location(k_add, "K after moving E", layout.x, 1'b0);
  repeat (200) @(posedge vif.clk);
  hitless_run_commit(commit);
  hitless_wait_cleanup(done_cycle);
  hitless_finish_stream(300);
endtask
