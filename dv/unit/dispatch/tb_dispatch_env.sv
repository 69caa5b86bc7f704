module tb_dispatch_env
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  parameter string NAME = "shipped",
  parameter logic [63:0] SEED = 64'h2545_f491_4f6c_dd1d
) ();

  localparam int TUPLES = int'(CFG.tuples);
  localparam int BANKS = int'(CFG.banks);
  localparam int HALF = BANKS / 2;
  localparam int ROWS = int'(CFG.rows);
  localparam int DEPTH = int'(CFG.queue_depth);
  localparam int INTERVAL = int'(CFG.update_interval);
  localparam int CREDITS = 8;
  localparam int FRONT_DELAY = 6;
  localparam int SEQS = 1 << SEQ_W;
  localparam int MAX_CYCLES = 400000;
  localparam int STALL_LIMIT = 3000;

  typedef enum int {
    KEYS_MIXED,
    KEYS_EMPTY,
    KEYS_SPREAD,
    KEYS_SINGLE,
    KEYS_DENSE,
    KEYS_FULL
  } key_mode_e;

  typedef enum int {
    ROOM_HIGH,
    ROOM_RANDOM,
    ROOM_STALLS
  } room_mode_e;

  typedef struct packed {
    int index;
    int arrival;
    cza_key_tag_t tag;
    logic [BANKS-1:0] mask;
    logic [BANKS-1:0][7:0] counts;
  } key_record_t;

  typedef struct packed {
    int ready;
    cza_key_tag_t tag;
    logic [TUPLES-1:0] positive;
    cza_bucket_pair_t [TUPLES-1:0] buckets;
  } front_record_t;

  typedef struct packed {
    int key_index;
    cza_probe_t probe;
  } probe_record_t;

  typedef struct packed {
    int accepted;
    cza_bank_req_t request;
  } update_record_t;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  cza_key_tag_t in_tag = '0;
  logic [TUPLES-1:0] in_positive = '0;
  cza_bucket_pair_t [TUPLES-1:0] in_buckets = '0;
  cza_tuple_cfg_t [TUPLES-1:0] tuple_cfg = '0;
  logic key_done;
  logic dispatch_valid;
  logic [SEQ_W-1:0] dispatch_seq;
  logic [BANKS-1:0] dispatch_mask;
  logic [BANKS-1:0] probe_valid;
  cza_probe_t [BANKS-1:0] probe;
  logic [BANKS-1:0] bank_room = '0;
  logic [BANKS-1:0] room_before = '0;
  logic [BANKS-1:0] update_valid;
  cza_bank_req_t [BANKS-1:0] update;
  logic [BANKS-1:0] update_req_valid = '0;
  cza_bank_req_t [BANKS-1:0] update_req = '0;
  logic [BANKS-1:0] update_req_ready;

  cza_bank_dispatch #(
    .CFG(CFG)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .in_valid_i(in_valid),
    .in_tag_i(in_tag),
    .in_positive_i(in_positive),
    .in_buckets_i(in_buckets),
    .tuple_cfg_i(tuple_cfg),
    .key_done_o(key_done),
    .dispatch_valid_o(dispatch_valid),
    .dispatch_seq_o(dispatch_seq),
    .dispatch_mask_o(dispatch_mask),
    .probe_valid_o(probe_valid),
    .probe_o(probe),
    .bank_room_i(bank_room),
    .update_valid_o(update_valid),
    .update_o(update),
    .update_req_valid_i(update_req_valid),
    .update_req_i(update_req),
    .update_req_ready_o(update_req_ready)
  );

  // bench state
  logic [63:0] rng_state = SEED;
  int now = 0;
  int failures = 0;
  string first_failure = "";
  logic finished = 1'b0;

  key_mode_e key_mode = KEYS_MIXED;
  room_mode_e room_mode = ROOM_HIGH;
  int key_target = 0;
  int key_rate = 100;
  int update_rate = 0;
  int front_delay = 0;

  int accepted = 0;
  int presented = 0;
  int done_count = 0;
  int last_done = 0;
  int last_progress = 0;
  int empty_latency = 1000;
  int probe_total = 0;
  int update_total = 0;
  int max_update_slack = 0;
  key_record_t pending_keys[$];
  front_record_t front_line[$];
  int done_time[$];
  int arrival_time[$];
  probe_record_t bank_expected[BANKS][$];
  update_record_t update_expected[BANKS][$];
  int issued[BANKS];
  int done_probes[BANKS];
  int last_update[BANKS];
  int request_since[BANKS];
  int stall_left[BANKS];
  logic [BANKS-1:0] request_pending = '0;

  `include "cza_unit_common.svh"

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int i = 0; i < 32; i++) begin
      bits[i*32+:32] = random32();
    end
    return bits;
  endfunction

  function automatic cza_bank_req_t random_request();
    cza_bank_req_t request;
    request = ($bits(cza_bank_req_t))'(random_bits());
    request.op = cza_bank_op_e'(below(5));
    return request;
  endfunction

  function automatic cza_tuple_cfg_t random_tuple_cfg();
    cza_tuple_cfg_t value;
    value.src_len = 8'(below(129));
    value.dst_len = 8'(below(129));
    value.src_port_len = 5'(below(17));
    value.dst_port_len = 5'(below(17));
    value.protocol_match = below(2) == 1;
    return value;
  endfunction

  // key stimulus
  function automatic front_record_t build_key();
    front_record_t record;
    key_mode_e mode;
    int pick;
    int tuple;
    mode = key_mode;
    if (mode == KEYS_MIXED) begin
      pick = below(100);
      if (pick < 10) begin
        mode = KEYS_EMPTY;
      end else if (pick < 40) begin
        mode = KEYS_SINGLE;
      end else if (pick < 95) begin
        mode = KEYS_DENSE;
      end else begin
        mode = KEYS_FULL;
      end
    end
    record.ready = now + front_delay;
    record.tag.seq = SEQ_W'(accepted % SEQS);
    record.tag.generation = below(2) == 1;
    record.tag.key = KEY_W'(random_bits());
    for (int t = 0; t < TUPLES; t++) begin
      record.buckets[t].left.bank = BANK_W'(below(HALF));
      record.buckets[t].left.row = ROW_W'(below(ROWS));
      record.buckets[t].right.bank = BANK_W'(HALF + below(HALF));
      record.buckets[t].right.row = ROW_W'(below(ROWS));
    end
    record.positive = '0;
    case (mode)
      KEYS_SPREAD: begin
        tuple = accepted % TUPLES;
        record.positive[tuple] = 1'b1;
        record.buckets[tuple].left.bank = BANK_W'(accepted % HALF);
        record.buckets[tuple].right.bank = BANK_W'(HALF + accepted % HALF);
      end
      KEYS_SINGLE: begin
        record.positive[below(TUPLES)] = 1'b1;
      end
      KEYS_DENSE: begin
        pick = (below(2) == 0) ? 8 : 2;
        for (int t = 0; t < TUPLES; t++) begin
          record.positive[t] = below(pick) == 0;
        end
      end
      KEYS_FULL: begin
        record.positive = '1;
      end
      default: begin
      end
    endcase
    return record;
  endfunction

  function automatic void present(input front_record_t record);
    key_record_t key;
    logic [BANKS-1:0][7:0] remaining;
    int bank;
    cza_probe_t expected;
    if (record.ready != now) begin
      fail($sformatf("bench front line presented seq %0d late", record.tag.seq));
    end
    in_valid = 1'b1;
    in_tag = record.tag;
    in_positive = record.positive;
    in_buckets = record.buckets;
    key.index = presented;
    key.arrival = now;
    key.tag = record.tag;
    key.mask = '0;
    key.counts = '0;
    for (int t = 0; t < TUPLES; t++) begin
      if (record.positive[t]) begin
        key.counts[record.buckets[t].left.bank] += 8'd1;
        key.counts[record.buckets[t].right.bank] += 8'd1;
        key.mask[int'(record.buckets[t].left.bank)] = 1'b1;
        key.mask[int'(record.buckets[t].right.bank)] = 1'b1;
      end
    end
    remaining = key.counts;
    for (int t = 0; t < TUPLES; t++) begin
      if (record.positive[t]) begin
        for (int side = 0; side < 2; side++) begin
          bank = side == 0 ? int'(record.buckets[t].left.bank) : int'(record.buckets[t].right.bank);
          remaining[bank] -= 8'd1;
          expected.seq = record.tag.seq;
          expected.generation = record.tag.generation;
          expected.last = remaining[bank] == 8'd0;
          expected.tuple = TUPLE_W'(t);
          expected.tuple_cfg = tuple_cfg[t];
          expected.row = side == 0 ? record.buckets[t].left.row : record.buckets[t].right.row;
          expected.key = record.tag.key;
          bank_expected[bank].push_back('{key_index: presented, probe: expected});
        end
      end
    end
    pending_keys.push_back(key);
    arrival_time.push_back(now);
    presented++;
  endfunction

  // drive one cycle
  function automatic void drive();
    front_record_t record;
    if (accepted < key_target && accepted - done_count < CREDITS && below(100) < key_rate) begin
      front_line.push_back(build_key());
      accepted++;
    end
    in_valid = 1'b0;
    in_tag = ($bits(cza_key_tag_t))'(random_bits());
    in_positive = TUPLES'(random32());
    if (front_line.size() > 0 && front_line[0].ready <= now) begin
      record = front_line.pop_front();
      present(record);
    end

    room_before = bank_room;
    for (int b = 0; b < BANKS; b++) begin
      case (room_mode)
        ROOM_HIGH: bank_room[b] = 1'b1;
        ROOM_RANDOM: bank_room[b] = below(100) < 70;
        default: begin
          if (stall_left[b] > 0) begin
            stall_left[b]--;
            bank_room[b] = 1'b0;
          end else if (below(100) < 3) begin
            stall_left[b] = 1 + below(60);
            bank_room[b] = 1'b0;
          end else begin
            bank_room[b] = below(100) < 90;
          end
        end
      endcase
    end

    for (int b = 0; b < BANKS; b++) begin
      if (!request_pending[b] && below(1000) < update_rate) begin
        request_pending[b] = 1'b1;
        request_since[b] = now;
        update_req[b] = random_request();
      end
    end
    update_req_valid = request_pending;
  endfunction

  function automatic string probe_text(input cza_probe_t value);
    return $sformatf("seq %0d gen %0d last %0d tuple %0d row %0d cfg %h key %h", value.seq,
                     value.generation, value.last, value.tuple, value.row, value.tuple_cfg,
                     value.key);
  endfunction

  // probe against the bank model
  function automatic void check_probe(input int bank, input cza_probe_t seen);
    probe_record_t head;
    int found;
    // room in one cycle lets the queue head leave; the probe reaches the bank one cycle later
    if (!room_before[bank]) begin
      fail($sformatf("bank %0d probe seq %0d issued without bank_room_i in the cycle before",
                     bank, seen.seq));
    end
    if (update_valid[bank]) begin
      fail($sformatf("bank %0d probe and update issued together", bank));
    end
    if (bank_expected[bank].size() == 0) begin
      fail($sformatf("bank %0d unexpected probe seq %0d tuple %0d", bank, seen.seq, seen.tuple));
      return;
    end
    head = bank_expected[bank][0];
    if (seen == head.probe) begin
      void'(bank_expected[bank].pop_front());
      return;
    end
    found = -1;
    for (int i = 0; i < bank_expected[bank].size(); i++) begin
      if (found < 0 && bank_expected[bank][i].probe == seen) begin
        found = i;
      end
    end
    if (found >= 0 && bank_expected[bank][found].key_index == head.key_index) begin
      fail($sformatf("bank %0d probe order within seq %0d: expected tuple %0d, seen tuple %0d",
                     bank, seen.seq, head.probe.tuple, seen.tuple));
      bank_expected[bank].delete(found);
    end else if (found >= 0) begin
      fail($sformatf("bank %0d key order: expected seq %0d tuple %0d, seen seq %0d tuple %0d",
                     bank, head.probe.seq, head.probe.tuple, seen.seq, seen.tuple));
      bank_expected[bank].delete(found);
    end else begin
      fail($sformatf("bank %0d probe mismatch: expected %s, seen %s", bank,
                     probe_text(head.probe), probe_text(seen)));
      void'(bank_expected[bank].pop_front());
    end
  endfunction

  function automatic void check_update(input int bank);
    update_record_t head;
    int slack;
    if (update_expected[bank].size() == 0) begin
      fail($sformatf("bank %0d update issued with no request", bank));
      return;
    end
    head = update_expected[bank].pop_front();
    if (update[bank] != head.request) begin
      fail($sformatf("bank %0d update changed: expected %h, seen %h", bank, head.request,
                     update[bank]));
    end
    if (last_update[bank] >= 0 && now - last_update[bank] < INTERVAL) begin
      fail($sformatf("bank %0d updates %0d cycles apart", bank, now - last_update[bank]));
    end
    if (last_update[bank] >= 0 && last_update[bank] + INTERVAL > head.accepted) begin
      slack = now - (last_update[bank] + INTERVAL);
    end else begin
      slack = now - head.accepted;
    end
    if (slack > max_update_slack) begin
      max_update_slack = slack;
    end
    if (slack > 2) begin
      fail($sformatf("bank %0d update issued %0d cycles after its window opened", bank, slack));
    end
    last_update[bank] = now;
    update_total++;
  endfunction

  function automatic void check_done();
    key_record_t key;
    int bound;
    if (pending_keys.size() == 0) begin
      fail($sformatf("key_done_o seq %0d with no key in the dispatcher", dispatch_seq));
      return;
    end
    key = pending_keys.pop_front();
    if (key.index != done_count) begin
      fail($sformatf("bench key record %0d out of step with done count %0d", key.index,
                     done_count));
    end
    if (dispatch_seq != key.tag.seq) begin
      fail($sformatf("dispatch seq %0d, expected %0d", dispatch_seq, key.tag.seq));
    end
    if (dispatch_mask != key.mask) begin
      fail($sformatf("seq %0d dispatch mask %h, expected %h", key.tag.seq, dispatch_mask,
                     key.mask));
    end
    if (key.mask == '0) begin
      bound = key.arrival + empty_latency;
      if (done_count > 0 && last_done + 1 > bound) begin
        bound = last_done + 1;
      end
      if (now > bound) begin
        fail($sformatf("seq %0d with no positive took until cycle %0d, bound %0d", key.tag.seq,
                       now, bound));
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      done_probes[b] += int'(key.counts[b]);
    end
    done_time.push_back(now);
    last_done = now;
    done_count++;
  endfunction

  // sample one cycle
  function automatic void sample();
    if (key_done != dispatch_valid) begin
      fail("key_done_o and dispatch_valid_o differ");
    end

    for (int b = 0; b < BANKS; b++) begin
      if (update_req_valid[b] && update_req_ready[b]) begin
        update_expected[b].push_back('{accepted: now, request: update_req[b]});
        request_pending[b] = 1'b0;
      end
      if (update_valid[b]) begin
        check_update(b);
        last_progress = now;
      end
      if (update_expected[b].size() > 1) begin
        fail($sformatf("bank %0d holds %0d update accesses", b, update_expected[b].size()));
      end
      if (request_pending[b] && now - request_since[b] > 3 * INTERVAL + 8) begin
        fail($sformatf("bank %0d update request waited %0d cycles", b, now - request_since[b]));
        request_since[b] = now;
      end
    end

    for (int b = 0; b < BANKS; b++) begin
      if (probe_valid[b]) begin
        check_probe(b, probe[b]);
        issued[b]++;
        probe_total++;
        last_progress = now;
      end
    end

    if (key_done) begin
      check_done();
      last_progress = now;
    end

    for (int b = 0; b < BANKS; b++) begin
      if (done_probes[b] - issued[b] > DEPTH) begin
        fail($sformatf("bank %0d queue would hold %0d probes", b, done_probes[b] - issued[b]));
        done_probes[b] = issued[b] + DEPTH;
      end
    end
  endfunction

  function automatic logic busy();
    logic result;
    result = accepted < key_target || done_count < accepted || front_line.size() > 0;
    for (int b = 0; b < BANKS; b++) begin
      result |= bank_expected[b].size() > 0;
      if (update_rate == 0) begin
        result |= update_expected[b].size() > 0 || request_pending[b];
      end
    end
    return result;
  endfunction

  // clock and cycle loop
  initial begin
    forever begin
      #5 clk = ~clk;
    end
  end

  initial begin
    for (int b = 0; b < BANKS; b++) begin
      issued[b] = 0;
      done_probes[b] = 0;
      last_update[b] = -1;
      request_since[b] = 0;
      stall_left[b] = 0;
    end
    forever begin
      @(posedge clk);
      now++;
      #1;
      if (rst_n && !finished) begin
        drive();
      end
      #4;
      if (rst_n && !finished) begin
        sample();
        if (now > MAX_CYCLES || (busy() && now - last_progress > STALL_LIMIT)) begin
          fail($sformatf("watchdog, %0d keys accepted, %0d done", accepted, done_count));
          report_kinds();
          finished = 1'b1;
        end
      end
    end
  end

  // phases
  task automatic run_keys(input int count);
    key_target = accepted + count;
    last_progress = now;
    while (!finished && busy()) begin
      @(posedge clk);
    end
  endtask

  task automatic measure(input string label, input int count, input logic strict);
    int start;
    int cycles;
    start = done_count;
    run_keys(count);
    if (finished) begin
      return;
    end
    cycles = done_time[start+count-1] - done_time[start];
    $display("%s: %s throughput %0d keys in %0d cycles, %0.3f keys per cycle", NAME, label,
             count - 1, cycles, real'(count - 1) / real'(cycles));
    if (strict && real'(count - 1) / real'(cycles) < 0.99) begin
      fail($sformatf("%s throughput %0d keys in %0d cycles", label, count - 1, cycles));
    end
  endtask

  initial begin
    for (int t = 0; t < TUPLES; t++) begin
      tuple_cfg[t] = random_tuple_cfg();
    end
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // idle dispatcher, keys with no positive tuple
    key_mode = KEYS_EMPTY;
    room_mode = ROOM_RANDOM;
    run_keys(1);
    if (done_time.size() == 1) begin
      empty_latency = done_time[0] - arrival_time[0];
      $display("%s: key with no positive done %0d cycles after arrival", NAME, empty_latency);
      if (empty_latency > 2) begin
        fail($sformatf("key with no positive took %0d cycles on an idle dispatcher",
                       empty_latency));
      end
    end
    run_keys(16);

    // random traffic with updates
    key_mode = KEYS_MIXED;
    room_mode = ROOM_RANDOM;
    update_rate = 30;
    key_rate = 80;
    run_keys(1500);
    room_mode = ROOM_STALLS;
    key_rate = 100;
    run_keys(1500);
    key_mode = KEYS_FULL;
    room_mode = ROOM_RANDOM;
    update_rate = 400;
    run_keys(100);
    key_mode = KEYS_SINGLE;
    room_mode = ROOM_HIGH;
    update_rate = 1000;
    run_keys(400);

    // line rate
    update_rate = 0;
    room_mode = ROOM_HIGH;
    key_rate = 100;
    key_mode = KEYS_SPREAD;
    measure("spread buckets", 1000, 1'b1);
    key_mode = KEYS_SINGLE;
    measure("random buckets", 1000, 1'b1);
    key_mode = KEYS_SPREAD;
    front_delay = FRONT_DELAY;
    measure("spread buckets behind a 6-cycle front", 1000, 1'b0);
    front_delay = 0;

    repeat (20) @(posedge clk);
    $display("%s: %0d keys, %0d probes, %0d update accesses, update issue slack at most %0d",
             NAME, done_count, probe_total, update_total, max_update_slack);
    report_kinds();
    finished = 1'b1;
  end

endmodule
