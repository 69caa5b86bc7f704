module cza_default_table
  import cza_pkg::*;
#(
  parameter cza_cfg_t CFG = CZA_CFG_SHIPPED,
  parameter type write_t = cza_default_write_t,
  localparam int unsigned FIELDS = 32,
  localparam int unsigned WORDS = (CFG.default_sets + FIELDS - 1) / FIELDS,
  localparam int unsigned SET_INDEX_W = (CFG.default_sets <= 1) ? 1 : $clog2(CFG.default_sets),
  localparam int unsigned ADDRESS_W = (WORDS <= 1) ? 1 : $clog2(WORDS)
) (
  input  logic              clk_i,
  input  logic              read_i,
  // set IDs beyond the table size alias onto its sets, so the upper bits go unused there
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [SET_W-1:0]  read_set_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic              read_generation_i,
  output cza_action_e       read_action_o,
  input  logic              write_valid_i,
  input  write_t            write_i
);

  logic [SET_INDEX_W-1:0] set_index;
  logic [ADDRESS_W-1:0] read_address;
  logic [4:0] read_field;
  logic [4:0] field_held;
  logic generation_held;
  logic [1:0][63:0] read_word;

  assign set_index = read_set_i[SET_INDEX_W-1:0];

  if (WORDS > 1) begin : g_address
    assign read_address = ADDRESS_W'(set_index >> 5);
  end else begin : g_single
    assign read_address = '0;
  end

  assign read_field = 5'(set_index);

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      field_held <= read_field;
      generation_held <= read_generation_i;
    end
  end

  // one array per generation
  for (genvar g = 0; g < 2; g++) begin : g_generation
    cza_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(64)
    ) u_array (
      .clk_i(clk_i),
      .read_i(read_i && (read_generation_i == 1'(g))),
      .read_address_i(read_address),
      .read_data_o(read_word[g]),
      .write_i(write_valid_i && (write_i.generation == 1'(g))),
      .write_address_i(ADDRESS_W'(write_i.word)),
      .write_data_i(write_i.data),
      .write_mask_i(write_i.mask)
    );
  end

  assign read_action_o = cza_action_e'(read_word[generation_held][2*field_held+:2]);

`ifndef SYNTHESIS
  write_in_range_a: assert property (@(posedge clk_i) write_valid_i |-> (32'(write_i.word) < WORDS));
`endif

endmodule
