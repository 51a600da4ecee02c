# ============================================================================
# split.tcl
# Partition of a synthesized unit into layout blocks
# ============================================================================

# A unit too large for one layout run is cut by TritonPart into KD_PARTS
# blocks of about equal size, with the cut weighted against critical paths.
# Each block gets its own netlist, and every net between blocks becomes a port
# whose budget comes from the unit's own timing before placement. A wrapper
# netlist joins the blocks again under the unit's ports for simulation.

set unit   $::env(KD_UNIT)
set parts  $::env(KD_PARTS)
set outdir $::env(KD_SPLIT_DIR)

foreach library $::env(KD_WC_LIBS) {
  read_liberty $library
}
read_db $::env(KD_UNIT_ODB)
read_sdc $::env(KD_UNIT_SDC)

# Arrivals are taken against the ideal clock, as the flops inside have no
# insertion delay yet. The blocks get the latency back through the clocks of
# their own SDC.
set_clock_latency -source 0 [get_clocks io_clock]
set_clock_latency 0 [get_clocks core_clock]

set block [ord::get_db_block]
file mkdir $outdir

# ----------------------------------------------------------------------------
# Partition
# ----------------------------------------------------------------------------

# KD_SPLIT_REUSE keeps an earlier solution, to rewrite the blocks only
set solution $outdir/partition.txt
if {!([info exists ::env(KD_SPLIT_REUSE)] && [file exists $solution])} {
  triton_part_design -num_parts $parts -balance_constraint 5 -seed 1 \
    -timing_aware_flag true -solution_file $solution
}

set part_of [dict create]
set handle [open $solution r]
while {[gets $handle line] >= 0} {
  if {[regexp {^(\S+)\s+(\d+)\s*$} $line -> name part]} {
    dict set part_of $name $part
  }
}
close $handle

# ----------------------------------------------------------------------------
# Naming
# ----------------------------------------------------------------------------

# Names in the database escape brackets, and every instance and internal net
# is written as a Verilog escaped identifier.
proc plain_name {name} {
  return [string map {"\\\[" "\[" "\\\]" "\]" "\\/" "/"} $name]
}

proc escaped {name} {
  return "\\[plain_name $name] "
}

# Each bit of a bus port is a scalar port of the block, so a block carries
# exactly the bits it uses
proc port_ref {name} {
  if {[string match {*\[*} $name]} {
    return "\\$name "
  }
  return $name
}

proc port_base {name} {
  if {[regexp {^(.*)\[(\d+)\]$} $name -> base index]} {
    return [list $base $index]
  }
  return [list $name {}]
}

# ----------------------------------------------------------------------------
# Nets
# ----------------------------------------------------------------------------

# For every signal net: the part of its driver, the parts that read it, and
# its unit ports
set cut_index 0
set net_info  [dict create]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set driver_part -1
  set driver_pin  {}
  set readers     {}
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    set name [$inst getName]
    if {![dict exists $part_of $name]} {
      error "split: instance $name has no part"
    }
    set part [dict get $part_of $name]
    if {[$iterm isOutputSignal]} {
      set driver_part $part
      set driver_pin  "[$inst getName]/[[$iterm getMTerm] getName]"
    } elseif {[lsearch -exact $readers $part] < 0} {
      lappend readers $part
    }
  }
  set inputs  {}
  set outputs {}
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      lappend inputs [$bterm getName]
    } else {
      lappend outputs [$bterm getName]
    }
  }
  # A unit output read inside another part, or a net between parts, is cut
  set cut 0
  if {$driver_part >= 0} {
    foreach part $readers {
      if {$part != $driver_part} {
        set cut 1
      }
    }
  }
  set cut_name {}
  if {$cut} {
    set cut_name "cut_[incr cut_index]"
  }
  dict set net_info [$net getName] [list $driver_part $readers $inputs $outputs $cut_name $driver_pin]
}

# ----------------------------------------------------------------------------
# Cut budgets
# ----------------------------------------------------------------------------

# The worst path through a cut net is split between the two blocks in
# proportion to the delay each side has on it. Each side's delay counts a
# port buffer more, so a side with almost no logic (a net that goes straight
# into a flop) still gets time for the buffer and its wire, and the path is
# then scaled to the cycle less the wire between the blocks. A block thus
# keeps its share of the unit's slack, and a path that is cut twice stays
# consistent.
set period    1876.0
set wire      [expr {$period * 0.04}]
set overhead  [expr {$period * 0.03}]

set budgets [dict create]
report_worst_slack -max
dict for {name info} $net_info {
  lassign $info driver_part readers inputs outputs cut_name driver_pin
  if {$cut_name eq ""} {
    continue
  }
  set pin     [get_pins $driver_pin]
  set arrival [expr {max([get_property $pin arrival_max_rise], [get_property $pin arrival_max_fall])}]
  set slack   [get_property $pin slack_max]
  if {$slack eq "" || $slack > 1e6 || $arrival < 0 || $arrival > 1e6} {
    # No constrained path through the net, such as a tie cell output
    set input_delay  [expr {$period * 0.45}]
    set output_delay [expr {$period * 0.45}]
  } else {
    set path   [expr {max($period - $slack, $arrival)}]
    set scale  [expr {($period - $wire) / ($path + 2 * $overhead)}]
    set input_delay  [expr {($arrival + $overhead) * $scale + $wire}]
    set output_delay [expr {($path - $arrival + $overhead) * $scale + $wire}]
  }
  dict set budgets $cut_name [list $input_delay $output_delay]
}

# ----------------------------------------------------------------------------
# Block netlists
# ----------------------------------------------------------------------------

proc declare_buses {handle names direction} {
  set buses [dict create]
  foreach name $names {
    lassign [port_base $name] base index
    if {$index eq ""} {
      dict set buses $base {}
    } else {
      dict lappend buses $base $index
    }
  }
  dict for {base indexes} $buses {
    if {[llength $indexes] == 0} {
      puts $handle "  $direction $base;"
    } else {
      set high [tcl::mathfunc::max {*}$indexes]
      set low  [tcl::mathfunc::min {*}$indexes]
      puts $handle "  $direction \[$high:$low\] $base;"
    }
  }
}

set part_ports [dict create]
for {set part 0} {$part < $parts} {incr part} {
  set module ${unit}_p$part
  set inputs  {}
  set outputs {}
  set wires   {}
  set assigns {}
  set local   [dict create]

  # Local name of every net this part touches
  dict for {name info} $net_info {
    lassign $info driver_part readers net_inputs net_outputs cut_name
    set drives [expr {$driver_part == $part}]
    set reads  [expr {[lsearch -exact $readers $part] >= 0}]
    if {!$drives && !$reads} {
      # A unit input wired straight to a unit output goes through part 0
      if {$part == 0 && $driver_part < 0 && [llength $net_inputs] > 0 && [llength $net_outputs] > 0} {
        set first [port_ref [lindex $net_inputs 0]]
        lappend inputs [lindex $net_inputs 0]
        lappend outputs {*}$net_outputs
        foreach other $net_outputs {
          lappend assigns "  assign [port_ref $other] = $first;"
        }
      }
      continue
    }
    if {[llength $net_inputs] > 0} {
      set first [lindex $net_inputs 0]
      lappend inputs {*}$net_inputs
      dict set local $name [port_ref $first]
      if {$part == 0} {
        lappend outputs {*}$net_outputs
        foreach other $net_outputs {
          lappend assigns "  assign [port_ref $other] = [port_ref $first];"
        }
      }
    } elseif {$drives && [llength $net_outputs] > 0} {
      set first [port_ref [lindex $net_outputs 0]]
      lappend outputs {*}$net_outputs
      foreach other [lrange $net_outputs 1 end] {
        lappend assigns "  assign [port_ref $other] = $first;"
      }
      dict set local $name $first
      if {$cut_name ne ""} {
        lappend outputs $cut_name
        lappend assigns "  assign $cut_name = $first;"
      }
    } elseif {$cut_name ne ""} {
      if {$drives} {
        lappend outputs $cut_name
      } else {
        lappend inputs $cut_name
      }
      dict set local $name $cut_name
    } else {
      lappend wires [escaped $name]
      dict set local $name [escaped $name]
    }
    # Unit outputs driven here but read by another part reach it as a cut
  }

  set handle [open $outdir/$module.v w]
  puts $handle "// Generated by syn/pnr/split.tcl from the synthesized $unit, part $part of $parts"
  puts $handle "module $module ("
  set all_ports {}
  foreach name [concat $inputs $outputs] {
    lappend all_ports [port_ref $name]
  }
  puts $handle "  [join $all_ports ",\n  "]"
  puts $handle ");"
  foreach name $inputs {
    puts $handle "  input [port_ref $name];"
  }
  foreach name $outputs {
    puts $handle "  output [port_ref $name];"
  }
  dict set part_ports $part [concat $inputs $outputs]
  foreach wire $wires {
    puts $handle "  wire $wire;"
  }
  foreach line $assigns {
    puts $handle $line
  }
  foreach inst [$block getInsts] {
    if {[dict get $part_of [$inst getName]] != $part} {
      continue
    }
    # A bus pin of a macro is connected as one concatenation, most
    # significant bit first, with an open output bit on a wire of its own
    set connections {}
    set buses       [dict create]
    foreach iterm [$inst getITerms] {
      set net  [$iterm getNet]
      set pin  [[$iterm getMTerm] getName]
      if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
        continue
      }
      if {$net eq "NULL" || [$net getSigType] in {POWER GROUND}} {
        set ref {}
      } else {
        set ref [dict get $local [$net getName]]
      }
      if {[regexp {^(.*)\[(\d+)\]$} $pin -> base index]} {
        dict set buses $base $index [list $ref [$iterm isOutputSignal]]
      } elseif {$ref ne ""} {
        lappend connections ".$pin\($ref\)"
      }
    }
    dict for {base bits} $buses {
      set high [tcl::mathfunc::max {*}[dict keys $bits]]
      set parts_of_bus {}
      for {set index $high} {$index >= 0} {incr index -1} {
        lassign [expr {[dict exists $bits $index] ? [dict get $bits $index] : [list {} 0]}] ref output
        if {$ref eq ""} {
          if {$output} {
            set ref [escaped "[$inst getName]_open_${base}_$index"]
            lappend wires $ref
            puts $handle "  wire $ref;"
          } else {
            set ref "1'b0"
          }
        }
        lappend parts_of_bus $ref
      }
      lappend connections ".$base\(\{[join $parts_of_bus {, }]\}\)"
    }
    puts $handle "  [[$inst getMaster] getName] [escaped [$inst getName]] ([join $connections {, }]);"
  }
  puts $handle "endmodule"
  close $handle

  # Budgets of this part's cut ports
  set handle [open $outdir/$module.cut.sdc w]
  puts $handle "# Generated by syn/pnr/split.tcl: budgets of the ports between the parts of $unit"
  foreach name $inputs {
    if {[dict exists $budgets $name]} {
      lassign [dict get $budgets $name] input_delay output_delay
      puts $handle [format "kd_cut_input  %-10s %8.1f" $name $input_delay]
    }
  }
  foreach name $outputs {
    if {[dict exists $budgets $name]} {
      lassign [dict get $budgets $name] input_delay output_delay
      puts $handle [format "kd_cut_output %-10s %8.1f" $name $output_delay]
    }
  }
  close $handle
  puts "split: $module [llength [lsearch -all -exact [dict values $part_of] $part]] objects,\
        [llength $inputs] inputs, [llength $outputs] outputs"
}

# ----------------------------------------------------------------------------
# Wrapper
# ----------------------------------------------------------------------------

# The unit's ports, with the blocks joined by their cut nets
set handle [open $outdir/${unit}_split.v w]
puts $handle "// Generated by syn/pnr/split.tcl: the parts of $unit joined under its ports"
set unit_inputs  {}
set unit_outputs {}
foreach bterm [$block getBTerms] {
  if {[$bterm getIoType] eq "INPUT"} {
    lappend unit_inputs [$bterm getName]
  } else {
    lappend unit_outputs [$bterm getName]
  }
}
set bases {}
foreach name [concat $unit_inputs $unit_outputs] {
  set base [lindex [port_base $name] 0]
  if {[lsearch -exact $bases $base] < 0} {
    lappend bases $base
  }
}
puts $handle "module $unit ("
puts $handle "  [join $bases ",\n  "]"
puts $handle ");"
declare_buses $handle $unit_inputs input
declare_buses $handle $unit_outputs output
for {set cut 1} {$cut <= $cut_index} {incr cut} {
  puts $handle "  wire cut_$cut;"
}
for {set part 0} {$part < $parts} {incr part} {
  set connections {}
  foreach name [dict get $part_ports $part] {
    lappend connections ".[port_ref $name]($name)"
  }
  puts $handle "  ${unit}_p$part u_p$part ("
  puts $handle "    [join $connections ",\n    "]"
  puts $handle "  );"
}
puts $handle "endmodule"
close $handle
puts "split: $cut_index cut nets"
