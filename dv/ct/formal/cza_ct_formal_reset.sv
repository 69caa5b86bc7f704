module cza_ct_formal_reset (
  input  logic clk_i,
  input  logic rst_ni,
  output logic started_o
);

  // reset for one cycle at the start, then run
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  assign started_o = started_q;

endmodule
