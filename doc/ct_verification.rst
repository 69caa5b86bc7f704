=============================================
Connection-tracking flow table verification
=============================================

Testbench
=========

The flow table is verified at the top level (``cza_ct_top``) against a transaction-level
reference model. The testbench drives the request port, takes results and events with
programmable backpressure, and reaches the registers and commands through an AXI4-Lite
master. Every result, event and command response is checked against the model, and the
counters and occupancy are compared with the model once a test has drained.

The testbench is written from the specification and the port list only. It uses the
package ``cza_ct_pkg`` for types and register offsets, and none of its functions: the
canonical key, the hash and its reset matrix, the TCP tables, the timeout classes and the
placement are computed by the model's own code.

============================  ==================================================================
file                          contents
============================  ==================================================================
``dv/ct/model/``              reference model package, model self-test, hash vector generator
``dv/ct/tb/``                 interface, testbench top with drivers, sinks, AXI4-Lite master,
                              scoreboard and interface assertions
``dv/ct/tests/``              test tasks, the test list, known failures and hash vectors
``dv/run_tests.sh``           builds each configuration once and runs the list in a job pool
============================  ==================================================================

Running
-------

``dv/run_tests.sh ct`` reads ``dv/ct/tests/tests.txt``, one test per line with the number
of banks, rows per way, event FIFO entries and requests in flight, and builds one
simulator per configuration with Verilator (``--timing --assert``, random initial state,
fixed seeds). It runs the lines of the bank's unit bench in the same job pool. Builds and
tests share a pool of ``JOBS`` processes (default: the number of cores), and the longest
start first. Each build compiles at ``-O1`` or ``-O0``, whichever costs less CPU time with
its tests, by the measured times in ``dv/tests/test_times.txt``, and ``OPT`` sets one level
for every build. Each test prints ``TEST PASS`` or ``TEST FAIL`` and its measured figures
on ``FIGURE`` lines, and the script prints them in list order and ends with
``N passed, N failed``. A test that crashes, runs past ``TEST_TIMEOUT`` seconds or prints
no verdict fails. A test named in ``dv/ct/tests/known_failures.txt`` is reported as a known
failure and does not fail the run. ``ONLY=name`` runs the lines of one test (``unit_bank``
for the unit bench), ``SKIP_UNITS=1`` leaves the unit bench out, and ``OUT_DIR`` moves the
build folder (default ``build/ct-dv/run``).

Reference model
===============

The model holds the table slot by slot, the hash matrix, the timeouts, the control bits,
the counters and the events it expects. Requests are applied in acceptance order, at the
cycle their result is taken, and commands at the cycle their response is read. The model
is checked by its own self-test (``model_selftest``):

* the reset matrix, the canonical key and the hash of 400 keys against an independent
  Python computation (``dv/ct/model/hash_vectors.py``, vectors in
  ``dv/ct/tests/cases/hash_vectors.txt``),
* the flag classes of all 16 flag combinations and the 108 TCP transitions against a
  second encoding written as transition rules,
* the timeout classes, and placement into an empty bucket, the fuller bucket, one-step
  and two-step relocation and table full on hand-placed rows.

Time and free order
-------------------

The model keeps the tick from the cycles of reset and of every accepted ``TICK_PERIOD``
write, with a margin of eight cycles for the prescaler's start. A last-seen tick is known
as a range (the ticks at acceptance and at result), which is exact except within a few
cycles of a tick boundary.

The interface document leaves the order free in a few places. The scoreboard accepts
exactly the outcomes of the orders allowed and no other:

* A packet and the aging scan. An entry last seen in tick ``t`` with timeout ``T`` may
  already be gone for an operation that issued after the start of tick ``t + T + 1``, and
  must be gone after the scan pass of that tick (``196 x rows + 64`` cycles). In between,
  the model tries the entry present and removed, and a moved entry also expired on the
  move, and keeps the variant that gives the outcome seen.
* A packet and a key command on one key. Results of the key taken after the command's last
  payload word was written are held until its response is read, and the model tries the
  command at every position among them, up to the last packet accepted before the
  ``RSP_LEVEL`` read that first showed the response. A read by handle is tried in the same
  way among the packets of its bank, so it passes only with the slot as it was before,
  between or after the packets of that slot.
* A relocation during a flush. A moved entry that matches the flush is tried removed and
  moved.
* A flush and packets. For an operation that overlaps a running flush, the model tries
  every position of the flush in the bank's rows, which it walks upwards like the scan.
  The flush cannot have reached row ``r`` earlier than ``r`` cycles after its last payload
  word, so before that the entries of the row are present.
* A creation during a flush. An entry created in the flush's zone is kept when the flush
  has certainly passed its row (more than ``96 + 196 x (row + 1)`` cycles after the flush's
  last payload word, from the pass bound of the specification) and left to the flush when
  the flush cannot have reached it. In between, the flush's position is a choice of the
  creating operation like any other, so a creation whose slot depends on the removals in
  its rows is decided by the handle seen. When variants on both sides of the front explain
  the result, the entry is held in doubt. The flush's total then counts it as optional and
  bounds how many of the entries in doubt were removed, and the next operation that finds
  or misses the entry decides it within that bound. A creation that only a kept entry
  explains shows the flush past its row, and every later operation of that bank sees the
  rows below it as passed, because the flush walks a bank's rows upwards.

The scan and the flush are modelled by their position in the bank's rows: within an
entry's due tick, entries in rows below the position are gone, and the others are still
present and expire if a relocation moves them. Where several variants explain a result
and differ only in state that is not seen yet, the scoreboard keeps a copy of the model
from before that packet and the packets and events since. A later contradiction sends it
back to the copy to try the next variant, so a choice is never final while another
explains everything seen.

Events are matched by content. An event the model has not produced yet is held and
matched later, and an expiry event is checked to arrive no earlier than the entry's due
tick. Once a test has drained, the events that were never taken must equal the drop
counters, and no event may remain without a cause.

Once matched, each event is tagged with the operation that raised it: a packet (ordered by
its acceptance cycle), a command (by the cycle of its last payload word) or a scan row pair
(by due tick and row). The events of one bank must follow the order of their operations
within each source, events of one operation may leave in any order, and an issue cycle must
exist inside every operation's window that keeps the cycles in event order. ``COMMANDS``
and ``COMMAND_ERRORS`` are compared with the responses at the end of each test.

Checks
======

Each result is compared with the model field by field (status, direction, handle, state,
established flag, mark), in acceptance order. Each command response is compared word by
word, with the last-seen tick masked while it is ambiguous. At the end of a test the
counters ``PACKETS``, ``HITS``, ``CREATED``, ``TABLE_FULL``, ``INVALID``, ``MISSES``,
``EXPIRED``, ``EVENTS``, ``CREATE_DROPS``, ``EXPIRE_DROPS`` and ``OCCUPANCY`` are read and
compared with the model.

Assertions in the testbench check that a valid result or event holds its data until it is
taken, and a procedural check that every ready and valid output is low in reset. A
watchdog ends a test that runs past its cycle limit.

Reset is asserted from time zero, and the design's own assertions are switched on after
the first reset, because immediate assertions in the design see the random initial state
before the first clock edge.

Tests
=====

=======================  ============================================================================
test                     stimulus and checks
=======================  ============================================================================
``established``          12,288 connections of four protocols created at line rate, then 24,000
                         packets of random connections in both directions with the result port
                         ready: at least 0.95 results per clock, no result later than 64 cycles
                         after acceptance, no failed creation
``line_rate_aging``      one TCP flow at one packet per clock for three ticks at the minimum tick
                         period, while 192 entries of its bank expire and a lookup is written
                         every 256 cycles: at least 0.95 results per clock, every entry expired
``setup``                12,288 TCP connections opened by SYN with commit, SYN-ACK and ACK,
                         interleaved at one request per clock: at least 0.95 results per clock,
                         every connection created and completed, no failed creation
``capacity``             random keys fill 85 % of the table with no failure, then 90 %, then
                         4,000 steps (1,500 below 16,384 entries) of delete and create at 90 %:
                         fewer than 0.1 % of creations fail
``aging``                entries of six timeout classes (timeouts of 1 to 3 ticks) created in three
                         ticks at random phases: each expiry event arrives in tick
                         ``t + timeout + 1`` and the entry lives between ``timeout`` and
                         ``timeout + 2`` tick periods
``both_directions``      back-to-back packets of 16 TCP and 16 UDP connections in both directions,
                         through setup, data and close
``simultaneous_open``    retransmitted SYN and simultaneous opens: one entry per connection
``packet_insert``        an insert and a committing packet on one new key, 40 offsets
``packet_delete``        a delete and packets of its key, 40 offsets
``expiry_edge``          packets a few cycles before and after the start of an entry's expiry
                         tick and during its scan pass
``relocation``           rounds of 44 keys in a region of four row pairs (hash matrix written to
                         place them), each creation followed by packets of earlier keys, until
                         one-step and two-step paths have both occurred; moved entries report
                         their new handles, and every slot of the region is read back
``table_full``           both buckets full with no path: results FULL, insert FULL, region
                         unchanged
``event_drops``          event port held during 400 creations: taken plus dropped equals produced,
                         sticky bit set and cleared; a disabled kind counts no event and no drop
``mass_expiry``          70 % of the table expires in one tick with the event port ready: no
                         expiry event lost
``tick_changes``         ``TICK_PERIOD`` below its minimum refused, period and timeout changed
                         while entries age, at random points of three ticks after their passes
``timeout_changes``      176 entries of eleven classes in every bank, whose timeouts are lowered
                         (to 0 and below the entries' age) and raised (to 65,535 and back) between
                         passes and, for two classes, early in a pass: each expiry event arrives in
                         exactly the tick the values in force allow, entries examined before a
                         write inside a pass may follow either value, and a lookup finds no entry
                         whose expiry event has arrived
``loose_changes``        ``CONTROL[1]`` written twelve times under 2,000 requests at one per clock:
                         every first packet accepted after a write's response and before the next
                         write gets the state of the new setting
``enable_disable``       ``CONTROL[0]`` cleared and set with requests queued and in flight
``invalid_tcp``          random flags on TCP connections with loose pickup off and on
``backpressure``         random request gaps, result and event ports ready 5 % to 60 % of cycles
``full_queues``          one bank at line rate with the result port held
``commands``             every command and status: insert with valid and invalid states, EXISTS,
                         NOT_FOUND, set mark seen by packets, delete, lookup, read of full, empty
                         and out-of-range handles, zone and table flush
``command_errors``       unknown opcodes, wrong lengths, abort by an early header and stray payload
                         (three times each after random pauses), command FIFO overflow with the
                         response FIFO full
``reset_traffic``        reset during traffic, then three times each during a command's payload,
                         during a flush and during creations at 90 % occupancy, at random points;
                         registers, FIFOs and table cleared
``first_cycle``          every port driven in the first cycle after reset: registers answer during
                         the walk, the request waits for its end
``matrix``               matrix writes refused with entries present, with requests in flight and
                         with a command open; three rekeys (disable, drain, flush, write, enable)
                         under traffic
``relocation_aging``     relocations in a region at the end of the scan's row order, from 16
                         cycles after the start of the residents' expiry tick and during its
                         pass: at least one relocation expires an entry instead of moving it
``relocation_flush``     a zone flush while creations relocate entries of its zone, in a region
                         at the last four rows so that the flush reaches it last; at least one
                         moved entry is removed by the flush
``registers``            reset values, read-only, write-only and reserved offsets, matrix and
                         ``TICK_PERIOD`` rules
``event_order``          one bank creates TCP entries in eight bursts from the start of the scan pass
                         that expires its UDP entries, once with the event port always ready and once
                         ready half the time: creation and expiry events must interleave
``read_race``            80 reads by handle spread over every bank, each racing two or three packets
                         that change its slot (TCP setup and close, a UDP creation and its reply, a
                         TCP creation and a reset), spaced 1 to 12 cycles apart, and in every other
                         read one packet of another entry of the bank; results are held until the
                         read's last word is written, so every packet is in the free window: reads
                         must land before all, between two and after all of the slot's packets, and
                         between two in at least two banks
``flush_create``         a zone flush slowed by a flow that keeps its bank's queue busy, eight keys of
                         the zone created just after the flush starts in the bank's last eighth of
                         rows, eight created late in its first eighth, and 24 (12 at 64 rows) created
                         in the rows next to the flush's estimated front, half of them in rows where
                         a marker of the zone makes the new entry's slot show the side of the front:
                         the late keys are kept, the early ones are removed, creations at the front
                         must be decided on both sides of it, and each is looked up after the flush
``second_level_expiry``  a region at the end of the scan's row order is filled until a new key needs a
                         two-step path, the residents are refreshed a tick later and the new key
                         arrives early in the tick in which the second-level entry is past its
                         timeout: the expiry event carries the second-level entry's own handle, the
                         resident takes that slot and the new key the resident's
``worst_latency``        bank 0 alone at line rate, in rows laid out so that its creations relocate
                         in three steps or find no path, first with an insert in every maintenance
                         slot and a zone flush, then in the scan pass that expires the rest of the
                         bank, with the event port ready in 5 % of cycles and held between bursts:
                         every result within the latency bound of the specification for its case (a
                         command outstanding or not), and the largest latency printed with its
                         request
=======================  ============================================================================

The list uses three builds: the shipped configuration, one with 4 banks, 64 rows and an
event FIFO of 16 entries, and one with 16 banks, 512 rows and an event FIFO of 16 entries.
The aging tests run in the 64-row build, where the minimum tick period is 16,384 cycles,
and ``aging`` and ``line_rate_aging`` run again in the shipped build at its minimum of
65,536 cycles. The main tests run again in the two range builds. The suite takes about 11
CPU minutes, builds included. The lines of ``event_order``, ``read_race``, ``flush_create``,
``second_level_expiry``, ``three_step_walks``, ``worst_latency`` and of the aging tests in the
shipped build carry their own cycle watchdog (``+WATCHDOG``) of about three times their length.

``make ct-churn`` runs the list ``dv/ct/tests/churn.txt`` outside CI. It runs ``capacity``
in the shipped build with 40,000 delete and create steps at 90 % occupancy (``+CHURN``) on
each of three seeds (``+STIMULUS_SEED``, because every line already carries ``+SEED=1``),
and each seed must keep the failed creations below 0.1 %.

Cover points
============

With ``COVERAGE=1`` the runner builds every configuration with line, branch and cover point
coverage (``--coverage-line --coverage-user``) and writes one data file per test into
``coverage/`` of its build folder. A run of the whole default list marks the folder
complete. ``python3 dv/coverage/report.py --block ct [RUN_DIR]`` merges the data of the run
(``build/ct-dv/run`` by default) and fails when the run is missing or incomplete, when a
file of the design, the testbench or the runner is newer than the run, when a test left no
data, when a file of ``rtl/ct/`` is below 90 % of its lines or branches, or when a cover
point was never hit. With ``--fresh`` it only checks that the run is complete and newer
than those files. Code left out of the figures is listed with its reason in
``dv/ct/coverage/exclusions.txt``.

The cover points are in ``dv/ct/coverage/cza_ct_cover_points.sv``, bound into the bank,
the top, the command processor and the register block. They sample ports of the units that
the specification describes (the TCP unit, the update stage, the relocation, the issue
stage and the event buffers of each bank), so they do not depend on how the bank's
pipeline is built. Each label ends in ``_c``, and counts are summed over banks and builds.

The relocation points tell the paths apart by the relocation's RAM ports. A path of two steps
reads both ways in 5 cycles and a search for three steps in 20 or more. The near write ends a
relocation whose resident or second-level entry was removed. Every other path ends with a far
write, which covers one way when the third-level entry was removed and both ways when it was
moved.

=====================================  ==========================================================
cover point                            reached when
=====================================  ==========================================================
``tcp_original_<class>``,              a TCP packet hits an entry in a TCP state with flag class
``tcp_reply_<class>``                  ``syn``, ``syn_ack``, ``fin``, ``ack``, ``rst`` or
                                       ``none``, in the original or the reply direction (every
                                       row of both transition tables)
``invalid_<class>_strict``,            a packet of class ``syn``, ``syn_ack``, ``fin``, ``ack``
``invalid_<class>_loose``              or ``none`` gets INVALID, with loose pickup off or on
``miss_<class>_strict``,               a committing TCP packet of each of the six classes
``miss_<class>_loose``                 misses, with loose pickup off or on
``create_packet_free_slot``            a packet creates an entry in a free slot
``create_other_protocol``              a packet of another protocol than TCP creates an entry
``insert_free_slot``                   an insert creates an entry in a free slot
``scan_expiry``                        a scan row pair expires an entry
``expiry_batch_behind_queue``          an expiry batch is loaded behind a creation event in the
                                       bank's event queue
``relocation_one_step``,               a relocation moves a resident to its alternate row, or
``relocation_two_steps``               on a path of two steps a second-level entry and then a
                                       resident
``relocation_three_steps``             a relocation creates the new entry on a three-step path
``relocation_expires_resident``,       a relocation removes the resident instead of moving it,
``relocation_flushes_resident``        because it is past its timeout or matches the flush
``relocation_removes_second``          a relocation removes the second-level entry instead
``relocation_expires_third``,          a three-step relocation removes the third-level entry
``relocation_flushes_third``           instead of moving it, because it is past its timeout or
                                       matches the flush
``relocation_no_path``                 a relocation finds no path (table full)
``forward_from_write_back``            a packet takes its rows from the W register
``forward_from_last_write``            a packet takes its rows from the row pair written last
``replay_after_relocation``            the operation cancelled by a relocation issues again
``scan_slot_with_packets``,            a scan row pair or a command operation takes a
``command_slot_with_packets``          maintenance slot while packets wait
``idle_scan_waits_for_events``         a scan row pair waits with the queue empty because the
                                       event buffer has room for fewer than eight events
``result_<status>``                    a result of each of the five statuses is taken
``bank_queue_full``,                   a bank queue, a result FIFO or the event FIFO is full
``result_fifo_full``,
``event_fifo_full``
``create_event_dropped``,              an event of each kind is dropped
``expire_event_dropped``
``reset_with_requests``,               reset is asserted with requests in flight, with a
``reset_in_command_payload``,          command's payload open, during a flush or during a
``reset_in_flush``,                    relocation
``reset_in_relocation``
``<command>_ok``                       insert, delete, lookup, set mark, a read of a used and of
                                       a free slot (``read_used_slot``, ``read_free_slot``),
                                       and a flush of the table and of a zone (``flush_table``,
                                       ``flush_zone``) answer OK
``insert_exists``,                     insert answers EXISTS or FULL, and delete, lookup and set
``insert_full``,                       mark answer NOT_FOUND
``<command>_not_found``
``status_<error>``                     a response with BAD_OPCODE, BAD_LENGTH, BAD_ARGUMENT and
                                       ABORTED
``matrix_write_refused``,              a matrix write is refused or accepted
``matrix_write_accepted``
``tick_period_change_running``,        ``TICK_PERIOD`` or a timeout is written while enabled
``timeout_change_running``             with entries present
``tick_period_refused``                a ``TICK_PERIOD`` below the minimum is refused
``command_fifo_overflow``              a command word is written into a full command FIFO
``stray_payload``                      a payload word arrives with no command open
``multi_word_response_under_traffic``  a result word of a response with two or more result
                                       words is read while requests are in flight
=====================================  ==========================================================

Two tests were added for points that the others miss. ``scan_creations`` creates flows at
line rate with the event port held while the scan expires older flows of the same banks,
and reaches the expiry batch behind a creation, dropped expiry events and a relocation that
expires its resident. ``relocation_expiry`` aims at the last one by relocating in the rows
that the scan reaches last, while a flow of the same bank keeps the scan to its guaranteed
slots. The order of a packet and a command in the free-order window has no cover
point, and the figures of ``packet_insert`` and ``packet_delete`` show both orders.

Two more tests reach the three-step relocation in the 64-row build. ``three_step_creation``
fills the table three times with random keys (a quarter of them TCP) at random request and
result rates. From 85 % on, each new key is followed by a packet of an earlier one, and the
fill ends when 32 of its creations have failed. The table is flushed after each fill. The
test prints how many creations the model placed on a three-step path and fails without one.

``three_step_walks`` writes a hash matrix that places keys in the last eight row pairs of
bank 0 and fills that region until the model finds a new key whose creation needs three
steps. In three rounds every key of the region has a zone of its own, and the new key is
sent at a random time while a flush of the third-level entry's zone runs. In three more
rounds every region entry but the third-level one is refreshed in the next tick, and the new
key arrives at a random time in the tick after, in which only the third-level entry is past
its timeout. A flow of bank 0 outside the region holds the flush and the scan to their
guaranteed slots, so that both reach the region late. Packets of the new key and of the
path's entries follow it, and their results must show the new key in the resident's slot,
the resident in the second-level entry's slot, the second-level entry in the third-level
entry's slot and the third-level entry gone. In the aging rounds exactly one expiry event of
the third-level entry must carry its own handle. The model explains these outcomes equally
by a two-step path after the flush or the scan had removed the third-level entry, so the
removal on the move itself is shown only by ``relocation_expires_third`` and
``relocation_flushes_third``.

Bank engine unit testbench
==========================

The bank engine (``cza_ct_bank``) is verified alone by a testbench in ``dv/ct/unit/bank/``
that takes the place of the dispatcher, the aging scan, the command processor, the resolve
unit and the event buffers around one bank. The bank is built with 8 banks and
``BANK_INDEX`` 3, once with 64 rows per way and once with 4 rows, where buckets fill after a
few dozen entries and most creations need a relocation. The testbench is written from the
specification, the interface document and the bank's port list.

Every operation is applied to the reference model in the cycle in which the bank issues
it: a packet when the bank pops it from the queue, a scan row pair when ``scan_ready_o``
takes it and a command operation when ``cmd_ready_o`` takes it. The model computes the
result, the command response and the events of the operation from the table as the
operations before it left it, and the testbench compares them with what the bank produces
later. The table model, the canonical key, the hash, the TCP tables, the placement with
relocation and the timeout tests are those of the block model (``cza_ct_model_pkg``). A
thin adapter (``tb_ct_bank_ref_pkg``) adds what the block model does not hold at this
level: scan and flush row pairs, maintenance requests in their bank form, and a time base
that follows the tick driven by the testbench.

Environment
-----------

=====================  ==================================================================
interface              model in the testbench
=====================  ==================================================================
packet queue           a FIFO of 8 entries, filled by at most one packet per cycle at a
                       programmable rate, whose head drives ``packet_valid_i`` and
                       ``packet_i``
maintenance slot       ``maint_allow_i`` is set while the queue is empty or a token is
                       held. The token is earned 64 cycles after the last maintenance
                       issue, at once after reset, and used by an issue with packets
                       waiting
scan rows              a list of row numbers offered on ``scan_valid_i``, held until taken
commands               a list of ``cza_ct_maint_req_t`` offered on ``cmd_valid_i``. Key
                       commands wait for the previous response, as the command processor
                       does, and flush rows are offered back to back
result sink            a FIFO of 4 to 8 entries drained at a random rate, whose free count
                       drives ``result_free_i`` as a register
event sink             a buffer of 8 entries drained at a random rate, whose free count
                       drives ``event_free_i``. An event that finds it full is dropped
tick and settings      ``tick_i``, ``timeouts_i``, ``loose_i`` and ``flush_i`` are changed
                       while the bank is idle, except in the test that moves the tick
                       under traffic
=====================  ==================================================================

The model takes the tick of an operation as any tick between its issue and four cycles
later, which covers the bank's update stage. A tick change under traffic is therefore given
to the model four cycles before it reaches ``tick_i``, because the model applies an
operation at its issue. A last-seen tick that is not known exactly is compared as a range.
Relocation tests choose each new flow by a trial creation on a copy of the model, so that
one-step and two-step moves, expiries on a move and removals for a flush are reached on
purpose. The packets of the keys that a creation moves are queued directly behind it.

Checks
------

* Every result (sequence number and all fields), every command response and every event
  equals the model's. Events of one operation may leave in any order. Events of different
  operations keep their order.
* The bank never pushes a result into a full result FIFO, and an expiry from a scan row
  pair issued with the queue empty never finds the event buffer full.
* ``maint_issue_o`` is asserted exactly in the cycles in which a scan row pair or a command
  operation is taken, only while ``maint_allow_i`` is set, and at least 64 cycles apart
  while packets wait. Scan and command operations that both wait alternate. At most one
  operation issues per cycle.
* No operation issues while ``init_busy_o`` is set. The walk takes between ``rows`` and
  ``rows + 8`` cycles, ``init_row_o`` never decreases and reads ``rows`` at the end.
* When the bank is idle, ``occupancy_o`` equals the model's count of entries, and the
  pulses of ``counts_o`` and ``flush_removed_o`` add up to the model's counters.
* A sweep reads every slot by handle at the end of each test and after each reset. Every
  entry, its alternate row included, must equal the model's, and no key may be read in two
  slots.
* Every valid, ready and pulse output is low in reset and never unknown out of it.

Tests
-----

=======================  =====  ===============================================================
test                     rows   stimulus
=======================  =====  ===============================================================
``directed``             64     last-seen tick after an invalid packet, set mark, an insert
                                of a present key and a valid hit, each in a new tick
``init``                 64, 4  walk over random RAM contents with packets queued, reset in
                                the middle of the walk and over a used table
``packets``              64, 4  random flows, flags and commit bits, loose pickup on and off,
                                random sink depths and drain rates
``commands``             64, 4  packets, key commands, reads and scan rows mixed, tick
                                advanced between rounds with short timeouts
``maint``                64     packets waiting on every cycle while scan rows and commands
                                compete for the slots; a scan pass must end within
                                ``128 x rows + 64`` cycles
``throughput``           64     same-key UDP and TCP chains at one packet per cycle with a
                                scan row, and commands, waiting at every slot; at least 0.95
                                results per cycle
``relocation``           4      new flows one by one, each followed by packets of the keys its
                                creation moves; one-step, two-step and table full must occur
``relocation_aging``     4      the tick is advanced past the UDP timeout without a scan, so
                                relocations expire residents instead of moving them
``relocation_flush``     4      a zone flush with relocations running beside it, then a
                                flush of the whole table
``events``               64     the event sink held full, where scan rows must wait while
                                the queue is empty, then packets waiting so that guaranteed
                                slots go on and their expiries are dropped
``reset``                64, 4  reset in the middle of traffic and one to three cycles after
                                the issue of a creation that relocates
``wrap``                 64     the tick wrapping from 65,535 to 0, then moving under traffic
``hazards``              64, 4  six to eight flows, so that packets, key commands, reads,
                                scan rows and flush rows meet on the same rows, with the
                                queue full or half empty and key commands back to back
=======================  =====  ===============================================================

Running
-------

``dv/run_tests.sh ct`` builds one simulator per row count of the bank's unit bench in
``build/ct-dv/run/`` and runs the lines of ``dv/ct/unit/bank/tests.txt`` (``UNIT_TESTS``
names another list) with random initial state (``+verilator+rand+reset+2``) and a fixed
seed (``SEED``), without coverage. ``+SEED=<hex>`` changes the stimulus of a test and
``+TRACE`` prints every operation as the model applies it. A test that prints no verdict or
runs past ``TEST_TIMEOUT`` seconds fails, and a cycle watchdog ends a test that makes no
progress for 4,000 cycles. ``ONLY=unit_bank`` runs the unit bench alone.

Bank pipeline model
===================

``make model`` checks the Murphi model of the bank's operation pipeline
(``dv/ct/murphi/bank_pipeline.m``) with rumur in seven geometries. What it checks and leaves
out is given in the specification, Bank engine, Model of the pipeline.

Proofs
======

``dv/formal/run.sh ct`` runs the tasks of ``dv/ct/formal/cza_ct_formal.sby`` with
SymbiYosys at ``CT_CFG_PROOF``, at most one per core (``FORMAL_JOBS``) and each under a time
limit (``CT_FORMAL_TIMEOUT``, 1800 s), in ``build/ct-formal``. ``make formal`` runs them in
one pool with the lookup engine's tasks. It prints one line per task
with the result, engine, mode, depth, wall seconds and CPU seconds (user and system of sby,
yosys and the solvers) and the total CPU, and it exits non-zero unless every task passed.
Only a PASS in a task's status file counts. A task that is stopped or crashes is UNDECIDED,
TIMEOUT or ERROR. ``CT_FORMAL_TASKS`` selects tasks, and the default list is the one CI runs.

The latency tasks are proofs by k-induction with ``smtbmc yices`` (mode prove). Each holds
for traces of any length, and each harness asserts the invariants its induction step needs
next to the property. Every other task is a bounded model check from reset, with
``abc bmc3`` (``order``, ``events``, ``occupancy``) or ``smtbmc yices`` (``one_slot``,
``last_write``), whichever is faster for the task. It shows that no trace of the given number of cycles breaks an assertion, and
nothing about longer traces. ``abc pdr`` on the top harness with the ``order`` checks was
stopped after nine minutes without a result, and k-induction was not tried for those tasks,
because their harnesses hold no helper invariants.

Harnesses
---------

``cza_ct_formal_harness`` places ``cza_ct_top`` with free request, result-ready and
event-ready inputs and a free AXI4-Lite master whose address and data are held until taken.
Two groups of internal signals are cut to free values, because the cycles they need are
beyond any depth that fits the budget:

* The parsed command at the command processor's input is free and held until the processor
  takes it, so key commands, reads and flushes reach the banks within a few cycles instead
  of after 13 bus writes.
* The tick is a free value in every cycle, and a tick advance may fall in any cycle in which
  no scan pass runs and that follows a cycle without an advance. The shortest real tick
  period at this size is 1,024 cycles.

The ``order`` task also cuts the outputs of both hashes in the top (``u_hash`` and
``u_cmd_hash``) and of the way RAMs. Its checks hold for any rows and any table contents, so
the RAMs and the hash matrix drop out of the model.

``cza_ct_bank_formal_harness`` places one bank (``BANK_INDEX`` 1) with every input free,
under these rules of its neighbours: every row is below ``rows``, reads and flush row pairs
carry the same row in both fields, the opcode is one of the six maintenance operations, and
``result_free_i`` and ``event_free_i`` do not exceed their FIFO sizes. The rows of every
packet and key command come from an H3 hash of its key with a free matrix that stays
constant, as the real matrix does while the table holds entries. The watched key is a free
constant. A bank only compares, copies and hashes key fields, zones and marks, so the
harness narrows the zone, the addresses, the ports and the mark to 8 bits: a run with fewer
than 32 distinct keys maps one to one onto narrow keys whose address and port bits are
linearly independent, and a free matrix then gives every key the rows it had.

The bank harness keeps, from the write ports of the way RAMs, the valid slots and the slots
that hold the watched key, and the last entry written for the watched key with its way, row
and slot.

``cza_ct_bank_latency_harness`` places one bank with its own maintenance slot, fed by the
emptiness of the bank's queue as in the dispatcher. The queue head stays until the bank pops
it, which ``latency_dispatch`` proves for its sequence number and bank (they share the FIFO
entry with the rest of the packet). No packet is offered during the initialisation walk,
every row is below ``rows`` and the opcode is one of the six maintenance operations. Scan
requests, commands, event room, the flush, the tick and the timeouts are free in every
cycle, which covers every order in which the aging unit and the command processor can offer
them. Keys keep their protocol and two address bits, which still gives equal and different
keys, and the rows of a packet are free.

The way RAM outputs, the rows in U, the forwarded rows, the rows of a relocation, the
expiry batch rows, the has-room flags and the entry of a creation are cut to free values.
The bank's timing depends on table contents only through choices that free values also
make (a hit, room in a row, a relocation path, the expiries of a scan row pair), so free
contents only add traces and a bound on a wait holds for every table content.

A free input marks the cycle from which the queue head is the oldest request in flight. It
can be raised only when no packet is ahead of the head in the bank (in C, U or W, in a
relocation, or among the results of the last two cycles). This holds for the oldest request,
because every packet ahead of it in its bank is older. From that cycle the result room is
the whole result FIFO, because no older result of the bank waits in the resolve. Before it
the result room is a free value up to the FIFO size.

``cza_ct_dispatch_latency_harness`` places the dispatcher with both maintenance slots.
Hashed requests are free, with a bank below ``banks`` and no more in the buffer than the
intake's six credits allow. A bank pops only a valid head, and a maintenance issue comes
only while its slot allows it. Every head is popped within 216 cycles, which only keeps the
counters finite, because the property compares two waits rather than bounding either.

``cza_ct_resolve_latency_harness`` places the resolve with ``result_ready_i`` high. Bank
results are free and are pushed only into room, and the sequence FIFO is pushed only while
fewer than ``inflight`` requests are owed a result.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 22 48 14 16

   * - task (summary title)
     - property
     - harness
     - kind
   * - ``order`` (``one_result_in_order``)
     - a bank result is pushed only for a request in flight and only once per request, the
       result at the port is the one the banks produced for the oldest request in flight,
       and no more than ``inflight`` requests are in flight
     - top
     - bounded, depth 24
   * - ``latency`` (``bank_head_wait``)
     - once the head of a bank queue is the oldest request in flight, it issues within 216
       cycles. While it waits, the issue stage idles at most 31 cycles in a row, and at most
       4 unless a relocation holds it, and a relocation is busy for at most 29 cycles
     - bank latency
     - k-induction, k=14
   * - ``latency_dispatch`` (``dispatcher_head_wait``)
     - the buffer head has waited fewer cycles than the head of its bank queue whenever that
       queue is full, a queue head stays until it is popped, and two maintenance issues that
       find a packet waiting are at least 64 cycles apart
     - dispatcher
     - k-induction, k=3
   * - ``latency_resolve`` (``resolve_drain_when_ready``)
     - with the result port ready, the head of the sequence FIFO is loaded in the cycle in
       which its bank's FIFO holds a result, the output is taken in every cycle in which it is
       valid, and neither the result FIFOs nor the sequence FIFO overflows
     - resolve
     - k-induction, k=2
   * - ``one_slot`` (``key_in_one_slot``)
     - the watched key is in at most one valid slot of the bank in every cycle, relocations
       included
     - bank
     - bounded, depth 12
   * - ``last_write`` (``no_lost_update``)
     - an operation of the watched key sees in U, from the RAM or forwarded, the entry last
       written for it, at its way, row and slot, or sees it absent when it is absent
     - bank
     - bounded, depth 9
   * - ``occupancy`` (``occupancy_and_relocation``)
     - outside a relocation ``occupancy_o`` equals the number of valid slots, and at the end
       of a relocation the watched key has one copy, or none when the relocation removed it
     - bank
     - bounded, depth 12
   * - ``events`` (``no_event_drop_when_ready``)
     - with the event port always ready, ``drop_o``, ``create_drops_o`` and
       ``expire_drops_o`` stay zero (within the depth, see *Reach of the bounds*)
     - top
     - bounded, depth 26
   * - ``bank_cover`` (``bank_paths_reached``)
     - forwarding from one and two ahead for the watched key, one-step and two-step
       relocation, table full, a relocation with the watched key present
     - bank
     - cover, depth 10, not in the default list
   * - ``latency_cover`` (``bank_gap_reached``)
     - the issue stage idles 31 cycles in a row while the oldest request waits at its queue
       head
     - bank latency
     - cover, depth 40, not in the default list
   * - ``top_cover`` (``top_paths_reached``)
     - an accepted request, a result at the port, a bank event and an event at the port
     - top
     - cover, depth 26, not in the default list

The figures below are from the formal stage of the CI run given in the lookup engine's
verification document (Sign-off, Checks in CI), two tasks at a time on two cores.

======================  ======  ============  =======  ===========
task                    result  engine        depth    CPU seconds
======================  ======  ============  =======  ===========
``events``              PASS    abc bmc3      26       157
``order``               PASS    abc bmc3      24       136
``one_slot``            PASS    smtbmc yices  12       108
``occupancy``           PASS    abc bmc3      12       65
``last_write``          PASS    smtbmc yices  9        38
``latency``             PASS    smtbmc yices  k=14     16
``latency_dispatch``    PASS    smtbmc yices  k=3      1
``latency_resolve``     PASS    smtbmc yices  k=2      0
total                                                  521
======================  ======  ============  =======  ===========

``latency_cover`` took 83 CPU seconds and 557 MB in a run of its own. No task of the list
uses more than 3.6 GB. The depths of the bounded tasks are the largest that kept
the list near 800 CPU seconds. One cycle more roughly doubles or triples a task's solver
time, and ``last_write`` at depth 10 ran for more than four minutes in its last cycle alone.
A planted fault on a copy of the bank, in which a packet that forwards from one ahead takes
the rows of two ahead, fails ``last_write`` in cycle 8.

``bank_cover`` fails at depth 10, because its relocation covers cannot be reached there
(next section).

Result latency
--------------

The ``latency`` task counts, from the cycle in which the queue head becomes the oldest
request in flight, the cycles of its wait and the cycles since the bank last issued an
operation (a gap). It also keeps whether a relocation held the issue stage in the current
gap, the relocations started and the maintenance operations issued in the wait, and the
cycles since the last maintenance issue that found a packet waiting. The induction rests on
these invariants:

* The cycle count of a running relocation equals the cycle at which its current step is
  reached on its path (direct, two-step or three-step), so it is busy for at most 29 cycles.
* One, two and three cycles into a gap C, U and W are empty, and a relocation leaves U and W
  empty.
* The event queue holds at most 8 events less two for every operation in flight that may
  create, less what a running relocation has still to push.
* Every relocation in the wait belongs to a different operation, one that was in C or U when
  the wait began or a maintenance operation issued in it.
* A gap that a relocation held costs at most 32 cycles with the issue that ends it, and any
  other gap at most 5.
* Maintenance issues in the wait are at least 64 cycles apart, because the slot returns its
  token 64 cycles after an issue that found a packet waiting.

With ``m`` maintenance operations in the wait, the last three give a wait of at most
``37 m + 68`` cycles and of at least ``64 (m - 1)``. Therefore ``m`` is at most 4 and the
wait at most 216 cycles. The 216 is what the invariants give, and the reachable maximum was
not searched. The cover reaches the longest gap, 31 cycles, in step 37: a command that
issues on the slot's token as the head becomes the oldest and relocates in three steps.
``abc pdr`` on an earlier form of the harness, with a wait bound of 200 and no invariants,
was stopped after 17 minutes without a result.

The proved figures compose into a bound as follows. Results leave in acceptance order, so a
request is taken only after every request accepted before it, and each of those is in turn
the oldest request in flight. A request that becomes the oldest is taken within 287 cycles:

===========================  ======  ========================================================
step                         cycles  source
===========================  ======  ========================================================
front path to the queue      6       four register stages, the buffer and the queue, argued:
head                                 no older request is left in the buffer or the queues
wait at the queue head       216     ``latency``
issue to the bank result     63      argued from the stages and the 29-cycle relocation: a
                                     replay behind a relocation of the operation ahead (31
                                     cycles), then its own three-step relocation (32)
resolve to the port          2       ``latency_resolve``
===========================  ======  ========================================================

A request has at most ``inflight - 1`` requests ahead of it, so it is taken within
``inflight x 287`` cycles, 4,592 at the proof size, with or without commands. This bound
needs only the proved lemmas, the two argued rows of the table and the acceptance order of
the results, which ``order`` checks to depth 24 and the simulation assertions check in every
test. It is looser than the specification's 755 and 2,055 cycles. Those also rest on two
steps of the specification's own argument, that requests of other banks run in parallel and
that a request meets only its own bank's maintenance, and neither is proved here. The
proved lemmas confirm the specification's per-request figure (32 cycles from an issue to the
next behind a three-step relocation) and the 64-cycle spacing of maintenance issues. Within
the wait of the oldest request they charge a maintenance operation 5 cycles, or 37 when it
relocates, which is below the specification's 17 and 45. The specification's bound is
checked by ``latency_bound_a`` in every simulation (see Assertions in simulation).

``worst_latency`` comes closest to that bound. In both of its builds the worst request waits
927 cycles behind 15 requests in flight while an insert relocates in three steps in every
maintenance slot, and 518 cycles in a scan pass with no command, against bounds of 7,229 and
2,846 cycles. The bound charges ``inflight - 1`` (63) requests to the request's own bank,
which the bank's queue and the dispatcher's buffer cannot hold at this size (see the
specification, Latency and throughput, Latency bound).

Two planted faults on copies of the bank, run with the ``latency`` task, show that it can
fail. With the issue stage held one cycle after every relocation, the base case fails in
step 12. With the maintenance slot's token ignored, so that maintenance always goes first,
the base case fails in step 8. With the first of these faults, the 31-cycle gap check alone
fails in step 38 of a bounded run to depth 40.

Reach of the bounds
-------------------

The covers show how far the bounds reach. In the top harness the first request is accepted
in cycle 9, after the reset synchronizer and the initialisation walk. ``top_cover`` was
stopped after eight minutes in cycle 10, before its later covers. In the bank harness the
walk ends in cycle 4, the first operation issues in cycle 5 and writes back in cycle 8. An
operation of the watched key first takes its rows from the operation one ahead in cycle 8
and from the operation two ahead in cycle 9. A relocation needs nine creations in
one bucket pair, and no relocation cover is reached within 10 cycles.

The bounded tasks therefore leave these out, and the assertions in simulation cover them:

* relocations of every kind, for ``one_slot``, ``last_write`` and ``occupancy``,
* forwarding from two ahead, for ``last_write`` (depth 9),
* more than a few results at the port, for ``order``,
* a bank buffer filled by a long run of creations, for ``events``, which the event FIFO at
  this size drains at four events in five cycles.

The property of ``events`` and of ``no_drop_when_ready_a`` is stronger than the
specification. Its *Events* section lets creation events be dropped with the event port
ready when the banks together offer more than one event per cycle, as in a creation flood
during a pass that expires entries. No test and no proof reaches that case, so the
assertion has never fired, and a test that reaches it would stop on it.

Assertions in simulation
------------------------

``dv/ct/formal/cza_ct_properties_bind.sv`` binds the same properties as concurrent
assertions into every simulation of ``dv/ct/tb/cza_ct_tb.f``:

* ``cza_ct_properties_sva`` in ``cza_ct_top`` checks results against the bank results kept
  by sequence number, and drops against a flag that is set when the event port holds a
  valid event not ready and cleared when the event path is empty. It keeps the acceptance
  cycle of every request in flight and checks the age of the oldest against the latency
  bound of the specification for the build's ``inflight`` (``latency_bound_a``). The
  check runs only while ``result_ready_i`` has been high since no request was last in
  flight, and it takes the larger bound when the command processor has been busy since
  then. Every test of the list passes with it. With the bound set to 20 cycles on a copy,
  ``established`` at 4 banks stops at a request 21 cycles old, so the check sees the ages.
* ``cza_ct_bank_properties_sva`` in every bank keeps a copy of the way RAMs from their write
  ports. It checks that every entry written has one copy in its two candidate rows, that
  the key of the operation in U has at most one, that the entry seen in U is the last one
  written, that ``occupancy_o`` equals the valid slots outside a relocation, and that every
  resident of a relocation and the new entry have one copy at its end unless removed.

In simulation they check every key and every relocation that the tests reach, which the
bounded tasks do not.

Mutants
=======

``dv/ct/mutants/mutants.tsv`` holds 30 deliberate test bugs, drawn once over ``rtl/ct`` by
``dv/mutants/draw.py`` with ``BLOCK=ct``, half of them in control logic. ``make mutants``
applies each row of an enabled unit (``dv/ct/mutants/enabled.txt``, which lists every unit
with rows) to a copy of the tree and runs the test that the row names, from
``dv/ct/mutants/tests.txt`` at the 4-bank build, or for the bank's rows the unit testbench
at 4 rows (``dv/ct/mutants/unit_bank.txt``). The run stops at the test's first error, and
each watchdog is about three times the cycles of the test on the unchanged design. A row
whose test still passes fails the run unless ``dv/ct/mutants/waived.txt`` lists it with its
reason. A row whose line cannot be found by its number or its text is reported as GONE and
fails the run.

The copies keep every enabled unit out of line (``no_inline``) and build without the
precompiled header, so that a row recompiles only its own unit and finds the rest in the
compiler cache that the baseline filled. The top-level tests build at ``-O1``, because they
run about ten times as fast as at ``-O0`` and a row recompiles one small file, and the unit
testbench builds at ``-O0``.

A row listed in ``dv/ct/mutants/equivalent.txt`` is proved equivalent to the unchanged
design instead of being run against a test. ``bash dv/ct/mutants/prove.sh ID`` applies the
row to a copy (or takes the runner's copy), builds a wrapper for both designs from the
unit's own port list and its template in ``dv/ct/mutants/proofs/``, and runs the row's
configuration. The wrapper holds both designs in reset in the first cycle. The row counts as
proved only when the proof passes in that run, and a failed or undecided proof fails the run.

M07 and M26 are proved with eqy. M05 and M18 are proved with a SymbiYosys miter of the row's
unit alone, because eqy from reset did not finish within the mutant stage's budget on either
unit. The original unit and the mutated one, with its modules renamed, each sit in a copy of
the wrapper, and both are flattened. Yosys (``equiv_make``) merges every signal that has the
same name on both sides, so the mutated unit's logic reads the original's nets, and an
assertion checks that every value the mutated unit computes for such a signal equals the
original's. The signals listed in the row's ``ID_unmatched.txt`` keep a copy on each side.
Logic that is identical on both sides then folds into one, which also gives each register
without reset a single power-up value, so the proof covers every power-up state that both
designs share. Every port of the wrapper is compared, and k-induction from reset proves the
assertions for every reachable state. The mutated copy may differ from the unchanged tree
only in the unit's modules, because the miter reads the packages of the unchanged tree.

=====  ====================  ==========================  ================================  ===========
row    unit                  own copy on each side       strengthening and premise         engine
=====  ====================  ==========================  ================================  ===========
M05    relocation, with its  the second-level flag, the  the two second-level flags are    bitwuzla,
       pieces                tests and keep bit derived  equal from the path step to the   depth 1
                             from it, and the far rows   far step. The far rows are
                                                         compared only with
                                                         ``far_load_o`` high, the only
                                                         cycle in which the bank's read
                                                         stage loads them
M18    control registers     ``idle_q``, ``state_word``  none, because the idle flag is    yices,
                                                         written at every clock edge out   depth 4
                                                         of reset
=====  ====================  ==========================  ================================  ===========

Both proofs run at the shipped configuration, the relocation unit at bank index 0. The bank
index enters the relocation unit only as a constant field of the handle and the event, equal
on both sides. M05 took 131 CPU seconds and M18 about one. On a copy where the flag is also
changed where it can be seen (M05 with the flag also set in the flags step, M18 with the
idle flag also ignoring the initialisation walk), ``prove.sh`` reports neither row as
proved: M18 gives a counterexample, and M05 fails its induction step.

The slot checker (``dv/ct/tb/cza_ct_slot_checks.sv``) is bound into the issue unit of every
bank of the top-level testbench and checks the rules of the specification (Bank engine,
Maintenance slot use) in every test.

========================  ====================================================================
assertion                 rule
========================  ====================================================================
``slot_open_a``           ``maint_allow_i`` is high exactly when no packet waits or the slot
                          is open, where the slot opens at reset and 64 cycles after the most
                          recent maintenance issue, and closes at an issue with packets
                          waiting
``quiet_after_reset_a``   no packet waits and nothing issues in the first 64 cycles after
                          reset
``idle_scan_room_a``      a scan row pair that issues with no packet waiting has event room
                          for eight events more than those in flight
``idle_scan_issue_a``     a scan row pair with that room issues unless one of the listed
                          rules holds it
``creation_room_a``       an operation that may create issues only when the bank event queue
                          has room for two events for it and for every creating operation in
                          flight
========================  ====================================================================

Every row is killed or proved, and no row is waived.

=====================================  ==========================================================
rows                                   verdict
=====================================  ==========================================================
M01                                    killed by ``relocation``
M02, M06, M20, M22                     killed by ``line_rate_aging`` (M02, M06 by ``slot_open_a``,
                                       M22 by ``idle_scan_issue_a``)
M03                                    killed by ``second_level_expiry``
M04, M14                               killed by ``commands``
M08, M09                               killed by ``registers``
M11, M25, M28, M30                     killed by ``established``
M16, M27                               killed by ``event_drops``
M17, M19, M23                          killed by ``command_errors``
M10, M12, M13, M15, M21, M24, M29      killed by the bank unit testbench
M07                                    proved, with the slot's inputs held quiet for the first
                                       64 cycles after reset as ``quiet_after_reset_a`` checks
M18, M26                               proved
M05                                    proved, with the far rows compared only in the place cycle
=====================================  ==========================================================

Netlist checks
==============

``make ct-gates`` synthesizes a reduced build of the flow table with the Yosys step of the
OpenROAD flow (``NUM_CORES=2``) and runs two checks on its netlist, ``ct-gate-sim`` and
``ct-gate-reset``. Both checks run even when the first one fails, and each can also be run
alone. A check fails when the netlist is missing or older than a file of the design's file
list.

The wrapper ``dv/ct/gate/cza_ct_gate_top.sv`` builds ``cza_ct_top`` with 2 banks of 64 rows,
an event FIFO of 16 entries and 64 requests in flight, with every other field at its
shipped value, and turns every port into a plain vector. A way RAM of 64 rows still maps to
RAM macros, in the low words of one macro row. The proof build's 4 rows and 4 event FIFO
entries are below the simulated range, and the RTL testbench fails on them in the
``established`` test (``quiet_after_reset_a`` at 4 rows, ``no_drop_when_ready_a`` at 4 event
FIFO entries). Two banks are below the range too, but the RTL testbench passes
``established`` at the build above.

Simulation of the netlist
-------------------------

``ct-gate-sim`` reads the function of every cell from the ASAP7 Liberty files and writes
each cell instance of the netlist as its own statements (``dv/ct/gate/inline_cells.py``).
The netlist is not flattened in Yosys, which had used 5 GB without finishing on this build,
and the cells are not given to Verilator as module instances, which it had not finished
building after 19 minutes. The testbench is built with Verilator around the netlist, with a
shim named ``cza_ct_top`` that stops the build when the testbench configuration differs from
the netlist. The bound checkers (slot checks, properties and cover points) are left out,
because the signals they watch do not survive synthesis. The ``established`` test then runs
with the plusargs of the RTL run and is checked against the model in the same way. The build
and the run each stop after one hour (``BUILD_TIMEOUT`` and ``RUN_TIMEOUT``, in seconds).

Reset from an unknown state
---------------------------

``ct-gate-reset`` simulates the netlist in Icarus Verilog with the ASAP7 cell models, so
every flop and RAM word starts unknown. Verilator is not used here because it has no unknown
values. Reset is held for four cycles, the outputs are sampled before every rising edge for
1,000 cycles after the release, and ``STATE`` is read back to back from the release until
bit 0 reads zero. The check fails when:

* a ready or valid is unknown in any sample or high in reset, a bit of ``axil_rsp_o`` is
  unknown after the release, or a bit of ``result_o`` or ``event_o`` is unknown while its
  valid is high,
* ``result_valid_o``, ``event_valid_o`` or ``b_valid`` is ever high, or ``r_valid`` is high
  before the address of a read was taken,
* ``req_ready_o`` was already high when a read was accepted that still shows the walk
  running, or
* ``STATE[0]`` has not cleared or ``req_ready_o`` has not risen by the end.

Results on an earlier netlist
-----------------------------

The figures below were measured with ``make ct-gate-synth``, ``make ct-gate-sim`` and
``make ct-gate-reset`` on a machine shared with other jobs.

==============================  ==============================================================
measurement                     result
==============================  ==============================================================
synthesis                       604,312 cells (85,295 and 85,272 in the banks), 24
                                ``fakeram7_256x256`` macros, 1,007 s
build with cell instances       stopped by the out-of-memory killer after 1,155 s at 6.0 GB
build with expanded cells       1,410 s (208 s of it compiling the C++), 14.0 GB allocated
``established`` on netlist      passed in 100 s with the same figures as the RTL run: 768
                                of 768 flows created at 0.828 results per clock, and 24,000
                                established results at 0.998 per clock with a latency of at
                                most 25 cycles
Icarus build and run            84 s and 229 s for 1,000 cycles
``ar_ready``                    high 3 cycles after the release
``STATE[0]``                    set in 16 reads, clear in the read accepted 67 cycles after
                                the release, with 64 rows walked in bank 0
``req_ready_o``                 high 68 cycles after the release
readies and valids              known in every sample and low in reset, and no valid high
                                other than ``r_valid`` answering the reads
``result_o``, ``event_o``       every bit unknown in every sample after the release
==============================  ==============================================================

On this netlist ``ct-gate-sim`` passed and ``ct-gate-reset`` failed, because the check then
accepted no unknown bit on any output after the release, and the result and event payloads
stay unknown while their valids are low.

Limits of the testbench
=======================

* The flush's front is known only from its timing bounds and from creations whose handle
  shows the side, so a creation at the front in a row with no entry of the flushed zone is
  accepted on both sides of it. The flush's total still bounds how many such entries were
  removed, and a lookup decides each one.
* A read by handle is placed among the packets of its bank up to the ``RSP_LEVEL`` read that
  first showed its response, which is a few cycles after the response entered the response
  FIFO, so a packet accepted in those cycles is tried on both sides of the read.
* Event order is checked against windows of issue cycles. An operation's window is that of
  its packet or command, and a scan row pair's is the whole due tick, so the order of a scan
  expiry against a packet in the same tick is only checked within that tick.
* A three-step relocation that removes its third-level entry gives the same results, events
  and table as a two-step path taken after the scan or the flush had removed that entry, and
  the model takes the two-step explanation. Only the cover points show which one the design
  took.
* The scan's idle-time rule (room for eight expiries) is checked only through its effect:
  no scan expiry is ever dropped with the event port ready.
* The unit testbench compares occupancy, counters and flush removals only as totals while
  the bank is idle.
* Assertions are switched on after the first reset, because the random initial state
  holds values that no reset has cleared. At time zero in Verilator an output can still
  hold its random value before the first clock edge when the synchronised reset starts
  low, because no reset edge is seen.

Sign-off
========

The flow table is signed off by the checks of CI and, outside CI, by ``make model``,
``make ct-churn``, ``make synth``, ``make pnr`` and ``make ct-gates``. The block is not
released yet. The CI stages cover both blocks, and their figures are given in the
verification document of the lookup engine, *Sign-off*.

Coverage and proofs
-------------------

The tests reach 100 % of the 1,577 lines and 627 branches of ``rtl/ct/``, with the
exclusions and their reasons in ``dv/ct/coverage/exclusions.txt``, and hit 93 of the 93
cover points above. Four of them are hit only once or twice, each by a single command or
packet whose outcome does not depend on timing: insert answering FULL, an invalid ACK with
loose pickup off, and delete and set mark answering NOT_FOUND.

Every task of the default proof list passes: five bounded checks at depths 9 to 26 and the
three latency lemmas by k-induction at k=14, 3 and 2. What the bounded tasks leave out is
listed under *Reach of the bounds*. The specification's result latency bound is not proved,
and the bound that the lemmas give is derived under *Result latency*.

Synthesis
---------

The units below are synthesized with ``make synth DESIGN_NAME=<unit>`` and timed at the slow
corner at 575 MHz before placement.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - unit
     - worst slack
     - size
   * - ``cza_ct_bank``
     - +34.4 ps, total 0
     - 220,266 cells, 12 macros (fakeram7_256x256), 58,768.6 um2
   * - ``cza_ct_top``
     - misses 575 MHz by 380.4 ps, total -8,147,090.8 ps
     - 2,156,936 cells, 102 macros (96 fakeram7_256x256, 6 fakeregfile_128x64),
       528,937.0 um2
   * - ``cza_ct_event_fifo``
     - +984.1 ps
     - 5,497 cells, 6 macros (fakeregfile_128x64)
   * - ``cza_ct_packet_queue``
     - +1,056.4 ps
     - 14,519 cells, 2,210.5 um2
   * - ``cza_ct_cmd_fifo``
     - +934.2 ps
     - 11,702 cells, 1,597.7 um2
   * - ``cza_ct_bank_update``
     - misses 575 MHz by 15.7 ps
     - alone, on a port-to-port path (below)

``cza_ct_top`` misses 575 MHz before placement. The five worst paths, the only ones
reported, start at bit 93 of bank 4's copy of the timeout registers. Every bank registers its
own copy, but synthesis flattens the bank into the top and merges the eight identical copies
into one flop, whose inverter (``INVx1``) drives 182 loads in the eight banks with 97.9 fF,
so it takes 640.2 ps and leaves a 1,383 ps slew. The paths end in bank 7's event queue,
through the relocation's expiry test. Keeping the copies apart in synthesis has not been
tried, and the other failing endpoints behind the total were not listed.

The bank's worst path runs from the tick input through the relocation's expiry test into
the event queue. Five paths of the bank are reported by name in
``syn/ct_paths.tcl``, which fails when one of its patterns or paths no longer matches. It
runs on a synthesis folder through the flow's ``run`` target (``make -f
$FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=<SYNTH_HOME>
DESIGN_NAME=cza_ct_bank run RUN_SCRIPT=$PWD/syn/ct_paths.tcl``). Every one has positive
slack in the bank run:

.. list-table::
   :header-rows: 1
   :widths: 76 24

   * - path
     - slack (ps)
   * - relocation start to issue and on to the way RAM enables
     - +612.4
   * - relocation start to issue and on to the queue pop
     - +542.8
   * - issue stage, from its packet input to the RAM enables
     - +510.9
   * - update stage to the write enable
     - +312.3
   * - update stage into the write-back rows
     - +318.6
   * - compare stage
     - +1,035.1
   * - aging, through the expiry test into the write-back rows
     - +431.3
   * - the same expiry test into the event batch, traced on its own
     - +541.6

These slacks rest on a few choices in the bank. The issue stage checks the hazards of each
kind of candidate on its own and chooses last, so the RAM addresses and the has-room flags do
not wait for the choice. Every scan row pair loads the expiry batch, so the expiry test does
not drive its load enables. The update stage selects and writes slots with one-hot selects.
The relocation's outcome selects among occupancy sums formed without it, with no change of
cycle, and the relocation tests every slot it reads before the path picks its entry.

The bank's update unit synthesized alone (``make synth DESIGN_NAME=cza_ct_bank_update``)
misses 575 MHz by 15.7 ps on a path from its rows input through the TCP table to its write
enable. The path runs from port to port, and the unit run charges 350 ps at each port. In
the bank the same path is timed from the registers that drive it.

Unit layouts
------------

The units are laid out with the lookup engine's flow, ``syn/config.mk`` and
``syn/constraints.sdc`` (``make pnr DESIGN_NAME=<unit>``), so they share the limits on clock
skew and on the release of ``rst_ni`` given in *Verification*, *Unit layouts*. The bank
engine (220,266 cells in ``make synth DESIGN_NAME=cza_ct_bank``) is a wrapper of pieces, each a
module that can be laid out alone: the read and compare stage
with the twelve way RAM macros (``cza_ct_bank_read``), the row forwarding of one way
(``cza_ct_bank_forward``, one instance per way), the pipeline registers
(``cza_ct_bank_stages``), the retirement (``cza_ct_bank_retire``), and the issue, has-room,
update, relocation and event units. The relocation is in turn a wrapper of its probe search
(``cza_ct_relocate_search``), step control (``cza_ct_relocate_steps``), resident move
(``cza_ct_relocate_resident``), second and third levels (``cza_ct_relocate_levels``) and the
far rows of one way (``cza_ct_relocate_far``). The registers hold the hash matrix in two
slices of its output bits (``cza_ct_hash_matrix``, 20,872 cells each) beside the control
registers (``cza_ct_control_regs``). The dispatcher's input buffer and every bank queue are
one module (``cza_ct_packet_queue``, 14,519 cells and 768 port bits at the shipped depth of
8), and so is the front end's command FIFO (``cza_ct_cmd_fifo``, 11,702 cells). The
dispatcher and the event path are built with two banks (``cza_ct_cfg`` in
``syn/config.mk``).

All 20 units and pieces below were laid out with the current constraints and met timing at
both corners.

.. list-table::
   :header-rows: 1
   :widths: 19 25 9 19 16 12

   * - unit
     - build
     - cells
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - result
   * - ``cza_ct_aging``
     - shipped
     - 1,066
     - +962.6 / +1,195.4
     - +20.9 / +13.9
     - met
   * - ``cza_ct_cmd_parser``
     - shipped
     - 1,958
     - +816.1 / +953.5
     - +60.4 / +30.9
     - met
   * - ``cza_ct_counters``
     - shipped
     - 3,097
     - +1,097.0 / +1,302.4
     - +20.3 / +13.4
     - met
   * - ``cza_ct_cmd_flush``
     - shipped
     - 2,822
     - +311.3 / +907.1
     - +47.5 / +25.0
     - met
   * - ``cza_ct_bank_stages``
     - piece of the bank, shipped
     - 11,582
     - +463.2 / +700.9
     - +18.8 / +6.6
     - met
   * - ``cza_ct_bank_retire``
     - piece of the bank, shipped
     - 3,979
     - +491.6 / +972.4
     - +19.8 / +12.4
     - met
   * - ``cza_ct_room_flags``
     - piece of the bank, shipped
     - 3,840
     - +939.0 / +1,167.4
     - +81.6 / +34.4
     - met
   * - ``cza_ct_relocate_steps``
     - piece of the relocation, shipped
     - 4,896
     - +334.4 / +690.3
     - +32.3 / +14.4
     - met
   * - ``cza_ct_bank_issue``
     - piece of the bank, shipped
     - 5,594
     - +10.9 / +552.9
     - +58.2 / +24.2
     - met
   * - ``cza_ct_intake``
     - shipped
     - 4,228
     - +750.6 / +912.1
     - +22.8 / +14.9
     - met
   * - ``cza_ct_axil``
     - shipped
     - 565
     - +1,077.4 / +1,244.5
     - +13.1 / +12.0
     - met
   * - ``cza_ct_cmd_decode``
     - piece of the command processor, shipped, no flip-flops
     - 873
     - +556.4 / +807.0
     - +18.5 / +9.6
     - met
   * - ``cza_ct_tcp``
     - TCP table of the update stage, no flip-flops
     - 164
     - +604.8 / +842.8
     - +72.9 / +33.3
     - met
   * - ``cza_ct_maint_slot``
     - one bank's maintenance slot of the dispatcher
     - 50
     - +950.6 / +998.6
     - +53.0 / +23.0
     - met
   * - ``cza_ct_sum_tree``
     - the counters' instance, 8 one-bit values
     - 66
     - +1,230.8 / +1,312.7
     - +37.4 / +21.6
     - met
   * - ``cza_ct_control_regs``
     - control registers, shipped
     - 3,935
     - +532.6 / +813.1
     - +19.2 / +14.8
     - met
   * - ``cza_ct_rsp_fifo``
     - response FIFO, shipped
     - 13,162
     - +445.6 / +924.8
     - +46.7 / +24.4
     - met
   * - ``cza_ct_event_fifo``
     - event FIFO, shipped
     - 8,123 and 6 macros
     - +661.5 / +1,058.2
     - +51.1 / +3.4
     - met
   * - ``cza_ct_relocate_search``
     - piece of the relocation, shipped
     - 10,837
     - +8.2 / +542.4
     - +69.9 / +38.5
     - met
   * - ``cza_ct_relocate_far``
     - piece of the relocation, far rows of one way, shipped
     - 10,942
     - +201.2 / +611.1
     - +79.2 / +40.1
     - met

Every met run ended with every net routed and no router DRC violation.

Most of the units have no layout yet: the bank's read stage with its way RAMs, its row
forwarding, update and event units, the relocation's resident move and levels, the keyed
hash, the in-order resolve, the event path, the command processor, the matrix slice, the
dispatcher's packet queue and the command FIFO. Each is below 40,000 cells at the build that
``syn/config.mk`` gives it. Until they are laid out, the block has no complete layout
sign-off. The keyed hash (7,227 port bits on a 5 percent core) passed 17 GB in detailed
routing with other runs beside it, when the out-of-memory killer stopped it, so it needs the
machine to itself. The dispatcher (43,648 cells with two
banks) and the command front end are wrappers of such pieces, and the logic that joins them
has no layout of its own. The command processor's key hash is placed in the top, which
leaves the processor 7,567 port bits on 15,252 cells (``make synth
DESIGN_NAME=cza_ct_cmd_proc``). Its core is set to 4 percent like the lookup engine's bank
channel (*Verification*, *Unit layouts*).

Netlist checks on the current design
------------------------------------

Neither netlist check has passed on the current design. ``make ct-gate-synth`` gives
624,895 cells, and ``make ct-gate-reset`` has not been run on it. The Verilator build of
``make ct-gate-sim`` was stopped in its front end after 12 minutes at 15.5 GB and rising,
with a layout run beside it. The build needs the machine to itself or a smaller netlist. The
last passing runs were on earlier netlists of the same build. ``make ct-gate-sim`` passed at
0.998 results per clock and at most 25 cycles, and ``make ct-gate-reset`` passed on a
netlist of 640,052 cells. Every control output was known and quiet in all 1,000 cycles, the
payloads were known whenever valid, and the request port was ready 68 cycles after reset.
