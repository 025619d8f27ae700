// =============================================================================
// hw_lsu_lq_wake.sv : Load queue wake conditions and barrier pointer
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_lq_wake
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input lq_ptr_t                 head_i,
    input logic     [LQ_DEPTH-1:0] barrier_younger_i,
    input logic     [LQ_DEPTH-1:0] valid_i,
    input logic     [LQ_DEPTH-1:0] done_i,
    input logic     [LQ_DEPTH-1:0] barrier_i,
    input ld_wait_e [LQ_DEPTH-1:0] wait_i,
    input sq_ptr_t  [LQ_DEPTH-1:0] wait_sq_i,
    input csb_idx_t [LQ_DEPTH-1:0] wait_csb_i,
    input sq_ptr_t  [LQ_DEPTH-1:0] sq_tail_i,
    input logic     [LQ_DEPTH-1:0] blocked_i,
    input logic     [LQ_DEPTH-1:0] owed_i,

    // Passes that park in this cycle
    input ld_l4_t [LD_PIPES-1:0] l4_i,

    // Wake sources
    input sq_ptr_t                  sq_head_i,
    input sq_view_t [ SQ_DEPTH-1:0] sq_view_i,
    input logic     [CSB_DEPTH-1:0] csb_valid_i,
    input logic                     st_addr_pulse_i,
    input logic                     dtlb_refill_i,
    input logic                     mshr_free_i,
    input logic                     l1d_online_i,

    output logic        [LQ_DEPTH-1:0] wake_o,
    output logic        [LD_PIPES-1:0] park_wake_o,
    output lq_barrier_t                barrier_o
);

  typedef logic [LQ_DEPTH-1:0] entry_vec_t;
  typedef logic [LQ_IDX_W:0] lq_age_t;

  // ===========================================================================
  // Barrier pointer
  // ===========================================================================

  // The pointer is a flop. A finished barrier therefore holds younger loads
  // for one extra cycle, which is safe.
  entry_vec_t        barrier_live;
  entry_vec_t  [0:0] barrier_oldest;
  logic              unused_oldest;
  logic        [0:0] barrier_any;
  lq_ptr_t     [0:0] barrier_ptr;
  lq_barrier_t       barrier_q;
  lq_age_t           barrier_age;

  assign barrier_live = valid_i & barrier_i & ~done_i;

  hw_lsu_lq_pick #(
      .Depth(LQ_DEPTH),
      .Picks(1)
  ) u_barrier_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (barrier_live),
      .start_i     (head_i.idx),
      .start_wrap_i(head_i.wrap),
      .valid_o     (barrier_any),
      .onehot_o    (barrier_oldest),
      .ptr_o       (barrier_ptr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_q <= '0;
    end else begin
      barrier_q.valid  <= barrier_any[0];
      barrier_q.lq_ptr <= barrier_ptr[0];
    end
  end

  assign unused_oldest = ^barrier_oldest;

  assign barrier_o = barrier_q;
  assign barrier_age = lq_age(barrier_q.lq_ptr, head_i);

  // ===========================================================================
  // Wake conditions
  // ===========================================================================

  logic [SQ_DEPTH-1:0] sq_valid;
  logic [SQ_DEPTH-1:0] sq_data_valid;
  logic [SQ_DEPTH-1:0] sq_resolved;

  always_comb begin
    for (int j = 0; j < SQ_DEPTH; j++) begin
      sq_valid[j]      = sq_view_i[j].valid;
      sq_data_valid[j] = sq_view_i[j].data_valid;
      sq_resolved[j]   = sq_view_i[j].set_resolved;
    end
  end

  // Waited-for store still in the SQ and older than the load
  function automatic logic store_live(sq_ptr_t wait_sq, sq_ptr_t sq_tail);
    store_live = sq_valid[wait_sq.idx] && (sq_age(wait_sq, sq_head_i) < sq_age(sq_tail, sq_head_i));
  endfunction

  function automatic logic wake_cond(ld_wait_e reason, sq_ptr_t wait_sq, csb_idx_t wait_csb,
                                     sq_ptr_t sq_tail, logic barrier_older, logic blocked,
                                     logic owed);
    unique case (reason)
      WAIT_DEP:     wake_cond = !(store_live(wait_sq, sq_tail) && !sq_resolved[wait_sq.idx]);
      WAIT_ADDR:    wake_cond = st_addr_pulse_i;
      WAIT_DATA:    wake_cond = !(store_live(wait_sq, sq_tail) && !sq_data_valid[wait_sq.idx]);
      WAIT_SQ:      wake_cond = !store_live(wait_sq, sq_tail);
      WAIT_CSB:     wake_cond = !csb_valid_i[wait_csb];
      WAIT_BARRIER: wake_cond = !barrier_q.valid || barrier_older;
      WAIT_TLB:     wake_cond = dtlb_refill_i;
      WAIT_MSHR:    wake_cond = mshr_free_i || (blocked && !owed && l1d_online_i);
      default:      wake_cond = 1'b0;
    endcase
  endfunction

  // Every condition is a level. One that is met while the load parks wakes it
  // in the next cycle.
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      wake_o[i] = wake_cond(
        wait_i[i],
        wait_sq_i[i],
        wait_csb_i[i],
        sq_tail_i[i],
        !barrier_younger_i[i],
        blocked_i[i],
        owed_i[i]
      );
    end
  end

  // The same test on each L4 outcome lets a park on a condition that already
  // holds set ready at once. It ends in the entry's ready flop, so the pick
  // still starts from flops.
  logic [LD_PIPES-1:0] park_older;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      park_older[p] = lq_age(l4_i[p].lq_ptr, head_i) < barrier_age;
      park_wake_o[p] = wake_cond(
        l4_i[p].wait_reason,
        l4_i[p].wait_sq,
        l4_i[p].wait_csb,
        sq_tail_i[l4_i[p].lq_ptr.idx],
        park_older[p],
        blocked_i[l4_i[p].lq_ptr.idx],
        owed_i[l4_i[p].lq_ptr.idx]
      );
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_KNOWN(a_barrier_known, barrier_o.valid)
  `HW_ASSERT(a_barrier_entry, barrier_o.valid |-> barrier_i[barrier_o.lq_ptr.idx])

endmodule
