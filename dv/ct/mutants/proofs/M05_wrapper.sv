module @UNIT@_from_reset
@PORTS@

  localparam logic [3:0] PATH_STEP = cza_ct_bank_pkg::STEP_PATH;
  localparam logic [3:0] FETCH_STEP = cza_ct_bank_pkg::STEP_FETCH;
  localparam logic [3:0] PLACE_STEP = cza_ct_bank_pkg::STEP_PLACE;
  localparam logic [3:0] NEAR_STEP = cza_ct_bank_pkg::STEP_NEAR;
  localparam logic [3:0] FAR_STEP = cza_ct_bank_pkg::STEP_FAR;

  logic started_q = 1'b0;
  (* keep *) logic second_read;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  @UNIT@ #(
    .CFG(CFG),
    .BANK_INDEX(BANK_INDEX)
  ) u_dut (
    .*,
    .rst_ni(rst_ni && started_q),
    .far_rows_o()
  );

  // the bank loads the far rows only with far_load_o
  assign far_rows_o = far_load_o ? u_dut.far_rows_o : '0;

  // both flags agree from the path step to the end of the relocation
  assign second_read = u_dut.second
                       && u_dut.step inside {PATH_STEP, FETCH_STEP, PLACE_STEP, NEAR_STEP, FAR_STEP};

endmodule
