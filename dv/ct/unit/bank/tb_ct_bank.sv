module tb_ct_bank
  import cza_ct_pkg::*;
  import cza_ct_model_pkg::*;
  import tb_ct_bank_ref_pkg::*;
#(
  parameter int ROWS = 64
) ();

  localparam string NAME = "tb_ct_bank";
  localparam int BANKS = 8;
  localparam int BANK_INDEX = 3;
  localparam int QUEUE_DEPTH = 8;
  localparam int MAX_CYCLES = 3000000;
  localparam int STALL_LIMIT = 4000;

  function automatic cza_ct_cfg_t bench_config();
    cza_ct_cfg_t value;
    value = CT_CFG_SHIPPED;
    value.banks = BANKS;
    value.rows = ROWS;
    return value;
  endfunction

  localparam cza_ct_cfg_t CFG = bench_config();
  localparam int RESULT_DEPTH = int'(CFG.result_fifo_depth);
  localparam int EVENT_DEPTH = int'(CFG.event_buffer_depth);
  localparam int RESULT_FREE_W = ct_clog2(CFG.result_fifo_depth + 1);
  localparam int EVENT_FREE_W = ct_clog2(CFG.event_buffer_depth + 1);
  localparam int OCCUPANCY_W = ct_clog2(WAYS * CFG.rows * SLOTS + 1);
  localparam int SLOTS_IN_BANK = WAYS * ROWS * SLOTS;

  typedef struct {
    cza_ct_req_t req;
    cza_ct_packet_t packet;
  } packet_item_t;

  typedef enum int {
    OP_NONE,
    OP_PACKET,
    OP_SCAN,
    OP_COMMAND
  } op_kind_e;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic packet_valid = 1'b0;
  cza_ct_packet_t packet = '0;
  logic packet_pop;
  logic maint_allow = 1'b0;
  logic maint_issue;
  logic scan_valid = 1'b0;
  logic [ROW_W-1:0] scan_row = '0;
  logic scan_ready;
  logic cmd_valid = 1'b0;
  cza_ct_maint_req_t cmd = '0;
  logic cmd_ready;
  logic cmd_rsp_valid;
  cza_ct_maint_rsp_t cmd_rsp;
  logic result_valid;
  cza_ct_bank_result_t result;
  logic [RESULT_FREE_W-1:0] result_free = '0;
  logic event_valid;
  cza_ct_event_t event_data;
  logic [EVENT_FREE_W-1:0] event_free = '0;
  logic [TICK_W-1:0] tick = '0;
  cza_ct_timeouts_t timeouts = TIMEOUTS_RESET;
  logic loose = 1'b0;
  cza_ct_flush_t flush = '0;
  logic init_busy;
  logic [ROW_W:0] init_row;
  logic [OCCUPANCY_W-1:0] occupancy;
  cza_ct_bank_counts_t counts;
  logic flush_removed;
  logic busy;

  cza_ct_bank #(
    .CFG(CFG),
    .BANK_INDEX(BANK_INDEX)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .packet_valid_i(packet_valid),
    .packet_i(packet),
    .packet_pop_o(packet_pop),
    .maint_allow_i(maint_allow),
    .maint_issue_o(maint_issue),
    .scan_valid_i(scan_valid),
    .scan_row_i(scan_row),
    .scan_ready_o(scan_ready),
    .cmd_valid_i(cmd_valid),
    .cmd_i(cmd),
    .cmd_ready_o(cmd_ready),
    .cmd_rsp_valid_o(cmd_rsp_valid),
    .cmd_rsp_o(cmd_rsp),
    .result_valid_o(result_valid),
    .result_o(result),
    .result_free_i(result_free),
    .event_valid_o(event_valid),
    .event_o(event_data),
    .event_free_i(event_free),
    .tick_i(tick),
    .timeouts_i(timeouts),
    .loose_i(loose),
    .flush_i(flush),
    .init_busy_o(init_busy),
    .init_row_o(init_row),
    .occupancy_o(occupancy),
    .counts_o(counts),
    .flush_removed_o(flush_removed),
    .busy_o(busy)
  );

  // bench state
  logic [63:0] rng_state = 64'h2545_f491_4f6c_dd1d;
  int now = 0;
  int failures = 0;
  string first_failure = "";
  logic finished = 1'b0;
  string test_name = "";

  `include "cza_unit_common.svh"

  ct_bank_ref reference;
  longint tick_value = 0;
  int rows = ROWS;

  // stimulus
  packet_item_t packet_backlog[$];
  packet_item_t queue[$];
  int packet_rate = 100;
  logic [SEQ_W-1:0] next_seq = '0;
  int scan_backlog[$];
  int scan_rate = 100;
  cza_ct_maint_req_t cmd_backlog[$];
  int cmd_rate = 100;
  logic cmd_wait = 1'b1;
  int cmd_outstanding = 0;
  logic scan_taken_last = 1'b0;
  logic cmd_taken_last = 1'b0;

  // sinks
  int result_depth = RESULT_DEPTH;
  int result_count = 0;
  int result_drain = 100;
  logic result_pop = 1'b0;
  int event_count = 0;
  int event_drain = 100;
  logic event_pop = 1'b0;

  // expectations
  cza_ct_bank_result_t expected_results[$];
  expected_rsp_t expected_rsps[$];
  cza_ct_maint_req_t rsp_ops[$];
  expected_event_t expected_events[$];
  int op_count = 0;

  // maintenance slot of the dispatcher
  logic token = 1'b1;
  int token_wait = 0;
  int last_busy_issue = -1000;
  op_kind_e last_maint_kind = OP_NONE;
  logic last_maint_contested = 1'b0;

  // observed totals
  longint seen_counts[string];
  longint flush_removed_seen = 0;
  longint results_seen = 0;
  longint events_seen = 0;
  longint events_dropped = 0;
  longint rsps_seen = 0;
  longint maint_issues = 0;
  longint busy_maint_issues = 0;
  int last_progress = 0;
  int result_cycles[$];
  logic record_results = 1'b0;

  // initialisation walk
  int init_started = -1;
  int init_ended = -1;
  int init_last_row = 0;
  logic init_seen = 1'b0;

  // read-back of a sweep
  cza_ct_key_t swept_keys[$];
  logic sweeping = 1'b0;

  cza_ct_req_t flows[$];
  int wanted_found = 0;
  logic trace = 1'b0;

  // clock and cycle loop
  initial begin
    forever begin
      #5 clk = ~clk;
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      now++;
      #1;
      drive();
      #4;
      sample();
      if (!finished && now > MAX_CYCLES) begin
        fail($sformatf("watchdog, %0d cycles", now));
        finish_test();
      end
      if (!finished && pending() && now - last_progress > STALL_LIMIT) begin
        fail($sformatf("watchdog, no progress for %0d cycles, %0d packets queued, %0d results, %0d responses, %0d events expected",
                       STALL_LIMIT, queue.size() + packet_backlog.size(), expected_results.size(),
                       expected_rsps.size(), expected_events.size()));
        finish_test();
      end
    end
  end

  function automatic logic pending();
    return packet_backlog.size() + queue.size() + scan_backlog.size() + cmd_backlog.size()
           + expected_results.size() + expected_rsps.size() + expected_events.size() > 0;
  endfunction

  // inputs, one cycle
  function automatic void drive();
    if (!rst_n) begin
      packet_valid = 1'b0;
      scan_valid = 1'b0;
      cmd_valid = 1'b0;
      maint_allow = 1'b0;
      result_free = RESULT_FREE_W'(result_depth);
      event_free = EVENT_FREE_W'(EVENT_DEPTH);
      return;
    end

    // the dispatcher pushes at most one packet per cycle
    if (packet_backlog.size() > 0 && queue.size() < QUEUE_DEPTH && below(100) < packet_rate) begin
      queue.push_back(packet_backlog.pop_front());
    end
    packet_valid = queue.size() > 0;
    packet = packet_valid ? queue[0].packet : cza_ct_packet_t'({random32(), random32()});
    maint_allow = !packet_valid || token;

    // an offer is held until it is taken
    if (scan_taken_last) scan_valid = 1'b0;
    if (cmd_taken_last) cmd_valid = 1'b0;
    scan_taken_last = 1'b0;
    cmd_taken_last = 1'b0;
    if (!scan_valid) begin
      scan_valid = scan_backlog.size() > 0 && below(100) < scan_rate;
      scan_row = scan_valid ? ROW_W'(scan_backlog[0]) : ROW_W'(random32());
    end
    if (!cmd_valid) begin
      cmd_valid = cmd_backlog.size() > 0 && below(100) < cmd_rate && !(cmd_wait && cmd_outstanding > 0);
      cmd = cmd_valid ? cmd_backlog[0] : '0;
    end

    result_free = RESULT_FREE_W'(result_depth - result_count);
    result_pop = result_count > 0 && below(100) < result_drain;
    event_free = EVENT_FREE_W'(EVENT_DEPTH - event_count);
    event_pop = event_count > 0 && below(100) < event_drain;
  endfunction

  function automatic void sample();
    logic packet_taken, scan_taken, cmd_taken;
    if (!rst_n) begin
      if (packet_pop || maint_issue || scan_ready || cmd_ready || cmd_rsp_valid || result_valid
          || event_valid || flush_removed || (|counts)) begin
        fail("an output handshake or pulse is asserted in reset");
      end
      return;
    end
    check_init();

    packet_taken = packet_valid && packet_pop;
    scan_taken = scan_valid && scan_ready;
    cmd_taken = cmd_valid && cmd_ready;
    if (packet_pop && !packet_valid) fail("packet pop with an empty queue");
    if (init_busy && (packet_pop || scan_ready || cmd_ready)) begin
      fail("operation issued during the initialisation walk");
    end
    check_maintenance(scan_taken, cmd_taken);
    if (packet_taken + scan_taken + cmd_taken > 1) begin
      fail($sformatf("%0d operations issued in one cycle", packet_taken + scan_taken + cmd_taken));
    end

    if (packet_taken) apply_packet();
    if (scan_taken) apply_scan();
    if (cmd_taken) apply_command();

    if (result_valid) check_result();
    if (cmd_rsp_valid) check_response();
    if (event_valid) check_event();
    foreach (seen_counts[name]) begin
      case (name)
        "packet": seen_counts[name] += counts.packet;
        "hits": seen_counts[name] += counts.hit;
        "created": seen_counts[name] += counts.created;
        "full": seen_counts[name] += counts.full;
        "invalid": seen_counts[name] += counts.invalid;
        "misses": seen_counts[name] += counts.miss;
        default: seen_counts[name] += counts.expired;
      endcase
    end
    flush_removed_seen += flush_removed;

    if (result_pop) result_count--;
    if (event_pop) event_count--;
    if (packet_taken || scan_taken || cmd_taken || result_valid || cmd_rsp_valid || event_valid) begin
      last_progress = now;
    end
  endfunction

  function automatic void check_init();
    if (init_busy) begin
      if (!init_seen) begin
        init_seen = 1'b1;
        init_started = now;
        init_last_row = 0;
      end
      if (int'(init_row) < init_last_row) begin
        fail($sformatf("init progress went back from %0d to %0d", init_last_row, init_row));
      end
      if (int'(init_row) > ROWS) fail($sformatf("init progress %0d past %0d rows", init_row, ROWS));
      init_last_row = int'(init_row);
    end else if (init_seen && init_ended < 0) begin
      init_ended = now;
      if (int'(init_row) != ROWS) begin
        fail($sformatf("init progress reads %0d after the walk, %0d expected", init_row, ROWS));
      end
    end
  endfunction

  function automatic void check_maintenance(logic scan_taken, logic cmd_taken);
    logic contested;
    if (maint_issue && !maint_allow) fail("maintenance issue without a slot");
    if (maint_issue != (scan_taken || cmd_taken)) begin
      fail($sformatf("maintenance issue %0d with scan %0d and command %0d taken", maint_issue,
                     scan_taken, cmd_taken));
    end
    if (maint_issue) begin
      maint_issues++;
      if (packet_valid) begin
        busy_maint_issues++;
        if (now - last_busy_issue < MAINT_INTERVAL) begin
          fail($sformatf("maintenance issues %0d cycles apart with packets waiting",
                         now - last_busy_issue));
        end
        last_busy_issue = now;
      end
      // an idle-time scan may wait for event room, so only guaranteed slots must alternate
      contested = scan_valid && cmd_valid && packet_valid;
      if (contested && last_maint_contested
          && last_maint_kind == (scan_taken ? OP_SCAN : OP_COMMAND)) begin
        fail("scan and command operations both waiting did not alternate");
      end
      last_maint_kind = scan_taken ? OP_SCAN : OP_COMMAND;
      last_maint_contested = contested;
      token = token && !packet_valid;
      token_wait = 1;
    end else if (!token) begin
      if (token_wait == MAINT_INTERVAL - 1) token = 1'b1;
      token_wait++;
    end
  endfunction

  function automatic void take_events(logic idle_scan);
    foreach (reference.events[i]) begin
      expected_events.push_back('{ev: reference.events[i], op: op_count, idle_scan: idle_scan});
    end
    op_count++;
  endfunction

  function automatic void apply_packet();
    packet_item_t item;
    cza_ct_bank_result_t expected;
    item = queue.pop_front();
    expected.seq = item.packet.seq;
    expected.result = reference.packet(now, item.req);
    expected_results.push_back(expected);
    if (trace) begin
      $display("TRACE %0d packet seq %0d tick %0d key %h %s", now, expected.seq, tick, item.packet.key[63:0],
               result_text(expected.result));
    end
    take_events(1'b0);
  endfunction

  function automatic void apply_scan();
    reference.scan(now, int'(scan_row));
    if (trace) $display("TRACE %0d scan row %0d tick %0d", now, scan_row, tick);
    if (scan_backlog.size() > 0) void'(scan_backlog.pop_front());
    take_events(!packet_valid);
    scan_taken_last = 1'b1;
  endfunction

  function automatic void apply_command();
    expected_rsps.push_back(reference.command(now, cmd));
    if (trace) begin
      $display("TRACE %0d command %s tick %0d key %h row %0d way %0d slot %0d status %s handle %h", now,
               cmd.op.name(), tick, cmd.key[63:0], cmd.row0, cmd.way, cmd.slot,
               expected_rsps[$].rsp.status.name(), expected_rsps[$].rsp.handle);
    end
    rsp_ops.push_back(cmd);
    if (cmd_backlog.size() > 0) void'(cmd_backlog.pop_front());
    cmd_outstanding++;
    take_events(1'b0);
    cmd_taken_last = 1'b1;
  endfunction

  function automatic void check_result();
    cza_ct_bank_result_t expected;
    results_seen++;
    if (record_results) result_cycles.push_back(now);
    if (result_count >= result_depth) begin
      fail($sformatf("result pushed into a full result FIFO of %0d entries", result_depth));
    end else begin
      result_count++;
    end
    if (expected_results.size() == 0) begin
      fail($sformatf("result with seq %0d and no packet issued", result.seq));
      return;
    end
    expected = expected_results.pop_front();
    if (result != expected) begin
      fail($sformatf("result seq %0d %s, expected seq %0d %s", result.seq, result_text(result.result),
                     expected.seq, result_text(expected.result)));
    end
  endfunction

  function automatic string result_text(cza_ct_result_t value);
    return $sformatf("%s reply %0d handle %h state %0d est %0d mark %h", value.status.name(),
                     value.reply, value.handle, value.state, value.established, value.mark);
  endfunction

  function automatic string entry_text(cza_ct_entry_t value);
    return $sformatf("valid %0d key %h orient %0d alt %0d state %0d est %0d seen %0d mark %h",
                     value.valid, value.key, value.orientation, value.alternate, value.state,
                     value.established, value.last_seen, value.mark);
  endfunction

  function automatic logic entry_matches(cza_ct_entry_t seen, expected_rsp_t expected);
    cza_ct_entry_t a, b;
    a = seen;
    b = expected.rsp.entry;
    if (expected.seen_lo != expected.seen_hi && b.valid) begin
      if (longint'(16'(a.last_seen - 16'(expected.seen_lo))) > expected.seen_hi - expected.seen_lo) begin
        return 1'b0;
      end
      a.last_seen = '0;
      b.last_seen = '0;
    end
    return a == b;
  endfunction

  function automatic void check_response();
    expected_rsp_t expected;
    cza_ct_maint_req_t op;
    rsps_seen++;
    if (expected_rsps.size() == 0) begin
      fail("command response with no command issued");
      return;
    end
    expected = expected_rsps.pop_front();
    op = rsp_ops.pop_front();
    cmd_outstanding--;
    if (cmd_rsp.status != expected.rsp.status) begin
      fail($sformatf("%s response status %s, expected %s", op.op.name(), cmd_rsp.status.name(),
                     expected.rsp.status.name()));
      return;
    end
    if (expected.check_handle && cmd_rsp.handle != expected.rsp.handle) begin
      fail($sformatf("%s response handle %h, expected %h", op.op.name(), cmd_rsp.handle,
                     expected.rsp.handle));
    end
    if (expected.check_entry && !entry_matches(cmd_rsp.entry, expected)) begin
      fail($sformatf("%s of %h entry %s, expected %s", op.op.name(), expected.rsp.handle,
                     entry_text(cmd_rsp.entry), entry_text(expected.rsp.entry)));
    end
    if (expected.check_removed && cmd_rsp.removed != expected.rsp.removed) begin
      fail($sformatf("flush of row %0d removed %0d, expected %0d", op.row0, cmd_rsp.removed,
                     expected.rsp.removed));
    end
    if (sweeping && op.op == MAINT_READ && cmd_rsp.entry.valid) begin
      foreach (swept_keys[i]) begin
        if (swept_keys[i] == cmd_rsp.entry.key) begin
          fail($sformatf("key %h read in two slots, the second %h", cmd_rsp.entry.key, cmd_rsp.handle));
        end
      end
      swept_keys.push_back(cmd_rsp.entry.key);
    end
  endfunction

  function automatic void check_event();
    int found;
    logic dropped;
    events_seen++;
    dropped = event_count >= EVENT_DEPTH;
    if (dropped) begin
      events_dropped++;
    end else begin
      event_count++;
    end
    if (expected_events.size() == 0) begin
      fail($sformatf("%s event of handle %h with none expected", event_data.kind.name(),
                     event_data.handle));
      return;
    end

    // the order among the events of one operation is free
    found = -1;
    foreach (expected_events[i]) begin
      if (expected_events[i].op != expected_events[0].op) break;
      if (expected_events[i].ev == event_data) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("event %s handle %h key %h state %0d mark %h, expected %s handle %h key %h state %0d mark %h",
                     event_data.kind.name(), event_data.handle, event_data.key, event_data.state,
                     event_data.mark, expected_events[0].ev.kind.name(), expected_events[0].ev.handle,
                     expected_events[0].ev.key, expected_events[0].ev.state,
                     expected_events[0].ev.mark));
      expected_events.delete(0);
      return;
    end
    if (dropped && expected_events[found].idle_scan) begin
      fail($sformatf("expiry event of handle %h from a scan issued with an empty queue found the event buffer full",
                     event_data.handle));
    end
    expected_events.delete(found);
  endfunction

  function automatic void finish_test();
    if (finished) return;
    finished = 1'b1;
    report_kinds();
    if (failures == 0) begin
      $display("TEST PASS %s %s rows %0d", NAME, test_name, ROWS);
    end else begin
      $display("TEST FAIL %s %s rows %0d: %0d errors, first %s", NAME, test_name, ROWS, failures,
               first_failure);
    end
    $finish;
  endfunction

  `include "tb_ct_bank_tests.svh"

  // interface properties
  issue_slot_a: assert property (@(posedge clk) disable iff (!rst_n)
    maint_issue |-> maint_allow);
  pop_valid_a: assert property (@(posedge clk) disable iff (!rst_n)
    packet_pop |-> packet_valid);
  known_outputs_a: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({packet_pop, maint_issue, scan_ready, cmd_ready, cmd_rsp_valid, result_valid,
                 event_valid, init_busy, busy, flush_removed, counts}));

endmodule
