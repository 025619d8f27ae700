// =============================================================================
// tb_rob.svh : ROB model with completion, retirement, flush and traps
// =============================================================================

class tb_rob;

  typedef enum int {
    FLUSH_NONE,
    FLUSH_TRAP,
    FLUSH_REPLAY,
    FLUSH_BRANCH,
    FLUSH_NUKE
  } flush_kind_e;

  tb_cfg               cfg;
  tb_random            rng;
  tb_ref_model         ref_model;
  tb_page_table        pt;
  tb_dispatch          disp;
  tb_scheduler         sched;
  tb_dtlb              dtlb;
  tb_l1d               l1d;

  tb_rob_entry_t       q                 [$];
  rob_id_t             head_id;

  // Decisions shown in the next cycle
  logic                flush_next;
  rob_id_t             flush_next_id;
  flush_kind_e         flush_next_kind;
  flush_kind_e         flush_cur_kind;
  int unsigned         retire_next;
  logic          [2:0] ld_retire_next;
  logic          [1:0] st_retire_next;
  int unsigned         retire_cur;
  tb_retire_plan_t     plan_next;
  tb_retire_plan_t     plan_cur;
  bit                  heads_known;
  lq_ptr_t             exp_lq_head;
  sq_ptr_t             exp_sq_head;

  // head_busy_o of the last cycle, which holds back a flush of the head
  logic                head_busy_seen;

  // Interrupt taken by the first flush of the head that reaches the LSU
  bit                  interrupt_pending;
  bit                  interrupt_when_empty;
  int unsigned         interrupts;
  longint              interrupt_cycle;

  // Statistics
  longint              last_retire_cycle;
  longint              retired_loads;
  longint              retired_stores;
  longint              retired_ops;
  longint              wrapped_ids;
  int unsigned         flush_count       [5];
  int unsigned         replay_requests;
  int unsigned         held_retires;
  int unsigned         retired_at_completion;
  int unsigned         traps;
  int unsigned         writebacks;
  int unsigned         store_completions;
  exc_cause_e          trap_log          [$];
  rob_id_t             written_back      [$];
  tb_rob_entry_t       retired_now       [$];
  rob_id_t             replay_log        [$];
  rob_id_t             named_plan_ids    [$];
  longint              named_plan_cycles [$];

  function new(tb_cfg cfg, tb_random rng, tb_ref_model ref_model, tb_page_table pt);
    this.cfg       = cfg;
    this.rng       = rng;
    this.ref_model = ref_model;
    this.pt        = pt;
    reset('0);
  endfunction

  function void reset(rob_id_t start_id);
    q.delete();
    head_id           = start_id;
    flush_next        = 1'b0;
    flush_next_id     = '0;
    flush_next_kind   = FLUSH_NONE;
    flush_cur_kind    = FLUSH_NONE;
    head_busy_seen    = 1'b0;
    retire_next       = 0;
    ld_retire_next    = '0;
    st_retire_next    = '0;
    retire_cur        = 0;
    plan_next         = '0;
    plan_cur          = '0;
    heads_known       = 1'b0;
    interrupt_pending = 1'b0;
    last_retire_cycle = tb_cycle;
  endfunction

  // ===========================================================================
  // Queries
  // ===========================================================================

  function rob_id_t tail_id();
    return head_id + rob_id_t'(q.size());
  endfunction

  function int unsigned free_slots();
    return (q.size() >= cfg.rob_capacity) ? 0 : cfg.rob_capacity - q.size();
  endfunction

  function int find(rob_id_t id);
    rob_id_t age;
    age = id - head_id;
    return (int'(age) < q.size()) ? int'(age) : -1;
  endfunction

  static function bit holds_lq(tb_rob_entry_t e);
    return !e.phantom && e.op.op != OP_STORE;
  endfunction

  static function bit holds_sq(tb_rob_entry_t e);
    return !e.phantom && (e.op.op == OP_STORE || e.op.op == OP_SC || e.op.op == OP_AMO);
  endfunction

  static function bit writes_back(tb_rob_entry_t e);
    return !e.phantom && (e.op.op == OP_LOAD || e.op.op == OP_LR || e.op.op == OP_SC ||
                          e.op.op == OP_AMO);
  endfunction

  function int find_prog(int prog_idx);
    foreach (q[i]) if (!q[i].phantom && !q[i].wrong_path && q[i].prog_idx == prog_idx) return i;
    return -1;
  endfunction

  function bit has_wrong_path();
    foreach (q[i]) if (q[i].wrong_path) return 1;
    return 0;
  endfunction

  function int unsigned lq_entries();
    int unsigned count;
    count = 0;
    foreach (q[i]) if (holds_lq(q[i])) count++;
    return count;
  endfunction

  function int unsigned live_ops();
    int unsigned count;
    count = 0;
    foreach (q[i]) if (!q[i].phantom) count++;
    return count;
  endfunction

  function string describe(int idx);
    tb_rob_entry_t e;
    string         path;
    e    = q[idx];
    path = e.wrong_path ? " wrong-path" : "";
    return $sformatf(
        "rob %0d prog %0d op %s va %h%s done %0b wb %0d",
        e.rob_id,
        e.prog_idx,
        e.op.op.name(),
        e.op.va,
        path,
        e.completed,
        e.wb_count
    );
  endfunction

  // ===========================================================================
  // Allocation
  // ===========================================================================

  function void push(tb_rob_entry_t e);
    if (e.rob_id != tail_id()) begin
      tb_error($sformatf("testbench: ROB allocation %0d out of order, tail %0d", e.rob_id, tail_id()
               ));
    end
    if (e.rob_id == '0 && q.size() > 0) wrapped_ids++;
    q.push_back(e);
  endfunction

  // ===========================================================================
  // Events of the current cycle
  // ===========================================================================

  function void writeback(wb_t wb, string port);
    int idx;
    idx = find(wb.rob_id);
    writebacks++;
    if (idx < 0 || !writes_back(q[idx]) || q[idx].pdst != wb.pdst) begin
      tb_error($sformatf(
               "writeback on %s for rob %0d pdst %0d matches no live load", port, wb.rob_id, wb.pdst
               ));
      return;
    end
    q[idx].wb_count++;
    if (q[idx].wb_count > 1) begin
      tb_error($sformatf("second writeback on %s for %s", port, describe(idx)));
    end
    q[idx].wb_data   = wb.data;
    q[idx].completed = 1'b1;
    if (q[idx].op.op == OP_LOAD) written_back.push_back(wb.rob_id);
  endfunction

  function bit is_barrier(tb_rob_entry_t e);
    if (e.phantom) return 0;
    case (e.op.op)
      OP_FENCE:   return e.op.fence_succ[1] || e.op.fence_tso;
      OP_FENCE_I: return 1;
      OP_LR, OP_SC, OP_AMO: return e.op.aq || cfg.mem_model == MM_RVTSO;
      default:    return 0;
    endcase
  endfunction

  // Position of the oldest barrier that is not complete, or -1
  function int oldest_barrier();
    foreach (q[i]) if (is_barrier(q[i]) && !q[i].completed && !q[i].exc) return i;
    return -1;
  endfunction

  // Loads that wrote back this cycle must not pass an older barrier that is
  // still incomplete after this cycle's completions
  function void check_barriers();
    foreach (written_back[w]) begin
      int idx;
      idx = find(written_back[w]);
      if (idx < 0) continue;
      for (int i = 0; i < idx; i++) begin
        if (is_barrier(q[i]) && !q[i].completed && !q[i].exc) begin
          tb_error($sformatf(
                   "%s wrote back ahead of the incomplete barrier %s", describe(idx), describe(i)));
          break;
        end
      end
    end
    written_back.delete();
  endfunction

  function void store_complete(rob_id_t id);
    int idx;
    idx = find(id);
    store_completions++;
    if (idx < 0 || q[idx].phantom || q[idx].op.op != OP_STORE) begin
      tb_error($sformatf("store completion for rob %0d matches no live store", id));
      return;
    end
    q[idx].cmpl_count++;
    if (q[idx].cmpl_count > 1) tb_error($sformatf("second completion for %s", describe(idx)));
    q[idx].completed = 1'b1;
  endfunction

  function void head_complete(head_cmpl_t hc, rob_id_t shown_head);
    int         idx;
    exc_cause_e cause;
    vaddr_t     tval;
    bit         faults;
    if (hc.rob_id != shown_head) begin
      tb_error($sformatf("head completion for rob %0d while the head is %0d", hc.rob_id, shown_head
               ));
      return;
    end
    idx = find(hc.rob_id);
    if (idx != 0 || q[0].phantom) begin
      tb_error($sformatf("head completion for rob %0d matches no live operation", hc.rob_id));
      return;
    end
    q[0].cmpl_count++;
    if (q[0].cmpl_count > 1) tb_error($sformatf("second head completion for %s", describe(0)));

    if (q[0].wrong_path) begin
      q[0].exc = hc.exc;
      return;
    end
    faults = ref_model.expected_fault(q[0].op, cause, tval);
    if (hc.exc) begin
      if (!faults) begin
        tb_error($sformatf(
                 "exception %0d tval %h reported for %s, which cannot fault",
                 hc.cause,
                 hc.tval,
                 describe(
                     0
                 )
                 ));
      end else if (hc.cause != cause || hc.tval != tval) begin
        tb_error($sformatf(
                 "exception %0d tval %h reported for %s, expected %0d tval %h",
                 hc.cause,
                 hc.tval,
                 describe(
                     0
                 ),
                 cause,
                 tval
                 ));
      end
      q[0].exc   = 1'b1;
      q[0].cause = hc.cause;
      q[0].tval  = hc.tval;
      return;
    end
    if (faults) begin
      tb_error($sformatf("%s completed without its exception %0d", describe(0), cause));
    end
    if (q[0].op.op != OP_FENCE && q[0].op.op != OP_FENCE_I) begin
      tb_error($sformatf("head completion without exception for %s", describe(0)));
      return;
    end
    if (q[0].op.op == OP_FENCE_I || q[0].op.fence_pred[0]) begin
      if (l1d.writes_pending() != 0) begin
        tb_error($sformatf(
                 "%s completed with %0d L1D writes not done", describe(0), l1d.writes_pending()));
      end
      void'(ref_model.compare_image(l1d.mem, $sformatf("at fence rob %0d", q[0].rob_id)));
    end
    q[0].completed = 1'b1;
  endfunction

  // A request for a load that the flush of this cycle killed is ignored
  function void request_replay(rob_id_t id);
    int idx;
    replay_requests++;
    replay_log.push_back(id);
    idx = find(id);
    if (idx < 0) return;
    if (tb_trace) $display("TRACE %0d: replay request for %s", tb_cycle, describe(idx));
    if (!holds_lq(q[idx]) || q[idx].op.op == OP_FENCE || q[idx].op.op == OP_FENCE_I) begin
      tb_error($sformatf("replay request names %s, which is not a load", describe(idx)));
      return;
    end
    if (!q[idx].replay_pending) begin
      q[idx].replay_pending = 1'b1;
      q[idx].replay_cycle   = tb_cycle + longint'(rng.range(1, cfg.replay_delay_max));
    end
  endfunction

  // Retirement takes the planned operations that are complete after this
  // cycle's writebacks and completions, and stops short of the load named by
  // the replay request. The counts that reached the LSU are checked against
  // it in apply_retire. Every request that names a load that would otherwise
  // retire is logged with its cycle.
  function void settle_retire(tb_sample_t s);
    int unsigned count;
    if (s.replay_valid && find(s.replay_rob_id) < 0) begin
      tb_error($sformatf("replay request names rob %0d, which is not in flight", s.replay_rob_id));
    end
    count = 0;
    while (count < retire_cur && q[count].completed && !q[count].exc &&
           (!plan_cur.open[count] ||
            tb_completion_shown(q[count].op.op == OP_STORE, q[count].rob_id, s))) begin
      if (s.replay_valid && q[count].rob_id == s.replay_rob_id) begin
        named_plan_ids.push_back(s.replay_rob_id);
        named_plan_cycles.push_back(tb_cycle);
        if (!plan_cur.retire_named) begin
          if (tb_trace) $display("TRACE %0d: retirement held at %s", tb_cycle, describe(count));
          held_retires++;
          break;
        end
      end
      if (plan_cur.open[count]) begin
        if (tb_trace) $display("TRACE %0d: retired at completion %s", tb_cycle, describe(count));
        retired_at_completion++;
      end
      count++;
    end
    retire_cur = count;
  endfunction

  // Whether the plan of this cycle holds an operation
  function bit planned(rob_id_t id);
    for (int k = 0; k < int'(plan_cur.ops); k++) begin
      if (plan_cur.rob_id[k] == id) return 1;
    end
    return 0;
  endfunction

  function void apply_retire(logic [2:0] ld_count, logic [1:0] st_count);
    int unsigned loads;
    int unsigned stores;
    loads  = 0;
    stores = 0;
    retired_now.delete();
    for (int unsigned i = 0; i < retire_cur; i++) begin
      tb_rob_entry_t e;
      e = q.pop_front();
      head_id++;
      retired_now.push_back(e);
      if (holds_lq(e)) begin
        if (heads_known && e.lq_ptr != exp_lq_head) begin
          tb_error($sformatf(
                   "testbench: retiring LQ entry %0d, expected %0d", e.lq_ptr.idx, exp_lq_head.idx
                   ));
        end
        exp_lq_head = tb_dispatch::ptr_add_lq(e.lq_ptr, 1);
        loads++;
      end
      if (holds_sq(e)) begin
        if (heads_known && e.sq_ptr != exp_sq_head) begin
          tb_error($sformatf(
                   "testbench: retiring SQ entry %0d, expected %0d", e.sq_ptr.idx, exp_sq_head.idx
                   ));
        end
        exp_sq_head = tb_dispatch::ptr_add_sq(e.sq_ptr, 1);
        stores++;
      end
      if (!e.phantom) begin
        ref_model.retire(e);
        retired_ops++;
        if (e.op.op == OP_LOAD) retired_loads++;
        if (e.op.op == OP_STORE) retired_stores++;
      end
    end
    if (loads != int'(ld_count) || stores != int'(st_count)) begin
      tb_error($sformatf(
               "testbench: retired %0d/%0d, shown %0d/%0d", loads, stores, ld_count, st_count));
    end
    if (retire_cur != 0) last_retire_cycle = tb_cycle;
    if (loads != 0 && stores != 0) heads_known = 1'b1;
    retire_cur = 0;
  endfunction

  // Trap handler: repair the page and run the operation again, or skip a
  // misaligned atomic, which no repair can fix
  function int trap(tb_rob_entry_t e);
    traps++;
    trap_log.push_back(e.cause);
    if (e.cause == EXC_LOAD_MISALIGNED || e.cause == EXC_STORE_MISALIGNED) return e.prog_idx + 1;
    pt.repair(e.tval[VA_W-1:PAGE_OFS_W]);
    dtlb.invalidate(e.tval[VA_W-1:PAGE_OFS_W]);
    return e.prog_idx;
  endfunction

  function void apply_flush(rob_id_t id);
    int      idx;
    int      restart;
    bit      lq_killed;
    bit      sq_killed;
    lq_ptr_t lq_ptr;
    sq_ptr_t sq_ptr;
    idx = find(id);
    if (idx < 0 && q.size() == 0 && id == head_id && interrupt_when_empty) begin
      flush_count[int'(flush_cur_kind)]++;
      interrupt_pending = 1'b0;
      interrupt_cycle   = tb_cycle;
      interrupts++;
      sched.kill(id, head_id);
      disp.rewind(-1, 1'b0, '0, 1'b0, '0);
      return;
    end
    if (idx < 0) begin
      tb_error($sformatf("testbench: flush of rob %0d, which is not live", id));
      return;
    end
    flush_count[int'(flush_cur_kind)]++;
    restart   = -1;
    lq_killed = 1'b0;
    sq_killed = 1'b0;
    lq_ptr    = '0;
    sq_ptr    = '0;
    for (int i = idx; i < q.size(); i++) begin
      if (q[i].phantom) continue;
      if (restart < 0 && !q[i].wrong_path) restart = q[i].prog_idx;
      if (!lq_killed && holds_lq(q[i])) begin
        lq_killed = 1'b1;
        lq_ptr    = q[i].lq_ptr;
      end
      if (!sq_killed && holds_sq(q[i])) begin
        sq_killed = 1'b1;
        sq_ptr    = q[i].sq_ptr;
      end
    end
    if (flush_cur_kind == FLUSH_TRAP) restart = trap(q[idx]);
    if (interrupt_pending && idx == 0) begin
      interrupt_pending = 1'b0;
      interrupt_cycle   = tb_cycle;
      interrupts++;
    end
    sched.kill(id, head_id);
    while (q.size() > idx) void'(q.pop_back());
    disp.rewind(restart, lq_killed, lq_ptr, sq_killed, sq_ptr);
  endfunction

  function void observe(tb_sample_t s, tb_drive_t d);
    head_busy_seen = s.head_busy;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (s.ld_wb_valid[p]) writeback(s.ld_wb[p], $sformatf("load pipe %0d", p));
    end
    if (s.late_wb_valid) writeback(s.late_wb, "late port");
    for (int k = 0; k < CMPL_PORTS; k++) begin
      if (s.st_cmpl_valid[k]) store_complete(s.st_cmpl_rob_id[k]);
    end
    if (s.head_cmpl_valid) head_complete(s.head_cmpl, d.rob_head_id);
    check_barriers();
    settle_retire(s);
    apply_retire(d.ld_retire_cnt, d.st_retire_cnt);
    if (d.flush_valid) begin
      if (d.flush_rob_id == d.rob_head_id) ref_model.head_flushed();
      apply_flush(d.flush_rob_id);
    end
    if (s.replay_valid) request_replay(s.replay_rob_id);

    if (q.size() > 0 && tb_cycle - last_retire_cycle > longint'(cfg.hang_cycles)) begin
      tb_error($sformatf("hang: no retirement for %0d cycles, head %s", cfg.hang_cycles, describe(0)
               ));
      tb_hung           = 1'b1;
      last_retire_cycle = tb_cycle;
    end
  endfunction

  // ===========================================================================
  // Decisions for the next cycle
  // ===========================================================================

  function void pick_flush(int idx, flush_kind_e kind, inout int best,
                           inout flush_kind_e best_kind);
    if (best < 0 || idx < best) begin
      best      = idx;
      best_kind = kind;
    end
  endfunction

  // The LSU marks an LQ entry finished one cycle after its pipe writeback,
  // its ordering unit result or its head completion is shown, so only a store
  // completion and the miss data of a load that does not cross a doubleword
  // may be counted in their own cycle
  function bit open_allowed(tb_rob_entry_t e);
    if (e.phantom) return 0;
    if (e.op.op == OP_STORE) return 1;
    return e.op.op == OP_LOAD && int'(e.op.va[2:0]) + tb_bytes(e.op.size) <= 8;
  endfunction

  function void decide();
    int          best;
    flush_kind_e best_kind;
    int          replay_idx;
    int          wanted;
    int          limit;
    int unsigned loads;
    int unsigned stores;

    best       = -1;
    best_kind  = FLUSH_NONE;
    replay_idx = -1;
    if (q.size() > 0 && q[0].exc && !q[0].wrong_path) pick_flush(0, FLUSH_TRAP, best, best_kind);
    foreach (q[i]) begin
      if (q[i].replay_pending && q[i].replay_cycle <= tb_cycle + 1) begin
        replay_idx = i;
        pick_flush(i, FLUSH_REPLAY, best, best_kind);
        break;
      end
    end
    foreach (q[i]) begin
      if (q[i].wrong_path) begin
        if (q[i].flush_cycle <= tb_cycle + 1 || i == 0)
          pick_flush(i, FLUSH_BRANCH, best, best_kind);
        break;
      end
    end
    if (q.size() > 0 && !q[0].phantom && rng.chance(
            cfg.head_nuke_pct
        ) && (q[0].op.op == OP_LR || q[0].op.op == OP_SC || q[0].op.op == OP_AMO)) begin
      pick_flush(0, FLUSH_NUKE, best, best_kind);
    end
    // A completed head retires first, so the interrupt waits for the next one
    if (interrupt_pending && q.size() > 0 && !(q[0].completed && !q[0].exc &&
                                                !q[0].replay_pending && !q[0].wrong_path)) begin
      pick_flush(0, FLUSH_NUKE, best, best_kind);
    end
    if (q.size() > 0 && rng.chance_permille(cfg.nuke_permille)) begin
      int idx;
      idx = int'(rng.range(0, q.size() - 1));
      if (!q[idx].phantom && !q[idx].wrong_path) pick_flush(idx, FLUSH_NUKE, best, best_kind);
    end
    // A flush of a busy head would be held back at the LSU, so a due replay
    // flush of a younger load goes first. Nothing retires while the head
    // flush is still wanted.
    wanted = best;
    if (best == 0 && head_busy_seen && replay_idx > 0) begin
      best      = replay_idx;
      best_kind = FLUSH_REPLAY;
    end
    flush_next      = best >= 0;
    flush_next_id   = (best >= 0) ? q[best].rob_id : '0;
    flush_next_kind = best_kind;

    // An interrupt with nothing in flight flushes from the next ROB id
    if (interrupt_pending && interrupt_when_empty && q.size() == 0) begin
      flush_next      = 1'b1;
      flush_next_id   = head_id;
      flush_next_kind = FLUSH_NUKE;
    end

    // Retire completed operations older than the flush point, and on some
    // decisions also operations that may complete in the next cycle
    limit       = (wanted >= 0) ? wanted : q.size();
    loads       = 0;
    stores      = 0;
    retire_next = 0;
    plan_next   = '0;
    if (!rng.chance(cfg.retire_stall_pct)) begin
      bit take_open;
      // No draw without the setting, so that other runs keep their stimulus
      take_open = cfg.retire_at_completion != 0 && rng.chance(cfg.retire_at_completion);
      for (int i = 0; i < limit && retire_next < RETIRE_OPS; i++) begin
        tb_rob_entry_t e;
        e = q[i];
        if (e.replay_pending || e.wrong_path || e.exc) break;
        if (!e.completed && !(take_open && open_allowed(e))) break;
        if (holds_lq(e) && loads == LD_RETIRE_W) break;
        if (holds_sq(e) && stores == ST_RETIRE_W) break;
        plan_next.rob_id[retire_next]   = e.rob_id;
        plan_next.holds_lq[retire_next] = holds_lq(e);
        plan_next.holds_sq[retire_next] = holds_sq(e);
        plan_next.open[retire_next]     = !e.completed;
        if (holds_lq(e)) loads++;
        if (holds_sq(e)) stores++;
        retire_next++;
      end
    end
    ld_retire_next         = 3'(loads);
    st_retire_next         = 2'(stores);
    plan_next.ops          = 4'(retire_next);
    plan_next.retire_named = cfg.retire_named;
  endfunction

  // Move the decisions into the drive of the next cycle
  function void drive(inout tb_drive_t d);
    d.rob_head_id   = head_id;
    d.ld_retire_cnt = ld_retire_next;
    d.st_retire_cnt = st_retire_next;
    d.flush_valid   = flush_next;
    d.flush_rob_id  = flush_next_id;
    retire_cur      = retire_next;
    plan_cur        = plan_next;
    flush_cur_kind  = flush_next_kind;
  endfunction

endclass
