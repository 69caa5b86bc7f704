module tb_dispatch;
  import cza_pkg::*;

  function automatic cza_cfg_t small_config();
    cza_cfg_t value;
    value = CZA_CFG_SHIPPED;
    value.tuples = 8;
    value.banks = 4;
    return value;
  endfunction

  localparam cza_cfg_t SMALL_CFG = small_config();

  tb_dispatch_env #(
    .CFG(CZA_CFG_SHIPPED),
    .NAME("shipped"),
    .SEED(64'h9e37_79b9_7f4a_7c15)
  ) u_shipped ();

  tb_dispatch_env #(
    .CFG(SMALL_CFG),
    .NAME("small"),
    .SEED(64'hbf58_476d_1ce4_e5b9)
  ) u_small ();

  initial begin
    wait (u_shipped.finished && u_small.finished);
    if (u_shipped.failures + u_small.failures == 0) begin
      $display("TEST PASS tb_dispatch");
    end else begin
      $display("TEST FAIL tb_dispatch: %0d errors, first %s", u_shipped.failures + u_small.failures,
               u_shipped.failures > 0 ? u_shipped.first_failure : u_small.first_failure);
    end
    $finish;
  end

endmodule
