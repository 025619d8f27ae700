// =============================================================================
// litmus_model.svh : litmus shapes and allowed-outcome enumeration
// =============================================================================

// ===========================================================================
// Shapes
// ===========================================================================

// Threads 0 and 1 run on the two LSU instances. Threads 2 and 3 are writer
// agents whose stores the memory system injects.
class litmus_shape;

  string       name;
  string       variant;
  litmus_op_t  threads      [LITMUS_THREADS][$];
  litmus_loc_t locs         [LITMUS_LOCS];
  int unsigned loc_count;
  int unsigned regs;
  string       relaxed_key;
  string       relaxed_more [$];
  string       must_allow   [$];
  string       must_forbid  [$];
  bit          counting;

  function new(string name, string variant);
    this.name    = name;
    this.variant = variant;
    regs         = 0;
    loc_count    = 2;
    counting     = 1'b0;
    relaxed_key  = "";
    foreach (locs[l]) locs[l] = '{size: SIZE_D, offset: 0};
  endfunction

  function string title();
    return (variant == "plain") ? name : {name, "+", variant};
  endfunction

  static function litmus_op_t blank(litmus_kind_e kind);
    litmus_op_t o;
    o.kind    = kind;
    o.loc     = 0;
    o.size    = SIZE_D;
    o.value   = 0;
    o.aq      = 1'b0;
    o.rl      = 1'b0;
    o.pred    = '0;
    o.succ    = '0;
    o.tso     = 1'b0;
    o.reg_idx = -1;
    o.value_reg = -1;
    o.fault   = 1'b0;
    o.filler  = 1'b0;
    o.delta   = 0;
    return o;
  endfunction

  function int last_reg();
    return int'(regs) - 1;
  endfunction

  function void load(int thread, int loc, bit aq = 0, bit use_lr = 0);
    litmus_op_t o;
    o         = blank(use_lr ? LK_LR : LK_LOAD);
    o.loc     = loc;
    o.aq      = aq;
    o.reg_idx = int'(regs);
    regs++;
    threads[thread].push_back(o);
  endfunction

  function void store(int thread, int loc, longint value, bit fault = 0);
    litmus_op_t o;
    o       = blank(LK_STORE);
    o.loc   = loc;
    o.value = value;
    o.fault = fault;
    threads[thread].push_back(o);
  endfunction

  // Doubleword store beside a location, which the model leaves out because
  // no thread reads its bytes
  function void filler(int thread, int loc, int delta, longint value);
    litmus_op_t o;
    o        = blank(LK_STORE);
    o.loc    = loc;
    o.value  = value;
    o.filler = 1'b1;
    o.delta  = delta;
    threads[thread].push_back(o);
  endfunction

  // SC of a constant, or of a register plus value when value_reg is set
  function void sc(int thread, int loc, longint value, int value_reg = -1);
    litmus_op_t o;
    o           = blank(LK_SC);
    o.loc       = loc;
    o.value     = value;
    o.value_reg = value_reg;
    o.reg_idx   = int'(regs);
    regs++;
    threads[thread].push_back(o);
  endfunction

  // AMOSWAP, whose old value lands in a register
  function void swap(int thread, int loc, longint value, bit aq, bit rl);
    litmus_op_t o;
    o         = blank(LK_AMO);
    o.loc     = loc;
    o.value   = value;
    o.aq      = aq;
    o.rl      = rl;
    o.reg_idx = int'(regs);
    regs++;
    threads[thread].push_back(o);
  endfunction

  function void fence(int thread, logic [3:0] pred, logic [3:0] succ, bit tso = 0);
    litmus_op_t o;
    o      = blank(LK_FENCE);
    o.pred = pred;
    o.succ = succ;
    o.tso  = tso;
    threads[thread].push_back(o);
  endfunction

  function int unsigned hart_ops(int thread);
    return threads[thread].size();
  endfunction

endclass

// Fence sets, bits I, O, R, W from bit 3 to bit 0
localparam logic [3:0] FenceR  = 4'b0010;
localparam logic [3:0] FenceW  = 4'b0001;
localparam logic [3:0] FenceRW = 4'b0011;

// Build one of the five shapes in one variant (plain, fence, tso, aqrl)
function automatic litmus_shape litmus_build_ordering(string name, string variant);
  litmus_shape s;
  bit          fence_on;
  bit          tso_on;
  bit          aqrl_on;
  s        = new(name, variant);
  fence_on = variant == "fence";
  tso_on   = variant == "tso";
  aqrl_on  = variant == "aqrl";

  case (name)
    "MP": begin
      s.store(0, 0, 1);
      if (fence_on) s.fence(0, FenceW, FenceW);
      if (tso_on) s.fence(0, FenceRW, FenceRW, 1);
      if (aqrl_on) s.swap(0, 1, 1, 0, 1);
      else s.store(0, 1, 1);
      s.load(1, 1, aqrl_on, aqrl_on);
      if (fence_on) s.fence(1, FenceR, FenceR);
      if (tso_on) s.fence(1, FenceRW, FenceRW, 1);
      s.load(1, 0);
      s.relaxed_key = aqrl_on ? "r0=0 r1=1 r2=0 x=1 y=1" : "r0=1 r1=0 x=1 y=1";
    end
    "SB": begin
      for (int t = 0; t < 2; t++) begin
        if (aqrl_on) s.swap(t, t, 1, 1, 1);
        else s.store(t, t, 1);
        if (fence_on) s.fence(t, FenceRW, FenceRW);
        if (tso_on) s.fence(t, FenceRW, FenceRW, 1);
        s.load(t, 1 - t);
      end
      s.relaxed_key = aqrl_on ? "r0=0 r1=0 r2=0 r3=0 x=1 y=1" : "r0=0 r1=0 x=1 y=1";
    end
    "LB": begin
      for (int t = 0; t < 2; t++) begin
        s.load(t, t);
        if (fence_on) s.fence(t, FenceR, FenceW);
        if (tso_on) s.fence(t, FenceRW, FenceRW, 1);
        if (aqrl_on) s.swap(t, 1 - t, 1, 0, 1);
        else s.store(t, 1 - t, 1);
      end
      s.relaxed_key = aqrl_on ? "r0=1 r1=0 r2=1 r3=0 x=1 y=1" : "r0=1 r1=1 x=1 y=1";
    end
    "IRIW": begin
      // Both LSUs read, and the two writers are agents of the memory model
      // whose stores invalidate the line in both harts
      for (int t = 0; t < 2; t++) begin
        s.load(t, t, aqrl_on, aqrl_on);
        if (fence_on) s.fence(t, FenceR, FenceR);
        if (tso_on) s.fence(t, FenceRW, FenceRW, 1);
        s.load(t, 1 - t);
      end
      s.store(2, 0, 1);
      s.store(3, 1, 1);
      s.relaxed_key = "r0=1 r1=0 r2=1 r3=0 x=1 y=1";
    end
    default: begin
      // 2+2W: the final values of x and y are the outcome
      for (int t = 0; t < 2; t++) begin
        s.store(t, t, 1);
        if (fence_on) s.fence(t, FenceW, FenceW);
        if (tso_on) s.fence(t, FenceRW, FenceRW, 1);
        if (aqrl_on) s.swap(t, 1 - t, 2, 0, 1);
        else s.store(t, 1 - t, 2);
      end
      s.relaxed_key = aqrl_on ? "r0=0 r1=0 x=1 y=1" : "x=1 y=1";
    end
  endcase
  return s;
endfunction

// Stores to the first line after the full line in the drain writer. With
// 40 the held-back entry is written about 23 cycles after the full line,
// which leaves room for the MP reader's first load to miss and its fenced
// second load to be sent, about 14 cycles in all.
localparam int DrainTail = 40;

// Drain writer: a store to the first location, then eight doubleword stores
// that fill the second location's line, ending with the store to that
// location. Stores to the first line's second doubleword go between and
// after them, so that the first line's CSB entry keeps taking stores and is
// still held back when the full line's entry becomes ready. That doubleword
// is also a filler of the other hart's full line in 2+2W.
function automatic void litmus_drain_writer(litmus_shape s, int thread, int first,
                                            longint first_value, longint second_value);
  int second;
  second = 1 - first;
  s.store(thread, first, first_value);
  for (int k = 1; k < LINE_BYTES / 8; k++) begin
    s.filler(thread, second, 8 * k, 64'h100 + 64'(k));
    s.filler(thread, first, 8, 64'h200 + 64'(k));
  end
  s.store(thread, second, second_value);
  for (int k = 0; k < DrainTail; k++) s.filler(thread, first, 8, 64'h300 + 64'(k));
endfunction

// Shapes that aim at one relaxed outcome through the timing of the bench
function automatic litmus_shape litmus_build_timed(string name, string variant);
  litmus_shape s;
  s = new(name, variant);
  case (name)
    "MP": begin
      litmus_drain_writer(s, 0, 0, 1, 1);
      s.load(1, 1);
      s.fence(1, FenceR, FenceR);
      s.load(1, 0);
      s.relaxed_key = "r0=1 r1=0 x=1 y=1";
    end
    "2+2W": begin
      litmus_drain_writer(s, 0, 0, 1, 2);
      litmus_drain_writer(s, 1, 1, 1, 2);
      s.relaxed_key = "x=1 y=1";
    end
    default: begin
      // IRIW with plain loads, timed so that each reader's first load misses
      s = litmus_build_ordering(name, "plain");
      s.variant = variant;
    end
  endcase
  return s;
endfunction

// Every shape and variant that has a test
function automatic void litmus_catalog(output string names[$], output string variants[$]);
  string orderings[5] = '{"MP", "SB", "LB", "IRIW", "2+2W"};
  string kinds    [4] = '{"plain", "fence", "tso", "aqrl"};
  names.delete();
  variants.delete();
  foreach (orderings[n]) begin
    foreach (kinds[v]) begin
      names.push_back(orderings[n]);
      variants.push_back(kinds[v]);
    end
  end
  for (int n = 0; n < 2; n++) begin
    names.push_back(orderings[n]);
    variants.push_back("byte");
    names.push_back(orderings[n]);
    variants.push_back("word");
    names.push_back(orderings[n]);
    variants.push_back("cross");
  end
  names.push_back("MP");
  variants.push_back("fault");
  names.push_back("MP");
  variants.push_back("drain");
  names.push_back("2+2W");
  variants.push_back("drain");
  names.push_back("IRIW");
  variants.push_back("miss");
  names.push_back("CORR");
  variants.push_back("plain");
  names.push_back("CORW");
  variants.push_back("plain");
  names.push_back("COWR");
  variants.push_back("plain");
  names.push_back("COWW");
  variants.push_back("plain");
  names.push_back("LRSC");
  variants.push_back("increment");
  names.push_back("LRSC");
  variants.push_back("store");
endfunction

// Crossing word at offset 6, whose low half (bytes 6 and 7) holds 1 and whose
// high half (bytes 8 and 9) holds 2
localparam longint CrossValue = 64'h0002_0001;

// Attempts per hart in the LR/SC increment shape
localparam int LrscAttempts = 3;

function automatic litmus_shape litmus_build(string name, string variant);
  litmus_shape s;
  mem_size_e   size;
  int          x_offset;
  int          y_offset;
  longint      value;

  if (variant inside {"plain", "fence", "tso", "aqrl"} &&
      name inside {"MP", "SB", "LB", "IRIW", "2+2W"}) begin
    return litmus_build_ordering(name, variant);
  end
  if (variant inside {"drain", "miss"}) return litmus_build_timed(name, variant);
  s = new(name, variant);

  case (name)
    "MP", "SB": begin
      // Byte and word locations sit inside their slot, a crossing word
      // straddles the slot's doubleword boundary
      case (variant)
        "byte": begin
          size     = SIZE_B;
          x_offset = 3;
          y_offset = 5;
          value    = 1;
        end
        "word": begin
          size     = SIZE_W;
          x_offset = 0;
          y_offset = 4;
          value    = 1;
        end
        "cross": begin
          size     = SIZE_W;
          x_offset = 6;
          y_offset = 6;
          value    = CrossValue;
        end
        default: begin
          size     = SIZE_D;
          x_offset = 0;
          y_offset = 0;
          value    = 1;
        end
      endcase

      // Byte and word x and y may share a slot, so their bytes never overlap
      s.locs[0] = '{size: size, offset: x_offset};
      if (name == "SB" || variant != "cross") s.locs[1] = '{size: size, offset: y_offset};
      if (name == "MP") begin
        s.store(0, 0, value);
        if (variant == "fault") begin
          // The store to z faults on hart 0, whose page is read-only
          s.loc_count = 3;
          s.store(0, 2, 1, 1);
        end
        s.store(0, 1, 1);
        s.load(1, 1);
        if (variant == "fault") s.load(1, 2);
        s.load(1, 0);
        s.relaxed_key = (variant == "fault") ? "r0=1 r1=0 r2=0 x=1 y=1 z=0" :
            $sformatf("r0=1 r1=0 x=%0h y=1", value);
        if (variant == "cross") begin
          s.relaxed_more.push_back("r0=1 r1=1 x=20001 y=1");
          s.relaxed_more.push_back("r0=1 r1=20000 x=20001 y=1");
        end
      end else begin
        for (int t = 0; t < 2; t++) begin
          s.store(t, t, value);
          s.load(t, 1 - t);
        end
        s.relaxed_key = $sformatf("r0=0 r1=0 x=%0h y=%0h", value, value);
      end
    end
    "CORR": begin
      s.store(0, 0, 1);
      s.load(1, 0);
      s.load(1, 0);
      s.must_forbid.push_back("r0=1 r1=0 x=1 y=0");
      s.must_allow.push_back("r0=0 r1=1 x=1 y=0");
      s.must_allow.push_back("r0=1 r1=1 x=1 y=0");
    end
    "CORW": begin
      s.load(0, 0);
      s.store(0, 0, 1);
      s.store(1, 0, 2);
      s.must_forbid.push_back("r0=2 x=2 y=0");
      s.must_forbid.push_back("r0=1 x=1 y=0");
      s.must_allow.push_back("r0=2 x=1 y=0");
      s.must_allow.push_back("r0=0 x=2 y=0");
    end
    "COWR": begin
      s.store(0, 0, 1);
      s.load(0, 0);
      s.store(1, 0, 2);
      s.must_forbid.push_back("r0=2 x=1 y=0");
      s.must_forbid.push_back("r0=0 x=2 y=0");
      s.must_allow.push_back("r0=1 x=2 y=0");
      s.must_allow.push_back("r0=2 x=2 y=0");
    end
    "COWW": begin
      s.store(0, 0, 1);
      s.store(0, 0, 2);
      s.load(1, 0);
      s.load(1, 0);
      s.must_forbid.push_back("r0=2 r1=1 x=2 y=0");
      s.must_forbid.push_back("r0=0 r1=0 x=1 y=0");
      s.must_allow.push_back("r0=1 r1=2 x=2 y=0");
    end
    default: begin
      if (variant == "store") begin
        // The store of hart 1 may land between the LR and the SC
        s.load(0, 0, 0, 1);
        s.sc(0, 0, 1);
        s.store(1, 0, 2);
        s.must_forbid.push_back("r0=0 r1=0 x=1 y=0");
        s.must_allow.push_back("r0=0 r1=0 x=2 y=0");
        s.must_allow.push_back("r0=0 r1=1 x=2 y=0");
        s.must_allow.push_back("r0=2 r1=0 x=1 y=0");
      end else begin
        // Each SC writes the value of its LR plus one
        s.counting = 1'b1;
        for (int t = 0; t < 2; t++) begin
          for (int i = 0; i < LrscAttempts; i++) begin
            s.load(t, 0, 0, 1);
            s.sc(t, 0, 1, s.last_reg());
          end
        end
        s.must_allow.push_back({"r0=0 r1=0 r2=1 r3=0 r4=2 r5=0 r6=3 r7=0 r8=4 r9=0 r10=5 r11=0",
                                " x=6 y=0"});
        s.must_forbid.push_back({"r0=0 r1=0 r2=1 r3=0 r4=2 r5=0 r6=0 r7=0 r8=1 r9=0 r10=2 r11=0",
                                 " x=3 y=0"});
      end
    end
  endcase
  return s;
endfunction

// ===========================================================================
// Axiomatic enumeration
// ===========================================================================

// Every total memory order that respects preserved program order gives one
// outcome through the load value axiom. AMOs are single events, so their
// atomicity holds by construction. RVTSO is RVWMO with the Ztso rules: every
// load acquire-RCpc, every store release-RCpc, every AMO aq.rl.
//
// Each SC is enumerated both as a success, an event that writes, and as a
// failure, which is no memory operation at all. A faulting access is left
// out. An access that crosses a doubleword is split into the two parts that
// the LSU performs, and the parts of one access are not ordered with each
// other. RVWMO allows a finer split, so a tear inside one part would be
// flagged here although the architecture allows it.
class litmus_model;

  typedef struct {
    int         thread;
    int         po;
    litmus_op_t op;
    int         cell_idx;
    int         shift;
    int         width;
  } event_t;

  mem_model_e  build;
  litmus_shape shape;
  event_t      events   [$];
  bit          ordered  [$][$];
  int          order    [$];
  bit          placed   [$];
  bit          allowed  [string];
  int unsigned orders_checked;
  int unsigned regs;
  longint      sc_values[int];
  int unsigned successes;
  bit          count_broken;

  function new(mem_model_e build);
    this.build = build;
  endfunction

  static function bit reads(litmus_op_t o);
    return o.kind == LK_LOAD || o.kind == LK_LR || o.kind == LK_AMO;
  endfunction

  static function bit writes(litmus_op_t o);
    return o.kind == LK_STORE || o.kind == LK_SC || o.kind == LK_AMO;
  endfunction

  static function bit atomic_write(litmus_op_t o);
    return o.kind == LK_SC || o.kind == LK_AMO;
  endfunction

  static function bit rcsc(litmus_op_t o);
    return (o.kind == LK_LR || o.kind == LK_SC || o.kind == LK_AMO) && (o.aq || o.rl);
  endfunction

  static function bit in_set(litmus_op_t o, logic [3:0] set);
    return (reads(o) && set[1]) || (writes(o) && set[0]);
  endfunction

  // Annotations as the build sees them
  function bit is_acquire(litmus_op_t o);
    if (build == MM_RVTSO) return reads(o) || o.aq;
    return (o.kind == LK_LR || o.kind == LK_AMO) && o.aq;
  endfunction

  function bit is_release(litmus_op_t o);
    if (build == MM_RVTSO) return writes(o) || o.rl;
    return (o.kind == LK_SC || o.kind == LK_AMO) && o.rl;
  endfunction

  function bit is_rcsc(litmus_op_t o);
    if (build == MM_RVTSO && o.kind == LK_AMO) return 1;
    return rcsc(o);
  endfunction

  // Preserved program order of a before b on one thread, without rules 2
  // and 3, which depend on the values read
  function bit ppo(litmus_shape s, int thread, int a_po, int b_po);
    litmus_op_t a;
    litmus_op_t b;
    a = s.threads[thread][a_po];
    b = s.threads[thread][b_po];
    if (writes(b) && a.loc == b.loc) return 1;

    // This edge is no ppo rule and only prunes orders. A load after its own
    // hart's AMO or SC, with no store between, reads that write or a later
    // one, so rule 3 and the load value axiom already place it after.
    if (atomic_write(a) && reads(b) && a.loc == b.loc) begin
      bit between;
      between = 1'b0;
      for (int m = a_po + 1; m < b_po; m++) begin
        if (writes(s.threads[thread][m]) && !s.threads[thread][m].filler &&
            s.threads[thread][m].loc == a.loc)
          between = 1'b1;
      end
      if (!between) return 1;
    end

    for (int f = a_po + 1; f < b_po; f++) begin
      litmus_op_t m;
      m = s.threads[thread][f];
      if (m.kind != LK_FENCE) continue;
      if (m.tso) begin
        if (reads(a) || (writes(a) && writes(b))) return 1;
      end else if (in_set(a, m.pred) && in_set(b, m.succ)) begin
        return 1;
      end
    end
    if (is_acquire(a) || is_release(b)) return 1;
    if (is_rcsc(a) && is_rcsc(b)) return 1;
    return 0;
  endfunction

  // One part, or two for an access that crosses a doubleword
  function void add_events(int thread, int po, litmus_op_t o);
    litmus_loc_t place;
    int          bytes;
    int          low;
    place = shape.locs[o.loc];
    bytes = int'(tb_bytes(place.size));
    low   = (place.offset + bytes > 8) ? 8 - place.offset : bytes;
    events.push_back('{thread: thread, po: po, op: o, cell_idx: 2 * o.loc, shift: 0, width: 8 * low});
    if (low < bytes) begin
      events.push_back('{thread: thread, po: po, op: o, cell_idx: 2 * o.loc + 1, shift: 8 * low,
                         width: 8 * (bytes - low)});
    end
  endfunction

  function void enumerate(litmus_shape s);
    int sc_regs[$];
    shape          = s;
    allowed.delete();
    orders_checked = 0;
    count_broken   = 1'b0;
    regs           = s.regs;
    for (int t = 0; t < LITMUS_THREADS; t++) begin
      foreach (s.threads[t][i]) if (s.threads[t][i].kind == LK_SC) sc_regs.push_back(s.threads[t][i].reg_idx);
    end

    // One pass per choice of which SCs succeed
    for (int mask = 0; mask < (1 << sc_regs.size()); mask++) begin
      events.delete();
      ordered.delete();
      order.delete();
      placed.delete();
      sc_values.delete();
      successes = 0;
      foreach (sc_regs[k]) begin
        sc_values[sc_regs[k]] = mask[k] ? 0 : 1;
        if (mask[k]) successes++;
      end
      for (int t = 0; t < LITMUS_THREADS; t++) begin
        foreach (s.threads[t][i]) begin
          litmus_op_t o;
          o = s.threads[t][i];
          if (o.kind == LK_FENCE || o.fault || o.filler) continue;
          if (o.kind == LK_SC && sc_values[o.reg_idx] != 0) continue;
          add_events(t, i, o);
        end
      end
      foreach (events[i]) begin
        bit row[$];
        foreach (events[j]) begin
          row.push_back(events[i].thread == events[j].thread && events[i].po < events[j].po &&
                        ppo(s, events[i].thread, events[i].po, events[j].po));
        end
        ordered.push_back(row);
        placed.push_back(1'b0);
      end
      place();
    end
  endfunction

  // Topological orders of the ppo graph, one event at a time
  function void place();
    if (order.size() == events.size()) begin
      evaluate();
      return;
    end
    foreach (events[j]) begin
      bit ready;
      if (placed[j]) continue;
      ready = 1'b1;
      foreach (events[i]) if (ordered[i][j] && !placed[i]) ready = 1'b0;
      if (!ready) continue;
      placed[j] = 1'b1;
      order.push_back(j);
      place();
      void'(order.pop_back());
      placed[j] = 1'b0;
    end
  endfunction

  // Load value axiom: the latest store to the cell that precedes the load
  // in memory order or in program order
  function int source(int load_pos);
    event_t l;
    int     best;
    l    = events[order[load_pos]];
    best = -1;
    foreach (order[p]) begin
      event_t w;
      w = events[order[p]];
      if (p == load_pos || !writes(w.op) || w.cell_idx != l.cell_idx) continue;
      if (p < load_pos || (w.thread == l.thread && w.po < l.po)) best = p;
    end
    return best;
  endfunction

  function longint part_of(longint value, event_t e);
    longint mask;
    mask = (e.width >= 64) ? -64'sd1 : (64'sd1 << e.width) - 1;
    return (value >> e.shift) & mask;
  endfunction

  function void evaluate();
    longint values [];
    longint written[];
    int     from   [];
    int     at     [];
    longint cells  [LITMUS_CELLS];
    longint memory [LITMUS_LOCS];
    string  key;
    values  = new[regs];
    written = new[events.size()];
    from    = new[events.size()];
    at      = new[events.size()];
    foreach (values[r]) values[r] = sc_values.exists(r) ? sc_values[r] : 0;
    foreach (cells[c]) cells[c] = 0;
    orders_checked++;

    foreach (order[p]) begin
      event_t e;
      e = events[order[p]];
      at[order[p]]   = p;
      from[order[p]] = -1;
      if (reads(e.op)) begin
        int     src;
        longint part;
        src  = source(p);
        part = 0;
        if (src > p) begin
          // Rule 3 keeps a load from reading its own hart's later AMO or SC
          if (atomic_write(events[order[src]].op)) return;
          part = part_of(events[order[src]].op.value, events[order[src]]);
        end else if (src >= 0) begin
          part = written[order[src]];
        end
        from[order[p]] = (src < 0) ? -1 : order[src];
        if (e.op.reg_idx >= 0) values[e.op.reg_idx] |= part << e.shift;
      end
      if (writes(e.op)) begin
        longint full;
        full = (e.op.value_reg >= 0) ? values[e.op.value_reg] + e.op.value : e.op.value;
        written[order[p]] = part_of(full, e);
        cells[e.cell_idx]     = written[order[p]];
      end
    end

    // Rule 2 keeps same-address loads that read different stores in order
    foreach (order[p]) begin
      foreach (order[q]) begin
        event_t a;
        event_t b;
        bit     between;
        if (q >= p) continue;
        a = events[order[p]];
        b = events[order[q]];
        if (a.thread != b.thread || a.po > b.po || !reads(a.op) || !reads(b.op)) continue;
        if (a.cell_idx != b.cell_idx || from[order[p]] == from[order[q]]) continue;
        between = 1'b0;
        foreach (events[k]) begin
          if (events[k].thread == a.thread && events[k].po > a.po && events[k].po < b.po &&
              writes(events[k].op) && events[k].cell_idx == a.cell_idx)
            between = 1'b1;
        end
        if (!between) return;
      end
    end

    // Atomicity forbids a write of another hart to the cell between the
    // store that the paired LR read and the successful SC
    foreach (events[i]) begin
      int lr;
      int low;
      if (events[i].op.kind != LK_SC) continue;
      lr = -1;
      foreach (events[k]) begin
        if (events[k].thread == events[i].thread && events[k].op.kind == LK_LR &&
            events[k].cell_idx == events[i].cell_idx && events[k].po < events[i].po)
          lr = k;
      end
      if (lr < 0) return;
      low = (from[lr] < 0) ? -1 : at[from[lr]];
      foreach (events[k]) begin
        if (events[k].thread != events[i].thread && writes(events[k].op) &&
            events[k].cell_idx == events[i].cell_idx && at[k] > low && at[k] < at[i])
          return;
      end
    end

    foreach (memory[l]) memory[l] = cells[2*l] | (cells[2*l+1] << upper_shift(l));
    if (shape.counting && memory[0] != longint'(successes)) count_broken = 1'b1;
    key = litmus_key(values, memory, shape.loc_count);
    allowed[key] = 1'b1;
  endfunction

  // Bit position of the second part of a location
  function int upper_shift(int loc);
    litmus_loc_t place;
    place = shape.locs[loc];
    return 8 * (8 - place.offset);
  endfunction

endclass

function automatic string litmus_key(longint values[], longint memory[LITMUS_LOCS],
                                     int unsigned loc_count);
  string key;
  string names[LITMUS_LOCS] = '{"x", "y", "z"};
  key = "";
  foreach (values[r]) key = {key, $sformatf("r%0d=%0h ", r, values[r])};
  for (int l = 0; l < int'(loc_count); l++) begin
    if (l > 0) key = {key, " "};
    key = {key, $sformatf("%s=%0h", names[l], memory[l])};
  end
  return key;
endfunction
