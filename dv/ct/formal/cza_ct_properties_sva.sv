module cza_ct_properties_sva
  import cza_ct_pkg::*;
  import cza_ct_latency_pkg::*;
#(
  parameter cza_ct_cfg_t CFG = CT_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned EVENT_FREE_W = ct_clog2(CFG.event_buffer_depth + 1),
  localparam int unsigned EVENT_LEVEL_W = ct_clog2(CFG.event_fifo_entries + 1)
) (
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input logic                                 req_valid_i,
  input logic                                 req_ready_i,
  input logic                                 result_valid_i,
  input logic                                 result_ready_i,
  input cza_ct_result_t                       result_i,
  input logic [BANKS-1:0]                     bank_result_valid_i,
  input cza_ct_bank_result_t [BANKS-1:0]      bank_result_i,
  input logic                                 event_valid_i,
  input logic                                 event_ready_i,
  input logic [BANKS-1:0][EVENT_FREE_W-1:0]   event_free_i,
  input logic [EVENT_LEVEL_W-1:0]             event_level_i,
  input logic [EVENT_KINDS-1:0]               drops_i,
  input logic                                 command_busy_i
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned SEQS = 2 ** SEQ_W;
  localparam int unsigned LATENCY_BOUND = ct_latency_bound(CFG.inflight, 1'b0);
  localparam int unsigned LATENCY_BOUND_COMMANDS = ct_latency_bound(CFG.inflight, 1'b1);

  // requests accepted and results taken
  logic accept;
  logic taken;
  logic [COUNT_W-1:0] accepted_q;
  logic [COUNT_W-1:0] taken_q;
  logic [COUNT_W-1:0] in_flight;
  logic [SEQ_W-1:0] oldest_seq;

  assign accept = req_valid_i && req_ready_i;
  assign taken = result_valid_i && result_ready_i;
  assign in_flight = accepted_q - taken_q;
  assign oldest_seq = SEQ_W'(taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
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
  logic [BANKS-1:0] owed;
  logic [BANKS-1:0] fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      produced_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_result_valid_i[b]) begin
          produced_q[bank_result_i[b].seq] <= 1'b1;
        end
      end
      if (taken) begin
        produced_q[oldest_seq] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (bank_result_valid_i[b]) begin
        produced_result_q[bank_result_i[b].seq] <= bank_result_i[b].result;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      owed[b] = 32'(SEQ_W'(bank_result_i[b].seq - oldest_seq)) < in_flight;
      fresh[b] = !produced_q[bank_result_i[b].seq];
    end
  end

  // the event path holds back after the port was not ready, until it is empty again
  logic event_stalled_q;
  logic event_path_empty;

  always_comb begin
    event_path_empty = (event_level_i == '0);
    for (int unsigned b = 0; b < BANKS; b++) begin
      event_path_empty &= (32'(event_free_i[b]) == CFG.event_buffer_depth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_stalled_q <= 1'b0;
    end else if (event_valid_i && !event_ready_i) begin
      event_stalled_q <= 1'b1;
    end else if (event_path_empty) begin
      event_stalled_q <= 1'b0;
    end
  end

  // acceptance cycle of every request in flight
  logic [COUNT_W-1:0] cycle_q;
  logic [COUNT_W-1:0] accepted_cycle_q [SEQS];
  logic [COUNT_W-1:0] oldest_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      accepted_cycle_q[SEQ_W'(accepted_q)] <= cycle_q;
    end
  end

  assign oldest_age = cycle_q - accepted_cycle_q[oldest_seq];

  // The bound applies only while the result port has been ready in every cycle since no request
  // was in flight, and the larger one applies when a command ran in that time.
  logic ready_run_q;
  logic commanded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_run_q <= 1'b1;
      commanded_q <= 1'b0;
    end else begin
      ready_run_q <= (in_flight == '0) || (ready_run_q && result_ready_i);
      commanded_q <= command_busy_i || (commanded_q && (in_flight != '0));
    end
  end

  // one result per accepted request, in acceptance order
  in_flight_bounded_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight <= COUNT_W'(CFG.inflight));
  result_owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i |-> in_flight != '0);
  result_in_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i |-> produced_q[oldest_seq] && result_i == produced_result_q[oldest_seq]);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bank_result_owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_result_valid_i[b] |-> owed[b]);
    bank_result_once_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_result_valid_i[b] |-> fresh[b]);
  end

  // every result within the latency bound
  latency_bound_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_run_q && (in_flight != '0)
    |-> oldest_age <= ((commanded_q || command_busy_i) ? COUNT_W'(LATENCY_BOUND_COMMANDS)
                                                       : COUNT_W'(LATENCY_BOUND)))
    else $error("result latency: oldest request %0d cycles old, bound %0d", oldest_age,
                (commanded_q || command_busy_i) ? LATENCY_BOUND_COMMANDS : LATENCY_BOUND);

  // no enabled event is dropped while the event port has been ready
  no_drop_when_ready_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    drops_i != '0 |-> $past(event_stalled_q));

endmodule
