# =============================================================================
# constraint.sdc
# Timing constraints for nyl_top and its units, in ps and fF
# =============================================================================

# The flow names the design being run, the whole block or one of its units
set design nyl_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
current_design $design

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period  2604

# Estimated clock tree insertion delay of each design, in ps, used until the
# design's own tree is built. A unit has a smaller tree than the whole block.
# The figures come from the trees of earlier layouts at the fast corner where
# there was one, and are otherwise scaled from the unit's size. nyl_jobq
# reached its flops at about 110 ps to 120 ps, nyl_ingest at 67 ps to 151 ps,
# and nyl_cnu (Z = 16) at 220 ps to 327 ps after clock tree synthesis. The
# tracking engine has not been laid out, and its 7,000 flops on a 143 um die
# are taken at 150 ps.
set insertion_delays {
  nyl_top         450
  nyl_jobq        120
  nyl_ingest      100
  nyl_core        250
  nyl_sched       120
  nyl_cnu         260
  nyl_term         60
  nyl_banks       200
  nyl_out         120
  nyl_code_table  150
  nyl_trk_top     150
}
set clk_latency [dict get $insertion_delays $design]

create_clock -name clk -period $clk_period [get_ports clk]

# Ports are timed against a virtual clock that stands for the flops on the far
# side. Its source latency is the midpoint of this design's own insertion
# delay range at the corner being timed, so the block's clock distribution must
# line up the midpoints of all units. Until the tree is built both clocks carry
# the estimate, and after routing the timing script sets the measured midpoint
# of each corner.
create_clock -name clk_io -period $clk_period
set_clock_latency -source $clk_latency [get_clocks clk_io]
set_clock_latency $clk_latency [get_clocks clk]

# -----------------------------------------------------------------------------
# Arrival budgets
# -----------------------------------------------------------------------------

# Every net between units and every block port has one arrival time a, in
# periods after the clock edge, by which its driver's output is stable. An
# output takes (1 - a) P as its maximum delay and an input (a + W) P, where W
# covers the top-level wire and the clock skew between two units. The two ends
# of a net then add up to (1 + W) P, so a path through any chain of units fits
# the period, and a path through a unit is timed by that unit between a + W at
# its input and a at its output.
set wire_allowance   0.05
set arrival_default  0.45

# Nets that pass combinationally through a unit, with the designs that hold
# each port. Both ends of a net carry its name, so they read the same entry.
# The figures give every such path at least 1.3 times its delay after
# synthesis.
set arrivals {
  ingest_jobq_lookup_tag    0.10  {nyl_ingest nyl_jobq}
  term_verdict              0.10  {nyl_term nyl_cnu nyl_sched}
  term_verdict_valid        0.10  {nyl_term nyl_cnu nyl_sched}
  jobq_abort                0.30  {nyl_jobq nyl_ingest nyl_out nyl_sched nyl_core}
  jobq_ingest_job           0.35  {nyl_jobq nyl_ingest}
  jobq_ingest_job_valid     0.35  {nyl_jobq nyl_ingest}
  s_axis_tvalid             0.35  {nyl_top nyl_ingest}
  s_axis_tid                0.35  {nyl_top nyl_ingest}
  out_jobq_cpl_late_abort   0.60  {nyl_out nyl_jobq}
  ingest_jobq_job_ready     0.75  {nyl_ingest nyl_jobq}
  ingest_banks_claim_valid  0.75  {nyl_ingest nyl_banks}
}

# Nets that nyl_core renames take the latest arrival of the nets they carry
set renamed {
  core_banks_rd_en    {sched_cnu_op_valid_s0}  {nyl_core nyl_banks}
  core_banks_rd_addr  {sched_cnu_op_s0}        {nyl_core nyl_banks}
  core_banks_bank     {sched_core_bank}        {nyl_core nyl_banks}
  core_jobq_perf      {sched_core_busy cnu_core_useful sched_core_stall
                       cnu_core_post_lanes cnu_core_sign_lanes
                       cnu_core_mag_lanes}     {nyl_core nyl_jobq}
}

# The tracking engine is a block of its own and takes the default throughout
if {$design eq "nyl_trk_top"} {
  set arrivals {}
  set renamed  {}
}

# Budget of every listed port, with its range checked
set budgets [dict create]
foreach {name fraction designs} $arrivals {
  dict set budgets $name $fraction
}
foreach {name sources designs} $renamed {
  set latest 0
  foreach source $sources {
    if {[dict exists $budgets $source]} {
      set latest [expr {max($latest, [dict get $budgets $source])}]
    } else {
      set latest [expr {max($latest, $arrival_default)}]
    }
  }
  dict set budgets $name $latest
}
dict for {name fraction} [dict merge [dict create default $arrival_default] $budgets] {
  if {!($fraction > 0 && $fraction < 1 - $wire_allowance)} {
    error "arrival budget of $name is $fraction, outside (0, [expr {1 - $wire_allowance}])"
  }
}

# Every listed design must hold the ports of its entries, and no other design
# may, so a renamed port fails the run of its unit
foreach {name value designs} [concat $arrivals $renamed] {
  set found [expr {[llength [get_ports -quiet $name]] > 0}]
  if {$design in $designs && !$found} {
    error "$design has no port $name, which the arrival budgets list"
  }
  if {$design ni $designs && $found} {
    error "$design has a port $name, which the arrival budgets do not list for it"
  }
}

# Every output holds for 40 ps after its edge. An input is assumed to hold for
# 20 ps only, and the 20 ps between them is the hold allowance for the skew
# between the clock midpoints of two units.
set input_min   20
set output_min  -40

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_io -max [expr {($arrival_default + $wire_allowance) * $clk_period}] \
  $data_inputs
set_output_delay -clock clk_io -max [expr {(1 - $arrival_default) * $clk_period}] [all_outputs]

dict for {name fraction} $budgets {
  foreach port [get_ports -quiet $name] {
    if {[get_property $port direction] eq "input"} {
      set_input_delay  -clock clk_io -max [expr {($fraction + $wire_allowance) * $clk_period}] $port
    } else {
      set_output_delay -clock clk_io -max [expr {(1 - $fraction) * $clk_period}] $port
    }
  }
}

set_input_delay  -clock clk_io -min $input_min  $data_inputs
set_output_delay -clock clk_io -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# A block's rst_n is asserted from a flop on clk and arrives within 0.10 P of
# the edge. Its release may come at any time and is resolved by nyl_rst_sync.
# Every flop the clear reaches is held in reset, so only the paths to outputs
# are timed, and those through the clear arcs only on the routed design.
set reset_block  [expr {0.10 * $clk_period}]
set reset_unit   [expr {0.25 * $clk_period}]

# The timer counts the asynchronous pins among the data pins. They are left
# out, so the recovery and removal checks of a unit's reset stay timed.
set async_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_pins $pin 1
}
set data_pins {}
foreach pin [all_registers -data_pins] {
  if {![dict exists $async_pins $pin]} {
    lappend data_pins $pin
  }
}
set_false_path -from [get_ports rst_n] -to $data_pins

# The same holds for every path through a clear or preset pin. At the tops
# such paths also start at the synchronizer's output flop, whose output the
# timer lets fall at a clock edge.
set_false_path -through [all_registers -async_pins] -to $data_pins

if {$design in {nyl_top nyl_trk_top}} {
  set_input_delay -clock clk_io -max $reset_block [get_ports rst_n]
  set_false_path -rise_from [get_ports rst_n]
} else {
  # A unit's rst_n is the synchronized reset. Its budget adds the
  # synchronizer's clear-to-output and the top-level distribution (0.15 P),
  # which leaves a unit 0.20 P to an output of the default budget for its
  # reset tree, the clear arc and the hold buffers of the output.
  set_input_delay -clock clk_io -max $reset_unit [get_ports rst_n]

  # Outputs that only feed other units reach flops held in reset
  set block_outputs {
    prdata pready pslverr s_axis_tready m_axis_tvalid m_axis_tdata m_axis_tlast m_axis_tid
    m_axis_tuser irq
  }
  set unit_outputs {}
  foreach port [all_outputs] {
    if {[regsub {\[\d+\]$} [get_full_name $port] {}] ni $block_outputs} {
      lappend unit_outputs $port
    }
  }
  if {[llength $unit_outputs] > 0} {
    set_false_path -from [get_ports rst_n] -to $unit_outputs
  }
}
