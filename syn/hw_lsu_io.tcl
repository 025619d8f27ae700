# =============================================================================
# hw_lsu_io.tcl : Pin regions for layout
# =============================================================================

# The replay request is decided from the L1D load response of its own cycle,
# so those inputs and the request outputs share one edge to keep the
# port-to-port path short.
set_io_pin_constraint -region bottom:* -pin_names {
  l1d_ld_rsp_valid_i* l1d_ld_rsp_i* replay_valid_o replay_rob_id_o*
}
