// =============================================================================
// hw_lsu_sq_pick.sv : Oldest two requests in a ring
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_sq_pick #(
    parameter  int unsigned Depth = 48,
    localparam int unsigned IdxW  = $clog2(Depth)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [Depth-1:0]            req_i,
    input  logic [ IdxW-1:0]            start_i,
    output logic [      1:0]            valid_o,
    output logic [      1:0][Depth-1:0] onehot_o
);

  localparam int unsigned RingW = 2 * Depth;

  logic [Depth-1:0]            from_start;
  logic [RingW-1:0]            ring;
  logic [RingW-1:0]            first;
  logic [RingW-1:0]            second;
  logic [      1:0][Depth-1:0] pick;

  // Ring order: start to the top, then the bottom up to start
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      from_start[i] = IdxW'(i) >= start_i;
    end
    ring = {req_i & ~from_start, req_i & from_start};
  end

  hw_find_first #(
      .Width(RingW)
  ) u_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (ring),
      .first_o(first)
  );

  hw_find_first #(
      .Width(RingW)
  ) u_second (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (ring & ~first),
      .first_o(second)
  );

  assign pick[0] = first[Depth-1:0] | first[RingW-1:Depth];
  assign pick[1] = second[Depth-1:0] | second[RingW-1:Depth];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      valid_o[k] = |pick[k];
    end
  end

  assign onehot_o = pick;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_ONEHOT0(a_first_onehot, pick[0])
  `HW_ASSERT_ONEHOT0(a_second_onehot, pick[1])
  `HW_ASSERT_NEVER(a_picks_overlap, |(pick[0] & pick[1]))
  `HW_ASSERT_NEVER(a_pick_unrequested, |((pick[0] | pick[1]) & ~req_i))
  `HW_ASSERT_NEVER(a_second_without_first, valid_o[1] && !valid_o[0])

endmodule
