// =============================================================================
// hw_lsu_lq_select.sv : Load queue replay select
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_lq_select
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  lq_ptr_t                   head_i,
    input  logic       [LQ_DEPTH-1:0] ready_i,
    output logic       [LQ_DEPTH-1:0] pick_o,
    input  lq_replay_t                half_req_i,
    output logic                      half_ready_o,

    output lq_replay_t [LD_PIPES-1:0] replay_o,
    output logic       [LD_PIPES-1:0] issue_ready_o
);

  typedef logic [LQ_DEPTH-1:0] entry_vec_t;

  logic       [LD_PIPES-1:0] pick_valid;
  entry_vec_t [LD_PIPES-1:0] pick;
  lq_ptr_t    [LD_PIPES-1:0] pick_ptr;
  lq_replay_t [LD_PIPES-1:0] replay_d;
  lq_replay_t [LD_PIPES-1:0] replay_q;
  logic       [LD_PIPES-1:0] issue_ready_q;
  logic       [LD_PIPES-1:0] pipe_fill;
  logic       [LD_PIPES-1:0] pipe_open;
  logic                      fill_both;
  logic                      half_take;

  // The oldest ready load comes first and the next one second
  hw_lsu_lq_pick #(
      .Depth(LQ_DEPTH),
      .Picks(LD_PIPES)
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (ready_i),
      .start_i     (head_i.idx),
      .start_wrap_i(head_i.wrap),
      .valid_o     (pick_valid),
      .onehot_o    (pick),
      .ptr_o       (pick_ptr)
  );

  // ===========================================================================
  // Issue port cap
  // ===========================================================================

  hw_issue_cap #(
      .Pipes(LD_PIPES)
  ) u_cap (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .fill_i    (pipe_fill),
      .open_o    (pipe_open),
      .fill_all_o(fill_both)
  );

  // The half waits for a cycle in which the oldest pick can still go to pipe 1
  assign half_take    = half_req_i.valid && fill_both;
  assign half_ready_o = fill_both;

  // ===========================================================================
  // Pipe fill
  // ===========================================================================

  // Oldest pick to pipe 1 when a half takes pipe 0 or pipe 0 is closed
  always_comb begin
    pick_o   = pick[0];
    replay_d = '0;

    if (half_take || !pipe_open[0]) begin
      replay_d[0]        = half_take ? half_req_i : '0;
      replay_d[1].valid  = pick_valid[0];
      replay_d[1].lq_ptr = pick_ptr[0];
    end else begin
      replay_d[0].valid  = pick_valid[0];
      replay_d[0].lq_ptr = pick_ptr[0];
      if (fill_both) begin
        replay_d[1].valid  = pick_valid[1];
        replay_d[1].lq_ptr = pick_ptr[1];
        pick_o |= pick[1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      pipe_fill[p] = replay_d[p].valid;
    end
  end

  // Issue ready falls in the same cycle as the replay it makes room for
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q      <= '0;
      issue_ready_q <= '0;
    end else begin
      replay_q <= replay_d;
      for (int p = 0; p < LD_PIPES; p++) begin
        issue_ready_q[p] <= !replay_d[p].valid;
      end
    end
  end

  assign replay_o      = replay_q;
  assign issue_ready_o = issue_ready_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_KNOWN(a_ready_known, issue_ready_o)
  `HW_ASSERT_NEVER(a_ready_replay, |(issue_ready_o &{replay_o[1].valid, replay_o[0].valid}))
  `HW_ASSERT_NEVER(
      a_replay_same,
      replay_o[0].valid && replay_o[1].valid && (replay_o[0].lq_ptr == replay_o[1].lq_ptr))
  `HW_ASSERT_NEVER(a_fill_closed, |(pipe_fill & ~pipe_open))
  `HW_ASSERT_NEVER(a_replay_order, replay_d[1].valid && !replay_d[0].valid && pipe_open[0])
  `HW_ASSERT(
      a_oldest_offered,
      pick_valid[0] |-> replay_d[0].valid && !replay_d[0].half && (replay_d[0].lq_ptr == pick_ptr[0]) || replay_d[1].valid && (replay_d[1].lq_ptr == pick_ptr[0]))
  `HW_ASSERT(a_half_wait, !half_ready_o [* 2] |=> half_ready_o)

  // Issue port cap
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_assert_ready
    `HW_ASSERT(a_ready_open, !issue_ready_o[p] [* 3] |=> issue_ready_o[p])
  end

  // A ready load that is passed over loses its cycle to an older one
  for (genvar i = 0; i < LQ_DEPTH; i++) begin : g_assert_pick
    `HW_ASSERT(a_older_picked,
               ready_i[i] && !pick_o[i] |-> pick_valid[0] && (lq_age(
                   lq_entry_ptr(pick_ptr[0].idx, head_i), head_i
               ) < lq_age(
                   lq_entry_ptr(lq_idx_t'(i), head_i), head_i
               )))
  end

endmodule
