module cza_ct_maint_slot
  import cza_ct_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  input  logic queue_empty_i,
  input  logic issue_i,
  output logic allow_o
);

  localparam int unsigned WAIT_W = ct_clog2(MAINT_INTERVAL);

  logic token_q;
  logic [WAIT_W-1:0] wait_q;

  // a token is earned MAINT_INTERVAL cycles after the last issue and kept until a packet-busy
  // issue consumes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= 1'b1;
      wait_q <= '0;
    end else if (issue_i) begin
      token_q <= token_q && queue_empty_i;
      wait_q <= WAIT_W'(1);
    end else if (!token_q) begin
      if (32'(wait_q) == MAINT_INTERVAL - 1) begin
        token_q <= 1'b1;
      end
      wait_q <= wait_q + 1'b1;
    end
  end

  assign allow_o = queue_empty_i || token_q;

`ifndef SYNTHESIS
  issue_allowed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i |-> allow_o);

  // cycles since the last issue that found packets waiting, saturating
  logic [WAIT_W:0] since_busy_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_busy_issue <= (WAIT_W + 1)'(MAINT_INTERVAL);
    end else if (issue_i && !queue_empty_i) begin
      since_busy_issue <= (WAIT_W + 1)'(1);
    end else if (32'(since_busy_issue) < MAINT_INTERVAL) begin
      since_busy_issue <= since_busy_issue + 1'b1;
    end
  end

  busy_issue_spacing_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_i && !queue_empty_i) |-> (32'(since_busy_issue) >= MAINT_INTERVAL));
`endif

endmodule
