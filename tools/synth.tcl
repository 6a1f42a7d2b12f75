# Synthesis of one design unit with reports

# Collect the name=value words of the command line
set opts [dict create top {} list {} out {} sdc {} threads 1 stages {}]
foreach key {lib dont_use define param} {
  dict set opts $key {}
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: cannot read argument '$word'"
  }
  switch -- $key {
    top - list - out - sdc - threads - stages {
      dict set opts $key $value
    }
    lib - dont_use - define - param {
      dict lappend opts $key $value
    }
    default {
      error "synth.tcl: unknown argument '$key'"
    }
  }
}
foreach key {top list out sdc lib} {
  if {[dict get $opts $key] eq {}} {
    error "synth.tcl: argument '$key' is missing"
  }
}
set top [dict get $opts top]
set out [dict get $opts out]
file mkdir $out

# Read a file list, with paths taken from the list's own folder
proc read_file_list {list_file} {
  set base [file dirname [file normalize $list_file]]
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  set files {}
  set includes {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
        foreach dir [split [string trimright $dirs +] +] {
          lappend includes [file join $base $dir]
        }
      } elseif {[string index $word 0] in {- +}} {
        error "synth.tcl: unsupported word '$word' in $list_file"
      } else {
        lappend files [file join $base $word]
      }
    }
  }
  if {[llength $files] == 0} {
    error "synth.tcl: no source in $list_file"
  }
  return [list $files $includes]
}

# Read the libraries in the order given
# The first library sets the time unit, so macros whose Liberty files use other
# units must come last.
puts "synth: reading [llength [dict get $opts lib]] libraries"
foreach lib [dict get $opts lib] {
  read_liberty $lib
}
foreach pattern [dict get $opts dont_use] {
  set_dont_use $pattern
}

# Read the sources
lassign [read_file_list [dict get $opts list]] files includes
set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach name [dict get $opts define] {
  lappend read_args -define $name
}
foreach assignment [dict get $opts param] {
  lappend read_args -parameter $assignment
}
puts "synth: reading [llength $files] sources for $top"
read_rtl {*}$read_args $files

# Keep every register in its own polarity, so that equivalence checks pair them
set_design_rules -same_polarity
set_thread_count [dict get $opts threads]

# Constrain and synthesize
read_sdc [dict get $opts sdc]
puts "synth: synthesizing $top"
if {[dict get $opts stages] eq {}} {
  synthesize
} else {
  # Keep the inner stages as hints for the equivalence checker
  synthesize -stages [dict get $opts stages]
}

# Write the reports
puts "synth: writing reports to $out"
report_results > $out/results.rpt
report_worst_slack > $out/worst_slack.rpt
report_checks -path_count 10 -format end > $out/paths.rpt
report_checks > $out/worst_path.rpt
report_estimate -path_count 10 > $out/estimate.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
report_check_types -violators > $out/check_types.rpt

# Write the netlist
write_netlist $out/$top.v
puts "synth: netlist $out/$top.v"
