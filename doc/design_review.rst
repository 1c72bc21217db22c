.. ============================================================================
.. design_review.rst : design review findings and their fixes
.. ============================================================================

==========================
Rochava-DFPU Design Review
==========================

1  Findings
===========

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. Each finding below has a failing case, a
severity, the fix now in the architecture, and the test or run that covers it.
Rows S1 to S4 were found in a second review of the revised plan. Tests marked
"not written yet" are planned under the name given and are listed in
``doc/test_plan.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A binary128 divide followed by independent adds fills the other 15
       completion buffer entries, and issue idles until the divide retires.
     - missed target
     - A divide or square root that cannot trap commits early, and younger
       reports wait in a 64-entry report queue. One that might trap retires
       normally and younger operations wait.
     - not written yet (``test_div_early_commit``), because the divide
       engine is not built
   * - DR-2
     - A multiplier E4 reservation delays a dependent add by one cycle, so a
       zero-spread check of the dependent interval fails on a correct design.
     - unmeasurable target
     - Latency is checked per operation from IS to result write, and
       structural stalls are counted separately.
     - ``test_top_perf`` (``test_dependent_chain_interval``,
       ``test_independent_throughput``) and the latency monitor of every
       top-level test. Only the pipeline class exists so far.
   * - DR-3
     - The first stage read the buffer entry and then unpacked and normalized
       a subnormal, about 32 logic levels against 2.35 ns.
     - cannot close timing
     - A separate IS stage selects and forwards operands into the E1 flops,
       and E8 is kept short for forwarding.
     - ``make synth``, slow corner at 2353 ps: the whole design meets the
       clock by the layout estimate (10.7 ps of slack). The E8 forwarding
       path into the E1 flops has 250 ps of slack and the E1 unpack
       endpoints more than 500 ps, before buffer repair.
   * - DR-4
     - Issue ready derived from the queue state is high in reset and after a
       trap, so operations are lost or run after the trap.
     - lost operations
     - ``issue_ready`` is a flop, low in reset, in the first cycle after it
       and until the trap acknowledge. An operation accepted in the trap
       cycle is discarded.
     - ``test_top_reset`` (``test_first_cycle_after_reset``),
       ``test_top_trap`` (``test_trap_valid_held``), ``test_top_ordering``
       (``test_trap_first_after_reset``), and the ``issue_ready`` assertions
       of the bound checker
   * - DR-5
     - A load's late response from before a reset writes a new load with the
       same tag.
     - data corruption
     - The L1 is reset with the block, and responses in reset or with a tag
       that is not outstanding are ignored.
     - not written yet (``test_reset_under_loads``, a bound assertion on the
       load return), because loads are not built. The testbench's L1 model
       already drops its pending responses at reset.
   * - DR-6
     - A younger 4-byte load inside an older 16-byte store at another address
       is performed first and returns old bytes.
     - data corruption
     - Overlap is checked on byte ranges, and the L1 performs overlapping
       requests in request order.
     - not written yet (``test_mem_overlap``), because loads and stores are
       not built. The testbench's L1 model reorders only requests that do
       not overlap.
   * - DR-7
     - fma(1, 1, 2^100) needs the addend above a 226-bit field and comes out
       rounded and inexact.
     - wrong result
     - The addend is aligned in a 341-bit field, and the FMA cycles cover
       that width.
     - not written yet (``test_fma_addend_range``), FMA not built
   * - DR-8
     - Decimal 1E0 / 3000000000000000000000000000000000E0 spends 33 of 36
       quotient digits on leading zeros.
     - wrong result
     - ``rdq_ddiv`` normalizes both coefficients in its first cycle, with a
       10-cycle tail for decimal128 and 8 for decimal64.
     - not written yet (``test_ddiv_lzc_pairs``, unit testbench), divider
       not built
   * - DR-9
     - Decimal64 125E-1 to int64 cannot be rounded to 12 in the binary array,
       nor can 12E+3 be scaled.
     - wrong result
     - A digit shifter scales and splits the coefficient before conversion,
       and the round-up reaches E4 as an injection.
     - not written yet (``test_cvt_decimal_int``), conversions not built
   * - DR-10
     - A move into r3 bits 127:64 followed by a move into bits 63:0 clears the
       upper half.
     - data corruption
     - A half move reads its destination and writes the merged value.
     - ``test_top_basic`` (``test_half_move_merge``) and ``test_top_ordering``
       (``test_raw_distance_free``, half moves that read their destination)
   * - DR-11
     - Decimal64 multiply results reached E4 one cycle away from the slot
       that issue reserved, and collided with an add.
     - data corruption
     - One offset *k* per multiply class in one include file serves the unit
       and the reservation, and an assertion checks E4.
     - E4 bound assertion ``a_e4_single`` in every top-level test.
       ``test_mul_mix`` is not written yet, because the multipliers are not
       built.
   * - S1
     - A store was reported while its data still waited behind a low L1
       ready, so the host could read stale data.
     - data corruption
     - A store's report completes only when the L1 accepts its request, which
       orders it before later accesses.
     - not written yet (``test_store_report_order``), stores not built
   * - S2
     - FMA with a = b = 1 + 2^-112, c = 2^-112 - 2^-224 and RTZ lost the carry
       from the bits below the window (exact result 1 + 3 x 2^-112).
     - wrong result
     - The FMA cycles resolve the bits below the window and pass their carry
       into E4 as a separate input, with sticky from the resolved sum.
     - not written yet (``test_fma_low_carry``), FMA not built. The E4
       hand-over already has the separate carry input ``mul_cin_e4``, tested
       in the unit test ``test_add`` (``test_multiplier_input``).
   * - S3
     - A trap did not cancel a younger divide that had not committed early,
       and the divide later wrote a reused completion buffer entry.
     - data corruption
     - A trap cancels the divide engine's operation unless it committed
       early.
     - not written yet (``test_trap_cancels_div``), divider not built
   * - S4
     - Enabling only the overflow trap stopped early commit for every divide
       and square root.
     - missed target
     - Early commit checks the operand exponents, refusing for overflow or
       underflow traps only when those are possible. Square root always
       passes these two checks.
     - not written yet (``test_div_early_commit_enables``), divider not
       built
