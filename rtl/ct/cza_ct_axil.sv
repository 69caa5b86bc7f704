module cza_ct_axil
  import cza_ct_pkg::*;
#(
  parameter type axil_req_t = cza_ct_axil_req_t,
  parameter type axil_rsp_t = cza_ct_axil_rsp_t
) (
  input  logic                   clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // protection and strobes are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  axil_req_t              axil_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output axil_rsp_t              axil_rsp_o,
  output logic                   write_o,
  output logic [AXIL_ADDR_W-1:0] write_address_o,
  output logic [31:0]            write_data_o,
  input  logic                   write_error_i,
  output logic                   read_o,
  output logic [AXIL_ADDR_W-1:0] read_address_o,
  input  logic [31:0]            read_data_i,
  input  logic                   read_error_i
);

  // write side
  logic address_ready_q;
  logic data_ready_q;
  logic have_address_q;
  logic have_data_q;
  logic response_valid_q;
  cza_ct_axil_resp_e response_q;
  logic [AXIL_ADDR_W-1:0] write_address_q;
  logic [31:0] write_data_q;
  logic address_accept;
  logic data_accept;
  logic response_taken;
  logic write;
  logic have_address;
  logic have_data;
  logic response_valid;

  // read side
  logic read_address_ready_q;
  logic decode_q;
  logic sample_q;
  logic read_valid_q;
  logic [31:0] read_data_q;
  cza_ct_axil_resp_e read_response_q;
  logic [AXIL_ADDR_W-1:0] read_address_q;
  logic read_accept;
  logic read_taken;
  logic read_valid;

  // address and data capture
  assign address_accept = axil_req_i.aw_valid && address_ready_q;
  assign data_accept = axil_req_i.w_valid && data_ready_q;
  assign response_taken = response_valid_q && axil_req_i.b_ready;

  always_ff @(posedge clk_i) begin
    if (address_accept) begin
      write_address_q <= axil_req_i.aw_addr;
    end
    if (data_accept) begin
      write_data_q <= axil_req_i.w_data;
    end
  end

  // the write acts in the cycle after its later half arrives and answers in the next one
  assign write = have_address_q && have_data_q;
  assign have_address = !write && (have_address_q || address_accept);
  assign have_data = !write && (have_data_q || data_accept);
  assign response_valid = write || (response_valid_q && !response_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_ready_q <= 1'b0;
      data_ready_q <= 1'b0;
      have_address_q <= 1'b0;
      have_data_q <= 1'b0;
      response_valid_q <= 1'b0;
      response_q <= AXIL_OKAY;
    end else begin
      have_address_q <= have_address;
      have_data_q <= have_data;
      response_valid_q <= response_valid;
      address_ready_q <= !have_address && !response_valid;
      data_ready_q <= !have_data && !response_valid;
      if (write) begin
        response_q <= write_error_i ? AXIL_SLVERR : AXIL_OKAY;
      end
    end
  end

  assign write_o = write;
  assign write_address_o = write_address_q;
  assign write_data_o = write_data_q;

  // read address, decode cycle, data cycle
  assign read_accept = axil_req_i.ar_valid && read_address_ready_q;
  assign read_taken = read_valid_q && axil_req_i.r_ready;
  assign read_valid = sample_q || (read_valid_q && !read_taken);

  always_ff @(posedge clk_i) begin
    if (read_accept) begin
      read_address_q <= axil_req_i.ar_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_address_ready_q <= 1'b0;
      decode_q <= 1'b0;
      sample_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_data_q <= '0;
      read_response_q <= AXIL_OKAY;
    end else begin
      decode_q <= read_accept;
      sample_q <= decode_q;
      read_valid_q <= read_valid;
      read_address_ready_q <= !read_accept && !decode_q && !sample_q && !read_valid;
      if (sample_q) begin
        read_data_q <= read_error_i ? '0 : read_data_i;
        read_response_q <= read_error_i ? AXIL_SLVERR : AXIL_OKAY;
      end
    end
  end

  assign read_o = decode_q;
  assign read_address_o = read_address_q;

  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.aw_ready = address_ready_q;
    axil_rsp_o.w_ready = data_ready_q;
    axil_rsp_o.b_valid = response_valid_q;
    axil_rsp_o.b_resp = response_q;
    axil_rsp_o.ar_ready = read_address_ready_q;
    axil_rsp_o.r_valid = read_valid_q;
    axil_rsp_o.r_data = read_data_q;
    axil_rsp_o.r_resp = read_response_q;
  end

`ifndef SYNTHESIS
  // handshakes
  b_stable_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    response_valid_q && !axil_req_i.b_ready |=> response_valid_q && $stable(response_q));
  r_stable_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_valid_q && !axil_req_i.r_ready
    |=> read_valid_q && $stable(read_data_q) && $stable(read_response_q));
  one_address_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    address_accept |-> !have_address_q);
  one_data_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_accept |-> !have_data_q);
  b_follows_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |=> response_valid_q);
  r_follows_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_accept |-> ##3 read_valid_q);
  one_read_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_accept |-> !decode_q && !sample_q && !read_valid_q);
  no_write_during_b_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    response_valid_q |-> !write);
`endif

endmodule
