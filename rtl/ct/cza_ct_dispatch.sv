module cza_ct_dispatch
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter int unsigned CT_PRE_DISPATCH_CREDITS = 8,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned QUEUE_COUNT_W = ct_clog2(CFG.queue_depth + 1)
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                hashed_valid_i,
  input  cza_ct_packet_t                      hashed_i,
  output logic [BANKS-1:0]                    packet_valid_o,
  output cza_ct_packet_t [BANKS-1:0]          packet_o,
  input  logic [BANKS-1:0]                    packet_pop_i,
  output logic                                dispatched_o,
  output logic                                seq_push_o,
  output logic [BANK_W-1:0]                   seq_bank_o,
  output logic [BANKS-1:0]                    maint_allow_o,
  input  logic [BANKS-1:0]                    maint_issue_i,
  output logic [BANKS-1:0][QUEUE_COUNT_W-1:0] queue_count_o
);

  localparam int unsigned BUFFER_COUNT_W = $clog2(CT_PRE_DISPATCH_CREDITS + 1);

  cza_ct_packet_t head;
  logic buffer_empty;
  logic buffer_full;
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  logic [BANKS-1:0] head_select;
  logic head_blocked;
  logic push;

  logic [BANKS-1:0] queue_push;
  logic [BANKS-1:0] queue_empty;
  logic [BANKS-1:0] queue_full;

  // input buffer
  cza_ct_packet_queue #(
    .CFG(CFG),
    .DEPTH(CT_PRE_DISPATCH_CREDITS)
  ) u_buffer (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(hashed_valid_i),
    .push_data_i(hashed_i),
    .pop_i(push),
    .pop_data_o(head),
    .empty_o(buffer_empty),
    .full_o(buffer_full),
    .count_o(buffer_count)
  );

  // one push per cycle into the head's bank queue
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      head_select[b] = (32'(head.bank) == b);
    end
  end

  assign head_blocked = |(head_select & queue_full);
  assign push = !buffer_empty && !head_blocked;
  assign queue_push = head_select & {BANKS{push}};

  // bank queues and maintenance slots
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    cza_ct_packet_queue #(
      .CFG(CFG),
      .DEPTH(CFG.queue_depth)
    ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(queue_push[b]),
      .push_data_i(head),
      .pop_i(packet_pop_i[b]),
      .pop_data_o(packet_o[b]),
      .empty_o(queue_empty[b]),
      .full_o(queue_full[b]),
      .count_o(queue_count_o[b])
    );

    cza_ct_maint_slot u_maint_slot (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .queue_empty_i(queue_empty[b]),
      .issue_i(maint_issue_i[b]),
      .allow_o(maint_allow_o[b])
    );
  end

  assign packet_valid_o = ~queue_empty;
  assign dispatched_o = push;
  assign seq_push_o = push;
  assign seq_bank_o = head.bank;

`ifndef SYNTHESIS
  buffer_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hashed_valid_i |-> (!buffer_full || push));
  head_bank_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !buffer_empty |-> (32'(head.bank) < BANKS));
  head_rows_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !buffer_empty |-> (32'(head.row0) < CFG.rows) && (32'(head.row1) < CFG.rows));
  buffer_count_bound_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(buffer_count) <= CT_PRE_DISPATCH_CREDITS);
  for (genvar b = 0; b < BANKS; b++) begin : g_check
    pop_when_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      packet_pop_i[b] |-> packet_valid_o[b]);
    queue_holds_own_bank_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      packet_valid_o[b] |-> (32'(packet_o[b].bank) == b));
    queue_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_push[b] |-> !queue_full[b] || packet_pop_i[b]);
  end
`endif

endmodule
