// =============================================================================
// tb_gap_tests.svh : split fixes, reservation, fence cross and page helpers
// =============================================================================

class tb_gap_tests extends tb_squash_tests;

  typedef enum int {
    PAGE_OK,
    PAGE_UNMAPPED,
    PAGE_READ_ONLY,
    PAGE_ACCESS
  } page_kind_e;

  typedef enum int {
    MARK_SECOND_MISS,  // line crossing, second half misses, its line invalidated
    MARK_FIRST_MISS,   // line crossing, first half misses, its line invalidated
    MARK_OTHER_LINE,   // line crossing, first half misses, second half's line invalidated
    MARK_IN_LINE       // crossing inside one line, which misses and is invalidated
  } mark_case_e;

  typedef enum int {
    RESV_KEPT,
    RESV_FLUSHED,
    RESV_FLUSHED_THEN_LR
  } resv_case_e;

  typedef struct {
    longint     cycle;
    int         pipe;
    line_addr_t line;
  } prefetch_t;

  // Crossing pages, each pair on physical pages that are far apart and in
  // falling order, so that a half sent through the wrong page is seen
  localparam vpn_t GapVpn = 52'h0_0006_2200_0;
  localparam ppn_t GapPpn = 44'h0_0cde_0000;
  localparam int unsigned PageBytes = 1 << PAGE_OFS_W;
  localparam int unsigned GapLimit = 3000;

  tb_order_monitor order_mon;
  prefetch_t       prefetches[$];
  int unsigned     sc_sends;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "split_store_refault_both",
      "split_store_prefetch",
      "split_load_late_marks",
      "lr_flush_empty_rob",
      "helpers_cross_page",
      "squash_cross_page",
      "fence_sets_cross":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "split_store_refault_both": split_store_refault_both();
      "split_store_prefetch":     split_store_prefetch();
      "split_load_late_marks":    split_load_late_marks();
      "lr_flush_empty_rob":       lr_flush_empty_rob();
      "helpers_cross_page":       helpers_cross_page();
      "squash_cross_page":        squash_cross_page();
      "fence_sets_cross":         fence_sets_cross();
      default:                    tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Pages and recorders
  // ===========================================================================

  function vaddr_t pair_va(int unsigned pair);
    return {GapVpn + vpn_t'(4 * pair), 12'h000};
  endfunction

  function vpn_t pair_vpn(int unsigned pair, bit second);
    return GapVpn + vpn_t'(4 * pair) + vpn_t'(second);
  endfunction

  function ppn_t pair_ppn(int unsigned pair, bit second);
    return GapPpn + ppn_t'(64 * pair) + (second ? ppn_t'(3) : ppn_t'(37));
  endfunction

  function void map_page(int unsigned pair, bit second, page_kind_e kind);
    vpn_t vpn;
    ppn_t ppn;
    vpn = pair_vpn(pair, second);
    ppn = pair_ppn(pair, second);
    case (kind)
      PAGE_OK:        env.pt.set_page(vpn, ppn);
      PAGE_READ_ONLY: env.pt.set_page(vpn, ppn, 1, 0, 0);
      PAGE_ACCESS:    env.pt.set_page(vpn, ppn, 1, 1, 1);
      default:        env.pt.map.delete(vpn);
    endcase
    env.dtlb.invalidate(vpn);
  endfunction

  function void map_pair(int unsigned pair, page_kind_e first = PAGE_OK,
                         page_kind_e second = PAGE_OK);
    map_page(pair, 0, first);
    map_page(pair, 1, second);
  endfunction

  function line_addr_t line_at(vaddr_t va);
    return env.line_of(va);
  endfunction

  function bit in_page(line_addr_t line, ppn_t ppn);
    return line[LINE_ADDR_W-1:PAGE_OFS_W-LINE_OFS_W] == ppn;
  endfunction

  // Write prefetches and SC requests, recorded once the models of each edge
  // have stepped
  task automatic start_recorder();
    prefetches.delete();
    sc_sends = 0;
    fork
      forever begin
        @(posedge sys.clk_i);
        #0.3ns;
        if (!env.in_reset) record(env.last_sample, env.last_drive);
      end
    join_none
  endtask

  function void record(tb_sample_t s, tb_drive_t d);
    for (int k = 0; k < ST_PIPES; k++) begin
      if (s.l1d_pf_valid[k])
        prefetches.push_back('{cycle: tb_cycle, pipe: k, line: s.l1d_pf_line[k]});
    end
    if (s.l1d_amo_valid && d.l1d_amo_ready && s.l1d_amo.kind == ATOM_SC) sc_sends++;
  endfunction

  // A translation of the page on a store pipe's DTLB port
  function bit store_translated(vpn_t vpn);
    tb_sample_t s;
    s = env.last_sample;
    for (int p = LD_PIPES; p < TLB_PORTS; p++) begin
      if (s.dtlb_req_valid[p] && s.dtlb_req[p].vpn == vpn && s.dtlb_rsp[p].hit) return 1;
    end
    return 0;
  endfunction

  function int add_lr(vaddr_t va, mem_size_e size);
    env.prog.add_lr(va, size);
    return env.prog.ops.size() - 1;
  endfunction

  function int add_sc(vaddr_t va, mem_size_e size, xdata_t data);
    env.prog.add_sc(va, size, data);
    return env.prog.ops.size() - 1;
  endfunction

  task automatic wait_retired(int prog, string what, int unsigned limit = 600);
    for (int unsigned i = 0; i < limit && !too_many_errors(); i++) begin
      if (env.disp.next_prog > prog && env.rob.find_prog(prog) < 0) return;
      tick();
    end
    tb_error($sformatf("%s did not retire within %0d cycles", what, limit));
  endtask

  // ===========================================================================
  // Split store whose first page faults again at the head
  // ===========================================================================

  // A store over a page boundary whose second page faults from the start.
  // Its first page translates in the first pass and is made to fault before
  // the store reaches the ROB head, or faults from the start in the last
  // rounds. The first fault reported must be the store page fault of the
  // first page, with the store's own address as tval. The trap handler then
  // repairs the first page, and the next run reports the second page.
  task automatic split_store_refault_both();
    page_kind_e  second_kinds[3] = '{PAGE_UNMAPPED, PAGE_READ_ONLY, PAGE_ACCESS};
    mem_size_e   sizes       [3] = '{SIZE_D, SIZE_W, SIZE_H};
    int unsigned back        [3] = '{4, 2, 1};
    int          store_prog  [$];
    vaddr_t      store_va    [$];
    bit          early       [$];
    page_kind_e  second      [$];
    int unsigned wrong_tval;
    directed_cfg();
    build_env();
    start_recorder();
    env.prog.map_data_pages(env.pt, 2, 0);

    for (int r = 0; r < 12; r++) begin
      int unsigned k;
      int unsigned shape;
      vaddr_t      va;
      k     = (r < 9) ? r / 3 : r - 9;
      shape = (r < 9) ? r % 3 : 0;
      va    = pair_va(r) + vaddr_t'(PageBytes) - vaddr_t'(back[shape]);
      map_pair(r, (r < 9) ? PAGE_OK : PAGE_READ_ONLY, second_kinds[k]);
      void'(add_load(env.prog.page_va(0) + vaddr_t'(r * 64)));
      store_prog.push_back(add_store(va, 64'h8182_8384_8586_8788 + 64'(r), 0, sizes[shape]));
      store_va.push_back(va);
      early.push_back(r >= 9);
      second.push_back(second_kinds[k]);
      void'(add_load(va - 64'd8));
    end
    start();

    wrong_tval = 0;
    foreach (store_prog[r]) begin
      int unsigned traps;
      int unsigned checked;
      bit          reported;
      string       what;
      if (too_many_errors()) return;
      what = $sformatf(
          "split store va %h of %0d bytes, second page %s, first page faults %s",
          store_va[r],
          tb_bytes(
              env.prog.ops[store_prog[r]].size
          ),
          second[r].name(),
          early[r] ? "from the start" : "only at the head"
      );
      traps = env.rob.traps;

      // First pass translates the first page while the older load holds the head
      if (!early[r]) begin
        cfg.retire_stall_pct = 100;
        env.disp.stop_at     = store_prog[r] + 1;
        wait_dispatched(store_prog[r], what);
        for (int i = 0; i < 400 && !store_translated(pair_vpn(r, 0)); i++) tick();
        if (!store_translated(pair_vpn(r, 0)))
          tb_error($sformatf("%s: first page never translated", what));
        ticks(6);
        map_page(r, 0, PAGE_READ_ONLY);
        cfg.retire_stall_pct = 0;
      end

      // First fault of the store
      env.disp.stop_at = store_prog[r] + 1;
      reported         = 1'b0;
      checked          = prefetches.size();
      for (int i = 0; i < GapLimit && !reported && !too_many_errors(); i++) begin
        tb_sample_t s;
        tick();
        s = env.last_sample;
        for (; checked < prefetches.size(); checked++) begin
          line_addr_t line;
          line = prefetches[checked].line;
          if (in_page(line, pair_ppn(r, 0)) || in_page(line, pair_ppn(r, 1))) begin
            tb_error($sformatf("%s: write prefetch of line %h in a faulting page", what, line));
          end
        end
        if (!s.head_cmpl_valid || !s.head_cmpl.exc || env.rob.find_prog(
                store_prog[r]
            ) != 0 || env.rob.q[0].rob_id != s.head_cmpl.rob_id) begin
          continue;
        end
        reported = 1'b1;
        if (s.head_cmpl.cause != EXC_STORE_PAGE || s.head_cmpl.tval != store_va[r]) begin
          wrong_tval++;
          tb_error($sformatf(
                   "%s: first fault %0d tval %h, expected %0d tval %h",
                   what,
                   s.head_cmpl.cause,
                   s.head_cmpl.tval,
                   EXC_STORE_PAGE,
                   store_va[r]
                   ));
        end
      end
      if (!reported) tb_error($sformatf("%s: no fault reported", what));

      // Repaired page by page, then run to the end
      env.disp.stop_at = store_prog[r] + 2;
      finish_round(what, GapLimit);
      if (env.rob.traps != traps + 2) begin
        tb_error($sformatf("%s: %0d traps, two expected", what, env.rob.traps - traps));
      end
    end
    finish_program();
    tb_info($sformatf("%0d rounds, %0d with the wrong first fault", store_prog.size(), wrong_tval));
  endtask

  // ===========================================================================
  // Write prefetch of a split store
  // ===========================================================================

  // Split stores inside a line, over a line and over a page, each alone in
  // its round. Both lines of a store must be prefetched, and no pipe may
  // prefetch one line twice in a row, so halves in one line give one
  // prefetch a pipe. No other line may be prefetched.
  task automatic split_store_prefetch();
    int          store_prog[$];
    vaddr_t      store_va  [$];
    int unsigned missing;
    directed_cfg();
    build_env();
    start_recorder();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 18; r++) begin
      mem_size_e   size;
      int unsigned back;
      int unsigned offset;
      vaddr_t      va;
      map_pair(r);
      size = mem_size_e'(1 + (r / 3) % 3);
      back = 1 + (r / 9) % (tb_bytes(size) - 1);
      case (r % 3)
        0:       offset = 64 * (r + 1) + 16 - back;
        1:       offset = 64 * (r + 1) - back;
        default: offset = PageBytes - back;
      endcase
      va = pair_va(r) + vaddr_t'(offset);
      store_prog.push_back(add_store(va, 64'h0f1e_2d3c_4b5a_6978 + 64'(r), 0, size));
      store_va.push_back(va);
    end
    start();

    missing = 0;
    foreach (store_prog[r]) begin
      line_addr_t  lines  [          $];
      vaddr_t      last;
      int unsigned seen   [line_addr_t];
      int unsigned by_pipe[int]         [line_addr_t];
      int unsigned from;
      string       what;
      if (too_many_errors()) return;
      last = store_va[r] + vaddr_t'(tb_bytes(env.prog.ops[store_prog[r]].size)) - 64'd1;
      lines.push_back(line_at(store_va[r]));
      if (line_at(last) != lines[0]) lines.push_back(line_at(last));
      what = $sformatf(
          "split store va %h of %0d bytes %s",
          store_va[r],
          tb_bytes(
              env.prog.ops[store_prog[r]].size
          ),
          (lines.size() == 1) ? "inside one line" : "over two lines"
      );
      from = prefetches.size();
      env.disp.stop_at = store_prog[r] + 1;
      finish_round(what, 600);
      wait_writes_done();

      foreach (lines[i]) seen[lines[i]] = 0;
      for (int unsigned p = from; p < prefetches.size(); p++) begin
        line_addr_t line;
        line = prefetches[p].line;
        if (!seen.exists(line)) begin
          tb_error($sformatf(
                   "%s: prefetch of line %h on pipe %0d, which it does not write",
                   what,
                   line,
                   prefetches[p].pipe
                   ));
          continue;
        end
        seen[line]++;
        if (!by_pipe.exists(prefetches[p].pipe) || !by_pipe[prefetches[p].pipe].exists(line)) begin
          by_pipe[prefetches[p].pipe][line] = 0;
        end
        by_pipe[prefetches[p].pipe][line]++;
        if (by_pipe[prefetches[p].pipe][line] > 1) begin
          tb_error($sformatf("%s: pipe %0d prefetched line %h twice", what, prefetches[p].pipe, line
                   ));
        end
      end
      foreach (lines[i]) begin
        string half;
        half = (i == 0) ? "first" : "second";
        if (seen[lines[i]] == 0) begin
          missing++;
          tb_error($sformatf("%s: line %h of the %s half never prefetched", what, lines[i], half));
        end
      end
    end
    finish_program();
    tb_info($sformatf(
            "%0d split stores, %0d lines not prefetched, %0d prefetches",
            store_prog.size(),
            missing,
            prefetches.size()
            ));
  endtask

  task automatic wait_writes_done(int unsigned limit = 2000);
    xdata_t status;
    for (int unsigned i = 0; i < limit && !too_many_errors(); i += 8) begin
      reg_read(REG_STATUS, status);
      if (status[23:0] == '0 && env.l1d.writes_pending() == 0) return;
      ticks(4);
    end
    tb_error("queues not empty at the end of a round");
  endtask

  // ===========================================================================
  // Late result of a split load against marked loads
  // ===========================================================================

  // A split load S waits at the ROB head for the miss data of one half.
  // Two younger loads of one line have written back: F reads a doubleword
  // that neither half touches, N overlaps a half. While the miss data is
  // owed their line is invalidated, after the L2 pass of the half that N
  // overlaps. RVWMO marks both, and S's late result must replay N and never
  // F. RVTSO replays the oldest of them, F, at the invalidation.
  task automatic split_load_late_marks();
    int         head_prog [$];
    int         split_prog[$];
    int         far_prog  [$];
    int         near_prog [$];
    vaddr_t     head_va   [$];
    vaddr_t     absent_va [$];
    vaddr_t     inv_va    [$];
    mark_case_e kind      [$];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < 8; r++) begin
      mark_case_e c;
      vaddr_t     a;
      vaddr_t     b;
      c = mark_case_e'(r % 4);
      a = env.prog.page_va(1) + vaddr_t'(r * 256);
      b = a + 64'd64;
      kind.push_back(c);
      head_va.push_back(env.prog.page_va(2) + vaddr_t'(r * 64));
      head_prog.push_back(add_load(head_va[r]));
      case (c)
        MARK_SECOND_MISS: begin
          split_prog.push_back(add_load(a + 64'd60));
          far_prog.push_back(add_load(b + 64'd40));
          near_prog.push_back(add_load(b));
          absent_va.push_back(b);
          inv_va.push_back(b);
        end
        MARK_FIRST_MISS: begin
          split_prog.push_back(add_load(a + 64'd60));
          far_prog.push_back(add_load(a + 64'd16));
          near_prog.push_back(add_load(a + 64'd56));
          absent_va.push_back(a);
          inv_va.push_back(a);
        end
        MARK_OTHER_LINE: begin
          split_prog.push_back(add_load(a + 64'd60));
          far_prog.push_back(add_load(b + 64'd40));
          near_prog.push_back(add_load(b));
          absent_va.push_back(a);
          inv_va.push_back(b);
        end
        default: begin
          split_prog.push_back(add_load(a + 64'd12));
          far_prog.push_back(add_load(a + 64'd40));
          near_prog.push_back(add_load(a + 64'd16));
          absent_va.push_back(a);
          inv_va.push_back(a);
        end
      endcase
    end
    start();

    foreach (split_prog[r]) begin
      tb_review_watch split;
      tb_review_watch far;
      tb_review_watch near;
      longint         inv_cycle;
      int unsigned    far_replays;
      int unsigned    near_replays;
      string          what;
      if (too_many_errors()) return;
      what = $sformatf("%s round %0d", kind[r].name(), r);

      // Younger loads write back while the head load misses
      make_absent(head_va[r]);
      cfg.fill_min     = 400;
      cfg.fill_max     = 400;
      split            = watch(split_prog[r]);
      far              = watch(far_prog[r]);
      near             = watch(near_prog[r]);
      env.disp.stop_at = near_prog[r] + 1;
      wait_fill_owed(head_prog[r], {what, " head load"});
      for (int i = 0; i < 100 && !(far.written && near.written); i++) tick();
      if (!far.written || !near.written) begin
        tb_error($sformatf("%s: younger loads did not write back ahead of the split load", what));
      end

      // Split load reaches the head, and one half misses
      make_absent(absent_va[r]);
      set_fill_ready(lq_of(head_prog[r]), tb_cycle + 2);
      wait_fill_owed(split_prog[r], {what, " split load"});
      if (near.retired || far.retired) tb_error($sformatf("%s: younger loads retired early", what));

      // Invalidation while the miss data is owed
      ticks(2);
      inv_cycle = tb_cycle + 2;
      invalidate_line(inv_va[r]);
      ticks(4);
      cfg.fill_min = 4;
      cfg.fill_max = 4;
      set_fill_ready(lq_of(split_prog[r]), tb_cycle + 2);
      finish_round(what, 1000);
      if (!retired_ok(split, {what, " split load"})) continue;

      far_replays  = replays_for(far.first_rob_id, inv_cycle);
      near_replays = replays_for(near.first_rob_id, inv_cycle);
      if (mem_model == MM_RVWMO) begin
        if (far_replays != 0) begin
          tb_error($sformatf(
                   "%s: marked load of another doubleword replayed %0d times", what, far_replays));
        end
        // A replay of the far load also kills the near one, which is younger
        if (far_replays == 0 && near_replays == 0) begin
          tb_error($sformatf("%s: marked load overlapping a half never replayed", what));
        end
      end else begin
        if (far_replays == 0) begin
          tb_error($sformatf("%s: oldest load of the invalidated line never replayed", what));
        end
        if (near_replays != 0) begin
          tb_error($sformatf("%s: replay request named the younger load of the line", what));
        end
      end
      tb_info(
          $sformatf(
          "%s: %0d replays of the far load, %0d of the near load", what, far_replays, near_replays
          ));
    end
    finish_program();
  endtask

  // ===========================================================================
  // Reservation and a flush of an empty ROB
  // ===========================================================================

  // LR retires, and the ROB is empty when an interrupt flushes from the next
  // ROB id. That flush kills the ROB head operation, so the SC that follows
  // must fail with no request. The same pair without the interrupt succeeds,
  // and so does a new LR after the interrupt.
  task automatic lr_flush_empty_rob();
    resv_case_e kind[$];
    int         lr  [$];
    int         sc  [$];
    directed_cfg();
    build_env();
    start_recorder();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 12; r++) begin
      vaddr_t    va;
      mem_size_e size;
      va   = env.prog.page_va(1) + vaddr_t'(r * 128 + 8);
      size = (r < 6) ? SIZE_D : SIZE_W;
      kind.push_back(resv_case_e'(r % 3));
      lr.push_back(add_lr(va, size));
      if (kind[r] == RESV_FLUSHED_THEN_LR) void'(add_lr(va, size));
      sc.push_back(add_sc(va, size, 64'h5c5c_0000 + 64'(r)));
    end
    env.rob.interrupt_when_empty = 1'b1;
    start();

    foreach (sc[r]) begin
      tb_review_watch s;
      int unsigned    sends_before;
      int unsigned    interrupts_before;
      xdata_t         expected;
      string          what;
      if (too_many_errors()) return;
      what = $sformatf("%s round %0d", kind[r].name(), r);
      env.ref_model.sc_must_succeed = kind[r] != RESV_FLUSHED;
      env.disp.stop_at = lr[r] + 1;
      wait_retired(lr[r], {what, " LR"});
      ticks(4);
      if (env.rob.q.size() != 0) tb_error($sformatf("%s: ROB not empty after the LR", what));

      // Interrupt with nothing in flight
      interrupts_before = env.rob.interrupts;
      if (kind[r] != RESV_KEPT) begin
        env.rob.interrupt_pending = 1'b1;
        for (int i = 0; i < 50 && env.rob.interrupt_pending; i++) tick();
        if (env.rob.interrupts != interrupts_before + 1) begin
          tb_error($sformatf("%s: interrupt of the empty ROB not taken", what));
        end
      end else begin
        ticks(3);
      end

      sends_before     = sc_sends;
      s                = watch(sc[r], 0);
      env.disp.stop_at = sc[r] + 1;
      finish_round(what, 600);
      if (!retired_ok(s, {what, " SC"})) continue;
      expected = (kind[r] == RESV_FLUSHED) ? 64'd1 : 64'd0;
      if (s.value != expected) begin
        tb_error($sformatf("%s: SC returned %0d, expected %0d", what, s.value, expected));
      end
      if (sc_sends - sends_before != ((kind[r] == RESV_FLUSHED) ? 0 : 1)) begin
        tb_error($sformatf("%s: SC reached the L1D %0d times", what, sc_sends - sends_before));
      end
    end
    env.ref_model.sc_must_succeed = 0;
    env.rob.interrupt_when_empty  = 1'b0;
    finish_program();
    tb_info($sformatf(
            "%0d interrupts of an empty ROB, SC %0d ok %0d failed",
            env.rob.interrupts,
            env.ref_model.sc_success,
            env.ref_model.sc_failure
            ));
  endtask

  // ===========================================================================
  // Page crossing through the testbench helpers
  // ===========================================================================

  // Loads and stores over page boundaries with the L1D prewarmed from the
  // program. Every line of every access must start present, so no load
  // misses. Loads are checked against the value of the review helper, and
  // that value is checked against the memory the reference model holds once
  // the older stores still in the ROB are applied to it byte by byte.
  task automatic helpers_cross_page();
    int unsigned checked;
    int          loads   [$];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int p = 0; p < 4; p++) begin
      map_pair(p);
      for (int s = 1; s <= 3; s++) begin
        mem_size_e   size;
        int unsigned offset;
        vaddr_t      va;
        size   = mem_size_e'(s);
        offset = PageBytes - 1 - (p + s) % (tb_bytes(size) - 1);
        va     = pair_va(p) + vaddr_t'(offset);
        void'(add_store(va, 64'h1122_3344_5566_7788 ^ 64'(p * 16 + s), 0, size));
        loads.push_back(add_load(va, 0, size));
        loads.push_back(add_load(pair_va(p) + vaddr_t'(PageBytes)));
        loads.push_back(add_load(va - 64'd1, 0, size));
        void'(add_store(pair_va(p) + vaddr_t'(PageBytes) - 64'd8, 64'h0a0b_0c0d + 64'(s)));
      end
    end
    start();

    // Every line of every access present after the prewarm
    foreach (env.prog.ops[i]) begin
      tb_op_t o;
      o = env.prog.ops[i];
      for (int unsigned b = 0; b < tb_bytes(o.size); b++) begin
        paddr_t pa;
        pa = env.pt.translate(o.va + vaddr_t'(b));
        if (!env.l1d.present.exists(pa[PA_W-1:LINE_OFS_W])) begin
          tb_error($sformatf("line of byte %0d of va %h not prewarmed", b, o.va));
          break;
        end
      end
    end

    foreach (loads[i]) void'(watch(loads[i]));
    env.disp.stop_at = env.prog.ops.size();
    checked          = 0;
    for (int i = 0; i < 40000 && !too_many_errors(); i++) begin
      if (round_idle()) break;
      tick();
      checked += check_arch_values();
    end
    drain_and_compare();
    tb_info(
        $sformatf(
        "%0d load values checked against stores in the ROB, %0d L1D misses", checked, env.l1d.misses
        ));
    if (env.l1d.misses != 0)
      tb_error($sformatf("%0d L1D misses with every line prewarmed", env.l1d.misses));
    if (checked == 0)
      tb_error("no load met an older crossing store in the ROB, case not exercised");
  endtask

  // Review helper value of each live load that has an older crossing store
  // in the ROB, against a copy of memory with those stores written byte by
  // byte in program order
  function int unsigned check_arch_values();
    int unsigned checked;
    checked = 0;
    foreach (env.rob.q[i]) begin
      tb_rob_entry_t e;
      tb_memory      image;
      bit            crossing;
      xdata_t        expected;
      e = env.rob.q[i];
      if (e.phantom || e.wrong_path || e.op.op != OP_LOAD) continue;
      crossing = 1'b0;
      for (int j = 0; j < i; j++) begin
        tb_rob_entry_t older;
        older = env.rob.q[j];
        if (!older.phantom && !older.wrong_path && older.op.op == OP_STORE && env.pt.translate(
                older.op.va
            ) >> PAGE_OFS_W != env.pt.translate(
                older.op.va + vaddr_t'(tb_bytes(older.op.size)) - 64'd1
            ) >> PAGE_OFS_W) begin
          crossing = 1'b1;
        end
      end
      if (!crossing) continue;
      image = new();
      image.copy_from(env.ref_model.mem);
      for (int j = 0; j < i; j++) begin
        tb_rob_entry_t older;
        older = env.rob.q[j];
        if (older.phantom || older.wrong_path || older.op.op != OP_STORE) continue;
        for (int unsigned b = 0; b < tb_bytes(older.op.size); b++) begin
          image.write_byte(env.pt.translate(older.op.va + vaddr_t'(b)), older.op.data[8*b+:8]);
        end
      end
      expected = '0;
      for (int unsigned b = 0; b < tb_bytes(e.op.size); b++) begin
        expected[8*b+:8] = image.read_byte(env.pt.translate(e.op.va + vaddr_t'(b)));
      end
      expected = tb_extend(expected, e.op.size, e.op.is_unsigned);
      if (arch_value(i) !== expected) begin
        tb_error($sformatf(
                 "testbench: review value %h of %s, memory with older stores gives %h",
                 arch_value(
                     i
                 ),
                 env.rob.describe(
                     i
                 ),
                 expected
                 ));
      end
      checked++;
    end
    return checked;
  endfunction

  // Violation squashes against the true violations, with stores and loads
  // over page boundaries. Each round holds one crossing store whose address
  // comes late, so that younger loads of either page read before it. The
  // first pass of the store finds a load of its first doubleword, and its
  // second half at the ROB head finds a load of the second. A round ends
  // once everything has retired, because a load waits for any older split
  // store that has not left the SQ and would then never violate.
  task automatic squash_cross_page();
    xdata_t      violations;
    int unsigned due;
    int unsigned allowed;
    int unsigned undecided;
    int unsigned spurious;
    int unsigned missed;
    int unsigned half_requests;
    int          ends          [$];
    cfg.set_stress();
    cfg.mispredict_pct     = 0;
    cfg.nuke_permille      = 0;
    cfg.inv_permille       = 0;
    cfg.tlb_capacity       = TLB_SLOTS;
    cfg.tlb_prewarm        = 1;
    cfg.tlb_evict_permille = 0;
    cfg.mshr_count         = 4;
    cfg.ld_miss_pct        = 10;
    cfg.replay_delay_max   = 1_000_000;
    cfg.hang_cycles        = 8000;
    tb_waive_replay_bound({"the ROB holds each violation flush until its load has written back, ",
                           "so that the monitor sees the pass the load took its value from"});
    build_env();
    start_monitor();
    hold_replays = 1'b1;
    env.prog.map_data_pages(env.pt, 4, 1);
    for (int p = 0; p < 4; p++) map_pair(p);
    for (int i = 0; i < 80; i++) begin
      int unsigned p;
      mem_size_e   size;
      vaddr_t      boundary;
      vaddr_t      va;
      p        = env.rng.range(0, 3);
      size     = mem_size_e'(env.rng.range(1, 3));
      boundary = pair_va(p) + vaddr_t'(PageBytes);
      va       = boundary - vaddr_t'(env.rng.range(1, tb_bytes(size) - 1));
      void'(add_store(va, env.rng.next(), 0, size));
      env.prog.ops[$].issue_delay = env.rng.range(20, 40);
      repeat (env.rng.range(0, 2)) env.prog.add(env.prog.random_access());
      env.prog.add_load(boundary, mem_size_e'(env.rng.range(0, 3)));
      env.prog.add_load(boundary - 64'd8, SIZE_D);
      if (env.rng.chance(40)) env.prog.add_load(boundary - 64'd2, SIZE_W);
      if (i % 4 == 3) env.prog.gen_pairs(6, cfg.gap_max);
      ends.push_back(env.prog.ops.size());
    end
    start();

    // Speculative mode, so that the predictor never makes a load wait
    reg_write(REG_CTRL, 64'd2);
    foreach (ends[i]) begin
      if (too_many_errors()) break;
      env.disp.stop_at = ends[i];
      finish_round($sformatf("crossing round %0d", i), 20000);
    end
    drain_and_compare();

    mon.evaluate(due, allowed, undecided, spurious, missed);
    half_requests = 0;
    foreach (mon.requests[i]) begin
      longint cycle;
      cycle = mon.requests[i].cycle - 2;
      if (!mon.address_writes.exists(cycle)) continue;
      foreach (mon.address_writes[cycle][k]) begin
        if (mon.address_writes[cycle][k].head_half) begin
          half_requests++;
          break;
        end
      end
    end
    reg_read(REG_CNT_VIOLATIONS, violations);
    tb_info($sformatf(
            "squashes: %0d replay requests, %0d after a half at the head, CNT_VIOLATIONS %0d, %0d due, %0d allowed, %0d undecided, %0d spurious, %0d missed, %0d halves searched",
            mon.requests.size(),
            half_requests,
            violations,
            due,
            allowed,
            undecided,
            spurious,
            missed,
            mon.half_writes
            ));
    if (violations != xdata_t'(due) + xdata_t'(allowed) + xdata_t'(undecided)) begin
      tb_error($sformatf(
               "CNT_VIOLATIONS %0d differs from %0d due, %0d allowed and %0d undecided",
               violations,
               due,
               allowed,
               undecided
               ));
    end
    if (mon.store_replays != 0 || mon.unexplained_late != 0) begin
      tb_error("testbench: store replays or late results without a miss, the count is not exact");
    end
    if (due < 60 || half_requests < 40) begin
      tb_error("fewer than 60 true violations or 40 found at the head, case not exercised");
    end
  endtask

  // ===========================================================================
  // Every FENCE predecessor set against every successor set
  // ===========================================================================

  // Each round is a head load that misses for 20 cycles, a store S, the
  // fence and a load Y that hits. S commits when the head load returns, and
  // its line write takes 12 cycles to its done response. Whether the fence
  // holds Y and whether it waits for S are the rules of the reference ROB
  // model, which holds loads behind a barrier and checks the L1D writes of a
  // fence with W in its predecessor set.
  task automatic fence_sets_cross();
    int          head   [$];
    int          store  [$];
    int          fence  [$];
    int          young  [$];
    int unsigned rounds;
    directed_cfg();
    cfg.wr_min = 12;
    cfg.wr_max = 12;
    build_env();
    order_mon = new(env, mem_model);
    fork
      forever begin
        @(posedge sys.clk_i);
        #0.2ns;
        if (!env.in_reset) order_mon.observe(env.last_sample, env.last_drive);
      end
    join_none
    env.prog.map_region(env.pt, 0, 12);
    for (int r = 0; r < 256; r++) begin
      head.push_back(add_load(env.prog.region_va(0, (r % 64) * 64 + 0)));
      store.push_back(add_store(
                      env.prog.region_va(4 + r / 64, (r % 64) * 64 + 8), 64'h5e7_0000 + 64'(r)));
      env.prog.add_fence(4'(r / 16), 4'(r % 16));
      fence.push_back(env.prog.ops.size() - 1);
      young.push_back(add_load(env.prog.region_va(8 + r / 64, (r % 64) * 64 + 16)));
    end
    start();

    rounds = 0;
    foreach (fence[r]) begin
      tb_review_watch y;
      tb_rob_entry_t  e;
      longint         done;
      longint         completion;
      line_addr_t     line;
      bit             holds;
      bit             drains;
      string          what;
      if (too_many_errors()) return;
      e.phantom = 1'b0;
      e.op      = env.prog.ops[fence[r]];
      holds     = env.rob.is_barrier(e);
      drains    = e.op.fence_pred[0];
      what      = $sformatf("FENCE pred %b succ %b", e.op.fence_pred, e.op.fence_succ);

      make_absent(env.prog.ops[head[r]].va);
      cfg.fill_min     = 20;
      cfg.fill_max     = 20;
      y                = watch(young[r], 0);
      env.disp.stop_at = young[r] + 1;
      finish_round(what, 400);
      completion = order_mon.cmpl_cycle.exists(fence[r]) ? order_mon.cmpl_cycle[fence[r]] : -1;
      line       = env.line_of(env.prog.ops[store[r]].va);
      done       = env.l1d.last_done.exists(line) ? env.l1d.last_done[line] : -1;
      if (completion < 0) begin
        tb_error($sformatf("%s: no completion seen", what));
        continue;
      end
      if (!retired_ok(y, {what, " load after the fence"})) continue;

      if (holds && y.first_wb_cycle <= completion) begin
        tb_error($sformatf(
                 "%s: younger load wrote back in cycle %0d, fence completed in %0d",
                 what,
                 y.first_wb_cycle,
                 completion
                 ));
      end
      if (!holds && y.first_wb_cycle >= completion) begin
        tb_error($sformatf(
                 "%s holds younger loads: load wrote back in cycle %0d, fence completed in %0d",
                 what,
                 y.first_wb_cycle,
                 completion
                 ));
      end
      if (drains && (done < 0 || completion < done)) begin
        tb_error($sformatf(
                 "%s completed in cycle %0d, older store done in %0d", what, completion, done));
      end
      if (!drains && done >= 0 && completion >= done) begin
        tb_error($sformatf(
                 "%s waited for older stores: completed in cycle %0d, store done in %0d",
                 what,
                 completion,
                 done
                 ));
      end
      rounds++;

      // Judged rounds are no longer tracked, to keep each cycle short
      watches.delete();
    end
    finish_program();
    tb_info($sformatf("%0d fence rounds, %0d drained fences seen", rounds, order_mon.drained_fences
            ));
    if (rounds != fence.size()) tb_error("not every fence round was judged");
  endtask

endclass
