# Sign-off figures per corner

# Runs after the final extraction, and writes the figures that the layout
# report check reads, one per line, to 6_signoff.rpt.
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

# Find the worst slack of one check at one corner in each path group. The
# group asynchronous holds the recovery and removal checks.
proc signoff_group_slacks {path_delay corner} {
  sta::redirect_string_begin
  report_checks -path_delay $path_delay -corner $corner -group_path_count 1 -format end -digits 2
  set text [sta::redirect_string_end]
  set worst [dict create]
  set group ""
  foreach line [split $text \n] {
    if {[regexp {^(max|min)_delay/(setup|hold) group (\S+)} $line -> - - group]} {
      continue
    }
    if {[regexp {\s(-?[0-9]+\.[0-9]+)\s+\((MET|VIOLATED)\)\s*$} $line -> slack]} {
      if {$group eq ""} {
        error "signoff: $path_delay path outside a path group at corner $corner:\n$text"
      }
      if {![dict exists $worst $group] || $slack < [dict get $worst $group]} {
        dict set worst $group $slack
      }
    }
  }
  return $worst
}

# Take the worst slack over the clock groups, and that of the asynchronous group
proc signoff_split_slacks {slacks path_delay corner} {
  set clocked ""
  dict for {group slack} $slacks {
    if {$group ne "asynchronous" && ($clocked eq "" || $slack < $clocked)} {
      set clocked $slack
    }
  }
  if {$clocked eq ""} {
    error "signoff: no $path_delay path of a clock group at corner $corner"
  }
  set async none
  if {[dict exists $slacks asynchronous]} {
    set async [dict get $slacks asynchronous]
  }
  return [list $clocked $async]
}

# Find the worst recovery or removal slack from one reset port at one corner
proc signoff_reset_slack {port check corner} {
  set path_delay [dict get {recovery max removal min} $check]
  sta::redirect_string_begin
  report_checks -from [get_ports $port] -path_delay $path_delay -corner $corner \
    -group_path_count 1 -digits 2
  set text [sta::redirect_string_end]
  set worst ""
  foreach path [lrange [split [string map [list Startpoint: \x01] $text] \x01] 1 end] {
    if {![string match "*($check check against*" $path]} {
      continue
    }
    if {![regexp {(-?[0-9]+\.[0-9]+)\s+slack \((MET|VIOLATED)\)} $path -> slack]} {
      error "signoff: cannot read the slack of a $check path from $port:\n$path"
    }
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    error "signoff: no $check path from $port at corner $corner:\n$text"
  }
  return $worst
}

# Capture the total negative slack of one check over both corners
proc signoff_total {check} {
  sta::redirect_string_begin
  report_tns $check -digits 2
  set text [sta::redirect_string_end]
  if {![regexp {(-?[0-9]+\.[0-9]+)\s*$} [string trim $text] -> total]} {
    error "signoff: cannot read '$text' of report_tns $check"
  }
  return $total
}

foreach corner $::env(CORNERS) {
  lassign [signoff_split_slacks [signoff_group_slacks max $corner] max $corner] setup recovery
  lassign [signoff_split_slacks [signoff_group_slacks min $corner] min $corner] hold removal
  puts $signoff "corner $corner setup_ws $setup hold_ws $hold recovery_ws $recovery removal_ws $removal"
}

# Require recovery and removal paths from every reset port that the design
# times, at every corner
set reset_ports {}
if {[info exists ::env(TIMED_RESET_PORTS)]} {
  set reset_ports $::env(TIMED_RESET_PORTS)
}
puts $signoff "timed_reset_ports [expr {[llength $reset_ports] ? [join $reset_ports] : "none"}]"
foreach port $reset_ports {
  foreach corner $::env(CORNERS) {
    set recovery [signoff_reset_slack $port recovery $corner]
    set removal [signoff_reset_slack $port removal $corner]
    puts $signoff "reset $port corner $corner recovery_ws $recovery removal_ws $removal"
  }
}
puts $signoff "setup_tns [signoff_total -max]"
puts $signoff "hold_tns [signoff_total -min]"

# Count signal nets with two or more pins and no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted_nets"
close $signoff
puts "signoff: figures in $signoff_file"
