module cza_ct_relocate_far (
  // the row read from this way in the path step
  input  cza_ct_pkg::cza_ct_row_t        row_i,
  input  logic                           resident_i,

  input  logic                           second_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]  slot2_i,
  input  logic                           third_i,
  input  logic [cza_ct_pkg::SLOT_W-1:0]  slot3_i,
  input  cza_ct_pkg::cza_ct_entry_t      first_i,
  input  cza_ct_pkg::cza_ct_entry_t      second_entry_i,

  output cza_ct_pkg::cza_ct_row_t        row_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  // the resident's way takes the second-level entry, the other way the resident
  always_comb begin
    row_o = row_i;
    if (resident_i) begin
      if (third_i) begin
        row_o[slot3_i] = second_entry_i;
      end else if (second_i) begin
        row_o[ct_lowest_free(row_i)] = second_entry_i;
      end
    end else if (third_i || second_i) begin
      row_o[slot2_i] = first_i;
    end else begin
      row_o[ct_lowest_free(row_i)] = first_i;
    end
  end

endmodule
