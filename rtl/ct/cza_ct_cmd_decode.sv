module cza_ct_cmd_decode
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED
) (
  // the tag and the unused payload bits belong to no field
  /* verilator lint_off UNUSEDSIGNAL */
  input  cza_ct_cmd_t       command_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output cza_ct_req_t       request_o,
  output cza_ct_state_e     state_o,
  output logic              established_o,
  output logic [MARK_W-1:0] mark_o,
  output cza_ct_handle_t    handle_o,
  output logic              zone_only_o,
  output logic [ZONE_W-1:0] zone_o,
  output cza_ct_status_e    status_o
);

  localparam logic [3:0] TCP_STATE_FIRST = 4'(STATE_SYN_SENT);
  localparam logic [3:0] TCP_STATE_LAST = 4'(STATE_CLOSE);

  logic [MAX_PAYLOAD-1:0][31:0] word;
  logic [3:0] state_code;
  logic opcode_known;
  logic [LENGTH_W-1:0] expected_length;
  logic argument_bad;
  logic state_bad;

  assign word = command_i.payload;

  // key in request form
  always_comb begin
    request_o = '0;
    request_o.zone = word[0][15:0];
    request_o.family = word[0][16];
    request_o.protocol = word[0][31:24];
    request_o.src_addr = {word[4], word[3], word[2], word[1]};
    request_o.dst_addr = {word[8], word[7], word[6], word[5]};
    request_o.src_port = word[9][15:0];
    request_o.dst_port = word[9][31:16];
  end

  // insert, set mark, read and flush arguments
  assign state_code = word[10][3:0];
  assign state_o = cza_ct_state_e'(state_code);
  assign established_o = word[10][4];
  assign mark_o = (command_i.opcode == OPCODE_SET_MARK) ? word[10] : word[11];
  assign handle_o = word[0][15:0];
  assign zone_only_o = word[0][0];
  assign zone_o = word[0][31:16];

  always_comb begin
    if (request_o.protocol == PROTOCOL_TCP) begin
      state_bad = (state_code < TCP_STATE_FIRST) || (state_code > TCP_STATE_LAST);
    end else begin
      state_bad = (state_code != 4'(STATE_UNREPLIED)) && (state_code != 4'(STATE_REPLIED));
    end
  end

  always_comb begin
    opcode_known = 1'b1;
    expected_length = '0;
    argument_bad = 1'b0;
    unique case (command_i.opcode)
      OPCODE_INSERT: begin
        expected_length = 8'd12;
        argument_bad = state_bad;
      end
      OPCODE_DELETE, OPCODE_LOOKUP: expected_length = 8'd10;
      OPCODE_READ: begin
        expected_length = 8'd1;
        argument_bad = (32'(handle_o.bank) >= CFG.banks) || (32'(handle_o.row) >= CFG.rows);
      end
      OPCODE_SET_MARK: expected_length = 8'd11;
      OPCODE_FLUSH: expected_length = 8'd1;
      default: opcode_known = 1'b0;
    endcase

    if (command_i.framing == STATUS_ABORTED) begin
      status_o = STATUS_ABORTED;
    end else if (!opcode_known) begin
      status_o = STATUS_BAD_OPCODE;
    end else if ((command_i.framing != STATUS_OK) || (command_i.length != expected_length)) begin
      status_o = STATUS_BAD_LENGTH;
    end else if (argument_bad) begin
      status_o = STATUS_BAD_ARGUMENT;
    end else begin
      status_o = STATUS_OK;
    end
  end

endmodule
