module cza_ct_bank_forward (
  input  logic                            clk_i,

  // update stage
  input  logic                            u_valid_i,
  input  cza_ct_bank_pkg::cza_ct_source_e source_i,
  input  cza_ct_pkg::cza_ct_row_t         u_row_i,
  input  cza_ct_pkg::cza_ct_row_t         update_row_i,
  input  logic                            relocate_start_i,

  // near row of a relocation
  input  logic                            near_load_i,
  input  cza_ct_pkg::cza_ct_row_t         near_row_i,

  input  logic                            w_valid_i,

  output cza_ct_pkg::cza_ct_row_t         source_row_o,
  output cza_ct_pkg::cza_ct_row_t         w_row_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  cza_ct_row_t source_row;
  cza_ct_row_t w_row;
  cza_ct_row_t last_row;

  // row from the ram, or from the operation one or two ahead
  always_comb begin
    unique case (source_i)
      SOURCE_WRITE: source_row = w_row;
      SOURCE_LAST: source_row = last_row;
      default: source_row = u_row_i;
    endcase
  end

  // write-back row and the last row written
  always_ff @(posedge clk_i) begin
    if (u_valid_i) begin
      w_row <= relocate_start_i ? source_row : update_row_i;
    end else if (near_load_i) begin
      w_row <= near_row_i;
    end

    if (w_valid_i) begin
      last_row <= w_row;
    end
  end

  assign source_row_o = source_row;
  assign w_row_o = w_row;

endmodule
