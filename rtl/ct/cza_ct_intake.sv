module cza_ct_intake
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter int unsigned CT_PRE_DISPATCH_CREDITS = 8,
  localparam int unsigned INFLIGHT_W = ct_clog2(CFG.inflight + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  req_valid_i,
  input  cza_ct_req_t           req_i,
  output logic                  req_ready_o,
  input  logic                  enable_i,
  input  logic                  init_busy_i,
  input  logic                  dispatched_i,
  input  logic                  result_taken_i,
  output logic                  canon_valid_o,
  output cza_ct_canon_t         canon_o,
  output logic [INFLIGHT_W-1:0] inflight_o,
  output logic                  accepted_o
);

  localparam int unsigned CREDIT_W = ct_clog2(CT_PRE_DISPATCH_CREDITS + 1);

  logic accept;
  logic ready_q;
  logic [CREDIT_W-1:0] credits_q;
  logic [CREDIT_W-1:0] credits_next;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [INFLIGHT_W-1:0] inflight_next;
  logic [SEQ_W-1:0] seq_q;

  logic capture_valid_q;
  cza_ct_req_t capture_q;
  logic [SEQ_W-1:0] capture_seq_q;

  logic order_valid_q;
  cza_ct_req_t order_q;
  logic [SEQ_W-1:0] order_seq_q;
  logic order_swapped_q;

  assign accept = req_valid_i && ready_q;

  // credits and requests in flight
  assign credits_next = credits_q - CREDIT_W'(accept) + CREDIT_W'(dispatched_i);
  assign inflight_next = inflight_q + INFLIGHT_W'(accept) - INFLIGHT_W'(result_taken_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(CT_PRE_DISPATCH_CREDITS);
      inflight_q <= '0;
      seq_q <= '0;
      ready_q <= 1'b0;
    end else begin
      credits_q <= credits_next;
      inflight_q <= inflight_next;
      if (accept) begin
        seq_q <= seq_q + 1'b1;
      end
      ready_q <= enable_i && !init_busy_i && (credits_next != '0)
                 && (32'(inflight_next) < CFG.inflight);
    end
  end

  // stage 1: capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      capture_q <= req_i;
      capture_seq_q <= seq_q;
    end
  end

  // stage 2: endpoint order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= capture_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      order_q <= capture_q;
      order_seq_q <= capture_seq_q;
      order_swapped_q <= ct_swapped(capture_q);
    end
  end

  // swap mux, consumed by the first hash stage
  always_comb begin
    canon_o.seq = order_seq_q;
    canon_o.key = ct_canonical_key(order_q, order_swapped_q);
    canon_o.swapped = order_swapped_q;
    canon_o.flags = order_q.flags;
    canon_o.commit = order_q.commit;
    canon_o.mark = order_q.mark;
  end

  assign canon_valid_o = order_valid_q;
  assign req_ready_o = ready_q;
  assign inflight_o = inflight_q;
  assign accepted_o = accept;

`ifndef SYNTHESIS
  credits_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(credits_q) <= CT_PRE_DISPATCH_CREDITS);
  credit_return_owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatched_i |-> (32'(credits_q) < CT_PRE_DISPATCH_CREDITS));
  accept_with_credit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> (credits_q != '0));
  inflight_limit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(inflight_q) <= CFG.inflight);
  accept_below_limit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> (32'(inflight_q) < CFG.inflight));
  taken_owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_taken_i |-> (inflight_q != '0));
  segment_holds_credits_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(capture_valid_q) + 32'(order_valid_q) + 32'(credits_q) <= CT_PRE_DISPATCH_CREDITS);
  ready_only_when_enabled_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_ready_o |-> $past(enable_i && !init_busy_i));
  canon_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    canon_valid_o |-> ({canon_o.key.addr_lo, canon_o.key.port_lo}
                       <= {canon_o.key.addr_hi, canon_o.key.port_hi}));
`endif

endmodule
