module cza_ct_hash
  import cza_ct_pkg::*;
#(
  parameter type tag_t = logic
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                in_valid_i,
  input  cza_ct_key_t         key_i,
  input  tag_t                tag_i,
  input  cza_ct_matrix_t      matrix_i,
  output logic                out_valid_o,
  output logic [HASH_W-1:0]   hash_o,
  output tag_t                tag_o
);

  // sixteen key bits per partial keeps the first stage at four xor levels
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (KEY_W + GROUP - 1) / GROUP;

  logic [KEY_W-1:0] key_bits;
  logic [GROUPS-1:0][HASH_W-1:0] partial;
  logic [GROUPS-1:0][HASH_W-1:0] partial_q;
  logic partial_valid_q;
  tag_t partial_tag_q;
  logic [HASH_W-1:0] folded;
  logic [HASH_W-1:0] hash_q;
  logic hash_valid_q;
  tag_t hash_tag_q;

  assign key_bits = key_i;

  // stage 1: and-xor per group
  always_comb begin
    partial = '0;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      partial[i / GROUP] = partial[i / GROUP] ^ (matrix_i[i] & {HASH_W{key_bits[i]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q <= 1'b0;
      hash_valid_q <= 1'b0;
    end else begin
      partial_valid_q <= in_valid_i;
      hash_valid_q <= partial_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      partial_q <= partial;
      partial_tag_q <= tag_i;
    end
  end

  // stage 2: fold the groups
  always_comb begin
    folded = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      folded = folded ^ partial_q[g];
    end
  end

  always_ff @(posedge clk_i) begin
    if (partial_valid_q) begin
      hash_q <= folded;
      hash_tag_q <= partial_tag_q;
    end
  end

  assign out_valid_o = hash_valid_q;
  assign hash_o = hash_q;
  assign tag_o = hash_tag_q;

`ifndef SYNTHESIS
  fixed_latency_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o == $past(in_valid_i, 2));
`endif

endmodule
