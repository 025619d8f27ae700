// =============================================================================
// litmus_hart.svh : dispatch, issue, ROB and DTLB around one LSU
// =============================================================================

class litmus_hart;

  typedef struct {
    rob_id_t    rob_id;
    int         prog_idx;
    litmus_op_t op;
    vaddr_t     va;
    lq_ptr_t    lq_ptr;
    sq_ptr_t    sq_ptr;
    preg_t      pdst;
    bit         completed;
    int unsigned wb_count;
    xdata_t     wb_data;
    bit         replay_pending;
    longint     replay_cycle;
    bit         trapped;
    bit         need_load;
    bit         need_addr;
    bit         need_data;
    longint     addr_cycle;
    longint     data_cycle;
  } entry_t;

  int           id;
  tb_random     rng;
  mem_model_e   build;

  // Program of the current iteration
  litmus_op_t   ops           [$];
  vaddr_t       op_va         [$];
  int           next_prog;
  longint       start_cycle;
  longint       results       [int];

  // Timing knobs, drawn again for every iteration
  int unsigned  slot_pct;
  int unsigned  issue_max;
  int unsigned  data_max;
  int unsigned  idle_pct;
  int unsigned  retire_stall_pct;
  int unsigned  tlb_miss_pct;
  bit           in_order;

  // Share of retirement decisions that also plan a store or a load that
  // does not cross a doubleword before it completes
  int unsigned  retire_at_completion;

  // ROB
  entry_t       q             [$];
  rob_id_t      head_id;
  preg_t        next_pdst;
  logic         flush_next;
  rob_id_t      flush_next_id;
  int unsigned  retire_next;
  logic [2:0]   ld_retire_next;
  logic [1:0]   st_retire_next;
  int unsigned  retire_cur;
  tb_retire_plan_t plan_next;
  tb_retire_plan_t plan_cur;

  // Dispatch group on the port
  logic [DISP_WIDTH-1:0] group_valid;
  disp_slot_t   group_slots   [DISP_WIDTH];
  entry_t       group         [$];
  int           group_next;

  // Issue ports
  logic         ld_valid      [LD_PIPES];
  rob_id_t      ld_rob        [LD_PIPES];
  ld_issue_t    ld_payload    [LD_PIPES];
  logic         st_valid      [ST_PIPES];
  rob_id_t      st_rob        [ST_PIPES];
  st_issue_t    st_payload    [ST_PIPES];
  logic         data_valid    [ST_PIPES];
  st_data_t     data_payload  [ST_PIPES];

  // DTLB and registers
  tb_tlb_view_t tlb_view;
  logic [TLB_PORTS-1:0] tlb_miss;
  longint       refill_at;
  logic         refill;
  logic         status_poll;
  logic         status_seen;
  xdata_t       status;

  // Statistics
  int unsigned  replays;
  int unsigned  flushes;
  int unsigned  traps;
  int unsigned  tlb_misses;
  int unsigned  retired_at_completion;

  function new(int id, tb_random rng, mem_model_e build);
    this.id    = id;
    this.rng   = rng;
    this.build = build;
    head_id    = rob_id_t'(rng.range(0, ROB_IDS - 1));
    next_pdst  = '0;
    ops.delete();
    next_prog  = 0;
    flush_next = 1'b0;
    retire_next = 0;
    ld_retire_next = '0;
    st_retire_next = '0;
    retire_cur  = 0;
    plan_next   = '0;
    plan_cur    = '0;
    group_valid = '0;
    for (int p = 0; p < LD_PIPES; p++) ld_valid[p] = 1'b0;
    for (int p = 0; p < ST_PIPES; p++) begin
      st_valid[p]   = 1'b0;
      data_valid[p] = 1'b0;
    end
    tlb_view    = '0;
    tlb_miss    = '0;
    refill_at   = -1;
    refill      = 1'b0;
    status_poll = 1'b0;
    status_seen = 1'b0;
    status      = '1;
    if (!$value$plusargs("RETIRE_AT_COMPLETION=%d", retire_at_completion)) begin
      retire_at_completion = 0;
    end
    draw_timing();
  endfunction

  function void draw_timing();
    slot_pct         = rng.range(40, 100);
    issue_max        = rng.range(0, 12);
    data_max         = rng.range(0, 12);
    idle_pct         = rng.range(0, 30);
    retire_stall_pct = rng.range(0, 30);
    tlb_miss_pct     = rng.chance(25) ? rng.range(1, 10) : 0;
    in_order         = 1'b0;
  endfunction

  // Full dispatch groups, issue oldest first with short delays, no stalls
  function void steady();
    in_order         = 1'b1;
    slot_pct         = 100;
    issue_max        = rng.range(0, 2);
    data_max         = rng.range(0, 2);
    idle_pct         = 0;
    retire_stall_pct = 0;
    tlb_miss_pct     = 0;
  endfunction

  function void load_program(litmus_op_t listing[$], vaddr_t vas[$], longint start);
    ops         = listing;
    op_va       = vas;
    next_prog   = 0;
    start_cycle = start;
    results.delete();
  endfunction

  // Identity map of one page, writable or read-only
  function void map_page(int slot, paddr_t page, bit writable);
    tlb_view[slot]          = '0;
    tlb_view[slot].valid    = 1'b1;
    tlb_view[slot].vpn      = vpn_t'(page >> PAGE_OFS_W);
    tlb_view[slot].ppn      = ppn_t'(page >> PAGE_OFS_W);
    tlb_view[slot].readable = 1'b1;
    tlb_view[slot].writable = writable;
  endfunction

  function bit program_done();
    return next_prog >= ops.size() && q.size() == 0 && group_valid == '0;
  endfunction

  function string describe(entry_t e);
    return $sformatf("rob %0d op %0d %s va %h", e.rob_id, e.prog_idx, e.op.kind.name(), e.va);
  endfunction

  static function bit holds_lq(entry_t e);
    return e.op.kind != LK_STORE;
  endfunction

  static function bit holds_sq(entry_t e);
    return e.op.kind inside {LK_STORE, LK_SC, LK_AMO};
  endfunction

  function int find(rob_id_t rid);
    rob_id_t age;
    age = rid - head_id;
    return (int'(age) < q.size()) ? int'(age) : -1;
  endfunction

  // ===========================================================================
  // Events of the current cycle
  // ===========================================================================

  function void writeback(wb_t wb, string port);
    int idx;
    idx = find(wb.rob_id);
    if (idx < 0 || q[idx].op.reg_idx < 0 || q[idx].op.fault || q[idx].pdst != wb.pdst) begin
      tb_error($sformatf("hart %0d: writeback on %s for rob %0d pdst %0d matches no load", id, port,
                         wb.rob_id, wb.pdst));
      return;
    end
    q[idx].wb_count++;
    if (q[idx].wb_count > 1) tb_error($sformatf("hart %0d: second writeback of %s", id,
                                                describe(q[idx])));
    q[idx].wb_data   = wb.data;
    q[idx].completed = 1'b1;
    litmus_note($sformatf("h%0d writeback %s rob %0d = %0d", id, port, wb.rob_id, wb.data));
  endfunction

  function void accept_group(tb_sample_t s);
    int unsigned lq_count;
    int unsigned sq_count;
    lq_count = 0;
    sq_count = 0;
    foreach (group[i]) begin
      entry_t e;
      e        = group[i];
      e.lq_ptr = tb_dispatch::ptr_add_lq(s.lq_tail, lq_count);
      e.sq_ptr = tb_dispatch::ptr_add_sq(s.sq_tail, sq_count);
      if (holds_lq(e)) lq_count++;
      if (holds_sq(e)) sq_count++;
      e.addr_cycle = tb_cycle + 2 + longint'(rng.range(0, issue_max));
      e.data_cycle = tb_cycle + 2 + longint'(rng.range(0, data_max));
      q.push_back(e);
      litmus_note($sformatf("h%0d dispatch %s", id, describe(e)));
    end
    next_prog   = group_next;
    group_valid = '0;
    group.delete();
  endfunction

  function void apply_retire(logic [2:0] ld_count, logic [1:0] st_count);
    int unsigned loads;
    int unsigned stores;
    loads  = 0;
    stores = 0;
    for (int unsigned i = 0; i < retire_cur; i++) begin
      entry_t e;
      e = q.pop_front();
      head_id++;
      if (holds_lq(e)) loads++;
      if (holds_sq(e)) stores++;
      if (e.op.reg_idx >= 0) results[e.op.reg_idx] = longint'(e.wb_data);
      litmus_note($sformatf("h%0d retire %s", id, describe(e)));
    end
    if (loads != int'(ld_count) || stores != int'(st_count)) begin
      tb_error($sformatf("hart %0d: testbench retired %0d/%0d, shown %0d/%0d", id, loads, stores,
                         ld_count, st_count));
    end
    retire_cur = 0;
  endfunction

  // The killed operations are dispatched again from the first of them
  function void apply_flush(rob_id_t rid);
    int idx;
    idx = find(rid);
    if (idx < 0) begin
      tb_error($sformatf("hart %0d: testbench flush of rob %0d, which is not live", id, rid));
      return;
    end
    flushes++;
    next_prog = q[idx].prog_idx;

    // A trap skips the faulting operation, as its handler would
    if (q[idx].trapped) begin
      next_prog++;
      traps++;
    end
    while (q.size() > idx) void'(q.pop_back());
    for (int p = 0; p < LD_PIPES; p++) if (ld_valid[p] && find(ld_rob[p]) < 0) ld_valid[p] = 1'b0;
    for (int p = 0; p < ST_PIPES; p++) if (st_valid[p] && find(st_rob[p]) < 0) st_valid[p] = 1'b0;
    group_valid = '0;
    group.delete();
    litmus_note($sformatf("h%0d flush from rob %0d", id, rid));
  endfunction

  // Fences complete at the head, and so does a fault, which only the
  // operations marked to fault may raise
  function void head_completion(head_cmpl_t c);
    exc_cause_e cause;
    if (q.size() == 0 || c.rob_id != head_id) begin
      tb_error($sformatf("hart %0d: head completion for rob %0d, which is not the head", id,
                         c.rob_id));
      return;
    end
    if (!c.exc) begin
      if (q[0].op.kind != LK_FENCE) begin
        tb_error($sformatf("hart %0d: head completion without exception for %s", id,
                           describe(q[0])));
      end else begin
        q[0].completed = 1'b1;
      end
      return;
    end
    cause = (q[0].op.kind == LK_STORE) ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
    if (!q[0].op.fault || q[0].trapped) begin
      tb_error($sformatf("hart %0d: exception %0d for %s, which must not fault", id, c.cause,
                         describe(q[0])));
    end else if (c.cause != cause || c.tval != q[0].va) begin
      tb_error($sformatf("hart %0d: exception %0d tval %h for %s, expected %0d tval %h", id,
                         c.cause, c.tval, describe(q[0]), cause, q[0].va));
    end else begin
      q[0].trapped = 1'b1;
      litmus_note($sformatf("h%0d fault %s", id, describe(q[0])));
    end
  endfunction

  function void observe(tb_sample_t s, tb_drive_t d);
    int idx;

    // Issue handshakes
    for (int p = 0; p < LD_PIPES; p++) begin
      if (d.ld_issue_valid[p] && s.ld_issue_ready[p]) begin
        idx = find(ld_rob[p]);
        if (idx >= 0) q[idx].need_load = 1'b0;
        ld_valid[p] = 1'b0;
        litmus_note($sformatf("h%0d load issue pipe %0d rob %0d", id, p, ld_rob[p]));
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (d.st_issue_valid[p] && s.st_issue_ready[p]) begin
        idx = find(st_rob[p]);
        if (idx >= 0) q[idx].need_addr = 1'b0;
        st_valid[p] = 1'b0;
        litmus_note($sformatf("h%0d store issue pipe %0d rob %0d", id, p, st_rob[p]));
      end
    end

    // Dispatch
    if (group_valid != '0 && s.disp_ready && !d.flush_valid) accept_group(s);

    // Results and completions
    for (int p = 0; p < LD_PIPES; p++) begin
      if (s.ld_wb_valid[p]) writeback(s.ld_wb[p], $sformatf("pipe %0d", p));
    end
    if (s.late_wb_valid) writeback(s.late_wb, "late port");
    for (int k = 0; k < CMPL_PORTS; k++) begin
      if (!s.st_cmpl_valid[k]) continue;
      idx = find(s.st_cmpl_rob_id[k]);
      if (idx < 0 || q[idx].op.kind != LK_STORE || q[idx].op.fault || q[idx].completed) begin
        tb_error($sformatf("hart %0d: store completion for rob %0d matches no store", id,
                           s.st_cmpl_rob_id[k]));
      end else begin
        q[idx].completed = 1'b1;
      end
    end
    if (s.head_cmpl_valid) head_completion(s.head_cmpl);

    // An open operation retires only when its completion is shown now, and a
    // named load and everything younger stay until the flush
    if (s.replay_valid && find(s.replay_rob_id) < 0) begin
      tb_error($sformatf("hart %0d: replay request names rob %0d, which is not in flight", id,
                         s.replay_rob_id));
    end
    idx = 0;
    while (idx < int'(retire_cur) && q[idx].completed &&
           (!plan_cur.open[idx] ||
            tb_completion_shown(q[idx].op.kind == LK_STORE, q[idx].rob_id, s)) &&
           !(s.replay_valid && q[idx].rob_id == s.replay_rob_id)) begin
      if (plan_cur.open[idx]) retired_at_completion++;
      idx++;
    end
    retire_cur = idx;
    apply_retire(d.ld_retire_cnt, d.st_retire_cnt);
    if (d.flush_valid) apply_flush(d.flush_rob_id);

    if (s.replay_valid) begin
      idx = find(s.replay_rob_id);
      replays++;
      litmus_note($sformatf("h%0d replay request rob %0d", id, s.replay_rob_id));
      if (idx >= 0 && !q[idx].replay_pending) begin
        if (q[idx].op.kind != LK_LOAD && q[idx].op.kind != LK_LR) begin
          tb_error($sformatf("hart %0d: replay request names %s", id, describe(q[idx])));
        end
        q[idx].replay_pending = 1'b1;
        q[idx].replay_cycle   = tb_cycle + longint'(rng.range(1, 3));
      end
    end

    // DTLB misses are answered by one refill pulse a few cycles later
    for (int p = 0; p < TLB_PORTS; p++) begin
      if (s.dtlb_req_valid[p] && !s.dtlb_rsp[p].hit) begin
        tlb_misses++;
        if (refill_at < 0) refill_at = tb_cycle + longint'(rng.range(2, 8));
      end
    end

    if (s.reg_rsp_valid) begin
      status      = s.reg_rsp_rdata;
      status_seen = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Decisions for the next cycle
  // ===========================================================================

  // The LQ marks every other kind finished a cycle after its writeback, so
  // only a store completion and the miss data of a load that does not cross
  // a doubleword may be counted in their own cycle
  function bit open_allowed(entry_t e);
    if (e.op.kind == LK_STORE) return 1;
    return e.op.kind == LK_LOAD && int'(e.va[2:0]) + tb_bytes(e.op.size) <= 8;
  endfunction

  function void decide_rob();
    int          best;
    int          limit;
    int unsigned loads;
    int unsigned stores;
    best = -1;
    if (q.size() > 0 && q[0].trapped) best = 0;
    foreach (q[i]) begin
      if (best >= 0) break;
      if (q[i].replay_pending && q[i].replay_cycle <= tb_cycle + 1) best = i;
    end
    flush_next    = best >= 0;
    flush_next_id = (best >= 0) ? q[best].rob_id : '0;

    limit       = (best >= 0) ? best : q.size();
    loads       = 0;
    stores      = 0;
    retire_next = 0;
    plan_next   = '0;
    if (!rng.chance(retire_stall_pct)) begin
      bit take_open;
      take_open = retire_at_completion != 0 && rng.chance(retire_at_completion);
      for (int i = 0; i < limit && retire_next < RETIRE_OPS; i++) begin
        if (q[i].replay_pending) break;
        if (!q[i].completed && !(take_open && open_allowed(q[i]))) break;
        if (holds_lq(q[i]) && loads == LD_RETIRE_W) break;
        if (holds_sq(q[i]) && stores == ST_RETIRE_W) break;
        plan_next.rob_id[retire_next]   = q[i].rob_id;
        plan_next.holds_lq[retire_next] = holds_lq(q[i]);
        plan_next.holds_sq[retire_next] = holds_sq(q[i]);
        plan_next.open[retire_next]     = !q[i].completed;
        if (holds_lq(q[i])) loads++;
        if (holds_sq(q[i])) stores++;
        retire_next++;
      end
    end
    ld_retire_next = 3'(loads);
    st_retire_next = 2'(stores);
    plan_next.ops  = 4'(retire_next);
  endfunction

  function entry_t new_entry(int prog_idx, rob_id_t rid);
    entry_t e;
    e.rob_id         = rid;
    e.prog_idx       = prog_idx;
    e.op             = ops[prog_idx];
    e.va             = op_va[prog_idx];
    e.lq_ptr         = '0;
    e.sq_ptr         = '0;
    e.pdst           = '0;
    e.completed      = 1'b0;
    e.wb_count       = 0;
    e.wb_data        = '0;
    e.replay_pending = 1'b0;
    e.replay_cycle   = 0;
    e.trapped        = 1'b0;
    e.need_load      = e.op.kind == LK_LOAD || e.op.kind == LK_LR;
    e.need_addr      = holds_sq(e);
    e.need_data      = e.need_addr;
    e.addr_cycle     = 0;
    e.data_cycle     = 0;
    if (e.op.reg_idx >= 0) begin
      e.pdst    = next_pdst;
      next_pdst = next_pdst + 1'b1;
    end
    return e;
  endfunction

  function disp_slot_t slot_of(entry_t e);
    disp_slot_t slot;
    slot        = '0;
    slot.size   = e.op.kind inside {LK_LOAD, LK_STORE} ? e.op.size : SIZE_D;
    slot.is_unsigned = e.op.kind == LK_LOAD && e.op.size != SIZE_D;
    slot.rob_id = e.rob_id;
    slot.pdst   = e.pdst;
    slot.pc     = 64'h8000_0000 + 64'(id * 'h1000) + 64'(e.prog_idx * 4);
    slot.aq     = e.op.aq;
    slot.rl     = e.op.rl;
    case (e.op.kind)
      LK_LOAD:  slot.op = OP_LOAD;
      LK_STORE: slot.op = OP_STORE;
      LK_LR:    slot.op = OP_LR;
      LK_SC:    slot.op = OP_SC;
      LK_AMO: begin
        slot.op  = OP_AMO;
        slot.amo = AMO_SWAP;
      end
      default: begin
        slot.op         = OP_FENCE;
        slot.fence_pred = e.op.pred;
        slot.fence_succ = e.op.succ;
        slot.fence_tso  = e.op.tso;
      end
    endcase
    return slot;
  endfunction

  function void decide_dispatch();
    rob_id_t rid;
    int      next;
    if (group_valid != '0 || flush_next || tb_cycle + 1 < start_cycle) return;
    rid  = head_id + rob_id_t'(q.size());
    next = next_prog;
    group.delete();
    for (int slot = 0; slot < DISP_WIDTH; slot++) begin
      if (next >= ops.size()) break;
      if (!rng.chance(slot_pct)) continue;
      group.push_back(new_entry(next, rid));
      group_slots[slot] = slot_of(group[$]);
      group_valid[slot] = 1'b1;
      rid++;
      next++;
    end
    group_next = next;
  endfunction

  function bit on_port(rob_id_t rid);
    for (int p = 0; p < LD_PIPES; p++) if (ld_valid[p] && ld_rob[p] == rid) return 1;
    for (int p = 0; p < ST_PIPES; p++) if (st_valid[p] && st_rob[p] == rid) return 1;
    return 0;
  endfunction

  function bit killed_next(rob_id_t rid);
    return flush_next && tb_killed(rid, flush_next_id, head_id);
  endfunction

  // Data of an SC that adds to a register waits for that register's value
  function bit data_value(int idx, output xdata_t value);
    litmus_op_t o;
    o     = q[idx].op;
    value = xdata_t'(o.value);
    if (o.value_reg < 0) return 1;
    if (results.exists(o.value_reg)) begin
      value = xdata_t'(results[o.value_reg] + o.value);
      return 1;
    end
    for (int i = 0; i < idx; i++) begin
      if (q[i].op.reg_idx == o.value_reg && q[i].wb_count > 0) begin
        value = q[i].wb_data + xdata_t'(o.value);
        return 1;
      end
    end
    return 0;
  endfunction

  // Any ready operation, in random order, so loads pass older loads and
  // stores, or the oldest one in a steady hart
  function int pick(int kind);
    int candidates[$];
    foreach (q[i]) begin
      bit     ready;
      xdata_t value;
      case (kind)
        0:       ready = q[i].need_load && q[i].addr_cycle <= tb_cycle + 1;
        1:       ready = q[i].need_addr && q[i].addr_cycle <= tb_cycle + 1;
        default: ready = q[i].need_data && q[i].data_cycle <= tb_cycle + 1 && data_value(i, value);
      endcase
      if (!ready || on_port(q[i].rob_id) || killed_next(q[i].rob_id)) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (in_order) return candidates[0];
    return candidates[rng.range(0, candidates.size() - 1)];
  endfunction

  function logic [11:0] random_offset();
    case (rng.range(0, 2))
      0:       return 12'h000;
      1:       return 12'h7f8;
      default: return 12'(rng.next());
    endcase
  endfunction

  function void decide_issue();
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_valid[p] && killed_next(ld_rob[p])) ld_valid[p] = 1'b0;
      if (!ld_valid[p] && !rng.chance(idle_pct)) begin
        int idx;
        idx = pick(0);
        if (idx >= 0) begin
          logic [11:0] offset;
          offset               = random_offset();
          ld_valid[p]          = 1'b1;
          ld_rob[p]            = q[idx].rob_id;
          ld_payload[p].lq_ptr = q[idx].lq_ptr;
          ld_payload[p].offset = offset;
          ld_payload[p].base   = q[idx].va - {{52{offset[11]}}, offset};
        end
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (st_valid[p] && killed_next(st_rob[p])) st_valid[p] = 1'b0;
      if (!st_valid[p] && !rng.chance(idle_pct)) begin
        int idx;
        idx = pick(1);
        if (idx >= 0) begin
          logic [11:0] offset;
          offset               = random_offset();
          st_valid[p]          = 1'b1;
          st_rob[p]            = q[idx].rob_id;
          st_payload[p].sq_ptr = q[idx].sq_ptr;
          st_payload[p].offset = offset;
          st_payload[p].base   = q[idx].va - {{52{offset[11]}}, offset};
        end
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      data_valid[p] = 1'b0;
      if (!rng.chance(idle_pct)) begin
        int idx;
        idx = pick(2);
        if (idx >= 0) begin
          xdata_t value;
          void'(data_value(idx, value));
          data_valid[p]          = 1'b1;
          data_payload[p].sq_ptr = q[idx].sq_ptr;
          data_payload[p].data   = value;
          q[idx].need_data       = 1'b0;
        end
      end
    end
  endfunction

  function void decide(bit poll);
    decide_rob();
    decide_dispatch();
    decide_issue();
    refill = refill_at >= 0 && refill_at <= tb_cycle + 1;
    if (refill) refill_at = -1;
    for (int p = 0; p < TLB_PORTS; p++) tlb_miss[p] = rng.chance(tlb_miss_pct);
    status_poll = poll;
  endfunction

  function void drive(inout tb_drive_t d);
    d.rob_head_id   = head_id;
    d.ld_retire_cnt = ld_retire_next;
    d.st_retire_cnt = st_retire_next;
    d.flush_valid   = flush_next;
    d.flush_rob_id  = flush_next_id;
    retire_cur      = retire_next;
    plan_cur        = plan_next;
    d.disp_valid    = group_valid;
    for (int i = 0; i < DISP_WIDTH; i++) d.disp_slot[i] = group_valid[i] ? group_slots[i] : '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      d.ld_issue_valid[p] = ld_valid[p];
      d.ld_issue[p]       = ld_valid[p] ? ld_payload[p] : '0;
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      d.st_issue_valid[p] = st_valid[p];
      d.st_issue[p]       = st_valid[p] ? st_payload[p] : '0;
      d.st_data_valid[p]  = data_valid[p];
      d.st_data[p]        = data_valid[p] ? data_payload[p] : '0;
    end
    d.dtlb_refill       = refill;
    d.reg_req_valid     = status_poll;
    d.reg_req           = '0;
    d.reg_req.addr      = REG_STATUS;
  endfunction

endclass
