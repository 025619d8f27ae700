// =============================================================================
// tb_order_tests.svh : fences, atomics and reservation ordering tests
// =============================================================================

// Port-level record of barriers, atomic requests and head-busy windows.
// Every cycle is observed once the models of its edge have stepped.
class tb_order_monitor;

  typedef struct {
    longint     cycle;
    line_addr_t line;
  } inv_t;

  tb_env       env;
  mem_model_e  mem_model;
  bit          prev_busy;
  int          busy_prog;

  // Atomic accepted by the L1D and not yet retired
  bit          busy_active;
  rob_id_t     busy_rob_id;
  longint      busy_accept;

  // Misaligned atomics issued last cycle, by DTLB port
  bit          misaligned_issue[TLB_PORTS];

  // ROB id of the operation last allocated to each queue entry
  rob_id_t     lq_rob          [lq_idx_t];
  rob_id_t     sq_rob          [sq_idx_t];

  // By program index
  longint      cmpl_cycle      [int];
  longint      first_request   [int];
  longint      arm_cycle       [int];
  longint      drop_cycle      [int];
  longint      present_cycle   [int];
  longint      accept_cycle    [int];
  int unsigned accepts         [int];
  inv_t        invs            [$];

  int unsigned barrier_violations;
  int unsigned misaligned_issues;
  int unsigned drained_fences;
  int unsigned atomics_seen;

  function new(tb_env env, mem_model_e mem_model);
    this.env       = env;
    this.mem_model = mem_model;
    prev_busy      = 1'b0;
    busy_prog      = -1;
    busy_active    = 1'b0;
    foreach (misaligned_issue[i]) misaligned_issue[i] = 1'b0;
    barrier_violations = 0;
    misaligned_issues  = 0;
    drained_fences     = 0;
    atomics_seen       = 0;
  endfunction

  // ===========================================================================
  // Lookups
  // ===========================================================================

  // Queue entries are found through the ROB id taken at dispatch, because
  // every element access to the ROB model's queue from here copies it
  function int find_lq(lq_idx_t id);
    int idx;
    if (!lq_rob.exists(id)) return -1;
    idx = env.rob.find(lq_rob[id]);
    if (idx < 0 || env.rob.q[idx].phantom || env.rob.q[idx].op.op == OP_STORE ||
        env.rob.q[idx].lq_ptr.idx != id) begin
      return -1;
    end
    return idx;
  endfunction

  function int find_sq(sq_idx_t id);
    int idx;
    if (!sq_rob.exists(id)) return -1;
    idx = env.rob.find(sq_rob[id]);
    if (idx < 0 || env.rob.q[idx].phantom || env.rob.q[idx].sq_ptr.idx != id) return -1;
    return idx;
  endfunction

  function void dispatches(tb_sample_t s, tb_drive_t d);
    if (!(|d.disp_valid && s.disp_ready && !d.flush_valid)) return;
    for (int k = 0; k < DISP_WIDTH; k++) begin
      int idx;
      if (!d.disp_valid[k]) continue;
      idx = env.rob.find(d.disp_slot[k].rob_id);
      if (idx < 0 || env.rob.q[idx].phantom) continue;
      if (env.rob.q[idx].op.op != OP_STORE) lq_rob[env.rob.q[idx].lq_ptr.idx] = d.disp_slot[k].rob_id;
      if (env.rob.q[idx].op.op inside {OP_STORE, OP_SC, OP_AMO}) begin
        sq_rob[env.rob.q[idx].sq_ptr.idx] = d.disp_slot[k].rob_id;
      end
    end
  endfunction

  static function bit is_atomic(mem_op_e op);
    return op == OP_LR || op == OP_SC || op == OP_AMO;
  endfunction

  function bit misaligned_atomic(int idx);
    tb_rob_entry_t e;
    if (idx < 0) return 0;
    e = env.rob.q[idx];
    return !e.phantom && is_atomic(e.op.op) && !tb_aligned(e.op.va, e.op.size);
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================

  // A request killed by its tag still breaks the rule, because the rule is
  // on sending, and the DTLB is warm in every test that relies on it
  function void load_requests(tb_sample_t s);
    int barrier;
    if (s.l1d_ld_req_valid == '0) return;
    barrier = env.rob.oldest_barrier();
    for (int p = 0; p < LD_PIPES; p++) begin
      int idx;
      if (!s.l1d_ld_req_valid[p]) continue;
      idx = find_lq(s.l1d_ld_req[p].id);
      if (idx < 0 || env.rob.q[idx].op.op != OP_LOAD) continue;
      if (env.rob.q[idx].prog_idx >= 0 && !first_request.exists(env.rob.q[idx].prog_idx)) begin
        first_request[env.rob.q[idx].prog_idx] = tb_cycle;
      end
      if (barrier >= 0 && barrier < idx) begin
        barrier_violations++;
        tb_error($sformatf(
                 "L1D request on pipe %0d of %s ahead of the incomplete barrier %s",
                 p,
                 env.rob.describe(idx),
                 env.rob.describe(barrier)
                 ));
      end
    end
  endfunction

  function void results(tb_sample_t s);
    for (int p = 0; p < LD_PIPES; p++) begin
      int idx;
      if (!s.ld_wb_valid[p]) continue;
      idx = env.rob.find(s.ld_wb[p].rob_id);
      if (idx >= 0 && is_atomic(env.rob.q[idx].op.op) && !env.rob.q[idx].wrong_path) begin
        tb_error($sformatf("result of %s on load pipe %0d, not the late port", env.rob.describe(idx
                           ), p));
      end
    end
    if (s.head_cmpl_valid) begin
      int idx;
      idx = env.rob.find(s.head_cmpl.rob_id);
      if (idx >= 0 && env.rob.q[idx].prog_idx >= 0) begin
        cmpl_cycle[env.rob.q[idx].prog_idx] = tb_cycle;
      end
      if (idx == 0 && !s.head_cmpl.exc && !env.rob.q[0].wrong_path &&
          (env.rob.q[0].op.op == OP_FENCE_I ||
           env.rob.q[0].op.op == OP_FENCE && (env.rob.q[0].op.fence_pred[0] ||
                                              env.rob.q[0].op.fence_tso))) begin
        drained_fences++;
        if (env.ref_model.unwritten.size() != 0) begin
          tb_error($sformatf(
                   "%s completed with committed stores of %0d lines not written",
                   env.rob.describe(0),
                   env.ref_model.unwritten.size()
                   ));
        end
      end
    end
  endfunction

  function void atomic_requests(tb_sample_t s, tb_drive_t d);
    int            idx;
    tb_rob_entry_t e;
    exc_cause_e    cause;
    vaddr_t        tval;
    bit            aq;
    bit            rl;

    idx = env.rob.find(d.rob_head_id);
    if (s.head_busy && !prev_busy && idx >= 0 && env.rob.q[idx].prog_idx >= 0) begin
      arm_cycle[env.rob.q[idx].prog_idx] = tb_cycle;
      busy_prog = env.rob.q[idx].prog_idx;
    end
    if (!s.head_busy && prev_busy && busy_prog >= 0) begin
      drop_cycle[busy_prog] = tb_cycle;
      busy_prog = -1;
    end
    prev_busy = s.head_busy;
    if (!s.l1d_amo_valid || idx < 0) return;
    e = env.rob.q[idx];
    if (e.prog_idx >= 0 && !present_cycle.exists(e.prog_idx)) present_cycle[e.prog_idx] = tb_cycle;

    if (env.ref_model.expected_fault(e.op, cause, tval)) begin
      tb_error($sformatf("%s reached the L1D, expected exception %0d", env.rob.describe(idx), cause
               ));
    end
    aq = (mem_model == MM_RVTSO) ? 1'b1 : e.op.aq;
    rl = (mem_model == MM_RVTSO) ? 1'b1 : e.op.rl;
    if (s.l1d_amo.aq !== aq || s.l1d_amo.rl !== rl) begin
      tb_error($sformatf(
               "atomic request of %s carries aq %0b rl %0b, expected %0b %0b",
               env.rob.describe(idx),
               s.l1d_amo.aq,
               s.l1d_amo.rl,
               aq,
               rl
               ));
    end
    if (!d.l1d_amo_ready) return;

    atomics_seen++;
    if (env.ref_model.unwritten.size() != 0) begin
      tb_error($sformatf(
               "atomic request of %s accepted with committed stores of %0d lines not written",
               env.rob.describe(idx),
               env.ref_model.unwritten.size()
               ));
    end
    if (e.prog_idx >= 0) begin
      if (!accepts.exists(e.prog_idx)) accepts[e.prog_idx] = 0;
      accepts[e.prog_idx]++;
      accept_cycle[e.prog_idx] = tb_cycle;
    end
    busy_active = 1'b1;
    busy_rob_id = e.rob_id;
    busy_accept = tb_cycle;
  endfunction

  // Head busy covers an accepted atomic until it retires, and no flush
  // that reaches the LSU kills it
  function void head_busy(tb_sample_t s, tb_drive_t d);
    if (!busy_active) return;
    if (!s.head_busy) begin
      tb_error($sformatf(
               "head busy low in cycle %0d for the atomic rob %0d accepted in cycle %0d",
               tb_cycle,
               busy_rob_id,
               busy_accept
               ));
      busy_active = 1'b0;
      return;
    end
    if (d.flush_valid && tb_killed(busy_rob_id, d.flush_rob_id, d.rob_head_id)) begin
      tb_error($sformatf("flush of rob %0d kills the atomic rob %0d that the L1D performed",
                         d.flush_rob_id, busy_rob_id));
      busy_active = 1'b0;
      return;
    end
    if (env.rob.find(busy_rob_id) < 0) busy_active = 1'b0;
  endfunction

  // An LR, SC or AMO found misaligned sends no DTLB request in L1 or S1
  function void dtlb_requests(tb_sample_t s, tb_drive_t d);
    for (int p = 0; p < TLB_PORTS; p++) begin
      if (misaligned_issue[p] && s.dtlb_req_valid[p]) begin
        tb_error($sformatf("DTLB request on port %0d for a misaligned atomic", p));
      end
      misaligned_issue[p] = 1'b0;
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (d.ld_issue_valid[p] && s.ld_issue_ready[p] &&
          misaligned_atomic(find_lq(d.ld_issue[p].lq_ptr.idx))) begin
        misaligned_issue[p] = 1'b1;
        misaligned_issues++;
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (d.st_issue_valid[p] && s.st_issue_ready[p] &&
          misaligned_atomic(find_sq(d.st_issue[p].sq_ptr.idx))) begin
        misaligned_issue[LD_PIPES+p] = 1'b1;
        misaligned_issues++;
      end
    end
  endfunction

  function void observe(tb_sample_t s, tb_drive_t d);
    if (d.l1d_inv_valid) invs.push_back('{cycle: tb_cycle, line: d.l1d_inv_line});
    dispatches(s, d);
    load_requests(s);
    results(s);
    atomic_requests(s, d);
    head_busy(s, d);
    dtlb_requests(s, d);
  endfunction

  function longint inv_at_or_after(line_addr_t line, longint from);
    foreach (invs[i]) if (invs[i].line == line && invs[i].cycle >= from) return invs[i].cycle;
    return -1;
  endfunction

endclass

class tb_order_tests extends tb_review_tests;

  typedef enum int {
    CASE_KEPT,
    CASE_WRITTEN,
    CASE_EVICTED,
    CASE_SC_SAME,
    CASE_SC_OTHER,
    CASE_OTHER_LINE,
    CASE_TRAP,
    CASE_INTERRUPT
  } sc_case_e;

  // Page kinds: 0 good, 1 no access, 2 read only, 3 access fault, 4 unmapped
  typedef struct {
    mem_op_e    op;
    mem_size_e  size;
    int         misalign;
    int         page_kind;
    exc_cause_e cause;
  } fault_case_t;

  localparam int InvOffsets       = 16;
  localparam int InterruptOffsets = 12;

  tb_order_monitor mon;
  fault_case_t     fault_cases[$];

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "fence_sets_order",
      "atomic_aq_rl",
      "sc_reservation_rules",
      "sc_inval_at_send",
      "fence_full_sq_mshrs_busy",
      "amo_interrupt_head_busy",
      "atomic_faults_precise",
      "order_random_flush":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "fence_sets_order":         fence_sets_order();
      "atomic_aq_rl":             atomic_aq_rl();
      "sc_reservation_rules":     sc_reservation_rules();
      "sc_inval_at_send":         sc_inval_at_send();
      "fence_full_sq_mshrs_busy": fence_full_sq_mshrs_busy();
      "amo_interrupt_head_busy":  amo_interrupt_head_busy();
      "atomic_faults_precise":    atomic_faults_precise();
      "order_random_flush":       order_random_flush();
      default:                    tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Monitor and helpers
  // ===========================================================================

  task automatic start_monitor();
    mon = new(env, mem_model);
    fork
      forever begin
        @(posedge sys.clk_i);
        #0.2ns;
        if (!env.in_reset) mon.observe(env.last_sample, env.last_drive);
      end
    join_none
  endtask

  function longint cmpl_of(int prog);
    return mon.cmpl_cycle.exists(prog) ? mon.cmpl_cycle[prog] : -1;
  endfunction

  function longint done_of(vaddr_t va);
    line_addr_t line;
    line = env.line_of(va);
    return env.l1d.last_done.exists(line) ? env.l1d.last_done[line] : -1;
  endfunction

  function int add_lr(vaddr_t va, mem_size_e size, bit aq = 0, bit rl = 0);
    env.prog.add_lr(va, size, aq, rl);
    return env.prog.ops.size() - 1;
  endfunction

  function int add_sc(vaddr_t va, mem_size_e size, xdata_t data, bit aq = 0, bit rl = 0,
                      bit held = 0);
    env.prog.add_sc(va, size, data, aq, rl);
    if (held) env.prog.ops[$].issue_delay = Held;
    return env.prog.ops.size() - 1;
  endfunction

  function int add_amo(amo_op_e amo, vaddr_t va, mem_size_e size, xdata_t data, bit aq = 0,
                       bit rl = 0);
    env.prog.add_amo(amo, va, size, data, aq, rl);
    return env.prog.ops.size() - 1;
  endfunction

  // Head load whose miss data arrives late, so that what follows waits
  // behind it with its own work done
  function void delay_head(vaddr_t va);
    make_absent(va);
    cfg.fill_min = 20;
    cfg.fill_max = 20;
  endfunction

  function void add_fault_case(mem_op_e op, mem_size_e size, int misalign, int page_kind,
                              exc_cause_e cause);
    fault_case_t c;
    c.op        = op;
    c.size      = size;
    c.misalign  = misalign;
    c.page_kind = page_kind;
    c.cause     = cause;
    fault_cases.push_back(c);
  endfunction

  function int unsigned accepts_of(int prog);
    return mon.accepts.exists(prog) ? mon.accepts[prog] : 0;
  endfunction

  // ===========================================================================
  // Fences
  // ===========================================================================

  // Each round is a head load that misses for 20 cycles, a store S, the
  // fence and a load Y that hits. S commits when the head load returns, and
  // its line write takes 12 cycles to its done response. Every predecessor
  // set is paired with a successor set with R and one without, and every
  // successor set with a predecessor set with W and one without.
  task automatic fence_sets_order();
    int          head  [$];
    int          store [$];
    int          fence [$];
    int          young [$];
    bit          holds [$];
    bit          drains[$];
    string       what  [$];
    int unsigned rounds;
    directed_cfg();
    cfg.wr_min = 12;
    cfg.wr_max = 12;
    build_env();
    start_monitor();
    env.prog.map_region(env.pt, 0, 12);

    for (int r = 0; r < 66; r++) begin
      logic [3:0] pred;
      logic [3:0] succ;
      head.push_back(add_load(env.prog.region_va(0, r * 64)));
      store.push_back(add_store(env.prog.region_va(4, r * 64 + 8), 64'h5e7_0000 + 64'(r)));
      pred = (r < 32) ? 4'(r / 2) : (r % 2 == 0) ? 4'b0001 : 4'b1110;
      succ = (r < 32) ? ((r % 2 == 0) ? 4'b0010 : 4'b1101) : 4'(r / 2 - 16);
      if (r < 64) begin
        env.prog.add_fence(pred, succ);
        holds.push_back(succ[1]);
        drains.push_back(pred[0]);
        what.push_back($sformatf("FENCE pred %b succ %b", pred, succ));
      end else if (r == 64) begin
        env.prog.add_fence(4'b0011, 4'b0011, 1);
        holds.push_back(1'b1);
        drains.push_back(1'b1);
        what.push_back("FENCE.TSO");
      end else begin
        env.prog.add_fence_i();
        holds.push_back(1'b1);
        drains.push_back(1'b1);
        what.push_back("FENCE.I");
      end
      fence.push_back(env.prog.ops.size() - 1);
      young.push_back(add_load(env.prog.region_va(8, r * 64 + 16)));
    end
    start();

    rounds = 0;
    foreach (fence[r]) begin
      tb_review_watch y;
      longint         done;
      longint         completion;
      if (too_many_errors()) return;
      delay_head(env.prog.ops[head[r]].va);
      y                = watch(young[r], 0);
      env.disp.stop_at = young[r] + 1;
      finish_round(what[r], 400);
      completion = cmpl_of(fence[r]);
      done       = done_of(env.prog.ops[store[r]].va);
      if (completion < 0 || !retired_ok(y, "load after the fence")) continue;

      // Younger load held until the fence completes, or run ahead of it
      if (holds[r] && y.first_wb_cycle <= completion) begin
        tb_error($sformatf("%s: younger load wrote back in cycle %0d, fence completed in %0d",
                           what[r], y.first_wb_cycle, completion));
      end
      if (!holds[r] && y.first_wb_cycle >= completion) begin
        tb_error($sformatf(
                 "%s holds younger loads: load wrote back in cycle %0d, fence completed in %0d",
                 what[r],
                 y.first_wb_cycle,
                 completion
                 ));
      end

      // Older store written before completion, or completion without waiting
      if (drains[r] && (done < 0 || completion < done)) begin
        tb_error($sformatf("%s completed in cycle %0d, older store done in %0d", what[r],
                           completion, done));
      end
      if (!drains[r] && done >= 0 && completion >= done) begin
        tb_error($sformatf(
                 "%s waited for older stores: completed in cycle %0d, store done in %0d",
                 what[r],
                 completion,
                 done
                 ));
      end
      rounds++;
    end
    finish_program();
    tb_info($sformatf("%0d fence rounds, %0d drained fences seen", rounds, mon.drained_fences));
    if (rounds != fence.size()) tb_error("not every fence round was judged");
  endtask

  // A FENCE behind a store queue full of committed stores whose lines miss,
  // while the test holds every MSHR. The L1D refuses every load then, so no
  // load is placed ahead of the FENCE.
  task automatic fence_full_sq_mshrs_busy();
    localparam int unsigned OlderStores   = 56;
    localparam int unsigned YoungerStores = 16;
    int          fence;
    int          young [$];
    xdata_t      status;
    int unsigned sq_max;
    int unsigned csb_max;
    directed_cfg();
    cfg.wr_any_order = mem_model == MM_RVWMO;
    cfg.hang_cycles  = 3000;
    build_env();
    start_monitor();
    env.prog.map_region(env.pt, 0, 8);

    for (int i = 0; i < OlderStores; i++) begin
      void'(add_store(env.prog.region_va(0, i * 64 + 8 * (i % 8)), 64'h0f0f_0000 + 64'(i)));
    end
    env.prog.add_fence(4'b0011, 4'b0011);
    fence = env.prog.ops.size() - 1;
    for (int i = 0; i < 6; i++) young.push_back(add_load(env.prog.region_va(0, i * 64 + 8 * (i % 8))));
    young.push_back(add_load(env.prog.region_va(7, 64)));
    for (int i = 0; i < YoungerStores; i++) begin
      void'(add_store(env.prog.region_va(4, i * 64), 64'h7a7a_0000 + 64'(i)));
    end
    young.push_back(add_load(env.prog.region_va(4, 3 * 64)));
    env.l1d.hold_mshrs();
    env.disp.stop_at = env.prog.ops.size();
    start();
    for (int i = 0; i < OlderStores; i++) make_absent(env.prog.region_va(0, i * 64));
    for (int i = 0; i < YoungerStores; i++) make_absent(env.prog.region_va(4, i * 64));
    make_absent(env.prog.region_va(7, 64));

    // Queues fill while no MSHR is free
    sq_max  = 0;
    csb_max = 0;
    for (int i = 0; i < 30 && !too_many_errors(); i++) begin
      ticks(12);
      reg_read(REG_STATUS, status);
      if (int'(status[15:8]) > sq_max) sq_max = int'(status[15:8]);
      if (int'(status[23:16]) > csb_max) csb_max = int'(status[23:16]);
    end
    if (cmpl_of(fence) >= 0) tb_error("FENCE completed while its older stores could not drain");
    if (env.rob.find_prog(fence) < 0) tb_error("FENCE not dispatched behind the stores");
    tb_info($sformatf("held MSHRs: SQ up to %0d entries, CSB up to %0d", sq_max, csb_max));
    if (sq_max < SQ_DEPTH - DISP_WIDTH || csb_max != CSB_DEPTH) begin
      tb_error($sformatf("SQ reached %0d and CSB %0d entries, case not exercised", sq_max, csb_max));
    end

    env.l1d.release_mshrs();
    finish_program();
    if (cmpl_of(fence) < 0) tb_error("FENCE never completed");
    foreach (young[i]) begin
      if (mon.first_request.exists(young[i]) && mon.first_request[young[i]] < cmpl_of(fence)) begin
        tb_error($sformatf("load %0d after the FENCE sent its L1D request in cycle %0d, fence in %0d",
                           i, mon.first_request[young[i]], cmpl_of(fence)));
      end
    end
    if (env.l1d.refusals == 0 && env.l1d.write_misses == 0) tb_error("no MSHR was ever missed");
  endtask

  // ===========================================================================
  // Acquire and release bits
  // ===========================================================================

  // LR, SC and every AMO function with each aq and rl pair, behind a head
  // load that misses, with an older store and a younger load
  task automatic atomic_aq_rl();
    int    head [$];
    int    store[$];
    int    atom [$];
    int    young[$];
    string what [$];
    directed_cfg();
    cfg.wr_min = 8;
    cfg.wr_max = 8;
    build_env();
    start_monitor();
    env.ref_model.sc_must_succeed = 1;
    env.prog.map_region(env.pt, 0, 16);

    for (int k = 0; k < 11; k++) begin
      for (int bits = 0; bits < 4; bits++) begin
        int        r;
        vaddr_t    x;
        bit        aq;
        bit        rl;
        mem_size_e size;
        r    = k * 4 + bits;
        aq   = bits[1];
        rl   = bits[0];
        size = (r % 3 == 0) ? SIZE_W : SIZE_D;
        x    = env.prog.region_va(12, r * 64 + 16);
        head.push_back(add_load(env.prog.region_va(0, r * 64)));
        store.push_back(add_store(env.prog.region_va(4, r * 64 + 8), 64'h1234_0000 + 64'(r)));
        case (k)
          0: begin
            atom.push_back(add_lr(x, size, aq, rl));
            what.push_back($sformatf("LR aq %0b rl %0b", aq, rl));
          end
          1: begin
            void'(add_lr(x, size));
            atom.push_back(add_sc(x, size, 64'h5c00_0000 + 64'(r), aq, rl));
            what.push_back($sformatf("SC aq %0b rl %0b", aq, rl));
          end
          default: begin
            atom.push_back(add_amo(amo_op_e'(k - 2), x, size, 64'h8000_0000_0000_0011 + 64'(r), aq,
                                   rl));
            what.push_back($sformatf("AMO %0d aq %0b rl %0b", k - 2, aq, rl));
          end
        endcase
        young.push_back(add_load(env.prog.region_va(8, r * 64 + 24)));
      end
    end
    start();

    foreach (atom[r]) begin
      tb_review_watch a;
      tb_review_watch y;
      bit             held;
      if (too_many_errors()) return;
      delay_head(env.prog.ops[head[r]].va);
      a                = watch(atom[r], 0);
      y                = watch(young[r], 0);
      env.disp.stop_at = young[r] + 1;
      finish_round(what[r], 600);
      if (!retired_ok(a, what[r]) || !retired_ok(y, "load after the atomic")) continue;
      if (accepts_of(atom[r]) != 1) begin
        tb_error($sformatf("%s reached the L1D %0d times", what[r], accepts_of(atom[r])));
        continue;
      end
      held = env.prog.ops[atom[r]].aq || mem_model == MM_RVTSO;
      if (held && y.first_wb_cycle <= a.first_wb_cycle) begin
        tb_error($sformatf("%s: younger load wrote back in cycle %0d, atomic result in %0d",
                           what[r], y.first_wb_cycle, a.first_wb_cycle));
      end
      if (!held && y.first_wb_cycle >= a.first_wb_cycle) begin
        tb_error($sformatf(
                 "RVWMO %s without aq holds younger loads: load in cycle %0d, atomic in %0d",
                 what[r],
                 y.first_wb_cycle,
                 a.first_wb_cycle
                 ));
      end
      if (done_of(env.prog.ops[store[r]].va) < 0 ||
          done_of(env.prog.ops[store[r]].va) > mon.accept_cycle[atom[r]]) begin
        tb_error($sformatf("%s accepted by the L1D before the older store was written", what[r]));
      end
    end
    finish_program();
    tb_info($sformatf("%0d atomic requests checked for aq and rl", mon.atomics_seen));
  endtask

  // ===========================================================================
  // Reservation
  // ===========================================================================

  // One LR/SC case a round: a kept reservation, another hart's write, an
  // eviction, an intervening SC, an SC to another line, a trap and an
  // interrupt between LR and SC
  task automatic sc_reservation_rules();
    sc_case_e kind [$];
    int     lr   [$];
    int     sc   [$];
    int     mid  [$];
    vaddr_t x    [$];
    directed_cfg();
    build_env();
    start_monitor();
    env.prog.map_region(env.pt, 0, 4);

    for (int r = 0; r < 16; r++) begin
      sc_case_e  c;
      mem_size_e size;
      vaddr_t    va;
      vaddr_t    y;
      c    = sc_case_e'(r % 8);
      size = (r < 8) ? SIZE_D : SIZE_W;
      va   = env.prog.region_va(0, r * 128 + 8);
      y    = env.prog.region_va(0, r * 128 + 72);
      kind.push_back(c);
      x.push_back(va);
      lr.push_back(add_lr(va, size));
      mid.push_back(-1);
      case (c)
        CASE_SC_SAME: mid[r] = add_sc(va, size, 64'h0a11_0000 + 64'(r));
        CASE_SC_OTHER: mid[r] = add_sc(y, size, 64'h0b22_0000 + 64'(r));
        CASE_TRAP: begin
          vaddr_t bad;
          bad = env.prog.region_va(20 + r, 64);
          env.pt.set_page(bad[VA_W-1:PAGE_OFS_W], 44'h0_0abc_0f00 + 44'(r), 0, 0, 0);
          mid[r] = add_load(bad);
        end
        CASE_INTERRUPT: mid[r] = add_load(env.prog.region_va(1, r * 64), 1);
        default: ;
      endcase
      sc.push_back(add_sc((c == CASE_OTHER_LINE) ? y : va, size, 64'h5c5c_0000 + 64'(r), 0, 0,
                          c == CASE_WRITTEN || c == CASE_EVICTED));
    end
    start();

    foreach (sc[r]) begin
      tb_review_watch l;
      tb_review_watch s;
      xdata_t         expected;
      int unsigned    sends;
      string          what;
      if (too_many_errors()) return;
      what = kind[r].name();
      env.ref_model.sc_must_succeed = kind[r] == CASE_KEPT;
      l = watch(lr[r], 0);
      s = watch(sc[r], 0);
      env.disp.stop_at = sc[r] + 1;
      for (int i = 0; i < 300 && !(l.retired && env.rob.find_prog(lr[r]) < 0); i++) tick();
      if (!retired_ok(l, {what, " LR"})) return;

      // Event between LR and SC
      case (kind[r])
        CASE_WRITTEN: begin
          external_write(x[r], 64'h0e0e_0000_0000_0000 + 64'(r));
          ticks(6);
          void'(release_issue(sc[r], tb_cycle + 2));
        end
        CASE_EVICTED: begin
          invalidate_line(x[r]);
          ticks(6);
          void'(release_issue(sc[r], tb_cycle + 2));
        end
        CASE_INTERRUPT: begin
          for (int i = 0; i < 100 && env.rob.find_prog(mid[r]) != 0; i++) tick();
          env.rob.interrupt_pending = 1'b1;
          for (int i = 0; i < 100 && env.rob.interrupt_pending; i++) tick();
          if (env.rob.interrupt_pending) tb_error("interrupt between LR and SC never taken");
          wait_dispatched(mid[r], "load after the interrupt");
          void'(release_issue(mid[r], tb_cycle + 2));
        end
        default: ;
      endcase
      finish_round(what, 600);
      if (!retired_ok(s, {what, " SC"})) continue;

      expected = (kind[r] == CASE_KEPT) ? 64'd0 : 64'd1;
      sends    = (kind[r] == CASE_KEPT) ? 1 : 0;
      if (s.value != expected) begin
        tb_error($sformatf("%s: SC returned %h, expected %h", what, s.value, expected));
      end
      if (accepts_of(sc[r]) != sends) begin
        tb_error($sformatf("%s: SC reached the L1D %0d times, expected %0d", what,
                           accepts_of(sc[r]), sends));
      end
      if (kind[r] == CASE_SC_SAME && accepts_of(mid[r]) != 1) begin
        tb_error("intervening SC with the reservation did not reach the L1D");
      end
      if (kind[r] == CASE_SC_OTHER && accepts_of(mid[r]) != 0) begin
        tb_error("SC to another line reached the L1D");
      end
      if (kind[r] == CASE_TRAP && env.rob.traps == 0) tb_error("load between LR and SC did not trap");
    end
    env.ref_model.sc_must_succeed = 0;
    finish_program();
  endtask

  // Invalidation of the reserved line in cycles around the SC's arm cycle,
  // its request and its acceptance, with the atomic channel ready or stalled
  task automatic sc_inval_at_send();
    int          lr      [$];
    int          sc      [$];
    vaddr_t      x       [$];
    int unsigned at_arm;
    int unsigned at_request;
    int unsigned in_wait;
    int unsigned after;
    directed_cfg();
    build_env();
    start_monitor();
    env.prog.map_region(env.pt, 0, 4);
    for (int r = 0; r < 2 * InvOffsets; r++) begin
      x.push_back(env.prog.region_va(0, r * 64 + 32));
      lr.push_back(add_lr(x[r], SIZE_D));
      sc.push_back(add_sc(x[r], SIZE_D, 64'h5eed_0000 + 64'(r), 0, 0, 1));
    end
    start();

    at_arm     = 0;
    at_request = 0;
    in_wait    = 0;
    after      = 0;
    foreach (sc[r]) begin
      tb_review_watch l;
      tb_review_watch s;
      longint         address;
      longint         inv;
      longint         arm;
      longint         shown;
      longint         accept;
      bit             stalled;
      int             offset;
      if (too_many_errors()) return;
      offset           = r % InvOffsets - 2;
      stalled          = r >= InvOffsets;
      l                = watch(lr[r], 0);
      s                = watch(sc[r], 0);
      env.disp.stop_at = sc[r] + 1;
      for (int i = 0; i < 300 && !(l.retired && env.rob.find_prog(lr[r]) < 0); i++) tick();
      if (!retired_ok(l, "LR")) return;
      ticks(2);

      // SC address in cycle address, invalidation offset cycles later
      address = tb_cycle + 4;
      cfg.amo_stall_pct = stalled ? 100 : 0;
      void'(release_issue(sc[r], address));
      tick_until(address + longint'(offset) - 2);
      invalidate_line(x[r]);
      for (int i = 0; i < 200 && !s.written && !too_many_errors(); i++) begin
        tick();
        if (stalled && mon.present_cycle.exists(sc[r]) && tb_cycle >= mon.present_cycle[sc[r]] + 3) begin
          cfg.amo_stall_pct = 0;
        end
      end
      cfg.amo_stall_pct = 0;
      tick_until(address + longint'(offset) + 1);
      finish_round("LR and SC", 300);
      if (!retired_ok(s, "SC")) continue;

      inv    = mon.inv_at_or_after(env.line_of(x[r]), address - 4);
      arm    = mon.arm_cycle.exists(sc[r]) ? mon.arm_cycle[sc[r]] : -1;
      shown  = mon.present_cycle.exists(sc[r]) ? mon.present_cycle[sc[r]] : -1;
      accept = mon.accept_cycle.exists(sc[r]) ? mon.accept_cycle[sc[r]] : -1;
      if (inv < 0) begin
        tb_error("invalidation never reached the LSU");
        continue;
      end
      if (shown >= 0 && arm >= 0 && inv <= arm) begin
        tb_error($sformatf(
                 "SC presented in cycle %0d after an invalidation in cycle %0d, armed in %0d",
                 shown,
                 inv,
                 arm
                 ));
      end
      if ((accept < 0 || inv <= accept) && s.value != 64'd1) begin
        tb_error($sformatf("SC succeeded with an invalidation in cycle %0d, accepted in %0d", inv,
                           accept));
      end
      if (accept >= 0 && inv > accept && s.value != 64'd0) begin
        tb_error($sformatf("SC accepted in cycle %0d failed, invalidation only in %0d", accept, inv
                 ));
      end
      if (accept < 0 && inv > s.wb_cycle) begin
        tb_error($sformatf("SC failed without a request ahead of the invalidation in cycle %0d", inv));
      end

      // An SC that fails in its arm cycle will never be performed
      if (arm >= 0 && shown < 0 &&
          !(mon.drop_cycle.exists(sc[r]) && mon.drop_cycle[sc[r]] == arm + 1)) begin
        tb_error($sformatf("head busy still high in cycle %0d for an SC that failed when armed in %0d",
                           arm + 1, arm));
      end
      if (arm >= 0 && inv == arm) at_arm++;
      if (shown >= 0 && inv == shown) at_request++;
      if (shown >= 0 && accept > shown && inv > shown && inv <= accept) in_wait++;
      if (accept >= 0 && inv > accept) after++;
    end
    finish_program();
    tb_info($sformatf(
            "invalidation in the arm cycle %0d, with the request %0d, while it waits %0d, after %0d",
            at_arm,
            at_request,
            in_wait,
            after
            ));
    if (at_arm == 0 || at_request == 0 || in_wait == 0 || after == 0) begin
      tb_error("not every invalidation timing was reached, case not exercised");
    end
  endtask

  // ===========================================================================
  // Head busy
  // ===========================================================================

  // An interrupt becomes pending a chosen number of cycles after an AMO
  // reaches the ROB head. It may take the AMO before the request is armed,
  // and otherwise waits for the AMO to retire and takes the next operation.
  task automatic amo_interrupt_head_busy();
    int          amo     [$];
    int          after   [$];
    int unsigned taken_before;
    int unsigned held_rounds;
    directed_cfg();
    build_env();
    start_monitor();
    env.prog.map_region(env.pt, 0, 4);
    for (int r = 0; r < 2 * InterruptOffsets; r++) begin
      vaddr_t va;
      va = env.prog.region_va(0, r * 64 + 8 * (r % 8));
      void'(add_store(env.prog.region_va(2, r * 64), 64'h0123_0000 + 64'(r)));
      amo.push_back(add_amo(amo_op_e'(r % 9), va, (r % 2 == 0) ? SIZE_D : SIZE_W,
                            64'h8000_7000_0000_0101 + 64'(r)));
      after.push_back(add_load(va));
    end
    start();

    taken_before = 0;
    held_rounds  = 0;
    foreach (amo[r]) begin
      tb_review_watch a;
      int unsigned    held_before;
      bit             at_head;
      if (too_many_errors()) return;
      cfg.amo_min      = 1 + r / InterruptOffsets * 4;
      cfg.amo_max      = cfg.amo_min;
      a                = watch(amo[r], 0);
      env.disp.stop_at = after[r] + 1;
      at_head          = 1'b0;
      for (int i = 0; i < 300 && !at_head && !too_many_errors(); i++) begin
        tick();
        at_head = env.rob.find_prog(amo[r]) == 0;
      end
      if (!at_head) begin
        tb_error("AMO never reached the ROB head");
        return;
      end
      ticks(r % InterruptOffsets);
      held_before               = env.held_flushes;
      env.rob.interrupt_pending = 1'b1;
      for (int i = 0; i < 300 && env.rob.interrupt_pending && !too_many_errors(); i++) begin
        tick();
        if (env.rob.find_prog(amo[r]) < 0 && env.rob.q.size() == 0) break;
      end

      // The AMO can retire with the load behind it, leaving nothing to flush
      if (env.rob.interrupt_pending && env.rob.q.size() > 0) tb_error("interrupt never taken");
      env.rob.interrupt_pending = 1'b0;
      if (accepts_of(amo[r]) == 0) taken_before++;
      if (env.held_flushes > held_before) held_rounds++;
      finish_round("AMO with an interrupt", 600);
      if (!retired_ok(a, "AMO")) continue;
      if (accepts_of(amo[r]) != 1) begin
        tb_error($sformatf("AMO %0d performed %0d times", r, accepts_of(amo[r])));
      end
    end
    cfg.amo_min = 1;
    cfg.amo_max = 2;
    finish_program();
    tb_info($sformatf("%0d interrupts taken ahead of the AMO request, %0d held by head busy",
                      taken_before, held_rounds));
    if (taken_before == 0 || held_rounds < InterruptOffsets) begin
      tb_error("interrupts not both taken ahead of the AMO and held, case not exercised");
    end
  endtask

  // ===========================================================================
  // Faults
  // ===========================================================================

  // Misaligned LR, SC and AMO, then LR, SC and AMO on pages that fault. The
  // trap handler skips a misaligned atomic and repairs a page, after which
  // the atomic runs again.
  task automatic atomic_faults_precise();
    fault_case_t cases [$];
    int          prog  [$];
    int          young [$];
    directed_cfg();
    build_env();
    start_monitor();
    env.prog.map_region(env.pt, 0, 4);

    fault_cases.delete();
    for (int m = 1; m < 8; m++) begin
      add_fault_case(OP_LR, SIZE_D, m, 0, EXC_LOAD_MISALIGNED);
      add_fault_case(OP_AMO, SIZE_D, m, 0, EXC_STORE_MISALIGNED);
      if (m < 4) begin
        add_fault_case(OP_LR, SIZE_W, m, 0, EXC_LOAD_MISALIGNED);
        add_fault_case(OP_SC, SIZE_W, m, 0, EXC_STORE_MISALIGNED);
        add_fault_case(OP_AMO, SIZE_W, m, 0, EXC_STORE_MISALIGNED);
      end
      if (m % 2 == 1) add_fault_case(OP_SC, SIZE_D, m, 0, EXC_STORE_MISALIGNED);
    end
    add_fault_case(OP_LR, SIZE_D, 4, 1, EXC_LOAD_MISALIGNED);
    add_fault_case(OP_AMO, SIZE_W, 2, 2, EXC_STORE_MISALIGNED);
    add_fault_case(OP_LR, SIZE_D, 0, 1, EXC_LOAD_PAGE);
    add_fault_case(OP_LR, SIZE_W, 0, 4, EXC_LOAD_PAGE);
    add_fault_case(OP_LR, SIZE_D, 0, 3, EXC_LOAD_ACCESS);
    add_fault_case(OP_SC, SIZE_D, 0, 1, EXC_STORE_PAGE);
    add_fault_case(OP_SC, SIZE_W, 0, 2, EXC_STORE_PAGE);
    add_fault_case(OP_SC, SIZE_D, 0, 3, EXC_STORE_ACCESS);
    add_fault_case(OP_AMO, SIZE_D, 0, 2, EXC_STORE_PAGE);
    add_fault_case(OP_AMO, SIZE_W, 0, 4, EXC_STORE_PAGE);
    add_fault_case(OP_AMO, SIZE_D, 0, 3, EXC_STORE_ACCESS);
    add_fault_case(OP_AMO, SIZE_W, 0, 1, EXC_STORE_PAGE);

    cases = fault_cases;
    foreach (cases[r]) begin
      vaddr_t page;
      vaddr_t va;
      page = env.prog.region_va(30 + 2 * r, 0);
      case (cases[r].page_kind)
        1: env.pt.set_page(page[VA_W-1:PAGE_OFS_W], 44'h0_0abc_1000 + 44'(r), 0, 0, 0);
        2: env.pt.set_page(page[VA_W-1:PAGE_OFS_W], 44'h0_0abc_1000 + 44'(r), 1, 0, 0);
        3: env.pt.set_page(page[VA_W-1:PAGE_OFS_W], 44'h0_0abc_1000 + 44'(r), 1, 1, 1);
        4: ;
        default: env.pt.set_page(page[VA_W-1:PAGE_OFS_W], 44'h0_0abc_1000 + 44'(r));
      endcase
      va = page + 64'd256 + 64'(cases[r].misalign);
      case (cases[r].op)
        OP_LR:  prog.push_back(add_lr(va, cases[r].size));
        OP_SC:  prog.push_back(add_sc(va, cases[r].size, 64'h5c00 + 64'(r)));
        default: prog.push_back(add_amo(amo_op_e'(r % 9), va, cases[r].size, 64'h0a0a + 64'(r)));
      endcase
      young.push_back(add_load(env.prog.region_va(0, r * 64)));
    end
    start();

    foreach (cases[r]) begin
      int unsigned traps_before;
      int unsigned sends;
      string       what;
      if (too_many_errors()) return;
      what = $sformatf("%s size %0d offset %0d page kind %0d", cases[r].op.name(),
                       tb_bytes(cases[r].size), cases[r].misalign, cases[r].page_kind);
      traps_before     = env.rob.traps;
      env.disp.stop_at = young[r] + 1;
      finish_round(what, 600);
      if (env.rob.traps != traps_before + 1) begin
        tb_error($sformatf("%s: %0d traps, expected 1", what, env.rob.traps - traps_before));
        continue;
      end
      if (env.rob.trap_log[$] != cases[r].cause) begin
        tb_error($sformatf("%s: trap cause %0d, expected %0d", what, env.rob.trap_log[$],
                           cases[r].cause));
      end

      // After a repair the atomic runs again, and an SC then fails locally
      sends = (cases[r].misalign == 0 && cases[r].op != OP_SC) ? 1 : 0;
      if (accepts_of(prog[r]) != sends) begin
        tb_error($sformatf("%s: reached the L1D %0d times, expected %0d", what,
                           accepts_of(prog[r]), sends));
      end
    end
    finish_program();
    tb_info($sformatf("%0d misaligned atomic issues seen with no DTLB request",
                      mon.misaligned_issues));
    if (mon.misaligned_issues == 0) tb_error("no misaligned atomic issue seen, case not exercised");
  endtask

  // ===========================================================================
  // Random
  // ===========================================================================

  // Fences, LR/SC pairs, AMOs, loads and stores with stress on every channel,
  // flushes of the head and interrupts against the reference model. The ROB
  // holds up to one id less than the id space, and wide gaps of other
  // operations let the live ids span most of it while they wrap.
  task automatic order_random_flush();
    bit          stop;
    int unsigned widest;
    cfg.set_stress();
    // Kept low because a head flush before the request restarts the wait for
    // the store buffers to drain
    cfg.head_nuke_pct = 2;
    cfg.rob_capacity  = ROB_IDS - 1;
    cfg.gap_max       = 10;
    build_env();
    start_monitor();
    env.prog.map_data_pages(env.pt, 4, 1);
    env.prog.map_fault_pages(env.pt);
    env.prog.gen_random(200, 12, 15, cfg.gap_max);
    env.prog.gen_faults(2);
    for (int i = 0; i < 6; i++) begin
      vaddr_t va;
      va = env.prog.random_va(SIZE_D) + 64'(i % 3) + 64'd1;
      if (i % 3 == 0) env.prog.add_lr(va, SIZE_W);
      else if (i % 3 == 1) env.prog.add_sc(va, SIZE_D, env.rng.next());
      else env.prog.add_amo(AMO_ADD, va, SIZE_W, 64'd3);
      env.prog.gen_random(20, 12, 15, cfg.gap_max);
    end
    env.prog.gen_random(100, 20, 20, cfg.gap_max);
    env.disp.stop_at = env.prog.ops.size();
    start();

    stop   = 1'b0;
    widest = 0;
    fork
      while (!stop) begin
        cycles(rng.range(300, 1500));
        if (!env.in_reset) env.rob.interrupt_pending = 1'b1;
      end
      while (!stop) begin
        cycles(1);
        if (env.rob.q.size() > widest) widest = env.rob.q.size();
      end
    join_none
    run_program(200000);
    stop = 1'b1;
    env.rob.interrupt_pending = 1'b0;
    drain_and_compare();
    tb_info($sformatf(
            "%0d interrupts, %0d held flushes, %0d atomics checked, %0d drained fences",
            env.rob.interrupts,
            env.held_flushes,
            mon.atomics_seen,
            mon.drained_fences
            ));
    tb_info($sformatf("live ROB ids spanned up to %0d of %0d, ids wrapped %0d times", widest,
                      ROB_IDS, env.rob.wrapped_ids));
    if (env.rob.interrupts == 0 || mon.atomics_seen == 0) tb_error("case not exercised");
    if (widest < ROB_IDS * 3 / 4 || env.rob.wrapped_ids < 2) begin
      tb_error("live ROB ids spanned under three quarters of the ids or wrapped under twice");
    end
  endtask

endclass
