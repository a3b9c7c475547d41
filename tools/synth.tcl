# gatesyn script for make synth; the Makefile passes its settings in the environment

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $default
}

# file list as it stands, with +incdir+ and nested -f
proc read_file_list {path includes_name files_name} {
  upvar $includes_name includes
  upvar $files_name files
  set handle [open $path]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {[string match +incdir+* $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} {
            lappend includes $dir
          }
        }
      } elseif {$word eq "-f"} {
        incr i
        read_file_list [lindex $words $i] includes files
      } elseif {[string match -* $word] || [string match +* $word]} {
        error "synth.tcl: $path: cannot read '$word'"
      } else {
        lappend files $word
      }
    }
  }
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILE_LIST]
set sdc [setting SYNTH_SDC]
set out [setting SYNTH_OUT]
set libs [setting SYNTH_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS " "]
set params [setting SYNTH_PARAMS " "]
set defines [setting SYNTH_DEFINES " "]
set dont_use [setting SYNTH_DONT_USE " "]
set threads [setting SYNTH_THREADS 2]
set effort [setting SYNTH_EFFORT medium]
set path_count [setting SYNTH_PATH_COUNT 20]
set stages [setting SYNTH_STAGES " "]

file mkdir $out
set_thread_count $threads

# libraries, macros last since the first sets the time unit
read_liberty [concat $libs $macro_libs]
if {[llength $dont_use]} {
  set_dont_use $dont_use
}

# sources
set includes {}
set files {}
read_file_list $file_list includes files
set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
foreach define $defines {
  lappend options -define $define
}
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options {*}$files

set_design_rules -same_polarity
set_memory_limit 4096

# the pre-placement form of the constraints
set ::env(SDC_BEFORE_PLACEMENT) 1
read_sdc $sdc

# the stage files guide the equivalence proof of the layout
set synth_options [list -effort $effort]
if {[string trim $stages] ne ""} {
  lappend synth_options -stages $stages
}
synthesize {*}$synth_options

# reports
report_results > $out/results.rpt
report_memories > $out/memories.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_wns -max > $out/wns.rpt
report_tns -max > $out/tns.rpt
report_checks -path_count $path_count -format end > $out/endpoints.rpt
report_checks -path_count $path_count > $out/paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
write_netlist $out/$top.v

# summary for the report check, one figure a line
set estimate_slack ""
set handle [open $out/estimate.rpt]
foreach line [split [read $handle] "\n"] {
  if {[regexp {slack (-?[0-9.]+)$} $line -> slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
    }
  }
}
close $handle

set handle [open $out/cells.rpt]
set cell_text [read $handle]
close $handle

set summary [open $out/summary.txt w]
set handle [open $out/results.rpt]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> key value]} {
    puts $summary "$key $value"
  }
}
close $handle
foreach lib $macro_libs {
  set macro [file rootname [file tail $lib]]
  set count 0
  regexp -line "^\\s*(\\d+)\\s+\\S+\\s+$macro\\s*\$" $cell_text -> count
  puts $summary "macro $macro $count"
}
puts $summary "setup_wns [worst_slack -max]"
puts $summary "setup_tns [total_negative_slack -max]"
if {$estimate_slack ne ""} {
  puts $summary "estimate_slack $estimate_slack"
}
close $summary
