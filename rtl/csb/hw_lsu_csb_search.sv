// =============================================================================
// hw_lsu_csb_search.sv : CSB search slice of one load pipe
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_csb_search
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  csb_search1_t search1_i,
    input  ld_l2_t       search2_i,
    output csb_result_t  result_o,

    input logic       [CSB_DEPTH-1:0]                   entry_valid_i,
    input line_addr_t [CSB_DEPTH-1:0]                   entry_line_i,
    input logic       [CSB_DEPTH-1:0][  LINE_BYTES-1:0] entry_mask_i,
    input logic       [CSB_DEPTH-1:0][LINE_BYTES*8-1:0] entry_data_i,
    input logic       [CSB_DEPTH-1:0][   CSB_DEPTH-1:0] entry_older_i
);

  // verilog_format: off
  localparam int unsigned DwInLineW   = LINE_OFS_W - DWORD_OFS_W;
  localparam int unsigned LineInPageW = PAGE_OFS_W - LINE_OFS_W;
  localparam int unsigned DwBits      = 64;
  // verilog_format: on

  typedef logic [CSB_DEPTH-1:0] entry_vec_t;
  typedef logic [DwInLineW-1:0] dw_sel_t;

  // ===========================================================================
  // Stage 1: line within the page and byte overlap
  // ===========================================================================

  logic       [LineInPageW-1:0] search_line;
  dw_sel_t                      search_dw;
  entry_vec_t                   match1;

  assign search_line = search1_i.dw_idx[DW_IN_PAGE_W-1:DwInLineW];
  assign search_dw   = search1_i.dw_idx[DwInLineW-1:0];

  always_comb begin
    for (int i = 0; i < CSB_DEPTH; i++) begin
      match1[i] = search1_i.valid
               && entry_valid_i[i]
               && (entry_line_i[i][LineInPageW-1:0] == search_line)
               && |(entry_mask_i[i][8*search_dw+:8] & search1_i.mask);
    end
  end

  entry_vec_t match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q <= match1;
    end
  end

  // ===========================================================================
  // Stage 2: physical page and youngest overlapping entry
  // ===========================================================================

  entry_vec_t hit2;
  entry_vec_t younger_hit;
  entry_vec_t youngest;
  dw_sel_t    load_dw;
  logic       unused_lq_ptr;

  assign load_dw = search2_i.offset[LINE_OFS_W-1:DWORD_OFS_W];

  // The load's LQ pointer plays no part in the search
  assign unused_lq_ptr = ^search2_i.lq_ptr;

  // Entries freed since stage 1 stay in the match, because their contents are
  // kept through the reuse delay and their write may not be visible to this
  // load's L1D read.
  always_comb begin
    for (int i = 0; i < CSB_DEPTH; i++) begin
      hit2[i] = match_q[i]
             && search2_i.valid
             && search2_i.translated
             && (entry_line_i[i][LINE_ADDR_W-1:LineInPageW] == search2_i.ppn);
    end
  end

  always_comb begin
    for (int i = 0; i < CSB_DEPTH; i++) begin
      younger_hit[i] = 1'b0;
      for (int j = 0; j < CSB_DEPTH; j++) begin
        younger_hit[i] |= hit2[j] && entry_older_i[j][i];
      end
      youngest[i] = hit2[i] && !younger_hit[i];
    end
  end

  csb_idx_t                youngest_idx;
  logic       [DwBits-1:0] youngest_dw;
  byte_mask_t              youngest_mask;

  always_comb begin
    youngest_idx  = '0;
    youngest_dw   = '0;
    youngest_mask = '0;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      if (youngest[i]) begin
        youngest_idx |= csb_idx_t'(i);
        youngest_dw |= entry_data_i[i][DwBits*load_dw+:DwBits];
        youngest_mask |= entry_mask_i[i][8*load_dw+:8];
      end
    end
  end

  // ===========================================================================
  // Result, L3
  // ===========================================================================

  logic     hit_q;
  logic     covers_q;
  csb_idx_t idx_q;
  xdata_t   data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q    <= 1'b0;
      covers_q <= 1'b0;
      idx_q    <= '0;
    end else begin
      hit_q    <= |hit2;
      covers_q <= (search2_i.mask & ~youngest_mask) == '0;
      idx_q    <= youngest_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= youngest_dw;
  end

  assign result_o.hit    = hit_q;
  assign result_o.covers = covers_q;
  assign result_o.idx    = idx_q;
  assign result_o.data   = data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_ONEHOT0(a_youngest_onehot, youngest)
  `HW_ASSERT(a_youngest_found, |hit2 |-> |youngest)
  `HW_ASSERT_KNOWN(a_hit_known, result_o.hit)

endmodule
