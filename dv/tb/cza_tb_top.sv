module cza_tb_top #(
  parameter int TUPLES = 32,
  parameter int BANKS = 16,
  parameter int CAM_ENTRIES = 64,
  // zero keeps the base build's value
  parameter int ROWS = 0,
  parameter int BLOOM_WORDS = 0,
  parameter int TOUCHED_RECORDS = 0,
  parameter int RELOCATION_DEPTH = 0,
  parameter int DEFAULT_SETS = 0,
  parameter int CMD_FIFO_WORDS = 0,
  parameter int RSP_FIFO_ENTRIES = 0
);

  import cza_pkg::*;
  import cza_ref_pkg::*;

  // two banks exist only in the proof build, which also shrinks rows, Bloom words and tables
  function automatic cza_cfg_t tb_cfg();
    cza_cfg_t cfg;
    cfg = (BANKS == 2) ? CZA_CFG_PROOF : CZA_CFG_SHIPPED;
    cfg.tuples = TUPLES;
    cfg.banks = BANKS;
    cfg.cam_entries = CAM_ENTRIES;
    if (ROWS != 0) cfg.rows = ROWS;
    if (BLOOM_WORDS != 0) cfg.bloom_words = BLOOM_WORDS;
    if (TOUCHED_RECORDS != 0) cfg.touched_records = TOUCHED_RECORDS;
    if (RELOCATION_DEPTH != 0) cfg.relocation_depth = RELOCATION_DEPTH;
    if (DEFAULT_SETS != 0) cfg.default_sets = DEFAULT_SETS;
    if (CMD_FIFO_WORDS != 0) cfg.cmd_fifo_words = CMD_FIFO_WORDS;
    if (RSP_FIFO_ENTRIES != 0) cfg.rsp_fifo_entries = RSP_FIFO_ENTRIES;
    return cfg;
  endfunction

  localparam cza_cfg_t CFG = tb_cfg();
  localparam int unsigned AXIL_TIMEOUT = 1000;

  logic clk;

  initial clk = 1'b0;

  always #5 clk = ~clk;

  cza_tb_if tb_if (.clk(clk));

  cza_acl_top #(
    .CFG(CFG)
  ) dut (
    .clk_i(clk),
    .rst_ni(tb_if.rst_n),
    .key_valid_i(tb_if.key_valid),
    .key_ready_o(tb_if.key_ready),
    .key_i(tb_if.key),
    .result_valid_o(tb_if.result_valid),
    .result_ready_i(tb_if.result_ready),
    .result_o(tb_if.result),
    .axil_req_i(tb_if.axil_req),
    .axil_rsp_o(tb_if.axil_rsp)
  );

  class tb_command;
    logic [7:0] opcode;
    int unsigned length;
    logic [15:0] tag;
    logic [31:0] payload[$];
    int unsigned tuple;
    cza_key_t key;
    cza_key_t mask;
    logic [15:0] prio;
    cza_action_e action;
    logic [19:0] rule_id;
    logic [11:0] set_id;
    int unsigned index;
    cza_tuple_cfg_t tuple_cfg;
    int expect_status = -1;
    int unsigned bus_errors = 0;
    bit header_dropped = 1'b0;
    bit done = 1'b0;
    cza_status_e status;
    logic [31:0] result;
  endclass

  class cza_tb_env;

    virtual cza_tb_if vif;

    function new(virtual cza_tb_if tb_vif);
      vif = tb_vif;
    endfunction

    // test state
    string test_name = "";
    bit test_over = 1'b0;
    int unsigned errors = 0;
    string first_error = "";
    longint unsigned cycle = 0;
    longint unsigned watchdog_limit = 4_000_000;
    bit stop_on_error = 1'b0;
    cza_ref_model model;

    // scoreboard
    int unsigned accepted = 0;
    int unsigned emitted = 0;
    int unsigned checked = 0;
    int unsigned commits_open = 0;
    int unsigned unresolved[$];
    cza_key_t sb_key[int unsigned];
    longint unsigned sb_accept_cycle[int unsigned];
    cza_result_t sb_expected[int unsigned];
    cza_result_t sb_seen[int unsigned];
    int unsigned hits = 0;

    // measurement
    bit measure = 1'b0;
    longint unsigned measure_valid_cycles = 0;
    longint unsigned measure_accepted = 0;
    int unsigned latency_max = 0;
    int unsigned in_flight_max = 0;
    bit trace_in_flight = 1'b0;

    // backpressure
    int unsigned ready_percent = 100;
    int unsigned stall_percent = 0;
    int unsigned stall_left = 0;

    // command state
    int unsigned next_tag = 1;
    int unsigned cmd_free_estimate = 0;
    int unsigned touched = 0;
    int unsigned full_answers = 0;
    int unsigned transaction_full_answers = 0;

    tb_command outstanding[$];

    typedef struct {
      bit header;
      bit okay;
    } tb_write_t;

    tb_write_t write_log[$];
    bit write_logging = 1'b0;

    // reporting
    function void tb_error(string message);
      errors++;
      if (errors == 1) first_error = message;
      if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
      // a mutant run needs only the verdict, so +STOP_ON_ERROR ends it at the first error
      if (stop_on_error && !test_over) begin
        test_over = 1'b1;
        $display("TEST FAIL %s: %s", test_name, message);
        $fatal(1, "test failed");
      end
    endfunction

    task tb_fail(string reason);
      if (test_over) return;
      test_over = 1'b1;
      $display("TEST FAIL %s: %s", test_name, reason);
      $fatal(1, "test failed");
    endtask

    task tb_finish();
      if (test_over) return;
      if (errors != 0) tb_fail($sformatf("%0d errors, first: %s", errors, first_error));
      test_over = 1'b1;
      $display("TEST PASS %s", test_name);
      $finish;
    endtask

    // scoreboard
    function void sb_clear();
      accepted = 0;
      emitted = 0;
      checked = 0;
      commits_open = 0;
      unresolved.delete();
      sb_key.delete();
      sb_accept_cycle.delete();
      sb_expected.delete();
      sb_seen.delete();
      outstanding.delete();
      in_flight_max = 0;
      touched = 0;
    endfunction

    function void sb_check();
      while (sb_seen.exists(checked) && sb_expected.exists(checked)) begin
        if (sb_seen[checked] !== sb_expected[checked]) begin
          tb_error($sformatf("key %0d: expected hit %0b action %0d prio %0d rule %0d, seen hit %0b action %0d prio %0d rule %0d",
                             checked, sb_expected[checked].hit, sb_expected[checked].action,
                             sb_expected[checked].prio, sb_expected[checked].rule_id, sb_seen[checked].hit,
                             sb_seen[checked].action, sb_seen[checked].prio, sb_seen[checked].rule_id));
        end
        if (sb_expected[checked].hit) hits++;
        sb_key.delete(checked);
        sb_accept_cycle.delete(checked);
        sb_expected.delete(checked);
        sb_seen.delete(checked);
        checked++;
      end
    endfunction

    // keys below the commit count keep the old generation
    function void sb_commit(int unsigned count);
      int unsigned waiting[$];
      bit old_generation;
      old_generation = model.generation;
      if (count > accepted) tb_error($sformatf("commit count %0d above the %0d keys accepted", count, accepted));
      foreach (unresolved[i]) begin
        if (unresolved[i] < count) sb_expected[unresolved[i]] = model.lookup(sb_key[unresolved[i]], old_generation);
        else waiting.push_back(unresolved[i]);
      end
      model.commit();
      unresolved = waiting;
      touched = 0;
    endfunction

    function void sb_commit_closed();
      if (commits_open > 0) commits_open--;
      if (commits_open == 0) begin
        foreach (unresolved[i]) sb_expected[unresolved[i]] = model.lookup(sb_key[unresolved[i]], model.generation);
        unresolved.delete();
      end
      sb_check();
    endfunction

    // monitors and watchdog
    task monitor();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.key_valid && vif.key_ready) begin
          sb_key[accepted] = vif.key;
          sb_accept_cycle[accepted] = cycle;
          if (commits_open == 0) sb_expected[accepted] = model.lookup(vif.key, model.generation);
          else unresolved.push_back(accepted);
          accepted++;
          if (measure) measure_accepted++;
          if (accepted - emitted > in_flight_max) begin
            in_flight_max = accepted - emitted;
            if (trace_in_flight) $display("[%0d] %0d keys in flight", cycle, in_flight_max);
          end
        end
        if (vif.rst_n && vif.key_valid && measure) measure_valid_cycles++;
        if (vif.rst_n && vif.result_valid && vif.result_ready) begin
          if (emitted >= accepted) begin
            tb_error("result with no key in flight");
          end else begin
            sb_seen[emitted] = vif.result;
            if (cycle - sb_accept_cycle[emitted] > longint'(latency_max)) latency_max = int'(cycle - sb_accept_cycle[emitted]);
            emitted++;
            sb_check();
          end
        end
        cycle++;
        if (cycle > watchdog_limit) tb_fail($sformatf("watchdog after %0d cycles", cycle));
      end
    endtask

    task backpressure();
      forever begin
        @(posedge vif.clk);
        if (stall_left > 0) begin
          stall_left--;
          vif.result_ready <= 1'b0;
        end else if (stall_percent > 0 && $urandom_range(999) < stall_percent) begin
          stall_left = $urandom_range(200, 20);
          vif.result_ready <= 1'b0;
        end else begin
          vif.result_ready <= ($urandom_range(99) < ready_percent);
        end
      end
    endtask

    // reset
    task tb_reset(int unsigned cycles = 4);
      vif.rst_n = 1'b0;
      vif.key_valid = 1'b0;
      vif.aw_valid = 1'b0;
      vif.w_valid = 1'b0;
      vif.ar_valid = 1'b0;
      sb_clear();
      model.reset();
      repeat (cycles) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
    endtask

    // axi4-lite master
    task axil_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                              output cza_axil_resp_e resp);
      bit aw_open;
      bit w_open;
      int unsigned wait_cycles;
      aw_open = 1'b1;
      w_open = 1'b1;
      wait_cycles = 0;
      resp = AXIL_SLVERR;
      vif.aw_valid <= 1'b1;
      vif.aw_addr <= address;
      vif.w_valid <= 1'b1;
      vif.w_data <= data;
      while (aw_open || w_open) begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.aw_valid <= 1'b0;
          vif.w_valid <= 1'b0;
          return;
        end
        if (aw_open && vif.axil_rsp.aw_ready) begin
          aw_open = 1'b0;
          vif.aw_valid <= 1'b0;
        end
        if (w_open && vif.axil_rsp.w_ready) begin
          w_open = 1'b0;
          vif.w_valid <= 1'b0;
        end
        if (++wait_cycles > AXIL_TIMEOUT) tb_fail($sformatf("write of 0x%03h not taken", address));
      end
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) return;
        if (++wait_cycles > AXIL_TIMEOUT) tb_fail($sformatf("write of 0x%03h not answered", address));
      end while (!vif.axil_rsp.b_valid);
      resp = vif.axil_rsp.b_resp;
    endtask

    task axil_read(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data,
                             output cza_axil_resp_e resp);
      int unsigned wait_cycles;
      wait_cycles = 0;
      data = '0;
      resp = AXIL_SLVERR;
      vif.ar_valid <= 1'b1;
      vif.ar_addr <= address;
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.ar_valid <= 1'b0;
          return;
        end
        if (++wait_cycles > AXIL_TIMEOUT) tb_fail($sformatf("read of 0x%03h not taken", address));
      end while (!vif.axil_rsp.ar_ready);
      vif.ar_valid <= 1'b0;
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) return;
        if (++wait_cycles > AXIL_TIMEOUT) tb_fail($sformatf("read of 0x%03h not answered", address));
      end while (!vif.axil_rsp.r_valid);
      data = vif.axil_rsp.r_data;
      resp = vif.axil_rsp.r_resp;
    endtask

    task reg_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data);
      cza_axil_resp_e resp;
      axil_write(address, data, resp);
      if (resp != AXIL_OKAY) tb_error($sformatf("write of 0x%03h answered %0d", address, resp));
    endtask

    task reg_read(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data);
      cza_axil_resp_e resp;
      axil_read(address, data, resp);
      if (resp != AXIL_OKAY) tb_error($sformatf("read of 0x%03h answered %0d", address, resp));
    endtask

    task reg_expect(input logic [AXIL_ADDR_W-1:0] address, input string name, input logic [31:0] expected,
                    input string when);
      logic [31:0] value;
      reg_read(address, value);
      if (value != expected) tb_error($sformatf("%s: %s read %0d, expected %0d", when, name, value, expected));
    endtask

    // reset, then wait for the initialisation walk
    task tb_start(int unsigned cycles = 4);
      logic [31:0] state;
      int unsigned polls;
      tb_reset(cycles);
      polls = 0;
      do begin
        reg_read(REG_STATE, state);
        if (++polls > 2000) tb_fail("initialisation walk did not finish");
      end while (state[0]);
      cmd_free_estimate = 0;
    endtask

    // command encoding
    function void push_key_words(ref logic [31:0] words[$], input cza_key_t value);
      logic [319:0] wide;
      wide = 320'(value);
      for (int i = 0; i < KEY_WORDS; i++) words.push_back(wide[32*i+:32]);
    endfunction

    function tb_command new_command(logic [7:0] opcode, int unsigned length);
      tb_command command;
      command = new();
      command.opcode = opcode;
      command.length = length;
      command.tag = 16'(next_tag);
      next_tag = (next_tag + 1) % 65536;
      return command;
    endfunction

    function tb_command cmd_add(int unsigned tuple, cza_key_t value, logic [15:0] prio,
                                          cza_action_e action, logic [19:0] rule_id);
      tb_command command;
      command = new_command(OPCODE_ADD, 12);
      command.tuple = tuple;
      command.key = value;
      command.prio = prio;
      command.action = action;
      command.rule_id = rule_id;
      command.payload.push_back({prio, 6'd0, 2'(action), 3'd0, 5'(tuple)});
      command.payload.push_back(32'(rule_id));
      push_key_words(command.payload, value);
      return command;
    endfunction

    function tb_command cmd_add_ternary(cza_key_t value, cza_key_t mask, logic [15:0] prio,
                                                  cza_action_e action, logic [19:0] rule_id);
      tb_command command;
      command = new_command(OPCODE_ADD_TERNARY, 22);
      command.key = value;
      command.mask = mask;
      command.prio = prio;
      command.action = action;
      command.rule_id = rule_id;
      command.payload.push_back({prio, 6'd0, 2'(action), 8'd0});
      command.payload.push_back(32'(rule_id));
      push_key_words(command.payload, value);
      push_key_words(command.payload, mask);
      return command;
    endfunction

    function tb_command cmd_delete(int unsigned tuple, cza_key_t value, logic [19:0] rule_id);
      tb_command command;
      command = new_command(OPCODE_DELETE, 12);
      command.tuple = tuple;
      command.key = value;
      command.rule_id = rule_id;
      command.payload.push_back(32'(5'(tuple)));
      command.payload.push_back(32'(rule_id));
      push_key_words(command.payload, value);
      return command;
    endfunction

    function tb_command cmd_delete_ternary(int unsigned index, logic [19:0] rule_id);
      tb_command command;
      command = new_command(OPCODE_DELETE_TERNARY, 2);
      command.index = index;
      command.rule_id = rule_id;
      command.payload.push_back(32'(6'(index)));
      command.payload.push_back(32'(rule_id));
      return command;
    endfunction

    function tb_command cmd_set_tuple(int unsigned tuple, cza_tuple_cfg_t tuple_cfg);
      tb_command command;
      command = new_command(OPCODE_SET_TUPLE, 2);
      command.tuple = tuple;
      command.tuple_cfg = tuple_cfg;
      command.payload.push_back({23'd0, tuple_cfg.protocol_match, 3'd0, 5'(tuple)});
      command.payload.push_back({3'd0, tuple_cfg.dst_port_len, 3'd0, tuple_cfg.src_port_len,
                                 tuple_cfg.dst_len, tuple_cfg.src_len});
      return command;
    endfunction

    function tb_command cmd_set_default(logic [11:0] set_id, cza_action_e action);
      tb_command command;
      command = new_command(OPCODE_SET_DEFAULT, 1);
      command.set_id = set_id;
      command.action = action;
      command.payload.push_back({14'd0, 2'(action), 4'd0, set_id});
      return command;
    endfunction

    function tb_command cmd_commit();
      return new_command(OPCODE_COMMIT, 0);
    endfunction

    function tb_command cmd_status();
      return new_command(OPCODE_STATUS, 0);
    endfunction

    function tb_command cmd_raw(logic [7:0] opcode, int unsigned length, int unsigned words);
      tb_command command;
      command = new_command(opcode, length);
      for (int unsigned i = 0; i < words; i++) command.payload.push_back($urandom());
      return command;
    endfunction

    // expected status, or -1 when OK, FULL and TRANSACTION_FULL are all allowed
    function int predict_status(tb_command command);
      int unsigned expected_length;
      bit records;
      case (command.opcode)
        OPCODE_ADD, OPCODE_DELETE: expected_length = 12;
        OPCODE_ADD_TERNARY: expected_length = 22;
        OPCODE_DELETE_TERNARY, OPCODE_SET_TUPLE: expected_length = 2;
        OPCODE_SET_DEFAULT: expected_length = 1;
        OPCODE_COMMIT, OPCODE_STATUS: expected_length = 0;
        default: return int'(STATUS_BAD_OPCODE);
      endcase
      if (command.length != expected_length) return int'(STATUS_BAD_LENGTH);
      case (command.opcode)
        OPCODE_ADD: begin
          if (command.tuple >= TUPLES || command.action == ACTION_RESERVED) return int'(STATUS_BAD_ARGUMENT);
        end
        OPCODE_DELETE: if (command.tuple >= TUPLES) return int'(STATUS_BAD_ARGUMENT);
        OPCODE_ADD_TERNARY, OPCODE_SET_DEFAULT: if (command.action == ACTION_RESERVED) return int'(STATUS_BAD_ARGUMENT);
        OPCODE_DELETE_TERNARY: if (command.index >= CAM_ENTRIES) return int'(STATUS_BAD_ARGUMENT);
        OPCODE_SET_TUPLE: begin
          if (command.tuple >= TUPLES || command.tuple_cfg.src_len > 128 || command.tuple_cfg.dst_len > 128 ||
              command.tuple_cfg.src_port_len > 16 || command.tuple_cfg.dst_port_len > 16)
            return int'(STATUS_BAD_ARGUMENT);
        end
        default: ;
      endcase
      records = command.opcode inside {OPCODE_ADD, OPCODE_ADD_TERNARY, OPCODE_DELETE, OPCODE_DELETE_TERNARY, OPCODE_SET_DEFAULT};
      if (records && touched >= CFG.touched_records) return int'(STATUS_TRANSACTION_FULL);
      case (command.opcode)
        OPCODE_ADD, OPCODE_ADD_TERNARY: return -1;
        OPCODE_DELETE: begin
          foreach (model.tuple_rules[i]) begin
            if (model.tuple_rules[i].tuple == command.tuple && model.tuple_rules[i].rule_id == command.rule_id &&
                model.tuple_rules[i].key == (command.key & model.tuple_mask[command.tuple]) &&
                model.tuple_rules[i].valid[model.next_generation()])
              return int'(STATUS_OK);
          end
          return int'(STATUS_NOT_FOUND);
        end
        OPCODE_DELETE_TERNARY: begin
          foreach (model.ternary_rules[i]) begin
            if (model.ternary_rules[i].index == command.index && model.ternary_rules[i].rule_id == command.rule_id &&
                model.ternary_rules[i].valid[model.next_generation()])
              return int'(STATUS_OK);
          end
          return int'(STATUS_NOT_FOUND);
        end
        OPCODE_SET_TUPLE: return (model.tuple_entries(command.tuple) != 0) ? int'(STATUS_TUPLE_BUSY) : int'(STATUS_OK);
        default: return int'(STATUS_OK);
      endcase
    endfunction

    // the model follows every OK answer
    function void apply_response(tb_command command);
      int expected;
      ref_buckets_t pair;
      int unsigned bank;
      int unsigned row;
      expected = (command.expect_status >= 0) ? command.expect_status : predict_status(command);
      if (expected >= 0 && command.status != cza_status_e'(expected)) begin
        tb_error($sformatf("command tag %0d opcode %0d: expected status %0d, seen %0d", command.tag, command.opcode,
                           expected, command.status));
      end else if (expected < 0 && !(command.status inside {STATUS_OK, STATUS_FULL, STATUS_TRANSACTION_FULL})) begin
        tb_error($sformatf("command tag %0d opcode %0d: status %0d", command.tag, command.opcode, command.status));
      end
      if (command.status != STATUS_OK && command.result != '0) begin
        tb_error($sformatf("command tag %0d: result 0x%08h with status %0d", command.tag, command.result, command.status));
      end
      if (command.status == STATUS_FULL) full_answers++;
      if (command.status == STATUS_TRANSACTION_FULL) transaction_full_answers++;
      if (command.opcode == OPCODE_COMMIT) begin
        if (command.status == STATUS_OK) sb_commit(command.result);
        sb_commit_closed();
        return;
      end
      if (command.status != STATUS_OK) return;
      case (command.opcode)
        OPCODE_ADD: begin
          if (command.result[31]) begin
            if (int'(command.result[5:0]) >= CAM_ENTRIES) tb_error($sformatf("add placed at CAM index %0d", command.result[5:0]));
          end else begin
            pair = ref_buckets(ref_hash_b(ref_hash(command.key & model.tuple_mask[command.tuple], command.tuple)), BANKS,
                               CFG.rows);
            bank = int'(command.result[13:10]);
            row = int'(command.result[9:1]);
            if (!((bank == pair.left_bank && row == pair.left_row) || (bank == pair.right_bank && row == pair.right_row)))
              tb_error($sformatf("add tag %0d placed at bank %0d row %0d, candidates %0d/%0d and %0d/%0d", command.tag,
                                 bank, row, pair.left_bank, pair.left_row, pair.right_bank, pair.right_row));
          end
          model.add(command.tuple, command.key, command.prio, command.action, command.rule_id, command.result[31],
                    command.result[31] ? int'(command.result[5:0]) : int'(command.result[13:0]));
          touched++;
        end
        OPCODE_ADD_TERNARY: begin
          if (int'(command.result[5:0]) >= CAM_ENTRIES || command.result[31:6] != '0)
            tb_error($sformatf("add ternary answered 0x%08h", command.result));
          model.add_ternary(command.key, command.mask, command.prio, command.action, command.rule_id,
                            int'(command.result[5:0]));
          touched++;
        end
        OPCODE_DELETE: begin
          void'(model.remove(command.tuple, command.key, command.rule_id));
          touched++;
        end
        OPCODE_DELETE_TERNARY: begin
          if (command.result != 32'(command.index)) tb_error($sformatf("delete ternary answered 0x%08h", command.result));
          void'(model.remove_ternary(command.index, command.rule_id));
          touched++;
        end
        OPCODE_SET_TUPLE: model.set_tuple(command.tuple, command.tuple_cfg);
        OPCODE_SET_DEFAULT: begin
          model.set_default(command.set_id, command.action);
          touched++;
        end
        OPCODE_STATUS: begin
          if (command.result[0] != model.generation || command.result[1] || command.result[15:8] != 8'(model.cam_entries()) ||
              command.result[31:16] != 16'(model.table_entries()))
            tb_error($sformatf("status answered 0x%08h, expected generation %0d, CAM %0d, table %0d", command.result,
                               model.generation, model.cam_entries(), model.table_entries()));
        end
        default: ;
      endcase
    endfunction

    // command issue and responses
    task cmd_room(int unsigned words);
      logic [31:0] free;
      int unsigned polls;
      polls = 0;
      while (cmd_free_estimate < words) begin
        reg_read(REG_CMD_FREE, free);
        cmd_free_estimate = free;
        if (cmd_free_estimate < words) begin
          if (outstanding.size() > 0) rsp_collect();
          else repeat (4) @(posedge vif.clk);
        end
        if (++polls > 100000) tb_fail("command FIFO never drained");
      end
    endtask

    task cmd_write(tb_command command, bit paced = 1'b1);
      cza_axil_resp_e resp;
      if (paced) cmd_room(command.payload.size() + 1);
      if (command.opcode == OPCODE_COMMIT) commits_open++;
      axil_write(REG_CMD_HEADER, {command.tag, 8'(command.length), command.opcode}, resp);
      if (write_logging) write_log.push_back('{header: 1'b1, okay: resp == AXIL_OKAY});
      if (resp != AXIL_OKAY) begin
        command.header_dropped = 1'b1;
        command.bus_errors++;
      end
      foreach (command.payload[i]) begin
        axil_write(REG_CMD_DATA, command.payload[i], resp);
        if (write_logging) write_log.push_back('{header: 1'b0, okay: resp == AXIL_OKAY});
        if (resp != AXIL_OKAY) command.bus_errors++;
      end
      cmd_free_estimate = (cmd_free_estimate > command.payload.size()) ? cmd_free_estimate - command.payload.size() - 1 : 0;
    endtask

    task cmd_issue(tb_command command);
      cmd_write(command);
      if (command.bus_errors != 0) tb_error($sformatf("command tag %0d: %0d writes refused", command.tag, command.bus_errors));
      outstanding.push_back(command);
    endtask

    task rsp_read(output logic [15:0] tag, output cza_status_e status, output logic [31:0] result);
      logic [31:0] head;
      longint unsigned polls;
      polls = 0;
      do begin
        reg_read(REG_RSP_HEAD, head);
        if (!head[31]) begin
          if (++polls > 200000) tb_fail("no response arrived");
          repeat (2) @(posedge vif.clk);
        end
      end while (!head[31]);
      reg_read(REG_RSP_RESULT, result);
      tag = head[15:0];
      status = cza_status_e'(head[23:16]);
    endtask

    task rsp_collect();
      tb_command command;
      logic [15:0] tag;
      cza_status_e status;
      logic [31:0] value;
      rsp_read(tag, status, value);
      if (outstanding.size() == 0) begin
        tb_error($sformatf("response tag %0d status %0d with no command waiting", tag, status));
        return;
      end
      command = outstanding.pop_front();
      command.status = status;
      command.result = value;
      command.done = 1'b1;
      if (tag != command.tag) tb_error($sformatf("response tag %0d, expected tag %0d", tag, command.tag));
      apply_response(command);
    endtask

    task rsp_drain();
      while (outstanding.size() > 0) rsp_collect();
    endtask

    task cmd_run(tb_command command);
      cmd_issue(command);
      rsp_drain();
    endtask

    task cmd_expect(tb_command command, cza_status_e status);
      command.expect_status = int'(status);
      cmd_run(command);
    endtask

    task commit_run();
      tb_command command;
      command = cmd_commit();
      cmd_run(command);
    endtask

    task status_run();
      tb_command command;
      command = cmd_status();
      cmd_run(command);
    endtask

    // keys
    function cza_key_t random_key(int unsigned sets = 16);
      logic [319:0] wide;
      cza_key_t value;
      for (int i = 0; i < 10; i++) wide[32*i+:32] = $urandom();
      value = cza_key_t'(wide[309:0]);
      value.set_id = 12'($urandom_range(sets - 1));
      return value;
    endfunction

    function cza_key_t key_for_rule(ref_tuple_rule_t rule);
      return (random_key() & ~rule.mask) | rule.key;
    endfunction

    function cza_tuple_cfg_t tuple_shape(int unsigned tuple);
      cza_tuple_cfg_t shape;
      shape.src_len = 8'((tuple * 37) % 129);
      shape.dst_len = 8'((tuple * 53 + 16) % 129);
      shape.src_port_len = 5'((tuple * 5) % 17);
      shape.dst_port_len = 5'((tuple * 7 + 3) % 17);
      shape.protocol_match = tuple[0];
      return shape;
    endfunction

    task set_tuples(int unsigned count);
      for (int unsigned t = 0; t < count; t++) cmd_run(cmd_set_tuple(t, tuple_shape(t)));
    endtask

    task send_keys(input cza_key_t keys[$], input int unsigned idle_percent = 0,
                             input int unsigned idle_max = 4);
      foreach (keys[i]) begin
        if (idle_percent > 0 && $urandom_range(99) < idle_percent) begin
          vif.key_valid <= 1'b0;
          repeat ($urandom_range(idle_max, 1)) @(posedge vif.clk);
        end
        vif.key_valid <= 1'b1;
        vif.key <= keys[i];
        do begin
          @(posedge vif.clk);
          if (!vif.rst_n) begin
            vif.key_valid <= 1'b0;
            return;
          end
        end while (!vif.key_ready);
      end
      vif.key_valid <= 1'b0;
    endtask

    task wait_results(longint unsigned limit = 200000);
      longint unsigned start;
      start = cycle;
      while (emitted < accepted || unresolved.size() != 0) begin
        @(posedge vif.clk);
        if (cycle - start > limit) begin
          tb_error($sformatf("%0d of %0d results arrived", emitted, accepted));
          return;
        end
      end
      repeat (20) @(posedge vif.clk);
    endtask

    function void measure_start();
      measure = 1'b1;
      measure_valid_cycles = 0;
      measure_accepted = 0;
      latency_max = 0;
    endfunction

    function real measure_stop();
      measure = 1'b0;
      return (measure_valid_cycles == 0) ? 0.0 : real'(measure_accepted) / real'(measure_valid_cycles);
    endfunction

    // tests
    `include "test_line_rate.svh"
    `include "test_backpressure.svh"
    `include "test_equal_priority.svh"
    `include "test_command_errors.svh"
    `include "test_reset_traffic.svh"
    `include "test_idle_key.svh"
    `include "test_fifo_overflow.svh"
    `include "test_framing.svh"
    `include "test_worst_latency.svh"
    `include "hitless_tests.svh"
    `include "test_prefilter.svh"
    `include "test_collisions.svh"
    `include "test_capacity.svh"
    `include "test_registers.svh"
    `include "update_tests.svh"
    `include "cover_tests.svh"
    `include "point_tests.svh"

    task run();
      int unsigned seed;
      string check;
      longint unsigned limit;
      model = new(TUPLES, CFG.default_sets);
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
      if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
      if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
      trace_in_flight = $test$plusargs("TRACE_IN_FLIGHT");
      stop_on_error = $test$plusargs("STOP_ON_ERROR");
      fork
        monitor();
        backpressure();
      join_none
      check = ref_self_test();
      if (check != "") tb_fail($sformatf("model self-test: %s", check));
      case (test_name)
        "line_rate": test_line_rate();
        "backpressure": test_backpressure();
        "equal_priority": test_equal_priority();
        "command_errors": test_command_errors();
        "reset_traffic": test_reset_traffic();
        "idle_key": test_idle_key();
        "fifo_overflow": test_fifo_overflow();
        "framing": test_framing();
        "worst_latency": test_worst_latency();
        `include "hitless_list.svh"
        "prefilter": test_prefilter();
        "collisions": test_collisions();
        "capacity": test_capacity();
        "registers": test_registers();
        `include "update_list.svh"
        `include "cover_list.svh"
        `include "point_list.svh"
        default: tb_fail("unknown test");
      endcase
      tb_finish();
    endtask

  endclass

  initial begin
    cza_tb_env env;
    env = new(tb_if);
    env.run();
  end

endmodule
