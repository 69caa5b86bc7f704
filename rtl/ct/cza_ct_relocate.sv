module cza_ct_relocate #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter int unsigned BANK_INDEX = 0,
  localparam int unsigned ADDR_W = cza_ct_pkg::ct_clog2(CFG.rows)
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,

  // the creating operation, from its update stage when both buckets are full
  input  logic                                      start_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]              row0_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]              row1_i,
  input  cza_ct_pkg::cza_ct_entry_t                 entry_i,
  input  logic                                      event_i,

  // near rows are held by the bank in its write-back register
  input  cza_ct_bank_pkg::cza_ct_pair_t             near_i,
  input  cza_ct_bank_pkg::cza_ct_pair_t             read_data_i,
  input  logic [cza_ct_pkg::WAYS-1:0][CFG.rows-1:0] room_i,
  input  logic [cza_ct_pkg::TICK_W-1:0]             tick_i,
  input  cza_ct_pkg::cza_ct_timeouts_t              timeouts_i,
  input  cza_ct_pkg::cza_ct_flush_t                 flush_i,

  output logic                                      busy_o,
  output logic [cza_ct_pkg::WAYS-1:0]               ram_enable_o,
  output logic [cza_ct_pkg::WAYS-1:0]               ram_write_o,
  output logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0]   ram_address_o,
  output logic [cza_ct_pkg::WAYS-1:0]               ram_far_o,

  // row updates for the bank registers in the place cycle
  output logic                                      far_load_o,
  output cza_ct_bank_pkg::cza_ct_pair_t             far_rows_o,
  output logic                                      near_load_o,
  output logic                                      near_way_o,
  output cza_ct_pkg::cza_ct_row_t                   near_row_o,

  output logic                                      event_valid_o,
  output cza_ct_pkg::cza_ct_event_t                 event_o,
  output logic                                      flush_removed_o,
  output logic                                      removed_o,

  output logic                                      done_o,
  output logic                                      created_o,
  output cza_ct_pkg::cza_ct_handle_t                handle_o,
  output cza_ct_pkg::cza_ct_entry_t                 entry_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  localparam int unsigned PROBES = SLOTS * SLOTS;
  localparam int unsigned PROBE_W = $clog2(PROBES + 1);
  localparam int unsigned PROBE_INDEX_W = 2 * SLOT_W;

  typedef enum logic [3:0] {
    STEP_IDLE = 4'd0,
    STEP_FLAGS = 4'd1,
    STEP_SEARCH = 4'd2,
    STEP_CHOOSE = 4'd3,
    STEP_DEEP = 4'd4,
    STEP_PICK = 4'd5,
    STEP_PATH = 4'd6,
    STEP_FETCH = 4'd7,
    STEP_PLACE = 4'd8,
    STEP_NEAR = 4'd9,
    STEP_FAR = 4'd10
  } step_e;

  step_e step;
  logic [SLOT_W-1:0] index;
  logic evaluate;
  logic [SLOT_W-1:0] evaluate_index;
  logic [PROBE_W-1:0] probe;
  logic probe_evaluate;
  logic [PROBE_INDEX_W-1:0] probe_evaluate_index;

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

  logic [RESIDENTS-1:0] found;
  logic [RESIDENTS-1:0][SLOT_W-1:0] found_slot;
  logic [RESIDENTS-1:0][ADDR_W-1:0] found_alternate;

  logic [RESIDENTS-1:0] direct;
  logic direct_any;
  logic [RESIDENT_W-1:0] direct_index;

  logic [WAYS-1:0] hit_any;
  logic [WAYS-1:0][SLOT_W-1:0] hit_slot;
  logic [WAYS-1:0][ADDR_W-1:0] hit_alternate;
  logic [RESIDENTS-1:0] found_now;
  logic [RESIDENT_W-1:0] choice;
  logic choice_any;

  // second-level entries by resident way, then resident slot and second-level slot
  logic [WAYS-1:0][PROBES-1:0][ADDR_W-1:0] level2_alternate;
  logic [WAYS-1:0][PROBES-1:0] level2_usable;
  logic [WAYS-1:0][ADDR_W-1:0] bucket_address;
  logic [WAYS-1:0] deep_hit;
  logic [WAYS-1:0] deep_found;
  logic [WAYS-1:0][PROBE_INDEX_W-1:0] deep_index;
  logic [WAYS-1:0][SLOT_W-1:0] deep_slot;
  logic [WAYS-1:0][ADDR_W-1:0] deep_alternate;
  logic deep_way;

  cza_ct_entry_t first;
  cza_ct_entry_t first_moved;
  cza_ct_entry_t second_entry;
  cza_ct_entry_t second_moved;
  cza_ct_entry_t third_entry;
  cza_ct_entry_t third_moved;
  cza_ct_entry_t placed;
  cza_ct_row_t third_row;
  logic first_expired;
  logic first_flushed;
  logic second_expired;
  logic second_flushed;
  logic third_expired;
  logic third_flushed;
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

  // step 1: the first resident whose alternate row has room
  always_comb begin
    for (int unsigned r = 0; r < RESIDENTS; r++) begin
      direct[r] = room_i[1 - r / SLOTS][near_i[r / SLOTS][r % SLOTS].alternate[ADDR_W-1:0]];
    end
    direct_any = direct != '0;
    direct_index = '0;
    for (int r = RESIDENTS - 1; r >= 0; r--) begin
      if (direct[r]) begin
        direct_index = RESIDENT_W'(r);
      end
    end
  end

  // step 2: a second-level row read for resident i of way w sits in way 1 - w
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      hit_any[w] = 1'b0;
      hit_slot[w] = '0;
      hit_alternate[w] = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (read_data_i[1 - w][s].valid
            && room_i[w][read_data_i[1 - w][s].alternate[ADDR_W-1:0]]) begin
          hit_any[w] = 1'b1;
          hit_slot[w] = SLOT_W'(s);
          hit_alternate[w] = read_data_i[1 - w][s].alternate[ADDR_W-1:0];
        end
      end
    end
    found_now = found;
    if (evaluate) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        found_now[w * SLOTS + 32'(evaluate_index)] = hit_any[w];
      end
    end
    choice_any = found_now != '0;
    choice = '0;
    for (int r = RESIDENTS - 1; r >= 0; r--) begin
      if (found_now[r]) begin
        choice = RESIDENT_W'(r);
      end
    end
  end

  // step 3: a third-level row read for resident way w sits in way w, so the step 2 check of
  // way 1 - w applies to it
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      deep_hit[w] = probe_evaluate && level2_usable[w][probe_evaluate_index] && hit_any[1 - w];
    end
  end

  assign deep_way = !deep_found[0];
  assign bucket_address[0] = row0[ADDR_W-1:0];
  assign bucket_address[1] = row1[ADDR_W-1:0];

  // moves in the place cycle, where a moved entry gets the tests of the running walks
  assign near_row_index = bucket_row(row0, row1, way);
  assign other_row_index = bucket_row(row0, row1, !way);

  always_comb begin
    first = near_i[way][slot];
    first_moved = first;
    first_moved.alternate = near_row_index;
    first_expired = ct_past_timeout(first, tick_i, timeouts_i);
    first_flushed = !first_expired && ct_flush_match(first, flush_i);
    place_keep1 = !first_expired && !first_flushed;

    second_entry = read_data_i[!way][slot2];
    second_moved = second_entry;
    second_moved.alternate = alternate;
    second_expired = second && ct_past_timeout(second_entry, tick_i, timeouts_i);
    second_flushed = second && !second_expired && ct_flush_match(second_entry, flush_i);
    place_keep2 = !second_expired && !second_flushed;

    third_entry = read_data_i[way][slot3];
    third_moved = third_entry;
    third_moved.alternate = ROW_W'(alternate2);
    third_expired = third && ct_past_timeout(third_entry, tick_i, timeouts_i);
    third_flushed = third && !third_expired && ct_flush_match(third_entry, flush_i);
    place_keep3 = !third_expired && !third_flushed;

    placed = entry;
    placed.alternate = other_row_index;

    far_rows_o = read_data_i;
    if (third) begin
      far_rows_o[!way][slot2] = first_moved;
      far_rows_o[way][slot3] = second_moved;
    end else if (second) begin
      far_rows_o[!way][slot2] = first_moved;
      far_rows_o[way][ct_lowest_free(read_data_i[way])] = second_moved;
    end else begin
      far_rows_o[!way][ct_lowest_free(read_data_i[!way])] = first_moved;
    end

    third_row = read_data_i[!way];
    third_row[ct_lowest_free(read_data_i[!way])] = third_moved;

    near_row_o = near_i[way];
    near_row_o[slot] = placed;
    if (step == STEP_FETCH) begin
      near_row_o = third_row;
    end
  end

  // the fetch step parks the third-level row in the unused half of the write-back register
  assign far_load_o = step == STEP_PLACE;
  assign near_load_o = step == STEP_PLACE || step == STEP_FETCH;
  assign near_way_o = step == STEP_FETCH ? !way : way;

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
        event_valid_o = first_expired;
        flush_removed_o = first_flushed;
        removed_o = 1'b1;
        event_o.handle.way = way;
        event_o.handle.row = near_row_index;
        event_o.handle.slot = slot;
        event_o.key = first.key;
        event_o.orientation = first.orientation;
        event_o.state = first.state;
        event_o.mark = first.mark;
      end else if (!place_keep2) begin
        event_valid_o = second_expired;
        flush_removed_o = second_flushed;
        removed_o = 1'b1;
        event_o.handle.way = !way;
        event_o.handle.row = alternate;
        event_o.handle.slot = slot2;
        event_o.key = second_entry.key;
        event_o.orientation = second_entry.orientation;
        event_o.state = second_entry.state;
        event_o.mark = second_entry.mark;
      end else if (!place_keep3) begin
        event_valid_o = third_expired;
        flush_removed_o = third_flushed;
        removed_o = 1'b1;
        event_o.handle.way = way;
        event_o.handle.row = ROW_W'(alternate2);
        event_o.handle.slot = slot3;
        event_o.key = third_entry.key;
        event_o.orientation = third_entry.orientation;
        event_o.state = third_entry.state;
        event_o.mark = third_entry.mark;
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
        ram_address_o[1] = near_i[0][index].alternate[ADDR_W-1:0];
        ram_address_o[0] = near_i[1][index].alternate[ADDR_W-1:0];
      end
      STEP_DEEP: begin
        if (32'(probe) < PROBES) begin
          ram_enable_o = '1;
          for (int unsigned w = 0; w < WAYS; w++) begin
            ram_address_o[w] = level2_alternate[w][probe[PROBE_INDEX_W-1:0]];
          end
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
      STEP_PICK: done_o = deep_found == '0;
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
      index <= '0;
      evaluate <= 1'b0;
      evaluate_index <= '0;
      probe <= '0;
      probe_evaluate <= 1'b0;
      probe_evaluate_index <= '0;
      found <= '0;
      deep_found <= '0;
      second <= 1'b0;
      third <= 1'b0;
      way <= 1'b0;
      slot <= '0;
      keep1 <= 1'b0;
      keep2 <= 1'b0;
      keep3 <= 1'b0;
      with_event <= 1'b0;
    end else begin
      evaluate <= 1'b0;
      probe_evaluate <= 1'b0;
      if (probe_evaluate) begin
        deep_found <= deep_found | deep_hit;
      end
      unique case (step)
        STEP_IDLE: begin
          if (start_i) begin
            step <= STEP_FLAGS;
            with_event <= event_i;
            third <= 1'b0;
          end
        end
        STEP_FLAGS: begin
          found <= '0;
          if (direct_any) begin
            second <= 1'b0;
            way <= direct_index[RESIDENT_W-1];
            slot <= direct_index[SLOT_W-1:0];
            step <= STEP_PATH;
          end else begin
            index <= '0;
            step <= STEP_SEARCH;
          end
        end
        STEP_SEARCH: begin
          found <= found_now;
          evaluate <= 1'b1;
          evaluate_index <= index;
          index <= index + 1'b1;
          if (32'(index) == SLOTS - 1) begin
            step <= STEP_CHOOSE;
          end
        end
        STEP_CHOOSE: begin
          found <= found_now;
          if (choice_any) begin
            second <= 1'b1;
            way <= choice[RESIDENT_W-1];
            slot <= choice[SLOT_W-1:0];
            step <= STEP_PATH;
          end else begin
            probe <= '0;
            deep_found <= '0;
            step <= STEP_DEEP;
          end
        end
        STEP_DEEP: begin
          probe_evaluate <= 32'(probe) < PROBES;
          probe_evaluate_index <= probe[PROBE_INDEX_W-1:0];
          probe <= probe + 1'b1;
          if (32'(probe) == PROBES) begin
            step <= STEP_PICK;
          end
        end
        STEP_PICK: begin
          if (deep_found != '0) begin
            second <= 1'b1;
            third <= 1'b1;
            way <= deep_way;
            slot <= deep_index[deep_way][PROBE_INDEX_W-1:SLOT_W];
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
    if (step == STEP_FLAGS && direct_any) begin
      alternate <= near_i[direct_index[RESIDENT_W-1]][direct_index[SLOT_W-1:0]].alternate;
    end
    if (step == STEP_SEARCH || step == STEP_CHOOSE) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (evaluate) begin
          found_slot[w * SLOTS + 32'(evaluate_index)] <= hit_slot[w];
          found_alternate[w * SLOTS + 32'(evaluate_index)] <= hit_alternate[w];
        end
      end
    end

    // a second-level entry whose alternate row is the resident's own bucket cannot start a
    // third step, because the near write would be overwritten by the far write
    if (evaluate) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          level2_alternate[w][32'(evaluate_index) * SLOTS + s]
            <= read_data_i[1 - w][s].alternate[ADDR_W-1:0];
          level2_usable[w][32'(evaluate_index) * SLOTS + s]
            <= read_data_i[1 - w][s].valid
               && read_data_i[1 - w][s].alternate[ADDR_W-1:0] != bucket_address[w];
        end
      end
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (deep_hit[w] && !deep_found[w]) begin
        deep_index[w] <= probe_evaluate_index;
        deep_slot[w] <= hit_slot[1 - w];
        deep_alternate[w] <= hit_alternate[1 - w];
      end
    end
    if (step == STEP_PICK) begin
      alternate <= near_i[deep_way][deep_index[deep_way][PROBE_INDEX_W-1:SLOT_W]].alternate;
      slot2 <= deep_index[deep_way][SLOT_W-1:0];
      alternate2 <= level2_alternate[deep_way][deep_index[deep_way]];
      slot3 <= deep_slot[deep_way];
      alternate3 <= deep_alternate[deep_way];
    end
    if (step == STEP_CHOOSE && choice_any) begin
      alternate <= near_i[choice[RESIDENT_W-1]][choice[SLOT_W-1:0]].alternate;
      if (evaluate && 32'(choice % SLOTS) == 32'(evaluate_index)) begin
        slot2 <= hit_slot[choice[RESIDENT_W-1]];
        alternate2 <= hit_alternate[choice[RESIDENT_W-1]];
      end else begin
        slot2 <= found_slot[choice];
        alternate2 <= found_alternate[choice];
      end
    end
  end

`ifndef SYNTHESIS
  start_when_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> step == STEP_IDLE);
  buckets_full_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    step == STEP_FLAGS |-> (&ct_valid_bits(near_i[0])) && (&ct_valid_bits(near_i[1])));
  far_slot_free_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    step == STEP_PLACE && second && !third |-> ct_free_count(read_data_i[way]) != '0);
  third_slot_free_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    step == STEP_FETCH |-> ct_free_count(read_data_i[!way]) != '0);
  third_level_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    step == STEP_PLACE && third |-> read_data_i[way][slot3].valid);
  far_direct_free_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    step == STEP_PLACE && !second |-> ct_free_count(read_data_i[!way]) != '0);
  second_level_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    step == STEP_PLACE && second |-> read_data_i[!way][slot2].valid);
  bounded_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> ##[1:29] done_o);
`endif

endmodule
