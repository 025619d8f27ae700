// =============================================================================
// tb_sys_if.sv : clock and reset seen by the test sequences
// =============================================================================

interface tb_sys_if (
    input logic clk_i
);

  logic rst_ni;

endinterface
