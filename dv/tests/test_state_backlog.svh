// defined STATE fields
task state_backlog_read(bit generation, string when, output logic [31:0] state);
  reg_read(REG_STATE, state);
  if (state[0]) tb_error($sformatf("%s: STATE 0x%08h shows the initialisation walk busy", when, state));
  if (state[1] != generation)
    tb_error($sformatf("%s: STATE 0x%08h shows generation %0d, expected %0d", when, state, state[1], generation));
  if (state[31:16] != 16'(register_walk()))
    tb_error($sformatf("%s: STATE 0x%08h shows walk progress %0d, expected %0d", when, state, state[31:16],
                       register_walk()));
endtask

task state_backlog_idle(string when);
  logic [31:0] state;
  for (int n = 0; n < 4; n++) begin
    state_backlog_read(model.generation, when, state);
    if (state[3:2] != 2'b00) tb_error($sformatf("%s: STATE 0x%08h, expected commit and processor idle", when, state));
    repeat ($urandom_range(5, 30)) @(posedge vif.clk);
  end
endtask

task state_backlog_write(tb_command command);
  cmd_write(command, 1'b0);
  if (command.bus_errors != 0) tb_error($sformatf("command tag %0d: %0d writes refused", command.tag, command.bus_errors));
  outstanding.push_back(command);
endtask

// a held command keeps STATE[3] set, and a commit not yet taken from the command fifo leaves STATE[2] clear
task state_backlog_hold(bit generation, string when, int unsigned responses);
  logic [31:0] state;
  logic [31:0] free;
  logic [31:0] free_later;
  int unsigned seen_busy[2];
  int unsigned seen_pending[2];
  int unsigned emitted_before;

  seen_busy = '{0, 0};
  seen_pending = '{0, 0};
  emitted_before = emitted;
  reg_read(REG_CMD_FREE, free);
  for (int n = 0; n < 24; n++) begin
    state_backlog_read(generation, when, state);
    seen_busy[state[3]]++;
    seen_pending[state[2]]++;
    if (!state[3]) tb_error($sformatf("%s: STATE 0x%08h shows the processor idle with commands waiting", when, state));
    if (state[2]) tb_error($sformatf("%s: STATE 0x%08h shows a commit pending before the processor took one", when, state));
    repeat ($urandom_range(5, 25)) @(posedge vif.clk);
  end
  $display("[%0d] %s: STATE[3] read 1 in %0d and 0 in %0d of 24 reads, STATE[2] read 1 in %0d and 0 in %0d", cycle, when,
           seen_busy[1], seen_busy[0], seen_pending[1], seen_pending[0]);

  // the queued commands have not run
  reg_read(REG_CMD_FREE, free_later);
  if (free_later != free || free >= CFG.cmd_fifo_words)
    tb_error($sformatf("%s: CMD_FREE %0d then %0d with commands waiting", when, free, free_later));
  reg_expect(REG_RSP_LEVEL, "RSP_LEVEL", CFG.rsp_fifo_entries, when);
  reg_expect(REG_COMMANDS, "COMMANDS", responses, when);
  reg_expect(REG_TABLE_USED, "TABLE_USED", model.table_entries(), when);
  reg_expect(REG_CAM_USED, "CAM_USED", model.cam_entries(), when);
  reg_expect(REG_TOUCHED_USED, "TOUCHED_USED", touched, when);
  if (emitted - emitted_before < 100)
    tb_error($sformatf("%s: %0d results while the processor was held", when, emitted - emitted_before));
endtask

task test_state_backlog();
  tb_command command;
  ref_tuple_rule_t rule;
  logic [31:0] value;
  longint unsigned done_cycle;
  bit generation;
  int unsigned responses;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(80, 8);
  hitless_wait_cleanup(done_cycle);
  for (int n = 0; n < 300; n++) begin
    stream_pool.push_back(key_for_rule(model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)]));
    stream_pool.push_back(random_key(8));
  end
  ready_percent = 90;
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);
  state_backlog_idle("before the backlog");

  // response fifo full, one more status held
  reg_read(REG_COMMANDS, value);
  responses = value + CFG.rsp_fifo_entries;
  for (int unsigned n = 0; n <= CFG.rsp_fifo_entries; n++) state_backlog_write(cmd_status());
  for (int n = 0; n < 1000; n++) begin
    reg_read(REG_RSP_LEVEL, value);
    if (value == CFG.rsp_fifo_entries) break;
  end
  if (value != CFG.rsp_fifo_entries) tb_fail($sformatf("RSP_LEVEL stopped at %0d", value));
  generation = model.generation;

  // staging commands behind it
  state_backlog_write(cmd_add($urandom_range(TUPLES - 1), random_key(8), 16'd900, ACTION_ALLOW, 20'(hitless_rule_id())));
  state_backlog_write(cmd_set_default(12'd3, ACTION_LOG));
  rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
  state_backlog_write(cmd_delete(rule.tuple, key_for_rule(rule), rule.rule_id));
  state_backlog_write(cmd_add_ternary(random_key(8), random_key(8), 16'd700, ACTION_DENY, 20'(hitless_rule_id())));
  repeat (200) @(posedge vif.clk);
  state_backlog_hold(generation, "staging commands waiting", responses);

  // commit and status behind them
  state_backlog_write(cmd_commit());
  state_backlog_write(cmd_status());
  repeat (200) @(posedge vif.clk);
  state_backlog_hold(generation, "commit waiting", responses);

  // drain back to idle
  rsp_drain();
  if (model.generation == generation) tb_error("the queued commit did not flip the generation");
  hitless_wait_cleanup(done_cycle);
  state_backlog_idle("after the drain");
  reg_expect(REG_RSP_LEVEL, "RSP_LEVEL", 0, "after the drain");
  reg_expect(REG_CMD_FREE, "CMD_FREE", CFG.cmd_fifo_words, "after the drain");
  reg_expect(REG_COMMANDS, "COMMANDS", responses + 7, "after the drain");
  reg_expect(REG_TOUCHED_USED, "TOUCHED_USED", 0, "after the drain");
  reg_expect(REG_TABLE_USED, "TABLE_USED", model.table_entries(), "after the drain");
  reg_expect(REG_CAM_USED, "CAM_USED", model.cam_entries(), "after the drain");
  hitless_finish_stream(300);
endtask
