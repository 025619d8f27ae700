// =============================================================================
// tb_sq_model.svh : transaction-level store queue state
// =============================================================================

class tb_sq_entry;

  bit         valid;
  bit         wrap;
  bit         committed;
  tb_sq_op    op;
  bit         pred_valid;
  sq_ptr_t    pred_sq;

  // Address
  bit         addr_valid;
  bit         tlb_wait;
  bit         tlb_ready;
  longint     ready_cycle;
  bit         in_pipe;
  bit         split;
  bit         exc;
  exc_cause_e cause;
  vpn_t       page;
  page_ofs_t  offset;
  byte_mask_t mask;

  // Data and state
  bit         data_valid;
  xdata_t     data;
  longint     data_cycle;
  bit         searched;
  longint     searched_cycle;
  bit         completed;
  bit         head_done;
  bit         set_resolved;
  bit         departed;
  longint     left_cycle;
  longint     committed_cycle;
  bit         late_reported;

  function xdata_t view_data();
    return tb_place(data, offset[2:0]);
  endfunction

  // Data that a load can take. An SC or AMO operand is never shown as valid.
  function bit view_data_valid();
    return data_valid && op != null && op.kind == KIND_STORE;
  endfunction

endclass

class tb_sq_model;

  tb_sq_entry entry        [SQ_DEPTH];
  sq_ptr_t    head;
  sq_ptr_t    tail;

  // Flush of the previous cycle: oldest killed entry, applied to the tail
  bit         walk_pending;
  sq_ptr_t    walk_ptr;
  longint     walk_cycle;

  function new();
    for (int i = 0; i < SQ_DEPTH; i++) entry[i] = new();
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < SQ_DEPTH; i++) begin
      entry[i].valid      = 1'b0;
      entry[i].departed   = 1'b0;
      entry[i].op         = null;
      entry[i].left_cycle = -100;
    end
    head         = '0;
    tail         = '0;
    walk_pending = 1'b0;
    walk_cycle   = -100;
  endfunction

  // ===========================================================================
  // Queries
  // ===========================================================================

  function sq_ptr_t ptr_of(int idx);
    sq_ptr_t ptr;
    ptr.wrap = entry[idx].wrap;
    ptr.idx  = sq_idx_t'(idx);
    return ptr;
  endfunction

  function bit live(sq_ptr_t ptr);
    return entry[ptr.idx].valid && entry[ptr.idx].wrap == ptr.wrap;
  endfunction

  function int count();
    int n;
    n = 0;
    for (int i = 0; i < SQ_DEPTH; i++) n += int'(entry[i].valid);
    return n;
  endfunction

  function int free();
    return SQ_DEPTH - count();
  endfunction

  // Entries from the head in age order
  function void age_order(output int order[$]);
    order.delete();
    for (int k = 0; k < SQ_DEPTH; k++) begin
      sq_ptr_t ptr;
      ptr = tb_ptr_add(head, k);
      if (entry[ptr.idx].valid && entry[ptr.idx].wrap == ptr.wrap) order.push_back(int'(ptr.idx));
    end
  endfunction

  function int oldest_uncommitted();
    int order[$];
    age_order(order);
    foreach (order[k]) if (!entry[order[k]].committed) return order[k];
    return -1;
  endfunction

  function void committed_order(output int order[$]);
    int all[$];
    age_order(all);
    order.delete();
    foreach (all[k]) if (entry[all[k]].committed) order.push_back(all[k]);
  endfunction

  // Older than the bound, counted from the current head
  function bit older(sq_ptr_t ptr, sq_ptr_t bound);
    return tb_age(ptr, head) < tb_age(bound, head);
  endfunction

  // ===========================================================================
  // Set-resolved, registered from the state of this cycle
  // ===========================================================================

  function bit resolve_next(int idx);
    tb_sq_entry e;
    tb_sq_entry pred;
    e = entry[idx];
    if (!e.valid || !e.addr_valid || !e.data_valid) return 1'b0;
    if (!e.pred_valid) return 1'b1;
    pred = entry[e.pred_sq.idx];
    if (!pred.valid || pred.wrap != e.pred_sq.wrap) return 1'b1;
    if (!older(e.pred_sq, ptr_of(idx))) return 1'b1;
    return pred.set_resolved;
  endfunction

  // ===========================================================================
  // Expected view of one entry
  // ===========================================================================

  function sq_view_t view(int idx);
    tb_sq_entry e;
    sq_view_t   v;
    e              = entry[idx];
    v              = '0;
    v.valid        = e.valid;
    v.committed    = e.committed;
    v.addr_valid   = e.addr_valid;
    v.data_valid   = e.view_data_valid();
    v.set_resolved = e.set_resolved;
    v.split        = e.split;
    v.ppn          = e.page[PPN_W-1:0];
    v.dw_idx       = e.offset[PAGE_OFS_W-1:DWORD_OFS_W];
    v.mask         = e.mask;
    v.data         = e.view_data();
    return v;
  endfunction

endclass
