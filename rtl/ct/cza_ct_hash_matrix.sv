module cza_ct_hash_matrix
  import cza_ct_pkg::*;
#(
  parameter int unsigned FIRST_BIT = 0,
  parameter int unsigned BITS = HASH_W / 2,
  localparam int unsigned INDEX_W = $clog2(KEY_W)
) (
  input  logic                        clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input  logic                        write_i,
  input  logic [INDEX_W-1:0]          write_index_i,
  input  logic [BITS-1:0]             write_data_i,
  input  logic [INDEX_W-1:0]          read_index_i,
  output logic [BITS-1:0]             read_data_o,
  output logic [KEY_W-1:0][BITS-1:0]  matrix_o
);

  typedef logic [KEY_W-1:0][BITS-1:0] slice_t;

  function automatic slice_t reset_slice();
    slice_t slice;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      slice[i] = CT_MATRIX_RESET[i][FIRST_BIT+:BITS];
    end
    return slice;
  endfunction

  localparam slice_t RESET = reset_slice();

  slice_t matrix_q;

  // storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_q <= RESET;
    end else if (write_i) begin
      matrix_q[write_index_i] <= write_data_i;
    end
  end

  // readback, selected in the data cycle
  assign read_data_o = matrix_q[read_index_i];

  assign matrix_o = matrix_q;

`ifndef SYNTHESIS
  write_index_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i |-> 32'(write_index_i) < KEY_W);
`endif

endmodule
