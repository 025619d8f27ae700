// =============================================================================
// tb_sq_env.svh : stimulus, reference model and checks for the SQ unit
// =============================================================================

class tb_sq_env;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  mem_model_e   mem_model;
  tb_random     rng;
  pred_mode_e   mode;

  // Random traffic, all off for directed tests
  bit           auto_traffic;
  bit           auto_dispatch;
  bit           auto_flush;
  bit           auto_retire;
  bit           auto_reissue;
  int unsigned  disp_pct;
  int unsigned  load_pct;
  int unsigned  amo_permille;
  int unsigned  miss_pct;
  int unsigned  fault_permille;
  int unsigned  split_permille;
  int unsigned  misalign_pct;
  int unsigned  dep_pct;
  int unsigned  pred_pct;
  int unsigned  flush_permille;
  int unsigned  retire_pct;
  int unsigned  accept_pct;
  int unsigned  st_issue_pct;
  int unsigned  data_pct;
  int unsigned  ld_issue_pct;
  int unsigned  stall_permille;

  // ===========================================================================
  // State
  // ===========================================================================

  tb_sq_model   model;
  tb_sq_csb     csb;
  tb_sq_drive_t cur;
  bit           in_reset;
  longint       since_reset;
  int unsigned  low_run       [ST_PIPES];
  bit           ready_next;
  bit           trace;

  int unsigned  next_id;
  rob_id_t      next_rob_id;
  lq_ptr_t      lq_next;
  tb_sq_op      rob                  [       $];
  tb_sq_op      all_ops              [       $];
  tb_sq_op      disp_queue           [       $] [        $];
  tb_sq_op      issue_queue          [       $];
  tb_sq_op      data_queue           [       $];
  tb_sq_op      load_queue           [       $];
  bit           flush_request;
  rob_id_t      flush_request_id;
  int unsigned  reset_count;

  // Store pipe stages
  tb_sq_op      st_try               [ST_PIPES];
  tb_sq_op      st_s0                [ST_PIPES];
  tb_sq_op      st_s1                [ST_PIPES];
  tb_sq_op      st_s2                [ST_PIPES];
  tb_sq_op      st_s3                [ST_PIPES];

  // Load pipe stages
  tb_sq_pass    ld_l1                [LD_PIPES];
  tb_sq_pass    ld_l2                [LD_PIPES];
  tb_sq_pass    ld_l3                [LD_PIPES];
  bit           csb_hits             [LD_PIPES] [CSB_DEPTH];
  tb_sq_op      ld_request           [LD_PIPES];

  // DTLB walks in flight
  longint       walks                [       $];

  // Events seen in the last checked cycle
  int           leave_count;

  // Counts for coverage lines
  int unsigned  count_forward_sq;
  int unsigned  count_forward_csb;
  int unsigned  count_wait           [      16];
  int unsigned  count_none;
  int unsigned  count_flush;
  int unsigned  count_killed;
  int unsigned  count_drained;
  int unsigned  count_replays;
  int unsigned  count_same_cycle;
  int unsigned  count_left_in_search;

  function new(mem_model_e mem_model, int unsigned seed);
    tb_random csb_rng;
    this.mem_model = mem_model;
    rng            = new(seed, 1);
    csb_rng        = new(seed, 2);
    model          = new();
    csb            = new(mem_model, csb_rng);
    mode           = PRED_STORE_SET;
    auto_traffic   = 1'b0;
    auto_dispatch  = 1'b0;
    auto_flush     = 1'b0;
    auto_retire    = 1'b1;
    auto_reissue   = 1'b0;
    disp_pct       = 50;
    load_pct       = 50;
    amo_permille   = 10;
    miss_pct       = 10;
    fault_permille = 5;
    split_permille = 0;
    misalign_pct   = 10;
    dep_pct        = 15;
    pred_pct       = 20;
    flush_permille = 15;
    retire_pct     = 80;
    accept_pct     = 80;
    st_issue_pct   = 70;
    data_pct       = 60;
    ld_issue_pct   = 70;
    stall_permille = 5;
    next_id        = 0;
    next_rob_id    = rob_id_t'(rng.range(0, 511));
    lq_next        = '0;
    trace          = $test$plusargs("TRACE");
    reset_state();
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  function void reset_state();
    model.reset();
    csb.reset();
    cur         = '0;
    cur.mode    = mode;
    ready_next  = 1'b0;
    since_reset = 0;
    foreach (rob[k]) rob[k].lost = 1'b1;
    foreach (all_ops[k]) begin
      if (all_ops[k].is_store() && !all_ops[k].left && !all_ops[k].killed) all_ops[k].lost = 1'b1;
      all_ops[k].in_pipe = 1'b0;
    end
    rob.delete();
    disp_queue.delete();
    for (int k = 0; k < DISP_WIDTH; k++) alloc_group[k] = null;
    issue_queue.delete();
    data_queue.delete();
    load_queue.delete();
    walks.delete();
    flush_request = 1'b0;
    lq_next       = '0;
    for (int p = 0; p < ST_PIPES; p++) begin
      st_try[p] = null;
      st_s0[p]  = null;
      st_s1[p]  = null;
      st_s2[p]  = null;
      st_s3[p]  = null;
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      ld_l1[p]      = null;
      ld_l2[p]      = null;
      ld_l3[p]      = null;
      ld_request[p] = null;
    end
  endfunction

  // ===========================================================================
  // Operations
  // ===========================================================================

  // Address pool, small so that loads and stores meet
  int unsigned page_count = 4;
  int unsigned dw_count   = 6;

  function vpn_t page_vpn(int k);
    return vpn_t'(52'h4_0000 + 52'(k));
  endfunction

  function ppn_t page_ppn(int k);
    return ppn_t'(44'h31_0000 + 44'(k) * 44'h11);
  endfunction

  function logic [DW_IN_PAGE_W-1:0] pick_dw();
    logic [DW_IN_PAGE_W-1:0] pool[6] = '{9'h010, 9'h011, 9'h017, 9'h018, 9'h1f8, 9'h0a3};
    return pool[rng.range(0, dw_count-1)];
  endfunction

  function tb_sq_op make_op(tb_kind_e kind);
    tb_sq_op       op;
    int            page;
    int            bytes;
    logic    [2:0] ofs;
    op      = new();
    op.id   = next_id++;
    op.kind = kind;
    page    = rng.range(0, page_count - 1);
    op.vpn  = page_vpn(page);
    op.ppn  = page_ppn(page);
    case (rng.range(
        0, 9
    ))
      0, 1:    op.size = SIZE_B;
      2, 3:    op.size = SIZE_H;
      4, 5, 6: op.size = SIZE_W;
      default: op.size = SIZE_D;
    endcase
    if (kind == KIND_AMO) op.size = rng.chance(50) ? SIZE_W : SIZE_D;
    bytes = tb_bytes(op.size);
    ofs   = 3'(rng.range(0, 7 / bytes) * bytes);
    if (kind != KIND_AMO && rng.chance(misalign_pct) && bytes < 8) begin
      ofs = 3'(rng.range(0, 8 - bytes));
    end
    if (kind == KIND_STORE && rng.chance_permille(split_permille)) begin
      op.size = rng.chance(50) ? SIZE_D : SIZE_W;
      ofs     = 3'(rng.range(8 - tb_bytes(op.size) + 1, 7));
    end
    op.offset   = {pick_dw(), ofs};
    op.data     = rng.next();
    op.ssit_idx = ssit_idx_t'(rng.range(0, SSIT_DEPTH - 1));
    if (kind != KIND_LOAD) begin
      if (rng.chance(miss_pct)) op.misses = rng.chance(80) ? 1 : 2;
      if (kind == KIND_STORE && !op.split() && rng.chance_permille(fault_permille)) begin
        op.fault = 1'b1;
        op.cause = rng.chance(50) ? EXC_STORE_PAGE : EXC_STORE_ACCESS;
      end
    end
    return op;
  endfunction

  // Store at a chosen address, for directed tests
  function tb_sq_op make_store(ppn_t ppn, page_ofs_t offset, mem_size_e size, xdata_t data);
    tb_sq_op op;
    op        = new();
    op.id     = next_id++;
    op.kind   = KIND_STORE;
    op.ppn    = ppn;
    op.vpn    = vpn_t'(52'h7_0000) | vpn_t'(ppn[15:0]);
    op.offset = offset;
    op.size   = size;
    op.data   = data;
    return op;
  endfunction

  function tb_sq_op make_load(ppn_t ppn, page_ofs_t offset, mem_size_e size);
    tb_sq_op op;
    op      = make_store(ppn, offset, size, '0);
    op.kind = KIND_LOAD;
    return op;
  endfunction

  function tb_sq_op find_store(sq_ptr_t ptr);
    if (model.live(ptr)) return model.entry[ptr.idx].op;
    return null;
  endfunction

  // ===========================================================================
  // One clock edge
  // ===========================================================================

  // Called at every rising edge with the outputs of the cycle that ends
  function void step(tb_sq_sample_t s, bit rst_n, output tb_sq_drive_t next);
    if (!rst_n) begin
      if (!in_reset) begin
        reset_count++;
        in_reset = 1'b1;
      end else begin
        check_reset_outputs(s);
      end
      reset_state();
      next      = '0;
      next.mode = mode;
      cur       = next;
      tb_cycle++;
      return;
    end
    if (in_reset) begin
      in_reset    = 1'b0;
      since_reset = 0;
    end

    if (trace) begin
      tb_info($sformatf(
              "dut head %s tail %s count %0d free %0d hv %0b.%s | model head %s tail %s count %0d | flush %0b retire %0d",
              tb_ptr_str(
                  s.head
              ),
              tb_ptr_str(
                  s.tail
              ),
              s.count,
              s.free,
              s.head_view.valid,
              tb_ptr_str(
                  s.head_view.sq_ptr
              ),
              tb_ptr_str(
                  model.head
              ),
              tb_ptr_str(
                  model.tail
              ),
              model.count(),
              cur.flush_valid,
              cur.retire_cnt
              ));
      tb_info($sformatf(
              "  replay %0b.%s %0b.%s ready %b refill %0b s1 %0b.%s.m%0b %0b.%s.m%0b",
              s.replay[0].valid,
              tb_ptr_str(
                  s.replay[0].sq_ptr
              ),
              s.replay[1].valid,
              tb_ptr_str(
                  s.replay[1].sq_ptr
              ),
              s.issue_ready,
              cur.dtlb_refill,
              cur.s1[0].valid,
              tb_ptr_str(
                  cur.s1[0].sq_ptr
              ),
              cur.s1[0].tlb_miss,
              cur.s1[1].valid,
              tb_ptr_str(
                  cur.s1[1].sq_ptr
              ),
              cur.s1[1].tlb_miss
              ));
      if (model.oldest_uncommitted() >= 0) begin
        tb_sq_entry e;
        e = model.entry[model.oldest_uncommitted()];
        tb_info($sformatf(
                "  head %s rob head %0d a%0b d%0b e%0b s%0b w%0b hv rob %0d",
                e.op.describe(),
                cur.rob_head_id,
                e.addr_valid,
                e.data_valid,
                e.exc,
                e.split,
                e.tlb_wait,
                s.head_view.rob_id
                ));
      end
    end

    // Outputs of this cycle
    reconcile_atomic_leave(s);
    check_queue(s);
    check_issue_ready(s);
    take_s0(s);
    check_replays(s);
    check_completions(s);
    check_inserts(s);
    check_forwarding(s);
    check_progress();

    // Next state
    ready_next = !cur.flush_valid && model.free() - count_sq_alloc(cur) >= 4;
    advance(s);
    since_reset++;
    tb_cycle++;
    build_drive(next);
    cur = next;
  endfunction

  function int count_sq_alloc(tb_sq_drive_t d);
    int n;
    n = 0;
    for (int k = 0; k < DISP_WIDTH; k++) n += int'(d.alloc[k].sq_we);
    return n;
  endfunction

  // ===========================================================================
  // Reset outputs
  // ===========================================================================

  function void check_reset_outputs(tb_sq_sample_t s);
    if (s.issue_ready != '0) tb_error("store issue ready high in reset");
    for (int p = 0; p < ST_PIPES; p++) if (s.replay[p].valid) tb_error("SQ replay valid in reset");
    if (s.cmpl_valid != '0) tb_error("completion valid in reset");
    for (int k = 0; k < CSB_INSERT_W; k++) begin
      if (s.csb_insert[k].valid) tb_error("CSB insert in reset");
    end
    if (s.head_view.valid) tb_error("head view valid in reset");
    if (s.count != '0) tb_error($sformatf("SQ count %0d in reset", s.count));
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (s.view[i].valid) begin
        tb_error($sformatf("SQ entry %0d valid in reset", i));
        break;
      end
    end
  endfunction

  // ===========================================================================
  // Queue state, pointers and views
  // ===========================================================================

  // An SC or AMO leaves the SQ without a CSB insert, at a time of the SQ's
  // own choosing, so its departure is taken from the view
  function void reconcile_atomic_leave(tb_sq_sample_t s);
    int order[$];
    int idx;
    model.committed_order(order);
    if (order.size() == 0 || order[0] != int'(model.head.idx)) return;
    idx = order[0];
    if (model.entry[idx].op.kind != KIND_AMO) return;
    if (!s.view[idx].valid && s.head != model.head) begin
      depart(idx, tb_cycle - 1);
    end else if (tb_cycle - model.entry[idx].committed_cycle > 6
                 && !model.entry[idx].late_reported) begin
      model.entry[idx].late_reported = 1'b1;
      tb_error($sformatf("committed %s has not left the SQ", model.entry[idx].op.describe()));
    end
  endfunction

  function void depart(int idx, longint cycle);
    tb_sq_entry e;
    e            = model.entry[idx];
    e.valid      = 1'b0;
    e.departed   = 1'b1;
    e.left_cycle = cycle;
    e.op.left    = 1'b1;
    e.op.drains++;
    if (e.op.drains > 1) tb_error($sformatf("%s left the SQ twice", e.op.describe()));
    model.head = tb_ptr_add(model.head, 1);
    count_drained++;
  endfunction

  function void check_queue(tb_sq_sample_t s);
    bit walk_back;
    int first_uncommitted;
    walk_back = tb_cycle == model.walk_cycle;

    if (s.head != model.head) begin
      tb_error($sformatf("SQ head %s, expected %s", tb_ptr_str(s.head), tb_ptr_str(model.head)));
    end
    if (!walk_back) begin
      if (s.tail != model.tail) begin
        tb_error($sformatf("SQ tail %s, expected %s", tb_ptr_str(s.tail), tb_ptr_str(model.tail)));
      end
      if (int'(s.count) != model.count()) begin
        tb_error($sformatf("SQ count %0d, expected %0d", s.count, model.count()));
      end
      if (int'(s.free) != model.free()) begin
        tb_error($sformatf("SQ free %0d, expected %0d", s.free, model.free()));
      end
    end

    for (int i = 0; i < SQ_DEPTH; i++) check_view(i, s.view[i]);

    // The specification leaves open what the head view shows in a cycle in
    // which entries commit or once the ordering unit has marked the entry
    // done, so the view may also skip such entries or be empty
    first_uncommitted = model.oldest_uncommitted();
    if (!s.head_view.valid && (cur.retire_cnt != '0
        || (first_uncommitted >= 0 && model.entry[first_uncommitted].head_done))) begin
      first_uncommitted = -1;
    end else if (cur.retire_cnt != '0 && !head_view_matches(first_uncommitted, s.head_view)) begin
      int all  [$];
      int skip;
      model.age_order(all);
      skip              = int'(cur.retire_cnt);
      first_uncommitted = -1;
      foreach (all[k]) begin
        if (model.entry[all[k]].committed) continue;
        if (skip > 0) skip--;
        else if (first_uncommitted < 0) first_uncommitted = all[k];
      end
    end
    check_head_view(first_uncommitted, s.head_view);
    begin
      int order[$];
      model.committed_order(order);
      if (s.committed_empty != (order.size() == 0)) begin
        tb_error($sformatf(
                 "committed_empty %0b with %0d committed entries", s.committed_empty, order.size()
                 ));
      end
    end
  endfunction

  function void check_view(int i, sq_view_t got);
    tb_sq_entry e;
    sq_view_t   exp;
    string      where;
    e = model.entry[i];
    if (!e.valid && !got.valid && (!e.departed || tb_cycle - e.left_cycle > 2)) return;
    exp   = model.view(i);
    where = $sformatf("SQ view %0d", i);
    if (!e.valid) begin
      if (got.valid) begin
        tb_error($sformatf(
                 "%s valid, expected free (left or killed in cycle %0d)", where, e.left_cycle));
        return;
      end
      // Reuse delay: a departed entry keeps its contents for two cycles
      if (e.departed && tb_cycle - e.left_cycle <= 2 && e.addr_valid) begin
        if (got.ppn != exp.ppn || got.dw_idx != exp.dw_idx || got.mask != exp.mask
            || (exp.data_valid && !tb_bytes_equal(
                got.data, exp.data, exp.mask
            ))) begin
          tb_error($sformatf(
                   "%s lost its contents %0d cycles after it left", where, tb_cycle - e.left_cycle
                   ));
        end
      end
      return;
    end
    if (!got.valid) begin
      tb_error($sformatf("%s not valid, holds %s", where, e.op.describe()));
      return;
    end
    if (got.committed != exp.committed) begin
      tb_error($sformatf("%s committed %0b, expected %0b", where, got.committed, exp.committed));
    end
    if (got.addr_valid != exp.addr_valid) begin
      tb_error($sformatf(
               "%s addr_valid %0b, expected %0b (%s)",
               where,
               got.addr_valid,
               exp.addr_valid,
               e.op.describe()
               ));
    end
    if (got.data_valid != exp.data_valid) begin
      tb_error($sformatf(
               "%s data_valid %0b, expected %0b (%s)",
               where,
               got.data_valid,
               exp.data_valid,
               e.op.describe()
               ));
    end
    if (got.split != exp.split) begin
      tb_error($sformatf("%s split %0b, expected %0b", where, got.split, exp.split));
    end
    // Set-resolve of an SC or AMO is not checked: the specification does not
    // say whether its operand counts as data for the store-set chain
    if (e.op.kind == KIND_STORE && got.set_resolved != exp.set_resolved) begin
      tb_error($sformatf(
               "%s set_resolved %0b, expected %0b (%s, pred %0b %s)",
               where,
               got.set_resolved,
               exp.set_resolved,
               e.op.describe(),
               e.pred_valid,
               tb_ptr_str(
                   e.pred_sq
               )
               ));
    end
    if (exp.addr_valid) begin
      if (got.ppn != exp.ppn || got.dw_idx != exp.dw_idx || got.mask != exp.mask) begin
        tb_error($sformatf(
                 "%s address %h/%h/%h, expected %h/%h/%h",
                 where,
                 got.ppn,
                 got.dw_idx,
                 got.mask,
                 exp.ppn,
                 exp.dw_idx,
                 exp.mask
                 ));
      end
      if (exp.data_valid && !tb_bytes_equal(got.data, exp.data, exp.mask)) begin
        tb_error($sformatf(
                 "%s data %h, expected %h under mask %h", where, got.data, exp.data, exp.mask));
      end
    end
  endfunction

  function bit head_view_matches(int idx, sq_head_t got);
    if (idx < 0) return !got.valid;
    return got.valid && got.sq_ptr == model.ptr_of(idx);
  endfunction

  function void check_head_view(int idx, sq_head_t got);
    tb_sq_entry e;
    if (idx < 0) begin
      if (got.valid) tb_error("head view valid with no uncommitted entry");
      return;
    end
    e = model.entry[idx];
    if (!got.valid || got.sq_ptr != model.ptr_of(idx)) begin
      tb_error($sformatf(
               "head view %0b %s, expected %s",
               got.valid,
               tb_ptr_str(
                   got.sq_ptr
               ),
               tb_ptr_str(
                   model.ptr_of(idx)
               )
               ));
      return;
    end
    if (got.op != (e.op.kind == KIND_AMO ? OP_AMO : OP_STORE) || got.rob_id != e.op.rob_id
        || got.size != e.op.size) begin
      tb_error($sformatf(
               "head view op %0d rob %0d size %0d, expected %s",
               got.op,
               got.rob_id,
               got.size,
               e.op.describe()
               ));
    end
    if (got.addr_valid != e.addr_valid || got.data_valid != e.data_valid
        || got.exc != e.exc || got.split != e.split) begin
      tb_error($sformatf(
               "head view flags a%0b d%0b e%0b s%0b, expected a%0b d%0b e%0b s%0b",
               got.addr_valid,
               got.data_valid,
               got.exc,
               got.split,
               e.addr_valid,
               e.data_valid,
               e.exc,
               e.split
               ));
    end
    if (e.exc && got.cause != e.cause) begin
      tb_error($sformatf("head view cause %0d, expected %0d", got.cause, e.cause));
    end
    if ((e.addr_valid || e.exc || e.tlb_wait) && (got.page != e.page || got.offset != e.offset)) begin
      tb_error($sformatf(
               "head view page %h offset %h, expected %h %h", got.page, got.offset, e.page, e.offset
               ));
    end
    if (e.data_valid && got.data != e.data) begin
      tb_error($sformatf("head view data %h, expected %h as written", got.data, e.data));
    end
  endfunction

  // ===========================================================================
  // Store pipe S0, DTLB replays and issue ready
  // ===========================================================================

  function void check_issue_ready(tb_sq_sample_t s);
    for (int p = 0; p < ST_PIPES; p++) begin
      bit expected;
      expected = since_reset == 0 ? 1'b0 : !s.replay[p].valid;
      if (s.issue_ready[p] != expected) begin
        tb_error($sformatf(
                 "store issue ready %0d is %0b, expected %0b (replay %0b, %0d cycles after reset)",
                 p,
                 s.issue_ready[p],
                 expected,
                 s.replay[p].valid,
                 since_reset
                 ));
      end
    end
  endfunction

  // The S0 operation of each store pipe: the SQ replay, or else the issue
  // when the pipe was ready
  function void take_s0(tb_sq_sample_t s);
    bit taken[SQ_DEPTH];
    for (int p = 0; p < ST_PIPES; p++) begin
      st_s0[p] = null;
      if (s.replay[p].valid) begin
        sq_ptr_t    ptr;
        tb_sq_entry e;
        ptr = s.replay[p].sq_ptr;
        e   = model.entry[ptr.idx];
        count_replays++;
        if (!model.live(ptr)) begin
          // A pick made in the flush cycle can name a store that the flush killed
          if (!(e.op != null && e.op.killed && e.left_cycle == tb_cycle - 1)) begin
            tb_error($sformatf(
                     "replay on pipe %0d of SQ entry %s, which is not live", p, tb_ptr_str(ptr)));
          end
          continue;
        end
        if (taken[ptr.idx] || !e.tlb_wait || !e.tlb_ready || e.in_pipe) begin
          tb_error($sformatf(
                   "replay on pipe %0d of %s: waiting %0b, refill seen %0b, in pipe %0b",
                   p,
                   e.op.describe(),
                   e.tlb_wait,
                   e.tlb_ready,
                   e.in_pipe || taken[ptr.idx]
                   ));
          continue;
        end
        taken[ptr.idx] = 1'b1;
        check_rd(p, s.rd[p], ptr, 1'b1);
        e.in_pipe = 1'b1;
        if (!e.op.killed) st_s0[p] = e.op;
      end else if (cur.st_issue_valid[p] && s.issue_ready[p]) begin
        st_s0[p]        = st_try[p];
        st_try[p]       = null;
        st_s0[p].issued = 1'b1;
        check_rd(p, s.rd[p], st_s0[p].sq_ptr, 1'b0);
      end
    end
  endfunction

  function void check_rd(int p, sq_rd_t got, sq_ptr_t ptr, bit replay);
    tb_sq_entry e;
    mem_op_e    op_code;
    e = model.entry[ptr.idx];
    if (!e.valid) return;
    op_code = e.op.kind == KIND_AMO ? OP_AMO : OP_STORE;
    if (got.op != op_code || got.size != e.op.size || got.rob_id != e.op.rob_id
        || got.lq_tail != e.op.lq_tail || got.ssit_idx != e.op.ssit_idx) begin
      tb_error($sformatf(
               "S0 read on pipe %0d for %s: op %0d size %0d rob %0d lq_tail %h ssit %h",
               p,
               e.op.describe(),
               got.op,
               got.size,
               got.rob_id,
               got.lq_tail,
               got.ssit_idx
               ));
    end
    if (got.tlb_wait != replay) begin
      tb_error($sformatf(
               "S0 read on pipe %0d tlb_wait %0b for a %s",
               p,
               got.tlb_wait,
               replay ? "replay" : "new issue"
               ));
    end
    if (replay && (got.page != e.page || got.offset != e.offset)) begin
      tb_error($sformatf(
               "S0 replay read page %h offset %h, expected virtual %h %h",
               got.page,
               got.offset,
               e.page,
               e.offset
               ));
    end
  endfunction

  // Replays go oldest first, and no ready store waits while a pipe gets no
  // replay
  function void check_replays(tb_sq_sample_t s);
    int youngest_age;
    int idle_pipes;
    bit open [ST_PIPES];
    bit last [ST_PIPES];
    int room;
    youngest_age = -1;
    idle_pipes   = 0;

    // Pipes open in the pick cycle, counted from the low issue ready of the
    // first cycle after reset. A pipe whose issue ready has been low for three
    // cycles takes nothing, and both pipes take a replay only while that
    // leaves one of them open.
    if (since_reset == 0) begin
      low_run = '{default: 1};
      return;
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      open[p] = low_run[p] < 3;
      last[p] = low_run[p] == 2;
    end
    room = (open[0] && open[1] && !(last[0] && last[1])) ? 2 : (open[0] || open[1]) ? 1 : 0;
    if (room == 0) tb_error("both store pipes closed to replays");
    for (int p = 0; p < ST_PIPES; p++) begin
      if (s.replay[p].valid && !open[p]) begin
        tb_error($sformatf("replay into store pipe %0d after three cycles of low issue ready", p));
      end
      low_run[p] = s.replay[p].valid ? low_run[p] + 1 : 0;
    end

    for (int p = 0; p < ST_PIPES; p++) begin
      if (s.replay[p].valid && model.live(s.replay[p].sq_ptr)) begin
        int age;
        age = tb_age(s.replay[p].sq_ptr, model.head);
        if (age > youngest_age) youngest_age = age;
      end
      if (!s.replay[p].valid) idle_pipes++;
    end
    idle_pipes = idle_pipes - (ST_PIPES - room);
    for (int i = 0; i < SQ_DEPTH; i++) begin
      tb_sq_entry e;
      e = model.entry[i];
      if (!e.valid || !e.tlb_wait || !e.tlb_ready || e.in_pipe) continue;
      if (e.ready_cycle > tb_cycle - 1 || e.late_reported) continue;
      if (tb_age(model.ptr_of(i), model.head) < youngest_age) begin
        e.late_reported = 1'b1;
        tb_error($sformatf("replay passed over the older ready %s", e.op.describe()));
      end else if (idle_pipes > 0) begin
        e.late_reported = 1'b1;
        tb_error($sformatf(
                 "%s ready for replay since cycle %0d, not replayed with a pipe free",
                 e.op.describe(),
                 e.ready_cycle
                 ));
      end
    end
  endfunction

  // ===========================================================================
  // Completion
  // ===========================================================================

  function void check_completions(tb_sq_sample_t s);
    for (int k = 0; k < CMPL_PORTS; k++) begin
      int         idx;
      tb_sq_entry e;
      if (!s.cmpl_valid[k]) continue;
      idx = -1;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (model.entry[i].valid && !model.entry[i].committed
            && model.entry[i].op.rob_id == s.cmpl_rob_id[k]) begin
          idx = i;
        end
      end
      if (idx < 0) begin
        tb_error($sformatf(
                 "completion of ROB id %0d, which no uncommitted SQ entry holds", s.cmpl_rob_id[k]
                 ));
        continue;
      end
      e = model.entry[idx];
      if (e.completed) begin
        tb_error($sformatf("second completion of %s", e.op.describe()));
        continue;
      end
      if (e.op.kind != KIND_STORE || e.split || e.exc) begin
        tb_error($sformatf(
                 "completion of %s, which needs the ROB head (split %0b exc %0b)",
                 e.op.describe(),
                 e.split,
                 e.exc
                 ));
      end
      if (!e.addr_valid || !e.data_valid) begin
        tb_error($sformatf(
                 "completion of %s without address (%0b) or data (%0b)",
                 e.op.describe(),
                 e.addr_valid,
                 e.data_valid
                 ));
      end else if (!e.searched || e.searched_cycle > tb_cycle - 2) begin
        tb_error($sformatf(
                 "completion of %s before S5 (S3 mark %0b in cycle %0d)",
                 e.op.describe(),
                 e.searched,
                 e.searched_cycle
                 ));
      end
      e.completed    = 1'b1;
      e.op.completed = 1'b1;
    end
  endfunction

  function void check_progress();
    for (int i = 0; i < SQ_DEPTH; i++) begin
      tb_sq_entry e;
      longint     ready;
      e = model.entry[i];
      if (!e.valid || e.completed || e.op.kind != KIND_STORE || e.split || e.exc) continue;
      if (!e.addr_valid || !e.data_valid || !e.searched) continue;
      ready = e.searched_cycle + 2 > e.data_cycle + 1 ? e.searched_cycle + 2 : e.data_cycle + 1;
      if (tb_cycle - ready > 30 && !e.late_reported) begin
        e.late_reported = 1'b1;
        tb_error($sformatf("%s complete since cycle %0d, not reported", e.op.describe(), ready));
      end
    end
  endfunction

  // ===========================================================================
  // Drain to the CSB
  // ===========================================================================

  function bit insert_matches(csb_insert_t ins, tb_sq_entry e);
    line_addr_t line;
    line = {e.page[PPN_W-1:0], e.offset[PAGE_OFS_W-1:LINE_OFS_W]};
    return ins.line == line && ins.dw_in_line == e.offset[LINE_OFS_W-1:DWORD_OFS_W]
        && ins.mask == e.mask && tb_bytes_equal(
        ins.data, e.view_data(), e.mask
    );
  endfunction

  function void check_inserts(tb_sq_sample_t s);
    int order[$];
    leave_count = 0;
    model.committed_order(order);
    for (int k = 0; k < CSB_INSERT_W; k++) begin
      tb_sq_entry e;
      if (!s.csb_insert[k].valid) continue;
      if (k == 1 && !s.csb_insert[0].valid) tb_error("CSB insert 1 valid without insert 0");
      if (order.size() <= k) begin
        tb_error($sformatf("CSB insert %0d valid with %0d committed entries", k, order.size()));
        return;
      end
      e = model.entry[order[k]];
      if (e.op.kind != KIND_STORE) begin
        tb_error($sformatf(
                 "CSB insert %0d offers %s, which leaves without an insert", k, e.op.describe()));
        return;
      end
      if (!insert_matches(s.csb_insert[k], e)) begin
        tb_error($sformatf(
                 "CSB insert %0d line %h dw %0d mask %h data %h, expected %s",
                 k,
                 s.csb_insert[k].line,
                 s.csb_insert[k].dw_in_line,
                 s.csb_insert[k].mask,
                 s.csb_insert[k].data,
                 e.op.describe()
                 ));
      end
      if (cur.csb_accept[k] && (k == 0 || cur.csb_accept[0])) leave_count = k + 1;
    end

    // A committed store must be offered within a few cycles
    if (order.size() > 0 && model.entry[order[0]].op.kind == KIND_STORE && !s.csb_insert[0].valid) begin
      tb_sq_entry e;
      e = model.entry[order[0]];
      if (tb_cycle - e.committed_cycle > 3 && !e.late_reported) begin
        e.late_reported = 1'b1;
        tb_error($sformatf("committed %s not offered to the CSB", e.op.describe()));
      end
    end
  endfunction

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  // Search stage 1 from the SQ state of the load's L1 cycle, with the page
  // compare of stage 2, whose operands do not change in between
  function void search_stage1(tb_sq_pass pass);
    tb_sq_op load;
    int      split_age;
    int      select_age;
    load       = pass.load;
    split_age  = -1;
    select_age = -1;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      tb_sq_entry e;
      sq_ptr_t    ptr;
      int         age;
      e   = model.entry[i];
      ptr = model.ptr_of(i);
      if (!e.valid || !model.older(ptr, load.sq_tail)) continue;
      age = tb_age(ptr, model.head);
      if (!e.addr_valid && !e.split) pass.unknown_addr = 1'b1;
      if (e.split) begin
        if (age > split_age) begin
          split_age        = age;
          pass.split_valid = 1'b1;
          pass.split_ptr   = ptr;
        end
        continue;
      end
      // Address written in this L1 cycle, which the search must not see
      for (int p = 0; p < ST_PIPES; p++) begin
        if (cur.s1[p].valid && cur.s1[p].sq_ptr == ptr && !cur.s1[p].tlb_miss && !cur.s1[p].exc
            && cur.s1[p].offset[PAGE_OFS_W-1:DWORD_OFS_W] == load.dw_idx()
            && (cur.s1[p].mask & load.mask()) != '0) begin
          count_same_cycle++;
        end
      end
      if (!e.addr_valid || e.offset[PAGE_OFS_W-1:DWORD_OFS_W] != load.dw_idx()) continue;
      if ((e.mask & load.mask()) == '0 || e.page[PPN_W-1:0] != load.ppn) continue;
      if (age > select_age) begin
        select_age        = age;
        pass.select_valid = 1'b1;
        pass.select_ptr   = ptr;
        pass.select_mask  = e.mask;
        pass.select_op    = e.op;
      end
    end
  endfunction

  function bit dependence_waits(tb_sq_op load);
    tb_sq_entry e;
    if (!load.dep_valid || !model.live(load.dep_sq)) return 1'b0;
    e = model.entry[load.dep_sq.idx];
    return model.older(load.dep_sq, load.sq_tail) && !e.set_resolved;
  endfunction

  function bit expect_l2_wait(tb_sq_pass pass);
    return pass.dep_wait || (mode == PRED_CONSERVATIVE && pass.unknown_addr) || pass.split_valid;
  endfunction

  function void check_forwarding(tb_sq_sample_t s);
    for (int p = 0; p < LD_PIPES; p++) begin
      // A load that missed the DTLB in L1 parks for that first, so its search
      // result is not used
      if (ld_l3[p] != null && !ld_l3[p].load.killed) begin
        if (ld_l3[p].translated) check_result(ld_l3[p], s.result[p]);
        else ld_l3[p].load.next_issue = tb_cycle + 2;
      end
      if (ld_l2[p] != null && !ld_l2[p].load.killed && ld_l2[p].translated) begin
        ld_l2[p].dep_wait = dependence_waits(ld_l2[p].load);
        ld_l2[p].l2_wait  = expect_l2_wait(ld_l2[p]);
        if (s.l2_wait[p] != ld_l2[p].l2_wait) begin
          tb_error($sformatf(
                   "L2 wait on pipe %0d is %0b, expected %0b for %s",
                   p,
                   s.l2_wait[p],
                   ld_l2[p].l2_wait,
                   ld_l2[p].load.describe()
                   ));
        end
      end
      if (ld_l2[p] != null) ld_l2[p].csb = csb.search2(ld_l2[p].load, csb_hits[p]);
      if (ld_l1[p] != null) begin
        search_stage1(ld_l1[p]);
        csb.search1(ld_l1[p].load, csb_hits[p]);
      end
    end
  endfunction

  function string result_str(fwd_result_t r);
    return $sformatf(
        "kind %0d reason %0d sq %s from_sq %0b csb %0d data %h",
        r.kind,
        r.wait_reason,
        tb_ptr_str(
            r.sq_ptr
        ),
        r.from_sq,
        r.csb_idx,
        r.data
    );
  endfunction

  function void check_result(tb_sq_pass pass, fwd_result_t got);
    tb_sq_op    load;
    byte_mask_t mask;
    bit         ok;
    string      expected;
    load = pass.load;
    mask = load.mask();
    load.results.push_back(got);
    ok = 1'b0;

    if (pass.dep_wait) begin
      expected = $sformatf("WAIT_DEP on %s", tb_ptr_str(load.dep_sq));
      ok = got.kind == FWD_WAIT && got.wait_reason == WAIT_DEP && got.sq_ptr == load.dep_sq;
    end else if (mode == PRED_CONSERVATIVE && pass.unknown_addr) begin
      expected = "WAIT_ADDR";
      ok = got.kind == FWD_WAIT && got.wait_reason == WAIT_ADDR;
    end else if (pass.split_valid) begin
      expected = $sformatf("WAIT_SQ on split store %s", tb_ptr_str(pass.split_ptr));
      ok = got.kind == FWD_WAIT && got.wait_reason == WAIT_SQ && got.sq_ptr == pass.split_ptr;
    end else if (pass.select_valid) begin
      tb_sq_entry e;
      bit         contained;
      bit         aligned;
      bit         data_now;
      bit         data_late;
      xdata_t     late_value;
      e = model.entry[pass.select_ptr.idx];
      if (!e.valid) count_left_in_search++;
      contained = (mask & ~pass.select_mask) == '0;
      aligned   = tb_natural(mask);
      data_now  = e.view_data_valid();
      data_late = 1'b0;
      for (int p = 0; p < ST_PIPES; p++) begin
        if (cur.data_valid[p] && cur.data[p].sq_ptr == pass.select_ptr && e.op.kind == KIND_STORE) begin
          data_late  = 1'b1;
          late_value = tb_place(cur.data[p].data, e.offset[2:0]);
        end
      end
      if (got.kind == FWD_DATA && got.from_sq && got.sq_ptr != pass.select_ptr) begin
        tb_sq_op source;
        source = find_store(got.sq_ptr);
        if (source != null && source.id > load.id) begin
          tb_error($sformatf("%s took data from the younger %s", load.describe(), source.describe()
                   ));
        end
      end
      if (contained && aligned && data_now) begin
        expected = $sformatf("FWD_DATA from %s", pass.select_op.describe());
        ok = got.kind == FWD_DATA && got.from_sq && got.sq_ptr == pass.select_ptr &&
            tb_bytes_equal(got.data, e.view_data(), mask);
      end else if (contained && aligned && data_late) begin
        // Store data in the load's L3 cycle: the order is free
        expected = $sformatf("FWD_DATA or WAIT_DATA on %s", pass.select_op.describe());
        ok = (got.kind == FWD_DATA && got.from_sq && got.sq_ptr == pass.select_ptr
              && tb_bytes_equal(got.data, late_value, mask)) ||
            (got.kind == FWD_WAIT && got.wait_reason == WAIT_DATA && got.sq_ptr == pass.select_ptr);
      end else if (contained && aligned) begin
        expected = $sformatf("WAIT_DATA on %s", pass.select_op.describe());
        ok = got.kind == FWD_WAIT && got.wait_reason == WAIT_DATA && got.sq_ptr == pass.select_ptr;
      end else if (contained && !data_now) begin
        // A misaligned contained load can never forward, so either wait
        // leads to the same replay
        expected = $sformatf("WAIT_SQ or WAIT_DATA on %s", pass.select_op.describe());
        ok = got.kind == FWD_WAIT && got.sq_ptr == pass.select_ptr
            && (got.wait_reason == WAIT_SQ || got.wait_reason == WAIT_DATA);
      end else begin
        expected = $sformatf("WAIT_SQ on %s", pass.select_op.describe());
        ok = got.kind == FWD_WAIT && got.wait_reason == WAIT_SQ && got.sq_ptr == pass.select_ptr;
      end
      if (!ok && got.kind == FWD_NONE) begin
        tb_error($sformatf(
                 "%s missed the older overlapping %s", load.describe(), pass.select_op.describe()));
      end
    end else if (pass.csb.hit && pass.csb.covers) begin
      expected = $sformatf("FWD_DATA from CSB entry %0d", pass.csb.idx);
      ok = got.kind == FWD_DATA && !got.from_sq && tb_bytes_equal(got.data, pass.csb.data, mask);
      // The specification sets no alignment rule for a CSB forward
      if (!tb_natural(mask)) begin
        ok = ok || (got.kind == FWD_WAIT && got.wait_reason == WAIT_CSB
                    && got.csb_idx == pass.csb.idx);
      end
    end else if (pass.csb.hit) begin
      expected = $sformatf("WAIT_CSB on entry %0d", pass.csb.idx);
      ok = got.kind == FWD_WAIT && got.wait_reason == WAIT_CSB && got.csb_idx == pass.csb.idx;
    end else begin
      expected = "FWD_NONE";
      ok = got.kind == FWD_NONE;
    end

    if (!ok) begin
      tb_error($sformatf(
               "pipe %0d result for %s (L1 cycle %0d): %s, expected %s",
               pass.pipe,
               load.describe(),
               pass.l1_cycle,
               result_str(
                   got
               ),
               expected
               ));
    end

    case (got.kind)
      FWD_DATA: if (got.from_sq) count_forward_sq++;
 else count_forward_csb++;
      FWD_WAIT: count_wait[got.wait_reason]++;
      default:  count_none++;
    endcase
    if (auto_reissue) begin
      if (got.kind != FWD_WAIT || load.passes >= 40) load.done = 1'b1;
      else load.next_issue = tb_cycle + longint'(rng.range(2, 10));
    end else if (got.kind != FWD_WAIT) begin
      load.done = 1'b1;
    end
  endfunction

  // ===========================================================================
  // State of the next cycle
  // ===========================================================================

  function void advance(tb_sq_sample_t s);
    bit resolved[SQ_DEPTH];
    int order[$];

    for (int i = 0; i < SQ_DEPTH; i++) resolved[i] = model.resolve_next(i);

    // Drain
    model.committed_order(order);
    for (int k = 0; k < leave_count; k++) begin
      csb.insert(s.csb_insert[k]);
      depart(order[k], tb_cycle);
    end
    csb.step();

    // Walk-back of the flush of the previous cycle
    if (model.walk_pending) begin
      model.tail         = model.walk_ptr;
      model.walk_pending = 1'b0;
    end

    // Address writes of S1
    for (int p = 0; p < ST_PIPES; p++) begin
      tb_sq_entry e;
      if (!cur.s1[p].valid || !model.live(cur.s1[p].sq_ptr)) continue;
      e            = model.entry[cur.s1[p].sq_ptr.idx];
      e.in_pipe    = 1'b0;
      e.page       = cur.s1[p].page;
      e.offset     = cur.s1[p].offset;
      e.mask       = cur.s1[p].mask;
      e.split      = cur.s1[p].split;
      e.exc        = cur.s1[p].exc;
      e.cause      = cur.s1[p].cause;
      e.tlb_wait   = cur.s1[p].tlb_miss;
      e.addr_valid = !cur.s1[p].tlb_miss && !cur.s1[p].exc;
      e.tlb_ready  = cur.s1[p].tlb_miss && (cur.s1[p].refill_seen || cur.dtlb_refill);
      if (e.tlb_ready) e.ready_cycle = tb_cycle + 1;
    end

    // Refill pulse wakes every parked store
    if (cur.dtlb_refill) begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        tb_sq_entry e;
        e = model.entry[i];
        if (e.valid && e.tlb_wait && !e.tlb_ready && !e.in_pipe) begin
          e.tlb_ready   = 1'b1;
          e.ready_cycle = tb_cycle + 1;
        end
      end
    end

    // Store data
    for (int p = 0; p < ST_PIPES; p++) begin
      tb_sq_entry e;
      if (!cur.data_valid[p] || !model.live(cur.data[p].sq_ptr)) continue;
      e            = model.entry[cur.data[p].sq_ptr.idx];
      e.data_valid = 1'b1;
      e.data       = cur.data[p].data;
      e.data_cycle = tb_cycle;
    end

    // Violation search marked finished
    for (int p = 0; p < ST_PIPES; p++) begin
      tb_sq_entry e;
      if (!cur.s3[p].valid || !model.live(cur.s3[p].sq_ptr)) continue;
      e                = model.entry[cur.s3[p].sq_ptr.idx];
      e.searched       = 1'b1;
      e.searched_cycle = tb_cycle;
    end

    // Commit and the ordering unit
    begin
      int all[$];
      int committed;
      model.age_order(all);
      committed = 0;
      foreach (all[k]) begin
        tb_sq_entry e;
        e = model.entry[all[k]];
        if (e.committed) continue;
        if (committed == 0 && cur.head_done) e.head_done = 1'b1;
        if (committed < int'(cur.retire_cnt)) begin
          e.committed       = 1'b1;
          e.committed_cycle = tb_cycle + 1;
          e.late_reported   = 1'b0;
          e.op.committed    = 1'b1;
        end
        committed++;
      end
    end

    // Flush
    if (cur.flush_valid) begin
      int all[$];
      count_flush++;
      model.age_order(all);
      foreach (all[k]) begin
        tb_sq_entry e;
        e = model.entry[all[k]];
        if (e.committed) continue;
        if (!tb_rob_killed(e.op.rob_id, cur.flush_rob_id, cur.rob_head_id)) continue;
        if (!e.op.killed)
          tb_error($sformatf("testbench lost track of the kill of %s", e.op.describe()));
        if (!model.walk_pending) begin
          model.walk_pending = 1'b1;
          model.walk_ptr     = model.ptr_of(all[k]);
        end
        e.valid      = 1'b0;
        e.departed   = 1'b0;
        e.left_cycle = tb_cycle;
        count_killed++;
      end
      model.walk_cycle = tb_cycle + 1;
    end

    // Allocation
    for (int k = 0; k < DISP_WIDTH; k++) begin
      tb_sq_entry e;
      tb_sq_op    op;
      if (!cur.alloc[k].sq_we) continue;
      e  = model.entry[cur.alloc[k].sq_ptr.idx];
      op = alloc_group[k];
      if (e.valid)
        tb_error($sformatf("allocation over the live SQ entry %0d", cur.alloc[k].sq_ptr.idx));
      e.valid                           = 1'b1;
      e.wrap                            = cur.alloc[k].sq_ptr.wrap;
      e.op                              = op;
      e.committed                       = 1'b0;
      e.pred_valid                      = 1'b0;
      e.addr_valid                      = 1'b0;
      e.tlb_wait                        = 1'b0;
      e.tlb_ready                       = 1'b0;
      e.in_pipe                         = 1'b0;
      e.split                           = 1'b0;
      e.exc                             = 1'b0;
      e.data_valid                      = 1'b0;
      e.searched                        = 1'b0;
      e.completed                       = 1'b0;
      e.head_done                       = 1'b0;
      e.departed                        = 1'b0;
      e.late_reported                   = 1'b0;
      resolved[cur.alloc[k].sq_ptr.idx] = 1'b0;
      model.tail                        = tb_ptr_add(model.tail, 1);
    end

    // Predecessors written at the end of D1
    for (int k = 0; k < DISP_WIDTH; k++) begin
      tb_sq_entry e;
      if (!cur.ssp_d1[k].sq_we || !model.live(cur.ssp_d1[k].sq_ptr)) continue;
      e            = model.entry[cur.ssp_d1[k].sq_ptr.idx];
      e.pred_valid = cur.ssp_d1[k].pred_valid;
      e.pred_sq    = cur.ssp_d1[k].pred_sq;
    end

    for (int i = 0; i < SQ_DEPTH; i++) model.entry[i].set_resolved = resolved[i];

    // Pipes
    for (int p = 0; p < ST_PIPES; p++) begin
      st_s3[p] = st_s2[p];
      st_s2[p] = (st_s1[p] != null && st_s1[p].addr_done) ? st_s1[p] : null;
      st_s1[p] = st_s0[p];
      if (st_s3[p] != null && st_s3[p].killed) st_s3[p] = null;
      if (st_s2[p] != null && st_s2[p].killed) st_s2[p] = null;
      if (st_s1[p] != null && st_s1[p].killed) st_s1[p] = null;
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_l3[p] != null) ld_l3[p].load.in_pipe = 1'b0;
      ld_l3[p] = ld_l2[p];
      ld_l2[p] = ld_l1[p];
      ld_l1[p] = null;
      if (ld_l3[p] != null && ld_l3[p].load.killed) ld_l3[p].killed = 1'b1;
      if (ld_l2[p] != null && ld_l2[p].load.killed) ld_l2[p].killed = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Stimulus for the next cycle
  // ===========================================================================

  function rob_id_t rob_head();
    return rob.size() > 0 ? rob[0].rob_id : next_rob_id;
  endfunction

  function void build_drive(output tb_sq_drive_t d);
    d             = '0;
    d.mode        = mode;
    d.rob_head_id = rob_head();
    drive_flush(d);
    drive_retire(d);
    drive_refill(d);
    drive_store_pipes(d);
    drive_dispatch(d);
    drive_data(d);
    drive_head_done(d);
    drive_loads(d);
    drive_csb(d);
  endfunction

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------

  function void drive_flush(ref tb_sq_drive_t d);
    bit      valid;
    rob_id_t id;
    valid = 1'b0;

    if (flush_request) begin
      valid         = 1'b1;
      id            = flush_request_id;
      flush_request = 1'b0;
    end

    // Faults, and split stores that the ordering unit cannot execute yet
    if (!valid && rob.size() > 0 && rob[0].is_store()) begin
      int idx;
      idx = model.oldest_uncommitted();
      if (idx >= 0 && model.entry[idx].op == rob[0]) begin
        if (rob[0].head_since < 0) rob[0].head_since = tb_cycle;
        if (model.entry[idx].exc && tb_cycle - rob[0].head_since >= 20) begin
          valid = 1'b1;
          id    = rob[0].rob_id;
        end else if (model.entry[idx].split && tb_cycle - rob[0].head_since >= 40) begin
          valid = 1'b1;
          id    = rob[0].rob_id;
        end
      end
    end

    // Flushes come alone, or now and then in the walk-back cycle of another
    if (!valid && auto_flush && rob.size() > 0 && (rng.chance_permille(
            flush_permille
        ) || (cur.flush_valid && rng.chance(
            20
        )))) begin
      int first;
      first = (rob[0].kind == KIND_AMO && rob[0].head_done) ? 1 : 0;
      if (rob.size() > first) begin
        int k;
        k     = rng.range(first, rob.size() - 1);
        valid = 1'b1;
        id    = rob[k].rob_id - rob_id_t'(rng.chance(30) && k > first ? 1 : 0);
      end else if (rng.chance(50)) begin
        valid = 1'b1;
        id    = next_rob_id;
      end
    end

    if (!valid) return;
    d.flush_valid  = 1'b1;
    d.flush_rob_id = id;
    apply_kill(id, d.rob_head_id);
  endfunction

  function void apply_kill(rob_id_t id, rob_id_t head);
    tb_sq_op keep[$];
    foreach (rob[k]) begin
      if (tb_rob_killed(rob[k].rob_id, id, head)) begin
        rob[k].killed       = 1'b1;
        rob[k].killed_cycle = tb_cycle;
        rob[k].in_pipe      = 1'b0;
      end else begin
        keep.push_back(rob[k]);
      end
    end
    if (keep.size() != rob.size()) next_rob_id = id;
    rob = keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Retirement and the ordering unit
  // ---------------------------------------------------------------------------

  function void drive_retire(ref tb_sq_drive_t d);
    int stores;
    int loads;
    if (!auto_retire) return;
    stores = 0;
    loads  = 0;
    while (rob.size() > 0 && rng.chance(
        retire_pct
    )) begin
      tb_sq_op op;
      op = rob[0];
      if (op.kind == KIND_LOAD) begin
        if (!op.done || op.in_pipe || loads == 4) break;
        loads++;
      end else begin
        if (stores == 2) break;
        if (op.kind == KIND_STORE && !op.completed) break;
        if (op.kind == KIND_AMO && !op.head_done) break;
        stores++;
      end
      void'(rob.pop_front());
    end
    d.retire_cnt = 2'(stores);
  endfunction

  function void drive_head_done(ref tb_sq_drive_t d);
    int         idx;
    int         order[$];
    tb_sq_entry e;
    if (rob.size() == 0 || rob[0].kind != KIND_AMO || rob[0].head_done || d.flush_valid) return;
    idx = model.oldest_uncommitted();
    if (idx < 0 || model.entry[idx].op != rob[0]) return;
    e = model.entry[idx];
    model.committed_order(order);
    if (!e.addr_valid || !e.data_valid || order.size() != 0 || !csb.empty()) return;
    d.head_done      = 1'b1;
    rob[0].head_done = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // DTLB refill pulses
  // ---------------------------------------------------------------------------

  function void drive_refill(ref tb_sq_drive_t d);
    bit due;
    due = 1'b0;
    foreach (walks[k]) if (walks[k] <= tb_cycle) due = 1'b1;
    if (due || (auto_traffic && rng.chance_permille(5))) begin
      d.dtlb_refill = 1'b1;
      walks = walks.find(w) with (w > tb_cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Store pipes
  // ---------------------------------------------------------------------------

  function void drive_store_pipes(ref tb_sq_drive_t d);
    for (int p = 0; p < ST_PIPES; p++) begin
      tb_sq_op op;

      // S3
      op = st_s3[p];
      if (op != null && !op.killed) begin
        d.s3[p].valid  = 1'b1;
        d.s3[p].sq_ptr = op.sq_ptr;
      end

      // S1 with the DTLB answer
      op = st_s1[p];
      if (op != null && (!op.killed || rng.chance(50))) begin
        st_s1_t s1;
        s1           = '0;
        s1.valid     = 1'b1;
        s1.sq_ptr    = op.sq_ptr;
        s1.offset    = op.offset;
        s1.mask      = op.mask();
        s1.split     = op.split();
        op.addr_done = 1'b0;
        if (op.misses > 0) begin
          op.misses--;
          s1.tlb_miss    = 1'b1;
          s1.page        = op.vpn;
          s1.refill_seen = d.dtlb_refill;
          walks.push_back(tb_cycle + longint'(rng.range(2, 14)));
        end else if (op.fault) begin
          s1.exc   = 1'b1;
          s1.cause = op.cause;
          s1.page  = op.vpn;
        end else begin
          s1.page      = vpn_t'(op.ppn);
          op.addr_done = !op.killed;
        end
        d.s1[p] = s1;
      end

      // S0 issue, held until the SQ takes it
      if (st_try[p] != null && st_try[p].killed) st_try[p] = null;
      if (st_try[p] == null) begin
        foreach (issue_queue[k]) begin
          tb_sq_op cand;
          cand = issue_queue[k];
          if (cand.killed || cand.lost || cand.issued || cand.d0_cycle < 0) continue;
          if (cand.d0_cycle > tb_cycle - 2) continue;
          if (st_try[1-p] == cand) continue;
          if (auto_traffic && !rng.chance(st_issue_pct)) break;
          st_try[p] = cand;
          issue_queue.delete(k);
          break;
        end
      end
      if (st_try[p] != null) begin
        d.st_issue_valid[p] = 1'b1;
        d.st_issue_ptr[p]   = st_try[p].sq_ptr;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  function void new_group();
    tb_sq_op group [$];
    int      slots;
    slots = rng.range(1, DISP_WIDTH);
    for (int k = 0; k < slots; k++) begin
      tb_kind_e kind;
      if (rng.chance_permille(amo_permille)) kind = KIND_AMO;
      else kind = rng.chance(load_pct) ? KIND_LOAD : KIND_STORE;
      group.push_back(make_op(kind));
    end
    disp_queue.push_back(group);
  endfunction

  function void drive_dispatch(ref tb_sq_drive_t d);
    tb_sq_op group[$];
    sq_ptr_t tail;
    int      slot;

    // D1 of the group allocated in the previous cycle
    for (int k = 0; k < DISP_WIDTH; k++) begin
      tb_sq_op op;
      op = alloc_group[k];
      alloc_group[k] = null;
      if (op == null || !op.is_store() || op.killed) continue;
      d.ssp_d1[k].sq_we      = 1'b1;
      d.ssp_d1[k].sq_ptr     = op.sq_ptr;
      d.ssp_d1[k].pred_valid = op.pred_valid;
      d.ssp_d1[k].pred_sq    = op.pred_sq;
    end

    if (auto_dispatch && disp_queue.size() == 0 && rng.chance(disp_pct)) new_group();
    if (!ready_next || d.flush_valid || disp_queue.size() == 0) return;
    if (rob_id_t'(next_rob_id - rob_head()) > 380) return;

    group = disp_queue.pop_front();
    tail  = model.tail;
    slot  = 0;
    foreach (group[g]) begin
      tb_sq_op op;
      op = group[g];
      // Slots need not be contiguous
      if (auto_traffic && DISP_WIDTH - slot > group.size() - g && rng.chance(20)) slot++;
      op.rob_id = next_rob_id;
      next_rob_id += rob_id_t'(1 + rng.range(0, 2));
      op.d0_cycle = tb_cycle;
      op.head_since = -1;
      d.alloc[slot].slot.op     = op.kind == KIND_LOAD ? OP_LOAD : (op.kind == KIND_AMO ? OP_AMO : OP_STORE);
      d.alloc[slot].slot.size = op.size;
      d.alloc[slot].slot.rob_id = op.rob_id;
      d.alloc[slot].slot.pc = vaddr_t'(rng.next());
      d.alloc[slot].ssit_idx = op.ssit_idx;
      d.alloc[slot].sq_tail = tail;
      if (op.kind != KIND_STORE) begin
        d.alloc[slot].lq_we = 1'b1;
        d.alloc[slot].lq_ptr = lq_next;
        lq_next = lq_ptr_t'({lq_next.wrap, lq_next.idx} + 7'd1);
      end
      d.alloc[slot].lq_tail = lq_next;
      op.lq_tail            = lq_next;
      if (op.is_store()) begin
        d.alloc[slot].sq_we  = 1'b1;
        d.alloc[slot].sq_ptr = tail;
        op.sq_ptr            = tail;
        tail                 = tb_ptr_add(tail, 1);
        if (op.pred_op != null) begin
          op.pred_valid = 1'b1;
          op.pred_sq    = op.pred_op.sq_ptr;
        end
        choose_predecessor(op);
        if (auto_traffic) begin
          issue_queue.push_back(op);
          data_queue.push_back(op);
        end
      end else begin
        op.sq_tail = tail;
        choose_dependence(op);
        if (auto_traffic) load_queue.push_back(op);
      end
      alloc_group[slot] = op;
      rob.push_back(op);
      all_ops.push_back(op);
      slot++;
    end
  endfunction

  // Operations of the slots allocated by the drive of this cycle
  tb_sq_op alloc_group[DISP_WIDTH];


  // Store-set links: the last live store of the same doubleword, or now and
  // then a store that has left, as a stale LFST entry would give
  function tb_sq_op last_store_to(tb_sq_op op);
    for (int k = rob.size() - 1; k >= 0; k--) begin
      if (rob[k].is_store() && rob[k].dw_idx() == op.dw_idx()) return rob[k];
    end
    return null;
  endfunction

  function void choose_predecessor(tb_sq_op op);
    tb_sq_op pred;
    if (op.pred_valid || !auto_traffic || !rng.chance(pred_pct)) return;
    pred = last_store_to(op);
    if (pred == null && rng.chance(50)) begin
      op.pred_valid = 1'b1;
      op.pred_sq    = tb_ptr_add(op.sq_ptr, -rng.range(1, SQ_DEPTH - 1));
    end else if (pred != null) begin
      op.pred_valid = 1'b1;
      op.pred_sq    = pred.sq_ptr;
    end
  endfunction

  function void choose_dependence(tb_sq_op op);
    tb_sq_op dep;
    // In speculative mode a dependence stands for a load dispatched before a
    // mode change. The conservative case is left to a directed test.
    if (op.dep_valid || !auto_traffic || mode == PRED_CONSERVATIVE) return;
    if (!rng.chance(mode == PRED_STORE_SET ? dep_pct : dep_pct / 3)) return;
    dep = last_store_to(op);
    op.dep_valid = 1'b1;
    if (dep != null && rng.chance(80)) op.dep_sq = dep.sq_ptr;
    else op.dep_sq = tb_ptr_add(op.sq_tail, rng.range(0, SQ_DEPTH - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Store data
  // ---------------------------------------------------------------------------

  function void drive_data(ref tb_sq_drive_t d);
    int port;
    port = 0;
    for (int k = 0; k < data_queue.size() && port < ST_PIPES; k++) begin
      tb_sq_op op;
      op = data_queue[k];
      if (op.lost || op.data_sent || (op.killed && op.killed_cycle != tb_cycle)) begin
        data_queue.delete(k);
        k--;
        continue;
      end
      if (op.d0_cycle < 0 || op.d0_cycle > tb_cycle - 2) continue;
      if (auto_traffic && !rng.chance(data_pct)) continue;
      d.data_valid[port]  = 1'b1;
      d.data[port].sq_ptr = op.sq_ptr;
      d.data[port].data   = op.data;
      op.data_sent        = 1'b1;
      data_queue.delete(k);
      k--;
      port++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Load pipes
  // ---------------------------------------------------------------------------

  function void drive_loads(ref tb_sq_drive_t d);
    bit untranslated;
    for (int p = 0; p < LD_PIPES; p++) begin
      tb_sq_op load;

      // L3: the CSB result registered in L2
      if (ld_l3[p] != null) d.csb_result[p] = ld_l3[p].csb;

      // L2, a load killed in this cycle shown or not
      if (ld_l2[p] != null && !ld_l2[p].killed && (!ld_l2[p].load.killed || rng.chance(50))) begin
        tb_sq_op l2_load;
        l2_load            = ld_l2[p].load;
        d.l2[p].valid      = 1'b1;
        d.l2[p].translated = ld_l2[p].translated;
        d.l2[p].ppn        = l2_load.ppn;
        d.l2[p].offset     = l2_load.offset;
        d.l2[p].mask       = l2_load.mask();
        d.l2[p].lq_ptr     = lq_ptr_t'(l2_load.id);
      end

      // L1, a requested load held until it may issue
      load = ld_request[p];
      if (load != null) begin
        if (load.killed || load.lost) begin
          ld_request[p] = null;
          load          = null;
        end else if (load.in_pipe || load.d0_cycle < 0 || load.d0_cycle > tb_cycle - 3) begin
          load = null;
        end else begin
          ld_request[p] = null;
        end
      end
      untranslated = 1'b0;
      if (load == null && ld_request[p] == null && auto_traffic && rng.chance(ld_issue_pct)) begin
        load         = pick_load();
        untranslated = rng.chance(3);
      end
      if (load == null || load.in_pipe) continue;
      load.in_pipe = 1'b1;
      load.passes++;
      ld_l1[p]               = new(load, p, tb_cycle);
      ld_l1[p].translated    = !untranslated;
      d.fwd_req[p].valid     = 1'b1;
      d.fwd_req[p].dw_idx    = load.dw_idx();
      d.fwd_req[p].mask      = load.mask();
      d.fwd_req[p].sq_tail   = load.sq_tail;
      d.fwd_req[p].dep_valid = load.dep_valid;
      d.fwd_req[p].dep_sq    = load.dep_sq;
    end
  endfunction

  function tb_sq_op pick_load();
    foreach (load_queue[k]) begin
      tb_sq_op load;
      load = load_queue[k];
      if (load.killed || load.lost || load.done) begin
        load_queue.delete(k);
        return null;
      end
      if (load.in_pipe || load.d0_cycle > tb_cycle - 3 || load.next_issue > tb_cycle) continue;
      if (rng.chance(30)) continue;
      return load;
    end
    return null;
  endfunction

  // ---------------------------------------------------------------------------
  // CSB accept
  // ---------------------------------------------------------------------------

  function void drive_csb(ref tb_sq_drive_t d);
    int room;
    if (auto_traffic) begin
      if (!csb.stall && rng.chance_permille(stall_permille)) csb.stall = 1'b1;
      else if (csb.stall && rng.chance(3)) csb.stall = 1'b0;
    end
    if (csb.stall) return;
    room = csb.room();
    d.csb_accept[0] = room >= 1 && rng.chance(accept_pct);
    d.csb_accept[1] = d.csb_accept[0] && room >= 2 && rng.chance(accept_pct);
  endfunction

  // ===========================================================================
  // Test controls
  // ===========================================================================

  // Groups of up to four slots in program order
  function void dispatch(tb_sq_op ops[$]);
    tb_sq_op group[$];
    foreach (ops[k]) begin
      group.push_back(ops[k]);
      if (group.size() == DISP_WIDTH || k == ops.size() - 1) begin
        disp_queue.push_back(group);
        group.delete();
      end
    end
  endfunction

  function void issue_store(tb_sq_op op);
    issue_queue.push_front(op);
  endfunction

  function void send_data(tb_sq_op op);
    data_queue.push_back(op);
  endfunction

  function void issue_load(tb_sq_op load, int pipe);
    ld_request[pipe] = load;
  endfunction

  function void flush(rob_id_t id);
    flush_request    = 1'b1;
    flush_request_id = id;
  endfunction

  function bit idle();
    if (rob.size() != 0 || model.count() != 0 || !csb.empty() || disp_queue.size() != 0)
      return 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_l1[p] != null || ld_l2[p] != null || ld_l3[p] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every store either left the SQ once or was killed or lost to a reset
  function void final_check();
    foreach (all_ops[k]) begin
      tb_sq_op op;
      op = all_ops[k];
      if (!op.is_store()) continue;
      if (op.killed || op.lost) begin
        if (op.drains != 0 && !op.lost)
          tb_error($sformatf("killed %s also left the SQ", op.describe()));
        continue;
      end
      if (op.drains != 1) tb_error($sformatf("%s left the SQ %0d times", op.describe(), op.drains));
      if (op.kind == KIND_STORE && !op.completed) begin
        tb_error($sformatf("%s left without a completion", op.describe()));
      end
    end
  endfunction

  function void report();
    tb_info($sformatf(
            "forwards SQ %0d CSB %0d, none %0d, waits dep %0d addr %0d data %0d sq %0d csb %0d",
            count_forward_sq,
            count_forward_csb,
            count_none,
            count_wait[WAIT_DEP],
            count_wait[WAIT_ADDR],
            count_wait[WAIT_DATA],
            count_wait[WAIT_SQ],
            count_wait[WAIT_CSB]
            ));
    tb_info($sformatf(
            "flushes %0d, killed entries %0d, drained %0d, DTLB replays %0d, resets %0d",
            count_flush,
            count_killed,
            count_drained,
            count_replays,
            reset_count
            ));
    tb_info($sformatf(
            "addresses written in a load's L1 cycle %0d, selected stores gone by L3 %0d",
            count_same_cycle,
            count_left_in_search
            ));
  endfunction

endclass
