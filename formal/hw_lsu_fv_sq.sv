// =============================================================================
// hw_lsu_fv_sq.sv : SQ entry accounting proof harness
// =============================================================================

module hw_lsu_fv_sq
  import hw_lsu_pkg::*;
#(
    parameter bit CheckBound = 1'b0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic       [  DISP_WIDTH-1:0] alloc_req_i,
    input logic       [             1:0] retire_cnt_i,
    input logic                          flush_valid_i,
    input logic       [      SQ_IDX_W:0] flush_pos_i,
    input sq_ptr_t    [    ST_PIPES-1:0] rd_ptr_i,
    input st_s1_t     [    ST_PIPES-1:0] s1_i,
    input sq_replay_t [    ST_PIPES-1:0] s3_i,
    input logic       [    ST_PIPES-1:0] data_valid_i,
    input st_data_t   [    ST_PIPES-1:0] data_i,
    input logic       [CSB_INSERT_W-1:0] csb_ready_i,
    input disp_slot_t [  DISP_WIDTH-1:0] slot_i
);

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  disp_alloc_t [  DISP_WIDTH-1:0] alloc;
  ssp_d1_t     [  DISP_WIDTH-1:0] ssp_d1;
  sq_ptr_t                        tail;
  sq_ptr_t                        head;
  sq_cnt_t                        free;
  sq_cnt_t                        count;
  rob_id_t                        rob_head;
  rob_id_t                        flush_rob_id;
  st_replay_t  [    ST_PIPES-1:0] replay;
  logic        [    ST_PIPES-1:0] issue_ready;
  sq_rd_t      [    ST_PIPES-1:0] rd;
  sq_view_t    [    SQ_DEPTH-1:0] view;
  logic        [  CMPL_PORTS-1:0] cmpl_valid;
  rob_id_t     [  CMPL_PORTS-1:0] cmpl_rob_id;
  csb_insert_t [CSB_INSERT_W-1:0] csb_insert;
  logic        [CSB_INSERT_W-1:0] csb_accept;
  sq_head_t                       head_view;
  logic                           committed_empty;

  assign ssp_d1 = '0;

  hw_lsu_sq u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc),
      .ssp_d1_i         (ssp_d1),
      .tail_o           (tail),
      .head_o           (head),
      .free_o           (free),
      .count_o          (count),
      .rob_head_id_i    (rob_head),
      .retire_cnt_i     (retire_cnt_i),
      .flush_valid_i    (flush_valid_i),
      .flush_rob_id_i   (flush_rob_id),
      .replay_o         (replay),
      .half_req_i       ('0),
      .half_ready_o     (),
      .issue_ready_o    (issue_ready),
      .rd_ptr_i         (rd_ptr_i),
      .rd_o             (rd),
      .s1_i             (s1_i),
      .s3_i             (s3_i),
      .data_valid_i     (data_valid_i),
      .data_i           (data_i),
      .dtlb_refill_i    (1'b0),
      .view_o           (view),
      .cmpl_valid_o     (cmpl_valid),
      .cmpl_rob_id_o    (cmpl_rob_id),
      .csb_insert_o     (csb_insert),
      .csb_accept_i     (csb_accept),
      .head_view_o      (head_view),
      .head_done_i      (1'b0),
      .committed_empty_o(committed_empty),
      .split_done_i     (1'b0),
      .split_ppn_we_i   (1'b0),
      .split_ppn_lo_i   ('0),
      .split_ppn_hi_i   ('0)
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

  sq_ptr_t    ref_head_q;
  sq_ptr_t    ref_cmt_q;
  sq_ptr_t    ref_tail_q;
  entry_vec_t ref_valid_q;
  entry_vec_t ref_committed_q;
  entry_vec_t ref_done_q;
  rob_id_t    rob_base_q;
  logic       flush_q;

  // Entry pointer with the wrap bit of a live entry
  logic       [SQ_IDX_W:0] ref_count;
  logic       [SQ_IDX_W:0] ref_uncommitted;
  logic       [       2:0] alloc_cnt;
  logic       [       1:0] accept_cnt;
  logic       [       1:0] ready_cnt;
  entry_vec_t              ref_kill;
  sq_ptr_t                 ref_tail_after;
  sq_ptr_t                 ref_tail_pre_q;
  entry_vec_t              ref_killed_q;
  entry_vec_t              ref_window;
  entry_vec_t              ref_cmt_window;
  entry_vec_t              ref_cut;

  assign ref_count       = sq_age(ref_tail_q, ref_head_q);
  assign ref_uncommitted = sq_age(ref_tail_q, ref_cmt_q);
  // The ROB holds only the uncommitted stores, in order from the commit
  // point, so a store's ROB id is the head's id plus its age from there. A
  // flush names the store at flush_pos_i, or the next operation.
  assign rob_head        = rob_base_q;
  assign flush_rob_id    = rob_base_q + rob_id_t'(flush_pos_i);

  function automatic rob_id_t entry_rob(int unsigned idx);
    entry_rob = rob_base_q + rob_id_t'(sq_age(sq_entry_ptr(SQ_IDX_W'(idx), ref_cmt_q), ref_cmt_q));
  endfunction

  // Dispatch allocates in order at the tail, never in a flush cycle or the
  // cycle after, and never past the free entries
  always_comb begin
    sq_ptr_t next;
    alloc_cnt = '0;
    next      = ref_tail_q;
    for (int k = 0; k < DISP_WIDTH; k++) begin
      alloc[k]             = '0;
      alloc[k].slot        = slot_i[k];
      alloc[k].slot.op     = OP_STORE;
      alloc[k].slot.rob_id = rob_base_q + rob_id_t'(ref_uncommitted) + rob_id_t'(alloc_cnt);
      alloc[k].sq_we       = alloc_req_i[k] && rst_ni && !flush_valid_i && !flush_q;
      alloc[k].sq_ptr      = next;
      if (alloc[k].sq_we) begin
        next      = sq_ptr_add(next, 1);
        alloc_cnt = alloc_cnt + 3'd1;
      end
    end
  end

  always_comb begin
    assume (32'(alloc_cnt) + 32'(ref_count) <= SQ_DEPTH);
  end

  // A flush names a live operation or the next one (ROB)
  always_comb begin
    if (flush_valid_i) begin
      assume (flush_pos_i <= ref_uncommitted);
    end
  end

  // Retire only completed stores, oldest first, and only those older than a
  // flush of the same cycle (ROB). A store may retire in the cycle its
  // completion is shown.
  entry_vec_t done_now;
  logic [1:0] done_run;

  always_comb begin
    done_now = ref_done_q;
    for (int k = 0; k < CMPL_PORTS; k++) begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (cmpl_valid[k] && ref_valid_q[i] && !ref_committed_q[i] && (entry_rob(
                i
            ) == cmpl_rob_id[k])) begin
          done_now[i] = 1'b1;
        end
      end
    end
    done_run = '0;
    if ((ref_uncommitted > 0) && done_now[ref_cmt_q.idx]) begin
      done_run = 2'd1;
      if ((ref_uncommitted > 1) && done_now[sq_ptr_add(ref_cmt_q, 1).idx]) begin
        done_run = 2'd2;
      end
    end
    assume (retire_cnt_i <= done_run);
    for (int r = 0; r < 2; r++) begin
      if (r < int'(retire_cnt_i)) begin
        assume (!ref_kill[sq_ptr_add(ref_cmt_q, r).idx]);
      end
    end
  end

  // Address and data writes name live entries, one pipe per entry. Every
  // translation hits without a fault, and no store crosses a doubleword.
  always_comb begin
    for (int p = 0; p < ST_PIPES; p++) begin
      if (s1_i[p].valid) begin
        assume (32'(s1_i[p].sq_ptr.idx) < SQ_DEPTH);
        assume (ref_valid_q[s1_i[p].sq_ptr.idx]);
        assume (s1_i[p].sq_ptr == sq_entry_ptr(s1_i[p].sq_ptr.idx, ref_head_q));
        assume (!s1_i[p].tlb_miss && !s1_i[p].exc && !s1_i[p].split);
      end
      if (s3_i[p].valid) begin
        assume (32'(s3_i[p].sq_ptr.idx) < SQ_DEPTH);
        assume (ref_valid_q[s3_i[p].sq_ptr.idx]);
      end
      if (data_valid_i[p]) begin
        assume (32'(data_i[p].sq_ptr.idx) < SQ_DEPTH);
        assume (ref_valid_q[data_i[p].sq_ptr.idx]);
        assume (data_i[p].sq_ptr == sq_entry_ptr(data_i[p].sq_ptr.idx, ref_head_q));
      end
      assume (32'(rd_ptr_i[p].idx) < SQ_DEPTH);
    end
    if (s1_i[0].valid && s1_i[1].valid) begin
      assume (s1_i[0].sq_ptr.idx != s1_i[1].sq_ptr.idx);
    end
    if (data_valid_i[0] && data_valid_i[1]) begin
      assume (data_i[0].sq_ptr.idx != data_i[1].sq_ptr.idx);
    end
  end

  // The CSB takes the offered stores in order
  always_comb begin
    csb_accept[0] = csb_ready_i[0] && csb_insert[0].valid;
    csb_accept[1] = csb_accept[0] && csb_ready_i[1] && csb_insert[1].valid;
    accept_cnt    = 2'(csb_accept[0]) + 2'(csb_accept[1]);
  end

  // Entries killed by this cycle's flush
  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      ref_kill[i] = flush_valid_i && ref_valid_q[i] && !ref_committed_q[i] &&
          (sq_age(sq_entry_ptr(SQ_IDX_W'(i), ref_cmt_q), ref_cmt_q) >= flush_pos_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q      <= '0;
      ref_cmt_q       <= '0;
      ref_tail_q      <= '0;
      ref_valid_q     <= '0;
      ref_committed_q <= '0;
      ref_done_q      <= '0;
      rob_base_q      <= '0;
      flush_q         <= 1'b0;
      ref_tail_pre_q  <= '0;
      ref_killed_q    <= '0;
    end else begin
      flush_q        <= flush_valid_i;
      ref_tail_pre_q <= ref_tail_q;
      ref_killed_q   <= ref_kill;

      // Completion, ignored for an entry that this cycle's flush kills
      for (int k = 0; k < CMPL_PORTS; k++) begin
        for (int i = 0; i < SQ_DEPTH; i++) begin
          if (cmpl_valid[k] && !ref_kill[i] && ref_valid_q[i] && !ref_committed_q[i] && (entry_rob(
                  i
              ) == cmpl_rob_id[k])) begin
            ref_done_q[i] <= 1'b1;
          end
        end
      end

      // Retirement
      for (int r = 0; r < 2; r++) begin
        if (r < int'(retire_cnt_i)) begin
          ref_committed_q[sq_ptr_add(ref_cmt_q, r).idx] <= 1'b1;
        end
      end
      ref_cmt_q <= sq_ptr_add(ref_cmt_q, int'(retire_cnt_i));

      // Drain to the CSB from the head
      for (int r = 0; r < 2; r++) begin
        if (r < int'(accept_cnt)) begin
          ref_valid_q[sq_ptr_add(ref_head_q, r).idx]     <= 1'b0;
          ref_committed_q[sq_ptr_add(ref_head_q, r).idx] <= 1'b0;
        end
      end
      ref_head_q <= sq_ptr_add(ref_head_q, int'(accept_cnt));

      // Allocation and flush, which never meet in one cycle
      for (int k = 0; k < DISP_WIDTH; k++) begin
        if (alloc[k].sq_we) begin
          ref_valid_q[alloc[k].sq_ptr.idx] <= 1'b1;
          ref_done_q[alloc[k].sq_ptr.idx]  <= 1'b0;
        end
      end
      ref_tail_q <= sq_ptr_add(ref_tail_q, int'(alloc_cnt));
      rob_base_q <= rob_base_q + rob_id_t'(retire_cnt_i);

      if (flush_valid_i) begin
        for (int i = 0; i < SQ_DEPTH; i++) begin
          if (ref_kill[i]) begin
            ref_valid_q[i] <= 1'b0;
          end
        end
        ref_tail_q <= ref_tail_after;
      end
    end
  end

  // The tail after a flush is the oldest killed entry, or stays put
  always_comb begin
    ref_tail_after = ref_tail_q;
    for (int o = SQ_DEPTH - 1; o >= 0; o--) begin
      if ((32'(o) < 32'(ref_uncommitted)) && ref_kill[sq_ptr_add(ref_cmt_q, o).idx]) begin
        ref_tail_after = sq_ptr_add(ref_cmt_q, o);
      end
    end
  end

  // Entries from the head to the tail, from the head to the commit point,
  // and from the tail to the tail before the last flush
  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      ref_window[i] = sq_age(sq_entry_ptr(SQ_IDX_W'(i), ref_head_q), ref_head_q) < ref_count;
      ref_cmt_window[i] = sq_age(sq_entry_ptr(SQ_IDX_W'(i), ref_head_q), ref_head_q) <
          sq_age(ref_cmt_q, ref_head_q);
      ref_cut[i] = sq_age(sq_entry_ptr(SQ_IDX_W'(i), ref_tail_q), ref_tail_q) <
          sq_age(ref_tail_pre_q, ref_tail_q);
    end
  end

  function automatic entry_vec_t decode(sq_idx_t idx);
    decode      = '0;
    decode[idx] = 1'b1;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // Property 4: the live entries are exactly the allocated ones that
      // were neither killed nor drained
      for (int i = 0; i < SQ_DEPTH; i++) begin
        assert (view[i].valid == ref_valid_q[i]);
        assert (view[i].committed == (ref_valid_q[i] && ref_committed_q[i]));
      end
      assert (head == ref_head_q);

      // Induction strengthening: reference order and the state behind it
      assert (ref_count <= (SQ_IDX_W + 1)'(SQ_DEPTH));
      assert (32'(ref_head_q.idx) < SQ_DEPTH);
      assert (32'(ref_cmt_q.idx) < SQ_DEPTH);
      assert (32'(ref_tail_q.idx) < SQ_DEPTH);
      assert (32'(ref_tail_pre_q.idx) < SQ_DEPTH);
      assert (sq_age(ref_cmt_q, ref_head_q) <= ref_count);
      assert (ref_valid_q == ref_window);
      assert (ref_committed_q == ref_cmt_window);
      assert (u_dut.cmt_q == ref_cmt_q);
      assert (u_dut.u_drain.head_sel_q == decode(ref_head_q.idx));
      assert (u_dut.u_drain.cmt_sel_q == decode(ref_cmt_q.idx));
      assert (u_dut.walk_q == (flush_q && (ref_killed_q != '0)));
      assert (u_dut.kill_q == (flush_q ? ref_killed_q : '0));
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (ref_valid_q[i]) begin
          if (!ref_committed_q[i]) begin
            assert (u_dut.rob_src[i] == entry_rob(i));
          end
          assert (u_dut.wrap_vec[i] == sq_entry_ptr(SQ_IDX_W'(i), ref_head_q).wrap);
          assert (u_dut.rd_src[i].op == OP_STORE);
          assert (!u_dut.commit_src[i].split && !u_dut.commit_src[i].exc);
          assert (!u_dut.rd_src[i].tlb_wait);
          if (ref_committed_q[i] || ref_done_q[i]) begin
            assert (u_dut.commit_src[i].addr_valid && u_dut.commit_src[i].data_valid);
          end
        end
      end
      for (int k = 0; k < CMPL_PORTS; k++) begin
        for (int i = 0; i < SQ_DEPTH; i++) begin
          if (cmpl_valid[k] && ref_valid_q[i] && !ref_committed_q[i] && (entry_rob(
                  i
              ) == cmpl_rob_id[k])) begin
            assert (u_dut.commit_src[i].addr_valid && u_dut.commit_src[i].data_valid);
          end
        end
      end
      if (flush_q) begin
        assert (u_dut.tail_q == ref_tail_pre_q);
        assert (ref_killed_q == ref_cut);
        assert (sq_age(ref_tail_pre_q, ref_head_q) <= (SQ_IDX_W + 1)'(SQ_DEPTH));
        assert (sq_age(ref_tail_q, ref_head_q) <= sq_age(ref_tail_pre_q, ref_head_q));
        assert (sq_age(ref_cmt_q, ref_head_q) <= sq_age(ref_tail_q, ref_head_q));
      end
      assert (count == sq_cnt_t'(ref_count) || flush_q);
      // Property 4: the walk-back lands on the oldest killed entry
      if (flush_q) begin
        assert (u_dut.tail_d == ref_tail_q);
      end else begin
        assert (tail == ref_tail_q);
      end
      // Property 4: drained stores come from the head in order
      if (csb_insert[0].valid) begin
        assert (ref_valid_q[ref_head_q.idx] && ref_committed_q[ref_head_q.idx]);
      end
      if (csb_insert[1].valid) begin
        assert (ref_valid_q[sq_ptr_add(ref_head_q, 1).idx] &&
                ref_committed_q[sq_ptr_add(ref_head_q, 1).idx]);
      end
    end
  end

  // Entry state behind completion and commit
  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_entry_check
    always_ff @(posedge clk_i) begin
      if (!init_q && rst_ni && ref_valid_q[i]) begin
        assert (u_dut.g_entry[i].u_entry.ctrl_q.valid);
        assert (!u_dut.g_entry[i].u_entry.ctrl_q.addr_done
                || u_dut.g_entry[i].u_entry.ctrl_q.addr_valid);
        assert (!u_dut.g_entry[i].u_entry.ctrl_q.reported
                || (u_dut.g_entry[i].u_entry.ctrl_q.addr_done
                    && u_dut.g_entry[i].u_entry.ctrl_q.data_valid));
        assert (!ref_done_q[i] || u_dut.g_entry[i].u_entry.ctrl_q.reported);
        assert (!u_dut.g_entry[i].u_entry.ctrl_q.head_done);
        assert (!u_dut.g_entry[i].u_entry.ctrl_q.split);
        assert (!u_dut.g_entry[i].u_entry.ctrl_q.exc);
        assert (!u_dut.g_entry[i].u_entry.ctrl_q.tlb_wait);
        for (int k = 0; k < CMPL_PORTS; k++) begin
          if (cmpl_valid[k] && !ref_committed_q[i] && (entry_rob(i) == cmpl_rob_id[k])) begin
            assert (u_dut.g_entry[i].u_entry.ctrl_q.reported);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Progress bound
  // ===========================================================================

  // A committed store counts the cycles in which CSB slot 0 is ready, and
  // the count stays below SQ_DEPTH while the store is in the SQ
  typedef logic [3:0] wait_cnt_t;

  wait_cnt_t  [SQ_DEPTH-1:0] drain_wait_q;
  entry_vec_t                retired_q;
  entry_vec_t                drained;

  always_comb begin
    drained = '0;
    for (int r = 0; r < 2; r++) begin
      if (r < int'(accept_cnt)) begin
        drained[sq_ptr_add(ref_head_q, r).idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
      retired_q    <= '0;
    end else begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (!(view[i].valid && view[i].committed) || drained[i]) begin
          drain_wait_q[i] <= '0;
        end else if (csb_ready_i[0] && (drain_wait_q[i] != '1)) begin
          drain_wait_q[i] <= drain_wait_q[i] + wait_cnt_t'(1);
        end
      end
      retired_q <= '0;
      for (int r = 0; r < 2; r++) begin
        if (r < int'(retire_cnt_i)) begin
          retired_q[sq_ptr_add(ref_cmt_q, r).idx] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (CheckBound && !init_q && rst_ni) begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        // Property 5: a committed store leaves by its SQ_DEPTH-th ready cycle
        if (view[i].valid && view[i].committed) begin
          assert (32'(drain_wait_q[i]) < SQ_DEPTH);
          // Induction strengthening: the stores ahead drain first
          assert (32'(drain_wait_q[i]) + 32'(sq_age(
              sq_entry_ptr(SQ_IDX_W'(i), ref_head_q), ref_head_q
          )) < SQ_DEPTH);
        end else begin
          assert (drain_wait_q[i] == '0);
        end
        // Property 5: a retired store is committed, and a killed one is
        // gone, in the next cycle
        if (retired_q[i]) begin
          assert (view[i].valid && view[i].committed);
        end
        if (flush_q && ref_killed_q[i]) begin
          assert (!view[i].valid);
        end
      end
    end
  end

  // Reachability of the cases the properties speak about
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (csb_accept[0] && csb_accept[1]);
      cover (flush_q && (ref_killed_q != '0) && (ref_committed_q != '0));
      cover (ref_count == (SQ_IDX_W + 1)'(SQ_DEPTH));
      cover ((retire_cnt_i != '0) && !ref_done_q[ref_cmt_q.idx]);
    end
  end

endmodule
