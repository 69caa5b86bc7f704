task test_response_backlog();
  tb_command command;
  logic [31:0] level;
  logic [31:0] free;
  int unsigned entries;
  int unsigned emitted_before;
  int unsigned polls;

  tb_start();
  set_tuples(TUPLES);
  hitless_load(100, 8);
  entries = CFG.rsp_fifo_entries;

  for (int n = 0; n < 300; n++) begin
    stream_pool.push_back(key_for_rule(model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)]));
    stream_pool.push_back(random_key(8));
  end
  hitless_stream_start();
  repeat (100) @(posedge vif.clk);

  // short commands, more than the response fifo holds, and no response read
  for (int unsigned n = 0; n < entries + 6; n++) begin
    if (n % 2 == 0) command = cmd_status();
    else command = cmd_set_default(12'(n % 8), cza_action_e'($urandom_range(2)));
    cmd_write(command);
    if (command.bus_errors != 0) tb_error($sformatf("command tag %0d: %0d writes refused", command.tag, command.bus_errors));
    outstanding.push_back(command);
  end

  polls = 0;
  do begin
    reg_read(REG_RSP_LEVEL, level);
    if (++polls > 1000) tb_fail($sformatf("response fifo holds %0d of %0d responses", level, entries));
  end while (level < entries);

  // the rest of the commands wait unread, and keys keep flowing
  emitted_before = emitted;
  repeat (300) @(posedge vif.clk);
  reg_read(REG_RSP_LEVEL, level);
  reg_read(REG_CMD_FREE, free);
  if (level != entries) tb_error($sformatf("RSP_LEVEL %0d while stopped, expected %0d", level, entries));
  if (free >= CFG.cmd_fifo_words) tb_error("command fifo empty while the processor waits");
  if (emitted - emitted_before < 100)
    tb_error($sformatf("%0d results in 300 cycles with the response fifo full", emitted - emitted_before));

  // every response arrives, in command order
  rsp_drain();
  reg_read(REG_RSP_LEVEL, level);
  if (level != 0) tb_error($sformatf("RSP_LEVEL %0d after the drain", level));
  commit_run();
  status_run();
  hitless_finish_stream(300);
endtask
