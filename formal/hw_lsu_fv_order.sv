// =============================================================================
// hw_lsu_fv_order.sv : Ordering unit head bound proof harness
// =============================================================================

module hw_lsu_fv_order
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e  MemModel  = MM_RVWMO,
    parameter int unsigned OwnBound  = 7
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         advance_i,
    input logic         flush_valid_i,
    input rob_id_t      flush_rob_id_i,
    input lq_head_t     lq_head_i,
    input sq_head_t     sq_head_i,
    input logic         sq_committed_empty_i,
    input logic         csb_empty_i,
    input logic         l1d_online_i,
    input logic         inv_valid_i,
    input line_addr_t   inv_line_i,
    input logic         amo_ready_i,
    input logic         amo_rsp_valid_i,
    input l1d_amo_rsp_t amo_rsp_i,
    input half_rsp_t    ld_half_i,
    input logic         fill_take_i,
    input l1d_fill_t    fill_i,
    input half_rsp_t    st_half_i
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Sequencer states of hw_lsu_order
  localparam logic [3:0] StateReq = 4'd2;
  localparam logic [3:0] StateRsp = 4'd3;

  rob_id_t      rob_head_q;
  logic         lq_head_done;
  logic         sq_head_done;
  logic         csb_drain;
  logic         amo_valid;
  l1d_amo_req_t amo;
  late_req_t    late_req;
  lq_replay_t   ld_half_req;
  st_replay_t   st_half_req;
  logic         split_done;
  logic         split_ppn_we;
  ppn_t         split_ppn_lo;
  ppn_t         split_ppn_hi;
  logic         head_cmpl_valid;
  head_cmpl_t   head_cmpl;
  logic         head_busy;

  // The LQ grants the late port in the cycle of the request
  hw_lsu_order #(
      .MemModel(MemModel)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rob_head_id_i       (rob_head_q),
      .flush_valid_i       (flush_valid_i),
      .flush_rob_id_i      (flush_rob_id_i),
      .lq_head_i           (lq_head_i),
      .lq_head_done_o      (lq_head_done),
      .sq_head_i           (sq_head_i),
      .sq_head_done_o      (sq_head_done),
      .sq_committed_empty_i(sq_committed_empty_i),
      .csb_empty_i         (csb_empty_i),
      .csb_drain_o         (csb_drain),
      .l1d_online_i        (l1d_online_i),
      .inv_valid_i         (inv_valid_i),
      .inv_line_i          (inv_line_i),
      .amo_valid_o         (amo_valid),
      .amo_o               (amo),
      .amo_ready_i         (amo_ready_i),
      .amo_rsp_valid_i     (amo_rsp_valid_i),
      .amo_rsp_i           (amo_rsp_i),
      .late_req_o          (late_req),
      .late_gnt_i          (late_req.valid),
      .ld_half_req_o       (ld_half_req),
      .ld_half_ready_i     (1'b1),
      .ld_half_i           (ld_half_i),
      .fill_take_i         (fill_take_i),
      .fill_i              (fill_i),
      .st_half_req_o       (st_half_req),
      .st_half_ready_i     (1'b1),
      .st_half_i           (st_half_i),
      .split_done_o        (split_done),
      .split_ppn_we_o      (split_ppn_we),
      .split_ppn_lo_o      (split_ppn_lo),
      .split_ppn_hi_o      (split_ppn_hi),
      .head_cmpl_valid_o   (head_cmpl_valid),
      .head_cmpl_o         (head_cmpl),
      .head_busy_o         (head_busy)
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
  // ROB head and queue heads
  // ===========================================================================

  logic     lq_at_head;
  logic     sq_at_head;
  logic     head_killed;
  logic     head_moves;
  logic     done_seen_q;
  logic     held_q;
  lq_head_t lq_head_q;
  sq_head_t sq_head_q;
  logic     sq_held_q;

  assign lq_at_head  = lq_head_i.valid && (lq_head_i.rob_id == rob_head_q);
  assign sq_at_head  = sq_head_i.valid && (sq_head_i.rob_id == rob_head_q);
  assign head_killed = flush_valid_i && rob_killed(rob_head_q, flush_rob_id_i, rob_head_q);
  assign head_moves  = advance_i && !head_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_head_q  <= '0;
      done_seen_q <= 1'b0;
      held_q      <= 1'b0;
      sq_held_q   <= 1'b0;
    end else begin
      rob_head_q  <= rob_head_q + rob_id_t'(head_moves);
      done_seen_q <= !head_moves && !head_killed && (done_seen_q || lq_head_done || sq_head_done);
      held_q      <= !head_moves && !head_killed && lq_at_head && lq_head_i.at_head;
      sq_held_q   <= !head_moves && !head_killed && sq_at_head && sq_head_i.addr_valid
                   && sq_head_i.data_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    lq_head_q <= lq_head_i;
    sq_head_q <= sq_head_i;
  end

  always_comb begin
    // The ROB retires its head only once the LSU has finished it, or when the
    // head holds no LQ operation and no faulting store (Section 3.6)
    if (advance_i && (lq_at_head || (sq_at_head && sq_head_i.exc))) begin
      assume (done_seen_q);
    end

    // No flush of the head while head busy is high (Section 3.6)
    if (head_busy) begin
      assume (!head_killed);
    end

    // The LQ head that waits at the ROB head keeps its fields, and its wait
    // ends with the ordering unit's done pulse (LQ)
    if (held_q) begin
      assume (lq_head_i.valid && (lq_head_i.rob_id == lq_head_q.rob_id));
      assume (lq_head_i.op == lq_head_q.op);
      assume (lq_head_i.exc == lq_head_q.exc);
      assume (lq_head_i.fence_pred == lq_head_q.fence_pred);
      assume (lq_head_i.fence_tso == lq_head_q.fence_tso);
      assume (lq_head_i.translated == lq_head_q.translated);
      assume (lq_head_i.page == lq_head_q.page);
      assume (lq_head_i.offset == lq_head_q.offset);
      assume (lq_head_i.size == lq_head_q.size);
      assume (lq_head_i.split == lq_head_q.split);
      assume (lq_head_i.at_head == !done_seen_q);
    end
    if (sq_held_q) begin
      assume (sq_head_i == sq_head_q);
    end

    // The LQ holds no plain store, and only loads and LRs pass a load pipe
    // and can fault there (Section 1.1)
    if (lq_head_i.valid) begin
      assume (lq_head_i.op inside {OP_LOAD, OP_LR, OP_SC, OP_AMO, OP_FENCE, OP_FENCE_I});
      assume (!lq_head_i.exc || (lq_head_i.op inside {OP_LOAD, OP_LR}));
    end

    // An LR waits at the head only after a translated pass, and a load only
    // with a fault or when it crosses a doubleword (load pipe)
    if (lq_head_i.valid && lq_head_i.at_head && !lq_head_i.exc) begin
      assume (lq_head_i.op != OP_LOAD || lq_head_i.split);
      if (lq_head_i.op == OP_LR) begin
        assume (lq_head_i.translated && !lq_head_i.split);
      end
    end

    // An SC or AMO holds the same ROB id in the SQ (Section 1.1)
    if (sq_at_head && lq_at_head) begin
      assume ((lq_head_i.op inside {OP_SC, OP_AMO}) && (sq_head_i.op == lq_head_i.op));
    end
    if (sq_at_head && !lq_at_head) begin
      assume (sq_head_i.op == OP_STORE);
    end

    // Accesses that cross a doubleword are left to the simulation
    assume (!lq_head_i.split);
    assume (!sq_head_i.split);
    assume (!ld_half_i.valid);
    assume (!st_half_i.valid);

    // The atomic response answers the accepted request (Section 4.5)
    if (amo_rsp_valid_i) begin
      assume ((u_dut.state_q == StateRsp) || ((u_dut.state_q == StateReq) && amo_ready_i));
    end
  end

  // ===========================================================================
  // Progress bound
  // ===========================================================================

  typedef logic [3:0] own_cnt_t;

  logic     waiting;
  logic     needs_drain;
  logic     needs_data;
  logic     fault;
  logic     input_wait;
  own_cnt_t own_q;

  // Cycles in which the unit waits for an input, counted apart: the store
  // buffers draining, the L1D going online, an atomic's store data and
  // address, and the atomic channel
  assign waiting     = lq_at_head && lq_head_i.at_head && !done_seen_q;
  assign fault       = lq_head_i.exc || ((lq_head_i.op inside {OP_SC, OP_AMO}) && sq_at_head
                                         && sq_head_i.exc);
  assign needs_drain = !fault && !((lq_head_i.op == OP_FENCE) && !lq_head_i.fence_pred[0]
                                   && !lq_head_i.fence_tso);
  assign needs_data  = lq_head_i.op inside {OP_SC, OP_AMO};
  assign input_wait  = (needs_drain && !(sq_committed_empty_i && csb_empty_i && l1d_online_i))
                     || (needs_data && !(sq_at_head && sq_head_i.addr_valid && sq_head_i.data_valid))
                     || ((u_dut.state_q == StateReq) && !amo_ready_i)
                     || ((u_dut.state_q == StateRsp) && !amo_rsp_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= '0;
    end else if (!waiting || head_killed) begin
      own_q <= '0;
    end else if (!input_wait && (own_q != '1)) begin
      own_q <= own_q + own_cnt_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // Property 5: a load or atomic that waits at the ROB head for the
      // ordering unit is finished within OwnBound cycles that are not input
      // waits
      if (waiting) begin
        assert (32'(own_q) < OwnBound);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (waiting && lq_head_done && (32'(own_q) == OwnBound - 1));
      cover (waiting && lq_head_done && (lq_head_i.op == OP_AMO) && (own_q >= 4'd4));
      cover (waiting && lq_head_done && (lq_head_i.op == OP_SC) && (own_q >= 4'd4));
      cover (waiting && lq_head_done && (lq_head_i.op == OP_FENCE) && needs_drain && (own_q != '0));
    end
  end

endmodule
