module cza_ct_maint_slot_from_reset
@PORTS@

  localparam int unsigned AGE_W = $clog2(MAINT_INTERVAL + 1);

  logic started_q = 1'b0;
  logic rst_n;
  logic [AGE_W-1:0] since_reset;
  logic walking;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = rst_ni && started_q;

  // the initialisation walk of at least MAINT_INTERVAL rows keeps the queue empty and the
  // bank from issuing after every reset
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (walking) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign walking = 32'(since_reset) < MAINT_INTERVAL;

  cza_ct_maint_slot u_dut (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .queue_empty_i(queue_empty_i || walking),
    .issue_i(issue_i && !walking),
    .allow_o(allow_o)
  );

endmodule
