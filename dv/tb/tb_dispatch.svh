// =============================================================================
// tb_dispatch.svh : rename and dispatch model
// =============================================================================

class tb_dispatch;

  tb_cfg                          cfg;
  tb_random                       rng;
  tb_program                      prog;
  tb_rob                          rob;
  tb_scheduler                    sched;

  int                             next_prog;
  preg_t                          next_pdst;
  bit                             wrong_path;
  int unsigned                    wrong_path_count;
  int unsigned                    extra_gap;
  int                             held_prog;
  longint                         hold_until;
  int                             stop_at;
  int unsigned                    lq_allocs          [  LQ_DEPTH];

  // Group on the port
  logic          [DISP_WIDTH-1:0] valid;
  disp_slot_t                     slots              [DISP_WIDTH];
  tb_rob_entry_t                  entries            [         $];
  int                             group_prog_next;

  // Expected queue tails
  bit                             tails_known;
  lq_ptr_t                        exp_lq_tail;
  sq_ptr_t                        exp_sq_tail;

  // Statistics
  longint                         first_accept_cycle;
  int unsigned                    groups_accepted;
  int unsigned                    flush_cycle_groups;

  function new(tb_cfg cfg, tb_random rng, tb_program prog);
    this.cfg  = cfg;
    this.rng  = rng;
    this.prog = prog;
    next_pdst = '0;
    stop_at   = 32'h7fff_ffff;
    foreach (lq_allocs[i]) lq_allocs[i] = 0;
    reset(0);
  endfunction

  function void reset(int restart);
    next_prog        = restart;
    wrong_path       = 1'b0;
    wrong_path_count = 0;
    extra_gap        = 0;
    held_prog        = -1;
    hold_until       = 0;
    valid            = '0;
    entries.delete();
    tails_known        = 1'b0;
    first_accept_cycle = -1;
  endfunction

  function bit finished();
    return next_prog >= prog.ops.size() && valid == '0 && !wrong_path;
  endfunction

  // ===========================================================================
  // Group acceptance and flush
  // ===========================================================================

  function void observe(tb_sample_t s, tb_drive_t d);
    int unsigned lq_count;
    int unsigned sq_count;

    if (d.disp_valid != valid) tb_error("testbench: dispatch drive differs from the model");
    if (valid == '0) return;
    if (d.flush_valid) begin
      flush_cycle_groups++;
      return;
    end
    if (!s.disp_ready) return;

    if (tails_known && (s.lq_tail != exp_lq_tail || s.sq_tail != exp_sq_tail)) begin
      tb_error($sformatf(
               "dispatch sees LQ tail %0d.%0d and SQ tail %0d.%0d, expected %0d.%0d and %0d.%0d",
               s.lq_tail.wrap,
               s.lq_tail.idx,
               s.sq_tail.wrap,
               s.sq_tail.idx,
               exp_lq_tail.wrap,
               exp_lq_tail.idx,
               exp_sq_tail.wrap,
               exp_sq_tail.idx
               ));
    end

    lq_count = 0;
    sq_count = 0;
    foreach (entries[i]) begin
      tb_rob_entry_t e;
      e = entries[i];
      if (!e.phantom) begin
        e.lq_ptr = ptr_add_lq(s.lq_tail, lq_count);
        e.sq_ptr = ptr_add_sq(s.sq_tail, sq_count);
        if (tb_rob::holds_lq(e)) begin
          lq_allocs[e.lq_ptr.idx]++;
          lq_count++;
        end
        if (tb_rob::holds_sq(e)) sq_count++;
        if (e.wrong_path && e.flush_cycle == 0) begin
          e.flush_cycle = tb_cycle + longint'(rng.range(2, cfg.branch_delay_max));
        end
      end
      rob.push(e);
      if (!e.phantom) sched.add(e);
    end
    if (rob.lq_entries() > LQ_DEPTH) begin
      tb_error($sformatf("dispatch accepted with %0d LQ entries in use", rob.lq_entries()));
    end
    exp_lq_tail = ptr_add_lq(s.lq_tail, lq_count);
    exp_sq_tail = ptr_add_sq(s.sq_tail, sq_count);
    tails_known = 1'b1;
    if (first_accept_cycle < 0) first_accept_cycle = tb_cycle;
    groups_accepted++;
    next_prog = group_prog_next;
    valid     = '0;
    entries.delete();
  endfunction

  static function lq_ptr_t ptr_add_lq(lq_ptr_t ptr, int unsigned n);
    int unsigned idx;
    idx = int'(ptr.idx) + n;
    if (idx >= LQ_DEPTH) begin
      ptr.wrap = ~ptr.wrap;
      idx      = idx - LQ_DEPTH;
    end
    ptr.idx = lq_idx_t'(idx);
    return ptr;
  endfunction

  static function sq_ptr_t ptr_add_sq(sq_ptr_t ptr, int unsigned n);
    int unsigned idx;
    idx = int'(ptr.idx) + n;
    if (idx >= SQ_DEPTH) begin
      ptr.wrap = ~ptr.wrap;
      idx      = idx - SQ_DEPTH;
    end
    ptr.idx = sq_idx_t'(idx);
    return ptr;
  endfunction

  // The tails return to the oldest killed entries, and the group on the port
  // is younger than the flush point, so it is dropped
  function void rewind(int restart, bit lq_killed, lq_ptr_t lq_ptr, bit sq_killed, sq_ptr_t sq_ptr);
    if (restart >= 0) next_prog = restart;
    if (lq_killed) exp_lq_tail = lq_ptr;
    if (sq_killed) exp_sq_tail = sq_ptr;
    wrong_path = rob.has_wrong_path();
    if (!wrong_path) wrong_path_count = 0;
    extra_gap = rng.range(0, cfg.gap_max);
    held_prog = -1;
    valid     = '0;
    entries.delete();
  endfunction

  // ===========================================================================
  // Next group
  // ===========================================================================

  function disp_slot_t slot_of(tb_rob_entry_t e);
    disp_slot_t slot;
    slot             = '0;
    slot.op          = e.op.op;
    slot.amo         = e.op.amo;
    slot.size        = e.op.size;
    slot.is_unsigned = e.op.is_unsigned;
    slot.aq          = e.op.aq;
    slot.rl          = e.op.rl;
    slot.fence_pred  = e.op.fence_pred;
    slot.fence_succ  = e.op.fence_succ;
    slot.fence_tso   = e.op.fence_tso;
    slot.rob_id      = e.rob_id;
    slot.pdst        = e.pdst;
    slot.pc          = e.op.pc;
    return slot;
  endfunction

  function tb_rob_entry_t new_entry(tb_op_t op, rob_id_t id, int prog_idx, bit phantom, bit wrong);
    tb_rob_entry_t e;
    e.op             = op;
    e.lq_ptr         = '0;
    e.sq_ptr         = '0;
    e.wb_count       = 0;
    e.cmpl_count     = 0;
    e.wb_data        = '0;
    e.exc            = 1'b0;
    e.cause          = EXC_LOAD_PAGE;
    e.tval           = '0;
    e.replay_pending = 1'b0;
    e.replay_cycle   = 0;
    e.flush_cycle    = 0;
    e.rob_id         = id;
    e.prog_idx       = prog_idx;
    e.phantom        = phantom;
    e.wrong_path     = wrong;
    e.op             = op;
    e.completed      = phantom;
    e.pdst           = '0;
    if (!phantom && tb_rob::writes_back(e)) begin
      e.pdst    = next_pdst;
      next_pdst = next_pdst + 1'b1;
    end
    return e;
  endfunction

  // Build a group from the program, or junk for a flush cycle that the LSU
  // must not allocate
  function void build(bit junk);
    rob_id_t     id;
    int          next;
    int unsigned room;

    id              = rob.tail_id() + rob_id_t'(extra_gap);
    next            = next_prog;
    room            = rob.free_slots();
    group_prog_next = next_prog;
    valid           = '0;
    entries.delete();
    if (room < extra_gap + 1) return;
    for (int unsigned g = 0; g < extra_gap; g++) begin
      entries.push_back(new_entry(prog.blank(OP_LOAD), rob.tail_id() + rob_id_t'(g), -1, 1, 0));
    end
    room = room - extra_gap;

    for (int slot = 0; slot < DISP_WIDTH; slot++) begin
      tb_op_t op;
      bit     wrong;
      int     prog_idx;
      if (!rng.chance(cfg.disp_slot_pct) && !(junk && slot == 0)) continue;

      if (junk || wrong_path) begin
        if (!junk && wrong_path_count >= cfg.wrong_path_max) break;
        op       = prog.random_access();
        op.gap   = 0;
        wrong    = 1'b1;
        prog_idx = -1;
      end else begin
        if (next >= prog.ops.size() || next >= stop_at) break;
        op = prog.ops[next];
        if (op.hold > 0 && held_prog != next) begin
          held_prog  = next;
          hold_until = tb_cycle + longint'(op.hold);
        end
        if (held_prog == next && tb_cycle < hold_until) break;
        wrong    = 1'b0;
        prog_idx = next;
      end
      if (room < op.gap + 1) break;
      room = room - op.gap - 1;

      for (int unsigned g = 0; g < op.gap; g++) begin
        entries.push_back(new_entry(op, id, -1, 1, 0));
        id++;
      end
      entries.push_back(new_entry(op, id, prog_idx, 0, wrong));
      slots[slot] = slot_of(entries[$]);
      valid[slot] = 1'b1;
      id++;
      if (!wrong) next++;
      else if (!junk) wrong_path_count++;

      // A mispredicted branch sends the rest of the group down a wrong path
      if (!junk && !wrong_path && rng.chance(cfg.mispredict_pct)) begin
        wrong_path = 1'b1;
      end
    end

    if (valid == '0) begin
      entries.delete();
      return;
    end
    group_prog_next = next;
    if (!junk) extra_gap = 0;
  endfunction

  function void decide(bit flush_next);
    if (valid != '0) return;
    if (flush_next) begin
      if (cfg.present_in_flush) build(1);
      return;
    end
    build(0);
  endfunction

  function void drive(inout tb_drive_t d);
    d.disp_valid = valid;
    for (int i = 0; i < DISP_WIDTH; i++) d.disp_slot[i] = valid[i] ? slots[i] : '0;
  endfunction

endclass
