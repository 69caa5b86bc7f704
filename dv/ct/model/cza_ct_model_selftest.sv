module cza_ct_model_selftest;

  import cza_ct_pkg::*;
  import cza_ct_model_pkg::*;

  int errors = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %s", what);
    end
  endfunction

  // hash and canonical key against the vectors of hash_vectors.py
  task automatic hash_vectors(string path);
    int fd, n, words, keys;
    string tag;
    m_matrix_t matrix;
    cza_ct_req_t req;
    cza_ct_key_t key;
    logic [21:0] word, hash;
    logic [15:0] zone, src_port, dst_port;
    logic family, swapped;
    logic [7:0] protocol;
    logic [127:0] src_addr, dst_addr;
    logic [312:0] key_bits;
    m_reset_matrix(matrix);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(0, $sformatf("cannot open %s", path));
      return;
    end
    words = 0;
    keys = 0;
    while (!$feof(fd)) begin
      n = $fscanf(fd, "%s", tag);
      if (n != 1) break;
      if (tag == "m") begin
        n = $fscanf(fd, "%h", word);
        check(matrix[words] == word, $sformatf("matrix word %0d %h, python %h", words, matrix[words], word));
        words++;
      end else begin
        n = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h", zone, family, protocol, src_addr, dst_addr,
                    src_port, dst_port, swapped, key_bits, hash);
        req = '0;
        req.zone = zone;
        req.family = family;
        req.protocol = protocol;
        req.src_addr = src_addr;
        req.dst_addr = dst_addr;
        req.src_port = src_port;
        req.dst_port = dst_port;
        key = m_canonical(req);
        check(m_swapped(req) == swapped, $sformatf("key %0d swapped", keys));
        check(key == key_bits, $sformatf("key %0d canonical %h, python %h", keys, key, key_bits));
        check(m_hash(key, matrix) == hash, $sformatf("key %0d hash %h, python %h", keys,
                                                     m_hash(key, matrix), hash));
        keys++;
      end
    end
    $fclose(fd);
    check(words == 313 && keys == 400, $sformatf("vectors read: %0d words, %0d keys", words, keys));
    $display("FIGURE hash vectors: %0d matrix words, %0d keys", words, keys);
  endtask

  // a second encoding of the tcp tables, written as transition rules
  function automatic int tcp_rules(bit reply, m_class_e flag_class, int state);
    if (flag_class == M_RST) return 9;
    if (flag_class == M_NONE) return 0;
    if (flag_class == M_FIN) return state inside {1, 2} ? 0 : state inside {3, 4} ? 5 :
                                    state inside {5, 6, 7} ? 7 : state;
    if (!reply) begin
      case (flag_class)
        M_SYN: return state inside {8, 9} ? 1 : state;
        M_SYN_ACK: return state inside {2, 3} ? 3 : 0;
        default: return state inside {1, 2} ? 0 : state inside {3, 4} ? 4 : state inside {5, 6} ? 6 :
                        state inside {7, 8} ? 8 : 9;
      endcase
    end
    case (flag_class)
      M_SYN: return state inside {1, 2} ? 2 : 0;
      M_SYN_ACK: return state inside {1, 2, 3} ? 3 : state;
      default: return state == 5 ? 6 : state == 7 ? 8 : state;
    endcase
  endfunction

  task automatic tcp_tables();
    int checked = 0;
    m_class_e classes[6] = '{M_SYN, M_SYN_ACK, M_FIN, M_ACK, M_RST, M_NONE};
    // flags {syn, ack, fin, rst} to class
    m_class_e by_flags[16] = '{M_NONE, M_RST, M_FIN, M_RST, M_ACK, M_RST, M_FIN, M_RST,
                               M_SYN, M_RST, M_SYN, M_RST, M_SYN_ACK, M_RST, M_SYN_ACK, M_RST};
    for (int f = 0; f < 16; f++) begin
      check(m_flag_class(cza_ct_flags_t'(f)) == by_flags[f], $sformatf("flag class of %b", f[3:0]));
    end
    for (int reply = 0; reply < 2; reply++) begin
      foreach (classes[c]) begin
        for (int state = 1; state <= 9; state++) begin
          check(m_tcp_next(reply[0], classes[c], state) == tcp_rules(reply[0], classes[c], state),
                $sformatf("tcp reply %0d class %s state %0d: table %0d, rules %0d", reply,
                          classes[c].name(), state, m_tcp_next(reply[0], classes[c], state),
                          tcp_rules(reply[0], classes[c], state)));
          checked++;
        end
      end
    end
    $display("FIGURE tcp transitions compared: %0d", checked);
  endtask

  task automatic timeout_classes();
    check(m_timeout_class(8'd6, 4) == 4 && m_timeout_class(8'd17, 10) == 10 &&
          m_timeout_class(8'd17, 11) == 11 && m_timeout_class(8'd1, 10) == 12 &&
          m_timeout_class(8'd58, 11) == 13 && m_timeout_class(8'd47, 10) == 14 &&
          m_timeout_class(8'd0, 11) == 15, "timeout classes");
    check(m_timeout_reset(4) == 7200 && m_timeout_reset(9) == 10 && m_timeout_reset(14) == 600,
          "timeout reset values");
  endtask

  // placement on a small table with hand-placed entries
  function automatic m_slot_t entry(int id, int alternate);
    m_slot_t value;
    value.entry = '0;
    value.entry.valid = 1'b1;
    value.entry.key.port_hi = 16'(id);
    value.entry.key.protocol = 8'd17;
    value.entry.state = STATE_UNREPLIED;
    value.entry.alternate = 9'(alternate);
    value.seen_lo = 0;
    value.seen_hi = 0;
    return value;
  endfunction

  task automatic placement();
    ct_model model;
    int index;
    model = new(1, 8);
    model.op = '{0, 0};

    // both buckets empty: way 0, slot 0, alternate row of way 1
    index = model.place(0, 1, 2, entry(1, 0));
    check(index == model.index_of(0, 0, 1, 0) && model.slots[index].entry.alternate == 2, "empty bucket");

    // way 1 has more room
    for (int s = 1; s < 4; s++) model.slots[model.index_of(0, 0, 1, s)] = entry(10 + s, 3);
    index = model.place(0, 1, 2, entry(2, 0));
    check(index == model.index_of(0, 1, 2, 0) && model.slots[index].entry.alternate == 1, "more room in way 1");

    // one step: residents 0 and 1 of way 0 have full alternate rows, resident 2 moves
    for (int s = 1; s < 4; s++) model.slots[model.index_of(0, 1, 2, s)] = entry(20 + s, 5);
    for (int s = 0; s < 4; s++) model.slots[model.index_of(0, 1, 3, s)] = entry(30 + s, 6);
    model.slots[model.index_of(0, 0, 1, 0)] = entry(1, 3);
    model.slots[model.index_of(0, 0, 1, 1)] = entry(11, 3);
    model.slots[model.index_of(0, 0, 1, 2)] = entry(12, 4);
    model.slots[model.index_of(0, 1, 4, 0)] = entry(40, 7);
    index = model.place(0, 1, 2, entry(3, 0));
    check(index == model.index_of(0, 0, 1, 2) && model.slots[index].entry.key.port_hi == 3 &&
          model.slots[index].entry.alternate == 2, "one step new entry");
    check(model.slots[model.index_of(0, 1, 4, 1)].entry.key.port_hi == 12 &&
          model.slots[model.index_of(0, 1, 4, 1)].entry.alternate == 1, "one step moved entry");

    // two steps: every alternate row full; the second-level entry of resident 0 at way 1
    // row 3 slot 2 has room in way 0 row 6
    model = new(1, 8);
    model.op = '{0, 0};
    for (int s = 0; s < 4; s++) begin
      model.slots[model.index_of(0, 0, 1, s)] = entry(100 + s, 3);
      model.slots[model.index_of(0, 1, 2, s)] = entry(110 + s, 5);
      model.slots[model.index_of(0, 1, 3, s)] = entry(120 + s, s == 2 ? 6 : 1);
      model.slots[model.index_of(0, 0, 5, s)] = entry(130 + s, 2);
    end
    index = model.place(0, 1, 2, entry(4, 0));
    check(index == model.index_of(0, 0, 1, 0) && model.slots[index].entry.key.port_hi == 4, "two steps new entry");
    check(model.slots[model.index_of(0, 1, 3, 2)].entry.key.port_hi == 100 &&
          model.slots[model.index_of(0, 1, 3, 2)].entry.alternate == 1, "two steps resident");
    check(model.slots[model.index_of(0, 0, 6, 0)].entry.key.port_hi == 122 &&
          model.slots[model.index_of(0, 0, 6, 0)].entry.alternate == 3, "two steps second level");

    // no path
    model.slots[model.index_of(0, 0, 1, 0)] = entry(100, 3);
    for (int s = 0; s < 4; s++) model.slots[model.index_of(0, 1, 3, s)] = entry(120 + s, 1);
    index = model.place(0, 1, 2, entry(5, 0));
    check(index == -1, "table full");
  endtask

  initial begin
    string path;
    if (!$value$plusargs("VECTORS=%s", path)) path = "dv/ct/tests/cases/hash_vectors.txt";
    hash_vectors(path);
    tcp_tables();
    timeout_classes();
    placement();
    if (errors == 0) $display("TEST PASS model_selftest");
    else $display("TEST FAIL model_selftest: %0d errors", errors);
    $finish;
  end

endmodule
