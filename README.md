# changzhou-acl

changzhou-acl is a security-group lookup engine for a SmartNIC ASIC, written in
SystemVerilog. It classifies one 310-bit key per clock by tuple space search over up to 32
masked-tuple hash tables in 16 SRAM banks, with a blocked Bloom prefilter per tuple and a
64-entry ternary overflow CAM. Rule-set changes are staged over AXI4-Lite and committed
hitlessly in two phases.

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
| `sw/cza_acl_regs.h` | register header for software |
| `dv/` | reference model, testbenches, tests, cover points, mutants, Murphi models, proof harnesses, gate-level checks |
| `doc/` | specification, interface, verification, design review, update protocol model |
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
| RTL line coverage, all tests | at least 90% | 99.8% (1,536 of 1,539), every file at least 97.9% | `make coverage` |
| RTL branch coverage, all tests | at least 90% | 98.7% (626 of 634), every file at least 93.3% | `make coverage` |
| test plan cover points | every point hit | 38 of 38 | `make coverage` |
| mutants | every row killed, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| lint (Verilator -Wall, slang), shipped build, range ends, middle and proof build | clean | clean | `make lint` |
| elaboration (latch, loop, undriven, multiple drivers, reset values) | none | none | `make elab` |
| probe generation, exactly once in order, 64-cycle latency (proof size) | proved | bounded proofs, depths 24, 30 and 75 | `make formal` |
| Bloom no-negative property (proof size) | proved | counters and filter proved by k-induction (depth 3) against the live-entry contract at the proof build (15 s) and the shipped build (500 s), update engine's side not decided (bounded check) | `make formal` (`bloom_datapath_no_negative`, `bloom_datapath_shipped`, `bloom_no_false_negative`) |
| Murphi models of the update protocol | no error | no error, 3.1 million and 71,000 states (not rerun) | `make model` |
| full design, ASAP7, 575 MHz, slow corner, before placement | no negative slack | 1,414,052 cells, 196 macros (162 fakeram7_256x256, 34 fakeregfile_128x64), 656,369 um2, worst slack -186.9 ps, total -5,571 ps | `make synth` |
| gate-level `line_rate` (+RULES=64) on the synthesized 4/2/4 netlist | pass | pass, 1.000 keys/clock, 17 cycles | `make gate-sim` |
| synthesized 4/2/4 netlist from X through reset | every control output known | known in all 1,000 cycles after reset | `make gate-reset` |
| unit layouts at 575 MHz, WC and BC: `cza_default_table` (shipped), `cza_mask_hash` (2 tuples), `cza_bloom_filter` (4 tuples) | routed, no DRC violation, no negative setup or hold slack | all three met: least setup slack +778.5 ps, least hold slack +20.7 ps, 0 DRC, 0 unrouted | `make pnr` |
| unit layout of `cza_entry_compare` (shipped, 8 slot macros) | as above | missed twice on hold at the slot RAM write data: -250 ps, then -313 ps at WC | `make pnr` |

The three bounded proofs replace the update engine's outputs with free values, so they hold
for any command sequence. The latency proof assumes the output always ready and keys every
cycle, and at depth 75 only keys accepted in the first cycles reach an age of 64.

## Checks

CI (`.ci/run`) starts `make formal` and `make elab` in the background, runs `make lint`,
`make test`, `make coverage` and `make mutants` one after another, and then collects the two
background stages. Each stage prints its own time, and a failure in any of them fails CI.
`make lint` lints the shipped build and each range end as separate targets side by side
(`LINT_JOBS`, by default the number of cores).

`make test` builds each testbench configuration once, with line and branch coverage and
the cover points, and runs every line of `dv/tests/tests.txt` and the two unit benches with
assertions on and random initial state. The Verilator runs, the C++ compiles and the tests
share one job pool (`JOBS`, by default the number of cores). Tests start longest first, by
the simulator's CPU seconds from an earlier run kept in `dv/tests/test_times.txt`, where a
missing line counts as one minute. Every test also waits for the build of the longest test,
because make would otherwise start all the other builds and tests first. The results are
printed in the order of the list when every test is over, and the run ends with a line
`N passed, N failed`. Only the shipped build is compiled with `-O1`. A 512-rule `line_rate`
at 8/4/16 runs in 5 CPU-seconds there against 37 at `-O0`, but the build takes 424
CPU-seconds to compile against 191, so the other configurations stay at `-O0`.
`make coverage` merges the data of the last `make test` and checks it against the targets,
with the exclusions listed in `dv/coverage/exclusions.txt`. CI runs `make formal` on the
three decided properties only (`FORMAL_TASKS`), because the Bloom property is not decided.
The three Bloom datapath tasks, `bloom_datapath_no_negative` (15 s),
`bloom_datapath_reached` (21 s) and `bloom_datapath_shipped` (500 s, 2 GB peak in Yosys), are decided
and are not yet in that list.

A complete run of `.ci/run` in this form has not been made yet. On eight cores with layout
runs and other builds beside it (load average 9 to 20), `make test` with `JOBS=4` took 98
minutes and 85 CPU-minutes, 33 of them in the simulations, and passed. Its longest tests
are `capacity` (658 CPU-seconds) and `line_rate` with 12,288 rules (444 CPU-seconds), both
on the shipped build. A profile of the rule loading of that `line_rate` run (its first 17
CPU-seconds) puts about 93 percent of the time in the design model with its bound
properties and under 1 percent in the testbench classes. So `make test` cannot end sooner
than the shipped build plus about eleven minutes. The longest stage is the latency proof of
`make formal`, which took about 38 minutes on an earlier run. Under the load above it had
reached step 70 of 75 after 4,000 s, and at equal steps yices, boolector, btormc and ABC
`bmc3` were all slower than bitwuzla, so CI cannot finish within half an hour while that
proof runs at depth 75.

The mutant table `dv/mutants/mutants.tsv` holds 30 deliberate test bugs, drawn once by
`dv/mutants/draw.py`, each applied to a copy of the tree and run against the test the table
names. Every unit with rows is in `dv/mutants/enabled.txt`, and two rows are waived as
equivalent in `dv/mutants/waived.txt`. The named tests run first on the unchanged tree in
one run, which builds each configuration once, and the rows then run one per job, each
with its own build. Under the load given above, `make mutants` with `JOBS=4` took 13
minutes and 30 CPU-minutes, with 28 rows killed and the two waived rows surviving.

`make model` (Debian package rumur), `make synth`, `make pnr` and the gate-level checks
(`make gates`) run outside CI.

## Synthesis and layout

`make synth` keeps every module and maps each with ABC on its own, because a flat run spent
more than an hour in ABC on about a million gates. The slang front end gives every instance
its own module, so the 16 banks and 32 H3 units are still mapped one by one. The full
shipped build took two hours on eight cores.

`make pnr DESIGN_NAME=<unit>` places and routes one unit with the stock flow at both
corners (`CORNERS = WC BC`), from `syn/config.mk` and `syn/constraints.sdc`, and
`syn/report.py` reads the flow's reports. A unit above about 30,000 cells is built smaller
through `syn/config.mk`, because the full design has 1.4 million cells: mask-and-hash at 2
tuples, the Bloom filter at 4 tuples, the overflow CAM at 4 entries, the bank dispatcher at
2 tuples and 2 banks, and the parts of the update engine at 8 tuples, 4 banks and 16 CAM
entries. The gate-level checks synthesize a 4/2/4 build that keeps the shipped rows, Bloom
words and default sets, so every RAM is a macro.

## Known issues

- The 64-cycle latency bound does not hold for adversarial key streams above the proof
  size. At 8 tuples and 4 banks a stream whose keys hit every tuple in one bank pair takes
  80 cycles (`make test`, `worst_latency` at 8/4/16, kept as a failing test). The
  specification's latency formula gives the bound for each size.
- The tables hold 14,179 random rules before the first FULL, not 16,384 (`make test`,
  `capacity`): two-choice buckets of two slots fill to about 89.7 percent at best.
- Relocation moves only committed entries, so a large rule set must be committed in parts.
- The Bloom no-negative property is decided only for the Bloom counters and filter, which
  are proved by k-induction against a contract on their counter operations (see the
  verification document, *Bloom prefilter proof*). That the update engine keeps every visible
  slot inside its entry's live window is checked on the RTL only by the bounded
  `bloom_no_false_negative` task, which is not decided, so `make formal` with all tasks fails
  and CI leaves that task out. Its harness starts from any table state that meets the Bloom
  invariant, with the hash abstracted and one watched Bloom bit. The bounded check had
  reached step 17 of 40 after 32 minutes, and on the RTL with the registered write request
  it found no failure up to step 15 and was stopped at step 16 after 45 minutes, beside
  synthesis runs. The protocol side is also checked by the Murphi
  message model, and the property is checked in every simulation run by concurrent
  assertions.
- The full design misses 575 MHz before placement by 186.9 ps at the slow corner (`make
  synth`). The failing paths run from the initialisation walk's step counter through the
  Bloom write select, one unbuffered gate that drives 33 loads (160 fF, 1.04 ns), to the
  collision flags of the Bloom filter. Registering the Bloom write request is the planned
  fix and is not made yet.
- The full design has 1.4 million cells, dominated by the 16 entry-compare banks (390,000),
  the bank dispatcher, whose 128 queue entries each carry the 310-bit key (365,000), the
  64 CAM entries in flops (213,000) and the 32 H3 units (146,000), so it is laid out unit by
  unit and at reduced sizes.
- Release 1.0 is not declared. The layouts of the overflow CAM, the bank dispatcher, reorder
  and resolve, the Bloom counters, the command front end and processor and the update engine
  have not finished or not been run, the entry-compare layout missed hold twice, the full
  design misses 575 MHz before placement, and the Bloom property is not decided. The
  `VERSION` register already reads 1.0, the value the release will carry.
- The entry-compare layout (`make pnr DESIGN_NAME=cza_entry_compare`) misses hold by 313 ps
  at WC (250 ps in the first attempt), at the slot RAM write data. The update request drives
  the macros' write data directly, the macros need 50 ps of hold, and the clock reaches them
  about 350 ps late, so about 7,000 hold buffers were needed. One register stage for the
  write data and address next to the macros is the planned fix. Positive setup slack was
  reached in both attempts.
- The gate-level `line_rate` runs on a 4/2/4 netlist (215,521 cells, shipped rows, Bloom
  words and default sets, so every RAM is a macro). At 8/4/16 (379,382 cells) Verilator did
  not finish building the cell-level netlist within an hour.
- CI is too slow: about 90 minutes on eight cores against the half hour it aims at, and at
  least 100 minutes estimated on two cores. Most of it is the sequential Verilator builds of
  the ten testbench configurations, the 12,288-rule `line_rate` run (729 s), and the
  latency proof at depth 75 (about 38 minutes on one core of a loaded machine).
