# Unit synthesis for the equivalence check, with the settings of synth.tcl

# The stages guide the checker and leave the netlist as it is
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain {*}$args -stages $::env(SIGNOFF_STAGES)
}

source [file join [file dirname [info script]] synth.tcl]
