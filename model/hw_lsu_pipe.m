-- ===========================================================================
-- hw_lsu_pipe.m   Cycle model of the load and store pipes
-- ===========================================================================

const
  -- Pipeline rules. Setting one to false reproduces the case that needs it.
  L2_BYPASS          : true;
  SEEN_BITS          : true;
  OWED_BIT           : true;
  INV_DROPS_MISS     : true;
  HEAD_EXEMPT        : true;
  RETIRING_EXEMPT    : true;
  DONE_BEFORE_INV    : true;
  SPLIT_WAIT         : true;
  SPLIT_AT_S1        : true;
  SPLIT_SEARCH_FIRST : true;
  FLUSH_HOLDS_D0     : true;
  LFST_DROP_KILL     : true;
  LFST_AGE_CHECK     : true;
  LFST_CLEAN         : true;
  L4_IS_DONE         : true;
  MISS_RETEST        : true;
  FILL_GAP           : true;
  MERGE_SKIPS_WRITE  : true;
  REUSE_DELAY        : 2;

  NOPS               : 3;
  LQN                : 2;
  SQN                : 2;
  CSBN               : 2;
  EXT                : NOPS + 1;

  C_NONE             : 0;
  C_TLB_MISS         : 1;
  C_REFILL           : 2;
  C_FLUSH0           : 3;

type
  op_t    : 0..NOPS-1;
  opx_t   : 0..NOPS;
  lqi_t   : 0..LQN-1;
  lqx_t   : 0..LQN;
  lqp_t   : 0..2*LQN-1;
  sqi_t   : 0..SQN-1;
  sqx_t   : 0..SQN;
  sqp_t   : 0..2*SQN-1;
  csbi_t  : 0..CSBN-1;
  csbx_t  : 0..CSBN;
  prov_t  : 0..EXT;
  half_t  : 0..1;
  cool_t  : 0..REUSE_DELAY;

  kind_t  : enum { K_LD, K_ST };
  test_t  : enum { T_RAW, T_RAW_PART, T_REUSE, T_LL, T_SPLIT, T_BRANCH_SET };
  wait_t  : enum { W_NEW, W_READY, W_PIPE, W_DEP, W_DATA, W_SQ, W_CSB, W_TLB,
                   W_MSHR, W_OWED, W_MISS, W_DONE };
  mev_t   : enum { M_NONE, M_WRITE, M_DONE, M_EXT, M_OFFER, M_FILL };
  cev_t   : 0..C_FLUSH0+NOPS-1;

  mask_t  : array [half_t] of boolean;
  value_t : array [half_t] of prov_t;

  inst_t : record
    kind  : kind_t;
    mask  : mask_t;
    split : boolean;
    inset : boolean;
  end;

  lq_t : record
    valid : boolean;
    op    : op_t;
    st    : wait_t;
    d1    : boolean;
    sfin  : boolean;
    drop  : boolean;
    depv  : boolean;
    dep   : sqp_t;
    wsq   : sqp_t;
    wcsb  : csbi_t;
    fwdop : opx_t;
    val   : value_t;
    bad   : boolean;
    stale : boolean;
  end;

  sq_t : record
    valid     : boolean;
    op        : op_t;
    ptr       : sqp_t;
    d1        : boolean;
    issued    : boolean;
    av        : boolean;
    dv        : boolean;
    adone     : boolean;
    hsdone    : boolean;
    committed : boolean;
    predv     : boolean;
    pred      : sqp_t;
  end;

  csb_t : record
    valid : boolean;
    open  : boolean;
    mask  : mask_t;
    val   : value_t;
    ops   : array [op_t] of boolean;
  end;

  stage_t : record
    valid   : boolean;
    lq      : lqi_t;
    tlbmiss : boolean;
    req     : boolean;
    drop    : boolean;
    refill  : boolean;
    free    : boolean;
    smatch  : array [sqi_t] of boolean;
    sop     : array [sqi_t] of opx_t;
    cmatch  : array [csbi_t] of boolean;
    sel     : sqx_t;
    csel    : csbx_t;
    depw    : boolean;
    splitw  : sqx_t;
    out     : wait_t;
    wsq     : sqp_t;
    wcsb    : csbi_t;
    val     : value_t;
    fwdop   : opx_t;
    bad     : boolean;
    exp     : value_t;
  end;

  sstage_t : record
    valid  : boolean;
    sq     : sqi_t;
    victim : opx_t;
  end;

  mshr_t : record
    busy    : boolean;
    young   : boolean;
    lq      : lqi_t;
    offered : boolean;
    val     : value_t;
    bad     : boolean;
    live    : boolean;
  end;

  lfst_t : record
    valid : boolean;
    ptr   : sqp_t;
  end;

  mach_t : record
    -- program and ROB
    wrong      : boolean;
    br_at      : opx_t;
    next_op    : opx_t;
    head_op    : opx_t;
    walk       : boolean;
    flush_req  : opx_t;
    flush_left : boolean;
    tlb_left   : boolean;
    ext_left   : boolean;

    -- queues
    lq         : array [lqi_t] of lq_t;
    lq_head    : lqp_t;
    lq_tail    : lqp_t;
    sq         : array [sqi_t] of sq_t;
    sq_cool    : array [sqi_t] of cool_t;
    sq_head    : sqp_t;
    sq_tail    : sqp_t;
    csb        : array [csbi_t] of csb_t;
    csb_cool   : array [csbi_t] of cool_t;
    csb_age    : array [csbi_t] of array [csbi_t] of boolean;
    lfst       : lfst_t;

    -- pipes
    l1         : stage_t;
    l2         : stage_t;
    l3         : stage_t;
    l4         : stage_t;
    s1         : sstage_t;
    s2         : sstage_t;
    s3         : sstage_t;

    -- L1D and DTLB
    copy       : boolean;
    mem        : value_t;
    owed       : array [lqi_t] of boolean;
    mshr       : mshr_t;
    tlb_pend   : boolean;

    -- ghost
    perf       : array [op_t] of boolean;
  end;

var
  test  : test_t;
  nops  : opx_t;
  right : array [op_t] of inst_t;
  wpath : array [op_t] of inst_t;
  m     : mach_t;

-- ===========================================================================
-- Program
-- ===========================================================================

procedure SetOp(var i: inst_t; k: kind_t; lo: boolean; hi: boolean;
                split: boolean; inset: boolean);
begin
  i.kind := k;
  i.mask[0] := lo;
  i.mask[1] := hi;
  i.split := split;
  i.inset := inset;
end;

procedure LoadTest(t: test_t);
begin
  for o: op_t do
    SetOp(right[o], K_LD, true, true, false, false);
    SetOp(wpath[o], K_LD, true, true, false, false);
  end;
  m.br_at := NOPS;
  nops := 2;

  switch t
  case T_RAW:
    SetOp(right[0], K_ST, true, true, false, false);
    SetOp(right[1], K_LD, true, false, false, false);
  case T_RAW_PART:
    SetOp(right[0], K_ST, true, false, false, false);
    SetOp(right[1], K_LD, true, true, false, false);
  case T_REUSE:
    SetOp(right[0], K_ST, true, true, false, false);
    SetOp(right[1], K_LD, true, false, false, false);
    SetOp(right[2], K_ST, false, true, false, false);
    nops := 3;
    m.flush_left := false;
    m.tlb_left := false;
    m.ext_left := false;
  case T_LL:
    SetOp(right[0], K_LD, true, true, false, false);
    SetOp(right[1], K_LD, true, true, false, false);
  case T_SPLIT:
    SetOp(right[0], K_ST, true, true, true, false);
    SetOp(right[1], K_LD, false, true, false, false);
  case T_BRANCH_SET:
    SetOp(wpath[0], K_ST, true, true, false, true);
    SetOp(right[0], K_LD, true, true, false, true);
    SetOp(right[1], K_ST, true, true, false, true);
    m.br_at := 0;
  end;
end;

function InstOf(wrong: boolean; o: op_t): inst_t;
begin
  if wrong & o >= m.br_at then
    return wpath[o];
  end;
  return right[o];
end;

function Inst(o: op_t): inst_t;
begin
  return InstOf(m.wrong, o);
end;

function MaskOf(o: op_t): mask_t;
var x: inst_t;
begin
  x := Inst(o);
  return x.mask;
end;

function HiOf(o: op_t): boolean;
var x: inst_t;
begin
  x := Inst(o);
  return x.mask[1];
end;

function SplitOf(o: op_t): boolean;
var x: inst_t;
begin
  x := Inst(o);
  return x.split;
end;

function KindOf(o: op_t): kind_t;
var x: inst_t;
begin
  x := Inst(o);
  return x.kind;
end;

function KindOfPath(wrong: boolean; o: op_t): kind_t;
var x: inst_t;
begin
  x := InstOf(wrong, o);
  return x.kind;
end;

function InSetOf(wrong: boolean; o: op_t): boolean;
var x: inst_t;
begin
  x := InstOf(wrong, o);
  return x.inset;
end;

-- The SQ holds only the first half of a split store.
function SqMask(o: op_t): mask_t;
var k: mask_t;
begin
  k := MaskOf(o);
  if SplitOf(o) then
    k[1] := false;
  end;
  return k;
end;

function Overlap(a: mask_t; b: mask_t): boolean;
begin
  return (a[0] & b[0]) | (a[1] & b[1]);
end;

function Covers(outer: mask_t; inner: mask_t): boolean;
begin
  return (outer[0] | !inner[0]) & (outer[1] | !inner[1]);
end;

-- ===========================================================================
-- Queue helpers
-- ===========================================================================

function SqIdx(p: sqp_t): sqi_t;
begin
  return p % SQN;
end;

function SqLive(var o: mach_t; p: sqp_t): boolean;
begin
  return o.sq[SqIdx(p)].valid & o.sq[SqIdx(p)].ptr = p;
end;

function SetResolved(var o: mach_t; e: sqi_t): boolean;
var q: sqi_t;
begin
  if !(o.sq[e].av & o.sq[e].dv) then
    return false;
  end;
  if !o.sq[e].predv then
    return true;
  end;
  if !SqLive(o, o.sq[e].pred) then
    return true;
  end;
  q := SqIdx(o.sq[e].pred);
  if q = e then
    return true;
  end;
  if !(o.sq[q].av & o.sq[q].dv) then
    return false;
  end;
  return !o.sq[q].predv | !SqLive(o, o.sq[q].pred) | SqIdx(o.sq[q].pred) = q |
         SqIdx(o.sq[q].pred) = e;
end;

function LqCount(var o: mach_t): lqx_t;
begin
  return (o.lq_tail + 2 * LQN - o.lq_head) % (2 * LQN);
end;

function SqCount(var o: mach_t): sqx_t;
begin
  return (o.sq_tail + 2 * SQN - o.sq_head) % (2 * SQN);
end;

function CsbCount(var o: mach_t): csbx_t;
var n: csbx_t;
begin
  n := 0;
  for c: csbi_t do
    if o.csb[c].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function LqOf(var o: mach_t; op: op_t): lqx_t;
begin
  for i: lqi_t do
    if o.lq[i].valid & o.lq[i].op = op then
      return i;
    end;
  end;
  return LQN;
end;

function SqOf(var o: mach_t; op: op_t): sqx_t;
begin
  for e: sqi_t do
    if o.sq[e].valid & o.sq[e].op = op then
      return e;
    end;
  end;
  return SQN;
end;

-- expected load value
function Expected(var o: mach_t; op: op_t): value_t;
var v: value_t; k: mask_t;
begin
  for h: half_t do
    v[h] := o.mem[h];
  end;
  for s: op_t do
    if s < op & KindOf(s) = K_ST & !o.perf[s] then
      k := MaskOf(s);
      for h: half_t do
        if k[h] then
          v[h] := s + 1;
        end;
      end;
    end;
  end;
  k := MaskOf(op);
  for h: half_t do
    if !k[h] then
      undefine v[h];
    end;
  end;
  return v;
end;

function SameValue(op: op_t; a: value_t; b: value_t): boolean;
var k: mask_t;
begin
  k := MaskOf(op);
  for h: half_t do
    if k[h] then
      if a[h] != b[h] then
        return false;
      end;
    end;
  end;
  return true;
end;

-- ===========================================================================
-- Reset values
-- ===========================================================================

procedure ClearStage(var s: stage_t);
begin
  s.valid := false;
  undefine s.lq;
  s.tlbmiss := false;
  s.req := false;
  s.drop := false;
  s.refill := false;
  s.free := false;
  for e: sqi_t do
    s.smatch[e] := false;
    undefine s.sop[e];
  end;
  for c: csbi_t do
    s.cmatch[c] := false;
  end;
  undefine s.sel;
  undefine s.csel;
  s.depw := false;
  undefine s.splitw;
  undefine s.out;
  undefine s.wsq;
  undefine s.wcsb;
  undefine s.val;
  undefine s.fwdop;
  s.bad := false;
  undefine s.exp;
end;

procedure ClearSStage(var s: sstage_t);
begin
  s.valid := false;
  undefine s.sq;
  undefine s.victim;
end;

procedure ClearLq(var e: lq_t);
begin
  e.valid := false;
  undefine e.op;
  undefine e.st;
  e.d1 := false;
  e.sfin := false;
  e.drop := false;
  e.depv := false;
  undefine e.dep;
  undefine e.wsq;
  undefine e.wcsb;
  undefine e.fwdop;
  undefine e.val;
  e.bad := false;
  e.stale := false;
end;

procedure ClearSq(var e: sq_t);
begin
  e.valid := false;
  undefine e.op;
  undefine e.ptr;
  e.d1 := false;
  e.issued := false;
  e.av := false;
  e.dv := false;
  e.adone := false;
  e.hsdone := false;
  e.committed := false;
  e.predv := false;
  undefine e.pred;
end;

procedure ClearCsb(var e: csb_t);
begin
  e.valid := false;
  e.open := false;
  for h: half_t do
    e.mask[h] := false;
  end;
  undefine e.val;
  for o: op_t do
    e.ops[o] := false;
  end;
end;

procedure Park(var e: lq_t; w: wait_t);
begin
  e.st := w;
  if w != W_MISS & w != W_DONE then
    e.sfin := false;
  end;
end;

-- ===========================================================================
-- Start
-- ===========================================================================

ruleset t: test_t; hit: boolean do
  startstate "program"
  begin
    test := t;
    m.wrong := false;
    m.flush_left := true;
    m.tlb_left := true;
    m.ext_left := true;
    LoadTest(t);
    m.wrong := m.br_at != NOPS;
    m.next_op := 0;
    m.head_op := 0;
    m.walk := false;
    m.flush_req := NOPS;
    for i: lqi_t do
      ClearLq(m.lq[i]);
      m.owed[i] := false;
    end;
    m.lq_head := 0;
    m.lq_tail := 0;
    for e: sqi_t do
      ClearSq(m.sq[e]);
      m.sq_cool[e] := 0;
    end;
    m.sq_head := 0;
    m.sq_tail := 0;
    for c: csbi_t do
      ClearCsb(m.csb[c]);
      m.csb_cool[c] := 0;
      for d: csbi_t do
        m.csb_age[c][d] := false;
      end;
    end;
    m.lfst.valid := false;
    undefine m.lfst.ptr;
    ClearStage(m.l1);
    ClearStage(m.l2);
    ClearStage(m.l3);
    ClearStage(m.l4);
    ClearSStage(m.s1);
    ClearSStage(m.s2);
    ClearSStage(m.s3);
    m.copy := hit;
    for h: half_t do
      m.mem[h] := 0;
    end;
    m.mshr.busy := false;
    m.mshr.young := false;
    undefine m.mshr.lq;
    m.mshr.offered := false;
    undefine m.mshr.val;
    m.mshr.bad := false;
    m.mshr.live := false;
    m.tlb_pend := false;
    for o: op_t do
      m.perf[o] := false;
    end;
  end;
end;

-- ===========================================================================
-- CSB order
-- ===========================================================================

function CsbHeld(var o: mach_t; c: csbi_t): boolean;
begin
  return o.csb[c].valid | o.csb_cool[c] > 0;
end;

function OldestOpen(var o: mach_t): csbx_t;
begin
  for c: csbi_t do
    if o.csb[c].valid & o.csb[c].open &
       !exists d: csbi_t do d != c & o.csb[d].valid & o.csb[d].open &
                           o.csb_age[d][c] end then
      return c;
    end;
  end;
  return CSBN;
end;

function OldestSent(var o: mach_t): csbx_t;
begin
  for c: csbi_t do
    if o.csb[c].valid & !o.csb[c].open &
       !exists d: csbi_t do d != c & o.csb[d].valid & !o.csb[d].open &
                           o.csb_age[d][c] end then
      return c;
    end;
  end;
  return CSBN;
end;

function Youngest(var o: mach_t): csbx_t;
begin
  for c: csbi_t do
    if o.csb[c].valid &
       !exists d: csbi_t do d != c & o.csb[d].valid & o.csb_age[c][d] end then
      return c;
    end;
  end;
  return CSBN;
end;

-- ===========================================================================
-- Environment choices
-- ===========================================================================

function LdEventOk(i: lqx_t): boolean;
begin
  if i = LQN then
    return true;
  end;
  return m.lq[i].valid & m.lq[i].st = W_NEW & !m.lq[i].d1 &
         !exists j: lqi_t do m.lq[j].valid & m.lq[j].st = W_READY end;
end;

function StEventOk(x: 0..2*SQN): boolean;
var e: sqi_t;
begin
  if x = 2 * SQN then
    return true;
  end;
  e := x % SQN;
  if !m.sq[e].valid | m.sq[e].committed | m.sq[e].d1 then
    return false;
  end;
  if x < SQN then
    return !m.sq[e].issued;
  end;
  return !m.sq[e].dv;
end;

function MemEventOk(x: mev_t): boolean;
begin
  switch x
  case M_NONE:
    return true;
  case M_WRITE:
    return OldestOpen(m) != CSBN;
  case M_DONE:
    return OldestSent(m) != CSBN;
  case M_EXT:
    return m.ext_left & !(DONE_BEFORE_INV & OldestSent(m) != CSBN);
  case M_OFFER:
    return m.mshr.busy & !m.mshr.offered;
  case M_FILL:
    return m.mshr.busy & !(FILL_GAP & m.mshr.young);
  end;
  return false;
end;

function CtlEventOk(x: cev_t): boolean;
var f: opx_t;
begin
  if x = C_NONE then
    return true;
  elsif x = C_TLB_MISS then
    return m.tlb_left & m.l1.valid;
  elsif x = C_REFILL then
    return m.tlb_pend;
  end;
  f := x - C_FLUSH0;
  if f >= nops | f < m.head_op | !m.flush_left | m.walk | m.flush_req != NOPS then
    return false;
  end;
  if m.wrong then
    return f = m.br_at & m.next_op >= f;
  end;
  return f < m.next_op;
end;

-- ===========================================================================
-- Flush
-- ===========================================================================

procedure Kill(var n: mach_t; f: op_t);
begin
  for i: lqi_t do
    if n.lq[i].valid & n.lq[i].op >= f then
      if n.mshr.busy & n.mshr.lq = i then
        n.mshr.live := false;
      end;
      ClearLq(n.lq[i]);
    end;
  end;
  for e: sqi_t do
    if n.sq[e].valid & !n.sq[e].committed & n.sq[e].op >= f then
      if n.lfst.valid & n.lfst.ptr = n.sq[e].ptr then
        n.lfst.valid := false;
        undefine n.lfst.ptr;
      end;
      ClearSq(n.sq[e]);
    end;
  end;
  if n.l1.valid then
    if !n.lq[n.l1.lq].valid then ClearStage(n.l1); end;
  end;
  if n.l2.valid then
    if !n.lq[n.l2.lq].valid then ClearStage(n.l2); end;
  end;
  if n.l3.valid then
    if !n.lq[n.l3.lq].valid then ClearStage(n.l3); end;
  end;
  if n.l4.valid then
    if !n.lq[n.l4.lq].valid then ClearStage(n.l4); end;
  end;
  if n.s1.valid then
    if !n.sq[n.s1.sq].valid then ClearSStage(n.s1); end;
  end;
  if n.s2.valid then
    if !n.sq[n.s2.sq].valid then ClearSStage(n.s2); end;
  end;
  if n.s3.valid then
    if !n.sq[n.s3.sq].valid then ClearSStage(n.s3); end;
  end;
end;

-- ===========================================================================
-- Retirement
-- ===========================================================================

function CanRetire(var o: mach_t; x: opx_t; f: opx_t): boolean;
var i: lqx_t; e: sqx_t;
begin
  if x >= nops | x >= f | (o.wrong & x >= o.br_at) then
    return false;
  end;
  if KindOf(x) = K_LD then
    i := LqOf(o, x);
    if i = LQN then
      return false;
    end;
    return o.lq[i].st = W_DONE;
  end;
  e := SqOf(o, x);
  if e = SQN then
    return false;
  end;
  return o.sq[e].av & o.sq[e].dv & o.sq[e].adone & !o.sq[e].committed &
         (o.sq[e].hsdone | !SPLIT_SEARCH_FIRST | !SplitOf(x));
end;

-- second half of a split store, searched against the LQ at the head
procedure HeadSearch(var o: mach_t; x: op_t);
var best: opx_t;
begin
  best := NOPS;
  for i2: lqi_t do
    if o.lq[i2].valid & o.lq[i2].sfin & o.lq[i2].op > x &
       HiOf(o.lq[i2].op) & o.lq[i2].op < best then
      best := o.lq[i2].op;
    end;
  end;
  if best < m.flush_req then
    m.flush_req := best;
  end;
end;

procedure Retire(var o: mach_t; x: op_t);
var i: lqi_t; e: sqi_t;
begin
  if KindOf(x) = K_LD then
    i := LqOf(o, x);
    assert !o.lq[i].bad "load retired with a value other than the youngest older store's or memory's";
    assert !o.lq[i].stale "load retired after its line was written by another hart";
    ClearLq(m.lq[i]);
    m.lq_head := (m.lq_head + 1) % (2 * LQN);
  else
    e := SqOf(o, x);
    if SplitOf(x) & !SPLIT_SEARCH_FIRST then
      HeadSearch(o, x);
    end;
    m.sq[e].committed := true;
  end;
  m.head_op := x + 1;
end;

-- A load may keep an invalidated value if it is the ROB head, or if it
-- retires in the cycle of the invalidation.
function Exempt(var o: mach_t; i: lqi_t; r0: boolean; r1: boolean): boolean;
begin
  if HEAD_EXEMPT & o.lq[i].op = o.head_op then
    return true;
  end;
  if RETIRING_EXEMPT then
    return (r0 & o.lq[i].op = o.head_op) | (r1 & o.lq[i].op = o.head_op + 1);
  end;
  return false;
end;

-- ===========================================================================
-- Clock
-- ===========================================================================

ruleset ld_ev: lqx_t; st_ev: 0..2*SQN; mem_ev: mev_t; ctl_ev: cev_t do
rule "cycle"
  LdEventOk(ld_ev) & StEventOk(st_ev) & MemEventOk(mem_ev) & CtlEventOk(ctl_ev)
==>
var
  o      : mach_t;
  f      : opx_t;
  refill : boolean;
  free   : boolean;
  filled : lqx_t;
  wrote  : csbx_t;
  i      : lqi_t;
  ix     : lqx_t;
  e      : sqi_t;
  ex     : sqx_t;
  c      : csbx_t;
  best   : opx_t;
  ldop   : op_t;
  sop    : op_t;
  sv     : opx_t;
  k      : mask_t;
  ready  : lqx_t;
  w      : wait_t;
  v      : value_t;
  r0     : boolean;
  r1     : boolean;
begin
  o := m;

  -- ROB flush
  f := o.flush_req;
  if ctl_ev >= C_FLUSH0 then
    if ctl_ev - C_FLUSH0 < f then
      f := ctl_ev - C_FLUSH0;
    end;
    m.flush_left := false;
  end;
  m.flush_req := NOPS;
  r0 := CanRetire(o, o.head_op, f);
  r1 := r0 & CanRetire(o, o.head_op + 1, f);
  refill := ctl_ev = C_REFILL;
  free := false;
  filled := LQN;
  wrote := CSBN;

  if o.mshr.young then
    m.mshr.young := false;
  end;

  -- release of freed SQ and CSB entries
  for e2: sqi_t do
    if o.sq_cool[e2] > 0 then
      m.sq_cool[e2] := o.sq_cool[e2] - 1;
      if o.sq_cool[e2] = 1 & !o.sq[e2].valid then
        ClearSq(m.sq[e2]);
      end;
    end;
  end;
  for c2: csbi_t do
    if o.csb_cool[c2] > 0 then
      m.csb_cool[c2] := o.csb_cool[c2] - 1;
      if o.csb_cool[c2] = 1 then
        ClearCsb(m.csb[c2]);
        for d: csbi_t do
          m.csb_age[c2][d] := false;
          m.csb_age[d][c2] := false;
        end;
      end;
    end;
  end;

  -- L1D memory side
  switch mem_ev
  case M_WRITE:
    c := OldestOpen(o);
    wrote := c;
    m.csb[c].open := false;
    for h: half_t do
      if o.csb[c].mask[h] then
        m.mem[h] := o.csb[c].val[h];
      end;
    end;
    for s: op_t do
      if o.csb[c].ops[s] then
        m.perf[s] := true;
      end;
    end;
  case M_DONE:
    c := OldestSent(o);
    for s: op_t do
      if o.csb[c].ops[s] then
        assert o.perf[s] "store freed from the CSB without being written";
      end;
    end;
    m.csb[c].valid := false;
    m.csb_cool[c] := REUSE_DELAY;
    if REUSE_DELAY = 0 then
      ClearCsb(m.csb[c]);
      for d: csbi_t do
        m.csb_age[c][d] := false;
        m.csb_age[d][c] := false;
      end;
    end;
  case M_EXT:
    m.ext_left := false;
    m.copy := false;
    for h: half_t do
      m.mem[h] := EXT;
    end;
  case M_OFFER:
    m.mshr.offered := true;
    m.mshr.val := o.mem;
    m.copy := true;
    i := o.mshr.lq;
    if o.mshr.live & o.lq[i].valid then
      m.mshr.bad := !SameValue(o.lq[i].op, o.mem, Expected(o, o.lq[i].op));
    end;
  case M_FILL:
    i := o.mshr.lq;
    filled := i;
    if o.mshr.offered then
      v := o.mshr.val;
    else
      v := o.mem;
      m.copy := true;
    end;
    assert o.owed[i] | !OWED_BIT "miss data for an index that owes no response";
    m.owed[i] := false;
    if o.lq[i].valid & o.lq[i].st = W_MISS then
      if o.lq[i].drop then
        m.lq[i].st := W_READY;
        m.lq[i].drop := false;
        m.lq[i].sfin := false;
      else
        assert o.mshr.live "miss data of a killed load written back";
        m.lq[i].st := W_DONE;
        m.lq[i].val := v;
        m.lq[i].fwdop := NOPS;
        if o.mshr.offered then
          m.lq[i].bad := o.mshr.bad;
        else
          m.lq[i].bad := !SameValue(o.lq[i].op, v, Expected(o, o.lq[i].op));
        end;
      end;
    end;
    m.mshr.busy := false;
    m.mshr.young := false;
    undefine m.mshr.lq;
    m.mshr.offered := false;
    undefine m.mshr.val;
    m.mshr.bad := false;
    m.mshr.live := false;
    free := true;
  else
  end;

  -- invalidation search
  if mem_ev = M_EXT then
    best := NOPS;
    for i2: lqi_t do
      if o.lq[i2].valid & !Exempt(o, i2, r0, r1) then
        if L4_IS_DONE & o.l4.valid & o.l4.lq = i2 & o.l4.out = W_DONE then
          if o.lq[i2].op < best then
            best := o.lq[i2].op;
          end;
        elsif o.lq[i2].sfin &
              (o.lq[i2].st = W_PIPE | (o.lq[i2].st = W_MISS & INV_DROPS_MISS)) then
          m.lq[i2].drop := true;
        elsif o.lq[i2].st = W_DONE & o.lq[i2].op < best then
          best := o.lq[i2].op;
        end;

        if o.lq[i2].st = W_DONE |
           (o.lq[i2].st = W_MISS & o.mshr.busy & o.mshr.offered & o.mshr.lq = i2) |
           (o.l3.valid & o.l3.lq = i2) | (o.l4.valid & o.l4.lq = i2) then
          m.lq[i2].stale := true;
        end;
      end;
    end;
    if best < m.flush_req then
      m.flush_req := best;
    end;
  end;

  -- store data port
  if st_ev >= SQN & st_ev < 2 * SQN then
    m.sq[st_ev - SQN].dv := true;
  end;

  -- S3 violation report
  if o.s3.valid then
    m.sq[o.s3.sq].adone := true;
    if o.s3.victim < m.flush_req then
      m.flush_req := o.s3.victim;
    end;
  end;

  -- S2 violation search
  ClearSStage(m.s3);
  if o.s2.valid then
    sop := o.sq[o.s2.sq].op;
    k := SqMask(sop);
    best := NOPS;
    for i2: lqi_t do
      if o.lq[i2].valid & o.lq[i2].sfin & o.lq[i2].op > sop &
         Overlap(MaskOf(o.lq[i2].op), k) then
        sv := NOPS;
        if o.lq[i2].st = W_DONE then
          sv := o.lq[i2].fwdop;
        end;
        if (sv = NOPS | sv <= sop) & o.lq[i2].op < best then
          best := o.lq[i2].op;
        end;
      end;
    end;
    if L2_BYPASS & o.l2.valid & !o.l2.tlbmiss then
      ldop := o.lq[o.l2.lq].op;
      if ldop > sop & Overlap(MaskOf(ldop), k) & ldop < best then
        best := ldop;
      end;
    end;
    m.s3.valid := true;
    m.s3.sq := o.s2.sq;
    m.s3.victim := best;
  end;

  -- S1 address write and S0 issue
  ClearSStage(m.s2);
  if o.s1.valid then
    m.sq[o.s1.sq].av := true;
    m.s2 := o.s1;
  end;
  ClearSStage(m.s1);
  if st_ev < SQN then
    m.s1.valid := true;
    m.s1.sq := st_ev;
    m.s1.victim := NOPS;
    m.sq[st_ev].issued := true;
  end;

  -- L4 writeback or park
  ClearStage(m.l4);
  if o.l4.valid then
    i := o.l4.lq;
    w := o.l4.out;
    if o.lq[i].drop & w != W_MISS then
      w := W_READY;
      m.lq[i].drop := false;
    end;
    if w = W_DONE then
      m.lq[i].st := W_DONE;
      m.lq[i].val := o.l4.val;
      if isundefined(o.l4.fwdop) then
        m.lq[i].fwdop := NOPS;
      else
        m.lq[i].fwdop := o.l4.fwdop;
      end;
      m.lq[i].bad := o.l4.bad;
    else
      -- park only if the wake event has not been seen already
      if SEEN_BITS & w = W_TLB & (o.l4.refill | refill) then
        w := W_READY;
      end;
      if SEEN_BITS & w = W_MSHR & (o.l4.free | free) then
        w := W_READY;
      end;
      if MISS_RETEST & w = W_MISS & (filled = i | !o.owed[i]) then
        w := W_READY;
        m.lq[i].drop := false;
      end;
      Park(m.lq[i], w);
      if w = W_DEP | w = W_DATA | w = W_SQ then
        m.lq[i].wsq := o.l4.wsq;
      end;
      if w = W_CSB then
        m.lq[i].wcsb := o.l4.wcsb;
      end;
    end;
  end;

  -- L3 L1D response and outcome
  if o.l3.valid then
    m.l4 := o.l3;
    m.l4.refill := o.l3.refill | refill;
    m.l4.free := o.l3.free | free;
    i := o.l3.lq;
    ldop := o.lq[i].op;
    k := MaskOf(ldop);
    undefine m.l4.val;
    undefine m.l4.fwdop;
    undefine m.l4.wsq;
    m.l4.bad := false;

    -- a miss takes the MSHR whatever the outcome
    if o.l3.req & !o.copy & !o.mshr.busy then
      m.mshr.busy := true;
      m.mshr.young := true;
      m.mshr.lq := i;
      m.mshr.offered := false;
      m.mshr.live := true;
      m.owed[i] := true;
    end;

    if o.l3.tlbmiss then
      m.l4.out := W_TLB;
    elsif o.l3.depw then
      m.l4.out := W_DEP;
      m.l4.wsq := o.lq[i].dep;
    elsif o.l3.splitw != SQN then
      m.l4.out := W_SQ;
      m.l4.wsq := o.l3.wsq;
    elsif o.l3.sel != SQN then
      e := o.l3.sel;
      if Covers(SqMask(o.sq[e].op), k) then
        if o.sq[e].dv then
          m.l4.out := W_DONE;
          for h: half_t do
            if k[h] then
              m.l4.val[h] := o.sq[e].op + 1;
            end;
          end;
          m.l4.fwdop := o.sq[e].op;
        else
          m.l4.out := W_DATA;
          m.l4.wsq := o.sq[e].ptr;
        end;
      else
        m.l4.out := W_SQ;
        m.l4.wsq := o.sq[e].ptr;
      end;
    elsif o.l3.csel != CSBN then
      c := o.l3.csel;
      if Covers(o.csb[c].mask, k) then
        m.l4.out := W_DONE;
        for h: half_t do
          if k[h] then
            m.l4.val[h] := o.csb[c].val[h];
          end;
        end;
      else
        m.l4.out := W_CSB;
        m.l4.wcsb := c;
      end;
    elsif !o.l3.req then
      m.l4.out := W_OWED;
    elsif o.copy then
      m.l4.out := W_DONE;
      for h: half_t do
        if k[h] then
          m.l4.val[h] := o.mem[h];
        end;
      end;
    elsif o.mshr.busy & o.mshr.lq != i then
      m.l4.out := W_MSHR;
    else
      m.l4.out := W_MISS;
    end;

    -- either end of the search window is a valid ordering point
    if m.l4.out = W_DONE then
      m.l4.bad := !SameValue(ldop, m.l4.val, Expected(o, ldop)) &
                  !SameValue(ldop, m.l4.val, o.l3.exp);
    end;
    undefine m.l4.exp;
    if o.l3.drop then
      if m.l4.out = W_MISS then
        m.lq[i].drop := true;
      else
        m.l4.out := W_READY;
        undefine m.l4.val;
        undefine m.l4.fwdop;
        m.l4.bad := false;
      end;
    end;
    m.l4.drop := false;
    for e2: sqi_t do
      m.l4.smatch[e2] := false;
      undefine m.l4.sop[e2];
    end;
    for c2: csbi_t do
      m.l4.cmatch[c2] := false;
    end;
    undefine m.l4.sel;
    undefine m.l4.csel;
    m.l4.depw := false;
    undefine m.l4.splitw;
    m.l4.req := false;
    m.l4.tlbmiss := false;
  end;

  -- L2 search stage 2
  ClearStage(m.l3);
  if o.l2.valid then
    m.l3 := o.l2;
    m.l3.refill := o.l2.refill | refill;
    m.l3.free := o.l2.free | free;
    i := o.l2.lq;
    ldop := o.lq[i].op;
    if mem_ev = M_EXT & !Exempt(o, i, r0, r1) then
      m.l3.drop := true;
    end;

    m.l3.sel := SQN;
    for e2: sqi_t do
      if o.l2.smatch[e2] then
        if o.l2.sop[e2] < ldop then
          if m.l3.sel = SQN then
            m.l3.sel := e2;
          elsif o.l2.sop[e2] > o.l2.sop[m.l3.sel] then
            m.l3.sel := e2;
          end;
        end;
      end;
    end;
    m.l3.csel := CSBN;
    for c2: csbi_t do
      if o.l2.cmatch[c2] then
        if m.l3.csel = CSBN then
          m.l3.csel := c2;
        elsif o.csb_age[m.l3.csel][c2] then
          m.l3.csel := c2;
        end;
      end;
    end;

    m.l3.depw := false;
    if o.lq[i].depv then
      if SqLive(o, o.lq[i].dep) then
        if !SetResolved(o, SqIdx(o.lq[i].dep)) &
           (!LFST_AGE_CHECK | o.sq[SqIdx(o.lq[i].dep)].op < ldop) then
          m.l3.depw := true;
        end;
      end;
    end;

    if SPLIT_WAIT & !SPLIT_AT_S1 then
      for e2: sqi_t do
        if o.sq[e2].valid then
          if SplitOf(o.sq[e2].op) & o.sq[e2].op < ldop then
            m.l3.splitw := e2;
            m.l3.wsq := o.sq[e2].ptr;
          end;
        end;
      end;
    end;

    if !o.l2.tlbmiss then
      m.lq[i].sfin := true;
    end;
  end;

  -- L1 DTLB, L1D request and search stage 1
  ClearStage(m.l2);
  if o.l1.valid then
    m.l2 := o.l1;
    m.l2.refill := o.l1.refill | refill;
    m.l2.free := o.l1.free | free;
    i := o.l1.lq;
    ldop := o.lq[i].op;
    k := MaskOf(ldop);
    m.l2.exp := Expected(o, ldop);
    m.l2.tlbmiss := ctl_ev = C_TLB_MISS;
    if m.l2.tlbmiss then
      m.tlb_left := false;
      m.tlb_pend := true;
    end;
    m.l2.req := !m.l2.tlbmiss & !(OWED_BIT & o.owed[i]);
    for e2: sqi_t do
      m.l2.smatch[e2] := false;
      if o.sq[e2].valid & o.sq[e2].av then
        if Overlap(SqMask(o.sq[e2].op), k) then
          m.l2.smatch[e2] := true;
          m.l2.sop[e2] := o.sq[e2].op;
        end;
      end;
    end;
    for c2: csbi_t do
      m.l2.cmatch[c2] := false;
      if o.csb[c2].valid then
        m.l2.cmatch[c2] := Overlap(o.csb[c2].mask, k);
      end;
    end;

    -- older split store, from the SQ state of the overlap compare
    m.l2.splitw := SQN;
    if SPLIT_WAIT & SPLIT_AT_S1 then
      for e2: sqi_t do
        if o.sq[e2].valid & o.sq[e2].av then
          if SplitOf(o.sq[e2].op) & o.sq[e2].op < ldop then
            m.l2.splitw := e2;
            m.l2.wsq := o.sq[e2].ptr;
          end;
        end;
      end;
    end;
  end;
  if refill then
    m.tlb_pend := false;
  end;

  -- L0 replay ahead of issue
  ClearStage(m.l1);
  ready := LQN;
  for i2: lqi_t do
    if o.lq[i2].valid & o.lq[i2].st = W_READY then
      if ready = LQN then
        ready := i2;
      elsif o.lq[i2].op < o.lq[ready].op then
        ready := i2;
      end;
    end;
  end;
  if ready = LQN then
    ready := ld_ev;
  end;
  if ready != LQN then
    m.l1.valid := true;
    m.l1.lq := ready;
    m.l1.refill := refill;
    m.l1.free := free;
    m.lq[ready].st := W_PIPE;
    m.lq[ready].bad := false;
    m.lq[ready].stale := false;
    undefine m.lq[ready].val;
    undefine m.lq[ready].fwdop;
  end;

  -- wake of parked loads
  for i2: lqi_t do
    if o.lq[i2].valid then
      w := o.lq[i2].st;
      switch w
      case W_DEP:
        if !SqLive(o, o.lq[i2].wsq) then
          w := W_READY;
        elsif SetResolved(o, SqIdx(o.lq[i2].wsq)) then
          w := W_READY;
        end;
      case W_DATA:
        if !SqLive(o, o.lq[i2].wsq) then
          w := W_READY;
        elsif o.sq[SqIdx(o.lq[i2].wsq)].dv then
          w := W_READY;
        end;
      case W_SQ:
        if !SqLive(o, o.lq[i2].wsq) then
          w := W_READY;
        end;
      case W_CSB:
        if !o.csb[o.lq[i2].wcsb].valid then
          w := W_READY;
        end;
      case W_TLB:
        if refill then
          w := W_READY;
        end;
      case W_MSHR:
        if free then
          w := W_READY;
        end;
      case W_OWED:
        if !o.owed[i2] then
          w := W_READY;
        end;
      else
      end;
      if w = W_READY & o.lq[i2].st != W_READY then
        m.lq[i2].st := W_READY;
        undefine m.lq[i2].wsq;
        undefine m.lq[i2].wcsb;
      end;
    end;
  end;

  -- LFST cleaning
  if LFST_CLEAN & o.lfst.valid then
    if !SqLive(o, o.lfst.ptr) then
      m.lfst.valid := false;
      undefine m.lfst.ptr;
    elsif SetResolved(o, SqIdx(o.lfst.ptr)) then
      m.lfst.valid := false;
      undefine m.lfst.ptr;
    end;
  end;

  -- SQ head to CSB, one store a cycle
  e := SqIdx(o.sq_head);
  if o.sq[e].valid & o.sq[e].committed then
    c := Youngest(o);
    if c != CSBN then
      if !o.csb[c].open | (c = wrote & MERGE_SKIPS_WRITE) then
        c := CSBN;
      end;
    end;
    if c = CSBN then
      for c2: csbi_t do
        if c = CSBN & !o.csb[c2].valid & o.csb_cool[c2] = 0 then
          c := c2;
        end;
      end;
      if c != CSBN then
        ClearCsb(m.csb[c]);
        m.csb[c].valid := true;
        m.csb[c].open := true;
        for d: csbi_t do
          m.csb_age[c][d] := false;
          m.csb_age[d][c] := d != c & CsbHeld(o, d);
        end;
      end;
    end;
    if c != CSBN then
      k := MaskOf(o.sq[e].op);
      for h: half_t do
        if k[h] then
          m.csb[c].mask[h] := true;
          m.csb[c].val[h] := o.sq[e].op + 1;
        end;
      end;
      m.csb[c].ops[o.sq[e].op] := true;
      m.sq[e].valid := false;
      m.sq_cool[e] := REUSE_DELAY;
      if REUSE_DELAY = 0 then
        ClearSq(m.sq[e]);
      end;
      m.sq_head := (o.sq_head + 1) % (2 * SQN);
    end;
  end;

  -- ROB retire, up to two a cycle
  if SPLIT_SEARCH_FIRST & o.head_op < nops & !r0 then
    ex := SqOf(o, o.head_op);
    if ex != SQN then
      if SplitOf(o.head_op) & o.sq[ex].av & o.sq[ex].dv & o.sq[ex].adone &
         !o.sq[ex].hsdone & !(o.wrong & o.head_op >= o.br_at) & o.head_op < f then
        HeadSearch(o, o.head_op);
        m.sq[ex].hsdone := true;
      end;
    end;
  end;
  if r0 then
    Retire(o, o.head_op);
  end;
  if r1 then
    Retire(o, o.head_op + 1);
  end;

  -- kill, then walk the tails back a cycle later
  if f != NOPS then
    Kill(m, f);
    if m.wrong & f = m.br_at then
      m.wrong := false;
    end;
    m.next_op := f;
    if m.flush_req >= f then
      m.flush_req := NOPS;
    end;
  end;
  m.walk := f != NOPS;
  if o.walk then
    m.lq_tail := m.lq_head;
    for j: 0..LQN-1 do
      if m.lq[(m.lq_head + j) % LQN].valid then
        m.lq_tail := (m.lq_head + j + 1) % (2 * LQN);
      end;
    end;
    m.sq_tail := m.sq_head;
    for j: 0..SQN-1 do
      if m.sq[(m.sq_head + j) % SQN].valid then
        m.sq_tail := (m.sq_head + j + 1) % (2 * SQN);
      end;
    end;
  end;

  -- D1 store-set lookup
  for i2: lqi_t do
    if o.lq[i2].valid & o.lq[i2].d1 & m.lq[i2].valid then
      m.lq[i2].d1 := false;
      if InSetOf(o.wrong, o.lq[i2].op) & o.lfst.valid then
        m.lq[i2].depv := true;
        m.lq[i2].dep := o.lfst.ptr;
      end;
    end;
  end;
  for e2: sqi_t do
    if o.sq[e2].valid & o.sq[e2].d1 & (m.sq[e2].valid | !LFST_DROP_KILL) then
      if m.sq[e2].valid then
        m.sq[e2].d1 := false;
        if InSetOf(o.wrong, o.sq[e2].op) & o.lfst.valid then
          m.sq[e2].predv := true;
          m.sq[e2].pred := o.lfst.ptr;
        end;
      end;
      if InSetOf(o.wrong, o.sq[e2].op) then
        m.lfst.valid := true;
        m.lfst.ptr := o.sq[e2].ptr;
      end;
    end;
  end;

  -- D0 allocation, held in flush and walk-back
  if !o.walk & (f = NOPS | !FLUSH_HOLDS_D0) & o.next_op < nops then
    if KindOfPath(o.wrong, o.next_op) = K_LD then
      i := o.lq_tail % LQN;
      if LqCount(o) < LQN & !m.lq[i].valid then
        ClearLq(m.lq[i]);
        m.lq[i].valid := true;
        m.lq[i].op := o.next_op;
        m.lq[i].st := W_NEW;
        m.lq[i].d1 := true;
        m.lq_tail := (o.lq_tail + 1) % (2 * LQN);
        if f = NOPS then
          m.next_op := o.next_op + 1;
        end;
      end;
    else
      e := o.sq_tail % SQN;
      if SqCount(o) < SQN & !m.sq[e].valid & o.sq_cool[e] = 0 then
        ClearSq(m.sq[e]);
        m.sq[e].valid := true;
        m.sq[e].op := o.next_op;
        m.sq[e].ptr := o.sq_tail;
        m.sq[e].d1 := true;
        m.sq_tail := (o.sq_tail + 1) % (2 * SQN);
        if f = NOPS then
          m.next_op := o.next_op + 1;
        end;
      end;
    end;
  end;
end;
end;

-- ===========================================================================
-- Properties
-- ===========================================================================

function AllDone(): boolean;
begin
  return m.head_op = nops & m.next_op = nops & SqCount(m) = 0 &
         CsbCount(m) = 0 & !m.mshr.busy;
end;

invariant "operation held by two queue entries"
  forall a: lqi_t do forall b: lqi_t do
    (a != b & m.lq[a].valid & m.lq[b].valid) -> m.lq[a].op != m.lq[b].op
  end end &
  forall a: sqi_t do forall b: sqi_t do
    (a != b & m.sq[a].valid & m.sq[b].valid) -> m.sq[a].op != m.sq[b].op
  end end;

invariant "queue entry for an operation not in flight"
  forall a: lqi_t do
    m.lq[a].valid -> (m.lq[a].op >= m.head_op & m.lq[a].op < m.next_op)
  end &
  forall a: sqi_t do
    (m.sq[a].valid & !m.sq[a].committed) ->
      (m.sq[a].op >= m.head_op & m.sq[a].op < m.next_op)
  end;

invariant "operation in flight without a queue entry"
  m.walk | m.flush_req != NOPS |
  forall x: op_t do
    (x >= m.head_op & x < m.next_op) ->
      (KindOf(x) = K_LD & LqOf(m, x) != LQN) |
      (KindOf(x) = K_ST & SqOf(m, x) != SQN)
  end;

invariant "load waits on a store younger than itself"
  forall a: lqi_t do
    (m.lq[a].valid & m.lq[a].st = W_DEP) ->
      (!SqLive(m, m.lq[a].wsq) | m.sq[SqIdx(m.lq[a].wsq)].op < m.lq[a].op)
  end;

liveness "every operation retires and the queues drain"
  AllDone();
