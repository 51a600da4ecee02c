# ============================================================================
# budget.tcl
# Clock and port budgets shared by the block SDCs
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# 533 MHz, in picoseconds
set clock_period 1876

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Port delays are given against a virtual clock that stands for the clock
# pins of the neighbouring units. The clock tree of kd_top balances the clock
# pins of every unit, so a neighbour's flops are clocked together with this
# block's, and the virtual clock takes this block's own insertion delay at
# the slow corner as its source latency. A block SDC sets kd_insertion_wc and
# kd_insertion_bc to the figures of its routed clock tree, midway between the
# earliest and the latest sink, before it sources this file. A block not yet routed keeps the estimate below, taken from the
# first routed blocks. Without -source the latency would be dropped once the
# clocks are propagated.
if {![info exists kd_insertion_wc]} {
  set kd_insertion_wc 140
  set kd_insertion_bc 75
}

create_clock -name io_clock -period $clock_period
set_clock_latency -source $kd_insertion_wc [get_clocks io_clock]

# Until the clock tree is built, the block's own flops are given the same
# latency as an ideal network latency, which propagation replaces. Otherwise
# placement sees every output the whole insertion delay early and every input
# that much late.
set_clock_latency $kd_insertion_wc [get_clocks core_clock]

# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------

# A path that crosses from a sending unit into a receiving unit is split at
# the boundary. The split point is the time, as a fraction of the period, by
# which the sender must have driven the port, and it is chosen once per
# signal from the logic on both sides. The sender's SDC gives the port an
# output delay of the rest of the period, and the receiver's SDC gives it an
# input delay of the split point plus a wire allowance, so both blocks are
# checked against the same split and the wire between them is paid once.
#
# Split points:
#   reg     the sender drives the port from a flop, one gate at most after
#           it: clock-to-output of up to 150 ps at the slow corner with a
#           loaded flop, and its buffers
#   near    a few gates after the sender's flops, such as a count, a
#           pointer compare or a state decode
#   lookup  the address of a lookup, picked by a select after the sender's
#           flops, answered combinationally by the receiver
#   mid     a signal that has crossed one unit boundary already and passes a
#           gate or two in the sender
#   logic   logic on both sides, split about evenly
#   late    deep logic in the sender, or a signal gated by the stall of the
#           lookup pipeline, registered after a few gates by the receiver
#   last    a late signal passed on through one more gate, registered by the
#           receiver
#   answer  the answer of a lookup, returning to the unit that asked, which
#           keeps the last 30 % of the cycle
#   ext     a port of kd_top, where the neighbour outside the block keeps
#           30 % of the cycle on either side, the figure of the full-chip
#           constraints
#
# Where the slice top adds a gate between two units, the receiver's split is
# the later one. A lookup spends 30 % of the cycle in the asking unit before
# the boundary, 30 % in the answering unit and 30 % back in the asker, and
# each crossing has 5 % of the cycle for the wire.
array set kd_split_fraction {
  reg    0.15
  near   0.25
  lookup 0.30
  mid    0.35
  logic  0.45
  late   0.65
  answer 0.65
  last   0.75
}
set kd_wire_fraction     0.05
set kd_external_fraction 0.30

# The shortest sender is a flop with no logic after it, about 19 ps
# clock-to-output at the fast corner (1 % of the cycle) after its clock, so a
# port changes no earlier than that after the fast corner's latency. Both
# sides of a boundary are held to it: an input is checked arriving then, and
# an output must not change before then.
#
# One SDC serves both corners, but the virtual clock carries the slow
# corner's insertion delay, and the fast corner's tree is shorter by the
# difference between the two. Until the clock tree is built, both minimum
# delays therefore take it off, so that at the fast corner a port is checked
# against a neighbour clocked at the fast corner's latency. No hold repair
# runs before the tree. Once it is built, cts_reference.tcl gives both
# minimum delays against a sink of the tree midway between its earliest and
# latest sink, which times each corner at its own latency, and hold repair
# buffers each input as far as the receiving flops need.
set kd_corner_gap   [expr {$kd_insertion_wc - $kd_insertion_bc}]
set kd_min_arrival  [expr {$clock_period * 0.01 - $kd_corner_gap}]
set kd_min_required [expr {$kd_corner_gap - $clock_period * 0.01}]

# ----------------------------------------------------------------------------
# Procedures
# ----------------------------------------------------------------------------

set kd_budgeted {}

proc kd_ports {patterns} {
  global kd_budgeted
  set ports {}
  foreach pattern $patterns {
    set found [get_ports -quiet $pattern]
    if {[llength $found] == 0} {
      error "budget: no port matches '$pattern'"
    }
    foreach port $found {
      lappend kd_budgeted [get_full_name $port]
    }
    lappend ports {*}$found
  }
  return $ports
}

proc kd_input {class patterns} {
  global clock_period kd_split_fraction kd_wire_fraction kd_external_fraction kd_min_arrival
  if {$class eq "ext"} {
    set max_delay [expr {$clock_period * $kd_external_fraction}]
  } else {
    set max_delay [expr {$clock_period * ($kd_split_fraction($class) + $kd_wire_fraction)}]
  }
  set ports [kd_ports $patterns]
  set_input_delay -clock io_clock -max $max_delay $ports
  set_input_delay -clock io_clock -min $kd_min_arrival $ports
}

proc kd_output {class patterns} {
  global clock_period kd_split_fraction kd_external_fraction kd_min_required
  if {$class eq "ext"} {
    set max_delay [expr {$clock_period * $kd_external_fraction}]
  } else {
    set max_delay [expr {$clock_period * (1.0 - $kd_split_fraction($class))}]
  }
  set ports [kd_ports $patterns]
  set_output_delay -clock io_clock -max $max_delay $ports
  set_output_delay -clock io_clock -min $kd_min_required $ports
}

# Every port but the clock must have a budget, so a port left out of a block
# SDC stops the flow instead of leaving its paths unchecked.
proc kd_check_ports {} {
  global kd_budgeted
  set missing {}
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_full_name $port]
    if {$name ne "clk_i" && [lsearch -exact $kd_budgeted $name] < 0} {
      lappend missing $name
    }
  }
  if {[llength $missing] > 0} {
    error "budget: ports without a budget: [lrange $missing 0 20]"
  }
}
