module cza_ct_slot_checks #(
  parameter int unsigned QUEUE_DEPTH = 8,
  parameter int unsigned QUEUE_COUNT_W = 4,
  parameter int unsigned PENDING_W = 5,
  parameter int unsigned EVENT_FREE_W = 4
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  input  logic                              packet_valid_i,
  input  logic                              maint_allow_i,
  input  logic                              maint_issue_i,
  input  logic                              scan_valid_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]      scan_row_i,
  input  logic                              scan_ready_i,
  input  logic                              cmd_valid_i,

  input  logic                              hold_i,
  input  logic                              replay_i,
  input  logic                              c_valid_i,
  input  cza_ct_bank_pkg::cza_ct_op_t       c_op_i,
  input  logic                              u_valid_i,
  input  cza_ct_bank_pkg::cza_ct_op_t       u_op_i,
  input  logic                              w_valid_i,
  input  cza_ct_bank_pkg::cza_ct_op_t       w_op_i,
  input  logic [cza_ct_pkg::WAYS-1:0]       w_write_i,
  input  logic                              relocate_busy_i,

  input  logic [EVENT_FREE_W-1:0]           event_free_i,
  input  logic [PENDING_W-1:0]              events_pending_i,
  input  logic [2:0]                        events_recent_i,
  input  logic [QUEUE_COUNT_W-1:0]          queue_count_i,
  input  logic                              batch_busy_i,

  input  logic                              issue_i,
  input  cza_ct_bank_pkg::cza_ct_op_t       op_i
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  localparam int unsigned AGE_W = $clog2(MAINT_INTERVAL + 1);

  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic creates(input logic valid, input cza_ct_op_t op);
    return valid && ((op.kind == KIND_PACKET && op.commit)
                     || (op.kind == KIND_COMMAND && op.command == MAINT_INSERT));
  endfunction

  function automatic logic shares_row(input cza_ct_op_t op, input logic [ROW_W-1:0] row);
    return ct_op_row(op, 1'b0) == row || ct_op_row(op, 1'b1) == row;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  logic token;
  logic [AGE_W-1:0] since_issue;
  logic [AGE_W-1:0] since_reset;
  logic [5:0] creating;
  logic [7:0] events_ahead;
  logic scan_room;
  logic scan_clear;

  // slot state of the specification
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token <= 1'b1;
      since_issue <= AGE_W'(MAINT_INTERVAL);
      since_reset <= '0;
    end else begin
      if (maint_issue_i) begin
        token <= token && !packet_valid_i;
        since_issue <= AGE_W'(1);
      end else begin
        if (32'(since_issue) == MAINT_INTERVAL - 1) begin
          token <= 1'b1;
        end
        if (32'(since_issue) < MAINT_INTERVAL) begin
          since_issue <= since_issue + 1'b1;
        end
      end
      if (32'(since_reset) < MAINT_INTERVAL) begin
        since_reset <= since_reset + 1'b1;
      end
    end
  end

  // events still to come from operations already issued
  assign creating = 6'(creates(c_valid_i, c_op_i)) + 6'(creates(u_valid_i, u_op_i))
                    + 6'(creates(w_valid_i, w_op_i)) + 6'(relocate_busy_i);
  assign events_ahead = 8'(events_pending_i) + 8'(events_recent_i[0]) + 8'(events_recent_i[1])
                        + 8'(events_recent_i[2]) + 8'(2 * creating);
  assign scan_room = 32'(event_free_i) >= 32'(events_ahead) + RESIDENTS;

  // nothing else in the way of an idle-time scan row pair
  assign scan_clear = !(c_valid_i && (c_op_i.kind == KIND_SCAN
                                      || shares_row(c_op_i, scan_row_i)))
                      && !(u_valid_i && (u_op_i.kind == KIND_SCAN
                                         || shares_row(u_op_i, scan_row_i)))
                      && !(w_valid_i && (shares_row(w_op_i, scan_row_i) || w_write_i != '0));

  slot_open_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    maint_allow_i == (!packet_valid_i || token));

  // the initialisation walk keeps the queue empty and the bank idle for a whole interval
  quiet_after_reset_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(since_reset) < MAINT_INTERVAL |-> !packet_valid_i && !issue_i);

  idle_scan_room_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_ready_i && !packet_valid_i |-> scan_room);

  idle_scan_issue_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_valid_i && maint_allow_i && !packet_valid_i && !cmd_valid_i && !hold_i && !replay_i
    && !batch_busy_i && scan_clear && scan_room |-> scan_ready_i);

  creation_room_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i && !replay_i && creates(1'b1, op_i)
    |-> 32'(queue_count_i) + 2 * (32'(creating) + 1) <= QUEUE_DEPTH);

endmodule

bind cza_ct_bank_issue cza_ct_slot_checks #(
  .QUEUE_DEPTH(QUEUE_DEPTH),
  .QUEUE_COUNT_W(QUEUE_COUNT_W),
  .PENDING_W(PENDING_W),
  .EVENT_FREE_W(EVENT_FREE_W)
) u_slot_checks (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .packet_valid_i(packet_valid_i),
  .maint_allow_i(maint_allow_i),
  .maint_issue_i(maint_issue_o),
  .scan_valid_i(scan_valid_i),
  .scan_row_i(scan_row_i),
  .scan_ready_i(scan_ready_o),
  .cmd_valid_i(cmd_valid_i),
  .hold_i(hold_i),
  .replay_i(replay_i),
  .c_valid_i(c_valid_i),
  .c_op_i(c_op_i),
  .u_valid_i(u_valid_i),
  .u_op_i(u_op_i),
  .w_valid_i(w_valid_i),
  .w_op_i(w_op_i),
  .w_write_i(w_write_i),
  .relocate_busy_i(relocate_busy_i),
  .event_free_i(event_free_i),
  .events_pending_i(events_pending_i),
  .events_recent_i(events_recent_i),
  .queue_count_i(queue_count_i),
  .batch_busy_i(batch_busy_i),
  .issue_i(issue_o),
  .op_i(op_o)
);
