// =============================================================================
// tb_replay_tests.svh : replay request for a load the ROB would retire
// =============================================================================

class tb_replay_tests extends tb_review_tests;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      "replay_retire_window",
      "replay_retire_broken":
      return 1;
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "replay_retire_window": replay_retire(0);
      "replay_retire_broken": replay_retire(1);
      default:                tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // ===========================================================================
  // Named load in the cycle the ROB would retire it
  // ===========================================================================
  // Each round places a load Y of doubleword D behind an operation X at the
  // ROB head, with younger loads W (also D) and Z (another doubleword of the
  // line). Y, Z and W write back, another hart writes D and the line is
  // invalidated, and the ROB would then retire X and Y together.
  //
  // RVTSO: X is a load of another doubleword that has written back, and
  // retirement is held until the invalidation, which names Y at once.
  // RVWMO: X reads D after the invalidation, so Y and W are marked and the
  // late result of X makes Y a squash candidate. In odd rounds, and in every
  // round of the broken variant, X is a load whose miss data the L1D holds
  // back, and the ROB retires X in the cycle of its late writeback, which is
  // the cycle of the request. In even rounds of the positive test X is an LR
  // whose atomic request the L1D holds off, so that its L2 pass comes before
  // the marks. An LR result is counted only from the cycle after its
  // writeback, so these rounds check the request and the flush without the
  // coincidence.
  //
  // The request must name Y in a cycle in which the ROB meant to retire Y, Y
  // must stay, the flush must start at Y, and Y and W must return the new
  // value. The broken variant lets the ROB retire Y in that cycle, which
  // a_named_not_retired must report, and leaves D unchanged.

  localparam int unsigned Rounds = 4;

  task automatic wait_atomic_request(string what);
    for (int i = 0; i < 200 && !too_many_errors(); i++) begin
      if (env.last_sample.l1d_amo_valid) return;
      tick();
    end
    tb_error($sformatf("%s: the LR never sent its atomic request", what));
  endtask

  task automatic replay_retire(bit broken);
    int          x_prog  [Rounds];
    int          y_prog  [Rounds];
    int          z_prog  [Rounds];
    int          w_prog  [Rounds];
    bit          x_lr    [Rounds];
    vaddr_t      d_va    [Rounds];
    int unsigned reached;
    directed_cfg();
    if (mem_model == MM_RVWMO) cfg.retire_at_completion = 100;
    if (broken) begin
      cfg.retire_named  = 1'b1;
      tb_expected_check = "a_named_not_retired";
    end
    build_env();
    env.prog.map_data_pages(env.pt, 2, 0);
    for (int r = 0; r < Rounds; r++) begin
      vaddr_t line;
      line    = env.prog.page_va(1) + vaddr_t'(r * 64);
      d_va[r] = line + 64'd16;
      x_lr[r] = mem_model == MM_RVWMO && !broken && r % 2 == 0;
      if (x_lr[r]) begin
        env.prog.add_lr(d_va[r], SIZE_D);
        x_prog[r] = env.prog.ops.size() - 1;
      end else begin
        x_prog[r] = add_load((mem_model == MM_RVWMO) ? d_va[r] : line + 64'd8);
      end
      y_prog[r] = add_load(d_va[r]);
      z_prog[r] = add_load(line + 64'd40);
      w_prog[r] = add_load(d_va[r]);
    end
    start();

    reached = 0;
    for (int r = 0; r < Rounds && !too_many_errors(); r++) begin
      tb_review_watch x;
      tb_review_watch y;
      tb_review_watch z;
      tb_review_watch w;
      rob_id_t        y_id;
      xdata_t         old_value;
      xdata_t         new_value;
      int unsigned    requests_before;
      int unsigned    plans_before;
      int unsigned    fires_before;
      longint         request;
      longint         planned;
      longint         flush;
      bit             y_stayed;
      bit             older_retired;
      bit             x_missing;
      string          what;
      x_missing = mem_model == MM_RVWMO && !x_lr[r];
      if (x_lr[r]) what = $sformatf("round %0d, X an LR", r);
      else if (x_missing) what = $sformatf("round %0d, X a load with a miss", r);
      else what = $sformatf("round %0d, X a load at the ROB head", r);

      // Everything older retires, then the round's operations write back
      env.disp.stop_at = x_prog[r];
      finish_round($sformatf("%s, before the round", what), 3000);
      if (mem_model == MM_RVTSO) cfg.retire_stall_pct = 100;
      if (x_lr[r]) cfg.amo_stall_pct = 100;
      if (x_missing) begin
        make_absent(d_va[r]);
        cfg.fill_min = 400;
        cfg.fill_max = 400;
      end
      x                = watch(x_prog[r], 0);
      y                = watch(y_prog[r], 0);
      z                = watch(z_prog[r], 0);
      w                = watch(w_prog[r], 0);
      env.disp.stop_at = w_prog[r] + 1;
      wait_dispatched(w_prog[r], what);
      if (x_missing) begin
        wait_fill_owed(x_prog[r], "load X");
        wait_fill_owed(y_prog[r], "load Y");
        wait_fill_owed(z_prog[r], "load Z");
        wait_fill_owed(w_prog[r], "load W");
        cfg.fill_min = 4;
        cfg.fill_max = 4;
        set_fill_ready(lq_of(y_prog[r]), tb_cycle + 2);
        set_fill_ready(lq_of(z_prog[r]), tb_cycle + 2);
        set_fill_ready(lq_of(w_prog[r]), tb_cycle + 2);
      end
      wait_completed(y_prog[r], "load Y");
      wait_completed(z_prog[r], "load Z");
      wait_completed(w_prog[r], "load W");
      if (mem_model == MM_RVTSO) wait_completed(x_prog[r], "load X");
      if (x_lr[r]) wait_atomic_request(what);
      ticks(4);
      if (mem_model == MM_RVWMO && completed(x_prog[r])) begin
        tb_error($sformatf("%s: X completed before the invalidation, case not exercised", what));
      end
      y_id      = rob_id_of(y_prog[r]);
      old_value = memory_dword(d_va[r]);
      new_value = broken ? old_value : 64'h7e7e_0000_0000_0000 + 64'(r);

      // The invalidation reaches the LSU two cycles from now
      requests_before = replay_ids.size();
      plans_before    = env.rob.named_plan_ids.size();
      fires_before    = tb_expected_fires;
      if (broken) invalidate_line(d_va[r]);
      else external_write(d_va[r], new_value);
      if (mem_model == MM_RVWMO) begin
        ticks(4);
        cfg.amo_stall_pct = 0;
        if (x_missing) set_fill_ready(lq_of(x_prog[r]), tb_cycle + 2);
      end else begin
        tick();
        cfg.retire_stall_pct = 0;
      end

      // First request, the cycle the ROB meant to retire Y, and the flush
      request       = -1;
      planned       = -1;
      flush         = -1;
      y_stayed      = 1'b0;
      older_retired = 1'b0;
      for (int i = 0; i < 60 && flush < 0 && !too_many_errors(); i++) begin
        tick();
        if (request < 0 && replay_ids.size() > requests_before) begin
          request = replay_cycles[requests_before];
          if (replay_ids[requests_before] != y_id) begin
            tb_error($sformatf("%s: first replay request names rob %0d, expected Y (rob %0d)",
                               what, replay_ids[requests_before], y_id));
          end
          if (request == tb_cycle) begin
            y_stayed      = env.rob.find(y_id) >= 0;
            older_retired = env.last_drive.ld_retire_cnt != 0;
          end
        end
        for (int k = plans_before; k < env.rob.named_plan_ids.size() && planned < 0; k++) begin
          if (env.rob.named_plan_ids[k] == y_id) planned = env.rob.named_plan_cycles[k];
        end
        if (request >= 0 && env.last_drive.flush_valid &&
            tb_killed(y_id, env.last_drive.flush_rob_id, env.last_drive.rob_head_id)) begin
          flush = tb_cycle;
          if (env.last_drive.flush_rob_id != y_id) begin
            tb_error($sformatf("%s: flush from rob %0d, expected Y (rob %0d)", what,
                               env.last_drive.flush_rob_id, y_id));
          end
        end
        if (broken && request >= 0 && tb_cycle >= request + 12) break;
      end

      // The coincidence
      tb_info($sformatf(
              "%s: replay request for Y (rob %0d) in cycle %0d, ROB meant to retire it in cycle %0d, X wrote back in cycle %0d",
              what, y_id, request, planned, x.first_wb_cycle));
      if (request < 0) begin
        tb_error($sformatf("%s: no replay request for Y", what));
      end else if (x_lr[r]) begin
        if (planned == request) begin
          tb_error($sformatf("%s: the ROB meant to retire the LR in the cycle of its writeback",
                             what));
        end
      end else if (planned != request) begin
        tb_error($sformatf(
                 "%s: the ROB did not mean to retire Y in the request cycle %0d (X wrote back in cycle %0d), case not exercised",
                 what, request, x.first_wb_cycle));
      end else begin
        reached++;
      end

      if (broken) begin
        if (request >= 0 && y_stayed) begin
          tb_error($sformatf("%s: the broken ROB kept Y in the cycle of its request", what));
        end
        if (tb_expected_fires == fires_before) begin
          tb_error($sformatf("%s: a_named_not_retired did not fire", what));
        end
      end else if (request >= 0) begin
        if (!y_stayed) tb_error($sformatf("%s: Y retired in the cycle of its request", what));
        if (planned == request && !older_retired) begin
          tb_error($sformatf("%s: X did not retire ahead of Y in the request cycle", what));
        end
        if (flush < 0) begin
          tb_error($sformatf("%s: no flush killed Y after its request", what));
        end else if (flush - request > 8) begin
          tb_error($sformatf("%s: flush %0d cycles after the request", what, flush - request));
        end
      end

      // Y and W read D again, Z runs again
      finish_round(what, 600);
      if (!retired_ok(x, "X") || !retired_ok(y, "load Y") || !retired_ok(w, "load W") ||
          !retired_ok(z, "load Z")) begin
        continue;
      end
      if (broken) continue;
      if (y.value != new_value || w.value != new_value) begin
        tb_error($sformatf("%s: Y and W retired %h and %h, expected the new value %h", what,
                           y.value, w.value, new_value));
      end
      if (y.instances < 2 || z.instances < 2 || w.instances < 2) begin
        tb_error($sformatf("%s: Y, Z and W wrote back %0d, %0d and %0d times, not replayed", what,
                           y.instances, z.instances, w.instances));
      end
      if (mem_model == MM_RVWMO && x.value != new_value) begin
        tb_error($sformatf("%s: LR returned %h, expected the new value %h", what, x.value,
                           new_value));
      end
      watches.delete();
    end
    finish_program();
    tb_info($sformatf("%0d of %0d rounds named Y in the cycle the ROB meant to retire it", reached,
                      Rounds));
  endtask

endclass
