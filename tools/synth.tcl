lassign $argv top file_list out_dir sdc_file threads dont_use
set libraries [lrange $argv 6 end]

# sources and include folders of a file list, nested lists included
proc read_file_list {path sources_name includes_name} {
  upvar $sources_name sources $includes_name includes
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word in {-f -F}} {
      incr index
      read_file_list [lindex $words $index] sources includes
    } elseif {[string match +incdir+* $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {$word eq "-I"} {
      incr index
      lappend includes [lindex $words $index]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "$path: option $word is not handled here"
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
read_file_list $file_list sources includes
set include_options {}
foreach folder [lsort -unique $includes] {
  lappend include_options -include $folder
}

set_thread_count $threads
set_design_rules -same_polarity
# standard cells first, because the first library sets the time unit
read_liberty -dont_use $dont_use {*}$libraries
read_rtl -top $top {*}$include_options {*}$sources
read_sdc $sdc_file
# Signals that reach 16 or more data pins of registers and macros get their buffer trees here. By
# default such trees are left to layout, and an address register that drives the 33 stagger macros
# through one inverter then failed the ideal-clock check by 14 ps.
set_layout_estimate -figures {pin_trees 16}
# speed goal: the default balanced goal sizes to the layout estimate and leaves ripple adders
# that miss the ideal-clock check
synthesize -goal speed
write_netlist $out_dir/$top.v

report_results
report_checks -path_count 10 -format end
report_checks -path_count 3
report_memories
report_cell_usage
