# Synthesis of one top at the slow corner, settings from the environment

proc read_list {path} {
  set files {}
  set incdirs {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lassign [read_list $nested] nested_files nested_incdirs
      lappend files {*}$nested_files
      lappend incdirs {*}$nested_incdirs
    } elseif {[regexp {^\+incdir\+(.+?)\+?$} $line -> dir]} {
      lappend incdirs $dir
    } else {
      lappend files $line
    }
  }
  close $handle
  return [list $files $incdirs]
}

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set count_instances [expr {[info exists ::env(SYNTH_INSTANCE_CELLS)] && $::env(SYNTH_INSTANCE_CELLS)}]

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)
set_design_rules -same_polarity
set_reset_inputs $::env(SYNTH_RESET)

lassign [read_list $::env(SYNTH_LIST)] files incdirs
set include_args {}
foreach dir $incdirs {
  lappend include_args -include $dir
}
# Top parameters of a reduced-size build, NAME=VALUE words
set parameter_args {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach parameter $::env(SYNTH_PARAMS) {
    lappend parameter_args -parameter $parameter
  }
}
read_rtl -top $top {*}$include_args {*}$parameter_args $files
read_sdc $::env(SYNTH_SDC)

synthesize
write_netlist $out/$top.v
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_worst_slack -max > $out/slack.rpt
report_worst_slack -min >> $out/slack.rpt
report_tns -max >> $out/slack.rpt
report_checks -path_delay min_max > $out/paths.rpt

# Cells by instance of the top, from the flat netlist. A register or macro counts under the
# instance that its name begins with, and a gate under the first instance, in name order,
# whose registers or macros it feeds. Gates that feed none of these count under the top, as
# do the top's own registers.
if {$count_instances} {
  set named [dict create]
  set gates 0
  foreach cell [get_cells *] {
    set name [get_full_name $cell]
    if {[regexp {^_[0-9]+_$} $name]} {
      incr gates
      continue
    }
    set cut [string first . $name]
    if {$cut < 0} {
      dict lappend named $top $cell
    } else {
      dict lappend named [string range $name 0 [expr {$cut - 1}]] $cell
    }
  }
  set instances [lsort -dictionary [lsearch -all -inline -not -exact [dict keys $named] $top]]
  if {[dict exists $named $top]} {
    lappend instances $top
  }

  set owner [dict create]
  set counts [dict create]
  foreach instance $instances {
    set cells [dict get $named $instance]
    set pins [get_pins -of_objects $cells -filter "direction == input"]
    set claimed 0
    foreach cell [get_fanin -to $pins -only_cells] {
      set name [get_full_name $cell]
      if {[regexp {^_[0-9]+_$} $name] && ![dict exists $owner $name]} {
        dict set owner $name $instance
        incr claimed
      }
    }
    dict set counts $instance [expr {[llength $cells] + $claimed}]
  }
  dict incr counts $top [expr {$gates - [dict size $owner]}]

  set handle [open $out/instances.rpt w]
  puts $handle [format "%-24s %10s" instance cells]
  set total 0
  foreach instance [lsort -dictionary [dict keys $counts]] {
    set cells [dict get $counts $instance]
    puts $handle [format "%-24s %10d" $instance $cells]
    incr total $cells
  }
  puts $handle [format "%-24s %10d" total $total]
  close $handle
}
