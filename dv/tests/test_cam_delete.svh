task cam_delete_ternary(int unsigned index, logic [19:0] rule_id, bit released);
  tb_command command;
  command = cmd_delete_ternary(index, rule_id);
  cmd_expect(command, STATUS_OK);
  if (released != !model.cam_index_used(index))
    tb_error($sformatf("delete ternary of index %0d: entry %s in the model", index, released ? "kept" : "freed"));
endtask

task cam_delete_tuple_rule(int unsigned tuple, cza_key_t value, logic [19:0] rule_id, bit in_cam);
  tb_command command;
  command = cmd_delete(tuple, value, rule_id);
  cmd_expect(command, STATUS_OK);
  if (command.result[31] != in_cam)
    tb_error($sformatf("delete of rule %0d answered 0x%08h, expected %s", rule_id, command.result,
                       in_cam ? "a CAM index" : "a table location"));
endtask

// five adds of one masked key fill both buckets and put the fifth rule in the CAM
task cam_overflow_rules(int unsigned tuple, cza_key_t value, logic [19:0] first_id, output int unsigned cam_index);
  tb_command command;
  for (int unsigned i = 0; i < 5; i++) begin
    command = cmd_add(tuple, value, 16'(400 + 10 * i), cza_action_e'(i % 3), first_id + 20'(i));
    cmd_run(command);
    if (command.status != STATUS_OK || command.result[31] != (i == 4))
      tb_error($sformatf("add %0d of one key answered status %0d result 0x%08h", i, command.status, command.result));
  end
  cam_index = int'(command.result[5:0]);
endtask

task test_cam_delete();
  tb_command command;
  cza_key_t value[$];
  cza_key_t mask[$];
  int unsigned index[4];
  int unsigned cam_index;
  int unsigned tuple;
  cza_key_t first_key;
  cza_key_t second_key;

  tb_start();
  set_tuples(TUPLES);
  for (int i = 0; i < 4; i++) begin
    value.push_back(random_key(4));
    mask.push_back(random_key(4) & random_key(4) & random_key(4));
    mask[i].set_id = '1;
  end

  // a ternary rule deleted in the transaction that added it frees its entry at once
  for (int i = 0; i < 2; i++) begin
    command = cmd_add_ternary(value[i], mask[i], 16'(300 + 10 * i), cza_action_e'(i), 20'(10 + i));
    cmd_run(command);
    index[i] = int'(command.result[5:0]);
  end
  cam_delete_ternary(index[0], 20'd10, 1'b1);
  cmd_expect(cmd_delete_ternary(index[0], 20'd10), STATUS_NOT_FOUND);
  command = cmd_add_ternary(value[2], mask[2], 16'd320, ACTION_LOG, 20'd12);
  cmd_run(command);
  index[2] = int'(command.result[5:0]);
  if (index[2] != index[0]) tb_error($sformatf("freed CAM entry %0d not reused, add took %0d", index[0], index[2]));
  collision_counts("ternary staged");
  collision_commit();
  collision_lookups(value);

  // a committed ternary rule keeps its entry until cleanup
  cam_delete_ternary(index[1], 20'd11, 1'b0);
  command = cmd_add_ternary(value[3], mask[3], 16'd330, ACTION_ALLOW, 20'd13);
  cmd_run(command);
  index[3] = int'(command.result[5:0]);
  if (index[3] == index[1]) tb_error($sformatf("CAM entry %0d reused before cleanup", index[1]));
  collision_counts("ternary deleted");
  collision_lookups(value);
  collision_commit();
  collision_counts("ternary cleaned up");
  collision_lookups(value);

  // a tuple rule in the CAM deleted in its own transaction, then one deleted after its commit
  tuple = $urandom_range(TUPLES - 1);
  first_key = random_key(4);
  cam_overflow_rules(tuple, first_key, 20'd100, cam_index);
  cam_delete_tuple_rule(tuple, first_key, 20'd104, 1'b1);
  cam_delete_tuple_rule(tuple, first_key, 20'd102, 1'b0);
  collision_counts("tuple rules staged");
  collision_commit();
  collision_counts("tuple rules committed");
  collision_lookups(value);

  second_key = random_key(4);
  cam_overflow_rules(tuple, second_key, 20'd200, cam_index);
  collision_commit();
  cam_delete_tuple_rule(tuple, second_key, 20'd204, 1'b1);
  cam_delete_tuple_rule(tuple, second_key, 20'd200, 1'b0);
  collision_counts("committed tuple rules deleted");
  collision_lookups(value);
  collision_commit();
  collision_counts("committed tuple rules cleaned up");
  collision_lookups(value);
endtask
