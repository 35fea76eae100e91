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

# The copies of a three-copy register are equal from reset on, and would be joined otherwise
source [file join [file dirname [info script]] tmr_keep.tcl]

synthesize
write_netlist $out/$top.v
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_worst_slack -max > $out/slack.rpt
report_worst_slack -min >> $out/slack.rpt
report_tns -max >> $out/slack.rpt
report_checks -path_delay min_max > $out/paths.rpt
report_checks -group_path_count 10 -format end > $out/endpoints.rpt
report_checks -group_path_count 10 > $out/paths10.rpt

# Nets of more than 32 loads on a path with less than 100 ps of slack, largest first. Each
# endpoint below that slack shows its worst path, whose lines give the fan-out of every net.
report_checks -slack_max 100 -group_path_count 1000000 > $out/near_paths.rpt
set handle [open $out/near_paths.rpt]
set lines [split [read $handle] "\n"]
close $handle
set endpoints 0
set loads [dict create]
set path_nets {}
foreach line $lines {
  if {[string match "Endpoint *" $line]} {
    incr endpoints
    set path_nets {}
    set stages 0
    set start ?
  } elseif {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
    continue
  } elseif {[regexp {^\s+[-0-9.]+\s+[-0-9.]+ [\^v]\s+([0-9]+)\s+.*\s(\S+)$} $line -> fanout net]} {
    incr stages
    if {$fanout > 32} {
      lappend path_nets [list $net $fanout]
    }
  } elseif {[regexp {^\s+([-0-9.]+)\s+slack} $line -> slack]} {
    if {$stages == 0} {
      error "fan-out report: no stage parsed on the path to endpoint $endpoints"
    }
    foreach entry $path_nets {
      lassign $entry net fanout
      if {![dict exists $loads $net] || [lindex [dict get $loads $net] 1] > $slack} {
        dict set loads $net [list $fanout $slack $start]
      }
    }
  }
}
set rows {}
dict for {net entry} $loads {
  lappend rows [list $net {*}$entry]
}
set handle [open $out/fanout.rpt w]
puts $handle "endpoints below 100 ps of slack: $endpoints"
puts $handle "nets over 32 loads on their paths: [llength $rows]"
puts $handle "loads, worst slack (ps), net, start of that path"
foreach row [lsort -integer -decreasing -index 1 $rows] {
  puts $handle [format "%6d %10.1f %s from %s" {*}[lrange $row 1 2] [lindex $row 0] [lindex $row 3]]
}
close $handle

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

# Flops of each three-copy register in the mapped netlist. The instances and their bits are those
# that tmr_keep.tcl found before synthesis, and each bit must end as exactly one flop per copy.
set tmr_flops [dict create]
set stray {}
foreach cell [all_registers -cells -edge_triggered] {
  set fields [tmr_copy_bit [get_full_name $cell]]
  if {$fields eq {}} continue
  lassign $fields instance copy bit
  if {![dict exists $tmr_bits $instance $bit]} {
    lappend stray [get_full_name $cell]
    continue
  }
  dict incr tmr_flops [list $instance $copy $bit]
}

set handle [open $out/tmr.rpt w]
puts $handle [format "%-64s %6s %6s %6s %6s %s" instance bits copy0 copy1 copy2 result]
set failed {}
set total_bits 0
foreach instance [lsort -dictionary [dict keys $tmr_bits]] {
  set bits [dict keys [dict get $tmr_bits $instance]]
  set per_copy {0 0 0}
  set short 0
  foreach bit $bits {
    foreach copy {0 1 2} {
      set key [list $instance $copy $bit]
      set count [expr {[dict exists $tmr_flops $key] ? [dict get $tmr_flops $key] : 0}]
      lset per_copy $copy [expr {[lindex $per_copy $copy] + $count}]
      if {$count != 1} {
        incr short
      }
    }
  }
  set result [expr {$short == 0 ? "ok" : "failed"}]
  if {$short != 0} {
    lappend failed $instance
  }
  incr total_bits [llength $bits]
  puts $handle [format "%-64s %6d %6d %6d %6d %s" $instance [llength $bits] {*}$per_copy $result]
}
foreach name $stray {
  puts $handle "flop of no known bit: $name"
}
puts $handle "instances [dict size $tmr_bits] bits $total_bits failed [llength $failed] stray [llength $stray]"
if {[dict size $tmr_bits] == 0} {
  puts $handle "verdict failed, no three-copy register found"
} elseif {[llength $failed] > 0 || [llength $stray] > 0} {
  puts $handle "verdict failed, not every bit has exactly three flops"
} else {
  puts $handle "verdict passed"
}
close $handle
