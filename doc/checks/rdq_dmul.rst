.. ============================================================================
.. rdq_dmul.rst : residue checks of the decimal multiplier
.. ============================================================================

=======================================
Decimal Multiplier Residue Checks
=======================================

1  Design
=========

The decimal multiplier checks its product and its FMA fold modulo 9 in the
cycles that the operation already spends in the unit and in E4 and E5. The
checks add no cycle and change no result, flag or latency. Each check is
exact, so a fault-free operation never raises one, whatever its operand
classes, rounding attribute, coefficient lengths or declet forms.

The checks are built in ``rtl/rdq_dmul_res.v`` (instance ``u_res``) from the
residue generator ``rdq_res`` and the residue product ``rdq_res_mul``. Four
residue trees of 35 digits (the lanes) are shared in time, and a fifth tree
sums the saved carries of the accumulator. The second carry tree of the fold
is ``u_fold.u_pfx_copy``.

The new port of ``rdq_dmul`` is listed below.

=================  =====  =====  ============================================
Port               Dir    Width  Meaning
=================  =====  =====  ============================================
``dmul_chk_e6``    out    2      Bit 0 DMUL, bit 1 DFMA. A bit is high in the
                                 E6 cycle of an operation, exactly two cycles
                                 after its ``dmul_valid_e4`` cycle, when that
                                 check failed, and low in every other cycle.
=================  =====  =====  ============================================

``rdq_top`` leaves the port unconnected until the issue unit takes it into
``eng_chk_e6``.

2  Checked Fields
=================

A field is summed by its 4-bit groups, so a group of any value 0 to 15 counts
with that value and a digit shift leaves the residue unchanged. The fields
that the checks sum are listed below with their width, the weight of their
top digit and the source of their wrap count. P is 34 for decimal128 and 16
for decimal64.

==========================  ======  ================  ==========================
Field                       Digits  Top digit weight  Wrap count
==========================  ======  ================  ==========================
``dmul_acc_sum``            34      10^(P+33)         none: see below
``dmul_acc_carry``          34      10^(P+33)         none, one bit a digit
``dmul_low``                34      10^(P-1)          none: only zeros leave it
``dmul_x1`` to ``dmul_x9``  35      10^34             none: 9 x (10^34 - 1)
                                                      fits 35 digits
``fma_ystar``               104     10^103            none, digit form Y + 6
                                                      or 15 - Y
``fold_mag``                104     10^103            ``fold_cout1``, the carry
                                                      out of sum + 1
==========================  ======  ================  ==========================

The accumulator never wraps. Its top position adds only a digit of the
selected multiple (at most 8, because 9 times a 34-digit coefficient stays
below 9 x 10^34) to a zero held digit and no saved carry, so its carry out is
always zero, and that of the first digit's two multiples likewise. The low
digits shift right and drop only the zero digits below the first retired
digit. The fold sum of an addition stays below 10^104, because the product
field is below 10^69 and the addend's leading digit lies at field digit 103
or lower. In a difference the adder adds the nines' complement of Y, whose
field loses 10^104 (1 modulo 9) exactly when sum + 1 carries out, and that
carry is the adder's own sign detection, ``fold_cout1``.

3  Relations
============

3.1  Product (DMUL)
-------------------

The residues a of the multiplicand and b of the multiplier are taken from
the inputs of the operand registers in the load cycle (E2 for a multiply,
the normalize cycle for an FMA), through lanes 0 and 1. After the last
iteration the following must hold, with every product modulo 9 taken by
``rdq_res_mul``:

- res(``dmul_acc_sum``) + res(``dmul_acc_carry``) + res(``dmul_low``) = a b
- res(``dmul_xk``) = k a for k = 1 to 9 (so res(``dmul_x9``) = 0)
- the residue of the multiplier digits used, starting with the digit taken
  in the load cycle and adding ``dmul_mplr[3:0]`` in each iteration, is b,
  and ``dmul_mplr`` is zero

The multiples and the multiplier digits are checked after their last use
because the product residue cannot see them when the other factor's residue
is 0. A multiplier with nine ones above a zero digit 0 uses ``dmul_x1`` nine
times, so a flip in it changes the product by a multiple of 9. The held
multiplicand is ``dmul_x1``.

3.2  FMA fold (DFMA)
--------------------

The fold adds X, the product field in ``fold_x``, to Y*, the addend operand
in ``fma_ystar``. X has residue a b, or the sticky digit ``fma_prod_nz``
when the addend clamps (``fma_clamp``). Y* holds Y + 6 in every digit for a
sum and 15 - Y for a difference, and over 104 digits both forms add 3 to the
residue of Y or of -Y. With y the residue of Y* and T = x + y + 6, the
magnitude in ``fold_mag`` must have residue T, except for a difference
without a carry out of sum + 1 (``fma_sub`` and not ``fold_cout1``), whose
nines' complement Y - X has residue -T. The sticky digit of the addend
belongs to Y* and needs no term of its own.

The split register of the fold's carry tree (``u_fold.u_pfx``, after level 4)
is a set of carry nodes. A false carry into a digit whose operand digits sum
to nine changes that digit by nine without a carry out, which no residue
sees. A second tree, ``u_fold.u_pfx_copy``, takes the same inputs with its
own split register, and every carry of the two trees is compared in the
stage after the register. A mismatch joins the DFMA result. The copy is kept
apart in synthesis by a ``dont_touch`` attribute on its instance.

4  Schedule
===========

The lanes serve the cycles below, counted from the cycle L in which
``dmul_last`` is high. Lanes 0 and 1 take the next operation's operands in
its load cycle, which can be L + 1 or L + 2 after a multiply, so after L they
serve only FMA cycles, before which no load can come. Each lane residue is
registered and compared in the next cycle, except ``dmul_x9``, which is
compared with zero straight from its tree.

==============  ===============  ===============  ========  ===============
Cycle           Lane 0           Lane 1           Lane 2    Lane 3
==============  ===============  ===============  ========  ===============
Load            multiplicand     multiplier       -         -
L - 2, FMA      ystar digits     ystar digits     -         ystar digits
                0 to 34          35 to 69                   70 to 103
L - 1           ``dmul_x1``      ``dmul_x2``      ``x4``    ``x5``
L               ``acc_sum``      ``low``          ``x8``    ``x3``
L + 1           -                -                ``x6``    ``x7``
L + 2           -                -                ``x9``    -
L + 3, FMA      ``fold_mag``     ``fold_mag``     -         ``fold_mag``
                0 to 34          35 to 69                   70 to 103
==============  ===============  ===============  ========  ===============

The compares of each operation are listed below. E4 is L + 1 for a multiply
and L + 4 for an FMA.

============================================  ==========  ================
Compare                                       Cycle       Bit
============================================  ==========  ================
``dmul_x1``, ``x2``, ``x4``, ``x5``           L           DMUL
multiplier digits, ``dmul_mplr`` zero         L           DMUL
product, ``dmul_x8``, ``dmul_x3``             L + 1       DMUL
``dmul_x6``, ``dmul_x7``, ``dmul_x9``         L + 2       DMUL
carry tree copy                               L + 2       DFMA
fold magnitude                                L + 4       DFMA
============================================  ==========  ================

The failures of an operation collect in ``u_res.res_fail`` until its E5
cycle and then pass to ``dmul_chk_e6``. A flush (``iss_flush``) in any cycle
up to the E5 cycle clears them, so no bit is left over from a cancelled
operation. The output is a flop, and a flush in the E6 cycle itself does
not clear the bit already shown.

5  Covered Flops
================

The flops below (names under ``rdq_top``) hold operation data that a check
sees. The cycles are those of each operation.

============================================  ========  ==========================
Flop                                          Bits      Cycles covered
============================================  ========  ==========================
``u_dmul.dmul_x1`` to ``u_dmul.dmul_x9``      140 each  load (sums cycle for x3,
                                                        x6, x7, x9) to L - 1
``u_dmul.dmul_mplr``                          136       load to L - 1
``u_dmul.dmul_acc_sum``                       136       load to L
``u_dmul.dmul_acc_carry``                     34        load to L
``u_dmul.dmul_low``                           136       load to L
``u_dmul.u_fold.fold_x``                      416       L + 1
``u_dmul.u_fold.fold_raw``                    416       L + 2
``u_dmul.u_fold.fold_gen``, ``fold_prop``     208       L + 2
``u_dmul.u_fold.fold_mag``                    416       L + 3
``u_dmul.u_fold.u_pfx.pfx_gen_reg``,          208       L + 2
``pfx_prop_reg``
``u_dmul.fma_ystar``                          416       L - 1 to L + 1 (sampled
                                                        in L - 2)
============================================  ========  ==========================

``fma_ystar`` is taken again every cycle from the held addend, so only a
change between the sample and its use in L + 1 is seen. Synthesis removes
some constant bits of these registers (3,543 bits remain).

6  Uncovered Flops
==================

Of the 6,373 flops of the synthesized ``rdq_dmul`` (``make synth-unit``),
3,543 are covered, 261 belong to the checks and the carry tree copy, and
2,569 are not covered. The uncovered ones are listed below by group.

==========================================  =====  =============================
Group                                       Bits   Reason
==========================================  =====  =============================
``u_fma`` held operands ``fma_coef0`` to    1,365  aligner and operand capture;
``fma_coef2``, ``fma_coef2_n``,                    the FMA multiplicands are
``fma_mcand``, ``fma_mplr``, ``fma_avec``,         read once, in the load cycle
``fma_coarse`` and ``fma_add_sticky``
``u_fma`` exponents, classes, signs,        358    aligner and control
shifts, floor and base
``u_fold.fold_nz``, ``fold_lead``,          232    leading-digit search and
``fold_sign_held``                                 window
``dmul_spec_*``, ``dmul_exp*``,             294    exponent, placement, specials
``dmul_lzc*``, placement and control               and control
Hand-over flops ``dmul_*_e4``               320    window output
==========================================  =====  =============================

The window selection of both paths (``u_win``, the fold's barrel and
leading-digit count), the exponents and the control state are not covered.
The high-half resolve adders of ``u_win`` and ``u_fold`` are combinational.
The fold's resolve is covered through ``fold_x``, whose prediction comes from
the operand residues, and the window's resolve is not.

7  Verification
===============

Every run of the bound checker ``rdq_dmul_chk`` asserts that
``dmul_chk_e6`` stays low (``a_no_residue_alarm``), so every top-level test
checks for false alarms. The placement and window assertions of that
checker read datapath values, and they and ``a_no_residue_alarm`` are left
out of runs that define ``RDQ_FAULT_RUN``.

The unit bench (``make test-unit UNIT=dmul``) fails any of its runs in which
``dmul_chk_e6`` rises without a fault. ``test_residue_clean`` adds every
pair of coefficient lengths, all-nines products, clamped addends, full
cancellation, differences on both sides of zero and specials.
``test_residue_inject_product``, ``test_residue_inject_held`` and
``test_residue_inject_fold`` flip one bit of each covered group while an
operation holds it and require the expected bits in that operation's E6
cycle and nowhere else. ``test_residue_inject_cancel`` flushes operations
with such a fault in their E4 or E5 cycle and requires no bit at all. The
held-factor cases and the carry node case also
require that the product or fold residue alone agrees, so that they show
what only the held-factor check or the tree copy can see.
