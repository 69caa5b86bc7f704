module cza_formal_harness
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_PROOF,
  parameter int unsigned LATENCY_BOUND = 64
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           key_valid_i,
  input  cza_key_t       key_i,
  input  logic           result_ready_i,
  input  cza_axil_req_t  axil_req_i,
  input  logic [BANK_W-1:0] watch_bank_i,
  input  logic [ROW_W-1:0]  watch_row_i,
  input  logic              watch_slot_i,
  input  logic [SEQ_W-1:0]  watch_seq_i,
  input  cza_key_t          rule_key_i [2],
  input  logic              watch_key_i
);

  localparam int unsigned TUPLES = CFG.tuples;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned ROWS = CFG.rows;
  localparam int unsigned ENTRIES = CFG.reorder_entries;
  localparam int unsigned COUNT_W = SEQ_W + 2;
  localparam int unsigned AGE_W = $clog2(LATENCY_BOUND + 2);

  logic key_ready;
  logic result_valid;
  cza_result_t result;
  cza_axil_rsp_t axil_rsp;

  cza_acl_top #(
    .CFG(CFG)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .key_valid_i(key_valid_i),
    .key_ready_o(key_ready),
    .key_i(key_i),
    .result_valid_o(result_valid),
    .result_ready_i(result_ready_i),
    .result_o(result),
    .axil_req_i(axil_req_i),
    .axil_rsp_o(axil_rsp)
  );

  // reset for one cycle at the start
  logic started_q;

  cza_formal_reset u_reset (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_o(started_q)
  );

`ifdef CZA_FORMAL_READY
  always_comb begin
    assume (result_ready_i);
  end
`endif

  // back-to-back keys, each positive in every tuple
`ifdef CZA_FORMAL_WORST
  always_comb begin
    assume (key_valid_i);
    assume (dut.positive == '1);
  end
`endif

  // the watched slot and seq stay put
  logic [SEQ_W-1:0] watch_seq_q;
  logic [BANK_W-1:0] watch_bank_q;
  logic [ROW_W-1:0] watch_row_q;
  logic watch_slot_q;

  always_ff @(posedge clk_i) begin
    watch_bank_q <= watch_bank_i;
    watch_row_q <= watch_row_i;
    watch_slot_q <= watch_slot_i;
    watch_seq_q <= watch_seq_i;
  end

  always_comb begin
    assume (32'(watch_bank_i) < BANKS);
    assume (32'(watch_row_i) < ROWS);
    if (started_q) begin
      assume (watch_bank_i == watch_bank_q);
      assume (watch_row_i == watch_row_q);
      assume (watch_slot_i == watch_slot_q);
      assume (watch_seq_i == watch_seq_q);
    end
  end

  // a small rule load at the command processor: add, delete and commit over two symbolic keys
`ifdef CZA_PROVE_BLOOM
  cza_key_t rule_key_q [2];
  cza_cmd_t command;

  always_ff @(posedge clk_i) begin
    rule_key_q <= rule_key_i;
  end

  assign command = dut.u_update_engine.cmd;

  function automatic logic payload_holds(input cza_cmd_t cmd, input cza_key_t key);
    logic equal;
    equal = 1'b1;
    for (int unsigned w = 0; w < KEY_WORDS - 1; w++) begin
      equal &= (cmd.payload[2+w] == key[32*w+:32]);
    end
    equal &= (cmd.payload[11][KEY_W-32*(KEY_WORDS-1)-1:0] == key[KEY_W-1:32*(KEY_WORDS-1)]);
    return equal;
  endfunction

  always_comb begin
    if (started_q) begin
      assume (rule_key_i == rule_key_q);
    end
    assume ((key_i == rule_key_i[0]) || (key_i == rule_key_i[1]));
    if (dut.u_update_engine.cmd_valid) begin
      assume (command.framing == STATUS_OK);
      assume (command.opcode inside {OPCODE_ADD, OPCODE_DELETE, OPCODE_COMMIT});
      if (command.opcode == OPCODE_COMMIT) begin
        assume (command.length == '0);
      end else begin
        assume (command.length == 8'd12);
        assume (command.payload[0][4:1] == '0);
        assume (payload_holds(command, rule_key_i[0]) || payload_holds(command, rule_key_i[1]));
      end
    end
  end
`endif

  // accepted and emitted keys
  logic accept;
  logic emit;
  logic [SEQ_W-1:0] emit_seq;
  logic [COUNT_W-1:0] accepted_q;
  logic [COUNT_W-1:0] emitted_q;
  logic [COUNT_W-1:0] in_flight;
  logic watch_generation_q;

  assign accept = dut.key_accept;
  assign emit = dut.emit;
  assign emit_seq = dut.u_reorder_resolve.output_head.seq;
  assign in_flight = accepted_q - emitted_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      emitted_q <= '0;
    end else begin
      accepted_q <= accepted_q + COUNT_W'(accept);
      emitted_q <= emitted_q + COUNT_W'(emit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && (dut.alloc_seq == watch_seq_q)) begin
      watch_generation_q <= dut.generation;
    end
  end

  // Any one key can be picked at its acceptance, which covers every key. It leaves when the
  // keys counted ahead of it have been emitted and it is emitted itself. The age saturates one
  // past the bound.
  logic watching_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      ahead_q <= '0;
      age_q <= '0;
    end else if (watching_q) begin
      if (emit) begin
        if (ahead_q == '0) begin
          watching_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (age_q <= AGE_W'(LATENCY_BOUND)) begin
        age_q <= age_q + 1'b1;
      end
    end else if (accept && watch_key_i) begin
      watching_q <= 1'b1;
      ahead_q <= in_flight - COUNT_W'(emit);
      age_q <= AGE_W'(1);
    end
  end

  // shadow of the watched slot, taken from the update accesses at the bank port
  logic watch_access;
  cza_bank_req_t watch_request;
  logic [1:0] watch_valid_q;
  logic [TUPLE_W-1:0] watch_tuple_q;
  cza_key_t watch_key_q;

  assign watch_access = dut.update_valid[watch_bank_q]
                        && (dut.update[watch_bank_q].row == watch_row_q)
                        && (dut.update[watch_bank_q].slot == watch_slot_q);
  assign watch_request = dut.update[watch_bank_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_valid_q <= '0;
    end else if (watch_access) begin
      unique case (watch_request.op)
        BANK_OP_WRITE, BANK_OP_VALID_WRITE: watch_valid_q <= watch_request.valid;
        BANK_OP_SETTLE: watch_valid_q <= {2{watch_valid_q[watch_request.generation]}};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_access && (watch_request.op == BANK_OP_WRITE)) begin
      watch_tuple_q <= watch_request.data.tuple;
      watch_key_q <= watch_request.data.key;
    end
  end

  // assertions
  always_comb begin
    if (started_q && rst_ni) begin

`ifdef CZA_PROVE_GENERATION
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (dut.u_bank_dispatch.probe_valid_o[b]) begin
          if (dut.u_bank_dispatch.probe_o[b].seq == watch_seq_q) begin
            assert (dut.u_bank_dispatch.probe_o[b].generation == watch_generation_q);
          end
        end
      end
`endif

`ifdef CZA_PROVE_BLOOM
      if (dut.bloom_valid && watch_valid_q[dut.bloom_tag.generation]
          && (32'(watch_tuple_q) < TUPLES)
          && (watch_key_q == cza_mask_key(dut.bloom_tag.key, dut.tuple_cfg[watch_tuple_q]))) begin
        assert (dut.positive[watch_tuple_q]);
      end
`endif

`ifdef CZA_COVER_BLOOM
      cover (dut.bloom_valid && watch_valid_q[dut.bloom_tag.generation]
             && (watch_key_q == cza_mask_key(dut.bloom_tag.key, dut.tuple_cfg[watch_tuple_q])));
`endif

`ifdef CZA_PROVE_ORDER
      assert (in_flight <= COUNT_W'(ENTRIES + 16));
      if (emit) begin
        assert (in_flight != '0);
        assert (emit_seq == SEQ_W'(emitted_q));
      end
`endif

`ifdef CZA_PROVE_LATENCY
      if (watching_q) begin
        assert (age_q <= AGE_W'(LATENCY_BOUND));
      end
`endif

    end
  end

endmodule
