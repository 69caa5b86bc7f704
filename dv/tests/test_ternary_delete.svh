task ternary_add_at(cza_key_t value, int unsigned index, string label);
  tb_command command;
  cza_key_t mask;
  mask = random_key(1) & random_key(1);
  mask.set_id = '1;
  command = cmd_add_ternary(value, mask, 16'($urandom_range(999, 1)), cza_action_e'($urandom_range(2)),
                            20'(hitless_rule_id()));
  cmd_expect(command, STATUS_OK);
  if (command.result != 32'(index))
    tb_error($sformatf("%s: add ternary answered index %0d, expected %0d", label, command.result, index));
endtask

function logic [19:0] ternary_rule_at(int unsigned index);
  foreach (model.ternary_rules[i]) if (model.ternary_rules[i].index == index) return model.ternary_rules[i].rule_id;
  tb_error($sformatf("no ternary rule at index %0d", index));
  return '0;
endfunction

task test_ternary_delete();
  cza_key_t values[$];
  logic [19:0] rule_id;
  logic [31:0] cam_used;
  ref_ternary_rule_t remaining[$];

  tb_start();
  set_tuples(TUPLES);
  hitless_load(40, 4);

  for (int unsigned n = 0; n < 12; n++) values.push_back(random_key(4));
  for (int unsigned n = 0; n < 8; n++) ternary_add_at(values[n], n, "initial");
  commit_run();

  for (int n = 0; n < 300; n++) begin
    stream_pool.push_back(values[$urandom_range(values.size() - 1)]);
    stream_pool.push_back(key_for_rule(model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)]));
    stream_pool.push_back(random_key(4));
  end
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);

  // committed entries stay occupied until cleanup
  cmd_expect(cmd_delete_ternary(2, ternary_rule_at(2)), STATUS_OK);
  cmd_expect(cmd_delete_ternary(5, ternary_rule_at(5)), STATUS_OK);
  cmd_expect(cmd_delete_ternary(2, ternary_rule_at(2)), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete_ternary(3, ternary_rule_at(3) ^ 20'd1), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete_ternary(9, 20'd1), STATUS_NOT_FOUND);
  ternary_add_at(values[8], 8, "deleted entries still held");

  // an entry added and deleted in one transaction is free at once
  ternary_add_at(values[9], 9, "added in the transaction");
  rule_id = ternary_rule_at(9);
  cmd_expect(cmd_delete_ternary(9, rule_id), STATUS_OK);
  ternary_add_at(values[10], 9, "reuse of the released entry");
  repeat (200) @(posedge vif.clk);
  commit_run();
  status_run();

  // cleanup freed entries 2 and 5
  ternary_add_at(values[11], 2, "after cleanup");
  ternary_add_at(values[2], 5, "after cleanup");
  repeat (200) @(posedge vif.clk);
  commit_run();
  status_run();

  // every entry goes
  remaining = model.ternary_rules;
  foreach (remaining[i]) cmd_expect(cmd_delete_ternary(remaining[i].index, remaining[i].rule_id), STATUS_OK);
  commit_run();
  status_run();
  reg_read(REG_CAM_USED, cam_used);
  if (cam_used != model.cam_entries()) tb_error($sformatf("CAM_USED %0d, expected %0d", cam_used, model.cam_entries()));
  hitless_finish_stream(300);
endtask
