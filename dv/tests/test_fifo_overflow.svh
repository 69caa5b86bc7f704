task test_fifo_overflow();
  tb_command sent[$];
  tb_command open_command;
  tb_command command;
  cza_key_t keys[$];
  cza_key_t probe;
  logic [31:0] value;
  bit dropping;
  int unsigned refused;
  int unsigned count;

  tb_start();

  // commands written with no response read, more words than both FIFOs and the parser hold
  count = CFG.cmd_fifo_words / 2 + CFG.rsp_fifo_entries + 32;
  write_log.delete();
  write_logging = 1'b1;
  for (int unsigned i = 0; i < count; i++) begin
    command = cmd_set_default(12'(100 + i), cza_action_e'(i % 3));
    cmd_write(command, 1'b0);
    sent.push_back(command);
  end
  write_logging = 1'b0;

  // after a refused write, payload is refused until a header is taken
  dropping = 1'b0;
  refused = 0;
  foreach (write_log[i]) begin
    if (!write_log[i].okay) refused++;
    if (write_log[i].header) begin
      dropping = !write_log[i].okay;
    end else if (dropping && write_log[i].okay) begin
      tb_error($sformatf("payload write %0d taken after a refused write", i));
    end else if (!write_log[i].okay) begin
      dropping = 1'b1;
    end
  end
  if (refused == 0) tb_error("no write was refused");
  $display("writes %0d, refused %0d", write_log.size(), refused);
  reg_read(REG_STICKY, value);
  if (!value[0]) tb_error($sformatf("STICKY 0x%0h after refused writes", value));

  // every taken header answers, a short command with ABORTED
  open_command = null;
  foreach (sent[i]) begin
    if (sent[i].header_dropped) continue;
    if (open_command != null) begin
      open_command.expect_status = int'(STATUS_ABORTED);
      outstanding.push_back(open_command);
      open_command = null;
    end
    if (sent[i].bus_errors == 0) outstanding.push_back(sent[i]);
    else open_command = sent[i];
  end
  rsp_drain();
  repeat (100) @(posedge vif.clk);
  reg_read(REG_RSP_LEVEL, value);
  if (value != 0) tb_error($sformatf("RSP_LEVEL %0d after the drain", value));
  reg_read(REG_CMD_FREE, value);
  if (value != CFG.cmd_fifo_words) tb_error($sformatf("CMD_FREE %0d after the drain", value));
  reg_write(REG_STICKY, 32'h3);
  reg_read(REG_STICKY, value);
  if (value[1:0] != 2'b00) tb_error($sformatf("STICKY 0x%0h after clearing", value));

  // the engine goes on with new commands
  if (open_command != null) begin
    open_command.expect_status = int'(STATUS_ABORTED);
    outstanding.push_back(open_command);
  end
  cmd_run(cmd_set_default(12'd5, ACTION_ALLOW));
  commit_run();
  status_run();
  for (int unsigned s = 0; s <= count; s++) begin
    probe = random_key(1);
    probe.set_id = (s == count) ? 12'd5 : 12'(100 + s);
    keys.push_back(probe);

    // a smaller default table reduces the set ID to its low bits
    if (CFG.default_sets < 4096) begin
      probe.set_id += 12'(CFG.default_sets);
      keys.push_back(probe);
    end
  end
  send_keys(keys);
  wait_results();
  if (checked != keys.size()) tb_error($sformatf("%0d of %0d keys checked", checked, keys.size()));
endtask
