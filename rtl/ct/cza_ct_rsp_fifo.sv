module cza_ct_rsp_fifo
  import cza_ct_pkg::*;
#(
  parameter int unsigned DEPTH = 64,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic               rsp_valid_i,
  input  cza_ct_rsp_t        rsp_i,
  output logic [COUNT_W-1:0] room_o,
  input  logic               pop_i,
  output logic [31:0]        word_o,
  output logic [COUNT_W-1:0] level_o
);

  localparam int unsigned WORDS_W = $bits(rsp_i.words);

  // a response is staged whole and written one word per cycle, and its words stay hidden
  // from the level until the last one is in
  cza_ct_rsp_t staged_q;
  logic staging_q;
  logic [WORDS_W-1:0] index_q;
  logic [COUNT_W-1:0] room_q;
  logic [31:0] push_word;
  logic push;
  logic last;
  logic staging;
  logic empty;
  logic full;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] count_next;

  always_comb begin
    push_word = {staged_q.tag, 4'b0, staged_q.words, staged_q.status};
    for (int unsigned i = 1; i <= MAX_RESULT_WORDS; i++) begin
      if (index_q == WORDS_W'(i)) begin
        push_word = staged_q.result[i-1];
      end
    end
  end

  assign push = staging_q;
  assign last = (index_q == staged_q.words);
  assign staging = rsp_valid_i || (staging_q && !last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= 1'b0;
      index_q <= '0;
    end else begin
      staging_q <= staging;
      if (rsp_valid_i) begin
        index_q <= '0;
      end else if (staging_q) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      staged_q <= rsp_i;
    end
  end

  cza_fifo #(
    .data_t(logic [31:0]),
    .DEPTH(DEPTH)
  ) u_words (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(push),
    .push_data_i(push_word),
    .pop_i(pop_i),
    .pop_data_o(word_o),
    .empty_o(empty),
    .full_o(full),
    .count_o(count)
  );

  // room for the next response, none while one is staged
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      room_q <= staging ? '0 : COUNT_W'(DEPTH) - count_next;
    end
  end

  assign room_o = room_q;
  assign level_o = staging_q ? count - COUNT_W'(index_q) : count;

`ifndef SYNTHESIS
  fits_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i |-> !staging_q && (32'(rsp_i.words) + 1 <= 32'(room_q)));
  words_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i |-> 32'(rsp_i.words) <= MAX_RESULT_WORDS);
  no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> !full || pop_i);
  no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> !empty && (level_o != '0));
`endif

endmodule
