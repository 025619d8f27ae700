# =============================================================================
# pnr_report.tcl : Layout and placement figures and sign-off checks
# =============================================================================

source [file join [file dirname [info script]] unit_groups.tcl]

set mode    $::env(REPORT_MODE)
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set logs    $::env(LOG_DIR)
set corners {WC BC}

set failures {}

# Timing groups on output pins of some ASAP7 cells, suppressed by the flow
# too, arcs that the FF and SS libraries model differently, and the fakeram
# library, which is read once for each corner
suppress_msg 1111 1140 1212

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

proc fail {message} {
  lappend ::failures $message
  puts "FAIL  $message"
}

proc finish {} {
  puts ""
  if {[llength $::failures] == 0} {
    puts "pnr-report $::mode: PASS"
    exit 0
  }
  puts "pnr-report $::mode: FAIL, [llength $::failures] checks"
  foreach message $::failures {
    puts "  $message"
  }
  exit 1
}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc section {title} {
  puts "\n=== $title"
}

proc ps {value} {
  return [format "%+.1f ps" $value]
}

# Last match of a pattern in a file, or a failure
proc last_match {path pattern what} {
  set matches [regexp -all -inline -line -- $pattern [read_text $path]]
  if {[llength $matches] == 0} {
    fail "no $what in [file tail $path]"
    return ""
  }
  return [lindex $matches end]
}

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

if {$mode eq "layout"} {
  set odb       $results/6_final.odb
  set spef      $results/6_final.spef
  set flow_rpt  $reports/6_finish.rpt
  set required  [list $odb $spef $flow_rpt $reports/5_route_drc.rpt $logs/5_2_route.log \
                   $logs/6_report.log]
  set last_step 6
} elseif {$mode eq "place"} {
  set odb       $results/[expr {[info exists ::env(PLACE_ODB)] ? $::env(PLACE_ODB) : "3_place.odb"}]
  set flow_rpt  $reports/3_detailed_place.rpt
  set required  [list $odb $flow_rpt $logs/3_5_place_dp.log]
  set last_step 3
} else {
  fail "unknown mode $mode"
  finish
}

section "Inputs"
foreach path $required {
  if {[file exists $path]} {
    puts "found    $path"
  } else {
    fail "missing $path"
  }
}
if {[llength $failures] > 0} {
  finish
}

# -----------------------------------------------------------------------------
# Flow steps
# -----------------------------------------------------------------------------

# Every finished step log ends with the time line of the flow's time command.
# Logs of a step still running are named *.tmp.log and are left out.
section "Flow steps"
puts [format "%-28s %12s %14s" step "elapsed (s)" "peak memory (MB)"]
set total_seconds 0
set peak_mb 0
set steps 0
foreach path [lsort [glob -nocomplain -directory $logs {[1-6]_*.log}]] {
  set step [file rootname [file tail $path]]
  if {[string match *.tmp $step] || [string index $step 0] > $last_step} {
    continue
  }
  set line [last_match $path {^Elapsed time: .*$} "elapsed time"]
  if {$line eq ""} {
    continue
  }
  if {![regexp {^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\..*Peak memory: ([0-9]+)KB\.$} \
          $line -> hours minutes seconds kilobytes]} {
    fail "cannot parse the time line of $step: $line"
    continue
  }
  if {$hours eq ""} {
    set hours 0
  }

  # Fields such as 08 would read as octal in expr
  scan "$hours $minutes $seconds" "%d %d %f" hours minutes seconds
  set elapsed [expr {3600 * $hours + 60 * $minutes + $seconds}]
  set megabytes [expr {$kilobytes / 1024}]
  set total_seconds [expr {$total_seconds + $elapsed}]
  set peak_mb [expr {max($peak_mb, $megabytes)}]
  incr steps
  puts [format "%-28s %12.0f %14d" $step $elapsed $megabytes]
}
if {$steps == 0} {
  fail "no step logs in $logs"
}
puts [format "%-28s %12.0f %14d" "total, and largest peak" $total_seconds $peak_mb]

# -----------------------------------------------------------------------------
# Flow report
# -----------------------------------------------------------------------------

# The flow's own figures of its last stage, as a cross-check of the ones below
section "Flow report [file tail $flow_rpt]"
set number {(?:-?[0-9.]+(?:e[-+]?[0-9]+)?|INF|-INF)}
foreach {label pattern} [list "tns max" "^tns max $number$" \
                              "worst slack max" "^worst slack max $number$" \
                              "wns max" "^wns max $number$"] {
  set line [last_match $flow_rpt $pattern $label]
  if {$line ne ""} {
    puts [format "%-16s %s" $label [lindex $line end]]
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

if {$mode eq "layout"} {
  section "Routing"

  # The route log gives a count after each pass of the detailed router
  set line [last_match $logs/5_2_route.log {Number of violations = [0-9]+\.?$} "violation count"]
  if {[regexp {= ([0-9]+)} $line -> violations]} {
    puts [format "%-36s %d" "detailed router final violations" $violations]
    if {$violations > 0} {
      fail "$violations violations after detailed routing"
    }
  }

  set line [last_match $logs/5_2_route.log {Total wire length = [0-9.]+ um\.?$} "wire length"]
  if {[regexp {= ([0-9.]+) um} $line -> wire_length]} {
    puts [format "%-36s %.0f um" "routed wire length" $wire_length]
  }

  # The DRC report lists one block per violation and is empty when clean
  set drc_count 0
  set drc_lines 0
  foreach line [split [read_text $reports/5_route_drc.rpt] "\n"] {
    if {[string trim $line] eq ""} {
      continue
    }
    incr drc_lines
    if {[string match "violation type:*" $line]} {
      incr drc_count
    }
  }
  if {$drc_lines > 0 && $drc_count == 0} {
    fail "cannot parse 5_route_drc.rpt"
  }
  puts [format "%-36s %d" "DRC report violations" $drc_count]
  if {$drc_count > 0} {
    fail "$drc_count violations in 5_route_drc.rpt"
  }
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

define_corners {*}$corners
foreach corner $corners {
  if {[llength $::env(${corner}_LIB_FILES)] == 0} {
    fail "no liberty files for $corner"
    finish
  }
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $odb

# Record which delays the SDC sets on each port while it is read
set port_delays [dict create]

proc record_delays {command args} {
  set min [expr {"-max" ni $args || "-min" in $args}]
  set max [expr {"-min" ni $args || "-max" in $args}]
  foreach object [lindex $args end] {
    if {[catch {get_full_name $object} name]} {
      set name $object
    }
    if {$min} {
      dict set ::port_delays $name min 1
    }
    if {$max} {
      dict set ::port_delays $name max 1
    }
  }
  uplevel 1 [list ::hw_$command {*}$args]
}

foreach command {set_input_delay set_output_delay} {
  rename ::$command ::hw_$command
  proc ::$command {args} "record_delays $command {*}\$args"
}
read_sdc $::env(SDC_FILE)
foreach command {set_input_delay set_output_delay} {
  rename ::$command {}
  rename ::hw_$command ::$command
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

proc rect_area {rect} {
  set dbu $::dbu
  return [expr {double([$rect dx]) * [$rect dy] / $dbu / $dbu}]
}

set cells 0
set macros 0
set fillers 0
set taps 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  switch -glob -- [$master getType] {
    BLOCK* {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    }
    CORE_SPACER {
      incr fillers
    }
    CORE_WELLTAP -
    ENDCAP* {
      incr taps
      set cell_area [expr {$cell_area + $area}]
    }
    default {
      incr cells
      set cell_area [expr {$cell_area + $area}]
    }
  }
}
set flops [expr {[llength [all_registers -cells -edge_triggered]] - $macros}]
set core_area [rect_area [$block getCoreArea]]
set die_area [rect_area [$block getDieArea]]

section "Design"
puts [format "%-36s %d" "cells, without taps and fillers" $cells]
puts [format "%-36s %d" "flops" $flops]
puts [format "%-36s %d" "macros" $macros]
puts [format "%-36s %d" "tap and end cells" $taps]
puts [format "%-36s %d" "fillers" $fillers]
puts [format "%-36s %.1f um2" "die area" $die_area]
puts [format "%-36s %.1f um2" "core area" $core_area]
puts [format "%-36s %.1f um2" "standard cell area" $cell_area]
puts [format "%-36s %.1f um2" "macro area" $macro_area]
if {$core_area > $macro_area && $die_area > 0} {
  puts [format "%-36s %.1f%%" "utilization, cells and macros" \
    [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
  puts [format "%-36s %.1f%%" "utilization of the core beside macros" \
    [expr {100.0 * $cell_area / ($core_area - $macro_area)}]]
} else {
  fail "no core or die area in [file tail $odb]"
}
if {$flops <= 0 || $cells <= 0} {
  fail "no cells or flops found in [file tail $odb]"
}

# OpenROAD's own test, as the flow runs it after detailed routing
if {$mode eq "layout"} {
  set unrouted {}
  if {![design_is_routed]} {
    foreach net [$block getNets] {
      set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
      if {![$net isSpecial] && $terms > 1 && [$net getWire] eq "NULL"} {
        lappend unrouted [$net getName]
      }
    }
    fail "[llength $unrouted] unrouted nets in [file tail $odb], first [lrange $unrouted 0 4]"
  }
  puts [format "%-36s %d" "unrouted nets" [llength $unrouted]]
}

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------

section "Constraints"
set earlier_failures [llength $failures]
set ports [concat [all_inputs -no_clocks] [all_outputs]]
set missing [dict create min {} max {}]
foreach port $ports {
  set name [get_full_name $port]
  foreach limit {min max} {
    if {![dict exists $port_delays $name $limit]} {
      dict lappend missing $limit $name
    }
  }
}
puts [format "%-36s %d" "ports, without clocks" [llength $ports]]
foreach limit {min max} {
  set names [dict get $missing $limit]
  puts [format "%-36s %d" "ports without a $limit delay" [llength $names]]
  if {[llength $names] > 0} {
    fail "[llength $names] ports without a $limit delay in [file tail $::env(SDC_FILE)],\
      first [lrange $names 0 4]"
  }
}

# OpenSTA's own check of ports without delays and of unconstrained endpoints
foreach error [sta::check_timing_cmd 1 1 0 0 1 0 0] {
  fail "[lindex $error 0] [lrange $error 1 10]"
}

# Slack means little while a port lacks a delay, so the report ends here
if {[llength $failures] > $earlier_failures} {
  puts "timing not reported because of the constraint failures above"
  finish
}

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------

sta::set_recovery_removal_checks_enabled 1
if {$mode eq "layout"} {
  set_propagated_clock [all_clocks]
  foreach corner $corners {
    read_spef -corner $corner $spef
  }
  set parasitics "routed, [file tail $spef]"
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
  estimate_parasitics -placement
  set parasitics "placement estimate, ideal clock"

  # A database taken from clock tree synthesis on (PLACE_ODB) has its tree
  if {[string index [file tail $odb] 0] >= 4} {
    set_propagated_clock [all_clocks]
    set parasitics "placement estimate, propagated clock"
  }
}

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------

set groups {}
if {$mode eq "place"} {
  set groups [unit_path_groups]
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

# A later search frees the path ends of this one, so their properties must
# be read before the next timing query
proc worst_path {corner delay args} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
  return [lindex $paths 0]
}

section "Timing at 2,500 ps, $parasitics"
puts [format "%-12s %12s %14s  %s" check "worst slack" "total negative" endpoint]
foreach {corner delay label} {WC max setup BC min hold WC min hold BC max setup} {
  set path [worst_path $corner $delay]
  if {$path eq ""} {
    fail "no $label path at $corner"
    continue
  }
  set slack [get_property $path slack]
  set endpoint [get_full_name [get_property $path endpoint]]
  set tns [total_negative_slack -scene $corner -$delay]
  puts [format "%-12s %12s %14s  %s" "$corner $label" [ps $slack] [ps $tns] $endpoint]
  if {$mode eq "layout" && $slack < 0} {
    fail "$corner $label slack [ps $slack]"
  }
}

# The reset is released through the async pins of the flops. A check role of
# recovery or removal marks the paths that reach those pins.
section "Reset recovery and removal"
foreach {corner delay role} {WC max recovery BC min removal WC min removal BC max recovery} {
  set paths [find_timing_paths -from [get_ports rst_ni] -path_delay $delay -scenes $corner \
    -group_path_count 1000000 -endpoint_path_count 1]
  set checks 0
  set worst ""
  foreach path $paths {
    if {[$path check_role] eq $role} {
      incr checks
      if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
        set worst $path
      }
    }
  }
  if {$checks == 0} {
    fail "no $role checks found on rst_ni at $corner"
    continue
  }
  set slack [get_property $worst slack]
  puts [format "%-12s %12s  %6d checks, worst at %s" "$corner $role" [ps $slack] $checks \
    [get_full_name [get_property $worst endpoint]]]
  if {$mode eq "layout" && $slack < 0} {
    fail "$corner $role slack [ps $slack]"
  }
}

# -----------------------------------------------------------------------------
# Electrical limits
# -----------------------------------------------------------------------------

proc report_text {args} {
  sta::redirect_string_begin
  set code [catch {uplevel 1 $args} message]
  set text [sta::redirect_string_end]
  if {$code} {
    error $message
  }
  return $text
}

# Rows of pin, limit and value from OpenSTA's limit report, worst first.
# The fanout report leaves the slack of some rows blank, so it is not read.
proc limit_rows {text check} {
  set rows {}
  foreach line [split $text "\n"] {
    if {[regexp {^(\s*|max (slew|capacitance|fanout)|Pin\s+Limit\s.*|-+)$} $line]} {
      continue
    }
    if {![regexp {^(\S+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s.*\((VIOLATED|MET)\)$} $line -> pin limit value]} {
      fail "cannot parse the $check line: $line"
      continue
    }
    lappend rows [list $pin $limit $value]
  }
  return $rows
}

proc limit_value {value unit} {
  if {$unit eq ""} {
    return [format "%.0f" $value]
  }
  return [format "%.1f %s" $value $unit]
}

# Each check is reported alone and without -max_count, because a report of
# several checks with -max_count comes back with some rows garbled.
section "Electrical limits, $parasitics"
puts [format "%-22s %10s %12s %12s  %s" check violations worst limit pin]
set limit_checks [list max_slew        "slew"        [sta::unit_scale_abbrev_suffix time] \
                       max_capacitance "capacitance" [sta::unit_scale_abbrev_suffix capacitance] \
                       max_fanout      "fanout"      ""]
foreach {check label unit} $limit_checks {
  set counts {}
  foreach corner $corners {
    set violators [limit_rows [report_text report_check_types -$check -violators -scenes $corner \
      -no_line_splits] $check]
    set count [llength $violators]
    lappend counts $count
    set worst [lindex $violators 0]
    if {$worst eq ""} {
      set worst [lindex [limit_rows [report_text report_check_types -$check -scenes $corner \
        -no_line_splits] $check] 0]
    }
    if {$worst eq ""} {
      puts [format "%-22s %10s  no $label limit in the libraries or the SDC" "$corner max $label" -]
      continue
    }
    lassign $worst pin limit value
    puts [format "%-22s %10d %12s %12s  %s" "$corner max $label" $count \
      [limit_value $value $unit] [limit_value $limit $unit] $pin]
    if {$mode eq "layout" && $count > 0} {
      fail "$count pins over the $label limit at $corner, worst $pin at [limit_value $value $unit]"
    }
  }

  # OpenSTA's own count over both corners must lie between the larger corner
  # count and the sum of the two, or rows of the report were lost
  set total [sta::${check}_violation_count]
  if {$total < [tcl::mathfunc::max 0 {*}$counts] || $total > [tcl::mathop::+ {*}$counts]} {
    fail "$total $label violators over both corners against $counts by corner"
  }
}

# -----------------------------------------------------------------------------
# Worst path of each group
# -----------------------------------------------------------------------------

if {$mode eq "place"} {
  foreach {corner delay label} {WC max setup BC min hold} {
    section "$corner $label, worst path of each group"
    foreach group $groups {
      set path [worst_path $corner $delay -path_group $group]
      if {$path eq ""} {
        puts [format "%-10s  no path" $group]
        continue
      }
      puts [format "%-10s  %12s  %-60s  %s" $group [ps [get_property $path slack]] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

finish
