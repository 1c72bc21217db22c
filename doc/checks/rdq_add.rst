.. ============================================================================
.. rdq_add.rst : residue check of the compound adder
.. ============================================================================

==============================
Compound Adder Residue Check
==============================

1  Design
=========

The compound adder ``rdq_add`` forms three candidates from its two E4
operands: the sum H0, the sum plus one H1 and the complement HC of H0. Its
check ``rdq_add_res`` (instance ``u_add.u_res``) predicts the residue of the
sum from the operands as the adder adds them, compares it with the residues
of the three registered candidates at E6, and reports a mismatch on
``add_chk_e8`` in the E8 cycle of the operation. A decimal operation is
checked modulo 9 and a binary one modulo 15. Every residue is formed by
``rdq_res`` from the sum of the 4-bit groups of its field.

The registered nodes of the split carry tree cannot be judged by residue
alone. A carry that enters an all-ones nibble and leaves no carry behind
changes the sum by 15 times the nibble's weight, which is 0 modulo 15. The
check therefore holds a second copy of the tree's E5 nodes and compares the
group carries that both copies give.

The check adds no cycle and changes no output of the adder. It never fires
on a fault-free operation that it judges (section 5), because each relation
below is exact for the operands that such an operation hands over.

2  Ports
========

The check adds one output to ``rdq_add``, listed below. ``rdq_top`` wires it
to the net ``add_chk_e8``, which the issue unit takes in a separate change.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``add_chk_e8``
     - output
     - 1
     - High in the E8 cycle of an operation whose adder check failed, low in
       every other cycle. Flop output with asynchronous reset.

``rdq_add_e4`` gains the outputs ``add_dec_e4``, ``add_xi_e4`` and
``add_ys_e4``, which hand the radix and both adder operands to the check.

3  Relations
============

3.1  Operands
-------------

Let X be the first operand after the injection constant is ORed in
(``add_xi_e4``). It is ``mul_carry_e4`` for an engine result and ``aln_x_e4``
otherwise. Let Y be the second operand as the adder adds it
(``add_ys_e4``): each digit inverted (15 - y) for an effective subtraction,
each digit plus 6 for a decimal addition, and the operand unchanged for a
binary addition. It is ``mul_sum_e4`` for an engine result and ``aln_y_e4``
otherwise. R(v) is the sum of the 4-bit groups of v, modulo m, where m is 9
for decimal and 15 for binary.

The precorrection leaves the decimal residue unchanged, because 36 times 6
is 216, which is 0 modulo 9. The inversion negates the residue in both
radixes, because 36 times 15 is 0 modulo 9 and modulo 15. R(Y) is taken of
the precorrected word, so neither needs a term of its own.

3.2  Checked equations
----------------------

With C0 the carry out of H0 (``add_cout_e6``) and C1 the carry out of H1
(``add_cout1_e6``), the check requires, in both radixes:

.. code-block:: text

   R(H0) + C0 = R(X) + R(Y)          (mod m)
   R(H1) + C1 = R(X) + R(Y) + 1      (mod m)
   R(HC) + R(X) + R(Y) = C0          (mod m)

In binary, H0 + 2^144 C0 = X + Y, and 2^144 is 1 modulo 15. HC is the
ones' complement of H0, 2^144 - 1 - H0, and 2^144 - 1 is 0 modulo 15.

In decimal, the binary sum of a digit that did not carry holds its +6 and
the E5 correction adds 10 modulo 16, which takes the 6 off again. With N the
number of carries between digits and cin the carry-in (0 for H0, 1 for H1),
the nibbles of the binary sum S add up to

.. code-block:: text

   sum(S) = sum(X) + sum(Y) + cin - 15 N - 16 C

where sum() adds the 36 nibbles and C is the carry out. The correction takes
6 off each of the 36 - N - C digits that did not carry, so the candidate's
nibbles add up to sum(S) - 216 + 6 N + 6 C. Modulo 9 the terms in N cancel
and 216 is 0, which leaves the first two equations. HC holds 9 - h in every
digit h of H0, so R(HC) is -R(H0) modulo 9, because 36 times 9 is 0 modulo
9. The residue is thus of the final BCD digits of each candidate.

The decimal relations need X digits of 0 to 9 and precorrected Y digits of 6
to 15, which BCD operands and an injection into zero digits of X give. This
is the input contract of the adder (section 5).

3.3  Fields
-----------

Each checked field is 144 bits or 36 digits and unsigned, so the top bit has
weight 2^143 and the top digit 10^35. A carry out of the field weighs 2^144
or 10^36, which is 1 in both checks. The wrap count of each field is the
adder's own carry out, listed in the table below. Guard, round and injection
positions below the round position are part of every field and are summed
with the rest.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Top weight
     - Wrap count
   * - X, Y
     - 144 bits, 36 digits
     - 2^143, 10^35
     - none (inputs)
   * - H0
     - 144 bits, 36 digits
     - 2^143, 10^35
     - ``add_cout_e6``
   * - H1
     - 144 bits, 36 digits
     - 2^143, 10^35
     - ``add_cout1_e6``
   * - HC
     - 144 bits, 36 digits
     - 2^143, 10^35
     - none, taken against ``add_cout_e6``

The end-around carry of an effective subtraction is C0 or C1 of the
subtraction X + (not Y). Both candidates are checked whichever the rounder
takes, so the carry-in choice ``add_cin_e6`` is not part of the check.

3.4  Carry nodes
----------------

The check computes levels 1 and 2 of the carry tree again from
``add_grp_gen_e4`` and ``add_grp_prop_e4`` and registers them in
``u_res.res_node_gen_e5`` and ``u_res.res_node_prop_e5``. In E5 the copy
passes through levels 3 to 6 of its own, and its group carries for carry-in
0 and 1 must equal those of the adder, ``{add_cout0_e5, add_carry0_e5[35:1]}``
and ``{add_cout1_e5, add_carry1_e5[35:1]}``. The copy's levels 1 and 2 and
its registers carry the synthesis attribute ``dont_touch``, and the group
signals they start from carry ``keep``. Synthesis therefore builds the copy
with gates and registers of its own, starting at the group signals, and does
not join it with the adder's nodes. A flipped node that changes no group carry
leaves the sums unchanged and is not reported.

In binary, a flipped node that is the only source of a carry into an
all-ones nibble turns the nibble into 0 without a carry out, which no
residue sees, and only the node compare fires. In decimal the same fault
on a digit pair that sums to nine leaves the digit at 10 (hex A), because
the digit's correction follows the carry out that the tree computed, so the
residue sees it as well.

The radix flop ``u_add.u_e4.add_dec_e5`` is compared with the check's own
copy in the same stage. A wrong radix shifts the sum by 6 per digit that did
not carry, which is 0 modulo 9 for every third such digit.

4  Stages
=========

The check runs beside the adder in the stages listed below.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Registers
   * - E4
     - ``rdq_res`` of each digit pair {Y digit, X digit}, 36 trees of one
       level; carry node copy, levels 1 and 2
     - ``res_pair_e5`` (144), ``res_node_gen_e5`` (36),
       ``res_node_prop_e5`` (36), ``res_dec_e5``, ``res_valid_e5``
   * - E5
     - ``rdq_res`` of the 36 pair residues gives R(X) + R(Y); node compare
       through levels 3 to 6; radix compare
     - ``res_pred_e6`` (4), ``res_node_bad_e6``, ``res_dec_e6``,
       ``res_valid_e6``
   * - E6
     - ``rdq_res`` of {C0, H0}, {C1, H1}, {R(X) + R(Y), HC} and of the
       prediction plus one
     - ``res_sum0_e7``, ``res_sum1_e7``, ``res_comp_e7``, ``res_pred_e7``,
       ``res_pred1_e7`` (4 each), ``res_cout_e7``, ``res_node_bad_e7``,
       ``res_valid_e7``
   * - E7
     - compare of the canonical residues
     - ``add_chk_e8``

Only the first tree level sits behind the injection logic in E4, so the long
E4 path of the adder gains at most one residue adder. The trees over H0, H1
and HC read the adder's E6 output flops and end in check registers.

5  Judged Operations
====================

An operation is judged when an engine hands its result to E4
(``mul_valid_e4``), or when ``iss_valid_e4`` is high and the opcode is one
of ADD, SUB, CMPQ, CMPS, MIN, MAX, QUANT, SAMEQ, RINT, RINTX, SCALEB, LOGB,
CVTW, CVTN, CVTSF, CVTUF, CVTFS, CVTFU and the radix conversions CVTD32,
CVTD64, CVTD128, CVTB64 and CVTB128. An operation whose result takes the
special path (``aln_spec_e4``, or ``mul_spec_e4`` for an engine result) is
not judged. The valid bit is piped with reset through E5 to E7, so empty
slots stay quiet.

Sign operations, CLASS, moves, memory and control operations are not judged,
because they may hand raw register bits to the adder, which are no BCD digits
in a decimal format. The special path covers NaN and infinity operands, MIN
and MAX, host results and single-operand results. Its operations do not use
the sum, and their operands need not meet the adder's contract. MIN and MAX,
for example, have the injection ORed into nonzero digits of X, which leaves
digits above 9 and breaks the decimal relations.

6  Flop Coverage
================

The flops of ``rdq_add`` that the check covers are listed below. Each holds
an operation's data for one cycle, in the stage named by its suffix.

.. list-table::
   :header-rows: 1

   * - Flop (below ``rdq_top``)
     - Bits
     - Held in
     - Covered by
   * - ``u_add.u_e4.add_prop_e5``
     - 144
     - E5
     - residue
   * - ``u_add.u_e4.add_gen_e5``
     - 108
     - E5
     - residue
   * - ``u_add.u_e4.add_dec_e5``
     - 1
     - E5
     - compare with copy
   * - ``u_add.u_pfx.pfx_gen_reg``
     - 36
     - E5
     - node compare, residue
   * - ``u_add.u_pfx.pfx_prop_reg``
     - 36
     - E5
     - node compare, residue
   * - ``u_add.u_e5.add_h0_e6``
     - 144
     - E6
     - residue
   * - ``u_add.u_e5.add_h1_e6``
     - 144
     - E6
     - residue
   * - ``u_add.u_e5.add_hc_e6``
     - 144
     - E6
     - residue
   * - ``u_add.u_e5.add_cout_e6``, ``add_cout1_e6``
     - 2
     - E6
     - residue

That is 759 covered flop bits. The 551 flop bits of ``rdq_add`` listed below
are not covered, as the rules of the feature leave control state, exponents,
positions and the special bundle outside the residue checks.

.. list-table::
   :header-rows: 1

   * - Flops (below ``rdq_top``)
     - Bits
   * - ``u_add.u_e4.add_lza_e5``
     - 144
   * - ``u_add.u_e4``: ``add_cin_e5``, ``add_mode_e5``, ``add_cextra_e5``,
       ``add_sub_e5``, ``add_near_e5``, ``add_rpos_e5``, ``add_lmin_e5``,
       ``add_sticky_e5``, ``add_sign_e5``
     - 17
   * - ``u_add.u_e4``: ``add_exp_e5``, ``add_pref_e5``
     - 32
   * - ``u_add.u_e4``: ``add_spec_e5``, ``add_spec_class_e5``,
       ``add_spec_sign_e5``, ``add_spec_pay_e5``, ``add_spec_flags_e5``
     - 146
   * - ``u_add.u_e5``: ``add_cin_e6``, ``add_mode_e6``, ``add_cextra_e6``,
       ``add_sub_e6``, ``add_near_e6``, ``add_rpos_e6``, ``add_lmin_e6``,
       ``add_nsh_e6``, ``add_ncnt_e6``, ``add_nlim_e6``, ``add_sticky_e6``,
       ``add_sign_e6``
     - 34
   * - ``u_add.u_e5``: ``add_exp_e6``, ``add_pref_e6``
     - 32
   * - ``u_add.u_e5``: ``add_spec_e6``, ``add_spec_class_e6``,
       ``add_spec_sign_e6``, ``add_spec_pay_e6``, ``add_spec_flags_e6``
     - 146

A fault in a flop of the check itself either fires the check or leaves one
operation unjudged.

7  Limits
=========

A residue misses a fault that changes a field by a multiple of m. A flipped
bit of ``add_prop_e5`` or ``add_gen_e5`` changes one digit of H0 and H1
through the carry chain inside the digit, and a change of 9 (decimal) or 15
(binary) goes unseen. The fault test logs for each flop group how many flips
changed a result without firing the check.

8  Cost
=======

The figures below come from ``make pnr UNIT=rdq_add``, run on the tree
before the check and with it. Slack is in ps.

.. list-table::
   :header-rows: 1

   * - Run
     - Synthesis cells
     - Routed cells
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - before the check
     - 8,527
     - 10,520
     - 1,197.0
     - 423.7
     - 29.1
     - 816.7
     - 9.9
   * - with the check
     - 15,867
     - 18,018
     - 2,009.1
     - 70.9
     - 34.5
     - 799.8
     - 9.9

The worst setup path with the check is the E5 prediction tree, from
``u_res.res_pair_e5`` to ``u_res.res_pred_e6``. The residue trees of E5 and
E6 take most of their cycle at WC, and the pair residues of E4 follow the
injection logic. The adder's own worst path before the check ran from
``u_e4.add_lza_e5`` to ``u_e5.add_nsh_e6``.

9  Verification
==================

``make test-unit UNIT=add`` runs the adder bench, which checks that
``add_chk_e8`` stays low in every cycle of every fault-free test and that
the reference outputs meet the equations of section 3.2. The fault test
flips one bit of each flop group of section 6 and of the check's own E5 and
E6 registers while an operation holds it, and compares ``add_chk_e8`` of
that operation and its two neighbours with the reference model. The bound
checker ``rtl/checkers/rdq_add_chk.sv`` asserts that ``add_chk_e8`` stays
low in every top-level run that does not define ``RDQ_FAULT_RUN``.
