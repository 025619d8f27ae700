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
    input lq_ptr_t                                        head_i,
    input logic       [       ST_PIPES-1:0][LQ_DEPTH-1:0] store_younger_i,
    input logic       [       LD_PIPES-1:0][LQ_DEPTH-1:0] exec_younger_i,
    input logic       [       LQ_DEPTH-1:0]               late_younger_i,
    input logic       [       LQ_DEPTH-1:0]               valid_i,
    input logic       [       LQ_DEPTH-1:0]               searched_i,
    input logic       [       LQ_DEPTH-1:0]               load_i,
    input logic       [       LQ_DEPTH-1:0]               split_i,
    input logic       [       LQ_DEPTH-1:0]               done_i,
    input logic       [       LQ_DEPTH-1:0]               mark_i,
    input logic       [       LQ_DEPTH-1:0]               retire_i,
    input logic       [LD_RETIRE_CNT_W-1:0]               retire_cnt_i,
    input logic       [       LQ_DEPTH-1:0]               rob_head_i,
    input dw_addr_t   [       LQ_DEPTH-1:0]               dw_i,
    input byte_mask_t [       LQ_DEPTH-1:0]               mask_i,
    input logic       [       LQ_DEPTH-1:0]               fwd_valid_i,
    input sq_ptr_t    [       LQ_DEPTH-1:0]               fwd_sq_i,
    input rob_id_t    [       LQ_DEPTH-1:0]               rob_id_i,
    input ssit_idx_t  [       LQ_DEPTH-1:0]               ssit_idx_i,

    // ROB
    input rob_id_t rob_head_id_i,
    input logic    flush_valid_i,
    input rob_id_t flush_rob_id_i,

    // Searches
    input sq_ptr_t                   sq_head_i,
    input st_search_t [ST_PIPES-1:0] st_search_i,
    input ld_l2_t     [LD_PIPES-1:0] l2_i,
    input logic       [LD_PIPES-1:0] l2_half_i,
    input logic                      inv_valid_i,
    input line_addr_t                inv_line_i,

    // Loads that will search the SQ again or take no data in this pass
    input logic        [LD_PIPES-1:0] l2_wait_i,
    input logic        [LQ_DEPTH-1:0] park_i,
    input ld_take_t    [LD_PIPES-1:0] l3_take_i,
    input fwd_result_t [LD_PIPES-1:0] l3_fwd_i,
    input ld_l4_t      [LD_PIPES-1:0] l4_i,
    input logic        [LD_PIPES-1:0] l4_pass_i,

    // Result taken for the late port
    input logic          late_i,
    input logic          late_split_i,
    input lq_idx_t       late_idx_i,
    input split_halves_t late_halves_i,

    // Results
    output logic       [LQ_DEPTH-1:0] inval_line_o,
    output logic       [LQ_DEPTH-1:0] inval_hit_o,
    output lq_squash_t                squash_o
);

  localparam logic Tso = (MemModel == MM_RVTSO);

  typedef logic [LQ_DEPTH-1:0] entry_vec_t;
  typedef logic [LQ_IDX_W:0] lq_age_t;
  typedef logic [SQ_IDX_W:0] sq_age_t;

  function automatic logic overlap(byte_mask_t a, byte_mask_t b);
    overlap = (a & b) != '0;
  endfunction

  dw_addr_t [LD_PIPES-1:0] l2_dw;
  lq_age_t  [LD_PIPES-1:0] l2_age;
  lq_age_t  [ST_PIPES-1:0] first_age;
  sq_age_t  [ST_PIPES-1:0] store_age;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      l2_dw[p]  = {l2_i[p].ppn, l2_i[p].offset[PAGE_OFS_W-1:DWORD_OFS_W]};
      l2_age[p] = lq_age(l2_i[p].lq_ptr, head_i);
    end
    for (int q = 0; q < ST_PIPES; q++) begin
      first_age[q] = lq_age(st_search_i[q].lq_tail, head_i);
      store_age[q] = sq_age(st_search_i[q].sq_ptr, sq_head_i);
    end
  end

  // ===========================================================================
  // Store violation search
  // ===========================================================================

  // Loads in L2 and L3 are kept apart from the LQ candidates until S3, where a
  // pass that took no data is dropped and the next-oldest candidate wins
  entry_vec_t [ST_PIPES-1:0]               violation;
  logic       [LD_PIPES-1:0][ST_PIPES-1:0] l2_hit;
  logic       [LD_PIPES-1:0][ST_PIPES-1:0] l3_hit;
  sq_age_t    [LQ_DEPTH-1:0]               fwd_age;
  logic       [LD_PIPES-1:0]               l3_valid_q;
  lq_ptr_t    [LD_PIPES-1:0]               l3_ptr_q;
  entry_vec_t [LD_PIPES-1:0]               l3_entry;
  entry_vec_t                              in_l3;
  sq_age_t    [LD_PIPES-1:0]               l4_fwd_age;
  entry_vec_t [ST_PIPES-1:0]               l4_fwd_newer;

  // A store that has left the SQ is older than every store still searching
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      fwd_age[i] = sq_age(fwd_sq_i[i], sq_head_i);
    end
  end

  // Loads in L3, which passed L2 in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_valid_q <= '0;
      l3_ptr_q   <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        l3_valid_q[p] <= l2_i[p].valid;
        l3_ptr_q[p]   <= l2_i[p].lq_ptr;
      end
    end
  end

  always_comb begin
    in_l3 = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      l3_entry[p] = '0;
      l3_entry[p][l3_ptr_q[p].idx] = l3_valid_q[p];
      in_l3 |= l3_entry[p];
    end
  end

  // A load in L4 writes its forward to the entry only at the end of the stage.
  // The pass is taken before the kill of this cycle, which only masks a load
  // that is killed anyway.
  always_comb begin
    l4_fwd_newer = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      l4_fwd_age[p] = sq_age(l4_i[p].fwd_sq, sq_head_i);
      for (int q = 0; q < ST_PIPES; q++) begin
        if (l4_pass_i[p] && l4_i[p].done && l4_i[p].fwd_valid
            && (l4_fwd_age[p] < sq_age_t'(SQ_DEPTH)) && (l4_fwd_age[p] >= store_age[q])) begin
          l4_fwd_newer[q][l4_i[p].lq_ptr.idx] = 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < ST_PIPES; q++) begin : g_store
    entry_vec_t entry_hit;

    // Loads that forwarded from this store or a younger one read the right data. LRs and
    // split loads run only at the ROB head, and loads that park for a replay will find the
    // address in their next search. A load younger than a store that is still searching
    // can neither retire nor be the ROB head, so the ROB ports stay out.
    always_comb begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        entry_hit[i] = st_search_i[q].valid && valid_i[i] && searched_i[i] && load_i[i]
                    && !split_i[i] && !park_i[i]
                    && store_younger_i[q][i]
                    && (dw_i[i] == st_search_i[q].dw_addr)
                    && overlap(mask_i[i], st_search_i[q].mask) &&
            !(fwd_valid_i[i] && (fwd_age[i] < sq_age_t'(SQ_DEPTH)) &&
              (fwd_age[i] >= store_age[q])) && !l4_fwd_newer[q][i];
      end
    end

    // Loads in L2 sampled the SQ before this address was written. Those that will
    // wait anyway are left to their next search.
    always_comb begin
      for (int p = 0; p < LD_PIPES; p++) begin
        l2_hit[p][q] = st_search_i[q].valid && l2_i[p].valid && l2_i[p].translated
                    && !l2_wait_i[p]
                    && (l2_age[p] >= first_age[q])
                    && (l2_dw[p] == st_search_i[q].dw_addr)
                    && overlap(l2_i[p].mask, st_search_i[q].mask);
        l3_hit[p][q] = (entry_hit & l3_entry[p]) != '0;
      end
    end

    assign violation[q] = entry_hit & ~in_l3;
  end

  // ===========================================================================
  // Invalidation search
  // ===========================================================================

  entry_vec_t inval_squash;
  entry_vec_t inval_line;

  // The squash compares take the line match alone. The entry decides between
  // drop and mark from its own state, except at the ROB head. The retire mask
  // is left out because it arrives late, and a retiring entry has written back,
  // so it can only set a mark, which its allocation clears.
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      inval_line[i] = inv_valid_i && valid_i[i] && searched_i[i]
                   && (dw_i[i][DW_ADDR_W-1:LINE_OFS_W-DWORD_OFS_W] == inv_line_i);
    end
  end

  assign inval_line_o = inval_line;
  assign inval_hit_o  = inval_line & ~rob_head_i;

  if (Tso) begin : g_tso
    // The oldest written-back load of the line is squashed at once. The ROB
    // head and retiring loads are left out by the pick.
    assign inval_squash = inval_line & done_i & load_i;

    logic unused_late;
    assign unused_late = ^{
      late_i, late_split_i, late_idx_i, late_halves_i, l2_half_i, exec_younger_i,
      late_younger_i
    };

    `HW_ASSERT_NEVER(a_mark_tso, mark_i != '0)

  end else begin : g_wmo
    // A marked load is squashed when an older load that overlaps its bytes
    // executes in L2 or writes a result on the late port. A split load half
    // in L2 is compared on its own doubleword and mask.
    entry_vec_t [LD_PIPES-1:0] exec_hit;
    entry_vec_t                late_hit;
    entry_vec_t                late_marked;
    dw_addr_t                  late_dw;
    byte_mask_t                late_mask;

    for (genvar p = 0; p < LD_PIPES; p++) begin : g_exec
      always_comb begin
        for (int i = 0; i < LQ_DEPTH; i++) begin
          exec_hit[p][i] = (l2_i[p].valid || l2_half_i[p]) && l2_i[p].translated
                        && valid_i[i] && mark_i[i] && done_i[i] && load_i[i]
                        && exec_younger_i[p][i]
                        && (dw_i[i] == l2_dw[p])
                        && overlap(mask_i[i], l2_i[p].mask);
        end
      end
    end

    // Miss data or an LR result, read from the entry of the late load. A split
    // load's entry holds its virtual address, so its result brings the
    // physical doubleword of each half, and the second half has its own compare.
    assign late_dw = late_split_i ? late_halves_i.dw[0] : dw_i[late_idx_i];
    assign late_mask = late_split_i ? late_halves_i.mask[0] : mask_i[late_idx_i];

    // The late result is compared only in the cycle it is taken, so marks set
    // in that cycle count too. A younger load marked then would otherwise keep
    // the old value while the ROB-head load takes the new one.
    assign late_marked = mark_i | inval_line;

    always_comb begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        late_hit[i] = late_i && valid_i[i] && late_marked[i] && done_i[i] && load_i[i]
                   && late_younger_i[i]
                   && (((dw_i[i] == late_dw) && overlap(mask_i[i], late_mask)) ||
            (late_split_i && (dw_i[i] == late_halves_i.dw[1]) &&
             overlap(mask_i[i], late_halves_i.mask[1])));
      end
    end

    // Every candidate is younger than a load that has not retired, so it is
    // neither retiring nor at the ROB head
    always_comb begin
      inval_squash = late_hit;
      for (int p = 0; p < LD_PIPES; p++) begin
        inval_squash |= exec_hit[p];
      end
    end

    `HW_ASSERT_NEVER(a_late_dead, late_i && !valid_i[late_idx_i])
    `HW_ASSERT_NEVER(a_late_unsearched, late_i && !late_split_i && !searched_i[late_idx_i])
    `HW_ASSERT_NEVER(a_mark_squash_head, |(inval_squash & (retire_i | rob_head_i)))

    // The halves of a split result are the two doublewords of one crossing access
    `HW_ASSERT(a_late_halves_adjacent,
               late_split_i
               |-> (late_halves_i.dw[1][DW_IN_PAGE_W-1:0]
                    == late_halves_i.dw[0][DW_IN_PAGE_W-1:0] + DW_IN_PAGE_W'(1))
                   && late_halves_i.mask[0][7] && late_halves_i.mask[1][0])
    `HW_ASSERT(a_late_halves_one_page,
               late_split_i && !(&late_halves_i.dw[0][DW_IN_PAGE_W-1:0])
               |-> (late_halves_i.dw[1][DW_ADDR_W-1:DW_IN_PAGE_W]
                    == late_halves_i.dw[0][DW_ADDR_W-1:DW_IN_PAGE_W]))
    `HW_COVER(c_late_split_squash, late_split_i && (late_hit != '0))
  end

  // ===========================================================================
  // S2: oldest LQ candidate and the pipe candidates
  // ===========================================================================

  // Candidate 0 comes from the LQ, then one per pipe for its L2 load and one per
  // pipe for its L3 load
  localparam int unsigned NumCandidates = 1 + 2 * LD_PIPES;

  typedef struct packed {
    logic      valid;
    lq_idx_t   idx;
    logic      violation;
    ssit_idx_t store_idx;
  } cand_t;

  typedef struct packed {
    logic       valid;
    rob_id_t    rob_id;
    logic       violation;
    ssp_train_t train;
  } cand_out_t;

  entry_vec_t                                        candidate;
  entry_vec_t                                        any_violation;
  entry_vec_t                                        pick_req;
  logic       [              0:0]                    pick_valid;
  entry_vec_t [              0:0]                    pick;
  lq_ptr_t    [              0:0]                    pick_ptr;
  logic                                              lq_pick_valid;
  entry_vec_t                                        lq_pick;
  lq_ptr_t                                           lq_pick_ptr;
  logic       [     ST_PIPES-1:0]                    store_hit;
  logic                                              second_younger;
  cand_t      [NumCandidates-1:0]                    cand;
  lq_age_t    [NumCandidates-1:0]                    cand_age;
  cand_out_t  [NumCandidates-1:0]                    cand_d;
  cand_out_t  [NumCandidates-1:0]                    cand_q;
  logic       [NumCandidates-1:0][NumCandidates-1:0] older_d;
  logic       [NumCandidates-1:0][NumCandidates-1:0] older_q;
  lq_idx_t    [NumCandidates-1:0]                    cand_idx_q;
  logic       [NumCandidates-1:0][     ST_PIPES-1:0] cand_hit_d;
  logic       [NumCandidates-1:0][     ST_PIPES-1:0] cand_hit_q;
  sq_age_t    [     ST_PIPES-1:0]                    store_age_q;
  sq_ptr_t                                           sq_head_q;
  cand_out_t                                         lq_cand;
  logic       [NumCandidates-1:0]                    lq_older;
  logic       [NumCandidates-1:0]                    lq_newer;

  // Training uses the younger store when both pipes hit the load
  function automatic ssit_idx_t train_store(logic [ST_PIPES-1:0] hit);
    train_store = (hit[1] && (!hit[0] || second_younger)) ? st_search_i[1].ssit_idx :
                                                           st_search_i[0].ssit_idx;
  endfunction

  always_comb begin
    any_violation = '0;
    for (int q = 0; q < ST_PIPES; q++) begin
      any_violation |= violation[q];
    end
    candidate = any_violation | inval_squash;
  end

  // The RVTSO invalidation squash leaves out the ROB head and retiring loads.
  // They are the oldest entries, so a drop in S3 would hide the next-oldest
  // candidate. Only the four oldest entries can be either, so each of them is
  // carried to S3 as a window slot beside the 64-entry pick. S2 leaves out
  // the ROB head, and S3 drops the slots that the retire count of S2 freed.
  // The count is taken from a flop, which keeps the ROB's late retire count
  // off the pick and the age compares.
  if (Tso) begin : g_window
    entry_vec_t [    LD_RETIRE_W-1:0]                    oldest;
    entry_vec_t                                          in_window;
    logic       [    LD_RETIRE_W-1:0]                    slot_req;
    logic       [    LD_RETIRE_W-1:0][     ST_PIPES-1:0] slot_hit;
    cand_out_t  [    LD_RETIRE_W-1:0]                    slot_d;
    cand_out_t  [    LD_RETIRE_W-1:0]                    slot_q;
    logic       [    LD_RETIRE_W-1:0][NumCandidates-1:0] slot_older_d;
    logic       [    LD_RETIRE_W-1:0][NumCandidates-1:0] slot_older_q;
    logic       [    LD_RETIRE_W-1:0][NumCandidates-1:0] slot_newer_d;
    logic       [    LD_RETIRE_W-1:0][NumCandidates-1:0] slot_newer_q;
    logic       [LD_RETIRE_CNT_W-1:0]                    retire_cnt_q;
    logic       [    LD_RETIRE_W-1:0]                    slot_live;
    logic       [    LD_RETIRE_W-1:0]                    slot_first;
    logic       [    LD_RETIRE_W-1:0]                    slot_dropped;

    // S2 slots
    always_comb begin
      in_window = '0;
      for (int k = 0; k < LD_RETIRE_W; k++) begin
        oldest[k] = '0;
        oldest[k][lq_ptr_add(head_i, k).idx] = 1'b1;
        in_window |= oldest[k];
      end
    end

    always_comb begin
      for (int k = 0; k < LD_RETIRE_W; k++) begin
        for (int q = 0; q < ST_PIPES; q++) begin
          slot_hit[k][q] = (violation[q] & oldest[k]) != '0;
        end

        slot_req[k] = ((candidate & oldest[k]) != '0) && ((oldest[k] & rob_head_i) == '0);

        slot_d[k] = '0;
        slot_d[k].valid = slot_req[k];
        slot_d[k].violation = (any_violation & oldest[k]) != '0;
        slot_d[k].train.store_idx = train_store(slot_hit[k]);
        for (int i = 0; i < LQ_DEPTH; i++) begin
          if (oldest[k][i]) begin
            slot_d[k].rob_id |= rob_id_i[i];
            slot_d[k].train.load_idx |= ssit_idx_i[i];
          end
        end

        for (int d = 0; d < NumCandidates; d++) begin
          slot_older_d[k][d] = lq_age_t'(k) < cand_age[d];
          slot_newer_d[k][d] = cand_age[d] < lq_age_t'(k);
        end
      end
    end

    assign pick_req = candidate & ~in_window;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q       <= '0;
        slot_older_q <= '0;
        slot_newer_q <= '0;
        retire_cnt_q <= '0;
      end else begin
        slot_q       <= slot_d;
        slot_older_q <= slot_older_d;
        slot_newer_q <= slot_newer_d;
        retire_cnt_q <= retire_cnt_i;
      end
    end

    // S3 drops retired slots
    always_comb begin
      for (int k = 0; k < LD_RETIRE_W; k++) begin
        slot_live[k]    = slot_q[k].valid && (LD_RETIRE_CNT_W'(k) >= retire_cnt_q);
        slot_dropped[k] = slot_q[k].valid && !slot_live[k];
      end
    end

    hw_find_first #(
        .Width(LD_RETIRE_W)
    ) u_window_first (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .vec_i  (slot_live),
        .first_o(slot_first)
    );

    // Oldest live slot, else the 64-entry pick
    always_comb begin
      if (slot_live == '0) begin
        lq_cand  = cand_q[0];
        lq_older = older_q[0];
        for (int d = 0; d < NumCandidates; d++) begin
          lq_newer[d] = older_q[d][0];
        end
      end else begin
        lq_cand  = '0;
        lq_older = '0;
        lq_newer = '0;
        for (int k = 0; k < LD_RETIRE_W; k++) begin
          if (slot_first[k]) begin
            lq_cand |= slot_q[k];
            lq_older |= slot_older_q[k];
            lq_newer |= slot_newer_q[k];
          end
        end
      end
    end

    `HW_COVER(c_window_over_pick, (slot_req != '0) && lq_pick_valid)
    `HW_COVER(c_window_excluded, (slot_dropped != '0) && lq_cand.valid)
    `HW_COVER(c_window_all_retired, (slot_dropped != '0) && (slot_live == '0) && cand_q[0].valid)
  end else begin : g_no_window
    assign pick_req = candidate;
    assign lq_cand  = cand_q[0];
    assign lq_older = older_q[0];

    always_comb begin
      for (int d = 0; d < NumCandidates; d++) begin
        lq_newer[d] = older_q[d][0];
      end
    end

    logic unused_retire_cnt;
    assign unused_retire_cnt = ^retire_cnt_i;
  end

  hw_lsu_lq_pick #(
      .Depth(LQ_DEPTH),
      .Picks(1)
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (pick_req),
      .start_i     (head_i.idx),
      .start_wrap_i(head_i.wrap),
      .valid_o     (pick_valid),
      .onehot_o    (pick),
      .ptr_o       (pick_ptr)
  );

  assign lq_pick_valid  = pick_valid[0];
  assign lq_pick        = pick[0];
  assign lq_pick_ptr    = pick_ptr[0];

  assign second_younger = store_age[1] > store_age[0];

  always_comb begin
    for (int q = 0; q < ST_PIPES; q++) begin
      store_hit[q] = (violation[q] & lq_pick) != '0;
    end

    cand[0].valid     = lq_pick_valid;
    cand[0].idx       = lq_pick_ptr.idx;
    cand[0].violation = (any_violation & lq_pick) != '0;
    cand[0].store_idx = train_store(store_hit);
    cand_age[0]       = lq_age(lq_pick_ptr, head_i);
    cand_hit_d[0]     = store_hit;

    for (int p = 0; p < LD_PIPES; p++) begin
      cand[1+p].valid = l2_hit[p] != '0;
      cand[1+p].idx = l2_i[p].lq_ptr.idx;
      cand[1+p].violation = 1'b1;
      cand[1+p].store_idx = train_store(l2_hit[p]);
      cand_age[1+p] = l2_age[p];
      cand_hit_d[1+p] = l2_hit[p];

      cand[1+LD_PIPES+p].valid = l3_hit[p] != '0;
      cand[1+LD_PIPES+p].idx = l3_ptr_q[p].idx;
      cand[1+LD_PIPES+p].violation = 1'b1;
      cand[1+LD_PIPES+p].store_idx = train_store(l3_hit[p]);
      cand_age[1+LD_PIPES+p] = lq_age(l3_ptr_q[p], head_i);
      cand_hit_d[1+LD_PIPES+p] = l3_hit[p];
    end
  end

  // The LQ candidate is read one-hot, which avoids encoding the pick first
  always_comb begin
    cand_d[0]                 = '0;
    cand_d[0].valid           = cand[0].valid;
    cand_d[0].violation       = cand[0].violation;
    cand_d[0].train.store_idx = cand[0].store_idx;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (lq_pick[i]) begin
        cand_d[0].rob_id |= rob_id_i[i];
        cand_d[0].train.load_idx |= ssit_idx_i[i];
      end
    end

    for (int c = 1; c < NumCandidates; c++) begin
      cand_d[c].valid           = cand[c].valid;
      cand_d[c].violation       = cand[c].violation;
      cand_d[c].train.store_idx = cand[c].store_idx;
    end

    // The load in L3 was in L2 one cycle before, and its entry fields were read
    // then for its L2 candidate. Its entry cannot be reallocated in between,
    // because a flush blocks allocation in its own cycle and the next.
    for (int p = 0; p < LD_PIPES; p++) begin
      cand_d[1+p].rob_id                  = rob_id_i[cand[1+p].idx];
      cand_d[1+p].train.load_idx          = ssit_idx_i[cand[1+p].idx];
      cand_d[1+LD_PIPES+p].rob_id         = cand_q[1+p].rob_id;
      cand_d[1+LD_PIPES+p].train.load_idx = cand_q[1+p].train.load_idx;
    end
  end

  // Age order of every pair, so that S3 only masks and selects
  always_comb begin
    for (int c = 0; c < NumCandidates; c++) begin
      for (int d = 0; d < NumCandidates; d++) begin
        older_d[c][d] = cand_age[c] < cand_age[d];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q  <= '0;
      older_q <= '0;
    end else begin
      cand_q  <= cand_d;
      older_q <= older_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCandidates; c++) begin
      cand_idx_q[c] <= cand[c].idx;
    end
  end

  // Store ages stay measured from the S2 head, so a commit between S2 and S3
  // cannot reorder them against the forwarding store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_hit_q  <= '0;
      store_age_q <= '0;
      sq_head_q   <= '0;
    end else begin
      cand_hit_q  <= cand_hit_d;
      store_age_q <= store_age;
      sq_head_q   <= sq_head_i;
    end
  end

  // ===========================================================================
  // S3: drop passes without data and report the oldest
  // ===========================================================================

  // The L2 candidates are in L3 now and the L3 candidates in L4. A pass that
  // parks or waits for the ROB head took no data and searches again or runs at
  // the head. A candidate that a flush kills in this cycle needs no request.
  localparam int unsigned Outcomes = 1 << LD_PIPES;

  typedef logic [LD_PIPES-1:0] outcome_t;

  logic       [NumCandidates-1:0]                    cand_valid;
  rob_id_t    [NumCandidates-1:0]                    cand_rob_id;
  logic       [NumCandidates-1:0]                    took_data;
  outcome_t                                          l3_took;
  logic       [NumCandidates-1:0]                    pass_fwd;
  sq_ptr_t    [NumCandidates-1:0]                    pass_fwd_ptr;
  sq_age_t    [NumCandidates-1:0]                    pass_fwd_age;
  logic       [NumCandidates-1:0]                    violates;
  logic       [NumCandidates-1:0]                    ready;
  logic       [     Outcomes-1:0][NumCandidates-1:0] keep_by;
  logic       [     Outcomes-1:0][NumCandidates-1:0] win_by;
  lq_squash_t [     Outcomes-1:0]                    squash_by;
  cand_out_t  [NumCandidates-1:0]                    s3_cand;
  logic       [NumCandidates-1:0][NumCandidates-1:0] s3_older;

  // The LQ candidate is chosen among the window slots and the 64-entry pick
  always_comb begin
    s3_cand     = cand_q;
    s3_cand[0]  = lq_cand;
    s3_older    = older_q;
    s3_older[0] = lq_older;
    for (int d = 1; d < NumCandidates; d++) begin
      s3_older[d][0] = lq_newer[d];
    end
  end

  // The L1D response reaches an L2 candidate's flag only through the rsp term.
  // An L3 candidate takes its L4 pass before the flush kill of L4, because that
  // kill sits late on the path to the request and the flush compare below
  // drops the same load by its ROB id.
  always_comb begin
    took_data[0] = 1'b1;
    for (int p = 0; p < LD_PIPES; p++) begin
      took_data[1+p] = !l3_take_i[p].valid || l3_take_i[p].take
                       || (l3_take_i[p].take_rsp && l3_take_i[p].rsp);
      took_data[1+LD_PIPES+p] = l4_pass_i[p]
                                && (l4_i[p].done || (l4_i[p].wait_reason == WAIT_MISS));
    end
  end

  // Forward taken by the pass of each pipe candidate. The L3 term omits the
  // FWD_DATA check to stay off the SQ data mux, because an SQ wait also parks
  // the pass and clears took_data.
  always_comb begin
    pass_fwd[0]     = 1'b0;
    pass_fwd_ptr[0] = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      pass_fwd[1+p]              = l3_fwd_i[p].from_sq;
      pass_fwd_ptr[1+p]          = l3_fwd_i[p].sq_ptr;
      pass_fwd[1+LD_PIPES+p]     = l4_i[p].fwd_valid;
      pass_fwd_ptr[1+LD_PIPES+p] = l4_i[p].fwd_sq;
    end
  end

  // A pipe candidate that forwarded from a store no older than every store it
  // matched read the right bytes. This compare runs from the SQ select flops
  // in parallel with the L1D response and adds one gate to the keep term.
  always_comb begin
    violates[0] = 1'b1;
    for (int c = 0; c < NumCandidates; c++) begin
      pass_fwd_age[c] = sq_age(pass_fwd_ptr[c], sq_head_q);
    end
    for (int c = 1; c < NumCandidates; c++) begin
      violates[c] = 1'b0;
      for (int q = 0; q < ST_PIPES; q++) begin
        violates[c] |= cand_hit_q[c][q]
                    && !(pass_fwd[c] && (pass_fwd_age[c] < sq_age_t'(SQ_DEPTH))
                         && (pass_fwd_age[c] >= store_age_q[q]));
      end
    end
  end

  // S2 takes no flush, so that the ROB ports stay off the pick. The loads that
  // a flush kills are the youngest, so a killed S2 winner had no live candidate
  // older than it. S3 drops it on the flush of this cycle or of the one before.
  logic [NumCandidates-1:0] killed;

  hw_lsu_flush_kill #(
      .Stages  (NumCandidates),
      .KillPrev({NumCandidates{1'b1}})
  ) u_flush_kill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rob_head_id_i (rob_head_id_i),
      .flush_valid_i (flush_valid_i),
      .flush_rob_id_i(flush_rob_id_i),
      .rob_id_i      (cand_rob_id),
      .kill_o        (killed)
  );

  always_comb begin
    for (int c = 0; c < NumCandidates; c++) begin
      cand_valid[c]  = s3_cand[c].valid;
      cand_rob_id[c] = s3_cand[c].rob_id;
      ready[c]       = cand_valid[c] && violates[c] && !killed[c];
    end
  end

  // Request for each outcome of the L2 candidates' passes, bit p of the
  // outcome standing for the took-data flag of pipe p
  always_comb begin
    for (int o = 0; o < Outcomes; o++) begin
      keep_by[o]             = ready & took_data;
      keep_by[o][LD_PIPES:1] = ready[LD_PIPES:1] & outcome_t'(o);

      for (int c = 0; c < NumCandidates; c++) begin
        win_by[o][c] = keep_by[o][c];
        for (int d = 0; d < NumCandidates; d++) begin
          if ((d != c) && keep_by[o][d] && !s3_older[c][d]) begin
            win_by[o][c] = 1'b0;
          end
        end
      end

      squash_by[o]       = '0;
      squash_by[o].valid = keep_by[o] != '0;
      for (int c = 0; c < NumCandidates; c++) begin
        if (win_by[o][c]) begin
          squash_by[o].rob_id |= s3_cand[c].rob_id;
          squash_by[o].violation |= s3_cand[c].violation;
          squash_by[o].train |= s3_cand[c].train;
        end
      end
    end
  end

  assign l3_took = took_data[LD_PIPES:1];

  // Request for each pair of L1D responses. The response flag of an L3 pass
  // comes from the port late in the cycle, so it selects among requests that
  // already hold the rest of the took-data term.
  outcome_t   [Outcomes-1:0] took_by_rsp;
  lq_squash_t [Outcomes-1:0] squash_by_rsp;
  outcome_t                  l3_rsp;
  logic       [Outcomes-1:0] rsp_select;

  always_comb begin
    for (int r = 0; r < Outcomes; r++) begin
      took_by_rsp[r] = outcome_t'(r);
      for (int p = 0; p < LD_PIPES; p++) begin
        took_by_rsp[r][p] = !l3_take_i[p].valid || l3_take_i[p].take
                            || (l3_take_i[p].take_rsp && took_by_rsp[r][p]);
      end
      squash_by_rsp[r] = squash_by[took_by_rsp[r]];
    end

    for (int p = 0; p < LD_PIPES; p++) begin
      l3_rsp[p] = l3_take_i[p].rsp;
    end

    for (int r = 0; r < Outcomes; r++) begin
      rsp_select[r] = l3_rsp == outcome_t'(r);
    end
  end

  // Synthesis keeps this select as a module of its own (syn/config.mk). ABC
  // takes every input of a module as arriving at once, and inside the LQ it
  // had merged the response flags deep into the request logic.
  hw_onehot_mux #(
      .Entries(Outcomes),
      .Width  ($bits(lq_squash_t))
  ) u_rsp_select (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (squash_by_rsp),
      .select_i(rsp_select),
      .data_o  (squash_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic       [NumCandidates-1:0] keep;
  logic       [NumCandidates-1:0] win;
  entry_vec_t                     flush_hit;
  entry_vec_t                     eligible;
  entry_vec_t                     expect_pick;
  logic                           expect_valid_q;
  rob_id_t                        expect_rob_id_q;
  logic                           prev_flush_q;
  rob_id_t                        prev_flush_id_q;
  rob_id_t                        prev_head_id_q;
  logic                           squash_killed;

  // Keep and win of the outcome that the L1D responses selected
  assign keep = keep_by[l3_took];
  assign win  = win_by[l3_took];

  // Entries killed by the flush of this cycle, and the candidates that S2 may
  // report, which are neither retiring nor at the ROB head in S2
  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      flush_hit[i] = flush_valid_i && rob_killed(rob_id_i[i], flush_rob_id_i, rob_head_id_i);
      eligible[i]  = candidate[i] && !rob_head_i[i] && !retire_i[i];
    end
  end

  // Oldest eligible entry, which S3 must take as its LQ candidate
  always_comb begin
    expect_pick = '0;
    for (int a = LQ_DEPTH - 1; a >= 0; a--) begin
      if (eligible[lq_ptr_add(head_i, a).idx]) begin
        expect_pick = '0;
        expect_pick[lq_ptr_add(head_i, a).idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q  <= 1'b0;
      expect_rob_id_q <= '0;
    end else begin
      expect_valid_q  <= eligible != '0;
      expect_rob_id_q <= '0;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (expect_pick[i]) begin
          expect_rob_id_q <= rob_id_i[i];
        end
      end
    end
  end

  // Flush of the cycle before, kept apart from the one that S3 applies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_flush_q    <= 1'b0;
      prev_flush_id_q <= '0;
      prev_head_id_q  <= '0;
    end else begin
      prev_flush_q    <= flush_valid_i;
      prev_flush_id_q <= flush_rob_id_i;
      prev_head_id_q  <= rob_head_id_i;
    end
  end

  always_comb begin
    squash_killed = flush_valid_i && rob_killed(squash_o.rob_id, flush_rob_id_i, rob_head_id_i);
    if (prev_flush_q && rob_killed(squash_o.rob_id, prev_flush_id_q, prev_head_id_q)) begin
      squash_killed = 1'b1;
    end
  end
`endif

  `HW_ASSERT_KNOWN(a_squash_valid_known, squash_o.valid)
  `HW_ASSERT_NEVER(a_squash_dead, |(candidate & ~valid_i))
  `HW_ASSERT(a_squash_kind, squash_o.valid || !squash_o.violation)
  `HW_ASSERT_NEVER(a_violation_retiring, |(any_violation & (retire_i | rob_head_i)))

  // S3 takes the oldest S2 candidate that was neither retiring nor at the ROB
  // head. When the flush of S2 kills it, every other one is killed.
  `HW_ASSERT(a_pick_eligible, lq_cand.valid == expect_valid_q)
  `HW_ASSERT(a_pick_oldest, lq_cand.valid |-> (lq_cand.rob_id == expect_rob_id_q))
  `HW_ASSERT_NEVER(a_squash_rob_head, |(lq_pick & ~eligible))
  `HW_ASSERT(a_killed_pick_youngest, |(expect_pick & flush_hit) |-> ((eligible & ~flush_hit) == '0))

  // S3 drops the LQ candidate only for a flush, and never reports a load that
  // the flush of S2 or S3 kills
  `HW_ASSERT(a_lq_drop_killed, s3_cand[0].valid && !keep[0] |-> killed[0])
  `HW_ASSERT_NEVER(a_squash_live, squash_o.valid && squash_killed)
  `HW_ASSERT_NEVER(a_violation_parked, |(any_violation & park_i))
  `HW_ASSERT_NEVER(a_violation_in_l3, |(any_violation & in_l3))
  `HW_ASSERT_ONEHOT0(a_one_winner, win)
  `HW_ASSERT(a_winner_if_kept, (keep != '0) |-> (win != '0))

  // A pass in L2 is not yet recorded as searched, so only its pipe compare
  // needs the wait mask. Each pipe candidate meets its own pass one stage on.
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_assert_pipe
    `HW_ASSERT_NEVER(a_l2_searched, l2_i[p].valid && searched_i[l2_i[p].lq_ptr.idx])
    `HW_ASSERT(
        a_l3_candidate_pass,
        cand_q[1+p].valid && l3_take_i[p].valid |-> (l3_take_i[p].lq_ptr.idx == cand_idx_q[1+p]))
    `HW_ASSERT(a_l3_candidate_entry,
               cand[1+LD_PIPES+p].valid |-> (cand_q[1+p].rob_id == rob_id_i[l3_ptr_q[p].idx]))
    `HW_ASSERT(a_l4_candidate_pass,
               cand_q[1+LD_PIPES+p].valid && l4_pass_i[p]
               |-> (l4_i[p].lq_ptr.idx == cand_idx_q[1+LD_PIPES+p]))
  end

  `HW_COVER(c_candidate_dropped, (keep != '0) && (cand_valid != keep))
  `HW_COVER(c_killed_lq_candidate, s3_cand[0].valid && killed[0])
  `HW_COVER(c_killed_pick, |(lq_pick & flush_hit))
  `HW_COVER(c_forward_dropped, (cand_valid & took_data & ~violates) != '0)
  `HW_COVER(c_pipe_candidate_wins, (win[0] == 1'b0) && (win != '0))

endmodule
