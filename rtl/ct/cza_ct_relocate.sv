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

  cza_ct_relocate_step_e step;
  logic [WAYS-1:0][ADDR_W-1:0] bucket_address;

  logic [WAYS-1:0][SLOTS-1:0][ROW_W-1:0] resident_alternate;
  logic [WAYS-1:0][SLOTS-1:0] read_valid;
  logic [WAYS-1:0][SLOTS-1:0][ADDR_W-1:0] read_alternate;

  logic direct_any;
  logic [RESIDENT_W-1:0] direct_index;
  logic search_last;
  logic choice_any;
  logic [RESIDENT_W-1:0] choice;
  logic [SLOT_W-1:0] choice_slot;
  logic [ADDR_W-1:0] choice_alternate;
  logic deep_last;
  logic [WAYS-1:0] deep_found;
  logic deep_way;
  logic [SLOT_W-1:0] deep_slot;
  logic [SLOT_W-1:0] deep_slot2;
  logic [ADDR_W-1:0] deep_alternate2;
  logic [SLOT_W-1:0] deep_slot3;
  logic [ADDR_W-1:0] deep_alternate3;
  logic [ROW_W-1:0] resident_alternate_chosen;
  logic [WAYS-1:0][ADDR_W-1:0] search_address;
  logic deep_enable;
  logic [WAYS-1:0][ADDR_W-1:0] deep_address;

  logic way;
  logic [WAYS-1:0] resident_way;
  logic [SLOT_W-1:0] slot;
  logic [ROW_W-1:0] near_row_index;
  logic second;
  logic [ROW_W-1:0] alternate;
  logic [SLOT_W-1:0] slot2;
  logic [ADDR_W-1:0] alternate2;
  logic third;
  logic [SLOT_W-1:0] slot3;
  logic fetch;

  cza_ct_entry_t first_moved;
  logic first_expired;
  logic first_flushed;
  cza_ct_entry_t second_moved;
  logic second_expired;
  logic second_flushed;
  cza_ct_event_entry_t third_entry;
  logic third_expired;
  logic third_flushed;
  cza_ct_row_t third_row;

  // fields of the rows that the search reads
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        resident_alternate[w][s] = near_i[w][s].alternate;
        read_valid[w][s] = read_data_i[w][s].valid;
        read_alternate[w][s] = read_data_i[w][s].alternate[ADDR_W-1:0];
      end
    end
  end

  // search for a path
  cza_ct_relocate_search #(
    .CFG(CFG)
  ) u_search (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .step_i(step),
    .bucket_address_i(bucket_address),
    .resident_alternate_i(resident_alternate),
    .read_valid_i(read_valid),
    .read_alternate_i(read_alternate),
    .room_i(room_i),
    .direct_any_o(direct_any),
    .direct_index_o(direct_index),
    .search_last_o(search_last),
    .choice_any_o(choice_any),
    .choice_o(choice),
    .choice_slot_o(choice_slot),
    .choice_alternate_o(choice_alternate),
    .deep_last_o(deep_last),
    .deep_found_o(deep_found),
    .deep_way_o(deep_way),
    .deep_slot_o(deep_slot),
    .deep_slot2_o(deep_slot2),
    .deep_alternate2_o(deep_alternate2),
    .deep_slot3_o(deep_slot3),
    .deep_alternate3_o(deep_alternate3),
    .alternate_o(resident_alternate_chosen),
    .search_address_o(search_address),
    .deep_enable_o(deep_enable),
    .deep_address_o(deep_address)
  );

  // steps, path registers and the new entry
  cza_ct_relocate_steps #(
    .CFG(CFG),
    .BANK_INDEX(BANK_INDEX)
  ) u_steps (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(start_i),
    .row0_i(row0_i),
    .row1_i(row1_i),
    .entry_i(entry_i),
    .event_i(event_i),
    .direct_any_i(direct_any),
    .direct_index_i(direct_index),
    .search_last_i(search_last),
    .choice_any_i(choice_any),
    .choice_i(choice),
    .choice_slot_i(choice_slot),
    .choice_alternate_i(choice_alternate),
    .deep_last_i(deep_last),
    .deep_found_i(deep_found),
    .deep_way_i(deep_way),
    .deep_slot_i(deep_slot),
    .deep_slot2_i(deep_slot2),
    .deep_alternate2_i(deep_alternate2),
    .deep_slot3_i(deep_slot3),
    .deep_alternate3_i(deep_alternate3),
    .alternate_i(resident_alternate_chosen),
    .search_address_i(search_address),
    .deep_enable_i(deep_enable),
    .deep_address_i(deep_address),
    .first_i(ct_event_entry(first_moved)),
    .first_expired_i(first_expired),
    .first_flushed_i(first_flushed),
    .second_i(ct_event_entry(second_moved)),
    .second_expired_i(second_expired),
    .second_flushed_i(second_flushed),
    .third_i(third_entry),
    .third_expired_i(third_expired),
    .third_flushed_i(third_flushed),
    .step_o(step),
    .bucket_address_o(bucket_address),
    .way_o(way),
    .resident_way_o(resident_way),
    .slot_o(slot),
    .row_o(near_row_index),
    .second_o(second),
    .alternate_o(alternate),
    .slot2_o(slot2),
    .alternate2_o(alternate2),
    .third_o(third),
    .slot3_o(slot3),
    .fetch_o(fetch),
    .busy_o(busy_o),
    .ram_enable_o(ram_enable_o),
    .ram_write_o(ram_write_o),
    .ram_address_o(ram_address_o),
    .ram_far_o(ram_far_o),
    .far_load_o(far_load_o),
    .near_load_o(near_load_o),
    .near_way_o(near_way_o),
    .event_valid_o(event_valid_o),
    .event_o(event_o),
    .flush_removed_o(flush_removed_o),
    .removed_o(removed_o),
    .done_o(done_o),
    .created_o(created_o),
    .handle_o(handle_o),
    .entry_o(entry_o)
  );

  // resident and near row
  cza_ct_relocate_resident u_resident (
    .near_i(near_i),
    .way_i(way),
    .slot_i(slot),
    .row_i(near_row_index),
    .tick_i(tick_i),
    .timeouts_i(timeouts_i),
    .flush_i(flush_i),
    .placed_i(entry_o),
    .fetch_i(fetch),
    .fetched_row_i(third_row),
    .moved_o(first_moved),
    .expired_o(first_expired),
    .flushed_o(first_flushed),
    .near_row_o(near_row_o)
  );

  // second- and third-level entries
  cza_ct_relocate_levels #(
    .CFG(CFG)
  ) u_levels (
    .read_data_i(read_data_i),
    .way_i(way),
    .second_i(second),
    .slot2_i(slot2),
    .alternate_i(alternate),
    .third_i(third),
    .slot3_i(slot3),
    .alternate2_i(alternate2),
    .tick_i(tick_i),
    .timeouts_i(timeouts_i),
    .flush_i(flush_i),
    .second_o(second_moved),
    .second_expired_o(second_expired),
    .second_flushed_o(second_flushed),
    .third_o(third_entry),
    .third_expired_o(third_expired),
    .third_flushed_o(third_flushed),
    .fetched_row_o(third_row)
  );

  // far rows, one piece per way
  for (genvar w = 0; w < WAYS; w++) begin : g_far
    cza_ct_relocate_far u_far (
      .row_i(read_data_i[w]),
      .resident_i(resident_way[w]),
      .second_i(second),
      .slot2_i(slot2),
      .third_i(third),
      .slot3_i(slot3),
      .first_i(first_moved),
      .second_entry_i(second_moved),
      .row_o(far_rows_o[w])
    );
  end

`ifndef SYNTHESIS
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
`endif

endmodule
