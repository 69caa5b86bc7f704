=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. Each
finding below was worked through as a concrete case, and the architecture carries its fix.
A second reading of the plan added the cases C1 to C3. The last column names the test or
run that covers each row, in the form ``make <target>: <test>``, or says that it is not yet
written.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A same-transaction add and delete leave a stale add record. After a relocation into
       the freed slot and a delete of the relocated entry, cleanup decrements the wrong
       rule's counters and clears a Bloom bit that a live rule still uses.
     - high
     - Every delete appends its own record with tuple and hash A. Cleanup decrements once per
       delete record, by record kind, and never before cleanup.
     - ``make test``: ``hitless_r1`` and ``hitless_model_1``; ``make model``
   * - R2
     - A head key whose CAM result is early completes before the dispatcher has written its
       bank mask, and its bank results later block the bank FIFOs.
     - high
     - Each reorder entry has a dispatched flag, set with the mask, required for completion.
     - ``make test``: ``idle_key`` at CAM depth 16 and at the proof size, and ``unit_reorder``
   * - R3
     - Software writes more commands than the response FIFO holds. A held bus write blocks
       the read that would drain the responses, and the host deadlocks.
     - high
     - The bus is never held. A write to a full command FIFO answers SLVERR and sets a
       sticky bit, and ``CMD_FREE`` shows the space.
     - ``make test``: ``fifo_overflow``
   * - R4
     - After a reset in mid-command, the rest of the payload is parsed as a header and a
       command nobody sent is executed.
     - high
     - Headers have their own address and a mark in the FIFO. Orphan payload is discarded
       with a sticky framing bit, and an early header aborts the open command.
     - ``make test``: ``framing`` and ``reset_traffic``
   * - R5
     - Cleanup needs the default table's read port, which acceptance uses every cycle.
     - high
     - The default record holds the staged action, so cleanup only writes.
     - ``make test``: ``hitless_r5``; ``make model``
   * - R6
     - A same-transaction delete decremented counters before the old generation drained.
     - medium
     - As R1. All decrements happen in cleanup.
     - ``make test``: ``hitless_readd`` and ``hitless_model_4``; ``make model``
   * - R7
     - Two-choice buckets of two slots cannot fill past about 89.7 percent, so the tables
       cannot hold 16,384 rules.
     - high
     - None within the required geometry. The relocation depth is three and the shortfall
       is a known issue.
     - ``make test``: ``capacity`` (14,179 rules at the first FULL, 86.5 percent of 16,384)
   * - R8
     - With extra keys buffered before the dispatcher, a worst-case key stream at the proof
       size passes the 64-cycle bound.
     - medium
     - The pre-dispatch segment holds at most one key per stage, limited by eight credits,
       and the specification gives the latency formula.
     - ``make test``: ``worst_latency`` at the proof size; ``make formal``: ``latency_bound_64``
       (bounded, depth 75)
   * - R9
     - At the planned proof size, initialisation and AXI4-Lite command framing push the
       latency property beyond the reach of a bounded proof.
     - medium
     - The proof build has four default sets and eight Bloom words, and the proof harness
       may drive the command processor's own interface.
     - ``make formal``: three properties pass as bounded proofs at depths 24, 30 and 75. The
       Bloom counters and filter are proved by k-induction against their live-entry contract
       at the proof and shipped builds. The update engine's side of the Bloom property, whose
       harness starts from any table state that meets the Bloom invariant, is not decided
   * - R10
     - Each Bloom positive costs two bucket reads, so a naive count of no-match reads
       exceeds 2 percent once true hits are common.
     - medium
     - A false-positive probe is defined as a read caused by a positive in a tuple with no
       matching entry, and the extra read of a true hit is reported separately.
     - ``make test``: ``prefilter`` (1.57 percent false-positive probes, extra reads reported
       apart)
   * - C1
     - One set's default is staged twice in a transaction (allow, then deny). Cleanup writes
       the first record's action into both fields and briefly allows what both rule sets
       deny.
     - high
     - Cleanup writes a default record's action only into the now inactive generation's
       field.
     - ``make test``: ``hitless_c1`` and ``hitless_model_5``; ``make model``
   * - C2
     - A command's middle words are dropped on a full FIFO, and the next command's payload
       completes it, so a mixed rule is executed and answered as good.
     - high
     - After a dropped write, all command data writes are dropped until a header is
       accepted, and that header aborts the short command.
     - ``make test``: ``framing`` (the dropped-write case)
   * - C3
     - A lookup read and an update write meet on one Bloom or default-table word, and the
       macro's read data is undefined.
     - high
     - A Bloom collision reports the tuple positive. The default table keeps one array per
       generation, and reads and writes of one array never meet while keys of its
       generation are in flight. The RAM wrapper asserts the rule and its model returns
       inverted data on a collision.
     - RAM wrapper assertion and collision model in every ``make test`` run; the hitless
       tests write Bloom words under an unbroken key stream

Connection-tracking flow table
==============================

The architecture of the connection-tracking flow table was reviewed in the same way by a
reviewer who had no part in it, and the architecture carries each fix.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - One TCP flow at line rate in one bank while other entries of that bank age out. An
       expiring scan operation reads and writes its row and commands write too, so counting
       one issue slot per maintenance operation left packets 240 of every 256 cycles
       (0.9375), below 0.95.
     - high
     - While packets wait, maintenance gets one issue slot and two RAM cycles in every 64
       cycles, and operations of a same-key chain read no RAM. The scan's pass bound and the
       minimum tick period follow from that rate.
     - ``make test``: flow-table ``line_rate_aging``; bank unit bench ``throughput``
   * - T2
     - The scan checks an entry in row 200 one tick before it expires, and a creation then
       moves it to row 199, which the scan has just passed, so the entry expires almost two
       passes late. Likewise an entry of a zone being flushed moves to a row that the flush
       has passed and survives it.
     - high
     - A moved entry gets the tests of the running walks. Past its timeout it is expired
       instead of moved, with its event, and during a flush a matching entry is removed
       instead.
     - ``make test``: flow-table ``relocation_aging`` and ``relocation_flush``, bank unit bench ``relocation_aging`` and ``relocation_flush``; ``make model``
   * - T3
     - 12,288 flows last seen in one tick and then no traffic. The idle banks scan a row pair
       every cycle, about 48 expiries per cycle against one event per cycle at the port, so
       most events are dropped with the port ready.
     - medium
     - Outside its guaranteed slot the scan issues a row pair only when its bank's event
       buffer has room for every expiry it can produce, and the guaranteed rate produces at
       most one expiry per cycle over all banks.
     - ``make test``: flow-table ``mass_expiry`` and ``event_drops``
   * - T4
     - A SYN with commit waits in a bank queue under the old matrix while software disables
       the block and loads a new matrix into the empty table. The SYN creates its entry at
       the old rows, the SYN-ACK misses, and a retransmitted SYN creates a second copy.
     - medium
     - The matrix is written only while the block is disabled, the table is empty, no
       request is in flight and no command is outstanding. Otherwise the write answers
       SLVERR and changes nothing, and ``STATE[3]`` shows when a write is allowed.
     - ``make test``: flow-table ``matrix``
   * - T5
     - The one-step relocation fails 35 of the 850 creations between 85% and 90% load, and
       with aging holding the occupancy a churn at 90% fails 6.9% of creations.
     - medium
     - A relocation takes one, two or three steps. Has-room flags per row in flops make the
       first step free of RAM reads. The second step reads the eight alternate rows and
       checks their residents, and when it finds no path the third step reads the alternate
       rows of the 32 second-level entries, one pair per cycle. The target is a steady-state
       figure: fewer than 0.1% of creations fail with the table held at 90%.
     - ``make test``: flow-table ``capacity``. ``make ct-churn`` holds the shipped table at
       90% and counts 0 failed creations of 40,000 on each of seeds 1, 2 and 3.
