module tb_reorder_env
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  parameter string NAME = "shipped",
  parameter logic [63:0] SEED = 64'h2545_f491_4f6c_dd1d
) ();

  localparam int BANKS = int'(CFG.banks);
  localparam int ENTRIES = int'(CFG.reorder_entries);
  localparam int SEQS = 1 << SEQ_W;
  localparam int MAX_CYCLES = 400000;
  localparam int STALL_LIMIT = 3000;

  typedef enum int {
    READY_HIGH,
    READY_RANDOM,
    READY_LOW,
    READY_BURSTS
  } ready_mode_e;

  typedef struct packed {
    int alloc_time;
    int default_time;
    int cam_plan;
    int cam_time;
    int dispatch_plan;
    int dispatch_time;
    int pop_time;
    logic [SEQ_W-1:0] seq;
    logic generation;
    cza_action_e default_action;
    cza_result_t cam_result;
    logic [BANKS-1:0] mask;
    cza_result_t expected;
  } key_record_t;

  typedef struct packed {
    int index;
    int ready;
    cza_bank_result_t result;
  } bank_entry_t;

  typedef struct packed {
    logic [BANKS-1:0] mask;
    int cam_delay;
    int dispatch_delay;
    int bank_delay;
  } plan_t;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic alloc = 1'b0;
  logic alloc_generation = 1'b0;
  logic [SEQ_W-1:0] alloc_seq;
  logic free;
  logic default_valid = 1'b0;
  logic [SEQ_W-1:0] default_seq = '0;
  cza_action_e default_action = ACTION_ALLOW;
  logic cam_valid = 1'b0;
  logic [SEQ_W-1:0] cam_seq = '0;
  cza_result_t cam_result = '0;
  logic dispatch_valid = 1'b0;
  logic [SEQ_W-1:0] dispatch_seq = '0;
  logic [BANKS-1:0] dispatch_mask = '0;
  logic [BANKS-1:0] bank_valid = '0;
  cza_bank_result_t [BANKS-1:0] bank_result = '0;
  logic [BANKS-1:0] bank_pop;
  logic result_valid;
  logic result_ready = 1'b0;
  cza_result_t result;
  logic emit;
  logic emit_generation;

  cza_reorder_resolve #(
    .CFG(CFG)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .alloc_i(alloc),
    .alloc_generation_i(alloc_generation),
    .alloc_seq_o(alloc_seq),
    .free_o(free),
    .default_valid_i(default_valid),
    .default_seq_i(default_seq),
    .default_action_i(default_action),
    .cam_valid_i(cam_valid),
    .cam_seq_i(cam_seq),
    .cam_result_i(cam_result),
    .dispatch_valid_i(dispatch_valid),
    .dispatch_seq_i(dispatch_seq),
    .dispatch_mask_i(dispatch_mask),
    .bank_valid_i(bank_valid),
    .bank_result_i(bank_result),
    .bank_pop_o(bank_pop),
    .result_valid_o(result_valid),
    .result_ready_i(result_ready),
    .result_o(result),
    .emit_o(emit),
    .emit_generation_o(emit_generation)
  );

  // bench state
  logic [63:0] rng_state = SEED;
  int now = 0;
  int failures = 0;
  string first_failure = "";
  logic finished = 1'b0;

  ready_mode_e ready_mode = READY_HIGH;
  int alloc_target = 0;
  int alloc_rate = 100;
  int ready_rate = 100;
  int empty_rate = 20;
  int mask_rate = 25;
  int cam_min = 1;
  int cam_max = 1;
  int dispatch_min = 1;
  int dispatch_max = 1;
  int bank_min = 2;
  int bank_max = 2;
  int burst_left = 0;

  int allocated = 0;
  int emitted = 0;
  int seq_base = 0;
  int last_cam_plan = 0;
  int last_dispatch_plan = 0;
  int last_progress = 0;
  int max_in_flight = 0;
  int refused = 0;
  logic holding = 1'b0;
  cza_result_t held = '0;
  key_record_t keys[$];
  plan_t plans[$];
  int default_queue[$];
  int cam_queue[$];
  int dispatch_queue[$];
  int nonempty_order[$];
  int emit_time[$];
  bank_entry_t bank_fifo[BANKS][$];

  `include "cza_unit_common.svh"

  function automatic int between(input int low, input int high);
    return low + below(high - low + 1);
  endfunction

  // equal priority and rule id always carry the same action
  function automatic cza_result_t random_result(input int hit_rate);
    cza_result_t value;
    value = '0;
    if (below(100) < hit_rate) begin
      value.hit = 1'b1;
      value.prio = below(4) == 0 ? PRIO_W'(random32()) : PRIO_W'(below(4));
      value.rule_id = below(4) == 0 ? RULE_W'(random32()) : RULE_W'(below(16));
      value.action = cza_action_e'((int'(value.prio) + int'(value.rule_id)) % 3);
    end else if (below(8) == 0) begin
      value = ($bits(cza_result_t))'(random32() ^ {random32(), 8'h00});
      value.hit = 1'b0;
    end
    return value;
  endfunction

  // allocate one key
  function automatic void allocate();
    key_record_t key;
    plan_t plan;
    cza_bank_result_t entry;
    cza_result_t best;
    int index;
    int delay;
    index = allocated;
    if (plans.size() > 0) begin
      plan = plans.pop_front();
    end else begin
      plan.mask = '0;
      if (below(100) >= empty_rate) begin
        for (int b = 0; b < BANKS; b++) begin
          plan.mask[b] = below(100) < mask_rate;
        end
      end
      plan.cam_delay = between(cam_min, cam_max);
      plan.dispatch_delay = between(dispatch_min, dispatch_max);
      plan.bank_delay = -1;
    end

    if (allocated == 0) begin
      seq_base = int'(alloc_seq);
    end
    key.seq = SEQ_W'((seq_base + index) % SEQS);
    if (alloc_seq != key.seq) begin
      fail($sformatf("alloc_seq_o %0d, expected %0d", alloc_seq, key.seq));
    end
    key.alloc_time = now;
    key.default_time = -1;
    key.cam_time = -1;
    key.dispatch_time = -1;
    key.pop_time = -1;
    key.generation = below(2) == 1;
    key.default_action = cza_action_e'(below(3));
    key.cam_result = random_result(30);
    key.mask = plan.mask;
    key.cam_plan = now + plan.cam_delay;
    if (key.cam_plan <= last_cam_plan) begin
      key.cam_plan = last_cam_plan + 1;
    end
    last_cam_plan = key.cam_plan;
    key.dispatch_plan = now + plan.dispatch_delay;
    if (key.dispatch_plan <= last_dispatch_plan) begin
      key.dispatch_plan = last_dispatch_plan + 1;
    end
    last_dispatch_plan = key.dispatch_plan;

    best = key.cam_result;
    for (int b = 0; b < BANKS; b++) begin
      if (key.mask[b]) begin
        entry.seq = key.seq;
        entry.result = random_result(40);
        if (cza_rank(entry.result) > cza_rank(best)) begin
          best = entry.result;
        end
        delay = plan.bank_delay >= 0 ? plan.bank_delay : between(bank_min, bank_max);
        bank_fifo[b].push_back('{index: index, ready: now + delay, result: entry});
      end
    end
    if (best.hit) begin
      key.expected = best;
    end else begin
      key.expected = '{hit: 1'b0, action: key.default_action, prio: '0, rule_id: '0};
    end

    keys.push_back(key);
    default_queue.push_back(index);
    cam_queue.push_back(index);
    dispatch_queue.push_back(index);
    if (key.mask != '0) begin
      nonempty_order.push_back(index);
    end
    alloc = 1'b1;
    alloc_generation = key.generation;
    allocated++;
  endfunction

  // drive one cycle
  function automatic void drive();
    int index;
    alloc = 1'b0;
    alloc_generation = below(2) == 1;
    if (allocated < alloc_target && (plans.size() > 0 || below(100) < alloc_rate)) begin
      if (free) begin
        allocate();
      end else begin
        refused++;
      end
    end

    default_valid = 1'b0;
    default_seq = SEQ_W'(random32());
    default_action = cza_action_e'(below(4));
    if (default_queue.size() > 0 && keys[default_queue[0]].alloc_time < now) begin
      index = default_queue.pop_front();
      default_valid = 1'b1;
      default_seq = keys[index].seq;
      default_action = keys[index].default_action;
      keys[index].default_time = now;
    end

    cam_valid = 1'b0;
    cam_seq = SEQ_W'(random32());
    cam_result = random_result(50);
    if (cam_queue.size() > 0 && keys[cam_queue[0]].cam_plan <= now) begin
      index = cam_queue.pop_front();
      cam_valid = 1'b1;
      cam_seq = keys[index].seq;
      cam_result = keys[index].cam_result;
      keys[index].cam_time = now;
    end

    dispatch_valid = 1'b0;
    dispatch_seq = SEQ_W'(random32());
    dispatch_mask = BANKS'(random32());
    if (dispatch_queue.size() > 0 && keys[dispatch_queue[0]].dispatch_plan <= now) begin
      index = dispatch_queue.pop_front();
      dispatch_valid = 1'b1;
      dispatch_seq = keys[index].seq;
      dispatch_mask = keys[index].mask;
      keys[index].dispatch_time = now;
    end

    for (int b = 0; b < BANKS; b++) begin
      bank_valid[b] = bank_fifo[b].size() > 0 && bank_fifo[b][0].ready <= now;
      bank_result[b] = bank_valid[b] ? bank_fifo[b][0].result
                                     : ($bits(cza_bank_result_t))'({random32(), random32()});
    end

    case (ready_mode)
      READY_HIGH: result_ready = 1'b1;
      READY_RANDOM: result_ready = below(100) < ready_rate;
      READY_LOW: result_ready = 1'b0;
      default: begin
        if (burst_left > 0) begin
          burst_left--;
          result_ready = 1'b0;
        end else if (below(100) < 4) begin
          burst_left = below(100);
          result_ready = 1'b0;
        end else begin
          result_ready = below(100) < 80;
        end
      end
    endcase
  endfunction

  // bank pops of one cycle
  function automatic void check_pops();
    int index;
    index = -1;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_pop[b]) begin
        if (!bank_valid[b]) begin
          fail($sformatf("bank %0d popped with bank_valid_i low", b));
        end else if (index < 0) begin
          index = bank_fifo[b][0].index;
        end else if (bank_fifo[b][0].index != index) begin
          fail($sformatf("one cycle pops bank %0d of seq %0d and another key's banks", b,
                         bank_fifo[b][0].result.seq));
        end
      end
    end
    if (index < 0) begin
      return;
    end

    if (nonempty_order.size() == 0 || nonempty_order[0] != index) begin
      fail($sformatf("banks of seq %0d popped out of key order", keys[index].seq));
    end else begin
      void'(nonempty_order.pop_front());
    end
    if (bank_pop != keys[index].mask) begin
      fail($sformatf("seq %0d pops %h, mask %h", keys[index].seq, bank_pop, keys[index].mask));
    end
    if (keys[index].dispatch_time < 0) begin
      fail($sformatf("seq %0d popped its banks before its dispatch mask arrived (mask at %0d)",
                     keys[index].seq, keys[index].dispatch_plan));
    end
    if (keys[index].cam_time < 0 || keys[index].default_time < 0) begin
      fail($sformatf("seq %0d popped its banks before its CAM result or default arrived",
                     keys[index].seq));
    end
    keys[index].pop_time = now;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_pop[b] && bank_valid[b]) begin
        void'(bank_fifo[b].pop_front());
      end
    end
  endfunction

  function automatic string result_text(input cza_result_t value);
    return $sformatf("hit %0d action %0d prio %0d rule %0d", value.hit, int'(value.action),
                     int'(value.prio), int'(value.rule_id));
  endfunction

  function automatic void check_result();
    int index;
    cza_result_t expected;
    if (holding && (!result_valid || result != held)) begin
      fail("result_o changed or dropped under backpressure");
    end
    if (emit != (result_valid && result_ready)) begin
      fail($sformatf("emit_o %0d with result_valid_o %0d and result_ready_i %0d", emit,
                     result_valid, result_ready));
    end
    if (result_valid && result_ready) begin
      if (emitted >= allocated) begin
        fail($sformatf("result %h with no key in flight", result));
      end else begin
        index = emitted;
        expected = keys[index].expected;
        if (result != expected) begin
          fail($sformatf("seq %0d result %s, expected %s", keys[index].seq, result_text(result),
                         result_text(expected)));
        end
        if (emit_generation != keys[index].generation) begin
          fail($sformatf("seq %0d emit_generation_o %0d, expected %0d", keys[index].seq,
                         emit_generation, keys[index].generation));
        end
        if (keys[index].dispatch_time < 0 || keys[index].dispatch_time >= now) begin
          fail($sformatf("seq %0d mask %h left before its dispatch mask arrived (at %0d)",
                         keys[index].seq, keys[index].mask, keys[index].dispatch_plan));
        end
        if (keys[index].cam_time < 0 || keys[index].cam_time >= now || keys[index].default_time < 0
            || keys[index].default_time >= now) begin
          fail($sformatf("seq %0d left before its CAM result or default arrived", keys[index].seq));
        end
        if (keys[index].mask != '0 && keys[index].pop_time < 0) begin
          fail($sformatf("seq %0d left without popping its banks", keys[index].seq));
        end
        emit_time.push_back(now);
        emitted++;
        last_progress = now;
      end
    end
    holding = result_valid && !result_ready;
    held = result;
  endfunction

  function automatic void sample();
    if (alloc && !free) begin
      fail("free_o fell in the cycle of an allocation");
    end
    check_pops();
    check_result();
    if (allocated - emitted > max_in_flight) begin
      max_in_flight = allocated - emitted;
    end
  endfunction

  function automatic logic busy();
    logic pending;
    pending = allocated < alloc_target || emitted < allocated || plans.size() > 0;
    for (int b = 0; b < BANKS; b++) begin
      pending |= bank_fifo[b].size() > 0;
    end
    return pending;
  endfunction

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
      if (rst_n && !finished) begin
        drive();
      end
      #4;
      if (rst_n && !finished) begin
        sample();
        if (now > MAX_CYCLES || (busy() && now - last_progress > STALL_LIMIT)) begin
          fail($sformatf("watchdog, %0d keys allocated, %0d results", allocated, emitted));
          report_kinds();
          finished = 1'b1;
        end
      end
    end
  end

  // phases
  task automatic run_keys(input int count);
    alloc_target = allocated + count;
    last_progress = now;
    while (!finished && busy()) begin
      @(posedge clk);
    end
  endtask

  task automatic run_plan(input logic [BANKS-1:0] mask, input int cam_delay,
                          input int dispatch_delay, input int bank_delay);
    plans.push_back('{mask: mask, cam_delay: cam_delay, dispatch_delay: dispatch_delay,
                      bank_delay: bank_delay});
  endtask

  initial begin
    int start;
    int cycles;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (10) @(posedge clk);
    if (!free) begin
      fail("free_o low after reset");
    end

    // early CAM result, late mask
    ready_mode = READY_HIGH;
    alloc_rate = 0;
    run_plan('0, 1, 1, 0);
    run_keys(1);
    $display("%s: key with no probe and prompt inputs left %0d cycles after allocation", NAME,
             emit_time[0] - keys[0].alloc_time);
    run_plan(BANKS'(1), 1, 1, 20);
    run_keys(1);
    $display("%s: result left %0d cycles after the last bank result arrived", NAME,
             emit_time[1] - keys[1].alloc_time - 20);
    run_plan('0, 1, 40, 0);
    run_keys(1);
    run_plan(BANKS'(1) | (BANKS'(1) << (BANKS - 1)), 1, 40, 2);
    run_keys(1);
    run_plan(BANKS'(2), 30, 1, 20);
    run_keys(1);
    run_plan(BANKS'(4), 1, 35, 3);
    run_plan('0, 1, 2, 0);
    run_keys(2);
    run_plan('0, 1, 30, 0);
    run_plan(BANKS'(1), 1, 31, 2);
    run_plan('0, 2, 32, 0);
    run_keys(3);
    run_plan('1, 50, 5, 1);
    run_plan('1, 1, 45, 1);
    run_keys(2);

    // random traffic and backpressure
    alloc_rate = 70;
    ready_mode = READY_RANDOM;
    ready_rate = 70;
    cam_min = 1;
    cam_max = 20;
    dispatch_min = 1;
    dispatch_max = 40;
    bank_min = 2;
    bank_max = 40;
    run_keys(3000);
    ready_mode = READY_BURSTS;
    alloc_rate = 100;
    empty_rate = 40;
    mask_rate = 10;
    run_keys(3000);

    // long backpressure
    ready_mode = READY_LOW;
    alloc_target = allocated + 300;
    repeat (500) @(posedge clk);
    $display("%s: %0d keys held under backpressure, free_o refused %0d offers", NAME,
             allocated - emitted, refused);
    if (allocated - emitted < ENTRIES) begin
      fail($sformatf("only %0d keys held before free_o fell", allocated - emitted));
    end
    ready_mode = READY_HIGH;
    run_keys(0);

    // line rate
    ready_mode = READY_HIGH;
    alloc_rate = 100;
    empty_rate = 10;
    mask_rate = 12;
    cam_min = 4;
    cam_max = 4;
    dispatch_min = 8;
    dispatch_max = 8;
    bank_min = 14;
    bank_max = 14;
    start = emitted;
    run_keys(2000);
    if (!finished) begin
      cycles = emit_time[start+1999] - emit_time[start];
      $display("%s: %0d results in %0d cycles, %0.3f results per cycle", NAME, 1999, cycles,
               real'(1999) / real'(cycles));
      if (real'(1999) / real'(cycles) < 0.99) begin
        fail($sformatf("line rate %0d results in %0d cycles", 1999, cycles));
      end
    end

    repeat (20) @(posedge clk);
    $display("%s: %0d keys, at most %0d in flight", NAME, emitted, max_in_flight);
    report_kinds();
    finished = 1'b1;
  end

endmodule
