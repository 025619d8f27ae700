// =============================================================================
// tb_review_tests.svh : directed races of review and model cases
// =============================================================================

// A load or LR whose result the test judges itself. Its written-back value
// is replaced by the architectural one before it retires, so the reference
// model accepts any value that the test allows.
class tb_review_watch;

  int          prog;
  bit          normalize;
  bit          written;
  bit          retired;
  xdata_t      got;
  xdata_t      first_got;
  xdata_t      value;
  rob_id_t     first_rob_id;
  bit          dispatched;
  longint      dispatch_cycle;
  longint      first_issue;
  longint      wb_cycle;
  longint      first_wb_cycle;
  int unsigned instances;

  function new(int prog, bit normalize);
    this.prog      = prog;
    this.normalize = normalize;
    written        = 1'b0;
    retired        = 1'b0;
    got            = '0;
    first_got      = '0;
    value          = '0;
    first_rob_id   = '0;
    dispatched     = 1'b0;
    dispatch_cycle = -1;
    first_issue    = -1;
    wb_cycle       = -1;
    first_wb_cycle = -1;
    instances      = 0;
  endfunction

endclass

class tb_review_tests extends tb_test_base;

  localparam int unsigned Held = 1_000_000;

  tb_test_base    host;
  tb_review_watch watches       [$];
  int unsigned    replays_seen;
  rob_id_t        replay_ids    [$];
  longint         replay_cycles [$];
  int unsigned    invs_pushed;
  bit             released[int];

  function new(tb_test_base host);
    super.new(host.sys, host.mem_model);
    this.host = host;
    name      = host.name;
    seed      = host.seed;
    rng       = new(seed, 98);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "review_amo_retire",
      "review_refill_in_l2",
      "review_head_inval",
      "review_done_before_inval",
      "review_sc_aq",
      "model_late_port_marks",
      "model_lr_marks",
      "model_lr_resv_accept",
      "model_split_leave",
      "model_fill_gap",
      "model_inval_l4",
      "model_inval_retiring",
      "model_split_complete",
      "model_merge_write_stage",
      "model_inval_miss_wait",
      "model_owed_reuse",
      "model_split_wait",
      "model_sq_reuse",
      "corner_two_stores",
      "corner_4k_alias",
      "corner_same_cycle_resolve",
      "corner_flush_forward",
      "counters_flush_split":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "review_amo_retire":         review_amo_retire();
      "review_refill_in_l2":       review_refill_in_l2();
      "review_head_inval":         review_head_inval();
      "review_done_before_inval":  review_done_before_inval();
      "review_sc_aq":              review_sc_aq();
      "model_late_port_marks":     model_late_port_marks();
      "model_lr_marks":            model_lr_marks();
      "model_lr_resv_accept":      model_lr_resv_accept();
      "model_split_leave":         model_split(0);
      "model_split_wait":          model_split(1);
      "model_split_complete":      model_split_complete();
      "model_fill_gap":            model_fill_gap();
      "model_inval_l4":            model_inval_l4();
      "model_inval_retiring":      model_inval_retiring();
      "model_merge_write_stage":   model_merge_write_stage();
      "model_inval_miss_wait":     model_inval_miss_wait();
      "model_owed_reuse":          model_owed_reuse();
      "model_sq_reuse":            model_sq_reuse();
      "corner_two_stores":         corner_two_stores();
      "corner_4k_alias":           corner_4k_alias();
      "corner_same_cycle_resolve": corner_same_cycle_resolve();
      "corner_flush_forward":      corner_flush_forward();
      "counters_flush_split":      counters_flush_split();
      default:                     tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Environment and cycles
  // ===========================================================================

  // The top level steps the models of the test that it created
  function void build_env();
    env      = new(cfg, seed);
    host.env = env;
    watches.delete();
    replay_ids.delete();
    replay_cycles.delete();
    replays_seen = 0;
    invs_pushed  = 0;
    released.delete();
    env.disp.stop_at = 0;
  endfunction

  // Every model is ready, and nothing happens unless the test asks for it
  function void directed_cfg();
    cfg.disp_slot_pct      = 100;
    cfg.gap_max            = 0;
    cfg.mispredict_pct     = 0;
    cfg.present_in_flush   = 0;
    cfg.issue_delay_max    = 0;
    cfg.data_delay_max     = 0;
    cfg.oldest_first_pct   = 100;
    cfg.issue_idle_pct     = 0;
    cfg.retire_stall_pct   = 0;
    cfg.nuke_permille      = 0;
    cfg.head_nuke_pct      = 0;
    cfg.replay_delay_max   = 1;
    cfg.tlb_capacity       = TLB_SLOTS;
    cfg.tlb_prewarm        = 1;
    cfg.tlb_evict_permille = 0;
    cfg.mshr_count         = 4;
    cfg.ld_miss_pct        = 0;
    cfg.fill_min           = 4;
    cfg.fill_max           = 4;
    cfg.fill_idle_pct      = 0;
    cfg.fill_long_pct      = 0;
    cfg.wr_stall_pct       = 0;
    cfg.wr_min             = 1;
    cfg.wr_max             = 1;
    cfg.pf_drop_pct        = 0;
    cfg.inv_permille       = 0;
    cfg.amo_stall_pct      = 0;
    cfg.amo_max            = 2;
    cfg.sc_fail_pct        = 0;
    cfg.l1d_prewarm        = 1;
    cfg.hang_cycles        = 2000;
  endfunction

  // Half a cycle after the edge, once the models have stepped. What a test
  // changes here is seen by the decisions of the next edge, which the LSU
  // sees in the cycle after it.
  task automatic tick();
    @(posedge sys.clk_i);
    #0.5ns;
    monitor();
  endtask

  task automatic ticks(int unsigned count);
    repeat (count) tick();
  endtask

  task automatic tick_until(longint cycle);
    while (tb_cycle < cycle && !too_many_errors()) tick();
  endtask

  function void monitor();
    while (replays_seen < env.rob.replay_log.size()) begin
      replay_ids.push_back(env.rob.replay_log[replays_seen]);
      replay_cycles.push_back(tb_cycle);
      replays_seen++;
    end
    foreach (watches[i]) track(watches[i]);

    // An operation the test released once issues at once when dispatched again
    foreach (released[prog]) begin
      int item;
      item = sched_item(prog);
      if (item >= 0 && env.sched.items[item].addr_cycle > tb_cycle + longint'(Held) / 2) begin
        env.sched.items[item].addr_cycle = tb_cycle + 2;
      end
    end
    if (env.l1d.inv_requests.size() == 0 && env.l1d.invalidations != invs_pushed) begin
      tb_error("testbench: a requested invalidation was held back by the L1D model");
      invs_pushed = env.l1d.invalidations;
    end
  endfunction

  function int unsigned replays_for(rob_id_t id, longint from_cycle = 0);
    int unsigned count;
    count = 0;
    foreach (replay_ids[i]) if (replay_ids[i] == id && replay_cycles[i] >= from_cycle) count++;
    return count;
  endfunction

  function longint first_replay(rob_id_t id, longint from_cycle);
    foreach (replay_ids[i]) begin
      if (replay_ids[i] == id && replay_cycles[i] >= from_cycle) return replay_cycles[i];
    end
    return -1;
  endfunction

  // ===========================================================================
  // Program and queue helpers
  // ===========================================================================

  function int add_load(vaddr_t va, bit held = 0, mem_size_e size = SIZE_D);
    env.prog.add_load(va, size);
    if (held) env.prog.ops[$].issue_delay = Held;
    return env.prog.ops.size() - 1;
  endfunction

  function int add_store(vaddr_t va, xdata_t data, bit held = 0, mem_size_e size = SIZE_D);
    env.prog.add_store(va, size, data);
    if (held) env.prog.ops[$].issue_delay = Held;
    return env.prog.ops.size() - 1;
  endfunction

  function paddr_t pa_of(vaddr_t va);
    return env.pt.translate(va);
  endfunction

  function void make_absent(vaddr_t va);
    line_addr_t line;
    line = env.line_of(va);
    if (env.l1d.present.exists(line)) env.l1d.present.delete(line);
  endfunction

  function int sched_item(int prog);
    int idx;
    idx = env.rob.find_prog(prog);
    if (idx < 0) return -1;
    return env.sched.find(env.rob.q[idx].rob_id);
  endfunction

  // Address issue shown in the given cycle, or in the cycle after the next
  // edge if that is later
  function bit release_issue(int prog, longint cycle);
    int item;
    item = sched_item(prog);
    if (item < 0 || !env.sched.items[item].need_addr && !env.sched.items[item].need_load) return 0;
    env.sched.items[item].addr_cycle = cycle;
    released[prog] = 1'b1;
    return 1;
  endfunction

  function bit set_data_cycle(int prog, longint cycle);
    int item;
    item = sched_item(prog);
    if (item < 0 || !env.sched.items[item].need_data) return 0;
    env.sched.items[item].data_cycle = cycle;
    return 1;
  endfunction

  function bit completed(int prog);
    int idx;
    idx = env.rob.find_prog(prog);
    return idx >= 0 && env.rob.q[idx].completed;
  endfunction

  function rob_id_t rob_id_of(int prog);
    int idx;
    idx = env.rob.find_prog(prog);
    return (idx >= 0) ? env.rob.q[idx].rob_id : '0;
  endfunction

  function lq_idx_t lq_of(int prog);
    int idx;
    idx = env.rob.find_prog(prog);
    return (idx >= 0) ? env.rob.q[idx].lq_ptr.idx : '0;
  endfunction

  function int find_fill(lq_idx_t id);
    foreach (env.l1d.fills[i]) if (env.l1d.fills[i].id == id) return i;
    return -1;
  endfunction

  // Never earlier than the second cycle after a miss response of this cycle
  function void set_fill_ready(lq_idx_t id, longint cycle);
    int pick;
    if (cycle < tb_cycle + 3) cycle = tb_cycle + 3;
    pick = find_fill(id);
    if (pick >= 0) env.l1d.fills[pick].ready = cycle;
    else tb_error($sformatf("testbench: no miss data owed to LQ index %0d", id));
  endfunction

  task automatic wait_dispatched(int prog, string what);
    for (int i = 0; i < 400 && !too_many_errors(); i++) begin
      if (env.rob.find_prog(prog) >= 0) return;
      tick();
    end
    tb_error($sformatf("%s was never dispatched", what));
  endtask

  task automatic wait_fill_owed(int prog, string what);
    for (int i = 0; i < 200 && !too_many_errors(); i++) begin
      if (env.rob.find_prog(prog) >= 0 && find_fill(lq_of(prog)) >= 0) return;
      tick();
    end
    tb_error($sformatf("%s never missed in the L1D", what));
  endtask

  task automatic wait_completed(int prog, string what, int unsigned limit = 200);
    for (int unsigned i = 0; i < limit && !too_many_errors(); i++) begin
      if (completed(prog)) return;
      tick();
    end
    tb_error($sformatf("%s did not complete within %0d cycles", what, limit));
  endtask

  // The program up to stop_at is dispatched and nothing is live
  function bit round_idle();
    return env.disp.next_prog >= env.disp.stop_at && env.disp.valid == '0 &&
        env.rob.live_ops() == 0;
  endfunction

  function void report_unfinished(string what, int unsigned limit);
    if (too_many_errors()) return;
    tb_error($sformatf("%s: not finished after %0d cycles, head %s", what, limit,
                       (env.rob.q.size() > 0) ? env.rob.describe(0) : "none"));
  endfunction

  // Runs the program up to stop_at until nothing is live
  task automatic finish_round(string what, int unsigned limit = 3000);
    for (int unsigned i = 0; i < limit && !too_many_errors(); i++) begin
      if (round_idle()) return;
      tick();
    end
    report_unfinished(what, limit);
  endtask

  task automatic finish_program();
    env.disp.stop_at = env.prog.ops.size();
    finish_round("end of program", 20000);
    drain_and_compare();
  endtask

  // ===========================================================================
  // Writes of another hart
  // ===========================================================================

  // The invalidation reaches the LSU two cycles from now. Hits that read the
  // L1D before it see the old bytes, miss data read after this call the new.
  function void external_write(vaddr_t va, xdata_t value, bit invalidate = 1);
    paddr_t        pa;
    tb_l1d::undo_t undo;
    pa = pa_of(va);
    for (int b = 0; b < 8; b++) begin
      paddr_t byte_pa;
      byte_pa    = {pa[PA_W-1:3], 3'(b)};
      undo.cycle = tb_cycle + 1;
      undo.pa    = byte_pa;
      undo.old   = env.l1d.mem.read_byte(byte_pa);
      env.l1d.undo.push_back(undo);
      env.l1d.mem.write_byte(byte_pa, value[8*b+:8]);
      env.ref_model.mem.write_byte(byte_pa, value[8*b+:8]);
    end
    if (invalidate) invalidate_line(va);
    foreach (watches[i]) track(watches[i]);
  endfunction

  function void invalidate_line(vaddr_t va);
    env.l1d.inv_requests.push_back(env.line_of(va));
    invs_pushed++;
  endfunction

  function xdata_t memory_dword(vaddr_t va);
    return env.l1d.mem.read_dword(pa_of(va));
  endfunction

  // ===========================================================================
  // Watched results
  // ===========================================================================

  function tb_review_watch watch(int prog, bit normalize = 1);
    tb_review_watch w;
    w = new(prog, normalize);
    watches.push_back(w);
    track(w);
    return w;
  endfunction

  // Value the reference model will expect when the entry retires. Every byte
  // is translated on its own, so a crossing access reads both of its pages.
  function xdata_t arch_value(int idx);
    tb_rob_entry_t e;
    paddr_t        load_pa[8];
    xdata_t        raw;
    int unsigned   size;
    e    = env.rob.q[idx];
    size = tb_bytes(e.op.size);
    raw  = env.ref_model.read_access(e.op.va, size);
    for (int unsigned b = 0; b < size; b++) load_pa[b] = pa_of(e.op.va + vaddr_t'(b));
    for (int i = 0; i < idx; i++) begin
      tb_rob_entry_t older;
      older = env.rob.q[i];
      if (older.phantom || older.wrong_path || older.op.op != OP_STORE) continue;
      for (int unsigned s = 0; s < tb_bytes(older.op.size); s++) begin
        paddr_t store_pa;
        store_pa = pa_of(older.op.va + vaddr_t'(s));
        for (int unsigned b = 0; b < size; b++) begin
          if (load_pa[b] == store_pa) raw[8*b+:8] = older.op.data[8*s+:8];
        end
      end
    end
    return tb_extend(raw, e.op.size, (e.op.op == OP_LR) ? 1'b0 : e.op.is_unsigned);
  endfunction

  function void note_writeback(tb_review_watch w, xdata_t data);
    w.written  = 1'b1;
    w.got      = data;
    w.wb_cycle = tb_cycle;
    if (w.instances == 0) begin
      w.first_got      = w.got;
      w.first_wb_cycle = tb_cycle;
    end
    w.instances++;
  endfunction

  function void track(tb_review_watch w);
    int idx;
    idx = env.rob.find_prog(w.prog);

    // An operation retired in the cycle of its writeback was never seen
    // written back in the queue
    if (idx < 0) begin
      foreach (env.rob.retired_now[i]) begin
        if (!w.retired && w.dispatched && env.rob.retired_now[i].prog_idx == w.prog &&
            !env.rob.retired_now[i].wrong_path) begin
          if (!w.written) note_writeback(w, env.rob.retired_now[i].wb_data);
          w.retired = 1'b1;
          w.value   = w.got;
        end
      end
      return;
    end

    // A load that the ROB held back at the edge for a replay request is
    // still in the queue past the retire count
    if (w.retired && idx >= int'(env.rob.retire_cur)) w.retired = 1'b0;

    // A write of another hart can still land ahead of the retirement
    if (w.retired) begin
      if (w.normalize && idx < int'(env.rob.retire_cur)) env.rob.q[idx].wb_data = arch_value(idx);
      return;
    end
    if (!w.dispatched) begin
      w.dispatched     = 1'b1;
      w.dispatch_cycle = tb_cycle;
      w.first_rob_id   = env.rob.q[idx].rob_id;
    end
    if (w.first_issue < 0 && env.sched.issue_cycle.exists(
            w.first_rob_id
        ) && env.sched.issue_cycle[w.first_rob_id] >= w.dispatch_cycle) begin
      w.first_issue = env.sched.issue_cycle[w.first_rob_id];
    end
    if (w.written && env.rob.q[idx].wb_count == 0) w.written = 1'b0;
    if (!w.written && env.rob.q[idx].wb_count > 0) note_writeback(w, env.rob.q[idx].wb_data);
    if (w.written && w.normalize) env.rob.q[idx].wb_data = arch_value(idx);
    if (w.written && idx < int'(env.rob.retire_cur)) begin
      w.retired = 1'b1;
      w.value   = w.got;
    end
  endfunction

  function bit retired_ok(tb_review_watch w, string what);
    if (!w.retired) tb_error($sformatf("%s never retired", what));
    return w.retired;
  endfunction

  // ===========================================================================
  // Review cases
  // ===========================================================================

  // Interrupt flushes of the head in every cycle around an AMO, and an
  // invalidation of its line between writeback and retirement
  task automatic review_amo_retire();
    vaddr_t      base;
    int          amo_prog    [$];
    vaddr_t      amo_va      [$];
    int unsigned killed;
    int unsigned held_rounds;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    base = env.prog.page_va(0);
    for (int k = 0; k < 12; k++) begin
      vaddr_t va;
      va = base + vaddr_t'(k * 64 + 8);
      env.prog.add_amo(amo_op_e'(k % 9), va, (k % 2 == 1) ? SIZE_W : SIZE_D,
                       64'h8000_0001_0000_0003 + 64'(k));
      amo_prog.push_back(env.prog.ops.size() - 1);
      amo_va.push_back(va);
      void'(add_load(va));
    end
    start();

    killed      = 0;
    held_rounds = 0;
    foreach (amo_prog[k]) begin
      int          prog;
      int          idx;
      rob_id_t     id;
      int unsigned atomics_before;
      int unsigned nukes_before;
      int unsigned held_before;
      bit          performed;
      bit          was_killed;
      bit          at_head;
      prog             = amo_prog[k];
      env.disp.stop_at = prog + 2;

      // AMO at the ROB head
      at_head          = 1'b0;
      for (int i = 0; i < 400 && !at_head && !too_many_errors(); i++) begin
        tick();
        idx = env.rob.find_prog(prog);
        at_head = idx == 0;
      end
      if (!at_head) begin
        tb_error($sformatf("AMO %0d never reached the ROB head", k));
        return;
      end
      atomics_before = env.l1d.atomics;
      ticks(k % 6);

      // Interrupt pending from here on
      nukes_before      = env.rob.flush_count[4];
      performed         = env.l1d.atomics != atomics_before;
      was_killed        = 1'b0;
      held_before       = env.held_flushes;
      cfg.head_nuke_pct = 100;
      for (int i = 0; i < 400 && !too_many_errors(); i++) begin
        tick();
        if (!performed && env.l1d.atomics != atomics_before) begin
          performed   = 1'b1;
          held_before = env.held_flushes;
        end
        if (env.rob.flush_count[4] != nukes_before) begin
          if (performed) begin
            tb_error($sformatf("AMO %0d flushed at the head after the L1D performed it", k));
          end
          was_killed = 1'b1;
          break;
        end
        idx = env.rob.find_prog(prog);
        if (idx == 0 && env.rob.q[0].wb_count > 0) break;
      end
      if (was_killed) begin
        cfg.head_nuke_pct = 0;
        killed++;
        finish_round($sformatf("AMO %0d after a flush ahead of its request", k));
        continue;
      end
      idx = env.rob.find_prog(prog);
      if (!performed || idx != 0 || env.rob.q[0].wb_count == 0) begin
        tb_error($sformatf("AMO %0d was not performed and written back at the head", k));
        return;
      end

      // Invalidation while the AMO waits to retire
      id = env.rob.q[0].rob_id;
      invalidate_line(amo_va[k]);
      ticks(6);
      if (env.rob.flush_count[4] != nukes_before) begin
        tb_error($sformatf("AMO %0d flushed at the head after its writeback", k));
      end
      if (replays_for(id) != 0) begin
        tb_error($sformatf("replay request for AMO %0d after an invalidation of its line", k));
      end
      if (env.held_flushes > held_before) held_rounds++;
      cfg.head_nuke_pct = 0;
      finish_round($sformatf("AMO %0d", k));
    end

    finish_program();
    tb_info($sformatf(
            "%0d AMOs flushed before their request, %0d held flushes in %0d rounds",
            killed,
            env.held_flushes,
            held_rounds
            ));
    if (env.l1d.atomics != amo_prog.size()) begin
      tb_error($sformatf("L1D performed %0d atomics for %0d AMOs", env.l1d.atomics, amo_prog.size()
               ));
    end
    if (held_rounds < 4 || killed == 0) begin
      tb_error("AMOs not both flushed ahead of their request and held, case not exercised");
    end
  endtask

  // A load that missed the DTLB (or was refused by the L1D) sees the only
  // wake pulse while it is still in the pipe
  task automatic review_refill_in_l2();
    int     first  [5];
    int     second [5];
    int     refused[5];
    vaddr_t va     [5];
    directed_cfg();
    cfg.walk_min   = 500;
    cfg.walk_max   = 500;
    cfg.mshr_count = 1;
    build_env();
    env.prog.map_data_pages(env.pt, 12, 0);
    for (int stage = 1; stage <= 4; stage++) begin
      va[stage]     = env.prog.page_va(stage);
      first[stage]  = add_load(va[stage] + 64'h40);
      second[stage] = add_load(va[stage] + 64'h80, 1);
    end
    for (int stage = 2; stage <= 4; stage++) begin
      refused[stage] = add_load(env.prog.page_va(5 + stage) + 64'h100, 1);
    end
    start();
    for (int stage = 1; stage <= 4; stage++) env.dtlb.invalidate(va[stage][VA_W-1:PAGE_OFS_W]);

    // Refill pulse in L1 to L4 of the second load
    for (int stage = 1; stage <= 4 && !too_many_errors(); stage++) begin
      longint issue;
      longint pulse;
      bit     walking;
      env.disp.stop_at = second[stage] + 1;
      wait_dispatched(second[stage], "second load of the page");
      walking = 1'b0;
      for (int i = 0; i < 100 && !walking; i++) begin
        foreach (env.dtlb.walks[w]) begin
          if (env.dtlb.walks[w].vpn == va[stage][VA_W-1:PAGE_OFS_W]) walking = 1'b1;
        end
        if (!walking) tick();
      end
      if (!walking) begin
        tb_error("first load started no DTLB walk");
        return;
      end
      issue = tb_cycle + 2;
      pulse = issue + longint'(stage);
      void'(release_issue(second[stage], issue));
      foreach (env.dtlb.walks[w]) begin
        if (env.dtlb.walks[w].vpn == va[stage][VA_W-1:PAGE_OFS_W]) env.dtlb.walks[w].done = pulse;
      end
      tick_until(pulse + 2);
      if (env.sched.issue_cycle[rob_id_of(second[stage])] != issue) begin
        tb_error($sformatf(
                 "second load issued in cycle %0d, not %0d, case not exercised",
                 env.sched.issue_cycle[rob_id_of(
                     second[stage]
                 )],
                 issue
                 ));
      end
      finish_round($sformatf("refill pulse in L%0d of a load that missed the DTLB", stage), 150);
    end

    // Free-MSHR pulse in L2 to L4 of a refused load. An L1D line fetch of a
    // line no program touches holds the only MSHR and frees it in that cycle.
    for (int stage = 2; stage <= 4 && !too_many_errors(); stage++) begin
      longint     issue;
      longint     pulse;
      line_addr_t blocker;
      env.disp.stop_at = refused[stage] + 1;
      wait_dispatched(refused[stage], "refused load");
      ticks(4);
      issue   = tb_cycle + 2;
      pulse   = issue + longint'(stage);
      blocker = env.line_of(env.prog.page_va(11)) + line_addr_t'(stage);
      void'(release_issue(refused[stage], issue));
      env.l1d.fetching[blocker] = pulse - 1;
      env.l1d.mshr_busy++;

      // The L1D refuses in the cycle it frees the MSHR when the pulse is in L2
      if (stage == 2) begin
        tick_until(pulse - 1);
        env.l1d.mshr_busy++;
        tick_until(pulse);
        env.l1d.mshr_busy--;
      end
      tick_until(issue + 4);
      if (env.sched.issue_cycle[rob_id_of(refused[stage])] != issue) begin
        tb_error($sformatf(
                 "refused load issued in cycle %0d, not %0d, case not exercised",
                 env.sched.issue_cycle[rob_id_of(
                     refused[stage]
                 )],
                 issue
                 ));
      end
      finish_round($sformatf("free-MSHR pulse in L%0d of a refused load", stage), 150);
    end
    if (env.l1d.refusals < 3) tb_error("fewer than 3 refusals, case not exercised");
    finish_program();
  endtask

  // The head load misses and its line is written by another hart and
  // invalidated around its miss response and miss data
  task automatic review_head_inval();
    int     prog  [$];
    int     first [$];
    int     second[$];
    vaddr_t va    [$];
    directed_cfg();
    cfg.fill_min = 6;
    cfg.fill_max = 6;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int d = -2; d <= 8; d++) begin
      first.push_back(d);
      second.push_back(-100);
    end
    for (int d = -2; d <= 4; d++) begin
      first.push_back(d);
      second.push_back(d + 3);
    end
    foreach (first[r]) begin
      va.push_back(env.prog.page_va(0) + vaddr_t'(r * 64 + 16));
      prog.push_back(add_load(va[r], 1));
    end
    start();

    foreach (prog[r]) begin
      tb_review_watch w;
      longint         issue;
      longint         response;
      xdata_t         allowed    [$];
      longint         write_cycle[$];
      bit             ok;
      if (too_many_errors()) return;
      make_absent(va[r]);
      w = watch(prog[r]);
      env.disp.stop_at = prog[r] + 1;
      wait_dispatched(prog[r], "head load");
      issue    = tb_cycle + 2;
      response = issue + 3;
      void'(release_issue(prog[r], issue));
      allowed.push_back(memory_dword(va[r]));

      // Invalidations shown at the response cycle plus each offset
      for (int n = 0; n < 2; n++) begin
        int offset;
        offset = (n == 0) ? first[r] : second[r];
        if (offset < -2) continue;
        tick_until(response + longint'(offset) - 2);
        allowed.push_back(64'hc0de_0000_0000_0000 + (64'(r) << 16) + 64'(n));
        write_cycle.push_back(tb_cycle);
        external_write(va[r], allowed[$]);
      end
      finish_round($sformatf("head load with invalidations at %0d and %0d", first[r], second[r]),
                   300);
      if (!retired_ok(w, "head load")) continue;
      if (w.first_issue != issue) begin
        tb_error($sformatf(
                 "head load issued in cycle %0d, not %0d, case not exercised", w.first_issue, issue
                 ));
      end
      if (w.wb_cycle > issue + 200) tb_error("head load took over 200 cycles");
      ok = w.value == allowed[0];
      foreach (write_cycle[n]) begin
        if (write_cycle[n] < w.wb_cycle && w.value == allowed[n+1]) ok = 1'b1;
      end
      if (!ok) begin
        tb_error($sformatf(
                 "head load returned %h, not current between issue %0d and writeback %0d",
                 w.value,
                 issue,
                 w.wb_cycle
                 ));
      end
    end
    finish_program();
  endtask

  // Store x, then loads A and B of x around the done response of its write,
  // with another hart writing x no earlier than the cycle after it
  task automatic review_done_before_inval();
    int          store_prog[$];
    int          a_prog    [$];
    int          b_prog    [$];
    int          a_offset  [$];
    int          b_offset  [$];
    int          inv_offset[$];
    vaddr_t      va        [$];
    int unsigned rounds;
    // Issue cycles from the done response. B can finish with the own value
    // ahead of the invalidation while A reads after it.
    int          a_choice  [4] = '{-3, 0, 3, 5};
    int          b_choice  [4] = '{-4, -2, 0, 3};
    int          k_choice  [3] = '{1, 2, 4};
    directed_cfg();
    cfg.wr_min = 6;
    cfg.wr_max = 6;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    rounds = 0;
    foreach (a_choice[i]) begin
      foreach (b_choice[j]) begin
        foreach (k_choice[n]) begin
          vaddr_t x;
          x = env.prog.page_va(1) + vaddr_t'(rounds * 64 + 8);
          va.push_back(x);
          a_offset.push_back(a_choice[i]);
          b_offset.push_back(b_choice[j]);
          inv_offset.push_back(k_choice[n]);
          store_prog.push_back(add_store(x, 64'h1111_0000_0000_0000 + 64'(rounds)));
          a_prog.push_back(add_load(x, 1));
          b_prog.push_back(add_load(x, 1));
          rounds++;
        end
      end
    end
    start();

    foreach (va[r]) begin
      tb_review_watch a;
      tb_review_watch b;
      longint         done_cycle;
      xdata_t         own;
      xdata_t         other;
      if (too_many_errors()) return;
      own              = 64'h1111_0000_0000_0000 + 64'(r);
      other            = 64'h2222_0000_0000_0000 + 64'(r);
      a                = watch(a_prog[r]);
      b                = watch(b_prog[r]);
      env.disp.stop_at = b_prog[r] + 1;

      // Done response predicted from the accepted write
      done_cycle       = -1;
      for (int i = 0; i < 400 && done_cycle < 0 && !too_many_errors(); i++) begin
        tick();
        foreach (env.l1d.writes[w]) begin
          if (env.l1d.writes[w].line == env.line_of(va[r])) done_cycle = env.l1d.writes[w].ready;
        end
      end
      if (done_cycle < 0) begin
        tb_error("store was never written to the L1D");
        return;
      end
      void'(release_issue(a_prog[r], done_cycle + longint'(a_offset[r])));
      void'(release_issue(b_prog[r], done_cycle + longint'(b_offset[r])));
      tick_until(done_cycle - 1);
      if (!env.l1d.done_valid || env.l1d.done_line != env.line_of(va[r])) begin
        tb_error($sformatf("done response not in cycle %0d, case not exercised", done_cycle));
      end
      tick_until(done_cycle + longint'(inv_offset[r]) - 2);
      external_write(va[r], other);
      finish_round("store with two loads", 400);

      if (!retired_ok(a, "load A") || !retired_ok(b, "load B")) continue;
      if ((a.value != own && a.value != other) || (b.value != own && b.value != other) ||
          (a.value == other && b.value == own)) begin
        tb_error($sformatf(
                 "A %h, B %h, own store %h, other hart %h, A at %0d, B at %0d, invalidation at %0d",
                 a.value,
                 b.value,
                 own,
                 other,
                 a_offset[r],
                 b_offset[r],
                 inv_offset[r]
                 ));
      end
    end
    finish_program();
  endtask

  // LR x, SC.aqrl x, load y: the load sends no L1D request before the SC
  // response, whether the SC succeeds, fails in the L1D or fails locally
  task automatic review_sc_aq();
    int     lr_prog[6];
    int     sc_prog[6];
    int     ld_prog[6];
    vaddr_t x      [6];
    directed_cfg();
    cfg.amo_max = 10;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 6; r++) begin
      x[r] = env.prog.page_va(0) + vaddr_t'(r * 128);
      env.prog.add_lr(x[r], SIZE_D);
      lr_prog[r] = env.prog.ops.size() - 1;
      env.prog.add_sc(x[r], SIZE_D, 64'h5c5c_0000 + 64'(r), 1, 1);
      sc_prog[r] = env.prog.ops.size() - 1;
      ld_prog[r] = add_load(x[r] + 64'h48);
    end
    start();

    for (int r = 0; r < 6 && !too_many_errors(); r++) begin
      int             variant;
      lq_idx_t        load_id;
      bit             answered;
      bit             inv_sent;
      int unsigned    atomics_base;
      longint         early;
      longint         shown;
      bit             asked        [LD_PIPES];
      bit             asked_early  [LD_PIPES];
      tb_review_watch sc;
      variant                       = r % 3;
      cfg.sc_fail_pct               = (variant == 1) ? 100 : 0;
      env.ref_model.sc_must_succeed = variant == 0;
      atomics_base                  = env.l1d.atomics;
      sc                            = watch(sc_prog[r], 0);
      env.disp.stop_at              = ld_prog[r] + 1;
      wait_dispatched(ld_prog[r], "load after the SC");
      load_id  = lq_of(ld_prog[r]);
      answered = 1'b0;
      inv_sent = 1'b0;
      early    = -1;
      shown    = -1;
      for (int p = 0; p < LD_PIPES; p++) begin
        asked[p]       = 1'b0;
        asked_early[p] = 1'b0;
      end

      // A request killed by its tag in the next cycle reads nothing, so only
      // a request that gets a response counts as sent
      for (int i = 0; i < 600 && !too_many_errors(); i++) begin
        tick();
        if (sc.written) answered = 1'b1;
        for (int p = 0; p < LD_PIPES; p++) begin
          if (asked[p] && asked_early[p] && env.l1d.rsp_valid[p] && early < 0) early = tb_cycle - 1;
          asked[p]       = env.l1d.req_valid[p] && env.l1d.req[p].id == load_id;
          asked_early[p] = !answered;
          if (asked[p] && !answered && shown < 0) shown = tb_cycle;
        end
        if (env.l1d.atomics == atomics_base + 2 && env.l1d.amo_rsp_valid) answered = 1'b1;
        if (variant == 2 && !inv_sent && env.l1d.atomics == atomics_base + 1) begin
          invalidate_line(x[r]);
          inv_sent = 1'b1;
        end
        if (env.disp.next_prog > ld_prog[r] && env.rob.live_ops() == 0) break;
      end
      finish_round("LR, SC and load", 100);
      if (shown >= 0 && early < 0) begin
        tb_info($sformatf(
                "load request in cycle %0d ahead of the SC response was killed by its tag", shown));
      end
      if (early >= 0) begin
        tb_error($sformatf(
                 "load after SC.aqrl (%s) sent an L1D request in cycle %0d, before the SC response",
                 (variant == 0) ? "succeeds" : (variant == 1) ? "fails in the L1D" :
                           "fails locally",
                 early
                 ));
      end
      if (!retired_ok(sc, "SC")) continue;
      if (sc.value != ((variant == 0) ? 64'd0 : 64'd1)) begin
        tb_error($sformatf("SC variant %0d returned %h", variant, sc.value));
      end
    end
    cfg.sc_fail_pct = 0;
    finish_program();
  endtask

  // ===========================================================================
  // Model cases
  // ===========================================================================

  // Two loads of x miss, the younger gets old miss data first and is
  // marked by another hart's write, the older one then takes the new data
  task automatic model_late_port_marks();
    int     a_prog[3];
    int     b_prog[3];
    vaddr_t x     [3];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 3; r++) begin
      x[r]      = env.prog.page_va(1) + vaddr_t'(r * 64 + 24);
      a_prog[r] = add_load(x[r]);
      b_prog[r] = add_load(x[r]);
    end
    start();

    for (int r = 0; r < 3 && !too_many_errors(); r++) begin
      tb_review_watch a;
      tb_review_watch b;
      xdata_t         old_value;
      xdata_t         new_value;
      make_absent(x[r]);
      cfg.fill_min     = 400;
      cfg.fill_max     = 400;
      a                = watch(a_prog[r]);
      b                = watch(b_prog[r]);
      env.disp.stop_at = b_prog[r] + 1;
      wait_fill_owed(a_prog[r], "load A");
      wait_fill_owed(b_prog[r], "load B");
      cfg.fill_min = 4;
      cfg.fill_max = 4;
      set_fill_ready(lq_of(b_prog[r]), tb_cycle + 2);
      for (int i = 0; i < 50 && !b.written; i++) tick();
      if (!b.written) tb_error("load B did not write back its miss data");
      ticks(r);
      old_value = memory_dword(x[r]);
      new_value = 64'h0ddc_0000_0000_0000 + 64'(r);
      external_write(x[r], new_value);
      ticks(4 + r);
      set_fill_ready(lq_of(a_prog[r]), tb_cycle + 2);
      finish_round("two loads of one line", 400);
      if (!retired_ok(a, "load A") || !retired_ok(b, "load B")) continue;
      if (a.value == new_value && b.value == old_value) begin
        tb_error($sformatf(
                 "older load returned the new value %h and the younger the old %h", a.value, b.value
                 ));
      end else if ((a.value != old_value && a.value != new_value) ||
                   (b.value != old_value && b.value != new_value)) begin
        tb_error($sformatf(
                 "loads returned %h and %h, neither old %h nor new %h",
                 a.value,
                 b.value,
                 old_value,
                 new_value
                 ));
      end
    end
    finish_program();
  endtask

  // LR x waits behind a missing head load while a younger load of x reads
  // the old value and is marked, then the LR reads the new value
  task automatic model_lr_marks();
    int     head_prog[2];
    int     lr_prog  [2];
    int     ld_prog  [2];
    vaddr_t x        [2];
    vaddr_t h        [2];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < 2; r++) begin
      h[r]         = env.prog.page_va(2) + vaddr_t'(r * 64);
      x[r]         = env.prog.page_va(1) + vaddr_t'(r * 64 + 32);
      head_prog[r] = add_load(h[r]);
      env.prog.add_lr(x[r], SIZE_D);
      lr_prog[r] = env.prog.ops.size() - 1;
      ld_prog[r] = add_load(x[r]);
    end
    start();

    for (int r = 0; r < 2 && !too_many_errors(); r++) begin
      tb_review_watch lr;
      tb_review_watch ld;
      xdata_t         old_value;
      xdata_t         new_value;
      bit             released;
      make_absent(h[r]);
      make_absent(x[r]);
      cfg.fill_min     = 400;
      cfg.fill_max     = 400;
      lr               = watch(lr_prog[r]);
      ld               = watch(ld_prog[r]);
      env.disp.stop_at = ld_prog[r] + 1;
      wait_fill_owed(head_prog[r], "head load");
      released = 1'b0;
      for (int i = 0; i < 80 && !ld.written; i++) begin
        if (!released && env.rob.find_prog(
                ld_prog[r]
            ) >= 0 && find_fill(
                lq_of(ld_prog[r])
            ) >= 0) begin
          set_fill_ready(lq_of(ld_prog[r]), tb_cycle + 2);
          released = 1'b1;
        end
        tick();
      end
      if (!ld.written && mem_model == MM_RVWMO) begin
        tb_error("RVWMO: load of x did not pass the LR, case not exercised");
      end
      old_value = memory_dword(x[r]);
      new_value = 64'h1a1a_0000_0000_0000 + 64'(r);
      external_write(x[r], new_value);
      ticks(3);
      cfg.fill_min = 4;
      cfg.fill_max = 4;
      set_fill_ready(lq_of(head_prog[r]), tb_cycle + 2);
      if (!released) begin
        for (int i = 0; i < 300 && !released && !too_many_errors(); i++) begin
          tick();
          if (env.rob.find_prog(ld_prog[r]) >= 0 && find_fill(lq_of(ld_prog[r])) >= 0) begin
            set_fill_ready(lq_of(ld_prog[r]), tb_cycle + 2);
            released = 1'b1;
          end
          if (ld.written) released = 1'b1;
        end
      end
      finish_round("LR behind a head miss", 600);
      if (!retired_ok(lr, "LR") || !retired_ok(ld, "load")) continue;
      if (lr.value == new_value && ld.value == old_value) begin
        tb_error($sformatf(
                 "LR returned the new value %h and the younger load the old %h", lr.value, ld.value
                 ));
      end
    end
    finish_program();
  endtask

  // Invalidation between the L1D accepting an LR and its response
  task automatic model_lr_resv_accept();
    int          lr_prog   [8];
    int          sc_prog   [8];
    vaddr_t      x         [8];
    int unsigned exercised;
    directed_cfg();
    cfg.amo_min = 7;
    cfg.amo_max = 7;
    build_env();
    env.ref_model.sc_must_succeed = 0;
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 8; r++) begin
      x[r] = env.prog.page_va(0) + vaddr_t'(r * 64 + 40);
      env.prog.add_lr(x[r], SIZE_D);
      lr_prog[r] = env.prog.ops.size() - 1;
      env.prog.add_sc(x[r], SIZE_D, 64'h3c3c + 64'(r));
      sc_prog[r] = env.prog.ops.size() - 1;
      void'(add_load(x[r]));
    end
    start();

    exercised = 0;
    for (int r = 0; r < 8 && !too_many_errors(); r++) begin
      tb_review_watch lr;
      tb_review_watch sc;
      longint         accept;
      int unsigned    atomics_before;
      int             offset;
      offset            = r % 4 + 1;
      cfg.amo_stall_pct = 100;
      lr                = watch(lr_prog[r]);
      sc                = watch(sc_prog[r], 0);
      env.disp.stop_at  = sc_prog[r] + 2;
      for (int i = 0; i < 300 && !env.l1d.amo_waiting && !too_many_errors(); i++) tick();
      if (!env.l1d.amo_waiting) begin
        tb_error("LR never presented to the L1D");
        return;
      end
      atomics_before    = env.l1d.atomics;
      cfg.amo_stall_pct = 0;
      accept            = tb_cycle + 2;

      // Invalidation in the cycle accept + offset, the write after the LR read
      tick_until(accept + longint'(offset) - 2);
      invalidate_line(x[r]);
      tick_until(accept);
      if (env.l1d.atomics != atomics_before + 1) begin
        tb_error($sformatf("LR not accepted in cycle %0d, case not exercised", accept));
      end
      if (env.l1d.amo_busy) exercised++;
      external_write(x[r], 64'h7e7e_0000_0000_0000 + 64'(r), 0);
      finish_round("LR and SC", 400);
      if (!retired_ok(lr, "LR") || !retired_ok(sc, "SC")) continue;
      if (sc.value != 64'd1) begin
        tb_error($sformatf(
                 "SC succeeded after an invalidation %0d cycles after the LR was accepted", offset
                 ));
      end
    end
    finish_program();
    if (exercised != 8) begin
      tb_error($sformatf("only %0d of 8 LR responses came after the invalidation", exercised));
    end
  endtask

  // Miss data two cycles after the miss response, in the cycle after L4
  task automatic model_fill_gap();
    int          loads     [$];
    int unsigned exact;
    bit          was_valid;
    lq_idx_t     last_id;
    directed_cfg();
    cfg.fill_min   = 2;
    cfg.fill_max   = 2;
    cfg.mshr_count = 16;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int i = 0; i < 12; i++) begin
      loads.push_back(add_load(env.prog.page_va(1) + vaddr_t'(i * 64), i % 3 != 2));
    end
    start();
    foreach (loads[i]) make_absent(env.prog.ops[loads[i]].va);

    // Held loads issue one every eight cycles, the others when dispatched
    exact            = 0;
    was_valid        = 1'b0;
    last_id          = '0;
    env.disp.stop_at = env.prog.ops.size();
    for (int i = 0; i < 2000 && !too_many_errors(); i++) begin
      tick();
      if (i % 8 == 0 && i / 8 < loads.size()) void'(release_issue(loads[i/8], tb_cycle + 2));
      if (env.l1d.fill_valid && (!was_valid || env.l1d.fill_cur.id != last_id)) begin
        if (env.l1d.fill_cur.ready == tb_cycle + 1) exact++;
      end
      was_valid = env.l1d.fill_valid;
      last_id   = env.l1d.fill_cur.id;
      if (env.disp.next_prog >= env.disp.stop_at && env.rob.live_ops() == 0) break;
    end
    finish_program();
    tb_info($sformatf(
            "%0d of %0d miss data transfers two cycles after their miss response",
            exact,
            env.l1d.fills_sent
            ));
    if (exact < 8) tb_error("fewer than 8 miss data transfers at the earliest cycle");
  endtask

  // Invalidation in L2 to L6 of a younger load that hits, behind a head miss
  task automatic model_inval_l4();
    int     head_prog[5];
    int     y_prog   [5];
    vaddr_t h        [5];
    vaddr_t x        [5];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < 5; r++) begin
      h[r]         = env.prog.page_va(2) + vaddr_t'(r * 64);
      x[r]         = env.prog.page_va(1) + vaddr_t'(r * 64 + 48);
      head_prog[r] = add_load(h[r]);
      y_prog[r]    = add_load(x[r], 1);
    end
    start();

    for (int r = 0; r < 5 && !too_many_errors(); r++) begin
      tb_review_watch y;
      longint         issue;
      int             stage;
      xdata_t         old_value;
      xdata_t         new_value;
      stage = r + 2;
      make_absent(h[r]);
      cfg.fill_min     = 400;
      cfg.fill_max     = 400;
      y                = watch(y_prog[r]);
      env.disp.stop_at = y_prog[r] + 1;
      wait_fill_owed(head_prog[r], "head load");
      wait_dispatched(y_prog[r], "younger load");
      cfg.fill_min = 4;
      cfg.fill_max = 4;
      issue        = tb_cycle + 2;
      void'(release_issue(y_prog[r], issue));
      tick_until(issue + longint'(stage) - 2);
      old_value = memory_dword(x[r]);
      new_value = 64'h4444_0000_0000_0000 + 64'(r);
      external_write(x[r], new_value);
      ticks(12);
      set_fill_ready(lq_of(head_prog[r]), tb_cycle + 2);
      finish_round("younger load behind a head miss", 300);
      if (!retired_ok(y, "younger load")) continue;
      if (y.first_issue != issue) begin
        tb_error(
            $sformatf(
            "younger load issued in cycle %0d, not %0d, case not exercised", y.first_issue, issue));
      end
      if (stage >= 4 && y.first_wb_cycle != issue + 4) begin
        tb_error("younger load did not write back in L4, case not exercised");
      end
      if (mem_model == MM_RVTSO || stage <= 3) begin
        if (y.value != new_value) begin
          tb_error($sformatf(
                   "invalidation in L%0d: load retired %h, expected the new value %h",
                   stage,
                   y.value,
                   new_value
                   ));
        end
      end else begin
        if (y.value != new_value && y.value != old_value) begin
          tb_error($sformatf(
                   "invalidation in L%0d: load retired %h, neither old nor new", stage, y.value));
        end
        if (replays_for(y.first_rob_id) != 0) begin
          tb_error($sformatf("RVWMO: replay request for a marked load with no older load of x"));
        end
      end
    end
    finish_program();
  endtask

  // Four done loads of one line retire in the cycle of its invalidation,
  // and a fifth does not
  task automatic model_inval_retiring();
    int     loads[5];
    vaddr_t x;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    x = env.prog.page_va(1) + 64'h2c0;
    for (int i = 0; i < 5; i++) loads[i] = add_load(x + ((i % 2 == 1) ? 64'd8 : 64'd0));
    start();

    begin
      tb_review_watch w        [5];
      rob_id_t        ids      [5];
      xdata_t         old_value[2];
      bit             all_done;
      cfg.retire_stall_pct = 100;
      foreach (loads[i]) w[i] = watch(loads[i]);
      env.disp.stop_at = env.prog.ops.size();
      all_done         = 1'b0;
      for (int i = 0; i < 200 && !all_done && !too_many_errors(); i++) begin
        tick();
        all_done = 1'b1;
        foreach (w[n]) if (!w[n].written) all_done = 1'b0;
      end
      if (!all_done) begin
        tb_error("loads did not all write back");
        return;
      end
      foreach (loads[i]) ids[i] = rob_id_of(loads[i]);
      old_value[0] = memory_dword(x);
      old_value[1] = memory_dword(x + 64'd8);
      external_write(x, 64'h5151_0000_0000_0000);
      cfg.retire_stall_pct = 0;
      tick();
      cfg.retire_stall_pct = 100;
      if (env.rob.retire_cur != 4 || env.l1d.inv_valid != 1'b1) begin
        tb_error($sformatf(
                 "retire count %0d with invalidation %0b, case not exercised",
                 env.rob.retire_cur,
                 env.l1d.inv_valid
                 ));
      end
      ticks(8);
      for (int i = 0; i < 4; i++) begin
        if (replays_for(ids[i]) != 0) begin
          tb_error($sformatf("replay request for load %0d, which retired with the invalidation", i
                   ));
        end
      end
      if (mem_model == MM_RVTSO && replays_for(ids[4]) == 0) begin
        tb_error("RVTSO: no replay request for the done load that did not retire");
      end
      if (mem_model == MM_RVWMO && replays_for(ids[4]) != 0) begin
        tb_error("RVWMO: replay request for a marked load with no older load executing");
      end
      cfg.retire_stall_pct = 0;
      finish_round("five loads of one line", 200);
      for (int i = 0; i < 4; i++) begin
        if (retired_ok(w[i], "retiring load") && w[i].value != old_value[i%2]) begin
          tb_error($sformatf("load %0d returned %h, expected %h", i, w[i].value, old_value[i%2]));
        end
      end
      if (retired_ok(
              w[4], "fifth load"
          ) && mem_model == MM_RVTSO && w[4].value != 64'h5151_0000_0000_0000) begin
        tb_error($sformatf("RVTSO: fifth load retired %h after the invalidation", w[4].value));
      end
    end
    finish_program();
  endtask

  // A store of the line of the youngest CSB entry leaves the SQ around the
  // cycle that entry is loaded into the write stage
  task automatic model_merge_write_stage();
    int z_prog[7];
    int a_prog[7];
    int b_prog[7];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < 7; r++) begin
      vaddr_t x;
      x         = env.prog.page_va(1) + vaddr_t'(r * 64);
      z_prog[r] = add_store(env.prog.page_va(2) + vaddr_t'(r * 64), 64'h2020 + 64'(r));
      a_prog[r] = add_store(x, 64'haaaa_0000 + 64'(r));
      b_prog[r] = add_store(x + 64'd8, 64'hbbbb_0000 + 64'(r), 1);
    end
    start();

    for (int r = 0; r < 7 && !too_many_errors(); r++) begin
      bit retiring;
      cfg.wr_stall_pct = 100;
      env.disp.stop_at = b_prog[r] + 1;
      wait_dispatched(b_prog[r], "store B");
      for (int i = 0; i < 200 && env.rob.find_prog(a_prog[r]) >= 0; i++) tick();
      ticks(6);
      void'(release_issue(b_prog[r], tb_cycle + 2));
      retiring = 1'b0;
      for (int i = 0; i < 200 && !retiring && !too_many_errors(); i++) begin
        int idx;
        tick();
        idx      = env.rob.find_prog(b_prog[r]);
        retiring = idx >= 0 && idx < int'(env.rob.retire_cur);
      end
      if (!retiring) tb_error("store B never retired");
      ticks(r);
      cfg.wr_stall_pct = 0;
      finish_round("three stores", 300);
    end
    finish_program();
  endtask

  // Invalidation of a miss-waiting younger load one to four cycles ahead of
  // its miss data, which was read before the other hart's write
  task automatic model_inval_miss_wait();
    int     head_prog[3];
    int     y_prog   [3];
    vaddr_t h        [3];
    vaddr_t x        [3];
    int     ahead    [3] = '{1, 2, 4};
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < 3; r++) begin
      h[r]         = env.prog.page_va(2) + vaddr_t'(r * 64 + 8);
      x[r]         = env.prog.page_va(1) + vaddr_t'(r * 64 + 56);
      head_prog[r] = add_load(h[r]);
      y_prog[r]    = add_load(x[r]);
    end
    start();

    for (int r = 0; r < 3 && !too_many_errors(); r++) begin
      tb_review_watch y;
      longint         fill_cycle;
      xdata_t         new_value;
      make_absent(h[r]);
      make_absent(x[r]);
      cfg.fill_min     = 400;
      cfg.fill_max     = 400;
      y                = watch(y_prog[r]);
      env.disp.stop_at = y_prog[r] + 1;
      wait_fill_owed(head_prog[r], "head load");
      wait_fill_owed(y_prog[r], "younger load");
      cfg.fill_min = 4;
      cfg.fill_max = 4;
      ticks(3);
      fill_cycle = tb_cycle + 8;
      set_fill_ready(lq_of(y_prog[r]), fill_cycle);
      tick_until(fill_cycle - longint'(ahead[r]) - 2);
      invalidate_line(x[r]);
      tick_until(fill_cycle - 1);
      if (!env.l1d.fill_valid || env.l1d.fill_cur.id != lq_of(y_prog[r])) begin
        tb_error($sformatf("miss data not shown in cycle %0d, case not exercised", fill_cycle));
      end
      new_value = 64'h6262_0000_0000_0000 + 64'(r);
      external_write(x[r], new_value, 0);
      ticks(4);
      set_fill_ready(lq_of(head_prog[r]), tb_cycle + 2);
      finish_round("miss-waiting load", 300);
      if (retired_ok(y, "younger load") && y.value != new_value) begin
        tb_error(
            $sformatf(
            "load took miss data %h read before the invalidation, expected %h", y.value, new_value
            ));
      end
    end
    finish_program();
  endtask

  // A load killed in L2, L3 or L4 of its miss, dispatched again to the
  // same LQ index while the old miss data is owed
  task automatic model_owed_reuse();
    int     prog[3];
    vaddr_t x   [3];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 3; r++) begin
      x[r]    = env.prog.page_va(1) + vaddr_t'(r * 64 + 8);
      prog[r] = add_load(x[r], 1);
    end
    start();

    for (int r = 0; r < 3 && !too_many_errors(); r++) begin
      tb_review_watch w;
      longint         issue;
      int             idx;
      int             stage;
      lq_idx_t        id;
      int unsigned    flushes;
      bit             again;
      xdata_t         new_value;
      stage = r + 2;
      make_absent(x[r]);
      cfg.fill_min     = 400;
      cfg.fill_max     = 400;
      w                = watch(prog[r]);
      env.disp.stop_at = prog[r] + 1;
      wait_dispatched(prog[r], "load");
      idx     = env.rob.find_prog(prog[r]);
      id      = env.rob.q[idx].lq_ptr.idx;
      issue   = tb_cycle + 2;
      flushes = env.rob.flush_count[2];
      void'(release_issue(prog[r], issue));
      env.rob.q[idx].replay_pending = 1'b1;
      env.rob.q[idx].replay_cycle   = issue + longint'(stage);
      tick_until(issue + longint'(stage) + 1);
      if (env.rob.flush_count[2] != flushes + 1) tb_error("flush of the load not taken");
      cfg.fill_min = 4;
      cfg.fill_max = 4;

      // Second instance issued as soon as it is dispatched
      again        = 1'b0;
      for (int i = 0; i < 100 && !again; i++) begin
        tick();
        again = release_issue(prog[r], tb_cycle + 2);
      end
      if (!again) tb_error("load not dispatched again after the flush");
      if (lq_of(prog[r]) != id) tb_error("load not dispatched to the same LQ index");
      ticks(8);
      new_value = 64'h1313_0000_0000_0000 + 64'(r);
      if (find_fill(id) >= 0) begin
        longint fill_cycle;
        fill_cycle = tb_cycle + 3;
        set_fill_ready(id, fill_cycle);
        tick_until(fill_cycle - 1);
        if (!env.l1d.fill_valid || env.l1d.fill_cur.id != id) begin
          tb_error($sformatf("old miss data not shown in cycle %0d, case not exercised", fill_cycle
                   ));
        end
      end else if (stage >= 3) begin
        tb_error($sformatf("no miss data owed after a flush in L%0d, case not exercised", stage));
      end
      external_write(x[r], new_value);
      finish_round("load after a flush in its miss", 300);
      if (retired_ok(w, "load") && w.value != new_value) begin
        tb_error($sformatf("flush in L%0d: load returned %h, expected %h", stage, w.value, new_value
                 ));
      end
    end
    finish_program();
  endtask

  // A forwarded store leaves a full SQ around the load's L1 cycle and its
  // entry is taken by a new store of the same address
  task automatic model_sq_reuse();
    int     first_store[8];
    int     load_prog  [8];
    int     new_store  [8];
    vaddr_t x          [8];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    for (int r = 0; r < 8; r++) begin
      x[r]           = env.prog.page_va(1) + vaddr_t'(r * 64 + 16);
      first_store[r] = add_store(x[r], 64'h0f0f_0000_0000_0000 + 64'(r));
      for (int i = 1; i < 4; i++) void'(add_store(env.prog.page_va(2) + vaddr_t'(i * 8), 64'(i)));
      load_prog[r] = add_load(x[r], 1);
      for (int i = 0; i < 44; i++) begin
        void'(add_store(env.prog.page_va(3) + vaddr_t'(i * 8), 64'(r * 100 + i)));
      end
      new_store[r] = add_store(x[r], 64'hf0f0_0000_0000_0000 + 64'(r));
      for (int i = 1; i < 4; i++)
      void'(add_store(env.prog.page_va(2) + vaddr_t'(64 + i * 8), 64'(i)));
    end
    start();

    for (int r = 0; r < 8 && !too_many_errors(); r++) begin
      bit ready;
      cfg.retire_stall_pct = 100;
      env.disp.stop_at     = new_store[r] + 4;
      ready                = 1'b0;
      for (int i = 0; i < 400 && !ready && !too_many_errors(); i++) begin
        tick();
        ready = completed(first_store[r] + 3) && env.rob.find_prog(load_prog[r]) >= 0;
      end
      ticks(40);
      if (!ready || env.disp.valid == '0 || env.rob.find_prog(new_store[r]) >= 0) begin
        tb_error("dispatch not held by a full SQ, case not exercised");
        return;
      end
      cfg.retire_stall_pct = 0;
      void'(release_issue(load_prog[r], tb_cycle + 2 + longint'(r)));
      finish_round("load of a store leaving a full SQ", 600);
    end
    finish_program();
  endtask

  // Store crossing a doubleword and a load of its second half, issued
  // around the cycle the store leaves the SQ (not built yet)
  task automatic model_split(bit before_leave);
    int store_prog[4];
    int load_prog [4];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 4; r++) begin
      vaddr_t x;
      x             = env.prog.page_va(1) + vaddr_t'(r * 64);
      store_prog[r] = add_store(x + 64'd4, 64'h0102_0304_0506_0708 + 64'(r));
      load_prog[r]  = add_load(x + 64'd8, 1, SIZE_W);
    end
    start();

    for (int r = 0; r < 4 && !too_many_errors(); r++) begin
      cfg.retire_stall_pct = 100;
      env.disp.stop_at     = load_prog[r] + 1;
      wait_dispatched(load_prog[r], "load");
      wait_completed(store_prog[r], "split store");
      if (before_leave) begin
        void'(release_issue(load_prog[r], tb_cycle + 2));
        ticks(r);
        cfg.retire_stall_pct = 0;
      end else begin
        cfg.retire_stall_pct = 0;
        void'(release_issue(load_prog[r], tb_cycle + 2 + longint'(r)));
      end
      finish_round("split store and load", 500);
    end
    finish_program();
  endtask

  // Load of the second half of a split store executes before the store's
  // address is known (not built yet)
  task automatic model_split_complete();
    int store_prog[3];
    int load_prog [3];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 3; r++) begin
      vaddr_t x;
      x             = env.prog.page_va(1) + vaddr_t'(r * 64 + 16);
      store_prog[r] = add_store(x + 64'd4, 64'h1112_1314_1516_1718 + 64'(r), 1);
      load_prog[r]  = add_load(x + 64'd8, 0, SIZE_W);
    end
    start();

    for (int r = 0; r < 3 && !too_many_errors(); r++) begin
      env.disp.stop_at = load_prog[r] + 1;
      wait_completed(load_prog[r], "load of the second half");
      void'(release_issue(store_prog[r], tb_cycle + 2 + longint'(r)));
      finish_round("split store after its load", 500);
    end
    finish_program();
  endtask

  // ===========================================================================
  // Corner cases
  // ===========================================================================

  // A doubleword load over two word stores: both in the SQ, both in the CSB,
  // one in each, and the load ahead of their addresses
  task automatic corner_two_stores();
    int first [4];
    int second[4];
    int load  [4];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 4; r++) begin
      vaddr_t x;
      bit     speculative;
      x = env.prog.page_va(1) + vaddr_t'(r * 64 + 8);
      speculative = r == 3;
      first[r] = add_store(x, 64'h0000_0000_a1a2_a3a4 + 64'(r << 8), speculative, SIZE_W);
      second[r] = add_store(x + 64'd4, 64'h0000_0000_b1b2_b3b4 + 64'(r << 8), speculative || r == 2,
                            SIZE_W);
      load[r] = add_load(x, !speculative);
    end
    start();

    for (int r = 0; r < 4 && !too_many_errors(); r++) begin
      tb_review_watch w;
      w                = watch(load[r], 0);
      env.disp.stop_at = load[r] + 1;
      case (r)
        0: begin
          cfg.retire_stall_pct = 100;
          wait_dispatched(load[r], "load");
          wait_completed(second[r], "second store");
          void'(release_issue(load[r], tb_cycle + 2));
          ticks(12);
          if (w.written) tb_error("load over two stores in the SQ wrote back while they were held");
          cfg.retire_stall_pct = 0;
        end
        1: begin
          cfg.wr_stall_pct = 100;
          wait_dispatched(load[r], "load");
          for (int i = 0; i < 100 && env.rob.find_prog(second[r]) >= 0; i++) tick();
          ticks(4);
          void'(release_issue(load[r], tb_cycle + 2));
          ticks(12);
          cfg.wr_stall_pct = 0;
        end
        2: begin
          cfg.wr_stall_pct = 100;
          wait_dispatched(load[r], "load");
          for (int i = 0; i < 100 && env.rob.find_prog(first[r]) >= 0; i++) tick();
          ticks(4);
          void'(release_issue(load[r], tb_cycle + 2));
          ticks(6);
          void'(release_issue(second[r], tb_cycle + 2));
          ticks(6);
          cfg.wr_stall_pct = 0;
        end
        default: begin
          wait_completed(load[r], "speculative load");
          void'(release_issue(first[r], tb_cycle + 2));
          void'(release_issue(second[r], tb_cycle + 3));
        end
      endcase
      finish_round("load over two stores", 400);
      void'(retired_ok(w, "load over two stores"));
    end
    finish_program();
  endtask

  // Store and load of the same page offset in different pages
  task automatic corner_4k_alias();
    int store_prog[3];
    int load_prog [3];
    int load_done;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 3; r++) begin
      vaddr_t offset;
      offset        = 64'h1c8 + 64'(r * 64);
      store_prog[r] = add_store(env.prog.page_va(0) + offset, 64'h4a4a_0000 + 64'(r), r == 1);
      load_prog[r]  = add_load(env.prog.page_va(1) + offset, r != 1);
    end
    start();

    // Address known and data missing when the load issues
    begin
      tb_review_watch w;
      w                = watch(load_prog[0], 0);
      env.disp.stop_at = load_prog[0] + 1;
      wait_dispatched(load_prog[0], "alias load");
      void'(set_data_cycle(store_prog[0], longint'(Held)));
      ticks(4);
      void'(release_issue(load_prog[0], tb_cycle + 2));
      ticks(20);
      if (!w.written) tb_error("load waited on a store to another page with the same offset");
      void'(set_data_cycle(store_prog[0], tb_cycle + 2));
      finish_round("alias with store data missing", 200);
    end

    // Load issued ahead of the store address
    env.disp.stop_at = load_prog[1] + 1;
    wait_completed(load_prog[1], "alias load ahead of the store");
    void'(release_issue(store_prog[1], tb_cycle + 2));
    finish_round("alias ahead of the store address", 200);

    // Store waiting in the CSB
    cfg.wr_stall_pct = 100;
    env.disp.stop_at = load_prog[2] + 1;
    wait_dispatched(load_prog[2], "alias load");
    for (int i = 0; i < 100 && env.rob.find_prog(store_prog[2]) >= 0; i++) tick();
    ticks(4);
    void'(release_issue(load_prog[2], tb_cycle + 2));
    ticks(20);
    cfg.wr_stall_pct = 0;
    finish_round("alias with the store in the CSB", 200);
    finish_program();

    expect_reg(REG_CNT_FORWARDS, '0, "CNT_FORWARDS after 4K aliases");
    expect_reg(REG_CNT_VIOLATIONS, '0, "CNT_VIOLATIONS after 4K aliases");
    expect_reg(REG_CNT_PRED_WAITS, '0, "CNT_PRED_WAITS after 4K aliases");
    expect_reg(REG_CNT_FALSE_WAITS, '0, "CNT_FALSE_WAITS after 4K aliases");
    for (int n = 1; n <= 6; n++) begin
      expect_reg(REG_CNT_REPLAY_BASE + 8'(8 * n), '0, $sformatf(
                 "CNT_REPLAY[%0d] after 4K aliases", n));
    end
    if (env.rob.replay_requests != 0) tb_error("replay request after 4K aliases");
  endtask

  // Store address issue (S0) at load issue (L0) minus one to plus two
  task automatic corner_same_cycle_resolve();
    int store_prog[8];
    int load_prog [8];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 8; r++) begin
      vaddr_t x;
      x             = env.prog.page_va(1) + vaddr_t'(r * 64 + 32);
      store_prog[r] = add_store(x, 64'h5a5a_5a5a_0000_0000 + 64'(r), 1);
      load_prog[r]  = add_load(x + ((r % 2 == 1) ? 64'd4 : 64'd0), 1, SIZE_W);
    end
    start();

    for (int r = 0; r < 8 && !too_many_errors(); r++) begin
      tb_review_watch w;
      longint         store_issue;
      int             delta;
      int unsigned    replays;
      delta            = r % 4 - 1;
      w                = watch(load_prog[r], 0);
      env.disp.stop_at = load_prog[r] + 1;
      wait_dispatched(load_prog[r], "load");
      store_issue = tb_cycle + 3;
      void'(release_issue(store_prog[r], store_issue));
      void'(release_issue(load_prog[r], store_issue + longint'(delta)));
      tick_until(store_issue - 1);
      if (sched_item(store_prog[r]) < 0 || !env.sched.items[sched_item(store_prog[r])].need_addr)
        tb_error("store address issued early");
      tick();
      if (sched_item(store_prog[r]) >= 0 && env.sched.items[sched_item(store_prog[r])].need_addr)
        tb_error($sformatf("store address not issued in cycle %0d, case not exercised", store_issue
                 ));
      tick_until(store_issue + 12);
      if (w.first_issue != store_issue + longint'(delta)) begin
        tb_error("load not issued in its planned cycle, case not exercised");
      end
      replays = replays_for(w.first_rob_id, store_issue);
      if (delta <= 0 && replays == 0) begin
        tb_error($sformatf(
                 "no replay request for a load %0d cycles from the store address issue", delta));
      end
      if (delta == 0 && replays > 0 && first_replay(
              w.first_rob_id, store_issue
          ) != store_issue + 3) begin
        tb_error($sformatf(
                 "replay request in cycle %0d, expected two cycles after S1 (%0d)",
                 first_replay(
                     w.first_rob_id, store_issue
                 ),
                 store_issue + 3
                 ));
      end
      if (delta > 0 && replays != 0) begin
        tb_error($sformatf(
                 "replay request for a load issued %0d cycles after the store address", delta));
      end
      finish_round("store address and load", 300);
      void'(retired_ok(w, "load"));
    end
    finish_program();
  endtask

  // Flush from a branch between a store and its forwarded load while the
  // load is in L1 to L5
  task automatic corner_flush_forward();
    int store_prog[5];
    int load_prog [5];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 5; r++) begin
      vaddr_t x;
      x                              = env.prog.page_va(1) + vaddr_t'(r * 64);
      store_prog[r]                  = add_store(x, 64'h7f7f_0000_1234_0000 + 64'(r));
      load_prog[r]                   = add_load(x, 1);
      env.prog.ops[load_prog[r]].gap = 1;
    end
    start();

    for (int r = 0; r < 5 && !too_many_errors(); r++) begin
      tb_review_watch w;
      longint         issue;
      int             idx;
      int             stage;
      int unsigned    flushes;
      bit             again;
      stage                = r + 1;
      cfg.retire_stall_pct = 100;
      w                    = watch(load_prog[r], 0);
      env.disp.stop_at     = load_prog[r] + 1;
      wait_dispatched(load_prog[r], "load");
      wait_completed(store_prog[r], "store");
      idx = env.rob.find_prog(load_prog[r]);
      if (idx < 1 || !env.rob.q[idx-1].phantom) begin
        tb_error("testbench: no branch between the store and the load");
        return;
      end
      issue   = tb_cycle + 2;
      flushes = env.rob.flush_count[2];
      void'(release_issue(load_prog[r], issue));
      env.rob.q[idx-1].replay_pending = 1'b1;
      env.rob.q[idx-1].replay_cycle   = issue + longint'(stage);
      tick_until(issue + longint'(stage) + 1);
      if (env.rob.flush_count[2] != flushes + 1) tb_error("branch flush not taken");
      if (w.first_issue != issue) begin
        tb_error("load not issued in its planned cycle, case not exercised");
      end
      again = 1'b0;
      for (int i = 0; i < 100 && !again; i++) begin
        tick();
        again = release_issue(load_prog[r], tb_cycle + 2);
      end
      if (!again) tb_error("load not dispatched again after the flush");
      ticks(10);
      cfg.retire_stall_pct = 0;
      finish_round("forwarded load after a branch flush", 300);
      void'(retired_ok(w, "load"));
    end
    finish_program();
  endtask

  // ===========================================================================
  // Event counters
  // ===========================================================================

  // Pipe and late writebacks that no flush of their own cycle kills, and the
  // pipe writebacks that it kills
  function void count_writebacks(inout longint counted, inout int unsigned killed);
    tb_sample_t s;
    tb_drive_t  d;
    s = env.last_sample;
    d = env.last_drive;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (!s.ld_wb_valid[p]) continue;
      if (d.flush_valid && tb_killed(s.ld_wb[p].rob_id, d.flush_rob_id, d.rob_head_id)) killed++;
      else counted++;
    end
    if (s.late_wb_valid && !(d.flush_valid && tb_killed(s.late_wb.rob_id, d.flush_rob_id,
                                                         d.rob_head_id))) begin
      counted++;
    end
  endfunction

  // Each load hits and is flushed from itself in the cycle of its pipe
  // writeback, which the core ignores, and then runs again. Two loads that
  // cross a doubleword, one inside a line and one across two lines, then
  // miss at the ROB head. CNT_LOADS must match the writebacks that no flush
  // of their cycle kills, and CNT_MISSES every miss response, the halves'
  // included.
  task automatic counters_flush_split();
    localparam int unsigned Rounds = 8;
    int          load     [Rounds];
    int          split    [2];
    vaddr_t      split_va [2];
    longint      counted;
    int unsigned killed;
    int unsigned misses_start;
    int unsigned misses_seen;
    xdata_t      loads_before;
    xdata_t      loads_after;
    xdata_t      misses_before;
    xdata_t      misses_after;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < Rounds; r++) load[r] = add_load(env.prog.page_va(1) + vaddr_t'(r * 64), 1);
    split_va[0] = env.prog.page_va(2) + 64'h104;
    split_va[1] = env.prog.page_va(2) + 64'h23c;
    foreach (split[k]) split[k] = add_load(split_va[k]);
    start();
    reg_read(REG_CNT_LOADS, loads_before);
    reg_read(REG_CNT_MISSES, misses_before);
    misses_start = env.l1d.misses;
    counted      = 0;
    killed       = 0;

    for (int r = 0; r < Rounds && !too_many_errors(); r++) begin
      int     idx;
      longint issue;
      bit     again;
      env.disp.stop_at = load[r] + 1;
      wait_dispatched(load[r], "load");
      idx = env.rob.find_prog(load[r]);
      issue = tb_cycle + 2;
      void'(release_issue(load[r], issue));
      env.rob.q[idx].replay_pending = 1'b1;
      env.rob.q[idx].replay_cycle   = issue + 4;
      while (tb_cycle < issue + 5 && !too_many_errors()) begin
        tick();
        count_writebacks(counted, killed);
      end
      again = 1'b0;
      for (int i = 0; i < 100 && !again; i++) begin
        tick();
        count_writebacks(counted, killed);
        again = release_issue(load[r], tb_cycle + 2);
      end
      if (!again) tb_error("load not dispatched again after the flush");
      for (int i = 0; i < 300 && env.rob.live_ops() != 0; i++) begin
        tick();
        count_writebacks(counted, killed);
      end
    end
    if (killed != Rounds) begin
      tb_error($sformatf("%0d of %0d loads flushed in their writeback cycle, case not exercised",
                         killed, Rounds));
    end

    foreach (split[k]) begin
      make_absent(split_va[k]);
      make_absent(split_va[k] + 64'd8);
      env.disp.stop_at = split[k] + 1;
      for (int i = 0; i < 600 && !too_many_errors(); i++) begin
        tick();
        count_writebacks(counted, killed);
        if (env.disp.next_prog > split[k] && env.rob.live_ops() == 0) break;
      end
    end
    misses_seen = env.l1d.misses - misses_start;
    ticks(4);
    reg_read(REG_CNT_LOADS, loads_after);
    reg_read(REG_CNT_MISSES, misses_after);

    if (misses_seen < 3) begin
      tb_error($sformatf("%0d miss responses to the split loads, 3 expected, case not exercised",
                         misses_seen));
    end
    if (loads_after - loads_before != xdata_t'(counted)) begin
      tb_error($sformatf("CNT_LOADS counted %0d for %0d writebacks not killed in their cycle",
                         loads_after - loads_before, counted));
    end
    if (misses_after - misses_before != xdata_t'(misses_seen)) begin
      tb_error($sformatf("CNT_MISSES counted %0d for %0d miss responses",
                         misses_after - misses_before, misses_seen));
    end
    finish_program();
  endtask

endclass
