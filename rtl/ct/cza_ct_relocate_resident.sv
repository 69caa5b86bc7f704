module cza_ct_relocate_resident (
  // near rows are held by the bank in its write-back register
  input  cza_ct_bank_pkg::cza_ct_pair_t  near_i,
  input  logic                           way_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]  slot_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]   row_i,

  input  logic [cza_ct_pkg::TICK_W-1:0]  tick_i,
  input  cza_ct_pkg::cza_ct_timeouts_t   timeouts_i,
  input  cza_ct_pkg::cza_ct_flush_t      flush_i,

  // the new entry and the third-level row of the fetch step
  input  cza_ct_pkg::cza_ct_entry_t      placed_i,
  input  logic                           fetch_i,
  input  cza_ct_pkg::cza_ct_row_t        fetched_row_i,

  output cza_ct_pkg::cza_ct_entry_t      moved_o,
  output logic                           expired_o,
  output logic                           flushed_o,
  output cza_ct_pkg::cza_ct_row_t        near_row_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  logic [WAYS-1:0][SLOTS-1:0] near_expired;
  logic [WAYS-1:0][SLOTS-1:0] near_matched;

  // every resident is tested before the path picks one, to keep the way and slot registers
  // off the tests
  assign near_expired = ct_pair_expired(near_i, tick_i, timeouts_i);
  assign near_matched = ct_pair_flush_match(near_i, flush_i);

  // the resident moved out of its bucket, unless a running walk removes it
  always_comb begin
    moved_o = near_i[way_i][slot_i];
    moved_o.alternate = row_i;
    expired_o = near_expired[way_i][slot_i];
    flushed_o = !expired_o && near_matched[way_i][slot_i];
  end

  // the new entry takes the resident's slot
  always_comb begin
    near_row_o = near_i[way_i];
    near_row_o[slot_i] = placed_i;
    if (fetch_i) begin
      near_row_o = fetched_row_i;
    end
  end

endmodule
