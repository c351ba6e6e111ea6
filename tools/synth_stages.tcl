set stage_dir [lindex $argv 0]
set argv [lrange $argv 1 end]

# the synthesis of synth.tcl, also writing the inner stages that guide the equivalence checker
rename synthesize synthesize_plain
proc synthesize {args} {
  global stage_dir
  synthesize_plain {*}$args -stages $stage_dir
}

source [file join [file dirname [info script]] synth.tcl]
