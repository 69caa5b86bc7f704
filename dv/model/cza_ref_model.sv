package cza_ref_pkg;

  import cza_pkg::*;

  localparam int unsigned REF_KEY_BITS = 310;
  localparam int unsigned REF_CONSTANTS = 32;

  typedef logic [51:0] ref_hash_t;

  typedef struct {
    int unsigned left_bank;
    int unsigned left_row;
    int unsigned right_bank;
    int unsigned right_row;
  } ref_buckets_t;

  typedef struct {
    int unsigned word;
    int unsigned position[3];
  } ref_bloom_t;

  typedef struct {
    int unsigned tuple;
    cza_key_t mask;
    cza_key_t key;
    logic [15:0] prio;
    cza_action_e action;
    logic [19:0] rule_id;
    bit in_cam;
    int unsigned location;
    bit [1:0] valid;
  } ref_tuple_rule_t;

  typedef struct {
    cza_key_t value;
    cza_key_t mask;
    logic [15:0] prio;
    cza_action_e action;
    logic [19:0] rule_id;
    int unsigned index;
    bit [1:0] valid;
  } ref_ternary_rule_t;

  // h3 words from splitmix64
  ref_hash_t h3_matrix[REF_KEY_BITS];
  ref_hash_t h3_constants[REF_CONSTANTS];
  bit h3_ready = 1'b0;

  function automatic ref_hash_t ref_splitmix_word(int unsigned n);
    logic [63:0] s;
    logic [63:0] z;
    s = 64'h0123456789abcdef + 64'h9e3779b97f4a7c15 * 64'(n + 1);
    z = (s ^ (s >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    z = z ^ (z >> 31);
    return {z[61:32], z[21:0]};
  endfunction

  function automatic void ref_h3_prepare();
    if (h3_ready) return;
    for (int unsigned i = 0; i < REF_KEY_BITS; i++) h3_matrix[i] = ref_splitmix_word(i);
    for (int unsigned t = 0; t < REF_CONSTANTS; t++) h3_constants[t] = ref_splitmix_word(REF_KEY_BITS + t);
    h3_ready = 1'b1;
  endfunction

  function automatic ref_hash_t ref_hash(cza_key_t masked, int unsigned tuple);
    logic [REF_KEY_BITS-1:0] bits;
    ref_hash_t hash;
    ref_h3_prepare();
    bits = masked;
    hash = h3_constants[tuple];
    for (int unsigned i = 0; i < REF_KEY_BITS; i++) begin
      if (bits[i]) hash ^= h3_matrix[i];
    end
    return hash;
  endfunction

  function automatic logic [21:0] ref_hash_a(ref_hash_t hash);
    return hash[21:0];
  endfunction

  function automatic logic [29:0] ref_hash_b(ref_hash_t hash);
    return hash[51:22];
  endfunction

  // bloom word and bit positions
  function automatic ref_bloom_t ref_bloom(logic [21:0] a, int unsigned words);
    ref_bloom_t index;
    logic [5:0] base;
    logic [5:0] second;
    logic [5:0] third;
    index.word = int'(a[6:0]) % words;
    base = a[12:7];
    second = base ^ {a[17:13], 1'b1};
    third = base ^ {a[21:18], 2'b10};
    index.position[0] = int'(base);
    index.position[1] = int'(second);
    index.position[2] = int'(third);
    return index;
  endfunction

  // bucket pair
  function automatic ref_buckets_t ref_buckets(logic [29:0] b, int unsigned banks, int unsigned rows);
    ref_buckets_t pair;
    int unsigned half;
    half = banks / 2;
    pair.left_bank = (int'(b[5:0]) * half) >> 6;
    pair.left_row = int'(b[14:6]) % rows;
    pair.right_bank = half + ((int'(b[20:15]) * half) >> 6);
    pair.right_row = int'(b[29:21]) % rows;
    return pair;
  endfunction

  // tuple mask
  function automatic logic [127:0] ref_prefix(int unsigned length, int unsigned width);
    logic [127:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < width && i < length; i++) mask[width-1-i] = 1'b1;
    return mask;
  endfunction

  function automatic cza_key_t ref_tuple_mask(cza_tuple_cfg_t cfg);
    cza_key_t mask;
    mask = '0;
    mask.set_id = '1;
    mask.direction = 1'b1;
    mask.family = 1'b1;
    mask.src_addr = ref_prefix(int'(cfg.src_len), 128);
    mask.dst_addr = ref_prefix(int'(cfg.dst_len), 128);
    mask.protocol = cfg.protocol_match ? 8'hff : 8'h00;
    mask.src_port = 16'(ref_prefix(int'(cfg.src_port_len), 16));
    mask.dst_port = 16'(ref_prefix(int'(cfg.dst_port_len), 16));
    return mask;
  endfunction

  function automatic logic [35:0] ref_rank(cza_result_t result);
    return {result.prio, ~result.rule_id};
  endfunction

  function automatic string ref_self_test();
    ref_h3_prepare();
    if (h3_matrix[0] != 52'h55e8e01cfaa9d) return $sformatf("M[0] is %h", h3_matrix[0]);
    if (h3_constants[0] != 52'h2b9ec7af34054) return $sformatf("C[0] is %h", h3_constants[0]);
    return "";
  endfunction

  class cza_ref_model;

    int unsigned tuples;
    int unsigned default_sets;
    bit generation;
    cza_tuple_cfg_t tuple_cfg[REF_CONSTANTS];
    cza_key_t tuple_mask[REF_CONSTANTS];
    ref_tuple_rule_t tuple_rules[$];
    ref_ternary_rule_t ternary_rules[$];
    cza_action_e defaults[];

    function new(int unsigned tuple_count, int unsigned set_count);
      tuples = tuple_count;
      default_sets = set_count;
      defaults = new[2 * default_sets];
      reset();
    endfunction

    function void reset();
      generation = 1'b0;
      for (int t = 0; t < REF_CONSTANTS; t++) begin
        tuple_cfg[t] = '0;
        tuple_mask[t] = ref_tuple_mask('0);
      end
      tuple_rules.delete();
      ternary_rules.delete();
      foreach (defaults[i]) defaults[i] = ACTION_DENY;
    endfunction

    // sets beyond the table reuse its low bits
    function int unsigned default_index(bit table_generation, logic [11:0] set_id);
      return (table_generation ? default_sets : 0) + int'(set_id) % default_sets;
    endfunction

    function bit next_generation();
      return !generation;
    endfunction

    function void set_tuple(int unsigned tuple, cza_tuple_cfg_t cfg);
      tuple_cfg[tuple] = cfg;
      tuple_mask[tuple] = ref_tuple_mask(cfg);
    endfunction

    function void add(int unsigned tuple, cza_key_t key, logic [15:0] prio, cza_action_e action,
                      logic [19:0] rule_id, bit in_cam = 1'b0, int unsigned location = 0);
      ref_tuple_rule_t rule;
      rule.tuple = tuple;
      rule.mask = tuple_mask[tuple];
      rule.key = key & rule.mask;
      rule.prio = prio;
      rule.action = action;
      rule.rule_id = rule_id;
      rule.in_cam = in_cam;
      rule.location = location;
      rule.valid = '0;
      rule.valid[next_generation()] = 1'b1;
      tuple_rules.push_back(rule);
    endfunction

    function void add_ternary(cza_key_t value, cza_key_t mask, logic [15:0] prio, cza_action_e action,
                              logic [19:0] rule_id, int unsigned index);
      ref_ternary_rule_t rule;
      rule.value = value;
      rule.mask = mask;
      rule.prio = prio;
      rule.action = action;
      rule.rule_id = rule_id;
      rule.index = index;
      rule.valid = '0;
      rule.valid[next_generation()] = 1'b1;
      ternary_rules.push_back(rule);
    endfunction

    // first match valid in the next generation, as delete finds it
    function bit remove(int unsigned tuple, cza_key_t key, logic [19:0] rule_id);
      cza_key_t masked;
      masked = key & tuple_mask[tuple];
      foreach (tuple_rules[i]) begin
        if (tuple_rules[i].tuple == tuple && tuple_rules[i].key == masked &&
            tuple_rules[i].rule_id == rule_id && tuple_rules[i].valid[next_generation()]) begin
          tuple_rules[i].valid[next_generation()] = 1'b0;
          if (tuple_rules[i].valid == '0) tuple_rules.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit remove_ternary(int unsigned index, logic [19:0] rule_id);
      foreach (ternary_rules[i]) begin
        if (ternary_rules[i].index == index && ternary_rules[i].rule_id == rule_id &&
            ternary_rules[i].valid[next_generation()]) begin
          ternary_rules[i].valid[next_generation()] = 1'b0;
          if (ternary_rules[i].valid == '0) ternary_rules.delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void set_default(logic [11:0] set_id, cza_action_e action);
      defaults[default_index(next_generation(), set_id)] = action;
    endfunction

    // the new next generation starts as a copy of the new current one
    function void commit();
      bit current;
      generation = !generation;
      current = generation;
      for (int i = tuple_rules.size() - 1; i >= 0; i--) begin
        tuple_rules[i].valid[!current] = tuple_rules[i].valid[current];
        if (tuple_rules[i].valid == '0) tuple_rules.delete(i);
      end
      for (int i = ternary_rules.size() - 1; i >= 0; i--) begin
        ternary_rules[i].valid[!current] = ternary_rules[i].valid[current];
        if (ternary_rules[i].valid == '0) ternary_rules.delete(i);
      end
      for (int unsigned s = 0; s < default_sets; s++) defaults[default_index(!current, 12'(s))] = defaults[default_index(current, 12'(s))];
    endfunction

    function cza_result_t lookup(cza_key_t key, bit key_generation);
      cza_result_t best;
      cza_result_t candidate;
      best = '0;
      foreach (tuple_rules[i]) begin
        if (tuple_rules[i].valid[key_generation] && (key & tuple_rules[i].mask) == tuple_rules[i].key) begin
          candidate.hit = 1'b1;
          candidate.action = tuple_rules[i].action;
          candidate.prio = tuple_rules[i].prio;
          candidate.rule_id = tuple_rules[i].rule_id;
          if (!best.hit || ref_rank(candidate) > ref_rank(best)) best = candidate;
        end
      end
      foreach (ternary_rules[i]) begin
        if (ternary_rules[i].valid[key_generation] &&
            ((key ^ ternary_rules[i].value) & ternary_rules[i].mask) == '0) begin
          candidate.hit = 1'b1;
          candidate.action = ternary_rules[i].action;
          candidate.prio = ternary_rules[i].prio;
          candidate.rule_id = ternary_rules[i].rule_id;
          if (!best.hit || ref_rank(candidate) > ref_rank(best)) best = candidate;
        end
      end
      if (!best.hit) best.action = defaults[default_index(key_generation, key.set_id)];
      return best;
    endfunction

    // entries of a tuple in either generation
    function int unsigned tuple_entries(int unsigned tuple);
      int unsigned count;
      count = 0;
      foreach (tuple_rules[i]) if (tuple_rules[i].tuple == tuple) count++;
      return count;
    endfunction

    function int unsigned table_entries();
      int unsigned count;
      count = 0;
      foreach (tuple_rules[i]) if (!tuple_rules[i].in_cam) count++;
      return count;
    endfunction

    function int unsigned cam_entries();
      int unsigned count;
      count = ternary_rules.size();
      foreach (tuple_rules[i]) if (tuple_rules[i].in_cam) count++;
      return count;
    endfunction

    function bit cam_index_used(int unsigned index);
      foreach (ternary_rules[i]) if (ternary_rules[i].index == index) return 1'b1;
      foreach (tuple_rules[i]) if (tuple_rules[i].in_cam && tuple_rules[i].location == index) return 1'b1;
      return 1'b0;
    endfunction

  endclass

endpackage
