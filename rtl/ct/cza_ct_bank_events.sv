module cza_ct_bank_events #(
  parameter int unsigned BANK_INDEX = 0,
  parameter int unsigned QUEUE_DEPTH = 8,
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
  localparam int unsigned PENDING_W = QUEUE_COUNT_W + 1
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // expiries of one scan row pair
  input  logic                             batch_load_i,
  input  cza_ct_bank_pkg::cza_ct_pair_t    batch_rows_i,
  input  logic [cza_ct_bank_pkg::RESIDENTS-1:0] batch_mask_i,
  input  logic [cza_ct_pkg::ROW_W-1:0]     batch_row_i,

  // single events, in operation order
  input  logic                             push_i,
  input  cza_ct_pkg::cza_ct_event_t        push_event_i,

  output logic                             event_valid_o,
  output cza_ct_pkg::cza_ct_event_t        event_o,
  output logic                             expired_o,
  output logic                             batch_busy_o,
  output logic [QUEUE_COUNT_W-1:0]         queue_count_o,
  output logic [PENDING_W-1:0]             pending_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  cza_ct_event_t queue_head;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  cza_ct_pair_t batch_rows;
  logic [RESIDENTS-1:0] batch_mask;
  logic [ROW_W-1:0] batch_row;
  logic [QUEUE_COUNT_W-1:0] batch_ahead;

  logic emit_batch;
  logic emit_queue;
  logic [RESIDENT_W-1:0] batch_index;
  // the key, orientation, state and mark of an entry go into its event
  /* verilator lint_off UNUSEDSIGNAL */
  cza_ct_entry_t batch_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  cza_ct_event_t batch_event;

  cza_fifo #(
    .data_t(cza_ct_event_t),
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(push_i),
    .push_data_i(push_event_i),
    .pop_i(queue_pop),
    .pop_data_o(queue_head),
    .empty_o(queue_empty),
    .full_o(queue_full),
    .count_o(queue_count)
  );

  // queued events older than the batch leave first
  always_comb begin
    batch_index = '0;
    for (int i = RESIDENTS - 1; i >= 0; i--) begin
      if (batch_mask[i]) begin
        batch_index = RESIDENT_W'(i);
      end
    end
  end

  assign emit_queue = !queue_empty && (batch_ahead != '0 || batch_mask == '0);
  assign emit_batch = !emit_queue && batch_mask != '0;
  assign queue_pop = emit_queue;

  assign batch_entry = batch_rows[batch_index[RESIDENT_W-1]][batch_index[SLOT_W-1:0]];

  always_comb begin
    batch_event = '0;
    batch_event.kind = EVENT_EXPIRE;
    batch_event.handle.bank = BANK_W'(BANK_INDEX);
    batch_event.handle.way = batch_index[RESIDENT_W-1];
    batch_event.handle.row = batch_row;
    batch_event.handle.slot = batch_index[SLOT_W-1:0];
    batch_event.key = batch_entry.key;
    batch_event.orientation = batch_entry.orientation;
    batch_event.state = batch_entry.state;
    batch_event.mark = batch_entry.mark;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_mask <= '0;
      batch_ahead <= '0;
    end else begin
      if (batch_load_i) begin
        batch_mask <= batch_mask_i;
        batch_ahead <= queue_count + QUEUE_COUNT_W'(push_i) - QUEUE_COUNT_W'(queue_pop);
      end else begin
        if (emit_batch) begin
          batch_mask[batch_index] <= 1'b0;
        end
        if (emit_queue && batch_ahead != '0) begin
          batch_ahead <= batch_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (batch_load_i) begin
      batch_rows <= batch_rows_i;
      batch_row <= batch_row_i;
    end
  end

  // registered output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
      expired_o <= 1'b0;
    end else begin
      event_valid_o <= emit_queue || emit_batch;
      expired_o <= emit_batch || (emit_queue && queue_head.kind == EVENT_EXPIRE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_queue) begin
      event_o <= queue_head;
    end else if (emit_batch) begin
      event_o <= batch_event;
    end
  end

  assign batch_busy_o = batch_mask != '0;
  assign queue_count_o = queue_count;
  assign pending_o = PENDING_W'(queue_count) + PENDING_W'($countones(batch_mask));

`ifndef SYNTHESIS
  queue_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> !queue_full);
  batch_load_when_empty_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    batch_load_i |-> batch_mask == '0);
  batch_ahead_bounded_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    batch_ahead <= queue_count);
`endif

endmodule
