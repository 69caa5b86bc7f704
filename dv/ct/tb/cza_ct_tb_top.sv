module cza_ct_tb_top #(
  parameter int BANKS = 8,
  parameter int ROWS = 256,
  parameter int EVENT_FIFO = 64,
  parameter int INFLIGHT = 64
);

  import cza_ct_pkg::*;
  import cza_ct_model_pkg::*;

  function automatic cza_ct_cfg_t tb_cfg();
    cza_ct_cfg_t cfg;
    cfg = CT_CFG_SHIPPED;
    cfg.banks = BANKS;
    cfg.rows = ROWS;
    cfg.event_fifo_entries = EVENT_FIFO;
    cfg.inflight = INFLIGHT;
    return cfg;
  endfunction

  localparam cza_ct_cfg_t CFG = tb_cfg();
  localparam int unsigned ENTRIES = BANKS * ROWS * 8;

  logic clk;

  initial clk = 1'b0;

  always #5 clk = ~clk;

  cza_ct_tb_if tb_if (.clk(clk));

  cza_ct_top #(
    .CFG(CFG)
  ) dut (
    .clk_i(clk),
    .rst_ni(tb_if.rst_n),
    .req_valid_i(tb_if.req_valid),
    .req_ready_o(tb_if.req_ready),
    .req_i(tb_if.req),
    .result_valid_o(tb_if.result_valid),
    .result_ready_i(tb_if.result_ready),
    .result_o(tb_if.result),
    .event_valid_o(tb_if.event_valid),
    .event_ready_i(tb_if.event_ready),
    .event_o(tb_if.event_data),
    .axil_req_i(tb_if.axil_req),
    .axil_rsp_o(tb_if.axil_rsp)
  );

  // interface rules of the ports
  property stable_until_taken(logic valid, logic ready, logic [511:0] data);
    @(posedge clk) disable iff (!tb_if.rst_n) valid && !ready |=> valid && $stable(data);
  endproperty

  assert property (stable_until_taken(tb_if.result_valid, tb_if.result_ready, 512'(tb_if.result)))
  else $error("result changed or withdrawn before it was taken");

  assert property (stable_until_taken(tb_if.event_valid, tb_if.event_ready, 512'(tb_if.event_data)))
  else $error("event changed or withdrawn before it was taken");

  // a procedural check, so that it stays on while the design's assertions are off
  always @(posedge clk) begin
    if (!tb_if.rst_n && tb_if.first_edge_done &&
        (tb_if.req_ready || tb_if.result_valid || tb_if.event_valid || tb_if.axil_rsp.aw_ready ||
         tb_if.axil_rsp.w_ready || tb_if.axil_rsp.b_valid || tb_if.axil_rsp.ar_ready || tb_if.axil_rsp.r_valid)) begin
      $error("ready or valid output high in reset: request ready %b, result %b, event %b, axi %b%b%b%b%b",
             tb_if.req_ready, tb_if.result_valid, tb_if.event_valid, tb_if.axil_rsp.aw_ready,
             tb_if.axil_rsp.w_ready, tb_if.axil_rsp.b_valid, tb_if.axil_rsp.ar_ready, tb_if.axil_rsp.r_valid);
    end
  end

  typedef struct {
    cza_ct_req_t req;
    cza_ct_key_t key;
    longint accepted;
    int ahead;
  } tb_packet_t;

  typedef struct {
    cza_ct_event_t ev;
    longint cycle;
    bit known;
    m_origin_t origin;
  } tb_event_record_t;

  class tb_command;
    logic [7:0] opcode;
    int length;
    logic [15:0] tag;
    logic [31:0] payload[$];
    bit key_command = 1'b0;
    cza_ct_key_t key;
    int read_bank = -1;
    int position = -1;
    int racing = 0;
    bit aborted = 1'b0;
    bit refused = 1'b0;
    bit flush_zone_only;
    logic [15:0] flush_zone;
    longint started = 0;
    longint written = -1;
    longint answered = -1;
    longint level_seen = -1;
    tb_packet_t deferred[$];
    cza_ct_result_t deferred_results[$];
    longint deferred_taken[$];
    int waiting = 0;
    bit words_read = 1'b0;
    logic [31:0] response[$];
    cza_ct_status_e status;
    bit done = 1'b0;
  endclass

  class tb_env;

    virtual cza_ct_tb_if vif;
    ct_model model;

    string test_name = "";
    longint cycle = 0;
    longint watchdog_limit = 3_000_000;
    int errors = 0;
    bit test_over = 1'b0;
    longint reset_released = 0;

    // request stream
    cza_ct_req_t send_queue[$];
    int offer_percent = 100;
    bit hold_requests = 1'b0;
    tb_packet_t inflight[$];
    longint accepted = 0;

    // result and event sinks
    int result_ready_percent = 100;
    bit result_hold = 1'b0;
    int event_ready_percent = 100;
    bit event_hold = 1'b0;
    longint results = 0;
    longint events_taken = 0;
    longint status_count[5];
    cza_ct_result_t last_result[$];
    bit keep_results = 1'b0;

    // measurement of the result stream
    bit measuring = 1'b0;
    longint measure_cycles = 0;
    longint measure_results = 0;
    longint latency_max = 0;

    // worst latency while the result port has been ready since no request was last in
    // flight, kept apart for the stretches in which a command was outstanding
    bit ready_run = 1'b1;
    bit command_run = 1'b0;
    longint worst_latency[2] = '{-1, -1};
    longint worst_taken[2];
    tb_packet_t worst_packet[2];
    cza_ct_result_t worst_result[2];

    // expiry events with the tick they arrived in, for the aging test
    bit log_expiries = 1'b0;
    cza_ct_event_t expiry_log[$];
    longint expiry_tick[$];
    longint expiry_cycle[$];

    // commands
    tb_command outstanding[$];
    tb_command pending[$];
    tb_command answered[$];
    int next_tag = 1;
    bit write_busy = 1'b0;
    bit read_busy = 1'b0;
    bit poll_responses = 1'b1;
    bit open_payload = 1'b0;

    bit aging_sweep = 1'b0;
    bit streaming = 1'b0;

    // events of each bank in arrival order, checked against the order of the operations
    // that raised them once the model has matched them
    tb_event_record_t bank_events[16][$];
    longint order_time[16];
    m_source_e order_source[16];
    longint order_current[16];
    longint order_last[16][3];
    longint order_checked = 0;
    longint order_switches = 0;

    function new(virtual cza_ct_tb_if tb_vif);
      vif = tb_vif;
      model = new(BANKS, ROWS);
    endfunction

    // verdict

    function void fail(string reason);
      errors++;
      if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, reason);
      if ($test$plusargs("STOP_ON_ERROR")) begin
        $display("TEST FAIL %s: stopped at the first error", test_name);
        $finish;
      end
    endfunction

    function void figure(string text);
      $display("FIGURE %s", text);
    endfunction

    function void model_errors();
      while (model.errors.size() > 0) fail(model.errors.pop_front());
      while (model.resolved_event.size() > 0) begin
        cza_ct_event_t ev;
        m_origin_t origin;
        int bank;
        ev = model.resolved_event.pop_front();
        origin = model.resolved_origin.pop_front();
        bank = int'(ev.handle[15:12]);
        for (int i = 0; i < bank_events[bank].size(); i++) begin
          if (!bank_events[bank][i].known && bank_events[bank][i].ev == ev) begin
            bank_events[bank][i].known = 1'b1;
            bank_events[bank][i].origin = origin;
            break;
          end
        end
        check_event_order(bank, 1'b0);
      end
    endfunction

    // event order of one bank

    function void reset_event_order();
      for (int bank = 0; bank < 16; bank++) begin
        bank_events[bank].delete();
        order_time[bank] = 0;
        order_source[bank] = M_BY_PACKET;
        order_current[bank] = -1;
        for (int source = 0; source < 3; source++) order_last[bank][source] = -1;
      end
    endfunction

    // a bank emits its events in operation order: each event's operation follows the one
    // before it in its own source's order, and some issue cycle inside every operation's
    // window keeps the cycles in event order. Events of one operation may leave in any order.
    // With all set, events the model never matched are passed over.
    function void check_event_order(int bank, bit all);
      tb_event_record_t record;
      longint issue;
      bit same;
      string kind;
      while (bank_events[bank].size() > 0) begin
        if (!bank_events[bank][0].known) begin
          if (!all) return;
          void'(bank_events[bank].pop_front());
          continue;
        end
        record = bank_events[bank].pop_front();
        kind = (record.ev.kind == EVENT_CREATE) ? "creation" : "expiry";
        order_checked++;
        same = record.origin.order < 0 ||
               (record.origin.source == order_source[bank] && record.origin.order == order_current[bank]);
        if (!same) begin
          if (record.origin.order <= order_last[bank][record.origin.source]) begin
            fail($sformatf("bank %0d: %s event of handle %04h taken in cycle %0d out of operation order (%s %0d after %0d)",
                           bank, kind, record.ev.handle,
                           record.cycle, record.origin.source.name(), record.origin.order,
                           order_last[bank][record.origin.source]));
          end
          if (order_current[bank] >= 0 && record.origin.source != order_source[bank]) order_switches++;
          order_last[bank][record.origin.source] = record.origin.order;
          order_source[bank] = record.origin.source;
          order_current[bank] = record.origin.order;
        end
        issue = (record.origin.first > order_time[bank]) ? record.origin.first : order_time[bank];
        if (issue > record.origin.last) begin
          fail($sformatf("bank %0d: %s event of handle %04h taken in cycle %0d comes from an operation issued in cycles %0d to %0d, before one in cycle %0d or later whose event came first",
                         bank, kind, record.ev.handle,
                         record.cycle, record.origin.first, record.origin.last, order_time[bank]));
        end else begin
          order_time[bank] = issue;
        end
      end
    endfunction

    // stimulus helpers

    function cza_ct_req_t connection(int id, bit reply, logic [7:0] protocol = 8'd17,
                                     logic [15:0] zone = 16'h0);
      cza_ct_req_t req;
      req = '0;
      req.zone = zone;
      req.protocol = protocol;
      req.family = id[0];
      req.src_addr = {80'h0, 16'hffff, 8'd10, 8'(id >> 16), 8'(id >> 8), 8'(id)};
      req.dst_addr = {80'h0, 16'hffff, 8'd192, 8'd168, 8'(id * 7 >> 8), 8'(id * 13)};
      req.src_port = 16'(1024 + id * 31);
      req.dst_port = 16'(id % 3 == 0 ? 80 : 443 + id);
      if (protocol == 8'd1) req.dst_port = 16'h0;
      if (reply) begin
        req.src_addr = req.dst_addr;
        req.dst_addr = {80'h0, 16'hffff, 8'd10, 8'(id >> 16), 8'(id >> 8), 8'(id)};
        req.src_port = req.dst_port;
        req.dst_port = 16'(1024 + id * 31);
      end
      req.mark = 32'(id) ^ 32'h5a00_0000;
      return req;
    endfunction

    function cza_ct_req_t random_request(logic [7:0] protocol);
      cza_ct_req_t req;
      req = '0;
      req.zone = 16'($urandom_range(0, 3));
      req.family = 1'($urandom);
      req.protocol = protocol;
      req.src_addr = {$urandom, $urandom, $urandom, $urandom};
      req.dst_addr = {$urandom, $urandom, $urandom, $urandom};
      req.src_port = 16'($urandom);
      req.dst_port = 16'($urandom);
      req.mark = $urandom;
      return req;
    endfunction

    function cza_ct_req_t flip(cza_ct_req_t req);
      cza_ct_req_t other;
      other = req;
      other.src_addr = req.dst_addr;
      other.dst_addr = req.src_addr;
      other.src_port = req.dst_port;
      other.dst_port = req.src_port;
      return other;
    endfunction

    function cza_ct_req_t with_flags(cza_ct_req_t req, bit syn, bit ack, bit fin, bit rst, bit commit);
      req.flags = '{syn: syn, ack: ack, fin: fin, rst: rst};
      req.commit = commit;
      return req;
    endfunction

    function int bank_of(cza_ct_req_t req);
      int bank, row0, row1;
      model.locate(m_canonical(req), bank, row0, row1);
      return bank;
    endfunction

    // cycle loop: every stream decides at the falling edge, so a handshake seen here is
    // taken by the design at the next rising edge
    task run_streams();
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (cycle > watchdog_limit && !test_over) begin
          $display("TEST FAIL %s: watchdog after %0d cycles", test_name, cycle);
          $finish;
        end
        if (!vif.rst_n) begin
          vif.req_valid = 1'b0;
          vif.result_ready = 1'b0;
          vif.event_ready = 1'b0;
          continue;
        end
        ready_run = inflight.size() == 0 || (ready_run && vif.result_ready);
        command_run = outstanding.size() > 0 || (command_run && inflight.size() > 0);
        drive_requests();
        sink_results();
        sink_events();
        if (measuring) measure_cycles++;
        if (aging_sweep && cycle % 1024 == 0) begin
          model.sweep(cycle, 4096);
          model_errors();
        end
      end
    endtask

    function void drive_requests();
      tb_packet_t packet;
      if (send_queue.size() > 0 && !hold_requests && $urandom_range(1, 100) <= offer_percent) begin
        vif.req = send_queue[0];
        vif.req_valid = 1'b1;
      end else begin
        vif.req_valid = 1'b0;
        // a withdrawn offer carries other data, which must not matter
        vif.req = random_request(8'd6);
      end
      if (vif.req_valid && vif.req_ready) begin
        packet.req = send_queue.pop_front();
        packet.key = m_canonical(packet.req);
        packet.accepted = cycle;
        packet.ahead = inflight.size();
        inflight.push_back(packet);
        accepted++;
      end
    endfunction

    function void sink_results();
      bit ready;
      ready = !result_hold && $urandom_range(1, 100) <= result_ready_percent;
      vif.result_ready = ready;
      if (!(ready && vif.result_valid)) return;
      if (inflight.size() == 0) begin
        fail($sformatf("result %p with no request in flight", vif.result));
        return;
      end
      check_result(inflight.pop_front(), vif.result);
    endfunction

    static function string result_text(cza_ct_result_t result);
      return $sformatf("%s reply %0d handle %04h state %0d established %0d mark %h", result.status.name(),
                       result.reply, result.handle, result.state, result.established, result.mark);
    endfunction

    // debugging aid: the model's rows of the packet's bank that the region tests use
    function void dump_region(tb_packet_t packet);
      int bank, row0, row1;
      model.locate(packet.key, bank, row0, row1);
      $display("DUMP cycle %0d accepted %0d mark %h rows %0d %0d flush %0d", cycle, packet.accepted,
               packet.req.mark, row0, row1, model.flush_running);
      for (int way = 0; way < 2; way++) begin
        for (int row = 0; row < ROWS; row++) begin
          string text = "";
          bit any = 1'b0;
          for (int slot = 0; slot < 4; slot++) begin
            m_slot_t value;
            value = model.slots[model.index_of(bank, way, row, slot)];
            if (value.entry.valid) any = 1'b1;
            text = {text, value.entry.valid ? $sformatf(" %3h/z%0d/a%0d", value.entry.mark, value.entry.key.zone,
                                                        value.entry.alternate) : "    -      "};
          end
          if (any) $display("DUMP   way %0d row %0d:%s", way, row, text);
        end
      end
    endfunction

    // states before the last few packets whose outcome more than one variant of the
    // uncertain entries could explain, and every packet and event since the oldest, so that
    // a later contradiction can take another of those variants
    localparam int unsigned CHECKPOINTS = 6;
    ct_model checkpoint[$];
    int checkpoint_position[$];
    tb_packet_t replay_packets[$];
    cza_ct_result_t replay_results[$];
    longint replay_taken[$];
    cza_ct_event_t replay_events[$];
    longint replay_event_cycles[$];
    int replay_event_stamps[$];

    function void forget();
      checkpoint.delete();
      checkpoint_position.delete();
      replay_packets.delete();
      replay_results.delete();
      replay_taken.delete();
      replay_events.delete();
      replay_event_cycles.delete();
      replay_event_stamps.delete();
    endfunction

    function void remember(tb_packet_t packet, cza_ct_result_t result);
      if (model.ambiguous()) begin
        ct_model earlier;
        earlier = model.clone();
        earlier.restore();
        earlier.count["packets"]--;
        checkpoint.push_back(earlier);
        checkpoint_position.push_back(replay_packets.size());
        if (checkpoint.size() > CHECKPOINTS) begin
          int drop;
          void'(checkpoint.pop_front());
          void'(checkpoint_position.pop_front());
          drop = checkpoint_position[0];
          foreach (checkpoint_position[i]) checkpoint_position[i] -= drop;
          repeat (drop) begin
            void'(replay_packets.pop_front());
            void'(replay_results.pop_front());
            void'(replay_taken.pop_front());
          end
          while (replay_event_stamps.size() > 0 && replay_event_stamps[0] < drop) begin
            void'(replay_events.pop_front());
            void'(replay_event_cycles.pop_front());
            void'(replay_event_stamps.pop_front());
          end
          foreach (replay_event_stamps[i]) replay_event_stamps[i] -= drop;
        end
      end
      if (checkpoint.size() == 0) return;
      replay_packets.push_back(packet);
      replay_results.push_back(result);
      replay_taken.push_back(cycle);
      if (replay_packets.size() > 512) forget();
    endfunction

    // one other variant at one of the remembered packets, newest first
    function bit replay(tb_packet_t packet, cza_ct_result_t result);
      ct_model trial;
      cza_ct_result_t expected;
      bit ok;
      for (int level = checkpoint.size() - 1; level >= 0; level--) begin
        int start;
        start = checkpoint_position[level];
        for (int skip = 1; skip <= 8; skip++) begin
          trial = checkpoint[level].clone();
          trial.skip_matches = skip;
          ok = trial.apply_packet(replay_packets[start].req,
                                  '{replay_packets[start].accepted, replay_taken[start]},
                                  replay_results[start], expected);
          trial.skip_matches = 0;
          for (int p = start + 1; p < replay_packets.size() && ok; p++) begin
            ok = trial.apply_packet(replay_packets[p].req, '{replay_packets[p].accepted, replay_taken[p]},
                                    replay_results[p], expected);
          end
          if (ok) ok = trial.apply_packet(packet.req, '{packet.accepted, cycle}, result, expected);
          if (ok) begin
            foreach (replay_events[e]) begin
              if (replay_event_stamps[e] > start) void'(trial.take_event(replay_events[e], replay_event_cycles[e]));
            end
            trial.errors.delete();
            model = trial;
            forget();
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // a key command meets the packets of its key, and a read by handle every packet of its bank
    function bit races(tb_command command, tb_packet_t packet);
      if (command.key_command) return command.key == packet.key;
      if (command.read_bank >= 0) return bank_of_key(packet.key) == command.read_bank;
      return 1'b0;
    endfunction

    function int bank_of_key(cza_ct_key_t key);
      int bank, row0, row1;
      model.locate(key, bank, row0, row1);
      return bank;
    endfunction

    function void check_result(tb_packet_t packet, cza_ct_result_t result);
      cza_ct_result_t expected;
      results++;
      if (int'(result.status) < 5) status_count[int'(result.status)]++;
      if (keep_results) last_result.push_back(result);
      if (measuring) begin
        measure_results++;
        if (cycle - packet.accepted > latency_max) latency_max = cycle - packet.accepted;
      end
      if (ready_run && cycle - packet.accepted > worst_latency[command_run]) begin
        worst_latency[command_run] = cycle - packet.accepted;
        worst_taken[command_run] = cycle;
        worst_packet[command_run] = packet;
        worst_result[command_run] = result;
      end
      // a command answered while packets of its key were in flight waits for their results;
      // packets accepted after its answer wait behind it until it is checked
      foreach (pending[i]) begin
        if (races(pending[i], packet)) begin
          tb_command command;
          command = pending[i];
          command.deferred.push_back(packet);
          command.deferred_results.push_back(result);
          command.deferred_taken.push_back(cycle);
          if (packet.accepted <= command.answered) command.waiting--;
          if (command.waiting == 0 && command.words_read) begin
            pending.delete(i);
            check_response(command);
            command.done = 1'b1;
          end
          return;
        end
      end
      foreach (outstanding[i]) begin
        if (races(outstanding[i], packet) && outstanding[i].written >= 0) begin
          outstanding[i].deferred.push_back(packet);
          outstanding[i].deferred_results.push_back(result);
          outstanding[i].deferred_taken.push_back(cycle);
          return;
        end
      end
      if ($test$plusargs("DUMP")) dump_region(packet);
      if (model.apply_packet(packet.req, '{packet.accepted, cycle}, result, expected)) begin
        remember(packet, result);
      end else if (!replay(packet, result)) begin
        fail($sformatf("result of request accepted in cycle %0d: seen %s, expected %s (key %h)",
                       packet.accepted, result_text(result), result_text(expected), packet.key));
        forget();
      end
      model_errors();

      // a flush answered while packets were in flight ends after their results
      foreach (pending[i]) begin
        if (pending[i].opcode == OPCODE_FLUSH && packet.accepted <= pending[i].answered) begin
          tb_command command;
          command = pending[i];
          command.waiting--;
          if (command.waiting == 0 && command.words_read) begin
            pending.delete(i);
            check_response(command);
            command.done = 1'b1;
          end
          break;
        end
      end
    endfunction

    function void sink_events();
      tb_event_record_t record;
      bit ready;
      ready = !event_hold && $urandom_range(1, 100) <= event_ready_percent;
      vif.event_ready = ready;
      if (!(ready && vif.event_valid)) return;
      events_taken++;
      if (log_expiries && vif.event_data.kind == EVENT_EXPIRE) begin
        expiry_log.push_back(vif.event_data);
        expiry_tick.push_back(model.tick_at(cycle));
        expiry_cycle.push_back(cycle);
      end
      record.ev = vif.event_data;
      record.cycle = cycle;
      record.known = 1'b0;
      bank_events[int'(vif.event_data.handle[15:12])].push_back(record);
      void'(model.take_event(vif.event_data, cycle));
      if (checkpoint.size() > 0) begin
        replay_events.push_back(vif.event_data);
        replay_event_cycles.push_back(cycle);
        replay_event_stamps.push_back(replay_packets.size());
      end
      model_errors();
    endfunction

    // axi4-lite master; order 0 sends address and data together, 1 the address first, 2
    // the data first. A reset ends an access with response 3.
    task axil_write(logic [11:0] address, logic [31:0] data, output logic [1:0] response,
                    input int order = 0);
      bit address_done, data_done;
      wait (!write_busy);
      write_busy = 1'b1;
      @(negedge vif.clk);
      vif.axil_req.aw_addr = address;
      vif.axil_req.w_data = data;
      vif.axil_req.w_strb = 4'hf;
      vif.axil_req.aw_valid = order != 2;
      vif.axil_req.w_valid = order != 1;
      address_done = 1'b0;
      data_done = 1'b0;
      response = 2'b11;
      while (!(address_done && data_done)) begin
        if (!vif.rst_n) break;
        if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) address_done = 1'b1;
        if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) data_done = 1'b1;
        @(negedge vif.clk);
        if (address_done) vif.axil_req.aw_valid = 1'b0;
        if (data_done) vif.axil_req.w_valid = 1'b0;
        if (order == 1 && address_done && !data_done) vif.axil_req.w_valid = 1'b1;
        if (order == 2 && data_done && !address_done) vif.axil_req.aw_valid = 1'b1;
      end
      vif.axil_req.b_ready = 1'b1;
      while (vif.rst_n) begin
        if (vif.axil_rsp.b_valid) begin
          response = vif.axil_rsp.b_resp;
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.axil_req.aw_valid = 1'b0;
      vif.axil_req.w_valid = 1'b0;
      vif.axil_req.b_ready = 1'b0;
      write_busy = 1'b0;
    endtask

    task axil_read(logic [11:0] address, output logic [31:0] data, output logic [1:0] response);
      wait (!read_busy);
      read_busy = 1'b1;
      @(negedge vif.clk);
      vif.axil_req.ar_addr = address;
      vif.axil_req.ar_valid = 1'b1;
      response = 2'b11;
      data = '0;
      while (vif.rst_n && !vif.axil_rsp.ar_ready) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.axil_req.ar_valid = 1'b0;
      vif.axil_req.r_ready = 1'b1;
      while (vif.rst_n) begin
        if (vif.axil_rsp.r_valid) begin
          data = vif.axil_rsp.r_data;
          response = vif.axil_rsp.r_resp;
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.axil_req.ar_valid = 1'b0;
      vif.axil_req.r_ready = 1'b0;
      read_busy = 1'b0;
    endtask

    task reg_write(logic [11:0] address, logic [31:0] data, logic [1:0] expected = 2'b00);
      logic [1:0] response;
      axil_write(address, data, response, int'($urandom_range(0, 2)));
      // response 3: a reset ended the access
      if (response != expected && response != 2'b11) begin
        fail($sformatf("write of %h to %03h answered %0d, expected %0d", data, address, response, expected));
      end
    endtask

    task reg_read(logic [11:0] address, output logic [31:0] data, input logic [1:0] expected = 2'b00);
      logic [1:0] response;
      axil_read(address, data, response);
      if (response != expected && response != 2'b11) begin
        fail($sformatf("read of %03h answered %0d, expected %0d", address, response, expected));
      end
    endtask

    task reg_expect(logic [11:0] address, logic [31:0] value, string what);
      logic [31:0] data;
      reg_read(address, data);
      if (data != value) fail($sformatf("%s (%03h) reads %h, expected %h", what, address, data, value));
    endtask

    task set_tick_period(int period);
      logic [1:0] response;
      forget();
      axil_write(REG_TICK_PERIOD, 32'(period), response);
      if (response != 2'b00) fail($sformatf("tick period %0d refused", period));
      else model.set_period(cycle, period);
    endtask

    task set_timeout(int index, int value);
      forget();
      reg_write(12'(REG_TIMEOUT + 4 * index), 32'(value));
      model.timeout[index] = 16'(value);
    endtask

    task set_control(bit enable, bit loose, bit create_events, bit expire_events);
      forget();
      reg_write(REG_CONTROL, {28'h0, expire_events, create_events, loose, enable});
      model.loose = loose;
      model.create_events = create_events;
      model.expire_events = expire_events;
    endtask

    // commands

    function tb_command key_command(logic [7:0] opcode, cza_ct_req_t req, logic [31:0] extra[$] = {});
      tb_command command;
      command = new();
      command.opcode = opcode;
      command.payload = '{{req.protocol, 7'h0, req.family, req.zone}, req.src_addr[31:0],
                          req.src_addr[63:32], req.src_addr[95:64], req.src_addr[127:96],
                          req.dst_addr[31:0], req.dst_addr[63:32], req.dst_addr[95:64],
                          req.dst_addr[127:96], {req.dst_port, req.src_port}};
      foreach (extra[i]) command.payload.push_back(extra[i]);
      command.length = command.payload.size();
      command.key_command = 1'b1;
      command.key = m_canonical(req);
      return command;
    endfunction

    function tb_command plain_command(logic [7:0] opcode, logic [31:0] payload[$]);
      tb_command command;
      command = new();
      command.opcode = opcode;
      command.payload = payload;
      command.length = payload.size();
      if (opcode == OPCODE_READ && payload.size() == 1 && int'(payload[0][15:12]) < BANKS &&
          int'(payload[0][10:2]) < ROWS) begin
        command.read_bank = int'(payload[0][15:12]);
      end
      return command;
    endfunction

    // writes a command; words beyond send_words are left out, so the command stays open
    task send_command(tb_command command, int send_words = -1);
      logic [1:0] response;
      if (send_words < 0) send_words = command.payload.size();
      command.tag = 16'(next_tag++);
      if (open_payload && outstanding.size() > 0) outstanding[$].aborted = 1'b1;
      command.started = cycle;
      if (command.opcode == OPCODE_FLUSH && command.length == 1 && command.payload.size() == 1) begin
        command.flush_zone_only = command.payload[0][0];
        command.flush_zone = command.payload[0][31:16];
        model.flush_running = 1'b1;
        model.flush_window = '{cycle, 64'h4000_0000_0000_0000};
        model.flush_zone_only = command.flush_zone_only;
        model.flush_zone = command.flush_zone;
        model.flush_removed = 0;
        model.flush_written = 64'h4000_0000_0000_0000;
      end
      forget();
      outstanding.push_back(command);
      axil_write(REG_CMD_HEADER, {command.tag, 8'(command.length), command.opcode}, response,
                 int'($urandom_range(0, 2)));
      if (response != 2'b00) begin
        fail($sformatf("command header %0d refused", command.tag));
        command.refused = 1'b1;
      end
      open_payload = send_words < command.length;
      for (int w = 0; w < send_words; w++) begin
        axil_write(REG_CMD_DATA, command.payload[w], response, int'($urandom_range(0, 2)));
        if (response != 2'b00) fail($sformatf("command %0d word %0d refused", command.tag, w));
      end
      command.written = cycle;
      if (command.opcode == OPCODE_FLUSH && command.length == 1 && command.payload.size() == 1) begin
        model.flush_written = cycle;
      end
    endtask

    task wait_command(tb_command command, int limit = 100000);
      longint start;
      start = cycle;
      while (!command.done && cycle - start < limit) @(negedge vif.clk);
      if (!command.done) fail($sformatf("no response to command %0d", command.tag));
    endtask

    task run_command(tb_command command);
      send_command(command);
      wait_command(command);
    endtask

    // reads responses in order and checks each against the model
    task poll();
      logic [31:0] level, header, word;
      longint level_cycle;
      tb_command command;
      forever begin
        @(negedge vif.clk);
        if (!poll_responses || outstanding.size() == 0 || !vif.rst_n) continue;
        reg_read(REG_RSP_LEVEL, level);
        // the level was sampled before this cycle, so the response was already in the FIFO
        level_cycle = cycle;
        if (level == 0 || !vif.rst_n) continue;
        reg_read(REG_RSP_DATA, header);
        if (!vif.rst_n || outstanding.size() == 0) continue;
        command = outstanding.pop_front();
        command.answered = cycle;
        command.level_seen = level_cycle;
        command.waiting = 0;
        if ((command.key_command || command.read_bank >= 0) && !command.aborted) begin
          foreach (inflight[i]) if (races(command, inflight[i])) command.waiting++;
        end
        if (command.opcode == OPCODE_FLUSH && command.length == 1 && !command.aborted) begin
          command.waiting = inflight.size();
        end
        if (command.waiting > 0 || command.key_command || command.read_bank >= 0) pending.push_back(command);
        command.response.delete();
        command.response.push_back(32'(header[7:0]));
        for (int w = 0; w < int'(header[15:8]); w++) begin
          reg_read(REG_RSP_DATA, word);
          command.response.push_back(word);
        end
        if (header[31:16] != command.tag) begin
          fail($sformatf("response tag %0d, expected %0d", header[31:16], command.tag));
        end
        command.words_read = 1'b1;
        if (command.waiting == 0) begin
          foreach (pending[i]) if (pending[i] == command) pending.delete(i);
          check_response(command);
          command.done = 1'b1;
        end
        answered.push_back(command);
        if (answered.size() > 64) void'(answered.pop_front());
      end
    endtask

    function void check_response(tb_command command);
      string text;
      bit ok;
      int last_position;
      ct_model trial;
      forget();
      command.status = cza_ct_status_e'(command.response[0][7:0]);
      model.count["commands"]++;
      if (command.response[0][7:0] != STATUS_OK) model.count["command_errors"]++;
      if (command.aborted) begin
        if (command.response.size() != 1 || command.response[0] != STATUS_ABORTED) begin
          fail($sformatf("command %0d: response %s, expected ABORTED", command.tag,
                         ct_model::words_text(command.response)));
        end
        return;
      end
      if (command.opcode == OPCODE_FLUSH && command.length == 1) begin
        longint low, high;
        model.flush_window.last = cycle;
        model.flush(command.flush_zone_only, command.flush_zone, '{command.written, cycle},
                    command.response.size() > 1 ? longint'(command.response[1]) : 0, low, high);
        if (command.response.size() != 2 || command.response[0] != 0 ||
            command.response[1] < low || command.response[1] > high) begin
          fail($sformatf("flush %0d: response %s, expected OK and %0d to %0d entries", command.tag,
                         ct_model::words_text(command.response), low, high));
        end
        return;
      end

      // packets of the same key taken while the command ran may come before or after it, and
      // those accepted after its response was seen in the FIFO come after it
      last_position = 0;
      while (last_position < command.deferred.size() &&
             command.deferred[last_position].accepted <= command.level_seen) begin
        last_position++;
      end
      for (int position = 0; position <= last_position; position++) begin
        trial = (command.deferred.size() == 0) ? model : model.clone();
        ok = 1'b1;
        for (int p = 0; p <= command.deferred.size(); p++) begin
          if (p == position) begin
            ok &= trial.apply_command(command.opcode, command.length, command.payload,
                                      '{command.written, cycle}, command.response, text);
          end
          if (p < command.deferred.size()) begin
            cza_ct_result_t expected;
            ok &= trial.apply_packet(command.deferred[p].req,
                                     '{command.deferred[p].accepted, command.deferred_taken[p]},
                                     command.deferred_results[p], expected);
          end
        end
        if (ok || position == last_position) begin
          if (!ok) begin
            fail($sformatf("command %0d (opcode %0d, %0d packets of its key in flight): response %s, expected%s",
                           command.tag, command.opcode, command.deferred.size(),
                           ct_model::words_text(command.response), text));
          end
          model = trial;
          command.position = position;
          command.racing = last_position;
          break;
        end
      end
      model_errors();
    endfunction

    // waits until every request has its result, every command its response and the event
    // port is quiet
    task drain(int quiet = 400, longint limit = 200000);
      longint start, last_event;
      start = cycle;
      while ((send_queue.size() > 0 || inflight.size() > 0 || outstanding.size() > 0 || pending.size() > 0) &&
             cycle - start < limit) begin
        @(negedge vif.clk);
      end
      last_event = events_taken;
      for (int n = 0; n < quiet; n++) begin
        @(negedge vif.clk);
        if (events_taken != last_event) begin
          last_event = events_taken;
          n = 0;
        end
        if (cycle - start > limit) break;
      end
      if (send_queue.size() > 0 || inflight.size() > 0 || outstanding.size() > 0) begin
        fail($sformatf("not drained: %0d to send, %0d in flight, %0d commands", send_queue.size(),
                       inflight.size(), outstanding.size()));
      end
    endtask

    task wait_cycles(longint n);
      repeat (n) @(negedge vif.clk);
    endtask

    // sends requests and waits until each has been accepted
    task send(cza_ct_req_t requests[$]);
      foreach (requests[i]) send_queue.push_back(requests[i]);
      while (send_queue.size() > 0) @(negedge vif.clk);
    endtask

    // reset and initialisation
    task reset(int low_cycles = 4);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      repeat (low_cycles) @(negedge vif.clk);
      inflight.delete();
      outstanding.delete();
      pending.delete();
      forget();
      open_payload = 1'b0;
      vif.rst_n = 1'b1;
      reset_released = cycle;
      model.reset(cycle);
      reset_event_order();
    endtask

    task wait_ready(int limit = 20000);
      int n = 0;
      while (!vif.req_ready && n < limit) begin
        @(negedge vif.clk);
        n++;
      end
      if (!vif.req_ready) fail("request port not ready after the initialisation walk");
    endtask

    // counters and occupancy against the model once everything has drained
    task check_counters(bit occupancy = 1'b1);
      logic [31:0] drops[2];
      if (aging_sweep) model.sweep(cycle, 0);
      model_errors();
      reg_expect(REG_PACKETS, 32'(model.count["packets"]), "PACKETS");
      reg_expect(REG_HITS, 32'(model.count["hits"]), "HITS");
      reg_expect(REG_CREATED, 32'(model.count["created"]), "CREATED");
      reg_expect(REG_TABLE_FULL, 32'(model.count["full"]), "TABLE_FULL");
      reg_expect(REG_INVALID, 32'(model.count["invalid"]), "INVALID");
      reg_expect(REG_MISSES, 32'(model.count["misses"]), "MISSES");
      if (model.expected_count(EVENT_EXPIRE, 1'b1) == 0) reg_expect(REG_EXPIRED, 32'(model.count["expired"]), "EXPIRED");
      reg_expect(REG_EVENTS, 32'(events_taken), "EVENTS");
      reg_read(REG_CREATE_DROPS, drops[0]);
      reg_read(REG_EXPIRE_DROPS, drops[1]);
      if (drops[0] != model.expected_count(EVENT_CREATE, 1'b0)) begin
        fail($sformatf("CREATE_DROPS %0d, but %0d creation events are missing", drops[0],
                       model.expected_count(EVENT_CREATE, 1'b0)));
      end
      if (drops[1] != model.expected_count(EVENT_EXPIRE, 1'b0)) begin
        fail($sformatf("EXPIRE_DROPS %0d, but %0d expiry events are missing", drops[1],
                       model.expected_count(EVENT_EXPIRE, 1'b0)));
      end
      foreach (model.early[i]) begin
        fail($sformatf("event with no cause in the model: kind %0d handle %04h state %0d mark %h key %h",
                       model.early[i].kind, model.early[i].handle, model.early[i].state, model.early[i].mark,
                       model.early[i].key));
        if (i > 4) break;
      end
      if (occupancy) reg_expect(REG_OCCUPANCY, 32'(model.occupancy()), "OCCUPANCY");
      reg_expect(REG_COMMANDS, 32'(model.count["commands"]), "COMMANDS");
      reg_expect(REG_COMMAND_ERRORS, 32'(model.count["command_errors"]), "COMMAND_ERRORS");
      for (int bank = 0; bank < BANKS; bank++) check_event_order(bank, 1'b1);
    endtask

    `include "ct_tests_traffic.svh"
    `include "ct_tests_directed.svh"
    `include "ct_tests_commands.svh"
    `include "ct_tests_order.svh"
    `include "ct_tests_cover.svh"

    task run_test();
      case (test_name)
        "registers": test_registers();
        "established": test_established();
        "line_rate_aging": test_line_rate_aging();
        "setup": test_setup();
        "capacity": test_capacity();
        "aging": test_aging();
        "both_directions": test_both_directions();
        "simultaneous_open": test_simultaneous_open();
        "packet_insert": test_packet_insert();
        "packet_delete": test_packet_delete();
        "expiry_edge": test_expiry_edge();
        "relocation": test_relocation();
        "table_full": test_table_full();
        "event_drops": test_event_drops();
        "mass_expiry": test_mass_expiry();
        "tick_changes": test_tick_changes();
        "enable_disable": test_enable_disable();
        "invalid_tcp": test_invalid_tcp();
        "backpressure": test_backpressure();
        "full_queues": test_full_queues();
        "command_errors": test_command_errors();
        "commands": test_commands();
        "reset_traffic": test_reset_traffic();
        "first_cycle": test_first_cycle();
        "matrix": test_matrix();
        "relocation_aging": test_relocation_aging();
        "relocation_flush": test_relocation_flush();
        "event_order": test_event_order();
        "read_race": test_read_race();
        "flush_create": test_flush_create();
        "second_level_expiry": test_second_level_expiry();
        "worst_latency": test_worst_latency();
        "timeout_changes": test_timeout_changes();
        "loose_changes": test_loose_changes();
        default: run_cover_test();
      endcase
    endtask

  endclass

  tb_env env;

  initial begin
    int seed;
    longint limit;
    env = new(tb_if);
    if (!$value$plusargs("TEST=%s", env.test_name)) env.test_name = "none";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    // the runner gives every line +SEED=1 first, so lines that differ only in seed use this one
    if ($value$plusargs("STIMULUS_SEED=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("WATCHDOG=%d", limit)) env.watchdog_limit = limit;
    // the design's immediate assertions see the random initial state before the first
    // clock edge, so they are switched on once reset has been applied
    $assertoff;
    fork
      env.run_streams();
      env.poll();
    join_none
    env.reset();
    $asserton;
    env.wait_ready();
    env.run_test();
    env.test_over = 1'b1;
    if (env.errors == 0) $display("TEST PASS %s", env.test_name);
    else $display("TEST FAIL %s: %0d errors", env.test_name, env.errors);
    $finish;
  end

endmodule
