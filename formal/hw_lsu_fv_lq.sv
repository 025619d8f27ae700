// =============================================================================
// hw_lsu_fv_lq.sv : LQ entry accounting proof harness
// =============================================================================

module hw_lsu_fv_lq
  import hw_lsu_pkg::*;
#(
    parameter bit          CheckBound    = 1'b0,
    parameter bit          CheckWait     = 1'b0,
    parameter bit          CheckPipe     = 1'b0,
    parameter int unsigned RetireBound   = 4,
    parameter int unsigned ReadyReturns  = 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic        [DISP_WIDTH-1:0] alloc_req_i,
    input disp_slot_t  [DISP_WIDTH-1:0] slot_i,
    input ssp_d1_t     [DISP_WIDTH-1:0] ssp_d1_i,
    input logic        [           2:0] retire_cnt_i,
    input logic                         flush_valid_i,
    input logic        [    LQ_IDX_W:0] flush_pos_i,
    input lq_replay_t                   half_req_i,
    input lq_ptr_t     [  LD_PIPES-1:0] rd_ptr_i,
    input ld_l2_t      [  LD_PIPES-1:0] l2_i,
    input logic        [  LD_PIPES-1:0] l2_half_i,
    input logic        [  LD_PIPES-1:0] l2_wait_i,
    input ld_take_t    [  LD_PIPES-1:0] l3_take_i,
    input fwd_result_t [  LD_PIPES-1:0] l3_fwd_i,
    input ld_l4_t      [  LD_PIPES-1:0] l4_i,
    input sq_ptr_t                      sq_head_i,
    input sq_view_t    [  SQ_DEPTH-1:0] sq_view_i,
    input logic        [ CSB_DEPTH-1:0] csb_valid_i,
    input logic                         st_addr_pulse_i,
    input logic                         dtlb_refill_i,
    input logic                         mshr_free_i,
    input logic                         l1d_online_i,
    input st_search_t  [  ST_PIPES-1:0] st_search_i,
    input logic                         inv_valid_i,
    input line_addr_t                   inv_line_i,
    input logic                         fill_valid_i,
    input l1d_fill_t                    fill_i,
    input late_req_t                    late_req_i,
    input logic                         head_done_i,
    input lq_idx_t                      track_i,
    input logic        [  LD_PIPES-1:0] issue_valid_i,
    input lq_idx_t     [  LD_PIPES-1:0] issue_idx_i
);

  typedef logic [LQ_DEPTH-1:0] entry_vec_t;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  disp_alloc_t [DISP_WIDTH-1:0] alloc;
  lq_ptr_t                      tail;
  lq_ptr_t                      head;
  lq_cnt_t                      free;
  lq_cnt_t                      count;
  rob_id_t                      rob_head;
  rob_id_t                      flush_rob_id;
  lq_replay_t  [  LD_PIPES-1:0] replay;
  logic        [  LD_PIPES-1:0] issue_ready;
  logic                         half_ready;
  lq_rd_t      [  LD_PIPES-1:0] rd;
  entry_vec_t                   owed;
  lq_barrier_t                  barrier;
  logic        [ CSB_DEPTH-1:0] csb_wait;
  logic                         fill_ready;
  logic                         late_gnt;
  logic                         late_wb_valid;
  wb_t                          late_wb;
  lq_squash_t                   squash;
  lq_head_t                     head_view;

  hw_lsu_lq u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .ssp_d1_i       (ssp_d1_i),
      .tail_o         (tail),
      .head_o         (head),
      .free_o         (free),
      .count_o        (count),
      .rob_head_id_i  (rob_head),
      .retire_cnt_i   (retire_cnt_i),
      .flush_valid_i  (flush_valid_i),
      .flush_rob_id_i (flush_rob_id),
      .replay_o       (replay),
      .half_req_i     (half_req_i),
      .half_ready_o   (half_ready),
      .issue_ready_o  (issue_ready),
      .rd_ptr_i       (rd_ptr_i),
      .rd_o           (rd),
      .owed_o         (owed),
      .barrier_o      (barrier),
      .l2_i           (l2_i),
      .l2_half_i      (l2_half_i),
      .l2_wait_i      (l2_wait_i),
      .l3_take_i      (l3_take_i),
      .l3_fwd_i       (l3_fwd_i),
      .l4_i           (l4_i),
      .sq_head_i      (sq_head_i),
      .sq_view_i      (sq_view_i),
      .csb_valid_i    (csb_valid_i),
      .csb_wait_o     (csb_wait),
      .st_addr_pulse_i(st_addr_pulse_i),
      .dtlb_refill_i  (dtlb_refill_i),
      .mshr_free_i    (mshr_free_i),
      .l1d_online_i   (l1d_online_i),
      .st_search_i    (st_search_i),
      .inv_valid_i    (inv_valid_i),
      .inv_line_i     (inv_line_i),
      .fill_valid_i   (fill_valid_i),
      .fill_i         (fill_i),
      .fill_ready_o   (fill_ready),
      .late_req_i     (late_req_i),
      .late_gnt_o     (late_gnt),
      .late_wb_valid_o(late_wb_valid),
      .late_wb_o      (late_wb),
      .squash_o       (squash),
      .head_view_o    (head_view),
      .head_done_i    (head_done_i)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  lq_ptr_t                 ref_head_q;
  lq_ptr_t                 ref_tail_q;
  entry_vec_t              ref_valid_q;
  rob_id_t                 rob_base_q;
  logic                    flush_q;
  logic       [LQ_IDX_W:0] ref_count;
  logic       [       2:0] alloc_cnt;
  entry_vec_t              ref_kill;
  lq_ptr_t                 ref_tail_after;
  lq_ptr_t                 ref_tail_pre_q;
  entry_vec_t              ref_killed_q;
  entry_vec_t              ref_window;
  entry_vec_t              ref_cut;

  assign ref_count    = lq_age(ref_tail_q, ref_head_q);
  // The ROB holds only the operations of the LQ, in order from the head, so
  // an entry's ROB id is the head's id plus its age. A flush names the
  // operation at flush_pos_i, or the next one.
  assign rob_head     = rob_base_q;
  assign flush_rob_id = rob_base_q + rob_id_t'(flush_pos_i);

  // Dispatch allocates in order at the tail, never in a flush cycle or the
  // cycle after, and never past the free entries
  always_comb begin
    lq_ptr_t next;
    alloc_cnt = '0;
    next      = ref_tail_q;
    for (int k = 0; k < DISP_WIDTH; k++) begin
      alloc[k]             = '0;
      alloc[k].slot        = slot_i[k];
      alloc[k].slot.rob_id = rob_base_q + rob_id_t'(ref_count) + rob_id_t'(alloc_cnt);
      alloc[k].lq_we       = alloc_req_i[k] && rst_ni && !flush_valid_i && !flush_q;
      alloc[k].lq_ptr      = next;
      if (alloc[k].lq_we) begin
        next      = lq_ptr_add(next, 1);
        alloc_cnt = alloc_cnt + 3'd1;
      end
    end
    assume (32'(alloc_cnt) + 32'(ref_count) <= LQ_DEPTH);
    for (int k = 0; k < DISP_WIDTH; k++) begin
      assume (alloc[k].slot.op inside {OP_LOAD, OP_LR, OP_FENCE, OP_FENCE_I, OP_SC, OP_AMO});
    end
  end

  // A flush names a live operation or the next one, and retirement takes the
  // oldest entries, older than a flush of the same cycle (ROB)
  always_comb begin
    if (flush_valid_i) begin
      assume (flush_pos_i <= ref_count);
      assume (32'(retire_cnt_i) <= 32'(flush_pos_i));
    end
    assume (32'(retire_cnt_i) <= LD_RETIRE_W);
    assume (32'(retire_cnt_i) <= 32'(ref_count));
    for (int p = 0; p < LD_PIPES; p++) begin
      assume (32'(rd_ptr_i[p].idx) < LQ_DEPTH);
    end
  end

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      ref_kill[i] = flush_valid_i && ref_valid_q[i] &&
          (lq_age(lq_entry_ptr(LQ_IDX_W'(i), ref_head_q), ref_head_q) >= flush_pos_i);
    end
    ref_tail_after = ref_tail_q;
    for (int o = LQ_DEPTH - 1; o >= 0; o--) begin
      if ((32'(o) < 32'(ref_count)) && ref_kill[lq_ptr_add(ref_head_q, o).idx]) begin
        ref_tail_after = lq_ptr_add(ref_head_q, o);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q     <= '0;
      ref_tail_q     <= '0;
      ref_valid_q    <= '0;
      rob_base_q     <= '0;
      flush_q        <= 1'b0;
      ref_tail_pre_q <= '0;
      ref_killed_q   <= '0;
    end else begin
      flush_q        <= flush_valid_i;
      ref_tail_pre_q <= ref_tail_q;
      ref_killed_q   <= ref_kill;
      for (int k = 0; k < LD_RETIRE_W; k++) begin
        if (3'(k) < retire_cnt_i) begin
          ref_valid_q[lq_ptr_add(ref_head_q, k).idx] <= 1'b0;
        end
      end
      ref_head_q <= lq_ptr_add(ref_head_q, int'(retire_cnt_i));
      for (int k = 0; k < DISP_WIDTH; k++) begin
        if (alloc[k].lq_we) begin
          ref_valid_q[alloc[k].lq_ptr.idx] <= 1'b1;
        end
      end
      ref_tail_q <= lq_ptr_add(ref_tail_q, int'(alloc_cnt));
      rob_base_q <= rob_base_q + rob_id_t'(retire_cnt_i);
      if (flush_valid_i) begin
        for (int i = 0; i < LQ_DEPTH; i++) begin
          if (ref_kill[i]) begin
            ref_valid_q[i] <= 1'b0;
          end
        end
        ref_tail_q <= ref_tail_after;
      end
    end
  end

  // Entries from the head to the tail, and those from the tail to the tail
  // before the last flush
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      ref_window[i] = lq_age(lq_entry_ptr(LQ_IDX_W'(i), ref_head_q), ref_head_q) < ref_count;
      ref_cut[i] = lq_age(lq_entry_ptr(LQ_IDX_W'(i), ref_tail_q), ref_tail_q) <
          lq_age(ref_tail_pre_q, ref_tail_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // Property 4: the live entries are exactly the allocated ones that
      // were neither killed nor retired
      for (int i = 0; i < LQ_DEPTH; i++) begin
        assert (u_dut.valid_q[i] == ref_valid_q[i]);
      end
      assert (head == ref_head_q);

      // Induction strengthening: reference order and the state behind it
      assert (ref_count <= (LQ_IDX_W + 1)'(LQ_DEPTH));
      assert (ref_valid_q == ref_window);
      assert (u_dut.walkback_q == flush_q);
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (ref_valid_q[i]) begin
          assert (u_dut.rob_id_q[i] ==
                  rob_base_q + rob_id_t'(lq_age(lq_entry_ptr(LQ_IDX_W'(i), ref_head_q), ref_head_q)));
        end
      end
      if (flush_q) begin
        assert (u_dut.killed_q == ref_killed_q);
        assert (u_dut.tail_q == ref_tail_pre_q);
        assert (ref_killed_q == ref_cut);
        assert (lq_age(ref_tail_pre_q, ref_head_q) <= (LQ_IDX_W + 1)'(LQ_DEPTH));
        assert (lq_age(ref_tail_q, ref_head_q) <= lq_age(ref_tail_pre_q, ref_head_q));
      end
      // Property 4: the walk-back lands on the oldest killed entry
      if (flush_q) begin
        assert (u_dut.tail_d == ref_tail_q);
      end else begin
        assert (tail == ref_tail_q);
        assert (count == lq_cnt_t'(ref_count));
      end
    end
  end

  // ===========================================================================
  // Progress bound
  // ===========================================================================

  typedef logic [2:0] wait_cnt_t;

  wait_cnt_t  [LQ_DEPTH-1:0] head_wait_q;
  entry_vec_t                retired_q;
  entry_vec_t                parked;
  entry_vec_t                candidate;
  entry_vec_t                oldest;
  entry_vec_t                woken_q;
  entry_vec_t                oldest_q;
  entry_vec_t                done_at_head;
  logic       [  LQ_IDX_W:0] entry_age    [LQ_DEPTH];

  // Parked loads, replay candidates and the oldest candidate, as the LQ
  // keeps them
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      parked[i] = u_dut.valid_q[i] && !u_dut.done_q[i] && !u_dut.ready_q[i] && !u_dut.in_pipe_q[i];
      candidate[i] = u_dut.valid_q[i] && u_dut.ready_q[i] && !u_dut.in_pipe_q[i] &&
          !u_dut.done_q[i];
      done_at_head[i] = u_dut.valid_q[i] && u_dut.done_q[i] && (head.idx == LQ_IDX_W'(i));
    end
    for (int i = 0; i < LQ_DEPTH; i++) begin
      entry_age[i] = lq_age(lq_entry_ptr(LQ_IDX_W'(i), ref_head_q), ref_head_q);
    end
    for (int i = 0; i < LQ_DEPTH; i++) begin
      oldest[i] = candidate[i];
      for (int j = 0; j < LQ_DEPTH; j++) begin
        if (candidate[j] && (entry_age[j] < entry_age[i])) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
      retired_q   <= '0;
      woken_q     <= '0;
      oldest_q    <= '0;
    end else begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (done_at_head[i] && (head_wait_q[i] != '1)) begin
          head_wait_q[i] <= head_wait_q[i] + wait_cnt_t'(1);
        end else if (!done_at_head[i]) begin
          head_wait_q[i] <= '0;
        end
      end
      retired_q <= '0;
      for (int k = 0; k < LD_RETIRE_W; k++) begin
        if (3'(k) < retire_cnt_i) begin
          retired_q[lq_ptr_add(ref_head_q, k).idx] <= 1'b1;
        end
      end
      woken_q  <= parked & u_dut.wake;
      oldest_q <= oldest;
    end
  end

  // The ROB retires a finished load at its head, or flushes it, by the
  // RetireBound-th cycle (environment bound), and the pipe returns only
  // loads that it carries (microarchitecture)
  always_comb begin
    if (CheckBound || CheckWait || CheckPipe) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        if (l4_i[p].valid) begin
          assume (u_dut.valid_q[l4_i[p].lq_ptr.idx] && u_dut.in_pipe_q[l4_i[p].lq_ptr.idx]);
        end
      end
    end
    if (CheckBound) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (done_at_head[i] && (32'(head_wait_q[i]) + 1 >= RetireBound)) begin
          assume ((retire_cnt_i != '0) || (flush_valid_i && (flush_pos_i == '0)));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (CheckBound && !init_q && rst_ni) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        // Property 5: a finished load at the ROB head leaves within
        // RetireBound cycles, and a retired load leaves in the next cycle
        if (done_at_head[i]) begin
          assert (32'(head_wait_q[i]) < RetireBound);
        end
        if (retired_q[i]) begin
          assert (!u_dut.valid_q[i]);
        end
        if (head_wait_q[i] != '0) begin
          assert (!u_dut.valid_q[i] || done_at_head[i]);
        end
        // Property 5: a parked load whose wake condition holds is ready in
        // the next cycle, and the oldest ready load is offered for replay in
        // the next cycle
        if (woken_q[i]) begin
          assert (!u_dut.valid_q[i] || u_dut.ready_q[i] || u_dut.in_pipe_q[i] || u_dut.done_q[i]);
        end
        if (oldest_q[i]) begin
          assert ((replay[0].valid && !replay[0].half && (replay[0].lq_ptr.idx == LQ_IDX_W'(i)))
                  || (replay[1].valid && (replay[1].lq_ptr.idx == LQ_IDX_W'(i))));
        end
      end
    end
  end

  // ===========================================================================
  // Issue port cap
  // ===========================================================================

  typedef logic [2:0] run_cnt_t;

  run_cnt_t [LD_PIPES-1:0] ready_low_q;
  run_cnt_t [LD_PIPES-1:0] ready_low;
  run_cnt_t                half_low_q;
  run_cnt_t                half_low;

  // Consecutive cycles of low issue ready and of low half ready, up to this one
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ready_low[p] = issue_ready[p] ? '0 : ready_low_q[p] + run_cnt_t'(1);
    end
    half_low = half_ready ? '0 : half_low_q + run_cnt_t'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_low_q <= '0;
      half_low_q  <= '0;
    end else begin
      ready_low_q <= ready_low;
      half_low_q  <= half_low;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((CheckBound || CheckPipe) && !init_q && rst_ni) begin
      // Section 3.2: issue ready is never low in more than three consecutive
      // cycles, and a split half waits at most two cycles for pipe 0
      for (int p = 0; p < LD_PIPES; p++) begin
        assert (ready_low[p] <= run_cnt_t'(3));
        assert (ready_low[p] == run_cnt_t'(u_dut.u_select.u_cap.low_run_q[p]));
      end
      assert (half_low <= run_cnt_t'(2));
      assert (ready_low[0] != run_cnt_t'(3) || ready_low[1] != run_cnt_t'(3));
    end
  end

  // ===========================================================================
  // Ready load behind older ones, and the miss wait
  // ===========================================================================

  // Each older load can take one replay slot for its ready state at the start
  // and one for each of its ReadyReturns returns, and every cycle in which the
  // tracked load waits uses at least one of those slots
  localparam int unsigned ReadyBound = (LQ_DEPTH - 1) * (ReadyReturns + 1);

  typedef logic [7:0] ready_cnt_t;
  typedef logic [1:0] return_cnt_t;

  lq_idx_t                    track_q;
  entry_vec_t                 candidate_q;
  entry_vec_t                 older;
  entry_vec_t                 returned;
  entry_vec_t                 counted;
  entry_vec_t                 miss_parked;
  entry_vec_t                 fill_woken_q;
  return_cnt_t [LQ_DEPTH-1:0] returns_q;
  return_cnt_t [LQ_DEPTH-1:0] returns_now;
  ready_cnt_t                 ready_wait_q;
  ready_cnt_t                 slots_left;
  logic                       tracked_ready;
  logic                       tracked_picked_q;

  // The tracked load is any entry, fixed for the run
  always_ff @(posedge clk_i) begin
    if (init_q) begin
      track_q <= track_i;
    end
  end

  assign tracked_ready = candidate[track_q];

  // Older live loads, and the returns to the ready state counted against the
  // tracked load's wait
  always_comb begin
    slots_left = '0;
    for (int j = 0; j < LQ_DEPTH; j++) begin
      older[j]       = ref_valid_q[j] && (entry_age[j] < entry_age[track_q]);
      returned[j]    = candidate[j] && !candidate_q[j];
      counted[j]     = tracked_ready && (ready_wait_q != '0) && returned[j] && older[j];
      returns_now[j] = returns_q[j] + return_cnt_t'(counted[j]);
      miss_parked[j] = parked[j] && (u_dut.wait_q[j] == WAIT_MISS);
      if (older[j]) begin
        slots_left = slots_left + ready_cnt_t'(ReadyReturns) - ready_cnt_t'(returns_now[j])
                   + ready_cnt_t'(candidate[j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q      <= '0;
      returns_q        <= '0;
      ready_wait_q     <= '0;
      tracked_picked_q <= 1'b0;
      fill_woken_q     <= '0;
    end else begin
      candidate_q      <= candidate;
      tracked_picked_q <= u_dut.replay_pick[track_q];
      fill_woken_q     <= miss_parked & {LQ_DEPTH{u_dut.fill_use}}
                        & (entry_vec_t'(1) << u_dut.fill_idx);
      if (tracked_ready) begin
        ready_wait_q <= ready_wait_q + ready_cnt_t'(1);
        returns_q    <= returns_now;
      end else begin
        ready_wait_q <= '0;
        returns_q    <= '0;
      end
    end
  end

  always_comb begin
    assume (32'(track_i) < LQ_DEPTH);
    if (CheckWait) begin
      // An older load comes back ready at most ReadyReturns times while the
      // tracked load waits (environment bound)
      for (int j = 0; j < LQ_DEPTH; j++) begin
        if (tracked_ready && (ready_wait_q != '0) && older[j] &&
            (32'(returns_q[j]) >= ReadyReturns)) begin
          assume (!returned[j]);
        end
      end

      // A pass parks on miss data only after a miss response, which owes the
      // index its data, and a miss is never reported for an index that is
      // still owed data (microarchitecture, Section 4.2)
      for (int p = 0; p < LD_PIPES; p++) begin
        if (l4_i[p].valid && !l4_i[p].done && (l4_i[p].wait_reason == WAIT_MISS)) begin
          assume (l4_i[p].owed_set && !l4_i[p].exc && !l4_i[p].split);
        end
        if (l4_i[p].owed_set) begin
          assume (!u_dut.owed_q[l4_i[p].lq_ptr.idx]);
        end
      end

      // Miss data answers a miss (Section 4.2)
      if (fill_valid_i && l1d_online_i) begin
        assume (u_dut.owed_q[fill_i.id]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (CheckWait && !init_q && rst_ni) begin
      // Property 5: a ready load that is not the oldest is picked within
      // ReadyBound cycles and offered for replay in the cycle after its pick
      if (tracked_ready) begin
        assert (ready_wait_q + slots_left <= ready_cnt_t'(ReadyBound));
        assert (ready_wait_q <= ready_cnt_t'(ReadyBound));
      end
      if (tracked_picked_q) begin
        assert ((replay[0].valid && !replay[0].half && (replay[0].lq_ptr.idx == track_q))
                || (replay[1].valid && (replay[1].lq_ptr.idx == track_q)));
      end
      for (int j = 0; j < LQ_DEPTH; j++) begin
        assert (32'(returns_q[j]) <= ReadyReturns);
        if (ready_wait_q == '0) begin
          assert (returns_q[j] == '0);
        end
      end
      if (ready_wait_q != '0) begin
        assert (candidate_q[track_q]);
      end
      for (int i = 0; i < LQ_DEPTH; i++) begin
        // Property 5: a load parked on miss data has its index owed, so the
        // L1D's miss-data bound applies, and it leaves the wait in the cycle
        // after its miss data is taken
        if (miss_parked[i]) begin
          assert (u_dut.owed_q[i]);
        end
        if (fill_woken_q[i]) begin
          assert (!u_dut.valid_q[i] || u_dut.ready_q[i] || u_dut.done_q[i]);
        end
      end
    end
  end

  // ===========================================================================
  // Load pipe model
  // ===========================================================================

  // Each pipe carries a replayed or newly issued load from L0 to L4, so that
  // a load comes back to the LQ exactly four cycles after its L0. The L4
  // outcome stays free. No split load runs, so pipe 0 takes no half. A load
  // picked in cycle t is ready again in t + 6 at the earliest. Under the issue
  // port cap a waiting load sees at least eight picks in any six cycles, so
  // the seven older loads of an eight-entry LQ hold it off for at most five
  // cycles. This does not carry to the full LQ depth.
  localparam int unsigned PipeBound = 6;

  typedef struct packed {
    logic    valid;
    lq_idx_t idx;
  } stage_t;

  stage_t     [LD_PIPES-1:0][4:1] stage_q;
  stage_t     [LD_PIPES-1:0]      stage_l0;
  entry_vec_t                     issued_q;
  entry_vec_t                     issued_set;
  entry_vec_t                     alloc_mask;

  function automatic logic [2:0] pass_count(int unsigned j);
    pass_count = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int k = 1; k <= 4; k++) begin
        pass_count = pass_count + 3'(stage_q[p][k].valid && (stage_q[p][k].idx == lq_idx_t'(j)));
      end
    end
  endfunction

  always_comb begin
    issued_set = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      stage_l0[p].valid = replay[p].valid || (issue_valid_i[p] && issue_ready[p]);
      stage_l0[p].idx   = replay[p].valid ? replay[p].lq_ptr.idx : issue_idx_i[p];
      if (issue_valid_i[p] && issue_ready[p]) begin
        issued_set[issue_idx_i[p]] = 1'b1;
      end
    end
  end

  // Entries picked while the tracked load waits, and the number of picks
  entry_vec_t wait_picked_q;
  ready_cnt_t wait_picks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_picked_q <= '0;
      wait_picks_q  <= '0;
    end else if (tracked_ready && !u_dut.replay_pick[track_q]) begin
      wait_picked_q <= wait_picked_q | u_dut.replay_pick;
      wait_picks_q  <= wait_picks_q + ready_cnt_t'($countones(u_dut.replay_pick));
    end else begin
      wait_picked_q <= '0;
      wait_picks_q  <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q  <= '0;
      issued_q <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        stage_q[p][1] <= stage_l0[p];
        for (int k = 2; k <= 4; k++) begin
          stage_q[p][k] <= stage_q[p][k-1];
        end
      end
      issued_q <= (issued_q | issued_set) & ~alloc_mask;
    end
  end

  always_comb begin
    alloc_mask = '0;
    for (int k = 0; k < DISP_WIDTH; k++) begin
      if (alloc[k].lq_we) begin
        alloc_mask[alloc[k].lq_ptr.idx] = 1'b1;
      end
    end
  end

  always_comb begin
    if (CheckPipe) begin
      assume (!half_req_i.valid);
      for (int p = 0; p < LD_PIPES; p++) begin
        // The scheduler issues a live load once, when the pipe is free
        if (issue_valid_i[p]) begin
          assume (u_dut.valid_q[issue_idx_i[p]] && !issued_q[issue_idx_i[p]]);
          assume (parked[issue_idx_i[p]] && (u_dut.wait_q[issue_idx_i[p]] == WAIT_NONE));
          assume (u_dut.op_q[issue_idx_i[p]] inside {OP_LOAD, OP_LR});
        end
        if (issue_valid_i[0] && issue_valid_i[1]) begin
          assume (issue_idx_i[0] != issue_idx_i[1]);
        end
        if (issue_valid_i[p]) begin
          assume (pass_count(issue_idx_i[p]) == '0);
        end

        // L2 and L4 follow the stages, and a killed load leaves the pipe
        assume (l2_i[p].valid == (stage_q[p][2].valid && u_dut.valid_q[stage_q[p][2].idx]));
        assume (l2_i[p].lq_ptr.idx == stage_q[p][2].idx);
        assume (l4_i[p].valid == (stage_q[p][4].valid && u_dut.valid_q[stage_q[p][4].idx]
                                  && u_dut.in_pipe_q[stage_q[p][4].idx]));
        assume (l4_i[p].lq_ptr.idx == stage_q[p][4].idx);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (CheckPipe && !init_q && rst_ni) begin
      // Induction strengthening: a live load makes one pass at a time, and
      // is not ready while it makes it
      for (int j = 0; j < LQ_DEPTH; j++) begin
        if (u_dut.valid_q[j]) begin
          assert (pass_count(j) <= 3'd1);
          if (pass_count(j) != '0) begin
            assert (!candidate[j]);
          end
        end
      end
      // Property 5: with the pipe's hold, a ready load behind older ones is
      // picked within PipeBound cycles at this LQ depth
      if (tracked_ready) begin
        assert (ready_wait_q < ready_cnt_t'(PipeBound));
      end

      // Induction strengthening: every pick made while the tracked load
      // waits takes an entry that was not picked before in that wait, and
      // that entry stays out of the candidates for the rest of the wait
      assert (wait_picks_q == ready_cnt_t'($countones(wait_picked_q)));
      assert ((wait_picked_q & candidate) == '0);
      assert (!wait_picked_q[track_q]);
      if (ready_wait_q == '0) begin
        assert (wait_picked_q == '0);
      end
    end
  end

  // Reachability of the cases the properties speak about
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (ref_count == (LQ_IDX_W + 1)'(LQ_DEPTH));
      cover (flush_q && (ref_killed_q != '0) && (ref_count > 1) && (ref_head_q.wrap != ref_tail_q.wrap));
      cover (retire_cnt_i == 3'd4);
      cover (tracked_ready && (ready_wait_q == 8'd2) && (candidate_q & older & ~candidate) != '0);
      cover (fill_woken_q != '0);
    end
  end

endmodule
