.. ============================================================================
.. interface.rst : Rochava-DFPU port and programming specification
.. ============================================================================

====================================
Rochava-DFPU Interface Specification
====================================

1  Design
=========

Rochava-DFPU is a floating-point coprocessor for IEEE 754-2008 decimal64 and
decimal128 in densely packed decimal (DPD) encoding and for binary128. One
instance is attached to each core through the coprocessor port described here.
It holds 32 registers of 128 bits and a control register, and it reaches the
core's L1 data cache through a tagged memory port.

The host offers operations in program order on the issue port. The block
executes them out of order across its pipeline, multipliers, divide engine and
memory port, and it reports every operation in program order on the retire
port. Each report carries the operation's IEEE flags and, where the operation
produces one, a 64-bit host result. An operation whose flags meet an enabled
trap is reported as a trap, writes nothing, and every younger operation is
discarded, so traps are precise.

Every arithmetic operation has one fixed latency per latency class, whatever
its operand values (section 13). The block runs on one clock and has one
reset. The encodings in this document are those of ``rtl/include/rdq_defs.vh``
and of the software header ``sw/rdq_regs.h``.

2  Ports
========

2.1  Port list
--------------

The ports of ``rdq_top`` are listed below. Directions are seen from the block.

.. list-table::
   :header-rows: 1
   :widths: 18 6 7 69

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 425 MHz. It is the only clock.
   * - ``rst_n``
     - in
     - 1
     - Reset, active low. Assertion is asynchronous and release is
       synchronized inside the block (section 6).
   * - ``issue_valid``
     - in
     - 1
     - The host offers an operation.
   * - ``issue_ready``
     - out
     - 1
     - The block can accept an operation.
   * - ``issue_opcode``
     - in
     - 6
     - Operation (section 10.1).
   * - ``issue_format``
     - in
     - 3
     - Format (section 10.2).
   * - ``issue_rm``
     - in
     - 3
     - Rounding attribute (section 10.3).
   * - ``issue_src0``
     - in
     - 5
     - First source register.
   * - ``issue_src1``
     - in
     - 5
     - Second source register.
   * - ``issue_src2``
     - in
     - 5
     - Third source register (FMA addend).
   * - ``issue_dst``
     - in
     - 5
     - Destination register.
   * - ``issue_tag``
     - in
     - 8
     - Host tag, returned in the report and not interpreted. Tags may repeat.
   * - ``issue_host``
     - in
     - 64
     - Host data: memory address, move data, integer source, scaleB count or
       control register value.
   * - ``retire_valid``
     - out
     - 1
     - A report is offered.
   * - ``retire_ready``
     - in
     - 1
     - The host accepts the report.
   * - ``retire_tag``
     - out
     - 8
     - Tag of the reported operation.
   * - ``retire_flags``
     - out
     - 5
     - IEEE flags raised by the operation (section 10.4).
   * - ``retire_trap``
     - out
     - 1
     - The operation trapped.
   * - ``retire_cause``
     - out
     - 4
     - Trap cause (section 10.5), 0 when ``retire_trap`` is low.
   * - ``retire_host``
     - out
     - 64
     - Host result of the operation, 0 for operations without one and in a
       trap report.
   * - ``trap_ack``
     - in
     - 1
     - The host acknowledges a trap and releases issue.
   * - ``mreq_valid``
     - out
     - 1
     - A memory request is offered.
   * - ``mreq_ready``
     - in
     - 1
     - The L1 accepts the request.
   * - ``mreq_write``
     - out
     - 1
     - 1 for a store, 0 for a load.
   * - ``mreq_size``
     - out
     - 2
     - Access size (section 7.1).
   * - ``mreq_addr``
     - out
     - 64
     - Byte address, a multiple of the access size.
   * - ``mreq_tag``
     - out
     - 3
     - Load tag (0 to 7). It is 0 for a store.
   * - ``mreq_wdata``
     - out
     - 128
     - Store data, low-aligned (section 7.1).
   * - ``mrsp_valid``
     - in
     - 1
     - A load response is delivered. There is no ready.
   * - ``mrsp_tag``
     - in
     - 3
     - Tag of the load being answered.
   * - ``mrsp_data``
     - in
     - 128
     - Load data, low-aligned like ``mreq_wdata``.
   * - ``mrsp_error``
     - in
     - 1
     - The load failed. The data is ignored and the load traps.

2.2  Port timing
----------------

Every input is sampled at the rising edge of ``clk``. No output depends
combinationally on an input. ``issue_ready``, ``mreq_valid``, ``retire_valid``
and the ``retire_*`` fields are flops. A transfer on a valid/ready pair takes
place at a rising edge at which both are high, and a cycle in this document is
the clock period that ends at such an edge.

The core is expected to launch every input from a flop and to capture every
output in a flop. The budget outside the block is given below as a delay from
the rising edge at the block boundary, in the 2.353 ns period. ``rst_n`` is not
timed, because it enters the reset synchronizer.

=====================  ==================  ==================
Ports                  Maximum delay       Minimum delay
=====================  ==================  ==================
Inputs except rst_n    0.94 ns (40 %)      0.12 ns (5 %)
Outputs                0.94 ns (40 %)      0.12 ns (5 %)
=====================  ==================  ==================

3  Issue protocol
=================

An operation is transferred in a cycle in which ``issue_valid`` and
``issue_ready`` are both high. Its fields are sampled only in that cycle and
are ignored in every other cycle. Operations are taken to be in program order,
the order of their transfers. The host may raise or drop ``issue_valid`` and
change the fields at any time while no transfer takes place.

Accepted operations enter a two-entry issue queue. The oldest operation in the
queue is in the issue stage (IS), so an operation transferred in cycle *c* can
be in IS in cycle *c* + 1 at the earliest. ``issue_ready`` is a flop. It is
high in cycle *c* + 1 when the queue holds fewer than two operations at the
end of cycle *c*, unless one of these holds:

* the block is in reset, or in the first cycle after the internal reset ends
  (section 6),
* a trap is outstanding (section 5.3).

A queue entry freed in cycle *c* therefore lets ``issue_ready`` rise in cycle
*c* + 1, and a stream of independent operations is accepted at one per cycle.

The operation in IS issues when its sources are available and no structural
stall applies (section 13.2). Register fields that an operation does not use
(section 11.1) create no dependency. Every transferred operation that is not
discarded by a trap or lost at reset produces exactly one report.

4  Retire protocol
==================

Reports leave in program order through a report queue and a report register
behind it, which drives the retire port. ``retire_valid`` and every
``retire_*`` field are flops. The block offers the report in the register by
raising ``retire_valid``, and it holds ``retire_valid`` and every field stable
until a cycle in which ``retire_ready`` is high. The host may hold
``retire_ready`` low for any number of cycles. The queue and the register
hold 64 reports together, and commit stops while all 64 places are taken,
which in turn stops issue once the completion buffer is full. Nothing is lost
by backpressure on either port.

The report fields are defined below.

====================  ========================================================
Field                 Content
====================  ========================================================
``retire_tag``        ``issue_tag`` of the operation
``retire_flags``      IEEE flags raised by this operation alone
``retire_trap``       1 for a trap report
``retire_cause``      trap cause, 0 without a trap
``retire_host``       host result (section 11.1), the error mask of a ``CHK`` or
                      ``PAR`` trap (section 16), otherwise 0
====================  ========================================================

A report is complete in the cycle in which its operation commits, and a trap
report in the cycle in which its trap is taken (section 5.2), with two
exceptions. The report of a store is complete in the cycle in which the L1
accepts the store's request (section 7.3). The report of a divide or square
root that committed early is complete in the cycle in which its result leaves
the divide engine, the cycle of its ``obs_dwb_fire`` (section 13.3).

An operation that does not commit early commits, or takes its trap, in the
first cycle after its completion buffer entry is written in which it is at
the head and fewer than 64 reports wait, one operation a cycle, early
commits included. A report counts as waiting until the end of the cycle of
its transfer, and an ``RDCR`` also waits as section 8 states. An illegal
operation's entry counts as written when it leaves IS, and a load's in the
cycle after its response arrives.

Let report *k* be complete in cycle *c*\ :sub:`k`, and let the report before
it be transferred in cycle *t*\ :sub:`k-1`. Report *k* is offered from cycle
max(*c*\ :sub:`k` + 2, *t*\ :sub:`k-1` + 1) until the cycle of its transfer.
For the first report after reset the second term is left out. A report is
therefore offered two cycles after it is complete at the earliest, and
reports that are complete leave at one per cycle while ``retire_ready`` is
high. Because the order never changes, a
store or early-committed divide whose report is not yet complete holds back
every younger report.

5  Traps
========

5.1  Trap condition and cause
-----------------------------

An operation traps when its flags and the trap enables of the control register
have a bit in common. Illegal operations (section 10.6), loads that receive
``mrsp_error`` and operations with a detected hardware error (section 16) trap
whatever the enables are. The cause is chosen in the order of priority below,
from the enabled flags the operation raised.

========  ================  ==============================================
Priority  Cause             Condition
========  ================  ==============================================
0         ``PAR``           operand or entry parity error (section 16.2)
0         ``CHK``           failed residue check (section 16.3), when no
                            parity error was found
1         ``ILL``           illegal operation
1         ``LDERR``         load response with ``mrsp_error`` set
2         ``NV``            invalid operation raised and enabled
3         ``DZ``            division by zero raised and enabled
4         ``OF``            overflow raised and enabled
5         ``UF``            underflow raised and enabled
6         ``NX``            inexact raised and enabled
========  ================  ==============================================

An operation is illegal or a load error, never both. The underflow trap is
taken only when the underflow flag is raised, that is for a tiny and inexact
result (section 12.2). An exact tiny result raises no flag and cannot trap.

5.2  Trap report and discard
----------------------------

A trap is taken when the trapping operation is at the head of the completion
buffer and fewer than 64 reports wait in the report queue and the report
register. While all 64 places are taken, the trapping operation waits at the
head as a commit would. In the cycle the trap is taken the following happens:

* the trapping operation writes no register, no store and no sticky flag,
* its report is pushed with ``retire_trap`` set, the cause, and the flags it
  raised (0 for ``ILL``, ``LDERR``, ``CHK`` and ``PAR``), with ``retire_host``
  0 (the error mask for ``CHK`` and ``PAR``),
* every younger operation is discarded, including one transferred on the
  issue port in the same cycle, so none of them writes a register, sends a
  store, changes a sticky flag or produces a report,
* a younger load that has not been offered is dropped, one that is being
  offered is still sent, and every outstanding load is marked discarded, so
  its response is dropped when it arrives,
* a divide or square root in the divide engine that has not committed early is
  cancelled and writes nothing.

Every operation older than the trapping one has committed at that point and
is reported before it. This includes a divide or square root that committed
early and is still running. It finishes, writes its register and is reported
ahead of the trap report. The trap report is therefore the last report before
the acknowledge, unless such a divide, or a committed store, raises a deferred
error (section 16.5).

5.3  Acknowledge
----------------

A trap is outstanding from the cycle after it is taken until ``trap_ack`` is
sampled high. While a trap is outstanding, ``issue_ready`` is low. When
``trap_ack`` is sampled high at the end of cycle *a*, ``issue_ready`` is high
again in cycle *a* + 1. ``trap_ack`` is ignored while no trap is outstanding
and during reset.

The host acknowledges after it has received the trap report. An acknowledge
that arrives earlier is honoured as well, and the reports of operations issued
after it still follow the trap report. The operations transferred after the
trapping one up to the cycle in which the trap is taken are discarded. A host
that acknowledges before it has received the trap report cannot see that
cycle, so it tells them apart by unique tags.

6  Reset
========

Asserting ``rst_n`` low resets the block at once. ``rst_n`` must stay low for
at least two rising edges of ``clk``. Its release is synchronized by two flops,
so the internal reset ends at the second rising edge at which ``rst_n`` is
sampled high. ``issue_ready`` stays low in the cycle after that edge and can
first be high in the cycle after the third such edge.

The state after reset is given below.

==============================  ==============================================
State                           Value after reset
==============================  ==============================================
Registers r0 to r31             all bits 0
Control register                0 (no trap enables, no sticky flags, RNE)
Queues and completion buffer    empty, no load outstanding, no trap outstanding
``issue_ready``                 0
``retire_valid``                0
``mreq_valid``                  0
==============================  ==============================================

While the block is in reset it ignores ``issue_valid``, ``retire_ready``,
``trap_ack`` and ``mrsp_valid``. An offered report or memory request is
withdrawn when reset is asserted.

Everything in flight is lost: operations in the issue queue, the pipeline, the
multipliers and the divide engine, including a divide that committed early,
reports that have not been transferred, and stores that the L1 has not
accepted. Because a store is reported only after the L1 has accepted it, every
store that was reported has reached the L1 before the reset.

The block and the L1 form one reset domain, so the L1 must be reset with the
block and must not answer, after the reset, any request it accepted before it.
A response whose tag is not an outstanding load is ignored in any case.

7  Memory port
==============

7.1  Requests and responses
---------------------------

The memory port carries loads and stores of 4, 8 and 16 bytes in
little-endian byte order. The access size follows the format of the load or
store.

=========  ============  =========================  ===========================
``size``   Bytes         Formats                    Data bits used
=========  ============  =========================  ===========================
0          4             D32                        31:0
1          8             D64, B64                   63:0
2          16            D128, B128                 127:0
3          reserved      never sent
=========  ============  =========================  ===========================

The byte at address *A* + *i* of an access at address *A* is carried in data
bits 8\ *i* + 7 to 8\ *i*, in ``mreq_wdata`` and in ``mrsp_data``. Store data
bytes above the access size are 0, and load data bytes above the access size
are ignored. A load writes its destination with the loaded bytes in the low
bits and clears the bits above them. ``mreq_addr`` is always a multiple of the
access size, because a misaligned load or store is illegal and sends no
request (section 10.6).

A request is offered with ``mreq_valid`` and is held, with its fields stable,
until the L1 raises ``mreq_ready``. A request is never withdrawn, except at
reset. The L1 may hold ``mreq_ready`` low for any number of cycles.

At most eight loads are outstanding, and the tags of outstanding loads are
distinct. A load is outstanding from the cycle its request is accepted until
the cycle its response arrives. The L1 returns exactly one response per
accepted load, at the earliest in the cycle after it accepted the request, in
any order, with ``mrsp_tag`` equal to the request's tag. Only one response
arrives per cycle. The block always accepts a response. A response whose tag
is not an outstanding load is ignored. A load keeps its tag until its
response has arrived, also when it has been discarded by a trap.

A load whose response has ``mrsp_error`` set traps with cause ``LDERR`` when
it reaches the head of the completion buffer, unless it was discarded. The
port has no store error and no store response.

7.2  Early loads
----------------

A load sends its request as soon as no older store with an overlapping byte
range is waiting to be sent. It can therefore be sent before older operations
have retired, and it is discarded when one of them traps. Memory read through
this port must have no side effects.

7.3  Ordering and store reporting
---------------------------------

Stores are sent only after they commit, in program order. A committed store
that is waiting is sent ahead of any waiting load. A store is reported only
after the L1 has accepted its request, so a reported store is ordered before
every later access of the core.

The L1 must perform requests whose byte ranges overlap in the order in which
it accepted them. Requests that do not overlap may be performed in any order.
The block sends overlapping requests in program order, so every load returns
the bytes of the youngest older store to those bytes.

8  Control register
===================

The control register holds the trap enables, the sticky flags and the dynamic
rounding mode. It is read with ``RDCR`` and written with ``WRCR`` as a 64-bit
value on the host data. Its fields are listed below. Flags and enables use the
bit order of section 10.4.

=======  ==================  =======  =========================================
Bits     Field               Reset    Description
=======  ==================  =======  =========================================
4:0      trap enables        0        bit set: that flag traps
7:5      reserved            0        reads 0, writes ignored
12:8     sticky flags        0        OR of the flags of committed operations
15:13    reserved            0        reads 0, writes ignored
18:16    rounding mode       0        used by operations with ``rm`` = 7
63:19    reserved            0        reads 0, writes ignored
=======  ==================  =======  =========================================

The flags of every operation that commits without a trap are ORed into the
sticky flags, those of an early-committed divide when it finishes. A trapping
operation does not change them.

``WRCR`` writes all three fields at its commit. A value whose rounding mode
field is 5, 6 or 7 is illegal, and the operation traps with cause ``ILL`` and
writes nothing. ``WRCR`` issues only when the completion buffer is empty and
the divide engine is idle, and no later operation issues until it has
committed. Every operation therefore sees the control register as left by the
last older ``WRCR``.

``RDCR`` returns the register in ``retire_host``. It commits only when no
early-committed divide is still running, so its sticky flags hold the flags of
every older operation.

An operation with ``rm`` = 7 uses the rounding mode of the control register.

9  Registers and host moves
===========================

The 32 registers are 128 bits wide. A value is held in the low bits of a
register, as listed below.

==================  ============  ============================================
Value               Bits          Upper bits
==================  ============  ============================================
decimal128          127:0
binary128           127:0
decimal64           63:0          cleared by a write, ignored by a read
binary64            63:0          cleared by a write, ignored by a read
decimal32           31:0          cleared by a write, ignored by a read
==================  ============  ============================================

Register bits 7:0 hold the byte at the lowest memory address, as in the host
core. The sign of a value is its top bit (bit 127, 63 or 31).

The host builds a 128-bit value with two half moves. ``MVHL`` writes bits 63:0
and ``MVHH`` bits 127:64 of the destination, and both read the destination as
a source and keep its other half. ``MVRL`` and ``MVRH`` return bits 63:0 and
127:64 of a register in ``retire_host``.

10  Encodings
=============

10.1  Opcodes
-------------

The opcodes are listed below. Every value not in the table is illegal.

=====  ==========  =====  ==========  =====  ===========  =====  ========
Value  Name        Value  Name        Value  Name         Value  Name
=====  ==========  =====  ==========  =====  ===========  =====  ========
0x00   ``ADD``     0x08   ``RINT``    0x10   ``MUL``      0x20   ``MVHL``
0x01   ``SUB``     0x09   ``RINTX``   0x11   ``FMA``      0x21   ``MVHH``
0x02   ``CMPQ``    0x0A   ``SCALEB``  0x12   ``DIV``      0x22   ``MVRL``
0x03   ``CMPS``    0x0B   ``LOGB``    0x13   ``SQRT``     0x23   ``MVRH``
0x04   ``MIN``     0x0C   ``CLASS``   0x14   ``CVTD32``   0x28   ``LD``
0x05   ``MAX``     0x0D   ``NEG``     0x15   ``CVTD64``   0x29   ``ST``
0x06   ``QUANT``   0x0E   ``ABS``     0x16   ``CVTD128``  0x30   ``RDCR``
0x07   ``SAMEQ``   0x0F   ``CPSGN``   0x18   ``CVTW``     0x31   ``WRCR``
\                                     0x19   ``CVTN``
\                                     0x1A   ``CVTSF``
\                                     0x1B   ``CVTUF``
\                                     0x1C   ``CVTFS``
\                                     0x1D   ``CVTFU``
\                                     0x1E   ``CVTB64``
\                                     0x1F   ``CVTB128``
=====  ==========  =====  ==========  =====  ===========  =====  ========

10.2  Formats
-------------

The format codes are listed below. Codes 5 to 7 are illegal for every
operation that uses the format.

=====  ========  ==============================================
Code   Name      Format
=====  ========  ==============================================
0      ``D32``   decimal32, DPD (conversions, loads, stores)
1      ``D64``   decimal64, DPD
2      ``D128``  decimal128, DPD
3      ``B64``   binary64 (conversions, loads, stores)
4      ``B128``  binary128
=====  ========  ==============================================

10.3  Rounding attributes
-------------------------

The rounding attributes are listed below. Codes 5 and 6 are illegal for every
operation, also for those that do not round.

=====  ========  ===============================================
Code   Name      Rounding
=====  ========  ===============================================
0      ``RNE``   to nearest, ties to even
1      ``RTZ``   toward zero
2      ``RUP``   toward positive infinity
3      ``RDN``   toward negative infinity
4      ``RNA``   to nearest, ties away from zero
7      ``DYN``   the mode in the control register
=====  ========  ===============================================

10.4  Flags
-----------

The five IEEE flags share one bit order in ``retire_flags``, in the trap
enables and in the sticky flags.

=====  ========  ============================
Bit    Name      Exception
=====  ========  ============================
0      ``NX``    inexact
1      ``UF``    underflow
2      ``OF``    overflow
3      ``DZ``    division by zero
4      ``NV``    invalid operation
=====  ========  ============================

10.5  Trap causes
-----------------

The trap causes in ``retire_cause`` are listed below.

=====  ==========  ==========================================
Code   Name        Cause
=====  ==========  ==========================================
0      ``NONE``    no trap
1      ``NV``      invalid operation
2      ``DZ``      division by zero
3      ``OF``      overflow
4      ``UF``      underflow
5      ``NX``      inexact
6      ``ILL``     illegal operation
7      ``LDERR``   load error
8      ``CHK``     failed residue check or store data error
9      ``PAR``     operand or entry parity error
=====  ==========  ==========================================

Codes 10 to 15 are never reported.

10.6  Illegal operations
------------------------

An operation is illegal in each of these cases:

* its opcode is not in section 10.1,
* its format is not listed for its opcode in section 11.1,
* its rounding attribute is 5 or 6,
* it is ``LD`` or ``ST`` and ``issue_host`` is not a multiple of the access
  size,
* it is ``WRCR`` and bits 18:16 of ``issue_host`` are 5, 6 or 7.

The format is ignored by moves, ``RDCR`` and ``WRCR``. An illegal operation
is issued and takes a completion buffer entry like any other. It reads no
register, writes nothing, sends no memory request and traps with cause
``ILL`` and flags 0 when it reaches the head of the completion buffer.

11  Operations
==============

11.1  Operation table
---------------------

The operations are listed below. Sources ``s0``, ``s1`` and ``s2`` are the
registers named by ``issue_src0`` to ``issue_src2``, ``d`` is
``issue_dst``, and ``h`` is ``issue_host``. A result goes to the register
``d`` or, marked *host*, to ``retire_host``. The latency classes are defined in
section 13.1. The formats of conversions name the source (``CVTW``, ``CVTN``,
``CVTFS``, ``CVTFU`` and the five conversions between the radixes) or the
destination (``CVTSF``, ``CVTUF``). The conversions between the radixes name
their destination in the opcode.

.. list-table::
   :header-rows: 1
   :widths: 7 8 14 10 29 14 18

   * - Opcode
     - Name
     - Formats
     - Reads
     - Result
     - Flags
     - Class
   * - 0x00
     - ``ADD``
     - D64 D128 B128
     - s0 s1
     - d = s0 + s1
     - NV OF UF NX
     - PIPE
   * - 0x01
     - ``SUB``
     - D64 D128 B128
     - s0 s1
     - d = s0 - s1
     - NV OF UF NX
     - PIPE
   * - 0x02
     - ``CMPQ``
     - D64 D128 B128
     - s0 s1
     - host = quiet compare code of s0 with s1
     - NV (sNaN)
     - PIPE
   * - 0x03
     - ``CMPS``
     - D64 D128 B128
     - s0 s1
     - host = signaling compare code
     - NV (any NaN)
     - PIPE
   * - 0x04
     - ``MIN``
     - D64 D128 B128
     - s0 s1
     - d = minNum(s0, s1), section 11.5
     - NV (sNaN)
     - PIPE
   * - 0x05
     - ``MAX``
     - D64 D128 B128
     - s0 s1
     - d = maxNum(s0, s1), section 11.5
     - NV (sNaN)
     - PIPE
   * - 0x06
     - ``QUANT``
     - D64 D128
     - s0 s1
     - d = quantize(s0, s1)
     - NV NX
     - PIPE
   * - 0x07
     - ``SAMEQ``
     - D64 D128
     - s0 s1
     - host = sameQuantum(s0, s1)
     - none
     - PIPE
   * - 0x08
     - ``RINT``
     - D64 D128 B128
     - s0
     - d = roundToIntegral(s0) by the rounding attribute
     - NV (sNaN)
     - PIPE
   * - 0x09
     - ``RINTX``
     - D64 D128 B128
     - s0
     - d = roundToIntegralExact(s0)
     - NV NX
     - PIPE
   * - 0x0A
     - ``SCALEB``
     - D64 D128
     - s0 h
     - d = s0 x 10^h, section 11.4
     - NV OF UF NX
     - PIPE
   * - 0x0B
     - ``LOGB``
     - D64 D128
     - s0
     - d = logB(s0), section 11.4
     - NV DZ
     - PIPE
   * - 0x0C
     - ``CLASS``
     - D64 D128 B128
     - s0
     - host = class code
     - none
     - PIPE
   * - 0x0D
     - ``NEG``
     - D64 D128 B128
     - s0
     - d = s0 with its sign bit inverted
     - none
     - PIPE
   * - 0x0E
     - ``ABS``
     - D64 D128 B128
     - s0
     - d = s0 with its sign bit cleared
     - none
     - PIPE
   * - 0x0F
     - ``CPSGN``
     - D64 D128 B128
     - s0 s1
     - d = s0 with the sign bit of s1
     - none
     - PIPE
   * - 0x10
     - ``MUL``
     - D64 D128 B128
     - s0 s1
     - d = s0 x s1
     - NV OF UF NX
     - DMUL16, DMUL34, BMUL
   * - 0x11
     - ``FMA``
     - D64 D128 B128
     - s0 s1 s2
     - d = s0 x s1 + s2, rounded once, section 11.8
     - NV OF UF NX
     - DFMA16, DFMA34, FMA
   * - 0x12
     - ``DIV``
     - D64 D128 B128
     - s0 s1
     - d = s0 / s1
     - NV DZ OF UF NX
     - DDIV16, DDIV34, BDIV
   * - 0x13
     - ``SQRT``
     - D64 D128 B128
     - s0
     - d = squareRoot(s0), section 11.8
     - NV NX
     - DSQRT16, DSQRT34, BDIV
   * - 0x14
     - ``CVTD32``
     - B64 B128
     - s0
     - d = s0 converted to D32, section 11.7
     - NV OF UF NX
     - CVBD
   * - 0x15
     - ``CVTD64``
     - B64 B128
     - s0
     - d = s0 converted to D64, section 11.7
     - NV OF UF NX
     - CVBD
   * - 0x16
     - ``CVTD128``
     - B64 B128
     - s0
     - d = s0 converted to D128, section 11.7
     - NV NX
     - CVBD
   * - 0x18
     - ``CVTW``
     - D32 D64 B64
     - s0
     - d = s0 widened to D64, D128 or B128
     - NV (sNaN)
     - PIPE
   * - 0x19
     - ``CVTN``
     - D64 D128 B128
     - s0
     - d = s0 narrowed to D32, D64 or B64 and rounded
     - NV OF UF NX
     - PIPE
   * - 0x1A
     - ``CVTSF``
     - D64 D128 B128
     - h
     - d = signed 64-bit integer h, rounded
     - NX
     - DCVT (decimal), PIPE (B128)
   * - 0x1B
     - ``CVTUF``
     - D64 D128 B128
     - h
     - d = unsigned 64-bit integer h, rounded
     - NX
     - DCVT (decimal), PIPE (B128)
   * - 0x1C
     - ``CVTFS``
     - D64 D128 B128
     - s0
     - host = s0 rounded to a signed 64-bit integer, section 11.3
     - NV NX
     - DCVT (decimal), PIPE (B128)
   * - 0x1D
     - ``CVTFU``
     - D64 D128 B128
     - s0
     - host = s0 rounded to an unsigned 64-bit integer, section 11.3
     - NV NX
     - DCVT (decimal), PIPE (B128)
   * - 0x1E
     - ``CVTB64``
     - D32 D64 D128
     - s0
     - d = s0 converted to B64, section 11.7
     - NV OF UF NX
     - CVDB
   * - 0x1F
     - ``CVTB128``
     - D32 D64 D128
     - s0
     - d = s0 converted to B128, section 11.7
     - NV OF UF NX
     - CVDB
   * - 0x20
     - ``MVHL``
     - any
     - d h
     - d = {d[127:64], h}
     - none
     - PIPE
   * - 0x21
     - ``MVHH``
     - any
     - d h
     - d = {h, d[63:0]}
     - none
     - PIPE
   * - 0x22
     - ``MVRL``
     - any
     - s0
     - host = s0[63:0]
     - none
     - PIPE
   * - 0x23
     - ``MVRH``
     - any
     - s0
     - host = s0[127:64]
     - none
     - PIPE
   * - 0x28
     - ``LD``
     - D32 D64 D128 B64 B128
     - h
     - d = memory at address h
     - none
     - LOAD
   * - 0x29
     - ``ST``
     - D32 D64 D128 B64 B128
     - s0 h
     - memory at address h = s0
     - none
     - PIPE
   * - 0x30
     - ``RDCR``
     - any
     - none
     - host = control register
     - none
     - PIPE
   * - 0x31
     - ``WRCR``
     - any
     - h
     - control register = h
     - none
     - PIPE

The class of ``MUL`` is DMUL16 for D64, DMUL34 for D128 and BMUL for B128.
In the same order, the classes of ``FMA`` are DFMA16, DFMA34 and FMA, those of
``DIV`` are DDIV16, DDIV34 and BDIV, and those of ``SQRT`` are DSQRT16,
DSQRT34 and BDIV. The flags
column lists every flag the operation can raise. Moves, loads, stores, sign
operations and the control register operations pass their bits unchanged and
raise no flag, also for NaN and non-canonical encodings.

11.2  Compare, class and sameQuantum results
--------------------------------------------

``CMPQ`` and ``CMPS`` return a code in ``retire_host`` bits 1:0, with the
upper bits 0. Zeros of either sign compare equal, and decimal values compare
by value whatever their exponents. ``CMPQ`` raises invalid only for a
signaling NaN operand and ``CMPS`` for any NaN operand.

=====  ========  ================================
Code   Name      Relation
=====  ========  ================================
0      ``EQ``    s0 equal to s1
1      ``LT``    s0 less than s1
2      ``GT``    s0 greater than s1
3      ``UN``    unordered (a NaN operand)
=====  ========  ================================

``CLASS`` returns a code in ``retire_host`` bits 3:0, with the upper bits 0.
A decimal value is subnormal when it is non-zero and its magnitude is below
10^emin (section 12.1).

=====  ============  ===================================
Code   Name          Class
=====  ============  ===================================
0      ``SNAN``      signaling NaN
1      ``QNAN``      quiet NaN
2      ``NINF``      negative infinity
3      ``NNORM``     negative normal
4      ``NSUB``      negative subnormal
5      ``NZERO``     negative zero
6      ``PZERO``     positive zero
7      ``PSUB``      positive subnormal
8      ``PNORM``     positive normal
9      ``PINF``      positive infinity
=====  ============  ===================================

``SAMEQ`` returns 1 in ``retire_host`` bit 0 when both operands have the same
exponent, when both are NaN, or when both are infinite, and 0 otherwise. It
raises no flag, also for a signaling NaN.

11.3  Integer conversions
-------------------------

``CVTFS`` and ``CVTFU`` round the source to an integer with the rounding
attribute. A result in range is returned, with inexact when rounding changed
the value. A NaN source or a rounded value out of range raises invalid alone
and returns the value below.

========  =======================  ===========================  ==============
Op        NaN or too large         Too small                    Flags
========  =======================  ===========================  ==============
CVTFS     0x7FFF_FFFF_FFFF_FFFF    0x8000_0000_0000_0000        NV
CVTFU     0xFFFF_FFFF_FFFF_FFFF    0x0000_0000_0000_0000        NV
========  =======================  ===========================  ==============

For ``CVTFU``, a negative source that rounds to zero is in range and returns 0,
with inexact when it was not zero. Infinities are out of range with their sign.

``CVTSF`` and ``CVTUF`` convert ``h`` as a signed or unsigned 64-bit integer.
The result is exact for D128 and B128. A D64 result is rounded to 16 digits
when the integer has more. Zero converts to +0. The decimal result has the
preferred exponent 0.

11.4  scaleB and logB
---------------------

``SCALEB`` takes the count ``h`` as a signed 64-bit integer and saturates it
to the range below before scaling. The saturation never changes a result or a
flag, because any count beyond the range overflows or underflows in the same
way as the limit.

=========  =====================
Format     Count range
=========  =====================
D64        -800 to +800
D128       -12356 to +12356
=========  =====================

``SCALEB`` of an infinity returns the canonical infinity of its sign, and a
zero takes the exponent Q(s0) + h clamped to the format's exponent range
without a flag.

``LOGB`` returns floor(log10 \|s0\|) as a decimal integer with exponent 0 in
the source format. ``LOGB`` of zero returns negative infinity and raises
division by zero. ``LOGB`` of an infinity returns positive infinity without a
flag.

11.5  min and max
-----------------

``MIN`` and ``MAX`` follow minNum and maxNum of IEEE 754-2008 clause 5.3.1:

* when one operand is a quiet NaN and the other is not a NaN, the result is
  the other operand,
* when either operand is a signaling NaN, invalid is raised and the result is
  the NaN of section 12.6,
* when both are quiet NaNs, the result is the NaN of section 12.6,
* ``MIN`` of -0 and +0 is -0, and ``MAX`` is +0.

Decimal operands that are equal in value but differ in exponent are ordered by
totalOrder (IEEE 754-2008 clause 5.10). ``MIN`` returns the operand that comes
first in totalOrder and ``MAX`` the other, so for positive values ``MIN``
returns the smaller exponent, and for negative values the larger one. A
decimal result is encoded canonically.

11.6  Sign operations
---------------------

``NEG``, ``ABS`` and ``CPSGN`` change only the sign bit of s0 (bit 127, or 63
for D64). Every other bit of the operand is kept, also for NaNs and
non-canonical encodings, so a signaling NaN stays signaling. A D64 result
clears bits 127:64 like any other 64-bit result. ``CPSGN`` reads the sign of
s1 from its format's sign bit.

11.7  Conversions between the radixes
-------------------------------------

``CVTD32``, ``CVTD64`` and ``CVTD128`` convert a binary64 or binary128
source to the decimal format that the opcode names, and ``CVTB64`` and
``CVTB128`` convert a decimal32, decimal64 or decimal128 source to the binary
format that the opcode names. ``issue_format`` names the source format. Each
of the twelve pairs converts directly, so a binary source reaches decimal32
with a single rounding. Decimal sources are decoded as section 12.5 defines,
non-canonical encodings included.

A finite result is the exact source value rounded once to the destination
with the rounding attribute (IEEE 754-2008 clause 5.4.2, convertFormat). Its
flags are raised as for any other rounded result:

* inexact when the result differs from the source value,
* overflow, with inexact, when the rounded result exceeds the largest finite
  value of the destination, with the results of section 12.3,
* underflow, with inexact, for a tiny inexact result, where tininess is
  detected after rounding for a binary destination and before rounding for a
  decimal destination (section 12.2).

Whether a pair can overflow or underflow follows from the ranges of its two
formats, as listed below. ``CVTD128`` therefore raises only invalid and
inexact.

==========================  ==========================================
Source and destination      Overflow and underflow possible
==========================  ==========================================
B128 to D32, D64            both
B64 to D32                  both
B64, B128 to D128           neither
B64 to D64                  neither
D32 to B64, B128            neither
D64 to B128                 neither
D64, D128 to B64            both
D128 to B128                both
==========================  ==========================================

An exact decimal result takes the representable exponent closest to its
preferred exponent 0 (section 12.7). IEEE 754-2008 defines convertFormat in
clause 5.4.2 and the rule of the closest representable exponent in clause
5.2. A binary source has no decimal exponent to prefer, so 0 is taken, as for
the integer conversions. 0.5 converts to 5E-1, 1024 to 1024E+0, and 10^22 to D64 as
1000000000000000E+7. An inexact decimal result has P coefficient digits, or
the exponent qmin when it is subnormal.

The special operands convert as listed below. A zero and an infinity keep
their sign, and a zero source gives a decimal zero with exponent 0. A finite
source that rounds to a decimal zero is inexact and takes the exponent qmin
and the sign of the source.

============================  ===============================================
Source                        Result and flags
============================  ===============================================
zero                          zero of the same sign, no flag
infinity                      infinity of the same sign, no flag
quiet NaN                     the destination's quiet NaN, no flag
signaling NaN                 the destination's quiet NaN, invalid
============================  ===============================================

The NaN result of these conversions has sign 0 and payload 0 in every
destination. Binary NaNs carry no payload in this design (section 12.6), and
a decimal payload is not translated into a binary one.

11.8  Decimal fused multiply-add and square root
------------------------------------------------

Decimal ``FMA`` forms the exact product s0 x s1, adds s2 to it and rounds the
sum once with the rounding attribute, so the product alone raises no flag.
Decimal ``SQRT`` returns the square root of s0 rounded once. An ``FMA``
result is rounded, checked for tininess and overflow and clamped as any other
decimal result (sections 12.2 to 12.4). A square root can neither overflow nor
be tiny, so ``SQRT`` raises only invalid and inexact. The exponents of both
results are given in section 12.7, the sign of a zero result in section 12.3
and the results for NaN operands in section 12.6.

The infinite and invalid cases without a NaN operand are listed below. The
product is infinite when s0 or s1 is infinite and neither is zero, and its sign
is the exclusive OR of the signs of s0 and s1. Invalid is raised for the cases
that IEEE 754-2008 clause 7.2 lists, and the result is then a quiet NaN with
sign 0 and payload 0.

=========  ==============================  ============================  =====
Operation  Operands                        Result                        Flags
=========  ==============================  ============================  =====
``FMA``    0 x infinity or infinity x 0,   quiet NaN, sign 0, payload 0  NV
           any s2 that is not a NaN
``FMA``    infinite product, s2 an         quiet NaN, sign 0, payload 0  NV
           infinity of the other sign
``FMA``    infinite product, s2 finite     infinity, product's sign      none
``FMA``    infinite product, s2 an         infinity, product's sign      none
           infinity of the same sign
``FMA``    finite product, s2 infinite     s2                            none
``SQRT``   +infinity                       +infinity                     none
``SQRT``   -infinity, or finite and less   quiet NaN, sign 0, payload 0  NV
           than zero (-0 excluded)
=========  ==============================  ============================  =====

A zero product with a finite non-zero addend returns the value of s2 exactly,
at the exponent of section 12.7, without a flag.

12  Numerics
============

12.1  Decimal formats
---------------------

The decimal formats have the parameters below. The exponent q is that of the
integer coefficient, so a finite value is c x 10^q with 0 <= c < 10^P. The
reference model uses Python decimal contexts with these parameters and clamping
on.

==========  =====  =======  =======  =======  =======  =======
Format      P      emax     emin     qmax     qmin     bias
==========  =====  =======  =======  =======  =======  =======
decimal32   7      96       -95      90       -101     101
decimal64   16     384      -383     369      -398     398
decimal128  34     6144     -6143    6111     -6176    6176
==========  =====  =======  =======  =======  =======  =======

12.2  Tininess and underflow
----------------------------

Binary results (binary128, and binary64 from ``CVTN`` and ``CVTB64``) detect
tininess after rounding. Decimal results detect tininess before rounding, as IEEE 754-2008
clause 7.5 requires for decimal formats. In both radixes the underflow flag is
raised only for a result that is tiny and inexact, and it is then raised
together with inexact.

12.3  Overflow and exact zeros
------------------------------

An overflowing result raises overflow and inexact, and its value depends on the
rounding attribute as listed below.

=========  ============================  ============================
Attribute  Positive result               Negative result
=========  ============================  ============================
RNE, RNA   +infinity                     -infinity
RTZ        largest finite                -largest finite
RUP        +infinity                     -largest finite
RDN        largest finite                -infinity
=========  ============================  ============================

An exact zero sum or difference of operands with opposite signs is +0, or -0
under RDN. A sum of two zeros of the same sign keeps that sign. A decimal
``FMA`` whose exact result is zero follows the same rule, with the product in
place of the first operand (IEEE 754-2008 clause 6.3). It is -0 when the
product and s2 are both -0, and under RDN unless both are +0. Otherwise it is
+0. A zero product has the exclusive OR of the signs of s0 and s1. An ``FMA``
whose exact value is not zero but rounds to zero keeps the sign of that value.
The square root of +0 is +0 and that of -0 is -0, also by clause 6.3.

12.4  Decimal clamping
----------------------

Decimal results use clamping. A finite result whose exponent would exceed
qmax, and whose coefficient has room for the zeros, is folded down: its
coefficient is padded with trailing zeros and its exponent lowered to qmax,
without a flag. Only a result that cannot be folded down overflows. A zero
result takes its exponent clamped to the range qmin to qmax.

12.5  Decimal encoding
----------------------

Decimal operands are decoded as IEEE 754-2008 clause 3.5.2 defines, including
the non-canonical encodings:

* a declet whose bits 3:1 are 111 and bits 6:5 are 11 (three digits of 8 or 9)
  ignores its bits 9:8, so the 24 declets with bits 9:8 non-zero decode like
  the canonical one with bits 9:8 zero,
* an infinity ignores its exponent continuation and trailing significand,
* a NaN ignores the exponent continuation bits after the signaling bit, and
  its payload is the P-1 digits of its trailing significand.

Every decimal result of an arithmetic operation, conversion, ``MIN`` or
``MAX`` is encoded canonically. An infinity has the combination field 11110
and every other bit 0 except the sign. A NaN result is quiet, with the
combination field 11111, the signaling bit and the rest of the exponent
continuation 0, and canonical declets. The NaN results of the conversions between the radixes
are given in section 11.7.

12.6  NaN results
-----------------

A decimal operation with a NaN operand returns the first signaling NaN in
operand order (s0, s1, s2) quieted, with its sign and payload, and raises
invalid. Without a signaling NaN, it returns the first quiet NaN with its sign
and payload. A decimal ``FMA`` whose product is 0 x infinity or infinity x 0
and whose s2 is a quiet NaN returns s2 with its sign and payload and raises
invalid. IEEE 754-2008 clause 7.2 leaves that flag to the implementation. With
a signaling NaN as s2 the rule above applies and returns s2 quieted, with
invalid. An invalid operation without a NaN operand returns a quiet NaN
with sign 0 and payload 0. ``CVTN`` keeps the payload of a decimal NaN when it
fits in the P-1 digits of the narrower format, and otherwise returns payload 0.

Every binary NaN result, binary128 and binary64, is the canonical quiet NaN
with sign 0 and payload 0, whatever the operand NaNs. A signaling NaN operand
raises invalid. ``FMA`` raises invalid for 0 x infinity + c also when c is a
quiet NaN. The canonical NaNs are listed below. This is the behaviour of the
binary reference library used by the testbench (Berkeley SoftFloat through
softfloatpy 1.2.3.post1), checked by running it on these cases.

==========  ========================================
Format      Canonical quiet NaN
==========  ========================================
binary128   0x7FFF_8000_0000_0000_0000_0000_0000_0000
binary64    0x7FF8_0000_0000_0000
==========  ========================================

12.7  Decimal exponents
-----------------------

A decimal result that is exact takes the representable exponent closest to the
preferred exponent below (IEEE 754-2008 clause 5.2). An inexact result has P
coefficient digits, or the exponent qmin when it is subnormal. Q(x) is the
exponent of operand x.

===========================  ===========================================
Operation                    Preferred exponent
===========================  ===========================================
``ADD``, ``SUB``             min(Q(s0), Q(s1))
``MUL``                      Q(s0) + Q(s1)
``DIV``                      Q(s0) - Q(s1)
``FMA``                      min(Q(s0) + Q(s1), Q(s2))
``SQRT``                     floor(Q(s0) / 2)
``QUANT``                    Q(s1), exactly, or invalid
``RINT``, ``RINTX``          max(Q(s0), 0)
``SCALEB``                   Q(s0) + h
``LOGB``                     0
``MIN``, ``MAX``             exponent of the returned operand
``CVTW``, ``CVTN``           Q(s0)
``CVTSF``, ``CVTUF``         0
``CVTD32``, ``CVTD64``,       0
``CVTD128``
===========================  ===========================================

The preferred exponents of ``FMA`` and ``SQRT`` are those that IEEE 754-2008
clause 5.4.1 gives for fusedMultiplyAdd and squareRoot. They apply to a zero
product or a zero addend as to any other operand, and an exact zero result of
``FMA`` or ``SQRT`` takes the preferred exponent clamped to the range qmin to
qmax (section 12.4). The exact root always fits at its preferred exponent. The
following decimal64 results are exact and raise no flag:

==================================  ==================
Operation                           Result
==================================  ==================
FMA(1E0, 1E0, 1E-5)                 100001E-5
FMA(1E-20, 1E-20, 0E0)              1E-40
FMA(0E0, 1E0, 1E-40)                1E-40
FMA(0E-5, 1E0, 7E0)                 700000E-5
FMA(2E0, 3E0, 0E5)                  6E0
SQRT(40E-3)                         20E-2
==================================  ==================

``QUANT`` returns invalid when the coefficient at exponent Q(s1) would need
more than P digits, or when exactly one operand is infinite. It raises inexact
when it rounds and never raises overflow or underflow. A finite value divided
by an infinity is a zero with exponent qmin.

13  Latency and throughput
==========================

13.1  Latency classes
---------------------

The latency of an operation is the number of cycles from the cycle it is in IS
to the first cycle in which an operation that reads its result can be in IS.
An operation in IS in cycle *t* with latency *L* writes its completion buffer
entry, and is forwarded, in cycle *t* + *L*. Each class has one latency for
every operand value, including subnormals, zeros, infinities and NaNs.

=========  ========  =============  ===============================================
Class      Latency   Interval       Operations
=========  ========  =============  ===============================================
PIPE       8         1              pipeline operations, moves, stores, ``RDCR``,
                                    ``WRCR``, B128 integer conversions
BMUL       13        7              B128 ``MUL``
FMA        16        7              B128 ``FMA``
DCVT       13        7              decimal integer conversions
DMUL16     24        unit busy      D64 ``MUL``
DMUL34     42        unit busy      D128 ``MUL``
DFMA16     28        unit busy      D64 ``FMA``
DFMA34     46        unit busy      D128 ``FMA``
DDIV16     28        unit busy      D64 ``DIV``
DDIV34     48        unit busy      D128 ``DIV``
DSQRT16    28        unit busy      D64 ``SQRT``
DSQRT34    48        unit busy      D128 ``SQRT``
BDIV       66        unit busy      B128 ``DIV``, ``SQRT``
CVDB       42        unit busy      ``CVTB64``, ``CVTB128``
CVBD       46        unit busy      ``CVTD32``, ``CVTD64``, ``CVTD128``
LOAD       variable  1              ``LD``
=========  ========  =============  ===============================================

The interval is the smallest distance between the IS cycles of two operations
of the class. BMUL, FMA and DCVT share the binary multiplier, so any two of
them are at least 7 cycles apart. CVDB and CVBD use the binary multiplier as
well. A conversion of these classes can be in IS 7 or more cycles after a
BMUL, FMA or DCVT operation. It then holds the multiplier from IS until its
result reaches the pipeline, 4 cycles before its latency ends, and the next
operation of any of the five classes can be in IS in that cycle (38 cycles
after a CVDB operation and 42 after a CVBD operation).

The decimal multiplier holds one decimal ``MUL`` or ``FMA`` (classes DMUL16,
DMUL34, DFMA16 and DFMA34) from IS until its result reaches the pipeline, 4
cycles before its latency ends. The next decimal ``MUL`` or ``FMA`` can be in
IS in that cycle, as listed below.

==================  ==========================================
Older operation     Next decimal MUL or FMA in IS, cycles after
==================  ==========================================
D64 ``MUL``         20
D128 ``MUL``        38
D64 ``FMA``         24
D128 ``FMA``        42
==================  ==========================================

The divide engine holds one divide or square root at a time, of either radix
(classes DDIV16, DDIV34, DSQRT16, DSQRT34 and BDIV), from IS until its result
is forwarded, and the next divide or square root can be in IS in the cycle in
which that result is forwarded. A divide, square root, decimal multiply,
decimal FMA or conversion between the radixes cancelled by a trap keeps its
unit and its pipeline slot until its result would have been forwarded or would
have reached the pipeline. It writes nothing, and ``obs_dwb_fire`` stays low
for it. A cancelled BMUL, FMA or DCVT operation keeps its pipeline slot as
well, and the next operation of the five binary multiplier classes still
waits for its interval.

A load has no fixed latency. Its result can be forwarded in the cycle after
its response arrives, so a dependent can be in IS in that cycle.

13.2  Structural stalls
-----------------------

The operation in IS waits, with its sources available, in each of these cases:

* the completion buffer (16 entries) is full,
* the multiplier or divide engine it needs is busy (section 13.1),
* a multiplier or divide result is due to enter the pipeline in the cycle
  this operation would need there (an operation of class *C* issued in
  cycle *t* takes the pipeline's fourth stage in cycle *t* + latency(*C*) - 4,
  for every class but LOAD, and a load takes no slot), or two such results
  would meet there,
* it is a load and 8 loads are in the load queue, or a store and 8 stores are
  in the store queue,
* it is ``WRCR`` and the completion buffer is not empty or the divide engine
  is busy, or it is younger than a ``WRCR`` that has not committed.

These stalls lengthen the distance between operations but never the latency
of an issued operation.

13.3  Divide and square root
----------------------------

A divide or square root that cannot trap commits early, in D64, D128 and
B128 alike. No other operation commits early, so a decimal ``FMA`` retires in
its entry like a decimal ``MUL``. When a divide or square root reaches the
head of the completion buffer before it has finished, its entry is freed and
younger operations commit behind it, so the pipeline keeps issuing for the
whole divide. When it finishes, it writes its destination unless a younger
committed operation has already written that register, ORs its flags into the
sticky flags and completes its report, which is then offered in order.

The decision uses the trap enables and the operands. Early commit is refused
when an enabled trap could be raised, which is judged per enable as listed
below. Here e(x) = floor(log_B \|x\|) is the exponent of the operand's leading
digit or bit, B is the radix, and emax and emin are those of the format
(binary128 emax 16383, emin -16382, decimal formats as in section 12.1).

=======  ==========================================  ==========================
Enable   ``DIV`` refused when                        ``SQRT`` refused when
=======  ==========================================  ==========================
NV       an operand is a signaling NaN, or the       the operand is a signaling
         operands are 0 / 0 or infinity / infinity   NaN, or less than zero
                                                     (-infinity included, -0
                                                     and NaNs excluded)
DZ       s1 is zero and s0 is finite and non-zero    never
OF       both finite, non-zero, and                  never
         e(s0) - e(s1) >= emax
UF       both finite, non-zero, and                  never
         e(s0) - e(s1) <= emin
NX       both finite and non-zero                    the operand is finite and
                                                     greater than zero
=======  ==========================================  ==========================

Both columns apply to every format of the operation. The NX row does not test
whether the result is exact, so an exact quotient or root is refused as well.
A square root can never overflow or underflow. A divide that is refused stays
in its entry and retires normally, so younger operations wait behind it and
issue stops once the completion buffer is full. This is the cost of a precise
trap.

A trap taken by an older operation cancels a divide or square root that has
not committed early, and it writes nothing. A divide that committed early is
older than any later trap and always finishes.

14  Ordering where requests meet
================================

The outcome wherever two requests can meet on one register, entry, port or
address is given below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - Two operations on one register
     - Program order. A reader gets the value of the closest older writer,
       and the last writer's value remains.
   * - Commit and divide engine write one register in one cycle
     - The commit wins, because its operation is younger.
   * - Early-committed divide and a younger writer of its destination
     - The younger value remains. The divide does not write when the younger
       operation has already committed. Operations between them read the
       divide's result.
   * - Issue and commit of one register in one cycle
     - The issuing operation's pending state wins, so a later reader waits
       for the issuing operation.
   * - Two half moves into one register
     - Each merges into the value left by the previous one, in program order.
   * - Pipeline and load return in one cycle
     - Each writes its own completion buffer entry in the same cycle. Divide
       results come out of the pipeline.
   * - Issue of a writer of register *r* and the write of an early-committed
       divide to *r* in one cycle
     - The issuing operation's pending state wins, so a later reader waits
       for the issuing operation.
   * - A cancelled divide and a reused completion buffer entry
     - The cancelled divide writes nothing.
   * - A late response and a reused load tag
     - A load keeps its tag until its response arrives, so a tag is never
       reused while a response to it is due.
   * - A committed store and a waiting load at the memory port
     - The store is sent first.
   * - Load and older store with overlapping bytes
     - The load is sent after the store has been accepted and returns the
       stored bytes.
   * - Store and older load with overlapping bytes
     - The store is sent after the load has committed, so the load returns
       the old bytes.
   * - Two stores with overlapping bytes
     - Sent and performed in program order.
   * - Two loads, or requests without overlap
     - The order is free. Responses may return in any order.
   * - Trap and an operation on the issue port in the same cycle
     - The offered operation is discarded without a report.
   * - Trap and an older early-committed divide
     - The divide finishes, writes and is reported before the trap.
   * - Trap and a younger divide that did not commit early
     - The divide is cancelled and writes nothing.
   * - Flags of a commit and of a finishing divide in one cycle
     - Both are ORed into the sticky flags.
   * - ``WRCR`` and any other operation
     - Serialized as in section 8.
   * - ``RDCR`` and an early-committed divide
     - ``RDCR`` waits until the divide has finished.

15  Verification observation nets
=================================

``rdq_top`` keeps the nets below as named wires for the testbench. They are
not ports and have no function in the design. Each result source has its own
pair of nets: the pipeline E8 (which also carries the multiplier results and
the conversions between the radixes), the divide engine and the load return.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Net
     - Width
     - Meaning
   * - ``obs_is_fire``
     - 1
     - An operation leaves IS in this cycle, one cycle per issued operation,
       illegal ones included.
   * - ``obs_is_tag``
     - 8
     - Its tag.
   * - ``obs_wb_fire``
     - 1
     - The pipeline E8 writes a completion buffer entry in this cycle.
   * - ``obs_wb_tag``
     - 8
     - The tag of the operation written by the pipeline.
   * - ``obs_dwb_fire``
     - 1
     - The divide engine's result is forwarded in this cycle, also when the
       divide committed early.
   * - ``obs_dwb_tag``
     - 8
     - The tag of that divide.
   * - ``obs_lwb_fire``
     - 1
     - A registered load response writes its completion buffer entry in this
       cycle.
   * - ``obs_lwb_tag``
     - 8
     - The tag of that load.
   * - ``obs_stall_struct``
     - 1
     - The operation in IS has its sources available and waits for one of the
       reasons of section 13.2. This includes a ``WRCR`` that waits for an
       empty completion buffer and an idle divide engine, and an operation
       that waits behind a ``WRCR`` that has not committed.

For every issued operation that is neither illegal, a load nor discarded, the
cycle of its result write minus the cycle of its ``obs_is_fire`` equals the
latency of its class, with no spread. An illegal operation has no result write. A
discarded operation may have written its entry before the trap was taken.

16  Error detection
===================

The block checks its own arithmetic by residues and its stored and moving
register values by parity. Both detect hardware faults, such as a flipped flop.
In a run without a fault no check fails, so no ``CHK`` or ``PAR`` trap is ever
reported and every result, flag, latency and throughput figure is the same as
without the checks. A detected error traps with one of the two causes of
section 10.5, whatever the trap enables are. The error is precise when its
operation has not committed (section 16.4) and deferred when it is found after
the commit (section 16.5).

16.1  Error reports
-------------------

An error report is a trap report with the fields below.

====================  ========================================================
Field                 Content
====================  ========================================================
``retire_trap``       1
``retire_cause``      ``PAR`` (9) or ``CHK`` (8)
``retire_flags``      0
``retire_host``       the mask of the failing sources (``PAR``) or of the
                      failing checks (``CHK``), bits 63 to 9 are 0
====================  ========================================================

The ``PAR`` mask has one bit per place where a bad parity was found.

=====  ===========  ==========================================================
Bit    Name         Place
=====  ===========  ==========================================================
0      ``S0``       the words of source 0 that the operation reads
1      ``S1``       the words of source 1 that the operation reads
2      ``S2``       the words of source 2 that the operation reads
3      ``ENTRY``    the completion buffer words that leave in ``retire_host``
=====  ===========  ==========================================================

The ``CHK`` mask has one bit per check, listed in section 16.3. When an
operation has both a parity error and a failed check, it reports ``PAR`` only.

16.2  Parity
------------

Every register value carries one even-parity bit per 32-bit word, word *w*
holding bits 32\ *w* + 31 to 32\ *w*. Parity is formed where a value is
produced: at the pipeline result in E8 (which also carries the multiplier and
divide results), and when a load response is registered. It then travels with
the value through the completion buffer, the register write ports, the
register file, the store queue and the operand path, and it is never formed
again on the way. Registers reset to zero with good parity.

Each operand is checked in E1 over the words that the operation reads. The
words are given below. Operands that come from ``issue_host`` are not register
values and are not checked.

==========================================  ==================================
Source                                      Words checked
==========================================  ==================================
a D32 operand                               0
a D64 or B64 operand                        0 and 1
a D128 or B128 operand                      0 to 3
a conversion's source (``issue_format``)    those of the source format
``ST`` data                                 those of the store's format
``MVHL`` destination, read as source 0      2 and 3 (the half it keeps)
``MVHH`` destination, read as source 0      0 and 1 (the half it keeps)
``MVRL`` source                             0 and 1
``MVRH`` source                             2 and 3
==========================================  ==================================

When an operation reaches the head of the completion buffer, the words 0 and 1
of its entry are checked if they leave as its ``retire_host`` (section 11.1).
A failure sets mask bit ``ENTRY``.

A register whose parity fails can be repaired by writing it whole: a 16-byte
load, or any operation that writes it without reading it. Every write of a
register writes all 128 bits and their parity (section 9).

Store data is checked again before its store is offered on the memory port, so
a store with bad data is never offered (section 16.5). While a store is
offered, the block keeps two copies of its data, each with its own parity, and
drives ``mreq_wdata`` word by word from a copy whose parity is good, so a fault
in one copy while the L1 holds ``mreq_ready`` low does not reach the L1. The
memory port itself carries no parity.

16.3  Residue checks
--------------------

A residue check compares the residue of a unit's output with the residue
predicted from that unit's own inputs, modulo 9 for decimal values, modulo 15
for binary values and modulo 3 between BCD and binary forms of one value. The
checks and their mask bits are listed below.

=====  ==========  ===========================================================
Bit    Name        Operations checked
=====  ==========  ===========================================================
0      ``ADD``     every operation whose value passes the compound adder in
                   E4 to E6, pipeline operations and the results that the
                   multipliers and the divide engine hand to E4
1      ``BMUL``    the binary multiplier array product of ``MUL`` and ``FMA``
                   in B128 and of the conversions between the radixes, with
                   its held operands
2      ``BFMA``    the fold of a B128 ``FMA``
3      ``BCVT``    the BCD and binary forms of the decimal integer conversions
                   and of the conversions between the radixes
4      ``DMUL``    the decimal product of ``MUL`` and ``FMA`` in D64 and D128,
                   with its held operands and multiples
5      ``DFMA``    the fold of a D64 or D128 ``FMA``
6      ``DDIV``    ``DIV`` and ``SQRT`` in D64 and D128
7      ``BDIV``    ``DIV`` and ``SQRT`` in B128
8      ``STORE``   store data with bad parity (section 16.5)
=====  ==========  ===========================================================

A check's result joins its operation's completion buffer entry no later than
the result does, so it is known before the operation can commit. The checks add
no cycle to any latency class.

16.4  Precise errors
--------------------

An operation whose entry holds an error traps when it reaches the head, as an
illegal operation does (section 5.2): it writes no register, no store and no
sticky flag, its error report is pushed, every younger operation is discarded,
and the trap is outstanding until ``trap_ack``.

A divide or square root that would commit early (section 13.3) commits early
only once its operand check of E1 has joined its entry. If that check failed,
it traps with ``PAR`` as above. The wait is at most two cycles at the head and
changes no latency.

16.5  Deferred errors
---------------------

Two errors can be found after their operation has committed:

* the residue check of a divide or square root that committed early, found
  when its result leaves the divide engine (the cycle of its ``obs_dwb_fire``),
* the data check of a committed store, found before the store is offered
  (the store is then dropped and never offered), or found while the store is
  offered, in the first cycle in which both held copies of one data word are
  bad (its data then reaches the L1 when the L1 accepts it, and its report,
  completed then, is the error report).

The error of an offered store is taken from flops and not at the acceptance,
because ``mreq_ready`` arrives too late in the cycle to reach ``iss_flush``.
It can therefore come before the cycle in which the L1 accepts the store, or
in that cycle.

A deferred error is taken in the cycle it is found. In that cycle nothing
commits, and every operation that has not committed is discarded as at a trap
(section 5.2), including the operation at the head of the completion buffer,
which produces no report. The failing operation's report, which already waits
in program order, is completed as an error report with cause ``CHK``. Its mask
is that of the divide's failing checks (``DDIV`` or ``BDIV``, with ``ADD`` when
the adder check of its result failed as well) or bit ``STORE`` (the store). The
report of an offered store is marked in that cycle and leaves once the L1 has
accepted the store. The reports of operations that committed behind it are not
changed and follow it, so an error report need not be the last report before
the acknowledge. A trap is then
outstanding until ``trap_ack`` (section 5.3).

The failing divide writes its destination, unless a younger operation has
already written that register, with its result and every parity bit inverted,
and it does not change the sticky flags. Any later read of that register traps
with ``PAR`` until the register is written whole.

When a deferred error is taken while a trap is already outstanding, nothing
more is discarded, because no operation younger than that trap can be in
flight, and one ``trap_ack`` releases issue after both reports.

16.6  Reset
-----------

Reset clears every recorded error and any outstanding trap. Registers reset to
zero with good parity, so an access in the first cycle after a reset finds no
error.
