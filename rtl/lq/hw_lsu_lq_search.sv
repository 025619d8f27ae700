// =============================================================================
// hw_lsu_lq_search.sv : Load queue violation and invalidation search
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_lq_search
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input lq_ptr_t                               head_i,
    input logic       [LQ_DEPTH-1:0][LQ_IDX_W:0] age_i,
    input logic       [LQ_DEPTH-1:0]             valid_i,
    input logic       [LQ_DEPTH-1:0]             searched_i,
    input logic       [LQ_DEPTH-1:0]             load_i,
    input logic       [LQ_DEPTH-1:0]             done_i,
    input logic       [LQ_DEPTH-1:0]             mark_i,
    input logic       [LQ_DEPTH-1:0]             leave_i,
    input logic       [LQ_DEPTH-1:0]             rob_head_i,
    input dw_addr_t   [LQ_DEPTH-1:0]             dw_i,
    input byte_mask_t [LQ_DEPTH-1:0]             mask_i,
    input logic       [LQ_DEPTH-1:0]             fwd_valid_i,
    input sq_ptr_t    [LQ_DEPTH-1:0]             fwd_sq_i,
    input rob_id_t    [LQ_DEPTH-1:0]             rob_id_i,
    input ssit_idx_t  [LQ_DEPTH-1:0]             ssit_idx_i,

    // Searches
    input sq_ptr_t                   sq_head_i,
    input st_search_t [ST_PIPES-1:0] st_search_i,
    input ld_l2_t     [LD_PIPES-1:0] l2_i,
    input logic                      inv_valid_i,
    input line_addr_t                inv_line_i,

    // Loads that will search the SQ again
    input logic [LD_PIPES-1:0] l2_wait_i,
    input logic [LQ_DEPTH-1:0] park_i,

    // Result taken for the late port
    input logic    late_i,
    input lq_idx_t late_idx_i,

    // Results
    output logic       [LQ_DEPTH-1:0] inval_hit_o,
    output lq_squash_t                squash_o
);

  localparam logic TSO = (MemModel == MM_RVTSO);

  typedef logic [LQ_DEPTH-1:0] entry_vec_t;
  typedef logic [LQ_IDX_W:0] lq_age_t;
  typedef logic [SQ_IDX_W:0] sq_age_t;

  function automatic logic overlap(byte_mask_t a, byte_mask_t b);
    overlap = (a & b) != '0;
  endfunction

  dw_addr_t [LD_PIPES-1:0] l2_dw;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      l2_dw[p] = {l2_i[p].ppn, l2_i[p].offset[PAGE_OFS_W-1:DWORD_OFS_W]};
    end
  end

  // ===========================================================================
  // Store violation search
  // ===========================================================================

  entry_vec_t [ST_PIPES-1:0] violation;
  sq_age_t    [LQ_DEPTH-1:0] fwd_age;

  // A store that has left the SQ is older than every store still searching
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      fwd_age[i] = sq_age(fwd_sq_i[i], sq_head_i);
    end
  end

  for (genvar q = 0; q < ST_PIPES; q++) begin : g_store
    lq_age_t    first_age;
    sq_age_t    store_age;
    entry_vec_t entry_hit;
    entry_vec_t pipe_hit;

    assign first_age = lq_age(st_search_i[q].lq_tail, head_i);
    assign store_age = sq_age(st_search_i[q].sq_ptr, sq_head_i);

    // Loads that forwarded from this store or a younger one read the right data, and
    // loads that park for a replay will find the address in their next search
    always_comb begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        entry_hit[i] = valid_i[i] && searched_i[i] && !park_i[i]
                    && (age_i[i] >= first_age)
                    && (dw_i[i] == st_search_i[q].dw_addr)
                    && overlap(mask_i[i], st_search_i[q].mask) &&
            !(fwd_valid_i[i] && (fwd_age[i] < sq_age_t'(SQ_DEPTH)) && (fwd_age[i] >= store_age));
      end
    end

    // Loads in L2 sampled the SQ before this address was written. Those that will
    // wait anyway are left to their next search.
    always_comb begin
      pipe_hit = '0;
      for (int p = 0; p < LD_PIPES; p++) begin
        if (l2_i[p].valid && l2_i[p].translated && !l2_wait_i[p] && (lq_age(
                l2_i[p].lq_ptr, head_i
            ) >= first_age) && (l2_dw[p] == st_search_i[q].dw_addr) && overlap(
                l2_i[p].mask, st_search_i[q].mask
            )) begin
          pipe_hit[l2_i[p].lq_ptr.idx] = 1'b1;
        end
      end
    end

    assign violation[q] = st_search_i[q].valid ? (entry_hit | pipe_hit) & ~leave_i : '0;
  end

  // ===========================================================================
  // Invalidation search
  // ===========================================================================

  entry_vec_t inval_squash;

  // The entry decides between drop and mark from its own state
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      inval_hit_o[i] = inv_valid_i && valid_i[i] && searched_i[i] && !rob_head_i[i]
                    && !leave_i[i]
                    && (dw_i[i][DW_ADDR_W-1:LINE_OFS_W-DWORD_OFS_W] == inv_line_i);
    end
  end

  if (TSO) begin : g_tso
    // The oldest written-back load of the line is squashed at once
    assign inval_squash = inval_hit_o & done_i & load_i;

    logic unused_late;
    assign unused_late = ^{late_i, late_idx_i};

    `HW_ASSERT_NEVER(a_mark_tso, mark_i != '0)

  end else begin : g_wmo
    // A marked load is squashed when an older load that overlaps its bytes
    // executes in L2 or writes a result on the late port. Only the page offset
    // is compared, to save three full address CAMs. A false match squashes a
    // marked load without need, which is rare and safe.
    entry_vec_t [LD_PIPES-1:0] exec_hit;
    entry_vec_t                late_hit;
    lq_age_t                   late_age;

    for (genvar p = 0; p < LD_PIPES; p++) begin : g_exec
      lq_age_t exec_age;

      assign exec_age = lq_age(l2_i[p].lq_ptr, head_i);

      always_comb begin
        for (int i = 0; i < LQ_DEPTH; i++) begin
          exec_hit[p][i] = l2_i[p].valid && l2_i[p].translated
                        && valid_i[i] && mark_i[i] && done_i[i] && load_i[i]
                        && (age_i[i] > exec_age)
                        && (dw_i[i][DW_IN_PAGE_W-1:0] == l2_dw[p][DW_IN_PAGE_W-1:0])
                        && overlap(mask_i[i], l2_i[p].mask);
        end
      end
    end

    // Miss data or an LR result, read from the entry of the late load
    assign late_age = age_i[late_idx_i];

    always_comb begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        late_hit[i] = late_i && valid_i[i] && mark_i[i] && done_i[i] && load_i[i]
                   && (age_i[i] > late_age)
                   && (dw_i[i][DW_IN_PAGE_W-1:0] == dw_i[late_idx_i][DW_IN_PAGE_W-1:0])
                   && overlap(mask_i[i], mask_i[late_idx_i]);
      end
    end

    always_comb begin
      inval_squash = late_hit;
      for (int p = 0; p < LD_PIPES; p++) begin
        inval_squash |= exec_hit[p];
      end
      inval_squash &= ~leave_i;
    end

    `HW_ASSERT_NEVER(a_late_dead, late_i && !valid_i[late_idx_i])
    `HW_ASSERT_NEVER(a_late_unsearched, late_i && !searched_i[late_idx_i])
  end

  // ===========================================================================
  // Oldest squash
  // ===========================================================================

  entry_vec_t                candidate;
  entry_vec_t                any_violation;
  logic       [         0:0] pick_valid;
  entry_vec_t [         0:0] pick;
  lq_ptr_t    [         0:0] pick_ptr;
  logic                      unused_ptr;
  logic       [ST_PIPES-1:0] store_hit;
  logic                      second_store;
  lq_squash_t                squash_d;
  lq_squash_t                squash_q;

  always_comb begin
    any_violation = '0;
    for (int q = 0; q < ST_PIPES; q++) begin
      any_violation |= violation[q];
    end
    candidate = any_violation | inval_squash;
  end

  hw_lsu_lq_pick #(
      .Depth(LQ_DEPTH),
      .Picks(1)
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (candidate),
      .start_i     (head_i.idx),
      .start_wrap_i(head_i.wrap),
      .valid_o     (pick_valid),
      .onehot_o    (pick),
      .ptr_o       (pick_ptr)
  );

  assign unused_ptr = ^pick_ptr;

  // Train with the younger store when both pipes hit the chosen load
  always_comb begin
    for (int q = 0; q < ST_PIPES; q++) begin
      store_hit[q] = (violation[q] & pick[0]) != '0;
    end
    second_store = store_hit[1] && (!store_hit[0] || (sq_age(st_search_i[1].sq_ptr, sq_head_i) >
                                                      sq_age(st_search_i[0].sq_ptr, sq_head_i)));
  end

  // One-hot read of the chosen entry, which avoids encoding the pick first
  always_comb begin
    squash_d                 = '0;
    squash_d.valid           = pick_valid[0];
    squash_d.violation       = (any_violation & pick[0]) != '0;
    squash_d.train.store_idx = second_store ? st_search_i[1].ssit_idx : st_search_i[0].ssit_idx;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (pick[0][i]) begin
        squash_d.rob_id |= rob_id_i[i];
        squash_d.train.load_idx |= ssit_idx_i[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_q <= '0;
    end else begin
      squash_q <= squash_d;
    end
  end

  assign squash_o = squash_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_KNOWN(a_squash_valid_known, squash_o.valid)
  `HW_ASSERT_NEVER(a_squash_dead, |(candidate & ~valid_i))
  `HW_ASSERT_NEVER(a_squash_rob_head, |(inval_squash & rob_head_i))
  `HW_ASSERT(a_squash_kind, squash_o.valid || !squash_o.violation)
  `HW_ASSERT_NEVER(a_violation_parked, |(any_violation & park_i))

  // A pass in L2 is not yet recorded as searched, so only its pipe compare
  // needs the wait mask
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_assert_l2
    `HW_ASSERT_NEVER(a_l2_searched, l2_i[p].valid && searched_i[l2_i[p].lq_ptr.idx])
  end

endmodule
