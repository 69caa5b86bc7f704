# changzhou-acl

changzhou-acl is a security-group lookup engine for a SmartNIC ASIC, written in
SystemVerilog. It classifies one 310-bit key per clock by tuple space search over up to 32
masked-tuple hash tables in 16 SRAM banks, with a blocked Bloom prefilter per tuple and a
64-entry ternary overflow CAM. Rule-set changes are staged over AXI4-Lite and committed
hitlessly in two phases.

This is release 1.0, and the `VERSION` register reads 0x00010000. The release has every
feature listed below. Its measured figures are in the table that follows, and the targets
it misses are listed under known issues.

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

The design is listed in compile order in `rtl/cza_acl.f` (top `cza_acl_top`), its tests,
models and proofs are in `dv/`, its layout settings in `syn/` and its register header in
`sw/cza_acl_regs.h`. The behaviour is specified in *changzhou-acl specification*, the ports
and registers in *changzhou-acl interface*, and the verification in *Verification*, all in
`doc/`.

## Features

Each of these runs in the top-level tests of `make test` at the shipped build unless noted.

- Key and result streams with valid/ready, results in key order under backpressure.
- Mask-and-hash, Bloom prefilter with the read/write collision rule, bank dispatcher with credit-limited queues and update windows, entry compare, reorder and resolve with the dispatched flag, overflow CAM search, default table per generation.
- AXI4-Lite command port that never holds the bus: SLVERR and a sticky bit on a full command FIFO, write dropping until the next header, framing with ABORTED and a sticky bit.
- Commands: add (d-left placement, relocation to depth three of committed entries, CAM overflow), add ternary, delete, delete ternary, set tuple, set default, commit, status.
- Two-phase commit: staging in the next generation, commit between two keys with its key count, cleanup after the old generation drains, counting-Bloom shadow with saturating 4-bit counters, touched list of 512 records.
- Initialisation walk after reset, and reset in mid-traffic and in mid-cleanup.
- Status registers: identification, version, configuration, state, FIFO levels, occupancy and nine event counters.
- Every configuration value of the specification's table runs in the top-level tests, relocation depths 1, 2 and 3 included. A configuration past the limits of that table stops elaboration.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| throughput and worst latency, 32 tuples, 12,288 rules, 60% hits, output ready | at least 0.95 keys/clock, at most 64 cycles | 1.000 keys/clock, 21 cycles | `make test` (`line_rate`, `+RULES=12288`) |
| throughput during a 256-command transaction | at least 0.90 keys/clock | 1.000 keys/clock | `make test` (`hitless_update`) |
| worst latency, worst-case stream at the proof size | at most 64 cycles | 47 cycles | `make test` (`worst_latency`, 4/2/4) |
| false-positive probes, 512 entries in one tuple | at most 2% | 1.57% (extra reads of true hits counted apart) | `make test` (`prefilter`) |
| rules placed before the first FULL, random rules | 16,384 | 14,179 (CAM full) | `make test` (`capacity`) |
| throughput at the range ends and middle (8/4/16, 32/4/16, 8/16/64, 24/12/32, 512 rules) | at least 0.95 keys/clock | 1.000 keys/clock, 19 to 21 cycles | `make test` (`line_rate`, `+RULES=512`) |
| RTL line and branch coverage, all tests | at least 90% each | lines 99.9% (1,543 of 1,544), every file at least 99.3%; branches 98.9% (627 of 634), every file at least 93.3% | `make coverage` |
| test plan cover points | every point hit | 38 of 38 | `make coverage` |
| mutants | every row killed, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| lint (Verilator -Wall, slang), shipped build, range ends, middle and proof build | clean | clean | `make lint` |
| elaboration (latch, loop, undriven, multiple drivers, reset values) | none | none | `make elab` |
| probe generation, exactly once in order, 64-cycle latency (proof size) | proved | bounded proofs, depths 24, 30 and 75 (latency checked from step 64) | `make formal` |
| Bloom no-negative property | proved | counters and filter proved by k-induction (k=3) against the live-entry contract, at the proof and shipped builds; the update engine's side bounded at depth 15, not decided | `make formal` (`bloom_datapath`, `bloom_datapath_shipped`, `bloom`) |
| Murphi models of the update protocol | no error | no error, 3.1 million and 71,000 states (not rerun) | `make model` |
| full design, ASAP7, 575 MHz, slow corner, before placement | no negative slack | worst slack +60.1 ps, total 0; 1,409,057 cells, 196 macros (162 fakeram7_256x256, 34 fakeregfile_128x64), 655,503 um2 | `make synth` |
| gate-level `line_rate` (+RULES=64) on the synthesized 4/2/4 netlist | pass | pass, 1.000 keys/clock, 17 cycles | `make gate-sim` |
| synthesized 4/2/4 netlist from X through reset | every control output known | known in all 1,000 cycles after reset | `make gate-reset` |
| unit layouts at 575 MHz, WC and BC | routed, no DRC violation, no negative setup or hold slack | all 17 units and pieces met, the entry compare at 256 rows and the Bloom counters at 4 tuples | `make pnr DESIGN_NAME=<unit>` |

The engine is laid out unit by unit, and the larger units at reduced builds or in pieces,
from `syn/config.mk` and `syn/constraints.sdc`. The units, their builds and their figures
are listed in *Verification*, *Sign-off*, with the synthesis notes, the CI
figures, the mutants and the coverage. The proofs are described there under *Formal
proofs* and *Bloom prefilter proof*.

## Known issues

- The 64-cycle latency bound does not hold above the proof size, because at 8/4/16 a stream whose keys hit every tuple in one bank pair takes 80 cycles (`worst_latency` at 8/4/16, kept as a failing test). The specification's latency formula gives the bound for each size.
- The tables hold 14,179 random rules before the first FULL, not 16,384 (`capacity`), because two-choice buckets of two slots fill to about 89.7 percent at best.
- Relocation moves only committed entries, so a large rule set must be committed in parts.
- At 8/4/16 an add that ends in the CAM or in FULL takes about 440 cycles against about 47 for a plain add (`soak`), because its relocation search fails first. The specification sets no bound on command latency.
- The Bloom no-negative property is proved only for the Bloom counters and filter, and the update engine's side is checked bounded at depth 15 (`bloom`), because its harness cannot close by induction as written.
- The logic that joins the pieces of the dispatcher, the command processor, the table update and the update engine has no layout of its own, because those units are laid out in pieces under 40,000 cells.
- The unit layouts of both blocks compose their hold checks only if the joined design's clock tree keeps the skew between the reference flip-flops of two connected units within 10 ps. No layout of a joined design checks this, and the units' own trees spread the clock arrival at their flip-flops by up to 20 ps at BC, and by 57 ps in the Bloom counters (`make pnr DESIGN_NAME=<unit>`).
- The release of each unit's `rst_ni` is not timed in the unit layouts of both blocks, because the constraints treat it as the block's asynchronous reset. In the joined design it comes from the reset synchroniser's flip-flop, so recovery and removal at the units' reset pins are checked by no run.
- The gate-level `line_rate` runs on a 4/2/4 netlist only, because Verilator did not finish building the 8/4/16 netlist (379,382 cells) within an hour.

## Connection-tracking flow table

The connection-tracking flow table (`cza_ct_top`) follows TCP, UDP, ICMP and other
connections in a table of 16,384 entries. One request per clock carries a packet's zone,
addresses, ports and TCP flags, and the block finds its connection, moves its TCP state,
creates it when the request asks for it, and ages idle connections out with a timeout per
state. It has its own file list (`rtl/ct/cza_ct.f`), configuration struct (`cza_ct_cfg_t`),
register header (`sw/cza_ct_regs.h`), tests in `dv/ct/` and documents in `doc/`
(*Connection-tracking flow table specification*, *Connection-tracking flow table interface*
and *Connection-tracking flow table verification*). The block is not released yet, and the
`VERSION` register reads 0x00000001, because most of its units have no layout and its
latency bound is proved only in parts.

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
       |           TCP state, creation, relocation, aging scan, commands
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

- Request, result and event streams with valid/ready and backpressure, results in acceptance order, and each bank's events in operation order.
- Canonical key, so both directions of a connection find one entry, with the direction of each packet from the creating packet's orientation.
- Keyed H3 hash with the matrix in registers, written only while the block is disabled, empty and idle (SLVERR otherwise).
- Bank engine: same-key packets at one per clock without RAM reads, creation into the emptier bucket, relocation in one, two or three steps from has-room flags, walk tests on moved entries, table full leaving the table unchanged.
- TCP state table of the specification in both directions, invalid packets, loose pickup, UNREPLIED and REPLIED for other protocols.
- Aging: tick prescaler, 16 timeout classes, a scan pass per tick through the maintenance slots, expiry with events.
- Events: creation and expiry, enables and drop counters per kind, sticky bits.
- Commands over AXI4-Lite that never hold the bus: insert, delete, lookup, read by handle, set mark, flush of the table or one zone, with the lookup engine's framing and error rules and multi-word responses. Entries created behind a running flush are kept.
- Registers: identification, configuration, control, state, tick, timeouts, matrix, occupancy, FIFO levels, sticky bits and twelve counters.
- Initialisation walk after reset, and reset in mid-traffic, mid-command, mid-flush and mid-relocation, each at random points.
- Ranges: 4 and 16 banks, 64 and 512 rows, an event FIFO of 16 entries.

### Measured results

| figure | target | measured | make target |
|---|---|---|---|
| established flows, 12,288 connections, both directions, output ready | at least 0.95 results/clock, at most 64 cycles | 0.999 results/clock, 16 cycles | `make test` (`established`) |
| one TCP flow at line rate with the scan expiring its bank and a command every 256 cycles | at least 0.95 results/clock | 0.993 results/clock at the shipped build and its minimum tick period, 0.992 results/clock at 4 banks and 64 rows | `make test` (`line_rate_aging`) |
| connection setup, 12,288 connections by SYN, SYN-ACK and ACK | at least 0.95 results/clock, no failed creation | 0.999 results/clock, none failed | `make test` (`setup`) |
| capacity, random keys to 85% | no failed creation | none failed (13,926 creations), churn in the same test 0.075% (3 of 4,000) | `make test` (`capacity`) |
| churn at 90% occupancy, 40,000 creations on each of three seeds | fewer than 0.1% of creations fail | 0% (none failed) on each seed | `make ct-churn` |
| aging, 120 idle entries in six classes | expiry after the timeout and within two ticks of it | every entry expired with its event, 0.342 to 0.996 tick periods after its timeout, at the shipped build and its minimum tick period, and at 4 banks and 64 rows | `make test` (`aging`) |
| mass expiry, event port ready | no event lost | 1,433 of 1,433 | `make test` (`mass_expiry`) |
| worst-case result latency, result port ready | within the specification's bound (2,846 cycles at the shipped build, 7,229 while a command runs) | never exceeded in any test, 927 cycles while a command runs and 518 without one in `worst_latency` | `make test` (`worst_latency`, and the bound assertion in every run) |
| tests | all pass | 58 top-level lines and 18 unit-bench lines pass | `make test` |
| RTL line and branch coverage of `rtl/ct/` | at least 90% each | 100% of 1,577 lines and 627 branches | `make coverage` |
| cover points of *Connection-tracking flow table verification*, *Cover points* | every point hit | 93 of 93 | `make coverage` |
| proofs at 2 banks, 4 rows and an event FIFO of 4 | proved | five bounded checks at depths 9 to 26, three latency lemmas by k-induction (k=14, 3 and 2), the specification's bound not proved | `make formal` |
| mutants | every row killed or proved equivalent, at most two waived | 26 killed, 4 proved equivalent, none waived | `make mutants` |
| lint (Verilator -Wall, slang), shipped build and four ranges | clean | clean | `make lint` |
| elaboration | no latch, loop, undriven or multiply driven net | none | `make elab` |
| Murphi model of the bank pipeline, seven geometries with the three-step relocation | no error | no error, largest 1,014,313 states | `make model` |
| `cza_ct_bank`, ASAP7, 575 MHz, slow corner, before placement | no negative slack | worst slack +34.4 ps, total 0; 220,266 cells, 12 macros (fakeram7_256x256), 58,768.6 um2 | `make synth DESIGN_NAME=cza_ct_bank` |
| `cza_ct_top`, same | no negative slack | worst slack -380.4 ps, total -8,147,091 ps; 2,156,936 cells, 102 macros, 528,937 um2 | `make synth DESIGN_NAME=cza_ct_top` |
| unit layouts at 575 MHz, WC and BC | routed, no DRC violation, no negative setup or hold slack | 20 units and pieces met, most units not laid out | `make pnr DESIGN_NAME=<unit>` |
| netlist of 2 banks, 64 rows, an event FIFO of 16, `established` against the model | pass | not passed on the current design (pass, 0.998 results/clock, 25 cycles, on the netlist of an earlier commit) | `make ct-gate-sim` |
| the same build's netlist from X through reset, in Icarus | every control output known and quiet until the walk ends | not run on the current design's netlist (passed on an earlier netlist of 640,052 cells, known and quiet in all 1,000 cycles, payloads known whenever valid, ready 68 cycles after reset) | `make ct-gate-reset` |

The units, pieces and builds of the layout, the synthesis of the smaller units and the state
of the netlist checks are in *Connection-tracking flow table verification*, *Sign-off*.

### Known issues

- Most of the flow table's units have not been laid out yet (listed in *Connection-tracking flow table verification*, *Unit layouts*), so the block has no complete layout sign-off.
- The limits of the unit layouts on clock skew and on the release of `rst_ni`, given in the lookup engine's known issues, apply to the flow table's layouts too.
- The bank's update unit synthesized alone misses 575 MHz by 15.7 ps before placement (`make synth DESIGN_NAME=cza_ct_bank_update`), because the unit run charges 350 ps at each port of a port-to-port path that the bank times from its registers.
- The model explains a three-step relocation that removes its third-level entry equally by a two-step path, so only the cover points `relocation_flushes_third` and `relocation_expires_third` show the removal on the move.
- Four cover points are hit only once or twice, each by a single command or packet whose outcome does not depend on timing (insert answering FULL, an invalid ACK with loose pickup off, and delete and set mark answering NOT_FOUND).
- The bounded proofs stop at depths 9 to 26 and reach no relocation, because one more cycle doubles or triples a task's solver time. The same properties run as assertions in every simulation.
- The specification's result latency bound (755 cycles at the proof size, 2,055 while a command runs) is not proved, because the proved lemmas with two argued steps and an argued bank harness give only 4,592 cycles. `latency_bound_a` checks it in every simulation.
- The miter proofs of M05 and M18 fold the logic that both designs share, so each register without reset takes one power-up value on both sides and the proofs depend on signal names (M05 also assumes `far_load_o` and runs at bank index 0 only).
- Neither netlist check has passed on the current design's 624,895-cell netlist. `make ct-gate-reset` has not been run on it, and the Verilator build of the traffic test (`make ct-gate-sim`) was stopped at 15.5 GB and needs the machine to itself or a smaller netlist.
- `cza_ct_top` misses 575 MHz by 380.4 ps before placement (`make synth DESIGN_NAME=cza_ct_top`), the better of two attempts. Each bank registers its own copy of the timeout registers, but synthesis flattens the bank into the top and merges the eight identical copies into one flop, whose inverter then drives 182 loads in all eight banks and alone takes 640.2 ps. Keeping the copies apart in synthesis has not been tried.
- An insert command that relocates exceeds the maintenance slot's limit of two RAM cycles, because it runs its whole relocation, up to seven more RAM cycles, inside its slot.
- A single flow whose key is hit by a command in every maintenance slot runs at 0.895 results per clock in the bank unit bench (`throughput` at 64 rows), below 31/32, because each command breaks the flow's same-key chain (0.992 results/clock with a command every 256 cycles in `line_rate_aging` at 4 banks and 64 rows).
- At the proof size (an event FIFO of 4 entries) the event port carries at most 0.8 events per cycle, because the admission limit counts the five-stage event path. From 5 entries on it carries one per cycle.
- The assertion `no_drop_when_ready_a` and the `events` proof say that no event is dropped while the event port has been ready, which is stronger than the specification, because creation events can be dropped with the port ready when the banks together offer more than one event per cycle. No test or proof reaches that case, so a test that does would stop on the assertion.
- The testbench orders a scan expiry against packets only within its due tick, because a scan row pair's window is its whole due tick.
- A creation at a running flush's front is accepted on both sides of it within the flush's total (8 of 24 at the shipped build and 2 of 12 at 64 rows in `flush_create`), because the testbench knows the front only from the pass bound and from outcomes that show it.
- A read by handle is ordered against racing packets only up to the `RSP_LEVEL` read that first shows its response, because that read comes a few cycles after the response entered the FIFO.
- The cover points and the proof harnesses reach internal unit ports by hierarchical name, so they must follow any change of those names.
- The assertions are switched on only after the first reset, because the random initial state holds values that no reset has cleared, and in Verilator an output can hold its random initial value before the first clock edge when the reset is low from time zero.

## Checks

CI (`bash .ci/run`) runs `make lint` with `make elab` beside it, then `make formal`,
`make test`, `make coverage` and `make mutants`, each for both blocks, and a failure in any
stage fails CI. `make model` (Debian package rumur), `make ct-churn`, `make synth`, `make pnr`
and the netlist checks (`make gates`, `make ct-gates`) run outside CI. *Verification* and
*Connection-tracking flow table verification* describe what each target checks.

CI must use at most 10,000 CPU seconds and 100 minutes on two cores, and the two blocks aim
at 7,500 CPU seconds and 75 minutes, to leave room for a third. The figures below are the
`ci:` lines of one run of `env -i PATH="$PATH" HOME=<empty folder> taskset -c 0,1 bash .ci/run`
on a clean clone, while layouts and syntheses ran on the other six cores, which share the
memory and the last-level cache. It passed in 3,744 s (62 minutes), and its stages used
7,325 CPU seconds.

| stage | wall time (s) | CPU time (s) |
|---|---|---|
| `make lint` | 75 | 69 |
| `make elab` (beside lint) | 83 | 88 |
| `make formal` | 940 | 1,872 |
| `make test` | 1,590 | 3,151 |
| `make coverage` | 4 | 4 |
| `make mutants` | 1,127 | 2,140 |
