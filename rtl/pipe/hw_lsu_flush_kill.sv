// =============================================================================
// hw_lsu_flush_kill.sv : Flush kill of pipe stages and held candidates
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_flush_kill
  import hw_lsu_pkg::*;
#(
    parameter int unsigned Stages = 2,
    // Stages that also apply the flush of the cycle before: the select stage,
    // which picked from state of that cycle, and any stage fed without a kill
    parameter logic [Stages-1:0] KillPrev = Stages'(1)
) (
    input logic clk_i,
    input logic rst_ni,

    // ROB
    input rob_id_t rob_head_id_i,
    input logic    flush_valid_i,
    input rob_id_t flush_rob_id_i,

    // Stage 0 is the select stage
    input  rob_id_t [Stages-1:0] rob_id_i,
    output logic    [Stages-1:0] kill_o
);

  // ===========================================================================
  // Previous-cycle flush
  // ===========================================================================

  logic    prev_flush_q;
  rob_id_t prev_flush_id_q;
  rob_id_t prev_head_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_flush_q <= 1'b0;
    end else begin
      prev_flush_q <= flush_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_flush_id_q <= flush_rob_id_i;
    prev_head_id_q  <= rob_head_id_i;
  end

  // ===========================================================================
  // Kill compare
  // ===========================================================================

  logic [Stages-1:0] kill_prev;

  // Killed ROB ids are not reused before dispatch resumes, so the compare with
  // the flush of the cycle before still names the same operations.
  always_comb begin
    for (int s = 0; s < Stages; s++) begin
      kill_prev[s] = KillPrev[s] && prev_flush_q
                  && rob_killed(rob_id_i[s], prev_flush_id_q, prev_head_id_q);
      kill_o[s] = (flush_valid_i && rob_killed(rob_id_i[s], flush_rob_id_i, rob_head_id_i))
               || kill_prev[s];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rob_id_t head_advance;
  rob_id_t flush_distance;

  assign head_advance   = rob_age(rob_head_id_i, prev_head_id_q);
  assign flush_distance = rob_age(prev_flush_id_q, prev_head_id_q);
`endif

  // The previous-cycle compare measures age from the previous head, which is
  // only sound while the head has not moved past the flush point
  `HW_ASSERT(a_head_before_flush, prev_flush_q |-> head_advance <= flush_distance)
  `HW_ASSERT_KNOWN(a_flush_known, flush_valid_i)

  `HW_COVER(c_kill_prev_only, (kill_prev != '0) && !flush_valid_i)

endmodule
