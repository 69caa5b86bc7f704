// creations at line rate while the scan expires the older flows, with the event port held
task test_scan_creations();
  cza_ct_req_t batch[$];
  cza_ct_req_t created[$];
  longint target;
  int old_count, new_count;
  logic [31:0] drops;
  aging_sweep = 1'b1;
  old_count = ENTRIES * 4 / 10;
  new_count = ENTRIES / 2;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  set_timeout(10, 1);
  set_timeout(11, 1);
  set_tick_period(256 * ROWS);
  for (int id = 0; id < old_count; id++) batch.push_back(with_flags(connection(id, 1'b0, 8'd17), 0, 0, 0, 0, 1));
  send(batch);
  drain(0);

  // from the start of the old flows' expiry tick, each new flow followed by packets of
  // earlier new flows
  target = model.tick_start(model.tick_at(cycle) + 2);
  while (cycle < target) @(negedge vif.clk);
  batch.delete();
  for (int id = 0; id < new_count; id++) begin
    cza_ct_req_t req;
    req = with_flags(connection(50000 + id, 1'b0, 8'd17), 0, 0, 0, 0, 1);
    batch.push_back(req);
    created.push_back(req);
    for (int k = 0; k < 3; k++) begin
      cza_ct_req_t hit;
      hit = created[$urandom_range(0, created.size() - 1)];
      hit.commit = 1'b0;
      batch.push_back(k % 2 ? flip(hit) : hit);
    end
  end
  event_hold = 1'b1;
  send(batch);
  drain(0);
  event_hold = 1'b0;
  wait_cycles(4 * 256 * ROWS);
  drain();
  reg_read(REG_EXPIRE_DROPS, drops);
  figure($sformatf("creations during a scan pass: %0d created, %0d expired, %0d expiry events dropped, %0d FULL",
                   status_count[RESULT_CREATED], model.count["expired"], drops, status_count[RESULT_FULL]));
  if (model.count["expired"] != old_count + new_count - status_count[RESULT_FULL]) fail("not every flow expired");
  if (drops == 0) fail("no expiry event dropped with the event port held");
  check_counters();
endtask

// whether every slot of a region row of bank 0 holds an entry in the model
function bit region_row_full(int way, int row);
  for (int slot = 0; slot < 4; slot++) begin
    if (!model.slots[model.index_of(0, way, row, slot)].entry.valid) return 1'b0;
  end
  return 1'b1;
endfunction

// a pair of full region buckets with a resident whose alternate row has room, so that a
// new key of that pair relocates in one step
function bit one_step_pair(output int row0, output int row1);
  for (row0 = 0; row0 < 4; row0++) begin
    for (row1 = 0; row1 < 4; row1++) begin
      if (!region_row_full(0, ROWS - 4 + row0) || !region_row_full(1, ROWS - 4 + row1)) continue;
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 4; slot++) begin
          m_slot_t value;
          value = model.slots[model.index_of(0, way, ROWS - 4 + (way ? row1 : row0), slot)];
          if (!region_row_full(1 - way, int'(value.entry.alternate))) return 1'b1;
        end
      end
    end
  end
  return 1'b0;
endfunction

// relocations in rows that the scan reaches last, while a flow of the same bank keeps the
// scan to its guaranteed slots from before the residents' expiry tick
task test_relocation_expiry();
  m_matrix_t matrix;
  cza_ct_req_t batch[$];
  cza_ct_req_t stream;
  longint target;
  int row0, row1, id;
  aging_sweep = 1'b1;
  region_matrix(matrix, ROWS - 4);
  write_matrix(matrix);
  set_timeout(10, 1);
  set_tick_period(256 * ROWS);
  stream = region_key(7000, 1, 2, 8'd6);
  stream.flags.syn = 1'b1;
  send({stream});
  drain(0);
  stream.commit = 1'b0;
  id = 0;
  for (int round = 0; round < 3; round++) begin
    // fill the region until a new key has to move a resident
    while (!one_step_pair(row0, row1) && id < (round + 1) * 200) begin
      send({region_key(id++, $urandom_range(0, 3), $urandom_range(0, 3))});
      drain(0);
    end
    if (!one_step_pair(row0, row1)) begin
      fail("no pair of full buckets with a one-step path in the region");
      break;
    end

    // the flow starts before the tick boundary, and three new keys of the full pair follow it
    target = model.tick_start(model.tick_at(cycle) + 2) - 300;
    while (cycle < target) @(negedge vif.clk);
    batch.delete();
    for (int n = 0; n < 4000; n++) begin
      batch.push_back(stream);
      if (n >= 600 && n < 1500 && n % 300 == 0) batch.push_back(region_key(5000 + id++, row0, row1));
    end
    send(batch);
    drain(0);
  end
  wait_cycles(4 * 256 * ROWS);
  drain();
  figure($sformatf("relocation behind a slow scan: %0d one-step, %0d two-step, %0d expired instead of a move",
                   model.count["one_step"], model.count["two_steps"], model.count["walk_expired"]));
  if (model.count["walk_expired"] == 0) fail("no relocation met an entry past its timeout");
  check_counters();
endtask

// a new key of the fill: mostly udp, a quarter tcp opened by syn
function cza_ct_req_t fill_key();
  cza_ct_req_t req;
  req = random_request($urandom_range(0, 3) == 0 ? 8'd6 : 8'd17);
  return with_flags(req, req.protocol == 8'd6, 1'b0, 1'b0, 1'b0, 1'b1);
endfunction

// random keys past the churn's 90 % until creations fail, at random request and result rates,
// each fill flushed away before the next
task test_three_step_creation();
  cza_ct_req_t created[$], batch[$];
  cza_ct_req_t req;
  int fills, full_before;
  longint steps_before;
  fills = 3;
  void'($value$plusargs("FILLS=%d", fills));
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  for (int fill = 0; fill < fills; fill++) begin
    created.delete();
    batch.delete();
    steps_before = model.count["three_steps"];
    offer_percent = $urandom_range(50, 100);
    result_ready_percent = $urandom_range(50, 100);
    while (batch.size() < ENTRIES * 85 / 100) begin
      req = fill_key();
      batch.push_back(req);
      created.push_back(req);
    end
    send(batch);
    drain(0);

    // each new key followed by a packet of an earlier one
    full_before = int'(status_count[RESULT_FULL]);
    while (int'(status_count[RESULT_FULL]) - full_before < ENTRIES / 64 && created.size() < 2 * ENTRIES) begin
      batch.delete();
      for (int n = 0; n < 16; n++) begin
        req = fill_key();
        batch.push_back(req);
        created.push_back(req);
        req = created[$urandom_range(0, created.size() - 1)];
        req.commit = 1'b0;
        batch.push_back(n % 2 ? flip(req) : req);
      end
      send(batch);
      drain(0);
    end
    figure($sformatf("fill %0d: %0d requests offered per 100 cycles, occupancy %0d of %0d, %0d three-step creations",
                     fill, offer_percent, model.occupancy(), ENTRIES, model.count["three_steps"] - steps_before));
    offer_percent = 100;
    result_ready_percent = 100;
    run_command(plain_command(OPCODE_FLUSH, {32'h0}));
  end
  drain();
  figure($sformatf("three-step creations: %0d, with %0d one-step, %0d two-step, %0d created, %0d FULL",
                   model.count["three_steps"], model.count["one_step"], model.count["two_steps"],
                   status_count[RESULT_CREATED], status_count[RESULT_FULL]));
  if (model.count["three_steps"] == 0) fail("no creation took a three-step path");
  check_counters();
endtask

// hash matrix that places every key in bank 0: row0 from port_hi[2:0], row1 from port_hi[5:3],
// and UDP keys in the last eight rows of both ways
function void deep_region_matrix(ref m_matrix_t matrix);
  foreach (matrix[i]) matrix[i] = '0;
  for (int b = 0; b < 3; b++) begin
    matrix[b] = 22'(1 << (4 + b));
    matrix[3 + b] = 22'(1 << (13 + b));
  end
  matrix[288] = 22'(((ROWS - 8) << 4) | ((ROWS - 8) << 13));
endfunction

function cza_ct_req_t deep_region_key(int id, int row0, int row1, logic [7:0] protocol = 8'd17,
                                      logic [15:0] zone = 16'h0);
  cza_ct_req_t req;
  req = region_key(id, 0, 0, protocol, zone);
  req.dst_port = 16'(row0 | (row1 << 3) | (id << 8));
  return req;
endfunction

function bit deep_row_full(int way, int row);
  for (int slot = 0; slot < 4; slot++) begin
    if (!model.slots[model.index_of(0, way, ROWS - 8 + row, slot)].entry.valid) return 1'b0;
  end
  return 1'b1;
endfunction

// fills the region until a new key needs a three-step path, and starts again after a flush
// when the fill passes that occupancy without one. With zones, every key of the region has a
// zone of its own, so that a flush of the third-level entry's zone removes nothing else: a
// flush that could also free other rows leaves the model more explanations of the new key's
// result than it goes back through. The new key is of zone 4, which no flush matches.
task find_three_step(int base, bit zones, output bit found, output cza_ct_req_t candidate, output int path[3]);
  found = 1'b0;
  for (int n = 0; n < 320 && !found; n++) begin
    int start;
    if (n % 80 == 79) begin
      run_command(plain_command(OPCODE_FLUSH, {32'h0}));
      continue;
    end
    send({deep_region_key(base + n, $urandom_range(0, 7), $urandom_range(0, 7), 8'd17,
                          zones ? 16'(16 + n) : 16'h0)});
    drain(0);
    start = $urandom_range(0, 63);
    for (int p = 0; p < 64 && !found; p++) begin
      ct_model trial;
      cza_ct_result_t expected;
      cza_ct_req_t req;
      int pair;
      pair = (start + p) % 64;
      if (!deep_row_full(0, pair / 8) || !deep_row_full(1, pair % 8)) continue;
      req = deep_region_key(base + 1000 + n * 64 + pair, pair / 8, pair % 8, 8'd17, 16'h4);
      trial = model.clone();
      void'(trial.apply_packet(req, '{cycle, cycle}, '0, expected));
      if (trial.path_third < 0) continue;
      found = 1'b1;
      candidate = req;
      path = '{trial.path_resident, trial.path_second, trial.path_third};
    end
  end
endtask

// a tcp flow of bank 0 outside the region at one packet per clock, so that the scan and the
// flush of the bank get only the guaranteed slots and reach the region late
task start_region_flow(int id);
  cza_ct_req_t stream;
  stream = deep_region_key(id, 1, 2, 8'd6, 16'h4);
  stream.flags.syn = 1'b1;
  send({stream});
  stream.commit = 1'b0;
  streaming = 1'b1;
  fork
    while (streaming) begin
      if (send_queue.size() < 4) send_queue.push_back(stream);
      @(negedge vif.clk);
    end
  join_none
endtask

// the new key, and right behind it packets of the new key and of the path's entries, so that
// the model can still go back to the variant that their results show before the next command
task send_three_step(cza_ct_req_t candidate, const ref cza_ct_key_t keys[3], const ref bit orientations[3],
                     output int first);
  cza_ct_req_t requests[5];
  requests = '{candidate, candidate, entry_request(keys[0], orientations[0]),
               entry_request(keys[1], orientations[1]), entry_request(keys[2], orientations[2])};
  for (int i = 1; i < 5; i++) requests[i].commit = 1'b0;
  first = last_result.size();
  for (int i = 4; i >= 0; i--) send_queue.push_front(requests[i]);
endtask

// the new key in the resident's slot, the resident in the second-level entry's, the
// second-level entry in the third-level entry's, and that one gone
task check_three_step(cza_ct_req_t candidate, int first, const ref int path[3]);
  int at;
  int handles[5];
  handles = '{model.handle_of(path[0]), model.handle_of(path[0]), model.handle_of(path[1]),
              model.handle_of(path[2]), -1};
  at = first;
  while (at < last_result.size() &&
         !(last_result[at].status == RESULT_CREATED && last_result[at].mark == candidate.mark)) begin
    at++;
  end
  if (at + 4 >= last_result.size()) begin
    fail("no creation result of the new key");
    return;
  end
  foreach (handles[i]) begin
    cza_ct_result_t result;
    result = last_result[at + i];
    if (handles[i] < 0 && result.status != RESULT_MISS) begin
      fail($sformatf("the third-level entry survived the relocation: %s", result_text(result)));
    end else if (handles[i] >= 0 && int'(result.handle) != handles[i]) begin
      fail($sformatf("path packet %0d: %s, expected handle %04h", i, result_text(result), handles[i]));
    end
  end
endtask

// three-step paths whose third-level entry is in the zone of a running flush, then paths whose
// third-level entry is past its timeout, each new key sent at a random time before the flush or
// the scan reaches the region in the last rows of bank 0
task test_three_step_walks();
  m_matrix_t matrix;
  int rounds, built_flush, built_expiry, period;
  rounds = 3;
  void'($value$plusargs("ROUNDS=%d", rounds));
  keep_results = 1'b1;
  deep_region_matrix(matrix);
  write_matrix(matrix);
  built_flush = 0;
  built_expiry = 0;

  // flushed third-level entries
  for (int round = 0; round < rounds; round++) begin
    cza_ct_req_t candidate;
    cza_ct_key_t keys[3];
    bit orientations[3];
    int path[3];
    int delay, first;
    longint sent;
    bit found;
    tb_command flush_command;
    find_three_step(round * 100000, 1'b1, found, candidate, path);
    if (!found) begin
      figure($sformatf("flush round %0d: no three-step path with the third-level entry in a zone of its own", round));
      run_command(plain_command(OPCODE_FLUSH, {32'h0}));
      continue;
    end
    foreach (path[i]) begin
      keys[i] = model.slots[path[i]].entry.key;
      orientations[i] = model.slots[path[i]].entry.orientation;
    end
    start_region_flow(90000 + round);
    wait_cycles($urandom_range(50, 300));
    flush_command = plain_command(OPCODE_FLUSH, {32'({keys[2].zone, 16'h0001})});
    send_command(flush_command);
    delay = $urandom_range(20, 2000);
    wait_cycles(delay);
    send_three_step(candidate, keys, orientations, first);
    sent = cycle;
    wait_cycles(200);
    streaming = 1'b0;
    wait_command(flush_command, 400000);
    drain(0);
    figure($sformatf("flush round %0d: new key %0d cycles after the flush's last word, flush answered %0d cycles later",
                     round, delay, flush_command.answered - sent));
    if (flush_command.answered < sent) fail("the flush ended before the new key was sent");
    check_three_step(candidate, first, path);
    built_flush++;
    run_command(plain_command(OPCODE_FLUSH, {32'h0}));
  end

  // expired third-level entries
  aging_sweep = 1'b1;
  log_expiries = 1'b1;
  period = 256 * ROWS;
  set_timeout(10, 1);
  set_tick_period(period);
  for (int round = 0; round < rounds; round++) begin
    cza_ct_req_t candidate;
    cza_ct_key_t keys[3];
    bit orientations[3];
    int path[3];
    int delay, first, found_events;
    longint tick;
    bit found;
    tick = model.tick_at(cycle) + 1;
    wait_until(model.tick_start(tick) + 200);
    find_three_step(1000000 + round * 100000, 1'b0, found, candidate, path);
    if (!found || model.tick_at(cycle + 100) != tick) begin
      figure($sformatf("expiry round %0d: no three-step path built within tick %0d", round, tick));
      run_command(plain_command(OPCODE_FLUSH, {32'h0}));
      continue;
    end
    foreach (path[i]) begin
      keys[i] = model.slots[path[i]].entry.key;
      orientations[i] = model.slots[path[i]].entry.orientation;
    end

    // every region entry but the third-level one refreshed in tick t + 1, so that no other
    // expiry of the region comes in the tick of the move
    wait_until(model.tick_start(tick + 1) + $urandom_range(100, period / 2));
    for (int way = 0; way < 2; way++) begin
      for (int row = ROWS - 8; row < ROWS; row++) begin
        for (int slot = 0; slot < 4; slot++) begin
          int index;
          index = model.index_of(0, way, row, slot);
          if (index == path[2] || !model.slots[index].entry.valid) continue;
          send_queue.push_back(entry_request(model.slots[index].entry.key, model.slots[index].entry.orientation));
        end
      end
    end
    drain(0);

    // the new key in tick t + 2 behind the flow, before the scan reaches the region
    wait_until(model.tick_start(tick + 2) - 300);
    start_region_flow(95000 + round);
    delay = $urandom_range(16, 1500);
    wait_until(model.tick_start(tick + 2) + delay);
    send_three_step(candidate, keys, orientations, first);
    wait_cycles(200);
    streaming = 1'b0;
    drain(0);
    figure($sformatf("expiry round %0d: new key %0d cycles into the third-level entry's due tick", round, delay));
    check_three_step(candidate, first, path);
    found_events = 0;
    foreach (expiry_log[i]) begin
      if (expiry_log[i].key != keys[2]) continue;
      found_events++;
      if (int'(expiry_log[i].handle) != model.handle_of(path[2])) begin
        fail($sformatf("expiry of the third-level entry reports handle %04h, expected %04h", expiry_log[i].handle,
                       model.handle_of(path[2])));
      end
    end
    if (found_events != 1) fail($sformatf("%0d expiry events of the third-level entry, expected 1", found_events));
    built_expiry++;
    wait_until(model.pass_end(tick + 2) + 400);
    drain();
    run_command(plain_command(OPCODE_FLUSH, {32'h0}));
  end
  drain();
  figure($sformatf("three-step paths built: %0d with a flushed and %0d with an expired third-level entry; model: %0d three-step, %0d two-step, %0d removed on a move",
                   built_flush, built_expiry, model.count["three_steps"], model.count["two_steps"],
                   model.count["walk_expired"] + model.count["walk_flushed"]));
  if (built_flush == 0 || built_expiry == 0) fail("a three-step path with a removed third-level entry was not built");
  check_counters();
endtask

task run_cover_test();
  case (test_name)
    "scan_creations": test_scan_creations();
    "relocation_expiry": test_relocation_expiry();
    "three_step_creation": test_three_step_creation();
    "three_step_walks": test_three_step_walks();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
