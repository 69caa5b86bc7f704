module cza_ct_dispatch_latency_harness
  import cza_ct_pkg::*;
#(
  parameter cza_ct_cfg_t CFG = CT_CFG_PROOF,
  // the longest a queue head waits for its bank; it only keeps the counters finite
  parameter int unsigned BANK_WAIT = 216,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned CREDITS = 6
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 hashed_valid_i,
  input  cza_ct_packet_t       hashed_i,
  input  logic [BANKS-1:0]     packet_pop_i,
  input  logic [BANKS-1:0]     maint_issue_i
);

  localparam int unsigned QUEUE_COUNT_W = ct_clog2(CFG.queue_depth + 1);
  localparam int unsigned WAIT_W = $clog2(BANK_WAIT + 3);
  localparam int unsigned SPACE_W = $clog2(MAINT_INTERVAL + 1);

  logic [BANKS-1:0] packet_valid;
  cza_ct_packet_t [BANKS-1:0] packet;
  logic dispatched;
  logic seq_push;
  logic [BANK_W-1:0] seq_bank;
  logic [BANKS-1:0] maint_allow;
  logic [BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count;

  cza_ct_dispatch #(
    .CFG(CFG),
    .CT_PRE_DISPATCH_CREDITS(CREDITS)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hashed_valid_i(hashed_valid_i),
    .hashed_i(hashed_i),
    .packet_valid_o(packet_valid),
    .packet_o(packet),
    .packet_pop_i(packet_pop_i),
    .dispatched_o(dispatched),
    .seq_push_o(seq_push),
    .seq_bank_o(seq_bank),
    .maint_allow_o(maint_allow),
    .maint_issue_i(maint_issue_i),
    .queue_count_o(queue_count)
  );

  logic started_q;

  cza_formal_reset u_reset (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_o(started_q)
  );

  // the intake's credits keep the buffer from overflowing, and every bank number is in range
  logic [$clog2(CREDITS + 1)-1:0] buffered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered_q <= '0;
    end else begin
      buffered_q <= buffered_q + hashed_valid_i - dispatched;
    end
  end

  // cycles each queue head has waited for its bank
  logic [BANKS-1:0][WAIT_W-1:0] bank_wait_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_wait_q[b] <= '0;
      end else if (!packet_valid[b] || packet_pop_i[b]) begin
        bank_wait_q[b] <= '0;
      end else if (bank_wait_q[b] <= WAIT_W'(BANK_WAIT)) begin
        bank_wait_q[b] <= bank_wait_q[b] + 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (hashed_valid_i) begin
        assume (32'(buffered_q) < CREDITS || dispatched);
      end
      assume (32'(hashed_i.bank) < BANKS);
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (packet_pop_i[b]) begin
          assume (packet_valid[b]);
        end
        if (maint_issue_i[b]) begin
          assume (maint_allow[b]);
        end
        if (packet_valid[b] && 32'(bank_wait_q[b]) == BANK_WAIT) begin
          assume (packet_pop_i[b]);
        end
      end
    end
  end

  // cycles the buffer head has waited for room in its bank queue
  logic [WAIT_W-1:0] head_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
    end else if (buffered_q == '0 || dispatched) begin
      head_wait_q <= '0;
    end else if (head_wait_q <= WAIT_W'(BANK_WAIT)) begin
      head_wait_q <= head_wait_q + 1'b1;
    end
  end

  // a queue head stays until it is popped
  logic [BANKS-1:0] head_kept_q;
  logic [BANKS-1:0][SEQ_W-1:0] head_seq_q;
  logic [BANKS-1:0][BANK_W-1:0] head_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_kept_q <= '0;
    end else begin
      head_kept_q <= packet_valid & ~packet_pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      head_seq_q[b] <= packet[b].seq;
      head_bank_q[b] <= packet[b].bank;
    end
  end

  // cycles since the last maintenance issue that found a packet waiting, saturating
  logic [BANKS-1:0][SPACE_W-1:0] since_busy_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_space
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_busy_q[b] <= SPACE_W'(MAINT_INTERVAL);
      end else if (maint_issue_i[b] && packet_valid[b]) begin
        since_busy_q[b] <= SPACE_W'(1);
      end else if (32'(since_busy_q[b]) < MAINT_INTERVAL) begin
        since_busy_q[b] <= since_busy_q[b] + 1'b1;
      end
    end
  end

  // fifo pointers and counts, for the induction
  function automatic logic pointers_agree(input int unsigned read_pointer,
                                          input int unsigned write_pointer,
                                          input int unsigned count, input int unsigned depth);
    return count <= depth && write_pointer < depth && read_pointer < depth
           && write_pointer == (read_pointer + count) % depth;
  endfunction

  localparam int unsigned POINTER_W = $clog2(CFG.queue_depth);
  localparam int unsigned SLOT_WAIT_W = ct_clog2(MAINT_INTERVAL);

  logic head_full;
  logic [BANKS-1:0][POINTER_W-1:0] queue_read;
  logic [BANKS-1:0][POINTER_W-1:0] queue_write;
  logic [BANKS-1:0] token;
  logic [BANKS-1:0][SLOT_WAIT_W-1:0] token_wait;

  for (genvar b = 0; b < BANKS; b++) begin : g_probe
    assign queue_read[b] = dut.g_bank[b].u_queue.u_fifo.read_pointer;
    assign queue_write[b] = dut.g_bank[b].u_queue.u_fifo.write_pointer;
    assign token[b] = dut.g_bank[b].u_maint_slot.token_q;
    assign token_wait[b] = dut.g_bank[b].u_maint_slot.wait_q;
  end

  always_comb begin
    head_full = 1'b0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (32'(dut.head.bank) == b) begin
        head_full = dut.queue_full[b];
      end
    end
  end

  // assertions
  always_comb begin
    if (started_q && rst_ni) begin
`ifdef CZA_CT_PROVE_DISPATCH_WAIT
      assert (head_wait_q <= WAIT_W'(BANK_WAIT));
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (head_kept_q[b]) begin
          assert (packet_valid[b] && packet[b].seq == head_seq_q[b]
                  && packet[b].bank == head_bank_q[b]);
        end
        if (maint_issue_i[b] && packet_valid[b]) begin
          assert (32'(since_busy_q[b]) >= MAINT_INTERVAL);
        end
      end

      // induction invariants
      assert (buffered_q == dut.buffer_count);
      assert (pointers_agree(32'(dut.u_buffer.u_fifo.read_pointer),
                             32'(dut.u_buffer.u_fifo.write_pointer), 32'(dut.buffer_count),
                             CREDITS));
      for (int unsigned i = 0; i < CREDITS; i++) begin
        if ((i + CREDITS - 32'(dut.u_buffer.u_fifo.read_pointer)) % CREDITS < 32'(buffered_q)) begin
          assert (32'(dut.u_buffer.u_fifo.storage[i].bank) < BANKS);
        end
      end
      if (buffered_q == '0) begin
        assert (head_wait_q == '0);
      end else begin
        if (head_full) begin
          assert (32'(head_wait_q) + 1 <= 32'(bank_wait_q[dut.head.bank]));
        end
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        assert (32'(bank_wait_q[b]) <= BANK_WAIT);
        if (!packet_valid[b]) begin
          assert (bank_wait_q[b] == '0);
        end
        assert (pointers_agree(32'(queue_read[b]), 32'(queue_write[b]), 32'(queue_count[b]),
                               CFG.queue_depth));
        assert (32'(since_busy_q[b]) <= MAINT_INTERVAL);
        if (token[b]) begin
          assert (32'(since_busy_q[b]) == MAINT_INTERVAL);
        end else begin
          assert (token_wait[b] != '0);
          assert (since_busy_q[b] >= SPACE_W'(token_wait[b]));
        end
      end
`endif
`ifdef CZA_CT_COVER_DISPATCH_WAIT
      cover (head_wait_q == WAIT_W'(BANK_WAIT));
`endif
    end
  end

endmodule
