// =============================================================================
// hw_lsu_fwd_pipe.sv : Store queue search for one load pipe
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_fwd_pipe
  import hw_lsu_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input pred_mode_e mode_i,

    // L1 request and L2 physical page
    input fwd_req_t req_i,
    input ld_l2_t   l2_i,

    // Store queue and CSB
    input sq_ptr_t                    sq_head_i,
    input sq_view_t    [SQ_DEPTH-1:0] sq_view_i,
    input csb_result_t                csb_result_i,

    // Dependence-wait record of the load in L2
    input logic parked_i,

    // L2 wait decision and L3 outcome
    output logic        l2_wait_o,
    output fwd_result_t result_o,

    // Dependence-wait park in L3 and false wait in L4
    output logic    dep_park_o,
    output lq_idx_t dep_park_idx_o,
    output logic    false_wait_o
);

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  // Entry numbers, read through a one-hot mux to encode a select
  sq_idx_t [SQ_DEPTH-1:0] entry_idx;

  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_entry_idx
    assign entry_idx[i] = SQ_IDX_W'(i);
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Byte, halfword, word or doubleword at its natural alignment
  function automatic logic naturally_aligned(byte_mask_t mask);
    naturally_aligned = mask inside {8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80,
                                     8'h03, 8'h0c, 8'h30, 8'hc0, 8'h0f, 8'hf0, 8'hff};
  endfunction

  // ===========================================================================
  // L1: page offset compare and age mask
  // ===========================================================================

  // Entries older than the load run from the head up to its recorded tail. The range is
  // split at the tail index, so the youngest lies below the tail index when any does.
  entry_vec_t from_head;
  entry_vec_t below_tail;
  entry_vec_t older;
  entry_vec_t offset_match;
  entry_vec_t offset_hit;
  entry_vec_t unknown;
  entry_vec_t split;
  entry_vec_t split_low;
  entry_vec_t split_low_first;
  entry_vec_t split_first;
  entry_vec_t split_sel;
  logic       split_use_low;
  sq_ptr_t    split_ptr;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      from_head[i]  = SQ_IDX_W'(i) >= sq_head_i.idx;
      below_tail[i] = SQ_IDX_W'(i) < req_i.sq_tail.idx;
    end

    if (sq_head_i.idx < req_i.sq_tail.idx) begin
      older = from_head & below_tail;
    end else if (sq_head_i.idx > req_i.sq_tail.idx) begin
      older = from_head | below_tail;
    end else begin
      older = {SQ_DEPTH{sq_head_i.wrap != req_i.sq_tail.wrap}};
    end

    for (int i = 0; i < SQ_DEPTH; i++) begin
      offset_match[i] = (sq_view_i[i].dw_idx == req_i.dw_idx) && |(sq_view_i[i].mask & req_i.mask);
      offset_hit[i] = sq_view_i[i].valid && sq_view_i[i].addr_valid && !sq_view_i[i].split
                      && offset_match[i] && older[i];
      unknown[i] = sq_view_i[i].valid && !sq_view_i[i].addr_valid && older[i];
      split[i] = sq_view_i[i].valid && sq_view_i[i].split && older[i];
    end
  end

  // Youngest older split store
  assign split_low = split & below_tail;
  assign split_use_low = |split_low;

  hw_find_first #(
      .Width  (SQ_DEPTH),
      .FromTop(1'b1)
  ) u_split_low_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (split_low),
      .first_o(split_low_first)
  );

  hw_find_first #(
      .Width  (SQ_DEPTH),
      .FromTop(1'b1)
  ) u_split_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (split),
      .first_o(split_first)
  );

  assign split_sel = split_use_low ? split_low_first : split_first;
  assign split_ptr.wrap = split_use_low ? req_i.sq_tail.wrap : !req_i.sq_tail.wrap;

  hw_onehot_mux #(
      .Entries(SQ_DEPTH),
      .Width  (SQ_IDX_W)
  ) u_split_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (entry_idx),
      .select_i(split_sel),
      .data_o  (split_ptr.idx)
  );

  // ===========================================================================
  // L2 registers
  // ===========================================================================

  logic       l2_valid_q;
  entry_vec_t hit_low_q;
  entry_vec_t hit_high_q;
  logic       unknown_q;
  logic       split_q;
  sq_ptr_t    split_ptr_q;
  sq_ptr_t    sq_tail_q;
  logic       dep_valid_q;
  sq_ptr_t    dep_sq_q;
  logic       dep_offset_q;
  byte_mask_t mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q   <= 1'b0;
      hit_low_q    <= '0;
      hit_high_q   <= '0;
      unknown_q    <= 1'b0;
      split_q      <= 1'b0;
      split_ptr_q  <= '0;
      sq_tail_q    <= '0;
      dep_valid_q  <= 1'b0;
      dep_sq_q     <= '0;
      dep_offset_q <= 1'b0;
      mask_q       <= '0;
    end else begin
      l2_valid_q   <= req_i.valid;
      hit_low_q    <= offset_hit & below_tail;
      hit_high_q   <= offset_hit & ~below_tail;
      unknown_q    <= |unknown;
      split_q      <= |split;
      split_ptr_q  <= split_ptr;
      sq_tail_q    <= req_i.sq_tail;
      dep_valid_q  <= req_i.dep_valid;
      dep_sq_q     <= req_i.dep_sq;
      dep_offset_q <= offset_match[req_i.dep_sq.idx];
      mask_q       <= req_i.mask;
    end
  end

  // ===========================================================================
  // L2: physical page compare and youngest older select
  // ===========================================================================

  logic                    l2_search;
  entry_vec_t              page_hit;
  entry_vec_t              cand_low;
  entry_vec_t              cand_high;
  entry_vec_t              low_first;
  entry_vec_t              high_first;
  logic                    use_low;
  entry_vec_t              sel;
  logic                    sq_hit;
  logic       [SQ_IDX_W:0] dep_age;
  logic       [SQ_IDX_W:0] tail_age;
  logic                    dep_wait;
  logic                    dep_held;
  logic                    dep_false;
  logic                    addr_wait;

  assign l2_search = l2_valid_q && l2_i.valid && l2_i.translated;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      page_hit[i] = sq_view_i[i].ppn == l2_i.ppn;
    end
  end

  assign cand_low = hit_low_q & page_hit;
  assign cand_high = hit_high_q & page_hit;
  assign use_low = |cand_low;

  hw_find_first #(
      .Width  (SQ_DEPTH),
      .FromTop(1'b1)
  ) u_low_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (cand_low),
      .first_o(low_first)
  );

  hw_find_first #(
      .Width  (SQ_DEPTH),
      .FromTop(1'b1)
  ) u_high_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (cand_high),
      .first_o(high_first)
  );

  assign sel = use_low ? low_first : high_first;
  assign sq_hit = use_low || |cand_high;

  // Predicted store still older, in the queue and not set-resolved
  assign dep_age = sq_age(dep_sq_q, sq_head_i);
  assign tail_age = sq_age(sq_tail_q, sq_head_i);
  assign dep_wait  = dep_valid_q && sq_view_i[dep_sq_q.idx].valid
                     && !sq_view_i[dep_sq_q.idx].set_resolved && (dep_age < tail_age);

  // A store that has left keeps its address in the entry until the entry is allocated again
  assign dep_held = !sq_view_i[dep_sq_q.idx].valid || (dep_age < tail_age);
  assign dep_false = dep_held && sq_view_i[dep_sq_q.idx].addr_valid
                     && !(dep_offset_q && page_hit[dep_sq_q.idx]);

  assign addr_wait = (mode_i == PRED_CONSERVATIVE) && unknown_q;

  // These waits outrank every SQ and CSB result in L3. A dependence taken
  // before a change to conservative mode can meet an address wait, and the
  // dependence wins.
  assign l2_wait_o = l2_search && (dep_wait || addr_wait || split_q);

  // ===========================================================================
  // L3 registers
  // ===========================================================================

  logic       l3_valid_q;
  logic       dep_wait_q;
  sq_ptr_t    dep_sq_l3_q;
  logic       addr_wait_q;
  logic       split_l3_q;
  sq_ptr_t    split_ptr_l3_q;
  logic       sq_hit_q;
  entry_vec_t sel_q;
  logic       sel_wrap_q;
  logic       aligned_q;
  byte_mask_t mask_l3_q;
  lq_idx_t    lq_idx_l3_q;
  logic       false_l3_q;
  logic       false_l4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_valid_q     <= 1'b0;
      dep_wait_q     <= 1'b0;
      dep_sq_l3_q    <= '0;
      addr_wait_q    <= 1'b0;
      split_l3_q     <= 1'b0;
      split_ptr_l3_q <= '0;
      sq_hit_q       <= 1'b0;
      sel_q          <= '0;
      sel_wrap_q     <= 1'b0;
      aligned_q      <= 1'b0;
      mask_l3_q      <= '0;
      lq_idx_l3_q    <= '0;
      false_l3_q     <= 1'b0;
      false_l4_q     <= 1'b0;
    end else begin
      l3_valid_q     <= l2_search;
      dep_wait_q     <= l2_search && dep_wait;
      dep_sq_l3_q    <= dep_sq_q;
      addr_wait_q    <= l2_search && addr_wait;
      split_l3_q     <= l2_search && split_q;
      split_ptr_l3_q <= split_ptr_q;
      sq_hit_q       <= l2_search && sq_hit;
      sel_q          <= l2_search ? sel : '0;
      sel_wrap_q     <= use_low ? sq_tail_q.wrap : !sq_tail_q.wrap;
      aligned_q      <= naturally_aligned(mask_q);
      mask_l3_q      <= mask_q;
      lq_idx_l3_q    <= l2_i.lq_ptr.idx;
      false_l3_q     <= l2_search && parked_i && dep_valid_q && !dep_wait && dep_false;
      false_l4_q     <= false_l3_q;
    end
  end

  // ===========================================================================
  // L3: data read and decision
  // ===========================================================================

  typedef struct packed {
    logic       data_valid;
    byte_mask_t mask;
    xdata_t     data;
  } fwd_source_t;

  // The selected entry may have left the queue since L1. Its contents stay for two cycles.
  fwd_source_t [SQ_DEPTH-1:0] source;
  fwd_source_t                sel_source;
  sq_ptr_t                    sel_ptr;
  logic                       contained;

  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_source
    assign source[i] = '{
            data_valid: sq_view_i[i].data_valid,
            mask: sq_view_i[i].mask,
            data: sq_view_i[i].data
        };
  end

  hw_onehot_mux #(
      .Entries(SQ_DEPTH),
      .Width  ($bits(fwd_source_t))
  ) u_sel_source (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (source),
      .select_i(sel_q),
      .data_o  (sel_source)
  );

  hw_onehot_mux #(
      .Entries(SQ_DEPTH),
      .Width  (SQ_IDX_W)
  ) u_sel_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (entry_idx),
      .select_i(sel_q),
      .data_o  (sel_ptr.idx)
  );

  assign sel_ptr.wrap = sel_wrap_q;
  assign contained    = aligned_q && ((mask_l3_q & ~sel_source.mask) == '0);

  always_comb begin
    result_o             = '0;
    result_o.kind        = FWD_NONE;
    result_o.wait_reason = WAIT_NONE;

    if (dep_wait_q) begin
      result_o.kind        = FWD_WAIT;
      result_o.wait_reason = WAIT_DEP;
      result_o.sq_ptr      = dep_sq_l3_q;
    end else if (addr_wait_q) begin
      result_o.kind        = FWD_WAIT;
      result_o.wait_reason = WAIT_ADDR;
    end else if (split_l3_q) begin
      result_o.kind        = FWD_WAIT;
      result_o.wait_reason = WAIT_SQ;
      result_o.sq_ptr      = split_ptr_l3_q;
    end else if (sq_hit_q) begin
      result_o.sq_ptr  = sel_ptr;
      result_o.from_sq = 1'b1;
      if (contained && sel_source.data_valid) begin
        result_o.kind = FWD_DATA;
        result_o.data = sel_source.data;
      end else begin
        result_o.kind        = FWD_WAIT;
        result_o.wait_reason = contained ? WAIT_DATA : WAIT_SQ;
      end
    end else if (l3_valid_q && csb_result_i.hit) begin
      result_o.csb_idx = csb_result_i.idx;
      if (csb_result_i.covers) begin
        result_o.kind = FWD_DATA;
        result_o.data = csb_result_i.data;
      end else begin
        result_o.kind        = FWD_WAIT;
        result_o.wait_reason = WAIT_CSB;
      end
    end
  end

  assign dep_park_o     = dep_wait_q;
  assign dep_park_idx_o = lq_idx_l3_q;
  assign false_wait_o   = false_l4_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  entry_vec_t                    older_q;
  sq_ptr_t                       head_l2_q;
  sq_ptr_t                       head_l3_q;
  sq_ptr_t                       sq_tail_l3_q;
  logic       [DW_IN_PAGE_W-1:0] dw_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q      <= '0;
      head_l2_q    <= '0;
      head_l3_q    <= '0;
      sq_tail_l3_q <= '0;
      dw_idx_q     <= '0;
    end else begin
      older_q      <= older;
      head_l2_q    <= sq_head_i;
      head_l3_q    <= head_l2_q;
      sq_tail_l3_q <= sq_tail_q;
      dw_idx_q     <= req_i.dw_idx;
    end
  end

  logic sel_older;
  logic l2_matches_l1;

  assign sel_older = sq_age(sel_ptr, head_l3_q) < sq_age(sq_tail_l3_q, head_l3_q);
  assign l2_matches_l1 = (l2_i.mask == mask_q)
                         && (l2_i.offset[PAGE_OFS_W-1:DWORD_OFS_W] == dw_idx_q);

  // Stores older than the load whose address is known at L1 and overlaps it,
  // recomputed from the view apart from the search
  entry_vec_t known_l1;
  entry_vec_t known_l2_q;
  entry_vec_t known_l3_q;
  logic       fwd_sq_data;
  logic       fwd_sq_older;
  logic       known_missed;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      known_l1[i] = req_i.valid && sq_view_i[i].valid && sq_view_i[i].addr_valid
                    && !sq_view_i[i].split && (sq_view_i[i].dw_idx == req_i.dw_idx)
                    && |(sq_view_i[i].mask & req_i.mask)
                    && (sq_age(sq_entry_ptr(SQ_IDX_W'(i), sq_head_i), sq_head_i)
                        < sq_age(req_i.sq_tail, sq_head_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_l2_q <= '0;
      known_l3_q <= '0;
    end else begin
      known_l2_q <= known_l1;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        known_l3_q[i] <= l2_search && known_l2_q[i] && (sq_view_i[i].ppn == l2_i.ppn);
      end
    end
  end

  assign fwd_sq_data = (result_o.kind == FWD_DATA) && result_o.from_sq;
  assign fwd_sq_older = sel_older && (result_o.data == sq_view_i[result_o.sq_ptr.idx].data);
  assign known_missed = (result_o.kind == FWD_NONE)
                        || ((result_o.kind == FWD_DATA) && !result_o.from_sq);

  `HW_ASSERT(a_fwd_from_older, fwd_sq_data |-> fwd_sq_older)
  `HW_ASSERT(a_known_store_seen, (known_l3_q != '0) |-> !known_missed)
  `HW_ASSERT_NEVER(a_hit_not_older, l2_valid_q && |((hit_low_q | hit_high_q) & ~older_q))
  `HW_ASSERT(a_sel_is_older, sq_hit_q |-> sel_older)
  `HW_ASSERT(a_l2_matches_l1, l2_search |-> l2_matches_l1)
`endif

  `HW_ASSERT_ONEHOT0(a_sel_onehot, sel_q)
  `HW_ASSERT_ONEHOT0(a_split_sel_onehot, split_sel)
  `HW_ASSERT_NEVER(a_hit_halves_overlap, |(hit_low_q & hit_high_q))
  `HW_ASSERT_NEVER(a_sel_without_hit, (sel_q != '0) && !sq_hit_q)
  `HW_ASSERT(a_hit_has_sel, sq_hit_q |-> (sel_q != '0))
  `HW_ASSERT(a_l2_wait_kept, l2_wait_o |=> (result_o.kind == FWD_WAIT))
  `HW_ASSERT_KNOWN(a_result_known, {result_o.kind, result_o.wait_reason})

endmodule
