module cza_ct_relocate_levels #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned ADDR_W = cza_ct_pkg::ct_clog2(CFG.rows)
) (
  input  cza_ct_bank_pkg::cza_ct_pair_t        read_data_i,
  input  logic                                 way_i,
  input  logic                                 second_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]        slot2_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]         alternate_i,
  input  logic                                 third_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]        slot3_i,
  input  logic [ADDR_W-1:0]                    alternate2_i,

  input  logic [cza_ct_pkg::TICK_W-1:0]        tick_i,
  input  cza_ct_pkg::cza_ct_timeouts_t         timeouts_i,
  input  cza_ct_pkg::cza_ct_flush_t            flush_i,

  output cza_ct_pkg::cza_ct_entry_t            second_o,
  output logic                                 second_expired_o,
  output logic                                 second_flushed_o,
  output cza_ct_bank_pkg::cza_ct_event_entry_t third_o,
  output logic                                 third_expired_o,
  output logic                                 third_flushed_o,

  // the third-level row with its entry moved in, parked by the fetch step
  output cza_ct_pkg::cza_ct_row_t              fetched_row_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  logic [WAYS-1:0][SLOTS-1:0] read_expired;
  logic [WAYS-1:0][SLOTS-1:0] read_matched;
  cza_ct_entry_t second_entry;
  cza_ct_entry_t third_entry;
  cza_ct_entry_t third_moved;
  logic second_expired;
  logic second_flushed;
  logic third_expired;
  logic third_flushed;

  // every slot read is tested before the path picks its entries, because testing the 377-bit
  // entries that the way and slot registers select missed 575 MHz by 67.0 ps into the bank's
  // event queue
  assign read_expired = ct_pair_expired(read_data_i, tick_i, timeouts_i);
  assign read_matched = ct_pair_flush_match(read_data_i, flush_i);

  // second-level entry, moved to the resident's alternate row
  always_comb begin
    second_entry = read_data_i[!way_i][slot2_i];
    second_o = second_entry;
    second_o.alternate = alternate_i;
    second_expired = second_i && read_expired[!way_i][slot2_i];
    second_flushed = second_i && !second_expired && read_matched[!way_i][slot2_i];
  end

  // third-level entry, moved to the second-level entry's alternate row
  always_comb begin
    third_entry = read_data_i[way_i][slot3_i];
    third_moved = third_entry;
    third_moved.alternate = ROW_W'(alternate2_i);
    third_expired = third_i && read_expired[way_i][slot3_i];
    third_flushed = third_i && !third_expired && read_matched[way_i][slot3_i];

    fetched_row_o = read_data_i[!way_i];
    fetched_row_o[ct_lowest_free(read_data_i[!way_i])] = third_moved;
  end

  assign second_expired_o = second_expired;
  assign second_flushed_o = second_flushed;
  assign third_o = ct_event_entry(third_entry);
  assign third_expired_o = third_expired;
  assign third_flushed_o = third_flushed;

endmodule
