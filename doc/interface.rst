..
   ==========================================================================
   interface.rst
   Ports, registers, streams and ordering rules
   ==========================================================================

=====================================
Nylon-LDPC Interface Specification
=====================================

1. Overview
===========

Nylon-LDPC decodes quasi-cyclic LDPC codewords read from NAND flash. Firmware
loads up to four codes into the block, stages a job descriptor in registers and
submits it with a tag. The channel controller sends the job's sense planes on
the input stream, tagged with the same value. The block decodes the codeword
with layered offset min-sum, streams the information bits on the output
stream, and pushes a completion record that firmware pops from the completion
queue. Jobs complete exactly once and in submission order.

The block has one clock (``clk``, 384 MHz nominal) and one active-low
asynchronous reset (``rst_n``). The circulant size Z is the top-level
parameter ``Lanes`` (256 by default). The code limits are 20 block rows, 152
block columns, 40 nonzeros per block row, 800 nonzeros per code and four
codes held at once.

2. Ports
========

The ports of ``nyl_top`` are listed in the table below. All ports are
synchronous to ``clk``.

=====================  =====  ===========  ==============================================
Port                   Dir    Width        Description
=====================  =====  ===========  ==============================================
``clk``                in     1            Clock
``rst_n``              in     1            Reset, active low (section 3)
``psel``               in     1            APB4 select
``penable``            in     1            APB4 enable
``pwrite``             in     1            APB4 write
``paddr``              in     12           APB4 byte address
``pwdata``             in     32           APB4 write data
``pstrb``              in     4            APB4 write strobes
``pprot``              in     3            APB4 protection (ignored)
``prdata``             out    32           APB4 read data
``pready``             out    1            APB4 ready
``pslverr``            out    1            APB4 error
``s_axis_tvalid``      in     1            Input stream valid
``s_axis_tready``      out    1            Input stream ready
``s_axis_tdata``       in     Lanes        One sense plane of one block column
``s_axis_tlast``       in     1            Last beat of a frame
``s_axis_tid``         in     8            Job tag, sampled on the first beat
``m_axis_tvalid``      out    1            Output stream valid
``m_axis_tready``      in     1            Output stream ready
``m_axis_tdata``       out    Lanes        Hard decisions of one information column
``m_axis_tlast``       out    1            Last beat of a frame
``m_axis_tid``         out    8            Job tag
``m_axis_tuser``       out    1            Pass flag, valid on the TLAST beat, zero on others
``irq``                out    1            Interrupt, level, active high
=====================  =====  ===========  ==============================================

The build options are top-level parameters. ``Lanes`` must be a power of two
from 32 to 256. ``EarlyDecision`` and ``SoftInput`` include or remove the
early-decision logic and the two- and three-plane input path. The default
build has ``Lanes`` = 256 with both options included.

3. Reset
========

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the logic leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. The block has one clock domain, so this reset is the
reset of the whole block.

``rst_n`` may be asserted at any time while no peer of the block runs on
``clk``, for example at power-up. While peers run on ``clk``, ``rst_n`` must
be asserted from a flop clocked by ``clk`` and must reach the port within
260.4 ps (10 % of the 2,604 ps period) of the rising edge that launches it.
``pready``, ``pslverr``, ``s_axis_tready``, ``m_axis_tvalid`` and ``irq``
then fall in that cycle, before the next rising edge, so no flop of a peer
samples them while they change. The layout flow times reset assertion
inside each unit, from the unit's reset input through its reset tree to the
output ports, at both corners. The part before it, through the clear of the
synchronizer and the reset distribution of the top level, is a budget
(Nylon-LDPC Implementation on ASAP7, section 2.3). The release of
``rst_n`` may come at any time, because the synchronizer resolves it.

Reset empties the job queue and the completion queue, frees both posterior
banks, clears every sticky error bit, the interrupt enables, the performance
counters, the staged job descriptor, ``CT_ADDR``, the tag fences and the
valid bit of every code slot. Firmware must therefore reload a code and set
its valid bit before it submits a job. Jobs that were outstanding when reset
was asserted never complete.

While the logic is in reset, and until its synchronized reset is released:

* ``pready`` is low, so an APB transfer started in the first cycles after
  ``rst_n`` rises is held in its access phase until the block is out of reset,
  and then completes normally;
* ``s_axis_tready`` is low, so no input beat is accepted;
* ``m_axis_tvalid`` and ``irq`` are low.

A frame that was partly sent when reset was asserted must be sent again from
its first beat by the channel controller. A frame in progress on ``m_axis``
when reset is asserted ends without a TLAST beat, so the consumer must drop
a frame left open by the block's reset, or be reset with the block.

3.1 Code table clearing
-----------------------

After reset the block writes every entry of both code table copies, one
entry a cycle, with column 255 and shift 255. No code has a column 255, so a
job that reads an entry that firmware has not written since reset ends
PARITY_ERROR (section 4.6). The cycles are counted from the first cycle out
of reset, which begins on the second rising edge of ``clk`` after ``rst_n``
rises. The clearing takes the 3,200 cycles from cycle 1 to cycle 3,200 (four
slots of 800 entries), and ``QUEUE_STATUS.CT_CLEARING`` is set in exactly
those cycles.

A read returns ``QUEUE_STATUS`` as it stood in its setup cycle, and a write
is checked in its first access cycle (section 4). The writes whose first
access cycle falls in the clearing are affected as given in the table below.

==============================  ====================================================
Access                          Outcome while the table clears
==============================  ====================================================
Write to ``CT_DATA``            Refused with ``pslverr``, sets
                                ``ERR_STATUS.CT_CLEARING``, ``CT_ADDR`` unchanged
Write to ``SUBMIT``             Refused with ``pslverr``, sets
                                ``ERR_STATUS.CT_CLEARING``, no job queued
Every other read and write      Completes as at any other time
==============================  ====================================================

Writes to ``CT_ADDR``, ``CODE_CFG``, ``CODE_DEG`` and the staged job
registers therefore take effect during the clearing, so firmware may set up
its code headers and stage a job while it waits. The first ``CT_DATA`` or
``SUBMIT`` write that is accepted after reset has its first access cycle in
cycle 3,201 or later. Firmware is expected to poll
``QUEUE_STATUS.CT_CLEARING`` after reset, for about 8.3 us at 384 MHz, before
it loads a code table.

The two writes are refused rather than held with wait states. A transfer
held for up to 3,200 cycles would stall the APB bridge of the controller, and
every peripheral behind it, for the whole clearing. The firmware of an SSD
controller already waits for a ready bit of each block after reset, and it
handles a refused write through ``pslverr`` and ``ERR_STATUS`` as it does for
the other submit refusals. Every transfer therefore keeps its single wait
state.

4. Register map
===============

Registers are 32 bits wide at word-aligned byte offsets. A write must have all
four strobes set. Every transfer has exactly one wait state, as given in the
table below. ``prdata``, ``pready`` and ``pslverr`` are driven from flops, so no
APB input reaches an APB output in the same cycle.

=====  ==========================  ==========  ==============================================
Cycle  Phase                       ``pready``  Block
=====  ==========================  ==========  ==============================================
1      Setup                       low         Read data is captured
2      Access, first cycle         low         Write checks and side effects take place
3      Access, second cycle        high        ``prdata`` and ``pslverr`` are valid, the
                                               transfer completes
=====  ==========================  ==========  ==============================================

A read therefore returns the register as it stood in the setup phase of its
transfer, and a transfer that follows a write sees all of the write's effects.

The block starts a transfer in the first cycle out of reset in which ``psel``
is high and no transfer is in progress, and takes that cycle as the setup
phase whatever ``penable`` shows. A transfer whose setup phase, or part of
whose access phase, falls while the logic is in reset is therefore completed
after reset with one setup cycle and one wait state, and its write takes
effect on the reset state. The same holds for a transfer that is in progress
when reset is asserted: reset undoes whatever its first access cycle did, and
when ``psel`` is still high after reset the transfer is completed again from
a new setup cycle.
``pslverr`` is low in every cycle except the last cycle of a refused transfer.
The access types used below are RO (read only), RW (read and write), WO (write
only, reads return zero), W1C (write one to clear) and WA (write action, the
written data selects the action).

The register map is given in the table below.

=========  ===================  ======  ===================================================
Offset     Name                 Access  Description
=========  ===================  ======  ===================================================
0x000      ``ID``               RO      0x4E594C01
0x004      ``CAPABILITY``       RO      Build options and circulant size
0x008      ``LIMITS``           RO      Code and queue limits
0x010      ``JOB_CFG``          RW      Staged job fields
0x014      ``JOB_LLR0``         RW      LLR table entries 0 to 3
0x018      ``JOB_LLR1``         RW      LLR table entries 4 to 7
0x01C      ``JOB_THR``          RW      Early-decision threshold table
0x020      ``SUBMIT``           WA      Submit the staged job with a tag
0x024      ``QUEUE_STATUS``     RO      Queue occupancy
0x028      ``ABORT``            WA      Abort one job or all jobs
0x02C      ``TAG_RELEASE``      WA      Release a fenced tag
0x030      ``CPL_HEAD0``        RO      Completion queue head, first word
0x034      ``CPL_HEAD1``        RO      Completion queue head, second word
0x038      ``CPL_POP``          WA      Pop the completion queue head
0x040      ``IRQ_STATUS``       RO      Interrupt causes
0x044      ``IRQ_ENABLE``       RW      Interrupt enables
0x048      ``ERR_STATUS``       W1C     Sticky error bits
0x050      ``CT_ADDR``          RW      Code table window address
0x054      ``CT_DATA``          WO      Code table window data
0x080      ``CODE_CFG(n)``      RW      Code slot n header, at 0x080 + 0x20 * n
0x084      ``CODE_DEG(n, w)``   RW      Row degrees, at 0x084 + 0x20 * n + 4 * w, w = 0 to 3
0x100      ``PERF_CTRL``        WA      Performance counter control
0x104      ``PERF_BUSY``        RO      Cycles the core holds a codeword
0x108      ``PERF_USEFUL``      RO      Useful circulants issued
0x10C      ``PERF_STALL``       RO      Read-after-write stall cycles
0x110      ``PERF_POST_WR``     RO      Posterior lane writes by the core
0x114      ``PERF_SIGN_WR``     RO      Sign lane writes
0x118      ``PERF_MAG_WR``      RO      Magnitude record lane writes
0x11C      ``PERF_JOBS``        RO      Completion records pushed
=========  ===================  ======  ===================================================

A read of an unmapped or unaligned offset, a write to an RO register or an
unmapped or unaligned offset, and a write with a strobe clear all complete
with ``pslverr`` set and set ``ERR_STATUS.BAD_ACCESS``. They change nothing
else. Reads of WO and WA registers return zero without an error. Register
bits not named below read zero and ignore writes. ``pprot`` is ignored.

4.1 Identification and limits
-----------------------------

The read-only identification fields are given in the table below.

============  =======  =========================================================
Register      Bits     Field
============  =======  =========================================================
CAPABILITY    8:0      Circulant size Z (``Lanes``)
CAPABILITY    16       Early decision built
CAPABILITY    17       Soft input built
LIMITS        4:0      Maximum block rows (20)
LIMITS        15:8     Maximum block columns (152)
LIMITS        21:16    Maximum nonzeros per block row (40)
LIMITS        28:24    Job queue depth (16)
============  =======  =========================================================

4.2 Job staging and submission
------------------------------

The staged job fields are given in the table below. They keep their values
after a submit, so firmware only rewrites the fields that change.

========  =======  ================  =================================================
Register  Bits     Field             Meaning
========  =======  ================  =================================================
JOB_CFG   1:0      ``code``          Code slot
JOB_CFG   3:2      ``planes``        Sense planes per bit, 1 to 3
JOB_CFG   6:4      ``offset``        Min-sum offset, 0 to 7
JOB_CFG   7        ``ed_enable``     Early decision on
JOB_CFG   15:8     ``limit``         Iteration limit, 0 to 255
JOB_CFG   19:16    ``stall_window``  Stall window in iterations, 0 disables
JOB_LLR0  8k+7:8k  ``llr[k]``        LLR table entry k, k = 0 to 3, two's complement
JOB_LLR1  8k+7:8k  ``llr[k+4]``      LLR table entry k + 4
JOB_THR   8k+6:8k  ``threshold[k]``  Early-decision threshold of iteration k + 1, 0 to 127
========  =======  ================  =================================================

A write of a tag to ``SUBMIT`` bits 7:0 submits the staged descriptor with
that tag. The submit is refused with ``pslverr`` when any of the conditions in
the table below holds. A refused job is not queued, and the sticky bit of the
first condition in table order is set.

=====================================================  ==========================
Condition                                              Sticky bit
=====================================================  ==========================
The code table is being cleared (section 3.1)          ``CT_CLEARING``
16 jobs are outstanding                                ``SUBMIT_FULL``
The tag belongs to an outstanding job                  ``SUBMIT_TAG``
The code slot is not valid                             ``SUBMIT_CODE``
``planes`` is 0, or above 1 without soft input,        ``SUBMIT_FEATURE``
or ``ed_enable`` is set without early decision
The tag is fenced (section 6.3)                        ``SUBMIT_FENCED``
=====================================================  ==========================

A job is outstanding from its accepted submit until its completion record is
pushed into the completion queue.

The fields of ``QUEUE_STATUS`` are given in the table below.

=======  ===============  ===========================================================
Bits     Field            Meaning
=======  ===============  ===========================================================
4:0      ``JOBS``         Outstanding jobs
12:8     ``CPLS``         Completion records waiting
16       ``JOB_FULL``     16 jobs are outstanding
17       ``CPL_EMPTY``    The completion queue is empty
18       ``CT_CLEARING``  The code table is being cleared after reset (section 3.1)
=======  ===============  ===========================================================

4.3 Completion queue
--------------------

The completion queue holds 16 records in completion order. ``CPL_HEAD0`` and
``CPL_HEAD1`` show the oldest record, with the fields in the table below.

=========  =======  ===============  ==========================================
Register   Bits     Field            Meaning
=========  =======  ===============  ==========================================
CPL_HEAD0  7:0      ``tag``          Job tag
CPL_HEAD0  10:8     ``status``       Status code (section 7)
CPL_HEAD0  14:12    ``memory``       Failing memory for PARITY_ERROR, else 0
CPL_HEAD0  23:16    ``iterations``   Iterations used
CPL_HEAD0  31       ``valid``        The queue is not empty
CPL_HEAD1  12:0     ``unsat``        Final unsatisfied-check count
=========  =======  ===============  ==========================================

When the queue is empty both registers read zero. Any write to ``CPL_POP``
removes the head. A pop of an empty queue is refused with ``pslverr``, sets
``ERR_STATUS.POP_EMPTY`` and changes nothing else. A completion that arrives
in the same cycle as a pop is queued behind the remaining records, so a pop
never removes a record that firmware has not seen at the head.

When the completion queue is full, the next completion waits in ``nyl_out``
and the pipeline stalls behind it. Nothing is lost.

4.4 Abort and tag release
-------------------------

A write to ``ABORT`` with bit 8 clear aborts the outstanding job whose tag is
in bits 7:0. With bit 8 set it aborts every outstanding job and bits 7:0 are
ignored. An abort that names no outstanding job (or, with bit 8 set, finds no
job outstanding) sets ``ERR_STATUS.ABORT_MISS``. Aborting a job that is
already aborted has no further effect. The outcome depends on the job's state
as described in section 6.4. A write to ``ABORT`` with all four strobes set
always completes without ``pslverr``, also when it sets ``ABORT_MISS``.

A write to ``TAG_RELEASE`` clears the fence of the tag in bits 7:0. Releasing
a tag that is not fenced has no effect.

4.5 Interrupt and errors
------------------------

``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``. The interrupt causes are
given in the table below.

====  ================  ======================================================
Bit   Cause             Set while
====  ================  ======================================================
0     ``CPL_READY``     The completion queue is not empty
1     ``ERROR``         Any ``ERR_STATUS`` bit is set
====  ================  ======================================================

The sticky error bits of ``ERR_STATUS`` are given in the table below. A bit
is cleared by writing one to it. A clear and a new event in the same cycle
leave the bit set.

====  ===================  ========================================================
Bit   Name                 Set when
====  ===================  ========================================================
0     ``SUBMIT_FULL``      A submit found 16 jobs outstanding
1     ``SUBMIT_TAG``       A submit named an outstanding tag
2     ``SUBMIT_CODE``      A submit named a code slot that is not valid
3     ``SUBMIT_FEATURE``   A submit asked for a plane count or option not built
4     ``SUBMIT_FENCED``    A submit named a fenced tag
5     ``CODE_LOCKED``      A code write was refused because of the slot state
6     ``CODE_HEADER``      A valid bit was set on a header out of range, or a
                           ``CT_DATA`` write to a slot whose valid bit is clear
                           named an entry of 800 or more
7     ``BAD_ACCESS``       Unmapped offset, RO write or partial strobe
8     ``UNKNOWN_FRAME``    An input frame matched no waiting job and was dropped
9     ``ABORT_MISS``       An abort named no outstanding job
10    ``LATE_ABORT``       The completion of a job aborted too late was pushed
11    ``POP_EMPTY``        A pop found the completion queue empty
12    ``CT_CLEARING``      A ``CT_DATA`` or ``SUBMIT`` write met the code table
                           clearing after reset (section 3.1)
====  ===================  ========================================================

``LATE_ABORT`` is set in the cycle the completion record of a job aborted too
late (section 6.4) is pushed into the completion queue, not in the cycle of
the abort. While the record waits for queue space the bit stays clear.

4.6 Code slots
--------------

A code is held in a slot as a header and a table of nonzero circulants. The
header fields are given in the table below.

===============  =======  ===========  ======================================================
Register         Bits     Field        Meaning
===============  =======  ===========  ======================================================
CODE_CFG(n)      4:0      ``rows``     Block rows, 4 to 20
CODE_CFG(n)      15:8     ``cols``     Block columns, rows + 2 to 152 when Z is 32,
                                       rows + 1 to 152 when Z is 64 or more
CODE_CFG(n)      31       ``valid``    The slot can be used by jobs
CODE_DEG(n, w)   6k+5:6k  ``degree``   Degree of block row 5w + k, k = 0 to 4, 4 to 40
===============  =======  ===========  ======================================================

The lower bound of ``cols`` keeps at least one payload bit ahead of the CRC,
because the (cols - rows) x Z information bits end with the 32-bit CRC
(section 5.2).

The table holds the nonzeros of the code in processing order, layer by layer.
Layer l takes the ``degree[l]`` entries that follow those of layers 0 to l-1,
so the code has as many entries as the sum of its row degrees. An entry
holds the block column in bits 7:0 and the shift in bits 15:8. A shift s
places the circulant whose row i has its one in column (i + s) mod Z.
Information block columns come first. The last ``rows`` block columns are
parity columns.

``CT_ADDR`` holds the entry index in bits 9:0 and the code slot in bits
17:16. A write to ``CT_DATA`` writes the entry at ``CT_ADDR`` into both
copies of the code table and then increments the entry index.

A write to ``CT_DATA`` is refused with ``CT_CLEARING`` while the code table
is being cleared after reset (section 3.1). Otherwise a write to ``CT_DATA``
or ``CODE_DEG`` is accepted only while the slot's valid bit is clear
(otherwise ``CODE_LOCKED``), and a ``CT_DATA`` write with an entry index of
800 or more is refused with ``CODE_HEADER``. A ``CT_DATA`` write to a valid
slot is refused with ``CODE_LOCKED`` whatever its index. A write to
``CODE_CFG`` is refused while any outstanding job uses the slot, whatever the
data. A write to ``CODE_CFG`` that sets the valid bit is refused when ``rows``
or ``cols`` is out of range, which includes every header with (cols - rows) x Z
of 32 or less, or when any of the first ``rows`` degrees is out of range. These
range checks do not apply to a write that clears the valid bit. Each refusal
completes with ``pslverr``, sets ``CT_CLEARING``, ``CODE_LOCKED`` or
``CODE_HEADER`` and changes nothing. Writes to a slot that no outstanding job
uses take effect while other codes decode, and never disturb them.

Firmware must write every entry of a code before it sets the valid bit. Each
entry is checked when it is read. An entry whose column is not below ``cols``
or whose shift is not below Z ends the job with PARITY_ERROR, and the memory
field names the code table copy that was read: copy B when the initial
syndrome is computed, copy A while the job decodes. No posterior word is read
or written for that entry, and the next job starts normally. An entry that
has not been written since reset holds the value of the clearing (section
3.1), whose column is past every code, so the walk ends the job with
PARITY_ERROR and memory code 6 (copy B) before the job is decoded.

A block row may hold more than one nonzero in the same block column. The
check equations of that row then hold the modulo-2 sum of those circulants,
so two entries with the same shift cancel, and the initial syndrome and the
convergence test use that sum. The decoder treats each entry as its own edge
of the layered schedule. Every entry of the row reads the column's posterior
before any of them writes it back, the check messages of all of them are
kept, and the write-backs follow table order. Each lane of the column
therefore keeps the value and frozen bit written by the row's last entry on
that column (or by an earlier entry when early decision masks the last write
of the lane), and the posterior updates of the other entries are lost for
that layer. A later layer reads the column only after every write of it has
committed. Such a code decodes worse than its matrix suggests, but the pass
flag still needs a zero syndrome and a matching CRC.

4.7 Performance counters
------------------------

The counters are 32 bits wide and wrap. A write with bit 0 set to
``PERF_CTRL`` clears all of them. ``PERF_BUSY`` counts the cycles in which the
core holds a codeword that it decodes, from the cycle after it takes the bank
to the cycle it hands the bank on. Tokens passed through without decoding do
not count. ``PERF_USEFUL`` counts circulant reads that belong to a layer
whose writes commit. ``PERF_STALL`` counts cycles in which a read was ready but
held by a read-after-write hazard. ``PERF_POST_WR`` and ``PERF_SIGN_WR`` count
lanes written in the posterior banks by the core and in the sign memory.
``PERF_MAG_WR`` adds Z for each layer visit whose last circulant commits its
writes. A record written in a visit that is squashed by a stop, or whose last
circulant fails its Q FIFO parity check, is not counted. ``PERF_JOBS``
counts completion records.

5. Streams
==========

5.1 Input frames
----------------

The input stream carries one frame per job. A beat holds one sense plane of
one block column, with bit i of ``s_axis_tdata`` for codeword bit c * Z + i.
The planes of column c come on consecutive beats, plane 0 (the hard read)
first. A frame of a job with p planes on a code with n block columns has
exactly n * p beats, with ``s_axis_tlast`` on the last. ``s_axis_tid`` is
sampled on the first beat of a frame and ignored on the others. As in
AXI4-Stream, once ``s_axis_tvalid`` is high it must stay high, with the beat
unchanged, until the beat is accepted.

Each bit is mapped through the job's LLR table. The table index of a bit is
``{plane2, plane1, plane0}`` with absent planes taken as zero, so a hard read
uses entries 0 and 1. A negative LLR means the bit is more likely a one.

5.2 Output frames
-----------------

The output stream carries the information bits of a decoded job, one beat per
information block column (``cols - rows`` beats), bit i of ``m_axis_tdata`` on
beat c holding the hard decision of codeword bit c * Z + i. Every beat of a
frame carries the job tag on ``m_axis_tid``. ``m_axis_tuser`` is the pass flag
on the TLAST beat and zero on other beats.

The information bits are read as bytes, byte k holding bits 8k to 8k + 7 with
bit 8k as its least significant bit. The last four bytes hold a CRC-32 over
all the bytes before them, least significant byte first. The CRC is the IEEE
802.3 CRC-32 (reflected, initial value and final XOR 0xFFFFFFFF), so an
all-zero payload never passes. The pass flag is set only when the decoder
converged (zero syndrome) and the CRC matches.

A frame is streamed for the statuses SUCCESS, CRC_FAIL, LIMIT and STALL. No
frame is streamed for ABORTED, PARITY_ERROR and INPUT_ERROR, except when the
frame had already started, which means that at least one of its beats has
been presented. Such a frame is closed early: the next beat is presented as
the TLAST beat with zero data and the pass flag clear. A beat
that has been presented never changes. ``nyl_out`` checks parity before a beat
is presented, so a corrupted word is never sent as data.

5.3 Input timing
----------------

``s_axis_tready`` is driven from a flop. Between frames it is raised as soon
as the oldest waiting job can be taken, before the first beat of the next
frame is seen. A first beat whose TID is that job's tag is accepted in the
cycle it is presented and starts loading the job in the same cycle. A frame
of n * p beats sent at full rate therefore takes exactly n * p cycles (144
for the default code with hard input), and the first beat of the next frame
can be accepted in the cycle after the TLAST beat, with no idle cycle between
frames.

``s_axis_tready`` is high in cycle c + 1 when all of the conditions below
hold in cycle c:

* no frame is in progress at the end of cycle c, because none had started or
  because its TLAST beat is accepted in cycle c (a held first beat, described
  below, counts as a frame in progress until it is resolved);
* the oldest job that ``nyl_ingest`` has not yet taken is QUEUED and not
  aborted;
* ``nyl_ingest`` takes no job in cycle c;
* the posterior bank next in turn is FREE at the end of cycle c.

``nyl_ingest`` takes a job in the cycle it loads the first beat of the job's
frame, in the cycle it ends the job with INPUT_ERROR because a later frame
arrived, and in the cycle it passes on a job aborted while QUEUED.
Banks are claimed in strict alternation, one per job in submission order, and
a bank is FREE again at the latest in the cycle the completion record of its
job is pushed. The last condition therefore holds whenever the job submitted
two places ahead of the waiting one is DONE, for example when the waiting job
has at most one outstanding job ahead of it.

When ``s_axis_tready`` is high between frames, a first beat with any other TID
is accepted as well and is held inside the block while its tag is looked up.
``s_axis_tready`` stays low while the beat is held. The beat then loads its
job once the jobs ahead of it have completed INPUT_ERROR, or starts the
discard of its frame when its tag names no waiting job. When no job can be
taken at once, ``s_axis_tready`` stays low between frames and a first beat
waits while its tag is looked up. It is then accepted and its frame discarded
when its tag is fenced, or when a job waits and the tag names no waiting job.
These cases take a few cycles more than a frame that matches.

6. Jobs
=======

6.1 Job life
------------

A job moves through the states QUEUED, LOADING, READY, DECODING, OUTPUT and
DONE. It is QUEUED from its submit until ``nyl_ingest`` takes it, LOADING
while its frame loads into a posterior bank, READY until the core takes the
bank, DECODING while the core holds the bank, OUTPUT while its frame streams
and DONE once its completion record is in the completion queue. The record
of a job that streams a frame is pushed after its TLAST beat has been
accepted. Jobs are loaded, decoded, streamed and completed in submission
order. A codeword that is clean on arrival goes from READY to OUTPUT with
zero iterations, but still waits for the jobs ahead of it.

6.2 Frame matching
------------------

Frames are matched to jobs by tag. A job is waiting for its frame while it is
QUEUED and not aborted. A frame that arrives on the input:

* loads the oldest waiting job when its tag is that job's tag;
* when its tag belongs to a later waiting job, first completes every job
  ahead of that one with INPUT_ERROR (frame missing), in order, and then loads
  it;
* when its tag matches no waiting job, is accepted and discarded up to its
  TLAST beat and sets ``UNKNOWN_FRAME``.

A frame whose length is wrong (TLAST before n * p beats, or no TLAST on beat
n * p) ends its job with INPUT_ERROR. The rest of the frame is discarded up to
its TLAST beat, so the next frame starts clean.

Between frames, ``s_axis_tready`` is low while no job is waiting, except that
a frame whose first beat carries a fenced tag is accepted and discarded at any
time. Once its first beat has been matched or its discard has started, the
beats of a frame are accepted without wait states. A discarded
frame with a fenced tag also sets ``UNKNOWN_FRAME``, which firmware that
fenced the tag can expect.

6.3 Tag fences
--------------

A tag is fenced when its job ends before its frame began: the job is aborted
while QUEUED, or it is flushed because a later frame arrived first. A flushed
job completes INPUT_ERROR, also when an abort of the job has its access cycle
in the cycle it is flushed or later, and its tag is fenced from the cycle
after the flush. A ``TAG_RELEASE`` of the tag in the flush cycle or the cycle
after it therefore leaves the tag fenced. Firmware learns of the flush from
the INPUT_ERROR record, which is pushed later.
The stale frame may still be in the channel, so a submit of a fenced tag is
refused. The fence is cleared when a frame with that tag is discarded, or when
firmware writes the tag to ``TAG_RELEASE`` after it has flushed the channel.
Fences are cleared by reset.

6.4 Abort outcomes
------------------

An abort sets the job's abort flag. Its outcome depends on the state of the
job, as given in the table below. An aborted job completes exactly once and in
order.

=========  ===================================================================
State      Outcome
=========  ===================================================================
QUEUED     Completes ABORTED without its frame. The tag is fenced.
LOADING    Completes ABORTED. The rest of the frame is discarded.
READY      Completes ABORTED without entering the core.
DECODING   Stops at the next layer boundary. The bank is released after the
           core drains. Completes ABORTED.
OUTPUT     Before ``nyl_out`` takes the TLAST beat, the frame closes early
           (or is not sent, when no beat was presented yet) and the job
           completes ABORTED. From the cycle it takes the TLAST beat, which
           is the cycle before that beat is first shown on ``m_axis``, the
           abort is too late, also while the completion waits for queue
           space. The job then completes with its status, which agrees
           with the pass flag already streamed, and ``LATE_ABORT`` is set
           when its record is pushed.
DONE       The job is no longer outstanding. ``ABORT_MISS`` is set.
=========  ===================================================================

``nyl_out`` takes a beat in the cycle before the beat is first shown on
``m_axis``, whatever the backpressure, because the output register loads
only when it is empty or its beat is accepted. For an abort, the cycle that
counts is its first access cycle, and its effect reaches ``nyl_out`` in the
next cycle. A data beat taken in the abort's own access cycle is therefore
shown, and an early close presents its TLAST beat after it.

A parity error at the head of the output buffer (section 6.6) closes a
started frame with a TLAST close beat, and the same rule applies to that
beat. An abort whose access cycle is before the cycle ``nyl_out`` takes the
close beat wins, also when the parity error was already waiting at the head
of the buffer behind backpressure. The job then completes ABORTED and the
memory field is 0. An abort from the cycle the close beat is taken is too
late. The job completes PARITY_ERROR with memory 1 (posterior bank) and
``LATE_ABORT`` is set when its record is pushed. When no beat has been shown,
the frame is dropped in the first cycle the parity error is at the head of
the buffer. An abort whose access cycle is before that cycle wins in the
same way, and a later abort sets no error bit.

An abort of an outstanding job sets neither ``ABORT_MISS`` nor
``LATE_ABORT`` in the following cases, and the job keeps its status:

* the job reaches ``nyl_out`` with status INPUT_ERROR, PARITY_ERROR or
  ABORTED, streams no frame and its record waits to be pushed;
* a parity error dropped the job's frame before any beat was shown (the job
  completes PARITY_ERROR with memory 1) and its record waits to be pushed;
* the job is already aborted.

6.5 Requests that meet
----------------------

Where two requests meet on one resource, the outcome is given in the table
below. For an APB request, the cycle is the first cycle of its access phase,
in which its checks and side effects take place. A job is taken by
``nyl_ingest`` in the cycles listed in section 5.3.

==========================================================  =========================================================
Requests                                                    Outcome
==========================================================  =========================================================
Submit while 16 jobs are outstanding                        Refused, ``SUBMIT_FULL``
Submit of a tag that is outstanding                         Refused, ``SUBMIT_TAG``
Submit or ``CT_DATA`` write in the last clearing cycle      Refused, ``CT_CLEARING`` (section 3.1)
Submit or ``CT_DATA`` write in the cycle after it           Not affected by the clearing
Submit in the cycle a job with the same tag completes       The completion is seen first, so the submit is accepted
Submit in the cycle the queue stops being full              The completion is seen first, so the submit is accepted
Code write to a slot used by an outstanding job             Refused, ``CODE_LOCKED``, nothing changes
Code write to another slot while a code decodes             Takes effect, the decode is unaffected
Pop of an empty completion queue                            Refused, ``POP_EMPTY``
Pop in the cycle a completion is pushed                     The head is removed, the new record is kept
Abort in the cycle the job's completion is pushed           The job is DONE, ``ABORT_MISS``
Abort in OUTPUT in the cycle before TLAST is shown          Too late (``nyl_out`` takes TLAST in this cycle), ``LATE_ABORT``, decode status kept
Abort of a job in OUTPUT in the cycle its TLAST is shown    Too late, ``LATE_ABORT``, decode status kept
Abort in OUTPUT in the cycle a data beat is taken           The beat is shown, then the TLAST close beat, ABORTED
Abort before a waiting parity close beat is taken           The abort wins, ABORTED, memory 0 (section 6.4)
Abort in the cycle a parity close beat is taken             Too late, ``LATE_ABORT``, PARITY_ERROR, memory 1
Abort of a job whose record waits with no frame shown       Status kept (ABORTED, INPUT_ERROR or PARITY_ERROR), no error bit
Write to ``ABORT`` that sets ``ABORT_MISS``                 Completes without ``pslverr``
Two frames for one waiting tag                              The first loads the job, the second is discarded
``ERR_STATUS`` clear in the cycle its bit is set again      The bit stays set
Submit in the cycle a frame clears the tag's fence          Refused, ``SUBMIT_FENCED`` (fences as at cycle start)
``CODE_CFG`` write in the cycle the slot's last job ends    The completion is seen first, so the write is accepted
Fence set and cleared for one tag in the same cycle         The tag stays fenced
``TAG_RELEASE`` in the cycle after a flush                  The fence is set in that cycle, so the tag stays fenced
Abort of a QUEUED job in the cycle its first beat loads it  Treated as LOADING, ABORTED, the tag is not fenced
Abort of a QUEUED job in the cycle it is flushed            INPUT_ERROR, the tag stays fenced (section 6.3)
``TAG_RELEASE`` while the fenced job is still outstanding   The fence is removed
==========================================================  =========================================================

6.6 Parity errors
-----------------

Every memory word carries one parity bit per write granule, and parity is
checked on every read whose data is used. A parity error ends the job that
owns the data with PARITY_ERROR and records the failing memory in the
completion record. A parity error in code table copy B fails the job whose
initial syndrome is being computed, which is the job whose frame has just
ended, not the job whose frame is loading. One in copy A, the sign memory, the magnitude memory, the Q FIFO or
the posterior bank held by the core fails the job being decoded, which stops
at the next layer boundary. One in the bank being streamed closes the frame
early. A code table entry whose column or shift is out of range (section 4.6) is
treated as a parity error of the copy that read it. No parity error is raised on a word that was not written
for its current use. While a job decodes, no posterior, sign or magnitude
word is written with a value computed from a word that failed parity. A layer
visit whose read pass sees a parity error, in any of these memories or in
copy A, writes nothing, and the performance counters count none of its
writes. The initial syndrome is computed only for a job whose
full frame was loaded, so a job that ends without its full frame (aborted while LOADING,
or a frame of the wrong length) reads no bank word and completes ABORTED or
INPUT_ERROR.

7. Status codes
===============

The status codes of a completion record are given in the table below.

=====  ================  ==========================================================
Code   Name              Meaning
=====  ================  ==========================================================
0      ``SUCCESS``       Converged with zero syndrome and a matching CRC
1      ``CRC_FAIL``      Converged, but the CRC does not match
2      ``LIMIT``         The iteration limit was reached without convergence
3      ``STALL``         The unsatisfied-check count stopped falling
4      ``ABORTED``       Aborted by firmware
5      ``PARITY_ERROR``  A memory parity error or a code table entry out of range,
                         see the memory field
6      ``INPUT_ERROR``   Frame missing, or frame of the wrong length
=====  ================  ==========================================================

The memory codes of the completion record are given in the table below.

=====  ====================
Code   Memory
=====  ====================
0      None
1      Posterior bank
2      Sign memory
3      Magnitude memory
4      Q FIFO
5      Code table copy A
6      Code table copy B
=====  ====================

For SUCCESS and CRC_FAIL, ``iterations`` is the iteration in which the
decoder converged and ``unsat`` is zero. For LIMIT and STALL, ``iterations``
is the number of iterations run and ``unsat`` is the unsatisfied-check count
of the last full iteration (the initial count when no iteration ran). For
ABORTED, PARITY_ERROR and INPUT_ERROR both fields are zero. The exact rules
are in the algorithm specification, section 5.
