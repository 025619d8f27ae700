// =============================================================================
// hw_lsu_lq.sv : Load queue
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_lq
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input  disp_alloc_t [DISP_WIDTH-1:0] alloc_i,
    input  ssp_d1_t     [DISP_WIDTH-1:0] ssp_d1_i,
    output lq_ptr_t                      tail_o,
    output lq_ptr_t                      head_o,
    output lq_cnt_t                      free_o,
    output lq_cnt_t                      count_o,

    // ROB
    input rob_id_t                       rob_head_id_i,
    input logic    [LD_RETIRE_CNT_W-1:0] retire_cnt_i,
    input logic                          flush_valid_i,
    input rob_id_t                       flush_rob_id_i,

    // Load pipes
    output lq_replay_t  [LD_PIPES-1:0] replay_o,
    input  lq_replay_t                 half_req_i,
    output logic                       half_ready_o,
    output logic        [LD_PIPES-1:0] issue_ready_o,
    input  lq_ptr_t     [LD_PIPES-1:0] rd_ptr_i,
    output lq_rd_t      [LD_PIPES-1:0] rd_o,
    output logic        [LQ_DEPTH-1:0] owed_o,
    output lq_barrier_t                barrier_o,
    input  ld_l2_t      [LD_PIPES-1:0] l2_i,
    input  logic        [LD_PIPES-1:0] l2_half_i,
    input  logic        [LD_PIPES-1:0] l2_wait_i,
    input  ld_take_t    [LD_PIPES-1:0] l3_take_i,
    input  fwd_result_t [LD_PIPES-1:0] l3_fwd_i,
    input  ld_l4_t      [LD_PIPES-1:0] l4_i,
    input  logic        [LD_PIPES-1:0] l4_pass_i,

    // Wake sources
    input  sq_ptr_t                  sq_head_i,
    input  sq_view_t [ SQ_DEPTH-1:0] sq_view_i,
    input  logic     [CSB_DEPTH-1:0] csb_valid_i,
    output logic     [CSB_DEPTH-1:0] csb_wait_o,
    input  logic                     st_addr_pulse_i,
    input  logic                     dtlb_refill_i,
    input  logic                     mshr_free_i,
    input  logic                     l1d_online_i,

    // Searches
    input st_search_t [ST_PIPES-1:0] st_search_i,
    input logic                      inv_valid_i,
    input line_addr_t                inv_line_i,

    // Miss data and late writeback
    input  logic      fill_valid_i,
    input  l1d_fill_t fill_i,
    output logic      fill_ready_o,
    input  late_req_t late_req_i,
    output logic      late_gnt_o,
    output logic      late_wb_valid_o,
    output wb_t       late_wb_o,

    // Squash and ordering
    output lq_squash_t squash_o,
    output lq_head_t   head_view_o,
    input  logic       head_done_i
);

  typedef logic [LQ_DEPTH-1:0] entry_vec_t;
  typedef logic [LQ_IDX_W:0] lq_age_t;

  // Live entries no older (or, when strict, younger) than a pointer. They lie
  // in the ring from the pointer up to the head, so each pointer is decoded
  // once and every entry takes one gate instead of an age subtract and compare.
  function automatic entry_vec_t ring_from(lq_ptr_t ptr, lq_ptr_t head, logic strict);
    entry_vec_t from_ptr;
    entry_vec_t from_head;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      from_ptr[i]  = strict ? (lq_idx_t'(i) > ptr.idx) : (lq_idx_t'(i) >= ptr.idx);
      from_head[i] = lq_idx_t'(i) >= head.idx;
    end
    ring_from = (ptr.wrap == head.wrap) ? (from_ptr | ~from_head) : (from_ptr & ~from_head);
  endfunction

  // ===========================================================================
  // Entry state
  // ===========================================================================

  entry_vec_t                     valid_q;
  entry_vec_t                     done_q;
  entry_vec_t                     ready_q;
  entry_vec_t                     in_pipe_q;
  entry_vec_t                     searched_q;
  entry_vec_t                     translated_q;
  entry_vec_t                     mark_q;
  entry_vec_t                     exc_q;
  entry_vec_t                     split_q;
  entry_vec_t                     fwd_valid_q;
  entry_vec_t                     dep_valid_q;
  entry_vec_t                     blocked_q;
  ld_wait_e   [LQ_DEPTH-1:0]      wait_q;
  entry_vec_t                     barrier_q;
  mem_op_e    [LQ_DEPTH-1:0]      op_q;
  amo_op_e    [LQ_DEPTH-1:0]      amo_q;
  mem_size_e  [LQ_DEPTH-1:0]      size_q;
  entry_vec_t                     unsigned_q;
  entry_vec_t                     aq_q;
  entry_vec_t                     rl_q;
  logic       [LQ_DEPTH-1:0][3:0] fence_pred_q;
  logic       [LQ_DEPTH-1:0][3:0] fence_succ_q;
  entry_vec_t                     fence_tso_q;
  rob_id_t    [LQ_DEPTH-1:0]      rob_id_q;
  preg_t      [LQ_DEPTH-1:0]      pdst_q;
  ssit_idx_t  [LQ_DEPTH-1:0]      ssit_idx_q;
  sq_ptr_t    [LQ_DEPTH-1:0]      sq_tail_q;
  sq_ptr_t    [LQ_DEPTH-1:0]      dep_sq_q;
  vpn_t       [LQ_DEPTH-1:0]      page_q;
  page_ofs_t  [LQ_DEPTH-1:0]      offset_q;
  byte_mask_t [LQ_DEPTH-1:0]      mask_q;
  lq_link_t   [LQ_DEPTH-1:0]      link_q;
  exc_cause_e [LQ_DEPTH-1:0]      cause_q;
  sq_ptr_t    [LQ_DEPTH-1:0]      wait_sq_q;
  csb_idx_t   [LQ_DEPTH-1:0]      wait_csb_q;
  sq_ptr_t    [LQ_DEPTH-1:0]      fwd_sq_q;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  lq_ptr_t                        head_q;
  lq_ptr_t                        head_d;
  lq_ptr_t                        tail_q;
  lq_ptr_t                        tail_d;
  lq_age_t                        count;
  logic       [         2:0]      alloc_cnt;
  entry_vec_t                     retire;
  entry_vec_t                     head_vec;
  entry_vec_t                     kill;
  entry_vec_t                     killed_q;
  logic                           walkback_q;
  logic       [         0:0]      walkback_any;
  entry_vec_t [         0:0]      walkback_oldest;
  lq_ptr_t    [         0:0]      walkback_ptr;
  logic                           unused_oldest;
  rob_id_t                        flush_age;

  always_comb begin
    alloc_cnt = '0;
    for (int s = 0; s < DISP_WIDTH; s++) begin
      alloc_cnt += 3'(alloc_i[s].lq_we);
    end
  end

  assign count   = lq_age(tail_q, head_q);
  assign count_o = lq_cnt_t'(count);
  assign free_o  = lq_cnt_t'(LQ_DEPTH) - lq_cnt_t'(count);
  assign head_o  = head_q;
  assign tail_o  = tail_q;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      head_vec[i] = lq_idx_t'(i) == head_q.idx;
    end
  end

  // Retirement frees up to four entries from the head
  always_comb begin
    retire = '0;
    for (int k = 0; k < LD_RETIRE_W; k++) begin
      if (LD_RETIRE_CNT_W'(k) < retire_cnt_i) begin
        retire[lq_ptr_add(head_q, k).idx] = 1'b1;
      end
    end
  end

  assign head_d = lq_ptr_add(head_q, 32'(retire_cnt_i));

  // Flush kills by ROB age in its own cycle
  assign flush_age = rob_age(flush_rob_id_i, rob_head_id_i);

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      kill[i] = flush_valid_i && valid_q[i] && (rob_age(rob_id_q[i], rob_head_id_i) >= flush_age);
    end
  end

  // The killed entries are the youngest ones, and the tail walks back to the
  // oldest of them in the cycle after the flush
  hw_lsu_lq_pick #(
      .Depth(LQ_DEPTH),
      .Picks(1)
  ) u_walkback_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (killed_q),
      .start_i     (head_q.idx),
      .start_wrap_i(head_q.wrap),
      .valid_o     (walkback_any),
      .onehot_o    (walkback_oldest),
      .ptr_o       (walkback_ptr)
  );

  assign unused_oldest = ^walkback_oldest;

  always_comb begin
    if (walkback_q && walkback_any[0]) begin
      tail_d = walkback_ptr[0];
    end else begin
      tail_d = lq_ptr_add(tail_q, 32'(alloc_cnt));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      killed_q   <= '0;
      walkback_q <= 1'b0;
    end else begin
      head_q     <= head_d;
      tail_q     <= tail_d;
      killed_q   <= kill;
      walkback_q <= flush_valid_i;
    end
  end

  // ===========================================================================
  // Response-owed bits
  // ===========================================================================

  entry_vec_t       owed_q;
  entry_vec_t [1:0] owed_seen_q;
  logic       [1:0] online_seen_q;
  entry_vec_t       owed_set;
  entry_vec_t       owed_clear;
  logic             fill_take;
  logic             fill_use;

  assign fill_take = fill_valid_i && fill_ready_o;

  // Fills that arrive before the L1D is online answer requests made before
  // the reset and are dropped
  assign fill_use  = fill_take && l1d_online_i;

  // A miss answered to a pass that a flush has since killed still owes its
  // data. owed_set is therefore taken without the pass valid.
  always_comb begin
    owed_set   = '0;
    owed_clear = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (l4_i[p].owed_set) begin
        owed_set[l4_i[p].lq_ptr.idx] = 1'b1;
      end
    end
    if (fill_use) begin
      owed_clear[fill_i.id] = 1'b1;
    end
  end

  // History of the owed bits and the online state, for a load in L2 to see
  // what its pass read in L0 and L1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q        <= '0;
      owed_seen_q   <= '0;
      online_seen_q <= '0;
    end else begin
      owed_q        <= (owed_q | owed_set) & ~owed_clear;
      owed_seen_q   <= {owed_seen_q[0], owed_q};
      online_seen_q <= {online_seen_q[0], l1d_online_i};
    end
  end

  assign owed_o = owed_q;

  // ===========================================================================
  // CSB entries that parked loads wait for
  // ===========================================================================

  logic [CSB_DEPTH-1:0] csb_wait_d;
  logic [CSB_DEPTH-1:0] csb_wait_q;

  always_comb begin
    csb_wait_d = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (valid_q[i] && !done_q[i] && !in_pipe_q[i] && (wait_q[i] == WAIT_CSB)) begin
        csb_wait_d[wait_csb_q[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csb_wait_q <= '0;
    end else begin
      csb_wait_q <= csb_wait_d;
    end
  end

  assign csb_wait_o = csb_wait_q;

  // ===========================================================================
  // Searches
  // ===========================================================================

  entry_vec_t                inval_line;
  entry_vec_t                inval_hit;
  entry_vec_t                load_vec;
  entry_vec_t                done_now;
  entry_vec_t                park;
  entry_vec_t                rob_head;
  dw_addr_t   [LQ_DEPTH-1:0] entry_dw;
  logic                      head_at_rob;
  logic                      late_lr;
  logic                      late_split;
  logic                      late_load;
  lq_idx_t                   late_idx;
  entry_vec_t                fill_wb;
  entry_vec_t                fill_late;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      load_vec[i] = op_q[i] == OP_LOAD;
      entry_dw[i] = {page_q[i][PPN_W-1:0], offset_q[i][PAGE_OFS_W-1:DWORD_OFS_W]};
    end
  end

  // The search takes the L4 passes before the kill of this cycle and drops a
  // killed candidate in S3
  always_comb begin
    done_now = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (l4_pass_i[p] && l4_i[p].done) begin
        done_now[l4_i[p].lq_ptr.idx] = 1'b1;
      end
    end
  end

  // Passes in L4 that took no data
  always_comb begin
    park = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (l4_pass_i[p] && !l4_i[p].done && (l4_i[p].wait_reason != WAIT_MISS)) begin
        park[l4_i[p].lq_ptr.idx] = 1'b1;
      end
    end
  end

  // Age order of the entries against each searching pointer
  entry_vec_t [ST_PIPES-1:0] store_younger;
  entry_vec_t [LD_PIPES-1:0] exec_younger;
  entry_vec_t                late_younger;
  entry_vec_t                barrier_younger;

  always_comb begin
    for (int q = 0; q < ST_PIPES; q++) begin
      store_younger[q] = ring_from(st_search_i[q].lq_tail, head_q, 1'b0);
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      exec_younger[p] = ring_from(l2_i[p].lq_ptr, head_q, 1'b1);
    end
    late_younger    = ring_from(lq_entry_ptr(late_idx, head_q), head_q, 1'b1);
    barrier_younger = ring_from(barrier_o.lq_ptr, head_q, 1'b0);
  end

  // Only the LQ head can be the operation at the ROB head
  assign head_at_rob = valid_q[head_q.idx] && (rob_id_q[head_q.idx] == rob_head_id_i);
  assign rob_head = head_at_rob ? head_vec : '0;

  // Results taken for the late port, as the marked-load compare sees them. An
  // LR result of the ordering unit always belongs to the LQ head, and it never
  // meets miss data in the same cycle. Both the held result and the miss data
  // count before the flush of this cycle, because every load that a killed
  // result squashes is younger and killed too, and S3 drops it.
  assign late_lr = late_req_i.busy && valid_q[head_q.idx] && (op_q[head_q.idx] == OP_LR);
  assign late_split = late_req_i.busy && valid_q[head_q.idx] && (op_q[head_q.idx] == OP_LOAD)
                      && split_q[head_q.idx];
  assign late_load = late_lr || late_split || (fill_late != '0);
  assign late_idx = late_req_i.busy ? head_q.idx : fill_i.id;

  hw_lsu_lq_search #(
      .MemModel(MemModel)
  ) u_search (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_i         (head_q),
      .store_younger_i(store_younger),
      .exec_younger_i (exec_younger),
      .late_younger_i (late_younger),
      .valid_i        (valid_q),
      .searched_i     (searched_q),
      .load_i         (load_vec),
      .split_i        (split_q),
      .done_i         (done_q | done_now),
      .mark_i         (mark_q),
      .retire_i       (retire),
      .retire_cnt_i   (retire_cnt_i),
      .rob_head_i     (rob_head),
      .dw_i           (entry_dw),
      .mask_i         (mask_q),
      .fwd_valid_i    (fwd_valid_q),
      .fwd_sq_i       (fwd_sq_q),
      .rob_id_i       (rob_id_q),
      .ssit_idx_i     (ssit_idx_q),
      .rob_head_id_i  (rob_head_id_i),
      .flush_valid_i  (flush_valid_i),
      .flush_rob_id_i (flush_rob_id_i),
      .sq_head_i      (sq_head_i),
      .st_search_i    (st_search_i),
      .l2_i           (l2_i),
      .l2_half_i      (l2_half_i),
      .l2_wait_i      (l2_wait_i),
      .park_i         (park),
      .l3_take_i      (l3_take_i),
      .l3_fwd_i       (l3_fwd_i),
      .l4_i           (l4_i),
      .l4_pass_i      (l4_pass_i),
      .late_i         (late_load),
      .late_split_i   (late_split),
      .late_idx_i     (late_idx),
      .late_halves_i  (late_req_i.halves),
      .inv_valid_i    (inv_valid_i),
      .inv_line_i     (inv_line_i),
      .inval_line_o   (inval_line),
      .inval_hit_o    (inval_hit),
      .squash_o       (squash_o)
  );

  // ===========================================================================
  // Wake and replay
  // ===========================================================================

  entry_vec_t                wake;
  logic       [LD_PIPES-1:0] park_wake;
  ld_l4_t     [LD_PIPES-1:0] l4_entry;
  lq_link_t   [LD_PIPES-1:0] l4_link;
  entry_vec_t                candidate;
  entry_vec_t                replay_pick;

  hw_lsu_lq_wake u_wake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_i           (head_q),
      .barrier_younger_i(barrier_younger),
      .valid_i          (valid_q),
      .done_i           (done_q),
      .barrier_i        (barrier_q),
      .wait_i           (wait_q),
      .wait_sq_i        (wait_sq_q),
      .wait_csb_i       (wait_csb_q),
      .sq_tail_i        (sq_tail_q),
      .blocked_i        (blocked_q),
      .owed_i           (owed_q),
      .l4_i             (l4_i),
      .sq_head_i        (sq_head_i),
      .sq_view_i        (sq_view_i),
      .csb_valid_i      (csb_valid_i),
      .st_addr_pulse_i  (st_addr_pulse_i),
      .dtlb_refill_i    (dtlb_refill_i),
      .mshr_free_i      (mshr_free_i),
      .l1d_online_i     (l1d_online_i),
      .wake_o           (wake),
      .park_wake_o      (park_wake),
      .barrier_o        (barrier_o)
  );

  // Outcome as the entries take it. The entry keeps one link field, so the
  // meaning that the outcome needs is chosen here once per pipe.
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      l4_entry[p]          = l4_i[p];
      l4_entry[p].wake_now = l4_i[p].wake_now || park_wake[p];
      if (l4_i[p].done) begin
        l4_link[p] = link_from_sq(l4_i[p].fwd_sq);
      end else if (l4_i[p].exc) begin
        l4_link[p] = link_from_cause(l4_i[p].cause);
      end else if (l4_i[p].wait_reason == WAIT_CSB) begin
        l4_link[p] = link_from_csb(l4_i[p].wait_csb);
      end else begin
        l4_link[p] = link_from_sq(l4_i[p].wait_sq);
      end
    end
  end

  // A load killed in its select cycle is still replayed, and the pipe drops it
  // at L0 by the flush of the cycle before. This keeps the flush compare off
  // the select path.
  assign candidate = valid_q & ready_q & ~in_pipe_q & ~done_q;

  hw_lsu_lq_select u_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_i       (head_q),
      .ready_i      (candidate),
      .pick_o       (replay_pick),
      .half_req_i   (half_req_i),
      .half_ready_o (half_ready_o),
      .replay_o     (replay_o),
      .issue_ready_o(issue_ready_o)
  );

  // ===========================================================================
  // Miss data and late writeback
  // ===========================================================================

  entry_vec_t fill_hit;
  logic       late_valid_q;
  logic       active_q;
  wb_t        late_wb_q;
  lq_idx_t    fill_idx;

  assign fill_idx     = fill_i.id;
  assign late_gnt_o   = late_req_i.valid;
  // Miss data waits while the ordering unit holds a result, killed or not, so that the
  // ready output comes from flops
  assign fill_ready_o = active_q && !late_req_i.busy;

  always_comb begin
    fill_hit = '0;
    if (fill_use) begin
      fill_hit[fill_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      late_valid_q <= 1'b0;
    end else begin
      active_q     <= 1'b1;
      late_valid_q <= late_req_i.valid || (fill_wb != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (late_req_i.valid) begin
      late_wb_q <= late_req_i.wb;
    end else if (fill_wb != '0) begin
      late_wb_q.pdst <= pdst_q[fill_idx];
      late_wb_q.rob_id <= rob_id_q[fill_idx];
      late_wb_q.data <= load_format(
          fill_i.data, offset_q[fill_idx][DWORD_OFS_W-1:0], size_q[fill_idx], unsigned_q[fill_idx]
      );
    end
  end

  assign late_wb_valid_o = late_valid_q;
  assign late_wb_o       = late_wb_q;

  // ===========================================================================
  // Allocation lanes
  // ===========================================================================

  // The entries of one dispatch group follow the tail without a gap, so no
  // two of its slots share an index modulo the dispatch width. Each slot is
  // steered once to the lane of its index, and every entry reads its own lane.
  localparam int unsigned Lanes = DISP_WIDTH;
  localparam int unsigned LaneW = $clog2(Lanes);

  disp_alloc_t [Lanes-1:0]            alloc_lane;
  ssp_d1_t     [Lanes-1:0]            d1_lane;
  logic        [Lanes-1:0][Lanes-1:0] alloc_to_lane;
  logic        [Lanes-1:0][Lanes-1:0] d1_to_lane;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      alloc_lane[l] = '0;
      d1_lane[l]    = '0;
      for (int s = 0; s < DISP_WIDTH; s++) begin
        alloc_to_lane[l][s] = alloc_i[s].lq_we && (alloc_i[s].lq_ptr.idx[LaneW-1:0] == LaneW'(l));
        d1_to_lane[l][s] = ssp_d1_i[s].lq_we && (ssp_d1_i[s].lq_ptr.idx[LaneW-1:0] == LaneW'(l));
        alloc_lane[l] |= alloc_to_lane[l][s] ? alloc_i[s] : '0;
        d1_lane[l] |= d1_to_lane[l][s] ? ssp_d1_i[s] : '0;
      end
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  for (genvar i = 0; i < LQ_DEPTH; i++) begin : g_entry
    hw_lsu_lq_entry #(
        .MemModel(MemModel),
        .Index   (i)
    ) u_entry (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_i      (alloc_lane[i%Lanes]),
        .ssp_d1_i     (d1_lane[i%Lanes]),
        .l2_i         (l2_i),
        .l4_i         (l4_entry),
        .l4_link_i    (l4_link),
        .kill_i       (kill[i]),
        .retire_i     (retire[i]),
        .pick_i       (replay_pick[i]),
        .wake_i       (wake[i]),
        .fill_i       (fill_hit[i]),
        .inval_hit_i  (inval_hit[i]),
        .inval_line_i (inval_line[i]),
        .rob_head_i   (rob_head[i]),
        .lq_head_i    (head_vec[i]),
        .head_done_i  (head_done_i && head_vec[i]),
        .owed_seen_i  (owed_seen_q[0][i] || owed_seen_q[1][i]),
        .online_seen_i(&online_seen_q),
        .fill_wb_o    (fill_wb[i]),
        .fill_late_o  (fill_late[i]),
        .valid_o      (valid_q[i]),
        .done_o       (done_q[i]),
        .ready_o      (ready_q[i]),
        .in_pipe_o    (in_pipe_q[i]),
        .searched_o   (searched_q[i]),
        .translated_o (translated_q[i]),
        .mark_o       (mark_q[i]),
        .exc_o        (exc_q[i]),
        .split_o      (split_q[i]),
        .fwd_valid_o  (fwd_valid_q[i]),
        .dep_valid_o  (dep_valid_q[i]),
        .blocked_o    (blocked_q[i]),
        .wait_o       (wait_q[i]),
        .barrier_o    (barrier_q[i]),
        .op_o         (op_q[i]),
        .amo_o        (amo_q[i]),
        .size_o       (size_q[i]),
        .is_unsigned_o(unsigned_q[i]),
        .aq_o         (aq_q[i]),
        .rl_o         (rl_q[i]),
        .fence_pred_o (fence_pred_q[i]),
        .fence_succ_o (fence_succ_q[i]),
        .fence_tso_o  (fence_tso_q[i]),
        .rob_id_o     (rob_id_q[i]),
        .pdst_o       (pdst_q[i]),
        .ssit_idx_o   (ssit_idx_q[i]),
        .sq_tail_o    (sq_tail_q[i]),
        .dep_sq_o     (dep_sq_q[i]),
        .page_o       (page_q[i]),
        .offset_o     (offset_q[i]),
        .mask_o       (mask_q[i]),
        .link_o       (link_q[i])
    );
  end

  // Link meanings, each valid in its own entry state
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      wait_sq_q[i]  = link_to_sq(link_q[i]);
      wait_csb_q[i] = link_to_csb(link_q[i]);
      fwd_sq_q[i]   = link_to_sq(link_q[i]);
      cause_q[i]    = link_to_cause(link_q[i]);
    end
  end

  // ===========================================================================
  // Read ports and head view
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      rd_o[p].op          = op_q[rd_ptr_i[p].idx];
      rd_o[p].size        = size_q[rd_ptr_i[p].idx];
      rd_o[p].is_unsigned = unsigned_q[rd_ptr_i[p].idx];
      rd_o[p].pdst        = pdst_q[rd_ptr_i[p].idx];
      rd_o[p].rob_id      = rob_id_q[rd_ptr_i[p].idx];
      rd_o[p].sq_tail     = sq_tail_q[rd_ptr_i[p].idx];
      rd_o[p].dep_valid   = dep_valid_q[rd_ptr_i[p].idx];
      rd_o[p].dep_sq      = dep_sq_q[rd_ptr_i[p].idx];
      rd_o[p].translated  = translated_q[rd_ptr_i[p].idx];
      rd_o[p].page        = page_q[rd_ptr_i[p].idx];
      rd_o[p].offset      = offset_q[rd_ptr_i[p].idx];
    end
  end

  always_comb begin
    head_view_o.valid = valid_q[head_q.idx];
    head_view_o.lq_ptr = head_q;
    head_view_o.op = op_q[head_q.idx];
    head_view_o.amo = amo_q[head_q.idx];
    head_view_o.size = size_q[head_q.idx];
    head_view_o.is_unsigned = unsigned_q[head_q.idx];
    head_view_o.aq = aq_q[head_q.idx];
    head_view_o.rl = rl_q[head_q.idx];
    head_view_o.fence_pred = fence_pred_q[head_q.idx];
    head_view_o.fence_succ = fence_succ_q[head_q.idx];
    head_view_o.fence_tso = fence_tso_q[head_q.idx];
    head_view_o.rob_id = rob_id_q[head_q.idx];
    head_view_o.pdst = pdst_q[head_q.idx];
    head_view_o.at_head     = valid_q[head_q.idx] && !done_q[head_q.idx]
                           && (wait_q[head_q.idx] == WAIT_HEAD);
    head_view_o.exc = exc_q[head_q.idx];
    head_view_o.cause = cause_q[head_q.idx];
    head_view_o.tval = {page_q[head_q.idx], offset_q[head_q.idx]};
    head_view_o.split = split_q[head_q.idx];
    head_view_o.translated = translated_q[head_q.idx];
    head_view_o.page = page_q[head_q.idx];
    head_view_o.offset = offset_q[head_q.idx];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  entry_vec_t window;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      window[i] = lq_age(lq_entry_ptr(lq_idx_t'(i), head_q), head_q) < count;
    end
  end
`endif

  `HW_ASSERT_NEVER(a_alloc_in_flush, flush_valid_i && (alloc_cnt != '0))
  `HW_ASSERT_NEVER(a_alloc_in_walkback, walkback_q && (alloc_cnt != '0))
  `HW_ASSERT_NEVER(a_alloc_overflow, (count + lq_age_t'(alloc_cnt)) > lq_age_t'(LQ_DEPTH))
  `HW_ASSERT_NEVER(a_retire_overflow, lq_age_t'(retire_cnt_i) > count)
  `HW_ASSERT_NEVER(a_retire_killed, |(retire & kill))
  `HW_ASSERT_NEVER(a_live_outside, |(valid_q & ~window))
  `HW_ASSERT(a_live_window, !walkback_q |-> (valid_q == window))
  `HW_ASSERT_NEVER(a_fill_not_owed, fill_use && !owed_q[fill_idx])
  `HW_ASSERT_NEVER(a_late_collision, late_req_i.valid && fill_take)
  `HW_ASSERT_ONEHOT0(a_fill_wb_onehot, fill_wb)
  `HW_ASSERT_NEVER(a_late_lr_with_fill, late_lr && (fill_wb != '0))
  `HW_ASSERT_NEVER(a_late_split_with_fill, late_split && (fill_wb != '0))
  `HW_ASSERT(a_late_held_killed, (late_lr || late_split) && !late_req_i.valid |-> kill[head_q.idx])
  `HW_ASSERT_NEVER(a_fill_late_missed, |(fill_wb & ~fill_late))
  `HW_ASSERT(a_late_lr_at_head, late_lr |-> head_at_rob && searched_q[head_q.idx])
  `HW_ASSERT(a_late_lr_waits, late_lr |-> !done_q[head_q.idx] && (wait_q[head_q.idx] == WAIT_HEAD))
  `HW_ASSERT_NEVER(a_late_fill_unsearched, |(fill_wb & ~searched_q))
  `HW_ASSERT_KNOWN(a_late_known, late_wb_valid_o)
  `HW_ASSERT_KNOWN(a_fill_ready_known, fill_ready_o)
  `HW_ASSERT_NEVER(a_retire_width, retire_cnt_i > LD_RETIRE_CNT_W'(LD_RETIRE_W))

  for (genvar l = 0; l < Lanes; l++) begin : g_assert_lane
    `HW_ASSERT_ONEHOT0(a_alloc_lane, alloc_to_lane[l])
    `HW_ASSERT_ONEHOT0(a_d1_lane, d1_to_lane[l])
  end

  `HW_COVER(c_two_replays, replay_o[0].valid && replay_o[1].valid)
  `HW_COVER(c_walkback, walkback_q && walkback_any[0])
  `HW_COVER(c_violation, squash_o.valid && squash_o.violation)
  `HW_COVER(c_inval_squash, squash_o.valid && !squash_o.violation)
  `HW_COVER(c_fill_dropped, fill_use && (fill_wb == '0))
  `HW_COVER(c_full, count == lq_age_t'(LQ_DEPTH))

  for (genvar i = 0; i < LQ_DEPTH; i++) begin : g_assert_retire
    `HW_ASSERT(a_retire_frees, retire[i] |=> !valid_q[i])
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_assert_replay
    `HW_ASSERT(a_replay_live,
               replay_o[p].valid && !replay_o[p].half |-> in_pipe_q[replay_o[p].lq_ptr.idx]
                                     && (valid_q[replay_o[p].lq_ptr.idx] || walkback_q))
  end

`ifndef SYNTHESIS
  // Every allocated pointer follows the tail in slot order
  for (genvar s = 0; s < DISP_WIDTH; s++) begin : g_assert_alloc
    logic [2:0] ahead;

    always_comb begin
      ahead = '0;
      for (int t = 0; t < s; t++) begin
        ahead += 3'(alloc_i[t].lq_we);
      end
    end

    `HW_ASSERT(a_alloc_order,
               alloc_i[s].lq_we |-> (alloc_i[s].lq_ptr == lq_ptr_add(tail_q, 32'(ahead))))
  end
`endif

  // A load parked on miss data has its index owed, so the L1D's miss-data
  // bound ends its wait
  for (genvar i = 0; i < LQ_DEPTH; i++) begin : g_assert_miss
    `HW_ASSERT_NEVER(a_miss_owed,
                     valid_q[i] && !done_q[i] && !ready_q[i] && !in_pipe_q[i]
                     && (wait_q[i] == WAIT_MISS) && !owed_q[i])
  end

endmodule
