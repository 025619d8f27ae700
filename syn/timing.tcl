# =============================================================================
# timing.tcl : Pre-placement timing of the synthesized netlist
# =============================================================================

source [file join [file dirname [info script]] unit_groups.tcl]

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# Timing groups on output pins of some ASAP7 cells, suppressed by the flow too
suppress_msg 1212

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

read_verilog $::env(NETLIST)
link_design hw_lsu
read_sdc $::env(SDC_FILE)

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------

set groups [unit_path_groups]

# Unit of a pin or port, from the flattened instance name. Mapped gates have
# generated names and no unit, so only flops, macros and ports are placed.
proc unit_of {name} {
  global units
  if {[string index $name 0] eq "_"} {
    return ""
  }
  if {[llength [get_ports -quiet $name]] > 0} {
    return port
  }
  foreach unit $units {
    if {[string match "${unit}*" $name]} {
      return $unit
    }
  }
  return top
}

proc path_units {path} {
  set crossed {}
  foreach point [get_property $path points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {$unit ne "" && $unit ne [lindex $crossed end]} {
      lappend crossed $unit
    }
  }
  return [join $crossed " > "]
}

proc report_summary {scene delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0.0]
  set total 0.0
  foreach path $paths {
    set total [expr {$total + [get_property $path slack]}]
  }
  set worst [get_property [lindex [worst_paths $scene $delay 1] 0] slack]
  puts [format "%s %s: worst slack %.1f ps, total negative slack %.1f ps, %d failing endpoints" \
    $scene $delay $worst $total [llength $paths]]
}

# Worst path to each endpoint over every group, worst first
proc worst_paths {scene delay count args} {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count $count \
    -endpoint_path_count 1 {*}$args]
  set paths [lsort -command compare_slack $paths]
  set seen [dict create]
  set worst {}
  foreach path $paths {
    set endpoint [get_full_name [get_property $path endpoint]]
    if {![dict exists $seen $endpoint] && [llength $worst] < $count} {
      dict set seen $endpoint 1
      lappend worst $path
    }
  }
  return $worst
}

proc compare_slack {a b} {
  set slack_a [get_property $a slack]
  set slack_b [get_property $b slack]
  if {$slack_a < $slack_b} {
    return -1
  }
  if {$slack_a > $slack_b} {
    return 1
  }
  return 0
}

proc report_path_list {paths} {
  puts [format "%-9s  %-60s  %-60s  %s" slack startpoint endpoint units]
  foreach path $paths {
    puts [format "%9.1f  %-60s  %-60s  %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [path_units $path]]
  }
}

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# The reset net has no buffer tree before placement, so its recovery and
# removal checks are listed here and left out of everything below
puts "\n=== WC reset recovery and BC reset removal, unbuffered net"
report_path_list [worst_paths WC max 5 -from [get_ports rst_ni]]
report_path_list [worst_paths BC min 5 -from [get_ports rst_ni]]
set_false_path -from [get_ports rst_ni]

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

puts "\n=== Constraint check"
check_setup -verbose -unconstrained_endpoints -loops -no_clock

# -----------------------------------------------------------------------------
# Setup at WC
# -----------------------------------------------------------------------------

puts "\n=== WC setup summary"
report_summary WC max

puts "\n=== WC worst 10 setup endpoints"
report_path_list [worst_paths WC max 10]

puts "\n=== WC worst setup path"
sta::report_path_ends [worst_paths WC max 1]

# Input paths lean on the port budgets, so register paths are listed alone too
puts "\n=== WC worst 10 register to register endpoints"
report_path_list [worst_paths WC max 10 -path_group [lsearch -all -inline -not -regexp $groups {^(inputs|outputs)$}]]

# -----------------------------------------------------------------------------
# Hold at BC
# -----------------------------------------------------------------------------

puts "\n=== BC hold summary"
report_summary BC min
report_summary WC min

puts "\n=== BC worst 10 hold endpoints"
report_path_list [worst_paths BC min 10]

puts "\n=== BC worst hold path"
sta::report_path_ends [worst_paths BC min 1]

# -----------------------------------------------------------------------------
# Groups at WC
# -----------------------------------------------------------------------------

puts "\n=== WC worst path of each group"
foreach group $groups {
  set paths [find_timing_paths -path_delay max -scenes WC -path_group $group \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    puts [format "%-10s  no path" $group]
    continue
  }
  set path [lindex $paths 0]
  puts [format "%-10s  %9.1f  %-60s  %s" $group [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

puts "\n=== WC input to output paths"
report_path_list [worst_paths WC max 10 -from [all_inputs] -to [all_outputs]]

# The replay request is decided from the L1D response of its own cycle
puts "\n=== WC L1D load response to replay request"
report_path_list [worst_paths WC max 1 -from [get_ports {l1d_ld_rsp_valid_i* l1d_ld_rsp_i*}] \
  -to [get_ports {replay_valid_o replay_rob_id_o*}]]

# The retire counts come from the ROB's compare with that request
puts "\n=== WC retire counts to flops"
report_path_list [worst_paths WC max 10 -from [get_ports {ld_retire_cnt_i* st_retire_cnt_i*}]]

# -----------------------------------------------------------------------------
# Output drivers
# -----------------------------------------------------------------------------

# Every output should come from a flop, through buffers at most
puts "\n=== Outputs with logic after the flop"
set logic_outputs 0
foreach port [all_outputs] {
  set paths [find_timing_paths -path_delay max -scenes WC -to $port -group_path_count 1 \
    -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    continue
  }
  set path [lindex $paths 0]
  set gates {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[llength [get_ports -quiet [get_full_name $pin]]] > 0} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    set ref [get_property $cell ref_name]
    if {![string match {DFF*} $ref] && ![string match {BUF*} $ref] &&
        ![string match {INV*} $ref] && ![string match {fakeram*} $ref] &&
        [lsearch -exact $gates [get_full_name $cell]] < 0} {
      lappend gates [get_full_name $cell]
    }
  }
  if {[llength $gates] > 0} {
    incr logic_outputs
    puts [format "%-30s  %2d gates from %s" [get_full_name $port] [llength $gates] \
      [get_full_name [get_property $path startpoint]]]
  }
}
puts "$logic_outputs output bits with logic after the flop"
