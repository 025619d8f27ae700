// =============================================================================
// tb_top.sv : Headway-LSU top-level testbench
// =============================================================================

module tb_top
  import hw_lsu_pkg::*;
  import tb_pkg::*;
  import tb_test_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
);

  localparam realtime HalfPeriod = 1.25ns;

  logic              clk_i;
  tb_drive_t         drive;
  tb_retire_plan_t   retire_plan;
  tb_drive_t         rob_drive;
  wire   tb_sample_t sample;
  tb_tlb_view_t      tlb_view;
  tb_tests           tests;

  // ===========================================================================
  // Clock and DUT
  // ===========================================================================

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  tb_sys_if u_sys (.clk_i(clk_i));

  // The DUT drives the sample's fields directly
  logic flush_valid;

  // The ROB holds back a flush of its head while head_busy_o is high
  assign flush_valid = drive.flush_valid && !(sample.head_busy && drive.flush_rob_id == drive.rob_head_id);

  // The ROB counts the completions of this cycle and holds back a load named
  // by the replay request of this cycle
  assign rob_drive = tb_retire_counts(drive, retire_plan, sample);

  // The gate-level netlist has its memory model fixed by synthesis
`ifdef HW_LSU_GLS
  hw_lsu u_dut (
`else
  hw_lsu #(
      .MemModel(MemModel)
  ) u_dut (
`endif
      .clk_i              (clk_i),
      .rst_ni             (u_sys.rst_ni),
      .disp_valid_i       (drive.disp_valid),
      .disp_slot_i        (drive.disp_slot),
      .disp_ready_o       (sample.disp_ready),
      .lq_tail_o          (sample.lq_tail),
      .sq_tail_o          (sample.sq_tail),
      .ld_issue_valid_i   (drive.ld_issue_valid),
      .ld_issue_i         (drive.ld_issue),
      .ld_issue_ready_o   (sample.ld_issue_ready),
      .st_issue_valid_i   (drive.st_issue_valid),
      .st_issue_i         (drive.st_issue),
      .st_issue_ready_o   (sample.st_issue_ready),
      .st_data_valid_i    (drive.st_data_valid),
      .st_data_i          (drive.st_data),
      .ld_wake_valid_o    (sample.ld_wake_valid),
      .ld_wake_pdst_o     (sample.ld_wake_pdst),
      .ld_wb_valid_o      (sample.ld_wb_valid),
      .ld_wb_o            (sample.ld_wb),
      .ld_cancel_valid_o  (sample.ld_cancel_valid),
      .ld_cancel_pdst_o   (sample.ld_cancel_pdst),
      .late_wb_valid_o    (sample.late_wb_valid),
      .late_wb_o          (sample.late_wb),
      .st_cmpl_valid_o    (sample.st_cmpl_valid),
      .st_cmpl_rob_id_o   (sample.st_cmpl_rob_id),
      .head_cmpl_valid_o  (sample.head_cmpl_valid),
      .head_cmpl_o        (sample.head_cmpl),
      .rob_head_id_i      (drive.rob_head_id),
      .ld_retire_cnt_i    (rob_drive.ld_retire_cnt),
      .st_retire_cnt_i    (rob_drive.st_retire_cnt),
      .flush_valid_i      (flush_valid),
      .flush_rob_id_i     (drive.flush_rob_id),
      .replay_valid_o     (sample.replay_valid),
      .replay_rob_id_o    (sample.replay_rob_id),
      .head_busy_o        (sample.head_busy),
      .dtlb_req_valid_o   (sample.dtlb_req_valid),
      .dtlb_req_o         (sample.dtlb_req),
      .dtlb_rsp_i         (sample.dtlb_rsp),
      .dtlb_refill_i      (drive.dtlb_refill),
      .l1d_ld_req_valid_o (sample.l1d_ld_req_valid),
      .l1d_ld_req_o       (sample.l1d_ld_req),
      .l1d_ld_tag_valid_o (sample.l1d_ld_tag_valid),
      .l1d_ld_tag_o       (sample.l1d_ld_tag),
      .l1d_ld_rsp_valid_i (drive.l1d_ld_rsp_valid),
      .l1d_ld_rsp_i       (drive.l1d_ld_rsp),
      .l1d_mshr_free_i    (drive.l1d_mshr_free),
      .l1d_idle_i         (drive.l1d_idle),
      .l1d_fill_valid_i   (drive.l1d_fill_valid),
      .l1d_fill_i         (drive.l1d_fill),
      .l1d_fill_ready_o   (sample.l1d_fill_ready),
      .l1d_wr_valid_o     (sample.l1d_wr_valid),
      .l1d_wr_o           (sample.l1d_wr),
      .l1d_wr_ready_i     (drive.l1d_wr_ready),
      .l1d_wr_done_valid_i(drive.l1d_wr_done_valid),
      .l1d_wr_done_id_i   (drive.l1d_wr_done_id),
      .l1d_pf_valid_o     (sample.l1d_pf_valid),
      .l1d_pf_line_o      (sample.l1d_pf_line),
      .l1d_amo_valid_o    (sample.l1d_amo_valid),
      .l1d_amo_o          (sample.l1d_amo),
      .l1d_amo_ready_i    (drive.l1d_amo_ready),
      .l1d_amo_rsp_valid_i(drive.l1d_amo_rsp_valid),
      .l1d_amo_rsp_i      (drive.l1d_amo_rsp),
      .l1d_inv_valid_i    (drive.l1d_inv_valid),
      .l1d_inv_line_i     (drive.l1d_inv_line),
      .reg_req_valid_i    (drive.reg_req_valid),
      .reg_req_i          (drive.reg_req),
      .reg_rsp_valid_o    (sample.reg_rsp_valid),
      .reg_rsp_rdata_o    (sample.reg_rsp_rdata)
  );

  // ===========================================================================
  // DTLB answer in the cycle of the request
  // ===========================================================================

  for (genvar p = 0; p < TLB_PORTS; p++) begin : g_dtlb
    assign sample.dtlb_rsp[p] = tb_tlb_lookup(tlb_view, sample.dtlb_req[p]);
  end

  // ===========================================================================
  // Protocol checks
  // ===========================================================================

  tb_protocol_checker u_checker (
      .clk_i             (clk_i),
      .rst_ni            (u_sys.rst_ni),
      .disp_valid_i      (drive.disp_valid),
      .disp_slot_i       (drive.disp_slot),
      .disp_ready_o      (sample.disp_ready),
      .lq_tail_o         (sample.lq_tail),
      .sq_tail_o         (sample.sq_tail),
      .ld_issue_valid_i  (drive.ld_issue_valid),
      .ld_issue_i        (drive.ld_issue),
      .ld_issue_ready_o  (sample.ld_issue_ready),
      .st_issue_valid_i  (drive.st_issue_valid),
      .st_issue_i        (drive.st_issue),
      .st_issue_ready_o  (sample.st_issue_ready),
      .ld_wake_valid_o   (sample.ld_wake_valid),
      .ld_wake_pdst_o    (sample.ld_wake_pdst),
      .ld_wb_valid_o     (sample.ld_wb_valid),
      .ld_wb_o           (sample.ld_wb),
      .ld_cancel_valid_o (sample.ld_cancel_valid),
      .ld_cancel_pdst_o  (sample.ld_cancel_pdst),
      .late_wb_valid_o   (sample.late_wb_valid),
      .st_cmpl_valid_o   (sample.st_cmpl_valid),
      .head_cmpl_valid_o (sample.head_cmpl_valid),
      .head_cmpl_o       (sample.head_cmpl),
      .rob_head_id_i     (drive.rob_head_id),
      .ld_retire_cnt_i   (rob_drive.ld_retire_cnt),
      .flush_valid_i     (flush_valid),
      .flush_rob_id_i    (drive.flush_rob_id),
      .flush_request_i   (drive.flush_valid),
      .replay_valid_o    (sample.replay_valid),
      .replay_rob_id_o   (sample.replay_rob_id),
      .head_busy_o       (sample.head_busy),
      .dtlb_req_valid_o  (sample.dtlb_req_valid),
      .dtlb_req_o        (sample.dtlb_req),
      .dtlb_rsp_i        (sample.dtlb_rsp),
      .l1d_ld_req_valid_o(sample.l1d_ld_req_valid),
      .l1d_ld_tag_valid_o(sample.l1d_ld_tag_valid),
      .l1d_fill_valid_i  (drive.l1d_fill_valid),
      .l1d_fill_i        (drive.l1d_fill),
      .l1d_fill_ready_o  (sample.l1d_fill_ready),
      .l1d_wr_valid_o    (sample.l1d_wr_valid),
      .l1d_wr_o          (sample.l1d_wr),
      .l1d_wr_ready_i    (drive.l1d_wr_ready),
      .l1d_pf_valid_o    (sample.l1d_pf_valid),
      .l1d_amo_valid_o   (sample.l1d_amo_valid),
      .l1d_amo_o         (sample.l1d_amo),
      .l1d_amo_ready_i   (drive.l1d_amo_ready),
      .reg_req_valid_i   (drive.reg_req_valid),
      .reg_rsp_valid_o   (sample.reg_rsp_valid)
  );

  // ===========================================================================
  // Models
  // ===========================================================================


  // Outputs are read before this edge updates them, inputs change after it
  always @(posedge clk_i) begin
    if (tests != null && tests.env != null) begin
      tb_drive_t next;
      tests.env.step(sample, u_sys.rst_ni, next);
      drive       <= next;
      retire_plan <= tests.env.rob.plan_cur;
      tlb_view    <= tests.env.dtlb.view();
    end
  end

  // Reset falls from a known high level, because a line that random
  // initialization starts low gives the flops no edge to reset on
  initial begin
    drive        = '0;
    retire_plan  = '0;
    tlb_view     = '0;
    u_sys.rst_ni = 1'b1;
    #0.1ns;
    u_sys.rst_ni = 1'b0;
    tests        = new(u_sys, MemModel);
    tests.run();
    $finish;
  end

endmodule
