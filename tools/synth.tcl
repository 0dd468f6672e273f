# gatesyn synthesis of one build for ASAP7 at the slow corner
# Words: TOP FILELIST SDC OUT_DIR PLATFORM_DIR THREADS MARGIN_PS [DEFINE ..]

if {[llength $argv] < 7} {
  puts stderr "synth.tcl: TOP FILELIST SDC OUT_DIR PLATFORM_DIR THREADS MARGIN_PS \[DEFINE ..\]"
  exit 2
}
lassign $argv top filelist sdc out_dir platform threads margin
set defines [lrange $argv 7 end]
if {![string is double -strict $margin] || $margin < 0} {
  error "synth.tcl: margin $margin is not a slack in ps"
}

set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef

# Sources
# File lists hold one path a line, with +incdir+ and +define+ words and
# comments. Anything else is refused rather than passed over.
proc read_file_list {path} {
  set files {}
  set includes {}
  set defines {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {(//|#).*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.+)$} $word -> dirs]} {
        lappend includes {*}[split [string trimright $dirs +] +]
      } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
        lappend defines {*}[split [string trimright $names +] +]
      } elseif {[string match {[-+]*} $word]} {
        close $channel
        error "$path: unsupported word $word"
      } else {
        lappend files $word
      }
    }
  }
  close $channel
  return [list $files $includes $defines]
}

lassign [read_file_list $filelist] files includes list_defines

set_thread_count $threads

# Libraries
# RVT cells at SS first, because the first file sets the units (ps, fF). The
# SRAM macros follow.
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach lib [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  read_liberty $lib
}

# The platform's barred cells: the weakest sizes, scan flops and clock gates
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Wires
read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
read_lef -library [lsort [glob $lef_dir/fakeram*.lef $lef_dir/fakeregfile*.lef]]
flow_source $platform/setRC.tcl

# A register holds the value of its source, so an equivalence check of the
# netlist can pair registers
set_design_rules -same_polarity

# Buffer trees on nets to eight or more register and macro data pins are
# built here instead of being left to layout. Without them the timing report
# of the netlist charges whole nanoseconds to single unbuffered nets.
set_layout_estimate -figures {pin_trees 8}

# Units stay apart in the netlist so that cells, area and flops can be
# reported per instance. Logic is still optimised over their borders, and
# modules under 2,000 gates are flattened into their parents.
set_keep_hierarchy -all -across -min_size 2000

set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach name [concat $list_defines $defines] {
  lappend read_options -define $name
}

# Top parameters
# A unit laid out alone takes the values that its parent gives it, as
# NAME=VALUE words in CBT_SYNTH_PARAMETERS.
if {[info exists ::env(CBT_SYNTH_PARAMETERS)]} {
  foreach parameter $::env(CBT_SYNTH_PARAMETERS) {
    if {![regexp {^[A-Za-z_][A-Za-z0-9_]*=[0-9]+$} $parameter]} {
      error "synth.tcl: parameter $parameter is not NAME=NUMBER"
    }
    lappend read_options -parameter $parameter
  }
}
read_rtl {*}$read_options {*}$files

read_sdc $sdc

# Inner stages for the equivalence checker, when the caller asks for them
if {[info exists ::env(CBT_SYNTH_STAGES)] && $::env(CBT_SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(CBT_SYNTH_STAGES)
} else {
  synthesize
}

# Reports
# Every slack is taken at the period of the constraints, so a clock out of
# reach is never reported at a relaxed period.
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate > $out_dir/estimate.txt
report_check_types > $out_dir/design_rules.txt
report_checks -path_count 10 -as_given > $out_dir/timing.txt
report_checks -path_count 1000 -format end -as_given > $out_dir/timing_ends.txt

write_netlist $out_dir/$top.v

# Path table
# One line a path of timing.txt: slack, start, end and logic depth (cells
# after the launching register). A report without slacks fails the run.
proc path_table {report table} {
  set channel [open $report r]
  set lines [split [read $channel] "\n"]
  close $channel
  set rows {}
  set end ""
  foreach line $lines {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      set start ""
      set depth -1
    } elseif {[regexp {^Endpoint } $line]} {
      error "$report: endpoint without a slack: $line"
    } elseif {[regexp {^Startpoint ([^ ,]+)} $line -> start]} {
    } elseif {$end ne "" && [regexp { -> } $line]} {
      incr depth
    } elseif {$end ne "" && [regexp {slack \((met|violated)\)} $line]} {
      lappend rows [list $slack $start $end $depth]
      set end ""
    }
  }
  if {[llength $rows] == 0} {
    error "$report: no timed path"
  }
  set channel [open $table w]
  foreach row $rows {
    puts $channel [join $row "\t"]
  }
  close $channel
  return [llength $rows]
}

path_table $out_dir/timing.txt $out_dir/paths.txt

# Unconstrained endpoints
# Data pins of registers and macros without a slack, leaving out the
# asynchronous pins, which the constraints cut, and pins tied to a constant
set async_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_pins [get_full_name $pin] 1
}
set untimed {}
set tied 0
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {[dict exists $async_pins $name] || [get_property $pin slack_max] < 1e29} {
    continue
  }
  set drivers [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
  if {[llength $drivers] == 1 && [string match TIE* [get_property [get_cells -of_objects $drivers] ref_name]]} {
    incr tied
    continue
  }
  lappend untimed $name
}
set channel [open $out_dir/unconstrained.txt w]
foreach name [lsort $untimed] {
  puts $channel $name
}
close $channel

# Summary
set macros 0
set cells 0
set area 0.0
foreach cell [get_cells *] {
  incr cells
  set area [expr {$area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
set flops [expr {[llength [all_registers -edge_triggered -cells]] - $macros}]
set wns [worst_slack -max -as_given]
set tns [total_negative_slack -max -as_given]

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "period_ps [get_property [get_clocks clk] period]"
puts $summary "cells $cells"
puts $summary "area_um2 [format %.1f $area]"
puts $summary "flops $flops"
puts $summary "macros $macros"
puts $summary "wns_ps [format %.1f $wns]"
puts $summary "tns_ps [format %.1f $tns]"
puts $summary "unconstrained_endpoints [llength $untimed]"
puts $summary "tied_endpoints $tied"
puts $summary "timing [expr {$wns >= 0 ? {met} : {not met}}]"
close $summary

# Register groups
# A register or pin name without the cell suffix, the pin and the bit
# indices of its last part, so that all bits of one array fall together
proc register_group {name} {
  regsub {\$[^/]*(/[^/]*)?$} $name {} name
  while {[regsub {\[[0-9]+\]$} $name {} name]} {}
  return $name
}

# Endpoints below the margin
# Every endpoint with less setup slack than the margin, then the same grouped
# by the registers at both ends. A report that may have been cut short, or a
# line that is not understood, fails the run.
set margin_limit 500000
report_checks -slack_max $margin -path_count $margin_limit -format end -as_given > $out_dir/margin_ends.txt
set channel [open $out_dir/margin_ends.txt r]
set margin_lines [split [read $channel] "\n"]
close $channel
set margin_groups [dict create]
set margin_count 0
set margin_none 0
foreach line $margin_lines {
  if {[string trim $line] eq "" || [string match "#*" $line]} {
    continue
  }
  if {[string equal -nocase [string trim $line] "no path is found"]} {
    set margin_none 1
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    error "$out_dir/margin_ends.txt: line not understood: $line"
  }
  incr margin_count
  set key [list [register_group $start] [register_group $end]]
  if {[dict exists $margin_groups $key]} {
    lassign [dict get $margin_groups $key] worst count
    dict set margin_groups $key [list [expr {min($worst, $slack)}] [incr count]]
  } else {
    dict set margin_groups $key [list $slack 1]
  }
}
if {$margin_none && $margin_count > 0} {
  error "$out_dir/margin_ends.txt: endpoints beside the note that there are none"
}
if {$margin_count >= $margin_limit} {
  error "$out_dir/margin_ends.txt: $margin_count endpoints, the report may be cut short"
}
set rows {}
dict for {key value} $margin_groups {
  lappend rows [concat $value $key]
}
set channel [open $out_dir/margin.txt w]
puts $channel "# worst_slack_ps\tendpoints\tstart\tend (margin $margin ps)"
foreach row [lsort -real -index 0 $rows] {
  lassign $row worst count start end
  puts $channel [format "%.1f\t%d\t%s\t%s" $worst $count $start $end]
}
close $channel

# Ports
# The worst setup path from every input bus and to every output bus, which
# timing_ends.txt leaves out once a thousand register paths are worse. A bus
# that no timed path reaches is written as untimed, and a line that is not
# understood fails the run.
proc port_bus {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}
set port_buses [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend port_buses [list in [port_bus [get_full_name $port]]] $port
}
foreach port [all_outputs] {
  dict lappend port_buses [list out [port_bus [get_full_name $port]]] $port
}
set port_rows {}
dict for {key ports} $port_buses {
  lassign $key direction bus
  set option [expr {$direction eq "in" ? "-from" : "-to"}]
  report_checks $option $ports -path_count 1 -format end -as_given > $out_dir/port_path.txt
  set channel [open $out_dir/port_path.txt r]
  set port_lines [split [read $channel] "\n"]
  close $channel
  set row [list $direction $bus untimed - -]
  foreach line $port_lines {
    if {[string trim $line] eq "" || [string match "#*" $line]
        || [string equal -nocase [string trim $line] "no path is found"]} {
      continue
    }
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
      error "$out_dir/port_path.txt: line not understood: $line"
    }
    set row [list $direction $bus [format %.1f $slack] [register_group $start] [register_group $end]]
  }
  lappend port_rows $row
}
file delete $out_dir/port_path.txt
set channel [open $out_dir/ports.txt w]
puts $channel "# direction\tport\tworst_slack_ps\tstart\tend"
foreach row [lsort -index 1 $port_rows] {
  puts $channel [join $row "\t"]
}
close $channel

# Units and arrays
# Cells, area, flops and macros of every kept instance, each with everything
# below it, and the flop bits and worst setup slack of every register,
# largest first
set flop_cells [dict create]
foreach cell [all_registers -edge_triggered -cells] {
  if {![get_property $cell is_macro]} {
    dict set flop_cells [get_full_name $cell] 1
  }
}
set register_slack [dict create]
foreach pin [all_registers -data_pins] {
  if {[dict exists $async_pins [get_full_name $pin]]} {
    continue
  }
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set group [register_group [get_full_name [get_cells -of_objects $pin]]]
  if {![dict exists $register_slack $group] || $slack < [dict get $register_slack $group]} {
    dict set register_slack $group $slack
  }
}
set units [dict create]
set arrays [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set area [get_property $cell area]
  set flop [dict exists $flop_cells $name]
  set macro [expr {[get_property $cell is_macro] ? 1 : 0}]
  set levels [lrange [split $name /] 0 end-1]
  for {set depth 0} {$depth <= [llength $levels]} {incr depth} {
    set path [join [lrange $levels 0 [expr {$depth - 1}]] /]
    if {$path eq ""} {
      set path $top
    }
    if {[dict exists $units $path]} {
      lassign [dict get $units $path] unit_cells unit_area unit_flops unit_macros
    } else {
      lassign {0 0.0 0 0} unit_cells unit_area unit_flops unit_macros
    }
    dict set units $path [list [incr unit_cells] [expr {$unit_area + $area}] \
      [incr unit_flops $flop] [incr unit_macros $macro]]
  }
  if {$flop} {
    dict incr arrays [register_group $name]
  }
}
set channel [open $out_dir/units.txt w]
puts $channel "# instance\tcells\tarea_um2\tflops\tmacros"
foreach path [lsort [dict keys $units]] {
  lassign [dict get $units $path] unit_cells unit_area unit_flops unit_macros
  puts $channel [format "%s\t%d\t%.1f\t%d\t%d" $path $unit_cells $unit_area $unit_flops $unit_macros]
}
close $channel
set rows {}
dict for {name bits} $arrays {
  lappend rows [list $bits $name]
}
set channel [open $out_dir/flops.txt w]
puts $channel "# bits\tregister\tworst_slack_ps"
foreach row [lsort -integer -decreasing -index 0 $rows] {
  lassign $row bits name
  set slack "untimed"
  if {[dict exists $register_slack $name]} {
    set slack [format %.1f [dict get $register_slack $name]]
  }
  puts $channel [join [list $bits $name $slack] "\t"]
}
close $channel

set summary [open $out_dir/summary.txt a]
puts $summary "margin_ps $margin"
puts $summary "endpoints_below_margin $margin_count"
puts $summary "groups_below_margin [dict size $margin_groups]"
close $summary
