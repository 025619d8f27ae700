// =============================================================================
// tb_sq_top.sv : store queue and forwarding unit testbench
// =============================================================================

module tb_sq_top
  import hw_lsu_pkg::*;
  import tb_sq_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
);

  localparam realtime HalfPeriod = 1.25ns;

  logic                             clk_i;
  tb_sq_drive_t                     drive;
  tb_sq_sample_t                    sample;
  sq_ptr_t       [    ST_PIPES-1:0] rd_ptr;
  logic          [CSB_INSERT_W-1:0] csb_accept;
  tb_sq_tests                       tests;

  // ===========================================================================
  // Clock and units under test
  // ===========================================================================

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  tb_sys_if u_sys (.clk_i(clk_i));

  // The store pipe reads the replayed entry in S0 in place of the issue
  always_comb begin
    for (int p = 0; p < ST_PIPES; p++) begin
      rd_ptr[p] = sample.replay[p].valid ? sample.replay[p].sq_ptr : drive.st_issue_ptr[p];
    end
  end

  // The CSB accepts only what is offered, so its room is gated by the valid
  always_comb begin
    for (int k = 0; k < CSB_INSERT_W; k++) begin
      csb_accept[k] = drive.csb_accept[k] && sample.csb_insert[k].valid;
    end
  end

  hw_lsu_sq u_sq (
      .clk_i            (clk_i),
      .rst_ni           (u_sys.rst_ni),
      .alloc_i          (drive.alloc),
      .ssp_d1_i         (drive.ssp_d1),
      .tail_o           (sample.tail),
      .head_o           (sample.head),
      .free_o           (sample.free),
      .count_o          (sample.count),
      .rob_head_id_i    (drive.rob_head_id),
      .retire_cnt_i     (drive.retire_cnt),
      .flush_valid_i    (drive.flush_valid),
      .flush_rob_id_i   (drive.flush_rob_id),
      .replay_o         (sample.replay),
      .half_req_i       ('0),
      .half_ready_o     (),
      .issue_ready_o    (sample.issue_ready),
      .rd_ptr_i         (rd_ptr),
      .rd_o             (sample.rd),
      .s1_i             (drive.s1),
      .s3_i             (drive.s3),
      .data_valid_i     (drive.data_valid),
      .data_i           (drive.data),
      .dtlb_refill_i    (drive.dtlb_refill),
      .view_o           (sample.view),
      .cmpl_valid_o     (sample.cmpl_valid),
      .cmpl_rob_id_o    (sample.cmpl_rob_id),
      .csb_insert_o     (sample.csb_insert),
      .csb_accept_i     (csb_accept),
      .head_view_o      (sample.head_view),
      .head_done_i      (drive.head_done),
      .committed_empty_o(sample.committed_empty),
      .split_done_i     (1'b0),
      .split_ppn_we_i   (1'b0),
      .split_ppn_lo_i   ('0),
      .split_ppn_hi_i   ('0)
  );

  hw_lsu_fwd u_fwd (
      .clk_i       (clk_i),
      .rst_ni      (u_sys.rst_ni),
      .mode_i      (drive.mode),
      .req_i       (drive.fwd_req),
      .l2_i        (drive.l2),
      .sq_head_i   (sample.head),
      .sq_view_i   (sample.view),
      .csb_result_i(drive.csb_result),
      .l2_wait_o   (sample.l2_wait),
      .false_wait_o(sample.false_wait),
      .result_o    (sample.result)
  );

  // ===========================================================================
  // Testbench step
  // ===========================================================================

  // Outputs are read before this edge updates them, inputs change after it
  always @(posedge clk_i) begin
    if (tests != null && tests.env != null) begin
      tb_sq_drive_t next;
      tests.env.step(sample, u_sys.rst_ni, next);
      drive <= next;
    end
  end

  initial begin
    // DUT assertion failures are counted and reported in the verdict line
    // rather than stopping the run before it
    $c("Verilated::threadContextp()->errorLimit(1000000);");
    drive        = '0;
    u_sys.rst_ni = 1'b0;
    tests        = new(u_sys, MemModel);
    tests.run();
    $finish;
  end

endmodule
