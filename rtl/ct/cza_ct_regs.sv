module cza_ct_regs
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned COUNTERS = 12,
  localparam int unsigned CMD_COUNT_W = $clog2(CFG.cmd_fifo_words + 1),
  localparam int unsigned RSP_COUNT_W = $clog2(CFG.rsp_fifo_words + 1),
  localparam int unsigned INFLIGHT_W = ct_clog2(CFG.inflight + 1),
  localparam int unsigned EVENT_LEVEL_W = ct_clog2(CFG.event_fifo_entries + 1),
  localparam int unsigned OCCUPANCY_W = ct_clog2(CFG.banks * WAYS * CFG.rows * SLOTS + 1)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // bus side
  input  logic                         write_i,
  input  logic [AXIL_ADDR_W-1:0]       write_address_i,
  input  logic [31:0]                  write_data_i,
  output logic                         write_error_o,
  input  logic                         read_i,
  input  logic [AXIL_ADDR_W-1:0]       read_address_i,
  output logic [31:0]                  read_data_o,
  output logic                         read_error_o,

  // command and response fifos
  output logic                         cmd_push_o,
  output logic                         cmd_header_o,
  input  logic                         cmd_full_i,
  input  logic [CMD_COUNT_W-1:0]       cmd_count_i,
  input  logic                         framing_error_i,
  output logic                         rsp_pop_o,
  input  logic [31:0]                  rsp_word_i,
  input  logic [RSP_COUNT_W-1:0]       rsp_level_i,

  // control
  output logic                         enable_o,
  output logic                         loose_o,
  output logic                         create_enable_o,
  output logic                         expire_enable_o,
  output logic [31:0]                  tick_period_o,
  output logic                         period_write_o,
  output cza_ct_timeouts_t             timeouts_o,
  output cza_ct_matrix_t               matrix_o,

  // status
  input  logic                         init_busy_i,
  input  logic [ROW_W:0]               init_row_i,
  input  logic [INFLIGHT_W-1:0]        inflight_i,
  input  logic [OCCUPANCY_W-1:0]       occupancy_i,
  input  logic [EVENT_LEVEL_W-1:0]     event_level_i,
  input  logic [TICK_W-1:0]            tick_i,
  input  logic                         flush_active_i,
  input  logic                         busy_i,
  input  logic                         create_drop_i,
  input  logic                         expire_drop_i,
  input  logic [COUNTERS-1:0][31:0]    counters_i
);

  // the matrix flops alone are past a layout run's size, so the matrix is held in slices of
  // its output bits, each laid out on its own
  localparam int unsigned MATRIX_SLICES = 2;
  localparam int unsigned SLICE_BITS = HASH_W / MATRIX_SLICES;
  localparam int unsigned MATRIX_INDEX_W = $clog2(KEY_W);

  logic matrix_write;
  logic [MATRIX_INDEX_W-1:0] matrix_index;
  logic [HASH_W-1:0] matrix_word;
  logic [MATRIX_SLICES-1:0][KEY_W-1:0][SLICE_BITS-1:0] slice_matrix;

  // decode, control and status
  cza_ct_control_regs #(
    .CFG(CFG)
  ) u_control (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(write_i),
    .write_address_i(write_address_i),
    .write_data_i(write_data_i),
    .write_error_o(write_error_o),
    .read_i(read_i),
    .read_address_i(read_address_i),
    .read_data_o(read_data_o),
    .read_error_o(read_error_o),
    .cmd_push_o(cmd_push_o),
    .cmd_header_o(cmd_header_o),
    .cmd_full_i(cmd_full_i),
    .cmd_count_i(cmd_count_i),
    .framing_error_i(framing_error_i),
    .rsp_pop_o(rsp_pop_o),
    .rsp_word_i(rsp_word_i),
    .rsp_level_i(rsp_level_i),
    .enable_o(enable_o),
    .loose_o(loose_o),
    .create_enable_o(create_enable_o),
    .expire_enable_o(expire_enable_o),
    .tick_period_o(tick_period_o),
    .period_write_o(period_write_o),
    .timeouts_o(timeouts_o),
    .matrix_write_o(matrix_write),
    .matrix_index_o(matrix_index),
    .matrix_word_i(matrix_word),
    .init_busy_i(init_busy_i),
    .init_row_i(init_row_i),
    .inflight_i(inflight_i),
    .occupancy_i(occupancy_i),
    .event_level_i(event_level_i),
    .tick_i(tick_i),
    .flush_active_i(flush_active_i),
    .busy_i(busy_i),
    .create_drop_i(create_drop_i),
    .expire_drop_i(expire_drop_i),
    .counters_i(counters_i)
  );

  // hash matrix
  for (genvar s = 0; s < MATRIX_SLICES; s++) begin : g_matrix
    cza_ct_hash_matrix #(
      .FIRST_BIT(s * SLICE_BITS),
      .BITS(SLICE_BITS)
    ) u_matrix (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(matrix_write),
      .write_index_i(write_address_i[2+:MATRIX_INDEX_W]),
      .write_data_i(write_data_i[s*SLICE_BITS+:SLICE_BITS]),
      .read_index_i(matrix_index),
      .read_data_o(matrix_word[s*SLICE_BITS+:SLICE_BITS]),
      .matrix_o(slice_matrix[s])
    );
  end

  // matrix words from the slices
  always_comb begin
    for (int unsigned i = 0; i < KEY_W; i++) begin
      for (int unsigned s = 0; s < MATRIX_SLICES; s++) begin
        matrix_o[i][s*SLICE_BITS+:SLICE_BITS] = slice_matrix[s][i];
      end
    end
  end

`ifndef SYNTHESIS
  slices_cover_hash_a: assert final (MATRIX_SLICES * SLICE_BITS == HASH_W);
`endif

endmodule
