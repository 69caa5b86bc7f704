============
Verification
============

The top-level testbench (``cza_tb_top``) drives the key stream, the result stream and the
AXI4-Lite port, and checks every result and command response against the reference model
(``cza_ref_model``) and the specification. Each line of ``dv/tests/tests.txt`` names a
test and the build it runs in. The test plan's events are checked as cover points.

Cover points
============

The cover points are SVA ``cover property`` statements in ``dv/coverage/cza_cover_points.sv``,
which binds them into the command processor, the table update, the relocation engine, the counting-Bloom
shadow, the Bloom filter, the bank dispatcher and the top. Each label is a single point,
whatever the build, because the per-bank events are combined inside the bound module.
Verilator counts them in a build with ``--coverage-user``, a run with
``+verilator+coverage+file+<path>`` writes the counts, and ``verilator_coverage`` reads them.

Every point below is hit in the top-level tests of ``dv/tests/tests.txt``. The last column
names the tests that hit it; where several do, the test written for the event comes first.

.. list-table::
   :header-rows: 1
   :widths: 44 30 26

   * - event
     - label
     - tests
   * - add answered OK
     - ``opcode_add_c``
     - ``collisions``, ``hitless_update`` and most others
   * - add ternary answered OK
     - ``opcode_add_ternary_c``
     - ``equal_priority``, ``collisions``
   * - delete answered OK
     - ``opcode_delete_c``
     - ``collisions``, ``hitless_readd``
   * - delete ternary answered OK
     - ``opcode_delete_ternary_c``
     - ``ternary_delete``
   * - set tuple answered OK
     - ``opcode_set_tuple_c``
     - every test that loads rules
   * - set default answered OK
     - ``opcode_set_default_c``
     - ``command_errors``, ``hitless_r5``
   * - commit answered OK
     - ``opcode_commit_c``
     - every test that loads rules
   * - status answered OK
     - ``opcode_status_c``
     - ``command_errors``, ``registers``
   * - response OK
     - ``status_ok_c``
     - every test that loads rules
   * - response BAD_OPCODE
     - ``status_bad_opcode_c``
     - ``command_errors``
   * - response BAD_LENGTH
     - ``status_bad_length_c``
     - ``command_errors``, ``framing``
   * - response BAD_ARGUMENT
     - ``status_bad_argument_c``
     - ``command_errors``
   * - response FULL
     - ``status_full_c``
     - ``collisions``
   * - response TRANSACTION_FULL
     - ``status_transaction_full_c``
     - ``transaction_full``
   * - response NOT_FOUND
     - ``status_not_found_c``
     - ``command_errors``, ``hitless_readd``, ``ternary_delete``
   * - response TUPLE_BUSY
     - ``status_tuple_busy_c``
     - ``command_errors``, ``transaction_full``
   * - response ABORTED
     - ``status_aborted_c``
     - ``framing``
   * - tuple rule placed in the CAM because both buckets are full and no chain exists
     - ``add_to_cam_c``
     - ``collisions``, ``line_rate``
   * - add answered FULL with no table, CAM, counter or default write
     - ``full_unchanged_c``
     - ``collisions``
   * - relocation completed over a chain of one move
     - ``relocation_depth_one_c``
     - ``collisions``, ``hitless_r1``
   * - relocation completed over a chain of two moves
     - ``relocation_depth_two_c``
     - ``collisions``
   * - relocation completed over a chain of three moves
     - ``relocation_depth_three_c``
     - ``collisions``
   * - Bloom read meeting a write on its word, tuple forced positive
     - ``bloom_collision_positive_c``
     - ``hitless_update``, ``hitless_readd``, ``hitless_model``
   * - update access issued while a probe waits in the same bank
     - ``update_delays_probe_c``
     - ``hitless_commit_queued``, ``hitless_update``
   * - full bank queue holding the key in dispatch
     - ``queue_full_stall_c``
     - ``hitless_commit_queued``, ``backpressure``
   * - full reorder buffer holding ``key_ready_o`` low against a waiting key
     - ``reorder_full_holds_key_c``
     - ``backpressure``
   * - all eight key credits taken, holding ``key_ready_o`` low against a waiting key
     - ``credits_out_holds_key_c``
     - ``worst_latency``, ``backpressure``
   * - commit flip while a bank queue holds probes
     - ``commit_with_queued_key_c``
     - ``hitless_commit_queued``
   * - add of a rule whose deleted entry of the same transaction is still in its bucket
     - ``readd_in_transaction_c``
     - ``hitless_readd``
   * - two matches of one key with equal priority and different rule IDs, in one bank
     - ``equal_priority_in_bank_c``
     - ``equal_priority``
   * - two matches of one key with equal priority and different rule IDs, in two banks
     - ``equal_priority_across_banks_c``
     - ``equal_priority``
   * - commit offered to the processor while cleanup runs
     - ``second_commit_in_cleanup_c``
     - ``commit_during_cleanup``
   * - reset asserted during cleanup with keys in flight or offered
     - ``reset_in_cleanup_c``
     - ``hitless_reset_cleanup``, ``reset_traffic``
   * - result held by backpressure with more than 32 reorder entries in use
     - ``backpressure_reorder_half_c``
     - ``backpressure``, ``hitless_double_commit``
   * - touched list full
     - ``touched_list_full_c``
     - ``transaction_full``, ``worst_latency``
   * - counting-Bloom counter incremented from 14 to 15
     - ``counter_saturates_c``
     - ``saturated_counter``, ``counter_saturation``
   * - delete record meeting a saturated counter, which stays at 15
     - ``saturated_counter_kept_c``
     - ``saturated_counter``
   * - command offered to the processor while the response FIFO is full
     - ``response_fifo_full_stall_c``
     - ``response_backlog``

Directed tests
==============

These tests were written for events that the other tests do not reach. Each drives only
the ports and checks every result and response against the reference model.

=========================  ==============================================================
test                       stimulus and checks
=========================  ==============================================================
``transaction_full``       Fills the touched list with every record kind under a key
                           stream, in the proof build (16 records). Add, add ternary,
                           delete, delete ternary and set default then answer
                           TRANSACTION_FULL (a delete of an absent rule included), set
                           tuple still answers TUPLE_BUSY, and the occupancy registers do
                           not move. After the commit the refused commands run.
``saturated_counter``      Adds 17 rules of one tuple that share all of hash A, then
                           deletes them. ``PROBES`` shows that keys with that hash A still
                           send two probes after cleanup, because the saturated counters
                           keep their bits, while the bits of a control rule in another
                           tuple clear.
``commit_during_cleanup``  Writes two commits back to back under a slow output, so the
                           second reaches the processor during the first one's cleanup.
                           The second flip must follow the last result of the retired
                           generation.
``ternary_delete``         Deletes committed and staged CAM entries under a key stream and
                           checks NOT_FOUND for a second delete and a wrong rule ID, that a
                           deleted committed entry stays occupied until cleanup, and that
                           an entry added and deleted in one transaction is reused at once.
``response_backlog``       Writes more short commands than the response FIFO holds without
                           reading a response. ``RSP_LEVEL`` stays at 16 with commands left
                           in the command FIFO, results keep flowing, and the responses
                           then arrive in command order.
``state_backlog``          Holds the processor on a full response FIFO with staging
                           commands and then a commit queued behind it, under a key
                           stream. STATE bits 0 and 1, the walk progress, ``RSP_LEVEL``,
                           ``CMD_FREE``, ``COMMANDS`` and the occupancy registers must not
                           move while the commands wait, STATE bit 3 must read busy and
                           bit 2 clear, also with the commit queued, and STATE reads idle
                           after the drain.
``soak``                   A seeded stream of every command kind, malformed and cut-short
                           commands included, under a key stream with gaps, withdrawn
                           offers and output stalls, with one reset in an open
                           transaction. Crowded buckets force relocations, CAM placement
                           and FULL, and tuples are emptied and given new shapes. CAM
                           placement is checked against the lowest free entry, delete
                           locations against the rule's buckets, and the occupancy,
                           command and sticky registers at quiet points. A result or
                           response that does not arrive in time fails the test, and so
                           does a run in which no delete met a moved entry.
                           ``+SEED`` and ``+STEPS`` set the stream.
=========================  ==============================================================

Formal proofs
=============

``make formal`` (``dv/formal/run.sh acl ct``) runs the tasks of ``dv/formal/cza_formal.sby``
and of the flow table's proof file with SymbiYosys, in one pool of at most one task per core
(``FORMAL_JOBS``). The two blocks' lists are interleaved, each longest first, and each
lookup task runs under a time limit (``ACL_FORMAL_TIMEOUT``, 3600 s). ``ACL_FORMAL_TASKS``
selects tasks, and the default list is the one CI runs. Only a PASS in a task's status file counts. A task that
is stopped or crashes is UNDECIDED, TIMEOUT or ERROR and fails the run. The summary gives
each task's result, engine, mode, depth or k (with the first checked step where the task
skips earlier ones), wall seconds and CPU seconds (user and system of sby, yosys and the
solvers), and the total CPU of the tasks that ran.

A ``bmc`` task is bounded: it shows that no trace of the given number of cycles from reset
breaks an assertion, and nothing about longer traces. A ``prove`` task is k-induction with
base case and induction step at depth k, and it holds in every reachable cycle. A ``cover``
task must reach every cover statement within its depth.

The lookup tasks check ``cza_formal_harness`` around ``cza_acl_top`` at the proof build with
the update engine's outputs cut to free values, so they hold for any command sequence.

.. list-table::
   :header-rows: 1
   :widths: 24 40 20 16

   * - task (summary title)
     - property
     - engine
     - kind
   * - ``latency`` (``latency_bound_64``)
     - every key in flight is at most 64 cycles old, with the output ready, a key offered
       every cycle and every tuple positive
     - smtbmc bitwuzla
     - bounded, depth 75, checked from step 64
   * - ``bloom`` (``bloom_no_false_negative``)
     - the watched Bloom bit is set while a slot of a needed generation names it, update
       engine included (next section)
     - smtbmc yices
     - bounded, depth 15
   * - ``generation`` (``probe_generation``)
     - each probe of the watched key carries the generation the key was accepted in
     - smtbmc bitwuzla
     - bounded, depth 24
   * - ``order`` (``one_result_in_order``)
     - every emitted result is for the oldest accepted key not yet emitted, and no more than
       80 keys are in flight
     - smtbmc bitwuzla
     - bounded, depth 30
   * - ``bloom_datapath_shipped``
     - Bloom counters and filter against the live-entry contract, shipped build
     - smtbmc yices, RAMs as arrays
     - k-induction, k=3
   * - ``bloom_datapath`` (``bloom_datapath_no_negative``)
     - the same at the proof build
     - smtbmc yices, RAMs as arrays
     - k-induction, k=3
   * - ``bloom_datapath_cover`` (``bloom_datapath_reached``)
     - the datapath harness reaches its checks
     - smtbmc yices
     - cover, depth 16

The times below are those of the formal stage of the CI run given under Sign-off, two tasks
at a time on two cores, beside the flow table's tasks. The CPU seconds of one task move from
run to run by about a tenth.

.. list-table::
   :header-rows: 1
   :widths: 40 26 17 17

   * - task
     - result
     - wall (s)
     - CPU (s)
   * - ``bloom`` (depth 15)
     - PASS (bounded, not decided)
     - 754
     - 730
   * - ``generation``
     - PASS (bounded)
     - 156
     - 156
   * - ``latency``
     - PASS (bounded)
     - 114
     - 114
   * - ``order``
     - PASS (bounded)
     - 43
     - 43
   * - ``bloom_datapath_shipped``
     - PASS
     - 4
     - 4
   * - ``bloom_datapath_cover``
     - PASS
     - 4
     - 4
   * - ``bloom_datapath``
     - PASS
     - 3
     - 3
   * - total
     -
     -
     - 1,054

The latency task follows one key instead of the oldest one. A free input picks any key at
its acceptance, so every key is covered. The harness counts the keys in flight ahead of it
and its age, and the key leaves the check when it is emitted after them. Like the earlier
form, this takes results to leave in acceptance order, which the order task checks. The
earlier form kept the acceptance cycle of every reorder entry and read the entry of the
oldest key, which the solver had to tie to the accepted and emitted counts in every step.
The age counts from zero at reset and is at most s - 1 in step s, so it cannot pass 64
before step 66. The task therefore leaves steps 0 to 63 unchecked (``skip 64``), while their
states are still part of the trace. In trial runs the watched key alone took 241 CPU
seconds at depth 75, and 163 with the skip. The skip alone, on the earlier form at depth 40
with steps 0 to 29 unchecked, saved nothing (78 against 76 CPU seconds).

The latency depth stays at 75. A key can reach an age of 65 within the trace only if it is
accepted in about the first ten cycles after reset, so only those keys are checked against
the bound. With the bound lowered to 20 the task fails at step 25, so the check does see
the keys' ages. With the bound lowered to 40 it had found no failure up to step 50 when it
was stopped: the keys checked stay well below the 47 cycles of the ``worst_latency`` test.
Later keys need a deeper run, and the steps past 75 are much dearer. At depth 85, step 76
alone took more than a minute and the run was stopped there.

The datapath proofs (``bloom_datapath``, ``bloom_datapath_shipped``) do not bit-blast the
RAMs with ``memory_map``, and smtbmc hands each RAM to the solver as an array. The
shipped-build proof spent most of its 234 CPU seconds in yosys building the mapped model of
32 counter arrays of 128 words of 256 bits, and it took 14 this way when the change was
made. A copy of the counters that clears the bit on a decrement from 2 instead of 1 still
fails its induction step in this form, on the invariant of the computed mask. The datapath
cover task keeps ``memory_map``, which was the faster of the two for it (12 against 17 CPU
seconds).

Each engine or setting below was compared with the one kept over the same steps of the same
task and was slower, so every task keeps its engine:

* ``latency``: to depth 48, bitwuzla took 136 CPU seconds. Yices (142 CPU seconds by step
  36), boolector (63 by step 30), ``btor btormc`` and ``abc bmc3`` fell behind and were
  stopped. RAMs as arrays, ``--stbv`` and extra ``opt -full`` and ``opt_dff -sat`` passes
  were slower as well. ``abc pdr`` found no proof and was stopped in frame 57 after 210 CPU
  seconds.
* ``generation``: to depth 18, bitwuzla took 18 CPU seconds, boolector 21 and bitwuzla with
  RAMs as arrays 60. Earlier runs found yices and ``abc bmc3`` slower as well.
* ``order``: yices, boolector and ``abc bmc3`` were slower than bitwuzla over the same
  steps, and ``abc pdr`` gave no result within 600 seconds.
* ``bloom``: to depth 6, yices took 156 CPU seconds. Bitwuzla and boolector were still in
  steps 1 and 2 after 86 and 123 CPU seconds, and yices with RAMs as arrays was in step 3
  after 180.

Turning off smtbmc's check in every step that the assumptions can still be met
(``--nopresat``) saved nothing in earlier runs: ``order`` took the same, ``generation`` 542
CPU seconds instead of 447, and ``latency`` in its earlier form had used more than its whole
default run when it was stopped in its last step.

Bloom prefilter proof
=====================

The no-negative property of the prefilter is split at the counter operation interface of
``cza_bloom_counters``. The counters and the Bloom filter are proved together, unbounded,
against a contract on the operations they receive. That the update engine meets the
contract is checked at protocol level by the message model and, on the RTL, only by the
bounded ``bloom_no_false_negative`` task, which is not decided: it holds for the first 12
cycles from any start that meets the invariant, and nothing is proved beyond them (see
*Update engine side* below).

The contract counts, for every Bloom bit, the live entries that name it. An entry is live
from the cycle after its increment is done (``op_done_o``) until the cycle in which its
decrement is taken. A decrement is taken only while each bit it names has a live entry. The update engine is expected to keep a slot that keys of a needed generation can
reach inside this window, with the index of the stored key.

``cza_bloom_datapath_harness`` connects both units as the update engine does and drives
their operation and lookup inputs freely.

=======================  ================================================================
item                     harness setting
=======================  ================================================================
build                    proof build (4 tuples, 8 Bloom words) and shipped build (32
                         tuples, 128 Bloom words), 64 bits per word, 4-bit counters
                         saturating at 15, the write request registered in the filter
operations               any tuple, word and three distinct bit positions, increment or
                         decrement, at any cycle the counters accept one
lookups                  any hash in every tuple, at any cycle
watched index            bits 0, 1 and 2 of word 0 of tuple 0 (hash A of zero)
start                    pipelines after reset, any array contents in which each watched
                         counter is saturated or at least its live count and each watched
                         bit is set where its counter is not zero
left out                 the initialisation walk (counter clears and all-tuple writes)
=======================  ================================================================

The checked property is that a lookup of the watched index started while all three of its
bits are live is reported positive two cycles later. Both units treat every tuple, word and
bit position alike, and the operations range over all of them, so the watched index stands
for every index. The live count sticks at 16 and the harness then expects the counter to be
saturated, which keeps the state finite without bounding the number of entries.

The proof is by k-induction at depth 3 with smtbmc and yices, at the proof build
(``bloom_datapath_no_negative``) and at the shipped build (``bloom_datapath_shipped``).
The induction closes with these invariants, each asserted in every cycle for every watched
bit:

* After the operation under way, the counter is saturated or at least the live count.
* A non-zero counter leaves the bit set once the Bloom writes already issued have landed.
* A live bit is set once the request registered in the filter has landed.
* The counter word that the operation has read and holds matches the array at the bit.
* The counter and mask computed for the bit follow the saturating rule.
* The held operation names a tuple and word in range and three distinct positions.

The cover task
``bloom_datapath_reached`` (depth 16) reaches a checked lookup with one live entry, a
checked lookup that meets a write, an increment to 15, a decrement of a saturated counter
and a decrement from 1.

Four deliberate faults were tried at the proof build on a copy of the units with the same
harness in bounded runs. Without the forced positive on a collision, or with the collision
compare on the request before its register, the lookup property fails at step 10. A decrement that clears
the bit at 2 instead of 1 fails the lookup property at step 11 with the invariants left
out. A saturated counter that is decremented fails the invariant on the computed counter
at step 6.

Update engine side
------------------

``cza_bloom_harness`` checks the update engine against the end-to-end property, not against
the contract. It joins the update engine, the Bloom filter and the entry-compare banks of
the proof build, cuts the command input, the CAM state, the initialisation walk and the
hash unit to free values, with the hash an arbitrary function that agrees on equal masked
keys, and starts from any table in which the watched Bloom bit is set when a valid slot
names it and its counter is saturated or at least the number of such slots. The assertion
is that the watched bit is set while a slot of row 0 of any bank that is valid in a needed
generation (the active one, or one with keys in flight) names it.

Two attempts to decide it did not succeed, so the task stays bounded:

* k-induction with smtbmc and yices at k=6 fails its induction step within three minutes.
  The counterexample starts from an engine state that the induction leaves free, with the
  cleanup walk and a table update both under way, the watched counter at 0 and the bit
  clear, and a bank update in its last cycles makes a slot that names the watched bit valid
  in a needed generation. Closing the induction needs invariants that tie every slot,
  pending bank update, counter operation, touched-list record and cleanup and relocation
  step to the counters and bits, and they were not written.
* ``abc pdr`` on the same harness: the bit-level model has 44,907 latches and 1.34 million
  AND gates (mostly the slot contents of both banks and their start copy, and the Bloom and
  counter arrays). Building it took 276 CPU seconds and 4.9 GB, and PDR was stopped after
  359 CPU seconds with no result.

The harness as it stands cannot be closed by induction, whatever invariants are added. The
hash of a stored key is tied to the command processor's hash only through the start table
and the last four distinct command keys. In an induction step both are free, so the hash of
a slot whose key is in neither is free in every cycle, and the slot can name the watched bit
in one cycle and not in the next. In a bounded run from the start this cannot happen,
because too few commands complete for a key to leave the history. A proof needs a harness
in which the hash of each slot is fixed (the engine's own H3 unit, or a shadow hash that is
written and moved with the slot), together with the invariants named above, or a harness
that checks the engine against the live-entry contract one operation at a time from any
state that meets them. Neither was written, and no further attempt was made.

The ``bloom`` task therefore runs as a bounded check at depth 15. A pass means no failure in
the first 15 cycles from any start that meets the invariant, and it is not a proof. It takes
730 CPU seconds in CI, about a ninth of the run's CPU time, and it is the longest task, so
it sets the formal stage's wall time on two cores. One cycle more costs far more: with two
runs side by side, step 16 alone took more than five minutes, and a depth-18 run had not
finished after 19 minutes. The cover task ``bloom_check_reached`` (depth 45)
stays out of the default list and of CI, and it was not rerun.

Sign-off
========

The lookup engine is signed off by the checks of CI and, outside CI, by ``make model``,
``make synth``, ``make pnr`` and ``make gates``. This chapter gives how each is run and its
current figures.

Checks in CI
------------

``bash .ci/run`` runs ``make lint`` with ``make elab`` beside it, then ``make formal``,
``make test``, ``make coverage`` and ``make mutants`` one after another. Each stage prints
its wall time and the CPU seconds of all its processes on a ``ci:`` line, and a failure in
any of them fails CI. Every stage covers both blocks. Apart from elab, which is
single-threaded, every stage has the machine to itself, because two jobs that share a core
each take more CPU time than either alone. CI runs every formal task of the lookup engine
except the engine-level Bloom cover task, with the ``bloom`` task bounded at depth 15, and
the flow table's default proof list, all in one pool with the longest tasks first.

``make test`` runs ``dv/run_tests.sh acl`` and then ``dv/run_tests.sh ct``, and each prints a
line ``N passed, N failed``. The runner builds each testbench configuration of the block
once, with line and branch coverage and the cover points, and runs every line of its list
(``dv/tests/tests.txt``, ``dv/ct/tests/tests.txt``) with assertions on and random initial
state. It also runs the block's unit benches: the lookup engine's two, and the flow table's
bank bench (``dv/ct/unit/bank/tests.txt``), which builds without coverage. Builds, compiles
and tests share one job pool (``JOBS``, by default the number of cores), and the longest
jobs start first. A build compiles its simulation code at ``-O1`` only where the simulation
time saved repays the longer compile, by the CPU seconds of builds and tests kept in
``dv/tests/test_times.txt``, and its start-up code at ``-O0``. ``OPT`` sets one level for
every build. The testbench configuration ``dv/tb/cza_tb.vlt`` keeps the entry compare's
inputs as variables and the FIFO as a module of its own, so that Verilator emits one copy of
the entry-compare code for all 16 banks.

CI must use at most 10,000 CPU seconds and 100 minutes on two cores, and the two blocks aim
at 7,500 CPU seconds and 75 minutes. The figures below are the ``ci:`` lines of one run of
``env -i PATH="$PATH" HOME=<empty folder> taskset -c 0,1 bash .ci/run`` on a clean clone,
while layouts and syntheses ran on the other six cores, which share the memory and the
last-level cache. It passed in 3,744 s, and its stages used 7,325 CPU seconds.

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 58

   * - stage
     - wall (s)
     - CPU (s)
     - notes
   * - ``make lint``
     - 75
     - 69
     - both blocks, shipped builds and ranges
   * - ``make elab``
     - 83
     - 88
     - beside lint
   * - ``make formal``
     - 940
     - 1,872
     - every task passed; lookup 1,267 CPU s, flow table 604
   * - ``make test``
     - 1,590
     - 3,151
     - lookup 86 passed and 1 known failure (``worst_latency`` at 8/4/16), flow table 76
       passed (58 top-level lines and 18 bank unit-bench lines); builds 898 and 933 CPU s,
       simulation 540 and 754
   * - ``make coverage``
     - 4
     - 4
     - both blocks passed
   * - ``make mutants``
     - 1,127
     - 2,140
     - lookup 28 killed and 2 waived, flow table 26 killed and 4 proved

Coverage
--------

``make coverage`` merges the data of the last run of each block and checks it against the
targets, with the exclusions and their reasons in ``dv/coverage/exclusions.txt`` and
``dv/ct/coverage/exclusions.txt``. It runs a block's suite first when its data is missing or
older than its sources. Over all tests the lookup engine reaches 99.9 % of its RTL lines
(1,543 of 1,544, every file at least 99.3 %) and 98.9 % of its branches (627 of 634, every
file at least 93.3 %), against 90 %, and hits 38 of the 38 cover points above.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, drawn once by
``dv/mutants/draw.py``. ``make mutants`` applies each row to a copy of the tree and runs it
against the test that the table names, and a mutant run stops at the test's first error.
Every unit is enabled. 28 rows are killed. M13 and M26 are waived as equivalent, with their
reasons in ``dv/mutants/waived.txt``: M13 moves the tuple constant of the H3 tree from one
group to the other, which leaves every hash unchanged, and M26 writes an index outside its
array, which neither simulation nor synthesis stores.

Proofs
------

The tasks, their depths and their status are given under *Formal proofs* and *Bloom
prefilter proof*. The ``generation``, ``order`` and ``latency`` tasks are bounded, at depths
24, 30 and 75. The Bloom counters and filter are proved by k-induction (k=3) against the
live-entry contract, at the proof and shipped builds. The update engine's side of the Bloom no-negative property is not decided
and runs bounded at depth 15. Its protocol side is checked by the Murphi message model, and
the property is asserted in every simulation run. ``make model`` ends with no error in the
update protocol's models, at 3.1 million and 71,000 states, and it was not rerun.

Synthesis
---------

``make synth`` runs the Yosys step of the OpenROAD flow from ``syn/config.mk`` and times the
netlist at the slow corner before placement. It keeps every module and maps each with ABC on
its own, because a flat run spent more than an hour in ABC on about a million gates. The
slang front end gives every instance its own module, so the 16 banks and 32 H3 units are
still mapped one by one. ``make synth DESIGN_NAME=<module>`` synthesizes another top the same
way, for example the flow table's ``cza_ct_top`` or ``cza_ct_bank``, whose names select
``rtl/ct/cza_ct.f``, and ``SYNTH_HOME`` and ``NUM_CORES`` set its folder and core count.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - figure
     - full shipped build, ASAP7, 575 MHz, slow corner
   * - worst slack
     - +60.1 ps, total negative slack 0
   * - worst path
     - from the Bloom counters' index register to the address pins of the counter RAMs
   * - cells
     - 1,409,057
   * - macros
     - 196 (162 fakeram7_256x256, 34 fakeregfile_128x64)
   * - area
     - 655,502.7 um2

The largest units are the bank dispatcher, whose 128 queue entries each carry the 310-bit
key, the overflow CAM with 64 entries in flops (213,030 cells), and each of the 16
entry-compare banks (23,766 cells in ``make synth``).

Unit layouts
------------

``make pnr DESIGN_NAME=<unit>`` places and routes one unit with the stock flow at both
corners (``CORNERS = WC BC``), from ``syn/config.mk`` and ``syn/constraints.sdc``, and
``syn/report.py`` reads the flow's reports. A unit that is too large for one run is built
smaller through ``syn/config.mk``. The port delays are measured from the clock at one of the
unit's own flip-flops, so after clock tree synthesis they carry the real insertion delay at
each corner, as the registers that drive and capture the ports do in the full design. The
macros and the flip-flops share one clock tree.

The minimum port delays are one hold budget that every unit shares, so that they compose
where one unit drives another. Each output is checked to hold for 20 ps after the clock at
its unit's reference flip-flop, and each input may change 10 ps after it, which is the same
20 ps less 10 ps of clock skew between the reference flip-flops of two units. The hold times
of the capturing flip-flops are checked in the capturing unit's own run. A unit without
flip-flops (``cza_cmd_decode``) takes the driving unit's clock, so its inputs get the whole
20 ps and the skew is charged once. The touched list, Bloom filter, default table and entry
compare are repaired to 25 ps hold before routing instead of 10, because at 10 ps the
touched list ended at -3.4 ps hold at BC on paths to its macros' write data. The repair is
repeated when the resizer reaches its cap of one buffer per instance, because a single pass
stopped the default table in clock tree synthesis at -62.1 ps hold. ``make pnr`` fails when a
run misses any of its criteria, and ``make synth`` fails on negative slack.

The hold budget composes only if the joined design's clock tree keeps the skew between the
reference flip-flops of two connected units within 10 ps, and no layout of a joined design
checks this. The units' own trees spread the clock arrival at their flip-flops by up to
20 ps at BC, and by 57 ps in the Bloom counters (``make pnr DESIGN_NAME=<unit>``). The
release of ``rst_ni`` is not timed, because the constraints treat it as the block's
asynchronous reset. In the joined design it comes from the reset synchroniser's flip-flop,
so recovery and removal at the units' reset pins are checked by no run.

The dispatcher (52,507 cells even at 2 tuples and 2 banks), the command processor (35,165
cells and 2 macros at 4/2/4, with about 4,000 port bits) and the update engine (64,167 cells
at 4/2/4) are laid out in pieces at shipped parameters. Each bank channel of the dispatcher
is one module, ``cza_dispatch_channel``, so one channel stands for all 16. The table update
(70,087 cells) is laid out through its relocation and one bank channel. The command front
end and the Bloom counters of the update engine have rows of their own. The logic that joins
the pieces (the dispatcher's input buffer and probe-count trees, about 29,000 cells by
subtraction, and the glue of the command processor, the table update and the update engine)
has no layout of its own.

Every row below was laid out with the current constraints and met timing.

.. list-table::
   :header-rows: 1
   :widths: 17 19 12 20 19 13

   * - unit
     - build
     - cells
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - result
   * - ``cza_default_table``
     - shipped
     - 1,413 and 2 macros
     - +830.5 / +1,005.4
     - +55.2 / +21.6
     - met
   * - ``cza_mask_hash``
     - 2 tuples
     - 11,970
     - +999.9 / +1,204.4
     - +8.2 / +8.5
     - met
   * - ``cza_bloom_filter``
     - 4 tuples
     - 5,712 and 4 macros
     - +938.8 / +1,177.6
     - +29.1 / +16.1
     - met
   * - ``cza_overflow_cam``
     - 4 entries
     - 14,749
     - +314.2 / +651.6
     - +30.0 / +17.4
     - met
   * - ``cza_reorder_resolve``
     - 32 tuples, 4 banks
     - 20,980
     - +555.6 / +901.8
     - +22.3 / +11.9
     - met
   * - ``cza_entry_compare``
     - 256 rows, 4 slot macros
     - 19,591 and 4 macros
     - +427.4 / +915.3
     - +55.0 / +23.3
     - met
   * - ``cza_cmd_frontend``
     - shipped
     - 22,369
     - +286.8 / +1,016.1
     - +43.7 / +23.5
     - met
   * - ``cza_bloom_counters``
     - 4 tuples, clock tree clusters of at most 20 um
     - 7,382 and 4 macros
     - +486.1 / +985.5
     - +27.4 / +2.4
     - met
   * - ``cza_dispatch_channel``
     - one bank channel of the dispatcher, shipped
     - 22,779
     - +273.5 / +690.6
     - +31.7 / +14.1
     - met
   * - ``cza_cmd_decode``
     - piece of the command processor, shipped, no flip-flops
     - 901
     - +583.4 / +834.4
     - +19.1 / +9.9
     - met
   * - ``cza_relocation``
     - piece of the table update, shipped
     - 5,512
     - +584.4 / +1,028.1
     - +43.7 / +23.5
     - met
   * - ``cza_bank_channel``
     - piece of the table update, shipped, 4 percent core on a 198 um die
     - 21,863
     - +263.3 / +927.3
     - +51.5 / +22.3
     - met
   * - ``cza_generation``
     - piece of the command processor, shipped
     - 513
     - +593.3 / +832.4
     - +45.2 / +24.1
     - met
   * - ``cza_touched_list``
     - piece of the command processor, shipped
     - 919 and 2 macros
     - +922.2 / +1,096.7
     - +47.8 / +8.2
     - met
   * - ``cza_cleanup``
     - piece of the command processor, shipped
     - 9,470
     - +551.8 / +818.2
     - +26.0 / +16.0
     - met
   * - ``cza_cam_lookup``
     - piece of the command processor, shipped
     - 6,916
     - +777.6 / +1,113.8
     - +5.2 / +8.6
     - met
   * - ``cza_init_walk``
     - piece of the update engine, shipped
     - 359
     - +1,149.8 / +1,283.8
     - +118.7 / +48.5
     - met

Every met run ended with every net routed and no router DRC violation.

The entry compare is laid out at 256 rows, with four slot macros, on a 217 um die. At the
shipped 512 rows (23,788 cells and 8 macros on a 298 um die in ``make pnr
DESIGN_NAME=cza_entry_compare``) detailed routing ran out of
memory, at 24.4 GB with the machine to itself, after global routing had reached +229.9 ps
setup slack at WC with no hold violation. At 256 rows detailed routing peaks at about 9 GB
with four threads.

The Bloom counters are laid out at 4 tuples, with four counter macros, and their clock tree
clusters sinks within 20 um instead of 50. At 8 tuples (9,695 cells and 8 macros) three
runs did not finish. The best of them ended after clock tree synthesis with +2.0 ps setup
slack at WC, and on that tree the macros' clock pins were 520 to 725 ps late at WC against
306 to 668 ps for the flip-flops, because each macro's clock pin hung on a long leaf wire.

The table update's bank channel (14,711 cells after synthesis, 7,590 port bits) is laid out
with a core of 4 percent on a 198 um die. Its layout took 34 minutes with ``NUM_CORES=8``, and
its detailed routing peaked at 22.2 GB, close to the machine's memory, so it needs the machine
to itself.

Netlist checks
--------------

``make gates`` synthesizes a 4/2/4 build (231,610 cells) that keeps the shipped rows, Bloom
words and default sets, so every RAM is a macro, and flattens it through the Liberty cell
functions. ``make gate-sim`` runs ``line_rate`` with ``+RULES=64`` on the netlist and passes
at 1.000 keys per clock with a worst latency of 17 cycles. ``make gate-reset`` starts the
netlist from X, and every control output is known in all 1,000 cycles after reset. At
8/4/16 (379,382 cells) Verilator did not finish building the cell-level netlist within an
hour, so the netlist checks run at 4/2/4 only.
