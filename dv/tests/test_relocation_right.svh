// the only relocation chain of a new rule starts in its right bucket
task test_relocation_right();
  tb_command command;
  int unsigned moved_from;
  int unsigned moved_to;

  tb_start();
  set_tuples(TUPLES);
  reserved_buckets.delete();
  collision_tuple = hitless_wide_tuple(64);
  collision_dead_left = hitless_free_bucket(1'b0);
  collision_dead_right = hitless_free_bucket(1'b1);
  moved_from = hitless_free_bucket(1'b1);
  moved_to = hitless_free_bucket(1'b0);

  // a closed pair of full buckets
  for (int unsigned i = 0; i < 4; i++)
    collision_add(collision_dead_left, collision_dead_right, $sformatf("full pair %0d", i),
                  collision_slot((i % 2 == 0) ? collision_dead_left : collision_dead_right, i >= 2),
                  collision_slot((i % 2 == 0) ? collision_dead_left : collision_dead_right, i >= 2));

  // the right bucket holds one entry that can move to a half-full left bucket
  collision_add(moved_to, collision_dead_right, "left bucket filler", collision_slot(moved_to, 1'b0),
                collision_slot(moved_to, 1'b0));
  collision_add(moved_to, moved_from, "movable entry", collision_slot(moved_from, 1'b0),
                collision_slot(moved_to, 1'b1));
  collision_add(collision_dead_left, moved_from, "right bucket filler", collision_slot(moved_from, 1'b1),
                collision_slot(moved_from, 1'b1));
  collision_commit();
  collision_counts("buckets filled");

  collision_add(collision_dead_left, moved_from, "new rule", collision_slot(moved_from, 1'b0),
                collision_slot(moved_from, 1'b0));
  collision_counts("new rule placed");
  collision_lookups(collision_none);
  collision_commit();
  collision_lookups(collision_none);

  foreach (collision_keys[i]) begin
    command = cmd_delete(collision_tuple, collision_keys[i], collision_rules[i]);
    cmd_run(command);
    if (command.status != STATUS_OK || command.result != collision_where[i])
      tb_error($sformatf("delete of rule %0d answered status %0d result 0x%08h, expected 0x%08h", collision_rules[i],
                         command.status, command.result, collision_where[i]));
  end
  collision_commit();
  collision_counts("deleted");
  collision_lookups(collision_none);
endtask
