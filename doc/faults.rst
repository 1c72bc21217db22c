.. ============================================================================
.. faults.rst : random single-bit fault campaign
.. ============================================================================

===============================
Rochava-DFPU Fault Campaign
===============================

1  Design
=========

The fault campaign measures how the error detection of section 16 of the
interface specification handles single-bit upsets. Each run resets the
block, starts a short random stream of operations, inverts one bit of one
flop in a random cycle of that stream and compares every report, store
request and final register value with the reference model, which knows
nothing of the fault. The run is then classified by its first detection or
wrong value (section 4).

The flops are taken from the RTL each time the campaign starts. Yosys
elaborates ``rtl/rdq_top.f`` with ``read_slang`` and ``proc``, and
``dv/faults/flops.py`` lists every flop register by its hierarchical name
below ``rdq_top``, with its bit range, in ``build/faults/flops.txt``. The
list is written from the flop cells, which read_slang names after the
register they drive. A table of name patterns, ``dv/faults/covered.txt``,
then marks each flop as covered or uncovered, with the section of
``doc/architecture.rst`` that says so. The first pattern that matches
decides. A flop that no pattern matches is unlisted, is counted in the plan
and is never flipped.

The flips are drawn by ``dv/faults/campaign.py``. The covered flips are
spread evenly over the covered units and the uncovered flips over the
uncovered units, and within a unit each flop is drawn with a weight equal
to its number of bits. Every flip gets its own seed, which sets its stream,
its cycle and the bench's own random choices (issue gaps, L1 ready and
delays, trap acknowledge delays), so a flip can be repeated alone from its
plan entry (section 2).

2  Running
==========

``make faults`` runs outside CI. It writes the flop list and the plan,
starts one simulation per job with ``RDQ_FAULT_RUN`` defined and every flop
starting from a random two-state value, and prints the summary, which is
also written to ``build/faults/summary.txt``. Each job runs its share of the
plan in one simulation, with a reset before every flip, and writes one line
per flip to ``build/faults/run<n>/flips.jsonl``. The summary has one line per
class and unit with the number of flips in each outcome, a line per class
over all units, the number of ``lq`` and ``sq`` flips made while their flop
held data, and the flop, bit, cycle and first stop of every silent flip and
of every covered flip that ended as other. ``make faults-plan`` writes the flop list and the
plan alone, with the flop bits of each class and unit in
``build/faults/plan/flops.txt``.

``make faults-replay`` runs chosen flips of an earlier plan again, each
after a reset and from its own seed, and writes its records and summary to
``build/faults/replay``. ``FAULT_PICK`` chooses the flips, by id
(``--ids 986 1277``), by unit (``--unit lq``), by class (``--kind
covered``) or by outcome in the earlier results (``--outcome silent``).
``FAULT_FROM`` names the folder of the earlier plan and results. A replay
meets the same stream, cycle and bench timing as the campaign, but the
flops that have no reset start from the values the previous flip of its job
left, so a flip whose outcome depends on such a flop can end differently.

The variables below set the campaign.

=========================  ==============  ==================================
Variable                   Default         Use
=========================  ==============  ==================================
``FAULT_COVERED_FLIPS``    2000            flips into covered flops
``FAULT_UNCOVERED_FLIPS``  500             flips into uncovered flops
``FAULT_JOBS``             8               simulations, run side by side
``FAULT_SEED``             1               seed of the plan
``FAULT_TIMEOUT``          3000            wall-clock limit of one job in
                                           seconds
``FAULT_FROM``             build/faults    folder of the plan and results
                                           that ``faults-replay`` picks from
``FAULT_PICK``             (none)          choice of flips for
                                           ``faults-replay``
``RDQ_FAULT_OPS``          40              operations in each flip's stream
                                           of the general mix
=========================  ==============  ==================================

Every flip starts with all 32 registers set by host moves, 80 % of them to
a finite value with a moderate exponent and the rest to the testbench's own
operand mix, which holds zeros, specials and extreme exponents. Results of
such operands hide most datapath flips. The stream of a flip into the
decimal multiplier holds ``MUL``, ``FMA``
and ``ADD`` in D64 and D128, and that of a flip into a divider ``DIV``,
``SQRT`` and ``ADD`` in the divider's formats, so that the flip more often
meets an operation in the unit. These streams hold 24 operations for the
multiplier and 12 for a divider, because every divide holds its unit. Every
other flip runs the general random mix of the top-level testbench, with
loads, stores, moves and radix conversions. The flip is made in one of the
first 160 cycles after the stream starts, or of the first 300 or 400 cycles
for the multiplier and divider streams. A flip into a divider also logs
whether the divider was busy (``ddiv_busy`` or ``bdiv_busy``) in the cycle
of the flip.

A flip into the load or store queue data (units ``lq`` and ``sq``) runs a
stream of 80 operations of ``LD``, ``ST`` and ``ADD`` in every format, with
every access aligned and inside 128 bytes, so that most loads read bytes
that an earlier store wrote. Such a stream holds about 11 loads and 11
stores in every 40 operations, where the general mix holds about 1.5 of
each.
The flip waits from its drawn cycle, for at most 300 cycles, until the flop
holds data, and its record states whether it did (``held``). The table
below gives the cycles that count as held.

=======================================  ====================================
Flop                                     Held while
=======================================  ====================================
``u_sq.gen_entry[i].data_q``, ``par_q``  the entry is valid and committed
                                         (``valid_q`` and ``done_q``)
``mreq_wdata``, ``mreq_wpar``            a store is offered (``mreq_valid``
                                         and ``mreq_write``) and the L1 does
                                         not accept it in that cycle
``u_lq.ldq_wb_data``, ``ldq_wb_par``     ``ldq_wb_valid`` is asserted
=======================================  ====================================

The request register is not counted as held in a cycle in which the L1
accepts the store, because the bench takes an accepted request at the
start of the cycle, before the flip, and the flop is written again at the
next edge. Before this change the load and store queue flips ran the
general mix in their drawn cycle. A copy of the campaign bench that kept
the general mix and recorded the held state in the drawn cycle ran the 400
``lq`` and ``sq`` flips of the plan of seed 1. None of them was made while
its flop held data, and all 400 ended masked. With the load and store stream, 200
of 200 ``lq`` flips and 198 of 200 ``sq`` flips were made while the flop
held data (``make faults-replay`` of those 400 flips).

3  Flop Classes
===============

The units of ``covered.txt`` are listed below with the section of
``doc/architecture.rst`` that each pattern comes from.

=======  =========  ==========================================  ===============
Unit     Class      Flops                                       Section
=======  =========  ==========================================  ===============
rf       covered    register values and parity                  10.2.6
sq       covered    store queue data and parity, request data   10.2.6
lq       covered    load response data and parity               10.2.6
cb       covered    completion buffer data and parity           10.1.1
e1       covered    E1 operand flops and their parity           10.1.1
add      covered    E5 and E6 adder flops                       10.3.5
bmul     covered    array, fold and converter flops             10.4.6
dmul     covered    multiples, accumulator, fold, addend        10.5.4
ddiv     covered    decimal divider operands and recurrence     10.6.3
bdiv     covered    binary divider operands and recurrence      10.6.3
rf       uncovered  queue pointers, addresses and control       10.2.6
iss      uncovered  report queue, tags, pass-through data,      10.1.7
                    control state
add      uncovered  control, exponents, specials                10.3.5
bmul     uncovered  aligner output, windows, control            10.4.6
dmul     uncovered  operand capture, exponents, window          10.5.4
div      uncovered  selection, control, exponents, bundles      10.6.3
unp      uncovered  operand unpack                              10.7
aln      uncovered  aligner                                     10.7
rnd      uncovered  rounder                                     10.7
=======  =========  ==========================================  ===============

The table of ``covered.txt`` differs from section 10.7 of the architecture in
two places. It counts the pass-through data of ``rdq_iss``
(``u_iss.u_ctl.gen_pass[s].data_q`` and ``par_q``), the host parity bits of
the issue queue entries and ``iss_host_par_e1`` as uncovered, where section
10.1.1 counts them as covered by parity. It also counts the checks' own flops
of ``rdq_bmul``, ``rdq_dmul`` and ``rdq_bdiv`` as uncovered, while those of
``rdq_add`` (``u_add.u_res``) and ``rdq_ddiv`` (``u_div.u_ddiv.u_res``) match
no pattern and are unlisted.

The operand unpack, the aligner, the rounder and the pack are uncovered
because section 16.3 of the interface specification names no check of
them. ``rdq_pak`` holds no flop. The table marks whole flops, so a flop that is covered in part is
counted as covered in full. The zero fill of ``u_bmul.bmul_mplier`` (bits
125 to 108, never read) is such a part, and flips into it end masked.

4  Classification
=================

A run stops at its first detection, its first wrong value or a hang, and
is classified by it as listed below. A deviation that is only a matter of
timing or protocol does not stop the run. It is kept in the record
(``note`` and ``notes``) and the values are compared to the end of the run.

=============  ===============================================================
Class          Rule
=============  ===============================================================
masked         every report, store request and final register value is
               exact, every register holds good parity, and no timing or
               protocol deviation was seen
detected       the first stop is a ``CHK`` or ``PAR`` trap report, or the
               run ends with a register whose wrong value or parity bit
               fails its parity
silent         the first stop is a report or store request that differs
               from the model, a report that is missing or extra, a request
               whose address, size or data is malformed, a change of an
               offered request, a committed store that is never sent, or a
               wrong final register value with good parity
timing         every value is exact as for masked, but the run had a timing
               or protocol deviation
hang           the testbench's watchdog (400 cycles without a transfer
               while work is outstanding), or a run that has not finished
               4000 cycles after the flip
other          a bench message that is neither a value nor a timing message
not run        the flop could not be flipped or the job ended before the
               flip, for example on the wall-clock limit
=============  ===============================================================

The timing and protocol deviations are those of ``issue_ready`` against the
issue queue and the trap window, class latencies and the result writes at
the observation nets, and the handshakes of the retire and memory ports
(a withdrawn or unexpected request, a reused load tag, a ninth load). A
detected error drops ``issue_ready`` when its trap is taken, which is
usually one cycle before the ``CHK`` or ``PAR`` report is offered, so most
detections carry such a note. The lists of messages are in
``dv/faults/test_fault_campaign.py``.

Stores are compared in program order. A committed store that is never sent
is allowed only before a ``CHK`` report, which is the deferred store error
of section 16.5 of the interface specification, so a later store that
matches the model is not a deviation. The final registers are read from the
register file flops ``u_rf.gen_reg[i].value_q`` and ``par_q``, with even
parity per 32-bit word. Nothing that happens after a detection is judged.

The target is that no flip into a covered flop ends silent. ``make faults``
fails when one does, when a planned flip has no result and when a job's
simulation ends with a non-zero exit code. The summary names each such
job. The rate of silent corruption of the uncovered flops is reported and
has no target.

5  Results
==========

The campaign below was run by ``make faults`` with 2 jobs and seed 1 on
commit ``b119364``, which holds the divider check changes of
``rdq_ddiv_res`` and ``rdq_bdiv_res`` and the campaign bench of sections 2
and 4. Its RTL differs from that of this tree only in the load of the
L1 request register of ``rdq_rf_mem``, which was rewritten afterwards with
the same behaviour for the equivalence check. It took 17 min 49 s of wall time and 21.8 min of user plus system
time on a machine shared with other jobs. The table gives the outcome of
each flip by class and unit.

=========  ======  =====  ======  ========  ======  ======  ====  =====
Class      Unit    Flips  Masked  Detected  Silent  Timing  Hang  Other
=========  ======  =====  ======  ========  ======  ======  ====  =====
covered    add       200     194         6       0       0     0      0
covered    bdiv      200     147        53       0       0     0      0
covered    bmul      200     196         4       0       0     0      0
covered    cb        200     196         4       0       0     0      0
covered    ddiv      200     169        31       0       0     0      0
covered    dmul      200     153        47       0       0     0      0
covered    e1        200     195         5       0       0     0      0
covered    lq        200      63       137       0       0     0      0
covered    rf        200      69       131       0       0     0      0
covered    sq        200      74       126       0       0     0      0
covered    all      2000    1456       544       0       0     0      0
uncovered  all       500     488         2      10       0     0      0
=========  ======  =====  ======  ========  ======  ======  ====  =====

No flip into a covered flop ended silent in this run. All 200 ``lq``
flips and 198 of the 200 ``sq`` flips were made while their flop held
data. 134 runs carried a timing note, and each of them ended detected. The
plan of seed 1 draws the same covered flips on the tree before the divider
check changes, where two of them left a wrong register value with good
parity: flip 986 (``u_div.u_ddiv.ddiv_norm1_e3`` bit 84, in cycle 111 of
its stream, during a ``DIV`` in D64) and flip 1277
(``u_div.u_ddiv.ddiv_quo_it`` bit 56, in cycle 270, during a ``SQRT`` in
D128). On this commit both end with a ``CHK`` trap of the divider check.

The uncovered flips ended in silent corruption in 10 of 500 runs (2.0 %).
They fell in ``rdq_add`` (3), ``rdq_aln`` (2), ``rdq_dmul`` (2),
``rdq_bdiv`` (1), the issue queue (1) and a store queue address (1).

The same commit was also run with seed 2 (``make faults FAULT_SEED=2``, 2
jobs, 12 min 25 s of wall time, 20.9 min of user plus system time). Of its
2,000 covered flips, 1,425 ended masked, 574 detected and 1 silent. Of its
500 uncovered flips, 487 ended masked, 2 detected, 10 silent (2.0 %) and 1
in a hang (``u_iss.u_cb.gen_entry[5].dst_q`` bit 4). The silent covered
flip is flip 1089, ``u_div.u_bdiv.bdiv_qm`` bit 59 in cycle 27 of its
stream, while the binary divider was running a ``SQRT`` in B128 with RTZ.
The root written to the register differs from the model in its low 32
bits, with good parity and no trap. The flip ends the same way when it is
run alone, and also on the tree before the divider check changes. The
target of no silent corruption from covered state is therefore missed on
this commit.

6  Limits
=========

A flip lands in a random cycle, and most covered flops hold an operation's
data in only a few cycles of a stream, so many covered flips end masked
without meeting the check. Only the flips into the load and store data
flops wait for a cycle in which the flop holds data (section 2). The masked share therefore says little about the
checks, and the silent count of the covered flops is the figure of interest.

A flop that no line of ``covered.txt`` matches is unlisted and is not
flipped. On this RTL these are the check flops of ``u_add.u_res`` (249 bits)
and ``u_div.u_ddiv.u_res`` (90 bits) and the reset synchronizer (2 bits).

Each flip runs after a reset of the block, so a fault is never combined
with state left by an earlier one. A run ends at its first detection or
wrong value, or 4000 cycles after the flip, which leaves out faults whose
damage would show only much later than the stream.

The bench samples the retire and memory ports at the start of a cycle, so
a flip into a flop that drives a port in a cycle in which the port
transfers does not reach that transfer. The held cycles of the request
register are chosen with this in mind (section 2). Other flops that drive
a port directly are not aimed in this way.

The campaign leaves the bound checkers out of its build, because a flip in
control state can fire a protocol assertion and end the whole job. Every
run is therefore judged by the model alone.

The model knows nothing of the fault, so a run in which the block repairs
an error, such as a bad store queue copy replaced by the good one, is
masked only if every value that left the block is exact.
