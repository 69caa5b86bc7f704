=============================================
Connection-tracking flow table specification
=============================================

Design
======

The connection-tracking flow table (``cza_ct_top``) follows TCP, UDP, ICMP and other
connections through a hash table of 16,384 entries. Each request carries one packet's
addresses, ports and TCP flags. The table finds the connection, updates its protocol state
and last-seen tick, creates it when the request asks for that and the protocol allows it,
and returns one result per request in acceptance order. An aging scan removes idle
connections after a timeout that depends on their state and reports each removal as an
event. Software inserts, deletes, reads and flushes entries through commands on an
AXI4-Lite port.

The block has one clock and one active-low asynchronous reset. It accepts one request per
clock at 575 MHz. It shares the RAM wrappers, the FIFO and the reset synchronizer with the
lookup engine and nothing else.

::

   request (valid/ready)
       |
   key intake (2 stages): canonical order, orientation, sequence number, credits
       |
   keyed hash (2 stages): bank, row in way 0, row in way 1
       |
   dispatcher: bank queues (8 deep), sequence FIFO of bank numbers, maintenance slots
       |
   bank engine x8: two way RAMs of 256 rows x 4 slots, compare, TCP update, create,
       |           relocate, aging scan and commands in order
       +--> per-bank event buffers --> event FIFO --> event (valid/ready)
       |
   in-order resolve: per-bank result FIFOs selected by the sequence FIFO
       |
   result (valid/ready)

   AXI4-Lite --> command FIFO --> parser --> command processor --> bank maintenance ports
                 response FIFO <--            registers, tick, timeouts, hash matrix

Parameters
==========

Every size comes from the configuration struct ``cza_ct_cfg_t`` in ``cza_ct_pkg``. One
build ships (``CT_CFG_SHIPPED``). The tests run the range values, and the proofs use
``CT_CFG_PROOF``.

======================  =======  ==================  =======
field                   shipped  range               proofs
======================  =======  ==================  =======
``banks``               8        4, 8, 16            2
``rows`` (per way)      256      64 to 512, powers   4
                                 of two
``queue_depth``         8        8                   8
``inflight``            64       16 to 64            16
``result_fifo_depth``   8        4 to 8              4
``event_buffer_depth``  8        8                   8
``event_fifo_entries``  64       16 to 64            4
``cmd_fifo_words``      64       16 to 64            16
``rsp_fifo_words``      64       16 to 64            16
======================  =======  ==================  =======

A bank has two ways, a way has ``rows`` rows and a row has four slots, so the shipped table
holds 8 x 2 x 256 x 4 = 16,384 entries. There are 16 timeout classes and the tick and
last-seen fields are 16 bits wide. The maintenance interval is 64 cycles.

Keys
====

A request holds the zone, the address family, the protocol, the source and destination
addresses (IPv4 mapped into IPv6) and ports, the TCP flags SYN, ACK, FIN and RST, a commit
flag and a mark (``cza_ct_req_t``). For ICMP the parser places the identifiers in the port
fields. The block does not interpret the family or the addresses.

Each endpoint is the 144-bit value {address, port}. When the source endpoint is greater
than the destination endpoint, as unsigned numbers, the request is *swapped*. The canonical
key (``cza_ct_key_t``, 313 bits) holds the zone, family and protocol, then the smaller
endpoint's address, the other address, the smaller endpoint's port and the other port.
Both directions of a connection therefore have one key. When the two endpoints are equal
the request is not swapped.

An entry records the swapped flag of the request that created it as its *orientation*. A
request on an existing entry is in the reply direction when its swapped flag differs from
the entry's orientation, and in the original direction otherwise.

Hash
====

An H3 hash over the 313 canonical key bits gives 22 bits: the hash is the XOR of the matrix
words ``M[i]`` for every key bit ``i`` that is one, where bit 0 is the least significant
bit of ``port_hi``. The fields are:

===========  ================================
bits         use
===========  ================================
3:0          bank, masked to ``banks - 1``
12:4         row in way 0, masked to ``rows - 1``
21:13        row in way 1, masked to ``rows - 1``
===========  ================================

The matrix is held in registers. Reset loads word ``i`` (0 to 312) with bits [21:0] of
``splitmix64(0x2545f4914f6cdd1d + 0x9e3779b97f4a7c15 * (i + 1))``, computed modulo 2^64,
where splitmix64 is the usual finaliser::

   z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9
   z = (z ^ (z >> 27)) * 0x94d049bb133111eb
   z = z ^ (z >> 31)

Software can write another matrix only while the block is disabled, the table is empty, no
request is in flight and no command is outstanding (see the interface document, Registers).
Every decision about a key is taken in its one bank, so no two banks ever race on one
connection.

Entries and placement
=====================

An entry (``cza_ct_entry_t``, 377 bits) holds the valid bit, the canonical key, the
orientation, the alternate row (the entry's candidate row in the other way), the protocol
state, the established flag, the last-seen tick and the mark. A removed entry is written as
all zeros, and the initialisation walk writes every slot as all zeros. A row of four slots
(1,508 bits) is always written whole.

A key's two candidate buckets are row ``row0`` of way 0 and row ``row1`` of way 1 of its
bank. A key is in at most one slot of the table.

Creation
--------

A new entry goes into the bucket with more free slots, way 0 when both have the same
number, and into the lowest free slot of that bucket. Its alternate row is the candidate
row of the other way.

When both buckets are full the bank searches for a relocation path. Each bank keeps a
has-room flag per row of each way, set exactly when the row has a free slot. The
*residents* are the eight entries of the two buckets, taken in the order way 0 slots 0 to 3,
then way 1 slots 0 to 3. For a resident in way ``w`` its alternate row is in way ``1 - w``.

1. One step: the first resident whose alternate row has room is moved to the lowest free
   slot of its alternate row, and the new entry takes the slot it left.
2. Two steps, when no resident qualifies: the bank reads the eight alternate rows. For the
   residents in order, and within each alternate row its slots 0 to 3, the first
   second-level entry whose own alternate row has room (in way ``w``) gives the path: that
   entry moves to the lowest free slot of its alternate row, the resident moves into the
   slot that entry left, and the new entry takes the resident's slot.
3. Three steps, when no second-level entry qualifies: the bank reads the alternate rows of
   the 32 second-level entries. A second-level entry whose alternate row is the resident's
   own bucket is skipped, because that row would then be written twice. For the residents
   in order, their second-level entries in slot order, and within each of these alternate
   rows its slots 0 to 3, the first third-level entry whose own alternate row has room (in
   way ``1 - w``) gives the path. That entry moves to the lowest free slot of its
   alternate row, the second-level entry moves into the slot it left, the resident moves
   into the second-level entry's slot, and the new entry takes the resident's slot.
4. With no path the result is table full and nothing changes.

A moved entry keeps every field and gets its new location's other candidate row as its
alternate row, which is the row it came from.

A moved entry gets the tests of the running walks, in path order from the new entry's
bucket outwards. An entry whose age exceeds its timeout (see Aging) is expired instead of
moved, with its expiry event, and an entry that matches a running flush is removed instead,
counted in the flush's total and without an event. When the resident is removed, the new
entry takes its slot and nothing else moves. When the second-level entry is removed, the
resident moves into the slot that it left and the new entry takes the resident's slot.
When the third-level entry is removed, the second-level entry moves into its slot and the
rest of the path moves as above.

Commands create entries by the same rules (insert).

Bank operation
==============

Each bank applies its operations one at a time, in the order in which they reach its issue
stage, and every operation sees every effect of the operations before it in that bank. The
operations are packets, aging-scan row pairs, command operations and flush row pairs. The
effect of a bank's operations is exactly that of applying them one after another in that
order.

Packet
------

A packet compares its key with the eight slots of its two buckets.

On a hit the direction is found from the orientation. For TCP the next state comes from the
TCP table below. A packet that the table marks invalid leaves the entry unchanged and gets
status INVALID with the entry's handle, direction, state, established flag and mark.
Otherwise the entry takes the next state, its established flag is set when the packet is in
the reply direction, its last-seen tick becomes the current tick, and the result is HIT with
the updated fields. For other protocols an UNREPLIED entry becomes REPLIED on a packet in the
reply direction, the established flag and last-seen tick are updated as for TCP, and a
packet is never invalid. The request's mark is ignored on a hit.

On a miss without the commit flag, or when the protocol rules allow no new connection, the
result is MISS. On a miss with the commit flag the entry is created when the rules allow it:

* TCP, class SYN: state SYN_SENT.
* TCP, class ACK, SYN-ACK or FIN, with loose pickup enabled: state ESTABLISHED.
* TCP, any other class: no entry.
* Other protocols: state UNREPLIED.

A new entry has the request's orientation and mark, the established flag clear and the
current tick as last seen. The result is CREATED in the original direction. When no slot and
no relocation path is found the result is FULL.

========  =========================================================================
status    fields
========  =========================================================================
HIT       direction, handle, state and established flag after the packet, mark
CREATED   handle, initial state, established clear, mark, original direction
INVALID   direction, handle, state, established flag and mark, all unchanged
MISS      all other fields zero
FULL      all other fields zero
========  =========================================================================

TCP state
---------

The packet's flags give one class, taken in this order: RST when RST is set, SYN-ACK when
SYN and ACK are set, SYN when SYN is set, FIN when FIN is set, ACK when ACK is set, and NONE
otherwise. The next state of a TCP entry is given by the two tables below, where IV marks
an invalid packet. The state names are SYN_SENT (SS), SYN_SENT2 (S2), SYN_RECV (SR),
ESTABLISHED (ES), FIN_WAIT (FW), CLOSE_WAIT (CW), LAST_ACK (LA), TIME_WAIT (TW) and CLOSE
(CL).

Original direction:

=========  ====  ====  ====  ====  ====  ====  ====  ====  ====
class      SS    S2    SR    ES    FW    CW    LA    TW    CL
=========  ====  ====  ====  ====  ====  ====  ====  ====  ====
SYN        SS    S2    SR    ES    FW    CW    LA    SS    SS
SYN-ACK    IV    SR    SR    IV    IV    IV    IV    IV    IV
FIN        IV    IV    FW    FW    LA    LA    LA    TW    CL
ACK        IV    IV    ES    ES    CW    CW    TW    TW    CL
RST        CL    CL    CL    CL    CL    CL    CL    CL    CL
NONE       IV    IV    IV    IV    IV    IV    IV    IV    IV
=========  ====  ====  ====  ====  ====  ====  ====  ====  ====

Reply direction:

=========  ====  ====  ====  ====  ====  ====  ====  ====  ====
class      SS    S2    SR    ES    FW    CW    LA    TW    CL
=========  ====  ====  ====  ====  ====  ====  ====  ====  ====
SYN        S2    S2    IV    IV    IV    IV    IV    IV    IV
SYN-ACK    SR    SR    SR    ES    FW    CW    LA    TW    CL
FIN        IV    IV    FW    FW    LA    LA    LA    TW    CL
ACK        SS    S2    SR    ES    CW    CW    TW    TW    CL
RST        CL    CL    CL    CL    CL    CL    CL    CL    CL
NONE       IV    IV    IV    IV    IV    IV    IV    IV    IV
=========  ====  ====  ====  ====  ====  ====  ====  ====  ====

A SYN in the original direction that takes a TIME_WAIT or CLOSE entry to SYN_SENT starts a
new connection on the same entry, so it also clears the established flag. Sequence numbers
and windows are not tracked.

Aging
=====

A prescaler counts clock cycles and advances the 16-bit tick when it has counted
``TICK_PERIOD`` cycles. Reset clears the tick and the prescaler, and a write of
``TICK_PERIOD`` restarts the prescaler. The tick wraps from 65,535 to 0.

Each entry's state and protocol select one of 16 timeout classes, each a 16-bit register
in ticks:

=======  ===========================================  ============
class    entries                                      reset value
=======  ===========================================  ============
0        none                                         0
1 to 9   TCP, in the state of the same number:        120, 120, 60,
         SYN_SENT, SYN_SENT2, SYN_RECV, ESTABLISHED,  7200, 120, 60,
         FIN_WAIT, CLOSE_WAIT, LAST_ACK, TIME_WAIT,   30, 120, 10
         CLOSE
10, 11   UDP (17), UNREPLIED and REPLIED              30, 120
12, 13   ICMP (1) and ICMPv6 (58), UNREPLIED and      30, 30
         REPLIED
14, 15   other protocols, UNREPLIED and REPLIED       600, 600
=======  ===========================================  ============

The age of an entry is the current tick minus its last-seen tick, modulo 2^16. An entry
whose age exceeds its class's timeout is *past its timeout*. A timeout of 65,535 therefore
never expires.

Each time the tick advances, the aging scan starts a pass over every row pair (row ``r`` of
both ways) of every bank, from row 0 upwards, and every bank runs its own part of the pass.
Each row pair is one maintenance operation, which clears every entry past its timeout with
an expiry event and writes back the rows that changed. The scan's operations use the
maintenance slots of the bank (see Maintenance slot), so a pass ends within
``196 x rows + 64`` cycles even with packets waiting on every cycle (see Bank engine, Pass
bound). ``TICK_PERIOD`` cannot
be set below ``256 x rows`` cycles (65,536 at 256 rows), so every pass ends before the next
tick and every entry is examined in every tick. A relocation counts as an examination of
the entry it moves.

An idle connection whose last packet arrived in tick ``t`` is expired in tick
``t + timeout + 1``, so it lives at least ``timeout`` tick periods after its last packet and
at most ``timeout + 2``.

Outside its guaranteed maintenance slots a bank issues a scan row pair only when its event
buffer has room for the eight expiries that the row pair can produce. The guaranteed rate of
one row pair per bank in 64 cycles produces at most one expiry per cycle over eight banks,
so scan events are lost only while the event port is held not ready.

Events
======

Creations by packets and expiries produce an event (``cza_ct_event_t``) with the kind, the
handle, the canonical key, the orientation, the state and the mark. The handle and state of
a creation are those of the new entry. Those of an expiry are the entry's location and state
when it was removed. Insert commands, deletions by command and flushes produce no event.

Each event kind can be disabled in ``CONTROL``. A disabled kind produces no event and counts
in neither ``EVENTS`` nor its drop counter. ``EXPIRED`` counts every expiry whatever the
enables. Each bank has an event buffer of ``event_buffer_depth`` entries. The buffers drain
round-robin into the event FIFO, one event per cycle, and the FIFO feeds the event port.
Events never stall a bank, so an event that finds its bank's buffer full is dropped, counted
in its kind's drop counter and sets the kind's sticky bit. Creation events can therefore be
dropped with the event port ready, when the banks together offer more than one event per
cycle, as in a creation flood during a pass that expires entries.

Maintenance slot
================

Each bank interleaves its maintenance operations (scan row pairs and command operations)
with packets. While packets wait in its queue, a bank issues at most one maintenance
operation in every 64 cycles, and that operation uses at most two RAM cycles (a read of
both ways and a write-back). When the queue is empty maintenance operations issue freely.
When scan and command operations both wait they alternate. Packets therefore keep at least
31/32 of a bank's issue slots and RAM cycles. A packet's own write-back is part of the
packets' share.

Commands
========

Commands run one at a time. The processor takes a command from the parser, checks it,
sends its operations to the banks' maintenance ports and pushes its response. A key
command (insert, delete, lookup, set mark) canonicalises and hashes its key as a packet
does and runs as one operation in the key's bank. Read runs as one operation in the
handle's bank. Flush runs a row pair operation in every bank for every row, removing the
entries of the whole table or of one zone, and answers with the number removed, including
those that relocations removed while it ran.

A read returns the slot as the operations of its bank before it left it, so it shows the
slot between two consecutive operations on it and never part of one. A packet of the
read's bank whose result was taken before the read's last payload word was written comes
before the read, and one accepted after the read's response entered the response FIFO
comes after it. Every other packet of the bank can come on either side, in the order of
the bank's queue, so the read returns the slot as it was before all of these packets,
between two of them or after all of them.

A flush removes the matching entries that a row pair holds when the flush's operation for
that row pair issues in the bank. An entry created while a flush runs, by a packet or an
insert, is kept when the flush's operation for the entry's row pair issued before the
creation, and it is removed and counted in the flush's total when that operation issues
after the creation. The row pair is that of the slot the entry takes, which can be either
of the key's two candidate rows. The creation and the flush's operation use the same row,
so the one that issues second waits for the first one's write-back and sees its every
effect (see Bank engine, Forwarding and hold rules). At the row pair that the flush is
processing, the entry is therefore either removed with the other entries of the row pair
or kept.

Insert creates the entry with the given state, established flag and mark, the orientation
of the given endpoints and the current tick as last seen, by the placement rules above. It
answers EXISTS with the existing entry's handle when the key is present, and FULL when no
slot and no path is found. Delete, lookup and set mark answer NOT_FOUND when the key is
absent. Lookup and set mark do not change the last-seen tick.

Reset and initialisation
========================

Reset clears all control state, drops every request in flight without a result, empties the
command, response and event FIFOs and the bank queues, and loads the reset values of the
registers, the hash matrix included. The initialisation walk then writes every row of every
way to zero, one row per cycle in every way of every bank together, and sets every has-room
flag. The request port is not ready and commands wait while the walk runs. Register reads
and writes are answered during the walk, and ``STATE`` shows its progress.

Latency and throughput
======================

A request passes the key intake (two stages), the hash (two stages) and the dispatcher
before it reaches its bank's queue. The stages before the dispatcher hold at most one
request each. A request is accepted only when fewer than ``inflight`` requests are in flight
and those stages have room, so no stall signal spans the pipeline. A bank pauses only when
its result FIFO is full.

Consecutive packets of one key pass a bank at one per clock, because each takes the entry
from the operation ahead and reads no RAM.

Latency bound
-------------

The latency of a request is counted from the cycle in which it is accepted to the cycle in
which its result is taken. With the result port ready the least latency is 12 cycles. The
request issues in its bank six cycles after acceptance, the bank's result follows four
cycles after the issue, and the resolve adds two.

The bound below holds for any request stream while ``result_ready_i`` has been high in
every cycle since the last cycle in which no request was in flight. No request is accepted
during the initialisation walk, so the walk adds nothing. While the result port is held
the results wait for it, and no bound applies until no request is in flight again. A
creation searches for a relocation path once and answers FULL when it finds none, so every
bank operation ends within a fixed number of cycles and the bound is finite.

The bound is built from the following worst cases.

===================  ======  ==================================================================
term                 cycles  worst case
===================  ======  ==================================================================
request alone        40      6 to the issue, 32 to the bank result through a three-step
                             relocation, 2 through the resolve
each request ahead   32      a packet of the same bank that creates through a three-step
                             relocation, counted from its issue to the next issue of the bank
scan row pair        17      3 held by operations in flight on its row, 4 until a packet on
                             its row can issue, and up to 10 in which its expiry batch leaves
                             ahead of newer creation events, so committing packets wait for
                             event room
command operation    45      3 held by operations in flight, 10 waiting for event room and 32
                             for a three-step relocation (insert)
===================  ======  ==================================================================

A request has at most ``inflight - 1`` requests ahead of it. The bound charges each of them
to the request's own bank at the cost of a three-step relocation, which holds the issue stage
longer than a search that finds no path, a row hazard (4 cycles) or a wait for result or
event room. Requests of other banks run in parallel, and their results leave the resolve one
per cycle.

While packets wait, a bank issues one maintenance operation in every 64 cycles. Two more can
delay the request: one that issued while the queue was empty and is still in flight when the
request arrives, and one that the held token lets through at once. With ``M`` the cost of a
maintenance operation, 17 while no command runs and 45 while one runs, the latency ``L``
satisfies ``L <= 40 + 32 x (inflight - 1) + M x (2 + L / 64)``. The bound is therefore::

   L_max = ceil(64 x (40 + 32 x (inflight - 1) + 2 x M) / (64 - M))

A command runs from the cycle after the command processor takes it to the cycle in which it
pushes its response, and a flush is a command. The larger value applies when a command ran
at any time since no request was last in flight.

=====================================  ========  ==================  ==================
build                                  inflight  no command running  a command running
=====================================  ========  ==================  ==================
shipped, and every build of the tests  64        2,846               7,229
proofs (``CT_CFG_PROOF``)              16        755                 2,055
=====================================  ========  ==================  ==================

At the proof size one bank can hold every request ahead. At the shipped size it cannot,
because a bank's queue holds 8 requests and its results leave as soon as they are the
oldest, so the bound is not tight there. The 64-cycle limit of the ``established`` test
(see the verification document) applies to that test's load only.

Front path
==========

A request passes four register stages before the dispatcher: two in the key intake
(``cza_ct_intake``) and two in the hash (``cza_ct_hash``). None of them stalls. The
dispatcher (``cza_ct_dispatch``) holds the requests that wait for room in a bank queue, and
the in-order resolve (``cza_ct_resolve``) returns the results in acceptance order. Flow
control is done with two counters in the intake, so no ready signal runs back through the
pipeline.

Key intake
----------

The intake captures an accepted request in its first stage, together with its sequence
number. The sequence number is ``SEQ_W`` (6) bits wide, starts at zero after reset and
increments by one for every accepted request, wrapping at 64. The second stage registers
the result of the endpoint comparison ({address, port} of the source against that of the
destination, 144 bits each) next to the request. The swap multiplexer that forms the
canonical key sits after the second stage and feeds the first hash stage directly, so the
canonical request (``cza_ct_canon_t``) is valid for the one cycle in which the second stage
holds it.

A request is accepted in a cycle when ``req_valid_i`` and ``req_ready_o`` are both high.
``req_ready_o`` is a register. It is computed in the cycle before from the counts after that
cycle's accept and returns, and it is high only when all of these hold:

* ``CONTROL[0]`` is set (``enable_i``),
* the initialisation walk has ended (``init_busy_i`` low),
* fewer than ``CFG.inflight`` requests are in flight,
* a pre-dispatch credit is free.

Because ``enable_i`` is sampled into the ready register, acceptance stops one cycle after
``CONTROL[0]`` is cleared.

Two counters control acceptance:

====================  ============================  ===================  ===================
counter               reset value                   decremented by       incremented by
====================  ============================  ===================  ===================
pre-dispatch credits  ``CT_PRE_DISPATCH_CREDITS``   an accept            ``dispatched_i``
requests in flight    0                             ``result_taken_i``   an accept
====================  ============================  ===================  ===================

The pre-dispatch segment is the two intake stages, the two hash stages and the dispatcher's
input buffer. A credit is held from the accept until the request is pushed into its bank
queue, so the segment never holds more than ``CT_PRE_DISPATCH_CREDITS`` requests and the
input buffer, which has as many entries, cannot overflow. The credit loop is six cycles long
(accept, two intake stages, two hash stages, push from the buffer head), so six credits
sustain one request per clock when no bank queue is full. ``CT_PRE_DISPATCH_CREDITS`` is a
parameter of both the intake and the dispatcher, and the top sets it to 6 in both.

``inflight_o`` is the number of requests in flight, from the accept until the result is
taken at the result port. It is never greater than ``CFG.inflight``. ``accepted_o`` pulses
for every accept and drives the ``PACKETS`` counter.

Hash
----

The hash is an H3 function of the 313 key bits with 22 output bits, computed in two register
stages with a fixed latency of two cycles and no backpressure. The key bits are split into
groups of 16 (20 groups, the last one of 9 bits). The first stage registers, for every
group, the XOR of the matrix words of the group's key bits that are one. The second stage
registers the XOR of the 20 partial results. A tag (``tag_t``) travels with the key and
leaves with the hash. The packet path uses the canonical request as the tag. The keys of
commands go through a second instance with a constant tag (``u_cmd_hash``), which is placed
in the top beside the packet path's and not in the command processor, so the 6,886 bits of
the matrix do not become ports of the processor.

The hash bits are turned into the bank and the two rows with ``ct_hash_bank``,
``ct_hash_row0`` and ``ct_hash_row1`` between the hash output and the dispatcher input. No
register is placed there.

Dispatcher
----------

The dispatcher writes every hashed request (``cza_ct_packet_t``) into its input buffer of
``CT_PRE_DISPATCH_CREDITS`` entries. In every cycle in which the buffer is not empty and the
queue of the head's bank is not full, the head moves into that bank queue. Each move pulses
``dispatched_o``, which returns a credit to the intake, and ``seq_push_o`` with the bank
number on ``seq_bank_o``, which appends it to the sequence FIFO in the resolve. Requests
therefore leave the buffer in acceptance order, one per cycle, and a full bank queue holds
back the requests behind it.

Each bank has a queue of ``queue_depth`` (8) entries. The bank sees the head of its queue
(``packet_valid_o``, ``packet_o``) and pops it with ``packet_pop_i``. ``queue_count_o``
gives the number of requests in each queue.

The input buffer and every bank queue are instances of ``cza_ct_packet_queue``, a
``cza_fifo`` of ``cza_ct_packet_t`` whose ``DEPTH`` defaults to ``queue_depth``, so that
one queue can be synthesized and laid out alone.

Maintenance slot
----------------

A maintenance slot per bank (``cza_ct_maint_slot``) decides when the bank can issue a
maintenance operation (a scan row pair, a command operation or a flush row pair).
``maint_allow_o`` is high when the bank's queue is empty or the slot holds a token. The bank
pulses ``maint_issue_i`` in the cycle in which it issues a maintenance operation, and only
while ``maint_allow_o`` is high.

The slot holds a token after reset. An issue while the queue is not empty uses the token,
and an issue while the queue is empty keeps it. A used token returns 64 cycles after the most
recent issue and is then kept until it is used. Two issues that both find the queue not empty are therefore at least 64 cycles
apart.

Resolve
-------

The resolve keeps one result FIFO per bank, of ``result_fifo_depth`` entries, written by the
bank's result pulses (``bank_result_valid_i``), and one sequence FIFO of ``CFG.inflight``
bank numbers written by the dispatcher. The head of the sequence FIFO names the bank that
holds the oldest result. Because a bank produces its results in the order of its queue, the
oldest result is at the head of that bank's result FIFO as soon as it exists.

The result port is driven by an output register. The register is loaded with the oldest
result, and both FIFO heads are popped, in every cycle in which the oldest result is present
and the register is empty or its result is taken in that cycle. This sustains one result per
clock. ``result_taken_o`` pulses for every result taken at the port and returns one in-flight
count to the intake.

``result_free_o`` is a register per bank holding the free entries of its result FIFO. It
does not include the results that the bank still has in its pipeline, so every bank counts
those itself and never pushes into a full FIFO, even in a cycle in which the FIFO is popped.

The sequence FIFO cannot overflow, because an entry exists only for a dispatched request
that is still in flight. The resolve checks that every result leaves with the sequence number
that follows the previous one.

Command processor
=================

The command processor (``cza_ct_cmd_proc``) runs one command at a time. It takes a parsed
command from the front end, checks it, runs its bank operations through the banks'
maintenance ports and pushes one response. ``busy_o`` is high from the cycle after the command
is taken up to the cycle in which its response is pushed. ``cmd_ready_o`` is high only while the
processor is idle and the initialisation walk has ended.

Sequence
--------

==============  ============================================================  ===========
state           work                                                          cycles
==============  ============================================================  ===========
idle            wait for a command                                            any
check           decode the payload and set the status                         1
order           compare the endpoints of the key                              1
canonical       form the canonical key and the orientation                    1
hash            start the hash                                                1
hash wait       take the bank and both rows from the hash                     2
issue           offer the operation to its bank until it is taken             1 or more
wait            wait for the bank's answer                                    1 or more
flush           run the flush                                                 see Flush
respond         push the response once it fits                                1 or more
==============  ============================================================  ===========

A command with a status other than OK after the check goes to respond and issues nothing. A
key command (insert, delete, lookup, set mark) passes every state from order to wait. A read
goes from check to issue with the bank, way, row and slot of its handle (the row in both row
fields). A flush goes from check to flush.

The processor offers an operation (``maint_valid_o``) to one bank only and holds it until the
bank takes it (``maint_ready_i``). The bank answers with one ``maint_rsp_valid_i`` pulse.

A key command reaches the command key hash in the top through four ports:

==================  =====  =====  ==========================================================
port                dir    bits   meaning
==================  =====  =====  ==========================================================
``key_valid_o``     out    1      the canonical key is offered, high in the hash state
``key_o``           out    313    the canonical key (``cza_ct_key_t``)
``hash_valid_i``    in     1      the hash is valid, two cycles after ``key_valid_o``
``hash_i``          in     22     the hash of the key
==================  =====  =====  ==========================================================

In the cycle in which ``hash_valid_i`` is high, the processor takes the bank and both rows
from ``hash_i`` and moves to issue.

Checks
------

The check takes the first rule that applies:

1. framing ABORTED from the parser gives ABORTED,
2. an unknown opcode gives BAD_OPCODE,
3. framing BAD_LENGTH from the parser, or a length other than the opcode's, gives
   BAD_LENGTH,
4. an insert state outside 1 to 9 for TCP or outside 10 and 11 for other protocols, or a read
   handle whose bank is not below ``banks`` or whose row is not below ``rows``, gives
   BAD_ARGUMENT.

A key command forms its request from the payload words as given in the interface document
and canonicalises it with ``ct_swapped`` and ``ct_canonical_key``. The operation carries the
canonical key, the swapped flag as the orientation, both rows and, for an insert, the state,
the established flag and the mark, or for set mark the new mark.

Responses
---------

The response is pushed (``rsp_valid_o``, one cycle) only when ``rsp_room_i`` is at least the
number of its result words plus one. The bank's answer maps to the response as follows:

====================  ==============  =====================  =================================
operation             bank status     response status        result words
====================  ==============  =====================  =================================
insert                OK, EXISTS      OK, EXISTS             handle
insert                FULL            FULL                   none
delete, set mark      OK              OK                     handle
delete, set mark      NOT_FOUND       NOT_FOUND              none
lookup                OK              OK                     handle, status word, mark
lookup                NOT_FOUND       NOT_FOUND              none
read                  any             OK                     status word, mark, key (10 words)
====================  ==============  =====================  =================================

A read of a slot whose valid bit is clear answers 12 zero words. The status word holds the
valid bit in [0], the orientation in [1], the established flag in [2], the state in [7:4] and
the last-seen tick in [31:16]. ``rsp_pushed_o`` pulses for every response, and
``rsp_error_o`` for every response whose status is not OK.

Flush
-----

A flush issues ``MAINT_FLUSH_ROW`` for rows 0 to ``rows - 1`` to every bank, in row order
within a bank. The banks run independently, each taking a row pair whenever it is ready, and
each row pair is sent with the row in both row fields and the flush's zone selection.
``flush_o`` is active from the cycle after the check until every bank has answered every row
pair, and it carries the zone selection throughout.

Each bank keeps its own total, which adds the ``removed`` field of each answer and each
``flush_removed_i`` pulse. Pulses are still counted for 8 cycles after ``flush_o`` goes
inactive, because a relocation can report a removal a few cycles after it sampled the active
flush. A bank must report every such removal within those 8 cycles. The bank totals are then
added one bank per cycle, and the response is OK with the sum as its one result word.

A flush takes at least ``rows + banks + 8`` cycles after the check plus the answer latency of
the banks, and longer when the banks take their row pairs less often than once per cycle.

Bank engine
===========

Each bank (``cza_ct_bank``) owns two single-port way RAMs of ``rows`` rows, each row
holding four slots (1,508 bits) and written whole. The RAMs have a read latency of one
cycle, and each way does one read or one write per cycle. The bank applies packets, scan
row pairs, command operations and the micro-operations of a relocation in issue order, and
every operation sees the effects of the operations issued before it.

===============================  ==============================================================
file                             contents
===============================  ==============================================================
``cza_ct_bank.sv``               connection of the pieces below
``cza_ct_bank_issue.sv``         operation choice, row hazards, forwarding, result and event
                                 room
``cza_ct_bank_read.sv``          way RAMs and their port multiplexers, key compare, update
                                 stage rows, initialisation walk
``cza_ct_bank_forward.sv``       row forwarding of one way from the operation one or two ahead
``cza_ct_bank_stages.sv``        C, U and W stage registers and the replay after a relocation
``cza_ct_bank_retire.sv``        result, response and counter outputs, occupancy
``cza_ct_bank_update.sv``        update stage: TCP update, creation, deletion, scan expiry,
                                 commands
``cza_ct_relocate.sv``           connection of the relocation pieces below
``cza_ct_relocate_steps.sv``     relocation steps, path registers, RAM use and events
``cza_ct_relocate_search.sv``    has-room tests of the residents, search and probes of the
                                 second- and third-level entries
``cza_ct_relocate_resident.sv``  move of the resident with its expiry and flush tests, near row
``cza_ct_relocate_levels.sv``    moves of the second- and third-level entries with their
                                 expiry and flush tests, third-level row
``cza_ct_relocate_far.sv``       far row of one way
``cza_ct_room_flags.sv``         has-room flags, one per row of each way
``cza_ct_bank_events.sv``        expiry batch of a scan row pair and the bank event queue
``cza_ct_bank_pkg.sv``           operation descriptor and row helpers
===============================  ==============================================================

Pipeline
--------

An operation passes four stages. The result, the command response and the counter pulses
leave from registers one cycle after the write-back stage, so a packet's result appears
four cycles after its issue.

=====  ========================================================================
stage  work
=====  ========================================================================
I      choose one operation, check its row hazards and room downstream, and
       read both ways (row ``row0`` of way 0 and row ``row1`` of way 1) unless
       the rows are forwarded
C      compare the key with the eight slots on the RAM outputs, capture both
       rows and the location of the key
U      select the entry, apply the TCP table, create, delete or expire, build
       both rows after the operation, and load the expiry batch of a scan
W      write back each way whose row changed, update the has-room flags and
       push creation events
=====  ========================================================================

Scan row pairs, flush row pairs and reads use row ``row0`` of both ways. A packet that
hits writes its row only when the entry changed (state, established flag or last-seen
tick). Nothing stalls once an operation has issued, except the relocation described below.

Forwarding and hold rules
-------------------------

Two operations *overlap* when they use the same row of way 0 or the same row of way 1. At
issue the candidate is compared with the operations in C, U and W.

* A packet whose key equals that of the packet in C takes the rows and the key location
  from the W register when it reaches U (forward from one ahead). It reads no RAM.
* A packet that overlaps nothing in C and whose key equals that of the packet in U takes
  the rows from the register that holds the row pair which left W in the previous cycle
  (forward from two ahead). This keeps a flow at one packet per clock across a maintenance operation that
  issues between two of its packets.
* In both cases every older overlapping operation still in flight must be a packet of the
  same key.
* Any other overlap holds the candidate until the overlapping operations have left W,
  which takes at most three cycles.
* A candidate that reads the RAM is also held while the operation in W writes either way.

Only packets forward. Command operations, scan and flush row pairs always read the RAM,
so an operation after a creation, deletion, expiry or move by a non-packet operation waits
for its write-back.

A packet is also held when the result FIFO could overflow. The bank counts the packets in
C, U, W and in a relocation, and the results pushed in this cycle and the one before,
because ``result_free_i`` may show a push up to two cycles late. It issues a packet only
when ``result_free_i`` is larger than that count. An operation that may create
(a packet with commit, or an insert) reserves two places in the bank event queue and
issues only when the queue has room for every reservation, its own included.

Maintenance slot use
--------------------

A maintenance operation issues only while ``maint_allow_i`` is high. It then has priority
over the packet at the queue head, and when scan and command operations both wait they
alternate. A maintenance operation that is held by a row hazard holds the packets behind
it too, so that it cannot be starved. Every maintenance operation uses one issue slot, one
read of both ways and at most one write-back of both ways, and ``maint_issue_o`` pulses
once when it issues.

In the block ``maint_allow_i`` is high in every cycle in which no packet waits
(``packet_valid_i`` low). While packets wait it is high from reset until the first
maintenance issue that finds a packet waiting. From the next cycle it is low while packets
wait, until the 64th cycle after the most recent maintenance issue, and it is then high
until the next issue that finds a packet waiting. A maintenance operation that waits and
is not held therefore issues exactly 64 cycles after the previous one while packets wait.
In the first 64 cycles after reset no packet waits and the bank issues nothing, because the
initialisation walk takes ``rows`` cycles (at least 64) and the intake accepts no request
during it.

Outside a guaranteed slot (no packet waiting) a scan row pair needs ``event_free_i`` to be
at least eight more than the bank's events still in flight. These are the events in its
queue and expiry batch, the events emitted in this cycle and the two before, two for each
operation in C, U or W that may create (a packet with commit or an insert command) and two
for a running relocation. Packets without commit, scan row pairs and the other commands
reserve nothing. The row pair issues in the first cycle with that room
unless a command waits, the bank is held (initialisation walk, relocation or replay), the
expiry batch of the previous row pair is not empty, a scan row pair is in C or U, an
operation in C, U or W uses one of its rows, or the operation in W writes.

An insert that needs a relocation runs the whole relocation at once, inside its
maintenance slot. It takes up to 29 further cycles and 24 further RAM cycles, during
which packets wait.

Pass bound
----------

A maintenance operation that has its slot can be held by operations in flight on its rows
(three cycles), by a relocation that started before it (30 cycles, including the cycle
in which it starts) followed by the replay and drain of the cancelled operation (four
cycles), and, for an insert, by a full event queue (eight cycles, because the packets wait
behind it and reserve nothing more). It therefore issues at most 34 cycles after its slot
opens. The expiry batch of the previous scan row pair empties within 16 cycles, well inside
the 64-cycle interval. With scan and command operations alternating and one slot 64 cycles
after the previous maintenance issue, the bank issues a scan row pair at least every 196
cycles, and a pass over ``rows`` row pairs ends within ``196 x rows + 64`` cycles. This is
below the minimum tick period of ``256 x rows`` cycles.

Relocation
----------

A creation whose two buckets are both full starts a relocation from its U stage. In that
cycle the operation in W completes normally, the creating operation's rows are kept in
the W register, and the operation in C, if any, is cancelled and issued again from the C
register after the relocation. Nothing else issues while the relocation runs.

=======  ======================================================================  =======
step     work                                                                    RAM
=======  ======================================================================  =======
flags    check the has-room flag of the alternate row of each of the eight       none
         residents, way 0 slots 0 to 3 then way 1 slots 0 to 3
search   four cycles, resident ``i`` of both ways per cycle: read the alternate  read,
         rows, and in the next cycle check the has-room flags of the alternate   both
         rows of their entries
choose   the first resident with a second-level entry                            none
deep     17 cycles for three steps: in cycle ``k`` (0 to 15) read the alternate  read,
         rows of second-level entry ``k mod 4`` of resident ``k / 4`` of both    both
         ways, and in the next cycle check the has-room flags of the alternate
         rows of their entries
pick     the first path of three steps, or table full                            none
path     read the resident's alternate row, and for two steps the                read
         second-level entry's alternate row. For three steps read the
         second-level and the third-level entry's alternate rows instead
fetch    three steps only: place the third-level entry in its alternate row,     read
         keep that row in the W register half of way ``1 - w``, and read the
         resident's and the second-level entry's alternate rows
place    test the moved entries (past their timeout, or matching a running       none
         flush), place them in the captured rows, and put the new entry in the
         resident's slot
near     write the creating bucket and the resident's alternate row (both ways)  write
far      write the second-level entry's alternate row (two and three steps),     write
         and the third-level entry's alternate row (three steps)
=======  ======================================================================  =======

The third-level rows are addressed from the alternate rows of the 32 second-level entries,
which the search step keeps in registers (8 bits each at 256 rows).

============================  ======  ===================================
outcome                       cycles  steps
============================  ======  ===================================
one step                      4       flags, path, place, near
two steps                     10      flags, search x 4, choose, path,
                                      place, near, far
three steps                   29      flags, search x 4, choose, deep x 17,
                                      pick, path, fetch, place, near, far
no path (table full)          24      flags, search x 4, choose, deep x 17,
                                      pick
============================  ======  ===================================

The cycle counts start after the creating operation's U stage. The moved resident gets
its old row as its alternate row, and so does every moved second-level and third-level
entry. The first entry on the path that fails a walk test is removed instead of moved: an
expired entry with its expiry event and handle, a flushed entry with a ``flush_removed_o``
pulse and no event. A removed resident leaves its slot to the new entry and nothing else
moves. A removed second-level entry leaves its slot to the resident, whose slot the new
entry takes. A removed third-level entry leaves its slot to the second-level entry, and
the resident and the new entry move as in a two-step path.

The bank keeps no state of the scan pass, so it applies the expiry test to every entry it
moves, whether or not a pass is running. The flush test applies while ``flush_i.active``
is set.

The near write comes before the far write, so a key is never in two slots, not even for
one cycle. Between the two writes of a two-step or three-step move the second-level entry
is held only in the bank registers, which no other operation can see. The two rows of the
far write of a three-step move are written in the same cycle, so the third-level entry
leaves its old slot as it enters the new one.

Events
------

Creations by packets enter a bank event queue of eight entries in the W stage. The
expiries of a scan row pair are loaded into an expiry batch (up to eight entries) and
emitted one per cycle, in way order, and in slot order within a way. Queue entries that
are older than the batch leave first, so the bank emits its events in operation order.
``event_valid_o`` and ``event_o`` are registered, and ``counts_o.expired`` pulses with
every expiry event, so expiries are counted one per cycle.

Initialisation walk
-------------------

After reset the bank writes zero to row ``init_row`` of both ways in each cycle, from row
0 to ``rows - 1``, while ``init_busy_o`` is high. The has-room flags reset to one and the
occupancy to zero. No operation issues during the walk.

Model of the pipeline
---------------------

``dv/ct/murphi/bank_pipeline.m`` models one bank cycle by cycle: the issue choice, the
hazard and forwarding rules, the U and W stages, the cancel and replay of the operation in
C, and every relocation micro-operation. ``dv/murphi/run.sh ct`` checks it with rumur in
the geometries below.

==========  =====  =====  ====  =====================================================
geometry    rows   slots  keys  operations
==========  =====  =====  ====  =====================================================
pipeline    2      2      2     packets, scan with expiry, versions
commands    2      2      2     packets, inserts and deletes, versions
relocation  2      1      4     committing packets, scan with expiry
flush       2      1      4     committing packets, flush sessions
full        1      1      3     packets, inserts
twostep     4      1      5     committing packets, flush sessions
threestep   4      1      5     committing packets, flush sessions
==========  =====  =====  ====  =====================================================

A sequential reference, updated when an operation writes back, checks that:

* no update is lost (each entry carries a version bit that every updating hit flips),
* a key is in at most one slot and only in one of its two candidate rows,
* the table holds exactly the keys of the reference with their versions and ages,
* a relocation neither loses nor duplicates an entry, and the moved entries pass the
  walk tests,
* no entry survives a scan pass past its timeout, and no entry that was present at the
  start of a flush survives it,
* the has-room flags match the rows in every state,
* no way RAM is read and written in the same cycle,
* a waiting packet or maintenance operation issues within 16 cycles without an issue.

Covers check that each geometry reaches forwarding from one and two ahead, the replay
after a relocation, paths of one, two and three steps, the no-path case and the removal of
a moved entry at each level of a path.

The model leaves out the TCP table (a hit either updates the entry or not), real ticks
and timeouts (an entry is past its timeout or not, and a tick advance makes every entry
past it until a hit refreshes it), the result and event room checks, the event queue and
batch and their order, the initialisation walk, reads, lookups and set mark, the
dispatcher's 64-cycle token (the maintenance slot is an input held until used), and the
flags' timing against a write in the same cycle (a write updates the RAM and the flag
together). Slots per row above two and rows above four are not checked.

TCP unit
--------

``cza_ct_tcp`` is combinational and holds the two tables of TCP state as constants. It
gives the bank both the outcome of a hit and the outcome of a miss for every packet, and
the bank uses the one that applies.

=====================  =====  ==================================================================
signal                 dir    meaning
=====================  =====  ==================================================================
``protocol_i``         in     protocol of the key
``state_i``            in     state of the matching entry
``flags_i``            in     TCP flags of the packet
``reply_i``            in     the packet is in the reply direction of the entry
``loose_i``            in     loose pickup (``CONTROL[1]``)
``next_state_o``       out    state after a hit, equal to ``state_i`` when the packet is invalid
``invalid_o``          out    the hit is refused and the entry is left unchanged
``reopen_o``           out    a SYN in the original direction takes a TIME_WAIT or CLOSE entry
                              to SYN_SENT, so the established flag is cleared
``create_o``           out    a miss with the commit flag creates an entry
``initial_state_o``    out    state of the new entry, NONE when ``create_o`` is low
=====================  =====  ==================================================================

A TCP entry in a state other than SYN_SENT to CLOSE cannot be written by a packet or a
command. Should one be presented, every packet on it is invalid. An entry of another
protocol keeps any state other than UNREPLIED, and its packets are never invalid.

Prescaler and tick
------------------

``cza_ct_aging`` holds the prescaler, the tick and the scan row pointers. The prescaler is
a 32-bit down counter. It is loaded with ``TICK_PERIOD - 1`` in its load cycle, reloaded
with ``TICK_PERIOD`` when it reaches one, and the tick advances in the cycle after it reads
one. The compare with one is registered from a compare with two in the cycle before, so no
32-bit compare follows the decrement.

Cycle 0 is the first cycle after reset release, and it is a load cycle. A ``TICK_PERIOD``
write sends a pulse in cycle ``w``, and cycle ``w + 1`` is a load cycle. The register must
hold the new value from cycle ``w + 1``. With ``P`` the value loaded, the advances are:

====================================  ======================================
start                                 cycles in which ``tick_o`` advances
====================================  ======================================
reset release                         ``P``, ``2P``, ``3P`` and so on
write pulse in cycle ``w``            ``w + 1 + P``, ``w + 1 + 2P`` and so on
====================================  ======================================

``tick_advance_o`` is high for one cycle in each of these cycles, and ``tick_o`` shows the
new value from the same cycle. An advance that falls due in a load cycle is not made, and
the count starts again from the write. The prescaler is exact for every period of two
cycles or more, and an assertion checks that the period is at least 256 x ``rows``.

Scan passes
-----------

A pass starts in every cycle in which ``tick_advance_o`` is high and ``init_busy_i`` is low.
From the next cycle ``scan_valid_o`` of every bank is high with ``scan_row_o`` at zero.
Each bank's pointer moves to the next row on its own handshake, and its ``scan_valid_o``
falls after the handshake of row ``rows - 1``. The row is held until it is taken. A tick
advance during the initialisation walk starts no pass, because the table is still empty.
``pass_active_o`` is high while any bank has rows left in its pass.

A bank takes at least one scan row pair in every 196 cycles, even while packets and
commands compete for its maintenance slot (see Bank engine, Pass bound), so a pass ends
within ``196 x rows + 64`` cycles of its start. This is less than the minimum
``TICK_PERIOD``, so every pass ends before the next advance. An assertion checks that no
bank has a pass running in an advance cycle.

Event path
----------

``cza_ct_events`` holds the per-bank event buffers, the drain arbiter and the event FIFO
(``cza_ct_event_fifo``). An event moves through the following stages, where the bank
offers it in cycle ``t`` and no stage is stalled:

=======  ===========================================================================
cycle    work
=======  ===========================================================================
t        kind filter, then push into the bank's buffer or drop
t + 1    round-robin grant of one non-empty buffer, event into the drain register
t + 2    write into the event FIFO RAM
t + 3    read of the RAM
t + 4    read data into the output stage
t + 5    ``event_valid_o`` high with the event
=======  ===========================================================================

The least latency from the bank's pulse to the event port is therefore five cycles.

Each bank's buffer holds ``event_buffer_depth`` events in flops. Its free count
(``event_free_o``) is a register that shows the free entries at the start of the cycle, so
a bank that pushes in cycle ``c`` sees the effect in ``c + 1``.

The arbiter drains one buffer per cycle. The buffer chosen is the first non-empty buffer
above the one granted last, in increasing bank order, and it wraps to bank 0. When every
buffer holds events, every bank gets one of every ``banks`` events drained.

The event FIFO is a 1R1W RAM of ``event_fifo_entries`` words of 368 bits behind
``cza_ram_1r1w``, followed by an output stage of three entries that drives the port. The
FIFO level (``FIFO_LEVELS[7:0]``) counts the events that have left the bank buffers and
not yet been taken at the port, in the drain register, the RAM, a read in flight or the
output stage. The arbiter grants only while the level is below ``event_fifo_entries``, so
the level never exceeds it. The RAM is read only when the output stage has room for the
word and for the read already in flight, so the port's ready input never reaches the RAM.
A word is never read and written in the same cycle. The FIFO delivers one event per cycle
to a port that is always ready when ``event_fifo_entries`` is at least five. The proof
build, with four entries, delivers four events in every five cycles.
In the ASAP7 build the word is padded to 384 bits and the RAM is placed in six
``fakeregfile_128x64`` macros side by side, except in the proof build, whose four entries
stay in flip-flops.

Events of one bank leave in the order of their pulses. Events of different banks
interleave in grant order.

Event filtering and drops
-------------------------

``CONTROL[2]`` and ``CONTROL[3]`` are sampled in the cycle in which the bank offers the
event. An event of a disabled kind is discarded there and takes no buffer entry. A disabled
kind produces no event and counts in neither ``EVENTS`` nor its drop counter. ``EXPIRED``
counts every expiry whatever the enables. Events already buffered are delivered when their
kind is disabled later.

An event of an enabled kind is dropped when its bank's buffer is full at the start of the
cycle, even when the arbiter drains that buffer in the same cycle. The drops of each kind
are reported one cycle after the offer:

======================  ===================================================================
signal                  meaning
======================  ===================================================================
``create_drops_o``      creation events dropped in the cycle before, 0 to ``banks``
``expire_drops_o``      expiry events dropped in the cycle before, 0 to ``banks``
``drop_o[0]``           at least one creation event dropped, sets ``STICKY[2]``
``drop_o[1]``           at least one expiry event dropped, sets ``STICKY[3]``
``delivered_o``         an event was taken at the port in the cycle before
======================  ===================================================================

``CREATE_DROPS`` and ``EXPIRE_DROPS`` add the counts, and ``EVENTS`` counts
``delivered_o``. Every event of an enabled kind that a bank offers is therefore either
delivered at the port or counted in exactly one drop counter.

Register block
==============

The register block (``cza_ct_cmd_frontend``) contains the AXI4-Lite slave, the control and
status registers, the hash matrix, the counters, the command FIFO with its parser and the
response FIFO. It is built from ``cza_ct_axil`` (bus channels), ``cza_ct_regs`` (decode,
storage and read data), ``cza_ct_counters``, ``cza_ct_cmd_fifo``, ``cza_ct_cmd_parser``
and ``cza_ct_rsp_fifo``.
``cza_ct_regs`` holds the decode, the control and status registers and the read data in
``cza_ct_control_regs``, and the hash matrix in two ``cza_ct_hash_matrix`` slices of 11
output bits each, which take the same write and read index and each return their bits of
the word.
No access waits for another unit, so every access has a fixed latency.

=====================  ================================================================
access                 timing, counted from the cycle of the handshake
=====================  ================================================================
write                  acts one cycle after its later half is taken, and B is valid in
                       the cycle after that
read                   the address is decoded in the next cycle, the data is sampled one
                       cycle later, and R is valid three cycles after the handshake
=====================  ================================================================

Each channel takes one access at a time. The ready outputs are registers that fall while an
access is held, so a new write address or data is taken only after the B handshake, and a
new read address only after the R handshake. Because the read data is sampled two cycles
after the address handshake, a read taken in the same cycle as the later half of a write
returns the written value.

An access is refused with SLVERR in the cases listed in the interface document. The refusal
of a write is decided in the cycle in which it acts, from the address, the data and state
held in registers (the command FIFO fill and the drop flag, the matrix write flag), so the
B response never depends on the command processor or a bank.

Control registers
-----------------

``CONTROL``, ``TICK_PERIOD``, ``TIMEOUT[0..15]`` and the matrix are flops loaded with their
reset values by reset. ``TICK_PERIOD`` is compared with 256 x rows in the write cycle, and
an accepted write sends a one-cycle pulse to the aging unit in the following cycle, which
restarts the prescaler. The matrix goes to its users as flops with no further stage. The
timeouts and the loose pickup bit (``CONTROL[1]``) pass one more register stage in each
bank, which reset loads with the same reset values, so a write reaches the banks one cycle
after the register changes. Each bank's copy drives only that bank's loads.

The matrix is 313 words of 22 bits. A matrix read selects its word in the data cycle, so it
returns a value written just before it as every other register does. ``STATE[3]`` is a
register that reads one when all of these hold:

* ``CONTROL[0]`` is clear.
* ``OCCUPANCY`` is zero.
* No request is in flight and ``STATE[2]`` is clear, and both have held for the last four
  cycles.

The four-cycle window is longer than the two-stage occupancy sum, so the entry of a request
whose result has just been taken is already counted. A bank counts a new entry in the cycle
in which it offers the result. A matrix write is
accepted exactly when ``STATE[3]`` reads one in its write cycle.

Status registers
----------------

``STATE`` is assembled from the inputs below. Bits [0], [2] and [4] follow their sources
with no register in the block, and bits [1] and [3] are registered.

===========  ==================================================================
bit          source
===========  ==================================================================
0            initialisation walk running, from the top (see Reset)
1            no request in flight, bit [2] clear and bit [0] clear
2            a word in the command FIFO, the parser not idle, or the command
             processor busy
3            matrix write allowed, as above
4            ``flush_o.active`` of the command processor
31:16        rows written by the walk in bank 0
===========  ==================================================================

``OCCUPANCY`` is the sum of the banks' valid entry counts, taken through two register
stages (groups of four banks, then the groups). ``FIFO_LEVELS`` and ``RSP_LEVEL`` show the
levels at the start of the cycle in which the data is sampled, two cycles after the address
handshake.

Sticky bits are set by their events and cleared by a write of one. A set and a clear of one
bit in the same cycle leave it set. ``STICKY[2]`` and ``STICKY[3]`` read one from the second
cycle after the events unit reports a drop.

Counters
--------

Each counter adds one per-cycle count to a 32-bit register, so no stage holds more than
one 32-bit add. The bank outcome pulses (hit, created, full, invalid, miss, expired) are
registered, counted over the banks in two register stages and registered again before the
add. A count shows in its counter five cycles after a bank outcome pulse and two cycles
after any other pulse.

==================  ==================================================================
counter             counted per cycle
==================  ==================================================================
``PACKETS``         ``accepted_o`` of the intake
``HITS`` to         ``counts_o`` of the banks, one count per kind, up to one per bank
``EXPIRED``
``EVENTS``          ``delivered_o`` of the events unit
``CREATE_DROPS``    ``create_drops_o`` of the events unit, up to one per bank
``EXPIRE_DROPS``    ``expire_drops_o`` of the events unit, up to one per bank
``COMMANDS``        ``rsp_pushed_o`` of the command processor
``COMMAND_ERRORS``  ``rsp_error_o`` of the command processor
==================  ==================================================================

Command front end
=================

The command FIFO (``cza_ct_cmd_fifo``) holds ``cmd_fifo_words`` entries of 33 bits, a
32-bit word and a header mark. A ``CMD_HEADER`` write pushes a marked word and a
``CMD_DATA`` write an unmarked one. A write is refused when the FIFO is full in its write
cycle, even when the parser pops in that cycle. After a refused command write the block
drops every ``CMD_DATA`` write with SLVERR and sets ``STICKY[0]`` again, until a
``CMD_HEADER`` write is accepted. ``CMD_FREE`` is ``cmd_fifo_words`` minus the fill.

Parser
------

The parser (``cza_ct_cmd_parser``) takes one word per cycle from the FIFO head whenever it
holds no complete command, or when its complete command is taken in the same cycle. It
builds ``cza_ct_cmd_t`` in place and offers it to the command processor, holding it stable
until ``cmd_ready_i``.

=================================  ============================================================
word at the head                   action
=================================  ============================================================
header, no open command            opens a command, records opcode, length and tag, clears
                                   the payload, and offers it at once when the length is zero
payload, open command              stored in the next payload word when fewer than 12 are
                                   held, and the command is offered after its last word
header, open command               the open command is offered with framing ABORTED, and the
                                   header stays at the head until the next free cycle
payload, no open command           discarded, ``STICKY[1]`` is set
=================================  ============================================================

The framing field of an offered command is ABORTED as above, BAD_LENGTH when the opcode is
known and its length differs from the length in the interface document, or when the
opcode is unknown and the length is above 12, and OK otherwise. A command with more than 12
payload words is framed by its length, and only its first 12 words are kept. The command
processor checks the opcode before it uses the framing field, so an unknown opcode answers
BAD_OPCODE whatever its length.

Response FIFO
-------------

The response FIFO (``cza_ct_rsp_fifo``) holds ``rsp_fifo_words`` words in a ``cza_fifo``.
The command processor hands over a whole response in one cycle (``rsp_valid_i``) and only
when its header and result words fit in ``rsp_room_o``. The response is held in a staging
register and written into the FIFO one word per cycle, header first. Its words are left out
of ``RSP_LEVEL`` and cannot be popped until the last one is written, so software sees every
response whole. ``rsp_room_o`` is a register. It reads zero while a response is staged and
the free words otherwise, and it accounts for a pop or a write in the cycle before.

A read of ``RSP_DATA`` pops the head word in its data cycle when ``RSP_LEVEL`` is not zero,
and returns zero without a pop otherwise. A pop and a write in the same cycle both take
effect.

Reset and initialisation
========================

``rst_ni`` is asserted asynchronously into every unit through ``cza_reset_sync`` and
released two cycles after it rises, synchronous to ``clk_i``. Reset clears every control
register of every unit and loads the register reset values, the matrix included. The
banks' RAM contents survive reset, so every bank then runs its initialisation walk.

The top holds a registered walk flag that reset sets to one. It follows the OR of the
banks' ``init_busy_o`` one cycle late, so it is one from reset until the cycle after the
last bank ends its walk, and it never reads zero before the banks have reported. The flag
drives ``STATE[0]`` and the ``init_busy_i`` inputs of the intake, the aging unit and the
command processor.

==================  ============================================================================
port                during reset and the walk
==================  ============================================================================
``req_ready_o``     low in reset, and low while the walk flag is one
``result_valid_o``  low, because no request is in flight
``event_valid_o``   low, because the event FIFO is empty and the scan does not run
AXI4-Lite           every ready and valid is low in reset, the readies are high from the third
                    rising edge after the release, and accesses are answered during the walk
==================  ============================================================================

Commands written during the walk wait in the command FIFO, because the command processor
takes none while the walk flag is one. A write of ``TICK_PERIOD`` or ``CONTROL`` during the
walk takes effect at once.
