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
Rows S1 to S4 were found in a second review of the revised plan. Rows R1 to
R8 were found in a third review, of the plan's change that sends divide
results through the pipeline and of the memory queue interface. Row R9 was
found while that change was brought up at the top level. Rows R10 to R14 were
found in a fourth review, of the change that drives the retire port from a
report register behind the report queue. Row R15 is a case that the fix of
row R14 left open. Rows X1 to X5 were found in a review of the plan for the
conversions between the decimal and binary formats, before that work began.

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
     - ``test_top_div`` (``test_div_early_commit``,
       ``test_div_early_commit_enables``, ``test_div_younger_overwrite``,
       ``test_div_refused_cancelled``) and ``test_top_perf``
       (``test_throughput_during_divide``)
   * - DR-2
     - A multiplier E4 reservation delays a dependent add by one cycle, so a
       zero-spread check of the dependent interval fails on a correct design.
     - unmeasurable target
     - Latency is checked per operation from IS to result write, and
       structural stalls are counted separately.
     - ``test_top_perf`` (``test_dependent_chain_interval``,
       ``test_independent_throughput``, ``test_class_latency``) and the
       latency monitor of every top-level test, which checks every class.
   * - DR-3
     - The first stage read the buffer entry and then unpacked and normalized
       a subnormal, about 32 logic levels against 2.35 ns.
     - cannot close timing
     - A separate IS stage selects and forwards operands into the E1 flops,
       and E8 is kept short for forwarding.
     - ``make synth``, slow corner at 2353 ps: the whole design meets the
       clock by the layout estimate (58.6 ps of slack). Before buffer
       repair the operand select into the E1 flops has 79.6 ps of slack,
       and the worst paths lie in the binary multiplier, the align unit and
       the decimal divider (listed in the README). ``make pnr`` meets setup
       in every unit at both corners.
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
     - ``test_top_mem`` (``test_reset_under_loads``), the unit test
       ``test_rf_directed`` (``test_reset_under_loads``) and the bound checker
       ``rdq_rf_chk`` (no write-back for a tag that is not outstanding)
   * - DR-6
     - A younger 4-byte load inside an older 16-byte store at another address
       is performed first and returns old bytes.
     - data corruption
     - Overlap is checked on byte ranges, and the L1 performs overlapping
       requests in request order.
     - ``test_top_mem`` (``test_mem_overlap``) and the unit test
       ``test_rf_directed`` (``test_mem_overlap``). The testbench's L1 model
       reorders only requests that do not overlap.
   * - DR-7
     - fma(1, 1, 2^100) needs the addend above a 226-bit field and comes out
       rounded and inexact.
     - wrong result
     - The addend is aligned in a 341-bit field, and the FMA cycles cover
       that width.
     - ``test_top_mul`` (``test_fma_addend_range``) and the unit test
       ``test_bmul_fma`` (``test_fma_addend_range``)
   * - DR-8
     - Decimal 1E0 / 3000000000000000000000000000000000E0 spends 33 of 36
       quotient digits on leading zeros.
     - wrong result
     - ``rdq_ddiv`` normalizes both coefficients in its first cycle, with a
       10-cycle tail for decimal128 and 8 for decimal64.
     - unit testbench ``test_ddiv`` (``test_ddiv_lzc_pairs``, every pair of
       leading-zero counts)
   * - DR-9
     - Decimal64 125E-1 to int64 cannot be rounded to 12 in the binary array,
       nor can 12E+3 be scaled.
     - wrong result
     - A digit shifter scales and splits the coefficient before conversion,
       and the round-up reaches E4 as an injection.
     - ``test_top_mul`` (``test_cvt_decimal_int``) and the unit test
       ``test_bmul_cvt`` (``test_cvt_decimal_int``,
       ``test_cvt_decimal_int_chain``)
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
     - E4 bound assertions ``a_e4_single`` and ``a_e4_arrival`` in every
       top-level test, and ``test_top_mul`` (``test_mul_mix``)
   * - S1
     - A store was reported while its data still waited behind a low L1
       ready, so the host could read stale data.
     - data corruption
     - A store's report completes only when the L1 accepts its request, which
       orders it before later accesses.
     - ``test_top_mem`` (``test_store_report_order``)
   * - S2
     - FMA with a = b = 1 + 2^-112, c = 2^-112 - 2^-224 and RTZ lost the carry
       from the bits below the window (exact result 1 + 3 x 2^-112).
     - wrong result
     - The FMA cycles resolve the bits below the window and pass their carry
       into E4 as a separate input, with sticky from the resolved sum.
     - ``test_top_mul`` (``test_fma_low_carry``) and the unit test
       ``test_bmul_fma`` (``test_fma_low_carry``)
   * - S3
     - A trap did not cancel a younger divide that had not committed early,
       and the divide later wrote a reused completion buffer entry.
     - data corruption
     - A trap cancels the divide engine's operation unless it committed
       early.
     - ``test_top_div`` (``test_trap_cancels_div``,
       ``test_div_refused_cancelled``)
   * - S4
     - Enabling only the overflow trap stopped early commit for every divide
       and square root.
     - missed target
     - Early commit checks the operand exponents, refusing for overflow or
       underflow traps only when those are possible. Square root always
       passes these two checks.
     - ``test_top_div`` (``test_div_early_commit_enables``) and the unit
       test ``test_div_ec``
   * - R1
     - A divide reached the head of the buffer while already in E4 to E8 and
       committed early, but its E8 result still went to its freed entry, so
       register port 1 was never written and its report never completed.
     - hang
     - The early-commit state is held in ``rdq_iss_div`` and read at E8, not
       taken from the reservation record.
     - ``test_top_review`` (``test_div_head_at_finish``)
   * - R2
     - An early-committed divide's E8 result was forwarded by its old buffer
       index to a load that had reused the entry.
     - data corruption
     - The divide's destination, early bit and overwritten bit are kept
       apart from the buffer, and its E8 result is forwarded only to readers
       whose scoreboard entry names the divide engine.
     - ``test_top_review`` (``test_div_early_forward_reuse``)
   * - R3
     - ORing the engine bundles into E4 let stale or unreset bits of an idle
       engine corrupt another engine's result.
     - data corruption
     - Every bundle is masked by its own reset valid before the OR, and the
       engines clear their idle bundles.
     - bound assertion ``a_e4_single`` and ``test_top_review``
       (``test_engine_slot_mix``)
   * - R4
     - A control register read formed at E8 missed the flags of older
       operations that commit later.
     - wrong flags
     - ``RDCR`` reads the control register at commit, in order, and waits
       until no early-committed divide is outstanding.
     - ``test_top_review`` (``test_rdcr_after_flags``)
   * - R5
     - A trap cleared every pipeline valid, including an early-committed
       divide in E4 to E8, whose report then never completed.
     - hang
     - The flush spares the early-committed divide in the control line and
       in its reservation record.
     - ``test_top_review`` (``test_trap_during_div_tail``)
   * - R6
     - A load whose request was offered but not accepted at a trap was
       dropped and its tag reused.
     - data corruption
     - A load that is offered or outstanding at a trap keeps its tag, its
       request stays until accepted, and its response writes nothing.
     - ``test_top_review`` (``test_trap_with_offered_load``), unit test
       ``test_rf_directed`` and the assertion ``a_mreq_hold``
   * - R7
     - A writer of register r issued in the cycle an early-committed divide
       wrote r through port 1, and the scoreboard could be cleared.
     - data corruption
     - The issuing operation's pending state wins, as the ordering table of
       the specification states.
     - ``test_top_review`` (``test_div_early_overwrite_same_cycle``)
   * - R8
     - The specification's stall list and ordering table did not cover a
       divide result's pipeline slot.
     - unmeasurable
     - Both now state that every engine result takes the pipeline's fourth
       stage at latency - 4 and that pipeline and load return are the two
       buffer write sources.
     - ``test_top_div`` (``test_div_early_commit``, one stall cycle per
       divide) and ``test_top_review`` (``test_engine_slot_mix``)
   * - R9
     - An early-committed divide's destination was taken over by a younger
       writer that a trap then discarded. The flush cleared the register's
       pending bit while the divide was still due, and a reader after an
       early acknowledge took the old register value.
     - data corruption
     - A trap that discards the younger writer hands the register back to
       the divide, so readers wait for its result.
     - ``test_top_review`` (``test_trap_discards_divide_writer``) and the
       bound assertion ``a_div_dst_pending``
   * - R10
     - The offer cycle of a report is stated from its commit cycle, which is
       not visible at the ports, so the exact offer of a pipeline, illegal or
       trap report cannot be predicted by a testbench.
     - unmeasurable
     - Section 4 of the interface specification gives the commit cycle of
       every operation that does not commit early, from its entry write, its
       place at the head and the number of waiting reports. The cycle of an
       early commit is not given (known issues of the README).
     - ``test_top_retire`` and its port probe check order, stability and
       the offer after the L1 accept and ``obs_dwb_fire``, not the exact
       offer cycle of other reports
   * - R11
     - A trap report had no completion cycle, because a trapping operation
       does not commit, so the timing rule and the acknowledge rule had no
       start for it.
     - unmeasurable
     - The specification states that a trap report is complete in the cycle
       its trap is taken.
     - ``test_top_review_retire`` (``test_trap_behind_store``,
       ``test_trap_behind_divide``, ``test_early_ack_earliest``)
   * - R12
     - A trap reaching the head while all 64 report places are taken needed
       a 65th place. As written, its report would be dropped and the host
       would never acknowledge.
     - hang
     - The specification states that a trap waits at the head, as a commit
       does, until a report place is free. The design already waited.
     - ``test_top_review_retire`` (``test_full_queue_trap_illegal``,
       ``test_full_queue_trap_inexact``, ``test_full_queue_trap_load_error``)
   * - R13
     - The architecture gave two stop points for commit, 64 reports in the
       queue or 64 with the report register, which differ by one accepted
       operation at the issue port.
     - wrong capacity
     - The queue and the register hold 64 reports together, stated once.
     - ``test_top_review_retire`` (``test_capacity``, 82 operations
       accepted) and ``test_top_retire`` (``test_retire_full_queue``)
   * - R14
     - The specification did not say how long a divide or decimal multiply
       cancelled by a trap holds its unit, so the issue cycle of a later
       divide or ``WRCR`` and its stall count could not be predicted.
     - unmeasurable
     - The specification states that a cancelled operation keeps its unit
       and pipeline slot until its result would have been forwarded, and
       that the next divide can be in IS in the forwarding cycle.
     - ``test_top_review`` (``test_cancelled_div_next_div``,
       ``test_cancelled_div_wrcr``, ``test_cancelled_dmul_next_div``,
       ``test_cancelled_dmul_wrcr``)
   * - R15
     - The specification did not say whether the next decimal multiply can
       be in IS in the cycle its predecessor's result reaches the pipeline,
       so its issue cycle and stall count behind a plain or cancelled
       decimal multiply could not be predicted.
     - unmeasurable
     - The specification states that the next decimal multiply can be in IS
       in that cycle, 20 cycles after a D64 ``MUL`` and 38 after a D128
       ``MUL``, also behind a cancelled one.
     - ``test_top_review`` (``test_dmul_next_dmul``,
       ``test_cancelled_dmul_next_dmul``)
   * - X1
     - Decimal128 15E-1 to binary128 has a 4-bit coefficient and a 147-bit
       5^63. With both unnormalized, the product's leading one moves over
       260 bit positions, and after 23 iterations it has left the
       accumulator through the low adder, so the window had no fixed place.
     - wrong result
     - The coefficient is normalized after its conversion, and the table
       holds F(a) and 5^b left-aligned with their exponents, so the leading
       one of N x S lies at product bit 513, 514 or 515. The window and the
       tested bits come from the kept product bits 262 and up, all resolved.
     - unit bench ``test_xcv_lengths`` (``test_decimal_lengths_every_row``,
       ``test_binary_sources_every_row``, ``test_subnormal_widths``) and
       ``test_top_xcv`` (``test_xcv_coefficient_lengths``,
       ``test_xcv_subnormal_sources``)
   * - X2
     - With F(-1) rounded down, 15E-1 to binary128 gives 1.4999...9, so RTZ
       returns 1.5 - 2^-112 and every attribute raises inexact, and 0.5 or
       2.25 trap when inexact is enabled. Binary128 1E40 to decimal128 gives
       99...9 with a fraction of ones.
     - wrong result
     - The bits from below the round position down to a floor 248 bits
       below the leading one are tested for a run of zeros or ones, and a
       match forces guard and sticky to the exact pattern, adding one unit
       for ones. For a decimal destination the test covers the whole
       fraction of y, which is stricter than the plan's round position. The
       worst-case search (``make xcv-search``) shows that no other source
       leaves such a run, with at least 13.52 bits of margin.
     - unit benches ``test_xcv_tables`` (``test_exact_cases``) and
       ``test_xcv_cases`` (``test_hard_cases``), and
       ``test_top_xcv`` (``test_xcv_exact_values``, with the inexact trap
       enabled, and ``test_xcv_hard_cases``)
   * - X3
     - Binary128 15.0 to decimal128 with k = floor(3 log10 2) - 35 gives
       1.5 x 10^36, 37 digits and 121 bits, beyond a 120-bit converter and
       the 36-digit window.
     - wrong result
     - k = floor(e2 log10 2) - P, one larger, so the integer part of y has
       P + 1 or P + 2 digits, at most 118 bits and 36 digits.
     - ``test_top_xcv`` (``test_xcv_decade_boundaries``) and unit bench
       ``test_xcv_lengths`` (``test_binary_sources_every_row``)
   * - X4
     - Binary64 0x1.3c0c9d9d3458bp+0 through decimal64 gives
       1.234567500000000 and then 1.234568 in decimal32, where 1.234567 is
       correct. 0x1.000008637bd06p+0 fails the other way.
     - wrong result
     - Decimal32 is a direct destination, rounded once at 7 digits with
       decimal32 limits (``CVTD32``).
     - ``test_top_xcv`` (``test_xcv_double_rounding``, and binary64 and
       binary128 to decimal32 in ``test_xcv_random``)
   * - X5
     - A conversion holds one of the 16 completion buffer entries, so only
       15 younger operations complete behind it, and independent adds stall
       from the sixteenth until it commits.
     - throughput stated wrongly
     - The specification states that a conversion is never committed early,
       and the stalls behind it are counted as throughput. With the
       specification's latencies (42 and 46, not the plan's 41) the stall
       lasts until the conversion's result is written.
     - ``test_top_xcv`` (``test_xcv_issue_behind``)

2  Decimal fused multiply-add and square root
=============================================

The plan for decimal ``FMA`` and ``SQRT`` in D64 and D128 was reviewed in the
same way before that work began. Its findings are listed below as rows F1 and
F2. Both concern where the decimal FMA places its operands in the fold field,
and the square root plan drew no finding.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - Decimal64 FMA(1E-20, 1E-20, 0E0). A zero coefficient has a leading-zero
       count of P, so the zero addend was placed with its leading digit at
       exponent -1. The shift was clamped, and the product 1E-40 was read as
       sticky or at the wrong exponent (1E-19, or 0 with inexact).
       FMA(0E0, 1E0, 1E-40) folded the addend into sticky below the zero
       product and returned 0 with inexact. Both must give 1E-40 exactly with
       no flag. A dot product that starts from a zero accumulator meets the
       first case at once.
     - data corruption
     - A zero product is placed as if far below the addend, and a zero addend
       as if far below the product, so neither gives a digit or sticky and the
       field's exponent comes from the other operand. The preferred exponent
       stays min(Q(s0) + Q(s1), Q(s2)), and two zeros take the exact-zero rule
       of the specification.
     - ``test_top_dfma`` (``test_dfma_preferred_exponent``) and unit bench
       ``test_dmul`` (``test_fma_spec_examples``, ``test_fma_zeros``): both
       cases, FMA(0E-5, 1, 7) giving 700000E-5, FMA(2, 3, 0E5) giving 6E0,
       and zeros of both signs in every operand place, under the five static
       attributes in the unit bench and, at top level, under three rotating
       attributes per case in CI and all ten in ``make sweep``
   * - F2
     - Decimal64 FMA(1E0, 1E0, 1E-5). The decimal multiply builds its product
       unnormalized and uses the leading-zero counts only in its window cycle.
       Left where it is built, the product ends at exponent 0, and the addend
       at -5 lies below its last digit and goes to sticky
       (1000000000000000E-15 with inexact). Anchoring the field at the
       computed leading digit instead reads the product 30 places too low. The
       result must be 100001E-5 exactly.
     - data corruption
     - For an FMA both coefficients are normalized by their leading-zero
       counts before the iterations, so the product has 2P or 2P - 1 digits
       with its leading digit at one of two fixed places, and the exponent
       takes both counts off. The fold takes the place of the multiply's
       window cycle, so the latencies stay 46 and 28.
     - ``test_top_dfma`` (``test_dfma_preferred_exponent``,
       ``test_dfma_alignment``) and unit bench ``test_dmul``
       (``test_fma_spec_examples``, ``test_fma_short_coefficients``): the
       case, and coefficients of 1 to P digits in both multiplicands against addends
       at every distance from P + 3 digits above the product to 2P + 2 below
       it, in both formats

3  Residue checking and register parity
=======================================

The plan for residue checking and register parity was reviewed in the same
way before the work began. Its findings are listed below as rows C1 to C5.

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - A committed decimal128 store passes its parity check and is offered.
       The L1 holds it for 200 cycles, and in the 40th a bit of the held
       write data flips. The request cannot be withdrawn, so the L1 takes
       the corrupt data and the report completes normally.
     - data corruption
     - The offered write data is driven word by word from whichever of two
       held copies (the store queue entry and the request register, each
       with word parity) has good parity, chosen again in every cycle of the
       offer. Both copies of one word bad while the store is offered raise a
       deferred ``CHK`` for that store. The error is found from flops in the
       first such cycle, because the acceptance input cannot reach the flush
       in the same cycle.
     - ``test_top_err_deferred`` (``test_offered_store_copies``) and the
       unit test ``test_rf_fault`` (``test_held_flip_request_data``,
       ``test_held_flip_queue_data``, ``test_held_flip_parity``,
       ``test_held_flip_request_then_queue``,
       ``test_held_flip_queue_then_request``,
       ``test_held_flip_masked_word``, ``test_held_lost_request_first``,
       ``test_held_lost_queue_first``, ``test_held_lost_at_accept``,
       ``test_held_lost_both_at_accept``)
   * - C2
     - With the completion buffer empty and no trap enabled, a D128 ``DIV``
       issues in cycle t, is the undone head in t + 1 and commits early,
       while E1 finds a parity error in its source in t + 1. The error
       reaches the entry after it is freed, so it is lost or lands on the
       entry's next user. When it is lost, the divider's residue check
       predicts from the same corrupt operand and passes, and a wrong
       quotient is written with good parity.
     - data corruption, or the wrong operation traps
     - An early-commit entry commits only after its E1 parity result has
       joined it. A failing divide then traps precisely with ``PAR``.
     - ``test_top_iss_errors`` (``test_e1_divide_before_early_commit``) and
       ``test_top_err_deferred`` (``test_divide_operand_parity``)
   * - C3
     - Binary128 ``MUL`` with s1 = 1.875, whose significand 15 x 2^109 is 0
       modulo 15. A flip in the held multiplicand during the iterations
       changes the product by a multiple of 15 x 2^109, and the check
       predicts 0 and sees 0. A decimal multiplier coefficient of 111111111
       hides a flip in the 1x multiple in the same way, and the dividers'
       divisor multiples are exposed whenever the quotient formed after the
       flip is 0 modulo the check.
     - data corruption
     - Each operand's residue is captured with the operand. After its last
       use every held operand register is checked against it, and every
       precomputed multiple against its factor times the operand residue.
     - unit tests ``test_bmul_res`` (``test_res_inject_zero_residue``),
       ``test_xcv_res`` (``test_xcv_res_zero_residue``), ``test_dmul``
       (``test_residue_inject_held``) and ``test_div_fault``
       (``test_div_fault_decimal``, ``test_div_fault_binary``,
       ``test_div_fault_alias``), and
       ``test_top_err_residue`` (``test_residue_decimal_multiplier``,
       ``test_residue_divider_precise``)
   * - C4
     - In a decimal add 400 + 500, flipping the registered prefix node that
       feeds only the carry into digit 2 turns 900 into 000 in that digit
       range, a change of 900, which is 0 modulo 9. A group node in binary
       turns a nibble of all ones into 0 with no carry out, a change of
       15 x 16^k, which is 0 modulo 15. In this adder the decimal case gives
       hex A in that digit, because the digit's correction follows the carry
       out that the tree computed, and the residue sees it. The binary case
       is seen by no residue.
     - data corruption
     - The registered nodes of every split carry tree are duplicated and
       compared in the next stage, and the result joins that adder's check.
       Each copy carries a ``dont_touch`` attribute, because synthesis
       merges a copy with the equal flop it checks (it had removed the
       compare of the binary FMA fold).
     - unit tests ``test_add`` (``test_residue_carry_node``), ``test_dmul``
       (``test_residue_inject_fold``) and ``test_bmul_res``
       (``test_res_inject_fold``)
   * - C5
     - Binary128 ``MUL`` by 1.5 has Booth digits -2 and +2 only. The -2 row
       enters the carry-save accumulator in two's complement, so sum plus
       carry exceeds the product by a power of two. An unsigned nibble sum
       counts it, and the check fails with no fault.
     - false alarm
     - Each checked field has a stated width, top-bit weight and wrap
       source, and the prediction takes the wraps off. The residue generator
       takes a signed top word.
     - unit tests ``test_bmul_res`` (``test_res_clean_mul``,
       ``test_res_clean_fma``, ``test_res_clean_fold``), ``test_xcv_res``
       (``test_xcv_res_clean``), ``test_add`` (``test_residue_wrap``),
       ``test_dmul`` (``test_residue_clean``) and ``test_res``
       (``residues_at_design_widths``), and the assertions
       ``a_add_chk_quiet``, ``a_no_check_alarm``, ``a_no_residue_alarm`` and
       ``a_chk_quiet`` in every top-level test without ``RDQ_FAULT_RUN``
