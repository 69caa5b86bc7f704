  // waits, changes are made 2 time units after the clock edge
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic wait_issued();
    while (!finished && (packet_backlog.size() + queue.size() + scan_backlog.size()
                         + cmd_backlog.size() > 0 || (scan_valid && !scan_taken_last)
                         || (cmd_valid && !cmd_taken_last))) begin
      cycles(1);
    end
  endtask

  task automatic wait_quiet();
    int since;
    wait_issued();
    since = now;
    while (!finished && (pending() || cmd_outstanding > 0 || busy)) begin
      if (now - since > STALL_LIMIT) begin
        fail($sformatf("bank still busy %0d cycles after its last operation", STALL_LIMIT));
        finish_test();
      end
      cycles(1);
    end
    cycles(4);
  endtask

  // bench state after a reset
  function automatic void clear_bench();
    static string names[] = '{"packet", "hits", "created", "full", "invalid", "misses", "expired"};
    packet_backlog.delete();
    queue.delete();
    scan_backlog.delete();
    cmd_backlog.delete();
    expected_results.delete();
    expected_rsps.delete();
    rsp_ops.delete();
    expected_events.delete();
    cmd_outstanding = 0;
    result_count = 0;
    event_count = 0;
    token = 1'b1;
    token_wait = 0;
    last_busy_issue = -1000;
    last_maint_contested = 1'b0;
    scan_valid = 1'b0;
    cmd_valid = 1'b0;
    scan_taken_last = 1'b0;
    cmd_taken_last = 1'b0;
    flush = '0;
    foreach (names[i]) seen_counts[names[i]] = 0;
    flush_removed_seen = 0;
    swept_keys.delete();
  endfunction

  task automatic reset_bank(input int hold, input int preload = 0);
    int waited;
    rst_n = 1'b0;
    clear_bench();
    reference.restart(tick_value);
    reference.set_timeouts(timeouts);
    reference.model.loose = loose;
    reference.flush_active = 1'b0;
    tick = TICK_W'(tick_value);
    init_seen = 1'b0;
    init_ended = -1;
    for (int i = 0; i < preload; i++) packet_backlog.push_back(random_packet());
    cycles(hold);
    rst_n = 1'b1;
    last_progress = now;
    waited = 0;
    while (!finished && init_ended < 0 && waited < 4 * rows + 100) begin
      cycles(1);
      waited++;
    end
    if (!init_seen) begin
      fail("init_busy_o never rose after reset");
    end else if (init_ended < 0) begin
      fail($sformatf("initialisation walk still busy after %0d cycles", waited));
    end else if (init_ended - init_started < rows || init_ended - init_started > rows + 8) begin
      fail($sformatf("initialisation walk took %0d cycles for %0d rows", init_ended - init_started, rows));
    end
  endtask

  // settings are changed while the bank is quiet, so that every operation sees one value. The
  // model learns a change under traffic a few cycles ahead of the bank, because it applies
  // an operation at its issue and the bank may sample the tick up to slack cycles later
  task automatic set_tick(input longint value, input logic under_traffic = 1'b0);
    int lead;
    lead = under_traffic ? reference.slack : 0;
    if (trace) $display("TRACE %0d tick %0d in %0d cycles", now, value, lead);
    reference.set_tick(now + lead, value);
    if (lead > 0) cycles(lead);
    tick_value = value;
    tick = TICK_W'(value);
  endtask

  function automatic void set_timeouts(input cza_ct_timeouts_t value);
    timeouts = value;
    reference.set_timeouts(value);
  endfunction

  function automatic void set_loose(input logic value);
    loose = value;
    reference.model.loose = value;
  endfunction

  function automatic void set_flush(input logic active, input logic zone_only, input logic [ZONE_W-1:0] zone);
    flush.active = active;
    flush.zone_only = zone_only;
    flush.zone = zone;
    reference.flush_active = active;
    reference.flush_zone_only = zone_only;
    reference.flush_zone = zone;
  endfunction

  function automatic cza_ct_timeouts_t short_timeouts(input int tcp, input int udp, input int other);
    cza_ct_timeouts_t value;
    value = '0;
    for (int c = 1; c <= 9; c++) value[c] = TICK_W'(tcp + c % 3);
    value[10] = TICK_W'(udp);
    value[11] = TICK_W'(udp + 1);
    value[12] = TICK_W'(other);
    value[13] = TICK_W'(other);
    value[14] = TICK_W'(other + 1);
    value[15] = TICK_W'(other + 2);
    return value;
  endfunction

  // flows and packets
  function automatic cza_ct_req_t random_flow(input int zones = 4, input int protocol_mix = 0);
    cza_ct_req_t req;
    logic [31:0] word;
    int bank, row0, row1, pick;
    forever begin
      req = '0;
      word = random32();
      req.zone = ZONE_W'(below(zones));
      req.family = word[0];
      pick = protocol_mix > 0 ? protocol_mix : below(100);
      if (pick < 50) req.protocol = PROTOCOL_TCP;
      else if (pick < 75) req.protocol = PROTOCOL_UDP;
      else if (pick < 85) req.protocol = PROTOCOL_ICMP;
      else if (pick < 90) req.protocol = PROTOCOL_ICMPV6;
      else req.protocol = 8'(47 + below(3));
      req.src_addr = {random32(), random32(), random32(), random32()};
      req.dst_addr = {random32(), random32(), random32(), random32()};
      if (!req.family) begin
        req.src_addr[127:32] = {80'h0, 16'hffff};
        req.dst_addr[127:32] = {80'h0, 16'hffff};
      end
      req.src_port = 16'(random32());
      req.dst_port = 16'(random32());
      reference.model.locate(m_canonical(req), bank, row0, row1);
      if (bank == BANK_INDEX) return req;
    end
  endfunction

  function automatic logic flow_rows(input cza_ct_req_t req, output int row0, output int row1);
    int bank;
    reference.model.locate(m_canonical(req), bank, row0, row1);
    return bank == BANK_INDEX;
  endfunction

  function automatic cza_ct_flags_t random_flags();
    int pick;
    cza_ct_flags_t flags;
    pick = below(100);
    flags = '0;
    if (pick < 25) flags.syn = 1'b1;
    else if (pick < 40) {flags.syn, flags.ack} = 2'b11;
    else if (pick < 65) flags.ack = 1'b1;
    else if (pick < 75) {flags.fin, flags.ack} = 2'b11;
    else if (pick < 80) flags.rst = 1'b1;
    else if (pick < 85) flags = '0;
    else flags = cza_ct_flags_t'(random32());
    return flags;
  endfunction

  function automatic packet_item_t make_packet(input cza_ct_req_t flow, input logic reverse,
                                               input cza_ct_flags_t flags, input logic commit);
    packet_item_t item;
    cza_ct_req_t req;
    int bank, row0, row1;
    req = flow;
    if (reverse) begin
      req.src_addr = flow.dst_addr;
      req.dst_addr = flow.src_addr;
      req.src_port = flow.dst_port;
      req.dst_port = flow.src_port;
    end
    req.flags = flags;
    req.commit = commit;
    req.mark = random32();
    item.req = req;
    reference.model.locate(m_canonical(req), bank, row0, row1);
    item.packet = '0;
    item.packet.seq = next_seq;
    item.packet.key = m_canonical(req);
    item.packet.swapped = m_swapped(req);
    item.packet.flags = flags;
    item.packet.commit = commit;
    item.packet.mark = req.mark;
    item.packet.bank = BANK_W'(bank);
    item.packet.row0 = ROW_W'(row0);
    item.packet.row1 = ROW_W'(row1);
    next_seq++;
    return item;
  endfunction

  function automatic packet_item_t random_packet();
    cza_ct_req_t flow;
    flow = flows.size() > 0 ? flows[below(flows.size())] : random_flow();
    return make_packet(flow, below(2) == 1, random_flags(), below(100) < 75);
  endfunction

  function automatic packet_item_t create_packet(input cza_ct_req_t flow);
    cza_ct_flags_t flags;
    flags = '0;
    flags.syn = 1'b1;
    return make_packet(flow, 1'b0, flags, 1'b1);
  endfunction

  function automatic int flow_of_key(input cza_ct_key_t key);
    foreach (flows[i]) if (m_canonical(flows[i]) == key) return i;
    return -1;
  endfunction

  function automatic void add_flows(input int count, input int zones = 4, input int protocol_mix = 0);
    for (int i = 0; i < count; i++) flows.push_back(random_flow(zones, protocol_mix));
  endfunction

  // commands
  function automatic cza_ct_maint_req_t key_command(input cza_ct_maint_op_e op, input cza_ct_req_t flow);
    cza_ct_maint_req_t value;
    int bank, row0, row1;
    value = '0;
    value.op = op;
    value.key = m_canonical(flow);
    value.orientation = m_swapped(flow);
    reference.model.locate(value.key, bank, row0, row1);
    value.row0 = ROW_W'(row0);
    value.row1 = ROW_W'(row1);
    if (flow.protocol == PROTOCOL_TCP) value.state = cza_ct_state_e'(1 + below(9));
    else value.state = cza_ct_state_e'(10 + below(2));
    value.established = below(2) == 1;
    value.mark = random32();
    return value;
  endfunction

  function automatic cza_ct_maint_req_t read_command(input int way, input int row, input int slot);
    cza_ct_maint_req_t value;
    value = '0;
    value.op = MAINT_READ;
    value.way = way[0];
    value.row0 = ROW_W'(row);
    value.row1 = ROW_W'(row);
    value.slot = SLOT_W'(slot);
    return value;
  endfunction

  function automatic cza_ct_maint_req_t flush_command(input int row, input logic zone_only,
                                                      input logic [ZONE_W-1:0] zone);
    cza_ct_maint_req_t value;
    value = '0;
    value.op = MAINT_FLUSH_ROW;
    value.row0 = ROW_W'(row);
    value.row1 = ROW_W'(row);
    value.zone_only = zone_only;
    value.zone = zone;
    return value;
  endfunction

  function automatic cza_ct_maint_req_t random_command();
    int pick;
    cza_ct_req_t flow;
    pick = below(100);
    flow = (flows.size() > 0 && below(4) != 0) ? flows[below(flows.size())] : random_flow();
    if (pick < 30) return key_command(MAINT_INSERT, flow);
    if (pick < 45) return key_command(MAINT_DELETE, flow);
    if (pick < 65) return key_command(MAINT_LOOKUP, flow);
    if (pick < 80) return key_command(MAINT_SET_MARK, flow);
    return read_command(below(2), below(rows), below(SLOTS));
  endfunction

  function automatic void push_scan_pass();
    for (int r = 0; r < rows; r++) scan_backlog.push_back(r);
  endfunction

  // every slot read back, compared with the model and searched for a key held twice
  task automatic sweep();
    wait_quiet();
    swept_keys.delete();
    sweeping = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      for (int r = 0; r < rows; r++) begin
        for (int s = 0; s < SLOTS; s++) cmd_backlog.push_back(read_command(w, r, s));
      end
    end
    wait_quiet();
    sweeping = 1'b0;
    if (swept_keys.size() != reference.occupancy()) begin
      fail($sformatf("sweep read %0d entries, model holds %0d", swept_keys.size(), reference.occupancy()));
    end
  endtask

  task automatic final_checks();
    static string names[] = '{"packet", "hits", "created", "full", "invalid", "misses", "expired"};
    string model_name;
    wait_quiet();
    if (int'(occupancy) != reference.occupancy()) begin
      fail($sformatf("occupancy_o %0d, model %0d", occupancy, reference.occupancy()));
    end
    foreach (names[i]) begin
      model_name = names[i] == "packet" ? "packets" : names[i];
      if (seen_counts[names[i]] != reference.count(model_name)) begin
        fail($sformatf("counts_o.%s pulsed %0d times, model %0d", names[i], seen_counts[names[i]],
                       reference.count(model_name)));
      end
    end
    if (flush_removed_seen != reference.model.flush_removed) begin
      fail($sformatf("flush_removed_o pulsed %0d times, model %0d", flush_removed_seen,
                     reference.model.flush_removed));
    end
    $display("FIGURE %s rows %0d: %0d results, %0d responses, %0d events (%0d dropped), %0d maintenance issues (%0d with packets waiting), occupancy %0d",
             test_name, rows, results_seen, rsps_seen, events_seen, events_dropped, maint_issues,
             busy_maint_issues, occupancy);
    $display("FIGURE %s rows %0d: model hits %0d created %0d full %0d invalid %0d misses %0d expired %0d one-step %0d two-step %0d relocation expiries %0d flush removals %0d",
             test_name, rows, reference.count("hits"), reference.count("created"),
             reference.count("full"), reference.count("invalid"), reference.count("misses"),
             reference.count("expired"), reference.count("one_step"), reference.count("two_steps"),
             reference.relocation_expiries, reference.model.flush_removed);
  endtask

  // the sinks are emptied first, so a smaller depth never starts below its fill
  task automatic random_sinks();
    static int drains[] = '{100, 100, 70, 40, 10};
    result_drain = 100;
    event_drain = 100;
    while (!finished && (result_count > 0 || event_count > 0)) cycles(1);
    result_depth = 4 + below(RESULT_DEPTH - 3);
    result_drain = drains[below(drains.size())];
    event_drain = drains[below(drains.size())];
  endtask

  // traffic of a round: packets, commands and scan rows in one mix
  task automatic traffic(input int packets, input int commands, input int scans);
    for (int i = 0; i < packets; i++) packet_backlog.push_back(random_packet());
    for (int i = 0; i < commands; i++) cmd_backlog.push_back(random_command());
    for (int i = 0; i < scans; i++) scan_backlog.push_back(below(rows));
  endtask

  typedef enum int {
    WANT_ANY,
    WANT_MOVE,
    WANT_TWO_STEPS,
    WANT_EXPIRY,
    WANT_FLUSH
  } want_e;

  // a new flow whose creation would have the wanted effect, from a trial on a copy of the model
  function automatic cza_ct_req_t pick_flow(input want_e want, input int zones, input int protocol_mix,
                                            output cza_ct_key_t moved[$]);
    cza_ct_req_t flow;
    ct_bank_ref copy;
    logic hit;
    for (int attempt = 0; attempt < 150; attempt++) begin
      flow = random_flow(zones, protocol_mix);
      copy = reference.trial(now, create_packet(flow).req);
      reference.moved_keys(copy, moved);
      case (want)
        WANT_MOVE: hit = copy.count("one_step") + copy.count("two_steps") > reference.count("one_step") + reference.count("two_steps");
        WANT_TWO_STEPS: hit = copy.count("two_steps") > reference.count("two_steps");
        WANT_EXPIRY: hit = copy.relocation_expiries > reference.relocation_expiries;
        WANT_FLUSH: hit = copy.model.flush_removed > reference.model.flush_removed;
        default: hit = 1'b1;
      endcase
      if (hit) begin
        wanted_found++;
        return flow;
      end
    end
    return flow;
  endfunction

  // creation of new flows one by one, each followed by packets of the keys it moves
  task automatic create_flows(input int count, input int zones, input int protocol_mix,
                              input logic by_insert, inout int chased, input want_e want = WANT_ANY);
    cza_ct_req_t flow;
    cza_ct_key_t moved[$];
    int index;
    for (int i = 0; i < count && !finished; i++) begin
      wait_issued();
      flow = pick_flow(want, zones, protocol_mix, moved);
      flows.push_back(flow);
      if (by_insert) cmd_backlog.push_back(key_command(MAINT_INSERT, flow));
      else packet_backlog.push_back(create_packet(flow));
      foreach (moved[k]) begin
        index = flow_of_key(moved[k]);
        if (index < 0) continue;
        chased++;
        packet_backlog.push_back(make_packet(flows[index], below(2) == 1, random_flags(), 1'b1));
        packet_backlog.push_back(make_packet(flows[index], 1'b0, random_flags(), 1'b0));
      end
      if (below(3) == 0) packet_backlog.push_back(random_packet());
    end
  endtask

  // tests
  task automatic test_init();
    int first_pop;
    // packets wait in the queue through the walk
    reset_bank(3, 8);
    first_pop = -1;
    while (!finished && first_pop < 0 && now - init_ended < 100) begin
      if (packet_valid && packet_pop) first_pop = now;
      cycles(1);
    end
    if (first_pop < 0) fail("no packet issued within 100 cycles of the walk");
    $display("FIGURE init rows %0d: walk %0d cycles, first packet %0d cycles after it", rows,
             init_ended - init_started, first_pop - init_ended);
    traffic(200, 0, 0);
    sweep();

    // reset in the middle of the walk, then over a used table
    rst_n = 1'b0;
    cycles(2);
    init_seen = 1'b0;
    init_ended = -1;
    rst_n = 1'b1;
    cycles(rows / 2);
    reset_bank(2, 4);
    sweep();
    add_flows(40);
    traffic(400, 40, 0);
    wait_quiet();
    reset_bank(1);
    sweep();
    final_checks();
  endtask

  task automatic test_packets();
    add_flows(rows > 8 ? 160 : 40);
    for (int round = 0; round < 8 && !finished; round++) begin
      random_sinks();
      packet_rate = below(2) == 1 ? 100 : 60;
      set_loose(below(2) == 1);
      traffic(600, 0, 0);
      wait_quiet();
      if (round % 3 == 2) add_flows(20);
    end
    sweep();
    final_checks();
  endtask

  task automatic test_commands();
    set_timeouts(short_timeouts(4, 2, 3));
    add_flows(rows > 8 ? 120 : 30);
    for (int round = 0; round < 10 && !finished; round++) begin
      random_sinks();
      cmd_wait = below(3) != 0;
      set_loose(below(2) == 1);
      traffic(300, 60, rows / 2);
      wait_quiet();
      set_tick(tick_value + 1 + below(2));
      push_scan_pass();
      traffic(100, 20, 0);
      wait_quiet();
      if (round % 2 == 1) add_flows(15);
    end
    cmd_wait = 1'b1;
    sweep();
    final_checks();
  endtask

  task automatic test_maint();
    int pass_start, pass_cycles, worst;
    add_flows(24);
    result_drain = 100;
    event_drain = 100;
    // packets wait on every cycle while scans and commands compete for the slots
    worst = 0;
    for (int pass = 0; pass < 3 && !finished; pass++) begin
      for (int i = 0; i < 64 * rows * 3 + 2000; i++) packet_backlog.push_back(random_packet());
      for (int i = 0; i < rows + 4; i++) cmd_backlog.push_back(random_command());
      push_scan_pass();
      pass_start = now;
      while (!finished && scan_backlog.size() > 0) cycles(1);
      pass_cycles = now - pass_start;
      worst = pass_cycles > worst ? pass_cycles : worst;
      if (pass_cycles > 128 * rows + 64) begin
        fail($sformatf("scan pass of %0d rows took %0d cycles with packets waiting", rows, pass_cycles));
      end
      packet_backlog.delete();
      cmd_backlog.delete();
      wait_quiet();
    end
    $display("FIGURE maint rows %0d: scan pass with packets and commands waiting %0d cycles (limit %0d)",
             rows, worst, 128 * rows + 64);
    sweep();
    final_checks();
  endtask

  task automatic measure(input string label, input int count, input real limit);
    int first, cycles_taken;
    real rate;
    result_cycles.delete();
    record_results = 1'b1;
    while (!finished && result_cycles.size() < count + 200) cycles(1);
    record_results = 1'b0;
    if (finished) return;
    first = 100;
    cycles_taken = result_cycles[first + count] - result_cycles[first];
    rate = real'(count) / real'(cycles_taken);
    $display("FIGURE throughput rows %0d: %s %0d results in %0d cycles, %0.3f per cycle", rows,
             label, count, cycles_taken, rate);
    if (rate < limit) begin
      fail($sformatf("%s throughput %0.3f results per cycle, below %0.2f", label, rate, limit));
    end
  endtask

  task automatic chain(input cza_ct_req_t flow, input int count);
    cza_ct_flags_t flags;
    flags = '0;
    flags.ack = 1'b1;
    for (int i = 0; i < count; i++) packet_backlog.push_back(make_packet(flow, i % 2 == 1, flags, 1'b1));
  endtask

  task automatic test_throughput();
    cza_ct_req_t flow, other;
    cza_ct_flags_t flags;
    int row0, row1, other_row0, other_row1;
    result_depth = RESULT_DEPTH;
    result_drain = 100;
    event_drain = 100;
    packet_rate = 100;

    // udp chain with a scan row waiting at every slot
    flow = random_flow(4, 60);
    flows.push_back(flow);
    for (int p = 0; p < 40; p++) push_scan_pass();
    packet_backlog.push_back(create_packet(flow));
    chain(flow, 4600);
    measure("same-key udp chain with scans waiting", 4000, 0.95);
    wait_issued();
    wait_quiet();

    // established tcp chain with scans and commands waiting
    flow = random_flow(4, 10);
    flows.push_back(flow);
    flags = '0;
    flags.syn = 1'b1;
    packet_backlog.push_back(make_packet(flow, 1'b0, flags, 1'b1));
    flags.ack = 1'b1;
    packet_backlog.push_back(make_packet(flow, 1'b1, flags, 1'b1));
    flags.syn = 1'b0;
    packet_backlog.push_back(make_packet(flow, 1'b0, flags, 1'b1));
    for (int p = 0; p < 40; p++) push_scan_pass();
    other = random_flow(4, 60);
    void'(flow_rows(flow, row0, row1));
    while (!flow_rows(other, other_row0, other_row1) || other_row0 == row0 || other_row1 == row1) begin
      other = random_flow(4, 60);
    end
    for (int i = 0; i < 200; i++) cmd_backlog.push_back(key_command(MAINT_LOOKUP, other));
    chain(flow, 4600);
    measure("same-key tcp chain with scans and commands on other rows waiting", 4000, 0.95);
    scan_backlog.delete();
    cmd_backlog.delete();
    wait_quiet();

    // commands on the chain's own key wait for its write-backs, reported only
    for (int i = 0; i < 200; i++) cmd_backlog.push_back(key_command(MAINT_LOOKUP, flow));
    chain(flow, 4600);
    measure("same-key tcp chain with lookups of that key waiting", 4000, 0.0);
    cmd_backlog.delete();
    wait_quiet();

    // other keys, reported only
    add_flows(60);
    for (int i = 0; i < 3000; i++) packet_backlog.push_back(random_packet());
    measure("random keys", 2500, 0.0);
    wait_quiet();
    sweep();
    final_checks();
  endtask

  task automatic test_relocation();
    int chased;
    chased = 0;
    random_sinks();
    for (int round = 0; round < 6 && !finished; round++) begin
      create_flows(rows > 8 ? 600 : 20, 4, 0, round % 3 == 2, chased);
      create_flows(6, 4, 0, 1'b0, chased, WANT_MOVE);
      create_flows(6, 4, 0, round % 3 == 1, chased, WANT_TWO_STEPS);
      create_flows(4, 4, 0, 1'b0, chased);
      wait_quiet();
      traffic(200, 20, 0);
      wait_quiet();
      // deletions open room for the next round
      for (int i = 0; i < 12; i++) cmd_backlog.push_back(key_command(MAINT_DELETE, flows[below(flows.size())]));
      wait_quiet();
    end
    $display("FIGURE relocation rows %0d: %0d packets of moved keys queued behind their move, %0d creations found with the wanted effect",
             rows, chased, wanted_found);
    if (reference.count("one_step") == 0 || reference.count("two_steps") == 0 || reference.count("full") == 0) begin
      fail($sformatf("relocation cases not reached: one-step %0d two-step %0d full %0d",
                     reference.count("one_step"), reference.count("two_steps"), reference.count("full")));
    end
    sweep();
    final_checks();
  endtask

  task automatic test_relocation_aging();
    int chased;
    chased = 0;
    set_timeouts(short_timeouts(1000, 2, 3));
    random_sinks();
    for (int round = 0; round < 6 && !finished; round++) begin
      create_flows(rows > 8 ? 600 : 24, 4, 0, 1'b0, chased);
      wait_quiet();
      set_tick(tick_value + 4);
      create_flows(rows > 8 ? 200 : 12, 4, 0, round % 2 == 1, chased, WANT_EXPIRY);
      wait_quiet();
      if (round % 2 == 1) begin
        push_scan_pass();
        wait_quiet();
      end
    end
    if (reference.relocation_expiries == 0) fail("no entry expired on a relocation");
    sweep();
    final_checks();
  endtask

  task automatic test_relocation_flush();
    int chased;
    chased = 0;
    random_sinks();
    for (int round = 0; round < 6 && !finished; round++) begin
      create_flows(rows > 8 ? 400 : 14, 2, 0, 1'b0, chased);
      wait_quiet();

      // zone flush with relocations running beside it
      set_flush(1'b1, 1'b1, 1);
      create_flows(rows > 8 ? 100 : 6, 2, 0, 1'b0, chased, WANT_FLUSH);
      wait_quiet();
      if (round % 2 == 1) begin
        cmd_wait = 1'b0;
        for (int r = 0; r < rows; r++) cmd_backlog.push_back(flush_command(r, 1'b1, 1));
        create_flows(rows > 8 ? 100 : 6, 2, 0, 1'b0, chased, WANT_FLUSH);
        wait_quiet();
        cmd_wait = 1'b1;
      end
      set_flush(1'b0, 1'b0, 0);
      for (int i = 0; i < 10; i++) cmd_backlog.push_back(key_command(MAINT_DELETE, flows[below(flows.size())]));
      wait_quiet();
    end
    if (reference.model.flush_removed == 0) fail("no relocation removed an entry for the flush");
    sweep();

    // whole table
    set_flush(1'b1, 1'b0, 0);
    cmd_wait = 1'b0;
    for (int r = 0; r < rows; r++) cmd_backlog.push_back(flush_command(r, 1'b0, 0));
    wait_quiet();
    set_flush(1'b0, 1'b0, 0);
    cmd_wait = 1'b1;
    if (reference.occupancy() != 0) fail("model not empty after a flush of the table");
    sweep();
    final_checks();
  endtask

  task automatic test_events();
    int scans_before;
    set_timeouts(short_timeouts(1000, 1, 2));
    add_flows(rows > 8 ? 200 : 20, 4, 60);
    event_drain = 0;
    for (int i = 0; i < flows.size(); i++) packet_backlog.push_back(create_packet(flows[i]));
    wait_quiet();

    // a scan with the queue empty waits for room for eight expiries
    set_tick(tick_value + 3);
    push_scan_pass();
    scans_before = scan_backlog.size();
    cycles(400);
    if (event_count > EVENT_DEPTH - 8 && scan_backlog.size() != scans_before) begin
      fail($sformatf("%0d scan rows issued with the queue empty and %0d event entries free",
                     scans_before - scan_backlog.size(), EVENT_DEPTH - event_count));
    end
    event_drain = 30;
    wait_quiet();

    // with packets waiting the guaranteed slots go on, and their expiries may be dropped
    event_drain = 0;
    flows.delete();
    add_flows(rows > 8 ? 200 : 20, 4, 60);
    for (int i = 0; i < flows.size(); i++) packet_backlog.push_back(create_packet(flows[i]));
    wait_quiet();
    set_tick(tick_value + 3);
    push_scan_pass();
    for (int i = 0; i < 64 * rows + 500; i++) packet_backlog.push_back(random_packet());
    while (!finished && scan_backlog.size() > 0) cycles(1);
    event_drain = 100;
    packet_backlog.delete();
    wait_quiet();
    sweep();
    final_checks();
  endtask

  task automatic test_reset();
    int chased;
    cza_ct_req_t flow;
    cza_ct_key_t moved[$];
    add_flows(rows > 8 ? 100 : 24);
    set_timeouts(short_timeouts(4, 2, 3));

    // reset in the middle of traffic
    for (int round = 0; round < 5 && !finished; round++) begin
      random_sinks();
      traffic(500, 40, rows);
      cycles(50 + below(400));
      reset_bank(1 + below(4));
      sweep();
    end

    // reset in the middle of a relocation
    chased = 0;
    for (int round = 0; round < 4 && !finished; round++) begin
      create_flows(rows > 8 ? 600 : 28, 4, 0, 1'b0, chased);
      wait_quiet();
      flow = pick_flow(round % 2 == 1 ? WANT_TWO_STEPS : WANT_MOVE, 4, 0, moved);
      flows.push_back(flow);
      packet_backlog.push_back(create_packet(flow));
      while (!finished && !(packet_valid && packet_pop)) cycles(1);
      cycles(round);
      reset_bank(2);
      sweep();
    end
    traffic(300, 30, rows);
    sweep();
    final_checks();
  endtask

  // a few flows, so that packets, commands and scan rows meet on the same rows
  task automatic test_hazards();
    static int rates[] = '{100, 100, 50, 20};
    int row0, row1;
    cza_ct_req_t flow;
    set_timeouts(short_timeouts(3, 2, 2));
    for (int round = 0; round < 16 && !finished; round++) begin
      flows.delete();
      add_flows(rows > 8 ? 8 : 6);
      random_sinks();
      cmd_wait = below(2) == 1;
      packet_rate = rates[below(rates.size())];
      set_loose(below(2) == 1);
      if (round % 4 == 3) set_flush(1'b1, below(2) == 1, ZONE_W'(below(4)));
      for (int i = 0; i < 400; i++) begin
        packet_backlog.push_back(random_packet());
        if (below(6) == 0) cmd_backlog.push_back(random_command());
        if (flush.active && below(20) == 0) begin
          cmd_backlog.push_back(flush_command(below(rows), flush.zone_only, flush.zone));
        end
        if (below(8) == 0) begin
          flow = flows[below(flows.size())];
          void'(flow_rows(flow, row0, row1));
          scan_backlog.push_back(below(2) == 1 ? row1 : row0);
        end
      end
      wait_quiet();
      set_flush(1'b0, 1'b0, 0);
      if (round % 3 == 2) set_tick(tick_value + 2 + below(2));
    end
    packet_rate = 100;
    cmd_wait = 1'b1;
    sweep();
    final_checks();
  endtask

  // last-seen tick, refreshed by a valid hit only
  task automatic test_directed();
    cza_ct_req_t flow;
    cza_ct_flags_t flags;
    flow = random_flow(4, 10);
    flows.push_back(flow);
    packet_backlog.push_back(create_packet(flow));
    wait_quiet();

    set_tick(tick_value + 1);
    flags = '0;
    packet_backlog.push_back(make_packet(flow, 1'b0, flags, 1'b1));
    wait_quiet();
    cmd_backlog.push_back(key_command(MAINT_LOOKUP, flow));
    wait_quiet();
    flags.syn = 1'b1;
    packet_backlog.push_back(make_packet(flow, 1'b1, flags, 1'b1));
    wait_quiet();

    set_tick(tick_value + 1);
    cmd_backlog.push_back(key_command(MAINT_SET_MARK, flow));
    cmd_backlog.push_back(key_command(MAINT_INSERT, flow));
    cmd_backlog.push_back(key_command(MAINT_LOOKUP, flow));
    wait_quiet();

    set_tick(tick_value + 1);
    flags = '0;
    flags.syn = 1'b1;
    flags.ack = 1'b1;
    packet_backlog.push_back(make_packet(flow, 1'b1, flags, 1'b1));
    wait_quiet();
    cmd_backlog.push_back(key_command(MAINT_LOOKUP, flow));
    wait_quiet();
    final_checks();
  endtask

  task automatic test_wrap();
    tick_value = 65530;
    reset_bank(2);
    set_timeouts(short_timeouts(3, 2, 4));
    add_flows(rows > 8 ? 120 : 24);
    for (int round = 0; round < 10 && !finished; round++) begin
      random_sinks();
      traffic(250, 20, 0);
      wait_quiet();
      set_tick(tick_value + 1);
      push_scan_pass();
      wait_quiet();
    end

    // the tick moves under traffic, so a last-seen tick may be either of two
    set_timeouts(short_timeouts(60000, 60000, 60000));
    for (int round = 0; round < 10 && !finished; round++) begin
      traffic(200, 10, 0);
      cycles(20 + below(80));
      set_tick(tick_value + 1, 1'b1);
      wait_quiet();
    end
    sweep();
    final_checks();
  endtask

  initial begin
    logic [63:0] seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "packets";
    seed = 64'h9e37_79b9_7f4a_7c15;
    void'($value$plusargs("SEED=%h", seed));
    trace = $test$plusargs("TRACE");
    rng_state = seed ^ 64'(rows);
    reference = new(BANKS, rows, BANK_INDEX);
    repeat (3) @(posedge clk);
    #2;
    reset_bank(4);
    case (test_name)
      "init": test_init();
      "packets": test_packets();
      "commands": test_commands();
      "maint": test_maint();
      "throughput": test_throughput();
      "relocation": test_relocation();
      "relocation_aging": test_relocation_aging();
      "relocation_flush": test_relocation_flush();
      "events": test_events();
      "reset": test_reset();
      "wrap": test_wrap();
      "hazards": test_hazards();
      "directed": test_directed();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end
