module cza_cmd_decode
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type cmd_t = cza_cmd_t,
  localparam int unsigned TUPLES = CFG.tuples,
  localparam int unsigned CAM = CFG.cam_entries
) (
  // the tag belongs to the response path
  /* verilator lint_off UNUSEDSIGNAL */
  input  cmd_t                  command_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                  touched_full_i,
  input  logic                  tuple_busy_i,
  output logic [OPCODE_W-1:0]   opcode_o,
  output logic [TUPLE_W-1:0]    tuple_o,
  output cza_action_e           action_o,
  output logic [PRIO_W-1:0]     prio_o,
  output logic [RULE_W-1:0]     rule_id_o,
  output cza_key_t              key_o,
  output cza_key_t              mask_o,
  output logic [CAM_W-1:0]      cam_index_o,
  output cza_tuple_cfg_t        tuple_cfg_o,
  output logic [SET_W-1:0]      set_id_o,
  output cza_action_e           default_action_o,
  output cza_status_e           status_o
);

  // the upper bits of the tenth key word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [KEY_WORDS*32-1:0] key_words;
  logic [KEY_WORDS*32-1:0] mask_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic opcode_known;
  logic [LENGTH_W-1:0] expected_length;
  logic argument_bad;
  logic needs_record;

  // payload fields
  assign opcode_o = command_i.opcode;
  assign tuple_o = command_i.payload[0][TUPLE_W-1:0];
  assign action_o = cza_action_e'(command_i.payload[0][9:8]);
  assign prio_o = command_i.payload[0][31:16];
  assign rule_id_o = command_i.payload[1][RULE_W-1:0];
  assign key_words = command_i.payload[11:2];
  assign mask_words = command_i.payload[21:12];
  assign key_o = key_words[KEY_W-1:0];
  assign mask_o = mask_words[KEY_W-1:0];
  assign cam_index_o = command_i.payload[0][CAM_W-1:0];
  assign tuple_cfg_o.src_len = command_i.payload[1][7:0];
  assign tuple_cfg_o.dst_len = command_i.payload[1][15:8];
  assign tuple_cfg_o.src_port_len = command_i.payload[1][20:16];
  assign tuple_cfg_o.dst_port_len = command_i.payload[1][28:24];
  assign tuple_cfg_o.protocol_match = command_i.payload[0][8];
  assign set_id_o = command_i.payload[0][SET_W-1:0];
  assign default_action_o = cza_action_e'(command_i.payload[0][17:16]);

  // opcode, length, arguments, then state
  always_comb begin
    opcode_known = 1'b1;
    expected_length = '0;
    argument_bad = 1'b0;
    needs_record = 1'b1;
    unique case (opcode_o)
      OPCODE_ADD: begin
        expected_length = 8'd12;
        argument_bad = (32'(tuple_o) >= TUPLES) || (action_o == ACTION_RESERVED);
      end
      OPCODE_ADD_TERNARY: begin
        expected_length = 8'd22;
        argument_bad = (action_o == ACTION_RESERVED);
      end
      OPCODE_DELETE: begin
        expected_length = 8'd12;
        argument_bad = (32'(tuple_o) >= TUPLES);
      end
      OPCODE_DELETE_TERNARY: begin
        expected_length = 8'd2;
        argument_bad = (32'(cam_index_o) >= CAM);
      end
      OPCODE_SET_TUPLE: begin
        expected_length = 8'd2;
        needs_record = 1'b0;
        argument_bad = (32'(tuple_o) >= TUPLES) || (tuple_cfg_o.src_len > 8'd128)
                       || (tuple_cfg_o.dst_len > 8'd128) || (tuple_cfg_o.src_port_len > 5'd16)
                       || (tuple_cfg_o.dst_port_len > 5'd16);
      end
      OPCODE_SET_DEFAULT: begin
        expected_length = 8'd1;
        argument_bad = (default_action_o == ACTION_RESERVED);
      end
      OPCODE_COMMIT, OPCODE_STATUS: begin
        expected_length = 8'd0;
        needs_record = 1'b0;
      end
      default: begin
        opcode_known = 1'b0;
        needs_record = 1'b0;
      end
    endcase

    // a framing error other than an abort is a wrong length
    if (command_i.framing == STATUS_ABORTED) begin
      status_o = STATUS_ABORTED;
    end else if (!opcode_known) begin
      status_o = STATUS_BAD_OPCODE;
    end else if ((command_i.framing != STATUS_OK) || (command_i.length != expected_length)) begin
      status_o = STATUS_BAD_LENGTH;
    end else if (argument_bad) begin
      status_o = STATUS_BAD_ARGUMENT;
    end else if (needs_record && touched_full_i) begin
      status_o = STATUS_TRANSACTION_FULL;
    end else if ((opcode_o == OPCODE_SET_TUPLE) && tuple_busy_i) begin
      status_o = STATUS_TUPLE_BUSY;
    end else begin
      status_o = STATUS_OK;
    end
  end

endmodule
