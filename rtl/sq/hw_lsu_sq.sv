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
    input rob_id_t       rob_head_id_i,
    input logic    [1:0] retire_cnt_i,
    input logic          flush_valid_i,
    input rob_id_t       flush_rob_id_i,

    // Store pipes
    output st_replay_t [ST_PIPES-1:0] replay_o,
    input  st_replay_t                half_req_i,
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
  // Entry types
  // ===========================================================================

  typedef struct packed {
    logic valid;
    logic committed;
    logic addr_valid;
    logic data_valid;
    logic tlb_wait;      // keeps the virtual page until a replay translates it
    logic tlb_ready;
    logic in_pipe;
    logic addr_done;     // violation search finished
    logic reported;
    logic set_resolved;
    logic head_done;
    logic pred_valid;
    logic exc;
    logic split;
    logic split_done;    // both halves translated and searched at the ROB head
  } sq_ctrl_t;

  typedef struct packed {
    logic      wrap;
    mem_op_e   op;
    mem_size_e size;
    rob_id_t   rob_id;
    lq_ptr_t   lq_tail;
    ssit_idx_t ssit_idx;
  } sq_info_t;

  typedef struct packed {
    vpn_t       page;
    page_ofs_t  offset;
    byte_mask_t mask;
    exc_cause_e cause;
  } sq_addr_t;

  // Everything a read port can return, and the entry's own index
  typedef struct packed {
    sq_ctrl_t ctrl;
    sq_info_t info;
    sq_addr_t addr;
    xdata_t   data;
    sq_view_t view;
    sq_idx_t  idx;
  } sq_entry_t;

  localparam int unsigned CmtCntW = SQ_IDX_W + 1;
  localparam int unsigned DwInLineW = LINE_OFS_W - DWORD_OFS_W;

  // Read ports
  localparam int unsigned ReadHead = 0;
  localparam int unsigned ReadNext = 1;
  localparam int unsigned ReadReplay = 2;
  localparam int unsigned ReadPipe = ReadReplay + ST_PIPES;
  localparam int unsigned ReadCmpl = ReadPipe + ST_PIPES;
  localparam int unsigned ReadCommit = ReadCmpl + CMPL_PORTS;
  localparam int unsigned ReadPorts = ReadCommit + 1;

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  // ===========================================================================
  // Select helpers
  // ===========================================================================

  function automatic entry_vec_t decode(sq_idx_t idx);
    decode = '0;
    decode[idx] = 1'b1;
  endfunction

  function automatic entry_vec_t rotate(entry_vec_t vec, int unsigned step);
    rotate = (vec << step) | (vec >> (SQ_DEPTH - step));
  endfunction

  // ===========================================================================
  // Pointers and shared state
  // ===========================================================================

  sq_ptr_t                                  head_q;
  sq_ptr_t                                  head_d;
  sq_ptr_t                                  cmt_q;
  sq_ptr_t                                  cmt_d;
  sq_ptr_t                                  tail_q;
  sq_ptr_t                                  tail_d;
  entry_vec_t                               head_sel_q;
  entry_vec_t                               head_sel_d;
  entry_vec_t                               next_sel;
  entry_vec_t                               cmt_sel_q;
  entry_vec_t                               cmt_sel_d;
  logic       [ SQ_DEPTH-1:0]               kill_q;
  logic                                     walk_q;

  sq_entry_t  [ SQ_DEPTH-1:0]               entry;
  logic       [ SQ_DEPTH-1:0]               valid_vec;
  logic       [ SQ_DEPTH-1:0]               resolved_vec;
  logic       [ SQ_DEPTH-1:0]               kill;
  logic       [ SQ_DEPTH-1:0]               leave;
  logic       [ SQ_DEPTH-1:0]               commit_we;
  logic       [ SQ_DEPTH-1:0]               replay_req;
  logic       [ SQ_DEPTH-1:0]               replay_grant;
  logic       [ SQ_DEPTH-1:0]               cmpl_req;
  logic       [ SQ_DEPTH-1:0]               cmpl_grant;

  logic       [          1:0]               replay_pick_valid;
  logic       [          1:0][SQ_DEPTH-1:0] replay_pick;
  logic       [          1:0]               cmpl_pick_valid;
  logic       [          1:0][SQ_DEPTH-1:0] cmpl_pick;
  entry_vec_t [ReadPorts-1:0]               read_sel;
  sq_entry_t  [ReadPorts-1:0]               read;

  logic       [  CmtCntW-1:0]               committed_cnt;
  logic       [  CmtCntW-1:0]               uncommitted_cnt;
  logic       [          2:0]               alloc_cnt;
  logic       [          1:0]               leave_cnt;
  logic                                     drain_atomic;

  assign committed_cnt   = sq_age(cmt_q, head_q);
  assign uncommitted_cnt = sq_age(tail_q, cmt_q);
  assign next_sel        = rotate(head_sel_q, 1);

  // ===========================================================================
  // Entries
  // ===========================================================================

  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_entry
    sq_ctrl_t ctrl_d;
    sq_ctrl_t ctrl_q;
    sq_info_t info_q;
    sq_addr_t addr_q;
    xdata_t   data_q;
    sq_ptr_t  pred_q;

    logic     alloc_we;
    sq_info_t alloc_info;
    logic     d1_we;
    logic     d1_pred_valid;
    sq_ptr_t  d1_pred_sq;
    logic     s1_we;
    logic     s1_tlb_miss;
    logic     s1_refill_seen;
    logic     s1_exc;
    logic     s1_split;
    sq_addr_t s1_addr;
    logic     s3_mark;
    logic     data_we;
    xdata_t   data_in;
    logic     pred_live;
    sq_ptr_t  self_ptr;
    logic     flushed;

    // Port decode
    always_comb begin
      alloc_we      = 1'b0;
      alloc_info    = '0;
      d1_we         = 1'b0;
      d1_pred_valid = 1'b0;
      d1_pred_sq    = '0;
      for (int k = 0; k < DISP_WIDTH; k++) begin
        if (alloc_i[k].sq_we && (alloc_i[k].sq_ptr.idx == SQ_IDX_W'(i))) begin
          alloc_we            = 1'b1;
          alloc_info.wrap     = alloc_i[k].sq_ptr.wrap;
          alloc_info.op       = alloc_i[k].slot.op;
          alloc_info.size     = alloc_i[k].slot.size;
          alloc_info.rob_id   = alloc_i[k].slot.rob_id;
          alloc_info.lq_tail  = alloc_i[k].lq_tail;
          alloc_info.ssit_idx = alloc_i[k].ssit_idx;
        end
        if (ssp_d1_i[k].sq_we && (ssp_d1_i[k].sq_ptr.idx == SQ_IDX_W'(i))) begin
          d1_we         = 1'b1;
          d1_pred_valid = ssp_d1_i[k].pred_valid;
          d1_pred_sq    = ssp_d1_i[k].pred_sq;
        end
      end

      s1_we          = 1'b0;
      s1_tlb_miss    = 1'b0;
      s1_refill_seen = 1'b0;
      s1_exc         = 1'b0;
      s1_split       = 1'b0;
      s1_addr        = '0;
      s3_mark        = 1'b0;
      data_we        = 1'b0;
      data_in        = '0;
      for (int p = 0; p < ST_PIPES; p++) begin
        if (s1_i[p].valid && (s1_i[p].sq_ptr.idx == SQ_IDX_W'(i))) begin
          s1_we          = 1'b1;
          s1_tlb_miss    = s1_i[p].tlb_miss;
          s1_refill_seen = s1_i[p].refill_seen;
          s1_exc         = s1_i[p].exc;
          s1_split       = s1_i[p].split;
          s1_addr.page   = s1_i[p].page;
          s1_addr.offset = s1_i[p].offset;
          s1_addr.mask   = s1_i[p].mask;
          s1_addr.cause  = s1_i[p].cause;
        end
        if (s3_i[p].valid && (s3_i[p].sq_ptr.idx == SQ_IDX_W'(i))) begin
          s3_mark = 1'b1;
        end
        if (data_valid_i[p] && (data_i[p].sq_ptr.idx == SQ_IDX_W'(i))) begin
          data_we = 1'b1;
          data_in = data_i[p].data;
        end
      end
    end

    // Store-set chain through the predecessor
    assign self_ptr = '{wrap: info_q.wrap, idx: SQ_IDX_W'(i)};
    assign pred_live = valid_vec[pred_q.idx] && (sq_age(pred_q, head_q) < sq_age(self_ptr, head_q));

    // Committed stores have retired ROB ids that can wrap, so they are never compared
    assign flushed = rob_killed(info_q.rob_id, flush_rob_id_i, rob_head_id_i);
    assign kill[i] = flush_valid_i && ctrl_q.valid && !ctrl_q.committed && flushed;

    assign replay_req[i] = ctrl_q.valid && ctrl_q.tlb_wait && ctrl_q.tlb_ready && !ctrl_q.in_pipe;

    assign cmpl_req[i] = ctrl_q.valid && !ctrl_q.committed && ctrl_q.addr_done
                         && ctrl_q.data_valid && !ctrl_q.exc
                         && (!ctrl_q.split || ctrl_q.split_done)
                         && (info_q.op == OP_STORE) && !ctrl_q.reported && !ctrl_q.head_done;

    // Next state
    always_comb begin
      ctrl_d = ctrl_q;

      ctrl_d.set_resolved = ctrl_q.addr_valid && ctrl_q.data_valid
                            && (!ctrl_q.pred_valid || !pred_live || resolved_vec[pred_q.idx]);

      if (dtlb_refill_i && ctrl_q.tlb_wait && !ctrl_q.in_pipe) begin
        ctrl_d.tlb_ready = 1'b1;
      end
      if (replay_grant[i]) begin
        ctrl_d.in_pipe   = 1'b1;
        ctrl_d.tlb_ready = 1'b0;
      end

      if (d1_we) begin
        ctrl_d.pred_valid = d1_pred_valid;
      end

      if (s1_we) begin
        ctrl_d.addr_valid = !s1_tlb_miss && !s1_exc;
        ctrl_d.tlb_wait   = s1_tlb_miss;
        ctrl_d.tlb_ready  = s1_tlb_miss && (s1_refill_seen || dtlb_refill_i);
        ctrl_d.in_pipe    = 1'b0;
        ctrl_d.exc        = s1_exc;
        ctrl_d.split      = s1_split;
      end

      if (s3_mark && ctrl_q.addr_valid) begin
        ctrl_d.addr_done = 1'b1;
      end
      if (data_we) begin
        ctrl_d.data_valid = 1'b1;
      end
      if (cmpl_grant[i]) begin
        ctrl_d.reported = 1'b1;
      end
      if (head_done_i && cmt_sel_q[i]) begin
        ctrl_d.head_done = 1'b1;
      end
      if (split_done_i && cmt_sel_q[i]) begin
        ctrl_d.split_done = 1'b1;
      end
      if (commit_we[i]) begin
        ctrl_d.committed = 1'b1;
      end

      // Address, data and mask stay readable after the entry leaves or dies
      if (leave[i] || kill[i]) begin
        ctrl_d.valid     = 1'b0;
        ctrl_d.committed = 1'b0;
      end

      if (alloc_we) begin
        ctrl_d       = '0;
        ctrl_d.valid = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q <= '0;
      end else begin
        ctrl_q <= ctrl_d;
      end
    end

    // Payload
    always_ff @(posedge clk_i) begin
      if (alloc_we) begin
        info_q <= alloc_info;
      end
      if (d1_we) begin
        pred_q <= d1_pred_sq;
      end
      if (s1_we) begin
        addr_q <= s1_addr;
      end
      if (data_we) begin
        data_q <= data_in;
      end
    end

    assign entry[i].ctrl          = ctrl_q;
    assign entry[i].info          = info_q;
    assign entry[i].addr          = addr_q;
    assign entry[i].data          = data_q;
    assign entry[i].view          = view_o[i];
    assign entry[i].idx           = SQ_IDX_W'(i);
    assign valid_vec[i]           = ctrl_q.valid;
    assign resolved_vec[i]        = ctrl_q.set_resolved;

    // SC and AMO data is an operand, not the memory value, so the view never shows it as
    // present. A load that overlaps one waits for it to leave the queue.
    assign view_o[i].valid        = ctrl_q.valid;
    assign view_o[i].committed    = ctrl_q.committed;
    assign view_o[i].addr_valid   = ctrl_q.addr_valid;
    assign view_o[i].data_valid   = ctrl_q.data_valid && (info_q.op == OP_STORE);
    assign view_o[i].set_resolved = ctrl_q.set_resolved;
    assign view_o[i].split        = ctrl_q.split;
    assign view_o[i].ppn          = addr_q.page[PPN_W-1:0];
    assign view_o[i].dw_idx       = addr_q.offset[PAGE_OFS_W-1:DWORD_OFS_W];
    assign view_o[i].mask         = addr_q.mask;
    assign view_o[i].data         = data_q << {addr_q.offset[DWORD_OFS_W-1:0], 3'b000};

    // Entry checks
    `HW_ASSERT_NEVER(a_alloc_live, alloc_we && ctrl_q.valid)
    `HW_ASSERT_NEVER(a_s1_dead, s1_we && !ctrl_q.valid)
    `HW_ASSERT_NEVER(a_data_dead, data_we && !ctrl_q.valid)
    `HW_ASSERT_NEVER(a_commit_incomplete,
                     commit_we[i] && !(ctrl_q.valid && ctrl_q.addr_valid && ctrl_q.data_valid
                                       && !ctrl_q.exc && !ctrl_q.tlb_wait))
    `HW_ASSERT_NEVER(a_commit_killed, commit_we[i] && kill[i])
    `HW_ASSERT_NEVER(a_committed_waits, ctrl_q.committed && (ctrl_q.tlb_wait || ctrl_q.in_pipe))
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  always_comb begin
    read_sel[ReadHead] = head_sel_q;
    read_sel[ReadNext] = next_sel;
    for (int p = 0; p < ST_PIPES; p++) begin
      read_sel[ReadReplay+p] = replay_pick[p];
      read_sel[ReadPipe+p]   = decode(rd_ptr_i[p].idx);
    end
    for (int k = 0; k < CMPL_PORTS; k++) begin
      read_sel[ReadCmpl+k] = cmpl_pick[k];
    end
    read_sel[ReadCommit] = cmt_sel_q;
  end

  for (genvar r = 0; r < ReadPorts; r++) begin : g_read
    hw_onehot_mux #(
        .Entries(SQ_DEPTH),
        .Width  ($bits(sq_entry_t))
    ) u_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .data_i  (entry),
        .select_i(read_sel[r]),
        .data_o  (read[r])
    );
  end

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

  // ===========================================================================
  // Commit and drain
  // ===========================================================================

  always_comb begin
    commit_we = '0;
    cmt_sel_d = cmt_sel_q;
    if (retire_cnt_i != '0) begin
      commit_we = cmt_sel_q;
      cmt_sel_d = rotate(cmt_sel_q, 1);
    end
    if (retire_cnt_i == 2'd2) begin
      commit_we = commit_we | rotate(cmt_sel_q, 1);
      cmt_sel_d = rotate(cmt_sel_q, 2);
    end
  end

  assign cmt_d = sq_ptr_add(cmt_q, int'(retire_cnt_i));

  // SC and AMO were performed by the L1D, so they leave alone without a CSB write
  assign drain_atomic = (committed_cnt != '0) && (read[ReadHead].info.op != OP_STORE);

  // Split store halves
  logic                           drain_split;
  logic                           split_lo_done_q;
  logic                           split_lo_done_d;
  ppn_t                           split_ppn_lo_q;
  ppn_t                           split_ppn_hi_q;
  byte_mask_t                     split_size_bytes;
  logic        [            15:0] split_bytes;
  logic        [             6:0] split_hi_shift;
  xdata_t                         split_hi_data;
  logic        [DW_IN_PAGE_W-1:0] split_dw_hi;
  csb_insert_t                    split_lo;
  csb_insert_t                    split_hi;

  assign drain_split = (committed_cnt != '0) && (read[ReadHead].info.op == OP_STORE)
                    && read[ReadHead].ctrl.split;
  assign split_size_bytes = dword_mask(3'd0, read[ReadHead].info.size);
  assign split_bytes = {8'h00, split_size_bytes} << read[ReadHead].addr.offset[DWORD_OFS_W-1:0];
  assign split_dw_hi = read[ReadHead].view.dw_idx + DW_IN_PAGE_W'(1);

  // The second half holds the bytes that the shift into the first doubleword dropped
  assign split_hi_shift = 7'd64 - {1'b0, read[ReadHead].addr.offset[DWORD_OFS_W-1:0], 3'b000};
  assign split_hi_data = read[ReadHead].data >> split_hi_shift;

  always_comb begin
    split_lo.valid = 1'b1;
    split_lo.line = {split_ppn_lo_q, read[ReadHead].view.dw_idx[DW_IN_PAGE_W-1:DwInLineW]};
    split_lo.dw_in_line = read[ReadHead].view.dw_idx[DwInLineW-1:0];
    split_lo.mask = split_bytes[7:0];
    split_lo.data = read[ReadHead].view.data;

    split_hi.valid = 1'b1;
    split_hi.line = {split_ppn_hi_q, split_dw_hi[DW_IN_PAGE_W-1:DwInLineW]};
    split_hi.dw_in_line = split_dw_hi[DwInLineW-1:0];
    split_hi.mask = split_bytes[15:8];
    split_hi.data = split_hi_data;
  end

  always_comb begin
    csb_insert_o = '0;
    for (int k = 0; k < CSB_INSERT_W; k++) begin
      csb_insert_o[k].line = {
        read[ReadHead+k].view.ppn, read[ReadHead+k].view.dw_idx[DW_IN_PAGE_W-1:DwInLineW]
      };
      csb_insert_o[k].dw_in_line = read[ReadHead+k].view.dw_idx[DwInLineW-1:0];
      csb_insert_o[k].mask = read[ReadHead+k].view.mask;
      csb_insert_o[k].data = read[ReadHead+k].view.data;
    end
    csb_insert_o[0].valid = (committed_cnt != '0) && (read[ReadHead].info.op == OP_STORE);
    csb_insert_o[1].valid = csb_insert_o[0].valid && (committed_cnt >= CmtCntW'(2)) &&
        (read[ReadNext].info.op == OP_STORE) && !read[ReadNext].ctrl.split;

    // A split store leaves alone. Once the CSB has its first half, the second goes alone.
    if (drain_split) begin
      csb_insert_o[0]       = split_lo_done_q ? split_hi : split_lo;
      csb_insert_o[1]       = split_hi;
      csb_insert_o[1].valid = !split_lo_done_q;
    end
  end

  always_comb begin
    leave_cnt = 2'(csb_accept_i[0]) + 2'(csb_accept_i[0] && csb_accept_i[1]);
    split_lo_done_d = 1'b0;
    if (drain_atomic) begin
      leave_cnt = 2'd1;
    end
    if (drain_split) begin
      leave_cnt       = 2'((split_lo_done_q && csb_accept_i[0]) || csb_accept_i[1]);
      split_lo_done_d = !csb_accept_i[1] && (split_lo_done_q ? !csb_accept_i[0] : csb_accept_i[0]);
    end
    leave      = '0;
    head_sel_d = head_sel_q;
    if (leave_cnt != '0) begin
      leave      = head_sel_q;
      head_sel_d = next_sel;
    end
    if (leave_cnt == 2'd2) begin
      leave      = leave | next_sel;
      head_sel_d = rotate(head_sel_q, 2);
    end
  end

  assign head_d = sq_ptr_add(head_q, int'(leave_cnt));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q          <= '0;
      cmt_q           <= '0;
      tail_q          <= '0;
      head_sel_q      <= entry_vec_t'(1);
      cmt_sel_q       <= entry_vec_t'(1);
      kill_q          <= '0;
      walk_q          <= 1'b0;
      split_lo_done_q <= 1'b0;
    end else begin
      head_q          <= head_d;
      cmt_q           <= cmt_d;
      tail_q          <= tail_d;
      head_sel_q      <= head_sel_d;
      cmt_sel_q       <= cmt_sel_d;
      kill_q          <= kill;
      walk_q          <= |kill;
      split_lo_done_q <= split_lo_done_d;
    end
  end

  // Pages of the split store finished last at the ROB head
  always_ff @(posedge clk_i) begin
    if (split_ppn_we_i) begin
      split_ppn_lo_q <= split_ppn_lo_i;
      split_ppn_hi_q <= split_ppn_hi_i;
    end
  end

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

  // A flush in the pick cycle is applied after the pick, to keep the ROB id compare off
  // the priority chain. Killed entries are the youngest, so only the later picks can die.
  st_replay_t [ST_PIPES-1:0] replay_d;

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

  // A split store half takes pipe 0, and the oldest pick moves to pipe 1
  assign replay_grant = half_req_i.valid ? replay_pick[0] : (replay_pick[0] | replay_pick[1]);

  always_comb begin
    for (int p = 0; p < ST_PIPES; p++) begin
      replay_d[p]             = '0;
      replay_d[p].valid       = replay_pick_valid[p] && !(|(replay_pick[p] & kill));
      replay_d[p].sq_ptr.idx  = read[ReadReplay+p].idx;
      replay_d[p].sq_ptr.wrap = read[ReadReplay+p].info.wrap;
    end
    if (half_req_i.valid) begin
      replay_d[1] = replay_d[0];
      replay_d[0] = half_req_i;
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

  // S0 read
  always_comb begin
    for (int p = 0; p < ST_PIPES; p++) begin
      rd_o[p].op       = read[ReadPipe+p].info.op;
      rd_o[p].size     = read[ReadPipe+p].info.size;
      rd_o[p].rob_id   = read[ReadPipe+p].info.rob_id;
      rd_o[p].lq_tail  = read[ReadPipe+p].info.lq_tail;
      rd_o[p].ssit_idx = read[ReadPipe+p].info.ssit_idx;
      rd_o[p].tlb_wait = read[ReadPipe+p].ctrl.tlb_wait;
      rd_o[p].page     = read[ReadPipe+p].addr.page;
      rd_o[p].offset   = read[ReadPipe+p].addr.offset;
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
        cmpl_rob_id_o[k] <= read[ReadCmpl+k].info.rob_id;
      end
    end
  end

  // ===========================================================================
  // Oldest uncommitted entry
  // ===========================================================================

  always_comb begin
    head_view_o.sq_ptr = cmt_q;
    head_view_o.op = read[ReadCommit].info.op;
    head_view_o.rob_id = read[ReadCommit].info.rob_id;
    head_view_o.addr_valid = read[ReadCommit].ctrl.addr_valid;
    head_view_o.data_valid = read[ReadCommit].ctrl.data_valid;
    head_view_o.exc = read[ReadCommit].ctrl.exc;
    head_view_o.cause = read[ReadCommit].addr.cause;
    head_view_o.split = read[ReadCommit].ctrl.split;
    head_view_o.page = read[ReadCommit].addr.page;
    head_view_o.offset = read[ReadCommit].addr.offset;
    head_view_o.size = read[ReadCommit].info.size;
    head_view_o.data = read[ReadCommit].data;

    head_view_o.valid = (uncommitted_cnt != '0) && read[ReadCommit].ctrl.valid
        && !read[ReadCommit].ctrl.head_done;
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
               data_valid_i[p] |-> (data_i[p].sq_ptr.wrap == entry[data_i[p].sq_ptr.idx].info.wrap))
    `HW_ASSERT(a_s1_wrap,
               s1_i[p].valid |-> (s1_i[p].sq_ptr.wrap == entry[s1_i[p].sq_ptr.idx].info.wrap))
    `HW_ASSERT_NEVER(a_replay_with_issue, replay_o[p].valid && issue_ready_o[p])
    `HW_ASSERT_KNOWN(a_replay_known, replay_o[p].valid)
    `HW_ASSERT_KNOWN(a_cmpl_known, cmpl_valid_o[p])
  end

  `HW_ASSERT_NEVER(a_s1_same_entry,
                   s1_i[0].valid && s1_i[1].valid && (s1_i[0].sq_ptr.idx == s1_i[1].sq_ptr.idx))
  `HW_ASSERT_NEVER(
      a_data_same_entry,
      data_valid_i[0] && data_valid_i[1] && (data_i[0].sq_ptr.idx == data_i[1].sq_ptr.idx))
  `HW_ASSERT_NEVER(a_alloc_in_flush, flush_valid_i && (alloc_cnt != '0))
  `HW_ASSERT_NEVER(a_alloc_in_walk, walk_q && (alloc_cnt != '0))
  `HW_ASSERT_NEVER(a_alloc_overflow, int'(alloc_cnt) > int'(free_o))
  `HW_ASSERT_NEVER(a_retire_overflow, CmtCntW'(retire_cnt_i) > uncommitted_cnt)
  `HW_ASSERT_NEVER(a_retire_range, retire_cnt_i > 2'(ST_RETIRE_W))
  `HW_ASSERT_NEVER(a_count_range, sq_age(tail_q, head_q) > (SQ_IDX_W + 1)'(SQ_DEPTH))
  `HW_ASSERT_NEVER(a_commit_beyond_tail, committed_cnt > sq_age(tail_q, head_q))
  `HW_ASSERT_NEVER(a_accept_order, csb_accept_i[1] && !csb_accept_i[0])
  `HW_ASSERT_NEVER(a_accept_unoffered,
                   |(csb_accept_i & ~{csb_insert_o[1].valid, csb_insert_o[0].valid}))
  `HW_ASSERT_NEVER(a_head_done_unseen, head_done_i && !head_view_o.valid)
  `HW_ASSERT_NEVER(a_split_done_unseen, split_done_i && !(head_view_o.valid && head_view_o.split))
  `HW_ASSERT_ONEHOT0(a_walk_single_edge, walk_edge)
  `HW_ASSERT_NEVER(a_split_ppn_busy, split_ppn_we_i && drain_split)
  `HW_COVER(c_split_second_alone, drain_split && split_lo_done_q)
  `HW_ASSERT(a_head_sel_matches, head_sel_q == decode(head_q.idx))
  `HW_ASSERT(a_cmt_sel_matches, cmt_sel_q == decode(cmt_q.idx))
  `HW_ASSERT_HANDSHAKE(a_insert_held, csb_insert_o[0].valid, csb_accept_i[0], csb_insert_o[0])
  `HW_ASSERT_KNOWN(a_insert_known, {csb_insert_o[1].valid, csb_insert_o[0].valid})
  `HW_ASSERT_KNOWN(a_pointers_known, {head_q, cmt_q, tail_q})

endmodule
