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
nothing of the fault. The run is then classified by its first deviation from
the model (section 4).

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
to its number of bits. Every flip gets its own seed, which sets its stream
and its cycle, so a flip can be repeated alone from its plan entry.

2  Running
==========

``make faults`` runs outside CI. It writes the flop list and the plan,
starts one simulation per job with ``RDQ_FAULT_RUN`` defined and every flop
starting from a random two-state value, and prints the summary, which is
also written to ``build/faults/summary.txt``. Each job runs its share of the
plan in one simulation, with a reset before every flip, and writes one line
per flip to ``build/faults/run<n>/flips.jsonl``. The summary has one line per
class and unit with the number of flips in each outcome, a line per class
over all units, and the flop, bit, cycle and first deviation of every silent
flip into a covered flop. ``make faults-plan`` writes the flop list and the
plan alone, with the flop bits of each class and unit in
``build/faults/plan/flops.txt``. The variables below set the campaign.

=========================  =======  =========================================
Variable                   Default  Use
=========================  =======  =========================================
``FAULT_COVERED_FLIPS``    2000     flips into covered flops
``FAULT_UNCOVERED_FLIPS``  500      flips into uncovered flops
``FAULT_JOBS``             8        simulations, run side by side
``FAULT_SEED``             1        seed of the plan
``FAULT_TIMEOUT``          3000     wall-clock limit of one job in seconds
``RDQ_FAULT_OPS``          40       operations in each flip's stream of the
                                    general mix
=========================  =======  =========================================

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

A flip is classified by the first deviation of its run from the model, as
listed below.

=============  ===============================================================
Class          Rule
=============  ===============================================================
masked         every report, store request and final register value is
               exact, and every register holds good parity
detected       the first deviation is a ``CHK`` or ``PAR`` trap report, or
               the run ends with a register whose wrong value or parity bit
               fails its parity
silent         the first deviation is a report or store request that differs
               from the model, a report that is missing or extra, a change
               of an offered request, a committed store that is never sent,
               or a wrong final register value with good parity
hang           the testbench's watchdog (400 cycles without a transfer
               while work is outstanding), or a run that has not finished
               4000 cycles after the flip
other          the first deviation is another bench error, such as a class
               latency or a protocol error on the retire port, with no
               corrupt value seen before it
not run        the flop could not be flipped or the job ended before the
               flip, for example on the wall-clock limit
=============  ===============================================================

Stores are compared in program order. A committed store that is never sent
is allowed only before a ``CHK`` report, which is the deferred store error
of section 16.5 of the interface specification, so a later store that
matches the model is not a deviation. The final registers are read from the
register file flops ``u_rf.gen_reg[i].value_q`` and ``par_q``, with even
parity per 32-bit word. A run stops at its first deviation, so nothing that
happens after a detection is judged.

The target is that no flip into a covered flop ends silent. ``make faults``
fails when one does, when a planned flip has no result and when a job's
simulation ends with a non-zero exit code. The summary names each such
job. The rate of
silent corruption of the uncovered flops is reported and has no target.

5  Results
==========

The campaign below was run by ``make faults`` with 4 jobs and seed 1, on the
tree before the last changes to the radix converter checks of ``rdq_bmul``,
the registered host words check of the completion buffer and the store
queue's word check, which it does not measure. It took 15 min 8 s of wall
time and 22.7 min of user plus system time on a machine shared with other
jobs. The table gives the outcome
of each flip by class and unit.

=========  ======  =====  ======  ========  ======  ====  =====
Class      Unit    Flips  Masked  Detected  Silent  Hang  Other
=========  ======  =====  ======  ========  ======  ====  =====
covered    add       200     193         7       0     0      0
covered    bdiv      200     147        49       0     0      4
covered    bmul      200     195         5       0     0      0
covered    cb        200     195         4       0     0      1
covered    ddiv      200     169        20       2     0      9
covered    dmul      200     153        35       0     0     12
covered    e1        200     193         7       0     0      0
covered    lq        200     200         0       0     0      0
covered    rf        200      69       122       0     0      9
covered    sq        200     200         0       0     0      0
covered    all      2000    1714       249       2     0     35
uncovered  all       500     491         0       9     0      0
=========  ======  =====  ======  ========  ======  ====  =====

Two flips into covered flops ended in silent corruption, both in the decimal
divider: ``u_div.u_ddiv.ddiv_norm1_e3[84]`` in cycle 111 and
``u_div.u_ddiv.ddiv_quo_it[56]`` in cycle 270, each leaving a wrong value
with good parity in a register. The target of no silent corruption from
covered state is therefore missed. The uncovered flips (aligner, rounder,
unpack, pack, exponents and control) ended in silent corruption in 9 of 500
runs (1.8 %), spread over ``rdq_add``, ``rdq_aln``, ``rdq_bmul``,
``rdq_div``, ``rdq_dmul``, ``rdq_iss`` and ``rdq_rf``.

6  Limits
=========

A flip lands in a random cycle, and most covered flops hold an operation's
data in only a few cycles of a stream, so many covered flips end masked
without meeting the check. The masked share therefore says little about the
checks, and the silent count of the covered flops is the figure of interest.

A flop that no line of ``covered.txt`` matches is unlisted and is not
flipped. On this RTL these are the check flops of ``u_add.u_res`` (249 bits)
and ``u_div.u_ddiv.u_res`` (90 bits) and the reset synchronizer (2 bits).

Each flip runs after a reset of the block, so a fault is never combined
with state left by an earlier one. A run ends at the first deviation,
which leaves out faults whose damage would show only much later than the
stream.

The campaign leaves the bound checkers out of its build, because a flip in
control state can fire a protocol assertion and end the whole job. Every
run is therefore judged by the model alone.

The model knows nothing of the fault, so a run in which the block repairs
an error, such as a bad store queue copy replaced by the good one, is
masked only if every value that left the block is exact.
