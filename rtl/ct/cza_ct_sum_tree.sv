module cza_ct_sum_tree #(
  parameter int unsigned COUNT = 8,
  parameter int unsigned WIDTH = 1,
  parameter int unsigned SUM_W = 4
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic [COUNT-1:0][WIDTH-1:0] values_i,
  output logic [SUM_W-1:0]            sum_o
);

  // two register stages: groups of four, then the group sums
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (COUNT + GROUP - 1) / GROUP;
  localparam int unsigned PADDED = GROUPS * GROUP;

  logic [PADDED-1:0][WIDTH-1:0] padded;
  logic [GROUPS-1:0][SUM_W-1:0] group_sum;
  logic [GROUPS-1:0][SUM_W-1:0] group_sum_q;
  logic [SUM_W-1:0] total;
  logic [SUM_W-1:0] total_q;

  always_comb begin
    padded = '0;
    padded[COUNT-1:0] = values_i;
  end

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_sum[g] = '0;
      for (int unsigned i = 0; i < GROUP; i++) begin
        group_sum[g] += SUM_W'(padded[g*GROUP+i]);
      end
    end
  end

  always_comb begin
    total = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      total += group_sum_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_sum_q <= '0;
      total_q <= '0;
    end else begin
      group_sum_q <= group_sum;
      total_q <= total;
    end
  end

  assign sum_o = total_q;

`ifndef SYNTHESIS
  initial begin
    assert (GROUPS <= GROUP)
    else $fatal(1, "cza_ct_sum_tree: at most %0d values", GROUP * GROUP);
    assert (SUM_W >= $clog2(COUNT * ((1 << WIDTH) - 1) + 1))
    else $fatal(1, "cza_ct_sum_tree: sum too narrow");
  end
`endif

endmodule
