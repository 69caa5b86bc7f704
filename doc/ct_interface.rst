=============================================
Connection-tracking flow table interface
=============================================

Ports
=====

``cza_ct_top`` has one clock and one reset. Every input is sampled and every output is
driven at the rising edge of ``clk_i``. The structs and their field order are those of
``cza_ct_pkg``, and the request, result, event and AXI4-Lite structs are type parameters of
the top. The configuration struct is the parameter ``CFG``.

====================  =====  ================  =====================================================
port                  dir    type              meaning
====================  =====  ================  =====================================================
``clk_i``             in     logic             clock, 575 MHz in the shipped build
``rst_ni``            in     logic             asynchronous reset, active low
``req_valid_i``       in     logic             a request is offered
``req_ready_o``       out    logic             the request is accepted in this cycle if valid
``req_i``             in     ``req_t``         the request (``cza_ct_req_t``, 350 bits)
``result_valid_o``    out    logic             a result is offered
``result_ready_i``    in     logic             the result is taken in this cycle if valid
``result_o``          out    ``result_t``      the result (``cza_ct_result_t``, 57 bits)
``event_valid_o``     out    logic             an event is offered
``event_ready_i``     in     logic             the event is taken in this cycle if valid
``event_o``           out    ``event_t``       the event (``cza_ct_event_t``, 368 bits)
``axil_req_i``        in     ``axil_req_t``    AXI4-Lite requests (``cza_ct_axil_req_t``)
``axil_rsp_o``        out    ``axil_rsp_t``    AXI4-Lite responses (``cza_ct_axil_rsp_t``)
====================  =====  ================  =====================================================

The streams follow the usual valid/ready rules. A valid output holds its data until it is
taken, and a request offer may be withdrawn or changed in any cycle, because only the cycle
of the handshake counts. ``req_ready_o`` and every AXI4-Lite ready output are driven only by
registers. Every ready and valid output is low while ``rst_ni`` is low, and ``req_ready_o``
stays low during the initialisation walk and while ``CONTROL[0]`` is clear.

Results leave in acceptance order, exactly one per accepted request. Events leave in the
order in which they enter the event FIFO.

Result fields
-------------

==================  ====  =================================================================
field               bits  meaning
==================  ====  =================================================================
``status``          3     0 HIT, 1 CREATED, 2 MISS, 3 FULL, 4 INVALID
``reply``           1     the request is in the reply direction of its entry
``handle``          16    bank [15:12], way [11], row [10:2], slot [1:0]
``state``           4     protocol state, ``cza_ct_state_e``
``established``     1     traffic has been seen in both directions
``mark``            32    the entry's mark
==================  ====  =================================================================

The fields of each status are given in the specification, Bank operation. The state codes
are 0 NONE, 1 SYN_SENT, 2 SYN_SENT2, 3 SYN_RECV, 4 ESTABLISHED, 5 FIN_WAIT, 6 CLOSE_WAIT,
7 LAST_ACK, 8 TIME_WAIT, 9 CLOSE, 10 UNREPLIED and 11 REPLIED.

Event fields
------------

==================  ====  =================================================================
field               bits  meaning
==================  ====  =================================================================
``kind``            2     0 creation by a packet, 1 expiry
``handle``          16    the entry's location, as in a result
``key``             313   the canonical key
``orientation``     1     the swapped flag of the request that created the entry
``state``           4     the state after creation, or at expiry
``mark``            32    the entry's mark
==================  ====  =================================================================

AXI4-Lite
=========

The slave has a 12-bit byte address and 32-bit data and takes one write and one read at a
time. A write needs both its address and its data, which may arrive in either order or
together, and answers on the B channel. Byte strobes and protection bits are ignored. Reads
and writes are independent, and a read whose address is taken in the same cycle as the later
half of a write, or after it, sees the write's effect. Every access answers within a few
cycles whatever the state of the block, because no access waits for the command processor
or a bank.

Responses are OKAY, except SLVERR for a write to a full command FIFO, for a command data
write dropped after an earlier drop, for a ``TICK_PERIOD`` write below its minimum, for a
matrix write while one is not allowed, for a read or write of a reserved address, and for a
write to a read-only register or a read of a write-only one. A refused access has no effect,
and a refused read returns zero.

Registers
=========

=========  ====================  =====  ==========================================================
offset     name                  kind   contents
=========  ====================  =====  ==========================================================
0x000      ``ID``                RO     0x435a4354
0x004      ``VERSION``           RO     [31:16] major, [15:0] minor (0x00000001)
0x008      ``CONFIG0``           RO     [7:0] banks, [23:8] rows per way, [31:24] queue depth
0x00c      ``CONFIG1``           RO     [7:0] requests in flight, [15:8] event FIFO entries,
                                        [23:16] timeout classes, [31:24] command FIFO words
0x010      ``CONTROL``           RW     [0] enable, [1] loose pickup, [2] creation events,
                                        [3] expiry events; reset 0xd
0x014      ``STATE``             RO     [0] initialisation busy, [1] idle, [2] busy, [3] matrix
                                        write allowed, [4] flush running, [31:16]
                                        initialisation progress in rows
0x018      ``STICKY``            RW1C   [0] command FIFO overflow, [1] framing error,
                                        [2] creation event dropped, [3] expiry event dropped
0x020      ``CMD_HEADER``        WO     command header word
0x024      ``CMD_DATA``          WO     command payload word
0x028      ``CMD_FREE``          RO     free words in the command FIFO
0x030      ``RSP_DATA``          RO     oldest response word; the read pops it
0x034      ``RSP_LEVEL``         RO     response words waiting
0x040      ``TICK_PERIOD``       RW     cycles per tick, at least 256 x rows; reset 575,000,000
0x044      ``TICK``              RO     [15:0] current tick
0x048      ``OCCUPANCY``         RO     valid entries in the table
0x04c      ``FIFO_LEVELS``       RO     [7:0] event FIFO entries, [15:8] requests in flight,
                                        [23:16] command FIFO words, [31:24] response FIFO words
0x080      ``TIMEOUT[0..15]``    RW     [15:0] timeout of class n at 0x080 + 4n, in ticks
0x100      ``PACKETS``           RO     requests accepted
0x104      ``HITS``              RO     results HIT
0x108      ``CREATED``           RO     results CREATED
0x10c      ``TABLE_FULL``        RO     results FULL
0x110      ``INVALID``           RO     results INVALID
0x114      ``MISSES``            RO     results MISS
0x118      ``EXPIRED``           RO     entries expired by the scan or a relocation
0x11c      ``EVENTS``            RO     events taken at the event port
0x120      ``CREATE_DROPS``      RO     creation events dropped
0x124      ``EXPIRE_DROPS``      RO     expiry events dropped
0x128      ``COMMANDS``          RO     responses pushed into the response FIFO
0x12c      ``COMMAND_ERRORS``    RO     responses pushed with a status other than OK
0x800      ``MATRIX[0..312]``    RW     [21:0] hash matrix word n at 0x800 + 4n
=========  ====================  =====  ==========================================================

Every other offset is reserved. The counters are 32 bits wide, wrap and are cleared by
reset. The result counters count results as the banks produce them, so they agree with the
results taken once every result has left. ``STICKY`` bits are cleared by writing one.

``STATE[31:16]`` counts the rows written by the initialisation walk and reads the row count
once the walk has ended. ``STATE[1]`` (idle) reads one when no request is in flight, no command is outstanding and
the initialisation walk has ended. ``STATE[2]`` (busy) reads one while a word waits in the
command FIFO, the parser holds part or all of a command, or a command executes.
``STATE[3]`` reads one exactly when a matrix write would be accepted: ``CONTROL[0]`` is
clear, ``OCCUPANCY`` is zero, no request is in flight and ``STATE[2]`` is clear. A matrix
write at any other time gets SLVERR and changes nothing. A request is in flight from its
acceptance until its result is taken.

A ``TICK_PERIOD`` write below 256 x rows gets SLVERR and changes nothing. An accepted write
restarts the prescaler. A timeout write takes effect for every examination after it.

Commands
========

A command is a header word written to ``CMD_HEADER`` followed by its payload words written
to ``CMD_DATA``.

Header word
-----------

=======  ==========================================
bits     field
=======  ==========================================
7:0      opcode
15:8     payload length in words
31:16    tag, echoed in the response
=======  ==========================================

A key in a payload takes ten words in request form, so the block canonicalises it:

=======  ==================================================================
word     contents
=======  ==================================================================
k0       [15:0] zone, [16] family, [31:24] protocol
k1..k4   source address, bits [31:0] in k1
k5..k8   destination address, bits [31:0] in k5
k9       [15:0] source port, [31:16] destination port
=======  ==================================================================

=====  =============  ======  =================================================================
code   command        words   payload
=====  =============  ======  =================================================================
0x01   insert         12      k0 to k9; w10: [3:0] state, [4] established; w11: mark
0x02   delete         10      k0 to k9
0x03   lookup         10      k0 to k9
0x04   read           1       w0: handle in [15:0]
0x05   set mark       11      k0 to k9; w10: mark
0x06   flush          1       w0: [0] one zone only, [31:16] zone
=====  =============  ======  =================================================================

Unused payload bits are ignored. A header with an unknown opcode answers BAD_OPCODE whatever
its length, once its payload words have arrived. An insert whose state is not valid for its protocol (1 to
9 for TCP, 10 or 11 otherwise) and a read whose handle names a bank or row outside the build
get BAD_ARGUMENT.

Responses
---------

A response is a header word followed by its result words, pushed into the response FIFO
together. The header holds [7:0] status, [15:8] number of result words and [31:16] the
tag. A read of ``RSP_DATA`` with no word waiting returns zero and pops nothing, so software
reads ``RSP_LEVEL`` first.

=====  =================  ============================================================
code   status             meaning
=====  =================  ============================================================
0x00   OK                 done
0x01   BAD_OPCODE         unknown opcode
0x02   BAD_LENGTH         length differs from the opcode's
0x03   BAD_ARGUMENT       state or handle out of range
0x04   FULL               no slot and no relocation path
0x05   EXISTS             insert of a key that is present
0x06   NOT_FOUND          no entry with the key
0x08   ABORTED            a header arrived before the payload was complete
=====  =================  ============================================================

==============================  ===========================================================
command and status              result words
==============================  ===========================================================
insert OK, insert EXISTS,       r0: handle in [15:0]
delete OK, set mark OK
lookup OK                       r0: handle; r1: [0] valid (one), [1] orientation,
                                [2] established, [7:4] state, [31:16] last-seen tick;
                                r2: mark
read OK                         r0: [0] valid, [1] orientation, [2] established,
                                [7:4] state, [31:16] last-seen tick; r1: mark;
                                r2 to r11: canonical key, bits [31:0] in r2 and bits
                                [312:288] in the low bits of r11
flush OK                        r0: entries removed
every other status              none
==============================  ===========================================================

A read of an empty slot answers OK with every result word zero.

The command FIFO, framing and abort rules are those of the lookup engine: a write to a full
command FIFO is dropped with SLVERR and sets ``STICKY[0]``; after a dropped write every
``CMD_DATA`` write is dropped with SLVERR until a header is accepted; payload with no open
command is discarded and sets ``STICKY[1]``; a header that arrives before the open command's
payload is complete answers the open command with ABORTED. A command whose response does not
fit in the response FIFO waits, and nothing else waits for it.

Shared resources
================

These are the places where requests meet on one key, row or resource, and their outcomes.

* **One connection.** Requests of one connection reach one bank and are applied in
  acceptance order. Two packets of one new connection in flight together (a retransmitted
  SYN, or the first packets of both directions) create one entry, and the second finds the
  entry that the first created.
* **A packet and a key command on one key.** They are ordered by when each reaches the
  bank's issue stage, and each sees the entry exactly before or exactly after the other. A
  packet whose result was taken before the command's last payload word was written is
  ordered before the command. A packet accepted after the command's response entered the
  response FIFO is ordered after it. For every other packet the order is free. A packet and
  an insert on one new key create one entry, and the insert answers EXISTS when the packet
  came first.
* **A packet and the aging scan.** A packet that reaches the bank after the expiry misses.
  A packet before it refreshes the entry, so that pass does not expire it. Between the
  start of tick ``t + timeout + 1`` and the end of it, for an entry last seen in tick ``t``,
  the order is free.
* **A relocation.** It runs inside the operation that needs it, so it is ordered with every
  other operation of its bank. The handles of moved entries change, and the next result or
  event for a moved entry reports its new handle.
* **A flush.** Entries present in a row pair when the flush's operation for that row pair
  issues are removed. An entry created or moved into a row pair that the flush has already
  passed is kept, unless it is moved by a relocation while the flush runs, in which case it
  is removed if it matches.
* **A handle.** A read by handle sees the slot as the operations of its bank left it at the
  read's issue, so the order with packets is free within the same window as a key command.
* **Event FIFO and buffers.** An event that finds its bank's buffer full is dropped and
  counted. The order of events of one bank is kept. Events of different banks interleave.
* **Command FIFO and response FIFO.** As in the Commands section. A full response FIFO stops
  the command processor and nothing else, and a read of ``RSP_DATA`` and a push in the same
  cycle both take effect.
* **The hash matrix.** It is written only while ``STATE[3]`` is one, so no request or entry
  uses an old matrix.
* **Control.** Clearing ``CONTROL[0]`` stops acceptance from the cycle after the one in
  which the write's B response is first offered. Requests in flight finish normally.
* **Reset.** A reset drops every request in flight without a result, every event, every
  command in the FIFO, every response and the open command. Payload written after the reset
  with no header is discarded and sets the framing bit.
