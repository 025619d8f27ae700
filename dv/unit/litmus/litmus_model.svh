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
  int unsigned regs;
  string       relaxed_key;

  function new(string name, string variant);
    this.name    = name;
    this.variant = variant;
    regs         = 0;
  endfunction

  function string title();
    return (variant == "plain") ? name : {name, "+", variant};
  endfunction

  static function litmus_op_t blank(litmus_kind_e kind);
    litmus_op_t o;
    o.kind    = kind;
    o.loc     = 0;
    o.value   = 0;
    o.aq      = 1'b0;
    o.rl      = 1'b0;
    o.pred    = '0;
    o.succ    = '0;
    o.tso     = 1'b0;
    o.reg_idx = -1;
    return o;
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

  function void store(int thread, int loc, longint value);
    litmus_op_t o;
    o       = blank(LK_STORE);
    o.loc   = loc;
    o.value = value;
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
function automatic litmus_shape litmus_build(string name, string variant);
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

// ===========================================================================
// Axiomatic enumeration
// ===========================================================================

// Every total memory order that respects preserved program order gives one
// outcome through the load value axiom. AMOs are single events, so their
// atomicity holds by construction. RVTSO is RVWMO with the Ztso rules: every
// load acquire-RCpc, every store release-RCpc, every AMO aq.rl.
class litmus_model;

  typedef struct {
    int         thread;
    int         po;
    litmus_op_t op;
  } event_t;

  mem_model_e  build;
  event_t      events   [$];
  bit          ordered  [$][$];
  int          order    [$];
  bit          placed   [$];
  bit          allowed  [string];
  int unsigned orders_checked;
  int unsigned regs;

  function new(mem_model_e build);
    this.build = build;
  endfunction

  static function bit reads(litmus_op_t o);
    return o.kind == LK_LOAD || o.kind == LK_LR || o.kind == LK_AMO;
  endfunction

  static function bit writes(litmus_op_t o);
    return o.kind == LK_STORE || o.kind == LK_AMO;
  endfunction

  static function bit rcsc(litmus_op_t o);
    return (o.kind == LK_LR || o.kind == LK_AMO) && (o.aq || o.rl);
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
    return o.kind == LK_AMO && o.rl;
  endfunction

  function bit is_rcsc(litmus_op_t o);
    if (build == MM_RVTSO && o.kind == LK_AMO) return 1;
    return rcsc(o);
  endfunction

  // Preserved program order of a before b on one thread, without rule 3,
  // which depends on the values read
  function bit ppo(litmus_shape s, int thread, int a_po, int b_po);
    litmus_op_t a;
    litmus_op_t b;
    a = s.threads[thread][a_po];
    b = s.threads[thread][b_po];
    if (writes(b) && a.loc == b.loc) return 1;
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

  function void enumerate(litmus_shape s);
    events.delete();
    ordered.delete();
    order.delete();
    placed.delete();
    allowed.delete();
    orders_checked = 0;
    regs           = s.regs;
    for (int t = 0; t < LITMUS_THREADS; t++) begin
      foreach (s.threads[t][i]) begin
        if (s.threads[t][i].kind == LK_FENCE) continue;
        events.push_back('{thread: t, po: i, op: s.threads[t][i]});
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

  // Load value axiom: the latest store to the location that precedes the
  // load in memory order or in program order
  function int source(int load_pos);
    event_t l;
    int     best;
    l    = events[order[load_pos]];
    best = -1;
    foreach (order[p]) begin
      event_t w;
      w = events[order[p]];
      if (p == load_pos || !writes(w.op) || w.op.loc != l.op.loc) continue;
      if (p < load_pos || (w.thread == l.thread && w.po < l.po)) best = p;
    end
    return best;
  endfunction

  function void evaluate();
    longint values [];
    int     from   [];
    longint memory [LITMUS_LOCS];
    string  key;
    values = new[regs];
    from   = new[events.size()];
    foreach (values[r]) values[r] = 0;
    foreach (memory[l]) memory[l] = 0;
    orders_checked++;

    foreach (order[p]) begin
      event_t e;
      e = events[order[p]];
      from[order[p]] = -1;
      if (reads(e.op)) begin
        int src;
        src = source(p);
        from[order[p]] = (src < 0) ? -1 : order[src];
        if (e.op.reg_idx >= 0) values[e.op.reg_idx] = (src < 0) ? 0 : events[order[src]].op.value;
      end
      if (writes(e.op)) memory[e.op.loc] = e.op.value;
    end

    // Rule 3: same-address loads that read different stores keep their order
    foreach (order[p]) begin
      foreach (order[q]) begin
        event_t a;
        event_t b;
        bit     between;
        if (q >= p) continue;
        a = events[order[p]];
        b = events[order[q]];
        if (a.thread != b.thread || a.po > b.po || !reads(a.op) || !reads(b.op)) continue;
        if (a.op.loc != b.op.loc || from[order[p]] == from[order[q]]) continue;
        between = 1'b0;
        foreach (events[k]) begin
          if (events[k].thread == a.thread && events[k].po > a.po && events[k].po < b.po &&
              writes(events[k].op) && events[k].op.loc == a.op.loc)
            between = 1'b1;
        end
        if (!between) return;
      end
    end

    key = litmus_key(values, memory);
    allowed[key] = 1'b1;
  endfunction

endclass

function automatic string litmus_key(longint values[], longint memory[LITMUS_LOCS]);
  string key;
  key = "";
  foreach (values[r]) key = {key, $sformatf("r%0d=%0d ", r, values[r])};
  key = {key, $sformatf("x=%0d y=%0d", memory[0], memory[1])};
  return key;
endfunction
