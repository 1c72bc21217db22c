# Rochava-DFPU

Rochava-DFPU is a decimal and binary quad-precision floating-point coprocessor
in Verilog-2005, one instance per core, on the core clock at 425 MHz. The
ports, encodings and numerics are specified in `doc/interface.rst`, the
microarchitecture in `doc/architecture.rst`, the design review in
`doc/design_review.rst` and the test plan in `doc/test_plan.rst`. Software
uses the encodings in `sw/rdq_regs.h`.

## Block diagram

```
  issue port                                                 retire port
      |                                                           ^
      v                                                           |
  +-----------------------------------------------------------------------+
  | rdq_iss   issue queue, scoreboard, completion buffer, report queue    |
  +-----------------------------------------------------------------------+
      |                                       ^     ^         ^
      v                                       | E8  | divide  | load
  +------+-----+--------+---------+--------+-----+    |         |
  |  IS  | E1  | E2  E3 | E4  E5  | E6  E7 | E8  |    |         |
  |      | unp | aln    | add     | rnd    | pak |    |         |
  +------+-----+--------+---------+--------+-----+    |         |
           |                ^                         |         |
           +--> rdq_bmul ---+                         |         |
           +--> rdq_dmul ---+                         |         |
           +--> rdq_ddiv, rdq_bdiv -------------------+         |
                                                                |
  +-----------------------------------------------------------------------+
  | rdq_rf    32 x 128 registers, load queue, store queue, memory port    |
  +-----------------------------------------------------------------------+
                                  |     ^
                                  v     |
                          L1 request / response
```

## Features

This build runs the following through the issue port and the retire port,
checked against the reference model:

- Add, subtract, compare (quiet and signaling), min, max, class, round to
  integral (with and without inexact) and the sign operations in decimal64,
  decimal128 and binary128, and quantize, sameQuantum, scaleB and logB in
  decimal64 and decimal128, in every operand class (subnormals, infinities,
  NaNs with payloads, non-canonical declets) and all five rounding attributes
  and the dynamic one, with the five IEEE flags and precise traps.
- Multiply in all three formats, binary128 fused multiply-add, decimal64 and
  decimal128 divide, binary128 divide and square root.
- Widening and narrowing among decimal32, decimal64 and decimal128 and
  between binary64 and binary128, and signed and unsigned 64-bit integer
  conversions to and from every arithmetic format.
- An eight-cycle pipeline (IS, then E1 to E8) that accepts one independent
  operation per cycle, with a hand-written compound adder (H0, H1, HC,
  injection rounding) shared by both radixes. The multipliers and the divide
  engine hand their results to the pipeline's fourth stage in a reserved
  cycle, so every class has one fixed latency.
- Divides and square roots that cannot trap commit early, so the pipeline
  keeps issuing for the whole divide.
- 32 registers of 128 bits, host moves of 64-bit halves that merge, the
  control register, loads and stores of 4, 8 and 16 bytes through the tagged
  L1 port with 8 loads outstanding and responses in any order, a 16-entry
  completion buffer, a 64-entry report queue and traps that discard every
  younger operation, load and store.

## Build status

| Unit       | Status                                                         |
|------------|----------------------------------------------------------------|
| rdq_iss    | built, top-level tests and formal proofs                       |
| rdq_rf     | built, unit and top-level tests                                |
| rdq_unp    | built, unit and top-level tests                                |
| rdq_aln    | built, unit and top-level tests                                |
| rdq_add    | built, unit and top-level tests                                |
| rdq_rnd    | built, unit and top-level tests                                |
| rdq_pak    | built, unit and top-level tests                                |
| rdq_bmul   | built, unit and top-level tests                                |
| rdq_dmul   | built, unit and top-level tests                                |
| rdq_ddiv   | built, unit and top-level tests                                |
| rdq_bdiv   | built, unit and top-level tests                                |
| rdq_top    | built, all ports                                               |

## Measured results

The targets are those of the specification. Each figure names the make target
that measured it. Synthesis figures are for the ASAP7 slow corner at
2353 ps.

| Figure                                        | Target          | Measured                                   | Make target |
|-----------------------------------------------|-----------------|--------------------------------------------|-------------|
| Pipeline latency, IS to result                | 8               | 8 for every pipeline operation, spread 0   | test        |
| Dependent issue interval at the ports         | 8               | 8 for ADD, SUB and the half moves          | test        |
| Independent pipeline operations accepted      | 1 per cycle     | 1.00 per cycle                             | test        |
| Binary128 multiply latency, interval          | 13, 7           | 13 (spread 0), 7                           | test        |
| Binary128 fused multiply-add latency          | 16              | 16, spread 0                               | test        |
| Decimal integer conversion latency            | 13              | 13, spread 0                               | test        |
| Decimal128 and decimal64 multiply latency     | 42, 24          | 42 and 24, spread 0                        | test        |
| Decimal128 and decimal64 divide latency       | 48, 28          | 48 and 28, spread 0                        | test        |
| Binary128 divide and square root latency      | 66              | 66, spread 0                               | test        |
| Pipeline issue while a divide runs            | keeps issuing   | 0.98 per cycle (one slot per divide)       | test        |
| Load to use, response to dependent in IS      |                 | 1 cycle                                    | test        |
| Clock, full design synthesized                | 425 MHz         | met, 120.6 ps slack by the layout estimate, -164.5 ps before buffer repair, 170,745 cells | synth |
| Clock, placed and routed per unit             | 425 MHz         | not run                                    | pnr         |
| Line and branch coverage, all tests           | 90 %            | 99.9 % lines, 100.0 % branches (top-level tests alone 99.9 % and 99.9 %) | coverage |
| Mutants caught of 30                          | 30 (2 waived)   | 30 of 30, none waived                      | mutants     |
| Issue unit proofs                             | every property proved | 6 proofs by k-induction and 3 cover runs, all pass | formal |

The latency and throughput lines are printed by `test_top_perf` and by the
latency monitor of every top-level test as `LATENCY`, `INTERVAL` and
`THROUGHPUT` lines. `test_top_perf` also shows one operation a cycle for
every pipeline operation and format.

## Known issues

- The decimal integer conversions use their own iterative datapath in
  `rdq_bmul`, not the Booth array that the requirements name for them.
- The binary multiplier's carry-save compression is 133 bits wide, not the
  130 bits of the requirements, because the sign-extension constants keep
  every compressor input non-negative.
- Timing is met only by the synthesis estimate after buffer repair. Before
  repair the worst path runs from the E2 control line through the binary
  multiplier's start select into its E4 sticky flop (-164.5 ps). That path
  cannot occur in operation, because a start and a last iteration never
  share a cycle, but it carries no timing exception. The rounder alone
  meets the clock with 2.8 ps to spare (synthesis of `rdq_rnd` by itself).
  Place and route, hold timing and the fast corner have not been run.
- `rdq_aln`, `rdq_add` and `rdq_rnd` have grown to 800 to 1,000 lines each,
  past the size at which the house style splits a module, and are not split
  yet.
- `retire_valid` is formed from the report queue's pending bits through a
  64-entry select, not straight from a flop.
- After a trap, a cancelled engine operation keeps its pipeline slot and its
  engine busy until its result would have arrived. Only throughput after a
  trap is affected.
- `obs_stall_struct` does not count the wait of a `WRCR`.
- The proofs of the whole issue unit keep engine, load and store operations
  out of IS by a constraint. The engine slot records and the report queue
  with its placeholders are proved on their own, and the early-commit state,
  register write port 1 and the flush that spares a divide are checked by
  bound assertions in simulation only.
- Line and branch coverage is counted by Verilator per statement block, and
  the test plan's cover points are reached by directed tests rather than
  collected as functional coverage.
- Under Verilator the testbench's checks for X on outputs cannot fail, so
  they only take effect in the team simulator.

## Running

```
make lint test elab mutants formal coverage
```

CI (`.ci/run`) runs these six targets. `make synth` runs outside CI.
`tools/README.rst` lists the tool that runs each step and its version.
