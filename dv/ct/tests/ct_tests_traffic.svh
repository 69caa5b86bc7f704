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
