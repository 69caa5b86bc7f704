task test_capacity();
  tb_command command;
  tb_command pending[$];
  cza_key_t keys[$];
  int unsigned issued;
  int unsigned placed;
  int unsigned placed_after;
  int unsigned limit;
  int unsigned key_count;
  bit full_seen;
  logic [31:0] table_used;
  logic [31:0] cam_used;
  longint unsigned watchdog;

  limit = 24000;
  key_count = 4000;
  void'($value$plusargs("LIMIT=%d", limit));
  if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog_limit = 60_000_000;

  tb_start();
  set_tuples(TUPLES);

  // random rules until the first FULL, committed every 256 adds
  issued = 0;
  placed = 0;
  placed_after = 0;
  full_seen = 1'b0;
  while (!full_seen && issued < limit) begin
    command = cmd_add($urandom_range(TUPLES - 1), random_key(64), 16'($urandom()), cza_action_e'($urandom_range(2)),
                      20'(issued + 1));
    cmd_issue(command);
    pending.push_back(command);
    issued++;
    if (outstanding.size() >= 4) rsp_collect();
    if (issued % 256 == 0) rsp_drain();
    while (pending.size() > 0 && pending[0].done) begin
      command = pending.pop_front();
      if (full_seen) begin
        if (command.status == STATUS_OK) placed_after++;
      end else if (command.status == STATUS_FULL) begin
        full_seen = 1'b1;
        $display("[%0d] first FULL at add %0d", cycle, issued - pending.size());
      end else if (command.status == STATUS_OK) begin
        placed++;
      end
    end
    if (issued % 256 == 0 && !full_seen) begin
      commit_run();
      if (issued % 2048 == 0) $display("[%0d] %0d rules placed", cycle, placed);
    end
  end
  rsp_drain();
  foreach (pending[i]) if (pending[i].status == STATUS_OK) placed_after++;
  commit_run();
  status_run();
  reg_read(REG_TABLE_USED, table_used);
  reg_read(REG_CAM_USED, cam_used);
  $display("FIGURE capacity=%0d rules", placed);
  $display("FIGURE capacity_cam_used=%0d of %0d entries", cam_used, CAM_ENTRIES);
  $display("table slots used %0d of %0d, %0d rules placed after the first FULL", table_used,
           BANKS * CFG.rows * 2, placed_after);
  if (!full_seen) tb_error($sformatf("no FULL within %0d adds", limit));
  if (cam_used != CAM_ENTRIES) tb_error($sformatf("FULL answered with %0d of %0d CAM entries used", cam_used, CAM_ENTRIES));
  if (table_used != model.table_entries())
    tb_error($sformatf("TABLE_USED %0d, the model holds %0d table entries", table_used, model.table_entries()));

  // lookup sample over the full table
  for (int unsigned i = 0; i < key_count; i++) begin
    if ($urandom_range(99) < 60) keys.push_back(key_for_rule(model.tuple_rules[$urandom_range(model.tuple_rules.size() - 1)]));
    else keys.push_back(random_key(64));
  end
  send_keys(keys);
  wait_results();
  $display("keys %0d, hits %0d", checked, hits);
  if (checked != key_count) tb_error($sformatf("%0d of %0d keys checked", checked, key_count));
endtask
