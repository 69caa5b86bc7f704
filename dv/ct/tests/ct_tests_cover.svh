// creations at line rate while the scan expires the older flows, with the event port held
task test_scan_creations();
  cza_ct_req_t batch[$];
  cza_ct_req_t created[$];
  longint target;
  int old_count, new_count;
  logic [31:0] drops;
  aging_sweep = 1'b1;
  old_count = ENTRIES * 4 / 10;
  new_count = ENTRIES / 2;
  set_control(1'b1, 1'b0, 1'b1, 1'b1);
  set_timeout(10, 1);
  set_timeout(11, 1);
  set_tick_period(256 * ROWS);
  for (int id = 0; id < old_count; id++) batch.push_back(with_flags(connection(id, 1'b0, 8'd17), 0, 0, 0, 0, 1));
  send(batch);
  drain(0);

  // from the start of the old flows' expiry tick, each new flow followed by packets of
  // earlier new flows
  target = model.tick_start(model.tick_at(cycle) + 2);
  while (cycle < target) @(negedge vif.clk);
  batch.delete();
  for (int id = 0; id < new_count; id++) begin
    cza_ct_req_t req;
    req = with_flags(connection(50000 + id, 1'b0, 8'd17), 0, 0, 0, 0, 1);
    batch.push_back(req);
    created.push_back(req);
    for (int k = 0; k < 3; k++) begin
      cza_ct_req_t hit;
      hit = created[$urandom_range(0, created.size() - 1)];
      hit.commit = 1'b0;
      batch.push_back(k % 2 ? flip(hit) : hit);
    end
  end
  event_hold = 1'b1;
  send(batch);
  drain(0);
  event_hold = 1'b0;
  wait_cycles(4 * 256 * ROWS);
  drain();
  reg_read(REG_EXPIRE_DROPS, drops);
  figure($sformatf("creations during a scan pass: %0d created, %0d expired, %0d expiry events dropped, %0d FULL",
                   status_count[RESULT_CREATED], model.count["expired"], drops, status_count[RESULT_FULL]));
  if (model.count["expired"] != old_count + new_count - status_count[RESULT_FULL]) fail("not every flow expired");
  if (drops == 0) fail("no expiry event dropped with the event port held");
  check_counters();
endtask

// whether every slot of a region row of bank 0 holds an entry in the model
function bit region_row_full(int way, int row);
  for (int slot = 0; slot < 4; slot++) begin
    if (!model.slots[model.index_of(0, way, row, slot)].entry.valid) return 1'b0;
  end
  return 1'b1;
endfunction

// a pair of full region buckets with a resident whose alternate row has room, so that a
// new key of that pair relocates in one step
function bit one_step_pair(output int row0, output int row1);
  for (row0 = 0; row0 < 4; row0++) begin
    for (row1 = 0; row1 < 4; row1++) begin
      if (!region_row_full(0, ROWS - 4 + row0) || !region_row_full(1, ROWS - 4 + row1)) continue;
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 4; slot++) begin
          m_slot_t value;
          value = model.slots[model.index_of(0, way, ROWS - 4 + (way ? row1 : row0), slot)];
          if (!region_row_full(1 - way, int'(value.entry.alternate))) return 1'b1;
        end
      end
    end
  end
  return 1'b0;
endfunction

// relocations in rows that the scan reaches last, while a flow of the same bank keeps the
// scan to its guaranteed slots from before the residents' expiry tick
task test_relocation_expiry();
  m_matrix_t matrix;
  cza_ct_req_t batch[$];
  cza_ct_req_t stream;
  longint target;
  int row0, row1, id;
  aging_sweep = 1'b1;
  region_matrix(matrix, ROWS - 4);
  write_matrix(matrix);
  set_timeout(10, 1);
  set_tick_period(256 * ROWS);
  stream = region_key(7000, 1, 2, 8'd6);
  stream.flags.syn = 1'b1;
  send({stream});
  drain(0);
  stream.commit = 1'b0;
  id = 0;
  for (int round = 0; round < 3; round++) begin
    // fill the region until a new key has to move a resident
    while (!one_step_pair(row0, row1) && id < (round + 1) * 200) begin
      send({region_key(id++, $urandom_range(0, 3), $urandom_range(0, 3))});
      drain(0);
    end
    if (!one_step_pair(row0, row1)) begin
      fail("no pair of full buckets with a one-step path in the region");
      break;
    end

    // the flow starts before the tick boundary, and three new keys of the full pair follow it
    target = model.tick_start(model.tick_at(cycle) + 2) - 300;
    while (cycle < target) @(negedge vif.clk);
    batch.delete();
    for (int n = 0; n < 4000; n++) begin
      batch.push_back(stream);
      if (n >= 600 && n < 1500 && n % 300 == 0) batch.push_back(region_key(5000 + id++, row0, row1));
    end
    send(batch);
    drain(0);
  end
  wait_cycles(4 * 256 * ROWS);
  drain();
  figure($sformatf("relocation behind a slow scan: %0d one-step, %0d two-step, %0d expired instead of a move",
                   model.count["one_step"], model.count["two_steps"], model.count["walk_expired"]));
  if (model.count["walk_expired"] == 0) fail("no relocation met an entry past its timeout");
  check_counters();
endtask

task run_cover_test();
  case (test_name)
    "scan_creations": test_scan_creations();
    "relocation_expiry": test_relocation_expiry();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
