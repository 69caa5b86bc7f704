module cza_ct_bank_update #(
  parameter int unsigned BANK_INDEX = 0
) (
  input  logic                              valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cza_ct_bank_pkg::cza_ct_op_t       op_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  cza_ct_bank_pkg::cza_ct_pair_t     rows_i,
  input  cza_ct_bank_pkg::cza_ct_location_t location_i,
  input  logic [cza_ct_pkg::TICK_W-1:0]     tick_i,
  input  cza_ct_pkg::cza_ct_timeouts_t      timeouts_i,
  input  logic                              loose_i,

  output logic                              retire_o,
  output cza_ct_bank_pkg::cza_ct_pair_t     rows_o,
  output logic [cza_ct_pkg::WAYS-1:0]       write_o,
  output cza_ct_bank_pkg::cza_ct_location_t location_o,
  output cza_ct_pkg::cza_ct_entry_t         new_entry_o,
  output logic                              relocate_o,

  output logic                              result_valid_o,
  output cza_ct_pkg::cza_ct_bank_result_t   result_o,
  output logic                              response_valid_o,
  output cza_ct_pkg::cza_ct_maint_rsp_t     response_o,
  output logic                              create_event_o,
  output cza_ct_pkg::cza_ct_event_t         event_o,
  output logic                              created_o,
  output logic [cza_ct_bank_pkg::RESIDENTS-1:0] removed_o,
  output logic [cza_ct_bank_pkg::RESIDENTS-1:0] expired_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  cza_ct_entry_t selected;
  cza_ct_entry_t updated;
  cza_ct_entry_t created;
  cza_ct_handle_t hit_handle;
  cza_ct_handle_t create_handle;
  logic reply;

  cza_ct_state_e next_state;
  logic invalid;
  logic reopen;
  logic create_allowed;
  cza_ct_state_e initial_state;

  logic [SLOT_W:0] free0;
  logic [SLOT_W:0] free1;
  logic create_way;
  logic [SLOT_W-1:0] create_slot;
  logic room_any;
  logic hit;
  logic is_packet;
  logic is_scan;
  logic is_command;
  logic creates;
  logic [RESIDENTS-1:0] flush_mask;
  logic [RESIDENTS-1:0] pick;
  logic [RESIDENTS-1:0] place_mask;
  logic [RESIDENTS-1:0] update_mask;
  logic [RESIDENTS-1:0] clear_mask;
  logic [RESIDENTS-1:0] mark_mask;

  assign is_packet = valid_i && op_i.kind == KIND_PACKET;
  assign is_scan = valid_i && op_i.kind == KIND_SCAN;
  assign is_command = valid_i && op_i.kind == KIND_COMMAND;
  assign hit = location_i.present;

  // one-hot selects and slot writes, because indexed ones build shifters across both rows
  always_comb begin
    selected = '0;
    for (int unsigned r = 0; r < RESIDENTS; r++) begin
      pick[r] = {location_i.way, location_i.slot} == RESIDENT_W'(r);
      selected = selected | (rows_i[r / SLOTS][r % SLOTS] & {ENTRY_W{pick[r]}});
    end
  end

  assign reply = op_i.swapped ^ selected.orientation;

  cza_ct_tcp u_tcp (
    .protocol_i(op_i.key.protocol),
    .state_i(selected.state),
    .flags_i(op_i.flags),
    .reply_i(reply),
    .loose_i(loose_i),
    .next_state_o(next_state),
    .invalid_o(invalid),
    .reopen_o(reopen),
    .create_o(create_allowed),
    .initial_state_o(initial_state)
  );

  // placement of a new entry: the emptier bucket, way 0 on a tie
  assign free0 = ct_free_count(rows_i[0]);
  assign free1 = ct_free_count(rows_i[1]);
  assign create_way = free1 > free0;
  assign create_slot = ct_lowest_free(rows_i[create_way]);
  assign room_any = free0 != '0 || free1 != '0;

  always_comb begin
    created = '0;
    created.valid = 1'b1;
    created.key = op_i.key;
    created.orientation = op_i.swapped;
    created.alternate = create_way ? op_i.row0 : op_i.row1;
    created.state = op_i.kind == KIND_PACKET ? initial_state : op_i.state;
    created.established = op_i.kind == KIND_PACKET ? 1'b0 : op_i.established;
    created.last_seen = tick_i;
    created.mark = op_i.mark;
  end

  assign hit_handle = '{bank: BANK_W'(BANK_INDEX), way: location_i.way,
                        row: location_i.way ? op_i.row1 : op_i.row0, slot: location_i.slot};
  assign create_handle = '{bank: BANK_W'(BANK_INDEX), way: create_way,
                           row: create_way ? op_i.row1 : op_i.row0, slot: create_slot};

  always_comb begin
    updated = selected;
    updated.state = next_state;
    updated.established = !reopen && (selected.established || reply);
    updated.last_seen = tick_i;
  end

  always_comb begin
    for (int unsigned r = 0; r < RESIDENTS; r++) begin
      flush_mask[r] = rows_i[r / SLOTS][r % SLOTS].valid
                      && (!op_i.zone_only || rows_i[r / SLOTS][r % SLOTS].key.zone == op_i.zone);
    end
  end

  always_comb begin
    creates = 1'b0;
    if (is_packet) begin
      creates = !hit && op_i.commit && create_allowed;
    end else if (is_command) begin
      creates = op_i.command == MAINT_INSERT && !hit;
    end
  end

  always_comb begin
    retire_o = valid_i;
    place_mask = '0;
    update_mask = '0;
    clear_mask = '0;
    mark_mask = '0;
    write_o = '0;
    location_o = location_i;
    new_entry_o = created;
    relocate_o = 1'b0;
    result_valid_o = is_packet;
    result_o = '0;
    result_o.seq = op_i.seq;
    response_valid_o = is_command;
    response_o = '0;
    create_event_o = 1'b0;
    event_o = '0;
    created_o = 1'b0;
    removed_o = '0;
    expired_o = '0;

    // new entry in a free slot, or a relocation when both buckets are full
    if (creates) begin
      if (room_any) begin
        place_mask[{create_way, create_slot}] = 1'b1;
        write_o[create_way] = 1'b1;
        location_o = '{present: 1'b1, way: create_way, slot: create_slot};
        created_o = 1'b1;
        create_event_o = is_packet;
        event_o.kind = EVENT_CREATE;
        event_o.handle = create_handle;
        event_o.key = created.key;
        event_o.orientation = created.orientation;
        event_o.state = created.state;
        event_o.mark = created.mark;
        result_o.result.status = RESULT_CREATED;
        result_o.result.handle = create_handle;
        result_o.result.state = created.state;
        result_o.result.mark = created.mark;
        response_o.status = MAINT_OK;
        response_o.handle = create_handle;
        response_o.entry = created;
      end else begin
        relocate_o = 1'b1;
        retire_o = 1'b0;
        result_valid_o = 1'b0;
        response_valid_o = 1'b0;
      end
    end

    if (is_packet && !creates) begin
      if (!hit) begin
        result_o.result.status = RESULT_MISS;
      end else if (invalid) begin
        result_o.result.status = RESULT_INVALID;
        result_o.result.reply = reply;
        result_o.result.handle = hit_handle;
        result_o.result.state = selected.state;
        result_o.result.established = selected.established;
        result_o.result.mark = selected.mark;
      end else begin
        update_mask = pick;
        write_o[location_i.way] = updated != selected;
        result_o.result.status = RESULT_HIT;
        result_o.result.reply = reply;
        result_o.result.handle = hit_handle;
        result_o.result.state = updated.state;
        result_o.result.established = updated.established;
        result_o.result.mark = selected.mark;
      end
    end

    if (is_scan) begin
      for (int unsigned r = 0; r < RESIDENTS; r++) begin
        if (ct_past_timeout(rows_i[r / SLOTS][r % SLOTS], tick_i, timeouts_i)) begin
          expired_o[r] = 1'b1;
          removed_o[r] = 1'b1;
          clear_mask[r] = 1'b1;
          write_o[r / SLOTS] = 1'b1;
        end
      end
    end

    if (is_command && !creates) begin
      response_o.status = hit ? MAINT_OK : MAINT_NOT_FOUND;
      if (hit) begin
        response_o.handle = hit_handle;
        response_o.entry = selected;
      end
      unique case (op_i.command)
        MAINT_INSERT: begin
          response_o.status = MAINT_EXISTS;
        end
        MAINT_DELETE: begin
          if (hit) begin
            clear_mask = pick;
            write_o[location_i.way] = 1'b1;
            removed_o[{location_i.way, location_i.slot}] = 1'b1;
            location_o.present = 1'b0;
          end
        end
        MAINT_SET_MARK: begin
          if (hit) begin
            mark_mask = pick;
            write_o[location_i.way] = 1'b1;
            response_o.entry.mark = op_i.mark;
          end
        end
        MAINT_READ: begin
          response_o.status = MAINT_OK;
          response_o.handle = '{bank: BANK_W'(BANK_INDEX), way: op_i.way, row: op_i.row0,
                                slot: op_i.slot};
          // the compare stage sets a read's location to the slot it names
          response_o.entry = selected;
        end
        MAINT_FLUSH_ROW: begin
          response_o.status = MAINT_OK;
          response_o.handle = '0;
          response_o.entry = '0;
          response_o.removed = 4'($countones(flush_mask));
          for (int unsigned r = 0; r < RESIDENTS; r++) begin
            if (flush_mask[r]) begin
              clear_mask[r] = 1'b1;
              write_o[r / SLOTS] = 1'b1;
              removed_o[r] = 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < RESIDENTS; r++) begin
      rows_o[r / SLOTS][r % SLOTS] = rows_i[r / SLOTS][r % SLOTS];
      if (clear_mask[r]) begin
        rows_o[r / SLOTS][r % SLOTS] = '0;
      end
      if (mark_mask[r]) begin
        rows_o[r / SLOTS][r % SLOTS].mark = op_i.mark;
      end
      if (update_mask[r]) begin
        rows_o[r / SLOTS][r % SLOTS] = updated;
      end
      if (place_mask[r]) begin
        rows_o[r / SLOTS][r % SLOTS] = created;
      end
    end
  end

`ifndef SYNTHESIS
  // combinational unit, so its check is immediate
  always_comb begin
    if (valid_i) begin
      one_slot_change_a: assert ($countones(place_mask | update_mask | mark_mask) <= 1);
    end
  end
`endif

endmodule
