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
      "random_init":           random_traffic(3000);
      default:                 directed(known);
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

  virtual task automatic directed(output logic known);
    known = 1'b0;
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
  // Stimulus helpers
  // ===========================================================================

  function vaddr_t addr(int page, int line, int dword, int byte_ofs = 0);
    vaddr_t va = '0;
    va[63:12] = 52'h10 + 52'(page);
    va[11:6]  = 6'(line);
    va[5:3]   = 3'(dword);
    va[2:0]   = 3'(byte_ofs);
    return va;
  endfunction

  // Queue one operation for dispatch, return its index in the allocation log
  function int add(mem_op_e op, vaddr_t va = '0, mem_size_e size = SIZE_D, logic aq = 1'b0,
                   logic gap = 1'b0);
    disp_slot_t slot = '0;
    slot.op          = op;
    slot.size        = size;
    slot.aq          = aq;
    slot.is_unsigned = env.rng.chance(50);
    slot.pdst        = preg_t'(env.rng.range(0, 255));
    slot.pc          = env.rng.next();
    if (op == OP_FENCE) slot.fence_succ = 4'b0010;
    env.script_slots.push_back(slot);
    env.script_va.push_back(va);
    env.script_gap.push_back(gap);
    return env.alloc_log.size() + env.script_slots.size() - 1;
  endfunction

  // Directed loads start once the L1D is online
  task automatic dispatch();
    while (env.script_slots.size() != 0 || !env.d_online) env.step();
    env.cycles(2);
  endtask

  function lq_ptr_t ptr(int k);
    return env.alloc_log[k].lq_ptr;
  endfunction

  function int idx(int k);
    return int'(env.alloc_log[k].lq_ptr.idx);
  endfunction

  function rob_id_t rob(int k);
    return env.alloc_log[k].rob_id;
  endfunction

  function sq_ptr_t sqp(int k);
    return env.alloc_log[k].sq_ptr;
  endfunction

  function dw_addr_t dw(int k);
    return env.entry_dw(idx(k));
  endfunction

  function plan_t plan(plan_e kind, ld_wait_e reason = WAIT_NONE, sq_ptr_t store = '0,
                       int csb = 0);
    plan_t result   = empty_plan();
    result.kind     = kind;
    result.reason   = reason;
    result.wait_sq  = store;
    result.fwd_sq   = store;
    result.wait_csb = csb_idx_t'(csb);
    result.l2_report = kind == PLAN_WAIT && (reason == WAIT_DEP || reason == WAIT_ADDR);
    return result;
  endfunction

  // Issue in the next cycle in which the pipe is free, return the L0 cycle
  task automatic issue(int k, int pipe, plan_t how, output longint l0);
    env.forced[idx(k)].push_back(how);
    env.issue_req[pipe].push_back(ptr(k));
    l0 = -1;
    for (int n = 0; n < 20 && l0 < 0; n++) begin
      env.step();
      if (env.pipe[pipe][0].valid && env.pipe[pipe][0].ptr == ptr(k)) l0 = env.cycle - 1;
    end
    check(l0 >= 0, $sformatf("operation %0d was not issued", k));
  endtask

  task automatic issue_wait(int k, int pipe, plan_t how, lq_state_e state);
    longint l0;
    issue(k, pipe, how, l0);
    wait_state(k, state, 40);
  endtask

  task automatic wait_state(int k, lq_state_e state, int limit);
    for (int n = 0; n < limit; n++) begin
      if (env.ent[idx(k)].ptr == ptr(k) && env.ent[idx(k)].state == state) return;
      env.step();
    end
    env.error($sformatf("operation %0d did not reach %s", k, state.name()));
  endtask

  // Store address write in the next cycle, S2 search in the one after
  function void resolve(int pipe, int k, dw_addr_t dw_addr, byte_mask_t mask = 8'hff);
    env.st_req[pipe]      = 1'b1;
    env.st_req_ptr[pipe]  = sqp(k);
    env.st_req_dw[pipe]   = dw_addr;
    env.st_req_mask[pipe] = mask;
  endfunction

  function int squashes_of(rob_id_t id, longint first, longint last);
    int count = 0;
    foreach (env.squash_seen[n]) begin
      if (env.squash_cycle[n] >= first && env.squash_cycle[n] <= last
          && env.squash_seen[n].rob_id == id) count++;
    end
    return count;
  endfunction

  function int squashes(longint first, longint last);
    int count = 0;
    foreach (env.squash_cycle[n]) if (env.squash_cycle[n] >= first && env.squash_cycle[n] <= last) count++;
    return count;
  endfunction

  function longint replay_at(int k, longint first);
    foreach (env.replay_seen[n]) begin
      if (env.replay_cycle[n] >= first && env.replay_seen[n] == ptr(k)) return env.replay_cycle[n];
    end
    return -1;
  endfunction

  function int late_of(rob_id_t id, longint first);
    int count = 0;
    foreach (env.late_seen[n]) if (env.late_cycle[n] >= first && env.late_seen[n].rob_id == id) count++;
    return count;
  endfunction

  function void release_fill(int k);
    env.fill_release[idx(k)] = 1'b1;
  endfunction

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
