// =============================================================================
// tb_disamb_tests.svh : disambiguation, store sets and violation tests
// =============================================================================

class tb_disamb_tests extends tb_review_tests;

  // Counter values at one point of a run
  typedef struct {
    longint loads;
    longint violations;
    longint inv_squashes;
    longint false_waits;
    longint pred_waits;
    longint other_parks;
  } tally_t;

  // PCs of the directed cases, chosen so that their SSIT indices differ
  localparam vaddr_t PcOlder   = 64'h0000_0000_8000_1000;
  localparam vaddr_t PcYounger = 64'h0000_0000_8000_1004;
  localparam vaddr_t PcLoad    = 64'h0000_0000_8000_1008;
  localparam vaddr_t PcJoin    = 64'h0000_0000_8000_100c;
  localparam vaddr_t PcOther   = 64'h0000_0000_8000_1100;

  localparam int unsigned Late = 20;

  // Writebacks seen at the ports, by class
  longint      seen_loads;
  longint      seen_delayed;
  longint      seen_false_waits;
  longint      seen_alias_waits;
  longint      seen_late_wakes;
  longint      seen_stray_holds;

  // Port and queue history, by cycle
  bit          ready_history[longint];
  bit          flush_history[longint];
  longint      stores_retired[longint];
  int unsigned lq_history[longint];
  longint      sq_history[longint];
  longint      last_request;

  function new(tb_test_base host);
    super.new(host);
    last_request = -1;
  endfunction

  virtual function bit handles(string test);
    case (test)
      "target3_store_sets",
      "dr5_set_order",
      "dr10_stale_lfst",
      "dr12_csb_youngest",
      "dr14_training_hold",
      "false_wait_barrier":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "target3_store_sets": target3_store_sets();
      "dr5_set_order":      dr5_set_order();
      "dr10_stale_lfst":    dr10_stale_lfst();
      "dr12_csb_youngest":  dr12_csb_youngest();
      "dr14_training_hold": dr14_training_hold();
      "false_wait_barrier": false_wait_barrier();
      default:              tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Port monitor
  // ===========================================================================

  task automatic cycle();
    tick();
    count_ports();
  endtask

  function void clear_counts();
    seen_loads       = 0;
    seen_delayed     = 0;
    seen_false_waits = 0;
    seen_alias_waits = 0;
    seen_late_wakes  = 0;
    seen_stray_holds = 0;
  endfunction

  function void count_ports();
    tb_sample_t s;
    s = env.last_sample;
    ready_history[tb_cycle]      = s.disp_ready;
    flush_history[tb_cycle + 1]  = env.drive_cur.flush_valid;
    stores_retired[tb_cycle]     = env.rob.retired_stores;
    count_queues();
    if (replays_seen > 0 && replay_cycles[replays_seen-1] == tb_cycle) last_request = tb_cycle;
    if (!s.disp_ready && !hold_explained()) seen_stray_holds++;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (s.ld_wb_valid[p]) classify(s.ld_wb[p].rob_id, 1'b1);
    end
    if (s.late_wb_valid) classify(s.late_wb.rob_id, 1'b0);
  endfunction

  // With every L1D access a hit, a load that overlaps no store can only be
  // late by a predicted dependence. A pipe writeback more than four cycles
  // after issue, or one on the late port, is therefore a wait.
  function void classify(rob_id_t id, bit pipe);
    int idx;
    int prog;
    seen_loads++;
    idx = env.rob.find(id);
    if (idx < 0 || env.rob.q[idx].prog_idx < 0) return;
    prog = env.rob.q[idx].prog_idx;
    if (pipe && env.sched.issue_cycle.exists(id) && tb_cycle - env.sched.issue_cycle[id] == 4) begin
      return;
    end
    seen_delayed++;
    if (!env.prog.alias_store.exists(prog)) begin
      seen_false_waits++;
      return;
    end
    seen_alias_waits++;

    // The wait must end at the set-resolve, not when the store leaves
    if (env.rob.find_prog(env.prog.alias_store[prog]) < 0) seen_late_wakes++;
  endfunction

  // Dispatch ready may be low after a flush, around a training, and when
  // either queue is nearly full. The ready is a flop computed before the
  // retirements of its own cycle are known, so the occupancy of the three
  // cycles before counts. The SQ count takes in the stores retired in the
  // last eight cycles, which can still wait for the CSB.
  function bit hold_explained();
    int unsigned lq_used;
    longint      sq_used;
    if (flush_history.exists(tb_cycle - 1) && flush_history[tb_cycle - 1]) return 1;
    if (flush_history.exists(tb_cycle - 2) && flush_history[tb_cycle - 2]) return 1;
    if (last_request >= 0 && tb_cycle - last_request <= 20) return 1;
    if (!stores_retired.exists(tb_cycle - 8)) return 1;
    for (longint c = tb_cycle - 3; c <= tb_cycle; c++) begin
      if (!lq_history.exists(c)) return 1;
      if (lq_history[c] + 8 > LQ_DEPTH) return 1;
      if (sq_history[c] + stores_retired[c] - stores_retired[c - 8] + 8 > longint'(SQ_DEPTH)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function void count_queues();
    int unsigned lq_used;
    int unsigned sq_used;
    lq_used = 0;
    sq_used = 0;
    foreach (env.rob.q[i]) begin
      if (tb_rob::holds_lq(env.rob.q[i])) lq_used++;
      if (tb_rob::holds_sq(env.rob.q[i])) sq_used++;
    end
    lq_history[tb_cycle] = lq_used;
    sq_history[tb_cycle] = longint'(sq_used);
  endfunction

  function int unsigned ready_low(longint first, longint last);
    int unsigned count;
    count = 0;
    for (longint c = first; c <= last; c++) begin
      if (!ready_history.exists(c)) tb_error($sformatf("testbench: no dispatch ready seen in cycle %0d", c));
      else if (!ready_history[c]) count++;
    end
    return count;
  endfunction

  task automatic run_watched(string what, int unsigned limit);
    for (int unsigned i = 0; i < limit && !too_many_errors(); i++) begin
      if (env.disp.next_prog >= env.disp.stop_at && env.disp.valid == '0 &&
          env.rob.live_ops() == 0) begin
        return;
      end
      cycle();
    end
    tb_error($sformatf("%s: not finished after %0d cycles", what, limit));
  endtask

  task automatic read_tally(output tally_t t);
    xdata_t value;
    reg_read(REG_CNT_LOADS, value);
    t.loads = longint'(value);
    reg_read(REG_CNT_VIOLATIONS, value);
    t.violations = longint'(value);
    reg_read(REG_CNT_INV_SQUASH, value);
    t.inv_squashes = longint'(value);
    reg_read(REG_CNT_FALSE_WAITS, value);
    t.false_waits = longint'(value);
    reg_read(REG_CNT_PRED_WAITS, value);
    t.pred_waits = longint'(value);
    t.other_parks = 0;
    for (int n = 2; n <= 10; n++) begin
      reg_read(REG_CNT_REPLAY_BASE + 8'(8 * n), value);
      t.other_parks += longint'(value);
    end
  endtask

  task automatic pred_waits(output longint count);
    xdata_t value;
    reg_read(REG_CNT_PRED_WAITS, value);
    count = longint'(value);
  endtask

  // ===========================================================================
  // Program helpers
  // ===========================================================================

  function int store_at(vaddr_t pc, vaddr_t va, xdata_t data, int unsigned late,
                        mem_size_e size = SIZE_D);
    env.prog.add_store(va, size, data);
    env.prog.ops[$].pc          = pc;
    env.prog.ops[$].issue_delay = late;
    return env.prog.ops.size() - 1;
  endfunction

  function int load_at(vaddr_t pc, vaddr_t va, mem_size_e size = SIZE_D, int unsigned late = 0);
    env.prog.add_load(va, size);
    env.prog.ops[$].pc          = pc;
    env.prog.ops[$].issue_delay = late;
    return env.prog.ops.size() - 1;
  endfunction

  function int unsigned replays_since(longint cycle);
    int unsigned count;
    count = 0;
    foreach (replay_cycles[i]) if (replay_cycles[i] >= cycle) count++;
    return count;
  endfunction

  function bit addr_issued(int prog);
    int item;
    item = sched_item(prog);
    return item < 0 || !env.sched.items[item].need_addr;
  endfunction

  // ===========================================================================
  // Target 3
  // ===========================================================================

  // Ten load and store pairs alias in every iteration of a 300-operation loop,
  // one load in twenty. The measured window starts after a drained warm-up,
  // so that the register counters and the port monitor cover the same events.
  task automatic target3_store_sets();
    localparam int unsigned BodyLoads      = 200;
    localparam int unsigned Pairs          = 10;
    localparam int unsigned WarmIterations = 4;
    localparam int unsigned Iterations     = 104;
    tally_t      start_tally;
    tally_t      end_tally;
    tally_t      delta;
    xdata_t      ctrl;
    int unsigned body_ops;
    longint      warm_squashes;
    longint      squashes_before;
    real         squash_rate;
    real         false_pct;
    bit          met;

    cfg.set_ideal();
    build_env();
    env.prog.gen_store_sets(env.pt, Iterations, BodyLoads, Pairs, 10, 28);
    body_ops = env.prog.ops.size() / Iterations;
    start();
    reg_read(REG_CTRL, ctrl);
    if (ctrl[1:0] != 2'd0) tb_error($sformatf("CTRL %h does not select store-set mode", ctrl));

    // Warm-up
    env.disp.stop_at = WarmIterations * body_ops;
    run_watched("warm-up", 40000);
    warm_squashes = longint'(env.rob.replay_requests);
    read_tally(start_tally);
    clear_counts();
    squashes_before = longint'(env.rob.replay_requests);

    // Measured window
    env.disp.stop_at = env.prog.ops.size();
    run_watched("measured window", 400000);
    read_tally(end_tally);
    drain_and_compare();

    delta.loads        = end_tally.loads - start_tally.loads;
    delta.violations   = end_tally.violations - start_tally.violations;
    delta.inv_squashes = end_tally.inv_squashes - start_tally.inv_squashes;
    delta.false_waits  = end_tally.false_waits - start_tally.false_waits;
    delta.pred_waits   = end_tally.pred_waits - start_tally.pred_waits;
    delta.other_parks  = end_tally.other_parks - start_tally.other_parks;
    if (delta.loads <= 0) begin
      tb_error("target 3: CNT_LOADS did not count in the measured window");
      return;
    end
    squash_rate = 1000.0 * real'(delta.violations) / real'(delta.loads);
    false_pct   = 100.0 * real'(delta.false_waits) / real'(delta.loads);
    met         = squash_rate <= 1.0 && false_pct <= 2.0;
    $display("target 3: %.3f squashes per 1000 loads (at most 1), %.3f%% false waits (at most 2%%), %s (%s)",
             squash_rate, false_pct, met ? "pass" : "FAIL", build_name());
    $display("target 3: %0d loads after a warm-up of %0d iterations (%0d loads, %0d squashes)",
             delta.loads, WarmIterations, WarmIterations * BodyLoads, warm_squashes);
    tb_info($sformatf(
            "window: %0d predicted waits, %0d of them by aliasing loads, %0d other parks, %0d stray dispatch holds",
            delta.pred_waits,
            seen_alias_waits,
            delta.other_parks,
            seen_stray_holds
            ));
    if (!met) tb_error("target 3 missed: 1 squash per 1000 loads and 2% false waits");

    // Counters against the events seen at the ports
    if (delta.violations != longint'(env.rob.replay_requests) - squashes_before) begin
      tb_error($sformatf(
               "CNT_VIOLATIONS counted %0d for %0d replay requests",
               delta.violations,
               longint'(env.rob.replay_requests) - squashes_before
               ));
    end
    if (delta.inv_squashes != 0) tb_error("CNT_INV_SQUASHES counted without an invalidation");
    if (delta.loads != seen_loads) begin
      tb_error($sformatf("CNT_LOADS counted %0d for %0d writebacks", delta.loads, seen_loads));
    end
    if (delta.false_waits != seen_false_waits) begin
      tb_error($sformatf(
               "CNT_FALSE_WAITS counted %0d for %0d waits of loads that overlap no store",
               delta.false_waits,
               seen_false_waits
               ));
    end
    if (delta.pred_waits != seen_delayed) begin
      tb_error($sformatf(
               "CNT_PRED_WAITS counted %0d for %0d late writebacks", delta.pred_waits, seen_delayed));
    end
    if (delta.other_parks != 0) begin
      tb_error($sformatf("%0d parks for reasons other than a predicted dependence", delta.other_parks));
    end
    if (seen_stray_holds != 0) begin
      tb_error($sformatf(
               "dispatch ready low in %0d cycles with no flush, training or full queue",
               seen_stray_holds
               ));
    end
    if (seen_late_wakes != 0) begin
      tb_error($sformatf(
               "%0d predicted waits ended only after their store retired", seen_late_wakes));
    end
    if (warm_squashes == 0 || seen_alias_waits == 0) begin
      tb_error("no training in the warm-up or no predicted wait after it, case not exercised");
    end
  endtask

  // ===========================================================================
  // DR-5: the stores of one set resolve in order
  // ===========================================================================

  // The set of the load is trained with the older store, then the younger
  // store joins it. In every later round the younger store resolves early
  // and the older one late, and the load must wait for the older one.
  task automatic dr5_set_order();
    localparam int unsigned Rounds = 10;
    int older  [Rounds];
    int younger[Rounds];
    int load   [Rounds];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < Rounds; r++) begin
      vaddr_t x;
      vaddr_t other;
      x          = env.prog.page_va(1) + vaddr_t'(r * 64);
      other      = env.prog.page_va(2) + vaddr_t'(r * 64);
      older[r]   = store_at(PcOlder, (r == 1) ? other : x, 64'h0101_0000_0000_0000 + 64'(r),
                            (r == 1) ? 0 : Late);
      younger[r] = store_at(PcYounger, (r == 1) ? x : other + 64'd8, 64'h0202_0000_0000_0000 +
                            64'(r), (r == 1) ? Late : 0);
      load[r]    = load_at(PcLoad, x);
      if (r >= 2 && r % 2 == 1) begin
        env.prog.ops[younger[r]].hold = 3;
        env.prog.ops[load[r]].hold    = 3;
      end
    end
    start();

    for (int r = 0; r < Rounds && !too_many_errors(); r++) begin
      tb_review_watch w;
      longint         round_start;
      longint         older_issue;
      w                = watch(load[r], 0);
      round_start      = tb_cycle;
      older_issue      = -1;
      env.disp.stop_at = load[r] + 1;
      for (int i = 0; i < 400 && !too_many_errors(); i++) begin
        if (env.disp.next_prog > load[r] && env.rob.live_ops() == 0) break;
        tick();
        if (older_issue < 0 && env.rob.find_prog(older[r]) >= 0 && addr_issued(older[r])) begin
          older_issue = tb_cycle;
        end
      end
      finish_round($sformatf("round %0d", r), 200);
      case (r)
        0: if (replays_since(round_start) == 0) tb_error("no violation to train the older store");
        1: if (replays_since(round_start) == 0) tb_error("no violation to train the younger store");
        default: begin
          if (replays_since(round_start) != 0) begin
            tb_error($sformatf(
                     "round %0d: squash although both stores share the load's set", r));
          end
          if (w.first_wb_cycle <= older_issue) begin
            tb_error($sformatf(
                     "round %0d: load wrote back in cycle %0d, before the older store's address (%0d)",
                     r,
                     w.first_wb_cycle,
                     older_issue
                     ));
          end
        end
      endcase
      void'(retired_ok(w, $sformatf("load of round %0d", r)));
    end
    finish_program();
  endtask

  // ===========================================================================
  // DR-10: a stale LFST entry never holds a load
  // ===========================================================================

  // After the pair is trained, the store's LFST entry goes stale in four
  // ways: the store leaves the SQ one or two laps before a younger store
  // takes its index, or the store is shown in a flush cycle, killed in D1 or
  // killed in D2. Each time the load is followed by a held store in the same
  // SQ index, and the load must write back without a predicted wait.
  task automatic dr10_stale_lfst();
    vaddr_t x;
    int     train     [2];
    int     train_load[2];
    int     left      [2];
    int     left_load [2];
    int     left_young[2];
    int     blocker;
    int     flush_load[3];
    int     flush_young[3];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    x = env.prog.page_va(1) + 64'h80;

    for (int r = 0; r < 2; r++) begin
      train[r]      = store_at(PcOlder, x, 64'h1111_0000_0000_0000 + 64'(r), Late);
      train_load[r] = load_at(PcLoad, x);
    end
    for (int lap = 0; lap < 2; lap++) begin
      left[lap] = store_at(PcOlder, x, 64'h2222_0000_0000_0000 + 64'(lap), 0);
      for (int unsigned i = 0; i < SQ_DEPTH * (lap + 1) - 1; i++) begin
        vaddr_t filler_va;
        filler_va = env.prog.page_va(2) + {55'd0, i[5:0], 3'b000};
        void'(store_at(PcOther, filler_va, xdata_t'(i), 0));
      end
      left_load[lap]  = load_at(PcLoad, x);
      left_young[lap] = store_at(PcOther, env.prog.page_va(2) + 64'h800, 64'h3333, Held);
    end
    blocker = load_at(PcOther, env.prog.page_va(2) + 64'hc00, SIZE_D, Held);
    for (int k = 0; k < 3; k++) begin
      flush_load[k]  = load_at(PcLoad, x);
      flush_young[k] = store_at(PcOther, env.prog.page_va(2) + 64'h900 + vaddr_t'(8 * k), 64'h4444,
                                Held);
    end
    start();

    // Training, then one predicted round
    for (int r = 0; r < 2 && !too_many_errors(); r++) begin
      longint round_start;
      round_start      = tb_cycle;
      env.disp.stop_at = train_load[r] + 1;
      finish_round($sformatf("training round %0d", r), 300);
      if (r == 0 && replays_since(round_start) == 0) tb_error("no violation to train the pair");
      if (r == 1 && replays_since(round_start) != 0) tb_error("trained pair squashed again");
    end

    // Store left the SQ one and two laps ago
    for (int lap = 0; lap < 2 && !too_many_errors(); lap++) begin
      env.disp.stop_at = left_load[lap];
      finish_round($sformatf("stores of lap %0d", lap), 3000);
      env.disp.stop_at = left_young[lap] + 1;
      check_no_wait(left_load[lap], left_young[lap], $sformatf("store left %0d laps ago", lap + 1));
    end

    // Store shown in a flush cycle. The held load stays at the ROB head from
    // here on, so that the wrong-path stores below are never at the head,
    // where the ROB model would flush them at once.
    begin
      tb_op_t planted;
      int     idx;
      int     groups;
      env.disp.stop_at = blocker + 1;
      wait_dispatched(blocker, "blocking load");
      ticks(3);
      planted             = env.prog.blank(OP_STORE);
      planted.va          = x;
      planted.pc          = PcOlder;
      planted.issue_delay = Held;
      env.prog.planted.push_back(planted);
      cfg.present_in_flush          = 1;
      groups                        = env.disp.flush_cycle_groups;
      idx                           = env.rob.find_prog(blocker);
      env.rob.q[idx].replay_pending = 1'b1;
      env.rob.q[idx].replay_cycle   = tb_cycle + 2;
      env.disp.stop_at              = flush_young[0] + 1;
      ticks(3);
      cfg.present_in_flush = 0;
      if (env.prog.planted.size() != 0 || env.disp.flush_cycle_groups != groups + 1) begin
        tb_error("store not shown in a flush cycle, case not exercised");
      end
      check_no_wait(flush_load[0], flush_young[0], "store shown in a flush cycle", 0);
    end

    // Store killed in D1 and in D2
    for (int k = 1; k < 3 && !too_many_errors(); k++) begin
      tb_op_t planted;
      longint accepted;
      longint killed;
      int     branches;
      env.disp.stop_at = flush_load[k];
      for (int i = 0; i < 100 && (env.disp.next_prog < flush_load[k] || env.disp.valid != '0); i++) begin
        tick();
      end
      ticks(3);
      planted             = env.prog.blank(OP_STORE);
      planted.va          = x;
      planted.pc          = PcOlder;
      planted.issue_delay = Held;
      env.prog.planted.push_back(planted);
      cfg.wrong_path_max  = 1;
      env.disp.wrong_path = 1'b1;
      branches            = env.rob.flush_count[3];
      tick();
      if (env.disp.valid == '0 || !env.disp.entries[0].wrong_path) begin
        tb_error("wrong-path store not presented, case not exercised");
        return;
      end
      env.disp.entries[0].flush_cycle = tb_cycle + 1 + longint'(k);
      env.disp.stop_at                = flush_young[k] + 1;
      accepted                        = -1;
      killed                          = -1;
      for (int i = 0; i < 10; i++) begin
        bit live;
        tick();
        live = env.rob.q.size() > 0 && env.rob.q[$].wrong_path;
        if (live && accepted < 0) accepted = tb_cycle;
        if (!live && accepted >= 0 && killed < 0) killed = tb_cycle;
      end
      cfg.wrong_path_max = 8;
      if (env.rob.flush_count[3] != branches + 1 || accepted < 0 ||
          killed - accepted != longint'(k)) begin
        tb_error($sformatf(
                 "wrong-path store accepted in cycle %0d and killed in %0d, not D%0d",
                 accepted,
                 killed,
                 k
                 ));
      end
      check_no_wait(flush_load[k], flush_young[k], $sformatf("store killed in D%0d", k), 0);
    end
    void'(release_issue(blocker, tb_cycle + 2));
    finish_program();
  endtask

  // The load runs while the younger store in the stale index is held, then
  // the store is let go
  task automatic check_no_wait(int load, int young, string what, bit retire = 1);
    tb_review_watch w;
    longint         waits_before;
    longint         waits_after;
    w = watch(load, 0);
    pred_waits(waits_before);
    for (int i = 0; i < 300 && !w.written && !too_many_errors(); i++) tick();
    if (!w.written) begin
      tb_error($sformatf("%s: load did not write back while the younger store was held", what));
    end
    pred_waits(waits_after);
    if (waits_after != waits_before) begin
      tb_error($sformatf("%s: load parked on a predicted dependence", what));
    end
    if (!release_issue(young, tb_cycle + 2)) tb_error($sformatf("%s: younger store not live", what));
    if (retire) begin
      finish_round(what, 300);
      void'(retired_ok(w, what));
    end else begin
      wait_completed(young, $sformatf("%s: younger store", what));
    end
  endtask

  // ===========================================================================
  // DR-12: the youngest covering CSB entry forwards
  // ===========================================================================

  // Stores x, y, x' reach the CSB behind a stalled write port, so line x has
  // an entry being written and a younger one. A load of x' bytes forwards.
  task automatic dr12_csb_youngest();
    localparam int unsigned Rounds = 4;
    int        first [Rounds];
    int        second[Rounds];
    int        load  [Rounds];
    mem_size_e first_size [Rounds] = '{SIZE_D, SIZE_D, SIZE_D, SIZE_W};
    mem_size_e second_size[Rounds] = '{SIZE_D, SIZE_W, SIZE_D, SIZE_D};
    mem_size_e load_size  [Rounds] = '{SIZE_D, SIZE_W, SIZE_H, SIZE_B};
    int        load_offset[Rounds] = '{0, 4, 6, 3};
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < Rounds; r++) begin
      vaddr_t x;
      x = env.prog.page_va(1) + vaddr_t'(r * 128);
      first[r] = add_store(x, 64'h0a0a_0b0b_0c0c_0d0d + 64'(r), 0, first_size[r]);
      void'(add_store(env.prog.page_va(2) + vaddr_t'(r * 64), 64'h7777, 0));
      second[r] = add_store(x + vaddr_t'((second_size[r] == SIZE_W) ? 4 : 0),
                            64'h1a1b_1c1d_1e1f_1011 + 64'(r << 8), 0, second_size[r]);
      // The first entry of the line must be selected before the second store
      // commits, which takes its four idle cycles of hold-back in RVWMO
      env.prog.ops[second[r]].hold = 12;
      load[r] = add_load(x + vaddr_t'(load_offset[r]), 1, load_size[r]);
    end
    start();

    for (int r = 0; r < Rounds && !too_many_errors(); r++) begin
      tb_review_watch w;
      xdata_t         status;
      xdata_t         forwards_before;
      xdata_t         forwards_after;
      w                = watch(load[r], 0);
      cfg.wr_stall_pct = 100;
      env.disp.stop_at = load[r] + 1;
      wait_dispatched(load[r], "load");
      for (int i = 0; i < 200 && env.rob.find_prog(second[r]) >= 0; i++) tick();
      ticks(4);
      reg_read(REG_STATUS, status);
      if (status[23:16] != 8'd3) begin
        tb_error($sformatf(
                 "round %0d: %0d CSB entries in use before the load, 3 expected", r, status[23:16]));
      end
      reg_read(REG_CNT_FORWARDS, forwards_before);
      void'(release_issue(load[r], tb_cycle + 2));
      wait_completed(load[r], "load over two CSB entries of its line", 40);
      reg_read(REG_CNT_FORWARDS, forwards_after);
      if (!env.pipe_latency.exists(load[r])) begin
        tb_error($sformatf("round %0d: load did not write back on a load pipe", r));
      end else if (env.pipe_latency[load[r]] != 4) begin
        tb_error($sformatf(
                 "round %0d: CSB forward wrote back %0d cycles after issue, target 4 is 4",
                 r,
                 env.pipe_latency[load[r]]
                 ));
      end
      if (forwards_after != forwards_before + 1) begin
        tb_error($sformatf(
                 "round %0d: CNT_FORWARDS moved by %0d", r, forwards_after - forwards_before));
      end
      cfg.wr_stall_pct = 0;
      finish_round($sformatf("round %0d", r), 300);
      void'(retired_ok(w, $sformatf("load of round %0d", r)));
      for (int i = 0; i < 50 && status[23:16] != '0; i++) begin
        ticks(4);
        reg_read(REG_STATUS, status);
      end
    end
    finish_program();
  endtask

  // ===========================================================================
  // DR-14: dispatch held through every training cycle
  // ===========================================================================

  // The ROB flushes each trained violation eight cycles after its request,
  // the bound F, and dispatch ready is counted up to the cycle before the
  // flush, so that it shows the training hold alone. Dispatch is idle, so
  // the training read finds idle SSIT copies and only the writes hold
  // dispatch: two for a first training, one for a join.
  task automatic dr14_training_hold();
    localparam int unsigned Rounds = 4;
    int          store   [Rounds];
    int          load    [Rounds];
    int unsigned expected[Rounds] = '{2, 0, 1, 0};
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < Rounds; r++) begin
      vaddr_t x;
      x        = env.prog.page_va(1) + vaddr_t'(r * 64);
      store[r] = store_at((r < 2) ? PcOlder : PcJoin, x, 64'h5151_0000_0000_0000 + 64'(r), Late);
      load[r]  = load_at(PcLoad, x);
    end
    start();

    for (int r = 0; r < Rounds && !too_many_errors(); r++) begin
      tb_review_watch w;
      int             idx;
      int unsigned    requests;
      longint         request;
      longint         store_issue;
      int unsigned    held;
      w                = watch(load[r], 0);
      env.disp.stop_at = load[r] + 1;
      wait_dispatched(load[r], "load");
      idx                           = env.rob.find_prog(load[r]);
      env.rob.q[idx].replay_pending = 1'b1;
      env.rob.q[idx].replay_cycle   = tb_cycle + 1000;
      requests                      = env.rob.replay_log.size();
      request                       = -1;
      store_issue                   = -1;
      for (int i = 0; i < 100 && request < 0 && !too_many_errors(); i++) begin
        cycle();
        if (store_issue < 0 && addr_issued(store[r])) store_issue = tb_cycle;
        if (env.rob.replay_log.size() != requests) request = tb_cycle;
      end

      if (expected[r] == 0) begin
        // Trained pair: the load waits for the store and is not squashed
        idx = env.rob.find_prog(load[r]);
        if (request >= 0) tb_error($sformatf("round %0d: trained pair squashed", r));
        if (!w.written || w.first_wb_cycle <= store_issue) begin
          tb_error($sformatf("round %0d: load did not wait for its store", r));
        end
        if (idx >= 0) env.rob.q[idx].replay_pending = 1'b0;
        finish_round($sformatf("round %0d", r), 300);
        continue;
      end
      if (request < 0) begin
        tb_error($sformatf("round %0d: no violation to train", r));
        return;
      end
      idx = env.rob.find_prog(load[r]);
      if (idx >= 0) env.rob.q[idx].replay_cycle = request + 8;
      for (int i = 0; i < 24; i++) cycle();
      held = ready_low(request - 4, request + 7);
      tb_info($sformatf(
              "round %0d: dispatch ready low for %0d cycles around the training", r, held));
      if (held != expected[r]) begin
        tb_error($sformatf(
                 "round %0d: dispatch held for %0d cycles by a training, %0d expected (one per SSIT write)",
                 r,
                 held,
                 expected[r]
                 ));
      end
      finish_round($sformatf("round %0d", r), 300);
    end
    finish_program();
  endtask

  // ===========================================================================
  // False waits of a load held by a barrier
  // ===========================================================================

  // After the pair is trained, its store goes to bytes that the load never
  // reads. In the odd rounds the load waits on the store, which is a false
  // wait. In the even rounds a FENCE R,R between them holds the load until
  // the store has retired, so the load parks on the barrier only and no
  // false wait may be counted.
  task automatic false_wait_barrier();
    localparam int unsigned Rounds = 7;
    localparam logic [3:0] FenceR = 4'b0010;
    int store[Rounds];
    int load [Rounds];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < Rounds; r++) begin
      vaddr_t x;
      vaddr_t y;
      x        = env.prog.page_va(1) + vaddr_t'(r * 64);
      y        = env.prog.page_va(2) + vaddr_t'(r * 64 + 32);
      store[r] = store_at(PcOlder, (r == 0) ? x : y, 64'h6161_0000_0000_0000 + 64'(r), Late);
      if (r > 0 && r % 2 == 0) env.prog.add_fence(FenceR, FenceR);
      load[r]  = load_at(PcLoad, x);
    end
    start();

    for (int r = 0; r < Rounds && !too_many_errors(); r++) begin
      tally_t first;
      tally_t last;
      xdata_t barrier_before;
      xdata_t barrier_after;
      longint round_start;
      longint false_waits;
      longint waits;
      bit     fenced;
      fenced = r > 0 && r % 2 == 0;
      read_tally(first);
      reg_read(REG_CNT_REPLAY_BASE + 8'(8 * WAIT_BARRIER), barrier_before);
      round_start      = tb_cycle;
      env.disp.stop_at = load[r] + 1;
      finish_round($sformatf("round %0d", r), 400);
      read_tally(last);
      reg_read(REG_CNT_REPLAY_BASE + 8'(8 * WAIT_BARRIER), barrier_after);
      if (r == 0) begin
        if (replays_since(round_start) == 0) tb_error("no violation to train the pair");
        continue;
      end
      if (replays_since(round_start) != 0) tb_error($sformatf("round %0d: trained pair squashed", r));
      false_waits = last.false_waits - first.false_waits;
      waits       = last.pred_waits - first.pred_waits;
      if (fenced) begin
        if (barrier_after == barrier_before) begin
          tb_error($sformatf("round %0d: load not held by the fence, case not exercised", r));
        end
        if (waits != 0) tb_error($sformatf("round %0d: fenced load parked on its store", r));
      end else if (waits != 1) begin
        tb_error($sformatf("round %0d: %0d predicted waits, one expected", r, waits));
      end
      if (false_waits != waits) begin
        tb_error($sformatf(
                 "round %0d: CNT_FALSE_WAITS counted %0d for %0d waits on a store that overlaps nothing%s",
                 r,
                 false_waits,
                 waits,
                 fenced ? ", the load held by a fence" : ""
                 ));
      end
    end
    finish_program();
  endtask

endclass
