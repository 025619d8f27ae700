// =============================================================================
// tb_l1d.svh : ID-tagged non-blocking L1D model holding the memory
// =============================================================================

class tb_l1d;

  typedef logic [LINE_BYTES-1:0] byte_mask_t;
  typedef longint cycle_t;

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
    longint                  accepted;
    longint                  stalls;
    int unsigned             generation;
  } write_t;

  typedef struct {
    longint     cycle;
    paddr_t     pa;
    logic [7:0] old;
  } undo_t;

  typedef struct {
    longint  cycle;
    int      pipe;
    lq_idx_t id;
    paddr_t  pa;
    logic    kill;
  } load_req_t;

  tb_cfg        cfg;
  tb_random     rng;
  tb_env        env;
  tb_memory     mem;

  // Cache state
  bit           present           [line_addr_t];
  longint       fetching          [line_addr_t];
  line_addr_t   hot_lines         [          $];
  line_addr_t   last_load_line;
  int unsigned  mshr_busy;
  int unsigned  load_turn;

  // Response of the next request of an LQ index, set by a test. A forced
  // refusal keeps a spare line fetching, so that an MSHR frees later.
  l1d_status_e  forced_rsp        [   lq_idx_t];
  line_addr_t   spare_line;

  // Load channel, one request per pipe in L1 and its response in L3
  logic         req_valid         [   LD_PIPES];
  l1d_ld_req_t  req               [   LD_PIPES];
  longint       req_cycle         [   LD_PIPES];
  logic         rsp_valid         [   LD_PIPES];
  l1d_ld_rsp_t  rsp               [   LD_PIPES];

  // Miss data owed to the LSU
  fill_t        fills             [          $];
  bit           owed              [   lq_idx_t];
  logic         fill_valid;
  fill_t        fill_cur;
  xdata_t       fill_data;

  // Writes in acceptance order, with the bytes they replaced
  write_t       writes            [          $];
  undo_t        undo              [          $];
  logic         wr_ready;
  logic         done_valid;
  csb_idx_t     done_id;
  line_addr_t   done_line;
  longint       last_done         [line_addr_t];

  // Atomics, and an invalidation seen while an SC waits for ready
  bit           amo_busy;
  bit           sc_doomed;
  bit           amo_waiting;
  longint       amo_due;
  l1d_amo_rsp_t amo_rsp;
  logic         amo_ready;
  logic         amo_rsp_valid;

  logic         free_pulse;
  logic         inv_valid;
  line_addr_t   inv_line;
  logic         idle;
  bit           online;

  // MSHRs taken by a test, given back in the next decision
  int unsigned  mshrs_held;
  bit           mshr_release;

  // Statistics
  int unsigned  hits;
  int unsigned  misses;
  int unsigned  misses_near_flush;
  longint       last_flush_cycle;
  int unsigned  far_misses        [    cycle_t];
  int unsigned  refusals;
  int unsigned  fills_sent;
  int unsigned  writes_done;
  int unsigned  write_misses;
  int unsigned  prefetches;
  int unsigned  prefetch_fetches;
  int unsigned  invalidations;
  int unsigned  atomics;
  int unsigned  stale_fills;
  int unsigned  miss_allocs       [   lq_idx_t];
  line_addr_t   inv_requests      [          $];

  // Load requests with their tags, kept only while a test sets the flag
  bit           log_loads;
  load_req_t    load_log          [          $];

  // Write order and visibility
  int unsigned  line_writes       [line_addr_t];
  byte_mask_t   line_mask         [line_addr_t];
  int unsigned  passes;
  int unsigned  passed            [line_addr_t];
  int unsigned  late_dones;
  longint       worst_visibility;
  line_addr_t   slowest_line;
  longint       stall_cycles;
  longint       stalls_by_cycle   [    cycle_t];

  function new(tb_cfg cfg, tb_random rng, tb_env env);
    this.cfg = cfg;
    this.rng = rng;
    this.env = env;
    mem      = new();
    for (int p = 0; p < LD_PIPES; p++) begin
      req_valid[p] = 1'b0;
      rsp_valid[p] = 1'b0;
      req[p]       = '0;
      rsp[p]       = '0;
    end
    mshr_busy        = 0;
    load_turn        = 0;
    spare_line       = '1;
    fill_valid       = 1'b0;
    wr_ready         = 1'b0;
    done_valid       = 1'b0;
    amo_busy         = 1'b0;
    sc_doomed        = 1'b0;
    amo_waiting      = 1'b0;
    amo_ready        = 1'b0;
    amo_rsp_valid    = 1'b0;
    free_pulse       = 1'b0;
    inv_valid        = 1'b0;
    last_load_line   = '0;
    idle             = 1'b1;
    online           = 1'b0;
    last_flush_cycle = -10;
    passes           = 0;
    late_dones       = 0;
    worst_visibility = 0;
    stall_cycles     = 0;
    mshrs_held       = 0;
    mshr_release     = 1'b0;
  endfunction

  function int unsigned writes_pending();
    return writes.size();
  endfunction

  // Every MSHR looks busy, so loads are refused and write misses wait
  function void hold_mshrs();
    mshr_busy += cfg.mshr_count - mshrs_held;
    mshrs_held = cfg.mshr_count;
  endfunction

  function void release_mshrs();
    mshr_release = 1'b1;
  endfunction

  function void prewarm(line_addr_t line);
    present[line] = 1'b1;
  endfunction

  function void add_hot_line(line_addr_t line);
    hot_lines.push_back(line);
  endfunction

  // Memory once every accepted write is performed
  function tb_memory eventual_image();
    tb_memory image;
    image = new();
    image.copy_from(mem);
    foreach (writes[i]) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (writes[i].mask[b]) image.write_byte({writes[i].line, 6'(b)}, writes[i].data[8*b+:8]);
      end
    end
    return image;
  endfunction

  // Doubleword as it was before any write performed in or after the cycle
  function xdata_t read_as_of(paddr_t pa, longint cycle);
    xdata_t value;
    value = mem.read_dword(pa);
    for (int i = undo.size() - 1; i >= 0; i--) begin
      if (undo[i].cycle >= cycle && undo[i].pa[PA_W-1:3] == pa[PA_W-1:3]) begin
        value[8*undo[i].pa[2:0]+:8] = undo[i].old;
      end
    end
    return value;
  endfunction

  // ===========================================================================
  // Requests of the current cycle
  // ===========================================================================

  function void start_fetch(line_addr_t line);
    fetching[line] = tb_cycle + longint'(cfg.line_fetch);
    mshr_busy++;
  endfunction

  function void load_tag(int p, l1d_ld_tag_t tag);
    paddr_t     pa;
    line_addr_t line;
    if (!req_valid[p]) begin
      tb_error($sformatf("L1D tag on pipe %0d with no request in the cycle before", p));
      return;
    end
    pa = {tag.ptag, req[p].offset};
    if (log_loads) begin
      load_log.push_back('{cycle: tb_cycle, pipe: p, id: req[p].id, pa: pa, kill: tag.kill});
    end
    if (tag.kill) return;
    line         = pa[PA_W-1:LINE_OFS_W];
    last_load_line = line;
    rsp_valid[p] = 1'b1;
    rsp[p]       = '0;
    if (forced_rsp.exists(req[p].id)) begin
      forced_response(p, pa, forced_rsp[req[p].id]);
      forced_rsp.delete(req[p].id);
    end else if (mshr_busy >= cfg.mshr_count) begin
      rsp[p].status = L1D_REFUSED;
      refusals++;
    end else if (cfg.ld_miss_every != 0) begin
      load_turn++;
      if (load_turn % cfg.ld_miss_every == 0) begin
        start_miss(p, pa);
      end else begin
        rsp[p].status = L1D_HIT;
        rsp[p].data   = read_as_of(pa, req_cycle[p]);
        hits++;
      end
    end else if (present.exists(line) && !rng.chance(cfg.ld_miss_pct)) begin
      rsp[p].status = L1D_HIT;
      rsp[p].data   = read_as_of(pa, req_cycle[p]);
      hits++;
    end else begin
      start_miss(p, pa);
    end
  endfunction

  function void start_miss(int p, paddr_t pa);
    longint latency;
    rsp[p].status = L1D_MISS;
    latency = longint'(rng.range(cfg.fill_min, cfg.fill_max));
    if (rng.chance(cfg.fill_long_pct))
      latency = longint'(rng.range(cfg.fill_long_min, cfg.fill_long_max));
    if (latency < 2) latency = 2;
    fills.push_back('{id: req[p].id, pa: pa, ready: tb_cycle + 1 + latency});
    owed[req[p].id] = 1'b1;
    if (tb_cycle - last_flush_cycle <= 2) begin
      misses_near_flush++;
    end else begin
      if (!far_misses.exists(tb_cycle)) far_misses[tb_cycle] = 0;
      far_misses[tb_cycle]++;
    end
    miss_allocs[req[p].id] = env.disp.lq_allocs[req[p].id];
    mshr_busy++;
    misses++;
  endfunction

  function void forced_response(int p, paddr_t pa, l1d_status_e status);
    case (status)
      L1D_HIT: begin
        rsp[p].status = L1D_HIT;
        rsp[p].data   = read_as_of(pa, req_cycle[p]);
        hits++;
      end
      L1D_MISS: start_miss(p, pa);
      default: begin
        rsp[p].status        = L1D_REFUSED;
        fetching[spare_line] = tb_cycle + longint'(rng.range(2, 12));
        spare_line--;
        mshr_busy++;
        refusals++;
      end
    endcase
  endfunction

  function void check_online(tb_sample_t s);
    if (online) return;
    if (|s.l1d_ld_req_valid || s.l1d_wr_valid || s.l1d_amo_valid || |s.l1d_pf_valid) begin
      tb_error("L1D request after reset before the L1D idle input was seen high");
    end
  endfunction

  function void observe(tb_sample_t s, tb_drive_t d, logic rst_n);
    free_pulse = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) rsp_valid[p] = 1'b0;

    if (!rst_n) begin
      online      = 1'b0;
      sc_doomed   = 1'b0;
      amo_waiting = 1'b0;
      far_misses.delete();
      for (int p = 0; p < LD_PIPES; p++) req_valid[p] = 1'b0;
      return;
    end
    if (d.l1d_idle) online = 1'b1;

    // Write channel stalls and offline cycles, which extend the visibility bound
    if (!online || s.l1d_wr_valid && !wr_ready) stall_cycles++;
    stalls_by_cycle[tb_cycle] = stall_cycles;

    // A miss is decided here in L2 of its load, so a flush in the next two
    // cycles kills the load in L3 or L4, and the LSU does not count the miss
    if (d.flush_valid) begin
      last_flush_cycle = tb_cycle;
      foreach (far_misses[cycle]) misses_near_flush += far_misses[cycle];
      far_misses.delete();
    end
    if (far_misses.exists(tb_cycle - 2)) far_misses.delete(tb_cycle - 2);
    check_online(s);

    // Fill transfer
    if (fill_valid && s.l1d_fill_ready) begin
      owed.delete(fill_cur.id);
      if (env.disp.lq_allocs[fill_cur.id] - miss_allocs[fill_cur.id] >= 2) stale_fills++;
      present[fill_cur.pa[PA_W-1:LINE_OFS_W]] = 1'b1;
      mshr_busy--;
      free_pulse = 1'b1;
      fill_valid = 1'b0;
      fills_sent++;
    end

    // Load tag and request stages
    for (int p = 0; p < LD_PIPES; p++) begin
      if (s.l1d_ld_tag_valid[p]) load_tag(p, s.l1d_ld_tag[p]);
      req_valid[p] = s.l1d_ld_req_valid[p];
      req[p]       = s.l1d_ld_req[p];
      req_cycle[p] = tb_cycle;
      if (req_valid[p] && owed.exists(req[p].id)) begin
        tb_error($sformatf(
                 "L1D request on pipe %0d with ID %0d while its miss data is owed", p, req[p].id));
      end
    end

    // Write accepted
    if (s.l1d_wr_valid && wr_ready) begin
      if (s.l1d_wr.mask == '0) tb_error("L1D write with an empty byte mask");
      foreach (writes[i]) begin
        if (writes[i].id == s.l1d_wr.id) begin
          tb_error($sformatf("L1D write of CSB entry %0d before its last done", s.l1d_wr.id));
        end
      end
      writes.push_back('{id: s.l1d_wr.id, line: s.l1d_wr.line, data: s.l1d_wr.data,
                       mask: s.l1d_wr.mask,
                       ready: tb_cycle + longint'(rng.range(cfg.wr_min, cfg.wr_max)),
                       accepted: tb_cycle, stalls: stall_cycles, generation: env.resets});
      count_write(s.l1d_wr.line, s.l1d_wr.mask);
    end

    // Atomic accepted, failing an SC whose line was invalidated while it waited
    if (s.l1d_amo_valid && s.l1d_amo.kind == ATOM_SC && d.l1d_inv_valid &&
        d.l1d_inv_line == s.l1d_amo.paddr[PA_W-1:LINE_OFS_W]) begin
      sc_doomed = 1'b1;
    end
    if (s.l1d_amo_valid && amo_ready) begin
      atomic(s.l1d_amo);
      sc_doomed = 1'b0;
    end
    amo_waiting = s.l1d_amo_valid && !amo_ready;

    // Write permission prefetch
    for (int k = 0; k < ST_PIPES; k++) begin
      line_addr_t line;
      line = s.l1d_pf_line[k];
      if (!s.l1d_pf_valid[k]) continue;
      prefetches++;
      if (present.exists(line) || fetching.exists(line) || rng.chance(cfg.pf_drop_pct)) continue;
      if (mshr_busy < cfg.mshr_count) begin
        start_fetch(line);
        prefetch_fetches++;
      end
    end
  endfunction

  function void atomic(l1d_amo_req_t a);
    xdata_t      old;
    xdata_t      value;
    int unsigned size;
    atomics++;
    if (amo_busy) tb_error("L1D atomic request while another is outstanding");
    if (writes.size() != 0) begin
      tb_error($sformatf("L1D atomic request with %0d writes not done", writes.size()));
    end
    env.atomic_sent(a);
    size         = tb_bytes(a.size);
    old          = mem.read_dword(a.paddr);
    amo_rsp      = '0;
    amo_rsp.data = old;
    case (a.kind)
      ATOM_LR: ;
      ATOM_SC: begin
        amo_rsp.sc_fail = sc_doomed || rng.chance(cfg.sc_fail_pct);
        if (!amo_rsp.sc_fail) mem.write_value(a.paddr, a.data, size);
      end
      default: begin
        value = env.ref_model.amo_result(a.amo, mem.read_value(a.paddr, size), a.data, a.size);
        mem.write_value(a.paddr, value, size);
      end
    endcase
    amo_busy = 1'b1;
    amo_due  = tb_cycle + longint'(rng.range(cfg.amo_min, cfg.amo_max));
  endfunction

  // Writes accepted before the last reset carry stores the reference model
  // no longer tracks, so only their effect on memory is kept
  function void perform(write_t w, longint cycle);
    if (w.generation == env.resets) check_order(w);
    for (int b = 0; b < LINE_BYTES; b++) begin
      paddr_t pa;
      if (!w.mask[b]) continue;
      pa = {w.line, 6'(b)};
      undo.push_back('{cycle: cycle, pa: pa, old: mem.read_byte(pa)});
      mem.write_byte(pa, w.data[8*b+:8]);
    end
  endfunction

  // ===========================================================================
  // Write order
  // ===========================================================================

  function void count_write(line_addr_t line, byte_mask_t mask);
    if (!line_writes.exists(line)) begin
      line_writes[line] = 0;
      line_mask[line]   = '0;
    end
    line_writes[line]++;
    line_mask[line] = line_mask[line] | mask;
  endfunction

  function int unsigned unwritten_count(line_addr_t line);
    return env.ref_model.unwritten.exists(line) ? env.ref_model.unwritten[line].size() : 0;
  endfunction

  // A write passes when a store of another line committed before its first
  // store is still unwritten. Its visibility delay runs from the commit of
  // that first store to the acceptance of the write, less the stall cycles.
  function void check_order(write_t w);
    int unsigned queued;
    int unsigned left;
    longint      first_seq;
    longint      first_cycle;
    longint      delay;
    longint      other;
    line_addr_t  other_line;
    queued      = unwritten_count(w.line);
    first_seq   = -1;
    first_cycle = w.accepted;
    if (queued > 0) begin
      first_seq   = env.ref_model.unwritten[w.line][0].seq;
      first_cycle = env.ref_model.unwritten[w.line][0].cycle;
    end
    other = env.ref_model.oldest_unwritten(w.line, other_line);
    env.ref_model.check_write(w.line, w.mask, w.data, mem, w.accepted);
    left = unwritten_count(w.line);
    if (left == queued) return;
    delay = w.accepted - first_cycle;
    if (stalls_by_cycle.exists(first_cycle)) delay -= w.stalls - stalls_by_cycle[first_cycle];
    if (delay > worst_visibility) begin
      worst_visibility = delay;
      slowest_line     = w.line;
    end
    if (other >= 0 && other < first_seq) begin
      passes++;
      if (!passed.exists(other_line)) passed[other_line] = 0;
      passed[other_line]++;
    end
  endfunction

  // Writes a line received, over the lines whose stores covered every byte
  function string writes_per_line(output int unsigned worst);
    int unsigned lines;
    int unsigned total;
    lines = 0;
    total = 0;
    worst = 0;
    foreach (line_writes[line]) begin
      if (line_mask[line] != '1) continue;
      lines++;
      total += line_writes[line];
      if (line_writes[line] > worst) worst = line_writes[line];
    end
    return $sformatf(
        "writes-per-line: %.3f writes per full line over %0d lines, at most %0d (%s)",
        (lines == 0) ? 0.0 : real'(total) / real'(lines),
        lines,
        worst,
        (cfg.mem_model == MM_RVTSO) ? "RVTSO" : "RVWMO"
    );
  endfunction

  // RVTSO contract: only the head write is performed, and it waits for its line
  function int pick_in_order();
    if (writes.size() == 0) return -1;
    if (!present.exists(writes[0].line)) begin
      if (!fetching.exists(writes[0].line) && mshr_busy < cfg.mshr_count) begin
        start_fetch(writes[0].line);
        write_misses++;
      end
      return -1;
    end
    return (writes[0].ready <= tb_cycle + 1) ? 0 : -1;
  endfunction

  // RVWMO contract: the oldest write of any line can be performed, and a
  // write miss is held while the writes of other lines go ahead
  function int pick_any_order();
    int unsigned candidates[          $];
    bit          seen      [line_addr_t];
    foreach (writes[i]) begin
      line_addr_t line;
      line = writes[i].line;
      if (seen.exists(line)) continue;
      seen[line] = 1'b1;
      if (!present.exists(line)) begin
        if (!fetching.exists(line) && mshr_busy < cfg.mshr_count) begin
          start_fetch(line);
          write_misses++;
        end
      end else if (writes[i].ready <= tb_cycle + 1) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (candidates.size() > 1 && rng.chance(cfg.wr_shuffle_pct)) begin
      return int'(candidates[rng.range(0, candidates.size()-1)]);
    end
    return int'(candidates[0]);
  endfunction

  // ===========================================================================
  // Next cycle
  // ===========================================================================

  function void decide();
    line_addr_t fetched[$];
    int         pick;

    // MSHRs given back by the test
    if (mshr_release) begin
      mshr_busy -= mshrs_held;
      mshrs_held   = 0;
      mshr_release = 1'b0;
      free_pulse   = 1'b1;
    end

    // Line fetches
    foreach (fetching[line]) if (fetching[line] <= tb_cycle) fetched.push_back(line);
    foreach (fetched[i]) begin
      present[fetched[i]] = 1'b1;
      fetching.delete(fetched[i]);
      mshr_busy--;
      free_pulse = 1'b1;
    end

    // One write performed, in the cycle of its done response
    done_valid = 1'b0;
    pick       = cfg.wr_any_order ? pick_any_order() : pick_in_order();
    if (pick >= 0) begin
      write_t w;
      w = writes[pick];
      for (int i = 0; i < pick; i++) begin
        if (writes[i].line == w.line) begin
          tb_error($sformatf("L1D model: done of line %h ahead of an older write", w.line));
        end
      end
      if (pick > 0) late_dones++;
      writes.delete(pick);
      done_valid        = 1'b1;
      done_id           = w.id;
      done_line         = w.line;
      last_done[w.line] = tb_cycle + 1;
      perform(w, tb_cycle + 1);
      writes_done++;
    end
    while (undo.size() > 0 && undo[0].cycle < tb_cycle - 8) void'(undo.pop_front());
    if (cfg.wr_any_order) begin
      wr_ready = writes.size() < cfg.wr_hold_depth && !rng.chance(cfg.wr_stall_pct);
    end else begin
      wr_ready = writes.size() < cfg.wr_queue_depth && !rng.chance(cfg.wr_stall_pct) &&
          !(writes.size() > 0 && !present.exists(writes[0].line));
    end

    // Miss data, held until taken
    if (!fill_valid && !rng.chance(cfg.fill_idle_pct)) begin
      int ready_fills[$];
      foreach (fills[i]) if (fills[i].ready <= tb_cycle + 1) ready_fills.push_back(i);
      if (ready_fills.size() > 0) begin
        int pick;
        pick       = ready_fills[rng.range(0, ready_fills.size()-1)];
        fill_cur   = fills[pick];
        fill_data  = mem.read_dword(fill_cur.pa);
        fill_valid = 1'b1;
        fills.delete(pick);
      end
    end

    // Atomic response
    amo_rsp_valid = 1'b0;
    if (amo_busy && amo_due <= tb_cycle + 1) begin
      amo_rsp_valid = 1'b1;
      amo_busy      = 1'b0;
    end
    amo_ready = !rng.chance(cfg.amo_stall_pct);

    // Invalidation or eviction, never of a line with a write not yet done
    inv_valid = 1'b0;
    if (inv_requests.size() > 0) begin
      inv_valid = 1'b1;
      inv_line  = inv_requests.pop_front();
    end else if (hot_lines.size() > 0 && rng.chance_permille(cfg.inv_permille)) begin
      inv_line  = hot_lines[rng.range(0, hot_lines.size()-1)];
      inv_valid = present.exists(inv_line);
    end
    if (inv_valid) begin
      foreach (writes[i]) if (writes[i].line == inv_line) inv_valid = 1'b0;
      if (done_valid && done_line == inv_line) inv_valid = 1'b0;
    end
    if (inv_valid) begin
      foreach (writes[i]) begin
        if (writes[i].line == inv_line) tb_error("L1D model: invalidation of a line with a write");
      end
      if (last_done.exists(inv_line) && last_done[inv_line] >= tb_cycle + 1) begin
        tb_error("L1D model: invalidation in the cycle of a done response of its line");
      end
      present.delete(inv_line);
      invalidations++;
    end

    // An idle channel carries the last loaded line, so a search that ignores the valid is seen
    if (!inv_valid) begin
      inv_line = last_load_line;
    end

    idle = fills.size() == 0 && !fill_valid && owed.size() == 0 && writes.size() == 0 && !amo_busy;
  endfunction

  function void drive(inout tb_drive_t d);
    for (int p = 0; p < LD_PIPES; p++) begin
      d.l1d_ld_rsp_valid[p] = rsp_valid[p];
      d.l1d_ld_rsp[p]       = rsp_valid[p] ? rsp[p] : '0;
    end
    d.l1d_mshr_free     = free_pulse;
    d.l1d_idle          = idle;
    d.l1d_fill_valid    = fill_valid;
    d.l1d_fill.id       = fill_valid ? fill_cur.id : '0;
    d.l1d_fill.data     = fill_valid ? fill_data : '0;
    d.l1d_wr_ready      = wr_ready;
    d.l1d_wr_done_valid = done_valid;
    d.l1d_wr_done_id    = done_valid ? done_id : '0;
    d.l1d_amo_ready     = amo_ready;
    d.l1d_amo_rsp_valid = amo_rsp_valid;
    d.l1d_amo_rsp       = amo_rsp_valid ? amo_rsp : '0;
    d.l1d_inv_valid     = inv_valid;
    d.l1d_inv_line      = inv_line;
  endfunction

endclass
