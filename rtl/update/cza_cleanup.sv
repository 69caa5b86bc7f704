module cza_cleanup
  import cza_pkg::*;
  import cza_update_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type bank_req_t = cza_bank_req_t,
  parameter type cam_write_t = cza_cam_write_t,
  parameter type default_write_t = cza_default_write_t,
  parameter type record_t = cza_record_t,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned CAM = CFG.cam_entries,
  localparam int unsigned RECORDS = CFG.touched_records,
  localparam int unsigned INDEX_W = cza_clog2(RECORDS),
  localparam int unsigned COUNT_W = $clog2(RECORDS + 1),
  localparam int unsigned CAM_INDEX_W = cza_clog2(CAM),
  localparam int unsigned BANK_INDEX_W = cza_clog2(BANKS)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     start_i,
  input  logic [COUNT_W-1:0]       record_count_i,
  input  logic                     generation_i,
  input  logic                     old_drained_i,
  output logic                     busy_o,
  output logic                     done_o,
  output logic                     read_o,
  output logic [INDEX_W-1:0]       read_index_o,
  input  record_t                  record_i,
  output logic [BANKS-1:0]         bank_req_valid_o,
  output bank_req_t [BANKS-1:0]    bank_req_o,
  input  logic [BANKS-1:0]         bank_req_ready_i,
  input  logic [BANKS-1:0]         bank_rsp_valid_i,
  output logic                     cam_write_valid_o,
  output cam_write_t               cam_write_o,
  input  logic [CAM-1:0][1:0]      cam_entry_valid_i,
  output logic                     op_valid_o,
  input  logic                     op_ready_i,
  output logic [TUPLE_W-1:0]       op_tuple_o,
  output cza_bloom_index_t         op_index_o,
  input  logic                     op_done_i,
  output logic                     default_write_valid_o,
  output default_write_t           default_write_o,
  output logic                     release_entry_o,
  output logic [TUPLE_W-1:0]       release_tuple_o,
  output logic                     release_table_o,
  output logic                     release_cam_o
);

  typedef enum logic [3:0] {
    CLEANUP_IDLE,
    CLEANUP_DRAIN,
    CLEANUP_READ,
    CLEANUP_LATCH,
    CLEANUP_SETTLE,
    CLEANUP_DECREMENT,
    CLEANUP_CAM,
    CLEANUP_DEFAULT,
    CLEANUP_NEXT
  } cleanup_state_e;

  cleanup_state_e state;
  logic [COUNT_W-1:0] index;
  logic [COUNT_W-1:0] count;
  record_t record;
  logic cam_bit;
  logic [BANK_INDEX_W-1:0] record_bank;
  logic [BANKS-1:0] settle_pending;
  logic [BANKS-1:0] settle_outstanding;
  logic [BANKS-1:0][ROW_W-1:0] settle_row;
  logic [BANKS-1:0] settle_slot;
  logic settle_load;
  logic decrement_waiting;

  assign cam_bit = cam_entry_valid_i[CAM_INDEX_W'(record.cam_index)][generation_i];
  assign record_bank = BANK_INDEX_W'(record.bank);

  // settles of different banks overlap, one per bank at a time
  assign settle_load = (state == CLEANUP_SETTLE) && !settle_pending[record_bank]
                       && !settle_outstanding[record_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_pending <= '0;
      settle_outstanding <= '0;
      decrement_waiting <= 1'b0;
    end else begin
      settle_pending <= (settle_pending & ~bank_req_ready_i)
                        | (BANKS'(settle_load) << record_bank);
      settle_outstanding <= (settle_outstanding & ~bank_rsp_valid_i)
                            | (settle_pending & bank_req_ready_i);
      if (op_valid_o && op_ready_i) begin
        decrement_waiting <= 1'b1;
      end else if (op_done_i) begin
        decrement_waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (settle_load) begin
      settle_row[record_bank] <= record.row;
      settle_slot[record_bank] <= record.slot;
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_req_o[b] = '0;
      bank_req_o[b].op = BANK_OP_SETTLE;
      bank_req_o[b].row = settle_row[b];
      bank_req_o[b].slot = settle_slot[b];
      bank_req_o[b].generation = generation_i;
    end
  end

  assign bank_req_valid_o = settle_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= CLEANUP_IDLE;
      index <= '0;
      count <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      unique case (state)
        CLEANUP_IDLE: begin
          if (start_i) begin
            index <= '0;
            count <= record_count_i;
            state <= CLEANUP_DRAIN;
          end
        end
        CLEANUP_DRAIN: begin
          if (old_drained_i) begin
            state <= CLEANUP_NEXT;
          end
        end
        CLEANUP_READ: begin
          state <= CLEANUP_LATCH;
        end
        CLEANUP_LATCH: begin
          unique case (record_i.kind)
            RECORD_ADD_SLOT, RECORD_DELETE_SLOT: state <= CLEANUP_SETTLE;
            RECORD_ADD_CAM, RECORD_DELETE_CAM: state <= CLEANUP_CAM;
            default: state <= CLEANUP_DEFAULT;
          endcase
        end
        CLEANUP_SETTLE: begin
          if (settle_load) begin
            index <= index + 1'b1;
            state <= (record.kind == RECORD_DELETE_SLOT) ? CLEANUP_DECREMENT : CLEANUP_NEXT;
          end
        end
        CLEANUP_DECREMENT: begin
          if (op_ready_i && !decrement_waiting) begin
            state <= CLEANUP_NEXT;
          end
        end
        CLEANUP_CAM, CLEANUP_DEFAULT: begin
          index <= index + 1'b1;
          state <= CLEANUP_NEXT;
        end
        CLEANUP_NEXT: begin
          if (index == count) begin
            if ((settle_pending == '0) && (settle_outstanding == '0) && !decrement_waiting) begin
              done_o <= 1'b1;
              state <= CLEANUP_IDLE;
            end
          end else begin
            state <= CLEANUP_READ;
          end
        end
        default: state <= CLEANUP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state == CLEANUP_LATCH) begin
      record <= record_i;
    end
  end

  assign busy_o = (state != CLEANUP_IDLE);
  assign read_o = (state == CLEANUP_READ);
  assign read_index_o = INDEX_W'(index);

  assign op_valid_o = (state == CLEANUP_DECREMENT) && !decrement_waiting;
  assign op_tuple_o = record.tuple;
  assign op_index_o = cza_bloom_index(record.hash_a, CFG.bloom_words);

  always_comb begin
    cam_write_valid_o = (state == CLEANUP_CAM);
    cam_write_o = '0;
    cam_write_o.index = record.cam_index;
    cam_write_o.write_entry = 1'b0;
    cam_write_o.valid = {2{cam_bit}};
  end

  // only the field of the generation that has just become inactive
  assign default_write_valid_o = (state == CLEANUP_DEFAULT);
  assign default_write_o = cza_default_field(record.set_id, record.action, !generation_i,
                                             CFG.default_sets);

  // occupancy released by records whose entries were still held
  always_comb begin
    release_entry_o = 1'b0;
    release_table_o = 1'b0;
    release_cam_o = 1'b0;
    if (!record.released) begin
      if (settle_load && record.kind == RECORD_DELETE_SLOT) begin
        release_entry_o = 1'b1;
        release_table_o = 1'b1;
      end
      if (state == CLEANUP_CAM && record.kind == RECORD_DELETE_CAM) begin
        release_entry_o = record.owned;
        release_cam_o = 1'b1;
      end
    end
  end
  assign release_tuple_o = record.tuple;

`ifndef SYNTHESIS
  one_settle_per_bank_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    settle_load |-> !settle_pending[record_bank] && !settle_outstanding[record_bank]);
  no_stray_response_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bank_rsp_valid_i & ~settle_outstanding & {BANKS{busy_o}}) == '0);
  requests_only_in_walk_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (settle_pending != '0) |-> busy_o);
  start_when_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (state == CLEANUP_IDLE));
  op_done_answers_op_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_done_i |-> decrement_waiting);
  walk_after_drain_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state == CLEANUP_DRAIN) && !old_drained_i |=> (state == CLEANUP_DRAIN));
  index_in_list_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_o |-> (index < count));
  settle_keeps_new_bit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cam_write_valid_o |-> (cam_write_o.valid[generation_i] == cam_bit));
  generation_stable_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state != CLEANUP_IDLE) && ($past(state) != CLEANUP_IDLE) |-> $stable(generation_i));
`endif

endmodule
