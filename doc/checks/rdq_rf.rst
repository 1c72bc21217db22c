.. ============================================================================
.. rdq_rf.rst : register and store data parity in rdq_rf
.. ============================================================================

=======================================
Register File and Memory Port Parity
=======================================

1  Design
=========

``rdq_rf`` stores and moves register values with one even-parity bit per
32-bit word, bit *w* being the XOR of bits 32\ *w* + 31 to 32\ *w*. The unit
never forms parity from a value it holds. It keeps the parity that arrives
with the value, so a fault in a held value stays visible as a word whose
parity fails. Parity is formed in this unit in one place only, the load
response register, where a value enters the block from the L1.

The memory port is unchanged. In a fault-free run the requests, their fields
and their cycles are those of the unit without parity, and store data leaves
without parity. The
parity logic adds no cycle, and every select it adds starts from flops.

2  Ports
========

The ports added to ``rdq_rf`` are listed below. Parity widths are
``RDQ_PAR_W`` (4), and every parity port belongs to the data port of the same
cycle.

=================  =====  =====  ==============================================
Port               Dir    Width  Meaning
=================  =====  =====  ==============================================
``rf_rpar0``       out    4      parity of ``rf_rdata0``, combinational
``rf_rpar1``       out    4      parity of ``rf_rdata1``, combinational
``rf_rpar2``       out    4      parity of ``rf_rdata2``, combinational
``rf_wpar0``       in     4      parity of ``rf_wdata0``
``rf_wpar1``       in     4      parity of ``rf_wdata1``, inverted by the issue
                                 unit for a divide with a deferred error
``iss_st_par``     in     4      parity of ``iss_st_data`` at ``iss_st_commit``
``ldq_wb_par``     out    4      parity of ``ldq_wb_data``, a flop
``rf_st_error``    out    1      the oldest committed store failed its data
                                 check, at its drop or while it is offered
=================  =====  =====  ==============================================

``rf_st_accept`` is high when the oldest committed store leaves the store
queue, because the L1 accepts it or because it is dropped. ``rf_st_error``
is high in the drop cycle, with ``rf_st_accept``, or in the first cycle in
which an offered store has a data word lost in both copies (section 4.4),
with or without ``rf_st_accept``. It is formed from flops alone, because the
issue unit turns it into ``iss_flush`` in the same cycle and ``mreq_ready``
arrives too late for that path.

3  Register array
=================

Each of the 32 registers holds ``value_q`` (128 bits) and ``par_q`` (4 bits).
Both reset to zero, which is a value with good parity. A write takes data and
parity from the same port. When both ports write one register in a cycle,
port 0 wins with its data and its parity. The three read ports select
``par_q`` with ``value_q`` through the same address, so a read gives exactly
what was written, including inverted parity, and a register written with
inverted parity fails every later read until it is written again. The operand
check itself is done in E1 by the issue unit.

4  Store queue and request register
===================================

4.1  Held data
--------------

A store queue entry takes ``iss_st_data`` and ``iss_st_par`` at commit into
``data_q`` and ``par_q``. When the store is offered, the request register in
``u_mem`` takes the data into ``mreq_wdata`` and its parity into
``mreq_wpar``. Words above the access size are 0 in the request register
with parity 0, as the store queue masks them when it hands the store over.
Those parity bits are constants and are never formed from a value, and the
queue's own words above the size are not part of the store and are never
checked.

4.2  Check before offer
-----------------------

The store at the send pointer is checked over the words of its size in every
cycle in which it waits. A store that passes is offered exactly as before. A
store that fails is never taken into the request register. Once it is the
oldest store in the queue (no older store is offered), it is dropped. In that
cycle the store leaves the queue, both pointers step past it, and
``rf_st_accept`` and ``rf_st_error`` are high. While a failing store waits,
no load is offered, because committed stores go ahead of loads. A failing
store behind an offered one is dropped in the cycle after the offered one is
accepted.

Committed stores behind a dropped store stay in the queue and are sent in
order. The issue unit takes the error as a deferred trap in the drop cycle,
so the uncommitted operations are discarded through ``iss_flush``.

4.3  Load release after a drop
------------------------------

A dropped store releases the loads that wait for it exactly as an accepted
store does. Its entry gives the same leave pulse in the drop cycle, so each
waiting load clears the entry from its wait mask at the end of that cycle and
can be offered from the next. A load allocated in the drop cycle does not
count the store as an overlap. The released load reads the L1, which never
received the dropped store's bytes. When the issue unit traps in the drop
cycle, a load that has not been offered is discarded by the same flush.

4.4  Two copies while offered
-----------------------------

An offered request cannot be withdrawn and the L1 can hold it for any number
of cycles. While a store is offered, ``mreq_wdata`` is driven word by word
from one of two copies, chosen again in every cycle.

* The request register copy (``mreq_wdata``, ``mreq_wpar``) drives the word
  when its parity is good.
* Otherwise the store queue copy (the entry at the head pointer, masked to
  the size) drives the word when its parity is good.
* When both copies of a word fail, the request register copy drives it.

The store is then still offered, and its data reaches the L1 when the L1
accepts it. ``rf_st_error`` is high in the first cycle in which any word of
the offered store fails in both copies, whether or not the L1 accepts the
store in that cycle, and stays low for the rest of that offer. The flag
``mreq_lost_seen_q`` holds that the error was given. It is set by the error
unless the store is accepted in the same cycle, and it is cleared when the
store is accepted or when no store is offered. The issue unit marks the
store's report as the error report in the error cycle, and the acceptance
completes it.

A single fault in either copy therefore leaves the offered request unchanged
in every cycle, and a fault in a word above the size is replaced by the store
queue copy's constant 0. The select is formed from flops alone and is idle
while a load or nothing is offered, so a fault-free run drives the request
register exactly as before. It sits on the output path of ``mreq_wdata``,
which keeps the block port budget of ``syn/rdq_unit.sdc``.

5  Load response
================

The response register takes ``mrsp_data`` with the bytes above the access
size cleared, as before, and ``ldq_wb_par`` with it. Each parity bit inside
the access size is formed from its response word, and the bits above the size
are 0.
``mrsp_error`` does not change the parity, because an error load traps and
writes no register.

6  Fault injection
==================

6.1  Covered flops
------------------

The flops below hold parity-protected data. Paths are below ``rdq_rf`` (in
``rdq_top`` they are below ``u_rf``), and *i* and *e* are the register and
entry indexes.

=====================================  =====  ================================
Flop                                   Bits   Holds data
=====================================  =====  ================================
``gen_reg[i].value_q``                 4096   from its write until the next
                                              write of the register
``gen_reg[i].par_q``                   128    with ``value_q``
``u_mem.u_sq.gen_entry[e].data_q``     1024   from the cycle after commit
                                              until the store leaves, checked
                                              before the offer, the second
                                              copy while offered
``u_mem.u_sq.gen_entry[e].par_q``      32     with ``data_q``
``u_mem.mreq_wdata``                   128    from the first cycle of the
                                              offer to the cycle of
                                              acceptance
``u_mem.mreq_wpar``                    4      with ``mreq_wdata``
``u_mem.u_lq.ldq_wb_data``             128    the cycle after the response,
                                              while ``ldq_wb_valid`` is high
``u_mem.u_lq.ldq_wb_par``              4      with ``ldq_wb_data``
=====================================  =====  ================================

The 5,544 covered bits react as follows. A fault in a register shows at the
read ports and is found by the operand check of the issue unit. A fault in a
queue entry before the offer drops the store with ``rf_st_error``. A single
fault in one copy while the store is offered does not reach the L1, and a
fault in both copies of one word is reported in the cycle the second copy
fails. A fault in the
load response register reaches the completion buffer with the parity formed
before it and is found where the value is next checked. A fault in
``mreq_wdata`` or ``ldq_wb_data`` outside the cycles given above changes no
result, because those flops are loaded again before their next use. A fault in
a queue entry's words above the store's size changes nothing, because those
bytes are never sent.

6.2  Uncovered flops
--------------------

The flops below carry no parity. A fault in them is not detected by this
unit. They count 1,297 bits.

=========================  =====  ============================================
Group                      Bits   Flops
=========================  =====  ============================================
store queue pointers       16     ``sq_head_q``, ``sq_send_q``,
                                  ``sq_commit_q``, ``sq_tail_q``
store queue entry state    16     ``valid_q``, ``done_q``
store queue addresses      528    ``addr_q``, ``size_q``
load queue entry state     96     ``busy_q``, ``sent_q``, ``due_q``,
                                  ``disc_q``, ``wait_q``
load queue addresses       560    ``index_q``, ``addr_q``, ``size_q``
load queue turn            3      ``lq_turn_q``
load response control      6      ``ldq_wb_valid``, ``ldq_wb_index``,
                                  ``ldq_wb_error``
request register control   71     ``mreq_valid``, ``mreq_write``,
                                  ``mreq_size``, ``mreq_tag``, ``mreq_addr``
lost word flag             1      ``mreq_lost_seen_q``
=========================  =====  ============================================

A fault that sets ``mreq_lost_seen_q`` while a store is offered hides a later
loss of both copies of a word for the rest of that offer. Alone it changes
nothing, because the flag is cleared when the store is accepted or no store
is offered. A fault in ``sq_head_q`` while a store is offered points the second
copy at another entry. The request register copy still drives every word while its
parity is good, so this alone changes nothing, but a later fault in the
request register can then be replaced by the wrong entry's data.

7  Checker
==========

``rtl/checkers/rdq_rf_chk.sv`` is bound to ``rdq_rf``. Its parity assertions
are listed below. Those marked as fault-free only are left out when
``RDQ_FAULT_RUN`` is defined, because an injected fault fires them.

=======================  ========================================  ===========
Assertion                Property                                  Fault runs
=======================  ========================================  ===========
``a_st_accept``          ``rf_st_accept`` when the L1 accepts a    kept
                         store or the oldest committed store is
                         dropped (committed, none offered, its
                         entry failing over its size)
``a_st_offer_checked``   a store first offered passed the check    kept
                         of its entry in the cycle before
``a_st_wdata_source``    every word of an offered store equals a   kept
                         copy with good parity, unless both fail
``a_st_error_store``     ``rf_st_error`` only at a drop or while   kept
                         a store is offered, and once for an
                         offered store
``a_st_error``           ``rf_st_error`` exactly at a drop or in   kept
                         the first cycle of an offer in which
                         both copies of a word fail
``a_rf_read``            each read port gives the value and        kept
                         parity held in the register it names
``a_st_commit_par``      committed parity matches the data         left out
``a_st_no_error``        ``rf_st_error`` is never high             left out
``a_st_copies``          both copies of an offered store equal     left out
                         the committed data and parity
``a_ld_wb_par``          ``ldq_wb_par`` is the parity of the       left out
                         cleared response
``a_rf_contents``        every register equals a model of the      left out
                         writes, port 0 winning, reset to zero
=======================  ========================================  ===========

``a_mreq_hold`` leaves the write data out of its comparison while both copies
of a word fail, and ``a_st_order`` leaves it out at the acceptance of a store
that had a word fail in both copies during its offer. Both keep every other
field. Parity is blind to an even number of flipped bits in one word, so the kept
assertions assume one flipped bit per word.

8  Timing and area
==================

The figures below come from ``make pnr UNIT=rdq_rf`` on ASAP7 at 2353 ps, read
with ``make pnr-report``. Slack is in ps. The first row is the unit without
parity, as listed in the README before this change.

=================  =========  ======  ========  ========  =======  ========  =======
Unit               Synthesis  Routed  Area      Setup WC  Hold WC  Setup BC  Hold BC
                   cells      cells   (um2)
=================  =========  ======  ========  ========  =======  ========  =======
without parity     28,230     33,146  5,071.7   270.2     39.9     379.1     17.4
with parity        30,002     35,497  5,406.7   303.3     30.4     398.4     16.8
=================  =========  ======  ========  ========  =======  ========  =======

The worst setup path at the slow corner is still the divide port write into
the register array (``rf_wdata1``). The new select of ``mreq_wdata`` is the
next, with 319.7 ps against the block output budget, and the drop of a failing
store reaches the load queue wait masks with 596.6 ps. Synthesis counted 6,840
flops, the 5,544 covered bits of section 6 and every uncovered bit except
``mreq_lost_seen_q``.

These figures were taken before ``rf_st_error`` was moved off ``mreq_ready``
(section 4.4). That change adds one flop and removes the input from the
``rf_st_error`` path, and the unit has not been placed and routed again since.
