module cza_max_tree
  import cza_pkg::*;
#(
  parameter type result_t = cza_pkg::cza_result_t,
  parameter type tag_t = logic,
  parameter int unsigned LEAVES = 2,
  localparam int unsigned LEVELS = $clog2(LEAVES)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 in_valid_i,
  input  tag_t                 in_tag_i,
  input  result_t [LEAVES-1:0] in_result_i,
  output logic                 out_valid_o,
  output tag_t                 out_tag_o,
  output result_t              out_result_o
);

  localparam int unsigned PADDED = 1 << LEVELS;

  if (LEAVES < 2) begin : g_check
    $error("cza_max_tree needs at least two leaves");
  end

  result_t leaf[PADDED];
  result_t node[1:PADDED-1];
  logic [LEVELS-1:0] valid_q;
  tag_t tag_q[LEVELS];

  // leaves, padded with misses
  for (genvar i = 0; i < PADDED; i++) begin : g_leaf
    if (i < LEAVES) begin : g_input
      assign leaf[i] = in_result_i[i];
    end else begin : g_pad
      assign leaf[i] = '0;
    end
  end

  // node i keeps the better of 2i and 2i+1, the lower one on a tie
  for (genvar i = 1; i < PADDED; i++) begin : g_node
    result_t left;
    result_t right;

    if (2 * i >= PADDED) begin : g_from_leaves
      assign left = leaf[2*i-PADDED];
      assign right = leaf[2*i+1-PADDED];
    end else begin : g_from_nodes
      assign left = node[2*i];
      assign right = node[2*i+1];
    end

    always_ff @(posedge clk_i) begin
      node[i] <= (cza_rank(right) > cza_rank(left)) ? right : left;
    end
  end

  // valid and tag alongside
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= in_valid_i;
      for (int unsigned k = 1; k < LEVELS; k++) begin
        valid_q[k] <= valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= in_tag_i;
    for (int unsigned k = 1; k < LEVELS; k++) begin
      tag_q[k] <= tag_q[k-1];
    end
  end

  assign out_valid_o = valid_q[LEVELS-1];
  assign out_tag_o = tag_q[LEVELS-1];
  assign out_result_o = node[1];

`ifndef SYNTHESIS
  valid_latency_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> $past(in_valid_i, LEVELS));
`endif

endmodule
