// =============================================================================
// tb_lq_directed.svh : load queue directed tests
// =============================================================================

class tb_lq_directed extends tb_lq_tests;

  function new(virtual tb_lq_if vif, mem_model_e mem_model, string name, int unsigned seed);
    super.new(vif, mem_model, name, seed);
  endfunction

  virtual task automatic directed(output logic known);
    known = 1'b1;
    case (name)
      "alloc_retire_wrap":        alloc_retire_wrap();
      "flush_walkback":           flush_walkback();
      "violation_oldest":         violation_oldest();
      "violation_forwarded":      violation_forwarded();
      "violation_in_flight":      violation_in_flight();
      "wake_every_reason":        wake_every_reason();
      "wake_level_latency":       wake_level_latency();
      "wake_store_index_reused":  wake_store_index_reused();
      "owed_blocks_index":        owed_blocks_index();
      "inv_miss_wait":            inv_miss_wait();
      "inv_head_exempt":          inv_head_exempt();
      "inv_written_back":         inv_written_back();
      "inv_mark_late_result":     inv_mark_late_result();
      "replay_oldest_first":      replay_oldest_first();
      "late_port_priority":       late_port_priority();
      "barrier_kinds":            barrier_kinds();
      "reset_first_cycle":        reset_first_cycle();
      "violation_parking_loads":  violation_parking_loads();
      "violation_select":         violation_select();
      "mark_other_page":          mark_other_page();
      default:                    known = 1'b0;
    endcase
  endtask

  // ===========================================================================
  // Allocation and retirement
  // ===========================================================================

  // Two full rounds of the ring, so both wrap values are used
  task automatic alloc_retire_wrap();
    int     first;
    int     k;
    longint l0;
    int     step_max = 0;
    lq_ptr_t head_before;

    env.quiet();
    env.knobs.retire = 100;
    for (int round = 0; round < 2; round++) begin
      first = env.alloc_log.size();
      for (int n = 0; n < LQ_DEPTH; n++) void'(add(OP_LOAD, addr(0, n % 4, n % 8), SIZE_D, 1'b0, n % 5 == 0));
      env.auto_retire = 1'b0;
      dispatch();
      check(vif.count == lq_cnt_t'(LQ_DEPTH) && vif.free == '0, "queue not full after 64 allocations");
      check(vif.tail.idx == vif.head.idx && vif.tail.wrap != vif.head.wrap,
            "tail does not meet the head with the other wrap value");
      for (int n = 0; n < LQ_DEPTH; n++) begin
        env.forced[idx(first + n)].push_back(plan(PLAN_HIT));
        env.issue_req[n % 2].push_back(ptr(first + n));
      end
      env.cycles(LQ_DEPTH / 2 + 8);
      env.auto_retire = 1'b1;
      while (vif.count != 0 && env.cycle < 20000) begin
        head_before = vif.head;
        env.step();
        if (int'(lq_age(vif.head, head_before)) > step_max) step_max = int'(lq_age(vif.head, head_before));
      end
    end
    check(step_max == LD_RETIRE_W, $sformatf("at most %0d retired in a cycle, expected 4", step_max));
    check(vif.head == lq_ptr_t'(0) && vif.tail == lq_ptr_t'(0), "pointers not back at zero after 128");
    env.drain(500);
  endtask

  // ===========================================================================
  // Flush and walk-back
  // ===========================================================================

  task automatic flush_walkback();
    int      first;
    lq_ptr_t tail_before;
    int      k;

    env.quiet();
    env.auto_retire = 1'b0;

    // Kill the younger half
    first = env.alloc_log.size();
    for (int n = 0; n < 20; n++) void'(add(OP_LOAD, addr(0, 0, n % 8), SIZE_D, 1'b0, n % 3 == 0));
    dispatch();
    tail_before      = vif.tail;
    env.flush_req    = 1'b1;
    env.flush_req_id = rob(first + 10);
    env.step();
    check(vif.tail == tail_before, "tail moved in the flush cycle");
    env.step();
    check(vif.tail == tail_before, "tail moved before the walk-back cycle ended");
    env.step();
    check(vif.tail == ptr(first + 10), $sformatf("tail %0h after walk-back, expected %0h", vif.tail,
                                                 ptr(first + 10)));

    // Reallocation reuses the killed entries
    k = add(OP_LOAD, addr(0, 1, 0));
    void'(add(OP_LOAD, addr(0, 1, 1)));
    dispatch();
    check(ptr(k) == ptr(first + 10), "first entry after walk-back is not the oldest killed one");

    // Flush in the walk-back cycle of another, second one older
    env.flush_req    = 1'b1;
    env.flush_req_id = rob(first + 8);
    env.step();
    env.flush_req    = 1'b1;
    env.flush_req_id = rob(first + 4);
    env.cycles(4);
    check(vif.tail == ptr(first + 4), "tail after two flushes in a row");

    // Flush with retirement in the same cycle
    for (int n = 0; n < 4; n++) begin
      env.forced[idx(first + n)].push_back(plan(PLAN_HIT));
      env.issue_req[n % 2].push_back(ptr(first + n));
    end
    env.cycles(12);
    env.auto_retire  = 1'b1;
    env.knobs.retire = 100;
    while (env.d_retire == 0 && env.cycle < 20000) begin
      env.flush_req    = 1'b1;
      env.flush_req_id = rob(first + 2);
      env.step();
    end
    env.cycles(4);
    check(vif.count == 0 || vif.count == 1, "entries left after flush with retirement");

    // Kill every entry
    for (int n = 0; n < 30; n++) void'(add(OP_LOAD, addr(1, 0, n % 8)));
    first = env.alloc_log.size() - 30;
    dispatch();
    env.auto_retire  = 1'b0;
    env.flush_req    = 1'b1;
    env.flush_req_id = env.rob[0].rob_id;
    env.cycles(4);
    check(vif.count == 0 && vif.tail == vif.head, "queue not empty after a flush of every entry");
    env.auto_retire = 1'b1;
    env.drain(500);
  endtask

  // ===========================================================================
  // Store violation search
  // ===========================================================================

  // Both store pipes resolve in one cycle. The oldest match is reported, and
  // the younger store trains when both stores find that load.
  task automatic violation_oldest();
    int     s0, s1, older, a, b, c, d;
    longint t;

    env.quiet();
    env.squash_flush = 1'b0;
    older = add(OP_LOAD, addr(0, 0, 0));
    s0    = add(OP_STORE);
    s1    = add(OP_STORE);
    a     = add(OP_LOAD, addr(0, 0, 0));
    b     = add(OP_LOAD, addr(0, 0, 2, 4), SIZE_W);
    c     = add(OP_LOAD, addr(0, 0, 1));
    d     = add(OP_LOAD, addr(0, 0, 1, 2), SIZE_H);
    dispatch();
    issue_wait(older, 0, plan(PLAN_HIT), ST_DONE);
    issue_wait(a, 1, plan(PLAN_HIT), ST_DONE);
    issue_wait(b, 0, plan(PLAN_HIT), ST_DONE);
    issue_wait(c, 1, plan(PLAN_HIT), ST_DONE);
    issue_wait(d, 0, plan(PLAN_HIT), ST_DONE);

    // C and D match store 1 on pipe 0, B matches store 0 on pipe 1
    resolve(0, s1, dw(c), 8'h0c);
    resolve(1, s0, dw(b), 8'hf0);
    t = env.cycle;
    env.cycles(4);
    check(squashes_of(rob(b), t + 2, t + 2) == 1, "oldest violator across the pipes not reported");
    check(squashes(t + 2, t + 2) == 1, "more than one replay request");
    foreach (env.squash_seen[n]) begin
      if (env.squash_cycle[n] == t + 2)
        check(env.squash_seen[n].violation && env.squash_seen[n].train.store_idx == env.sq[sqp(s0).idx].ssit
              && env.squash_seen[n].train.load_idx == env.ent[idx(b)].ssit, "training of the oldest violator");
    end

    // Both stores find A, and the younger store trains
    resolve(0, s0, dw(a), 8'h01);
    resolve(1, s1, dw(a), 8'h80);
    t = env.cycle;
    env.cycles(4);
    check(squashes_of(rob(a), t + 2, t + 2) == 1, "violator found by both pipes not reported");
    foreach (env.squash_seen[n]) begin
      if (env.squash_cycle[n] == t + 2)
        check(env.squash_seen[n].train.store_idx == env.sq[sqp(s1).idx].ssit,
              "younger store does not train when both pipes find the load");
    end
    check(squashes_of(rob(older), 0, env.cycle) == 0, "load older than the store reported");

    // Disjoint bytes of the same doubleword do not match
    resolve(0, s0, dw(b), 8'h0f);
    t = env.cycle;
    env.cycles(4);
    check(squashes(t + 2, t + 2) == 0, "replay request without byte overlap");
    flush_from(a);
    env.drain(800);
  endtask

  task automatic flush_from(int k);
    env.flush_req    = 1'b1;
    env.flush_req_id = rob(k);
    env.step();
  endtask

  // A load that forwarded from the resolving store or a younger one read
  // the right value
  task automatic violation_forwarded();
    int     s0, s1, s2, a, b, c, d;
    longint t;

    env.quiet();
    env.squash_flush = 1'b0;
    s0 = add(OP_STORE);
    s1 = add(OP_STORE);
    s2 = add(OP_STORE);
    a  = add(OP_LOAD, addr(0, 1, 0));
    b  = add(OP_LOAD, addr(0, 1, 0));
    c  = add(OP_LOAD, addr(0, 1, 0));
    d  = add(OP_LOAD, addr(0, 1, 1));
    dispatch();
    issue_wait(a, 0, plan(PLAN_FWD_SQ, WAIT_NONE, sqp(s2)), ST_DONE);
    issue_wait(b, 1, plan(PLAN_FWD_SQ, WAIT_NONE, sqp(s1)), ST_DONE);
    issue_wait(c, 0, plan(PLAN_FWD_SQ, WAIT_NONE, sqp(s0)), ST_DONE);
    issue_wait(d, 1, plan(PLAN_FWD_CSB), ST_DONE);

    // Store 1: A and B excluded, C forwarded from an older store
    resolve(0, s1, dw(a));
    t = env.cycle;
    env.cycles(4);
    check(squashes_of(rob(c), t + 2, t + 2) == 1, "load that forwarded from an older store not reported");

    // Store 2: only A excluded
    resolve(1, s2, dw(a));
    t = env.cycle;
    env.cycles(4);
    check(squashes_of(rob(b), t + 2, t + 2) == 1, "load that forwarded from an older store not reported");
    check(squashes_of(rob(a), 0, env.cycle) == 0, "load that forwarded from the resolving store reported");

    // A CSB forward counts as older
    resolve(0, s1, dw(d));
    t = env.cycle;
    env.cycles(4);
    check(squashes_of(rob(d), t + 2, t + 2) == 1, "load that forwarded from the CSB not reported");
    flush_from(s0);
    env.drain(800);
  endtask

  // Loads found in every stage after L1 (DR-1), and the loads left out
  // because they will search the SQ again. Loads that park after L2 and LRs
  // are covered by violation_parking_loads.
  task automatic violation_in_flight();
    in_flight_case("written back", 0, plan(PLAN_HIT), 1'b1);
    in_flight_case("waiting for miss data", 0, plan(PLAN_MISS), 1'b1);
    in_flight_case("in L4 with a hit", 4, plan(PLAN_HIT), 1'b1);
    in_flight_case("in L3 with a hit", 3, plan(PLAN_HIT), 1'b1);
    in_flight_case("in L2 with a hit", 2, plan(PLAN_HIT), 1'b1);
    in_flight_case("in L4 with a miss", 4, plan(PLAN_MISS), 1'b1);
    in_flight_case("in L2 with a dependence wait", 2, plan(PLAN_WAIT, WAIT_DEP), 1'b0);
    in_flight_case("in L3 with a data wait", 3, plan(PLAN_WAIT, WAIT_DATA), 1'b0);
    in_flight_case("in L4 with a partial overlap", 4, plan(PLAN_WAIT, WAIT_SQ), 1'b0);
    in_flight_case("parked on a CSB entry", 0, plan(PLAN_WAIT, WAIT_CSB, '0, 3), 1'b0);
    in_flight_case("in L3 with a DTLB miss", 3, plan(PLAN_TLB), 1'b0);
    env.drain(800);
  endtask

  task automatic in_flight_case(string what, int stage, plan_t how, logic expect_squash);
    int     s, x, l;
    longint l0;
    longint t;
    longint start = env.cycle;

    env.quiet();
    env.squash_flush = 1'b0;
    env.csb_bits[3]  = 1'b1;
    x = add(OP_LOAD, addr(2, 0, 0));
    s = add(OP_STORE);
    l = add(OP_LOAD, addr(2, 0, 0));
    dispatch();
    issue_wait(x, 0, plan(PLAN_HIT), ST_DONE);
    if (how.kind == PLAN_WAIT && how.reason != WAIT_CSB) how.wait_sq = sqp(s);
    if (stage == 0) begin
      issue(l, 1, how, l0);
      env.cycles(6);
      resolve(0, s, dw(x));
    end else begin
      issue(l, 1, how, l0);
      env.cycles(stage - 2);
      resolve(0, s, dw(x));
    end
    t = env.cycle;
    env.cycles(4);
    check(squashes_of(rob(l), t + 2, t + 2) == (expect_squash ? 1 : 0),
          $sformatf("load %s: replay request %s", what, expect_squash ? "missing" : "not expected"));
    check(squashes_of(rob(x), start, env.cycle) == 0, $sformatf("load %s: older load reported", what));
    flush_from(s);
    env.csb_bits[3] = 1'b0;
    release_all();
    env.cycles(4);
  endtask

  function void release_all();
    foreach (env.fills[n]) env.fill_release[env.fills[n].id] = 1'b1;
  endfunction

  // A load that takes no data in its pass, or an LR, leaves the search, and
  // the next-oldest violator is reported instead (DR-21)
  task automatic violation_parking_loads();
    parking_case("LR parked for the ROB head", 0, plan(PLAN_HEAD), 1'b0);
    parking_case("load in L2 that parks in L3", 2, plan(PLAN_WAIT, WAIT_DATA), 1'b0);
    parking_case("load in L3 that the L1D refuses", 3, plan(PLAN_REFUSE), 1'b0);
    parking_case("load in L3 whose hit is dropped", 3, plan(PLAN_HIT), 1'b1);
    flush_in_s3();
    env.drain(800);
  endtask

  task automatic parking_case(string what, int stage, plan_t how, logic inv_in_l3);
    int     h, s, p, v;
    longint l0;
    longint t;
    longint start = env.cycle;
    logic   lr = how.kind == PLAN_HEAD;

    env.quiet();
    env.squash_flush = 1'b0;
    env.csb_bits[3]  = 1'b1;

    // An LR is the only match, because a younger load would wait behind it
    h = add(OP_LOAD, addr(11, 3, 0));
    s = add(OP_STORE);
    p = add(lr ? OP_LR : OP_LOAD, addr(11, 0, 0));
    v = add(OP_LOAD, addr(11, lr ? 2 : 0, 0));
    dispatch();
    issue_wait(h, 0, plan(PLAN_WAIT, WAIT_CSB, '0, 3), ST_PARK);
    if (!lr) issue_wait(v, 1, plan(PLAN_HIT), ST_DONE);
    how.wait_sq = sqp(s);
    issue(p, 0, how, l0);
    if (stage == 0) begin
      wait_state(p, ST_PARK, 10);
    end else begin
      env.cycles(stage - 2);
    end
    resolve(1, s, dw(p));
    env.step();
    if (inv_in_l3) inv(env.entry_line(idx(p)));
    t = env.cycle;
    env.cycles(4);
    check(squashes_of(rob(p), t, t + 1) == 0, $sformatf("%s: reported as a violator", what));
    if (!lr)
      check(squashes_of(rob(v), t + 1, t + 1) == 1, $sformatf("%s: next-oldest violator not reported", what));
    flush_from(s);
    env.csb_bits[3] = 1'b0;
    release_all();
    env.cycles(4);
  endtask

  // Candidate roles
  typedef enum int {
    R_L2_0,
    R_L2_1,
    R_L3_0,
    R_L3_1,
    R_LQ
  } role_e;

  typedef role_e  role_order_t[5];
  typedef plan_e  role_plan_t [4];

  // Loads in L2 and L3 of both pipes and a written-back load match one store
  // in the same S2 cycle. The took-data flags of the two L2 passes differ in
  // most cases, and each of the five candidates wins in at least one.
  task automatic violation_select();
    select_case("L2 pipe 0 refused, L2 pipe 1 hit", '{R_L2_0, R_L2_1, R_L3_0, R_L3_1, R_LQ},
                '{PLAN_REFUSE, PLAN_HIT, PLAN_HIT, PLAN_HIT}, R_L2_1);
    select_case("L2 pipe 1 waits, L2 pipe 0 misses", '{R_L2_1, R_L2_0, R_L3_0, R_L3_1, R_LQ},
                '{PLAN_MISS, PLAN_WAIT, PLAN_HIT, PLAN_HIT}, R_L2_0);
    select_case("both L2 loads take data", '{R_L2_1, R_L2_0, R_L3_0, R_L3_1, R_LQ},
                '{PLAN_HIT, PLAN_MISS, PLAN_HIT, PLAN_HIT}, R_L2_1);
    select_case("no L2 load takes data", '{R_L2_0, R_L2_1, R_L3_0, R_L3_1, R_LQ},
                '{PLAN_REFUSE, PLAN_WAIT, PLAN_HIT, PLAN_HIT}, R_L3_0);
    select_case("no L2 load takes data, L3 pipe 0 refused", '{R_L2_1, R_L2_0, R_L3_0, R_L3_1, R_LQ},
                '{PLAN_WAIT, PLAN_REFUSE, PLAN_REFUSE, PLAN_HIT}, R_L3_1);
    select_case("L3 pipe 1 older than L3 pipe 0", '{R_L2_0, R_L2_1, R_L3_1, R_L3_0, R_LQ},
                '{PLAN_REFUSE, PLAN_WAIT, PLAN_HIT, PLAN_HIT}, R_L3_1);
    select_case("written-back load after two L2 loads", '{R_L2_0, R_L2_1, R_LQ, R_L3_0, R_L3_1},
                '{PLAN_WAIT, PLAN_REFUSE, PLAN_HIT, PLAN_HIT}, R_LQ);
    select_case("written-back load oldest", '{R_LQ, R_L2_0, R_L2_1, R_L3_0, R_L3_1},
                '{PLAN_HIT, PLAN_REFUSE, PLAN_HIT, PLAN_HIT}, R_LQ);
    select_case("flush in S3 kills the L2 pipe 1 winner", '{R_L2_0, R_L2_1, R_L3_0, R_L3_1, R_LQ},
                '{PLAN_REFUSE, PLAN_HIT, PLAN_HIT, PLAN_HIT}, -1, 3, R_L2_1);
    select_case("flush in S3 behind an L3 load", '{R_L3_0, R_L2_0, R_L2_1, R_L3_1, R_LQ},
                '{PLAN_REFUSE, PLAN_HIT, PLAN_HIT, PLAN_HIT}, R_L3_0, 3, R_L2_1);
    select_case("flush in S2 kills the L2 pipe 1 winner", '{R_L2_0, R_L2_1, R_L3_0, R_L3_1, R_LQ},
                '{PLAN_REFUSE, PLAN_HIT, PLAN_HIT, PLAN_HIT}, -1, 2, R_L2_1);
    select_case("flush in S2 behind an L3 load", '{R_L3_0, R_L2_0, R_L2_1, R_L3_1, R_LQ},
                '{PLAN_HIT, PLAN_REFUSE, PLAN_HIT, PLAN_HIT}, R_L3_0, 2, R_L2_0);
    env.drain(800);
  endtask

  // Order lists the roles from the oldest load, and how gives the plan of the
  // four pipe roles. A flush in S2 or S3 (flush_stage) starts at flush_role.
  task automatic select_case(string what, role_order_t order, role_plan_t how, int winner,
                             int flush_stage = 0, int flush_role = 0);
    int     h, s;
    int     k[5];
    plan_t  pass_plan[4];
    role_e  expected;
    longint t;

    env.quiet();
    env.squash_flush = 1'b0;
    env.csb_bits[3]  = 1'b1;

    // The parked load at the head keeps the written-back load from retiring
    h = add(OP_LOAD, addr(13, 3, 0));
    s = add(OP_STORE);
    foreach (order[n]) k[order[n]] = add(OP_LOAD, addr(13, 0, 0));
    dispatch();
    issue_wait(h, 0, plan(PLAN_WAIT, WAIT_CSB, '0, 3), ST_PARK);
    issue_wait(k[R_LQ], 1, plan(PLAN_HIT), ST_DONE);

    foreach (how[r]) begin
      pass_plan[r] = (how[r] == PLAN_WAIT) ? plan(PLAN_WAIT, WAIT_DATA, sqp(s)) : plan(how[r]);
    end
    issue_pair(k[R_L3_0], pass_plan[R_L3_0], k[R_L3_1], pass_plan[R_L3_1]);
    issue_pair(k[R_L2_0], pass_plan[R_L2_0], k[R_L2_1], pass_plan[R_L2_1]);
    resolve(0, s, dw(k[R_LQ]));
    t = env.cycle;

    env.step();
    if (flush_stage == 2) begin
      env.flush_req    = 1'b1;
      env.flush_req_id = rob(k[flush_role]);
    end
    env.step();
    if (flush_stage == 3) begin
      env.flush_req    = 1'b1;
      env.flush_req_id = rob(k[flush_role]);
    end
    env.cycles(3);

    if (winner < 0) begin
      check(squashes(t + 2, t + 2) == 0, $sformatf("%s: replay request not expected", what));
    end else begin
      expected = role_e'(winner);
      check(squashes(t + 2, t + 2) == 1 && squashes_of(rob(k[winner]), t + 2, t + 2) == 1,
            $sformatf("%s: %s not reported", what, expected.name()));
    end
    flush_from(s);
    env.csb_bits[3] = 1'b0;
    release_all();
    env.cycles(4);
  endtask

  // Issue two loads to the two pipes in the same cycle
  task automatic issue_pair(int k0, plan_t how0, int k1, plan_t how1);
    longint l0 [LD_PIPES];

    env.forced[idx(k0)].push_back(how0);
    env.forced[idx(k1)].push_back(how1);
    env.issue_req[0].push_back(ptr(k0));
    env.issue_req[1].push_back(ptr(k1));
    l0 = '{-1, -1};
    for (int n = 0; n < 20 && (l0[0] < 0 || l0[1] < 0); n++) begin
      env.step();
      if (env.pipe[0][0].valid && env.pipe[0][0].ptr == ptr(k0)) l0[0] = env.cycle - 1;
      if (env.pipe[1][0].valid && env.pipe[1][0].ptr == ptr(k1)) l0[1] = env.cycle - 1;
    end
    check(l0[0] >= 0 && l0[0] == l0[1], $sformatf("operations %0d and %0d not issued together", k0, k1));
  endtask

  // A flush in the S3 cycle that kills the violator leaves no request
  task automatic flush_in_s3();
    int     s, v;
    longint t;

    env.quiet();
    env.squash_flush = 1'b0;
    s = add(OP_STORE);
    v = add(OP_LOAD, addr(11, 1, 0));
    dispatch();
    issue_wait(v, 1, plan(PLAN_HIT), ST_DONE);
    resolve(0, s, dw(v));
    env.cycles(2);
    env.flush_req    = 1'b1;
    env.flush_req_id = rob(v);
    t = env.cycle;
    env.cycles(3);
    check(squashes_of(rob(v), t, t) == 0, "request names a load that the flush of its cycle kills");
  endtask

  // The marked-load check compares the physical doubleword (DR-24)
  task automatic mark_other_page();
    int     h, v;
    longint t;

    env.quiet();
    env.squash_flush = 1'b0;
    env.csb_bits[6] = 1'b1;
    h = add(OP_LOAD, addr(12, 0, 0));
    v = add(OP_LOAD, addr(13, 0, 0));
    dispatch();
    issue_wait(h, 0, plan(PLAN_WAIT, WAIT_CSB, '0, 6), ST_PARK);
    issue_wait(v, 1, plan(PLAN_HIT), ST_DONE);
    t = env.cycle;
    inv(env.entry_line(idx(v)));
    env.cycles(4);
    check(squashes_of(rob(v), t, env.cycle) == (mem_model == MM_RVTSO ? 1 : 0),
          "squash at the invalidation");
    if (mem_model == MM_RVWMO) begin
      t = env.cycle;
      env.csb_bits[6] = 1'b0;
      env.cycles(12);
      check(squashes_of(rob(v), t, env.cycle) == 0,
            "older load of another page with the same offset squashed a marked load");
    end
    env.csb_bits[6] = 1'b0;
    env.cycles(10);
    flush_from(v);
    env.drain(300);
  endtask

  // ===========================================================================
  // Waits and wakes
  // ===========================================================================

  typedef enum int {
    EV_RESOLVE,
    EV_ADDR,
    EV_DATA,
    EV_LEAVE,
    EV_CSB,
    EV_REFILL,
    EV_MSHR
  } event_e;

  // Every reason wakes on its own event, after the park and between the L1
  // read and the L4 park (DR-2)
  task automatic wake_every_reason();
    for (bit during = 1'b0;; during = 1'b1) begin
      wake_case("dependence", plan(PLAN_WAIT, WAIT_DEP), EV_RESOLVE, during);
      wake_case("dependence, store leaves", plan(PLAN_WAIT, WAIT_DEP), EV_LEAVE, during);
      wake_case("address", plan(PLAN_WAIT, WAIT_ADDR), EV_ADDR, during);
      wake_case("data", plan(PLAN_WAIT, WAIT_DATA), EV_DATA, during);
      wake_case("data, store leaves", plan(PLAN_WAIT, WAIT_DATA), EV_LEAVE, during);
      wake_case("partial overlap", plan(PLAN_WAIT, WAIT_SQ), EV_LEAVE, during);
      wake_case("CSB entry", plan(PLAN_WAIT, WAIT_CSB), EV_CSB, during);
      wake_case("DTLB miss", plan(PLAN_TLB), EV_REFILL, during);
      wake_case("refused", plan(PLAN_REFUSE), EV_MSHR, during);
      if (during) break;
    end
    wake_barrier();
    wake_miss_and_head();
    env.drain(800);
  endtask

  task automatic wake_case(string what, plan_t how, event_e event_kind, logic during);
    int     x, l;
    longint l0;
    longint t;

    env.quiet();
    x = add(OP_STORE);
    l = add(OP_LOAD, addr(3, 0, 0));
    dispatch();
    env.csb_bits[5] = 1'b1;
    env.sq[sqp(x).idx].addr_valid = 1'b1;
    how.wait_sq  = sqp(x);
    how.wait_csb = 5;
    issue(l, 0, how, l0);
    if (during) begin
      env.cycles(1);
      apply_event(x, event_kind);
      env.step();
      wait_state(l, ST_PARK, 10);
      t = env.cycle;
    end else begin
      wait_state(l, ST_PARK, 10);
      env.cycles(8);
      check(replay_at(l, l0 + 1) < 0, $sformatf("%s: replayed before its wake event", what));
      t = env.cycle;
      apply_event(x, event_kind);
      env.step();
    end
    env.cycles(8);
    check(replay_at(l, t) >= 0, $sformatf("%s%s: not replayed after its wake event", what,
                                          during ? " in the pass" : ""));
    env.csb_bits[5] = 1'b0;
    env.sq[sqp(x).idx].data_valid = 1'b1;
    env.sq[sqp(x).idx].set_resolved = 1'b1;
    env.drain(300);
  endtask

  function void apply_event(int x, event_e event_kind);
    int i = int'(sqp(x).idx);
    case (event_kind)
      EV_RESOLVE: begin
        env.sq[i].data_valid   = 1'b1;
        env.sq[i].set_resolved = 1'b1;
      end
      EV_ADDR:    env.addr_req = 1'b1;
      EV_DATA:    env.sq[i].data_valid = 1'b1;
      EV_LEAVE:   env.sq[i].valid = 1'b0;
      EV_CSB:     env.csb_bits[5] = 1'b0;
      EV_REFILL:  env.refill_req = 1'b1;
      default:    env.mshr_req = 1'b1;
    endcase
  endfunction

  // A barrier wakes its loads when the ordering unit finishes it
  task automatic wake_barrier();
    int     f, l;
    longint l0;
    longint t;

    env.quiet();
    env.auto_order = 1'b0;
    f = add(OP_FENCE);
    l = add(OP_LOAD, addr(3, 1, 0));
    dispatch();
    check(vif.barrier.valid && vif.barrier.lq_ptr == ptr(f), "fence not shown as the barrier");
    issue(l, 1, plan(PLAN_HIT), l0);
    wait_state(l, ST_PARK, 10);
    check(env.ent[idx(l)].reason == WAIT_BARRIER, "load younger than the barrier not parked on it");
    env.cycles(6);
    check(replay_at(l, l0 + 1) < 0, "barrier load replayed before the barrier finished");
    t = env.cycle;
    env.auto_order = 1'b1;
    wait_state(f, ST_DONE, 40);
    env.cycles(8);
    check(replay_at(l, t) >= 0, "barrier load not replayed after the barrier finished");
    env.drain(300);
  endtask

  // Miss data, and a park for the ROB head
  task automatic wake_miss_and_head();
    int     h, r, l;
    longint l0;

    env.quiet();
    env.csb_bits[9] = 1'b1;
    h = add(OP_LOAD, addr(3, 2, 0));
    l = add(OP_LOAD, addr(3, 2, 2), SIZE_W);
    r = add(OP_LR, addr(3, 2, 1));
    dispatch();
    issue_wait(h, 0, plan(PLAN_WAIT, WAIT_CSB, '0, 9), ST_PARK);
    issue_wait(l, 0, plan(PLAN_MISS), ST_PARK);
    issue_wait(r, 1, plan(PLAN_HEAD), ST_PARK);
    l0 = env.cycle;
    env.cycles(20);
    check(replay_at(r, l0) < 0, "LR parked for the ROB head was replayed");
    release_fill(l);
    env.cycles(6);
    check(late_of(rob(l), l0) == 1, "miss data not written back on the late port");
    check(replay_at(l, l0) < 0, "load replayed after its miss data");
    env.csb_bits[9] = 1'b0;
    env.drain(300);
  endtask

  // A level that already holds at the park makes the entry ready in the
  // next cycle, so its replay is shown one cycle after that
  task automatic wake_level_latency();
    int     l;
    longint l0;
    longint park;
    longint seen;

    env.quiet();
    l = add(OP_LOAD, addr(3, 3, 0));
    dispatch();
    env.csb_bits[4] = 1'b1;
    issue(l, 0, plan(PLAN_WAIT, WAIT_CSB, '0, 4), l0);
    env.cycles(1);
    env.csb_bits[4] = 1'b0;
    wait_state(l, ST_PARK, 10);
    park = env.ent[idx(l)].park_cycle;
    env.cycles(8);
    seen = replay_at(l, park);
    check(seen >= 0 && seen <= park + 2,
          $sformatf("parked in cycle %0d on a holding condition, replayed in cycle %0d, expected by %0d",
                    park, seen, park + 2));
    env.drain(300);
  endtask

  // The waited-for store leaves in the load's L2 and its SQ index is taken by
  // a younger store before the park, with the SQ head already past the
  // load's sq_tail. The store is gone, so the load must wake.
  task automatic wake_store_index_reused();
    int      x, l;
    longint  l0;
    longint  park;
    sq_ptr_t gone;
    sq_ptr_t next;

    env.quiet();
    x = add(OP_STORE);
    l = add(OP_LOAD, addr(3, 3, 1));
    dispatch();
    gone = sqp(x);
    issue(l, 0, plan(PLAN_WAIT, WAIT_SQ, gone), l0);
    env.cycles(1);

    // Store X leaves in L2
    env.sq[gone.idx].valid = 1'b0;
    env.step();
    env.step();

    // Younger stores fill the SQ, the last one in X's index
    next = sq_ptr_add(gone, 1);
    for (int n = 0; n < SQ_DEPTH; n++) begin
      sq_ptr_t young = sq_ptr_add(next, n);
      env.sq[young.idx] = '{valid: 1'b1, ptr: young, rob_id: '0, store_only: 1'b1,
                            lq_tail: env.m_tail, ssit: '0, default: '0};
    end
    env.sq_head_q = next;
    env.sq_tail_q = sq_ptr_add(next, SQ_DEPTH);
    wait_state(l, ST_PARK, 10);
    park = env.ent[idx(l)].park_cycle;
    env.cycles(10);
    check(replay_at(l, park) >= 0, "load parked on a store that left was not replayed after its index was reused");

    for (int n = 0; n < SQ_DEPTH; n++) env.sq[n].valid = 1'b0;
    env.sq_tail_q = env.sq_head_q;
    env.drain(300);
  endtask

  // ===========================================================================
  // Response-owed bits (DR-3)
  // ===========================================================================

  task automatic owed_blocks_index();
    int     a, b;
    longint l0;
    longint t;

    env.quiet();
    a = add(OP_LOAD, addr(4, 0, 0));
    dispatch();
    issue_wait(a, 0, plan(PLAN_MISS), ST_PARK);
    env.step();
    check(vif.owed[idx(a)], "miss does not set the owed bit");

    // The index is reused while the killed load's miss data is owed
    flush_from(a);
    env.cycles(3);
    b = add(OP_LOAD, addr(4, 1, 0));
    dispatch();
    check(ptr(b) == ptr(a), "new load does not reuse the killed entry");
    check(vif.owed[idx(b)], "owed bit cleared by the flush");
    issue_wait(b, 1, plan(PLAN_HIT), ST_PARK);
    check(env.ent[idx(b)].reason == WAIT_MSHR && env.ent[idx(b)].blocked, "owed index did not park");
    t = env.cycle;
    env.cycles(10);
    check(replay_at(b, t) < 0, "blocked load replayed while the index is owed");

    // The killed load's miss data clears the bit and is not written back
    release_fill(a);
    env.cycles(10);
    check(!vif.owed[idx(b)], "owed bit not cleared by the miss data");
    check(late_of(rob(b), t) == 0, "stale miss data written back for the new load");
    check(replay_at(b, t) >= 0, "blocked load not replayed once the owed bit cleared");
    env.drain(300);
  endtask

  // ===========================================================================
  // Invalidations
  // ===========================================================================

  // A load waiting for miss data drops it and replays (DR-4)
  task automatic inv_miss_wait();
    int     h, a, b, c;
    longint t;

    env.quiet();
    env.csb_bits[2] = 1'b1;
    h = add(OP_LOAD, addr(5, 0, 0));
    a = add(OP_LOAD, addr(5, 1, 0));
    b = add(OP_LOAD, addr(5, 2, 0));
    c = add(OP_LOAD, addr(5, 3, 0));
    dispatch();
    issue_wait(h, 0, plan(PLAN_WAIT, WAIT_CSB, '0, 2), ST_PARK);
    issue_wait(a, 1, plan(PLAN_MISS), ST_PARK);
    issue_wait(b, 0, plan(PLAN_MISS), ST_PARK);
    issue_wait(c, 1, plan(PLAN_MISS), ST_PARK);
    env.cycles(2);
    t = env.cycle;

    // Invalidation before the miss data
    inv(env.entry_line(idx(a)));
    env.cycles(3);
    release_fill(a);
    env.cycles(8);
    check(late_of(rob(a), t) == 0, "miss data written back after an invalidation of its line");
    check(replay_at(a, t) >= 0, "load not replayed after its miss data was dropped");

    // Invalidation in the cycle of the miss data
    t = env.cycle;
    release_fill(b);
    inv(env.entry_line(idx(b)));
    env.cycles(8);
    check(late_of(rob(b), t) == 0, "miss data written back with an invalidation in the same cycle");
    check(replay_at(b, t) >= 0, "load not replayed after an invalidation with its miss data");

    // Another line does not disturb it
    t = env.cycle;
    inv({env.translate(52'h15), 6'd7});
    env.cycles(2);
    release_fill(c);
    env.cycles(6);
    check(late_of(rob(c), t) == 1, "miss data not written back after an invalidation of another line");
    env.csb_bits[2] = 1'b0;
    env.drain(300);
  endtask

  function void inv(line_addr_t line);
    env.inv_req      = 1'b1;
    env.inv_req_line = line;
  endfunction

  // The ROB-head load keeps its miss data and is never squashed (DR-18)
  task automatic inv_head_exempt();
    int     a, d, e;
    longint t;

    env.quiet();
    a = add(OP_LOAD, addr(6, 0, 0));
    dispatch();
    issue_wait(a, 0, plan(PLAN_MISS), ST_PARK);
    t = env.cycle;
    for (int n = 0; n < 10; n++) begin
      inv(env.entry_line(idx(a)));
      env.step();
    end
    release_fill(a);
    inv(env.entry_line(idx(a)));
    env.cycles(6);
    check(late_of(rob(a), t) == 1, "ROB-head load did not use its miss data");
    check(squashes_of(rob(a), t, env.cycle) == 0, "ROB-head load squashed");
    env.drain(300);

    // A written-back head load is not squashed, a younger one is (RVTSO)
    env.auto_retire = 1'b0;
    d = add(OP_LOAD, addr(6, 1, 0));
    e = add(OP_LOAD, addr(6, 1, 1));
    dispatch();
    issue_wait(d, 0, plan(PLAN_HIT), ST_DONE);
    issue_wait(e, 1, plan(PLAN_HIT), ST_DONE);
    t = env.cycle;
    inv(env.entry_line(idx(d)));
    env.cycles(4);
    check(squashes_of(rob(d), t, env.cycle) == 0, "written-back ROB-head load squashed");
    check(squashes_of(rob(e), t, env.cycle) == (mem_model == MM_RVTSO ? 1 : 0),
          "younger written-back load after an invalidation");
    env.auto_retire = 1'b1;
    env.drain(300);
  endtask

  // Written-back loads after an invalidation, per build
  task automatic inv_written_back();
    int     h, o1, o2, a, b;
    longint t;

    env.quiet();
    env.squash_flush = 1'b0;
    env.csb_bits[6] = 1'b1;
    env.csb_bits[7] = 1'b1;
    h  = add(OP_LOAD, addr(7, 3, 0));
    o1 = add(OP_LOAD, addr(7, 0, 1));
    o2 = add(OP_LOAD, addr(7, 0, 0, 4), SIZE_W);
    a  = add(OP_LOAD, addr(7, 0, 0));
    b  = add(OP_LOAD, addr(7, 0, 0, 6), SIZE_H);
    dispatch();
    issue_wait(h, 0, plan(PLAN_WAIT, WAIT_CSB, '0, 6), ST_PARK);
    issue_wait(o1, 1, plan(PLAN_WAIT, WAIT_CSB, '0, 6), ST_PARK);
    issue_wait(o2, 0, plan(PLAN_WAIT, WAIT_CSB, '0, 7), ST_PARK);
    issue_wait(a, 1, plan(PLAN_HIT), ST_DONE);
    issue_wait(b, 0, plan(PLAN_HIT), ST_DONE);
    t = env.cycle;
    inv(env.entry_line(idx(a)));
    env.cycles(6);
    if (mem_model == MM_RVTSO) begin
      check(squashes_of(rob(a), t + 1, t + 1) == 1, "oldest written-back load not squashed");
      check(squashes(t, env.cycle) == 1, "more than one squash for one invalidation");
    end else begin
      check(squashes(t, env.cycle) == 0, "RVWMO squashed at the invalidation");

      // An older load of other bytes in the line leaves the marks alone
      t = env.cycle;
      env.csb_bits[6] = 1'b0;
      env.cycles(10);
      check(squashes(t, env.cycle) == 0, "older load without byte overlap squashed a marked load");

      // An older load of the same bytes squashes the oldest marked one
      t = env.cycle;
      env.csb_bits[7] = 1'b0;
      env.cycles(10);
      check(squashes_of(rob(a), t, env.cycle) == 1, "older overlapping load did not squash the marked load");
      check(squashes_of(rob(b), t, env.cycle) == 0, "younger marked load reported before the oldest");
    end
    env.csb_bits[6] = 1'b0;
    env.csb_bits[7] = 1'b0;
    env.cycles(10);
    flush_from(a);
    env.drain(300);
  endtask

  // Miss data for the head load in the cycle of an invalidation that marks a
  // younger load of the same bytes
  task automatic inv_mark_late_result();
    mark_late_case(1'b1);
    mark_late_case(1'b0);
  endtask

  task automatic mark_late_case(bit ahead);
    int     a, b;
    longint t;
    string  when;

    env.quiet();
    env.squash_flush = 1'b0;
    a = add(OP_LOAD, addr(8, 0, 0));
    b = add(OP_LOAD, addr(8, 0, 0));
    dispatch();
    issue_wait(a, 0, plan(PLAN_MISS), ST_PARK);
    issue_wait(b, 1, plan(PLAN_HIT), ST_DONE);
    env.cycles(2);
    t = env.cycle;
    inv(env.entry_line(idx(a)));
    if (ahead) env.step();
    release_fill(a);
    env.cycles(6);
    check(late_of(rob(a), t) == 1, "ROB-head load did not write back its miss data");
    when = ahead ? "invalidation one cycle ahead" : "invalidation in the same cycle";
    check(squashes_of(rob(b), t, t + 4) == 1,
          {"younger load of the same bytes not squashed after the head load's late result, ", when});
    flush_from(b);
    env.drain(300);
  endtask

  // ===========================================================================
  // Replay select
  // ===========================================================================

  // Many loads woken in one cycle replay in every cycle, oldest first, across
  // the wrap of the ring
  task automatic replay_oldest_first();
    int     first;
    longint t;
    int     last_age;
    int     per_cycle;
    longint last_cycle;

    env.quiet();
    for (int n = 0; n < 40; n++) void'(add(OP_LOAD, addr(0, 0, n % 8)));
    dispatch();
    for (int n = 0; n < 40; n++) begin
      env.forced[idx(n)].push_back(plan(PLAN_HIT));
      env.issue_req[n % 2].push_back(ptr(n));
    end
    env.drain(400);

    env.csb_bits[1] = 1'b1;
    first = env.alloc_log.size();
    for (int n = 0; n < 40; n++) void'(add(OP_LOAD, addr(1, 0, n % 8)));
    dispatch();
    for (int n = 0; n < 40; n++) begin
      env.forced[idx(first + n)].push_back(plan(PLAN_WAIT, WAIT_CSB, '0, 1));
      env.issue_req[n % 2].push_back(ptr(first + n));
    end
    env.cycles(40);
    t = env.cycle;
    env.csb_bits[1] = 1'b0;
    env.cycles(30);

    last_age   = -1;
    per_cycle  = 0;
    last_cycle = -1;
    foreach (env.replay_seen[n]) begin
      int a;
      if (env.replay_cycle[n] < t) continue;
      a = int'(lq_age(env.replay_seen[n], ptr(first)));
      check(a > last_age, $sformatf("replay of age %0d after age %0d", a, last_age));
      last_age = a;
      // The issue port cap allows one or two replays a cycle, never none
      if (env.replay_cycle[n] != last_cycle) begin
        check(last_cycle < 0 || env.replay_cycle[n] == last_cycle + 1,
              "a cycle without a replay while loads were ready");
        per_cycle  = 0;
        last_cycle = env.replay_cycle[n];
      end
      per_cycle++;
      check(per_cycle <= LD_PIPES, "more replays in a cycle than pipes");
    end
    check(last_age == 39, $sformatf("youngest replayed load has age %0d, expected 39", last_age));
    env.drain(400);
  endtask

  // ===========================================================================
  // Late port
  // ===========================================================================

  // A result of the ordering unit goes first, miss data waits for the port
  task automatic late_port_priority();
    int     r, l;
    longint t;
    logic [63:0] data;

    env.quiet();
    env.auto_order = 1'b0;
    l = add(OP_LOAD, addr(9, 1, 0, 3), SIZE_B);
    r = add(OP_LR, addr(9, 0, 0));
    dispatch();
    issue_wait(l, 1, plan(PLAN_MISS), ST_PARK);
    issue_wait(r, 0, plan(PLAN_HEAD), ST_PARK);

    // Both ask for the late port in the same cycle
    foreach (env.fills[n]) if (env.fills[n].id == lq_idx_t'(idx(l))) env.fills[n].data = 64'h0000_0000_8000_0000;
    env.order_req.valid     = 1'b1;
    env.order_req.busy      = 1'b1;
    env.order_req.wb.pdst   = 8'h5a;
    env.order_req.wb.rob_id = rob(r);
    env.order_req.wb.data   = 64'h1234;
    env.order_state         = 1;
    release_fill(l);
    t = env.cycle;

    // The result is granted at once. The ROB head is the load, so no done mark follows.
    env.step();
    env.order_state = 0;
    env.order_req   = '0;
    env.cycles(5);
    check(late_of(rob(r), t) == 1, "ordering unit result not written back");
    foreach (env.late_seen[n]) begin
      if (env.late_cycle[n] >= t && env.late_seen[n].rob_id == rob(r))
        check(env.late_seen[n].data == 64'h1234 && env.late_seen[n].pdst == 8'h5a, "ordering unit result payload");
      if (env.late_cycle[n] >= t && env.late_seen[n].rob_id == rob(l)) begin
        data = rd_unsigned(l) ? 64'h80 : 64'hffff_ffff_ffff_ff80;
        check(env.late_seen[n].data == data, $sformatf("byte load data %016h, expected %016h",
                                                       env.late_seen[n].data, data));
      end
    end
    check(late_of(rob(l), t) == 1, "miss data not written back after the ordering unit result");
    env.auto_order = 1'b1;
    env.drain(300);
  endtask

  function logic rd_unsigned(int k);
    return env.ent[idx(k)].slot.is_unsigned;
  endfunction

  // ===========================================================================
  // Barriers
  // ===========================================================================

  task automatic barrier_kinds();
    int f_w, f_r, lr0, lr1, amo0, f_tso, f_i;
    logic tso = mem_model == MM_RVTSO;

    env.quiet();
    env.auto_order = 1'b0;
    f_w   = add(OP_FENCE);
    env.script_slots[env.script_slots.size() - 1].fence_succ = 4'b0001;
    lr0   = add(OP_LR, addr(10, 0, 0), SIZE_D, 1'b0);
    lr1   = add(OP_LR, addr(10, 0, 1), SIZE_D, 1'b1);
    amo0  = add(OP_AMO, addr(10, 0, 2), SIZE_D, 1'b0);
    f_r   = add(OP_FENCE);
    f_tso = add(OP_FENCE);
    env.script_slots[env.script_slots.size() - 1].fence_succ = 4'b0000;
    env.script_slots[env.script_slots.size() - 1].fence_tso  = 1'b1;
    f_i   = add(OP_FENCE_I);
    dispatch();
    env.cycles(2);
    barrier_is(tso ? lr0 : lr1, "after dispatch");

    // Finish them in order at the head and follow the barrier
    env.auto_order = 1'b1;
    wait_state(f_w, ST_DONE, 60);
    issue_wait(lr0, 0, plan(PLAN_HEAD), ST_DONE);
    env.cycles(3);
    barrier_is(lr1, "after the first LR");
    issue_wait(lr1, 1, plan(PLAN_HEAD), ST_DONE);
    env.cycles(3);
    barrier_is(tso ? amo0 : f_r, "after the acquire LR");
    wait_state(amo0, ST_DONE, 60);
    env.cycles(3);
    barrier_is(f_r, "after the AMO");
    wait_state(f_r, ST_DONE, 60);
    env.cycles(3);
    barrier_is(f_tso, "after the FENCE");
    wait_state(f_tso, ST_DONE, 60);
    env.cycles(3);
    barrier_is(f_i, "after the FENCE.TSO");
    env.drain(300);
    check(!vif.barrier.valid, "barrier shown with an empty queue");
  endtask

  function void barrier_is(int k, string when);
    check(vif.barrier.valid && vif.barrier.lq_ptr == ptr(k),
          $sformatf("barrier %0b/%0h %s, expected entry %0h", vif.barrier.valid, vif.barrier.lq_ptr,
                    when, ptr(k)));
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Reset in mid-traffic with miss data owed, then an allocation in the first
  // cycle after it
  task automatic reset_first_cycle();
    int k;
    env.knobs.w_miss = 40;
    env.cycles(400);
    env.apply_reset(3);
    k = add(OP_LOAD, addr(0, 0, 0));
    void'(add(OP_LOAD, addr(0, 0, 1)));
    void'(add(OP_STORE));
    void'(add(OP_LOAD, addr(0, 1, 0)));
    env.cycles(2);
    check(vif.count == 3, "allocation in the first cycle after reset was lost");
    check(env.alloc_log[k].lq_ptr == lq_ptr_t'(0), "first allocation after reset not at entry 0");
    env.cycles(300);
    env.drain(3000);
  endtask

endclass
