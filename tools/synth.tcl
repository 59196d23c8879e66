lassign $argv out_dir top sdc threads libs
set lists [lrange $argv 5 end]

set sources {}
set includes {}
set defines {}

proc read_list {path} {
  global sources includes defines
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$|#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_list [lindex $words $index]
    } elseif {[string match +incdir+* $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: option '$word' in $path is not understood"
    } else {
      lappend sources $word
    }
  }
}

foreach list $lists {
  read_list $list
}

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

# the cells that the ASAP7 platform keeps out of layout
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
foreach define $defines {
  lappend options -define $define
}
read_rtl {*}$options {*}$sources
set_reset_inputs rst_n
set_design_rules -same_polarity
link_design $top
read_sdc $sdc
# stage files guide the equivalence check through the rewrites
synthesize -stages $out_dir/stages

write_netlist $out_dir/$top.v

set slack [worst_slack -max]
set tns [total_negative_slack -max]
set handle [open $out_dir/timing.txt w]
puts $handle "worst_slack_ps $slack"
puts $handle "tns_ps $tns"
close $handle
report_checks -path_count 5
report_cell_usage
report_design_area
