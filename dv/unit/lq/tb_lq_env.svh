// =============================================================================
// tb_lq_env.svh : load queue reference model, neighbours and checkers
// =============================================================================

class tb_lq_env;

  virtual tb_lq_if vif;
  mem_model_e      mem_model;
  tb_lq_random     rng;
  tb_lq_random     take_rng;
  tb_lq_knobs      knobs;
  string           build;

  longint          cycle;
  int unsigned     errors;
  logic            in_reset;
  longint          reset_release;
  longint          last_progress;
  longint          last_flush;
  int unsigned     low_run          [LD_PIPES];

  // Traffic sources that run on their own
  bit              auto_dispatch = 1;
  bit              auto_issue    = 1;
  bit              auto_retire   = 1;
  bit              auto_flush    = 1;
  bit              auto_inv      = 1;
  bit              auto_store    = 1;
  bit              auto_fill     = 1;
  bit              auto_order    = 1;
  bit              auto_pulses   = 1;
  bit              auto_csb      = 1;
  bit              squash_flush  = 1;
  bit              store_search_needed = 1;
  bit              draining;
  bit              trace;

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  lq_entry_t           ent        [LQ_DEPTH];
  longint              kill_cycle [LQ_DEPTH];
  longint              drop_cycle [LQ_DEPTH];
  longint              mark_cycle [LQ_DEPTH];
  lq_ptr_t             m_head;
  lq_ptr_t             m_tail;
  logic [LQ_DEPTH-1:0] m_owed;
  longint              walk_at;
  lq_ptr_t             walk_ptr;
  longint              walk_at_next;
  lq_ptr_t             walk_ptr_next;

  // ROB, SQ and CSB around the LQ
  rob_op_t             rob        [$];
  rob_id_t             next_rob;
  sq_entry_t           sq         [SQ_DEPTH];
  sq_ptr_t             sq_head_q;
  sq_ptr_t             sq_tail_q;
  logic [CSB_DEPTH-1:0] csb_bits;
  longint              csb_since  [CSB_DEPTH];

  // Load pipes, stage 0 is L0
  pass_t               pipe       [LD_PIPES][5];
  plan_t               forced     [LQ_DEPTH][$];

  // Store pipes
  logic                s1_valid   [ST_PIPES];
  sq_ptr_t             s1_ptr     [ST_PIPES];
  dw_addr_t            s1_dw      [ST_PIPES];
  byte_mask_t          s1_mask    [ST_PIPES];

  // L1D miss data
  fill_t               fills      [$];
  logic                fill_hold;
  fill_t               fill_cur;

  // Ordering unit
  int unsigned         order_state;
  late_req_t           order_req;
  longint              order_delay;
  logic                trap_flush;
  rob_id_t             trap_rob;

  // Pending flushes requested by squashes
  longint              flush_due  [$];
  rob_id_t             flush_rob  [$];

  // Checker state
  cand_t               cands      [$];
  late_exp_t           late_exp   [$];
  oblig_t              obligs     [$];
  lq_barrier_t         bar_snap   [2];
  lq_head_t            hv_snap    [2];
  logic                hv_known   [2];
  logic [DISP_WIDTH-1:0] d1_we;
  disp_alloc_t         d1_alloc   [DISP_WIDTH];

  // ===========================================================================
  // Inputs of the current cycle
  // ===========================================================================

  logic                d_flush;
  rob_id_t             d_flush_id;
  rob_id_t             d_rob_head;
  int unsigned         d_retire;
  int unsigned         d_retire_ops;
  logic [LQ_DEPTH-1:0] d_retiring;
  logic [LQ_DEPTH-1:0] d_killed;
  disp_alloc_t         d_alloc    [DISP_WIDTH];
  ssp_d1_t             d_d1       [DISP_WIDTH];
  logic                d_inv;
  line_addr_t          d_inv_line;
  logic                d_fill;
  fill_t               d_fill_v;
  logic                d_refill;
  logic                d_mshr;
  logic                d_addr;
  logic                d_online;
  logic                d_online_q;
  logic                d_head_done;
  st_search_t          d_search   [ST_PIPES];

  // Scripted stimulus for directed tests
  disp_slot_t          script_slots [$];
  logic                script_gap   [$];
  vaddr_t              script_va    [$];
  lq_ptr_t             issue_req    [LD_PIPES][$];
  logic                flush_req;
  rob_id_t             flush_req_id;
  logic                inv_req;
  line_addr_t          inv_req_line;
  logic                st_req       [ST_PIPES];
  sq_ptr_t             st_req_ptr   [ST_PIPES];
  dw_addr_t            st_req_dw    [ST_PIPES];
  byte_mask_t          st_req_mask  [ST_PIPES];
  logic                refill_req;
  logic                mshr_req;
  logic                addr_req;
  logic                fill_release [LQ_DEPTH];

  // Observations for directed tests
  longint              squash_cycle [$];
  lq_squash_t          squash_seen  [$];
  longint              late_cycle   [$];
  wb_t                 late_seen    [$];
  longint              replay_cycle [$];
  lq_ptr_t             replay_seen  [$];
  rob_op_t             alloc_log    [$];

  // Coverage counts
  int unsigned         n_alloc, n_retire, n_flush, n_violation, n_inv_squash, n_fill_wb;
  int unsigned         n_fill_drop, n_replay, n_parks, n_inv, n_marks, n_drops;

  function new(virtual tb_lq_if vif, mem_model_e mem_model, int unsigned seed);
    this.vif       = vif;
    this.mem_model = mem_model;
    rng            = new(seed);
    take_rng       = new(seed ^ 32'h0000_7a4e);
    knobs          = new();
    build          = (mem_model == MM_RVTSO) ? "RVTSO" : "RVWMO";
    trace          = $test$plusargs("TRACE");
    cycle          = 0;
    next_rob       = rob_id_t'(rng.range(0, 511));
    model_reset();
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  function void model_reset();
    for (int i = 0; i < LQ_DEPTH; i++) begin
      ent[i]        = empty_entry();
      kill_cycle[i] = -10;
      drop_cycle[i] = -10;
      mark_cycle[i] = -10;
      forced[i].delete();
      fill_release[i] = 1'b0;
    end
    for (int i = 0; i < SQ_DEPTH; i++) sq[i] = '{default: '0};
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int s = 0; s < 5; s++) pipe[p][s] = empty_pass();
      issue_req[p].delete();
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      s1_valid[p] = 1'b0;
      st_req[p]   = 1'b0;
    end
    for (int i = 0; i < CSB_DEPTH; i++) csb_since[i] = 0;
    m_head       = '0;
    m_tail       = '0;
    m_owed       = '0;
    walk_at      = -1;
    walk_at_next = -1;
    sq_head_q    = '0;
    sq_tail_q    = '0;
    csb_bits     = '0;
    rob.delete();
    flush_due.delete();
    flush_rob.delete();
    cands.delete();
    late_exp.delete();
    obligs.delete();
    script_slots.delete();
    script_gap.delete();
    script_va.delete();
    hv_known[0]  = 1'b0;
    hv_known[1]  = 1'b0;
    bar_snap[0]  = '0;
    bar_snap[1]  = '0;
    d1_we        = '0;
    order_state  = 0;
    order_req    = '0;
    trap_flush   = 1'b0;
    fill_hold    = 1'b0;
    d_online_q   = 1'b0;
    flush_req    = 1'b0;
    inv_req      = 1'b0;
    refill_req   = 1'b0;
    mshr_req     = 1'b0;
    addr_req     = 1'b0;
    last_flush   = -10;
    low_run      = '{default: 1};
  endfunction

  // Stale miss data from before the reset is delivered while the L1D is
  // offline, as the L1D contract allows.
  task automatic apply_reset(int unsigned length);
    fill_t stale[$];
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (m_owed[i]) stale.push_back('{id: lq_idx_t'(i), data: rng.next(), ready: 0, stale: 1'b1});
    end
    repeat (rng.range(1, 9)) #0.1ns;
    vif.rst_ni = 1'b0;
    in_reset   = 1'b1;
    model_reset();
    fills = stale;
    repeat (length) step();
    @(negedge vif.clk_i);
    vif.rst_ni    = 1'b1;
    in_reset      = 1'b0;
    reset_release = cycle + 1;
    drive_idle();
    #0.5ns;
    cycle++;
    @(posedge vif.clk_i);
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int unsigned age(lq_ptr_t ptr);
    return int'(lq_age(ptr, m_head));
  endfunction

  function automatic line_addr_t entry_line(int idx);
    return {ent[idx].ppn, ent[idx].vaddr[11:6]};
  endfunction

  function automatic dw_addr_t entry_dw(int idx);
    return {ent[idx].ppn, ent[idx].vaddr[11:3]};
  endfunction

  function automatic logic live(int idx);
    return ent[idx].state != ST_FREE;
  endfunction

  function automatic logic is_barrier(disp_slot_t slot);
    case (slot.op)
      OP_FENCE:   return slot.fence_succ[1] || slot.fence_tso;
      OP_FENCE_I: return 1'b1;
      OP_LR, OP_SC, OP_AMO: return slot.aq || (mem_model == MM_RVTSO);
      default:    return 1'b0;
    endcase
  endfunction

  function automatic ppn_t translate(vpn_t vpn);
    return ppn_t'(vpn) ^ 44'h0_0000_0a5c_3000;
  endfunction

  function automatic logic sq_holds(sq_ptr_t ptr);
    return sq[ptr.idx].valid && sq[ptr.idx].ptr == ptr;
  endfunction

  function automatic int unsigned sqa(sq_ptr_t ptr);
    return int'(sq_age(ptr, sq_head_q));
  endfunction

  function automatic int find_rob(rob_id_t id);
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (live(i) && ent[i].slot.rob_id == id) return i;
    end
    return -1;
  endfunction

  function automatic int oldest_barrier();
    int best = -1;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (live(i) && ent[i].barrier && ent[i].state != ST_DONE) begin
        if (best < 0 || age(ent[i].ptr) < age(ent[best].ptr)) best = i;
      end
    end
    return best;
  endfunction

  function automatic lq_barrier_t barrier_view();
    int b = oldest_barrier();
    lq_barrier_t view = '0;
    if (b >= 0) begin
      view.valid  = 1'b1;
      view.lq_ptr = ent[b].ptr;
    end
    return view;
  endfunction

  function automatic lq_head_t head_view();
    lq_head_t view = '0;
    int i = int'(m_head.idx);
    if (!live(i) || m_head == m_tail) return view;
    view.valid       = 1'b1;
    view.lq_ptr      = ent[i].ptr;
    view.op          = ent[i].slot.op;
    view.amo         = ent[i].slot.amo;
    view.size        = ent[i].slot.size;
    view.is_unsigned = ent[i].slot.is_unsigned;
    view.aq          = ent[i].slot.aq;
    view.rl          = ent[i].slot.rl;
    view.fence_pred  = ent[i].slot.fence_pred;
    view.fence_succ  = ent[i].slot.fence_succ;
    view.fence_tso   = ent[i].slot.fence_tso;
    view.rob_id      = ent[i].slot.rob_id;
    view.pdst        = ent[i].slot.pdst;
    view.at_head     = ent[i].state == ST_PARK && ent[i].reason == WAIT_HEAD;
    view.exc         = ent[i].exc;
    view.cause       = ent[i].cause;
    view.tval        = ent[i].tval;
    view.translated  = ent[i].translated;
    view.page        = ent[i].page;
    view.offset      = ent[i].offset;
    return view;
  endfunction

  function automatic logic barrier_match(lq_barrier_t dut, lq_barrier_t exp);
    return dut.valid === exp.valid && (!exp.valid || dut.lq_ptr === exp.lq_ptr);
  endfunction

  // Head entry fields with a fixed value
  function automatic logic head_match(lq_head_t dut, lq_head_t exp, int idx);
    if (dut.valid != exp.valid) return 1'b0;
    if (!exp.valid) return 1'b1;
    if (dut.lq_ptr != exp.lq_ptr || dut.op != exp.op || dut.size != exp.size) return 1'b0;
    if (dut.rob_id != exp.rob_id || dut.pdst != exp.pdst || dut.aq != exp.aq) return 1'b0;
    if (dut.rl != exp.rl || dut.is_unsigned != exp.is_unsigned) return 1'b0;
    if (exp.op == OP_AMO && dut.amo != exp.amo) return 1'b0;
    if (exp.op == OP_FENCE && (dut.fence_pred != exp.fence_pred
        || dut.fence_succ != exp.fence_succ || dut.fence_tso != exp.fence_tso)) return 1'b0;
    // at_head is left open for operations that never issue, which may be
    // allocated parked at the head
    if ((exp.op == OP_LOAD || exp.op == OP_LR) && dut.at_head != exp.at_head) return 1'b0;
    if (dut.exc != exp.exc) return 1'b0;
    if (exp.exc && (dut.cause != exp.cause || dut.tval != exp.tval)) return 1'b0;
    if (ent[idx].addr_known) begin
      if (dut.translated != exp.translated || dut.offset != exp.offset) return 1'b0;
      if (exp.translated && dut.page[PPN_W-1:0] != exp.page[PPN_W-1:0]) return 1'b0;
      if (!exp.translated && dut.page != exp.page) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================

  task automatic step();
    @(negedge vif.clk_i);
    if (in_reset) begin
      check_reset_outputs();
      drive_idle();
      #0.5ns;
      cycle++;
      return;
    end
    check_flop_outputs();
    drive();
    #0.5ns;
    check_comb_outputs();
    check_squash();
    compute_cands();
    update();
    if (trace) trace_cands();
    cycle++;
  endtask

  task automatic cycles(int unsigned count);
    repeat (count) step();
  endtask

  function void drive_idle();
    vif.alloc         = '0;
    vif.ssp_d1        = '0;
    vif.rob_head_id   = next_rob;
    vif.retire_cnt    = '0;
    vif.flush_valid   = 1'b0;
    vif.flush_rob_id  = '0;
    vif.rd_ptr        = '0;
    vif.l2            = '0;
    vif.l2_wait       = '0;
    vif.l3_take       = '0;
    vif.l3_fwd        = '0;
    vif.l4            = '0;
    vif.l4_pass       = '0;
    vif.sq_head       = sq_head_q;
    vif.sq_view       = '0;
    vif.csb_valid     = '0;
    vif.st_addr_pulse = 1'b0;
    vif.dtlb_refill   = 1'b0;
    vif.mshr_free     = 1'b0;
    vif.l1d_online    = 1'b0;
    vif.st_search     = '0;
    vif.inv_valid     = 1'b0;
    vif.inv_line      = '0;
    vif.fill_valid    = 1'b0;
    vif.fill          = '0;
    vif.late_req      = '0;
    vif.head_done     = 1'b0;
  endfunction

  function void check_reset_outputs();
    for (int p = 0; p < LD_PIPES; p++) begin
      if (vif.issue_ready[p] !== 1'b0) error($sformatf("issue ready %0d high in reset", p));
      if (vif.replay[p].valid !== 1'b0) error($sformatf("replay %0d valid in reset", p));
    end
    if (vif.fill_ready !== 1'b0) error("miss data ready high in reset");
    if (vif.late_wb_valid !== 1'b0) error("late writeback valid in reset");
    if (vif.squash.valid !== 1'b0) error("replay request valid in reset");
    if (vif.barrier.valid !== 1'b0) error("barrier valid in reset");
    if (vif.head_view.valid !== 1'b0) error("head view valid in reset");
    if (vif.owed !== '0) error("owed bits set in reset");
    if (vif.count !== '0 || vif.free !== lq_cnt_t'(LQ_DEPTH)) error("count or free wrong in reset");
  endfunction

  // ===========================================================================
  // Registered outputs, checked before the cycle's inputs change
  // ===========================================================================

  function void check_flop_outputs();
    lq_cnt_t  count_exp;
    lq_head_t hv_now;
    logic     after_flush = (last_flush == cycle - 1);
    logic     first_cycle = (cycle == reset_release);

    // Pointers and counts, left open in the walk-back cycle
    if (!after_flush) begin
      count_exp = lq_cnt_t'(lq_age(m_tail, m_head));
      if (vif.count !== count_exp) error($sformatf("count %0d, expected %0d", vif.count, count_exp));
      if (vif.free !== lq_cnt_t'(LQ_DEPTH) - count_exp)
        error($sformatf("free %0d, expected %0d", vif.free, LQ_DEPTH - int'(count_exp)));
    end
    if (vif.tail !== m_tail) error($sformatf("tail %0h, expected %0h", vif.tail, m_tail));
    if (vif.head !== m_head) error($sformatf("head %0h, expected %0h", vif.head, m_head));
    if (vif.owed !== m_owed) error($sformatf("owed bits %016h, expected %016h", vif.owed, m_owed));

    // Issue ready is low exactly in the replay cycle of its pipe
    for (int p = 0; p < LD_PIPES; p++) begin
      if (vif.issue_ready[p] !== !vif.replay[p].valid)
        error($sformatf("issue ready %0d is %b with replay valid %b", p, vif.issue_ready[p],
                        vif.replay[p].valid));
    end
    if (first_cycle && vif.issue_ready !== '1) error("issue ready not high after reset");

    // Barrier, registered or not
    bar_snap[1] = bar_snap[0];
    bar_snap[0] = barrier_view();
    if (!barrier_match(vif.barrier, bar_snap[0]) && !barrier_match(vif.barrier, bar_snap[1]))
      error($sformatf("barrier %0b/%0h, expected %0b/%0h", vif.barrier.valid, vif.barrier.lq_ptr,
                      bar_snap[0].valid, bar_snap[0].lq_ptr));

    // Head view, registered or not
    hv_now = head_view();
    hv_snap[1]  = hv_snap[0];
    hv_known[1] = hv_known[0];
    hv_snap[0]  = hv_now;
    hv_known[0] = 1'b1;
    if (!head_match(vif.head_view, hv_snap[0], int'(m_head.idx))
        && !(hv_known[1] && head_match(vif.head_view, hv_snap[1], int'(m_head.idx))))
      error($sformatf("head view valid %b ptr %0h op %0d at_head %b, expected valid %b ptr %0h at_head %b",
                      vif.head_view.valid, vif.head_view.lq_ptr, vif.head_view.op,
                      vif.head_view.at_head, hv_now.valid, hv_now.lq_ptr, hv_now.at_head));

    resolve_maybe_fills();
    check_replays();
  endfunction

  // Replay request against the candidates of the previous cycle
  // The request may depend on this cycle's flush and L1D response, so the
  // candidates of the previous cycle are settled here first
  function void settle_cands();
    logic     done;
    ld_wait_e reason;
    logic     wake_now;
    int       p;
    int       s;
    for (int k = cands.size() - 1; k >= 0; k--) begin
      if (d_flush && rob_killed(cands[k].rob_id, d_flush_id, d_rob_head)) begin
        cands.delete(k);
        continue;
      end
      p = cands[k].src_pipe;
      s = cands[k].src_stage + 1;
      if (p < 0 || s > 4 || !cands[k].from_store || cands[k].from_inv) continue;
      if (!pipe[p][s].valid || pipe[p][s].ptr != cands[k].ptr) continue;
      outcome(pipe[p][s], done, reason, wake_now);
      if (!done && reason != WAIT_MISS) cands.delete(k);
    end
  endfunction

  function void check_squash();
    lq_squash_t sq_out = vif.squash;
    int         chosen = -1;
    int         idx;

    settle_cands();

    if (sq_out.valid) begin
      if (trace) $display("%0d: squash rob %0h violation %b", cycle, sq_out.rob_id, sq_out.violation);
      squash_cycle.push_back(cycle);
      squash_seen.push_back(sq_out);
      for (int k = 0; k < cands.size(); k++) begin
        if (cands[k].rob_id == sq_out.rob_id) chosen = k;
      end
      if (chosen < 0) begin
        logic owed = 1'b0;
        foreach (obligs[k]) if (obligs[k].rob_id == sq_out.rob_id) owed = 1'b1;
        if (!owed) error($sformatf("replay request for ROB id %0h with no candidate", sq_out.rob_id));
        else n_inv_squash++;
      end else begin
        for (int k = 0; k < cands.size(); k++) begin
          if (cands[k].must && age(cands[k].ptr) < age(cands[chosen].ptr))
            error($sformatf("replay request for %0h, older candidate %0h missed", sq_out.rob_id,
                            cands[k].rob_id));
        end
        if (sq_out.violation && !cands[chosen].from_store)
          error("replay request marked as a violation for an invalidation squash");
        if (!sq_out.violation && !cands[chosen].from_inv)
          error("replay request not marked as a violation for a store match");
        if (sq_out.violation && (sq_out.train.load_idx != cands[chosen].load_ssit
                                 || sq_out.train.store_idx != cands[chosen].store_ssit))
          error($sformatf("training indices %0h/%0h, expected %0h/%0h", sq_out.train.load_idx,
                          sq_out.train.store_idx, cands[chosen].load_ssit,
                          cands[chosen].store_ssit));
        if (sq_out.violation) n_violation++;
        else n_inv_squash++;
      end

      // The ROB flushes from the load before it can retire it
      idx = find_rob(sq_out.rob_id);
      if (idx >= 0) begin
        ent[idx].squash_seen = 1'b1;
        if (squash_flush) begin
          flush_due.push_back(cycle + longint'(rng.range(1, 4)));
          flush_rob.push_back(sq_out.rob_id);
        end
      end
    end else begin
      for (int k = 0; k < cands.size(); k++) begin
        if (cands[k].must) begin
          error($sformatf("no replay request, candidate ROB id %0h", cands[k].rob_id));
          break;
        end
      end
    end

    // Late-port triggers owe a request within their window
    for (int k = obligs.size() - 1; k >= 0; k--) begin
      idx = int'(obligs[k].ptr.idx);
      if (!live(idx) || ent[idx].ptr != obligs[k].ptr || ent[idx].slot.rob_id != obligs[k].rob_id
          || ent[idx].squash_seen) begin
        obligs.delete(k);
      end else if (sq_out.valid && find_rob(sq_out.rob_id) >= 0
                   && age(ent[find_rob(sq_out.rob_id)].ptr) <= age(obligs[k].ptr)) begin
        obligs.delete(k);
      end else if (cycle >= obligs[k].deadline) begin
        error($sformatf("no replay request for marked load %0h after a late-port result%s",
                        obligs[k].rob_id, obligs[k].fresh_mark ? ", marked in the cycle of that result" : ""));
        obligs.delete(k);
      end
    end
  endfunction

  // Replays must be ready entries, the oldest first
  function void check_replays();
    logic [LQ_DEPTH-1:0] picked = '0;
    int                  count  = 0;
    int                  youngest_age = -1;
    int                  idx;
    bit                  open [LD_PIPES];
    bit                  last [LD_PIPES];
    int                  room;

    // Pipes open in the pick cycle. A pipe whose issue ready has been low for
    // three cycles takes nothing, and both pipes take a replay only while that
    // leaves one of them open.
    for (int p = 0; p < LD_PIPES; p++) begin
      open[p] = low_run[p] < 3;
      last[p] = low_run[p] == 2;
    end
    room = (open[0] && open[1] && !(last[0] && last[1])) ? 2 : (open[0] || open[1]) ? 1 : 0;
    if (room == 0) error("both load pipes closed to replays");
    for (int p = 0; p < LD_PIPES; p++) begin
      if (vif.replay[p].valid && !open[p])
        error($sformatf("replay into pipe %0d after three cycles of low issue ready", p));
      low_run[p] = vif.replay[p].valid ? low_run[p] + 1 : 0;
    end

    for (int p = 0; p < LD_PIPES; p++) begin
      if (!vif.replay[p].valid) continue;
      idx = int'(vif.replay[p].lq_ptr.idx);
      if (trace) $display("%0d: replay %0d into pipe %0d", cycle, idx, p);
      replay_cycle.push_back(cycle);
      replay_seen.push_back(vif.replay[p].lq_ptr);
      if (picked[idx]) error($sformatf("entry %0d replayed into both pipes", idx));
      picked[idx] = 1'b1;
      count++;
      if (!live(idx) || ent[idx].ptr != vif.replay[p].lq_ptr) begin
        if (kill_cycle[idx] != cycle - 1)
          error($sformatf("replay of entry %0h that is not allocated", vif.replay[p].lq_ptr));
        continue;
      end
      if (int'(age(ent[idx].ptr)) > youngest_age) youngest_age = int'(age(ent[idx].ptr));
      if (ent[idx].state != ST_PARK) begin
        error($sformatf("replay of entry %0d in state %s", idx, ent[idx].state.name()));
      end else if (ent[idx].ready_may < 0 || ent[idx].ready_may > cycle) begin
        error($sformatf("replay of entry %0d waiting for %s before its wake", idx,
                        ent[idx].reason.name()));
      end
    end

    // Skipped only behind older replays that fill the open pipes, and not
    // right after a flush
    if (last_flush == cycle - 1) return;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (!live(i) || picked[i] || ent[i].state != ST_PARK) continue;
      if (ent[i].ready_sure < 0 || ent[i].ready_sure > cycle) continue;
      if (count < room || youngest_age > int'(age(ent[i].ptr)))
        error($sformatf("ready entry %0d (%s, parked %0d, may %0d, sure %0d, blocked %b) not replayed",
                        i, ent[i].reason.name(), ent[i].park_cycle, ent[i].ready_may,
                        ent[i].ready_sure, ent[i].blocked));
    end
  endfunction

  // Miss data whose drop flag may be stale either writes back or replays
  function void resolve_maybe_fills();
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (!live(i) || ent[i].state != ST_PARK || ent[i].maybe_fill != cycle - 1) continue;
      ent[i].maybe_fill = -1;
      if (vif.late_wb_valid && vif.late_wb.rob_id == ent[i].slot.rob_id) begin
        ent[i].state      = ST_DONE;
        ent[i].done_cycle = cycle;
        ent[i].drop       = DROP_NO;
        if (mem_model == MM_RVWMO) late_trigger(i, cycle + 1);
      end else begin
        for (int k = late_exp.size() - 1; k >= 0; k--) begin
          if (late_exp[k].maybe && late_exp[k].ptr == ent[i].ptr) late_exp.delete(k);
        end
        ent[i].reason          = WAIT_NONE;
        ent[i].ready_may       = cycle;
        ent[i].ready_sure      = cycle + 1;
        ent[i].search_finished = 1'b0;
        ent[i].drop            = DROP_NO;
      end
    end
  endfunction

  // ===========================================================================
  // Inputs of one cycle
  // ===========================================================================

  function void drive();
    d_rob_head  = (rob.size() != 0) ? rob[0].rob_id : next_rob;
    d_retiring  = '0;
    d_killed    = '0;
    d_head_done = 1'b0;

    decide_flush();
    decide_retire();
    decide_wake_sources();
    decide_inv();
    decide_fill();
    decide_order();
    decide_dispatch();
    decide_stores();
    advance_pipes();

    vif.rob_head_id   = d_rob_head;
    vif.retire_cnt    = 3'(d_retire);
    vif.flush_valid   = d_flush;
    vif.flush_rob_id  = d_flush_id;
    vif.inv_valid     = d_inv;
    vif.inv_line      = d_inv_line;
    vif.fill_valid    = d_fill;
    vif.fill          = d_fill ? l1d_fill_t'{id: d_fill_v.id, data: d_fill_v.data} : '0;
    vif.dtlb_refill   = d_refill;
    vif.mshr_free     = d_mshr;
    vif.st_addr_pulse = d_addr;
    vif.l1d_online    = d_online;
    vif.csb_valid     = csb_bits;
    vif.late_req      = order_req;
    vif.head_done     = d_head_done;
    vif.sq_head       = sq_head_q;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      sq_view_t view = '0;
      view.valid        = sq[i].valid;
      view.committed    = sq[i].committed;
      view.addr_valid   = sq[i].addr_valid;
      view.data_valid   = sq[i].data_valid;
      view.set_resolved = sq[i].set_resolved;
      view.ppn          = sq[i].dw_addr[DW_ADDR_W-1:DW_IN_PAGE_W];
      view.dw_idx       = sq[i].dw_addr[DW_IN_PAGE_W-1:0];
      view.mask         = sq[i].mask;
      vif.sq_view[i]    = view;
    end
    for (int s = 0; s < DISP_WIDTH; s++) begin
      vif.alloc[s]  = d_alloc[s];
      vif.ssp_d1[s] = d_d1[s];
    end
    for (int p = 0; p < ST_PIPES; p++) vif.st_search[p] = d_search[p];
  endfunction

  // ===========================================================================
  // ROB: flush and retirement
  // ===========================================================================

  function void decide_flush();
    logic    want;
    rob_id_t id;

    d_flush = 1'b0;
    d_flush_id = '0;

    for (int k = flush_due.size() - 1; k >= 0; k--) begin
      if (flush_due[k] <= cycle) begin
        if (find_rob(flush_rob[k]) >= 0) begin
          want = 1'b1;
          id   = flush_rob[k];
          if (!d_flush || rob_age(id, d_rob_head) < rob_age(d_flush_id, d_rob_head)) begin
            d_flush    = 1'b1;
            d_flush_id = id;
          end
        end
        flush_due.delete(k);
        flush_rob.delete(k);
      end
    end
    if (trap_flush) begin
      trap_flush = 1'b0;
      if (!d_flush || rob_age(trap_rob, d_rob_head) < rob_age(d_flush_id, d_rob_head)) begin
        d_flush    = 1'b1;
        d_flush_id = trap_rob;
      end
    end
    if (flush_req) begin
      flush_req = 1'b0;
      if (!d_flush || rob_age(flush_req_id, d_rob_head) < rob_age(d_flush_id, d_rob_head)) begin
        d_flush    = 1'b1;
        d_flush_id = flush_req_id;
      end
    end
    if (!d_flush && auto_flush && !draining && rob.size() != 0 && rng.permille(knobs.flush_pm)) begin
      d_flush    = 1'b1;
      d_flush_id = rob[rng.range(0, rob.size() - 1)].rob_id;
    end
    if (d_flush) begin
      n_flush++;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (live(i) && rob_killed(ent[i].slot.rob_id, d_flush_id, d_rob_head)) d_killed[i] = 1'b1;
      end
    end
  endfunction

  function logic rob_complete(int k);
    int idx;
    if (rob[k].has_lq) begin
      idx = int'(rob[k].lq_ptr.idx);
      if (ent[idx].state != ST_DONE || ent[idx].done_cycle + 1 > cycle) return 1'b0;
      if (ent[idx].squash_seen) return 1'b0;
    end
    if (rob[k].has_sq && !rob[k].has_lq && sq_holds(rob[k].sq_ptr)) begin
      idx = int'(rob[k].sq_ptr.idx);
      if (!sq[idx].data_valid) return 1'b0;
      if (store_search_needed && (!sq[idx].searched || sq[idx].search_cycle + 3 > cycle)) return 1'b0;
      if (sq[idx].searched && sq[idx].search_cycle + 3 > cycle) return 1'b0;
    end
    if (!rob[k].has_lq && !rob[k].has_sq && rob[k].ready_cycle > cycle) return 1'b0;
    return 1'b1;
  endfunction

  function void decide_retire();
    int unsigned limit = LD_RETIRE_W;
    int unsigned n_lq  = 0;
    int unsigned n_sq  = 0;
    int          k     = 0;

    if (!auto_retire) limit = 0;
    else if (!rng.chance(knobs.retire)) limit = rng.range(0, 1);
    while (k < rob.size()) begin
      if (d_flush && rob_killed(rob[k].rob_id, d_flush_id, d_rob_head)) break;
      if (!rob_complete(k)) break;
      if (rob[k].has_lq && n_lq >= limit) break;
      if (rob[k].has_sq && n_sq >= ST_RETIRE_W) break;
      if (rob[k].has_lq) begin
        d_retiring[rob[k].lq_ptr.idx] = 1'b1;
        n_lq++;
      end
      if (rob[k].has_sq) n_sq++;
      k++;
    end
    d_retire     = n_lq;
    d_retire_ops = k;
  endfunction

  // ===========================================================================
  // Wake sources: pulses, SQ, CSB, L1D online
  // ===========================================================================

  function void decide_wake_sources();
    logic long_tlb  = 1'b0;
    logic long_mshr = 1'b0;
    logic long_addr = 1'b0;

    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (live(i) && ent[i].state == ST_PARK && ent[i].ready_may < 0 && cycle - ent[i].park_cycle > 24) begin
        if (ent[i].reason == WAIT_TLB) long_tlb = 1'b1;
        if (ent[i].reason == WAIT_MSHR) long_mshr = 1'b1;
        if (ent[i].reason == WAIT_ADDR) long_addr = 1'b1;
        if (ent[i].reason == WAIT_CSB && auto_csb) csb_bits[ent[i].wait_csb] = 1'b0;
      end
    end
    d_refill   = refill_req || (auto_pulses && (rng.chance(knobs.refill_pulse) || long_tlb));
    d_mshr     = mshr_req || (auto_pulses && (rng.chance(knobs.mshr_pulse) || long_mshr));
    d_addr     = addr_req || (auto_pulses && (rng.chance(knobs.addr_pulse) || long_addr));
    refill_req = 1'b0;
    mshr_req   = 1'b0;
    addr_req   = 1'b0;

    d_online_q = d_online;
    d_online   = (cycle >= reset_release + longint'(knobs.online_delay)) && !has_stale_fill();

    if (auto_csb) begin
      for (int i = 0; i < CSB_DEPTH; i++) begin
        if (csb_bits[i] && rng.chance(knobs.csb_clear)) csb_bits[i] = 1'b0;
        else if (!csb_bits[i] && rng.chance(knobs.csb_set)) csb_bits[i] = 1'b1;
      end
    end

    // Store data, set-resolve and departure from the SQ head
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (!sq[i].valid) continue;
      if (!sq[i].data_valid && sq[i].store_only && rng.chance(knobs.sq_data)) sq[i].data_valid = 1'b1;
      if (sq[i].addr_valid && sq[i].data_valid && !sq[i].set_resolved && rng.chance(knobs.sq_resolve))
        sq[i].set_resolved = 1'b1;
    end
    for (int n = 0; n < SQ_DEPTH && sq_head_q != sq_tail_q && !sq[sq_head_q.idx].valid; n++)
      sq_head_q = sq_ptr_add(sq_head_q, 1);
    for (int n = 0; n < 2; n++) begin
      if (sq[sq_head_q.idx].valid && sq[sq_head_q.idx].committed && rng.chance(knobs.sq_leave)) begin
        sq[sq_head_q.idx].valid = 1'b0;
        sq_head_q = sq_ptr_add(sq_head_q, 1);
      end
    end
  endfunction

  function logic has_stale_fill();
    foreach (fills[k]) if (fills[k].stale) return 1'b1;
    return fill_hold && fill_cur.stale;
  endfunction

  // ===========================================================================
  // L1D: invalidations and miss data
  // ===========================================================================

  function void decide_inv();
    int pick;
    d_inv      = 1'b0;
    d_inv_line = '0;
    if (inv_req) begin
      d_inv      = 1'b1;
      d_inv_line = inv_req_line;
      inv_req    = 1'b0;
    end else if (auto_inv && rng.chance(knobs.inv)) begin
      d_inv      = 1'b1;
      d_inv_line = {translate(vpn_t'(52'h10 + 52'(rng.range(0, 3)))), 6'(rng.range(0, 3))};
      if (rng.chance(knobs.inv_hit)) begin
        pick = rng.range(0, LQ_DEPTH - 1);
        for (int n = 0; n < LQ_DEPTH; n++) begin
          int i = (pick + n) % LQ_DEPTH;
          if (live(i) && ent[i].slot.op == OP_LOAD) begin
            d_inv_line = entry_line(i);
            break;
          end
        end
      end
    end
    if (d_inv) n_inv++;
    if (d_inv && trace) $display("%0d: invalidation of line %0h", cycle, d_inv_line);
  endfunction

  function void decide_fill();
    int pick = -1;
    d_fill = 1'b0;
    if (!fill_hold) begin
      for (int k = 0; k < fills.size(); k++) begin
        if (fills[k].stale || (auto_fill && fills[k].ready <= cycle && rng.chance(knobs.fill_pct))
            || (!auto_fill && fill_release[fills[k].id] && fills[k].ready <= cycle)) begin
          pick = k;
          break;
        end
      end
      if (pick >= 0) begin
        fill_cur  = fills[pick];
        fill_hold = 1'b1;
        fills.delete(pick);
        fill_release[fill_cur.id] = 1'b0;
      end
    end
    if (fill_hold) begin
      d_fill   = 1'b1;
      d_fill_v = fill_cur;
    end
  endfunction

  // ===========================================================================
  // Ordering unit at the ROB head
  // ===========================================================================

  function void decide_order();
    int       i = int'(m_head.idx);
    mem_op_e  op;
    logic     at_rob_head;

    if (order_state == 2) begin
      // Result granted last cycle, mark the entry done
      order_state = 0;
      if (live(i) && !d_killed[i]) d_head_done = 1'b1;
      order_req = '0;
      return;
    end
    if (order_state == 1) begin
      if (live(i) && d_killed[i]) begin
        order_req.valid = 1'b0;
        order_state     = 3;
      end
      return;
    end
    if (order_state == 3) begin
      order_req   = '0;
      order_state = 0;
    end
    order_req = '0;
    if (!auto_order) return;
    // A held LR result counts for the marked-load compare, so busy alone is
    // not raised while the LQ head is an LR
    if (rng.chance(knobs.late_busy) && !(live(i) && ent[i].slot.op == OP_LR)) order_req.busy = 1'b1;
    if (!live(i) || m_head == m_tail || d_killed[i]) return;
    at_rob_head = ent[i].slot.rob_id == d_rob_head;
    if (!at_rob_head || ent[i].state == ST_DONE) return;
    op = ent[i].slot.op;
    if (!rng.chance(40)) return;
    if ((op == OP_FENCE || op == OP_FENCE_I) && ent[i].state == ST_IDLE) begin
      d_head_done = 1'b1;
    end else if (ent[i].state == ST_PARK && ent[i].reason == WAIT_HEAD && ent[i].exc) begin
      // The fault is reported and the ROB traps from the load
      d_head_done = 1'b1;
      trap_flush  = 1'b1;
      trap_rob    = ent[i].slot.rob_id;
    end else if ((op == OP_LR && ent[i].state == ST_PARK && ent[i].reason == WAIT_HEAD)
                 || ((op == OP_SC || op == OP_AMO) && ent[i].state == ST_IDLE)) begin
      order_req.valid     = 1'b1;
      order_req.busy      = 1'b1;
      order_req.wb.pdst   = ent[i].slot.pdst;
      order_req.wb.rob_id = ent[i].slot.rob_id;
      order_req.wb.data   = rng.next();
      order_state         = 1;
    end
  endfunction

  // ===========================================================================
  // Dispatch D0 and D1
  // ===========================================================================

  function automatic vaddr_t random_va(mem_size_e size);
    vaddr_t va;
    logic [2:0] byte_ofs;
    va        = '0;
    va[63:12] = rng.chance(15) ? 52'h40 : 52'h10 + 52'(rng.range(0, 3));
    va[11:6]  = 6'(rng.range(0, 3));
    va[5:3]   = 3'(rng.range(0, 3));
    byte_ofs  = 3'(rng.range(0, 7));
    case (size)
      SIZE_H:  byte_ofs[0]   = 1'b0;
      SIZE_W:  byte_ofs[1:0] = 2'b00;
      SIZE_D:  byte_ofs      = 3'b000;
      default: ;
    endcase
    va[2:0] = byte_ofs;
    return va;
  endfunction

  function automatic disp_slot_t random_slot();
    disp_slot_t slot = '0;
    int unsigned roll = rng.range(0, 99);
    int unsigned bound = knobs.store_op;
    slot.op = OP_LOAD;
    if (roll < bound) slot.op = OP_STORE;
    else if (roll < bound + knobs.lr_op) slot.op = OP_LR;
    else if (roll < bound + knobs.lr_op + knobs.sc_op) slot.op = OP_SC;
    else if (roll < bound + knobs.lr_op + knobs.sc_op + knobs.amo_op) slot.op = OP_AMO;
    else if (roll < bound + knobs.lr_op + knobs.sc_op + knobs.amo_op + knobs.fence_op)
      slot.op = rng.chance(20) ? OP_FENCE_I : OP_FENCE;
    slot.size        = mem_size_e'(rng.range(0, 3));
    slot.is_unsigned = rng.chance(50);
    if (slot.op == OP_LR || slot.op == OP_SC || slot.op == OP_AMO) begin
      slot.size = rng.chance(50) ? SIZE_W : SIZE_D;
      slot.aq   = rng.chance(knobs.aq_bit);
      slot.rl   = rng.chance(knobs.aq_bit);
      slot.amo  = amo_op_e'(rng.range(0, 8));
    end
    if (slot.op == OP_FENCE) begin
      slot.fence_pred = 4'(rng.range(0, 15));
      slot.fence_succ = 4'(rng.range(0, 15));
      slot.fence_tso  = rng.chance(10);
    end
    slot.pdst = preg_t'(rng.range(0, 255));
    slot.pc   = rng.next();
    return slot;
  endfunction

  function void decide_dispatch();
    int unsigned lq_free_now = LQ_DEPTH - int'(lq_age(m_tail, m_head));
    int unsigned sq_free_now = SQ_DEPTH - int'(sq_age(sq_tail_q, sq_head_q));
    int unsigned n_lq = 0;
    int unsigned n_sq = 0;
    logic        allowed;
    disp_slot_t  slot;
    vaddr_t      va;
    logic        gap;
    rob_op_t     op;

    for (int s = 0; s < DISP_WIDTH; s++) begin
      d_d1[s]    = '0;
      if (d1_we[s]) begin
        d_d1[s].lq_we  = d1_alloc[s].lq_we;
        d_d1[s].lq_ptr = d1_alloc[s].lq_ptr;
        d_d1[s].sq_we  = d1_alloc[s].sq_we;
        d_d1[s].sq_ptr = d1_alloc[s].sq_ptr;
        if (d1_alloc[s].lq_we && d1_alloc[s].slot.op == OP_LOAD && rng.chance(knobs.dep_pred)) begin
          sq_ptr_t older;
          if (pick_older_store(d1_alloc[s].slot.rob_id, older)) begin
            d_d1[s].dep_valid = 1'b1;
            d_d1[s].dep_sq    = older;
          end
        end
      end
    end
    d1_we = '0;

    for (int s = 0; s < DISP_WIDTH; s++) d_alloc[s] = '0;
    allowed = !d_flush && last_flush != cycle - 1 && !draining;
    if (!allowed) return;
    if (script_slots.size() == 0 && !(auto_dispatch && rng.chance(knobs.dispatch))) return;

    for (int s = 0; s < DISP_WIDTH; s++) begin
      if (script_slots.size() != 0) begin
        slot = script_slots[0];
        va   = script_va[0];
        gap  = script_gap[0];
      end else begin
        if (!auto_dispatch || rng.chance(20)) continue;
        slot = random_slot();
        va   = random_va(slot.size);
        gap  = rng.chance(knobs.gap_op);
        if (slot.op == OP_LR && rng.chance(3)) va[0] = 1'b1;
      end
      if (op_has_lq(slot.op) && n_lq + 1 > lq_free_now) break;
      if (op_has_sq(slot.op) && n_sq + 1 > sq_free_now) break;
      if (script_slots.size() != 0) begin
        void'(script_slots.pop_front());
        void'(script_va.pop_front());
        void'(script_gap.pop_front());
      end
      if (gap) begin
        op = '{rob_id: next_rob, has_lq: 0, lq_ptr: '0, has_sq: 0, sq_ptr: '0,
               ready_cycle: cycle + longint'(rng.range(1, 6))};
        rob.push_back(op);
        next_rob++;
      end
      slot.rob_id = next_rob;
      next_rob++;
      d_alloc[s].slot     = slot;
      d_alloc[s].ssit_idx = ssit_hash(slot.pc);
      d_alloc[s].lq_we    = op_has_lq(slot.op);
      d_alloc[s].sq_we    = op_has_sq(slot.op);
      d_alloc[s].lq_ptr   = lq_ptr_add(m_tail, n_lq);
      d_alloc[s].sq_ptr   = sq_ptr_add(sq_tail_q, n_sq);
      d_alloc[s].sq_tail  = sq_ptr_add(sq_tail_q, n_sq);
      if (op_has_lq(slot.op)) n_lq++;
      if (op_has_sq(slot.op)) n_sq++;
      d_alloc[s].lq_tail  = lq_ptr_add(m_tail, n_lq);
      op = '{rob_id: slot.rob_id, has_lq: d_alloc[s].lq_we, lq_ptr: d_alloc[s].lq_ptr,
             has_sq: d_alloc[s].sq_we, sq_ptr: d_alloc[s].sq_ptr, ready_cycle: 0};
      rob.push_back(op);
      alloc_log.push_back(op);
      if (d_alloc[s].lq_we) begin
        ent[d_alloc[s].lq_ptr.idx].vaddr = va;
      end
      d1_we[s]    = 1'b1;
      d1_alloc[s] = d_alloc[s];
    end
  endfunction

  // A live SQ store older than the given ROB id
  function automatic logic pick_older_store(rob_id_t rob_id, output sq_ptr_t older);
    int start = rng.range(0, SQ_DEPTH - 1);
    older = '0;
    for (int n = 0; n < SQ_DEPTH; n++) begin
      int i = (start + n) % SQ_DEPTH;
      if (sq[i].valid && !sq[i].committed
          && rob_age(sq[i].rob_id, d_rob_head) < rob_age(rob_id, d_rob_head)) begin
        older = sq[i].ptr;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Store address pipes: S1 pulse and S2 search
  // ===========================================================================

  function void decide_stores();
    for (int p = 0; p < ST_PIPES; p++) begin
      d_search[p] = '0;
      if (s1_valid[p]) begin
        int i = int'(s1_ptr[p].idx);
        if (sq_holds(s1_ptr[p]) && !(d_flush && rob_killed(sq[i].rob_id, d_flush_id, d_rob_head))) begin
          if (trace) $display("%0d: store search pipe %0d sq %0h rob %0h dw %0h", cycle, p, s1_ptr[p],
                              sq[i].rob_id, s1_dw[p]);
          d_search[p].valid    = 1'b1;
          d_search[p].sq_ptr   = s1_ptr[p];
          d_search[p].lq_tail  = sq[i].lq_tail;
          d_search[p].dw_addr  = s1_dw[p];
          d_search[p].mask     = s1_mask[p];
          d_search[p].ssit_idx = sq[i].ssit;
          sq[i].searched       = 1'b1;
          sq[i].search_cycle   = cycle;
          sq[i].dw_addr        = s1_dw[p];
          sq[i].mask           = s1_mask[p];
        end
      end
      s1_valid[p] = 1'b0;
    end

    for (int p = 0; p < ST_PIPES; p++) begin
      if (st_req[p]) begin
        st_req[p]   = 1'b0;
        s1_valid[p] = 1'b1;
        s1_ptr[p]   = st_req_ptr[p];
        s1_dw[p]    = st_req_dw[p];
        s1_mask[p]  = st_req_mask[p];
      end else if (auto_store && rng.chance(knobs.store_search)) begin
        int start = rng.range(0, SQ_DEPTH - 1);
        for (int n = 0; n < SQ_DEPTH; n++) begin
          int i = (start + n) % SQ_DEPTH;
          if (sq[i].valid && sq[i].store_only && !sq[i].addr_valid
              && !(p == 1 && s1_valid[0] && s1_ptr[0] == sq[i].ptr)) begin
            s1_valid[p] = 1'b1;
            s1_ptr[p]   = sq[i].ptr;
            pick_store_address(i, s1_dw[p], s1_mask[p]);
            break;
          end
        end
      end
      if (s1_valid[p]) begin
        sq[s1_ptr[p].idx].addr_valid = 1'b1;
        d_addr = 1'b1;
      end
    end
  endfunction

  function automatic void pick_store_address(int store, output dw_addr_t dw, output byte_mask_t mask);
    vaddr_t va = random_va(mem_size_e'(rng.range(0, 3)));
    dw   = {translate(va[63:12]), va[11:3]};
    mask = bytes_of(va[2:0], SIZE_B) | 8'(rng.range(0, 255));
    if (rng.chance(knobs.store_hit)) begin
      int start = rng.range(0, LQ_DEPTH - 1);
      for (int n = 0; n < LQ_DEPTH; n++) begin
        int i = (start + n) % LQ_DEPTH;
        if (live(i) && ent[i].slot.op == OP_LOAD
            && rob_age(ent[i].slot.rob_id, d_rob_head) > rob_age(sq[store].rob_id, d_rob_head)) begin
          dw   = entry_dw(i);
          mask = rng.chance(50) ? ent[i].mask : (ent[i].mask | 8'(rng.range(0, 255)));
          break;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Load pipes, modelled from the LQ side
  // ===========================================================================

  function automatic plan_t random_plan(int idx);
    plan_t       plan = empty_plan();
    int unsigned total;
    int unsigned roll;
    sq_ptr_t     older;
    logic        has_older = pick_older_store(ent[idx].slot.rob_id, older);

    plan.kind = PLAN_HIT;
    if (!ent[idx].translated) begin
      if (rng.range(0, 99) < knobs.w_tlb) begin
        plan.kind = PLAN_TLB;
        return plan;
      end
      if (rng.range(0, 199) < knobs.w_fault) begin
        plan.kind  = PLAN_FAULT;
        plan.cause = rng.chance(50) ? EXC_LOAD_PAGE : EXC_LOAD_ACCESS;
        return plan;
      end
    end
    if (ent[idx].slot.op == OP_LR) begin
      plan.kind  = misaligned(ent[idx].vaddr[2:0], ent[idx].slot.size) ? PLAN_FAULT : PLAN_HEAD;
      plan.cause = EXC_LOAD_MISALIGNED;
      return plan;
    end

    total = knobs.w_hit + knobs.w_miss + knobs.w_refuse + knobs.w_fwd_sq + knobs.w_fwd_csb
            + knobs.w_wait;
    roll  = rng.range(0, total - 1);
    if (roll < knobs.w_hit) plan.kind = PLAN_HIT;
    else if (roll < knobs.w_hit + knobs.w_miss) plan.kind = PLAN_MISS;
    else if (roll < knobs.w_hit + knobs.w_miss + knobs.w_refuse) plan.kind = PLAN_REFUSE;
    else if (roll < total - knobs.w_wait - knobs.w_fwd_csb) plan.kind = has_older ? PLAN_FWD_SQ : PLAN_HIT;
    else if (roll < total - knobs.w_wait) plan.kind = PLAN_FWD_CSB;
    else plan.kind = PLAN_WAIT;
    plan.fwd_sq = older;

    if (plan.kind == PLAN_WAIT) begin
      case (rng.range(0, 4))
        0: plan.reason = WAIT_DEP;
        1: plan.reason = WAIT_ADDR;
        2: plan.reason = WAIT_DATA;
        3: plan.reason = WAIT_SQ;
        default: plan.reason = WAIT_CSB;
      endcase
      if (plan.reason == WAIT_DEP && ent[idx].dep_valid) older = ent[idx].dep_sq;
      else if (plan.reason == WAIT_DEP && !has_older) plan.reason = WAIT_ADDR;
      if ((plan.reason == WAIT_DATA || plan.reason == WAIT_SQ) && !has_older) plan.reason = WAIT_CSB;
      plan.wait_sq   = older;
      plan.wait_csb  = csb_idx_t'(rng.range(0, CSB_DEPTH - 1));
      plan.l2_report = plan.reason == WAIT_DEP || plan.reason == WAIT_ADDR
                       || (plan.reason == WAIT_SQ && rng.chance(50));
    end
    plan.also_miss = rng.chance(knobs.also_miss);
    return plan;
  endfunction

  // Outcome of a pass in the priority order of L3
  function automatic void outcome(pass_t ps, output logic done, output ld_wait_e reason,
                                  output logic wake_now);
    done     = 1'b0;
    reason   = WAIT_NONE;
    wake_now = 1'b0;
    case (1'b1)
      ps.plan.kind == PLAN_FAULT: reason = WAIT_HEAD;
      ps.plan.kind == PLAN_TLB: begin
        reason   = WAIT_TLB;
        wake_now = ps.seen_refill;
      end
      ps.plan.kind == PLAN_HEAD: reason = WAIT_HEAD;
      ps.barrier_hit: reason = WAIT_BARRIER;
      ps.plan.kind == PLAN_WAIT: begin
        reason   = ps.plan.reason;
        wake_now = (reason == WAIT_ADDR) && ps.seen_addr;
      end
      ps.plan.kind == PLAN_FWD_SQ || ps.plan.kind == PLAN_FWD_CSB: done = !ps.inv_hit;
      ps.blocked || ps.plan.kind == PLAN_REFUSE: begin
        reason   = WAIT_MSHR;
        wake_now = ps.seen_mshr;
      end
      ps.plan.kind == PLAN_HIT: done = !ps.inv_hit;
      ps.plan.kind == PLAN_MISS: reason = ps.inv_hit ? WAIT_NONE : WAIT_MISS;
      default: done = 1'b1;
    endcase
  endfunction

  function automatic logic pass_inv_hit(pass_t ps);
    return d_inv && ps.translated && {ps.ppn, ps.offset[11:6]} == d_inv_line
           && ps.rob_id != d_rob_head;
  endfunction

  function automatic logic l3_parks(int p);
    return vif.l3_take[p].valid
           && !(vif.l3_take[p].take || (vif.l3_take[p].take_rsp && vif.l3_take[p].rsp));
  endfunction

  function automatic logic pass_live(int p, int s);
    return pipe[p][s].valid && !pipe[p][s].killed;
  endfunction

  function void advance_pipes();
    logic [LQ_DEPTH-1:0] taken = '0;
    logic                done;
    ld_wait_e            reason;
    logic                wake_now;

    for (int p = 0; p < LD_PIPES; p++) begin
      pass_t ps = empty_pass();
      int    idx = -1;

      for (int s = 4; s > 0; s--) pipe[p][s] = pipe[p][s-1];

      // L0: the replay of the LQ, otherwise an issue from the scheduler
      if (vif.replay[p].valid) begin
        idx = int'(vif.replay[p].lq_ptr.idx);
        if (!live(idx) || ent[idx].ptr != vif.replay[p].lq_ptr || ent[idx].state != ST_PARK) idx = -1;
        else ps.replay = 1'b1;
      end else if (vif.issue_ready[p]) begin
        while (issue_req[p].size() != 0 && idx < 0) begin
          int i = int'(issue_req[p][0].idx);
          if (live(i) && ent[i].ptr == issue_req[p][0] && ent[i].state == ST_IDLE
              && ent[i].alloc_cycle + 2 <= cycle && !taken[i]) begin
            idx = i;
            void'(issue_req[p].pop_front());
          end else if (!live(i) || ent[i].ptr != issue_req[p][0] || ent[i].state != ST_IDLE) begin
            void'(issue_req[p].pop_front());
          end else begin
            break;
          end
        end
        if (idx < 0 && auto_issue && rng.chance(knobs.issue)) begin
          int start = rng.range(0, LQ_DEPTH - 1);
          for (int n = 0; n < LQ_DEPTH; n++) begin
            int i = (start + n) % LQ_DEPTH;
            if (live(i) && ent[i].state == ST_IDLE && !taken[i] && ent[i].alloc_cycle + 2 <= cycle
                && (ent[i].slot.op == OP_LOAD || ent[i].slot.op == OP_LR)) begin
              idx = i;
              break;
            end
          end
        end
      end
      if (idx >= 0) begin
        taken[idx]    = 1'b1;
        ps.valid      = 1'b1;
        ps.ptr        = ent[idx].ptr;
        ps.rob_id     = ent[idx].slot.rob_id;
        ps.op         = ent[idx].slot.op;
        ps.l0_cycle   = cycle;
        ps.plan       = (forced[idx].size() != 0) ? forced[idx].pop_front() : random_plan(idx);
        ps.translated = ps.plan.kind != PLAN_TLB && ps.plan.kind != PLAN_FAULT;
        ps.ppn        = translate(ent[idx].vaddr[63:12]);
        ps.offset     = ent[idx].vaddr[11:0];
        ps.mask       = bytes_of(ent[idx].vaddr[2:0], ent[idx].slot.size);
        ent[idx].state = ST_PIPE;
        if (ps.replay) n_replay++;
      end
      pipe[p][0] = ps;
      vif.rd_ptr[p] = ps.valid ? ps.ptr : '0;

      // L3 response: a miss owes miss data even if the load is flushed later
      if (pass_live(p, 3)) begin
        outcome(pipe[p][3], done, reason, wake_now);
        if (pipe[p][3].op == OP_LOAD && pipe[p][3].translated && !pipe[p][3].blocked
            && !pipe[p][3].barrier_hit && (pipe[p][3].plan.kind == PLAN_MISS
            || (pipe[p][3].plan.also_miss && (pipe[p][3].plan.kind == PLAN_WAIT
                || pipe[p][3].plan.kind == PLAN_FWD_SQ || pipe[p][3].plan.kind == PLAN_FWD_CSB)))) begin
          pipe[p][3].owed_set = 1'b1;
          fills.push_back('{id: pipe[p][3].ptr.idx, data: rng.next(),
                            ready: cycle + longint'(rng.range(knobs.fill_min, knobs.fill_max)), stale: 1'b0});
        end
      end

      // Flush of this cycle, and of the previous one for L0
      for (int s = 0; s < 5; s++) begin
        if (pass_live(p, s) && d_flush && rob_killed(pipe[p][s].rob_id, d_flush_id, d_rob_head)) begin
          pipe[p][s].killed     = 1'b1;
          pipe[p][s].kill_cycle = cycle;
        end
      end

      // L1: owed index, online and barrier
      if (pass_live(p, 1)) begin
        pipe[p][1].blocked = m_owed[pipe[p][1].ptr.idx] || !d_online;
        pipe[p][1].barrier_hit = vif.barrier.valid && pipe[p][1].op == OP_LOAD
                                 && lq_age(pipe[p][1].ptr, m_head) > lq_age(vif.barrier.lq_ptr, m_head);
      end
      for (int s = 1; s < 5; s++) begin
        pipe[p][s].seen_refill |= d_refill;
        pipe[p][s].seen_mshr   |= d_mshr || (d_online && !d_online_q);
        pipe[p][s].seen_addr   |= d_addr;
      end

      // L2 and L3: invalidation check of the pipe
      for (int s = 2; s < 4; s++) begin
        if (pass_live(p, s) && pass_inv_hit(pipe[p][s])) pipe[p][s].inv_hit = 1'b1;
      end

      // L2 outputs
      vif.l2[p]      = '0;
      vif.l2_wait[p] = 1'b0;
      if (pass_live(p, 2)) begin
        ld_l2_t l2 = '0;
        l2.valid      = 1'b1;
        l2.lq_ptr     = pipe[p][2].ptr;
        l2.translated = pipe[p][2].translated;
        l2.ppn        = pipe[p][2].ppn;
        l2.offset     = pipe[p][2].offset;
        l2.mask       = pipe[p][2].mask;
        vif.l2[p]      = l2;
        if (trace) $display("%0d: L2 pipe %0d entry %0d rob %0h translated %b offset %0h mask %0h", cycle, p,
                            l2.lq_ptr.idx, pipe[p][2].rob_id, l2.translated, l2.offset, l2.mask);
        vif.l2_wait[p] = pipe[p][2].translated && pipe[p][2].plan.kind == PLAN_WAIT
                         && pipe[p][2].plan.l2_report && !pipe[p][2].barrier_hit;
      end

      // L3 take report, split at random between its early and response terms
      vif.l3_take[p]          = '0;
      vif.l3_take[p].take     = take_rng.chance(50);
      vif.l3_take[p].take_rsp = take_rng.chance(50);
      vif.l3_take[p].rsp      = take_rng.chance(50);
      if (pass_live(p, 3)) begin
        outcome(pipe[p][3], done, reason, wake_now);
        vif.l3_take[p].valid  = 1'b1;
        vif.l3_take[p].lq_ptr = pipe[p][3].ptr;
        if (done || reason == WAIT_MISS) begin
          if (!(vif.l3_take[p].take_rsp && vif.l3_take[p].rsp)) vif.l3_take[p].take = 1'b1;
        end else begin
          vif.l3_take[p].take = 1'b0;
          if (vif.l3_take[p].take_rsp) vif.l3_take[p].rsp = 1'b0;
        end
      end

      // L4 outcome. The pipe shows the pass that the flush of this cycle kills
      // with the valid low and its outcome fields, and its pass valid high.
      vif.l4[p]      = '0;
      vif.l4_pass[p] = 1'b0;
      if (pipe[p][4].valid) begin
        ld_l4_t l4 = '0;
        pass_t  ps4 = pipe[p][4];
        outcome(ps4, done, reason, wake_now);
        l4.lq_ptr   = ps4.ptr;
        l4.owed_set = ps4.owed_set;
        vif.l4_pass[p] = !ps4.killed || (ps4.kill_cycle == cycle);
        if (vif.l4_pass[p]) begin
          l4.valid       = !ps4.killed;
          l4.done        = done;
          l4.wait_reason = done ? WAIT_NONE : reason;
          l4.wake_now    = wake_now;
          l4.wait_sq     = ps4.plan.wait_sq;
          l4.wait_csb    = ps4.plan.wait_csb;
          l4.fwd_valid   = done && ps4.plan.kind == PLAN_FWD_SQ;
          l4.fwd_csb     = done && ps4.plan.kind == PLAN_FWD_CSB;
          l4.fwd_sq      = ps4.plan.fwd_sq;
          l4.dep_waited  = ps4.replay && ent[ps4.ptr.idx].dep_valid;
          if (ps4.plan.kind == PLAN_FAULT || ps4.plan.kind == PLAN_TLB) begin
            l4.tval = ent[ps4.ptr.idx].vaddr;
          end
          if (ps4.plan.kind == PLAN_FAULT) begin
            l4.exc   = 1'b1;
            l4.cause = ps4.plan.cause;
          end
        end
        if (vif.l4_pass[p] || l4.owed_set) vif.l4[p] = l4;
      end
    end
  endfunction

  // ===========================================================================
  // Outputs that follow this cycle's inputs
  // ===========================================================================

  logic   busy_q;
  logic   fill_taken;
  logic   late_taken;

  function void check_comb_outputs();
    lq_rd_t rd;
    int     idx;
    logic   found;

    // L0 read port
    for (int p = 0; p < LD_PIPES; p++) begin
      if (!pipe[p][0].valid) continue;
      idx = int'(pipe[p][0].ptr.idx);
      rd  = vif.rd[p];
      if (rd.op != ent[idx].slot.op || rd.size != ent[idx].slot.size || rd.pdst != ent[idx].slot.pdst
          || rd.rob_id != ent[idx].slot.rob_id || rd.is_unsigned != ent[idx].slot.is_unsigned
          || rd.sq_tail != ent[idx].sq_tail || rd.dep_valid != ent[idx].dep_valid
          || (ent[idx].dep_valid && rd.dep_sq != ent[idx].dep_sq))
        error($sformatf("read port %0d, entry %0d: operation fields differ", p, idx));
      if (rd.translated != ent[idx].translated)
        error($sformatf("read port %0d, entry %0d: translated %b, expected %b", p, idx,
                        rd.translated, ent[idx].translated));
      else if (ent[idx].addr_known
               && (rd.offset != ent[idx].offset
                   || (ent[idx].translated && rd.page[PPN_W-1:0] != ent[idx].page[PPN_W-1:0])
                   || (!ent[idx].translated && rd.page != ent[idx].page)))
        error($sformatf("read port %0d, entry %0d: address %0h/%0h, expected %0h/%0h", p, idx,
                        rd.page, rd.offset, ent[idx].page, ent[idx].offset));
    end

    // Miss data waits behind a result of the ordering unit
    if (order_req.busy && vif.fill_ready) error("miss data ready high while the ordering unit is busy");
    if (!order_req.busy && !busy_q && cycle > reset_release && !vif.fill_ready)
      error("miss data ready low with the late port free");
    busy_q = order_req.busy;
    if (order_req.valid && !vif.late_gnt) error("ordering unit result not granted the late port");
    fill_taken = d_fill && vif.fill_ready;
    late_taken = order_req.valid && vif.late_gnt;
    if (fill_taken) fill_hold = 1'b0;
    if (late_taken) begin
      late_exp.push_back('{first: cycle, last: cycle + 1, wb: order_req.wb, maybe: 1'b0,
                           from_fill: 1'b0, ptr: m_head});
      order_state = 2;
    end

    // Late port against the expected results
    if (vif.late_wb_valid) begin
      if (trace) $display("%0d: late writeback rob %0h", cycle, vif.late_wb.rob_id);
      late_cycle.push_back(cycle);
      late_seen.push_back(vif.late_wb);
      found = 1'b0;
      for (int k = 0; k < late_exp.size(); k++) begin
        if (late_exp[k].first <= cycle && cycle <= late_exp[k].last && late_exp[k].wb == vif.late_wb) begin
          late_exp.delete(k);
          found = 1'b1;
          break;
        end
      end
      if (!found)
        error($sformatf("unexpected late writeback ROB id %0h pdst %0h data %016h", vif.late_wb.rob_id,
                        vif.late_wb.pdst, vif.late_wb.data));
    end
    for (int k = late_exp.size() - 1; k >= 0; k--) begin
      if (late_exp[k].last <= cycle) begin
        idx = int'(late_exp[k].ptr.idx);
        if (!late_exp[k].maybe && !(d_flush && d_killed[idx] && late_exp[k].from_fill))
          error($sformatf("missing late writeback for ROB id %0h", late_exp[k].wb.rob_id));
        late_exp.delete(k);
      end
    end
  endfunction

  // ===========================================================================
  // Replay request candidates of this cycle
  // ===========================================================================

  function void add_cand(int idx, logic must, logic from_store, logic from_inv, sq_ptr_t store,
                         ssit_idx_t store_ssit, int src_pipe = -1, int src_stage = 0);
    for (int k = 0; k < cands.size(); k++) begin
      if (cands[k].ptr == ent[idx].ptr) begin
        cands[k].must |= must;
        cands[k].from_inv |= from_inv;
        if (from_store) begin
          if (!cands[k].from_store || sqa(store) > sqa(cands[k].store_ptr)) begin
            cands[k].store_ptr  = store;
            cands[k].store_ssit = store_ssit;
          end
          cands[k].from_store = 1'b1;
        end
        return;
      end
    end
    cands.push_back('{ptr: ent[idx].ptr, rob_id: ent[idx].slot.rob_id, must: must,
                      from_store: from_store, from_inv: from_inv, store_ptr: store,
                      store_ssit: store_ssit, load_ssit: ent[idx].ssit, src_pipe: src_pipe,
                      src_stage: src_stage});
  endfunction

  // Stage of the entry in a pipe this cycle, -1 when in none
  function automatic int stage_of(int idx, output int pipe_no);
    pipe_no = -1;
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int s = 0; s < 5; s++) begin
        if (pass_live(p, s) && pipe[p][s].ptr == ent[idx].ptr) begin
          pipe_no = p;
          return s;
        end
      end
    end
    return -1;
  endfunction

  function void compute_cands();
    logic     done;
    ld_wait_e reason;
    logic     wake_now;
    int       stage;
    int       p;
    logic     must;

    cands.delete();

    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (!live(i) || d_retiring[i] || d_killed[i]) continue;
      stage = stage_of(i, p);

      // Store violation search
      for (int s = 0; s < ST_PIPES; s++) begin
        st_search_t srch = d_search[s];
        if (!srch.valid || lq_age(ent[i].ptr, m_head) < lq_age(srch.lq_tail, m_head)) continue;
        if (entry_dw(i) != srch.dw_addr || (ent[i].mask & srch.mask) == '0) continue;
        // LRs never take data from the search. A pass in L2 or L3 that takes
        // no data is dropped when the request is settled in the next cycle.
        if (ent[i].slot.op != OP_LOAD) continue;
        must = 1'b1;
        if (stage == 2) begin
          if (pipe[p][2].translated && !vif.l2_wait[p])
            add_cand(i, 1'b1, 1'b1, 1'b0, srch.sq_ptr, srch.ssit_idx, p, 2);
          continue;
        end
        if (!ent[i].search_finished) continue;
        if (stage == 3) begin
          if (l3_parks(p)) continue;
          if (pipe[p][3].plan.kind == PLAN_FWD_SQ && sq_holds(pipe[p][3].plan.fwd_sq)
              && sqa(pipe[p][3].plan.fwd_sq) >= sqa(srch.sq_ptr)) must = 1'b0;
        end
        if (stage == 4) begin
          outcome(pipe[p][4], done, reason, wake_now);
          if (!done && reason != WAIT_MISS) continue;
          if (done && pipe[p][4].plan.kind == PLAN_FWD_SQ && sq_holds(pipe[p][4].plan.fwd_sq)
              && sqa(pipe[p][4].plan.fwd_sq) >= sqa(srch.sq_ptr)) must = 1'b0;
        end
        if (ent[i].state == ST_DONE && ent[i].fwd_valid && sq_holds(ent[i].fwd_sq)
            && sqa(ent[i].fwd_sq) >= sqa(srch.sq_ptr)) continue;
        add_cand(i, must, 1'b1, 1'b0, srch.sq_ptr, srch.ssit_idx, stage == 3 ? p : -1, stage);
      end

      // Invalidation of a written-back load
      if (d_inv && ent[i].search_finished && ent[i].slot.rob_id != d_rob_head
          && entry_line(i) == d_inv_line && ent[i].slot.op == OP_LOAD) begin
        done = ent[i].state == ST_DONE;
        if (stage == 4) outcome(pipe[p][4], done, reason, wake_now);
        if (done && mem_model == MM_RVTSO) add_cand(i, 1'b1, 1'b0, 1'b1, '0, '0);
      end
    end

    // RVWMO: an older load in L2 overlaps the bytes of a marked load
    if (mem_model == MM_RVWMO) begin
      for (int q = 0; q < LD_PIPES; q++) begin
        if (!pass_live(q, 2) || !pipe[q][2].translated) continue;
        for (int i = 0; i < LQ_DEPTH; i++) begin
          if (!live(i) || d_retiring[i] || d_killed[i] || !ent[i].marked) continue;
          if (lq_age(ent[i].ptr, m_head) <= lq_age(pipe[q][2].ptr, m_head)) continue;
          if (ent[i].vaddr[11:3] != pipe[q][2].offset[11:3] || (ent[i].mask & pipe[q][2].mask) == '0)
            continue;

          if (entry_dw(i) != {pipe[q][2].ppn, pipe[q][2].offset[11:3]}) continue;
          add_cand(i, pipe[q][2].op == OP_LOAD, 1'b0, 1'b1, '0, '0);
        end
      end
    end
  endfunction

  function void trace_cands();
    foreach (cands[k])
      $display("%0d: candidate entry %0d rob %0h must %b store %b inv %b", cycle, cands[k].ptr.idx,
               cands[k].rob_id, cands[k].must, cands[k].from_store, cands[k].from_inv);
  endfunction

  // Younger marked loads that a late-port result overlaps. A result that may
  // squash them without owing a request adds them as candidates only.
  function void late_trigger(int writer, longint deadline, bit owed = 1'b1);
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (!live(i) || !ent[i].marked || d_killed[i]) continue;
      if (lq_age(ent[i].ptr, m_head) <= lq_age(ent[writer].ptr, m_head)) continue;
      if ((ent[i].mask & ent[writer].mask) == '0) continue;
      if (entry_dw(i) != entry_dw(writer)) continue;
      add_cand(i, 1'b0, 1'b0, 1'b1, '0, '0);
      if (!owed) continue;
      obligs.push_back('{ptr: ent[i].ptr, rob_id: ent[i].slot.rob_id, deadline: deadline,
                         fresh_mark: mark_cycle[i] >= deadline - 2});
    end
  endfunction

  // ===========================================================================
  // Model update at the end of the cycle
  // ===========================================================================

  // Wake condition of a parked entry from this cycle's inputs
  function automatic logic wake_cond(int idx, logic strict);
    sq_ptr_t x = ent[idx].wait_sq;
    int      b;
    case (ent[idx].reason)
      WAIT_NONE:    return 1'b1;
      WAIT_DEP:     return !sq_holds(x) || sq[x.idx].set_resolved;
      WAIT_ADDR:    return d_addr;
      WAIT_DATA:    return !sq_holds(x) || sq[x.idx].data_valid;
      WAIT_SQ:      return !sq_holds(x);
      WAIT_CSB:     return !csb_bits[ent[idx].wait_csb];
      WAIT_BARRIER: begin
        b = oldest_barrier();
        return b < 0 || age(ent[b].ptr) > age(ent[idx].ptr);
      end
      WAIT_TLB:     return d_refill;
      WAIT_MSHR:    return d_mshr || (d_online && !d_online_q)
                           || ((ent[idx].blocked || !strict) && !m_owed[idx] && d_online);
      default:      return 1'b0;
    endcase
  endfunction

  function void update();
    logic     done;
    ld_wait_e reason;
    logic     wake_now;
    int       idx;
    lq_ptr_t  oldest_kill;
    logic     any_kill;
    logic [LQ_DEPTH-1:0] owed_next = m_owed;

    // Wake conditions of loads parked in earlier cycles. The replay must
    // follow within three cycles of the event, four behind the registered
    // barrier. That is one cycle more than a ready entry in the next cycle
    // gives, so the latency itself is left to wake_level_latency.
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (!live(i) || ent[i].state != ST_PARK || ent[i].park_cycle >= cycle) continue;
      if (ent[i].maybe_fill >= 0) continue;
      if (ent[i].ready_may < 0 && wake_cond(i, 1'b0)) ent[i].ready_may = cycle + 1;
      if (ent[i].ready_sure < 0 && wake_cond(i, 1'b1))
        ent[i].ready_sure = cycle + ((ent[i].reason == WAIT_BARRIER) ? 4 : 3);
    end

    // Invalidation: drop flags and RVWMO marks
    if (d_inv) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        int p;
        int stage;
        if (!live(i) || d_retiring[i] || d_killed[i] || !ent[i].search_finished) continue;
        if (ent[i].slot.rob_id == d_rob_head || entry_line(i) != d_inv_line) continue;
        stage = stage_of(i, p);
        done  = ent[i].state == ST_DONE;
        if (stage == 4) outcome(pipe[p][4], done, reason, wake_now);
        if (done) begin
          if (mem_model == MM_RVWMO && ent[i].slot.op == OP_LOAD) begin
            if (trace) $display("%0d: entry %0d rob %0h marked, offset %0h mask %0h", cycle, i,
                                ent[i].slot.rob_id, ent[i].vaddr[11:0], ent[i].mask);
            ent[i].marked = 1'b1;
            mark_cycle[i] = cycle;
            n_marks++;
          end
        end else begin
          ent[i].drop   = DROP_YES;
          drop_cycle[i] = cycle;
          n_drops++;
        end
      end
    end

    // L2 address write and L4 outcomes
    for (int p = 0; p < LD_PIPES; p++) begin
      if (pass_live(p, 2) && pipe[p][2].translated) begin
        idx = int'(pipe[p][2].ptr.idx);
        ent[idx].translated      = 1'b1;
        ent[idx].addr_known      = 1'b1;
        ent[idx].page            = vpn_t'(pipe[p][2].ppn);
        ent[idx].offset          = pipe[p][2].offset;
        ent[idx].search_finished = 1'b1;
      end
      if (pipe[p][4].valid && pipe[p][4].owed_set) owed_next[pipe[p][4].ptr.idx] = 1'b1;
      if (!pass_live(p, 4)) continue;
      idx = int'(pipe[p][4].ptr.idx);
      if (!live(idx) || ent[idx].ptr != pipe[p][4].ptr || ent[idx].state != ST_PIPE) begin
        error($sformatf("testbench: L4 for entry %0d that is not in a pipe", idx));
        continue;
      end
      outcome(pipe[p][4], done, reason, wake_now);
      if (done) begin
        ent[idx].state      = ST_DONE;
        ent[idx].done_cycle = cycle;
        ent[idx].fwd_valid  = pipe[p][4].plan.kind == PLAN_FWD_SQ;
        ent[idx].fwd_csb    = pipe[p][4].plan.kind == PLAN_FWD_CSB;
        ent[idx].fwd_sq     = pipe[p][4].plan.fwd_sq;
        last_progress       = cycle;
      end else begin
        n_parks++;
        if (trace) $display("%0d: entry %0d parks with %s, wake now %b", cycle, idx, reason.name(), wake_now);
        ent[idx].state      = ST_PARK;
        ent[idx].reason     = reason;
        ent[idx].wait_sq    = pipe[p][4].plan.wait_sq;
        ent[idx].wait_csb   = pipe[p][4].plan.wait_csb;
        ent[idx].blocked    = pipe[p][4].blocked;
        ent[idx].park_cycle = cycle;
        ent[idx].ready_may  = -1;
        ent[idx].ready_sure = -1;
        ent[idx].maybe_fill = -1;
        if (wake_now || reason == WAIT_NONE) begin
          ent[idx].ready_may  = cycle + 1;
          ent[idx].ready_sure = cycle + 2;
        end else if (wake_cond(idx, 1'b0)) begin
          ent[idx].ready_may  = cycle + 1;
        end
        if (reason != WAIT_MISS && reason != WAIT_HEAD) ent[idx].search_finished = 1'b0;
        if (pipe[p][4].plan.kind == PLAN_TLB || pipe[p][4].plan.kind == PLAN_FAULT) begin
          ent[idx].translated = 1'b0;
          ent[idx].addr_known = 1'b1;
          ent[idx].page       = ent[idx].vaddr[63:12];
          ent[idx].offset     = ent[idx].vaddr[11:0];
        end
        if (pipe[p][4].plan.kind == PLAN_FAULT) begin
          ent[idx].exc   = 1'b1;
          ent[idx].cause = pipe[p][4].plan.cause;
          ent[idx].tval  = ent[idx].vaddr;
        end
      end
      if (ent[idx].drop != DROP_NO && drop_cycle[idx] < cycle) ent[idx].drop = DROP_MAYBE;
    end

    // Miss data
    if (fill_taken && !fill_cur.stale && d_online) begin
      idx = int'(fill_cur.id);
      if (trace) $display("%0d: miss data for index %0d, state %s reason %s offset %0h", cycle, idx,
                          ent[idx].state.name(), ent[idx].reason.name(), ent[idx].vaddr[11:0]);
      owed_next[idx] = 1'b0;
      if (live(idx) && ent[idx].state == ST_PARK && ent[idx].reason == WAIT_MISS
          && ent[idx].park_cycle < cycle && !d_killed[idx]) begin
        logic head_load = ent[idx].slot.rob_id == d_rob_head;
        logic inv_now   = d_inv && entry_line(idx) == d_inv_line;
        wb_t  wb;
        wb.pdst   = ent[idx].slot.pdst;
        wb.rob_id = ent[idx].slot.rob_id;
        wb.data   = format_load(fill_cur.data, ent[idx].vaddr[2:0], ent[idx].slot.size,
                                ent[idx].slot.is_unsigned);
        if (!head_load && (ent[idx].drop == DROP_YES || inv_now)) begin
          // Dropped miss data of the LQ head counts for the marked-load compare
          if (mem_model == MM_RVWMO && idx == int'(m_head.idx)) late_trigger(idx, cycle + 2, 1'b0);
          ent[idx].reason          = WAIT_NONE;
          ent[idx].ready_may       = cycle + 1;
          ent[idx].ready_sure      = cycle + 2;
          ent[idx].search_finished = 1'b0;
          ent[idx].drop            = DROP_NO;
          n_fill_drop++;
        end else if (!head_load && ent[idx].drop == DROP_MAYBE) begin
          ent[idx].maybe_fill = cycle;
          late_exp.push_back('{first: cycle + 1, last: cycle + 1, wb: wb, maybe: 1'b1,
                               from_fill: 1'b1, ptr: ent[idx].ptr});
        end else begin
          ent[idx].state      = ST_DONE;
          ent[idx].done_cycle = cycle + 1;
          ent[idx].drop       = DROP_NO;
          late_exp.push_back('{first: cycle + 1, last: cycle + 1, wb: wb, maybe: 1'b0,
                               from_fill: 1'b1, ptr: ent[idx].ptr});
          if (mem_model == MM_RVWMO) late_trigger(idx, cycle + 2);
          n_fill_wb++;
          last_progress = cycle;
        end
      end
    end

    // Result of the ordering unit and the head done mark
    if (late_taken && mem_model == MM_RVWMO && live(int'(m_head.idx)) && ent[m_head.idx].slot.op == OP_LR)
      late_trigger(int'(m_head.idx), cycle + 2);
    if (d_head_done && live(int'(m_head.idx)) && !d_killed[m_head.idx]) begin
      ent[m_head.idx].state      = ST_DONE;
      ent[m_head.idx].done_cycle = cycle + 1;
      last_progress              = cycle;
    end

    // D1 dependence
    for (int s = 0; s < DISP_WIDTH; s++) begin
      if (d_d1[s].lq_we && live(int'(d_d1[s].lq_ptr.idx)) && ent[d_d1[s].lq_ptr.idx].ptr == d_d1[s].lq_ptr) begin
        ent[d_d1[s].lq_ptr.idx].dep_valid = d_d1[s].dep_valid;
        ent[d_d1[s].lq_ptr.idx].dep_sq    = d_d1[s].dep_sq;
      end
    end

    // Retirement
    for (int k = 0; k < d_retire_ops; k++) begin
      rob_op_t op = rob.pop_front();
      if (op.has_lq) begin
        ent[op.lq_ptr.idx].state = ST_FREE;
        n_retire++;
      end
      if (op.has_sq && sq_holds(op.sq_ptr)) sq[op.sq_ptr.idx].committed = 1'b1;
      last_progress = cycle;
    end
    m_head = lq_ptr_add(m_head, d_retire);

    // Flush: kill, and walk back the tail in the next cycle
    any_kill = 1'b0;
    if (d_flush) begin
      last_flush = cycle;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (!d_killed[i]) continue;
        ent[i].state  = ST_FREE;
        kill_cycle[i] = cycle;
        forced[i].delete();
        if (!any_kill || age(ent[i].ptr) < age(oldest_kill)) oldest_kill = ent[i].ptr;
        any_kill = 1'b1;
      end
      for (int k = rob.size() - 1; k >= 0; k--) begin
        if (rob_killed(rob[k].rob_id, d_flush_id, d_rob_head)) rob.delete(k);
      end
      for (int k = flush_rob.size() - 1; k >= 0; k--) begin
        if (rob_killed(flush_rob[k], d_flush_id, d_rob_head)) begin
          flush_rob.delete(k);
          flush_due.delete(k);
        end
      end
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (sq[i].valid && !sq[i].committed && rob_killed(sq[i].rob_id, d_flush_id, d_rob_head)) begin
          sq[i].valid = 1'b0;
          if (sq_age(sq[i].ptr, sq_head_q) < sq_age(sq_tail_q, sq_head_q)) sq_tail_q = sq[i].ptr;
        end
      end
      next_rob = d_flush_id;
      if (order_state == 2 && !live(int'(m_head.idx))) order_state = 0;
    end

    // Walk-back of an earlier flush, then this cycle's allocation
    if (walk_at == cycle) begin
      m_tail  = walk_ptr;
      walk_at = -1;
    end
    if (walk_at_next == cycle + 1) begin
      walk_at      = walk_at_next;
      walk_ptr     = walk_ptr_next;
      walk_at_next = -1;
    end
    if (any_kill) begin
      if (walk_at == cycle + 1) begin
        walk_at_next  = cycle + 2;
        walk_ptr_next = oldest_kill;
      end else begin
        walk_at  = cycle + 1;
        walk_ptr = oldest_kill;
      end
    end

    for (int s = 0; s < DISP_WIDTH; s++) begin
      disp_alloc_t a = d_alloc[s];
      if (a.sq_we) begin
        sq[a.sq_ptr.idx] = '{valid: 1'b1, ptr: a.sq_ptr, rob_id: a.slot.rob_id,
                             store_only: !a.lq_we, lq_tail: a.lq_tail, ssit: a.ssit_idx,
                             default: '0};
        sq_tail_q = sq_ptr_add(a.sq_ptr, 1);
      end
      if (!a.lq_we) continue;
      idx = int'(a.lq_ptr.idx);
      ent[idx].state           = ST_IDLE;
      ent[idx].ptr             = a.lq_ptr;
      ent[idx].slot            = a.slot;
      ent[idx].ssit            = a.ssit_idx;
      ent[idx].barrier         = is_barrier(a.slot);
      ent[idx].sq_tail         = a.sq_tail;
      ent[idx].dep_valid       = 1'b0;
      ent[idx].dep_sq          = '0;
      ent[idx].alloc_cycle     = cycle;
      ent[idx].ppn             = translate(ent[idx].vaddr[63:12]);
      ent[idx].mask            = bytes_of(ent[idx].vaddr[2:0], a.slot.size);
      ent[idx].translated      = 1'b0;
      ent[idx].addr_known      = 1'b0;
      ent[idx].page            = '0;
      ent[idx].offset          = '0;
      ent[idx].reason          = WAIT_NONE;
      ent[idx].park_cycle      = -1;
      ent[idx].ready_may       = -1;
      ent[idx].ready_sure      = -1;
      ent[idx].maybe_fill      = -1;
      ent[idx].search_finished = 1'b0;
      ent[idx].fwd_valid       = 1'b0;
      ent[idx].fwd_csb         = 1'b0;
      ent[idx].drop            = DROP_NO;
      ent[idx].marked          = 1'b0;
      ent[idx].exc             = 1'b0;
      ent[idx].squash_seen     = 1'b0;
      m_tail = lq_ptr_add(a.lq_ptr, 1);
      n_alloc++;
    end

    m_owed = owed_next;
  endfunction

  // ===========================================================================
  // Directed mode
  // ===========================================================================

  // Every source waits for the test, except retirement and the ordering unit
  function void quiet();
    auto_dispatch = 1'b0;
    auto_issue    = 1'b0;
    auto_flush    = 1'b0;
    auto_inv      = 1'b0;
    auto_store    = 1'b0;
    auto_fill     = 1'b0;
    auto_pulses   = 1'b0;
    auto_csb      = 1'b0;
    knobs.sq_data    = 0;
    knobs.sq_resolve = 0;
    knobs.sq_leave   = 100;
    store_search_needed = 1'b0;
    knobs.late_busy  = 0;
    knobs.csb_set    = 0;
    knobs.csb_clear  = 0;
    knobs.w_miss     = 0;
    knobs.w_refuse   = 0;
    knobs.w_fwd_sq   = 0;
    knobs.w_fwd_csb  = 0;
    knobs.w_wait     = 0;
    knobs.w_tlb      = 0;
    knobs.w_fault    = 0;
    knobs.also_miss  = 0;
    knobs.fill_min   = 2;
    knobs.fill_max   = 2;
  endfunction

  // ===========================================================================
  // End of a test
  // ===========================================================================

  // Stop new work and let every operation retire
  task automatic drain(int unsigned limit);
    longint start = cycle;
    draining = 1'b1;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      sq[i].data_valid   = sq[i].valid;
      sq[i].set_resolved = sq[i].valid;
    end
    csb_bits = '0;
    auto_order = 1'b1;
    while ((rob.size() != 0 || lq_age(m_tail, m_head) != 0) && cycle - start < longint'(limit)) step();
    cycles(8);
    draining = 1'b0;
    if (rob.size() != 0 || lq_age(m_tail, m_head) != 0)
      error($sformatf("drain: %0d operations left after %0d cycles", rob.size(), limit));
    if (obligs.size() != 0) error("drain: replay requests still owed");
  endtask

  function string summary();
    return $sformatf({"alloc %0d retire %0d flush %0d replay %0d park %0d violation %0d ",
                      "inv-squash %0d fill-wb %0d fill-drop %0d marks %0d drops %0d"},
                     n_alloc, n_retire, n_flush, n_replay, n_parks, n_violation, n_inv_squash,
                     n_fill_wb, n_fill_drop, n_marks, n_drops);
  endfunction

endclass
