`timescale 1ns/1ps
`include "cza_ct_gate_ports.svh"

module cza_ct_gate_reset_tb;

  localparam int RESET_CYCLES = 4;
  localparam logic [11:0] STATE_ADDRESS = 12'h014;
  localparam int PORT_CHECKS = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`CZA_CT_REQ_W-1:0] req = '0;
  logic [`CZA_CT_AXIL_REQ_W-1:0] axil_req = '0;
  wire req_ready;
  wire result_valid;
  wire [`CZA_CT_RESULT_W-1:0] result;
  wire event_valid;
  wire [`CZA_CT_EVENT_W-1:0] event_data;
  wire [`CZA_CT_AXIL_RSP_W-1:0] axil_rsp;

  int cycles;
  int cycle;
  int errors = 0;
  string port_name[PORT_CHECKS];
  int unknown_samples[PORT_CHECKS];
  int ready_cycle = -1;
  int axil_ready_cycle = -1;
  int last_busy_read = -1;
  int walk_end_read = -1;
  int busy_reads = 0;
  int address_cycle;
  bit read_open = 1'b0;
  bit address_taken = 1'b0;
  bit address_fire = 1'b0;
  bit data_fire = 1'b0;
  logic [31:0] state;
  logic [31:0] last_state = '0;

  cza_ct_gate_top u_gate (
    .clk_i(clk),
    .rst_ni(rst_n),
    .req_valid_i(1'b0),
    .req_ready_o(req_ready),
    .req_i(req),
    .result_valid_o(result_valid),
    .result_ready_i(1'b1),
    .result_o(result),
    .event_valid_o(event_valid),
    .event_ready_i(1'b1),
    .event_o(event_data),
    .axil_req_i(axil_req),
    .axil_rsp_o(axil_rsp)
  );

  always #5 clk = ~clk;

  task automatic error(input string text, input bit always_shown = 1'b0);
    errors++;
    if (errors <= 20 || always_shown) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // the first unknown sample of each port is shown, the rest are counted
  task automatic known(input int index, input string name, input logic [1023:0] value, input int width);
    int count;
    count = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) count++;
    end
    if (count != 0) begin
      if (unknown_samples[index] == 0) begin
        $display("ERROR cycle %0d: %s has %0d unknown bits of %0d", cycle, name, count, width);
      end
      port_name[index] = name;
      unknown_samples[index]++;
      errors++;
    end
  endtask

  task automatic quiet(input string name, input logic value);
    if (value !== 1'b0) error($sformatf("%s is %b", name, value));
  endtask

  // every control output and the response bits once reset is released, the result and event
  // payloads whenever their valid is high, and every handshake, sampled before the rising edge
  task automatic check_outputs();
    known(0, "req_ready_o", 1024'(req_ready), 1);
    known(1, "result_valid_o", 1024'(result_valid), 1);
    known(2, "event_valid_o", 1024'(event_valid), 1);
    known(3, "axil_rsp_o.aw_ready", 1024'(axil_rsp[`CZA_CT_AXIL_RSP_AW_READY]), 1);
    known(4, "axil_rsp_o.w_ready", 1024'(axil_rsp[`CZA_CT_AXIL_RSP_W_READY]), 1);
    known(5, "axil_rsp_o.b_valid", 1024'(axil_rsp[`CZA_CT_AXIL_RSP_B_VALID]), 1);
    known(6, "axil_rsp_o.ar_ready", 1024'(axil_rsp[`CZA_CT_AXIL_RSP_AR_READY]), 1);
    known(7, "axil_rsp_o.r_valid", 1024'(axil_rsp[`CZA_CT_AXIL_RSP_R_VALID]), 1);
    quiet("result_valid_o", result_valid);
    quiet("event_valid_o", event_valid);
    quiet("axil_rsp_o.b_valid", axil_rsp[`CZA_CT_AXIL_RSP_B_VALID]);
    if (!address_taken) quiet("axil_rsp_o.r_valid before a read address", axil_rsp[`CZA_CT_AXIL_RSP_R_VALID]);
    if (rst_n) begin
      known(8, "axil_rsp_o", 1024'(axil_rsp), `CZA_CT_AXIL_RSP_W);
      if (result_valid === 1'b1) known(9, "result_o", 1024'(result), `CZA_CT_RESULT_W);
      if (event_valid === 1'b1) known(10, "event_o", 1024'(event_data), `CZA_CT_EVENT_W);
    end else begin
      quiet("req_ready_o in reset", req_ready);
      quiet("axil_rsp_o.aw_ready in reset", axil_rsp[`CZA_CT_AXIL_RSP_AW_READY]);
      quiet("axil_rsp_o.w_ready in reset", axil_rsp[`CZA_CT_AXIL_RSP_W_READY]);
      quiet("axil_rsp_o.ar_ready in reset", axil_rsp[`CZA_CT_AXIL_RSP_AR_READY]);
    end
  endtask

  // STATE is read back to back from the release, so the walk flag is seen from outside
  task automatic step_read();
    if (address_fire) begin
      axil_req[`CZA_CT_AXIL_REQ_AR_VALID] = 1'b0;
      address_taken = 1'b1;
    end
    if (data_fire) begin
      if (state[0] === 1'b1) begin
        busy_reads++;
        last_busy_read = address_cycle;
      end else if (state[0] === 1'b0) begin
        walk_end_read = address_cycle;
      end else begin
        error($sformatf("STATE read as %h", state));
      end
      last_state = state;
      read_open = 1'b0;
      address_taken = 1'b0;
    end
    if (!read_open && walk_end_read < 0) begin
      axil_req[`CZA_CT_AXIL_REQ_AR_ADDR] = STATE_ADDRESS;
      axil_req[`CZA_CT_AXIL_REQ_AR_VALID] = 1'b1;
      axil_req[`CZA_CT_AXIL_REQ_R_READY] = 1'b1;
      read_open = 1'b1;
    end
  endtask

  // inputs change only at the falling edge, so what is sampled after it holds at the rising edge
  task automatic sample_read();
    address_fire = axil_req[`CZA_CT_AXIL_REQ_AR_VALID] && axil_rsp[`CZA_CT_AXIL_RSP_AR_READY] === 1'b1;
    data_fire = address_taken && axil_rsp[`CZA_CT_AXIL_RSP_R_VALID] === 1'b1;
    if (address_fire) address_cycle = cycle;
    if (data_fire) state = axil_rsp[`CZA_CT_AXIL_RSP_R_DATA];
  endtask

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 1000;
    for (cycle = -RESET_CYCLES; cycle < 0; cycle++) begin
      @(negedge clk);
      #1;
      check_outputs();
    end
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      if (cycle > 0) @(negedge clk);
      step_read();
      #1;
      check_outputs();
      sample_read();
      if (ready_cycle < 0 && req_ready === 1'b1) ready_cycle = cycle;
      if (axil_ready_cycle < 0 && axil_rsp[`CZA_CT_AXIL_RSP_AR_READY] === 1'b1) axil_ready_cycle = cycle;
    end

    // the walk flag is read after the address handshake, so the port was ready too early when a
    // read accepted at or after its rise still saw the walk running
    if (ready_cycle >= 0 && last_busy_read >= ready_cycle) begin
      error($sformatf("req_ready_o high from cycle %0d, STATE[0] still set in the read accepted at cycle %0d",
                      ready_cycle, last_busy_read), 1'b1);
    end
    if (busy_reads == 0) error("no STATE read showed the walk running", 1'b1);
    if (walk_end_read < 0) error($sformatf("STATE[0] still set %0d cycles after reset", cycles), 1'b1);
    if (ready_cycle < 0) error($sformatf("req_ready_o still low %0d cycles after reset", cycles), 1'b1);
    for (int index = 0; index < PORT_CHECKS; index++) begin
      if (unknown_samples[index] != 0) begin
        $display("ERROR %s unknown in %0d of %0d samples", port_name[index], unknown_samples[index],
                 cycles + RESET_CYCLES);
      end
    end

    $display("ar_ready rose %0d cycles after reset", axil_ready_cycle);
    $display("STATE: %0d reads with the walk running, clear in the read accepted at cycle %0d, %0d rows walked in bank 0",
             busy_reads, walk_end_read, last_state[31:16]);
    $display("req_ready_o rose %0d cycles after reset", ready_cycle);
    if (errors != 0) begin
      $display("TEST FAIL ct_gate_reset: %0d errors in %0d cycles", errors, cycles);
      $fatal(1, "test failed");
    end
    $display("TEST PASS ct_gate_reset: controls known and quiet, payloads known while valid, %0d cycles",
             cycles);
    $finish;
  end

endmodule
