module cza_mask_hash
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type key_tag_t = cza_pkg::cza_key_tag_t,
  localparam int unsigned TUPLES = CFG.tuples
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             in_valid_i,
  input  key_tag_t                         in_tag_i,
  input  cza_tuple_cfg_t [TUPLES-1:0]      tuple_cfg_i,
  output logic                             out_valid_o,
  output key_tag_t                         out_tag_o,
  output logic [TUPLES-1:0][HASH_W-1:0]    out_hash_o
);

  localparam int unsigned STAGES = 3;

  logic [STAGES-1:0] valid_q;
  key_tag_t [STAGES-1:0] tag_q;
  cza_key_t [TUPLES-1:0] masked_key_q;

  // valid and tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[STAGES-2:0], in_tag_i};
  end

  // mask and hash per tuple
  for (genvar t = 0; t < TUPLES; t++) begin : g_tuple
    always_ff @(posedge clk_i) begin
      masked_key_q[t] <= cza_mask_key(in_tag_i.key, tuple_cfg_i[t]);
    end

    cza_h3_unit #(
      .CFG(CFG)
    ) u_h3_unit (
      .clk_i(clk_i),
      .masked_key_i(masked_key_q[t]),
      .tuple_i(TUPLE_W'(t)),
      .hash_o(out_hash_o[t])
    );
  end

  assign out_valid_o = valid_q[STAGES-1];
  assign out_tag_o = tag_q[STAGES-1];

`ifndef SYNTHESIS
  for (genvar t = 0; t < TUPLES; t++) begin : g_check
    prefix_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tuple_cfg_i[t].src_len <= 8'd128) && (tuple_cfg_i[t].dst_len <= 8'd128)
      && (tuple_cfg_i[t].src_port_len <= 5'd16) && (tuple_cfg_i[t].dst_port_len <= 5'd16));
  end
`endif

endmodule
