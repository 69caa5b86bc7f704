module cza_bloom_counters
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type write_t = cza_bloom_write_t,
  localparam int unsigned TUPLES = CFG.tuples,
  localparam int unsigned WORDS = CFG.bloom_words,
  localparam int unsigned ADDRESS_W = (WORDS <= 1) ? 1 : $clog2(WORDS),
  localparam int unsigned COUNTER_WORD_W = BLOOM_BITS * COUNTER_W
) (
  input  logic               clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic               clear_valid_i,
  input  logic [WORD_W-1:0]  clear_word_i,
  input  logic               op_valid_i,
  output logic               op_ready_o,
  input  logic               op_increment_i,
  input  logic [TUPLE_W-1:0] op_tuple_i,
  input  cza_bloom_index_t   op_index_i,
  output logic               op_done_o,
  output logic               bloom_write_valid_o,
  output write_t             bloom_write_o
);

  typedef enum logic [2:0] {
    OP_IDLE,
    OP_READ,
    OP_SELECT,
    OP_UPDATE,
    OP_WRITE
  } op_state_e;

  typedef logic [COUNTER_W-1:0] counter_t;

  localparam counter_t COUNTER_MAX = '1;

  op_state_e state_q;
  op_state_e state_d;
  logic op_ready_q;
  logic op_take;

  // captured operation
  logic increment_q;
  logic [TUPLE_W-1:0] tuple_q;
  cza_bloom_index_t index_q;

  // counter datapath
  logic [TUPLES-1:0][COUNTER_WORD_W-1:0] read_data;
  logic [COUNTER_WORD_W-1:0] word_q;
  logic [COUNTER_WORD_W-1:0] updated_word;
  counter_t [2:0] counter_old;
  counter_t [2:0] counter_new;
  counter_t [2:0] counter_q;
  logic [BLOOM_BITS-1:0] bloom_mask;
  logic [BLOOM_BITS-1:0] bloom_mask_q;

  // ram port
  logic [TUPLES-1:0] ram_enable;
  logic ram_access;
  logic ram_write;
  logic [ADDRESS_W-1:0] ram_address;
  logic [COUNTER_WORD_W-1:0] ram_write_data;

  // outputs
  logic op_done_q;
  logic bloom_write_valid_q;
  write_t bloom_write_q;

  // sequencing
  assign op_take = op_valid_i && op_ready_q;

  always_comb begin
    state_d = state_q;
    case (state_q)
      OP_IDLE: begin
        if (op_take) begin
          state_d = OP_READ;
        end
      end
      OP_READ: state_d = OP_SELECT;
      OP_SELECT: state_d = OP_UPDATE;
      OP_UPDATE: state_d = OP_WRITE;
      OP_WRITE: state_d = OP_IDLE;
      default: state_d = OP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OP_IDLE;
      op_ready_q <= 1'b0;
      op_done_q <= 1'b0;
      bloom_write_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      op_ready_q <= (state_d == OP_IDLE);
      op_done_q <= (state_q == OP_WRITE);
      bloom_write_valid_q <= (state_q == OP_WRITE) && (bloom_mask_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_take) begin
      increment_q <= op_increment_i;
      tuple_q <= op_tuple_i;
      index_q <= op_index_i;
    end
    if (state_q == OP_SELECT) begin
      word_q <= read_data[tuple_q];
    end
    if (state_q == OP_UPDATE) begin
      counter_q <= counter_new;
      bloom_mask_q <= bloom_mask;
    end
    if (state_q == OP_WRITE) begin
      bloom_write_q.tuple <= tuple_q;
      bloom_write_q.word <= index_q.word;
      bloom_write_q.data <= increment_q ? bloom_mask_q : '0;
      bloom_write_q.mask <= bloom_mask_q;
    end
  end

  // counter update
  always_comb begin
    bloom_mask = '0;
    for (int unsigned p = 0; p < 3; p++) begin
      counter_old[p] = word_q[COUNTER_W*index_q.position[p]+:COUNTER_W];
      if (counter_old[p] == COUNTER_MAX) begin
        counter_new[p] = COUNTER_MAX;
      end else if (increment_q) begin
        counter_new[p] = counter_old[p] + 1'b1;
      end else if (counter_old[p] == '0) begin
        counter_new[p] = '0;
      end else begin
        counter_new[p] = counter_old[p] - 1'b1;
      end
      if (increment_q || (counter_old[p] == counter_t'(1))) begin
        bloom_mask[index_q.position[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    updated_word = word_q;
    for (int unsigned p = 0; p < 3; p++) begin
      updated_word[COUNTER_W*index_q.position[p]+:COUNTER_W] = counter_q[p];
    end
  end

  // counter rams; the initialisation walk never overlaps an operation
  assign ram_access = (state_q == OP_READ) || (state_q == OP_WRITE);
  assign ram_write = clear_valid_i || (state_q == OP_WRITE);
  assign ram_address = clear_valid_i ? clear_word_i[ADDRESS_W-1:0] : index_q.word[ADDRESS_W-1:0];
  assign ram_write_data = clear_valid_i ? '0 : updated_word;

  for (genvar t = 0; t < TUPLES; t++) begin : g_tuple
    localparam logic [TUPLE_W-1:0] TUPLE = TUPLE_W'(t);

    assign ram_enable[t] = clear_valid_i || (ram_access && (tuple_q == TUPLE));

    cza_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(COUNTER_WORD_W)
    ) u_counters (
      .clk_i(clk_i),
      .enable_i(ram_enable[t]),
      .write_i(ram_write),
      .address_i(ram_address),
      .write_data_i(ram_write_data),
      .read_data_o(read_data[t])
    );
  end

  assign op_ready_o = op_ready_q;
  assign op_done_o = op_done_q;
  assign bloom_write_valid_o = bloom_write_valid_q;
  assign bloom_write_o = bloom_write_q;

`ifndef SYNTHESIS
  op_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_take |-> (32'(op_tuple_i) < TUPLES) && (32'(op_index_i.word) < WORDS));
  positions_distinct_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_take |-> (op_index_i.position[0] != op_index_i.position[1])
                && (op_index_i.position[0] != op_index_i.position[2])
                && (op_index_i.position[1] != op_index_i.position[2]));
  clear_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_valid_i |-> 32'(clear_word_i) < WORDS);
  clear_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_valid_i |-> (state_q == OP_IDLE));
  decrement_nonzero_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == OP_UPDATE) && !increment_q |-> (counter_old[0] != '0) && (counter_old[1] != '0)
                                                && (counter_old[2] != '0));
  one_op_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_ready_o |-> (state_q == OP_IDLE));
  done_pulse_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_done_o |=> !op_done_o);
  write_with_done_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bloom_write_valid_o |-> op_done_o && (bloom_write_o.mask != '0));
`endif

endmodule
