# Synthesis of one top with gatesyn

# Parse the words
set config [dict create lefs {} rc {} reset {} keep {} params {} dont_use {} tie_high {} tie_low {} threads 1 \
  effort medium stages {}]
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected NAME=VALUE, got '$word'"
  }
  dict set config [string range $word 0 [expr {$split - 1}]] [string range $word [expr {$split + 1}] end]
}
foreach key {top list sdc out libs} {
  if {![dict exists $config $key] || [dict get $config $key] eq ""} {
    error "synth.tcl: $key= is required"
  }
}
set top [dict get $config top]
set out [dict get $config out]
file mkdir $out

# Expand each file list, whose paths count from its own folder
proc read_file_list {list_file} {
  set folder [file dirname $list_file]
  set channel [open $list_file r]
  set files {}
  foreach line [split [read $channel] \n] {
    set line [string trim [regsub {(//|#).*$} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[string match {[-+]*} $line]} {
      error "synth.tcl: option '$line' in $list_file is not supported"
    }
    lappend files [file join $folder $line]
  }
  close $channel
  return $files
}
set sources {}
foreach list_file [dict get $config list] {
  lappend sources {*}[read_file_list $list_file]
}

# Load the cells
puts "synth: $top, [llength $sources] sources, [llength [dict get $config libs]] libraries"
set_thread_count [dict get $config threads]
read_liberty {*}[dict get $config libs]
if {[llength [dict get $config lefs]] > 0} {
  read_lef {*}[dict get $config lefs]
}
if {[dict get $config rc] ne ""} {
  flow_source [dict get $config rc]
}
if {[llength [dict get $config dont_use]] > 0} {
  set_dont_use [dict get $config dont_use]
}
if {[llength [dict get $config tie_high]] == 2 && [llength [dict get $config tie_low]] == 2} {
  set_tie_cells -high [dict get $config tie_high] -low [dict get $config tie_low]
}

if {[dict get $config reset] ne ""} {
  set_reset_inputs [dict get $config reset]
}

# Build each kept module once, with its own ports, as it will be laid out
foreach module [dict get $config keep] {
  set_keep_hierarchy -ports $module
}

# Keep register polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity

# Read the design
set read_options [list -top $top -ignore_assertions]
foreach param [dict get $config params] {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options $sources
read_sdc [dict get $config sdc]

# Build, and keep the inner stages for the equivalence check when asked
set synth_options [list -effort [dict get $config effort]]
if {[dict get $config stages] ne ""} {
  file delete -force [dict get $config stages]
  lappend synth_options -stages [dict get $config stages]
}
synthesize {*}$synth_options

# Write the netlist and the reports
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 -format end > $out/endpoints.txt
report_checks -path_count 5 > $out/paths.txt
set register_starts [all_registers -clock_pins]
set register_ends [all_registers -data_pins]
report_checks -path_count 20 -format end -from $register_starts -to $register_ends \
  > $out/internal_endpoints.txt
report_checks -from $register_starts -to $register_ends > $out/internal.txt
report_results
puts "synth: netlist and reports in $out"
