// request in the original direction of an entry held by its canonical key
function cza_ct_req_t entry_request(cza_ct_key_t key, bit orientation);
  cza_ct_req_t req;
  req = '0;
  req.zone = key.zone;
  req.family = key.family;
  req.protocol = key.protocol;
  req.src_addr = key.addr_lo;
  req.dst_addr = key.addr_hi;
  req.src_port = key.port_lo;
  req.dst_port = key.port_hi;
  return orientation ? flip(req) : req;
endfunction

function void rows_of(cza_ct_req_t req, output int bank, output int row0, output int row1);
  model.locate(m_canonical(req), bank, row0, row1);
endfunction

task wait_until(longint target);
  while (cycle < target) @(negedge vif.clk);
endtask

// one bank creates entries while its scan pass expires others
task test_event_order();
  cza_ct_req_t old_keys[$], new_keys[$], batch[$];
  int period, bank, id, count, used;
  longint tick, switches_before;
  int offsets[8] = '{0, 40, 100, 200, 400, 800, 1600, 3200};
  aging_sweep = 1'b1;
  period = 256 * ROWS;
  bank = 1 % BANKS;
  count = 2 * ROWS;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  set_timeout(10, 1);
  set_tick_period(period);

  id = 0;
  while (old_keys.size() < 2 * count || new_keys.size() < 2 * count) begin
    cza_ct_req_t req;
    req = connection(id, 1'b0, id % 2 ? 8'd6 : 8'd17, 16'(id % 3));
    id++;
    if (bank_of(req) != bank) continue;
    if (req.protocol == 8'd17 && old_keys.size() < 2 * count) old_keys.push_back(with_flags(req, 0, 0, 0, 0, 1));
    if (req.protocol == 8'd6 && new_keys.size() < 2 * count) new_keys.push_back(with_flags(req, 1, 0, 0, 0, 1));
  end

  switches_before = order_switches;
  used = 0;
  for (int round = 0; round < 2; round++) begin
    // udp entries early in tick t expire in the scan of tick t + 2
    tick = model.tick_at(cycle) + 1;
    wait_until(model.tick_start(tick) + 200);
    batch.delete();
    for (int n = 0; n < count; n++) batch.push_back(old_keys[round * count + n]);
    send(batch);
    drain(0);

    // tcp creations in bursts from the start of that scan
    event_ready_percent = round ? 50 : 100;
    for (int burst = 0; burst < 8; burst++) begin
      wait_until(model.tick_start(tick + 2) + 16 + offsets[burst] * ROWS / 256);
      for (int n = 0; n < count / 8; n++) send_queue.push_back(new_keys[used++]);
    end
    wait_until(model.pass_end(tick + 2) + 400);
    drain();
    event_ready_percent = 100;
    run_command(plain_command(OPCODE_FLUSH, {32'h0}));
  end
  drain();
  figure($sformatf("event order: %0d events checked, %0d changes between creations and expiries in one bank",
                   order_checked, order_switches - switches_before));
  figure($sformatf("bank %0d: %0d created, %0d expired, %0d events taken, %0d creation and %0d expiry events dropped",
                   bank, status_count[RESULT_CREATED], model.count["expired"], events_taken,
                   model.expected_count(EVENT_CREATE, 1'b0), model.expected_count(EVENT_EXPIRE, 1'b0)));
  if (order_switches - switches_before < 4) fail("creation and expiry events of the bank did not interleave");
  check_counters();
endtask

// reads by handle with packets of the same bank in flight that change the slot, in every
// bank. Results are held until the read's last word is written, so every packet of the
// race is in its free window and the read can land before, among or after them.
task test_read_race();
  cza_ct_req_t req;
  cza_ct_req_t others[16][$];
  tb_command command;
  ct_model trial;
  cza_ct_result_t expected;
  int reads, id, raced, read_first, read_last, read_between, handle, bank, kind;
  int between_banks[int];
  reads = 80;
  keep_results = 1'b1;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  id = 0;
  raced = 0;
  read_first = 0;
  read_last = 0;
  read_between = 0;
  for (int n = 0; n < reads; n++) begin
    cza_ct_req_t racing[$];
    cza_ct_key_t slot_key;
    int read_delay, packet_delay, gap, slot_before, slot_total;
    kind = n % 3;
    bank = (n / 3 + n) % BANKS;
    do begin
      req = connection(5000 + id, 1'b0, (kind == 1) ? 8'd17 : 8'd6);
      id++;
    end while (bank_of(req) != bank);
    case (kind)
      0: begin
        // tcp syn_sent, then syn-ack, ack and fin
        req = with_flags(req, 1, 0, 0, 0, 1);
        send({req});
        drain(0);
        handle = int'(last_result[$].handle);
        racing = '{with_flags(flip(req), 1, 1, 0, 0, 0), with_flags(req, 0, 1, 0, 0, 0),
                   with_flags(req, 0, 1, 1, 0, 0)};
      end
      1: begin
        // udp creation and its reply
        req = with_flags(req, 0, 0, 0, 0, 1);
        trial = model.clone();
        void'(trial.apply_packet(req, '{cycle, cycle}, '0, expected));
        handle = int'(expected.handle);
        racing = '{req, with_flags(flip(req), 0, 0, 0, 0, 0)};
      end
      default: begin
        // tcp creation, syn-ack and a reset
        req = with_flags(req, 1, 0, 0, 0, 1);
        trial = model.clone();
        void'(trial.apply_packet(req, '{cycle, cycle}, '0, expected));
        handle = int'(expected.handle);
        racing = '{req, with_flags(flip(req), 1, 1, 0, 0, 0), with_flags(req, 0, 0, 0, 1, 0)};
      end
    endcase
    slot_key = m_canonical(req);

    // a packet of another entry of the bank joins every other race
    if (n % 2 == 1 && others[bank].size() > 0) begin
      racing.insert($urandom_range(0, racing.size()), others[bank][$urandom_range(0, others[bank].size() - 1)]);
    end
    if (kind == 1) others[bank].push_back(with_flags(req, 0, 0, 0, 0, 0));

    command = plain_command(OPCODE_READ, {32'(handle)});
    read_delay = $urandom_range(0, 40);
    packet_delay = $urandom_range(0, 40);
    result_hold = 1'b1;
    fork
      begin
        wait_cycles(read_delay);
        send_command(command);
        wait_cycles(2);
        result_hold = 1'b0;
      end
      begin
        wait_cycles(packet_delay);
        foreach (racing[i]) begin
          send_queue.push_back(racing[i]);
          gap = $urandom_range(1, 12);
          if (i + 1 < racing.size()) wait_cycles(gap);
        end
      end
    join
    wait_command(command);
    drain(0);

    // the place among the packets of the slot, from the first place that explains the read
    slot_before = 0;
    slot_total = 0;
    for (int p = 0; p < command.racing; p++) begin
      if (command.deferred[p].key != slot_key) continue;
      slot_total++;
      if (p < command.position) slot_before++;
    end
    if (slot_total > 0) begin
      raced++;
      if (slot_before == 0) read_first++;
      else if (slot_before == slot_total) read_last++;
      else begin
        read_between++;
        between_banks[bank] = 1;
      end
    end
  end
  drain();
  figure($sformatf("reads racing packets of their slot: %0d of %0d in %0d banks, read before all %0d, between two %0d (in %0d banks), after all %0d",
                   raced, reads, BANKS, read_first, read_between, between_banks.num(), read_last));
  if (read_first == 0) fail("no read landed before every racing packet of its slot");
  if (read_between == 0) fail("no read landed between two racing packets of its slot");
  if (read_last == 0) fail("no read landed after every racing packet of its slot");
  if (between_banks.num() < 2) fail("reads landed between racing packets in fewer than two banks");
  check_counters();
endtask

// slot of a key in the model, or -1
function int slot_of(cza_ct_req_t req);
  cza_ct_key_t key;
  key = m_canonical(req);
  foreach (model.slots[i]) if (model.slots[i].entry.valid && model.slots[i].entry.key == key) return i;
  return -1;
endfunction

// creations of the flushed zone behind, ahead of and right at the front of a running flush
// in one bank
task test_flush_create();
  cza_ct_req_t early_keys[$], late_keys[$], batch[$], front_keys[$];
  cza_ct_req_t marker[int], marked[int], bare[int];
  cza_ct_req_t stream, req;
  tb_command flush_command, lookup;
  int bank, key_bank, row0, row1, id, low, high, kept, removed, first_row, last_row, fronts, row, index;
  int front_target[$], front_offset[$], front_side[$];
  int base_row, estimate, near, decided_kept, decided_removed, doubts, doubts_kept, doubts_removed;
  longint late_start, base_time, spacing, when;
  bit late_sent;
  bank = 3 % BANKS;
  low = ROWS / 8;
  high = ROWS - ROWS / 8;
  first_row = 4;
  last_row = high - 4;
  fronts = (ROWS >= 256) ? 24 : 12;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);

  // a marker of the zone in way 0 of every even row of the front's range, with a key of that
  // row whose other row lies further on. Behind the front the marker is gone and the key takes
  // its slot, ahead of it the key goes to its emptier other row, so the handle shows the side.
  // Odd rows get a key with no marker, whose handle shows nothing.
  id = 200000;
  while (id < 2200000) begin
    bit missing;
    req = with_flags(connection(id++, 1'b0, 8'd17, 16'h1), 0, 0, 0, 0, 1);
    rows_of(req, key_bank, row0, row1);
    if (key_bank == bank && row0 >= first_row && row0 <= last_row) begin
      if (row0 % 2 == 1) begin
        if (!bare.exists(row0)) bare[row0] = req;
      end else if (!marker.exists(row0)) begin
        marker[row0] = req;
      end else if (!marked.exists(row0) && row1 > row0 + 2) begin
        marked[row0] = req;
      end
    end
    if (id % 4096 != 0) continue;
    missing = 1'b0;
    for (int r = first_row; r <= last_row; r++) begin
      if (r % 2 == 1 ? !bare.exists(r) : (!marker.exists(r) || (!marked.exists(r) && r < last_row - 8))) missing = 1'b1;
    end
    if (!missing) break;
  end

  // entries of both zones in every bank, the markers, and a zone 0 flow of the bank
  for (id = 0; id < 300; id++) batch.push_back(flow(id, 1'b0, 1'b1));
  for (id = 0; id < 200; id++) batch.push_back(with_flags(connection(1000 + id, 1'b0, 8'd17, 16'h1), 0, 0, 0, 0, 1));
  foreach (marker[r]) batch.push_back(marker[r]);
  id = 2000;
  do begin
    stream = with_flags(connection(id++, 1'b0, 8'd17, 16'h0), 0, 0, 0, 0, 1);
  end while (bank_of(stream) != bank);
  batch.push_back(stream);
  send(batch);
  drain(0);
  stream.commit = 1'b0;

  // a marker that did not land in way 0 of its row marks nothing
  foreach (marker[r]) begin
    index = slot_of(marker[r]);
    if (index < 0 || model.way_of(index) != 0 || model.row_of(index) != r) marked.delete(r);
  end

  // new keys whose two rows both lie at the start or at the end of the bank
  id = 10000;
  while (early_keys.size() < 8 || late_keys.size() < 8) begin
    req = with_flags(connection(id++, 1'b0, 8'd17, 16'h1), 0, 0, 0, 0, 1);
    rows_of(req, key_bank, row0, row1);
    if (key_bank != bank) continue;
    if (row0 >= high && row1 >= high && early_keys.size() < 8) early_keys.push_back(req);
    if (row0 < low && row1 < low && late_keys.size() < 8) late_keys.push_back(req);
  end

  // the flow keeps the bank's queue busy, so the flush gets a maintenance slot only every
  // 64 cycles there and is still running when the late keys arrive. The flag is a member of
  // the class, because a forked process may hold a copy of a local variable.
  streaming = 1'b1;
  fork
    while (streaming) begin
      if (send_queue.size() < 4) send_queue.push_back(stream);
      @(negedge vif.clk);
    end
  join_none
  wait_cycles(200);
  flush_command = plain_command(OPCODE_FLUSH, {32'h0001_0001});
  send_command(flush_command);
  foreach (early_keys[i]) send_queue.push_front(early_keys[i]);
  late_start = flush_command.written + M_FLUSH_START_CYCLES + M_FLUSH_ROW_CYCLES * (low + 1) + 400;
  late_sent = 1'b0;

  // creations at the rows next to the front, which is estimated at one row per 64 cycles and
  // moved by every creation that the outcome decided
  base_row = 0;
  base_time = flush_command.written;
  spacing = (64 * (last_row - 2) - 200) / fronts;
  for (int n = 0; n < fronts && !flush_command.done; n++) begin
    int target, offset;
    when = flush_command.written + 200 + n * spacing + $urandom_range(0, 63);
    if (!late_sent && late_start <= when) begin
      wait_until(late_start);
      figure($sformatf("flush still running when the late keys were sent: %0d", !flush_command.done));
      if (flush_command.done) fail("the flush ended before the late keys were sent");
      foreach (late_keys[i]) send_queue.push_front(late_keys[i]);
      late_sent = 1'b1;
    end
    wait_until(when);
    estimate = base_row + int'((cycle - base_time) / 64);
    offset = n % 3 - 1;
    target = -1;
    for (int distance = 0; distance < 8 && target < 0; distance++) begin
      for (int side = 0; side < 2 && target < 0; side++) begin
        row = estimate + offset + (side ? -distance : distance);
        if (n % 2 == 0 && marked.exists(row)) begin
          target = row;
          req = marked[row];
          marked.delete(row);
        end else if (n % 2 == 1 && bare.exists(row)) begin
          target = row;
          req = bare[row];
          bare.delete(row);
        end
      end
    end
    if (target < 0) continue;
    send_queue.push_front(req);
    wait_cycles(48);

    // the side of the front on which the outcome put the new entry
    index = slot_of(req);
    front_keys.push_back(req);
    front_target.push_back(target);
    front_offset.push_back(target - estimate);
    if (index < 0) begin
      front_side.push_back(-1);
    end else if (model.slots[index].flush_doubt) begin
      front_side.push_back(2);
    end else if (model.slots[index].flush_kept) begin
      front_side.push_back(1);
      if (base_row + int'((cycle - base_time) / 64) <= target) begin
        base_row = target + 1;
        base_time = cycle;
      end
    end else begin
      front_side.push_back(0);
      if (base_row + int'((cycle - base_time) / 64) > target) begin
        base_row = target;
        base_time = cycle;
      end
    end
  end
  if (!late_sent) begin
    wait_until(late_start);
    figure($sformatf("flush still running when the late keys were sent: %0d", !flush_command.done));
    if (flush_command.done) fail("the flush ended before the late keys were sent");
    foreach (late_keys[i]) send_queue.push_front(late_keys[i]);
  end
  wait_command(flush_command, 400000);
  streaming = 1'b0;
  drain();

  // keys ahead of the front are gone, keys behind it are kept
  kept = 0;
  removed = 0;
  foreach (early_keys[i]) begin
    lookup = key_command(OPCODE_LOOKUP, early_keys[i]);
    run_command(lookup);
    if (lookup.status == STATUS_OK) fail($sformatf("key created ahead of the flush front survived it (%0d)", i));
    else removed++;
  end
  foreach (late_keys[i]) begin
    lookup = key_command(OPCODE_LOOKUP, late_keys[i]);
    run_command(lookup);
    if (lookup.status == STATUS_OK) kept++;
    else fail($sformatf("key created behind the flush front was removed (%0d)", i));
  end
  figure($sformatf("creations during the flush: %0d of 8 behind the front kept (rows below %0d), %0d of 8 ahead of it removed (rows from %0d)",
                   kept, low, removed, high));

  // keys at the front: the model checks each lookup against the side that the creation's
  // outcome decided, or against both sides for a creation in doubt
  decided_kept = 0;
  decided_removed = 0;
  doubts = 0;
  doubts_kept = 0;
  doubts_removed = 0;
  foreach (front_keys[i]) begin
    lookup = key_command(OPCODE_LOOKUP, front_keys[i]);
    run_command(lookup);
    case (front_side[i])
      0: begin
        decided_removed++;
        if (lookup.status == STATUS_OK) fail($sformatf("key created ahead of the front in row %0d survived the flush", front_target[i]));
      end
      1: begin
        decided_kept++;
        if (lookup.status != STATUS_OK) fail($sformatf("key created behind the front in row %0d was removed", front_target[i]));
      end
      2: begin
        doubts++;
        if (lookup.status == STATUS_OK) doubts_kept++;
        else doubts_removed++;
      end
      default: fail($sformatf("key created at the front in row %0d is not in the model", front_target[i]));
    endcase
  end
  near = 0;
  foreach (front_offset[i]) if (front_offset[i] >= -2 && front_offset[i] <= 2) near++;
  figure($sformatf("creations at the front: %0d, %0d within two rows of the estimated front; the outcome put %0d behind it (kept) and %0d ahead of it (removed); %0d in doubt, of which the flush's total and the lookups found %0d kept and %0d removed",
                   front_keys.size(), near, decided_kept, decided_removed, doubts, doubts_kept, doubts_removed));
  figure($sformatf("flush of zone 1: %0d entries removed, answered %0d cycles after its last word; %0d creations kept by the model, %0d decided by their outcome inside the flush's timing bounds",
                   flush_command.response.size() > 1 ? flush_command.response[1] : 0,
                   flush_command.answered - flush_command.written, model.count["flush_kept"],
                   model.count["flush_decided"]));
  if (decided_kept == 0 || decided_removed == 0) fail("creations at the front did not land on both sides of it");
  check_counters();
endtask

// a two-step relocation whose second-level entry is past its timeout: it is expired with the
// handle of its own slot, the resident takes that slot and the new entry the resident's
task test_second_level_expiry();
  m_matrix_t matrix;
  int period, checked, rounds;
  aging_sweep = 1'b1;
  log_expiries = 1'b1;
  keep_results = 1'b1;
  period = 256 * ROWS;
  region_matrix(matrix, ROWS - 4);
  write_matrix(matrix);
  set_timeout(10, 1);
  set_tick_period(period);
  checked = 0;
  rounds = 0;
  for (int round = 0; round < 8 && checked < 3; round++) begin
    cza_ct_req_t req, candidate;
    cza_ct_key_t second_key;
    ct_model trial;
    cza_ct_result_t expected;
    int resident, second, bank, row0, row1, found, walk_before;
    int residents[$];
    longint tick;
    bit path;
    rounds++;

    // fill the region early in tick t until a new key needs a two-step path
    tick = model.tick_at(cycle) + 1;
    wait_until(model.tick_start(tick) + 128 * ROWS + 200);
    path = 1'b0;
    for (int id = 0; id < 40 && !path; id++) begin
      req = region_key(round * 10000 + id, $urandom_range(0, 3), $urandom_range(0, 3));
      send({req});
      drain(0);
      for (int c = 0; c < 24 && !path; c++) begin
        candidate = region_key(round * 10000 + 100 + id * 24 + c, $urandom_range(0, 3), $urandom_range(0, 3));
        trial = model.clone();
        void'(trial.apply_packet(candidate, '{cycle, cycle}, '0, expected));
        if (trial.path_second < 0) continue;
        rows_of(candidate, bank, row0, row1);
        residents.delete();
        for (int slot = 0; slot < 4; slot++) begin
          residents.push_back(model.index_of(bank, 0, row0, slot));
          residents.push_back(model.index_of(bank, 1, row1, slot));
        end
        if (trial.path_second inside {residents}) continue;
        path = 1'b1;
        resident = trial.path_resident;
        second = trial.path_second;
      end
    end
    if (!path) continue;
    second_key = model.slots[second].entry.key;

    // residents refreshed in tick t + 1, the second-level entry left to age
    wait_until(model.tick_start(tick + 1) + 200);
    foreach (residents[i]) begin
      send_queue.push_back(entry_request(model.slots[residents[i]].entry.key,
                                         model.slots[residents[i]].entry.orientation));
    end
    drain(0);

    // the new key early in tick t + 2, before the scan reaches the region at the end of the rows
    wait_until(model.tick_start(tick + 2) + 12);
    walk_before = int'(model.count["walk_expired"]);
    send({candidate});
    drain(0);
    if (last_result[$].status != RESULT_CREATED || int'(last_result[$].handle) != model.handle_of(resident)) begin
      fail($sformatf("new key: %s, expected CREATED in handle %04h", result_text(last_result[$]),
                     model.handle_of(resident)));
    end
    if (model.count["walk_expired"] != walk_before + 1) begin
      fail("the relocation did not expire the second-level entry");
    end
    wait_cycles(100);
    found = 0;
    foreach (expiry_log[i]) begin
      if (expiry_log[i].key != second_key) continue;
      found++;
      if (int'(expiry_log[i].handle) != model.handle_of(second)) begin
        fail($sformatf("expiry of the second-level entry reports handle %04h, expected %04h", expiry_log[i].handle,
                       model.handle_of(second)));
      end
    end
    if (found != 1) fail($sformatf("%0d expiry events of the second-level entry, expected 1", found));
    read_slot(model.handle_of(second));
    read_slot(model.handle_of(resident));
    checked++;

    wait_until(model.pass_end(tick + 2) + 400);
    drain();
    run_command(plain_command(OPCODE_FLUSH, {32'h0}));
  end
  figure($sformatf("second-level expiry on a move: %0d checked in %0d rounds, %0d two-step paths, %0d expired on a move",
                   checked, rounds, model.count["two_steps"], model.count["walk_expired"]));
  if (checked == 0) fail("no two-step path with an expired second-level entry was built");
  check_counters();
endtask
