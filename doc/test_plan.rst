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
explicitly to the five IEEE flags. The model's DPD codec is written from IEEE
754-2008 clause 3.5.2 and is checked over all 1024 declets.

The top-level testbench in ``dv/tb`` drives ``rdq_top`` at its ports. Its
scoreboard passes every accepted operation to the model in acceptance order
and compares every report in order, then reads back all 32 registers and the
control register. A latency monitor checks every operation from its IS cycle
to its result write against the class latency, with no spread. The bound
checkers in ``rtl/checkers`` run in every top-level test, and a failed
assertion fails the run.

The compound adder and the rounder, and the unpack, align and pack units, also
have unit testbenches whose expected values come from Python integer and
decimal arithmetic or from the model, never from the RTL.

The completion buffer, scoreboard, commit progress and queue order are also
proved with SymbiYosys at full size (``make formal``, described in
``dv/formal/README.rst``). Each proved property is written as a concurrent
assertion in the bound checker as well. Line and branch coverage is measured
under Verilator with the same testbenches (``make coverage``).

Every random stream, in the unit tests and at the top, is seeded from the run
seed (``SIM_SEED``, or ``RDQ_SEED`` when set) mixed with the test's name. CI
runs seed 1, and each test logs its seed so that a failure can be repeated.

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
       again from a random start state
     - reset under traffic, first cycle after reset
   * - Ordering and hazards
     - ``test_top_ordering``
     - full report queue and buffer, forwarding at every distance
   * - Latency and throughput
     - ``test_top_perf``, and the latency monitor in every top-level test
     - figures are printed as ``LATENCY``, ``INTERVAL`` and ``THROUGHPUT``
       lines

3  Cover Points
===============

The cover points below are the ones the functional coverage will collect once
it is added. Until then they are reached by construction in the directed
tests named above.

* Every operand class pair (zero, subnormal, normal, infinity, quiet NaN,
  signaling NaN, both signs) under every rounding attribute, in each format.
* Decimal exponent difference relative to the leading-zero count: below,
  equal, above, beyond the window.
* Binary exponent difference 0, 1, 2 and above (both sides of the case split).
* Result selection H0, H1 and HC, with and without a carry into digit P+1.
* Result classes: exact, inexact, tiny, subnormal, zero by underflow, overflow,
  fold-down.
* Operand source at issue: register file, buffer entry, E8 forward.
* Buffer full, report queue full, trap in every pipeline occupancy.

4  Planned Tests for Parts Not Built
====================================

The cases below cover behaviour that the specification defines for units that
are not built yet. Each is entered in ``doc/design_review.rst`` where it comes
from a review finding.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_div_early_commit``
     - A divide of each kind followed by 60 independent adds with traps
       disabled: issue never stalls, the divide meets its latency, reports
       stay in order. The same with the inexact trap enabled: issue stalls
       and the trap is precise.
   * - ``test_div_early_commit_enables``
     - Only the overflow trap enabled: 10 / 3 in binary128 and every square
       root still commit early.
   * - ``test_trap_cancels_div``
     - An add with a signaling NaN traps while a younger decimal128 divide
       runs. After the acknowledge a load reuses the divide's buffer entry,
       and the divide must write nothing.
   * - ``test_store_report_order``
     - A store meets a low memory ready for 20 cycles. Its report must not be
       offered before the request is accepted.
   * - ``test_fma_low_carry``
     - fma(1 + 2^-112, 1 + 2^-112, 2^-112 - 2^-224) toward zero gives
       exactly 1 + 3 x 2^-112 with no flag.
   * - ``test_fma_addend_range``
     - FMA with the addend far above, just above, inside and far below the
       product, including cancellation to a subnormal.
   * - ``test_mul_mix``
     - Random streams mixing every multiply class with pipeline operations.
   * - ``test_ddiv_lzc_pairs``
     - Divider unit testbench over every pair of leading-zero counts 0 to 33.
   * - ``test_cvt_decimal_int``
     - Decimal to integer with exponents from -40 to +25 in every rounding
       attribute, and the signed and unsigned overflow boundaries.
   * - ``test_mem_overlap``, ``test_reset_under_loads``
     - Loads and stores of every size with partial overlap under random L1
       delays, and reset under load traffic.
