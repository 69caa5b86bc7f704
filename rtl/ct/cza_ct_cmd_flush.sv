module cza_ct_cmd_flush
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         start_i,
  input  logic                         zone_only_i,
  input  logic [ZONE_W-1:0]            zone_i,
  output logic [BANKS-1:0]             request_valid_o,
  output logic [BANKS-1:0][ROW_W-1:0]  request_row_o,
  input  logic [BANKS-1:0]             request_ready_i,
  input  logic [BANKS-1:0]             response_valid_i,
  input  logic [BANKS-1:0][3:0]        response_removed_i,
  input  logic [BANKS-1:0]             flush_removed_i,
  output cza_ct_flush_t                flush_o,
  output logic                         busy_o,
  output logic                         done_o,
  output logic [31:0]                  total_o
);

  localparam int unsigned COUNT_W = ct_clog2(CFG.rows + 1);
  localparam int unsigned BANK_TOTAL_W = 20;
  localparam int unsigned INDEX_W = ct_clog2(BANKS + 1);

  // a relocation may report a removal a few cycles after it sampled the flush as active
  localparam int unsigned DRAIN_CYCLES = 8;
  localparam int unsigned DRAIN_W = ct_clog2(DRAIN_CYCLES + 1);

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_RUN,
    FLUSH_DRAIN,
    FLUSH_SUM
  } flush_state_e;

  flush_state_e state;
  logic zone_only_q;
  logic [ZONE_W-1:0] zone_q;
  logic [BANKS-1:0][COUNT_W-1:0] issued_q;
  logic [BANKS-1:0][COUNT_W-1:0] answered_q;
  logic [BANKS-1:0][BANK_TOTAL_W-1:0] bank_total_q;
  logic [BANKS-1:0] bank_answered;
  logic [DRAIN_W-1:0] drain_q;
  logic [INDEX_W-1:0] index_q;
  logic [BANK_TOTAL_W-1:0] selected_total;
  logic [31:0] total_q;
  logic counting;

  assign counting = (state == FLUSH_RUN) || (state == FLUSH_DRAIN);

  always_comb begin
    selected_total = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_answered[b] = (32'(answered_q[b]) == CFG.rows);
      if (32'(index_q) == b) begin
        selected_total = bank_total_q[b];
      end
    end
  end

  // sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= FLUSH_IDLE;
      drain_q <= '0;
      index_q <= '0;
      total_q <= '0;
    end else begin
      unique case (state)
        FLUSH_IDLE: begin
          if (start_i) begin
            state <= FLUSH_RUN;
          end
        end

        FLUSH_RUN: begin
          drain_q <= '0;
          if (&bank_answered) begin
            state <= FLUSH_DRAIN;
          end
        end

        FLUSH_DRAIN: begin
          drain_q <= drain_q + 1'b1;
          index_q <= '0;
          total_q <= '0;
          if (32'(drain_q) == DRAIN_CYCLES - 1) begin
            state <= FLUSH_SUM;
          end
        end

        FLUSH_SUM: begin
          total_q <= total_q + 32'(selected_total);
          index_q <= index_q + 1'b1;
          if (32'(index_q) == BANKS - 1) begin
            state <= FLUSH_IDLE;
          end
        end

        default: state <= FLUSH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      zone_only_q <= zone_only_i;
      zone_q <= zone_i;
    end
  end

  // row pairs and removals per bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q[b] <= '0;
        answered_q[b] <= '0;
        bank_total_q[b] <= '0;
      end else if (start_i) begin
        issued_q[b] <= '0;
        answered_q[b] <= '0;
        bank_total_q[b] <= '0;
      end else begin
        if (request_valid_o[b] && request_ready_i[b]) begin
          issued_q[b] <= issued_q[b] + 1'b1;
        end
        if ((state == FLUSH_RUN) && response_valid_i[b]) begin
          answered_q[b] <= answered_q[b] + 1'b1;
        end
        if (counting) begin
          bank_total_q[b] <= bank_total_q[b]
                             + BANK_TOTAL_W'((state == FLUSH_RUN) && response_valid_i[b]
                                             ? response_removed_i[b] : 4'd0)
                             + BANK_TOTAL_W'(flush_removed_i[b]);
        end
      end
    end

    assign request_valid_o[b] = (state == FLUSH_RUN) && (32'(issued_q[b]) < CFG.rows);
    assign request_row_o[b] = ROW_W'(issued_q[b]);
  end

  assign flush_o.active = (state == FLUSH_RUN);
  assign flush_o.zone_only = zone_only_q;
  assign flush_o.zone = zone_q;
  assign busy_o = (state != FLUSH_IDLE);
  assign done_o = (state == FLUSH_SUM) && (32'(index_q) == BANKS - 1);
  assign total_o = total_q + 32'(selected_total);

`ifndef SYNTHESIS
  start_when_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (state == FLUSH_IDLE));
  for (genvar b = 0; b < BANKS; b++) begin : g_check
    answer_owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      response_valid_i[b] |-> (state == FLUSH_RUN) && (answered_q[b] < issued_q[b]));
    removed_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      response_valid_i[b] |-> (32'(response_removed_i[b]) <= WAYS * SLOTS));
    removal_while_flushing_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_removed_i[b] |-> counting);
    request_held_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (request_valid_o[b] && !request_ready_i[b]) |=>
        (request_valid_o[b] && $stable(request_row_o[b])));
  end
`endif

endmodule
