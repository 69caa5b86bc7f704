# changzhou-acl

changzhou-acl is a security-group lookup engine for a SmartNIC ASIC, written in
SystemVerilog. It classifies one 310-bit key per clock by tuple space search over up to 32
masked-tuple hash tables in 16 SRAM banks, with a blocked Bloom prefilter per tuple and a
64-entry ternary overflow CAM. Rule-set changes are staged over AXI4-Lite and committed
hitlessly in two phases.

This is release 1.0, and the `VERSION` register reads 0x00010000. The release has every
feature listed below. Its measured figures are in the table that follows, and the targets
it misses, with the layouts that did not finish, are listed under known issues.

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
| RTL line coverage, all tests | at least 90% | 99.9% (1,540 of 1,541), every file at least 99.3% | `make coverage` |
| RTL branch coverage, all tests | at least 90% | 98.9% (627 of 634), every file at least 93.3% | `make coverage` |
| test plan cover points | every point hit | 38 of 38 | `make coverage` |
| mutants | every row killed, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| lint (Verilator -Wall, slang), shipped build, range ends, middle and proof build | clean | clean | `make lint` |
| elaboration (latch, loop, undriven, multiple drivers, reset values) | none | none | `make elab` |
| probe generation, exactly once in order, 64-cycle latency (proof size) | proved | bounded proofs, depths 24, 30 and 75 | `make formal` |
| Bloom no-negative property | proved | counters and filter proved by k-induction (k=3) against the live-entry contract, at the proof and shipped builds; the update engine's side not decided | `make formal` (`bloom_datapath`, `bloom_datapath_shipped`, `bloom`) |
| Murphi models of the update protocol | no error | no error, 3.1 million and 71,000 states (not rerun) | `make model` |
| full design, ASAP7, 575 MHz, slow corner, before placement | no negative slack | worst slack +60.1 ps, total 0; 1,413,034 cells, 196 macros (162 fakeram7_256x256, 34 fakeregfile_128x64), 656,293 um2 | `make synth` |
| gate-level `line_rate` (+RULES=64) on the synthesized 4/2/4 netlist | pass | pass, 1.000 keys/clock, 17 cycles | `make gate-sim` |
| synthesized 4/2/4 netlist from X through reset | every control output known | known in all 1,000 cycles after reset | `make gate-reset` |
| unit layouts at 575 MHz, WC and BC (table below) | routed, no DRC violation, no negative setup or hold slack | five units met, one missed on hold, five not finished | `make pnr` |

The three bounded proofs replace the update engine's outputs with free values, so they hold
for any command sequence. The latency proof assumes the output always ready and keys every
cycle, and at depth 75 only keys accepted in the first cycles reach an age of 64. The Bloom
datapath proof and its contract are described in the verification document, *Bloom
prefilter proof*.

## Checks

CI (`.ci/run`) starts `make formal` and `make elab` in the background, runs `make lint`,
`make test`, `make coverage` and `make mutants` one after another, and then collects the two
background stages. Each stage prints its time, and a failure in any of them fails CI. CI
runs every formal task except the engine-level Bloom task and its cover, which are not
decided.

`make test` builds each testbench configuration once, with line and branch coverage and
the cover points, and runs every line of `dv/tests/tests.txt` and the two unit benches with
assertions on and random initial state. Builds, compiles and tests share one job pool
(`JOBS`, by default the number of cores), and the tests start longest first, by the CPU
seconds kept in `dv/tests/test_times.txt`. The results are printed in list order, and the
run ends with a line `N passed, N failed`. Only the shipped build is compiled with `-O1`.
`make coverage` merges the data of the last `make test` and checks it against the targets,
with the exclusions listed in `dv/coverage/exclusions.txt`.

The mutant table `dv/mutants/mutants.tsv` holds 30 deliberate test bugs, drawn once by
`dv/mutants/draw.py`, each applied to a copy of the tree and run against the test the table
names. Every unit with rows is in `dv/mutants/enabled.txt`, and two rows are waived as
equivalent in `dv/mutants/waived.txt`.

One complete run of `.ci/run` on eight cores, with layout runs and a gate-level build
beside it, passed in 2,520 s. The stages took the following times.

| stage | time | notes |
|---|---|---|
| `make lint` | 66 s | |
| `make test` | 2,052 s | 86 passed, 1 known failure |
| `make coverage` | 3 s | |
| `make mutants` | 399 s | 28 killed, 2 waived |
| `make elab` | 104 s | in the background |
| `make formal` | 1,815 s | in the background, the depth-75 latency task is the longest |

`make model` (Debian package rumur), `make synth`, `make pnr` and the gate-level checks
(`make gates`) run outside CI.

## Synthesis and layout

`make synth` keeps every module and maps each with ABC on its own, because a flat run spent
more than an hour in ABC on about a million gates. The slang front end gives every instance
its own module, so the 16 banks and 32 H3 units are still mapped one by one. The full
shipped build took 112 minutes on eight cores. Its worst path runs from the Bloom counters'
index register to the address pins of the counter RAMs. The largest units, with their
submodules, are the bank dispatcher (365,156 cells), whose 128 queue entries each carry the
310-bit key, the overflow CAM with 64 entries in flops (213,049), and each of the 16
entry-compare banks (about 25,000).

`make pnr DESIGN_NAME=<unit>` places and routes one unit with the stock flow at both
corners (`CORNERS = WC BC`), from `syn/config.mk` and `syn/constraints.sdc`, and
`syn/report.py` reads the flow's reports. A unit that is too large for one run is built
smaller through `syn/config.mk`. The runs below used two or three cores each on a shared
machine, where 13,000 cells took close to two hours and 21,000 cells two and a half.

| unit | build | cells | setup WC / BC (ps) | hold WC / BC (ps) | result |
|---|---|---|---|---|---|
| `cza_default_table` | shipped | 391 and 2 macros | +778.5 / +996.7 | +46.6 / +53.4 | met |
| `cza_mask_hash` | 2 tuples | 12,500 | +1,058.6 / +1,214.4 | +35.3 / +23.5 | met |
| `cza_bloom_filter` | 4 tuples, before its write request was registered | 5,227 and 4 macros | +1,048.0 / +1,213.7 | +31.7 / +20.7 | met |
| `cza_overflow_cam` | 4 entries | 16,099 | +338.0 / +669.3 | +52.2 / +26.4 | met |
| `cza_reorder_resolve` | 32 tuples, 4 banks | 21,508 | +559.2 / +898.8 | +59.1 / +24.7 | met |
| `cza_entry_compare` | shipped, 8 slot macros | 23,788 after synthesis | positive | -250 at WC, -313 in the second attempt | missed |
| `cza_cmd_frontend` | shipped | 21,730 | +308 at WC after global route | none after global route | stopped in detailed route, memory |
| `cza_bloom_counters` | 8 tuples, 4 banks | 9,695 and 16 macros | -23.3 at WC after global route | -95 at WC after repair | not finished |
| `cza_bank_dispatch` | 2 tuples, 2 banks | 52,507 | | | too large, stopped in placement |
| `cza_cmd_processor` | 4 tuples, 2 banks, 4 CAM entries | 35,165 and 2 macros | | | too large, stopped in placement |
| `cza_update_engine` | 4 tuples, 2 banks, 4 CAM entries | 64,167 | | | too large, not run |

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
  the RTL only by the bounded `bloom` task of `make formal`, which is not decided, so `make
  formal` with all tasks fails and CI leaves that task out. Its harness starts from any
  table state that meets the Bloom invariant, with the hash abstracted and one watched Bloom
  bit. On the current RTL it found no failure up to step 15 of 40 and was stopped at step 16
  after 45 minutes. The protocol side is checked by the Murphi message model, and the
  property is asserted in every simulation run.
- The unit layouts of `make pnr` are incomplete. The bank dispatcher (52,507 cells at 2
  tuples and 2 banks), the command processor (35,165 cells at 4/2/4) and the update engine
  (64,167 cells at 4/2/4) were too large to route in the time a run had on this machine, so
  the dispatcher's queues and update slots, the command processor with its table update,
  relocation, cleanup and CAM lookup, and the initialisation walk and generation logic have
  no layout. The command front end (shipped) was stopped in detailed routing for lack of
  memory, with +308 ps setup slack and no hold violation after global routing. The Bloom
  counters (8/4/16) did not finish, and after global routing had -23.3 ps setup and -95 ps
  hold slack at WC at the counter RAM pins, where the clock reaches the macros about 512 ps
  after the flops.
- The entry-compare layout (`make pnr DESIGN_NAME=cza_entry_compare`) misses hold by 250 ps
  at WC (313 ps in the second attempt), at the slot RAM write data, after reaching positive
  setup slack in both attempts. In the full design that data comes from a register of the
  bank dispatcher on the same clock tree. The unit run models that register with a 150 ps
  minimum input delay, while the clock reaches the macros about 350 ps late, so about 7,000
  hold buffers were needed and detailed placement found no room for them. A layout of a
  bank together with the dispatcher's register, or an input model that carries the clock
  insertion delay, was not run.
- The gate-level `line_rate` runs on a 4/2/4 netlist only. At 8/4/16 (379,382 cells)
  Verilator did not finish building the cell-level netlist within an hour.
- CI misses its half-hour aim. The one complete run took 2,520 s on eight cores, with a
  layout runs beside it, and its stages used about 2.7 CPU-hours, so a two-core machine would
  need more than 80 minutes. The depth-75 latency proof alone takes about 30 minutes, and
  `make test` cannot end sooner than the shipped build plus its longest test, `capacity`.
