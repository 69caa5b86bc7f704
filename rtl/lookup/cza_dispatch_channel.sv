module cza_dispatch_channel
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type key_tag_t = cza_pkg::cza_key_tag_t,
  parameter type probe_t = cza_pkg::cza_probe_t,
  parameter type bank_req_t = cza_pkg::cza_bank_req_t,
  localparam int unsigned TUPLES = CFG.tuples,
  localparam int unsigned LEVELS = 5,
  localparam int unsigned PENDING_W = 2
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          active_i,
  input  key_tag_t                      tag_i,
  input  logic [TUPLES-1:0][ROW_W-1:0]  rows_i,
  input  cza_tuple_cfg_t [TUPLES-1:0]   tuple_cfg_i,
  input  logic [TUPLES-1:0]             remaining_i,
  input  logic [PENDING_W-1:0]          pending_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // the low levels are already held in the saturated count
  input  logic [LEVELS-1:0]             levels_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [TUPLES-1:0]             granted_o,
  output logic [PENDING_W-1:0]          pending_o,
  output logic                          more_o,
  output logic                          taken_o,
  input  logic                          bank_room_i,
  output logic                          probe_valid_o,
  output probe_t                        probe_o,
  input  logic                          update_req_valid_i,
  input  bank_req_t                     update_req_i,
  output logic                          update_req_ready_o,
  output logic                          update_valid_o,
  output bank_req_t                     update_o
);

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned INTERVAL = CFG.update_interval;
  localparam int unsigned GAP_W = $clog2(INTERVAL);
  localparam logic [PENDING_W-1:0] PENDING_MANY = 2'd3;

  // first and second request, lowest tuple first, from a log-depth prefix
  function automatic logic [1:0][TUPLES-1:0] pick_two(input logic [TUPLES-1:0] request);
    logic [TUPLES-1:0] seen_one;
    logic [TUPLES-1:0] seen_two;
    logic [TUPLES-1:0] next_one;
    logic [TUPLES-1:0] next_two;
    logic [1:0][TUPLES-1:0] pick;
    seen_one = request;
    seen_two = '0;
    for (int unsigned span = 1; span < TUPLES; span = span * 2) begin
      next_one = seen_one;
      next_two = seen_two;
      for (int unsigned i = span; i < TUPLES; i++) begin
        next_one[i] = seen_one[i] | seen_one[i-span];
        next_two[i] = seen_two[i] | seen_two[i-span] | (seen_one[i] & seen_one[i-span]);
      end
      seen_one = next_one;
      seen_two = next_two;
    end
    pick[0] = request & ~(seen_one << 1);
    pick[1] = request & (seen_one << 1) & ~(seen_two << 1);
    return pick;
  endfunction

  function automatic logic [TUPLE_W-1:0] tuple_index(input logic [TUPLES-1:0] select);
    logic [TUPLE_W-1:0] index;
    index = '0;
    for (int unsigned t = 0; t < TUPLES; t++) begin
      index |= select[t] ? TUPLE_W'(t) : '0;
    end
    return index;
  endfunction

  function automatic cza_tuple_cfg_t tuple_config(input logic [TUPLES-1:0] select,
                                                  input cza_tuple_cfg_t [TUPLES-1:0] configs);
    cza_tuple_cfg_t config_word;
    config_word = '0;
    for (int unsigned t = 0; t < TUPLES; t++) begin
      config_word |= configs[t] & {$bits(cza_tuple_cfg_t){select[t]}};
    end
    return config_word;
  endfunction

  function automatic logic [ROW_W-1:0] bucket_row(input logic [TUPLES-1:0] select,
                                                  input logic [TUPLES-1:0][ROW_W-1:0] rows);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int unsigned t = 0; t < TUPLES; t++) begin
      row |= rows[t] & {ROW_W{select[t]}};
    end
    return row;
  endfunction

  logic [1:0][TUPLES-1:0] pick;
  logic room_one;
  logic room_two;
  logic push_first;
  logic push_second;
  probe_t probe_first;
  probe_t probe_second;
  probe_t entries_q [DEPTH];
  logic [POINTER_W-1:0] read_q;
  logic [POINTER_W-1:0] write_q;
  logic [POINTER_W-1:0] write_next;
  logic [COUNT_W-1:0] count_q;
  logic pop;
  logic update_issue;
  logic slot_valid_q;
  bank_req_t slot_q;
  logic [GAP_W-1:0] gap_q;
  logic probe_valid_q;
  probe_t probe_q;
  logic update_valid_q;
  bank_req_t update_q;

  // up to two probes as the queue allows
  assign room_one = (32'(count_q) < DEPTH);
  assign room_two = (32'(count_q) < DEPTH - 1);
  assign push_first = (pending_i != '0) && room_one;
  assign push_second = (pending_i > 2'd1) && room_two;
  assign more_o = ((pending_i != '0) && !room_one) || ((pending_i > 2'd1) && !room_two)
                  || (pending_i == PENDING_MANY);
  assign taken_o = push_first;

  assign pick = pick_two(remaining_i);
  assign granted_o = (pick[0] & {TUPLES{room_one}}) | (pick[1] & {TUPLES{room_two}});

  // the count saturates at three, so four and five are read off the vector to step it down
  always_comb begin
    pending_o = pending_i - PENDING_W'(push_first) - PENDING_W'(push_second);
    if (pending_i == PENDING_MANY) begin
      if (push_second) begin
        pending_o = levels_i[4] ? PENDING_MANY : (levels_i[3] ? 2'd2 : 2'd1);
      end else if (push_first) begin
        pending_o = levels_i[3] ? PENDING_MANY : 2'd2;
      end
    end
  end

  always_comb begin
    probe_first.seq = tag_i.seq;
    probe_first.generation = tag_i.generation;
    probe_first.last = !more_o && !push_second;
    probe_first.tuple = tuple_index(pick[0]);
    probe_first.tuple_cfg = tuple_config(pick[0], tuple_cfg_i);
    probe_first.row = bucket_row(pick[0], rows_i);
    probe_first.key = tag_i.key;

    probe_second.seq = tag_i.seq;
    probe_second.generation = tag_i.generation;
    probe_second.last = !more_o;
    probe_second.tuple = tuple_index(pick[1]);
    probe_second.tuple_cfg = tuple_config(pick[1], tuple_cfg_i);
    probe_second.row = bucket_row(pick[1], rows_i);
    probe_second.key = tag_i.key;
  end

  // bank queue
  // the two free entries past the tail are written whenever a key is in dispatch, so the
  // write enables come from registers and only the count waits for the selection
  assign write_next = write_q + POINTER_W'(1);

  always_ff @(posedge clk_i) begin
    if (active_i && room_one) begin
      entries_q[write_q] <= probe_first;
    end
    if (active_i && room_two) begin
      entries_q[write_next] <= probe_second;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      write_q <= write_q + POINTER_W'(push_first) + POINTER_W'(push_second);
      if (pop) begin
        read_q <= read_q + POINTER_W'(1);
      end
      count_q <= count_q + COUNT_W'(push_first) + COUNT_W'(push_second) - COUNT_W'(pop);
    end
  end

  // update slot and window
  assign update_req_ready_o = !slot_valid_q;
  assign update_issue = slot_valid_q && (gap_q == '0);
  assign pop = !update_issue && (count_q != '0) && bank_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      gap_q <= '0;
    end else begin
      if (update_issue) begin
        slot_valid_q <= 1'b0;
      end else if (update_req_valid_i) begin
        slot_valid_q <= 1'b1;
      end
      if (update_issue) begin
        gap_q <= GAP_W'(INTERVAL - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GAP_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_req_valid_i && !slot_valid_q) begin
      slot_q <= update_req_i;
    end
  end

  // issue register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_valid_q <= 1'b0;
      update_valid_q <= 1'b0;
    end else begin
      probe_valid_q <= pop;
      update_valid_q <= update_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      probe_q <= entries_q[read_q];
    end
    if (update_issue) begin
      update_q <= slot_q;
    end
  end

  assign probe_valid_o = probe_valid_q;
  assign probe_o = probe_q;
  assign update_valid_o = update_valid_q;
  assign update_o = update_q;

`ifndef SYNTHESIS
  // sizes the queue logic relies on
  if ((DEPTH & (DEPTH - 1)) != 0 || DEPTH < 2) begin : g_depth_check
    $error("bank queue depth must be a power of two");
  end

  logic [$clog2(INTERVAL + 1)-1:0] since_update_q;

  // model state for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_update_q <= ($clog2(INTERVAL + 1))'(INTERVAL);
    end else if (update_valid_o) begin
      since_update_q <= ($clog2(INTERVAL + 1))'(1);
    end else if (32'(since_update_q) < INTERVAL) begin
      since_update_q <= since_update_q + 1'b1;
    end
  end

  // selection
  push_picks_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_first == ((granted_o & pick[0]) != '0))
    && (push_second == ((granted_o & pick[1]) != '0)));
  push_in_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_second |-> push_first);
  last_at_end_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_first && probe_first.last |-> !push_second);

  // queue and issue
  queue_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(push_first) + 32'(push_second) <= DEPTH);
  queue_no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> (count_q != '0));
  probe_needs_room_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> bank_room_i);
  probe_or_update_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(probe_valid_o && update_valid_o));
  update_spacing_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid_o |-> (32'(since_update_q) >= INTERVAL));
  update_slot_holds_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_valid_q && !update_issue |=> slot_valid_q && $stable(slot_q));
`endif

endmodule
