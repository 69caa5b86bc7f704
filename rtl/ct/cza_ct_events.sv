module cza_ct_events
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  parameter type event_t = cza_ct_pkg::cza_ct_event_t,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned BUFFER_DEPTH = CFG.event_buffer_depth,
  localparam int unsigned FIFO_ENTRIES = CFG.event_fifo_entries,
  localparam int unsigned FREE_W = ct_clog2(BUFFER_DEPTH + 1),
  localparam int unsigned DROP_W = ct_clog2(BANKS + 1),
  localparam int unsigned LEVEL_W = ct_clog2(FIFO_ENTRIES + 1)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic [BANKS-1:0]             bank_event_valid_i,
  input  event_t [BANKS-1:0]           bank_event_i,
  output logic [BANKS-1:0][FREE_W-1:0] event_free_o,
  input  logic                         create_enable_i,
  input  logic                         expire_enable_i,
  output logic                         event_valid_o,
  output event_t                       event_o,
  input  logic                         event_ready_i,
  output logic [EVENT_KINDS-1:0]       drop_o,
  output logic [DROP_W-1:0]            create_drops_o,
  output logic [DROP_W-1:0]            expire_drops_o,
  output logic [LEVEL_W-1:0]           fifo_level_o,
  output logic                         delivered_o
);

  localparam int unsigned BANK_INDEX_W = ct_clog2(BANKS);
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);

  logic [BANKS-1:0] wanted;
  logic [BANKS-1:0] push;
  logic [BANKS-1:0] create_drop;
  logic [BANKS-1:0] expire_drop;
  event_t [BANKS-1:0] head;
  logic [BANKS-1:0] empty;
  logic [BANKS-1:0] full;
  logic [BANKS-1:0][BUFFER_COUNT_W-1:0] count;
  logic [BANKS-1:0][FREE_W-1:0] free_q;
  logic [BANKS-1:0] above;
  logic [BANKS-1:0] waiting;
  logic [BANKS-1:0] waiting_above;
  logic [BANKS-1:0] pick;
  logic [BANKS-1:0] grant;
  logic [BANK_INDEX_W-1:0] last_grant_q;
  logic room;
  logic drain;
  logic drain_valid_q;
  event_t drain_q;
  event_t selected;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] fifo_count;
  logic take;
  logic [EVENT_KINDS-1:0] drop_q;
  logic [DROP_W-1:0] create_drops_q;
  logic [DROP_W-1:0] expire_drops_q;
  logic delivered_q;

  // kind filter and bank buffers
  // a buffer that is full at the start of the cycle drops the arrival, even when it is drained in
  // the same cycle, so the drop decision needs no path from the arbiter
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign wanted[b] = bank_event_valid_i[b]
                       && (((bank_event_i[b].kind == EVENT_CREATE) && create_enable_i)
                           || ((bank_event_i[b].kind == EVENT_EXPIRE) && expire_enable_i));
    assign push[b] = wanted[b] && !full[b];
    assign create_drop[b] = wanted[b] && full[b] && (bank_event_i[b].kind == EVENT_CREATE);
    assign expire_drop[b] = wanted[b] && full[b] && (bank_event_i[b].kind == EVENT_EXPIRE);

    cza_fifo #(
      .data_t(event_t),
      .DEPTH(BUFFER_DEPTH)
    ) u_buffer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(push[b]),
      .push_data_i(bank_event_i[b]),
      .pop_i(grant[b]),
      .pop_data_o(head[b]),
      .empty_o(empty[b]),
      .full_o(full[b]),
      .count_o(count[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_q[b] <= FREE_W'(BUFFER_DEPTH);
      end else begin
        free_q[b] <= free_q[b] - FREE_W'(push[b]) + FREE_W'(grant[b]);
      end
    end
  end

  assign event_free_o = free_q;

  // round-robin drain
  // the level counts the drain register, so a grant always finds room in the event FIFO
  assign room = (32'(level_q) < FIFO_ENTRIES);

  // the first waiting bank above the last grant wins, else the first waiting bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      above[b] = (b > int'(last_grant_q));
    end
  end

  assign waiting = ~empty;
  assign waiting_above = waiting & above;
  assign pick = (waiting_above != '0) ? (waiting_above & (~waiting_above + 1'b1))
                                      : (waiting & (~waiting + 1'b1));
  assign grant = room ? pick : '0;

  assign drain = |grant;

  always_comb begin
    selected = '0;
    for (int b = 0; b < BANKS; b++) begin
      selected |= grant[b] ? head[b] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= BANK_INDEX_W'(BANKS - 1);
      drain_valid_q <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (grant[b]) begin
          last_grant_q <= BANK_INDEX_W'(b);
        end
      end
      drain_valid_q <= drain;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain) begin
      drain_q <= selected;
    end
  end

  // event fifo
  cza_ct_event_fifo #(
    .event_t(event_t),
    .ENTRIES(FIFO_ENTRIES)
  ) u_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(drain_valid_q),
    .push_data_i(drain_q),
    .out_valid_o(event_valid_o),
    .out_o(event_o),
    .out_ready_i(event_ready_i),
    .count_o(fifo_count)
  );

  assign take = event_valid_o && event_ready_i;

  // level and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      drop_q <= '0;
      create_drops_q <= '0;
      expire_drops_q <= '0;
      delivered_q <= 1'b0;
    end else begin
      level_q <= level_q + LEVEL_W'(drain) - LEVEL_W'(take);
      // bit per kind code
      drop_q <= {|expire_drop, |create_drop};
      create_drops_q <= DROP_W'($countones(create_drop));
      expire_drops_q <= DROP_W'($countones(expire_drop));
      delivered_q <= take;
    end
  end

  assign fifo_level_o = level_q;
  assign drop_o = drop_q;
  assign create_drops_o = create_drops_q;
  assign expire_drops_o = expire_drops_q;
  assign delivered_o = delivered_q;

`ifndef SYNTHESIS
  level_bound_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(level_q) <= FIFO_ENTRIES);
  level_matches_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(level_q) == 32'(fifo_count) + 32'(drain_valid_q));
  grant_one_hot_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(grant));
  grant_not_empty_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant & empty) == '0);
  drains_when_waiting_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    room && (empty != '1) |-> drain);
  event_held_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_valid_o && !event_ready_i |=> event_valid_o && $stable(event_o));

  for (genvar b = 0; b < BANKS; b++) begin : g_check
    known_kind_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_event_valid_i[b] |-> (bank_event_i[b].kind inside {EVENT_CREATE, EVENT_EXPIRE}));
    free_matches_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_q[b]) + 32'(count[b]) == BUFFER_DEPTH);
  end
`endif

endmodule
