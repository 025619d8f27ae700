// =============================================================================
// hw_lsu_lq_pick.sv : Oldest requests in the load queue ring
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_lq_pick #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Picks = 1,
    localparam int unsigned IdxW  = $clog2(Depth)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [Depth-1:0]            req_i,
    input  logic [ IdxW-1:0]            start_i,
    input  logic                        start_wrap_i,
    output logic [Picks-1:0]            valid_o,
    output logic [Picks-1:0][Depth-1:0] onehot_o,
    output logic [Picks-1:0][   IdxW:0] ptr_o
);

  typedef logic [Depth-1:0] vec_t;

  vec_t             from_start;
  vec_t [Picks-1:0] remaining;

  // Entries from the start index to the top are older than those below it
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      from_start[i] = IdxW'(i) >= start_i;
    end
  end

  assign remaining[0] = req_i;

  // Both halves are searched in parallel, and the upper one wins when it has a request
  for (genvar k = 0; k < Picks; k++) begin : g_pick
    vec_t upper;
    vec_t upper_first;
    vec_t lower_first;
    logic use_upper;

    assign upper     = remaining[k] & from_start;
    assign use_upper = upper != '0;

    hw_find_first #(
        .Width(Depth)
    ) u_upper_first (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .vec_i  (upper),
        .first_o(upper_first)
    );

    hw_find_first #(
        .Width(Depth)
    ) u_lower_first (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .vec_i  (remaining[k]),
        .first_o(lower_first)
    );

    assign onehot_o[k] = use_upper ? upper_first : lower_first;
    assign valid_o[k]  = remaining[k] != '0;

    // Pointer of the pick, whose wrap bit follows from the half it was found in
    always_comb begin
      ptr_o[k] = {use_upper ? start_wrap_i : !start_wrap_i, IdxW'(0)};
      for (int i = 0; i < Depth; i++) begin
        if (onehot_o[k][i]) begin
          ptr_o[k][IdxW-1:0] = ptr_o[k][IdxW-1:0] | IdxW'(i);
        end
      end
    end

    if (k + 1 < Picks) begin : g_next
      assign remaining[k+1] = remaining[k] & ~onehot_o[k];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar k = 0; k < Picks; k++) begin : g_assert
    `HW_ASSERT_ONEHOT0(a_pick_onehot, onehot_o[k])
    `HW_ASSERT_NEVER(a_pick_unrequested, |(onehot_o[k] & ~req_i))
    `HW_ASSERT(a_pick_valid, valid_o[k] == (onehot_o[k] != '0))
    `HW_ASSERT(a_pick_ptr, valid_o[k] |-> onehot_o[k][ptr_o[k][IdxW-1:0]])
  end

endmodule
