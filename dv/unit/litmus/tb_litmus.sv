// =============================================================================
// tb_litmus.sv : two LSU instances on one coherent memory
// =============================================================================

module tb_litmus
  import hw_lsu_pkg::*;
  import tb_pkg::*;
  import litmus_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
);

  localparam realtime HalfPeriod = 1.25ns;
  localparam longint MaxCycles = 2_000_000;

  logic                                            clk_i;
  logic                                            rst_ni;
  bit                                              running;
  litmus_bench                                     bench;
  tb_drive_t          [LITMUS_HARTS-1:0]           drive;
  tb_retire_plan_t    [LITMUS_HARTS-1:0]           retire_plan;
  tb_drive_t          [LITMUS_HARTS-1:0]           rob_drive;
  wire tb_sample_t    [LITMUS_HARTS-1:0]           sample;
  logic               [LITMUS_HARTS-1:0]           flush_valid;
  tb_tlb_view_t       [LITMUS_HARTS-1:0]           tlb_view;
  logic               [LITMUS_HARTS-1:0][TLB_PORTS-1:0] tlb_miss;

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // ===========================================================================
  // Harts
  // ===========================================================================

  for (genvar h = 0; h < LITMUS_HARTS; h++) begin : g_hart

    // The ROB holds back a flush of its head while head_busy_o is high
    assign flush_valid[h] = drive[h].flush_valid &&
        !(sample[h].head_busy && drive[h].flush_rob_id == drive[h].rob_head_id);

    // The ROB counts the completions of this cycle and holds back a load
    // named by the replay request of this cycle
    assign rob_drive[h] = tb_retire_counts(drive[h], retire_plan[h], sample[h]);

    hw_lsu #(
        .MemModel(MemModel)
    ) u_dut (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .disp_valid_i       (drive[h].disp_valid),
        .disp_slot_i        (drive[h].disp_slot),
        .disp_ready_o       (sample[h].disp_ready),
        .lq_tail_o          (sample[h].lq_tail),
        .sq_tail_o          (sample[h].sq_tail),
        .ld_issue_valid_i   (drive[h].ld_issue_valid),
        .ld_issue_i         (drive[h].ld_issue),
        .ld_issue_ready_o   (sample[h].ld_issue_ready),
        .st_issue_valid_i   (drive[h].st_issue_valid),
        .st_issue_i         (drive[h].st_issue),
        .st_issue_ready_o   (sample[h].st_issue_ready),
        .st_data_valid_i    (drive[h].st_data_valid),
        .st_data_i          (drive[h].st_data),
        .ld_wake_valid_o    (sample[h].ld_wake_valid),
        .ld_wake_pdst_o     (sample[h].ld_wake_pdst),
        .ld_wb_valid_o      (sample[h].ld_wb_valid),
        .ld_wb_o            (sample[h].ld_wb),
        .ld_cancel_valid_o  (sample[h].ld_cancel_valid),
        .ld_cancel_pdst_o   (sample[h].ld_cancel_pdst),
        .late_wb_valid_o    (sample[h].late_wb_valid),
        .late_wb_o          (sample[h].late_wb),
        .st_cmpl_valid_o    (sample[h].st_cmpl_valid),
        .st_cmpl_rob_id_o   (sample[h].st_cmpl_rob_id),
        .head_cmpl_valid_o  (sample[h].head_cmpl_valid),
        .head_cmpl_o        (sample[h].head_cmpl),
        .rob_head_id_i      (drive[h].rob_head_id),
        .ld_retire_cnt_i    (rob_drive[h].ld_retire_cnt),
        .st_retire_cnt_i    (rob_drive[h].st_retire_cnt),
        .flush_valid_i      (flush_valid[h]),
        .flush_rob_id_i     (drive[h].flush_rob_id),
        .replay_valid_o     (sample[h].replay_valid),
        .replay_rob_id_o    (sample[h].replay_rob_id),
        .head_busy_o        (sample[h].head_busy),
        .dtlb_req_valid_o   (sample[h].dtlb_req_valid),
        .dtlb_req_o         (sample[h].dtlb_req),
        .dtlb_rsp_i         (sample[h].dtlb_rsp),
        .dtlb_refill_i      (drive[h].dtlb_refill),
        .l1d_ld_req_valid_o (sample[h].l1d_ld_req_valid),
        .l1d_ld_req_o       (sample[h].l1d_ld_req),
        .l1d_ld_tag_valid_o (sample[h].l1d_ld_tag_valid),
        .l1d_ld_tag_o       (sample[h].l1d_ld_tag),
        .l1d_ld_rsp_valid_i (drive[h].l1d_ld_rsp_valid),
        .l1d_ld_rsp_i       (drive[h].l1d_ld_rsp),
        .l1d_mshr_free_i    (drive[h].l1d_mshr_free),
        .l1d_idle_i         (drive[h].l1d_idle),
        .l1d_fill_valid_i   (drive[h].l1d_fill_valid),
        .l1d_fill_i         (drive[h].l1d_fill),
        .l1d_fill_ready_o   (sample[h].l1d_fill_ready),
        .l1d_wr_valid_o     (sample[h].l1d_wr_valid),
        .l1d_wr_o           (sample[h].l1d_wr),
        .l1d_wr_ready_i     (drive[h].l1d_wr_ready),
        .l1d_wr_done_valid_i(drive[h].l1d_wr_done_valid),
        .l1d_wr_done_id_i   (drive[h].l1d_wr_done_id),
        .l1d_pf_valid_o     (sample[h].l1d_pf_valid),
        .l1d_pf_line_o      (sample[h].l1d_pf_line),
        .l1d_amo_valid_o    (sample[h].l1d_amo_valid),
        .l1d_amo_o          (sample[h].l1d_amo),
        .l1d_amo_ready_i    (drive[h].l1d_amo_ready),
        .l1d_amo_rsp_valid_i(drive[h].l1d_amo_rsp_valid),
        .l1d_amo_rsp_i      (drive[h].l1d_amo_rsp),
        .l1d_inv_valid_i    (drive[h].l1d_inv_valid),
        .l1d_inv_line_i     (drive[h].l1d_inv_line),
        .reg_req_valid_i    (drive[h].reg_req_valid),
        .reg_req_i          (drive[h].reg_req),
        .reg_rsp_valid_o    (sample[h].reg_rsp_valid),
        .reg_rsp_rdata_o    (sample[h].reg_rsp_rdata)
    );

    // DTLB answer from the installed pages, missing where the hart model says so
    for (genvar p = 0; p < TLB_PORTS; p++) begin : g_dtlb
      assign sample[h].dtlb_rsp[p] =
          tlb_miss[h][p] ? '0 : tb_tlb_lookup(tlb_view[h], sample[h].dtlb_req[p]);
    end

    tb_protocol_checker u_checker (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .disp_valid_i      (drive[h].disp_valid),
        .disp_slot_i       (drive[h].disp_slot),
        .disp_ready_o      (sample[h].disp_ready),
        .lq_tail_o         (sample[h].lq_tail),
        .sq_tail_o         (sample[h].sq_tail),
        .ld_issue_valid_i  (drive[h].ld_issue_valid),
        .ld_issue_i        (drive[h].ld_issue),
        .ld_issue_ready_o  (sample[h].ld_issue_ready),
        .st_issue_valid_i  (drive[h].st_issue_valid),
        .st_issue_i        (drive[h].st_issue),
        .st_issue_ready_o  (sample[h].st_issue_ready),
        .ld_wake_valid_o   (sample[h].ld_wake_valid),
        .ld_wake_pdst_o    (sample[h].ld_wake_pdst),
        .ld_wb_valid_o     (sample[h].ld_wb_valid),
        .ld_wb_o           (sample[h].ld_wb),
        .ld_cancel_valid_o (sample[h].ld_cancel_valid),
        .ld_cancel_pdst_o  (sample[h].ld_cancel_pdst),
        .late_wb_valid_o   (sample[h].late_wb_valid),
        .st_cmpl_valid_o   (sample[h].st_cmpl_valid),
        .head_cmpl_valid_o (sample[h].head_cmpl_valid),
        .head_cmpl_o       (sample[h].head_cmpl),
        .rob_head_id_i     (drive[h].rob_head_id),
        .ld_retire_cnt_i   (rob_drive[h].ld_retire_cnt),
        .flush_valid_i     (flush_valid[h]),
        .flush_rob_id_i    (drive[h].flush_rob_id),
        .flush_request_i   (drive[h].flush_valid),
        .replay_valid_o    (sample[h].replay_valid),
        .replay_rob_id_o   (sample[h].replay_rob_id),
        .head_busy_o       (sample[h].head_busy),
        .dtlb_req_valid_o  (sample[h].dtlb_req_valid),
        .dtlb_req_o        (sample[h].dtlb_req),
        .dtlb_rsp_i        (sample[h].dtlb_rsp),
        .l1d_ld_req_valid_o(sample[h].l1d_ld_req_valid),
        .l1d_ld_tag_valid_o(sample[h].l1d_ld_tag_valid),
        .l1d_fill_valid_i  (drive[h].l1d_fill_valid),
        .l1d_fill_i        (drive[h].l1d_fill),
        .l1d_fill_ready_o  (sample[h].l1d_fill_ready),
        .l1d_wr_valid_o    (sample[h].l1d_wr_valid),
        .l1d_wr_o          (sample[h].l1d_wr),
        .l1d_wr_ready_i    (drive[h].l1d_wr_ready),
        .l1d_pf_valid_o    (sample[h].l1d_pf_valid),
        .l1d_amo_valid_o   (sample[h].l1d_amo_valid),
        .l1d_amo_o         (sample[h].l1d_amo),
        .l1d_amo_ready_i   (drive[h].l1d_amo_ready),
        .reg_req_valid_i   (drive[h].reg_req_valid),
        .reg_rsp_valid_o   (sample[h].reg_rsp_valid)
    );

  end

  // ===========================================================================
  // Models, stepped on every edge after reset
  // ===========================================================================

  // Outputs are read before this edge updates them, inputs change after it
  always @(posedge clk_i) begin
    if (running) begin
      tb_drive_t [LITMUS_HARTS-1:0] applied;
      tb_drive_t [LITMUS_HARTS-1:0] next;
      applied = rob_drive;
      for (int h = 0; h < LITMUS_HARTS; h++) applied[h].flush_valid = flush_valid[h];
      bench.step(sample, applied, next);
      drive <= next;
      for (int h = 0; h < LITMUS_HARTS; h++) begin
        retire_plan[h] <= bench.harts[h].plan_cur;
        tlb_miss[h] <= bench.harts[h].tlb_miss;
        tlb_view[h] <= bench.harts[h].tlb_view;
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  // Reset falls from a known high level, because a line that random
  // initialization starts low gives the flops no edge to reset on
  initial begin
    string name;
    string variant;
    string verdict;
    drive    = '0;
    retire_plan = '0;
    tlb_miss = '0;
    for (int h = 0; h < LITMUS_HARTS; h++) tlb_view[h] = '0;
    running = 1'b0;
    rst_ni  = 1'b1;
    #0.1ns;
    rst_ni   = 1'b0;
    bench    = new(MemModel);
    litmus_trace_on = bench.trace_on;
    verdict  = "";

    if (bench.test == "model_tables") begin
      if (!bench.model_tables()) verdict = "model disagrees with a published table";
    end else if (!bench.parse(name, variant)) begin
      verdict = $sformatf("no test named %s", bench.test);
    end else begin
      bench.shape = litmus_build(name, variant);
      bench.model = new(MemModel);
      bench.model.enumerate(bench.shape);
      if (!bench.check_model(bench.shape, bench.model)) begin
        verdict = "model disagrees with the published table";
      end else begin
        repeat (5) @(posedge clk_i);
        #(HalfPeriod / 2) rst_ni = 1'b1;
        running = 1'b1;
        while (!bench.finished() && tb_cycle < MaxCycles) @(posedge clk_i);
        running = 1'b0;
        bench.report();
        if (!bench.finished()) verdict = $sformatf("no end after %0d cycles", MaxCycles);
        else if (bench.failure != "") verdict = bench.failure;
        else if (tb_errors != 0) verdict = $sformatf("%0d errors", tb_errors);
      end
    end

    if (verdict == "") $display("PASS %s %s", bench.test, bench.build_name);
    else $display("FAIL %s %s (%s)", bench.test, bench.build_name, verdict);
    $finish;
  end

endmodule
