// =============================================================================
// hw_lsu_lq_entry.sv : One load queue entry
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_lq_entry
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e  MemModel = MM_RVWMO,
    parameter int unsigned Index    = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Broadcast updates, decoded against Index. Allocation comes on the lane
    // of the entry's index modulo the dispatch width.
    input disp_alloc_t                alloc_i,
    input ssp_d1_t                    ssp_d1_i,
    input ld_l2_t      [LD_PIPES-1:0] l2_i,
    input ld_l4_t      [LD_PIPES-1:0] l4_i,
    input lq_link_t    [LD_PIPES-1:0] l4_link_i,

    // Events for this entry
    input  logic kill_i,
    input  logic retire_i,
    input  logic pick_i,
    input  logic wake_i,
    input  logic fill_i,
    input  logic inval_hit_i,
    input  logic inval_line_i,
    input  logic rob_head_i,
    input  logic lq_head_i,
    input  logic head_done_i,
    input  logic owed_seen_i,
    input  logic online_seen_i,
    output logic fill_wb_o,
    output logic fill_late_o,

    // Control state
    output logic     valid_o,
    output logic     done_o,
    output logic     ready_o,
    output logic     in_pipe_o,
    output logic     searched_o,
    output logic     translated_o,
    output logic     mark_o,
    output logic     exc_o,
    output logic     split_o,
    output logic     fwd_valid_o,
    output logic     dep_valid_o,
    output logic     blocked_o,
    output ld_wait_e wait_o,

    // Payload
    output logic             barrier_o,
    output mem_op_e          op_o,
    output amo_op_e          amo_o,
    output mem_size_e        size_o,
    output logic             is_unsigned_o,
    output logic             aq_o,
    output logic             rl_o,
    output logic       [3:0] fence_pred_o,
    output logic       [3:0] fence_succ_o,
    output logic             fence_tso_o,
    output rob_id_t          rob_id_o,
    output preg_t            pdst_o,
    output ssit_idx_t        ssit_idx_o,
    output sq_ptr_t          sq_tail_o,
    output sq_ptr_t          dep_sq_o,
    output vpn_t             page_o,
    output page_ofs_t        offset_o,
    output byte_mask_t       mask_o,
    output lq_link_t         link_o
);

  localparam logic Tso = (MemModel == MM_RVTSO);
  localparam int unsigned PipeW = $clog2(LD_PIPES);

  function automatic logic is_barrier(mem_op_e op, logic aq, logic succ_read, logic fence_tso);
    unique case (op)
      OP_FENCE:             is_barrier = succ_read || fence_tso;
      OP_FENCE_I:           is_barrier = 1'b1;
      OP_LR, OP_SC, OP_AMO: is_barrier = aq || Tso;
      default:              is_barrier = 1'b0;
    endcase
  endfunction

  // Operations that never pass through a load pipe
  function automatic logic is_head_op(mem_op_e op);
    is_head_op = (op == OP_SC) || (op == OP_AMO) || (op == OP_FENCE) || (op == OP_FENCE_I);
  endfunction

  // Payload registers, written in the last section
  logic                    barrier_q;
  mem_op_e                 op_q;
  amo_op_e                 amo_q;
  mem_size_e               size_q;
  logic                    is_unsigned_q;
  logic                    aq_q;
  logic                    rl_q;
  logic       [       3:0] fence_pred_q;
  logic       [       3:0] fence_succ_q;
  logic                    fence_tso_q;
  rob_id_t                 rob_id_q;
  preg_t                   pdst_q;
  ssit_idx_t               ssit_idx_q;
  sq_ptr_t                 sq_tail_q;
  sq_ptr_t                 dep_sq_q;
  vpn_t                    page_q;
  page_ofs_t               offset_q;
  byte_mask_t              mask_q;
  lq_link_t                link_q;

  // ===========================================================================
  // Port decode
  // ===========================================================================

  logic                   alloc_hit;
  logic                   d1_hit;
  logic                   l2_hit;
  logic       [PipeW-1:0] l2_pipe;
  logic                   l4_hit;
  logic       [PipeW-1:0] l4_pipe;

  logic                   unused_store_fields;

  assign alloc_hit = alloc_i.lq_we && (alloc_i.lq_ptr.idx == lq_idx_t'(Index));
  assign d1_hit = ssp_d1_i.lq_we && (ssp_d1_i.lq_ptr.idx == lq_idx_t'(Index));

  // Slot fields of the SQ and the predictor
  assign unused_store_fields = ^{
    alloc_i.sq_we,
    alloc_i.sq_ptr,
    alloc_i.lq_tail,
    ssp_d1_i.sq_we,
    ssp_d1_i.sq_ptr,
    ssp_d1_i.pred_valid,
    ssp_d1_i.pred_sq
  };

  always_comb begin
    l2_hit  = 1'b0;
    l2_pipe = '0;
    l4_hit  = 1'b0;
    l4_pipe = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (l2_i[p].valid && (l2_i[p].lq_ptr.idx == lq_idx_t'(Index))) begin
        l2_hit  = 1'b1;
        l2_pipe = PipeW'(p);
      end
      if (l4_i[p].valid && (l4_i[p].lq_ptr.idx == lq_idx_t'(Index))) begin
        l4_hit  = 1'b1;
        l4_pipe = PipeW'(p);
      end
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic     valid_q;
  logic     done_q;
  logic     ready_q;
  logic     in_pipe_q;
  logic     searched_q;
  logic     translated_q;
  logic     drop_q;
  logic     mark_q;
  logic     exc_q;
  logic     split_q;
  logic     fwd_valid_q;
  logic     dep_valid_q;
  logic     blocked_q;
  ld_wait_e wait_q;

  logic     valid_d;
  logic     done_d;
  logic     ready_d;
  logic     in_pipe_d;
  logic     searched_d;
  logic     translated_d;
  logic     drop_d;
  logic     mark_d;
  logic     exc_d;
  logic     split_d;
  logic     fwd_valid_d;
  logic     dep_valid_d;
  logic     blocked_d;
  ld_wait_e wait_d;

  ld_wait_e l4_reason;
  logic     l4_park;
  logic     l4_virtual;
  logic     parked;
  logic     miss_waiting;

  assign l4_reason = l4_i[l4_pipe].wait_reason;
  assign l4_park = l4_hit && !l4_i[l4_pipe].done;
  assign l4_virtual = l4_park && (l4_i[l4_pipe].exc || (l4_reason == WAIT_TLB)
                                 || l4_i[l4_pipe].split);
  assign parked = valid_q && !done_q && !ready_q && !in_pipe_q;
  assign miss_waiting = parked && (wait_q == WAIT_MISS);

  // Miss data is written back unless an invalidation has dropped it. The load
  // at the ROB head keeps its data and always makes progress.
  assign fill_wb_o = fill_i && miss_waiting && !kill_i && !((drop_q || inval_hit_i) && !rob_head_i);

  // Miss data as the marked-load compare takes it, before the kill and the ROB
  // head test of this cycle. Only the LQ head can be at the ROB head, so its
  // data counts even when it may be dropped.
  assign fill_late_o = fill_i && miss_waiting && !((drop_q || inval_line_i) && !lq_head_i);

  always_comb begin
    valid_d      = valid_q;
    done_d       = done_q;
    ready_d      = ready_q;
    in_pipe_d    = in_pipe_q;
    searched_d   = searched_q;
    translated_d = translated_q;
    drop_d       = drop_q;
    mark_d       = mark_q;
    exc_d        = exc_q;
    split_d      = split_q;
    fwd_valid_d  = fwd_valid_q;
    dep_valid_d  = dep_valid_q;
    blocked_d    = blocked_q;
    wait_d       = wait_q;

    // Wake
    if (parked && wake_i) begin
      ready_d = 1'b1;
      wait_d  = WAIT_NONE;
    end

    // Replay
    if (pick_i) begin
      ready_d   = 1'b0;
      in_pipe_d = 1'b1;
    end

    // Store-set dependence
    if (d1_hit) begin
      dep_valid_d = ssp_d1_i.dep_valid;
    end

    // Address at the end of L2. An owed bit or an offline L1D seen in L0 or
    // L1 may have held the request back, and an MSHR wait then also ends on
    // their levels.
    if (l2_hit) begin
      in_pipe_d = 1'b1;
      blocked_d = owed_seen_i || !online_seen_i;
      if (l2_i[l2_pipe].translated) begin
        translated_d = 1'b1;
        searched_d   = 1'b1;
      end
    end

    // Pass outcome
    if (l4_hit) begin
      in_pipe_d = 1'b0;
      split_d   = l4_i[l4_pipe].split;
      if (l4_i[l4_pipe].done) begin
        done_d      = 1'b1;
        ready_d     = 1'b0;
        wait_d      = WAIT_NONE;
        fwd_valid_d = l4_i[l4_pipe].fwd_valid;
        drop_d      = 1'b0;
      end else begin
        exc_d       = l4_i[l4_pipe].exc;
        fwd_valid_d = 1'b0;
        wait_d      = l4_i[l4_pipe].exc ? WAIT_HEAD : l4_reason;
        ready_d     = (wait_d != WAIT_HEAD) && (l4_i[l4_pipe].wake_now || (wait_d == WAIT_NONE));
        if (ready_d) begin
          wait_d = WAIT_NONE;
        end
        if (!((wait_d == WAIT_MISS) || (wait_d == WAIT_HEAD))) begin
          searched_d = 1'b0;
        end
        if (wait_d != WAIT_MISS) begin
          drop_d = 1'b0;
        end
        if (l4_virtual) begin
          translated_d = 1'b0;
          searched_d   = 1'b0;
        end
      end
    end

    // Miss data
    if (fill_i && miss_waiting) begin
      wait_d = WAIT_NONE;
      drop_d = 1'b0;
      if (fill_wb_o) begin
        done_d = 1'b1;
      end else begin
        ready_d    = 1'b1;
        searched_d = 1'b0;
      end
    end

    // Finished by the ordering unit
    if (head_done_i) begin
      done_d  = 1'b1;
      ready_d = 1'b0;
      wait_d  = WAIT_NONE;
    end

    // An invalidation drops data not yet written back, and marks written-back
    // loads in the RVWMO build
    if (inval_hit_i) begin
      if (!done_d && ((wait_d == WAIT_MISS) || in_pipe_d)) begin
        drop_d = 1'b1;
      end
      if (done_d && !Tso && (op_q == OP_LOAD)) begin
        mark_d = 1'b1;
      end
    end

    if (retire_i || kill_i) begin
      valid_d = 1'b0;
    end

    // Allocation
    if (alloc_hit) begin
      valid_d      = 1'b1;
      done_d       = 1'b0;
      ready_d      = 1'b0;
      in_pipe_d    = 1'b0;
      searched_d   = 1'b0;
      translated_d = 1'b0;
      drop_d       = 1'b0;
      mark_d       = 1'b0;
      exc_d        = 1'b0;
      split_d      = 1'b0;
      fwd_valid_d  = 1'b0;
      dep_valid_d  = 1'b0;
      blocked_d    = 1'b0;
      wait_d       = is_head_op(alloc_i.slot.op) ? WAIT_HEAD : WAIT_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      done_q       <= 1'b0;
      ready_q      <= 1'b0;
      in_pipe_q    <= 1'b0;
      searched_q   <= 1'b0;
      translated_q <= 1'b0;
      drop_q       <= 1'b0;
      mark_q       <= 1'b0;
      exc_q        <= 1'b0;
      split_q      <= 1'b0;
      fwd_valid_q  <= 1'b0;
      dep_valid_q  <= 1'b0;
      blocked_q    <= 1'b0;
      wait_q       <= WAIT_NONE;
    end else begin
      valid_q      <= valid_d;
      done_q       <= done_d;
      ready_q      <= ready_d;
      in_pipe_q    <= in_pipe_d;
      searched_q   <= searched_d;
      translated_q <= translated_d;
      drop_q       <= drop_d;
      mark_q       <= mark_d;
      exc_q        <= exc_d;
      split_q      <= split_d;
      fwd_valid_q  <= fwd_valid_d;
      dep_valid_q  <= dep_valid_d;
      blocked_q    <= blocked_d;
      wait_q       <= wait_d;
    end
  end

  assign valid_o      = valid_q;
  assign done_o       = done_q;
  assign ready_o      = ready_q;
  assign in_pipe_o    = in_pipe_q;
  assign searched_o   = searched_q;
  assign translated_o = translated_q;
  assign mark_o       = mark_q;
  assign exc_o        = exc_q;
  assign split_o      = split_q;
  assign fwd_valid_o  = fwd_valid_q;
  assign dep_valid_o  = dep_valid_q;
  assign blocked_o    = blocked_q;
  assign wait_o       = wait_q;

  // ===========================================================================
  // Payload
  // ===========================================================================

  // Fields are masked by the control bits until written and are not reset
  always_ff @(posedge clk_i) begin
    if (alloc_hit) begin
      op_q <= alloc_i.slot.op;
      amo_q <= alloc_i.slot.amo;
      size_q <= alloc_i.slot.size;
      is_unsigned_q <= alloc_i.slot.is_unsigned;
      aq_q <= alloc_i.slot.aq;
      rl_q <= alloc_i.slot.rl;
      fence_pred_q <= alloc_i.slot.fence_pred;
      fence_succ_q <= alloc_i.slot.fence_succ;
      fence_tso_q <= alloc_i.slot.fence_tso;
      rob_id_q <= alloc_i.slot.rob_id;
      pdst_q <= alloc_i.slot.pdst;
      ssit_idx_q <= alloc_i.ssit_idx;
      sq_tail_q <= alloc_i.sq_tail;
      barrier_q <= is_barrier(
          alloc_i.slot.op, alloc_i.slot.aq, alloc_i.slot.fence_succ[1], alloc_i.slot.fence_tso
      );
    end

    if (d1_hit) begin
      dep_sq_q <= ssp_d1_i.dep_sq;
    end

    if (l2_hit && l2_i[l2_pipe].translated) begin
      page_q   <= vpn_t'(l2_i[l2_pipe].ppn);
      offset_q <= l2_i[l2_pipe].offset;
      mask_q   <= l2_i[l2_pipe].mask;
    end

    // Waited-for entry, fault cause or forwarding store of the pass, chosen
    // per pipe by the LQ
    if (l4_hit) begin
      link_q <= l4_link_i[l4_pipe];
    end

    // A pass that was not translated returns its virtual address in tval,
    // which is kept for the replay and for the fault report
    if (l4_virtual) begin
      page_q   <= l4_i[l4_pipe].tval[VA_W-1:PAGE_OFS_W];
      offset_q <= l4_i[l4_pipe].tval[PAGE_OFS_W-1:0];
    end
  end

  assign barrier_o     = barrier_q;
  assign op_o          = op_q;
  assign amo_o         = amo_q;
  assign size_o        = size_q;
  assign is_unsigned_o = is_unsigned_q;
  assign aq_o          = aq_q;
  assign rl_o          = rl_q;
  assign fence_pred_o  = fence_pred_q;
  assign fence_succ_o  = fence_succ_q;
  assign fence_tso_o   = fence_tso_q;
  assign rob_id_o      = rob_id_q;
  assign pdst_o        = pdst_q;
  assign ssit_idx_o    = ssit_idx_q;
  assign sq_tail_o     = sq_tail_q;
  assign dep_sq_o      = dep_sq_q;
  assign page_o        = page_q;
  assign offset_o      = offset_q;
  assign mask_o        = mask_q;
  assign link_o        = link_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LD_PIPES-1:0] l2_match;
  logic [LD_PIPES-1:0] l4_match;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      l2_match[p] = l2_i[p].valid && (l2_i[p].lq_ptr.idx == lq_idx_t'(Index));
      l4_match[p] = l4_i[p].valid && (l4_i[p].lq_ptr.idx == lq_idx_t'(Index));
    end
  end

  `HW_ASSERT_ONEHOT0(a_l2_once, l2_match)
  `HW_ASSERT_ONEHOT0(a_l4_once, l4_match)
`endif

  `HW_ASSERT_NEVER(a_alloc_busy, alloc_hit && valid_q)
  `HW_ASSERT_NEVER(a_l2_dead, l2_hit && !valid_q)
  `HW_ASSERT_NEVER(a_l2_replay, l2_hit && pick_i)
  `HW_ASSERT_NEVER(a_l4_idle, l4_hit && !(valid_q && in_pipe_q))
  `HW_ASSERT_NEVER(a_pick_unready, pick_i && !(valid_q && ready_q && !in_pipe_q))
  `HW_ASSERT_NEVER(a_retire_undone, retire_i && !(valid_q && done_q))
  `HW_ASSERT_NEVER(a_ready_busy, valid_q && ready_q && (in_pipe_q || done_q))
  `HW_ASSERT_NEVER(a_ready_reason, valid_q && ready_q && (wait_q != WAIT_NONE))
  `HW_ASSERT(a_wake_unparks, parked && wake_i |=> !valid_q || ready_q || in_pipe_q || done_q)
  `HW_ASSERT_NEVER(a_searched_virtual, searched_q && !translated_q)
  `HW_ASSERT_NEVER(a_head_done_idle, head_done_i && !(valid_q && !done_q && (wait_q == WAIT_HEAD)))
  `HW_ASSERT_NEVER(a_mark_tso, Tso && mark_q)
  `HW_ASSERT(a_fill_unparks, fill_i && miss_waiting |=> !valid_q || ready_q || done_q)

endmodule
