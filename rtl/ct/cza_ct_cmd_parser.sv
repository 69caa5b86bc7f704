module cza_ct_cmd_parser
  import cza_ct_pkg::*;
(
  input  logic        clk_i,
  // the reset also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic        word_valid_i,
  input  logic        word_header_i,
  input  logic [31:0] word_i,
  output logic        word_pop_o,
  output logic        cmd_valid_o,
  output cza_ct_cmd_t cmd_o,
  input  logic        cmd_ready_i,
  output logic        open_o,
  output logic        stray_o
);

  typedef enum logic [1:0] {
    PARSE_IDLE,
    PARSE_PAYLOAD,
    PARSE_OFFER
  } parse_state_e;

  parse_state_e state_q;
  cza_ct_cmd_t cmd_q;
  logic [LENGTH_W-1:0] received_q;
  logic [LENGTH_W-1:0] header_length;
  logic [OPCODE_W-1:0] header_opcode;
  logic offer_taken;
  logic free;
  logic take;
  logic start;
  logic abort;
  logic payload;
  logic stray;
  logic last_word;
  logic length_bad;

  // payload length of each opcode
  function automatic logic length_mismatch(input logic [OPCODE_W-1:0] opcode,
                                           input logic [LENGTH_W-1:0] length);
    logic [LENGTH_W-1:0] expected;
    logic known;
    known = 1'b1;
    expected = '0;
    case (opcode)
      OPCODE_INSERT: expected = LENGTH_W'(KEY_WORDS + 2);
      OPCODE_DELETE: expected = LENGTH_W'(KEY_WORDS);
      OPCODE_LOOKUP: expected = LENGTH_W'(KEY_WORDS);
      OPCODE_READ: expected = 8'd1;
      OPCODE_SET_MARK: expected = LENGTH_W'(KEY_WORDS + 1);
      OPCODE_FLUSH: expected = 8'd1;
      default: known = 1'b0;
    endcase
    if (known) begin
      return length != expected;
    end
    return 32'(length) > MAX_PAYLOAD;
  endfunction

  assign header_length = word_i[15:8];
  assign header_opcode = word_i[7:0];
  assign length_bad = length_mismatch(header_opcode, header_length);

  // the parser takes a word whenever it holds no offer, or its offer leaves in this cycle
  assign offer_taken = (state_q == PARSE_OFFER) && cmd_ready_i;
  assign free = (state_q != PARSE_OFFER) || cmd_ready_i;
  assign take = word_valid_i && free;

  // a header that finds payload missing closes the open command as aborted and stays at the
  // fifo head, so it is parsed again once the aborted command has left
  assign abort = take && word_header_i && (state_q == PARSE_PAYLOAD);
  assign start = take && word_header_i && (state_q != PARSE_PAYLOAD);
  assign payload = take && !word_header_i && (state_q == PARSE_PAYLOAD);
  assign stray = take && !word_header_i && (state_q != PARSE_PAYLOAD);
  assign last_word = (received_q + 1'b1 == cmd_q.length);

  assign word_pop_o = take && !abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PARSE_IDLE;
      received_q <= '0;
    end else begin
      if (abort) begin
        state_q <= PARSE_OFFER;
      end else if (start) begin
        state_q <= (header_length == '0) ? PARSE_OFFER : PARSE_PAYLOAD;
        received_q <= '0;
      end else if (payload) begin
        received_q <= received_q + 1'b1;
        if (last_word) begin
          state_q <= PARSE_OFFER;
        end
      end else if (offer_taken) begin
        state_q <= PARSE_IDLE;
      end
    end
  end

  // words past the last payload slot are framed but not kept
  always_ff @(posedge clk_i) begin
    if (abort) begin
      cmd_q.framing <= STATUS_ABORTED;
    end else if (start) begin
      cmd_q.opcode <= header_opcode;
      cmd_q.length <= header_length;
      cmd_q.tag <= word_i[31:16];
      cmd_q.framing <= length_bad ? STATUS_BAD_LENGTH : STATUS_OK;
      cmd_q.payload <= '0;
    end else if (payload) begin
      for (int unsigned i = 0; i < MAX_PAYLOAD; i++) begin
        if (received_q == LENGTH_W'(i)) begin
          cmd_q.payload[i] <= word_i;
        end
      end
    end
  end

  assign cmd_valid_o = (state_q == PARSE_OFFER);
  assign cmd_o = cmd_q;
  assign open_o = (state_q != PARSE_IDLE);
  assign stray_o = stray;

`ifndef SYNTHESIS
  offer_stable_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o));
  received_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == PARSE_PAYLOAD |-> received_q < cmd_q.length);
  pop_valid_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_pop_o |-> word_valid_i);
  framing_known_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o |-> cmd_q.framing inside {STATUS_OK, STATUS_BAD_LENGTH, STATUS_ABORTED});
`endif

endmodule
