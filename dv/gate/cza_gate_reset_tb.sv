`timescale 1ns/1ps
`include "cza_gate_ports.svh"

module cza_gate_reset_tb;

  localparam int RESET_CYCLES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic key_valid = 1'b0;
  logic [`CZA_KEY_W-1:0] key = '0;
  logic result_ready = 1'b0;
  logic [`CZA_REQ_W-1:0] axil_req = '0;
  wire key_ready;
  wire result_valid;
  wire [`CZA_RESULT_W-1:0] result;
  wire [`CZA_RSP_W-1:0] axil_rsp;

  int cycles;
  int cycle;
  int unknown_count = 0;
  int ready_cycle = -1;

  cza_gate_top u_gate (
    .clk_i(clk),
    .rst_ni(rst_n),
    .key_valid_i(key_valid),
    .key_ready_o(key_ready),
    .key_i(key),
    .result_valid_o(result_valid),
    .result_ready_i(result_ready),
    .result_o(result),
    .axil_req_i(axil_req),
    .axil_rsp_o(axil_rsp)
  );

  always #5 clk = ~clk;

  task automatic check(input string name, input logic value);
    if (value !== 1'b0 && value !== 1'b1) begin
      unknown_count++;
      if (unknown_count <= 20) $display("ERROR cycle %0d after reset: %s is %b", cycle, name, value);
    end
  endtask

  // outputs are sampled at the falling edge, half a cycle after the flops have settled
  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 1000;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      `CZA_CONTROL_CHECKS
      if (ready_cycle < 0 && key_ready === 1'b1) ready_cycle = cycle;
    end

    if (ready_cycle < 0) begin
      $display("TEST FAIL gate_reset: key_ready_o still low %0d cycles after reset", cycles);
      $fatal(1, "test failed");
    end
    if (unknown_count != 0) begin
      $display("TEST FAIL gate_reset: %0d unknown control samples in %0d cycles", unknown_count, cycles);
      $fatal(1, "test failed");
    end
    $display("key_ready_o rose %0d cycles after reset", ready_cycle);
    $display("TEST PASS gate_reset: control outputs known for %0d cycles", cycles);
    $finish;
  end

endmodule
