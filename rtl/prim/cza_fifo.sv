module cza_fifo #(
  parameter type data_t = logic [31:0],
  parameter int unsigned DEPTH = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               push_i,
  input  data_t              push_data_i,
  input  logic               pop_i,
  output data_t              pop_data_o,
  output logic               empty_o,
  output logic               full_o,
  output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned POINTER_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  data_t storage [DEPTH];
  logic [POINTER_W-1:0] read_pointer;
  logic [POINTER_W-1:0] write_pointer;
  logic [COUNT_W-1:0] count;

  function automatic logic [POINTER_W-1:0] advance(input logic [POINTER_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer <= '0;
      write_pointer <= '0;
      count <= '0;
    end else begin
      if (push_i) begin
        write_pointer <= advance(write_pointer);
      end
      if (pop_i) begin
        read_pointer <= advance(read_pointer);
      end
      count <= count + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage[write_pointer] <= push_data_i;
    end
  end

  assign pop_data_o = storage[read_pointer];
  assign empty_o = (count == '0);
  assign full_o = (32'(count) == DEPTH);
  assign count_o = count;

`ifndef SYNTHESIS
  no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (!full_o || pop_i));
  no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);
`endif

endmodule
