module cza_ct_relocate_steps #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter int unsigned BANK_INDEX = 0,
  localparam int unsigned ADDR_W = cza_ct_pkg::ct_clog2(CFG.rows)
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,

  // the creating operation, from its update stage when both buckets are full
  input  logic                                    start_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]            row0_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]            row1_i,
  input  cza_ct_pkg::cza_ct_entry_t               entry_i,
  input  logic                                    event_i,

  // search
  input  logic                                    direct_any_i,
  input  logic [cza_ct_bank_pkg::RESIDENT_W-1:0]  direct_index_i,
  input  logic                                    search_last_i,
  input  logic                                    choice_any_i,
  input  logic [cza_ct_bank_pkg::RESIDENT_W-1:0]  choice_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]           choice_slot_i,
  input  logic [ADDR_W-1:0]                       choice_alternate_i,
  input  logic                                    deep_last_i,
  input  logic [cza_ct_pkg::WAYS-1:0]             deep_found_i,
  input  logic                                    deep_way_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]           deep_slot_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]           deep_slot2_i,
  input  logic [ADDR_W-1:0]                       deep_alternate2_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]           deep_slot3_i,
  input  logic [ADDR_W-1:0]                       deep_alternate3_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]            alternate_i,
  input  logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0] search_address_i,
  input  logic                                    deep_enable_i,
  input  logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0] deep_address_i,

  // tests of the entries on the path
  input  cza_ct_bank_pkg::cza_ct_event_entry_t    first_i,
  input  logic                                    first_expired_i,
  input  logic                                    first_flushed_i,
  input  cza_ct_bank_pkg::cza_ct_event_entry_t    second_i,
  input  logic                                    second_expired_i,
  input  logic                                    second_flushed_i,
  input  cza_ct_bank_pkg::cza_ct_event_entry_t    third_i,
  input  logic                                    third_expired_i,
  input  logic                                    third_flushed_i,

  // path
  output cza_ct_bank_pkg::cza_ct_relocate_step_e  step_o,
  output logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0] bucket_address_o,
  output logic                                    way_o,
  output logic [cza_ct_pkg::WAYS-1:0]             resident_way_o,
  output logic [cza_ct_pkg::SLOT_W-1:0]           slot_o,
  output logic [cza_ct_pkg::ROW_W-1:0]            row_o,
  output logic                                    second_o,
  output logic [cza_ct_pkg::ROW_W-1:0]            alternate_o,
  output logic [cza_ct_pkg::SLOT_W-1:0]           slot2_o,
  output logic [ADDR_W-1:0]                       alternate2_o,
  output logic                                    third_o,
  output logic [cza_ct_pkg::SLOT_W-1:0]           slot3_o,
  output logic                                    fetch_o,

  output logic                                    busy_o,
  output logic [cza_ct_pkg::WAYS-1:0]             ram_enable_o,
  output logic [cza_ct_pkg::WAYS-1:0]             ram_write_o,
  output logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0] ram_address_o,
  output logic [cza_ct_pkg::WAYS-1:0]             ram_far_o,

  output logic                                    far_load_o,
  output logic                                    near_load_o,
  output logic                                    near_way_o,

  output logic                                    event_valid_o,
  output cza_ct_pkg::cza_ct_event_t               event_o,
  output logic                                    flush_removed_o,
  output logic                                    removed_o,

  output logic                                    done_o,
  output logic                                    created_o,
  output cza_ct_pkg::cza_ct_handle_t              handle_o,
  output cza_ct_pkg::cza_ct_entry_t               entry_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  cza_ct_relocate_step_e step;

  logic [ROW_W-1:0] row0;
  logic [ROW_W-1:0] row1;
  cza_ct_entry_t entry;
  logic with_event;

  logic second;
  logic way;
  logic [SLOT_W-1:0] slot;
  logic [ROW_W-1:0] alternate;
  logic [SLOT_W-1:0] slot2;
  logic [ADDR_W-1:0] alternate2;
  logic third;
  logic [SLOT_W-1:0] slot3;
  logic [ADDR_W-1:0] alternate3;
  logic keep1;
  logic keep2;
  logic keep3;

  cza_ct_entry_t placed;
  logic place_keep1;
  logic place_keep2;
  logic place_keep3;
  logic [ROW_W-1:0] near_row_index;
  logic [ROW_W-1:0] other_row_index;

  function automatic logic [ROW_W-1:0] bucket_row(input logic [ROW_W-1:0] r0,
                                                  input logic [ROW_W-1:0] r1,
                                                  input logic w);
    return w ? r1 : r0;
  endfunction

  // path
  assign near_row_index = bucket_row(row0, row1, way);
  assign other_row_index = bucket_row(row0, row1, !way);

  assign step_o = step;
  assign bucket_address_o[0] = row0[ADDR_W-1:0];
  assign bucket_address_o[1] = row1[ADDR_W-1:0];
  assign way_o = way;
  assign slot_o = slot;
  assign row_o = near_row_index;
  assign second_o = second;
  assign alternate_o = alternate;
  assign slot2_o = slot2;
  assign alternate2_o = alternate2;
  assign third_o = third;
  assign slot3_o = slot3;
  assign fetch_o = step == STEP_FETCH;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      resident_way_o[w] = way == 1'(w);
    end
  end

  always_comb begin
    placed = entry;
    placed.alternate = other_row_index;
  end

  // the fetch step parks the third-level row in the unused half of the write-back register
  assign far_load_o = step == STEP_PLACE;
  assign near_load_o = step == STEP_PLACE || step == STEP_FETCH;
  assign near_way_o = step == STEP_FETCH ? !way : way;

  // moves in the place cycle, where a moved entry gets the tests of the running walks
  assign place_keep1 = !first_expired_i && !first_flushed_i;
  assign place_keep2 = !second_expired_i && !second_flushed_i;
  assign place_keep3 = !third_expired_i && !third_flushed_i;

  // events of entries removed instead of moved, then the creation
  always_comb begin
    event_valid_o = 1'b0;
    event_o = '0;
    flush_removed_o = 1'b0;
    removed_o = 1'b0;
    if (step == STEP_PLACE) begin
      event_o.kind = EVENT_EXPIRE;
      event_o.handle.bank = BANK_W'(BANK_INDEX);
      if (!place_keep1) begin
        event_valid_o = first_expired_i;
        flush_removed_o = first_flushed_i;
        removed_o = 1'b1;
        event_o.handle.way = way;
        event_o.handle.row = near_row_index;
        event_o.handle.slot = slot;
        event_o.key = first_i.key;
        event_o.orientation = first_i.orientation;
        event_o.state = first_i.state;
        event_o.mark = first_i.mark;
      end else if (!place_keep2) begin
        event_valid_o = second_expired_i;
        flush_removed_o = second_flushed_i;
        removed_o = 1'b1;
        event_o.handle.way = !way;
        event_o.handle.row = alternate;
        event_o.handle.slot = slot2;
        event_o.key = second_i.key;
        event_o.orientation = second_i.orientation;
        event_o.state = second_i.state;
        event_o.mark = second_i.mark;
      end else if (!place_keep3) begin
        event_valid_o = third_expired_i;
        flush_removed_o = third_flushed_i;
        removed_o = 1'b1;
        event_o.handle.way = way;
        event_o.handle.row = ROW_W'(alternate2);
        event_o.handle.slot = slot3;
        event_o.key = third_i.key;
        event_o.orientation = third_i.orientation;
        event_o.state = third_i.state;
        event_o.mark = third_i.mark;
      end
    end else if (done_o && created_o && with_event) begin
      event_valid_o = 1'b1;
      event_o.kind = EVENT_CREATE;
      event_o.handle = handle_o;
      event_o.key = entry.key;
      event_o.orientation = entry.orientation;
      event_o.state = entry.state;
      event_o.mark = entry.mark;
    end
  end

  // ram use
  always_comb begin
    ram_enable_o = '0;
    ram_write_o = '0;
    ram_address_o = '0;
    ram_far_o = '0;
    unique case (step)
      STEP_SEARCH: begin
        ram_enable_o = '1;
        ram_address_o = search_address_i;
      end
      STEP_DEEP: begin
        if (deep_enable_i) begin
          ram_enable_o = '1;
          ram_address_o = deep_address_i;
        end
      end
      STEP_PATH: begin
        ram_enable_o[!way] = 1'b1;
        ram_address_o[!way] = third ? alternate3 : alternate[ADDR_W-1:0];
        if (second) begin
          ram_enable_o[way] = 1'b1;
          ram_address_o[way] = alternate2;
        end
      end
      STEP_FETCH: begin
        ram_enable_o = '1;
        ram_address_o[!way] = alternate[ADDR_W-1:0];
        ram_address_o[way] = alternate2;
      end
      STEP_NEAR: begin
        ram_enable_o[way] = 1'b1;
        ram_write_o[way] = 1'b1;
        ram_address_o[way] = near_row_index[ADDR_W-1:0];
        if (keep1) begin
          ram_enable_o[!way] = 1'b1;
          ram_write_o[!way] = 1'b1;
          ram_address_o[!way] = alternate[ADDR_W-1:0];
          ram_far_o[!way] = 1'b1;
        end
      end
      STEP_FAR: begin
        ram_enable_o[way] = 1'b1;
        ram_write_o[way] = 1'b1;
        ram_address_o[way] = alternate2;
        ram_far_o[way] = 1'b1;
        if (third && keep3) begin
          ram_enable_o[!way] = 1'b1;
          ram_write_o[!way] = 1'b1;
          ram_address_o[!way] = alternate3;
        end
      end
      default: begin
      end
    endcase
  end

  // completion
  always_comb begin
    done_o = 1'b0;
    created_o = 1'b0;
    unique case (step)
      STEP_PICK: done_o = deep_found_i == '0;
      STEP_NEAR: begin
        done_o = !(second && keep1 && keep2);
        created_o = done_o;
      end
      STEP_FAR: begin
        done_o = 1'b1;
        created_o = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign handle_o = '{bank: BANK_W'(BANK_INDEX), way: way, row: near_row_index, slot: slot};
  assign entry_o = placed;
  assign busy_o = step != STEP_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step <= STEP_IDLE;
      second <= 1'b0;
      third <= 1'b0;
      way <= 1'b0;
      slot <= '0;
      keep1 <= 1'b0;
      keep2 <= 1'b0;
      keep3 <= 1'b0;
      with_event <= 1'b0;
    end else begin
      unique case (step)
        STEP_IDLE: begin
          if (start_i) begin
            step <= STEP_FLAGS;
            with_event <= event_i;
            third <= 1'b0;
          end
        end
        STEP_FLAGS: begin
          if (direct_any_i) begin
            second <= 1'b0;
            way <= direct_index_i[RESIDENT_W-1];
            slot <= direct_index_i[SLOT_W-1:0];
            step <= STEP_PATH;
          end else begin
            step <= STEP_SEARCH;
          end
        end
        STEP_SEARCH: begin
          if (search_last_i) begin
            step <= STEP_CHOOSE;
          end
        end
        STEP_CHOOSE: begin
          if (choice_any_i) begin
            second <= 1'b1;
            way <= choice_i[RESIDENT_W-1];
            slot <= choice_i[SLOT_W-1:0];
            step <= STEP_PATH;
          end else begin
            step <= STEP_DEEP;
          end
        end
        STEP_DEEP: begin
          if (deep_last_i) begin
            step <= STEP_PICK;
          end
        end
        STEP_PICK: begin
          if (deep_found_i != '0) begin
            second <= 1'b1;
            third <= 1'b1;
            way <= deep_way_i;
            slot <= deep_slot_i;
            step <= STEP_PATH;
          end else begin
            step <= STEP_IDLE;
          end
        end
        STEP_PATH: step <= third ? STEP_FETCH : STEP_PLACE;
        STEP_FETCH: step <= STEP_PLACE;
        STEP_PLACE: begin
          keep1 <= place_keep1;
          keep2 <= place_keep2;
          keep3 <= place_keep3;
          step <= STEP_NEAR;
        end
        STEP_NEAR: step <= done_o ? STEP_IDLE : STEP_FAR;
        STEP_FAR: step <= STEP_IDLE;
        default: step <= STEP_IDLE;
      endcase
    end
  end

  // path registers
  always_ff @(posedge clk_i) begin
    if (start_i && step == STEP_IDLE) begin
      row0 <= row0_i;
      row1 <= row1_i;
      entry <= entry_i;
    end
    if (step == STEP_FLAGS && direct_any_i) begin
      alternate <= alternate_i;
    end
    if (step == STEP_PICK) begin
      alternate <= alternate_i;
      slot2 <= deep_slot2_i;
      alternate2 <= deep_alternate2_i;
      slot3 <= deep_slot3_i;
      alternate3 <= deep_alternate3_i;
    end
    if (step == STEP_CHOOSE && choice_any_i) begin
      alternate <= alternate_i;
      slot2 <= choice_slot_i;
      alternate2 <= choice_alternate_i;
    end
  end

`ifndef SYNTHESIS
  start_when_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> step == STEP_IDLE);
  bounded_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> ##[1:29] done_o);
`endif

endmodule
