module cza_ct_event_fifo #(
  parameter type event_t = cza_ct_pkg::cza_ct_event_t,
  parameter int unsigned ENTRIES = 64,
  localparam int unsigned ADDRESS_W = (ENTRIES <= 1) ? 1 : $clog2(ENTRIES),
  localparam int unsigned COUNT_W = cza_ct_pkg::ct_clog2(ENTRIES + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               push_i,
  input  event_t             push_data_i,
  output logic               out_valid_o,
  output event_t             out_o,
  input  logic               out_ready_i,
  output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned WIDTH = $bits(event_t);
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic [ADDRESS_W-1:0] write_address_q;
  logic [ADDRESS_W-1:0] read_address_q;
  logic [COUNT_W-1:0] stored_q;
  logic reading_q;
  logic read;
  logic [WIDTH-1:0] read_data;
  logic stage_empty;
  logic stage_full;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic take;

  function automatic logic [ADDRESS_W-1:0] advance(input logic [ADDRESS_W-1:0] address);
    return (32'(address) == ENTRIES - 1) ? '0 : address + 1'b1;
  endfunction

  // storage
  cza_ram_1r1w #(
    .DEPTH(ENTRIES),
    .WIDTH(WIDTH),
    .PAD_TO_MACRO(1'b1)
  ) u_ram (
    .clk_i(clk_i),
    .read_i(read),
    .read_address_i(read_address_q),
    .read_data_o(read_data),
    .write_i(push_i),
    .write_address_i(write_address_q),
    .write_data_i(WIDTH'(push_data_i)),
    .write_mask_i({WIDTH{1'b1}})
  );

  // a read is issued only when the output stage has room for it and for the read in flight, so
  // the port's ready never reaches the RAM's read enable
  assign read = (stored_q != '0) && ((32'(stage_count) + 32'(reading_q)) < STAGE_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_address_q <= '0;
      read_address_q <= '0;
      stored_q <= '0;
      reading_q <= 1'b0;
    end else begin
      if (push_i) begin
        write_address_q <= advance(write_address_q);
      end
      if (read) begin
        read_address_q <= advance(read_address_q);
      end
      stored_q <= stored_q + COUNT_W'(push_i) - COUNT_W'(read);
      reading_q <= read;
    end
  end

  // output stage
  cza_fifo #(
    .data_t(event_t),
    .DEPTH(STAGE_DEPTH)
  ) u_stage (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(reading_q),
    .push_data_i(event_t'(read_data)),
    .pop_i(take),
    .pop_data_o(out_o),
    .empty_o(stage_empty),
    .full_o(stage_full),
    .count_o(stage_count)
  );

  assign out_valid_o = !stage_empty;
  assign take = out_valid_o && out_ready_i;
  assign count_o = stored_q + COUNT_W'(reading_q) + COUNT_W'(stage_count);

`ifndef SYNTHESIS
  ram_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> (32'(stored_q) < ENTRIES));
  ram_bound_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(stored_q) <= ENTRIES);
  count_bound_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(stored_q) + 32'(reading_q) + 32'(stage_count) <= ENTRIES);
  stage_room_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    reading_q |-> !stage_full);
  out_held_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o));
`endif

endmodule
