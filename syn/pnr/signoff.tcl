# Sections of 6_signoff.rpt, each opened by a line "== NAME", which check_metrics.py reads.
set ::signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $::signoff_file w]

proc signoff_section {name} {
  set handle [open $::signoff_file a]
  puts $handle "== $name"
  close $handle
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $signoff "== routing"
puts $signoff "signal nets $signal_nets"
puts $signoff "unrouted nets $unrouted_nets"
# The flow's own check also fails on a net whose wire is left open.
puts $signoff "failed routing checks [expr {[design_is_routed] ? 0 : 1}]"

# CELLS AND MACROS
# Fillers and taps are left out of the cell count.
set std_cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && [$master getType] ni {CORE_SPACER CORE_WELLTAP}} {
    incr std_cells
  }
}
puts $signoff "== cells"
puts $signoff "standard cells $std_cells"
puts $signoff "macros $macros"
close $signoff

# AREA
signoff_section area
report_design_area >> $::signoff_file

# SLACK PER CORNER
# The first timing update prints library warnings, so it runs here, before output goes to the file.
report_worst_slack -max
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    signoff_section "$check $corner"
    report_checks -path_delay $delay -corner $corner -format slack_only >> $::signoff_file
  }
}
