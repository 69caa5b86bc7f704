module cza_ct_formal_harness
  import cza_ct_pkg::*;
#(
  parameter cza_ct_cfg_t CFG = CT_CFG_PROOF
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             req_valid_i,
  input  cza_ct_req_t      req_i,
  input  logic             result_ready_i,
  input  logic             event_ready_i,
  input  cza_ct_axil_req_t axil_req_i
);

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned SEQS = 2 ** SEQ_W;

  logic req_ready;
  logic result_valid;
  cza_ct_result_t result;
  logic event_valid;
  cza_ct_event_t event_data;
  cza_ct_axil_rsp_t axil_rsp;

  cza_ct_top #(
    .CFG(CFG)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready),
    .req_i(req_i),
    .result_valid_o(result_valid),
    .result_ready_i(result_ready_i),
    .result_o(result),
    .event_valid_o(event_valid),
    .event_ready_i(event_ready_i),
    .event_o(event_data),
    .axil_req_i(axil_req_i),
    .axil_rsp_o(axil_rsp)
  );

  logic started_q;

  cza_formal_reset u_reset (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_o(started_q)
  );

  // an offered bus address or data stays until it is taken
  cza_ct_axil_req_t axil_req_q;
  cza_ct_axil_rsp_t axil_rsp_q;

  always_ff @(posedge clk_i) begin
    axil_req_q <= axil_req_i;
    axil_rsp_q <= axil_rsp;
  end

  always_comb begin
    if (!started_q) begin
      assume (!axil_req_i.aw_valid && !axil_req_i.w_valid && !axil_req_i.ar_valid);
    end else begin
      if (axil_req_q.aw_valid && !axil_rsp_q.aw_ready) begin
        assume (axil_req_i.aw_valid && axil_req_i.aw_addr == axil_req_q.aw_addr
                && axil_req_i.aw_prot == axil_req_q.aw_prot);
      end
      if (axil_req_q.w_valid && !axil_rsp_q.w_ready) begin
        assume (axil_req_i.w_valid && axil_req_i.w_data == axil_req_q.w_data
                && axil_req_i.w_strb == axil_req_q.w_strb);
      end
      if (axil_req_q.ar_valid && !axil_rsp_q.ar_ready) begin
        assume (axil_req_i.ar_valid && axil_req_i.ar_addr == axil_req_q.ar_addr
                && axil_req_i.ar_prot == axil_req_q.ar_prot);
      end
    end
  end

`ifdef CZA_CT_FORMAL_EVENT_READY
  always_comb begin
    assume (event_ready_i);
  end
`endif

  // parsed commands are a free input, held until the processor takes them
  logic command_valid_q;
  logic command_ready_q;
  cza_ct_cmd_t command_q;

  always_ff @(posedge clk_i) begin
    command_valid_q <= dut.cmd_valid;
    command_ready_q <= dut.cmd_ready;
    command_q <= dut.cmd;
  end

  always_comb begin
    if (started_q && command_valid_q && !command_ready_q) begin
      assume (dut.cmd_valid && dut.cmd == command_q);
    end
  end

  // the tick is a free value, and a tick advance starts a pass only after the last one ended
  logic advance_q;

  always_ff @(posedge clk_i) begin
    advance_q <= dut.u_aging.advance_q;
  end

  always_comb begin
    if (!started_q) begin
      assume (!dut.u_aging.advance_q);
    end else if (dut.u_aging.advance_q) begin
      assume (!advance_q && !dut.u_aging.pass_active_o);
    end
  end

  // requests accepted and results taken
  logic accept;
  logic taken;
  logic [COUNT_W-1:0] accepted_q;
  logic [COUNT_W-1:0] taken_q;
  logic [COUNT_W-1:0] in_flight;
  logic [SEQ_W-1:0] oldest_seq;

  assign accept = req_valid_i && req_ready;
  assign taken = result_valid && result_ready_i;
  assign in_flight = accepted_q - taken_q;
  assign oldest_seq = SEQ_W'(taken_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      taken_q <= '0;
    end else begin
      accepted_q <= accepted_q + COUNT_W'(accept);
      taken_q <= taken_q + COUNT_W'(taken);
    end
  end

  // results produced by the banks, by sequence number, until they are taken at the port
  logic [SEQS-1:0] produced_q;
  cza_ct_result_t produced_result_q [SEQS];
  logic [BANKS-1:0] bank_result_valid;
  cza_ct_bank_result_t [BANKS-1:0] bank_result;
  logic [BANKS-1:0] owed;
  logic [BANKS-1:0] fresh;

  assign bank_result_valid = dut.bank_result_valid;
  assign bank_result = dut.bank_result;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      produced_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_result_valid[b]) begin
          produced_q[bank_result[b].seq] <= 1'b1;
        end
      end
      if (taken) begin
        produced_q[oldest_seq] <= 1'b0;
      end
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (bank_result_valid[b]) begin
        produced_result_q[bank_result[b].seq] <= bank_result[b].result;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      owed[b] = COUNT_W'(SEQ_W'(bank_result[b].seq - oldest_seq)) < in_flight;
      fresh[b] = !produced_q[bank_result[b].seq];
    end
  end

  // assertions
  always_comb begin
    if (started_q && rst_ni) begin

`ifdef CZA_CT_PROVE_ORDER
      assert (in_flight <= COUNT_W'(CFG.inflight));
      if (result_valid) begin
        assert (in_flight != '0);
        assert (produced_q[oldest_seq]);
        assert (result == produced_result_q[oldest_seq]);
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_result_valid[b]) begin
          assert (owed[b]);
          assert (fresh[b]);
        end
      end
`endif

`ifdef CZA_CT_COVER_TOP
      cover (accept);
      cover (result_valid);
      cover (dut.bank_event_valid != '0);
      cover (event_valid);
`endif

`ifdef CZA_CT_PROVE_EVENTS
      assert (dut.drops == '0);
      assert (dut.create_drops == '0);
      assert (dut.expire_drops == '0);
`endif

    end
  end

endmodule
