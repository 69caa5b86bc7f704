-- bank_pipeline.m : cycle model of one connection-tracking bank.  One firing
-- of "clock" is one clock edge, and its parameters are the inputs that arrive
-- in that cycle.  An operation issues, its two rows are read (or taken from the
-- packet one or two ahead), it is updated in the U stage and retires in the W
-- stage, where the row write and the sequential reference update happen
-- together.  A relocation runs one micro-operation per clock.
--
-- Keys hash to one row per way through MAP0 and MAP1 (base-4 digit k is the
-- row of key k).  Ages are one bit: a tick advance marks every entry, in the
-- table or in a register, past its timeout until a hit refreshes it.  Entries
-- of the keys in FMASK (bit k for key k) match the flush.  run.sh checks
-- several geometries by replacing the constants.

const
  ROWS : 2;
  SLOTS : 2;
  NK : 5;
  MAP0 : 320;
  MAP1 : 20;
  FMASK : 10;
  BOUND : 16;
  WAITS : true;
  AGING : true;
  FLUSHES : true;
  VERSIONS : true;
  MODES : 3;
  COMMANDS : 10;

type
  way_t : 0..1;
  row_t : 0..ROWS-1;
  slot_t : 0..SLOTS-1;
  key_t : 0..NK-1;
  fwd_t : 0..2;
  kind_t : enum { PKT, SCAN, INS, DEL, FLUSH };
  result_t : enum { HIT, CREATED, MISS, FULL, PRESENT, REMOVED, NOT_FOUND, DONE };
  reloc_state_t : enum { R_IDLE, R_FLAGS, R_SEARCH, R_CHOOSE, R_DEEP, R_PICK, R_PATH, R_FETCH,
                         R_PLACE, R_NEAR, R_FAR };

  entry_t : record
    valid : boolean;
    key : key_t;
    ver : boolean;
    due : boolean;
  end;

  row_data_t : array [slot_t] of entry_t;
  pair_t : array [way_t] of row_data_t;

  op_t : record
    valid : boolean;
    kind : kind_t;
    key : key_t;
    commit : boolean;
    change : boolean;
    row : row_t;
    fwd : fwd_t;
  end;

  retire_t : record
    valid : boolean;
    op : op_t;
    rows : pair_t;
    write : array [way_t] of boolean;
    result : result_t;
    old_ver : boolean;
    aged : boolean;
    removed : array [key_t] of boolean;
    removed_ver : array [key_t] of boolean;
  end;

  reloc_t : record
    state : reloc_state_t;
    op : op_t;
    rows : pair_t;
    aged : boolean;
    index : slot_t;
    second : boolean;
    way : way_t;
    slot : slot_t;
    alt : row_t;
    slot2 : slot_t;
    alt2 : row_t;
    third : boolean;
    slot3 : slot_t;
    alt3 : row_t;
    found : array [way_t] of array [slot_t] of boolean;
    found_slot : array [way_t] of array [slot_t] of slot_t;
    found_alt : array [way_t] of array [slot_t] of row_t;
    index2 : slot_t;
    deep_found : array [way_t] of boolean;
    deep_slot : array [way_t] of slot_t;
    deep_slot2 : array [way_t] of slot_t;
    deep_slot3 : array [way_t] of slot_t;
    deep_alt3 : array [way_t] of row_t;
    far : pair_t;
    keep1 : boolean;
    keep2 : boolean;
    keep3 : boolean;
    removed : array [key_t] of boolean;
    removed_ver : array [key_t] of boolean;
  end;

var
  ram : array [way_t] of array [row_t] of row_data_t;
  room : array [way_t] of array [row_t] of boolean;

  -- inputs
  pkt : op_t;
  cmd : op_t;
  allow : boolean;
  scan_on : boolean;
  scan_next : 0..ROWS;
  flush_on : boolean;
  flush_next : 0..ROWS;
  scan_turn : boolean;

  -- pipeline
  c : op_t;
  c_rows : pair_t;
  replay : boolean;
  u : op_t;
  u_rows : pair_t;
  w : retire_t;
  last : pair_t;
  rl : reloc_t;

  -- sequential reference
  g_present : array [key_t] of boolean;
  g_ver : array [key_t] of boolean;
  g_due : array [key_t] of boolean;
  g_flush : array [key_t] of boolean;
  packet_wait : 0..BOUND;
  maint_wait : 0..BOUND;

-- hash and flush match

function power(base : 2..4; k : key_t) : 1..1024;
var p : 1..1024;
begin
  p := 1;
  for i : key_t do
    if i < k then p := p * base; end;
  end;
  return p;
end;

function hrow(k : key_t; way : way_t) : row_t;
begin
  if way = 0 then
    return (MAP0 / power(4, k)) % 4;
  end;
  return (MAP1 / power(4, k)) % 4;
end;

function fmatch(k : key_t) : boolean;
begin
  return (FMASK / power(2, k)) % 2 = 1;
end;

function op_row(o : op_t; way : way_t) : row_t;
begin
  if o.kind = SCAN | o.kind = FLUSH then
    return o.row;
  end;
  return hrow(o.key, way);
end;

function overlaps(a : op_t; b : op_t) : boolean;
begin
  return op_row(a, 0) = op_row(b, 0) | op_row(a, 1) = op_row(b, 1);
end;

-- rows

function free_count(r : row_data_t) : 0..SLOTS;
var n : 0..SLOTS;
begin
  n := 0;
  for s : slot_t do
    if !r[s].valid then n := n + 1; end;
  end;
  return n;
end;

function lowest_free(r : row_data_t) : slot_t;
var f : slot_t;
begin
  undefine f;
  for s : slot_t do
    if isundefined(f) & !r[s].valid then f := s; end;
  end;
  assert !isundefined(f) "lowest free slot of a full row";
  return f;
end;

procedure clear_entry(var e : entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure new_entry(var e : entry_t; k : key_t; aged : boolean);
begin
  e.valid := true;
  e.key := k;
  e.ver := false;
  e.due := AGING & aged;
end;

procedure write_row(way : way_t; r : row_t; data : row_data_t);
begin
  ram[way][r] := data;
  room[way][r] := free_count(data) > 0;
end;

function due(e : entry_t) : boolean;
begin
  return AGING & e.due;
end;

function walk_removes(e : entry_t) : boolean;
begin
  return due(e) | (FLUSHES & flush_on & fmatch(e.key));
end;

function in_flight(kind : kind_t) : boolean;
begin
  return (c.valid & c.kind = kind) | (u.valid & u.kind = kind) | (w.valid & w.op.kind = kind)
         | (rl.state != R_IDLE & rl.op.kind = kind);
end;

procedure clear_op(var o : op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure clear_retire(var r : retire_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_reloc();
begin
  undefine rl;
  rl.state := R_IDLE;
end;

-- U stage: result of the operation in U, from its rows or the rows forwarded
-- from the operation ahead

procedure stage_u(var nw : retire_t; var start : boolean; var src : pair_t);
var hit : boolean; hw : way_t; hs : slot_t; e : entry_t; f0 : 0..SLOTS; f1 : 0..SLOTS;
    cw : way_t; cs : slot_t; creates : boolean;
begin
  clear_retire(nw);
  start := false;
  undefine src;
  if !u.valid then return; end;

  switch u.fwd
  case 0: src := u_rows;
  case 1:
    assert w.valid & w.op.kind = PKT & w.op.key = u.key "forward from W without its source";
    src := w.rows;
  case 2: src := last;
  end;

  nw.valid := true;
  nw.op := u;
  nw.rows := src;
  nw.write[0] := false;
  nw.write[1] := false;
  nw.aged := false;
  for k : key_t do nw.removed[k] := false; end;

  hit := false;
  if u.kind = PKT | u.kind = INS | u.kind = DEL then
    for way : way_t do
      for s : slot_t do
        if !hit & src[way][s].valid then
          if src[way][s].key = u.key then hit := true; hw := way; hs := s; end;
        end;
      end;
    end;
  end;

  creates := false;
  switch u.kind
  case PKT:
    if hit then
      e := src[hw][hs];
      nw.result := HIT;
      nw.old_ver := e.ver;
      if u.change | e.due then
        nw.rows[hw][hs].ver := (VERSIONS & u.change) ? !e.ver : e.ver;
        nw.rows[hw][hs].due := false;
        nw.write[hw] := true;
      end;
    elsif u.commit then
      creates := true;
    else
      nw.result := MISS;
    end;
  case INS:
    if hit then
      nw.result := PRESENT;
      nw.old_ver := src[hw][hs].ver;
    else
      creates := true;
    end;
  case DEL:
    if hit then
      nw.result := REMOVED;
      nw.removed[u.key] := true;
      nw.removed_ver[u.key] := src[hw][hs].ver;
      clear_entry(nw.rows[hw][hs]);
      nw.write[hw] := true;
    else
      nw.result := NOT_FOUND;
    end;
  case SCAN, FLUSH:
    nw.result := DONE;
    for way : way_t do
      for s : slot_t do
        e := src[way][s];
        if e.valid then
          if (u.kind = SCAN & due(e)) | (u.kind = FLUSH & fmatch(e.key)) then
            nw.removed[e.key] := true;
            nw.removed_ver[e.key] := e.ver;
            clear_entry(nw.rows[way][s]);
            nw.write[way] := true;
          end;
        end;
      end;
    end;
  end;

  if creates then
    f0 := free_count(src[0]);
    f1 := free_count(src[1]);
    if f0 = 0 & f1 = 0 then
      start := true;
      clear_retire(nw);
    else
      cw := (f0 >= f1) ? 0 : 1;
      cs := lowest_free(src[cw]);
      new_entry(nw.rows[cw][cs], u.key, false);
      nw.write[cw] := true;
      nw.result := CREATED;
    end;
  end;
end;

-- reference checks of a finished operation

procedure check_removals(removed : array [key_t] of boolean; removed_ver : array [key_t] of boolean);
begin
  for k : key_t do
    if removed[k] then
      assert g_present[k] "removed a key that is absent";
      assert g_ver[k] = removed_ver[k] "lost update on a removed entry";
      g_present[k] := false;
      g_flush[k] := false;
      undefine g_ver[k];
      undefine g_due[k];
    end;
  end;
end;

procedure check_created(k : key_t; aged : boolean);
begin
  assert !g_present[k] "key created twice";
  g_present[k] := true;
  g_ver[k] := false;
  g_due[k] := AGING & aged;
  g_flush[k] := false;
end;

procedure retire();
var k : key_t;
begin
  for way : way_t do
    if w.write[way] then write_row(way, op_row(w.op, way), w.rows[way]); end;
  end;

  if w.op.kind = PKT | w.op.kind = INS | w.op.kind = DEL then
    k := w.op.key;
  end;
  switch w.result
  case HIT:
    assert g_present[k] "hit on an absent key";
    assert g_ver[k] = w.old_ver "lost update";
    g_ver[k] := (VERSIONS & w.op.change) ? !w.old_ver : w.old_ver;
    g_due[k] := AGING & w.aged;
  case CREATED:
    check_created(k, w.aged);
  case MISS, FULL, NOT_FOUND:
    assert !g_present[k] "missed a present key";
  case PRESENT:
    assert g_present[k] & g_ver[k] = w.old_ver "insert saw a stale entry";
  case REMOVED:
    assert w.removed[k] "delete removed another key";
  case DONE:
  end;

  for x : key_t do
    if w.removed[x] & w.op.kind = SCAN then
      assert g_due[x] "scan expired a live entry";
    end;
    if w.removed[x] & w.op.kind = FLUSH then
      assert fmatch(x) "flush removed a non-matching entry";
    end;
  end;
  check_removals(w.removed, w.removed_ver);
end;

-- relocation micro-operations, one per clock; nothing else issues meanwhile

procedure reloc_finish(result : result_t);
begin
  if result = FULL then
    assert !g_present[rl.op.key] "table full for a present key";
  else
    check_removals(rl.removed, rl.removed_ver);
    check_created(rl.op.key, rl.aged);
  end;
  clear_reloc();
end;

procedure reloc_step();
var found : boolean; e : entry_t; e1 : entry_t; e2 : entry_t; e3 : entry_t; a : row_t;
    r : row_data_t; i : slot_t; fs : slot_t; v : way_t;
begin
  switch rl.state
  case R_FLAGS:
    found := false;
    for way : way_t do
      for s : slot_t do
        e := rl.rows[way][s];
        assert e.valid "relocation with a free slot in a bucket";
        if !found & room[1 - way][hrow(e.key, 1 - way)] then
          found := true;
          rl.way := way;
          rl.slot := s;
          rl.alt := hrow(e.key, 1 - way);
        end;
      end;
    end;
    if found then
      rl.second := false;
      rl.third := false;
      rl.state := R_PATH;
    else
      rl.index := 0;
      rl.state := R_SEARCH;
    end;

  case R_SEARCH:
    i := rl.index;
    for way : way_t do
      e := rl.rows[way][i];
      a := hrow(e.key, 1 - way);
      r := ram[1 - way][a];
      rl.found[way][i] := false;
      for s : slot_t do
        if !rl.found[way][i] & r[s].valid then
          if room[way][hrow(r[s].key, way)] then
            rl.found[way][i] := true;
            rl.found_slot[way][i] := s;
            rl.found_alt[way][i] := hrow(r[s].key, way);
          end;
        end;
      end;
    end;
    if i = SLOTS - 1 then
      rl.state := R_CHOOSE;
    else
      rl.index := i + 1;
    end;

  case R_CHOOSE:
    found := false;
    for way : way_t do
      for s : slot_t do
        if !found & rl.found[way][s] then
          found := true;
          rl.way := way;
          rl.slot := s;
          rl.alt := hrow(rl.rows[way][s].key, 1 - way);
          rl.slot2 := rl.found_slot[way][s];
          rl.alt2 := rl.found_alt[way][s];
        end;
      end;
    end;
    if found then
      rl.second := true;
      rl.third := false;
      rl.state := R_PATH;
    else
      rl.index := 0;
      rl.index2 := 0;
      for way : way_t do rl.deep_found[way] := false; end;
      rl.state := R_DEEP;
    end;

  -- second-level entry index2 of resident index of both ways; one whose alternate row is
  -- the resident's bucket is skipped
  case R_DEEP:
    i := rl.index;
    for way : way_t do
      e := rl.rows[way][i];
      e2 := ram[1 - way][hrow(e.key, 1 - way)][rl.index2];
      if e2.valid & hrow(e2.key, way) != op_row(rl.op, way) then
        r := ram[way][hrow(e2.key, way)];
        for s : slot_t do
          if !rl.deep_found[way] & r[s].valid then
            if room[1 - way][hrow(r[s].key, 1 - way)] then
              rl.deep_found[way] := true;
              rl.deep_slot[way] := i;
              rl.deep_slot2[way] := rl.index2;
              rl.deep_slot3[way] := s;
              rl.deep_alt3[way] := hrow(r[s].key, 1 - way);
            end;
          end;
        end;
      end;
    end;
    if rl.index2 = SLOTS - 1 then
      rl.index2 := 0;
      if i = SLOTS - 1 then
        rl.state := R_PICK;
      else
        rl.index := i + 1;
      end;
    else
      rl.index2 := rl.index2 + 1;
    end;

  case R_PICK:
    if rl.deep_found[0] | rl.deep_found[1] then
      if rl.deep_found[0] then v := 0; else v := 1; end;
      rl.way := v;
      rl.slot := rl.deep_slot[v];
      rl.alt := hrow(rl.rows[v][rl.slot].key, 1 - v);
      rl.slot2 := rl.deep_slot2[v];
      rl.alt2 := hrow(ram[1 - v][rl.alt][rl.slot2].key, v);
      rl.slot3 := rl.deep_slot3[v];
      rl.alt3 := rl.deep_alt3[v];
      rl.second := true;
      rl.third := true;
      rl.state := R_PATH;
    else
      reloc_finish(FULL);
    end;

  case R_PATH:
    if rl.third then
      rl.far[rl.way] := ram[rl.way][rl.alt2];
      rl.far[1 - rl.way] := ram[1 - rl.way][rl.alt3];
      rl.state := R_FETCH;
    else
      rl.far[1 - rl.way] := ram[1 - rl.way][rl.alt];
      if rl.second then
        rl.far[rl.way] := ram[rl.way][rl.alt2];
      end;
      rl.state := R_PLACE;
    end;

  -- the third-level row is kept in the unused half of the bucket register
  case R_FETCH:
    e3 := rl.far[rl.way][rl.slot3];
    r := rl.far[1 - rl.way];
    fs := lowest_free(r);
    r[fs] := e3;
    rl.rows[1 - rl.way] := r;
    rl.far[1 - rl.way] := ram[1 - rl.way][rl.alt];
    rl.far[rl.way] := ram[rl.way][rl.alt2];
    rl.state := R_PLACE;

  case R_PLACE:
    for k : key_t do rl.removed[k] := false; end;
    e1 := rl.rows[rl.way][rl.slot];
    rl.keep1 := !walk_removes(e1);
    rl.keep2 := true;
    rl.keep3 := true;
    if !rl.keep1 then
      rl.removed[e1.key] := true;
      rl.removed_ver[e1.key] := e1.ver;
    elsif !rl.second then
      fs := lowest_free(rl.far[1 - rl.way]);
      rl.far[1 - rl.way][fs] := e1;
    else
      e2 := rl.far[1 - rl.way][rl.slot2];
      assert e2.valid & hrow(e2.key, rl.way) = rl.alt2 "second-level entry changed";
      rl.keep2 := !walk_removes(e2);
      rl.far[1 - rl.way][rl.slot2] := e1;
      if !rl.keep2 then
        rl.removed[e2.key] := true;
        rl.removed_ver[e2.key] := e2.ver;
      elsif !rl.third then
        fs := lowest_free(rl.far[rl.way]);
        rl.far[rl.way][fs] := e2;
      else
        e3 := rl.far[rl.way][rl.slot3];
        assert e3.valid & hrow(e3.key, 1 - rl.way) = rl.alt3 "third-level entry changed";
        rl.keep3 := !walk_removes(e3);
        rl.far[rl.way][rl.slot3] := e2;
        if !rl.keep3 then
          rl.removed[e3.key] := true;
          rl.removed_ver[e3.key] := e3.ver;
        end;
      end;
    end;
    new_entry(rl.rows[rl.way][rl.slot], rl.op.key, rl.aged);
    rl.state := R_NEAR;

  case R_NEAR:
    write_row(rl.way, op_row(rl.op, rl.way), rl.rows[rl.way]);
    if rl.keep1 then
      write_row(1 - rl.way, rl.alt, rl.far[1 - rl.way]);
    end;
    if rl.second & rl.keep1 & rl.keep2 then
      rl.state := R_FAR;
    else
      reloc_finish(CREATED);
    end;

  case R_FAR:
    write_row(rl.way, rl.alt2, rl.far[rl.way]);
    if rl.third & rl.keep3 then
      write_row(1 - rl.way, rl.alt3, rl.rows[1 - rl.way]);
    end;
    reloc_finish(CREATED);
  end;
end;

-- issue hazards: a packet may follow a packet of its own key one or two
-- operations ahead without a read; any other overlap holds it

function forward(x : op_t) : 0..3;
var ov_c : boolean; ov_u : boolean; ov_w : boolean; same_c : boolean; same_u : boolean;
    same_w : boolean; busy : boolean;
begin
  ov_c := c.valid & !replay & overlaps(x, c);
  ov_u := u.valid & overlaps(x, u);
  ov_w := w.valid & overlaps(x, w.op);
  same_c := x.kind = PKT & c.valid & !replay & c.kind = PKT & c.key = x.key;
  same_u := x.kind = PKT & u.valid & u.kind = PKT & u.key = x.key;
  same_w := x.kind = PKT & w.valid & w.op.kind = PKT & w.op.key = x.key;
  busy := w.valid & (w.write[0] | w.write[1]);
  if ov_c & same_c & (!ov_u | same_u) & (!ov_w | same_w) then return 1; end;
  if !ov_c & ov_u & same_u & (!ov_w | same_w) then return 2; end;
  if !ov_c & !ov_u & !ov_w & !busy then return 0; end;
  return 3;
end;

startstate
begin
  for way : way_t do
    for r : row_t do
      for s : slot_t do clear_entry(ram[way][r][s]); end;
      room[way][r] := true;
    end;
  end;
  clear_op(pkt);
  clear_op(cmd);
  allow := false;
  scan_on := false;
  scan_next := 0;
  flush_on := false;
  flush_next := 0;
  scan_turn := true;
  clear_op(c);
  undefine c_rows;
  replay := false;
  clear_op(u);
  undefine u_rows;
  clear_retire(w);
  undefine last;
  clear_reloc();
  for k : key_t do
    g_present[k] := false;
    undefine g_ver[k];
    undefine g_due[k];
    g_flush[k] := false;
  end;
  packet_wait := 0;
  maint_wait := 0;
end;

-- a tick advance: every entry, in the table or in a pipeline register, is
-- past its timeout until a packet refreshes it

procedure age_row(var r : row_data_t);
begin
  for s : slot_t do
    if !isundefined(r[s].valid) then
      if r[s].valid then r[s].due := true; end;
    end;
  end;
end;

procedure age_pair(var p : pair_t);
begin
  for way : way_t do age_row(p[way]); end;
end;

procedure age_all();
begin
  for way : way_t do
    for r : row_t do age_row(ram[way][r]); end;
  end;
  age_pair(c_rows);
  age_pair(u_rows);
  if w.valid then
    age_pair(w.rows);
    w.aged := true;
  end;
  age_pair(last);
  if rl.state != R_IDLE then
    age_pair(rl.rows);
    age_pair(rl.far);
    rl.aged := true;
  end;
  for k : key_t do
    if g_present[k] then g_due[k] := true; end;
  end;
end;

-- inputs, applied at the start of a clock.  Packet p > 0 is key (p-1)/MODES,
-- committing and updating, then looking up (then updating only when MODES is
-- three).  Command
-- 1..NK inserts key c-1 and NK+1..2NK deletes key c-NK-1.

function flush_idle() : boolean;
begin
  return !in_flight(FLUSH) & !(replay & c.kind = FLUSH);
end;

function scan_idle() : boolean;
begin
  return !in_flight(SCAN) & !(replay & c.kind = SCAN);
end;

procedure apply_inputs(packet : 0..NK*MODES; command : 0..COMMANDS; grant : boolean;
                       advance : boolean; flush : boolean);
var mode : 0..2;
begin
  if packet != 0 then
    mode := (packet - 1) % MODES;
    pkt.valid := true;
    pkt.kind := PKT;
    pkt.key := (packet - 1) / MODES;
    pkt.commit := mode = 0;
    pkt.change := mode = 0 | (mode = 1 & MODES = 3);
    pkt.fwd := 0;
  end;
  if command != 0 then
    cmd.valid := true;
    cmd.kind := command <= NK ? INS : DEL;
    cmd.key := command <= NK ? command - 1 : command - NK - 1;
    cmd.fwd := 0;
  end;
  if grant then
    allow := true;
  end;
  if advance then
    age_all();
    scan_on := true;
    scan_next := 0;
  end;
  if flush then
    flush_on := true;
    flush_next := 0;
    for k : key_t do g_flush[k] := g_present[k] & fmatch(k); end;
  end;

  -- the command processor feeds the flush rows one after another
  if flush_on & !cmd.valid & flush_next < ROWS then
    cmd.valid := true;
    cmd.kind := FLUSH;
    cmd.row := flush_next;
    cmd.fwd := 0;
    flush_next := flush_next + 1;
  end;
end;

-- ends of a flush and of a scan pass, checked between clocks

procedure check_ends();
begin
  if flush_on & !cmd.valid & flush_next = ROWS & flush_idle() & rl.state = R_IDLE then
    for k : key_t do
      assert !g_flush[k] "entry survived the flush";
    end;
    flush_on := false;
  end;
  if scan_on & scan_next = ROWS & scan_idle() & rl.state = R_IDLE then
    for way : way_t do
      for r : row_t do
        for s : slot_t do
          assert !(ram[way][r][s].valid & ram[way][r][s].due) "entry skipped a scan pass";
        end;
      end;
    end;
    scan_on := false;
  end;
end;

-- one clock edge

ruleset packet : 0..NK*MODES; command : 0..COMMANDS; misc : 0..7 do
rule "clock"
  (packet = 0 | !pkt.valid)
  & (command = 0 | (!cmd.valid & !flush_on))
  & (misc % 2 = 0 | (!allow & (scan_on | cmd.valid | flush_on | command != 0 | misc >= 2)))
  & ((misc / 2) % 2 = 0 | (AGING & !scan_on))
  & (misc / 4 = 0 | (FLUSHES & !flush_on & !cmd.valid & command = 0 & flush_idle()))
==>
var nw : retire_t; start : boolean; src : pair_t; cand : op_t; fwd : 0..3;
    scan_ready : boolean; maint_pending : boolean; take_scan : boolean; issued : boolean;
    is_packet : boolean; is_maint : boolean; is_replay : boolean;
begin
  apply_inputs(packet, command, misc % 2 = 1, (misc / 2) % 2 = 1, misc / 4 = 1);
  scan_ready := scan_on & scan_next < ROWS;
  maint_pending := allow & (scan_ready | cmd.valid);
  issued := false;
  is_packet := false;
  is_maint := false;
  is_replay := false;

  if rl.state != R_IDLE then
    reloc_step();
  else
    stage_u(nw, start, src);

    -- issue choice: replay, then maintenance in its slot, then the packet
    clear_op(cand);
    take_scan := false;
    if replay then
      cand := c;
      is_replay := true;
    elsif maint_pending then
      take_scan := scan_ready & (!cmd.valid | scan_turn);
      if take_scan then
        cand.valid := true;
        cand.kind := SCAN;
        cand.row := scan_next;
      else
        cand := cmd;
      end;
      is_maint := true;
    elsif pkt.valid then
      cand := pkt;
      is_packet := true;
    end;
    fwd := 3;
    if cand.valid & !start then
      if is_replay then
        fwd := 0;
      else
        fwd := forward(cand);
      end;
    end;
    issued := fwd != 3;
    if issued & fwd = 0 then
      assert !(w.valid & (w.write[0] | w.write[1])) "read and write of a single-port way in one cycle";
    end;

    -- W edge, then the stages move
    if w.valid then
      retire();
    end;
    if c.valid & !replay & c.fwd = 2 then
      assert w.valid & w.op.kind = PKT & w.op.key = c.key "two-ahead forward without its source";
      last := w.rows;
    else
      undefine last;
    end;

    if start then
      rl.state := R_FLAGS;
      rl.op := u;
      rl.rows := src;
      rl.aged := false;
          clear_retire(w);
      clear_op(u);
      undefine u_rows;
      replay := c.valid;
      if !replay then clear_op(c); undefine c_rows; end;
    else
      w := nw;
      if c.valid & !replay then
        u := c;
        u_rows := c_rows;
      else
        clear_op(u);
        undefine u_rows;
      end;
      if issued then
        c := cand;
        c.fwd := fwd;
        if fwd = 0 then
          c_rows[0] := ram[0][op_row(cand, 0)];
          c_rows[1] := ram[1][op_row(cand, 1)];
        else
          undefine c_rows;
        end;
        replay := false;
        if is_packet then clear_op(pkt); end;
        if is_maint then
          allow := false;
          if take_scan then
            scan_next := scan_next + 1;
          else
            clear_op(cmd);
          end;
          scan_turn := !take_scan;
        end;
      elsif !replay then
        clear_op(c);
        undefine c_rows;
      end;
    end;
  end;

  -- bounded waits: cycles in which nothing issues while an operation waits
  if !WAITS then
  elsif issued then
    packet_wait := 0;
    maint_wait := 0;
  else
    if pkt.valid then
      assert packet_wait < BOUND - 1 "packet waits too long";
      packet_wait := packet_wait + 1;
    else
      packet_wait := 0;
    end;
    if maint_pending then
      assert maint_wait < BOUND - 1 "maintenance waits too long";
      maint_wait := maint_wait + 1;
    else
      maint_wait := 0;
    end;
  end;

  check_ends();
end;
end;

invariant "has-room flags match the rows"
  forall way : way_t do forall r : row_t do
    room[way][r] = exists s : slot_t do !ram[way][r][s].valid endexists
  endforall endforall;

invariant "a key is in at most one slot"
  forall w0 : way_t do forall r0 : row_t do forall s0 : slot_t do
    forall w1 : way_t do forall r1 : row_t do forall s1 : slot_t do
      (ram[w0][r0][s0].valid & ram[w1][r1][s1].valid & ram[w0][r0][s0].key = ram[w1][r1][s1].key)
      -> (w0 = w1 & r0 = r1 & s0 = s1)
    endforall endforall endforall
  endforall endforall endforall;

invariant "every entry is in a candidate row of its key"
  forall way : way_t do forall r : row_t do forall s : slot_t do
    ram[way][r][s].valid -> hrow(ram[way][r][s].key, way) = r
  endforall endforall endforall;

invariant "the table holds what the sequential reference holds"
  rl.state != R_IDLE |
  forall k : key_t do
    (exists way : way_t do exists s : slot_t do
       ram[way][hrow(k, way)][s].valid & ram[way][hrow(k, way)][s].key = k endexists endexists)
    = g_present[k]
  endforall;

invariant "present entries carry the reference version and age"
  forall way : way_t do forall r : row_t do forall s : slot_t do
    (rl.state = R_IDLE & ram[way][r][s].valid & g_present[ram[way][r][s].key])
    -> (g_ver[ram[way][r][s].key] = ram[way][r][s].ver & g_due[ram[way][r][s].key] = ram[way][r][s].due)
  endforall endforall endforall;

cover "packet forwarded from the operation ahead" c.valid & c.fwd = 1;
cover "packet forwarded from two operations ahead" c.valid & c.fwd = 2;
cover "operation replayed after a relocation" replay & rl.state = R_FLAGS;
cover "one-step relocation" rl.state = R_PLACE & !rl.second;
cover "two-step relocation" rl.state = R_FAR & !rl.third;
cover "three-step relocation" rl.state = R_FAR & rl.third;
cover "relocation finds no path" rl.state = R_PICK & !rl.deep_found[0] & !rl.deep_found[1];
cover "resident removed instead of moved" rl.state = R_NEAR & !rl.keep1;
cover "second-level entry removed instead of moved" rl.state = R_NEAR & rl.second & rl.keep1 & !rl.keep2;
cover "third-level entry removed instead of moved" rl.state = R_FAR & rl.third & !rl.keep3;
cover "relocation during a flush" rl.state = R_PLACE & flush_on;
