task test_ternary_index();
  tb_command command;
  cza_key_t value;
  cza_key_t mask;
  cza_key_t gone[$];
  cza_key_t values[$];
  int unsigned index[$];
  logic [19:0] rule[$];

  tb_start();

  // rules in the lowest free entries, with masks that leave about a quarter of the bits open
  for (int n = 0; n < 6; n++) begin
    value = random_key(4);
    mask = random_key(16) | random_key(16);
    mask.set_id = '1;
    command = cmd_add_ternary(value, mask, 16'(200 + n), cza_action_e'(n % 3), 20'(hitless_rule_id()));
    cmd_run(command);
    if (command.status != STATUS_OK || command.result != 32'(n))
      tb_error($sformatf("ternary add %0d answered status %0d result 0x%08h", n, command.status, command.result));
    index.push_back(n);
    values.push_back(value);
    rule.push_back(command.rule_id);
  end
  commit_run();
  status_run();

  // the rule ID must match, and a cleared entry is not found again
  cmd_expect(cmd_delete_ternary(index[1], rule[1] + 20'd1), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete_ternary(index[1], rule[1]), STATUS_OK);
  cmd_expect(cmd_delete_ternary(index[1], rule[1]), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete_ternary(index[5], rule[5]), STATUS_OK);
  cmd_expect(cmd_delete_ternary(CAM_ENTRIES - 1, rule[0]), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete_ternary(index[2], rule[3]), STATUS_NOT_FOUND);
  gone.push_back(values[1]);
  gone.push_back(values[5]);

  // the active generation keeps both until the commit
  collision_lookups(gone);
  commit_run();
  status_run();
  collision_lookups(gone);

  // the lowest freed entry is taken again, and a rule staged there can be deleted before its commit
  command = cmd_add_ternary(random_key(4), '1, 16'd900, ACTION_LOG, 20'(hitless_rule_id()));
  cmd_run(command);
  if (command.status != STATUS_OK || command.result != 32'(index[1]))
    tb_error($sformatf("ternary add answered status %0d result 0x%08h, expected index %0d", command.status,
                       command.result, index[1]));
  gone.push_back(command.key);
  cmd_expect(cmd_delete_ternary(index[1], command.rule_id), STATUS_OK);
  cmd_expect(cmd_delete_ternary(index[0], rule[0]), STATUS_OK);
  commit_run();
  status_run();
  collision_lookups(gone);
endtask
