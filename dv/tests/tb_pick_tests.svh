// =============================================================================
// tb_pick_tests.svh : replay pick under concurrent violations
// =============================================================================

// Port checks on every replay request, and the true violations of the squash
// monitor with invalidations as a second source of requests
class tb_pick_monitor extends tb_squash_monitor;

  mem_model_e  mem_model;
  longint      inv_cycles [line_addr_t][$];
  longint      last_inv;
  longint      first_issue[int];
  longint      miss_passes[int][$];

  int unsigned checked;
  int unsigned head_named;
  int unsigned due;
  int unsigned missed;
  int unsigned by_store;
  int unsigned by_inv;
  int unsigned spurious;
  int unsigned contested;
  int unsigned two_writes;
  int unsigned spared;
  int unsigned inv_beside;
  int unsigned inv_first;
  int unsigned stage_count[string];

  function new(tb_env env, mem_model_e mem_model);
    super.new(env);
    this.mem_model = mem_model;
    last_inv       = -100;
    checked        = 0;
    head_named     = 0;
    due            = 0;
    missed         = 0;
    by_store       = 0;
    by_inv         = 0;
    spurious       = 0;
    contested      = 0;
    two_writes     = 0;
    spared         = 0;
    inv_beside     = 0;
    inv_first      = 0;
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================

  // Runs before the squash monitor's own step, so that a load retired or
  // killed in this cycle is still found by its ROB id
  function void observe_pick(tb_sample_t s, tb_drive_t d);
    if (d.l1d_inv_valid) begin
      inv_cycles[d.l1d_inv_line].push_back(tb_cycle);
      last_inv = tb_cycle;
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      tb_squash_op op;
      if (!(d.ld_issue_valid[p] && s.ld_issue_ready[p])) continue;
      if (!by_lq.exists(d.ld_issue[p].lq_ptr.idx)) continue;
      op = by_lq[d.ld_issue[p].lq_ptr.idx];
      if (!first_issue.exists(op.serial)) first_issue[op.serial] = tb_cycle;
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      foreach (passes[p][i]) begin
        if (passes[p][i].cycle == tb_cycle - 2 && passes[p][i].op != null &&
            d.l1d_ld_rsp_valid[p] && d.l1d_ld_rsp[p].status == L1D_MISS) begin
          miss_passes[passes[p][i].op.serial].push_back(passes[p][i].cycle);
        end
      end
    end
    if (s.replay_valid) check_request(s, d);
    observe(s, d);
  endfunction

  // Rules of the Interface Specification, Section 3.6, and of the
  // Microarchitecture Specification, Sections 7.1 and 9.2. A store violation
  // names a load younger than a store that has not completed, and an RVWMO
  // marked load is younger than a load that has not retired, so neither is
  // the ROB head. Only the RVTSO invalidation squash decides in S2 and can
  // find its load at the head by S3.
  function void check_request(tb_sample_t s, tb_drive_t d);
    tb_squash_op op;
    string       what;
    checked++;
    op = lookup_rob(s.replay_rob_id);
    if (op == null) begin
      tb_error($sformatf("replay request in cycle %0d names rob %0d, which is not live", tb_cycle,
                         s.replay_rob_id));
      return;
    end
    what = $sformatf("replay request in cycle %0d for %s", tb_cycle, op.describe());
    if (op.op.op != OP_LOAD || op.crosses()) begin
      tb_error($sformatf("%s, which reads only at the ROB head", what));
    end
    if (d.flush_valid && tb_killed(op.rob_id, d.flush_rob_id, d.rob_head_id)) begin
      tb_error($sformatf("%s, which the flush from rob %0d of the same cycle kills", what,
                         d.flush_rob_id));
    end
    if (op.rob_id == d.rob_head_id) begin
      head_named++;
      if (!(mem_model == MM_RVTSO && tb_cycle - last_inv <= 4)) begin
        tb_error($sformatf("%s, which is the ROB head", what));
      end
    end
    if (!first_issue.exists(op.serial)) begin
      tb_error($sformatf("%s, which was never issued", what));
    end else if (first_issue[op.serial] > tb_cycle - 3) begin
      tb_error($sformatf("%s, first issued in cycle %0d, after the L0 of any load a search finds",
                         what, first_issue[op.serial]));
    end
  endfunction

  // ===========================================================================
  // After the program
  // ===========================================================================

  // As violation(), but also for a load that a flush killed after S1
  function bit stale(tb_squash_op store, tb_squash_op load, longint cycle);
    tb_squash_op stores[$];
    if (load.op.op != OP_LOAD || load.crosses()) return 0;
    if (load.serial <= store.serial || !load.overlaps(store) || !load.live_at(cycle)) return 0;
    if (load.value_l1 < 0 || load.value_l1 > cycle) return 0;
    stores = near(load, 1);
    foreach (stores[i]) begin
      if (stores[i].serial > store.serial && stores[i].serial < load.serial &&
          stores[i].overlaps(load) && stores[i].addr_cycle >= 0 &&
          stores[i].addr_cycle < load.value_l1) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // The load waited for miss data when the store's address was written, and
  // an invalidation or flush later dropped that data, so its value came from
  // a later pass
  function bit waited_for_miss(tb_squash_op store, tb_squash_op load, longint cycle);
    if (load.op.op != OP_LOAD || load.crosses() || !miss_passes.exists(load.serial)) return 0;
    if (load.serial <= store.serial || !load.overlaps(store)) return 0;
    if (load.wb_cycle >= 0 && load.wb_cycle <= cycle) return 0;
    foreach (miss_passes[load.serial][i]) if (miss_passes[load.serial][i] <= cycle) return 1;
    return 0;
  endfunction

  // An invalidation of the load's line after its first issue
  function bit inv_explains(tb_squash_op op, longint cycle);
    line_addr_t line;
    line = op.pa[PA_W-1:LINE_OFS_W];
    if (!inv_cycles.exists(line) || !first_issue.exists(op.serial)) return 0;
    foreach (inv_cycles[line][i]) begin
      if (inv_cycles[line][i] >= first_issue[op.serial] && inv_cycles[line][i] <= cycle) return 1;
    end
    return 0;
  endfunction

  // An invalidation shown from S1 to S2 of a store written in the cycle
  function bit last_inv_near(longint cycle);
    foreach (inv_cycles[line]) begin
      foreach (inv_cycles[line][i]) begin
        if (inv_cycles[line][i] >= cycle && inv_cycles[line][i] <= cycle + 1) return 1;
      end
    end
    return 0;
  endfunction

  function string stage_at_s2(tb_squash_op load, longint cycle);
    longint stage;
    stage = cycle + 2 - load.value_l1;
    if (stage >= 5) return load.miss_l1 == load.value_l1 ? "LQ after a miss" : "LQ";
    return $sformatf("L%0d", stage);
  endfunction

  // A request is due two cycles after an address write that finds a true
  // violator live in the request cycle, and must name the oldest one or an
  // older load. Every request must be explained by a store of its S1 cycle
  // or by an invalidation of its load's line.
  function void judge();
    tb_squash_op named[longint];
    foreach (requests[i]) named[requests[i].cycle] = requests[i].op;

    foreach (address_writes[cycle]) begin
      tb_squash_op writes [$];
      tb_squash_op oldest;
      bit          seen   [int];
      int unsigned found;
      int unsigned killed;
      writes = address_writes[cycle];
      oldest = null;
      found  = 0;
      killed = 0;
      foreach (writes[k]) begin
        tb_squash_op loads[$];
        loads = near(writes[k], 0);
        foreach (loads[j]) begin
          if (seen.exists(loads[j].serial) || !stale(writes[k], loads[j], cycle)) continue;
          seen[loads[j].serial] = 1'b1;
          found++;
          if (!loads[j].live_at(cycle + 2)) begin
            killed++;
          end else if (oldest == null || loads[j].serial < oldest.serial) begin
            oldest = loads[j];
          end
        end
      end
      if (oldest == null) continue;
      due++;
      if (found > 1) contested++;
      if (writes.size() > 1) two_writes++;
      if (killed > 0) spared++;
      if (last_inv_near(cycle)) inv_beside++;
      if (!stage_count.exists(stage_at_s2(oldest, cycle))) stage_count[stage_at_s2(oldest, cycle)] = 0;
      stage_count[stage_at_s2(oldest, cycle)]++;
      if (!named.exists(cycle + 2)) begin
        missed++;
        tb_error($sformatf(
                 "no replay request in cycle %0d for %s, in %s in S2, which took its value in a pass with L1 in cycle %0d, no later than an older store's S1",
                 cycle + 2,
                 oldest.describe(),
                 stage_at_s2(oldest, cycle),
                 oldest.value_l1
                 ));
      end else if (named[cycle+2] != null && named[cycle+2].serial < oldest.serial &&
                   inv_explains(named[cycle+2], cycle + 2)) begin
        inv_first++;
      end else if (named[cycle+2] != null && named[cycle+2].serial > oldest.serial) begin
        missed++;
        tb_error($sformatf(
                 "replay request in cycle %0d names %s, but the older %s, in %s in S2, also violated (%0d violators, %0d killed)",
                 cycle + 2,
                 named[cycle+2].describe(),
                 oldest.describe(),
                 stage_at_s2(oldest, cycle),
                 found,
                 killed
                 ));
      end
    end

    foreach (requests[i]) begin
      longint      cycle;
      int          verdict;
      tb_squash_op writes[$];
      cycle   = requests[i].cycle - 2;
      verdict = 0;
      if (requests[i].op != null && address_writes.exists(cycle)) begin
        writes = address_writes[cycle];
        foreach (writes[k]) begin
          int one;
          one = violation(writes[k], requests[i].op, cycle);
          if (one == 0 && waited_for_miss(writes[k], requests[i].op, cycle)) one = -1;
          if (one == 1 || (one == -1 && verdict == 0)) verdict = one;
        end
      end
      if (verdict != 0) begin
        by_store++;
      end else if (requests[i].op != null && inv_explains(requests[i].op, requests[i].cycle)) begin
        by_inv++;
      end else begin
        spurious++;
        tb_error($sformatf(
                 "replay request in cycle %0d for %s, which neither a store of cycle %0d nor an invalidation explains",
                 requests[i].cycle,
                 (requests[i].op == null) ? $sformatf("rob %0d", requests[i].rob_id) :
                     requests[i].op.describe(),
                 cycle
                 ));
        explain(requests[i].op, cycle);
      end
    end
  endfunction

  function void report();
    string stages;
    stages = "";
    foreach (stage_count[s]) stages = {stages, $sformatf(" %s %0d,", s, stage_count[s])};
    tb_info($sformatf(
            "replay requests: %0d checked, %0d explained by a store, %0d by an invalidation, %0d spurious, %0d named the ROB head",
            checked,
            by_store,
            by_inv,
            spurious,
            head_named
            ));
    tb_info($sformatf(
            "due: %0d, %0d missed, %0d with several violators, %0d with two address writes, %0d with a violator killed in S2 or S3, %0d with an invalidation in S1 or S2, %0d naming an older load that an invalidation explains",
            due,
            missed,
            contested,
            two_writes,
            spared,
            inv_beside,
            inv_first
            ));
    tb_info($sformatf("oldest violator in S2:%s", stages));
  endfunction

endclass

// One round: two held stores resolve in the same cycle over loads placed
// around them
class tb_pick_round;

  int          blocker;
  int          early;
  int          forward;
  int          store_a;
  int          store_b;
  int          middle;
  bit          middle_held;
  int          loads         [$];
  int          offsets       [$];
  l1d_status_e outcomes      [$];
  int          flush_progs   [$];
  int          flush_offsets [$];
  vaddr_t      inv_va;
  int          inv_offset;
  int unsigned fill_latency;
  int unsigned replay_delay;
  bit          speculative;

  function new();
    blocker     = -1;
    forward     = -1;
    middle      = -1;
    middle_held = 1'b0;
    inv_offset  = -100;
  endfunction

endclass

class tb_pick_tests extends tb_review_tests;

  tb_pick_monitor mon;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "replay_pick_rounds",
      "replay_pick_random":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "replay_pick_rounds": replay_pick_rounds();
      "replay_pick_random": replay_pick_random();
      default:              tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  task automatic start_monitor();
    mon = new(env, mem_model);
    fork
      forever begin
        @(posedge sys.clk_i);
        #0.2ns;
        if (!env.in_reset) mon.observe_pick(env.last_sample, env.last_drive);
      end
    join_none
  endtask

  function bit flush_at(int prog, longint cycle);
    int idx;
    idx = env.rob.find_prog(prog);
    if (idx < 0) return 0;
    env.rob.q[idx].replay_pending = 1'b1;
    env.rob.q[idx].replay_cycle   = cycle;
    return 1;
  endfunction

  // Counters against the monitor, and the cases each run must reach
  task automatic finish_checks(int unsigned due_min, bit need_spared);
    xdata_t violations;
    xdata_t inv_squashes;
    mon.judge();
    mon.report();
    reg_read(REG_CNT_VIOLATIONS, violations);
    reg_read(REG_CNT_INV_SQUASH, inv_squashes);
    if (violations + inv_squashes != xdata_t'(mon.requests.size())) begin
      tb_error($sformatf("CNT_VIOLATIONS %0d and CNT_INV_SQUASH %0d for %0d replay requests",
                         violations, inv_squashes, mon.requests.size()));
    end
    if (mon.store_replays != 0) begin
      tb_error("testbench: a store address was replayed, so the violation count is not exact");
    end
    if (mon.due < due_min) begin
      tb_error($sformatf("%0d due replay requests, fewer than %0d, case not exercised", mon.due,
                         due_min));
    end
    if (mon.contested == 0 || mon.two_writes == 0) begin
      tb_error("no due request with several violators or with two address writes");
    end
    if (need_spared && mon.spared == 0) begin
      tb_error("no due request with a younger violator killed in S2 or S3");
    end
  endtask

  // ===========================================================================
  // Directed rounds
  // ===========================================================================
  // Stores A and B are held and issue together on the two store pipes (S0 in
  // cycle t). The loads of the round are placed by their L0 cycle so that in
  // S2 they sit in the LQ (written back, or waiting for miss data), in L2,
  // L3 or L4 of either pipe, or reach L1 after the search. Each load's first
  // L1D response is chosen (hit, miss or refused). Some loads lie between A
  // and B in program order, an older store F can forward to loads of A's
  // doubleword, and a store M between A and the later loads can forward too
  // or hold them with missing data. Flushes land in S2 and S3, from a load,
  // B, M, A or the load before A, and an eviction of the line of A or B
  // arrives around the search.

  localparam int Offsets[9] = '{-14, -12, -4, -3, -2, -1, 0, 1, 3};

  function mem_size_e pick_size(bit with_byte);
    case (rng.range(0, with_byte ? 3 : 2))
      0:       return SIZE_D;
      1:       return SIZE_W;
      2:       return SIZE_H;
      default: return SIZE_B;
    endcase
  endfunction

  function vaddr_t place(vaddr_t dword, mem_size_e size);
    int unsigned bytes;
    bytes = tb_bytes(size);
    return dword + vaddr_t'(bytes * rng.range(0, 8 / bytes - 1));
  endfunction

  function void add_round_load(tb_pick_round rd, vaddr_t x, vaddr_t y, vaddr_t z,
                              ref int taken[int]);
    mem_size_e size;
    vaddr_t    dword;
    int        offset;
    int        pick;
    pick   = rng.range(0, 99);
    dword  = (pick < 45) ? x : (pick < 75) ? y : z;
    size   = pick_size(1);
    offset = Offsets[rng.range(0, $size(Offsets) - 1)];
    for (int i = 0; i < 16 && taken.exists(offset) && taken[offset] >= 2; i++) begin
      offset = Offsets[rng.range(0, $size(Offsets) - 1)];
    end
    if (!taken.exists(offset)) taken[offset] = 0;
    taken[offset]++;
    rd.loads.push_back(add_load(place(dword, size), 1, size));
    rd.offsets.push_back(offset);
    pick = rng.range(0, 99);
    rd.outcomes.push_back((pick < 50) ? L1D_HIT : (pick < 75) ? L1D_MISS : L1D_REFUSED);
  endfunction

  function tb_pick_round plan_round(int r);
    tb_pick_round rd;
    int           line;
    vaddr_t       x_line;
    vaddr_t       y_line;
    vaddr_t       x;
    vaddr_t       y;
    vaddr_t       z;
    int           taken[int];
    bit           middle_first;
    int           kind;
    int           points[$];
    mem_size_e    size;

    rd     = new();
    line   = r % 64;
    x_line = env.prog.page_va(1) + vaddr_t'(64 * line);
    y_line = env.prog.page_va(2) + vaddr_t'(64 * line);
    x      = x_line + vaddr_t'(8 * rng.range(0, 7));
    y      = y_line + vaddr_t'(8 * rng.range(0, 7));
    z      = x_line + vaddr_t'((x - x_line + 8) % 64);

    // Program order: a held load of another page in half the rounds, an early
    // load of A's line, F, A, loads, B and M in either order, loads. Behind
    // the held load the early load writes back and cannot retire, so an
    // RVTSO squash can name it beside the store violators.
    if (rng.chance(50)) rd.blocker = add_load(env.prog.page_va(0) + vaddr_t'(64 * line), 1);
    rd.early = add_load(z, 0);
    if (rng.chance(50)) rd.forward = add_store(x, 64'h4600_0000_0000_0000 + 64'(r));
    size       = pick_size(0);
    rd.store_a = add_store(place(x, size), 64'h4100_0000_0000_0000 + 64'(r << 8), 1, size);
    repeat (rng.range(0, 3)) add_round_load(rd, x, y, z, taken);
    middle_first = rng.chance(50);
    if (middle_first && rng.chance(35)) rd.middle = add_store(x, 64'h4d00_0000_0000_0000 + 64'(r));
    size       = pick_size(0);
    rd.store_b = add_store(place(rng.chance(30) ? x : y, size),
                           64'h4200_0000_0000_0000 + 64'(r << 8), 1, size);
    if (!middle_first && rng.chance(35)) begin
      rd.middle = add_store(x, 64'h4d00_0000_0000_0000 + 64'(r));
    end
    rd.middle_held = rd.middle >= 0 && rng.chance(50);
    repeat (rng.range(2, 5)) add_round_load(rd, x, y, z, taken);

    // Flushes in S2 (t + 2) and S3 (t + 3) from B, M or a load, a single one
    // from the younger half, or from A or the load before it
    points.push_back(rd.store_b);
    if (rd.middle >= 0) points.push_back(rd.middle);
    foreach (rd.loads[i]) points.push_back(rd.loads[i]);
    points.sort();
    kind = rng.range(0, 11);
    case (kind)
      0, 1, 2: ;
      3, 4, 5, 6: begin
        rd.flush_progs.push_back(points[rng.range(points.size() / 2, points.size() - 1)]);
        rd.flush_offsets.push_back((kind < 5) ? 2 : 3);
      end
      7, 8, 9: begin
        int older;
        int younger;
        older   = rng.range(0, points.size() - 1);
        younger = rng.range(older, points.size() - 1);
        rd.flush_progs.push_back(points[(kind < 9) ? younger : older]);
        rd.flush_offsets.push_back(2);
        rd.flush_progs.push_back(points[(kind < 9) ? older : younger]);
        rd.flush_offsets.push_back(3);
      end
      10: begin
        rd.flush_progs.push_back(rd.store_a);
        rd.flush_offsets.push_back(rng.range(2, 3));
      end
      default: begin
        rd.flush_progs.push_back(rd.early);
        rd.flush_offsets.push_back(rng.range(2, 3));
      end
    endcase

    // Eviction of the line of A or of B, shown to the LSU in cycle t + offset
    if (rng.chance(35)) begin
      rd.inv_va     = rng.chance(60) ? x_line : y_line;
      rd.inv_offset = int'(rng.range(0, 6)) - 2;
    end
    rd.fill_latency = rng.range(3, 24);
    rd.replay_delay = rng.range(1, REPLAY_FLUSH_MAX);
    rd.speculative  = rng.chance(75);
    return rd;
  endfunction

  task automatic run_round(int r, tb_pick_round rd);
    longint t;
    int     last;
    string  what;
    what = $sformatf("round %0d", r);
    last = rd.loads[$];
    foreach (rd.loads[i]) if (rd.loads[i] > last) last = rd.loads[i];

    // Program of the round in the queues
    reg_write(REG_CTRL, rd.speculative ? 64'd2 : 64'd0);
    cfg.fill_min         = rd.fill_latency;
    cfg.fill_max         = rd.fill_latency;
    cfg.replay_delay_max = rd.replay_delay;
    if (rd.middle_held) begin
      env.disp.stop_at = rd.middle + 1;
      wait_dispatched(rd.middle, what);
      void'(set_data_cycle(rd.middle, longint'(Held)));
    end
    env.disp.stop_at = last + 1;
    wait_dispatched(last, what);
    ticks(2);
    env.l1d.forced_rsp.delete();
    foreach (rd.loads[i]) env.l1d.forced_rsp[lq_of(rd.loads[i])] = rd.outcomes[i];

    // Issue and flush cycles
    t = tb_cycle + 18;
    void'(release_issue(rd.store_a, t));
    void'(release_issue(rd.store_b, t));
    if (rd.blocker >= 0) void'(release_issue(rd.blocker, t + 6));
    foreach (rd.loads[i]) void'(release_issue(rd.loads[i], t + longint'(rd.offsets[i])));
    foreach (rd.flush_progs[i]) begin
      void'(flush_at(rd.flush_progs[i], t + longint'(rd.flush_offsets[i])));
    end
    while (tb_cycle < t + 12 && !too_many_errors()) begin
      if (tb_cycle == t + longint'(rd.inv_offset) - 2) invalidate_line(rd.inv_va);
      if (rd.middle_held && tb_cycle == t + 4) void'(set_data_cycle(rd.middle, t + 8));
      tick();
    end
    finish_round(what, 3000);
  endtask

  task automatic replay_pick_rounds();
    tb_pick_round rounds[$];
    int           count;
    directed_cfg();
    build_env();
    start_monitor();
    env.prog.map_data_pages(env.pt, 3, 0);
    count = 200;
    for (int r = 0; r < count; r++) rounds.push_back(plan_round(r));
    start();
    foreach (rounds[r]) begin
      if (too_many_errors()) break;
      run_round(r, rounds[r]);
    end
    finish_program();
    finish_checks(20, 1);
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  // Store and load pairs on the hot lines of two pages and their synonym,
  // issued out of order on both pipes in speculative mode, with misses,
  // refusals (two MSHRs), evictions of the hot lines and random flushes. The
  // ROB flushes within F cycles of each request, so a load killed before it
  // wrote back leaves its request undecided rather than checked.

  task automatic replay_pick_random();
    cfg.set_stress();
    cfg.disp_slot_pct      = 90;
    cfg.gap_max            = 1;
    cfg.mispredict_pct     = 0;
    cfg.issue_delay_max    = 8;
    cfg.data_delay_max     = 12;
    cfg.oldest_first_pct   = 20;
    cfg.issue_idle_pct     = 5;
    cfg.nuke_permille      = 20;
    cfg.replay_delay_max   = REPLAY_FLUSH_MAX;
    cfg.tlb_capacity       = TLB_SLOTS;
    cfg.tlb_prewarm        = 1;
    cfg.tlb_evict_permille = 0;
    cfg.mshr_count         = 2;
    cfg.ld_miss_pct        = 25;
    cfg.fill_min           = 2;
    cfg.fill_max           = 20;
    cfg.inv_permille       = 25;
    build_env();
    start_monitor();
    env.prog.map_data_pages(env.pt, 3, 1);
    env.prog.gen_pairs(1200, cfg.gap_max);
    env.prog.gen_random(600, 1, 1, cfg.gap_max);
    start();
    reg_write(REG_CTRL, 64'd2);
    env.disp.stop_at = env.prog.ops.size();
    run_program(200000);
    drain_and_compare();
    finish_checks(50, 0);
  endtask

endclass
