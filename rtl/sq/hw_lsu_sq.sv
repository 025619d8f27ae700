// =============================================================================
// hw_lsu_sq.sv : Store queue with split address and data
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_sq
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  disp_alloc_t [DISP_WIDTH-1:0] alloc_i,
    input  ssp_d1_t     [DISP_WIDTH-1:0] ssp_d1_i,
    output sq_ptr_t                      tail_o,
    output sq_ptr_t                      head_o,
    output sq_cnt_t                      free_o,
    output sq_cnt_t                      count_o,

    // ROB
    input rob_id_t                       rob_head_id_i,
    input logic    [ST_RETIRE_CNT_W-1:0] retire_cnt_i,
    input logic                          flush_valid_i,
    input rob_id_t                       flush_rob_id_i,

    // Store pipes
    output st_replay_t [ST_PIPES-1:0] replay_o,
    input  st_replay_t                half_req_i,
    output logic                      half_ready_o,
    output logic       [ST_PIPES-1:0] issue_ready_o,
    input  sq_ptr_t    [ST_PIPES-1:0] rd_ptr_i,
    output sq_rd_t     [ST_PIPES-1:0] rd_o,
    input  st_s1_t     [ST_PIPES-1:0] s1_i,
    input  sq_replay_t [ST_PIPES-1:0] s3_i,
    input  logic       [ST_PIPES-1:0] data_valid_i,
    input  st_data_t   [ST_PIPES-1:0] data_i,
    input  logic                      dtlb_refill_i,

    // Entry state
    output sq_view_t [SQ_DEPTH-1:0] view_o,

    // Completion
    output logic    [CMPL_PORTS-1:0] cmpl_valid_o,
    output rob_id_t [CMPL_PORTS-1:0] cmpl_rob_id_o,

    // Drain
    output csb_insert_t [CSB_INSERT_W-1:0] csb_insert_o,
    input  logic        [CSB_INSERT_W-1:0] csb_accept_i,

    // Ordering unit
    output sq_head_t head_view_o,
    input  logic     head_done_i,
    output logic     committed_empty_o,
    input  logic     split_done_i,
    input  logic     split_ppn_we_i,
    input  ppn_t     split_ppn_lo_i,
    input  ppn_t     split_ppn_hi_i
);

  // ===========================================================================
  // Read port fields
  // ===========================================================================

  typedef struct packed {
    mem_op_e   op;
    logic      split;
    mem_size_e size;
    page_ofs_t offset;
    ppn_t      ppn;
    xdata_t    data;
  } head_read_t;

  typedef struct packed {
    mem_op_e                 op;
    logic                    split;
    ppn_t                    ppn;
    logic [DW_IN_PAGE_W-1:0] dw_idx;
    byte_mask_t              mask;
    xdata_t                  data;
  } next_read_t;

  typedef struct packed {
    logic       valid;
    logic       head_done;
    mem_op_e    op;
    rob_id_t    rob_id;
    logic       addr_valid;
    logic       data_valid;
    logic       exc;
    exc_cause_e cause;
    logic       split;
    vpn_t       page;
    page_ofs_t  offset;
    mem_size_e  size;
    xdata_t     data;
  } commit_read_t;

  localparam int unsigned CmtCntW = SQ_IDX_W + 1;

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  function automatic entry_vec_t decode(sq_idx_t idx);
    decode = '0;
    decode[idx] = 1'b1;
  endfunction

  // ===========================================================================
  // Pointers and shared state
  // ===========================================================================

  sq_ptr_t                                     head_q;
  sq_ptr_t                                     cmt_q;
  sq_ptr_t                                     tail_q;
  sq_ptr_t                                     tail_d;
  entry_vec_t                                  head_sel;
  entry_vec_t                                  next_sel;
  entry_vec_t                                  cmt_sel;
  logic         [  SQ_DEPTH-1:0]               kill_q;
  logic                                        walk_q;

  logic         [  SQ_DEPTH-1:0]               valid_vec;
  logic         [  SQ_DEPTH-1:0]               resolved_vec;
  logic         [  SQ_DEPTH-1:0]               blocking_vec;
  logic         [  SQ_DEPTH-1:0]               from_head;
  logic         [  SQ_DEPTH-1:0]               wrap_vec;
  logic         [  SQ_DEPTH-1:0]               kill;
  logic         [  SQ_DEPTH-1:0]               leave;
  logic         [  SQ_DEPTH-1:0]               commit_we;
  logic         [  SQ_DEPTH-1:0]               replay_req;
  logic         [  SQ_DEPTH-1:0]               replay_grant;
  logic         [  SQ_DEPTH-1:0]               cmpl_req;
  logic         [  SQ_DEPTH-1:0]               cmpl_grant;

  logic         [           1:0]               replay_pick_valid;
  logic         [           1:0][SQ_DEPTH-1:0] replay_pick;
  logic         [           1:0]               cmpl_pick_valid;
  logic         [           1:0][SQ_DEPTH-1:0] cmpl_pick;

  head_read_t   [  SQ_DEPTH-1:0]               head_src;
  next_read_t   [  SQ_DEPTH-1:0]               next_src;
  sq_ptr_t      [  SQ_DEPTH-1:0]               ptr_src;
  sq_rd_t       [  SQ_DEPTH-1:0]               rd_src;
  rob_id_t      [  SQ_DEPTH-1:0]               rob_src;
  commit_read_t [  SQ_DEPTH-1:0]               commit_src;
  head_read_t                                  head_read;
  next_read_t                                  next_read;
  sq_ptr_t      [  ST_PIPES-1:0]               replay_ptr;
  rob_id_t      [CMPL_PORTS-1:0]               cmpl_rob_id;
  commit_read_t                                commit_read;

  logic         [   CmtCntW-1:0]               committed_cnt;
  logic         [   CmtCntW-1:0]               uncommitted_cnt;
  logic         [           2:0]               alloc_cnt;

  assign uncommitted_cnt = sq_age(tail_q, cmt_q);

  // ===========================================================================
  // Entries
  // ===========================================================================

  // Predecessor lookup
  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      from_head[i] = SQ_IDX_W'(i) >= head_q.idx;
    end
  end

  // A store waits on its predecessor while that store is live and not set-resolved
  assign blocking_vec = valid_vec & ~resolved_vec;

  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_entry
    hw_lsu_sq_entry #(
        .Index(i)
    ) u_entry (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .alloc_i       (alloc_i),
        .ssp_d1_i      (ssp_d1_i),
        .s1_i          (s1_i),
        .s3_i          (s3_i),
        .data_valid_i  (data_valid_i),
        .data_i        (data_i),
        .dtlb_refill_i (dtlb_refill_i),
        .rob_head_id_i (rob_head_id_i),
        .flush_valid_i (flush_valid_i),
        .flush_rob_id_i(flush_rob_id_i),
        .kill_o        (kill[i]),
        .sq_head_i     (head_q),
        .from_head_i   (from_head[i]),
        .blocking_i    (blocking_vec),
        .replay_grant_i(replay_grant[i]),
        .cmpl_grant_i  (cmpl_grant[i]),
        .head_done_i   (head_done_i && cmt_sel[i]),
        .split_done_i  (split_done_i && cmt_sel[i]),
        .commit_i      (commit_we[i]),
        .leave_i       (leave[i]),
        .replay_req_o  (replay_req[i]),
        .cmpl_req_o    (cmpl_req[i]),
        .valid_o       (valid_vec[i]),
        .addr_valid_o  (commit_src[i].addr_valid),
        .data_valid_o  (commit_src[i].data_valid),
        .tlb_wait_o    (rd_src[i].tlb_wait),
        .exc_o         (commit_src[i].exc),
        .split_o       (commit_src[i].split),
        .head_done_o   (commit_src[i].head_done),
        .set_resolved_o(resolved_vec[i]),
        .wrap_o        (wrap_vec[i]),
        .op_o          (rd_src[i].op),
        .size_o        (rd_src[i].size),
        .rob_id_o      (rob_src[i]),
        .lq_tail_o     (rd_src[i].lq_tail),
        .ssit_idx_o    (rd_src[i].ssit_idx),
        .page_o        (rd_src[i].page),
        .offset_o      (rd_src[i].offset),
        .cause_o       (commit_src[i].cause),
        .data_o        (head_src[i].data),
        .view_o        (view_o[i])
    );

    assign rd_src[i].rob_id     = rob_src[i];
    assign ptr_src[i]           = '{wrap: wrap_vec[i], idx: SQ_IDX_W'(i)};

    assign head_src[i].op       = rd_src[i].op;
    assign head_src[i].split    = commit_src[i].split;
    assign head_src[i].size     = rd_src[i].size;
    assign head_src[i].offset   = rd_src[i].offset;
    assign head_src[i].ppn      = view_o[i].ppn;

    assign next_src[i].op       = rd_src[i].op;
    assign next_src[i].split    = view_o[i].split;
    assign next_src[i].ppn      = view_o[i].ppn;
    assign next_src[i].dw_idx   = view_o[i].dw_idx;
    assign next_src[i].mask     = view_o[i].mask;
    assign next_src[i].data     = view_o[i].data;

    assign commit_src[i].valid  = valid_vec[i];
    assign commit_src[i].op     = rd_src[i].op;
    assign commit_src[i].rob_id = rob_src[i];
    assign commit_src[i].page   = rd_src[i].page;
    assign commit_src[i].offset = rd_src[i].offset;
    assign commit_src[i].size   = rd_src[i].size;
    assign commit_src[i].data   = head_src[i].data;
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  // Each port reads only the fields that its user takes
  hw_onehot_mux #(
      .Entries(SQ_DEPTH),
      .Width  ($bits(head_read_t))
  ) u_head_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (head_src),
      .select_i(head_sel),
      .data_o  (head_read)
  );

  hw_onehot_mux #(
      .Entries(SQ_DEPTH),
      .Width  ($bits(next_read_t))
  ) u_next_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (next_src),
      .select_i(next_sel),
      .data_o  (next_read)
  );

  for (genvar p = 0; p < ST_PIPES; p++) begin : g_pipe_read
    hw_onehot_mux #(
        .Entries(SQ_DEPTH),
        .Width  ($bits(sq_ptr_t))
    ) u_replay_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .data_i  (ptr_src),
        .select_i(replay_pick[p]),
        .data_o  (replay_ptr[p])
    );

    hw_onehot_mux #(
        .Entries(SQ_DEPTH),
        .Width  ($bits(sq_rd_t))
    ) u_rd_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .data_i  (rd_src),
        .select_i(decode(rd_ptr_i[p].idx)),
        .data_o  (rd_o[p])
    );
  end

  for (genvar k = 0; k < CMPL_PORTS; k++) begin : g_cmpl_read
    hw_onehot_mux #(
        .Entries(SQ_DEPTH),
        .Width  ($bits(rob_id_t))
    ) u_cmpl_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .data_i  (rob_src),
        .select_i(cmpl_pick[k]),
        .data_o  (cmpl_rob_id[k])
    );
  end

  hw_onehot_mux #(
      .Entries(SQ_DEPTH),
      .Width  ($bits(commit_read_t))
  ) u_commit_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (commit_src),
      .select_i(cmt_sel),
      .data_o  (commit_read)
  );

  // ===========================================================================
  // Allocation, flush and walk-back
  // ===========================================================================

  always_comb begin
    alloc_cnt = '0;
    for (int k = 0; k < DISP_WIDTH; k++) begin
      alloc_cnt = alloc_cnt + 3'(alloc_i[k].sq_we);
    end
  end

  // Killed entries run from the oldest killed one to the tail, so its index is where a
  // killed entry follows a live one. With every entry killed there is no such edge.
  sq_ptr_t                walk_ptr;
  logic    [SQ_DEPTH-1:0] walk_edge;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      walk_edge[i] = kill_q[i] && !kill_q[(i+SQ_DEPTH-1)%SQ_DEPTH];
    end

    walk_ptr.idx = tail_q.idx;
    if (!(&kill_q)) begin
      walk_ptr.idx = '0;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (walk_edge[i]) begin
          walk_ptr.idx = walk_ptr.idx | SQ_IDX_W'(i);
        end
      end
    end
    walk_ptr.wrap = (walk_ptr.idx < tail_q.idx) ? tail_q.wrap : !tail_q.wrap;
  end

  always_comb begin
    tail_d = sq_ptr_add(tail_q, int'(alloc_cnt));
    if (walk_q) begin
      tail_d = walk_ptr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      kill_q <= '0;
      walk_q <= 1'b0;
    end else begin
      tail_q <= tail_d;
      kill_q <= kill;
      walk_q <= |kill;
    end
  end

  // ===========================================================================
  // Commit and drain
  // ===========================================================================

  hw_lsu_sq_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .retire_cnt_i    (retire_cnt_i),
      .cmt_o           (cmt_q),
      .cmt_sel_o       (cmt_sel),
      .commit_o        (commit_we),
      .committed_cnt_o (committed_cnt),
      .head_o          (head_q),
      .head_sel_o      (head_sel),
      .next_sel_o      (next_sel),
      .leave_o         (leave),
      .head_op_i       (head_read.op),
      .head_split_i    (head_read.split),
      .head_size_i     (head_read.size),
      .head_offset_i   (head_read.offset),
      .head_ppn_i      (head_read.ppn),
      .head_data_i     (head_read.data),
      .next_op_i       (next_read.op),
      .next_split_i    (next_read.split),
      .next_ppn_i      (next_read.ppn),
      .next_dw_idx_i   (next_read.dw_idx),
      .next_mask_i     (next_read.mask),
      .next_view_data_i(next_read.data),
      .csb_insert_o    (csb_insert_o),
      .csb_accept_i    (csb_accept_i),
      .split_ppn_we_i  (split_ppn_we_i),
      .split_ppn_lo_i  (split_ppn_lo_i),
      .split_ppn_hi_i  (split_ppn_hi_i)
  );

  // Dispatch reads the free count one cycle before it allocates, so an entry that leaves
  // is written again no earlier than two cycles later. Search stage 2 and L3 still read it.
  assign tail_o            = tail_q;
  assign head_o            = head_q;
  assign count_o           = sq_cnt_t'(sq_age(tail_q, head_q));
  assign free_o            = sq_cnt_t'(SQ_DEPTH) - count_o;
  assign committed_empty_o = (committed_cnt == '0);

  // ===========================================================================
  // Replay after a DTLB miss
  // ===========================================================================

  st_replay_t [ST_PIPES-1:0] pick_replay;
  st_replay_t [ST_PIPES-1:0] replay_d;
  logic       [ST_PIPES-1:0] pipe_fill;
  logic       [ST_PIPES-1:0] pipe_open;
  logic                      fill_both;
  logic                      half_take;

  hw_lsu_sq_pick #(
      .Depth(SQ_DEPTH)
  ) u_replay_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (replay_req),
      .start_i (cmt_q.idx),
      .valid_o (replay_pick_valid),
      .onehot_o(replay_pick)
  );

  hw_issue_cap #(
      .Pipes(ST_PIPES)
  ) u_cap (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .fill_i    (pipe_fill),
      .open_o    (pipe_open),
      .fill_all_o(fill_both)
  );

  assign half_take = half_req_i.valid && fill_both;
  assign half_ready_o = fill_both;

  assign replay_grant = (fill_both && !half_req_i.valid) ? (replay_pick[0] | replay_pick[1])
                                                         : replay_pick[0];

  // A flush in the pick cycle is applied after the pick, to keep the ROB id compare off
  // the priority chain. Killed entries are the youngest, so only the later picks can die.
  always_comb begin
    for (int p = 0; p < ST_PIPES; p++) begin
      pick_replay[p]        = '0;
      pick_replay[p].valid  = replay_pick_valid[p] && !(|(replay_pick[p] & kill));
      pick_replay[p].sq_ptr = replay_ptr[p];
    end

    // Oldest pick to pipe 1 when a half takes pipe 0 or pipe 0 is closed
    replay_d = '0;
    if (half_take || !pipe_open[0]) begin
      replay_d[0] = half_take ? half_req_i : '0;
      replay_d[1] = pick_replay[0];
    end else begin
      replay_d[0] = pick_replay[0];
      if (fill_both) begin
        replay_d[1] = pick_replay[1];
      end
    end

    for (int p = 0; p < ST_PIPES; p++) begin
      pipe_fill[p] = replay_d[p].valid;
    end
  end

  // The pipe takes the replay in the cycle that its issue port is not ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_o      <= '0;
      issue_ready_o <= '0;
    end else begin
      replay_o <= replay_d;
      for (int p = 0; p < ST_PIPES; p++) begin
        issue_ready_o[p] <= !replay_d[p].valid;
      end
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  hw_lsu_sq_pick #(
      .Depth(SQ_DEPTH)
  ) u_cmpl_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (cmpl_req),
      .start_i (cmt_q.idx),
      .valid_o (cmpl_pick_valid),
      .onehot_o(cmpl_pick)
  );

  assign cmpl_grant = cmpl_pick[0] | cmpl_pick[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_valid_o  <= '0;
      cmpl_rob_id_o <= '0;
    end else begin
      for (int k = 0; k < CMPL_PORTS; k++) begin
        cmpl_valid_o[k]  <= cmpl_pick_valid[k] && !(|(cmpl_pick[k] & kill));
        cmpl_rob_id_o[k] <= cmpl_rob_id[k];
      end
    end
  end

  // ===========================================================================
  // Oldest uncommitted entry
  // ===========================================================================

  always_comb begin
    head_view_o.sq_ptr = cmt_q;
    head_view_o.op = commit_read.op;
    head_view_o.rob_id = commit_read.rob_id;
    head_view_o.addr_valid = commit_read.addr_valid;
    head_view_o.data_valid = commit_read.data_valid;
    head_view_o.exc = commit_read.exc;
    head_view_o.cause = commit_read.cause;
    head_view_o.split = commit_read.split;
    head_view_o.page = commit_read.page;
    head_view_o.offset = commit_read.offset;
    head_view_o.size = commit_read.size;
    head_view_o.data = commit_read.data;

    head_view_o.valid = (uncommitted_cnt != '0) && commit_read.valid && !commit_read.head_done;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  sq_ptr_t [DISP_WIDTH-1:0] alloc_expect;

  always_comb begin
    sq_ptr_t next;
    next = tail_q;
    for (int k = 0; k < DISP_WIDTH; k++) begin
      alloc_expect[k] = next;
      if (alloc_i[k].sq_we) begin
        next = sq_ptr_add(next, 1);
      end
    end
  end

  for (genvar k = 0; k < DISP_WIDTH; k++) begin : g_alloc_check
    `HW_ASSERT(a_alloc_in_order, alloc_i[k].sq_we |-> (alloc_i[k].sq_ptr == alloc_expect[k]))
  end

  for (genvar p = 0; p < ST_PIPES; p++) begin : g_pipe_check
    `HW_ASSERT(a_data_wrap,
               data_valid_i[p] |-> (data_i[p].sq_ptr.wrap == wrap_vec[data_i[p].sq_ptr.idx]))
    `HW_ASSERT(a_s1_wrap, s1_i[p].valid |-> (s1_i[p].sq_ptr.wrap == wrap_vec[s1_i[p].sq_ptr.idx]))
    `HW_ASSERT_NEVER(a_replay_with_issue, replay_o[p].valid && issue_ready_o[p])
    `HW_ASSERT_KNOWN(a_replay_known, replay_o[p].valid)
    `HW_ASSERT(a_ready_open, !issue_ready_o[p] [* 3] |=> issue_ready_o[p])
    `HW_ASSERT_KNOWN(a_cmpl_known, cmpl_valid_o[p])
  end

  `HW_ASSERT_NEVER(a_fill_closed, |(pipe_fill & ~pipe_open))
  `HW_ASSERT(a_half_wait, !half_ready_o [* 2] |=> half_ready_o)
  `HW_ASSERT_NEVER(a_s1_same_entry,
                   s1_i[0].valid && s1_i[1].valid && (s1_i[0].sq_ptr.idx == s1_i[1].sq_ptr.idx))
  `HW_ASSERT_NEVER(
      a_data_same_entry,
      data_valid_i[0] && data_valid_i[1] && (data_i[0].sq_ptr.idx == data_i[1].sq_ptr.idx))
  `HW_ASSERT_NEVER(a_alloc_in_flush, flush_valid_i && (alloc_cnt != '0))
  `HW_ASSERT_NEVER(a_alloc_in_walk, walk_q && (alloc_cnt != '0))
  `HW_ASSERT_NEVER(a_alloc_overflow, int'(alloc_cnt) > int'(free_o))
  `HW_ASSERT_NEVER(a_retire_overflow, CmtCntW'(retire_cnt_i) > uncommitted_cnt)
  `HW_ASSERT_NEVER(a_count_range, sq_age(tail_q, head_q) > (SQ_IDX_W + 1)'(SQ_DEPTH))
  `HW_ASSERT_NEVER(a_commit_beyond_tail, committed_cnt > sq_age(tail_q, head_q))
  `HW_ASSERT_NEVER(a_head_done_unseen, head_done_i && !head_view_o.valid)
  `HW_ASSERT_NEVER(a_split_done_unseen, split_done_i && !(head_view_o.valid && head_view_o.split))
  // Outside a walk-back the live entries run exactly from the head to the tail
  logic [SQ_DEPTH-1:0] live_window;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      live_window[i] = sq_age(sq_entry_ptr(SQ_IDX_W'(i), head_q), head_q) < sq_age(tail_q, head_q);
    end
  end

  `HW_ASSERT(a_live_window, !walk_q |-> (valid_vec == live_window))

  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_assert_commit
    `HW_ASSERT(a_commit_marks, commit_we[i] |=> view_o[i].valid && view_o[i].committed)
    `HW_ASSERT(a_kill_frees, kill[i] |=> !view_o[i].valid)
  end
  `HW_ASSERT_ONEHOT0(a_walk_single_edge, walk_edge)
  `HW_ASSERT_KNOWN(a_tail_known, tail_q)

endmodule
