task test_reset_traffic();
  cza_key_t keys[$];
  cza_key_t probe[$];
  ref_tuple_rule_t rule;
  logic [31:0] value;
  cza_axil_resp_e resp;
  longint unsigned release_cycle;
  int unsigned next_id;

  tb_start();
  set_tuples(TUPLES);
  for (int unsigned i = 0; i < 200; i++) begin
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(8), 16'($urandom()), cza_action_e'($urandom_range(2)),
                      20'(i + 1)));
    if (outstanding.size() >= 4) rsp_collect();
  end
  rsp_drain();
  commit_run();
  for (int unsigned i = 0; i < 4000; i++) begin
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    keys.push_back(key_for_rule(rule));
  end

  // keys and commands in flight when reset is asserted
  ready_percent = 70;
  next_id = 5000;
  $display("[%0d] traffic and commands", cycle);
  fork
    begin
      fork
        send_keys(keys, 5, 2);
        forever begin
          cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(8), 16'($urandom()), ACTION_LOG, 20'(next_id++)));
          if (outstanding.size() >= 3) rsp_collect();
        end
      join_none
      repeat (600 + $urandom_range(200)) @(posedge vif.clk);
      #3;
      vif.rst_n = 1'b0;
      $display("[%0d] reset with %0d keys in flight", cycle, accepted - emitted);
      disable fork;
    end
  join
  if (accepted == emitted) tb_error("no key in flight at reset");
  vif.key_valid = 1'b0;
  vif.aw_valid = 1'b0;
  vif.w_valid = 1'b0;
  vif.ar_valid = 1'b0;
  sb_clear();
  model.reset();
  cmd_free_estimate = 0;
  repeat (3) @(posedge vif.clk);
  ready_percent = 100;

  // a key and a register read in the first cycle after reset
  @(negedge vif.clk);
  vif.rst_n = 1'b1;
  release_cycle = cycle;
  probe.push_back(keys[0]);
  fork
    send_keys(probe);
    begin
      axil_read(REG_ID, value, resp);
      if (resp != AXIL_OKAY || value != ID_VALUE)
        tb_error($sformatf("ID read after reset answered %0d with 0x%08h", resp, value));
      if (cycle - release_cycle > 20) tb_error($sformatf("ID read took %0d cycles", cycle - release_cycle));
    end
  join
  if (cycle - release_cycle < longint'(CFG.bloom_words))
    tb_error($sformatf("key accepted %0d cycles after reset, before the walk", cycle - release_cycle));
  wait_results();
  if (checked != 1) tb_error($sformatf("%0d results after reset, expected 1", checked));

  // normal operation afterwards
  set_tuples(TUPLES);
  for (int unsigned i = 0; i < 200; i++) begin
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(8), 16'($urandom()), cza_action_e'($urandom_range(2)),
                      20'(i + 1)));
    if (outstanding.size() >= 4) rsp_collect();
  end
  rsp_drain();
  commit_run();
  status_run();
  keys.delete();
  for (int unsigned i = 0; i < 1000; i++) begin
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    keys.push_back(($urandom_range(1) == 0) ? key_for_rule(rule) : random_key(8));
  end
  send_keys(keys);
  wait_results();
  if (checked != 1 + keys.size()) tb_error($sformatf("%0d keys checked after reset", checked));
endtask
