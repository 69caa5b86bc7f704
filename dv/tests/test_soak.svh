localparam int unsigned SOAK_HANG_CYCLES = 4000;
localparam int unsigned SOAK_RESPONSE_CYCLES = 20000;
localparam int unsigned SOAK_POOL = 600;

bit soak_stream_on = 1'b0;
bit soak_stream_running = 1'b0;
int unsigned soak_idle_percent = 0;
int unsigned soak_window = 4;
bit soak_short_open = 1'b0;
bit soak_stray = 1'b0;
longint unsigned soak_wait_start = 0;
bit soak_waiting = 1'b0;
bit soak_trace = 1'b0;

// counts since the last reset
int unsigned soak_responses = 0;
int unsigned soak_failed = 0;
int unsigned soak_hits = 0;

// totals of the run
int unsigned soak_status_count[int unsigned];
int unsigned soak_moves = 0;
int unsigned soak_moved_deletes = 0;
int unsigned soak_table_deletes = 0;
int unsigned soak_cam_adds = 0;
int unsigned soak_redefined = 0;
int unsigned soak_resets = 0;
int unsigned soak_commits = 0;
int unsigned soak_quiet_checks = 0;

int unsigned soak_rule = 1;
int unsigned soak_hot_tuples[$];
int unsigned soak_hot_left[$];
int unsigned soak_hot_right[$];
cza_key_t soak_hot_keys[int unsigned][$];
cza_key_t soak_hot_mask[int unsigned];
cza_key_t soak_group_key[int unsigned];
bit soak_hot_ids[logic [19:0]];

function logic [19:0] soak_rule_id();
  soak_rule = (soak_rule % 1000000) + 1;
  return 20'(soak_rule);
endfunction

function void soak_pool_push(cza_key_t value);
  if (stream_pool.size() >= SOAK_POOL) stream_pool.delete($urandom_range(stream_pool.size() - 1));
  stream_pool.push_back(value);
endfunction

// key offers with gaps, withdrawals and changes
task soak_stream();
  soak_stream_running = 1'b1;
  vif.key_valid <= 1'b0;
  while (soak_stream_on) begin
    @(posedge vif.clk);
    if (!vif.rst_n) break;
    if (vif.key_valid && !vif.key_ready && $urandom_range(99) >= 4) continue;
    if ($urandom_range(99) < soak_idle_percent) begin
      vif.key_valid <= 1'b0;
    end else begin
      vif.key_valid <= 1'b1;
      vif.key <= stream_pool[$urandom_range(stream_pool.size() - 1)];
    end
  end
  vif.key_valid <= 1'b0;
  soak_stream_running = 1'b0;
endtask

task soak_stream_start();
  soak_stream_on = 1'b1;
  fork
    soak_stream();
  join_none
  @(posedge vif.clk);
endtask

task soak_stream_stop();
  soak_stream_on = 1'b0;
  while (soak_stream_running) @(posedge vif.clk);
endtask

// hang checks on results and responses
task soak_watch();
  int unsigned ready_cycles;
  ready_cycles = 0;
  forever begin
    @(posedge vif.clk);
    if (test_over) break;
    if (vif.rst_n && vif.result_valid && vif.result_ready) begin
      ready_cycles = 0;
      if (vif.result.hit) soak_hits++;
    end else if (!vif.rst_n || accepted == emitted) begin
      ready_cycles = 0;
    end else if (vif.result_ready) begin
      ready_cycles++;
      if (ready_cycles > SOAK_HANG_CYCLES)
        tb_fail($sformatf("no result in %0d ready cycles with %0d keys in flight", ready_cycles, accepted - emitted));
    end
    if (soak_waiting && cycle - soak_wait_start > SOAK_RESPONSE_CYCLES)
      tb_fail($sformatf("no response in %0d cycles, %0d commands outstanding", cycle - soak_wait_start,
                        outstanding.size()));
  end
endtask

function int unsigned soak_lowest_free_cam();
  for (int unsigned i = 0; i < CAM_ENTRIES; i++) if (!model.cam_index_used(i)) return i;
  return CAM_ENTRIES;
endfunction

// checks against the model before the response
function void soak_check(tb_command command);
  int unsigned lowest;
  ref_buckets_t pair;
  int unsigned bank;
  int unsigned row;
  lowest = soak_lowest_free_cam();
  if (command.status == STATUS_TRANSACTION_FULL && touched < CFG.touched_records)
    tb_error($sformatf("command tag %0d answered TRANSACTION_FULL with %0d of %0d records used", command.tag, touched,
                       CFG.touched_records));
  if (command.status == STATUS_FULL && lowest < CAM_ENTRIES)
    tb_error($sformatf("command tag %0d opcode %0d answered FULL with CAM entry %0d free", command.tag, command.opcode,
                       lowest));
  if (command.status != STATUS_OK) return;
  case (command.opcode)
    OPCODE_ADD: begin
      if (command.result[31]) begin
        soak_cam_adds++;
        if (int'(command.result[5:0]) != lowest)
          tb_error($sformatf("add tag %0d placed in CAM entry %0d, lowest free %0d", command.tag, command.result[5:0], lowest));
      end else begin
        // A slot that the model still gives to a live rule means that rule was moved, which only a committed rule
        // can be. The recorded slot of a committed rule can be stale after a chain, so it is not an error.
        foreach (model.tuple_rules[i]) begin
          if (!model.tuple_rules[i].in_cam && model.tuple_rules[i].location == int'(command.result[13:0])) begin
            if (!model.tuple_rules[i].valid[model.generation])
              tb_error($sformatf("add tag %0d took slot 0x%04h of rule %0d, which is not committed (valid %02b, generation %0d)",
                                 command.tag, command.result[13:0], model.tuple_rules[i].rule_id,
                                 model.tuple_rules[i].valid, model.generation));
            model.tuple_rules[i].location = 32'hffff_ffff;
            soak_moves++;
          end
        end
      end
    end
    OPCODE_ADD_TERNARY: begin
      if (int'(command.result[5:0]) != lowest)
        tb_error($sformatf("add ternary tag %0d placed in CAM entry %0d, lowest free %0d", command.tag, command.result[5:0],
                           lowest));
    end
    OPCODE_DELETE: begin
      foreach (model.tuple_rules[i]) begin
        if (model.tuple_rules[i].tuple == command.tuple && model.tuple_rules[i].rule_id == command.rule_id &&
            model.tuple_rules[i].key == (command.key & model.tuple_mask[command.tuple]) &&
            model.tuple_rules[i].valid[model.next_generation()]) begin
          if (model.tuple_rules[i].in_cam) begin
            if (!command.result[31] || int'(command.result[5:0]) != model.tuple_rules[i].location)
              tb_error($sformatf("delete tag %0d answered 0x%08h, rule sits in CAM entry %0d", command.tag, command.result,
                                 model.tuple_rules[i].location));
          end else begin
            pair = hitless_buckets(command.tuple, command.key);
            bank = int'(command.result[13:10]);
            row = int'(command.result[9:1]);
            if (command.result[31] || !((bank == pair.left_bank && row == pair.left_row) ||
                                        (bank == pair.right_bank && row == pair.right_row)))
              tb_error($sformatf("delete tag %0d answered 0x%08h, outside the rule's buckets", command.tag, command.result));
            soak_table_deletes++;
            if (command.result[13:0] != 14'(model.tuple_rules[i].location)) soak_moved_deletes++;
          end
          break;
        end
      end
    end
    default: ;
  endcase
endfunction

task soak_collect();
  tb_command command;
  logic [15:0] tag;
  cza_status_e status;
  logic [31:0] value;
  soak_wait_start = cycle;
  soak_waiting = 1'b1;
  rsp_read(tag, status, value);
  soak_waiting = 1'b0;
  soak_responses++;
  if (status != STATUS_OK) soak_failed++;
  if (!soak_status_count.exists(int'(status))) soak_status_count[int'(status)] = 0;
  soak_status_count[int'(status)]++;
  if (outstanding.size() == 0) begin
    tb_error($sformatf("response tag %0d status %0d with no command waiting", tag, status));
    return;
  end
  command = outstanding.pop_front();
  command.status = status;
  command.result = value;
  command.done = 1'b1;
  if (tag != command.tag) tb_error($sformatf("response tag %0d, expected tag %0d", tag, command.tag));
  if (soak_trace)
    $display("[%0d] tag %0d opcode %0d rule %0d tuple %0d status %0d result 0x%08h", cycle, command.tag, command.opcode,
             command.rule_id, command.tuple, status, value);
  soak_check(command);
  if (command.opcode == OPCODE_COMMIT && status == STATUS_OK) soak_commits++;
  apply_response(command);
endtask

task soak_drain();
  while (outstanding.size() > 0) soak_collect();
endtask

// a command cut short is answered only after the next header, so it is never waited for
task soak_room(int unsigned words);
  logic [31:0] free;
  while (cmd_free_estimate < words) begin
    reg_read(REG_CMD_FREE, free);
    cmd_free_estimate = free;
    if (cmd_free_estimate >= words) break;
    if (outstanding.size() > (soak_short_open ? 1 : 0)) soak_collect();
    else repeat (4) @(posedge vif.clk);
  end
endtask

task soak_issue(tb_command command);
  soak_room(command.payload.size() + 1);
  cmd_issue(command);
  soak_short_open = 1'b0;
  while (outstanding.size() > soak_window) soak_collect();
endtask

task soak_set_tuples();
  for (int unsigned t = 0; t < TUPLES; t++) soak_issue(cmd_set_tuple(t, tuple_shape(t)));
  soak_drain();
endtask

// bucket keys, solved again when the mask changes
function bit soak_hot_ready(int unsigned tuple);
  if (hitless_free_bits(tuple) < 64) return 1'b0;
  if (soak_hot_mask.exists(tuple) && soak_hot_mask[tuple] == model.tuple_mask[tuple]) return 1'b1;
  soak_hot_keys[tuple] = {};
  for (int n = 0; n < 8; n++) begin
    soak_hot_keys[tuple].push_back(hitless_pair_key(tuple, soak_hot_left[$urandom_range(soak_hot_left.size() - 1)],
                                                    soak_hot_right[$urandom_range(soak_hot_right.size() - 1)],
                                                    12'($urandom_range(7)), no_goals));
  end
  soak_group_key[tuple] = soak_hot_keys[tuple][0];
  soak_hot_mask[tuple] = model.tuple_mask[tuple];
  return 1'b1;
endfunction

function logic [15:0] soak_prio();
  return ($urandom_range(3) == 0) ? 16'(100 * $urandom_range(1, 4)) : 16'($urandom());
endfunction

function cza_action_e soak_action();
  return cza_action_e'($urandom_range(2));
endfunction

task soak_add_random();
  tb_command command;
  command = cmd_add($urandom_range(TUPLES - 1), random_key(8), soak_prio(), soak_action(), soak_rule_id());
  soak_pool_push(command.key);
  soak_pool_push((random_key(8) & ~model.tuple_mask[command.tuple]) | (command.key & model.tuple_mask[command.tuple]));
  soak_issue(command);
endtask

// crowded buckets force relocations of committed entries, CAM placement and FULL
task soak_add_in(int unsigned tuple, bit same_key);
  tb_command command;
  cza_key_t value;
  if (!soak_hot_ready(tuple)) begin
    command = cmd_add(tuple, random_key(8), soak_prio(), soak_action(), soak_rule_id());
    soak_pool_push(hitless_key_of(tuple, command.key));
    soak_issue(command);
    return;
  end
  value = same_key ? soak_group_key[tuple] : soak_hot_keys[tuple][$urandom_range(soak_hot_keys[tuple].size() - 1)];
  value = hitless_key_of(tuple, value);
  command = cmd_add(tuple, value, soak_prio(), soak_action(), soak_rule_id());
  soak_hot_ids[command.rule_id] = 1'b1;
  soak_pool_push(hitless_key_of(tuple, value));
  soak_issue(command);
endtask

task soak_add_hot(bit same_key);
  soak_add_in(soak_hot_tuples[$urandom_range(soak_hot_tuples.size() - 1)], same_key);
endtask

task soak_add_ternary();
  tb_command command;
  cza_key_t value;
  cza_key_t mask;
  int unsigned tuple;
  case ($urandom_range(2))
    // group key at its tuple's mask
    0: begin
      tuple = soak_hot_tuples[$urandom_range(soak_hot_tuples.size() - 1)];
      if (soak_hot_ready(tuple)) begin
        value = soak_group_key[tuple];
        mask = model.tuple_mask[tuple];
      end else begin
        value = random_key(8);
        mask = random_key(8) & random_key(8);
      end
    end
    1: begin
      value = random_key(8);
      mask = random_key(8) & random_key(8) & random_key(8);
      mask.set_id = '1;
    end
    default: begin
      value = random_key(8);
      mask = '0;
      mask.set_id = $urandom_range(1) ? '1 : '0;
      mask.protocol = 8'hff;
    end
  endcase
  command = cmd_add_ternary(value, mask, soak_prio(), soak_action(), soak_rule_id());
  soak_pool_push((random_key(8) & ~mask) | (value & mask));
  soak_issue(command);
endtask

task soak_delete();
  ref_tuple_rule_t candidates[$];
  ref_tuple_rule_t rule;
  int unsigned kind;
  kind = $urandom_range(3);
  foreach (model.tuple_rules[i]) begin
    if (!model.tuple_rules[i].valid[model.next_generation()]) continue;
    if (kind == 0 && model.tuple_rules[i].location != 32'hffff_ffff) continue;
    if (kind == 1 && !soak_hot_ids.exists(model.tuple_rules[i].rule_id)) continue;
    candidates.push_back(model.tuple_rules[i]);
  end
  if (candidates.size() == 0 && kind < 2) begin
    foreach (model.tuple_rules[i]) if (model.tuple_rules[i].valid[model.next_generation()]) candidates.push_back(model.tuple_rules[i]);
  end
  if (candidates.size() == 0) return;
  rule = candidates[$urandom_range(candidates.size() - 1)];
  soak_issue(cmd_delete(rule.tuple, key_for_rule(rule), rule.rule_id));
endtask

task soak_delete_absent();
  ref_tuple_rule_t rule;
  if (model.tuple_rules.size() == 0 || $urandom_range(1)) begin
    soak_issue(cmd_delete($urandom_range(TUPLES - 1), random_key(8), soak_rule_id()));
  end else begin
    rule = model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)];
    soak_issue(cmd_delete(rule.tuple, key_for_rule(rule), rule.rule_id ^ 20'h80000));
  end
endtask

task soak_delete_ternary();
  ref_ternary_rule_t candidates[$];
  ref_ternary_rule_t rule;
  foreach (model.ternary_rules[i]) if (model.ternary_rules[i].valid[model.next_generation()]) candidates.push_back(model.ternary_rules[i]);
  if (candidates.size() == 0 || $urandom_range(9) == 0) begin
    soak_issue(cmd_delete_ternary($urandom_range(CAM_ENTRIES - 1), 20'hfffff));
    return;
  end
  rule = candidates[$urandom_range(candidates.size() - 1)];
  soak_issue(cmd_delete_ternary(rule.index, rule.rule_id));
endtask

// a short hold of the output keeps keys of the old generation in flight across the flip
task soak_commit();
  if ($urandom_range(2) == 0) stall_left = $urandom_range(200, 20);
  soak_issue(cmd_commit());
  if ($urandom_range(3) == 0) soak_issue(cmd_commit());
endtask

function cza_tuple_cfg_t soak_shape();
  cza_tuple_cfg_t shape;
  shape.src_len = 8'($urandom_range(128));
  shape.dst_len = 8'($urandom_range(128));
  shape.src_port_len = 5'($urandom_range(16));
  shape.dst_port_len = 5'($urandom_range(16));
  shape.protocol_match = $urandom_range(1);
  return shape;
endfunction

// tuple emptied and given a new shape
task soak_redefine();
  ref_tuple_rule_t victims[$];
  tb_command command;
  int unsigned tuple;
  tuple = $urandom_range(TUPLES - 1);
  foreach (model.tuple_rules[i]) begin
    if (model.tuple_rules[i].tuple == tuple && model.tuple_rules[i].valid[model.next_generation()])
      victims.push_back(model.tuple_rules[i]);
  end
  foreach (victims[i]) soak_issue(cmd_delete(victims[i].tuple, key_for_rule(victims[i]), victims[i].rule_id));
  if ($urandom_range(3) != 0) soak_issue(cmd_commit());
  command = cmd_set_tuple(tuple, soak_shape());
  soak_issue(command);
  soak_drain();
  if (command.status == STATUS_OK) soak_redefined++;
  for (int n = 0; n < 4; n++) soak_add_in(tuple, n == 0);
endtask

function tb_command soak_wrong_length(logic [7:0] opcode, int unsigned low, int unsigned high);
  int unsigned expected;
  int unsigned length;
  case (opcode)
    OPCODE_ADD, OPCODE_DELETE: expected = 12;
    OPCODE_ADD_TERNARY: expected = 22;
    OPCODE_DELETE_TERNARY, OPCODE_SET_TUPLE: expected = 2;
    OPCODE_SET_DEFAULT: expected = 1;
    default: expected = 0;
  endcase
  do length = $urandom_range(high, low);
  while (length == expected);
  return cmd_raw(opcode, length, length);
endfunction

task soak_malformed();
  tb_command command;
  cza_tuple_cfg_t shape;
  logic [7:0] opcode;
  int unsigned words;
  opcode = 8'($urandom_range(8, 1));
  case ($urandom_range(8))
    0: soak_issue(cmd_raw(($urandom_range(3) == 0) ? 8'h00 : 8'($urandom_range(255, 9)), 0, 0));
    1: begin
      words = $urandom_range(22);
      soak_issue(cmd_raw(8'($urandom_range(255, 9)), words, words));
    end
    2: soak_issue(soak_wrong_length(opcode, 0, 22));
    // over-long header
    3: soak_issue(soak_wrong_length(opcode, 23, 30));
    4: begin
      case ($urandom_range(3))
        0: soak_issue(cmd_add($urandom_range(TUPLES - 1), random_key(8), soak_prio(), ACTION_RESERVED, soak_rule_id()));
        1: soak_issue(cmd_set_default(12'($urandom_range(7)), ACTION_RESERVED));
        2: begin
          shape = soak_shape();
          if ($urandom_range(1)) shape.src_len = 8'($urandom_range(255, 129));
          else shape.dst_port_len = 5'($urandom_range(31, 17));
          soak_issue(cmd_set_tuple($urandom_range(TUPLES - 1), shape));
        end
        default: begin
          if (TUPLES < 32) soak_issue(cmd_add($urandom_range(31, TUPLES), random_key(8), soak_prio(), ACTION_ALLOW,
                                              soak_rule_id()));
          else if (CAM_ENTRIES < 64) soak_issue(cmd_delete_ternary($urandom_range(63, CAM_ENTRIES), 20'd1));
          else soak_issue(cmd_add_ternary(random_key(8), '0, soak_prio(), ACTION_RESERVED, soak_rule_id()));
        end
      endcase
    end
    // cut short by the next header
    5, 6: begin
      case ($urandom_range(4))
        0: command = cmd_add($urandom_range(TUPLES - 1), random_key(8), soak_prio(), ACTION_ALLOW, soak_rule_id());
        1: command = cmd_add_ternary(random_key(8), random_key(8), soak_prio(), ACTION_ALLOW, soak_rule_id());
        2: command = cmd_delete($urandom_range(TUPLES - 1), random_key(8), soak_rule_id());
        3: command = cmd_set_tuple($urandom_range(TUPLES - 1), soak_shape());
        default: command = cmd_set_default(12'($urandom_range(7)), ACTION_ALLOW);
      endcase
      words = $urandom_range(command.length - 1);
      while (command.payload.size() > words) void'(command.payload.pop_back());
      command.expect_status = int'(STATUS_ABORTED);
      soak_room(words + 1);
      cmd_write(command);
      if (command.bus_errors != 0) tb_error($sformatf("command tag %0d: %0d writes refused", command.tag, command.bus_errors));
      outstanding.push_back(command);
      soak_short_open = 1'b1;
      if ($urandom_range(1)) soak_issue(cmd_status());
      else soak_add_random();
    end
    // stray payload words
    7: begin
      if (!soak_short_open) begin
        words = $urandom_range(3, 1);
        soak_room(words);
        for (int n = 0; n < int'(words); n++) reg_write(REG_CMD_DATA, $urandom());
        cmd_free_estimate = (cmd_free_estimate > words) ? cmd_free_estimate - words : 0;
        soak_stray = 1'b1;
      end
    end
    default: soak_issue(soak_wrong_length(($urandom_range(1) == 0) ? OPCODE_COMMIT : OPCODE_STATUS, 1, 3));
  endcase
endtask

// register checks with every response read and cleanup done
task soak_quiet(string when);
  logic [31:0] state;
  int unsigned polls;
  soak_drain();
  polls = 0;
  do begin
    reg_read(REG_STATE, state);
    if (++polls > 20000) tb_fail($sformatf("%s: cleanup did not finish, STATE 0x%08h", when, state));
  end while (state[2]);
  repeat (4) @(posedge vif.clk);
  reg_read(REG_STATE, state);
  if (state[3:0] != {2'b00, model.generation, 1'b0})
    tb_error($sformatf("%s: STATE 0x%08h, expected generation %0d and idle", when, state, model.generation));
  reg_expect(REG_TABLE_USED, "TABLE_USED", model.table_entries(), when);
  reg_expect(REG_CAM_USED, "CAM_USED", model.cam_entries(), when);
  reg_expect(REG_TOUCHED_USED, "TOUCHED_USED", touched, when);
  reg_expect(REG_RSP_LEVEL, "RSP_LEVEL", 0, when);
  reg_expect(REG_CMD_FREE, "CMD_FREE", CFG.cmd_fifo_words, when);
  reg_expect(REG_COMMANDS, "COMMANDS", soak_responses, when);
  reg_expect(REG_ERRORS, "ERRORS", soak_failed, when);
  reg_expect(REG_STICKY, "STICKY", soak_stray ? 32'h2 : 32'h0, when);
  if (soak_stray) reg_write(REG_STICKY, 32'h2);
  soak_stray = 1'b0;
  cmd_free_estimate = CFG.cmd_fifo_words;
  soak_quiet_checks++;
endtask

task soak_load(int unsigned rules);
  for (int unsigned n = 0; n < rules; n++) begin
    if (n % 2 == 0) soak_add_hot(1'b0);
    else soak_add_random();
  end
  soak_issue(cmd_commit());
  for (int unsigned n = 0; n < rules / 4; n++) soak_add_hot(n % 3 == 0);
  soak_issue(cmd_commit());
  soak_quiet("after the load");
endtask

// E sits with a free alternate in a full bucket whose pair with another full bucket takes K, so adding K moves E
task soak_force_move(int unsigned tuple);
  int unsigned x;
  int unsigned l1;
  int unsigned l3;
  int unsigned r;
  int unsigned r1;
  int unsigned r2;
  cza_key_t e_key;
  logic [19:0] e_rule;
  hitless_reserve_model();
  x = hitless_free_bucket(1'b0);
  l1 = hitless_free_bucket(1'b0);
  l3 = hitless_free_bucket(1'b0);
  r = hitless_free_bucket(1'b1);
  r1 = hitless_free_bucket(1'b1);
  r2 = hitless_free_bucket(1'b1);
  e_key = hitless_pair_key(tuple, x, r1, 12'd2, no_goals);
  e_rule = soak_rule_id();
  soak_issue(cmd_add(tuple, e_key, 16'd800, ACTION_LOG, e_rule));
  for (int n = 0; n < 4; n++)
    soak_issue(cmd_add(tuple, hitless_pair_key(tuple, l3, r2, 12'(n), no_goals), 16'd100, ACTION_DENY, soak_rule_id()));
  soak_issue(cmd_add(tuple, hitless_pair_key(tuple, x, r2, 12'd3, no_goals), 16'd100, ACTION_DENY, soak_rule_id()));
  for (int n = 0; n < 4; n++)
    soak_issue(cmd_add(tuple, hitless_pair_key(tuple, l1, r, 12'(n), no_goals), 16'd100, ACTION_DENY, soak_rule_id()));
  soak_issue(cmd_commit());
  soak_issue(cmd_add(tuple, hitless_pair_key(tuple, x, r, 12'd6, no_goals), 16'd300, ACTION_ALLOW, soak_rule_id()));
  soak_pool_push(hitless_key_of(tuple, e_key));
  soak_issue(cmd_delete(tuple, e_key, e_rule));
  soak_drain();
endtask

// reset in an open transaction, sometimes in cleanup
task soak_reset();
  tb_command command;
  logic [31:0] state;
  int unsigned words;
  bit in_cleanup;
  for (int n = 0; n < 3; n++) soak_add_random();
  soak_add_hot(1'b0);
  in_cleanup = $urandom_range(1);
  if (in_cleanup) begin
    stall_left = 100;
    soak_issue(cmd_commit());
    soak_drain();
  end
  command = cmd_add($urandom_range(TUPLES - 1), random_key(8), soak_prio(), ACTION_ALLOW, soak_rule_id());
  words = $urandom_range(10, 1);
  soak_room(words + 1);
  reg_write(REG_CMD_HEADER, {command.tag, 8'(command.length), command.opcode});
  for (int n = 0; n < int'(words); n++) reg_write(REG_CMD_DATA, command.payload[n]);
  repeat ($urandom_range(30)) @(posedge vif.clk);
  reg_read(REG_STATE, state);

  #0.3;
  vif.rst_n = 1'b0;
  soak_stream_on = 1'b0;
  vif.key_valid = 1'b0;
  vif.aw_valid = 1'b0;
  vif.w_valid = 1'b0;
  vif.ar_valid = 1'b0;
  $display("[%0d] reset with %0d keys in flight, %0d commands outstanding, STATE 0x%08h", cycle, accepted - emitted,
           outstanding.size(), state);
  repeat (3) @(posedge vif.clk);
  while (soak_stream_running) @(posedge vif.clk);
  sb_clear();
  model.reset();
  cmd_free_estimate = 0;
  soak_short_open = 1'b0;
  soak_stray = 1'b0;
  soak_responses = 0;
  soak_failed = 0;
  soak_hits = 0;
  soak_hot_mask.delete();
  soak_resets++;
  @(negedge vif.clk);
  vif.rst_n = 1'b1;
  do reg_read(REG_STATE, state);
  while (state[0]);

  // rest of the cut command
  for (int n = int'(words); n < 12; n++) reg_write(REG_CMD_DATA, command.payload[n]);
  soak_stray = 1'b1;
  reg_expect(REG_KEYS, "KEYS", 0, "after reset");
  soak_quiet("after reset");
  soak_stream_start();
  soak_set_tuples();
  soak_load(24);
endtask

task test_soak();
  int unsigned steps;
  int unsigned reset_at[$];
  int unsigned pick;
  string summary;
  cza_status_e status;

  if (!$value$plusargs("STEPS=%d", steps)) steps = 100;
  soak_trace = $test$plusargs("SOAK_TRACE");
  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 1000 * longint'(steps) + 100000;
  reset_at.push_back($urandom_range(3 * steps / 4, steps / 4));

  tb_start();
  fork
    soak_watch();
  join_none
  soak_set_tuples();
  // Full left buckets still find chains when the right half has more crowded buckets.
  for (int n = 0; n < 2; n++) soak_hot_left.push_back(hitless_free_bucket(1'b0));
  for (int n = 0; n < 5; n++) soak_hot_right.push_back(hitless_free_bucket(1'b1));
  for (int unsigned t = 0; t < TUPLES && soak_hot_tuples.size() < 3; t++) begin
    if (hitless_free_bits(t) >= 64) soak_hot_tuples.push_back(t);
  end
  if (soak_hot_tuples.size() == 0) tb_fail("no tuple wide enough for bucket keys");
  for (int n = 0; n < 100; n++) stream_pool.push_back(random_key(8));
  ready_percent = 85;
  stall_percent = 3;
  soak_stream_start();
  soak_load(40);
  if (CFG.rows >= 128) soak_force_move(soak_hot_tuples[0]);

  for (int unsigned step = 0; step < steps; step++) begin
    if (step % 40 == 0) begin
      soak_window = $urandom_range(6, 1);
      soak_idle_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(50, 5);
      ready_percent = ($urandom_range(2) == 0) ? 100 : $urandom_range(95, 40);
    end
    if (step inside {reset_at}) soak_reset();

    // small touched lists commit more often
    if (touched + outstanding.size() + 2 >= CFG.touched_records && $urandom_range(1)) soak_commit();
    pick = $urandom_range(999);
    if (pick < 140) soak_add_random();
    else if (pick < 360) soak_add_hot(1'b0);
    else if (pick < 410) soak_add_hot(1'b1);
    else if (pick < 470) soak_add_ternary();
    else if (pick < 650) soak_delete();
    else if (pick < 670) soak_delete_absent();
    else if (pick < 720) soak_delete_ternary();
    else if (pick < 760) soak_issue(cmd_set_default(12'($urandom_range(7)), soak_action()));
    else if (pick < 840) soak_commit();
    else if (pick < 860) soak_issue(cmd_status());
    else if (pick < 930) soak_malformed();
    else if (pick < 960) soak_redefine();
    else if (pick < 970) soak_quiet($sformatf("step %0d", step));
    else if (pick < 980) soak_issue(cmd_set_tuple($urandom_range(TUPLES - 1), soak_shape()));
    else soak_delete();
  end

  soak_issue(cmd_commit());
  soak_quiet("at the end");
  repeat (200) @(posedge vif.clk);
  soak_stream_stop();
  stall_percent = 0;
  stall_left = 0;
  ready_percent = 100;
  wait_results();
  if (checked != accepted) tb_error($sformatf("%0d of %0d keys checked", checked, accepted));
  reg_expect(REG_KEYS, "KEYS", accepted, "at the end");
  reg_expect(REG_RESULTS, "RESULTS", emitted, "at the end");
  reg_expect(REG_HITS, "HITS", soak_hits, "at the end");

  summary = "";
  foreach (soak_status_count[s]) begin
    status = cza_status_e'(s);
    summary = {summary, $sformatf(" %s=%0d", status.name(), soak_status_count[s])};
  end
  $display("responses:%s", summary);
  $display("FIGURE soak_keys=%0d since the last reset, hits %0d", checked, soak_hits);
  $display("FIGURE soak_commits=%0d resets=%0d quiet_checks=%0d redefined_tuples=%0d", soak_commits, soak_resets,
           soak_quiet_checks, soak_redefined);
  $display("FIGURE soak_slots_of_committed_rules_taken=%0d table_deletes=%0d of moved entries %0d, tuple rules placed in the CAM %0d", soak_moves,
           soak_table_deletes, soak_moved_deletes, soak_cam_adds);
  if (soak_moved_deletes == 0) tb_error("no delete met an entry that relocation had moved");
  if (soak_resets != 1) tb_error($sformatf("%0d resets instead of 1", soak_resets));
endtask
