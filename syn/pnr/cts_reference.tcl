# ============================================================================
# cts_reference.tcl
# Port hold reference moved onto the built clock tree
# ============================================================================

# Sourced by the flow before clock-tree synthesis. One SDC serves both
# corners, and its virtual clock has one latency, so before the tree exists
# the minimum port delays can match the fast corner only by asking the slow
# corner for the difference between the two insertion delays. Once the tree
# is built, both minimum delays are given against the clock pin of the sink
# that lies midway between the earliest and latest sink at both corners, so
# that each corner times a neighbour at its own latency (Kaduna-L2
# Specification, section 1.3). The timing repair and every later step read
# them from there.

source [file join [file dirname [info script]] clock_sinks.tcl]

# The estimate leaves out the nets of an ideal clock, so it is made again
# once the clock is propagated, unless extracted parasitics are read
proc kd_reference_ports {{estimate 1}} {
  set clock [get_clocks core_clock]
  set_propagated_clock $clock
  if {$estimate} {
    estimate_parasitics -placement
  }

  # Arrivals are read from a timed graph
  sta::redirect_string_begin
  report_wns
  sta::redirect_string_end

  # Latest arrivals are of the slow corner, earliest of the fast one. A
  # register file written on the falling edge is left out.
  set arrivals {}
  foreach item [kd_clock_sinks [ord::get_db_block] buffers] {
    lassign $item iterm level inverted
    if {$inverted} {
      continue
    }
    set pin  [kd_sink_pin $iterm]
    set late  [get_property $pin arrival_max_rise]
    set early [get_property $pin arrival_min_rise]
    if {![string is double -strict $late] || ![string is double -strict $early]} {
      error "cts_reference: no clock arrival at [get_full_name $pin]"
    }
    lappend arrivals [list $pin $late $early]
  }
  set late_values  [lsort -real [lmap row $arrivals {lindex $row 1}]]
  set early_values [lsort -real [lmap row $arrivals {lindex $row 2}]]
  set middle_wc [expr {([lindex $late_values 0] + [lindex $late_values end]) / 2.0}]
  set middle_bc [expr {([lindex $early_values 0] + [lindex $early_values end]) / 2.0}]

  # A sink that is as far from midway at one corner as at the other serves
  # both, with its distance taken off. What is left between the corners
  # makes both delays the safer way: inputs earlier, outputs held longer.
  set best     ""
  set best_off 1e9
  foreach row $arrivals {
    lassign $row pin late early
    set off [expr {abs(($late - $middle_wc) - ($early - $middle_bc))}]
    if {$off < $best_off} {
      set best     $row
      set best_off $off
    }
  }
  lassign $best pin late early
  set ahead_wc [expr {$late - $middle_wc}]
  set ahead_bc [expr {$early - $middle_bc}]

  # A flop with no logic after it, 1 % of the cycle at the fast corner
  set change     [expr {[get_property $clock period] * 0.01}]
  set min_input  [expr {$change - max($ahead_wc, $ahead_bc)}]
  set min_output [expr {min($ahead_wc, $ahead_bc) - $change}]

  set inputs  [all_inputs -no_clocks]
  set outputs [all_outputs]
  foreach name {io_clock core_clock} {
    unset_input_delay -min -clock [get_clocks $name] $inputs
    unset_output_delay -min -clock [get_clocks $name] $outputs
  }
  set_input_delay -min $min_input -clock $clock -reference_pin $pin -add_delay $inputs
  set_output_delay -min $min_output -clock $clock -reference_pin $pin -add_delay $outputs

  puts [format "cts_reference: %s at %.1f ps WC and %.1f ps BC, midway %.1f and %.1f ps" \
    [get_full_name $pin] $late $early $middle_wc $middle_bc]
  puts [format "cts_reference: minimum input delay %.1f ps, minimum output delay %.1f ps" \
    $min_input $min_output]
}

# In the flow, before the timing repair
if {[info procs repair_timing_helper] ne ""} {
  rename repair_timing_helper kd_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    kd_reference_ports
    kd_flow_repair_timing_helper {*}$args
  }
}
