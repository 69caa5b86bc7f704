module cza_ram_1r1w #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64,
  parameter bit ALLOW_COLLISION = 1'b0,
  // used only in the ASAP7 macro build
  /* verilator lint_off UNUSEDPARAM */
  parameter bit PAD_TO_MACRO = 1'b0,
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              read_i,
  input  logic [ADDR_W-1:0] read_address_i,
  output logic [WIDTH-1:0]  read_data_o,
  input  logic              write_i,
  input  logic [ADDR_W-1:0] write_address_i,
  input  logic [WIDTH-1:0]  write_data_i,
  input  logic [WIDTH-1:0]  write_mask_i
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;

`ifdef CZA_ASAP7_MACROS
  // a padded array leaves the unused words and bits of its macros unwritten
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096) && (PAD_TO_MACRO
                             || ((DEPTH % MACRO_DEPTH == 0) && (WIDTH % MACRO_WIDTH == 0)));
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic collision;

  assign collision = read_i && write_i && (read_address_i == write_address_i);

  if (USE_MACRO) begin : g_macro
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = TILE_COLUMNS * MACRO_WIDTH;
    localparam int unsigned SELECT_W = (TILE_ROWS <= 1) ? 1 : $clog2(TILE_ROWS);

    logic [PADDED_W-1:0] padded_write;
    logic [PADDED_W-1:0] padded_mask;
    logic [TILE_ROWS-1:0][PADDED_W-1:0] tile_read;
    logic [SELECT_W-1:0] read_select;
    logic [SELECT_W-1:0] read_row;
    logic [SELECT_W-1:0] write_row;
    logic [6:0] macro_read_address;
    logic [6:0] macro_write_address;

    assign padded_write = PADDED_W'(write_data_i);
    assign padded_mask = PADDED_W'(write_mask_i);
    assign macro_read_address = 7'(read_address_i);
    assign macro_write_address = 7'(write_address_i);

    if (TILE_ROWS > 1) begin : g_select
      assign read_row = read_address_i[ADDR_W-1-:SELECT_W];
      assign write_row = write_address_i[ADDR_W-1-:SELECT_W];
    end else begin : g_single
      assign read_row = '0;
      assign write_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_select <= read_row;
      end
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      for (genvar c = 0; c < TILE_COLUMNS; c++) begin : g_column
        fakeregfile_128x64 u_macro (
          .rclk(clk_i),
          .ren_in(read_i && (read_row == SELECT_W'(r))),
          .raddr_in(macro_read_address),
          .rdata_out(tile_read[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk(clk_i),
          .wen_in(write_i && (write_row == SELECT_W'(r))),
          .waddr_in(macro_write_address),
          .wdata_in(padded_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in(padded_mask[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign read_data_o = tile_read[read_select][WIDTH-1:0];
  end else begin : g_model
    logic [WIDTH-1:0] memory [DEPTH];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory[write_address_i] <= (memory[write_address_i] & ~write_mask_i)
                                   | (write_data_i & write_mask_i);
      end
    end

    // a read that meets a write on one word returns undefined data in the macro, so the model
    // returns the inverted word to make an unguarded collision visible
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_o <= collision ? ~memory[read_address_i] : memory[read_address_i];
      end
    end
  end

`ifndef SYNTHESIS
  read_in_range_a: assert property (@(posedge clk_i) read_i |-> (32'(read_address_i) < DEPTH));
  write_in_range_a: assert property (@(posedge clk_i) write_i |-> (32'(write_address_i) < DEPTH));
  if (!ALLOW_COLLISION) begin : g_no_collision
    no_collision_a: assert property (@(posedge clk_i) !collision);
  end
`endif

endmodule
