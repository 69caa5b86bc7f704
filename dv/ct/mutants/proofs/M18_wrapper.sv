module @UNIT@_from_reset
@PORTS@

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  @UNIT@ #(
    .CFG(CFG)
  ) u_dut (
    .*,
    .rst_ni(rst_ni && started_q)
  );

endmodule
