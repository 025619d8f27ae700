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
    output fwd_result_t [LD_PIPES-1:0] result_o
);

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe
    hw_lsu_fwd_pipe u_pipe (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .mode_i      (mode_i),
        .req_i       (req_i[p]),
        .l2_i        (l2_i[p]),
        .sq_head_i   (sq_head_i),
        .sq_view_i   (sq_view_i),
        .csb_result_i(csb_result_i[p]),
        .l2_wait_o   (l2_wait_o[p]),
        .result_o    (result_o[p])
    );

    `HW_ASSERT_NEVER(a_data_without_source,
                     (result_o[p].kind == FWD_DATA) && !result_o[p].from_sq && !csb_result_i[p].hit)
    `HW_ASSERT_NEVER(a_wait_without_reason,
                     (result_o[p].kind == FWD_WAIT) && (result_o[p].wait_reason == WAIT_NONE))
  end

  `HW_ASSERT_KNOWN(a_mode_known, mode_i)

endmodule
