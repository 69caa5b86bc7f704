module cza_ct_bank_formal_harness
  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;
#(
  parameter cza_ct_cfg_t CFG = CT_CFG_PROOF,
  parameter int unsigned BANK_INDEX = 1,
  parameter int unsigned NARROW_W = 8,
  localparam int unsigned ROW_BITS = 2 * ct_clog2(CFG.rows),
  localparam int unsigned FREE_W = ct_clog2(CFG.result_fifo_depth + 1),
  localparam int unsigned EVENT_FREE_W = ct_clog2(CFG.event_buffer_depth + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    packet_valid_i,
  input  cza_ct_packet_t          packet_i,
  input  logic                    maint_allow_i,
  input  logic                    scan_valid_i,
  input  logic [ROW_W-1:0]        scan_row_i,
  input  logic                    cmd_valid_i,
  input  cza_ct_maint_req_t       cmd_i,
  input  logic [FREE_W-1:0]       result_free_i,
  input  logic [EVENT_FREE_W-1:0] event_free_i,
  input  logic [TICK_W-1:0]       tick_i,
  input  cza_ct_timeouts_t        timeouts_i,
  input  logic                    loose_i,
  input  cza_ct_flush_t           flush_i,
  input  cza_ct_key_t             watch_key_i,
  input  logic [KEY_W-1:0][ROW_BITS-1:0] row_matrix_i
);

  localparam int unsigned ROWS = CFG.rows;
  localparam int unsigned ADDR_W = ct_clog2(ROWS);
  localparam int unsigned OCCUPANCY_W = ct_clog2(WAYS * ROWS * SLOTS + 1);

  logic packet_pop;
  logic maint_issue;
  logic scan_ready;
  logic cmd_ready;
  logic cmd_rsp_valid;
  cza_ct_maint_rsp_t cmd_rsp;
  logic result_valid;
  cza_ct_bank_result_t result;
  logic event_valid;
  cza_ct_event_t event_data;
  logic init_busy;
  logic [ROW_W:0] init_row;
  logic [OCCUPANCY_W-1:0] occupancy;
  cza_ct_bank_counts_t counts;
  logic flush_removed;
  logic busy;

  // a bank only compares, copies and hashes key fields, zones and marks, so a run with fewer
  // than 4 x NARROW_W keys maps onto narrow keys whose address and port bits are independent,
  // and the free matrix then gives each key the rows it had
  function automatic cza_ct_key_t narrow_key(input cza_ct_key_t key);
    cza_ct_key_t narrow;
    narrow = key;
    narrow.zone = ZONE_W'(key.zone[NARROW_W-1:0]);
    narrow.addr_lo = 128'(key.addr_lo[NARROW_W-1:0]);
    narrow.addr_hi = 128'(key.addr_hi[NARROW_W-1:0]);
    narrow.port_lo = 16'(key.port_lo[NARROW_W-1:0]);
    narrow.port_hi = 16'(key.port_hi[NARROW_W-1:0]);
    return narrow;
  endfunction

  cza_ct_packet_t packet;
  cza_ct_maint_req_t command;
  cza_ct_flush_t flush;
  cza_ct_key_t watch_key;

  always_comb begin
    packet = packet_i;
    packet.key = narrow_key(packet_i.key);
    packet.mark = MARK_W'(packet_i.mark[NARROW_W-1:0]);
    command = cmd_i;
    command.key = narrow_key(cmd_i.key);
    command.mark = MARK_W'(cmd_i.mark[NARROW_W-1:0]);
    command.zone = ZONE_W'(cmd_i.zone[NARROW_W-1:0]);
    flush = flush_i;
    flush.zone = ZONE_W'(flush_i.zone[NARROW_W-1:0]);
    watch_key = narrow_key(watch_key_i);
  end

  cza_ct_bank #(
    .CFG(CFG),
    .BANK_INDEX(BANK_INDEX)
  ) dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .packet_valid_i(packet_valid_i),
    .packet_i(packet),
    .packet_pop_o(packet_pop),
    .maint_allow_i(maint_allow_i),
    .maint_issue_o(maint_issue),
    .scan_valid_i(scan_valid_i),
    .scan_row_i(scan_row_i),
    .scan_ready_o(scan_ready),
    .cmd_valid_i(cmd_valid_i),
    .cmd_i(command),
    .cmd_ready_o(cmd_ready),
    .cmd_rsp_valid_o(cmd_rsp_valid),
    .cmd_rsp_o(cmd_rsp),
    .result_valid_o(result_valid),
    .result_o(result),
    .result_free_i(result_free_i),
    .event_valid_o(event_valid),
    .event_o(event_data),
    .event_free_i(event_free_i),
    .tick_i(tick_i),
    .timeouts_i(timeouts_i),
    .loose_i(loose_i),
    .flush_i(flush),
    .init_busy_o(init_busy),
    .init_row_o(init_row),
    .occupancy_o(occupancy),
    .counts_o(counts),
    .flush_removed_o(flush_removed),
    .busy_o(busy)
  );

  logic started_q;

  cza_formal_reset u_reset (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_o(started_q)
  );

  // rows come from an h3 hash of the key with a free matrix that stays put; the bank bits are
  // left out, because every key reaches this bank
  logic [KEY_W-1:0][ROW_BITS-1:0] row_matrix_q;

  function automatic logic [ROW_BITS-1:0] key_rows(input cza_ct_key_t key);
    logic [ROW_BITS-1:0] rows;
    rows = '0;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      rows ^= key[i] ? row_matrix_i[i] : '0;
    end
    return rows;
  endfunction

  function automatic logic rows_of_key(input cza_ct_key_t key, input logic [ROW_W-1:0] row0,
                                       input logic [ROW_W-1:0] row1);
    logic [ROW_BITS-1:0] rows;
    rows = key_rows(key);
    return row0 == ROW_W'(rows[ADDR_W-1:0]) && row1 == ROW_W'(rows[ROW_BITS-1:ADDR_W]);
  endfunction

  // the watched key and the matrix stay put
  cza_ct_key_t watch_key_q;

  always_ff @(posedge clk_i) begin
    watch_key_q <= watch_key;
    row_matrix_q <= row_matrix_i;
  end

  always_comb begin
    if (started_q) begin
      assume (watch_key == watch_key_q);
      assume (row_matrix_i == row_matrix_q);
    end
    assume (32'(packet_i.row0) < ROWS);
    assume (32'(packet_i.row1) < ROWS);
    assume (32'(scan_row_i) < ROWS);
    assume (32'(cmd_i.row0) < ROWS);
    assume (32'(cmd_i.row1) < ROWS);
    assume (cmd_i.op inside {MAINT_INSERT, MAINT_DELETE, MAINT_LOOKUP, MAINT_READ,
                             MAINT_SET_MARK, MAINT_FLUSH_ROW});
    assume (32'(result_free_i) <= CFG.result_fifo_depth);
    assume (32'(event_free_i) <= CFG.event_buffer_depth);
    assume (rows_of_key(packet.key, packet_i.row0, packet_i.row1));
    if (cmd_i.op inside {MAINT_INSERT, MAINT_DELETE, MAINT_LOOKUP, MAINT_SET_MARK}) begin
      assume (rows_of_key(command.key, cmd_i.row0, cmd_i.row1));
    end else begin
      assume (cmd_i.row1 == cmd_i.row0);
    end
  end

  // shadow of the way rams from their write ports: the valid slots, the slots holding the
  // watched key, and the last entry written for it with its place
  logic [WAYS-1:0] ram_write;
  logic [WAYS-1:0][ADDR_W-1:0] ram_address;
  cza_ct_pair_t ram_data;
  logic [WAYS-1:0][SLOTS-1:0] written_valid;
  logic [WAYS-1:0][SLOTS-1:0] written_watch;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    assign ram_write[w] = dut.u_read.g_way[w].u_ram.enable_i && dut.u_read.g_way[w].u_ram.write_i;
    assign ram_address[w] = dut.u_read.g_way[w].u_ram.address_i;
    assign ram_data[w] = dut.u_read.g_way[w].u_ram.write_data_i;
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign written_valid[w][s] = ram_data[w][s].valid;
      assign written_watch[w][s] = ram_data[w][s].valid && ram_data[w][s].key == watch_key_q;
    end
  end

  logic [SLOTS-1:0] valid_q [WAYS][ROWS];
  logic [SLOTS-1:0] valid_next [WAYS][ROWS];
  logic [SLOTS-1:0] watch_q [WAYS][ROWS];
  logic [SLOTS-1:0] watch_next [WAYS][ROWS];

  always_comb begin
    valid_next = valid_q;
    watch_next = watch_q;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (ram_write[w]) begin
        valid_next[w][ram_address[w]] = written_valid[w];
        watch_next[w][ram_address[w]] = written_watch[w];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    valid_q <= valid_next;
    watch_q <= watch_next;
  end

  function automatic logic [OCCUPANCY_W-1:0] slot_count(input logic [SLOTS-1:0] rows [WAYS][ROWS]);
    logic [OCCUPANCY_W-1:0] count;
    count = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        count = count + OCCUPANCY_W'($countones(rows[w][r]));
      end
    end
    return count;
  endfunction

  logic [OCCUPANCY_W-1:0] watch_count;
  logic [OCCUPANCY_W-1:0] watch_count_next;
  logic [OCCUPANCY_W-1:0] shadow_occupancy;

  assign watch_count = slot_count(watch_q);
  assign watch_count_next = slot_count(watch_next);
  assign shadow_occupancy = slot_count(valid_q);

  // the last entry written for the watched key, and where it is after this cycle's writes
  logic watch_present_q;
  logic watch_way_q;
  logic [ADDR_W-1:0] watch_row_q;
  logic [SLOT_W-1:0] watch_slot_q;
  cza_ct_entry_t watch_entry_q;
  logic watch_present;
  logic watch_way;
  logic [ADDR_W-1:0] watch_row;
  logic [SLOT_W-1:0] watch_slot;
  cza_ct_entry_t watch_entry;

  always_comb begin
    watch_present = watch_present_q;
    watch_way = watch_way_q;
    watch_row = watch_row_q;
    watch_slot = watch_slot_q;
    watch_entry = watch_entry_q;
    if (watch_present_q && ram_write[watch_way_q] && ram_address[watch_way_q] == watch_row_q) begin
      watch_present = 1'b0;
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (ram_write[w] && written_watch[w][s]) begin
          watch_present = 1'b1;
          watch_way = w[0];
          watch_row = ram_address[w];
          watch_slot = SLOT_W'(s);
          watch_entry = ram_data[w][s];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_busy) begin
      watch_present_q <= 1'b0;
    end else begin
      watch_present_q <= watch_present;
    end
    watch_way_q <= watch_way;
    watch_row_q <= watch_row;
    watch_slot_q <= watch_slot;
    watch_entry_q <= watch_entry;
  end

  // what an operation of the watched key sees in U, from the ram or forwarded
  logic watch_op;
  cza_ct_location_t seen_location;
  cza_ct_entry_t seen_entry;
  logic [ROW_W-1:0] seen_row;

  assign watch_op = dut.u_valid && ct_has_key(dut.u_op) && dut.u_op.key == watch_key_q;
  assign seen_location = dut.source_location;
  assign seen_entry = dut.source_rows[seen_location.way][seen_location.slot];
  assign seen_row = seen_location.way ? dut.u_op.row1 : dut.u_op.row0;

  // the watched key across a relocation
  logic [OCCUPANCY_W-1:0] relocate_before_q;
  logic relocate_lost_q;
  logic [OCCUPANCY_W-1:0] relocate_expect;

  always_ff @(posedge clk_i) begin
    if (dut.relocate_start) begin
      relocate_before_q <= watch_count_next;
      relocate_lost_q <= 1'b0;
    end else if (dut.relocate_removed && dut.u_relocate.event_o.key == watch_key_q) begin
      relocate_lost_q <= 1'b1;
    end
  end

  assign relocate_expect = (relocate_lost_q ? '0 : relocate_before_q)
                           + OCCUPANCY_W'(dut.relocate_created
                                          && dut.relocate_entry.key == watch_key_q);

  // assertions
  always_comb begin
    if (started_q && rst_ni && !init_busy) begin

`ifdef CZA_CT_PROVE_ONE_SLOT
      assert (watch_count <= OCCUPANCY_W'(1));
      assert (watch_count == OCCUPANCY_W'(watch_present_q));
`endif

`ifdef CZA_CT_PROVE_LAST_WRITE
      if (watch_op) begin
        assert (seen_location.present == watch_present);
        if (watch_present) begin
          assert (seen_location.way == watch_way);
          assert (seen_row[ADDR_W-1:0] == watch_row);
          assert (seen_location.slot == watch_slot);
          assert (seen_entry == watch_entry);
        end
      end
`endif

`ifdef CZA_CT_PROVE_OCCUPANCY
      if (!dut.relocate_busy) begin
        assert (occupancy == shadow_occupancy);
      end
      if (dut.relocate_done) begin
        assert (watch_count_next == relocate_expect);
      end
`endif

`ifdef CZA_CT_COVER_BANK
      cover (watch_op && dut.u_op.source == SOURCE_WRITE && watch_present);
      cover (watch_op && dut.u_op.source == SOURCE_LAST && watch_present);
      cover (dut.relocate_done && dut.relocate_created && !dut.u_relocate.second);
      cover (dut.relocate_done && dut.relocate_created && dut.u_relocate.second);
      cover (dut.relocate_done && !dut.relocate_created);
      cover (dut.relocate_done && relocate_before_q != '0);
      cover (watch_count == OCCUPANCY_W'(1) && shadow_occupancy == OCCUPANCY_W'(9));
`endif

    end
  end

endmodule
