# ============================================================================
# clock_sinks.tcl
# Clock sinks of a block and their depth
# ============================================================================

# A buffer or inverter of the clock tree
proc kd_tree_cell {inst} {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    return 0
  }
  return [regexp {^(BUF|INV|CKINV|HB)} [$master getName]]
}

# Every pin reached from clk_i through the tree, as {iterm level inverted}
# with the number of tree cells in front of it and whether an odd number of
# them invert, and the count of tree cells in the variable named by
# buffers_var
proc kd_clock_sinks {block buffers_var} {
  upvar $buffers_var buffers

  set root_term [$block findBTerm clk_i]
  if {$root_term eq "NULL"} {
    error "clock_sinks: no port clk_i"
  }

  set frontier [list [list [$root_term getNet] 0 0]]
  set sinks    {}
  set buffers  0
  while {[llength $frontier] > 0} {
    set next {}
    foreach item $frontier {
      lassign $item net level inverted
      foreach iterm [$net getITerms] {
        if {![$iterm isInputSignal]} {
          continue
        }
        set inst [$iterm getInst]
        if {[kd_tree_cell $inst]} {
          incr buffers
          set flip [regexp {^(INV|CKINV)} [[$inst getMaster] getName]]
          foreach output [$inst getITerms] {
            if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
              lappend next [list [$output getNet] [expr {$level + 1}] [expr {$inverted ^ $flip}]]
            }
          }
        } else {
          lappend sinks [list $iterm $level $inverted]
        }
      }
    }
    set frontier $next
  }
  if {[llength $sinks] == 0} {
    error "clock_sinks: clk_i reaches no sink"
  }
  return $sinks
}

# Timing pin of a sink
proc kd_sink_pin {iterm} {
  set name "[[$iterm getInst] getName]/[[$iterm getMTerm] getName]"
  set pin  [get_pins -quiet $name]
  if {$pin eq ""} {
    error "clock_sinks: no timing pin $name"
  }
  return $pin
}
