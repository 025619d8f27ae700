// =============================================================================
// litmus_bench.svh : litmus iterations, outcome counts and verdict
// =============================================================================

// Timed shapes, in cycles
localparam int unsigned DrainReaderLow  = 12;
localparam int unsigned DrainReaderHigh = 28;
localparam int unsigned DrainSkew       = 24;
localparam int unsigned MissFillLow     = 20;
localparam int unsigned MissFillHigh    = 28;
localparam int unsigned MissInjectLow   = 4;
localparam int unsigned MissInjectHigh  = 30;

class litmus_bench;

  typedef enum int {
    PHASE_SETUP,
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_DONE
  } phase_e;

  mem_model_e   build;
  string        build_name;
  string        test;
  int unsigned  seed;
  int unsigned  iterations;
  int unsigned  hang_cycles;
  bit           trace_on;

  tb_random     rng;
  litmus_memory memory;
  litmus_hart   harts        [LITMUS_HARTS];
  litmus_shape  shape;
  litmus_model  model;

  phase_e       phase;
  int unsigned  iteration;
  longint       iteration_start;
  int unsigned  quiet_cycles;
  int unsigned  next_page;
  paddr_t       locs         [LITMUS_LOCS];
  int unsigned  loc_bytes    [LITMUS_LOCS];
  int unsigned  seen         [string];
  string        forbidden    [$];
  string        failure;
  bit           online;
  int unsigned  sc_successes;

  function new(mem_model_e build);
    this.build = build;
    build_name = (build == MM_RVTSO) ? "RVTSO" : "RVWMO";
    if (!$value$plusargs("TEST=%s", test)) test = "mp";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("ITERS=%d", iterations)) iterations = 175;
    hang_cycles = 4000;
    trace_on    = $test$plusargs("TRACE");
    rng         = new(seed, 0);
    memory      = new(rng);
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      tb_random stream;
      stream   = new(seed, 1 + h);
      harts[h] = new(h, stream, build);
    end
    phase     = PHASE_SETUP;
    iteration = 0;
    next_page = 0;
    failure   = "";
    online    = 1'b0;
    sc_successes = 0;
  endfunction

  // ===========================================================================
  // Test names
  // ===========================================================================

  // A test is named shape or shape_variant, for example mp or sb_fence
  function bit parse(output string name, output string variant);
    int cut;
    cut = -1;
    for (int i = 0; i < test.len(); i++) if (test[i] == "_") cut = i;
    name    = (cut < 0) ? test : test.substr(0, cut - 1);
    variant = (cut < 0) ? "plain" : test.substr(cut + 1, test.len() - 1);
    name    = name.toupper();
    if (name == "2P2W") name = "2+2W";
    return known_shape(name, variant);
  endfunction

  function bit known_shape(string name, string variant);
    string names   [$];
    string variants[$];
    litmus_catalog(names, variants);
    foreach (names[i]) if (names[i] == name && variants[i] == variant) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Known tables
  // ===========================================================================

  // Published results for the relaxed outcome of each shape, used only to
  // check the enumeration: 1 where the build allows it
  function bit published(string name, string variant);
    if (variant inside {"byte", "word", "cross", "fault", "drain", "miss"}) variant = "plain";
    if (variant != "plain") return (name == "SB" && variant == "tso");
    if (name == "SB") return 1;
    return build == MM_RVWMO;
  endfunction

  function bit check_model(litmus_shape s, litmus_model m);
    string relaxed[$];
    bit    ok;
    ok = 1'b1;
    if (s.relaxed_key != "") relaxed.push_back(s.relaxed_key);
    foreach (s.relaxed_more[i]) relaxed.push_back(s.relaxed_more[i]);
    foreach (relaxed[i]) begin
      if (!check_key(s, m, relaxed[i], published(s.name, s.variant), "the published table")) ok = 1'b0;
    end

    // Coherence and LR/SC results worked out by hand, the same in both builds
    foreach (s.must_allow[i]) if (!check_key(s, m, s.must_allow[i], 1, "the hand result")) ok = 1'b0;
    foreach (s.must_forbid[i]) if (!check_key(s, m, s.must_forbid[i], 0, "the hand result")) ok = 1'b0;
    if (m.count_broken) begin
      $display("ERROR model: %s %s allows a final count other than the number of successful SCs",
               s.title(), build_name);
      ok = 1'b0;
    end
    return ok;
  endfunction

  function bit check_key(litmus_shape s, litmus_model m, string key, bit want, string source);
    bit got;
    got = m.allowed.exists(key);
    if (want != got) begin
      string model_word;
      string table_word;
      model_word = got ? "allowed" : "forbidden";
      table_word = want ? "allows" : "forbids";
      $display("ERROR model: %s %s gives the outcome {%s} %s, %s %s it", s.title(), build_name,
               key, model_word, source, table_word);
      return 0;
    end
    return 1;
  endfunction

  // Every shape and variant, for the model test
  function bit model_tables();
    string names   [$];
    string variants[$];
    bit    ok;
    ok = 1'b1;
    litmus_catalog(names, variants);
    foreach (names[n]) begin
      litmus_shape s;
      litmus_model m;
      string       list;
      string       verdict;
      s = litmus_build(names[n], variants[n]);
      m = new(build);
      m.enumerate(s);
      if (!check_model(s, m)) ok = 1'b0;
      list    = "";
      verdict = (s.relaxed_key == "") ? "none" :
          m.allowed.exists(s.relaxed_key) ? "allowed" : "forbidden";
      if (m.allowed.size() <= 16) begin
        foreach (m.allowed[k]) list = {list, (list == "") ? "" : " | ", k};
      end else begin
        list = "too many to list";
      end
      $display("model %s %s: %0d orders, %0d outcomes, relaxed %s: {%s}", s.title(), build_name,
               m.orders_checked, m.allowed.size(), verdict, list);
    end
    return ok;
  endfunction

  // ===========================================================================
  // Timed shapes
  // ===========================================================================

  // The drain and miss shapes aim at their relaxed outcome, so their harts
  // and L1D run without random stalls and their lines are placed by hand
  function bit timed();
    return shape.variant inside {"drain", "miss"};
  endfunction

  // Cycles from the first cycle of an iteration to a hart's first dispatch.
  // In MP the reader's loads must fall between the write of y's full line
  // and the write of x's held-back entry.
  function int unsigned start_delay(int h);
    if (!timed()) return rng.range(0, 12);
    if (shape.variant == "miss") return rng.range(0, 2);
    if (shape.name == "MP") return (h == 0) ? 0 : rng.range(DrainReaderLow, DrainReaderHigh);
    return rng.range(0, DrainSkew);
  endfunction

  // In IRIW each reader holds the line of its second load and misses on its
  // first, whose miss data comes after both injected writes
  function void place_timed(line_addr_t lines[$]);
    memory.steady();
    if (shape.variant == "miss") begin
      memory.fill_min = MissFillLow;
      memory.fill_max = MissFillHigh;
    end
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      foreach (lines[l]) begin
        bit held;
        if (shape.variant == "miss") held = l != h;
        else if (shape.name == "MP" && h == 1) held = 1'b1;
        else held = rng.chance(50);
        memory.cache(h, lines[l], held);
      end
    end
  endfunction

  // ===========================================================================
  // Iterations
  // ===========================================================================

  // Fresh locations, x and y on one line or on two, z on a page of its own
  function void setup_iteration();
    line_addr_t  lines[$];
    paddr_t      page;
    paddr_t      fault_page;
    paddr_t      used[$];
    int unsigned sizes[$];
    litmus_op_t  listing[$];
    vaddr_t      vas[$];
    longint      first;
    bit          sized;

    litmus_clear();
    memory.draw_timing();
    page = paddr_t'(64'h0010_0000 + 64'(next_page) * 64'h1000);
    next_page++;
    sized = shape.variant inside {"byte", "word"};

    // A crossing x keeps clear of y's slots on a shared line
    if (!timed() && rng.chance(25)) begin
      locs[0] = page + paddr_t'(8 * rng.range(0, (shape.variant == "cross") ? 2 : 3));
      locs[1] = page + paddr_t'(32 + 8 * rng.range(0, 3));
    end else begin
      locs[0] = page + paddr_t'(64 * rng.range(0, 7));
      locs[1] = page + paddr_t'(512 + 64 * rng.range(0, 7));
    end
    if (sized && rng.chance(25)) locs[1] = locs[0];
    lines.push_back(locs[0][PA_W-1:LINE_OFS_W]);
    if (locs[1][PA_W-1:LINE_OFS_W] != lines[0]) lines.push_back(locs[1][PA_W-1:LINE_OFS_W]);
    if (shape.loc_count > 2) begin
      fault_page = paddr_t'(64'h0010_0000 + 64'(next_page) * 64'h1000);
      next_page++;
      locs[2] = fault_page + paddr_t'(8 * rng.range(0, 7));
      lines.push_back(locs[2][PA_W-1:LINE_OFS_W]);
    end
    for (int l = 0; l < int'(shape.loc_count); l++) begin
      locs[l]      = locs[l] + paddr_t'(shape.locs[l].offset);
      loc_bytes[l] = tb_bytes(shape.locs[l].size);
      used.push_back(locs[l]);
      sizes.push_back(loc_bytes[l]);
    end
    memory.set_lines(lines, used, sizes);
    if (timed()) place_timed(lines);

    first = tb_cycle + 2;
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      bit faults;
      listing.delete();
      vas.delete();
      faults = 1'b0;
      foreach (shape.threads[h][i]) begin
        litmus_op_t o;
        o      = shape.threads[h][i];
        o.size = shape.locs[o.loc].size;
        if (o.fault) faults = 1'b1;
        listing.push_back(o);
        vas.push_back(vaddr_t'(locs[o.loc]) + vaddr_t'(o.delta));
      end
      harts[h].map_page(0, page, 1'b1);
      if (shape.loc_count > 2) harts[h].map_page(1, fault_page, !faults);
      set_guards(h);
      harts[h].draw_timing();
      if (timed()) harts[h].steady();
      harts[h].load_program(listing, vas, first + longint'(start_delay(h)));
    end
    for (int t = LITMUS_HARTS; t < LITMUS_THREADS; t++) begin
      foreach (shape.threads[t][i]) begin
        int unsigned delay;
        delay = timed() ? rng.range(MissInjectLow, MissInjectHigh) : rng.range(0, 40);
        memory.inject(first + longint'(delay), locs[shape.threads[t][i].loc],
                      xdata_t'(shape.threads[t][i].value), t);
      end
    end
    iteration_start = tb_cycle;
    quiet_cycles    = 0;
    litmus_note($sformatf("iteration %0d: x at %h, y at %h", iteration, locs[0], locs[1]));
  endfunction

  // Bytes of a location that the hart has no plain store to must never be
  // in one of its line writes
  function void set_guards(int h);
    memory.guards[h].delete();
    for (int l = 0; l < int'(shape.loc_count); l++) begin
      bit stores;
      stores = 1'b0;
      foreach (shape.threads[h][i]) begin
        if (shape.threads[h][i].kind == LK_STORE && !shape.threads[h][i].fault &&
            shape.threads[h][i].loc == l)
          stores = 1'b1;
      end
      if (!stores) memory.guards[h].push_back('{pa: locs[l], bytes: loc_bytes[l]});
    end
  endfunction

  function string outcome();
    longint values [];
    longint final_memory [LITMUS_LOCS];
    values = new[shape.regs];
    foreach (values[r]) begin
      values[r] = 0;
      for (int h = 0; h < LITMUS_HARTS; h++) begin
        if (harts[h].results.exists(r)) values[r] = harts[h].results[r];
      end
    end
    foreach (locs[l]) begin
      final_memory[l] = 0;
      if (l < int'(shape.loc_count)) final_memory[l] = longint'(memory.mem.read_value(locs[l], loc_bytes[l]));
    end
    return litmus_key(values, final_memory, shape.loc_count);
  endfunction

  // The counter must equal the number of SCs that reported success
  function void check_count();
    int unsigned successes;
    longint      counter;
    successes = 0;
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      foreach (shape.threads[h][i]) begin
        int r;
        r = shape.threads[h][i].reg_idx;
        if (shape.threads[h][i].kind == LK_SC && harts[h].results.exists(r) && harts[h].results[r] == 0)
          successes++;
      end
    end
    sc_successes += successes;
    counter = longint'(memory.mem.read_value(locs[0], loc_bytes[0]));
    if (counter != longint'(successes) && failure == "") begin
      $display("ERROR iteration %0d (seed %0d): counter %0d after %0d successful SCs", iteration,
               seed, counter, successes);
      litmus_dump();
      failure = $sformatf("counter %0d after %0d successful SCs in iteration %0d", counter,
                          successes, iteration);
    end
  endfunction

  function void finish_iteration();
    string key;
    if (shape.counting) check_count();
    key = outcome();
    if (!seen.exists(key)) seen[key] = 0;
    seen[key]++;
    if (!model.allowed.exists(key)) begin
      forbidden.push_back(key);
      if (forbidden.size() == 1) begin
        $display("ERROR iteration %0d (seed %0d): forbidden outcome {%s}", iteration, seed, key);
        litmus_dump();
        failure = $sformatf("forbidden {%s} in iteration %0d", key, iteration);
      end
    end
  endfunction

  function bit harts_done();
    for (int h = 0; h < LITMUS_HARTS; h++) if (!harts[h].program_done()) return 0;
    return 1;
  endfunction

  // Drained once both LSUs show empty queues and a CSB with no entry in use
  function bit drained();
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      if (!harts[h].status_seen || harts[h].status[23:0] != '0) return 0;
    end
    return memory.quiet();
  endfunction

  // ===========================================================================
  // One clock cycle
  // ===========================================================================

  function void step(tb_sample_t [LITMUS_HARTS-1:0] s, tb_drive_t [LITMUS_HARTS-1:0] d,
                     output tb_drive_t [LITMUS_HARTS-1:0] next);
    bit poll;
    tb_cycle++;

    for (int h = 0; h < LITMUS_HARTS; h++) begin
      memory.observe(h, s[h], d[h]);
      harts[h].observe(s[h], d[h]);
    end

    if (memory.online[0] && memory.online[1]) online = 1'b1;
    poll = 1'b0;
    case (phase)
      PHASE_SETUP: begin
        if (online) begin
          setup_iteration();
          phase = PHASE_RUN;
        end
      end
      PHASE_RUN: begin
        if (harts_done()) begin
          phase = PHASE_DRAIN;
          for (int h = 0; h < LITMUS_HARTS; h++) harts[h].status_seen = 1'b0;
        end
      end
      PHASE_DRAIN: begin
        poll = 1'b1;
        if (drained()) begin
          quiet_cycles++;
          if (quiet_cycles >= 2) begin
            finish_iteration();
            iteration++;
            if (iteration >= iterations || forbidden.size() != 0 || tb_errors != 0 ||
                failure != "") begin
              phase = PHASE_DONE;
            end else begin
              setup_iteration();
              phase = PHASE_RUN;
            end
          end
        end else begin
          quiet_cycles = 0;
        end
      end
      default: ;
    endcase

    if (phase != PHASE_DONE && phase != PHASE_SETUP &&
        tb_cycle - iteration_start > longint'(hang_cycles)) begin
      $display("ERROR iteration %0d (seed %0d): no end after %0d cycles", iteration, seed,
               hang_cycles);
      litmus_dump();
      for (int h = 0; h < LITMUS_HARTS; h++) begin
        foreach (harts[h].q[i]) begin
          $display("  hart %0d ROB %s done %0b", h, harts[h].describe(harts[h].q[i]),
                   harts[h].q[i].completed);
        end
      end
      failure = $sformatf("hang in iteration %0d", iteration);
      phase   = PHASE_DONE;
    end

    for (int h = 0; h < LITMUS_HARTS; h++) harts[h].decide(poll);
    memory.decide();

    for (int h = 0; h < LITMUS_HARTS; h++) begin
      next[h] = '0;
      harts[h].drive(next[h]);
      memory.drive(h, next[h]);
    end
  endfunction

  function bit finished();
    return phase == PHASE_DONE;
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  // Large allowed sets are given by the outcomes seen only
  function string allowed_line();
    string list;
    string counts;
    list   = "";
    counts = "";
    if (model.allowed.size() > 16) begin
      foreach (seen[k]) list = {list, (list == "") ? "" : " | ", $sformatf("%s: %0d", k, seen[k])};
      return $sformatf("litmus %s %s: %0d of %0d allowed outcomes seen in %0d iterations {%s}",
                       shape.title(), build_name, seen.size(), model.allowed.size(), iteration,
                       list);
    end
    foreach (model.allowed[k]) begin
      list   = {list, (list == "") ? "" : " | ", k};
      counts = {counts, (counts == "") ? "" : ", ",
                $sformatf("%0d", seen.exists(k) ? seen[k] : 0)};
    end
    return $sformatf("litmus %s %s allowed {%s}: seen %s in %0d iterations", shape.title(),
                     build_name, list, counts, iteration);
  endfunction

  function void report();
    int unsigned replays;
    int unsigned flushes;
    int unsigned traps;
    int unsigned at_completion;
    replays       = 0;
    flushes       = 0;
    traps         = 0;
    at_completion = 0;
    for (int h = 0; h < LITMUS_HARTS; h++) begin
      replays       += harts[h].replays;
      flushes       += harts[h].flushes;
      traps         += harts[h].traps;
      at_completion += harts[h].retired_at_completion;
    end
    $display("%s", allowed_line());
    $display("INFO  L1D: %0d hits, %0d misses, %0d refused, %0d writes, %0d invalidations, %0d evictions, %0d atomics; %0d replay requests, %0d flushes",
             memory.hits, memory.misses, memory.refusals, memory.writes_done,
             memory.invalidations, memory.evictions, memory.atomics, replays, flushes);
    if (harts[0].retire_at_completion != 0) begin
      $display("INFO  %0d operations retired in the cycle of their completion", at_completion);
    end
    if (memory.sc_done + memory.sc_failed != 0 || traps != 0 || shape.counting) begin
      $display("INFO  %0d SCs performed and %0d failed in the L1D, %0d successes counted, %0d traps",
               memory.sc_done, memory.sc_failed, sc_successes, traps);
    end
  endfunction

endclass
