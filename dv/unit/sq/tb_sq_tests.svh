// =============================================================================
// tb_sq_tests.svh : directed and random tests of the SQ unit
// =============================================================================

class tb_sq_tests;

  virtual tb_sys_if sys;
  mem_model_e       mem_model;
  tb_sq_env         env;
  tb_random         rng;
  string            name;
  int unsigned      seed;
  longint           watchdog;

  localparam ppn_t PageA = 44'h0a_b000;
  localparam ppn_t PageB = 44'h0c_d000;

  function new(virtual tb_sys_if sys, mem_model_e mem_model);
    this.sys       = sys;
    this.mem_model = mem_model;
  endfunction

  function string build_name();
    return mem_model == MM_RVTSO ? "RVTSO" : "RVWMO";
  endfunction

  // ===========================================================================
  // Run one test
  // ===========================================================================

  task automatic run();
    int assert_errors;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng      = new(seed, 7);
    env      = new(mem_model, seed);
    watchdog = 200000;
    fork
      run_test();
      begin
        wait (tb_cycle >= watchdog);
        tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog));
      end
    join_any
    disable fork;
    env.report();
    assert_errors = $c("Verilated::threadContextp()->errorCount()");
    if (tb_errors == 0 && assert_errors == 0) begin
      $display("PASS %s %s", name, build_name());
    end else begin
      $display("FAIL %s %s (%0d errors, %0d assertion failures)", name, build_name(), tb_errors,
               assert_errors);
    end
  endtask

  task automatic run_test();
    case (name)
      "forward_contained":       forward_contained();
      "forward_waits_for_data":  forward_waits_for_data();
      "partial_overlap_waits":   partial_overlap_waits();
      "two_older_stores":        two_older_stores();
      "younger_store_ignored":   younger_store_ignored();
      "alias_4k":                alias_4k();
      "address_in_search_cycle": address_in_search_cycle();
      "unknown_address_modes":   unknown_address_modes();
      "dependence_wait":         dependence_wait();
      "dependence_mode_change":  dependence_mode_change();
      "set_resolve_chain":       set_resolve_chain();
      "split_store_wait":        split_store_wait();
      "leave_during_search":     leave_during_search();
      "csb_fallback":            csb_fallback();
      "flush_forward_in_flight": flush_forward_in_flight();
      "flush_walk_back":         flush_walk_back();
      "committed_not_flushed":   committed_not_flushed();
      "completion_rules":        completion_rules();
      "drain_order":             drain_order();
      "dtlb_miss_replay":        dtlb_miss_replay();
      "atomic_leaves_alone":     atomic_leaves_alone();
      "fault_store":             fault_store();
      "random_traffic":          random_traffic(PRED_STORE_SET, 0);
      "random_conservative":     random_traffic(PRED_CONSERVATIVE, 0);
      "random_speculative":      random_traffic(PRED_SPECULATIVE, 0);
      "random_split":            random_traffic(PRED_STORE_SET, 1);
      "random_full_sq":          random_traffic(PRED_STORE_SET, 2);
      "random_flush_heavy":      random_traffic(PRED_STORE_SET, 3);
      "random_dense_overlap":    random_traffic(PRED_STORE_SET, 4);
      "random_tlb_misses":       random_traffic(PRED_STORE_SET, 5);
      "random_init":             random_traffic(PRED_STORE_SET, 0);
      "reset_traffic":           reset_traffic();
      default:                   tb_error($sformatf("unknown test '%s'", name));
    endcase
  endtask

  // ===========================================================================
  // Steps
  // ===========================================================================

  // Returns just after the edge, once the testbench has driven the cycle
  task automatic cycles(int unsigned count);
    repeat (count) @(posedge sys.clk_i);
    #0.1ns;
  endtask

  task automatic start();
    sys.rst_ni = 1'b0;
    cycles(4);
    @(posedge sys.clk_i);
    #0.2ns;
    sys.rst_ni = 1'b1;
    cycles(1);
  endtask

  task automatic reset_now(int unsigned hold);
    repeat (rng.range(1, 23)) #0.1ns;
    sys.rst_ni = 1'b0;
    cycles(hold);
    @(posedge sys.clk_i);
    #0.2ns;
    sys.rst_ni = 1'b1;
  endtask

  task automatic wait_until_idle(int unsigned limit);
    bit retire;
    retire          = env.auto_retire;
    env.auto_retire = 1'b1;
    for (int i = 0; i < limit && !env.idle(); i++) cycles(1);
    env.auto_retire = retire;
    if (!env.idle()) begin
      tb_error($sformatf(
               "queues not empty after %0d cycles: ROB %0d, SQ %0d, CSB empty %0b",
               limit,
               env.rob.size(),
               env.model.count(),
               env.csb.empty()
               ));
    end
  endtask

  task automatic wait_dispatched(tb_sq_op op);
    for (int i = 0; i < 50 && op.d0_cycle < 0; i++) cycles(1);
    if (op.d0_cycle < 0) tb_error($sformatf("%s not dispatched", op.describe()));
    cycles(3);
  endtask

  task automatic wait_results(tb_sq_op load, int count);
    for (int i = 0; i < 50 && load.results.size() < count; i++) cycles(1);
    if (load.results.size() < count)
      tb_error($sformatf("%s got no search result", load.describe()));
  endtask

  task automatic wait_completed(tb_sq_op op);
    for (int i = 0; i < 60 && !op.completed; i++) cycles(1);
    if (!op.completed) tb_error($sformatf("%s not completed", op.describe()));
  endtask

  task automatic wait_left(tb_sq_op op);
    for (int i = 0; i < 200 && !op.left; i++) cycles(1);
    if (!op.left) tb_error($sformatf("%s did not leave the SQ", op.describe()));
  endtask

  // Address and data of a store, then its completion
  task automatic store_ready(tb_sq_op op);
    env.issue_store(op);
    env.send_data(op);
    wait_completed(op);
  endtask

  task automatic dispatch_one(tb_sq_op op);
    tb_sq_op group[$];
    group.push_back(op);
    env.dispatch(group);
    wait_dispatched(op);
  endtask

  task automatic dispatch_all(tb_sq_op ops[$]);
    env.dispatch(ops);
    wait_dispatched(ops[ops.size()-1]);
  endtask

  // One search of a load and its result
  task automatic search(tb_sq_op load, int pipe = 0);
    int count_before;
    count_before = load.results.size();
    load.done = 1'b0;
    env.issue_load(load, pipe);
    wait_results(load, count_before + 1);
  endtask

  function void expect_result(tb_sq_op load, fwd_kind_e kind, ld_wait_e reason, string what);
    fwd_result_t r;
    if (load.results.size() == 0) begin
      tb_error($sformatf("%s: no result", what));
      return;
    end
    r = load.results[load.results.size()-1];
    if (r.kind != kind || (kind == FWD_WAIT && r.wait_reason != reason)) begin
      tb_error($sformatf(
               "%s: kind %0d reason %0d, expected kind %0d reason %0d",
               what,
               r.kind,
               r.wait_reason,
               kind,
               reason
               ));
    end
  endfunction

  // Directed tests drive every event themselves
  function void directed();
    env.auto_traffic = 1'b0;
    env.auto_flush   = 1'b0;
    env.auto_retire  = 1'b0;
    env.accept_pct   = 100;
    env.csb.send_pct = 100;
  endfunction

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  // Every size of load inside an older store of every size
  task automatic forward_contained();
    mem_size_e sizes[4] = '{SIZE_B, SIZE_H, SIZE_W, SIZE_D};
    directed();
    start();
    foreach (sizes[s]) begin
      foreach (sizes[l]) begin
        tb_sq_op   st;
        tb_sq_op   ld;
        page_ofs_t base;
        page_ofs_t inner;
        if (l > s) continue;
        base  = page_ofs_t'('h100 + 8 * (4 * s + l));
        inner = base + page_ofs_t'(tb_bytes(sizes[s]) - tb_bytes(sizes[l]));
        st    = env.make_store(PageA, base, sizes[s], rng.next());
        ld    = env.make_load(PageA, inner, sizes[l]);
        dispatch_all('{st, ld});
        store_ready(st);
        search(ld);
        expect_result(ld, FWD_DATA, WAIT_NONE, $sformatf(
                      "size %0d load in size %0d store", tb_bytes(sizes[l]), tb_bytes(sizes[s])));
      end
    end
    wait_until_idle(500);
  endtask

  // A contained load waits until the data arrives, and data in its L3 cycle
  // is taken either way
  task automatic forward_waits_for_data();
    tb_sq_op st;
    tb_sq_op ld;
    tb_sq_op late;
    directed();
    start();
    st   = env.make_store(PageA, 12'h208, SIZE_D, 64'h1122_3344_5566_7788);
    ld   = env.make_load(PageA, 12'h20c, SIZE_W);
    late = env.make_load(PageA, 12'h208, SIZE_H);
    dispatch_all('{st, ld, late});
    env.issue_store(st);
    cycles(6);
    search(ld);
    expect_result(ld, FWD_WAIT, WAIT_DATA, "load before the data");

    // L1 now, L3 two cycles on with the data
    env.issue_load(late, 1);
    cycles(1);
    env.send_data(st);
    wait_results(late, 1);
    search(ld);
    expect_result(ld, FWD_DATA, WAIT_NONE, "load after the data");
    wait_until_idle(500);
  endtask

  task automatic partial_overlap_waits();
    tb_sq_op st;
    tb_sq_op wide;
    tb_sq_op odd;
    tb_sq_op miss;
    directed();
    start();
    st   = env.make_store(PageA, 12'h304, SIZE_W, 64'hdead_beef);
    wide = env.make_load(PageA, 12'h300, SIZE_D);
    odd  = env.make_load(PageA, 12'h305, SIZE_H);
    miss = env.make_load(PageA, 12'h300, SIZE_W);
    dispatch_all('{st, wide, odd, miss});
    store_ready(st);
    search(wide);
    expect_result(wide, FWD_WAIT, WAIT_SQ, "load wider than the store");
    search(odd);
    expect_result(odd, FWD_WAIT, WAIT_SQ, "misaligned load inside the store");
    search(miss);
    expect_result(miss, FWD_NONE, WAIT_NONE, "other bytes of the doubleword");
    wide.done = 1'b1;
    odd.done  = 1'b1;
    wait_until_idle(500);
  endtask

  // The youngest older overlapping store decides, in both orders
  task automatic two_older_stores();
    tb_sq_op wide;
    tb_sq_op narrow;
    tb_sq_op ld_byte;
    tb_sq_op ld_word;
    directed();
    start();
    wide    = env.make_store(PageA, 12'h400, SIZE_D, 64'h0102_0304_0506_0708);
    narrow  = env.make_store(PageA, 12'h401, SIZE_B, 64'hee);
    ld_byte = env.make_load(PageA, 12'h401, SIZE_B);
    ld_word = env.make_load(PageA, 12'h400, SIZE_W);
    dispatch_all('{wide, narrow, ld_byte, ld_word});
    store_ready(wide);
    store_ready(narrow);
    search(ld_byte);
    expect_result(ld_byte, FWD_DATA, WAIT_NONE, "byte load of the younger byte store");
    search(ld_word);
    expect_result(ld_word, FWD_WAIT, WAIT_SQ, "word load over both stores");
    ld_word.done = 1'b1;
    wait_until_idle(500);

    // Narrow first, then the wide store covers the load
    narrow  = env.make_store(PageA, 12'h481, SIZE_B, 64'h55);
    wide    = env.make_store(PageA, 12'h480, SIZE_D, 64'hf0e0_d0c0_b0a0_9080);
    ld_word = env.make_load(PageA, 12'h480, SIZE_W);
    dispatch_all('{narrow, wide, ld_word});
    store_ready(narrow);
    store_ready(wide);
    search(ld_word);
    expect_result(ld_word, FWD_DATA, WAIT_NONE, "word load of the younger wide store");
    wait_until_idle(500);
  endtask

  task automatic younger_store_ignored();
    tb_sq_op older;
    tb_sq_op ld;
    tb_sq_op younger;
    directed();
    start();
    older   = env.make_store(PageA, 12'h500, SIZE_D, 64'haaaa_aaaa_aaaa_aaaa);
    ld      = env.make_load(PageA, 12'h500, SIZE_D);
    younger = env.make_store(PageA, 12'h500, SIZE_D, 64'hbbbb_bbbb_bbbb_bbbb);
    dispatch_all('{older, ld, younger});
    store_ready(younger);
    search(ld);
    expect_result(ld, FWD_NONE, WAIT_NONE, "only a younger store has its address");
    store_ready(older);
    search(ld, 1);
    expect_result(ld, FWD_DATA, WAIT_NONE, "older store with data");
    wait_until_idle(500);
  endtask

  // Same page offset, another physical page: no forward and no wait
  task automatic alias_4k();
    tb_sq_op st;
    tb_sq_op ld;
    tb_sq_op part;
    directed();
    start();
    st   = env.make_store(PageA, 12'h608, SIZE_D, 64'h1234_5678_9abc_def0);
    ld   = env.make_load(PageB, 12'h608, SIZE_D);
    part = env.make_load(PageB, 12'h60c, SIZE_W);
    dispatch_all('{st, ld, part});
    env.issue_store(st);
    cycles(6);
    search(ld);
    expect_result(ld, FWD_NONE, WAIT_NONE, "4K alias, store without data");
    env.send_data(st);
    cycles(2);
    search(part, 1);
    expect_result(part, FWD_NONE, WAIT_NONE, "4K alias, store with data");
    wait_until_idle(500);
  endtask

  // A store address written in the L1 cycle of a younger load is not seen by
  // that search, and is by the next one
  task automatic address_in_search_cycle();
    tb_sq_op st;
    tb_sq_op ld;
    directed();
    start();
    st = env.make_store(PageA, 12'h700, SIZE_D, 64'h0f0f_0f0f_0f0f_0f0f);
    ld = env.make_load(PageA, 12'h700, SIZE_W);
    dispatch_all('{st, ld});
    env.send_data(st);
    cycles(2);
    env.issue_store(st);
    cycles(1);
    env.issue_load(ld, 0);
    wait_results(ld, 1);
    expect_result(ld, FWD_NONE, WAIT_NONE, "address written in the load's L1 cycle");
    if (ld.results.size() == 1) begin
      search(ld, 1);
      expect_result(ld, FWD_DATA, WAIT_NONE, "next search");
    end
    wait_until_idle(500);
  endtask

  task automatic unknown_address_modes();
    pred_mode_e modes[3] = '{PRED_CONSERVATIVE, PRED_SPECULATIVE, PRED_STORE_SET};
    directed();
    start();
    foreach (modes[m]) begin
      tb_sq_op st;
      tb_sq_op ld;
      env.mode = modes[m];
      cycles(2);
      st = env.make_store(PageA, 12'h800, SIZE_D, rng.next());
      ld = env.make_load(PageB, 12'h010, SIZE_D);
      dispatch_all('{st, ld});
      search(ld);
      if (modes[m] == PRED_CONSERVATIVE) begin
        expect_result(ld, FWD_WAIT, WAIT_ADDR, "conservative mode, older address unknown");
      end else begin
        expect_result(ld, FWD_NONE, WAIT_NONE, "older address unknown");
      end
      store_ready(st);
      search(ld);
      expect_result(ld, FWD_NONE, WAIT_NONE, "older address known");
      wait_until_idle(500);
    end
  endtask

  // ===========================================================================
  // Store sets
  // ===========================================================================

  task automatic dependence_wait();
    tb_sq_op st;
    tb_sq_op other;
    tb_sq_op ld;
    tb_sq_op stale;
    directed();
    env.auto_retire = 1'b1;
    start();
    st    = env.make_store(PageA, 12'h900, SIZE_D, rng.next());
    other = env.make_store(PageB, 12'h900, SIZE_D, rng.next());
    ld    = env.make_load(PageB, 12'h040, SIZE_D);
    stale = env.make_load(PageB, 12'h048, SIZE_D);
    dispatch_all('{st, other, ld, stale});
    ld.dep_valid    = 1'b1;
    ld.dep_sq       = st.sq_ptr;
    stale.dep_valid = 1'b1;
    stale.dep_sq    = tb_ptr_add(other.sq_ptr, 1);
    search(ld);
    expect_result(ld, FWD_WAIT, WAIT_DEP, "predicted store without address");
    search(stale, 1);
    expect_result(stale, FWD_NONE, WAIT_NONE, "dependence on a younger SQ index");
    env.issue_store(st);
    cycles(6);
    search(ld);
    expect_result(ld, FWD_WAIT, WAIT_DEP, "predicted store without data");
    env.send_data(st);
    cycles(3);
    search(ld);
    expect_result(ld, FWD_NONE, WAIT_NONE, "predicted store set-resolved");
    store_ready(other);
    wait_left(st);
    search(stale, 1);
    expect_result(stale, FWD_NONE, WAIT_NONE, "dependence on a store that left");
    wait_until_idle(500);
  endtask

  // A load that took its dependence in store-set mode still waits for it
  // after a mode change
  task automatic dependence_mode_change();
    pred_mode_e modes[2] = '{PRED_SPECULATIVE, PRED_CONSERVATIVE};
    directed();
    start();
    foreach (modes[m]) begin
      tb_sq_op st;
      tb_sq_op ld;
      env.mode = PRED_STORE_SET;
      st = env.make_store(PageA, 12'ha00, SIZE_D, rng.next());
      ld = env.make_load(PageB, 12'h050, SIZE_D);
      dispatch_all('{st, ld});
      ld.dep_valid = 1'b1;
      ld.dep_sq    = st.sq_ptr;
      env.mode     = modes[m];
      cycles(2);
      search(ld);
      expect_result(ld, FWD_WAIT, WAIT_DEP, "dependence taken before the mode change");
      store_ready(st);
      search(ld);
      expect_result(ld, FWD_NONE, WAIT_NONE, "predicted store set-resolved");
      wait_until_idle(500);
    end
  endtask

  // Stores of one set resolve in program order, one link a cycle
  task automatic set_resolve_chain();
    tb_sq_op chain[$];
    longint resolved_at[4];
    directed();
    start();
    for (int k = 0; k < 4; k++) begin
      tb_sq_op st;
      st = env.make_store(PageA, page_ofs_t'('hb00 + 8 * k), SIZE_D, rng.next());
      if (k > 0) st.pred_op = chain[k-1];
      chain.push_back(st);
    end
    // Predecessor pointers follow the allocation order of one group
    env.dispatch(chain);
    for (int i = 0; i < 50 && chain[3].d0_cycle < 0; i++) begin
      @(posedge sys.clk_i);
      #0.05ns;
    end
    cycles(3);
    for (int k = 1; k < 4; k++) begin
      if (chain[k].pred_sq != chain[k-1].sq_ptr) begin
        tb_error("testbench chained the stores wrongly");
      end
    end

    // Youngest first, so only the chain holds them back
    for (int k = 3; k >= 0; k--) begin
      env.issue_store(chain[k]);
      env.send_data(chain[k]);
      cycles(1);
    end
    foreach (resolved_at[k]) resolved_at[k] = -1;
    for (int i = 0; i < 40; i++) begin
      for (int k = 0; k < 4; k++) begin
        if (resolved_at[k] < 0 && env.model.live(
                chain[k].sq_ptr
            ) && env.model.entry[chain[k].sq_ptr.idx].set_resolved) begin
          resolved_at[k] = tb_cycle;
        end
      end
      cycles(1);
    end
    for (int k = 1; k < 4; k++) begin
      if (resolved_at[k] <= resolved_at[k-1]) begin
        tb_error($sformatf(
                 "store %0d of the set resolved in cycle %0d, its predecessor in %0d",
                 k,
                 resolved_at[k],
                 resolved_at[k-1]
                 ));
      end
    end
    wait_until_idle(500);
  endtask

  // ===========================================================================
  // Split stores and the SQ to CSB move
  // ===========================================================================

  task automatic split_store_wait();
    tb_sq_op split;
    tb_sq_op distant;
    tb_sq_op after;
    directed();
    start();
    split   = env.make_store(PageA, 12'hc06, SIZE_W, rng.next());
    distant = env.make_load(PageB, 12'h0f0, SIZE_B);
    after   = env.make_store(PageA, 12'hc40, SIZE_D, rng.next());
    dispatch_all('{split, distant, after});
    env.issue_store(split);
    env.send_data(split);
    cycles(8);
    search(distant);
    expect_result(distant, FWD_WAIT, WAIT_SQ, "older split store at another address");
    if (split.completed) tb_error("split store reported complete");
    // The ordering unit cannot execute it yet, so the testbench flushes it
    // from the ROB head
    wait_until_idle(500);
  endtask

  // A store that leaves the SQ in the load's L1 cycle is read from the SQ,
  // and from the CSB by a load one cycle later
  task automatic leave_during_search();
    tb_sq_op st;
    tb_sq_op first;
    tb_sq_op second;
    directed();
    env.auto_retire = 1'b1;
    start();
    st             = env.make_store(PageA, 12'hd00, SIZE_D, 64'h7777_6666_5555_4444);
    first          = env.make_load(PageA, 12'hd00, SIZE_D);
    second         = env.make_load(PageA, 12'hd04, SIZE_W);
    env.csb.stall  = 1'b1;
    env.accept_pct = 0;
    dispatch_all('{st, first, second});
    store_ready(st);
    cycles(6);
    if (!st.committed) tb_error("store not committed");

    // Accept in the next cycle, with the first load in L1 then
    env.accept_pct = 100;
    env.csb.stall  = 1'b0;
    env.issue_load(first, 0);
    cycles(1);
    env.issue_load(second, 1);
    cycles(10);
    if (!st.left) tb_error("store did not leave the SQ");
    expect_result(first, FWD_DATA, WAIT_NONE, "load in L1 as the store leaves");
    expect_result(second, FWD_DATA, WAIT_NONE, "load in L1 after the store left");
    if (first.results.size() > 0 && first.results[0].from_sq != 1'b1) begin
      tb_error("load in L1 as the store left did not read the SQ");
    end
    if (second.results.size() > 0 && second.results[0].from_sq != 1'b0) begin
      tb_error("load after the store left did not read the CSB");
    end
    wait_until_idle(500);
  endtask

  task automatic csb_fallback();
    tb_sq_op st;
    tb_sq_op part;
    tb_sq_op covered;
    tb_sq_op over;
    tb_sq_op newer;
    directed();
    env.auto_retire = 1'b1;
    start();
    env.csb.send_pct = 0;
    st               = env.make_store(PageA, 12'he04, SIZE_W, 64'h89ab_cdef);
    dispatch_one(st);
    store_ready(st);
    wait_left(st);
    covered = env.make_load(PageA, 12'he04, SIZE_H);
    part    = env.make_load(PageA, 12'he00, SIZE_D);
    newer   = env.make_store(PageA, 12'he00, SIZE_D, 64'h1111_2222_3333_4444);
    over    = env.make_load(PageA, 12'he04, SIZE_W);
    dispatch_all('{covered, part, newer, over});
    search(covered);
    expect_result(covered, FWD_DATA, WAIT_NONE, "CSB entry covers the load");
    search(part);
    expect_result(part, FWD_WAIT, WAIT_CSB, "CSB entry covers part of the load");
    part.done = 1'b1;
    store_ready(newer);
    search(over);
    expect_result(over, FWD_DATA, WAIT_NONE, "SQ store ahead of the CSB entry");
    env.csb.send_pct = 100;
    wait_until_idle(500);
  endtask

  // ===========================================================================
  // Flush
  // ===========================================================================

  // A flush in the L2 and L3 cycles of a forwarded load kills younger stores
  // only, and one that kills the load as well
  task automatic flush_forward_in_flight();
    tb_sq_op st;
    tb_sq_op ld;
    tb_sq_op young[$];
    directed();
    start();
    for (int round = 0; round < 4; round++) begin
      st = env.make_store(PageA, 12'h100, SIZE_D, rng.next());
      ld = env.make_load(PageA, 12'h100, SIZE_D);
      young.delete();
      for (int k = 0; k < 3; k++) begin
        young.push_back(env.make_store(PageA, 12'h100, SIZE_D, rng.next()));
      end
      dispatch_all('{st, ld});
      dispatch_all(young);
      store_ready(st);
      foreach (young[k]) store_ready(young[k]);
      env.issue_load(ld, round % 2);
      cycles(1 + round % 2);
      // Rounds 0 and 1 flush after the load, 2 and 3 at the load
      env.flush(round < 2 ? young[0].rob_id : ld.rob_id);
      cycles(6);
      if (round < 2) begin
        expect_result(ld, FWD_DATA, WAIT_NONE, "load older than the flush point");
        if (!young[0].killed || !young[2].killed) tb_error("testbench did not kill the stores");
      end else if (ld.results.size() != 0) begin
        tb_error("killed load was checked");
      end
      wait_until_idle(500);
    end
  endtask

  task automatic flush_walk_back();
    tb_sq_op stores[$];
    tb_sq_op keep;
    tb_sq_op after;
    directed();
    start();

    // Kill the youngest of a few, then every entry of a full queue
    for (int k = 0; k < 6; k++) begin
      stores.push_back(env.make_store(PageA, page_ofs_t'('h200 + 8 * k), SIZE_D, rng.next()));
    end
    dispatch_all(stores);
    env.flush(stores[3].rob_id);
    cycles(4);
    after = env.make_store(PageA, 12'h280, SIZE_D, rng.next());
    dispatch_one(after);
    if (after.sq_ptr != stores[3].sq_ptr) begin
      tb_error($sformatf(
               "store after the walk-back took %s, expected %s",
               tb_ptr_str(
                   after.sq_ptr
               ),
               tb_ptr_str(
                   stores[3].sq_ptr
               )
               ));
    end
    env.flush(stores[0].rob_id);
    cycles(4);
    stores.delete();
    env.auto_retire = 1'b0;
    for (int g = 0; g < SQ_DEPTH / 4 - 1; g++) begin
      tb_sq_op group[$];
      for (int k = 0; k < 4; k++) begin
        group.push_back(env.make_store(PageB, page_ofs_t'(8 * k), SIZE_D, rng.next()));
      end
      env.dispatch(group);
      foreach (group[k]) stores.push_back(group[k]);
    end
    for (int i = 0; i < 100 && env.model.count() < SQ_DEPTH - 4; i++) cycles(1);
    if (env.model.count() != SQ_DEPTH - 4)
      tb_error($sformatf("SQ holds %0d stores", env.model.count()));
    env.flush(stores[0].rob_id);
    cycles(4);
    env.auto_retire = 1'b1;
    keep = env.make_store(PageB, 12'h300, SIZE_D, rng.next());
    dispatch_one(keep);
    store_ready(keep);
    wait_until_idle(500);
  endtask

  // Committed stores held in the SQ by a stalled CSB survive flushes, with
  // their ROB ids distant behind the head
  task automatic committed_not_flushed();
    tb_sq_op stores [$];
    tb_sq_op filler;
    directed();
    env.auto_retire = 1'b1;
    start();
    env.csb.stall  = 1'b1;
    env.accept_pct = 0;
    for (int k = 0; k < 8; k++) begin
      stores.push_back(env.make_store(PageA, page_ofs_t'('h600 + 8 * k), SIZE_D, rng.next()));
    end
    dispatch_all(stores);
    foreach (stores[k]) store_ready(stores[k]);
    cycles(6);
    foreach (stores[k]) begin
      if (!stores[k].committed) tb_error($sformatf("%s not committed", stores[k].describe()));
    end

    // Move the ROB ids on by most of their range, then flush
    for (int round = 0; round < 3; round++) begin
      env.next_rob_id += rob_id_t'(150);
      filler = env.make_store(PageB, 12'h040, SIZE_D, rng.next());
      dispatch_one(filler);
      env.flush(filler.rob_id);
      cycles(4);
      env.flush(env.rob_head());
      cycles(4);
    end
    foreach (stores[k]) if (stores[k].killed) tb_error("committed store killed");
    env.csb.stall  = 1'b0;
    env.accept_pct = 100;
    foreach (stores[k]) wait_left(stores[k]);
    wait_until_idle(500);
  endtask

  // ===========================================================================
  // Completion, commit and drain
  // ===========================================================================

  task automatic completion_rules();
    tb_sq_op data_first;
    tb_sq_op addr_first;
    tb_sq_op amo;
    directed();
    start();
    data_first = env.make_store(PageA, 12'h710, SIZE_D, rng.next());
    addr_first = env.make_store(PageA, 12'h718, SIZE_W, rng.next());
    amo        = env.make_store(PageA, 12'h720, SIZE_D, rng.next());
    amo.kind   = KIND_AMO;
    dispatch_all('{data_first, addr_first, amo});
    env.send_data(data_first);
    cycles(10);
    if (data_first.completed) tb_error("store complete with data only");
    env.issue_store(addr_first);
    cycles(12);
    if (addr_first.completed) tb_error("store complete with address only");
    env.issue_store(data_first);
    env.send_data(addr_first);
    env.issue_store(amo);
    env.send_data(amo);
    wait_completed(data_first);
    wait_completed(addr_first);
    cycles(10);
    if (amo.completed) tb_error("AMO reported on the store completion port");
    wait_until_idle(500);
  endtask

  // Two commits and two inserts a cycle in program order, under backpressure
  task automatic drain_order();
    tb_sq_op stores[$];
    directed();
    start();
    env.accept_pct   = 50;
    env.csb.send_pct = 40;
    for (int g = 0; g < 8; g++) begin
      tb_sq_op group[$];
      for (int k = 0; k < 4; k++) begin
        tb_sq_op st;
        st = env.make_store(
            (g % 2) != 0 ? PageA : PageB,
            page_ofs_t'('h800 + 8 * ((g + k) % 16)),
            SIZE_D,
            rng.next()
        );
        group.push_back(st);
        stores.push_back(st);
      end
      env.dispatch(group);
    end
    for (int i = 0; i < 60 && stores[stores.size()-1].d0_cycle < 0; i++) cycles(1);
    cycles(3);
    foreach (stores[k]) begin
      env.issue_store(stores[k]);
      env.send_data(stores[k]);
    end
    wait_until_idle(2000);
  endtask

  task automatic dtlb_miss_replay();
    tb_sq_op stores[$];
    directed();
    start();
    for (int k = 0; k < 6; k++) begin
      tb_sq_op st;
      st        = env.make_store(PageA, page_ofs_t'('h900 + 8 * k), SIZE_D, rng.next());
      st.misses = k == 5 ? 2 : 1;
      stores.push_back(st);
    end
    dispatch_all(stores);
    foreach (stores[k]) begin
      env.issue_store(stores[k]);
      env.send_data(stores[k]);
    end
    wait_until_idle(1000);
    if (env.count_replays < 7)
      tb_error($sformatf("%0d DTLB replays, expected 7", env.count_replays));
  endtask

  task automatic atomic_leaves_alone();
    tb_sq_op first_store;
    tb_sq_op amo;
    tb_sq_op ld;
    tb_sq_op after;
    directed();
    start();
    first_store = env.make_store(PageA, 12'ha40, SIZE_D, rng.next());
    amo         = env.make_store(PageA, 12'ha48, SIZE_D, rng.next());
    amo.kind    = KIND_AMO;
    ld          = env.make_load(PageA, 12'ha48, SIZE_D);
    after       = env.make_store(PageA, 12'ha50, SIZE_D, rng.next());
    dispatch_all('{first_store, amo, ld, after});
    store_ready(first_store);
    env.issue_store(amo);
    env.send_data(amo);
    cycles(8);
    search(ld);
    expect_result(ld, FWD_WAIT, WAIT_DATA, "load inside an AMO's bytes");
    env.auto_retire = 1'b1;
    store_ready(after);
    wait_left(amo);
    ld.done = 1'b1;
    wait_until_idle(500);
  endtask

  task automatic fault_store();
    tb_sq_op bad;
    tb_sq_op ld;
    directed();
    start();
    bad       = env.make_store(PageA, 12'hb40, SIZE_D, rng.next());
    bad.fault = 1'b1;
    bad.cause = EXC_STORE_PAGE;
    ld        = env.make_load(PageA, 12'hb40, SIZE_D);
    dispatch_all('{bad, ld});
    env.mode = PRED_CONSERVATIVE;
    env.issue_store(bad);
    env.send_data(bad);
    cycles(1);
    search(ld);
    expect_result(ld, FWD_WAIT, WAIT_ADDR, "faulting store has no address");
    wait_until_idle(500);
    if (!bad.killed || bad.completed) tb_error("faulting store was not flushed from the head");
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task automatic random_traffic(pred_mode_e mode, int unsigned flavor);
    int unsigned length;
    env.mode          = mode;
    env.auto_traffic  = 1'b1;
    env.auto_dispatch = 1'b1;
    env.auto_flush    = 1'b1;
    env.auto_reissue  = 1'b1;
    length            = 6000;
    case (flavor)
      1:       env.split_permille = 20;
      2: begin
        env.accept_pct     = 25;
        env.stall_permille = 20;
        env.disp_pct       = 90;
        env.csb.send_pct   = 30;
      end
      3:       env.flush_permille = 80;
      4: begin
        env.page_count   = 1;
        env.dw_count     = 2;
        env.amo_permille = 30;
        env.disp_pct     = 80;
      end
      5: begin
        env.miss_pct     = 50;
        env.st_issue_pct = 90;
      end
      default: ;
    endcase
    start();
    cycles(length);
    env.auto_dispatch  = 1'b0;
    env.auto_flush     = 1'b0;
    env.stall_permille = 0;
    env.csb.stall      = 1'b0;
    wait_until_idle(3000);
    env.final_check();
  endtask

  // Resets in mid-traffic, each followed by a dispatch and a load search in
  // the first cycle that accepts them
  task automatic reset_traffic();
    env.auto_traffic  = 1'b1;
    env.auto_dispatch = 1'b1;
    env.auto_flush    = 1'b1;
    env.auto_reissue = 1'b1;
    start();
    for (int round = 0; round < 4; round++) begin
      tb_sq_op st;
      tb_sq_op ld;
      cycles(rng.range(300, 900));
      reset_now(rng.range(1, 4));
      st = env.make_store(PageA, 12'h020, SIZE_D, rng.next());
      ld = env.make_load(PageA, 12'h020, SIZE_D);
      env.dispatch('{st});
      // The load was dispatched before the reset as distant as the search knows
      ld.d0_cycle = 0;
      ld.sq_tail  = '0;
      env.issue_load(ld, 0);
      @(posedge sys.clk_i);
      #0.1ns;
      if (st.d0_cycle != tb_cycle) tb_error("no allocation in the first cycle after reset");
      cycles(4);
      if (ld.results.size() != 1) tb_error("no search in the first cycle after reset");
      else expect_result(ld, FWD_NONE, WAIT_NONE, "load search in the first cycle after reset");
    end
    cycles(500);
    env.auto_dispatch  = 1'b0;
    env.auto_flush     = 1'b0;
    env.stall_permille = 0;
    env.csb.stall      = 1'b0;
    wait_until_idle(3000);
    env.final_check();
  endtask

endclass
