task test_registers();
  logic [31:0] value;
  logic [11:0] read_only[$], reserved[$];
  m_matrix_t matrix;
  reg_expect(REG_ID, 32'h435a_4354, "ID");
  reg_expect(REG_VERSION, 32'h0000_0001, "VERSION");
  reg_expect(REG_CONFIG0, {8'd8, 16'(ROWS), 8'(BANKS)}, "CONFIG0");
  reg_expect(REG_CONFIG1, {8'd64, 8'd16, 8'(EVENT_FIFO), 8'(INFLIGHT)}, "CONFIG1");
  reg_expect(REG_CONTROL, 32'hd, "CONTROL");
  reg_read(REG_STATE, value);
  if (value[4:0] != 5'b00010) fail($sformatf("STATE %h after the walk, expected idle only", value));
  reg_expect(REG_STICKY, 32'h0, "STICKY");
  reg_expect(REG_CMD_FREE, 32'd64, "CMD_FREE");
  reg_expect(REG_RSP_LEVEL, 32'h0, "RSP_LEVEL");
  reg_expect(REG_RSP_DATA, 32'h0, "RSP_DATA when empty");
  reg_expect(REG_TICK_PERIOD, 32'd575_000_000, "TICK_PERIOD");
  reg_expect(REG_TICK, 32'h0, "TICK");
  reg_expect(REG_OCCUPANCY, 32'h0, "OCCUPANCY");
  reg_expect(REG_FIFO_LEVELS, 32'h0, "FIFO_LEVELS");
  for (int i = 0; i < 16; i++) reg_expect(12'(REG_TIMEOUT + 4 * i), 32'(m_timeout_reset(i)), $sformatf("TIMEOUT[%0d]", i));
  for (int a = REG_PACKETS; a <= REG_COMMAND_ERRORS; a += 4) reg_expect(12'(a), 32'h0, $sformatf("counter %03h", a));
  m_reset_matrix(matrix);
  foreach (matrix[i]) reg_expect(12'(REG_MATRIX + 4 * i), 32'(matrix[i]), $sformatf("MATRIX[%0d]", i));

  // read-only, write-only and reserved offsets
  read_only = '{REG_ID, REG_VERSION, REG_CONFIG0, REG_CONFIG1, REG_STATE, REG_CMD_FREE, REG_RSP_DATA,
                REG_RSP_LEVEL, REG_TICK, REG_OCCUPANCY, REG_FIFO_LEVELS, REG_PACKETS, REG_EVENTS,
                REG_COMMAND_ERRORS};
  foreach (read_only[i]) reg_write(read_only[i], 32'hffff_ffff, 2'b10);
  reg_expect(REG_ID, 32'h435a_4354, "ID after a refused write");
  reg_expect(REG_PACKETS, 32'h0, "PACKETS after a refused write");
  reg_read(REG_CMD_HEADER, value, 2'b10);
  if (value != 0) fail("refused read of CMD_HEADER returned data");
  reg_read(REG_CMD_DATA, value, 2'b10);
  reserved = '{12'h01c, 12'h02c, 12'h038, 12'h03c, 12'h050, 12'h07c, 12'h0c0, 12'h0fc, 12'h130,
               12'h7fc, 12'(REG_MATRIX + 4 * 313), 12'hffc};
  foreach (reserved[i]) begin
    reg_read(reserved[i], value, 2'b10);
    if (value != 0) fail($sformatf("refused read of %03h returned %h", reserved[i], value));
    reg_write(reserved[i], 32'h1, 2'b10);
  end

  // read-write registers
  reg_write(12'(REG_TIMEOUT + 4 * 7), 32'h0000_1234);
  reg_expect(12'(REG_TIMEOUT + 4 * 7), 32'h0000_1234, "TIMEOUT[7]");
  reg_write(REG_TICK_PERIOD, 32'(256 * ROWS - 1), 2'b10);
  reg_write(REG_TICK_PERIOD, 32'(256 * ROWS));
  reg_expect(REG_TICK_PERIOD, 32'(256 * ROWS), "TICK_PERIOD");
  reg_write(REG_CONTROL, 32'h3);
  reg_expect(REG_CONTROL, 32'h3, "CONTROL");
  reg_write(REG_MATRIX, 32'h1, 2'b10);
  reg_write(REG_CONTROL, 32'h2);
  reg_read(REG_STATE, value);
  if (!value[3]) fail("STATE[3] clear while disabled, empty and idle");
  reg_write(REG_MATRIX + 4, 32'hffff_ffff);
  reg_expect(REG_MATRIX + 4, 32'h003f_ffff, "MATRIX[1]");
  reg_write(REG_CONTROL, 32'hd);
  reg_read(REG_STATE, value);
  if (value[3]) fail("STATE[3] set while enabled");
  reg_write(REG_MATRIX + 4, 32'h0, 2'b10);
  reg_expect(REG_MATRIX + 4, 32'h003f_ffff, "MATRIX[1] after a refused write");
  reg_expect(REG_STICKY, 32'h0, "STICKY");
endtask

task test_commands();
  cza_ct_req_t keys[$];
  cza_ct_req_t batch[$];
  cza_ct_req_t req;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  for (int id = 0; id < 24; id++) begin
    keys.push_back(flow(id, 1'b0, 1'b1));
    batch.push_back(flow(id, 1'b0, 1'b1));
  end
  send(batch);
  drain(0);

  foreach (keys[i]) run_command(key_command(OPCODE_LOOKUP, i % 2 ? flip(keys[i]) : keys[i]));
  run_command(key_command(OPCODE_LOOKUP, flow(500, 1'b0, 1'b0)));
  run_command(key_command(OPCODE_DELETE, flow(501, 1'b0, 1'b0)));
  run_command(key_command(OPCODE_SET_MARK, flow(502, 1'b0, 1'b0), {32'h1}));

  // insert: valid and invalid states for each protocol, present keys
  run_command(key_command(OPCODE_INSERT, connection(600, 1'b0, 8'd6), {32'h14, 32'hcafe_0001}));
  run_command(key_command(OPCODE_INSERT, connection(601, 1'b1, 8'd6), {32'h09, 32'hcafe_0002}));
  run_command(key_command(OPCODE_INSERT, connection(602, 1'b0, 8'd6), {32'h0a, 32'h0}));
  run_command(key_command(OPCODE_INSERT, connection(603, 1'b0, 8'd6), {32'h00, 32'h0}));
  run_command(key_command(OPCODE_INSERT, connection(604, 1'b0, 8'd17), {32'h0b, 32'hcafe_0004}));
  run_command(key_command(OPCODE_INSERT, connection(605, 1'b0, 8'd17), {32'h04, 32'h0}));
  run_command(key_command(OPCODE_INSERT, connection(606, 1'b0, 8'd1), {32'hfffffffa, 32'h0}));
  run_command(key_command(OPCODE_INSERT, keys[3], {32'h0a, 32'h0}));
  run_command(key_command(OPCODE_INSERT, flip(keys[4]), {32'h04, 32'h0}));

  // set mark, then packets carry it
  run_command(key_command(OPCODE_SET_MARK, keys[5], {32'h1234_5678}));
  run_command(key_command(OPCODE_SET_MARK, flip(keys[6]), {32'h8765_4321}));
  req = keys[5];
  req.commit = 1'b0;
  send({req, flip(req), keys[6]});
  drain(0);

  // delete, then the key is gone
  run_command(key_command(OPCODE_DELETE, keys[7]));
  run_command(key_command(OPCODE_DELETE, flip(keys[8])));
  run_command(key_command(OPCODE_LOOKUP, keys[7]));
  send({keys[7], keys[8]});
  drain(0);

  // reads of every slot of bank 0 row pairs with entries, and handles outside the build
  for (int row = 0; row < ROWS; row += ROWS / 8) begin
    for (int slot = 0; slot < 4; slot++) begin
      read_slot(m_handle(0, 0, row, slot));
      read_slot(m_handle(BANKS - 1, 1, row, slot));
    end
  end
  foreach (keys[i]) begin
    int bank, row0, row1;
    model.locate(m_canonical(keys[i]), bank, row0, row1);
    for (int slot = 0; slot < 4; slot++) read_slot(m_handle(bank, 0, row0, slot));
  end
  if (BANKS < 16) read_slot(m_handle(BANKS, 0, 0, 0));
  if (ROWS < 512) read_slot(m_handle(0, 1, ROWS, 1));
  read_slot(32'hffff_0000 | m_handle(0, 0, 1, 1));

  // flush of one zone, then of the whole table
  run_command(plain_command(OPCODE_FLUSH, {32'h0002_0001}));
  run_command(plain_command(OPCODE_FLUSH, {32'h0009_0001}));
  foreach (keys[i]) if (i % 5 == 2) run_command(key_command(OPCODE_LOOKUP, keys[i]));
  run_command(plain_command(OPCODE_FLUSH, {32'h0002_0000}));
  reg_expect(REG_OCCUPANCY, 32'h0, "OCCUPANCY after a flush of the table");
  drain();
  figure($sformatf("commands: %0d answered", next_tag - 1));
  reg_expect(REG_COMMANDS, 32'(next_tag - 1), "COMMANDS");
  check_counters();
endtask

// raw command words: framing, opcode and length errors, aborts and overflow
task cmd_write(logic [11:0] address, logic [31:0] data, output logic [1:0] response);
  axil_write(address, data, response, int'($urandom_range(0, 2)));
endtask

task expect_response(logic [15:0] tag, cza_ct_status_e status, int words = 0);
  logic [31:0] level, header, word;
  longint start;
  start = cycle;
  do begin
    reg_read(REG_RSP_LEVEL, level);
  end while (level == 0 && cycle - start < 5000);
  reg_read(REG_RSP_DATA, header);
  model.count["commands"]++;
  if (status != STATUS_OK) model.count["command_errors"]++;
  if (header[31:16] != tag || header[7:0] != status || (words >= 0 && header[15:8] != words)) begin
    fail($sformatf("response %h, expected tag %0d status %s with %0d words", header, tag, status.name(), words));
  end
  for (int w = 0; w < int'(header[15:8]); w++) reg_read(REG_RSP_DATA, word);
endtask

task test_command_errors();
  logic [1:0] response;
  logic [31:0] value, sticky;
  cza_ct_req_t absent;
  tb_command lookup;
  int complete, errors_before;
  logic [15:0] tag;
  int statuses[$];
  poll_responses = 1'b0;
  absent = flow(900, 1'b0, 1'b0);
  lookup = key_command(OPCODE_LOOKUP, absent);

  // unknown opcodes, with and without payload
  cmd_write(REG_CMD_HEADER, {16'd1, 8'd0, 8'h00}, response);
  expect_response(1, STATUS_BAD_OPCODE);
  cmd_write(REG_CMD_HEADER, {16'd2, 8'd2, 8'h07}, response);
  cmd_write(REG_CMD_DATA, 32'h1, response);
  cmd_write(REG_CMD_DATA, 32'h2, response);
  expect_response(2, STATUS_BAD_OPCODE);
  cmd_write(REG_CMD_HEADER, {16'd3, 8'd0, 8'hff}, response);
  expect_response(3, STATUS_BAD_OPCODE);

  // lengths that differ from the opcode's
  cmd_write(REG_CMD_HEADER, {16'd4, 8'd9, 8'h03}, response);
  for (int w = 0; w < 9; w++) cmd_write(REG_CMD_DATA, lookup.payload[w], response);
  expect_response(4, STATUS_BAD_LENGTH);
  cmd_write(REG_CMD_HEADER, {16'd5, 8'd0, 8'h04}, response);
  expect_response(5, STATUS_BAD_LENGTH);
  cmd_write(REG_CMD_HEADER, {16'd6, 8'd2, 8'h06}, response);
  cmd_write(REG_CMD_DATA, 32'h0, response);
  cmd_write(REG_CMD_DATA, 32'h0, response);
  expect_response(6, STATUS_BAD_LENGTH);

  // a header before the payload is complete aborts the open command, after a random part of
  // the payload and a random pause
  for (int n = 0; n < 3; n++) begin
    cmd_write(REG_CMD_HEADER, {16'(7 + 2 * n), 8'd10, 8'h03}, response);
    for (int w = 0; w < $urandom_range(1, 9); w++) cmd_write(REG_CMD_DATA, lookup.payload[w], response);
    wait_cycles($urandom_range(0, 40));
    cmd_write(REG_CMD_HEADER, {16'(8 + 2 * n), 8'd10, 8'h03}, response);
    for (int w = 0; w < 10; w++) cmd_write(REG_CMD_DATA, lookup.payload[w], response);
    expect_response(16'(7 + 2 * n), STATUS_ABORTED);
    expect_response(16'(8 + 2 * n), STATUS_NOT_FOUND);
  end

  // payload with no open command
  reg_expect(REG_STICKY, 32'h0, "STICKY before framing error");
  for (int n = 0; n < 3; n++) begin
    wait_cycles($urandom_range(0, 40));
    cmd_write(REG_CMD_DATA, 32'(5 + n), response);
    if (response != 2'b00) fail("stray payload word refused");
    wait_cycles(20);
    reg_read(REG_STICKY, sticky);
    if (sticky[1:0] != 2'b10) fail($sformatf("STICKY %h after a stray payload word", sticky));
    reg_write(REG_STICKY, 32'h2);
    reg_expect(REG_STICKY, 32'h0, "STICKY after clearing");
  end

  // overflow: responses are not read, so the response FIFO and then the command FIFO fill
  tag = 16'd100;
  complete = 0;
  for (int n = 0; n < 200; n++) begin
    bit refused;
    cmd_write(REG_CMD_HEADER, {tag, 8'd10, 8'h03}, response);
    if (response != 2'b00) begin
      refused = 1'b1;
    end else begin
      refused = 1'b0;
      statuses.push_back(STATUS_NOT_FOUND);
    end
    for (int w = 0; w < 10; w++) begin
      cmd_write(REG_CMD_DATA, lookup.payload[w], response);
      if (response != 2'b00) refused = 1'b1;
    end
    if (refused) begin
      // the header went in and part of its payload did not: the next header aborts it
      if (statuses.size() > complete) statuses[$] = STATUS_ABORTED;
      break;
    end
    complete++;
    tag++;
  end
  reg_read(REG_STICKY, sticky);
  if (!sticky[0]) fail("command FIFO overflow sticky bit not set");
  reg_expect(REG_CMD_FREE, 32'h0, "CMD_FREE when full");
  cmd_write(REG_CMD_DATA, 32'h0, response);
  if (response != 2'b10) fail("payload word after a dropped write accepted");
  figure($sformatf("command FIFO overflow after %0d complete commands", complete));

  // read the responses; an aborted command answers once the next header arrives
  foreach (statuses[i]) begin
    if (statuses[i] == STATUS_ABORTED) begin
      cmd_write(REG_CMD_HEADER, {16'd999, 8'd10, 8'h03}, response);
      if (response != 2'b00) fail("header refused after the command FIFO drained");
      for (int w = 0; w < 10; w++) cmd_write(REG_CMD_DATA, lookup.payload[w], response);
    end
    expect_response(16'(100 + i), cza_ct_status_e'(statuses[i]));
  end
  if (statuses.size() == 0 || statuses[$] != STATUS_ABORTED) begin
    cmd_write(REG_CMD_HEADER, {16'd999, 8'd10, 8'h03}, response);
    for (int w = 0; w < 10; w++) cmd_write(REG_CMD_DATA, lookup.payload[w], response);
  end
  expect_response(999, STATUS_NOT_FOUND);
  reg_write(REG_STICKY, 32'h3);
  reg_expect(REG_RSP_LEVEL, 32'h0, "RSP_LEVEL after draining");
  reg_read(REG_COMMAND_ERRORS, value);
  figure($sformatf("command errors: COMMAND_ERRORS reads %0d of %0d responses, model %0d", value,
                   model.count["commands"], model.count["command_errors"]));
  poll_responses = 1'b1;
  check_counters();
endtask

// reset in the middle of traffic, a command, a flush and a relocation
task test_reset_traffic();
  cza_ct_req_t batch[$];
  tb_command command;
  logic [1:0] response;
  logic [31:0] sticky;
  // mid-traffic once, then each of the other three phases three times at random points
  for (int round = 0; round < 10; round++) begin
    int phase;
    phase = (round == 0) ? 0 : 1 + (round - 1) % 3;
    set_control(1'b1, 1'b1, 1'b1, 1'b1);
    batch.delete();
    for (int n = 0; n < (phase == 3 ? ENTRIES * 9 / 10 : 3000); n++) batch.push_back(flow(n, 1'($urandom), 1'b1));
    foreach (batch[i]) send_queue.push_back(batch[i]);
    case (phase)
      0: wait_cycles($urandom_range(500, 1500));
      1: begin
        int words;
        // a write takes at most ten cycles, so the reset comes after the last word sent
        words = $urandom_range(1, 10);
        command = key_command(OPCODE_INSERT, connection(5000, 1'b0, 8'd17), {32'h0a, 32'h0});
        fork
          send_command(command, words);
        join_none
        wait_cycles(10 * (words + 1) + $urandom_range(0, 300));
      end
      2: begin
        // creations running into the flush would leave its count open, so traffic stops first
        while (send_queue.size() > 0 || inflight.size() > 0) @(negedge vif.clk);
        command = plain_command(OPCODE_FLUSH, {32'h0});
        fork
          send_command(command);
        join_none
        wait_cycles($urandom_range(30, 300));
      end
      default: begin
        while (send_queue.size() > 200) @(negedge vif.clk);
        batch.delete();
        for (int n = 0; n < 400; n++) begin
          cza_ct_req_t req;
          req = random_request(8'd17);
          req.commit = 1'b1;
          send_queue.push_back(req);
        end
        wait_cycles($urandom_range(100, 300));
      end
    endcase
    send_queue.delete();
    reset($urandom_range(1, 6));
    // a command interrupted by the reset writes its remaining words now
    wait_cycles(200);
    model.flush_running = 1'b0;
    status_count = '{default: 0};
    events_taken = 0;
    wait_ready();
    reg_expect(REG_OCCUPANCY, 32'h0, "OCCUPANCY after reset");
    if (phase == 1) begin
      reg_write(REG_CMD_DATA, 32'h0);
      wait_cycles(20);
    end
    reg_read(REG_STICKY, sticky);
    reg_expect(REG_CONTROL, 32'hd, "CONTROL after reset");
    reg_expect(REG_RSP_LEVEL, 32'h0, "RSP_LEVEL after reset");
    reg_expect(REG_PACKETS, 32'h0, "PACKETS after reset");
    if (phase == 1 && !sticky[1]) fail("payload after reset did not set the framing bit");
    reg_write(REG_STICKY, 32'hf);

    // traffic and a command after reset
    batch.delete();
    for (int n = 0; n < 500; n++) batch.push_back(flow(n, 1'($urandom), 1'b1));
    send(batch);
    run_command(key_command(OPCODE_LOOKUP, flow(3, 1'b0, 1'b0)));
    drain();
    check_counters();
    reset(2);
    wait_ready();
    status_count = '{default: 0};
    events_taken = 0;
  end
  figure("reset: ten resets, once mid-traffic and three times each mid-command, mid-flush and mid-relocation");
endtask

// every port driven in the first cycle after reset; registers answer during the walk
task test_first_cycle();
  logic [31:0] id, state;
  logic [1:0] response;
  longint released, accepted_at;
  @(negedge vif.clk);
  vif.rst_n = 1'b0;
  send_queue.push_back(flow(1, 1'b0, 1'b1));
  hold_requests = 1'b1;
  repeat (3) @(negedge vif.clk);
  model.reset(cycle);
  reset_event_order();
  forget();
  inflight.delete();
  vif.rst_n = 1'b1;
  released = cycle;
  hold_requests = 1'b0;
  fork
    axil_write(REG_TIMEOUT + 4, 32'h77, response);
    axil_read(REG_ID, id, response);
  join
  if (cycle - released > 12) fail($sformatf("register access during the walk took %0d cycles", cycle - released));
  if (id != 32'h435a_4354) fail($sformatf("ID read %h during the walk", id));
  reg_read(REG_STATE, state);
  if (!state[0] && ROWS > 64) fail($sformatf("STATE %h does not show the walk", state));
  model.timeout[1] = 16'h77;
  forget();
  while (send_queue.size() > 0) @(negedge vif.clk);
  accepted_at = cycle;
  if (accepted_at - released < ROWS) fail($sformatf("request accepted %0d cycles after reset, before the walk ended",
                                                    accepted_at - released));
  drain();
  reg_expect(REG_TIMEOUT + 4, 32'h77, "TIMEOUT[1]");
  reg_read(REG_STATE, state);
  if (state[4:0] != 5'b00010) fail($sformatf("STATE %h after the walk", state));
  figure($sformatf("first cycle: request accepted %0d cycles after reset, STATE progress %0d", accepted_at - released,
                   state[31:16]));
  check_counters();
endtask

// matrix writes refused while not allowed, and a rekey under traffic
task test_matrix();
  m_matrix_t matrix;
  cza_ct_req_t batch[$];
  logic [31:0] state;
  logic [1:0] response;
  tb_command command;
  int distinct;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);

  // entries present
  send({flow(1, 1'b0, 1'b1)});
  drain(0);
  set_control(1'b0, 1'b1, 1'b1, 1'b1);
  reg_write(REG_MATRIX, 32'h1, 2'b10);
  run_command(plain_command(OPCODE_FLUSH, {32'h0}));

  // requests in flight
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  result_hold = 1'b1;
  send({flow(2, 1'b0, 1'b0), flow(3, 1'b0, 1'b0), flow(4, 1'b0, 1'b0)});
  set_control(1'b0, 1'b1, 1'b1, 1'b1);
  reg_read(REG_STATE, state);
  if (state[3] || state[1]) fail($sformatf("STATE %h with requests in flight", state));
  reg_write(REG_MATRIX, 32'h1, 2'b10);
  result_hold = 1'b0;
  drain(0);

  // a command open
  command = key_command(OPCODE_LOOKUP, flow(5, 1'b0, 1'b0));
  send_command(command, 6);
  reg_read(REG_STATE, state);
  if (state[3] || !state[2]) fail($sformatf("STATE %h with a command open", state));
  reg_write(REG_MATRIX, 32'h1, 2'b10);
  for (int w = 6; w < 10; w++) reg_write(REG_CMD_DATA, command.payload[w]);
  command.written = cycle;
  open_payload = 1'b0;
  wait_command(command);
  m_reset_matrix(matrix);
  reg_expect(REG_MATRIX, 32'(matrix[0]), "MATRIX[0] after refused writes");

  // rekey: traffic keeps coming while the block is disabled, drained, rekeyed and enabled
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  for (int round = 0; round < 3; round++) begin
    batch.delete();
    for (int n = 0; n < 3000; n++) batch.push_back(flow($urandom_range(0, 799), 1'($urandom), 1'b1));
    foreach (batch[i]) send_queue.push_back(batch[i]);
    wait_cycles($urandom_range(200, 1000));
    set_control(1'b0, 1'b1, 1'b1, 1'b1);
    while (inflight.size() > 0) @(negedge vif.clk);
    run_command(plain_command(OPCODE_FLUSH, {32'h0}));
    foreach (matrix[i]) matrix[i] = 22'($urandom);
    foreach (matrix[i]) reg_write(12'(REG_MATRIX + 4 * i), 32'(matrix[i]));
    foreach (matrix[i]) model.matrix[i] = matrix[i];
    forget();
    set_control(1'b1, 1'b1, 1'b1, 1'b1);
    while (send_queue.size() > 0) @(negedge vif.clk);
    drain(0);
    // each connection at most once: lookups of both directions agree
    for (int id = 0; id < 800; id += 97) begin
      run_command(key_command(OPCODE_LOOKUP, flow(id, 1'b0, 1'b0)));
      run_command(key_command(OPCODE_LOOKUP, flow(id, 1'b1, 1'b0)));
    end
  end
  drain();
  distinct = model.occupancy();
  figure($sformatf("rekey: three rekeys under traffic, %0d entries after the last", distinct));
  check_counters();
endtask
