# Rochava-DFPU

Rochava-DFPU is a decimal and binary quad-precision floating-point coprocessor
in Verilog-2005, one instance per core, on the core clock at 425 MHz. The
ports, encodings and numerics are specified in `doc/interface.rst`, the
microarchitecture in `doc/architecture.rst`, the design review in
`doc/design_review.rst` and the test plan in `doc/test_plan.rst`. Software
uses the encodings in `sw/rdq_regs.h`.

This tree is not released as 1.0. Every feature of the specification is
built and no data corruption or hang is known, but `make pnr` still misses
hold at the fast corner on two runs, and a release must pass it (see Known
issues).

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
  completion buffer, a report queue of 64 reports whose retire port is driven
  from flops, and traps that discard every younger operation, load and store.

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
| Binary128 divide and square root latency      | 66              | 66, spread 0                               | test        |
| Pipeline issue while a divide runs            | keeps issuing   | 0.98 per cycle (one slot per divide)       | test        |
| Top-level, unit and model tests               | all pass        | 464 passed, 0 failed, no known failure listed; `test_rint_whole`, added after that run, passes on its own                                    | test        |
| Seed sweep, 20 seeds                          | no mismatch, spread 0 | 280 tests, 722,436 operations, 0 mismatches, spread 0 for every class, on an earlier tree (see below) | sweep |
| Clock, full design synthesized                | 425 MHz         | met by the layout estimate (58.6 ps), 172,030 cells; -32.7 ps before buffer repair (known issues)                                    | synth       |
| Clock, placed and routed per unit             | 425 MHz, WC and BC, setup and hold | 19 of 21 runs pass; every net routed, 0 router violations, setup met everywhere; hold at BC missed on `rdq_iss_ctl` (-17.8 ps) and the whole-`rdq_iss` check (-65.0 ps)           | pnr         |
| Routed netlists equal to the RTL              | every run       | 20 of 20 routed runs proved equal (the ten units, `rdq_iss` as its eleven parts)                                    | pnr-equiv   |
| Synthesized top, one mixed top-level test     | passes          | passes (`test_random_mixed`, 165 operations, 0 mismatches) | gls |
| Synthesized top from X, control outputs after reset | all known | all known in each of the 64 cycles after reset (`test_top_xstart` on the netlist)                                  | gls         |
| Line and branch coverage, all tests           | 90 %            | 99.9 % lines (2,467 of 2,470), 100.0 % branches (1,134 of 1,134); top-level tests alone 99.9 % and 99.9 %                                    | coverage    |
| Cover points of the test plan                 | every point hit | 1,444 of 1,444 bins hit, none excluded                                   | coverage    |
| Toggle coverage, top-level tests              | no target       | 96.3 % of toggle points over the shipped RTL (per file in the report)                                   | coverage    |
| Mutants caught of 30                          | 30 (2 waived)   | 29 of 30 killed, M32 waived with its reason (`dv/mutants/waivers.txt`)                                      | mutants     |
| Proofs of the issue unit                      | every property proved | 12 of 12 runs pass: 8 k-induction proofs and 4 cover runs, engine, load and store operations allowed into IS in the engine runs                             | formal      |
| CI run (`.ci/run`)                            | 30 min (8 cores), 90 min (2 cores) | 46 min with 6 cores of a machine shared with other jobs (over the target); the 2-core run had not finished when this tree landed        | all six     |

The latency and throughput lines are printed by `test_top_perf` and by the
latency monitor of every top-level test as `LATENCY`, `INTERVAL` and
`THROUGHPUT` lines.

### Seed sweep

`make sweep` runs the random top-level tests (`test_top_random`,
`test_early_ack_random`, `test_mem_random`, `test_mem_errors`,
`test_mul_random`, `test_ops_random`, `test_div_random`,
`test_retire_patterns` and `test_retire_across_trap`) over seeds 1 to 20. It
was run on the tree before the retire register, the `WRCR` stall count and
the last timing changes, and has not been run again on this tree. Load
latency has no fixed value.

| Class  | Shortest | Longest | Operations |
|--------|----------|---------|------------|
| pipe   | 8        | 8       | 516,069    |
| bmul   | 13       | 13      | 6,093      |
| fma    | 16       | 16      | 6,168      |
| dcvt   | 13       | 13      | 48,189     |
| dmul16 | 24       | 24      | 6,252      |
| dmul34 | 42       | 42      | 7,319      |
| ddiv16 | 28       | 28      | 5,443      |
| ddiv34 | 48       | 48      | 6,693      |
| bdiv   | 66       | 66      | 10,667     |
| load   | 4        | 663     | 30,936     |

### Place and route

`make pnr` synthesizes, places and routes each unit on its own on ASAP7 at
2353 ps, and checks setup and hold at the slow (WC) and fast (BC) corners.
Port delays come from the stage that drives or takes each port at the top
and are listed in `syn/rdq_unit.sdc`. `rdq_iss` passes 40,000 cells, so its
eleven submodules run apart, and a run of the whole unit serves as a check of
its own glue logic. The figures below are slack in ps from `make pnr`.

| Run            | Synthesis cells | Routed cells | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Result |
|----------------|-----------------|--------------|------------|----------|---------|----------|---------|-----|----------|--------|
| rdq_iss_cb     | 13,138          | 16,648       | 2,271.6    | 27.4     | 15.9    | 179.2    | 18.8    | 0   | 0        | pass   |
| rdq_iss_rq     | 19,319          | 21,391       | 3,074.7    | 132.7    | 21.3    | 236.4    | 20.6    | 0   | 0        | pass   |
| rdq_iss_ctl    | 3,474           | 4,904        | 653.9      | 7.4      | 21.9    | 155.2    | -17.8   | 0   | 0        | fail   |
| rdq_iss_is     | 1,972           | 5,028        | 537.0      | 105.3    | 16.6    | 195.9    | 11.1    | 0   | 0        | pass   |
| rdq_iss_cm     | 364             | 469          | 37.8       | 147.0    | 10.0    | 193.2    | 10.0    | 0   | 0        | pass   |
| rdq_iss_sb     | 1,717           | 1,852        | 244.6      | 125.1    | 31.8    | 275.6    | 21.2    | 0   | 0        | pass   |
| rdq_iss_iq     | 650             | 1,265        | 155.4      | 135.0    | 20.3    | 292.6    | 11.9    | 0   | 0        | pass   |
| rdq_iss_slot   | 499             | 594          | 78.5       | 229.6    | 11.9    | 386.3    | 16.9    | 0   | 0        | pass   |
| rdq_iss_div    | 93              | 163          | 18.7       | 240.5    | 25.0    | 342.1    | 13.4    | 0   | 0        | pass   |
| rdq_iss_dec    | 85              | 137          | 11.3       | 96.8     | 84.9    | 285.4    | 47.5    | 0   | 0        | pass   |
| rdq_iss_cr     | 101             | 138          | 12.9       | 66.1     | 22.6    | 171.4    | 18.0    | 0   | 0        | pass   |
| rdq_rf         | 28,146          | 36,883       | 5,392.4    | 147.5    | 16.7    | 232.8    | 17.0    | 0   | 0        | pass   |
| rdq_unp        | 2,441           | 3,569        | 392.3      | 110.3    | 15.3    | 281.6    | 12.2    | 0   | 0        | pass   |
| rdq_aln        | 8,415           | 11,098       | 1,293.5    | 327.2    | 15.4    | 611.2    | 11.9    | 0   | 0        | pass   |
| rdq_add        | 8,513           | 12,937       | 1,414.7    | 444.5    | 23.9    | 760.9    | 9.5     | 0   | 0        | pass   |
| rdq_rnd        | 10,388          | 12,522       | 1,424.5    | 132.9    | 34.4    | 321.3    | 13.0    | 0   | 0        | pass   |
| rdq_pak        | 699             | 1,013        | 93.1       | 308.7    | 82.1    | 1,093.0  | 44.6    | 0   | 0        | pass   |
| rdq_bmul       | 27,896          | 31,132       | 3,829.9    | 227.0    | 29.5    | 451.4    | 10.5    | 0   | 0        | pass   |
| rdq_dmul       | 15,953          | 19,325       | 2,383.1    | 228.3    | 23.5    | 454.6    | 13.3    | 0   | 0        | pass   |
| rdq_div        | 22,342          | 25,853       | 3,247.0    | 50.2     | 21.7    | 357.5    | 12.9    | 0   | 0        | pass   |
| rdq_iss, whole | 41,930          | 54,239       | 7,159.3    | 11.8     | 20.7    | 192.3    | -65.0   | 0   | 0        | fail   |

## Known issues

Timing and layout:

- `make pnr` misses hold at the fast corner on two runs: `rdq_iss_ctl`
  (-17.8 ps, from `ctl_rm_q` to the `ctl_*_all` outputs) and the check run
  of the whole `rdq_iss` (-65.0 ps, from `u_ctl.ctl_rm_q` to `iss_rm_e2`).
  The port clock has one latency for both corners, so the hold check at BC
  captures with the WC clock tree latency while the flop launches with the BC
  one. Hold repair cannot pad these outputs because their setup windows are
  tight. Two attempts were made. Timing each corner with its own latency
  needs per-corner timing modes in the layout flow, which were not tried.
- Before buffer repair the full design misses the clock by 32.7 ps (total
  -168.5 ps, `make synth`), from `u_bmul.bmul_take_e2` to
  `u_bmul.bmul_sum_e4[143]`, 40 levels. After repair it meets the clock by
  the layout estimate. Two attempts were made. The best figure seen was
  -17.5 ps on an intermediate tree. Synthesis trades spare time for area, so
  this figure moves by up to about 200 ps between runs of nearly identical
  RTL. The decimal divider's remainder digit path (`ddiv_rem_dig_it`) was
  also negative in some runs (-33 to -94 ps in the full design, -54.5 ps in
  the divide engine's own synthesis).
- Hold uncertainty in `syn/rdq_unit.sdc` is 20 ps against 60 ps for setup.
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
- The binary multiplier's sticky bit for a folded tiny product relies on E1
  delivering normalized significands. No assertion checks that.
- The restructured E2 logic of `rdq_aln` and the E6 and E7 logic of
  `rdq_rnd` equal the earlier logic only within the input ranges that the
  unpack unit produces (decimal exponent fields below 2^14, binary ones
  below 2^15, a decimal round position below 64). No bound assertion checks
  those ranges.
- After a trap, a cancelled divide or decimal multiply keeps its unit and
  its pipeline slot until its result would have arrived, as the
  specification now states. Only throughput after a trap is affected.
- `rdq_iss.v` is 863 lines, of which about 435 are statements and instance
  connections. `rdq_aln_e2.v` and `rdq_rnd_e6.v` have about 530 and 510
  lines of logic.

Verification:

- The exact offer cycle of a report is checked only for stores and
  early-committed divides, because the commit cycle of other operations is
  not visible at the ports (review row R10).
- A full report queue behind a divide that is still running cannot be
  reached, because at most about 57 reports commit during a divide.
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
- The 20 routed runs proved equal include `rdq_rf`, `rdq_div` and the
  `rdq_iss` parts `cb`, `iq` and `rq`, whose proofs were run on their RTL
  before its unknown values were removed and treated those values as
  don't-care. Every check now takes
  unknown values as free and fails on RTL that has any. The synthesized
  netlists of these five units were proved equal to the new RTL in this way
  (`make pnr-equiv` with `PNR_NETLIST=build/synth/%/%.v`), but their routed
  netlists have not been checked again.
- The gate-level run keeps the latency monitor and the issue queue checks
  off, because the netlist keeps no observation nets.
- Under Verilator the testbench's checks for X on outputs cannot fail, so
  they only take effect in the team simulator.
- The Verilator waivers of the unit include files would also hide a
  constant that no module uses.
CI:

- `.ci/run` took 46 minutes when limited to 6 cores (taskset) on a machine
  that ran other jobs at the same time, against a target of 30 minutes on 8
  cores. The Verilator build of the top for coverage, with toggles, is the
  longest single step. A run limited to 2 cores was started at the same time
  and had not finished when this tree landed, so the 90-minute figure on 2
  cores is not shown. That run also had mutant M32 unwaived, as did the
  6-core run, whose other five targets passed.

## Running

```
make lint test elab mutants formal coverage
```

CI (`.ci/run`) runs these six targets side by side. `make synth`, `make pnr`,
`make pnr-equiv`, `make gls` and `make sweep` run outside CI.
`tools/README.rst` lists the tool that runs each step and its version.
