// =============================================================================
// hw_lsu_sq_drain.sv : Store queue commit and drain to the CSB
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_sq_drain
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commit
    input  logic    [ST_RETIRE_CNT_W-1:0] retire_cnt_i,
    output sq_ptr_t                       cmt_o,
    output logic    [       SQ_DEPTH-1:0] cmt_sel_o,
    output logic    [       SQ_DEPTH-1:0] commit_o,
    output logic    [         SQ_IDX_W:0] committed_cnt_o,

    // Head
    output sq_ptr_t                head_o,
    output logic    [SQ_DEPTH-1:0] head_sel_o,
    output logic    [SQ_DEPTH-1:0] next_sel_o,
    output logic    [SQ_DEPTH-1:0] leave_o,

    // Entry at the head
    input mem_op_e   head_op_i,
    input logic      head_split_i,
    input mem_size_e head_size_i,
    input page_ofs_t head_offset_i,
    input ppn_t      head_ppn_i,
    input xdata_t    head_data_i,

    // Entry after the head
    input mem_op_e                       next_op_i,
    input logic                          next_split_i,
    input ppn_t                          next_ppn_i,
    input logic       [DW_IN_PAGE_W-1:0] next_dw_idx_i,
    input byte_mask_t                    next_mask_i,
    input xdata_t                        next_view_data_i,

    // CSB
    output csb_insert_t [CSB_INSERT_W-1:0] csb_insert_o,
    input  logic        [CSB_INSERT_W-1:0] csb_accept_i,

    // Split store pages
    input logic split_ppn_we_i,
    input ppn_t split_ppn_lo_i,
    input ppn_t split_ppn_hi_i
);

  localparam int unsigned CmtCntW = SQ_IDX_W + 1;
  localparam int unsigned DwInLineW = LINE_OFS_W - DWORD_OFS_W;

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  function automatic entry_vec_t decode(sq_idx_t idx);
    decode = '0;
    decode[idx] = 1'b1;
  endfunction

  function automatic entry_vec_t rotate(entry_vec_t vec, int unsigned step);
    rotate = (vec << step) | (vec >> (SQ_DEPTH - step));
  endfunction

  sq_ptr_t                        head_q;
  sq_ptr_t                        head_d;
  sq_ptr_t                        cmt_q;
  sq_ptr_t                        cmt_d;
  entry_vec_t                     head_sel_q;
  entry_vec_t                     head_sel_d;
  entry_vec_t                     next_sel;
  entry_vec_t                     cmt_sel_q;
  entry_vec_t                     cmt_sel_d;
  logic        [     CmtCntW-1:0] committed_cnt;
  logic        [             1:0] leave_cnt;
  logic                           drain_atomic;
  logic                           drain_split;
  csb_insert_t                    split_lo;
  csb_insert_t                    split_hi;
  logic                           split_lo_done;
  logic        [ DWORD_OFS_W-1:0] head_byte_ofs;
  logic        [DW_IN_PAGE_W-1:0] head_dw_idx;
  byte_mask_t                     head_mask;
  xdata_t                         head_view_data;

  assign committed_cnt = sq_age(cmt_q, head_q);
  assign next_sel      = rotate(head_sel_q, 1);

  // ===========================================================================
  // Commit
  // ===========================================================================

  always_comb begin
    commit_o  = '0;
    cmt_sel_d = cmt_sel_q;
    if (retire_cnt_i != '0) begin
      commit_o  = cmt_sel_q;
      cmt_sel_d = rotate(cmt_sel_q, 1);
    end
    if (retire_cnt_i == ST_RETIRE_CNT_W'(2)) begin
      commit_o  = commit_o | rotate(cmt_sel_q, 1);
      cmt_sel_d = rotate(cmt_sel_q, 2);
    end
  end

  assign cmt_d          = sq_ptr_add(cmt_q, int'(retire_cnt_i));

  // ===========================================================================
  // Drain
  // ===========================================================================

  // Placed data and mask of the head entry
  assign head_byte_ofs  = head_offset_i[DWORD_OFS_W-1:0];
  assign head_dw_idx    = head_offset_i[PAGE_OFS_W-1:DWORD_OFS_W];
  assign head_mask      = dword_mask(head_byte_ofs, head_size_i);
  assign head_view_data = head_data_i << {head_byte_ofs, 3'b000};

  // SC and AMO were performed by the L1D, so they leave alone without a CSB write
  assign drain_atomic   = (committed_cnt != '0) && (head_op_i != OP_STORE);
  assign drain_split    = (committed_cnt != '0) && (head_op_i == OP_STORE) && head_split_i;

  hw_lsu_sq_split u_split (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .drain_split_i (drain_split),
      .size_i        (head_size_i),
      .byte_ofs_i    (head_byte_ofs),
      .dw_idx_i      (head_dw_idx),
      .data_i        (head_data_i),
      .view_data_i   (head_view_data),
      .csb_accept_i  (csb_accept_i),
      .split_ppn_we_i(split_ppn_we_i),
      .split_ppn_lo_i(split_ppn_lo_i),
      .split_ppn_hi_i(split_ppn_hi_i),
      .lo_o          (split_lo),
      .hi_o          (split_hi),
      .lo_done_o     (split_lo_done)
  );

  always_comb begin
    csb_insert_o = '0;
    csb_insert_o[0].line = {head_ppn_i, head_dw_idx[DW_IN_PAGE_W-1:DwInLineW]};
    csb_insert_o[0].dw_in_line = head_dw_idx[DwInLineW-1:0];
    csb_insert_o[0].mask = head_mask;
    csb_insert_o[0].data = head_view_data;
    csb_insert_o[1].line = {next_ppn_i, next_dw_idx_i[DW_IN_PAGE_W-1:DwInLineW]};
    csb_insert_o[1].dw_in_line = next_dw_idx_i[DwInLineW-1:0];
    csb_insert_o[1].mask = next_mask_i;
    csb_insert_o[1].data = next_view_data_i;

    csb_insert_o[0].valid = (committed_cnt != '0) && (head_op_i == OP_STORE);
    csb_insert_o[1].valid = csb_insert_o[0].valid && (committed_cnt >= CmtCntW'(2)) &&
        (next_op_i == OP_STORE) && !next_split_i;

    // A split store leaves alone. Once the CSB has its first half, the second goes alone.
    if (drain_split) begin
      csb_insert_o[0]       = split_lo_done ? split_hi : split_lo;
      csb_insert_o[1]       = split_hi;
      csb_insert_o[1].valid = !split_lo_done;
    end
  end

  always_comb begin
    leave_cnt = 2'(csb_accept_i[0]) + 2'(csb_accept_i[0] && csb_accept_i[1]);
    if (drain_atomic) begin
      leave_cnt = 2'd1;
    end
    if (drain_split) begin
      leave_cnt = 2'((split_lo_done && csb_accept_i[0]) || csb_accept_i[1]);
    end
    leave_o    = '0;
    head_sel_d = head_sel_q;
    if (leave_cnt != '0) begin
      leave_o    = head_sel_q;
      head_sel_d = next_sel;
    end
    if (leave_cnt == 2'd2) begin
      leave_o    = leave_o | next_sel;
      head_sel_d = rotate(head_sel_q, 2);
    end
  end

  assign head_d = sq_ptr_add(head_q, int'(leave_cnt));

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      cmt_q      <= '0;
      head_sel_q <= entry_vec_t'(1);
      cmt_sel_q  <= entry_vec_t'(1);
    end else begin
      head_q     <= head_d;
      cmt_q      <= cmt_d;
      head_sel_q <= head_sel_d;
      cmt_sel_q  <= cmt_sel_d;
    end
  end

  assign head_o          = head_q;
  assign head_sel_o      = head_sel_q;
  assign next_sel_o      = next_sel;
  assign cmt_o           = cmt_q;
  assign cmt_sel_o       = cmt_sel_q;
  assign committed_cnt_o = committed_cnt;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_NEVER(a_retire_range, retire_cnt_i > ST_RETIRE_CNT_W'(ST_RETIRE_W))
  `HW_ASSERT_NEVER(a_accept_order, csb_accept_i[1] && !csb_accept_i[0])
  `HW_ASSERT_NEVER(a_accept_unoffered,
                   |(csb_accept_i & ~{csb_insert_o[1].valid, csb_insert_o[0].valid}))
  `HW_ASSERT_NEVER(
      a_committed_unoffered,
      (committed_cnt != '0) && (head_op_i == OP_STORE) && !head_split_i && !csb_insert_o[0].valid)
  `HW_ASSERT(a_head_sel_matches, head_sel_q == decode(head_q.idx))
  `HW_ASSERT(a_cmt_sel_matches, cmt_sel_q == decode(cmt_q.idx))
  `HW_ASSERT_HANDSHAKE(a_insert_held, csb_insert_o[0].valid, csb_accept_i[0], csb_insert_o[0])
  `HW_ASSERT_KNOWN(a_insert_known, {csb_insert_o[1].valid, csb_insert_o[0].valid})
  `HW_ASSERT_KNOWN(a_pointers_known, {head_q, cmt_q})

endmodule
