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

   AXI4-Lite -> command FIFO -> parser -> command processor -> bank update slots,
                response FIFO <-          (placement, relocation,   Bloom and counters,
                registers                  generations, cleanup)    CAM, default table
```

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design; `rtl/cza_acl.f` lists it in compile order, `cza_acl_top` is the top |
| `rtl/pkg/` | `cza_pkg`: configuration struct, structs, codes, H3 generator |
| `rtl/prim/` | RAM wrappers with simulation models and ASAP7 macro mapping, FIFO, reset synchronizer |
| `sw/cza_acl_regs.h` | register header for software |
| `dv/` | reference model, testbenches, tests, mutants, Murphi models, proof harness |
| `doc/` | specification, interface, design review, update protocol model |
| `syn/` | elaboration script, flow configuration, SDC and report script |

The behaviour is specified in `doc/spec.rst`, and everything seen at the ports and
registers in `doc/interface.rst`.

## Features that work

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
- Status registers: identification, configuration, state, FIFO levels, occupancy and nine
  event counters.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| throughput, 32 tuples, 12,288 rules, 60% hits, output ready | at least 0.95 keys/clock | 1.000 keys/clock | `make test` (`line_rate`, `+RULES=12288`) |
| worst latency, same load | at most 64 cycles | 21 cycles | `make test` (`line_rate`, `+RULES=12288`) |
| rules placed of 12,288 | | 12,288 (1 in the CAM, none refused) | `make test` (`line_rate`, `+RULES=12288`) |
| throughput during a 256-command transaction | at least 0.90 keys/clock | 1.000 keys/clock | `make test` (`hitless_update`) |
| worst latency, worst-case stream at the proof size | at most 64 cycles | 47 cycles | `make test` (`worst_latency`, 4/2/4) |
| false-positive probes, 512 entries in one tuple | at most 2% | 1.57% (extra reads of true hits counted apart) | `make test` (`prefilter`) |
| rules placed before the first FULL, random rules | 16,384 | 14,179 (CAM full, 14,118 slots used) | `make test` (`capacity`) |
| throughput at the range ends (8/4/16, 32/4/16, 8/16/64, 16/8/32, 512 rules) | at least 0.95 keys/clock | 1.000 keys/clock, 19 to 21 cycles | `make test` (`line_rate`, `+RULES=512`) |
| lint (Verilator -Wall, slang), shipped build, range ends and proof build | clean | clean | `make lint` |
| elaboration (latch, loop, undriven, multiple drivers, reset values) | none | none | `make elab` |
| Murphi models of the update protocol | no error | no error, 3.1 million and 71,000 states | `make model` |
| probe generation, exactly once in order, 64-cycle latency (proof size) | proved | bounded proofs, depths 24, 30 and 75 | `make formal` |
| Bloom no-negative property (proof size) | proved | not decided: the check is not reached within depth 45 | `make formal` |

The three bounded proofs replace the update engine's outputs with free values, so they hold
for any command sequence. The latency proof assumes the output always ready and keys every
cycle, and at depth 75 only keys accepted in the first cycles reach an age of 64.

## Checks

`make lint`, `make test`, `make elab` and `make mutants` run in CI (`.ci/run`), which takes
about 18 minutes on eight cores, more than the ten minutes it aims at, because of the
number of testbench configurations and the mutant rebuilds. `make test` builds each
testbench configuration once and runs every line of `dv/tests/tests.txt` and the two unit
benches, with assertions on and random initial state; it ends with a line
`N passed, N failed`. `make model` (Debian package rumur), `make formal` and `make synth`
run outside CI.

The mutant table `dv/mutants/mutants.tsv` holds 30 deliberate test bugs, drawn once by
`dv/mutants/draw.py`, each applied to a copy of the tree and run against the test the table
names. CI runs the rows of the units listed in `dv/mutants/enabled.txt`, whose own tests
kill all of their rows.

## Known issues

- The 64-cycle latency bound does not hold for adversarial key streams above the proof
  size. At 8 tuples and 4 banks a stream whose keys hit every tuple in one bank pair takes
  80 cycles (`make test`, `worst_latency` at 8/4/16, kept as a failing test). The
  specification's latency formula gives the bound for each size.
- The tables hold 14,179 random rules before the first FULL, not 16,384 (`make test`,
  `capacity`): two-choice buckets of two slots fill to about 89.7 percent at best.
- Relocation moves only committed entries, so a large rule set must be committed in parts.
- The Bloom no-negative proof is not decided (`make formal` fails on it): within depth 45
  no lookup reaches a live matching entry, so its check is never exercised.
- Full-design synthesis (`make synth`) did not finish: ABC mapping of about one million
  gates ran for more than an hour on eight cores, so there is no cell count, macro count or
  slack for the full design yet. Unit runs of the same flow (`make synth` with `DESIGN_NAME` and `CZA_FILE_LIST` naming one unit) at the slow corner had positive
  slack, the least being 45 ps in the update engine, where one gate drives the write data of
  all 32 counter macros. The flops of the bank queues (every probe carries the 310-bit key)
  and of the CAM make the design far larger than a single layout run can take.
- Mutants that no test kills yet, so their units are not in `dv/mutants/enabled.txt`
  (`make mutants` with every unit enabled, outside CI): M11, M20 and M27 in the command
  processor, M24 in the CAM free-entry finder, and M05 in cleanup, whose test ran into the
  wall-clock limit instead of its cycle watchdog. M13 and M26 are equivalent and waived in
  `dv/mutants/waived.txt`.
- Relocation depths 1 and 2 are not exercised by the tests; the shipped depth 3 is.
- No coverage target yet.
