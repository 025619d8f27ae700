// =============================================================================
// tb_lq_tests.svh : load queue unit tests
// =============================================================================

class tb_lq_tests;

  virtual tb_lq_if vif;
  mem_model_e      mem_model;
  string           name;
  int unsigned     seed;
  tb_lq_env        env;
  longint          max_cycles = 60000;

  function new(virtual tb_lq_if vif, mem_model_e mem_model, string name, int unsigned seed);
    this.vif       = vif;
    this.mem_model = mem_model;
    this.name      = name;
    this.seed      = seed;
  endfunction

  function void check(logic cond, string text);
    if (!cond) env.error(text);
  endfunction

  // ===========================================================================
  // Run one test
  // ===========================================================================

  task automatic run();
    logic known = 1'b1;

    env = new(vif, mem_model, seed);
    vif.rst_ni = 1'b0;
    env.in_reset = 1'b1;
    env.drive_idle();
    fork
      watchdog();
    join_none
    env.apply_reset(4);

    case (name)
      "random_traffic":        random_traffic(4000);
      "random_backpressure":   random_backpressure();
      "random_flush":          random_flush();
      "random_reset":          random_reset();
      default:                 known = 1'b0;
    endcase

    if (!known) begin
      $display("FAIL %s %s (unknown test)", name, env.build);
    end else if (env.errors != 0) begin
      $display("%s", env.summary());
      $display("FAIL %s %s (%0d errors)", name, env.build, env.errors);
    end else begin
      $display("%s", env.summary());
      $display("PASS %s %s", name, env.build);
    end
  endtask

  task automatic watchdog();
    forever begin
      @(posedge vif.clk_i);
      if (env.cycle > max_cycles) begin
        $display("%s", env.summary());
        $display("FAIL %s %s (watchdog at cycle %0d)", name, env.build, env.cycle);
        $finish;
      end
      if (!env.in_reset && env.rob.size() != 0 && env.cycle - env.last_progress > 3000) begin
        $display("%s", env.summary());
        $display("FAIL %s %s (no retirement for 3000 cycles at cycle %0d)", name, env.build, env.cycle);
        $finish;
      end
    end
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task automatic random_traffic(int unsigned length);
    env.cycles(length);
    env.drain(3000);
  endtask

  task automatic random_backpressure();
    env.knobs.retire     = 20;
    env.knobs.late_busy  = 30;
    env.knobs.fill_pct   = 20;
    env.knobs.issue      = 30;
    env.knobs.dispatch   = 90;
    random_traffic(4000);
  endtask

  task automatic random_flush();
    env.knobs.flush_pm     = 40;
    env.knobs.store_hit    = 80;
    env.knobs.store_search = 50;
    random_traffic(4000);
  endtask

  task automatic random_reset();
    for (int n = 0; n < 4; n++) begin
      env.cycles(env.rng.range(200, 900));
      env.apply_reset(env.rng.range(1, 4));
    end
    random_traffic(500);
  endtask

endclass
