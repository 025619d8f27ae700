// =============================================================================
// tb_csb_tests.svh : committed store buffer drain tests
// =============================================================================

class tb_csb_tests extends tb_review_tests;

  localparam int unsigned StreamStores    = 11500;
  localparam int unsigned VisibilityBound = 80;

  // The testbench sees the retirement of a store, not its CSB allocation, so
  // the visibility bound is checked from retirement with these extra cycles
  // allowed for the move from the SQ.
  localparam int unsigned CommitSlack     = 4;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "csb_stream_one_write",
      "csb_stream_miss_wmo",
      "csb_hot_line",
      "csb_hot_lines",
      "csb_hot_line_stall",
      "csb_write_hole",
      "csb_two_entries",
      "csb_select_merge",
      "csb_load_partial",
      "csb_reuse_waiter",
      "csb_head_ops",
      "csb_full",
      "csb_reset_drain",
      "csb_random_wmo":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "csb_stream_one_write": csb_stream_one_write();
      "csb_stream_miss_wmo":  csb_stream_miss_wmo();
      "csb_hot_line":         hot_lines(1, 4, 0, 1);
      "csb_hot_lines":        hot_lines(3, 1, 0, 0);
      "csb_hot_line_stall":   hot_lines(1, 4, 25, 0);
      "csb_write_hole":       csb_write_hole();
      "csb_two_entries":      csb_two_entries();
      "csb_select_merge":     csb_select_merge();
      "csb_load_partial":     csb_load_partial();
      "csb_reuse_waiter":     csb_reuse_waiter();
      "csb_head_ops":         csb_head_ops();
      "csb_full":             csb_full();
      "csb_reset_drain":      csb_reset_drain();
      "csb_random_wmo":       csb_random_wmo();
      default:                tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // The RVWMO build gets the L1D write contract of its memory model
  function void wmo_contract();
    cfg.wr_any_order = mem_model == MM_RVWMO;
  endfunction

  function int unsigned writes_of(vaddr_t va);
    line_addr_t line;
    line = env.line_of(va);
    return env.l1d.line_writes.exists(line) ? env.l1d.line_writes[line] : 0;
  endfunction

  function bit write_held(vaddr_t va);
    line_addr_t line;
    line = env.line_of(va);
    foreach (env.l1d.writes[i]) if (env.l1d.writes[i].line == line) return 1;
    return 0;
  endfunction

  task automatic wait_writes(vaddr_t va, int unsigned count, string what, int unsigned limit = 400);
    for (int unsigned i = 0; i < limit && !too_many_errors(); i++) begin
      if (writes_of(va) >= count) return;
      tick();
    end
    tb_error($sformatf("%s: the L1D never took %0d writes of the line", what, count));
  endtask

  function int unsigned csb_in_use(xdata_t status);
    return int'(status[23:16]);
  endfunction

  function void print_writes_per_line(output int unsigned worst);
    $display("%s", env.l1d.writes_per_line(worst));
  endfunction

  // Sequential 8-byte stores over whole lines
  function void add_stream(int unsigned first_page);
    env.prog.map_region(env.pt, first_page, 24);
    for (int unsigned i = 0; i < StreamStores; i++) begin
      env.prog.add_store(env.prog.region_va(first_page, i * 8), SIZE_D, env.rng.next());
    end
  endfunction

  task automatic measure_stream(string label);
    real loads;
    real stores;
    env.disp.stop_at = env.prog.ops.size();
    start();
    cycles(500);
    measure(5000, loads, stores);
    $display("%s: %.3f stores retired a cycle over 5000 cycles (%s)", label, stores, build_name());
    if (stores < 1.8) tb_error($sformatf("%s missed: 1.8 stores a cycle", label));
    run_program(60000);
    drain_and_compare();
  endtask

  // ===========================================================================
  // Coalescing of a store stream
  // ===========================================================================

  // Every full line of an 8-byte stream is written once, with target 2 kept
  task automatic csb_stream_one_write();
    int unsigned worst;
    int unsigned lines;
    cfg.set_ideal();
    build_env();
    add_stream(100);
    measure_stream("target 2");
    print_writes_per_line(worst);
    lines = 0;
    foreach (env.l1d.line_mask[line]) if (env.l1d.line_mask[line] == '1) lines++;
    if (lines != StreamStores / 8) begin
      tb_error($sformatf("%0d full lines written, %0d expected", lines, StreamStores / 8));
    end
    if (worst != 1) tb_error("a full line of the stream was sent in more than one write");
  endtask

  // The stream of dr11_store_miss under the L1D write contract of each build
  task automatic csb_stream_miss_wmo();
    int unsigned worst;
    cfg.set_ideal();
    cfg.l1d_prewarm = 0;
    cfg.line_fetch  = 12;
    cfg.mshr_count  = 8;
    wmo_contract();
    build_env();
    add_stream(100);
    measure_stream("write-miss stream");
    print_writes_per_line(worst);
    tb_info($sformatf(
            "%0d writes that missed, %0d done responses ahead of an older write",
            env.l1d.write_misses,
            env.l1d.late_dones
            ));
  endtask

  // ===========================================================================
  // Drain order
  // ===========================================================================

  // Counters stored every few cycles beside a store stream, a counter store
  // after each group of spacing stream stores. RVWMO sends the stream lines
  // past the open counter entries, RVTSO never passes an entry. The bound is
  // measured from retirement, so the RVTSO build checks it only where its CSB
  // keeps up and stores do not wait in the SQ.
  task automatic hot_lines(int unsigned counters, int unsigned spacing, int unsigned stall_pct,
                           bit tso_bound);
    vaddr_t      hot        [$];
    int unsigned hot_passes;
    int unsigned next;
    cfg.set_ideal();
    cfg.wr_stall_pct = stall_pct;
    build_env();
    env.prog.map_region(env.pt, 100, 8);
    env.prog.map_region(env.pt, 120, 1);
    for (int unsigned c = 0; c < counters; c++) begin
      hot.push_back(env.prog.region_va(120, 'h240 + c * 'h80));
    end
    next = 0;
    for (int unsigned i = 0; i < 3000; i++) begin
      env.prog.add_store(env.prog.region_va(100, i * 8), SIZE_D, env.rng.next());
      if (i % spacing == spacing - 1) begin
        env.prog.add_store(hot[next], SIZE_D, 64'(i));
        next = (next + 1) % counters;
      end
    end
    env.disp.stop_at = env.prog.ops.size();
    start();
    run_program(40000);
    drain_and_compare();

    hot_passes = 0;
    foreach (hot[c]) begin
      line_addr_t line;
      line = env.line_of(hot[c]);
      if (env.l1d.passed.exists(line)) hot_passes += env.l1d.passed[line];
    end
    $display("drain order: %0d writes passed an older store, %0d of them a counter line (%s)",
             env.l1d.passes, hot_passes, build_name());
    $display("visibility: at most %0d cycles from retirement to the L1D write less stalls (%s)",
             env.l1d.worst_visibility, build_name());
    if (mem_model == MM_RVWMO && hot_passes == 0) begin
      tb_error("RVWMO: no stream line was sent ahead of an older counter entry");
    end
    if (mem_model == MM_RVTSO && env.l1d.passes != 0) begin
      tb_error($sformatf("RVTSO: %0d writes sent out of allocation order", env.l1d.passes));
    end
    if ((mem_model == MM_RVWMO || tso_bound) &&
        env.l1d.worst_visibility > longint'(VisibilityBound) + longint'(CommitSlack)) begin
      tb_error($sformatf(
               "a store reached the L1D %0d cycles after retirement, bound %0d plus %0d",
               env.l1d.worst_visibility,
               VisibilityBound,
               CommitSlack
               ));
    end
  endtask

  // A write miss held in the L1D while the writes of more lines than the CSB
  // holds are performed past it. The RVTSO build runs the same program under
  // its in-order contract.
  task automatic csb_write_hole();
    vaddr_t      hole;
    int unsigned done_before;
    int unsigned passed_hole;
    directed_cfg();
    wmo_contract();
    cfg.line_fetch  = 150;
    cfg.hang_cycles = 4000;
    build_env();
    env.prog.map_region(env.pt, 100, 2);
    hole = env.prog.region_va(100, 0);
    void'(add_store(hole + 64'h8, 64'h0123_4567_89ab_cdef));
    for (int unsigned k = 1; k <= 40; k++) begin
      void'(add_store(env.prog.region_va(100, k * 64 + (k % 8) * 8), 64'h5a00 + 64'(k)));
    end
    for (int unsigned k = 1; k <= 40; k += 3) begin
      void'(add_load(env.prog.region_va(100, k * 64 + (k % 8) * 8)));
    end
    start();
    make_absent(hole);
    env.disp.stop_at = env.prog.ops.size();

    for (int i = 0; i < 400 && !write_held(hole) && !too_many_errors(); i++) tick();
    if (!write_held(hole)) begin
      tb_error("the write of the missing line never reached the L1D");
      return;
    end
    done_before = env.l1d.writes_done;
    for (int i = 0; i < 400 && write_held(hole) && !too_many_errors(); i++) tick();
    passed_hole = env.l1d.writes_done - done_before - 1;
    tb_info($sformatf(
            "%0d writes performed while the write miss was held, %0d done out of order",
            passed_hole,
            env.l1d.late_dones
            ));
    if (mem_model == MM_RVWMO && passed_hole < CSB_DEPTH) begin
      tb_error($sformatf(
               "RVWMO: only %0d writes performed past a held write miss, %0d expected",
               passed_hole,
               CSB_DEPTH
               ));
    end
    finish_program();
  endtask

  // ===========================================================================
  // Design review cases
  // ===========================================================================

  // CSB-1: a doubleword store sent in one entry, a word store to the same
  // line sent in a second entry, and a younger load of the doubleword issued
  // at each cycle around the two writes
  task automatic csb_two_entries();
    int     first       [$];
    int     second      [$];
    int     load        [$];
    vaddr_t va          [$];
    int     offset      [$];
    bit     after_second[$];
    directed_cfg();
    wmo_contract();
    cfg.wr_min = 6;
    cfg.wr_max = 6;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 24; r++) begin
      vaddr_t x;
      x = env.prog.page_va(1) + vaddr_t'(r * 64 + 16);
      va.push_back(x);
      offset.push_back(r % 12);
      after_second.push_back(r >= 12);
      first.push_back(add_store(x, 64'h1111_2222_3333_0000 + 64'(r)));
      second.push_back(add_store(x, 64'h0000_0000_4444_0000 + 64'(r), 0, SIZE_W));
      load.push_back(add_load(x, 1));
    end
    start();

    foreach (va[r]) begin
      tb_review_watch w;
      if (too_many_errors()) return;
      w                = watch(load[r], 0);
      env.disp.stop_at = first[r] + 1;
      wait_writes(va[r], 1, "first entry");
      env.disp.stop_at = load[r] + 1;
      if (after_second[r]) wait_writes(va[r], 2, "second entry");
      else wait_dispatched(load[r], "load");
      void'(release_issue(load[r], tb_cycle + 1 + longint'(offset[r])));
      finish_round("two entries of one line", 600);
      void'(retired_ok(w, "load over two entries"));
      if (writes_of(va[r]) != 2) begin
        tb_error($sformatf("round %0d: the second store did not get an entry of its own", r));
      end
    end
    finish_program();
  endtask

  // CSB-3: a second store to a line committed at each cycle around the
  // selection of the line's entry, with the write port ready and then
  // stalling at random. Its bytes must reach memory.
  task automatic csb_select_merge();
    int          first  [$];
    int          second [$];
    vaddr_t      va     [$];
    bit          stall  [$];
    int unsigned merged;
    int unsigned split;
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < 48; r++) begin
      vaddr_t x;
      x = env.prog.page_va(1) + vaddr_t'(r * 64);
      va.push_back(x);
      stall.push_back(r >= 24);
      first.push_back(add_store(x, 64'h7100_0000 + 64'(r)));

      // Every other round puts a store to another line in between, which
      // makes the entry ready at once in the RVTSO build
      if (r % 2 == 1) void'(add_store(env.prog.page_va(2) + vaddr_t'(r * 64), 64'h7300 + 64'(r)));
      void'(add_store(x + 64'h8, 64'h7200_0000 + 64'(r)));
      env.prog.ops[$].hold = (r % 24) / 2;

      // Every fourth round commits a third store with the second, as the
      // second insert of the same cycle, over four of the second's bytes
      if (r % 4 == 3) void'(add_store(x + 64'hc, 64'h7400_0000 + 64'(r), 0, SIZE_W));
      second.push_back(env.prog.ops.size() - 1);
    end
    start();

    merged = 0;
    split  = 0;
    foreach (va[r]) begin
      if (too_many_errors()) return;
      cfg.wr_stall_pct = stall[r] ? 50 : 0;
      env.disp.stop_at = second[r] + 1;
      finish_round("store at the selection of its line", 600);
      for (int i = 0; i < 200 && env.ref_model.unwritten.exists(env.line_of(va[r])); i++) tick();
      if (writes_of(va[r]) == 1) merged++;
      else split++;
    end
    cfg.wr_stall_pct = 0;
    finish_program();
    tb_info($sformatf("%0d second stores merged, %0d written in their own entry", merged, split));
    if (merged == 0 || split == 0) begin
      tb_error("the second store never merged or never missed the entry, selection not reached");
    end
  endtask

  // ===========================================================================
  // Hold-back ends
  // ===========================================================================

  // A load partly covered by an entry that keeps taking stores every three
  // cycles. The load's wait must send the entry well before the 64-cycle limit.
  task automatic csb_load_partial();
    int     load[$];
    vaddr_t va  [$];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 4; r++) begin
      vaddr_t x;
      x = env.prog.page_va(1) + vaddr_t'(r * 128);
      va.push_back(x);
      void'(add_store(x + 64'h4, 64'h0000_0000_c0de_0000 + 64'(r), 0, SIZE_W));
      for (int i = 0; i < 24; i++) begin
        void'(add_store(x + 64'h20, 64'hd000 + 64'(i)));
        env.prog.ops[$].issue_delay = 3 * (i + 1);
      end
      load.push_back(add_load(x));
      env.prog.ops[$].issue_delay = 10;
    end
    start();

    foreach (va[r]) begin
      tb_review_watch w;
      longint         waited;
      if (too_many_errors()) return;
      w                = watch(load[r], 0);
      env.disp.stop_at = load[r] + 1;
      finish_round("load over a coalescing entry", 600);
      if (!retired_ok(w, "load over a coalescing entry")) continue;
      waited = w.first_wb_cycle - w.first_issue;
      tb_info($sformatf("load over a coalescing entry wrote back %0d cycles after issue", waited));
      if (waited <= 4) begin
        tb_error("load over a coalescing entry did not wait, case not exercised");
      end else if (waited > 30) begin
        tb_error($sformatf(
                 "load waited %0d cycles on a coalescing entry, which was not sent early", waited));
      end
    end
    finish_program();
  endtask

  // CSB-5: the only free entry is freed while a load that it partly covers
  // reads the L1D, and a committed store waits for that entry, so the store
  // takes it in its first free cycle. The load's L1 is placed at each cycle
  // from three before the done response to two after it. A load whose L1 is
  // in or before the done cycle sees the entry and waits, and a later one
  // hits in the L1D.
  task automatic csb_reuse_waiter();
    localparam int unsigned DoneLatency = 40;
    localparam int unsigned Fillers     = CSB_DEPTH - 1;
    int          load   [$];
    int          waiter [$];
    vaddr_t      va     [$];
    vaddr_t      next_va[$];
    int          offset [$];
    int unsigned reused;
    directed_cfg();
    cfg.hang_cycles = 4000;
    build_env();
    env.prog.map_region(env.pt, 100, 4);
    for (int r = 0; r < 12; r++) begin
      vaddr_t x;
      x = env.prog.region_va(100, r * 64);
      va.push_back(x);
      offset.push_back((r % 6) - 3);
      void'(add_store(x + 64'h4, 64'h0000_0000_5eed_0000 + 64'(r), 0, SIZE_W));
      for (int unsigned k = 0; k < Fillers; k++) begin
        void'(add_store(env.prog.region_va(101 + r % 2, (r * Fillers + k) % 64 * 64 + 8),
                        64'hf111_0000 + 64'(r * 100 + k)));
      end
      next_va.push_back(env.prog.region_va(103, r * 64 + 16));
      waiter.push_back(add_store(next_va[r], 64'h0000_0000_0a11_0000 + 64'(r)));
      load.push_back(add_load(x, 1));
    end
    start();

    reused = 0;
    foreach (va[r]) begin
      tb_review_watch w;
      longint         done_cycle;
      longint         load_l1;
      longint         waited;
      csb_idx_t       entry;
      int             write;
      string          what;
      if (too_many_errors()) return;
      what = $sformatf("round %0d, load L1 %0d cycles from the done", r, offset[r]);
      w    = watch(load[r], 0);

      // The partial store's entry is sent with a long done latency, and the
      // write channel then stalls so that every other entry stays in use
      cfg.wr_min       = DoneLatency;
      cfg.wr_max       = DoneLatency;
      env.disp.stop_at = waiter[r] - Fillers;
      for (int i = 0; i < 400 && !write_held(va[r]) && !too_many_errors(); i++) tick();
      if (!write_held(va[r])) begin
        tb_error($sformatf("%s: the partial store was never sent", what));
        return;
      end
      cfg.wr_stall_pct = 100;
      cfg.wr_min       = 1;
      cfg.wr_max       = 1;
      write            = -1;
      foreach (env.l1d.writes[i]) if (env.l1d.writes[i].line == env.line_of(va[r])) write = i;
      done_cycle = env.l1d.writes[write].ready;
      entry      = env.l1d.writes[write].id;
      load_l1    = done_cycle + longint'(offset[r]);

      // Fillers take the other entries, and the waiting store retires
      env.disp.stop_at = load[r] + 1;
      wait_dispatched(load[r], what);
      for (int i = 0; i < 100 && env.rob.find_prog(waiter[r]) >= 0 && !too_many_errors(); i++) begin
        tick();
      end
      if (env.rob.find_prog(waiter[r]) >= 0 || tb_cycle + 3 > load_l1) begin
        tb_error($sformatf("%s: the CSB was not full before the done response", what));
      end
      void'(release_issue(load[r], load_l1 - 1));
      tick_until(done_cycle + 12);
      cfg.wr_stall_pct = 0;

      // The waiting store gets the freed entry
      for (int i = 0; i < 400 && !too_many_errors(); i++) begin
        tb_sample_t s;
        tick();
        s = env.last_sample;
        if (s.l1d_wr_valid && s.l1d_wr.line == env.line_of(next_va[r])) begin
          if (s.l1d_wr.id == entry) reused++;
          break;
        end
      end
      finish_round(what, 2000);
      if (!retired_ok(w, what)) continue;
      waited = w.first_wb_cycle - w.first_issue;
      if (w.first_issue != load_l1 - 1) begin
        tb_error($sformatf(
                 "%s: the load issued in cycle %0d, not %0d", what, w.first_issue, load_l1 - 1));
      end else if (offset[r] <= 0 && waited <= 4) begin
        tb_error($sformatf("%s: the load did not wait for the entry", what));
      end else if (offset[r] > 0 && waited > 4) begin
        tb_error($sformatf("%s: the load waited %0d cycles after its entry was freed",
                           what, waited));
      end
    end
    tb_info($sformatf("%0d of %0d waiting stores took the freed entry", reused, va.size()));
    if (reused != va.size()) tb_error("a waiting store did not take the freed entry");
    finish_program();
  endtask

  // A FENCE with W in its predecessor set, LR, SC and AMO reaching the ROB
  // head right behind stores whose entries are still taking merges
  task automatic csb_head_ops();
    int    head[$];
    string what[$];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < 16; r++) begin
      vaddr_t x;
      vaddr_t y;
      x = env.prog.page_va(1) + vaddr_t'(r * 128);
      y = x + 64'h40;
      if (r % 4 == 2) env.prog.add_lr(x + 64'h10, SIZE_D);
      void'(add_store(x, 64'h0e00 + 64'(r)));
      void'(add_store(y + 64'h8, 64'h0f00 + 64'(r)));
      void'(add_store(x + 64'h8, 64'h0d00 + 64'(r), 0, SIZE_W));
      case (r % 4)
        0: begin
          env.prog.add_fence(4'b0001, 4'b0010);
          what.push_back("FENCE W,R");
        end
        1: begin
          env.prog.add_lr(x, SIZE_D);
          what.push_back("LR");
        end
        2: begin
          env.prog.add_sc(x + 64'h10, SIZE_D, 64'h5c00 + 64'(r));
          what.push_back("SC");
        end
        default: begin
          env.prog.add_amo(AMO_ADD, y + 64'h8, SIZE_D, 64'h1);
          what.push_back("AMO");
        end
      endcase
      head.push_back(env.prog.ops.size() - 1);
      void'(add_load(x + 64'h8));
    end
    start();

    foreach (head[r]) begin
      if (too_many_errors()) return;
      env.disp.stop_at = head[r] + 2;
      finish_round($sformatf("%s behind coalescing entries", what[r]), 400);
    end
    finish_program();
  endtask

  // Every CSB entry in use and still taking stores, first with the write port
  // stalled, then with every line missing in the L1D
  task automatic csb_full();
    xdata_t      status;
    int unsigned most;
    int          phase_end[2];
    directed_cfg();
    wmo_contract();
    cfg.mshr_count    = 2;
    cfg.line_fetch    = 40;
    cfg.wr_hold_depth = 4;
    cfg.hang_cycles   = 6000;
    build_env();
    env.prog.map_region(env.pt, 100, 2);
    for (int phase = 0; phase < 2; phase++) begin
      for (int k = 0; k < 4; k++) begin
        for (int unsigned line = 0; line < 24; line++) begin
          vaddr_t va;
          va = env.prog.region_va(100 + phase, line * 64 + k * 8);
          void'(add_store(va, 64'hf000_0000 + 64'(phase * 1000 + line * 8 + k)));
        end
      end
      phase_end[phase] = env.prog.ops.size();
    end
    start();

    foreach (phase_end[phase]) begin
      if (too_many_errors()) return;
      if (phase == 0) begin
        cfg.wr_stall_pct = 100;
      end else begin
        for (int unsigned line = 0; line < 24; line++) begin
          make_absent(env.prog.region_va(101, line * 64));
        end
      end
      env.disp.stop_at = phase_end[phase];
      most = 0;
      for (int i = 0; i < 40; i++) begin
        reg_read(REG_STATUS, status);
        if (csb_in_use(status) > most) most = csb_in_use(status);
        if (phase == 0 && i == 30) cfg.wr_stall_pct = 0;
      end
      cfg.wr_stall_pct = 0;
      tb_info($sformatf("phase %0d: at most %0d CSB entries in use", phase, most));
      if (most != CSB_DEPTH) tb_error($sformatf("phase %0d: the CSB never filled", phase));
      finish_round("full CSB", 4000);
    end
    finish_program();
  endtask

  // Reset while entries are coalescing and writes are held in the L1D, with a
  // dispatch and a register read in the first cycle after it
  task automatic csb_reset_drain();
    int unsigned responses;
    int unsigned held;
    cfg.set_ideal();
    wmo_contract();
    cfg.wr_min      = 8;
    cfg.wr_max      = 12;
    cfg.hang_cycles = 6000;
    build_env();
    env.prog.map_region(env.pt, 100, 8);
    env.prog.map_region(env.pt, 120, 1);
    for (int unsigned i = 0; i < 2400; i++) begin
      env.prog.add_store(env.prog.region_va(100, i * 8), SIZE_D, env.rng.next());
      if (i % 4 == 3) env.prog.add_store(env.prog.region_va(120, 'h80), SIZE_D, 64'(i));
      if (i % 16 == 9) env.prog.add_load(env.prog.region_va(100, (i - 5) * 8), SIZE_D);
    end
    env.disp.stop_at = env.prog.ops.size();
    start();

    for (int round = 0; round < 2; round++) begin
      cycles(300);

      // Writes accepted from here are still held when reset ends
      cfg.wr_min = 40;
      cfg.wr_max = 40;
      cycles(12);
      for (int i = 0; i < 400 && !unsent_and_held(); i++) cycles(1);
      held = env.l1d.writes_pending();
      if (!unsent_and_held()) begin
        tb_error("no committed store waited in the CSB beside a held write, case not exercised");
        return;
      end
      tb_info($sformatf("reset with %0d writes held in the L1D", held));
      assert_reset();
      responses = env.regs.responses;
      env.regs.push(REG_STATUS, 1'b0, '0);
      release_reset(3);
      cfg.wr_min = 8;
      cfg.wr_max = 12;
      cycles(6);
      if (env.disp.first_accept_cycle != env.reset_exit_cycle + 1) begin
        tb_error($sformatf(
                 "first dispatch after reset accepted in cycle %0d, reset ended in %0d",
                 env.disp.first_accept_cycle,
                 env.reset_exit_cycle
                 ));
      end
      if (!env.ready_after_reset) begin
        tb_error("dispatch, issue or miss data not ready in the first cycle after reset");
      end
      if (env.regs.responses != responses + 1) begin
        tb_error("no register response to a read in the first cycle after reset");
      end else if (env.regs.results[$][24]) begin
        tb_error("STATUS shows the L1D online in the first cycle after reset, with writes held");
      end
    end
    run_program(100000);
    drain_and_compare();
  endtask

  // A committed store that no accepted write carries yet, while a write is held
  function bit unsent_and_held();
    int unsigned lines;
    if (env.l1d.writes_pending() == 0) return 0;
    lines = 0;
    foreach (env.ref_model.unwritten[line]) begin
      bit held;
      held = 0;
      foreach (env.l1d.writes[i]) if (env.l1d.writes[i].line == line) held = 1;
      if (!held) lines++;
    end
    return lines > 0;
  endfunction

  // ===========================================================================
  // Random traffic under the RVWMO write contract
  // ===========================================================================

  task automatic csb_random_wmo();
    cfg.set_stress();
    wmo_contract();
    cfg.wr_shuffle_pct = 40;
    cfg.wr_hold_depth  = 6;
    cfg.line_fetch     = 20;
    cfg.hang_cycles    = 8000;
    build_env();
    env.prog.map_data_pages(env.pt, 8, 1);
    env.prog.gen_random(1500, 2, 3, cfg.gap_max);
    env.prog.gen_pairs(300, cfg.gap_max);
    env.disp.stop_at = env.prog.ops.size();
    start();
    run_program(300000);
    drain_and_compare();
    tb_info($sformatf(
            "%0d writes, %0d write misses, %0d done responses ahead of an older write",
            env.l1d.writes_done,
            env.l1d.write_misses,
            env.l1d.late_dones
            ));
    if (mem_model == MM_RVWMO && env.l1d.late_dones == 0) begin
      tb_error("RVWMO: no done response came ahead of an older write, contract not exercised");
    end
  endtask

endclass
