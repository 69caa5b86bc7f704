module cza_ct_counters
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned BANK_COUNT_W = ct_clog2(BANKS + 1),
  localparam int unsigned COUNTERS = 12
) (
  input  logic                                 clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                 rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                 accepted_i,
  input  cza_ct_bank_counts_t [BANKS-1:0]      bank_counts_i,
  input  logic [BANK_COUNT_W-1:0]              create_drops_i,
  input  logic [BANK_COUNT_W-1:0]              expire_drops_i,
  input  logic                                 delivered_i,
  input  logic                                 command_i,
  input  logic                                 command_error_i,
  output logic [COUNTERS-1:0][31:0]            counters_o
);

  // counter order, the register order from PACKETS upwards
  localparam int unsigned PACKETS = 0;
  localparam int unsigned HITS = 1;
  localparam int unsigned CREATED = 2;
  localparam int unsigned TABLE_FULL = 3;
  localparam int unsigned INVALID = 4;
  localparam int unsigned MISSES = 5;
  localparam int unsigned EXPIRED = 6;
  localparam int unsigned EVENTS = 7;
  localparam int unsigned CREATE_DROPS = 8;
  localparam int unsigned EXPIRE_DROPS = 9;
  localparam int unsigned COMMANDS = 10;
  localparam int unsigned COMMAND_ERRORS = 11;

  // bank pulses summed per kind
  localparam int unsigned KINDS = 6;
  localparam int unsigned KIND_HIT = 0;
  localparam int unsigned KIND_CREATED = 1;
  localparam int unsigned KIND_FULL = 2;
  localparam int unsigned KIND_INVALID = 3;
  localparam int unsigned KIND_MISS = 4;
  localparam int unsigned KIND_EXPIRED = 5;

  cza_ct_bank_counts_t [BANKS-1:0] bank_counts_q;
  logic [KINDS-1:0][BANKS-1:0] kind_pulses;
  logic [KINDS-1:0][BANK_COUNT_W-1:0] kind_count;
  logic [COUNTERS-1:0][BANK_COUNT_W-1:0] step_q;
  logic [COUNTERS-1:0][31:0] counters_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_counts_q <= '0;
    end else begin
      bank_counts_q <= bank_counts_i;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      kind_pulses[KIND_HIT][b] = bank_counts_q[b].hit;
      kind_pulses[KIND_CREATED][b] = bank_counts_q[b].created;
      kind_pulses[KIND_FULL][b] = bank_counts_q[b].full;
      kind_pulses[KIND_INVALID][b] = bank_counts_q[b].invalid;
      kind_pulses[KIND_MISS][b] = bank_counts_q[b].miss;
      kind_pulses[KIND_EXPIRED][b] = bank_counts_q[b].expired;
    end
  end

  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    cza_ct_sum_tree #(
      .COUNT(BANKS),
      .WIDTH(1),
      .SUM_W(BANK_COUNT_W)
    ) u_sum (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .values_i(kind_pulses[k]),
      .sum_o(kind_count[k])
    );
  end

  // per-cycle steps, registered so that each counter sees one 32-bit add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q[PACKETS] <= BANK_COUNT_W'(accepted_i);
      step_q[HITS] <= kind_count[KIND_HIT];
      step_q[CREATED] <= kind_count[KIND_CREATED];
      step_q[TABLE_FULL] <= kind_count[KIND_FULL];
      step_q[INVALID] <= kind_count[KIND_INVALID];
      step_q[MISSES] <= kind_count[KIND_MISS];
      step_q[EXPIRED] <= kind_count[KIND_EXPIRED];
      step_q[EVENTS] <= BANK_COUNT_W'(delivered_i);
      step_q[CREATE_DROPS] <= create_drops_i;
      step_q[EXPIRE_DROPS] <= expire_drops_i;
      step_q[COMMANDS] <= BANK_COUNT_W'(command_i);
      step_q[COMMAND_ERRORS] <= BANK_COUNT_W'(command_error_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else begin
      for (int unsigned c = 0; c < COUNTERS; c++) begin
        counters_q[c] <= counters_q[c] + 32'(step_q[c]);
      end
    end
  end

  assign counters_o = counters_q;

`ifndef SYNTHESIS
  logic [BANKS-1:0] bank_packet;
  logic [BANKS-1:0] bank_outcome;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_packet[b] = bank_counts_q[b].packet;
      bank_outcome[b] = bank_counts_q[b].hit || bank_counts_q[b].created
                        || bank_counts_q[b].full || bank_counts_q[b].invalid
                        || bank_counts_q[b].miss;
    end
  end

  // a bank result has exactly one status
  one_status_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_packet == bank_outcome);
  steps_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(kind_count[KIND_HIT]) + 32'(kind_count[KIND_CREATED]) + 32'(kind_count[KIND_FULL])
    + 32'(kind_count[KIND_INVALID]) + 32'(kind_count[KIND_MISS]) <= 32'(BANKS));
  drops_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(create_drops_i) <= 32'(BANKS) && 32'(expire_drops_i) <= 32'(BANKS));
`endif

endmodule
