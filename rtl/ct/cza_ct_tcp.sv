module cza_ct_tcp
  import cza_ct_pkg::*;
(
  input  logic [7:0]    protocol_i,
  input  cza_ct_state_e state_i,
  input  cza_ct_flags_t flags_i,
  input  logic          reply_i,
  input  logic          loose_i,
  output cza_ct_state_e next_state_o,
  output logic          invalid_o,
  output logic          reopen_o,
  output logic          create_o,
  output cza_ct_state_e initial_state_o
);

  localparam int unsigned CLASSES = 6;
  localparam int unsigned TCP_STATES = 9;

  typedef struct packed {
    logic invalid;
    cza_ct_state_e state;
  } move_t;

  // table entries
  localparam move_t IV = '{invalid: 1'b1, state: STATE_NONE};
  localparam move_t SS = '{invalid: 1'b0, state: STATE_SYN_SENT};
  localparam move_t S2 = '{invalid: 1'b0, state: STATE_SYN_SENT2};
  localparam move_t SR = '{invalid: 1'b0, state: STATE_SYN_RECV};
  localparam move_t ES = '{invalid: 1'b0, state: STATE_ESTABLISHED};
  localparam move_t FW = '{invalid: 1'b0, state: STATE_FIN_WAIT};
  localparam move_t CW = '{invalid: 1'b0, state: STATE_CLOSE_WAIT};
  localparam move_t LA = '{invalid: 1'b0, state: STATE_LAST_ACK};
  localparam move_t TW = '{invalid: 1'b0, state: STATE_TIME_WAIT};
  localparam move_t CL = '{invalid: 1'b0, state: STATE_CLOSE};

  // original direction, rows by flag class, columns SS S2 SR ES FW CW LA TW CL
  localparam move_t ORIGINAL[CLASSES][TCP_STATES] = '{
    '{SS, S2, SR, ES, FW, CW, LA, SS, SS},  // syn
    '{IV, SR, SR, IV, IV, IV, IV, IV, IV},  // syn-ack
    '{IV, IV, FW, FW, LA, LA, LA, TW, CL},  // fin
    '{IV, IV, ES, ES, CW, CW, TW, TW, CL},  // ack
    '{CL, CL, CL, CL, CL, CL, CL, CL, CL},  // rst
    '{IV, IV, IV, IV, IV, IV, IV, IV, IV}  // none
  };

  // reply direction
  localparam move_t REPLY[CLASSES][TCP_STATES] = '{
    '{S2, S2, IV, IV, IV, IV, IV, IV, IV},  // syn
    '{SR, SR, SR, ES, FW, CW, LA, TW, CL},  // syn-ack
    '{IV, IV, FW, FW, LA, LA, LA, TW, CL},  // fin
    '{SS, S2, SR, ES, CW, CW, TW, TW, CL},  // ack
    '{CL, CL, CL, CL, CL, CL, CL, CL, CL},  // rst
    '{IV, IV, IV, IV, IV, IV, IV, IV, IV}  // none
  };

  cza_ct_flag_class_e flag_class;
  logic tcp;
  logic tcp_state;
  logic [3:0] column;
  move_t move;

  assign flag_class = ct_flag_class(flags_i);
  assign tcp = (protocol_i == PROTOCOL_TCP);
  assign tcp_state = (state_i >= STATE_SYN_SENT) && (state_i <= STATE_CLOSE);
  assign column = tcp_state ? (state_i - 4'd1) : 4'd0;

  // tcp move
  always_comb begin
    move = reply_i ? REPLY[flag_class][column] : ORIGINAL[flag_class][column];

    // a tcp entry outside the tcp states cannot be written, so any packet on one is refused
    if (!tcp_state) begin
      move = IV;
    end
  end

  // hit
  always_comb begin
    if (tcp) begin
      invalid_o = move.invalid;
      next_state_o = move.invalid ? state_i : move.state;
    end else begin
      invalid_o = 1'b0;
      next_state_o = (reply_i && (state_i == STATE_UNREPLIED)) ? STATE_REPLIED : state_i;
    end
  end

  assign reopen_o = tcp && !reply_i && (flag_class == CLASS_SYN)
                    && ((state_i == STATE_TIME_WAIT) || (state_i == STATE_CLOSE));

  // miss
  always_comb begin
    create_o = 1'b1;
    initial_state_o = STATE_UNREPLIED;
    if (tcp) begin
      unique case (flag_class)
        CLASS_SYN: begin
          initial_state_o = STATE_SYN_SENT;
        end
        CLASS_SYN_ACK,
        CLASS_FIN,
        CLASS_ACK: begin
          create_o = loose_i;
          initial_state_o = loose_i ? STATE_ESTABLISHED : STATE_NONE;
        end
        default: begin
          create_o = 1'b0;
          initial_state_o = STATE_NONE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // combinational unit, so its checks are immediate
  always_comb begin
    if (reopen_o) begin
      reopen_is_syn_sent_a: assert (!invalid_o && (next_state_o == STATE_SYN_SENT));
    end
    if (!tcp) begin
      other_never_invalid_a: assert (!invalid_o && create_o);
    end
    if (create_o) begin
      initial_state_set_a: assert (initial_state_o != STATE_NONE);
    end
  end
`endif

endmodule
