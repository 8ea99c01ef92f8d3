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
a missing macro, an unrouted net or a router DRC violation.

The make targets are given in the table below. None of them runs in CI.

===============  ==========================================================
Target           Run
===============  ==========================================================
``make synth``   Synthesis and static timing of ``nyl_top`` at full size
``make pnr``     Layout of every unit in turn, from synthesis to routing
``make pnr-U``   Layout of unit ``U`` alone
``make gls``     Gate-level test of the reduced build's netlist in Icarus
===============  ==========================================================

2. Constraints
==============

The clock ``clk`` has a period of 2,604 ps. Its insertion delay is taken as
450 ps, as ideal latency before the clock tree is built. Ports are timed
against a virtual clock ``clk_io`` with the same source latency, so that
port paths are timed alike before and after the clock tree. The port budgets
are given in the table below.

=======================  ========  ================================================
Constraint               Value     Reason
=======================  ========  ================================================
Input delay, maximum     781.2 ps  30 % of the period for the logic outside
Input delay, minimum     40 ps     A flop outside with no logic before the port
Output delay, maximum    781.2 ps  30 % of the period for the logic outside
Output delay, minimum    -20 ps    A flop outside with no logic after the port
Input driver             BUFx2
Output load              4 fF
=======================  ========  ================================================

A unit takes the same budgets at its own ports, so two units that meet them
also meet the period between them. The only exception is a false path from
``rst_n`` of ``nyl_top``, which is asserted with no relation to ``clk`` and
reaches only the two flops of the reset synchronizer. A unit's ``rst_n`` is
the synchronized reset and is timed like any other input. Before placement the
synchronized reset is one unbuffered net, so recovery and removal are checked
on routed designs only.

The corners are WC (slow, setup) and BC (fast, hold). The macro Liberty
files have one corner, which both corners use.

3. Synthesis
============

``make synth`` synthesizes the default build (Z = 256, early decision and
soft input) as one flat netlist and times it before placement. The clock is
ideal, wires have no load and nets are not yet buffered, so a net that drives
many macro pins from one cell shows its whole pin load. Every address and
enable net of the posterior banks reaches the ten macro tiles of one bank
slice at most (Nylon-LDPC Microarchitecture, section 3.3).

The results of the current sources are given in the table below.

=========================================  ====================================================
Figure                                     Result
=========================================  ====================================================
Cells                                      512,244 standard cells and 332 macros
Area                                       176,655.5 um2 (61,719.6 um2 of cells,
                                           114,935.9 um2 of macros)
Macros                                     315 ``fakeregfile_128x64``, 17 ``fakeram7_64x256``
Worst setup slack, WC                      -22,906.9 ps
Worst setup slack, WC, logic to logic      +175.6 ps
Worst setup slack, BC                      -34,708.5 ps
Worst hold slack, WC                       +43.5 ps
Worst hold slack, BC                       -1.9 ps
Ports without a minimum or maximum delay   none (322 inputs, 303 outputs)
Flow time                                  2,244 s
=========================================  ====================================================

``make synth`` fails. The failing setup paths run from the code table write
address (``u_jobq.jobq_ct_wr_addr[0]``) to the write masks of both code table
copies. The address bit selects which of the two entries of a packed row is
written, so one flop drives 444 pins (2.2 pF) and one inverter drives 442
macro mask pins. The code table now registers the write once per copy and per
tile, so the select reaches one tile's mask pins from each flop. The
full-size run has not been repeated since, so the figures above are those of
the design before that change.

The worst logic-to-logic path runs from the fill count of the check node
unit's ready list (``u_core.u_cnu.ready_fill_q``) to the scheduler. On that
path one inverter drives ``cnu_sched_pop``, which is also the read enable of
the Q FIFO and reaches the read pins of its 45 macro tiles, with 229.5 fF of
load and a 3.2 ns slew at WC. The path meets setup, but the slew is far above
the cell limits, and only a layout's repair step buffers the net.

The hold misses are three write-data pins of the Q FIFO macros in
``nyl_cnu``, each driven straight from a flop. The flop's clock-to-output
delay at BC (48.1 ps) is below the macro's hold time of 50 ps. The RTL has
no logic to add on such a path, and the flow's hold repair after the clock
tree inserts a delay cell (as in the layout of ``nyl_banks``, section 4), so
``make synth`` fails on this miss until it is repaired in layout.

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
``nyl_jobq``        256     23,269    yes
``nyl_ingest``      32      8,734     yes
``nyl_out``         32      2,689     yes
``nyl_banks``       32      7,635     yes
``nyl_code_table``  none    2,000     yes
``nyl_sched``       none    6,266     yes
``nyl_term``        32      1,279     yes
``nyl_cnu``         16      23,600    yes
``nyl_cnu``         32      47,387    no, above the limit
``nyl_core``        32      54,202    no, taken as its three parts
==================  ======  ========  ====================================

``nyl_cnu`` is laid out at Z = 16, a lane count that the block itself does
not offer. Its RTL takes the lane count as a parameter and needs no change
for it. At Z = 16 the unit passes Verilator lint and slang with the
warnings of ``make lint`` fatal, with and without the macro wrappers, and its
unit testbench (``dv/unit/cnu``) was run at Z = 16 with early decision on
seeds 1 to 9. Seeds 2 and 5 stop on the checker assertion
``a_frozen_decision_kept`` and the other seven pass. The same assertion stops
seed 12 at Z = 32, where seeds 1 to 11 pass, so the failure is not one of
Z = 16 alone. Each of the three stops is in a job into which the testbench
injects a fault (every seventh job), and the cause has not been traced. The
layout at Z = 16 shows the unit's timing and routing with half the lanes of
the reduced build. Most of its logic is repeated per lane, so its paths
keep their depth, but the shared controls drive half the load and the two
lane popcounts count half as many bits as at Z = 32.

The macros of a unit stand in columns, placed by ``syn/macro_place.tcl``
rather than by the flow's automatic macro placer. Every ASAP7 macro has all
its pins on its left edge, so the columns go in back-to-back pairs, and every
pin edge faces a 16 um channel of standard cell rows. The channel holds the
flops and hold buffers of those pins. The automatic placer had stood the 20
macros of ``nyl_banks`` 4 um apart, pin edge to pin edge, with those 4 um
kept free of cells. Eleven of them stood in one row along the bottom edge,
and the cells of their pins, with most of that run's 2,306 hold buffers,
were packed into the strip above that row, at up to 81 % local density
against the 55 % aimed at. Detailed routing ended its first pass with 3,682
violations, most of them on M2.

The virtual clock of a unit takes the insertion delay of the unit's own
clock tree as its latency. The figures in the constraint file are read from
earlier layouts of the units where there was one, and are otherwise scaled
from the unit's size. Each routed unit writes its measured insertion delay
to ``nyl_route_clock_latency.rpt``, which is compared with the figure taken.

The layout results are given in the table below. Slacks are from the routed
design with extracted parasitics unless a stage is named. Each figure was
measured by ``make pnr-U`` for its unit ``U``.

==================  ===========================  ===========  ===========  ===========  ===========  =========  =====
Unit                Stage reached                Setup, WC    Setup, BC    Hold, WC     Hold, BC     Unrouted   DRC
==================  ===========================  ===========  ===========  ===========  ===========  =========  =====
``nyl_term``        routed, check passed         +1,262.8 ps  +1,533.6 ps  +35.3 ps     +37.2 ps     0          0
``nyl_out``         routed, check passed         +692.6 ps    +879.9 ps    +22.6 ps     +5.4 ps      0          0
``nyl_sched``       routed, check passed         +739.7 ps    +906.5 ps    +31.2 ps     +0.4 ps      0          0
``nyl_banks``       killed in detailed routing   met          not timed    not timed    met          not known  not known
``nyl_jobq``        in detailed routing          met          not timed    not timed    met          not known  not known
``nyl_ingest``      routed, check failed         +390.9 ps    +739.1 ps    +54.2 ps     -1.8 ps      0          0
``nyl_code_table``  in floorplan                 not known    not known    not known    not known    not known  not known
``nyl_cnu``         in clock tree synthesis      not known    not known    not known    not known    not known  not known
==================  ===========================  ===========  ===========  ===========  ===========  =========  =====

Where a run had not reached routing, "met" is the timing repair's own report
after global routing, with no setup violation and every hold violation
repaired to the 20 ps margin.

``nyl_term`` has 1,511 cells and 194.3 um2 after routing, in 433 s of flow
time. ``nyl_out`` has 3,048 cells and 413.9 um2 after routing, in 1,078 s.
``nyl_sched`` has 7,592 cells and 907.9 um2 after routing, in 2,997 s. Its
hold slack at BC is the thinnest of the passing units, on a path from a flop
straight to an output port.

``nyl_ingest`` has 10,716 cells and 1,199.4 um2 after routing, in 4,657 s.
It missed hold at BC by 1.8 ps, and by 0.7 ps on a second path, each from a
flop straight to an output port. Its ports were timed against 150 ps of
latency, while its tree reaches its earliest flop after 66.8 ps at BC, so
hold repair had to delay every such output by the difference. The repair
works from estimated parasitics, and after extraction two outputs fell
short of it. The constraint file now takes 100 ps for the unit, and the
layout has not yet been repeated with it. The summary of this run first
stopped on a flow time over an hour, which the timing script read wrongly,
and was written again once that was mended. ``nyl_code_table`` is laid out
with the automatic macro placer of the earlier configuration.

The layout of ``nyl_banks`` with the macro columns keeps its cells below
42 % density in every 8 um square, and needed 7 hold buffers, against 2,306
in the earlier run. The earlier run timed its ports against a virtual clock
latency of 150 ps and this one against 200 ps, which is the likely reason
for the difference. At 80 % of its first detailed routing pass the run had
1,211 violations, against 2,361 at the same point of the earlier run. The
first pass of a unit without macros also ends with violations (1,682 for
``nyl_sched``, which then routed clean), so this count alone does not show
whether the earlier placement would also have converged. It shows that the
new one leaves about half the violations for the later passes to repair.
The first pass over the 164 um square die had run for 58 minutes on two
threads of the loaded machine when the kernel stopped the router for want
of memory, at 7.3 GB, so the run has no routed result. The earlier run had
reached 7.4 GB in the same pass.

The layout of ``nyl_jobq`` is the first since its virtual clock took the
unit's own insertion delay. The clock tree step found 72 hold violations
and repaired them with 43 buffers, where the earlier run with the whole
block's 450 ps had stopped with error RSZ-0060 after 5,092 buffers. After
global routing the worst hold slack before repair was -0.1 ps, and 803
buffers brought 578 endpoints to the 20 ps margin. Every endpoint that the
repair log lists is an output port. Setup had no violation at either
step. Detailed routing had 1,221 violations at 30 % of its first pass.

``nyl_cnu`` at Z = 16 has been synthesized (23,600 cells, with 2
``fakeram7_64x256`` and 11 ``fakeregfile_128x64``) and floorplanned on a
156 um square die, with its 13 macros in two column pairs. Its layout had
reached the clock tree step when these figures were taken.

5. Gate-level test
==================

``make gls`` synthesizes the reduced build and simulates its netlist in
Icarus Verilog with the ASAP7 cell models (``*RVT*.v`` and ``empty.v``) and
the behavioural macro models of ``dv/macros``. Every flop and macro starts
from an unknown state. The test ``nyl_gls_tb`` holds ``rst_n`` low for four
cycles, releases it and then:

* checks that ``pready``, ``pslverr``, ``s_axis_tready``, ``m_axis_tvalid``
  and ``irq`` are known in every cycle from the end of reset, and low in
  reset where the interface specification says so,
* reads ``ID``, ``CAPABILITY``, ``LIMITS``, ``QUEUE_STATUS``,
  ``ERR_STATUS`` and ``IRQ_STATUS`` and compares them with their reset
  values,
* makes a read of an unmapped offset, checks ``pslverr``, the
  ``BAD_ACCESS`` bit and the ``ERROR`` interrupt cause, enables the cause,
  checks ``irq`` and clears the bit again.

The test fails on any unknown control output, any mismatch or a time-out.
No decode runs at gate level. On the current sources the reduced netlist has
94,316 cells, of which 67 are ``fakeregfile_128x64`` and 3 are
``fakeram7_64x256`` macros, and the test passes in 168 ns of simulated time.

Note that Icarus Verilog returns 1 from ``$isunknown`` for some known
vectors, so the test detects unknown values with the reduction XOR instead.
The macro models start from random contents rather than unknown ones.
