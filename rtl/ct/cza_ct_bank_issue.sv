module cza_ct_bank_issue #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter int unsigned QUEUE_DEPTH = 8,
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
  localparam int unsigned PENDING_W = QUEUE_COUNT_W + 1,
  localparam int unsigned FREE_W = cza_ct_pkg::ct_clog2(CFG.result_fifo_depth + 1),
  localparam int unsigned EVENT_FREE_W = cza_ct_pkg::ct_clog2(CFG.event_buffer_depth + 1)
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  input  logic                              packet_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cza_ct_pkg::cza_ct_packet_t        packet_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                              maint_allow_i,
  input  logic                              scan_valid_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]      scan_row_i,
  input  logic                              cmd_valid_i,
  input  cza_ct_pkg::cza_ct_maint_req_t     cmd_i,

  // pipeline state
  input  logic                              hold_i,
  input  logic                              replay_i,
  input  logic                              c_valid_i,
  input  cza_ct_bank_pkg::cza_ct_op_t       c_op_i,
  input  logic                              u_valid_i,
  input  cza_ct_bank_pkg::cza_ct_op_t       u_op_i,
  input  logic                              w_valid_i,
  input  cza_ct_bank_pkg::cza_ct_op_t       w_op_i,
  input  logic [cza_ct_pkg::WAYS-1:0]       w_write_i,
  input  logic                              relocate_packet_i,
  input  logic                              relocate_busy_i,

  // room downstream
  input  logic [FREE_W-1:0]                 result_free_i,
  input  logic [1:0]                        results_out_i,
  input  logic [EVENT_FREE_W-1:0]           event_free_i,
  input  logic [PENDING_W-1:0]              events_pending_i,
  input  logic [2:0]                        events_recent_i,
  input  logic [QUEUE_COUNT_W-1:0]          queue_count_i,
  input  logic                              batch_busy_i,

  output logic                              issue_o,
  output cza_ct_bank_pkg::cza_ct_op_t       op_o,
  output logic                              replay_o,
  output logic                              packet_pop_o,
  output logic                              scan_ready_o,
  output logic                              cmd_ready_o,
  output logic                              maint_issue_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  localparam int unsigned SCAN_EVENTS = RESIDENTS;
  localparam int unsigned CREDIT_W = 5;

  cza_ct_op_t packet_op;
  cza_ct_op_t scan_op;
  cza_ct_op_t command_op;
  cza_ct_op_t candidate;
  logic candidate_valid;
  logic take_scan;
  logic take_maint;
  logic take_packet;
  logic scan_turn;
  logic scan_eligible;
  logic maint_pending;

  logic overlap_c;
  logic overlap_u;
  logic overlap_w;
  logic same_c;
  logic same_u;
  logic same_w;
  logic forward_write;
  logic forward_last;
  logic ahead_c;
  logic w_busy;
  logic packet_clear;
  logic scan_clear;
  logic command_clear;
  logic clear;
  logic room;

  logic [CREDIT_W-1:0] packets_ahead;
  logic [CREDIT_W-1:0] commits_ahead;
  logic [CREDIT_W-1:0] scan_events;

  // helper functions take whole operations and use only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic overlaps(input cza_ct_op_t a, input cza_ct_op_t b);
    return ct_op_row(a, 1'b0) == ct_op_row(b, 1'b0) || ct_op_row(a, 1'b1) == ct_op_row(b, 1'b1);
  endfunction

  function automatic logic same_key(input cza_ct_op_t a, input cza_ct_op_t b);
    return a.kind == KIND_PACKET && b.kind == KIND_PACKET && a.key == b.key;
  endfunction

  function automatic logic [CREDIT_W-1:0] is_packet(input logic valid, input cza_ct_op_t op);
    return CREDIT_W'(valid && op.kind == KIND_PACKET);
  endfunction

  // an operation that may create reserves room for two events (an expiry and a creation)
  function automatic logic may_create(input cza_ct_op_t op);
    return (op.kind == KIND_PACKET && op.commit)
           || (op.kind == KIND_COMMAND && op.command == MAINT_INSERT);
  endfunction

  function automatic logic [CREDIT_W-1:0] is_commit(input logic valid, input cza_ct_op_t op);
    return CREDIT_W'(valid && may_create(op));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // candidate operations
  always_comb begin
    packet_op = '0;
    packet_op.kind = KIND_PACKET;
    packet_op.seq = packet_i.seq;
    packet_op.key = packet_i.key;
    packet_op.swapped = packet_i.swapped;
    packet_op.flags = packet_i.flags;
    packet_op.commit = packet_i.commit;
    packet_op.mark = packet_i.mark;
    packet_op.row0 = packet_i.row0;
    packet_op.row1 = packet_i.row1;

    scan_op = '0;
    scan_op.kind = KIND_SCAN;
    scan_op.row0 = scan_row_i;
    scan_op.row1 = scan_row_i;

    command_op = '0;
    command_op.kind = KIND_COMMAND;
    command_op.command = cmd_i.op;
    command_op.key = cmd_i.key;
    command_op.swapped = cmd_i.orientation;
    command_op.mark = cmd_i.mark;
    command_op.row0 = cmd_i.row0;
    command_op.row1 = cmd_i.row1;
    command_op.way = cmd_i.way;
    command_op.slot = cmd_i.slot;
    command_op.state = cmd_i.state;
    command_op.established = cmd_i.established;
    command_op.zone_only = cmd_i.zone_only;
    command_op.zone = cmd_i.zone;
  end

  // outside a guaranteed slot the scan needs event room for a whole row pair
  assign scan_events = CREDIT_W'(events_pending_i) + CREDIT_W'(events_recent_i[0])
                       + CREDIT_W'(events_recent_i[1]) + CREDIT_W'(events_recent_i[2])
                       + 2 * commits_ahead;
  assign scan_eligible = scan_valid_i && !batch_busy_i
                         && !(c_valid_i && c_op_i.kind == KIND_SCAN)
                         && !(u_valid_i && u_op_i.kind == KIND_SCAN)
                         && (packet_valid_i
                             || 32'(event_free_i) >= 32'(scan_events) + SCAN_EVENTS);
  assign maint_pending = maint_allow_i && (scan_eligible || cmd_valid_i);
  assign take_scan = scan_eligible && (!cmd_valid_i || scan_turn);

  always_comb begin
    candidate = packet_op;
    candidate_valid = 1'b0;
    take_maint = 1'b0;
    take_packet = 1'b0;
    if (replay_i) begin
      candidate = c_op_i;
      candidate.source = SOURCE_RAM;
      candidate_valid = 1'b1;
    end else if (maint_pending) begin
      candidate = take_scan ? scan_op : command_op;
      candidate_valid = 1'b1;
      take_maint = 1'b1;
    end else if (packet_valid_i) begin
      candidate_valid = 1'b1;
      take_packet = 1'b1;
    end
  end

  // row hazards: only a packet of the same key may follow without a read. each kind of
  // candidate is checked on its own and the choice comes last, because the choice waits for
  // the event room sums and the ready inputs
  assign ahead_c = c_valid_i && !replay_i;
  assign w_busy = w_valid_i && |w_write_i;

  assign overlap_c = ahead_c && overlaps(packet_op, c_op_i);
  assign overlap_u = u_valid_i && overlaps(packet_op, u_op_i);
  assign overlap_w = w_valid_i && overlaps(packet_op, w_op_i);
  assign same_c = ahead_c && same_key(packet_op, c_op_i);
  assign same_u = u_valid_i && same_key(packet_op, u_op_i);
  assign same_w = w_valid_i && same_key(packet_op, w_op_i);

  assign forward_write = take_packet && overlap_c && same_c && (!overlap_u || same_u)
                         && (!overlap_w || same_w);
  assign forward_last = take_packet && !overlap_c && overlap_u && same_u
                        && (!overlap_w || same_w);
  assign packet_clear = !overlap_c && !overlap_u && !overlap_w && !w_busy;
  assign scan_clear = !(ahead_c && overlaps(scan_op, c_op_i))
                      && !(u_valid_i && overlaps(scan_op, u_op_i))
                      && !(w_valid_i && overlaps(scan_op, w_op_i)) && !w_busy;
  assign command_clear = !(ahead_c && overlaps(command_op, c_op_i))
                         && !(u_valid_i && overlaps(command_op, u_op_i))
                         && !(w_valid_i && overlaps(command_op, w_op_i)) && !w_busy;

  always_comb begin
    clear = replay_i;
    if (take_maint) begin
      clear = take_scan ? scan_clear : command_clear;
    end else if (take_packet) begin
      clear = packet_clear;
    end
  end

  // result and event room for a new packet
  assign packets_ahead = is_packet(c_valid_i, c_op_i) + is_packet(u_valid_i, u_op_i)
                         + is_packet(w_valid_i, w_op_i) + CREDIT_W'(relocate_packet_i)
                         + CREDIT_W'(results_out_i[0]) + CREDIT_W'(results_out_i[1]);
  assign commits_ahead = is_commit(c_valid_i, c_op_i) + is_commit(u_valid_i, u_op_i)
                         + is_commit(w_valid_i, w_op_i) + CREDIT_W'(relocate_busy_i);

  always_comb begin
    room = 1'b1;
    if (take_packet) begin
      room = 32'(result_free_i) > 32'(packets_ahead);
    end
    if ((take_packet || take_maint) && may_create(candidate)) begin
      room = room && 32'(queue_count_i) + 2 * (32'(commits_ahead) + 1) <= QUEUE_DEPTH;
    end
  end

  assign issue_o = candidate_valid && !hold_i && room && (forward_write || forward_last || clear);

  always_comb begin
    op_o = candidate;
    if (!replay_i) begin
      op_o.source = forward_write ? SOURCE_WRITE : (forward_last ? SOURCE_LAST : SOURCE_RAM);
    end
  end

  assign replay_o = replay_i && issue_o;
  assign packet_pop_o = issue_o && take_packet;
  assign maint_issue_o = issue_o && take_maint;
  assign scan_ready_o = maint_issue_o && take_scan;
  assign cmd_ready_o = maint_issue_o && !take_scan;

  // scan and commands alternate when both wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_turn <= 1'b1;
    end else if (maint_issue_o) begin
      scan_turn <= !take_scan;
    end
  end

`ifndef SYNTHESIS
  forward_only_packets_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_o && op_o.source != SOURCE_RAM |-> op_o.kind == KIND_PACKET);
  no_read_under_write_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_o && op_o.source == SOURCE_RAM && !replay_i |-> !(w_valid_i && |w_write_i));
  pop_with_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    packet_pop_o |-> packet_valid_i);
  scan_with_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_ready_o |-> scan_valid_i && maint_allow_i);
  cmd_with_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_ready_o |-> cmd_valid_i && maint_allow_i);
`endif

endmodule
