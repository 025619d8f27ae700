// =============================================================================
// tb_cover.sv : test plan cover points bound into the LSU
// =============================================================================

`include "hw_assert.svh"

// Bound into every hw_lsu instance. Internal signals are reached by names
// relative to the LSU instance, so the module has no data ports.
module tb_cover
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  typedef logic [LQ_DEPTH-1:0] lq_vec_t;
  typedef logic [CSB_DEPTH-1:0] csb_vec_t;

  localparam logic [3:0] OrdIdle = 4'd0;
  localparam logic [3:0] OrdArm = 4'd1;
  localparam logic [1:0] PartProbe = 2'd0;
  localparam logic [1:0] PartHigh = 2'd1;
  localparam int unsigned ReuseDelay = 4;

  // ===========================================================================
  // LQ parks and replays
  // ===========================================================================

  logic    [15:0] park;
  logic    [15:0] park_woken;
  logic    [15:0] entry_woken;
  lq_vec_t        lq_live;
  logic           inval_replay;
  logic           seen_wake;

  always_comb begin
    park         = '0;
    park_woken   = '0;
    entry_woken  = '0;
    inval_replay = 1'b0;
    seen_wake    = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (u_lq.l4_i[p].valid && !u_lq.l4_i[p].done && !u_lq.l4_i[p].exc) begin
        park[u_lq.l4_i[p].wait_reason] = 1'b1;
        seen_wake |= u_lq.l4_i[p].wake_now && (u_lq.l4_i[p].wait_reason != WAIT_NONE);
        if (u_lq.l4_i[p].wake_now || u_lq.u_wake.park_wake_o[p]) begin
          park_woken[u_lq.l4_i[p].wait_reason] = 1'b1;
        end
      end
    end
    inval_replay = park_woken[WAIT_NONE];
    for (int i = 0; i < LQ_DEPTH; i++) begin
      lq_live[i] = u_lq.valid_q[i] && !u_lq.done_q[i];
      if (lq_live[i] && !u_lq.ready_q[i] && !u_lq.in_pipe_q[i] && u_lq.u_wake.wake_o[i]) begin
        entry_woken[u_lq.wait_q[i]] = 1'b1;
      end
    end
  end

  `HW_COVER(c_park_dep, park[WAIT_DEP])
  `HW_COVER(c_park_addr, park[WAIT_ADDR])
  `HW_COVER(c_park_data, park[WAIT_DATA])
  `HW_COVER(c_park_sq, park[WAIT_SQ])
  `HW_COVER(c_park_csb, park[WAIT_CSB])
  `HW_COVER(c_park_barrier, park[WAIT_BARRIER])
  `HW_COVER(c_park_tlb, park[WAIT_TLB])
  `HW_COVER(c_park_mshr, park[WAIT_MSHR])
  `HW_COVER(c_park_miss, park[WAIT_MISS])
  `HW_COVER(c_park_head, park[WAIT_HEAD])

  // A replay ends a park, either by a wake of the parked entry or by a wake
  // seen while the pass was in the pipe
  `HW_COVER(c_replay_dep, entry_woken[WAIT_DEP] || park_woken[WAIT_DEP])
  `HW_COVER(c_replay_addr, entry_woken[WAIT_ADDR] || park_woken[WAIT_ADDR])
  `HW_COVER(c_replay_data, entry_woken[WAIT_DATA] || park_woken[WAIT_DATA])
  `HW_COVER(c_replay_sq, entry_woken[WAIT_SQ] || park_woken[WAIT_SQ])
  `HW_COVER(c_replay_csb, entry_woken[WAIT_CSB] || park_woken[WAIT_CSB])
  `HW_COVER(c_replay_barrier, entry_woken[WAIT_BARRIER] || park_woken[WAIT_BARRIER])
  `HW_COVER(c_replay_tlb, entry_woken[WAIT_TLB] || park_woken[WAIT_TLB])
  `HW_COVER(c_replay_mshr, entry_woken[WAIT_MSHR] || park_woken[WAIT_MSHR])
  `HW_COVER(c_replay_inval, inval_replay)
  `HW_COVER(c_replay_violation, u_lq.squash_o.valid && u_lq.squash_o.violation)
  `HW_COVER(c_replay_inval_squash, u_lq.squash_o.valid && !u_lq.squash_o.violation)

  // ===========================================================================
  // Forward outcomes in L3
  // ===========================================================================

  logic fwd_sq_data;
  logic fwd_csb_data;
  logic fwd_sq_partial;
  logic fwd_csb_partial;
  logic fwd_not_written;
  logic fwd_split;

  always_comb begin
    fwd_sq_data     = 1'b0;
    fwd_csb_data    = 1'b0;
    fwd_sq_partial  = 1'b0;
    fwd_csb_partial = 1'b0;
    fwd_not_written = 1'b0;
    fwd_split       = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (u_fwd.result_o[p].kind == FWD_DATA) begin
        fwd_sq_data  |= u_fwd.result_o[p].from_sq;
        fwd_csb_data |= !u_fwd.result_o[p].from_sq;
      end else if (u_fwd.result_o[p].kind == FWD_WAIT) begin
        fwd_sq_partial  |= (u_fwd.result_o[p].wait_reason == WAIT_SQ) && u_fwd.result_o[p].from_sq;
        fwd_split       |= (u_fwd.result_o[p].wait_reason == WAIT_SQ) && !u_fwd.result_o[p].from_sq;
        fwd_csb_partial |= u_fwd.result_o[p].wait_reason == WAIT_CSB;
        fwd_not_written |= u_fwd.result_o[p].wait_reason == WAIT_DATA;
      end
    end
  end

  `HW_COVER(c_fwd_sq_contained, fwd_sq_data)
  `HW_COVER(c_fwd_csb_contained, fwd_csb_data)
  `HW_COVER(c_fwd_sq_partial, fwd_sq_partial)
  `HW_COVER(c_fwd_csb_partial, fwd_csb_partial)
  `HW_COVER(c_fwd_data_not_written, fwd_not_written)
  `HW_COVER(c_fwd_older_split, fwd_split)

  // ===========================================================================
  // CSB hold-back ends
  // ===========================================================================

  // An entry is held while it is valid, not ready and not allocated in this
  // cycle, and each term of its hold-back end is counted on its own
  csb_vec_t held;
  logic     any_held;

  assign held     = u_csb.valid_q & ~u_csb.ready & ~u_csb.alloc_vec;
  assign any_held = held != '0;

  `HW_COVER(c_csb_end_mask_full, |(held & u_csb.u_hold.mask_full))
  `HW_COVER(c_csb_end_idle, |(held & u_csb.u_hold.idle_end))
  `HW_COVER(c_csb_end_younger_alloc, any_held && u_csb.u_hold.younger_alloc)
  `HW_COVER(c_csb_end_age, |(held & u_csb.u_hold.age_end))
  `HW_COVER(c_csb_end_few_free, any_held && !u_csb.two_free)
  `HW_COVER(c_csb_end_load_wait, |(held & u_csb.load_wait_i))
  `HW_COVER(c_csb_end_drain, any_held && u_csb.drain_req_i)

  // Reuse of a freed entry in the first cycle that it is free again, while a
  // load still waits on it in the LQ or by its registered wait bit
  csb_vec_t reuse_first_q;
  csb_vec_t reuse_now;
  csb_vec_t lq_waits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reuse_first_q <= '0;
    end else begin
      reuse_first_q <= u_csb.freed_q[ReuseDelay-1];
    end
  end

  always_comb begin
    lq_waits = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (lq_live[i] && (u_lq.wait_q[i] == WAIT_CSB)) begin
        lq_waits[u_lq.wait_csb_q[i]] = 1'b1;
      end
    end
  end

  assign reuse_now = u_csb.alloc_vec & reuse_first_q;

  `HW_COVER(c_csb_reuse_first_cycle, reuse_now != '0)
  `HW_COVER(c_csb5_reuse_with_waiter, |(reuse_now & (lq_waits | u_csb.load_wait_i)))

  // ===========================================================================
  // Split access faults
  // ===========================================================================

  logic       head_load_split;
  logic       head_store_split;
  exc_cause_e head_load_cause;
  exc_cause_e head_store_cause;
  logic       split_fault;
  logic       split_store;
  logic [1:0] split_part;
  exc_cause_e split_cause;

  assign head_load_split  = u_order.lq_fault && u_order.lq_head_i.split && (u_order.state_q == OrdIdle);
  assign head_store_split = u_order.store_fault && u_order.sq_head_i.split
                         && (u_order.state_q == OrdIdle);
  assign head_load_cause  = u_order.lq_head_i.cause;
  assign head_store_cause = u_order.sq_head_i.cause;
  assign split_fault      = u_order.u_split.fault_o;
  assign split_store      = u_order.u_split.store_i;
  assign split_part       = u_order.u_split.part_q;
  assign split_cause      = u_order.u_split.fault_cause_o;

  // First half, faulted in its first pass and reported at the ROB head
  `HW_COVER(c_split_load_first_page, head_load_split && (head_load_cause == EXC_LOAD_PAGE))
  `HW_COVER(c_split_load_first_access, head_load_split && (head_load_cause == EXC_LOAD_ACCESS))
  `HW_COVER(c_split_store_first_page, head_store_split && (head_store_cause == EXC_STORE_PAGE))
  `HW_COVER(c_split_store_first_access,
            head_store_split && (head_store_cause == EXC_STORE_ACCESS))

  // First page of a load, translated again by the probe at the ROB head
  `HW_COVER(c_split_load_probe_page,
            split_fault && !split_store && (split_part == PartProbe) && (split_cause == EXC_LOAD_PAGE))
  `HW_COVER(c_split_load_probe_access,
            split_fault && !split_store && (split_part == PartProbe)
            && (split_cause == EXC_LOAD_ACCESS))

  // Second half, translated at the ROB head
  `HW_COVER(c_split_load_second_page,
            split_fault && !split_store && (split_part == PartHigh) && (split_cause == EXC_LOAD_PAGE))
  `HW_COVER(c_split_load_second_access,
            split_fault && !split_store && (split_part == PartHigh)
            && (split_cause == EXC_LOAD_ACCESS))
  `HW_COVER(c_split_store_second_page,
            split_fault && split_store && (split_part == PartHigh) && (split_cause == EXC_STORE_PAGE))
  `HW_COVER(c_split_store_second_access,
            split_fault && split_store && (split_part == PartHigh)
            && (split_cause == EXC_STORE_ACCESS))

  // ===========================================================================
  // Failed SC
  // ===========================================================================

  logic sc_local_fail;
  logic sc_rsp;

  assign sc_local_fail = (u_order.state_q == OrdIdle) && u_order.sc_fail && !u_order.head_flushed;
  assign sc_rsp        = u_order.rsp_take && (u_order.op_q.op == OP_SC);

  `HW_COVER(c_sc_fail_no_reservation, sc_local_fail && !u_order.res_valid_q)
  `HW_COVER(c_sc_fail_other_line,
            sc_local_fail && u_order.res_valid_q && !u_order.inv_hits_res
            && (u_order.res_line_q != u_order.sq_line))
  `HW_COVER(c_sc_fail_inval_same_cycle, sc_local_fail && u_order.inv_hits_res)
  `HW_COVER(c_sc_fail_lost_when_armed,
            (u_order.state_q == OrdArm) && (u_order.op_q.op == OP_SC) && !u_order.op_killed
            && !u_order.armed_sc_ok)
  `HW_COVER(c_sc_fail_l1d, sc_rsp && u_order.amo_rsp_i.sc_fail)

  // ===========================================================================
  // FENCE predecessor and successor sets
  // ===========================================================================

  // A FENCE completes at the ROB head. The cross is written out by macro
  // because Verilator merges the cover points of a generate loop.
  logic       fence_done;
  logic [3:0] fence_pred;
  logic [3:0] fence_succ;

  assign fence_done = (u_order.state_q == OrdIdle) && u_order.fence_go && !u_order.head_flushed
                   && !u_order.any_fault && (u_order.lq_head_i.op == OP_FENCE)
                   && !u_order.lq_head_i.fence_tso;
  assign fence_pred = u_order.lq_head_i.fence_pred;
  assign fence_succ = u_order.lq_head_i.fence_succ;

`define TB_FENCE(p, s) \
  `HW_COVER(c_fence_p``p``_s``s, fence_done && (fence_pred == 4'd``p) && (fence_succ == 4'd``s))

`define TB_FENCE_ROW(p) \
  `TB_FENCE(p, 0)  `TB_FENCE(p, 1)  `TB_FENCE(p, 2)  `TB_FENCE(p, 3) \
  `TB_FENCE(p, 4)  `TB_FENCE(p, 5)  `TB_FENCE(p, 6)  `TB_FENCE(p, 7) \
  `TB_FENCE(p, 8)  `TB_FENCE(p, 9)  `TB_FENCE(p, 10) `TB_FENCE(p, 11) \
  `TB_FENCE(p, 12) `TB_FENCE(p, 13) `TB_FENCE(p, 14) `TB_FENCE(p, 15)

  `TB_FENCE_ROW(0)
  `TB_FENCE_ROW(1)
  `TB_FENCE_ROW(2)
  `TB_FENCE_ROW(3)
  `TB_FENCE_ROW(4)
  `TB_FENCE_ROW(5)
  `TB_FENCE_ROW(6)
  `TB_FENCE_ROW(7)
  `TB_FENCE_ROW(8)
  `TB_FENCE_ROW(9)
  `TB_FENCE_ROW(10)
  `TB_FENCE_ROW(11)
  `TB_FENCE_ROW(12)
  `TB_FENCE_ROW(13)
  `TB_FENCE_ROW(14)
  `TB_FENCE_ROW(15)

`undef TB_FENCE_ROW
`undef TB_FENCE

  // ===========================================================================
  // Corner cases of the requirements
  // ===========================================================================

  // Load in L2 whose search matches two older stores, and a page offset match
  // of an older store on another physical page
  logic two_stores;
  logic alias_4k;

  assign two_stores = (u_fwd.g_pipe[0].u_pipe.l2_search
                       && ($countones(u_fwd.g_pipe[0].u_pipe.cand_low
                                      | u_fwd.g_pipe[0].u_pipe.cand_high) > 1))
                   || (u_fwd.g_pipe[1].u_pipe.l2_search
                       && ($countones(u_fwd.g_pipe[1].u_pipe.cand_low
                                      | u_fwd.g_pipe[1].u_pipe.cand_high) > 1));
  assign alias_4k = (u_fwd.g_pipe[0].u_pipe.l2_search
                     && |((u_fwd.g_pipe[0].u_pipe.hit_low_q | u_fwd.g_pipe[0].u_pipe.hit_high_q)
                          & ~u_fwd.g_pipe[0].u_pipe.page_hit))
                 || (u_fwd.g_pipe[1].u_pipe.l2_search
                     && |((u_fwd.g_pipe[1].u_pipe.hit_low_q | u_fwd.g_pipe[1].u_pipe.hit_high_q)
                          & ~u_fwd.g_pipe[1].u_pipe.page_hit));

  // Store address issue in the cycle of a younger load's issue
  logic    [ST_PIPES-1:0] st_issue;
  sq_ptr_t [ST_PIPES-1:0] st_issue_ptr;
  logic    [LD_PIPES-1:0] ld_issue;
  lq_ptr_t [LD_PIPES-1:0] ld_issue_ptr;
  logic                   same_cycle_resolve;

  assign st_issue[0]     = g_st_pipe[0].u_st_pipe.issue_valid_i;
  assign st_issue[1]     = g_st_pipe[1].u_st_pipe.issue_valid_i;
  assign st_issue_ptr[0] = g_st_pipe[0].u_st_pipe.issue_i.sq_ptr;
  assign st_issue_ptr[1] = g_st_pipe[1].u_st_pipe.issue_i.sq_ptr;
  assign ld_issue[0]     = g_ld_pipe[0].u_ld_pipe.issue_valid_i;
  assign ld_issue[1]     = g_ld_pipe[1].u_ld_pipe.issue_valid_i;
  assign ld_issue_ptr[0] = g_ld_pipe[0].u_ld_pipe.issue_i.lq_ptr;
  assign ld_issue_ptr[1] = g_ld_pipe[1].u_ld_pipe.issue_i.lq_ptr;

  always_comb begin
    same_cycle_resolve = 1'b0;
    for (int s = 0; s < ST_PIPES; s++) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        if (st_issue[s] && ld_issue[p]) begin
          same_cycle_resolve |= sq_age(st_issue_ptr[s], u_sq.head_o)
                              < sq_age(u_lq.sq_tail_q[ld_issue_ptr[p].idx], u_sq.head_o);
        end
      end
    end
  end

  // Flush that kills a load which forwarded, in L3 or in L4 before its writeback
  logic flush_forward;

  assign flush_forward =
      (g_ld_pipe[0].u_ld_pipe.l3_valid_q && g_ld_pipe[0].u_ld_pipe.l3_flush
       && g_ld_pipe[0].u_ld_pipe.l3_use_fwd)
      || (g_ld_pipe[1].u_ld_pipe.l3_valid_q && g_ld_pipe[1].u_ld_pipe.l3_flush
          && g_ld_pipe[1].u_ld_pipe.l3_use_fwd)
      || (g_ld_pipe[0].u_ld_pipe.l4_q.valid && g_ld_pipe[0].u_ld_pipe.l4_flush
          && (g_ld_pipe[0].u_ld_pipe.l4_q.fwd_valid || g_ld_pipe[0].u_ld_pipe.l4_q.fwd_csb))
      || (g_ld_pipe[1].u_ld_pipe.l4_q.valid && g_ld_pipe[1].u_ld_pipe.l4_flush
          && (g_ld_pipe[1].u_ld_pipe.l4_q.fwd_valid || g_ld_pipe[1].u_ld_pipe.l4_q.fwd_csb));

  // Fence that waits at the ROB head for the drain with a full SQ, while the
  // L1D holds the line writes or refuses a load for busy MSHRs. The MSHRs are
  // not visible at the ports, so their effects stand for them.
  logic mshr_wait;
  logic fence_full_sq;

  always_comb begin
    mshr_wait = u_csb.l1d_wr_valid_o && !u_csb.l1d_wr_ready_i;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      mshr_wait |= lq_live[i] && (u_lq.wait_q[i] == WAIT_MSHR) && !u_lq.owed_q[i];
    end
  end

  assign fence_full_sq = u_order.lq_at_head && u_order.lq_fence && !u_order.fence_go
                      && (u_sq.free_o == '0) && mshr_wait;

  `HW_COVER(c_corner_two_stores, two_stores)
  `HW_COVER(c_corner_4k_alias, alias_4k)
  `HW_COVER(c_corner_same_cycle_resolve, same_cycle_resolve)
  `HW_COVER(c_corner_flush_forward, flush_forward)
  `HW_COVER(c_corner_inval_lr_sc, u_order.inv_hits_res)
  `HW_COVER(c_corner_fence_full_sq_mshr, fence_full_sq)

  // ===========================================================================
  // Design review rows
  // ===========================================================================

  logic inval_miss_wait;
  logic split_wait;
  logic pipe_violator;

  // Invalidation of the line of a load that waits for its miss data
  always_comb begin
    inval_miss_wait = 1'b0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      inval_miss_wait |= u_lq.inv_valid_i && lq_live[i] && (u_lq.wait_q[i] == WAIT_MISS)
                      && ({u_lq.page_q[i][PPN_W-1:0], u_lq.offset_q[i][PAGE_OFS_W-1:LINE_OFS_W]}
                          == u_lq.inv_line_i);
    end
  end

  // Store to the line of the entry selected for the write output in this cycle
  logic select_merge;

  always_comb begin
    select_merge = 1'b0;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      for (int k = 0; k < CSB_INSERT_W; k++) begin
        select_merge |= u_csb.selected[i] && u_csb.insert_i[k].valid
                     && (u_csb.entry_line[i] == u_csb.insert_i[k].line);
      end
    end
  end

  assign split_wait    = fwd_split;
  assign pipe_violator = u_lq.u_search.win[0] == 1'b0 && u_lq.u_search.win != '0;

  `HW_COVER(c_dr1_pipe_violator, pipe_violator)
  `HW_COVER(c_dr2_wake_in_window, seen_wake)
  `HW_COVER(c_dr3_owed_block,
            |(u_lq.valid_q & u_lq.owed_q & u_lq.blocked_q & ~u_lq.done_q))
  `HW_COVER(c_dr4_inval_miss_wait, inval_miss_wait)
  `HW_COVER(c_dr6_flush_committed, u_sq.flush_valid_i && !u_sq.committed_empty_o)
  `HW_COVER(c_dr8_split_wait, split_wait)
  `HW_COVER(c_dr9_dispatch_flush, |u_dispatch.disp_valid_i && u_dispatch.flush_valid_i)
  `HW_COVER(c_dr11_write_prefetch, g_st_pipe[0].u_st_pipe.pf_valid_o
                                   || g_st_pipe[1].u_st_pipe.pf_valid_o)
  `HW_COVER(c_dr16_split_store_page,
            u_order.u_split.start_i && u_order.u_split.store_i && u_order.u_split.page_cross)
  `HW_COVER(c_dr20_sc_aq_barrier,
            u_order.lq_at_head && (u_order.lq_head_i.op == OP_SC) && u_order.lq_head_i.aq
            && u_lq.barrier_o.valid)
  `HW_COVER(c_dr27_split_load_second_first,
            u_order.u_split.ld_half_req_o.valid && (split_part == PartHigh) && !split_store)
  `HW_COVER(c_dr28_split_probe, u_order.u_split.ld_half_req_o.valid && (split_part == PartProbe))
  `HW_COVER(c_dr29_fault_same_page,
            split_fault && (split_part == PartHigh) && !u_order.u_split.page_cross)
  `HW_COVER(c_dr30_atomic_unsigned,
            u_order.lq_at_head && u_order.lq_head_i.is_unsigned
            && ((u_order.lq_head_i.op == OP_LR) || (u_order.lq_head_i.op == OP_AMO)))
  `HW_COVER(c_csb3_select_merge, select_merge)

endmodule

bind hw_lsu tb_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
