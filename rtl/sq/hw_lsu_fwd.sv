// =============================================================================
// hw_lsu_fwd.sv : Store-to-load forwarding for both load pipes
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_fwd
  import hw_lsu_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  pred_mode_e                 mode_i,
    input  fwd_req_t    [LD_PIPES-1:0] req_i,
    input  ld_l2_t      [LD_PIPES-1:0] l2_i,
    input  sq_ptr_t                    sq_head_i,
    input  sq_view_t    [SQ_DEPTH-1:0] sq_view_i,
    input  csb_result_t [LD_PIPES-1:0] csb_result_i,
    output logic        [LD_PIPES-1:0] l2_wait_o,
    output fwd_result_t [LD_PIPES-1:0] result_o,
    output logic        [LD_PIPES-1:0] false_wait_o
);

  logic    [LQ_DEPTH-1:0] parked_q;
  logic    [LQ_DEPTH-1:0] parked_d;
  logic    [LD_PIPES-1:0] dep_park;
  lq_idx_t [LD_PIPES-1:0] dep_park_idx;

  // ===========================================================================
  // Dependence-wait record
  // ===========================================================================

  // One bit per LQ index, set when a pass parks on its predicted store and cleared when the
  // next pass of that index reaches L2. The next pass is the replay after the wait, or the
  // first pass of a new load when the waiting one was killed.
  always_comb begin
    parked_d = parked_q;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (l2_i[p].valid) begin
        parked_d[l2_i[p].lq_ptr.idx] = 1'b0;
      end
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (dep_park[p]) begin
        parked_d[dep_park_idx[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
    end else begin
      parked_q <= parked_d;
    end
  end

  // ===========================================================================
  // Search slices
  // ===========================================================================

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe
    hw_lsu_fwd_pipe u_pipe (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .mode_i        (mode_i),
        .req_i         (req_i[p]),
        .l2_i          (l2_i[p]),
        .sq_head_i     (sq_head_i),
        .sq_view_i     (sq_view_i),
        .csb_result_i  (csb_result_i[p]),
        .parked_i      (parked_q[l2_i[p].lq_ptr.idx]),
        .l2_wait_o     (l2_wait_o[p]),
        .result_o      (result_o[p]),
        .dep_park_o    (dep_park[p]),
        .dep_park_idx_o(dep_park_idx[p]),
        .false_wait_o  (false_wait_o[p])
    );

    `HW_ASSERT_NEVER(a_data_without_source,
                     (result_o[p].kind == FWD_DATA) && !result_o[p].from_sq && !csb_result_i[p].hit)
    `HW_ASSERT_NEVER(a_wait_without_reason,
                     (result_o[p].kind == FWD_WAIT) && (result_o[p].wait_reason == WAIT_NONE))
  end

  `HW_ASSERT_NEVER(a_park_same_index,
                   dep_park[0] && dep_park[1] && (dep_park_idx[0] == dep_park_idx[1]))
  `HW_ASSERT_KNOWN(a_mode_known, mode_i)

endmodule
