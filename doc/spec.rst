=============================
changzhou-acl specification
=============================

Design
======

changzhou-acl classifies one 310-bit key per clock against a security-group rule set and
returns the highest-ranked matching rule, or the set's default action on a miss. Rules are
grouped into tuples. A tuple is one combination of prefix lengths, and every rule of a tuple
is stored as its masked key in a hash table that is spread over the SRAM banks. A key is
masked with every tuple's mask, hashed, filtered by one Bloom filter per tuple, and then
probed only in the tuples that the filters report as possible. Rules whose masks are not
prefix masks, and tuple rules that found no free slot, sit in a small ternary CAM that is
searched for every key.

The block has one clock (``clk_i``), one active-low asynchronous reset (``rst_ni``) and
three ports: the key stream, the result stream and an AXI4-Lite slave for commands and
registers. The ports are listed in the interface document (see *changzhou-acl interface*).
Every accepted key produces exactly one result, and results leave in acceptance order.

Rule-set changes are made in transactions. Commands stage their changes in the next
generation of the rule set, and a commit makes the whole transaction visible between two
keys. Each key is stamped with the active generation when it is accepted and sees exactly
the rule set of that generation, however long it stays in the engine.

Configuration
=============

All sizes come from one configuration struct, ``cza_pkg::cza_cfg_t``. One build ships. The
tests cover the ranges and the proofs use the proof build.

=======================  ========  ====================  =======
field                    shipped   range                 proof
=======================  ========  ====================  =======
tuples                   32        8 to 32               4
banks                    16        4 to 16               2
rows per bank            512       8, 128, 256, 512      8
CAM entries              64        16 to 64              4
Bloom words per tuple    128       8, 32, 64, 128        8
bank queue depth         8         8                     8
reorder entries          64        64                    64
update interval          16        16                    16
touched records          512       16, 64, 128, 512      16
relocation depth         3         1 to 3                1
default-table sets       4,096     4, 256, 1024, 4096    4
command FIFO words       64        32, 64, 128, 256      32
response FIFO entries    16        4, 8, 16, 32          4
=======================  ========  ====================  =======

The bank count is even. Where the range is a list, only the listed values are supported, and
each of them runs in the top-level tests. Rows per bank cannot exceed 512 and Bloom words
cannot exceed 128, because a bucket row is taken from 9 bits of hash B and a Bloom word from
7 bits of hash A. Field widths in the package are sized for the largest build, and a
smaller build uses the low bits of each field.

Keys, tuples and results
========================

The key is the packed struct ``cza_key_t``. Bit 0 of the packed key is the least
significant bit of the destination port, and bit 309 is the most significant bit of the set
ID.

===========  =====  ===========
field        bits   key bits
===========  =====  ===========
set_id       12     309:298
direction    1      297
family       1      296
src_addr     128    295:168
dst_addr     128    167:40
protocol     8      39:32
src_port     16     31:16
dst_port     16     15:0
===========  =====  ===========

IPv4 addresses are carried in IPv6-mapped form, so every address is 128 bits wide.

A tuple (``cza_tuple_cfg_t``) holds a source prefix length (0 to 128), a destination prefix
length (0 to 128), a source port prefix length (0 to 16), a destination port prefix length
(0 to 16) and a protocol-match flag. Its mask keeps the set ID, direction and family, the
top ``src_len`` bits of the source address, the top ``dst_len`` bits of the destination
address, the top bits of each port given by its prefix length, and the protocol when the
flag is set. A masked key is the key ANDed with the mask. After reset every tuple has all
lengths zero and the flag clear.

The result (``cza_result_t``) holds ``hit``, a 2-bit action (0 allow, 1 deny, 2 log, 3
reserved), a 16-bit priority and a 20-bit rule ID. On a miss, ``hit`` is clear, priority and
rule ID are zero, and the action is the default of the key's set in the key's generation.

Matching rules are ranked by ``{priority, ~rule_id}``: the higher priority wins, and equal
priorities go to the lower rule ID. The same rank applies across slots, banks, tuples and
the CAM. A rule set that holds two matching entries with the same priority and rule ID
returns that rule once, whichever entry supplies it.

A tuple rule matches a key of generation *g* when its entry is valid in *g*, its tuple is
the tuple of the probe, and its stored masked key equals the key masked with that tuple's
mask. A CAM entry matches when it is valid in *g* and ``(key XOR value) AND mask`` is zero.

Hashing
=======

Both hashes are H3 functions over the 310-bit masked key, computed together as one 52-bit
word. Bits 21:0 are hash A, which feeds the Bloom filter, and bits 51:22 are hash B, which
picks the buckets. For a tuple *t* and masked key *k*::

  hash(k, t) = C[t] XOR (XOR over every i with k[i] = 1 of M[i])

``M[i]`` (one 52-bit word for each key bit, i from 0 to 309) and ``C[t]`` (one 52-bit word
for each of 32 tuples) come from splitmix64. Word *n* of the sequence is::

  s    = 0x0123456789abcdef + 0x9e3779b97f4a7c15 * (n + 1)      (mod 2^64)
  z    = (s ^ (s >> 30)) * 0xbf58476d1ce4e5b9                    (mod 2^64)
  z    = (z ^ (z >> 27)) * 0x94d049bb133111eb                    (mod 2^64)
  z    = z ^ (z >> 31)
  w(n) = {z[61:32], z[21:0]}

``M[i] = w(i)`` and ``C[t] = w(310 + t)``. As a check, ``M[0]`` is ``0x55e8e01cfaa9d`` and
``C[0]`` is ``0x2b9ec7af34054``. A build with fewer tuples uses the first constants.

Bloom indexing
--------------

With hash A written as ``a``, the word is ``a[6:0]`` reduced to the word count by keeping
its low bits, and the three bit positions in the 64-bit word are::

  p0 = a[12:7]
  p1 = p0 ^ {a[17:13], 1}
  p2 = p0 ^ {a[21:18], 1, 0}

The three positions are always distinct, because the two offsets are non-zero and differ in
bit 0.

Buckets
-------

The banks are split into a left half (banks 0 to B/2-1) and a right half (banks B/2 to
B-1). With hash B written as ``b`` and H = B/2::

  left bank   = (b[5:0]   * H) >> 6
  left row    = b[14:6]  mod rows
  right bank  = H + ((b[20:15] * H) >> 6)
  right row   = b[29:21] mod rows

The row reduction keeps the low bits, because the row count is a power of two. A slot's
alternate bucket is stored as 12 bits, the bank within the other half (bits 11:9) and the
row (bits 8:0).

Lookup pipeline
===============

================  =======  ==================================================================
unit              stages   work
================  =======  ==================================================================
accept            1        seq tag, generation stamp, in-flight count, default read, CAM launch
mask-and-hash     3        mask with every tuple, H3 of both hashes for every tuple
Bloom prefilter   2        read one word per tuple, test three bits, bucket pair per tuple
dispatcher        1+       fan out probes to the bank queues, one key at a time
entry compare     4        slot RAM read, masked-key compare, running best per key
reorder, resolve  7        wait for the head key, tournament over banks and CAM, output
================  =======  ==================================================================

Acceptance
----------

A key is accepted in a cycle in which ``key_valid_i`` and ``key_ready_o`` are both high.
``key_ready_o`` is driven only by registers. It is high when the initialisation walk has
finished, a reorder entry is free, and fewer than eight keys are between acceptance and the
end of their dispatch (the credit count). The accepted key gets the next reorder index as
its seq and the active generation as its stamp, and the in-flight count of that generation
is incremented. The key is then held in the accept register, from which the default-table
read and the CAM search start and the key enters mask-and-hash.

The segment between acceptance and the dispatcher never stalls. Keys leave the Bloom stage
into the dispatcher's input buffer, which holds the seven keys that the credits allow
besides the one being dispatched, and no more.

Mask-and-hash
-------------

``cza_mask_hash`` applies every tuple's mask to the key and computes the 52-bit hash of each
masked key. It is a fixed three-cycle pipeline with no stall. The tuple masks are taken
from the tuple table, which can change only while the tuple holds no entry.

Bloom prefilter
---------------

``cza_bloom_filter`` holds one 128-word by 64-bit 1R1W array per tuple. For every key it
reads the word picked by hash A in every tuple and reports a tuple as positive when all
three bits are set. It also computes the bucket pair of every tuple from hash B. It is a
fixed two-cycle pipeline with no stall.

The update engine writes the arrays through a masked write port. The filter registers the
write request, so the array is written in the cycle after the request, and every read that
starts two or more cycles after the request sees the write. When a read and a write meet on
the same word of the same tuple in one cycle, the read data of the macro is undefined, so
that tuple is reported positive for that key. A read that starts in the cycle after a
request therefore sees the new bits or reports the tuple positive. A positive can only add
a probe, never lose a rule.

Bank dispatcher
---------------

``cza_bank_dispatch`` sends one probe to each candidate bucket of every positive tuple,
because the entry can sit in either. A probe carries the seq, the generation, the tuple,
the tuple's prefix lengths, the row, the key and a last mark. Each bank has a queue of
eight probes that accepts up to two probes per cycle. The dispatcher works on one key at a
time, in acceptance order, and in every cycle moves up to two of the key's remaining probes
into each bank queue that has room, lower tuples first. A key leaves the dispatcher in the
cycle in which its last probe is queued, so the probes of one key are contiguous in every
bank queue. The last probe of the key in each bank carries the last mark. When the key
leaves, the dispatcher writes its bank mask (the banks that received a probe) to the
reorder entry and sets the entry's dispatched flag, and returns the key's credit. A key
with no positive tuple sends no probe, takes one cycle and writes an empty mask.

Each bank also has an update slot for one update-engine access at a time. A pending update
access is issued ahead of the queue head in the first cycle allowed by the bank's window.
Two update accesses to one bank are always at least 16 cycles apart, so probes keep at least
15 of every 16 cycles of every bank. After reset the window is open, and a waiting access
is issued at most two cycles after its window opens.

Entry compare
-------------

``cza_entry_compare`` is instantiated once per bank. A bank holds 512 rows of two slots.
Slot contents (``cza_slot_t``: masked key, tuple, priority, action, rule ID and alternate
bucket, 365 bits) sit in two single-port RAMs, one per slot, because the macros have no
write mask. The valid bits sit in a flop array beside them, two per slot, one for each
generation (bit *g* is the slot's validity in generation *g*). A slot is free when both
bits are clear. Reset clears every valid bit.

A probe reads both slots of its row and both slots' valid bits. A slot matches when its
valid bit for the probe's generation is set, its tuple equals the probe's tuple and its
stored key equals the probe key masked with the probe's prefix lengths. The bank keeps a
running best of the matches of the current key, by rank, and on the key's last probe pushes
one ``cza_bank_result_t`` (seq and best result, a miss when nothing matched) into its
in-order result FIFO. The bank's room signal in cycle t lets the dispatcher take one probe
from the queue in cycle t, which reaches the bank in cycle t+1, so room counts that probe
in flight as well as every result that the bank's pipeline can still produce. Update
accesses need no room, because they produce no result.

An update access takes the bank for one cycle and answers with one ``cza_bank_rsp_t``. The
accesses are these.

=============  ==========================================================================
access         effect and response
=============  ==========================================================================
search         reads both slots of the row; answers both slots' valid bits and alternate
               buckets, and for each slot whether its tuple, stored key and rule ID equal
               the request's
read           answers the contents and both slots' valid bits
write          writes one slot's contents and its two valid bits in one access
valid write    writes one slot's two valid bits, leaving the contents
settle         sets the slot's bit of generation ``!g`` to its bit of generation ``g``,
               where ``g`` is the request's generation field
=============  ==========================================================================

Every response carries the row's valid bits as they were before the access. The match
flags and alternates are defined only for search, and the contents only for read.

A valid write never sets a bit of a slot whose contents the same command did not write.
Settle is used only by cleanup. Because probes and update accesses of a bank pass through
one port in order, a probe issued after an access sees its effect and a probe issued
before it does not.

Reorder and resolve
-------------------

``cza_reorder_resolve`` holds one entry per key in flight, indexed by seq and allocated in
acceptance order. An entry holds the key's generation, its default action, its CAM result,
the dispatched flag and the bank mask. The head key is complete when its default and CAM
result have arrived, its dispatched flag is set, and every bank in its mask has a result at
the head of its result FIFO. The dispatched flag is what prevents a key with a late mask
from leaving with only its CAM result. A complete head key pops those bank FIFOs and enters
a pipelined tournament over the bank results and the CAM result, one compare level per
stage, which takes 2 + ceil(log2(banks + 1)) cycles from the bank FIFO heads to the output
(7 in the shipped build). Only candidates with ``hit`` set compete, whatever the other
fields of a miss hold. A miss takes the default. Results wait in an output buffer under
backpressure, and the head is completed only while the buffer has room for every result in
the tournament, so the whole pipeline fills behind a stalled output.

Overflow CAM
------------

``cza_overflow_cam`` holds the CAM entries (``cza_cam_entry_t``: value, mask, priority,
action, rule ID) and two generation valid bits per entry in flops. Every accepted key is
searched with its generation, the best match is chosen by a pipelined max tree, and the
result is written into the key's reorder entry 2 + log2(CAM entries) cycles after the
accept register (8 in the shipped build). Contents are written only into a free entry, and
an entry that keys can see is freed only after its generation has drained, so a search never
sees an entry change under it. Entries are written by the update engine. An entry is free
when both its valid bits are clear. An entry added and deleted in one transaction is free at
once, because no key can see it.

Default table
-------------

The default action of every set and generation sits in two 1R1W arrays of 128 words by 64
bits, one per generation. Set *s* is bits ``2*(s mod 32)+1 : 2*(s mod 32)`` of word
``s / 32`` (with fewer sets the set ID is reduced to its low bits). Acceptance reads the
array of the key's generation. Staging writes only the array of the next generation, and
cleanup writes only the array of the generation that has become inactive, so a read and a
write never meet on one array while keys of that generation are in flight.

Update engine
=============

Command path
------------

Software writes each command as a header word to ``CMD_HEADER`` followed by its payload
words to ``CMD_DATA``. Both go into one command FIFO of 32-bit words, in which each word
carries a header mark. The bus is never held. A write to a full command FIFO completes
with SLVERR, is dropped and sets the sticky overflow bit. After such a dropped write, every
later ``CMD_DATA`` write is dropped the same way until a ``CMD_HEADER`` write is accepted,
because the dropped words leave the open command short and later payload would otherwise
complete it. ``CMD_FREE`` shows the free words, so software can pace itself.

The parser at the FIFO output checks framing at the header marks. A payload word with no
open command is discarded and sets the sticky framing bit. A header that arrives before the
open command has all its payload words aborts the open command, which answers ABORTED. A
header whose length is more than 22 words is framed by that length, but only the first 22
words are kept and the command answers BAD_LENGTH. A complete command goes to the command
processor as ``cza_cmd_t``.

The processor executes commands one at a time, in order, and every command produces
exactly one response, in command order, in the response FIFO. A full response FIFO stops
only the processor. Software reads ``RSP_HEAD`` to see the oldest response and reads
``RSP_RESULT`` to take its result word and pop it.

Commands are checked in this order: framing (ABORTED), opcode, length (an over-long header
included), arguments, then state (transaction full, tuple busy, not found, full). A command
that fails a check changes nothing. Add does not look for a duplicate of the rule it places.

Add
---

Add places a tuple rule. The key is masked with the tuple's mask, and the engine's own
hash unit computes hash A and hash B with the same function as the lookup path. The engine
searches both candidate buckets and places the rule in a free slot of the bucket with more
free slots, the left bucket on a tie and slot 0 before slot 1. It writes the slot's contents
and valid bits ``{current 0, next 1}`` in one write access, increments the three
counting-Bloom counters of the rule's word, sets the three Bloom bits and appends an add
record. The response gives the location.

When both buckets are full, the engine searches breadth first, to the relocation depth, for
a chain of resident entries, each moving to its own alternate bucket, that ends in a free
slot. Only entries valid in both generations are moved. The search reads only search
responses, because every slot stores its alternate bucket. A chain is fully found before
anything moves, so a failed search changes nothing. The chain is then run from its far end.
Each step reads the resident's contents, writes a copy into the free slot of its alternate
bucket with both valid bits set, waits until every key accepted before that write completed
has left the engine (the drain barrier), and then frees the original slot by overwriting it
with the next step's entry. The last step writes the new rule into the slot that the first
resident left. Relocations keep the Bloom and counter state, and need no touched record.
The chain taken is one of the shortest. Which of them, and which free slot ends it, is not
specified.

When no chain exists within the depth, the rule goes to the lowest free CAM entry with its
tuple mask, staged in the next generation with an add record. Such a rule sets no Bloom bit
and no counter, because the CAM is searched for every key, but it counts as an entry of its
tuple. When the CAM is also full, the command answers FULL and changes nothing.

Relocation moves only committed entries, so inside one transaction the rules added by that
transaction can fill buckets that no chain can then empty. Software that loads a large rule
set commits it in parts (the touched list bounds a transaction at 512 records anyway).

Add ternary
-----------

Add ternary writes value, mask, priority, action and rule ID into the lowest free CAM entry
with valid bits ``{current 0, next 1}``, appends a CAM add record and answers the index. A
full CAM answers FULL.

Delete
------

Delete finds a tuple rule by tuple, masked key and rule ID. It searches both candidate
buckets, takes the first slot (left bucket first, slot 0 first) that matches and is valid
in the next generation, clears its next-generation bit with a valid write and appends a
delete record holding the tuple, hash A and location. An entry valid in both generations
becomes valid in the current one only and stays occupied until cleanup. An entry added in
the same transaction becomes free at once and can be reused, because no key can see it. No
counter is decremented before cleanup. When neither bucket holds the rule, the CAM entries
that hold tuple rules of that tuple are searched for it in index order, one per cycle, and
the lowest matching entry is taken. A rule that is not found answers NOT_FOUND. Delete
ternary clears the next bit of the CAM entry at the given index when its rule ID matches,
and answers NOT_FOUND otherwise.

Set tuple and set default
-------------------------

Set tuple writes a tuple's prefix lengths and protocol flag. It answers TUPLE_BUSY while the
tuple holds any entry, including entries that wait for cleanup.

Set default writes the staged action into the next generation's field of the default table
and appends a default record holding the set ID and the action.

Commit and cleanup
------------------

Commit waits until every access of the earlier commands has completed, then flips the
active generation at a clock edge. Keys accepted before that edge carry the old generation
and keys accepted after it the new one. The response gives the number of keys accepted
since reset before the edge, modulo 2^32.

Cleanup starts after the flip and waits until the in-flight count of the old generation is
zero. It then walks the touched list in record order.

* An add record settles its slot or CAM entry, so both of its bits equal its bit of the new
  generation.
* A delete record settles its slot or CAM entry. A delete record of a table slot also
  decrements the three counters named by the record once and clears every Bloom bit whose
  counter reaches zero. A delete record of a CAM entry decrements nothing.
* A default record writes its action into the field of the now inactive generation only.
  The active field already holds the last action staged in the transaction, so writing it
  again could put back a superseded action.

The protocol of this section is model-checked (see *Update protocol model*).
Counters are decremented by record kind and never from a slot's current bits, because a
slot can be freed, reused and deleted again within one transaction. Every command that
arrives after a commit, a second commit included, waits until cleanup has finished.

Add, add ternary, delete, delete ternary and set default each append one record. A command
that would need more touched records than remain answers TRANSACTION_FULL and changes
nothing. The touched list empties at the end of cleanup.

Counting Bloom shadow
---------------------

Every Bloom bit has a 4-bit counter in a single-port RAM owned by the update engine, one
256-bit word of 64 counters per Bloom word. Counters saturate at 15, and a saturated
counter is never decremented, so its bit stays set. That can only add false positives. The
shadow runs one read-modify-write at a time, so an operation never reads a word that an
earlier one has yet to write, which would lose a decrement.

In-flight counts and the drain barrier
--------------------------------------

The engine counts keys per generation from acceptance to the cycle in which their result is
taken at the output. At most 72 keys are in flight: the 64 reorder entries and the eight
results that the output buffer holds after their entries are freed. The count goes up in the
cycle in which the key is stamped, so cleanup's test for zero also covers a key accepted in
the cycle of the flip. It also counts accepted and emitted keys, and the drain barrier of a
relocation waits until the emitted count reaches the accepted count recorded when the copy's
write response arrived.

Reset and initialisation
========================

The block has one clock domain and one reset. An asserted ``rst_ni`` clears all control
state at once: every key in flight is dropped without a result, every queue and FIFO is
emptied, every slot and CAM valid bit is cleared, the tuple table is cleared, the
generation returns to zero and any command in progress is abandoned. ``rst_ni`` is
synchronised internally for its release, and no port accepts a transfer while the logic
behind it is in reset, because every ready output is a register cleared by reset.

RAM contents survive reset, so an initialisation walk then clears the Bloom arrays and the
counting-Bloom shadow, and writes deny into every default-table field. It writes one word of
each Bloom array, one counter word of each tuple and one default-table word per cycle, so it
takes as many cycles as the larger of the Bloom word count and the two generations' default
words together (256 in the shipped build). ``STATE`` shows the steps done. ``key_ready_o``
stays low and the command processor stays idle until the walk has finished. The AXI4-Lite
readies rise at the third rising edge of ``clk_i`` after ``rst_ni`` is released, and
commands written during the walk wait in the command FIFO.

Latency
=======

With the output ready, the latency of a key is the front pipeline, the bank work queued
ahead of it, and the back pipeline. The bank work is bounded per bank by the probe in
service, the queue ahead of it, the probes of the keys between acceptance and the
dispatcher, and the key's own probes, stretched by 16/15 for update accesses::

  L <= D_front + ceil(16/15 * (Q + 1 + K * P)) + D_back

Here ``Q`` is the queue depth (8), ``K`` the credit count (8, the key itself and the seven
that can be ahead of it before the dispatcher), ``P`` the largest number of probes that one
key can send to one bank, ``D_front`` the cycles from acceptance to the dispatcher (7) and
``D_back`` the cycles from the bank queue head to the result (12 at most). At the proof size
each key sends at most four probes to a bank, so ``L <= 7 + 44 + 12 = 63``, which is why the
pre-dispatch segment holds no extra entries. At the shipped size a key can send up to 32
probes to one bank, so the 64-cycle bound holds for the line-rate load, where it is
measured, and not for every adversarial key stream.

Counts and figures
==================

A false-positive probe is a bucket read caused by a Bloom positive in a tuple that holds no
entry matching the key, and both bucket reads of such a positive count. The read that a true
hit makes of the bucket that does not hold its entry is counted as its own figure. Each bank
reports whether a probe found a matching entry, and the counters take the matched probes as
the extra reads of true hits and the unmatched probes less the matched ones as the
false-positive probes, which is exact when no tuple holds an entry matching the key in both
of its buckets.
