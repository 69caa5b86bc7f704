typedef struct {
  bit registers;
  longint unsigned probes;
  longint unsigned false_probes;
  longint unsigned extra_reads;
  longint unsigned monitored;
} probe_counts_t;

localparam logic [AXIL_ADDR_W-1:0] REG_PROBES = 12'h090;
localparam logic [AXIL_ADDR_W-1:0] REG_FALSE_PROBES = 12'h094;
localparam logic [AXIL_ADDR_W-1:0] REG_EXTRA_READS = 12'h098;

bit probes_watching = 1'b0;
longint unsigned probes_seen = 0;

// white-box count of the probes issued into the banks
task probes_watch();
  forever begin
    @(posedge vif.clk);
    if (vif.rst_n) probes_seen += $countones(dut.u_bank_dispatch.probe_valid_o);
  end
endtask

task probes_start();
  if (probes_watching) return;
  probes_watching = 1'b1;
  fork
    probes_watch();
  join_none
endtask

// falls back to the monitor while the probe registers answer SLVERR
task probe_counts_read(output probe_counts_t counts);
  logic [31:0] value;
  cza_axil_resp_e resp;
  counts.monitored = probes_seen;
  axil_read(REG_PROBES, value, resp);
  counts.registers = resp == AXIL_OKAY;
  counts.probes = counts.registers ? value : probes_seen;
  axil_read(REG_FALSE_PROBES, value, resp);
  counts.registers &= resp == AXIL_OKAY;
  counts.false_probes = value;
  axil_read(REG_EXTRA_READS, value, resp);
  counts.registers &= resp == AXIL_OKAY;
  counts.extra_reads = value;
endtask

function probe_counts_t probe_counts_delta(probe_counts_t earlier, probe_counts_t later);
  probe_counts_t delta;
  delta.registers = earlier.registers && later.registers;
  delta.probes = 32'(later.probes - earlier.probes);
  delta.false_probes = 32'(later.false_probes - earlier.false_probes);
  delta.extra_reads = 32'(later.extra_reads - earlier.extra_reads);
  delta.monitored = later.monitored - earlier.monitored;
  if (!delta.registers) delta.probes = delta.monitored;
  return delta;
endfunction

task probe_counts_keys(cza_key_t keys[$], output probe_counts_t delta);
  probe_counts_t earlier;
  probe_counts_t later;
  probe_counts_read(earlier);
  send_keys(keys);
  wait_results();
  probe_counts_read(later);
  delta = probe_counts_delta(earlier, later);
  if (delta.registers && delta.probes != delta.monitored)
    tb_error($sformatf("PROBES moved by %0d, the banks received %0d probes", delta.probes, delta.monitored));
endtask

// filter state that the loaded table rules must have set
function bit prefilter_positive(ref logic [63:0] bloom[], input int unsigned tuple, input cza_key_t value);
  ref_bloom_t index;
  index = ref_bloom(ref_hash_a(ref_hash(value & model.tuple_mask[tuple], tuple)), CFG.bloom_words);
  for (int p = 0; p < 3; p++) begin
    if (!bloom[index.word][index.position[p]]) return 1'b0;
  end
  return 1'b1;
endfunction

task test_prefilter();
  int unsigned tuple;
  int unsigned rules;
  int unsigned miss_count;
  int unsigned hit_count;
  int unsigned positives;
  logic [63:0] bloom[];
  ref_bloom_t index;
  cza_key_t keys[$];
  cza_key_t value;
  probe_counts_t delta;
  real rate;

  tuple = 3;
  rules = 512;
  miss_count = 20000;
  hit_count = 4000;
  void'($value$plusargs("KEYS=%d", miss_count));

  tb_start();
  probes_start();
  cmd_run(cmd_set_tuple(tuple, tuple_shape(tuple)));

  // one tuple, two transactions
  for (int unsigned i = 0; i < rules; i++) begin
    cmd_issue(cmd_add(tuple, random_key(16), 16'($urandom()), cza_action_e'($urandom_range(2)), 20'(i + 1)));
    if (outstanding.size() >= 4) rsp_collect();
    if ((i + 1) % 256 == 0) begin
      rsp_drain();
      commit_run();
    end
  end
  status_run();
  if (model.table_entries() != rules || model.cam_entries() != 0)
    tb_error($sformatf("%0d table and %0d CAM entries after %0d adds", model.table_entries(), model.cam_entries(),
                       rules));

  bloom = new[CFG.bloom_words];
  foreach (bloom[w]) bloom[w] = '0;
  foreach (model.tuple_rules[i]) begin
    if (model.tuple_rules[i].in_cam) continue;
    index = ref_bloom(ref_hash_a(ref_hash(model.tuple_rules[i].key, tuple)), CFG.bloom_words);
    for (int p = 0; p < 3; p++) bloom[index.word][index.position[p]] = 1'b1;
  end

  // keys that miss every entry
  positives = 0;
  while (keys.size() < miss_count) begin
    value = random_key(16);
    if (model.lookup(value, model.generation).hit) continue;
    if (prefilter_positive(bloom, tuple, value)) positives++;
    keys.push_back(value);
  end
  $display("[%0d] %0d missing keys, %0d positive in the filter model", cycle, miss_count, positives);
  probe_counts_keys(keys, delta);
  if (!delta.registers) begin
    $display("probe registers answer SLVERR, counting with the dispatcher monitor");
    delta.false_probes = delta.monitored;
    delta.extra_reads = 0;
  end else begin
    $display("counting with PROBES, FALSE_PROBES and EXTRA_READS");
  end
  rate = 100.0 * real'(delta.false_probes) / real'(miss_count);
  $display("probes %0d, false probes %0d, extra reads %0d, monitored %0d", delta.probes, delta.false_probes,
           delta.extra_reads, delta.monitored);
  $display("FIGURE false_probe_rate=%0.3f%%", rate);
  if (delta.false_probes != 2 * positives)
    tb_error($sformatf("%0d false probes, the filter model gives %0d", delta.false_probes, 2 * positives));
  if (delta.probes != delta.false_probes)
    tb_error($sformatf("%0d probes for %0d false probes with no hit", delta.probes, delta.false_probes));
  if (delta.extra_reads != 0) tb_error($sformatf("%0d extra reads with no hit", delta.extra_reads));
  if (rate > 2.0) tb_error($sformatf("false probe rate %0.3f%% above 2%%", rate));
  if (checked != miss_count) tb_error($sformatf("%0d of %0d keys checked", checked, miss_count));

  // keys that hit, one table entry each
  keys.delete();
  for (int unsigned i = 0; i < hit_count; i++) keys.push_back(key_for_rule(model.tuple_rules[$urandom_range(rules - 1)]));
  probe_counts_keys(keys, delta);
  if (!delta.registers) begin
    delta.extra_reads = delta.monitored - hit_count;
    delta.false_probes = delta.monitored - 2 * hit_count;
  end
  $display("probes %0d, false probes %0d, extra reads %0d, monitored %0d", delta.probes, delta.false_probes,
           delta.extra_reads, delta.monitored);
  $display("FIGURE extra_reads=%0d", delta.extra_reads);
  if (delta.extra_reads != hit_count) tb_error($sformatf("%0d extra reads for %0d hits", delta.extra_reads, hit_count));
  if (delta.false_probes != 0) tb_error($sformatf("%0d false probes with every key a hit", delta.false_probes));
  if (delta.probes != 2 * hit_count) tb_error($sformatf("%0d probes for %0d hits", delta.probes, hit_count));
  if (checked != miss_count + hit_count) tb_error($sformatf("%0d keys checked", checked));
endtask
