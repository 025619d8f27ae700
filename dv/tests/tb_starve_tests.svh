// =============================================================================
// tb_starve_tests.svh : oldest load issue under constant replays
// =============================================================================

class tb_starve_tests extends tb_review_tests;

  localparam vaddr_t LineVa = 64'h6000_0040;
  localparam int unsigned OldestDelay = 12;
  localparam int unsigned IssueWait = 4;
  localparam int unsigned CyclesPerLoad = 100;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    return test == "issue_starve_hits" || test == "issue_starve_misses";
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "issue_starve_hits":   issue_starve(24, 2, 6, 3);
      "issue_starve_misses": issue_starve(60, 1, 12, 5);
      default:               tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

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
    vpn_t        vpn;
    int unsigned phase;
    longint      first;
    longint      limit;
    rob_id_t     oldest_id;
    longint      ready;
    longint      offered;
    longint      issued;

    directed_cfg();
    cfg.mshr_count    = 8;
    cfg.ld_miss_every = miss_every;
    cfg.fill_min      = fill;
    cfg.fill_max      = fill;
    build_env();
    vpn = LineVa[VA_W-1:PAGE_OFS_W];
    env.pt.set_page(vpn, ppn_t'(vpn));
    for (int unsigned i = 0; i < loads; i++) begin
      int unsigned offset;
      offset = 8 * (i % 8);
      void'(add_load(LineVa + vaddr_t'(offset)));
    end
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
      if (first >= 0 && (tb_cycle - first) % longint'(inv_period) == longint'(phase)) begin
        invalidate_line(LineVa);
      end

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

endclass
