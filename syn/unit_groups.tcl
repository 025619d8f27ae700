# =============================================================================
# unit_groups.tcl : Path groups per kept unit
# =============================================================================

set units {u_dispatch u_ssp u_lq u_sq u_fwd u_csb g_ld_pipe g_st_pipe u_order u_csr}

# Synthesis keeps each unit as a module, so its cells are the children of its
# instance. A path search per unit is slow, so paths are sorted into groups
# once: inside each unit, from inputs and to outputs.
proc unit_path_groups {} {
  global units
  set groups {}
  foreach unit $units {
    set cells [get_cells -quiet ${unit}*/*]
    if {[llength $cells] > 0} {
      group_path -name $unit -from $cells -to $cells
      lappend groups $unit
    }
  }
  group_path -name inputs -from [all_inputs]
  group_path -name outputs -to [all_outputs]
  lappend groups inputs outputs clk_i
  return $groups
}
