// =============================================================================
// hw_lsu_sq_entry.sv : One store queue entry
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_sq_entry
  import hw_lsu_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Broadcast updates, decoded against Index
    input disp_alloc_t [DISP_WIDTH-1:0] alloc_i,
    input ssp_d1_t     [DISP_WIDTH-1:0] ssp_d1_i,
    input st_s1_t      [  ST_PIPES-1:0] s1_i,
    input sq_replay_t  [  ST_PIPES-1:0] s3_i,
    input logic        [  ST_PIPES-1:0] data_valid_i,
    input st_data_t    [  ST_PIPES-1:0] data_i,
    input logic                         dtlb_refill_i,

    // Flush
    input  rob_id_t rob_head_id_i,
    input  logic    flush_valid_i,
    input  rob_id_t flush_rob_id_i,
    output logic    kill_o,

    // Store-set predecessor lookup
    input sq_ptr_t                sq_head_i,
    input logic                   from_head_i,
    input logic    [SQ_DEPTH-1:0] blocking_i,

    // Events for this entry
    input logic replay_grant_i,
    input logic cmpl_grant_i,
    input logic head_done_i,
    input logic split_done_i,
    input logic commit_i,
    input logic leave_i,

    // Requests
    output logic replay_req_o,
    output logic cmpl_req_o,

    // Control state
    output logic valid_o,
    output logic addr_valid_o,
    output logic data_valid_o,
    output logic tlb_wait_o,
    output logic exc_o,
    output logic split_o,
    output logic head_done_o,
    output logic set_resolved_o,

    // Payload
    output logic       wrap_o,
    output mem_op_e    op_o,
    output mem_size_e  size_o,
    output rob_id_t    rob_id_o,
    output lq_ptr_t    lq_tail_o,
    output ssit_idx_t  ssit_idx_o,
    output vpn_t       page_o,
    output page_ofs_t  offset_o,
    output exc_cause_e cause_o,
    output xdata_t     data_o,
    output sq_view_t   view_o
);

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
    exc_cause_e cause;
  } sq_addr_t;

  sq_ctrl_t                    ctrl_d;
  sq_ctrl_t                    ctrl_q;
  sq_info_t                    info_q;
  sq_addr_t                    addr_q;
  xdata_t                      data_q;
  sq_ptr_t                     pred_q;

  logic       [DISP_WIDTH-1:0] alloc_hit;
  logic       [DISP_WIDTH-1:0] d1_hit;
  logic       [  ST_PIPES-1:0] s1_hit;
  logic       [  ST_PIPES-1:0] data_hit;
  logic                        alloc_we;
  sq_info_t                    alloc_info;
  logic                        d1_we;
  logic                        d1_pred_valid;
  sq_ptr_t                     d1_pred_sq;
  logic                        s1_we;
  logic                        s1_tlb_miss;
  logic                        s1_refill_seen;
  logic                        s1_exc;
  logic                        s1_split;
  sq_addr_t                    s1_addr;
  byte_mask_t                  s1_mask;
  logic                        s3_mark;
  logic                        data_we;
  xdata_t                      data_in;
  logic                        pred_below;
  logic                        pred_from_head;
  logic                        pred_older;
  logic                        pred_blocks;
  logic                        flushed;

  // ===========================================================================
  // Port decode
  // ===========================================================================

  // Each write takes the fields of the first port unless a later port hits. The fields
  // are used only under the write enable, so a zero default would just add gates.
  always_comb begin
    alloc_we = 1'b0;
    d1_we    = 1'b0;
    for (int k = 0; k < DISP_WIDTH; k++) begin
      alloc_hit[k] = alloc_i[k].sq_we && (alloc_i[k].sq_ptr.idx == SQ_IDX_W'(Index));
      d1_hit[k]    = ssp_d1_i[k].sq_we && (ssp_d1_i[k].sq_ptr.idx == SQ_IDX_W'(Index));
      alloc_we     = alloc_we || alloc_hit[k];
      d1_we        = d1_we || d1_hit[k];
      if (k == 0 || alloc_hit[k]) begin
        alloc_info.wrap     = alloc_i[k].sq_ptr.wrap;
        alloc_info.op       = alloc_i[k].slot.op;
        alloc_info.size     = alloc_i[k].slot.size;
        alloc_info.rob_id   = alloc_i[k].slot.rob_id;
        alloc_info.lq_tail  = alloc_i[k].lq_tail;
        alloc_info.ssit_idx = alloc_i[k].ssit_idx;
      end
      if (k == 0 || d1_hit[k]) begin
        d1_pred_valid = ssp_d1_i[k].pred_valid;
        d1_pred_sq    = ssp_d1_i[k].pred_sq;
      end
    end

    s1_we   = 1'b0;
    s3_mark = 1'b0;
    data_we = 1'b0;
    for (int p = 0; p < ST_PIPES; p++) begin
      s1_hit[p]   = s1_i[p].valid && (s1_i[p].sq_ptr.idx == SQ_IDX_W'(Index));
      data_hit[p] = data_valid_i[p] && (data_i[p].sq_ptr.idx == SQ_IDX_W'(Index));
      s1_we       = s1_we || s1_hit[p];
      data_we     = data_we || data_hit[p];
      s3_mark     = s3_mark || (s3_i[p].valid && (s3_i[p].sq_ptr.idx == SQ_IDX_W'(Index)));
      if (p == 0 || s1_hit[p]) begin
        s1_tlb_miss    = s1_i[p].tlb_miss;
        s1_refill_seen = s1_i[p].refill_seen;
        s1_exc         = s1_i[p].exc;
        s1_split       = s1_i[p].split;
        s1_addr.page   = s1_i[p].page;
        s1_addr.offset = s1_i[p].offset;
        s1_addr.cause  = s1_i[p].cause;
        s1_mask        = s1_i[p].mask;
      end
      if (p == 0 || data_hit[p]) begin
        data_in = data_i[p].data;
      end
    end
  end

  // ===========================================================================
  // Requests and kill
  // ===========================================================================

  // Store-set chain through the predecessor. A live entry at or above the head index has
  // the head's wrap bit and one below it has the other, so the age compare needs only the
  // index, and a pointer with the other wrap bit names a store that has left.
  if (Index == 0) begin : g_first
    assign pred_below = 1'b0;
  end else begin : g_other
    assign pred_below = pred_q.idx < SQ_IDX_W'(Index);
  end

  assign pred_from_head = pred_q.idx >= sq_head_i.idx;
  assign pred_older = (pred_q.wrap == (sq_head_i.wrap ^ !pred_from_head))
                      && (pred_from_head ? (!from_head_i || pred_below)
                                         : (!from_head_i && pred_below));
  assign pred_blocks = ctrl_q.pred_valid && pred_older && blocking_i[pred_q.idx];

  // Committed stores have retired ROB ids that can wrap, so they are never compared
  assign flushed = rob_killed(info_q.rob_id, flush_rob_id_i, rob_head_id_i);
  assign kill_o = flush_valid_i && ctrl_q.valid && !ctrl_q.committed && flushed;

  assign replay_req_o = ctrl_q.valid && ctrl_q.tlb_wait && ctrl_q.tlb_ready && !ctrl_q.in_pipe;

  assign cmpl_req_o = ctrl_q.valid && !ctrl_q.committed && ctrl_q.addr_done
                      && ctrl_q.data_valid && !ctrl_q.exc
                      && (!ctrl_q.split || ctrl_q.split_done)
                      && (info_q.op == OP_STORE) && !ctrl_q.reported && !ctrl_q.head_done;

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    ctrl_d = ctrl_q;

    ctrl_d.set_resolved = ctrl_q.addr_valid && ctrl_q.data_valid && !pred_blocks;

    if (dtlb_refill_i && ctrl_q.tlb_wait && !ctrl_q.in_pipe) begin
      ctrl_d.tlb_ready = 1'b1;
    end
    if (replay_grant_i) begin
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
    if (cmpl_grant_i) begin
      ctrl_d.reported = 1'b1;
    end
    if (head_done_i) begin
      ctrl_d.head_done = 1'b1;
    end
    if (split_done_i) begin
      ctrl_d.split_done = 1'b1;
    end
    if (commit_i) begin
      ctrl_d.committed = 1'b1;
    end

    // Address and data stay readable after the entry leaves or dies
    if (leave_i || kill_o) begin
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

  // ===========================================================================
  // Payload
  // ===========================================================================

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

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign valid_o             = ctrl_q.valid;
  assign addr_valid_o        = ctrl_q.addr_valid;
  assign data_valid_o        = ctrl_q.data_valid;
  assign tlb_wait_o          = ctrl_q.tlb_wait;
  assign exc_o               = ctrl_q.exc;
  assign split_o             = ctrl_q.split;
  assign head_done_o         = ctrl_q.head_done;
  assign set_resolved_o      = ctrl_q.set_resolved;

  assign wrap_o              = info_q.wrap;
  assign op_o                = info_q.op;
  assign size_o              = info_q.size;
  assign rob_id_o            = info_q.rob_id;
  assign lq_tail_o           = info_q.lq_tail;
  assign ssit_idx_o          = info_q.ssit_idx;
  assign page_o              = addr_q.page;
  assign offset_o            = addr_q.offset;
  assign cause_o             = addr_q.cause;
  assign data_o              = data_q;

  // SC and AMO data is an operand, not the memory value, so the view never shows it as
  // present. A load that overlaps one waits for it to leave the queue.
  assign view_o.valid        = ctrl_q.valid;
  assign view_o.committed    = ctrl_q.committed;
  assign view_o.addr_valid   = ctrl_q.addr_valid;
  assign view_o.data_valid   = ctrl_q.data_valid && (info_q.op == OP_STORE);
  assign view_o.set_resolved = ctrl_q.set_resolved;
  assign view_o.split        = ctrl_q.split;
  assign view_o.ppn          = addr_q.page[PPN_W-1:0];
  assign view_o.dw_idx       = addr_q.offset[PAGE_OFS_W-1:DWORD_OFS_W];
  // S1 writes the bytes of the first doubleword as the mask, so it is formed, not stored
  assign view_o.mask         = dword_mask(addr_q.offset[DWORD_OFS_W-1:0], info_q.size);
  assign view_o.data         = data_q << {addr_q.offset[DWORD_OFS_W-1:0], 3'b000};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_NEVER(a_alloc_live, alloc_we && ctrl_q.valid)
  `HW_ASSERT_NEVER(a_s1_dead, s1_we && !ctrl_q.valid)
  `HW_ASSERT_NEVER(a_s1_mask, s1_we && (s1_mask != dword_mask(s1_addr.offset[DWORD_OFS_W-1:0],
                                                              info_q.size)))
  `HW_ASSERT_NEVER(a_data_dead, data_we && !ctrl_q.valid)
  `HW_ASSERT_NEVER(
      a_commit_incomplete,
      commit_i && !(ctrl_q.valid && ctrl_q.addr_valid && ctrl_q.data_valid && !ctrl_q.exc && !ctrl_q.tlb_wait))
  `HW_ASSERT_NEVER(a_commit_killed, commit_i && kill_o)
  `HW_ASSERT_NEVER(a_committed_waits, ctrl_q.committed && (ctrl_q.tlb_wait || ctrl_q.in_pipe))

endmodule
