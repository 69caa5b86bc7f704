// status waits for cleanup, so every answer below follows a finished walk
task cleanup_commit(string label);
  logic [31:0] state;
  commit_run();
  status_run();
  reg_read(REG_STATE, state);
  if (state[2] || state[3]) tb_error($sformatf("%s: STATE 0x%08h after the status answer", label, state));
endtask

task test_cleanup_completion();
  tb_command command;
  ref_tuple_rule_t deleted[$];
  cza_key_t keys[$];

  tb_start();
  set_tuples(TUPLES);
  cleanup_commit("empty transaction");

  // add records only
  for (int n = 0; n < 6; n++)
    cmd_run(cmd_add(n % TUPLES, random_key(4), 16'(100 + n), cza_action_e'(n % 3), 20'(hitless_rule_id())));
  cleanup_commit("adds");

  // delete records, whose counters cleanup decrements
  for (int n = 0; n < 3; n++) deleted.push_back(model.tuple_rules[n]);
  foreach (deleted[i]) cmd_expect(cmd_delete(deleted[i].tuple, deleted[i].key, deleted[i].rule_id), STATUS_OK);
  cleanup_commit("deletes");

  // default and CAM records
  cmd_run(cmd_set_default(12'd1, ACTION_LOG));
  command = cmd_add_ternary(random_key(4), '1, 16'd50, ACTION_DENY, 20'(hitless_rule_id()));
  cmd_run(command);
  cleanup_commit("default and ternary add");
  cmd_expect(cmd_delete_ternary(int'(command.result[5:0]), command.rule_id), STATUS_OK);
  cmd_expect(cmd_delete(model.tuple_rules[0].tuple, model.tuple_rules[0].key, model.tuple_rules[0].rule_id),
             STATUS_OK);
  cleanup_commit("ternary and table deletes");
  cleanup_commit("second empty transaction");

  foreach (deleted[i]) keys.push_back(key_for_rule(deleted[i]));
  collision_lookups(keys);
endtask
