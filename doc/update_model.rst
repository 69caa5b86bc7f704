Update protocol model
=====================

The hitless-update protocol (generations, commit, cleanup and relocation) is model-checked
in Murphi with rumur before its RTL is written. ``make model`` runs ``dv/murphi/run.sh acl``,
which translates each model, compiles it with ``cc -O2 -mcx16 -pthread``, runs it for at
most 300 s and fails unless the verifier reports no error. Every invariant, assertion,
liveness property and cover counts: a cover that is never reached is an error, so the
review cases named below must lie inside the explored space. Build output goes to
``build/model/``.

Message model (``dv/murphi/update_protocol.m``)
-----------------------------------------------

It covers the active generation bit, two valid bits per slot, the slot contents, the Bloom
bits, the counting-Bloom counters, the touched list, one default-table set with two
generation fields, the in-flight count per generation and the relocation drain barrier.
Commands: add, delete, set default, commit, relocation (copy, barrier, clear), and cleanup
one record per step. Keys: accept (generation stamp, default read), Bloom probe, and one
probe of each bucket, each at its own step, interleaved with every update step.

Size: one tuple, a left bucket of two slots and a right bucket of one slot, three rules
(rules 1 and 2 share Bloom bit 0, rule 3 owns bit 1), counters that saturate at 3 instead
of 15, a touched list of three records, one key in flight. 3,105,376 states, 60 to 85 s on
eight shared cores.

It checks that every key's result equals the result of the ghost rule set of its
generation (a hit exactly when the rule is in that set), that the default a key reads is
its generation's ghost default, that a slot valid in the active generation or in a
generation with keys in flight has its Bloom bit set, that a Bloom bit is set exactly when
its counter is non-zero, that no counter underflows or falls below its live rules, that
the counters equal the committed rule count once cleanup is done, that both generations
agree after cleanup, that the tables match the ghost sets, and (liveness) that the command
engine can always return to idle staging; deadlock detection is on.

It leaves out tuple masks and set tuple, rank order between several matching rules, the
CAM, the hash functions (a rule has one Bloom bit instead of three), relocation chains
(a chain is a sequence of single moves, each with its own barrier), command errors other
than transaction full, the update-slot windows, the reorder buffer (a key leaves at its
last probe), reset and initialisation, and more than one key in flight.

Cycle model (``dv/murphi/cleanup_pipeline.m``)
----------------------------------------------

One rule firing is one clock edge. It starts from a staged transaction of three records,
each a delete record on one of two counter-RAM words or a slot record, with zero or one
live rule per word, and covers the commit edge, the old-generation in-flight count,
the cleanup walk with the counter read-modify-write in the single-port RAM (read in cycle
t, data in t+1, write in t+2), Bloom clears, bank valid writes through the update slot
(granted in some later cycle, one outstanding), and two keys that move through accept,
Bloom read (fixed latency), bank probe (may wait in the queue) and the reorder wait (may
wait for the output). 71,028 states, 11 to 17 s. It leaves out staging, default records
(message model), hashing, bank queue order and the relocation barrier's timing.

Decisions
---------

* Staging accesses of one add, delete or set default are atomic in the message model: keys
  of the current generation cannot observe their order, because they touch only
  next-generation bits and can only add Bloom positives. Relocation is split into copy,
  barrier and clear.
* Relocation is an environment move at any idle point of staging, which over-approximates
  the moves that adds trigger. The original slot is cleared, and a following add may then
  reuse it; this equals overwriting it in one access.
* A key reads its default at acceptance, so the default is checked there. The model emits a
  key at its last probe: waiting longer can only delay cleanup and barrier clears.
* Add and delete records both carry the slot and both settle it; only a delete record
  carries hash A and decrements. A default record carries the set and the action.
* The model never adds a rule already valid in the next generation. The plan does not say
  whether add rejects a duplicate; with duplicates a later delete removes one copy only.
* A decrement that meets zero is an error in the model. In the RTL a 4-bit counter would
  wrap to 15 and stick, so the RTL asserts that a decrement never meets zero.
* The cleanup walk does not read a counter-RAM word while a write of that word is still in
  its pipeline (address compare and stall). The plan stated no stall here; without it two
  delete records in one word lose a decrement (case 6).
* The in-flight count of a generation is raised in the cycle of the stamp, and cleanup's
  zero test covers every key accepted up to and including the commit edge (case 7).

Findings
--------

The protocol of the plan passed both models. Variants, each run once and then removed
from the run (``VARIANT`` in the message model, ``LAG`` and ``INTERLOCK`` in the cycle
model), gave these counterexamples.

1. Decrements decided from the slot's bits, no decrement before cleanup (``VARIANT 1``):
   add rule 1, delete it, commit. At cleanup the slot reads {0,0}, so nothing is
   decremented and bit 0 stays set for good (false positives, counters drift to
   saturation).
2. The old plan, same-transaction delete decremented at once (``VARIANT 2``): commit rule
   1 in slot 0; add rule 3 in slot 2, delete it (bit 1 counter 1 to 0); relocate rule 1
   into slot 2, delete it; commit. The add record of slot 2 sees {1,0} and decrements bit 1
   again: underflow.
3. Same variant, underflow ignored: commit rule 3 in slot 0; add rule 2 in slot 2 and rule 1
   in slot 1 (bit 0 counter 2); delete rule 2 (counter 1); relocate rule 3 into slot 2;
   delete it; commit. The stale add record of slot 2 decrements bit 0 to zero while rule 1
   is live: Bloom false negative, rule 1 is missed (R1). The same happens with rule 3
   deleted and added again in place of rule 1.
4. Default written into both fields (``VARIANT 3``): set default allow, set default deny,
   commit. Walking the first record writes allow into the active field; the next key that
   misses gets allow instead of deny (R5 text).
5. The review's R1 sequence (rule 1 committed on bit 0, add and delete rule 2 on bit 0,
   relocate committed rule 3 into the freed slot, delete it, commit) is reached by the
   correct model (cover), and rule 1 is still found.
6. Walk without the interlock (``INTERLOCK false``): two delete records on one counter word,
   counter 2, no live rule. The second read is issued one cycle after the first, before its
   write, and both write 1: the counter ends at 1, its bit stays set.
7. In-flight count raised one cycle after the stamp (``LAG true``): a key of the old
   generation is accepted in the commit cycle, cleanup sees a zero count in the next
   cycle, settles the deleted slot, and the key's bank probe misses a rule valid in its
   generation.

Cases for the testbench
-----------------------

Each case runs at the top level with the reference model checking every result. "Force a
relocation" means filling both candidate buckets of the new rule so that the add moves a
committed entry into the slot named.

* **stale_add_record** (R1, finding 3 and 5): commit Y. In one transaction add N with a
  Bloom bit of Y's word and bit, delete N, add a rule whose add forces committed E into N's
  freed slot, delete E, commit, keep keys running. Expected: keys for Y hit Y before, during
  and after cleanup; keys for N and E miss with the default after the commit; the counters
  of N's and E's bits return to their value before the transaction.
* **readd_after_relocation** (finding 3, second form): commit E. Add R into slot S, delete
  R, add R again elsewhere, force E into S, delete E, commit. Expected: keys for R hit
  after the commit and after cleanup; E misses.
* **no_underflow** (finding 2): commit E. Add C, delete C, force E into C's freed slot,
  delete E, commit. Expected: no counter-underflow assertion; C's and E's counters end at
  zero and keys for C and E cause no bucket read.
* **add_delete_same_txn** (finding 1): add R, delete R, commit. Expected: after cleanup R's
  three counters are back to zero and keys for R cause no bucket read.
* **default_twice** (finding 4, R5): under an unbroken key stream, set default allow, then
  deny for one set, commit. Expected: every miss of that set before the flip has the old
  default, every miss after it deny, never allow, also after cleanup.
* **walk_same_word** (finding 6): commit two rules whose hash A picks the same Bloom word,
  delete both in one transaction, commit. Expected: both words' counters end at zero and
  the Bloom bits clear; adding and deleting one of them again raises no underflow.
* **accept_on_commit_edge** (finding 7): commit E. Delete E, then commit with a key for E
  offered in the cycle of the commit edge and the output stalled. Expected: that key hits
  E, cleanup does not start until it has left, keys after the edge miss E.
* **barrier_hold** (cover): with a key accepted just before a forced relocation's copy and
  the output stalled, the original slot is not freed until the key has left, and the key
  hits the moved rule.
