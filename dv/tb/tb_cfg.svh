// =============================================================================
// tb_cfg.svh : knobs of the behavioral models
// =============================================================================

class tb_cfg;

  // Percentages are per decision, per-mille knobs are per cycle
  mem_model_e  mem_model          = MM_RVWMO;

  // ---------------------------------------------------------------------------
  // Rename and dispatch
  // ---------------------------------------------------------------------------
  int unsigned disp_slot_pct      = 70;
  int unsigned gap_max            = 2;
  int unsigned mispredict_pct     = 0;
  int unsigned wrong_path_max     = 8;
  bit          present_in_flush   = 1;
  int unsigned rob_capacity       = 192;

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  int unsigned issue_delay_max    = 6;
  int unsigned data_delay_max     = 10;
  int unsigned oldest_first_pct   = 50;
  int unsigned issue_idle_pct     = 10;

  // Offers that the next flush kills stay on the ports in the flush cycle,
  // and new ones may be shown then, instead of being withdrawn
  bit          issue_in_flush     = 0;

  // ---------------------------------------------------------------------------
  // ROB
  // ---------------------------------------------------------------------------
  int unsigned retire_stall_pct   = 10;
  int unsigned nuke_permille      = 0;
  int unsigned head_nuke_pct      = 0;
  int unsigned replay_delay_max   = 3;
  int unsigned branch_delay_max   = 20;

  // Share of retirement decisions that also plan operations not yet
  // complete, each retired only in the cycle its writeback or completion is
  // shown. The plusarg RETIRE_AT_COMPLETION sets it for any test.
  int unsigned retire_at_completion = 0;

  // Retires a load in the cycle of its replay request, which the interface
  // forbids. Only the negative test of that rule sets it.
  bit          retire_named       = 0;

  // ---------------------------------------------------------------------------
  // DTLB
  // ---------------------------------------------------------------------------
  int unsigned tlb_capacity       = 8;
  int unsigned walk_min           = 3;
  int unsigned walk_max           = 20;
  int unsigned tlb_evict_permille = 0;
  bit          tlb_prewarm        = 0;

  // ---------------------------------------------------------------------------
  // L1D
  // ---------------------------------------------------------------------------
  int unsigned mshr_count         = 4;
  int unsigned ld_miss_pct        = 10;
  int unsigned fill_min           = 4;
  int unsigned fill_max           = 30;
  int unsigned fill_idle_pct      = 20;
  int unsigned fill_long_pct      = 0;
  int unsigned fill_long_min      = 100;
  int unsigned fill_long_max      = 400;
  int unsigned wr_stall_pct       = 10;
  int unsigned wr_min             = 1;
  int unsigned wr_max             = 3;
  int unsigned line_fetch         = 12;
  int unsigned wr_queue_depth     = 2;
  int unsigned pf_drop_pct        = 0;
  int unsigned inv_permille       = 0;
  int unsigned amo_stall_pct      = 20;
  int unsigned amo_min            = 1;
  int unsigned amo_max            = 4;
  int unsigned sc_fail_pct        = 0;
  bit          l1d_prewarm        = 0;

  // A nonzero ld_miss_every makes every Nth load request miss and the others
  // hit, whether or not the line is present
  int unsigned ld_miss_every      = 0;

  // RVWMO write contract: writes of other lines pass a held write miss
  bit          wr_any_order       = 0;
  int unsigned wr_hold_depth      = 8;
  int unsigned wr_shuffle_pct     = 0;

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int unsigned hang_cycles        = 4000;

  // ---------------------------------------------------------------------------
  // End-to-end progress bound
  // ---------------------------------------------------------------------------
  // A channel that stalls at random in a share of the cycles has no hard
  // bound. It is taken as ready within stall_cap cycles when the share is at
  // most stall_pct_max, because a run of 64 stalls at 50% then has a chance
  // below 1e-19 per cycle.
  int unsigned stall_cap          = 64;
  int unsigned stall_pct_max      = 50;

  function void stall_check(string knob, int unsigned pct, inout string why);
    if (why == "" && pct > stall_pct_max) begin
      why = $sformatf("%s is %0d%%, above the %0d%% taken as bounded", knob, pct, stall_pct_max);
    end
  endfunction

  // Dispatch to retirement or flush, as composed in the Interface
  // Specification, Section 9.5, or 0 with the reason when a knob lies outside
  // its environment bound
  function int unsigned e2e_bound(output string why);
    int unsigned issue;
    int unsigned pass;
    int unsigned walk;
    int unsigned miss;
    int unsigned done;
    int unsigned drain;
    int unsigned head;
    int unsigned retire;
    int unsigned per_op;

    why = "";
    if (replay_delay_max > REPLAY_FLUSH_MAX) begin
      why = $sformatf("replay_delay_max is %0d, beyond F = %0d", replay_delay_max, REPLAY_FLUSH_MAX);
      return 0;
    end
    stall_check("retire_stall_pct", retire_stall_pct, why);
    stall_check("issue_idle_pct", issue_idle_pct, why);
    stall_check("fill_idle_pct", fill_idle_pct, why);
    stall_check("wr_stall_pct", wr_stall_pct, why);
    stall_check("amo_stall_pct", amo_stall_pct, why);
    if (why != "") return 0;

    // Environment bounds (symbols of Section 9.5)
    issue  = 2 + ((issue_delay_max > data_delay_max) ? issue_delay_max : data_delay_max)
           + stall_cap + LQ_DEPTH + SQ_DEPTH;
    walk   = walk_max + 1;
    miss   = ((fill_long_pct != 0 && fill_long_max > fill_max) ? fill_long_max : fill_max)
           + 1 + stall_cap + mshr_count;
    done   = ((wr_hold_depth > wr_queue_depth) ? wr_hold_depth : wr_queue_depth)
           * (wr_max + line_fetch);
    retire = stall_cap + rob_capacity;

    // Per operation, from the cycle in which it is the oldest LSU operation
    // not retired, largest kind first (a load that crosses a doubleword)
    pass   = 8;
    drain  = 80 + SQ_DEPTH * (stall_cap + done);
    head   = 7 + stall_cap + amo_max;
    per_op = issue + 2 * walk + drain + LQ_DEPTH * (miss + pass) + 2 * miss + 6 * pass
           + 2 * retire + REPLAY_FLUSH_MAX;
    if (issue + walk + 2 * pass + drain + head + retire > per_op) begin
      per_op = issue + walk + 2 * pass + drain + head + retire;
    end
    return (LQ_DEPTH + SQ_DEPTH) * per_op;
  endfunction

  // Every model ready every cycle, for throughput targets
  function void set_ideal();
    disp_slot_pct    = 100;
    gap_max          = 0;
    mispredict_pct   = 0;
    issue_delay_max  = 0;
    data_delay_max   = 0;
    oldest_first_pct = 100;
    issue_idle_pct   = 0;
    retire_stall_pct = 0;
    nuke_permille    = 0;
    tlb_capacity     = TLB_SLOTS;
    tlb_prewarm      = 1;
    ld_miss_pct      = 0;
    fill_idle_pct    = 0;
    wr_stall_pct     = 0;
    wr_min           = 1;
    wr_max           = 1;
    inv_permille     = 0;
    l1d_prewarm      = 1;
  endfunction

  // Back-pressure and random events on every channel
  function void set_stress();
    disp_slot_pct      = 60;
    gap_max            = 3;
    mispredict_pct     = 4;
    issue_delay_max    = 12;
    data_delay_max     = 20;
    oldest_first_pct   = 30;
    issue_idle_pct     = 20;
    retire_stall_pct   = 25;
    nuke_permille      = 3;
    tlb_capacity       = 4;
    walk_min           = 2;
    walk_max           = 25;
    tlb_evict_permille = 5;
    mshr_count         = 2;
    ld_miss_pct        = 25;
    fill_min           = 2;
    fill_max           = 40;
    fill_idle_pct      = 40;
    wr_stall_pct       = 30;
    wr_max             = 6;
    pf_drop_pct        = 30;
    inv_permille       = 20;
    amo_stall_pct      = 40;
  endfunction

endclass
