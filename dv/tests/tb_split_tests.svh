// =============================================================================
// tb_split_tests.svh : misaligned, split and page-crossing accesses
// =============================================================================

class tb_split_tests extends tb_review_tests;

  typedef enum int {
    PAGE_OK,
    PAGE_UNMAPPED,
    PAGE_READ_ONLY,
    PAGE_ACCESS
  } page_kind_e;

  typedef enum int {
    CROSS_IN_LINE,
    CROSS_LINE,
    CROSS_PAGE
  } cross_e;

  localparam vpn_t        SplitVpn   = 52'h0_0007_5310_0;
  localparam ppn_t        SplitPpn   = 44'h0_0def_0000;
  localparam int unsigned PageBytes  = 4096;
  localparam int unsigned FlushDelay = 24;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "split_in_line",
      "split_across_line",
      "split_across_page",
      "split_fault_first_page",
      "split_fault_second_page",
      "split_second_page_tlb_miss",
      "dr16_split_store_page",
      "dr26_split_store_one_free",
      "dr27_split_load_no_l1d",
      "split_loads_wait_store",
      "split_flush_between_halves",
      "split_random_faults",
      "split_random_csb_full":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "split_in_line":              split_offsets(CROSS_IN_LINE);
      "split_across_line":          split_offsets(CROSS_LINE);
      "split_across_page":          split_offsets(CROSS_PAGE);
      "split_fault_first_page":     split_faults(0);
      "split_fault_second_page":    split_faults(1);
      "split_second_page_tlb_miss": split_second_page_tlb_miss();
      "dr16_split_store_page":      dr16_split_store_page();
      "dr26_split_store_one_free":  dr26_split_store_one_free();
      "dr27_split_load_no_l1d":     dr27_split_load_no_l1d();
      "split_loads_wait_store":     split_loads_wait_store();
      "split_flush_between_halves": split_flush_between_halves();
      "split_random_faults":        split_random(0);
      "split_random_csb_full":      split_random(1);
      default:                      tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Pages
  // ===========================================================================

  // Two virtual pages in a row, held by physical pages that are far apart
  // and in falling order, so a half sent through the wrong page is seen
  function vaddr_t pair_va(int unsigned pair);
    return {SplitVpn + vpn_t'(4 * pair), 12'h000};
  endfunction

  function vaddr_t at(int unsigned pair, int unsigned offset);
    vaddr_t distance;
    distance = 64'(offset);
    return pair_va(pair) + distance;
  endfunction

  function vpn_t vpn_of(vaddr_t va);
    return va[VA_W-1:PAGE_OFS_W];
  endfunction

  function void map_page(vpn_t vpn, ppn_t ppn, page_kind_e kind);
    case (kind)
      PAGE_OK:        env.pt.set_page(vpn, ppn);
      PAGE_READ_ONLY: env.pt.set_page(vpn, ppn, 1, 0, 0);
      PAGE_ACCESS:    env.pt.set_page(vpn, ppn, 1, 1, 1);
      default:        ;
    endcase
  endfunction

  function void map_pair(int unsigned pair, page_kind_e first = PAGE_OK,
                         page_kind_e second = PAGE_OK);
    map_page(SplitVpn + vpn_t'(4 * pair), SplitPpn + ppn_t'(64 * pair + 37), first);
    map_page(SplitVpn + vpn_t'(4 * pair + 1), SplitPpn + ppn_t'(64 * pair + 3), second);
  endfunction

  static function bit kind_faults(mem_op_e op, page_kind_e kind);
    if (op == OP_STORE) return kind != PAGE_OK;
    return kind == PAGE_UNMAPPED || kind == PAGE_ACCESS;
  endfunction

  // ===========================================================================
  // Program helpers
  // ===========================================================================

  function int add_op(mem_op_e op, vaddr_t va, mem_size_e size, bit held = 0);
    if (op == OP_STORE) return add_store(va, env.rng.next(), held, size);
    env.prog.add_load(va, size, env.rng.chance(50));
    if (held) env.prog.ops[$].issue_delay = Held;
    return env.prog.ops.size() - 1;
  endfunction

  static function bit crosses(vaddr_t va, mem_size_e size);
    return int'(va[2:0]) + int'(tb_bytes(size)) > 8;
  endfunction

  function paddr_t last_pa(vaddr_t va, mem_size_e size);
    return env.pt.translate(va + vaddr_t'(tb_bytes(size)) - 64'd1);
  endfunction

  // Both lines of every access start present in the L1D
  function void prewarm_both_lines();
    foreach (env.prog.ops[i]) begin
      tb_op_t o;
      paddr_t pa;
      o = env.prog.ops[i];
      if (o.op == OP_FENCE || o.op == OP_FENCE_I) continue;
      pa = env.pt.translate(o.va);
      env.l1d.prewarm(pa[PA_W-1:LINE_OFS_W]);
      pa = last_pa(o.va, o.size);
      env.l1d.prewarm(pa[PA_W-1:LINE_OFS_W]);
    end
  endfunction

  function int unsigned status_field(xdata_t status, int unsigned lsb);
    return int'(status[lsb+:8]);
  endfunction

  task automatic wait_head(int prog, string what, int unsigned limit = 400);
    for (int unsigned i = 0; i < limit && !too_many_errors(); i++) begin
      if (env.rob.q.size() > 0 && !env.rob.q[0].phantom && env.rob.q[0].prog_idx == prog) return;
      tick();
    end
    tb_error($sformatf("%s never reached the ROB head", what));
  endtask

  task automatic wait_retired(int prog, string what, int unsigned limit = 600);
    for (int unsigned i = 0; i < limit && !too_many_errors(); i++) begin
      if (env.disp.next_prog > prog && env.rob.find_prog(prog) < 0) return;
      tick();
    end
    tb_error($sformatf("%s did not retire within %0d cycles", what, limit));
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
  // Every crossing shape
  // ===========================================================================

  // Every size and offset at which an access runs into the next doubleword,
  // with each shape stored, loaded back whole and in halves, and loaded
  // again over its boundary at another size
  task automatic split_offsets(cross_e where);
    int unsigned shape;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int unsigned p = 0; p < 4; p++) map_pair(p);

    shape = 0;
    for (int s = 1; s <= 3; s++) begin
      mem_size_e size;
      size = mem_size_e'(s);
      for (int unsigned offset = 9 - tb_bytes(size); offset < 8; offset++) begin
        vaddr_t dword;
        vaddr_t va;
        case (where)
          CROSS_IN_LINE: dword = at(shape % 4, 64 * shape + 8 * (shape % 7));
          CROSS_LINE:    dword = at(shape % 4, 64 * shape + 56);
          default:       dword = at(shape % 4, PageBytes - 8);
        endcase
        va = dword + vaddr_t'(offset);
        void'(add_op(OP_LOAD, va, size));
        void'(add_op(OP_STORE, va, size));
        void'(add_op(OP_LOAD, va, size));
        void'(add_op(OP_LOAD, dword, SIZE_D));
        void'(add_op(OP_LOAD, dword + 64'd8, SIZE_D));
        void'(add_op(OP_LOAD, dword + 64'd4, SIZE_D));
        void'(add_op(OP_STORE, dword + 64'd8, SIZE_H));
        void'(add_op(OP_LOAD, va, size));
        shape++;
      end
    end
    if (shape != 11) tb_error($sformatf("testbench: %0d crossing shapes, 11 expected", shape));
    env.disp.stop_at = env.prog.ops.size();
    start();
    run_program(40000);
    drain_and_compare();
    tb_info($sformatf("%0d loads and %0d stores checked", env.ref_model.loads_checked,
                      env.ref_model.stores_applied));
  endtask

  // ===========================================================================
  // Faults of either page
  // ===========================================================================

  // A crossing load and store over a page boundary for each fault kind of
  // one page, every case in its own pair of pages. The reference model gives
  // cause and tval, and the trap handler repairs the page and runs it again.
  task automatic split_faults(bit second);
    page_kind_e  kinds[3] = '{PAGE_UNMAPPED, PAGE_READ_ONLY, PAGE_ACCESS};
    int unsigned expected;
    int unsigned pair;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);

    expected = 0;
    pair     = 0;
    foreach (kinds[k]) begin
      for (int o = 0; o < 2; o++) begin
        mem_op_e   op;
        mem_size_e size;
        vaddr_t    va;
        op   = (o == 0) ? OP_LOAD : OP_STORE;
        size = (k == 1) ? SIZE_W : SIZE_D;
        va   = at(pair, PageBytes - 8 + 5);
        if (second) map_pair(pair, PAGE_OK, kinds[k]);
        else map_pair(pair, kinds[k], PAGE_OK);
        void'(add_op(op, va, size));
        void'(add_op(OP_LOAD, va - 64'd1, SIZE_D));
        if (kind_faults(op, kinds[k])) expected++;
        pair++;
      end
    end

    // Crossing within one page, where the second part shares the faulting page
    map_pair(pair, second ? PAGE_OK : PAGE_ACCESS, PAGE_OK);
    void'(add_op(OP_LOAD, at(pair, 'h7d), SIZE_D));
    if (!second) expected++;
    pair++;

    prewarm_both_lines();
    env.disp.stop_at = env.prog.ops.size();
    start();
    run_program(40000);
    drain_and_compare();
    tb_info($sformatf("%0d traps for %0d faulting accesses", env.rob.traps, expected));
    if (env.rob.traps != expected) begin
      tb_error($sformatf("%0d traps, %0d expected", env.rob.traps, expected));
    end
  endtask

  // The second page leaves the DTLB after the first pass, so the head
  // sequence misses on it and waits for a 40-cycle walk
  task automatic split_second_page_tlb_miss();
    int split[8];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 8; r++) begin
      mem_size_e size;
      size     = mem_size_e'(1 + r % 3);
      map_pair(r);
      void'(add_op(OP_LOAD, at(r, 'h100), SIZE_D));
      split[r] = add_op((r % 2 == 0) ? OP_LOAD : OP_STORE,
                        at(r, PageBytes - 1 - r % (tb_bytes(size) - 1)), size);
      void'(add_op(OP_LOAD, at(r, PageBytes), SIZE_D));
    end
    prewarm_both_lines();
    start();

    for (int r = 0; r < 8 && !too_many_errors(); r++) begin
      vpn_t        second;
      int unsigned misses;
      second               = vpn_of(pair_va(r)) + vpn_t'(1);
      cfg.retire_stall_pct = 100;
      env.disp.stop_at     = split[r] + 2;
      wait_dispatched(split[r], "split access");
      ticks(24);
      env.dtlb.invalidate(second);
      misses = env.dtlb.page_misses.exists(second) ? env.dtlb.page_misses[second] : 0;
      cfg.walk_min         = 40;
      cfg.walk_max         = 40;
      cfg.retire_stall_pct = 0;
      wait_retired(split[r], "split access after a second-page miss");
      if (!env.dtlb.page_misses.exists(second) || env.dtlb.page_misses[second] == misses) begin
        tb_error($sformatf("round %0d: no DTLB miss on the second page, case not exercised", r));
      end
      cfg.walk_min = 3;
      cfg.walk_max = 20;
      finish_round("split access after a second-page miss", 1000);
    end
    finish_program();
  endtask

  // ===========================================================================
  // Split store across a page
  // ===========================================================================

  // The second half must reach the second page's own physical page, which
  // lies 34 pages below the first. Neither the line the first page's frame
  // would give for offset 0 nor the frame after it is ever written. Each
  // stored byte is also read back from the L1D at the physical address that
  // the page table gives for its own virtual address.
  task automatic dr16_split_store_page();
    vaddr_t store_va  [$];
    int     store_prog[$];
    int     rounds;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    rounds = 0;
    for (int s = 1; s <= 3; s++) begin
      mem_size_e size;
      size = mem_size_e'(s);
      for (int unsigned offset = 9 - tb_bytes(size); offset < 8; offset++) begin
        vaddr_t va;
        map_pair(rounds);
        va = at(rounds, PageBytes - 8 + offset);
        store_va.push_back(va);
        store_prog.push_back(add_op(OP_STORE, va, size));
        void'(add_op(OP_LOAD, at(rounds, PageBytes), SIZE_D));
        void'(add_op(OP_LOAD, va, size));
        rounds++;
      end
    end
    prewarm_both_lines();
    env.disp.stop_at = env.prog.ops.size();
    start();
    run_program(40000);
    drain_and_compare();

    foreach (store_va[r]) begin
      paddr_t     first_pa;
      paddr_t     second_pa;
      line_addr_t wrong[2];
      first_pa  = env.pt.translate(store_va[r]);
      second_pa = env.pt.translate(at(r, PageBytes));
      wrong[0]  = {first_pa[PA_W-1:PAGE_OFS_W], 6'd0};
      wrong[1]  = {first_pa[PA_W-1:PAGE_OFS_W] + ppn_t'(1), 6'd0};
      if (!env.l1d.line_writes.exists(second_pa[PA_W-1:LINE_OFS_W])) begin
        tb_error($sformatf("store %0d at %h: no L1D write to the second page's line %h", r,
                           store_va[r], second_pa[PA_W-1:LINE_OFS_W]));
      end
      foreach (wrong[w]) begin
        if (env.l1d.line_writes.exists(wrong[w])) begin
          tb_error($sformatf("store %0d at %h: L1D write to line %h of the wrong page", r,
                             store_va[r], wrong[w]));
        end
      end
      for (int unsigned b = 0; b < tb_bytes(env.prog.ops[store_prog[r]].size); b++) begin
        paddr_t     pa;
        logic [7:0] expected;
        pa       = env.pt.translate(store_va[r] + 64'(b));
        expected = env.prog.ops[store_prog[r]].data[8*b+:8];
        if (env.l1d.mem.read_byte(pa) !== expected) begin
          tb_error($sformatf("store %0d byte %0d at pa %h is %h, expected %h", r, b, pa,
                             env.l1d.mem.read_byte(pa), expected));
        end
      end
    end
  endtask

  // ===========================================================================
  // Split store with one free CSB entry
  // ===========================================================================

  // Fifteen stores to their own lines fill the CSB behind a stalled write
  // port, so the split store commits with one entry free and only its first
  // half fits. A younger store of another line commits behind it, and the
  // RVTSO write order check fails if it passes the second half. The writes
  // then leave with a 30-cycle done latency, so the first half is sent
  // before any entry frees. Right after the first half is performed, another
  // hart writes its doubleword, which a second write of the first half would
  // undo.
  task automatic dr26_split_store_one_free();
    vaddr_t split_va[3];
    int     split   [3];
    directed_cfg();
    cfg.wr_queue_depth = CSB_DEPTH;
    cfg.wr_hold_depth  = CSB_DEPTH;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 3; r++) begin
      map_pair(r);
      for (int unsigned i = 0; i < CSB_DEPTH - 1; i++) begin
        void'(add_op(OP_STORE, at(r, 64 * i), SIZE_D));
      end
      case (r)
        0:       split_va[r] = at(r, 64 * 20 + 60);
        1:       split_va[r] = at(r, 64 * 24 + 63);
        default: split_va[r] = at(r, PageBytes - 3);
      endcase
      split[r] = add_op(OP_STORE, split_va[r], (r == 1) ? SIZE_W : SIZE_D);
      void'(add_op(OP_STORE, at(r, 64 * 40), SIZE_D));
      void'(add_op(OP_LOAD, split_va[r] - 64'd4, SIZE_D));
    end
    prewarm_both_lines();
    start();

    for (int r = 0; r < 3 && !too_many_errors(); r++) begin
      xdata_t     status;
      line_addr_t first_line;
      line_addr_t second_line;
      paddr_t     pa;
      bit         in_flight;
      bit         performed;
      xdata_t     other_hart;
      pa          = env.pt.translate(split_va[r]);
      first_line  = pa[PA_W-1:LINE_OFS_W];
      pa          = last_pa(split_va[r], env.prog.ops[split[r]].size);
      second_line = pa[PA_W-1:LINE_OFS_W];

      cfg.wr_stall_pct = 100;
      env.disp.stop_at = split[r] + 2;
      wait_retired(split[r] + 1, "store behind a split store and a full CSB", 1500);
      ticks(6);
      reg_read(REG_STATUS, status);
      tb_info($sformatf("round %0d: %0d CSB and %0d SQ entries in use after the split store retired",
                        r, status_field(status, 16), status_field(status, 8)));
      if (status_field(status, 16) != CSB_DEPTH || status_field(status, 8) != 2) begin
        tb_error($sformatf(
                 "round %0d: %0d CSB and %0d SQ entries in use after the split store, %0d and 2 expected, case not exercised",
                 r, status_field(status, 16), status_field(status, 8), CSB_DEPTH));
      end

      cfg.wr_min       = 30;
      cfg.wr_max       = 30;
      cfg.wr_stall_pct = 0;
      in_flight        = 1'b0;
      performed        = 1'b0;
      other_hart       = 64'h5a5a_0000_0000_0000 + 64'(r);
      for (int i = 0; i < 600 && !performed && !too_many_errors(); i++) begin
        bit held;
        tick();
        held = 1'b0;
        foreach (env.l1d.writes[w]) if (env.l1d.writes[w].line == first_line) held = 1'b1;
        if (held) in_flight = 1'b1;
        if (in_flight && !held) performed = 1'b1;
      end
      if (!performed) begin
        tb_error($sformatf("round %0d: first half never written", r));
        return;
      end
      if (!env.ref_model.unwritten.exists(second_line)) begin
        tb_error($sformatf("round %0d: second half performed before the first, case not exercised",
                           r));
      end
      external_write(split_va[r], other_hart, 0);
      tb_info($sformatf("round %0d: first half performed and overwritten by another hart in cycle %0d",
                        r, tb_cycle));

      cfg.wr_min       = 1;
      cfg.wr_max       = 1;
      env.disp.stop_at = split[r] + 3;
      finish_round("split store after one free CSB entry", 1500);
      wait_writes_done();
      if (env.l1d.line_writes[first_line] != 1) begin
        tb_error($sformatf("round %0d: line %h of the first half written %0d times, once expected",
                           r, first_line, env.l1d.line_writes[first_line]));
      end
      if (!env.l1d.line_writes.exists(second_line) || env.l1d.line_writes[second_line] != 1) begin
        tb_error($sformatf("round %0d: line %h of the second half not written exactly once", r,
                           second_line));
      end
    end
    finish_program();
  endtask

  // ===========================================================================
  // Split load whose second page faults
  // ===========================================================================

  // The load's first pass parks while an older load holds the head. From
  // then until its exception, the L1D log must show no request of the load
  // that was not killed, and the load must not write back.
  task automatic dr27_split_load_no_l1d();
    page_kind_e kinds[2] = '{PAGE_UNMAPPED, PAGE_ACCESS};
    int         split[4];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 4; r++) begin
      map_pair(r, PAGE_OK, kinds[r % 2]);
      void'(add_op(OP_LOAD, at(r, 'h200), SIZE_D));
      split[r] = add_op(OP_LOAD, at(r, PageBytes - 8 + 2 + r), SIZE_D);
    end
    prewarm_both_lines();

    // A page with an access fault still has a frame, so a half sent there would hit
    for (int r = 0; r < 4; r++) begin
      env.l1d.prewarm({SplitPpn + ppn_t'(64 * r + 3), 6'd0});
    end
    start();

    for (int r = 0; r < 4 && !too_many_errors(); r++) begin
      int          idx;
      lq_idx_t     id;
      paddr_t      first_dword;
      paddr_t      second_dword;
      bit          faulted;
      int unsigned reached;
      cfg.retire_stall_pct = 100;
      env.disp.stop_at     = split[r] + 1;
      wait_dispatched(split[r], "split load");
      ticks(24);
      idx          = env.rob.find_prog(split[r]);
      id           = env.rob.q[idx].lq_ptr.idx;
      first_dword  = env.pt.translate(env.prog.ops[split[r]].va);
      second_dword = {SplitPpn + ppn_t'(64 * r + 3), 12'h000};
      env.l1d.load_log.delete();
      env.l1d.log_loads    = 1'b1;
      cfg.retire_stall_pct = 0;

      faulted = 1'b0;
      for (int i = 0; i < 600 && !faulted && !too_many_errors(); i++) begin
        tick();
        idx = env.rob.find_prog(split[r]);
        if (idx < 0) continue;
        if (env.rob.q[idx].wb_count != 0) begin
          tb_error($sformatf("round %0d: split load with a faulting second page wrote back", r));
          break;
        end
        faulted = env.rob.q[idx].exc;
      end
      env.l1d.log_loads = 1'b0;
      if (!faulted) tb_error($sformatf("round %0d: split load never raised its exception", r));

      reached = 0;
      foreach (env.l1d.load_log[i]) begin
        if (env.l1d.load_log[i].kill) continue;
        if (env.l1d.load_log[i].id == id ||
            env.l1d.load_log[i].pa[PA_W-1:3] == first_dword[PA_W-1:3] ||
            env.l1d.load_log[i].pa[PA_W-1:3] == second_dword[PA_W-1:3]) begin
          reached++;
        end
      end
      tb_info($sformatf("round %0d: %0d load requests from the head until the fault, %0d by the split load",
                        r, env.l1d.load_log.size(), reached));
      if (reached != 0) begin
        tb_error($sformatf(
                 "round %0d: %0d L1D reads by a split load whose second page faults", r, reached));
      end
      finish_round("split load after its fault", 1000);
    end
    finish_program();
  endtask

  // ===========================================================================
  // Younger loads behind a split store
  // ===========================================================================

  // Loads of the store's first half, its second half, a doubleword over both
  // and an unrelated line are released once the store has its address.
  // None may write back before the store retires, and each must then read
  // the store's bytes, which the reference model checks.
  task automatic split_loads_wait_store();
    int store_prog[6];
    int loads     [6][$];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 6; r++) begin
      vaddr_t va;
      map_pair(r);
      va = (r % 2 == 0) ? at(r, 64 * r + 61) : at(r, PageBytes - 5);
      store_prog[r] = add_op(OP_STORE, va, SIZE_D);
      loads[r].push_back(add_op(OP_LOAD, va & ~64'd7, SIZE_D, 1));
      loads[r].push_back(add_op(OP_LOAD, (va & ~64'd7) + 64'd8, SIZE_W, 1));
      loads[r].push_back(add_op(OP_LOAD, va + 64'd3, SIZE_B, 1));
      loads[r].push_back(add_op(OP_LOAD, va - 64'd1, SIZE_D, 1));
      loads[r].push_back(add_op(OP_LOAD, at(r, 'h400), SIZE_D, 1));
    end
    prewarm_both_lines();
    start();

    for (int r = 0; r < 6 && !too_many_errors(); r++) begin
      bit          store_live;
      int unsigned issued;
      env.disp.stop_at = loads[r][$] + 1;
      wait_dispatched(loads[r][$], "younger loads");
      ticks(4);
      foreach (loads[r][i]) void'(release_issue(loads[r][i], tb_cycle + 2 + longint'(i)));
      store_live = 1'b1;
      issued     = 0;
      for (int i = 0; i < 800 && store_live && !too_many_errors(); i++) begin
        issued = 0;
        foreach (loads[r][k]) if (sched_item(loads[r][k]) < 0) issued++;
        tick();
        store_live = env.rob.find_prog(store_prog[r]) >= 0;
        foreach (loads[r][k]) begin
          int idx;
          idx = env.rob.find_prog(loads[r][k]);
          if (store_live && idx >= 0 && env.rob.q[idx].wb_count != 0) begin
            tb_error($sformatf("round %0d: load %0d wrote back ahead of the older split store", r,
                               k));
            store_live = 1'b0;
          end
        end
      end
      if (issued != loads[r].size()) begin
        tb_error($sformatf("round %0d: %0d of %0d loads issued before the split store retired, case not exercised",
                           r, issued, loads[r].size()));
      end
      finish_round("loads behind a split store", 1000);
    end
    finish_program();
  endtask

  // ===========================================================================
  // Flush between the halves
  // ===========================================================================

  // The head split access is flushed 0 to 23 cycles after it reaches the
  // head, a load and a store in turn. A round counts as between the halves
  // when the second page was looked up on pipe 0 before the flush and the
  // access had not completed.
  task automatic split_flush_between_halves();
    int          split  [2*FlushDelay];
    int unsigned between[2];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 2 * FlushDelay; r++) begin
      map_pair(r);
      void'(add_op(OP_LOAD, at(r, 'h80), SIZE_D));
      split[r] = add_op((r % 2 == 0) ? OP_LOAD : OP_STORE,
                        at(r, PageBytes - 4), SIZE_D);
    end
    prewarm_both_lines();
    start();
    between = '{0, 0};

    for (int r = 0; r < 2 * FlushDelay && !too_many_errors(); r++) begin
      longint      head_cycle;
      int unsigned flushes;
      bit          second_seen;
      bit          done_before;
      int          port;
      int          delay;
      vpn_t        second;
      second               = vpn_of(pair_va(r)) + vpn_t'(1);
      port                 = (r % 2 == 0) ? 0 : LD_PIPES;
      delay                = r / 2;
      cfg.retire_stall_pct = 100;
      env.disp.stop_at     = split[r] + 1;
      wait_dispatched(split[r], "split access");
      ticks(24);
      cfg.retire_stall_pct = 0;
      wait_head(split[r], "split access");
      head_cycle = tb_cycle;
      flushes    = env.rob.flush_count[2];
      env.rob.q[0].replay_pending = 1'b1;
      env.rob.q[0].replay_cycle   = head_cycle + longint'(delay);

      second_seen = 1'b0;
      done_before = 1'b0;
      for (int i = 0; i < 100 && env.rob.flush_count[2] == flushes && !too_many_errors(); i++) begin
        if (env.last_sample.dtlb_req_valid[port] && env.last_sample.dtlb_req[port].vpn == second) begin
          second_seen = 1'b1;
        end
        if (env.rob.q.size() > 0 && env.rob.q[0].prog_idx == split[r] && env.rob.q[0].completed) begin
          done_before = 1'b1;
        end
        tick();
      end
      if (env.rob.flush_count[2] != flushes + 1) tb_error("flush of the split access not taken");
      if (second_seen && !done_before) between[r%2]++;
      finish_round("split access after a flush", 1000);
    end
    tb_info($sformatf("rounds flushed between the halves: %0d loads, %0d stores", between[0],
                      between[1]));
    if (between[0] == 0 || between[1] == 0) begin
      tb_error("no load or no store flushed between its halves, case not exercised");
    end
    finish_program();
  endtask

  // ===========================================================================
  // Random crossing mix
  // ===========================================================================

  // Crossing and aligned accesses around page ends, line ends and inside
  // lines of twelve page pairs, six of which have one faulting page until
  // the trap handler repairs it, under back-pressure and flushes. The full
  // variant stalls the write port in 90% of cycles and puts sixteen aligned
  // stores to random lines ahead of every four of these accesses, so split
  // stores can commit with fewer than two CSB entries free.
  task automatic split_random(bit csb_full);
    page_kind_e  kinds[3] = '{PAGE_UNMAPPED, PAGE_READ_ONLY, PAGE_ACCESS};
    int unsigned pairs;
    int unsigned crossing;
    int unsigned full_samples;
    cfg.set_stress();
    cfg.hang_cycles = 8000;
    if (csb_full) cfg.wr_stall_pct = 90;
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    pairs = 12;
    for (int unsigned p = 0; p < pairs; p++) begin
      if (p < 6) map_pair(p);
      else if (p < 9) map_pair(p, kinds[p-6], PAGE_OK);
      else map_pair(p, PAGE_OK, kinds[p-9]);
    end

    crossing = 0;
    for (int i = 0; i < (csb_full ? 240 : 160); i++) begin
      int unsigned where;
      int unsigned dword;
      int unsigned offset;
      int unsigned bytes;
      mem_size_e   size;
      int          prog;
      if (csb_full && i % 20 < 16) begin
        void'(add_op(OP_STORE, at(env.rng.range(0, pairs - 1), 8 * env.rng.range(0, 1023)),
                     SIZE_D));
        continue;
      end
      if (env.rng.chance(12)) begin
        env.prog.add(env.prog.random_access());
        continue;
      end
      if (env.rng.chance(2)) begin
        env.prog.add_fence(4'b0011, 4'b0011);
        continue;
      end

      // Doubleword at a page end, a line end, inside a line or at the start
      // of the second page, then a crossing or an aligned place in it
      where = env.rng.range(0, 3);
      case (where)
        0:       dword = PageBytes - 8;
        1:       dword = 64 * env.rng.range(1, 63) - 8;
        2:       dword = 64 * env.rng.range(0, 63) + 8 * env.rng.range(0, 6);
        default: dword = PageBytes + 8 * env.rng.range(0, 1);
      endcase
      size  = env.rng.chance(10) ? SIZE_B : mem_size_e'(env.rng.range(1, 3));
      bytes = tb_bytes(size);
      if (size == SIZE_B || env.rng.chance(25)) begin
        offset = bytes * env.rng.range(0, 8 / bytes - 1);
      end else begin
        offset = env.rng.range(9 - bytes, 7);
      end
      prog = add_op(env.rng.chance(csb_full ? 30 : 55) ? OP_LOAD : OP_STORE,
                    at(env.rng.range(0, pairs - 1), dword + offset), size);
      env.prog.ops[prog].gap = env.rng.range(0, 2);
      if (crosses(env.prog.ops[prog].va, size)) crossing++;
    end
    env.disp.stop_at = env.prog.ops.size();
    start();

    // Samples of STATUS with at most one CSB entry free
    full_samples = 0;
    for (int i = 0; i < 20000 && !env.finished() && !too_many_errors(); i++) begin
      xdata_t status;
      reg_read(REG_STATUS, status);
      if (status_field(status, 16) + 1 >= CSB_DEPTH) full_samples++;
      cycles(4);
    end
    run_program(300000);
    drain_and_compare();
    tb_info($sformatf("%0d crossing accesses in the program, %0d traps, %0d samples with the CSB full",
                      crossing, env.rob.traps, full_samples));
    if (env.rob.traps == 0) tb_error("no fault taken, case not exercised");
    if (csb_full && full_samples == 0) tb_error("CSB never full, case not exercised");
  endtask

endclass
