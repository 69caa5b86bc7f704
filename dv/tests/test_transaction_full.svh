task transaction_counts(string label, logic [31:0] table_used, logic [31:0] cam_used, logic [31:0] touched_used);
  logic [31:0] value[3];
  reg_read(REG_TABLE_USED, value[0]);
  reg_read(REG_CAM_USED, value[1]);
  reg_read(REG_TOUCHED_USED, value[2]);
  if (value[0] != table_used || value[1] != cam_used || value[2] != touched_used)
    tb_error($sformatf("%s: TABLE_USED %0d CAM_USED %0d TOUCHED_USED %0d, expected %0d %0d %0d", label, value[0],
                       value[1], value[2], table_used, cam_used, touched_used));
endtask

task test_transaction_full();
  int unsigned records;
  int unsigned committed;
  ref_tuple_rule_t kept;
  ref_tuple_rule_t rule;
  tb_command command;
  cza_key_t spare;
  logic [19:0] spare_rule;

  tb_start();
  set_tuples(TUPLES);
  records = CFG.touched_records;

  // committed rules to delete and to look up
  for (int unsigned i = 0; i < 8; i++) begin
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(16), 16'($urandom()), cza_action_e'($urandom_range(2)),
                      20'(hitless_rule_id())));
    if (outstanding.size() >= 4) rsp_collect();
  end
  cmd_issue(cmd_add_ternary(random_key(16), random_key(1) | random_key(1), 16'd300, ACTION_LOG,
                            20'(hitless_rule_id())));
  rsp_drain();
  commit_run();
  committed = model.tuple_rules.size();
  kept = model.tuple_rules[committed - 1];

  for (int n = 0; n < 200; n++) begin
    rule = model.tuple_rules[$urandom_range(committed - 1)];
    stream_pool.push_back(key_for_rule(rule));
    stream_pool.push_back(random_key(16));
  end
  hitless_stream_start();

  // every record kind, until the list holds exactly its capacity
  for (int unsigned i = 0; touched + outstanding.size() < records; i++) begin
    case (i % 16)
      0: cmd_issue(cmd_set_default(12'($urandom_range(15)), cza_action_e'($urandom_range(2))));
      5: begin
        if (i / 16 < committed - 1) begin
          rule = model.tuple_rules[i / 16];
          cmd_issue(cmd_delete(rule.tuple, rule.key, rule.rule_id));
        end else begin
          cmd_issue(cmd_set_default(12'($urandom_range(15)), cza_action_e'($urandom_range(2))));
        end
      end
      9: cmd_issue(cmd_add_ternary(random_key(16), random_key(1) | random_key(1), 16'($urandom()),
                                   cza_action_e'($urandom_range(2)), 20'(hitless_rule_id())));
      default: cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(16), 16'($urandom()),
                                 cza_action_e'($urandom_range(2)), 20'(hitless_rule_id())));
    endcase
    if (outstanding.size() >= 4) rsp_collect();
  end
  rsp_drain();
  if (touched != records) tb_error($sformatf("%0d records staged, expected %0d", touched, records));
  transaction_counts("list full", model.table_entries(), model.cam_entries(), records);

  // every command that needs a record is refused, whatever else would apply
  spare = random_key(16);
  spare_rule = 20'(hitless_rule_id());
  cmd_expect(cmd_add(0, spare, 16'd900, ACTION_ALLOW, spare_rule), STATUS_TRANSACTION_FULL);
  cmd_expect(cmd_add_ternary(spare, '1, 16'd900, ACTION_ALLOW, spare_rule), STATUS_TRANSACTION_FULL);
  cmd_expect(cmd_delete(kept.tuple, kept.key, kept.rule_id), STATUS_TRANSACTION_FULL);
  cmd_expect(cmd_delete(0, spare, spare_rule), STATUS_TRANSACTION_FULL);
  cmd_expect(cmd_delete_ternary(model.ternary_rules[0].index, model.ternary_rules[0].rule_id),
             STATUS_TRANSACTION_FULL);
  cmd_expect(cmd_set_default(12'd3, ACTION_LOG), STATUS_TRANSACTION_FULL);

  // commands without a record keep their own checks
  cmd_expect(cmd_set_tuple(kept.tuple, tuple_shape(kept.tuple + 1)), STATUS_TUPLE_BUSY);
  cmd_expect(cmd_raw(OPCODE_ADD, 11, 11), STATUS_BAD_LENGTH);
  status_run();
  transaction_counts("after refusals", model.table_entries(), model.cam_entries(), records);

  // the commit empties the list, and the refused commands then run
  commit_run();
  status_run();
  transaction_counts("committed", model.table_entries(), model.cam_entries(), 0);
  command = cmd_add(0, spare, 16'd900, ACTION_ALLOW, spare_rule);
  cmd_expect(command, STATUS_OK);
  cmd_expect(cmd_delete(kept.tuple, kept.key, kept.rule_id), STATUS_OK);
  cmd_expect(cmd_set_default(12'd3, ACTION_LOG), STATUS_OK);
  transaction_counts("next transaction", model.table_entries(), model.cam_entries(), 3);
  commit_run();
  status_run();
  stream_pool.push_back(spare);
  stream_pool.push_back(key_for_rule(kept));
  hitless_finish_stream(500);
endtask
