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

# Maximum delays are shares of the cycle taken by the neighbour's logic
set neighbour_in_max  [expr {0.20 * $clk_period}]
set neighbour_out_max [expr {0.20 * $clk_period}]
set issue_in_max      [expr {0.30 * $clk_period}]
set l1d_rsp_in_max    [expr {0.50 * $clk_period}]
set dtlb_rsp_in_max   [expr {0.60 * $clk_period}]
set dtlb_req_out_max  [expr {0.80 * $clk_period}]
set retire_cnt_in_max [expr {0.80 * $clk_period}]
set replay_out_max    [expr {0.30 * $clk_period}]

# Minimum delays model the neighbour as a flop beside the port with no wire.
# An input changes no earlier than that flop's fastest clock-to-output time
# (DFFHQNx1, 34 ps at the BC corner), taken down to 30 ps. An output must
# stay stable for that flop's hold time (under 7 ps at BC), taken up to 10 ps.
set neighbour_clk_to_q_min 30
set neighbour_hold         10
set in_min                 $neighbour_clk_to_q_min
set out_min                [expr {-$neighbour_hold}]

# -----------------------------------------------------------------------------
# Port reference clock
# -----------------------------------------------------------------------------

# The neighbours' flops hang on the same clock tree as this block's, so port
# delays are taken from the clock at a flop of this block (the DTLB request
# flop of load pipe 0) rather than at the clock port. Otherwise the insertion
# delay of the tree after CTS, about 700 ps at WC in layout, would be charged
# to every output and credited to every input. Before CTS the clock is ideal
# and the reference changes nothing.
set io_reference [get_pins {g_ld_pipe\[0\].u_ld_pipe/l1_tlb_req_q$_DFF_PN0_/CLK}]
if {[llength $io_reference] != 1} {
  error "hw_lsu.sdc: port reference flop not found"
}
set io_clock [list -clock clk_i -reference_pin $io_reference]

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------

set data_inputs   [all_inputs -no_clocks]
set issue_inputs  [get_ports {ld_issue_valid_i* ld_issue_i* st_issue_valid_i* st_issue_i*
                              st_data_valid_i* st_data_i*}]
set l1d_rsp_ports [get_ports {l1d_ld_rsp_valid_i* l1d_ld_rsp_i*}]
set dtlb_rsp_port [get_ports {dtlb_rsp_i*}]
set dtlb_req_port [get_ports {dtlb_req_valid_o* dtlb_req_o*}]
set retire_ports  [get_ports {ld_retire_cnt_i* st_retire_cnt_i*}]
set replay_ports  [get_ports {replay_valid_o replay_rob_id_o*}]

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

# Every input first gets the neighbour budget, and the groups below override it
set_input_delay {*}$io_clock -max $neighbour_in_max $data_inputs
set_input_delay {*}$io_clock -min $in_min           $data_inputs

set_input_delay {*}$io_clock -max $issue_in_max     $issue_inputs
set_input_delay {*}$io_clock -max $l1d_rsp_in_max   $l1d_rsp_ports

# The DTLB answers combinationally to a request launched from an L1 or S1
# flop, so its response arrives late in the same cycle. 60% leaves 1,000 ps
# for the translation check and the address write of L1 and S1.
set_input_delay {*}$io_clock -max $dtlb_rsp_in_max  $dtlb_rsp_port

# The ROB forms the retire counts from the replay request of the same cycle.
# They arrive at 2,000 ps, the ROB's share of that loop in the Headway-LSU
# Interface Specification, Section 3.6, which leaves 500 ps for retirement.
set_input_delay {*}$io_clock -max $retire_cnt_in_max $retire_ports

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# -----------------------------------------------------------------------------
# Outputs
# -----------------------------------------------------------------------------

set_output_delay {*}$io_clock -max $neighbour_out_max [all_outputs]
set_output_delay {*}$io_clock -min $out_min           [all_outputs]

# The DTLB lookup sits between this port and the response of the same cycle.
# The request must leave its flop within 500 ps so that the DTLB has 1,000 ps
# before the response budget above.
set_output_delay {*}$io_clock -max $dtlb_req_out_max $dtlb_req_port

# The replay request is the LSU's first share of the same loop. It must leave
# by 1,750 ps so that the ROB can return the retire counts by 2,000 ps.
set_output_delay {*}$io_clock -max $replay_out_max   $replay_ports

set_load 4.0 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# The reset is released by a synchronizer flop of the core's reset logic, and
# while the L1D is out of reset it must also be asserted on a clock edge,
# because the valid outputs to the L1D fall as soon as it asserts. It keeps the
# neighbour budgets set above, and its recovery and removal checks are timed
# like any input path. Its net reaches every control flop and is unbuffered
# before placement, so the pre-placement report (timing.tcl) lists those checks
# apart. In layout the flow buffers the net into a tree and the checks are
# timed with the rest of the design.
