# Rochava-DFPU

Rochava-DFPU is a decimal and binary quad-precision floating-point coprocessor
in Verilog-2005, one instance per core, on the core clock at 425 MHz. The
ports, encodings and numerics are specified in `doc/interface.rst`, the
microarchitecture in `doc/architecture.rst`, the design review in
`doc/design_review.rst` and the test plan in `doc/test_plan.rst`. Software
uses the encodings in `sw/rdq_regs.h`.

This tree is release 1.2 with one feature added: residue checks on the
arithmetic datapaths and parity on the register values, which detect
hardware faults and trap with two new causes. It is not called release 1.3,
because two targets are missed (known issues): a flip into a covered flop of
the binary divider's root registers can leave a wrong root with no trap
(found by the fault campaign with its second seed), and the full design
misses 425 MHz in synthesis, although every unit meets it in its own layout
(with port budgets of which some pairs between units do not fit one cycle).
Toggle coverage was not measured on this tree. The seed sweep, the fault
campaign and the 2-core CI run were measured on trees that differ from this
one only as the known issues state (synthesis attributes, an equivalent
rewrite of one register load, two known-failing bench cases). No data
corruption or hang of a fault-free run is known.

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
           +--> rdq_bmul ---+  (multiply, FMA,        |         |
           |                |   radix conversions)    |         |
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
- Multiply, fused multiply-add, divide and square root in decimal64,
  decimal128 and binary128.
- Widening and narrowing among decimal32, decimal64 and decimal128 and
  between binary64 and binary128, and signed and unsigned 64-bit integer
  conversions to and from every arithmetic format.
- Correctly rounded conversions between the decimal formats (decimal32,
  decimal64, decimal128) and the binary formats (binary64, binary128) in
  both directions, all twelve pairs, with one rounding in every attribute,
  subnormal sources and results, the preferred exponent of exact decimal
  results, and the five flags with precise traps. They run in the binary
  multiplier through a 256-bit power-of-five table, a serial multiplier and
  an exact-run test, with fixed latencies of 42 (decimal to binary) and 46
  (binary to decimal) cycles.
- Decimal fused multiply-add in the decimal multiplier, with one rounding of
  the exact product plus the addend in a 104-digit field, cancellation to a
  subnormal or exact zero at no extra cost, and fixed latencies of 46
  (decimal128) and 28 (decimal64) cycles. Decimal square root in the decimal
  divider's digit recurrence, one root digit a cycle, exact roots at the
  preferred exponent, and the divide's latencies of 48 and 28 cycles. Both
  take every operand class and rounding attribute, with precise traps, and a
  square root that cannot trap commits early as a divide does.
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
  completion buffer, a report queue of 64 reports whose retire port is driven
  from flops, and traps that discard every younger operation, load and store.
- Error detection (`doc/interface.rst` section 16, `doc/architecture.rst`
  section 10). Every register value carries one even-parity bit per 32-bit
  word from the E8 result or the load response through the completion
  buffer, the register file, the store queue and the operand path, and is
  checked in E1 over the words each operation reads, at commit over the
  words of a host result, and before and while a store is offered, which
  drives each word from the good one of two held copies. Residue checks
  (modulo 9, 15 and 3) cover the compound adder with a copy of its registered
  carry nodes, the binary product, FMA fold and converters, the decimal
  product, multiples and FMA fold, and both dividers in divide and square
  root, with the held operands and multiples checked after their last use
  against residues taken before they were captured, and the quotient or
  root register checked against a running residue of its selected digits.
  A failure traps precisely with `PAR` or `CHK` and a mask in `retire_host`.
  The check of an early-committed divide and of a committed store's data are
  deferred errors that discard every uncommitted operation. No check adds a
  cycle or changes a result, flag or latency of a fault-free run.

Decimal FMA and square root were illegal in release 1.1. The tests that
expected them to trap as illegal now expect their results: the testbench's
table of legal formats (`dv/tb/rdq_tb/encodings.py`), which the class sweep
and every-opcode test of `test_top_cover` and the illegal draws of the random
streams use, the model's list of illegal encodings
(`dv/model/tests/test_model.py`) and the decimal multiplier bench's list of
operations that the unit must ignore (`dv/units/dmul/test_dmul.py`). D32 and
B64 FMA and square root still trap as illegal.

## Measured results

The targets are those of the specification. Each figure names the make target
that measured it. Timing figures are for ASAP7 at 2353 ps (425 MHz).

| Figure                                        | Target          | Measured                                   | Make target |
|-----------------------------------------------|-----------------|--------------------------------------------|-------------|
| Pipeline latency, IS to result                | 8               | 8 for every pipeline operation, spread 0   | test        |
| Dependent issue interval at the ports         | 8               | 8 for ADD, SUB and the half moves          | test        |
| Independent pipeline operations accepted      | 1 per cycle     | 1.00 per cycle for every pipeline operation and format | test |
| Binary128 multiply latency, interval          | 13, 7           | 13 (spread 0), 7                           | test        |
| Binary128 fused multiply-add latency          | 16              | 16, spread 0                               | test        |
| Decimal integer conversion latency            | 13              | 13, spread 0                               | test        |
| Decimal128 and decimal64 multiply latency     | 42, 24          | 42 and 24, spread 0                        | test        |
| Decimal128 and decimal64 divide latency       | 48, 28          | 48 and 28, spread 0                        | test        |
| Decimal128 and decimal64 fused multiply-add latency | 46, 28 at most, spread 0 | 46 and 28, spread 0             | test        |
| Decimal128 and decimal64 square root latency  | 48, 28 at most, spread 0 | 48 and 28, spread 0               | test        |
| Binary128 divide and square root latency      | 66              | 66, spread 0                               | test        |
| Pipeline issue while a divide runs            | keeps issuing   | 0.98 per cycle (one slot per divide)       | test        |
| Decimal to binary conversion latency (CVDB)   | 48 at most, spread 0 | 42, spread 0                          | test        |
| Binary to decimal conversion latency (CVBD)   | 48 at most, spread 0 | 46, spread 0                          | test        |
| Issue behind a conversion                     | stalls counted  | 15 adds complete behind it, then 28 (CVDB) or 32 (CVBD) stall cycles until its result, 0.59 and 0.56 per cycle over 41 adds | test |
| Conversion table width against the worst cases | 8 bits of margin | W = 256, smallest margin 13.52 bits (binary128 to decimal128), every pair holds | xcv-search |
| Square root selection thresholds               | hold in every step | every bound holds, smallest margin 0.09 of the digit weight (second step) | dsqrt-bounds |
| Top-level, unit and model tests               | all pass        | 901 passed, 0 failed, 2 known failures (the two divider bench cases of a root register flip below the digit place, known issues); the model tests, the unit benches and the top-level modules, the fault modules included | test |
| False alarms of the checks                    | none            | no `CHK` or `PAR` report and no check output high in any fault-free test: every bound checker asserts its unit's check outputs low, and the scoreboard reports an unpredicted `CHK` or `PAR` trap | test |
| Checks that fire on an injected fault         | each check in each radix and format it serves | every check fails at least once in the top-level fault modules (`test_top_err_*` and `test_top_iss_errors`, 6 modules, 52 tests, the divider checks' capture-cycle and residue-alias cases included) and every covered flop group in the unit benches, both deferred cases included | test |
| Silent corruption from a flip in covered state | none           | seed 1: 0 of 2,000 flips (544 detected, 1,456 masked); seed 2 (`FAULT_SEED=2`): 1 of 2,000, `u_div.u_bdiv.bdiv_qm[59]` during a binary128 square root (574 detected, 1,425 masked). Missed (known issues) | faults |
| Silent corruption from a flip in uncovered state | reported, no target | 10 of 500 flips (2.0 %) with seed 1 and with seed 2 | faults |
| Residue generator equal to the value modulo m | every width used | proved for every width the RTL instantiates, modulo 9, 15 and 3, signed and unsigned, and the residue product for all 256 input pairs (18 runs) | formal |
| Seed sweep, 20 seeds                          | no mismatch, spread 0 | 520 tests, 1,743,566 operations, 0 mismatches, no check report, spread 0 for every class | sweep |
| Clock, full design synthesized                | 425 MHz         | missed: layout estimate -217.4 ps and the whole netlist -372 ps, 277,058 cells; best at high effort: estimate +2.9 ps, whole netlist -207 ps (known issues). Release 1.2: met by the estimate (99.3 ps) | synth |
| Clock, placed and routed per unit             | 425 MHz, WC and BC, setup and hold | 34 of 34 runs pass (`rdq_iss` as 11 parts, `rdq_bmul` as 4, `rdq_dmul` as 6, `rdq_div` as 3, four whole-unit checks and 6 units); every net routed, 0 router violations, no negative setup or hold slack at WC or BC | pnr |
| Routed netlists equal to the RTL              | every run       | 34 of 34 runs proved, the four whole-unit runs included | pnr-equiv |
| Synthesized top, one mixed top-level test     | passes          | passes (`test_random_mixed`, 165 operations, 0 mismatches, no check report) | gls |
| Synthesized top from X, control outputs after reset | all known | all known in each of the 64 cycles after reset (`test_top_xstart` on the netlist) | gls |
| Line and branch coverage, top-level tests     | 90 %            | 99.7 % lines (4,207 of 4,220), 99.8 % branches (1,717 of 1,720), fault modules included | coverage |
| Cover points of the test plan                 | every point hit | 1,544 of 1,544 bins hit, none excluded | coverage |
| Toggle coverage, top-level tests              | no target       | not measured on this tree: the build with every net public did not finish its runs on 2 shared cores (known issues). Release 1.2 RTL: 96.2 % of toggle points (544,103 of 565,398) | coverage-toggle |
| Mutants caught of 56 (30, 8 in the radix conversions, 8 in decimal FMA and square root, 10 in error detection) | every row, at most 2 waived | 54 of 56 killed, M32 and M58 waived with their reasons (`dv/mutants/waivers.txt`) | mutants |
| Proofs of the issue unit                      | every property proved | 12 of 12 runs pass: 8 k-induction proofs and 4 cover runs, with the error rules (an entry with an error writes nothing, nothing commits in the cycle of a deferred error, an early commit waits for the E1 parity result) | formal |
| CI run (`.ci/run`), 8 cores                   | 30 min          | 8 min 47 s wall, 57.5 min user plus system time, all six targets pass | all six |
| CI run (`.ci/run`), 2 cores (taskset)         | 90 min, 150 min CPU | 60 min 31 s wall, 117.9 min user plus system time, all six targets pass, while other jobs ran on the other six cores (release 1.2: 26 min 1 s, 51.4 min) | all six |

The latency and throughput lines are printed by `test_top_perf` and by the
latency monitor of every top-level test as `LATENCY`, `INTERVAL` and
`THROUGHPUT` lines.

### Seed sweep

`make sweep` runs the random top-level tests over seeds 1 to 20 with 20,000
operations per random stream, where CI runs 6,000 on seed 1. The tests are
every test of `test_top_random`, and `test_early_ack_random`,
`test_mem_random`, `test_mem_errors`, `test_mul_random`, `test_mul_mix`,
`test_ops_random`, `test_div_random`, `test_retire_patterns`,
`test_retire_across_trap`, `test_reset_mid_traffic`, `test_random_pool`,
`test_xcv_random`, `test_xcv_exponent_sweep`, `test_dfma_random`,
`test_dfma_alignment`, `test_dfma_preferred_exponent`,
`test_dfma_cancellation`, `test_dsqrt_values` and `test_dfma_trap_enables`.
At this length the five grids of `test_top_dfma` run whole, where CI runs a
fixed sample of each (every case, in three of the ten attributes).
Every random stream carries radix conversions and decimal FMA and square
root. On this tree's RTL it ran 520 tests with 1,743,566 operations, and
found no failure, no mismatch and no check or parity report, since every
bound checker asserts its unit's check outputs low. It ran as two halves of
10 seeds side by side (`SWEEP_SEEDS`), 3 jobs each, on 6 cores shared with
other jobs, in 1 h 56 min of wall time, and `dv/sweep_summary.py` gave the
figures over all 20 seeds. The RTL differs from this tree's only in the
synthesis attributes that keep some check flops apart. Release 1.2 took
32 min 55 s. Load latency has no fixed value.

| Class   | Shortest | Longest | Operations |
|---------|----------|---------|------------|
| pipe    | 8        | 8       | 1,384,766  |
| bmul    | 13       | 13      | 5,629      |
| fma     | 16       | 16      | 5,689      |
| dcvt    | 13       | 13      | 41,305     |
| cvdb    | 42       | 42      | 10,102     |
| cvbd    | 46       | 46      | 9,679      |
| dmul16  | 24       | 24      | 5,840      |
| dmul34  | 42       | 42      | 6,522      |
| dfma16  | 28       | 28      | 39,648     |
| dfma34  | 46       | 46      | 52,750     |
| ddiv16  | 28       | 28      | 4,595      |
| ddiv34  | 48       | 48      | 5,705      |
| dsqrt16 | 28       | 28      | 18,168     |
| dsqrt34 | 48       | 48      | 19,013     |
| bdiv    | 66       | 66      | 8,815      |
| load    | 4        | 385     | 25,133     |

### Conversion precision

`make xcv-search` bounds, for each of the twelve pairs and every source
exponent, the smallest non-zero distance of a source value to a rounding
boundary of the destination, relative to the value. The table width W = 256
keeps the product's error (below 2^-255) under every bound with at least 8
bits to spare when the bound is 2^-247 or larger. The bounds in the
destination's range are listed below, with the margin over the product
error. Its results are in `rtl/gen/xcv_search.txt` and its method in
`doc/architecture.rst` section 13.

| Pair          | Bound      | Margin (bits) |
|---------------|------------|---------------|
| D32 to B64    | 2^-83.77   | 171.23        |
| D32 to B128   | 2^-142.86  | 112.14        |
| D64 to B64    | 2^-115.01  | 139.99        |
| D64 to B128   | 2^-175.40  | 79.60         |
| D128 to B64   | 2^-174.03  | 80.97         |
| D128 to B128  | 2^-240.65  | 14.35         |
| B64 to D32    | 2^-86.62   | 168.38        |
| B64 to D64    | 2^-118.77  | 136.23        |
| B64 to D128   | 2^-180.44  | 74.56         |
| B128 to D32   | 2^-146.25  | 108.75        |
| B128 to D64   | 2^-180.15  | 74.85         |
| B128 to D128  | 2^-241.48  | 13.52         |

### Place and route

`make pnr` synthesizes, places and routes each unit on its own on ASAP7 at
2353 ps, and checks setup and hold at the slow (WC) and fast (BC) corners.
Each corner is timed in a timing mode of its own, so the port clock takes
that corner's clock tree latency in hold repair and in the final report.
A run fails, and `make pnr` exits non-zero, when its synthesis or a stage
of the flow stops or times out, when its summary is missing or does not
parse, when a net is unrouted or the router leaves a violation, when a
clock of either corner does not have the period of 2353 ps or no path is
timed, and when a setup or hold slack is negative at WC or BC.

Port delays come from the stage that drives or takes each port at the top
and are listed in `syn/rdq_unit.sdc`. `rdq_iss`, `rdq_bmul`, `rdq_dmul` and,
with its residue checks, `rdq_div` pass 40,000 cells, so their submodules
run apart and a run of the whole unit serves as a check of its own glue
logic: `rdq_iss` as eleven parts, `rdq_bmul` as four (the array, the FMA,
the decimal integer conversions and the radix conversion block
`rdq_bmul_xcv`), `rdq_dmul` as six (the FMA placement, the multiples, the
digit sums, the window, the fold and the residue checks) and `rdq_div` as
three (the early-commit decision, the decimal and the binary divider). The
budgets of the submodules' ports are measured from a synthesis of their
unit by `make pnr-budgets`. The figures below are slack in ps from `make
pnr`, with the area of each run on release 1.2, and the wall time of each
run with 2 threads on a machine shared with other jobs. Every run was made
on this tree's RTL and constraints; the `rdq_iss` runs were made before the
constraint changes of the other units, whose rows they do not read. Every
routed netlist was proved equal to its RTL by `make pnr-equiv` (34 of 34
runs, the four whole-unit runs included).

| Run              | Synthesis cells | Routed cells | Area (um2) | Area, release 1.2 | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Result | Wall time (s) |
|------------------|-----------------|--------------|------------|-------------------|----------|---------|----------|---------|-----|----------|--------|---------------|
| rdq_iss_cb | 15,230 | 17,598 | 2,528.1 | 2,149.3 | 29.2 | 45.5 | 158.3 | 21.6 | 0 | 0 | pass | 151 |
| rdq_iss_rq | 20,274 | 21,535 | 3,153.1 | 3,024.3 | 199.5 | 49.2 | 333.1 | 20.9 | 0 | 0 | pass | 304 |
| rdq_iss_ctl | 3,463 | 4,256 | 607.0 | 588.6 | 37.8 | 16.0 | 125.3 | 9.6 | 0 | 0 | pass | 60 |
| rdq_iss_is | 2,324 | 4,068 | 484.9 | 423.4 | 146.7 | 20.0 | 199.1 | 18.5 | 0 | 0 | pass | 113 |
| rdq_iss_cm | 377 | 498 | 40.6 | 37.7 | 86.5 | 10.0 | 132.5 | 10.0 | 0 | 0 | pass | 63 |
| rdq_iss_sb | 1,747 | 1,874 | 246.4 | 243.9 | 119.4 | 38.3 | 267.6 | 29.0 | 0 | 0 | pass | 57 |
| rdq_iss_iq | 702 | 947 | 129.6 | 121.1 | 203.2 | 12.4 | 277.3 | 16.7 | 0 | 0 | pass | 47 |
| rdq_iss_slot | 515 | 589 | 79.0 | 79.3 | 258.1 | 36.8 | 429.7 | 21.1 | 0 | 0 | pass | 147 |
| rdq_iss_div | 92 | 159 | 18.5 | 18.5 | 102.1 | 22.2 | 190.6 | 19.5 | 0 | 0 | pass | 145 |
| rdq_iss_dec | 107 | 158 | 13.4 | 13.2 | 131.0 | 82.4 | 309.7 | 45.9 | 0 | 0 | pass | 131 |
| rdq_iss_cr | 101 | 138 | 12.9 | 12.9 | 43.2 | 37.0 | 130.9 | 25.0 | 0 | 0 | pass | 118 |
| rdq_rf | 30,945 | 36,254 | 5,578.1 | 5,071.7 | 53.3 | 36.3 | 93.8 | 18.4 | 0 | 0 | pass | 848 |
| rdq_unp | 2,441 | 2,924 | 329.4 | 329.4 | 245.7 | 32.3 | 324.7 | 23.3 | 0 | 0 | pass | 87 |
| rdq_aln | 8,415 | 9,550 | 1,153.3 | 1,153.3 | 334.9 | 30.8 | 656.0 | 12.7 | 0 | 0 | pass | 232 |
| rdq_add | 15,867 | 18,018 | 2,009.1 | 1,197.0 | 70.9 | 34.5 | 799.8 | 9.9 | 0 | 0 | pass | 614 |
| rdq_rnd | 10,538 | 11,803 | 1,358.3 | 1,358.3 | 295.6 | 10.9 | 373.7 | 12.3 | 0 | 0 | pass | 378 |
| rdq_pak | 728 | 1,047 | 95.5 | 94.7 | 217.2 | 79.1 | 864.5 | 44.4 | 0 | 0 | pass | 20 |
| rdq_bmul_arr | 3,917 | 4,686 | 622.1 | 653.6 | 30.4 | 88.0 | 470.6 | 49.0 | 0 | 0 | pass | 74 |
| rdq_bmul_fma | 18,374 | 19,652 | 2,392.0 | 2,112.0 | 64.3 | 31.1 | 103.0 | 10.7 | 0 | 0 | pass | 254 |
| rdq_bmul_cvt | 6,727 | 7,184 | 790.0 | 592.4 | 61.6 | 21.9 | 138.6 | 15.0 | 0 | 0 | pass | 121 |
| rdq_bmul_xcv | 32,846 | 34,853 | 4,239.1 | 3,578.3 | 52.7 | 33.6 | 108.4 | 13.6 | 0 | 0 | pass | 290 |
| rdq_dmul_fma | 10,087 | 11,953 | 1,574.9 | new | 267.2 | 31.0 | 343.1 | 10.2 | 0 | 0 | pass | 120 |
| rdq_dmul_mult | 1,330 | 2,003 | 161.5 | new | 681.2 | 68.1 | 991.0 | 39.0 | 0 | 0 | pass | 58 |
| rdq_dmul_sums | 3,505 | 4,796 | 482.5 | new | 698.3 | 90.0 | 1,359.3 | 47.9 | 0 | 0 | pass | 75 |
| rdq_dmul_win | 2,774 | 3,325 | 327.9 | new | 404.5 | 137.9 | 1,103.7 | 71.6 | 0 | 0 | pass | 92 |
| rdq_dmul_fold | 13,173 | 15,057 | 1,858.2 | new | 154.4 | 13.7 | 263.1 | 13.8 | 0 | 0 | pass | 143 |
| rdq_dmul_res | 6,320 | 9,414 | 943.5 | new | 79.8 | 31.2 | 171.4 | 19.0 | 0 | 0 | pass | 138 |
| rdq_div_ec | 183 | 291 | 29.5 | new | 515.0 | 13.6 | 1,345.2 | 15.0 | 0 | 0 | pass | 56 |
| rdq_ddiv | 32,203 | 34,003 | 4,025.6 | new | 86.3 | 39.6 | 175.4 | 15.2 | 0 | 0 | pass | 345 |
| rdq_bdiv | 7,734 | 8,393 | 1,020.2 | new | 97.7 | 32.4 | 177.0 | 16.5 | 0 | 0 | pass | 101 |
| rdq_iss, whole | 45,373 | 51,366 | 7,260.5 | 6,611.3 | 92.5 | 40.0 | 211.6 | 9.6 | 0 | 0 | pass | 438 |
| rdq_bmul, whole | 69,593 | 73,172 | 8,893.4 | 7,372.7 | 129.3 | 44.8 | 216.7 | 13.5 | 0 | 0 | pass | 328 |
| rdq_dmul, whole | 44,440 | 48,674 | 6,282.5 | 5,193.3 | 125.8 | 37.8 | 215.5 | 10.4 | 0 | 0 | pass | 267 |
| rdq_div, whole | 39,972 | 42,889 | 5,127.4 | 3,815.4 | 69.0 | 38.6 | 218.7 | 13.5 | 0 | 0 | pass | 265 |

## Known issues

Timing and layout:

- Each layout corner is timed in a mode of its own that a hook builds again
  at the start of every stage, because neither the layout database nor the
  stage constraint files keep the modes. The constraint files that the flow
  writes at each stage come from the WC mode alone, so timing a final
  layout with one of them in a single mode shows the WC port clock latency
  at BC as well. Three runs end with hold slack below the 10 ps repair
  margin at BC, though positive: `rdq_iss_ctl` (9.6 ps), the whole-`rdq_iss`
  check (9.6 ps) and `rdq_add` (9.9 ps).
- The full design misses 425 MHz in synthesis (`make synth`), which release
  1.2 met by the layout estimate (99.3 ps). On this tree the layout
  estimate misses by 217.4 ps, on the new registered select of the decimal
  divider's operand trees (`u_div.u_ddiv.u_res.res_read_held` to
  `res_held_bad_t2`), and the tool's timing of the whole netlist misses by
  372 ps, with 277,058 cells. Before buffer repair the worst path misses by
  466.3 ps (`u_bmul.u_cvt.cvt_bcd[12]` to the converter check
  `u_cres.cres_result_s2[0]`, 52 levels). The same RTL before the `dont_touch`
  attributes gave -117.0 ps by the estimate and -204 ps for the whole, and
  the tree before the divider check changes -21.2 ps and -164 ps (the worst
  whole path from `u_dmul.dmul_run` into the decimal multiplier check,
  behind a select with a fanout of 52). A run at high effort (`SYNTH_EFFORT=high`, 268,446
  cells) met the estimate by 2.9 ps, and the whole netlist still missed by
  207 ps, the best figure of this tree. Every unit still meets
  setup and hold in its own layout (`make pnr`), so the misses come from
  the flat synthesis of the whole, where the tool trades spare time for
  area and the figure moves by 100 ps or more between runs of nearly equal
  RTL. `make synth` now fails on a miss of the tool's timing of the whole
  as well as on one of the estimate; release 1.2 was judged by the estimate
  alone. About 21 % of the gates come from the residue sums, by the tool's
  count. The synchronized reset drives 5,740 asynchronous resets unbuffered
  before layout, and 1,222 register bits became constants.
- The parts of `rdq_bmul` on the last iteration's path meet setup at WC
  with the least margin: `rdq_bmul_arr` (30.4 ps), `rdq_bmul_fma` (64.3 ps)
  and `rdq_bmul_xcv` (52.7 ps), with the residue checks and the budgets
  measured again for them. This path runs from `bmul_take_e2` through the
  Booth select, the array and the resolve adder of `rdq_bmul` into the
  product flops of the FMA and of the radix conversions. Before the residue
  checks the three parts met setup by 18.3, 23.4 and 26.3 ps, and on the
  first tree with the radix conversions they missed by 12.3, 6.6 and 4.7 ps.
  The run of the whole `rdq_bmul` meets setup with 129.3 ps to spare. The
  part budgets take the latest arrival and the earliest required time of
  each port from the unit's synthesis before buffer repair, and add 50 ps of
  wire at both ends of a part, so a path through two parts is charged that
  wire twice.
- The adder's check takes most of the adder's spare time: `rdq_add` meets
  setup at WC with 70.9 ps (423.7 ps before), on the check's own E5
  prediction tree, and its E4 pair residues sit behind the injection logic.
  The divider checks leave the decimal divider 86.3 ps and the whole
  `rdq_div` 69.0 ps (137.6 ps before the checks), and `rdq_iss_cb` meets setup with 29.2 ps once the
  host words check of the completion buffer was registered (its first
  layout missed by 59.6 ps on that check in front of the trap decision).
- The ports added with the error detection are budgeted in pairs, so that
  the driver's latest allowed arrival is no later than the arrival the
  taker assumes, except three. The store error `rf_st_error` is budgeted
  as an output of `rdq_rf` for 1,500 ps of logic behind it and as an input
  of `rdq_iss` arriving after 400 ps of logic. It does not come from flops
  alone: a layout of `rdq_rf` with the paired budget missed by 206.8 ps,
  with the port reached about 585 ps after the edge at WC through the word
  parity and send select of the store queue, and `rdq_iss` leaves about
  250 ps on its path from that input to the flush. The path from the store
  queue's flops through the issue unit's flush into the multipliers crosses
  three units, and the layouts check it only in parts, so it is not timed
  as a whole. `ldq_wb_par` and `add_chk_e8` come from flops, but reach their
  ports about 145 ps after the edge, against the 100 ps that a flop input
  row of the taker assumes, so the paired rows missed by about 50 ps in
  layout. This 45 ps gap holds for every flop input row of the file.
- Other pairs of rows between units also add up to less than one cycle,
  with logic in front of the driver's port in the RTL, so the unit layouts
  do not show that these paths fit between the units: `rf_rdata*`,
  `rf_raddr0`, `rf_lq_full` and `rf_sq_full`, `rf_st_accept`, the write
  enable, address and data of register file port 0 and the write enable
  and data of port 1, the load and store request ports, `iss_flush` into
  the register file and the multipliers, `iss_div_cancel`, and the divide
  engine's E4 result into the adder. The remaining pairs whose rows add up
  to less, the control line and the stage outputs into a flop input row
  among them, are driven straight from flops in the RTL (the multipliers'
  E4 results through the OR at the top, which the adder's row counts), so
  only the 45 ps gap above applies to them. This was found by adding the rows of every
  pair and reading the driver of each port bit in the RTL, without a
  timing run.
- The part budgets of `rdq_iss` are the output of `make pnr-budgets
  UNIT=rdq_iss` on commit 4e20b25, the tree with the error detection before
  the host words check of the completion buffer was registered. Measured
  again on this tree, the same target changes the figures of 226 of the 385
  rows and gives three output rows past one cycle (`ctl_div_e8` 2400 ps,
  `ctl_valid_all` and `div_early` 2410 ps), so the committed rows were kept.
  Two runs of the measure on this tree gave the same rows. The layouts of
  the parts and of the whole `rdq_iss` were made with the committed rows,
  and the run of the whole `rdq_iss` meets setup and hold at both
  corners.
- Hold uncertainty in `syn/rdq_unit.sdc` is 20 ps against 60 ps for setup.
- The radix conversion block `rdq_bmul_xcv` is placed and routed as one
  part of about 27,000 cells, with its table, serial multiplier and
  converters inside. Its own submodules were not run apart.
- The full top is not placed or routed. The unit budgets assume 50 ps of
  wire between units, and the GDS of the units is not merged. DRC is the
  router's own check only.

Design:

- The decimal integer conversions use their own iterative datapath in
  `rdq_bmul`, not the Booth array that the requirements name for them.
- The binary multiplier's carry-save compression is 133 bits wide, not the
  130 bits of the requirements, because the sign-extension constants keep
  every compressor input non-negative.
- The decimal multiplier retires its first multiplier digit in the multiples
  cycle, from the multiples that need no carry, and the other 15 or 33
  digits one per cycle after it.
- The binary multiplier's sticky bit for a folded tiny product relies on
  normalized significands, which `rdq_bmul_chk` asserts at the start of
  every binary128 multiply and fused multiply-add. The addend of a fused
  multiply-add is not checked, because that sticky bit does not use it.
- The restructured E2 logic of `rdq_aln` and the E6 and E7 logic of
  `rdq_rnd` equal the earlier logic only within the input ranges that the
  unpack unit produces (decimal exponent fields below 2^14, binary ones
  below 2^15, a decimal round position below 64). Bound assertions in
  `rdq_aln_chk` and `rdq_rnd_chk` check these ranges in every top-level
  test. The sign operations pass around the datapath and reach E6 with a
  round position of 64 or more, so they are left out of the check.
- After a trap, a cancelled engine operation keeps its pipeline slot, and
  its unit as long as it would have held it, as the specification states.
  Only throughput after a trap is affected.
- The exact-run test of the radix conversions is sound only as far as the
  worst-case search (`make xcv-search`) is right. The datapath takes a
  result as exact when the tested bits are all zeros or all ones down to
  248 bits below the product's leading one, and the search bounds every
  other source at least 2^-241.48 away from a boundary. The search takes
  the exact floor(e2 log10 2), which the datapath's constant equals over
  the binary128 exponent range, and each bound is pessimistic by up to one
  bit because it divides by the largest value of its group.
- A binary128 conversion window at exponent 16241 with bit 143 set and bits
  142 to 31 all ones would round up once more and wrap E6's exponent instead
  of overflowing. A window can lead at bit 143 there, but the overflow clamp
  hands over exactly 2^143, and the closest decimal128 value below 2^16385
  lies 2^-112.81 below it, more than one binary128 unit away. Bound
  assertions in `rdq_bmul_chk` check the exponent and the window of every
  binary128 conversion hand-over in every top-level test. This is simulation
  and the argument above, not a proof.
- A decimal FMA whose addend lies more than P + 1 digits above the
  product's top place clamps the addend and replaces the whole product by a
  sticky digit at the bottom of the 104-digit field. Keeping the product in
  the field beside the clamped addend gave wrong results in 32 of 2,740
  boundary cases (a 2P-digit product under an addend of 10^(P-1) in an
  effective subtraction), so the product is never kept there. Decimal64
  shares the decimal128 field and uses more of it than its own 3P + 2 = 50
  digits.
- The decimal square root's selection thresholds rest on the exact check of
  `make dsqrt-bounds` (smallest margin 0.09 of the digit weight, in the
  second step) and on bound assertions of the remainder and the estimate in
  `rdq_ddiv_chk`, which run in every top-level test. The check models the
  thresholds as written in `rdq_ddiv_root.v` and is not derived from the
  RTL.
- `rdq_iss.v` is 863 lines, of which about 435 are statements and instance
  connections. `rdq_aln_e2.v` and `rdq_rnd_e6.v` have about 530 and 510
  lines of logic.

Error detection:

- The fault campaign (`make faults`, seed 1) leaves no flip into a covered
  flop silent, but a second plan drawn with seed 2 (`make faults
  FAULT_SEED=2`) found one: `u_div.u_bdiv.bdiv_qm[59]`, flipped in cycle 27
  of its stream while the binary divider ran a binary128 `SQRT`, left the
  root wrong in its low 32 bits with good parity and no trap. It repeats
  alone (`make faults-replay`) and on the tree before the
  divider check changes. A binary root step forms its 2S term
  from the root register `bdiv_q` after a positive digit and from `bdiv_qm`
  after a negative one, and no check reads these registers during the
  steps. A flipped bit below the digit place in the register that a step
  reads changes the remainder of every later step and is overwritten in
  the registers when the digits reach it, so the running digit residue
  still matches the root register, and the error left in the final relation
  is a multiple of 15 (0x5B2615 times 2^136 here). The decimal root step
  has the same hole (`ddiv_quo_it` and `ddiv_quom_it` feed its 2S, 4S, 10S
  and 10SM terms, and the error can be a multiple of 9). The unit bench
  cases `test_div_fault_free_bits` (this flip and six more of its class)
  and `test_div_fault_free_digits_decimal` (two decimal64 roots) end with a
  wrong root and no report and are listed in `dv/known_failures.txt`. A
  compare of the register each root step reads with the running digit
  residue would close the hole, and was not built into this tree. The target of no silent corruption
  from covered state is therefore missed.
- The two decimal divider flips that were silent in the earlier campaign
  (`ddiv_norm1_e3[84]` in its capture cycle and `ddiv_quo_it[56]`, a root
  digit hidden by its residue) now trap with `CHK`. The divider checks take
  their operands' residues in E2 from the unpack flops and keep a running
  residue of the selected quotient or root digits, which the tail compares
  with the residue of the quotient register. The unpack flops that feed
  those residues are uncovered, so a flip there in E2 enters both the held
  operand and its reference residue and is not seen.
- The residue checks leave state uncovered that the campaign counts as
  uncovered: the aligner, the normalizer, the rounder's digit selection, the
  pack stage, exponents and control, the windows and hand-over flops of the
  engines, the decimal divider's normalize shift, the report queue and the
  control register (`doc/architecture.rst` section 10.7). The adder check
  does not judge operations on the special path (NaN and infinity operands,
  `MIN`, `MAX`, single-operand and host results) or the sign, class, move,
  memory and control operations. `BMUL` does not judge the decimal integer
  conversions, which run the array on operands they never read. The
  dividers do not judge special results or a zero quotient or root.
- A check misses an error that is a multiple of its modulus (9 or 15, 3 for
  the converters), such as two flips that together change a digit by 9 or
  15, and a flip in the top remainder digits or bits of a divider during
  its steps can still cancel through the remainder's extra wraps. Parity
  misses an even number of flips in one word. A flop that the datapath and
  its check read in the same cycle is blind in that cycle (`fma_f1_cfield`,
  `prod_y` in cycle 27, `xd2b_sig` in cycle 10), and the registered host
  words check of the completion buffer misses a flip in the commit cycle
  itself.
- A flip of an integer converter flop in cycle 7, after its result was
  taken, raises `BCVT` although the result is right, and a flip of a held
  divider operand after its last read raises `CHK` in the same way. A flip
  in a check's own flops can raise a check too.
- `mreq_lost_seen_q`, which keeps the store error of an offered store to one
  report, is not protected.
- The engine proofs read the error masks, the entry check and the E8 check
  mask from the issue unit's own flops, because independent models of them
  left the induction undecided after 22 minutes. They prove what the unit
  does with a recorded error, not that it records the right one, which the
  simulation checks.
- The sign bit of `NEG`, `ABS` and `CPSGN` on the pass line takes a parity
  formed from data in E1 and is not covered from there to E8.
- Area grows with the checks (`make pnr`): `rdq_add` from 1,197.0 to 2,009.1
  um2, `rdq_div` from 3,815.4 to 5,127.4 um2 (past 40,000 cells, so it is
  now placed and routed as three parts beside the whole unit), `rdq_dmul`
  from 5,193.3 to 6,282.5 um2 (placed and routed as six parts for the same
  reason), the whole `rdq_bmul` from 7,372.7 to 8,893.4 um2, `rdq_iss` from
  6,611.3 to 7,260.5 um2 and `rdq_rf` from 5,071.7 to 5,578.1 um2.

Verification:

- The fault campaign takes its flop list from Yosys with read_slang, an open
  tool, and classifies whole flops by name patterns (`dv/faults/covered.txt`).
  Synthesis was not tried for the list. A flip lands in a random cycle, so
  most covered flips meet no operation and end masked, and the silent count
  is the figure of interest. The load and store queue flips are the
  exception: their streams hold loads and stores, and each waits for a
  cycle in which its flop holds data (with seed 1, all 200 load queue
  flips and 198 of the 200 store queue flips found one). A flop that no pattern names is not flipped (the check
  flops of `u_add.u_res` and `u_div.u_ddiv.u_res`). Only seeds 1 and 2 were
  run. The bench samples the ports at the start of a cycle, so a flip in a
  cycle in which a port transfers misses that transfer, except at the
  request register.
- The directed divider fault tests (`test_top_err_divider`) take some flip
  cycles that `doc/architecture.rst` does not give from the campaign's
  records, and their back-to-back divides never reach the overlap that the
  divider checks guard, where the next divide's E2 falls in the E4 of the
  one before, because the second divide issues one class latency after the
  first.
- Toggle coverage (`make coverage-toggle`) was not measured on this tree.
  With every net public, Verilator first stopped on the flat residue trees
  of `rdq_res.v` and `rdq_add_res.v`, which `dv/coverage.vlt` now waives
  as it does the other trees. Its two builds of about 207 MB of C++ each
  then did not finish in 25 minutes on 2 shared cores, and with builds at
  `-O0` (19 minutes) the runs were too slow (`test_top_dfma` reached test 7
  of 17 in 32 minutes), so the run was stopped. The fault modules alone
  reached 552,306 of the 599,472 toggle points, a partial figure that
  cannot be compared with the 96.2 % of release 1.2.
- The fault campaign flips the flops of the RTL. A synthesis of the whole
  design before the attributes of the next item left 1,497 of the 38,475
  RTL flop bits out of the netlist (constants, flops merged with an equal
  twin, flops that nothing reads), 595 of them in the covered class, so
  some covered flips land in state that the silicon does not have.
- Synthesis merged check flops with the equal flops of their datapaths:
  the carry node copies of the binary FMA fold (which removed that carry
  node compare from the netlist), the decimal divider check's own copy of
  the remainder sign and its digit flops, and control flops of the decimal
  multiplier and radix converter checks. These are now kept apart by
  `dont_touch` attributes, and the unit layouts and the full synthesis of
  this tree hold them. The list of removed flops was read for check flops
  on the synthesis before the change, and no fault was injected at gate
  level.
- The coverage of `rdq_res.v` is 16 of 24 lines: the eight lines not
  counted are the body of its tree-size function, which runs only at
  elaboration.
- The fault-injection tests force or deposit flop values by name, so they
  depend on the flop names of `doc/architecture.rst` section 10, and under
  Verilator the forced nets are marked forceable in `dv/coverage_fault.vlt`.
- The exact offer cycle of a report is checked only for stores and
  early-committed divides. The testbench does not model the commit rule of
  `doc/interface.rst` section 4, which sets the offer cycle of every other
  report (review row R10). The specification does not give the cycle in
  which a divide or square root commits early, which takes one of the
  commit cycles, so the commit cycles of the operations behind such a
  divide are not fixed by it.
- The engine proofs check that no placeholder waits without a completer in
  simulation only. That a store placeholder completes once the L1 accepts
  the store is not proved. The progress bound, the issue queue model and the
  report order at the retire port are checked with engine traffic in
  simulation only. The report queue proof takes about 6 minutes of solver
  time.
- The operand source at issue (register file, buffer entry or forward) is
  not collected as a cover point.
- The equivalence check of the larger units needs the synthesis stages as
  hints. Without them the divide engine ended undecided after 2306 s.
- Every equivalence run takes the reference's unknown values as free and
  fails on RTL whose reference still has an unknown value. An `if` and
  `else if` chain on conditions that exclude each other gives the
  reference such a value, although it cannot be reached, so that shape is
  avoided in the RTL.
- The gate-level run keeps the latency monitor and the issue queue checks
  off, because the netlist keeps no observation nets.
- The testbench checks the control outputs for X after the first reset in
  every top-level test. It can fire only in the simulator runs of `make
  test`, which are four-state and start from X. Under Verilator (`make
  coverage`) and in the random-start runs of `test_top_basic` and
  `test_top_reset`, every bit starts from a random two-state value, so the
  check cannot fire there. In the gate-level run (`make gls`) the netlist
  starts from X, and `test_top_xstart` found every control output known in
  each of the 64 cycles after reset.
- The Verilator waivers of the unit include files would also hide a
  constant that no module uses.
- CI runs each random stream with 6,000 operations on seed 1, so a single
  CI run is less likely to meet a rare fault than the 20,000-operation
  streams of `make sweep`, which runs outside CI. The every-class test keeps
  at least 2,500 operations, a length checked by replaying its random draws
  for seeds 1 to 20 outside the simulator.
- The radix conversion tests take their expected values from the model,
  whose own tests compare it with MPFR. Decimal tininess before rounding
  and binary tininess after rounding are told apart only by directed tests,
  and the model's tests round results within one decade of 10^qmin by an
  explicit rule on MPFR's leading two digits. The conversion unit bench
  does not exercise a flush during a conversion or the dynamic attribute,
  which the top-level tests do. `test_top_xcv` runs every line of the exact
  and midpoint table but not in every attribute, and the eight closest hard
  cases of each pair. The gate-level stream was not checked for a
  conversion.
- The issue unit's proofs check a conversion's progress as its E4 arrival
  exactly k cycles after IS plus the four fixed stages, not as a cycle
  count per completion buffer entry, and the engine cover run (depth 34)
  cannot reach a conversion's E4 cycle. The slot cover run reaches it.
- The bound checkers judge nothing before the first clock edge that
  samples their unit's reset low, because the two-state runs of
  `make coverage` start every flop, input and the reset synchronizer at
  random values. Every bench holds reset over at least two edges. Before
  this change the Verilator runs passed `test_top_basic` with seed 1 only
  by chance (seeds 2, 4, 5, 6 and 7 failed at time 0).
- The covergroups and the line and branch points of `make coverage` also
  count the clock edges before the first reset: the first edge of each
  module, and the 25 random-input cycles of `test_random_initial_state`.
  A clocking event of the covergroups qualified by the first reset changed
  bin counts in both directions under Verilator, so it was not kept. The
  cover properties of the decimal multiplier and divider checkers do wait
  for the first reset.
- The coverage target builds the top with only the nets that the testbench
  reaches made public, so Verilator optimizes the rest; `make
  coverage-toggle` keeps every net public.
- The fault modules run in the coverage target on a second top build that
  defines `RDQ_FAULT_RUN` and makes public only the injection targets of
  `dv/coverage_fault.vlt`, the forced ones marked forceable, because a
  force through VPI acts as a deposit on any other variable.
- The coverage target runs the top-level tests alone. One branch arm
  (`rdq_ddiv.v` line 618, the exact arm of the preferred exponent) is
  reached only by the unit benches, which `make coverage-units` adds outside
  CI.
- Each mutant row names the quickest test found to kill it, picked among
  the tests of the modules that were timed: seven top-level modules, and
  the unit benches whose sources hold the mutated file. A quicker killer
  may exist elsewhere.
- In the default random mixes a decimal FMA or square root is about one of
  70 arithmetic operations, and `test_dfma_random` completes about 13
  operations of each new class at CI length and about 30 in the sweep. The
  directed tests of `test_top_dfma`, the unit benches and the model's own
  tests carry most of the FMA and square root cases. The alignment grid of
  `test_top_dfma` runs every addend distance from P + 3 above to 2P + 2
  below the product with six multiplicand-length pairs and both addend
  signs each in the sweep, and two of these twelve in CI, not every pair of
  lengths. In CI the cases of the
  preferred exponent, cancellation and square root grids run in three of
  the ten attributes each, and the FMA and square root streams of the
  decimal multiplier and divider unit benches at about a third of their
  full length.
- The gate-level stream carried one decimal64 FMA and three decimal square
  roots, counted by replaying its draws, and no decimal128 FMA.
- The benches read and write signals through internals of cocotb 2.1.0,
  which `dv/requirements.txt` pins, so a newer cocotb must be checked
  against them. A write falls back to a plain assignment where those
  internals are missing, a read does not.

CI:

- `.ci/run` was timed from a clean clone with an empty `HOME` on all 8
  cores, on a tree that differs from this one only in the documents, with
  one Python script of another job beside it. It took 8 min 47 s of wall
  time and 57.5 min of user plus system time, and all six targets passed.
  The same files took 17 min 32 s and 116.2 min with a layout run and the
  seed sweep beside them, so these figures depend on the other load of the
  machine.
- On 2 cores it was timed, limited by `taskset` while other jobs ran on the
  other six, on a tree that differs from this one in the documents, in the
  two known-failing divider bench cases, which run in about 2 s, and in the
  synthesis attributes that keep some check flops apart and the layout
  constraints, which no simulation reads. It took 60 min 31 s of wall time and 117.9 min of user
  plus system time, and all six targets passed.
  The same run on the tree before the divider check changes took 60 min
  46 s and 118.9 min. CPU time grew from the 51.4 min of release 1.2 with
  the fault modules and their second Verilator build of the top (about
  640 s to build), the residue proofs, the issue unit proofs with the error
  rules and the injection tests. The measured figures are within the
  limits of 90 min and 150 min, with about 21 % of the CPU limit to spare,
  on this machine. A slower machine takes longer: release 1.0 took 65.3 min
  of CPU time here and 112 min on a slower one, and at that ratio this tree
  would take about 202 min of CPU time and 104 min of wall time there,
  above both limits. No cut that drops nothing was found (below).
- A shared build of the top for the fault modules, with the checkers'
  fault switch read from a plusarg, saved the 640 s of the second build but
  slowed the other modules by 37 to 79 %, so it was not kept
  (`tools/README.rst` section 10).
- Release 1.2 took 26 min 1 s of wall time and 51.4 min of CPU time on 2
  cores (taskset) and 7 min 18 s on 8. The tree with decimal FMA and square
  root had first taken 115.6 min of CPU time on 2 cores, and was cut back
  without dropping a check (the steps are listed in `tools/README.rst`).

## Running

```
make lint test elab mutants formal coverage
```

CI (`.ci/run`) runs these six targets side by side. `make synth`, `make pnr`,
`make pnr-equiv`, `make gls`, `make sweep`, `make coverage-toggle`,
`make coverage-units`, `make xcv-search`, `make dsqrt-bounds` and
`make faults` (the fault campaign of `doc/faults.rst`) run outside CI.
`make synth`, `make pnr`, `make pnr-equiv` and `make gls` need `FLOW_HOME`
set to the OpenROAD-flow-scripts flow folder, whose ASAP7 platform they
read.
`tools/README.rst` lists the tool that runs each step and its version.
