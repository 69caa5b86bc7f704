module cza_ct_cmd_proc
  import cza_ct_pkg::*;
#(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned ROOM_W = ct_clog2(CFG.rsp_fifo_words + 1)
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             init_busy_i,
  input  logic                             cmd_valid_i,
  input  cza_ct_cmd_t                      cmd_i,
  output logic                             cmd_ready_o,
  output logic                             rsp_valid_o,
  output cza_ct_rsp_t                      rsp_o,
  input  logic [ROOM_W-1:0]                rsp_room_i,
  output logic                             key_valid_o,
  output cza_ct_key_t                      key_o,
  input  logic                             hash_valid_i,
  input  logic [HASH_W-1:0]                hash_i,
  output logic [BANKS-1:0]                 maint_valid_o,
  output cza_ct_maint_req_t [BANKS-1:0]    maint_o,
  input  logic [BANKS-1:0]                 maint_ready_i,
  input  logic [BANKS-1:0]                 maint_rsp_valid_i,
  input  cza_ct_maint_rsp_t [BANKS-1:0]    maint_rsp_i,
  input  logic [BANKS-1:0]                 flush_removed_i,
  output cza_ct_flush_t                    flush_o,
  output logic                             busy_o,
  output logic                             rsp_pushed_o,
  output logic                             rsp_error_o
);

  typedef enum logic [3:0] {
    PROC_IDLE,
    PROC_CHECK,
    PROC_ORDER,
    PROC_CANON,
    PROC_HASH,
    PROC_HASH_WAIT,
    PROC_ISSUE,
    PROC_WAIT,
    PROC_FLUSH,
    PROC_RESPOND
  } proc_state_e;

  proc_state_e state;
  cza_ct_cmd_t command;
  cza_ct_rsp_t response;

  // decoded fields
  cza_ct_req_t request;
  cza_ct_state_e insert_state;
  logic insert_established;
  logic [MARK_W-1:0] command_mark;
  cza_ct_handle_t command_handle;
  logic zone_only;
  logic [ZONE_W-1:0] zone;
  cza_ct_status_e check_status;

  // key operation
  logic swapped_q;
  cza_ct_key_t key_q;
  logic [BANK_W-1:0] bank_q;
  logic [BANKS-1:0] bank_select;
  cza_ct_maint_req_t operation_q;
  cza_ct_maint_op_e operation_code;
  logic operation_answered;
  // the removed count of an answer belongs to the flush
  /* verilator lint_off UNUSEDSIGNAL */
  cza_ct_maint_rsp_t answer;
  /* verilator lint_on UNUSEDSIGNAL */
  cza_ct_rsp_t answer_response;

  // flush
  logic flush_start;
  logic [BANKS-1:0] flush_valid;
  logic [BANKS-1:0][ROW_W-1:0] flush_row;
  logic [BANKS-1:0][3:0] flush_answer_removed;
  logic flush_busy;
  logic flush_done;
  logic [31:0] flush_total;

  // status word of lookup and read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] entry_word(input cza_ct_entry_t entry);
    logic [31:0] value;
    value = '0;
    value[0] = entry.valid;
    value[1] = entry.orientation;
    value[2] = entry.established;
    value[7:4] = entry.state;
    value[31:16] = entry.last_seen;
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  cza_ct_cmd_decode #(
    .CFG(CFG)
  ) u_decode (
    .command_i(command),
    .request_o(request),
    .state_o(insert_state),
    .established_o(insert_established),
    .mark_o(command_mark),
    .handle_o(command_handle),
    .zone_only_o(zone_only),
    .zone_o(zone),
    .status_o(check_status)
  );

  always_comb begin
    unique case (command.opcode)
      OPCODE_INSERT: operation_code = MAINT_INSERT;
      OPCODE_DELETE: operation_code = MAINT_DELETE;
      OPCODE_LOOKUP: operation_code = MAINT_LOOKUP;
      OPCODE_SET_MARK: operation_code = MAINT_SET_MARK;
      OPCODE_FLUSH: operation_code = MAINT_FLUSH_ROW;
      default: operation_code = MAINT_READ;
    endcase
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_select[b] = (32'(bank_q) == b);
    end
  end

  assign operation_answered = |(bank_select & maint_rsp_valid_i);
  assign cmd_ready_o = (state == PROC_IDLE) && !init_busy_i;

  // sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= PROC_IDLE;
    end else begin
      unique case (state)
        PROC_IDLE: begin
          if (cmd_valid_i && cmd_ready_o) begin
            state <= PROC_CHECK;
          end
        end

        PROC_CHECK: begin
          if (check_status != STATUS_OK) begin
            state <= PROC_RESPOND;
          end else if (command.opcode == OPCODE_READ) begin
            state <= PROC_ISSUE;
          end else if (command.opcode == OPCODE_FLUSH) begin
            state <= PROC_FLUSH;
          end else begin
            state <= PROC_ORDER;
          end
        end

        PROC_ORDER: state <= PROC_CANON;
        PROC_CANON: state <= PROC_HASH;
        PROC_HASH: state <= PROC_HASH_WAIT;

        PROC_HASH_WAIT: begin
          if (hash_valid_i) begin
            state <= PROC_ISSUE;
          end
        end

        PROC_ISSUE: begin
          if (|(maint_valid_o & maint_ready_i)) begin
            state <= PROC_WAIT;
          end
        end

        PROC_WAIT: begin
          if (operation_answered) begin
            state <= PROC_RESPOND;
          end
        end

        PROC_FLUSH: begin
          if (flush_done) begin
            state <= PROC_RESPOND;
          end
        end

        PROC_RESPOND: begin
          if (rsp_valid_o) begin
            state <= PROC_IDLE;
          end
        end

        default: state <= PROC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      command <= cmd_i;
    end
  end

  // canonical key for the hash
  always_ff @(posedge clk_i) begin
    if (state == PROC_ORDER) begin
      swapped_q <= ct_swapped(request);
    end
    if (state == PROC_CANON) begin
      key_q <= ct_canonical_key(request, swapped_q);
    end
  end

  assign key_valid_o = (state == PROC_HASH);
  assign key_o = key_q;

  // bank operation
  always_ff @(posedge clk_i) begin
    if (state == PROC_CHECK) begin
      operation_q <= '0;
      operation_q.op <= operation_code;
      operation_q.state <= insert_state;
      operation_q.established <= insert_established;
      operation_q.mark <= command_mark;
      operation_q.way <= command_handle.way;
      operation_q.slot <= command_handle.slot;
      operation_q.row0 <= command_handle.row;
      operation_q.row1 <= command_handle.row;
      bank_q <= command_handle.bank;
    end
    if ((state == PROC_HASH_WAIT) && hash_valid_i) begin
      operation_q.key <= key_q;
      operation_q.orientation <= swapped_q;
      operation_q.row0 <= ct_hash_row0(hash_i, CFG.rows);
      operation_q.row1 <= ct_hash_row1(hash_i, CFG.rows);
      bank_q <= ct_hash_bank(hash_i, CFG.banks);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      maint_o[b] = operation_q;
      if (flush_busy) begin
        maint_o[b] = '0;
        maint_o[b].op = MAINT_FLUSH_ROW;
        maint_o[b].row0 = flush_row[b];
        maint_o[b].row1 = flush_row[b];
        maint_o[b].zone_only = flush_o.zone_only;
        maint_o[b].zone = flush_o.zone;
      end
      flush_answer_removed[b] = maint_rsp_i[b].removed;
    end
  end

  assign maint_valid_o = flush_busy ? flush_valid : (bank_select & {BANKS{state == PROC_ISSUE}});

  // flush of every row pair in every bank
  assign flush_start = (state == PROC_CHECK) && (check_status == STATUS_OK)
                       && (command.opcode == OPCODE_FLUSH);

  cza_ct_cmd_flush #(
    .CFG(CFG)
  ) u_flush (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(flush_start),
    .zone_only_i(zone_only),
    .zone_i(zone),
    .request_valid_o(flush_valid),
    .request_row_o(flush_row),
    .request_ready_i(maint_ready_i),
    .response_valid_i(maint_rsp_valid_i & {BANKS{state == PROC_FLUSH}}),
    .response_removed_i(flush_answer_removed),
    .flush_removed_i(flush_removed_i),
    .flush_o(flush_o),
    .busy_o(flush_busy),
    .done_o(flush_done),
    .total_o(flush_total)
  );

  // response words of a bank answer
  always_comb begin
    answer = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (bank_select[b]) begin
        answer = maint_rsp_i[b];
      end
    end
  end

  always_comb begin
    answer_response = '0;
    answer_response.tag = command.tag;
    unique case (answer.status)
      MAINT_NOT_FOUND: answer_response.status = STATUS_NOT_FOUND;
      MAINT_EXISTS: answer_response.status = STATUS_EXISTS;
      MAINT_FULL: answer_response.status = STATUS_FULL;
      default: answer_response.status = STATUS_OK;
    endcase

    unique case (operation_q.op)
      MAINT_LOOKUP: begin
        if (answer.status == MAINT_OK) begin
          answer_response.words = 4'd3;
          answer_response.result[0] = 32'(answer.handle);
          answer_response.result[1] = entry_word(answer.entry);
          answer_response.result[2] = answer.entry.mark;
        end
      end
      MAINT_READ: begin
        answer_response.status = STATUS_OK;
        answer_response.words = 4'd12;
        if (answer.entry.valid) begin
          answer_response.result[0] = entry_word(answer.entry);
          answer_response.result[1] = answer.entry.mark;
          answer_response.result[11:2] = (KEY_WORDS * 32)'(answer.entry.key);
        end
      end
      default: begin
        if ((answer.status == MAINT_OK) || (answer.status == MAINT_EXISTS)) begin
          answer_response.words = 4'd1;
          answer_response.result[0] = 32'(answer.handle);
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state == PROC_CHECK) begin
      response <= '0;
      response.tag <= command.tag;
      response.status <= check_status;
    end
    if ((state == PROC_WAIT) && operation_answered) begin
      response <= answer_response;
    end
    if (flush_done) begin
      response.words <= 4'd1;
      response.result[0] <= flush_total;
    end
  end

  // a response leaves whole once it fits
  assign rsp_valid_o = (state == PROC_RESPOND) && (32'(rsp_room_i) >= 32'(response.words) + 1);
  assign rsp_o = response;
  assign busy_o = (state != PROC_IDLE);
  assign rsp_pushed_o = rsp_valid_o;
  assign rsp_error_o = rsp_valid_o && (response.status != STATUS_OK);

`ifndef SYNTHESIS
  logic command_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_open <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      command_open <= 1'b1;
    end else if (rsp_valid_o) begin
      command_open <= 1'b0;
    end
  end

  one_response_per_command_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o |-> command_open);
  no_command_while_open_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cmd_valid_i && cmd_ready_o) |-> !command_open);
  response_fits_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o |-> (32'(rsp_room_i) > 32'(rsp_o.words)));
  response_words_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o |-> (32'(rsp_o.words) <= MAX_RESULT_WORDS));
  error_has_no_words_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_valid_o && (rsp_o.status inside {STATUS_BAD_OPCODE, STATUS_BAD_LENGTH,
                                           STATUS_BAD_ARGUMENT, STATUS_ABORTED}))
      |-> (rsp_o.words == '0));
  one_bank_operation_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_busy |-> $onehot0(maint_valid_o));
  bank_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state == PROC_ISSUE) |-> (32'(bank_q) < BANKS));
  issue_held_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((state == PROC_ISSUE) && !(|(maint_valid_o & maint_ready_i))) |=>
      ((state == PROC_ISSUE) && $stable(maint_valid_o) && $stable(operation_q)));
  answers_only_when_owed_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|maint_rsp_valid_i) |-> (state inside {PROC_WAIT, PROC_FLUSH}));
  flush_only_for_flush_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_busy |-> (state == PROC_FLUSH));
  hash_only_while_waiting_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hash_valid_i |-> (state == PROC_HASH_WAIT));
`endif

endmodule
