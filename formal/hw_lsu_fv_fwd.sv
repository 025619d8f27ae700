// =============================================================================
// hw_lsu_fv_fwd.sv : Forwarding search proof harness, one load pipe
// =============================================================================

module hw_lsu_fv_fwd
  import hw_lsu_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input pred_mode_e                 mode_i,
    input fwd_req_t                   req_i,
    input ld_l2_t                     l2_i,
    input sq_ptr_t                    sq_head_i,
    input sq_view_t    [SQ_DEPTH-1:0] sq_view_i,
    input csb_result_t                csb_result_i,
    input logic                       parked_i
);

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  logic        l2_wait;
  fwd_result_t result;
  logic        dep_park;
  lq_idx_t     dep_park_idx;
  logic        false_wait;

  hw_lsu_fwd_pipe u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mode_i        (mode_i),
      .req_i         (req_i),
      .l2_i          (l2_i),
      .sq_head_i     (sq_head_i),
      .sq_view_i     (sq_view_i),
      .csb_result_i  (csb_result_i),
      .parked_i      (parked_i),
      .l2_wait_o     (l2_wait),
      .result_o      (result),
      .dep_park_o    (dep_park),
      .dep_park_idx_o(dep_park_idx),
      .false_wait_o  (false_wait)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset is held in the first cycle
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // A live load's SQ tail lies between the SQ head and tail (Dispatch)
  always_comb begin
    if (rst_ni && req_i.valid) begin
      assume (sq_age(req_i.sq_tail, sq_head_i) <= (SQ_IDX_W + 1)'(SQ_DEPTH));
    end
  end

  // Pointers name queue entries
  always_comb begin
    assume (32'(sq_head_i.idx) < SQ_DEPTH);
    assume (32'(req_i.sq_tail.idx) < SQ_DEPTH);
    assume (32'(req_i.dep_sq.idx) < SQ_DEPTH);
  end

  // L2 carries the load that was in L1 one cycle earlier
  logic                          l1_valid_q;
  byte_mask_t                    l1_mask_q;
  logic       [DW_IN_PAGE_W-1:0] l1_dw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
      l1_mask_q  <= '0;
      l1_dw_q    <= '0;
    end else begin
      l1_valid_q <= req_i.valid;
      l1_mask_q  <= req_i.mask;
      l1_dw_q    <= req_i.dw_idx;
    end
  end

  always_comb begin
    if (rst_ni && l2_i.valid) begin
      assume (l1_valid_q);
      assume (l2_i.mask == l1_mask_q);
      assume (l2_i.offset[PAGE_OFS_W-1:DWORD_OFS_W] == l1_dw_q);
    end
  end

  // ===========================================================================
  // Reference search
  // ===========================================================================

  // Stores older than the load with a known address that overlaps the load
  // in the page offset, found at L1, then compared on the page at L2
  entry_vec_t known_l1;
  entry_vec_t known_l2_q;
  entry_vec_t known_l2;
  entry_vec_t known_l3_q;
  sq_ptr_t    head_l2_q;
  sq_ptr_t    head_l3_q;
  sq_ptr_t    tail_l2_q;
  sq_ptr_t    tail_l3_q;
  logic       search_l3_q;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      known_l1[i] = req_i.valid && sq_view_i[i].valid && sq_view_i[i].addr_valid
                    && !sq_view_i[i].split && (sq_view_i[i].dw_idx == req_i.dw_idx)
                    && |(sq_view_i[i].mask & req_i.mask)
                    && (sq_age(sq_entry_ptr(SQ_IDX_W'(i), sq_head_i), sq_head_i) < sq_age(req_i.sq_tail, sq_head_i));
      known_l2[i] = known_l2_q[i] && (sq_view_i[i].ppn == l2_i.ppn);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_l2_q  <= '0;
      known_l3_q  <= '0;
      head_l2_q   <= '0;
      head_l3_q   <= '0;
      tail_l2_q   <= '0;
      tail_l3_q   <= '0;
      search_l3_q <= 1'b0;
    end else begin
      known_l2_q  <= known_l1;
      known_l3_q  <= known_l2;
      head_l2_q   <= sq_head_i;
      head_l3_q   <= head_l2_q;
      tail_l2_q   <= req_i.sq_tail;
      tail_l3_q   <= tail_l2_q;
      search_l3_q <= l1_valid_q && l2_i.valid && l2_i.translated;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic sel_older;
  logic sel_youngest;

  assign sel_older = sq_age(result.sq_ptr, head_l3_q) < sq_age(tail_l3_q, head_l3_q);

  always_comb begin
    sel_youngest = 1'b1;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (known_l3_q[i]) begin
        sel_youngest &= sq_age(sq_entry_ptr(SQ_IDX_W'(i), head_l3_q), head_l3_q) <= sq_age(result.sq_ptr, head_l3_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // Property 1: a store named by the result is older than the load
      if (result.from_sq) begin
        assert (sel_older);
      end
      // Property 1: forwarded SQ data is the named store's data
      if ((result.kind == FWD_DATA) && result.from_sq) begin
        assert (result.data == sq_view_i[result.sq_ptr.idx].data);
        assert (sq_view_i[result.sq_ptr.idx].data_valid);
      end
      // Property 2: a known older overlapping store is never passed over
      if (search_l3_q && (known_l3_q != '0)) begin
        assert (result.kind != FWD_NONE);
        assert (!((result.kind == FWD_DATA) && !result.from_sq));
      end
      // Property 2: a forward takes the youngest of those stores
      if (search_l3_q && (result.kind == FWD_DATA)) begin
        assert (sel_youngest);
      end
    end
  end

endmodule
