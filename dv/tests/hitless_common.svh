typedef struct {
  int unsigned tuple;
  logic [51:0] care;
  logic [51:0] want;
} hitless_goal_t;

bit stream_on = 1'b0;
bit stream_running = 1'b0;
cza_key_t stream_pool[$];
int unsigned next_rule = 500000;
bit reserved_buckets[int unsigned];
hitless_goal_t no_goals[$];

// own record of every handshake, independent of the scoreboard
bit observe_on = 1'b0;
int unsigned observed_accepted = 0;
int unsigned accepted_at_emit[$];
logic [11:0] observed_set[$];
cza_result_t observed_result[$];

function int unsigned hitless_rule_id();
  return next_rule++;
endfunction

function int unsigned hitless_free_bits(int unsigned tuple);
  logic [309:0] mask;
  mask = model.tuple_mask[tuple];
  return $countones(mask[295:0]);
endfunction

function int unsigned hitless_wide_tuple(int unsigned min_bits);
  int unsigned tuple;
  for (int attempt = 0; attempt < 1000; attempt++) begin
    tuple = $urandom_range(TUPLES - 1);
    if (hitless_free_bits(tuple) >= min_bits) return tuple;
  end
  tb_error($sformatf("no tuple with %0d free key bits", min_bits));
  return 0;
endfunction

// hash bits that select a bucket; the bank within a half is the top bits of the select field
function hitless_goal_t hitless_bucket_goal(int unsigned tuple, int unsigned bank, int unsigned row,
                                            bit with_row = 1'b1);
  hitless_goal_t goal;
  int unsigned half;
  int unsigned half_bits;
  int unsigned row_bits;
  int unsigned select;
  int unsigned select_top;
  int unsigned row_low;
  bit right;
  half = BANKS / 2;
  half_bits = $clog2(half);
  row_bits = $clog2(CFG.rows);
  right = bank >= half;
  select = right ? bank - half : bank;
  select_top = right ? 22 + 20 : 22 + 5;
  row_low = right ? 22 + 21 : 22 + 6;
  goal.tuple = tuple;
  goal.care = '0;
  goal.want = '0;
  for (int k = 0; k < int'(half_bits); k++) begin
    goal.care[select_top-k] = 1'b1;
    goal.want[select_top-k] = select[half_bits-1-k];
  end
  if (with_row) begin
    for (int k = 0; k < int'(row_bits); k++) begin
      goal.care[row_low+k] = 1'b1;
      goal.want[row_low+k] = row[k];
    end
  end
  return goal;
endfunction

// same Bloom word and same first bit position as a given hash A
function hitless_goal_t hitless_bloom_goal(int unsigned tuple, logic [21:0] hash_a);
  hitless_goal_t goal;
  goal.tuple = tuple;
  goal.care = '0;
  goal.want = '0;
  for (int k = 0; k < $clog2(CFG.bloom_words); k++) goal.care[k] = 1'b1;
  goal.care[12:7] = '1;
  goal.want[21:0] = hash_a;
  goal.want &= goal.care;
  return goal;
endfunction

// H3 is affine in the key bits, so a key meeting the goals is found by elimination over GF(2)
function bit hitless_solve(hitless_goal_t goals[$], cza_key_t base, output cza_key_t found);
  int unsigned row_goal[$];
  int unsigned row_bit[$];
  int unsigned rows;
  int unsigned pivots;
  logic [309:0] masks[$];
  ref_hash_t hashes[$];
  logic [1663:0] column;
  logic [1663:0] target;
  logic [309:0] combo;
  logic [309:0] delta;
  logic [1663:0] pivot_vector[];
  logic [309:0] pivot_combo[];
  bit pivot_used[];

  ref_h3_prepare();
  found = base;
  foreach (goals[g]) begin
    masks.push_back(model.tuple_mask[goals[g].tuple]);
    hashes.push_back(ref_hash(base & model.tuple_mask[goals[g].tuple], goals[g].tuple));
    for (int j = 0; j < 52; j++) begin
      if (goals[g].care[j]) begin
        row_goal.push_back(g);
        row_bit.push_back(j);
      end
    end
  end
  rows = row_goal.size();
  if (rows > 1664) return 1'b0;
  pivot_vector = new[rows];
  pivot_combo = new[rows];
  pivot_used = new[rows];
  target = '0;
  for (int unsigned r = 0; r < rows; r++) begin
    target[r] = goals[row_goal[r]].want[row_bit[r]] ^ hashes[row_goal[r]][row_bit[r]];
  end

  // set, direction and family stay as given
  pivots = 0;
  for (int i = 0; i < 296 && pivots < rows; i++) begin
    column = '0;
    for (int unsigned r = 0; r < rows; r++) begin
      column[r] = masks[row_goal[r]][i] & h3_matrix[i][row_bit[r]];
    end
    combo = '0;
    combo[i] = 1'b1;
    for (int unsigned r = 0; r < rows; r++) begin
      if (!column[r]) continue;
      if (pivot_used[r]) begin
        column ^= pivot_vector[r];
        combo ^= pivot_combo[r];
      end else begin
        pivot_used[r] = 1'b1;
        pivot_vector[r] = column;
        pivot_combo[r] = combo;
        pivots++;
        break;
      end
    end
  end

  delta = '0;
  for (int unsigned r = 0; r < rows; r++) begin
    if (!target[r]) continue;
    if (!pivot_used[r]) return 1'b0;
    target ^= pivot_vector[r];
    delta ^= pivot_combo[r];
  end
  found = cza_key_t'(310'(base) ^ delta);
  foreach (goals[g]) begin
    if (((ref_hash(found & model.tuple_mask[goals[g].tuple], goals[g].tuple) ^ goals[g].want) & goals[g].care) != '0) begin
      tb_error("key solver produced a key that misses its goal");
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

function ref_buckets_t hitless_buckets(int unsigned tuple, cza_key_t value);
  return ref_buckets(ref_hash_b(ref_hash(value & model.tuple_mask[tuple], tuple)), BANKS, CFG.rows);
endfunction

function logic [21:0] hitless_hash_a(int unsigned tuple, cza_key_t value);
  return ref_hash_a(ref_hash(value & model.tuple_mask[tuple], tuple));
endfunction

// a key of the tuple whose candidate buckets are exactly the two given
function cza_key_t hitless_pair_key(int unsigned tuple, int unsigned left, int unsigned right,
                                    logic [11:0] set_id, hitless_goal_t extra[$]);
  hitless_goal_t goals[$];
  cza_key_t base;
  cza_key_t found;
  ref_buckets_t pair;
  goals = extra;
  goals.push_back(hitless_bucket_goal(tuple, left / CFG.rows, left % CFG.rows));
  goals.push_back(hitless_bucket_goal(tuple, right / CFG.rows, right % CFG.rows));
  for (int attempt = 0; attempt < 8; attempt++) begin
    base = random_key(1);
    base.set_id = set_id;
    if (hitless_solve(goals, base, found)) begin
      pair = hitless_buckets(tuple, found);
      if (pair.left_bank * CFG.rows + pair.left_row != left || pair.right_bank * CFG.rows + pair.right_row != right)
        tb_error($sformatf("solved key has buckets %0d/%0d and %0d/%0d, wanted %0d and %0d", pair.left_bank,
                           pair.left_row, pair.right_bank, pair.right_row, left, right));
      return found;
    end
  end
  tb_error($sformatf("no key of tuple %0d for buckets %0d and %0d", tuple, left, right));
  return base;
endfunction

// buckets are numbered bank * rows + row, as the add response gives them
function void hitless_reserve_model();
  int unsigned location;
  foreach (model.tuple_rules[i]) begin
    location = model.tuple_rules[i].location;
    if (!model.tuple_rules[i].in_cam) reserved_buckets[(location >> 10) * CFG.rows + ((location >> 1) & 'h1ff)] = 1'b1;
  end
endfunction

function int unsigned hitless_free_bucket(bit right);
  int unsigned half;
  int unsigned bucket;
  half = BANKS / 2;
  do begin
    bucket = ((right ? half : 0) + $urandom_range(half - 1)) * CFG.rows + $urandom_range(CFG.rows - 1);
  end while (reserved_buckets.exists(bucket));
  reserved_buckets[bucket] = 1'b1;
  return bucket;
endfunction

function int unsigned hitless_location(int unsigned bucket, bit slot);
  return ((bucket / CFG.rows) << 10) | ((bucket % CFG.rows) << 1) | 32'(slot);
endfunction

function void hitless_expect_location(tb_command command, string label, int unsigned bucket, bit slot);
  if (command.status != STATUS_OK || command.result[31] || command.result[13:0] != 14'(hitless_location(bucket, slot)))
    tb_error($sformatf("%s: add answered status %0d result 0x%08h, expected bank %0d row %0d slot %0d", label,
                       command.status, command.result, bucket / CFG.rows, bucket % CFG.rows, slot));
endfunction

// base rule set in transactions that fit the touched list
task hitless_load(int unsigned rules, int unsigned sets);
  for (int unsigned i = 0; i < rules; i++) begin
    cmd_issue(cmd_add($urandom_range(TUPLES - 1), random_key(sets), 16'($urandom()), cza_action_e'($urandom_range(2)),
                      20'(i + 1)));
    if (outstanding.size() >= 4) rsp_collect();
    if (touched + outstanding.size() + 2 >= CFG.touched_records) begin
      rsp_drain();
      commit_run();
    end
  end
  rsp_drain();
  commit_run();
endtask

// X gets two committed entries whose alternate keeps one free slot, R two with no way out,
// so the returned key can only be placed by moving an entry out of X
task hitless_reloc_fill(int unsigned tuple, output cza_key_t target, output int unsigned target_left);
  int unsigned x;
  int unsigned r;
  int unsigned r1;
  int unsigned l1;
  tb_command fills[$];
  x = hitless_free_bucket(1'b0);
  l1 = hitless_free_bucket(1'b0);
  r = hitless_free_bucket(1'b1);
  r1 = hitless_free_bucket(1'b1);
  for (int n = 0; n < 3; n++) begin
    fills.push_back(cmd_add(tuple, hitless_pair_key(tuple, x, r1, 12'(n), no_goals), 16'($urandom()), ACTION_LOG,
                            20'(hitless_rule_id())));
  end
  for (int n = 0; n < 4; n++) begin
    fills.push_back(cmd_add(tuple, hitless_pair_key(tuple, l1, r, 12'(n), no_goals), 16'($urandom()), ACTION_LOG,
                            20'(hitless_rule_id())));
  end
  foreach (fills[i]) begin
    cmd_issue(fills[i]);
    if (outstanding.size() >= 4) rsp_collect();
  end
  rsp_drain();
  hitless_expect_location(fills[0], "fill X", x, 1'b0);
  hitless_expect_location(fills[1], "fill R1", r1, 1'b0);
  hitless_expect_location(fills[2], "fill X", x, 1'b1);
  hitless_expect_location(fills[3], "fill L1", l1, 1'b0);
  hitless_expect_location(fills[4], "fill R", r, 1'b0);
  hitless_expect_location(fills[5], "fill L1", l1, 1'b1);
  hitless_expect_location(fills[6], "fill R", r, 1'b1);
  target = hitless_pair_key(tuple, x, r, 12'($urandom_range(15)), no_goals);
  target_left = x;
endtask

// key_valid stays high; a new key is offered after every acceptance
task hitless_stream();
  stream_running = 1'b1;
  vif.key_valid <= 1'b1;
  vif.key <= stream_pool[$urandom_range(stream_pool.size() - 1)];
  while (stream_on) begin
    @(posedge vif.clk);
    if (!vif.rst_n) break;
    if (vif.key_ready) vif.key <= stream_pool[$urandom_range(stream_pool.size() - 1)];
  end
  vif.key_valid <= 1'b0;
  stream_running = 1'b0;
endtask

task hitless_stream_start();
  stream_on = 1'b1;
  fork
    hitless_stream();
  join_none
  @(posedge vif.clk);
  $display("[%0d] key stream started", cycle);
endtask

task hitless_stream_stop();
  stream_on = 1'b0;
  while (stream_running) @(posedge vif.clk);
endtask

task hitless_observe();
  forever begin
    @(posedge vif.clk);
    if (!observe_on) continue;
    if (vif.rst_n && vif.key_valid && vif.key_ready) begin
      observed_set.push_back(vif.key.set_id);
      observed_accepted++;
    end
    if (vif.rst_n && vif.result_valid && vif.result_ready) begin
      observed_result.push_back(vif.result);
      accepted_at_emit.push_back(observed_accepted);
    end
  end
endtask

task hitless_observe_start();
  observed_accepted = 0;
  accepted_at_emit.delete();
  observed_set.delete();
  observed_result.delete();
  observe_on = 1'b1;
  fork
    hitless_observe();
  join_none
endtask

task hitless_wait_cleanup(output longint unsigned done_cycle);
  logic [31:0] state;
  int unsigned polls;
  polls = 0;
  do begin
    reg_read(REG_STATE, state);
    if (++polls > 100000) begin
      tb_error("cleanup never finished");
      break;
    end
  end while (state[2]);
  done_cycle = cycle;
  $display("[%0d] cleanup done, %0d keys accepted", cycle, accepted);
endtask

task hitless_run_commit(output tb_command command);
  command = cmd_commit();
  cmd_issue(command);
  rsp_drain();
  if (command.status != STATUS_OK) tb_error($sformatf("commit answered %0d", command.status));
  $display("[%0d] commit answered, key count %0d", cycle, command.result);
endtask

task hitless_finish_stream(int unsigned tail_cycles = 300);
  repeat (tail_cycles) @(posedge vif.clk);
  hitless_stream_stop();
  wait_results();
  if (checked != accepted) tb_error($sformatf("%0d of %0d keys checked", checked, accepted));
  $display("keys %0d, hits %0d", checked, hits);
endtask

// committed layout for a forced move: E in X slot 0 with alternate R1 empty, A in X slot 1
// and R full, both with alternates that are full
typedef struct {
  int unsigned tuple;
  int unsigned x;
  int unsigned r;
  int unsigned r1;
  cza_key_t e_key;
  logic [19:0] e_rule;
} hitless_layout_t;

task hitless_move_layout(output hitless_layout_t layout);
  int unsigned l1;
  int unsigned l3;
  int unsigned r2;
  tb_command e_add;
  tb_command a_add;
  tb_command c_adds[$];
  tb_command b_adds[$];
  longint unsigned done_cycle;
  hitless_reserve_model();
  layout.tuple = hitless_wide_tuple(64);
  layout.x = hitless_free_bucket(1'b0);
  l1 = hitless_free_bucket(1'b0);
  l3 = hitless_free_bucket(1'b0);
  layout.r = hitless_free_bucket(1'b1);
  layout.r1 = hitless_free_bucket(1'b1);
  r2 = hitless_free_bucket(1'b1);
  layout.e_key = hitless_pair_key(layout.tuple, layout.x, layout.r1, 12'd2, no_goals);
  layout.e_rule = 20'(hitless_rule_id());
  e_add = cmd_add(layout.tuple, layout.e_key, 16'd800, ACTION_LOG, layout.e_rule);
  for (int n = 0; n < 4; n++) c_adds.push_back(cmd_add(layout.tuple, hitless_pair_key(layout.tuple, l3, r2, 12'(n), no_goals),
                                                       16'd100, ACTION_DENY, 20'(hitless_rule_id())));
  a_add = cmd_add(layout.tuple, hitless_pair_key(layout.tuple, layout.x, r2, 12'd3, no_goals), 16'd100, ACTION_DENY,
                  20'(hitless_rule_id()));
  for (int n = 0; n < 4; n++) b_adds.push_back(cmd_add(layout.tuple, hitless_pair_key(layout.tuple, l1, layout.r, 12'(n), no_goals),
                                                       16'd100, ACTION_DENY, 20'(hitless_rule_id())));
  cmd_run(e_add);
  foreach (c_adds[i]) cmd_run(c_adds[i]);
  cmd_run(a_add);
  foreach (b_adds[i]) cmd_run(b_adds[i]);
  hitless_expect_location(e_add, "E", layout.x, 1'b0);
  hitless_expect_location(c_adds[0], "C0", l3, 1'b0);
  hitless_expect_location(c_adds[1], "C1", r2, 1'b0);
  hitless_expect_location(c_adds[2], "C2", l3, 1'b1);
  hitless_expect_location(c_adds[3], "C3", r2, 1'b1);
  hitless_expect_location(a_add, "A", layout.x, 1'b1);
  hitless_expect_location(b_adds[0], "B0", l1, 1'b0);
  hitless_expect_location(b_adds[1], "B1", layout.r, 1'b0);
  hitless_expect_location(b_adds[2], "B2", l1, 1'b1);
  hitless_expect_location(b_adds[3], "B3", layout.r, 1'b1);
  commit_run();
  hitless_wait_cleanup(done_cycle);
endtask

function cza_key_t hitless_key_of(int unsigned tuple, cza_key_t value);
  return (random_key(8) & ~model.tuple_mask[tuple]) | (value & model.tuple_mask[tuple]);
endfunction

// one key whose buckets sit in banks 0 and B/2 in as many tuples as possible
function void hitless_bank_key(int unsigned wanted, logic [11:0] set_id, output cza_key_t target,
                               ref int unsigned chosen[$]);
  hitless_goal_t goals[$];
  hitless_goal_t trial[$];
  int unsigned order[$];
  cza_key_t base;
  cza_key_t found;
  base = random_key(1);
  base.set_id = set_id;
  target = base;
  chosen.delete();
  for (int unsigned t = 0; t < TUPLES; t++) order.push_back(t);
  order.shuffle();
  foreach (order[i]) begin
    if (chosen.size() >= wanted) break;
    trial = goals;
    trial.push_back(hitless_bucket_goal(order[i], 0, 0, 1'b0));
    trial.push_back(hitless_bucket_goal(order[i], BANKS / 2, 0, 1'b0));
    if (hitless_solve(trial, base, found)) begin
      goals = trial;
      target = found;
      chosen.push_back(order[i]);
    end
  end
endfunction

// throughput of a stream of one key: low while its tuples are positive, about one when none is
task hitless_probe_rate(cza_key_t value, int unsigned cycles, output real rate);
  stream_pool.delete();
  stream_pool.push_back(value);
  hitless_stream_start();
  measure_start();
  repeat (cycles) @(posedge vif.clk);
  rate = measure_stop();
  hitless_stream_stop();
  wait_results();
endtask
