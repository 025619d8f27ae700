// =============================================================================
// tb_starve_tests.svh : head operations under constant replays
// =============================================================================

class tb_starve_tests extends tb_review_tests;

  typedef struct {
    int unsigned rounds;
    int unsigned posted;
    int unsigned taken;
    int unsigned between;
    int unsigned done_first;
  } flush_tally_t;

  localparam vaddr_t      LineVa        = 64'h6000_0040;
  localparam vaddr_t      SplitVa       = 64'h6000_0104;
  localparam int unsigned PageBytes     = 4096;
  localparam int unsigned OldestDelay   = 12;
  localparam int unsigned IssueWait     = 4;
  localparam int unsigned CyclesPerLoad = 100;
  localparam int unsigned YoungOps      = 23;
  localparam int unsigned InvPeriod     = 3;
  localparam int unsigned StorePages    = 12;
  localparam int unsigned FlushFirst    = 8;
  localparam int unsigned Offsets       = 17;
  localparam int unsigned Phases        = 3;
  localparam int unsigned Variants      = 2;
  localparam int unsigned RoundCycles   = 3000;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "issue_starve_hits",
      "issue_starve_misses",
      "split_head_flush_wait",
      "split_head_flush_wait_store":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "issue_starve_hits":           issue_starve(24, 2, 6, 3);
      "issue_starve_misses":         issue_starve(60, 1, 12, 5);
      "split_head_flush_wait":       split_head_flush_wait(0);
      "split_head_flush_wait_store": split_head_flush_wait(1);
      default:                       tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Walked line
  // ===========================================================================

  function void walk_cfg(int unsigned miss_every, int unsigned fill);
    directed_cfg();
    cfg.mshr_count    = 8;
    cfg.ld_miss_every = miss_every;
    cfg.fill_min      = fill;
    cfg.fill_max      = fill;
  endfunction

  function void map_identity(vaddr_t va);
    vpn_t vpn;
    vpn = va[VA_W-1:PAGE_OFS_W];
    env.pt.set_page(vpn, ppn_t'(vpn));
  endfunction

  // Doubleword loads through the line, numbered on from first
  function void add_walk(int unsigned first, int unsigned loads);
    for (int unsigned i = first; i < first + loads; i++) begin
      int unsigned offset;
      offset = 8 * (i % 8);
      void'(add_load(LineVa + vaddr_t'(offset)));
    end
  endfunction

  function void walk_invalidate(longint first, int unsigned period, int unsigned phase);
    if (first >= 0 && (tb_cycle - first) % longint'(period) == longint'(phase)) begin
      invalidate_line(LineVa);
    end
  endfunction

  // ===========================================================================
  // Oldest load behind younger replays
  // ===========================================================================
  // Doubleword loads walk through one line, four dispatched a cycle. Each is
  // issued two cycles after its D0, except the oldest, whose address is ready
  // 12 cycles later. Every miss_every-th L1D request misses, whatever the
  // state of the line, and the line is invalidated every inv_period cycles
  // from the first dispatch on. The invalidations keep sending the younger
  // loads back to the LQ for replay.
  //
  // With each load issue port low in at most three consecutive cycles and an
  // oldest-first scheduler, the oldest load is offered within four cycles of
  // its ready cycle and taken within four cycles of its offer. The program
  // must retire within 100 cycles a load of its first dispatch.

  task automatic issue_starve(int unsigned loads, int unsigned miss_every, int unsigned fill,
                              int unsigned inv_period);
    int unsigned phase;
    longint      first;
    longint      limit;
    rob_id_t     oldest_id;
    longint      ready;
    longint      offered;
    longint      issued;

    walk_cfg(miss_every, fill);
    build_env();
    map_identity(LineVa);
    add_walk(0, loads);
    env.prog.ops[0].issue_delay = OldestDelay;
    start();

    env.disp.stop_at = env.prog.ops.size();
    phase            = rng.range(0, inv_period - 1);
    limit            = longint'(CyclesPerLoad * loads);
    first            = -1;
    ready            = -1;
    offered          = -1;
    issued           = -1;
    while (!env.finished() && !too_many_errors()) begin
      tick();

      // Invalidations from the first dispatch on
      if (first < 0) first = env.disp.first_accept_cycle;
      walk_invalidate(first, inv_period, phase);

      // Oldest load, offered on a port and taken
      if (ready < 0 && sched_item(0) >= 0) begin
        oldest_id = env.sched.items[sched_item(0)].rob_id;
        ready     = env.sched.items[sched_item(0)].addr_cycle;
      end
      if (ready >= 0 && offered < 0 && env.sched.offer_cycle.exists(oldest_id)) begin
        offered = env.sched.offer_cycle[oldest_id];
      end
      if (offered >= 0 && issued < 0 && env.sched.issue_cycle.exists(oldest_id)) begin
        issued = env.sched.issue_cycle[oldest_id];
      end

      // Offers are decided a cycle ahead, issues are seen in their own cycle
      if (ready >= 0 && offered < 0 && tb_cycle + 2 == ready + longint'(IssueWait)) begin
        tb_error($sformatf(
                 "oldest load ready in cycle %0d not offered on a load pipe within %0d cycles",
                 ready,
                 IssueWait
                 ));
      end
      if (offered >= 0 && issued < 0 && tb_cycle + 1 == offered + longint'(IssueWait)) begin
        tb_error($sformatf(
                 "oldest load offered in cycle %0d not taken within %0d cycles", offered, IssueWait
                 ));
      end

      if (first >= 0 && tb_cycle - first >= limit) begin
        tb_error($sformatf(
                 "%0d loads not retired within %0d cycles of the first dispatch, %0d retired, head %s",
                 loads,
                 limit,
                 env.rob.retired_loads,
                 (env.rob.q.size() > 0) ? env.rob.describe(
                     0
                 ) : "none"
                 ));
        break;
      end
    end

    tb_info($sformatf(
            "oldest load ready in cycle %0d, offered in %0d, issued in %0d", ready, offered, issued
            ));
    if (!env.finished()) return;
    tb_info($sformatf(
            "%0d loads retired %0d cycles after the first dispatch, %0d invalidations",
            loads,
            tb_cycle - first,
            env.l1d.invalidations
            ));
    drain_and_compare();
  endtask

  // ===========================================================================
  // Interrupt of a split access waiting for pipe 0
  // ===========================================================================
  // Each round starts from empty queues with an 8-byte access that crosses a
  // doubleword of its line, followed by 23 younger operations of its kind.
  // The loads walk the line as above, invalidated every third cycle, with
  // every second L1D request missing. The stores go to twelve pages through
  // a DTLB of two or three entries and replay after their misses. Both
  // pipes of the kind are therefore often closed while the split access
  // runs its parts through pipe 0 at the ROB head.
  //
  // An interrupt flushes from the split access 8 to 24 cycles after its
  // issue, swept against the invalidation and miss phases of the loads, or
  // against the walk length and DTLB size of the stores. The access must
  // run again and retire with its value. A round counts as between the
  // parts when the flush came after the first part sent at the head was
  // performed (the second half read of a load, the first half translation
  // of a store) and before the other part was.

  task automatic split_head_flush_wait(bit store);
    int           heads[$];
    flush_tally_t tally;
    string        kind;

    kind = store ? "store" : "load";
    walk_cfg(2, 6);
    if (store) begin
      cfg.tlb_prewarm = 0;
      cfg.walk_min    = 2;
      cfg.walk_max    = 2;
    end
    build_env();
    map_identity(LineVa);
    for (int unsigned page = 1; store && page <= StorePages; page++) begin
      map_identity(LineVa + vaddr_t'(page * PageBytes));
    end

    // Program of every round
    for (int unsigned r = 0; r < Variants * Phases * Offsets; r++) begin
      if (store) begin
        heads.push_back(add_store(SplitVa, 64'h0123_4567_89ab_cd00 + 64'(r)));
        for (int unsigned i = 1; i <= YoungOps; i++) begin
          int unsigned offset;
          offset = (1 + i % StorePages) * PageBytes + 8 * (i % 8);
          void'(add_store(LineVa + vaddr_t'(offset), 64'h5700_0000_0000_0000 + 64'(r * 64 + i)));
        end
      end else begin
        heads.push_back(add_load(SplitVa));
        add_walk(1, YoungOps);
      end
    end
    start();
    env.l1d.log_loads = !store;

    tally = '{default: 0};
    foreach (heads[r]) begin
      if (too_many_errors()) return;
      flush_round(store, heads[r], FlushFirst + r % Offsets, (r / Offsets) % Phases,
                  r / (Offsets * Phases), tally);
    end
    finish_program();

    tb_info($sformatf(
            "%0d %s rounds, %0d interrupts posted, %0d taken, %0d between the parts, %0d done first",
            tally.rounds,
            kind,
            tally.posted,
            tally.taken,
            tally.between,
            tally.done_first
            ));
    if (tally.between == 0) begin
      tb_error($sformatf("no split %s interrupted between its parts, case not exercised", kind));
    end
  endtask

  // Address issue in the cycle just ended
  function bit issued_now(int idx, bit store);
    tb_drive_t  d;
    tb_sample_t s;
    d = env.last_drive;
    s = env.last_sample;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (!store && d.ld_issue_valid[p] && s.ld_issue_ready[p] &&
          d.ld_issue[p].lq_ptr == env.rob.q[idx].lq_ptr) begin
        return 1;
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (store && d.st_issue_valid[p] && s.st_issue_ready[p] &&
          d.st_issue[p].sq_ptr == env.rob.q[idx].sq_ptr) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // A store's first translation on a store pipe is its own pass, so its
  // parts are the second and third. A load's parts are its L1D reads of the
  // second and then the first doubleword.
  function void count_parts(bit store, ref int unsigned log_seen, ref int unsigned hits,
                            ref longint first_part, ref longint second_part);
    paddr_t low;
    paddr_t high;
    if (store) begin
      for (int p = 0; p < ST_PIPES; p++) begin
        int port;
        port = LD_PIPES + p;
        if (env.last_sample.dtlb_req_valid[port] && env.last_sample.dtlb_rsp[port].hit &&
            env.last_sample.dtlb_req[port].vpn == SplitVa[VA_W-1:PAGE_OFS_W]) begin
          hits++;
          if (hits == 2) first_part = tb_cycle;
          if (hits == 3) second_part = tb_cycle;
        end
      end
      return;
    end

    low  = pa_of(SplitVa);
    high = pa_of(SplitVa + 64'd8);
    while (log_seen < env.l1d.load_log.size()) begin
      tb_l1d::load_req_t req;
      req = env.l1d.load_log[log_seen];
      log_seen++;
      if (req.kill) continue;
      if (first_part < 0 && req.pa[PA_W-1:3] == high[PA_W-1:3]) begin
        first_part = req.cycle;
      end else if (first_part >= 0 && second_part < 0 && req.pa[PA_W-1:3] == low[PA_W-1:3]) begin
        second_part = req.cycle;
      end
    end
  endfunction

  task automatic flush_round(bit store, int prog, int unsigned offset, int unsigned phase,
                             int unsigned variant, inout flush_tally_t tally);
    string       what;
    longint      first;
    longint      issued;
    longint      ended;
    longint      due;
    longint      first_part;
    longint      second_part;
    rob_id_t     split_id;
    int unsigned interrupts;
    int unsigned log_seen;
    int unsigned hits;
    bit          posted;
    bit          finished;

    what = $sformatf("%s round at +%0d, phase %0d, variant %0d", store ? "store" : "load", offset,
                     phase, variant);
    if (store) begin
      cfg.walk_min     = 2 + phase;
      cfg.walk_max     = 2 + phase;
      cfg.tlb_capacity = 2 + variant;
    end else begin
      env.l1d.load_turn = variant;
    end
    env.disp.stop_at = prog + 1 + int'(YoungOps);
    first            = -1;
    issued           = -1;
    ended            = -1;
    due              = -1;
    first_part       = -1;
    second_part      = -1;
    split_id         = '0;
    interrupts       = env.rob.interrupts;
    log_seen         = env.l1d.load_log.size();
    hits             = 0;
    posted           = 1'b0;
    finished         = 1'b0;
    tally.rounds++;

    for (int unsigned i = 0; i < RoundCycles && !too_many_errors(); i++) begin
      int idx;
      if (round_idle()) begin
        finished = 1'b1;
        break;
      end
      tick();
      idx = env.rob.find_prog(prog);
      if (first < 0 && idx >= 0) first = tb_cycle;
      if (!store) walk_invalidate(first, InvPeriod, phase);
      if (ended >= 0) continue;

      // First instance of the split access, up to the interrupt
      if (issued < 0 && idx >= 0 && issued_now(idx, store)) begin
        issued   = tb_cycle;
        due      = issued + longint'(offset);
        split_id = env.rob.q[idx].rob_id;
      end
      if (issued < 0) continue;
      count_parts(store, log_seen, hits, first_part, second_part);

      // Interrupt taken, or the access completed first and retires
      if (posted) begin
        if (env.rob.interrupts != interrupts) begin
          ended = env.rob.interrupt_cycle;
          tally.taken++;
          check_interrupt(what, split_id, due);
          if (first_part >= 0 && first_part < ended && (second_part < 0 || second_part >= ended)) begin
            tally.between++;
            tb_info($sformatf("%s: interrupt in cycle %0d, first part in cycle %0d", what, ended,
                              first_part));
          end
        end else if (idx >= 0 && env.rob.q[idx].completed) begin
          env.rob.interrupt_pending = 1'b0;
          tally.done_first++;
          ended = tb_cycle;
        end
        continue;
      end

      // Posted here, decided at the next edge and shown in the cycle after
      if (tb_cycle + 2 == due) begin
        if (idx < 0 || env.rob.q[idx].completed) begin
          tally.done_first++;
          ended = tb_cycle;
        end else if (idx != 0) begin
          tb_error($sformatf("%s: split access not at the ROB head", what));
          ended = tb_cycle;
        end else begin
          posted                    = 1'b1;
          env.rob.interrupt_pending = 1'b1;
          tally.posted++;
          tb_info($sformatf("%s: issued in cycle %0d, interrupt due in cycle %0d", what, issued, due));
        end
      end
    end

    if (!finished) report_unfinished(what, RoundCycles);
    if (issued < 0) tb_error($sformatf("%s: split access never issued", what));
    env.rob.interrupt_pending = 1'b0;
  endtask

  function void check_interrupt(string what, rob_id_t split_id, longint due);
    if (env.rob.interrupt_cycle != tb_cycle || !env.last_drive.flush_valid) begin
      tb_error($sformatf("%s: interrupt of cycle %0d not seen in its cycle", what,
                         env.rob.interrupt_cycle));
      return;
    end
    if (env.last_drive.flush_rob_id != split_id) begin
      tb_error($sformatf("%s: interrupt taken on rob %0d, the split access is rob %0d", what,
                         env.last_drive.flush_rob_id, split_id));
    end
    if (env.last_sample.head_busy) begin
      tb_error($sformatf("%s: interrupt taken while head busy was high", what));
    end
    if (env.rob.interrupt_cycle != due) begin
      tb_error($sformatf("%s: interrupt taken in cycle %0d, posted for cycle %0d", what,
                         env.rob.interrupt_cycle, due));
    end
  endfunction

endclass
