// =============================================================================
// tb_test_base.svh : run, reset, register and measurement steps of a test
// =============================================================================

class tb_test_base;

  virtual tb_sys_if sys;
  mem_model_e       mem_model;
  tb_cfg            cfg;
  tb_env            env;
  string            name;
  int unsigned      seed;
  tb_random         rng;

  function new(virtual tb_sys_if sys, mem_model_e mem_model);
    this.sys       = sys;
    this.mem_model = mem_model;
    cfg            = new();
    cfg.mem_model  = mem_model;
    void'($value$plusargs("RETIRE_AT_COMPLETION=%d", cfg.retire_at_completion));
  endfunction

  function string build_name();
    return (mem_model == MM_RVTSO) ? "RVTSO" : "RVWMO";
  endfunction

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge sys.clk_i);
  endtask

  function void build_env();
    env = new(cfg, seed);
  endfunction

  // Asserted part way into a cycle, released just after a rising edge
  task automatic assert_reset();
    repeat (rng.range(1, 23)) #0.1ns;
    sys.rst_ni = 1'b0;
  endtask

  task automatic release_reset(int unsigned hold);
    cycles(hold);
    #0.2ns;
    sys.rst_ni = 1'b1;
  endtask

  task automatic reset_dut(int unsigned hold);
    assert_reset();
    release_reset(hold);
  endtask

  function bit too_many_errors();
    return tb_errors >= MAX_ERRORS || tb_hung;
  endfunction

  task automatic run_program(longint max_cycles);
    longint limit;
    limit = tb_cycle + max_cycles;
    while (!env.finished()) begin
      cycles(1);
      if (too_many_errors()) return;
      if (tb_cycle > limit) begin
        tb_error($sformatf(
                 "program not finished after %0d cycles, %0d of %0d dispatched, %0d live",
                 max_cycles,
                 env.disp.next_prog,
                 env.prog.ops.size(),
                 env.rob.live_ops()
                 ));
        return;
      end
    end
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================

  task automatic reg_access(logic [REG_ADDR_W-1:0] addr, bit write, xdata_t wdata,
                            output xdata_t rdata);
    int unsigned count_before;
    count_before = env.regs.results.size();
    env.regs.push(addr, write, wdata);
    for (int i = 0; i < 20 && env.regs.results.size() == count_before; i++) cycles(1);
    if (env.regs.results.size() == count_before) begin
      tb_error($sformatf("register access to %h got no response", addr));
      rdata = '0;
      return;
    end
    rdata = env.regs.results[count_before];
  endtask

  task automatic reg_read(logic [REG_ADDR_W-1:0] addr, output xdata_t rdata);
    reg_access(addr, 1'b0, '0, rdata);
  endtask

  task automatic reg_write(logic [REG_ADDR_W-1:0] addr, xdata_t wdata);
    xdata_t unused;
    reg_access(addr, 1'b1, wdata, unused);
  endtask

  task automatic expect_reg(logic [REG_ADDR_W-1:0] addr, xdata_t expected, string what);
    xdata_t value;
    reg_read(addr, value);
    if (value !== expected) begin
      tb_error($sformatf("%s (register %h) reads %h, expected %h", what, addr, value, expected));
    end
  endtask

  // ===========================================================================
  // End of a program
  // ===========================================================================

  // Committed stores are written once STATUS shows empty queues
  task automatic drain_and_compare();
    xdata_t status;
    int     polls;
    polls = 0;
    do begin
      cycles(8);
      reg_read(REG_STATUS, status);
      polls++;
    end while (status[23:0] != '0 && polls < 1000 && !too_many_errors());
    if (status[23:0] != '0) begin
      tb_error($sformatf("queues not empty after the program: STATUS %h", status));
      return;
    end
    if (!status[24]) tb_error("STATUS shows the L1D offline after the program");
    if (status[25] != (mem_model == MM_RVTSO)) begin
      tb_error($sformatf("STATUS build bit %0b on the %s build", status[25], build_name()));
    end
    cycles(4);
    if (env.l1d.writes_pending() != 0) tb_error("L1D writes pending with empty queues");
    void'(env.ref_model.compare_image(env.l1d.mem, "final memory"));
  endtask

  // Retired loads and stores a cycle over a window
  task automatic measure(longint window, output real loads, output real stores);
    longint loads_start;
    longint stores_start;
    loads_start  = env.rob.retired_loads;
    stores_start = env.rob.retired_stores;
    cycles(int'(window));
    loads  = real'(env.rob.retired_loads - loads_start) / real'(window);
    stores = real'(env.rob.retired_stores - stores_start) / real'(window);
  endtask

  // Start of every test: reset with the models built
  task automatic start(int unsigned hold = 5);
    env.prepare();
    sys.rst_ni = 1'b0;
    cycles(hold);
    #0.2ns;
    sys.rst_ni = 1'b1;
    cycles(1);
  endtask

endclass
