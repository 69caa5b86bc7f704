=========================
changzhou-acl interface
=========================

Ports
=====

``cza_acl_top`` has one clock and one reset. Every input is sampled and every output is
driven at the rising edge of ``clk_i``. The structs and their field order are those of
``cza_pkg``, and the key, result and AXI4-Lite structs are type parameters of the top.

===================  =====  ===============  ======================================================
port                 dir    type             meaning
===================  =====  ===============  ======================================================
``clk_i``            in     logic            clock, 575 MHz in the shipped build
``rst_ni``           in     logic            asynchronous reset, active low
``key_valid_i``      in     logic            a key is offered
``key_ready_o``      out    logic            the key is accepted in this cycle if valid
``key_i``            in     ``key_t``        the key (``cza_key_t``, 310 bits)
``result_valid_o``   out    logic            a result is offered
``result_ready_i``   in     logic            the result is taken in this cycle if valid
``result_o``         out    ``result_t``     the result (``cza_result_t``, 39 bits)
``axil_req_i``       in     ``axil_req_t``   AXI4-Lite requests (``cza_axil_req_t``)
``axil_rsp_o``       out    ``axil_rsp_t``   AXI4-Lite responses (``cza_axil_rsp_t``)
===================  =====  ===============  ======================================================

The key and result ports follow the usual valid/ready rules. A valid output holds its data
until it is taken, and a key offer may be withdrawn or changed at any cycle, because only
the cycle of the handshake counts. ``key_ready_o`` and every AXI4-Lite ready output are
driven only by registers, so no ready depends on an input in the same cycle. All are low
while ``rst_ni`` is low, and ``key_ready_o`` stays low during the initialisation walk. The
AXI4-Lite readies rise at the third rising edge of ``clk_i`` after ``rst_ni`` is released.

Results leave in acceptance order, exactly one per accepted key. A key accepted in the same
cycle as any register or command access sees the rule set of its generation only.

AXI4-Lite
=========

The slave has a 12-bit byte address and 32-bit data. It takes one write and one read at a
time. A new write address or data is taken only after the B handshake, and a new read
address only after the R handshake. A write needs both its address and its data, which may
arrive in either order or together, and answers on the B channel. Byte strobes and
protection bits are ignored, so every write writes the whole word. Reads and writes are
independent. A read whose address is taken in the same cycle as the later half of a write,
or after it, sees the write's effect. Every access answers within a few cycles, whatever
the state of the engine, because no access waits for the command processor.

Responses are OKAY, except SLVERR for a write to a full command FIFO, for a command data
write dropped after an earlier drop (see below), for a read or write of a reserved address
and for a write to a read-only register or a read of a write-only one. A refused access
has no effect, and a refused read returns zero.

Registers
=========

=======  ================  =====  ==================================================================
offset   name              kind   contents
=======  ================  =====  ==================================================================
0x000    ``ID``            RO     0x435a4143
0x004    ``VERSION``       RO     [15:0] minor version, [31:16] major version (0x00010000,
                                  release 1.0)
0x008    ``CONFIG0``       RO     [7:0] tuples, [15:8] banks, [23:16] CAM entries,
                                  [31:24] relocation depth
0x00c    ``CONFIG1``       RO     [15:0] rows per bank, [23:16] Bloom words per tuple,
                                  [31:24] queue depth
0x010    ``STATE``         RO     [0] initialisation busy, [1] active generation, [2] commit
                                  or cleanup pending, [3] command processor busy,
                                  [15:8] reserved, [31:16] initialisation progress in words
0x014    ``STICKY``        RW1C   [0] command FIFO overflow, [1] framing error
0x020    ``CMD_HEADER``    WO     command header word
0x024    ``CMD_DATA``      WO     command payload word
0x028    ``CMD_FREE``      RO     free words in the command FIFO
0x030    ``RSP_HEAD``      RO     [31] valid, [23:16] status, [15:0] tag of the oldest response
0x034    ``RSP_RESULT``    RO     result word of the oldest response; the read pops it
0x038    ``RSP_LEVEL``     RO     responses waiting
0x040    ``TABLE_USED``    RO     occupied table slots (both generations counted once)
0x044    ``CAM_USED``      RO     occupied CAM entries
0x048    ``TOUCHED_USED``  RO     touched-list records in the open transaction
0x080    ``KEYS``          RO     keys accepted
0x084    ``RESULTS``       RO     results taken at the result port
0x088    ``HITS``          RO     results taken with ``hit`` set
0x08c    ``CAM_HITS``      RO     keys whose CAM search found a match, counted at the CAM result
0x090    ``PROBES``        RO     bucket reads by probes, in all banks
0x094    ``FALSE_PROBES``  RO     false-positive probes (see *changzhou-acl specification*, Counts
                                  and figures)
0x098    ``EXTRA_READS``   RO     reads by true hits of the bucket that does not hold their entry
0x09c    ``COMMANDS``      RO     responses pushed into the response FIFO
0x0a0    ``ERRORS``        RO     responses pushed with a status other than OK
=======  ================  =====  ==================================================================

Every other offset below 0x1000 is reserved. A read of ``RSP_RESULT`` with no response
waiting returns zero and pops nothing. ``STICKY`` bits are set by the events named and
cleared by writing one. The counters from ``KEYS`` to ``ERRORS`` are 32 bits wide, wrap and
are cleared by reset.

``STATE[3]`` reads one while any command is outstanding: a word waits in the command FIFO,
the parser holds part or all of a command, a command executes, or cleanup runs. A command
held back by a full response FIFO therefore keeps it at one, and software can poll it for
zero to learn that every command written so far has its response in the response FIFO.
``STATE[2]`` reads one from the cycle in which the processor takes a commit until its
cleanup has finished. A commit still in the command FIFO shows only in ``STATE[3]``.

Commands
========

Header word
-----------

=======  ==========================================
bits     field
=======  ==========================================
7:0      opcode
15:8     payload length in words
31:16    tag, echoed in the response
=======  ==========================================

A key in a payload takes ten words, key bits [31:0] first and bits [309:288] in the low
bits of the tenth word, whose upper bits are ignored.

Payloads
--------

=====  ================  ======  ===========================================================
code   command           words   payload
=====  ================  ======  ===========================================================
0x01   add               12      w0: [4:0] tuple, [9:8] action, [31:16] priority;
                                 w1: [19:0] rule ID; w2 to w11: key
0x02   add ternary       22      w0: [9:8] action, [31:16] priority; w1: [19:0] rule ID;
                                 w2 to w11: value; w12 to w21: mask
0x03   delete            12      w0: [4:0] tuple; w1: [19:0] rule ID; w2 to w11: key
0x04   delete ternary    2       w0: [5:0] CAM index; w1: [19:0] rule ID
0x05   set tuple         2       w0: [4:0] tuple, [8] protocol flag;
                                 w1: [7:0] source length, [15:8] destination length,
                                 [20:16] source port length, [28:24] destination port length
0x06   set default       1       w0: [11:0] set ID, [17:16] action
0x07   commit            0
0x08   status            0
=====  ================  ======  ===========================================================

Unused payload bits are ignored. The key of an add or delete is masked with the tuple's
mask by the engine, so software may pass the unmasked key.

Responses
---------

Every command answers with its tag, a status and a result word.

=====  =====================  =============================================================
code   status                 meaning
=====  =====================  =============================================================
0x00   OK                     done
0x01   BAD_OPCODE             unknown opcode
0x02   BAD_LENGTH             length differs from the opcode's
0x03   BAD_ARGUMENT           tuple, action, CAM index or prefix length out of range
0x04   FULL                   no slot, no relocation chain and no free CAM entry
0x05   TRANSACTION_FULL       the touched list cannot take the command's records
0x06   NOT_FOUND              no such rule valid in the next generation
0x07   TUPLE_BUSY             set tuple on a tuple that holds entries
0x08   ABORTED                a header arrived before the payload was complete
=====  =====================  =============================================================

A tuple is out of range at or above the tuple count, an action when it is 3, a CAM index at
or above the CAM entry count, and a prefix length above 128 (addresses) or 16 (ports).

==================  =======================================================================
command             result word on OK
==================  =======================================================================
add, delete         [31] in CAM; table: [13:10] bank, [9:1] row, [0] slot; CAM: [5:0] index
add ternary         [5:0] CAM index
delete ternary      [5:0] CAM index
commit              keys accepted before the generation flip, since reset, modulo 2^32
status              [0] active generation, [1] commit or cleanup pending,
                    [15:8] CAM entries used, [31:16] table slots used
others              zero
==================  =======================================================================

On any other status the result word is zero.

Shared resources
================

These are the places where requests meet on one address or resource, and their outcomes.

* **Command FIFO.** A write that finds the FIFO full is dropped with SLVERR and sets the
  overflow bit. After a dropped write, ``CMD_DATA`` writes are dropped with SLVERR and set
  the overflow bit until a ``CMD_HEADER`` write is accepted; that header then aborts the
  short command. A write is refused when the FIFO is full in its cycle, even if the parser
  pops a word in the same cycle, so the bus response never depends on the processor.
* **Response FIFO.** A full response FIFO stops the command processor and nothing else. A
  read of ``RSP_RESULT`` and a push in the same cycle both take effect; the read pops the
  older response.
* **A slot.** Probes and update accesses of one bank pass through one port in order. A key
  accepted after a commit's flip sees every staged change of that transaction, and a key
  accepted before it sees none. A relocation never changes what any key sees.
* **A bucket.** Add and delete of rules in one bucket within one transaction are applied in
  command order. A slot freed by a delete of a rule added in the same transaction can be
  used by the next add at once.
* **A Bloom word.** A lookup read and an update write of one word in the same cycle report
  the tuple positive for that key. Bits set by an add are visible to every key accepted
  after the add's response; bits are cleared only in cleanup.
* **The default table.** A set default changes only the next generation, so keys accepted
  before the commit's flip take the old default and later keys the new one. When one set is
  staged several times in one transaction, the last staged action is the new default.
* **The generation.** Commit flips it at one clock edge. A key accepted in the cycle that
  ends at that edge still has the old generation, and the commit's result counts it.
* **Commands after a commit.** They wait until cleanup has finished, whatever their kind.
* **Reset.** A reset drops every key in flight, every command in the FIFO, every response
  and the open command. Payload written after the reset with no header is discarded and
  sets the framing bit.
