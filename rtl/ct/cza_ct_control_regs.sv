module cza_ct_control_regs
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned COUNTERS = 12,
  localparam int unsigned CMD_COUNT_W = $clog2(CFG.cmd_fifo_words + 1),
  localparam int unsigned RSP_COUNT_W = $clog2(CFG.rsp_fifo_words + 1),
  localparam int unsigned INFLIGHT_W = ct_clog2(CFG.inflight + 1),
  localparam int unsigned EVENT_LEVEL_W = ct_clog2(CFG.event_fifo_entries + 1),
  localparam int unsigned OCCUPANCY_W = ct_clog2(CFG.banks * WAYS * CFG.rows * SLOTS + 1),
  localparam int unsigned MATRIX_INDEX_W = $clog2(KEY_W)
) (
  input  logic                         clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                         rst_ni,
  /* verilator lint_on SYNCASYNCNET */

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

  // hash matrix
  output logic                         matrix_write_o,
  output logic [MATRIX_INDEX_W-1:0]    matrix_index_o,
  input  logic [HASH_W-1:0]            matrix_word_i,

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

  typedef enum logic [4:0] {
    SELECT_REFUSED,
    SELECT_ID,
    SELECT_VERSION,
    SELECT_CONFIG0,
    SELECT_CONFIG1,
    SELECT_CONTROL,
    SELECT_STATE,
    SELECT_STICKY,
    SELECT_CMD_FREE,
    SELECT_RSP_DATA,
    SELECT_RSP_LEVEL,
    SELECT_TICK_PERIOD,
    SELECT_TICK,
    SELECT_OCCUPANCY,
    SELECT_FIFO_LEVELS,
    SELECT_TIMEOUT,
    SELECT_COUNTER,
    SELECT_MATRIX
  } select_e;

  typedef struct packed {
    logic expire_events;
    logic create_events;
    logic loose;
    logic enable;
  } control_t;

  typedef struct packed {
    logic expire_drop;
    logic create_drop;
    logic framing;
    logic overflow;
  } sticky_t;

  localparam int unsigned CLASS_INDEX_W = $clog2(TIMEOUT_CLASSES);
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam logic [31:0] TICK_PERIOD_MIN = 32'(ct_min_tick_period(CFG.rows));
  localparam control_t CONTROL_RESET = '{
    expire_events: 1'b1,
    create_events: 1'b1,
    loose: 1'b0,
    enable: 1'b1
  };
  localparam logic [31:0] CONFIG0_VALUE = {8'(CFG.queue_depth), 16'(CFG.rows), 8'(CFG.banks)};
  localparam logic [31:0] CONFIG1_VALUE = {
    8'(CFG.cmd_fifo_words), 8'(TIMEOUT_CLASSES), 8'(CFG.event_fifo_entries), 8'(CFG.inflight)
  };

  // the occupancy sum trails the banks by a few cycles, so matrix writes also wait until no
  // request or command has been active for that long
  localparam int unsigned QUIET_CYCLES = 4;

  // address regions
  function automatic logic in_matrix(input logic [AXIL_ADDR_W-1:0] address);
    return (address[1:0] == 2'b00) && address[11] && (32'(address[2+:MATRIX_INDEX_W]) < KEY_W);
  endfunction

  function automatic logic in_timeouts(input logic [AXIL_ADDR_W-1:0] address);
    return (address & ~AXIL_ADDR_W'((TIMEOUT_CLASSES - 1) << 2)) == REG_TIMEOUT;
  endfunction

  function automatic logic in_counters(input logic [AXIL_ADDR_W-1:0] address);
    return (address[1:0] == 2'b00) && (address[11:6] == REG_PACKETS[11:6])
           && (32'(address[5:2]) < COUNTERS);
  endfunction

  control_t control_q;
  sticky_t sticky_q;
  logic drop_q;
  logic [31:0] tick_period_q;
  logic period_write_q;
  cza_ct_timeouts_t timeouts_q;
  logic matrix_allowed_q;
  logic [QUIET_CYCLES-1:0] quiet_q;
  logic idle_q;

  logic header_write;
  logic data_write;
  logic control_write;
  logic sticky_write;
  logic period_write;
  logic timeout_write;
  logic matrix_write;
  logic cmd_push;
  logic cmd_drop;
  logic write_refused;
  sticky_t sticky_clear;
  sticky_t sticky_set;

  select_e select;
  select_e select_q;
  logic sample_q;
  logic [CLASS_INDEX_W-1:0] class_index_q;
  logic [COUNTER_INDEX_W-1:0] counter_index_q;
  logic [MATRIX_INDEX_W-1:0] matrix_index_q;
  logic [31:0] state_word;
  logic [31:0] levels_word;

  // write decode
  assign header_write = write_i && (write_address_i == REG_CMD_HEADER);
  assign data_write = write_i && (write_address_i == REG_CMD_DATA);
  assign control_write = write_i && (write_address_i == REG_CONTROL);
  assign sticky_write = write_i && (write_address_i == REG_STICKY);
  assign period_write = write_i && (write_address_i == REG_TICK_PERIOD)
                        && (write_data_i >= TICK_PERIOD_MIN);
  assign timeout_write = write_i && in_timeouts(write_address_i);
  assign matrix_write = write_i && in_matrix(write_address_i) && matrix_allowed_q;

  // a write to a full fifo is refused even when the parser pops in the same cycle, so the
  // bus answer never depends on the command processor
  assign cmd_push = !cmd_full_i && (header_write || (data_write && !drop_q));
  assign cmd_drop = (header_write || data_write) && !cmd_push;

  assign write_refused = !(cmd_push || control_write || sticky_write || period_write
                           || timeout_write || matrix_write);
  assign write_error_o = write_refused;

  assign cmd_push_o = cmd_push;
  assign cmd_header_o = header_write;

  // sticky bits, set ahead of clear
  assign sticky_clear = sticky_write ? sticky_t'(write_data_i[3:0]) : '0;
  assign sticky_set = '{
    expire_drop: expire_drop_i,
    create_drop: create_drop_i,
    framing: framing_error_i,
    overflow: cmd_drop
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_q <= CONTROL_RESET;
      sticky_q <= '0;
      drop_q <= 1'b0;
      tick_period_q <= TICK_PERIOD_RESET;
      period_write_q <= 1'b0;
      timeouts_q <= TIMEOUTS_RESET;
    end else begin
      if (control_write) begin
        control_q <= control_t'(write_data_i[3:0]);
      end
      sticky_q <= (sticky_q & ~sticky_clear) | sticky_set;

      // a dropped word leaves the open command short, so payload is refused until a header
      // is accepted and restarts the framing
      if (cmd_drop) begin
        drop_q <= 1'b1;
      end else if (header_write) begin
        drop_q <= 1'b0;
      end

      period_write_q <= period_write;
      if (period_write) begin
        tick_period_q <= write_data_i;
      end
      if (timeout_write) begin
        timeouts_q[write_address_i[2+:CLASS_INDEX_W]] <= write_data_i[TICK_W-1:0];
      end
    end
  end

  // matrix write allowed and idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
      matrix_allowed_q <= 1'b0;
      idle_q <= 1'b0;
    end else begin
      quiet_q <= {quiet_q[QUIET_CYCLES-2:0], (inflight_i == '0) && !busy_i};
      matrix_allowed_q <= !control_q.enable && (occupancy_i == '0) && (&quiet_q)
                          && (inflight_i == '0) && !busy_i;
      idle_q <= (inflight_i == '0) && !busy_i && !init_busy_i;
    end
  end

  // read decode
  always_comb begin
    unique case (read_address_i)
      REG_ID: select = SELECT_ID;
      REG_VERSION: select = SELECT_VERSION;
      REG_CONFIG0: select = SELECT_CONFIG0;
      REG_CONFIG1: select = SELECT_CONFIG1;
      REG_CONTROL: select = SELECT_CONTROL;
      REG_STATE: select = SELECT_STATE;
      REG_STICKY: select = SELECT_STICKY;
      REG_CMD_FREE: select = SELECT_CMD_FREE;
      REG_RSP_DATA: select = SELECT_RSP_DATA;
      REG_RSP_LEVEL: select = SELECT_RSP_LEVEL;
      REG_TICK_PERIOD: select = SELECT_TICK_PERIOD;
      REG_TICK: select = SELECT_TICK;
      REG_OCCUPANCY: select = SELECT_OCCUPANCY;
      REG_FIFO_LEVELS: select = SELECT_FIFO_LEVELS;
      default: begin
        if (in_timeouts(read_address_i)) begin
          select = SELECT_TIMEOUT;
        end else if (in_counters(read_address_i)) begin
          select = SELECT_COUNTER;
        end else if (in_matrix(read_address_i)) begin
          select = SELECT_MATRIX;
        end else begin
          select = SELECT_REFUSED;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= SELECT_REFUSED;
      class_index_q <= '0;
      counter_index_q <= '0;
      matrix_index_q <= '0;
    end else if (read_i) begin
      select_q <= select;
      class_index_q <= read_address_i[2+:CLASS_INDEX_W];
      counter_index_q <= read_address_i[2+:COUNTER_INDEX_W];
      matrix_index_q <= read_address_i[2+:MATRIX_INDEX_W];
    end
  end

  // read data, one cycle after the decode
  always_comb begin
    state_word = '0;
    state_word[0] = init_busy_i;
    state_word[1] = idle_q;
    state_word[2] = busy_i;
    state_word[3] = matrix_allowed_q;
    state_word[4] = flush_active_i;
    state_word[31:16] = 16'(init_row_i);
  end

  always_comb begin
    levels_word = '0;
    levels_word[7:0] = 8'(event_level_i);
    levels_word[15:8] = 8'(inflight_i);
    levels_word[23:16] = 8'(cmd_count_i);
    levels_word[31:24] = 8'(rsp_level_i);
  end

  always_comb begin
    read_data_o = '0;
    unique case (select_q)
      SELECT_ID: read_data_o = ID_VALUE;
      SELECT_VERSION: read_data_o = VERSION_VALUE;
      SELECT_CONFIG0: read_data_o = CONFIG0_VALUE;
      SELECT_CONFIG1: read_data_o = CONFIG1_VALUE;
      SELECT_CONTROL: read_data_o = 32'(control_q);
      SELECT_STATE: read_data_o = state_word;
      SELECT_STICKY: read_data_o = 32'(sticky_q);
      SELECT_CMD_FREE: read_data_o = 32'(CFG.cmd_fifo_words) - 32'(cmd_count_i);
      SELECT_RSP_DATA: read_data_o = (rsp_level_i == '0) ? '0 : rsp_word_i;
      SELECT_RSP_LEVEL: read_data_o = 32'(rsp_level_i);
      SELECT_TICK_PERIOD: read_data_o = tick_period_q;
      SELECT_TICK: read_data_o = 32'(tick_i);
      SELECT_OCCUPANCY: read_data_o = 32'(occupancy_i);
      SELECT_FIFO_LEVELS: read_data_o = levels_word;
      SELECT_TIMEOUT: read_data_o = 32'(timeouts_q[class_index_q]);
      SELECT_COUNTER: read_data_o = counters_i[counter_index_q];
      SELECT_MATRIX: read_data_o = 32'(matrix_word_i);
      default: read_data_o = '0;
    endcase
  end

  assign read_error_o = (select_q == SELECT_REFUSED);

  // pop in the cycle the bus side samples the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= 1'b0;
    end else begin
      sample_q <= read_i;
    end
  end

  assign rsp_pop_o = sample_q && (select_q == SELECT_RSP_DATA) && (rsp_level_i != '0);

  // outputs
  assign enable_o = control_q.enable;
  assign loose_o = control_q.loose;
  assign create_enable_o = control_q.create_events;
  assign expire_enable_o = control_q.expire_events;
  assign tick_period_o = tick_period_q;
  assign period_write_o = period_write_q;
  assign timeouts_o = timeouts_q;
  assign matrix_write_o = matrix_write;
  assign matrix_index_o = matrix_index_q;

`ifndef SYNTHESIS
  one_access_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i |=> !read_i);
  period_minimum_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tick_period_q >= TICK_PERIOD_MIN);
  matrix_quiet_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    matrix_write |-> !control_q.enable && (inflight_i == '0) && !busy_i);
  push_room_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_push |-> !cmd_full_i);
  pop_level_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_pop_o |-> rsp_level_i != '0);
`endif

endmodule
