task test_framing();
  tb_command command;
  cza_key_t target;
  cza_key_t keys[$];
  logic [31:0] value;
  cza_axil_resp_e resp;
  int unsigned taken;
  bit dropping;

  // reset inside a payload, then the rest of that payload
  tb_start();
  target = random_key(4);
  command = cmd_add(0, target, 16'd9, ACTION_ALLOW, 20'd77);
  reg_write(REG_CMD_HEADER, {command.tag, 8'(command.length), command.opcode});
  for (int i = 0; i < 5; i++) reg_write(REG_CMD_DATA, command.payload[i]);
  tb_start();
  for (int i = 5; i < 12; i++) reg_write(REG_CMD_DATA, command.payload[i]);
  status_run();
  repeat (50) @(posedge vif.clk);
  reg_read(REG_RSP_LEVEL, value);
  if (value != 0) tb_error($sformatf("RSP_LEVEL %0d after the leftover payload", value));
  reg_read(REG_STICKY, value);
  if (value[1:0] != 2'b10) tb_error($sformatf("STICKY 0x%0h after the leftover payload, expected 0x2", value));
  reg_write(REG_STICKY, 32'h3);

  // wrong lengths are framed by the header
  cmd_run(cmd_raw(OPCODE_ADD, 5, 5));
  cmd_run(cmd_raw(OPCODE_ADD, 30, 30));
  cmd_run(cmd_raw(OPCODE_ADD_TERNARY, 23, 23));
  cmd_run(cmd_raw(OPCODE_SET_DEFAULT, 2, 2));
  cmd_run(cmd_raw(OPCODE_COMMIT, 3, 3));
  status_run();

  // a header ahead of the end of the payload
  command = cmd_add(0, target, 16'd9, ACTION_ALLOW, 20'd78);
  command.payload = command.payload[0:2];
  command.expect_status = int'(STATUS_ABORTED);
  cmd_write(command);
  outstanding.push_back(command);
  status_run();
  reg_read(REG_STICKY, value);
  if (value[1:0] != 2'b00) tb_error($sformatf("STICKY 0x%0h after length errors, expected 0", value));

  // stall the processor on a full response FIFO, then fill the command FIFO
  for (int i = 0; i < CFG.rsp_fifo_entries + 4; i++) begin
    command = cmd_status();
    cmd_write(command, 1'b0);
    outstanding.push_back(command);
  end
  repeat (300) @(posedge vif.clk);
  for (int i = 0; i < 4 * CFG.cmd_fifo_words; i++) begin
    reg_read(REG_CMD_FREE, value);
    if (value <= 6) break;
    command = cmd_status();
    cmd_write(command, 1'b0);
    outstanding.push_back(command);
  end
  if (value > 6 || value == 0) tb_error($sformatf("CMD_FREE %0d, the FIFO did not stop at a few words", value));

  // the middle of an add is refused, then its remaining payload after the drain
  command = cmd_add(0, target, 16'd9, ACTION_ALLOW, 20'd79);
  axil_write(REG_CMD_HEADER, {command.tag, 8'(command.length), command.opcode}, resp);
  if (resp != AXIL_OKAY) tb_error("add header refused with room left");
  taken = 0;
  dropping = 1'b0;
  for (int i = 0; i < 9; i++) begin
    axil_write(REG_CMD_DATA, command.payload[i], resp);
    if (resp == AXIL_OKAY) begin
      taken++;
      if (dropping) tb_error($sformatf("payload word %0d taken after a refused word", i));
    end else begin
      dropping = 1'b1;
    end
  end
  if (!dropping) tb_error("no payload word refused");
  rsp_drain();
  for (int i = 9; i < 12; i++) begin
    axil_write(REG_CMD_DATA, command.payload[i], resp);
    if (resp == AXIL_OKAY) tb_error($sformatf("payload word %0d taken after a refused word", i));
  end
  command.expect_status = int'(STATUS_ABORTED);
  outstanding.push_back(command);
  status_run();
  reg_read(REG_STICKY, value);
  if (!value[0]) tb_error($sformatf("STICKY 0x%0h after refused writes", value));

  // none of the broken adds reached the table
  commit_run();
  status_run();
  keys.push_back(target);
  keys.push_back(random_key(4));
  send_keys(keys);
  wait_results();
  if (checked != keys.size()) tb_error($sformatf("%0d of %0d keys checked", checked, keys.size()));
endtask
