# changzhou-acl

changzhou-acl is a security-group lookup engine for a SmartNIC ASIC, written in
SystemVerilog. It classifies one 310-bit key per clock by tuple space search over up to 32
masked-tuple hash tables in 16 SRAM banks, with a blocked Bloom prefilter per tuple and a
64-entry ternary overflow CAM. Rule-set changes are staged over AXI4-Lite and committed
hitlessly in two phases.

This is release 1.0, and the `VERSION` register reads 0x00010000. The release has every
feature listed below. Its measured figures are in the table that follows, and the targets
it misses, with the layouts that did not finish, are listed under known issues.

The repository also holds a companion block that is still being built, the
connection-tracking flow table (`cza_ct_top`), described in its own section below. It is
usable alone and shares only the primitives with the lookup engine, which it does not
change.

```
                 key (valid/ready)
                        |
                 accept: seq, generation, credits
          +-------------+--------------+----------------+
          |             |              |                |
   default table   mask-and-hash   overflow CAM     reorder entry
   (per generation)  (3 stages)    (64 ternary,     (64, by seq)
          |             |           max tree)           |
          |      Bloom prefilter        |               |
          |      (128x64 per tuple)     |               |
          |             |               |               |
          |      bank dispatcher -------+---------------+ bank mask
          |      (8-deep queue per bank, update slot)   |
          |             |                               |
          |      entry compare x16 (512 rows x 2 slots, |
          |      generation valid bits) -> result FIFOs |
          |             |                               |
          +-------> reorder and resolve (tournament) ---+
                        |
                 result (valid/ready)

   AXI4-Lite -> command FIFO -> parser -> command processor -> table update -> bank update slots
                response FIFO <-          (CAM, generations,   (hashing, placement,  Bloom and counters,
                registers                  commit, cleanup)     relocation)          CAM, default table
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design; `rtl/cza_acl.f` lists it in compile order, `cza_acl_top` is the top |
| `rtl/pkg/` | `cza_pkg`: configuration struct, structs, codes, H3 generator |
| `rtl/prim/` | RAM wrappers with simulation models and ASAP7 macro mapping, FIFO, reset synchronizer |
| `rtl/ct/` | the connection-tracking flow table; `rtl/ct/cza_ct.f` lists it, `cza_ct_top` is its top |
| `sw/cza_acl_regs.h`, `sw/cza_ct_regs.h` | register headers for software |
| `dv/` | reference model, testbenches, tests, cover points, mutants, Murphi models, proof harnesses, gate-level checks |
| `dv/ct/` | the flow table's reference model, testbenches, tests, mutants and Murphi model |
| `doc/` | specification, interface, verification, design review, update protocol model, and the flow table's `ct_spec.rst`, `ct_interface.rst` and `ct_verification.rst` |
| `syn/` | elaboration script, flow configuration, SDC and report scripts |

The behaviour is specified in `doc/spec.rst`, everything seen at the ports and registers in
`doc/interface.rst`, and the cover points and directed tests in `doc/verification.rst`.

## Features

Each of these runs in the top-level tests of `make test` at the shipped build unless noted.

- Key and result streams with valid/ready, results in key order under backpressure.
- Mask-and-hash, Bloom prefilter with the read/write collision rule, bank dispatcher with
  credit-limited queues and update windows, entry compare, reorder and resolve with the
  dispatched flag, overflow CAM search, default table per generation.
- AXI4-Lite command port that never holds the bus: SLVERR and a sticky bit on a full
  command FIFO, write dropping until the next header, framing with ABORTED and a sticky bit.
- Commands: add (d-left placement, relocation to depth three of committed entries, CAM
  overflow), add ternary, delete, delete ternary, set tuple, set default, commit, status.
- Two-phase commit: staging in the next generation, commit between two keys with its key
  count, cleanup after the old generation drains, counting-Bloom shadow with saturating
  4-bit counters, touched list of 512 records.
- Initialisation walk after reset; reset in mid-traffic and in mid-cleanup.
- Status registers: identification, version, configuration, state, FIFO levels, occupancy
  and nine event counters.
- Every configuration value of the specification's table runs in the top-level tests,
  relocation depths 1, 2 and 3 included. A configuration past the limits of that table
  stops elaboration.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| throughput, 32 tuples, 12,288 rules, 60% hits, output ready | at least 0.95 keys/clock | 1.000 keys/clock | `make test` (`line_rate`, `+RULES=12288`) |
| worst latency, same load | at most 64 cycles | 21 cycles | `make test` (`line_rate`, `+RULES=12288`) |
| throughput during a 256-command transaction | at least 0.90 keys/clock | 1.000 keys/clock | `make test` (`hitless_update`) |
| worst latency, worst-case stream at the proof size | at most 64 cycles | 47 cycles | `make test` (`worst_latency`, 4/2/4) |
| false-positive probes, 512 entries in one tuple | at most 2% | 1.57% (extra reads of true hits counted apart) | `make test` (`prefilter`) |
| rules placed before the first FULL, random rules | 16,384 | 14,179 (CAM full) | `make test` (`capacity`) |
| throughput at the range ends and middle (8/4/16, 32/4/16, 8/16/64, 24/12/32, 512 rules) | at least 0.95 keys/clock | 1.000 keys/clock, 19 to 21 cycles | `make test` (`line_rate`, `+RULES=512`) |
| RTL line coverage, all tests | at least 90% | 99.9% (1,543 of 1,544), every file at least 99.3% | `make coverage` |
| RTL branch coverage, all tests | at least 90% | 98.9% (627 of 634), every file at least 93.3% | `make coverage` |
| test plan cover points | every point hit | 38 of 38 | `make coverage` |
| mutants | every row killed, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| lint (Verilator -Wall, slang), shipped build, range ends, middle and proof build | clean | clean | `make lint` |
| elaboration (latch, loop, undriven, multiple drivers, reset values) | none | none | `make elab` |
| probe generation, exactly once in order, 64-cycle latency (proof size) | proved | bounded proofs, depths 24, 30 and 75 (the latency bound checked from step 64, before which no key can be older) | `make formal` |
| Bloom no-negative property | proved | counters and filter proved by k-induction (k=3) against the live-entry contract, at the proof and shipped builds; the update engine's side bounded at depth 15, not decided | `make formal` (`bloom_datapath`, `bloom_datapath_shipped`, `bloom`) |
| Murphi models of the update protocol | no error | no error, 3.1 million and 71,000 states (not rerun) | `make model` |
| full design, ASAP7, 575 MHz, slow corner, before placement | no negative slack | worst slack +60.1 ps, total 0; 1,413,034 cells, 196 macros (162 fakeram7_256x256, 34 fakeregfile_128x64), 656,293 um2 | `make synth` |
| gate-level `line_rate` (+RULES=64) on the synthesized 4/2/4 netlist | pass | pass, 1.000 keys/clock, 17 cycles | `make gate-sim` |
| synthesized 4/2/4 netlist from X through reset | every control output known | known in all 1,000 cycles after reset | `make gate-reset` |
| unit layouts at 575 MHz, WC and BC (table below) | routed, no DRC violation, no negative setup or hold slack | 14 units and pieces met, three not finished | `make pnr` |

The three bounded proofs replace the update engine's outputs with free values, so they hold
for any command sequence. The latency proof assumes the output always ready and keys every
cycle, and follows one key that a free input picks at its acceptance. At depth 75 only keys
accepted in about the first ten cycles reach an age of 64. The Bloom
datapath proof and its contract are described in the verification document, *Bloom
prefilter proof*.

## Connection-tracking flow table

The connection-tracking flow table (`cza_ct_top`) is the first companion block. It follows
TCP, UDP, ICMP and other connections in a table of 16,384 entries: one request per clock
carries a packet's zone, addresses, ports and TCP flags, and the block finds its
connection, moves its TCP state, creates it when the request asks for it, and ages idle
connections out with a timeout per state. It is usable alone, with its own file list
(`rtl/ct/cza_ct.f`), configuration struct (`cza_ct_cfg_t` in `rtl/ct/cza_ct_pkg.sv`),
register header (`sw/cza_ct_regs.h`) and documents (`doc/ct_spec.rst`,
`doc/ct_interface.rst`, `doc/ct_verification.rst`). It shares only the RAM wrappers, the
FIFO and the reset synchronizer with the lookup engine. The block is not released yet,
and the `VERSION` register reads 0x00000001, because most of its units have no layout and
its latency bound is proved only in parts (see its known issues).

```
   request (valid/ready)
       |
   key intake: canonical endpoint order, orientation, sequence number, credits (2 stages)
       |
   keyed H3 hash over the 313-bit key: bank, row in way 0, row in way 1 (2 stages)
       |
   dispatcher: 8-deep queue per bank, sequence FIFO, maintenance slot per bank
       |
   bank engine x8: two single-port way RAMs of 256 rows x 4 slots, compare of 8 slots,
       |           TCP state, creation, two-step relocation, aging scan, commands
       +--> event buffer per bank --> event FIFO --> event (valid/ready)
       |
   in-order resolve: result FIFO per bank, selected in acceptance order
       |
   result (valid/ready)

   AXI4-Lite --> command FIFO --> parser --> command processor --> bank maintenance slots
                 response FIFO <--            registers, tick, timeouts, hash matrix
```

### Features

Each of these runs in the block's top-level tests of `make test` at the shipped build
unless noted.

- Request, result and event streams with valid/ready and backpressure, results in
  acceptance order, and each bank's events in operation order.
- Canonical key, so both directions of a connection find one entry, with the direction of
  each packet from the creating packet's orientation.
- Keyed H3 hash with the matrix in registers, written only while the block is disabled,
  empty and idle (SLVERR otherwise).
- Bank engine: same-key packets at one per clock without RAM reads, creation into the
  emptier bucket, relocation in one, two or three steps from has-room flags, walk tests on moved
  entries, table full leaving the table unchanged.
- TCP state table of the specification in both directions, invalid packets, loose pickup,
  UNREPLIED and REPLIED for other protocols.
- Aging: tick prescaler, 16 timeout classes, a scan pass per tick through the maintenance
  slots, expiry with events.
- Events: creation and expiry, enables and drop counters per kind, sticky bits.
- Commands over AXI4-Lite that never hold the bus: insert, delete, lookup, read by handle,
  set mark, flush of the table or one zone, with the lookup engine's framing and error
  rules and multi-word responses. Entries created behind a running flush are kept.
- Registers: identification, configuration, control, state, tick, timeouts, matrix,
  occupancy, FIFO levels, sticky bits and twelve counters.
- Initialisation walk after reset, reset in mid-traffic, mid-command, mid-flush and
  mid-relocation, each at random points.
- Ranges: 4 and 16 banks, 64 and 512 rows, an event FIFO of 16 entries.

### Measured results

| figure | target | measured | make target |
|---|---|---|---|
| established flows, 12,288 connections, both directions, output ready | at least 0.95 results/clock, at most 64 cycles | 0.999 results/clock, 16 cycles | `make test` (`established`) |
| one TCP flow at line rate with the scan expiring its bank and a command every 256 cycles | at least 0.95 results/clock | 0.993 results/clock at the shipped build and its minimum tick period; 0.992 results/clock at 4 banks and 64 rows | `make test` (`line_rate_aging`) |
| connection setup, 12,288 connections by SYN, SYN-ACK and ACK | at least 0.95 results/clock, no failed creation | 0.999 results/clock, none failed | `make test` (`setup`) |
| capacity, random keys to 85% | no failed creation | none failed (13,926 creations); churn in the same test 0.075% (3 of 4,000) | `make test` (`capacity`) |
| churn at 90% occupancy, 40,000 creations on each of three seeds | fewer than 0.1% of creations fail | 0% (none failed) on each seed, with the three-step relocation; 0.055%, 0.233% and 0.087% with two steps | `make ct-churn` |
| aging, 120 idle entries in six classes | expiry after the timeout and within two ticks of it | every entry expired with its event, 0.342 to 0.996 tick periods after its timeout, at the shipped build and its minimum tick period; also at 4 banks and 64 rows | `make test` (`aging`) |
| mass expiry, event port ready | no event lost | 1,433 of 1,433 | `make test` (`mass_expiry`) |
| tests | all pass | 56 top-level lines and 18 unit-bench lines pass | `make test` |
| RTL line coverage of `rtl/ct/` | at least 90% | 100% (1,580 of 1,580) | `make coverage` |
| RTL branch coverage of `rtl/ct/` | at least 90% | 100% (625 of 625), five exclusions with reasons | `make coverage` |
| cover points of the verification document | every point hit | 93 of 93 | `make coverage` |
| proofs at 2 banks, 4 rows and an event FIFO of 4 | proved | bounded checks: results in order at depth 24, no event drop with the port ready at depth 26, no lost update at depth 9, occupancy at depth 12, one slot per key at depth 12, none reaching a relocation; unbounded by k-induction: the oldest request at a bank queue head issues within 216 cycles (k=14), the dispatcher's buffer head waits less than its queue head (k=3), the resolve drains in order with the port ready (k=2); the bank's longest gap, 31 cycles, is reached by a cover at depth 40 | `make formal` |
| worst-case result latency with the result port ready | within the specification's bound (2,846 cycles at the shipped build, 7,229 while a command runs) | never exceeded in any test; `worst_latency` keeps one bank busy with three-step relocations, inserts in every maintenance slot, a zone flush and a scan pass, and reaches 927 cycles while a command runs and 518 without one, at the shipped build and at 64 rows | `make test` (`worst_latency`, and the bound assertion in every run) |
| mutants | every row killed or proved equivalent, at most two waived | 26 killed, 4 proved equivalent (M07 and M26 with eqy, M05 and M18 with a SymbiYosys miter of their unit), none waived; every unit in CI | `make mutants` |
| `cza_ct_bank`, ASAP7, 575 MHz, slow corner, before placement | no negative slack | worst slack +34.4 ps, total 0; 219,117 cells, 12 macros (fakeram7_256x256), 58,619.5 um2 | `make synth DESIGN_NAME=cza_ct_bank` |
| `cza_ct_top`, same | no negative slack | worst slack +42.9 ps, total 0; 2,052,206 cells, 96 macros, 524,192 um2, before the three-step relocation and the event FIFO's macros (not rerun) | `make synth DESIGN_NAME=cza_ct_top` |
| `cza_ct_event_fifo`, same | no negative slack | worst slack +984.1 ps; 5,497 cells and 6 macros (fakeregfile_128x64), against 165,700 cells in flip-flops before | `make synth DESIGN_NAME=cza_ct_event_fifo` |
| `cza_ct_packet_queue`, same | no negative slack | worst slack +1,056.4 ps; 14,519 cells, 2,210.5 um2 | `make synth DESIGN_NAME=cza_ct_packet_queue` |
| `cza_ct_cmd_fifo`, same | no negative slack | worst slack +934.2 ps; 11,702 cells, 1,597.7 um2 | `make synth DESIGN_NAME=cza_ct_cmd_fifo` |
| lint (Verilator -Wall, slang), shipped build and four ranges | clean | clean | `make lint` |
| elaboration | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Murphi model of the bank pipeline, seven geometries with the three-step relocation | no error | no error, largest 1,014,313 states | `make model` |
| netlist of 2 banks, 64 rows, an event FIFO of 16, `established` against the model | pass | pass, 0.998 results/clock, 25 cycles at most, on a netlist of an earlier commit without the three-step relocation | `make ct-gate-sim` |
| the same build's netlist (640,052 cells) from X through reset, in Icarus | every control output known and quiet until the walk ends | known and quiet in all 1,000 cycles, payloads known whenever valid, ready 68 cycles after reset | `make ct-gate-reset` |

The top-level run used two or three cores on a machine loaded by tests and proofs and took
63 minutes, 58 of them in Yosys. The latest bank run used two cores beside a layout run and
took 9 minutes. Five paths that were long for one cycle are reported by name in
`syn/ct_paths.tcl`, which fails when one of its patterns or paths no longer matches. In the
latest bank run every one has positive slack: relocation start to issue and on to the way
RAM enables (+612.3 ps) and to the queue pop (+542.8 ps), the issue stage from its packet
input to the RAM enables (+510.9 ps), the update stage to the write enable (+312.3 ps) and
into the write-back rows (+318.6 ps), and the compare stage (+1,035.1 ps). The aging path of
the script, through the expiry test, ends in the write-back rows (+431.3 ps), and the same
test into the event batch, traced on its own, has +541.6 ps. Three
earlier changes got there, none of them to the pipeline: the issue stage checks the hazards
of each kind of candidate on its own and chooses last, so the RAM addresses and the has-room
flags no longer wait for the choice (worst slack -630.3 to -35.7 ps); every scan row pair
loads the expiry batch, so the expiry test no longer drives its load enables; and the update
stage selects and writes slots with one-hot selects, which cut it from 70,273 to 22,240
cells before technology mapping and the whole bank from 165,900. That last change is also
why the earlier top-level run spent so long in ABC. The three-step relocation then grew the
relocation unit from 48,491 to 79,419 cells and missed timing by 45.3 ps from the way RAM
data to the occupancy register, so the relocation's outcome now selects among occupancy sums
formed without it, with no change of cycle. Cutting the relocation into pieces for layout
first gave -67.0 ps from the relocation's way register through the 377-bit entry select and
expiry test into the bank's event queue, because each piece is mapped on its own. The
relocation now tests every slot it reads before the path picks its entry, and the bank run
has +34.4 ps on a path from the tick input through the same test into the event queue.

### Layout

The flow table's units are laid out with the same flow, `syn/config.mk` and
`syn/constraints.sdc` as the lookup engine's (`make pnr DESIGN_NAME=<unit>`), one after
another on eight cores beside other jobs. The bank engine (218,802 cells) is a wrapper of
pieces, each a module that can be laid out alone: the read and compare stage with the twelve
way RAM macros (`cza_ct_bank_read`), the row forwarding of one way (`cza_ct_bank_forward`,
one instance per way), the pipeline registers (`cza_ct_bank_stages`), the retirement
(`cza_ct_bank_retire`), and the issue, has-room, update, relocation and event units. The
relocation is in turn a wrapper of its probe search (`cza_ct_relocate_search`), step control
(`cza_ct_relocate_steps`), resident move (`cza_ct_relocate_resident`), second and third
levels (`cza_ct_relocate_levels`) and the far rows of one way (`cza_ct_relocate_far`), and
the registers hold the hash matrix in two slices of its output bits (`cza_ct_hash_matrix`,
20,872 cells each) beside the control registers (`cza_ct_control_regs`). The dispatcher's
input buffer and every bank queue are one module (`cza_ct_packet_queue`, 14,519 cells and
768 port bits at the shipped depth of 8), and so is the front end's command FIFO
(`cza_ct_cmd_fifo`, 11,702 cells). The dispatcher and the event path are built with two
banks (`cza_ct_cfg` in `syn/config.mk`).

| unit | build | cells | setup WC / BC (ps) | hold WC / BC (ps) | result |
|---|---|---|---|---|---|
| `cza_ct_aging` | shipped | 1,065 | +962.8 / +1,195.5 | +24.3 / +31.9 | met |
| `cza_ct_cmd_parser` | shipped | 1,958 | +816.1 / +953.5 | +90.4 / +36.0 | met |
| `cza_ct_counters` | shipped | 3,037 | +1,096.4 / +1,302.4 | +24.5 / +25.8 | met |
| `cza_ct_cmd_flush` | shipped | 2,822 | +311.3 / +907.1 | +77.5 / +38.9 | met |
| `cza_ct_bank_stages` | piece of the bank, shipped | 11,136 | +438.5 / +675.7 | +36.5 / +28.3 | met |
| `cza_ct_bank_retire` | piece of the bank, shipped | 3,976 | +488.2 / +970.3 | +23.6 / +29.3 | met |
| `cza_ct_room_flags` | piece of the bank, shipped | 3,840 | +939.0 / +1,167.4 | +98.3 / +34.4 | met |
| `cza_ct_relocate_steps` | piece of the relocation, shipped | 4,853 | +321.6 / +676.4 | +59.9 / +31.4 | met |
| `cza_ct_bank_issue` | piece of the bank, shipped | 5,594 | +10.9 / +552.9 | +88.2 / +54.2 | met |
| `cza_ct_intake` | shipped | 4,228 | +750.6 / +912.1 | +52.8 / +35.6 | met |
| `cza_ct_axil` | shipped | 565 | +1,077.4 / +1,244.5 | +43.1 / +32.8 | met |
| `cza_ct_cmd_decode` | piece of the command processor, shipped, no flip-flops | 327 | +574.0 / +820.6 | +20.0 / +20.0 | met |
| `cza_ct_tcp` | TCP table of the update stage, no flip-flops | 164 | +604.8 / +842.8 | +92.9 / +53.3 | met |
| `cza_ct_maint_slot` | one bank's maintenance slot of the dispatcher | 50 | +950.6 / +998.6 | +83.0 / +52.3 | met |
| `cza_ct_sum_tree` | the counters' instance, 8 one-bit values | 66 | +1,230.8 / +1,312.7 | +67.4 / +34.4 | met |
Every met run ended with every net routed and no router DRC violation.

### Known issues

- Most of the flow table's units have no layout yet: the bank's read stage with its way
  RAMs, its row forwarding, update and event units, four of the relocation's five pieces,
  the keyed hash, the in-order resolve, the event path and event FIFO, the command
  processor, the response FIFO, the control registers, the matrix slice, the dispatcher's
  packet queue and the command FIFO. Each is below 40,000 cells at the build that
  `syn/config.mk` gives it, and they wait in the layout queue behind the lookup engine's
  runs. The dispatcher (43,648 cells with two banks) and the command front end are wrappers
  of such pieces, and the logic that joins them has no layout of its own. The command
  processor's key hash is placed in the top, which leaves the processor 7,567 port bits on
  15,252 cells (`make synth DESIGN_NAME=cza_ct_cmd_proc`), and its core is set to 4 percent
  like the lookup's bank channel, whose routing of 7,590 port bits at that size peaked at
  about 22 GB.
- The bank's update unit synthesized alone misses 575 MHz by 15.7 ps before placement
  (`make synth DESIGN_NAME=cza_ct_bank_update`), on a path from its rows input through the
  TCP table to its write enable that runs from port to port, because the unit run charges
  350 ps at each port. In the bank the same path is timed from the registers that drive it.
- The model explains a three-step relocation that removes its third-level entry (for a
  running zone flush or past its timeout) equally by a two-step path taken after the flush or
  the scan had removed the entry, which gives the same results, events and table. Only the
  cover points `relocation_flushes_third` and `relocation_expires_third` show that the
  design removed the entry on the move (`three_step_walks`, three times each).
- Four cover points are still hit once or twice, each by a single command or packet whose
  outcome does not depend on timing: insert answering FULL, an invalid ACK with loose pickup
  off, and delete and set mark answering NOT_FOUND.
- The bounded proofs are shallow. One more cycle doubles or triples a task's solver time,
  so the depths (9 to 26) are the largest that keep those tasks near 700 CPU seconds. No
  bounded task reaches a relocation, the no-lost-update task misses forwarding from two
  ahead, and the event task cannot fill a bank's buffer. The same properties also run as
  bound assertions in every simulation.
- The specification's result latency bound (755 cycles at the proof size, 2,055 while a
  command runs) is not proved. Three lemmas are proved by k-induction: once the oldest
  request in flight heads its bank queue it issues within 216 cycles, the dispatcher passes
  it on without waiting, and the resolve returns its result two cycles after the bank. With
  two argued steps (a 6-cycle front path and at most 63 cycles from issue to bank result)
  they bound the latency by 4,592 cycles at the proof size, with or without commands. The
  bank lemma's harness keeps two address bits of each key and frees the table contents,
  which the verification document argues and no proof checks. The specification's tighter
  figures also rest on two argued steps (requests of other banks run in parallel, and a
  request meets only its own bank's maintenance), and `latency_bound_a` checks them in
  every simulation.
- The miter proofs of M05 and M18 fold the logic that both designs share, so each register
  without reset takes one power-up value on both sides, and they depend on signal names.
  M05 also relies on the bank loading the relocation's far rows only with `far_load_o`,
  which the proof does not check, and it runs at bank index 0 only.
- The netlist traffic test (`make ct-gate-sim`) passed on the netlist of an earlier commit,
  before the three-step relocation, the bank's split and the event FIFO's macros. The reset
  check (`make ct-gate-reset`) passed on a netlist with the three-step relocation, before the
  bank's retirement change and the split of the relocation and the registers into pieces.
  On the current design `make ct-gate-synth` gives 624,895 cells in 25 minutes, but the
  Verilator build of the traffic test was still in its front end after 12 minutes at 15.5 GB
  and rising, beside a layout run, and was stopped. Neither check has passed on the current
  design, and the build needs the machine to itself or a smaller netlist.
- `cza_ct_top` was not synthesized again after the three-step relocation (about 31,000 more
  cells per bank) and the event FIFO's move onto macros (about 160,000 fewer cells).
- The maintenance slot's limit of two RAM cycles is not met by an insert command that
  relocates, which runs its whole relocation, up to seven more RAM cycles, inside its slot.
- A single flow whose own key is hit by a command in every maintenance slot runs at 0.895
  results per clock in the bank unit bench, below the packets' share of 31/32, because a
  command breaks the flow's same-key chain and the next packet waits for the write-back.
  With a command every 256 cycles the flow keeps 0.992 results/clock (`line_rate_aging`).
- At the proof size (an event FIFO of 4 entries) the event port carries at most 0.8 events
  per cycle, because the admission limit counts the five-stage event path. From 5 entries
  on it carries one per cycle.
- The testbench orders a scan expiry against packets only within its due tick. A creation
  at a running flush's front is decided by its outcome only where the flush's removals in
  its rows change the slot it takes. The testbench knows the front only from the pass bound
  and from those outcomes, so any other such creation is accepted on both sides within the
  flush's total (8 of 24 at the shipped build and 2 of 12 at 64 rows in `flush_create`). A
  read by handle is ordered against racing packets up to the `RSP_LEVEL` read that first
  shows its response, a few cycles after the response entered the FIFO. The cover points
  and the proof harnesses reach
  internal unit ports by hierarchical name. The assertions are switched on after the first
  reset, and in Verilator an output can hold its random initial value before the first
  clock edge when the reset is low from time zero, because no reset edge is seen.

## Checks

CI (`.ci/run`) starts `make formal` and `make elab` in the background, runs `make lint`,
`make test`, `make coverage` and `make mutants` one after another, and then collects the two
background stages. Each stage prints its wall time and the CPU seconds of all its
processes, and a failure in any of them fails CI. Every stage covers both blocks. CI runs
every formal task of the lookup engine except the engine-level Bloom cover task, with the
engine-level Bloom task bounded at depth 15, and the flow table's six proof tasks.

`make test` runs `dv/run_tests.sh acl` and then `dv/run_tests.sh ct`, and each prints a line
`N passed, N failed`. The runner builds each testbench configuration of the block once, with
line and branch coverage and the cover points, and runs every line of its list
(`dv/tests/tests.txt`, `dv/ct/tests/tests.txt`) with assertions on and random initial
state. It also runs the block's unit benches: the lookup engine's two, and the flow table's
bank bench (`dv/ct/unit/bank/tests.txt`, without coverage). Builds, compiles and tests share
one job pool (`JOBS`, by default the number of cores), and the longest jobs start first.
Each build compiles its simulation code at `-O1` only where the simulation time saved
repays the longer compile, by the CPU seconds of builds and tests kept in
`dv/tests/test_times.txt`, and its start-up code at `-O0`. `OPT` sets one level for every
build. The testbench configuration `dv/tb/cza_tb.vlt` keeps the entry compare's
inputs as variables and the FIFO as a module of its own, so that Verilator emits one copy
of the entry-compare code for all 16 banks. That cut the shipped build's C++ from 76 to
49 MB and halved its simulation time. `make coverage` merges the data of the last run of each block and checks
it against the targets, with the exclusions in `dv/coverage/exclusions.txt` and
`dv/ct/coverage/exclusions.txt`, and runs a block's suite first when its data is missing or
older than its sources.

Each block has a mutant table of 30 deliberate test bugs, drawn once by
`dv/mutants/draw.py` (`dv/mutants/mutants.tsv`, and `dv/ct/mutants/mutants.tsv` with
`BLOCK=ct`). Each row is applied to a copy of the tree and run against the test the table
names, and a mutant run stops at the test's first error. A row listed as equivalent
(`dv/ct/mutants/equivalent.txt`) runs its proof (eqy, or a SymbiYosys miter of the row's
unit) on the mutated copy instead, and counts only when the proof passes. Every unit of both
blocks is enabled. Two rows of the lookup engine are waived as equivalent, with their
reasons, in `dv/mutants/waived.txt`, and no row of the flow table is waived.

The latest run of `.ci/run` (`ci:` lines of its log) was made on a clean clone with an
empty HOME, on eight cores with no other job on the machine. It passed lint, test and elab,
and stopped at coverage, because the two new FIFO wrappers of the flow table carry no
coverage points. Their exclusions were added after it, and the coverage report then passes
on the same run's data (flow table 100% of 1,570 lines and 625 branches, 93 of 93 cover
points; lookup engine 99.9% and 98.9%). The mutant and formal stages were then run in the
same clone, side by side as in CI, with every row killed or proved and every proof task
passing. The stages together used 15,136 CPU seconds, against the budget of 10,000, so the
budget is not met. Divided over two cores that is about 126 minutes, over the 100-minute
limit. That figure is derived from the CPU seconds and was not measured under two cores.

The same checks used 6,769 CPU seconds in an earlier clean run. The CPU time of a job on this
machine grows with the load beside it: the `bloom` task took 1,326 CPU seconds beside the
mutant stage, against 623 alone, and the flow table's proof list 1,285 against 768. How much
of the growth is load and how much is the new tests, the larger flow table build and the
mutant proofs was not measured. The test stage's simulations used 2,303 CPU seconds (lookup
engine 1,023, flow table 1,125, bank unit bench 155), so about 3,860 went to the 16 testbench
builds.

| stage | wall time | CPU time | notes |
|---|---|---|---|
| `make lint` | 49 s | 152 s | both blocks, shipped builds and ranges |
| `make test` | 1,419 s | 6,162 s | lookup 86 passed and 1 known failure; flow table 56 passed; bank unit bench 18 passed |
| `make elab` | 190 s | 208 s | in the background |
| `make coverage` | 3 s | 6 s | failed on the two wrappers in the run, passes on its data with their exclusions |
| `make mutants` | 1,274 s | 5,193 s | run after the CI run, beside formal; lookup 28 killed and 2 waived, flow table 26 killed and 4 proved |
| `make formal` | 2,172 s | 3,416 s | run after the CI run, beside mutants; every task passed (lookup 2,131 CPU s, `bloom` 1,326; flow table 1,285) |

`make model` (Debian package rumur), `make ct-churn`, `make synth`, `make pnr` and the
gate-level checks (`make gates`, `make ct-gates`) run outside CI.

## Synthesis and layout

`make synth` keeps every module and maps each with ABC on its own, because a flat run spent
more than an hour in ABC on about a million gates. The slang front end gives every instance
its own module, so the 16 banks and 32 H3 units are still mapped one by one. The full
shipped build took 112 minutes on eight cores. Its worst path runs from the Bloom counters'
index register to the address pins of the counter RAMs. The largest units, with their
submodules, are the bank dispatcher (365,156 cells), whose 128 queue entries each carry the
310-bit key, the overflow CAM with 64 entries in flops (213,049), and each of the 16
entry-compare banks (about 25,000).

`make synth DESIGN_NAME=<module>` synthesizes another top the same way, for example the
flow table's `cza_ct_top` or `cza_ct_bank`, whose names select `rtl/ct/cza_ct.f`, and
`SYNTH_HOME` and `NUM_CORES` set its folder and core count. `syn/ct_paths.tcl` reports
the bank's named paths from such a run through the flow's `run` target
(`make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=<SYNTH_HOME>
DESIGN_NAME=cza_ct_bank run RUN_SCRIPT=$PWD/syn/ct_paths.tcl`).

`make pnr DESIGN_NAME=<unit>` places and routes one unit with the stock flow at both
corners (`CORNERS = WC BC`), from `syn/config.mk` and `syn/constraints.sdc`, and
`syn/report.py` reads the flow's reports. A unit that is too large for one run is built
smaller through `syn/config.mk`. The port delays are measured from the clock at one of the
unit's own flip-flops, so after clock tree synthesis they carry the real insertion delay at
each corner, as the registers that drive and capture the ports do in the full design. The
command front end was laid out with the earlier SDC, which timed the ports from the ideal
clock, and the Bloom filter with the current one and one clock tree for macros and
flip-flops. Earlier runs used two or three cores each on a shared machine; the front end
and the Bloom filter used eight cores on a machine loaded by other builds, and the front end
took 2 hours 19 minutes. The pieces of the dispatcher, the command processor and the update
engine were laid out one after another on eight cores, beside tests, proofs and synthesis
runs of the other block.

The dispatcher (52,507 cells even at 2 tuples and 2 banks), the command processor (35,165
cells and 2 macros at 4/2/4, with about 4,000 port bits) and the update engine (64,167 cells
at 4/2/4) are laid out in pieces at shipped parameters. Each bank channel of the dispatcher
is one module, `cza_dispatch_channel`, so one channel stands for all 16. The table update
(70,087 cells) is laid out through its relocation and one bank channel. The command front
end and the Bloom counters of the update engine have rows of their own. The logic that
joins the pieces (the dispatcher's input buffer and probe-count trees, about 29,000 cells
by subtraction, and the glue of the command processor, the table update and the update
engine) has no layout of its own.

| unit | build | cells | setup WC / BC (ps) | hold WC / BC (ps) | result |
|---|---|---|---|---|---|
| `cza_default_table` | shipped | 391 and 2 macros | +778.5 / +996.7 | +46.6 / +53.4 | met |
| `cza_mask_hash` | 2 tuples | 12,500 | +1,058.6 / +1,214.4 | +35.3 / +23.5 | met |
| `cza_bloom_filter` | 4 tuples | 4,381 and 4 macros | +935.6 / +1,176.4 | +17.8 / +5.7 | met |
| `cza_overflow_cam` | 4 entries | 16,099 | +338.0 / +669.3 | +52.2 / +26.4 | met |
| `cza_reorder_resolve` | 32 tuples, 4 banks | 21,508 | +559.2 / +898.8 | +59.1 / +24.7 | met |
| `cza_entry_compare` | shipped, 8 slot macros | 23,788 after synthesis | +229.9 at WC after global route (third attempt) | none violated after global route (third attempt); -250 and -313 at WC with the earlier SDC | detailed routing out of memory |
| `cza_cmd_frontend` | shipped | 22,755 | +276.7 / +1,042.3 | +55.7 / +36.1 | met |
| `cza_bloom_counters` | 8 tuples, 4 banks | 9,695 and 8 macros | -23.3 at WC after global route (first attempt), +2.0 after CTS (third) | -95 at WC after repair (first attempt) | not finished in three attempts |
| `cza_dispatch_channel` | one bank channel of the dispatcher, shipped | 22,757 | +277.4 / +692.1 | +57.5 / +37.8 | met |
| `cza_cmd_decode` | piece of the command processor, shipped, no flip-flops | 195 | +582.3 / +833.7 | +20.0 / +20.0 | met |
| `cza_relocation` | piece of the table update, shipped | 5,512 | +584.4 / +1,028.1 | +73.7 / +33.3 | met |
| `cza_bank_channel` | piece of the table update, shipped, 4 percent core on a 198 um die | 21,863 | +263.3 / +927.3 | +81.5 / +22.3 | met (second attempt) |
| `cza_generation` | piece of the command processor, shipped | 513 | +593.3 / +832.4 | +75.2 / +35.6 | met |
| `cza_touched_list` | piece of the command processor, shipped | 837 and 2 macros | +921.3 / +1,091.5 | +41.2 / +11.8 | met |
| `cza_cleanup` | piece of the command processor, shipped | 9,448 | +551.5 / +817.9 | +29.6 / +27.2 | met |
| `cza_cam_lookup` | piece of the command processor, shipped | 6,227 | +774.5 / +1,111.1 | +21.4 / +26.6 | met |
| `cza_init_walk` | piece of the update engine, shipped | 359 | +1,149.8 / +1,283.8 | +118.7 / +48.5 | met |

Every met run ended with every net routed and no router DRC violation. The gate-level
checks synthesize a 4/2/4 build (232,340 cells) that keeps the shipped rows, Bloom words
and default sets, so every RAM is a macro, and flatten it through the Liberty cell
functions.

## Known issues

- The 64-cycle latency bound does not hold for adversarial key streams above the proof
  size. At 8 tuples and 4 banks a stream whose keys hit every tuple in one bank pair takes
  80 cycles (`make test`, `worst_latency` at 8/4/16, kept as a failing test). The
  specification's latency formula gives the bound for each size.
- The tables hold 14,179 random rules before the first FULL, not 16,384 (`make test`,
  `capacity`), because two-choice buckets of two slots fill to about 89.7 percent at best.
- Relocation moves only committed entries, so a large rule set must be committed in parts.
- At 8/4/16 an add that ends in the CAM or in FULL after a failed relocation search takes
  about 440 cycles, against about 47 for a plain add (seen in the `soak` test). The
  specification sets no bound on command latency.
- The Bloom no-negative property is decided only for the Bloom counters and filter. That
  the update engine keeps every visible slot inside its entry's live window is checked on
  the RTL by the `bloom` task of `make formal`, which CI runs bounded at depth 15: no
  failure in the first 15 cycles from any table state that meets the Bloom invariant. Two
  attempts to decide it failed. k-induction (k=6) fails its induction step from an engine
  state that the invariant leaves free, and `abc pdr` on the 44,907-latch model gave no
  result in 359 CPU seconds. The harness cannot close by induction as written, because a
  stored key's hash is tied only to the start table and the last four command keys (see the
  verification document, *Bloom prefilter proof*), and no new harness was written. Depth 15
  (623 CPU seconds) is the largest measured depth that ends within the wall time of the CI
  stages beside it. The protocol
  side is checked by the Murphi message model, and the property is asserted in every
  simulation run.
- The unit layouts of `make pnr` are incomplete. Two runs did not finish in three attempts
  each: the entry compare and the Bloom counters. The logic that joins the
  pieces of the dispatcher, the command processor, the table update and the update engine
  has no layout of its own.
- The table update's bank channel (`cza_bank_channel`, 14,711 cells after synthesis, 7,590
  port bits) ran out of memory in detailed routing at 23.5 GB in its first attempt, with a
  core of 2 percent on a 274 um die and synthesis runs beside it. The second attempt, at 4
  percent on a 198 um die with only small builds beside it, met timing (`make pnr
  DESIGN_NAME=cza_bank_channel`), but its detailed routing peaked at about 22 GB of the
  machine's 23 GB and took 1 hour 50 minutes in all, so a pin-heavy unit of this size is at
  the limit of this machine.
- The Bloom counters (8/4/16) did not finish in three attempts. The first reached global
  routing with -23.3 ps setup and -95 ps hold slack at WC at the counter RAM pins, where
  the clock reached the macros about 512 ps after the flops. The second, with one clock
  tree for macros and flip-flops, was stopped in global placement when its time ran out.
  The third, with the same settings on eight cores, ended after clock tree synthesis with
  +2.0 ps setup slack at WC, when detailed placement could not place one of the buffers
  that global routing added for slew. Even on one tree the macros' clock pins were late:
  306 to 668 ps at WC for the flip-flops against 520 to 725 ps for the eight macros. The
  likely cause, from the CTS log and not tested, is that the tree places no buffer over a
  macro and clusters sinks within 50 um, so each macro's clock pin hangs on a long leaf
  wire (the average sink wire is 314 um). Smaller clusters or the CTS options that cluster
  macro sinks on their own are the next settings to try.
- The entry-compare layout (`make pnr DESIGN_NAME=cza_entry_compare`) did not finish in
  three attempts. The first two, with the earlier SDC that timed the ports from the ideal
  clock, missed hold by 250 and 313 ps at WC at the slot RAM write data. The third, with
  the current SDC, reached global routing with +229.9 ps setup slack at WC and no hold
  violation after 52 hold buffers, so the SDC change cured the hold miss. Detailed routing
  then ran out of memory four times: at 15.7, 14.9 and 18.1 GB with other jobs on the
  machine, and at 24.4 GB in its first iteration with the machine to itself. Its die is
  298 um square at 30% utilization, and the router holds 6.2 million V1 shapes. A denser
  core (the setting dates from the old SDC, when hold buffers needed room next to the
  macros) is the next thing to try.
- The gate-level `line_rate` runs on a 4/2/4 netlist only. At 8/4/16 (379,382 cells)
  Verilator did not finish building the cell-level netlist within an hour.
- CI does not meet its budget. Its stages used 15,136 CPU seconds on eight cores alone on
  the machine (test 6,162, mutants 5,193, formal 3,416), against 10,000, which divided over
  two cores is about 126 minutes, over the limit of 100. On eight cores the stages fit in
  about 46 minutes of wall time. The two-core figure is derived from the CPU seconds and
  was not measured, and the CPU time of a job here grows with the load beside it (see
  Checks), so a two-core run may use less.
