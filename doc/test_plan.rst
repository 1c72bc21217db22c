.. ============================================================================
.. test_plan.rst : verification plan and test map
.. ============================================================================

=========================
Rochava-DFPU Test Plan
=========================

1  Approach
===========

Every result of the block is checked against one transaction-level model in
``dv/model``. The model is written from ``doc/interface.rst``. Decimal
arithmetic runs through Python's decimal module with the IEEE decimal32,
decimal64 and decimal128 contexts and clamping on, and binary128 through
softfloatpy with tininess after rounding. Both libraries' signals are mapped
explicitly to the five IEEE flags. The conversions between the radixes are
modelled apart, with exact rational arithmetic and a single rounding, and
the model's own tests compare them with MPFR through gmpy2 for all twelve
pairs. Decimal ``FMA`` uses the decimal module's fma, whose product is exact
before its single rounding. Decimal ``SQRT`` does not use the decimal module's
square root, which rounds to nearest even whatever the context says. The
model takes the integer square root of the scaled coefficient instead, decides
exactness from the remainder, and rounds in the operation's attribute. The
model's own tests (``test_decimal_fma``, ``test_decimal_sqrt``) compare FMA
with an exact reference in Python integers that calls neither the decimal
module nor the model's arithmetic, and check every root against the exact
squares of its neighbours. ``test_decimal_cases`` runs the directed tables
``dv/tests/cases/dfma_cases.txt`` and ``dsqrt_cases.txt``, which
``dv/model/tests/decimal_cases.py`` writes from that reference. The model's
DPD codec is written from IEEE
754-2008 clause 3.5.2 and is checked over all 1024 declets.

The top-level testbench in ``dv/tb`` drives ``rdq_top`` at its ports. Its
scoreboard passes every accepted operation to the model in acceptance order
and compares every report in order, then reads back all 32 registers and the
control register. A latency monitor checks every operation from its IS cycle
to its result write against the class latency, with no spread. The bound
checkers in ``rtl/checkers`` run in every top-level test, and a failed
assertion fails the run. Each checker judges its unit from the first clock
edge that samples the unit's reset low, and on every edge after it. Before
that edge the flops, the inputs and the reset synchronizer of a two-state
run (``make coverage`` and the random-start runs) hold random values, and
Verilator's first evaluation can see a rising clock edge at time zero. The
divider latency assertions accept no start sampled before that edge, and
the cover properties of the decimal multiplier and divider checkers count
nothing before it either.

The compound adder and the rounder, and the unpack, align and pack units, also
have unit testbenches whose expected values come from Python integer and
decimal arithmetic or from the model, never from the RTL.

The completion buffer, scoreboard, commit progress and queue order are also
proved with SymbiYosys at full size (``make formal``, described in
``dv/formal/README.rst``). The slot and engine runs also prove that every
engine class, DFMA16, DFMA34, DSQRT16 and DSQRT34 included, takes the unit and
offset *k* of the specification, that the decimal multiplier and the divide
engine are held as section 13.1 of the specification states, and that a
cancelled operation keeps its E4 cycle. Each proved property is written as a
concurrent assertion in the bound checker as well. Line and branch coverage is
measured under Verilator with the same top-level testbench
(``make coverage``), and the same run counts the cover points of section 3.
The fault modules of section 7 run there on a second build of the top, which
defines ``RDQ_FAULT_RUN`` and makes public the flops and nets that they
inject into (``dv/coverage_fault.vlt``). Their coverage is merged with that
of the other top-level modules into one figure.
``make coverage-units`` adds the unit testbenches to that figure, and
``make coverage-toggle`` reports toggle coverage per RTL file from the
top-level tests, without a target. Both run outside CI.

Every random stream, in the unit tests and at the top, is seeded from the run
seed (``SIM_SEED``, or ``RDQ_SEED`` when set) mixed with the test's name. CI
runs seed 1, and each test logs its seed so that a failure can be repeated.
``make sweep`` runs the random top-level tests once for each seed of
``SWEEP_SEEDS`` (1 to 20 by default) outside CI, and ``dv/sweep_summary.py``
prints the operations, mismatches and latency spread per class of each seed.
A failure found there is kept as a test on its seed. The sweep also runs the
case grids of ``test_top_dfma`` whole, where CI runs a fixed sample of them
(section 4).

2  Test Map
===========

The table below maps each feature to the tests that cover it. All of them run
in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Feature
     - Tests
     - Notes
   * - DPD codec and decimal formats
     - ``dv/model/tests`` (``test_dpd``, ``test_decfmt``), unit ``dpd``,
       unit ``unp``, unit ``pak``
     - all declets and all 1000 values, in the model and in the RTL cells
   * - Model numerics and flag mapping
     - ``test_ops_decimal``, ``test_ops_binary``, ``test_model``,
       ``test_defs``
     - encodings checked against ``rdq_defs.vh`` and ``sw/rdq_regs.h``
   * - Swap and alignment
     - unit ``aln`` (``test_binary_zero_smaller`` among others)
     - exponent differences across the window, sticky edges, specials,
       zero operands
   * - Compound adder
     - unit ``add`` (``test_digit_correction``, ``test_carry_ripple``,
       ``test_injection_positions``, ``test_end_around_carry``,
       ``test_multiplier_input``)
     - H0, H1 and HC against integer arithmetic
   * - Adder residue check
     - unit ``add`` (``test_residue_wrap``, ``test_residue_faults``,
       ``test_residue_carry_node``, ``test_residue_special_path``, and every
       other test of the unit), the bound assertion ``a_add_chk_quiet`` in
       every top-level module
     - ``add_chk_e8`` low in every fault-free cycle, and for flipped flops
       exactly as the bench's model of the adder predicts (section 10.3 of
       ``doc/architecture.rst``)
   * - Conversions between the radixes
     - ``dv/model/tests`` (``test_radix_directed``, ``test_radix_random``,
       ``test_radix_tables``), unit ``xcv`` (``test_xcv_tables``,
       ``test_xcv_cases``, ``test_xcv_lengths``, ``test_xcv_random``), unit
       ``iss_xcv``, ``test_top_xcv``, and the random streams of the sweep
       modules
     - the model against MPFR (gmpy2) for all twelve pairs, the datapath
       against the model through the multiplier chain, issue rules on the
       issue unit alone, and every case of section 4 at the top
   * - Residue checks of the binary multiplier
     - unit ``bmul`` (``test_bmul_res``), unit ``xcv`` (``test_xcv_res``),
       ``bmul_chk_e6`` in every cycle of both units' tests, and
       ``a_no_check_alarm`` in every top-level test
     - no bit for a fault-free operation, and the expected bits at E6 for
       one flipped flop of each covered group (section 10.4 of
       ``doc/architecture.rst``)
   * - Residue checks of the decimal multiplier
     - unit ``dmul`` (``test_residue_clean``, ``test_residue_inject_product``,
       ``test_residue_inject_held``, ``test_residue_inject_fold``,
       ``test_residue_inject_cancel``), ``dmul_chk_e6`` in every cycle of the
       unit's tests, and ``a_no_residue_alarm`` in every top-level test
     - no bit for a fault-free operation, the expected bit in the E6 cycle of
       a flipped operation, none after a flush
   * - Residue checks of the dividers
     - unit ``bdiv`` (``test_div_fault``, built with ``RDQ_FAULT_RUN``), the
       check bits in every cycle of the ``ddiv`` and ``bdiv`` benches, and
       ``a_chk_quiet`` in every top-level test
     - the report in the E6 cycle of a flipped operation, also where the
       divide or root relation aliases or a held operand flips in the cycle
       it is first read, and none where a cancel drops it
   * - Parity and error traps of the issue unit
     - ``test_top_iss_errors``, unit ``iss_ctl`` (``test_pass_parity``,
       ``test_pass_parity_carried``)
     - see section 7
   * - Error detection at the top
     - ``test_top_err_parity``, ``test_top_err_deferred``,
       ``test_top_err_checks``, ``test_top_err_residue``
     - see section 7
   * - Rounding, overflow, underflow
     - unit ``rnd`` (``test_case_split``, ``test_carry_digit``,
       ``test_subnormal_results``, ``test_overflow_every_attribute``)
     - add and rnd together against the model's libraries
   * - Add and subtract at the top
     - ``test_top_arith``, ``test_top_random``, ``test_top_edges``
     - every operand class pair under every rounding attribute
   * - Named corner cases
     - ``test_top_corner`` (``test_hc_full_length_sub_zero_sign``,
       ``test_carry_top_exponent_vs_foldown``,
       ``test_noncanonical_declets``, ``test_subnormal_results``,
       ``test_overflow_every_attribute``)
     - the same names also run at unit level in ``rnd`` where they apply
   * - Moves and control register
     - ``test_top_basic`` (``test_host_moves``, ``test_half_move_merge``,
       ``test_control_register``, ``test_sticky_flags``)
     -
   * - Illegal encodings
     - ``test_top_basic`` (``test_illegal_encodings``,
       ``test_illegal_no_result_write``)
     -
   * - Traps and acknowledge
     - ``test_top_trap``, ``test_top_early_ack``, ``test_top_random``
       (``test_random_traps``)
     - ``issue_valid`` held through the trap, acknowledge before the trap
       report leaves
   * - Reset
     - ``test_top_reset``, and ``test_top_basic`` and ``test_top_reset``
       again from a random start state, ``test_top_xstart``
     - reset under traffic, first cycle after reset, control outputs
       known after a reset from power-up
   * - Ordering and hazards
     - ``test_top_ordering``
     - full report queue and buffer, forwarding at every distance
   * - Retire backpressure
     - ``test_top_retire`` (``test_retire_patterns``,
       ``test_retire_full_queue``, ``test_retire_divide_head``,
       ``test_retire_across_trap``, ``test_retire_across_reset``),
       ``test_top_retire_store``
     - random, stalled, pulsed and held-low ``retire_ready``, a store or a
       running divide at the head of the report queue, checked by a second
       port probe per reset epoch
   * - Traps and capacity at a held retire port
     - ``test_top_review_retire`` (``test_full_queue_trap_illegal``,
       ``test_full_queue_trap_inexact``, ``test_full_queue_trap_load_error``,
       ``test_trap_behind_store``, ``test_trap_behind_divide``,
       ``test_early_ack_earliest``, ``test_capacity``)
     - ILL, NX and LDERR traps after 62 to 66 adds with ``retire_ready`` low
       for 300 cycles, a trap behind a waiting store and an early-committed
       divide, ``trap_ack`` in the first outstanding cycle, and 82
       operations (64 + 16 + 2) accepted before issue stops
   * - Structural stall count
     - ``test_top_stall`` (``test_wrcr_stall_count``)
     - every cycle of a ``WRCR`` serialization wait, and none of a wait
       for a source
   * - Latency and throughput
     - ``test_top_perf``, and the latency monitor in every top-level test
     - figures are printed as ``LATENCY``, ``INTERVAL`` and ``THROUGHPUT``
       lines
   * - Multiplies, FMA, decimal integer conversions
     - ``test_top_mul``
     - see section 4
   * - Divide, square root, early commit
     - ``test_top_div``, ``test_top_perf`` (``test_throughput_during_divide``)
     - see section 4
   * - Decimal FMA and square root
     - ``test_top_dfma``, the random streams of ``test_top_random`` and of
       the sweep, the FMA tests of unit ``dmul``, the square root tests of
       unit ``ddiv``, and the model's own FMA and square root tests
     - see section 4, and rows F1 and F2 of ``doc/design_review.rst``
   * - Operand patterns of the multipliers, dividers, conversions and adder
     - ``test_top_datapath``
     - bit, digit and shift patterns with a seeded sweep, each model value
       also checked against the specification
   * - Loads, stores and the L1 port
     - ``test_top_mem``
     - see section 4
   * - Remaining pipeline operations
     - ``test_top_ops``, unit ``pipe`` (every operation through E1 to E8,
       back to back, and the decimal integer hand-over)
     - see section 4
   * - Engines at unit level
     - units ``bmul`` (array, MUL, FMA, conversions), ``dmul`` (MUL, FMA),
       ``ddiv`` (divide, square root, ``test_ddiv_lzc_pairs``), ``bdiv``
       (divide, square root, the wrapper with both dividers, ``test_div_ec``)
     - each engine drives the real adder, rounder and pack, against the
       model, with the E4 arrival cycle checked every cycle
   * - Memory queues at unit level
     - unit ``rf`` (random streams, ``test_mem_overlap``,
       ``test_reset_under_loads``, flushes around responses, the register
       file's ports)
     - a Python L1 model with delays of 0 to 50 cycles
   * - Register and store parity at unit level
     - unit ``rf`` (``test_rf_parity``, ``test_register_file``, and
       ``test_rf_fault``, built with ``RDQ_FAULT_RUN``)
     - parity read as written on both write ports, port 0 winning, reset to
       zero, load response parity, stores dropped before the offer, and
       faults in each copy of a store the L1 holds for 200 cycles, with a
       word lost in both copies while held and in the cycle of acceptance
       (section 10.2 of ``doc/architecture.rst``)
   * - Review cases of the divide path and the memory queues
     - ``test_top_review``
     - the tests named in rows R1 to R9, R14 and R15 of
       ``doc/design_review.rst``
   * - Issue behind a cancelled divide or decimal multiply
     - ``test_top_review`` (``test_cancelled_div_next_div``,
       ``test_cancelled_div_wrcr``, ``test_cancelled_dmul_next_div``,
       ``test_cancelled_dmul_wrcr``), ``test_top_dfma``
       (``test_cancelled_dfma``, ``test_cancelled_dsqrt``)
     - exact IS cycle and ``obs_stall_struct`` cycles of a divide, square
       root or ``WRCR`` that arrives before, in and after the cycle the
       cancelled result would have been forwarded or would have met its
       pipeline slot, and no result write of the cancelled operation
   * - Decimal multiply behind a decimal multiply
     - ``test_top_review`` (``test_dmul_next_dmul``,
       ``test_cancelled_dmul_next_dmul``), ``test_top_dfma``
       (``test_dfma_next_dmul``, ``test_cancelled_dfma``)
     - exact IS cycle and ``obs_stall_struct`` cycles of a D64 or D128
       ``MUL`` or ``FMA`` behind one of either width and kind that completes
       or that a trap cancelled, offered as early as possible and arriving
       one cycle before, in and one cycle after the cycle the older result
       reaches (or would have reached) the pipeline
   * - Engine sequences, traps and resets in flight
     - ``test_top_sequences``
     - every ordered pair of multiplier kinds back to back, divide pairs at
       the earliest IS, and a trap, ``trap_ack`` or reset in flight of each
       engine class
   * - Synthesized netlist
     - ``make gls``: ``test_top_xstart`` and ``test_random_mixed`` of
       ``test_top_random`` on the ASAP7 cell models, outside ``make test``
     - the latency monitor and the issue queue count are off, because
       the netlist keeps no observation nets
   * - Cover points
     - ``test_top_cover``
     - directed cases for the points of section 3 that no other test
       reaches, each checked against the model
   * - Mutants
     - ``make mutants`` (``dv/mutants/mutants.tsv``)
     - deliberate one-line faults applied to copies of the RTL, each run
       against the test module its row names
   * - Datapath input ranges
     - bound assertions of section 5, in every top-level test
     - ranges that the align, round, multiply and square root logic take as
       given
   * - Engine timing of every class
     - bound assertions of section 6, in every top-level test
     - offsets, unit holds and E4 sources of the decimal multiplier and the
       divide engine

3  Cover Points
===============

The cover points are collected by the bound checker
``rtl/checkers/rdq_cov_chk.sv`` in every top-level test, as covergroups that
sample on the rising edge of ``clk``. The checker reads ``rdq_top``'s own nets
and the ports of the unit instances. Only the engine busy flags (``rdq_bmul``,
``rdq_dmul``, ``rdq_ddiv``, ``rdq_bdiv``), the early-commit terms of
``rdq_div_ec``, the store-queue overlap vector of ``rdq_rf_mem``, the decode,
slot and completion buffer signals of ``rdq_iss`` that the conversion and
decimal FMA and square root points need, its deferred error terms and
outstanding trap flag, and the result flags of ``rdq_bmul_xcv`` are read
inside a unit. The checkers ``rdq_dmul_chk`` and
``rdq_ddiv_chk``, bound into the decimal multiplier and the decimal divider,
add cover properties on their units' own nets, and ``make coverage`` counts a
cover property like a bin. A bin that cannot apply, such as a declet position
that a format lacks or a rounding direction that an attribute never takes, is
not created. ``make coverage`` prints every bin with its hit count and fails
when a bin is at zero, unless ``dv/cover_exclusions.txt`` names it with a
reason. That file lists no bin.

A point is named ``covergroup.coverpoint.bin`` in the report, and a cover
property by its label. The points are listed below with the tests that reach
them. Tests named without a module are in ``test_top_cover``.

.. list-table::
   :header-rows: 1
   :widths: 24 18 36 22

   * - Point
     - Where
     - Meaning
     - Reached by
   * - ``cg_issue.cp_<op>.<format>``
     - issue port
     - An operation is accepted with each legal format. Moves, ``RDCR`` and
       ``WRCR`` ignore the format and take all eight codes (``code[0]`` to
       ``code[7]``).
     - ``test_every_opcode_format``
   * - ``cg_class_<format>.cp_<op>_s<k>.<class>``
     - E2, ``unp0`` to ``unp2`` class
     - Source k of the operation is zero, subnormal, normal, infinity, quiet
       NaN or signaling NaN, for every operation that reads register
       operands in that format (``ST`` included, moves excluded because they
       have no format). Formats are D32 and B64 (``CVTW``, ``ST``), D64,
       D128 and B128.
     - ``test_class_every_source``
   * - ``cg_class_<format>.cp_<op>_s<k>_nc.declet[<n>]``
     - E1 operands, registered to E2
     - A finite decimal source whose lowest non-canonical declet is in
       position n (0 to 1, 4 or 10).
     - ``test_class_every_source``
   * - ``cg_gap.cp_d64``, ``cp_d128`` (``below``, ``equal``, ``above``,
       ``beyond``)
     - E2, unpacked exponents and leading-zero counts
     - Decimal ``ADD`` and ``SUB`` of non-zero operands: exponent
       difference below, equal to or above the leading-zero count of the
       operand with the larger exponent, or the right shift of Y at 36
       digits or more.
     - ``test_exponent_gaps``
   * - ``cg_gap.cp_b128_sub`` (``gap0`` to ``gap2``, ``far``)
     - E2
     - Binary128 effective subtraction with an exponent difference of 0, 1,
       2 or more.
     - ``test_exponent_gaps``
   * - ``cg_select.cp_<format>`` (``h0``, ``h1``, ``hc``),
       ``cp_b128_near``, ``d128_carry_out``
     - E6, ``rdq_add`` outputs
     - The rounder's candidate for ``ADD`` and ``SUB`` (HC when a
       subtraction has no end-around carry, H1 when ``add_cin_e6``), the
       near and far sides of the binary case split, and a decimal128 carry
       into the 37th window digit.
     - ``test_exponent_gaps``, ``test_top_corner``
   * - ``cg_round.cp_<format>_<attribute>`` (``exact``, ``up``, ``down``)
     - E4 align outputs carried to E8, ``rdq_rnd`` outputs
     - ``ADD`` and ``SUB`` results that are exact, rounded away from zero
       (up) or toward zero (down), judged by comparing the rounded result
       with the exact value of the align bundle. RTZ has no ``up`` bin.
     - ``test_rounding_directions``
   * - ``cg_decimal.<format>_hc_full`` and ``cp_<format>_hc_zero.<attribute>``
     - E2 leading-zero counts, E6 select, E8 class
     - Full-length decimal subtraction (both coefficients have P digits)
       that selects HC because X was the smaller operand, and its exact
       zero under every attribute.
     - ``test_top_corner`` (``test_hc_full_length_sub_zero_sign``),
       ``test_hc_full_length_decimal64``
   * - ``cg_decimal.<format>_carry_qmax_overflow``
     - E8 flags and the exact value
     - A decimal sum whose exact value is below 10^P x 10^qmax overflows
       only because rounding carried into digit P+1.
     - ``test_top_corner``, ``test_top_edges``
   * - ``cg_decimal.<format>_carry_to_qmax``
     - E8
     - The same carry one exponent lower lands at qmax with coefficient
       10^(P-1) and stays finite.
     - ``test_top_corner``, ``test_top_edges``
   * - ``cg_decimal.<format>_foldown``
     - E6 preferred exponent carried to E8
     - An exact result whose preferred exponent is above qmax is folded
       down to qmax without a flag.
     - ``test_top_corner``, ``test_top_mul``, ``test_top_ops``
   * - ``cg_result.cp_<format>`` (``exact``, ``inexact``, ``underflow``,
       ``underflow_zero``, ``overflow``)
     - E8 flags, class and packed result, by result format (``CVTN`` gives
       D32, D64 and B64)
     - Result classes of arithmetic, multiply, divide, scaleB, quantize and
       narrowing: exact, inexact, tiny and inexact (gradual underflow),
       zero by underflow, overflow.
     - ``test_result_classes``
   * - ``cg_result.cp_b64``, ``cp_b128`` (``tiny_min_normal``,
       ``not_tiny_after_rounding``)
     - E8
     - A binary result rounded to 2^emin that is still tiny after rounding
       (UF raised), and one that RUP or RDN rounded up to 2^emin and that is
       not tiny after rounding (NX alone).
     - ``test_result_classes``
   * - ``cg_fma.cp_cancel_subnormal`` (``exact``, ``inexact``)
     - E2 addend class, E8 packed result
     - Binary128 ``FMA`` with a normal addend whose result is subnormal, so
       the product and the addend cancelled.
     - ``test_top_mul``
   * - ``cg_trap.cp_cause`` (``nv``, ``dz``, ``of``, ``uf``, ``nx``, ``ill``,
       ``lderr``, ``chk``, ``par``)
     - retire port
     - A trap report of each cause, so each trap enable is taken, and each
       detected error cause.
     - ``test_top_trap`` (all but ``lderr``, ``chk`` and ``par``),
       ``test_top_mem``, the fault modules of section 7
   * - ``cg_trap.load_outstanding``, ``store_waiting``, ``<engine>_busy``
     - ``iss_flush``, memory port, engine busy flags
     - A trap taken while a load is outstanding, while a committed store is
       offered and ``mreq_ready`` is low, and while ``rdq_bmul``,
       ``rdq_dmul``, ``rdq_ddiv`` or ``rdq_bdiv`` is busy.
     - ``test_trap_context``
   * - ``cg_trap.stage_e1`` to ``stage_e8``
     - ``iss_flush``, ``iss_valid_e1`` to ``iss_valid_e8``
     - A trap taken with each pipeline stage occupied.
     - ``test_trap_context``, ``test_top_mem``
   * - ``cg_error.cp_chk_<check>`` (``add``, ``bmul``, ``bfma``, ``bcvt``,
       ``dmul``, ``dfma``, ``ddiv``, ``bdiv``, ``store``)
     - retire port, ``retire_host``
     - A ``CHK`` report whose mask holds the bit of that check.
     - ``test_top_err_checks`` (all but ``store``),
       ``test_top_err_residue``, ``test_top_err_deferred``,
       ``test_top_iss_errors``
   * - ``cg_error.cp_par_<place>`` (``s0``, ``s1``, ``s2``, ``entry``)
     - retire port, ``retire_host``
     - A ``PAR`` report whose mask holds the bit of that place.
     - ``test_top_err_parity``, ``test_top_iss_errors``
   * - ``cg_error.cp_defer_divide``, ``cp_defer_store``
     - ``rdq_iss`` deferred error terms
     - A deferred error of an early-committed divide or square root, and of
       a committed store, is taken.
     - ``test_top_err_deferred``, ``test_top_iss_errors``,
       ``test_top_err_residue`` (divide only)
   * - ``cg_error.cp_defer_outstanding``
     - ``rdq_iss`` deferred error terms and outstanding trap flag
     - A deferred error is taken while a trap is outstanding.
     - ``test_top_err_deferred``, ``test_top_iss_errors``
   * - ``cg_early.cp_div_<enable>``, ``cp_sqrt_<enable>`` (``taken``,
       ``refused``)
     - ``div_ec_valid``, ``div_ec_ok``, the flags that ``rdq_div_ec`` found
       possible, the enables
     - Early commit taken while the enable is set, and refused because of
       that enable, for a divide or square root of any format. A square root
       has no ``refused`` bin for DZ, OF and UF.
     - ``test_early_commit_enables``, ``test_top_early_ack``,
       ``test_top_dfma`` (``test_dsqrt_early_commit``)
   * - ``cg_issue.cp_cvtd<P>.<format>``, ``cp_cvtb<P>.<format>``
     - issue port
     - Each of the twelve format pairs of the radix conversions accepted,
       and each conversion opcode with an illegal format (``illegal``).
     - ``test_top_xcv``
   * - ``cg_xcv.cvbd_issued``, ``cvdb_issued``
     - ``iss_valid_e1``, ``iss_opcode_e1``
     - A conversion of each class enters E1.
     - ``test_top_xcv``
   * - ``cg_xcv.xcv_behind_mul``, ``mul_behind_xcv``, ``xcv_behind_xcv``
     - ``obs_stall_struct``, the multiplier busy state, the opcode in IS
     - A conversion waits for the multiplier behind a BMUL, FMA or DCVT
       operation, such an operation waits behind a conversion, and a
       conversion waits behind a conversion.
     - ``test_xcv_multiplier_sharing``, ``test_xcv_random``
   * - ``cg_xcv.xcv_trap``, ``cb_full_behind_xcv``
     - the trap decision, the completion buffer head and full flag
     - A conversion traps at the head, and the completion buffer is full
       behind a conversion at the head.
     - ``test_xcv_trap_in_flight``, ``test_xcv_issue_behind``
   * - ``cg_xcv_result.run_zeros``, ``run_ones``, ``clamp``
     - ``u_bmul.u_xcv`` (``xcv_done``, ``xcv_run_zeros``,
       ``xcv_run_ones``, ``xcv_clamp``)
     - The exact-run test matches a run of zeros and a run of ones, and a
       result far outside the destination's range is clamped.
     - ``test_xcv_exact_values``, ``test_xcv_range_limits``
   * - ``cg_dec_class.cp_dfma16``, ``cp_dfma34``, ``cp_dsqrt16``,
       ``cp_dsqrt34`` (``rne``, ``rtz``, ``rup``, ``rdn``, ``rna``, ``dyn``)
     - issue port
     - A decimal FMA and square root of each format (classes DFMA16, DFMA34,
       DSQRT16 and DSQRT34) accepted with each rounding attribute.
     - ``test_top_dfma``
   * - ``cg_dec_class.dfma_behind_dmul``, ``dmul_behind_dfma``
     - ``obs_stall_struct``, decimal multiplier busy flag, the opcode in IS
       and that of the operation holding the multiplier
     - A decimal FMA waits for the multiplier behind a decimal ``MUL``, and a
       decimal ``MUL`` behind an FMA.
     - ``test_top_dfma`` (``test_dfma_next_dmul``)
   * - ``cg_dec_class.dsqrt_behind_div``, ``div_behind_dsqrt``
     - ``obs_stall_struct``, divide engine busy flag, the opcode in IS and
       that of the operation holding the engine
     - A decimal square root waits behind a divide, and a divide behind a
       decimal square root.
     - ``test_top_dfma`` (``test_dsqrt_next_div``)
   * - ``cg_dec_class.dsqrt16_early``, ``dsqrt34_early``
     - early-commit state of ``rdq_iss``
     - A decimal square root of each format commits early.
     - ``test_top_dfma`` (``test_dsqrt_early_commit``)
   * - ``cg_dec_class.dfma_trap``, ``dsqrt_trap``
     - trap decision, engine busy flags
     - A trap taken while a decimal FMA holds the multiplier, and while a
       decimal square root holds the divide engine.
     - ``test_top_dfma`` (``test_dfma_trap_in_flight``)
   * - ``rdq_dmul_chk``: ``c_addend_above``, ``c_addend_overlap``,
       ``c_addend_below``, ``c_addend_clamped``
     - fold load of ``rdq_dmul``
     - An FMA with a non-zero product and addend whose addend lies above the
       product's leading digit, overlaps the product, loses digits below it,
       or lies so far above that its shift is clamped.
     - ``test_top_dfma`` (``test_dfma_alignment``,
       ``test_dfma_cancellation``)
   * - ``rdq_dmul_chk``: ``c_zero_product``, ``c_zero_addend``
     - fold load of ``rdq_dmul``
     - A zero product with a non-zero addend, and the reverse (row F1 of
       ``doc/design_review.rst``).
     - ``test_top_dfma`` (``test_dfma_preferred_exponent``)
   * - ``rdq_dmul_chk``: ``c_effective_sub``, ``c_cancel_zero``,
       ``c_cancel_subnormal``
     - fold load and E4 hand-over of ``rdq_dmul``
     - An effective subtraction, one that cancels to exact zero, and one
       whose result is subnormal.
     - ``test_top_dfma`` (``test_dfma_cancellation``)
   * - ``rdq_ddiv_chk``: ``c_root_exact``, ``c_root_inexact``,
       ``c_root_odd``, ``c_root_even``, ``c_root_d64``, ``c_root_d128``
     - setup and result of ``rdq_ddiv``
     - A finite square root whose remainder is zero and one whose remainder
       is not, a radicand with an odd and an even exponent, and a root of
       each format.
     - ``test_top_dfma`` (``test_dsqrt_values``)
   * - ``rdq_ddiv_chk``: ``c_root_first`` (first digit 1 to 9),
       ``c_root_negative_digit``, ``c_root_cancel``
     - root iterations of ``rdq_ddiv``
     - Each first root digit from the table, a negative root digit in an
       iteration, and a square root cancelled by a trap.
     - ``test_top_dfma`` (``test_dsqrt_values``,
       ``test_cancelled_dsqrt``)
   * - ``cg_queues.cb_full_behind_divide``
     - E1, early-commit decision, ``obs_is_fire``, ``obs_dwb_fire``
     - Fifteen operations issue behind a divide refused early commit before
       it finishes, so the completion buffer is full.
     - ``test_full_buffer_behind_divide``
   * - ``cg_queues.cb_and_rq_full``
     - ``obs_is_fire`` and the retire port
     - With no trap since reset, 80 operations issued and not reported, so
       the completion buffer and the report queue are both full.
     - ``test_full_buffer_and_report_queue``, ``test_top_ordering``
   * - ``cg_queues.lq_full``, ``sq_full``
     - ``rf_lq_full``, ``rf_sq_full``
     - Load queue and store queue full.
     - ``test_memory_queues_full``
   * - ``cg_queues.eight_loads``, ``eight_loads_out_of_order``
     - memory port
     - Eight loads outstanding, and a response to a load that is not the
       oldest outstanding one while eight are outstanding.
     - ``test_memory_queues_full``, ``test_top_mem`` (``test_eight_loads``)
   * - ``cg_queues.load_behind_store``
     - ``iss_ld_alloc``, ``rdq_rf_mem`` overlap vector
     - A load enters the load queue while an older store to overlapping
       bytes waits in the store queue.
     - ``test_memory_queues_full``, ``test_top_mem`` (``test_mem_overlap``)
   * - ``cg_reset.<engine>_busy``, ``loads_outstanding``
     - ``rst_n`` and the state one edge before it falls
     - Reset asserted while each engine is busy and while loads are
       outstanding. The first reset of a run is not counted, because the
       state before it is only the simulator's start value.
     - ``test_reset_engines_busy``
   * - ``cg_reset.first_cycle_issue``, ``first_cycle_load``
     - issue port after reset
     - An operation, and a load, accepted in the first cycle that
       ``issue_ready`` is high after reset.
     - ``test_reset_engines_busy``, ``test_top_mem``
       (``test_mem_first_cycle``)

The operand source at issue (register file, buffer entry, E8 forward) is
decided inside ``rdq_iss`` and is not visible at its ports, so it is not
collected. The forwarding distances are exercised by ``test_top_ordering``.

4  Engine, Memory and Operation Tests
=====================================

The modules below were written from the interface specification before
their units were integrated. Random streams draw only the operations listed
in ``dv/tb/rdq_tb/built.py``, which holds every operation of this build.
Directed tests do not consult that list, so a test of an operation that is
not built fails and is listed in ``dv/known_failures.txt``. Cases that come
from a review finding are also entered in ``doc/design_review.rst``.

Multiplier tests (``test_top_mul``) are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_mul_classes``, ``test_fma_classes``
     - Every ordered pair of operand classes of each format, one attribute
       per pair in rotation, FMA addend in rotation, 0 x inf + qNaN.
   * - ``test_mul_rounding``, ``test_mul_extremes``
     - Ties and near ties in every attribute, overflow, underflow, exact tiny
       products, fold-down and zero exponent clamping.
   * - ``test_fma_cancel_subnormal``
     - Cancellation to the smallest subnormal (exact), to a tiny inexact
       result (UF and NX) and to zero.
   * - ``test_fma_low_carry``
     - fma(1 + 2^-112, 1 + 2^-112, 2^-112 - 2^-224) toward zero gives
       exactly 1 + 3 x 2^-112 with no flag, both signs, and random addends
       114 to 240 binades below the product.
   * - ``test_fma_addend_range``
     - Exponent differences from -240 to +120 and fma(1, 1, 2^100) exact.
   * - ``test_cvt_decimal_int``, ``test_cvt_decimal_classes``
     - Exponents -40 to +25 and the signed and unsigned boundaries in every
       attribute, 125E-1 under RNE gives 12 with NX, every operand class.
   * - ``test_cvt_int_decimal``
     - 64-bit integers to decimal64 (rounded past 16 digits) and decimal128.
   * - ``test_mul_random``, ``test_mul_mix``
     - Random multiplies, FMAs and conversions, and the same mixed with adds
       at full issue rate, which must reach a structural stall.
   * - ``test_mul_trap_in_flight``, ``test_mul_reset``
     - An older trap with every multiply class in flight, an overflow trap
       of a multiply, and reset under multiply traffic with an issue in the
       first allowed cycle.

Radix conversion tests (``test_top_xcv``) are listed below. Their cases
come from the specification and from ``dv/tests/cases/xcv_hard.txt`` and
``xcv_exact.txt``, which the worst-case search writes (``make xcv-search``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_xcv_exact_values``
     - 15E-1 to B128 and every exact value and midpoint of the case table, in
       sampled attributes with the inexact trap enabled, so an exact result
       that raised inexact would trap.
   * - ``test_xcv_hard_cases``
     - The sources of the case table that lie closest to a rounding boundary
       in each pair.
   * - ``test_xcv_double_rounding``
     - Binary64 0x1.3c0c9d9d3458bp+0 and 0x1.000008637bd06p+0 to D32, which
       round wrongly through decimal64.
   * - ``test_xcv_table_rows``
     - One decimal128 source for each of the 193 rows of the power-of-five
       table, with every b from 0 to 63 among them.
   * - ``test_xcv_coefficient_lengths``, ``test_xcv_subnormal_sources``
     - Coefficients of every length 1 to 34 at sampled exponents, and binary
       subnormal sources of every significand width.
   * - ``test_xcv_decade_boundaries``
     - B128 and B64 sources at the low and high end of decade boundaries of
       the binary exponent, for each decimal destination.
   * - ``test_xcv_range_limits``, ``test_xcv_exponent_sweep``
     - Overflow and underflow of each destination, with and without their
       traps, and sources over the whole exponent range.
   * - ``test_xcv_classes``
     - Zeros, infinities, quiet and signaling NaNs with payloads and
       non-canonical declets in every pair.
   * - ``test_xcv_multiplier_sharing``, ``test_xcv_issue_behind``
     - A conversion 7 cycles after a BMUL, the next multiplier operation at
       IS + 38 or IS + 42, and independent adds behind a conversion, 15 of
       which complete before issue stalls (``THROUGHPUT`` and ``STALL``
       lines).
   * - ``test_xcv_trap_in_flight``, ``test_xcv_reset_in_flight``
     - A trap and a reset while conversions run.
   * - ``test_xcv_illegal_formats``, ``test_xcv_random``
     - Every illegal format of each conversion opcode, and a random stream of
       conversions among the other operations.

Divider tests (``test_top_div``) are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_div_classes``, ``test_sqrt_classes``, ``test_div_values``
     - Every operand class pair, exact quotients with their preferred
       exponent, overflow, underflow, DZ, 0 / 0, inf / inf, x / inf.
   * - ``test_div_early_commit``
     - Traps off, a divide of each kind followed by 60 independent adds.
       Every operation is accepted in consecutive cycles.
   * - ``test_div_early_commit_enables``
     - Each enable alone against operands that the early commit table
       refuses or allows. Issue must stall exactly when the table refuses,
       and a trap is precise.
   * - ``test_trap_cancels_div``, ``test_div_refused_cancelled``
     - An older trap cancels a younger divide, and a divide refused by the
       inexact enable, and the buffer entries are reused. Neither divide
       writes its register.
   * - ``test_div_younger_overwrite``
     - A younger add writes the divide's destination before, at and after
       the divide finishes. An add between them reads the divide's result.
   * - ``test_div_dependent``, ``test_div_reset``, ``test_div_random``
     - Dependent in IS exactly the class latency later, reset in the middle
       of a divide, random divides with trap enables.

Decimal FMA and square root tests (``test_top_dfma``) are listed below. The
scoreboard compares every report with the model, and the directed tests also
compare each FMA and square root report and read-back result with an exact
integer computation of the specification's result in
``dv/tb/rdq_tb/fused.py``. The grids of five of them run whole when
``RDQ_RANDOM_OPS`` is at least 20000, as in ``make sweep``, and as a fixed
sample at the CI length. In the sample of the preferred exponent, cancellation
and square root grids every case still runs, but in three of the ten
attributes, chosen in rotation so that each attribute meets every kind of case
in each format. The specification's examples run in every attribute in CI
too. A test fails when its cases miss an attribute in a format.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_dfma_preferred_exponent``
     - The exact examples of the specification in every attribute, and zero
       operands of both signs in every operand place (row F1), 386 FMAs in CI
       and 750 in the sweep.
   * - ``test_dfma_alignment``
     - Coefficients of 1 to P digits in both multiplicands against addends at
       every distance from P + 3 digits above the product to 2P + 2 below it,
       measured between leading digits, with six length pairs per distance
       and addends of both signs (row F2), 1944 FMAs in the sweep. CI keeps
       two of the twelve length pairs and signs of each distance, an addend of
       each sign, in rotation so that every length and attribute occurs in
       each format (324 FMAs).
   * - ``test_dfma_cancellation``
     - Cancellation to exact zero, to a subnormal and to the smallest
       subnormal, addends far above and far below the product, rounding
       carries at the top exponent against the clamp, products far outside
       the format, 0 x infinity with every addend, NaN order and
       non-canonical operands, 280 FMAs in CI and 924 in the sweep.
   * - ``test_dsqrt_values``
     - Perfect squares at odd and even exponents, the smallest subnormal and
       the largest value, both zeros, negative values, infinities, NaNs and
       roots next to a rounding boundary, 310 roots in CI and 1024 in the
       sweep.
   * - ``test_dfma_trap_enables``
     - Each of NV, OF, UF and NX enabled alone and all together, against
       FMAs that raise it and FMAs that do not. A trapping FMA writes
       nothing. CI runs every pair that traps, and each FMA once without a
       trap under one of its other enables (64 of the 130 rounds).
   * - ``test_dsqrt_early_commit``, ``test_dsqrt_early_then_trap``
     - A square root of every operand class under each enable alone, with
       issue stalling exactly when the early commit table refuses, and an
       early-committed root followed 0 to 20 operations later by a trapping
       add. The root still writes its result.
   * - ``test_dfma_trap_in_flight``, ``test_dfma_reset``
     - An older trap with an FMA or square root of each class in flight, an
       overflow trap of an FMA with FMAs and roots behind it, and reset at
       several points of each class's run with an operation accepted in the
       first allowed cycle.
   * - ``test_dfma_dependent``
     - A reader of each new class in IS exactly the class latency later.
   * - ``test_dfma_next_dmul``, ``test_cancelled_dfma``
     - A decimal ``MUL`` or ``FMA`` behind one of either kind and width,
       completed or cancelled by a trap, in IS at IS + 20, 38, 24 or 42, or
       on arrival when that is later. A divide, square root or ``WRCR``
       behind a cancelled FMA.
   * - ``test_dsqrt_next_div``, ``test_cancelled_dsqrt``
     - A divide or square root behind a completed or cancelled one, with a
       decimal square root in each pair, in IS in the cycle the older
       result is (or would have been) forwarded.
   * - ``test_dfma_engine_slots``
     - Every ordered pair of a new class with every engine class, issued so
       that both results are due in the pipeline within a cycle of each
       other.
   * - ``test_dfma_random``
     - FMAs and square roots of both formats on operands drawn for the
       addend's alignment and the root's rounding boundary, mixed with
       multiplies, divides and adds, with dependency chains, trap enables,
       illegal operations, retire backpressure and resets under traffic.

Memory tests (``test_top_mem``) run with the L1 model of the testbench, with
response delays of 0 to 50 cycles. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_mem_random``, ``test_mem_errors``
     - Loads, stores and adds over a 256-byte window with dependency chains,
       misaligned accesses and error responses (LDERR).
   * - ``test_mem_overlap``
     - Every pair of sizes with partial overlap, store before load and load
       before store.
   * - ``test_trap_load_outstanding``
     - A trap while younger loads are outstanding, with the response before
       and after the acknowledge, then reuse of the tags.
   * - ``test_store_report_order``
     - ``mreq_ready`` held low for 40 cycles after a store commits. No report
       may leave before the store request is accepted.
   * - ``test_reset_under_loads``
     - Reset with loads outstanding, late responses after the reset, new
       loads on the same tags, an access in the first allowed cycle.
   * - ``test_eight_loads``, ``test_misaligned``, ``test_load_to_use``,
       ``test_mem_first_cycle``
     - At most eight loads outstanding, misaligned accesses trap ILL with no
       request, a dependent in IS one cycle after the response.

Operation tests (``test_top_ops``) cover CMPQ, CMPS, MIN, MAX, QUANT, SAMEQ,
RINT, RINTX, SCALEB, LOGB, CLASS, NEG, ABS, CPSGN, CVTW, CVTN and the
binary128 integer conversions over every operand class, with directed
quantize, scaleB, logB, minNum and maxNum ordering and integer boundary cases.
``test_foldown_clamp`` of ``test_top_corner`` needs SCALEB and MUL.

Performance tests added to ``test_top_perf`` are ``test_class_latency``
(every built class with no spread), ``test_bmul_interval`` (one binary128
multiply every 7 cycles, adds between them) and
``test_throughput_during_divide`` (60 adds accepted in 60 cycles behind a
divide). ``test_random_every_built_class`` of ``test_top_random`` draws every
built operation and format with trap enables and resets under traffic.

The divider unit test ``test_ddiv_lzc_pairs`` (every pair of leading-zero
counts 0 to 33) belongs to the divider's unit testbench.

The decimal multiplier's unit testbench runs the FMA tests
``test_fma_spec_examples``, ``test_fma_short_coefficients`` (row F2),
``test_fma_alignment``, ``test_fma_cancellation``, ``test_fma_zeros`` (row
F1), ``test_fma_range``, ``test_fma_specials``, ``test_fma_random``,
``test_fma_mixed`` (multiplies and FMAs back to back) and ``test_fma_flush``
(a flush at each stage of an FMA). The decimal divider's unit testbench runs
the square root tests ``test_sqrt_spec_cases``, ``test_sqrt_perfect_squares``,
``test_sqrt_rounding``, ``test_sqrt_range``, ``test_sqrt_random`` and
``test_sqrt_mixed`` (divides and square roots back to back, with cancels).
Both benches drive the real adder, rounder and pack against the model.
The FMA random, mixed and flush streams, the cancellation sets, the random
products of ``test_fma_range``, the length grid of
``test_fma_short_coefficients``, ``test_sqrt_random`` and
``test_sqrt_perfect_squares`` scale with ``RDQ_RANDOM_OPS``. They run at about
a third of their full size at the CI length of 6000 and whole from 20000
(``make test-unit UNIT=dmul RDQ_RANDOM_OPS=20000``, and ``UNIT=ddiv``).
``test_fma_case_table``, the square root case table, ``test_sqrt_mixed``, the
zero, special and alignment grids and every test of the two benches from
before decimal FMA and square root always run whole.

5  Datapath Range Assertions
============================

Parts of the align unit's E2 logic, the rounder's E6 and E7 logic, the binary
multiplier, the decimal multiplier's FMA fold and the decimal divider's square
root recurrence are exact only for the operands that the unpack unit makes.
The bound assertions below check those ranges in every top-level test and in
the unit benches that compile ``rtl/rdq_chk.f``. Each one checks a valid
operation in the stage named, and only where the range is used. Sign
operations, moves, memory and control operations are left out, because their
results pass around the datapath as raw register bits. Operand 1 is checked
for the two-operand operations (``ADD`` to ``SAMEQ``) only.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Assertion
     - Checker
     - Condition
   * - ``a_op0_dec_field``, ``a_op1_dec_field``
     - ``rdq_aln_chk``
     - E2, decimal format, finite operand: ``op0_exp_e2`` and
       ``op1_exp_e2`` below 2^14
   * - ``a_op0_bin_field``, ``a_op1_bin_field``
     - ``rdq_aln_chk``
     - E2, binary format, finite operand: the same fields below 2^15
   * - ``a_dec_rpos``
     - ``rdq_rnd_chk``
     - E6, decimal result that leaves through the rounder, not a special
       result: ``add_rpos_e6`` below 64
   * - ``a_pass_dec_field``, ``a_pass_bin_field``
     - ``rdq_rnd_chk``
     - E7, finite special result: ``rnd_spec_exp_e7`` below 2^14 for a
       decimal format and 2^15 for a binary one
   * - ``a_rint_bin_field``
     - ``rdq_rnd_chk``
     - E7, binary round to integral: ``rnd_spec_exp_e7`` below 2^15
   * - ``a_op0_normalized``, ``a_op1_normalized``
     - ``rdq_bmul_chk``
     - E2 start of a binary128 multiply or FMA, subnormal or normal
       operand: bit 112 of ``unp0_nsig_e2`` and ``unp1_nsig_e2`` set
   * - ``a_xcv_table_lead``, ``a_xcv_product_lead``
     - ``rdq_bmul_chk``
     - Last iteration of a finite radix conversion: the serial product leads
       at bit 401 or 402, and the product one or two bits above 513 plus
       that lead
   * - ``a_xcv_fine``, ``a_xcv_field``, ``a_xcv_int_fits``
     - ``rdq_bmul_chk``
     - Binary to decimal: the integer of y starts 0 to 5 bits above its base,
       the run field ends 135 to 229 bits above bit 262, and the integer
       fits in 118 bits
   * - ``a_xcv_digits``
     - ``rdq_bmul_chk``
     - Hand-over of a finite binary to decimal result: the integer has P + 1
       or P + 2 digits
   * - ``a_xcv_b128_exp``, ``a_xcv_b128_top``
     - ``rdq_bmul_chk``
     - E4, finite decimal to binary128 conversion: the window exponent is at
       most the top exponent, and at the top exponent the window neither
       carries out of bit 143 nor has bit 143 set with bits 142 to 31 all
       ones, so rounding cannot carry out once more
   * - ``a_xcv_nan_quiet``, ``a_xcv_nan_word``
     - ``rdq_rnd_chk``
     - E8, NaN result of a radix conversion: a quiet NaN with sign 0 and
       payload 0, packed as the destination's canonical quiet NaN
   * - ``a_zero_product_field``, ``a_zero_addend_field``, ``a_sticky_digit``,
       ``a_clamped_product``, ``a_placement_settled``
     - ``rdq_dmul_chk``
     - Fold load of a finite FMA: a zero product leaves no digit or sticky
       digit in its field and a zero addend none in its own (row F1), the
       sticky digit is 0 or 1 and filled by one operand at most, a clamped
       product is its sticky digit alone, and the placement holds through
       the fold
   * - ``a_lead_place``, ``a_digits_in_format``, ``a_round_inside``,
       ``a_zero_exact``
     - ``rdq_dmul_chk``
     - E4 hand-over of a finite FMA: the leading digit at P + 1 unless the
       sum is short or the window exponent is at its floor (row F2), no
       decimal64 digit above the format, the round position inside the
       window, and a window of zeros taken as an exact zero only without
       sticky
   * - ``a_root_rem_bound``, ``a_root_range``, ``a_root_est_error``,
       ``a_root_select``
     - ``rdq_ddiv_chk``
     - Every square root iteration: the remainder within -2S + u to 2S + u,
       the root so far in (0.9, 10), the remainder estimate low by less
       than 0.1112, and the chosen digit inside its selection interval
   * - ``a_root_truncated``, ``a_root_exact``, ``a_root_pref``,
       ``a_root_inexact_pref``
     - ``rdq_ddiv_chk``
     - Square root tail: the root is the radicand's root truncated to its
       last digit, the remainder is zero exactly when that root is exact,
       trailing zeros of an exact root stop at the preferred exponent or the
       lowest non-zero digit, and an inexact root keeps all its digits

6  Engine Timing Assertions
===========================

The bound assertions below check the engine rules of the decimal FMA and
square root classes in every top-level test. The first group reads
``rdq_iss`` and checks the rules of interface sections 13.1 and 13.3 for
every engine class, the new ones included. The others check the units'
own timing.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Assertion
     - Checker
     - Condition
   * - ``a_engine_k``, ``a_engine_unit``
     - ``rdq_iss_chk``
     - An engine operation in IS takes the offset *k* and the unit of its
       class by opcode and format.
   * - ``a_dmul_hold``, ``a_dmul_busy``, ``a_dmul_e4``, ``a_dmul_e4_due``,
       ``a_dmul_slot_kept``
     - ``rdq_iss_chk``
     - A decimal ``MUL`` or ``FMA`` holds the multiplier from IS to its E4
       cycle, also when cancelled, the next one can issue in that cycle, its
       result enters E4 in its reserved cycle and at no other, and a
       cancelled one keeps its E4 cycle.
   * - ``a_div_hold``, ``a_div_busy``, ``a_div_slot_kept``
     - ``rdq_iss_chk``
     - One divide or square root at a time, held until its result is
       forwarded *k* + 4 cycles after IS, also when cancelled, with its E4
       cycle kept.
   * - ``a_eng_dfma_no_early``, ``a_eng_dfma_not_div``
     - ``rdq_iss_eng_chk``
     - A decimal FMA never commits early and is never marked as a divide.
   * - ``a_e4_dfma_dmul``, ``a_e4_dsqrt_div``
     - ``rdq_top_chk``
     - A decimal FMA reaches E4 from the decimal multiplier alone, and a
       decimal square root from the divide engine alone.
   * - ``a_mul128_timed``, ``a_mul64_timed``, ``a_fma128_timed``,
       ``a_fma64_timed``, ``a_valid_timed``, ``a_one_start``,
       ``a_start_when_free``
     - ``rdq_dmul_chk``
     - Every start that no flush cancels hands over at E4 at its class
       offset, nothing else hands over, and a start finds the unit free.
   * - ``a_norm_after_start``, ``a_fold_only_fma``, ``a_fold_steps``
     - ``rdq_dmul_chk``
     - An FMA normalizes its coefficients in the cycle after its start, and
       only an FMA runs the fold, with at most one fold step in a cycle.
   * - ``a_result_due_d128``, ``a_result_due_d64``, ``a_result_started``,
       ``a_start_idle``, ``a_result_pulse``, ``a_idle_zero``
     - ``rdq_ddiv_chk``
     - Every decimal divide or square root that is not cancelled hands over
       at its class offset and only then, a start finds the divider idle,
       and the idle result bundle is zero.

7  Error Detection Tests
========================

The error checks of section 16 of the interface specification and section 10
of ``doc/architecture.rst`` are tested by injecting faults into named flops
of the running design, as described in section 5 of ``dv/tb/README.rst``.
Each test of the ``test_top_err_*`` modules declares its faults to the model,
which predicts the error report, the discarded operations and every register,
store and sticky flag that follows. The scoreboard compares the report
stream, every store request and the final read-back of all registers with the
model, so a corrupt value that reaches a register, the memory port or a
report fails the test. Every other top-level test checks that no ``CHK`` or
``PAR`` report appears without a fault.

The fault modules (``test_top_err_*`` and ``test_top_iss_errors``, the
Makefile's ``FAULT_TESTS``) are compiled with ``RDQ_FAULT_RUN``, which leaves
out the checkers' datapath assertions that an injected fault fires. The
protocol assertions stay on. Tests that fail are listed with their reason in
``dv/known_failures.txt``.

7.1  Top-level tests
--------------------

The fault tests of the modules ``test_top_err_parity``,
``test_top_err_deferred``, ``test_top_err_checks`` and
``test_top_err_residue`` are listed below. Each module runs in a few thousand
cycles. The residue tests invert a covered flop of section 10 of
``doc/architecture.rst``, in a cycle in which it holds the operation's data,
instead of forcing the check output.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``test_parity_register_places``
     - A data or parity bit of a register inverted, then read as s0, s1 and
       s2 of an ``FMA`` in D64, D128 and B128. ``PAR`` with the place's
       mask bit, younger operations discarded, repair by a 16-byte load.
   * - ``test_parity_words_not_read``
     - A bad word that a D32 conversion, ``MVRL``, ``MVRH`` or a D64
       operation does not read raises nothing. A half move that keeps the
       good half repairs the other.
   * - ``test_parity_entry_operand``
     - A data or parity bit of a completion buffer entry inverted while a
       slow multiply holds the head, then read by a dependent from the
       entry. ``PAR`` in the dependent's place, and the producer's register
       keeps the damage until a whole write.
   * - ``test_parity_entry_host_result``
     - Word 0 of a ``CMPQ`` entry and the parity of word 1 of an ``MVRL``
       entry give ``PAR`` with ``ENTRY``. A bad word 2 of an ``MVRL`` entry
       raises nothing.
   * - ``test_parity_operand_flops``
     - An E1 operand bit or parity bit inverted in the E1 cycle, in each
       place of a B128 ``FMA`` and in s1 of a D64 ``FMA``.
   * - ``test_parity_reset_after_error``
     - Reset while a ``PAR`` trap is outstanding, and reads of the former
       bad register in the first cycle after the reset.
   * - ``test_deferred_divide``
     - D128 ``DIV`` and ``SQRT`` and B128 ``DIV`` and ``SQRT`` committed
       early with the divide engine's check output forced in E6. ``CHK``
       with ``DDIV`` or ``BDIV``, any in-order count of younger reports,
       the destination poisoned or kept by a younger writer, reads, a half
       move and a whole write of it.
   * - ``test_deferred_divide_dense_commits``
     - The same with a younger operation accepted every cycle, so the error
       is taken in a cycle with a commit due.
   * - ``test_deferred_and_precise_together``
     - An illegal operation traps behind a running early-committed divide
       whose check then fails. Both reports, one acknowledge.
   * - ``test_divide_operand_parity``
     - An E1 operand fault in each source of a D128 and B128 divide and
       square root that would commit early, in an empty buffer and behind
       three older operations. ``PAR``, and nothing commits.
   * - ``test_deferred_store_before_offer``
     - A committed D128 store waits behind a store held by the L1 while its
       queue data or parity is inverted. ``CHK`` with ``STORE``, and the
       store never reaches the L1.
   * - ``test_offered_store_copies``
     - A D128 store held offered for 200 cycles with one word of each copy
       damaged, either copy first, and the L1 gets the right data without a
       report. With both copies of one word bad while offered, the error is
       taken then, and the store reaches the L1 at its acceptance and
       reports ``CHK`` with ``STORE``.
   * - ``test_check_each_unit``
     - The check output of the compound adder, the binary multiplier
       (``BMUL``, ``BFMA``, ``BCVT``) and the decimal multiplier (``DMUL``,
       ``DFMA``) forced for one operation. ``CHK`` with that check's bit,
       nothing written, younger operations discarded.
   * - ``test_check_divide_not_early``
     - A D128 and a B128 divide that cannot commit early because the
       inexact trap is enabled, with the divider check forced. A precise
       ``CHK`` with ``DDIV`` or ``BDIV`` that wins over the enabled flag.
   * - ``test_check_with_parity_error``
     - A bad operand and a failing adder check on one operation report
       ``PAR`` alone.
   * - ``test_residue_adder``
     - One bit of the adder's E6 flop of H0, H1 or HC inverted in the E6
       cycle of a D64 ``ADD``, a D128 ``SUB``, a B128 ``ADD`` and a D64
       and a B128 ``MUL`` product. ``CHK`` with ``ADD``, a younger store of
       the destination discarded.
   * - ``test_residue_binary_multiplier``
     - The array accumulator of the binary multiplier inverted in a B128
       ``MUL``, a B128 ``FMA`` and a B128 to D64 conversion, the fold
       magnitude in a B128 ``FMA``, and a converter flop in a ``CVTSF`` to
       D64 and a D128 to B128 conversion. ``CHK`` with ``BMUL`` (and
       ``BFMA`` for the FMA array flip), ``BFMA`` or ``BCVT``.
   * - ``test_residue_decimal_multiplier``
     - A multiple or the accumulator of the decimal multiplier inverted
       before its last use in a D64 and a D128 ``MUL``, and the fold
       magnitude in a D64 and a D128 ``FMA``. ``CHK`` with ``DMUL`` or
       ``DFMA``.
   * - ``test_residue_divider_precise``
     - A held operand, the held divisor or the remainder of the divider
       inverted at count 6 of a D128 ``DIV``, a D64 ``SQRT`` and a B128
       ``DIV`` and ``SQRT`` with the inexact trap enabled. A precise
       ``CHK`` with ``DDIV`` or ``BDIV``.
   * - ``test_residue_divider_deferred``
     - The same four flips without enables, so each operation commits
       early. A deferred ``CHK``, the destination poisoned until a whole
       write.

The module ``test_top_err_divider`` holds the flips that the divider's
residue relations alone cannot see: a quotient or root flip whose change in
the relation is a multiple of the modulus, and a held operand flipped in
count 0, the first cycle the divider reads it. Section 10.6.3 of
``doc/architecture.rst`` gives the checks that report them. Each test runs
one divide or square root, or two back to back, in a bench of its own. The
quotient and root cases use exact results, so the remainder ends at zero and
the quotient register flipped is the one selected. Before the flip each test
reads the flop and fails unless it holds the expected operand, quotient or
root, and a decimal quotient case also fails if ``ddiv_rem_neg_t2`` is set
in count k - 4. The precise tests run with the inexact trap enabled and
expect ``CHK`` with ``DDIV`` or ``BDIV``. The deferred tests run without
enables and expect a deferred ``CHK`` with the destination poisoned until a
whole write. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``test_ddiv_quotient_alias_d128``, ``test_ddiv_quotient_alias_d64``
     - A D128 ``DIV`` by 10^19 - 1 and a D64 ``DIV`` by 729, both 0 modulo
       9, with bit 0 of a zero digit of ``ddiv_quo_it`` flipped in count
       k - 5, inside the result's precision.
   * - ``test_ddiv_root_alias_d64``, ``test_ddiv_root_alias_d128``
     - A D64 ``SQRT`` of 31415^2 and a D128 ``SQRT`` of 1111111111111^2,
       with a zero root digit of ``ddiv_quo_it`` raised by the delta for
       which 2S + delta is 0 modulo 9, in count k - 5.
   * - ``test_bdiv_quotient_alias``
     - A B128 ``DIV`` of 2.8125 by 1.875 (significand 0 modulo 15), with a
       zero bit of ``bdiv_q`` flipped in count 58.
   * - ``test_bdiv_root_alias``
     - A B128 ``SQRT`` of 49, with the zero bit of ``bdiv_q`` whose delta
       makes 2S + delta 0 modulo 15 flipped in count 58. The quotient field
       is taken as ``bdiv_q`` read in 4-bit groups from bit 0.
   * - ``test_ddiv_divisor_capture_d64``, ``test_ddiv_divisor_capture_d128``,
       ``test_ddiv_dividend_capture_d128``, ``test_ddiv_radicand_capture_d64``
     - Bit 84 (digit 21) of ``ddiv_norm1_e3`` or ``ddiv_norm0_e3`` flipped
       in count 0 of a D64 or D128 ``DIV`` or a D64 ``SQRT``.
   * - ``test_ddiv_divisor_capture_exact``
     - The same divisor flip in a D64 ``DIV`` of 8000000000001 x 125 by 8,
       which the flipped divisor divides exactly, so no inexact trap keeps
       a wrong quotient out of the register.
   * - ``test_bdiv_divisor_capture``
     - Bit 60 of ``bdiv_d`` flipped in count 0 of a B128 ``DIV`` of 10 by 3.
   * - ``test_ddiv_quotient_alias_deferred``,
       ``test_ddiv_root_alias_deferred``,
       ``test_ddiv_divisor_capture_deferred``,
       ``test_bdiv_quotient_alias_deferred``,
       ``test_bdiv_root_alias_deferred``,
       ``test_bdiv_divisor_capture_deferred``
     - The D128 quotient and root, D64 divisor capture and the three binary
       flips above on an operation that committed early.
   * - ``test_ddiv_pair_quotient_first``, ``test_bdiv_pair_quotient_first``
     - Two D128 or B128 divides back to back without enables, the quotient
       alias in the first. Deferred ``CHK`` for the first, and the second
       is discarded.
   * - ``test_ddiv_pair_capture_second``, ``test_bdiv_pair_capture_second``
     - Two D64 or B128 divides back to back without enables, the held
       divisor of the second flipped at its count 0. The first commits
       clean and the second gives a deferred ``CHK``. Each run logs the
       spacing of the two IS cycles in a ``PAIR`` line.

The module ``test_top_iss_errors`` drives the issue unit's error rules by
forcing its error state. It flips E1 parity bits, forces ``par_q``,
``par_mask_q`` and ``chk_mask_q`` of an operation's entry, and raises
``eng_chk_e6`` and ``add_chk_e8`` for one operation. Its tests are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``test_e1_operand_words``
     - A flipped parity bit of a word the operation reads traps with ``PAR``
       and the source's mask bit, and the destination keeps its old value. A
       flip in a word it does not read changes nothing.
   * - ``test_e1_divide_before_early_commit``
     - With the buffer empty and no trap enabled, a D128 ``DIV`` that finds a
       parity error in E1 traps with ``PAR`` and never writes port 1.
   * - ``test_entry_parity``
     - A bad word 0 of a host result traps with ``PAR`` and ``ENTRY``, and a
       bad word 2 is not checked.
   * - ``test_entry_masks``
     - A ``PAR`` mask traps at the head before the result, a ``CHK`` mask
       with the result, ``PAR`` wins over ``CHK``, and both win over an
       enabled flag.
   * - ``test_residue_results``
     - An engine check bit in E6 and the adder check in E8 trap with ``CHK``
       and their mask. A bit raised in a cycle with no operation in E6 is
       ignored.
   * - ``test_deferred_divide``
     - An early-committed divide whose check fails at E8 completes its report
       as ``CHK`` with ``DDIV``, writes its register with every parity bit
       inverted and adds no sticky flag, and the reports committed behind it
       follow.
   * - ``test_deferred_store``
     - A store whose entry holds bad parity in word 0 is dropped with
       ``rf_st_error``, and its report completes as ``CHK`` with ``STORE``.
       An operation that has not committed is discarded.
   * - ``test_load_parity``
     - A load response with a bad parity bit is written with that parity, and
       a reader of the word traps with ``PAR`` and ``S0``.
   * - ``test_deferred_during_trap``
     - A divide fails its check while the trap of a younger operation is
       outstanding. Its ``CHK`` report leaves ahead of that trap's report, and
       one ``trap_ack`` releases issue.
   * - ``test_deferred_with_commit``
     - A divide fails its check in a cycle in which a done move waits at the
       head. The move neither commits nor reports.

7.2  Unit tests
---------------

The unit benches test each check on its own. Every bench that contains a
check compares its output with zero in every cycle of every fault-free test,
and the tests below add the edge cases and the injections. An injection
inverts one bit of a covered flop by a deposit while an operation holds it
and requires the expected bits in that operation's check cycle and nowhere
else.

.. list-table::
   :header-rows: 1
   :widths: 14 34 52

   * - Unit
     - Tests
     - Case
   * - ``add``
     - ``test_residue_wrap``, ``test_residue_faults``,
       ``test_residue_carry_node``, ``test_residue_special_path``
     - carries out of the field and every injection with no alarm, one bit of
       each flop group as the bench's reference predicts, a carry node that
       alone carries into an all-ones nibble or an all-nines digit, and
       operations that take the special path
   * - ``bmul``
     - ``test_bmul_res`` (``test_res_clean_mul``, ``test_res_clean_fma``,
       ``test_res_clean_fold``, ``test_res_inject_mul``,
       ``test_res_inject_fma``, ``test_res_inject_fold``,
       ``test_res_inject_zero_residue``, ``test_res_inject_cvt``,
       ``test_res_inject_int_cvt``, ``test_res_inject_flush``)
     - Booth digits -2 and +2 only, significands of residue 0 and all ones
       with no alarm, the bits of section 10.4.7 for each flop group, a held
       factor whose partner is 0 modulo 15, and flushed operations
   * - ``xcv``
     - ``test_xcv_res`` (``test_xcv_res_clean``, ``test_xcv_res_inject``,
       ``test_xcv_res_zero_residue``, ``test_xcv_res_inject_converters``)
     - the same for the radix conversions, with a source of residue 0 that
       leaves only the comparison of S as read
   * - ``dmul``
     - ``test_residue_clean``, ``test_residue_inject_product``,
       ``test_residue_inject_held``, ``test_residue_inject_fold``,
       ``test_residue_inject_cancel``
     - every pair of coefficient lengths and all-nines products with no
       alarm, each covered group, a multiplier of nine ones that uses the 1x
       multiple nine times, the carry node under an addend of nines, and
       flushes in E4 and E5
   * - ``bdiv``
     - ``test_div_fault`` (``test_div_fault_decimal``,
       ``test_div_fault_binary``, ``test_div_fault_capture``,
       ``test_div_fault_alias``, ``test_div_fault_free_bits``,
       ``test_div_fault_free_digits_decimal``), built with
       ``RDQ_FAULT_RUN``
     - every covered group of both dividers, held operands flipped in the
       cycle the divider first reads them, quotient and root flips with a
       divisor or 2S + delta of 0 modulo the check, and a cancel in the
       hand-over cycle or in E5. The last two tests flip a root register
       bit or digit below the digit place in the register that a root step
       reads, where the remainder error is 0 modulo the check. They fail on
       this design and are listed in ``dv/known_failures.txt``
   * - ``rf``
     - ``test_rf_parity`` (``test_reg_parity_ports``, ``test_load_parity``),
       ``test_rf_fault`` (16 tests), built with ``RDQ_FAULT_RUN``
     - parity read as written, load response parity, stores dropped before
       the offer, a store held 200 cycles with flips in either copy, and a
       word lost in both copies while held and at acceptance
   * - ``iss_ctl``
     - ``test_pass_parity``, ``test_pass_parity_carried``
     - the pass-through parity of section 10.1.3 with good parity and with
       one bad source or host word
   * - ``res``
     - ``residues_at_design_widths``, ``residue_products``
     - ``rdq_res`` at every design width, unsigned and signed, and
       ``rdq_res_mul`` over all input pairs

7.3  Assertions
---------------

The bound assertions below check for false alarms in every top-level test
that is not compiled with ``RDQ_FAULT_RUN``. The parity assertions of
``rdq_rf_chk`` are listed in section 10.2.7 of ``doc/architecture.rst``.

=========================  ==================  ==================================
Assertion                  Checker             Property
=========================  ==================  ==================================
``a_add_chk_quiet``        ``rdq_add_chk``     ``add_chk_e8`` stays low
``a_no_check_alarm``       ``rdq_bmul_chk``    ``bmul_chk_e6`` stays 0
``a_no_residue_alarm``     ``rdq_dmul_chk``    ``dmul_chk_e6`` stays 0
``a_chk_quiet``            ``rdq_ddiv_chk``,   each check bit stays low
                           ``rdq_bdiv_chk``
=========================  ==================  ==================================

``a_chk_in_e6`` and ``a_chk_known`` of the divider checkers hold in every run,
fault runs included.

7.4  Coverage
-------------

The fault modules run in ``make coverage`` on a second Verilator build of the
top, with ``RDQ_FAULT_RUN`` defined and their injection targets public
(``dv/coverage_fault.vlt``), and their coverage is merged into the same
figures. ``make coverage-units`` builds each unit bench once, without the
``RDQ_FAULT_RUN`` that ``make test`` passes to ``test_rf_fault`` and
``test_div_fault``, so those two modules run there with the datapath
assertions compiled in, which an injected fault can fire. ``make
coverage-units`` was not run on this RTL.

The cause of every error report, each bit of both masks, a deferred divide
error, a deferred store error and a deferred error taken while a trap is
outstanding are collected by ``cg_trap`` and ``cg_error`` (section 3). The
points below are not collected by a checker, so ``make coverage`` gives no
figure for them. The test named for each point is written to reach it and
checks its outcome.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Reached by
   * - ``PAR`` found on a completion buffer operand, a register file
       operand and an E1 operand flop
     - ``test_parity_entry_operand``, ``test_parity_register_places``,
       ``test_parity_operand_flops``
   * - Deferred divide error with 0 and with more than 0 younger reports
       behind it
     - ``test_deferred_divide``, ``test_deferred_divide_dense_commits``
   * - Deferred error taken in a cycle with a commit due
     - ``test_deferred_divide_dense_commits``
   * - Store dropped before its offer, store reaching the L1 with both
       copies of a word bad
     - ``test_deferred_store_before_offer``, ``test_offered_store_copies``
   * - One copy of an offered store bad, for each copy
     - ``test_offered_store_copies``
   * - Early commit held back by a pending E1 operand check, and a
       ``PAR`` trap of a divide that would commit early
     - ``test_divide_operand_parity``
   * - Read of a poisoned register
     - ``test_deferred_divide``
   * - Precise ``CHK`` of a divide that did not commit early
     - ``test_check_divide_not_early``
   * - ``PAR`` and a failing check on one operation
     - ``test_check_with_parity_error``
