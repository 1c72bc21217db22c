.. ============================================================================
.. rdq_bmul.rst : residue checks of the binary multiplier
.. ============================================================================

==========================
rdq_bmul Residue Checks
==========================

1  Design
=========

``rdq_bmul`` checks its binary product, its FMA fold and its BCD and binary
converters by residues. Each check compares the residue of a result with a
residue predicted from the operation's own inputs, captured when those inputs
were loaded. The residue trees read existing flops or flop-to-flop copies and
sit on their own registered stages, so no check adds a cycle or a load to the
array, fold or conversion paths. All residues are formed by ``rdq_res`` and
``rdq_res_mul``. Binary fields are taken modulo 15, and BCD against binary
modulo 3.

The checks drive one new output of the unit, described in the table below.

==================  =====  ===================================================
Port                Width  Meaning
==================  =====  ===================================================
``bmul_chk_e6``     3      {``BCVT``, ``BFMA``, ``BMUL``}, in the order of
                           the ``CHK`` mask bits 3 to 1
==================  =====  ===================================================

A bit is high in the cycle two cycles after the operation's ``bmul_valid_e4``
cycle (its E6 cycle) when that check of that operation failed, and low in
every other cycle. ``iss_flush`` clears every stage of every check, so a
cancelled operation never leaves a bit for a later one. In ``rdq_top`` the
port drives the wire ``bmul_chk_e6``, which nothing reads yet.

The checks are exact for every fault-free operation. A decimal integer
conversion runs the array on operands it does not read and takes nothing from
it, so ``BMUL`` does not judge it. Every other operation of the unit is judged
whatever its operand classes, including the specials that take the special
bundle, because each relation below holds for any register contents.

2  Product Check (BMUL)
=======================

2.1  Multiply and FMA
---------------------

The array retires 18 resolved product bits per iteration and keeps the rest
of the product in a carry-save pair. Every row enters as {1, ~neg, ±m} with
its negate unit apart, and the row constants together with the 2^114 that the
accumulator starts with add up to exactly 2^132. Every compressor input is
therefore non-negative, and the partial product P of any iteration satisfies
\|P\| < 2^130, so the 133-bit sum 2^132 + P never reaches 2^133 and no
compressor drops a carry. The accumulator therefore never wraps, and after
the last iteration its pair plus the pending low carry equals 2^114 plus the
high product exactly.

The table below gives the fields that the check reads after the last
iteration, in product bit weights.

===========================  =====  ========================  ================
Field                        Width  Weight of bit 0, top bit  Wrap
===========================  =====  ========================  ================
``bmul_acc_sum``             115    2^126, 2^240 (unsigned)   none
``bmul_acc_carry``           115    2^126, 2^240 (unsigned)   none
``bmul_low_carry``           1      2^126                     none
``bmul_low``                 108    2^18, 2^125               none
``u_res.res_low_first``      18     2^0, 2^17                 none
constant                     --     -2^240                    --
===========================  =====  ========================  ================

With 2^126 = 4 and 2^240 = 1 modulo 15, the check is

  4 (r(sum) + r(carry) + cin) - 1 + r(low) = r(a) r(b)  (mod 15),

where r(a) and r(b) are the residues of the two normalized significands,
taken from ``unp0_nsig_e2`` and ``unp1_nsig_e2`` in E2. The product of two
113-bit values is below 2^226, so the resolved product equals a·b exactly and
the truncation of the resolve adder drops only the constant. The low part's
bits 17 to 0 leave ``bmul_low`` at the last iteration, so ``u_res`` copies
them flop to flop in that cycle.

2.2  Held Operands
------------------

A flip in one factor changes the product by a multiple of the other factor,
which the product check cannot see when the other factor is 0 modulo 15 (a
binary128 significand of 1.875 is). The held factors are therefore checked
against their captured residues after their last use.

* ``bmul_mcand`` is read in the cycle after the last iteration and compared
  with r(a).
* The multiplier is a shift register, so the check sums what the recoder
  reads. In each of iterations 1 to 6 the recoder's 19 bits
  (``bmul_mplier[17:0]``, ``bmul_mprev``) are copied to ``u_res.res_copy``,
  and the next cycle adds the residue of the signed chunk (top bit weight
  -2^17) plus the borrow bit, weighted 4^(i-1), into ``u_res.res_read``. The
  sum must equal the residue of bits 112 to 18 of the multiplier plus bit 17,
  captured in E2. Iteration 0 reads the multiplier straight from
  ``unp1_nsig_e2``, so no flop of the unit is involved.

2.3  Radix Conversions
----------------------

A conversion multiplies M (the binary source significand, binary64 moved to
the top) or N (the normalized coefficient) by S = F × 5^b, which the serial
multiplier ``u_xsm`` forms 18 bits per cycle from the table entries F
(256 bits) and P (147 bits) and feeds to the recoder in 23 iterations. Both
multipliers use the row constants of section 2.1 and never wrap. S is below
2^403 and the product T = M·S below 2^516, so the 102-bit resolve of the last
iteration drops only the accumulator constant. The product is held in three
parts, given in the table below.

==============================  =====  ===============  ======================
Field                           Width  Weight of bit 0  Source
==============================  =====  ===============  ======================
``u_xcv.u_prod.prod_high``      102    2^414 (= 4)      resolve, last iteration
``u_xcv.u_prod.prod_low``       152    2^262 (= 4)      last 8.4 chunks
dropped chunks                  262    2^0              ``prod_low[17:0]``
                                                        leaving in iterations
                                                        8 to 22
==============================  =====  ===============  ======================

Iteration 8 drops product bits 9 to 0 above eight bits of an earlier
operation, which are masked. A chunk dropped in iteration i has weight
2^(18i - 152), which is 4^i modulo 15. The check is

  4 r(prod_high) + 4 r(prod_low) + r(dropped) = r(M) r(F) r(P)  (mod 15),

with r(F) and r(P) taken from the table outputs in the table cycle and r(M)
from the multiplicand as it is loaded. The held operands are checked as well.

* ``bmul_mcand`` against r(M), and ``u_xsm.xsm_mcand`` against r(P), in the
  cycle after the last iteration.
* F as the serial multiplier's steps read it (``xsm_mplier[17:0]``,
  ``xsm_mprev``, weight 4^k) against r(F).
* S as the recoder reads it (``xsm_chunk``, ``xsm_prev``, weight 4^i)
  against r(F) r(P). This catches a flip of S when r(M) is 0.

3  FMA Fold Check (BFMA)
========================

The fold adds the product field P and the aligned addend field C, both 342
bits (the 341-bit field of 3p + 2 bits above one sticky bit), unsigned, with
the top bit at weight 2^341 of the field. F1 forms the low 171 bits with both
carry-ins, F2 the high 172 bits and the magnitude, and F3 holds the magnitude.

An addition is exact, because P + C stays below 2^342. A subtraction is
computed modulo 2^343 as P + ~C + 1, and its top bit is the sign detection:
the magnitude is P - C when it is 0, and the ones' complement of the carry-in-0
sum, which is C - P, when it is 1. The wrap of the 343-bit sum is thus
resolved before the magnitude is stored, and the check is

  r(mag) = r(P) + r(C), r(P) - r(C) or r(C) - r(P)  (mod 15)

for an addition, a subtraction with sign 0 and a subtraction with sign 1. The
sign is copied from ``fma_f2_neg`` in F2.

r(P) is predicted from the multiplier check: twice r(a) r(b), because the
product enters the field one bit up, 2 for the stand-in unit under a dominant
addend, and 0 for a zero product. This covers the placement and the F1
product flops. r(C) is read from the F1 addend flops, because the aligner is
not covered.

The low half's carry-outs are the registered nodes of the split adder. Each
is registered a second time in ``u_fma.u_fres`` (``fres_carry0_copy``,
``fres_carry1_copy``), and the copies are compared with ``fma_f2_carry0`` and
``fma_f2_carry1`` in F2. A mismatch joins the fold's result.

4  Converter Checks (BCVT)
==========================

Each converter's BCD and binary forms of one value must agree modulo 3. The
check follows the converter in every cycle in which it holds the
operation's data, and not only the finished value, because a flip in a high
bit is carried out of the top of the register by the later steps. The
dropped multiple of 2^113, 2^67 or 10^36 is not 0 modulo 3 and can cancel
the flip, and a flipped BCD digit of 13 or more wraps in the add of 3 of
the integer converter with the same effect. The table below lists the
relations, in which s counts the steps done.

=======================  ==================================  ====================================
Conversion               Source, captured                    Relation checked each cycle
=======================  ==================================  ====================================
``CVTSF``, ``CVTUF``     magnitude y of ``iss_host_e2``      r(``cvt_mag``) - r(``cvt_bcd``)
                         (2^64 - host when negative), E2     = (-1)^s r(y)
``CVTFS``, ``CVTFU``     integer digits of the shifted       r(``cvt_acc``) + r(``cvt_bcd``)
                         coefficient (20 digits), E2         = r(digits)
decimal to binary        coefficient, as a 2-digit group     r(``xd2b_value``) = sum of the
                         and eight 4-digit groups, E2        groups taken so far
binary to decimal        ``u_prod.prod_y``, as an 8-bit      r(``xb2d_bcd``) = e, with e the
                         group and ten 11-bit groups,        top group and then g - e for each
                         converter start cycle 27            group g taken
=======================  ==================================  ====================================

The relations follow from 10^4 = 1 and 2^11 = -1 modulo 3. ``cvt_mag``
holds the magnitude bits not yet taken, moved up by 11s bits, and
``cvt_bcd`` of ``CVTFS`` the digits not yet taken. The converters are exact
for any digit values in a fault-free operation, and 2^64 is 1 modulo 3, so
no fault-free conversion fails. A flip is seen in the cycle it is made, or,
for ``xd2b_digits`` and ``xb2d_rest``, in the cycle after its group is
taken, before any later step can carry it out.

The first compare of a conversion overwrites the gathered result and each
later one adds to it, so the result of the conversion before it is kept
until its own report.

5  Check Cycles
===============

Cycles are counted from the operation's E2 cycle. The table below gives the
cycle in which each stage of each check runs.

==============================  ==========  ========  ========  ===============
Operation and check             Residues    Compare   E4 valid  ``bmul_chk_e6``
==============================  ==========  ========  ========  ===============
``MUL``, ``BMUL``               7           8         7         9
``FMA``, ``BMUL``               7           8         10        12
``FMA``, ``BFMA``               7 and 9     10        10        12
integer conversion, ``BCVT``    1 to 7      2 to 8    7         9
to binary, ``BMUL``             34          35        36        38
to binary, ``BCVT``             1 to 9      2 to 10   36        38
to decimal, ``BMUL``            26          27        40        42
to decimal, ``BCVT``            28 to 39    29 to 40  40        42
==============================  ==========  ========  ========  ===============

A conversion's results wait in ``xres_bad`` and ``xcres_bad`` until two
cycles after its hand-over strobe.

6  Covered Flops
================

The table below lists the flops whose single-bit flips the checks detect,
below ``rdq_top``, with the cycles in which they hold an operation's data. The
cycles are those of a multiply or FMA (iterations 0 to 6) and of a binary to
decimal (BD) or decimal to binary (DB) conversion.

==========================================  =====  =====  ===================
Flop                                        Bits   Check  Cycles held
==========================================  =====  =====  ===================
``u_bmul.bmul_acc_sum``                     115    BMUL   1 to 7; BD 3 to 25,
                                                          DB 11 to 33
``u_bmul.bmul_acc_carry``                   115    BMUL   as above
``u_bmul.bmul_low_carry``                   1      BMUL   as above
``u_bmul.bmul_low``                         108    BMUL   1 to 7
``u_bmul.bmul_mcand``                       113    BMUL   1 to 7; BD 1 to 26,
                                                          DB 11 to 34
``u_bmul.bmul_mplier`` (bits 107 to 0)      108    BMUL   1 to 6
``u_bmul.bmul_mprev``                       1      BMUL   1 to 6
``u_bmul.u_xcv.u_xsm.xsm_mplier``           256    BMUL   BD 2 to 24, DB 2 to 32
``u_bmul.u_xcv.u_xsm.xsm_mprev``            1      BMUL   as above
``u_bmul.u_xcv.u_xsm.xsm_mcand``            147    BMUL   BD 2 to 26, DB 2 to 34
``u_bmul.u_xcv.u_xsm.xsm_acc_sum``          149    BMUL   BD 2 to 24, DB 2 to 32
``u_bmul.u_xcv.u_xsm.xsm_acc_carry``        149    BMUL   as above
``u_bmul.u_xcv.u_xsm.xsm_low_carry``        1      BMUL   as above
``u_bmul.u_xcv.u_xsm.xsm_chunk``            18     BMUL   BD 3 to 25, DB 11 to 33
``u_bmul.u_xcv.u_xsm.xsm_prev``             1      BMUL   as above
``u_bmul.u_xcv.u_prod.prod_low``            152    BMUL   BD 4 to 26, DB 12 to 34
``u_bmul.u_xcv.u_prod.prod_high``           102    BMUL   BD 26, DB 34
``u_bmul.u_fma.fma_f1_pfield``              342    BFMA   7
``u_bmul.u_fma.fma_f2_low0``, ``low1``      342    BFMA   8, the one the sum
                                                          selects
``u_bmul.u_fma.fma_f2_carry0``, ``carry1``  2      BFMA   8
``u_bmul.u_fma.fma_f2_high_p``, ``high_c``  344    BFMA   8
``u_bmul.u_fma.fma_f3_mag``                 342    BFMA   9
``u_bmul.u_cvt.cvt_bcd``                    80     BCVT   1 to 7
``u_bmul.u_cvt.cvt_mag``                    55     BCVT   1 to 5
``u_bmul.u_cvt.cvt_acc``                    67     BCVT   1 to 7
``u_bmul.u_xcv.u_xd2b.xd2b_value``          113    BCVT   DB 1 to 9
``u_bmul.u_xcv.u_xd2b.xd2b_digits``         128    BCVT   DB 1 to 8
``u_bmul.u_xcv.u_dec.u_xb2d.xb2d_bcd``      144    BCVT   BD 28 to 39
``u_bmul.u_xcv.u_dec.u_xb2d.xb2d_rest``     110    BCVT   BD 28 to 37
==========================================  =====  =====  ===================

These are 3,606 flops. A flip in one of the checks' own 305 flops can raise
a bit, but as a single fault it cannot hide a datapath error. The integer
converters' flops are read once more in cycle 7, after the window was taken
in cycle 6, so a flip then raises ``BCVT`` although the result is right.

7  Uncovered Flops
==================

The registers of ``rdq_bmul`` and its submodules hold 6,170 flops, of which
2,259 are not covered. They are listed in the table below.

==========================================  =====  ===========================
Flop                                        Bits   Reason
==========================================  =====  ===========================
``u_bmul.u_fma.fma_f2_mark``                343    leading-digit indicator
``u_bmul.u_fma.fma_f1_cfield``              342    aligner output, read by the
                                                   fold and the check in the
                                                   same cycle
``u_bmul.u_xcv.u_prod.prod_mask``           230    run test mask
``u_bmul.bmul_sum_e4``, ``bmul_carry_e4``   288    hand-over window
``u_bmul.u_xcv.u_prod.prod_win``            144    window selection
``u_bmul.bmul_spec_pay_e4``                 136    special payload, constant
``u_bmul.u_xcv.u_prod.prod_y``              118    window selection, read by
                                                   the converter and the check
                                                   in the same cycle
``u_bmul.u_fma.fma_hold_csig``              113    aligner input
``u_bmul.u_xcv.u_xd2b.xd2b_sig``            113    normalizer output, read by
                                                   the multiplicand load and
                                                   the check in the same cycle
``u_bmul.bmul_mplier`` (bits 125 to 108)    18     zero fill, never read
exponents, shifts and clamps                222    not residue values
control, flags and strobes                  192    not residue values
==========================================  =====  ===========================

8  Verification
===============

The unit benches check ``bmul_chk_e6`` in every cycle of every test:
``test_bmul_array``, ``test_bmul_chain``, ``test_bmul_fma``, ``test_bmul_cvt``
and ``test_bmul_res`` in ``dv/units/bmul``, and the five modules of
``dv/units/xcv``. In the top-level tests ``a_no_check_alarm`` of
``rdq_bmul_chk`` asserts that the port stays 0. The injection tests
(``test_bmul_res``, ``test_xcv_res``) flip one bit of a covered flop with a
cocotb deposit in a given cycle, run without their E8 comparison, and require
exactly the expected bits at the operation's E6 cycle and 0 everywhere else.
Their converter flips include high bits flipped in early steps, which the
later steps carry out of the register, and the BCD of y in its hand-over
cycle.
The table below gives the expected bits.

=================================  =============================================
Flip                               Expected bits
=================================  =============================================
multiply, product flops            ``BMUL``
FMA, product flops                 ``BMUL`` and ``BFMA`` up to the last
                                   iteration, ``BMUL`` alone after it or when
                                   the flip is in a factor whose partner is 0
                                   modulo 15
FMA, fold flops                    ``BFMA``
conversion, product flops          ``BMUL``
conversion, converter flops        ``BCVT``
integer conversion, array flops    none
flushed operation, any flop        none
=================================  =============================================

9  Limits
=========

* A flip of ``fma_f1_cfield``, ``prod_y`` or ``xd2b_sig`` in the one cycle in
  which the datapath and the check read it together is not detected. For
  ``prod_y`` this is cycle 27 and for ``xd2b_sig`` cycle 10.
* A fold flop that the selected sum does not read (``fma_f2_low1`` of an
  addition, for example) is not checked, and its flip changes no result.
* ``BMUL`` does not judge a decimal integer conversion, whose result does not
  depend on the array.
* A flip of ``xsm_mcand`` hides from the S comparison when r(F) is 0, and is
  then found only by the held P comparison after the last iteration.
