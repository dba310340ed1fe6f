# ============================================================================
# part_budget.tcl : part port delays from a routed parent
# ============================================================================
# Run by the flow's "run" target for the parent, so its environment names the
# parent's folders and the WC and BC models of its parts. ASL_BUDGET_PART
# names the part's module, ASL_BUDGET_SDC the SDC to write and
# ASL_BUDGET_REPORT the slack report. A part with no clock pin (a
# combinational part) is referred to the parent's clock source and timed
# against a virtual clock.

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
set sta_recovery_removal_checks_enabled 1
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
  regexp {^set (in_max|in_min|out_max|out_min|part_out_min)\s+(-?[0-9.]+)\s*$} $line -> name value
  if { [info exists name] } {
    set default($name) $value
    unset name
  }
}
close $sdc
foreach name {in_max in_min out_max out_min part_out_min} {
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
set clock_slew_max ""
set clock_slew_min ""
set clocked ""
foreach inst $instances {
  set inst_name [get_full_name $inst]
  set clock_pins {}
  foreach pin [get_pins -of_objects $inst] {
    if { [get_property $pin is_clock] } {
      lappend clock_pins $pin
    }
  }
  if { [llength $clock_pins] > 1 } {
    error "part_budget: $inst_name has [llength $clock_pins] clock pins, at most one expected"
  }
  if { $clocked eq "" } {
    set clocked [llength $clock_pins]
  } elseif { $clocked != [llength $clock_pins] } {
    error "part_budget: instances of $part differ in clock pins"
  }

  # Combinational part, times from the parent's clock source
  if { !$clocked } {
    set clock_pin ""
    set max_early 0.0
    set max_late  0.0
    set min_early 0.0
    set min_late  0.0
  } else {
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
    set clock_slew_max [worse [get clock_slew_max] [pick [list $rise_max $fall_max] max] max]
    set clock_slew_min [worse [get clock_slew_min] [pick [list $rise_min $fall_min] min] min]
  }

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
    if { $direction eq "input" && $early ne "" } {
      set parent_min($bus) [worse [get parent_min($bus)] [expr { $early - $min_late }] min]
    }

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
      if { $late ne "" } {
        set delay_max($port) [worse [get delay_max($port)] [expr { $late - $max_early }] max]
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
      if { $hold ne "" } {
        set parent_min($bus) [worse [get parent_min($bus)] \
          [expr { $uncertainty - ($hold - $min_early) }] min]
      }
      if { $setup ne "" } {
        set delay_max($port) [worse [get delay_max($port)] \
          [expr { $period - $uncertainty - ($setup - $max_late) }] max]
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

# ---------------------------------------------------------------- part clock
# Insertion delay of the part model that the parent was timed with, from the
# clock tree arcs of its WC Liberty cell. A combinational part has none.
set insertion(min) 0.0
set insertion(max) 0.0
if { $clocked } {
  set model_lib [lsearch -inline -glob $::env(WC_LIB_FILES) "*/${part}_WC.lib"]
  if { $model_lib eq "" || ![file readable $model_lib] } {
    error "part_budget: no WC model of $part in WC_LIB_FILES"
  }
  set lib [open $model_lib r]
  set text [read $lib]
  close $lib
  set start [string first "pin(\"$clock_port\")" $text]
  set end   [string first "pin(" $text [expr { $start + 1 }]]
  set clock_group [string range $text $start $end]
  foreach kind {min max} {
    set pattern [string map [list KIND $kind] \
      {timing_type : KIND_clock_tree_path;\s*cell_rise\(scalar\) \{\s*values\("([-0-9.]+)"\);}]
    if { $start < 0 || ![regexp $pattern $clock_group -> insertion($kind)] } {
      error "part_budget: no ${kind}_clock_tree_path on $clock_port in $model_lib"
    }
  }
}

# ---------------------------------------------------------------- SDC values
# Every delay is referred to a macro clock pin of the part, as in
# constraints.sdc, so the part's own insertion delay cancels. The parent's
# times, referred to the clk pin, are moved by the model's insertion delay:
# an input arrives that much less after the macro clock, and an output is
# required that much earlier. A port that no parent path reaches on any
# instance takes the block's delay.
set defaulted {}
foreach port [lsort -dictionary [array names dir]] {
  if { ![info exists delay_max($port)] } {
    lappend defaulted $port
    set delay_ref($port) [expr { $dir($port) eq "input" ? $default(in_max) : $default(out_max) }]
  } elseif { $dir($port) eq "input" } {
    set delay_ref($port) [expr { $delay_max($port) - $insertion(min) }]
  } else {
    set delay_ref($port) [expr { $delay_max($port) + $insertion(max) }]
  }
}

# ---------------------------------------------------------------- SDC
# Minimum delays keep the block's values. Taken from the parent and referred
# to the clk port, they left the part 174.7 ps short of hold before repair
# (about 100 ps with an ideal clock edge at clk), because the part's
# estimated insertion delay then adds to every macro hold check, and hold
# repair stopped at its buffer cap. One SDC cannot refer the minimum and
# maximum delays of a port to different pins. A combinational part keeps the
# block port values that constraints.sdc gives it (in_min and out_min).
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
puts $out "# Maximum delays are the parent's WC arrival and required times at the"
puts $out "# part's pins, the worse of its instances, referred to the clock edge at"
if { $clocked } {
  puts $out "# the clk pin. Clock latency at those pins, early to late:"
  foreach note $latency_notes {
    puts $out "#   $note"
  }
  puts $out "# Every delay is then referred to a macro clock pin, as in constraints.sdc,"
  puts $out [format "# by the model's insertion delay (%.1f ps early, %.1f ps late at WC)." \
    $insertion(min) $insertion(max)]
  puts $out "# Transitions are the parent's, WC for the maximum and BC for the minimum,"
  puts $out "# and loads are the WC net capacitance. The clock keeps an ideal edge,"
  puts $out "# because the part model carries its insertion delay as a fixed value, so"
  puts $out [format "# the parent's transition of %.1f ps (WC) at clk is not applied." $clock_slew_max]
  puts $out "# Minimum delays keep the block's values."
} else {
  puts $out "# the parent's clock source. The part has no clock pin, so it is timed"
  puts $out "# against a virtual clock with no latency."
  puts $out "# Transitions are the parent's, WC for the maximum and BC for the minimum,"
  puts $out "# and loads are the WC net capacitance."
  puts $out "# Minimum delays keep the block's port values."
}
if { $defaulted eq "" } {
  puts $out "# Every port is reached by a parent path."
} else {
  puts $out "# Ports that no parent path reaches take the block's delays:"
  foreach port $defaulted {
    puts $out "#   $port"
  }
}
puts $out ""
if { $clocked } {
  puts $out "create_clock -name $clock -period [format %.1f $period] \[get_ports $clock_port\]"
  puts $out "set_clock_uncertainty $uncertainty \[get_clocks $clock\]"
  puts $out "set reference \[lindex \[all_registers -clock_pins\] 0\]"
  set reference_arg " -reference_pin \$reference"
  set in_min  $default(in_min)
  set out_min $default(part_out_min)
} else {
  puts $out "create_clock -name $clock -period [format %.1f $period]"
  puts $out "set_clock_uncertainty $uncertainty \[get_clocks $clock\]"
  set reference_arg ""
  set in_min  $default(in_min)
  set out_min $default(out_min)
}
puts $out ""

puts $out "# port  max_ps  transition_max_ps  transition_min_ps"
puts $out "set part_inputs {"
foreach port [lsort -dictionary [array names dir]] {
  if { $dir($port) eq "input" } {
    puts $out [format "  %-24s %7s %6s %6s" "\{$port" [ceil1 $delay_ref($port)] \
      [ceil1 $slew_max($port)] "[floor1 $slew_min($port)]\}"]
  }
}
puts $out "}"
puts $out ""
puts $out "# port  max_ps  load_ff"
puts $out "set part_outputs {"
foreach port [lsort -dictionary [array names dir]] {
  if { $dir($port) eq "output" } {
    puts $out [format "  %-24s %7s %6s" "\{$port" [ceil1 $delay_ref($port)] \
      "[format %.2f [expr { ceil($load_max($port) * 100.0) / 100.0 }]]\}"]
  }
}
puts $out "}"
puts $out ""
puts $out "foreach entry \$part_inputs {"
puts $out "  lassign \$entry port delay_max transition_max transition_min"
puts $out "  set_input_delay -max \$delay_max -clock $clock$reference_arg \[get_ports \$port\]"
puts $out "  set_input_delay -min $in_min -clock $clock$reference_arg \[get_ports \$port\]"
puts $out "  set_input_transition -max \$transition_max \[get_ports \$port\]"
puts $out "  set_input_transition -min \$transition_min \[get_ports \$port\]"
puts $out "}"
puts $out "foreach entry \$part_outputs {"
puts $out "  lassign \$entry port delay_max load"
puts $out "  set_output_delay -max \$delay_max -clock $clock$reference_arg \[get_ports \$port\]"
puts $out "  set_output_delay -min $out_min -clock $clock$reference_arg \[get_ports \$port\]"
puts $out "  set_load \$load \[get_ports \$port\]"
puts $out "}"
close $out
file rename -force $::env(ASL_BUDGET_SDC).tmp $::env(ASL_BUDGET_SDC)

# ---------------------------------------------------------------- slack report
# The parent's minimum delay of each bus, referred to the clk pin like the
# maximum ones, is listed for comparison with the block's values. The slack
# columns of rst_n are recovery at WC and removal at BC.
set out [open $::env(ASL_BUDGET_REPORT) w]
puts $out "# $part pins in $parent, worst over bits and instances, ps"
foreach port [array names delay_ref] {
  set bus [regsub {\[[0-9]+\]$} $port ""]
  set bus_max($bus) [worse [get bus_max($bus)] $delay_ref($port) max]
}
puts $out [format "%-20s %-7s %-16s %10s %10s %10s %12s" port dir check max_sdc max_WC min_BC parent_min]
foreach bus [lsort -dictionary [array names bus_dir]] {
  set values {}
  foreach value [list [get bus_max($bus)] [get bus_setup($bus)] [get bus_hold($bus)] [get parent_min($bus)]] {
    lappend values [expr { $value eq "" ? "untimed" : [format %.1f $value] }]
  }
  set check [expr { $bus eq "rst_n" ? "recovery/removal" : "setup/hold" }]
  puts $out [format "%-20s %-7s %-16s %10s %10s %10s %12s" $bus $bus_dir($bus) $check {*}$values]
}
if { $clocked } {
  puts $out [format "clock_transition WC %.1f BC %.1f" $clock_slew_max $clock_slew_min]
} else {
  puts $out "clock_transition none, no clock pin"
}
puts $out "untimed_pins [llength $untimed] $untimed"
puts $out "defaulted_ports [llength $defaulted] $defaulted"
close $out
set report [open $::env(ASL_BUDGET_REPORT) r]
puts [read $report]
close $report
puts "part_budget: wrote $::env(ASL_BUDGET_SDC), [array size dir] ports, [llength $defaulted] defaulted"
