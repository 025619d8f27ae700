// =============================================================================
// hw_lsu_ld_pipe.sv : load pipe from issue to writeback
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_ld_pipe
  import hw_lsu_pkg::*;
#(
    parameter bit TakesHalves = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue and replay
    input logic       issue_valid_i,
    input ld_issue_t  issue_i,
    input lq_replay_t replay_i,

    // Load queue
    output lq_ptr_t                    lq_rd_ptr_o,
    input  lq_rd_t                     lq_rd_i,
    input  lq_ptr_t                    lq_head_i,
    input  logic        [LQ_DEPTH-1:0] owed_i,
    input  lq_barrier_t                barrier_i,
    input  pred_mode_e                 mode_i,

    // ROB
    input rob_id_t rob_head_id_i,
    input logic    flush_valid_i,
    input rob_id_t flush_rob_id_i,

    // DTLB
    output logic      dtlb_req_valid_o,
    output dtlb_req_t dtlb_req_o,
    input  dtlb_rsp_t dtlb_rsp_i,
    input  logic      dtlb_refill_i,

    // L1D
    output logic        l1d_req_valid_o,
    output l1d_ld_req_t l1d_req_o,
    output logic        l1d_tag_valid_o,
    output l1d_ld_tag_t l1d_tag_o,
    input  logic        l1d_rsp_valid_i,
    input  l1d_ld_rsp_t l1d_rsp_i,
    input  logic        mshr_free_i,
    input  logic        l1d_online_i,

    // Store queue and CSB search
    output fwd_req_t     fwd_req_o,
    output csb_search1_t csb_search_o,
    output ld_l2_t       l2_o,
    output logic         l2_half_o,
    input  fwd_result_t  fwd_result_i,

    // Invalidation and store address events
    input logic       inv_valid_i,
    input line_addr_t inv_line_i,
    input logic       st_addr_pulse_i,

    // Writeback
    output logic     wake_valid_o,
    output preg_t    wake_pdst_o,
    output logic     wb_valid_o,
    output wb_t      wb_o,
    output logic     cancel_valid_o,
    output preg_t    cancel_pdst_o,
    output ld_take_t l3_take_o,
    output ld_l4_t   l4_o,
    output logic     l4_pass_o,

    // Split load half at the ROB head
    output half_rsp_t half_o
);

  // ===========================================================================
  // Types and state
  // ===========================================================================

  typedef struct packed {
    lq_ptr_t    lq_ptr;
    mem_op_e    op;
    mem_size_e  size;
    logic       is_unsigned;
    preg_t      pdst;
    rob_id_t    rob_id;
    vpn_t       page;         // physical page in the low bits once translated
    page_ofs_t  offset;
    logic       split;
    logic       half;
    logic       probe;        // split half that only translates its page
    logic       translated;
    logic       exc;
    exc_cause_e cause;
    logic       dep_waited;
  } ld_ctx_t;

  typedef logic [DWORD_OFS_W-1:0] byte_ofs_t;
  typedef logic [LQ_IDX_W:0] lq_dist_t;

  typedef struct packed {
    logic refill;
    logic mshr_free;
    logic st_addr;
  } wake_seen_t;

  // L0
  logic       l0_replay;
  logic       l0_half;
  logic       l0_probe;
  logic       l0_valid;
  logic       l0_kill;
  logic       l0_live;
  logic       l0_search;
  lq_dist_t   l0_age;
  lq_dist_t   barrier_age;
  logic       l0_barrier;
  vaddr_t     agu_offset;
  vaddr_t     agu_addr;
  page_ofs_t  l0_offset;
  byte_ofs_t  l0_byte_ofs;
  byte_mask_t l0_mask;
  ld_ctx_t    l0_ctx;

  // L1
  logic       l1_valid_q;
  logic       l1_tlb_req_q;
  logic       l1_l1d_req_q;
  logic       l1_search_q;
  logic       l1_offline_q;
  ld_ctx_t    l1_q;
  byte_mask_t l1_mask_q;
  sq_ptr_t    l1_sq_tail_q;
  logic       l1_dep_valid_q;
  sq_ptr_t    l1_dep_sq_q;
  logic       l1_flush;
  logic       l1_live;
  logic       l1_tlb_miss;
  logic       l1_tlb_fault;
  logic       l1_tlb_hit;
  exc_cause_e l1_tlb_cause;
  ppn_t       l1_tlb_ppn;
  logic       l1_barrier_q;
  logic       l1_wake;
  ld_ctx_t    l1_ctx;

  // L2
  logic       l2_valid_q;
  logic       l2_tag_q;
  logic       l2_kill_q;
  logic       l2_wake_q;
  logic       l2_tlb_miss_q;
  logic       l2_barrier_q;
  logic       l2_offline_q;
  wake_seen_t l2_seen_q;
  ld_ctx_t    l2_q;
  byte_mask_t l2_mask_q;
  logic       l2_flush;
  line_addr_t l2_line;
  logic       l2_inval;

  // L3
  logic       l3_valid_q;
  logic       l3_rsp_due_q;
  logic       l3_woken_q;
  logic       l3_inval_q;
  logic       l3_tlb_miss_q;
  logic       l3_barrier_q;
  logic       l3_offline_q;
  wake_seen_t l3_seen_q;
  ld_ctx_t    l3_q;
  logic       l3_flush;
  line_addr_t l3_line;
  logic       l3_inval;
  logic       l3_at_head;
  logic       l3_hit;
  logic       l3_miss;
  logic       l3_early_done;
  ld_wait_e   l3_early_reason;
  logic       l3_by_l1d;
  logic       l3_done;
  logic       l3_use_fwd;
  logic       l3_stale;
  logic       l3_drop;
  ld_wait_e   l3_reason;
  xdata_t     l3_dword;
  xdata_t     l3_data;
  ld_l4_t     l3_result;
  half_rsp_t  l3_half;

  // L4
  ld_l4_t     l4_q;
  half_rsp_t  l4_half_q;
  logic       l4_wb_q;
  logic       l4_cancel_q;
  logic       l4_offline_q;
  wake_seen_t l4_seen_q;
  preg_t      l4_pdst_q;
  rob_id_t    l4_rob_id_q;
  xdata_t     l4_data_q;
  logic       l4_flush;
  logic       l4_event;

  wake_seen_t seen_now;

  // ===========================================================================
  // L0 select, address and alignment
  // ===========================================================================

  assign l0_replay   = replay_i.valid;
  assign l0_half     = TakesHalves && replay_i.valid && replay_i.half;
  assign l0_probe    = l0_half && (replay_i.mask == '0);
  assign l0_valid    = replay_i.valid || issue_valid_i;
  assign lq_rd_ptr_o = l0_replay ? replay_i.lq_ptr : issue_i.lq_ptr;

  // Address generation
  assign agu_offset = vaddr_t'($signed(issue_i.offset));
  assign agu_addr   = issue_i.base + agu_offset;

  // Replays use the address stored at the first pass, and a split load half its own
  always_comb begin
    if (l0_half) begin
      l0_offset = replay_i.offset;
    end else if (l0_replay) begin
      l0_offset = lq_rd_i.offset;
    end else begin
      l0_offset = agu_addr[PAGE_OFS_W-1:0];
    end
  end

  assign l0_byte_ofs = l0_offset[DWORD_OFS_W-1:0];
  assign l0_mask     = l0_half ? replay_i.mask : dword_mask(l0_byte_ofs, lq_rd_i.size);

  always_comb begin
    l0_ctx.lq_ptr      = lq_rd_ptr_o;
    l0_ctx.op          = lq_rd_i.op;
    l0_ctx.size        = lq_rd_i.size;
    l0_ctx.is_unsigned = lq_rd_i.is_unsigned;
    l0_ctx.pdst        = lq_rd_i.pdst;
    l0_ctx.rob_id      = lq_rd_i.rob_id;
    l0_ctx.page        = l0_replay ? lq_rd_i.page : agu_addr[VA_W-1:PAGE_OFS_W];
    l0_ctx.offset      = l0_offset;
    l0_ctx.translated  = l0_replay && lq_rd_i.translated;
    l0_ctx.split       = crosses_dword(l0_byte_ofs, lq_rd_i.size);
    l0_ctx.half        = l0_half;
    l0_ctx.probe       = l0_probe;
    l0_ctx.exc         = (lq_rd_i.op == OP_LR) && misaligned(l0_byte_ofs, lq_rd_i.size);
    l0_ctx.cause       = EXC_LOAD_MISALIGNED;

    // Any replay of a load with a predicted store counts as following a dependence wait
    l0_ctx.dep_waited  = l0_replay && lq_rd_i.dep_valid && (mode_i == PRED_STORE_SET);

    if (l0_half) begin
      l0_ctx.page       = replay_i.page;
      l0_ctx.translated = replay_i.translated;
      l0_ctx.split      = 1'b0;
      l0_ctx.exc        = 1'b0;
      l0_ctx.dep_waited = 1'b0;
    end
  end

  // Flush kill of every stage
  hw_lsu_flush_kill #(
      .Stages(5)
  ) u_flush_kill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rob_head_id_i (rob_head_id_i),
      .flush_valid_i (flush_valid_i),
      .flush_rob_id_i(flush_rob_id_i),
      .rob_id_i      ({l4_rob_id_q, l3_q.rob_id, l2_q.rob_id, l1_q.rob_id, lq_rd_i.rob_id}),
      .kill_o        ({l4_flush, l3_flush, l2_flush, l1_flush, l0_kill})
  );

  assign l0_live   = l0_valid && !l0_kill;
  assign l0_search = (lq_rd_i.op == OP_LOAD) && !l0_ctx.split && !l0_probe;

  // Held behind an older barrier. The barrier pointer is known before L1, so a held load
  // sends no L1D request and takes no MSHR.
  assign l0_age      = lq_age(lq_rd_ptr_o, lq_head_i);
  assign barrier_age = lq_age(barrier_i.lq_ptr, lq_head_i);
  assign l0_barrier  = barrier_i.valid && (l0_age > barrier_age);

  // ===========================================================================
  // L1 DTLB, L1D request and search stage 1
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q   <= 1'b0;
      l1_tlb_req_q <= 1'b0;
      l1_l1d_req_q <= 1'b0;
      l1_search_q  <= 1'b0;
      l1_offline_q <= 1'b0;
      l1_barrier_q <= 1'b0;
    end else begin
      l1_valid_q   <= l0_live;
      l1_tlb_req_q <= l0_live && !l0_ctx.translated && !l0_ctx.exc;
      l1_l1d_req_q <= l0_live && l0_search && l1d_online_i && !owed_i[lq_rd_ptr_o.idx]
                      && !l0_barrier;
      l1_search_q  <= l0_live && l0_search;
      l1_offline_q <= !l1d_online_i;
      l1_barrier_q <= l0_barrier;
    end
  end

  always_ff @(posedge clk_i) begin
    l1_q           <= l0_ctx;
    l1_mask_q      <= l0_mask;
    l1_sq_tail_q   <= lq_rd_i.sq_tail;
    l1_dep_valid_q <= lq_rd_i.dep_valid;
    l1_dep_sq_q    <= lq_rd_i.dep_sq;
  end

  assign l1_live = l1_valid_q && !l1_flush;

  // DTLB
  hw_lsu_dtlb_port #(
      .Store(1'b0)
  ) u_dtlb_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (l1_tlb_req_q),
      .vpn_i           (l1_q.page),
      .dtlb_req_valid_o(dtlb_req_valid_o),
      .dtlb_req_o      (dtlb_req_o),
      .dtlb_rsp_i      (dtlb_rsp_i),
      .miss_o          (l1_tlb_miss),
      .fault_o         (l1_tlb_fault),
      .hit_o           (l1_tlb_hit),
      .ppn_o           (l1_tlb_ppn),
      .cause_o         (l1_tlb_cause)
  );

  // A split load keeps its virtual page, from which the head finds the second page
  always_comb begin
    l1_ctx = l1_q;
    if (l1_tlb_hit && !l1_q.split) begin
      l1_ctx.page       = vpn_t'(l1_tlb_ppn);
      l1_ctx.translated = 1'b1;
    end
    if (l1_tlb_fault) begin
      l1_ctx.exc   = 1'b1;
      l1_ctx.cause = l1_tlb_cause;
    end
  end

  // L1D request
  assign l1d_req_valid_o  = l1_l1d_req_q;
  assign l1d_req_o.id     = l1_q.lq_ptr.idx;
  assign l1d_req_o.offset = l1_q.offset;

  // Search stage 1
  assign fwd_req_o.valid     = l1_search_q;
  assign fwd_req_o.dw_idx    = l1_q.offset[PAGE_OFS_W-1:DWORD_OFS_W];
  assign fwd_req_o.mask      = l1_mask_q;
  assign fwd_req_o.sq_tail   = l1_sq_tail_q;
  // A load held by a barrier parks on the barrier, so its predicted store must not set the
  // dependence-wait record
  assign fwd_req_o.dep_valid = l1_dep_valid_q && !l1_barrier_q;
  assign fwd_req_o.dep_sq    = l1_dep_sq_q;

  assign csb_search_o.valid  = l1_search_q;
  assign csb_search_o.dw_idx = l1_q.offset[PAGE_OFS_W-1:DWORD_OFS_W];
  assign csb_search_o.mask   = l1_mask_q;

  // Loads that can still write back in L4
  assign l1_wake = l1_live && (l1_q.op == OP_LOAD) && !l1_q.split && !l1_q.half
                   && l1_ctx.translated
                   && !l1_ctx.exc && !l1_barrier_q;

  // Wake events seen from L1 on
  assign seen_now = '{refill: dtlb_refill_i, mshr_free: mshr_free_i, st_addr: st_addr_pulse_i};

  // ===========================================================================
  // L2 physical tag, search stage 2 and speculative wakeup
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q    <= 1'b0;
      l2_tag_q      <= 1'b0;
      l2_kill_q     <= 1'b0;
      l2_wake_q     <= 1'b0;
      l2_tlb_miss_q <= 1'b0;
      l2_barrier_q  <= 1'b0;
      l2_offline_q  <= 1'b0;
      l2_seen_q     <= '0;
    end else begin
      l2_valid_q    <= l1_live;
      l2_tag_q      <= l1_l1d_req_q;
      l2_kill_q     <= l1_flush || l1_tlb_miss || l1_tlb_fault;
      l2_wake_q     <= l1_wake;
      l2_tlb_miss_q <= l1_tlb_miss;
      l2_barrier_q  <= l1_barrier_q;
      l2_offline_q  <= l1_offline_q;
      l2_seen_q     <= seen_now;
    end
  end

  always_ff @(posedge clk_i) begin
    l2_q      <= l1_ctx;
    l2_mask_q <= l1_mask_q;
  end

  assign l1d_tag_valid_o = l2_tag_q;
  assign l1d_tag_o.kill  = l2_kill_q;
  assign l1d_tag_o.ptag  = l2_q.page[PPN_W-1:0];

  assign wake_valid_o = l2_wake_q;
  assign wake_pdst_o  = l2_q.pdst;

  // Left ungated by the flush of this cycle to keep the ROB ports off the LQ
  // pick; every consumer of the L2 pass discards a killed load in a later stage
  assign l2_o.valid      = l2_valid_q && !l2_q.half;
  assign l2_o.lq_ptr     = l2_q.lq_ptr;
  assign l2_o.translated = l2_q.translated;
  assign l2_o.ppn        = l2_q.page[PPN_W-1:0];
  assign l2_o.offset     = l2_q.offset;
  assign l2_o.mask       = l2_mask_q;

  // A split load half shows its address on l2_o with the valid low, for the
  // marked-load compare only
  assign l2_half_o = l2_valid_q && l2_q.half;

  // Invalidation of the load's line
  assign l2_line  = {l2_q.page[PPN_W-1:0], l2_q.offset[PAGE_OFS_W-1:LINE_OFS_W]};
  assign l2_inval = inv_valid_i && l2_q.translated && (inv_line_i == l2_line);

  // ===========================================================================
  // L3 response, forwarding result and outcome
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_valid_q    <= 1'b0;
      l3_rsp_due_q  <= 1'b0;
      l3_woken_q    <= 1'b0;
      l3_inval_q    <= 1'b0;
      l3_tlb_miss_q <= 1'b0;
      l3_barrier_q  <= 1'b0;
      l3_offline_q  <= 1'b0;
      l3_seen_q     <= '0;
    end else begin
      l3_valid_q    <= l2_valid_q && !l2_flush;
      l3_rsp_due_q  <= l2_tag_q && !l2_kill_q;
      l3_woken_q    <= l2_wake_q;
      l3_inval_q    <= l2_inval;
      l3_tlb_miss_q <= l2_tlb_miss_q;
      l3_barrier_q  <= l2_barrier_q;
      l3_offline_q  <= l2_offline_q;
      l3_seen_q     <= l2_seen_q | seen_now;
    end
  end

  always_ff @(posedge clk_i) begin
    l3_q <= l2_q;
  end

  assign l3_at_head = l3_q.rob_id == rob_head_id_i;

  assign l3_line  = {l3_q.page[PPN_W-1:0], l3_q.offset[PAGE_OFS_W-1:LINE_OFS_W]};
  assign l3_inval = l3_inval_q || (inv_valid_i && l3_q.translated && (inv_line_i == l3_line));

  assign l3_hit  = l3_rsp_due_q && l1d_rsp_valid_i && (l1d_rsp_i.status == L1D_HIT);
  assign l3_miss = l3_rsp_due_q && l1d_rsp_valid_i && (l1d_rsp_i.status == L1D_MISS);

  // Outcome in priority order. The rules ahead of the L1D response are kept apart, so that
  // the violation search can take them without waiting for the response.
  always_comb begin
    l3_early_done   = 1'b0;
    l3_early_reason = WAIT_NONE;
    l3_use_fwd      = 1'b0;
    l3_by_l1d       = 1'b0;
    if (l3_q.exc) begin
      l3_early_reason = WAIT_HEAD;
    end else if (l3_tlb_miss_q) begin
      l3_early_reason = WAIT_TLB;
    end else if (l3_q.split || (l3_q.op == OP_LR)) begin
      l3_early_reason = WAIT_HEAD;
    end else if (l3_barrier_q) begin
      l3_early_reason = WAIT_BARRIER;
    end else if (fwd_result_i.kind == FWD_WAIT) begin
      l3_early_reason = fwd_result_i.wait_reason;
    end else if (fwd_result_i.kind == FWD_DATA) begin
      l3_early_done = 1'b1;
      l3_use_fwd    = 1'b1;
    end else begin
      l3_by_l1d = 1'b1;
    end
  end

  always_comb begin
    l3_done   = l3_early_done;
    l3_reason = l3_early_reason;
    if (l3_by_l1d) begin
      if (l3_hit) begin
        l3_done = 1'b1;
      end else if (l3_miss) begin
        l3_reason = WAIT_MISS;
      end else begin
        l3_reason = WAIT_MSHR;
      end
    end
  end

  // The line left the L1D after the tag compare, so the data may be stale. The ROB head load
  // keeps it because nothing older can observe the order, and it must make progress.
  assign l3_stale = l3_inval && !l3_at_head;
  assign l3_drop  = l3_stale && (l3_done || (l3_reason == WAIT_MISS));

  // Data merge and format
  assign l3_dword = l3_use_fwd ? fwd_result_i.data : l1d_rsp_i.data;
  assign l3_data  = load_format(l3_dword, byte_ofs_t'(l3_q.offset), l3_q.size, l3_q.is_unsigned);

  always_comb begin
    l3_result             = '0;
    l3_result.valid       = l3_valid_q && !l3_flush && !l3_q.half;
    l3_result.lq_ptr      = l3_q.lq_ptr;
    l3_result.done        = l3_done && !l3_drop;
    l3_result.wait_reason = l3_drop ? WAIT_NONE : l3_reason;
    l3_result.wake_now    = l3_drop;
    l3_result.wait_sq     = fwd_result_i.sq_ptr;
    l3_result.wait_csb    = fwd_result_i.csb_idx;
    l3_result.owed_set    = l3_miss;
    l3_result.fwd_valid   = l3_use_fwd && fwd_result_i.from_sq;
    l3_result.fwd_csb     = l3_use_fwd && !fwd_result_i.from_sq;
    l3_result.fwd_sq      = fwd_result_i.sq_ptr;
    l3_result.dep_waited  = l3_q.dep_waited;
    l3_result.exc         = l3_q.exc;
    l3_result.cause       = l3_q.cause;
    l3_result.tval        = {l3_q.page, l3_q.offset};
    l3_result.split       = l3_q.split;
  end

  // A pass that takes no data in L3 either searches the SQ again on its replay or runs at the
  // ROB head, so the violation search drops it in S3. The L1D response term is sent apart,
  // because the search prepares its request for each outcome and the response only selects.
  assign l3_take_o.valid    = l3_valid_q && !l3_flush && !l3_q.half;
  assign l3_take_o.lq_ptr   = l3_q.lq_ptr;
  assign l3_take_o.take     = !l3_stale && l3_early_done;
  assign l3_take_o.take_rsp = !l3_stale && l3_by_l1d && l3_rsp_due_q;
  assign l3_take_o.rsp      = l1d_rsp_valid_i
                              && ((l1d_rsp_i.status == L1D_HIT) || (l1d_rsp_i.status == L1D_MISS));

  // Split load half, returned to the ordering unit instead of the LQ
  always_comb begin
    l3_half       = '0;
    l3_half.valid = l3_valid_q && !l3_flush && l3_q.half;
    l3_half.cause = l3_q.cause;
    l3_half.ppn   = l3_q.page[PPN_W-1:0];
    l3_half.data  = l3_dword;
    if (l3_q.exc) begin
      l3_half.status = HALF_FAULT;
    end else if (l3_q.probe && !l3_tlb_miss_q) begin
      l3_half.status = HALF_DATA;
    end else if (l3_done && !l3_drop) begin
      l3_half.status = HALF_DATA;
    end else if ((l3_reason == WAIT_MISS) && !l3_drop) begin
      l3_half.status = HALF_MISS;
    end else begin
      l3_half.status = HALF_RETRY;
    end
  end

  // ===========================================================================
  // L4 writeback, cancel and LQ update
  // ===========================================================================

  // A miss response owes a fill to the index even when the load has been flushed, so owed_set
  // is sent with or without valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l4_q         <= '0;
      l4_half_q    <= '0;
      l4_wb_q      <= 1'b0;
      l4_cancel_q  <= 1'b0;
      l4_offline_q <= 1'b0;
      l4_seen_q    <= '0;
    end else begin
      l4_q         <= l3_result;
      l4_half_q    <= l3_half;
      l4_wb_q      <= l3_result.valid && l3_result.done;
      l4_cancel_q  <= l3_woken_q && !(l3_result.valid && l3_result.done);
      l4_offline_q <= l3_offline_q;
      l4_seen_q    <= l3_seen_q | seen_now;
    end
  end

  always_ff @(posedge clk_i) begin
    l4_pdst_q   <= l3_q.pdst;
    l4_rob_id_q <= l3_q.rob_id;
    l4_data_q   <= l3_data;
  end

  assign wb_valid_o     = l4_wb_q;
  assign wb_o.pdst      = l4_pdst_q;
  assign wb_o.rob_id    = l4_rob_id_q;
  assign wb_o.data      = l4_data_q;
  assign cancel_valid_o = l4_cancel_q;
  assign cancel_pdst_o  = l4_pdst_q;

  // Wake events from L1 up to this cycle
  always_comb begin
    unique case (l4_q.wait_reason)
      WAIT_TLB:  l4_event = l4_seen_q.refill || dtlb_refill_i;
      WAIT_MSHR: l4_event = l4_seen_q.mshr_free || mshr_free_i || (l4_offline_q && l1d_online_i);
      WAIT_ADDR: l4_event = l4_seen_q.st_addr || st_addr_pulse_i;
      default:   l4_event = 1'b0;
    endcase
  end

  always_comb begin
    half_o       = l4_half_q;
    half_o.valid = l4_half_q.valid && !l4_flush;
  end

  always_comb begin
    l4_o          = l4_q;
    l4_o.valid    = l4_q.valid && !l4_flush;
    l4_o.wake_now = l4_q.wake_now || (!l4_q.done && l4_event);
  end

  // The LQ violation search takes the pass before the kill of this cycle and
  // drops a killed load in S3, which keeps the ROB ports off its pick
  assign l4_pass_o = l4_q.valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // An older barrier seen in L1 was already seen in L0
  logic l1_behind_barrier;
  logic l3_took;

  assign l1_behind_barrier = barrier_i.valid
                             && (lq_age(l1_q.lq_ptr, lq_head_i) > barrier_age);

  assign l3_took = l3_take_o.take || (l3_take_o.take_rsp && l3_take_o.rsp);
`endif

  `HW_ASSERT_NEVER(a_issue_and_replay, issue_valid_i && replay_i.valid)
  `HW_ASSERT_NEVER(a_half_taken, !TakesHalves && replay_i.valid && replay_i.half)
  `HW_ASSERT(a_l1_op, l1_valid_q |-> (l1_q.op == OP_LOAD) || (l1_q.op == OP_LR))
  `HW_ASSERT(a_tlb_request_live, dtlb_req_valid_o |-> $past(l0_valid && !l0_kill))
  `HW_ASSERT(a_request_not_owed, l1d_req_valid_o |-> !owed_i[l1d_req_o.id] && l1d_online_i)
  `HW_ASSERT_NEVER(a_request_behind_barrier, l1d_req_valid_o && l1_behind_barrier)
  `HW_ASSERT(a_tag_after_request, l1d_req_valid_o |=> l1d_tag_valid_o)
  `HW_ASSERT(a_request_before_tag, l1d_tag_valid_o |-> $past(l1d_req_valid_o))
  `HW_ASSERT(a_response_when_due, l1d_online_i |-> (l1d_rsp_valid_i == l3_rsp_due_q))
  `HW_ASSERT(a_wake_resolves, wake_valid_o |-> ##2 (wb_valid_o != cancel_valid_o))
  `HW_ASSERT(a_wb_after_wake, wb_valid_o |-> $past(wake_valid_o, 2))
  `HW_ASSERT_NEVER(a_wb_and_cancel, wb_valid_o && cancel_valid_o)
  `HW_ASSERT(a_done_written_back, l4_o.valid && l4_o.done |-> wb_valid_o)
  `HW_ASSERT(a_done_no_exc, l4_o.valid && l4_o.done |-> !l4_o.exc && !l4_o.split)
  `HW_ASSERT_NEVER(a_half_wakes, l2_wake_q && l2_q.half)
  `HW_ASSERT_NEVER(a_probe_reads, l1d_req_valid_o && l1_q.probe)
  `HW_ASSERT_NEVER(a_translated_half_looks_up, dtlb_req_valid_o && l1_q.half && l1_q.translated)
  `HW_ASSERT(a_half_at_head, half_o.valid |-> (l4_rob_id_q == rob_head_id_i))
  `HW_ASSERT(a_take_outcome,
             l3_take_o.valid |-> (l3_took == (l3_result.done
                                              || (l3_result.wait_reason == WAIT_MISS))))
  `HW_ASSERT_KNOWN(a_valids_known, {dtlb_req_valid_o, l1d_req_valid_o, l1d_tag_valid_o,
                                    wake_valid_o, wb_valid_o, cancel_valid_o, l4_o.valid})

  `HW_COVER(c_half_miss, half_o.valid && (half_o.status == HALF_MISS))
  `HW_COVER(c_probe_fault, l3_half.valid && l3_q.probe && l3_q.exc)
  `HW_COVER(c_hit_writeback, l4_o.valid && l4_o.done && !l4_o.fwd_valid)
  `HW_COVER(c_forward_writeback, l4_o.valid && l4_o.done && l4_o.fwd_valid)
  `HW_COVER(c_tlb_wake_now, l4_o.valid && (l4_o.wait_reason == WAIT_TLB) && l4_o.wake_now)
  `HW_COVER(c_inval_replay, l4_o.valid && (l4_o.wait_reason == WAIT_NONE) && l4_o.wake_now)
  `HW_COVER(c_owed_without_valid, l4_o.owed_set && !l4_o.valid)
  `HW_COVER(c_flushed_cancel, cancel_valid_o && !l4_q.valid)
  `HW_COVER(c_park_after_inval,
            l3_take_o.valid && !l3_took && l3_inval && (fwd_result_i.kind != FWD_WAIT))

endmodule
