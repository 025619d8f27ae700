// =============================================================================
// tb_squash_tests.svh : violation squashes and loads behind barriers
// =============================================================================

// One dispatched instance of a memory operation, as the ports show it
class tb_squash_op;

  typedef paddr_t pa_queue_t[$];

  int          serial;
  rob_id_t     rob_id;
  tb_op_t      op;
  lq_ptr_t     lq_ptr;
  sq_ptr_t     sq_ptr;
  paddr_t      pa;
  paddr_t      bytes[$];
  int unsigned size;
  int unsigned halves;
  bit          head_half;
  longint      killed;
  longint      addr_cycle;
  longint      miss_l1;
  longint      value_l1;
  longint      wb_cycle;

  // Every byte is translated on its own, so a crossing access holds the
  // bytes of both of its pages
  function new(int serial, tb_rob_entry_t e, tb_page_table pt);
    this.serial = serial;
    rob_id      = e.rob_id;
    op          = e.op;
    lq_ptr      = e.lq_ptr;
    sq_ptr      = e.sq_ptr;
    size        = tb_bytes(e.op.size);
    for (int unsigned i = 0; i < size; i++) bytes.push_back(pt.translate(e.op.va + vaddr_t'(i)));
    pa          = bytes[0];
    halves      = 0;
    head_half   = 1'b0;
    killed      = -1;
    addr_cycle  = -1;
    miss_l1     = -1;
    value_l1    = -1;
    wb_cycle    = -1;
  endfunction

  function bit is_load();
    return op.op == OP_LOAD || op.op == OP_LR;
  endfunction

  function bit is_store();
    return op.op == OP_STORE || op.op == OP_SC || op.op == OP_AMO;
  endfunction

  function bit crosses();
    return int'(op.va[2:0]) + int'(size) > 8;
  endfunction

  function bit overlaps(tb_squash_op other);
    foreach (bytes[i]) foreach (other.bytes[j]) if (bytes[i] == other.bytes[j]) return 1;
    return 0;
  endfunction

  // Physical doublewords of the bytes, first byte's first
  function pa_queue_t dwords();
    pa_queue_t dws;
    foreach (bytes[i]) if (dws.size() == 0 || dws[$] != bytes[i] >> 3) dws.push_back(bytes[i] >> 3);
    return dws;
  endfunction

  // The same operation seen through the bytes of one doubleword, which is
  // what one pass of a split store searches
  function tb_squash_op part(paddr_t dw);
    tb_squash_op view;
    view = new this;
    view.bytes.delete();
    foreach (bytes[i]) if (bytes[i] >> 3 == dw) view.bytes.push_back(bytes[i]);
    view.pa   = view.bytes[0];
    view.size = view.bytes.size();
    return view;
  endfunction

  function bit live_at(longint cycle);
    return killed < 0 || killed > cycle;
  endfunction

  function string describe();
    return $sformatf("%s rob %0d pa %h size %0d", op.op.name(), rob_id, pa, size);
  endfunction

endclass

// Port-level record of store address writes, load passes, replay requests
// and L1D requests killed behind a barrier. Every cycle is observed once the
// models have stepped.
class tb_squash_monitor;

  typedef struct {
    longint      cycle;
    tb_squash_op op;
    bit          behind_barrier;
    bit          lookup_ok;
  } pass_t;

  typedef struct {
    longint      cycle;
    rob_id_t     rob_id;
    tb_squash_op op;
  } request_t;

  tb_env       env;
  int          next_serial;
  tb_squash_op ops           [$];
  tb_squash_op by_rob        [rob_id_t];
  tb_squash_op by_lq         [lq_idx_t];
  tb_squash_op by_sq         [sq_idx_t];
  tb_squash_op store_issue   [ST_PIPES];
  pass_t       passes        [LD_PIPES][$];
  request_t    requests      [$];
  tb_squash_op address_writes[longint][$];

  // Loads and stores by physical doubleword, for the end-of-test search
  tb_squash_op loads_by_dw   [paddr_t][$];
  tb_squash_op stores_by_dw  [paddr_t][$];

  int unsigned half_writes;
  int unsigned barrier_issues;
  int unsigned barrier_requests;
  int unsigned barrier_kills;
  int unsigned other_kills;
  int unsigned store_replays;
  int unsigned unexplained_late;

  function new(tb_env env);
    this.env    = env;
    next_serial = 0;
    half_writes = 0;
    for (int p = 0; p < ST_PIPES; p++) store_issue[p] = null;
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================

  function bit behind_barrier(tb_squash_op op);
    int idx;
    if (op == null) return 0;
    idx = env.rob.find(op.rob_id);
    for (int i = 0; i < idx; i++) begin
      if (env.rob.is_barrier(env.rob.q[i]) && !env.rob.q[i].completed && !env.rob.q[i].exc) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function tb_squash_op lookup_rob(rob_id_t id);
    return by_rob.exists(id) ? by_rob[id] : null;
  endfunction

  function void writebacks(tb_sample_t s);
    for (int p = 0; p < LD_PIPES; p++) begin
      tb_squash_op op;
      if (!s.ld_wb_valid[p]) continue;
      op = lookup_rob(s.ld_wb[p].rob_id);
      if (op == null || op.wb_cycle >= 0) continue;
      op.wb_cycle = tb_cycle;
      op.value_l1 = tb_cycle - 3;
    end
    if (s.late_wb_valid) begin
      tb_squash_op op;
      op = lookup_rob(s.late_wb.rob_id);
      if (op != null && op.wb_cycle < 0) begin
        op.wb_cycle = tb_cycle;
        if (op.op.op == OP_LOAD && !op.crosses()) begin
          op.value_l1 = op.miss_l1;
          if (op.miss_l1 < 0) unexplained_late++;
        end else begin
          op.value_l1 = tb_cycle;
        end
      end
    end
  endfunction

  // L1 request, L2 tag and L3 response of each load pipe
  function void load_passes(tb_sample_t s, tb_drive_t d);
    for (int p = 0; p < LD_PIPES; p++) begin
      while (passes[p].size() > 0 && passes[p][0].cycle < tb_cycle - 2) void'(passes[p].pop_front());
      for (int i = 0; i < passes[p].size(); i++) begin
        pass_t pass;
        pass = passes[p][i];
        if (pass.cycle == tb_cycle - 2 && d.l1d_ld_rsp_valid[p] && pass.op != null &&
            d.l1d_ld_rsp[p].status == L1D_MISS) begin
          pass.op.miss_l1 = pass.cycle;
        end
        if (pass.cycle == tb_cycle - 1 && s.l1d_ld_tag_valid[p] && s.l1d_ld_tag[p].kill) begin
          if (pass.behind_barrier && pass.lookup_ok && pass.op != null &&
              pass.op.live_at(tb_cycle)) begin
            barrier_kills++;
            if (barrier_kills <= 8) tb_info($sformatf(
                    "L1D request of %s on pipe %0d in cycle %0d killed behind a barrier",
                    pass.op.describe(),
                    p,
                    pass.cycle
                    ));
          end else begin
            other_kills++;
          end
        end
      end
      if (s.l1d_ld_req_valid[p]) begin
        pass_t pass;
        pass.cycle          = tb_cycle;
        pass.op             = by_lq.exists(s.l1d_ld_req[p].id) ? by_lq[s.l1d_ld_req[p].id] : null;
        pass.behind_barrier = behind_barrier(pass.op);
        pass.lookup_ok      = !(s.dtlb_req_valid[p] && (!s.dtlb_rsp[p].hit ||
                                                          s.dtlb_rsp[p].page_fault ||
                                                          s.dtlb_rsp[p].access_fault));
        if (pass.behind_barrier) barrier_requests++;
        passes[p].push_back(pass);
      end
    end
  endfunction

  // The ROB head when it is a split store
  function tb_squash_op head_split_store();
    tb_squash_op op;
    if (env.rob.q.size() == 0 || env.rob.q[0].phantom) return null;
    op = lookup_rob(env.rob.q[0].rob_id);
    if (op == null || op.op.op != OP_STORE || !op.crosses()) return null;
    return op;
  endfunction

  // The first pass of a split store searches its first doubleword only. At
  // the ROB head its first half and then its second half pass through store
  // pipe 0, each searching its own doubleword.
  function void store_addresses(tb_sample_t s, tb_drive_t d);
    for (int p = 0; p < ST_PIPES; p++) begin
      int          port;
      bit          hit;
      tb_squash_op head;
      port = LD_PIPES + p;
      hit  = s.dtlb_req_valid[port] && s.dtlb_rsp[port].hit && !s.dtlb_rsp[port].page_fault &&
          !s.dtlb_rsp[port].access_fault;
      head = (p == 0 && store_issue[p] == null) ? head_split_store() : null;
      if (store_issue[p] != null && hit) begin
        store_issue[p].addr_cycle = tb_cycle;
        if (store_issue[p].crosses()) begin
          address_writes[tb_cycle].push_back(store_issue[p].part(store_issue[p].dwords()[0]));
        end else begin
          address_writes[tb_cycle].push_back(store_issue[p]);
        end
      end else if (head != null && s.dtlb_req_valid[port] && head.halves < 2) begin
        if (hit) begin
          tb_squash_op::pa_queue_t dws;
          dws = head.dwords();
          address_writes[tb_cycle].push_back(head.part(dws[head.halves]));
          address_writes[tb_cycle][$].head_half = 1'b1;
          head.halves++;
          half_writes++;
        end
      end else if (store_issue[p] == null && s.dtlb_req_valid[port]) begin
        store_replays++;
      end
      store_issue[p] = null;
      if (d.st_issue_valid[p] && s.st_issue_ready[p] && by_sq.exists(d.st_issue[p].sq_ptr.idx)) begin
        store_issue[p] = by_sq[d.st_issue[p].sq_ptr.idx];
      end
    end
  endfunction

  function void issues(tb_sample_t s, tb_drive_t d);
    for (int p = 0; p < LD_PIPES; p++) begin
      if (d.ld_issue_valid[p] && s.ld_issue_ready[p] && by_lq.exists(d.ld_issue[p].lq_ptr.idx)) begin
        if (behind_barrier(by_lq[d.ld_issue[p].lq_ptr.idx])) barrier_issues++;
      end
    end
  endfunction

  function void remove(tb_squash_op op);
    by_rob.delete(op.rob_id);
    if (op.op.op != OP_STORE && by_lq.exists(op.lq_ptr.idx) && by_lq[op.lq_ptr.idx] == op) begin
      by_lq.delete(op.lq_ptr.idx);
    end
    if (op.is_store() && by_sq.exists(op.sq_ptr.idx) && by_sq[op.sq_ptr.idx] == op) begin
      by_sq.delete(op.sq_ptr.idx);
    end
  endfunction

  function void flush_and_retire(tb_drive_t d);
    tb_squash_op gone[$];
    foreach (by_rob[id]) begin
      if (d.flush_valid && tb_killed(id, d.flush_rob_id, d.rob_head_id)) begin
        by_rob[id].killed = tb_cycle;
        gone.push_back(by_rob[id]);
      end else if (env.rob.find(id) < 0) begin
        gone.push_back(by_rob[id]);
      end
    end
    foreach (gone[i]) remove(gone[i]);
  endfunction

  function void dispatches(tb_sample_t s, tb_drive_t d);
    if (!(|d.disp_valid && s.disp_ready && !d.flush_valid)) return;
    for (int k = 0; k < DISP_WIDTH; k++) begin
      int          idx;
      tb_squash_op             op;
      tb_squash_op::pa_queue_t dws;
      if (!d.disp_valid[k]) continue;
      idx = env.rob.find(d.disp_slot[k].rob_id);
      if (idx < 0) continue;
      op = new(next_serial, env.rob.q[idx], env.pt);
      next_serial++;
      ops.push_back(op);
      by_rob[op.rob_id] = op;
      if (op.op.op != OP_STORE) by_lq[op.lq_ptr.idx] = op;
      if (op.is_store()) by_sq[op.sq_ptr.idx] = op;
      dws = op.dwords();
      foreach (dws[i]) begin
        if (op.is_load()) loads_by_dw[dws[i]].push_back(op);
        if (op.is_store()) stores_by_dw[dws[i]].push_back(op);
      end
    end
  endfunction

  function void observe(tb_sample_t s, tb_drive_t d);
    writebacks(s);
    load_passes(s, d);
    store_addresses(s, d);
    issues(s, d);
    if (s.replay_valid) begin
      request_t r;
      r.cycle  = tb_cycle;
      r.rob_id = s.replay_rob_id;
      r.op     = lookup_rob(s.replay_rob_id);
      requests.push_back(r);
    end
    flush_and_retire(d);
    dispatches(s, d);
  endfunction

  // ===========================================================================
  // True violations
  // ===========================================================================

  typedef tb_squash_op op_queue_t[$];

  // Loads or stores of any doubleword that the operation touches, once each
  function op_queue_t near(tb_squash_op op, bit stores);
    op_queue_t               found;
    bit                      seen [int];
    tb_squash_op::pa_queue_t dws;
    dws = op.dwords();
    foreach (dws[d]) begin
      op_queue_t list;
      if (stores && stores_by_dw.exists(dws[d])) list = stores_by_dw[dws[d]];
      if (!stores && loads_by_dw.exists(dws[d])) list = loads_by_dw[dws[d]];
      foreach (list[i]) begin
        if (seen.exists(list[i].serial)) continue;
        seen[list[i].serial] = 1'b1;
        found.push_back(list[i]);
      end
    end
    return found;
  endfunction

  // The load took its value in a pass whose L1 was no later than the
  // store's S1, so its search did not see the store, and no store between
  // the two that its search did see supplied the bytes instead. An LR or a
  // split load reads at the ROB head once every older store is written, so
  // it never violates.
  function int violation(tb_squash_op store, tb_squash_op load, longint cycle);
    tb_squash_op stores[$];
    if (load.op.op != OP_LOAD || load.crosses()) return 0;
    if (load.serial <= store.serial || !load.overlaps(store) || !load.live_at(cycle + 1)) return 0;
    if (load.value_l1 < 0) return (load.wb_cycle < 0) ? -1 : 0;
    if (load.value_l1 > cycle) return 0;
    stores = near(load, 1);
    foreach (stores[i]) begin
      tb_squash_op between;
      between = stores[i];
      if (between.serial > store.serial && between.serial < load.serial &&
          between.overlaps(load) && between.addr_cycle >= 0 && between.addr_cycle < load.value_l1) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Why a load is no violator of the stores written in one cycle
  function void explain(tb_squash_op load, longint cycle);
    tb_squash_op writes[$];
    tb_squash_op older [$];
    if (load == null) return;
    older = near(load, 1);
    foreach (older[i]) begin
      if (older[i].serial < load.serial && older[i].overlaps(load)) begin
        tb_info($sformatf("  older %s address written in cycle %0d, killed in cycle %0d",
                          older[i].describe(), older[i].addr_cycle, older[i].killed));
      end
    end
    if (!address_writes.exists(cycle)) return;
    writes = address_writes[cycle];
    foreach (writes[k]) begin
      tb_squash_op stores[$];
      string       why;
      if (!writes[k].overlaps(load)) continue;
      why    = (writes[k].serial > load.serial) ? "it is younger than the load" : "";
      stores = near(load, 1);
      foreach (stores[i]) begin
        if (stores[i].serial > writes[k].serial && stores[i].serial < load.serial &&
            stores[i].overlaps(load) && stores[i].addr_cycle >= 0 &&
            stores[i].addr_cycle < load.value_l1) begin
          why = $sformatf("the pass saw %s, written in cycle %0d, between the two",
                          stores[i].describe(), stores[i].addr_cycle);
        end
      end
      tb_info($sformatf("  %s written in cycle %0d overlaps it, not a violation because %s",
                        writes[k].describe(), cycle, why));
    end
  endfunction

  // Oldest true violator among the loads that one cycle's address writes
  // find, counting only the loads still live in the given cycle
  function tb_squash_op oldest_violator(longint cycle, longint live_cycle);
    tb_squash_op oldest;
    tb_squash_op writes[$];
    oldest = null;
    if (!address_writes.exists(cycle)) return null;
    writes = address_writes[cycle];
    foreach (writes[k]) begin
      tb_squash_op loads[$];
      loads = near(writes[k], 0);
      foreach (loads[j]) begin
        if (violation(writes[k], loads[j], cycle) == 1 && loads[j].live_at(live_cycle) &&
            (oldest == null || loads[j].serial < oldest.serial)) begin
          oldest = loads[j];
        end
      end
    end
    return oldest;
  endfunction

  // A request is due two cycles after an address write that finds a true
  // violator still live in the request cycle. A request for a violator that
  // the flush of the request cycle kills is allowed but not due. A request
  // is undecided when its load was killed before it showed the pass it took
  // its value from, and spurious when it is neither due, allowed nor
  // undecided.
  function void evaluate(output int unsigned due, output int unsigned allowed,
                         output int unsigned undecided, output int unsigned spurious,
                         output int unsigned missed);
    tb_squash_op named[longint];
    due       = 0;
    allowed   = 0;
    undecided = 0;
    spurious  = 0;
    missed    = 0;
    foreach (requests[i]) named[requests[i].cycle] = requests[i].op;

    foreach (address_writes[cycle]) begin
      tb_squash_op oldest;
      oldest = oldest_violator(cycle, cycle + 2);
      if (oldest == null) continue;
      due++;
      if (!named.exists(cycle + 2)) begin
        missed++;
        tb_error($sformatf(
                 "no replay request in cycle %0d for %s, which took its value in a pass with L1 in cycle %0d, no later than an older store's address write in cycle %0d",
                 cycle + 2,
                 oldest.describe(),
                 oldest.value_l1,
                 cycle
                 ));
      end else if (named[cycle+2] != null && named[cycle+2].serial > oldest.serial) begin
        missed++;
        tb_error($sformatf(
                 "replay request in cycle %0d names %s, but the older %s also violated",
                 cycle + 2,
                 named[cycle+2].describe(),
                 oldest.describe()
                 ));
      end
    end

    foreach (requests[i]) begin
      int          verdict;
      longint      cycle;
      tb_squash_op writes [$];
      cycle   = requests[i].cycle - 2;
      verdict = 0;
      if (oldest_violator(cycle, cycle + 2) != null) continue;
      if (requests[i].op != null && address_writes.exists(cycle)) begin
        writes = address_writes[cycle];
        foreach (writes[k]) begin
          int one;
          one = violation(writes[k], requests[i].op, cycle);
          if (one == 1 || (one == -1 && verdict == 0)) verdict = one;
        end
      end
      if (verdict == 1) begin
        allowed++;
      end else if (verdict == -1) begin
        undecided++;
      end else begin
        spurious++;
        tb_error($sformatf(
                 "spurious replay request in cycle %0d for %s%s",
                 requests[i].cycle,
                 (requests[i].op == null) ? $sformatf("rob %0d", requests[i].rob_id) :
                     requests[i].op.describe(),
                 (requests[i].op == null) ? "" : $sformatf(
                     ", whose value came from a pass with L1 in cycle %0d, killed in cycle %0d",
                     requests[i].op.value_l1,
                     requests[i].op.killed
                 )
                 ));
        explain(requests[i].op, cycle);
      end
    end
  endfunction

endclass

class tb_squash_tests extends tb_review_tests;

  tb_squash_monitor mon;
  bit               hold_replays;
  int unsigned      released_early;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "squash_wait_data",
      "squash_partial",
      "squash_csb",
      "squash_mshr",
      "squash_barrier",
      "squash_lr",
      "squash_forward",
      "squash_random",
      "barrier_requests",
      "barrier_random":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "squash_wait_data": squash_park(WAIT_DATA);
      "squash_partial":   squash_park(WAIT_SQ);
      "squash_csb":       squash_park(WAIT_CSB);
      "squash_mshr":      squash_park(WAIT_MSHR);
      "squash_barrier":   squash_park(WAIT_BARRIER);
      "squash_lr":        squash_park(WAIT_HEAD);
      "squash_forward":   squash_park(WAIT_NONE);
      "squash_random":    squash_random();
      "barrier_requests": barrier_requests();
      "barrier_random":   barrier_random();
      default:            tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Monitor
  // ===========================================================================

  // Runs after the models of each edge and before the test's own tick
  task automatic start_monitor();
    mon          = new(env);
    hold_replays = 1'b0;
    fork
      forever begin
        @(posedge sys.clk_i);
        #0.2ns;
        if (!env.in_reset) begin
          mon.observe(env.last_sample, env.last_drive);
          if (hold_replays) pace_replays();
        end
      end
    join_none
  endtask

  // A violation flush waits until its load has written back, so that the
  // pass the load took its value from is seen. Requests for an LR, SC or AMO
  // are flushed at once because a held flush of a busy ROB head never lands.
  function void pace_replays();
    foreach (env.rob.q[i]) begin
      tb_rob_entry_t e;
      e = env.rob.q[i];
      if (!e.replay_pending) continue;
      if (e.op.op != OP_LOAD || e.wb_count > 0) begin
        if (e.replay_cycle > tb_cycle + 2) env.rob.q[i].replay_cycle = tb_cycle + 2;
      end else if (e.replay_cycle < tb_cycle + 3) begin
        env.rob.q[i].replay_cycle = tb_cycle + 3;
        if (tb_cycle - mon_request_cycle(e.rob_id) > 3000) begin
          env.rob.q[i].replay_cycle = tb_cycle + 2;
          released_early++;
        end
      end
    end
  endfunction

  function longint mon_request_cycle(rob_id_t id);
    for (int i = mon.requests.size() - 1; i >= 0; i--) begin
      if (mon.requests[i].rob_id == id) return mon.requests[i].cycle;
    end
    return tb_cycle;
  endfunction

  // ===========================================================================
  // Directed: an older store resolves around a load that parks
  // ===========================================================================
  // Each round issues the load and, lag cycles later, the older store whose
  // address overlaps it. Lags 0 to 3 write the store address while the load
  // is in L1 to L4, lag 6 while it is parked. The load parks for the reason
  // under test and searches again, so no round needs a replay request. With
  // WAIT_NONE the load instead forwards from a younger store whose address
  // it saw, so it read the right value.

  localparam int unsigned Lags[6] = '{0, 1, 2, 3, 6, 14};

  task automatic squash_park(ld_wait_e reason);
    int unsigned total_replays;
    int unsigned rounds;
    directed_cfg();
    if (reason == WAIT_MSHR) cfg.mshr_count = 1;
    build_env();
    env.prog.map_data_pages(env.pt, 4, 0);
    start();
    total_replays = 0;
    rounds        = (reason == WAIT_HEAD) ? 6 : 5;
    for (int r = 0; r < rounds && !too_many_errors(); r++) begin
      int unsigned replays;
      park_round(reason, r, Lags[r], replays);
      total_replays += replays;
    end
    finish_program();
    expect_reg(REG_CNT_VIOLATIONS, '0, "CNT_VIOLATIONS");
    tb_info($sformatf("%0d rounds for wait reason %s, %0d replay requests", rounds, reason.name(),
                      total_replays));
  endtask

  function xdata_t round_data(int r, int k);
    return 64'h5100_0000_0000_0000 | (64'(r) << 16) | 64'(k);
  endfunction

  task automatic park_round(ld_wait_e reason, int r, int unsigned lag, output int unsigned replays);
    vaddr_t         x;
    int             blocker;
    int             store;
    int             load;
    longint         issue;
    longint         window;
    xdata_t         parks_before;
    xdata_t         parks_after;
    int unsigned    replays_before;
    tb_review_watch w;
    string          what;

    x       = env.prog.page_va(1 + r % 2) + vaddr_t'(r * 256 + 64);
    what    = $sformatf("%s round %0d, store address %0d cycles after the load issue",
                        reason.name(), r, lag);
    blocker = -1;

    // Program of the round
    case (reason)
      WAIT_DATA: begin
        store   = add_store(x, round_data(r, 1), 1);
        blocker = add_store(x, round_data(r, 2));
        load    = add_load(x, 1);
      end
      WAIT_NONE: begin
        store   = add_store(x, round_data(r, 1), 1);
        blocker = add_store(x, round_data(r, 2));
        load    = add_load(x + 64'd4, 1, SIZE_W);
      end
      WAIT_SQ: begin
        store   = add_store(x, round_data(r, 1), 1);
        blocker = add_store(x + 64'd2, round_data(r, 2), 0, SIZE_H);
        load    = add_load(x, 1);
      end
      WAIT_CSB: begin
        blocker = add_store(x + 64'd4, round_data(r, 2), 0, SIZE_W);
        store   = add_store(x, round_data(r, 1), 1, SIZE_W);
        load    = add_load(x, 1);
      end
      WAIT_BARRIER: begin
        store = add_store(x, round_data(r, 1), 1);
        env.prog.add_fence(4'b0011, 4'b0011);
        load = add_load(x, 1);
      end
      WAIT_HEAD: begin
        store = add_store(x, round_data(r, 1), 1);
        env.prog.add_lr(x, SIZE_D);
        env.prog.ops[$].issue_delay = Held;
        load = env.prog.ops.size() - 1;
      end
      default: begin
        store = add_store(x, round_data(r, 1), 1);
        load  = add_load(x, 1);
      end
    endcase
    env.l1d.prewarm(env.line_of(x));
    reg_read(REG_CNT_REPLAY_BASE + 8'(8 * int'(reason)), parks_before);

    // Blocking state ahead of the load
    if (reason == WAIT_CSB) cfg.wr_stall_pct = 100;
    env.disp.stop_at = load + 1;
    wait_dispatched(load, what);
    case (reason)
      WAIT_DATA: void'(set_data_cycle(blocker, longint'(Held)));
      WAIT_CSB: begin
        for (int i = 0; i < 100 && env.rob.find_prog(blocker) >= 0; i++) tick();
        ticks(4);
        if (env.rob.find_prog(blocker) >= 0) tb_error($sformatf("%s: CSB store not retired", what));
      end
      default: ;
    endcase
    if (reason == WAIT_SQ || reason == WAIT_NONE) wait_completed(blocker, "younger store");
    if (blocker >= 0 && reason == WAIT_DATA) begin
      for (int i = 0; i < 20 && sched_item(blocker) >= 0 &&
           env.sched.items[sched_item(blocker)].need_addr; i++) begin
        tick();
      end
    end
    ticks(2);

    // Load and store address issue
    w              = watch(load, 0);
    replays_before = env.rob.replay_requests;
    issue          = tb_cycle + 3;
    window         = issue + longint'(lag);
    void'(release_issue(load, issue));
    void'(release_issue(store, window));
    if (reason == WAIT_MSHR) begin
      line_addr_t line;
      line = env.line_of(env.prog.page_va(3)) + line_addr_t'(r);
      env.l1d.fetching[line] = issue + longint'(lag) + 12;
      env.l1d.mshr_busy++;
    end
    tick_until(window - 1);
    if (sched_item(store) < 0 || !env.sched.items[sched_item(store)].need_addr) begin
      tb_error($sformatf("%s: store address issued early", what));
    end
    tick();
    if (sched_item(store) >= 0 && env.sched.items[sched_item(store)].need_addr) begin
      tb_error($sformatf("%s: store address not issued in cycle %0d, case not exercised", what,
                         window));
    end
    tick_until(window + 6);
    if (w.first_issue != issue) begin
      tb_error($sformatf("%s: load issued in cycle %0d, not %0d, case not exercised", what,
                         w.first_issue, issue));
    end
    if (reason != WAIT_NONE && w.first_wb_cycle == issue + 4) begin
      tb_error($sformatf("%s: load wrote back in its first pass, case not exercised", what));
    end

    // Release the blocking state and finish
    case (reason)
      WAIT_DATA: void'(set_data_cycle(blocker, tb_cycle + 2));
      WAIT_CSB:  cfg.wr_stall_pct = 0;
      default: ;
    endcase
    finish_round(what, 600);
    replays = env.rob.replay_requests - replays_before;
    if (replays != 0) begin
      tb_error($sformatf("%s: %0d replay requests for a load that parks and searches again",
                         what, replays));
    end
    void'(retired_ok(w, what));
    if (reason == WAIT_NONE && replays == 0 && w.first_wb_cycle != issue + 4) begin
      tb_error($sformatf("%s: load did not forward in its first pass, case not exercised", what));
    end
    reg_read(REG_CNT_REPLAY_BASE + 8'(8 * int'(reason)), parks_after);
    if (reason != WAIT_NONE && parks_after == parks_before && replays == 0) begin
      tb_error($sformatf("%s: CNT_REPLAY[%0d] did not count a park, case not exercised", what,
                         int'(reason)));
    end
  endtask

  // ===========================================================================
  // Random: squash count against the true violations
  // ===========================================================================
  // A true violation is a load that took its value, by a writeback on a load
  // pipe or by miss data, in a pass whose L1 was no later than the S1 cycle
  // of an older store that overlaps it, where no store between the two whose
  // address the pass saw supplied the bytes. Its replay request is due two
  // cycles after that S1 unless a flush kills the load by then, and a cycle
  // with several such loads gives one request for the oldest. Invalidations, branch flushes and DTLB misses are
  // off, so every replay request is a violation request and every store
  // address write is seen at its issue.

  task automatic squash_random();
    xdata_t      violations;
    xdata_t      inv_squashes;
    int unsigned due;
    int unsigned allowed;
    int unsigned undecided;
    int unsigned spurious;
    int unsigned missed;
    cfg.set_stress();
    cfg.mispredict_pct      = 0;
    cfg.nuke_permille       = 0;
    cfg.inv_permille        = 0;
    cfg.tlb_capacity        = TLB_SLOTS;
    cfg.tlb_prewarm         = 1;
    cfg.tlb_evict_permille  = 0;
    cfg.replay_delay_max    = 1_000_000;
    cfg.hang_cycles         = 8000;
    tb_waive_replay_bound({"the ROB holds each violation flush until its load has written back, ",
                           "so that the monitor sees the pass the load took its value from"});
    build_env();
    start_monitor();
    hold_replays = 1'b1;
    env.prog.map_data_pages(env.pt, 4, 1);
    env.prog.gen_pairs(600, cfg.gap_max);
    env.prog.gen_random(1200, 2, 2, cfg.gap_max);
    env.prog.gen_pairs(600, cfg.gap_max);
    start();

    // Speculative mode for the first half, store-set mode after it
    reg_write(REG_CTRL, 64'd2);
    env.disp.stop_at = env.prog.ops.size() / 2;
    finish_round("speculative half", 100000);
    reg_write(REG_CTRL, 64'd0);
    env.disp.stop_at = env.prog.ops.size();
    finish_round("store-set half", 100000);
    drain_and_compare();

    mon.evaluate(due, allowed, undecided, spurious, missed);
    reg_read(REG_CNT_VIOLATIONS, violations);
    reg_read(REG_CNT_INV_SQUASH, inv_squashes);
    tb_info($sformatf(
            "squashes: %0d replay requests, CNT_VIOLATIONS %0d, %0d due to true violations, %0d allowed, %0d undecided, %0d spurious, %0d missed",
            mon.requests.size(),
            violations,
            due,
            allowed,
            undecided,
            spurious,
            missed
            ));
    tb_info($sformatf("%0d flushes released before the load wrote back, %0d unexplained late results",
                      released_early, mon.unexplained_late));
    if (violations != xdata_t'(mon.requests.size()) || inv_squashes != 0) begin
      tb_error($sformatf("CNT_VIOLATIONS %0d and CNT_INV_SQUASHES %0d for %0d replay requests",
                         violations, inv_squashes, mon.requests.size()));
    end
    if (violations != xdata_t'(due) + xdata_t'(allowed) + xdata_t'(undecided)) begin
      tb_error($sformatf("CNT_VIOLATIONS %0d differs from %0d due, %0d allowed and %0d undecided",
                         violations, due, allowed, undecided));
    end
    if (mon.store_replays != 0 || mon.unexplained_late != 0) begin
      tb_error("testbench: store replays or late results without a miss, the count is not exact");
    end
    if (due < 20) tb_error("fewer than 20 true violations, case not exercised");
  endtask

  // ===========================================================================
  // Barriers: no L1D request from a load behind one
  // ===========================================================================
  // A held older load keeps each barrier from completing while younger loads
  // issue. Every one of their L1D requests that the L1D sees killed in L2
  // with a DTLB hit and no flush is counted, and none is allowed.

  task automatic barrier_requests();
    int unsigned kinds;
    int          holders[$];
    int          lasts  [$];
    directed_cfg();
    build_env();
    start_monitor();
    env.prog.map_data_pages(env.pt, 4, 0);
    kinds = (mem_model == MM_RVTSO) ? 11 : 8;
    for (int k = 0; k < kinds; k++) begin
      vaddr_t x;
      x = env.prog.page_va(k % 3) + vaddr_t'(k * 256);
      holders.push_back(add_load(x + 64'h80, 1));
      case (k)
        0: env.prog.add_fence(4'b0010, 4'b0010);
        1: env.prog.add_fence(4'b0011, 4'b0011);
        2: env.prog.add_fence(4'b0001, 4'b0010);
        3: env.prog.add_fence(4'b0011, 4'b0011, 1);
        4: env.prog.add_fence_i();
        5: env.prog.add_lr(x, SIZE_D, 1, 0);
        6: begin
          env.prog.add_lr(x, SIZE_D);
          env.prog.add_sc(x, SIZE_D, 64'h5c00 + 64'(k), 1, 0);
        end
        7: env.prog.add_amo(AMO_ADD, x, SIZE_D, 64'd3, 1, 0);
        8: env.prog.add_lr(x, SIZE_W);
        9: env.prog.add_amo(AMO_OR, x, SIZE_W, 64'h10);
        default: begin
          env.prog.add_lr(x + 64'h8, SIZE_D);
          env.prog.add_sc(x + 64'h8, SIZE_D, 64'h5c00 + 64'(k));
        end
      endcase
      for (int j = 0; j < 4; j++) void'(add_load(x + 64'h40 + vaddr_t'(8 * j)));
      lasts.push_back(env.prog.ops.size() - 1);
    end
    start();

    for (int k = 0; k < kinds && !too_many_errors(); k++) begin
      int unsigned issues_before;
      int unsigned kills_before;
      string       what;
      what             = $sformatf("barrier kind %0d", k);
      issues_before    = mon.barrier_issues;
      kills_before     = mon.barrier_kills;
      env.disp.stop_at = lasts[k] + 1;
      wait_dispatched(lasts[k], what);
      ticks(30);
      void'(release_issue(holders[k], tb_cycle + 2));
      finish_round(what, 600);
      if (mon.barrier_issues - issues_before < 4) begin
        tb_error($sformatf("%s: %0d loads issued behind it, case not exercised", what,
                           mon.barrier_issues - issues_before));
      end
      if (mon.barrier_kills != kills_before) begin
        tb_error($sformatf("%s: %0d L1D requests killed behind it", what,
                           mon.barrier_kills - kills_before));
      end
    end
    finish_program();
    tb_info($sformatf(
            "%0d loads issued behind a barrier, %0d L1D requests while one showed incomplete, %0d killed",
            mon.barrier_issues,
            mon.barrier_requests,
            mon.barrier_kills
            ));
  endtask

  task automatic barrier_random();
    cfg.set_stress();
    build_env();
    start_monitor();
    env.prog.map_data_pages(env.pt, 6, 1);
    env.prog.gen_random(1500, 8, 8, cfg.gap_max);
    start();
    env.disp.stop_at = env.prog.ops.size();
    run_program(200000);
    drain_and_compare();
    tb_info($sformatf(
            "%0d loads issued behind a barrier, %0d L1D requests while one showed incomplete, %0d killed there, %0d killed for other reasons",
            mon.barrier_issues,
            mon.barrier_requests,
            mon.barrier_kills,
            mon.other_kills
            ));
    if (mon.barrier_kills != 0) begin
      tb_error($sformatf("%0d L1D requests killed behind a barrier", mon.barrier_kills));
    end
    if (mon.barrier_issues < 50) tb_error("fewer than 50 loads issued behind a barrier");
  endtask

endclass
