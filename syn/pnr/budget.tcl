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

# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------

# A block port is one end of a path that crosses into a neighbouring unit. The
# neighbour's share of the cycle is the port delay, chosen by what the
# neighbour does on its side of the boundary. The figures are fractions of
# the period.
#
# Arrival at an input (set_input_delay -max), by the sending side:
#   reg     driven straight from a flop: clock-to-output of about 60 ps at
#           the slow corner plus repeaters over a unit-sized distance
#   near    a small function of the sender's flops, such as a count or a
#           pointer compare, a few gates deep
#   logic   logic after the sender's flop: a path that crosses the boundary
#           is split evenly, and a tenth of the cycle is left for the wire
#   lookup  the address of a combinational lookup, chosen by a select after
#           the sender's flop
#   answer  the answer of a lookup that this block asked in the same cycle,
#           so the sender's share covers this block's select as well
#   ext     a port of kd_top, where the neighbour outside keeps 30 %, the
#           figure of the full-chip constraints
#
# Required time at an output (set_output_delay -max), by the receiving side:
#   reg     the receiver registers the port: setup and wire
#   near    a few gates before the receiver's flop
#   logic   logic before the receiver's flop, the other half of the split
#   lookup  the receiver answers combinationally and the answer returns to
#           this block, which registers it after a little logic
#   answer  the answer of a lookup, whose asker has some logic left
#   ext     a port of kd_top, as for inputs
#
# A lookup thus spends 30 % of the cycle in the asking block before the
# boundary, 40 % in the answering block and 30 % back in the asker.
array set kd_arrival_fraction {
  reg    0.15
  near   0.25
  logic  0.45
  lookup 0.30
  answer 0.70
  ext    0.30
}
array set kd_required_fraction {
  reg    0.10
  near   0.25
  logic  0.45
  lookup 0.70
  answer 0.30
  ext    0.30
}

# The shortest sender is a flop with no logic, about 19 ps clock-to-output at
# the fast corner (1 % of the cycle). The receiver's flop hold time is taken
# up by the zero minimum external delay at outputs, so a block never relies
# on wire delay outside itself for hold.
set kd_min_arrival  [expr {$clock_period * 0.01}]
set kd_min_required 0

# ----------------------------------------------------------------------------
# Procedures
# ----------------------------------------------------------------------------

set kd_budgeted {}

# A block cut from a larger unit holds only some of the unit's ports, so its
# SDC reads the unit's budgets with kd_partial set and skips the others.
if {![info exists kd_partial]} {
  set kd_partial 0
}

proc kd_ports {patterns} {
  global kd_budgeted kd_partial
  set ports {}
  foreach pattern $patterns {
    set found [get_ports -quiet $pattern]
    if {[llength $found] == 0} {
      if {$kd_partial} {
        continue
      }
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
  global clock_period kd_arrival_fraction kd_min_arrival
  set max_delay [expr {$clock_period * $kd_arrival_fraction($class)}]
  set ports [kd_ports $patterns]
  if {[llength $ports] == 0} {
    return
  }
  set_input_delay -clock core_clock -max $max_delay $ports
  set_input_delay -clock core_clock -min $kd_min_arrival $ports
}

proc kd_output {class patterns} {
  global clock_period kd_required_fraction kd_min_required
  set max_delay [expr {$clock_period * $kd_required_fraction($class)}]
  set ports [kd_ports $patterns]
  if {[llength $ports] == 0} {
    return
  }
  set_output_delay -clock core_clock -max $max_delay $ports
  set_output_delay -clock core_clock -min $kd_min_required $ports
}

# Every port but the clock must have a budget, so a port left out of a block
# SDC stops the flow instead of leaving its paths unchecked.
proc kd_check_ports {} {
  global kd_budgeted kd_partial
  if {$kd_partial} {
    return
  }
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

# Ports between the blocks of a cut unit, with the delays that split.tcl took
# from the unit's timing
proc kd_cut_input {name max_delay} {
  global kd_min_arrival
  set ports [kd_ports [list $name]]
  set_input_delay -clock core_clock -max $max_delay $ports
  set_input_delay -clock core_clock -min $kd_min_arrival $ports
}

proc kd_cut_output {name max_delay} {
  global kd_min_required
  set ports [kd_ports [list $name]]
  set_output_delay -clock core_clock -max $max_delay $ports
  set_output_delay -clock core_clock -min $kd_min_required $ports
}
