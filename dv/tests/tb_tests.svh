// =============================================================================
// tb_tests.svh : top-level test sequences
// =============================================================================

class tb_tests extends tb_test_base;

  function new(virtual tb_sys_if sys, mem_model_e mem_model);
    super.new(sys, mem_model);
  endfunction

  task automatic run();
    if (!$value$plusargs("TEST=%s", name)) name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(seed, 99);
    $display("TEST %s build %s seed %0d", name, build_name(), seed);
    case (name)
      "smoke":                smoke();
      "random_init":          smoke();
      "random_mix":           random_mix();
      "reset_traffic":        reset_traffic();
      "reset_atomic_owed":    reset_atomic_owed();
      "target1_hit_mix":      target1_hit_mix();
      "target2_store_stream": target2_store_stream();
      "target4_forward":      target4_forward();
      "fence_fault":          fence_fault();
      "atomics":              atomics();
      "inv_ordering":         inv_ordering();
      "registers":            registers();
      "reg_request_in_reset": reg_request_in_reset();
      "predictor_modes":      predictor_modes();
      "dr2_wake_window":      dr2_wake_window();
      "dr3_stale_fill":       dr3_stale_fill();
      "dr6_committed_flush":  dr6_committed_flush();
      "dr7_head_flush":       dr7_head_flush();
      "dr9_dispatch_flush":   dr9_dispatch_flush();
      "issue_in_flush":       issue_in_flush();
      "dr11_store_miss":      dr11_store_miss();
      "dr13_line_writes":     dr13_line_writes();
      "crossing":             crossing();
      default: run_directed();
    endcase
    if (env != null) env.report();
    if (tb_expected_check != "" && tb_expected_fires == 0) begin
      tb_error($sformatf("%s was expected to fire and never did", tb_expected_check));
    end
    if (tb_errors == 0) $display("PASS %s %s", name, build_name());
    else $display("FAIL %s %s (%0d errors)", name, build_name(), tb_errors);
  endtask

  // Directed tests live in one class per area
  task automatic run_directed();
    tb_review_tests    review   = new(this);
    tb_disamb_tests    disamb   = new(this);
    tb_csb_tests       csb      = new(this);
    tb_trace_tests     trace    = new(this);
    tb_squash_tests    squash   = new(this);
    tb_order_fix_tests head     = new(this);
    tb_split_tests     split    = new(this);
    tb_lq_split_tests  lq_split = new(this);
    tb_order_tests     order    = new(this);
    tb_gap_tests       gap      = new(this);
    tb_s2_review_tests s2       = new(this);
    tb_model_tests     model    = new(this);
    tb_replay_tests    replay   = new(this);
    tb_pick_tests      pick     = new(this);
    tb_starve_tests    starve   = new(this);
    tb_review_tests    areas[$] = '{review, disamb, csb, trace, squash, head, split, lq_split, order,
                                    gap, s2, model, replay, pick, starve};
    foreach (areas[a]) begin
      if (areas[a].handles(name)) begin
        areas[a].run_named(name);
        return;
      end
    end
    tb_error($sformatf("unknown test '%s'", name));
  endtask

  // ===========================================================================
  // Basic traffic
  // ===========================================================================

  task automatic smoke();
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    env.prog.gen_random(600, 2, 2, cfg.gap_max);
    start();
    run_program(60000);
    drain_and_compare();
    check_counters();
  endtask

  // Event counters that the models count too
  task automatic check_counters();
    xdata_t misses;
    xdata_t violations;
    xdata_t inv_squashes;
    expect_reg(REG_CNT_STORES, xdata_t'(env.rob.store_completions), "CNT_STORES");
    reg_read(REG_CNT_MISSES, misses);
    if (misses > xdata_t'(env.l1d.misses) ||
        misses + xdata_t'(env.l1d.misses_near_flush) < xdata_t'(env.l1d.misses)) begin
      tb_error($sformatf(
               "CNT_MISSES %0d for %0d miss responses, %0d of them next to a flush",
               misses,
               env.l1d.misses,
               env.l1d.misses_near_flush
               ));
    end
    reg_read(REG_CNT_VIOLATIONS, violations);
    reg_read(REG_CNT_INV_SQUASH, inv_squashes);
    if (violations + inv_squashes != xdata_t'(env.rob.replay_requests)) begin
      tb_error($sformatf(
               "CNT_VIOLATIONS %0d and CNT_INV_SQUASHES %0d for %0d replay requests",
               violations,
               inv_squashes,
               env.rob.replay_requests
               ));
    end
  endtask

  task automatic random_mix();
    cfg.set_stress();
    build_env();
    env.prog.map_data_pages(env.pt, 6, 1);
    env.prog.gen_random(1500, 3, 3, cfg.gap_max);
    env.prog.gen_pairs(300, cfg.gap_max);
    start();
    run_program(200000);
    drain_and_compare();
    check_counters();
  endtask

  // Reset twice with miss data and writes owed by the L1D, each followed by a
  // dispatch and a register read in the first cycle after it
  task automatic reset_traffic();
    cfg.set_stress();
    cfg.nuke_permille = 0;
    cfg.fill_long_pct = 20;
    cfg.fill_long_min = 30;
    cfg.fill_long_max = 80;
    build_env();
    env.prog.map_data_pages(env.pt, 6, 1);
    env.prog.gen_random(1500, 2, 3, cfg.gap_max);
    start();
    for (int round = 0; round < 2; round++) begin
      int unsigned owed;
      int unsigned responses;
      cycles(400);
      for (
          int i = 0; i < 4000 && (env.l1d.owed.size() == 0 || env.l1d.writes_pending() == 0); i++
      ) begin
        cycles(1);
      end
      owed = env.l1d.owed.size();
      if (owed == 0 || env.l1d.writes_pending() == 0) begin
        tb_error("no miss data and write owed at the reset, the case is not exercised");
        return;
      end
      tb_info($sformatf("reset with %0d fills, %0d writes owed", owed, env.l1d.writes_pending()));
      assert_reset();
      responses = env.regs.responses;
      env.regs.push(REG_STATUS, 1'b0, '0);
      release_reset(3);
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
      end else if (env.idle_after_reset >= 0 &&
                   env.idle_after_reset <= env.reset_exit_cycle + 2) begin
        tb_info("the L1D answered everything it owed by the first cycle after reset");
      end else if (env.regs.results[$][24]) begin
        tb_error("STATUS shows the L1D online in the first cycle after reset, with data owed");
      end
    end
    run_program(200000);
    drain_and_compare();
  endtask

  // Reset twice while the L1D still owes the response of an accepted atomic,
  // which then arrives after the reset, followed by the rest of the program
  // with its atomics
  task automatic reset_atomic_owed();
    int unsigned after_reset;
    after_reset = 0;
    cfg.amo_min = 20;
    cfg.amo_max = 30;
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    env.prog.gen_random(800, 2, 6, cfg.gap_max);
    start();
    for (int round = 0; round < 2; round++) begin
      int unsigned atomics;
      cycles(200);
      atomics = env.l1d.atomics;
      for (int i = 0; i < 4000 && env.l1d.atomics == atomics; i++) cycles(1);
      if (!env.l1d.amo_busy) begin
        tb_error("no atomic response owed at the reset, the case is not exercised");
        return;
      end
      atomics = env.l1d.atomics;
      assert_reset();
      release_reset(3);
      cycles(1);
      if (!env.l1d.amo_busy) begin
        tb_error("atomic response sent before the reset ended, the case is not exercised");
      end
      for (int i = 0; i < 200 && env.l1d.amo_busy; i++) cycles(1);
      for (int i = 0; i < 4000 && env.l1d.atomics == atomics; i++) cycles(1);
      if (env.l1d.atomics == atomics) tb_error("no atomic performed after the reset");
      after_reset += env.l1d.atomics - atomics;
    end
    run_program(200000);
    drain_and_compare();
    tb_info($sformatf("%0d atomics performed in the two windows after the resets", after_reset));
  endtask

  // ===========================================================================
  // Throughput targets
  // ===========================================================================

  task automatic target1_hit_mix();
    real loads;
    real stores;
    cfg.set_ideal();
    cfg.rob_capacity = 256;
    build_env();
    env.prog.map_region(env.pt, 0, 4);
    env.prog.map_region(env.pt, 8, 4);
    for (int unsigned i = 0; i < 11000; i++) begin
      env.prog.add_load(env.prog.region_va(0, ((2 * i) % 2048) * 8), SIZE_D);
      env.prog.add_load(env.prog.region_va(0, ((2 * i + 1) % 2048) * 8), SIZE_W, 1);
      env.prog.add_store(env.prog.region_va(8, (i % 256) * 64 + ((i / 256) % 8) * 8), SIZE_D,
                         env.rng.next());
    end
    start();
    cycles(500);
    measure(10000, loads, stores);
    $display("target 1: %.3f loads and %.3f stores retired a cycle over 10000 cycles (%s)", loads,
             stores, build_name());
    if (loads < 1.9 || stores < 0.95)
      tb_error("target 1 missed: 1.9 loads and 0.95 stores a cycle");
    run_program(60000);
    drain_and_compare();

    // Nothing aliases and no line is invalidated, so no load may be squashed
    if (env.rob.replay_requests != 0) begin
      tb_error($sformatf("%0d replay requests on an unaliased mix", env.rob.replay_requests));
    end
  endtask

  task automatic store_stream(string label, real required);
    real         loads;
    real         stores;
    int unsigned worst;
    env.prog.map_region(env.pt, 100, 24);
    for (int unsigned i = 0; i < 11500; i++) begin
      env.prog.add_store(env.prog.region_va(100, i * 8), SIZE_D, env.rng.next());
    end
    start();
    cycles(500);
    measure(5000, loads, stores);
    $display("%s: %.3f stores retired a cycle over 5000 cycles (%s)", label, stores, build_name());
    if (stores < required) tb_error($sformatf("%s missed: %.2f stores a cycle", label, required));
    run_program(60000);
    drain_and_compare();
    $display("%s", env.l1d.writes_per_line(worst));
  endtask

  task automatic target2_store_stream();
    cfg.set_ideal();
    build_env();
    store_stream("target 2", 1.8);
  endtask

  // Write misses of 12 cycles on every line, overlapped by the prefetches
  task automatic dr11_store_miss();
    cfg.set_ideal();
    cfg.l1d_prewarm = 0;
    cfg.line_fetch  = 12;
    cfg.mshr_count  = 8;
    build_env();
    store_stream("write-miss stream", 1.8);
    tb_info($sformatf(
            "%0d prefetches, %0d lines fetched by them, %0d writes that missed",
            env.l1d.prefetches,
            env.l1d.prefetch_fetches,
            env.l1d.write_misses
            ));
    if (env.l1d.prefetch_fetches == 0) tb_error("no line fetched by a write-permission prefetch");
  endtask

  // One store a line, as many as the write port takes
  task automatic dr13_line_writes();
    real loads;
    real stores;
    cfg.set_ideal();
    build_env();
    env.prog.map_region(env.pt, 200, 64);
    for (int unsigned i = 0; i < 6000; i++) begin
      env.prog.add_store(env.prog.region_va(200, (i % 4096) * 64 + ((i / 4096) % 8) * 8), SIZE_D,
                         env.rng.next());
    end
    start();
    cycles(500);
    measure(5000, loads, stores);
    $display("distinct-line stores: %.3f stores retired a cycle over 5000 cycles (%s)", stores,
             build_name());
    if (stores < 0.95) tb_error("distinct-line stores below 0.95 a cycle");
    run_program(60000);
    drain_and_compare();
  endtask

  // Contained loads issued while their store is held in the SQ, then again
  // while it waits in the CSB behind a stalled write port
  task automatic target4_forward();
    int          loads    [$];
    vaddr_t      store_va [$];
    int unsigned worst;
    xdata_t      forwards;
    cfg.set_ideal();
    build_env();
    env.prog.map_data_pages(env.pt, 1, 0);
    for (int unsigned i = 0; i < 16; i++) begin
      store_va.push_back(env.prog.page_va(0) + vaddr_t'(i * 64));
      env.prog.add_store(store_va[i], SIZE_D, env.rng.next());
      env.prog.ops[$].hold = 4;
      env.prog.add_load(load_va(store_va[i], i), mem_size_e'(i % 4), i[2]);
      env.prog.ops[$].hold = 12;
      loads.push_back(env.prog.ops.size() - 1);
    end
    env.disp.stop_at = env.prog.ops.size();
    for (int unsigned i = 0; i < 16; i++) begin
      env.prog.add_load(load_va(store_va[i], i + 5), mem_size_e'((i + 1) % 4), i[1]);
      env.prog.ops[$].hold = 12;
      loads.push_back(env.prog.ops.size() - 1);
    end

    cfg.retire_stall_pct = 100;
    start();
    for (int i = 0; i < 3000 && env.pipe_latency.size() < 16; i++) cycles(1);
    reg_read(REG_CNT_FORWARDS, forwards);
    if (forwards != 16) tb_error($sformatf("CNT_FORWARDS is %0d after 16 SQ forwards", forwards));
    cfg.retire_stall_pct = 0;
    cfg.wr_stall_pct     = 100;
    for (int i = 0; i < 3000 && env.rob.live_ops() > 0; i++) cycles(1);
    env.disp.stop_at = env.prog.ops.size();
    for (int i = 0; i < 3000 && env.pipe_latency.size() < 32; i++) cycles(1);
    cfg.wr_stall_pct = 0;
    run_program(20000);

    worst = 0;
    foreach (loads[i]) begin
      if (!env.pipe_latency.exists(loads[i])) begin
        tb_error($sformatf("contained load %0d did not write back on a load pipe", loads[i]));
      end else if (env.pipe_latency[loads[i]] > worst) begin
        worst = env.pipe_latency[loads[i]];
      end
    end
    $display("target 4: contained forwards write back at most %0d cycles after issue (%s)", worst,
             build_name());
    if (worst != 4) tb_error("target 4 missed: a contained forward returns 4 cycles after issue");
    drain_and_compare();
    reg_read(REG_CNT_FORWARDS, forwards);
    if (forwards != 32)
      tb_error($sformatf("CNT_FORWARDS is %0d after 16 SQ and 16 CSB forwards", forwards));
  endtask

  function vaddr_t load_va(vaddr_t store_va, int unsigned i);
    mem_size_e size;
    size = mem_size_e'(i % 4);
    return store_va + (vaddr_t'((i * 3) % 8) & ~(vaddr_t'(tb_bytes(size)) - 64'd1));
  endfunction

  // ===========================================================================
  // Ordering, faults and atomics
  // ===========================================================================

  task automatic fence_fault();
    int unsigned misaligned;
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    env.prog.map_fault_pages(env.pt);
    misaligned = 0;
    for (int round = 0; round < 6; round++) begin
      vaddr_t va;
      env.prog.gen_random(100, 10, 2, cfg.gap_max);
      env.prog.gen_faults(3);
      va = env.prog.random_va(SIZE_D) + 64'd4;
      case (round % 3)
        0: env.prog.add_lr(va + 64'd2, SIZE_W);
        1: env.prog.add_sc(va, SIZE_D, env.rng.next());
        default: env.prog.add_amo(AMO_ADD, va, SIZE_D, 64'd1);
      endcase
      misaligned++;
      env.prog.add_fence(4'b0011, 4'b0011);
      env.prog.add_fence(4'b0001, 4'b0010);
      env.prog.add_fence(4'b0011, 4'b0011, 1);
      env.prog.add_fence_i();
    end
    start();
    run_program(100000);
    drain_and_compare();
    tb_info($sformatf("%0d traps", env.rob.traps));
    if (env.rob.traps < misaligned + 2) begin
      tb_error($sformatf("%0d traps, at least %0d expected", env.rob.traps, misaligned + 2));
    end
  endtask

  task automatic atomics();
    vaddr_t base;
    int     sc_idx;
    int     lr_idx;
    build_env();
    env.ref_model.sc_must_succeed = 1;
    env.prog.map_data_pages(env.pt, 2, 0);
    base = env.prog.page_va(0);

    // Every AMO function on words and doublewords, around plain accesses
    for (int f = 0; f <= 8; f++) begin
      env.prog.add_store(base + 64'h100, SIZE_D, 64'hffff_fff0_8000_0005);
      env.prog.add_amo(amo_op_e'(f), base + 64'h100, SIZE_W, 64'h1234_5678_8000_0007);
      env.prog.add_load(base + 64'h100, SIZE_D);
      env.prog.add_amo(amo_op_e'(f), base + 64'h108, SIZE_D, 64'h8000_0000_0000_0003, f[0], f[1]);
      env.prog.add_load(base + 64'h108, SIZE_W);
    end

    // Reservation kept, and lost to an SC without LR or to another line
    env.prog.add_lr(base + 64'h200, SIZE_D, 1, 0);
    env.prog.add_load(base + 64'h300, SIZE_D);
    env.prog.add_sc(base + 64'h200, SIZE_D, 64'h55, 0, 1);
    env.prog.add_sc(base + 64'h200, SIZE_D, 64'h66);
    env.prog.add_lr(base + 64'h240, SIZE_W);
    env.prog.add_sc(base + 64'h280, SIZE_W, 64'h77);
    env.prog.add_load(base + 64'h200, SIZE_D);

    // Invalidation of the reserved line between LR and SC
    env.prog.add_lr(base + 64'h400, SIZE_D);
    env.prog.add_sc(base + 64'h400, SIZE_D, 64'h88);
    sc_idx = env.prog.ops.size() - 1;
    env.prog.add_load(base + 64'h400, SIZE_D);

    // Invalidation while the SC request waits for ready
    env.prog.add_lr(base + 64'h500, SIZE_W);
    env.prog.add_sc(base + 64'h500, SIZE_W, 64'h99);
    env.prog.add_load(base + 64'h500, SIZE_W);

    // Invalidation while the L1D holds the response to an accepted LR
    env.prog.add_lr(base + 64'h600, SIZE_D);
    lr_idx = env.prog.ops.size() - 1;
    env.prog.add_sc(base + 64'h600, SIZE_D, 64'haa);
    env.prog.add_load(base + 64'h600, SIZE_D);

    env.disp.stop_at = sc_idx;
    start();
    wait_dispatched_and_idle(sc_idx);
    env.ref_model.sc_must_succeed = 0;
    env.l1d.inv_requests.push_back(env.line_of(base + 64'h400));
    cycles(4);
    env.disp.stop_at = sc_idx + 3;
    wait_dispatched_and_idle(sc_idx + 3);

    cfg.amo_stall_pct = 100;
    env.disp.stop_at  = lr_idx;
    for (int i = 0; i < 2000 && !env.l1d.amo_waiting; i++) cycles(1);
    if (!env.l1d.amo_waiting) tb_error("the SC at 0x500 never waited for the atomic channel");
    env.l1d.inv_requests.push_back(env.line_of(base + 64'h500));
    cycles(3);
    cfg.amo_stall_pct = 0;
    wait_dispatched_and_idle(lr_idx);

    cfg.amo_min      = 20;
    cfg.amo_max      = 20;
    env.disp.stop_at = lr_idx + 1;
    for (int i = 0; i < 2000 && !env.l1d.amo_busy; i++) cycles(1);
    if (!env.l1d.amo_busy) tb_error("the LR at 0x600 never reached the L1D");
    env.l1d.inv_requests.push_back(env.line_of(base + 64'h600));
    wait_dispatched_and_idle(lr_idx + 1);
    cfg.amo_min      = 1;
    cfg.amo_max      = 4;
    env.disp.stop_at = env.prog.ops.size();
    run_program(40000);
    drain_and_compare();
    if (env.ref_model.sc_success != 1 || env.ref_model.sc_failure != 5) begin
      tb_error($sformatf(
               "SC outcomes %0d succeeded, %0d failed, expected 1 and 5",
               env.ref_model.sc_success,
               env.ref_model.sc_failure
               ));
    end
  endtask

  // A load that has written back sees its line invalidated while an older
  // load of the same bytes has not executed yet
  task automatic inv_ordering();
    vaddr_t      dword;
    int          older;
    int          younger;
    int          idx;
    rob_id_t     younger_id;
    int unsigned replays;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    dword = env.prog.page_va(1) + 64'h1c0;
    env.prog.add_load(env.prog.page_va(0), SIZE_D);
    env.prog.add_load(dword, SIZE_D);
    env.prog.ops[$].issue_delay = 60;
    older = env.prog.ops.size() - 1;
    env.prog.add_load(dword + 64'd4, SIZE_W);
    younger = env.prog.ops.size() - 1;
    env.prog.gen_random(20, 0, 0, 0);
    cfg.retire_stall_pct = 100;
    cfg.issue_delay_max  = 0;
    cfg.ld_miss_pct      = 0;
    cfg.l1d_prewarm      = 1;
    start();

    for (int i = 0; i < 200; i++) begin
      idx = env.rob.find_prog(younger);
      if (idx >= 0 && env.rob.q[idx].wb_count > 0) break;
      cycles(1);
    end
    idx = env.rob.find_prog(younger);
    if (idx < 0 || env.rob.q[idx].wb_count == 0) begin
      tb_error("younger load did not write back before the older one issued");
      return;
    end
    younger_id = env.rob.q[idx].rob_id;
    idx        = env.rob.find_prog(older);
    if (idx < 0 || env.rob.q[idx].wb_count != 0) begin
      tb_error("older load executed too early, the case is not exercised");
      return;
    end
    env.l1d.inv_requests.push_back(env.line_of(dword));
    cycles(20);
    replays = count_replays(younger_id);
    if (mem_model == MM_RVTSO && replays == 0) begin
      tb_error("RVTSO: no replay request for a written-back load whose line was invalidated");
    end
    if (mem_model == MM_RVWMO && replays != 0) begin
      tb_error("RVWMO: replay request before an older load to the same doubleword executed");
    end
    if (mem_model == MM_RVWMO) begin
      for (int i = 0; i < 200; i++) begin
        idx = env.rob.find_prog(older);
        if (idx < 0 || env.rob.q[idx].wb_count > 0) break;
        cycles(1);
      end
      cycles(10);
      if (count_replays(younger_id) == 0) begin
        tb_error("RVWMO: no replay request for the marked load after the older load executed");
      end
    end
    cfg.retire_stall_pct = 0;
    run_program(20000);
    drain_and_compare();
  endtask

  function int unsigned count_replays(rob_id_t id);
    int unsigned count;
    count = 0;
    foreach (env.rob.replay_log[i]) if (env.rob.replay_log[i] == id) count++;
    return count;
  endfunction

  // Speculative mode, then store-set mode with frequent clears, then
  // conservative mode, each switched while loads wait
  task automatic predictor_modes();
    build_env();
    env.prog.map_data_pages(env.pt, 4, 1);
    env.prog.gen_pairs(1500, cfg.gap_max);
    env.prog.gen_random(1500, 1, 1, cfg.gap_max);
    env.disp.stop_at = 0;
    start();
    reg_write(REG_CTRL, 64'd2);
    env.disp.stop_at = env.prog.ops.size();
    cycles(2000);
    reg_write(REG_CTRL, {32'd300, 32'd0});
    cycles(2000);
    reg_write(REG_CTRL, 64'd1);
    run_program(100000);
    drain_and_compare();
  endtask

  task automatic wait_dispatched_and_idle(int prog_idx);
    for (int i = 0; i < 20000; i++) begin
      if (env.disp.next_prog == prog_idx && env.rob.live_ops() == 0) return;
      cycles(1);
    end
    tb_error($sformatf("program did not reach operation %0d", prog_idx));
  endtask

  task automatic registers();
    xdata_t value;
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    env.prog.gen_random(800, 0, 0, cfg.gap_max);
    env.prog.gen_pairs(200, cfg.gap_max);
    env.disp.stop_at = 0;
    start();

    expect_reg(REG_CTRL, '0, "CTRL after reset");
    for (int a = 'h10; a <= 'h48; a += 8) expect_reg(8'(a), '0, "counter after reset");
    for (int n = 1; n <= 10; n++) expect_reg(8'('h80 + 8 * n), '0, "CNT_REPLAY after reset");
    expect_reg(8'h50, '0, "unmapped address");
    expect_reg(8'h80, '0, "unmapped address");
    reg_write(8'h50, 64'hdead_beef);
    expect_reg(8'h50, '0, "unmapped address after a write");
    reg_write(REG_CNT_LOADS, 64'h1234);
    expect_reg(REG_CNT_LOADS, 64'h1234, "CNT_LOADS after a write");
    reg_write(REG_CNT_LOADS, 64'h0);
    reg_read(REG_STATUS, value);
    if (value[25] != (mem_model == MM_RVTSO)) tb_error("STATUS build bit wrong");

    // Conservative mode never speculates past an unknown store address
    reg_write(REG_CTRL, {32'd1000, 30'd0, 2'd1});
    expect_reg(REG_CTRL, {32'd1000, 30'd0, 2'd1}, "CTRL after a write");
    env.disp.stop_at = env.prog.ops.size();
    run_program(60000);
    drain_and_compare();
    expect_reg(REG_CNT_VIOLATIONS, '0, "CNT_VIOLATIONS in conservative mode");
    expect_reg(REG_CNT_STORES, xdata_t'(env.rob.store_completions), "CNT_STORES");
    reg_read(REG_CNT_LOADS, value);
    if (value < xdata_t'(env.rob.retired_loads) || value > xdata_t'(env.rob.writebacks)) begin
      tb_error($sformatf(
               "CNT_LOADS %0d outside %0d to %0d", value, env.rob.retired_loads, env.rob.writebacks
               ));
    end
    if (env.rob.replay_requests != 0) begin
      tb_error($sformatf("%0d replay requests in conservative mode", env.rob.replay_requests));
    end
  endtask

  // Requests in the last reset cycles are not taken and get no response,
  // and those after the release are answered as usual
  task automatic reg_request_in_reset();
    reg_req_t mode_write;
    reg_req_t count_write;
    reg_req_t ctrl_read;
    reg_req_t stores_write;
    xdata_t   answers[$];
    mode_write   = tb_regs::request(REG_CTRL, 1'b1, {32'd1000, 30'd0, 2'd1});
    count_write  = tb_regs::request(REG_CNT_LOADS, 1'b1, 64'h1234);
    ctrl_read    = tb_regs::request(REG_CTRL, 1'b0, '0);
    stores_write = tb_regs::request(REG_CNT_STORES, 1'b1, 64'h55);
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    env.prog.gen_random(400, 1, 1, cfg.gap_max);
    env.disp.stop_at = 0;
    start();

    // Last reset cycle only
    reset_with_requests('{mode_write}, 1, answers);
    expect_reg(REG_CTRL, '0, "CTRL written in the last reset cycle");
    reset_with_requests('{count_write}, 1, answers);
    expect_reg(REG_CNT_LOADS, '0, "CNT_LOADS written in the last reset cycle");

    // Held through four reset cycles, dropped at the release
    reset_with_requests('{count_write, mode_write, count_write, mode_write}, 4, answers);
    expect_reg(REG_CTRL, '0, "CTRL written in the last four reset cycles");
    expect_reg(REG_CNT_LOADS, '0, "CNT_LOADS written in the last four reset cycles");

    // Last reset cycle and the two cycles after the release
    reset_with_requests('{mode_write, ctrl_read, stores_write}, 1, answers);
    if (answers.size() > 0 && answers[0] != '0) begin
      tb_error($sformatf("CTRL read in the first cycle after reset returned %h", answers[0]));
    end
    expect_reg(REG_CNT_STORES, 64'h55, "CNT_STORES written in the second cycle after reset");
    reg_write(REG_CNT_STORES, '0);

    // Ordinary traffic after the resets
    env.disp.stop_at = env.prog.ops.size();
    run_program(60000);
    drain_and_compare();
    check_counters();
  endtask

  // A request queued between two edges is shown from the second edge on, so
  // the queue is filled held + 1 edges before the release to put the first
  // held requests in the last reset cycles, one a cycle
  task automatic reset_with_requests(reg_req_t requests[$], int unsigned held,
                                     output xdata_t answers[$]);
    int unsigned shown;
    int unsigned responses;
    int unsigned results;
    shown     = env.regs.reset_request_cycles.size();
    responses = env.regs.responses;
    results   = env.regs.results.size();

    assert_reset();
    cycles(2);
    #0.2ns;
    env.regs.present_in_reset = 1'b1;
    foreach (requests[i]) env.regs.todo.push_back(requests[i]);
    release_reset(held + 1);
    env.regs.present_in_reset = 1'b0;
    cycles(requests.size() + 4);

    // The edges that saw a request with rst_ni low
    if (env.regs.reset_request_cycles.size() != shown + held ||
        env.regs.reset_request_cycles[shown] != env.reset_exit_cycle - longint'(held) ||
        env.regs.reset_request_cycles[$] != env.reset_exit_cycle - 1) begin
      tb_error($sformatf("%0d register requests shown in reset, expected %0d ending in cycle %0d",
                         env.regs.reset_request_cycles.size() - shown, held,
                         env.reset_exit_cycle - 1));
    end

    if (env.regs.responses != responses + requests.size() - held) begin
      tb_error($sformatf("%0d register responses after a reset with %0d requests, %0d in reset",
                         env.regs.responses - responses, requests.size(), held));
    end
    answers.delete();
    for (int i = results; i < env.regs.results.size(); i++) begin
      answers.push_back(env.regs.results[i]);
    end
  endtask

  // ===========================================================================
  // Design review cases
  // ===========================================================================

  // Refill pulses, free-MSHR pulses and store data that land while a load
  // is between its L1 read and its L4 park
  task automatic dr2_wake_window();
    cfg.tlb_capacity       = 4;
    cfg.tlb_evict_permille = 60;
    cfg.mshr_count         = 1;
    cfg.ld_miss_pct        = 50;
    cfg.fill_min           = 1;
    cfg.fill_max           = 6;
    cfg.fill_idle_pct      = 0;
    cfg.data_delay_max     = 6;
    cfg.issue_delay_max    = 2;
    cfg.wr_max             = 4;
    build_env();
    env.prog.map_data_pages(env.pt, 8, 0);
    env.prog.gen_pairs(1000, 0);
    start();
    for (int unsigned latency = 1; latency <= 5 && !env.finished(); latency++) begin
      cfg.walk_min = latency;
      cfg.walk_max = latency;
      cycles(1000);
    end
    cfg.walk_min = 1;
    cfg.walk_max = 4;
    run_program(100000);
    drain_and_compare();
    if (env.l1d.refusals == 0 || env.dtlb.misses == 0) tb_error("no refusal or DTLB miss seen");
  endtask

  // Killed loads whose miss data comes back after their LQ index has been
  // taken twice more, and after a reset
  task automatic dr3_stale_fill();
    int unsigned reused;
    cfg.set_stress();
    cfg.mshr_count    = 8;
    cfg.ld_miss_pct   = 50;
    cfg.fill_long_pct = 15;
    cfg.fill_long_min = 150;
    cfg.fill_long_max = 400;
    cfg.nuke_permille = 20;
    cfg.mispredict_pct = 10;
    cfg.hang_cycles   = 6000;
    build_env();
    env.prog.map_data_pages(env.pt, 6, 0);
    env.prog.gen_random(2000, 1, 1, 1);
    start();
    cycles(1500);
    reset_dut(2);
    run_program(300000);
    drain_and_compare();
    reused = env.l1d.stale_fills;
    tb_info($sformatf("%0d miss data transfers arrived after their index was taken twice", reused));
    if (reused == 0) tb_error("no miss data outlived two uses of its index, case not exercised");
  endtask

  // Flushes while committed stores wait behind a stalled write port, with
  // ROB ids wrapping many times
  task automatic dr6_committed_flush();
    xdata_t      status;
    int unsigned full_flushes;
    int unsigned flushes_before;
    cfg.set_stress();
    cfg.gap_max        = 12;
    cfg.wr_stall_pct   = 92;
    cfg.nuke_permille  = 20;
    cfg.mispredict_pct = 8;
    cfg.hang_cycles    = 8000;
    build_env();
    env.prog.map_data_pages(env.pt, 12, 0);
    env.prog.gen_random(1500, 1, 1, cfg.gap_max);
    start();

    // Count flushes that land while STATUS shows every CSB entry in use
    full_flushes = 0;
    for (int i = 0; i < 20000 && !env.finished() && !too_many_errors(); i++) begin
      flushes_before = flush_total();
      reg_read(REG_STATUS, status);
      cycles(4);
      if (int'(status[23:16]) == CSB_DEPTH) full_flushes += flush_total() - flushes_before;
    end
    run_program(400000);
    cfg.wr_stall_pct = 0;
    drain_and_compare();
    tb_info($sformatf(
            "ROB ids wrapped %0d times, %0d flushes with the CSB full",
            env.rob.wrapped_ids,
            full_flushes
            ));
    if (env.rob.wrapped_ids < 4) tb_error("ROB ids wrapped fewer than 4 times");
    if (full_flushes == 0) tb_error("no flush while the CSB was full, case not exercised");
  endtask

  // Flushes aimed at an LR, SC or AMO at the ROB head, before and while the
  // L1D performs it
  task automatic dr7_head_flush();
    cfg.head_nuke_pct = 25;
    cfg.amo_max       = 6;
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    env.prog.gen_random(800, 2, 30, cfg.gap_max);
    start();
    run_program(200000);
    drain_and_compare();
    tb_info($sformatf("%0d head flushes held back by head busy", env.held_flushes));
    if (env.rob.flush_count[4] == 0 || env.held_flushes == 0) begin
      tb_error("no head flush reached or was held back from an atomic, case not exercised");
    end
  endtask

  function int unsigned flush_total();
    int unsigned total;
    total = 0;
    foreach (env.rob.flush_count[i]) total += env.rob.flush_count[i];
    return total;
  endfunction

  task automatic dr9_dispatch_flush();
    cfg.disp_slot_pct    = 90;
    cfg.mispredict_pct   = 15;
    cfg.nuke_permille    = 20;
    cfg.present_in_flush = 1;
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    env.prog.gen_random(2000, 1, 1, 1);
    start();
    run_program(200000);
    drain_and_compare();
    tb_info($sformatf("%0d groups shown in flush cycles", env.disp.flush_cycle_groups));
    if (env.disp.flush_cycle_groups < 50) tb_error("fewer than 50 groups shown in flush cycles");
  endtask

  // Issue and data offers that a flush kills stay on the ports in the flush
  // cycle and go in the next, and the LSU must take none of them
  task automatic issue_in_flush();
    cfg.set_stress();
    cfg.mispredict_pct  = 12;
    cfg.nuke_permille   = 20;
    cfg.issue_delay_max = 4;
    cfg.data_delay_max  = 6;
    cfg.issue_idle_pct  = 5;
    cfg.issue_in_flush  = 1;
    build_env();
    env.prog.map_data_pages(env.pt, 6, 1);
    env.prog.gen_random(1500, 2, 3, cfg.gap_max);
    env.prog.gen_pairs(300, cfg.gap_max);
    start();
    run_program(300000);
    drain_and_compare();
    check_counters();
    tb_info($sformatf(
            "flush cycles with a killed issue offer: %0d on a closed port, %0d on an open port",
            env.sched.killed_closed_cycles,
            env.sched.killed_open_cycles
            ));
    tb_info($sformatf(
            "killed offers: %0d load, %0d store address, %0d store data, of %0d loads and %0d stores issued",
            env.sched.killed_load_offers,
            env.sched.killed_store_offers,
            env.sched.killed_data_offers,
            env.sched.loads_issued,
            env.sched.stores_issued
            ));
    if (env.sched.killed_closed_cycles == 0) tb_error("no killed offer met a closed port");
    if (env.sched.killed_open_cycles == 0) tb_error("no killed offer met an open port");
    if (env.sched.killed_data_offers == 0) tb_error("no killed store data shown in a flush cycle");
  endtask

  // ===========================================================================
  // Not built yet
  // ===========================================================================

  task automatic crossing();
    vaddr_t base;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    base = env.prog.page_va(0) + 64'h80;
    env.prog.add_store(base + 64'd4, SIZE_D, 64'h0102_0304_0506_0708);
    env.prog.add_load(base + 64'd6, SIZE_W);
    env.prog.add_load(base + 64'd3, SIZE_D);
    env.prog.add_store(base + 64'd7, SIZE_H, 64'hbeef);
    env.prog.add_load(base + 64'd7, SIZE_H, 1);
    env.prog.add_load(base + 64'd5, SIZE_W);
    env.prog.add_store(base + 64'd62, SIZE_W, 64'hcafe_f00d);
    env.prog.add_load(base + 64'd60, SIZE_D);
    env.prog.add_load(base + 64'd63, SIZE_H);
    start();
    run_program(20000);
    drain_and_compare();
  endtask

endclass
