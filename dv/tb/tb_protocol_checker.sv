// =============================================================================
// tb_protocol_checker.sv : channel assertions on the LSU ports
// =============================================================================

module tb_protocol_checker
  import hw_lsu_pkg::*;
  import tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [DISP_WIDTH-1:0] disp_valid_i,
    input disp_slot_t [DISP_WIDTH-1:0] disp_slot_i,
    input logic                        disp_ready_o,

    input logic      [LD_PIPES-1:0] ld_issue_valid_i,
    input ld_issue_t [LD_PIPES-1:0] ld_issue_i,
    input logic      [LD_PIPES-1:0] ld_issue_ready_o,
    input logic      [ST_PIPES-1:0] st_issue_valid_i,
    input st_issue_t [ST_PIPES-1:0] st_issue_i,
    input logic      [ST_PIPES-1:0] st_issue_ready_o,

    input logic       [  LD_PIPES-1:0] ld_wake_valid_o,
    input preg_t      [  LD_PIPES-1:0] ld_wake_pdst_o,
    input logic       [  LD_PIPES-1:0] ld_wb_valid_o,
    input wb_t        [  LD_PIPES-1:0] ld_wb_o,
    input logic       [  LD_PIPES-1:0] ld_cancel_valid_o,
    input preg_t      [  LD_PIPES-1:0] ld_cancel_pdst_o,
    input logic                        late_wb_valid_o,
    input logic       [CMPL_PORTS-1:0] st_cmpl_valid_o,
    input logic                        head_cmpl_valid_o,
    input head_cmpl_t                  head_cmpl_o,

    input rob_id_t rob_head_id_i,
    input logic    flush_valid_i,
    input rob_id_t flush_rob_id_i,
    input logic    flush_request_i,
    input logic    replay_valid_o,
    input logic    head_busy_o,

    input logic         [TLB_PORTS-1:0] dtlb_req_valid_o,
    input logic         [ LD_PIPES-1:0] l1d_ld_req_valid_o,
    input logic         [ LD_PIPES-1:0] l1d_ld_tag_valid_o,
    input logic                         l1d_fill_valid_i,
    input l1d_fill_t                    l1d_fill_i,
    input logic                         l1d_fill_ready_o,
    input logic                         l1d_wr_valid_o,
    input l1d_wr_t                      l1d_wr_o,
    input logic                         l1d_wr_ready_i,
    input logic         [ ST_PIPES-1:0] l1d_pf_valid_o,
    input logic                         l1d_amo_valid_o,
    input l1d_amo_req_t                 l1d_amo_o,
    input logic                         l1d_amo_ready_i,

    input logic reg_req_valid_i,
    input logic reg_rsp_valid_o
);

  logic valid_outputs;
  logic ready_outputs;

  assign valid_outputs = |ld_wake_valid_o || |ld_wb_valid_o || |ld_cancel_valid_o ||
                         late_wb_valid_o || |st_cmpl_valid_o || head_cmpl_valid_o ||
                         replay_valid_o || |dtlb_req_valid_o || |l1d_ld_req_valid_o ||
                         |l1d_ld_tag_valid_o || l1d_wr_valid_o || |l1d_pf_valid_o ||
                         l1d_amo_valid_o || reg_rsp_valid_o;
  assign ready_outputs = disp_ready_o || |ld_issue_ready_o || |st_issue_ready_o ||
                         l1d_fill_ready_o;

  // Properties keep their hand layout because the formatter splits $past()
  // and $stable() calls across lines.
  // verilog_format: off

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !valid_outputs && !ready_outputs)
  else tb_error("a valid or ready output is high during reset");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !$isunknown({valid_outputs, ready_outputs, head_busy_o}))
  else tb_error("a valid, ready or busy output is unknown");

  // ===========================================================================
  // Valid/ready stability
  // ===========================================================================

  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l1d_wr_valid_o && !l1d_wr_ready_i |=> l1d_wr_valid_o && $stable(l1d_wr_o))
  else tb_error("L1D write dropped or changed before it was taken");

  a_amo_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l1d_amo_valid_o && !l1d_amo_ready_i |=> l1d_amo_valid_o && $stable(l1d_amo_o))
  else tb_error("L1D atomic request dropped or changed before it was taken");

  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l1d_fill_valid_i && !l1d_fill_ready_o |=>
                   l1d_fill_valid_i && $stable(l1d_fill_i))
  else tb_error("testbench: miss data dropped or changed before it was taken");

  // Inputs from the core models may be withdrawn only when the ROB asks for a
  // flush, even one held back by head_busy_o
  a_disp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |disp_valid_i && !disp_ready_o && !flush_request_i |=>
                   flush_request_i || (disp_valid_i == $past(disp_valid_i) &&
                                       disp_slot_i == $past(disp_slot_i)))
  else tb_error("testbench: dispatch group changed before it was taken");

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_load_pipe

    a_issue_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_issue_valid_i[p] && !ld_issue_ready_o[p] |=>
                     flush_request_i || (ld_issue_valid_i[p] && $stable(ld_issue_i[p])))
    else tb_error($sformatf("testbench: load issue %0d changed before it was taken", p));

    a_tag_follows_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     l1d_ld_tag_valid_o[p] == $past(l1d_ld_req_valid_o[p]))
    else tb_error($sformatf("L1D tag on pipe %0d does not follow its request by one cycle", p));

    a_wake_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_wake_valid_o[p] |-> ##2
                     (ld_wb_valid_o[p] && ld_wb_o[p].pdst == $past(ld_wake_pdst_o[p], 2)) ||
                     (ld_cancel_valid_o[p] && ld_cancel_pdst_o[p] == $past(ld_wake_pdst_o[p], 2)))
    else tb_error($sformatf("load pipe %0d wakeup not followed by a writeback or cancel", p));

    a_wb_after_wake :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_wb_valid_o[p] |->
                     $past(ld_wake_valid_o[p], 2) && $past(ld_wake_pdst_o[p], 2) == ld_wb_o[p].pdst)
    else tb_error($sformatf("load pipe %0d writeback without its wakeup", p));

    a_cancel_after_wake :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_cancel_valid_o[p] |->
                     $past(ld_wake_valid_o[p], 2) && $past(ld_wake_pdst_o[p], 2) == ld_cancel_pdst_o[p])
    else tb_error($sformatf("load pipe %0d cancel without its wakeup", p));

    a_wb_or_cancel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(ld_wb_valid_o[p] && ld_cancel_valid_o[p]))
    else tb_error($sformatf("load pipe %0d shows a writeback and a cancel together", p));

  end

  for (genvar p = 0; p < ST_PIPES; p++) begin : g_store_pipe

    a_issue_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     st_issue_valid_i[p] && !st_issue_ready_o[p] |=>
                     flush_request_i || (st_issue_valid_i[p] && $stable(st_issue_i[p])))
    else tb_error($sformatf("testbench: store issue %0d changed before it was taken", p));

  end

  // ===========================================================================
  // ROB head, atomics and registers
  // ===========================================================================

  a_no_busy_head_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_valid_i && head_busy_o |-> flush_rob_id_i != rob_head_id_i)
  else tb_error("testbench: flush of the ROB head while head busy is high");

  a_head_cmpl_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_cmpl_valid_o |-> head_cmpl_o.rob_id == rob_head_id_i)
  else tb_error("head completion for an operation that is not at the ROB head");

  a_amo_after_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l1d_amo_valid_o |-> head_busy_o && $past(head_busy_o))
  else tb_error("atomic request without head busy high since the cycle before");

  a_disp_held_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_valid_i |=> !disp_ready_o)
  else tb_error("dispatch ready in the cycle after a flush");

  a_reg_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reg_rsp_valid_o == $past(reg_req_valid_i))
  else tb_error("register response not exactly one cycle after its request");

  // verilog_format: on

endmodule
