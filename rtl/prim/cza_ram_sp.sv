module cza_ram_sp #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 365,
  localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              enable_i,
  input  logic              write_i,
  input  logic [ADDR_W-1:0] address_i,
  input  logic [WIDTH-1:0]  write_data_i,
  output logic [WIDTH-1:0]  read_data_o
);

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 256;

`ifdef CZA_ASAP7_MACROS
  // a shallower array sits in the low words of one macro row
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096)
                             && ((DEPTH % MACRO_DEPTH == 0) || (DEPTH < MACRO_DEPTH));
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned TILE_ROWS = (DEPTH < MACRO_DEPTH) ? 1 : DEPTH / MACRO_DEPTH;
    localparam int unsigned TILE_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = TILE_COLUMNS * MACRO_WIDTH;
    localparam int unsigned SELECT_W = (TILE_ROWS <= 1) ? 1 : $clog2(TILE_ROWS);

    logic [PADDED_W-1:0] padded_write;
    logic [TILE_ROWS-1:0][PADDED_W-1:0] tile_read;
    logic [SELECT_W-1:0] read_select;
    logic [SELECT_W-1:0] address_select;
    logic [7:0] macro_address;

    assign padded_write = PADDED_W'(write_data_i);
    assign macro_address = 8'(address_i);

    if (TILE_ROWS > 1) begin : g_select
      assign address_select = address_i[ADDR_W-1-:SELECT_W];
    end else begin : g_single
      assign address_select = '0;
    end

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) begin
        read_select <= address_select;
      end
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      for (genvar c = 0; c < TILE_COLUMNS; c++) begin : g_column
        fakeram7_256x256 u_macro (
          .clk(clk_i),
          .ce_in(enable_i && (address_select == SELECT_W'(r))),
          .we_in(write_i),
          .addr_in(macro_address),
          .wd_in(padded_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out(tile_read[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign read_data_o = tile_read[read_select][WIDTH-1:0];
  end else begin : g_model
    logic [WIDTH-1:0] memory [DEPTH];

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          memory[address_i] <= write_data_i;
        end else begin
          read_data_o <= memory[address_i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  address_in_range_a: assert property (@(posedge clk_i) enable_i |-> (32'(address_i) < DEPTH));
`endif

endmodule
