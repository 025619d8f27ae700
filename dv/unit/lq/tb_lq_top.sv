// =============================================================================
// tb_lq_top.sv : load queue unit testbench top
// =============================================================================

module tb_lq_top
  import hw_lsu_pkg::*;
  import tb_lq_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
);

  localparam realtime HalfPeriod = 1ns;

  logic    clk_i;
  tb_lq_if u_if (.clk_i(clk_i));

  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  hw_lsu_lq #(
      .MemModel(MemModel)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (u_if.rst_ni),
      .alloc_i        (u_if.alloc),
      .ssp_d1_i       (u_if.ssp_d1),
      .tail_o         (u_if.tail),
      .head_o         (u_if.head),
      .free_o         (u_if.free),
      .count_o        (u_if.count),
      .rob_head_id_i  (u_if.rob_head_id),
      .retire_cnt_i   (u_if.retire_cnt),
      .flush_valid_i  (u_if.flush_valid),
      .flush_rob_id_i (u_if.flush_rob_id),
      .half_req_i     ('0),
      .half_ready_o   (),
      .replay_o       (u_if.replay),
      .issue_ready_o  (u_if.issue_ready),
      .rd_ptr_i       (u_if.rd_ptr),
      .rd_o           (u_if.rd),
      .owed_o         (u_if.owed),
      .barrier_o      (u_if.barrier),
      .l2_i           (u_if.l2),
      .l2_half_i      ('0),
      .l2_wait_i      (u_if.l2_wait),
      .l3_take_i      (u_if.l3_take),
      .l3_fwd_i       (u_if.l3_fwd),
      .l4_i           (u_if.l4),
      .l4_pass_i      (u_if.l4_pass),
      .sq_head_i      (u_if.sq_head),
      .sq_view_i      (u_if.sq_view),
      .csb_valid_i    (u_if.csb_valid),
      .csb_wait_o     (u_if.csb_wait),
      .st_addr_pulse_i(u_if.st_addr_pulse),
      .dtlb_refill_i  (u_if.dtlb_refill),
      .mshr_free_i    (u_if.mshr_free),
      .l1d_online_i   (u_if.l1d_online),
      .st_search_i    (u_if.st_search),
      .inv_valid_i    (u_if.inv_valid),
      .inv_line_i     (u_if.inv_line),
      .fill_valid_i   (u_if.fill_valid),
      .fill_i         (u_if.fill),
      .fill_ready_o   (u_if.fill_ready),
      .late_req_i     (u_if.late_req),
      .late_gnt_o     (u_if.late_gnt),
      .late_wb_valid_o(u_if.late_wb_valid),
      .late_wb_o      (u_if.late_wb),
      .squash_o       (u_if.squash),
      .head_view_o    (u_if.head_view),
      .head_done_i    (u_if.head_done)
  );

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    tb_lq_directed tests;
    string      name;
    int unsigned seed;

    if (!$value$plusargs("TEST=%s", name)) name = "random_traffic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    tests = new(u_if, MemModel, name, seed);
    tests.run();
    $finish;
  end

endmodule
