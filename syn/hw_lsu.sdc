# =============================================================================
# hw_lsu.sdc : Headway-LSU timing constraints
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period 2500

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------

# A neighbour port is taken as a flop and a wire on the far side. Minimum
# delays give that flop no clock-to-output time, the safe case for hold.
set neighbour_in_max  [expr {0.20 * $clk_period}]
set neighbour_out_max [expr {0.20 * $clk_period}]
set issue_in_max      [expr {0.30 * $clk_period}]
set l1d_rsp_in_max    [expr {0.50 * $clk_period}]
set dtlb_rsp_in_max   [expr {0.60 * $clk_period}]
set dtlb_req_out_max  [expr {0.80 * $clk_period}]
set in_min            0.0
set out_min           0.0

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------

set data_inputs   [all_inputs -no_clocks]
set issue_inputs  [get_ports {ld_issue_valid_i* ld_issue_i* st_issue_valid_i* st_issue_i*
                              st_data_valid_i* st_data_i*}]
set l1d_rsp_ports [get_ports {l1d_ld_rsp_valid_i* l1d_ld_rsp_i*}]
set dtlb_rsp_port [get_ports {dtlb_rsp_i*}]
set dtlb_req_port [get_ports {dtlb_req_valid_o* dtlb_req_o*}]
set reset_port    [get_ports rst_ni]

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

# Every input first gets the neighbour budget, and the groups below override it
set_input_delay -clock clk_i -max $neighbour_in_max $data_inputs
set_input_delay -clock clk_i -min $in_min           $data_inputs

set_input_delay -clock clk_i -max $issue_in_max     $issue_inputs
set_input_delay -clock clk_i -max $l1d_rsp_in_max   $l1d_rsp_ports

# The DTLB answers combinationally to a request launched from an L1 or S1
# flop, so its response arrives late in the same cycle. 60% leaves 1,000 ps
# for the translation check and the address write of L1 and S1.
set_input_delay -clock clk_i -max $dtlb_rsp_in_max  $dtlb_rsp_port

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# -----------------------------------------------------------------------------
# Outputs
# -----------------------------------------------------------------------------

set_output_delay -clock clk_i -max $neighbour_out_max [all_outputs]
set_output_delay -clock clk_i -min $out_min           [all_outputs]

# The DTLB lookup sits between this port and the response of the same cycle.
# The request must leave its flop within 500 ps so that the DTLB has 1,000 ps
# before the response budget above.
set_output_delay -clock clk_i -max $dtlb_req_out_max $dtlb_req_port

set_load 4.0 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# Reset is asserted asynchronously and released by a synchronizer outside the
# block. Its net reaches every control flop and is unbuffered until placement,
# so its recovery and removal checks are left to the timing of the built
# reset tree.
set_false_path -from $reset_port
