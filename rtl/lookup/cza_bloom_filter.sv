module cza_bloom_filter
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type key_tag_t = cza_pkg::cza_key_tag_t,
  parameter type write_t = cza_pkg::cza_bloom_write_t,
  localparam int unsigned TUPLES = CFG.tuples
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             in_valid_i,
  input  key_tag_t                         in_tag_i,
  input  logic [TUPLES-1:0][HASH_W-1:0]    in_hash_i,
  output logic                             out_valid_o,
  output key_tag_t                         out_tag_o,
  output logic [TUPLES-1:0]                out_positive_o,
  output cza_bucket_pair_t [TUPLES-1:0]    out_buckets_o,
  input  logic                             write_valid_i,
  input  logic                             write_all_i,
  input  write_t                           write_i
);

  localparam int unsigned WORDS = CFG.bloom_words;
  localparam int unsigned ADDRESS_W = cza_clog2(WORDS);

  typedef logic [2:0][BIT_W-1:0] positions_t;

  logic read_valid_q;
  logic out_valid_q;
  key_tag_t read_tag_q;
  key_tag_t out_tag_q;
  logic write_valid_q;
  logic write_all_q;
  write_t write_q;
  logic [ADDRESS_W-1:0] write_address;
  logic [TUPLES-1:0][ADDRESS_W-1:0] read_address;
  logic [TUPLES-1:0] write_select;
  logic [TUPLES-1:0] collision;
  logic [TUPLES-1:0] collision_q;
  logic [TUPLES-1:0][BLOOM_BITS-1:0] read_word;
  positions_t [TUPLES-1:0] positions_q;
  cza_bucket_pair_t [TUPLES-1:0] read_buckets_q;
  cza_bucket_pair_t [TUPLES-1:0] out_buckets_q;
  logic [TUPLES-1:0] positive;
  logic [TUPLES-1:0] positive_q;

  // the write request is registered to cut the fanout of its select into every tuple, so a read
  // in the cycle after the request meets the write in the array and is forced positive
  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      write_all_q <= write_all_i;
      write_q <= write_i;
    end
  end

  assign write_address = ADDRESS_W'(write_q.word);

  // word read per tuple
  for (genvar t = 0; t < TUPLES; t++) begin : g_tuple
    cza_bloom_index_t index;

    assign index = cza_bloom_index(in_hash_i[t][HASH_A_W-1:0], WORDS);
    assign read_address[t] = ADDRESS_W'(index.word);
    assign write_select[t] = write_valid_q && (write_all_q || (write_q.tuple == TUPLE_W'(t)));
    assign collision[t] = in_valid_i && write_select[t] && (read_address[t] == write_address);

    cza_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(BLOOM_BITS),
      .ALLOW_COLLISION(1'b1)
    ) u_bloom_ram (
      .clk_i(clk_i),
      .read_i(in_valid_i),
      .read_address_i(read_address[t]),
      .read_data_o(read_word[t]),
      .write_i(write_select[t]),
      .write_address_i(write_address),
      .write_data_i(write_q.data),
      .write_mask_i(write_q.mask)
    );

    always_ff @(posedge clk_i) begin
      positions_q[t] <= index.position;
      read_buckets_q[t] <= cza_buckets(in_hash_i[t][HASH_W-1:HASH_A_W], CFG.banks, CFG.rows);
    end

    // the macro returns undefined data on a collision, so the tuple is forced positive
    assign positive[t] = (read_word[t][positions_q[t][0]]
                          && read_word[t][positions_q[t][1]]
                          && read_word[t][positions_q[t][2]])
                         || collision_q[t];
  end

  // valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_valid_i;
      read_valid_q <= in_valid_i;
      out_valid_q <= read_valid_q;
    end
  end

  // tag, collision and result
  always_ff @(posedge clk_i) begin
    read_tag_q <= in_tag_i;
    collision_q <= collision;
    out_tag_q <= read_tag_q;
    out_buckets_q <= read_buckets_q;
    positive_q <= positive;
  end

  assign out_valid_o = out_valid_q;
  assign out_tag_o = out_tag_q;
  assign out_positive_o = positive_q;
  assign out_buckets_o = out_buckets_q;

`ifndef SYNTHESIS
  write_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid_i |-> (32'(write_i.word) < WORDS) && (write_all_i || (32'(write_i.tuple) < TUPLES)));

  for (genvar t = 0; t < TUPLES; t++) begin : g_check
    collision_positive_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      collision[t] |-> ##2 (out_valid_o && out_positive_o[t]));
  end
`endif

endmodule
