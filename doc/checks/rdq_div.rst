.. ============================================================================
.. rdq_div.rst : residue checks of the divide engine
.. ============================================================================

=======================================
Divide Engine Residue Checks (rdq_div)
=======================================

1  Design
=========

Each divider of ``rdq_div`` checks every divide and square root it computes
with one residue relation between its operands and its final quotient and
remainder, and with a compare of its held operand registers against residues
captured when the operands arrived or in the first cycle the divider holds
them. The decimal divider ``rdq_ddiv`` is checked modulo 9 by
``rdq_ddiv_res``, and the binary divider ``rdq_bdiv`` modulo 15 by
``rdq_bdiv_res``. Every residue is formed by ``rdq_res`` and
every product of residues by ``rdq_res_mul``.

The checks read the remainder after the last step, so the carry-save digits
never enter the relation one step at a time. The residue trees sit on their
own registered stages in the tail cycles and in E4 and E5, and they read only
flops that already exist, the tail adder's output and the quotient select.
No latency, offset or throughput figure changes.

An operation whose result comes from the special bundle, or whose quotient or
root is zero, skips the recurrence and is not judged. Every other operation is
judged, whatever its rounding attribute, including subnormal operands,
results that overflow or underflow and exact results.

2  Ports
========

The check result leaves the divide engine on one new port.

===============  ===  =====  ==================================================
Port             Dir  Width  Description
===============  ===  =====  ==================================================
``div_chk_e6``   out  2      bit 0 ``DDIV``, bit 1 ``BDIV``: high in the cycle
                             two cycles after the operation's ``div_valid_e4``
                             cycle (its E6 cycle) when that check failed, low
                             in every other cycle
===============  ===  =====  ==================================================

Each divider drives its bit on its own output, ``ddiv_chk_e6`` of
``rdq_ddiv`` and ``bdiv_chk_e6`` of ``rdq_bdiv``. ``iss_div_cancel`` clears a
report that is still in E4 or E5, so no report is left behind by a cancel or
a trap flush. A divide that committed early is never cancelled, so its report
always arrives. In ``rdq_top`` the port drives the wire ``div_chk_e6``, which
the issue unit does not read yet.

3  Decimal check
================

3.1  Checked fields
-------------------

Every field is read as a string of 4-bit digits, each counted with its value.
A digit shift does not change a residue modulo 9, so the normalize shifts, the
dividend scaling by ten and the decimal64 root move need no correction. The
fields are listed below.

========================  ==========================  ======  =========  =====================
Signal                    Field                       Digits  Top digit  Wrap
========================  ==========================  ======  =========  =====================
``ddiv_rem_tl``           resolved remainder          37      -10^36     final sign, see below
``ddiv_quo_t2``           selected quotient or root   36      10^35      none, below 10^36
``ddiv_norm0_e3``         dividend or radicand        34      10^33      none
``ddiv_norm1_e3``         divisor                     34      10^33      none
``ddiv_mult_it``, k 1-9   multiple k of the divisor   35      10^34      none, below 10^35
========================  ==========================  ======  =========  =====================

The top digit of the remainder weighs -10^36 when it is 9. The dividend or
radicand and the divisor are captured at count 0.

The remainder is kept as digits and carries (``ddiv_rem_dig_it``,
``ddiv_rem_car_it``). Each step drops the carries out of digit 36, and the
tail adder (``u_resolve``) drops its own carry out, so the resolved remainder
equals the true remainder modulo 10^37. The true remainder lies within 21 of
zero in units of digit 34, so digit 36 is 0 or 9 and the field's top bit is
its sign. The check takes the field as signed, value minus 10^37 when the top
bit is set, which gives the residue of the true remainder. The one wrap that
the check removes thus comes from the remainder's final sign.

3.2  Relations
--------------

A divide step computes w' = 10 w - 10 q D with every value in units of
remainder digit 0, so after n steps the remainder is 10^n w0 - 10 D Q, with Q
the uncorrected quotient. A root step computes w' = 10 w - s (2S + s u), which
keeps w = 10^j (X - S^2). Every power of ten is 1 modulo 9, and the dividend
scaling and the root's first digit change only places, so the relations below
hold exactly modulo 9.

===========  ===================================================================
Operation    Relation checked
===========  ===================================================================
divide       x = r + d (q + n)
root         x = r + (q + n) (q + n)
===========  ===================================================================

Here x and d are the captured residues, r the residue of the signed resolved
remainder, q the residue of the selected quotient, and n the remainder's sign
bit (1 when negative), because a negative remainder selects the quotient one
unit lower. The check keeps its own registered copy of n from the tail adder,
so a flip of the divider's select flop ``ddiv_rem_neg_t2`` fails the relation.

The held operands are compared as follows. A root never reads the second
operand, whose normalize shift may drop digits, so its divisor and multiples
are not compared.

=============================  ===================================  ==========
Register                       Must equal                           Operations
=============================  ===================================  ==========
``ddiv_norm0_e3``              x                                    all
``ddiv_norm1_e3``              d                                    divide
``ddiv_mult_it`` field k       k d                                  divide
=============================  ===================================  ==========

3.3  Schedule
-------------

Count c of the divider is cycle IS + 3 + c, and the bundle loads at count
k - 4 (``RDQ_K_DDIV16`` or ``RDQ_K_DDIV34``). The nine multiples share three
residue trees, each split in two halves with a register between, so each
group of three is compared one cycle after its trees read it. The next
operation can load new multiples and a new divisor residue at the end of E5
at the earliest, after the last of them is read. The steps end at count N, with
N = 18 or 36 for a divide and 16 or 34 for a root (decimal64 or decimal128).
The check runs in the cycles below.

=================  ===========  ================================================
Cycle              Count        Work
=================  ===========  ================================================
setup              0            x and d captured from the held operands
tail, first        k - 5        residue of the resolved remainder registered,
                                remainder sign copied, held operands compared,
                                halves of multiples 1 to 3 registered
tail, second       k - 4        multiples 1 to 3 compared, halves of 4 to 6
                                registered, residue of the selected quotient
                                registered
E4                 k - 3        multiples 4 to 6 compared, halves of 7 to 9
                                registered, relation evaluated
E5                 k - 2        multiples 7 to 9 compared, report registered
                                to ``ddiv_chk_e6``
E6                 k - 1        report
=================  ===========  ================================================

4  Binary check
===============

4.1  Checked fields
-------------------

Every field is read in 4-bit groups. A binary shift by s bits multiplies a
residue modulo 15 by 2^(s mod 4), and 2^w is 1 modulo 15 only when 4 divides
w. The fields are listed below.

==================  ==========================  ====  =======  =====================
Signal              Field                       Bits  Top bit  Wrap
==================  ==========================  ====  =======  =====================
``unp0_nsig_e2``    dividend or radicand        113   2^112    none
``bdiv_rem``        resolved remainder          118   -2^117   final sign, see below
``bdiv_quot``       selected quotient or root   116   2^115    none, below 1
``bdiv_d``          divisor, 4 bits up          118   2^117    none
==================  ==========================  ====  =======  =====================

The dividend or radicand is captured in E2 and the divisor at count 0.

The remainder is kept in carry-save form (``bdiv_ws``, ``bdiv_wc``) with 2
integer and 116 fraction bits. Each step drops the carry out of bit 117, and
the tail adder drops its own, so the resolved remainder equals the true
remainder modulo 2^118. The true remainder lies in (-2, 2), so bit 117 is its
sign. The check takes the field as two's complement, which removes one
multiple of 2^118, 4 modulo 15, when the sign is set. The wrap count thus
comes from the remainder's final sign.

4.2  Relations
--------------

A divide takes x/4 as its first remainder, or x/2 when x is below d, and a
root takes x/4 or x/2 by the exponent's parity, so x enters moved up 2 or 3
bits from the significand. A divide runs 58 radix-4 steps and a root runs 56
from its table start w2 = 16 (x - S2^2). Both end with a scaling of 4^58, which
is 2^116 and so 1 modulo 15, and the relations below hold exactly modulo 15.

===========  ===================================================================
Operation    Relation checked
===========  ===================================================================
divide       2^s x = r + d (q + n)
root         2^s x = r + (q + n) (q + n)
===========  ===================================================================

Here x and d are the captured residues of the significands, s is 3 or 2 as
above, r is the residue of the signed resolved remainder, q that of the
selected quotient and n the remainder's sign. The held divisor ``bdiv_d``
must equal d for a divide. A root never reads it.

4.3  Schedule
-------------

Count c of the divider is cycle IS + 3 + c. The steps run at counts 0 to 57
(2 to 57 for a root) and the tail is count 58, in which the bundle loads. The
check runs in the cycles below.

=================  ===========  ================================================
Cycle              Count        Work
=================  ===========  ================================================
E2                 before 0     x and s captured
first step         0            d captured from the held divisor
tail               58           residues of the resolved remainder, the selected
                                quotient and the held divisor registered with
                                the remainder sign
E4                 after 58     relation and divisor compare evaluated,
                                registered for E5
E5                              registered to ``bdiv_chk_e6``
E6                              report
=================  ===========  ================================================

5  Covered flops
================

The flops below are covered. A flip in them while they hold an operation's
data fails that operation's check, except for the aliases of section 7. The
cycles are counts as in sections 3.3 and 4.3, and k - 5 is the first tail
cycle of the decimal divider.

============================================  ====  ===========================
Flop below ``rdq_top``                        Bits  Holds the operation's data
============================================  ====  ===========================
``u_div.u_ddiv.ddiv_norm0_e3``                136   counts 1 to k - 5
``u_div.u_ddiv.ddiv_norm1_e3``                136   counts 1 to k - 5
``u_div.u_ddiv.ddiv_mult_it``                 1260  counts 1 to k - 3
``u_div.u_ddiv.ddiv_rem_dig_it``              148   counts 1 to k - 5
``u_div.u_ddiv.ddiv_rem_car_it``              36    counts 1 to k - 5
``u_div.u_ddiv.ddiv_quo_it``                  144   counts 1 to k - 4
``u_div.u_ddiv.ddiv_quom_it``                 144   counts 1 to k - 4
``u_div.u_ddiv.ddiv_rem_neg_t2``              1     count k - 4
``u_div.u_bdiv.bdiv_ws``                      118   counts 0 to 58
``u_div.u_bdiv.bdiv_wc``                      118   counts 0 to 58
``u_div.u_bdiv.bdiv_q``                       118   counts 0 to 58
``u_div.u_bdiv.bdiv_qm``                      118   counts 0 to 58
``u_div.u_bdiv.bdiv_d``                       118   counts 1 to 58
============================================  ====  ===========================

These are 2,595 flops, 2,005 in the decimal and 590 in the binary divider.
During the steps ``ddiv_quo_it`` and ``ddiv_quom_it`` (and ``bdiv_q`` and
``bdiv_qm``) replace each other on a negative or zero digit, so a flip there
can be overwritten before it reaches the result, and it is then harmless.
After the last step only the selected register reaches the result and the
check.

6  Uncovered flops
==================

The flops of ``rdq_div`` that no residue covers are listed below, 1,099 in
all. The hand-over bundle leaves through the E4 adder, whose own check is not
part of this unit.

==========================================================================  ====  ==================
Flops below ``u_div``                                                       Bits  Kind
==========================================================================  ====  ==================
``u_ddiv.ddiv_thr_pos_it``, ``ddiv_thr_neg_it``                             204   digit selection
``u_ddiv.ddiv_busy``, ``ddiv_d128``, ``ddiv_sqrt``, ``ddiv_count``          9     control
``u_ddiv`` E3 registers other than ``ddiv_norm0_e3`` and ``ddiv_norm1_e3``  182   exponent, special
``u_ddiv.ddiv_exp_it``                                                      16    exponent
``u_ddiv`` tail flops other than ``ddiv_rem_neg_t2``                        35    rounding, exponent
``u_ddiv`` hand-over bundle ``ddiv_*_e4``                                   325   bundle
``u_bdiv.bdiv_mask``                                                        118   digit place
``u_bdiv.bdiv_busy``, ``bdiv_count``                                        7     control
``u_bdiv`` operation state, flags and exponent                              28    control, exponent
``u_bdiv`` hand-over bundle ``bdiv_*_e4``                                   173   bundle
``u_ec.div_ec_valid``, ``div_ec_ok``                                        2     control
==========================================================================  ====  ==================

A flip in a selection threshold or in ``bdiv_mask`` often still fails a
relation, because it makes the quotient disagree with the remainder, but no
bound on that is claimed. The checks' own flops are not listed.

7  Limits
=========

A residue check cannot see an error that is a multiple of its modulus. A flip
of one bit changes a field by a power of two times a power of the radix,
which is never 0 modulo 9 or 15, so a flip in a held operand is always
reported, and so is a flip in the remainder that leaves it within its range.
A flip in the top digits or bits of the remainder during the steps can push
it out of range, and the extra wraps that follow enter the relation and can
cancel the flip. A flip in the quotient moves the relation by d
times the flip, so it is missed when the divisor is 0 modulo 9 (decimal) or
modulo 15 (binary). A flip delta in the root moves it by delta (2S + delta),
so it is missed when 2S + delta is 0 modulo the check. A flip in the held
multiples or the held divisor is reported even when it aliases in the
relation, because the held compare does not depend on the quotient. A flip
of a held operand in its capture cycle (count 0) enters both the capture and
the first use, so it is not seen.

8  Verification
===============

The no-false-alarm assertions ``a_chk_quiet`` of ``rdq_ddiv_chk`` and
``rdq_bdiv_chk`` require each check bit to stay low in every cycle, so every
test that runs the bound checkers exercises both checks. They sit inside
``ifndef RDQ_FAULT_RUN``, with the decimal root recurrence and result
properties. ``a_chk_in_e6`` and ``a_chk_known`` hold in every run. The unit
benches ``dv/units/ddiv`` and ``dv/units/bdiv`` also compare the check bits
with zero in every cycle of every stream and count the final remainders of
each sign.

``test_div_fault`` (``make test-unit UNIT=bdiv``, built with
``RDQ_FAULT_RUN``) inverts one bit of a covered flop group by a deposit for
each operation and requires the report in that operation's E6 cycle and in no
other cycle. Where section 7 predicts an alias, from the operands alone, it
requires no report, and a cancel in the hand-over cycle or in E5 must drop the
report.
