-- update_protocol.m : message-level model of the hitless-update protocol
--
-- One tuple, a left bucket of two slots (0, 1) and a right bucket of one slot
-- (2), three rules, two Bloom bits with counters saturating at 3, a touched
-- list of three records, one key in flight, one default-table set.  Rules 1
-- and 2 share Bloom bit 0, rule 3 owns bit 1.  Every rule may live in either
-- bucket, so the alternate bucket of an entry is always the other bucket.
-- Two keys in flight and the cycle timing are in cleanup_pipeline.m.
--
-- Granularity: one rule firing is one command-engine access or one key step.
-- Staging accesses of add, delete and set default are atomic (current-
-- generation keys cannot observe their order: they only touch next-generation
-- bits and can only add Bloom positives).  Relocation is split into copy,
-- drain barrier and clear.  Cleanup is one rule firing per touched record.
-- Relocation is an environment move allowed at any idle point of staging
-- (over-approximates the relocations that adds trigger).
--
-- VARIANT selects a deliberately wrong rule, to reproduce the review cases:
--   0  the protocol of the plan (run by make model)
--   1  cleanup decides decrements from the slot's current bits, records are
--      location plus hash only, no decrement before cleanup
--   2  as 1, and a same-transaction delete decrements at once (old plan, R1/R6)
--   3  cleanup writes a default record into both generation fields (R5 text)
-- See doc/update_model.rst.

const
  NSLOT   : 3;        -- slots 0,1 in the left bucket, slot 2 in the right
  NRULE   : 3;
  NBIT    : 2;        -- Bloom bits of the single tuple
  SAT     : 3;        -- counter saturation value (RTL: 15, 4-bit)
  NREC    : 3;        -- touched-list capacity (RTL: 512)
  NKEY    : 1;        -- keys in flight (see the header: emitted at last probe)
  VARIANT : 0;

type
  gen_t    : 0..1;
  slot_i   : 0..NSLOT-1;
  bkt_t    : 0..1;
  rule_t   : 1..NRULE;
  bit_t    : 0..NBIT-1;
  cnt_t    : 0..SAT;
  act_t    : enum { ALLOW, DENY };
  kind_t   : enum { RADD, RDEL, RDEF };
  phase_t  : enum { STAGE, WAITOLD, CLEAN };
  key_i    : scalarset(NKEY);
  nkey_t   : 0..NKEY;
  rec_i    : 0..NREC-1;
  nrec_t   : 0..NREC;

  slot_t : record
    v : array [gen_t] of boolean;   -- generation valid bits
    r : rule_t;                      -- contents; undefined when v = {0,0}
  end;

  rec_t : record                     -- touched-list record
    k : kind_t;
    s : slot_i;                      -- RADD, RDEL
    b : bit_t;                       -- RDEL (hash A); RADD too in variants 1, 2
    a : act_t;                       -- RDEF
  end;

  key_t : record                     -- a key in flight; all but on undefined if not
    on   : boolean;
    g    : gen_t;                    -- generation stamp
    bar  : boolean;                  -- accepted before a pending relocation copy
    r    : rule_t;                   -- the rule whose masked key it carries
    bl   : boolean;                  -- Bloom probed
    pr   : array [bkt_t] of boolean; -- bucket probed
  end;

var
  cur    : gen_t;                          -- active generation
  slot   : array [slot_i] of slot_t;
  bloom  : array [bit_t] of boolean;
  cnt    : array [bit_t] of cnt_t;         -- counting-Bloom shadow
  def    : array [gen_t] of act_t;         -- default table, one set
  rec    : array [rec_i] of rec_t;
  nrec   : nrec_t;
  phase  : phase_t;
  cptr   : nrec_t;                         -- cleanup walk pointer (CLEAN only)
  rl_on  : boolean;                        -- relocation between copy and clear
  rl_src : slot_i;                         -- (undefined unless rl_on)
  key    : array [key_i] of key_t;
  infl   : array [gen_t] of nkey_t;        -- in-flight count per generation
  -- ghost state
  gset   : array [gen_t] of array [rule_t] of boolean;
  gdef   : array [gen_t] of act_t;

function nx() : gen_t; begin return 1 - cur; end;
function bkt(s : slot_i) : bkt_t; begin return s / 2; end;   -- slots 0,1 | 2(,3)
function hb(r : rule_t) : bit_t; begin if r = 3 then return 1; else return 0; end; end;

function isfree(s : slot_i) : boolean;
begin return !slot[s].v[0] & !slot[s].v[1]; end;

function holds(s : slot_i; g : gen_t; r : rule_t) : boolean;
begin return slot[s].v[g] & slot[s].r = r; end;

function idle() : boolean;
begin return phase = STAGE & !rl_on; end;

procedure free_slot(s : slot_i);
begin
  slot[s].v[0] := false; slot[s].v[1] := false; undefine slot[s].r;
end;

procedure dec(b : bit_t);
begin
  if cnt[b] != SAT then
    assert cnt[b] > 0 "counter underflow";
    cnt[b] := cnt[b] - 1;
    if cnt[b] = 0 then bloom[b] := false; end;
  end;
end;

procedure append(k : kind_t; s : slot_i; b : bit_t; a : act_t; uses : 0..3);
-- uses: 0 none, 1 slot, 2 slot+bit, 3 action
begin
  rec[nrec].k := k;
  if uses = 1 | uses = 2 then rec[nrec].s := s; end;
  if uses = 2 then rec[nrec].b := b; end;
  if uses = 3 then rec[nrec].a := a; end;
  nrec := nrec + 1;
end;

startstate
begin
  cur := 0;
  for s : slot_i do free_slot(s); end;
  for b : bit_t do bloom[b] := false; cnt[b] := 0; end;
  def[0] := DENY; def[1] := DENY;
  for i : rec_i do undefine rec[i]; end;
  nrec := 0; phase := STAGE; undefine cptr;
  rl_on := false; undefine rl_src;
  for i : key_i do undefine key[i]; key[i].on := false; end;
  infl[0] := 0; infl[1] := 0;
  for g : gen_t do
    for r : rule_t do gset[g][r] := false; end;
    gdef[g] := DENY;
  end;
end;

------------------------------------------------------------------ keys
-- A key reads the default at acceptance and takes it as its action on a miss,
-- so the default is checked there.  The result is decided at the key's last
-- probe (its first hit, or its second miss) and checked there; the key is
-- emitted at that point.  The wait in the
-- reorder buffer is not modelled: it only delays emission, which can only
-- delay cleanup and relocation clears (fewer interleavings, never more), and
-- the keys in flight form an unordered pool (symmetric key index).
procedure emit(i : key_i; hit : boolean);
begin
  assert hit = gset[key[i].g][key[i].r]
    "result differs from the rule set of the key's generation";
  assert infl[key[i].g] > 0 "in-flight count underflow";
  infl[key[i].g] := infl[key[i].g] - 1;
  undefine key[i]; key[i].on := false;
end;

ruleset i : key_i; r : rule_t do
  rule "accept key"
    !key[i].on
  ==> begin
    assert def[cur] = gdef[cur] "key reads the wrong default";
    key[i].on := true; key[i].g := cur; key[i].r := r;
    key[i].bl := false; key[i].pr[0] := false; key[i].pr[1] := false;
    key[i].bar := false;
    infl[cur] := infl[cur] + 1;
  end;
end;

ruleset i : key_i do
  rule "key Bloom probe"
    key[i].on & !key[i].bl
  ==> begin
    key[i].bl := true;
    if !bloom[hb(key[i].r)] then emit(i, false); end;   -- negative: no probe
  end;

  ruleset b : bkt_t do
    rule "key bucket probe"
      key[i].on & key[i].bl & !key[i].pr[b]
    ==> begin
      if exists s : slot_i do bkt(s) = b & holds(s, key[i].g, key[i].r) endexists
      then emit(i, true);                        -- a hit decides the result
      else
        key[i].pr[b] := true;
        if key[i].pr[0] & key[i].pr[1] then emit(i, false); end;
      end;
    end;
  end;
end;

------------------------------------------------------------------ commands
ruleset r : rule_t; s : slot_i do
  rule "add"
    idle() & !gset[nx()][r] & isfree(s) & nrec < NREC
  ==> begin
    slot[s].r := r; slot[s].v[cur] := false; slot[s].v[nx()] := true;
    if cnt[hb(r)] != SAT then cnt[hb(r)] := cnt[hb(r)] + 1; end;
    bloom[hb(r)] := true;
    if VARIANT = 0 | VARIANT = 3 then append(RADD, s, 0, ALLOW, 1);
    else append(RADD, s, hb(r), ALLOW, 2); end;
    gset[nx()][r] := true;
  end;
end;

ruleset s : slot_i do
  rule "delete"
    idle() & slot[s].v[nx()] & nrec < NREC
  ==> var r : rule_t; same : boolean;
  begin
    r := slot[s].r;
    same := !slot[s].v[cur];                 -- added in this transaction
    slot[s].v[nx()] := false;
    gset[nx()][r] := false;
    if same then free_slot(s); end;          -- {0,0}: reusable at once
    if VARIANT = 2 & same then
      dec(hb(r));                            -- old plan: decrement at once
    else
      append(RDEL, s, hb(r), ALLOW, 2);
    end;
  end;
end;

ruleset a : act_t do
  rule "set default"
    idle() & nrec < NREC
  ==> begin
    def[nx()] := a;
    append(RDEF, 0, 0, a, 3);
    gdef[nx()] := a;
  end;
end;

-- relocation: copy a both-valid entry into a free slot of its alternate
-- bucket with both bits set, drain every key accepted before the copy, clear
ruleset f : slot_i; t : slot_i do
  rule "relocate: copy"
    idle() & bkt(f) != bkt(t) & slot[f].v[0] & slot[f].v[1] & isfree(t)
  ==> begin
    slot[t].r := slot[f].r; slot[t].v[0] := true; slot[t].v[1] := true;
    for i : key_i do if key[i].on then key[i].bar := true; end; end;
    rl_on := true; rl_src := f;
  end;
end;

rule "relocate: clear original after drain"
  rl_on & forall i : key_i do !key[i].on | !key[i].bar endforall
==> begin
  free_slot(rl_src);
  rl_on := false; undefine rl_src;
end;

rule "commit"
  idle()
==> begin
  cur := nx();
  phase := WAITOLD;
end;

rule "cleanup: old generation drained"
  phase = WAITOLD & infl[nx()] = 0
==> begin
  phase := CLEAN; cptr := 0;
  gset[nx()] := gset[cur];                     -- the old sets are dead now
  gdef[nx()] := gdef[cur];
end;

rule "cleanup: walk one record"
  phase = CLEAN & cptr < nrec
==> var s : slot_i;
begin
    if rec[cptr].k = RDEF then
      if VARIANT = 3 then def[0] := rec[cptr].a; def[1] := rec[cptr].a;
      else def[nx()] := rec[cptr].a; end;       -- inactive field only
    else
      s := rec[cptr].s;
      if VARIANT = 1 | VARIANT = 2 then
        if slot[s].v[nx()] & !slot[s].v[cur] then dec(rec[cptr].b); end;
      elsif rec[cptr].k = RDEL then
        dec(rec[cptr].b);                        -- by record kind, once
      end;
      slot[s].v[nx()] := slot[s].v[cur];
      if !slot[s].v[cur] then free_slot(s); end;
    end;
    undefine rec[cptr];                        -- walked records are dead
    cptr := cptr + 1;
end;

rule "cleanup: done"
  phase = CLEAN & cptr = nrec
==> begin
  for s : slot_i do
    assert slot[s].v[0] = slot[s].v[1] "generations differ after cleanup";
  end;
  assert def[0] = def[1] "default fields differ after cleanup";
  for i : rec_i do undefine rec[i]; end;
  nrec := 0; undefine cptr;
  phase := STAGE;
end;

------------------------------------------------------------------ properties
function refs(g : gen_t; b : bit_t) : 0..NRULE;
var n : 0..NRULE;
begin
  n := 0;
  for r : rule_t do if gset[g][r] & hb(r) = b then n := n + 1; end; end;
  return n;
end;

invariant "Bloom no false negative"
  forall s : slot_i do
    (!isundefined(slot[s].r) &
     (slot[s].v[cur] | (slot[s].v[0] & infl[0] > 0) | (slot[s].v[1] & infl[1] > 0)))
    -> bloom[hb(slot[s].r)]
  endforall;

invariant "Bloom bit set iff counter non-zero"
  forall b : bit_t do bloom[b] = (cnt[b] > 0) endforall;

function refs_any(b : bit_t) : 0..NRULE;
var n : 0..NRULE;
begin
  n := 0;
  for r : rule_t do if (gset[0][r] | gset[1][r]) & hb(r) = b then n := n + 1; end; end;
  return n;
end;

-- no counter below its live references: during staging and the drain both
-- rule sets are live, during the walk only the new one
invariant "counter covers the live entries"
  forall b : bit_t do
    cnt[b] = SAT | (phase = CLEAN ? cnt[b] >= refs(cur, b) : cnt[b] >= refs_any(b))
  endforall;

invariant "quiescent counters exact"
  !(phase = STAGE & nrec = 0) |
  forall b : bit_t do cnt[b] = SAT | cnt[b] = refs(cur, b) endforall;

invariant "active table matches its rule set"
  forall r : rule_t do
    gset[cur][r] = exists s : slot_i do holds(s, cur, r) endexists
  endforall;

invariant "staged or old table matches its rule set"
  phase = CLEAN |
  forall r : rule_t do
    gset[nx()][r] = exists s : slot_i do holds(s, nx(), r) endexists
  endforall;

function inflight(g : gen_t) : nkey_t;
var n : nkey_t;
begin
  n := 0;
  for i : key_i do if key[i].on & key[i].g = g then n := n + 1; end; end;
  return n;
end;

invariant "in-flight counts match the keys"
  forall g : gen_t do infl[g] = inflight(g) endforall;

invariant "no old-generation key during cleanup walk"
  phase != CLEAN | infl[nx()] = 0;

liveness "command engine returns to idle staging"
  phase = STAGE & !rl_on;

------------------------------------------------------------------ covers
-- Every cover must be reached, or the run fails.  They show that the review
-- cases are inside the explored space (all their continuations are checked).

-- R1: an add record names a slot that now holds a committed entry deleted in
-- this transaction (the slot was freed by a same-transaction delete of a rule
-- on Bloom bit 0 and a relocation moved the committed entry in), while rule 1
-- is committed on the same bit 0.
function r1_stale() : boolean;
begin
  if phase != STAGE | !gset[cur][1] | !gset[nx()][1] then return false; end;
  for i : rec_i do
    if i < nrec then
      if rec[i].k = RADD then
        if slot[rec[i].s].v[cur] & !slot[rec[i].s].v[nx()] then
          for j : rec_i do
            if j < nrec then
              if rec[j].k = RDEL then
                if rec[j].s = rec[i].s & rec[j].b = 0 then return true; end;
              end;
            end;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- R5 text: one set's default staged twice, allow then deny
function def_twice() : boolean;
begin
  for i : rec_i do
    for j : rec_i do
      if i < j & !isundefined(rec[i].k) & !isundefined(rec[j].k) then
        if rec[i].k = RDEF & rec[j].k = RDEF then
          if rec[i].a = ALLOW & rec[j].a = DENY then return true; end;
        end;
      end;
    end;
  end;
  return false;
end;

-- R6 corner: a committed rule deleted and added again in one transaction
function readd() : boolean;
begin
  for s : slot_i do
    for t : slot_i do
      if slot[s].v[cur] & !slot[s].v[nx()] & !slot[t].v[cur] & slot[t].v[nx()] then
        if slot[s].r = slot[t].r then return true; end;
      end;
    end;
  end;
  return false;
end;

function key_in(g : gen_t) : boolean;
begin return exists i : key_i do key[i].on & key[i].g = g endexists; end;

cover "R1 stale add record with rule 1 committed on the shared bit" r1_stale();
cover "default staged allow then deny" def_twice();
cover "delete and re-add of one rule in a transaction" readd();
cover "relocation barrier holds a key" rl_on & key_in(0) | rl_on & key_in(1);
cover "old-generation key in flight after commit" phase = WAITOLD & key_in(nx());
cover "cleanup walk with a key in flight" phase = CLEAN & cptr < nrec & key_in(cur);
cover "Bloom counter saturated" cnt[0] = SAT;
cover "touched list full" nrec = NREC;
