task test_equal_priority();
  localparam logic [15:0] PRIO = 16'd500;
  int unsigned rounds;
  int unsigned next_id;
  int unsigned lowest[$];
  cza_key_t targets[$];
  cza_key_t keys[$];
  cza_key_t target;
  cza_key_t mask;
  cza_result_t expected;
  logic [19:0] id;
  logic [19:0] low;
  int unsigned tuple;

  tb_start();
  set_tuples(TUPLES);
  rounds = CAM_ENTRIES / 4;
  next_id = 100;

  // every round holds several equal-priority matches in the table and the CAM
  for (int unsigned r = 0; r < rounds; r++) begin
    target = random_key(1);
    target.set_id = 12'(r);
    low = '1;
    for (int unsigned n = 0; n < 5; n++) begin
      tuple = $urandom_range(TUPLES - 1);
      id = 20'(next_id + $urandom_range(50));
      next_id += 60;
      if (id < low) low = id;
      cmd_issue(cmd_add(tuple, target, PRIO, cza_action_e'($urandom_range(2)), id));
    end
    for (int unsigned n = 0; n < 2; n++) begin
      mask = random_key(1) & random_key(1);
      mask.set_id = '1;
      id = (r % 2 == 0) ? 20'(2 + 2 * r + n) : 20'(next_id + $urandom_range(50));
      next_id += 60;
      if (id < low) low = id;
      cmd_issue(cmd_add_ternary(target, mask, PRIO, cza_action_e'($urandom_range(2)), id));
    end

    // lower priority with the lowest ID, higher priority in another set
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), target, PRIO - 1, ACTION_LOG, 20'd0));
    target.set_id = 12'(r + 64);
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), target, PRIO + 1, ACTION_LOG, 20'(next_id)));
    target.set_id = 12'(r);
    next_id += 60;

    // one rule both in a tuple and in the CAM
    if (r == 0) begin
      mask = '1;
      cmd_issue(cmd_add(0, target, PRIO, ACTION_ALLOW, 20'd1));
      cmd_issue(cmd_add_ternary(target, mask, PRIO, ACTION_ALLOW, 20'd1));
      low = 20'd1;
    end
    rsp_drain();
    targets.push_back(target);
    lowest.push_back(int'(low));
  end
  commit_run();

  foreach (targets[r]) begin
    expected = model.lookup(targets[r], model.generation);
    if (!expected.hit || expected.prio != PRIO || int'(expected.rule_id) != lowest[r])
      tb_error($sformatf("round %0d: model gives rule %0d, lowest is %0d", r, expected.rule_id, lowest[r]));
  end
  for (int unsigned i = 0; i < 400; i++) begin
    target = targets[$urandom_range(targets.size() - 1)];
    if ($urandom_range(3) == 0) target = (random_key(1) & ~model.tuple_mask[$urandom_range(TUPLES - 1)]) | target;
    keys.push_back(target);
  end
  send_keys(keys, 10, 3);
  wait_results();
  if (checked != keys.size()) tb_error($sformatf("%0d of %0d keys checked", checked, keys.size()));
endtask
