..
   ==========================================================================
   trk_interface.rst
   Tracking engine ports, registers, streams and ordering rules
   ==========================================================================

===================================================
Nylon-LDPC Read-Threshold Tracking Engine Interface
===================================================

1. Overview
===========

The read-threshold tracking engine (``nyl_trk_top``) keeps 256 tracking
contexts. A context stands for one read level of a group of pages that drift
together, and firmware chooses the grouping. For each decoded page that
firmware submits as a job, the engine compares the raw sense planes with the
decoded bits, counts the cells that each read level put on the wrong side,
estimates where the optimal read level now lies and moves the context's
tracked offset toward it. The channel controller fetches a context's tracked
offset through the lookup port before each read. Firmware reads and writes
contexts over APB. Jobs complete exactly once and in submission order.

The engine has one clock (``clk``, 384 MHz nominal) and one active-low
asynchronous reset (``rst_n``). It is usable without the decoder and shares
only its helper modules and its plane encoding. The fixed-point algorithm is
given in the Tracking Engine Algorithm Specification.

Voltages are in DAC steps of the NAND read-offset register. They are signed
8-bit integers at the ports and in job fields, and the tracked offset and the
page estimate carry four fractional bits (two's complement, 12 bits, a value
of 16 is one DAC step).

2. Ports
========

The ports of ``nyl_trk_top`` are listed in the table below. All ports are
synchronous to ``clk``.

=====================  =====  =====  ==============================================
Port                   Dir    Width  Description
=====================  =====  =====  ==============================================
``clk``                in     1      Clock
``rst_n``              in     1      Reset, active low (section 3)
``psel``               in     1      APB4 select
``penable``            in     1      APB4 enable
``pwrite``             in     1      APB4 write
``paddr``              in     12     APB4 byte address
``pwdata``             in     32     APB4 write data
``pstrb``              in     4      APB4 write strobes
``pprot``              in     3      APB4 protection (ignored)
``prdata``             out    32     APB4 read data
``pready``             out    1      APB4 ready
``pslverr``            out    1      APB4 error
``s_axis_tvalid``      in     1      Input stream valid
``s_axis_tready``      out    1      Input stream ready, driven from a flop
``s_axis_tdata``       in     256    Decoded bits or one sense plane of one block column
``s_axis_tlast``       in     1      Last beat of a frame
``s_axis_tid``         in     8      Job tag, sampled on the first beat of a frame
``lkp_valid``          in     1      Lookup request valid
``lkp_ready``          out    1      Lookup request ready
``lkp_ctx``            in     8      Context of the lookup
``lkp_rsp_valid``      out    1      Lookup response valid
``lkp_rsp_offset``     out    8      Tracked offset rounded to a DAC step, two's complement
``lkp_rsp_error``      out    1      The context is not valid or its word failed parity
``irq``                out    1      Interrupt, level, active high
=====================  =====  =====  ==============================================

The engine has no build options.

3. Reset
========

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the logic leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. The engine has one clock domain, so this reset is the
reset of the whole engine.

``rst_n`` may be asserted at any time while no peer of the engine runs on
``clk``, for example at power-up. While peers run on ``clk``, ``rst_n`` must
be asserted from a flop clocked by ``clk`` and must reach the port within
260.4 ps (10 % of the 2,604 ps period) of the rising edge that launches it.
``pready``, ``pslverr``, ``s_axis_tready``, ``irq``, ``lkp_ready`` and
``lkp_rsp_valid`` then fall in that cycle, before the next rising edge, so
no flop of a peer samples them while they change. The layout flow times
the path from ``rst_n`` through the clear of the synchronizer and the reset
tree to the output ports of the routed engine at both corners (Nylon-LDPC
Implementation on ASAP7, section 2.3). The release of ``rst_n`` may come at
any time, because the synchronizer resolves it.

Reset empties the job queue and the completion queue, clears every sticky
error bit, the interrupt enables, the staged job fields, the valid flag of
every context, ``CTX_WDATA0``, ``CTX_WDATA1``, ``CTX_RDATA0``,
``CTX_RDATA1`` and ``CTX_STATUS``, and cancels a context command in
progress. The context table memory is not reset. A context whose valid flag
is clear is treated as not written, whatever its memory word holds. Jobs
that were outstanding when reset was asserted never complete.

While the logic is in reset, and until its synchronized reset is released:

* ``pready`` is low, so an APB transfer started in the first cycles after
  ``rst_n`` rises is held in its access phase until the engine is out of
  reset, and then completes normally;
* ``s_axis_tready`` and ``lkp_ready`` are low, so no input beat and no lookup
  is accepted;
* ``lkp_rsp_valid`` and ``irq`` are low.

A lookup accepted before reset is asserted whose response had not been given
gets no response. A frame that was partly sent when reset was asserted must
be sent again from its first beat.

4. Register map
===============

Registers are 32 bits wide at word-aligned byte offsets. A write must have all
four strobes set. The APB timing is that of the decoder. Every transfer has
exactly one wait state, as given in the table below, and ``prdata``,
``pready`` and ``pslverr`` are driven from flops.

=====  ==========================  ==========  ==============================================
Cycle  Phase                       ``pready``  Engine
=====  ==========================  ==========  ==============================================
1      Setup                       low         Read data is captured
2      Access, first cycle         low         Write checks and side effects take place
3      Access, second cycle        high        ``prdata`` and ``pslverr`` are valid, the
                                               transfer completes
=====  ==========================  ==========  ==============================================

A read therefore returns the register as it stood in the setup phase of its
transfer, and a transfer that follows a write sees all of the write's
effects. The engine starts a transfer in the first cycle out of reset in
which ``psel`` is high and no transfer is in progress, and takes that cycle as
the setup phase whatever ``penable`` shows. A transfer in progress when reset
is asserted is completed again from a new setup cycle after reset when
``psel`` is still high. A setup phase that is not followed by its access
phase, which APB4 does not allow, has no effect on the engine. ``pslverr``
is low in every cycle except the last cycle of a refused transfer. The
access types are RO (read only), RW (read and write), WA (write action,
reads return zero) and W1C (write one to clear).

The register map is given in the table below.

=========  ===================  ======  ===================================================
Offset     Name                 Access  Description
=========  ===================  ======  ===================================================
0x000      ``ID``               RO      0x4E595401
0x004      ``CAPABILITY``       RO      Engine limits
0x010      ``JOB_CFG``          RW      Staged job context, planes, columns, update enable
0x014      ``JOB_LEVEL``        RW      Staged read offset and minimum error count
0x018      ``JOB_SOFT0``        RW      Staged offsets of levels 0 to 2
0x01C      ``JOB_SOFT1``        RW      Staged offsets of levels 4 to 6
0x020      ``SUBMIT``           WA      Submit the staged job with a tag
0x024      ``QUEUE_STATUS``     RO      Queue occupancy
0x028      ``ABORT``            WA      Abort every outstanding job
0x030      ``CPL_HEAD0``        RO      Completion queue head, first word
0x034      ``CPL_HEAD1``        RO      Completion queue head, second word
0x038      ``CPL_HEAD2``        RO      Completion queue head, third word
0x03C      ``CPL_POP``          WA      Pop the completion queue head
0x040      ``IRQ_STATUS``       RO      Interrupt causes
0x044      ``IRQ_ENABLE``       RW      Interrupt enables
0x048      ``ERR_STATUS``       W1C     Sticky error bits
0x050      ``CTX_CMD``          WA      Read or write one context
0x054      ``CTX_STATUS``       RO      Context command state and read result
0x058      ``CTX_WDATA0``       RW      Context word to write, bits 30:0
0x05C      ``CTX_WDATA1``       RW      Context word to write, bits 62:31
0x060      ``CTX_RDATA0``       RO      Context word read, bits 30:0
0x064      ``CTX_RDATA1``       RO      Context word read, bits 62:31
=========  ===================  ======  ===================================================

A read of an unmapped or unaligned offset, a write to an RO register or an
unmapped or unaligned offset, and a write with a strobe clear all complete
with ``pslverr`` set and set ``ERR_STATUS.BAD_ACCESS``. They change nothing
else. Reads of WA registers return zero without an error. Register bits not
named below read zero and ignore writes. ``pprot`` is ignored.

4.1 Identification
------------------

``CAPABILITY`` holds the engine limits given in the table below.

==========  =====  ===================================
Register    Bits   Field
==========  =====  ===================================
CAPABILITY  8:0    Contexts (256)
CAPABILITY  15:12  Job queue depth (8)
CAPABILITY  19:16  Completion queue depth (8)
CAPABILITY  21:20  Maximum planes (3)
CAPABILITY  31:24  Maximum block columns (152)
==========  =====  ===================================

4.2 Job staging and submission
------------------------------

The staged job fields are given in the table below. They keep their values
after a submit, so firmware only rewrites the fields that change.

=========  =====  ===============  ==========================================================
Register   Bits   Field            Meaning
=========  =====  ===============  ==========================================================
JOB_CFG    7:0    ``ctx``          Context number
JOB_CFG    9:8    ``planes``       Sense planes per cell P, 1 to 3
JOB_CFG    12     ``update``       Update enable. When clear the context is not written
JOB_CFG    23:16  ``cols``         Block columns of the page, 1 to 152
JOB_LEVEL  7:0    ``read_offset``  Offset of the hard level used by the read, DAC steps
JOB_LEVEL  15:8   ``min_err``      Minimum error count, 1 to 255
JOB_SOFT0  7:0    ``soft[0]``      Offset of level 0 from the hard level, DAC steps
JOB_SOFT0  15:8   ``soft[1]``      Offset of level 1 from the hard level
JOB_SOFT0  23:16  ``soft[2]``      Offset of level 2 from the hard level
JOB_SOFT1  7:0    ``soft[3]``      Offset of level 4 from the hard level
JOB_SOFT1  15:8   ``soft[4]``      Offset of level 5 from the hard level
JOB_SOFT1  23:16  ``soft[5]``      Offset of level 6 from the hard level
=========  =====  ===============  ==========================================================

Offsets are two's complement. Level 3 is the hard level, with offset 0. The
levels a job uses follow from ``planes`` as in the decoder's page model: level
3 alone for P = 1, levels 1, 3 and 5 for P = 2, and all seven levels for
P = 3. Offsets of levels that the job does not use are ignored.

A write of a tag to ``SUBMIT`` bits 7:0 submits the staged job with that tag.
The submit is refused with ``pslverr`` when any of the conditions in the
table below holds. A refused job is not queued, and the sticky bit of the
first condition in table order is set.

==============================================================  ==================
Condition                                                       Sticky bit
==============================================================  ==================
8 jobs are outstanding                                          ``SUBMIT_FULL``
The tag belongs to an outstanding job                           ``SUBMIT_TAG``
``planes`` is 0, ``cols`` is 0 or above 152, ``min_err`` is 0,  ``SUBMIT_RANGE``
or the offsets of the levels used are not strictly ascending
(level 0 lowest)
==============================================================  ==================

A job is outstanding from its accepted submit until its completion record is
pushed into the completion queue. ``QUEUE_STATUS`` holds the number of
outstanding jobs in bits 3:0, the number of completion records waiting in
bits 11:8, 8 jobs outstanding in bit 16 and completion queue empty in bit 17.

4.3 Completion queue
--------------------

The completion queue holds 8 records in completion order. ``CPL_HEAD0`` to
``CPL_HEAD2`` show the oldest record, with the fields in the table below.

=========  =====  ==============  ============================================================
Register   Bits   Field           Meaning
=========  =====  ==============  ============================================================
CPL_HEAD0  7:0    ``tag``         Job tag
CPL_HEAD0  15:8   ``ctx``         Context number
CPL_HEAD0  18:16  ``status``      Status code (section 7)
CPL_HEAD0  31     ``valid``       The queue is not empty
CPL_HEAD1  15:0   ``e10``         Cells decoded 0 that read below the hard level
CPL_HEAD1  31:16  ``e01``         Cells decoded 1 that read at or above the hard level
CPL_HEAD2  11:0   ``estimate``    Page estimate from the hard level, 4 fractional bits
CPL_HEAD2  27:16  ``offset``      Tracked offset of the context after the job, 4 fractional bits
=========  =====  ==============  ============================================================

Which fields a record fills depends on its status, as given in section 7.
When the queue is empty every head register reads zero. Any write to
``CPL_POP`` removes the head. A pop of an empty queue is refused with
``pslverr``, sets ``ERR_STATUS.POP_EMPTY`` and changes nothing else. A
completion pushed in the same cycle as a pop is queued behind the remaining
records.

The estimator reserves a completion queue entry before it reads a job's
context, so a completion record is never held back once the context has been
read. While the queue is full, the next job waits before its context read.

4.4 Abort
---------

Any write to ``ABORT`` with all four strobes set aborts every outstanding job.
It always completes without ``pslverr``, and an abort with no job outstanding
has no effect. The outcomes are given in section 6.3.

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
0     ``SUBMIT_FULL``      A submit found 8 jobs outstanding
1     ``SUBMIT_TAG``       A submit named an outstanding tag
2     ``SUBMIT_RANGE``     A submit had a field out of range
3     ``BAD_ACCESS``       Unmapped offset, RO write or partial strobe
4     ``UNKNOWN_FRAME``    An input frame whose tag was not the offered job's was
                           discarded
5     ``POP_EMPTY``        A pop found the completion queue empty
6     ``CTX_BUSY``         A context command was written while one was in progress
====  ===================  ========================================================

4.6 Context access
------------------

A context word holds the fields given in the table below. Bits 30:0 of the
word are ``CTX_WDATA0`` and ``CTX_RDATA0`` bits 30:0, and bits 62:31 are
``CTX_WDATA1`` and ``CTX_RDATA1`` bits 31:0.

=====  ============  ========================================================================
Bits   Field         Meaning
=====  ============  ========================================================================
7:0    ``lower``     Lower limit of the tracked offset, DAC steps, two's complement
15:8   ``upper``     Upper limit of the tracked offset, DAC steps, two's complement
27:16  ``offset``    Tracked offset, 4 fractional bits, two's complement
30:28  ``gain``      Gain shift g, 0 to 7
40:31  ``sigma``     Spread of the cell voltages, DAC steps, 4 fractional bits, unsigned
48:41  ``max_step``  Largest change of the offset per page, DAC steps, 4 fractional bits, unsigned
62:49  ``pages``     Pages that updated the context, saturating at 16,383
=====  ============  ========================================================================

A write to ``CTX_CMD`` starts a context command: bits 7:0 name the context,
and bit 8 set writes the word held in ``CTX_WDATA0`` and ``CTX_WDATA1`` while
bit 8 clear reads the context. ``CTX_STATUS`` bit 0 (``busy``) is set from the
write to ``CTX_CMD`` until the command has finished. A write to ``CTX_CMD``
while ``busy`` is set is refused with ``pslverr`` and sets
``ERR_STATUS.CTX_BUSY``. ``CTX_WDATA0`` and ``CTX_WDATA1`` may be rewritten
while a write command is in progress, because the word is taken with the
command.

A write command has finished when the word has landed in the table. Landing
sets the context's valid flag, and the word is stored with fresh parity. A
write may be held for as long as the estimator's job on the same context
lasts (section 6.4), so ``busy`` can stay set for up to one job. A read
command has finished when ``CTX_RDATA0``, ``CTX_RDATA1`` and the read result
bits of ``CTX_STATUS`` hold the context, which takes at most 4 cycles after
the access cycle of the ``CTX_CMD`` write. The fields of ``CTX_STATUS`` are
given in the table below.

==========  =====  ==============  ==========================================================
Register    Bits   Field           Meaning
==========  =====  ==============  ==========================================================
CTX_STATUS  0      ``busy``        A command is in progress
CTX_STATUS  1      ``invalid``     The last read found the context's valid flag clear
CTX_STATUS  2      ``perr``        The last read found a parity error in the word of a valid
                                   context
CTX_STATUS  15:8   ``ctx``         Context of the last command
==========  =====  ==============  ==========================================================

A read returns the stored word whatever its valid flag and parity, so that
firmware can inspect it. ``invalid`` and ``perr`` are cleared by the next read
command.

5. Streams and lookups
======================

5.1 Input frames
----------------

Each job has one frame on ``s_axis``, tagged with the job's tag on
``s_axis_tid``. For every block column of the page, from column 0 up, the
frame carries one beat of decoded bits followed by one beat per sense plane,
plane 0 first, so a frame has ``cols x (1 + planes)`` beats. Bit i of a beat
belongs to cell i of the column. In the decoded beat a bit is 1 where the
cell stores 1, the lower voltage level. The planes are encoded exactly as the
decoder's input (decoder algorithm specification, page model section), so a
cell reads below level j as given in the table below, where p0, p1 and p2 are
its bits of planes 0 to 2.

=====  ================================  ============
Level  Cell reads below the level when   Used with P
=====  ================================  ============
0      p0 and not p1 and not p2          3
1      p0 and not p1                     2, 3
2      p0 and not (p1 and not p2)        3
3      p0                                1, 2, 3
4      p0 or (p1 and not p2)             3
5      p0 or p1                          2, 3
6      p0 or p1 or p2                    3
=====  ================================  ============

The counts of a page are n1 (cells decoded 1), n0 (cells decoded 0) and, for
every level j used, e10[j] (cells decoded 0 that read below level j) and
e01[j] (cells decoded 1 that read at or above level j).

5.2 Frame matching
------------------

The engine offers its input to the oldest outstanding job whose frame has not
started, the offered job. A frame whose first beat carries the offered job's
tag is that job's frame. A frame whose first beat carries another tag is
discarded up to and including its TLAST beat and sets
``ERR_STATUS.UNKNOWN_FRAME``, and the offered job keeps waiting. A frame of
the wrong length ends its job INPUT_ERROR: a TLAST beat before beat
``cols x (1 + planes)``, or beat ``cols x (1 + planes)`` without TLAST, in
which case the rest of the frame is discarded up to and including its TLAST
beat. An aborted job that is offered before its frame started is taken
without a frame.

5.3 Input timing
----------------

``s_axis_tready`` is driven from a flop. It is high in every cycle in which a
frame is being counted or discarded. Between frames it is high while a job is
offered and the engine can take a new page, and low while no job is offered or
the offered job is aborted. A page waits for the estimator from the TLAST beat
of its frame until the estimator takes it, and the estimator holds a taken
page for 2, 6 and 14 cycles (1, 2 and 3 planes) or until its record is pushed,
if that comes first. The frame of a job of at least 16 columns is taken while
at most two pages wait or are held. The frame of a shorter job is taken while
no page waits, or while one waits and the estimator is ready for it. The estimator's cycles per job are given in the Tracking Engine Algorithm
Specification, so shorter frames can see ``s_axis_tready`` low for up to that
many cycles per job ahead, and one cycle more. The extra cycle comes from the
page handoff, because a page reaches the estimator 3 cycles after its TLAST
beat at the earliest, and a frame of one column and one plane lasts 2 beats.
With frames of at least 16 columns sent back to back,
``s_axis_tready`` is high in the cycle after the TLAST beat of one frame, so no
cycle is lost between them, for any mix of plane counts and after any
shorter frames that are complete. When the run starts with no page waiting,
this holds while each job waits at most 12 cycles for completion queue room
and its context read. After shorter frames such waits can cost up to 15
cycles between two frames of the run.

A frame cut short, of a job of at least 16 columns, between shorter frames
and such a run is the exception. Its page takes a page slot without counts,
so up to 11 cycles can be lost between the first two complete frames of the
run behind it, and up to 23 when jobs wait 12 cycles each. The frame after
the cut frame itself can wait up to 14 cycles, and a frame behind two or more
cut frames in a row as long as a shorter frame can.

A completion record becomes visible at ``CPL_HEAD0`` at most 100 cycles after
the TLAST beat of its frame is taken, when the completion queue has room.

5.4 Lookups
-----------

A lookup is accepted in a cycle with ``lkp_valid`` and ``lkp_ready`` high,
and one lookup can be accepted every cycle. Its response is given exactly 3
cycles later: a lookup accepted in cycle n has ``lkp_rsp_valid`` high in cycle
n + 3, whatever ``lkp_valid`` and ``lkp_ready`` do in between. The response
carries the context's tracked offset rounded to the nearest DAC step, a half
step rounded up (toward plus infinity), and saturated to -128 to 127. When
the context's valid flag is clear or its word fails parity, ``lkp_rsp_error``
is high and ``lkp_rsp_offset`` is zero.

The lookup shares the table's read port with the estimator and APB context
reads, which take it first. ``lkp_ready`` is low in a cycle in which the
estimator or an APB read command takes the read port, and high in every other
cycle from the second cycle out of reset. It is driven from a flop in that
first cycle, so that the release of the synchronized reset, which fans out
to every flop of the engine, does not reach an output port. A lookup
therefore waits at most one cycle per estimator job and one per APB read
command. A lookup sees every context write that has landed before the cycle
in which it is accepted, and a lookup accepted in the cycle a write lands
sees that write too.

6. Jobs
=======

6.1 Job life
------------

A submitted job is QUEUED until it is offered and its frame starts. It is
then COUNTING while its frame is counted, WAITING while its counts wait for
the estimator, and ESTIMATING while the estimator works on it. The estimator
takes one job at a time. It reserves a completion queue entry, reads the
job's context, computes the page estimate and the update, writes the context
when the job's status is UPDATED or ONE_SIDED, and pushes the completion
record into the reserved entry. The job is then DONE.

A job reads its context only after the previous job's context write has
landed. An INPUT_ERROR or ABORTED job reads and writes no context.

6.2 Job statuses
----------------

The status of a job that is not aborted is the first of the rules in the
table below that applies.

==============================================================  ==============
Rule                                                            Status
==============================================================  ==============
The frame had the wrong length                                  INPUT_ERROR
The context's valid flag is clear                               NO_CONTEXT
The context word failed parity                                  PARITY_ERROR
The page is clean (algorithm specification)                     CLEAN
``update`` is clear                                             NO_UPDATE
The page is one-sided (algorithm specification)                 ONE_SIDED
Otherwise                                                       UPDATED
==============================================================  ==============

Only UPDATED and ONE_SIDED write the context. The write stores the new
tracked offset, increments ``pages`` (saturating) and keeps every other
field.

6.3 Abort outcomes
------------------

The abort takes effect in the access cycle of the ``ABORT`` write, the abort
cycle. Every job that is outstanding in that cycle ends ABORTED, except a job
whose context write was issued before or in the abort cycle, which completes
with its own status. An ABORTED job writes no context. The records of aborted
jobs are pushed in order, each when the completion queue has room. Records
already in the completion queue keep their status. A frame that is being
counted in the abort cycle is discarded up to and including its TLAST beat,
with ``s_axis_tready`` high, also when no job is left to offer. A job
submitted after the abort cycle is not aborted, and the first frame after
the discarded one is matched to it as usual.

6.4 Context ownership
---------------------

From the cycle the estimator's read of a job's context is issued until the
cycle the job's record is pushed, the estimator holds that context. An APB
write to a held context does not land while it is held. It lands after the
job's record is pushed, whether the job wrote the context or not, and before
any later estimator read of that context. An APB write that landed before the
estimator's read is seen by the job. The estimator never reads a context while
an APB write to it is waiting. Writes to other contexts land without waiting
for the estimator, one per cycle in which the estimator does not write.

6.5 Requests that meet
----------------------

Where two requests meet on one resource, the outcome is given in the table
below. For an APB request, the cycle is the first cycle of its access phase,
in which its checks and side effects take place.

=================================================================  ==========================================================
Requests                                                           Outcome
=================================================================  ==========================================================
Submit while 8 jobs are outstanding                                Refused, ``SUBMIT_FULL``
Submit of a tag that is outstanding                                Refused, ``SUBMIT_TAG``
Submit in the cycle a job with the same tag completes              The completion is seen first, so the submit is accepted
Submit in the cycle the queue stops being full                     The completion is seen first, so the submit is accepted
Pop of an empty completion queue                                   Refused, ``POP_EMPTY``
Pop in the cycle a completion is pushed                            The head is removed, the new record is kept
Abort in the cycle a job's context write is issued                 The job completes with its own status
Abort in the cycle a job's record is pushed                        The job is DONE and keeps its status
Abort in the cycle a frame's first beat is taken                   The frame is discarded to TLAST, its job ABORTED
APB write to a context the estimator holds                         Lands after the job's record is pushed
APB write waiting when the estimator requests that context         The write lands first, the job sees it
APB write landing in the cycle of a lookup of that context         The lookup returns the written word
APB write and estimator write in the same cycle                    The estimator's write lands, the APB write a cycle later
Estimator read, APB read and lookup in the same cycle              Estimator first, then APB, the lookup waits
``CTX_CMD`` while a command is in progress                         Refused, ``CTX_BUSY``
``ERR_STATUS`` clear in the cycle its bit is set again             The bit stays set
=================================================================  ==========================================================

7. Status codes
===============

Every record holds its job's ``tag`` and ``ctx`` and its ``status``. The
status codes and the further fields they fill are given in the table below.
Fields not filled are zero.

=====  ================  =======================================================  ===========================
Code   Name              Meaning                                                  Fields filled
=====  ================  =======================================================  ===========================
0      ``UPDATED``       The context was moved toward the page estimate           e10, e01, estimate, offset
1      ``CLEAN``         Too few errors to estimate, no update                    e10, e01, offset
2      ``ONE_SIDED``     The optimum lies beyond the levels on one side, updated  e10, e01, estimate, offset
3      ``NO_UPDATE``     Estimate computed, ``update`` clear, no update           e10, e01, estimate, offset
4      ``NO_CONTEXT``    The context's valid flag is clear                        e10, e01
5      ``INPUT_ERROR``   The frame had the wrong length                           none
6      ``PARITY_ERROR``  The context word failed parity                           e10, e01
7      ``ABORTED``       Aborted before its context write                         none
=====  ================  =======================================================  ===========================

The ``offset`` of a CLEAN or NO_UPDATE record is the context's tracked offset
as read, unchanged. The ``estimate`` is the page estimate relative to the hard
level, before the job's ``read_offset`` is added.
