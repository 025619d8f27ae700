// =============================================================================
// tb_s2_review_tests.svh : violation pick without ROB ports in S2
// =============================================================================

class tb_s2_review_tests extends tb_review_tests;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "s2_flush_pick",
      "s2_inval_window",
      "s3_forward_compare":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "s2_flush_pick":   s2_flush_pick();
      "s2_inval_window": s2_inval_window();
      "s3_forward_compare": s3_forward_compare();
      default:           tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  function bit request_in(longint cycle, output rob_id_t id);
    foreach (replay_cycles[i]) begin
      if (replay_cycles[i] == cycle) begin
        id = replay_ids[i];
        return 1;
      end
    end
    id = '0;
    return 0;
  endfunction

  function bit flush_at(int prog, longint cycle);
    int idx;
    idx = env.rob.find_prog(prog);
    if (idx < 0) return 0;
    env.rob.q[idx].replay_pending = 1'b1;
    env.rob.q[idx].replay_cycle   = cycle;
    return 1;
  endfunction

  // ===========================================================================
  // Store violation with flushes in S2 and S3
  // ===========================================================================
  // Store S resolves in cycle T + 1 (S1) over two overlapping younger loads.
  // Load B has written back and is the LQ candidate. The older load A is in
  // L2, L3 or L4 of its first pass in S2, or has written back. Flushes kill B
  // in S2, in S3, in S2 and again in S3 from an older point, or kill A and B
  // in S2. The request in S3 must name A whenever A is spared, and never a
  // load killed by a flush of S2 or S3.

  localparam int unsigned AStages[4] = '{2, 3, 4, 9};

  task automatic s2_flush_pick();
    int     store_prog[16];
    int     early_prog[16];
    int     a_prog    [16];
    int     mid_prog  [16];
    int     late_prog [16];
    int     b_prog    [16];
    int     rounds;
    int     requests;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    rounds = 16;
    for (int r = 0; r < rounds; r++) begin
      vaddr_t x;
      vaddr_t y;
      x             = env.prog.page_va(1) + vaddr_t'(r * 64);
      y             = env.prog.page_va(2) + vaddr_t'(r * 64);
      store_prog[r] = add_store(x, 64'h5252_0000_0000_0000 + 64'(r), 1);
      early_prog[r] = add_load(y, 1);
      a_prog[r]     = add_load(x, 1);
      mid_prog[r]   = add_load(y + 64'd8, 1);
      late_prog[r]  = add_load(y + 64'd16, 1);
      b_prog[r]     = add_load(x, 1);
    end
    start();

    // Speculative mode, because the PCs repeat with the seed's loop length,
    // and a dependence trained in an earlier round would hold load A
    reg_write(REG_CTRL, 64'd2);

    requests = 0;
    for (int r = 0; r < rounds && !too_many_errors(); r++) begin
      tb_review_watch a;
      tb_review_watch b;
      int unsigned    stage;
      int unsigned    variant;
      longint         t;
      rob_id_t        a_id;
      rob_id_t        b_id;
      rob_id_t        named;
      bit             a_spared;
      string          what;
      stage   = AStages[r%4];
      variant = r / 4;
      what    = $sformatf("round %0d, load A in %s in S2, flush variant %0d", r,
                          (stage > 4) ? "the LQ" : $sformatf("L%0d", stage), variant);
      env.l1d.prewarm(env.line_of(env.prog.page_va(1) + vaddr_t'(r * 64)));
      a                = watch(a_prog[r], 0);
      b                = watch(b_prog[r], 0);
      env.disp.stop_at = b_prog[r] + 1;
      wait_dispatched(b_prog[r], what);
      ticks(2);
      void'(release_issue(b_prog[r], tb_cycle + 2));
      wait_completed(b_prog[r], "load B");
      if (stage > 4) begin
        void'(release_issue(a_prog[r], tb_cycle + 2));
        wait_completed(a_prog[r], "load A");
      end
      a_id = rob_id_of(a_prog[r]);
      b_id = rob_id_of(b_prog[r]);

      // Store S0 in cycle t, S2 in t + 2 and S3 in t + 3
      t    = tb_cycle + 8;
      void'(release_issue(store_prog[r], t));
      if (stage <= 4) void'(release_issue(a_prog[r], t + 2 - longint'(stage)));
      case (variant)
        0: void'(flush_at(late_prog[r], t + 2));
        1: void'(flush_at(late_prog[r], t + 3));
        2: begin
          void'(flush_at(late_prog[r], t + 2));
          void'(flush_at(mid_prog[r], t + 3));
        end
        default: void'(flush_at(early_prog[r], t + 2));
      endcase
      a_spared = variant != 3;
      tick_until(t + 5);

      if (stage <= 4 && a.first_issue != t + 2 - longint'(stage)) begin
        tb_error($sformatf("%s: load A issued in cycle %0d, not %0d, case not exercised", what,
                           a.first_issue, t + 2 - longint'(stage)));
      end
      if (request_in(t + 3, named)) requests++;
      if (a_spared) begin
        if (!request_in(t + 3, named)) begin
          tb_error($sformatf("%s: no replay request in S3 (cycle %0d) for load A", what, t + 3));
        end else if (named != a_id) begin
          tb_error($sformatf("%s: replay request in S3 names rob %0d, expected load A (rob %0d)",
                             what, named, a_id));
        end
      end else if (request_in(t + 3, named)) begin
        tb_error($sformatf("%s: replay request in S3 names rob %0d, killed by the flush of S2",
                           what, named));
      end
      if (request_in(t + 2, named) && named == b_id) begin
        tb_error($sformatf("%s: replay request names load B, killed in that cycle", what));
      end

      // Every held load of the round runs once the flushes are done
      released[early_prog[r]] = 1'b1;
      released[mid_prog[r]]   = 1'b1;
      released[late_prog[r]]  = 1'b1;
      released[a_prog[r]]     = 1'b1;
      released[b_prog[r]]     = 1'b1;
      foreach (released[prog]) void'(release_issue(prog, tb_cycle + 2));
      finish_round(what, 600);
      void'(retired_ok(a, "load A"));
      void'(retired_ok(b, "load B"));
    end
    finish_program();
    tb_info($sformatf("%0d rounds, %0d replay requests in S3", rounds, requests));
  endtask

  // ===========================================================================
  // Invalidation squash around the retire window
  // ===========================================================================
  // Loads of one line have written back while retirement is held. The line
  // is invalidated in cycle T, in which the ROB retires a chosen number of
  // the oldest loads or none. A held load of another line can sit among
  // them. The expected request in T + 1 is found from the ports of cycle T:
  // RVTSO names the oldest written-back load of the line that is neither at
  // the ROB head nor retired in T, and RVWMO makes no request because no
  // older load executes after the invalidation. A named load that the ROB
  // meant to retire in T + 1 must be held and flushed.
  //
  // The write cases change the data of the last load Y with the invalidation
  // and then the flag read by the held load M, so Y and M are checked at
  // retirement by the reference model. In RVTSO the flush from the named load
  // X must take Y and M with it. RVWMO lets Y keep its old data, because M
  // reads another doubleword.

  typedef struct {
    int unsigned loads;
    int          gap;
    bit          retire;
    bit          wrap;
    bit          write;
  } window_case_t;

  task automatic s2_inval_window();
    window_case_t cases      [$];
    int           line_progs [$][$];
    int           gap_prog   [$];
    int           lq_count;
    int           squashes;
    int           held;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);

    // Four retire, two retire ahead of a held load, none retire with a
    // candidate at the ROB head, two entries only, the first two again with
    // the LQ head at index 62, and four retire ahead of X, M and Y
    cases.push_back('{loads: 6, gap: -1, retire: 1, wrap: 0, write: 0});
    cases.push_back('{loads: 5, gap: 2, retire: 1, wrap: 0, write: 0});
    cases.push_back('{loads: 4, gap: -1, retire: 0, wrap: 0, write: 0});
    cases.push_back('{loads: 2, gap: -1, retire: 0, wrap: 0, write: 0});
    cases.push_back('{loads: 2, gap: -1, retire: 1, wrap: 0, write: 0});
    cases.push_back('{loads: 6, gap: -1, retire: 1, wrap: 1, write: 0});
    cases.push_back('{loads: 5, gap: 1, retire: 1, wrap: 1, write: 0});
    cases.push_back('{loads: 6, gap: 5, retire: 1, wrap: 0, write: 1});
    cases.push_back('{loads: 6, gap: 5, retire: 1, wrap: 1, write: 1});
    lq_count = 0;
    foreach (cases[c]) begin
      vaddr_t x;
      int     progs[$];
      x = env.prog.page_va(1) + vaddr_t'(c * 64);
      if (cases[c].wrap) begin
        int fill;
        fill = (62 - lq_count % 64 + 64) % 64;
        for (int i = 0; i < fill; i++) begin
          int unsigned offset;
          offset = 8 * (i % 8);
          void'(add_load(env.prog.page_va(3) + vaddr_t'(offset)));
        end
        lq_count += fill;
      end
      gap_prog.push_back(-1);
      for (int i = 0; i < int'(cases[c].loads); i++) begin
        if (i == cases[c].gap) begin
          gap_prog[c] = add_load(env.prog.page_va(2) + vaddr_t'(c * 64), 1);
          lq_count++;
        end
        progs.push_back(add_load(x + vaddr_t'(8 * i)));
        lq_count++;
      end
      line_progs.push_back(progs);
    end
    start();

    squashes = 0;
    held     = 0;
    foreach (cases[c]) begin
      int             progs[$];
      int             last;
      int             expected;
      rob_id_t        expected_id;
      int             retiring;
      bit             planned;
      longint         t;
      rob_id_t        named;
      rob_id_t        head;
      vaddr_t         y_va;
      vaddr_t         m_va;
      xdata_t         y_old;
      xdata_t         y_new;
      xdata_t         m_new;
      rob_id_t        m_id;
      rob_id_t        y_id;
      bit             m_killed;
      bit             y_killed;
      tb_review_watch x_watch;
      tb_review_watch y_watch;
      tb_review_watch m_watch;
      string          what;
      if (too_many_errors()) break;
      progs = line_progs[c];
      last  = progs[progs.size()-1];
      what  = $sformatf("case %0d: %0d loads, gap %0d, retire %0b, wrap %0b, write %0b", c,
                        cases[c].loads, cases[c].gap, cases[c].retire, cases[c].wrap,
                        cases[c].write);

      // Everything before the case retires, then the case's loads wait
      env.disp.stop_at = progs[0];
      finish_round($sformatf("%s, before the case", what), 3000);
      cfg.retire_stall_pct = 100;
      env.disp.stop_at     = last + 1;
      wait_dispatched(last, what);
      foreach (progs[i]) wait_completed(progs[i], "load of the line");
      ticks(4);
      if (cases[c].wrap && lq_of(progs[0]) != lq_idx_t'(62)) begin
        tb_error($sformatf("%s: first load in LQ index %0d, not 62, case not exercised", what,
                           lq_of(progs[0])));
      end

      // Y keeps its old data in RVWMO, so only there is it normalized
      y_va = env.prog.page_va(1) + vaddr_t'(c * 64) + vaddr_t'(8 * progs.size()) - 64'd8;
      m_va = env.prog.page_va(2) + vaddr_t'(c * 64);
      if (cases[c].write) begin
        x_watch = watch(progs[progs.size()-2], 0);
        y_watch = watch(last, mem_model == MM_RVWMO);
        m_watch = watch(gap_prog[c], 0);
        m_id    = rob_id_of(gap_prog[c]);
        y_id    = rob_id_of(last);
        y_old   = memory_dword(y_va);
        y_new   = 64'h5959_0000_0000_0000 + 64'(c);
        m_new   = 64'h4d4d_0000_0000_0000 + 64'(c);
      end

      // Retirement and the invalidation both reach the LSU in cycle t
      t = tb_cycle + 2;
      if (cases[c].retire) cfg.retire_stall_pct = 0;
      if (cases[c].write) external_write(y_va, y_new);
      else invalidate_line(env.prog.page_va(1) + vaddr_t'(c * 64));
      tick_until(t - 1);
      retiring    = int'(env.rob.ld_retire_next);
      head        = env.rob.head_id;
      expected    = -1;
      expected_id = '0;
      foreach (progs[i]) begin
        int idx;
        idx = env.rob.find_prog(progs[i]);
        if (idx < 0 || idx < retiring || env.rob.q[idx].rob_id == head) continue;
        if (env.rob.q[idx].wb_count == 0) continue;
        if (expected < 0) begin
          expected    = progs[i];
          expected_id = env.rob.q[idx].rob_id;
        end
      end
      tick_until(t);
      if (!env.last_drive.l1d_inv_valid || env.last_drive.ld_retire_cnt != 3'(retiring)) begin
        tb_error($sformatf("%s: invalidation or retire count not shown in cycle %0d", what, t));
      end
      if (cases[c].retire && retiring == 0) begin
        tb_error($sformatf("%s: no load retired in cycle %0d, case not exercised", what, t));
      end

      // The ROB means to retire the expected load in t + 1, unless it is named
      planned = expected >= 0 && env.rob.planned(expected_id);
      if (cases[c].write && !planned) begin
        tb_error($sformatf("%s: load X is not retired in cycle %0d, case not exercised", what,
                           t + 1));
      end
      // Watch the flushes that follow, and write the flag after the data
      m_killed = 1'b0;
      y_killed = 1'b0;
      for (longint cycle = t + 1; cycle <= t + 8; cycle++) begin
        tick_until(cycle);
        if (cycle == t + 1 && mem_model == MM_RVTSO && expected >= 0) begin
          if (env.rob.find_prog(expected) < 0) begin
            tb_error($sformatf("%s: named rob %0d retired in the cycle of its request", what,
                               expected_id));
          end else if (planned) begin
            held++;
          end
        end
        if (cases[c].write && env.last_drive.flush_valid) begin
          m_killed |= tb_killed(m_id, env.last_drive.flush_rob_id, env.last_drive.rob_head_id);
          y_killed |= tb_killed(y_id, env.last_drive.flush_rob_id, env.last_drive.rob_head_id);
        end
        if (cycle == t + 2 && cases[c].write) external_write(m_va, m_new);
      end
      if (mem_model == MM_RVTSO && expected >= 0) begin
        if (!request_in(t + 1, named)) begin
          tb_error($sformatf("%s: no replay request in cycle %0d", what, t + 1));
        end else if (named != expected_id) begin
          tb_error($sformatf("%s: replay request in cycle %0d names rob %0d, expected rob %0d",
                             what, t + 1, named, expected_id));
        end else begin
          squashes++;
        end
      end else if (request_in(t + 1, named)) begin
        tb_error($sformatf("%s: replay request in cycle %0d for rob %0d, none expected", what,
                           t + 1, named));
      end
      if (cases[c].write && mem_model == MM_RVTSO && !(m_killed && y_killed)) begin
        tb_error($sformatf("%s: RVTSO: no flush killed M (rob %0d) and Y (rob %0d)", what, m_id,
                           y_id));
      end

      cfg.retire_stall_pct = 0;
      if (gap_prog[c] >= 0) begin
        released[gap_prog[c]] = 1'b1;
        void'(release_issue(gap_prog[c], tb_cycle + 2));
      end
      finish_round(what, 600);
      if (!cases[c].write) continue;
      if (retired_ok(m_watch, "load M") && m_watch.value != m_new) begin
        tb_error($sformatf("%s: M retired %h, expected the new flag %h", what, m_watch.value,
                           m_new));
      end
      if (!retired_ok(y_watch, "load Y") || !retired_ok(x_watch, "load X")) continue;
      if (mem_model == MM_RVTSO && y_watch.value != y_new) begin
        tb_error($sformatf("%s: RVTSO: Y retired %h after the new flag, expected %h", what,
                           y_watch.value, y_new));
      end else if (y_watch.value != y_new && y_watch.value != y_old) begin
        tb_error($sformatf("%s: Y retired %h, neither old %h nor new %h", what, y_watch.value,
                           y_old, y_new));
      end
      if (mem_model == MM_RVTSO && x_watch.instances < 2) begin
        tb_error($sformatf("%s: RVTSO: X wrote back %0d times, not run again after the flush",
                           what, x_watch.instances));
      end
    end
    finish_program();
    tb_info($sformatf("%0d cases, %0d invalidation squashes, %0d held at retirement",
                      cases.size(), squashes, held));
  endtask

  // ===========================================================================
  // Forward of the pass against the matched store
  // ===========================================================================
  // Stores F and S and load L share one doubleword. F has its address and
  // data written and L forwards from it, while S resolves in cycle T + 1 (S1)
  // with L in L2, L3 or L4 of its first pass in S2, or written back. When F
  // is older than S, L read stale bytes and the request in S3 must name it.
  // When F is younger than S, L read the right bytes and no request may name
  // it. Retirement is held, so F stays in the SQ.

  task automatic s3_forward_compare();
    int f_prog[8];
    int s_prog[8];
    int l_prog[8];
    int requests;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 8; r++) begin
      vaddr_t x;
      xdata_t f_data;
      xdata_t s_data;
      x      = env.prog.page_va(1) + vaddr_t'(r * 64);
      f_data = 64'h4646_0000_0000_0000 + 64'(r);
      s_data = 64'h5353_0000_0000_0000 + 64'(r);
      if (r < 4) begin
        f_prog[r] = add_store(x, f_data);
        s_prog[r] = add_store(x, s_data, 1);
      end else begin
        s_prog[r] = add_store(x, s_data, 1);
        f_prog[r] = add_store(x, f_data);
      end
      l_prog[r] = add_load(x, 1);
    end
    start();

    // Speculative mode, so that a trained dependence does not hold L
    reg_write(REG_CTRL, 64'd2);

    requests = 0;
    for (int r = 0; r < 8 && !too_many_errors(); r++) begin
      tb_review_watch l;
      int unsigned    stage;
      bit             stale;
      longint         t;
      rob_id_t        l_id;
      rob_id_t        named;
      bit             l_named;
      xdata_t         f_data;
      xdata_t         s_data;
      string          order;
      string          where;
      string          what;
      stage  = AStages[r%4];
      stale  = r < 4;
      f_data = 64'h4646_0000_0000_0000 + 64'(r);
      s_data = 64'h5353_0000_0000_0000 + 64'(r);
      order  = stale ? "older" : "younger";
      where  = (stage > 4) ? "the LQ" : $sformatf("L%0d", stage);
      what   = $sformatf("round %0d, forward from the %s store, load in %s in S2", r, order, where);
      env.l1d.prewarm(env.line_of(env.prog.page_va(1) + vaddr_t'(r * 64)));
      l                    = watch(l_prog[r], 0);
      cfg.retire_stall_pct = 100;
      env.disp.stop_at     = l_prog[r] + 1;
      wait_dispatched(l_prog[r], what);
      wait_completed(f_prog[r], "store F");
      if (stage > 4) begin
        void'(release_issue(l_prog[r], tb_cycle + 2));
        wait_completed(l_prog[r], "load L");
      end
      l_id = rob_id_of(l_prog[r]);

      // Store S0 in cycle t, S2 in t + 2 and S3 in t + 3
      t    = tb_cycle + 8;
      void'(release_issue(s_prog[r], t));
      if (stage <= 4) void'(release_issue(l_prog[r], t + 2 - longint'(stage)));
      tick_until(t + 5);

      if (stage <= 4 && l.first_issue != t + 2 - longint'(stage)) begin
        tb_error($sformatf("%s: load L issued in cycle %0d, not %0d, case not exercised", what,
                           l.first_issue, t + 2 - longint'(stage)));
      end
      // A pass named from L2 writes back in its flush cycle, unseen by the watch
      l_named = request_in(t + 3, named) && (named == l_id);
      if (!l_named && (l.instances == 0 || l.first_got != f_data)) begin
        tb_error($sformatf("%s: load L first wrote back %h, not %h from F, case not exercised",
                           what, l.first_got, f_data));
      end
      if (request_in(t + 3, named)) requests++;
      if (stale) begin
        if (!request_in(t + 3, named)) begin
          tb_error($sformatf("%s: no replay request in S3 (cycle %0d) for load L", what, t + 3));
        end else if (named != l_id) begin
          tb_error($sformatf("%s: replay request in S3 names rob %0d, expected load L (rob %0d)",
                             what, named, l_id));
        end
      end else if (replays_for(l_id, t) != 0) begin
        tb_error($sformatf("%s: replay request in cycle %0d names load L, which read right bytes",
                           what, first_replay(l_id, t)));
      end

      cfg.retire_stall_pct = 0;
      finish_round(what, 600);
      if (retired_ok(l, "load L") && l.value != (stale ? s_data : f_data)) begin
        tb_error($sformatf("%s: load L retired %h, expected %h", what, l.value,
                           stale ? s_data : f_data));
      end
    end
    finish_program();
    tb_info($sformatf("8 rounds, %0d replay requests in S3", requests));
  endtask

endclass
