package tb_ct_bank_ref_pkg;

  import cza_ct_pkg::*;
  import cza_ct_model_pkg::*;

  // time in the model runs at 64 steps per cycle, so its margin of eight steps stays inside
  // one cycle, and a tick never advances by itself
  localparam longint STEPS = 64;
  localparam longint FROZEN = 64'd1 << 40;

  typedef struct {
    cza_ct_maint_rsp_t rsp;
    logic check_handle;
    logic check_entry;
    logic check_removed;
    longint seen_lo;
    longint seen_hi;
  } expected_rsp_t;

  typedef struct {
    cza_ct_event_t ev;
    int op;
    logic idle_scan;
  } expected_event_t;

  // one bank of the block model, applied operation by operation at the cycle of issue
  class ct_bank_ref;

    ct_model model;
    int bank;
    int rows;
    int slack = 4;
    longint tick;
    logic flush_active = 1'b0;
    logic flush_zone_only = 1'b0;
    logic [ZONE_W-1:0] flush_zone = '0;
    cza_ct_event_t events[$];
    longint relocation_expiries = 0;

    function new(int bank_count, int row_count, int bank_index);
      bank = bank_index;
      rows = row_count;
      model = new(bank_count, row_count);
      restart(0);
    endfunction

    // the bench runs the scan, so the block's bound on a pass must not remove entries
    function void restart(longint start_tick);
      model.reset(0);
      model.scan_pass_cycles = 32'h3fff_ffff;
      model.seg_cycle = '{0};
      model.seg_tick = '{start_tick};
      model.seg_period = '{FROZEN};
      tick = start_tick;
      relocation_expiries = 0;
    endfunction

    function void set_tick(longint cycle, longint value);
      model.seg_cycle.push_back(STEPS * cycle - STEPS / 4);
      model.seg_tick.push_back(value);
      model.seg_period.push_back(FROZEN);
      tick = value;
    endfunction

    function void set_timeouts(cza_ct_timeouts_t timeouts);
      for (int c = 0; c < TIMEOUT_CLASSES; c++) model.timeout[c] = timeouts[c];
    endfunction

    function void begin_op(longint cycle);
      model.op.first = STEPS * cycle;
      model.op.last = STEPS * (cycle + slack);
      model.choice.delete();
      model.touched.delete();
      model.undo.delete();
      model.logging = 1'b0;
      model.flush_running = flush_active;
      model.flush_zone_only = flush_zone_only;
      model.flush_zone = flush_zone;
      model.flush_window.first = 0;
      model.flush_window.last = 0;
      if (flush_active) model.choice[-1] = 1;
      model.expected.delete();
      model.early.delete();
      model.early_cycle.delete();
    endfunction

    function void end_op();
      events.delete();
      foreach (model.expected[i]) events.push_back(model.expected[i].ev);
      model.expected.delete();
    endfunction

    function cza_ct_result_t packet(longint cycle, cza_ct_req_t req);
      longint expired;
      begin_op(cycle);
      expired = model.count["expired"];
      model.op_kind = 0;
      model.op_req = req;
      model.count["packets"]++;
      model.run_op();
      relocation_expiries += model.count["expired"] - expired;
      end_op();
      return cza_ct_result_t'({model.out_words[1], model.out_words[0]});
    endfunction

    function void scan(longint cycle, int row);
      int index;
      begin_op(cycle);
      for (int w = 0; w < WAYS; w++) begin
        for (int s = 0; s < SLOTS; s++) begin
          index = model.index_of(bank, w, row, s);
          if (model.slots[index].entry.valid && model.past_timeout(index)) model.expire(index);
        end
      end
      end_op();
    endfunction

    function automatic cza_ct_req_t request_of(cza_ct_key_t key, logic orientation);
      cza_ct_req_t req;
      req = '0;
      req.zone = key.zone;
      req.family = key.family;
      req.protocol = key.protocol;
      req.src_addr = orientation ? key.addr_hi : key.addr_lo;
      req.dst_addr = orientation ? key.addr_lo : key.addr_hi;
      req.src_port = orientation ? key.port_hi : key.port_lo;
      req.dst_port = orientation ? key.port_lo : key.port_hi;
      return req;
    endfunction

    function void payload_of(cza_ct_req_t req);
      model.op_payload.delete();
      model.op_payload.push_back({req.protocol, 7'd0, req.family, req.zone});
      for (int w = 0; w < 4; w++) model.op_payload.push_back(req.src_addr[32*w+:32]);
      for (int w = 0; w < 4; w++) model.op_payload.push_back(req.dst_addr[32*w+:32]);
      model.op_payload.push_back({req.dst_port, req.src_port});
    endfunction

    function expected_rsp_t command(longint cycle, cza_ct_maint_req_t op);
      expected_rsp_t answer;
      cza_ct_req_t req;
      int index, handle;
      logic [31:0] status;
      longint expired;
      answer.rsp = '0;
      answer.check_handle = 1'b0;
      answer.check_entry = 1'b0;
      answer.check_removed = 1'b0;
      answer.seen_lo = 0;
      answer.seen_hi = 0;
      begin_op(cycle);
      expired = model.count["expired"];

      if (op.op == MAINT_FLUSH_ROW) begin
        answer.check_removed = 1'b1;
        for (int w = 0; w < WAYS; w++) begin
          for (int s = 0; s < SLOTS; s++) begin
            index = model.index_of(bank, w, int'(op.row0), s);
            if (model.slots[index].entry.valid
                && (!op.zone_only || model.slots[index].entry.key.zone == op.zone)) begin
              model.clear_slot(index);
              answer.rsp.removed++;
            end
          end
        end
        end_op();
        return answer;
      end

      req = request_of(op.key, op.orientation);
      model.op_kind = 1;
      payload_of(req);
      case (op.op)
        MAINT_INSERT: begin
          model.op_opcode = 8'h01;
          model.op_length = 12;
          model.op_payload.push_back(32'({op.established, op.state}));
          model.op_payload.push_back(op.mark);
        end
        MAINT_DELETE: begin
          model.op_opcode = 8'h02;
          model.op_length = 10;
        end
        MAINT_LOOKUP: begin
          model.op_opcode = 8'h03;
          model.op_length = 10;
        end
        MAINT_SET_MARK: begin
          model.op_opcode = 8'h05;
          model.op_length = 11;
          model.op_payload.push_back(op.mark);
        end
        default: begin
          model.op_opcode = 8'h04;
          model.op_length = 1;
          model.op_payload.delete();
          model.op_payload.push_back(32'(m_handle(bank, int'(op.way), int'(op.row0), int'(op.slot))));
        end
      endcase
      while (model.op_payload.size() < 12) model.op_payload.push_back(32'h0);
      model.run_op();
      relocation_expiries += model.count["expired"] - expired;
      end_op();

      status = model.out_words[0];
      case (status)
        32'(STATUS_EXISTS): answer.rsp.status = MAINT_EXISTS;
        32'(STATUS_NOT_FOUND): answer.rsp.status = MAINT_NOT_FOUND;
        32'(STATUS_FULL): answer.rsp.status = MAINT_FULL;
        default: answer.rsp.status = MAINT_OK;
      endcase
      if (op.op == MAINT_READ) begin
        handle = m_handle(bank, int'(op.way), int'(op.row0), int'(op.slot));
      end else if (status == 32'(STATUS_OK) || status == 32'(STATUS_EXISTS)) begin
        handle = int'(model.out_words[1]);
        answer.check_handle = 1'b1;
      end else begin
        return answer;
      end
      answer.rsp.handle = cza_ct_handle_t'(handle);
      if (op.op inside {MAINT_READ, MAINT_LOOKUP}) begin
        index = model.index_of_handle(handle);
        answer.check_entry = 1'b1;
        if (model.slots[index].entry.valid) begin
          answer.rsp.entry = model.slots[index].entry;
          answer.seen_lo = model.slots[index].seen_lo;
          answer.seen_hi = model.slots[index].seen_hi;
        end
      end
      return answer;
    endfunction

    // a packet applied to a copy; the copy shows what the packet would move or remove
    function ct_bank_ref trial(longint cycle, cza_ct_req_t req);
      ct_bank_ref copy;
      cza_ct_result_t result;
      copy = new this;
      copy.model = model.clone();
      result = copy.packet(cycle, req);
      return copy;
    endfunction

    function void moved_keys(ct_bank_ref copy, output cza_ct_key_t keys[$]);
      keys.delete();
      foreach (model.slots[i]) begin
        if (model.slots[i].entry.valid && copy.model.slots[i].entry.key != model.slots[i].entry.key) begin
          keys.push_back(model.slots[i].entry.key);
        end
      end
    endfunction

    function int occupancy();
      int n = 0;
      for (int w = 0; w < WAYS; w++) begin
        for (int r = 0; r < rows; r++) begin
          for (int s = 0; s < SLOTS; s++) n += model.slots[model.index_of(bank, w, r, s)].entry.valid;
        end
      end
      return n;
    endfunction

    function longint count(string name);
      return model.count[name];
    endfunction

  endclass

endpackage
