module cza_ct_cmd_frontend
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter type axil_req_t = cza_ct_axil_req_t,
  parameter type axil_rsp_t = cza_ct_axil_rsp_t,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned BANK_COUNT_W = ct_clog2(BANKS + 1),
  localparam int unsigned RSP_COUNT_W = $clog2(CFG.rsp_fifo_words + 1),
  localparam int unsigned INFLIGHT_W = ct_clog2(CFG.inflight + 1),
  localparam int unsigned EVENT_LEVEL_W = ct_clog2(CFG.event_fifo_entries + 1),
  localparam int unsigned BANK_OCCUPANCY_W = ct_clog2(WAYS * CFG.rows * SLOTS + 1)
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  axil_req_t                               axil_req_i,
  output axil_rsp_t                               axil_rsp_o,

  // commands and responses
  output logic                                    cmd_valid_o,
  output cza_ct_cmd_t                             cmd_o,
  input  logic                                    cmd_ready_i,
  input  logic                                    rsp_valid_i,
  input  cza_ct_rsp_t                             rsp_i,
  output logic [RSP_COUNT_W-1:0]                  rsp_room_o,

  // control
  output logic                                    enable_o,
  output logic                                    loose_o,
  output logic                                    create_enable_o,
  output logic                                    expire_enable_o,
  output logic [31:0]                             tick_period_o,
  output logic                                    period_write_o,
  output cza_ct_timeouts_t                        timeouts_o,
  output cza_ct_matrix_t                          matrix_o,

  // status
  input  logic                                    init_busy_i,
  input  logic [ROW_W:0]                          init_row_i,
  input  logic [INFLIGHT_W-1:0]                   inflight_i,
  input  logic [BANKS-1:0][BANK_OCCUPANCY_W-1:0]  bank_occupancy_i,
  input  logic [EVENT_LEVEL_W-1:0]                event_level_i,
  input  logic [TICK_W-1:0]                       tick_i,
  input  logic                                    flush_active_i,
  input  logic                                    command_busy_i,

  // counter pulses
  input  logic                                    accepted_i,
  input  cza_ct_bank_counts_t [BANKS-1:0]         bank_counts_i,
  input  logic [BANK_COUNT_W-1:0]                 create_drops_i,
  input  logic [BANK_COUNT_W-1:0]                 expire_drops_i,
  input  logic                                    delivered_i,
  input  logic                                    command_done_i,
  input  logic                                    command_error_i
);

  localparam int unsigned COUNTERS = 12;
  localparam int unsigned CMD_COUNT_W = $clog2(CFG.cmd_fifo_words + 1);
  localparam int unsigned OCCUPANCY_W = ct_clog2(BANKS * WAYS * CFG.rows * SLOTS + 1);

  logic write;
  logic [AXIL_ADDR_W-1:0] write_address;
  logic [31:0] write_data;
  logic write_error;
  logic read;
  logic [AXIL_ADDR_W-1:0] read_address;
  logic [31:0] read_data;
  logic read_error;

  logic cmd_push;
  logic cmd_header;
  logic cmd_pop;
  logic cmd_head_header;
  logic [31:0] cmd_head_word;
  logic cmd_empty;
  logic cmd_full;
  logic [CMD_COUNT_W-1:0] cmd_count;
  logic parser_open;
  logic stray;

  logic rsp_pop;
  logic [31:0] rsp_word;
  logic [RSP_COUNT_W-1:0] rsp_level;

  logic [OCCUPANCY_W-1:0] occupancy;
  logic busy;
  logic create_drop_q;
  logic expire_drop_q;
  logic [COUNTERS-1:0][31:0] counters;

  // bus
  cza_ct_axil #(
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t)
  ) u_axil (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axil_req_i(axil_req_i),
    .axil_rsp_o(axil_rsp_o),
    .write_o(write),
    .write_address_o(write_address),
    .write_data_o(write_data),
    .write_error_i(write_error),
    .read_o(read),
    .read_address_o(read_address),
    .read_data_i(read_data),
    .read_error_i(read_error)
  );

  // command fifo and parser
  cza_ct_cmd_fifo #(
    .CFG(CFG)
  ) u_cmd_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(cmd_push),
    .push_header_i(cmd_header),
    .push_word_i(write_data),
    .pop_i(cmd_pop),
    .pop_header_o(cmd_head_header),
    .pop_word_o(cmd_head_word),
    .empty_o(cmd_empty),
    .full_o(cmd_full),
    .count_o(cmd_count)
  );

  cza_ct_cmd_parser u_parser (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .word_valid_i(!cmd_empty),
    .word_header_i(cmd_head_header),
    .word_i(cmd_head_word),
    .word_pop_o(cmd_pop),
    .cmd_valid_o(cmd_valid_o),
    .cmd_o(cmd_o),
    .cmd_ready_i(cmd_ready_i),
    .open_o(parser_open),
    .stray_o(stray)
  );

  // response fifo
  cza_ct_rsp_fifo #(
    .DEPTH(CFG.rsp_fifo_words)
  ) u_rsp_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rsp_valid_i(rsp_valid_i),
    .rsp_i(rsp_i),
    .room_o(rsp_room_o),
    .pop_i(rsp_pop),
    .word_o(rsp_word),
    .level_o(rsp_level)
  );

  // status
  cza_ct_sum_tree #(
    .COUNT(BANKS),
    .WIDTH(BANK_OCCUPANCY_W),
    .SUM_W(OCCUPANCY_W)
  ) u_occupancy (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .values_i(bank_occupancy_i),
    .sum_o(occupancy)
  );

  assign busy = !cmd_empty || parser_open || command_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      create_drop_q <= 1'b0;
      expire_drop_q <= 1'b0;
    end else begin
      create_drop_q <= (create_drops_i != '0);
      expire_drop_q <= (expire_drops_i != '0);
    end
  end

  cza_ct_counters #(
    .CFG(CFG)
  ) u_counters (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .accepted_i(accepted_i),
    .bank_counts_i(bank_counts_i),
    .create_drops_i(create_drops_i),
    .expire_drops_i(expire_drops_i),
    .delivered_i(delivered_i),
    .command_i(command_done_i),
    .command_error_i(command_error_i),
    .counters_o(counters)
  );

  // registers
  cza_ct_regs #(
    .CFG(CFG)
  ) u_regs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(write),
    .write_address_i(write_address),
    .write_data_i(write_data),
    .write_error_o(write_error),
    .read_i(read),
    .read_address_i(read_address),
    .read_data_o(read_data),
    .read_error_o(read_error),
    .cmd_push_o(cmd_push),
    .cmd_header_o(cmd_header),
    .cmd_full_i(cmd_full),
    .cmd_count_i(cmd_count),
    .framing_error_i(stray),
    .rsp_pop_o(rsp_pop),
    .rsp_word_i(rsp_word),
    .rsp_level_i(rsp_level),
    .enable_o(enable_o),
    .loose_o(loose_o),
    .create_enable_o(create_enable_o),
    .expire_enable_o(expire_enable_o),
    .tick_period_o(tick_period_o),
    .period_write_o(period_write_o),
    .timeouts_o(timeouts_o),
    .matrix_o(matrix_o),
    .init_busy_i(init_busy_i),
    .init_row_i(init_row_i),
    .inflight_i(inflight_i),
    .occupancy_i(occupancy),
    .event_level_i(event_level_i),
    .tick_i(tick_i),
    .flush_active_i(flush_active_i),
    .busy_i(busy),
    .create_drop_i(create_drop_q),
    .expire_drop_i(expire_drop_q),
    .counters_i(counters)
  );

endmodule
