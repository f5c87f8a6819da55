set sdc_files [lassign $argv top list out_dir]
file mkdir $out_dir

# FILE LIST
proc read_list {path files_var incdirs_var} {
  upvar $files_var files
  upvar $incdirs_var incdirs
  set base [file dirname [file normalize $path]]
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {(//|#).*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [split [string range $line 8 end] "+"] {
        if {$dir ne ""} {
          lappend incdirs [file join $base $dir]
        }
      }
    } elseif {[string match "-F *" $line]} {
      read_list [file join $base [string trim [string range $line 3 end]]] files incdirs
    } else {
      lappend files [file join $base $line]
    }
  }
  close $handle
}

set files {}
set incdirs {}
read_list $list files incdirs

# LIBRARIES
# SYNTH_LIBS holds the macro libraries last, because the first library sets the time unit.
foreach lib $::env(SYNTH_LIBS) {
  read_liberty -dont_use $::env(SYNTH_DONT_USE) $lib
}

# DESIGN
set read_args [list -top $top]
foreach dir $incdirs {
  lappend read_args -include $dir
}
# A reduced build is the same top with some parameters given as NAME=VALUE words.
foreach param $::env(SYNTH_PARAMS) {
  lappend read_args -parameter $param
}
set_thread_count $::env(SYNTH_THREADS)
set_design_rules -same_polarity
set_tie_cells -high $::env(SYNTH_TIE_HIGH) -low $::env(SYNTH_TIE_LOW)
set_port_buffer [lindex $::env(SYNTH_PORT_BUFFER) 0]
read_rtl {*}$read_args {*}$files
link_design $top
foreach sdc $sdc_files {
  read_sdc $sdc
}

# BUILD
# A signal that four or more data pins of registers and macros read gets its buffer tree here,
# not in the layout, so that the netlist is timed with it.
set_layout_estimate -figures {pin_trees 4}
synthesize -stages [file join $out_dir stages]
write_netlist [file join $out_dir $top.v]

# REPORTS
report_design_area
report_cell_usage
report_memories
report_worst_slack -max
report_worst_slack -min
report_tns -max
report_checks -path_delay max -path_count 10
report_checks -path_delay max -path_count 5000 -slack_max 0 -format end
report_checks -path_delay min -path_count 5

# VERDICT
# Negative setup slack fails the run, so that a missed clock never reads as a finished synthesis.
if {[worst_slack -max] < 0} {
  puts "synthesis: setup slack [worst_slack -max] ps is negative"
  exit 1
}
