module cza_init_walk
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type bloom_write_t = cza_bloom_write_t,
  parameter type default_write_t = cza_default_write_t,
  localparam int unsigned BLOOM_WORDS = CFG.bloom_words,
  localparam int unsigned DEFAULT_WORDS = (CFG.default_sets * 2 + 63) / 64,
  localparam int unsigned STEPS = (BLOOM_WORDS > 2 * DEFAULT_WORDS) ? BLOOM_WORDS
                                  : 2 * DEFAULT_WORDS,
  localparam int unsigned STEP_W = $clog2(STEPS + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  output logic                busy_o,
  output logic [15:0]         progress_o,
  output logic                bloom_write_valid_o,
  output bloom_write_t        bloom_write_o,
  output logic                counter_clear_valid_o,
  output logic [WORD_W-1:0]   counter_clear_word_o,
  output logic                default_write_valid_o,
  output default_write_t      default_write_o
);

  localparam logic [63:0] ALL_DENY = {32{ACTION_DENY}};

  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] default_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= 1'b1;
      step <= '0;
    end else if (busy_o) begin
      step <= step + 1'b1;
      if (32'(step) == STEPS - 1) begin
        busy_o <= 1'b0;
      end
    end
  end

  // one bloom word per step and one default word of one generation per step, because the
  // default table takes one write per cycle
  assign default_word = step >> 1;

  always_comb begin
    bloom_write_valid_o = busy_o && (32'(step) < BLOOM_WORDS);
    bloom_write_o = '0;
    bloom_write_o.word = WORD_W'(step);
    bloom_write_o.data = '0;
    bloom_write_o.mask = '1;

    counter_clear_valid_o = bloom_write_valid_o;
    counter_clear_word_o = WORD_W'(step);

    default_write_valid_o = busy_o && (32'(default_word) < DEFAULT_WORDS);
    default_write_o = '0;
    default_write_o.generation = step[0];
    default_write_o.word = WORD_W'(default_word);
    default_write_o.data = ALL_DENY;
    default_write_o.mask = '1;
  end

  assign progress_o = 16'(step);

`ifndef SYNTHESIS
  step_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_o |-> (32'(step) < STEPS));
  done_stays_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !busy_o |=> !busy_o);
`endif

endmodule
