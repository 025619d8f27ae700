// =============================================================================
// tb_scheduler.svh : issue scheduler model with speculative wakeup
// =============================================================================

class tb_scheduler;

  typedef struct {
    longint due;
    preg_t  pdst;
  } wake_t;

  tb_cfg          cfg;
  tb_random       rng;
  tb_rob          rob;

  tb_sched_item_t items            [       $];

  // Operations on the issue ports
  logic           ld_valid         [LD_PIPES];
  rob_id_t        ld_rob           [LD_PIPES];
  ld_issue_t      ld_payload       [LD_PIPES];
  logic           st_valid         [ST_PIPES];
  rob_id_t        st_rob           [ST_PIPES];
  st_issue_t      st_payload       [ST_PIPES];
  logic           data_valid       [ST_PIPES];
  rob_id_t        data_rob         [ST_PIPES];
  st_data_t       data_payload     [ST_PIPES];

  // Wakeups owed a writeback or cancel, and consumers issued on them
  wake_t          wakes            [LD_PIPES] [$];
  bit             spec_ready       [  preg_t];

  // Statistics
  longint         offer_cycle      [rob_id_t];
  longint         issue_cycle      [rob_id_t];
  int unsigned    loads_issued;
  int unsigned    stores_issued;
  int unsigned    consumer_replays;
  int unsigned    wakeups;

  // Offers shown in a flush cycle that the flush kills
  int unsigned    killed_closed_cycles;
  int unsigned    killed_open_cycles;
  int unsigned    killed_load_offers;
  int unsigned    killed_store_offers;
  int unsigned    killed_data_offers;

  function new(tb_cfg cfg, tb_random rng);
    this.cfg = cfg;
    this.rng = rng;
    reset();
  endfunction

  function void reset();
    items.delete();
    for (int p = 0; p < LD_PIPES; p++) begin
      ld_valid[p] = 1'b0;
      wakes[p].delete();
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      st_valid[p]   = 1'b0;
      data_valid[p] = 1'b0;
    end
    spec_ready.delete();
  endfunction

  // ===========================================================================
  // Operations from dispatch
  // ===========================================================================

  function void add(tb_rob_entry_t e);
    tb_sched_item_t item;
    if (e.op.op == OP_FENCE || e.op.op == OP_FENCE_I) return;
    item.rob_id = e.rob_id;
    item.op = e.op;
    item.lq_ptr = e.lq_ptr;
    item.sq_ptr = e.sq_ptr;
    item.addr_cycle = tb_cycle + 2 + longint'(rng.range(0, cfg.issue_delay_max)) +
        longint'(e.op.issue_delay);
    item.data_cycle = tb_cycle + 2 + longint'(rng.range(0, cfg.data_delay_max));
    item.need_load = e.op.op == OP_LOAD || e.op.op == OP_LR;
    item.need_addr = !item.need_load;
    item.need_data = !item.need_load;
    items.push_back(item);
  endfunction

  function int find(rob_id_t id);
    foreach (items[i]) if (items[i].rob_id == id) return i;
    return -1;
  endfunction

  function void kill(rob_id_t flush_id, rob_id_t head);
    for (int i = items.size() - 1; i >= 0; i--) begin
      if (tb_killed(items[i].rob_id, flush_id, head)) items.delete(i);
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_valid[p] && tb_killed(ld_rob[p], flush_id, head)) ld_valid[p] = 1'b0;
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (st_valid[p] && tb_killed(st_rob[p], flush_id, head)) st_valid[p] = 1'b0;
      if (data_valid[p] && tb_killed(data_rob[p], flush_id, head)) data_valid[p] = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Events of the current cycle
  // ===========================================================================

  function void retire_item(int idx);
    if (idx >= 0 && !items[idx].need_load && !items[idx].need_addr && !items[idx].need_data) begin
      items.delete(idx);
    end
  endfunction

  function void check_wake_pairs(tb_sample_t s);
    for (int p = 0; p < LD_PIPES; p++) begin
      bit    owed;
      preg_t pdst;
      owed = wakes[p].size() > 0 && wakes[p][0].due == tb_cycle;
      pdst = owed ? wakes[p][0].pdst : '0;
      if (owed) void'(wakes[p].pop_front());
      if (s.ld_wb_valid[p] && s.ld_cancel_valid[p]) begin
        tb_error($sformatf("load pipe %0d shows a writeback and a cancel together", p));
      end
      if (owed) begin
        if (s.ld_wb_valid[p] && s.ld_wb[p].pdst == pdst) begin
          spec_ready[pdst] = 1'b1;
        end else if (s.ld_cancel_valid[p] && s.ld_cancel_pdst[p] == pdst) begin
          if (spec_ready.exists(pdst)) spec_ready.delete(pdst);
          consumer_replays++;
        end else begin
          tb_error($sformatf(
                   "load pipe %0d woke pdst %0d two cycles ago and shows no writeback or cancel for it",
                   p,
                   pdst
                   ));
        end
      end else if (s.ld_wb_valid[p] || s.ld_cancel_valid[p]) begin
        tb_error($sformatf(
                 "load pipe %0d shows a %s with no wakeup two cycles before",
                 p,
                 s.ld_wb_valid[p] ? "writeback" : "cancel"
                 ));
      end
      if (s.ld_wake_valid[p]) begin
        wakes[p].push_back('{due: tb_cycle + 2, pdst: s.ld_wake_pdst[p]});
        spec_ready[s.ld_wake_pdst[p]] = 1'b1;
        wakeups++;
      end
    end
  endfunction

  function void count_killed_offers(tb_sample_t s, tb_drive_t d);
    bit closed;
    bit open;
    closed = 1'b0;
    open   = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (d.ld_issue_valid[p] && tb_killed(ld_rob[p], d.flush_rob_id, d.rob_head_id)) begin
        killed_load_offers++;
        if (s.ld_issue_ready[p]) open = 1'b1;
        else closed = 1'b1;
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (d.st_issue_valid[p] && tb_killed(st_rob[p], d.flush_rob_id, d.rob_head_id)) begin
        killed_store_offers++;
        if (s.st_issue_ready[p]) open = 1'b1;
        else closed = 1'b1;
      end
      if (d.st_data_valid[p] && tb_killed(data_rob[p], d.flush_rob_id, d.rob_head_id)) begin
        killed_data_offers++;
      end
    end
    if (closed) killed_closed_cycles++;
    if (open) killed_open_cycles++;
  endfunction

  function void observe(tb_sample_t s, tb_drive_t d);
    if (d.flush_valid) count_killed_offers(s, d);
    for (int p = 0; p < LD_PIPES; p++) begin
      if (d.ld_issue_valid[p] && s.ld_issue_ready[p]) begin
        int idx;
        idx = find(ld_rob[p]);
        if (idx >= 0) items[idx].need_load = 1'b0;
        issue_cycle[ld_rob[p]] = tb_cycle;
        ld_valid[p] = 1'b0;
        loads_issued++;
        retire_item(idx);
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (d.st_issue_valid[p] && s.st_issue_ready[p]) begin
        int idx;
        idx = find(st_rob[p]);
        if (idx >= 0) items[idx].need_addr = 1'b0;
        st_valid[p] = 1'b0;
        stores_issued++;
        retire_item(idx);
      end
      if (d.st_data_valid[p]) begin
        int idx;
        idx = find(data_rob[p]);
        if (idx >= 0) items[idx].need_data = 1'b0;
        data_valid[p] = 1'b0;
        retire_item(idx);
      end
    end
    check_wake_pairs(s);
  endfunction

  // ===========================================================================
  // Issue choice for the next cycle
  // ===========================================================================

  function bit on_port(rob_id_t id);
    for (int p = 0; p < LD_PIPES; p++) if (ld_valid[p] && ld_rob[p] == id) return 1;
    for (int p = 0; p < ST_PIPES; p++) begin
      if (st_valid[p] && st_rob[p] == id) return 1;
      if (data_valid[p] && data_rob[p] == id) return 1;
    end
    return 0;
  endfunction

  // kind 0 load, 1 store address, 2 store data
  function int pick(int kind, bit flush_next, rob_id_t flush_id, rob_id_t head);
    int candidates[$];
    foreach (items[i]) begin
      bit ready;
      case (kind)
        0:       ready = items[i].need_load && items[i].addr_cycle <= tb_cycle + 1;
        1:       ready = items[i].need_addr && items[i].addr_cycle <= tb_cycle + 1;
        default: ready = items[i].need_data && items[i].data_cycle <= tb_cycle + 1;
      endcase
      if (!ready || on_port(items[i].rob_id)) continue;
      if (flush_next && tb_killed(items[i].rob_id, flush_id, head)) continue;
      candidates.push_back(i);
      if (candidates.size() == 8) break;
    end
    if (candidates.size() == 0) return -1;
    if (rng.chance(cfg.oldest_first_pct)) return candidates[0];
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function logic [11:0] random_offset();
    case (rng.range(
        0, 3
    ))
      0:       return 12'h000;
      1:       return 12'h800;
      2:       return 12'h7ff;
      default: return 12'(rng.next());
    endcase
  endfunction

  function xdata_t base_for(vaddr_t va, logic [11:0] offset);
    return va - {{52{offset[11]}}, offset};
  endfunction

  // Bytes above the access size are garbage, the LSU must ignore them
  function xdata_t data_for(tb_op_t op);
    xdata_t mask;
    if (op.size == SIZE_D) return op.data;
    mask = (64'd1 << (8 * tb_bytes(op.size))) - 64'd1;
    return (op.data & mask) | (rng.next() & ~mask);
  endfunction

  function void decide(bit flush_next, rob_id_t flush_id, rob_id_t head);
    bit withdraw;
    withdraw = flush_next && !cfg.issue_in_flush;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ld_valid[p] && withdraw && tb_killed(ld_rob[p], flush_id, head)) ld_valid[p] = 1'b0;
      if (!ld_valid[p] && !rng.chance(cfg.issue_idle_pct)) begin
        int idx;
        idx = pick(0, withdraw, flush_id, head);
        if (idx >= 0) begin
          ld_valid[p]            = 1'b1;
          ld_rob[p]              = items[idx].rob_id;
          ld_payload[p].lq_ptr   = items[idx].lq_ptr;
          ld_payload[p].offset   = random_offset();
          ld_payload[p].base     = base_for(items[idx].op.va, ld_payload[p].offset);
          offer_cycle[ld_rob[p]] = tb_cycle + 1;
        end
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      if (st_valid[p] && withdraw && tb_killed(st_rob[p], flush_id, head)) st_valid[p] = 1'b0;
      if (!st_valid[p] && !rng.chance(cfg.issue_idle_pct)) begin
        int idx;
        idx = pick(1, withdraw, flush_id, head);
        if (idx >= 0) begin
          st_valid[p]          = 1'b1;
          st_rob[p]            = items[idx].rob_id;
          st_payload[p].sq_ptr = items[idx].sq_ptr;
          st_payload[p].offset = random_offset();
          st_payload[p].base   = base_for(items[idx].op.va, st_payload[p].offset);
        end
      end
    end
    for (int p = 0; p < ST_PIPES; p++) begin
      data_valid[p] = 1'b0;
      if (!rng.chance(cfg.issue_idle_pct)) begin
        int idx;
        idx = pick(2, withdraw, flush_id, head);
        if (idx >= 0) begin
          data_valid[p]          = 1'b1;
          data_rob[p]            = items[idx].rob_id;
          data_payload[p].sq_ptr = items[idx].sq_ptr;
          data_payload[p].data   = data_for(items[idx].op);
        end
      end
    end
  endfunction

  function void drive(inout tb_drive_t d);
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
  endfunction

endclass
