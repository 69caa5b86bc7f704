// hash matrix that places every key in bank 0: row0 from port_hi[1:0], row1 from
// port_hi[3:2], and UDP keys (protocol bit 0) offset by row_offset in both ways
function void region_matrix(ref m_matrix_t matrix, input int row_offset = 0);
  foreach (matrix[i]) matrix[i] = '0;
  matrix[0] = 22'(1 << 4);
  matrix[1] = 22'(1 << 5);
  matrix[2] = 22'(1 << 13);
  matrix[3] = 22'(1 << 14);
  matrix[288] = 22'((row_offset << 4) | (row_offset << 13));
endfunction

function cza_ct_req_t region_key(int id, int row0, int row1, logic [7:0] protocol = 8'd17,
                                 logic [15:0] zone = 16'h0);
  cza_ct_req_t req;
  req = '0;
  req.zone = zone;
  req.protocol = protocol;
  req.src_addr = 128'(id + 1);
  req.dst_addr = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
  req.src_port = 16'(id);
  req.dst_port = 16'(row0 | (row1 << 2) | (id << 8));
  req.mark = 32'(id);
  return with_flags(req, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
endfunction

task write_matrix(const ref m_matrix_t matrix);
  logic [31:0] state;
  set_control(1'b0, model.loose, model.create_events, model.expire_events);
  drain(10);
  reg_read(REG_STATE, state);
  if (!state[3]) fail($sformatf("matrix write not allowed while disabled, empty and idle (STATE %h)", state));
  foreach (matrix[i]) reg_write(12'(REG_MATRIX + 4 * i), 32'(matrix[i]));
  foreach (matrix[i]) model.matrix[i] = matrix[i];
  forget();
  reg_expect(12'(REG_MATRIX + 4 * 288), 32'(matrix[288]), "MATRIX[288]");
  set_control(1'b1, model.loose, model.create_events, model.expire_events);
endtask

task read_slot(int handle);
  run_command(plain_command(OPCODE_READ, {32'(handle)}));
endtask

task read_region(int first_row);
  for (int way = 0; way < 2; way++) begin
    for (int row = first_row; row < first_row + 4; row++) begin
      for (int slot = 0; slot < 4; slot++) read_slot(m_handle(0, way, row, slot));
    end
  end
endtask

task test_both_directions();
  cza_ct_req_t batch[$];
  cza_ct_req_t tcp, udp;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  for (int id = 0; id < 16; id++) begin
    tcp = connection(id, 1'b0, 8'd6);
    udp = connection(100 + id, 1'b0, 8'd17);
    batch.push_back(with_flags(tcp, 1, 0, 0, 0, 1));
    batch.push_back(with_flags(flip(tcp), 1, 1, 0, 0, 0));
    batch.push_back(with_flags(tcp, 0, 1, 0, 0, 0));
    batch.push_back(with_flags(udp, 0, 0, 0, 0, 1));
    batch.push_back(with_flags(flip(udp), 0, 0, 0, 0, 1));
    for (int n = 0; n < 12; n++) begin
      batch.push_back(with_flags(n % 2 ? flip(tcp) : tcp, 0, 1, 0, 0, 0));
      batch.push_back(with_flags(n % 3 ? flip(udp) : udp, 0, 0, 0, 0, 0));
    end
    batch.push_back(with_flags(tcp, 0, 1, 1, 0, 0));
    batch.push_back(with_flags(flip(tcp), 0, 1, 0, 0, 0));
    batch.push_back(with_flags(flip(tcp), 0, 1, 1, 0, 0));
    batch.push_back(with_flags(tcp, 0, 1, 0, 0, 0));
    batch.push_back(with_flags(tcp, 1, 0, 0, 0, 1));
  end
  send(batch);
  drain();
  figure($sformatf("back-to-back packets: %0d results, %0d created, %0d hits, %0d invalid", results,
                   status_count[RESULT_CREATED], status_count[RESULT_HIT], status_count[RESULT_INVALID]));
  if (status_count[RESULT_CREATED] != 32) fail("expected one creation per connection");
  check_counters();
endtask

task test_simultaneous_open();
  cza_ct_req_t batch[$];
  cza_ct_req_t req;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  for (int id = 0; id < 20; id++) begin
    req = connection(id, 1'b0, id % 2 ? 8'd6 : 8'd17);
    req = with_flags(req, id % 2, 0, 0, 0, 1);
    if (id % 4 < 2) begin
      // retransmission
      batch.push_back(req);
      batch.push_back(req);
    end else begin
      // both ends open at once
      batch.push_back(req);
      batch.push_back(flip(req));
    end
  end
  send(batch);
  drain();
  figure($sformatf("simultaneous opens: %0d created, %0d hits", status_count[RESULT_CREATED],
                   status_count[RESULT_HIT]));
  if (status_count[RESULT_CREATED] != 20 || status_count[RESULT_HIT] != 20) fail("one entry per connection expected");
  check_counters();
endtask

// insert and a committing packet on one new key, with the packet at varying offsets
task test_packet_insert();
  tb_command command;
  cza_ct_req_t req;
  int exists = 0, ok = 0;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  for (int n = 0; n < 40; n++) begin
    int delay;
    req = with_flags(connection(n, n % 3 == 0, n % 2 ? 8'd6 : 8'd17), n % 2, 0, 0, 0, 1);
    command = key_command(OPCODE_INSERT, req, {n % 2 ? 32'h14 : 32'h0a, 32'h1000 + n});
    delay = $urandom_range(0, 120);
    fork
      send_command(command);
      begin
        wait_cycles(delay);
        send_queue.push_back(req);
        if (n % 4 == 0) send_queue.push_back(flip(req));
      end
    join
    wait_command(command);
    drain(0);
    if (command.status == STATUS_EXISTS) exists++;
    else if (command.status == STATUS_OK) ok++;
  end
  figure($sformatf("insert against packet: %0d inserts first, %0d packets first", ok, exists));
  drain();
  check_counters();
endtask

task test_packet_delete();
  tb_command command;
  cza_ct_req_t req;
  int found = 0;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  for (int n = 0; n < 40; n++) begin
    req = with_flags(connection(n, 1'b0, 8'd17), 0, 0, 0, 0, 1);
    send({req});
    drain(0);
    command = key_command(OPCODE_DELETE, n % 2 ? flip(req) : req);
    fork
      send_command(command);
      begin
        wait_cycles($urandom_range(0, 60));
        for (int k = 0; k < 4; k++) begin
          cza_ct_req_t other;
          other = k % 2 ? flip(req) : req;
          other.commit = (k == 3);
          send_queue.push_back(other);
        end
      end
    join
    wait_command(command);
    drain(0);
    if (command.status == STATUS_OK) found++;
  end
  figure($sformatf("delete against packets: %0d of 40 deletes found the entry", found));
  drain();
  check_counters();
endtask

// packets a few cycles either side of the start of an entry's expiry tick and of its scan
task test_expiry_edge();
  int period;
  cza_ct_req_t req;
  cza_ct_req_t batch[$];
  longint start, hit_before;
  aging_sweep = 1'b1;
  period = 256 * ROWS;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  set_timeout(10, 1);
  set_tick_period(period);
  hit_before = status_count[RESULT_HIT];
  for (int n = 0; n < 24; n++) batch.push_back(with_flags(connection(n, 1'b0, 8'd17), 0, 0, 0, 0, 1));
  send(batch);
  drain(0);
  // due in the tick after next: packets from just before its start to the end of its pass
  start = model.tick_start(model.tick_at(cycle) + 2);
  foreach (batch[n]) begin
    longint target;
    target = start - 6 + n;
    if (n >= 12) target = start + (n - 12) * (128 * ROWS + 64) / 12 + 5;
    while (cycle < target) @(negedge vif.clk);
    req = batch[n];
    req.commit = 1'(n % 3 == 0);
    send_queue.push_back(req);
    send_queue.push_back(flip(req));
  end
  drain();
  figure($sformatf("packets at the expiry edge: %0d hits, %0d misses, %0d re-created, %0d expired",
                   status_count[RESULT_HIT], status_count[RESULT_MISS], status_count[RESULT_CREATED] - 24,
                   model.count["expired"]));
  wait_cycles(4 * period);
  drain();
  check_counters();
endtask

// a full pair of buckets and no path: table full, nothing changes
task test_table_full();
  m_matrix_t matrix;
  tb_command command;
  cza_ct_req_t batch[$];
  region_matrix(matrix);
  write_matrix(matrix);
  for (int id = 0; id < 8; id++) batch.push_back(region_key(id, 0, 0));
  batch.push_back(region_key(8, 0, 0));
  batch.push_back(region_key(9, 0, 0));
  send(batch);
  drain();
  if (status_count[RESULT_FULL] != 2) fail($sformatf("%0d results FULL, expected 2", status_count[RESULT_FULL]));
  command = key_command(OPCODE_INSERT, region_key(10, 0, 0), {32'h0a, 32'h0});
  run_command(command);
  if (command.status != STATUS_FULL) fail("insert into full buckets did not answer FULL");
  read_region(0);
  figure($sformatf("table full: %0d results FULL, occupancy %0d", status_count[RESULT_FULL], model.occupancy()));
  check_counters();
endtask

// relocations of one and two steps in a small region, each followed by packets of resident keys
task test_relocation();
  m_matrix_t matrix;
  cza_ct_req_t created[$];
  cza_ct_req_t batch[$];
  region_matrix(matrix);
  write_matrix(matrix);
  for (int round = 0; round < 8; round++) begin
    if (round >= 3 && model.count["one_step"] > 0 && model.count["two_steps"] > 0) break;
    created.delete();
    batch.delete();
    for (int id = 0; id < 44; id++) begin
      cza_ct_req_t req;
      req = region_key(round * 100 + id, $urandom_range(0, 3), $urandom_range(0, 3),
                       id % 3 ? 8'd17 : 8'd6, 16'(id % 2));
      if (req.protocol == 8'd6) req.flags.syn = 1'b1;
      batch.push_back(req);
      created.push_back(req);
      for (int k = 0; k < 3; k++) begin
        cza_ct_req_t hit;
        hit = created[$urandom_range(0, created.size() - 1)];
        hit.commit = 1'b0;
        hit.flags = '0;
        batch.push_back(k % 2 ? flip(hit) : hit);
      end
    end
    send(batch);
    drain();
    read_region(0);
    run_command(plain_command(OPCODE_FLUSH, {32'h0}));
  end
  figure($sformatf("relocation: %0d one-step and %0d two-step paths, %0d results FULL", model.count["one_step"],
                   model.count["two_steps"], status_count[RESULT_FULL]));
  if (model.count["one_step"] == 0 || model.count["two_steps"] == 0) fail("a relocation kind did not occur");
  check_counters();
endtask

// events held at the port: every event is either taken or counted as a drop
task test_event_drops();
  cza_ct_req_t batch[$];
  logic [31:0] sticky;
  int count;
  count = 400;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  event_hold = 1'b1;
  for (int id = 0; id < count; id++) batch.push_back(flow(id, 1'b0, 1'b1));
  send(batch);
  drain(0);
  wait_cycles(200);
  reg_read(REG_STICKY, sticky);
  if (!sticky[2]) fail("creation drop sticky bit not set");
  reg_write(REG_STICKY, 32'h4);
  reg_expect(REG_STICKY, 32'h0, "STICKY after clearing");
  event_hold = 1'b0;
  drain();
  figure($sformatf("held event port: %0d creations, %0d events taken, %0d dropped (FIFO %0d, %0d banks)",
                   count, events_taken, model.expected_count(EVENT_CREATE, 1'b0), EVENT_FIFO, BANKS));
  if (events_taken > EVENT_FIFO + BANKS * 8 + 4) fail("more events kept than the FIFO and buffers hold");
  if (events_taken < EVENT_FIFO) fail("fewer events kept than the event FIFO holds");
  check_counters();

  // a disabled kind produces and counts nothing
  set_control(1'b1, 1'b1, 1'b0, 1'b1);
  event_hold = 1'b1;
  batch.delete();
  for (int id = count; id < count + 200; id++) batch.push_back(flow(id, 1'b0, 1'b1));
  send(batch);
  drain(0);
  event_hold = 1'b0;
  drain();
  check_counters();
endtask

// most of the table expires in one tick with the event port ready: nothing is lost
task test_mass_expiry();
  cza_ct_req_t batch[$];
  int count;
  logic [31:0] drops;
  aging_sweep = 1'b1;
  count = ENTRIES * 7 / 10;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  set_timeout(10, 1);
  for (int id = 0; id < count; id++) batch.push_back(with_flags(connection(id, 1'b0, 8'd17), 0, 0, 0, 0, 1));
  send(batch);
  drain(0);
  set_tick_period(256 * ROWS);
  wait_cycles(4 * 256 * ROWS);
  drain();
  reg_read(REG_EXPIRE_DROPS, drops);
  figure($sformatf("mass expiry: %0d entries, %0d expired, %0d expiry events lost", count,
                   model.count["expired"], drops));
  if (drops != 0) fail("expiry events lost with the event port ready");
  if (model.count["expired"] != count - status_count[RESULT_FULL]) fail("not every entry expired");
  check_counters();
endtask

// tick period and timeouts changed while entries age
task test_tick_changes();
  int period;
  longint target;
  logic [31:0] value;
  cza_ct_req_t batch[$];
  aging_sweep = 1'b1;
  period = 256 * ROWS;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  reg_write(REG_TICK_PERIOD, 32'(period - 1), 2'b10);
  reg_expect(REG_TICK_PERIOD, 32'd575_000_000, "TICK_PERIOD after a refused write");
  set_tick_period(period);
  set_timeout(10, 2);
  for (int id = 0; id < 200; id++) batch.push_back(with_flags(connection(id, 1'b0, 8'd17), 0, 0, 0, 0, 1));
  send(batch);
  drain(0);

  // in the quiet part of three ticks, after each pass, at random points; the timeout only grows,
  // so that no entry becomes due in a tick whose pass has ended
  for (int n = 0; n < 3; n++) begin
    target = model.tick_start(model.tick_at(cycle) + 1) + 128 * ROWS + 200 + $urandom_range(0, 32 * ROWS);
    while (cycle < target) @(negedge vif.clk);
    set_timeout(10, 3);
    wait_cycles($urandom_range(16 * ROWS, 64 * ROWS));
    set_tick_period(period + 1000 * (n + 1));
    reg_read(REG_TICK, value);
    if (value[15:0] != 16'(model.tick_at(cycle)) && value[15:0] != 16'(model.tick_at(cycle - 20))) begin
      fail($sformatf("TICK reads %0d, expected %0d", value[15:0], model.tick_at(cycle)));
    end
  end
  batch.delete();
  for (int id = 200; id < 300; id++) batch.push_back(with_flags(connection(id, 1'b0, 8'd17), 0, 0, 0, 0, 1));
  send(batch);
  wait_cycles(7 * (period + 3000));
  drain();
  figure($sformatf("tick and timeout changes: %0d expired of 300", model.count["expired"]));
  if (model.count["expired"] != 300) fail("not every entry expired after the changes");
  check_counters();
endtask

// acceptance stops from the cycle after CONTROL[0] clears; requests in flight finish
task test_enable_disable();
  cza_ct_req_t batch[$];
  longint accepted_then;
  logic [1:0] response;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  for (int round = 0; round < 6; round++) begin
    batch.delete();
    for (int n = 0; n < 400; n++) batch.push_back(flow($urandom_range(0, 999), 1'($urandom), 1'b1));
    foreach (batch[i]) send_queue.push_back(batch[i]);
    wait_cycles($urandom_range(20, 200));
    axil_write(REG_CONTROL, 32'he, response);
    accepted_then = accepted;
    wait_cycles(3);
    if (accepted > accepted_then + 1) fail("requests accepted after CONTROL[0] cleared");
    accepted_then = accepted;
    wait_cycles(300);
    if (accepted != accepted_then || vif.req_ready) fail("request port not stopped while disabled");
    if (inflight.size() != 0) fail("requests in flight did not finish while disabled");
    axil_write(REG_CONTROL, 32'hf, response);
  end
  drain();
  figure($sformatf("enable and disable: %0d requests, %0d results", accepted, results));
  check_counters();
endtask

// tcp flags in every state, loose pickup off then on
task test_invalid_tcp();
  cza_ct_req_t batch[$];
  cza_ct_req_t req;
  for (int pass = 0; pass < 2; pass++) begin
    set_control(1'b1, 1'(pass), 1'b1, 1'b1);
    batch.delete();
    for (int id = 0; id < 40; id++) begin
      req = connection(pass * 100 + id, 1'b0, 8'd6);
      for (int n = 0; n < 24; n++) begin
        cza_ct_req_t step;
        step = ($urandom_range(0, 1)) ? flip(req) : req;
        step.flags = cza_ct_flags_t'($urandom_range(0, 15));
        if ($urandom_range(0, 5) == 0) step.flags = '0;
        step.commit = 1'($urandom_range(0, 2) == 0);
        batch.push_back(step);
      end
    end
    send(batch);
    drain();
  end
  figure($sformatf("tcp transitions: %0d hits, %0d invalid, %0d created, %0d misses", status_count[RESULT_HIT],
                   status_count[RESULT_INVALID], status_count[RESULT_CREATED], status_count[RESULT_MISS]));
  check_counters();
endtask

task test_backpressure();
  cza_ct_req_t batch[$];
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  offer_percent = 70;
  for (int phase = 0; phase < 4; phase++) begin
    result_ready_percent = (phase % 2) ? 15 : 60;
    event_ready_percent = (phase < 2) ? 30 : 5;
    batch.delete();
    for (int n = 0; n < 3000; n++) batch.push_back(flow($urandom_range(0, 2999), 1'($urandom), 1'($urandom)));
    send(batch);
  end
  result_ready_percent = 100;
  event_ready_percent = 100;
  drain();
  figure($sformatf("backpressure: %0d results, %0d events taken", results, events_taken));
  check_counters();
endtask

// one bank at line rate with the result port held: bank queue, result FIFO and in-flight limit fill
task test_full_queues();
  cza_ct_req_t keys[$], batch[$];
  longint accepted_then;
  int id;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  id = 0;
  while (keys.size() < 64) begin
    cza_ct_req_t req;
    req = flow(id++, 1'b0, 1'b1);
    if (bank_of(req) == 0) keys.push_back(req);
  end
  for (int round = 0; round < 4; round++) begin
    result_hold = 1'b1;
    batch.delete();
    for (int n = 0; n < 300; n++) begin
      cza_ct_req_t req;
      req = keys[$urandom_range(0, keys.size() - 1)];
      req.commit = 1'($urandom);
      batch.push_back(n % 2 ? flip(req) : req);
    end
    foreach (batch[i]) send_queue.push_back(batch[i]);
    wait_cycles(400);
    accepted_then = accepted;
    if (inflight.size() > INFLIGHT) fail($sformatf("%0d requests in flight, limit %0d", inflight.size(), INFLIGHT));
    if (round == 0) figure($sformatf("requests in flight with the result port held: %0d", inflight.size()));
    wait_cycles(100);
    if (accepted != accepted_then) fail("requests accepted beyond the in-flight limit");
    result_hold = 1'b0;
    drain(0);
  end
  drain();
  figure($sformatf("full queues: %0d results with the result port held four times", results));
  check_counters();
endtask

function int region_used(int way, int row);
  int used = 0;
  for (int slot = 0; slot < 4; slot++) used += model.slots[model.index_of(0, way, row, slot)].entry.valid;
  return used;
endfunction

// relocation of entries in their expiry tick, close behind the scan
task test_relocation_aging();
  m_matrix_t matrix;
  longint target;
  cza_ct_req_t batch[$];
  int period;
  aging_sweep = 1'b1;
  period = 256 * ROWS;
  region_matrix(matrix, ROWS - 4);
  write_matrix(matrix);
  set_timeout(10, 1);
  set_tick_period(period);
  for (int round = 0; round < 6; round++) begin
    batch.delete();
    for (int id = 0; id < 28; id++) batch.push_back(region_key(round * 100 + id, $urandom_range(0, 3),
                                                               $urandom_range(0, 3)));
    send(batch);
    drain(0);
    // new keys at the start of the old keys' expiry tick and during its pass
    target = model.tick_start(model.tick_at(cycle) + 2) + 16 + round * 16 * ROWS;
    while (cycle < target) @(negedge vif.clk);
    // aimed at bucket pairs that are both full, so that they relocate before the scan arrives
    batch.delete();
    for (int id = 50; id < 62; id++) begin
      int row0, row1;
      for (int attempt = 0; attempt < 20; attempt++) begin
        row0 = $urandom_range(0, 3);
        row1 = $urandom_range(0, 3);
        if (region_used(0, ROWS - 4 + row0) == 4 && region_used(1, ROWS - 4 + row1) == 4) break;
      end
      batch.push_back(region_key(round * 100 + id, row0, row1));
    end
    send(batch);
    drain(0);
  end
  wait_cycles(4 * period);
  drain();
  figure($sformatf("relocation near expiry: %0d one-step, %0d two-step, %0d expired, %0d of them instead of a move",
                   model.count["one_step"], model.count["two_steps"], model.count["expired"],
                   model.count["walk_expired"]));
  if (model.count["walk_expired"] == 0) fail("no relocation met an entry past its timeout");
  check_counters();
endtask

// a zone flush while relocations move entries of its zone
task test_relocation_flush();
  m_matrix_t matrix;
  cza_ct_req_t batch[$];
  tb_command command;
  // the region sits in the last rows, so the flush reaches it last
  region_matrix(matrix, ROWS - 4);
  write_matrix(matrix);
  for (int round = 0; round < 8; round++) begin
    if (round >= 4 && model.count["walk_flushed"] > 0) break;
    batch.delete();
    for (int id = 0; id < 26; id++) begin
      batch.push_back(region_key(round * 100 + id, $urandom_range(0, 3), $urandom_range(0, 3), 8'd17,
                                 16'(id % 2)));
    end
    send(batch);
    drain(0);
    command = plain_command(OPCODE_FLUSH, {32'h0001_0001});
    batch.delete();
    for (int id = 50; id < 58; id++) batch.push_back(region_key(round * 100 + id, $urandom_range(0, 3),
                                                                $urandom_range(0, 3), 8'd17, 16'h0));
    fork
      send_command(command);
      begin
        wait_cycles($urandom_range(0, 20));
        foreach (batch[i]) send_queue.push_back(batch[i]);
      end
    join
    wait_command(command);
    drain(0);
    read_region(ROWS - 4);
    run_command(plain_command(OPCODE_FLUSH, {32'h0}));
  end
  drain();
  figure($sformatf("flush during relocation: %0d one-step, %0d two-step, %0d moved entries removed by the flush",
                   model.count["one_step"], model.count["two_steps"], model.count["walk_flushed"]));
  if (model.count["walk_flushed"] == 0) fail("no relocation met the running flush");
  check_counters();
endtask

// entries of several timeout classes whose timeouts are written while they age

typedef struct {
  cza_ct_req_t req;
  cza_ct_key_t key;
  int timeout_class;
  longint seen;
  int bank;
  int row;
} aged_entry_t;

typedef struct {
  longint tick;
  bit in_pass;
  int first_new_row;
  int value;
} timeout_write_t;

aged_entry_t aged[$];
int timeout_initial[16];
timeout_write_t timeout_writes[16][$];

function logic [7:0] class_protocol(int timeout_class);
  if (timeout_class < 10) return 8'd6;
  if (timeout_class < 12) return 8'd17;
  if (timeout_class == 12) return 8'd1;
  if (timeout_class == 13) return 8'd58;
  return 8'd47;
endfunction

function int class_state(int timeout_class);
  if (timeout_class < 10) return timeout_class;
  return 10 + timeout_class % 2;
endfunction

// packets that open a connection and bring it into the state of its class
function void class_packets(cza_ct_req_t req, int timeout_class, ref cza_ct_req_t batch[$]);
  if (timeout_class >= 10) begin
    batch.push_back(with_flags(req, 0, 0, 0, 0, 1));
    if (timeout_class % 2) batch.push_back(with_flags(flip(req), 0, 0, 0, 0, 0));
    return;
  end
  batch.push_back(with_flags(req, 1, 0, 0, 0, 1));
  if (timeout_class == 9) batch.push_back(with_flags(req, 0, 0, 0, 1, 0));
  if (timeout_class inside {3, 4, 5}) batch.push_back(with_flags(flip(req), 1, 1, 0, 0, 0));
  if (timeout_class inside {4, 5}) batch.push_back(with_flags(req, 0, 1, 0, 0, 0));
  if (timeout_class == 5) batch.push_back(with_flags(req, 0, 1, 1, 0, 0));
endfunction

// a new key of the class in the bank with both candidate rows in [low, high]
function cza_ct_req_t aged_key(int timeout_class, int bank, int low, int high, ref int id);
  while (1'b1) begin
    cza_ct_req_t req;
    int key_bank, row0, row1;
    req = connection(id++, 1'b0, class_protocol(timeout_class));
    model.locate(m_canonical(req), key_bank, row0, row1);
    if (key_bank == bank && row0 >= low && row0 <= high && row1 >= low && row1 <= high) return req;
  end
  return '0;
endfunction

// slot, state and last-seen tick of an entry from the model
function void place_aged(int position);
  int index, timeout_class;
  timeout_class = aged[position].timeout_class;
  index = slot_of(aged[position].req);
  if (index < 0 || int'(model.slots[index].entry.state) != class_state(timeout_class) ||
      model.slots[index].seen_lo != model.slots[index].seen_hi) begin
    fail($sformatf("entry of class %0d not in state %0d with one last-seen tick", timeout_class,
                   class_state(timeout_class)));
    return;
  end
  aged[position].seen = model.slots[index].seen_lo;
  aged[position].bank = index / (8 * ROWS);
  aged[position].row = model.row_of(index);
endfunction

task write_timeout(int index, int value, bit in_pass = 1'b0);
  timeout_write_t write;
  longint first;
  forget();
  first = cycle;
  write.tick = model.tick_at(cycle);
  write.in_pass = in_pass;
  write.value = value;
  reg_write(12'(REG_TIMEOUT + 4 * index), 32'(value));
  model.change_timeout('{first, cycle}, index, 16'(value));
  if (in_pass) begin
    // a bank takes at most one row pair per cycle from the advance, so a row above the
    // cycles since then was examined after the write; 16 rows cover the testbench's estimate
    // of the advance, the bank pipeline and one register stage on the way to the banks
    write.first_new_row = int'(cycle - model.tick_start(write.tick)) + 16;
    if (first <= model.tick_start(write.tick) || write.first_new_row >= ROWS) begin
      fail($sformatf("timeout write of class %0d not early in the pass of tick %0d", index, write.tick));
    end
  end else if (first <= model.pass_end(write.tick) ||
                cycle + M_TICK_MARGIN >= model.tick_start(write.tick + 1)) begin
    fail($sformatf("timeout write of class %0d not between the pass of tick %0d and the next advance", index,
                   write.tick));
  end
  timeout_writes[index].push_back(write);
endtask

// ticks in which the entry may expire, up to the horizon. A write between a pass and the next
// advance holds from the next pass. A write during a pass holds for the rows examined after
// it, and the specification promises nothing for the rows examined before it, so either
// value is accepted there.
function void expiry_ticks(aged_entry_t entry, longint horizon, ref longint ticks[$]);
  ticks.delete();
  for (longint tick = entry.seen + 1; tick <= horizon; tick++) begin
    int low, high;
    low = timeout_initial[entry.timeout_class];
    high = low;
    foreach (timeout_writes[entry.timeout_class][w]) begin
      timeout_write_t write;
      write = timeout_writes[entry.timeout_class][w];
      if (tick > write.tick || (tick == write.tick && write.in_pass && entry.row >= write.first_new_row)) begin
        low = write.value;
        high = write.value;
      end else if (tick == write.tick && write.in_pass) begin
        if (write.value < low) low = write.value;
        if (write.value > high) high = write.value;
      end
    end
    if (tick - entry.seen > low) ticks.push_back(tick);
    if (tick - entry.seen > high) break;
  end
endfunction

// tick of the entry's expiry event, -1 without one
function longint expiry_of(aged_entry_t entry, output int events);
  longint tick;
  tick = -1;
  events = 0;
  foreach (expiry_log[i]) begin
    if (expiry_log[i].key == entry.key) begin
      tick = expiry_tick[i];
      events++;
    end
  end
  return tick;
endfunction

function string ticks_text(const ref longint ticks[$]);
  string text;
  if (ticks.size() == 0) return "none";
  text = $sformatf("%0d", ticks[0]);
  for (int i = 1; i < ticks.size(); i++) text = {text, $sformatf(" or %0d", ticks[i])};
  return text;
endfunction

// a lookup finds the entry exactly while its expiry event has not arrived
task look_up_aged(int index, longint tick);
  tb_command command;
  int events;
  command = key_command(OPCODE_LOOKUP, aged[index].req);
  run_command(command);
  if (model.tick_at(cycle + M_TICK_MARGIN) != tick) return;
  if ((command.status == STATUS_OK) == (expiry_of(aged[index], events) >= 0)) begin
    fail($sformatf("lookup in tick %0d of an entry of class %0d (bank %0d row %0d, last seen %0d) answered %s",
                   tick, aged[index].timeout_class, aged[index].bank, aged[index].row, aged[index].seen,
                   command.status.name()));
  end
endtask

// one entry of each class, bank, last-seen tick and half of the rows that may expire in
// this tick or the next
task look_up_due(longint tick);
  bit groups[string];
  foreach (aged[i]) begin
    longint ticks[$];
    string group;
    expiry_ticks(aged[i], tick + 1, ticks);
    if (!(tick inside {ticks}) && !((tick + 1) inside {ticks})) continue;
    group = $sformatf("%0d %0d %0d %0d", aged[i].timeout_class, aged[i].bank, aged[i].seen, aged[i].row >= ROWS / 2);
    if (groups.exists(group)) continue;
    groups[group] = 1'b1;
    if (cycle + 400 > model.tick_start(tick + 1)) break;
    look_up_aged(i, tick);
  end
endtask

task test_timeout_changes();
  int classes[11] = '{1, 3, 4, 5, 9, 10, 11, 12, 13, 14, 15};
  int initial_values[11] = '{3, 2, 1, 6, 2, 1, 4, 5, 4, 65535, 7};
  cza_ct_req_t batch[$];
  longint start, horizon;
  int id, expired, either;
  aging_sweep = 1'b1;
  log_expiries = 1'b1;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  set_tick_period(256 * ROWS);
  foreach (classes[i]) begin
    set_timeout(classes[i], initial_values[i]);
    timeout_initial[classes[i]] = initial_values[i];
  end

  // four entries of each class in every bank; the classes written during a pass get two in
  // the first four rows and two in the upper half
  id = 0;
  foreach (classes[i]) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int n = 0; n < 4; n++) begin
        aged_entry_t entry;
        if (!(classes[i] inside {12, 13})) entry.req = aged_key(classes[i], bank, 0, ROWS - 1, id);
        else if (n < 2) entry.req = aged_key(classes[i], bank, 0, 3, id);
        else entry.req = aged_key(classes[i], bank, ROWS / 2, ROWS - 1, id);
        entry.key = m_canonical(entry.req);
        entry.timeout_class = classes[i];
        class_packets(entry.req, classes[i], batch);
        aged.push_back(entry);
      end
    end
  end
  send(batch);
  drain(0);
  start = model.tick_at(cycle);
  foreach (aged[i]) place_aged(i);

  for (longint tick = start + 1; tick <= start + 10; tick++) begin
    // class 12 falls below the age of its entries and class 13 rises above it
    if (tick == start + 5) begin
      wait_until(model.tick_start(tick) + 2);
      write_timeout(12, 1, 1'b1);
      write_timeout(13, 6, 1'b1);
    end

    wait_until(model.pass_end(tick) + 200);
    case (tick - start)
      1: begin
        write_timeout(1, 0);
        write_timeout(3, 65535);
        write_timeout(4, 5);
        write_timeout(5, 3);
        write_timeout(9, 3);
      end
      2: begin
        // half of classes 12 and 13 seen again, in the first rows and in the upper half
        batch.delete();
        foreach (aged[i]) begin
          if (aged[i].timeout_class inside {12, 13} && i % 2 == 0) batch.push_back(with_flags(aged[i].req, 0, 0, 0, 0, 0));
        end
        send(batch);
        drain(0);
        foreach (aged[i]) if (aged[i].timeout_class inside {12, 13} && i % 2 == 0) place_aged(i);
      end
      3: begin
        write_timeout(9, 65535);
        write_timeout(11, 2);
        write_timeout(14, 2);
        write_timeout(15, 5);
      end
      6: write_timeout(3, 4);
      default: ;
    endcase
    look_up_due(tick);
  end

  // the entries left at 65,535
  horizon = start + 10;
  foreach (aged[i]) begin
    if (aged[i].timeout_class == 9 && cycle + 400 < model.tick_start(horizon + 1)) look_up_aged(i, horizon);
  end

  // every expiry in a tick the timeouts in force allow, and none missing up to the horizon
  expired = 0;
  either = 0;
  foreach (aged[i]) begin
    longint ticks[$];
    longint tick;
    int events;
    expiry_ticks(aged[i], horizon, ticks);
    tick = expiry_of(aged[i], events);
    if (ticks.size() > 1) either++;
    if (events > 1) fail($sformatf("%0d expiry events for one entry of class %0d", events, aged[i].timeout_class));
    if (tick >= 0) expired++;
    if (tick < 0 ? ticks.size() > 0 : !(tick inside {ticks})) begin
      fail($sformatf("entry of class %0d in bank %0d row %0d, last seen in tick %0d, expired in tick %0d, expected %s",
                     aged[i].timeout_class, aged[i].bank, aged[i].row, aged[i].seen - start, tick < 0 ? -1 : tick - start,
                     ticks_text(ticks)));
    end
  end
  figure($sformatf("timeout changes: %0d entries of %0d classes, %0d expired by tick %0d, %0d with either of two ticks allowed, rows from %0d examined after the writes during a pass",
                   aged.size(), $size(classes), expired, horizon - start, either, timeout_writes[13][0].first_new_row));
  drain();
  check_counters();
endtask

// loose pickup toggled while new tcp connections arrive at one request per clock

task write_loose(bit value);
  forget();
  model.change_loose('{cycle, 64'h4000_0000_0000_0000}, value);
  reg_write(REG_CONTROL, {28'h0, model.expire_events, model.create_events, value, 1'b1});
  model.loose_window.last = cycle;
  forget();
endtask

task test_loose_changes();
  cza_ct_req_t stream[$], opened[$];
  bit first[$];
  int write_results[$], write_accepted[$];
  bit write_value[$];
  longint results_before, accepted_before;
  int checked[2];
  bit value;
  int id;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  keep_results = 1'b1;
  last_result.delete();
  results_before = results;
  accepted_before = accepted;

  // first packets of new connections with every flag class, and later packets of earlier ones
  id = 0;
  for (int n = 0; n < 2000; n++) begin
    cza_ct_req_t req;
    if (opened.size() == 0 || $urandom_range(0, 9) < 6) begin
      req = connection(id++, 1'($urandom), $urandom_range(0, 7) ? 8'd6 : 8'd17);
      case ($urandom_range(0, 6))
        0: req = with_flags(req, 1, 0, 0, 0, 1);
        1: req = with_flags(req, 1, 1, 0, 0, 1);
        2: req = with_flags(req, 0, 1, 0, 0, 1);
        3: req = with_flags(req, 0, 1, 1, 0, 1);
        4: req = with_flags(req, 0, 0, 1, 0, 1);
        5: req = with_flags(req, 0, 1, 0, 1, 1);
        default: req = with_flags(req, 0, 0, 0, 0, 1);
      endcase
      req.commit = $urandom_range(0, 9) != 0;
      opened.push_back(req);
      first.push_back(1'b1);
    end else begin
      req = opened[$urandom_range(0, opened.size() - 1)];
      if ($urandom_range(0, 1)) req = flip(req);
      req.flags = cza_ct_flags_t'($urandom_range(0, 15));
      req.commit = 1'($urandom);
      first.push_back(1'b0);
    end
    stream.push_back(req);
  end

  // every fourth write keeps the value
  value = 1'b0;
  fork
    foreach (stream[n]) begin
      send_queue.push_back(stream[n]);
      if (send_queue.size() > 8) @(negedge vif.clk);
    end
    for (int w = 0; w < 12; w++) begin
      wait_cycles($urandom_range(60, 150));
      if (w % 4 != 3) value = !value;
      write_results.push_back(int'(results - results_before));
      write_loose(value);
      write_accepted.push_back(int'(accepted - accepted_before));
      write_value.push_back(value);
    end
  join
  drain();
  if (last_result.size() != stream.size()) fail($sformatf("%0d results for %0d requests", last_result.size(), stream.size()));

  // first packets accepted after a write's response and taken before the next write
  checked = '{0, 0};
  for (int w = -1; w < write_value.size() && last_result.size() == stream.size(); w++) begin
    int begin_request, end_request, state;
    bit loose;
    begin_request = (w < 0) ? 0 : write_accepted[w];
    end_request = (w + 1 < write_value.size()) ? write_results[w + 1] : stream.size();
    loose = (w < 0) ? 1'b0 : write_value[w];
    for (int n = begin_request; n < end_request; n++) begin
      m_class_e flag_class;
      if (!first[n] || !stream[n].commit || stream[n].protocol != 8'd6) continue;
      flag_class = m_flag_class(stream[n].flags);
      state = 0;
      if (flag_class == M_SYN) state = 1;
      else if (loose && flag_class inside {M_ACK, M_SYN_ACK, M_FIN}) state = 4;
      if (state == 0 ? last_result[n].status != RESULT_MISS :
          last_result[n].status != RESULT_CREATED || int'(last_result[n].state) != state) begin
        fail($sformatf("new connection with flag class %s after loose pickup was written %0d: seen %s",
                       flag_class.name(), loose, result_text(last_result[n])));
      end
      if (flag_class inside {M_ACK, M_SYN_ACK, M_FIN}) checked[loose]++;
    end
  end
  figure($sformatf("loose pickup written %0d times under traffic: %0d ACK, SYN-ACK and FIN openings checked with it on, %0d with it off",
                   write_value.size(), checked[1], checked[0]));
  if (checked[0] < 20 || checked[1] < 20) fail("too few openings checked after the writes");

  for (int n = 0; n < 8; n++) run_command(key_command(OPCODE_LOOKUP, opened[$urandom_range(0, opened.size() - 1)]));
  check_counters();
endtask
