// =============================================================================
// tb_order_fix_tests.svh : head operations, split faults and atomics
// =============================================================================

class tb_order_fix_tests extends tb_review_tests;

  typedef enum int {
    FIRST_PAGE_AT_HEAD,    // crosses a page, the first page faults only at the head
    FIRST_ACCESS_AT_HEAD,  // the same with an access fault
    SECOND_PAGE,           // crosses a page, the second page faults
    SAME_PAGE_AT_HEAD      // crosses a doubleword, its one page faults only at the head
  } split_fault_e;

  localparam int unsigned FaultLimit = 3000;

  // Pages of the crossing cases, with physical pages that are not adjacent
  localparam int unsigned RegionPage = 300;
  localparam ppn_t FirstPpn = 44'h0_0def_1000;
  localparam ppn_t SecondPpn = 44'h0_0def_0400;

  vpn_t first_vpn;
  vpn_t second_vpn;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "order_split_load_first_page",
      "order_split_store_first_page",
      "order_split_load_first_access",
      "order_split_store_first_access",
      "order_split_load_second_page",
      "order_split_store_second_page",
      "order_split_load_same_page",
      "order_split_store_same_page",
      "order_split_pages",
      "order_resv_trap",
      "order_atomic_unsigned",
      "order_split_store_lr":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "order_split_load_first_page":    split_fault(0, FIRST_PAGE_AT_HEAD);
      "order_split_store_first_page":   split_fault(1, FIRST_PAGE_AT_HEAD);
      "order_split_load_first_access":  split_fault(0, FIRST_ACCESS_AT_HEAD);
      "order_split_store_first_access": split_fault(1, FIRST_ACCESS_AT_HEAD);
      "order_split_load_second_page":   split_fault(0, SECOND_PAGE);
      "order_split_store_second_page":  split_fault(1, SECOND_PAGE);
      "order_split_load_same_page":     split_fault(0, SAME_PAGE_AT_HEAD);
      "order_split_store_same_page":    split_fault(1, SAME_PAGE_AT_HEAD);
      "order_split_pages":              split_pages();
      "order_resv_trap":                resv_trap();
      "order_atomic_unsigned":          atomic_unsigned();
      "order_split_store_lr":           split_store_lr();
      default:                          tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function void map_crossing_pages();
    vaddr_t va;
    va         = env.prog.region_va(RegionPage, 0);
    first_vpn  = va[VA_W-1:PAGE_OFS_W];
    second_vpn = first_vpn + 1'b1;
    env.pt.set_page(first_vpn, FirstPpn);
    env.pt.set_page(second_vpn, SecondPpn);
  endfunction

  function void set_page_access(vpn_t vpn, ppn_t ppn, bit allowed);
    env.pt.set_page(vpn, ppn, allowed, allowed);
    env.dtlb.invalidate(vpn);
  endfunction

  // The page stays readable and writable, so the DTLB reports an access fault
  function void set_page_blocked(vpn_t vpn, ppn_t ppn);
    env.pt.set_page(vpn, ppn, 1, 1, 1);
    env.dtlb.invalidate(vpn);
  endfunction

  function bit in_page(line_addr_t line, ppn_t ppn);
    return line[LINE_ADDR_W-1:PAGE_OFS_W-LINE_OFS_W] == ppn;
  endfunction

  // A read that is not killed, or a write prefetch, of a page counts as reaching the L1D. The
  // first pass of a crossing store may prefetch the line of its first byte, which translates.
  function void check_no_access(ppn_t ppn, string what, bit first_line_allowed = 0,
                                line_addr_t first_line = '0);
    tb_sample_t s;
    s = env.last_sample;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (s.l1d_ld_tag_valid[p] && !s.l1d_ld_tag[p].kill && s.l1d_ld_tag[p].ptag == ppn) begin
        tb_error($sformatf("%s: pipe %0d read page %h of the L1D", what, p, ppn));
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (first_line_allowed && s.l1d_pf_line[p] == first_line) continue;
      if (s.l1d_pf_valid[p] && in_page(s.l1d_pf_line[p], ppn)) begin
        tb_error($sformatf("%s: store pipe %0d prefetched line %h", what, p, s.l1d_pf_line[p]));
      end
    end
  endfunction

  // A translation of the page on a port of the access's own pipes
  function bit translated_now(vpn_t vpn, bit store);
    tb_sample_t s;
    s = env.last_sample;
    for (int p = 0; p < TLB_PORTS; p++) begin
      if ((p >= LD_PIPES) != store) continue;
      if (s.dtlb_req_valid[p] && s.dtlb_req[p].vpn == vpn && s.dtlb_rsp[p].hit) return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Faults of crossing accesses
  // ===========================================================================

  // Each round runs one crossing access behind an older load and checks that
  // it traps with the cause and tval of the reference model before any part
  // of it reaches the L1D. The trap handler repairs the page, and the access
  // is then run again and checked by value.
  task automatic split_fault(bit store, split_fault_e kind);
    int          access_prog[3];
    vaddr_t      page_start;
    mem_size_e   sizes      [3] = '{SIZE_D, SIZE_W, SIZE_H};
    int unsigned back       [3] = '{4, 2, 1};
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    map_crossing_pages();
    page_start = env.prog.region_va(RegionPage, 0);

    for (int r = 0; r < 3; r++) begin
      vaddr_t va;
      if (kind == SAME_PAGE_AT_HEAD) va = page_start + vaddr_t'(64 * r + 8) - vaddr_t'(back[r]);
      else va = page_start + vaddr_t'(1 << PAGE_OFS_W) - vaddr_t'(back[r]);
      void'(add_load(env.prog.page_va(0) + vaddr_t'(r * 64)));
      if (store) begin
        access_prog[r] = add_store(va, 64'h8182_8384_8586_8788 + 64'(r), 0, sizes[r]);
      end else begin
        access_prog[r] = add_load(va, 0, sizes[r]);
      end
      void'(add_load(va - vaddr_t'(back[r]), 0, SIZE_D));
    end
    start();

    for (int r = 0; r < 3 && !too_many_errors(); r++) begin
      int unsigned traps;
      string       what;
      what =
          $sformatf("%s of %0d bytes, round %0d", store ? "store" : "load", tb_bytes(sizes[r]), r);
      set_page_access(first_vpn, FirstPpn, 1);
      set_page_access(second_vpn, SecondPpn, kind != SECOND_PAGE);
      traps = env.rob.traps;

      // The access translates its first page while an older load holds the head
      if (kind != SECOND_PAGE) begin
        cfg.retire_stall_pct = 100;
        env.disp.stop_at     = access_prog[r] + 1;
        wait_dispatched(access_prog[r], what);
        for (int i = 0; i < 400 && !translated_now(first_vpn, store); i++) tick();
        if (!translated_now(first_vpn, store)) begin
          tb_error($sformatf("%s: first page never translated", what));
        end
        ticks(6);
        if (kind == FIRST_ACCESS_AT_HEAD) set_page_blocked(first_vpn, FirstPpn);
        else set_page_access(first_vpn, FirstPpn, 0);
        cfg.retire_stall_pct = 0;
      end

      // Nothing reaches the L1D until the trap, and the younger load of the
      // same page is dispatched only after it
      env.disp.stop_at = access_prog[r] + 1;
      for (int i = 0; i < FaultLimit && env.rob.traps == traps && !too_many_errors(); i++) begin
        tick();
        check_no_access(FirstPpn, what, store && (kind == SECOND_PAGE),
                        {FirstPpn, {(PAGE_OFS_W - LINE_OFS_W) {1'b1}}});
        check_no_access(SecondPpn, what);
      end
      if (env.rob.traps != traps + 1) begin
        tb_error($sformatf("%s: %0d traps, one expected", what, env.rob.traps - traps));
      end
      env.disp.stop_at = access_prog[r] + 2;
      finish_round(what, FaultLimit);
    end
    finish_program();
  endtask

  // ===========================================================================
  // Crossing accesses without faults
  // ===========================================================================

  // Loads and stores over the page boundary, the line boundary and inside a
  // line, with plain accesses to the same bytes around them
  task automatic split_pages();
    vaddr_t    page_start;
    mem_size_e sizes[3] = '{SIZE_D, SIZE_W, SIZE_H};
    cfg.tlb_evict_permille = 5;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    map_crossing_pages();
    page_start = env.prog.region_va(RegionPage, 0);
    for (int round = 0; round < 40; round++) begin
      vaddr_t      va;
      vaddr_t      back;
      int unsigned place;
      mem_size_e   size;
      size  = sizes[env.rng.range(0, 2)];
      back  = vaddr_t'(env.rng.range(1, tb_bytes(size) - 1));
      place = env.rng.range(0, 2);
      case (place)
        0:       va = page_start + vaddr_t'(1 << PAGE_OFS_W) - back;
        1:       va = page_start + vaddr_t'(64 * env.rng.range(1, 60)) - back;
        default: va = page_start + vaddr_t'(64 * env.rng.range(1, 60) + 8) - back;
      endcase
      env.prog.add_store(va & ~vaddr_t'(7), SIZE_D, env.rng.next());
      env.prog.add_store(va, size, env.rng.next());
      env.prog.add_load(va, size, env.rng.chance_permille(500));
      env.prog.add_load((va & ~vaddr_t'(7)) + 64'd8, SIZE_D);
      env.prog.add_load(va - 64'd1, sizes[env.rng.range(0, 2)]);
      env.prog.gen_random(4, 1, 1, cfg.gap_max);
    end
    env.disp.stop_at = env.prog.ops.size();
    start();
    run_program(200000);
    drain_and_compare();
  endtask

  // ===========================================================================
  // Reservation
  // ===========================================================================

  // A trap between LR and SC clears the reservation, so the SC fails with no
  // request on the atomic channel. The same pair without a trap succeeds.
  task automatic resv_trap();
    vaddr_t         base;
    int             sc_prog    [4];
    bit             expect_fail[4] = '{1, 0, 1, 0};
    tb_review_watch watches_sc [4];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    env.prog.map_fault_pages(env.pt);
    base = env.prog.page_va(1) + 64'h180;
    for (int r = 0; r < 4; r++) begin
      env.prog.add_lr(base + vaddr_t'(r * 64), SIZE_D);
      case (r)
        0: env.prog.add_load(env.prog.page_va(40), SIZE_D);
        2: env.prog.add_store(env.prog.page_va(41) + vaddr_t'(8), SIZE_D, 64'h77);
        default: env.prog.add_load(env.prog.page_va(0), SIZE_D);
      endcase
      env.prog.add_sc(base + vaddr_t'(r * 64), SIZE_D, 64'h1000 + 64'(r));
      sc_prog[r] = env.prog.ops.size() - 1;
    end
    start();

    for (int r = 0; r < 4 && !too_many_errors(); r++) begin
      string what;
      what             = $sformatf("SC of round %0d", r);
      env.disp.stop_at = sc_prog[r] + 1;
      watches_sc[r]    = watch(sc_prog[r], 0);
      for (int i = 0; i < FaultLimit && !watches_sc[r].retired && !too_many_errors(); i++) begin
        tb_sample_t s;
        tick();
        s = env.last_sample;
        if (expect_fail[r] && s.l1d_amo_valid && s.l1d_amo.kind == ATOM_SC) begin
          tb_error($sformatf("%s was sent to the L1D after a trap", what));
        end
      end
      if (!retired_ok(watches_sc[r], what)) continue;
      if (watches_sc[r].value != xdata_t'(expect_fail[r])) begin
        tb_error($sformatf(
                 "%s returned %0d, expected %0d", what, watches_sc[r].value, expect_fail[r]));
      end
    end
    tb_info($sformatf("%0d traps", env.rob.traps));
    if (env.rob.traps != 2) tb_error($sformatf("%0d traps, two expected", env.rob.traps));
    finish_program();
  endtask

  // ===========================================================================
  // Atomic results
  // ===========================================================================

  // The zero-extend bit of a slot is meaningful for loads only, so an LR or
  // AMO of a word with it set still returns the sign-extended word
  task automatic atomic_unsigned();
    vaddr_t base;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    base = env.prog.page_va(1);
    for (int f = 0; f <= 8; f++) begin
      env.prog.add_store(base + 64'h100, SIZE_D, 64'h8123_4567_8000_0005 + 64'(f));
      env.prog.add_amo(amo_op_e'(f), base + 64'h100, SIZE_W, 64'hffff_ffff_9000_0007);
      env.prog.ops[$].is_unsigned = 1'b1;
      env.prog.add_lr(base + 64'h104, SIZE_W);
      env.prog.ops[$].is_unsigned = 1'b1;
      env.prog.add_sc(base + 64'h104, SIZE_W, 64'h8000_0000 + 64'(f));
      env.prog.ops[$].is_unsigned = 1'b1;
      env.prog.add_load(base + 64'h100, SIZE_W, 1);
    end
    start();
    finish_program();
  endtask

  // ===========================================================================
  // Crossing store behind a younger LR
  // ===========================================================================

  // A crossing SD runs at the ROB head while a younger LR is the LQ head, at
  // byte 4, at byte 0 and not yet issued, with an LBU of the SD's last byte
  // behind them. In RVWMO the LBU reads early and the SD's second half must
  // replay it, and in RVTSO the LR holds it back. The last round faults the
  // SD's first part at the head, where tval must be the SD's own address.
  task automatic split_store_lr();
    vaddr_t       lr_offset  [3] = '{64'h304, 64'h300, 64'h304};
    int           store_prog [4];
    int           lr_prog    [3];
    int           byte_prog  [4];
    logic   [7:0] old_byte   [3];
    logic   [7:0] new_byte   [3];
    vaddr_t       page_start;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    map_crossing_pages();
    page_start = env.prog.region_va(RegionPage, 0);

    // SD, LR.W and LBU in one dispatch group, the SD address held
    for (int r = 0; r < 3; r++) begin
      vaddr_t base;
      base          = env.prog.page_va(1) + vaddr_t'(r * 'h400);
      old_byte[r]   = tb_init_byte(pa_of(base + 64'h10c));
      new_byte[r]   = ~old_byte[r];
      store_prog[r] = add_store(base + 64'h105, {new_byte[r], 56'h16_1514_1312_1110}, 1);
      env.prog.add_lr(base + lr_offset[r], SIZE_W);
      if (r == 2) env.prog.ops[$].issue_delay = Held;
      lr_prog[r] = env.prog.ops.size() - 1;
      env.prog.add_load(base + 64'h10c, SIZE_B, 1);
      byte_prog[r] = env.prog.ops.size() - 1;
    end

    // An older store holds the head while the SD's first pass translates
    void'(add_store(env.prog.page_va(0) + 64'h40, 64'h5a5a_5a5a));
    store_prog[3] = add_store(page_start + 64'h105, 64'h2726_2524_2322_2120);
    env.prog.add_lr(env.prog.page_va(0) + 64'h304, SIZE_W);
    env.prog.add_load(page_start + 64'h10c, SIZE_B, 1);
    byte_prog[3] = env.prog.ops.size() - 1;
    start();
    reg_write(REG_CTRL, 64'd2);

    for (int r = 0; r < 3 && !too_many_errors(); r++) begin
      tb_review_watch lr;
      tb_review_watch load;
      rob_id_t        load_id;
      longint         store_issue;
      string          what;
      what = $sformatf("round %0d, LR at byte %0d", r, lr_offset[r] % 8);
      if (r == 2) what = {what, ", not issued"};
      lr = watch(lr_prog[r], 0);
      load = watch(byte_prog[r], 0);
      env.disp.stop_at = byte_prog[r] + 1;
      wait_dispatched(byte_prog[r], what);
      load_id = rob_id_of(byte_prog[r]);

      // Early read of the old byte
      if (mem_model == MM_RVWMO) begin
        for (int i = 0; i < 100 && !load.written; i++) tick();
        if (load.instances == 0 || load.first_got != xdata_t'(old_byte[r])) begin
          tb_error($sformatf(
                   "%s: LBU first wrote back %h, not the old byte %h, case not exercised",
                   what,
                   load.first_got,
                   old_byte[r]
                   ));
        end
      end else begin
        ticks(8);
      end

      // Store address, halves at the head
      store_issue = tb_cycle + 2;
      void'(release_issue(store_prog[r], store_issue));
      for (int i = 0; i < 400 && env.rob.find_prog(store_prog[r]) >= 0; i++) tick();
      if (env.rob.find_prog(store_prog[r]) >= 0) tb_error($sformatf("%s: SD never retired", what));
      if (r == 2) void'(release_issue(lr_prog[r], tb_cycle + 2));
      finish_round(what, 2000);

      // Outcome
      if (mem_model == MM_RVWMO && replays_for(load_id, store_issue) == 0) begin
        tb_error($sformatf("%s: no replay request for the LBU (rob %0d)", what, load_id));
      end
      if (mem_model == MM_RVTSO && load.first_wb_cycle <= lr.first_wb_cycle) begin
        tb_error($sformatf(
                 "%s: LBU wrote back in cycle %0d, not after the LR (cycle %0d)",
                 what,
                 load.first_wb_cycle,
                 lr.first_wb_cycle
                 ));
      end
      if (retired_ok(load, "LBU") && load.value != xdata_t'(new_byte[r])) begin
        tb_error($sformatf(
                 "%s: LBU retired %h, expected the SD's byte %h", what, load.value, new_byte[r]));
      end
    end

    // First part faults at the head
    if (!too_many_errors()) begin
      string       what;
      int unsigned traps;
      what                 = "round 3, SD faults at the head";
      traps                = env.rob.traps;
      cfg.retire_stall_pct = 100;
      env.disp.stop_at     = byte_prog[3] + 1;
      wait_dispatched(store_prog[3], what);
      for (int i = 0; i < 400 && !translated_now(first_vpn, 1); i++) tick();
      if (!translated_now(first_vpn, 1)) begin
        tb_error($sformatf("%s: first page never translated", what));
      end
      ticks(6);
      set_page_access(first_vpn, FirstPpn, 0);
      cfg.retire_stall_pct = 0;
      for (int i = 0; i < FaultLimit && env.rob.traps == traps && !too_many_errors(); i++) tick();
      if (env.rob.traps != traps + 1) begin
        tb_error($sformatf("%s: %0d traps, one expected", what, env.rob.traps - traps));
      end
      finish_round(what, FaultLimit);
    end
    finish_program();
  endtask

endclass
