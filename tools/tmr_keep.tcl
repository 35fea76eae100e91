# Keeps the three copies of every tsk_tmr_reg apart, for synth.tcl and as an SDC file

# The copies of a tsk_tmr_reg are the bits of its array copy_q[0..2], named copy_q[c][bit], or
# copy_q[c] at a width of 1. Only this module declares copy_q as an array.
proc tmr_copy_bit {name} {
  if {![regexp {^(.+)\.copy_q\[([0-2])\](?:\[([0-9]+)\])?(?:\$.*)?$} $name -> instance copy bit]} {
    return {}
  }
  if {$bit eq ""} {
    set bit 0
  }
  return [list $instance $copy $bit]
}

# tmr_bits holds the bits of each instance by name, since objects do not outlast synthesis
set tmr_copies {}
set tmr_bits [dict create]
foreach register [get_cells -quiet {*.copy_q[*}] {
  set fields [tmr_copy_bit [get_full_name $register]]
  if {$fields ne {}} {
    lappend tmr_copies $register
    dict set tmr_bits [lindex $fields 0] [lindex $fields 2] 1
  }
}

# Equal registers under dont_touch each get gates of their own back to the next kept wire, so
# the net that all three copies load is kept too, and the vote and the data before it stay
# shared.
set tmr_loads {}
foreach instance [dict keys $tmr_bits] {
  lappend tmr_loads {*}[get_nets -quiet "$instance.next\[*\]"]
  lappend tmr_loads {*}[get_nets -quiet "$instance.next"]
}

puts "tmr_keep: [dict size $tmr_bits] instances, [llength $tmr_copies] copy bits,\
  [llength $tmr_loads] load nets kept"
if {[llength $tmr_copies] > 0} {
  set_dont_touch [concat $tmr_copies $tmr_loads]
}
