int unsigned collision_tuple;
int unsigned collision_dead_left;
int unsigned collision_dead_right;

// every table rule of the test, with the location its delete must answer
cza_key_t collision_keys[$];
logic [19:0] collision_rules[$];
logic [31:0] collision_where[$];
cza_key_t collision_none[$];

function logic [31:0] collision_slot(int unsigned bucket, bit slot);
  return 32'(hitless_location(bucket, slot));
endfunction

function logic [31:0] collision_cam(int unsigned index);
  return 32'h8000_0000 | 32'(index);
endfunction

function bit collision_left(int unsigned bucket);
  return bucket / CFG.rows < BANKS / 2;
endfunction

task collision_add(int unsigned left, int unsigned right, string label, logic [31:0] expected,
                   logic [31:0] final_location);
  tb_command command;
  cza_key_t value;
  logic [19:0] rule_id;
  value = hitless_pair_key(collision_tuple, left, right, 12'($urandom_range(15)), no_goals);
  rule_id = 20'(hitless_rule_id());
  command = cmd_add(collision_tuple, value, 16'($urandom_range(999, 1)), cza_action_e'($urandom_range(2)), rule_id);
  cmd_run(command);
  if (command.status != STATUS_OK || command.result != expected)
    tb_error($sformatf("%s: add answered status %0d result 0x%08h, expected 0x%08h", label, command.status,
                       command.result, expected));
  collision_keys.push_back(value);
  collision_rules.push_back(rule_id);
  collision_where.push_back(final_location);
endtask

// a rule that can only sit in the given bucket, because its other bucket is the full pair
task collision_filler(int unsigned bucket, bit slot, string label);
  if (collision_left(bucket))
    collision_add(bucket, collision_dead_right, label, collision_slot(bucket, slot), collision_slot(bucket, slot));
  else
    collision_add(collision_dead_left, bucket, label, collision_slot(bucket, slot), collision_slot(bucket, slot));
endtask

task collision_counts(string label);
  logic [31:0] table_used;
  logic [31:0] cam_used;
  logic [31:0] touched_used;
  reg_read(REG_TABLE_USED, table_used);
  reg_read(REG_CAM_USED, cam_used);
  reg_read(REG_TOUCHED_USED, touched_used);
  if (table_used != model.table_entries() || cam_used != model.cam_entries() || touched_used != touched)
    tb_error($sformatf("%s: TABLE_USED %0d CAM_USED %0d TOUCHED_USED %0d, expected %0d %0d %0d", label, table_used,
                       cam_used, touched_used, model.table_entries(), model.cam_entries(), touched));
endtask

// the status command waits for cleanup
task collision_commit();
  commit_run();
  status_run();
endtask

task collision_lookups(cza_key_t extra[$]);
  cza_key_t keys[$];
  foreach (model.tuple_rules[i]) keys.push_back(key_for_rule(model.tuple_rules[i]));
  foreach (model.ternary_rules[i]) keys.push_back(model.ternary_rules[i].value);
  foreach (extra[i]) keys.push_back(extra[i]);
  for (int i = 0; i < 32; i++) keys.push_back(random_key());
  keys.shuffle();
  send_keys(keys, 10, 3);
  wait_results();
  if (checked != accepted) tb_error($sformatf("%0d of %0d keys checked", checked, accepted));
endtask

// every bucket of the chain holds one chain entry and one filler, and the far bucket keeps a free
// slot. Entry i can move only from bucket i to bucket i+1, so the only chain has exactly this length.
task collision_chain(int unsigned length, int unsigned depth, ref int unsigned cam_next, input bit committed = 1'b1);
  int unsigned chain[$];
  int unsigned left;
  int unsigned right;
  bit moves;
  logic [31:0] target;
  logic [31:0] moved;
  string label;

  moves = committed && length <= depth;
  for (int unsigned i = 0; i <= length; i++) chain.push_back(hitless_free_bucket(i % 2 == 1));

  // filled from the far end, so each entry's own bucket is the emptier of its two
  collision_filler(chain[length], 1'b0, $sformatf("chain %0d far filler", length));
  for (int i = int'(length) - 1; i >= 0; i--) begin
    label = $sformatf("chain %0d entry %0d", length, i);
    left = (i % 2 == 0) ? chain[i] : chain[i+1];
    right = (i % 2 == 0) ? chain[i+1] : chain[i];
    moved = collision_slot(chain[i+1], (i + 1 == int'(length)) ? 1'b1 : 1'b0);
    collision_add(left, right, label, collision_slot(chain[i], 1'b0), moves ? moved : collision_slot(chain[i], 1'b0));
    collision_filler(chain[i], 1'b1, {label, " filler"});
  end
  if (committed) collision_commit();
  collision_counts($sformatf("chain %0d filled", length));

  // both buckets of the new rule are full
  target = moves ? collision_slot(chain[0], 1'b0) : collision_cam(cam_next);
  collision_add(chain[0], collision_dead_right, $sformatf("relocation over %0d moves", length), target, target);
  if (!moves) cam_next++;
  label = committed ? "committed" : "staged";
  $display("[%0d] chain of %0d moves, %s: new rule placed at 0x%08h", cycle, length, label, target);
  collision_counts($sformatf("chain %0d placed", length));
  collision_commit();
  collision_counts($sformatf("chain %0d committed", length));
  collision_lookups(collision_none);
endtask

task test_collisions();
  logic [31:0] config0;
  logic [31:0] used_before[3];
  logic [31:0] used_after[3];
  int unsigned depth;
  int unsigned cam_next;
  cza_key_t nearby[$];
  probe_counts_t probes_before;
  probe_counts_t probes_after;
  tb_command command;

  tb_start();
  probes_start();
  set_tuples(TUPLES);
  depth = CFG.relocation_depth;
  reg_read(REG_CONFIG0, config0);
  if (config0[31:24] != 8'(depth))
    tb_error($sformatf("CONFIG0 gives relocation depth %0d, built with %0d", config0[31:24], depth));
  reserved_buckets.delete();
  collision_tuple = hitless_wide_tuple(64);
  collision_dead_left = hitless_free_bucket(1'b0);
  collision_dead_right = hitless_free_bucket(1'b1);
  $display("tuple %0d, relocation depth %0d, full pair %0d and %0d", collision_tuple, depth, collision_dead_left,
           collision_dead_right);

  // a closed pair of buckets: every entry's alternate is the other, full, bucket
  collision_add(collision_dead_left, collision_dead_right, "both empty, left bucket",
                collision_slot(collision_dead_left, 1'b0), collision_slot(collision_dead_left, 1'b0));
  collision_add(collision_dead_left, collision_dead_right, "left fuller, right bucket",
                collision_slot(collision_dead_right, 1'b0), collision_slot(collision_dead_right, 1'b0));
  collision_add(collision_dead_left, collision_dead_right, "tie, left bucket",
                collision_slot(collision_dead_left, 1'b1), collision_slot(collision_dead_left, 1'b1));
  collision_add(collision_dead_left, collision_dead_right, "left full, right bucket",
                collision_slot(collision_dead_right, 1'b1), collision_slot(collision_dead_right, 1'b1));
  collision_commit();
  collision_counts("full pair");

  // every depth the build supports, then one more, which overflows into the CAM
  cam_next = 0;
  for (int unsigned length = 1; length <= depth + 1; length++) collision_chain(length, depth, cam_next);

  // entries staged in the open transaction are never moved
  collision_chain(1, depth, cam_next, 1'b0);

  collision_add(collision_dead_left, collision_dead_right, "no chain, CAM", collision_cam(cam_next),
                collision_cam(cam_next));
  cam_next++;
  while (cam_next < CAM_ENTRIES) begin
    command = cmd_add_ternary(random_key(), '1, 16'($urandom_range(999, 1)), ACTION_LOG, 20'(hitless_rule_id()));
    cmd_run(command);
    if (command.status != STATUS_OK || command.result != 32'(cam_next))
      tb_error($sformatf("add ternary answered status %0d result 0x%08h, expected index %0d", command.status,
                         command.result, cam_next));
    cam_next++;
  end
  collision_commit();
  collision_counts("CAM full");

  // CAM full: nothing may change
  for (int n = 0; n < 4; n++) nearby.push_back(hitless_pair_key(collision_tuple, collision_dead_left,
                                                               collision_dead_right, 12'(n), no_goals));
  nearby.push_back(key_for_rule(model.tuple_rules[0]));
  reg_read(REG_TABLE_USED, used_before[0]);
  reg_read(REG_CAM_USED, used_before[1]);
  reg_read(REG_TOUCHED_USED, used_before[2]);
  probe_counts_keys(nearby, probes_before);
  cmd_expect(cmd_add(collision_tuple, nearby[0], 16'd900, ACTION_ALLOW, 20'(hitless_rule_id())), STATUS_FULL);
  cmd_expect(cmd_add(collision_tuple, nearby[1], 16'd900, ACTION_ALLOW, 20'(hitless_rule_id())), STATUS_FULL);
  cmd_expect(cmd_add_ternary(random_key(), '1, 16'd900, ACTION_ALLOW, 20'(hitless_rule_id())), STATUS_FULL);
  reg_read(REG_TABLE_USED, used_after[0]);
  reg_read(REG_CAM_USED, used_after[1]);
  reg_read(REG_TOUCHED_USED, used_after[2]);
  if (used_after != used_before)
    tb_error($sformatf("after FULL: TABLE_USED %0d CAM_USED %0d TOUCHED_USED %0d, before %0d %0d %0d", used_after[0],
                       used_after[1], used_after[2], used_before[0], used_before[1], used_before[2]));
  probe_counts_keys(nearby, probes_after);
  $display("probes of the keys nearby the full pair: %0d before, %0d after", probes_before.probes, probes_after.probes);
  if (probes_after.probes != probes_before.probes)
    tb_error($sformatf("keys nearby the full pair sent %0d probes after FULL, %0d before", probes_after.probes,
                       probes_before.probes));
  collision_lookups(nearby);
  collision_commit();
  collision_counts("FULL committed");
  collision_lookups(nearby);

  // deletes answer where relocation left each entry
  foreach (collision_keys[i]) begin
    command = cmd_delete(collision_tuple, collision_keys[i], collision_rules[i]);
    cmd_run(command);
    if (command.status != STATUS_OK || command.result != collision_where[i])
      tb_error($sformatf("delete of rule %0d answered status %0d result 0x%08h, expected 0x%08h", collision_rules[i],
                         command.status, command.result, collision_where[i]));
  end
  collision_commit();
  collision_counts("deleted");
  if (model.table_entries() != 0) tb_error($sformatf("%0d table entries left", model.table_entries()));
  collision_lookups(nearby);
endtask
