// =============================================================================
// tb_model_tests.svh : programs of the Murphi message model
// =============================================================================

class tb_model_tests extends tb_csb_tests;

  localparam int unsigned DrainRounds = 16;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    return test == "model_drain_pass";
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "model_drain_pass": model_drain_pass();
      default:            tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // CSB drain
  // ===========================================================================

  // Program T_DRAIN on a new pair of lines in each round: st x, st y, st x,
  // then ld y, ld x. The line of x is absent and the L1D drops the write
  // hints, so the write of x misses and waits in the L1D.
  // In odd rounds the second store to x is held until the first entry of x
  // is written, which gives the line two entries. The order of the first
  // writes of the two lines is counted and checked against the build.
  task automatic model_drain_pass();
    vaddr_t      x            [$];
    vaddr_t      y            [$];
    int          store_y      [$];
    int          load_y       [$];
    int          load_x       [$];
    int unsigned y_first;
    int unsigned dones_before;
    directed_cfg();
    wmo_contract();
    cfg.pf_drop_pct = 100;
    cfg.line_fetch  = 150;
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < DrainRounds; r++) begin
      x.push_back(env.prog.page_va(1) + vaddr_t'(r * 128));
      y.push_back(env.prog.page_va(1) + vaddr_t'(r * 128 + 64));
      void'(add_store(x[r], 64'h0101_0000_0000_0000 + 64'(r)));
      store_y.push_back(add_store(y[r], 64'h0202_0000_0000_0000 + 64'(r)));
      void'(add_store(x[r], 64'h0303_0000_0000_0000 + 64'(r)));
      load_y.push_back(add_load(y[r], 1));
      load_x.push_back(add_load(x[r], 1));
    end
    start();
    y_first      = 0;
    dones_before = env.l1d.late_dones;

    foreach (x[r]) begin
      tb_review_watch watch_y;
      tb_review_watch watch_x;
      int unsigned    delay;
      if (too_many_errors()) return;
      make_absent(x[r]);
      watch_y = watch(load_y[r], 0);
      watch_x = watch(load_x[r], 0);

      // stores
      env.disp.stop_at = store_y[r] + 1;
      if (r % 2 == 1) wait_writes(x[r], 1, "first entry of x");
      env.disp.stop_at = load_x[r] + 1;

      // first writes of the two lines
      for (int i = 0; i < 400 && writes_of(y[r]) == 0 && !too_many_errors(); i++) tick();
      if (writes_of(y[r]) == 0) tb_error($sformatf("round %0d: the write of y was never taken", r));
      if (writes_of(x[r]) == 0) begin
        y_first++;
        if (mem_model == MM_RVTSO) begin
          tb_error($sformatf("round %0d: RVTSO write of y sent ahead of the older entry of x", r));
        end
      end

      // loads
      wait_dispatched(load_x[r], "load of x");
      delay = r / 2;
      void'(release_issue(load_y[r], tb_cycle + 1 + longint'(delay)));
      void'(release_issue(load_x[r], tb_cycle + 2 + longint'(delay)));
      finish_round("drain round", 2000);
      void'(retired_ok(watch_y, "load of y"));
      void'(retired_ok(watch_x, "load of x"));
      if (r % 2 == 1) wait_writes(x[r], 2, "second entry of x");
    end

    $display(
        "drain: write of y first in %0d of %0d rounds, %0d done responses passed a held write (%s)",
        y_first, DrainRounds, env.l1d.late_dones - dones_before, build_name());
    if (mem_model == MM_RVWMO && y_first == 0)
      tb_error("no entry of y passed the held-back entry of x");
    if (mem_model == MM_RVWMO && env.l1d.late_dones == dones_before) begin
      tb_error("no write of y passed the write of x waiting in the L1D");
    end
    finish_program();
  endtask

endclass
