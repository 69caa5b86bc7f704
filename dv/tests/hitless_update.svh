task test_hitless_update();
  int unsigned base_rules;
  int unsigned relocations;
  int unsigned deletes;
  int unsigned defaults;
  int unsigned ternaries;
  int unsigned commands;
  int unsigned relocated;
  int unsigned pick;
  longint unsigned limit;
  longint unsigned start_cycle;
  longint unsigned end_cycle;
  real throughput;
  cza_key_t target;
  cza_key_t value;
  cza_key_t mask;
  int unsigned target_left;
  int unsigned target_tuple;
  tb_command transaction[$];
  tb_command target_adds[$];
  tb_command others[$];
  tb_command commit;
  bit chosen[int unsigned];
  ref_tuple_rule_t rule;

  base_rules = 2000;
  relocations = 8;
  deletes = 80;
  defaults = 32;
  ternaries = 8;
  commands = 256;
  void'($value$plusargs("RULES=%d", base_rules));
  if (!$value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = 400 * base_rules + 3_000_000;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(base_rules, 64);
  $display("base rules %0d, CAM %0d, answered FULL %0d", model.tuple_rules.size(), model.cam_entries(), full_answers);

  // committed entries that the transaction will have to move
  hitless_reserve_model();
  for (int unsigned n = 0; n < relocations; n++) begin
    target_tuple = hitless_wide_tuple(48);
    hitless_reloc_fill(target_tuple, target, target_left);
    target_adds.push_back(cmd_add(target_tuple, target, 16'($urandom()), cza_action_e'($urandom_range(2)),
                                  20'(hitless_rule_id())));
  end
  commit_run();

  // the transaction: relocating adds first, then the rest in random order
  for (int unsigned n = 0; n < deletes; n++) begin
    do pick = $urandom_range(model.tuple_rules.size() - 1);
    while (chosen.exists(pick) || model.tuple_rules[pick].in_cam || 32'(model.tuple_rules[pick].rule_id) > base_rules);
    chosen[pick] = 1'b1;
    rule = model.tuple_rules[pick];
    others.push_back(cmd_delete(rule.tuple, key_for_rule(rule), rule.rule_id));
  end
  for (int unsigned n = 0; n < defaults; n++) begin
    others.push_back(cmd_set_default(12'($urandom_range(63)), cza_action_e'($urandom_range(2))));
  end
  for (int unsigned n = 0; n < ternaries; n++) begin
    value = random_key(64);
    mask = '0;
    mask.set_id = '1;
    mask.src_addr[127:124] = '1;
    others.push_back(cmd_add_ternary(value, mask, 16'($urandom()), cza_action_e'($urandom_range(2)),
                                     20'(hitless_rule_id())));
  end
  while (others.size() + target_adds.size() < commands) begin
    others.push_back(cmd_add($urandom_range(TUPLES - 1), random_key(64), 16'($urandom()),
                             cza_action_e'($urandom_range(2)), 20'(hitless_rule_id())));
  end
  others.shuffle();
  foreach (target_adds[i]) transaction.push_back(target_adds[i]);
  foreach (others[i]) transaction.push_back(others[i]);

  // keys hit old rules, deleted rules and new rules, or miss into changed defaults
  for (int unsigned n = 0; n < 1000; n++) begin
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    stream_pool.push_back(key_for_rule(rule));
  end
  foreach (transaction[i]) begin
    if (transaction[i].opcode inside {OPCODE_ADD, OPCODE_DELETE, OPCODE_ADD_TERNARY}) begin
      mask = (transaction[i].opcode == OPCODE_ADD_TERNARY) ? transaction[i].mask : model.tuple_mask[transaction[i].tuple];
      for (int n = 0; n < 3; n++) stream_pool.push_back((random_key(64) & ~mask) | (transaction[i].key & mask));
    end
  end
  for (int unsigned n = 0; n < 1000; n++) stream_pool.push_back(random_key(64));

  ready_percent = 100;
  hitless_stream_start();
  repeat (200) @(posedge vif.clk);

  // update window: first command to the end of cleanup
  measure_start();
  start_cycle = cycle;
  foreach (transaction[i]) begin
    cmd_issue(transaction[i]);
    if (outstanding.size() >= 4) rsp_collect();
  end
  rsp_drain();
  hitless_run_commit(commit);
  hitless_wait_cleanup(end_cycle);
  throughput = measure_stop();
  hitless_finish_stream(500);

  relocated = 0;
  foreach (target_adds[i]) begin
    if (target_adds[i].status == STATUS_OK && !target_adds[i].result[31]) relocated++;
    else tb_error($sformatf("add tag %0d needed a relocation and answered status %0d result 0x%08h", target_adds[i].tag,
                            target_adds[i].status, target_adds[i].result));
  end
  $display("FIGURE update_throughput=%0.3f keys/clock", throughput);
  $display("FIGURE update_window=%0d cycles", end_cycle - start_cycle);
  $display("FIGURE update_relocations=%0d of %0d", relocated, target_adds.size());
  $display("commit count %0d, transaction FULL %0d, TRANSACTION_FULL %0d", commit.result, full_answers,
           transaction_full_answers);
  if (throughput < 0.90) tb_error($sformatf("throughput %0.3f below 0.90 over the update window", throughput));
endtask
