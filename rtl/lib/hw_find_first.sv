// =============================================================================
// hw_find_first.sv : First set bit of a vector, one-hot
// =============================================================================

`include "hw_assert.svh"

module hw_find_first #(
    parameter int unsigned Width   = 2,
    parameter bit          FromTop = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Width-1:0] vec_i,
    output logic [Width-1:0] first_o
);

  // A parallel prefix OR marks every bit behind a set one, so the depth grows with log2 of
  // Width where a ripple search would grow with Width itself.
  logic [Width-1:0] seen;

  if (FromTop) begin : g_from_top
    always_comb begin
      seen = vec_i;
      for (int step = 1; step < Width; step = step * 2) begin
        seen = seen | (seen >> step);
      end
    end

    assign first_o = vec_i & ~(seen >> 1);
  end else begin : g_from_bottom
    always_comb begin
      seen = vec_i;
      for (int step = 1; step < Width; step = step * 2) begin
        seen = seen | (seen << step);
      end
    end

    assign first_o = vec_i & ~(seen << 1);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_ONEHOT0(a_first_onehot, first_o)
  `HW_ASSERT_NEVER(a_first_unset, |(first_o & ~vec_i))
  `HW_ASSERT(a_first_found, (vec_i != '0) == (first_o != '0))

endmodule
