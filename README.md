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

This build runs the following through the issue port, the pipeline and the
retire port, checked against the reference model:

- Add and subtract in decimal64 and decimal128 (DPD) and binary128, every
  operand class including subnormals, infinities, NaNs and non-canonical
  declets, in all five rounding attributes and the dynamic one, with the five
  IEEE flags and precise traps.
- An eight-cycle pipeline (IS, then E1 to E8) that accepts one independent
  operation per cycle, with a hand-written compound adder (H0, H1, HC,
  injection rounding) shared by both radixes.
- 32 registers of 128 bits, host moves of 64-bit halves that merge, and the
  control register (trap enables, sticky flags, dynamic rounding).
- A 16-entry completion buffer, a 64-entry report queue with backpressure,
  and traps that discard every younger operation until the acknowledge.

The specification also covers the multipliers, the divide engine, the memory
port, the conversions and the remaining operations. They are not built yet
(see the known issues).

## Build status

| Unit       | Status                                                    |
|------------|-----------------------------------------------------------|
| rdq_iss    | built, tested at the top level (multiply, divide and load inputs tied off) |
| rdq_rf     | built (write port 1 tied off), memory queues not built    |
| rdq_unp    | built, unit and top-level tests                           |
| rdq_aln    | built for add and subtract, unit and top-level tests      |
| rdq_add    | built, unit and top-level tests                           |
| rdq_rnd    | built, unit and top-level tests                           |
| rdq_pak    | built, unit and top-level tests                           |
| rdq_bmul   | not built                                                 |
| rdq_dmul   | not built                                                 |
| rdq_ddiv   | not built                                                 |
| rdq_bdiv   | not built                                                 |
| rdq_top    | built, all final ports, memory request held idle          |

## Measured results

The targets are those of the specification. Each figure names the make target
that measured it. Synthesis figures are for the ASAP7 slow corner at
2353 ps.

| Figure                                        | Target          | Measured                                   | Make target |
|-----------------------------------------------|-----------------|--------------------------------------------|-------------|
| Pipeline latency, IS to result                | 8               | 8 for every operation, spread 0            | test        |
| Dependent issue interval at the ports         | 8               | 8 for ADD and SUB in all three formats     | test        |
| Independent pipeline operations accepted      | 1 per cycle     | 1.00 per cycle                             | test        |
| Binary128 multiply latency, interval          | 13, 7           | not built                                  |             |
| Binary128 fused multiply-add latency          | 16              | not built                                  |             |
| Decimal128 and decimal64 multiply latency     | 42, 24          | not built                                  |             |
| Decimal128 and decimal64 divide latency       | 48, 28          | not built                                  |             |
| Binary128 divide and square root latency      | 66              | not built                                  |             |
| Clock, full design synthesized                | 425 MHz         | met, 10.7 ps slack by the layout estimate, 13.9 ps before buffer repair, 75,934 cells | synth |
| Clock, placed and routed per unit             | 425 MHz         | not run                                    | pnr         |
| Line and branch coverage, all tests           | 90 %            | 97.7 % lines, 98.4 % branches              | coverage    |
| Mutants caught of 30                          | 30 (2 waived)   | not run                                    | mutants     |
| Completion buffer, scoreboard and queue proofs | every property proved | 4 proofs unbounded by induction, 1 cover run, at full size | formal |

The latency and throughput lines are printed by `test_top_perf` and by the
latency monitor of every top-level test as `LATENCY`, `INTERVAL` and
`THROUGHPUT` lines. Coverage runs outside `make test`, under Verilator, and
is not yet a CI step.

## Known issues

- Every operation other than ADD, SUB, the host moves, RDCR and WRCR is not
  built. This build traps them with cause ILL, which departs from the
  specification's opcode table.
- The memory port is idle: `mreq_valid` stays low and responses are ignored,
  because the load and store queues are not built.
- Three top-level tests fail and are listed in `dv/known_failures.txt`
  (`test_trap_underflow`, `test_trap_divide_by_zero`, `test_foldown_clamp`).
  They need MUL, DIV and SCALEB, which are not built. Add and subtract can
  never raise underflow or divide-by-zero or need a fold-down.
- Coverage is below 90 % in `rdq_iss_dec.v`, `rdq_iss_slot.v`,
  `rdq_iss_cb.v` and `rdq_rf.v`, on logic for the units that are not built
  (multiplier slot, divide and load write-back, register write port 1).
- Under Verilator the testbench's checks for X on outputs cannot fail, so
  they only take effect in the team simulator.
- Timing is met with little slack by the synthesis estimate. The worst paths
  are in the rounder's zero exponent (`rnd_qz_e7`) and the adder's normalize
  shift (`add_nsh_e6`). Place and route, hold timing and the fast corner have
  not been run.

## Running

```
make lint test elab
```

`make synth`, `make coverage` and `make formal` run outside CI. `tools/README.rst` lists the
tool that runs each step and its version.
