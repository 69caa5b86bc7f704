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
