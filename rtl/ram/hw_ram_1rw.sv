// =============================================================================
// hw_ram_1rw.sv : Single-port RAM wrapper
// =============================================================================

`include "hw_assert.svh"

module hw_ram_1rw #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 6,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef HW_ASAP7_MACROS
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = (Depth == MacroDepth) && (Width <= MacroWidth);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // ===========================================================================
  // ASAP7 macro
  // ===========================================================================

`ifdef HW_ASAP7_MACROS
  if (UseMacro) begin : g_macro
    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_rdata;

    assign macro_wdata = MacroWidth'(wdata_i);

    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );

    assign rdata_o = macro_rdata[Width-1:0];

    logic unused_macro_bits;
    assign unused_macro_bits = ^(macro_rdata >> Width);
  end

  // The flow refuses a memory of this size that is not a macro
  if (!UseMacro && (Depth * Width > FlopMaxBits)) begin : g_no_macro
    $error("hw_ram_1rw: no ASAP7 macro for %0d x %0d", Depth, Width);
  end
`endif

  // ===========================================================================
  // Behavioral model
  // ===========================================================================

  if (!UseMacro) begin : g_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Read data is used only in the cycle after a read, because the macro
    // drives unknown data after an idle cycle
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

`ifdef SYNTHESIS
    assign rdata_o = rdata_q;
`else
    // Simulation drives unknown data after an idle or write cycle, as the macro does, so that
    // a use of stale read data is seen
    logic read_q;

    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
    end

    assign rdata_o = read_q ? rdata_q : 'x;
`endif
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The wrapper has no reset, so these run from the first clock edge
  `HW_ASSERT(a_addr_range, !req_i || (32'(addr_i) < Depth), clk_i, 1'b1)
  `HW_ASSERT(a_access_known, (req_i !== 1'b1) || !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
