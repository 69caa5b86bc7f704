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

=====================  =======  ================  =======
field                  shipped  range             proofs
=====================  =======  ================  =======
``banks``              8        4, 8, 16          2
``rows`` (per way)     256      64 to 512, power  4
                                of two
``queue_depth``        8        8                 8
``inflight``           64       16 to 64          16
``result_fifo_depth``  8        4 to 8            4
``event_buffer_depth`` 8        8                 8
``event_fifo_entries`` 64       16 to 64          4
``cmd_fifo_words``     64       16 to 64          16
``rsp_fifo_words``     64       16 to 64          16
=====================  =======  ================  =======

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
3. With no path the result is table full and nothing changes.

A moved entry keeps every field and gets its new location's other candidate row as its
alternate row, which is the row it came from.

A moved entry gets the tests of the running walks, in path order from the new entry's
bucket outwards. An entry whose age exceeds its timeout (see Aging) is expired instead of
moved, with its expiry event, and an entry that matches a running flush is removed instead,
counted in the flush's total and without an event. The new entry then takes the slot that
the removed entry left, and the rest of the path does not move.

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
``128 x rows + 64`` cycles even with packets waiting on every cycle. ``TICK_PERIOD`` cannot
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

Each event kind can be disabled in ``CONTROL``. A disabled kind produces nothing and counts
nothing. Each bank has an event buffer of ``event_buffer_depth`` entries. The buffers drain
round-robin into the event FIFO, one event per cycle, and the FIFO feeds the event port.
Events never stall a bank, so an event that finds its bank's buffer full is dropped, counted
in its kind's drop counter and sets the kind's sticky bit.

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
those that relocations removed while it ran. Entries created in rows that a running flush
has already passed are kept.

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
