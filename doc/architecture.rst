.. ============================================================================
.. architecture.rst : Rochava-DFPU microarchitecture and stage interfaces
.. ============================================================================

===============================
Rochava-DFPU Microarchitecture
===============================

1  Design
=========

Rochava-DFPU issues operations in order from a two-entry issue queue, executes
them in an issue stage (IS) followed by an eight-stage pipeline (E1 to E8),
two multipliers and a divide engine, and retires them in order from a
16-entry completion buffer. No unit stalls once an operation has issued, so
every latency class has one fixed latency. All waiting happens in IS.

The pipeline follows the shared decimal and binary quad-precision engine of
"Decimal and Binary QP Precision Floating Point on IBM z13"
(section "Decimal and Binary Quad Precision Engine"): unpack,
swap, shift, arithmetic engine, normalize and rounder select, pack. Its
hexadecimal formats are not carried over. The ports, encodings, latencies and
numerics are those of the interface specification (``doc/interface.rst``).

The units and where they sit are listed below.

=============  =========================  =================================================
Unit           Where                      Contents
=============  =========================  =================================================
``rdq_iss``    port, IS, retirement       issue queue, decode, scoreboard, forwarding
                                          control, E4 slot reservation, completion buffer,
                                          report queue, flags, traps, control register,
                                          per-stage control of E1 to E8
``rdq_rf``     IS, retirement             32x128 flop register file, load and store queues,
                                          memory port
``rdq_unp``    E1                         three instances, one per source operand
``rdq_aln``    E2, E3                     exponent difference, swap, special results,
                                          144-bit shifters
``rdq_add``    E4, E5                     compound adder, injection rounding, binary LZA
``rdq_rnd``    E6, E7                     rounder and normalizer select, exponent adjust,
                                          overflow, underflow, fold-down
``rdq_pak``    E8                         preferred exponent, DPD encode, binary pack,
                                          NaN results
``rdq_bmul``   after E1, into E4          binary128 multiply and FMA, decimal and integer
                                          coefficient conversion, radix conversions
``rdq_dmul``   after E1, into E4          decimal multiply and FMA
``rdq_ddiv``   divide engine, into E4     decimal divide and square root
``rdq_bdiv``   divide engine, into E4     binary128 divide and square root
``rdq_top``    top                        unit wiring, reset synchronizer wrapper,
                                          observation nets
=============  =========================  =================================================

The declet decoder and encoder, the leading-zero counters, the prefix-tree
cells and the rounding-decision function are small shared modules. They are
instantiated wherever they are needed and never copied.

2  Pipeline
===========

2.1  Stages
-----------

An operation in IS in cycle *t* is in E1 in cycle *t* + 1 and in E8 in cycle
*t* + 8. The work of each stage is listed below.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
IS     issue decision, operand selection and forwarding into the E1 input flops
E1     DPD and binary unpack, classification, leading-zero count, binary
       significands normalized for the multipliers and the divide engine
E2     exponent difference, swap on a magnitude prediction, shift amounts,
       special results (NaN selection, infinities, invalid)
E3     144-bit shifters by digit or bit, guard, round and sticky
E4     compound adder first half (+6 precorrection, generate and propagate,
       injection mask, prefix tree). Multiplier results enter here
E5     carry tree completion, H0, H1 and HC, end-around carry, binary LZA
E6     rounder or normalizer path selected by the case split on exponent
       difference, binary normalize shift, right shift of tiny products
E7     exponent adjust, overflow, gradual underflow and tininess, fold-down
       shift, flags
E8     preferred exponent, DPD encode, binary pack, NaN payloads, result to
       forwarding and the completion buffer
=====  ==========================================================================

The compound adder is 144 bits wide, as 36 BCD digits or as binary, and its
prefix tree is written by hand and shared between the radixes, after the
sections "DQE – Arithmetical Engine" and "DQE – Sharing of the Adder Logic"
of "Decimal and Binary QP Precision Floating Point on IBM z13". It produces
H0, H1 and HC so that sign-magnitude subtraction resolves with an end-around
carry. Rounding is done by injection.
The injection position is a decoded mask, so tiny products, FMA results,
narrowing conversions and decimal64 round in the same two cycles as a
decimal128 sum.

Decimal results are not normalized. The decimal window holds 34 coefficient
digits, a guard digit and a round digit, with sticky beside it. Decimal
alignment shifts the larger-exponent coefficient left by up to its
leading-zero count before the other is shifted right, so exact results stay
exact.

The rounder and the normalizer run in parallel, and E6 selects one of them by
the case split of the section "DQE – Rounder or Normalizer" of "Decimal and
Binary QP Precision Floating Point on IBM z13" (exponent difference 0, 1 or
more, and addition or subtraction).

2.2  Forwarding
---------------

IS loads each operand into the E1 input flops from one of these sources:

* the register file,
* the producer's completion buffer entry,
* the E8 result of the same cycle (pipeline operations and multipliers),
* the last stage of the divide engine in the same cycle,
* the registered load response of the same cycle.

E8 feeds the forwarding path, so it is kept short. ``rdq_pak`` is
combinational in E8 from the E7 output flops, and ``rdq_iss`` registers its
result into the completion buffer and the E1 operand flops.

3  Issue
========

The scoreboard keeps a pending bit per register and the index of the
producer's completion buffer entry, or a mark that the producer is the divide
engine. The operation in IS issues when every condition below holds.

=================  ==========================================================
Condition          Rule
=================  ==========================================================
sources            no pending producer, or its result is in its entry or is
                   forwarded in this cycle
completion buffer  an entry is free
unit               the multiplier or divide engine it needs is free, and
                   only one divide or square root runs at a time
pipeline slot      no engine result is reserved to enter E4 four cycles
                   later, for every operation but a load
memory             a load queue entry is free for a load, a store queue
                   entry for a store
serialization      no ``WRCR`` in flight, and a ``WRCR`` waits for an empty
                   buffer and an idle divide engine
trap               no trap awaiting its acknowledge
=================  ==========================================================

A half move reads its destination as a source, so it waits for the
destination's producer like any other reader. When an operation issues and
another commits to the same register in one cycle, the issuing operation's
pending state is kept.

4  Engine slot reservation
==========================

Both multipliers and the divide engine hand their results to E4 and share
the rest of the pipeline, so every engine result is rounded, packed and
written back by the same E4 to E8 logic as a sum. Each engine class has one
offset *k* from its IS cycle to its E4 cycle, kept in ``rdq_defs.vh`` and used
by the unit's cycle counter and by the issue reservation alike. The offsets
are listed below. The latency of each class is *k* + 4.

===========  ==========================================  ===========
Class        Cycles after IS                             *k*
===========  ==========================================  ===========
BMUL         E1, 7 iterations                            9
FMA          E1, 7 iterations, 3 FMA cycles              12
DCVT         E1, 7 iterations                            9
DMUL16       E1, 1 iteration, sums, 15 more, window      20
DMUL34       E1, 1 iteration, sums, 33 more, window      38
DFMA16       E1, shift, iteration, sums, 15 more, fold   24
DFMA34       E1, shift, iteration, sums, 33 more, fold   42
DDIV16       E1, normalize, 18 iterations, 3 tail        24
DDIV34       E1, normalize, 36 iterations, 5 tail        44
DSQRT16      E1, normalize, set-up, 16 steps, 4 more     24
DSQRT34      E1, normalize, set-up, 34 steps, 6 more     44
BDIV         E1, 58 iterations, 2 tail                   62
CVDB         E1, coefficient, 23 iterations, window      38
CVBD         E1, table, 23 iterations, BCD, window       42
===========  ==========================================  ===========

An engine operation issued in cycle *t* reserves E4 in cycle *t* + *k*. Issue
then blocks a pipeline operation in cycle *t* + *k* - 4 and refuses an engine
operation whose E4 cycle is already reserved. ``rdq_iss_slot`` keeps four
records, two for ``rdq_bmul`` (whose FMA cycles overlap the next start, and
one of which a radix conversion takes), one for ``rdq_dmul`` and one for the
divide engine. Each holds the opcode, format,
rounding attribute and completion buffer index and counts down to its E4
cycle, where ``rdq_iss`` puts them on the control line. A trap clears a
record's live bit but lets it count on, so the cancelled operation keeps its
slot, and its engine as long as it would have held it. A bound assertion
checks that E4 never holds two operations and that each engine result arrives
in its reserved cycle.

The divide engine used to have a tail and a completion buffer port of its
own. Sending the quotient through E4 to E8 instead removes a second rounder
and packer, and costs the pipeline one issue slot per divide.

5  Completion buffer and retirement
===================================

Entries are allocated in order at issue. Two result sources write entries:
the pipeline at E8, which carries both multipliers and the divide engine, and
the load return path. Each has its own write port into the buffer.

Commit takes one done entry per cycle from the head. It writes the register
file through write port 0, hands a store to the store queue, ORs the flags
into the sticky flags and pushes the report (tag, flags, trap, cause, host
data) into the report queue. The queue and the report register behind it
hold 64 reports together, and commit stops while all 64 places are taken. The
queue still has 64 entries, because a placeholder at its head leaves the
register empty. A trap waits at the head under the same condition, because
its report needs a place as well.

Two kinds of report are pushed as placeholders and completed later. A store's
placeholder is completed when the L1 accepts its request, so a reported store
has reached the L1. An early-committed divide's placeholder is completed when
the divide finishes.

The retire port is driven by a report register behind the queue, so every
retire output is a flop and the queue's 64:1 head select ends at that
register. The head report moves into the register once it is complete and
the register is empty or being taken. Reports therefore leave at one per
cycle under a steady ``retire_ready``, and a placeholder at the head holds
back every younger report. The register adds one cycle between a report
becoming complete and its offer (``doc/interface.rst``, section 4). Commit
still stops at 64 waiting reports, the one in the register included.

An entry whose flags meet an enabled trap, an illegal operation or a failed
load takes a trap at the head. The pipeline and multiplier valids are
cleared, the issue queue is emptied, stores that have not committed are
dropped, outstanding loads are marked discarded, and the divide engine's
operation is cancelled unless it committed early. ``issue_ready`` stays low
until the acknowledge.

6  Early commit and the divide engine
=====================================

A divide or square root that cannot raise an enabled trap commits early. The
decision is taken once the operation has been unpacked, from the control
register, which is stable because ``WRCR`` serializes, and from the operand
classes and leading-digit or leading-bit exponents. An overflow or underflow
enable refuses early commit only when the exponent difference makes overflow
or underflow possible, and square root never overflows or underflows. The
exact rule is in section 13.3 of the interface specification.

When an early-commit divide reaches the head undone, its entry is freed, its
placeholder report is pushed, and scoreboard entries that named its buffer
index now name the divide engine. Younger operations commit behind it. Its
result still leaves E8 at the class latency, but it does not write the
completion buffer, whose entry may already hold a younger operation. It
writes through register write port 1, unless a younger commit has already
written that register, ORs its flags into the sticky flags and completes its
placeholder. A trap flushes the pipeline and the reservation table but spares
an early-committed divide, which is older than the trap. When the trap
discards a younger writer of the divide's destination, the register is handed
back to the divide, so that later readers wait for the quotient. ``RDCR`` waits at the
head until no early-committed divide is running.

The divide engine holds ``rdq_ddiv`` and ``rdq_bdiv``. They share one hand-over
into E4, the E4 to E8 tail of the pipeline and register write port 1. One
divide or square root runs at a time, from IS until its result leaves E8. The
budgets are listed below. The tail counts the engine's own cycles after the
iterations and then E4 to E8.

===========  ======================================================
Class        Cycles after IS
===========  ======================================================
DDIV34       E1, normalize, 36 iterations, 10 tail (5 own, E4 to E8)
DDIV16       E1, normalize, 18 iterations, 8 tail (3 own, E4 to E8)
BDIV         E1, 58 iterations, 7 tail (2 own, E4 to E8)
===========  ======================================================

``rdq_ddiv`` first normalizes both coefficients by their leading-zero digit
counts and then, in a set-up cycle, forms the divisor multiples 1 to 9 and
the selection thresholds. It is a radix-10 digit recurrence with the digit
set -9 to 9 and a remainder held as a BCD digit and a carry bit per digit, so
no carry ripples in an iteration. Each digit is selected by comparing an
estimate of ten times the remainder, taken from its four leading digits,
with 17 thresholds fixed per divide. The estimate is kept in BCD once its
carries are resolved, and the thresholds are held in BCD as well, so no
compare needs a conversion to binary. The quotient is converted on the fly as
Q and Q - 1. A zero remainder marks an exact quotient, whose trailing zeros
are removed toward the preferred exponent. ``rdq_bdiv`` is radix-4 SRT with
one selection table for divide and square root, indexed by an 8-bit estimate
of the remainder and 3 divisor bits. A square root starts from a root
rounded to 1/16 and chosen by 8 comparisons, because a start from 1 breaks
the shared table. Both run a fixed number of iterations for
every operand class, and special results wait for the same cycle. The
separate divide engine follows the section "DQE – Performance Comparison"
of "Decimal and Binary QP Precision Floating Point on IBM z13".

6.1  Decimal square root
------------------------

``rdq_ddiv`` also computes the square root of a decimal64 or decimal128
operand. It runs on the divide's remainder registers, remainder estimate and
on-the-fly registers, which hold the root S and SM = S - u for u one unit of
the last root digit. One root digit with the digit set -9 to 9 is retired a
cycle, and no carry ripples in a step. The step is in ``rdq_ddiv_root``.

The coefficient of s0 = C x 10^Q is shifted left by its leading-zero count,
as a dividend is, so the operand reads c x 10^e with c in [1, 10). When e is
odd the radicand is taken one digit higher, as x = 10c, so x lies in
[1, 100), the root in [1, 10) and its exponent is floor(e / 2). The first
digit s0 = floor(sqrt(N)), where N is the integer part of x, is found in the
set-up cycle by comparing N with the squares 4 to 81. The first remainder is
x - s0^2, which lies in [0, 2 s0 + 1) and differs from x only in its integer
part.

Step j + 1 forms W[j+1] = 10 W[j] - s (2S + s u), where W[j] = 10^j (x -
S[j]^2) and u = 10^-(j+1). The remainder is held as a BCD digit and a carry
bit per digit, 37 digits with the units at digit 34, modulo 1000. The
multiple s x 2S is split into two carry-free operands as listed below, from
the multiples of 2S that follow from S without a carry chain: 2S and 4S by
digit-local doubling, 5 x 2S = 10S and 10 x 2S = 20S by a shift. The last
digit of 10S and 20S lies two places above the place of u, so s^2 u fits
into the two free digit places below it. A negative operand enters as its nines'
complement with a carry into digit 0, and the two operands are added to the
shifted remainder by two rows of digit adders.

The split of each digit magnitude is listed below, as abs(s) x 2S = a x 10S +
b x 2S.

==========  ===  ========
abs(s)      a    b
==========  ===  ========
1, 2        0    1, 2
3, 4        1    -2, -1
5, 6, 7     1    0, 1, 2
8, 9        2    -2, -1
==========  ===  ========

For s > 0 the first operand is -(a x 10S + s^2 u) and the second -b x 2S.
For s < 0 the second is b x 2S, and the first is a x 10S - s^2 u, which is
built without a carry as 10 SM (a = 1) or 10 (2SM + 10u) (a = 2) with
100 - s^2 in the two free places. For s < 0 with a = 0 the first operand is
-s^2 u, as for s > 0.

Selection compares the divide's estimate est, ten times the remainder in
tenths from its four leading digits and carries, with thresholds from the
four leading digits of 2S, lead = floor(200 S). The digit is at least k when
20 est >= (2k - 1) lead + c_k, with c_k = 10 (2k^2 - 2k + 1) for k >= 1 in
the first step and 0 otherwise. The estimate is low by less than 0.1112 in
units of 10W. The products (2k - 1) lead are formed in BCD, each as the sum
of two carry-free multiples of lead, and compared with 20 est in BCD.
In the first step S is its first digit f alone, so lead = 200 f, and
(2k - 1) lead + c_k is read from a table of f instead of being added after
the multiples.

With u_j = 10^-j, the remainder stays in -2S + u_j < W[j] < 2S + u_j, so
abs(sqrt(x) - S[j]) < u_j. Digit k keeps this bound when L_k < 10 W[j] < U_k,
with

* L_k = (k - 1)(2S + (k - 1) u),
* U_k = (k + 1)(2S + (k + 1) u).

The threshold between k - 1 and k must therefore lie above L_k and at least
the estimate error below U_(k-1) = k (2S + k u). The gap between them is
2S + (2k - 1) u - 0.1112. In the first step S = s0 is exact, the remainder
is not negative and c_k puts each threshold in the middle of its gap. In
later steps S > 1 - u_j, lead is low by less than 0.005 in S, the s^2 terms
are at most 0.81, and the thresholds lie at (2k - 1) S. The script
``rtl/gen/rdq_dsqrt_bounds.py`` checks both bounds of every threshold for
every value of lead in every step, every estimate of the first two steps,
and the first-digit table, in exact arithmetic (``make dsqrt-bounds``). The
smallest margins it reports are listed below, in units of 10W.

===========  ===============
Step j       Smallest margin
===========  ===============
0            0.9888
1            0.0900
2            0.8560
3 to 33      0.8288
===========  ===============

The margin of step 1 comes from S near 0.9, which the range check takes in
although S[1] is at least 1.0 there.

A root has P + 1 digits, s0 and 34 or 16 steps. The sign of the final
remainder picks S or SM as the root truncated to its last digit, and a zero
remainder marks an exact root. A decimal64 root moves down 18 digits in the
cycle after its last step, so that its units digit sits where the divide
leaves a quotient's leading digit. From there the divide's tail serves both.
The trailing zeros of an exact root are removed toward the preferred
exponent floor(Q / 2). Any other root goes to the pipeline with its last
digit as the round digit and a sticky bit, and is rounded in the attribute
as a quotient is. A root can neither overflow nor be tiny. The budgets are
listed below.

===========  ==============================================================
Class        Cycles after IS
===========  ==============================================================
DSQRT34      E1, normalize, set-up, 34 steps, 4 waiting, 2 tail, E4 to E8
DSQRT16      E1, normalize, set-up, 16 steps, 1 shift, 1 waiting, 2 tail,
             E4 to E8
===========  ==============================================================

Special operands take the same number of cycles, with the results below.

======================================  ================================  =====
Operand                                 Result                            Flag
======================================  ================================  =====
+0 or -0                                the same zero at floor(Q / 2)     none
+infinity                               +infinity                         none
below zero, -0 excepted, or -infinity   quiet NaN, sign 0, payload 0      NV
signaling NaN                           quieted, sign and payload kept    NV
quiet NaN                               the operand                       none
======================================  ================================  =====

``rdq_div_ec`` applies the binary square root's early-commit rule to the
decimal formats. The bound checker ``rtl/checkers/rdq_ddiv_chk.sv`` asserts
in every step the remainder bound, the estimate error and the selection
interval of the digit picked, and at the tail that the root is the
truncated square root, that the remainder is zero exactly for an exact root
and that trailing zeros stop at the preferred exponent or the lowest
non-zero digit.

7  Multipliers
==============

``rdq_bmul`` recodes 18 multiplier bits per cycle into nine radix-4 Booth
partial products and compresses them with three 3:2 counters and an 8:2
counter into a 130-bit carry-save accumulator, after the section "DQE –
Binary Multiplier" of "Decimal and Binary QP Precision Floating Point on
IBM z13". The accumulator pair and the negate units are first compressed
by a 3:2 counter of their own, which joins the 8:2 counter at its second
level, so the partial products pass five counter levels. The partial
product signs are handled with the usual sign-extension constants, because
the running sum would otherwise need 131 bits. The 18 bits that leave the
accumulator each cycle are resolved by a small adder into the low product
part. E1 has already normalized subnormal significands, so the product lies
in [1, 4) and seven iterations cover binary128. A new operation can start
every 7 cycles.

The first iteration runs in E2 on an array of its own, which takes the
unpacked operands directly. A second array runs iterations 1 to 6 and the
radix conversions from flops of the unit only, so the E2 operand path does
not reach the resolve adder of the last iteration.

For FMA the addend is aligned during the iterations in a 341-bit field
(3p + 2), because it can lie up to p + 2 bits above the product. Three more
cycles fold it into the unresolved 226-bit product, anticipate leading zeros
over the full width and select the 144-bit window, so a cancellation to a
subnormal costs no extra cycle. These cycles also resolve every bit below the
window. Their carry into window position 0 is handed to E4 as a separate
carry-in (``mul_cin_e4``), and sticky is taken from the resolved sum after
that carry (``mul_sticky_e4``). Sticky taken from the unresolved carry-save
pair would be wrong whenever the low bits carry into the window, for either
result sign.

The decimal integer conversions have their own iterative datapath in
``rdq_bmul`` rather than the Booth array, because the array's cycles are
taken by the product's carry-save sums and a conversion needs a different
step. In E2 a digit shifter scales the coefficient by its exponent and splits
integer from fraction digits, or the integer's magnitude is formed and its top
nine bits are converted into three BCD digits. Cycles t + 3 to t + 7 retire
the other 55 bits, 11 a cycle, by shift-and-add-3 (integer to BCD), or 4
digits a cycle as one multiply by 10^4 and add (BCD to integer), and t + 8
places the window. The decimal fraction reaches E4 as the two-bit code of
section 11.11, and the round-up is done by the injection.

The multiplier resolves its product fully before E4, so ``bmul_carry_e4`` is
zero, and ``bmul_cin_e4`` is zero for every operation but a radix conversion
(section 12.3). Products whose window exponent would pass the
binary range the rounder handles are sent as 2^143 with sticky at the
largest such exponent, and products far below the subnormal range as a round
bit and sticky, so the round position always lies inside the window. The
sticky of such a folded product is a constant 1, which holds because both
``nsig_e2`` inputs have bit 112 set. The bound checker ``rdq_bmul_chk``
asserts this at the start of every binary128 multiply and FMA.

``rdq_dmul`` retires one multiplier digit per iteration into a decimal
carry-save accumulator for exactly 16 or 34 iterations, and selects the
36-digit window in one cycle from the operands' leading-zero counts. The
multiplicand multiples are precomputed. The carry-free ones (two, four, five
and eight times) are formed in E2, where the first iteration adds the
multiple of digit 0 as the sum of at most two of them, position by position.
The multiples that need a carry-propagate add (three, six, seven and nine
times) are formed in the next cycle, and the other 15 or 33 iterations follow
it. The lowest accumulator digit is final each cycle and is shifted into a
low register for sticky. The window moves one digit further when the product
turns out one digit shorter than the counts allow. The window exponent never
goes below qmin - 35, so deeper products become sticky alone and round at
qmin.

7.1  Decimal fused multiply-add
-------------------------------

A decimal64 or decimal128 FMA runs on the decimal multiply's iterations and
replaces its window cycle with four fold cycles that add the addend to the
exact product before the single rounding in E4 to E8. The result is handed
over in the ``dmul_*_e4`` bundle exactly as a product is, fully resolved and
as an effective addition, so the adder, rounder and packer treat it as a
multiply. The cycles of an FMA issued in cycle *t* are listed below.

=================================  ===============================================
Cycle (decimal128, decimal64)      Work
=================================  ===============================================
*t* + 2 (E2)                       all three operands held, both multiplicands
                                   shifted left by their leading-zero counts
*t* + 3                            normalize cycle, the multiply's E2 work on the
                                   shifted multiplicands
*t* + 4                            multiples with carries
*t* + 5 to 37, *t* + 5 to 19       the other 33 or 15 iterations, addend placement
*t* + 38 to 41, *t* + 20 to 23     fold cycles 1 to 4
*t* + 42, *t* + 24                 result in E4
=================================  ===============================================

With both coefficients normalized, the product has 2P or 2P - 1 digits and
its top digit place is fixed. The product and the addend meet in one field of
104 digits, which decimal64 shares and leaves empty above digit 67. The
field is laid out as listed below. The exponent of field digit 0 is called
Ef.

=====================  =====================  ==============================================
Decimal128 digits      Decimal64 digits       Contents
=====================  =====================  ==============================================
103 to 69              67 to 51               addend only, up to P + 1 digits above the
                                              product's top place
68 to 1                50 to 19               product and addend, top place at 68 or 50
none                   18 to 1                addend only
0                      0                      sticky digit
=====================  =====================  ==============================================

The addend is placed by its leading digit. Its coefficient is normalized and
put with its leading digit at field digit 103, then shifted right so that the
leading digit lands where its exponent falls against the product, and Ef is
that of the product. Addend digits that would land below field digit 1 become
the sticky digit (1 when any of them is non-zero). An addend whose leading
digit would lie above 103 (decimal128) or 67 (decimal64) is clamped there, Ef
is taken from the addend, and the product is replaced by the sticky digit. The
clamp only happens when the product's top place lies at least P + 2 digits
below the addend's leading digit. The product then lies wholly below the
round digit, even when a borrow takes the leading digit one place down, and it
affects only sticky and that borrow. A sticky digit at the bottom of the
field, rather than a separate bit, keeps the borrow of a subtraction right in
both cases. A zero product with a non-zero addend is clamped as well, and its
sticky digit is 0, so the field holds the addend alone at an exponent of its
own. A zero addend is never clamped and adds nothing. Two zeros give an empty
field and take the exact-zero rule below.

The placement is worked out from the held operands in six registered steps
that are recomputed every cycle of the run, and it has settled long before the
fold. It gives the addend field in adder form (Y + 6 per digit for a sum, the
bit inverse for a difference), Ef, the clamp, the effective operation, the
preferred exponent min(Q(s0) + Q(s1), Q(s2)) and the window floor below. None
of it adds logic to E2.

The fold cycles are listed below.

=====  =========================================================================
Cycle  Work
=====  =========================================================================
1      Resolve the accumulator's high half with a 34-digit carry-propagate
       adder and form the product field X, or the product's sticky digit when
       clamped.
2      Add X and the addend field digit by digit in binary, form the digit
       generate (sum above 15) and propagate (sum of 15) bits and the first four
       levels of the carry tree (``rdq_pfx``).
3      Finish the tree, which gives the carries for carry-in 0 and 1. Sum and
       sum + 1 follow per digit, with 6 taken off each digit that does not
       carry out. For a difference, a carry out of sum + 1 means X is at least
       Y, and the magnitude is sum + 1 with the product's sign. Otherwise the
       magnitude is the nines' complement of the sum with the addend's sign.
       The non-zero digits of the magnitude form the search vector.
4      Find the window shift w with a leading-zero count of the search vector,
       shift the magnitude into the 36-digit window, and form sticky from the
       digits below it and the exponent Ef + w - 1.
=====  =========================================================================

Window digit *j* holds field digit *j* + w - 1, and w is the largest of
lead - P, 0 and qmin - 34 - Ef, where lead is the field digit of the leading
non-zero digit. The first term puts the leading digit at window position
P + 1, where a product's window puts it. The second keeps a sum that fits in P
digits whole above position 2, so it stays exact at its preferred exponent.
The third keeps the window exponent at or above qmin - 35, as for a multiply,
so the round position stays inside the window and deeper sums are sticky
alone. The search vector holds bit *i* for field digit P + *i*, a constant bit
0 and a bit at the third term, so one count gives w without a compare after
it. A floor beyond the deepest shift sets bit 127 and moves Ef, so the
exponent still comes out at qmin - 35. The exponent add uses carry-select on
its upper nine bits, which are precomputed plus one during the run.

The round position is then placed by E4 from the exponent and the preferred
exponent, as for a decimal add. Every non-zero digit of the exact sum lies at
or above the preferred exponent, so rounding there loses nothing, and an
inexact sum always has more than P digits, so the preferred exponent never
wins over the P-digit position for it. Cancellation to a small number, to a
subnormal or to zero takes no extra cycle.

An exact zero sum has the sign of the two zero operands when the product and
the addend are zeros of the same sign, and otherwise the sign + (- under RDN).
The unit sends that sign with the preferred exponent, and the rounder's
exact-zero path clamps the exponent into the format. Zeros, infinities and
NaNs of any operand take the ``dmul_spec_*`` fields, decided from the held
operand classes, and leave in the same cycle as a finite result. A trap
flush cancels an FMA in any of its cycles, as it cancels a multiply.

The bound checker ``rdq_dmul_chk`` asserts the hand-over at *k* cycles after
issue for both classes of both operations, the busy rule, the fold sequence,
a placement that holds through the fold, empty fields for zero operands, the
clamped product and the sticky digit, the leading digit's place, and the round
position inside the window. Its cover points are the addend
above, overlapping, below and clamped, a zero product, a zero addend, an
effective subtraction, and cancellation to exact zero and to a subnormal.

8  Register file and memory queues
==================================

The register file is 32x128 flops with three combinational read ports for IS
and two write ports. Port 0 is the commit port and port 1 the divide engine
port. When both write one register in a cycle, port 0 wins because its
operation is younger. The register file is cleared at reset.

Loads take an entry of the 8-entry load queue at issue, and the entry index is
the memory tag. A load sends its request when no older store with an
overlapping byte range is still in the store queue, and it keeps its entry
until its response arrives, also after a discard. Responses are registered
before they write the completion buffer and are forwarded from that register.

Stores take an entry of the 8-entry store queue at issue, holding the address.
Their data is read as an operand in IS and carried through the pipeline into
the completion buffer entry. Commit copies the data into the store queue, and
committed stores are sent in order, ahead of waiting loads. A store leaves
the queue when the L1 accepts it, which completes its report, or when it is
dropped because its data failed its parity check. Register and store
parity is described in section 10.2.

9  Reset
========

``rst_n`` resets the block asynchronously. Its release passes a two-flop
synchronizer inside the wrapper module ``rdq_rst_sync``, which ``rdq_top``
instantiates. Control state is reset. Wide datapath flops are
not, except the register file, which is architectural state. ``issue_ready``
is held low for one more cycle after the internal reset ends.

10  Error detection
===================

The block checks the register values it holds and moves by parity, and its
arithmetic by residues. The reports, masks and trap rules are those of
section 16 of the interface specification.

Every register value carries one even-parity bit per 32-bit word
(``RDQ_PAR_W`` = 4), bit *w* being the XOR of bits 32\ *w* + 31 to
32\ *w*. Parity is formed in three places only: from the E8 result
(``pak_data_e8``, which also carries every engine result), in the load
response register of ``rdq_rf``, and from ``issue_host`` where it is written
into the issue queue. Every other unit keeps the parity that arrives with a
value and never forms it again, so a fault in a held value stays visible as a
word whose parity fails.

A residue check compares the residue of a unit's result with a residue
predicted from the unit's own inputs, captured when those inputs were loaded.
Decimal fields are taken modulo 9, binary fields modulo 15, and a BCD form
against a binary form of one value modulo 3. A residue is formed by
``rdq_res`` as the sum of the 4-bit groups of its field, each group counting
with its value 0 to 15, and a product of residues by ``rdq_res_mul``. The
sum is exact, and only its 12-bit total is reduced modulo 9 or 15. A digit
shift therefore leaves a residue modulo 9 unchanged, and a binary shift by
*s* bits multiplies a residue modulo 15 by 2^(*s* mod 4). The converter
checks need only the residue modulo 3 and form it in trees of their own,
from the residues of the 2-bit pairs of a field, because every pair weighs 1
modulo 3 in binary and in BCD. For every checked field the tables below
give its width, the weight of its top bit or digit and the source of its
wrap count, and the prediction takes off every wrap that the datapath
drops. Each relation is exact for every fault-free operation, so
no check fires without a fault.

The residue trees read existing flops or flop-to-flop copies and end in
registers of their own. No check adds a cycle or changes a result, flag or
latency. The check outputs are listed below. ``rdq_top`` places the engine
outputs in ``eng_chk_e6`` at their ``CHK`` mask bits and ties bits ``ADD``
and ``STORE`` of that bus to 0, because those two reach ``rdq_iss`` on ports
of their own.

===============  ============  =====  =============================  ===========================
Port             Unit          Width  Mask bits                      High in
===============  ============  =====  =============================  ===========================
``add_chk_e8``   ``rdq_add``   1      ``ADD`` (0)                    E8 of the failing operation
``bmul_chk_e6``  ``rdq_bmul``  3      ``BMUL`` to ``BCVT`` (1 to 3)  E6 of the failing operation
``dmul_chk_e6``  ``rdq_dmul``  2      ``DMUL``, ``DFMA`` (4, 5)      E6 of the failing operation
``div_chk_e6``   ``rdq_div``   2      ``DDIV``, ``BDIV`` (6, 7)      E6 of the failing operation
``rf_st_error``  ``rdq_rf``    1      ``STORE`` (8)                  section 10.2.4
===============  ============  =====  =============================  ===========================

An engine's E6 cycle is two cycles after its ``*_valid_e4`` cycle. Every
check output is a flop and is low in every cycle other than the one given.

10.1  Issue unit
----------------

10.1.1  Parity paths
~~~~~~~~~~~~~~~~~~~~

Each E1 operand flop is loaded with the parity of the source it was taken
from: ``rf_rpar0`` to ``rf_rpar2``, the producing entry's ``par_q``, the E8
parity or ``ldq_wb_par``. The E8 parity goes to the completion buffer, to the
E8 forward into the E1 operand flops and to register write port 1. The flops
that hold parity-protected data, and the cycles in which parity covers them,
are listed below. Names are below ``rdq_top``, *i* is the completion buffer
entry and *s* the pass-through stage.

=================================================  =====  ========================================
Flop                                               Bits   Covered
=================================================  =====  ========================================
``u_iss.u_is.iss_src0_e1`` to ``iss_src2_e1``      384    E1, for the words the operation reads
``u_iss.u_is.iss_par0_e1`` to ``iss_par2_e1``      12     with the operand flops
``u_iss.u_cb.gen_entry[i].data_q``                 2048   from the result write to commit
``u_iss.u_cb.gen_entry[i].par_q``                  64     with ``data_q``
``u_iss.u_ctl.gen_pass[s].data_q``                 896    E2 to E8, by the carried parity
``u_iss.u_ctl.gen_pass[s].par_q``                  28     with ``data_q``
``u_iss.u_iq.iq_head_q``, ``iq_second_q`` [1:0]    4      parity of host words 0 and 1
``u_iss.u_is.iss_host_par_e1``                     2      parity of ``iss_host_e1``
=================================================  =====  ========================================

An entry's ``data_q`` is checked where it is read: in E1 of a consumer, in
the register file for a store, and at commit for words 0 and 1 of a host
result. A pass-through value is checked where it is next read in the same
way. The host words of ``MVHL``, ``MVHH`` and ``WRCR`` are covered by the host
parity from the issue queue write to commit. The host operands of every other
operation are not register values and are not covered.

10.1.2  Operand check in E1
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In E1 the parity of the words listed below is compared with the parity held
beside each operand flop (``iss_words0_e1`` to ``iss_words2_e1`` hold the
word masks). A failing source sets its bit of the ``PAR`` mask. The mask is
registered in ``iss_psrc_q`` and written into the operation's entry in E2, by
the entry index of the control line.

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

10.1.3  Pass-through parity
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pass-through result is formed in E1 from the source 0 flop and the host
flop, and its parity is formed beside it from ``iss_par0_e1`` and
``iss_host_par_e1`` as listed below. A cleared word gets parity 0. A sign
operation changes one bit of the source, so the parity of the word that holds
the sign is the source parity with the old and the new sign added. At E8 the
carried parity replaces the parity formed from the data, so a flip of a
pass-through flop between E2 and E8 reaches the completion buffer as a value
with bad parity.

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

In the word of a sign operation that holds the sign, the sign bit is not
covered, because the new sign is taken from data in E1.

10.1.4  Entry check and residue results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the head, words 0 and 1 of a done entry whose result leaves in
``retire_host`` are compared with ``par_q``, and a failure sets mask bit
``ENTRY``. Each entry forms this term from its own flops, so the one-hot head
select stays last on the commit path.

``eng_chk_e6`` is taken for the operation in E6 when that stage is valid,
masked to bits ``BMUL`` to ``BDIV``, and carried through ``ctl_chk_e7_q`` and
``ctl_chk_e8_q``. In E8 ``add_chk_e8`` is added as bit ``ADD``, and the mask is
written into the entry with the result.

10.1.5  Precise errors
~~~~~~~~~~~~~~~~~~~~~~

An entry with a non-zero ``PAR`` or ``CHK`` mask, or a failing entry check,
traps at the head as an illegal operation does. It writes no register, store,
control register or sticky flag. Its report has ``retire_trap`` 1, flags 0,
and cause ``PAR`` with the ``PAR`` mask in ``retire_host``, or else ``CHK``
with the ``CHK`` mask. Both causes come ahead of every other cause and ignore
the trap enables. An entry with a ``PAR`` mask traps as soon as it is at the
head, without waiting for its result.

A divide or square root marked for early commit commits early only once its
entry's ``e1_q`` is set, two cycles after allocation. Entries without an E1
check set ``e1_q`` at allocation. With a non-zero ``PAR`` mask the divide
traps instead, and the divider is cancelled as at any trap. The early-commit
decision of the divide engine arrives three cycles after IS, so the wait is
never seen in a fault-free run.

10.1.6  Deferred errors
~~~~~~~~~~~~~~~~~~~~~~~

A deferred error is an early-committed divide whose ``CHK`` mask is non-zero
at E8, or ``rf_st_error``. ``rf_st_error`` comes from flops, and the unit
takes it without ``rf_st_accept``, which depends on ``mreq_ready`` in the same
cycle and could not reach ``iss_flush`` in time. In the cycle the error is
found nothing commits, and ``iss_flush`` clears the completion buffer with
its head, the issue queue, the control line except an early-committed divide,
the slot records, the divider of an uncommitted divide, and the uncommitted
stores and loads in the register file.

The waiting report is completed with ``retire_trap`` 1, cause ``CHK``, flags
0 and the ``CHK`` mask. For a store, ``rf_st_error`` marks the oldest waiting
store placeholder as that report and leaves it pending, and ``rf_st_accept``
completes it in the same cycle or later, with mask ``STORE``. A failing
divide still writes its register through port 1 unless a younger commit has
written it, with every bit of ``rf_wpar1`` inverted, and it adds no sticky
flag. Its mask holds ``DDIV`` or ``BDIV``, and also ``ADD`` when
``add_chk_e8`` failed for the divide's result in the same E8 cycle. The trap
is then outstanding until ``trap_ack``. A deferred error that arrives while a
trap is outstanding flushes an empty unit and is released by the same
acknowledge.

10.1.7  Check state and uncovered flops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error state of each entry is held in ``u_iss.u_cb.gen_entry[i]`` as
``par_mask_q`` (3 bits, ``S0`` to ``S2``), ``chk_mask_q`` (9 bits) and
``e1_q`` (the E1 result has joined the entry). With the word masks,
``iss_psrc_q`` and ``ctl_chk_e7_q`` and ``ctl_chk_e8_q``, this state counts
241 flops and is not covered. The other flops of the unit that parity does
not cover are listed below.

====================================================  ======
Flops                                                 Count
====================================================  ======
Report queue (64 reports, output register, pending,   5,472
pointers, store report indices)
Control register (enables, sticky flags, rounding)    13
Tags (issue queue, completion buffer, divide)         152
Addresses and host operands (issue queue host field,  256
``iss_host_e1``, ``ctl_host_e2``), except the host
half of a half move or ``WRCR``
Control state (valid, done and decode bits,           913
scoreboard, slot records, divide state)
====================================================  ======

10.2  Register file and memory port
-----------------------------------

``rdq_rf`` forms parity in one place only, the load response register, where
a value enters the block from the L1. The memory port carries no parity. In a
fault-free run the requests, their fields and their cycles are those of a
unit without parity, the parity logic adds no cycle, and every select it adds
starts from flops. The parity ports are listed in sections 11.9 and 11.13.

10.2.1  Register array
~~~~~~~~~~~~~~~~~~~~~~

Each of the 32 registers holds ``value_q`` (128 bits) and ``par_q`` (4 bits),
and both reset to zero, which is a value with good parity. A write takes data
and parity from the same port, and when both ports write one register in a
cycle port 0 wins with its data and its parity. The read ports select
``par_q`` with ``value_q`` through the same address, so a read gives exactly
what was written, inverted parity included. A register written with inverted
parity fails every read until it is written again. The operand check itself
is made in E1 by ``rdq_iss``.

10.2.2  Store queue and check before the offer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A store queue entry takes ``iss_st_data`` and ``iss_st_par`` at commit into
``data_q`` and ``par_q``. The store at the send pointer is checked over the
words of its size in every cycle in which it waits. A store that passes is
offered, and the request register in ``u_mem`` takes the data into
``mreq_wdata`` and its parity into ``mreq_wpar``. Words above the access size
are 0 in the request register with parity 0, as the store queue masks them at
the hand-over. The queue's own words above the size are not part of the store
and are never checked.

A store that fails is never taken into the request register. Once no older
store is offered it is dropped: it leaves the queue, both pointers step past
it, and ``rf_st_accept`` and ``rf_st_error`` are high in that cycle. While a
failing store waits, no load is offered, because committed stores go ahead of
loads. A failing store behind an offered one is dropped in the cycle after
the offered one is accepted. Committed stores behind a dropped store stay in
the queue and are sent in order.

10.2.3  Load release after a drop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A dropped store releases the loads that wait for it exactly as an accepted
store does. Its entry gives the same leave pulse in the drop cycle, so each
waiting load clears the entry from its wait mask at the end of that cycle and
can be offered from the next. A load allocated in the drop cycle does not
count the store as an overlap. The released load reads the L1, which never
received the dropped store's bytes. When ``rdq_iss`` traps in the drop cycle,
a load that has not been offered is discarded by the same flush.

10.2.4  Two copies while offered
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An offered request cannot be withdrawn, and the L1 can hold it for any number
of cycles. While a store is offered, ``mreq_wdata`` is driven word by word
from one of two copies, chosen again in every cycle as listed below.

=========================================  ===========================================
Parity of the word                         Word driven from
=========================================  ===========================================
request register copy good                 request register (``mreq_wdata``)
request register bad, store queue good     store queue entry at the head pointer,
                                           masked to the size
both bad                                   request register
=========================================  ===========================================

A single fault in either copy therefore leaves the offered request unchanged
in every cycle, and a fault in a word above the size is replaced by the store
queue copy's constant 0. When both copies of a word fail, the store is still
offered, and its data reaches the L1 when the L1 accepts it. ``rf_st_error``
is high in the first cycle in which any word of the offered store fails in
both copies, whether or not the L1 accepts the store in that cycle, and stays
low for the rest of that offer. The flag ``mreq_lost_seen_q`` records that the
error was given. It is set by the error unless the store is accepted in the
same cycle, and cleared when the store is accepted or when no store is
offered. ``rdq_iss`` marks the store's report as the error report in the
error cycle, and the acceptance completes it.

``rf_st_error`` is therefore high in the drop cycle, with ``rf_st_accept``, or
in the first cycle in which an offered store has a word lost in both copies,
with or without ``rf_st_accept``. It is formed from flops alone, because
``rdq_iss`` turns it into ``iss_flush`` in the same cycle and ``mreq_ready``
arrives too late for that path. The copy select is formed from flops and is
idle while a load or nothing is offered. It sits on the output path of
``mreq_wdata`` within the block port budget of ``syn/rdq_unit.sdc``.

10.2.5  Load response
~~~~~~~~~~~~~~~~~~~~~

The response register takes ``mrsp_data`` with the bytes above the access
size cleared and ``ldq_wb_par`` with it. Each parity bit inside the access
size is formed from its response word, and the bits above the size are 0.
``mrsp_error`` does not change the parity, because an error load traps and
writes no register.

10.2.6  Covered and uncovered flops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flops that hold parity-protected data are listed below, with *i* the
register and *e* the store queue entry.

==========================================  =====  ====================================
Flop                                        Bits   Holds data
==========================================  =====  ====================================
``u_rf.gen_reg[i].value_q``                 4096   from its write to the next write of
                                                   the register
``u_rf.gen_reg[i].par_q``                   128    with ``value_q``
``u_rf.u_mem.u_sq.gen_entry[e].data_q``     1024   from the cycle after commit until
                                                   the store leaves
``u_rf.u_mem.u_sq.gen_entry[e].par_q``      32     with ``data_q``
``u_rf.u_mem.mreq_wdata``                   128    from the first cycle of the offer to
                                                   the cycle of acceptance
``u_rf.u_mem.mreq_wpar``                    4      with ``mreq_wdata``
``u_rf.u_mem.u_lq.ldq_wb_data``             128    the cycle after the response, while
                                                   ``ldq_wb_valid`` is high
``u_rf.u_mem.u_lq.ldq_wb_par``              4      with ``ldq_wb_data``
==========================================  =====  ====================================

A fault in a register shows at the read ports and is found by the operand
check of ``rdq_iss``. A fault in a queue entry before the offer drops the
store with ``rf_st_error``. A single fault in one copy while the store is
offered does not reach the L1, and a fault in both copies of one word is
reported in the cycle the second copy fails. A fault in the load response
register reaches the completion buffer with the parity formed before it and
is found where the value is next checked. A fault in ``mreq_wdata`` or
``ldq_wb_data`` outside the cycles above changes no result, because those
flops are loaded again before their next use, and a fault in a queue entry's
words above the store's size changes nothing.

The flops below carry no parity, and a fault in them is not detected by this
unit.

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
nothing, because the flag is cleared when the store is accepted or no store is
offered. A fault in ``sq_head_q`` while a store is offered points the second
copy at another entry. The request register copy still drives every word
while its parity is good, but a later fault in the request register can then
be replaced by the wrong entry's data.

10.2.7  Checker
~~~~~~~~~~~~~~~

``rtl/checkers/rdq_rf_chk.sv`` is bound to ``rdq_rf``. Its parity assertions
are listed below. Those marked as left out are not compiled when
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
field. Parity cannot see an even number of flipped bits in one word, so the
kept assertions assume one flipped bit per word.

10.3  Compound adder
--------------------

10.3.1  Relations
~~~~~~~~~~~~~~~~~

The check ``rdq_add_res`` (instance ``u_add.u_res``) predicts the residue of
the sum from the two E4 operands as the adder adds them, compares it with the
residues of the three registered candidates H0, H1 and HC at E6, and reports
a mismatch on ``add_chk_e8``. A decimal operation is checked modulo 9 and a
binary one modulo 15. ``rdq_add_e4`` hands the radix and both operands to the
check on ``add_dec_e4``, ``add_xi_e4`` and ``add_ys_e4``.

X is the first operand after the injection constant is ORed in
(``add_xi_e4``), taken from ``mul_carry_e4`` for an engine result and from
``aln_x_e4`` otherwise. Y is the second operand as the adder adds it
(``add_ys_e4``), taken from ``mul_sum_e4`` or ``aln_y_e4``. Each of its digits
is inverted (15 - y) for an effective subtraction, increased by 6 for a
decimal addition and left unchanged for a binary addition. R(v) is the sum of
the 4-bit groups of v modulo m, with m = 9 for decimal and 15 for binary. The
precorrection leaves the decimal residue unchanged, because 36 x 6 = 216 is 0
modulo 9, and the inversion negates the residue in both radixes, because
36 x 15 is 0 modulo 9 and modulo 15.

With C0 the carry out of H0 (``add_cout_e6``) and C1 the carry out of H1
(``add_cout1_e6``), the check requires in both radixes:

.. code-block:: text

   R(H0) + C0          = R(X) + R(Y)          (mod m)
   R(H1) + C1          = R(X) + R(Y) + 1      (mod m)
   R(HC) + R(X) + R(Y) = C0                   (mod m)

In binary, H0 + 2^144 C0 = X + Y with 2^144 = 1 modulo 15, and HC is
2^144 - 1 - H0 with 2^144 - 1 = 0 modulo 15. In decimal, a digit that did not
carry keeps its +6 in the binary sum, and the E5 correction adds 10 modulo 16,
which takes the 6 off again. With N the number of carries between digits,
cin the carry-in (0 for H0, 1 for H1) and C the carry out, the nibbles of the
binary sum S add up to

.. code-block:: text

   sum(S) = sum(X) + sum(Y) + cin - 15 N - 16 C

and the correction takes 6 off each of the 36 - N - C digits that did not
carry. Modulo 9 the terms in N cancel and 216 is 0, which leaves the first two
equations. HC holds 9 - h in every digit h of H0, so R(HC) = -R(H0) modulo 9.
The residue is thus that of the final BCD digits of each candidate. The
decimal relations need X digits of 0 to 9 and precorrected Y digits of 6 to
15, which BCD operands and an injection into zero digits of X give.

The fields are listed below. Each is unsigned, and guard, round and injection
positions below the round position are summed with the rest. A carry out of
a field weighs 2^144 or 10^36, which is 1 in both checks.

=========  ===================  ==============  ================================
Field      Width                Top weight      Wrap count
=========  ===================  ==============  ================================
X, Y       144 bits, 36 digits  2^143, 10^35    none (inputs)
H0         144 bits, 36 digits  2^143, 10^35    ``add_cout_e6``
H1         144 bits, 36 digits  2^143, 10^35    ``add_cout1_e6``
HC         144 bits, 36 digits  2^143, 10^35    none, taken against
                                                ``add_cout_e6``
=========  ===================  ==============  ================================

The end-around carry of an effective subtraction is C0 or C1 of X + (not Y).
Both candidates are checked whichever the rounder takes, so ``add_cin_e6`` is
not part of the check.

10.3.2  Carry nodes
~~~~~~~~~~~~~~~~~~~

A carry that enters an all-ones nibble and leaves no carry behind changes the
sum by 15 times the nibble's weight, which is 0 modulo 15, so the registered
nodes of the split carry tree cannot be judged by residue alone. The check
computes levels 1 and 2 of the tree again from ``add_grp_gen_e4`` and
``add_grp_prop_e4`` and registers them in ``u_res.res_node_gen_e5`` and
``u_res.res_node_prop_e5``. In E5 the copy passes through levels 3 to 6 of its
own, and its group carries for carry-in 0 and 1 must equal the adder's,
``{add_cout0_e5, add_carry0_e5[35:1]}`` and
``{add_cout1_e5, add_carry1_e5[35:1]}``. The copy's levels 1 and 2 and its
registers carry the synthesis attribute ``dont_touch`` and the group signals
they start from carry ``keep``, so synthesis builds the copy with gates and
registers of its own and does not merge it with the adder's nodes. A flipped
node that changes no group carry leaves the sums unchanged and is not
reported.

In binary, a flipped node that is the only source of a carry into an
all-ones nibble turns the nibble into 0 without a carry out, and only the node
compare fires. In decimal the same fault on a digit pair that sums to nine
leaves the digit at 10 (hex A), because the digit's correction follows the
carry out that the tree computed, so the residue sees it as well.

The radix flop ``u_add.u_e4.add_dec_e5`` is compared with the check's own copy
in the same stage. A wrong radix shifts the sum by 6 per digit that did not
carry, which is 0 modulo 9 for every third such digit.

10.3.3  Stages
~~~~~~~~~~~~~~

The check runs beside the adder in the stages listed below. Registers are in
``u_add.u_res``.

=====  ==================================================  ====================================
Stage  Work                                                Registers
=====  ==================================================  ====================================
E4     ``rdq_res`` of each digit pair {Y digit, X digit},  ``res_pair_e5`` (144),
       36 trees of one level, node copy levels 1 and 2     ``res_node_gen_e5`` (36),
                                                           ``res_node_prop_e5`` (36),
                                                           ``res_dec_e5``, ``res_valid_e5``
E5     ``rdq_res`` of the 36 pair residues gives           ``res_pred_e6`` (4),
       R(X) + R(Y), node compare through levels 3 to 6,    ``res_node_bad_e6``,
       radix compare                                       ``res_dec_e6``, ``res_valid_e6``
E6     ``rdq_res`` of {C0, H0}, {C1, H1}, {R(X) + R(Y),    ``res_sum0_e7``, ``res_sum1_e7``,
       HC} and of the prediction plus one                  ``res_comp_e7``, ``res_pred_e7``,
                                                           ``res_pred1_e7`` (4 each),
                                                           ``res_cout_e7``,
                                                           ``res_node_bad_e7``, ``res_valid_e7``
E7     compare of the canonical residues                   ``add_chk_e8``
=====  ==================================================  ====================================

Only the first tree level sits behind the injection logic in E4, so the long
E4 path of the adder gains at most one residue adder. The trees over H0, H1
and HC read the adder's E6 output flops.

10.3.4  Judged operations
~~~~~~~~~~~~~~~~~~~~~~~~~

An operation is judged when an engine hands its result to E4
(``mul_valid_e4``), or when ``iss_valid_e4`` is high and the opcode is one of
``ADD``, ``SUB``, ``CMPQ``, ``CMPS``, ``MIN``, ``MAX``, ``QUANT``, ``SAMEQ``,
``RINT``, ``RINTX``, ``SCALEB``, ``LOGB``, ``CVTW``, ``CVTN``, ``CVTSF``,
``CVTUF``, ``CVTFS``, ``CVTFU`` and the radix conversions. An operation whose
result takes the special path (``aln_spec_e4``, or ``mul_spec_e4`` for an
engine result) is not judged. The valid bit is piped with reset through E5 to
E7, so empty slots stay quiet.

Sign operations, ``CLASS``, moves, memory and control operations are not
judged, because they may hand raw register bits to the adder, which are not
BCD digits in a decimal format. The special path covers NaN and infinity
operands, ``MIN`` and ``MAX``, host results and single-operand results. Its
operations do not use the sum, so their operands need not meet the adder's
contract. ``MIN`` and ``MAX``, for example, have the injection ORed into
non-zero digits of X, which leaves digits above 9.

10.3.5  Covered and uncovered flops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The covered flops of ``rdq_add`` are listed below. Each holds an operation's
data for one cycle, in the stage named by its suffix.

=============================================  =====  =====  ========================
Flop                                           Bits   Held   Covered by
=============================================  =====  =====  ========================
``u_add.u_e4.add_prop_e5``                     144    E5     residue
``u_add.u_e4.add_gen_e5``                      108    E5     residue
``u_add.u_e4.add_dec_e5``                      1      E5     compare with the copy
``u_add.u_pfx.pfx_gen_reg``                    36     E5     node compare, residue
``u_add.u_pfx.pfx_prop_reg``                   36     E5     node compare, residue
``u_add.u_e5.add_h0_e6``                       144    E6     residue
``u_add.u_e5.add_h1_e6``                       144    E6     residue
``u_add.u_e5.add_hc_e6``                       144    E6     residue
``u_add.u_e5.add_cout_e6``, ``add_cout1_e6``   2      E6     residue
=============================================  =====  =====  ========================

The flops below are not covered. They hold control state, exponents,
positions and the special bundle.

==========================================================================  =====
Flops                                                                       Bits
==========================================================================  =====
``u_add.u_e4.add_lza_e5``                                                   144
``u_add.u_e4``: ``add_cin_e5``, ``add_mode_e5``, ``add_cextra_e5``,         17
``add_sub_e5``, ``add_near_e5``, ``add_rpos_e5``, ``add_lmin_e5``,
``add_sticky_e5``, ``add_sign_e5``
``u_add.u_e4``: ``add_exp_e5``, ``add_pref_e5``                             32
``u_add.u_e4``: ``add_spec_e5`` and the other ``add_spec_*_e5``             146
``u_add.u_e5``: ``add_cin_e6``, ``add_mode_e6``, ``add_cextra_e6``,         34
``add_sub_e6``, ``add_near_e6``, ``add_rpos_e6``, ``add_lmin_e6``,
``add_nsh_e6``, ``add_ncnt_e6``, ``add_nlim_e6``, ``add_sticky_e6``,
``add_sign_e6``
``u_add.u_e5``: ``add_exp_e6``, ``add_pref_e6``                             32
``u_add.u_e5``: ``add_spec_e6`` and the other ``add_spec_*_e6``             146
==========================================================================  =====

A fault in a flop of the check itself either fires the check or leaves one
operation unjudged. A residue misses a fault that changes a field by a
multiple of m. A flipped bit of ``add_prop_e5`` or ``add_gen_e5`` changes one
digit of H0 and H1 through the carry chain inside the digit, and a change of
9 (decimal) or 15 (binary) is not seen.

10.4  Binary multiplier
-----------------------

``rdq_bmul`` checks its product (``BMUL``), its FMA fold (``BFMA``) and its BCD
and binary converters (``BCVT``). Each check compares the residue of a result
with a residue predicted from the operation's inputs, captured when those were
loaded. Binary fields are taken modulo 15 and BCD against binary modulo 3.
A decimal integer conversion runs the array on operands it does not read and
takes nothing from it, so ``BMUL`` does not judge it. Every other operation of
the unit is judged whatever its operand classes, including the specials that
take the special bundle, because each relation below holds for any register
contents. ``iss_flush`` clears every stage of every check.

10.4.1  Product check
~~~~~~~~~~~~~~~~~~~~~

Every array row enters as {1, ~neg, ±m} with its negate unit apart, and the
row constants together with the 2^114 that the accumulator starts with add up
to exactly 2^132. Every compressor input is therefore non-negative, the
partial product P of any iteration satisfies \|P\| < 2^130, and the 133-bit
sum 2^132 + P never reaches 2^133, so no compressor drops a carry and the
accumulator never wraps. After the last iteration its pair plus the pending
low carry equals 2^114 plus the high product. The fields that the check reads
after the last iteration are listed below, in product bit weights.

===========================  =====  ========================  ================
Field                        Width  Weight of bit 0, top bit  Wrap
===========================  =====  ========================  ================
``bmul_acc_sum``             115    2^126, 2^240 (unsigned)   none
``bmul_acc_carry``           115    2^126, 2^240 (unsigned)   none
``bmul_low_carry``           1      2^126                     none
``bmul_low``                 108    2^18, 2^125               none
``u_res.res_low_first``      18     2^0, 2^17                 none
constant                     none   -2^240                    none
===========================  =====  ========================  ================

With 2^126 = 4 and 2^240 = 1 modulo 15, the check is

.. code-block:: text

   4 (r(sum) + r(carry) + cin) - 1 + r(low) = r(a) r(b)    (mod 15)

where r(a) and r(b) are the residues of the two normalized significands,
taken from ``unp0_nsig_e2`` and ``unp1_nsig_e2`` in E2. The product of two
113-bit values is below 2^226, so the resolved product equals a x b exactly
and the truncation of the resolve adder drops only the constant. The low
part's bits 17 to 0 leave ``bmul_low`` at the last iteration, so ``u_res``
copies them flop to flop in that cycle.

A flip in one factor changes the product by a multiple of the other factor,
which the product check cannot see when the other factor is 0 modulo 15 (a
binary128 significand of 1.875 is). The held factors are therefore checked
against their captured residues after their last use. ``bmul_mcand`` is read
in the cycle after the last iteration and compared with r(a). The multiplier
is a shift register, so the check sums what the recoder reads. In each of
iterations 1 to 6 the recoder's 19 bits (``bmul_mplier[17:0]``,
``bmul_mprev``) are copied to ``u_res.res_copy``, and the next cycle adds the
residue of the signed chunk (top bit weight -2^17) plus the borrow bit,
weighted 4^(i-1), into ``u_res.res_read``. The sum must equal the residue of
bits 112 to 18 of the multiplier plus bit 17, captured in E2. Iteration 0
reads the multiplier straight from ``unp1_nsig_e2``, so no flop of the unit is
involved.

10.4.2  Radix conversions
~~~~~~~~~~~~~~~~~~~~~~~~~

A conversion multiplies M (the binary source significand, binary64 moved to
the top) or N (the normalized coefficient) by S = F x 5^b, which the serial
multiplier ``u_xsm`` forms 18 bits a cycle from the table entries F (256 bits)
and P (147 bits) and feeds to the recoder in 23 iterations. Both multipliers
use the row constants of section 10.4.1 and never wrap. S is below 2^403 and
the product T = M x S below 2^516, so the 102-bit resolve of the last
iteration drops only the accumulator constant. The product is held in the
three parts listed below.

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

.. code-block:: text

   4 r(prod_high) + 4 r(prod_low) + r(dropped) = r(M) r(F) r(P)    (mod 15)

with r(F) and r(P) taken from the table outputs in the table cycle and r(M)
from the multiplicand as it is loaded. The held operands are checked as
listed below.

* ``bmul_mcand`` against r(M), and ``u_xsm.xsm_mcand`` against r(P), in the
  cycle after the last iteration.
* F as the serial multiplier's steps read it (``xsm_mplier[17:0]``,
  ``xsm_mprev``, weight 4^k) against r(F).
* S as the recoder reads it (``xsm_chunk``, ``xsm_prev``, weight 4^i) against
  r(F) r(P), which catches a flip of S when r(M) is 0.

10.4.3  FMA fold check
~~~~~~~~~~~~~~~~~~~~~~

The fold adds the product field P and the aligned addend field C, both 342
bits (the 341-bit field of 3p + 2 bits above one sticky bit), unsigned, with
the top bit at weight 2^341 of the field. F1 forms the low 171 bits with both
carry-ins, F2 the high 172 bits and the magnitude, and F3 holds the magnitude.
An addition is exact, because P + C stays below 2^342. A subtraction is
computed modulo 2^343 as P + ~C + 1, and its top bit is the sign detection.
The magnitude is P - C when that bit is 0 and the ones' complement of the
carry-in-0 sum, C - P, when it is 1, so the wrap of the 343-bit sum is resolved
before the magnitude is stored. The check is

.. code-block:: text

   r(mag) = r(P) + r(C)     (addition)
   r(mag) = r(P) - r(C)     (subtraction, sign 0)
   r(mag) = r(C) - r(P)     (subtraction, sign 1)          (mod 15)

with the sign copied from ``fma_f2_neg`` in F2. r(P) is predicted from the
product check: twice r(a) r(b), because the product enters the field one bit
up, 2 for the stand-in unit under a dominant addend, and 0 for a zero product.
This covers the placement and the F1 product flops. r(C) is read from the F1
addend flops, because the aligner is not covered.

The low half's carry-outs are the registered nodes of the split adder. Each is
registered a second time in ``u_fma.u_fres`` (``fres_carry0_copy``,
``fres_carry1_copy``), and the copies are compared with ``fma_f2_carry0`` and
``fma_f2_carry1`` in F2. A mismatch joins the fold's result.

10.4.4  Converter checks
~~~~~~~~~~~~~~~~~~~~~~~~

Each converter's BCD and binary forms of one value must agree modulo 3. The
check follows the converter in every cycle in which it holds the operation's
data, and not only the finished value, because a flip in a high bit is
carried out of the top of the register by the later steps. The dropped
multiple of 2^113, 2^67 or 10^36 is not 0 modulo 3 and can cancel the flip,
and a flipped BCD digit of 13 or more wraps in the add of 3 of the integer
converter with the same effect. The relations are listed below, with cycles
counted from E2 and s the number of steps done.

====================  ====================================  ======================================
Conversion            Source, captured                      Relation checked each cycle
====================  ====================================  ======================================
``CVTSF``, ``CVTUF``  magnitude y of ``iss_host_e2``        r(``cvt_mag``) - r(``cvt_bcd``)
                      (2^64 - host when negative), E2       = (-1)^s r(y), cycles 1 to 7
``CVTFS``, ``CVTFU``  integer digits of the shifted         r(``cvt_acc``) + r(``cvt_bcd``)
                      coefficient (20 digits), E2           = r(digits), cycles 1 to 7
decimal to binary     coefficient, as a 2-digit group and   r(``xd2b_value``) = sum of the groups
                      eight 4-digit groups, E2              taken so far, cycles 1 to 9
binary to decimal     ``u_prod.prod_y``, as an 8-bit group  r(``xb2d_bcd``) = e, with e the top
                      and ten 11-bit groups, cycle 27       group and then g - e for each group g
                                                            taken, cycles 28 to 39
====================  ====================================  ======================================

The relations follow from 10^4 = 1 and 2^11 = -1 modulo 3. ``cvt_mag`` holds
the magnitude bits not yet taken, moved up by 11s bits, and ``cvt_bcd`` of
``CVTFS`` the digits not yet taken. The converters are exact for any digit
values in a fault-free operation, and 2^64 is 1 modulo 3, so no fault-free
conversion fails. A flip is seen in the cycle it is made, or, for
``xd2b_digits`` and ``xb2d_rest``, in the cycle after its group is taken,
before any later step can carry it out. The first compare of a conversion
overwrites the gathered result and each later one adds to it, so the result
of the conversion before it is kept until its own report. The integer
converters' flops are read once more in cycle 7, after the window was taken
in cycle 6, so a flip then raises ``BCVT`` although the result is right.

10.4.5  Check cycles
~~~~~~~~~~~~~~~~~~~~

The cycles of each stage of each check are listed below, counted from the
operation's E2 cycle. A conversion's results wait in ``xres_bad`` and
``xcres_bad`` until two cycles after its hand-over strobe.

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

10.4.6  Covered and uncovered flops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flops whose single-bit flips the checks detect are listed below, with the
cycles, counted from E2, in which they hold an operation's data. The cycles
are those of a multiply or FMA (iterations 0 to 6) and of a binary to decimal
(BD) or decimal to binary (DB) conversion.

==========================================  =====  =====  ===================
Flop                                        Bits   Check  Cycles held
==========================================  =====  =====  ===================
``u_bmul.bmul_acc_sum``                     115    BMUL   1 to 7, BD 3 to 25,
                                                          DB 11 to 33
``u_bmul.bmul_acc_carry``                   115    BMUL   as above
``u_bmul.bmul_low_carry``                   1      BMUL   as above
``u_bmul.bmul_low``                         108    BMUL   1 to 7
``u_bmul.bmul_mcand``                       113    BMUL   1 to 7, BD 1 to 26,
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

These are 3,606 flops. A flip in one of the checks' own 321 flops can raise a
bit, but as a single fault it cannot hide a datapath error. The 2,262 flops
that are not covered are listed below.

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
exponents, shifts and clamps                231    not residue values
control, flags and strobes                  195    not residue values
==========================================  =====  ===========================

10.4.7  Fault response and limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bits that a single flip of a covered flop raises at the operation's E6
cycle are listed below. No other cycle shows a bit.

=================================  =============================================
Flip                               Bits raised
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

The checks have the limits below.

* A flip of ``fma_f1_cfield``, ``prod_y`` or ``xd2b_sig`` in the one cycle in
  which the datapath and the check read it together is not detected.
* A fold flop that the selected sum does not read (``fma_f2_low1`` of an
  addition, for example) is not checked, and its flip changes no result.
* A flip of ``xsm_mcand`` is not seen by the S comparison when r(F) is 0, and
  is then found only by the held P comparison after the last iteration.

10.5  Decimal multiplier
------------------------

``rdq_dmul`` checks its product (``DMUL``) and its FMA fold (``DFMA``) modulo 9
in the cycles that the operation already spends in the unit and in E4 and E5.
The checks are in ``rdq_dmul_res`` (instance ``u_res``). Four residue trees of
35 digits (the lanes) are shared in time, and a fifth tree sums the saved
carries of the accumulator. Each check is exact, whatever the operand classes,
rounding attribute, coefficient lengths or declet forms.

10.5.1  Checked fields
~~~~~~~~~~~~~~~~~~~~~~

The fields that the checks sum are listed below. P is 34 for decimal128 and
16 for decimal64.

==========================  ======  ================  ==========================
Field                       Digits  Top digit weight  Wrap count
==========================  ======  ================  ==========================
``dmul_acc_sum``            34      10^(P+33)         none
``dmul_acc_carry``          34      10^(P+33)         none, one bit a digit
``dmul_low``                34      10^(P-1)          none, only zeros leave it
``dmul_x1`` to ``dmul_x9``  35      10^34             none, 9 x (10^34 - 1)
                                                      fits 35 digits
``fma_ystar``               104     10^103            none, digit form Y + 6
                                                      or 15 - Y
``fold_mag``                104     10^103            ``fold_cout1``, the carry
                                                      out of sum + 1
==========================  ======  ================  ==========================

The accumulator never wraps. Its top position adds only a digit of the
selected multiple (at most 8, because 9 times a 34-digit coefficient stays
below 9 x 10^34) to a zero held digit and no saved carry, so its carry out is
always zero, as is that of the first digit's two multiples. The low digits
shift right and drop only the zero digits below the first retired digit. The
fold sum of an addition stays below 10^104, because the product field is
below 10^69 and the addend's leading digit lies at field digit 103 or lower.
In a difference the adder adds the nines' complement of Y, whose field loses
10^104 (1 modulo 9) exactly when sum + 1 carries out, and that carry is the
adder's own sign detection, ``fold_cout1``.

10.5.2  Relations
~~~~~~~~~~~~~~~~~

The residues a of the multiplicand and b of the multiplier are taken from the
inputs of the operand registers in the load cycle (E2 for a multiply, the
normalize cycle for an FMA), through lanes 0 and 1. After the last iteration
the relations below must hold, every product modulo 9 being formed by
``rdq_res_mul``.

* res(``dmul_acc_sum``) + res(``dmul_acc_carry``) + res(``dmul_low``) = a b
* res(``dmul_xk``) = k a for k = 1 to 9, so res(``dmul_x9``) = 0
* the residue of the multiplier digits used, starting with the digit taken in
  the load cycle and adding ``dmul_mplr[3:0]`` in each iteration, is b, and
  ``dmul_mplr`` is zero

The multiples and the multiplier digits are checked after their last use
because the product residue cannot see them when the other factor's residue is
0. A multiplier of nine ones above a zero digit 0 uses ``dmul_x1`` nine times,
so a flip in it changes the product by a multiple of 9. The held multiplicand
is ``dmul_x1``.

The fold adds X, the product field in ``fold_x``, to Y*, the addend operand in
``fma_ystar``. X has residue a b, or the sticky digit ``fma_prod_nz`` when the
addend clamps (``fma_clamp``). Y* holds Y + 6 in every digit for a sum and
15 - Y for a difference, and over 104 digits both forms add 3 to the residue
of Y or of -Y. With y the residue of Y* and T = x + y + 6, the magnitude in
``fold_mag`` must have residue T, except for a difference without a carry out
of sum + 1 (``fma_sub`` and not ``fold_cout1``), whose nines' complement Y - X
has residue -T. The sticky digit of the addend belongs to Y* and needs no term
of its own.

The split register of the fold's carry tree (``u_fold.u_pfx``, after level 4)
holds carry nodes. A false carry into a digit whose operand digits sum to nine
changes that digit by nine without a carry out, which no residue sees. A
second tree, ``u_fold.u_pfx_copy``, takes the same inputs with its own split
register, and every carry of the two trees is compared in the stage after the
register. A mismatch joins the ``DFMA`` result. The copy is kept apart in
synthesis by a ``dont_touch`` attribute on its instance.

10.5.3  Schedule
~~~~~~~~~~~~~~~~

The lanes serve the cycles listed below, counted from the cycle L in which
``dmul_last`` is high. Lanes 0 and 1 take the next operation's operands in its
load cycle, which can be L + 1 or L + 2 after a multiply, so after L they
serve only FMA cycles, before which no load can come. Each lane residue is
registered and compared in the next cycle, except ``dmul_x9``, which is
compared with zero straight from its tree.

==============  ===============  ===============  ========  ===============
Cycle           Lane 0           Lane 1           Lane 2    Lane 3
==============  ===============  ===============  ========  ===============
load            multiplicand     multiplier
L - 2, FMA      ystar digits     ystar digits               ystar digits
                0 to 34          35 to 69                   70 to 103
L - 1           ``dmul_x1``      ``dmul_x2``      ``x4``    ``x5``
L               ``acc_sum``      ``low``          ``x8``    ``x3``
L + 1                                             ``x6``    ``x7``
L + 2                                             ``x9``
L + 3, FMA      ``fold_mag``     ``fold_mag``               ``fold_mag``
                0 to 34          35 to 69                   70 to 103
==============  ===============  ===============  ========  ===============

The compares of each operation are listed below. E4 is L + 1 for a multiply
and L + 4 for an FMA.

============================================  ==========  ================
Compare                                       Cycle       Bit
============================================  ==========  ================
``dmul_x1``, ``x2``, ``x4``, ``x5``           L           ``DMUL``
multiplier digits, ``dmul_mplr`` zero         L           ``DMUL``
product, ``dmul_x8``, ``dmul_x3``             L + 1       ``DMUL``
``dmul_x6``, ``dmul_x7``, ``dmul_x9``         L + 2       ``DMUL``
carry tree copy                               L + 2       ``DFMA``
fold magnitude                                L + 4       ``DFMA``
============================================  ==========  ================

The failures of an operation collect in ``u_res.res_fail`` until its E5 cycle
and then pass to ``dmul_chk_e6``. A flush (``iss_flush``) in any cycle up to
the E5 cycle clears them. A flush in the E6 cycle itself does not clear the
bit already shown.

10.5.4  Covered and uncovered flops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flops that hold operation data seen by a check are listed below, with the
cycles in which they are covered.

=====================================================  ========  ==========================
Flop                                                   Bits      Cycles covered
=====================================================  ========  ==========================
``u_dmul.dmul_x1`` to ``u_dmul.dmul_x9``               140 each  load (sums cycle for x3,
                                                                 x6, x7, x9) to L - 1
``u_dmul.dmul_mplr``                                   136       load to L - 1
``u_dmul.dmul_acc_sum``                                136       load to L
``u_dmul.dmul_acc_carry``                              34        load to L
``u_dmul.dmul_low``                                    136       load to L
``u_dmul.u_fold.fold_x``                               416       L + 1
``u_dmul.u_fold.fold_raw``                             416       L + 2
``u_dmul.u_fold.fold_gen``, ``fold_prop``              208       L + 2
``u_dmul.u_fold.fold_mag``                             416       L + 3
``u_dmul.u_fold.u_pfx.pfx_gen_reg``, ``pfx_prop_reg``  208       L + 2
``u_dmul.u_fma.fma_ystar``                             416       L - 1 to L + 1 (sampled
                                                                 in L - 2)
=====================================================  ========  ==========================

``fma_ystar`` is formed again every cycle from the held addend, so only a
change between the sample and its use in L + 1 is seen. These registers hold
3,782 flop bits in the RTL, and synthesis removes constant bits among them.
The checks and the carry tree copy hold 263. The 2,881 flops that are not
covered are listed below.

================================================  =====  =============================
Group                                             Bits   Reason
================================================  =====  =============================
``u_fma`` held operands ``fma_coef0`` to          1,649  aligner and operand capture,
``fma_coef2``, ``fma_coef2_n``, ``fma_mcand``,           the FMA multiplicands are
``fma_mplr``, ``fma_avec``, ``fma_coarse``,              read once, in the load cycle
``fma_add_sticky``
``u_fma`` exponents, classes, signs, shifts,      365    aligner and control
floor and base
``u_fold.fold_nz``, ``fold_lead``,                233    leading-digit search and
``fold_sign_held``                                       window
``dmul_spec_*``, ``dmul_exp*``, ``dmul_lzc*``,    309    exponent, placement, specials
placement and control                                    and control
hand-over flops ``dmul_*_e4``                     325    window output
================================================  =====  =============================

The window selection of both paths (``u_win``, the fold's barrel and
leading-digit count), the exponents and the control state are not covered. The
high-half resolve adders of ``u_win`` and ``u_fold`` are combinational. The
fold's resolve is covered through ``fold_x``, whose prediction comes from the
operand residues, and the window's resolve is not.

10.6  Divide engine
-------------------

Each divider checks every divide and square root it computes with one residue
relation between its operands and its final quotient and remainder. Its held
operand registers are compared with residues taken in E2 from the unpacked
operands, ahead of those registers, and its final quotient or root with a
running residue of the digits selected by the steps. ``rdq_ddiv`` is checked
modulo 9 by ``rdq_ddiv_res`` and ``rdq_bdiv`` modulo 15 by ``rdq_bdiv_res``.
The checks read the remainder after the last step, so the carry-save digits
never enter the relation one step at a time. The trees sit on their own
registered stages in E2, the tail cycles, E4 and E5, and read only the
unpacked operands, existing flops, the tail adder's output and the quotient
select. Each step's digit is registered in the check and added to the running
residue one cycle later, off the step's critical path.

An operation whose result comes from the special bundle, or whose quotient or
root is zero, skips the recurrence and is not judged. Every other operation is
judged whatever its rounding attribute, including subnormal operands, results
that overflow or underflow and exact results. Each divider drives its bit of
``div_chk_e6`` on its own output, ``ddiv_chk_e6`` of ``rdq_ddiv`` and
``bdiv_chk_e6`` of ``rdq_bdiv``. ``iss_div_cancel`` clears a report that is
still in E4 or E5. A divide that committed early is never cancelled, so its
report always arrives.

10.6.1  Decimal divider
~~~~~~~~~~~~~~~~~~~~~~~

Every field is read as 4-bit digits, so the normalize shifts, the dividend
scaling by ten and the decimal64 root move need no correction. The fields are
listed below.

========================  ==========================  ======  =========  =====================
Signal                    Field                       Digits  Top digit  Wrap
========================  ==========================  ======  =========  =====================
``ddiv_rem_tl``           resolved remainder          37      -10^36     final sign
``ddiv_quo_t2``           selected quotient or root   36      10^35      none, below 10^36
``unp0_coef_e2``          dividend or radicand        34      10^33      none
``unp1_coef_e2``          divisor                     34      10^33      none
``ddiv_norm0_e3``         dividend or radicand        34      10^33      none
``ddiv_norm1_e3``         divisor                     34      10^33      none
``ddiv_mult_it``, k 1-9   multiple k of the divisor   35      10^34      none, below 10^35
step digit                digit of one step, -9..9    1       10^j       none
========================  ==========================  ======  =========  =====================

The top digit of the remainder weighs -10^36 when it is 9. The remainder is
kept as digits and carries (``ddiv_rem_dig_it``, ``ddiv_rem_car_it``). Each
step drops the carries out of digit 36, and the tail adder (``u_resolve``)
drops its own carry out, so the resolved remainder equals the true remainder
modulo 10^37. The true remainder lies within 21 of zero in units of digit 34,
so digit 36 is 0 or 9 and the field's top bit is its sign. The check takes
the field as signed, value minus 10^37 when the top bit is set, which gives
the residue of the true remainder. The one wrap that the check removes
therefore comes from the remainder's final sign.

A divide step computes w' = 10 w - 10 q D in units of remainder digit 0, so
after n steps the remainder is 10^n w0 - 10 D Q, with Q the uncorrected
quotient. A root step computes w' = 10 w - s (2S + s u), which keeps
w = 10^j (X - S^2). Every power of ten is 1 modulo 9, and the dividend scaling
and the root's first digit change only places, so the relations below hold
exactly modulo 9.

===========  ===================================================================
Operation    Relation checked
===========  ===================================================================
divide       x = r + d (q + n)
root         x = r + (q + n) (q + n)
both         q + n = sum of the selected digits, with the root's first digit
===========  ===================================================================

Here x and d are the residues of the unpacked coefficients, r the residue of
the signed resolved remainder, q the residue of the selected quotient and n
the remainder's sign bit (1 when negative), because a negative remainder
selects the quotient one unit lower. The check keeps its own registered copy
of n from the tail adder, so a flip of the divider's select flop
``ddiv_rem_neg_t2`` fails the relation.

The uncorrected quotient or root is the sum of its signed digits, each at a
power of ten, so modulo 9 it is the plain sum of the digits. The digit sum
starts at the root's first digit from the table, or at 0 for a divide. A
digit -k is written into ``ddiv_quo_it`` as 10 - k and into ``ddiv_quom_it``
as 9 - k, and the check adds the latter, which is -k modulo 9. The digit sum
sees a flip in the quotient or root registers whatever the divisor, because
it never reads them.

The held operands are compared as listed below. A root never reads the second
operand, whose normalize shift may drop digits, so its divisor and multiples
are not compared.

=============================  ===================================  ==========
Register                       Must equal                           Operations
=============================  ===================================  ==========
``ddiv_norm0_e3``              x, from ``unp0_coef_e2``             all
``ddiv_norm1_e3``              d, from ``unp1_coef_e2``             divide
``ddiv_mult_it`` field k       k d                                  divide
=============================  ===================================  ==========

Count c of the divider is cycle IS + 3 + c, and the bundle loads at count
k - 4 (``RDQ_K_DDIV16`` or ``RDQ_K_DDIV34``). The steps end at count N, with
N = 18 or 36 for a divide and 16 or 34 for a root. The nine multiples share
three residue trees, each split in two halves with a register between, so each
group of three is compared one cycle after its trees read it. The next
operation can load new multiples and a new divisor residue at the end of E5 at
the earliest, after the last of them is read. The two operand trees read the
held registers in the first tail cycle and the unpacked coefficients in every
other cycle, on a select registered in the cycle before. The first tail cycle
always comes before the next operation's E2. The residues taken in E2
move to the held copies in the setup cycle, because the next operation's E2
can fall in this one's E4. The check runs in the cycles listed below.

=================  ===========  ================================================
Cycle              Count        Work
=================  ===========  ================================================
E2                 before 0     x and d taken from the unpacked coefficients
setup              0            x and d copied to the held residues, digit sum
                                started
steps              2 to N + 1   digit of the previous step added to the sum
tail, first        k - 5        residue of the resolved remainder registered,
                                remainder sign copied, held operands compared,
                                halves of multiples 1 to 3 registered
tail, second       k - 4        multiples 1 to 3 compared, halves of 4 to 6
                                registered, residue of the selected quotient
                                registered
E4                 k - 3        multiples 4 to 6 compared, halves of 7 to 9
                                registered, relations evaluated
E5                 k - 2        multiples 7 to 9 compared, report registered
                                to ``ddiv_chk_e6``
E6                 k - 1        report
=================  ===========  ================================================

10.6.2  Binary divider
~~~~~~~~~~~~~~~~~~~~~~

Every field is read in 4-bit groups, and 2^w is 1 modulo 15 only when 4
divides w. The fields are listed below.

==================  ==========================  ====  ==========  =====================
Signal              Field                       Bits  Top bit     Wrap
==================  ==========================  ====  ==========  =====================
``unp0_nsig_e2``    dividend or radicand        113   2^112       none
``unp1_nsig_e2``    divisor                     113   2^112       none
``bdiv_rem``        resolved remainder          118   -2^117      final sign
``bdiv_quot``       selected quotient or root   116   2^115       none, below 1
``bdiv_d``          divisor, 4 bits up          118   2^117       none
step digit          digit of step c, -2..2      2     2^(115-2c)  none
==================  ==========================  ====  ==========  =====================

The remainder is kept in carry-save form (``bdiv_ws``, ``bdiv_wc``) with 2
integer and 116 fraction bits. Each step drops the carry out of bit 117, and
the tail adder drops its own, so the resolved remainder equals the true
remainder modulo 2^118. The true remainder lies in (-2, 2), so bit 117 is its
sign. The check takes the field as two's complement, which removes one
multiple of 2^118, 4 modulo 15, when the sign is set. The wrap count thus
comes from the remainder's final sign.

A divide takes x/4 as its first remainder, or x/2 when x is below d, and a
root takes x/4 or x/2 by the exponent's parity, so x enters moved up 2 or 3
bits from the significand. A divide runs 58 radix-4 steps and a root 56 from
its table start w2 = 16 (x - S2^2). Both end with a scaling of 4^58 = 2^116,
which is 1 modulo 15, and the relations below hold exactly modulo 15.

===========  ===================================================================
Operation    Relation checked
===========  ===================================================================
divide       2^s x = r + d (q + n)
root         2^s x = r + (q + n) (q + n)
both         q + n = sum of s(c) 2^(114 - 2c) over the steps c, with the root's
             table start k 2^112
===========  ===================================================================

Here x and d are the residues of the unpacked significands, s is 3 or 2 as
above, r the residue of the signed resolved remainder, q that of the selected
quotient and n the remainder's sign. The held divisor ``bdiv_d`` must equal d
for a divide. A root never reads it. The tree that reads it in the tail
reads ``unp1_nsig_e2`` in every other cycle, on a select registered in the
cycle before.

The digit s(c) of step c lands at bit 114 - 2c of ``bdiv_q`` or ``bdiv_qm``,
which weighs 4 modulo 15 for an even c and 1 for an odd one. A digit -1 or -2
is added as 14 or 13. The digit sum starts at k, the table start of a root
(2^112 is 1 modulo 15), or at 0 for a divide, and never reads the quotient
registers, so it sees a flip in them whatever the divisor.

Count c of the divider is cycle IS + 3 + c. The steps run at counts 0 to 57
(2 to 57 for a root), and the tail is count 58, in which the bundle loads. The
check runs in the cycles listed below.

=================  ===========  ================================================
Cycle              Count        Work
=================  ===========  ================================================
E2                 before 0     x, s and d taken from the unpacked
                                significands, digit sum started
steps              1 to 58      digit of the previous step added to the sum
                                (3 to 58 for a root)
tail               58           residues of the resolved remainder, the selected
                                quotient and the held divisor registered with
                                the remainder sign
E4                 after 58     relations and divisor compare evaluated,
                                registered for E5
E5                              registered to ``bdiv_chk_e6``
E6                              report
=================  ===========  ================================================

10.6.3  Covered and uncovered flops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The covered flops are listed below. A flip in them while they hold an
operation's data fails that operation's check, except for the aliases listed
after the tables. The cycles are counts as in sections 10.6.1 and 10.6.2, and
k - 5 is the first tail cycle of the decimal divider.

============================================  ====  ===========================
Flop                                          Bits  Holds the operation's data
============================================  ====  ===========================
``u_div.u_ddiv.ddiv_norm0_e3``                136   counts 0 to k - 5
``u_div.u_ddiv.ddiv_norm1_e3``                136   counts 0 to k - 5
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
``u_div.u_bdiv.bdiv_d``                       118   counts 0 to 58
============================================  ====  ===========================

These are 2,595 flops, 2,005 in the decimal and 590 in the binary divider.
During the steps ``ddiv_quo_it`` and ``ddiv_quom_it`` (and ``bdiv_q`` and
``bdiv_qm``) replace each other on a negative or zero digit, so a flip there
can be overwritten before it reaches the result, and it is then harmless.
After the last step only the selected register reaches the result and the
check. The checks hold 131 flops of their own. The 1,176 flops that no residue
covers are listed below. The hand-over bundle is covered by the adder's check
once it enters E4.

==========================================================================  ====  ==================
Flops below ``u_div``                                                       Bits  Kind
==========================================================================  ====  ==================
``u_ddiv.ddiv_thr_pos_it``, ``ddiv_thr_neg_it``                             281   digit selection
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
bound on that is claimed.

A residue check cannot see an error that is a multiple of its modulus. A flip
of one bit changes a field by a power of two times a power of the radix,
which is never 0 modulo 9 or 15, so a flip in a held operand is always
reported, and so is a flip in the remainder that leaves it within its range.
A flip in the top digits or bits of the remainder during the steps can push it
out of range, and the extra wraps that follow enter the relation and can
cancel the flip. A flip in the quotient moves the divide relation by d times
the flip, which is 0 when the divisor is 0 modulo 9 (decimal) or 15 (binary),
and a flip delta in the root moves the root relation by delta (2S + delta).
Both are still reported, because the quotient or root then differs from the
digit sum by the flip itself. A flip in the held multiples or the held
divisor is reported even when it aliases in the relation, because the held
compare does not depend on the quotient. A flip of a held operand in the
cycle it is first read (count 0) is reported, because its reference residue
was taken in E2 from the unpacked operand.

10.7  Coverage summary
----------------------

The flop bits of each unit are listed below by what covers them. The counts
are those of the RTL as ``dv/faults/flops.py`` elaborates it (``make
faults-plan`` writes the list to ``build/faults/flops.txt``), sorted by the
tables of sections 10.1 to 10.6. The column "Checks" holds the checks' own
flops: residue registers, tree and node copies, and the error masks of
``rdq_iss``.

=================================  =======  ======  ======  =======  ======
Unit                               Residue  Parity  Checks  Neither  Total
=================================  =======  ======  ======  =======  ======
``rdq_iss``                              0   3,438     241    6,806  10,485
``rdq_rf``                               0   5,544       0    1,297   6,841
``rdq_add``                            759       0     249      551   1,559
``rdq_bmul``                         3,606       0     321    2,262   6,189
``rdq_dmul``                         3,782       0     263    2,881   6,926
``rdq_div``                          2,595       0     131    1,176   3,902
``rdq_unp`` (three instances)            0       0       0      879     879
``rdq_aln``                              0       0       0      908     908
``rdq_rnd``                              0       0       0      864     864
``rdq_rst_sync``                         0       0       0        2       2
all                                 10,742   8,982   1,205   17,626  38,555
=================================  =======  ======  ======  =======  ======

The operand unpack, the aligner, the rounder and the pack hold no check,
because section 16.3 of the interface specification names none for them.
``rdq_pak`` holds no flop.

11  Stage interfaces
====================

11.1  Conventions
-----------------

Signals carry the prefix of the producing unit and the suffix of the stage in
which they are valid. A unit's outputs are registered at the end of its last
stage. The exception is ``rdq_pak``, whose E8 output is combinational from the
E7 output flops and is registered by ``rdq_iss``. Every unit takes ``clk``
and the synchronized ``rst_n``.

11.2  Control line
------------------

``rdq_iss`` keeps the control of the operation in each stage and drives it to
the units, so no arithmetic unit carries opcode or format along. The control
signals are listed below, for N from 1 to 8.

====================  =====  ===============================================
Signal                Width  Meaning
====================  =====  ===============================================
``iss_valid_eN``      1      stage N holds a valid operation
``iss_opcode_eN``     6      its opcode
``iss_format_eN``     3      its format
``iss_rm_eN``         3      resolved rounding attribute, never 7
====================  =====  ===============================================

IS writes the E1 input flops listed below.

=================================================  =====  ====================
Signal                                             Width  Meaning
=================================================  =====  ====================
``iss_src0_e1``, ``iss_src1_e1``, ``iss_src2_e1``  128    operand values
``iss_host_e1``                                    64     host data
=================================================  =====  ====================

``rdq_iss`` also drives the engine controls below.

======================  =====  ===================================================
Signal                  Width  Meaning
======================  =====  ===================================================
``iss_host_e2``         64     host data one stage later, for align and engines
``iss_flush``           1      a trap is taken this cycle
``iss_div_cancel``      1      the trap cancels the divide in flight
``iss_trap_enables``    5      trap enables of the control register
``div_ec_valid``        1      (input) early-commit decision of the divide
``div_ec_ok``           1      (input) the divide may commit early
======================  =====  ===================================================

11.3  Unpack, E1 to E2
----------------------

``rdq_unp`` is instantiated once per operand, with the prefixes ``unp0_``,
``unp1_`` and ``unp2_`` in ``rdq_top``. Its ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 6 7 73

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``format_e1``
     - in
     - 3
     - operand format
   * - ``data_e1``
     - in
     - 128
     - operand as held in the register, narrow formats in the low bits
   * - ``sign_e2``
     - out
     - 1
     - sign bit
   * - ``class_e2``
     - out
     - 3
     - operand class (``RDQ_CL_*``)
   * - ``coef_e2``
     - out
     - 136
     - Decimal: 34 BCD digits, digit 0 in bits 3:0. Decimal64 uses digits
       15:0 and decimal32 digits 6:0, with the upper digits 0. NaN: the
       payload digits. Infinity: 0. Binary: significand in bits 112:0
       (binary64 in 52:0) with the hidden bit, which is 0 for subnormals and
       zero. Binary NaN and infinity: fraction as stored, hidden bit 0.
   * - ``exp_e2``
     - out
     - 16
     - Decimal: biased exponent q + bias of every finite value. Binary: biased
       exponent, with subnormals and zero reported as 1, so the value is
       coef x 2^(exp - bias - (p - 1)). NaN and infinity: 0.
   * - ``lzc_e2``
     - out
     - 8
     - Decimal: leading zero digits within the format's P digits (P for
       zero). Binary: leading zero bits within the format's p bits (p for
       zero).
   * - ``nsig_e2``
     - out
     - 113
     - Binary only: significand shifted left by ``lzc_e2``, so bit 112 is set
       for every non-zero finite binary128 value. Binary64 is normalized to
       bit 52.
   * - ``nexp_e2``
     - out
     - 16
     - Binary only: ``exp_e2 - lzc_e2``, two's complement.

11.4  Align, E2 and E3
----------------------

``rdq_aln`` takes the ``unp0_`` and ``unp1_`` bundles and the ``iss_*_e2``
and ``iss_*_e3`` control. The rules below are those of ``ADD`` and ``SUB``.
The outputs serve the other pipeline operations as those are added.

The decimal window has 36 digits at positions 35 to 0, digit *k* in bits
4\ *k* + 3 to 4\ *k*. A decimal coefficient of P digits starts at positions
P + 1 to 2, above the guard digit (position 1) and the round digit
(position 0). The binary window has 144 bits. A binary128 significand starts
with its top bit at 142 and its bottom bit at 30, and bit 143 is left free for
the carry.

X is the operand with the larger exponent (``exp_e2``), and operand 0 on equal
exponents. Y is the other operand.

For decimal alignment, d = qX - qY. X is shifted left by lshift = d when X is
zero, and otherwise by min(d, lzcX), so X never loses a digit. Y is shifted
right by d - lshift digits, and digits that leave position 0 are ORed into
sticky. A shift of 36 or more leaves only sticky. For binary alignment,
d = expX - expY with subnormals as 1, Y is shifted right by d bits into
sticky, and X is not shifted.

The outputs, registered at the end of E3, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 7 69

   * - Signal
     - Width
     - Meaning
   * - ``aln_x_e4``
     - 144
     - aligned magnitude of X
   * - ``aln_y_e4``
     - 144
     - aligned magnitude of Y
   * - ``aln_sticky_e4``
     - 1
     - a non-zero digit or bit of Y fell below position 0
   * - ``aln_sub_e4``
     - 1
     - effective subtraction, from the signs with the sign of src1 inverted
       for ``SUB``
   * - ``aln_sign_e4``
     - 1
     - sign of X, inverted when X is src1 of ``SUB``
   * - ``aln_exp_e4``
     - 16
     - Signed, unbiased exponent of window position 0. Decimal:
       qX - lshift - 2. Binary: expX - bias - 142.
   * - ``aln_pref_e4``
     - 16
     - Signed, unbiased preferred exponent min(qX, qY). For binary it
       carries min(expX, expY) - bias, which the rounder does not use.
   * - ``aln_rsh_e4``
     - 8
     - right shift of Y, saturated at 255, for the case split
   * - ``aln_spec_e4``
     - 1
     - special result: a NaN operand, an infinity operand, or infinity minus
       infinity
   * - ``aln_spec_class_e4``
     - 3
     - ``RDQ_CL_QNAN`` or ``RDQ_CL_INF``
   * - ``aln_spec_sign_e4``
     - 1
     - sign of the special result
   * - ``aln_spec_pay_e4``
     - 136
     - decimal NaN payload digits, 0 for binary
   * - ``aln_spec_flags_e4``
     - 5
     - invalid for a signaling NaN operand or infinity minus infinity

The exact value to be rounded is (-1)^s x (int(X) +/- (int(Y) + sticky x eps))
x B^aln_exp, with 0 < eps < 1 and B the radix. Zero operands take the normal
path, and the rounder applies the exact-zero sign rule.

11.5  Multiplier hand-over into E4
----------------------------------

``rdq_add`` takes the ``aln_*_e4`` bundle, the ``iss_*_e4`` control and the
multiplier bundle below. When ``mul_valid_e4`` is high, the align bundle is
ignored in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 7 63

   * - Signal
     - Width
     - Meaning
   * - ``mul_valid_e4``
     - 1
     - a multiplier result takes E4 in this cycle
   * - ``mul_sum_e4``, ``mul_carry_e4``
     - 144
     - carry-save pair of the window
   * - ``mul_cin_e4``
     - 1
     - carry into position 0 from the resolved bits below the window
   * - ``mul_sticky_e4``
     - 1
     - non-zero bits below the window in the resolved sum, after that carry
   * - ``mul_sign_e4``
     - 1
     - result sign
   * - ``mul_exp_e4``
     - 16
     - exponent of window position 0, as ``aln_exp_e4``
   * - ``mul_pref_e4``
     - 16
     - decimal preferred exponent
   * - ``mul_spec_e4``, ``mul_spec_class_e4``, ``mul_spec_sign_e4``,
       ``mul_spec_pay_e4``, ``mul_spec_flags_e4``
     - as align
     - special result, as the align bundle

The adder places the rounding injection at a position l - 1 that it derives
from the exponents, so a multiplier result must meet three conditions:
``mul_carry_e4`` is zero at and below position l - 1, the product is treated
as an effective addition, and its leading digit or bit lies no higher than
l + P (decimal) or l + 113 (binary). A round position above the window is
clamped and gives a wrong result with no flag, so the multiplier's window
selection must keep l inside it.

11.6  Adder to rounder, E5 to E6
--------------------------------

The compound adder hands the rounder three candidates and the facts needed to
pick one. The round position l is the lower of the two possible positions:
decimal l = 2 for an effective addition and l = 1 for a subtraction with Y
shifted, binary l = 30 for an addition and 29 for a subtraction. It is raised
to the preferred position or to the subnormal position when either is higher.
Decimal128 has no spare window digit above its coefficient, so a carry out of
position 35 becomes a 37th digit that the rounder takes from ``add_cout_e6``
or ``add_cout1_e6``. The bundle, registered at the end of E5, is listed
below.

.. list-table::
   :header-rows: 1
   :widths: 26 7 67

   * - Signal
     - Width
     - Meaning
   * - ``add_h0_e6``
     - 144
     - X' + Y*, where X' is X with the injection constant in its zero low
       digits and Y* is Y with +6 per digit, or ~Y for a subtraction
   * - ``add_h1_e6``
     - 144
     - H0 + 1 at position 0
   * - ``add_hc_e6``
     - 144
     - complement of H0 (nines' or ones' complement), which is Y - X when
       the subtraction had no end-around carry
   * - ``add_cout_e6``
     - 1
     - carry out of H0: the end-around carry of a subtraction, or the 37th
       digit of a decimal addition
   * - ``add_cout1_e6``
     - 1
     - carry out of H1
   * - ``add_cin_e6``
     - 1
     - pick H1 rather than H0 when HC is not selected
   * - ``add_mode_e6``
     - 2
     - injection kind: 0 none or toward zero, 1 half a unit (RNE, RNA),
       2 away from zero
   * - ``add_cextra_e6``
     - 1
     - the candidate holds one unit beyond the exact value plus the constant
       (sticky of the away modes)
   * - ``add_sub_e6``
     - 1
     - effective subtraction
   * - ``add_near_e6``
     - 1
     - binary subtraction with a shift of 0 or 1, the normalizer side of the
       case split
   * - ``add_rpos_e6``
     - 8
     - round position l, the injection having been placed at l - 1
   * - ``add_lmin_e6``
     - 1
     - l is the subnormal position, so tininess applies
   * - ``add_nsh_e6``
     - 8
     - near-path left shift from the leading-zero anticipator, limited by
       the exponent
   * - ``add_ncnt_e6``
     - 8
     - normalize count used for the exponent
   * - ``add_nlim_e6``
     - 1
     - the shift met the exponent limit, or the indicator was zero, so no
       one-position correction follows
   * - ``add_sticky_e6``, ``add_sign_e6``
     - 1
     - sticky below position 0, and the sign of X or of the product
   * - ``add_exp_e6``, ``add_pref_e6``
     - 16
     - exponent of window position 0 and preferred exponent
   * - ``add_spec_e6`` and the other ``add_spec_*_e6``
     - as align
     - the special-result bundle, passed through unchanged

11.7  Round, E7 to E8
---------------------

The ``rdq_rnd`` outputs, registered at the end of E7, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 7 75

   * - Signal
     - Width
     - Meaning
   * - ``rnd_sign_e8``
     - 1
     - result sign
   * - ``rnd_class_e8``
     - 3
     - ``RDQ_CL_ZERO``, ``RDQ_CL_NORM`` (every finite non-zero value,
       subnormals included), ``RDQ_CL_INF`` or ``RDQ_CL_QNAN``
   * - ``rnd_coef_e8``
     - 136
     - Decimal: result coefficient in BCD, at most P digits, or the NaN
       payload. Binary: significand in bits 112:0 with the hidden bit, 0 for
       subnormals.
   * - ``rnd_exp_e8``
     - 16
     - Decimal: biased exponent q + bias, from 0 to qmax + bias. Binary:
       biased exponent field, 0 for subnormals and zero, all ones for
       infinity and NaN.
   * - ``rnd_flags_e8``
     - 5
     - IEEE flags

11.8  Pack, E8
--------------

``rdq_pak`` takes the ``rnd_*_e8`` bundle with ``iss_format_e8`` and
``iss_opcode_e8`` and drives the outputs below combinationally. ``rdq_iss``
selects between them and its own pass-through data (moves, control register)
to form the E8 result.

=================  =====  ==================================================
Signal             Width  Meaning
=================  =====  ==================================================
``pak_data_e8``    128    encoded result, narrow formats in the low bits,
                          upper bits 0
``pak_flags_e8``   5      flags
=================  =====  ==================================================

11.9  Register file
-------------------

The register file ports of ``rdq_rf`` toward ``rdq_iss`` are listed below.
The memory queues behind them are described in sections 8 and 10.2.

=====================================  =====  =====  ==========================
Port                                   Dir    Width  Meaning
=====================================  =====  =====  ==========================
``rf_raddr0`` to ``rf_raddr2``         in     5      read addresses
``rf_rdata0`` to ``rf_rdata2``         out    128    combinational read data
``rf_rpar0`` to ``rf_rpar2``           out    4      parity of the read data
``rf_wen0``                            in     1      commit write enable
``rf_waddr0``                          in     5      commit write address
``rf_wdata0``                          in     128    commit write data
``rf_wpar0``                           in     4      its parity
``rf_wen1``                            in     1      divide engine write enable
``rf_waddr1``                          in     5      divide engine address
``rf_wdata1``                          in     128    divide engine data
``rf_wpar1``                           in     4      its parity
=====================================  =====  =====  ==========================

11.10  Engine start and cancel
------------------------------

Every engine takes its operation from the control line at E2, together with
the three unpack bundles of section 11.3 and the host operand
``iss_host_e2``. An engine starts when ``iss_valid_e2`` is high and the
opcode and format are its own, as listed below. The operation leaves the
control line after E2 and comes back at E4 in its reserved cycle.
``rdq_bmul`` decodes the same start one cycle earlier from ``iss_valid_e1``,
``iss_opcode_e1`` and ``iss_format_e1`` and registers it with the flush
applied, so that the select of its array inputs in E2 comes from a flop.

============  ===============================================  ==========
Engine        Operations                                       Classes
============  ===============================================  ==========
``rdq_bmul``  ``MUL`` and ``FMA`` in B128, ``CVTSF``,           BMUL, FMA,
              ``CVTUF``, ``CVTFS``, ``CVTFU`` in D64 and D128   DCVT
``rdq_dmul``  ``MUL`` and ``FMA`` in D64 and D128              DMUL16,
                                                               DMUL34,
                                                               DFMA16,
                                                               DFMA34
``rdq_div``   ``DIV`` and ``SQRT`` in D64, D128 and B128       DDIV16,
                                                               DDIV34,
                                                               DSQRT16,
                                                               DSQRT34, BDIV
============  ===============================================  ==========

Issue keeps the engines free of structural hazards. ``rdq_bmul`` is started
at most once every 7 cycles, so one operation can be in its array while the
previous one is in its FMA cycles. ``rdq_dmul`` is started again only after
its result has entered E4, and ``rdq_div`` only after its result has left E8.

``iss_flush`` is a one-cycle pulse when a trap is taken. Both multipliers drop
every operation they hold, including one at E2 in that cycle.
``iss_div_cancel`` does the same for the divide engine, but only when the
divide has not committed early. The divide engine also reports its
early-commit decision (``div_ec_valid``, ``div_ec_ok``) in the cycle after
E2, from the operand classes and leading-digit or leading-bit exponents and
the trap enables ``iss_trap_enables``.

Each engine drives a registered hand-over bundle with the fields of
section 11.5 and the prefix ``bmul_``, ``dmul_`` or ``div_``. ``rdq_top`` ORs
the three bundles into the ``mul_*`` inputs of ``rdq_add``. The preferred
exponent of an exact decimal quotient is the lower of Q(s0) - Q(s1) and the
exponent of the quotient's lowest non-zero digit, because ``rdq_add`` rounds
at the preferred position when it lies above the normal one.

11.11  Integer results
----------------------

``CVTFS`` and ``CVTFU`` produce a 64-bit integer for ``retire_host``. The
value reaches E4 as a binary integer whose units bit is window bit 30, so the
injection at bit 29 rounds it to an integer in every attribute. A binary128
source is shifted there by ``rdq_aln``. A decimal source comes from
``rdq_bmul``, which encodes its decimal fraction in bits 29 and 28 (00 for
zero, 01 below one half, 10 for one half, 11 above), and binary injection
rounding of that pair is decimal rounding of the fraction. A NaN, an infinity
or a magnitude of 2^65 or more arrives as a special result. ``rdq_rnd`` and
``rdq_pak`` form the integer, check the signed or unsigned range after
rounding and return the saturation values of the specification with invalid
alone when it is exceeded.

11.12  Other pipeline operations
--------------------------------

Every pipeline operation other than ``ADD`` and ``SUB`` uses the same stage
bundles, with the conventions listed below, so that none adds a cycle or a
select on the adder's or rounder's long paths.

=====================================  =========================================
Operations                             Path
=====================================  =========================================
``CMPQ``, ``CMPS``, ``CLASS``,         The code is formed in E2 and E3 and rides
``SAMEQ``                              the special bundle as a quiet NaN payload.
                                       ``rdq_pak`` puts it in bits 3:0 of the
                                       host result.
``MIN``, ``MAX``, ``CVTW``,            The chosen operand passes as a finite
``CVTSF`` and ``CVTUF`` in B128,       special result, its exponent field
whole B128 ``RINT``                    carried in the preferred exponent, and is
                                       packed canonically.
``RINT``, ``RINTX``, ``SCALEB``,       ``rdq_aln`` places operand 0 against a
``QUANT``, ``CVTN``                    target exponent, and the adder's
                                       injection and the rounder do the rest.
``CVTFS``, ``CVTFU``                   Integer mode, section 11.11.
=====================================  =========================================

Binary128 ``RINT`` of a value with a fraction rounds in place in a mode of
``rdq_rnd`` that relies on the adder adding nothing on the align path.
Narrowing from binary128 shifts the significand right by 60 bits, so the
binary64 units bit lands on window bit 30 where the adder rounds, and keeps
the binary128 exponent offset. The rounder then forms the binary64 exponent
field from the low 11 bits with bit 10 inverted, because the two biases
differ by 15 x 1024. Narrowing from decimal64 uses the decimal128 path with
the decimal32 precision and limits, which the rounder selects from a one-hot
format flop set in E6.

11.13  Memory queues
--------------------

``rdq_iss`` drives the load and store queues of ``rdq_rf`` through the ports
below. A misaligned access never reaches them, because decode traps it.

=========================  =====  ==============================================
Port                       Width  Meaning
=========================  =====  ==============================================
``iss_ld_alloc``           1      a load leaves IS
``iss_ld_index``           4      its completion buffer index
``iss_ld_addr``            64     its address
``iss_ld_size``            2      its size (``RDQ_MSIZE_*``)
``iss_st_alloc``           1      a store leaves IS
``iss_st_addr``            64     its address
``iss_st_size``            2      its size
``iss_st_commit``          1      the oldest uncommitted store commits
``iss_st_data``            128    its data, the low bytes being stored
``iss_st_par``             4      its parity
``iss_flush``              1      trap taken, younger loads and stores discarded
``rf_lq_full``             1      no free load queue entry
``rf_sq_full``             1      no free store queue entry
``ldq_wb_valid``           1      registered response of a live load
``ldq_wb_index``           4      its completion buffer index
``ldq_wb_data``            128    loaded bytes in the low bits, zeros above
``ldq_wb_par``             4      its parity, formed when it is registered
``ldq_wb_error``           1      the response carried ``mrsp_error``
``rf_st_accept``           1      the oldest committed store left the queue,
                                  accepted by the L1 or dropped
``rf_st_error``            1      the oldest committed store failed its data
                                  check, at its drop or while it is offered
=========================  =====  ==============================================

A store's report is pushed into the report queue at commit as a placeholder
and completed by ``rf_st_accept``, so a reported store has reached the L1.
A load whose request is out when a trap is taken keeps its tag until its
response arrives, and that response writes nothing.

12  Radix conversions
=====================

The conversions between the decimal and binary formats (``CVTD32``,
``CVTD64``, ``CVTD128``, ``CVTB64`` and ``CVTB128``) run in ``rdq_bmul`` and
reuse its Booth array. Both directions reduce a finite source to a product
N x 5^j x 2^i with j from -6176 to 6111, which is formed with a rounded power
of five and tested for an exact result before E4 rounds it. Section 13 shows
that the table is wide enough for that test.

12.1  Datapath
--------------

The datapath is split over the submodules below, so that place and route can
run them apart.

=========================  =====================================================
Module                     Contents
=========================  =====================================================
``rdq_bmul_xcv``           start decode, exponents and table index, control
                           counter, special operands, clamps, hand-over fields
``rdq_bmul_xtab``          power-of-five ROM, written by a generator (section
                           13.1)
``rdq_bmul_xsm``           serial multiplier S = F(a) x 5^b, 18 bits a cycle
``rdq_bmul_xd2b``          BCD coefficient to binary, 4 digits a cycle, and the
                           normalize
``rdq_bmul_xcv_prod``      kept product bits, exact-run test, integer of y and
                           the binary window
``rdq_bmul_xcv_dec``       binary to BCD through ``rdq_bmul_xb2d`` (11 bits a
                           cycle), digit placement and the strip of exact
                           results
=========================  =====================================================

A decimal source C x 10^q is converted to a binary integer most significant
group first (value x 10^4 plus the next four digits each cycle), and the
result N is shifted left until bit 112 is set, so j = q. A binary source
already arrives from E1 with its significand M normalized to bit 112. Its
decimal exponent k = floor(e2 log10 2) - P, where e2 is the exponent of the
leading bit and P the destination's digits, is formed in E2 as
(e2 x 20201781) >> 26, which equals the floor for every binary128 exponent,
and j = -k. The integer part of y = x / 10^k then has P + 1 or P + 2 digits.

The index splits j into 64a + b. The ROM returns F(a), 5^(64a) to 256 bits
rounded toward zero, and 5^b exact in 147 bits, both left-aligned with their
exponents. The serial multiplier takes 5^b as its multiplicand and F(a) 18
bits a cycle through the array's Booth recoding, and registers 18 bits of S a
cycle, least significant first. Its output flop keeps the ROM, the serial
multiplier and the array's recoder in separate cycles. The array takes those
18 bits in place of its multiplier operand, with N or M as the multiplicand,
for 23 iterations, so the whole of S (402 or 403 bits) enters it. The product
N x S lies in [2^513, 2^516), and product bits 262 and up are kept. The error
of the rounded table entry lies below bit 260.

12.2  Exact-run test
--------------------

Because F(a) is rounded down, a source whose scaled value lies on a rounding
boundary leaves a run of ones, or of zeros when the table entry is exact,
from just below the destination's round position down to the test floor 248
bits below the leading one. For a binary destination the run starts below
the midpoint bit of the destination precision. For a decimal destination it
is the fraction of y below its integer part. On a match the guard bits and
sticky take the exact pattern, and a run of ones adds one unit at the bottom
of the kept part. Any other pattern gives sticky 1. Section 13.2 shows that
no source off the boundaries leaves such a run.

12.3  Hand-over and exact decimal results
-----------------------------------------

A binary destination gets a window in the convention of the binary128
multiply (section 7), clamped with the destination's limits, with the
binary64 destination at the narrowing placement of section 11.12. A run of
ones is handed over as ``bmul_cin_e4``. A decimal destination gets the
integer of y converted to BCD, placed with its leading digit at P + 1. An
exact decimal result is stripped of trailing zero digits toward exponent 0
before the hand-over, so E4 to E8 never round it and it takes the exponent
closest to 0. ``bmul_pref_e4`` is 0 and gives an exact zero its exponent. A
window exponent below qmin - 35 leaves only sticky. A zero, infinity or NaN
result goes over an empty window at exponent 0, as the multiply's do, and
``rdq_bmul_chk`` asserts both this and that every schedule strobe falls
inside a running conversion. E4 to E8 take the result
format and radix from the opcode, because the control line carries the
source format.

12.4  Schedule and issue
------------------------

Each direction has one schedule for every operand class and format pair.
Cycles are counted from the IS cycle t, and both schedules end in the cycle
before the E4 slot, t + k - 1, which loads the hand-over flops.

================  ==================================  ==================================
Cycle             Binary to decimal (CVBD, k = 42)    Decimal to binary (CVDB, k = 38)
================  ==================================  ==================================
t + 2             exponent and table index            coefficient conversion starts
t + 3             table read                          table read
t + 4             first serial multiplier output      coefficient conversion
t + 5 to t + 27   23 array iterations                 coefficient conversion to t + 10
t + 11                                                normalize
t + 12                                                first serial multiplier output
t + 13 to t + 35                                      23 array iterations
t + 28            run test and increment
t + 29 to t + 39  BCD conversion
t + 36                                                run test and window
t + 37                                                clamps, hand-over flops loaded
t + 40            strip of exact results
t + 41            window, hand-over flops loaded
================  ==================================  ==================================

A conversion holds the binary multiplier from IS to its E4 cycle t + k, so
``rdq_iss_slot`` keeps the multiplier busy for k cycles after it, and waits
for the 7-cycle interval of an earlier BMUL, FMA or DCVT operation. It holds
one completion buffer entry and is never committed early, so at most 15
younger operations complete behind it before issue stalls until it commits.

13  Radix conversion precision
==============================

A conversion between the radixes multiplies the normalized source integer by
a power of five in ``rdq_bmul`` and tests the product bits below the
destination's round position. The power of five is rounded down, so a source
that lies on a rounding boundary leaves a run of zeros or ones in those bits.
A table of W = 256 bits is wide enough that no other source leaves such a run.

13.1  Power-of-five table
-------------------------

5^j is taken as 5^(64a) x 5^b with j = 64a + b, a from -97 to 95 and b from 0
to 63. F(a) is 5^(64a) scaled to W bits and rounded toward zero, so that
5^(64a) = (F + delta) x 2^e with 0 <= delta < 1. Rows a = 0 and a = 1 are exact.
5^b is exact, because 5^63 < 2^147. ``rdq_bmul_xtab`` is a combinational ROM
with the ports below. It is written by ``rtl/gen/rdq_xcv_tables.py``
(``make xcv-tables``), and ``make lint`` fails when the committed file
differs from a new run or from the definition of F and 5^b.

==================  =====  ====  ===========================================
Port                Dir    Bits  Meaning
==================  =====  ====  ===========================================
``xtab_row``        in     8     a + 97, rows above 192 return zero
``xtab_pow``        in     6     b
``xtab_f``          out    256   F(a), bit 255 set
``xtab_f_exp``      out    16    e, signed
``xtab_p``          out    147   5^b shifted left until bit 146 is set
``xtab_p_shift``    out    8     the shift, 5^b = ``xtab_p`` x 2^-shift
==================  =====  ====  ===========================================

13.2  Product error
-------------------

The source integer N has bit 112 set, F bit 255 and the aligned 5^b bit 146.
S = F x 5^b therefore has 402 or 403 bits and enters the multiplier whole in
23 iterations of 18 bits, and N x S lies in [2^513, 2^516). The multiplier
resolves the low product bits as they leave the accumulator (section 7), so F
is the only source of error. The exact scaled source is
P = N x (F + delta) x 5^b and the product is P' = N x S, which gives

* 0 <= P - P' = N x delta x 5^b < 2^113 x 2^147 = 2^260,
* (P - P') / P = delta / (F + delta) < 2^-255 = 2^-(W-1).

The exact-run test reads P' from the bit below the round position down to the
test floor, W - 8 = 248 bits below the leading one of P' at bit L (513, 514
or 515). The 265 to 267 bits below the floor are ignored, and the whole error
lies at least 5 bits below the floor. The grid of a conversion is the set of
its rounding boundaries. For a binary destination these are its values and
midpoints at the normal precision, the multiples of 2^(E-p) in the binade
[2^E, 2^(E+1)). Subnormal round positions are a subset of them. For a decimal
destination the grid is the integers of y = x / 10^k, where
k = floor(e2 log10 2) - P and e2 is the exponent of the source's leading bit.
The bound B of a pair is the smallest non-zero distance of any of its sources
to the grid, relative to the source.

* A source on the grid gives P' = P - d with 0 <= d < 2^(L-253). The tested
  bits are then all ones, or all zeros when d = 0 (rows a = 0 and a = 1).
* A source off the grid is at least B x P away from it, so P' is at least
  P x (B - 2^-(W-1)) away. For B >= 2^-(W-9) this exceeds 2^(L-248), so the
  tested bits hold no run. P' also lies between the same two grid points as
  P, and its guard bits are correct with sticky 1.

The table is therefore wide enough when every pair has B >= 2^-(W-9), which
is 2^-247 for W = 256 and leaves 8 bits of margin over the product error. The
argument needs the product to be exact down to the test floor. Product bits
dropped without their carry would add to the error and must stay below the
floor as well.

13.3  Worst cases
-----------------

``rtl/gen/rdq_xcv_search.py`` (``make xcv-search``, outside CI, 325 s on two
processes) bounds B for the twelve pairs, for every source exponent and every
binade of the destination. The sources of one exponent and binade are an
interval of integers C, and their scaled value C x u / v is compared with the
integers. The smallest non-zero residue of C x u modulo v over the interval
comes from a Euclid descent that follows the first term after each wrap. It is
exact for moduli up to 2^640. A larger modulus exceeds every C, so no source
of the interval lies on the grid, and u / v is cut to 640 fraction bits with
the cut error taken off the bound. The distance is divided by the largest
scaled value of the interval. Before the search the script compares itself
with exhaustive enumeration on a 3-digit decimal and a 7-bit binary format
and the reverse on a 10-bit binary and a 2-digit decimal format. After it,
the closest source of every listed interval is checked with MPFR, and every
directed case is decoded by the reference model and checked again with exact
fractions. The results are kept in ``rtl/gen/xcv_search.txt``.

The bounds in the destination's range are listed below. For a binary
destination these are the binades from emin - p to emax, and for a decimal
destination the source binades that reach from half the smallest subnormal to
10^(emax+1). The margin is 255 bits less the bound's exponent, and W needed
is the smallest width with 8 bits of margin.

==============  ===========  ======  ========
Pair            Bound        Margin  W needed
==============  ===========  ======  ========
D32 to B64      2^-83.77     171.23  93
D32 to B128     2^-142.86    112.14  152
D64 to B64      2^-115.01    139.99  125
D64 to B128     2^-175.40    79.60   185
D128 to B64     2^-174.03    80.97   184
D128 to B128    2^-240.65    14.35   250
B64 to D32      2^-86.62     168.38  96
B64 to D64      2^-118.77    136.23  128
B64 to D128     2^-180.44    74.56   190
B128 to D32     2^-146.25    108.75  156
B128 to D64     2^-180.15    74.85   190
B128 to D128    2^-241.48    13.52   251
==============  ===========  ======  ========

Every pair holds at W = 256, with the smallest margin 13.52 bits for B128 to
D128. The binades outside the range, where a result overflows or lies below
half the smallest subnormal, were searched as well. They lower the bounds of
four pairs, B128 to D64 to 2^-186.15 at the lowest, and every one still
holds. The search takes k from the exact
floor(e2 log10 2), which equals (e2 x 20201781) >> 26 for every binary128
exponent.

13.4  Exact and midpoint sources
--------------------------------

A distance is zero only for j from -48 to 50, where j = q for a decimal source
and j = -k for a binary one, and the search finds no zero outside these
exponents. A decimal source C x 10^q lies on the grid when 5^-q divides C
(for q < 0) and its value O x 2^z, with O odd, has O < 2^(p+1). Its result is
exact for O < 2^p and a midpoint otherwise. A binary source lies on the grid
when y is an integer. Its decimal result is exact when the digits of y below
the top P are zero, and a midpoint when they are 5 or 50. The exponents j
with such sources in the destination's range are listed below.

==============  ==============  ==============  ==============
Pair            Zero distance   Exact result    Midpoint
==============  ==============  ==============  ==============
D32 to B64      -10 to 23       -10 to 22       13 to 23
D32 to B128     -10 to 49       -10 to 48       39 to 49
D64 to B64      -22 to 23       -22 to 22       0 to 23
D64 to B128     -22 to 49       -22 to 48       26 to 49
D128 to B64     -48 to 23       -48 to 22       -25 to 23
D128 to B128    -48 to 49       -48 to 48       1 to 49
B64 to D32      -22 to 11       -21 to 11       -12 to 11
B64 to D64      -22 to 24       -21 to 23       1 to 24
B64 to D128     -22 to 50       -21 to 49       27 to 50
B128 to D32     -48 to 11       -47 to 11       -38 to 11
B128 to D64     -48 to 24       -47 to 23       -25 to 24
B128 to D128    -48 to 50       -47 to 49       1 to 50
==============  ==============  ==============  ==============

A binary source on the grid can also have a decimal result that is neither
exact nor a midpoint, when the dropped digits of y are other than 0, 5 or 50.
The table in ``rtl/gen/xcv_search.txt`` lists the binades of every j and one
exact and one midpoint source for each.

13.5  Directed cases
--------------------

The search writes two case files into ``dv/tests/cases``. ``xcv_hard.txt``
holds the 24 closest sources in range of each pair, one per coefficient, and
the 4 closest outside the range where the pair has such binades.
``xcv_exact.txt`` holds, for each pair and each j of section 13.4, one source
with an exact result and one midpoint source, with a normal result where one
exists. Each line holds the source format, the destination format, the source
encoding in hexadecimal and a note, which starts with ``hard``, ``outside``,
``exact`` or ``midpoint``. Every case is meant to run under each of the five rounding
attributes and with either sign.
