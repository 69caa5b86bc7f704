module cza_ct_resolve
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned FREE_W = ct_clog2(CFG.result_fifo_depth + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic [BANKS-1:0]                bank_result_valid_i,
  input  cza_ct_bank_result_t [BANKS-1:0] bank_result_i,
  output logic [BANKS-1:0][FREE_W-1:0]    result_free_o,
  input  logic                            seq_push_i,
  input  logic [BANK_W-1:0]               seq_bank_i,
  output logic                            result_valid_o,
  output cza_ct_result_t                  result_o,
  input  logic                            result_ready_i,
  output logic                            result_taken_o
);

  localparam int unsigned SEQ_COUNT_W = $clog2(CFG.inflight + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(CFG.result_fifo_depth + 1);

  logic [BANK_W-1:0] head_bank;
  logic seq_empty;
  logic seq_full;
  logic [SEQ_COUNT_W-1:0] seq_count;

  cza_ct_bank_result_t [BANKS-1:0] fifo_head;
  logic [BANKS-1:0] fifo_empty;
  logic [BANKS-1:0] fifo_full;
  logic [BANKS-1:0][FIFO_COUNT_W-1:0] fifo_count;
  logic [BANKS-1:0] head_select;
  logic [BANKS-1:0] fifo_pop;
  logic [BANKS-1:0][FREE_W-1:0] free_q;

  logic head_ready;
  cza_ct_bank_result_t head_result;
  logic load;
  logic out_valid_q;
  cza_ct_result_t out_q;

  // bank numbers in acceptance order
  cza_fifo #(
    .data_t(logic [BANK_W-1:0]),
    .DEPTH(CFG.inflight)
  ) u_sequence (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(seq_push_i),
    .push_data_i(seq_bank_i),
    .pop_i(load),
    .pop_data_o(head_bank),
    .empty_o(seq_empty),
    .full_o(seq_full),
    .count_o(seq_count)
  );

  // per-bank results
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cza_fifo #(
      .data_t(cza_ct_bank_result_t),
      .DEPTH(CFG.result_fifo_depth)
    ) u_results (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(bank_result_valid_i[b]),
      .push_data_i(bank_result_i[b]),
      .pop_i(fifo_pop[b]),
      .pop_data_o(fifo_head[b]),
      .empty_o(fifo_empty[b]),
      .full_o(fifo_full[b]),
      .count_o(fifo_count[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_q[b] <= FREE_W'(CFG.result_fifo_depth);
      end else begin
        free_q[b] <= free_q[b] - FREE_W'(bank_result_valid_i[b]) + FREE_W'(fifo_pop[b]);
      end
    end
  end

  // head selection
  always_comb begin
    head_result = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      head_select[b] = (32'(head_bank) == b);
      if (head_select[b]) begin
        head_result = fifo_head[b];
      end
    end
  end

  assign head_ready = !seq_empty && |(head_select & ~fifo_empty);

  // output register, refilled in the cycle it is taken
  assign load = head_ready && (!out_valid_q || result_ready_i);
  assign fifo_pop = head_select & {BANKS{load}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (result_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= head_result.result;
    end
  end

  assign result_valid_o = out_valid_q;
  assign result_o = out_q;
  assign result_taken_o = out_valid_q && result_ready_i;
  assign result_free_o = free_q;

`ifndef SYNTHESIS
  logic [SEQ_W-1:0] expected_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_seq <= '0;
    end else if (load) begin
      expected_seq <= expected_seq + 1'b1;
    end
  end

  in_order_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> (head_result.seq == expected_seq));
  sequence_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_push_i |-> (!seq_full || load));
  head_bank_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !seq_empty |-> (32'(head_bank) < BANKS));
  output_stable_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (result_valid_o && !result_ready_i) |=> (result_valid_o && $stable(result_o)));
  result_owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(seq_count) + 32'(out_valid_q) <= CFG.inflight);
  for (genvar b = 0; b < BANKS; b++) begin : g_check
    result_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_result_valid_i[b] |-> !fifo_full[b]);
    free_matches_fifo_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_q[b]) + 32'(fifo_count[b]) == CFG.result_fifo_depth);
  end
`endif

endmodule
