module cza_ct_resolve_latency_harness
  import cza_ct_pkg::*;
#(
  parameter cza_ct_cfg_t CFG = CT_CFG_PROOF,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned FREE_W = ct_clog2(CFG.result_fifo_depth + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic [BANKS-1:0]                bank_result_valid_i,
  input  cza_ct_bank_result_t [BANKS-1:0] bank_result_i,
  input  logic                            seq_push_i,
  input  logic [BANK_W-1:0]               seq_bank_i
);

  localparam int unsigned OWED_W = $clog2(CFG.inflight + 1);

  logic [BANKS-1:0][FREE_W-1:0] result_free;
  logic result_valid;
  cza_ct_result_t result;
  logic result_taken;

  cza_ct_resolve #(
    .CFG(CFG)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .bank_result_valid_i(bank_result_valid_i),
    .bank_result_i(bank_result_i),
    .result_free_o(result_free),
    .seq_push_i(seq_push_i),
    .seq_bank_i(seq_bank_i),
    .result_valid_o(result_valid),
    .result_o(result),
    .result_ready_i(1'b1),
    .result_taken_o(result_taken)
  );

  logic started_q;

  cza_formal_reset u_reset (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_o(started_q)
  );

  // requests owed a result, as the intake's in-flight count keeps them
  logic [OWED_W-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(seq_push_i) - OWED_W'(result_taken);
    end
  end

  // a bank pushes a result only into room it has seen, and only for a request in flight
  always_comb begin
    if (started_q && rst_ni) begin
      if (seq_push_i) begin
        assume (32'(owed_q) < CFG.inflight);
        assume (32'(seq_bank_i) < BANKS);
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_result_valid_i[b]) begin
          assume (result_free[b] != '0);
        end
      end
    end
  end

  // assertions
  always_comb begin
    if (started_q && rst_ni) begin
`ifdef CZA_CT_PROVE_RESOLVE_WAIT
      if (dut.head_ready) begin
        assert (dut.load);
      end
      if (result_valid) begin
        assert (result_taken);
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        assert (32'(result_free[b]) + 32'(dut.fifo_count[b]) == CFG.result_fifo_depth);
      end
      assert (32'(dut.seq_count) + 32'(result_valid) <= CFG.inflight);

      // induction invariant
      assert (32'(dut.seq_count) + 32'(result_valid) == 32'(owed_q));
`endif
    end
  end

endmodule
