# Rochava-DFPU

Rochava-DFPU is a decimal and binary quad-precision floating-point coprocessor
in Verilog-2005, one instance per core, on the core clock at 425 MHz. The
ports, encodings and numerics are specified in `doc/interface.rst`, the
microarchitecture in `doc/architecture.rst`, and the design review in
`doc/design_review.rst`. Software uses the encodings in `sw/rdq_regs.h`.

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

This is the scope of the design. Nothing in it has been verified yet.

- IEEE 754-2008 decimal64 and decimal128 in DPD encoding, and binary128.
- 32 registers of 128 bits, with host moves of 64-bit halves.
- An issue stage and an eight-stage pipeline that takes one add, subtract,
  compare or quantize per cycle, with subnormals in hardware.
- Radix-4 Booth binary multiplier with fused multiply-add, and a decimal
  multiplier.
- Separate decimal and binary divide engine with square root, running beside
  the pipeline.
- A 16-entry completion buffer with in-order retirement and precise traps.
- A tagged L1 memory port for loads and stores of 4, 8 and 16 bytes.
- Conversions among decimal32, decimal64 and decimal128, between binary64 and
  binary128, and between 64-bit integers and each arithmetic format.

## Build status

Every unit is in progress.

| Unit       | Status      |
|------------|-------------|
| rdq_iss    | in progress |
| rdq_rf     | in progress |
| rdq_unp    | in progress |
| rdq_aln    | in progress |
| rdq_add    | in progress |
| rdq_rnd    | in progress |
| rdq_pak    | in progress |
| rdq_bmul   | in progress |
| rdq_dmul   | in progress |
| rdq_ddiv   | in progress |
| rdq_bdiv   | in progress |
| rdq_top    | in progress |

## Measured results

The targets are those of the specification. A figure is entered here only
with the make target that measured it.

| Figure                                         | Target          | Measured          | Make target |
|------------------------------------------------|-----------------|-------------------|-------------|
| Pipeline latency, independent issue interval   | 8, 1            | not measured yet  | test        |
| Binary128 multiply latency, interval           | 13, 7           | not measured yet  | test        |
| Binary128 fused multiply-add latency           | 16              | not measured yet  | test        |
| Decimal128 multiply latency                    | 42              | not measured yet  | test        |
| Decimal64 multiply latency                     | 24              | not measured yet  | test        |
| Decimal128 divide latency                      | 48              | not measured yet  | test        |
| Decimal64 divide latency                       | 28              | not measured yet  | test        |
| Binary128 divide and square root latency       | 66              | not measured yet  | test        |
| Latency spread per class                       | 0               | not measured yet  | test        |
| Clock, full design synthesized                 | 425 MHz         | not measured yet  | synth       |
| Clock, placed and routed per unit              | 425 MHz         | not measured yet  | pnr         |
| Line and branch coverage                       | 90 %            | not measured yet  | coverage    |
| Mutants caught of 30                           | 30 (2 waived)   | not measured yet  | mutants     |

## Known issues

The list is empty. Failing tests, missed targets and features not yet built
are added here, one line each with its reason.

## Running

```
make lint test elab
```

`tools/README.rst` lists the tool that runs each step and its version.
