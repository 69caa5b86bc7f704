task test_idle_key();
  cza_key_t single[$];
  cza_key_t table_key;
  cza_key_t cam_key;
  cza_key_t both_key;
  cza_key_t variant;
  cza_key_t mask;

  tb_start();
  set_tuples(TUPLES);
  table_key = random_key(4);
  cam_key = random_key(4);
  both_key = random_key(4);
  mask = random_key(4);
  mask.set_id = '1;
  cmd_run(cmd_add(3 % TUPLES, table_key, 16'd20, ACTION_ALLOW, 20'd11));
  cmd_run(cmd_add_ternary(cam_key, mask, 16'd30, ACTION_LOG, 20'd12));
  cmd_run(cmd_add(1, both_key, 16'd40, ACTION_ALLOW, 20'd13));
  cmd_run(cmd_add_ternary(both_key, mask, 16'd41, ACTION_LOG, 20'd14));
  commit_run();
  variant = (random_key(4) & ~model.tuple_mask[3 % TUPLES]) | (table_key & model.tuple_mask[3 % TUPLES]);

  // one key at a time into an empty engine
  single.push_back(table_key);
  single.push_back(cam_key);
  single.push_back(both_key);
  single.push_back(variant);
  single.push_back(random_key(4));
  single.push_back(table_key);
  foreach (single[i]) begin
    cza_key_t one[$];
    one.push_back(single[i]);
    repeat (200) @(posedge vif.clk);
    send_keys(one);
    wait_results();
    if (checked != i + 1) tb_error($sformatf("key %0d gave no result", i));
  end
  if (hits < 5) tb_error($sformatf("%0d of the single keys hit", hits));
endtask
