-- cleanup_pipeline.m : cycle-level model of commit and the cleanup walk
-- against the key pipeline.  One rule firing is one clock edge; the rule's
-- parameters are the inputs of that cycle (key offered, stage stalls, commit).
--
-- The transaction is already staged: the touched list holds NREC records,
-- each DEL c (a committed entry on Bloom counter c was deleted: its slot reads
-- {old 1, new 0}) or SLOT (a valid rewrite with no counter).  live[c] entries
-- on counter c stay valid in the new generation.  Keys of the old generation
-- look up a deleted entry (they must find it: Bloom bit and old valid bit);
-- keys of the new generation need the Bloom bit of every live entry.
--
-- Key pipeline: accept (stamp, in-flight count) -> Bloom read -> bank probe ->
-- reorder wait -> emit; a key may stall in any stage after accept.
-- Counting-Bloom shadow: single-port RAM with a registered read: read in
-- cycle t, data in t+1, write in t+2; the port does one read or one write per
-- cycle.  A counter c here stands for one RAM word (the three counters of a
-- record sit in one 64-counter word, read and written together).  Bank valid writes go through the update slot (granted in some
-- later cycle; at most one outstanding).
--
--   LAG       : true = the in-flight count is raised one cycle after the stamp
--   INTERLOCK : false = the walk reads a counter with a write still pending

const
  NREC      : 3;
  NK        : 2;          -- keys in the pipeline
  SAT       : 3;
  LAG       : false;
  INTERLOCK : true;

type
  ctr_t   : 0..1;
  rec_i   : 0..NREC-1;
  nrec_t  : 0..NREC;
  kind_t  : enum { DEL, SLOT };
  phase_t : enum { STAGE, WAITOLD, CLEAN, DONE };
  stage_t : enum { ACC, BLOOM, PROBE, WAIT };
  key_i   : scalarset(NK);

  rec_t : record
    k : kind_t;
    c : ctr_t;              -- DEL only
    v : array [0..1] of boolean;   -- valid bits {old, new} of the deleted slot
  end;

  key_t : record
    on  : boolean;
    st  : stage_t;
    old : boolean;          -- stamped with the old generation
    cnt : boolean;          -- counted in infl (LAG)
    t   : rec_i;            -- old key: the deleted entry it looks up
    c   : ctr_t;            -- new key: the counter of a live entry
  end;

  rmw_t : record            -- one stage of the counter read-modify-write
    on : boolean;
    c  : ctr_t;
    v  : 0..SAT;
  end;

var
  phase : phase_t;
  rec   : array [rec_i] of rec_t;
  ptr   : nrec_t;           -- next record the walk issues
  vwr   : boolean;          -- a bank valid write waits for its update slot
  vwr_i : rec_i;
  cnt   : array [ctr_t] of 0..SAT;
  bloom : array [ctr_t] of boolean;
  live  : array [ctr_t] of 0..1;       -- ghost, constant
  infl  : 0..NK;                       -- old-generation keys in flight
  key   : array [key_i] of key_t;
  rd    : rmw_t;            -- read issued last cycle, data now
  wr    : rmw_t;            -- write this cycle

function ndel(c : ctr_t) : 0..NREC;
var n : 0..NREC;
begin
  n := 0;
  for i : rec_i do if rec[i].k = DEL then if rec[i].c = c then n := n + 1; end; end; end;
  return n;
end;

procedure clear_rmw(var x : rmw_t);
begin undefine x; x.on := false; end;

ruleset k0 : kind_t; c0 : ctr_t; k1 : kind_t; c1 : ctr_t; k2 : kind_t; c2 : ctr_t;
        l0 : 0..1; l1 : 0..1 do
  startstate
  begin
    undefine rec;
    rec[0].k := k0; rec[1].k := k1; rec[2].k := k2;
    if k0 = DEL then rec[0].c := c0; end;
    if k1 = DEL then rec[1].c := c1; end;
    if k2 = DEL then rec[2].c := c2; end;
    for i : rec_i do rec[i].v[0] := rec[i].k = DEL; rec[i].v[1] := false; end;
    live[0] := l0; live[1] := l1;
    for c : ctr_t do
      cnt[c] := (live[c] + ndel(c) > SAT) ? SAT : live[c] + ndel(c);
      bloom[c] := cnt[c] > 0;
    end;
    phase := STAGE; ptr := 0; vwr := false; undefine vwr_i; infl := 0;
    for i : key_i do undefine key[i]; key[i].on := false; end;
    clear_rmw(rd); clear_rmw(wr);
  end;
end;

-- key offer this cycle: 0 none, 1 old-style lookup (target record tgt) or
-- new-style lookup (counter tgt mod 2), chosen by the generation at accept
ruleset offer : boolean; tgt : rec_i; commit : boolean; grant : boolean;
        mv : boolean; emitok : boolean do
rule "clock"
  true
==> var acc_old : boolean; placed : boolean; port : boolean; infl0 : 0..NK;
        nk : array [key_i] of key_t; c : ctr_t;
begin
  acc_old := phase = STAGE;                  -- generation at this accept
  infl0 := infl;                             -- registered count, this cycle

  ---- keys move (old values of the tables are read this cycle)
  nk := key;
  for i : key_i do
    if key[i].on then
      switch key[i].st
      case ACC:
        if LAG & key[i].old then nk[i].cnt := true; infl := infl + 1; end;
        nk[i].st := BLOOM;
      case BLOOM:                            -- fixed latency: no stall
        if key[i].old then
          if rec[key[i].t].k = DEL then
            assert bloom[rec[key[i].t].c] "old key: Bloom false negative";
          end;
        else
          assert live[key[i].c] = 0 | bloom[key[i].c] "new key: Bloom false negative";
        end;
        nk[i].st := PROBE;
      case PROBE:                            -- bank queue: may wait
        if mv then
          if key[i].old then
            if rec[key[i].t].k = DEL then
              assert rec[key[i].t].v[0] "old key missed an entry valid in its generation";
            end;
          end;
          nk[i].st := WAIT;
        end;
      case WAIT:
        if emitok then
          if key[i].old & key[i].cnt then
            assert infl > 0 "in-flight underflow"; infl := infl - 1;
          end;
          undefine nk[i]; nk[i].on := false;
        end;
      end;
    end;
  end;

  ---- accept
  if offer then
    placed := false;
    for i : key_i do
      if !placed & !key[i].on then
        placed := true;
        nk[i].on := true; nk[i].st := ACC; nk[i].old := acc_old;
        if acc_old then
          nk[i].t := tgt;
          nk[i].cnt := !LAG;
          if !LAG then infl := infl + 1; end;
        else
          nk[i].c := tgt % 2;
          nk[i].cnt := false;
        end;
      end;
    end;
  end;

  ---- counter RMW pipeline: write stage, then the read data moves on
  port := false;
  if wr.on then
    port := true;
    cnt[wr.c] := wr.v;
    if wr.v = 0 then bloom[wr.c] := false; end;
  end;
  wr := rd;
  if rd.on then
    if rd.v != SAT then assert rd.v > 0 "counter underflow"; wr.v := rd.v - 1; end;
  end;
  clear_rmw(rd);

  ---- bank valid write through the update slot
  if vwr & grant then
    rec[vwr_i].v[0] := rec[vwr_i].v[1];
    vwr := false; undefine vwr_i;
  end;

  ---- the walk issues the next record
  if phase = CLEAN & ptr < NREC & !vwr then
    if rec[ptr].k = DEL then
      c := rec[ptr].c;
      if !port & (!INTERLOCK | !((wr.on & wr.c = c))) then
        rd.on := true; rd.c := c; rd.v := cnt[c];     -- read this cycle
        vwr := true; vwr_i := ptr;
        ptr := ptr + 1;
      end;
    else
      vwr := true; vwr_i := ptr;
      ptr := ptr + 1;
    end;
  end;

  ---- phase control
  switch phase
  case STAGE:   if commit then phase := WAITOLD; end;
  case WAITOLD: if infl0 = 0 then phase := CLEAN; end;
  case CLEAN:   if ptr = NREC & !vwr & !rd.on & !wr.on then phase := DONE; end;
  else
  end;

  key := nk;
end;
end;

invariant "new generation keeps the Bloom bit of every live entry"
  forall c : ctr_t do live[c] = 0 | bloom[c] endforall;

invariant "walk finishes with exact counters"
  phase != DONE |
  forall c : ctr_t do cnt[c] = SAT | cnt[c] = live[c] endforall;

invariant "Bloom bit set iff counter non-zero"
  phase != DONE | forall c : ctr_t do bloom[c] = (cnt[c] > 0) endforall;

liveness "cleanup finishes" phase = DONE;

cover "old key waits in the bank queue while cleanup waits"
  phase = WAITOLD & exists i : key_i do key[i].on & key[i].old & key[i].st = PROBE endexists;
cover "new key reads the Bloom array during the walk"
  phase = CLEAN & exists i : key_i do key[i].on & !key[i].old & key[i].st = BLOOM endexists;
cover "walk issue stalled by a pending write of the same counter"
  phase = CLEAN & ptr < NREC & wr.on & rec[ptr].k = DEL & !vwr & rec[ptr].c = wr.c;
