// =============================================================================
// hw_issue_cap.sv : Bound on consecutive closed issue port cycles
// =============================================================================

`include "hw_assert.svh"

module hw_issue_cap #(
    parameter int unsigned Pipes = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Pipes-1:0] fill_i,
    output logic [Pipes-1:0] open_o,
    output logic             fill_all_o
);

  typedef logic [1:0] low_run_t;

  // Longest run of closed cycles
  localparam low_run_t LowRunMax = 2'd3;

  low_run_t [Pipes-1:0] low_run_d;
  low_run_t [Pipes-1:0] low_run_q;
  logic     [Pipes-1:0] last;

  // A pipe whose port has been closed for three cycles takes no replay. Every
  // pipe is filled only if that leaves one of them open in the next cycle.
  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      open_o[p]    = low_run_q[p] != LowRunMax;
      last[p]      = low_run_q[p] == LowRunMax - low_run_t'(1);
      low_run_d[p] = fill_i[p] ? low_run_q[p] + low_run_t'(1) : '0;
    end
  end

  assign fill_all_o = &open_o && !(&last);

  // The run starts at one because the ports are closed in the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_run_q <= {Pipes{low_run_t'(1)}};
    end else begin
      low_run_q <= low_run_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_NEVER(a_pipes_closed, !(|open_o))

endmodule
