.. ============================================================================
.. rdq_iss.rst : parity and error traps of the issue unit
.. ============================================================================

====================================
Issue Unit Parity and Error Handling
====================================

1  Design
=========

The issue unit carries one even-parity bit per 32-bit word beside every
register value it holds or moves, checks the words each operation reads in
E1, checks the words that leave in ``retire_host`` at commit, and turns the
residue check results of the datapaths into precise or deferred ``CHK``
traps. Parity is formed in three places: from the pipeline and engine result
at E8 (``pak_data_e8``), by the register file when a load response is
registered, and from ``issue_host`` where it is written into the issue queue.
A pass-through result carries the parity of its source along the control
line, and the E8 parity of that result is the carried parity. The E8 parity
goes to the completion buffer, to the E8 forward into the E1 operand flops
and to register write port 1. Nothing else forms parity again.

1.1  Fields added
-----------------

The flops below were added. Hierarchical names are below ``rdq_top``.

====================================================  =====  ==============================
Flop                                                  Bits   Contents
====================================================  =====  ==============================
``u_iss.u_is.iss_par0_e1`` to ``iss_par2_e1``         4      parity of the E1 operand flops
``u_iss.u_is.iss_words0_e1`` to ``iss_words2_e1``     4      words each source reads
``u_iss.u_is.iss_psrc_q``                             3      E1 result, written in E2
``u_iss.u_cb.gen_entry[i].par_q``                     4      parity of ``data_q``
``u_iss.u_cb.gen_entry[i].par_mask_q``                3      PAR mask bits S0 to S2
``u_iss.u_cb.gen_entry[i].chk_mask_q``                9      CHK mask
``u_iss.u_cb.gen_entry[i].e1_q``                      1      E1 result has joined the entry
``u_iss.u_ctl.ctl_chk_e7_q``, ``ctl_chk_e8_q``        9      engine check results, E7 and E8
``u_iss.u_iq.iq_head_q``, ``iq_second_q`` bits 1:0    2      parity of host words 0 and 1
``u_iss.u_is.iss_host_par_e1``                        2      parity of ``iss_host_e1``
``u_iss.u_ctl.gen_pass[s].par_q``                     4      parity of the pass-through data
====================================================  =====  ==============================

2  Checks
=========

2.1  Operand check in E1
------------------------

Each operand flop is loaded with the parity of the source it was taken from
(``rf_rpar0`` to ``rf_rpar2``, the producing entry's ``par_q``, the E8 parity,
or ``ldq_wb_par``). In E1 the parity of the words listed below is compared
with the flop's parity. A failing source sets its bit of the PAR mask, which
is registered and written into the operation's entry in E2, by the entry
index of the control line.

========================================  ==================  ============
Operation                                 Source              Words
========================================  ==================  ============
operand in D32                            its source          0
operand in D64 or B64                     its source          0, 1
operand in D128 or B128                   its source          0 to 3
``CVTW``, ``CVTN`` and radix conversions  source 0            source format
``ST``                                    source 0 (data)     store format
``MVHL``                                  destination         2, 3
``MVHH``                                  destination         0, 1
``MVRL``                                  source 0            0, 1
``MVRH``                                  source 0            2, 3
host operands, ``LD``, ``RDCR``,          none                none
``WRCR``, illegal operations
========================================  ==================  ============

The count of ``SCALEB``, the integers of ``CVTSF`` and ``CVTUF`` and the host
half of the half moves come from ``issue_host`` and are not checked.

2.2  Pass-through parity
------------------------

A pass-through result is formed in E1 from the source 0 flop and the host
flop, and its parity is formed beside it from ``iss_par0_e1`` and
``iss_host_par_e1`` as listed below. A word that is cleared gets parity 0. A
sign operation changes one bit of the source, so the parity of the word that
holds the sign is the source parity with the old and the new sign added. At
E8 the carried parity replaces the parity formed from the data, so a flip of
a pass-through flop between E2 and E8 reaches the completion buffer as a
value with bad parity. It is then found by the E1 check of a reader, by the
entry check of a host result, or by the data check of a store in the
register file.

========================================  ==============================================
Operation                                 Parity of result words 3, 2, 1, 0
========================================  ==============================================
``MVHL``                                  source words 3 and 2, host words 1 and 0
``MVHH``                                  host words 1 and 0, source words 1 and 0
``MVRL``                                  0, 0, source words 1 and 0
``MVRH``                                  0, 0, source words 3 and 2
``WRCR``                                  0, 0, host words 1 and 0
``NEG``, ``ABS``, ``CPSGN`` in D64        0, 0, source word 1 with the sign change, word 0
``NEG``, ``ABS``, ``CPSGN`` otherwise     source word 3 with the sign change, words 2 to 0
``ST`` in D32                             0, 0, 0, source word 0
``ST`` in D64 or B64                      0, 0, source words 1 and 0
``ST`` in D128 or B128                    source words 3 to 0
``RDCR``                                  0, 0, 0, 0
========================================  ==============================================

The host parity is formed once, from ``issue_host`` as it is written into the
issue queue, and travels with the host field to the E1 flop. Only the half
moves and ``WRCR`` use it.

2.3  Entry check at commit
----------------------------

At the head, the words 0 and 1 of a done entry whose result leaves in
``retire_host`` are compared with ``par_q``. Each entry forms this term from
its own flops, so the one-hot head select stays last on the commit path. A
failure sets mask bit ``ENTRY``.

2.4  Residue results
--------------------

``eng_chk_e6`` is taken for the operation in E6 when that stage is valid,
masked to the bits ``BMUL`` to ``BDIV``, and carried to E8. There
``add_chk_e8`` is added as bit ``ADD``, and the mask is written into the
entry with the result.

3  Rules
========

3.1  Precise errors
-------------------

An entry with a nonzero PAR or CHK mask, or a failing entry check, traps at
the head like an illegal operation. It writes no register, no store, no
control register and no sticky flag. Its report has ``retire_trap`` 1, flags
0, and cause ``PAR`` with the PAR mask in ``retire_host`` or else ``CHK``
with the CHK mask. Both causes come ahead of every other cause and ignore the
trap enables. An entry with a PAR mask traps as soon as it is at the head,
without waiting for its result.

A divide or square root marked for early commit commits early only once
``e1_q`` is set, two cycles after allocation. Entries without an E1 check set
``e1_q`` at allocation. With a nonzero PAR mask the divide traps instead, and
the divider is cancelled as at any trap. The divide engine's decision arrives
three cycles after IS, so the wait is never seen in a fault-free run.

3.2  Deferred errors
--------------------

A deferred error is an early-committed divide whose CHK mask is nonzero at
E8, or ``rf_st_error``. The register file forms ``rf_st_error`` from flops
and raises it at a drop or while the failing store is still offered, so the
unit takes it without ``rf_st_accept``, which depends on ``mreq_ready`` in
the same cycle and could not reach ``iss_flush`` in time. In the cycle it is
found,
nothing commits and the flush of a trap is raised (``iss_flush``), which
clears the completion buffer with its head, the issue queue, the control
line except an early-committed divide, the slot records, the divider of an
uncommitted divide, and the uncommitted stores and loads in the register
file. The waiting report is completed with ``retire_trap`` 1, cause ``CHK``,
flags 0 and the CHK mask (``STORE`` for the store). For the store,
``rf_st_error`` marks the oldest waiting store placeholder as that report
and leaves it pending, and ``rf_st_accept`` completes it, in the same cycle
or later. The failing divide still
writes its register through port 1 unless a younger commit has written it,
with every bit of ``rf_wpar1`` inverted, and it adds no sticky flag. The
CHK mask of the divide's report holds ``DDIV`` or ``BDIV``, and also ``ADD``
when ``add_chk_e8`` failed for the divide's result in the same E8 cycle. The trap
is then outstanding until ``trap_ack``. A deferred error that arrives while a
trap is outstanding flushes an empty unit and is released by the same
acknowledge.

4  Coverage of the Flops
========================

The table below gives the flops that hold an operation's data and the cycles
in which parity covers them.

======================================  =====================================
Flop                                    Covered
======================================  =====================================
``u_iss.iss_src0_e1`` to ``src2_e1``    E1, for the words the operation reads
``u_iss.u_cb.gen_entry[i].data_q``      from the result write to commit, for
                                        the register or store value (checked
                                        when read, in E1 of a consumer or in
                                        the register file), and words 0 and 1
                                        of a host result at commit
``u_iss.u_ctl.gen_pass[s].data_q``      E2 to E8, by the carried parity,
                                        checked where the value is next read
Host words 0 and 1 of ``MVHL``,         from the issue queue write to commit,
``MVHH`` and ``WRCR`` (issue queue,     by the host parity
``iss_host_e1``, pass line)
======================================  =====================================

The flops of the unit listed below are not covered by parity or residue.

====================================================  ======
Flops                                                 Count
====================================================  ======
Report queue (64 reports, output register, pending,   5472
pointers, store report indices)
Control register (enables, sticky flags, rounding)    13
Tags (issue queue, completion buffer, divide)         152
Addresses and host operands (issue queue host field,  256
``iss_host_e1``, ``ctl_host_e2``), except the host
half of a half move or ``WRCR``
Error masks, word masks, E1 flags and check line      241
====================================================  ======

The word of a sign operation that holds the sign is covered only for the
bits other than the sign, because the new sign is taken from data in E1.
Control state (valid, done and decode bits, scoreboard, slot records, divide
state) is not covered either.

5  Fault Injection
==================

The module ``dv/tb/test_top_iss_errors.py`` runs with ``RDQ_FAULT_RUN``
defined (``FAULT_TESTS`` in the Makefile). It flips E1 parity bits, forces
``par_q``, ``par_mask_q`` and ``chk_mask_q`` of the operation's entry (the
``par_q`` of a store, so that the register file drops it with
``rf_st_error``), and raises ``eng_chk_e6`` and ``add_chk_e8`` for one
operation, and checks the trap, cause, mask, discarded younger work and
unchanged destination that the rules above give. It also flips a bit of
``ldq_wb_par`` in the cycle of a load response, takes a deferred divide error
while the trap of a younger operation is outstanding, and takes one in a cycle
in which a done operation waits at the head.

The unit testbench ``dv/units/iss_ctl`` checks the pass-through parity of the
table in section 2.2, with good parity and with one bad source or host word.
