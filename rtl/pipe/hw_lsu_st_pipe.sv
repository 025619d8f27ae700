// =============================================================================
// hw_lsu_st_pipe.sv : store address pipe
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_st_pipe
  import hw_lsu_pkg::*;
#(
    parameter bit TakesHalves = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue and replay
    input logic       issue_valid_i,
    input st_issue_t  issue_i,
    input st_replay_t replay_i,

    // Store queue
    output sq_ptr_t sq_rd_ptr_o,
    input  sq_rd_t  sq_rd_i,

    // ROB
    input rob_id_t rob_head_id_i,
    input logic    flush_valid_i,
    input rob_id_t flush_rob_id_i,

    // DTLB
    output logic      dtlb_req_valid_o,
    output dtlb_req_t dtlb_req_o,
    input  dtlb_rsp_t dtlb_rsp_i,
    input  logic      dtlb_refill_i,

    // Address write, violation search and search done
    output st_s1_t     s1_o,
    output st_search_t search_o,
    output sq_replay_t s3_o,

    // L1D write prefetch
    input  logic       l1d_online_i,
    output logic       pf_valid_o,
    output line_addr_t pf_line_o,

    // Split store half at the ROB head
    output half_rsp_t half_o
);

  // ===========================================================================
  // Types and state
  // ===========================================================================

  typedef struct packed {
    sq_ptr_t    sq_ptr;
    rob_id_t    rob_id;
    lq_ptr_t    lq_tail;
    ssit_idx_t  ssit_idx;
    vpn_t       page;
    page_ofs_t  offset;
    byte_mask_t mask;
    logic       split;
    logic       half;
    logic       prefetch;
    logic       exc;
    exc_cause_e cause;
  } st_ctx_t;

  typedef logic [DWORD_OFS_W-1:0] byte_ofs_t;

  // S0
  logic       s0_replay;
  logic       s0_half;
  logic       s0_valid;
  logic       s0_kill;
  logic       s0_live;
  logic       s0_atomic;
  vaddr_t     agu_offset;
  vaddr_t     agu_addr;
  byte_ofs_t  s0_byte_ofs;
  st_ctx_t    s0_ctx;

  // S1
  logic       s1_valid_q;
  logic       s1_tlb_req_q;
  st_ctx_t    s1_q;
  logic       s1_flush;
  logic       s1_live;
  logic       s1_tlb_miss;
  logic       s1_tlb_fault;
  logic       s1_tlb_hit;
  exc_cause_e s1_tlb_cause;
  ppn_t       s1_tlb_ppn;
  line_addr_t s1_line;
  logic       s1_pf_repeat;
  logic       s1_pf;

  // S2
  st_search_t s2_q;
  rob_id_t    s2_rob_id_q;
  logic       s2_flush;
  logic       pf_valid_q;
  logic       pf_line_valid_q;
  line_addr_t pf_line_q;

  half_rsp_t  s2_half_q;

  // S3
  sq_replay_t s3_q;
  half_rsp_t  s3_half_q;
  rob_id_t    s3_rob_id_q;
  logic       s3_flush;

  // ===========================================================================
  // S0 select, address and alignment
  // ===========================================================================

  assign s0_replay   = replay_i.valid;
  assign s0_half     = TakesHalves && replay_i.valid && replay_i.half;
  assign s0_valid    = replay_i.valid || issue_valid_i;
  assign sq_rd_ptr_o = s0_replay ? replay_i.sq_ptr : issue_i.sq_ptr;

  // Address generation
  assign agu_offset = vaddr_t'($signed(issue_i.offset));
  assign agu_addr   = issue_i.base + agu_offset;

  assign s0_atomic   = (sq_rd_i.op == OP_SC) || (sq_rd_i.op == OP_AMO);
  assign s0_byte_ofs = s0_replay ? sq_rd_i.offset[DWORD_OFS_W-1:0] : agu_addr[DWORD_OFS_W-1:0];

  // A replay follows a DTLB miss and takes the virtual address kept in the entry
  always_comb begin
    s0_ctx.sq_ptr   = sq_rd_ptr_o;
    s0_ctx.rob_id   = sq_rd_i.rob_id;
    s0_ctx.lq_tail  = sq_rd_i.lq_tail;
    s0_ctx.ssit_idx = sq_rd_i.ssit_idx;
    s0_ctx.page     = s0_replay ? sq_rd_i.page : agu_addr[VA_W-1:PAGE_OFS_W];
    s0_ctx.offset   = s0_replay ? sq_rd_i.offset : agu_addr[PAGE_OFS_W-1:0];
    s0_ctx.mask     = dword_mask(s0_byte_ofs, sq_rd_i.size);
    s0_ctx.split    = !s0_atomic && crosses_dword(s0_byte_ofs, sq_rd_i.size);
    s0_ctx.half     = s0_half;
    s0_ctx.prefetch = 1'b1;
    s0_ctx.exc      = s0_atomic && misaligned(s0_byte_ofs, sq_rd_i.size);
    s0_ctx.cause    = EXC_STORE_MISALIGNED;

    if (s0_half) begin
      s0_ctx.page     = replay_i.page;
      s0_ctx.offset   = replay_i.offset;
      s0_ctx.mask     = replay_i.mask;
      s0_ctx.split    = 1'b0;
      s0_ctx.prefetch = replay_i.prefetch;
      s0_ctx.exc      = 1'b0;
    end
  end

  // Flush kill of every stage
  hw_lsu_flush_kill #(
      .Stages(4)
  ) u_flush_kill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rob_head_id_i (rob_head_id_i),
      .flush_valid_i (flush_valid_i),
      .flush_rob_id_i(flush_rob_id_i),
      .rob_id_i      ({s3_rob_id_q, s2_rob_id_q, s1_q.rob_id, sq_rd_i.rob_id}),
      .kill_o        ({s3_flush, s2_flush, s1_flush, s0_kill})
  );

  assign s0_live = s0_valid && !s0_kill;

  // ===========================================================================
  // S1 DTLB and address write
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_tlb_req_q <= 1'b0;
    end else begin
      s1_valid_q   <= s0_live;
      s1_tlb_req_q <= s0_live && !s0_ctx.exc;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= s0_ctx;
  end

  assign s1_live = s1_valid_q && !s1_flush;

  // DTLB
  hw_lsu_dtlb_port #(
      .Store(1'b1)
  ) u_dtlb_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (s1_tlb_req_q),
      .vpn_i           (s1_q.page),
      .dtlb_req_valid_o(dtlb_req_valid_o),
      .dtlb_req_o      (dtlb_req_o),
      .dtlb_rsp_i      (dtlb_rsp_i),
      .miss_o          (s1_tlb_miss),
      .fault_o         (s1_tlb_fault),
      .hit_o           (s1_tlb_hit),
      .ppn_o           (s1_tlb_ppn),
      .cause_o         (s1_tlb_cause)
  );

  // SQ address write, virtual page kept on a miss or a fault, and always for a split store,
  // whose second page is found from it at the ROB head
  always_comb begin
    s1_o             = '0;
    s1_o.valid       = s1_live && !s1_q.half;
    s1_o.sq_ptr      = s1_q.sq_ptr;
    s1_o.tlb_miss    = s1_tlb_miss;
    s1_o.refill_seen = s1_tlb_miss && dtlb_refill_i;
    s1_o.exc         = s1_q.exc || s1_tlb_fault;
    s1_o.split       = s1_q.split;
    s1_o.page        = (s1_tlb_hit && !s1_q.split) ? vpn_t'(s1_tlb_ppn) : s1_q.page;
    s1_o.offset      = s1_q.offset;
    s1_o.mask        = s1_q.mask;
    s1_o.cause       = s1_tlb_fault ? s1_tlb_cause : s1_q.cause;
  end

  // Write-permission prefetch, skipped for a repeat of the last line. The first pass of a split
  // store prefetches its first line, and at the ROB head only a second half in a new line asks.
  assign s1_line      = {s1_tlb_ppn, s1_q.offset[PAGE_OFS_W-1:LINE_OFS_W]};
  assign s1_pf_repeat = pf_line_valid_q && (s1_line == pf_line_q);
  assign s1_pf        = s1_live && s1_tlb_hit && s1_q.prefetch && l1d_online_i && !s1_pf_repeat;

  // ===========================================================================
  // S2 violation search and prefetch
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q            <= '0;
      s2_half_q       <= '0;
      pf_valid_q      <= 1'b0;
      pf_line_valid_q <= 1'b0;
    end else begin
      s2_q.valid      <= s1_live && s1_tlb_hit;
      s2_q.sq_ptr     <= s1_q.sq_ptr;
      s2_q.lq_tail    <= s1_q.lq_tail;
      s2_q.dw_addr    <= {s1_tlb_ppn, s1_q.offset[PAGE_OFS_W-1:DWORD_OFS_W]};
      s2_q.mask       <= s1_q.mask;
      s2_q.ssit_idx   <= s1_q.ssit_idx;
      pf_valid_q      <= s1_pf;
      pf_line_valid_q <= pf_line_valid_q || s1_pf;

      s2_half_q.valid <= s1_live && s1_q.half;
      s2_half_q.cause <= s1_tlb_cause;
      s2_half_q.ppn   <= s1_tlb_ppn;
      if (s1_tlb_fault) begin
        s2_half_q.status <= HALF_FAULT;
      end else if (s1_tlb_hit) begin
        s2_half_q.status <= HALF_DATA;
      end else begin
        s2_half_q.status <= HALF_RETRY;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s2_rob_id_q <= s1_q.rob_id;
    if (s1_pf) begin
      pf_line_q <= s1_line;
    end
  end

  // Left ungated by the flush of this cycle: every load that a killed store
  // finds is younger and killed too, and the LQ drops it in S3
  assign search_o = s2_q;

  assign pf_valid_o = pf_valid_q;
  assign pf_line_o  = pf_line_q;

  // ===========================================================================
  // S3 search done
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q      <= '0;
      s3_half_q <= '0;
    end else begin
      s3_q.valid      <= s2_q.valid && !s2_flush && !s2_half_q.valid;
      s3_q.sq_ptr     <= s2_q.sq_ptr;
      s3_half_q       <= s2_half_q;
      s3_half_q.valid <= s2_half_q.valid && !s2_flush;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_rob_id_q <= s2_rob_id_q;
  end

  assign s3_o.valid  = s3_q.valid && !s3_flush;
  assign s3_o.sq_ptr = s3_q.sq_ptr;

  // A half returns in S3, after its violation search in S2
  always_comb begin
    half_o       = s3_half_q;
    half_o.valid = s3_half_q.valid && !s3_flush;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_NEVER(a_issue_and_replay, issue_valid_i && replay_i.valid)
  `HW_ASSERT_NEVER(a_half_taken, !TakesHalves && replay_i.valid && replay_i.half)
  `HW_ASSERT(a_replay_after_miss, replay_i.valid && !replay_i.half |-> sq_rd_i.tlb_wait)
  `HW_ASSERT(a_issue_op, s0_valid |-> op_has_sq(sq_rd_i.op))
  `HW_ASSERT(a_tlb_request_live, dtlb_req_valid_o |-> $past(s0_valid && !s0_kill))
  `HW_ASSERT_NEVER(a_miss_and_exc, s1_o.valid && s1_o.tlb_miss && s1_o.exc)
  `HW_ASSERT(a_search_after_write, search_o.valid |-> $past(s1_live && s1_tlb_hit))
  `HW_ASSERT(a_half_at_head, half_o.valid |-> (s3_rob_id_q == rob_head_id_i))
  `HW_ASSERT(a_done_after_search, s3_o.valid |-> $past(search_o.valid))
  `HW_ASSERT(a_prefetch_after_hit, pf_valid_o |-> $past(s1_live && s1_tlb_hit))
  `HW_ASSERT(a_half_prefetch_new_line,
             s0_half && replay_i.prefetch
             |-> replay_i.mask[0] && (replay_i.offset[LINE_OFS_W-1:DWORD_OFS_W] == '0))
  `HW_ASSERT_KNOWN(a_valids_known, {dtlb_req_valid_o, s1_o.valid, search_o.valid, s3_o.valid,
                                    pf_valid_o})

  `HW_COVER(c_tlb_miss_refill_seen, s1_o.valid && s1_o.refill_seen)
  `HW_COVER(c_prefetch_skipped, s1_o.valid && s1_tlb_hit && l1d_online_i && !s1_pf)
  `HW_COVER(c_split_store, s1_o.valid && s1_o.split && s1_tlb_hit)
  `HW_COVER(c_half_prefetch, s1_pf && s1_q.half)

endmodule
