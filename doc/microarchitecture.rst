..
   ==========================================================================
   microarchitecture.rst
   Units, memories, pipeline and internal interfaces
   ==========================================================================

=====================================
Nylon-LDPC Microarchitecture
=====================================

1. Structure
============

The decoder is built from eight units and a few helpers. A job descriptor
flows from ``nyl_jobq`` to ``nyl_ingest``. From there a bank token, which names
one of the two posterior banks and carries the job, flows to the core and on
to ``nyl_out``, which pushes the completion record back into ``nyl_jobq`` and
returns the bank to ``nyl_ingest``. The core is ``nyl_core``, a wrapper around
``nyl_sched``, ``nyl_cnu`` and ``nyl_term``. In builds with early decision,
``nyl_edec`` sits in the write pass of ``nyl_cnu``.

The units and helpers are listed in the table below.

==================  ======  ================================================================
Module              Kind    Contents
==================  ======  ================================================================
``nyl_top``         top     Reset synchronizer, units, banks, code table
``nyl_jobq``        unit    APB4 registers, job queue, completion queue, abort, fences,
                            code headers, code table writes, interrupt, counters
``nyl_ingest``      unit    Frame matching, LLR mapping, bank load, initial syndrome
``nyl_core``        helper  Core wrapper, current job, performance events
``nyl_sched``       unit    Layer walk, scoreboard, credits, drain and hand-over
``nyl_cnu``         unit    Check update, sign and magnitude memories, Q FIFO, write pass
``nyl_shift``       unit    Z-lane cyclic shifter, two stages
``nyl_edec``        unit    Freeze and release decisions, write gating
``nyl_term``        unit    Check counts, convergence, limit, stall, verdicts
``nyl_out``         unit    Output stream, CRC-32, completion records, bank release
``nyl_banks``       helper  Two posterior banks, port routing, bank states
``nyl_code_table``  helper  Two code table copies with one shared write port, clearing
``nyl_ram_1r1w``    helper  1R1W memory with parity per granule
``nyl_ram_1p``      helper  One-port memory with parity per granule
``nyl_popcount``    helper  Pipelined population count, three cycles
``nyl_crc32``       helper  Parallel CRC-32 update
``nyl_rst_sync``    helper  Reset synchronizer
==================  ======  ================================================================

Every interface between units is either a valid/ready handshake, where a
transfer happens in a cycle with both signals high and the payload is held
stable while valid waits for ready, or a valid-only pipeline whose stall rule
is given here. Payloads are the packed structs of ``nyl_pkg``.

2. Memories
===========

Every memory sits behind ``nyl_ram_1r1w`` or ``nyl_ram_1p``. The wrappers
store one even parity bit per write granule and check it on every read. Read
data and its parity flag appear the cycle after the read enable and are valid
in that cycle only, because the macros do not hold their output. A write is
visible to a read issued in the next cycle. An array of more than 4,096 bits
must never be read at the row written in the same cycle, which a bound checker
asserts. A ``nyl_ram_1r1w`` with ``Pack`` above one stores that many words in
each row, each with its own parity bit and write mask, and checks only the word
read, so unwritten neighbours raise no error. A ``nyl_ram_1r1w`` with
``WrStage`` set registers the write request and stores it one cycle later, in
the flop array and in the macro tiles alike, and the row check then applies to
the registered write. With ``RdStage`` set the read request is registered and
the array is read one cycle later, so the data comes two cycles after the
request. With ``WrEarly`` set the write enable and address are given one
cycle ahead of the write mask and data, which are written in their own cycle.
In both cases every group of four macro tiles takes its own registered copy
of the enable and address, and the row check applies where the array is
read and written.

Without ``NYL_ASAP7_MACROS`` the array is a plain array of flops that is never
reset, so an unwritten word has random parity. With the define, arrays of more
than 4,096 bits are tiled from the ASAP7 macros in the table below, and the
rest stay in flops. The simulation function ``fault_flip(addr, bit_index)``
flips one stored bit for fault tests, in the flop array or in the tile and row
that hold the bit.

======================  ================  =============================================
Macro                   Wrapper           Ports
======================  ================  =============================================
``fakeregfile_128x64``  ``nyl_ram_1r1w``  One read and one write port, bit write mask
``fakeram7_64x256``     ``nyl_ram_1p``    One port, no write mask, up to 64 words
``fakeram7_256x256``    ``nyl_ram_1p``    One port, no write mask, above 64 words
======================  ================  =============================================

Because the one-port macros have no write mask, a macro-mapped ``nyl_ram_1p``
accepts only a full or empty write mask.

The memories are given in the table below, for Z = 256.

=================  =====  ================================  ===========  =================
Memory             Depth  Word                              Granule      Wrapper
=================  =====  ================================  ===========  =================
Posterior bank x2  152    256 lanes x (frozen, P)           one lane     ``nyl_ram_1r1w``
Sign memory        800    256 lanes x (applied, sign)       one lane     ``nyl_ram_1r1w``
Magnitude memory   20     256 lanes x (min1, min2, index)   eight lanes  ``nyl_ram_1p``
Q FIFO             80     256 lanes x (applied, frozen,     whole word   ``nyl_ram_1r1w``
                          sign, Q) and the entry fields
Code table x2      3,200  column, shift                     one entry    ``nyl_ram_1r1w``
=================  =====  ================================  ===========  =================

The code table copies store two entries per row, so each copy takes 13
register file tiles (1,600 rows of 34 bits) where one entry per row took 25.

Each copy sets ``WrStage``, and every tile holds its own registered write
enable and write mask, so the entry select drives the mask pins of one tile
only. A code table write therefore lands two cycles after the access phase of
its ``CT_DATA`` write, one cycle in ``nyl_jobq`` and one in ``nyl_code_table``,
and it lands in every tile of both copies in the same cycle. The added cycle
is never seen by a read. A slot is written only while its valid bit is clear,
and it is read only by a job submitted after a ``CODE_CFG`` write has set the
valid bit, which takes at least two more APB transfers.

``nyl_code_table`` clears both copies after reset. A counter walks the 3,200
word addresses, one a cycle from the first cycle out of reset, and drives the
shared write port with column 255 and shift 255. The clearing request is
muxed ahead of the write register of each copy, so the tiles see no new path,
and the last word lands in cycle 3,201. ``ct_jobq_clear_busy`` is the
counter's busy flop, high from reset to cycle 3,200. ``nyl_jobq`` refuses
``CT_DATA`` and ``SUBMIT`` writes while it is high, so no request of
``nyl_jobq`` meets the clearing on the write port. A ``CT_DATA`` write
accepted in cycle 3,201 reaches ``nyl_code_table`` in cycle 3,202, after the
last cleared word. The bound checker asserts one word a cycle, the end by
cycle 3,200 and no write request of ``nyl_jobq`` during the clearing.

The frozen bit of the posterior lane, the applied bit of the sign lane and
the applied and frozen bits of the Q FIFO lane are stored only in builds with
early decision. The Q FIFO word also holds the entry fields of its operation
(column, shift, position, edge, layer sequence, last and void flags). The
Q FIFO lane carries the applied bit read in the read pass, so the write pass
knows whether a frozen lane's sign entry must be written to clear it.

The Q FIFO sets ``WrEarly`` and ``RdStage``. ``nyl_cnu`` gives the write
enable and address from ``valid_s4`` and the next write pointer, and the read
request from the next state of its ready list and read pointer. The 45 tiles
at Z = 256 are therefore written and read in the same cycles as without the
stages, and their enable and address pins are driven from twelve groups of
flops. The pop itself is registered from the same next state. The sign
memory sets ``RdStage`` as well. Its read is requested at ``s2`` and made at
``s3``, so the read pins of its 84 tiles are driven from 21 groups of flops.

No word is read with its parity checked before it was written for its current
use. ``nyl_ingest`` writes every posterior word of a codeword before any
read. The core ignores the sign and magnitude memories in the first
iteration, when every layer is unvisited, and does not check their parity
then. Code table entries past a code's degree sum are never read. An entry
inside the sum that firmware has not written since reset holds the cleared
value, whose column fails the range checks of sections 3.4 and 4.2.

3. Top-level flow
=================

3.1 Jobs and tokens
-------------------

``nyl_jobq`` presents the oldest job that ``nyl_ingest`` has not yet taken.
``nyl_ingest`` takes it when it starts on it. The job carries its queue slot,
which indexes the abort flags that ``nyl_jobq`` drives to every unit.

``nyl_ingest`` claims the banks in strict alternation (bank 0, bank 1, bank
0, ...), one per job, including jobs that end without data. The core and
``nyl_out`` take tokens in the same alternation, so order is kept with no
further bookkeeping. A job without data (aborted while QUEUED, INPUT_ERROR)
still takes a bank for its token, so its completion stays in order behind the
jobs ahead of it.

The token fields are set as given in the table below.

==============  ===========================  ====================================================
Field           Set by                       Meaning
==============  ===========================  ====================================================
``job``         ``nyl_ingest``               Queue slot and descriptor
``bank``        ``nyl_ingest``               Bank index
``loaded``      ``nyl_ingest``               The bank holds the job's frame
``clean``       ``nyl_ingest``               Initial syndrome zero
``status``      each unit                    StSuccess while nothing failed, or the final status
``mem``         unit that saw parity error   Failing memory
``iterations``  ``nyl_core``                 Iterations used
``unsat``       ``nyl_ingest``, then core    Initial, then final unsatisfied-check count
==============  ===========================  ====================================================

The core decodes a token when it is loaded, not clean, its status is
StSuccess, its abort flag is clear and its limit is not zero. Otherwise it
passes the token on, setting StAborted when the abort flag is set, and StLimit
when the limit is zero. ``nyl_out`` streams a frame when the token is loaded
and its status is StSuccess, StLimit or StStall, and turns StSuccess into
StCrcFail when the CRC does not match.

3.2 Top-level signals
---------------------

The signals between units are given in the table below. Names follow
``source_destination_meaning``.

=================================  ========================================  ================================================
Signal                             Type                                      Meaning
=================================  ========================================  ================================================
``jobq_ingest_job_valid``          logic                                     Oldest job not yet taken
``jobq_ingest_job``                ``nyl_job_t``
``ingest_jobq_job_ready``          logic                                     Taken
``ingest_jobq_lookup_tag``         ``[TagW]``                                Tag of the frame at the input
``jobq_ingest_tag_waiting``        logic                                     That tag is QUEUED, not taken, not aborted
``jobq_ingest_tag_fenced``         logic                                     That tag is fenced
``ingest_jobq_fence_set_valid``    logic                                     Fence ``ingest_jobq_fence_set_tag``
``ingest_jobq_fence_set_tag``      ``[TagW]``
``ingest_jobq_fence_clear_valid``  logic                                     Unfence ``ingest_jobq_fence_clear_tag``
``ingest_jobq_fence_clear_tag``    ``[TagW]``
``ingest_jobq_unknown_frame``      logic                                     Pulse, sets ``UNKNOWN_FRAME``
``jobq_abort``                     ``[QueueDepth]``                          Abort flag per queue slot
``jobq_code_hdr``                  ``nyl_code_hdr_t [4]`` Code slot headers
``jobq_ct_wr_valid``               logic                                     Code table write, both copies
``jobq_ct_wr_addr``                ``nyl_ct_addr_t``
``jobq_ct_wr_data``                ``nyl_ct_entry_t``
``ct_jobq_clear_busy``             logic                                     Code table clearing after reset
``ingest_ct_rd_en``, ``_addr``     logic, ``nyl_ct_addr_t``                  Copy B read
``ct_ingest_rd_data``, ``_perr``   ``nyl_ct_entry_t``, logic
``core_ct_rd_en``, ``_addr``       logic, ``nyl_ct_addr_t``                  Copy A read
``ct_core_rd_data``, ``_perr``     ``nyl_ct_entry_t``, logic
``ingest_banks_claim_valid``       logic                                     Bank ``ingest_banks_claim_bank`` FREE to LOADING
``ingest_banks_claim_bank``        logic
``ingest_banks_*``                 see 3.3                                   Bank port of ``nyl_ingest``
``core_banks_*``                   see 3.3                                   Bank port of the core
``out_banks_*``                    see 3.3                                   Bank port of ``nyl_out``
``ingest_core_tok_valid``          logic                                     Token handshake
``ingest_core_tok``                ``nyl_token_t``
``core_ingest_tok_ready``          logic
``core_out_tok_valid``             logic                                     Token handshake
``core_out_tok``                   ``nyl_token_t``
``out_core_tok_ready``             logic
``out_ingest_release_valid``       logic                                     Bank ``out_ingest_release_bank`` is FREE
``out_ingest_release_bank``        logic
``out_jobq_cpl_valid``             logic                                     Completion handshake
``out_jobq_cpl``                   ``nyl_cpl_t``
``out_jobq_cpl_slot``              ``[SlotW]``                               Queue slot of the completing job
``out_jobq_cpl_late_abort``        logic                                     Sets ``LATE_ABORT`` with the completion
``jobq_out_cpl_ready``             logic                                     Completion queue not full
``core_jobq_perf``                 ``nyl_perf_t``                            Per-cycle counter events
=================================  ========================================  ================================================

``jobq_ingest_tag_waiting`` and ``jobq_ingest_tag_fenced`` are combinational
lookups of ``ingest_jobq_lookup_tag`` over flops. ``nyl_jobq`` fences a tag
itself when it sets the abort flag of a job that ``nyl_ingest`` has not yet
taken. ``nyl_ingest`` asks for a fence when it ends a job with INPUT_ERROR
because a later frame arrived first.

3.3 Bank ports
--------------

Each of the three users has the same bank port, with ``x`` standing for
``ingest``, ``core`` or ``out``. A user only addresses a bank that it owns.

===============================  ===============================  =====================================
Signal                           Type                             Meaning
===============================  ===============================  =====================================
``x_banks_bank``                 logic                            Bank addressed this cycle
``x_banks_rd_en``                logic                            Read
``x_banks_rd_addr``              ``[ColW]``                       Block column
``banks_x_rd_data``              ``nyl_post_lane_t [Lanes]``      The cycle after the read
``banks_x_rd_perr``              logic                            Parity error on that read
``x_banks_wr_en``                logic                            Write (ingest and core only)
``x_banks_wr_addr``              ``[ColW]``
``x_banks_wr_mask``              ``[Lanes]``                      Lane write mask
``x_banks_wr_data``              ``nyl_post_lane_t [Lanes]``
===============================  ===============================  =====================================

``nyl_banks`` keeps the state of each bank (FREE, LOADING, READY, DECODING,
OUTPUT) from ``ingest_banks_claim_valid`` and the three token handshakes, and
routes each bank's ports from its owner: ``nyl_ingest`` in LOADING,
``nyl_core`` in DECODING and ``nyl_out`` in OUTPUT. Its checker asserts that
no user addresses a bank it does not own.

Each bank is built from slices of 32 lanes (64 lanes without early decision),
and every slice has its own wrapper and its own registered copy of the owner
select. An address or enable net therefore reaches the ten macro tiles of one
slice rather than the 80 tiles of a full-size bank. The copies are loaded from
the next bank state, so they change in the same cycle as the state, and the
checker asserts that they match it. The fault hook of the banks is
``nyl_banks.fault_flip(bank, addr, bit_index)``, with the bits of one bank word
numbered as if it were one wrapper.

3.4 Input path
--------------

``nyl_ingest`` keeps two job contexts, so that a frame can load while the
initial syndrome of the previous frame is computed. The load context holds
the job whose frame is loading, with its LLR table, bank and frame limits.
When the frame ends, or the job ends without data, the job moves to the walk
context, which runs ``nyl_ingest_walk`` over code table copy B and the job's
bank and then hands the token on. A job that cannot move because the walk
context is busy waits in the load context. At most two jobs are inside
``nyl_ingest`` at once, because each holds one of the two banks.

The frame states are given in the table below.

===========  ====================================================================
State        Meaning
===========  ====================================================================
``Idle``     Between frames
``Load``     Beats are written into the job's bank
``Discard``  Beats are accepted and dropped up to TLAST
``Hold``     A first beat that did not match the offered job is held while its
             tag is looked up
===========  ====================================================================

``s_axis_tready`` comes from a flop, and its next value is set by the next
frame state. It is high when the next state is ``Load`` or ``Discard`` and low
when it is ``Hold``. When the next state is ``Idle``, which includes the cycle
in which a TLAST beat is accepted, it is high only when the offered job is not
aborted, no job is taken in the cycle, the next bank is free (or released in
the cycle) and the load context is free, or for the one cycle after a probe
that starts a discard. A first beat that follows a TLAST beat at once is
therefore only accepted into a FREE bank, and the checker asserts that every
claim is of a FREE bank. The first beat is compared with the offered job's tag,
which comes from ``nyl_jobq`` flops, in the cycle it is accepted. On a match
the job is taken and the beat counted in that cycle, with its frame limits
taken from the offered job, because the load context is only written at the
end of the cycle. Any other first beat goes to ``Hold``, where it is kept in
plane buffer 0 and its tag drives ``ingest_jobq_lookup_tag``. From ``Hold`` the
beat loads its job, flushes the job ahead with INPUT_ERROR, or starts a
discard. While ``s_axis_tready`` is low in ``Idle``, the registered tag of the
waiting beat is looked up in the same way (a probe), and a discard raises
``s_axis_tready`` for the next cycle only.

The walk checks every table entry it reads. An entry with a parity error,
a column past the code's last column or a shift not below Z ends the walk
with a copy B error, and its bank word is not read, because it belongs to no
column of the codeword or lies outside the bank. The job then completes
PARITY_ERROR without entering the core.

The bank port of ``nyl_ingest`` has one bank select. A column write comes one
cycle after its last plane and takes the port, so the walk holds its table
read and bank read stages in that cycle. The walk is delayed by at most one
cycle per column written, which the checker bound allows for.

4. Core
=======

4.1 Layer pipeline
------------------

The core issues at most one circulant read per cycle. The read pass of a
circulant runs through the stages below.

=======  =================================================================
Stage    Work
=======  =================================================================
``s0``   ``nyl_sched`` issues the operation, bank and sign memory reads
``s1``   Read data and parity, record of the layer
``s2``   Forward shift, first half
``s3``   Forward shift, second half
``s4``   Old message decode, Q = sat(P - Rold)
``s5``   Min update, Q FIFO write, parities
=======  =================================================================

The record of a layer is complete after ``s5`` of its last operation. Its
write pass starts ``LastReadToPop`` (6) cycles after that operation issued,
or one cycle after the previous layer's last pop, whichever is later, and
pops one Q FIFO entry per cycle through the stages below.

=======  =================================================================
Stage    Work
=======  =================================================================
``w0``   Q FIFO read
``w1``   New message decode
``w2``   Pnew = sat(Q + Rnew), flip, early-decision gate
``w3``   Inverse shift, first half
``w4``   Inverse shift, second half
``w5``   Posterior and sign writes commit, scoreboard retire
=======  =================================================================

The commit of a pop comes ``PopToCommit`` (5) cycles after it, so about
eleven cycles separate the last read of a layer from its first write. Stage
boundaries inside a unit may move, but these two latencies are the contract
the code design tool uses to compute a code's iteration length, and the
per-codeword test of the iteration length checks them.

4.2 Scheduler
-------------

``nyl_sched`` walks the code table (copy A) layer by layer and edge by edge.
It prefetches the table so that one operation can issue every cycle. An
operation issues when all of the following hold:

* no read of its column is outstanding, or its column was read by an
  earlier operation of the same layer (a row that repeats a column never
  waits on itself);
* fewer than ``QFifoDepth`` operations are issued and not yet popped;
* for the first operation of a layer s, the write pass of layer s - 2 has
  popped its last entry (at most two finished records wait for their write
  pass).

The scoreboard holds a count per block column of the reads issued and not
yet retired. A read of the column adds one, and the write-pass slot of a read
takes one away when it retires at ``w5``, whether it was written, masked or
squashed. A row that repeats a column leaves several reads of it
outstanding, and the next layer's read of the column waits for the last of
them, so the earlier retires do not release it. Because a read of another
layer visit waits for a count of zero, a count never exceeds a row degree
and takes six bits. A busy bit and a count-of-one bit per column are kept in
flops beside the counts, because the issue decision is made a cycle ahead
from flops and must see a retire that ends a count. A void operation never
adds to a count, and its retire finds every count at zero, since retires come
in issue order and nothing issues after it. A cycle in which the next
operation is held only by the scoreboard counts as a stall.

Each entry read from copy A is checked against the code's column count and
against Z, which ``nyl_sched`` takes as its ``Lanes`` parameter. An entry
with a parity error, a column not below ``cols`` or a shift of Z or more is
reported to ``nyl_term`` as a copy A parity error and becomes a
``void_op``. The walk applies the same checks to copy B (section 3.4). With
Z = 256 every 8-bit shift is below Z, and the shift check is constant.

Iterations are numbered from 1 in ``nyl_op_t.iteration``. ``fresh`` is set
on operations of the first iteration, when every layer is unvisited. ``void_op`` marks an operation issued only to complete a layer,
after a copy A parity error, with no bank read. ``seq`` counts layer visits
modulo 16 and tells layers apart in the pipeline.

4.3 Stop and drain
------------------

``nyl_term`` issues one verdict per layer visit, in order, once it has the
layer's check bits (end of the read pass) and its flip flag (end of the write
pass). A verdict whose stop field is not ``StopNone`` ends the job after that
layer. Its timing is the same for every layer, and a write of layer s + 1
never commits before the verdict of layer s, because that verdict comes at
most two cycles after the flip report of layer s, while the first commit of
layer s + 1 comes at least four cycles after the last ``w2`` of layer s. The
checker asserts that the verdict comes strictly before that commit.

On a stop verdict ``nyl_sched`` stops issuing, and ``nyl_cnu`` squashes every
write of a later layer. When ``nyl_cnu`` reports that no operation is left
in any read or write stage, ``nyl_sched`` pulses ``sched_cnu_flush``, which
empties the Q FIFO and the finished records, and clears the scoreboard in the
same cycle. This retires every squashed slot at once. The core then hands the
token to ``nyl_out``. The scoreboard, the Q FIFO and the records are empty
when the next codeword issues its first read, and the checker asserts it.

An abort or a parity error is taken by ``nyl_term`` into the next verdict.
After a copy A parity error or a column outside the code, ``nyl_sched``
issues the rest of the current layer as ``void_op`` operations that neither
wait on nor count in the scoreboard, so the layer boundary is always
reached.

4.4 Core signals
----------------

The signals inside the core are given in the table below.

============================  =======================  ================================================
Signal                        Type                     Meaning
============================  =======================  ================================================
``sched_cnu_op_valid_s0``     logic                    Operation issued (valid-only pipeline)
``sched_cnu_op_s0``           ``nyl_op_t``
``sched_cnu_job``             ``nyl_job_desc_t``       Current job, stable while decoding
``sched_cnu_flush``           logic                    Pulse, empty FIFO and records
``cnu_sched_pop``             logic                    One Q FIFO entry popped
``cnu_sched_layer_popped``    logic                    Last entry of a layer popped
``cnu_sched_retire_valid``    logic                    A write-pass slot retired at ``w5``
``cnu_sched_retire_column``   ``[ColW]``
``cnu_sched_quiet``           logic                    No operation in any stage
``cnu_term_check_valid``      logic                    A layer's read pass finished
``cnu_term_check_id``         ``nyl_layer_id_t``
``cnu_term_check_bits``       ``[Lanes]``              Check bit per lane, 1 is unsatisfied
``cnu_term_flip_valid``       logic                    A layer's write pass reached ``w2`` for its
                                                       last entry
``cnu_term_flip_seq``         ``[SeqW]``
``cnu_term_flip``             logic                    Any lane of the layer flipped
``cnu_term_perr_valid``       logic                    Parity error in a core memory
``cnu_term_perr_mem``         ``nyl_mem_e``
``sched_term_start``          logic                    Pulse, a codeword starts decoding
``sched_term_token``          ``nyl_token_t``          Its token (limit, stall window, U0)
``sched_term_rows``           ``[RowW]``               Its code's block rows
``sched_term_perr_valid``     logic                    Parity error in code table copy A
``sched_term_abort``          logic                    Abort flag of the current job
``term_verdict_valid``        logic                    One verdict per layer visit
``term_verdict``              ``nyl_verdict_t``
``term_sched_iterations``     ``[IterW]``              Result, valid with the stop verdict
``term_sched_unsat``          ``[UnsatW]``
``term_sched_mem``            ``nyl_mem_e``            Failing memory with a parity stop
``cnu_core_*_lanes``          ``[LaneCntW]``           Lanes written this cycle
``cnu_core_useful``           logic                    A committed write-pass slot
``sched_core_bank``           logic                    Bank of the current token
``sched_core_busy``           logic                    The core holds a codeword it decodes
``sched_core_stall``          logic                    Read held only by the scoreboard
============================  =======================  ================================================

4.5 Check node unit
-------------------

``nyl_cnu`` receives the operation at ``s0`` together with the posterior read
that ``nyl_sched`` starts, and reads the sign memory at the operation's
``edge_index``. In ``s1`` it checks the posterior parity and, at the first
operation of a layer, has the layer's old record from the magnitude memory,
which it reads one layer ahead because that memory has one port. It shifts
the posterior lanes forward by the operation's shift in ``s2`` and ``s3``,
decodes the old message and forms Q in ``s4``, and updates the running min1,
min2, index, message parity and check parity in ``s5``, where it also writes
the Q lane (frozen bit, sign of P as read, Q) into the Q FIFO together with
the operation's column, shift, position, edge and layer fields.

At the end of a layer it moves the running record into one of two finished
record slots, writes the new magnitude record, and reports the check bits to
``nyl_term``. The write pass pops the Q FIFO in order as described in 4.1,
forms Rnew and Pnew, reports flips, shifts back by the same shift and commits
the posterior lanes through ``core_banks_wr_*`` and the sign lanes to the sign
memory. It retires every slot to the scoreboard at ``w5``. A write of a layer
after a stop verdict is squashed: it still retires, but writes nothing.
A write whose Q FIFO word fails parity at ``w1`` is dropped in the same way,
because its lanes are corrupt and could change a frozen lane.

A parity error in the read pass reaches the record of the whole layer, so it
poisons the layer visit. This holds for a posterior error at ``s1``, a
magnitude error at ``s3`` of the first operation and a sign error at ``s4``,
and also for a ``void_op``, whose lanes come from no bank read. A registered
poison flag follows the operation to ``s5``, is gathered over the layer and
is queued with the layer's entry in the ready list. Every write-pass slot of
a poisoned layer visit retires at ``w5`` as usual, so the scoreboard and
``nyl_term`` see the same pops, retires and flip report, but none of them
writes the posterior lanes or the sign lanes, and the layer's new magnitude
record is not written. Only the pops and retires of these slots are counted,
not their lanes or a magnitude record.

The rule stops at the poisoned layer visit, for two reasons. A value computed
from the bad word can reach another layer only through the bank, the sign
memory or the magnitude memory, and the poisoned visit writes none of them. A
later layer that reads a column of the poisoned layer reads the posterior as
it was before that layer. Also, the parity error reaches ``nyl_term`` no
later than the poisoned visit's check report, so the stop verdict comes no
later than that visit's own verdict, and every write of a later layer visit
is squashed. The poisoned layer is not read again in the job, because a code
has at least four rows, so its next visit could issue only after the write
passes of two later layers, which end after the stop. The check bits and flip
flag of a poisoned visit are still reported and are computed from the bad
word, but they cannot end the job other than with PARITY_ERROR, because a
pending parity error takes priority in the verdict. A Q FIFO parity error
drops only its own slot, because the Q lanes of an operation feed no other
write.

The old record is not used, and its parity not checked, for ``fresh``
operations. The magnitude memory arbiter gives the per-layer read priority
and holds a write for a cycle when the two meet. With at least four layers of
degree at least four, a layer's record is written long before the layer is
read again.

The posterior lane write mask is all ones without early decision. With early
decision ``nyl_edec`` decides the lane write masks, the new frozen bits and
the applied bits at ``w2`` and registers them into ``w3``. The posterior mask
and frozen bits pass through the inverse shifter with the posterior, and the
sign mask stays in check-lane order. The Q FIFO entry also carries the
operation's iteration and fresh flag for this decision.

4.6 Termination
---------------

``nyl_term`` counts the check bits of each layer with a pipelined
``nyl_popcount``, keeps the consecutive clean-layer counter, the iteration's
unsatisfied-check sum, the best sum and the stall counter, and applies the
rules of the algorithm specification, section 5, with an abort or parity
error taking effect in the next verdict. The stop reasons are given in the
table below.

==================  ==========================  ========================
Stop                Condition                   Token status
==================  ==========================  ========================
``StopConverged``   R consecutive clean layers  StSuccess (CRC pending)
``StopLimit``       Limit reached               StLimit
``StopStall``       Stall window reached        StStall
``StopAbort``       Abort flag of the job       StAborted
``StopParity``      Parity error                StParityError
==================  ==========================  ========================

4.7 Core module ports
---------------------

``nyl_core`` and ``nyl_cnu`` have the ports below. ``nyl_core`` drives
``core_banks_bank`` from the token it holds and passes the posterior read that
``nyl_sched`` starts at ``s0`` (``core_banks_rd_en`` and ``core_banks_rd_addr``
from the operation's column, low for ``void_op``).

.. code-block:: systemverilog

   module nyl_core
     import nyl_pkg::*;
   #(
     parameter int unsigned Lanes         = 256,
     parameter bit          EarlyDecision = 1'b1
   ) (
     input  logic                       clk,
     input  logic                       rst_n,
     input  logic                       ingest_core_tok_valid,
     input  nyl_token_t                 ingest_core_tok,
     output logic                       core_ingest_tok_ready,
     output logic                       core_out_tok_valid,
     output nyl_token_t                 core_out_tok,
     input  logic                       out_core_tok_ready,
     input  logic [QueueDepth-1:0]      jobq_abort,
     input  nyl_code_hdr_t              jobq_code_hdr [NumCodes],
     output logic                       core_ct_rd_en,
     output nyl_ct_addr_t               core_ct_rd_addr,
     input  nyl_ct_entry_t              ct_core_rd_data,
     input  logic                       ct_core_rd_perr,
     output logic                       core_banks_bank,
     output logic                       core_banks_rd_en,
     output logic [ColW-1:0]            core_banks_rd_addr,
     input  nyl_post_lane_t [Lanes-1:0] banks_core_rd_data,
     input  logic                       banks_core_rd_perr,
     output logic                       core_banks_wr_en,
     output logic [ColW-1:0]            core_banks_wr_addr,
     output logic [Lanes-1:0]           core_banks_wr_mask,
     output nyl_post_lane_t [Lanes-1:0] core_banks_wr_data,
     output nyl_perf_t                  core_jobq_perf
   );

   module nyl_cnu
     import nyl_pkg::*;
   #(
     parameter int unsigned Lanes         = 256,
     parameter bit          EarlyDecision = 1'b1
   ) (
     input  logic                       clk,
     input  logic                       rst_n,
     input  logic                       sched_cnu_op_valid_s0,
     input  nyl_op_t                    sched_cnu_op_s0,
     input  nyl_job_desc_t              sched_cnu_job,
     input  logic                       sched_cnu_flush,
     input  nyl_post_lane_t [Lanes-1:0] banks_core_rd_data,
     input  logic                       banks_core_rd_perr,
     output logic                       core_banks_wr_en,
     output logic [ColW-1:0]            core_banks_wr_addr,
     output logic [Lanes-1:0]           core_banks_wr_mask,
     output nyl_post_lane_t [Lanes-1:0] core_banks_wr_data,
     output logic                       cnu_sched_pop,
     output logic                       cnu_sched_layer_popped,
     output logic                       cnu_sched_retire_valid,
     output logic [ColW-1:0]            cnu_sched_retire_column,
     output logic                       cnu_sched_quiet,
     output logic                       cnu_term_check_valid,
     output nyl_layer_id_t              cnu_term_check_id,
     output logic [Lanes-1:0]           cnu_term_check_bits,
     output logic                       cnu_term_flip_valid,
     output logic [SeqW-1:0]            cnu_term_flip_seq,
     output logic                       cnu_term_flip,
     output logic                       cnu_term_perr_valid,
     output nyl_mem_e                   cnu_term_perr_mem,
     input  logic                       term_verdict_valid,
     input  nyl_verdict_t               term_verdict,
     output logic                       cnu_core_useful,
     output logic [LaneCntW-1:0]        cnu_core_post_lanes,
     output logic [LaneCntW-1:0]        cnu_core_sign_lanes,
     output logic [LaneCntW-1:0]        cnu_core_mag_lanes
   );

``cnu_core_useful`` pulses for each committed (not squashed) write-pass slot,
so ``PERF_USEFUL`` counts the circulants of layers whose writes commit.
