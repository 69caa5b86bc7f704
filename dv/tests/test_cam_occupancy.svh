task test_cam_occupancy();
  int unsigned tuple;
  int unsigned left;
  int unsigned right;
  tb_command command;
  tb_command ternary;
  cza_key_t value;
  cza_key_t gone[$];

  tb_start();
  set_tuples(TUPLES);
  reserved_buckets.delete();
  tuple = hitless_wide_tuple(64);
  left = hitless_free_bucket(1'b0);
  right = hitless_free_bucket(1'b1);

  ternary = cmd_add_ternary(random_key(4), '1, 16'd300, ACTION_LOG, 20'(hitless_rule_id()));
  cmd_run(ternary);
  commit_run();
  status_run();
  collision_counts("ternary rule committed");

  // a ternary rule staged and deleted in one transaction frees its entry at once
  command = cmd_add_ternary(random_key(4), '1, 16'd400, ACTION_DENY, 20'(hitless_rule_id()));
  cmd_run(command);
  collision_counts("ternary rule staged");
  gone.push_back(command.key);
  cmd_expect(cmd_delete_ternary(int'(command.result[5:0]), command.rule_id), STATUS_OK);
  collision_counts("staged ternary rule deleted");
  status_run();
  collision_counts("status after the staged delete");

  // staged rules cannot move, so a fifth rule of one bucket pair goes to the CAM
  for (int n = 0; n < 4; n++)
    cmd_run(cmd_add(tuple, hitless_pair_key(tuple, left, right, 12'(n), no_goals), 16'(500 + n), ACTION_ALLOW,
                    20'(hitless_rule_id())));
  value = hitless_pair_key(tuple, left, right, 12'd4, no_goals);
  command = cmd_add(tuple, value, 16'd600, ACTION_LOG, 20'(hitless_rule_id()));
  cmd_run(command);
  if (command.status != STATUS_OK || !command.result[31])
    tb_error($sformatf("fifth rule of a full pair answered status %0d result 0x%08h", command.status, command.result));
  collision_counts("tuple rule in the CAM");
  gone.push_back(value);
  cmd_expect(cmd_delete(tuple, value, command.rule_id), STATUS_OK);
  collision_counts("staged tuple rule deleted from the CAM");
  status_run();

  // a committed entry stays counted until cleanup
  cmd_expect(cmd_delete_ternary(int'(ternary.result[5:0]), ternary.rule_id), STATUS_OK);
  collision_counts("committed ternary rule deleted");
  gone.push_back(ternary.key);
  commit_run();
  status_run();
  collision_counts("after cleanup");
  collision_lookups(gone);
endtask
