module cza_ct_cmd_fifo
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned COUNT_W = $clog2(CFG.cmd_fifo_words + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               push_i,
  input  logic               push_header_i,
  input  logic [31:0]        push_word_i,
  input  logic               pop_i,
  output logic               pop_header_o,
  output logic [31:0]        pop_word_o,
  output logic               empty_o,
  output logic               full_o,
  output logic [COUNT_W-1:0] count_o
);

  typedef struct packed {
    logic header;
    logic [31:0] word;
  } cmd_word_t;

  cmd_word_t push_data;
  cmd_word_t pop_data;

  assign push_data.header = push_header_i;
  assign push_data.word = push_word_i;

  cza_fifo #(
    .data_t(cmd_word_t),
    .DEPTH(CFG.cmd_fifo_words)
  ) u_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(push_i),
    .push_data_i(push_data),
    .pop_i(pop_i),
    .pop_data_o(pop_data),
    .empty_o(empty_o),
    .full_o(full_o),
    .count_o(count_o)
  );

  assign pop_header_o = pop_data.header;
  assign pop_word_o = pop_data.word;

endmodule
