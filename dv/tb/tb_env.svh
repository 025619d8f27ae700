// =============================================================================
// tb_env.svh : behavioral models around the LSU, stepped once a cycle
// =============================================================================

class tb_env;

  typedef line_addr_t line_queue_t[$];

  tb_cfg        cfg;
  int unsigned  seed;
  tb_page_table pt;
  tb_program    prog;
  tb_ref_model  ref_model;
  tb_rob        rob;
  tb_dispatch   disp;
  tb_scheduler  sched;
  tb_dtlb       dtlb;
  tb_l1d        l1d;
  tb_regs       regs;
  tb_random     rng;

  tb_drive_t    drive_cur;
  tb_sample_t   last_sample;
  tb_drive_t    last_drive;
  bit           trace_on;
  longint       trace_from;
  bit           in_reset;
  longint       reset_exit_cycle;
  longint       idle_after_reset;
  int unsigned  resets;
  int unsigned  held_flushes;
  bit           ready_after_reset;

  // Issue to writeback latency of pipe-port writebacks, by program index
  int unsigned  pipe_latency[int];

  function new(tb_cfg cfg, int unsigned seed);
    tb_random streams[7];
    this.cfg     = cfg;
    this.seed    = seed;
    tb_bound_cfg = cfg;
    foreach (streams[i]) streams[i] = new(seed, i);
    rng                 = streams[0];
    pt                  = new();
    prog                = new(streams[1]);
    ref_model           = new(pt);
    ref_model.mem_model = cfg.mem_model;
    rob                 = new(cfg, streams[2], ref_model, pt);
    disp                = new(cfg, streams[3], prog);
    sched               = new(cfg, streams[4]);
    dtlb                = new(cfg, streams[5], pt);
    l1d                 = new(cfg, streams[6], this);
    regs                = new();

    rob.disp            = disp;
    rob.sched           = sched;
    rob.dtlb            = dtlb;
    rob.l1d             = l1d;
    disp.rob            = rob;
    disp.sched          = sched;
    sched.rob           = rob;

    drive_cur           = '0;
    in_reset            = 1'b1;
    trace_on            = $test$plusargs("TRACE");
    tb_trace            = trace_on;
    if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
    reset_exit_cycle = -1;
    idle_after_reset = -1;
  endfunction

  // Invalidation targets and warm lines come from the program once it is built
  function void prepare();
    bit seen[line_addr_t];
    foreach (prog.hot_lines[i]) begin
      line_addr_t line;
      line = line_of(prog.hot_lines[i]);
      if (!seen.exists(line)) l1d.add_hot_line(line);
      seen[line] = 1'b1;
    end
    if (cfg.l1d_prewarm) begin
      foreach (prog.ops[i]) begin
        line_queue_t lines;
        if (prog.ops[i].op == OP_FENCE || prog.ops[i].op == OP_FENCE_I) continue;
        lines = lines_of(prog.ops[i].va, tb_bytes(prog.ops[i].size));
        foreach (lines[k]) l1d.prewarm(lines[k]);
      end
    end
    if (cfg.tlb_prewarm) dtlb.prewarm();
  endfunction

  function line_addr_t line_of(vaddr_t va);
    paddr_t pa;
    pa = pt.translate(va);
    return pa[PA_W-1:LINE_OFS_W];
  endfunction

  // Every line an access touches, each byte translated on its own, so that
  // both pages of a crossing access are found
  function line_queue_t lines_of(vaddr_t va, int unsigned size);
    line_queue_t lines;
    for (int unsigned i = 0; i < size; i++) begin
      line_addr_t line;
      line = line_of(va + vaddr_t'(i));
      if (lines.size() == 0 || lines[$] != line) lines.push_back(line);
    end
    return lines;
  endfunction

  function bit finished();
    return !in_reset && disp.finished() && rob.live_ops() == 0;
  endfunction

  // ===========================================================================
  // Reset of the LSU and the core around it
  // ===========================================================================

  // Committed stores that had not reached the L1D are lost with the LSU, so
  // the architectural memory restarts from what the L1D will hold
  function void enter_reset();
    tb_memory image;
    int       restart;
    image = l1d.eventual_image();
    ref_model.mem.copy_from(image);
    ref_model.reset_state();
    restart = disp.next_prog;
    foreach (rob.q[i]) begin
      if (!rob.q[i].phantom && !rob.q[i].wrong_path) begin
        restart = rob.q[i].prog_idx;
        break;
      end
    end
    rob.reset(rob_id_t'(rng.range(0, ROB_IDS - 1)));
    disp.reset(restart);
    sched.reset();
    regs.reset();
    resets++;
  endfunction

  // ===========================================================================
  // Checks that need more than one model
  // ===========================================================================

  function void atomic_sent(l1d_amo_req_t a);
    tb_rob_entry_t e;
    atom_kind_e    kind;
    xdata_t        mask;
    if (rob.q.size() == 0 || rob.q[0].phantom) begin
      tb_error("L1D atomic request with no operation at the ROB head");
      return;
    end
    e = rob.q[0];
    case (e.op.op)
      OP_LR:  kind = ATOM_LR;
      OP_SC:  kind = ATOM_SC;
      OP_AMO: kind = ATOM_AMO;
      default: begin
        tb_error($sformatf("L1D atomic request while the head is %s", rob.describe(0)));
        return;
      end
    endcase
    mask = (e.op.size == SIZE_D) ? '1 : (64'd1 << (8 * tb_bytes(e.op.size))) - 64'd1;
    if (e.wrong_path || a.kind != kind || a.size != e.op.size || a.paddr != pt.translate(
            e.op.va
        ) || (kind == ATOM_AMO && a.amo != e.op.amo) ||
            (kind != ATOM_LR && (a.data & mask) != (e.op.data & mask))) begin
      tb_error($sformatf(
               "L1D atomic kind %0d size %0d pa %h data %h does not match head %s",
               a.kind,
               a.size,
               a.paddr,
               a.data,
               rob.describe(
                   0
               )
               ));
    end
    void'(ref_model.compare_image(l1d.mem, $sformatf("at atomic rob %0d", e.rob_id)));
  endfunction

  function void log_latency(tb_sample_t s);
    for (int p = 0; p < LD_PIPES; p++) begin
      int idx;
      if (!s.ld_wb_valid[p]) continue;
      idx = rob.find(s.ld_wb[p].rob_id);
      if (idx >= 0 && sched.issue_cycle.exists(s.ld_wb[p].rob_id) && rob.q[idx].prog_idx >= 0) begin
        pipe_latency[rob.q[idx].prog_idx] = int'(tb_cycle - sched.issue_cycle[s.ld_wb[p].rob_id]);
      end
    end
  endfunction

  // ===========================================================================
  // Transfer trace
  // ===========================================================================

  function void trace(tb_sample_t s, tb_drive_t d);
    string line;
    line = "";
    if (|d.disp_valid && s.disp_ready && !d.flush_valid) begin
      line = {line, $sformatf(" disp%b@%0d.%0d", d.disp_valid, s.lq_tail.idx, s.sq_tail.idx)};
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (d.ld_issue_valid[p] && s.ld_issue_ready[p]) begin
        line = {line, $sformatf(" ld%0d:lq%0d", p, d.ld_issue[p].lq_ptr.idx)};
      end
      if (s.ld_wake_valid[p]) line = {line, $sformatf(" wake%0d:p%0d", p, s.ld_wake_pdst[p])};
      if (s.ld_wb_valid[p])
        line = {line, $sformatf(" wb%0d:r%0d=%h", p, s.ld_wb[p].rob_id, s.ld_wb[p].data)};
      if (s.ld_cancel_valid[p]) line = {line, $sformatf(" cancel%0d:p%0d", p, s.ld_cancel_pdst[p])};
      if (s.l1d_ld_req_valid[p]) line = {line, $sformatf(" l1req%0d:id%0d", p, s.l1d_ld_req[p].id)};
      if (d.l1d_ld_rsp_valid[p])
        line = {line, $sformatf(" l1rsp%0d:%s", p, d.l1d_ld_rsp[p].status.name())};
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (d.st_issue_valid[p] && s.st_issue_ready[p]) begin
        line = {line, $sformatf(" st%0d:sq%0d", p, d.st_issue[p].sq_ptr.idx)};
      end
      if (d.st_data_valid[p])
        line = {line, $sformatf(" data%0d:sq%0d", p, d.st_data[p].sq_ptr.idx)};
      if (s.st_cmpl_valid[p]) line = {line, $sformatf(" stcmpl:r%0d", s.st_cmpl_rob_id[p])};
    end
    for (int p = 0; p < TLB_PORTS; p++) begin
      if (s.dtlb_req_valid[p] && !s.dtlb_rsp[p].hit) line = {line, $sformatf(" tlbmiss%0d", p)};
    end
    if (d.dtlb_refill) line = {line, " refill"};
    if (s.late_wb_valid)
      line = {line, $sformatf(" late:r%0d=%h", s.late_wb.rob_id, s.late_wb.data)};
    if (s.head_cmpl_valid) begin
      line = {line, $sformatf(" headcmpl:r%0d exc%0b", s.head_cmpl.rob_id, s.head_cmpl.exc)};
    end
    if (s.replay_valid) line = {line, $sformatf(" replay:r%0d", s.replay_rob_id)};
    if (d.flush_valid) line = {line, $sformatf(" flush:r%0d", d.flush_rob_id)};
    if (d.ld_retire_cnt != 0 || d.st_retire_cnt != 0) begin
      line = {
        line, $sformatf(" retire%0d/%0d@r%0d", d.ld_retire_cnt, d.st_retire_cnt, d.rob_head_id)
      };
    end
    if (d.l1d_fill_valid && s.l1d_fill_ready)
      line = {line, $sformatf(" fill:id%0d", d.l1d_fill.id)};
    if (s.l1d_wr_valid && d.l1d_wr_ready) line = {line, $sformatf(" wr:%0d", s.l1d_wr.id)};
    if (d.l1d_wr_done_valid) line = {line, $sformatf(" done:%0d", d.l1d_wr_done_id)};
    if (s.l1d_amo_valid && d.l1d_amo_ready) line = {line, " amo"};
    if (d.l1d_amo_rsp_valid) line = {line, " amorsp"};
    if (d.l1d_inv_valid) line = {line, $sformatf(" inv:%h", d.l1d_inv_line)};
    if (d.l1d_mshr_free) line = {line, " free"};
    if (line != "") $display("TRACE %0d:%s", tb_cycle, line);
  endfunction

  // ===========================================================================
  // One clock cycle
  // ===========================================================================

  // The flush and retire counts that reached the LSU, after the gates in the
  // top level
  function tb_drive_t applied(tb_drive_t d, tb_sample_t s);
    if (s.head_busy && d.flush_rob_id == d.rob_head_id) d.flush_valid = 1'b0;
    return tb_retire_counts(d, rob.plan_cur, s);
  endfunction

  function void step(tb_sample_t s, logic rst_n, output tb_drive_t next);
    tb_drive_t d;
    tb_cycle++;
    d = applied(drive_cur, s);
    last_sample = s;
    last_drive  = d;

    // First cycle from a reset on in which the L1D shows itself idle
    if (!rst_n && !in_reset) idle_after_reset = -1;
    if (drive_cur.l1d_idle && idle_after_reset < 0) idle_after_reset = tb_cycle;

    if (d.flush_valid != drive_cur.flush_valid && rst_n) held_flushes++;
    if (!rst_n) begin
      regs.observe_reset();
      if (!in_reset) enter_reset();
      in_reset = 1'b1;
      l1d.observe(s, drive_cur, 1'b0);
    end else begin
      if (in_reset) reset_exit_cycle = tb_cycle;
      if (tb_cycle == reset_exit_cycle + 1) begin
        ready_after_reset = s.disp_ready && &s.ld_issue_ready && &s.st_issue_ready &&
                            s.l1d_fill_ready;
      end
      in_reset = 1'b0;
      if (trace_on && tb_cycle >= trace_from) trace(s, d);
      regs.observe(s);
      l1d.observe(s, d, 1'b1);
      dtlb.observe(s);
      sched.observe(s, d);
      disp.observe(s, d);
      log_latency(s);
      rob.observe(s, d);
    end

    if (!in_reset) rob.decide();
    disp.decide(rob.flush_next);
    sched.decide(rob.flush_next, rob.flush_next_id, rob.head_id);
    l1d.decide();
    dtlb.decide();
    regs.decide(!in_reset);

    next = drive_cur;
    rob.drive(next);
    disp.drive(next);
    sched.drive(next);
    l1d.drive(next);
    dtlb.drive(next);
    regs.drive(next);
    drive_cur = next;
  endfunction

  function void report();
    tb_info($sformatf(
            "retired %0d ops (%0d loads, %0d stores), %0d traps, %0d resets",
            rob.retired_ops,
            rob.retired_loads,
            rob.retired_stores,
            rob.traps,
            resets
            ));
    tb_info($sformatf(
            "flushes: trap %0d, replay %0d, branch %0d, other %0d; replay requests %0d, %0d held a retirement",
            rob.flush_count[1],
            rob.flush_count[2],
            rob.flush_count[3],
            rob.flush_count[4],
            rob.replay_requests,
            rob.held_retires
            ));
    tb_info($sformatf(
            "L1D: %0d hits, %0d misses, %0d refused, %0d fills, %0d writes, %0d write misses, %0d invalidations, %0d atomics",
            l1d.hits,
            l1d.misses,
            l1d.refusals,
            l1d.fills_sent,
            l1d.writes_done,
            l1d.write_misses,
            l1d.invalidations,
            l1d.atomics
            ));
    if (cfg.retire_at_completion != 0) begin
      tb_info($sformatf("%0d operations retired in the cycle of their completion",
                        rob.retired_at_completion));
    end
    tb_info($sformatf("%0d L1D writes checked for store order", ref_model.order_checks));
    tb_info($sformatf(
            "DTLB: %0d misses, %0d refills; wakeups %0d, consumer replays %0d; SC %0d ok %0d failed",
            dtlb.misses,
            dtlb.refills,
            sched.wakeups,
            sched.consumer_replays,
            ref_model.sc_success,
            ref_model.sc_failure
            ));
  endfunction

endclass
