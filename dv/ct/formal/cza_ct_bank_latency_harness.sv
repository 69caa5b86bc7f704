module cza_ct_bank_latency_harness
  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;
#(
  parameter cza_ct_cfg_t CFG = CT_CFG_PROOF,
  parameter int unsigned GAP_BOUND = 31,
  parameter int unsigned SHORT_GAP_BOUND = 4,
  parameter int unsigned WAIT_BOUND = 216,
  localparam int unsigned FREE_W = ct_clog2(CFG.result_fifo_depth + 1),
  localparam int unsigned EVENT_FREE_W = ct_clog2(CFG.event_buffer_depth + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    packet_valid_i,
  input  cza_ct_packet_t          packet_i,
  input  logic                    scan_valid_i,
  input  logic [ROW_W-1:0]        scan_row_i,
  input  logic                    cmd_valid_i,
  input  cza_ct_maint_req_t       cmd_i,
  input  logic [FREE_W-1:0]       result_free_i,
  input  logic [EVENT_FREE_W-1:0] event_free_i,
  input  logic                    oldest_i,
  input  logic [TICK_W-1:0]       tick_i,
  input  cza_ct_timeouts_t        timeouts_i,
  input  logic                    loose_i,
  input  cza_ct_flush_t           flush_i
);

  localparam int unsigned ROWS = CFG.rows;
  localparam int unsigned OCCUPANCY_W = ct_clog2(WAYS * ROWS * SLOTS + 1);
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned WAIT_W = 12;

  logic packet_pop;
  logic maint_allow;
  logic maint_issue;
  logic scan_ready;
  logic cmd_ready;
  logic cmd_rsp_valid;
  cza_ct_maint_rsp_t cmd_rsp;
  logic result_valid;
  cza_ct_bank_result_t result;
  logic [FREE_W-1:0] result_free;
  logic event_valid;
  cza_ct_event_t event_data;
  logic init_busy;
  logic [ROW_W:0] init_row;
  logic [OCCUPANCY_W-1:0] occupancy;
  cza_ct_bank_counts_t counts;
  logic flush_removed;
  logic busy;

  // keys keep their protocol and two address bits, which still gives equal and different keys
  function automatic cza_ct_key_t narrow_key(input cza_ct_key_t key);
    cza_ct_key_t narrow;
    narrow = '0;
    narrow.protocol = key.protocol;
    narrow.addr_lo = 128'(key.addr_lo[1:0]);
    return narrow;
  endfunction

  cza_ct_packet_t packet;
  cza_ct_maint_req_t command;

  always_comb begin
    packet = packet_i;
    packet.key = narrow_key(packet_i.key);
    packet.mark = '0;
    command = cmd_i;
    command.key = narrow_key(cmd_i.key);
    command.mark = '0;
    command.zone = '0;
  end

  cza_ct_bank #(
    .CFG(CFG),
    .BANK_INDEX(1)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .packet_valid_i(packet_valid_i),
    .packet_i(packet),
    .packet_pop_o(packet_pop),
    .maint_allow_i(maint_allow),
    .maint_issue_o(maint_issue),
    .scan_valid_i(scan_valid_i),
    .scan_row_i(scan_row_i),
    .scan_ready_o(scan_ready),
    .cmd_valid_i(cmd_valid_i),
    .cmd_i(command),
    .cmd_ready_o(cmd_ready),
    .cmd_rsp_valid_o(cmd_rsp_valid),
    .cmd_rsp_o(cmd_rsp),
    .result_valid_o(result_valid),
    .result_o(result),
    .result_free_i(result_free),
    .event_valid_o(event_valid),
    .event_o(event_data),
    .event_free_i(event_free_i),
    .tick_i(tick_i),
    .timeouts_i(timeouts_i),
    .loose_i(loose_i),
    .flush_i(flush_i),
    .init_busy_o(init_busy),
    .init_row_o(init_row),
    .occupancy_o(occupancy),
    .counts_o(counts),
    .flush_removed_o(flush_removed),
    .busy_o(busy)
  );

  // the bank's own maintenance slot, fed by its queue
  cza_ct_maint_slot u_slot (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .queue_empty_i(!packet_valid_i),
    .issue_i(maint_issue),
    .allow_o(maint_allow)
  );

  logic started_q;

  cza_formal_reset u_reset (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_o(started_q)
  );

  // From a free cycle on, the queue head is the oldest request in flight, so no packet is ahead
  // of it in the bank and its result fifo is empty. Before that cycle the result room is free.
  logic watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
    end else begin
      watch_q <= packet_valid_i && !packet_pop && (watch_q || oldest_i);
    end
  end

  assign result_free = watch_q ? FREE_W'(CFG.result_fifo_depth) : result_free_i;

  // the queue head stays until it is popped
  logic head_valid_q;
  cza_ct_packet_t head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= packet_valid_i && !packet_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= packet_i;
  end

  always_comb begin
    if (started_q && head_valid_q) begin
      assume (packet_valid_i && packet_i == head_q);
    end
    assume (32'(packet_i.row0) < ROWS);
    assume (32'(packet_i.row1) < ROWS);
    assume (32'(scan_row_i) < ROWS);
    assume (32'(cmd_i.row0) < ROWS);
    assume (32'(cmd_i.row1) < ROWS);
    assume (cmd_i.op inside {MAINT_INSERT, MAINT_DELETE, MAINT_LOOKUP, MAINT_READ,
                             MAINT_SET_MARK, MAINT_FLUSH_ROW});
    assume (32'(event_free_i) <= CFG.event_buffer_depth);
    assume (32'(result_free_i) <= CFG.result_fifo_depth);
    if (oldest_i) begin
      assume (packet_valid_i && dut.u_issue.packets_ahead == '0);
    end
    if (init_busy) begin
      assume (!packet_valid_i);
    end
  end

  // cycles the queue head has waited for its issue since it became the oldest, and cycles
  // since the last issue; both saturate
  logic [WAIT_W-1:0] wait_q;
  logic [WAIT_W-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      gap_q <= '0;
    end else if (!watch_q || packet_pop) begin
      wait_q <= '0;
      gap_q <= '0;
    end else begin
      if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
      if (dut.issue) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // whether a relocation held the issue stage in this gap, and the relocations started and the
  // maintenance operations issued in this wait
  logic hold;
  logic held_q;
  logic started_held_q;
  logic [COUNT_W-1:0] relocations_q;
  logic [COUNT_W-1:0] maintenance_q;
  logic started_held;
  int unsigned relocations;

  assign hold = dut.relocate_start || dut.relocate_busy;
  assign started_held = (wait_q == '0) ? (dut.relocate_busy || dut.replay) : started_held_q;
  assign relocations = 32'(relocations_q) + 32'(dut.relocate_start) + 32'(started_held);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      started_held_q <= 1'b0;
      relocations_q <= '0;
      maintenance_q <= '0;
    end else if (!watch_q || packet_pop) begin
      held_q <= 1'b0;
      started_held_q <= 1'b0;
      relocations_q <= '0;
      maintenance_q <= '0;
    end else begin
      held_q <= (held_q || hold) && !dut.issue;
      if (wait_q == '0) begin
        started_held_q <= dut.relocate_busy || dut.replay;
      end
      if (dut.relocate_start && relocations_q != '1) begin
        relocations_q <= relocations_q + 1'b1;
      end
      if (maint_issue && maintenance_q != '1) begin
        maintenance_q <= maintenance_q + 1'b1;
      end
    end
  end

  // cycles since the last maintenance issue that found a packet waiting, saturating
  localparam int unsigned SPACE_W = $clog2(MAINT_INTERVAL + 1);

  logic [SPACE_W-1:0] since_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_busy_q <= SPACE_W'(MAINT_INTERVAL);
    end else if (maint_issue && packet_valid_i) begin
      since_busy_q <= SPACE_W'(1);
    end else if (32'(since_busy_q) < MAINT_INTERVAL) begin
      since_busy_q <= since_busy_q + 1'b1;
    end
  end

  // event queue room reserved by the operations in flight, two for each that may create,
  // less what a relocation has pushed
  function automatic int unsigned reserve(input logic valid, input cza_ct_op_t op);
    return (valid && ((op.kind == KIND_PACKET && op.commit)
                      || (op.kind == KIND_COMMAND && op.command == MAINT_INSERT))) ? 2 : 0;
  endfunction

  logic [1:0] relocation_pushed_q;
  int unsigned reserved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relocation_pushed_q <= '0;
    end else if (!dut.relocate_busy) begin
      relocation_pushed_q <= '0;
    end else if (dut.relocate_event_valid) begin
      relocation_pushed_q <= relocation_pushed_q + 1'b1;
    end
  end

  assign reserved = reserve(dut.c_valid, dut.c_op) + reserve(dut.u_valid, dut.u_op)
                    + reserve(dut.w_valid, dut.w_op)
                    + (dut.relocate_busy ? 2 - 32'(relocation_pushed_q) : 0);

  // cycles of the running relocation, and where its steps (flags, search, choose, deep, pick,
  // path, fetch, place, near, far) put them on each of its three paths
  logic [4:0] relocation_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relocation_run_q <= '0;
    end else if (!dut.relocate_busy) begin
      relocation_run_q <= '0;
    end else if (relocation_run_q != '1) begin
      relocation_run_q <= relocation_run_q + 1'b1;
    end
  end

  logic [3:0] step;
  logic [SLOT_W-1:0] search_index;
  logic [4:0] probe;
  logic second;
  logic third;
  int unsigned step_cycle;

  assign step = dut.u_relocate.step;
  assign search_index = dut.u_relocate.u_search.index;
  assign probe = dut.u_relocate.u_search.probe;
  assign second = dut.u_relocate.second;
  assign third = dut.u_relocate.third;

  always_comb begin
    unique case (step)
      4'd1: step_cycle = 0;
      4'd2: step_cycle = 1 + 32'(search_index);
      4'd3: step_cycle = 5;
      4'd4: step_cycle = 6 + 32'(probe);
      4'd5: step_cycle = 23;
      4'd6: step_cycle = !second ? 1 : (!third ? 6 : 24);
      4'd7: step_cycle = 25;
      4'd8: step_cycle = !second ? 2 : (!third ? 7 : 26);
      4'd9: step_cycle = !second ? 3 : (!third ? 8 : 27);
      4'd10: step_cycle = !second ? 4 : (!third ? 9 : 28);
      default: step_cycle = 0;
    endcase
  end

  // assertions
  always_comb begin
    if (started_q && rst_ni) begin

`ifdef CZA_CT_PROVE_BANK_WAIT
      assert (32'(wait_q) <= WAIT_BOUND);
      assert (32'(gap_q) <= GAP_BOUND);
      if (!held_q && !hold) begin
        assert (32'(gap_q) <= SHORT_GAP_BOUND);
      end
      assert (relocation_run_q <= 5'd29);

      // relocation steps
      assert (step <= 4'd10);
      if (dut.relocate_busy) begin
        assert (32'(relocation_run_q) == step_cycle);
        if (step == 4'd4) begin
          assert (probe <= 5'd16);
        end
        if (step >= 4'd6) begin
          assert (!third || second);
        end else begin
          assert (!third);
        end
        if (step == 4'd7) begin
          assert (third);
        end
        assert (!dut.u_valid && !dut.w_valid && (!dut.c_valid || dut.replay));
        assert (32'(gap_q) <= 32'(relocation_run_q) + 2);
      end
      if (dut.replay) begin
        assert (dut.c_valid);
      end
      if (dut.replay && !hold) begin
        assert (dut.issue);
      end

      // stages left empty by a gap
      if (gap_q >= WAIT_W'(1)) begin
        assert (!dut.c_valid || dut.replay);
      end
      if (gap_q >= WAIT_W'(2)) begin
        assert (!dut.u_valid);
      end
      if (gap_q >= WAIT_W'(3)) begin
        assert (!dut.w_valid);
      end
      if (watch_q) begin
        assert (dut.u_issue.packets_ahead == '0);
      end

      // event queue room
      assert (dut.u_events.batch_ahead <= dut.u_events.queue_count);
      assert (32'(dut.u_events.queue_count) + reserved <= 8);
      if (dut.relocate_busy && step <= 4'd8) begin
        assert (relocation_pushed_q == '0);
      end
      assert (relocation_pushed_q <= (dut.relocate_busy ? 2'd1 : 2'd2));

      // Every relocation in the wait belongs to an operation in C or U when the wait began or
      // to a maintenance operation issued in it. A gap that a relocation held costs at most
      // GAP_BOUND + 1 cycles with its issue, any other at most SHORT_GAP_BOUND + 1.
      assert (32'(relocations_q) + 32'(dut.c_valid) + 32'(dut.u_valid) + 32'(started_held)
              <= 32'(maintenance_q) + 2);
      assert (32'(maintenance_q) <= 4);
      assert (32'(relocations_q) <= 6);
      if (held_q || hold) begin
        assert (relocations >= 1);
        assert (32'(wait_q) <= (GAP_BOUND + 1) * (relocations - 1)
                               + (SHORT_GAP_BOUND + 1) * 32'(maintenance_q) + 32'(gap_q));
      end else begin
        assert (32'(wait_q) <= (GAP_BOUND + 1) * relocations
                               + (SHORT_GAP_BOUND + 1) * 32'(maintenance_q) + 32'(gap_q));
      end

      // maintenance issues in the wait are at least an interval apart
      if (maintenance_q != '0) begin
        assert (32'(wait_q) >= MAINT_INTERVAL * (32'(maintenance_q) - 1) + 32'(since_busy_q));
      end
      assert (32'(since_busy_q) <= MAINT_INTERVAL);
      if (u_slot.token_q) begin
        assert (32'(since_busy_q) == MAINT_INTERVAL);
      end else begin
        assert (u_slot.wait_q != '0);
        assert (since_busy_q >= SPACE_W'(u_slot.wait_q));
      end
`endif

`ifdef CZA_CT_COVER_BANK_GAP
      cover (32'(gap_q) == GAP_BOUND);
`endif

    end
  end

endmodule
