// measurement of the result stream over one phase

task measure_start();
  measure_cycles = 0;
  measure_results = 0;
  latency_max = 0;
  measuring = 1'b1;
endtask

task measure_stop(string what, real rate_floor, int latency_limit);
  real rate;
  while (send_queue.size() > 0 || inflight.size() > 0) @(negedge vif.clk);
  measuring = 1'b0;
  rate = (measure_cycles == 0) ? 0.0 : real'(measure_results) / real'(measure_cycles);
  figure($sformatf("%s: %0d results in %0d cycles, %.3f results per clock, latency max %0d cycles",
                   what, measure_results, measure_cycles, rate, latency_max));
  if (rate < rate_floor) fail($sformatf("%s: %.3f results per clock, below %.2f", what, rate, rate_floor));
  if (latency_limit > 0 && latency_max > latency_limit) begin
    fail($sformatf("%s: a result %0d cycles after acceptance, limit %0d", what, latency_max, latency_limit));
  end
endtask

// one connection of the established-flow tests: tcp picked up by an ack, or another protocol
function cza_ct_req_t flow(int id, bit reply, bit commit);
  logic [7:0] protocols[4] = '{8'd6, 8'd17, 8'd1, 8'd47};
  cza_ct_req_t req;
  req = connection(id, reply, protocols[id % 4], 16'(id % 5));
  return with_flags(req, 1'b0, protocols[id % 4] == 8'd6, 1'b0, 1'b0, commit);
endfunction

task create_flows(int count);
  cza_ct_req_t batch[$];
  for (int id = 0; id < count; id++) batch.push_back(flow(id, 1'b0, 1'b1));
  send(batch);
  drain(50);
endtask

task test_established();
  int count;
  cza_ct_req_t batch[$];
  count = ENTRIES * 3 / 4;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  measure_start();
  create_flows(count);
  measure_stop("creation of established flows", 0.0, 0);
  if (status_count[RESULT_FULL] != 0) fail($sformatf("%0d creations failed", status_count[RESULT_FULL]));
  figure($sformatf("connections created: %0d of %0d", status_count[RESULT_CREATED], count));

  for (int n = 0; n < 24000; n++) begin
    batch.push_back(flow($urandom_range(0, count - 1), 1'($urandom), 1'b0));
  end
  measure_start();
  foreach (batch[i]) send_queue.push_back(batch[i]);
  measure_stop("established flows, both directions", 0.95, 64);
  drain();
  check_counters();
endtask

// syn with commit, syn-ack and ack, interleaved so that each step finds the one before
task test_setup();
  int count, lag;
  cza_ct_req_t batch[$];
  count = ENTRIES * 3 / 4;
  lag = 48;
  for (int step = 0; step < count + 2 * lag; step++) begin
    int id;
    id = step;
    if (id < count) batch.push_back(with_flags(connection(id, 1'b0, 8'd6), 1, 0, 0, 0, 1));
    id = step - lag;
    if (id >= 0 && id < count) batch.push_back(with_flags(connection(id, 1'b1, 8'd6), 1, 1, 0, 0, 0));
    id = step - 2 * lag;
    if (id >= 0 && id < count) batch.push_back(with_flags(connection(id, 1'b0, 8'd6), 0, 1, 0, 0, 0));
  end
  measure_start();
  foreach (batch[i]) send_queue.push_back(batch[i]);
  measure_stop("connection setup", 0.95, 0);
  figure($sformatf("connections opened: %0d created, %0d hits, %0d failed, %0d invalid",
                   status_count[RESULT_CREATED], status_count[RESULT_HIT], status_count[RESULT_FULL],
                   status_count[RESULT_INVALID]));
  if (status_count[RESULT_FULL] != 0) fail("creation failed during connection setup");
  if (status_count[RESULT_CREATED] != count || status_count[RESULT_HIT] != 2 * count) begin
    fail("connection setup did not complete every connection");
  end
  drain();
  check_counters();
endtask

// random keys to 85 % with no failure, then churn at 90 %
task test_capacity();
  cza_ct_req_t present_keys[$];
  cza_ct_req_t req;
  int target, churn, failed_before, failed;
  tb_command command;

  target = ENTRIES * 85 / 100;
  while (present_keys.size() < target) begin
    req = random_request(8'd17);
    req.commit = 1'b1;
    present_keys.push_back(req);
    send_queue.push_back(req);
  end
  drain(50);
  figure($sformatf("fill to 85%%: %0d creations, %0d failed", status_count[RESULT_CREATED],
                   status_count[RESULT_FULL]));
  if (status_count[RESULT_FULL] != 0) fail("creation failed below 85% occupancy");

  failed_before = int'(status_count[RESULT_FULL]);
  target = ENTRIES * 90 / 100;
  while (model.occupancy() < target) begin
    req = random_request(8'd17);
    req.commit = 1'b1;
    present_keys.push_back(req);
    send({req});
    drain(0);
  end
  figure($sformatf("fill to 90%%: %0d failed", status_count[RESULT_FULL] - failed_before));

  // each step deletes a random present key and creates a new one
  churn = (ENTRIES >= 16384) ? 4000 : 1500;
  void'($value$plusargs("CHURN=%d", churn));
  failed_before = int'(status_count[RESULT_FULL]);
  for (int n = 0; n < churn; n++) begin
    int pick;
    pick = $urandom_range(0, present_keys.size() - 1);
    command = key_command(OPCODE_DELETE, present_keys[pick]);
    present_keys.delete(pick);
    run_command(command);
    req = random_request(8'd17);
    req.commit = 1'b1;
    present_keys.push_back(req);
    send_queue.push_back(req);
    while (send_queue.size() > 0 || inflight.size() > 0) @(negedge vif.clk);
  end
  failed = int'(status_count[RESULT_FULL]) - failed_before;
  figure($sformatf("churn at 90%%: %0d creations, %0d failed (%.3f%%), occupancy %0d of %0d", churn,
                   failed, 100.0 * failed / churn, model.occupancy(), ENTRIES));
  if (failed * 1000 >= churn) fail("0.1% or more of the creations failed at 90% occupancy");
  drain();
  check_counters();
endtask

// one tcp flow at line rate in a bank whose other entries expire, and a command every 256 cycles
task test_line_rate_aging();
  cza_ct_req_t filler[$], batch[$];
  cza_ct_req_t flow_req;
  int bank, id, ticks;
  tb_command command;
  aging_sweep = 1'b1;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  set_tick_period(256 * ROWS);
  set_timeout(10, 1);

  flow_req = with_flags(connection(7, 1'b0, 8'd6), 1'b0, 1'b1, 1'b0, 1'b0, 1'b1);
  bank = bank_of(flow_req);
  send({flow_req});
  id = 1000;
  while (filler.size() < ROWS * 3) begin
    cza_ct_req_t req;
    req = with_flags(connection(id++, 1'b0, 8'd17), 0, 0, 0, 0, 1);
    if (bank_of(req) == bank) filler.push_back(req);
  end
  send(filler);
  drain(20);

  // three ticks of the flow; the filler entries expire in the second
  flow_req.commit = 1'b0;
  ticks = 3;
  measure_start();
  fork
    for (int n = 0; n < ticks * 256 * ROWS; n++) begin
      cza_ct_req_t req;
      req = (n % 2) ? flip(flow_req) : flow_req;
      send_queue.push_back(req);
      if (send_queue.size() > 16) @(negedge vif.clk);
    end
    for (int n = 0; n < ticks * ROWS; n++) begin
      int pick;
      pick = $urandom_range(0, filler.size() - 1);
      command = key_command(OPCODE_LOOKUP, filler[pick]);
      fork
        send_command(command);
      join_none
      wait_cycles(256);
    end
  join
  measure_stop("tcp flow during expiry and commands", 0.95, 0);
  drain();
  figure($sformatf("filler entries expired: %0d of %0d", model.count["expired"], filler.size()));
  if (model.count["expired"] != filler.size()) fail("not every filler entry expired");
  check_counters();
endtask

// every idle entry expires no earlier than its timeout and no later than two ticks after it
task test_aging();
  int period;
  longint last_tick[string];
  longint last_cycle[string];
  cza_ct_req_t batch[$];
  real lifetime_min, lifetime_max;
  int timeouts[6] = '{1, 2, 3, 1, 2, 3};
  int classes[6] = '{10, 11, 12, 1, 4, 14};
  logic [7:0] protocols[6] = '{8'd17, 8'd17, 8'd1, 8'd6, 8'd6, 8'd47};
  int id;
  aging_sweep = 1'b1;
  log_expiries = 1'b1;
  keep_results = 1'b1;
  period = 256 * ROWS;
  set_control(1'b1, 1'b1, 1'b1, 1'b1);
  foreach (classes[i]) set_timeout(classes[i], timeouts[i]);
  set_tick_period(period);

  // entries created in three ticks, at different phases of each; some refreshed later
  id = 0;
  for (int round = 0; round < 3; round++) begin
    wait_cycles(period / 3 + $urandom_range(0, period / 2));
    batch.delete();
    for (int n = 0; n < 40; n++) begin
      cza_ct_req_t req;
      int kind;
      kind = id % 6;
      req = connection(id, 1'b0, protocols[kind], 16'(round));
      if (kind == 3) req = with_flags(req, 1, 0, 0, 0, 1);
      else if (kind == 4) req = with_flags(req, 0, 1, 0, 0, 1);
      else req = with_flags(req, 0, 0, 0, 0, 1);
      batch.push_back(req);
      if (kind == 1) batch.push_back(with_flags(flip(req), 0, 0, 0, 0, 0));
      id++;
    end
    foreach (batch[i]) begin
      send({batch[i]});
      last_tick[$sformatf("%h", m_canonical(batch[i]))] = model.tick_at(cycle);
      last_cycle[$sformatf("%h", m_canonical(batch[i]))] = cycle;
    end
  end

  // wait for the last expiry: three ticks of timeout and two of slack
  wait_cycles(6 * period);
  drain();

  lifetime_min = 1.0e9;
  lifetime_max = 0.0;
  foreach (expiry_log[i]) begin
    string name;
    int limit;
    real lifetime;
    name = $sformatf("%h", expiry_log[i].key);
    if (!last_tick.exists(name)) begin
      fail($sformatf("expiry of an unknown key %s", name));
      continue;
    end
    limit = model.timeout[m_timeout_class(expiry_log[i].key.protocol, int'(expiry_log[i].state))];
    lifetime = real'(expiry_cycle[i] - last_cycle[name]) / real'(period);
    if (lifetime - limit < lifetime_min) lifetime_min = lifetime - limit;
    if (lifetime - limit > lifetime_max) lifetime_max = lifetime - limit;
    if (expiry_tick[i] != last_tick[name] + limit + 1) begin
      fail($sformatf("entry last seen in tick %0d with timeout %0d expired in tick %0d", last_tick[name],
                     limit, expiry_tick[i]));
    end
    if (lifetime < limit || lifetime > limit + 2) begin
      fail($sformatf("entry lived %.3f ticks with timeout %0d", lifetime, limit));
    end
  end
  figure($sformatf("expiries: %0d of %0d entries; lifetime minus timeout from %.3f to %.3f tick periods",
                   expiry_log.size(), id, lifetime_min, lifetime_max));
  if (expiry_log.size() != id) fail("not every idle entry expired with its event");
  check_counters();
endtask

// hash matrix that takes the bank from port_lo[3:0], row0 from port_hi[7:0] and row1 from
// port_hi[15:8]
function void latency_matrix(ref m_matrix_t matrix);
  foreach (matrix[i]) matrix[i] = '0;
  for (int b = 0; b < 8; b++) begin
    matrix[b] = 22'(1 << (4 + b));
    matrix[8 + b] = 22'(1 << (13 + b));
  end
  for (int b = 0; b < 4; b++) matrix[16 + b] = 22'(1 << b);
endfunction

function cza_ct_req_t latency_key(int id, int bank, int row0, int row1, logic [7:0] protocol = 8'd47,
                                  logic [15:0] zone = 16'h0);
  cza_ct_req_t req;
  req = '0;
  req.zone = zone;
  req.protocol = protocol;
  req.src_addr = 128'(id + 1);
  req.dst_addr = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
  req.src_port = 16'((id << 4) | bank);
  req.dst_port = 16'(row0 | (row1 << 8));
  req.mark = 32'(id);
  return with_flags(req, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
endfunction

// rows a to a + 3 of bank 0, laid out so that eight creations in the bucket pair (a, a) each
// take three steps. The residents of way 0 lead through row a + 1 of way 1 and row a + 2 of
// way 0 to the free row a + 3 of way 1, and those of way 1 the same way to row a + 3 of
// way 0. Both rows a + 3 hold entries of zone 7 while the others are filled, so that every
// entry takes its own way, and a flush of zone 7 then empties them.
function void chain_requests(int a, ref cza_ct_req_t batch[$], ref int id);
  int rows[2][6] = '{'{a + 2, a + 3, a + 2, a + 1, a, a + 1}, '{a + 3, a + 2, a + 1, a + 2, a + 1, a}};
  repeat (8) batch.push_back(latency_key(id++, 0, a + 3, a + 3, 8'd47, 16'h7));
  for (int step = 0; step < 6; step++) begin
    repeat (4) batch.push_back(latency_key(id++, 0, rows[0][step], rows[1][step]));
  end
endfunction

function cza_ct_req_t chain_creation(int a, ref int id);
  return latency_key(id++, 0, a, a);
endfunction

// 48 creations in the four chains from first, opening with eight three-step creations in each
function void chain_burst(int chain_row[$], int first, bit three_step, ref cza_ct_req_t batch[$],
                          ref int id);
  batch.delete();
  if (three_step) begin
    for (int n = 0; n < 32; n++) batch.push_back(chain_creation(chain_row[first + n / 8], id));
  end
  while (batch.size() < 48) batch.push_back(chain_creation(chain_row[first + batch.size() % 4], id));
endfunction

// latency bound at the build's requests in flight, with and without a command since no
// request was last in flight
function int latency_bound(bit commands);
  int slot, work;
  slot = commands ? 45 : 17;
  work = 40 + 32 * (INFLIGHT - 1) + 2 * slot;
  return (64 * work + 64 - slot - 1) / (64 - slot);
endfunction

function void latency_clear();
  worst_latency = '{-1, -1};
endfunction

function void latency_check(string phase);
  string runs[2] = '{"no command", "commands outstanding"};
  for (int run = 0; run < 2; run++) begin
    int bank, row0, row1;
    if (worst_latency[run] < 0) continue;
    rows_of(worst_packet[run].req, bank, row0, row1);
    figure($sformatf("%s, %s: worst latency %0d cycles, bound %0d; request accepted in cycle %0d behind %0d in flight, taken in cycle %0d, bank %0d rows %0d and %0d, mark %h, %s",
                     phase, runs[run], worst_latency[run],
                     latency_bound(run), worst_packet[run].accepted, worst_packet[run].ahead, worst_taken[run],
                     bank, row0, row1, worst_packet[run].req.mark, worst_result[run].status.name()));
    if (worst_latency[run] > latency_bound(run)) begin
      fail($sformatf("%s: a result %0d cycles after acceptance, bound %0d", phase, worst_latency[run],
                     latency_bound(run)));
    end
  end
endfunction

// requests of bank 0 at line rate; returns when every one has its result
task latency_burst(cza_ct_req_t requests[$]);
  foreach (requests[i]) send_queue.push_back(requests[i]);
  while (send_queue.size() > 0 || inflight.size() > 0) @(negedge vif.clk);
endtask

// bank 0 kept busy with creations that relocate in three steps or search in vain, first with
// inserts in every maintenance slot and a zone flush, then in the scan pass that expires the
// rest of the bank, with the event port held back
task test_worst_latency();
  m_matrix_t matrix;
  cza_ct_req_t batch[$];
  cza_ct_req_t req;
  ct_model trial;
  cza_ct_result_t expected;
  tb_command command;
  int id, chains, expiring_rows, full_row, inserts, flush_at, bursts, three_before;
  logic [31:0] expired, drops;
  int chain_row[$];
  longint phase_start, phase_end;
  bit commands_done;
  aging_sweep = 1'b1;
  chains = 12;
  expiring_rows = ROWS - 4 * chains - 1;
  full_row = expiring_rows;
  for (int c = 0; c < chains; c++) chain_row.push_back(full_row + 1 + 4 * c);
  if (INFLIGHT == 64 && (latency_bound(1'b0) != 2846 || latency_bound(1'b1) != 7229)) begin
    fail($sformatf("latency bounds %0d and %0d, expected 2846 and 7229", latency_bound(1'b0), latency_bound(1'b1)));
  end
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  latency_matrix(matrix);
  write_matrix(matrix);

  // chains, a full row pair for inserts, entries of zone 9 in the other banks and udp entries
  // in every other row pair of bank 0
  id = 0;
  foreach (chain_row[c]) chain_requests(chain_row[c], batch, id);
  repeat (8) batch.push_back(latency_key(id++, 0, full_row, full_row));
  for (int bank = 1; bank < BANKS; bank++) begin
    repeat (16) batch.push_back(latency_key(id++, bank, $urandom_range(0, ROWS - 1), $urandom_range(0, ROWS - 1),
                                            8'd47, 16'h9));
  end
  for (int row = 0; row < expiring_rows; row++) begin
    repeat (8) batch.push_back(latency_key(id++, 0, row, row, 8'd17));
  end
  send(batch);
  drain(0);
  run_command(plain_command(OPCODE_FLUSH, {32'h0007_0001}));
  drain(0);
  if (status_count[RESULT_FULL] != 0) fail($sformatf("%0d creations failed while the chains were built",
                                                     status_count[RESULT_FULL]));
  trial = model.clone();
  void'(trial.apply_packet(chain_creation(chain_row[0], id), '{cycle, cycle}, '0, expected));
  if (trial.path_third < 0) fail("a creation in the first chain does not take three steps");
  trial = null;
  set_timeout(10, 0);
  set_tick_period(256 * ROWS);

  // commands: three-step inserts of chains 4 to 7, then inserts that find no path, with a
  // flush of zone 9 in between; bursts of chains 0 to 3 and of their full buckets meanwhile
  latency_clear();
  three_before = int'(model.count["three_steps"]);
  inserts = 48;
  flush_at = 36;
  commands_done = 1'b0;
  event_ready_percent = 50;
  fork
    begin
      for (int n = 0; n < inserts; n++) begin
        while (outstanding.size() >= 3) @(negedge vif.clk);
        if (n == flush_at) begin
          command = plain_command(OPCODE_FLUSH, {32'h0009_0001});
          send_command(command);
          while (outstanding.size() >= 3) @(negedge vif.clk);
        end
        if (n < 32) req = chain_creation(chain_row[4 + n / 8], id);
        else req = latency_key(id++, 0, full_row, full_row);
        send_command(key_command(OPCODE_INSERT, req, {32'h0000_000a, req.mark}));
      end
      while (outstanding.size() > 0) @(negedge vif.clk);
      commands_done = 1'b1;
    end
    begin
      for (int burst = 0; !commands_done; burst++) begin
        chain_burst(chain_row, 0, burst == 0, batch, id);
        latency_burst(batch);
      end
    end
  join
  drain();
  figure($sformatf("commands: %0d three-step creations and inserts, %0d packets FULL, %0d commands, zone flush answered %0d cycles after its last word",
                   model.count["three_steps"] - three_before, status_count[RESULT_FULL], next_tag - 1,
                   command.answered - command.written));
  latency_check("commands");

  // scan: from the start of tick 1, which expires the udp entries, bursts of chains 8 to 11 and
  // of their full buckets with the event port held in the gaps and ready in 5 % of cycles
  // otherwise, so that the scan's row pairs wait for event room while the queue is empty
  wait_until(model.tick_start(1) + 16);
  latency_clear();
  three_before = int'(model.count["three_steps"]);
  phase_start = cycle;
  phase_end = phase_start + 64 * expiring_rows + 1000;
  event_ready_percent = 5;
  bursts = 0;
  while (cycle < phase_end || bursts < 3) begin
    chain_burst(chain_row, 8, bursts == 0, batch, id);
    latency_burst(batch);
    event_hold = 1'b1;
    wait_cycles(200);
    event_hold = 1'b0;
    bursts++;
  end
  reg_read(REG_EXPIRED, expired);
  reg_read(REG_EXPIRE_DROPS, drops);
  figure($sformatf("scan: %0d bursts in %0d cycles, %0d three-step creations, %0d of %0d entries expired, %0d expiry events dropped",
                   bursts, cycle - phase_start, model.count["three_steps"] - three_before, expired,
                   8 * expiring_rows, drops));
  latency_check("scan");
  event_ready_percent = 100;
  wait_until(model.pass_end(1) + 400);
  drain();
  check_counters();
  if (model.count["expired"] != 8 * expiring_rows) fail("not every udp entry expired");
endtask
