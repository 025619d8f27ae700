// =============================================================================
// litmus_memory.svh : coherent memory with one L1D model per hart
// =============================================================================

// One shared image and one write performed per cycle in the whole system. A
// write by any agent removes the line from every other hart's L1D and shows
// the invalidation in the cycle from which the write is visible, and the
// writer's done response comes in that same cycle, so no hart can read the
// old value after another hart has read the new one.
class litmus_memory;

  typedef struct {
    lq_idx_t id;
    paddr_t  pa;
    longint  ready;
  } fill_t;

  typedef struct {
    csb_idx_t                id;
    line_addr_t              line;
    logic [LINE_BYTES*8-1:0] data;
    logic [LINE_BYTES-1:0]   mask;
    longint                  ready;
  } write_t;

  typedef struct {
    longint     cycle;
    paddr_t     pa;
    logic [7:0] old;
  } undo_t;

  typedef struct {
    paddr_t      pa;
    int unsigned bytes;
  } guard_t;

  typedef struct {
    longint due;
    paddr_t pa;
    xdata_t value;
    int     agent;
  } inject_t;

  tb_random     rng;
  tb_memory     mem;
  undo_t        undo          [$];
  inject_t      injected      [$];
  line_addr_t   lines         [$];

  // Timing knobs, drawn again for every iteration
  int unsigned  mshr_count;
  int unsigned  fill_min;
  int unsigned  fill_max;
  int unsigned  fill_idle_pct;
  int unsigned  wr_max;
  int unsigned  wr_stall_pct;
  int unsigned  amo_stall_pct;
  int unsigned  evict_permille;

  // Per-hart cache state
  bit           present       [LITMUS_HARTS][line_addr_t];
  longint       removed       [LITMUS_HARTS][line_addr_t];
  line_addr_t   last_line     [LITMUS_HARTS];
  int unsigned  mshr_busy     [LITMUS_HARTS];
  bit           online        [LITMUS_HARTS];

  // Load channel
  logic         req_valid     [LITMUS_HARTS][LD_PIPES];
  l1d_ld_req_t  req           [LITMUS_HARTS][LD_PIPES];
  longint       req_cycle     [LITMUS_HARTS][LD_PIPES];
  logic         rsp_valid     [LITMUS_HARTS][LD_PIPES];
  l1d_ld_rsp_t  rsp           [LITMUS_HARTS][LD_PIPES];

  // Miss data
  fill_t        fills         [LITMUS_HARTS][$];
  bit           owed          [LITMUS_HARTS][lq_idx_t];
  logic         fill_valid    [LITMUS_HARTS];
  fill_t        fill_cur      [LITMUS_HARTS];
  xdata_t       fill_data     [LITMUS_HARTS];
  logic         free_pulse    [LITMUS_HARTS];

  // Writes
  write_t       writes        [LITMUS_HARTS][$];
  logic         wr_ready      [LITMUS_HARTS];
  logic         done_valid    [LITMUS_HARTS];
  csb_idx_t     done_id       [LITMUS_HARTS];
  line_addr_t   done_line     [LITMUS_HARTS];

  // Atomics and the L1D's own view of each reservation
  bit           amo_pending   [LITMUS_HARTS];
  l1d_amo_req_t amo_req       [LITMUS_HARTS];
  bit           amo_busy      [LITMUS_HARTS];
  longint       amo_due       [LITMUS_HARTS];
  l1d_amo_rsp_t amo_rsp       [LITMUS_HARTS];
  logic         amo_ready     [LITMUS_HARTS];
  logic         amo_rsp_valid [LITMUS_HARTS];
  bit           resv_valid    [LITMUS_HARTS];
  line_addr_t   resv_line     [LITMUS_HARTS];
  bit           sc_seen       [LITMUS_HARTS];
  bit           sc_lost       [LITMUS_HARTS];
  line_addr_t   sc_line       [LITMUS_HARTS];

  // Bytes that a hart has no plain store to
  guard_t       guards        [LITMUS_HARTS][$];

  // Invalidations and idle
  logic         inv_valid     [LITMUS_HARTS];
  line_addr_t   inv_line      [LITMUS_HARTS];
  logic         idle          [LITMUS_HARTS];

  // Statistics
  int unsigned  hits;
  int unsigned  misses;
  int unsigned  refusals;
  int unsigned  writes_done;
  int unsigned  invalidations;
  int unsigned  evictions;
  int unsigned  atomics;
  int unsigned  sc_done;
  int unsigned  sc_failed;

  function new(tb_random rng);
    this.rng = rng;
    mem      = new();
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        req_valid[h][p] = 1'b0;
        rsp_valid[h][p] = 1'b0;
        req[h][p]       = '0;
        rsp[h][p]       = '0;
      end
      mshr_busy[h]     = 0;
      online[h]        = 1'b0;
      last_line[h]     = '0;
      fill_valid[h]    = 1'b0;
      free_pulse[h]    = 1'b0;
      wr_ready[h]      = 1'b0;
      done_valid[h]    = 1'b0;
      amo_pending[h]   = 1'b0;
      amo_busy[h]      = 1'b0;
      amo_ready[h]     = 1'b0;
      amo_rsp_valid[h] = 1'b0;
      resv_valid[h]    = 1'b0;
      sc_seen[h]       = 1'b0;
      sc_lost[h]       = 1'b0;
      inv_valid[h]     = 1'b0;
      idle[h]          = 1'b1;
    end
    draw_timing();
  endfunction

  function void draw_timing();
    mshr_count     = rng.range(1, 4);
    fill_min       = rng.range(2, 6);
    fill_max       = fill_min + rng.range(0, 30);
    fill_idle_pct  = rng.range(0, 40);
    wr_max         = rng.range(1, 8);
    wr_stall_pct   = rng.range(0, 40);
    amo_stall_pct  = rng.range(0, 40);
    evict_permille = rng.chance(30) ? rng.range(5, 60) : 0;
  endfunction

  // No write stalls, short write and fill latencies and no evictions
  function void steady();
    mshr_count     = 4;
    fill_min       = 2;
    fill_max       = 6;
    fill_idle_pct  = 0;
    wr_max         = rng.range(1, 3);
    wr_stall_pct   = 0;
    amo_stall_pct  = 0;
    evict_permille = 0;
  endfunction

  function void cache(int h, line_addr_t line, bit held);
    if (held) present[h][line] = 1'b1;
    else present[h].delete(line);
  endfunction

  // Fresh lines for an iteration, locations zeroed, lines cached at random
  function void set_lines(line_addr_t l[$], paddr_t locs[$], int unsigned sizes[$]);
    lines = l;
    foreach (locs[i]) mem.write_value(locs[i], 64'd0, sizes[i]);
    foreach (lines[i]) begin
      for (int h = 0; h < LITMUS_HARTS; h++) if (rng.chance(50)) present[h][lines[i]] = 1'b1;
    end
  endfunction

  function void inject(longint due, paddr_t pa, xdata_t value, int agent);
    injected.push_back('{due: due, pa: pa, value: value, agent: agent});
  endfunction

  function bit quiet();
    if (injected.size() != 0) return 0;
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      if (!idle[h] || writes[h].size() != 0 || amo_pending[h] || amo_busy[h]) return 0;
    end
    return 1;
  endfunction

  // Doubleword as it was at a cycle, undoing writes visible after it
  function xdata_t read_as_of(paddr_t pa, longint cycle);
    xdata_t value;
    value = mem.read_dword(pa);
    for (int i = undo.size() - 1; i >= 0; i--) begin
      if (undo[i].cycle > cycle && undo[i].pa[PA_W-1:3] == pa[PA_W-1:3]) begin
        value[8*undo[i].pa[2:0]+:8] = undo[i].old;
      end
    end
    return value;
  endfunction

  function bit was_present(int h, line_addr_t line, longint cycle);
    if (present[h].exists(line)) return 1;
    return removed[h].exists(line) && removed[h][line] > cycle;
  endfunction

  // ===========================================================================
  // Transfers of the current cycle
  // ===========================================================================

  function void load_tag(int h, int p, l1d_ld_tag_t tag);
    paddr_t     pa;
    line_addr_t line;
    if (!req_valid[h][p]) begin
      tb_error($sformatf("hart %0d: L1D tag on pipe %0d with no request before it", h, p));
      return;
    end
    if (tag.kill) return;
    pa           = {tag.ptag, req[h][p].offset};
    line         = pa[PA_W-1:LINE_OFS_W];
    last_line[h] = line;
    rsp_valid[h][p] = 1'b1;
    rsp[h][p]       = '0;
    if (mshr_busy[h] >= mshr_count) begin
      rsp[h][p].status = L1D_REFUSED;
      refusals++;
    end else if (was_present(h, line, req_cycle[h][p])) begin
      rsp[h][p].status = L1D_HIT;
      rsp[h][p].data   = read_as_of(pa, req_cycle[h][p]);
      litmus_note($sformatf("h%0d L1D hit id%0d pa %h = %0d", h, req[h][p].id, pa,
                            rsp[h][p].data));
      hits++;
    end else begin
      rsp[h][p].status = L1D_MISS;
      fills[h].push_back('{id: req[h][p].id, pa: pa,
                           ready: tb_cycle + 1 + longint'(rng.range(fill_min, fill_max))});
      owed[h][req[h][p].id] = 1'b1;
      mshr_busy[h]++;
      misses++;
      litmus_note($sformatf("h%0d L1D miss id%0d pa %h", h, req[h][p].id, pa));
    end
  endfunction

  // An SC may be sent only while the reservation of its LR holds. The L1D
  // fails it when the line is lost from its first cycle on the channel.
  function void watch_reservation(int h, tb_sample_t s, tb_drive_t d);
    line_addr_t line;
    bit         lost_now;
    line     = s.l1d_amo.paddr[PA_W-1:LINE_OFS_W];
    lost_now = d.l1d_inv_valid && d.l1d_inv_line == line;
    if (s.l1d_amo_valid && s.l1d_amo.kind == ATOM_SC && !sc_seen[h]) begin
      if (!resv_valid[h] || resv_line[h] != line) begin
        tb_error($sformatf("hart %0d: SC sent for line %h after its reservation was lost", h,
                           line));
      end
      sc_seen[h] = 1'b1;
      sc_line[h] = line;
      sc_lost[h] = 1'b0;
    end
    if (d.l1d_inv_valid) begin
      if (sc_seen[h] && sc_line[h] == d.l1d_inv_line) sc_lost[h] = 1'b1;
      if (resv_valid[h] && resv_line[h] == d.l1d_inv_line) resv_valid[h] = 1'b0;
    end
    if (s.l1d_amo_valid && amo_ready[h] && s.l1d_amo.kind == ATOM_LR) begin
      resv_valid[h] = 1'b1;
      resv_line[h]  = line;
    end
  endfunction

  function void observe(int h, tb_sample_t s, tb_drive_t d);
    free_pulse[h] = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) rsp_valid[h][p] = 1'b0;
    if (d.l1d_idle) online[h] = 1'b1;
    if (!online[h] && (|s.l1d_ld_req_valid || s.l1d_wr_valid || s.l1d_amo_valid)) begin
      tb_error($sformatf("hart %0d: L1D request before the idle input was seen high", h));
    end

    // Miss data taken
    if (fill_valid[h] && s.l1d_fill_ready) begin
      owed[h].delete(fill_cur[h].id);
      present[h][fill_cur[h].pa[PA_W-1:LINE_OFS_W]] = 1'b1;
      mshr_busy[h]--;
      free_pulse[h] = 1'b1;
      fill_valid[h] = 1'b0;
    end

    // Tags of the previous cycle's requests, then this cycle's requests
    for (int p = 0; p < LD_PIPES; p++) begin
      if (s.l1d_ld_tag_valid[p]) load_tag(h, p, s.l1d_ld_tag[p]);
      req_valid[h][p] = s.l1d_ld_req_valid[p];
      req[h][p]       = s.l1d_ld_req[p];
      req_cycle[h][p] = tb_cycle;
      if (req_valid[h][p] && owed[h].exists(req[h][p].id)) begin
        tb_error($sformatf("hart %0d: L1D request with ID %0d while its miss data is owed", h,
                           req[h][p].id));
      end
    end

    // Line write accepted
    if (s.l1d_wr_valid && wr_ready[h]) begin
      if (s.l1d_wr.mask == '0) tb_error($sformatf("hart %0d: L1D write with no bytes", h));
      writes[h].push_back('{id: s.l1d_wr.id, line: s.l1d_wr.line, data: s.l1d_wr.data,
                            mask: s.l1d_wr.mask, ready: tb_cycle + longint'(rng.range(1, wr_max))});
      litmus_note($sformatf("h%0d L1D write accepted id%0d line %h", h, s.l1d_wr.id,
                            s.l1d_wr.line));
    end

    // Atomic accepted
    watch_reservation(h, s, d);
    if (s.l1d_amo_valid && amo_ready[h]) begin
      if (amo_busy[h] || amo_pending[h]) begin
        tb_error($sformatf("hart %0d: L1D atomic while another is outstanding", h));
      end
      if (writes[h].size() != 0) begin
        tb_error($sformatf("hart %0d: L1D atomic with %0d writes not done", h, writes[h].size()));
      end
      amo_pending[h] = 1'b1;
      amo_req[h]     = s.l1d_amo;
      atomics++;
    end
  endfunction

  // ===========================================================================
  // Next cycle
  // ===========================================================================

  // A line with miss data on a port is never written, so that data is never
  // older than the line's last write
  function bit line_blocked(line_addr_t line);
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      if (fill_valid[h] && fill_cur[h].pa[PA_W-1:LINE_OFS_W] == line) return 1;
    end
    return 0;
  endfunction

  function void write_byte(paddr_t pa, logic [7:0] value);
    undo.push_back('{cycle: tb_cycle + 1, pa: pa, old: mem.read_byte(pa)});
    mem.write_byte(pa, value);
  endfunction

  // Every copy other than the writer's leaves, and the writer keeps the line
  function void take_line(int writer, line_addr_t line);
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      if (h == writer) begin
        present[h][line] = 1'b1;
      end else if (present[h].exists(line)) begin
        present[h].delete(line);
        removed[h][line] = tb_cycle + 1;
        inv_valid[h]     = 1'b1;
        inv_line[h]      = line;
        invalidations++;
      end
    end
  endfunction

  function void perform_write(int h);
    write_t w;
    w = writes[h].pop_front();
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (!w.mask[b]) continue;
      foreach (guards[h][g]) begin
        if ({w.line, 6'(b)} - guards[h][g].pa < paddr_t'(guards[h][g].bytes)) begin
          tb_error($sformatf("hart %0d: line write to %h, which no plain store of this hart writes",
                             h, {w.line, 6'(b)}));
        end
      end
      write_byte({w.line, 6'(b)}, w.data[8*b+:8]);
    end
    take_line(h, w.line);
    done_valid[h] = 1'b1;
    done_id[h]    = w.id;
    done_line[h]  = w.line;
    writes_done++;
    litmus_note($sformatf("h%0d L1D write performed id%0d line %h", h, w.id, w.line));
  endfunction

  function void perform_amo(int h);
    l1d_amo_req_t a;
    xdata_t       value;
    int unsigned  size;
    a       = amo_req[h];
    size    = tb_bytes(a.size);
    amo_rsp[h]      = '0;
    amo_rsp[h].data = mem.read_dword(a.paddr);
    if (a.kind == ATOM_AMO) begin
      if (a.amo != AMO_SWAP) tb_error($sformatf("hart %0d: AMO function %0d not used here", h, a.amo));
      value = a.data;
      for (int unsigned i = 0; i < size; i++) write_byte(a.paddr + paddr_t'(i), value[8*i+:8]);
      take_line(h, a.paddr[PA_W-1:LINE_OFS_W]);
    end else if (a.kind == ATOM_SC) begin
      amo_rsp[h].sc_fail = sc_lost[h];
      if (!sc_lost[h]) begin
        value = a.data;
        for (int unsigned i = 0; i < size; i++) write_byte(a.paddr + paddr_t'(i), value[8*i+:8]);
        take_line(h, a.paddr[PA_W-1:LINE_OFS_W]);
        sc_done++;
      end else begin
        sc_failed++;
      end
      sc_seen[h]    = 1'b0;
      resv_valid[h] = 1'b0;
    end else begin
      present[h][a.paddr[PA_W-1:LINE_OFS_W]] = 1'b1;
    end
    amo_pending[h] = 1'b0;
    amo_busy[h]    = 1'b1;
    amo_due[h]     = tb_cycle + longint'(rng.range(1, 4));
    litmus_note($sformatf("h%0d L1D %s performed pa %h old %0d fail %0b", h, a.kind.name(),
                          a.paddr, amo_rsp[h].data, amo_rsp[h].sc_fail));
  endfunction

  function void perform_inject(int idx);
    inject_t j;
    j = injected[idx];
    injected.delete(idx);
    for (int i = 0; i < 8; i++) write_byte(j.pa + paddr_t'(i), j.value[8*i+:8]);
    take_line(-1, j.pa[PA_W-1:LINE_OFS_W]);
    litmus_note($sformatf("agent %0d write performed pa %h = %0d", j.agent, j.pa, j.value));
  endfunction

  function void decide();
    int kinds[$];
    int owners[$];

    for (int h = 0; h < LITMUS_HARTS; h++) begin
      inv_valid[h]     = 1'b0;
      done_valid[h]    = 1'b0;
      amo_rsp_valid[h] = 1'b0;
    end

    // An LR reads at once, every other write competes for the one slot
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      if (amo_pending[h] && amo_req[h].kind == ATOM_LR) perform_amo(h);
    end
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      if (amo_pending[h] && !line_blocked(amo_req[h].paddr[PA_W-1:LINE_OFS_W])) begin
        kinds.push_back(0);
        owners.push_back(h);
      end
      if (writes[h].size() > 0 && writes[h][0].ready <= tb_cycle + 1 &&
          !line_blocked(writes[h][0].line)) begin
        kinds.push_back(1);
        owners.push_back(h);
      end
    end
    foreach (injected[i]) begin
      if (injected[i].due <= tb_cycle + 1 && !line_blocked(injected[i].pa[PA_W-1:LINE_OFS_W])) begin
        kinds.push_back(2);
        owners.push_back(i);
      end
    end
    if (kinds.size() > 0) begin
      int pick;
      pick = rng.range(0, kinds.size() - 1);
      case (kinds[pick])
        0:       perform_amo(owners[pick]);
        1:       perform_write(owners[pick]);
        default: perform_inject(owners[pick]);
      endcase
    end
    while (undo.size() > 0 && undo[0].cycle < tb_cycle - 16) void'(undo.pop_front());

    for (int h = 0; h < LITMUS_HARTS; h++) begin
      // Eviction, never of a line with a write not yet done
      if (!inv_valid[h] && lines.size() > 0 && rng.chance_permille(evict_permille)) begin
        line_addr_t line;
        bit         busy;
        line = lines[rng.range(0, lines.size() - 1)];
        busy = done_valid[h] && done_line[h] == line;
        foreach (writes[h][i]) if (writes[h][i].line == line) busy = 1'b1;
        if (present[h].exists(line) && !busy) begin
          present[h].delete(line);
          removed[h][line] = tb_cycle + 1;
          inv_valid[h]     = 1'b1;
          inv_line[h]      = line;
          evictions++;
          litmus_note($sformatf("h%0d L1D eviction line %h", h, line));
        end
      end
      if (inv_valid[h]) litmus_note($sformatf("h%0d invalidation line %h", h, inv_line[h]));

      // An idle channel carries the last loaded line
      if (!inv_valid[h]) inv_line[h] = last_line[h];

      // Miss data, read when it is put on the port
      if (!fill_valid[h] && !rng.chance(fill_idle_pct)) begin
        int ready_fills[$];
        foreach (fills[h][i]) if (fills[h][i].ready <= tb_cycle + 1) ready_fills.push_back(i);
        if (ready_fills.size() > 0) begin
          int pick;
          pick          = ready_fills[rng.range(0, ready_fills.size() - 1)];
          fill_cur[h]   = fills[h][pick];
          fill_data[h]  = mem.read_dword(fill_cur[h].pa);
          fill_valid[h] = 1'b1;
          fills[h].delete(pick);
          litmus_note($sformatf("h%0d miss data id%0d pa %h = %0d", h, fill_cur[h].id,
                                fill_cur[h].pa, fill_data[h]));
        end
      end

      if (amo_busy[h] && amo_due[h] <= tb_cycle + 1) begin
        amo_rsp_valid[h] = 1'b1;
        amo_busy[h]      = 1'b0;
      end
      amo_ready[h] = !amo_pending[h] && !amo_busy[h] && !rng.chance(amo_stall_pct);
      wr_ready[h]  = writes[h].size() < 2 && !rng.chance(wr_stall_pct);
      idle[h] = fills[h].size() == 0 && !fill_valid[h] && owed[h].size() == 0 &&
          writes[h].size() == 0 && !amo_busy[h] && !amo_pending[h];
    end
  endfunction

  function void drive(int h, inout tb_drive_t d);
    for (int p = 0; p < LD_PIPES; p++) begin
      d.l1d_ld_rsp_valid[p] = rsp_valid[h][p];
      d.l1d_ld_rsp[p]       = rsp_valid[h][p] ? rsp[h][p] : '0;
    end
    d.l1d_mshr_free     = free_pulse[h];
    d.l1d_idle          = idle[h];
    d.l1d_fill_valid    = fill_valid[h];
    d.l1d_fill.id       = fill_valid[h] ? fill_cur[h].id : '0;
    d.l1d_fill.data     = fill_valid[h] ? fill_data[h] : '0;
    d.l1d_wr_ready      = wr_ready[h];
    d.l1d_wr_done_valid = done_valid[h];
    d.l1d_wr_done_id    = done_valid[h] ? done_id[h] : '0;
    d.l1d_amo_ready     = amo_ready[h];
    d.l1d_amo_rsp_valid = amo_rsp_valid[h];
    d.l1d_amo_rsp       = amo_rsp_valid[h] ? amo_rsp[h] : '0;
    d.l1d_inv_valid     = inv_valid[h];
    d.l1d_inv_line      = inv_line[h];
  endfunction

endclass
