// =============================================================================
// hw_lsu.sv : Headway-LSU top level
// =============================================================================

`include "hw_assert.svh"

module hw_lsu
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic       [DISP_WIDTH-1:0] disp_valid_i,
    input  disp_slot_t [DISP_WIDTH-1:0] disp_slot_i,
    output logic                        disp_ready_o,
    output lq_ptr_t                     lq_tail_o,
    output sq_ptr_t                     sq_tail_o,

    // Load issue
    input  logic      [LD_PIPES-1:0] ld_issue_valid_i,
    input  ld_issue_t [LD_PIPES-1:0] ld_issue_i,
    output logic      [LD_PIPES-1:0] ld_issue_ready_o,

    // Store address issue
    input  logic      [ST_PIPES-1:0] st_issue_valid_i,
    input  st_issue_t [ST_PIPES-1:0] st_issue_i,
    output logic      [ST_PIPES-1:0] st_issue_ready_o,

    // Store data issue
    input logic     [ST_PIPES-1:0] st_data_valid_i,
    input st_data_t [ST_PIPES-1:0] st_data_i,

    // Load writeback
    output logic  [LD_PIPES-1:0] ld_wake_valid_o,
    output preg_t [LD_PIPES-1:0] ld_wake_pdst_o,
    output logic  [LD_PIPES-1:0] ld_wb_valid_o,
    output wb_t   [LD_PIPES-1:0] ld_wb_o,
    output logic  [LD_PIPES-1:0] ld_cancel_valid_o,
    output preg_t [LD_PIPES-1:0] ld_cancel_pdst_o,
    output logic                 late_wb_valid_o,
    output wb_t                  late_wb_o,

    // Completion
    output logic       [CMPL_PORTS-1:0] st_cmpl_valid_o,
    output rob_id_t    [CMPL_PORTS-1:0] st_cmpl_rob_id_o,
    output logic                        head_cmpl_valid_o,
    output head_cmpl_t                  head_cmpl_o,

    // ROB
    input  rob_id_t                       rob_head_id_i,
    input  logic    [LD_RETIRE_CNT_W-1:0] ld_retire_cnt_i,
    input  logic    [ST_RETIRE_CNT_W-1:0] st_retire_cnt_i,
    input  logic                          flush_valid_i,
    input  rob_id_t                       flush_rob_id_i,
    output logic                          replay_valid_o,
    output rob_id_t                       replay_rob_id_o,
    output logic                          head_busy_o,

    // DTLB, ports 0 and 1 for the load pipes, 2 and 3 for the store pipes
    output logic      [TLB_PORTS-1:0] dtlb_req_valid_o,
    output dtlb_req_t [TLB_PORTS-1:0] dtlb_req_o,
    input  dtlb_rsp_t [TLB_PORTS-1:0] dtlb_rsp_i,
    input  logic                      dtlb_refill_i,

    // L1D load
    output logic        [LD_PIPES-1:0] l1d_ld_req_valid_o,
    output l1d_ld_req_t [LD_PIPES-1:0] l1d_ld_req_o,
    output logic        [LD_PIPES-1:0] l1d_ld_tag_valid_o,
    output l1d_ld_tag_t [LD_PIPES-1:0] l1d_ld_tag_o,
    input  logic        [LD_PIPES-1:0] l1d_ld_rsp_valid_i,
    input  l1d_ld_rsp_t [LD_PIPES-1:0] l1d_ld_rsp_i,
    input  logic                       l1d_mshr_free_i,
    input  logic                       l1d_idle_i,

    // L1D miss data
    input  logic      l1d_fill_valid_i,
    input  l1d_fill_t l1d_fill_i,
    output logic      l1d_fill_ready_o,

    // L1D write
    output logic     l1d_wr_valid_o,
    output l1d_wr_t  l1d_wr_o,
    input  logic     l1d_wr_ready_i,
    input  logic     l1d_wr_done_valid_i,
    input  csb_idx_t l1d_wr_done_id_i,

    // L1D write prefetch
    output logic       [ST_PIPES-1:0] l1d_pf_valid_o,
    output line_addr_t [ST_PIPES-1:0] l1d_pf_line_o,

    // L1D atomic
    output logic         l1d_amo_valid_o,
    output l1d_amo_req_t l1d_amo_o,
    input  logic         l1d_amo_ready_i,
    input  logic         l1d_amo_rsp_valid_i,
    input  l1d_amo_rsp_t l1d_amo_rsp_i,

    // L1D invalidation and eviction
    input logic       l1d_inv_valid_i,
    input line_addr_t l1d_inv_line_i,

    // Registers
    input  logic     reg_req_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    output xdata_t   reg_rsp_rdata_o
);

  // ===========================================================================
  // Internal nets
  // ===========================================================================

  disp_alloc_t  [DISP_WIDTH-1:0] alloc;
  ssp_d1_t      [DISP_WIDTH-1:0] ssp_d1;
  logic                          ssp_hold;
  pred_mode_e                    pred_mode;
  logic         [CTRL_PERIOD_W-1:0] clear_period;

  lq_ptr_t                       lq_head;
  lq_cnt_t                       lq_free;
  lq_cnt_t                       lq_count;
  sq_ptr_t                       sq_head;
  sq_cnt_t                       sq_free;
  sq_cnt_t                       sq_count;
  logic                          sq_committed_empty;

  lq_replay_t   [LD_PIPES-1:0]   lq_replay;
  lq_ptr_t      [LD_PIPES-1:0]   lq_rd_ptr;
  lq_rd_t       [LD_PIPES-1:0]   lq_rd;
  logic         [LQ_DEPTH-1:0]   lq_owed;
  lq_barrier_t                   lq_barrier;
  ld_l2_t       [LD_PIPES-1:0]   ld_l2;
  logic         [LD_PIPES-1:0]   ld_l2_half;
  logic         [LD_PIPES-1:0]   fwd_l2_wait;
  ld_take_t     [LD_PIPES-1:0]   ld_l3_take;
  ld_l4_t       [LD_PIPES-1:0]   ld_l4;
  logic         [LD_PIPES-1:0]   ld_l4_pass;
  fwd_req_t     [LD_PIPES-1:0]   fwd_req;
  fwd_result_t  [LD_PIPES-1:0]   fwd_result;
  logic         [LD_PIPES-1:0]   fwd_false_wait;
  csb_search1_t [LD_PIPES-1:0]   csb_search;
  csb_result_t  [LD_PIPES-1:0]   csb_result;

  st_replay_t   [ST_PIPES-1:0]   sq_replay;
  sq_ptr_t      [ST_PIPES-1:0]   sq_rd_ptr;
  sq_rd_t       [ST_PIPES-1:0]   sq_rd;
  st_s1_t       [ST_PIPES-1:0]   st_s1;
  st_search_t   [ST_PIPES-1:0]   st_search;
  sq_replay_t   [ST_PIPES-1:0]   st_s3;
  logic                          st_addr_pulse;
  sq_view_t     [SQ_DEPTH-1:0]   sq_view;
  csb_insert_t  [CSB_INSERT_W-1:0] csb_insert;
  logic         [CSB_INSERT_W-1:0] csb_accept;
  logic         [CSB_DEPTH-1:0]  csb_valid;
  logic         [CSB_DEPTH-1:0]  csb_load_wait;
  logic                          csb_drain;
  logic                          csb_empty;
  logic         [CSB_IDX_W:0]    csb_count;
  logic                          l1d_online;

  lq_squash_t                    lq_squash;
  lq_head_t                      lq_head_view;
  logic                          lq_head_done;
  sq_head_t                      sq_head_view;
  logic                          sq_head_done;
  late_req_t                     late_req;
  logic                          late_gnt;
  lq_replay_t                    ld_half_req;
  logic                          ld_half_ready;
  half_rsp_t    [LD_PIPES-1:0]   ld_half;
  st_replay_t                    st_half_req;
  logic                          st_half_ready;
  half_rsp_t    [ST_PIPES-1:0]   st_half;
  logic                          split_done;
  logic                          split_ppn_we;
  ppn_t                          split_ppn_lo;
  ppn_t                          split_ppn_hi;
  logic                          unused_half;

  lsu_events_t                   events;
  logic                          late_killed;

  // ===========================================================================
  // Dispatch and store-set predictor
  // ===========================================================================

  hw_lsu_dispatch u_dispatch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .disp_valid_i (disp_valid_i),
      .disp_slot_i  (disp_slot_i),
      .disp_ready_o (disp_ready_o),
      .flush_valid_i(flush_valid_i),
      .hold_i       (ssp_hold),
      .lq_tail_i    (lq_tail_o),
      .sq_tail_i    (sq_tail_o),
      .lq_free_i    (lq_free),
      .sq_free_i    (sq_free),
      .alloc_o      (alloc)
  );

  hw_lsu_ssp u_ssp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mode_i        (pred_mode),
      .clear_period_i(clear_period),
      .alloc_i       (alloc),
      .rob_head_id_i (rob_head_id_i),
      .flush_valid_i (flush_valid_i),
      .flush_rob_id_i(flush_rob_id_i),
      .sq_head_i     (sq_head),
      .sq_view_i     (sq_view),
      .train_valid_i (lq_squash.valid && lq_squash.violation),
      .train_i       (lq_squash.train),
      .d1_o          (ssp_d1),
      .hold_o        (ssp_hold)
  );

  // ===========================================================================
  // Load queue
  // ===========================================================================

  hw_lsu_lq #(
      .MemModel(MemModel)
  ) u_lq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .ssp_d1_i       (ssp_d1),
      .tail_o         (lq_tail_o),
      .head_o         (lq_head),
      .free_o         (lq_free),
      .count_o        (lq_count),
      .rob_head_id_i  (rob_head_id_i),
      .retire_cnt_i   (ld_retire_cnt_i),
      .flush_valid_i  (flush_valid_i),
      .flush_rob_id_i (flush_rob_id_i),
      .replay_o       (lq_replay),
      .half_req_i     (ld_half_req),
      .half_ready_o   (ld_half_ready),
      .issue_ready_o  (ld_issue_ready_o),
      .rd_ptr_i       (lq_rd_ptr),
      .rd_o           (lq_rd),
      .owed_o         (lq_owed),
      .barrier_o      (lq_barrier),
      .l2_i           (ld_l2),
      .l2_half_i      (ld_l2_half),
      .l2_wait_i      (fwd_l2_wait),
      .l3_take_i      (ld_l3_take),
      .l3_fwd_i       (fwd_result),
      .l4_i           (ld_l4),
      .l4_pass_i      (ld_l4_pass),
      .sq_head_i      (sq_head),
      .sq_view_i      (sq_view),
      .csb_valid_i    (csb_valid),
      .csb_wait_o     (csb_load_wait),
      .st_addr_pulse_i(st_addr_pulse),
      .dtlb_refill_i  (dtlb_refill_i),
      .mshr_free_i    (l1d_mshr_free_i),
      .l1d_online_i   (l1d_online),
      .st_search_i    (st_search),
      .inv_valid_i    (l1d_inv_valid_i),
      .inv_line_i     (l1d_inv_line_i),
      .fill_valid_i   (l1d_fill_valid_i),
      .fill_i         (l1d_fill_i),
      .fill_ready_o   (l1d_fill_ready_o),
      .late_req_i     (late_req),
      .late_gnt_o     (late_gnt),
      .late_wb_valid_o(late_wb_valid_o),
      .late_wb_o      (late_wb_o),
      .squash_o       (lq_squash),
      .head_view_o    (lq_head_view),
      .head_done_i    (lq_head_done)
  );

  assign replay_valid_o  = lq_squash.valid;
  assign replay_rob_id_o = lq_squash.rob_id;

  // ===========================================================================
  // Store queue, forwarding and committed store buffer
  // ===========================================================================

  hw_lsu_sq u_sq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc),
      .ssp_d1_i         (ssp_d1),
      .tail_o           (sq_tail_o),
      .head_o           (sq_head),
      .free_o           (sq_free),
      .count_o          (sq_count),
      .rob_head_id_i    (rob_head_id_i),
      .retire_cnt_i     (st_retire_cnt_i),
      .flush_valid_i    (flush_valid_i),
      .flush_rob_id_i   (flush_rob_id_i),
      .replay_o         (sq_replay),
      .half_req_i       (st_half_req),
      .half_ready_o     (st_half_ready),
      .issue_ready_o    (st_issue_ready_o),
      .rd_ptr_i         (sq_rd_ptr),
      .rd_o             (sq_rd),
      .s1_i             (st_s1),
      .s3_i             (st_s3),
      .data_valid_i     (st_data_valid_i),
      .data_i           (st_data_i),
      .dtlb_refill_i    (dtlb_refill_i),
      .view_o           (sq_view),
      .cmpl_valid_o     (st_cmpl_valid_o),
      .cmpl_rob_id_o    (st_cmpl_rob_id_o),
      .csb_insert_o     (csb_insert),
      .csb_accept_i     (csb_accept),
      .head_view_o      (sq_head_view),
      .head_done_i      (sq_head_done),
      .committed_empty_o(sq_committed_empty),
      .split_done_i     (split_done),
      .split_ppn_we_i   (split_ppn_we),
      .split_ppn_lo_i   (split_ppn_lo),
      .split_ppn_hi_i   (split_ppn_hi)
  );

  hw_lsu_fwd u_fwd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mode_i      (pred_mode),
      .req_i       (fwd_req),
      .l2_i        (ld_l2),
      .sq_head_i   (sq_head),
      .sq_view_i   (sq_view),
      .csb_result_i(csb_result),
      .l2_wait_o   (fwd_l2_wait),
      .result_o    (fwd_result),
      .false_wait_o(fwd_false_wait)
  );

  hw_lsu_csb #(
      .MemModel(MemModel)
  ) u_csb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .insert_i        (csb_insert),
      .accept_o        (csb_accept),
      .search1_i       (csb_search),
      .search2_i       (ld_l2),
      .result_o        (csb_result),
      .load_wait_i     (csb_load_wait),
      .drain_req_i     (csb_drain),
      .valid_o         (csb_valid),
      .empty_o         (csb_empty),
      .count_o         (csb_count),
      .l1d_wr_valid_o  (l1d_wr_valid_o),
      .l1d_wr_o        (l1d_wr_o),
      .l1d_wr_ready_i  (l1d_wr_ready_i),
      .l1d_done_valid_i(l1d_wr_done_valid_i),
      .l1d_done_id_i   (l1d_wr_done_id_i),
      .l1d_idle_i      (l1d_idle_i),
      .l1d_online_o    (l1d_online)
  );

  // ===========================================================================
  // Load pipes
  // ===========================================================================

  // The halves of a split access run in pipe 0 alone. The other pipes drop the
  // half fields of their replays, so that synthesis removes the logic behind
  // them rather than tying it off at the unit's ports.
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_ld_pipe
    hw_lsu_ld_pipe #(
        .TakesHalves(p == 0)
    ) u_ld_pipe (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .issue_valid_i   (ld_issue_valid_i[p] && ld_issue_ready_o[p]),
        .issue_i         (ld_issue_i[p]),
        .replay_i        (lq_replay[p]),
        .lq_rd_ptr_o     (lq_rd_ptr[p]),
        .lq_rd_i         (lq_rd[p]),
        .lq_head_i       (lq_head),
        .owed_i          (lq_owed),
        .barrier_i       (lq_barrier),
        .mode_i          (pred_mode),
        .rob_head_id_i   (rob_head_id_i),
        .flush_valid_i   (flush_valid_i),
        .flush_rob_id_i  (flush_rob_id_i),
        .dtlb_req_valid_o(dtlb_req_valid_o[p]),
        .dtlb_req_o      (dtlb_req_o[p]),
        .dtlb_rsp_i      (dtlb_rsp_i[p]),
        .dtlb_refill_i   (dtlb_refill_i),
        .l1d_req_valid_o (l1d_ld_req_valid_o[p]),
        .l1d_req_o       (l1d_ld_req_o[p]),
        .l1d_tag_valid_o (l1d_ld_tag_valid_o[p]),
        .l1d_tag_o       (l1d_ld_tag_o[p]),
        .l1d_rsp_valid_i (l1d_ld_rsp_valid_i[p]),
        .l1d_rsp_i       (l1d_ld_rsp_i[p]),
        .mshr_free_i     (l1d_mshr_free_i),
        .l1d_online_i    (l1d_online),
        .fwd_req_o       (fwd_req[p]),
        .csb_search_o    (csb_search[p]),
        .l2_o            (ld_l2[p]),
        .l2_half_o       (ld_l2_half[p]),
        .fwd_result_i    (fwd_result[p]),
        .inv_valid_i     (l1d_inv_valid_i),
        .inv_line_i      (l1d_inv_line_i),
        .st_addr_pulse_i (st_addr_pulse),
        .wake_valid_o    (ld_wake_valid_o[p]),
        .wake_pdst_o     (ld_wake_pdst_o[p]),
        .wb_valid_o      (ld_wb_valid_o[p]),
        .wb_o            (ld_wb_o[p]),
        .cancel_valid_o  (ld_cancel_valid_o[p]),
        .cancel_pdst_o   (ld_cancel_pdst_o[p]),
        .l3_take_o       (ld_l3_take[p]),
        .l4_o            (ld_l4[p]),
        .l4_pass_o       (ld_l4_pass[p]),
        .half_o          (ld_half[p])
    );
  end

  // ===========================================================================
  // Store address pipes
  // ===========================================================================

  for (genvar p = 0; p < ST_PIPES; p++) begin : g_st_pipe
    hw_lsu_st_pipe #(
        .TakesHalves(p == 0)
    ) u_st_pipe (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .issue_valid_i   (st_issue_valid_i[p] && st_issue_ready_o[p]),
        .issue_i         (st_issue_i[p]),
        .replay_i        (sq_replay[p]),
        .sq_rd_ptr_o     (sq_rd_ptr[p]),
        .sq_rd_i         (sq_rd[p]),
        .rob_head_id_i   (rob_head_id_i),
        .flush_valid_i   (flush_valid_i),
        .flush_rob_id_i  (flush_rob_id_i),
        .dtlb_req_valid_o(dtlb_req_valid_o[LD_PIPES+p]),
        .dtlb_req_o      (dtlb_req_o[LD_PIPES+p]),
        .dtlb_rsp_i      (dtlb_rsp_i[LD_PIPES+p]),
        .dtlb_refill_i   (dtlb_refill_i),
        .s1_o            (st_s1[p]),
        .search_o        (st_search[p]),
        .s3_o            (st_s3[p]),
        .l1d_online_i    (l1d_online),
        .pf_valid_o      (l1d_pf_valid_o[p]),
        .pf_line_o       (l1d_pf_line_o[p]),
        .half_o          (st_half[p])
    );
  end

  always_comb begin
    st_addr_pulse = 1'b0;
    for (int p = 0; p < ST_PIPES; p++) begin
      st_addr_pulse |= st_s1[p].valid && !st_s1[p].tlb_miss && !st_s1[p].exc;
    end
  end

  // ===========================================================================
  // Ordering and atomics
  // ===========================================================================

  hw_lsu_order #(
      .MemModel(MemModel)
  ) u_order (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rob_head_id_i       (rob_head_id_i),
      .flush_valid_i       (flush_valid_i),
      .flush_rob_id_i      (flush_rob_id_i),
      .lq_head_i           (lq_head_view),
      .lq_head_done_o      (lq_head_done),
      .sq_head_i           (sq_head_view),
      .sq_head_done_o      (sq_head_done),
      .sq_committed_empty_i(sq_committed_empty),
      .csb_empty_i         (csb_empty),
      .csb_drain_o         (csb_drain),
      .l1d_online_i        (l1d_online),
      .inv_valid_i         (l1d_inv_valid_i),
      .inv_line_i          (l1d_inv_line_i),
      .amo_valid_o         (l1d_amo_valid_o),
      .amo_o               (l1d_amo_o),
      .amo_ready_i         (l1d_amo_ready_i),
      .amo_rsp_valid_i     (l1d_amo_rsp_valid_i),
      .amo_rsp_i           (l1d_amo_rsp_i),
      .late_req_o          (late_req),
      .late_gnt_i          (late_gnt),
      .ld_half_req_o       (ld_half_req),
      .ld_half_ready_i     (ld_half_ready),
      .ld_half_i           (ld_half[0]),
      .fill_take_i         (l1d_fill_valid_i && l1d_fill_ready_o),
      .fill_i              (l1d_fill_i),
      .st_half_req_o       (st_half_req),
      .st_half_ready_i     (st_half_ready),
      .st_half_i           (st_half[0]),
      .split_done_o        (split_done),
      .split_ppn_we_o      (split_ppn_we),
      .split_ppn_lo_o      (split_ppn_lo),
      .split_ppn_hi_o      (split_ppn_hi),
      .head_cmpl_valid_o   (head_cmpl_valid_o),
      .head_cmpl_o         (head_cmpl_o),
      .head_busy_o         (head_busy_o)
  );

  // Split halves run on pipe 0 only
  assign unused_half = ^{ld_half[LD_PIPES-1:1], st_half[ST_PIPES-1:1]};

  // ===========================================================================
  // Registers and event counters
  // ===========================================================================

  // A writeback that the flush of its own cycle kills is not counted
  assign late_killed = flush_valid_i && rob_killed(late_wb_o.rob_id, flush_rob_id_i, rob_head_id_i);

  always_comb begin
    events = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      events.loads[p]       = ld_l4[p].valid && ld_l4[p].done;
      events.forwards[p]    = ld_l4[p].valid && ld_l4[p].done
                              && (ld_l4[p].fwd_valid || ld_l4[p].fwd_csb);
      events.misses[p]      = ld_l4[p].owed_set && (ld_l4[p].valid || ld_half[p].valid);
      events.pred_waits[p]  = ld_l4[p].valid && !ld_l4[p].done
                              && (ld_l4[p].wait_reason == WAIT_DEP);
      events.false_waits[p] = ld_l4[p].valid && ld_l4[p].dep_waited && fwd_false_wait[p];
      events.replay_reason[p] = (ld_l4[p].valid && !ld_l4[p].done) ? ld_l4[p].wait_reason
                                                                    : WAIT_NONE;
    end
    events.late_loads   = late_wb_valid_o && !late_killed;
    events.stores       = st_cmpl_valid_o;
    events.violations   = lq_squash.valid && lq_squash.violation;
    events.inv_squashes = lq_squash.valid && !lq_squash.violation;
  end

  hw_lsu_csr #(
      .MemModel(MemModel)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (reg_req_valid_i),
      .req_i         (reg_req_i),
      .rsp_valid_o   (reg_rsp_valid_o),
      .rsp_rdata_o   (reg_rsp_rdata_o),
      .events_i      (events),
      .lq_count_i    (lq_count),
      .sq_count_i    (sq_count),
      .csb_count_i   (csb_count),
      .l1d_online_i  (l1d_online),
      .mode_o        (pred_mode),
      .clear_period_o(clear_period)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT(a_cmpl_at_head, head_cmpl_valid_o |-> (head_cmpl_o.rob_id == rob_head_id_i))
  `HW_ASSERT_NEVER(a_l1d_request_offline,
                   !l1d_online && ((l1d_ld_req_valid_o != '0) || l1d_wr_valid_o || l1d_amo_valid_o
                                   || (l1d_pf_valid_o != '0)))
  `HW_ASSERT_NEVER(a_fill_ready_late_held, l1d_fill_ready_o && late_req.busy)

endmodule
