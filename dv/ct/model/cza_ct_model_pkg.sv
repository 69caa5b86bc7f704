package cza_ct_model_pkg;

  import cza_ct_pkg::*;

  localparam int unsigned M_KEY_BITS = 313;
  localparam int unsigned M_HASH_BITS = 22;
  localparam int unsigned M_TICK_MARGIN = 8;
  // per row of a flush while packets wait, from the specification's pass bound
  localparam int unsigned M_FLUSH_ROW_CYCLES = 196;
  localparam int unsigned M_FLUSH_START_CYCLES = 96;
  // per row pair of a scan pass while packets wait, from the same bound
  localparam int unsigned M_SCAN_ROW_CYCLES = 196;

  typedef logic [M_HASH_BITS-1:0] m_matrix_t[M_KEY_BITS];

  // key and hash

  function automatic logic m_swapped(cza_ct_req_t req);
    logic [143:0] source, destination;
    source = {req.src_addr, req.src_port};
    destination = {req.dst_addr, req.dst_port};
    return source > destination;
  endfunction

  function automatic cza_ct_key_t m_canonical(cza_ct_req_t req);
    cza_ct_key_t key;
    logic swapped;
    swapped = m_swapped(req);
    key.zone = req.zone;
    key.family = req.family;
    key.protocol = req.protocol;
    if (swapped) begin
      key.addr_lo = req.dst_addr;
      key.addr_hi = req.src_addr;
      key.port_lo = req.dst_port;
      key.port_hi = req.src_port;
    end else begin
      key.addr_lo = req.src_addr;
      key.addr_hi = req.dst_addr;
      key.port_lo = req.src_port;
      key.port_hi = req.dst_port;
    end
    return key;
  endfunction

  function automatic logic [63:0] m_mix(logic [63:0] seed);
    logic [63:0] z;
    z = seed;
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    z = z ^ (z >> 31);
    return z;
  endfunction

  function automatic void m_reset_matrix(ref m_matrix_t matrix);
    logic [63:0] seed;
    for (int i = 0; i < M_KEY_BITS; i++) begin
      seed = 64'h2545f4914f6cdd1d + 64'h9e3779b97f4a7c15 * 64'(i + 1);
      matrix[i] = m_mix(seed)[M_HASH_BITS-1:0];
    end
  endfunction

  function automatic logic [M_HASH_BITS-1:0] m_hash(cza_ct_key_t key, const ref m_matrix_t matrix);
    logic [M_KEY_BITS-1:0] bits;
    logic [M_HASH_BITS-1:0] hash;
    bits = key;
    hash = '0;
    for (int i = 0; i < M_KEY_BITS; i++) begin
      if (bits[i]) hash ^= matrix[i];
    end
    return hash;
  endfunction

  // tcp

  typedef enum int {
    M_SYN, M_SYN_ACK, M_FIN, M_ACK, M_RST, M_NONE
  } m_class_e;

  function automatic m_class_e m_flag_class(cza_ct_flags_t flags);
    if (flags.rst) return M_RST;
    if (flags.syn && flags.ack) return M_SYN_ACK;
    if (flags.syn) return M_SYN;
    if (flags.fin) return M_FIN;
    if (flags.ack) return M_ACK;
    return M_NONE;
  endfunction

  // the tables as printed, one string per class, columns SS S2 SR ES FW CW LA TW CL
  function automatic string m_tcp_row(bit reply, m_class_e flag_class);
    if (!reply) begin
      case (flag_class)
        M_SYN: return "SS S2 SR ES FW CW LA SS SS";
        M_SYN_ACK: return "IV SR SR IV IV IV IV IV IV";
        M_FIN: return "IV IV FW FW LA LA LA TW CL";
        M_ACK: return "IV IV ES ES CW CW TW TW CL";
        M_RST: return "CL CL CL CL CL CL CL CL CL";
        default: return "IV IV IV IV IV IV IV IV IV";
      endcase
    end
    case (flag_class)
      M_SYN: return "S2 S2 IV IV IV IV IV IV IV";
      M_SYN_ACK: return "SR SR SR ES FW CW LA TW CL";
      M_FIN: return "IV IV FW FW LA LA LA TW CL";
      M_ACK: return "SS S2 SR ES CW CW TW TW CL";
      M_RST: return "CL CL CL CL CL CL CL CL CL";
      default: return "IV IV IV IV IV IV IV IV IV";
    endcase
  endfunction

  // zero marks an invalid packet
  function automatic int m_tcp_next(bit reply, m_class_e flag_class, int state);
    string row, name;
    row = m_tcp_row(reply, flag_class);
    if (state < 1 || state > 9) return 0;
    name = row.substr((state - 1) * 3, (state - 1) * 3 + 1);
    case (name)
      "SS": return 1;
      "S2": return 2;
      "SR": return 3;
      "ES": return 4;
      "FW": return 5;
      "CW": return 6;
      "LA": return 7;
      "TW": return 8;
      "CL": return 9;
      default: return 0;
    endcase
  endfunction

  function automatic int m_timeout_class(logic [7:0] protocol, int state);
    bit replied;
    replied = (state == 11);
    if (protocol == 8'd6) return state;
    if (protocol == 8'd17) return replied ? 11 : 10;
    if (protocol == 8'd1 || protocol == 8'd58) return replied ? 13 : 12;
    return replied ? 15 : 14;
  endfunction

  function automatic logic [15:0] m_timeout_reset(int index);
    int values[16] = '{0, 120, 120, 60, 7200, 120, 60, 30, 120, 10, 30, 120, 30, 30, 600, 600};
    return 16'(values[index]);
  endfunction

  function automatic int m_handle(int bank, int way, int row, int slot);
    return (bank << 12) | (way << 11) | (row << 2) | slot;
  endfunction

  // model entry of one slot; last seen is known within a range of unwrapped ticks
  typedef struct {
    cza_ct_entry_t entry;
    longint seen_lo;
    longint seen_hi;
    bit flush_kept;
    bit flush_doubt;
  } m_slot_t;

  typedef enum int {
    M_BY_PACKET, M_BY_COMMAND, M_BY_SCAN
  } m_source_e;

  // the bank operation that raised an event: its issue window, and its place in the order of
  // its own source (acceptance cycle, command write cycle, or due tick and row of a scan;
  // -1 when the scan's tick is not known)
  typedef struct {
    m_source_e source;
    longint order;
    longint first;
    longint last;
  } m_origin_t;

  typedef struct {
    cza_ct_event_t ev;
    longint due_tick;
    m_origin_t origin;
  } m_event_t;

  typedef struct {
    int index;
    m_slot_t previous;
  } m_undo_t;

  // cycle window in which an operation reached its bank's issue stage
  typedef struct {
    longint first;
    longint last;
  } m_window_t;

  class ct_model;

    int banks;
    int rows;
    m_slot_t slots[];
    m_matrix_t matrix;
    logic [15:0] timeout[16];
    bit loose = 1'b0;
    bit create_events = 1'b1;
    bit expire_events = 1'b1;
    int scan_pass_cycles;

    // timeout writes while entries age: the value before each write, and the first tick whose
    // pass may and the first whose pass must use the value after it
    logic [15:0] timeout_before[16][$];
    longint timeout_may[16][$];
    longint timeout_must[16][$];

    // a loose pickup write: a packet in flight during it may see either value
    bit loose_before = 1'b0;
    m_window_t loose_window = '{-1, -1};

    // tick time base, one segment per restart of the prescaler
    longint seg_cycle[$];
    longint seg_tick[$];
    longint seg_period[$];

    // counters as the design reports them
    longint count[string];

    // events produced and not yet matched, and events seen before the model produced them
    m_event_t expected[$];
    cza_ct_event_t early[$];
    longint early_cycle[$];
    string errors[$];

    // running flush
    bit flush_running = 1'b0;
    m_window_t flush_window;
    bit flush_zone_only;
    logic [15:0] flush_zone;
    longint flush_removed;
    longint flush_written = 64'h4000_0000_0000_0000;

    // creations at the flush front that the outcome did not decide: after the flush, each is
    // either kept or removed, and the flush's total bounds how many were removed
    int doubt_left = 0;
    int doubt_removed_min = 0;
    int doubt_removed_max = 0;
    int close_slot = -1;
    bit close_kept;

    // rows that the flush had certainly passed in a bank by a cycle, from creations that only
    // a kept entry explained; the flush walks a bank's rows upwards, so it stays past them
    int passed_bank[$];
    int passed_row[$];
    longint passed_cycle[$];

    // events matched since the testbench last looked, with the operation that raised each
    cza_ct_event_t resolved_event[$];
    m_origin_t resolved_origin[$];

    // slots of the last relocation path, before the move
    int path_resident = -1;
    int path_second = -1;
    int path_third = -1;

    // operation context
    m_window_t op;
    int choice[int];
    int flush_rows[$];
    int scan_rows[$];
    int touched[$];
    m_undo_t undo[$];
    bit logging = 1'b0;

    function new(int bank_count, int row_count);
      banks = bank_count;
      rows = row_count;
      scan_pass_cycles = M_SCAN_ROW_CYCLES * rows + 64;
      reset(0);
    endfunction

    function void reset(longint cycle);
      slots = new[banks * 2 * rows * 4];
      foreach (slots[i]) begin
        slots[i].entry = '0;
        slots[i].seen_lo = 0;
        slots[i].seen_hi = 0;
        slots[i].flush_kept = 1'b0;
        slots[i].flush_doubt = 1'b0;
      end
      m_reset_matrix(matrix);
      foreach (timeout[i]) timeout[i] = m_timeout_reset(i);
      foreach (timeout_before[i]) begin
        timeout_before[i].delete();
        timeout_may[i].delete();
        timeout_must[i].delete();
      end
      loose = 1'b0;
      loose_before = 1'b0;
      loose_window = '{-1, -1};
      create_events = 1'b1;
      expire_events = 1'b1;
      seg_cycle = '{cycle};
      seg_tick = '{0};
      seg_period = '{575000000};
      count.delete();
      foreach (count_names[i]) count[count_names[i]] = 0;
      expected.delete();
      early.delete();
      early_cycle.delete();
      resolved_event.delete();
      resolved_origin.delete();
      flush_running = 1'b0;
      flush_written = 64'h4000_0000_0000_0000;
      doubt_left = 0;
      doubt_removed_min = 0;
      doubt_removed_max = 0;
      passed_bank.delete();
      passed_row.delete();
      passed_cycle.delete();
    endfunction

    static string count_names[] = '{"packets", "hits", "created", "full", "invalid", "misses",
                                    "expired", "create_events", "expire_events", "one_step",
                                    "two_steps", "three_steps", "walk_expired", "walk_flushed",
                                    "commands", "command_errors", "flush_kept", "flush_decided",
                                    "flush_doubt", "doubt_kept", "doubt_removed"};

    // time base

    function void set_period(longint cycle, longint period);
      seg_tick.push_back(tick_at(cycle));
      seg_cycle.push_back(cycle);
      seg_period.push_back(period);
    endfunction

    function longint tick_at(longint cycle);
      int s;
      s = seg_cycle.size() - 1;
      while (s > 0 && seg_cycle[s] > cycle) s--;
      if (cycle < seg_cycle[s]) return seg_tick[s];
      return seg_tick[s] + (cycle - seg_cycle[s]) / seg_period[s];
    endfunction

    // first cycle of a tick; the tick running at a restart began in the segment before
    function longint tick_start(longint tick);
      for (int s = seg_cycle.size() - 1; s >= 0; s--) begin
        if (tick > seg_tick[s] || s == 0) return seg_cycle[s] + (tick - seg_tick[s]) * seg_period[s];
      end
      return 0;
    endfunction

    function longint pass_end(longint tick);
      return tick_start(tick) + scan_pass_cycles + M_TICK_MARGIN;
    endfunction

    // geometry

    function int index_of(int bank, int way, int row, int slot);
      return ((bank * 2 + way) * rows + row) * 4 + slot;
    endfunction

    function int handle_of(int index);
      int slot, row, way, bank;
      slot = index % 4;
      row = (index / 4) % rows;
      way = (index / (4 * rows)) % 2;
      bank = index / (8 * rows);
      return m_handle(bank, way, row, slot);
    endfunction

    function int index_of_handle(int handle);
      return index_of(handle >> 12 & 15, handle >> 11 & 1, handle >> 2 & 511, handle & 3);
    endfunction

    function void locate(cza_ct_key_t key, output int bank, output int row0, output int row1);
      logic [M_HASH_BITS-1:0] hash;
      hash = m_hash(key, matrix);
      bank = int'(hash[3:0]) & (banks - 1);
      row0 = int'(hash[12:4]) & (rows - 1);
      row1 = int'(hash[21:13]) & (rows - 1);
    endfunction

    // runtime changes of the registers

    // a timeout write in the window: a pass that ends before it keeps the old value, one that
    // starts after it takes the new one, and one that runs across it may take either
    function void change_timeout(m_window_t window, int index, logic [15:0] value);
      longint may;
      may = tick_at(window.first - M_TICK_MARGIN);
      if (window.first - M_TICK_MARGIN > pass_end(may)) may++;
      timeout_before[index].push_back(timeout[index]);
      timeout_may[index].push_back(may);
      timeout_must[index].push_back(tick_at(window.last + M_TICK_MARGIN) + 1);
      timeout[index] = value;
    endfunction

    function void change_loose(m_window_t window, bit value);
      loose_before = loose;
      loose_window = window;
      loose = value;
    endfunction

    // loose pickup as the packet's bank used it
    function bit op_loose();
      if (loose_before == loose || op.first > loose_window.last || op.last < loose_window.first) return loose;
      if (!(-5 inside {touched})) touched.push_back(-5);
      return (choice.exists(-5) && choice[-5] == 1) ? loose_before : loose;
    endfunction

    // expiry window of an entry

    // first tick in which an entry last seen in tick seen may (latest clear) or must (latest
    // set) be past its timeout. The ticks after seen are cut where a write may or must take
    // effect, and each piece tests the lowest or highest value that can be in force in it.
    function longint due_tick(longint seen, int index, bit latest);
      longint edges[$];
      longint due;
      int changes;
      changes = timeout_before[index].size();
      edges = '{seen + 1};
      for (int i = 0; i < changes; i++) begin
        if (timeout_may[index][i] > seen + 1) edges.push_back(timeout_may[index][i]);
        if (timeout_must[index][i] > seen + 1) edges.push_back(timeout_must[index][i]);
      end
      edges.sort();
      foreach (edges[e]) begin
        longint limit;
        bit found;
        found = 1'b0;
        limit = 0;
        for (int i = 0; i <= changes; i++) begin
          longint value;
          value = (i < changes) ? timeout_before[index][i] : timeout[index];
          if ((i == 0 || edges[e] >= timeout_may[index][i - 1]) &&
              (i == changes || edges[e] < timeout_must[index][i])) begin
            if (!found || (latest ? value > limit : value < limit)) limit = value;
            found = 1'b1;
          end
        end
        due = (seen + limit + 1 > edges[e]) ? seen + limit + 1 : edges[e];
        if (e == edges.size() - 1 || due < edges[e + 1]) break;
      end
      return due;
    endfunction

    function longint due_lo(int index);
      return due_tick(slots[index].seen_lo, m_timeout_class(slots[index].entry.key.protocol,
                                                             slots[index].entry.state), 1'b0);
    endfunction

    function longint due_hi(int index);
      return due_tick(slots[index].seen_hi, m_timeout_class(slots[index].entry.key.protocol,
                                                             slots[index].entry.state), 1'b1);
    endfunction

    // the scan may have removed the entry before the operation issued
    function bit gone_possible(int index);
      return tick_start(due_lo(index)) <= op.last + M_TICK_MARGIN;
    endfunction

    function bit present_possible(int index);
      return op.first < pass_end(due_hi(index));
    endfunction

    function bit uncertain(int index);
      return slots[index].entry.valid && gone_possible(index) && present_possible(index);
    endfunction

    // slot writes, logged for a retry with other choices

    function void write_slot(int index, m_slot_t value);
      if (logging) undo.push_back('{index, slots[index]});
      slots[index] = value;
    endfunction

    function void clear_slot(int index);
      m_slot_t empty;
      empty.entry = '0;
      empty.seen_lo = 0;
      empty.seen_hi = 0;
      empty.flush_kept = 1'b0;
      empty.flush_doubt = 1'b0;
      write_slot(index, empty);
    endfunction

    function void rollback();
      while (undo.size() > 0) begin
        m_undo_t u;
        u = undo.pop_back();
        slots[u.index] = u.previous;
      end
    endfunction

    // a valid slot whose entry the scan may already have removed reads as the choice says
    function bit present(int index);
      if (!slots[index].entry.valid) return 1'b0;
      if (slots[index].flush_doubt) return doubt_present(index);
      if (gone_possible(index)) begin
        if (expiry_seen(index)) begin
          expire(index);
          return 1'b0;
        end
        if (present_possible(index)) begin
          if (due_lo(index) == due_hi(index) && op_tick() < due_lo(index)) return 1'b1;
          if (due_lo(index) == due_hi(index) && op_tick() > due_lo(index)) begin
            expire(index);
            return 1'b0;
          end
          if (scan_decides(index)) begin
            // the scan of the due tick walks the rows upwards; the choice is the first row
            // it has not reached
            if (!(-3 inside {touched})) touched.push_back(-3);
            if (!(row_of(index) inside {scan_rows})) scan_rows.push_back(row_of(index));
            if (!choice.exists(-3) || row_of(index) >= choice[-3]) return 1'b1;
          end else begin
            if (!(index inside {touched})) touched.push_back(index);
            if (!choice.exists(index) || choice[index] != 1) return 1'b1;
          end
        end
        expire(index);
        return 1'b0;
      end
      // a running flush may already have passed the entry's row pair; it walks the rows
      // upwards, so the choice is the first row it has not reached
      if (flush_running && flush_matches(index) && op.last >= flush_window.first && !slots[index].flush_kept &&
          op.last >= flush_written + row_of(index)) begin
        if (!front_passed(index)) begin
          if (!(-2 inside {touched})) touched.push_back(-2);
          if (!(row_of(index) inside {flush_rows})) flush_rows.push_back(row_of(index));
          if (!choice.exists(-2) || row_of(index) >= choice[-2]) return 1'b1;
        end
        flush_removed++;
        clear_slot(index);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // the entry's expiry event was taken before the operation was accepted, so the scan had
    // removed it already
    function bit expiry_seen(int index);
      cza_ct_event_t ev;
      ev.kind = EVENT_EXPIRE;
      ev.handle = cza_ct_handle_t'(handle_of(index));
      ev.key = slots[index].entry.key;
      ev.orientation = slots[index].entry.orientation;
      ev.state = slots[index].entry.state;
      ev.mark = slots[index].entry.mark;
      foreach (early[i]) if (early[i] == ev && early_cycle[i] < op.first) return 1'b1;
      return 1'b0;
    endfunction

    // the tick the operation issued in; near a tick boundary the choice decides
    function longint op_tick();
      longint lo, hi;
      lo = tick_at(op.first - M_TICK_MARGIN);
      hi = tick_at(op.last + M_TICK_MARGIN);
      if (lo == hi) return lo;
      if (!(-4 inside {touched})) touched.push_back(-4);
      return (choice.exists(-4) && choice[-4] != 0) ? hi : lo;
    endfunction

    // the entry's due tick is known and the operation issued in it
    function bit scan_decides(int index);
      return due_lo(index) == due_hi(index) && op_tick() == due_lo(index);
    endfunction

    function bit past_timeout(int index);
      longint lo, hi;
      int limit;
      limit = timeout[m_timeout_class(slots[index].entry.key.protocol, slots[index].entry.state)];
      if (slots[index].seen_lo == slots[index].seen_hi) return op_tick() - slots[index].seen_lo > limit;
      lo = tick_at(op.first - M_TICK_MARGIN);
      hi = tick_at(op.last + M_TICK_MARGIN);
      if (lo - slots[index].seen_hi > limit) return 1'b1;
      if (hi - slots[index].seen_lo <= limit) return 1'b0;
      if (!(index inside {touched})) touched.push_back(index);
      return choice.exists(index) && choice[index] == 2;
    endfunction

    function int free_slots(int bank, int way, int row);
      int n = 0;
      for (int s = 0; s < 4; s++) if (!present(index_of(bank, way, row, s))) n++;
      return n;
    endfunction

    function int lowest_free(int bank, int way, int row);
      for (int s = 0; s < 4; s++) begin
        if (!present(index_of(bank, way, row, s))) return index_of(bank, way, row, s);
      end
      return -1;
    endfunction

    // events

    function m_origin_t op_origin();
      m_origin_t origin;
      origin.source = (op_kind == 0) ? M_BY_PACKET : M_BY_COMMAND;
      origin.order = op.first;
      origin.first = op.first;
      origin.last = op.last;
      return origin;
    endfunction

    // the scan row pair of the entry's due tick; it ends before the next tick
    function m_origin_t scan_origin(int index);
      m_origin_t origin;
      origin.source = M_BY_SCAN;
      origin.order = (due_lo(index) == due_hi(index)) ? due_lo(index) * 1024 + row_of(index) : -1;
      origin.first = tick_start(due_lo(index)) - M_TICK_MARGIN;
      origin.last = tick_start(due_hi(index) + 1) + M_TICK_MARGIN;
      return origin;
    endfunction

    function void resolve(cza_ct_event_t ev, m_origin_t origin);
      resolved_event.push_back(ev);
      resolved_origin.push_back(origin);
    endfunction

    function void add_event(cza_ct_event_kind_e kind, int index, longint due, m_origin_t origin);
      m_event_t e;
      if (kind == EVENT_CREATE && !create_events) return;
      if (kind == EVENT_EXPIRE && !expire_events) return;
      count[kind == EVENT_CREATE ? "create_events" : "expire_events"]++;
      e.ev.kind = kind;
      e.ev.handle = cza_ct_handle_t'(handle_of(index));
      e.ev.key = slots[index].entry.key;
      e.ev.orientation = slots[index].entry.orientation;
      e.ev.state = slots[index].entry.state;
      e.ev.mark = slots[index].entry.mark;
      e.due_tick = due;
      e.origin = origin;
      foreach (early[i]) begin
        if (early[i] == e.ev) begin
          resolve(e.ev, origin);
          if (kind == EVENT_EXPIRE && tick_at(early_cycle[i] + M_TICK_MARGIN) < due) begin
            errors.push_back($sformatf("expiry event of handle %h seen in tick %0d before its due tick %0d",
                                       e.ev.handle, tick_at(early_cycle[i]), due));
          end
          early.delete(i);
          early_cycle.delete(i);
          return;
        end
      end
      expected.push_back(e);
    endfunction

    // an event from the design; returns 0 when nothing produced it yet
    function bit take_event(cza_ct_event_t ev, longint cycle);
      foreach (expected[i]) begin
        if (expected[i].ev == ev) begin
          resolve(ev, expected[i].origin);
          expected.delete(i);
          return 1'b1;
        end
      end
      early.push_back(ev);
      early_cycle.push_back(cycle);
      return 1'b0;
    endfunction

    function void expire(int index, bit by_walk = 1'b0);
      longint due;
      due = due_lo(index);
      count["expired"]++;
      add_event(EVENT_EXPIRE, index, due, by_walk ? op_origin() : scan_origin(index));
      clear_slot(index);
    endfunction

    function bit flush_matches(int index);
      return !flush_zone_only || slots[index].entry.key.zone == flush_zone;
    endfunction

    // walks of a moved entry, in path order; returns 1 when the entry was removed instead
    function bit walk_removes(int index);
      if (past_timeout(index)) begin
        count["walk_expired"]++;
        expire(index, 1'b1);
        return 1'b1;
      end
      if (flush_running && flush_matches(index) && flush_hit()) begin
        count["walk_flushed"]++;
        flush_removed++;
        clear_slot(index);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // an entry created during a flush in a row that the flush has certainly passed is kept; one
    // in a row that it cannot have reached yet is left to it. The flush takes at most one row
    // per cycle, and with packets waiting at least one in 196 cycles. In between, the flush's
    // position in the bank is a choice of the operation, as for the entries that its placement
    // saw, and apply finds out whether the outcome decides it.
    function void flush_front(int index);
      m_slot_t value;
      longint row;
      row = row_of(index);
      if (op.last < flush_written + row) return;
      if (op.first <= flush_written + M_FLUSH_START_CYCLES + M_FLUSH_ROW_CYCLES * (row + 1) &&
          !front_passed(index)) begin
        if (!(-2 inside {touched})) touched.push_back(-2);
        if (!(int'(row) inside {flush_rows})) flush_rows.push_back(int'(row));
        close_slot = index;
        close_kept = choice.exists(-2) && row < choice[-2];
        if (!close_kept) return;
      end
      value = slots[index];
      value.flush_kept = 1'b1;
      write_slot(index, value);
      count["flush_kept"]++;
    endfunction

    function bit front_passed(int index);
      foreach (passed_bank[i]) begin
        if (passed_bank[i] == index / (8 * rows) && row_of(index) < passed_row[i] && op.first > passed_cycle[i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // an entry whose creation at the flush front either outcome explains
    function bit doubt_present(int index);
      m_slot_t value;
      bit removed;
      if (flush_running) begin
        // the flush may remove it later, so it stays in doubt while present
        if (!flush_matches(index) || op.last < flush_written + row_of(index)) return 1'b1;
        if (!(index inside {touched})) touched.push_back(index);
        if (!choice.exists(index) || choice[index] != 1) return 1'b1;
        flush_removed++;
        clear_slot(index);
        return 1'b0;
      end
      // after the flush, its total says how many of the entries in doubt it removed
      if (doubt_removed_max <= 0) begin
        removed = 1'b0;
      end else if (doubt_removed_min >= doubt_left) begin
        removed = 1'b1;
      end else begin
        if (!(index inside {touched})) touched.push_back(index);
        removed = choice.exists(index) && choice[index] == 1;
      end
      doubt_left--;
      if (removed) begin
        doubt_removed_min--;
        doubt_removed_max--;
        count["doubt_removed"]++;
        clear_slot(index);
        return 1'b0;
      end
      count["doubt_kept"]++;
      value = slots[index];
      value.flush_doubt = 1'b0;
      write_slot(index, value);
      return 1'b1;
    endfunction

    // an operation that overlaps a flush may issue before it starts or after it ends. One
    // accepted after the flush was sent most likely meets it running, so that is tried first
    function bit flush_hit();
      if (op.last < flush_window.first) return 1'b0;
      if (!(-1 inside {touched})) touched.push_back(-1);
      if (op.first >= flush_window.first) return !choice.exists(-1) || choice[-1] != 2;
      return choice.exists(-1) && choice[-1] == 1;
    endfunction

    function void move_slot(int from, int to, int row_back);
      m_slot_t moved;
      moved = slots[from];
      moved.entry.alternate = 9'(row_back);
      write_slot(to, moved);
      clear_slot(from);
    endfunction

    function int row_of(int index);
      return (index / 4) % rows;
    endfunction

    function int way_of(int index);
      return (index / (4 * rows)) % 2;
    endfunction

    // placement; returns the new entry's slot index, or -1 for table full
    function int place(int bank, int row0, int row1, m_slot_t value);
      int free0, free1, way, target, resident, other_way, other_row, second, second_target;
      int second_row, third, third_target;
      int residents[8];
      path_resident = -1;
      path_second = -1;
      path_third = -1;
      free0 = free_slots(bank, 0, row0);
      free1 = free_slots(bank, 1, row1);
      if (free0 > 0 || free1 > 0) begin
        way = (free1 > free0) ? 1 : 0;
        target = lowest_free(bank, way, way ? row1 : row0);
        value.entry.alternate = 9'(way ? row0 : row1);
        write_slot(target, value);
        return target;
      end

      for (int r = 0; r < 8; r++) residents[r] = index_of(bank, r / 4, r < 4 ? row0 : row1, r % 4);

      // one step
      for (int r = 0; r < 8; r++) begin
        resident = residents[r];
        other_way = 1 - r / 4;
        other_row = int'(slots[resident].entry.alternate);
        target = lowest_free(bank, other_way, other_row);
        if (target < 0) continue;
        path_resident = resident;
        if (!walk_removes(resident)) move_slot(resident, target, row_of(resident));
        count["one_step"]++;
        value.entry.alternate = 9'(r < 4 ? row1 : row0);
        write_slot(resident, value);
        return resident;
      end

      // two steps
      for (int r = 0; r < 8; r++) begin
        resident = residents[r];
        other_way = 1 - r / 4;
        other_row = int'(slots[resident].entry.alternate);
        for (int s = 0; s < 4; s++) begin
          second = index_of(bank, other_way, other_row, s);
          if (!present(second)) continue;
          second_target = lowest_free(bank, 1 - other_way, int'(slots[second].entry.alternate));
          if (second_target < 0) continue;
          path_resident = resident;
          path_second = second;
          if (!walk_removes(resident)) begin
            if (!walk_removes(second)) move_slot(second, second_target, other_row);
            move_slot(resident, second, row_of(resident));
          end
          count["two_steps"]++;
          value.entry.alternate = 9'(r < 4 ? row1 : row0);
          write_slot(resident, value);
          return resident;
        end
      end

      // three steps, skipping second-level entries whose alternate row is the resident's bucket
      for (int r = 0; r < 8; r++) begin
        resident = residents[r];
        other_way = 1 - r / 4;
        other_row = int'(slots[resident].entry.alternate);
        for (int s = 0; s < 4; s++) begin
          second = index_of(bank, other_way, other_row, s);
          if (!present(second)) continue;
          second_row = int'(slots[second].entry.alternate);
          if (second_row == (r < 4 ? row0 : row1)) continue;
          for (int t = 0; t < 4; t++) begin
            third = index_of(bank, r / 4, second_row, t);
            if (!present(third)) continue;
            third_target = lowest_free(bank, other_way, int'(slots[third].entry.alternate));
            if (third_target < 0) continue;
            path_resident = resident;
            path_second = second;
            path_third = third;
            if (!walk_removes(resident)) begin
              if (!walk_removes(second)) begin
                if (!walk_removes(third)) move_slot(third, third_target, second_row);
                move_slot(second, third, other_row);
              end
              move_slot(resident, second, row_of(resident));
            end
            count["three_steps"]++;
            value.entry.alternate = 9'(r < 4 ? row1 : row0);
            write_slot(resident, value);
            return resident;
          end
        end
      end
      return -1;
    endfunction

    function int find(cza_ct_key_t key, int bank, int row0, int row1);
      int index;
      for (int w = 0; w < 2; w++) begin
        for (int s = 0; s < 4; s++) begin
          index = index_of(bank, w, w ? row1 : row0, s);
          if (slots[index].entry.valid && slots[index].entry.key == key && present(index)) return index;
        end
      end
      return -1;
    endfunction

    function longint tick_lo();
      return tick_at(op.first - M_TICK_MARGIN);
    endfunction

    function longint tick_hi();
      return tick_at(op.last + M_TICK_MARGIN);
    endfunction

    // one operation; its outcome as words and compare masks
    int op_kind;
    cza_ct_req_t op_req;
    logic [7:0] op_opcode;
    int op_length;
    logic [31:0] op_payload[$];
    logic [31:0] out_words[$];
    logic [31:0] out_mask[$];

    function void put(logic [31:0] word, logic [31:0] mask = '1);
      out_words.push_back(word & mask);
      out_mask.push_back(mask);
    endfunction

    function void put_result(cza_ct_result_t result);
      logic [63:0] bits;
      bits = 64'(result);
      put(bits[31:0]);
      put(bits[63:32]);
    endfunction

    function void run_packet();
      cza_ct_key_t key;
      cza_ct_result_t result;
      logic swapped, reply;
      int bank, row0, row1, index, next, state;
      m_class_e flag_class;
      m_slot_t value;
      key = m_canonical(op_req);
      swapped = m_swapped(op_req);
      locate(key, bank, row0, row1);
      index = find(key, bank, row0, row1);
      result = '0;
      if (index >= 0) begin
        value = slots[index];
        reply = swapped != value.entry.orientation;
        state = int'(value.entry.state);
        flag_class = m_flag_class(op_req.flags);
        if (key.protocol == 8'd6) begin
          next = m_tcp_next(reply, flag_class, state);
        end else begin
          next = (reply && state == 10) ? 11 : state;
        end
        if (next == 0) begin
          count["invalid"]++;
          result.status = RESULT_INVALID;
        end else begin
          count["hits"]++;
          result.status = RESULT_HIT;
          if (key.protocol == 8'd6 && !reply && flag_class == M_SYN && next == 1 && state inside {8, 9}) begin
            value.entry.established = 1'b0;
          end
          if (reply) value.entry.established = 1'b1;
          value.entry.state = cza_ct_state_e'(next);
          value.seen_lo = tick_lo();
          value.seen_hi = tick_hi();
          value.entry.last_seen = 16'(value.seen_hi);
          write_slot(index, value);
        end
        result.reply = reply;
        result.handle = cza_ct_handle_t'(handle_of(index));
        result.state = value.entry.state;
        result.established = value.entry.established;
        result.mark = value.entry.mark;
        put_result(result);
        return;
      end

      state = 0;
      if (op_req.commit) begin
        flag_class = m_flag_class(op_req.flags);
        if (key.protocol != 8'd6) state = 10;
        else if (flag_class == M_SYN) state = 1;
        else if (flag_class inside {M_ACK, M_SYN_ACK, M_FIN} && op_loose()) state = 4;
      end
      if (state == 0) begin
        count["misses"]++;
        result.status = RESULT_MISS;
        put_result(result);
        return;
      end

      value.entry = '0;
      value.entry.valid = 1'b1;
      value.entry.key = key;
      value.entry.orientation = swapped;
      value.entry.state = cza_ct_state_e'(state);
      value.entry.mark = op_req.mark;
      value.seen_lo = tick_lo();
      value.seen_hi = tick_hi();
      value.entry.last_seen = 16'(value.seen_hi);
      index = place(bank, row0, row1, value);
      if (index < 0) begin
        count["full"]++;
        result.status = RESULT_FULL;
        put_result(result);
        return;
      end
      count["created"]++;
      add_event(EVENT_CREATE, index, 0, op_origin());
      if (flush_running && flush_matches(index) && op.last >= flush_window.first) flush_front(index);
      result.status = RESULT_CREATED;
      result.handle = cza_ct_handle_t'(handle_of(index));
      result.state = cza_ct_state_e'(state);
      result.mark = op_req.mark;
      put_result(result);
    endfunction

    function cza_ct_req_t payload_request();
      cza_ct_req_t req;
      req = '0;
      req.zone = op_payload[0][15:0];
      req.family = op_payload[0][16];
      req.protocol = op_payload[0][31:24];
      req.src_addr = {op_payload[4], op_payload[3], op_payload[2], op_payload[1]};
      req.dst_addr = {op_payload[8], op_payload[7], op_payload[6], op_payload[5]};
      req.src_port = op_payload[9][15:0];
      req.dst_port = op_payload[9][31:16];
      return req;
    endfunction

    function void put_status(cza_ct_status_e status);
      put(32'(status));
    endfunction

    // the entry word of lookup and read; last seen is masked while the tick is ambiguous
    function void put_entry_word(int index, bit with_valid);
      logic [31:0] word, mask;
      word = {slots[index].entry.last_seen, 8'h0, 4'(slots[index].entry.state), 1'b0,
              slots[index].entry.established, slots[index].entry.orientation, with_valid};
      mask = '1;
      if (slots[index].seen_lo != slots[index].seen_hi) mask[31:16] = '0;
      put(word, mask);
    endfunction

    // a command after its framing checks; the first word is the status
    function void run_command();
      static int lengths[int] = '{1: 12, 2: 10, 3: 10, 4: 1, 5: 11, 6: 1};
      cza_ct_req_t req;
      cza_ct_key_t key;
      int bank, row0, row1, index, state, handle;
      m_slot_t value;
      if (!lengths.exists(int'(op_opcode))) begin
        put_status(STATUS_BAD_OPCODE);
        return;
      end
      if (lengths[int'(op_opcode)] != op_length) begin
        put_status(STATUS_BAD_LENGTH);
        return;
      end
      if (op_opcode == 8'h04) begin
        handle = int'(op_payload[0][15:0]);
        if ((handle >> 12) >= banks || ((handle >> 2) & 511) >= rows) begin
          put_status(STATUS_BAD_ARGUMENT);
          return;
        end
        index = index_of_handle(handle);
        put_status(STATUS_OK);
        if (!present(index)) begin
          for (int w = 0; w < 12; w++) put(32'h0);
          return;
        end
        put_entry_word(index, 1'b1);
        put(slots[index].entry.mark);
        for (int w = 0; w < 10; w++) put(32'(slots[index].entry.key >> (32 * w)));
        return;
      end
      if (op_opcode == 8'h06) begin
        put_status(STATUS_OK);
        put(32'h0, 32'h0);
        return;
      end

      req = payload_request();
      key = m_canonical(req);
      locate(key, bank, row0, row1);
      index = find(key, bank, row0, row1);
      case (op_opcode)
        8'h01: begin
          state = int'(op_payload[10][3:0]);
          if (key.protocol == 8'd6 ? !(state inside {[1:9]}) : !(state inside {10, 11})) begin
            put_status(STATUS_BAD_ARGUMENT);
            return;
          end
          if (index >= 0) begin
            put_status(STATUS_EXISTS);
            put(32'(handle_of(index)));
            return;
          end
          value.entry = '0;
          value.entry.valid = 1'b1;
          value.entry.key = key;
          value.entry.orientation = m_swapped(req);
          value.entry.state = cza_ct_state_e'(state);
          value.entry.established = op_payload[10][4];
          value.entry.mark = op_payload[11];
          value.seen_lo = tick_lo();
          value.seen_hi = tick_hi();
          value.entry.last_seen = 16'(value.seen_hi);
          index = place(bank, row0, row1, value);
          if (index < 0) begin
            put_status(STATUS_FULL);
            return;
          end
          if (flush_running && flush_matches(index) && op.last >= flush_window.first) flush_front(index);
          put_status(STATUS_OK);
          put(32'(handle_of(index)));
        end
        default: begin
          if (index < 0) begin
            put_status(STATUS_NOT_FOUND);
            return;
          end
          put_status(STATUS_OK);
          put(32'(handle_of(index)));
          if (op_opcode == 8'h02) begin
            clear_slot(index);
          end else if (op_opcode == 8'h03) begin
            put_entry_word(index, 1'b1);
            put(slots[index].entry.mark);
          end else begin
            value = slots[index];
            value.entry.mark = op_payload[10];
            write_slot(index, value);
          end
        end
      endcase
    endfunction

    function void run_op();
      out_words.delete();
      out_mask.delete();
      path_third = -1;
      close_slot = -1;
      if (op_kind == 0) run_packet();
      else run_command();
    endfunction

    // undo of events and counters for a retry
    int saved_expected_size;
    cza_ct_event_t saved_early[$];
    longint saved_early_cycle[$];
    longint saved_count[string];
    longint saved_flush_removed;
    int saved_resolved_size;
    int saved_doubt[3];

    function void save();
      saved_resolved_size = resolved_event.size();
      saved_expected_size = expected.size();
      saved_early = early;
      saved_early_cycle = early_cycle;
      saved_count = count;
      saved_flush_removed = flush_removed;
      saved_doubt = '{doubt_left, doubt_removed_min, doubt_removed_max};
    endfunction

    function void restore();
      rollback();
      while (expected.size() > saved_expected_size) void'(expected.pop_back());
      early = saved_early;
      early_cycle = saved_early_cycle;
      count = saved_count;
      flush_removed = saved_flush_removed;
      doubt_left = saved_doubt[0];
      doubt_removed_min = saved_doubt[1];
      doubt_removed_max = saved_doubt[2];
      while (resolved_event.size() > saved_resolved_size) begin
        void'(resolved_event.pop_back());
        void'(resolved_origin.pop_back());
      end
    endfunction

    function bit outcome_matches(const ref logic [31:0] seen[$]);
      if (seen.size() != out_words.size()) return 1'b0;
      foreach (seen[i]) if ((seen[i] & out_mask[i]) != out_words[i]) return 1'b0;
      return 1'b1;
    endfunction

    // applies the operation in the variant of the uncertain entries that gives the outcome
    // seen, after skip_matches other such variants; without one, applies the first variant
    // and reports a mismatch. The undo log is kept until the next operation, so a copy of
    // the model can be taken back to the state before this one.
    int skip_matches = 0;

    function bit apply(const ref logic [31:0] seen[$], output string expected_text);
      int items[$];
      int total;
      int held[int];
      bit holding, held_third, found_kept, found_removed, current_held, done;
      logging = 1'b1;
      undo.delete();
      choice.delete();
      touched.delete();
      flush_rows.delete();
      scan_rows.delete();
      holding = 1'b0;
      held_third = 1'b0;
      found_kept = 1'b0;
      found_removed = 1'b0;
      current_held = 1'b0;
      done = 1'b0;
      save();
      run_op();
      expected_text = words_text(out_words);
      // a three-step path can give the same result as a shorter one that a flush or scan
      // further on would allow, so the shorter one is looked for before the three steps are
      // taken. A creation at the flush front is kept or left to the flush by the variant, so
      // the search goes on until both have explained the outcome or none is left.
      for (int round = 0; round < 4 && !done; round++) begin
        int values[$][$];
        if (round == 0) begin
          total = 1;
        end else begin
          items = touched;
          if (items.size() == 0) break;
          total = 1;
          foreach (items[i]) begin
            int list[$];
            if (items[i] == -2) begin
              list = '{0};
              foreach (flush_rows[r]) list.push_back(flush_rows[r] + 1);
            end else if (items[i] == -3) begin
              list = '{0};
              foreach (scan_rows[r]) list.push_back(scan_rows[r] + 1);
            end else begin
              list = '{0, 1, 2};
            end
            // the scan and the flush only move on, so the least progress that explains the
            // outcome is taken first and a later operation can still find them further on
            if (items[i] inside {-2, -3}) list.sort();
            values.push_back(list);
            total *= list.size();
          end
          if (total > 20000) break;
        end
        for (int v = (round == 0) ? 0 : 1; v < total; v++) begin
          if (round > 0) begin
            int code;
            restore();
            choice.delete();
            code = v;
            foreach (items[i]) begin
              choice[items[i]] = values[i][code % values[i].size()];
              code /= values[i].size();
            end
            run_op();
            current_held = 1'b0;
          end
          if (!outcome_matches(seen)) continue;
          if (skip_matches > 0) begin
            skip_matches--;
            continue;
          end
          if (close_slot >= 0) begin
            if (close_kept) found_kept = 1'b1;
            else found_removed = 1'b1;
          end
          if (!holding || (held_third && path_third < 0)) begin
            held = choice;
            holding = 1'b1;
            held_third = path_third >= 0;
            current_held = 1'b1;
          end
          if (!held_third && (close_slot < 0 || (found_kept && found_removed))) begin
            done = 1'b1;
            break;
          end
        end
        if (round > 0 && touched.size() == items.size()) break;
      end
      if (!current_held) begin
        restore();
        choice = held;
        run_op();
      end
      if (holding && found_kept && found_removed && close_slot >= 0) begin
        m_slot_t value;
        value = slots[close_slot];
        if (value.flush_kept) count["flush_kept"]--;
        value.flush_kept = 1'b0;
        value.flush_doubt = 1'b1;
        write_slot(close_slot, value);
        count["flush_doubt"]++;
      end else if (holding && close_slot >= 0) begin
        count["flush_decided"]++;
        if (found_kept) begin
          passed_bank.push_back(close_slot / (8 * rows));
          passed_row.push_back(row_of(close_slot) + 1);
          passed_cycle.push_back(op.last);
        end
      end
      logging = 1'b0;
      return holding;
    endfunction

    static function string words_text(const ref logic [31:0] words[$]);
      string text = "";
      foreach (words[i]) text = {text, $sformatf(" %08h", words[i])};
      return text;
    endfunction

    function bit apply_packet(cza_ct_req_t req, m_window_t window, cza_ct_result_t seen,
                              output cza_ct_result_t expected_result);
      logic [31:0] seen_words[$];
      logic [63:0] bits;
      string text;
      bit ok;
      bits = 64'(seen);
      seen_words = '{bits[31:0], bits[63:32]};
      op = window;
      op_kind = 0;
      op_req = req;
      count["packets"]++;
      ok = apply(seen_words, text);
      expected_result = cza_ct_result_t'({out_words[1], out_words[0]});
      return ok;
    endfunction

    function bit apply_command(logic [7:0] opcode, int length, logic [31:0] payload[$],
                               m_window_t window, const ref logic [31:0] seen[$],
                               output string expected_text);
      op = window;
      op_kind = 1;
      op_opcode = opcode;
      op_length = length;
      op_payload = payload;
      while (op_payload.size() < 12) op_payload.push_back(32'h0);
      return apply(seen, expected_text);
    endfunction

    // flush at its response: the count of removed entries lies in [low, high]; an entry the
    // scan may have taken first leaves an optional expiry event, and an entry created in doubt
    // at the front stays in doubt within the count seen
    function void flush(bit zone_only, logic [15:0] zone, m_window_t window, longint seen,
                        output longint low, output longint high);
      int scan_optional;
      op = window;
      flush_zone_only = zone_only;
      flush_zone = zone;
      low = flush_removed;
      high = flush_removed;
      scan_optional = 0;
      doubt_left = 0;
      foreach (slots[i]) begin
        // the scan pass of the entry's due tick has ended, so the flush finds its slot empty
        if (slots[i].entry.valid && !present_possible(i)) begin
          expire(i);
          continue;
        end
        if (slots[i].flush_kept) begin
          slots[i].flush_kept = 1'b0;
          continue;
        end
        if (!slots[i].entry.valid || !flush_matches(i)) continue;
        if (slots[i].flush_doubt) begin
          doubt_left++;
          high++;
          continue;
        end
        if (uncertain(i)) begin
          m_event_t e;
          high++;
          scan_optional++;
          if (expire_events) begin
            e.ev.kind = EVENT_EXPIRE;
            e.ev.handle = cza_ct_handle_t'(handle_of(i));
            e.ev.key = slots[i].entry.key;
            e.ev.orientation = slots[i].entry.orientation;
            e.ev.state = slots[i].entry.state;
            e.ev.mark = slots[i].entry.mark;
            e.due_tick = -1;
            e.origin = scan_origin(i);
            expected.push_back(e);
          end
        end else begin
          low++;
          high++;
        end
        clear_slot(i);
      end
      doubt_removed_max = (seen - low < doubt_left) ? int'(seen - low) : doubt_left;
      doubt_removed_min = (seen - low - scan_optional > 0) ? int'(seen - low - scan_optional) : 0;
      flush_removed = 0;
      flush_running = 1'b0;
      passed_bank.delete();
      passed_row.delete();
      passed_cycle.delete();
      flush_written = 64'h4000_0000_0000_0000;
    endfunction

    // removes every entry whose expiry pass has certainly ended some time ago
    function void sweep(longint now, longint delay);
      op.first = now;
      op.last = now;
      foreach (slots[i]) begin
        if (slots[i].entry.valid && now > pass_end(due_hi(i)) + delay) expire(i);
      end
    endfunction

    function bit ambiguous();
      return touched.size() > 0;
    endfunction

    function ct_model clone();
      ct_model other;
      other = new this;
      return other;
    endfunction

    function int occupancy();
      int n = 0;
      foreach (slots[i]) if (slots[i].entry.valid) n++;
      return n;
    endfunction

    function int expected_count(cza_ct_event_kind_e kind, bit optional);
      int n = 0;
      foreach (expected[i]) begin
        if (expected[i].ev.kind == kind && ((expected[i].due_tick == -1) == optional)) n++;
      end
      return n;
    endfunction

  endclass

endpackage
