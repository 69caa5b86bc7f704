module cza_h3_unit
  import cza_pkg::*;
#(
  // every build hashes alike, so the configuration is taken only for a uniform parameter list
  /* verilator lint_off UNUSEDPARAM */
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic               clk_i,
  input  cza_key_t           masked_key_i,
  input  logic [TUPLE_W-1:0] tuple_i,
  output logic [HASH_W-1:0]  hash_o
);

  // xor tree split over two stages
  localparam int unsigned GROUPS = 2;
  localparam int unsigned GROUP_W = (KEY_W + GROUPS - 1) / GROUPS;

  typedef logic [HASH_W-1:0][KEY_W-1:0] column_t;
  typedef logic [GROUPS-1:0][KEY_W-1:0] group_t;

  // matrix columns, so each hash bit is the parity of the masked key under one column
  function automatic column_t h3_columns();
    column_t columns;
    logic [HASH_W-1:0] row;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      row = H3_MATRIX[i];
      for (int unsigned b = 0; b < HASH_W; b++) begin
        columns[b][i] = row[b];
      end
    end
    return columns;
  endfunction

  function automatic group_t key_groups();
    group_t groups;
    groups = '0;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      groups[i/GROUP_W][i] = 1'b1;
    end
    return groups;
  endfunction

  localparam column_t COLUMNS = h3_columns();
  localparam group_t KEY_GROUPS = key_groups();

  logic [GROUPS-1:0][HASH_W-1:0] partial;
  logic [GROUPS-1:0][HASH_W-1:0] partial_q;
  logic [HASH_W-1:0] merged;
  logic [HASH_W-1:0] hash_q;

  // group parities and the tuple constant
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar b = 0; b < HASH_W; b++) begin : g_bit
      localparam logic [KEY_W-1:0] SELECT = COLUMNS[b] & KEY_GROUPS[g];

      if (g == 0) begin : g_constant
        assign partial[g][b] = ^(masked_key_i & SELECT) ^ H3_CONSTANTS[tuple_i][b];
      end else begin : g_plain
        assign partial[g][b] = ^(masked_key_i & SELECT);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    partial_q <= partial;
  end

  // group merge
  always_comb begin
    merged = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      merged ^= partial_q[g];
    end
  end

  always_ff @(posedge clk_i) begin
    hash_q <= merged;
  end

  assign hash_o = hash_q;

endmodule
