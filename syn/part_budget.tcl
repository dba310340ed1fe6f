# ============================================================================
# part_budget.tcl : part port delays from a routed parent
# ============================================================================
# Run by the flow's "run" target for the parent, so its environment names the
# parent's folders and the WC and BC models of its parts. ASL_BUDGET_PART
# names the part's module, ASL_BUDGET_SDC the SDC to write and
# ASL_BUDGET_REPORT the slack report.

foreach file {6_final.v 6_final.spef 6_final.sdc} {
  if { ![file readable $::env(RESULTS_DIR)/$file] } {
    error "part_budget: missing $::env(RESULTS_DIR)/$file"
  }
}
if { ![file readable $::env(SDC_FILE)] } {
  error "part_budget: missing $::env(SDC_FILE)"
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.v 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set part        $::env(ASL_BUDGET_PART)
set target      "part-budget-[string range $part 4 end]"
set parent      $::env(DESIGN_NAME)
set max_scene   WC
set min_scene   BC

# ---------------------------------------------------------------- clock
set clocks [get_clocks *]
if { [llength $clocks] != 1 } {
  error "part_budget: $parent has [llength $clocks] clocks, one expected"
}
set clock  [get_full_name $clocks]
set period [get_property $clocks period]

set sdc [open $::env(RESULTS_DIR)/6_final.sdc r]
set uncertainty ""
foreach line [split [read $sdc] "\n"] {
  regexp "^set_clock_uncertainty (\[0-9.\]+) $clock\$" $line -> uncertainty
}
close $sdc
if { $uncertainty eq "" } {
  error "part_budget: no set_clock_uncertainty for $clock in 6_final.sdc"
}

# Block defaults, for a port that no path of the parent reaches
set sdc [open $::env(SDC_FILE) r]
foreach line [split [read $sdc] "\n"] {
  regexp {^set (in_max|in_min|out_max|part_out_min)\s+(-?[0-9.]+)\s*$} $line -> name value
  if { [info exists name] } {
    set default($name) $value
    unset name
  }
}
close $sdc
foreach name {in_max in_min out_max part_out_min} {
  if { ![info exists default($name)] } {
    error "part_budget: no $name in $::env(SDC_FILE)"
  }
}

# ---------------------------------------------------------------- report parsing
sta::find_requireds

proc capture { command } {
  sta::redirect_string_begin
  set failed [catch { uplevel 1 $command } message]
  set text [sta::redirect_string_end]
  if { $failed } {
    error $message
  }
  return [string trim $text]
}

proc to_ps { text } {
  if { $text eq "---" } {
    return ""
  }
  if { ![string is double -strict $text] } {
    error "part_budget: not a number: $text"
  }
  return $text
}

# Early and late arrival or required time, rise and fall, at one pin. A
# clock pin also shows the falling clock edge, which is dropped.
proc times { report pin scene } {
  global clock
  set text [capture [list $report -scene $scene -digits 3 $pin]]
  set found {}
  if { $text eq "" } {
    return $found
  }
  foreach line [split $text "\n"] {
    if { [regexp "^\\($clock (\\^|v)\\) r (\\S+):(\\S+) f (\\S+):(\\S+)\$" \
            $line -> edge rise_early rise_late fall_early fall_late] } {
      if { $edge eq "^" } {
        if { $found ne "" } {
          error "part_budget: two rising-edge lines at [get_full_name $pin]"
        }
        set found [list [to_ps $rise_early] [to_ps $rise_late] \
                        [to_ps $fall_early] [to_ps $fall_late]]
      } elseif { ![get_property $pin is_clock] } {
        error "part_budget: falling-edge path at [get_full_name $pin]: $line"
      }
    } else {
      error "part_budget: unparsed $report line at [get_full_name $pin]: $line"
    }
  }
  return $found
}

proc slews { pin scene } {
  set name [get_full_name $pin]
  set text [capture [list report_slews -scene $scene -digits 3 $pin]]
  set length [string length $name]
  if { [string range $text 0 [expr { $length - 1 }]] ne $name
       || ![regexp {^ \^ (\S+):(\S+) v (\S+):(\S+)$} [string range $text $length end] \
              -> rise_min rise_max fall_min fall_max] } {
    error "part_budget: unparsed report_slews at $name: $text"
  }
  return [list [to_ps $rise_min] [to_ps $rise_max] [to_ps $fall_min] [to_ps $fall_max]]
}

proc pick { values order } {
  set values [lsearch -all -inline -not -exact $values ""]
  if { $values eq "" } {
    return ""
  }
  return [lindex [lsort -real $values] [expr { $order eq "max" ? "end" : 0 }]]
}

proc get { name } {
  upvar 1 $name value
  if { [info exists value] } {
    return $value
  }
  return ""
}

proc worse { old new order } {
  if { $old eq "" } {
    return $new
  }
  return [pick [list $old $new] $order]
}

# ---------------------------------------------------------------- part pins
set instances [get_cells -hier -filter "ref_name == $part"]
if { [llength $instances] == 0 } {
  error "part_budget: no instance of $part in $parent"
}

set latency_notes {}
set untimed {}
foreach inst $instances {
  set inst_name [get_full_name $inst]
  set clock_pins {}
  foreach pin [get_pins -of_objects $inst] {
    if { [get_property $pin is_clock] } {
      lappend clock_pins $pin
    }
  }
  if { [llength $clock_pins] != 1 } {
    error "part_budget: $inst_name has [llength $clock_pins] clock pins, one expected"
  }
  set clock_pin  [lindex $clock_pins 0]
  set clock_port [$clock_pin port_name]

  # Latency of the parent's clock at the part's clk pin. Setup captures on
  # the early edge and launches on the late one, and hold the other way.
  lassign [times report_arrival $clock_pin $max_scene] max_early max_late
  lassign [times report_arrival $clock_pin $min_scene] min_early min_late
  foreach value [list $max_early $max_late $min_early $min_late] {
    if { $value eq "" } {
      error "part_budget: no clock arrival at [get_full_name $clock_pin]"
    }
  }
  lappend latency_notes [format "%-24s WC %.1f to %.1f ps, BC %.1f to %.1f ps" \
    $inst_name $max_early $max_late $min_early $min_late]
  lassign [slews $clock_pin $max_scene] - rise_max - fall_max
  lassign [slews $clock_pin $min_scene] rise_min - fall_min -
  set slew_max($clock_port) [worse [get slew_max($clock_port)] [pick [list $rise_max $fall_max] max] max]
  set slew_min($clock_port) [worse [get slew_min($clock_port)] [pick [list $rise_min $fall_min] min] min]

  foreach pin [get_pins -of_objects $inst] {
    if { $pin eq $clock_pin } {
      continue
    }
    set port      [$pin port_name]
    set direction [get_property $pin direction]
    set dir($port) $direction
    set bus [regsub {\[[0-9]+\]$} $port ""]
    set bus_dir($bus) $direction

    lassign [times report_arrival  $pin $max_scene] - rise_late - fall_late
    lassign [times report_arrival  $pin $min_scene] rise_early - fall_early -
    lassign [times report_required $pin $max_scene] - rise_setup - fall_setup
    lassign [times report_required $pin $min_scene] rise_hold - fall_hold -
    set late  [pick [list $rise_late $fall_late] max]
    set early [pick [list $rise_early $fall_early] min]

    # Setup and hold slack in the parent, worst edge that has both times
    set setup_slack [pick [list [expr { $rise_setup ne "" && $rise_late ne "" ? $rise_setup - $rise_late : "" }] \
                                [expr { $fall_setup ne "" && $fall_late ne "" ? $fall_setup - $fall_late : "" }]] min]
    set hold_slack  [pick [list [expr { $rise_hold ne "" && $rise_early ne "" ? $rise_early - $rise_hold : "" }] \
                                [expr { $fall_hold ne "" && $fall_early ne "" ? $fall_early - $fall_hold : "" }]] min]
    if { $setup_slack ne "" } {
      set bus_setup($bus) [worse [get bus_setup($bus)] $setup_slack min]
    }
    if { $hold_slack ne "" } {
      set bus_hold($bus) [worse [get bus_hold($bus)] $hold_slack min]
    }

    if { $direction eq "input" } {
      if { $late ne "" && $early ne "" } {
        set delay_max($port) [worse [get delay_max($port)] [expr { $late - $max_early }] max]
        set delay_min($port) [worse [get delay_min($port)] [expr { $early - $min_late }] min]
      } else {
        lappend untimed "$inst_name/$port"
      }
      lassign [slews $pin $max_scene] - rise_max - fall_max
      lassign [slews $pin $min_scene] rise_min - fall_min -
      set slew_max($port) [worse [get slew_max($port)] [pick [list $rise_max $fall_max] max] max]
      set slew_min($port) [worse [get slew_min($port)] [pick [list $rise_min $fall_min] min] min]
    } elseif { $direction eq "output" } {
      set setup [pick [list $rise_setup $fall_setup] min]
      set hold  [pick [list $rise_hold $fall_hold] max]
      if { $setup ne "" && $hold ne "" } {
        set delay_max($port) [worse [get delay_max($port)] \
          [expr { $period - $uncertainty - ($setup - $max_late) }] max]
        set delay_min($port) [worse [get delay_min($port)] \
          [expr { $uncertainty - ($hold - $min_early) }] min]
      } else {
        lappend untimed "$inst_name/$port"
      }
      set net  [$pin net]
      if { $net eq "NULL" } {
        error "part_budget: [get_full_name $pin] has no net"
      }
      set load [expr { [$net capacitance [sta::find_scene $max_scene] max] * 1e15 }]
      set load_max($port) [worse [get load_max($port)] $load max]
    } else {
      error "part_budget: [get_full_name $pin] is $direction"
    }
  }
}

# A port that no parent path reaches on any instance takes the block default
set defaulted {}
foreach port [lsort -dictionary [array names dir]] {
  if { [info exists delay_max($port)] } {
    continue
  }
  lappend defaulted $port
  if { $dir($port) eq "input" } {
    set delay_max($port) $default(in_max)
    set delay_min($port) $default(in_min)
  } else {
    set delay_max($port) $default(out_max)
    set delay_min($port) $default(part_out_min)
  }
}

# ---------------------------------------------------------------- SDC
proc ceil1 { value } {
  return [format "%.1f" [expr { ceil($value * 10.0) / 10.0 }]]
}
proc floor1 { value } {
  return [format "%.1f" [expr { floor($value * 10.0) / 10.0 }]]
}

set out [open $::env(ASL_BUDGET_SDC).tmp w]
puts $out "# Generated by make $target (syn/part_budget.tcl) from the routed $parent. Do not edit."
puts $out "# ============================================================================"
puts $out "# [file tail $::env(ASL_BUDGET_SDC)] : $part port delays from $parent"
puts $out "# ============================================================================"
puts $out "# Delays are referred to the clock edge at the clk port. Maximum values and"
puts $out "# transitions come from the WC corner, minimum values from BC, each the worse"
puts $out "# of the part's instances. Clock latency at their clk pins, early to late:"
foreach note $latency_notes {
  puts $out "#   $note"
}
if { $defaulted eq "" } {
  puts $out "# Every port is reached by a parent path."
} else {
  puts $out "# Ports that no parent path reaches take the block defaults:"
  foreach port $defaulted {
    puts $out "#   $port"
  }
}
puts $out ""
puts $out "create_clock -name $clock -period [format %.1f $period] \[get_ports $clock_port\]"
puts $out "set_clock_uncertainty $uncertainty \[get_clocks $clock\]"
puts $out "set_input_transition -max [ceil1 $slew_max($clock_port)] \[get_ports $clock_port\]"
puts $out "set_input_transition -min [floor1 $slew_min($clock_port)] \[get_ports $clock_port\]"
puts $out ""

puts $out "# port  max_ps  min_ps  transition_max_ps  transition_min_ps"
puts $out "set part_inputs {"
foreach port [lsort -dictionary [array names dir]] {
  if { $dir($port) eq "input" } {
    puts $out [format "  %-24s %7s %7s %6s %6s" "\{$port" [ceil1 $delay_max($port)] \
      [floor1 $delay_min($port)] [ceil1 $slew_max($port)] "[floor1 $slew_min($port)]\}"]
  }
}
puts $out "}"
puts $out ""
puts $out "# port  max_ps  min_ps  load_ff"
puts $out "set part_outputs {"
foreach port [lsort -dictionary [array names dir]] {
  if { $dir($port) eq "output" } {
    puts $out [format "  %-24s %7s %7s %6s" "\{$port" [ceil1 $delay_max($port)] \
      [floor1 $delay_min($port)] "[format %.2f [expr { ceil($load_max($port) * 100.0) / 100.0 }]]\}"]
  }
}
puts $out "}"
puts $out ""
puts $out "foreach entry \$part_inputs {"
puts $out "  lassign \$entry port delay_max delay_min transition_max transition_min"
puts $out "  set_input_delay -max \$delay_max -clock $clock \[get_ports \$port\]"
puts $out "  set_input_delay -min \$delay_min -clock $clock \[get_ports \$port\]"
puts $out "  set_input_transition -max \$transition_max \[get_ports \$port\]"
puts $out "  set_input_transition -min \$transition_min \[get_ports \$port\]"
puts $out "}"
puts $out "foreach entry \$part_outputs {"
puts $out "  lassign \$entry port delay_max delay_min load"
puts $out "  set_output_delay -max \$delay_max -clock $clock \[get_ports \$port\]"
puts $out "  set_output_delay -min \$delay_min -clock $clock \[get_ports \$port\]"
puts $out "  set_load \$load \[get_ports \$port\]"
puts $out "}"
close $out
file rename -force $::env(ASL_BUDGET_SDC).tmp $::env(ASL_BUDGET_SDC)

# ---------------------------------------------------------------- slack report
set out [open $::env(ASL_BUDGET_REPORT) w]
puts $out "# $part pins in $parent, worst slack over bits and instances, ps"
puts $out [format "%-20s %-7s %10s %10s" port dir setup_WC hold_BC]
foreach bus [lsort -dictionary [array names bus_dir]] {
  set setup [get bus_setup($bus)]
  set hold  [get bus_hold($bus)]
  puts $out [format "%-20s %-7s %10s %10s" $bus $bus_dir($bus) \
    [expr { $setup eq "" ? "untimed" : [format %.1f $setup] }] \
    [expr { $hold eq "" ? "untimed" : [format %.1f $hold] }]]
}
puts $out "untimed_pins [llength $untimed] $untimed"
puts $out "defaulted_ports [llength $defaulted] $defaulted"
close $out
set report [open $::env(ASL_BUDGET_REPORT) r]
puts [read $report]
close $report
puts "part_budget: wrote $::env(ASL_BUDGET_SDC), [array size dir] ports, [llength $defaulted] defaulted"
