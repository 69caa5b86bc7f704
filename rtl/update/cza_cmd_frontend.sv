module cza_cmd_frontend
  import cza_pkg::*;
  import cza_update_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type axil_req_t = cza_axil_req_t,
  parameter type axil_rsp_t = cza_axil_rsp_t,
  parameter type cmd_t = cza_cmd_t,
  parameter type rsp_t = cza_rsp_t,
  localparam int unsigned CMD_WORDS = CFG.cmd_fifo_words,
  localparam int unsigned RSP_ENTRIES = CFG.rsp_fifo_entries,
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_WORDS + 1),
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_ENTRIES + 1),
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned GROUP = 4,
  localparam int unsigned GROUPS = (BANKS + GROUP - 1) / GROUP,
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1),
  localparam int unsigned BANK_COUNT_W = $clog2(BANKS + 1)
) (
  input  logic               clk_i,
  // the reset also disables the assertions, and the bus protection and strobes are ignored
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  input  axil_req_t          axil_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output axil_rsp_t          axil_rsp_o,
  output logic               cmd_valid_o,
  output cmd_t               cmd_o,
  input  logic               cmd_ready_i,
  input  logic               rsp_valid_i,
  input  rsp_t               rsp_i,
  output logic               rsp_ready_o,
  input  cza_engine_status_t status_i,
  input  cza_count_events_t  count_events_i
);

  typedef struct packed {
    logic header;
    logic [31:0] word;
  } cmd_word_t;

  typedef enum logic [4:0] {
    READ_REFUSED,
    READ_ID,
    READ_VERSION,
    READ_CONFIG0,
    READ_CONFIG1,
    READ_STATE,
    READ_STICKY,
    READ_CMD_FREE,
    READ_RSP_HEAD,
    READ_RSP_RESULT,
    READ_RSP_LEVEL,
    READ_TABLE_USED,
    READ_CAM_USED,
    READ_TOUCHED_USED,
    READ_KEYS,
    READ_RESULTS,
    READ_HITS,
    READ_CAM_HITS,
    READ_PROBES,
    READ_FALSE_PROBES,
    READ_EXTRA_READS,
    READ_COMMANDS,
    READ_ERRORS
  } read_select_e;

  typedef enum logic [1:0] {
    PARSE_IDLE,
    PARSE_OPEN,
    PARSE_OFFER
  } parse_state_e;

  localparam logic [31:0] CONFIG0_VALUE = {
    8'(CFG.relocation_depth), 8'(CFG.cam_entries), 8'(CFG.banks), 8'(CFG.tuples)
  };
  localparam logic [31:0] CONFIG1_VALUE = {8'(CFG.queue_depth), 8'(CFG.bloom_words), 16'(CFG.rows)};

  // write channel
  logic aw_ready_q;
  logic w_ready_q;
  logic aw_held_q;
  logic w_held_q;
  logic b_valid_q;
  cza_axil_resp_e b_resp_q;
  logic [AXIL_ADDR_W-1:0] write_address_q;
  logic [31:0] write_data_q;
  logic aw_take;
  logic w_take;
  logic write_fire;
  logic b_done;
  logic aw_held_d;
  logic w_held_d;
  logic b_valid_d;

  // read channel
  logic ar_ready_q;
  logic ar_held_q;
  logic read_pending_q;
  logic r_valid_q;
  cza_axil_resp_e r_resp_q;
  logic [31:0] r_data_q;
  logic [AXIL_ADDR_W-1:0] read_address_q;
  read_select_e read_select;
  read_select_e read_select_q;
  logic [31:0] read_data;
  logic ar_take;
  logic r_done;
  logic ar_held_d;
  logic read_pending_d;
  logic r_valid_d;

  // register block
  logic header_write;
  logic data_write;
  logic sticky_write;
  logic write_refused;
  logic drop_q;
  logic overflow_q;
  logic framing_q;

  // command fifo
  cmd_word_t cmd_head;
  cmd_word_t cmd_push_data;
  logic cmd_push;
  logic cmd_drop;
  logic cmd_pop;
  logic cmd_empty;
  logic cmd_full;
  logic [CMD_COUNT_W-1:0] cmd_count;

  // response fifo
  rsp_t rsp_head;
  logic rsp_push;
  logic rsp_pop;
  logic rsp_empty;
  logic rsp_full;
  logic [RSP_COUNT_W-1:0] rsp_count;

  // parser
  parse_state_e parse_state_q;
  cmd_t cmd_q;
  logic [LENGTH_W-1:0] received_q;
  logic [LENGTH_W-1:0] head_length;
  logic parse_advance;
  logic parse_word;
  logic parse_abort;
  logic stray_word;

  // status counters
  cza_count_events_t events_q;
  logic command_event_q;
  logic error_event_q;
  logic [GROUPS*GROUP-1:0] probe_matched;
  logic [GROUPS*GROUP-1:0] probe_missed;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_matched;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_missed;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_matched_q;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_missed_q;
  logic [BANK_COUNT_W-1:0] matched;
  logic [BANK_COUNT_W-1:0] missed;
  logic [BANK_COUNT_W-1:0] matched_q;
  logic [BANK_COUNT_W-1:0] missed_q;
  logic [31:0] key_count_q;
  logic [31:0] result_count_q;
  logic [31:0] hit_count_q;
  logic [31:0] cam_hit_count_q;
  logic [31:0] match_count_q;
  logic [31:0] nomatch_count_q;
  logic [31:0] probe_count_q;
  logic [31:0] false_probe_count_q;
  logic [31:0] command_count_q;
  logic [31:0] error_count_q;

  // write address and data capture
  assign aw_take = axil_req_i.aw_valid && aw_ready_q;
  assign w_take = axil_req_i.w_valid && w_ready_q;
  assign write_fire = aw_held_q && w_held_q;
  assign b_done = b_valid_q && axil_req_i.b_ready;

  assign aw_held_d = !write_fire && (aw_held_q || aw_take);
  assign w_held_d = !write_fire && (w_held_q || w_take);
  assign b_valid_d = write_fire || (b_valid_q && !b_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q <= AXIL_OKAY;
    end else begin
      aw_ready_q <= !aw_held_d && !b_valid_d;
      w_ready_q <= !w_held_d && !b_valid_d;
      aw_held_q <= aw_held_d;
      w_held_q <= w_held_d;
      b_valid_q <= b_valid_d;
      if (write_fire) begin
        b_resp_q <= write_refused ? AXIL_SLVERR : AXIL_OKAY;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      write_address_q <= axil_req_i.aw_addr;
    end
    if (w_take) begin
      write_data_q <= axil_req_i.w_data;
    end
  end

  // write decode
  assign header_write = write_fire && (write_address_q == REG_CMD_HEADER);
  assign data_write = write_fire && (write_address_q == REG_CMD_DATA);
  assign sticky_write = write_fire && (write_address_q == REG_STICKY);

  assign cmd_push = !cmd_full && (header_write || (data_write && !drop_q));
  assign cmd_drop = (header_write || data_write) && !cmd_push;
  assign write_refused = !sticky_write && !cmd_push;

  assign cmd_push_data.header = header_write;
  assign cmd_push_data.word = write_data_q;

  // a dropped word leaves the open command short, so later payload is refused until a
  // header restarts the framing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
      overflow_q <= 1'b0;
      framing_q <= 1'b0;
    end else begin
      if (cmd_drop) begin
        drop_q <= 1'b1;
      end else if (header_write) begin
        drop_q <= 1'b0;
      end
      if (cmd_drop) begin
        overflow_q <= 1'b1;
      end else if (sticky_write && write_data_q[0]) begin
        overflow_q <= 1'b0;
      end
      if (stray_word) begin
        framing_q <= 1'b1;
      end else if (sticky_write && write_data_q[1]) begin
        framing_q <= 1'b0;
      end
    end
  end

  // read address capture, decode and data
  assign ar_take = axil_req_i.ar_valid && ar_ready_q;
  assign r_done = r_valid_q && axil_req_i.r_ready;

  assign ar_held_d = ar_take;
  assign read_pending_d = ar_held_q;
  assign r_valid_d = read_pending_q || (r_valid_q && !r_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
      ar_held_q <= 1'b0;
      read_pending_q <= 1'b0;
      read_select_q <= READ_REFUSED;
      r_valid_q <= 1'b0;
      r_resp_q <= AXIL_OKAY;
      r_data_q <= '0;
    end else begin
      ar_ready_q <= !ar_held_d && !read_pending_d && !r_valid_d;
      ar_held_q <= ar_held_d;
      read_pending_q <= read_pending_d;
      r_valid_q <= r_valid_d;
      if (ar_held_q) begin
        read_select_q <= read_select;
      end
      if (read_pending_q) begin
        r_data_q <= read_data;
        r_resp_q <= (read_select_q == READ_REFUSED) ? AXIL_SLVERR : AXIL_OKAY;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      read_address_q <= axil_req_i.ar_addr;
    end
  end

  always_comb begin
    case (read_address_q)
      REG_ID: read_select = READ_ID;
      REG_VERSION: read_select = READ_VERSION;
      REG_CONFIG0: read_select = READ_CONFIG0;
      REG_CONFIG1: read_select = READ_CONFIG1;
      REG_STATE: read_select = READ_STATE;
      REG_STICKY: read_select = READ_STICKY;
      REG_CMD_FREE: read_select = READ_CMD_FREE;
      REG_RSP_HEAD: read_select = READ_RSP_HEAD;
      REG_RSP_RESULT: read_select = READ_RSP_RESULT;
      REG_RSP_LEVEL: read_select = READ_RSP_LEVEL;
      REG_TABLE_USED: read_select = READ_TABLE_USED;
      REG_CAM_USED: read_select = READ_CAM_USED;
      REG_TOUCHED_USED: read_select = READ_TOUCHED_USED;
      REG_KEYS: read_select = READ_KEYS;
      REG_RESULTS: read_select = READ_RESULTS;
      REG_HITS: read_select = READ_HITS;
      REG_CAM_HITS: read_select = READ_CAM_HITS;
      REG_PROBES: read_select = READ_PROBES;
      REG_FALSE_PROBES: read_select = READ_FALSE_PROBES;
      REG_EXTRA_READS: read_select = READ_EXTRA_READS;
      REG_COMMANDS: read_select = READ_COMMANDS;
      REG_ERRORS: read_select = READ_ERRORS;
      default: read_select = READ_REFUSED;
    endcase
  end

  // the data is sampled two cycles after the address handshake, so a write accepted in the
  // same cycle as the read has already taken effect
  always_comb begin
    case (read_select_q)
      READ_ID: read_data = ID_VALUE;
      READ_VERSION: read_data = VERSION_VALUE;
      READ_CONFIG0: read_data = CONFIG0_VALUE;
      READ_CONFIG1: read_data = CONFIG1_VALUE;
      READ_STATE: begin
        read_data = '0;
        read_data[0] = status_i.init_busy;
        read_data[1] = status_i.generation;
        read_data[2] = status_i.commit_pending;
        read_data[3] = status_i.processor_busy || !cmd_empty || (parse_state_q != PARSE_IDLE);
        read_data[31:16] = status_i.init_progress;
      end
      READ_STICKY: read_data = {30'b0, framing_q, overflow_q};
      READ_CMD_FREE: read_data = CMD_WORDS - 32'(cmd_count);
      READ_RSP_HEAD: begin
        read_data = '0;
        if (!rsp_empty) begin
          read_data[31] = 1'b1;
          read_data[TAG_W+:STATUS_W] = rsp_head.status;
          read_data[TAG_W-1:0] = rsp_head.tag;
        end
      end
      READ_RSP_RESULT: read_data = rsp_empty ? '0 : rsp_head.result;
      READ_RSP_LEVEL: read_data = 32'(rsp_count);
      READ_TABLE_USED: read_data = 32'(status_i.table_used);
      READ_CAM_USED: read_data = 32'(status_i.cam_used);
      READ_TOUCHED_USED: read_data = 32'(status_i.touched_used);
      READ_KEYS: read_data = key_count_q;
      READ_RESULTS: read_data = result_count_q;
      READ_HITS: read_data = hit_count_q;
      READ_CAM_HITS: read_data = cam_hit_count_q;
      READ_PROBES: read_data = probe_count_q;
      READ_FALSE_PROBES: read_data = false_probe_count_q;
      READ_EXTRA_READS: read_data = match_count_q;
      READ_COMMANDS: read_data = command_count_q;
      READ_ERRORS: read_data = error_count_q;
      default: read_data = '0;
    endcase
  end

  assign rsp_pop = read_pending_q && (read_select_q == READ_RSP_RESULT) && !rsp_empty;

  // command fifo
  cza_fifo #(
    .data_t(cmd_word_t),
    .DEPTH(CMD_WORDS)
  ) u_cmd_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(cmd_push),
    .push_data_i(cmd_push_data),
    .pop_i(cmd_pop),
    .pop_data_o(cmd_head),
    .empty_o(cmd_empty),
    .full_o(cmd_full),
    .count_o(cmd_count)
  );

  // framing parser
  assign head_length = cmd_head.word[15:8];
  assign parse_advance = (parse_state_q != PARSE_OFFER) || cmd_ready_i;
  assign parse_word = !cmd_empty && parse_advance;

  // a header that meets an open command closes it as aborted and stays at the fifo head, so
  // it opens its own command once the aborted one has been taken
  assign parse_abort = parse_word && cmd_head.header && (parse_state_q == PARSE_OPEN);
  assign stray_word = parse_word && !cmd_head.header && (parse_state_q != PARSE_OPEN);
  assign cmd_pop = parse_word && !parse_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_state_q <= PARSE_IDLE;
      received_q <= '0;
    end else begin
      if ((parse_state_q == PARSE_OFFER) && cmd_ready_i) begin
        parse_state_q <= PARSE_IDLE;
      end
      if (parse_abort) begin
        parse_state_q <= PARSE_OFFER;
      end else if (parse_word && cmd_head.header) begin
        received_q <= '0;
        parse_state_q <= (head_length == '0) ? PARSE_OFFER : PARSE_OPEN;
      end else if (parse_word && (parse_state_q == PARSE_OPEN)) begin
        received_q <= received_q + 1'b1;
        if (received_q + 1'b1 == cmd_q.length) begin
          parse_state_q <= PARSE_OFFER;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (parse_abort) begin
      cmd_q.framing <= STATUS_ABORTED;
    end else if (parse_word && cmd_head.header) begin
      cmd_q.opcode <= cmd_head.word[7:0];
      cmd_q.length <= head_length;
      cmd_q.tag <= cmd_head.word[31:16];
      cmd_q.framing <= (32'(head_length) > MAX_PAYLOAD) ? STATUS_BAD_LENGTH : STATUS_OK;
      cmd_q.payload <= '0;
    end else if (parse_word && (parse_state_q == PARSE_OPEN)) begin
      for (int unsigned i = 0; i < MAX_PAYLOAD; i++) begin
        if (received_q == LENGTH_W'(i)) begin
          cmd_q.payload[i] <= cmd_head.word;
        end
      end
    end
  end

  assign cmd_valid_o = (parse_state_q == PARSE_OFFER);
  assign cmd_o = cmd_q;

  // response fifo
  assign rsp_push = rsp_valid_i && !rsp_full;
  assign rsp_ready_o = !rsp_full;

  cza_fifo #(
    .data_t(rsp_t),
    .DEPTH(RSP_ENTRIES)
  ) u_rsp_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(rsp_push),
    .push_data_i(rsp_i),
    .pop_i(rsp_pop),
    .pop_data_o(rsp_head),
    .empty_o(rsp_empty),
    .full_o(rsp_full),
    .count_o(rsp_count)
  );

  // counter events, registered before any add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      command_event_q <= 1'b0;
      error_event_q <= 1'b0;
    end else begin
      events_q <= count_events_i;
      command_event_q <= rsp_push;
      error_event_q <= rsp_push && (rsp_i.status != STATUS_OK);
    end
  end

  // probe outcomes summed per group of banks, then over the groups
  logic [BANKS-1:0] bank_matched;
  logic [BANKS-1:0] bank_missed;

  assign bank_matched = events_q.probe_valid[BANKS-1:0] & events_q.probe_match[BANKS-1:0];
  assign bank_missed = events_q.probe_valid[BANKS-1:0] & ~events_q.probe_match[BANKS-1:0];
  assign probe_matched = (GROUPS * GROUP)'(bank_matched);
  assign probe_missed = (GROUPS * GROUP)'(bank_missed);

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_matched[g] = '0;
      group_missed[g] = '0;
      for (int unsigned i = 0; i < GROUP; i++) begin
        group_matched[g] += GROUP_COUNT_W'(probe_matched[g*GROUP+i]);
        group_missed[g] += GROUP_COUNT_W'(probe_missed[g*GROUP+i]);
      end
    end
  end

  always_comb begin
    matched = '0;
    missed = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      matched += BANK_COUNT_W'(group_matched_q[g]);
      missed += BANK_COUNT_W'(group_missed_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_matched_q <= '0;
      group_missed_q <= '0;
      matched_q <= '0;
      missed_q <= '0;
    end else begin
      group_matched_q <= group_matched;
      group_missed_q <= group_missed;
      matched_q <= matched;
      missed_q <= missed;
    end
  end

  // counters, one 32-bit add each, with the probe figures derived a stage later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_count_q <= '0;
      result_count_q <= '0;
      hit_count_q <= '0;
      cam_hit_count_q <= '0;
      match_count_q <= '0;
      nomatch_count_q <= '0;
      probe_count_q <= '0;
      false_probe_count_q <= '0;
      command_count_q <= '0;
      error_count_q <= '0;
    end else begin
      key_count_q <= key_count_q + 32'(events_q.key_accept);
      result_count_q <= result_count_q + 32'(events_q.result_taken);
      hit_count_q <= hit_count_q + 32'(events_q.result_taken && events_q.result_hit);
      cam_hit_count_q <= cam_hit_count_q + 32'(events_q.cam_valid && events_q.cam_hit);
      match_count_q <= match_count_q + 32'(matched_q);
      nomatch_count_q <= nomatch_count_q + 32'(missed_q);
      probe_count_q <= nomatch_count_q + match_count_q;
      false_probe_count_q <= nomatch_count_q - match_count_q;
      command_count_q <= command_count_q + 32'(command_event_q);
      error_count_q <= error_count_q + 32'(error_event_q);
    end
  end

  // bus outputs
  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.aw_ready = aw_ready_q;
    axil_rsp_o.w_ready = w_ready_q;
    axil_rsp_o.b_valid = b_valid_q;
    axil_rsp_o.b_resp = b_resp_q;
    axil_rsp_o.ar_ready = ar_ready_q;
    axil_rsp_o.r_valid = r_valid_q;
    axil_rsp_o.r_data = r_data_q;
    axil_rsp_o.r_resp = r_resp_q;
  end

`ifndef SYNTHESIS
  logic [1:0] writes_open;
  logic [1:0] data_open;
  logic [1:0] reads_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open <= '0;
      data_open <= '0;
      reads_open <= '0;
    end else begin
      writes_open <= writes_open + 2'(aw_take) - 2'(b_done);
      data_open <= data_open + 2'(w_take) - 2'(b_done);
      reads_open <= reads_open + 2'(ar_take) - 2'(r_done);
    end
  end

  // bus handshakes
  b_hold_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_q && !axil_req_i.b_ready |=> b_valid_q && $stable(b_resp_q));
  r_hold_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && !axil_req_i.r_ready |=> r_valid_q && $stable(r_data_q) && $stable(r_resp_q));
  one_write_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    writes_open <= 2'd1 && data_open <= 2'd1);
  one_read_a: assert property (@(posedge clk_i) disable iff (!rst_ni) reads_open <= 2'd1);
  b_per_write_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_q |-> writes_open == 2'd1 && data_open == 2'd1);
  r_per_read_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q |-> reads_open == 2'd1);
  b_answers_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_held_q && w_held_q |=> b_valid_q);
  r_answers_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_take |-> ##3 r_valid_q);

  // fifos
  cmd_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_push |-> !cmd_full);
  cmd_no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_pop |-> !cmd_empty);
  rsp_no_overflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_push |-> !rsp_full);
  rsp_no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_pop |-> !rsp_empty);

  // parser
  cmd_hold_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o));
  received_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    parse_state_q == PARSE_OPEN |-> received_q < cmd_q.length);

  // counters move forward by at most their event rate, wrapping
  keys_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_count_q - $past(key_count_q) <= 32'd1);
  results_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_count_q - $past(result_count_q) <= 32'd1);
  hits_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hit_count_q - $past(hit_count_q) <= 32'd1);
  cam_hits_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cam_hit_count_q - $past(cam_hit_count_q) <= 32'd1);
  match_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    match_count_q - $past(match_count_q) <= 32'(BANKS));
  nomatch_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    nomatch_count_q - $past(nomatch_count_q) <= 32'(BANKS));
  commands_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    command_count_q - $past(command_count_q) <= 32'd1);
  errors_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    error_count_q - $past(error_count_q) <= 32'd1);
  probes_per_cycle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(matched_q) + 32'(missed_q) <= 32'(BANKS));
`endif

endmodule
