..
   ==========================================================================
   implementation.rst
   Synthesis, layout and gate-level flow on ASAP7
   ==========================================================================

======================================
Nylon-LDPC Implementation on ASAP7
======================================

1. Flow
=======

The block is implemented with the stock OpenROAD flow scripts on the ASAP7
PDK, at one clock of 2,604 ps (384 MHz). One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
every run. The configuration takes the design to run from ``NYL_UNIT`` and
the build options from ``NYL_LANES``, ``NYL_ED`` and ``NYL_SOFT``. The
constraint file takes the design name from the flow. After each run a timing
script (in ``syn/synth.mk``) writes a summary, which ``syn/check_reports.py``
checks. The check fails on a negative slack at either corner, a port without
both a minimum and a maximum delay, a missing or unparsed section or report,
a missing macro, an unrouted net or a router DRC violation. A slack printed
as -0.0 counts as negative. On a routed design it also fails when a corner
was not timed against the measured midpoint of the clock tree, when reset
assertion misses its budget at an output of the block (section 2), or when
the reset section does not count exactly the block outputs that the design
holds (section 4). Hold after synthesis is the one figure that is reported
but not judged (section 3).

The check itself is tested on 24 edited copies of a routed summary in
``syn/test_check_reports.py``, each of which must pass or fail as its case
states. ``make test-flow-check`` runs them in under two seconds, without the
flow, and ``make test`` includes it.

The make targets are given in the table below. None of them runs in CI.

===============  ==========================================================
Target           Run
===============  ==========================================================
``make synth``   Synthesis and static timing of ``nyl_top`` at full size
``make pnr``     Layout of every unit in turn, from synthesis to routing
``make pnr-U``   Layout of unit ``U`` alone
``make gls``     Gate-level test of the reduced build's netlist
===============  ==========================================================

2. Constraints
==============

The clock ``clk`` has a period P of 2,604 ps. Ports are timed against a
virtual clock ``clk_io``, which stands for the flops on the far side of each
port. The corners are WC (slow, setup) and BC (fast, hold). The macro
Liberty files have one corner, which both corners use.

Some runs of sections 3, 4 and 6.2 were timed under earlier constraints,
and the text with each result says which. These gave every port 30 % of the
period on each side and an output hold of 20 ps, timed the ports of each
design against a fixed clock latency and did not time reset assertion.

2.1 Port budgets
----------------

Every net between two units and every port of the block has one arrival
budget a, the time after the clock edge by which the output pin of its
driver is stable. A wire allowance W of 0.05 P (130.2 ps) covers the
top-level wire between two units and the clock skew between their clock
pins. Every design takes the port delays given in the table below.

=======================  ======  =====================================================
Constraint               Value   Reason
=======================  ======  =====================================================
Output delay, maximum    P - a   The rest of the period belongs to the receiver
Input delay, maximum     a + W   The arrival, with the wire and skew between units
Output delay, minimum    -40 ps  Every output holds for 40 ps after the edge
Input delay, minimum     20 ps   Every input is assumed to hold for 20 ps
Input driver             BUFx2
Output load              4 fF
=======================  ======  =====================================================

The two ends of a net add up to P + W, so a path through any chain of units
fits the period. This holds also where a path passes combinationally through
a unit, which its own run times between a + W at the input and a at the
output. For hold, every output holds for 40 ps and every input is assumed
to hold for only 20 ps, so the skew between the clock midpoints of two units
may reach 20 ps (section 2.2).

Apart from two ports of ``nyl_banks`` (below), a port carries the name of
its net, so both ends of a net take the same budget. The default budget is
0.45 P (1,171.8 ps). The others are given in the table below. They were
chosen from every combinational path from an input to an output of the eight
layout units after synthesis, so that each such path has at least 1.3 times
its synthesized delay between its two budgets.

================================================  ======  ====================================================
Ports                                             a       Path through a unit
================================================  ======  ====================================================
``ingest_jobq_lookup_tag``                        0.10 P  Through ``nyl_jobq`` to ``jobq_ingest_tag_waiting``
                                                          and ``jobq_ingest_tag_fenced``
``term_verdict``, ``term_verdict_valid``          0.10 P  Through ``nyl_cnu`` and ``nyl_sched`` to their
                                                          outputs
``jobq_abort``                                    0.30 P  Through ``nyl_ingest`` to ``ingest_jobq_job_ready``
                                                          and ``ingest_banks_claim_valid``, and through
                                                          ``nyl_out`` to ``out_jobq_cpl_late_abort``
``jobq_ingest_job``, ``jobq_ingest_job_valid``    0.35 P  Through ``nyl_ingest`` to ``ingest_jobq_job_ready``
                                                          and ``ingest_banks_claim_valid``
``s_axis_tvalid``, ``s_axis_tid`` (block inputs)  0.35 P  The same
``out_jobq_cpl_late_abort``                       0.60 P  From ``jobq_abort`` through ``nyl_out``
``ingest_jobq_job_ready``,                        0.75 P  From the tag lookup, the job and the stream through
``ingest_banks_claim_valid``                              ``nyl_ingest``
Every other net and block port                    0.45 P
================================================  ======  ====================================================

``nyl_core`` renames four nets on their way to other units.
``core_banks_rd_en``, ``core_banks_rd_addr`` and ``core_banks_bank`` take
the budgets of ``sched_cnu_op_valid_s0`` (through one AND gate with the void
bit of the operation), of the column of ``sched_cnu_op_s0`` and of
``sched_core_bank``. ``core_jobq_perf`` takes the latest budget of the six
signals it packs (``sched_core_busy``, ``cnu_core_useful``,
``sched_core_stall``, ``cnu_core_post_lanes``, ``cnu_core_sign_lanes`` and
``cnu_core_mag_lanes``). All of them take the default at present. The AND
gate of ``core_banks_rd_en`` lies in ``nyl_core`` between its parts, outside
every layout run, so its delay comes out of W.

``nyl_top`` drives two ports of ``nyl_banks`` from fields of other nets.
``ingest_core_tok_bank`` and ``core_out_tok_bank`` take the bank fields of
``ingest_core_tok`` and ``core_out_tok``, so they do not carry the name of
their nets. They take the default budget, as those nets do.

The tracking engine is a block of its own and takes the default at every
port.

The constraint file stops the run with an error when a budget lies outside
0 to 1 - W, when a design lacks a port that the table lists for it, or when
it holds a port of the table that is not listed for it.

The eight layout units at their layout sizes (section 4) were synthesized
and timed under these constraints, with the constraint file of commit
``f7130ac``, one at a time through the flow with the configuration and the
timing script of the project. The tracking engine was run through ``make
synth-trk`` on commit ``521fe43``, with the page register of its input unit
and the current constraint file, whose only change since ``f7130ac`` is the
input hold of 20 ps. On the sources before the page register (those of
commit ``92f77fd``) and the constraint file of ``f7130ac`` the engine had
37,279 cells, with +172.7 ps of setup slack at WC and +768.3 ps at BC. The
standard cell counts, worst setup slack and worst path at WC are given in
the table below. Every path through a unit has at least 1.35 times its
synthesized delay between its budgets, the least being ``jobq_ingest_job``
to ``ingest_jobq_job_ready`` in ``nyl_ingest`` (672.7 ps of 911.4 ps).

==================  ======  =========  =========  ==========================================================
Design              Cells   Setup, WC  Setup, BC  Worst path at WC
==================  ======  =========  =========  ==========================================================
``nyl_jobq``        23,840  +190.6 ps  +361.8 ps  ``ingest_jobq_job_ready`` to a tag fence flop
``nyl_ingest``      9,522   +120.4 ps  +198.1 ps  Flop to ``ingest_jobq_lookup_tag``
``nyl_out``         2,689   +394.5 ps  +531.3 ps  ``jobq_abort`` to ``out_jobq_cpl_late_abort``
``nyl_banks``       7,615   +290.2 ps  +412.8 ps  ``ingest_banks_claim_valid`` to a slice owner flop
``nyl_code_table``  2,462   +497.3 ps  +738.9 ps  Macro read data to ``ct_core_rd_perr``
``nyl_sched``       13,902  +370.9 ps  +585.6 ps  ``term_verdict_valid`` to ``sched_term_perr_valid``
``nyl_term``        1,279   +124.7 ps  +199.9 ps  Flop to ``term_verdict``
``nyl_cnu``         23,565  +372.6 ps  +620.3 ps  Flop to ``cnu_term_flip``
``nyl_trk_top``     38,172  +166.0 ps  +760.4 ps  ``s_axis_tdata`` to a popcount stage flop
==================  ======  =========  =========  ==========================================================

2.2 Clock latency
-----------------

The ports of a design are timed against the midpoint of its own clock tree's
insertion delay range at the corner being timed, which is the source latency
of ``clk_io``. The block's clock distribution must therefore reach the clock
pin of each unit so that the midpoints of all units line up at each corner:
the top-level delay to a unit's clock pin plus the unit's own midpoint must
be the same for every unit. What remains of the difference between two units
counts against W for setup, with the wire between them, and must stay within
the 20 ps hold allowance of section 2.1 at BC.

Before its tree is built, a design is timed with an estimate of its
insertion delay, taken by ``clk`` as ideal latency and by ``clk_io`` as
source latency. The constraint file lists one estimate per design. Each
comes from the tree of an earlier layout at BC where there was one, and is
otherwise scaled from the design's size. Once the tree is built, ``clk``
carries its own delays, but ``clk_io`` keeps the estimate at both corners
through the repairs after clock tree synthesis and global routing. Only the
timing script of the routed design measures the smallest and largest network
latency of ``clk`` at each corner, sets the source latency of ``clk_io`` to
their midpoint and times that corner with it (section 4). Where a midpoint
differs from the estimate, the repairs see the port paths shifted by the
difference, and section 6.3 gives a layout that failed on it.

2.3 Reset
---------

While its peers run on ``clk``, the ``rst_n`` of a block must be asserted
from a flop clocked by ``clk`` and reach the port within 0.10 P (260.4 ps) of
the launching edge. Its release may come at any time and is resolved by the
reset synchronizer. The reset constraints are given in the table below.

==============================  =================  =======  ===============================================
Design                          Maximum delay      Minimum  False paths from ``rst_n``
==============================  =================  =======  ===============================================
``nyl_top``, ``nyl_trk_top``    260.4 ps (0.10 P)  20 ps    Release (rising edge), flop data pins
A unit                          651.0 ps (0.25 P)  20 ps    Flop data pins, outputs other than the block's
==============================  =================  =======  ===============================================

A unit's ``rst_n`` is the synchronized reset. Its 0.25 P is the block's
0.10 P and 0.15 P (390.6 ps) for the clear-to-output delay of the
synchronizer and the reset distribution of the top level, which is a budget
of the top level. A unit then has 0.20 P (520.8 ps) from its ``rst_n`` to a
block output of the default budget of 0.45 P, for its reset tree, the clear
arc of the flop and the buffers after it.
Every flop that the clear reaches is held in reset, so the paths from
``rst_n`` to flop data pins are false, and an output that only feeds other
units reaches flops held in reset. The outputs of the block are ``prdata``,
``pready``, ``pslverr``, ``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tdata``, ``m_axis_tlast``, ``m_axis_tid``, ``m_axis_tuser`` and
``irq``. Those of the engine are ``prdata``, ``pready``, ``pslverr``,
``s_axis_tready``, ``lkp_ready``, ``lkp_rsp_valid``, ``lkp_rsp_offset``,
``lkp_rsp_error`` and ``irq``. The timer counts the asynchronous pins of the
flops among their data pins, so these are left out of the false path, and
recovery and removal at the flops of a unit stay timed. The input pins of the
macros count as data pins, so the false path covers them too. For the same
reason every path through the clear or preset pin of a flop to a data pin is
false in every design. At the tops such paths also start at the
synchronizer's output flop, which the timer lets fall at a clock edge,
although it only falls with the clear.

Assertion reaches an output through the clear or preset arc of a flop, which
the timer skips unless ``sta_preset_clear_arcs_enabled`` is set. Before
placement the reset is one unbuffered net, so the flow sets it only from the
placed design on, in ``syn/platform.tcl``, which every flow step sources.
The repairs after placement, clock tree synthesis and global routing then
time those paths, and the timing script times them on the routed design.
They are not timed after synthesis, and neither are recovery and removal,
for the same reason.

3. Synthesis
============

``make synth`` synthesizes the default build (Z = 256, early decision and
soft input) as one flat netlist and times it before placement. The clock is
ideal, wires have no load and nets are not yet buffered, so a net that drives
many macro pins from one cell shows its whole pin load. Every address and
enable net of the posterior banks reaches the ten macro tiles of one bank
slice at most (Nylon-LDPC Microarchitecture, section 3.3). The enable and
address pins of the Q FIFO (45 tiles) and the read pins of the sign memory
(84 tiles) are driven from registered copies, one per group of four tiles
(Nylon-LDPC Microarchitecture, section 2), and each code table tile takes its
own registered write enable and mask.

``make synth`` passes under the current constraints (section 2) on commit
``9142e0f``, whose decoder sources are the final ones. Its results are given
in the table below, with those of the run on commit ``471a5f6``, the same
decoder sources under the earlier constraints. The current constraints
differ from those of ``9142e0f`` only in the minimum input delay (20 ps
instead of 40 ps), which changes no setup figure and only the hold figures,
which are not judged here, and in a unit's reset budget, which
``nyl_top`` does not take.

=========================================  =============================  =============================
Figure                                     Current constraints            Earlier constraints
=========================================  =============================  =============================
Standard cells                             526,802                        526,802
Macros                                     315 ``fakeregfile_128x64``,    315 ``fakeregfile_128x64``,
                                           17 ``fakeram7_64x256``         17 ``fakeram7_64x256``
Area, cells                                63,737.9 um2                   63,737.9 um2
Area, macros                               114,935.9 um2                  114,935.9 um2
Area, total                                178,673.9 um2                  178,673.9 um2
Worst setup slack, WC                      +341.8 ps                      +862.6 ps
Worst setup slack, BC                      +845.8 ps                      +1,366.6 ps
Worst hold slack, WC (not judged)          +43.5 ps                       +43.5 ps
Worst hold slack, BC (not judged)          -1.9 ps                        -1.9 ps
Ports without a minimum or maximum delay   none (322 in, 303 out)         none (322 in, 303 out)
Flow time                                  1,967 s, of which 1,022 s      10,642 s
                                           stopped
Wall time of ``make synth``                34 min, of which 17 min        182 min
                                           stopped
Peak memory                                3.06 GiB                       2.97 GB
=========================================  =============================  =============================

The current run was stopped for 17 minutes while a CI run used the machine,
and shared it with a layout for the rest. Its worst setup path runs from
the ``paddr`` port, which now arrives at 0.50 P, to a slot descriptor of the
job queue, and the paths behind it to the fence table and slot valid bits
of the same queue (+375.9 ps and +383.3 ps).

The run under the earlier constraints shared the machine with a layout,
simulation builds and synthesis runs, at a lower scheduling priority than
the layout, so its flow and wall times are far above those of a run alone.

Two runs on earlier sources were also timed under the earlier constraints.
The one on the sources with the scheduler's column counts had 530,631 cells
and +841.4 ps at WC, and the one before those counts 521,937 cells and
+896.1 ps of setup slack at WC, with a peak memory of 3.07 GiB. In the run
with the column counts the worst setup path ran from the ``pwdata`` port to
a slot descriptor of the job queue, and the worst path inside the block from
``u_core.u_cnu.op_s2`` to the address pins of the magnitude memory
(+903.1 ps). Every other path that started at a flop had at least +993.6 ps.

A run before the code table write stage and the registered copies of the Q
FIFO and sign memory pins (512,244 cells) failed, with -22,906.9 ps at WC
and -34,708.5 ps at BC, on paths from the code table write address
(``u_jobq.jobq_ct_wr_addr[0]``) to the write masks of both code table
copies. The address bit selects which of the two entries of a packed row is
written, so one flop drove 444 pins (2.2 pF) and one inverter drove 442
macro mask pins. Its worst logic-to-logic path (+175.6 ps) ran from the fill
count of the check node unit's ready list (``u_core.u_cnu.ready_fill_q``) to
the scheduler, through one inverter that drove ``cnu_sched_pop`` and the read
enable pins of the 45 Q FIFO tiles (229.5 fF, 3.2 ns slew at WC, far above
the cell limits). The pop now leaves its own flop, and the Q FIFO and sign
memory pins come from registered copies. A run on the sources with only the
code table write stage was stopped in technology mapping, so that stage was
not timed at full size on its own.

Hold is reported after synthesis but not judged, and the check prints it
with that note. Before the clock tree the clock reaches every flop and macro
at the same ideal time and no net is buffered, so the hold figure only
compares a flop's clock-to-output delay with the hold time of the pin it
drives. The misses are write-data pins of the Q FIFO macros in ``nyl_cnu``,
each driven straight from a flop. The flop's clock-to-output delay at BC
(48.1 ps) is below the macro's hold time of 50 ps. The RTL has no logic to
add on such a path. The flow repairs hold after the clock tree (as in the
layout of ``nyl_banks``, section 4), and a routed design fails its check on
any hold miss at either corner.

4. Layout
=========

``make pnr`` takes each unit through the flow from synthesis to detailed
routing, one after another. A run must stay below 40,000 cells after
synthesis. The job queue does not depend on Z and is taken at full size. The
check node unit is above the limit at Z = 32 and is taken at Z = 16, and the
other units are taken at the reduced size (Z = 32). The core is above the
limit at Z = 32 and is taken as its three parts (``nyl_sched``, ``nyl_cnu``
and ``nyl_term``). The top level, which holds only the reset synchronizer and
the wiring between the units, is not laid out on its own.

The cell counts after synthesis, which set the split, are given in the table
below. They include the macros.

==================  ======  ========  ====================================
Unit                Z       Cells     In ``make pnr``
==================  ======  ========  ====================================
``nyl_jobq``        256     23,344    yes
``nyl_ingest``      32      9,316     yes
``nyl_out``         32      2,689     yes
``nyl_banks``       32      7,635     yes
``nyl_code_table``  none    2,409     yes
``nyl_sched``       none    13,816    yes
``nyl_term``        32      1,279     yes
``nyl_cnu``         16      23,866    yes
``nyl_cnu``         32      47,387    no, above the limit
``nyl_core``        32      54,202    no, taken as its three parts
==================  ======  ========  ====================================

``nyl_cnu`` is laid out at Z = 16, a lane count that the block itself does
not offer. Its RTL takes the lane count as a parameter and needs no change
for it. At Z = 16 the unit passes Verilator lint and slang with the
warnings of ``make lint`` fatal, with and without the macro wrappers, and its
unit testbench (``dv/unit/cnu``) passes at Z = 16 with early decision on
seeds 1 to 9. The layout at Z = 16 shows the unit's timing and routing with half the lanes of
the reduced build. Most of its logic is repeated per lane, so its paths
keep their depth, but the shared controls drive half the load and the two
lane popcounts count half as many bits as at Z = 32.

The macros of a unit stand in columns, placed by ``syn/macro_place.tcl``
rather than by the flow's automatic macro placer. Every ASAP7 macro has all
its pins on its left edge, so the columns go in back-to-back pairs, and
every pin edge faces a channel of standard cell rows. The channel between
two pairs is 16 um wide (24 um in ``nyl_cnu``), and those at the edges of
the array are at least as wide. The channel holds the flops and hold buffers
of those pins. The automatic placer had stood the 20 macros of ``nyl_banks``
4 um apart, pin edge to pin edge, with those 4 um kept free of cells. Eleven
of them stood in one row along the bottom edge, and the cells of their pins,
with most of that run's 2,306 hold buffers, were packed into the strip above
that row, at up to 81 % local density against the 55 % aimed at. Detailed
routing ended its first pass with 3,682 violations, most of them on M2.

Up to routing the flow times a unit's ports against the estimate of its
insertion delay (section 2.2). The timing script of the routed unit then
reads the smallest and largest network latency of ``clk`` at each corner from
the timer's clock latency report, which it keeps in
``nyl_route_clock_latency.rpt``, sets the source latency of ``clk_io`` to
their midpoint and times that corner with it. Setup and hold slack, the
timing reports and the worst paths of a corner all come from that timing.
It also times reset assertion from ``rst_n`` to the outputs of the block
that the unit holds, with the clear arcs of the flops (section 2.3). The
results go into two sections of the summary, described in the table below,
which the check requires on every routed design and parses strictly.

=========  ============================================  ============================================
Section    Contents, per corner                          The check fails when
=========  ============================================  ============================================
``clock``  The estimate, the tree's minimum, maximum     The section is missing, or the figure used
           and midpoint, and the figure used for         is not the midpoint of the measured minimum
           ``clk_io``                                    and maximum
``reset``  The worst setup and hold slack from           A figure is negative, the count of block
           ``rst_n`` to the block's outputs, their       outputs is not the count that the design
           count, and the count of other outputs that    holds, no path is found in a unit that holds
           ``rst_n`` reaches on a timed path, or         such an output, another output is reached,
           ``none`` for a unit with none of them         or a unit with none of them does not state
                                                         ``none``
=========  ============================================  ============================================

Neither section is written after synthesis, where the clock is ideal, and
the check states that the ports were timed against the estimate.

The tree's minimum is read from the early (min) column of the latency report
and its maximum from the late (max) column. The check compares the figures
of the clock section with each other and does not read the report again. It
counts the block outputs that the design holds among the output ports of the
copy of the constraints that the timing script keeps
(``nyl_route_ports.sdc``), against the output ports of ``nyl_top`` or
``nyl_trk_top`` in the RTL, and fails when that copy is missing.

Before the first routed run, these parts of the route stage were run on the
synthesized ``nyl_jobq``, ``nyl_term`` and ``nyl_trk_top``, loaded in place
of the routed design, with network delays assigned to the clock pins (100 ps
to 200 ps at WC, 60 ps to 120 ps at BC) and, in some runs, to the pins of
the reset net. This exercised the reading of the latency report, the timing
of each corner against its midpoint, the reset section with and without the
block's outputs, and the check of both sections, which also failed as it
should on summaries edited to break each rule and on a run with the false
paths from ``rst_n`` removed. Both sections have since been written and
checked with a real clock tree and extracted parasitics on every unit routed
under the current constraints.

The clock tree of a unit with macros is built without the macros as
obstructions (``-no_obstruction_aware``), and its buffers are then legalized
by detailed placement. With the macros as obstructions, the branch buffers of
``nyl_cnu`` were moved into the channel at the centre of its die and drove
wires of up to 100 um to the leaf buffers. Before hold repair that tree
spanned 248 ps to 634 ps at BC (386 ps of skew), and hold repair stopped at
its buffer limit. Built without the obstructions, the tree spans 220 ps to
327 ps at BC, and the unit's estimate is 260 ps.

Under the current constraints, all eight units have been laid out, one at a
time, with the sources and constraints of commit ``2cf56a1``, which are the
current ones. Six ran on that commit. ``nyl_banks`` ran on it up to global
routing, in a run that was stopped during detailed routing, and the flow
resumed it from detailed routing on commit ``6d61e4a``, which differs only
in a checker module that is not synthesized. Its flow time is the sum of the
step logs that produced the result. ``nyl_cnu`` ran on commit ``cb70e1c``,
which adds its wider macro channel and lower utilization and changes nothing
for the other units. The results are given in the table below, from the
routed design with extracted parasitics. Each figure was measured by ``make
pnr-U`` for its unit ``U``, with four threads, and each check passed. The
eight summaries also pass the check of the current sources (section 1).
``make pnr``, which lays out every unit in one run, has not been run.

==================  ======  =======  =========  =========  ========  ========  =========  ==========  ==========  =========
Unit                Cells   Area     Setup, WC  Setup, BC  Hold, WC  Hold, BC  Reset, WC  Tree, WC    Tree, BC    Flow time
==================  ======  =======  =========  =========  ========  ========  =========  ==========  ==========  =========
``nyl_term``        1,538   195.9    +88.4      +186.7     +81.6     +18.9     none       117 to 140  55 to 69    157 s
``nyl_out``         3,223   425.8    +60.8      +299.1     +44.3     +26.8     +60.8      126 to 146  63 to 74    244 s
``nyl_ingest``      11,004  1,215.4  +49.9      +176.6     +61.6     +27.5     +49.9      120 to 140  66 to 79    1,726 s
``nyl_jobq``        27,268  3,541.4  +47.0      +274.2     +79.9     +15.5     +65.8      178 to 209  104 to 126  1,641 s
``nyl_code_table``  5,419   7,768.6  +235.2     +638.8     +80.6     +8.0      none       169 to 285  108 to 193  670 s
``nyl_sched``       16,556  2,086.6  +351.9     +579.1     +78.8     +24.8     none       152 to 173  86 to 101   883 s
``nyl_banks``       9,792   6,580.5  +104.4     +405.2     +56.7     +4.7      none       174 to 201  105 to 130  1,092 s
``nyl_cnu``         27,674  9,686.6  +181.0     +511.7     +63.5     +12.7     none       290 to 354  179 to 237  2,107 s
==================  ======  =======  =========  =========  ========  ========  =========  ==========  ==========  =========

Slacks and tree spans are in ps, rounded to the nearest ps, and areas in
um2. The reset column is the worst setup slack at WC from ``rst_n`` to the
block's outputs that the unit holds, and the worst setup path of each of
``nyl_out`` and ``nyl_ingest`` is that path, to ``m_axis_tuser`` and
``s_axis_tready``. No unit has a routing violation or an unrouted net. The
flow time of ``nyl_ingest`` includes 16 minutes for which the run was
stopped while CI used the machine. ``nyl_term``, ``nyl_sched``,
``nyl_banks`` and ``nyl_cnu`` hold no block output, so their reset sections
state ``none``. The worst setup path of ``nyl_term`` runs from the
``term_verdict`` flop to its port, whose budget is 0.10 P. That of
``nyl_sched`` runs from the ``cnu_sched_retire_column`` input to a busy flag
of the column scoreboard, and its worst hold path at BC from a token
register flop straight to the ``core_out_tok`` port. The worst setup path of
``nyl_jobq`` runs from ``pwdata`` to a slot descriptor, and its reset paths
reach ``prdata`` and ``pslverr``. The area of ``nyl_code_table`` includes
its 26 ``fakeregfile_128x64`` macros (7,303.3 um2), and its worst hold path
at BC runs from a write data flop to a macro's write data pin. The area of
``nyl_banks`` includes its 20 ``fakeregfile_128x64`` macros (5,617.9 um2).
Its worst setup path at WC runs from the read tile flop of a memory wrapper
through the parity check to ``banks_core_rd_perr``, and its worst hold path
at BC from the ``ingest_banks_wr_data`` input to a macro's write data pin.

``nyl_cnu`` is laid out at Z = 16 on a 180.1 um square die at 30 %
utilization. Its area includes its 2 ``fakeram7_64x256`` and 11
``fakeregfile_128x64`` macros (6,202.1 um2). Its worst setup path at WC runs
from a message flop of the write stage to the ``cnu_term_flip`` port, and
its worst hold path at BC from a pin copy flop of the Q FIFO to a macro's
read address pin. Hold repair put 1,965 buffers on 726 endpoints after the
tree and 1,084 on 657 endpoints after global routing. The first detailed
routing pass ended with 7,985 violations, the later passes left 587, 308,
11, 5, 4, 4 and then none, and the router peaked at 11.8 GB.

Two runs of these units came before the last changes of the flow. With the
reset input of a unit at 0.30 P, ``nyl_out`` missed setup at WC by 74.0 ps
from ``rst_n`` to ``m_axis_tuser``, through three reset buffers, the clear
arc of the output flop (113 ps at WC) and five buffers that hold repair had
put on the output. With 0.25 P, and with the clear arcs timed only by the
timing script, ``nyl_ingest`` missed by 3.6 ps from ``rst_n`` to
``s_axis_tready``, because no repair of the flow saw that path.

The layouts below were made under the earlier constraints (section 2), and
the table above supersedes them. Their results are given in the table below.
Slacks are from the routed design with extracted parasitics unless a stage
is named. Each figure was measured by ``make pnr-U`` for its unit ``U``, on
the sources given in the text.

==================  ===========================  ===========  ===========  ===========  ===========  =========  =====
Unit                Stage reached                Setup, WC    Setup, BC    Hold, WC     Hold, BC     Unrouted   DRC
==================  ===========================  ===========  ===========  ===========  ===========  =========  =====
``nyl_term``        routed, check passed         +1,262.8 ps  +1,533.6 ps  +35.3 ps     +37.2 ps     0          0
``nyl_out``         routed, check passed         +692.6 ps    +879.9 ps    +22.6 ps     +5.4 ps      0          0
``nyl_sched``       routed, check passed         +521.8 ps    +777.7 ps    +47.6 ps     +11.1 ps     0          0
``nyl_ingest``      routed, check passed         +257.2 ps    +676.3 ps    +28.6 ps     +15.8 ps     0          0
``nyl_banks``       routed, check passed         +603.9 ps    +1,326.7 ps  +89.9 ps     +1.6 ps      0          0
``nyl_jobq``        routed, check passed         +272.5 ps    +673.6 ps    +61.3 ps     +30.4 ps     0          0
``nyl_code_table``  routed, check passed         +706.3 ps    +1,285.8 ps  +81.2 ps     +19.8 ps     0          0
``nyl_cnu``         stopped in detailed routing  met          not timed    not timed    met          not known  not known
==================  ===========================  ===========  ===========  ===========  ===========  =========  =====

Where a run had not reached routing, "met" is the timing repair's own report
after global routing, with no setup violation and every hold violation
repaired to the 20 ps margin.

``nyl_term`` has 1,511 cells and 194.3 um2 after routing, in 433 s of flow
time. ``nyl_out`` has 3,048 cells and 413.9 um2 after routing, in 1,078 s.
Both were laid out on earlier sources.

``nyl_sched`` with the column counts has 16,346 cells and 2,065.2 um2 after
routing, in 6,351 s of flow time. Its first detailed routing pass ended with
3,618 violations, and the later passes removed them. The worst hold path at
BC runs from a flop straight to an output port. An earlier layout with one
scoreboard bit per column (7,592 cells) also passed.

``nyl_ingest`` has 10,140 cells and 1,158.6 um2 after routing, in 5,698 s,
with its ports timed against 100 ps. Its tree reaches its flops from 67.4 ps
to 150.8 ps. The first layout, timed against 150 ps, had missed hold at BC
by 1.8 ps on a flop-to-output path. Both runs came before the job and token
registers of the unit were given their reset, which changes the flop type
of those registers and adds no logic to a path.

``nyl_banks`` (Z = 32) has 9,689 cells, 951.8 um2 of cells and 20
``fakeregfile_128x64`` macros (5,617.9 um2) after routing, in 8,776 s of
flow time on four threads. It was the only layout on the machine, beside
simulation builds, and ran with the macro columns and the clock
tree of this section, on commit ``b52fc29``, before the unused shared write
registers were removed from the macro variant of the memory wrapper (which
synthesis had already dropped). Its first detailed routing pass ended with
2,038 violations after 51 minutes, the first optimization pass left 227 and
the later passes none, and the router peaked at 8.7 GB. The tree reaches the
macros and flops from 103.8 ps to 198.6 ps at WC, against the 200 ps that the
ports were timed with. The worst setup path runs from the read tile select
flop of a bank slice through the parity check to ``banks_core_rd_perr``, and
the worst hold path at BC from a flop straight to an output port. The two
earlier attempts were stopped by the kernel for want of memory while other
layouts and builds ran beside them, the second at 7.3 GB with 1,211
violations at 80 % of the first pass.

``nyl_jobq`` routed in its third attempt, the only layout on the machine,
on commit ``471a5f6`` with its ports timed against 180 ps. It has 27,351
cells and 3,545.0 um2 after routing, in 7,870 s of flow time on four
threads, and the router peaked at 8.9 GB. Global routing had no overflow on
any layer (17 % of the routing resources used). The first detailed routing
pass ended with 6,281 violations, 4,622 of them on M2 and 1,238 on M3, most
of them end-of-line keep-out, short and spacing violations between cell
pins. The report of the next pass (729 violations) shows where they sit:
spread over the core, densest in its middle and right part, with only 62
within 5 um of the die edge, so the ports were not their cause and the RTL
was left unchanged. The later passes left 398, 24, 1, 1 and then no
violation. Both earlier attempts had been stopped by the kernel for want of
memory while other runs shared the machine, the second after a first pass
that had ended with 6,537 violations.

The run missed hold at BC by 11.8 ps on paths from a flop straight to an
output port (``jobq_code_hdr``, ``jobq_abort``, ``pready``, ``prdata``,
``irq``), because its tree reaches the flops from about 110 ps to 120 ps at
BC, 60 ps earlier than the 180 ps that the ports were timed against. Timed
again with 120 ps, the same routed design holds with +14.0 ps at WC and
+37.2 ps at BC, with its setup slack unchanged, so the unit's estimate in
the constraint file is 120 ps. ``make pnr-nyl_jobq`` with that figure, on commit
``a7933fd`` (the fourth attempt, again the only layout on the machine, on
six threads), passed: 27,060 cells and 3,523.7 um2 after routing, in
4,524 s of flow time, with the router at 9.2 GB at its peak. Its first
detailed routing pass ended with 6,152 violations and the later passes left
599, 404, 22 and none. The table gives its slacks. The worst setup path
runs from the ``ingest_jobq_lookup_tag`` port to ``jobq_ingest_tag_fenced``,
and the worst hold path at BC from the ``pslverr`` flop to its port. The
tree reaches the flops from 104.1 ps to 203.9 ps at WC.

``nyl_code_table`` has 5,147 cells, 441.7 um2 of cells and 26
``fakeregfile_128x64`` macros (7,303.3 um2) after routing, in 3,455 s of flow
time. Its tree reaches the flops and macros from 113.1 ps to 298.3 ps at WC.
The first attempt, with the flow's automatic macro placer and the tree built
around the macros, was stopped by the kernel for want of memory at 8.2 GB,
70 % into its first detailed routing pass with 654 violations. The second,
with the macro columns and the tree of this section, ended its first pass
with 173 violations and routed clean. It ran on the sources before the
shared pin copy loop of the memory wrapper, which leaves the unit's cells
unchanged.

In its first two attempts, ``nyl_cnu`` at Z = 16 (23,866 cells, with 2
``fakeram7_64x256`` and 11 ``fakeregfile_128x64``) was floorplanned on a
156.8 um square die, with its 13 macros in two column pairs. The first
attempt, with the tree built around the macros and the ports timed against
180 ps, stopped in clock tree synthesis when hold repair reached its buffer
limit (914 endpoints, 5,773 buffers). The second attempt, with the tree of
this section and 260 ps, repaired hold at 563 endpoints with 1,476 buffers
after the tree and at 263 endpoints with 438 buffers after global routing,
with no setup violation. Its first detailed routing pass ended with 5,915
violations after 43 minutes, and the router had reached 10.3 GB when it was
stopped, 6 minutes into the second pass, to keep the machine's memory for
the other runs. That attempt has no routed result. Both attempts ran on the
sources before the check node unit drops the writes of a poisoned layer
visit. The second attempt ran at 40 % utilization with 16 um channels. Its
centre channel faces the pins of eight ``fakeregfile_128x64`` macros, and
where its violations lay was not recorded. The third attempt, with a
24 um channel between the column pairs and 30 % utilization, is given above.

5. Gate-level test
==================

``make gls`` synthesizes the reduced build (Z = 32, early decision and soft
input) with the flow's Yosys step and simulates its netlist
(``1_2_yosys.v``) with the ASAP7 cell models (``*RVT*.v`` and ``empty.v``)
and the behavioural macro models of ``dv/macros``. The netlist has 102,443
cells: 102,373 standard cells, of which 12,496 are flops (5,989 with
asynchronous reset), and 70 macros (67 ``fakeregfile_128x64`` and 3
``fakeram7_64x256``). The simulations are zero-delay, and the specify blocks
of the cell models are ignored.

The runs of ``make gls`` are given in the table below. Each can also be
started alone by its target.

=======================  =========  ======================================  ===========================
Target                   Simulator  Start state                             Test
=======================  =========  ======================================  ===========================
``gls-reset``            Icarus     Every flop and macro word unknown       Reset and registers
``gls-x-decode``         Icarus     Every flop and macro word unknown       Reset, registers, one job
``gls-random-decode``    Icarus     Flops unknown, macro words random       Reset, registers, one job
``gls-decode``           Verilator  Flops and macro words random            24 top-level tests
=======================  =========  ======================================  ===========================

Every run fails on an unknown control output, a mismatch against its
reference, a compile failure or a time-out (``GLS_TIMEOUT``, 5,400 s per
run), and ``make gls`` fails when the netlist is missing. A run that fails
for any reason fails the target.

5.1 Icarus test
---------------

``nyl_gls_tb`` drives the ports of the netlist only. It holds ``rst_n`` low
for four cycles, releases it and then:

* checks that ``pready``, ``pslverr``, ``s_axis_tready``, ``m_axis_tvalid``
  and ``irq`` are known in every cycle from the end of reset, and low in
  reset where the interface specification says so,
* reads ``ID``, ``CAPABILITY``, ``LIMITS``, ``QUEUE_STATUS``,
  ``ERR_STATUS`` and ``IRQ_STATUS`` and compares them with their reset
  values, with the ``ID`` value taken from the register table of the
  interface specification by ``make gls``. ``QUEUE_STATUS`` must show
  ``CT_CLEARING``, because the read falls in the code table clearing after
  reset,
* makes a read of an unmapped offset, checks ``pslverr``, the
  ``BAD_ACCESS`` bit and the ``ERROR`` interrupt cause, enables the cause,
  checks ``irq`` and clears the bit again.

With ``+DECODE`` it then polls ``QUEUE_STATUS`` every 100 cycles until
``CT_CLEARING`` is clear, which must happen within 3,600 cycles, and checks
that both queues are empty. It then loads the code ``small`` (read from the
test cases) into slot 0 and runs one hard-read job on the all-zero codeword with its
first bit read as a one. Every output beat must be known and zero, carry
the job tag and end with TLAST on the eighth beat with the pass flag clear.
The completion record must show the tag, ``CRC_FAIL`` (the all-zero payload
never passes its CRC), between 1 and 10 iterations and an unsatisfied-check
count of zero, and the queues and ``ERR_STATUS`` must be empty afterwards.
The test stops after 20 errors.

The macro models start from random contents in the RTL builds. Under the
define ``NYL_MACRO_X_START``, which only ``make gls`` sets, every word, the
read output and the read of a word written in the same cycle are unknown
instead.

5.2 Netlist build of the top-level testbench
--------------------------------------------

The build ``gls`` of ``dv/sim.mk`` compiles the top-level testbench with
Verilator around the netlist in place of the RTL. The define
``NYL_NETLIST`` removes what needs the RTL hierarchy: the hand-over probes
(and with them the probe's queue occupancy check), the fault hooks, the
cover module and the parameters of the block, and no checker module is
bound. Everything the testbench checks at the ports stays, which includes
the payload, the completion records, the status, the iteration and
unsatisfied-check counts against the reference model, the register reads,
the output stream rules and the reset values. A test that reads the probes
or injects faults cannot run on a netlist, so this build accepts only the
tests that do neither and fails any other test. The RTL builds are unchanged.

The tests that ``gls-decode`` runs are given in the table below. They are
every reduced run of the CI list that reads no probe and injects no fault,
with the same seeds, and they are listed in ``dv/gls/gls.list``. The runs
take ``GLS_JOBS`` jobs (2 by default) through ``dv/tools/run_tests.py``,
with ``+verilator+rand+reset+2``, so every flop and macro word starts
random. Every run of the list runs, and the target fails when a run that is
not marked ``known:`` fails, times out or does not end with ``TEST
PASSED``.

==================  ====  =====================================================
Test                Seed  Reached at the ports
==================  ====  =====================================================
``reduced_smoke``   31    Identity registers, both small codes at three error
                          rates, crafted CRC failures, limit zero
``stop_positions``  32    Convergence at each layer position, limit stops,
                          aborts at random times
``framing``         35    Missing, stale, unknown, duplicate and wrong-length
                          frames, fences, TID on the first beat only
``queues``          36    Full job and completion queues, refused submits,
                          features, locked code slots, header ranges, access
                          faults
``abort``           33    Abort in every job state, late aborts, abort-all,
                          aborts that find nothing
``reset``           34    Reset during loading, decoding and output, reset
                          values, reload
``soft``            37    Failed hard reads read again with two and three
                          planes
``soft_recovery``   39    Failed hard reads recovered by three-plane reads
``corners``         81    Zero LLR table, clean codewords, saturation, every
                          offset, limits zero to three
``early_decision``  84    Early decision against the same codewords without,
                          write counters against the model
``limit_max``       64    Iteration limit 255 with stall window 0 at full
                          input rate
``partial_walk``    75    Short frames and frames aborted mid-frame, then good
                          jobs
``probe_tid``       83    Unknown and fenced frames whose later beats carry a
                          waiting tag, with ``s_axis_tready`` low and high
``apb_reset``       86    Register write, submit and read cut by ``rst_n`` in
                          each APB phase
``code_limits``     85    A code at every table limit beside the main code,
                          hard and soft reads
``bad_table``       93    Broken and unwritten code table entries, each job
                          completing once with a consistent record and frame
``reset_apb``       95    Writes and a submit across the reset window and the
                          first cycles out of reset
``repeat_columns``  97    Rows that repeat a column, records, frames and
                          performance counters against the model
``sticky_meet``     102   A W1C clear of ``UNKNOWN_FRAME`` aimed at the
                          discard that sets it
``unfence_meet``    104   A submit of a fenced tag aimed at the discard that
                          clears the fence
``fence_meet``      106   ``ABORT`` and ``TAG_RELEASE`` aimed at the flush that
                          fences a tag
``code_payload``    111   Headers with one and two information columns,
                          refused and accepted, and jobs on them
``table_clear``     122   Unwritten entries after reset in every slot end
                          ``PARITY_ERROR``
``clear_timing``    124   Accesses held through reset and placed in the last
                          cycle of the code table clearing and the first after
==================  ====  =====================================================

The other 24 reduced runs of the CI list cannot run on a netlist.
``parity``, ``parity_load``, ``walk_parity``, ``table_entries``,
``copy_a_shift``, ``parity_close_abort`` and ``parity_drop_abort`` inject
faults into the memories. ``abort_traffic``, ``code_writes``,
``queue_traffic``, ``reset_control``, ``fail_fast``, ``abort_output``,
``slot0_write``, ``abort_flush``, ``abort_walk``, ``abort_offered``,
``irq_causes``, ``full_queues``, ``submit_rules``, ``abort_boundary``,
``abort_held`` and ``abort_repeat`` (two runs) time their steps or judge their results from the hand-over
probes. The same holds for ``bank_turn`` and ``throughput``, which run on
the default build only.

Verilator compiles the platform's combinational cells as they are, but the
outputs of its flop primitives change within the clock edge, so the macro
models, which are clocked by the same edge, sampled the next cycle's address
and enable and the decode stalled. The build therefore replaces the two flop
cells that the netlist uses (``DFFHQx4_ASAP7_75t_R`` and
``DFFASRHQNx1_ASAP7_75t_R``) with the models of ``dv/gls/nyl_gls_flops.sv``,
written from their Liberty functions, and fails on any other flop, latch or
clock gate cell. Icarus keeps the platform models. The build compiles the
C++ without optimization, because the netlist gives about 57 MB of it (173
MB with the platform's flops, which took 19 minutes and 3.4 GB to build).

5.3 Results
-----------

The results of ``make gls`` on commit ``73e575f`` are given in the table
below. The steps ran through their own targets, the Icarus runs one after
another and the Verilator runs on two jobs. The machine was shared with
other synthesis and simulation runs at a load of 20 to 28 on its eight
cores, and each Verilator run received about an eighth of a core, so the
wall times are several times those of a quiet machine. The three Icarus
runs were timed together, with their compiles.

=====================================  ==========================  ============  ==========
Step                                   Result                      Wall time     CPU time
=====================================  ==========================  ============  ==========
Synthesis of the reduced build         102,443 cells               18 min 18 s
``gls-reset``                          Pass, 202 ns simulated      28 min 43 s
``gls-x-decode``                       Pass, 9,614 ns simulated
``gls-random-decode``                  Pass, 9,614 ns simulated
Verilator build of ``gls``             No warning, 60 MB of C++    23 min 6 s
``gls-decode``                         24 of 24 runs pass          43 min 38 s   11 min 19 s
=====================================  ==========================  ============  ==========

The whole target was not timed on a quiet machine, so whether it stays
within 20 minutes there is not shown. An earlier run on a quieter machine,
before the code table clearing and the added tests, took 1,218 s, with
synthesis 7 min 22 s, the Verilator build 4 min 37 s, the three Icarus runs
2 min 36 s and the ten Verilator runs 108 s. Against that run the cost has
grown in two places. The Icarus decode runs now wait out the 3,200 cycles
of the code table clearing before they load the code, so they simulate
9,614 ns instead of 1,297 ns, which is expected to add several minutes. The
ten Verilator runs took 301 s of CPU time here against their 108 s of wall
time then, so the 679 s of all 24 runs point to about 4 minutes on one job
and 2 minutes on two. The whole target is therefore expected to exceed 20
minutes on a quiet machine, mainly because of the Icarus runs.

The runs of ``gls-decode`` are given in the table below. Jobs are the jobs
completed, as the testbench counts them at the end of the test. The status
counts are those of the records that the completion poller took, so they
fall short of the jobs in tests that pop some records themselves.

==================  ====  ====  ================================================  ======  =========  ========
Test                Seed  Jobs  Status                                            Cycles  Wall time  CPU time
==================  ====  ====  ================================================  ======  =========  ========
``reduced_smoke``   31    76    66 ``SUCCESS``, 2 ``CRC_FAIL``, 8 ``LIMIT``       32,831  296 s      51 s
``stop_positions``  32    104   32 ``SUCCESS``, 40 ``LIMIT``, 32 ``ABORTED``      23,066  204 s      37 s
``abort``           33    42    27 ``SUCCESS``, 2 ``LIMIT``, 13 ``ABORTED``       14,264  183 s      23 s
``reset``           34    16    16 ``SUCCESS``                                    22,654  349 s      34 s
``framing``         35    36    26 ``SUCCESS``, 1 ``ABORTED``,                    9,554   150 s      14 s
                                9 ``INPUT_ERROR``
``queues``          36    57    57 ``SUCCESS``                                    17,169  212 s      26 s
``soft``            37    60    35 ``SUCCESS``, 25 ``LIMIT``                      38,136  418 s      55 s
``soft_recovery``   39    12    6 ``SUCCESS``, 6 ``STALL``                        10,154  76 s       13 s
``limit_max``       64    3     2 ``SUCCESS``, 1 ``LIMIT``                        20,776  254 s      30 s
``partial_walk``    75    10    2 ``SUCCESS``, 4 ``ABORTED``, 4 ``INPUT_ERROR``   4,432   37 s       5 s
``probe_tid``       83    24    20 ``SUCCESS``, 4 ``ABORTED``                     7,857   81 s       10 s
``apb_reset``       86    2     2 ``SUCCESS``                                     29,011  323 s      39 s
``corners``         81    24    13 ``SUCCESS``, 1 ``CRC_FAIL``, 10 ``LIMIT``      13,882  127 s      16 s
``early_decision``  84    52    43 ``SUCCESS``, 9 ``LIMIT``                       19,837  272 s      31 s
``code_limits``     85    25    21 ``SUCCESS``, 1 ``CRC_FAIL``, 3 ``LIMIT``       75,584  849 s      110 s
``bad_table``       93    60    28 ``SUCCESS``, 12 ``LIMIT``                      27,704  352 s      42 s
``reset_apb``       95    4     4 ``SUCCESS``                                     14,727  168 s      21 s
``repeat_columns``  97    32    23 ``SUCCESS``, 2 ``CRC_FAIL``, 6 ``LIMIT``,      23,718  202 s      33 s
                                1 ``STALL``
``sticky_meet``     102   17    2 ``SUCCESS``, 15 ``ABORTED``                     5,767   36 s       7 s
``unfence_meet``    104   13    2 ``SUCCESS``, 11 ``ABORTED``                     5,243   31 s       6 s
``fence_meet``      106   33    17 ``SUCCESS``, 1 ``ABORTED``,                    8,635   37 s       9 s
                                6 ``INPUT_ERROR``
``code_payload``    111   3     2 ``SUCCESS``, 1 ``CRC_FAIL``                     4,040   8 s        3 s
``table_clear``     122   15    8 ``SUCCESS``, 7 ``PARITY_ERROR``                 19,773  189 s      27 s
``clear_timing``    124   5     4 ``SUCCESS``, 1 ``PARITY_ERROR``                 24,210  265 s      36 s
==================  ====  ====  ================================================  ======  =========  ========

The runs were not compared with RTL runs of the same seeds record by
record. The cycle counts are about 3,200 cycles higher than in the earlier
run for every reset, because of the code table clearing.

In ``gls-reset`` every control output is known from the end of reset and
every register read matches. While the block is idle only ``m_axis_tdata``
stays unknown, because its data flops have no reset and no frame has been
sent. It is qualified by a known low ``m_axis_tvalid``.

In ``gls-random-decode`` the job completes with ``CRC_FAIL`` in 2 iterations
and every output is known, so flops that start unknown do not reach the
outputs. ``gls-x-decode`` runs the same job with every memory word unknown
as well, and passes with the same record.

After the code table clearing was added to the block, ``gls-reset`` failed,
because the test expected ``QUEUE_STATUS`` to read 0x00020000 right after
reset and it read 0x00060000 (``CT_CLEARING`` set, as the interface
specification requires), and the decode runs would have had their
``CT_DATA`` writes refused. The test now expects the bit and waits for the
clearing to end before it loads the code.

Two changes to the RTL came from these runs. The first iteration reads sign
and magnitude words that were never written in the codeword. Their
magnitude was masked, but the sign still chose between adding and
subtracting zero, so with unknown words the Q values and the Q FIFO parity
became unknown and reached ``m_axis_tvalid`` and ``irq``. The read stage now
masks the sign with the magnitude. Separately, after the scheduler and check
node changes the netlist folded the tag compares of empty job queue slots
into the input control, so ``s_axis_tready`` stayed unknown after reset. The
job queue descriptors are now reset.

Not covered at gate level: timing (no delays are annotated), the routed
netlists, the default and other builds, soft input in the Icarus test, the
top-level tests that read the probes or inject faults, and the assertions of
the bound checkers.

6. Tracking engine
==================

The read-threshold tracking engine (``nyl_trk_top``) is implemented with the
flow, configuration and constraint file of the decoder, as a design of its
own. It is synthesized and laid out whole. The configuration takes its
sources from its own file list (``rtl/nyl_trk.f``) when ``NYL_UNIT`` is
``nyl_trk_top``, with no parameters, the flow variant ``base`` and a
floorplan utilization of 40 %. The context table is mapped to two
``fakeregfile_128x64`` macros under ``NYL_ASAP7_MACROS``, which stand in one
column pair placed by ``syn/macro_place.tcl``. The runs use their own work
folder (``build/impl-trk``) and their own copy of the timing script, and the
summaries are checked by ``syn/check_reports.py`` as for the decoder.

The make targets of the engine are given in the table below. None of them
runs in CI.

==================  ===============================================================
Target              Run
==================  ===============================================================
``make synth-trk``  Synthesis and static timing at both corners, and the cell
                    count against the layout limit of 40,000
``make pnr-trk``    Synthesis, the cell count check and the layout to a routed
                    design, judged as the decoder's units are
``make gls-trk``    Gate-level runs of the ``synth-trk`` netlist in Icarus and
                    Verilator
==================  ===============================================================

``synth-trk`` judges setup at WC and BC and fails on negative slack, on a
port without a minimum or maximum delay and on a cell count above the limit.
Both checks run in every build, so the timing is reported also when the
count fails. Synthesis takes at most two cores (``TRK_SYN_CORES``).

6.1 Constraints
---------------

The engine takes the clock, port budgets, driver and load of section 2. Its
port groups and the side of each port inside the engine are given in the
table below.

=================  =======================================  ============================================
Group              Ports                                    Inside the engine
=================  =======================================  ============================================
APB                ``psel`` to ``pprot`` in,                Outputs driven from flops
                   ``prdata``, ``pready``, ``pslverr`` out
Input stream       ``s_axis_tvalid``, ``s_axis_tdata``,     ``s_axis_tready`` driven from a flop, data
                   ``s_axis_tlast``, ``s_axis_tid`` in,     taken into flops
                   ``s_axis_tready`` out
Lookup             ``lkp_valid``, ``lkp_ctx`` in,           Response driven from flops, ``lkp_ready``
                   ``lkp_ready``, ``lkp_rsp_valid``,        from the table's read arbitration
                   ``lkp_rsp_offset``, ``lkp_rsp_error``
                   out
Interrupt          ``irq`` out                              Driven from a flop
=================  =======================================  ============================================

No output depends on an input in the same cycle (the timer finds no path
from an input to an output), so the engine takes the default budget of
section 2.1 at every port.
``lkp_ready`` is the one output that is not a flop output. It is formed from
the estimator's and the APB read requests of the table's read port, which
leave flops. ``pprot`` is ignored and reaches no cell.

The top of the engine holds its own reset synchronizer, so ``rst_n`` of
``nyl_trk_top`` takes the reset constraints of ``nyl_top`` (section 2.3).
The estimate of its clock tree insertion delay is 150 ps. It was scaled
before any layout of the engine from its size (about 7,000 flops on the
143 um die of an early floorplan) between the measured tree of
``nyl_ingest`` and the figure of ``nyl_jobq``. The tree of the engine's
layout spans 254 ps to 287 ps at WC and 148 ps to 175 ps at BC
(section 6.3). Before the clock tree both clocks carry the estimate, so the
synthesis figures below do not depend on it.

6.2 Synthesis
-------------

``make synth-trk`` synthesizes the engine as one flat netlist and times it
before placement, with the clock ideal and no wire load. The results are
given in the table below. The current sources are those of commit
``db0a4aa``, whose input unit holds two page slots and whose estimator reads
the level counts from the held slot. The other columns give the sources
before that change (commit ``521fe43``) under the same constraints, the first
sources (commit ``1f414b6``) and the sources after the estimator was made
serial and the input unit counts each plane as it arrives (commit
``aeea192``). The two earliest runs came before the current constraints and
gave every input 0.30 P where it now takes 0.50 P (section 2.1).

=========================================  ==========================  ==========================  ==========================  ==========================
Figure                                     ``db0a4aa`` (current)       ``521fe43``                 ``1f414b6``                 ``aeea192``
=========================================  ==========================  ==========================  ==========================  ==========================
Standard cells                             39,563                      38,172                      53,430                      41,010
Macros                                     2 ``fakeregfile_128x64``    2 ``fakeregfile_128x64``    2 ``fakeregfile_128x64``    2 ``fakeregfile_128x64``
Cells counted against the layout limit     39,565                      38,174                      53,432                      41,012
Area, cells                                5,285.1 um2                 5,114.1 um2                 7,173.7 um2                 5,575.2 um2
Area, macros                               561.8 um2                   561.8 um2                   561.8 um2                   561.8 um2
Worst setup slack, WC                      +153.4 ps                   +166.0 ps                   +626.4 ps                   +683.4 ps
Worst setup slack, BC                      +754.9 ps                   +760.4 ps                   +1,253.0 ps                 +1,275.1 ps
Worst hold slack, WC (not judged)          +34.5 ps                    +33.8 ps                    +53.8 ps                    +36.1 ps
Worst hold slack, BC (not judged)          +9.0 ps                     +9.0 ps                     +20.5 ps                    +18.2 ps
Ports without a minimum or maximum delay   none (330 in, 47 out)       none (330 in, 47 out)       none (330 in, 47 out)       none (330 in, 47 out)
Flow time                                  109 s                       83 s                        334 s                       199 s
=========================================  ==========================  ==========================  ==========================  ==========================

On commit ``db0a4aa`` ``make synth-trk TRK_SYN_CORES=2`` passes both
checks, with 124 s of wall time on two cores beside a layout and simulation
builds. The count is 435 cells below the limit and 1,391 above
that of commit ``521fe43``. The worst setup path at WC runs from ``paddr[1]``
through the register decode into a job queue entry
(``u_regs.u_queue.job_q[2][68]``). It has 26 cells, 5 of them buffers, and
takes 1,140.2 ps after the input delay of 1,302.0 ps. The next paths run
from ``s_axis_tdata[64]`` into a group sum flop of the fourth popcount
(+186.1 ps) and from ``paddr[1]`` into other flops of the job queue
(+209.6 ps to +299.2 ps). At BC the worst setup path is the same
(+754.9 ps). The worst hold paths at BC run from output flops to ``irq``,
``lkp_rsp_valid`` and ``pslverr`` (+9.0 ps against the output hold of
40 ps), and from the context command register of ``u_regs`` to the write
data pins of the table macros (+18.2 ps).

On commit ``521fe43`` ``make synth-trk`` passes both checks, with 93 s of
wall time on two cores beside a layout and a full-size synthesis. Its worst
setup path runs from ``s_axis_tdata[136]`` through the lane masks of the
input unit into a group sum flop of its fourth popcount
(``u_hist.u_count.gen_popcount[3].u_pop.group_s1[19]``). It has 25 cells,
none of them buffers, and takes 1,116.8 ps after the input delay of
1,302.0 ps (a + W at the default budget). Every path below +311.0 ps runs
from ``s_axis_tdata`` into a popcount group sum flop, and the next runs from
``paddr[1]`` into a job queue entry. At BC the worst setup path is the same
(+760.4 ps). The worst hold paths at BC run from output flops to ``irq``,
``lkp_rsp_valid`` and ``pslverr`` (+9.0 ps against the output hold of
40 ps), and from ``lkp_ctx`` to the read address pins of the table macros
(+20.2 ps).

In the two earlier runs timing passes at both corners, and the target fails
on the cell count alone, which is above the layout limit. The worst setup
path of the second run starts where that of the first does (``paddr[1]`` to
the offer register of the input unit, +683.4 ps). The worst setup paths of
each port group and the worst path between flops of the first run are given
in the table below, at WC.

=============================  =======================================  ===========
Start point                    End point                                Slack
=============================  =======================================  ===========
``paddr[1]``                   ``u_regs.regs_hist_offer[84]``           +626.4 ps
``pwdata[0]``                  ``u_regs.regs_hist_offer[73]``           +941.6 ps
``s_axis_tid[5]``              ``u_regs.regs_hist_offer[82]``           +1,164.4 ps
``s_axis_tvalid``              ``u_regs.regs_hist_offer[82]``           +1,245.6 ps
``lkp_ctx[3]``                 ``u_ctx.forward_q``                      +1,292.4 ps
``s_axis_tdata[248]``          ``u_hist.u_count.column_plane0_q[248]``  +1,705.6 ps
``u_regs.regs_ctx_cmd[70]``    ``lkp_ready``                            +1,350.5 ps
``u_est.est_hist_page_ready``  ``u_est.u_fit.num_q[27]``                +869.8 ps
=============================  =======================================  ===========

The worst path runs from the APB address through the register decode of a
``SUBMIT`` write and the job queue into the offer register of the input unit.
It has 25 cells, 6 of them buffers, and takes 1,184.4 ps after the 781.2 ps
input budget. The worst path between flops runs from the estimator's page
handshake through the shared multiplier of the fit into its numerator
register. It has 36 cells, 5 of them buffers, and takes 1,711.2 ps from the
clock edge. The path to ``lkp_ready`` has 10 cells, and every other output
leaves a flop, with at least +1,686.9 ps. At BC the worst setup path is the
same ``paddr[1]`` path (+1,253.0 ps).

The worst hold paths at BC run from the context word register of the
estimator (``u_est.est_ctx_wr_word``) and the context command register of
``u_regs`` straight to the write data pins of the table macros (+20.5 ps),
then from output flops to their ports (+29.0 ps). Hold is reported here and
judged on the routed design only, as for the decoder (section 3).

The flops of the netlist of the first sources (commit ``1f414b6``) are given
by unit in the table below. There, the input unit's count stage kept the
assembled column and its snapshot (seven registers of 256 bits) and the
stages of its four popcounts. The count stage of commit ``aeea192`` keeps the
decoded beat and planes 0 and 1 only and counts each plane as it arrives, and
its flops have not been counted by unit. The job and completion queues of
``u_regs`` are held in flops in both.

====================  =====  ===========================================================
Unit                  Flops  Largest registers
====================  =====  ===========================================================
``u_hist.u_count``    2,537  Column and snapshot planes, 7 x 256, popcount stages 432
``u_regs``            1,787  Job queue 728, completion queue 600
``u_est``             1,605  Page register 324, fit 567, side stage 383
``u_hist``            632    Page handed to the estimator 341, ended flags 170
``u_ctx``             421    Context valid flags 256
``u_rst_sync``        2
====================  =====  ===========================================================

6.3 Layout
----------

The engine is laid out whole by ``make pnr-trk``. The layout ran with four
threads on commit ``7dd37eb``, whose engine logic, constraints and flow
are the current ones (later commits change only comments of its sources),
in a work folder outside the build folder
(``TRK_PNR_WORK``). Synthesis passed the cell count check (39,565 cells,
section 6.2), and the design routed with no unrouted net and no DRC
violation, but the check fails on setup at WC. The results are given in the
table below, from the routed design with extracted parasitics.

===========================================  ====================================================
Figure                                       Result
===========================================  ====================================================
Cells                                        41,901 (2 ``fakeregfile_128x64``)
Area                                         6,144.8 um2, of which 561.8 um2 of macros
Setup slack, WC and BC                       -94.9 ps (fails), +497.1 ps
Hold slack, WC and BC                        +63.2 ps, +21.1 ps
Reset assertion to the outputs, setup        +88.0 ps at WC (``lkp_ready``), +497.1 ps at BC
Reset assertion to the outputs, hold         +377.7 ps at WC, +177.0 ps at BC
Output bits that reset assertion reaches     47 of the engine's, no other
Tree, WC                                     253.6 ps to 287.4 ps, midpoint 270.5 ps
Tree, BC                                     148.3 ps to 174.9 ps, midpoint 161.6 ps
Unrouted nets, DRC violations                0, 0
Flow time                                    4,080 s, on the shared machine beside simulations
===========================================  ====================================================

The worst setup path at WC runs from ``s_axis_tdata[92]`` through 6 hold
buffers and an input buffer (about 214 ps at WC) and the lane masks of the
input unit into a group sum flop of popcount 3. Two more paths miss, from
``paddr[5]`` into a job queue entry (-0.6 ps) and from ``psel`` into page
slot 0 of the input unit (-0.5 ps). The worst hold path at BC runs from the
``prdata[25]`` flop to its port. Reset assertion, from ``rst_n`` at 0.10 P
through the clear of the synchronizer to the outputs, is met at both
corners.

The misses come from the estimate of 150 ps, against which the repairs after
clock tree synthesis and global routing timed the ports at both corners
(section 2.2). The tree reaches the flops from 254 ps to 287 ps at WC, so
input hold at WC looked about 100 ps short, and hold repair after the tree
put 2,263 buffers on 1,089 endpoints. Input setup at WC looked 120 ps better
to the repairs than to the routed check, which times it against the WC
midpoint, so every missing path starts at an input. A larger estimate would
instead make output hold at BC, which has +21.1 ps at 150 ps, look short and
pad every output, so no single estimate serves both corners. A mend needs a
latency of ``clk_io`` for each corner in the repair steps, which read one
constraint file for both, and it has not been tried.

6.4 Gate-level test
-------------------

``make gls-trk`` simulates the ``synth-trk`` netlist (``1_2_yosys.v``) with
the ASAP7 cell models and the macro model of ``dv/macros``, with no delays.
Its runs are given in the table below.

==================  =========  ===========================================  ==============================
Target              Simulator  Start state                                  Test
==================  =========  ===========================================  ==============================
``gls-trk-x``       Icarus     Every flop and macro word unknown            Reset, registers, context, one
                                                                            hard-read job
``gls-trk-top``     Verilator  Flops and macro words random                 The 40 top-level runs of
                                                                            ``dv/trk/gls/gls.list``
==================  =========  ===========================================  ==============================

``nyl_trk_gls_tb`` drives the ports only. It lowers ``rst_n`` just after
time zero, checks the reset values of the outputs after four cycles,
releases reset and then checks that ``pready``, ``pslverr``,
``s_axis_tready``, ``lkp_ready``, ``lkp_rsp_valid`` and ``irq`` are known in
every cycle. It reads ``ID`` (compared with the register table of the
engine's interface specification), ``CAPABILITY`` and the status registers,
makes a bad access and checks ``BAD_ACCESS``, the ``ERROR`` cause and
``irq``. It then looks up a context that was never written (error, offset
0), writes context 42 with the context of the first worked example of the
engine's algorithm specification, reads it back and looks it up (offset -2),
and runs the hard-read job of that example. The frame has 128 columns, with
n1 = 16,268, n0 = 16,500, e10 = 9 and e01 = 41. The record must read
``UPDATED``, e10 9, e01 41, estimate 59 and offset -14, which the same test
also reads back from the context (with one page) and the lookup (-1 DAC
step). The completion cause must reach ``irq`` and leave it with the pop.

``gls-trk-top`` builds the engine's top-level testbench around the netlist
under ``NYL_NETLIST``, with the platform's flop cells replaced by the models
of ``dv/gls`` as in the decoder's netlist build. The testbench then checks
at the ports only, and lookup results are checked against the offsets each
context took, in order (tracking engine verification document, section
3.6). The netlist build fails at its start every test that it does not
list as reading no internal signal. The list holds the 26 runs of the
default build in the engine's test list that read no internal signal and
inject no fault, each with its seed there, and the 14 runs of the minimal
build of the same tests, with their seeds, on the same netlist. It includes
``throughput_mix``, ``throughput_short`` and ``long_after_short``, which read
no internal signal under ``NYL_NETLIST``, and ``measure_pages``,
``backpressure``, ``offset_limits``, ``extreme_pages``, ``extreme_levels`` and
``tag_reuse``. ``one_beat_offer`` is not in the list, because half of its
rounds abort the job of the one-beat frame and the outcome of an abort is
judged from the record push and the context write, which the netlist build
does not see. The runs take ``TRK_GLS_JOBS`` jobs (2 by default) through
``dv/tools/run_tests.py``, and a run passes on a clean exit whose last
result line is ``TEST PASSED``.

The results of the steps of one ``make gls-trk TRK_GLS_JOBS=2`` on commit
``52ec1d8`` are given in the table below. The netlist came from ``make
synth-trk TRK_SYN_CORES=2`` on commit ``db0a4aa`` (section 6.2), whose engine
sources are the same. The target passed in 3 min 38 s of wall time, on the
shared machine beside a layout and simulation builds.

======================================  =====================================================  =========
Step                                    Result                                                 Wall time
======================================  =====================================================  =========
``gls-trk-x``                           Pass, 1,268 ns simulated, no unknown control output,   9 s
                                        ``prdata`` and the lookup response known while idle
Verilator build of the top-level        No warning, 27 MB of C++                               111 s
testbench
``gls-trk-top``                         Pass, 40 of 40 runs                                    97 s
======================================  =====================================================  =========

The runs of ``gls-trk-top`` are given in the table below. Records are the
records popped and compared with the model, and lookups the lookup results
checked against the contexts' offsets. The 40 runs popped 7,022 records,
checked 374,029 lookups and took 775,268 cycles.

====================  ====  =======  =====================  =======  ======  =========
Test                  Seed  Records  Frames (1/2/3 planes)  Lookups  Cycles  Wall time
====================  ====  =======  =====================  =======  ======  =========
``measure_pages``     52    104      60/0/44                53,339   53,840  15.5 s
``long_after_short``  76    539      219/146/174            9,476    36,995  11.9 s
``throughput_short``  75    633      253/199/181            14,781   37,881  10.9 s
``throughput_short``  74    621      269/181/171            14,165   35,892  10.5 s
``random_jobs``       16    320      96/119/105             15,233   25,747  8.9 s
``throughput_mix``    73    361      123/113/125            7,525    30,263  9.3 s
``throughput_mix``    71    361      125/117/119            12,452   29,976  9.3 s
``random_jobs``       1     320      104/110/106            10,786   27,361  6.6 s
``random_jobs``       17    320      112/117/91             11,828   30,415  9.8 s
``backpressure``      56    186      63/60/63               14,947   24,930  6.1 s
``throughput``        13    96       32/32/32               0        15,556  3.4 s
``extreme_levels``    53    96       32/32/32               10,352   15,848  3.0 s
``latency``           14    30       10/10/10               14,057   14,420  3.2 s
``back_to_back``      3     96       32/32/32               2,222    11,916  2.9 s
``lookup_updates``    9     120      45/34/41               10,858   11,329  2.6 s
``lookup_updates``    19    120      42/36/42               11,610   12,089  2.0 s
``gain_sweep``        15    48       16/16/16               0        13,669  2.6 s
``framing``           4     54       15/19/20               487      8,002   1.3 s
``one_column``        12    96       32/32/32               0        11,475  1.9 s
``offset_limits``     45    24       0/12/12                617      7,493   1.0 s
``tag_reuse``         74    32       11/10/11               0        7,424   1.0 s
``no_context``        7     30       12/7/11                7,136    7,451   1.1 s
``submit_refuse``     5     8        1/7/0                  0        5,587   1.2 s
``smoke``             2     6        2/2/2                  57       5,377   1.1 s
``extreme_pages``     47    64       24/20/20               1,300    7,264   1.8 s
``pop_empty``         6     3        1/1/1                  0        5,813   0.8 s
``measure_pages``     62    104      60/0/44                53,079   53,581  16.0 s
``long_after_short``  77    535      216/143/176            9,356    36,995  8.4 s
``throughput_mix``    72    361      120/118/123            12,702   30,751  6.5 s
``random_jobs``       24    320      96/111/113             12,240   29,538  6.1 s
``random_jobs``       22    320      108/108/104            16,846   29,027  7.3 s
``backpressure``      66    196      58/62/76               15,189   25,048  5.3 s
``extreme_levels``    54    96       32/32/32               5,323    16,389  3.9 s
``back_to_back``      25    96       32/32/32               2,150    12,219  2.1 s
``lookup_updates``    30    120      38/46/36               9,938    10,398  2.0 s
``tag_reuse``         75    32       12/11/9                0        8,755   1.0 s
``framing``           26    54       23/18/13               524      7,690   1.1 s
``no_context``        27    30       7/7/16                 7,181    7,496   1.6 s
``extreme_pages``     48    64       24/20/20               6,201    7,962   1.5 s
``smoke``             21    6        2/2/2                  72       5,406   0.6 s
====================  ====  =======  =====================  =======  ======  =========

The figures that these tests measure at the ports on the netlist are no
input cycle lost between frames of 16 columns or more, also right after
short frames (limit 2), every wait before a short frame within the limit of
its boundary (worst 44 cycles against a limit of 44), a record at most 50
cycles after TLAST (read resolution 4 cycles, limit 100) and at most 11, 35
and 42 cycles lost after one-column frames of one, two and three planes
(limits 12, 36 and 43).

Not covered at gate level: timing, a routed netlist, the bound checkers,
aborts, context writes that meet a job, events that meet a register access,
reset during traffic and parity faults.
