// bloom bits that the test expects set, by tuple * words + word
logic [63:0] saturation_bits[int unsigned];

function void saturation_mark(int unsigned tuple, cza_key_t value, bit set);
  ref_bloom_t index;
  int unsigned slot;
  index = ref_bloom(hitless_hash_a(tuple, value), CFG.bloom_words);
  slot = tuple * CFG.bloom_words + index.word;
  if (!saturation_bits.exists(slot)) saturation_bits[slot] = '0;
  for (int p = 0; p < 3; p++) saturation_bits[slot][index.position[p]] = set;
endfunction

// two bucket reads for every tuple whose three bits are set
function int unsigned saturation_probes(cza_key_t keys[$]);
  ref_bloom_t index;
  int unsigned slot;
  int unsigned probes;
  probes = 0;
  foreach (keys[k]) begin
    for (int unsigned t = 0; t < TUPLES; t++) begin
      index = ref_bloom(hitless_hash_a(t, keys[k]), CFG.bloom_words);
      slot = t * CFG.bloom_words + index.word;
      if (saturation_bits.exists(slot) && saturation_bits[slot][index.position[0]] &&
          saturation_bits[slot][index.position[1]] && saturation_bits[slot][index.position[2]])
        probes += 2;
    end
  end
  return probes;
endfunction

task saturation_probe_check(string label, cza_key_t keys[$]);
  logic [31:0] earlier;
  logic [31:0] later;
  int unsigned expected;
  expected = saturation_probes(keys);
  reg_read(REG_PROBES, earlier);
  send_keys(keys, 10, 3);
  wait_results();
  reg_read(REG_PROBES, later);
  $display("[%0d] %s: %0d probes, expected %0d", cycle, label, later - earlier, expected);
  if (later - earlier != expected) tb_error($sformatf("%s: %0d probes, expected %0d", label, later - earlier, expected));
  if (checked != accepted) tb_error($sformatf("%s: %0d of %0d keys checked", label, checked, accepted));
endtask

task test_saturated_counter();
  localparam int unsigned SHARED_RULES = 17;
  hitless_goal_t goals[$];
  hitless_goal_t goal;
  cza_key_t found;
  cza_key_t rule_keys[$];
  logic [19:0] rule_ids[$];
  cza_key_t keys[$];
  cza_key_t control_key;
  logic [19:0] control_rule;
  int unsigned control_tuple;
  int unsigned tuple;
  tb_command command;

  tb_start();
  set_tuples(TUPLES);
  saturation_bits.delete();
  tuple = hitless_wide_tuple(64);
  do control_tuple = $urandom_range(TUPLES - 1); while (control_tuple == tuple);

  // keys of one tuple that share all of hash A, so each add counts up the same three counters
  goal.tuple = tuple;
  goal.care = 52'h3f_ffff;
  goal.want = 52'(hitless_hash_a(tuple, random_key(4)));
  goals.push_back(goal);
  for (int n = 0; n < SHARED_RULES + 8; n++) begin
    if (!hitless_solve(goals, random_key(4), found)) tb_fail("no key with the shared hash A");
    if (n < SHARED_RULES) rule_keys.push_back(found);
    else keys.push_back(found);
  end
  control_key = random_key(4);
  control_rule = 20'(hitless_rule_id());
  keys.push_back(control_key);
  saturation_probe_check("empty filter", keys);

  // more adds than a counter can count
  for (int n = 0; n < SHARED_RULES; n++) begin
    rule_ids.push_back(20'(hitless_rule_id()));
    command = cmd_add(tuple, rule_keys[n], 16'($urandom_range(999, 1)), cza_action_e'($urandom_range(2)), rule_ids[n]);
    cmd_expect(command, STATUS_OK);
    if (command.result[31]) tb_error($sformatf("shared rule %0d placed in the CAM", n));
    saturation_mark(tuple, rule_keys[n], 1'b1);
  end
  cmd_expect(cmd_add(control_tuple, control_key, 16'd500, ACTION_LOG, control_rule), STATUS_OK);
  saturation_mark(control_tuple, control_key, 1'b1);
  commit_run();
  status_run();
  foreach (rule_keys[n]) keys.push_back(rule_keys[n]);
  saturation_probe_check("shared rules added", keys);

  // the saturated counters are never decremented, so their bits stay set; the control rule's
  // bits clear
  foreach (rule_keys[n]) cmd_expect(cmd_delete(tuple, rule_keys[n], rule_ids[n]), STATUS_OK);
  cmd_expect(cmd_delete(control_tuple, control_key, control_rule), STATUS_OK);
  saturation_mark(control_tuple, control_key, 1'b0);
  commit_run();
  status_run();
  if (model.table_entries() != 0) tb_error($sformatf("%0d table entries left", model.table_entries()));
  saturation_probe_check("shared rules deleted", keys);

  // a new rule of the shared word counts from the saturated value and leaves it set
  rule_ids[0] = 20'(hitless_rule_id());
  cmd_expect(cmd_add(tuple, rule_keys[0], 16'd42, ACTION_ALLOW, rule_ids[0]), STATUS_OK);
  commit_run();
  status_run();
  saturation_probe_check("one rule added again", keys);
  cmd_expect(cmd_delete(tuple, rule_keys[0], rule_ids[0]), STATUS_OK);
  commit_run();
  status_run();
  saturation_probe_check("deleted again", keys);
endtask
