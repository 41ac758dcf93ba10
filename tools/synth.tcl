# gatesyn script of the synth step, run by tools/synth.sh. The settings come
# in the environment (SYN_*), and every result goes to $SYN_OUT.

proc setting {name} {
  global env
  if {![info exists env($name)] || [string trim $env($name)] eq ""} {
    error "synthesis setting $name is empty"
  }
  return [string trim $env($name)]
}

proc write_text {file text} {
  set channel [open $file w]
  puts -nonewline $channel $text
  close $channel
}

proc read_text {file} {
  set channel [open $file]
  set text [read $channel]
  close $channel
  return $text
}

# Files of a .f list, with nested lists (-f from here, -F from the list's
# folder). Anything else in a list is refused, so that a define or include
# folder is not lost without a word.
proc list_files {list_file {base {}}} {
  set files {}
  set words {}
  foreach line [split [read_text $list_file] "\n"] {
    regsub {(#|//).*} $line {} line
    lappend words {*}$line
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend files {*}[list_files [file join $base [lindex $words $index]]]
    } elseif {$word eq "-F"} {
      incr index
      set nested [file join $base [lindex $words $index]]
      lappend files {*}[list_files $nested [file dirname $nested]]
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      error "$list_file: option $word is not understood by the synthesis script"
    } else {
      lappend files [file join $base $word]
    }
  }
  return $files
}

# Unit of a pin or cell: its instance path down to the first unit instance
# (u_*) below ptr_top, or ptr_top itself
proc unit_of {name} {
  set path [lindex [split $name /] 0]
  set parts [split $path .]
  set unit {}
  foreach part [lrange $parts 0 end-1] {
    lappend unit $part
    if {[string match u_* $part]} {
      return [join $unit .]
    }
  }
  return ptr_top
}

# Register bits without the cell tag and pin, macro pins as they are
proc short_name {name} {
  regsub {\$_[A-Z0-9_]+_/[A-Z]+$} $name {} name
  return $name
}

proc verdict {slack} {
  if {$slack < 0} {
    return VIOLATED
  }
  return met
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
set build [setting SYN_BUILD]

# Libraries, standard cells first for the time unit
foreach lib [concat [setting SYN_CELL_LIBS] [setting SYN_MACRO_LIBS]] {
  read_liberty $lib
}
set_dont_use [setting SYN_DONT_USE]
foreach lef [setting SYN_LEFS] {
  read_lef $lef
}
flow_source [setting SYN_WIRE_RC]
set_tie_cells -high [setting SYN_TIE_HIGH] -low [setting SYN_TIE_LOW]
set_thread_count [setting SYN_THREADS]

# Registers keep the polarity of the RTL, so that the equivalence check can
# pair them by name
set_design_rules -same_polarity

# Design. The SRAM macros have no source here and link to their Liberty cells.
# SYN_BOXES names units that stay black boxes, for a proof of the logic
# around them.
set sources {}
foreach list_file [setting SYN_LISTS] {
  lappend sources {*}[list_files $list_file]
}
set box_options {}
if {[info exists env(SYN_BOXES)]} {
  foreach box $env(SYN_BOXES) {
    lappend box_options -blackbox $box
  }
}
read_rtl -top $top {*}$box_options {*}$sources
read_sdc [setting SYN_SDC]

# Synthesis builds for a share of the period, which its estimate counts in
# the time at which each path is needed
set aim [setting SYN_AIM]
set_layout_estimate -figures [list aim $aim]

# The inner stages are kept as hints for the equivalence check
synthesize -effort [setting SYN_EFFORT] -stages $out/stages

# Netlist and reports
set endpoint_limit 100000
write_netlist $out/$top.v
report_results > $out/results.rpt
report_checks -path_count 10 > $out/timing.rpt
report_checks -path_count $endpoint_limit -format end > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_check_types > $out/design_rules.rpt
report_memories > $out/memories.rpt

# Macros by kind
set macro_count 0
set macro_area 0.0
array set macro_kinds {}
foreach cell [get_cells -filter {is_macro == true} *] {
  set kind [get_property $cell ref_name]
  set area [get_property $cell area]
  # A unit kept as a black box has no Liberty cell and no area
  if {$area eq ""} {
    continue
  }
  if {![info exists macro_kinds($kind)]} {
    set macro_kinds($kind) 0
  }
  incr macro_kinds($kind)
  incr macro_count
  set macro_area [expr {$macro_area + $area}]
}
set macro_lines {}
foreach kind [lsort [array names macro_kinds]] {
  lappend macro_lines [format "%-24s %6d" $kind $macro_kinds($kind)]
}
lappend macro_lines [format "%-24s %6d" total $macro_count]
write_text $out/macros.rpt "[join $macro_lines \n]\n"

# Summary figures
set results [read_text $out/results.rpt]
if {![regexp -line {^cells (\d+)$} $results -> cell_count]
    || ![regexp -line {^registers (\d+)$} $results -> register_count]
    || ![regexp -line {^area (\S+)$} $results -> area]} {
  error "report_results gave no cell count or area"
}
set worst [worst_slack -max]
if {$worst >= 1e29} {
  error "no path of $top is timed"
}
# The ports' virtual clock runs at the period of the clock itself
set periods {}
foreach clock [get_clocks *] {
  lappend periods [get_property $clock period]
}
set periods [lsort -unique -real $periods]
if {[llength $periods] != 1} {
  error "expected one clock period, found [llength $periods]"
}
set period [lindex $periods 0]

set paths {}
foreach line [split [read_text $out/endpoints.rpt] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    lappend paths [list $start $end $slack]
  }
}
if {[llength $paths] == 0} {
  error "report_checks listed no endpoint"
}

# The top's section of the estimate times the whole design. Modules that are
# built apart follow with their own budgets at their ports.
set estimate_slack {}
set estimate_path {}
set in_top 0
foreach line [split [read_text $out/estimate.rpt] "\n"] {
  if {[regexp {^Module (\S+):} $line -> module]} {
    set in_top [expr {$module eq $top}]
  }
  if {$in_top && [regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> start end slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
      set estimate_path [list $start $end]
    }
  }
}
if {$estimate_slack eq ""} {
  error "report_estimate gave no path of $top"
}
# The estimate's paths are needed by the aim. Against the clock itself each
# has the rest of the period more.
set aim_slack $estimate_slack
set estimate_slack [expr {$aim_slack + (1.0 - $aim) * $period}]

set lines {}
lappend lines "synthesis of $top, build $build, slow corner (SS, RVT)"
lappend lines ""
lappend lines [format "%-22s %d" cells $cell_count]
lappend lines [format "%-22s %d" "  of them registers" $register_count]
lappend lines [format "%-22s %d" "  of them macros" $macro_count]
lappend lines [format "%-22s %.1f um2" area $area]
lappend lines [format "%-22s %.1f um2" "  of it macros" $macro_area]
lappend lines [format "%-22s %.0f ps" "clock period" $period]
lappend lines ""
lappend lines [format "worst setup slack, layout estimate:     %8.1f ps (%s)" $estimate_slack \
  [verdict $estimate_slack]]
lappend lines [format "  against the aim of %.0f %% of the period: %8.1f ps" [expr {$aim * 100}] \
  $aim_slack]
lappend lines "  from [short_name [lindex $estimate_path 0]]"
lappend lines "  to   [short_name [lindex $estimate_path 1]]"
set first [lindex $paths 0]
lappend lines [format "worst setup slack, netlist as written: %8.1f ps (%s)" $worst [verdict $worst]]
lappend lines "  from [short_name [lindex $first 0]]"
lappend lines "  to   [short_name [lindex $first 1]]"
lappend lines ""
lappend lines "The layout estimate adds the buffer trees that layout builds, the clock"
lappend lines "tree and placed wires. The netlist as written is timed with an ideal clock,"
lappend lines "wires by fan-out and no buffering, so its wide nets are slow. The"
lappend lines "endpoints below are timed that way."
lappend lines ""
lappend lines "ten worst endpoints"
lappend lines [format "%10s  %-18s %-18s %s" "slack" "start unit" "end unit" "start -> end"]
foreach path [lrange $paths 0 9] {
  lassign $path start end slack
  lappend lines [format "%10.1f  %-18s %-18s %s -> %s" $slack [unit_of $start] [unit_of $end] \
    [short_name $start] [short_name $end]]
}

# Worst endpoint of each unit, among the endpoints listed
array set unit_worst {}
foreach path $paths {
  lassign $path start end slack
  set unit [unit_of $end]
  if {![info exists unit_worst($unit)]} {
    set unit_worst($unit) [list $slack $start $end]
  }
}
lappend lines ""
if {[llength $paths] < $endpoint_limit} {
  lappend lines "worst endpoint of each unit"
} else {
  lappend lines "worst endpoint of each unit, among the $endpoint_limit worst endpoints"
}
set unit_rows {}
foreach unit [array names unit_worst] {
  lappend unit_rows [list $unit {*}$unit_worst($unit)]
}
foreach row [lsort -real -index 1 $unit_rows] {
  lassign $row unit slack start end
  lappend lines [format "%10.1f  %-18s %s -> %s" $slack $unit [short_name $start] \
    [short_name $end]]
}
write_text $out/summary.txt "[join $lines \n]\n"
