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

# The period of every clock that STA sees, in time units (ps), for the check
# against the specification's clock. A design without a clock gets the line
# "clock none".
set clock_count 0
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  if {[regexp {\s} $name]} {
    error "signoff: clock name '$name' has white space"
  }
  puts $signoff "clock $name period [format %.4f [get_property $clock period]]"
  incr clock_count
}
if {!$clock_count} {
  puts $signoff "clock none"
}

# Note the port delays of a constraints file written by write_sdc: run it in a
# safe interpreter in which set_input_delay and set_output_delay only note,
# per port, the edges (rise, fall) and limits (min, max) that a delay with a
# clock gives, every object query returns the names it is given, and any
# other command does nothing. A line without -min and -max gives both, one
# without -rise and -fall both edges, as in SDC. A delay without -clock times
# no path and is not counted. Returns a dict of input,PORT,EDGE,LIMIT and
# output,PORT,EDGE,LIMIT keys.
proc signoff_sdc_port_delays {sdc_file} {
  set handle [open $sdc_file r]
  set text [read $handle]
  close $handle
  set child [interp create -safe]
  $child eval {
    set noted [dict create]
    proc unknown {args} {
      return ""
    }
    proc signoff_names {command words} {
      set names {}
      foreach word $words {
        if {$word eq "-quiet"} {
          continue
        }
        if {[string match -* $word]} {
          if {$command eq "get_ports"} {
            error "signoff: get_ports $word in the written constraints"
          }
          continue
        }
        foreach name $word {
          lappend names $name
        }
      }
      return $names
    }
    foreach command {get_ports get_pins get_clocks get_cells get_nets} {
      proc $command {args} "return \[signoff_names $command \$args\]"
    }
    proc signoff_delay {kind words} {
      global noted
      set edges {}
      set limits {}
      set clock ""
      set positional {}
      for {set i 0} {$i < [llength $words]} {incr i} {
        set word [lindex $words $i]
        switch -exact -- $word {
          -clock {
            incr i
            set clock [lindex $words $i]
          }
          -reference_pin {
            incr i
          }
          -rise - -fall {
            lappend edges [string range $word 1 end]
          }
          -min - -max {
            lappend limits [string range $word 1 end]
          }
          -add_delay - -clock_fall - -level_sensitive - -network_latency_included -
          -source_latency_included {
          }
          default {
            if {[string match -* $word] && ![string is double -strict $word]} {
              error "signoff: set_${kind}_delay $word in the written constraints"
            }
            lappend positional $word
          }
        }
      }
      if {[llength $positional] != 2} {
        error "signoff: cannot read set_${kind}_delay $words"
      }
      if {$clock eq ""} {
        return
      }
      if {![llength $edges]} {
        set edges {rise fall}
      }
      if {![llength $limits]} {
        set limits {min max}
      }
      foreach port [concat {*}[lindex $positional 1]] {
        foreach edge $edges {
          foreach limit $limits {
            dict set noted $kind,$port,$edge,$limit 1
          }
        }
      }
    }
    proc set_input_delay {args} {
      signoff_delay input $args
    }
    proc set_output_delay {args} {
      signoff_delay output $args
    }
  }
  $child eval $text
  set noted [$child eval {set noted}]
  interp delete $child
  return $noted
}

# Require a minimum and a maximum delay, on both edges, at every port other
# than a clock's, in the constraints that this report used. They are written
# out as STA holds them, beside this report, and read back.
set sdc_file $::env(REPORTS_DIR)/6_signoff.sdc
write_sdc $sdc_file
set noted [signoff_sdc_port_delays $sdc_file]
set checked [dict create]
set without_min {}
set without_max {}
foreach {kind ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    dict set checked $name 1
    foreach limit {min max} {
      if {![dict exists $noted $kind,$name,rise,$limit]
          || ![dict exists $noted $kind,$name,fall,$limit]} {
        lappend without_$limit $name
      }
    }
  }
}
puts $signoff "delay_ports [dict size $checked]"
foreach limit {min max} {
  set ports [lsort -unique [set without_$limit]]
  puts $signoff "ports_without_${limit}_delay [expr {[llength $ports] ? [join $ports] : "none"}]"
}

# Clock sinks: every register clock pin, and every clock pin of a macro (the
# register files among them), by Liberty's clock attribute. Returns a dict of
# pin name to its kind, register or macro, and the pin.
proc signoff_clock_sinks {} {
  set sinks [dict create]
  foreach pin [all_registers -clock_pins] {
    dict set sinks [get_full_name $pin] [list register $pin]
  }
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    foreach pin [get_pins -of_objects [sta::find_instance [$inst getName]]] {
      set port [get_property $pin liberty_port]
      if {$port eq "" || [get_property $pin direction] ne "input" || ![get_property $port is_clock]} {
        continue
      }
      if {![dict exists $sinks [get_full_name $pin]]} {
        dict set sinks [get_full_name $pin] [list macro $pin]
      }
    }
  }
  return $sinks
}

# Earliest early and latest late latency of one clock over its sinks at one
# corner, from the arrival of the clock edge that triggers each sink: the
# source edge that all_registers gives for a register, and for a macro pin the
# edge that reaches it rising (the register files' checks and outputs are on
# their clocks' rising edge). The latency is the arrival less the edge's time
# in the clock's waveform, so source and network latency both count. Returns
# the sinks that the clock reaches, and the two latencies.
proc signoff_clock_latency {clock sinks corner} {
  set name [get_full_name $clock]
  set scale [expr {[get_property $clock period] / [$clock period]}]
  lassign [$clock waveform] rise_time fall_time
  set edge_time [dict create ^ [expr {$rise_time * $scale}] v [expr {$fall_time * $scale}]]
  set triggered [dict create]
  foreach {edge option} {^ -rise_clock v -fall_clock} {
    foreach pin [all_registers $option $clock -clock_pins] {
      dict lappend triggered [get_full_name $pin] $edge
    }
  }
  set reached {}
  set early ""
  set late ""
  dict for {pin sink} $sinks {
    lassign $sink kind object
    sta::redirect_string_begin
    report_arrival -scene $corner -digits 4 $object
    set text [sta::redirect_string_end]
    set arrivals {}
    foreach line [split $text \n] {
      if {[regexp {^\((\S+) (\^|v)\) r (\S+):(\S+) f (\S+):(\S+)$} [string trim $line] -> \
             clock_name edge rise_min rise_max fall_min fall_max]} {
        if {$clock_name eq $name} {
          lappend arrivals [list $edge $rise_min $rise_max $fall_min $fall_max]
        }
      } elseif {[string trim $line] ne ""} {
        error "signoff: cannot read '$line' of report_arrival at $pin"
      }
    }
    set pin_early ""
    set pin_late ""
    foreach arrival $arrivals {
      lassign $arrival edge rise_min rise_max fall_min fall_max
      if {$kind eq "register"} {
        if {![dict exists $triggered $pin] || $edge ni [dict get $triggered $pin]} {
          continue
        }
        set pairs [list $rise_min $rise_max $fall_min $fall_max]
      } else {
        set pairs [list $rise_min $rise_max]
      }
      foreach {min max} $pairs {
        if {$min eq "---" || $max eq "---"} {
          continue
        }
        set min [expr {$min - [dict get $edge_time $edge]}]
        set max [expr {$max - [dict get $edge_time $edge]}]
        if {$pin_early eq "" || $min < $pin_early} {
          set pin_early $min
        }
        if {$pin_late eq "" || $max > $pin_late} {
          set pin_late $max
        }
      }
    }
    if {$pin_early eq ""} {
      continue
    }
    lappend reached $pin
    if {$early eq "" || $pin_early < $early} {
      set early $pin_early
    }
    if {$late eq "" || $pin_late > $late} {
      set late $pin_late
    }
  }
  return [list $reached $early $late]
}

# The clock tree's latency over every sink at each corner, with the
# extracted parasitics, and its skew, the latest late less the earliest early
# latency. A clock that reaches no sink, a virtual one, gets none. The sinks
# that no clock reaches at a corner are written after the trees, so that a
# register or macro pin left out of the skew cannot go unseen.
set sinks [signoff_clock_sinks]
foreach corner $::env(CORNERS) {
  set reached_at_corner [dict create]
  foreach clock [all_clocks] {
    lassign [signoff_clock_latency $clock $sinks $corner] reached early late
    foreach pin $reached {
      dict set reached_at_corner $pin 1
    }
    if {[llength $reached]} {
      set figures [format "min_latency %.2f max_latency %.2f skew %.2f" \
                     $early $late [expr {$late - $early}]]
    } else {
      set figures "min_latency none max_latency none skew none"
    }
    puts $signoff "clock_tree [get_full_name $clock] corner $corner sinks [llength $reached] $figures"
  }
  set unreached {}
  foreach pin [dict keys $sinks] {
    if {![dict exists $reached_at_corner $pin]} {
      lappend unreached $pin
    }
  }
  puts $signoff "clock_sinks corner $corner total [dict size $sinks] unreached [llength $unreached]\
    [expr {[llength $unreached] ? [join [lrange [lsort $unreached] 0 9]] : "none"}]"
}
close $signoff
puts "signoff: figures in $signoff_file"
