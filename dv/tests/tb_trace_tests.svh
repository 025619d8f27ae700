// =============================================================================
// tb_trace_tests.svh : Spike memory traces replayed through the LSU
// =============================================================================

class tb_trace_tests extends tb_review_tests;

  localparam string  TraceDir  = "tests/cases/traces";
  localparam longint MaxCycles = 400_000;

  tb_isa_trace trace;
  int unsigned matched;
  int unsigned mismatched;
  bit          checked[int];

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "trace_sizes",
      "trace_copy_list",
      "trace_hash_sort",
      "trace_atomics":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "trace_sizes":     replay("sizes");
      "trace_copy_list": replay("copy_list");
      "trace_hash_sort": replay("hash_sort");
      "trace_atomics":   replay("atomics");
      default:           tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Issue order and timing
  // ===========================================================================

  // Each seed draws its own point in the scheduler, ROB, DTLB and L1D knobs.
  // Nukes, invalidations and forced SC failures stay off, because each of
  // them can take away a reservation that Spike kept.
  function void random_cfg();
    cfg.disp_slot_pct    = rng.range(50, 100);
    cfg.gap_max          = rng.range(0, 3);
    cfg.mispredict_pct   = rng.range(0, 4);
    cfg.issue_delay_max  = rng.range(0, 16);
    cfg.data_delay_max   = rng.range(0, 20);
    cfg.oldest_first_pct = rng.range(0, 100);
    cfg.issue_idle_pct   = rng.range(0, 25);
    cfg.retire_stall_pct = rng.range(0, 25);
    cfg.tlb_capacity     = rng.range(4, 16);
    cfg.walk_max         = rng.range(3, 25);
    cfg.mshr_count       = rng.range(1, 4);
    cfg.ld_miss_pct      = rng.range(0, 30);
    cfg.fill_max         = rng.range(4, 40);
    cfg.wr_stall_pct     = rng.range(0, 30);
    cfg.wr_max           = rng.range(1, 6);
    cfg.amo_stall_pct    = rng.range(0, 40);
    cfg.nuke_permille    = 0;
    cfg.head_nuke_pct    = 0;
    cfg.inv_permille     = 0;
    cfg.sc_fail_pct      = 0;
  endfunction

  // ===========================================================================
  // Checks against the trace
  // ===========================================================================

  // Entries that retired at the last edge, with their final value
  function void check_retiring();
    foreach (env.rob.retired_now[i]) begin
      tb_rob_entry_t e;
      e = env.rob.retired_now[i];
      if (e.phantom || e.wrong_path || e.prog_idx < 0 || checked.exists(e.prog_idx)) continue;
      checked[e.prog_idx] = 1'b1;
      if (!trace.records[e.prog_idx].has_value) continue;
      if (e.wb_data === trace.records[e.prog_idx].value) begin
        matched++;
      end else begin
        mismatched++;
        tb_error($sformatf(
                 "trace op %0d (%s pc %h va %h size %0d): written back %h, Spike read %h",
                 e.prog_idx,
                 e.op.op.name(),
                 e.op.pc,
                 e.op.va,
                 tb_bytes(
                     e.op.size
                 ),
                 e.wb_data,
                 trace.records[e.prog_idx].value
                 ));
      end
    end
  endfunction

  function void compare_final_image();
    tb_memory    expected;
    int unsigned mismatches;
    expected   = trace.final_image(env.pt);
    mismatches = 0;
    foreach (expected.bytes[pa]) begin
      if (env.l1d.mem.read_byte(pa) !== expected.bytes[pa]) begin
        mismatches++;
        if (mismatches <= 4) begin
          tb_error($sformatf(
                   "final memory byte %h is %h, the trace stores leave %h",
                   pa,
                   env.l1d.mem.read_byte(pa),
                   expected.bytes[pa]
                   ));
        end
      end
    end
    if (mismatches > 4) tb_error($sformatf("%0d final memory bytes differ from the trace", mismatches));
  endfunction

  // ===========================================================================
  // Replay
  // ===========================================================================

  task automatic replay(string case_name);
    longint limit;
    string  directory;
    xdata_t forwards;
    xdata_t violations;
    random_cfg();
    build_env();
    trace = new();
    if (!$value$plusargs("TRACE_DIR=%s", directory)) directory = TraceDir;
    if (!trace.read($sformatf("%s/%s.trace", directory, case_name), env.prog)) return;

    // Wrong paths stay off for a trace with an SC, because a branch flush that
    // kills the ROB head clears the reservation
    if (trace.has_sc) cfg.mispredict_pct = 0;

    trace.map(env.pt, env.prog);
    trace.build(env.prog, env.rng, cfg.gap_max);
    trace.preload(env.pt, env.ref_model.mem);
    trace.preload(env.pt, env.l1d.mem);
    env.ref_model.sc_must_succeed = 1;
    tb_info($sformatf(
            "trace %s: %0d operations, %0d values, %0d pages; issue delay %0d, data delay %0d, oldest first %0d%%, miss %0d%%, wrong path %0d%%",
            case_name,
            trace.records.size(),
            trace.values,
            trace.page_map.size(),
            cfg.issue_delay_max,
            cfg.data_delay_max,
            cfg.oldest_first_pct,
            cfg.ld_miss_pct,
            cfg.mispredict_pct
            ));

    env.disp.stop_at = env.prog.ops.size();
    start();
    limit = tb_cycle + MaxCycles;
    while (!env.finished() && !too_many_errors()) begin
      tick();
      check_retiring();
      if (tb_cycle > limit) begin
        tb_error($sformatf(
                 "trace %s not finished after %0d cycles, %0d of %0d dispatched",
                 case_name,
                 MaxCycles,
                 env.disp.next_prog,
                 env.prog.ops.size()
                 ));
        return;
      end
    end
    if (too_many_errors()) return;
    drain_and_compare();
    compare_final_image();

    if (checked.size() != trace.records.size() || matched != trace.values) begin
      tb_error($sformatf(
               "%0d of %0d operations seen retiring, %0d of %0d values matched",
               checked.size(),
               trace.records.size(),
               matched,
               trace.values
               ));
    end
    reg_read(REG_CNT_FORWARDS, forwards);
    reg_read(REG_CNT_VIOLATIONS, violations);
    tb_info($sformatf(
            "trace %s: %0d values match Spike, %0d differ, in %0d cycles, %0d forwards, %0d violations",
            case_name,
            matched,
            mismatched,
            tb_cycle,
            forwards,
            violations
            ));
  endtask

endclass
