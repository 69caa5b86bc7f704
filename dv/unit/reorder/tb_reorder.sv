module tb_reorder;
  import cza_pkg::*;

  function automatic cza_cfg_t small_config();
    cza_cfg_t value;
    value = CZA_CFG_SHIPPED;
    value.tuples = 8;
    value.banks = 4;
    return value;
  endfunction

  localparam cza_cfg_t SMALL_CFG = small_config();

  tb_reorder_env #(
    .CFG(CZA_CFG_SHIPPED),
    .NAME("shipped"),
    .SEED(64'h94d0_49bb_1331_11eb)
  ) u_shipped ();

  tb_reorder_env #(
    .CFG(SMALL_CFG),
    .NAME("small"),
    .SEED(64'h0123_4567_89ab_cdef)
  ) u_small ();

  initial begin
    wait (u_shipped.finished && u_small.finished);
    if (u_shipped.failures + u_small.failures == 0) begin
      $display("TEST PASS tb_reorder");
    end else begin
      $display("TEST FAIL tb_reorder: %0d errors, first %s", u_shipped.failures + u_small.failures,
               u_shipped.failures > 0 ? u_shipped.first_failure : u_small.first_failure);
    end
    $finish;
  end

endmodule
