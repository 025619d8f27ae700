// =============================================================================
// hw_lsu_sq_split.sv : CSB inserts of a split store's halves
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_sq_split
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Split store at the SQ head
    input logic                         drain_split_i,
    input mem_size_e                    size_i,
    input logic      [ DWORD_OFS_W-1:0] byte_ofs_i,
    input logic      [DW_IN_PAGE_W-1:0] dw_idx_i,
    input xdata_t                       data_i,
    input xdata_t                       view_data_i,
    input logic      [CSB_INSERT_W-1:0] csb_accept_i,

    // Pages from the ordering unit
    input logic split_ppn_we_i,
    input ppn_t split_ppn_lo_i,
    input ppn_t split_ppn_hi_i,

    output csb_insert_t lo_o,
    output csb_insert_t hi_o,
    output logic        lo_done_o
);

  localparam int unsigned DwInLineW = LINE_OFS_W - DWORD_OFS_W;

  logic                          lo_done_q;
  logic                          lo_done_d;
  ppn_t                          ppn_lo_q;
  ppn_t                          ppn_hi_q;
  byte_mask_t                    access_bytes;
  logic       [            15:0] bytes;
  logic       [             6:0] hi_shift;
  xdata_t                        hi_data;
  logic       [DW_IN_PAGE_W-1:0] dw_hi;

  // ===========================================================================
  // Halves
  // ===========================================================================

  assign access_bytes = dword_mask(3'd0, size_i);
  assign bytes        = {8'h00, access_bytes} << byte_ofs_i;
  assign dw_hi        = dw_idx_i + DW_IN_PAGE_W'(1);

  // The second half holds the bytes that the shift into the first doubleword dropped
  assign hi_shift     = 7'd64 - {1'b0, byte_ofs_i, 3'b000};
  assign hi_data      = data_i >> hi_shift;

  always_comb begin
    lo_o.valid      = 1'b1;
    lo_o.line       = {ppn_lo_q, dw_idx_i[DW_IN_PAGE_W-1:DwInLineW]};
    lo_o.dw_in_line = dw_idx_i[DwInLineW-1:0];
    lo_o.mask       = bytes[7:0];
    lo_o.data       = view_data_i;

    hi_o.valid      = 1'b1;
    hi_o.line       = {ppn_hi_q, dw_hi[DW_IN_PAGE_W-1:DwInLineW]};
    hi_o.dw_in_line = dw_hi[DwInLineW-1:0];
    hi_o.mask       = bytes[15:8];
    hi_o.data       = hi_data;
  end

  // ===========================================================================
  // First half taken
  // ===========================================================================

  always_comb begin
    lo_done_d = 1'b0;
    if (drain_split_i) begin
      lo_done_d = !csb_accept_i[1] && (lo_done_q ? !csb_accept_i[0] : csb_accept_i[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_done_q <= 1'b0;
    end else begin
      lo_done_q <= lo_done_d;
    end
  end

  assign lo_done_o = lo_done_q;

  // Pages of the split store finished last at the ROB head
  always_ff @(posedge clk_i) begin
    if (split_ppn_we_i) begin
      ppn_lo_q <= split_ppn_lo_i;
      ppn_hi_q <= split_ppn_hi_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_NEVER(a_split_ppn_busy, split_ppn_we_i && drain_split_i)
  `HW_COVER(c_split_second_alone, drain_split_i && lo_done_q)

endmodule
