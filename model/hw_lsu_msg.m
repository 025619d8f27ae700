-- ===========================================================================
-- hw_lsu_msg.m   Two-hart LSU and L1D message model
-- ===========================================================================

const
  BUILD_TSO         : false;

  -- Ordering rules. Setting one to false reproduces the case that needs it.
  RESV_AT_ACCEPT    : true;
  LR_CHECKS_MARKS   : true;
  LATE_CHECKS_MARKS : true;
  DONE_BEFORE_INV   : true;
  INV_DROPS_MISS    : true;
  HEAD_EXEMPT       : true;

  NHART             : 2;
  NADDR             : 2;
  NOPS              : 3;
  NCSB              : 4;
  NTIME             : 7;

type
  hart_t  : 0..NHART-1;
  addr_t  : 0..NADDR-1;
  slot_t  : 0..NOPS-1;
  head_t  : 0..NOPS;
  csb_t   : 0..NCSB-1;
  rank_t  : 0..NCSB;
  value_t : 0..NHART*NOPS;
  time_t  : 0..NTIME;
  stime_t : -1..NTIME;

  kind_t  : enum { K_NONE, K_LOAD, K_STORE, K_FENCE, K_LR, K_SC };
  test_t  : enum { T_MP, T_MP_3, T_MP_FENCE, T_SB, T_SB_FENCE, T_LB, T_CORR,
                   T_LR_LOAD, T_LR_SC, T_LR_SC_2, T_2_2W, T_STALE_FWD,
                   T_DRAIN, T_DRAIN_WW };
  state_t : enum { O_IDLE, O_PIPE, O_MISS, O_DONE, O_SENT, O_COMMIT, O_CSB,
                   O_GONE, O_RETIRED };

  inst_t : record
    kind : kind_t;
    addr : addr_t;
    pr   : boolean;
    pw   : boolean;
    sr   : boolean;
    sw   : boolean;
  end;

  op_t : record
    st      : state_t;
    val     : value_t;
    fwd     : boolean;
    fwdperf : boolean;
    drop    : boolean;
    mark    : boolean;
    wt      : time_t;
    ok      : boolean;
  end;

  fill_t : record
    pending : boolean;
    ready   : boolean;
    val     : value_t;
    live    : boolean;
  end;

  csb_entry_t : record
    valid   : boolean;
    sent    : boolean;
    ready   : boolean;
    addr    : addr_t;
    val     : value_t;
    rank    : rank_t;
    members : array [slot_t] of boolean;
  end;

  -- accepted L1D write, kept in acceptance order
  l1d_wr_t : record
    valid   : boolean;
    id      : csb_t;
    addr    : addr_t;
    val     : value_t;
    perf    : boolean;
    members : array [slot_t] of boolean;
  end;

  atom_rsp_t : record
    valid : boolean;
    val   : value_t;
    ok    : boolean;
  end;

  resv_t : record
    valid : boolean;
    addr  : addr_t;
  end;

var
  test     : test_t;
  prog     : array [hart_t] of array [slot_t] of inst_t;
  op       : array [hart_t] of array [slot_t] of op_t;
  head     : array [hart_t] of head_t;
  owed     : array [hart_t] of array [slot_t] of boolean;
  fill     : array [hart_t] of array [slot_t] of fill_t;
  csb      : array [hart_t] of array [csb_t] of csb_entry_t;
  wr       : array [hart_t] of array [csb_t] of l1d_wr_t;
  atom_rsp : array [hart_t] of atom_rsp_t;
  resv     : array [hart_t] of resv_t;
  copy     : array [hart_t] of array [addr_t] of boolean;
  mem      : array [addr_t] of value_t;
  now      : time_t;
  lr_addr  : array [hart_t] of addr_t;
  lr_lost  : array [hart_t] of boolean;

-- ===========================================================================
-- Program setup
-- ===========================================================================

procedure SetOp(h: hart_t; s: slot_t; k: kind_t; a: addr_t);
begin
  prog[h][s].kind := k;
  prog[h][s].addr := a;
  prog[h][s].pr := false;
  prog[h][s].pw := false;
  prog[h][s].sr := false;
  prog[h][s].sw := false;
end;

procedure SetFence(h: hart_t; s: slot_t; pr: boolean; pw: boolean;
                   sr: boolean; sw: boolean);
begin
  SetOp(h, s, K_FENCE, 0);
  prog[h][s].pr := pr;
  prog[h][s].pw := pw;
  prog[h][s].sr := sr;
  prog[h][s].sw := sw;
end;

procedure LoadTest(t: test_t);
begin
  for h: hart_t do
    for s: slot_t do
      SetOp(h, s, K_NONE, 0);
    end;
  end;

  switch t
  case T_MP:
    SetOp(0, 0, K_STORE, 0); SetOp(0, 1, K_STORE, 1);
    SetOp(1, 0, K_LOAD, 1);  SetOp(1, 1, K_LOAD, 0);
  case T_MP_3:
    SetOp(0, 0, K_STORE, 0); SetOp(0, 1, K_STORE, 1);
    SetOp(1, 0, K_LOAD, 1);  SetOp(1, 1, K_LOAD, 0);
    SetOp(1, 2, K_LOAD, 1);
  case T_MP_FENCE:
    SetOp(0, 0, K_STORE, 0); SetFence(0, 1, false, true, false, true);
    SetOp(0, 2, K_STORE, 1);
    SetOp(1, 0, K_LOAD, 1);  SetFence(1, 1, true, false, true, false);
    SetOp(1, 2, K_LOAD, 0);
  case T_SB:
    SetOp(0, 0, K_STORE, 0); SetOp(0, 1, K_LOAD, 1);
    SetOp(1, 0, K_STORE, 1); SetOp(1, 1, K_LOAD, 0);
  case T_SB_FENCE:
    SetOp(0, 0, K_STORE, 0); SetFence(0, 1, true, true, true, true);
    SetOp(0, 2, K_LOAD, 1);
    SetOp(1, 0, K_STORE, 1); SetFence(1, 1, true, true, true, true);
    SetOp(1, 2, K_LOAD, 0);
  case T_LB:
    SetOp(0, 0, K_LOAD, 0);  SetOp(0, 1, K_STORE, 1);
    SetOp(1, 0, K_LOAD, 1);  SetOp(1, 1, K_STORE, 0);
  case T_CORR:
    SetOp(0, 0, K_STORE, 0); SetOp(0, 1, K_STORE, 0);
    SetOp(1, 0, K_LOAD, 0);  SetOp(1, 1, K_LOAD, 0);
  case T_LR_LOAD:
    SetOp(0, 0, K_STORE, 0);
    SetOp(1, 0, K_LR, 0);    SetOp(1, 1, K_LOAD, 0);
  case T_LR_SC:
    SetOp(0, 0, K_STORE, 0);
    SetOp(1, 0, K_LR, 0);    SetOp(1, 1, K_SC, 0);
  case T_LR_SC_2:
    SetOp(0, 0, K_LR, 0);    SetOp(0, 1, K_SC, 0);
    SetOp(1, 0, K_LR, 0);    SetOp(1, 1, K_SC, 0);
  case T_2_2W:
    SetOp(0, 0, K_STORE, 0); SetOp(0, 1, K_STORE, 1);
    SetOp(1, 0, K_STORE, 1); SetOp(1, 1, K_STORE, 0);
  case T_STALE_FWD:
    SetOp(0, 0, K_STORE, 0); SetOp(0, 1, K_LOAD, 1);
    SetOp(0, 2, K_LOAD, 0);
    SetOp(1, 0, K_STORE, 0); SetFence(1, 1, false, true, false, true);
    SetOp(1, 2, K_STORE, 1);
  case T_DRAIN:
    SetOp(0, 0, K_STORE, 0); SetOp(0, 1, K_STORE, 1);
    SetOp(0, 2, K_STORE, 0);
    SetOp(1, 0, K_LOAD, 1);  SetOp(1, 1, K_LOAD, 0);
  case T_DRAIN_WW:
    SetOp(0, 0, K_STORE, 0); SetOp(0, 1, K_STORE, 1);
    SetOp(0, 2, K_STORE, 0);
    SetOp(1, 0, K_STORE, 0); SetOp(1, 1, K_STORE, 1);
  end;
end;

-- ===========================================================================
-- Helpers
-- ===========================================================================

function StoreId(h: hart_t; s: slot_t): value_t;
begin
  return h * NOPS + s + 1;
end;

function IsStore(h: hart_t; s: slot_t): boolean;
begin
  return prog[h][s].kind = K_STORE | prog[h][s].kind = K_SC;
end;

function IsRead(h: hart_t; s: slot_t): boolean;
begin
  return prog[h][s].kind = K_LOAD | prog[h][s].kind = K_LR;
end;

function WriteTime(v: value_t): time_t;
begin
  if v = 0 then
    return 0;
  end;
  return op[(v - 1) / NOPS][(v - 1) % NOPS].wt;
end;

function NextWrite(a: addr_t; t: time_t): time_t;
var best: time_t;
begin
  best := NTIME;
  for h: hart_t do
    for s: slot_t do
      if IsStore(h, s) & prog[h][s].addr = a & !isundefined(op[h][s].wt) then
        if op[h][s].wt > t & op[h][s].wt < best then
          best := op[h][s].wt;
        end;
      end;
    end;
  end;
  return best;
end;

function CsbEmpty(h: hart_t): boolean;
begin
  for e: csb_t do
    if csb[h][e].valid then
      return false;
    end;
  end;
  return true;
end;

function CsbCount(h: hart_t): rank_t;
var n: rank_t;
begin
  n := 0;
  for e: csb_t do
    if csb[h][e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function CommittedInSq(h: hart_t): boolean;
begin
  for s: slot_t do
    if op[h][s].st = O_COMMIT then
      return true;
    end;
  end;
  return false;
end;

-- A performed write holds its line until the done response is delivered.
function DonePending(h: hart_t; a: addr_t): boolean;
begin
  for k: csb_t do
    if wr[h][k].valid & wr[h][k].perf & wr[h][k].addr = a then
      return true;
    end;
  end;
  return false;
end;

function WritesOutstanding(h: hart_t): boolean;
begin
  return wr[h][0].valid;
end;

-- store t already in a write that the L1D has accepted
function StoreAccepted(h: hart_t; t: slot_t): boolean;
begin
  if op[h][t].st = O_GONE then
    return true;
  end;
  for k: csb_t do
    if wr[h][k].valid & wr[h][k].members[t] then
      return true;
    end;
  end;
  return false;
end;

function Barred(h: hart_t; s: slot_t): boolean;
begin
  for t: slot_t do
    if t < s & op[h][t].st != O_RETIRED then
      if prog[h][t].kind = K_FENCE & prog[h][t].sr then
        return true;
      end;
      if BUILD_TSO & (prog[h][t].kind = K_LR | prog[h][t].kind = K_SC) then
        return true;
      end;
    end;
  end;
  return false;
end;

function OlderScBlocks(h: hart_t; s: slot_t): boolean;
begin
  for t: slot_t do
    if t < s & prog[h][t].kind = K_SC & op[h][t].st != O_RETIRED &
       prog[h][t].addr = prog[h][s].addr then
      return true;
    end;
  end;
  return false;
end;

-- forwarding source
function FwdSource(h: hart_t; s: slot_t): head_t;
var src: head_t;
begin
  src := NOPS;
  for t: slot_t do
    if t < s & prog[h][t].kind = K_STORE & prog[h][t].addr = prog[h][s].addr then
      src := t;
    end;
  end;
  if src != NOPS then
    if op[h][src].st = O_GONE then
      return NOPS;
    end;
  end;
  return src;
end;

-- ===========================================================================
-- Squash and invalidation
-- ===========================================================================

procedure ResetOp(h: hart_t; s: slot_t);
begin
  op[h][s].st := O_IDLE;
  undefine op[h][s].val;
  op[h][s].fwd := false;
  op[h][s].fwdperf := false;
  op[h][s].drop := false;
  op[h][s].mark := false;
  undefine op[h][s].wt;
  undefine op[h][s].ok;
end;

procedure Squash(h: hart_t; s: slot_t);
begin
  for t: slot_t do
    if t >= s then
      assert op[h][t].st != O_COMMIT & op[h][t].st != O_CSB &
             op[h][t].st != O_GONE & op[h][t].st != O_SENT
             "squash reached a committed or performed operation";
      if op[h][t].st = O_MISS then
        fill[h][t].live := false;
      end;
      ResetOp(h, t);
    end;
  end;
  resv[h].valid := false;
  undefine resv[h].addr;
end;

-- older read squashes younger marked loads
procedure CheckMarks(h: hart_t; s: slot_t);
var victim: head_t;
begin
  victim := NOPS;
  for t: slot_t do
    if victim = NOPS & t > s & prog[h][t].kind = K_LOAD &
       prog[h][t].addr = prog[h][s].addr &
       op[h][t].st = O_DONE & op[h][t].mark then
      victim := t;
    end;
  end;
  if victim != NOPS then
    Squash(h, victim);
  end;
end;

procedure LsuInval(h: hart_t; a: addr_t);
var victim: head_t;
begin
  if resv[h].valid then
    if resv[h].addr = a then
      resv[h].valid := false;
      undefine resv[h].addr;
    end;
  end;

  victim := NOPS;
  for s: slot_t do
    if prog[h][s].kind = K_LOAD & prog[h][s].addr = a &
       (s != head[h] | !HEAD_EXEMPT) then
      if op[h][s].st = O_PIPE | (op[h][s].st = O_MISS & INV_DROPS_MISS) then
        op[h][s].drop := true;
      elsif op[h][s].st = O_DONE then
        if BUILD_TSO then
          if victim = NOPS then
            victim := s;
          end;
        else
          op[h][s].mark := true;
        end;
      end;
    end;
  end;
  if victim != NOPS then
    Squash(h, victim);
  end;
end;

-- One write reaches memory. The other hart loses its copy at once.
procedure Perform(h: hart_t; a: addr_t; v: value_t);
begin
  now := now + 1;
  mem[a] := v;
  copy[h][a] := true;
  for o: hart_t do
    if o != h then
      if !isundefined(lr_addr[o]) then
        if lr_addr[o] = a then
          lr_lost[o] := true;
        end;
      end;
      if copy[o][a] then
        copy[o][a] := false;
        LsuInval(o, a);
      end;
    end;
  end;
end;

function WriteBlocked(h: hart_t; a: addr_t): boolean;
begin
  if !DONE_BEFORE_INV then
    return false;
  end;
  for o: hart_t do
    if o != h & DonePending(o, a) then
      return true;
    end;
  end;
  return false;
end;

-- ===========================================================================
-- Store order at perform
-- ===========================================================================

procedure CheckStoreOrder(h: hart_t; m: slot_t);
begin
  for t: slot_t do
    if t < m then
      if IsStore(h, t) & isundefined(op[h][t].wt) then
        assert !BUILD_TSO "RVTSO store made visible ahead of an older store";
        assert prog[h][t].addr != prog[h][m].addr
               "store made visible ahead of an older store to its address";
      end;
    end;
  end;
  for t: slot_t do
    if t < m & prog[h][t].kind = K_FENCE & prog[h][t].pw & prog[h][t].sw then
      for u: slot_t do
        if u < t & IsStore(h, u) then
          assert !isundefined(op[h][u].wt) "store passed a FENCE w,w";
        end;
      end;
    end;
  end;
end;

-- ===========================================================================
-- CSB drain and L1D writes
-- ===========================================================================

procedure FreeEntry(h: hart_t; e: csb_t);
begin
  csb[h][e].valid := false;
  csb[h][e].sent := false;
  csb[h][e].ready := false;
  undefine csb[h][e].addr;
  undefine csb[h][e].val;
  undefine csb[h][e].rank;
  for s: slot_t do
    csb[h][e].members[s] := false;
  end;
end;

procedure ClearWrite(h: hart_t; k: csb_t);
begin
  wr[h][k].valid := false;
  undefine wr[h][k].id;
  undefine wr[h][k].addr;
  undefine wr[h][k].val;
  wr[h][k].perf := false;
  for s: slot_t do
    wr[h][k].members[s] := false;
  end;
end;

-- Entries are ranked by age, the oldest at 0
function OlderUnsent(h: hart_t; e: csb_t; ready_only: boolean): boolean;
begin
  for f: csb_t do
    if csb[h][f].valid & !csb[h][f].sent & csb[h][f].rank < csb[h][e].rank &
       (csb[h][f].ready | !ready_only) then
      return true;
    end;
  end;
  return false;
end;

-- RVWMO passes older entries that are still held back, RVTSO waits for them
function SendCandidate(h: hart_t; e: csb_t): boolean;
begin
  if !csb[h][e].valid then
    return false;
  end;
  return !csb[h][e].sent & csb[h][e].ready & !OlderUnsent(h, e, !BUILD_TSO);
end;

-- The L1D checks the write and queues it behind the writes it holds
procedure L1dAccept(h: hart_t; e: csb_t);
var slot: rank_t; any: boolean;
begin
  any := false;
  for s: slot_t do
    if csb[h][e].members[s] then
      any := true;
      for t: slot_t do
        if t < s & prog[h][t].kind = K_STORE & !csb[h][e].members[t] &
           !StoreAccepted(h, t) then
          assert prog[h][t].addr != prog[h][s].addr
                 "write of a line sent ahead of an older store to that line";
          assert !BUILD_TSO "RVTSO write sent ahead of an older store";
        end;
      end;
    end;
  end;
  assert any "L1D write with an empty mask";

  slot := NCSB;
  for k: csb_t do
    if wr[h][k].valid then
      assert wr[h][k].id != e "L1D write with an ID that is still outstanding";
    elsif slot = NCSB then
      slot := k;
    end;
  end;
  assert slot != NCSB "L1D write with no room in the L1D";
  wr[h][slot].valid := true;
  wr[h][slot].id := e;
  wr[h][slot].addr := csb[h][e].addr;
  wr[h][slot].val := csb[h][e].val;
  wr[h][slot].perf := false;
  for s: slot_t do
    wr[h][slot].members[s] := csb[h][e].members[s];
  end;
end;

-- Same-line writes are performed in acceptance order, and all of them in RVTSO
function CanPerform(h: hart_t; k: csb_t): boolean;
begin
  if !wr[h][k].valid then
    return false;
  end;
  if wr[h][k].perf | WriteBlocked(h, wr[h][k].addr) then
    return false;
  end;
  for j: csb_t do
    if j < k & !wr[h][j].perf & (BUILD_TSO | wr[h][j].addr = wr[h][k].addr) then
      return false;
    end;
  end;
  return true;
end;

-- Done responses of one line leave in acceptance order
function CanAnswer(h: hart_t; k: csb_t): boolean;
begin
  if !wr[h][k].valid then
    return false;
  end;
  if !wr[h][k].perf then
    return false;
  end;
  for j: csb_t do
    if j < k & wr[h][j].addr = wr[h][k].addr then
      return false;
    end;
  end;
  return true;
end;

function HoldingEntries(h: hart_t; s: slot_t): rank_t;
var n: rank_t;
begin
  n := 0;
  for e: csb_t do
    if csb[h][e].valid & csb[h][e].members[s] then
      n := n + 1;
    end;
  end;
  return n;
end;

function WritesOfEntry(h: hart_t; e: csb_t): rank_t;
var n: rank_t;
begin
  n := 0;
  for k: csb_t do
    if wr[h][k].valid then
      if wr[h][k].id = e then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- ===========================================================================
-- Final checks
-- ===========================================================================

function AllDone(): boolean;
begin
  for h: hart_t do
    if head[h] != NOPS then
      if prog[h][head[h]].kind != K_NONE then
        return false;
      end;
    end;
    if CommittedInSq(h) | !CsbEmpty(h) | atom_rsp[h].valid then
      return false;
    end;
    for s: slot_t do
      if owed[h][s] then
        return false;
      end;
    end;
  end;
  return true;
end;

function ValueStart(h: hart_t; s: slot_t): time_t;
begin
  return WriteTime(op[h][s].val);
end;

function ReadsMemory(h: hart_t; s: slot_t): boolean;
begin
  return IsRead(h, s) & (!op[h][s].fwd | op[h][s].fwdperf);
end;

-- Each read is placed inside the lifetime of the value it returned, as
-- early as the order rules of the build allow. Times count performed writes.
function OrderOk(h: hart_t): boolean;
var
  rfloor : stime_t;
  wfloor : stime_t;
  rmax   : stime_t;
  wmax   : stime_t;
  laddr  : array [addr_t] of stime_t;
  start  : stime_t;
  stop   : stime_t;
  tau    : stime_t;
  a      : addr_t;
begin
  rfloor := 0;
  wfloor := -1;
  rmax := -1;
  wmax := 0;
  for b: addr_t do
    laddr[b] := -1;
  end;

  for s: slot_t do
    a := prog[h][s].addr;

    if ReadsMemory(h, s) then
      start := ValueStart(h, s);
      stop := NextWrite(a, start);
      tau := start;
      if rfloor > tau then tau := rfloor; end;
      if laddr[a] > tau then tau := laddr[a]; end;
      if tau >= stop then
        return false;
      end;
      laddr[a] := tau;
      if tau > rmax then rmax := tau; end;
      if BUILD_TSO then
        rfloor := tau;
        wfloor := rmax;
      end;
    end;

    if IsStore(h, s) & !isundefined(op[h][s].wt) then
      if op[h][s].wt <= wfloor | op[h][s].wt <= laddr[a] then
        return false;
      end;
      if op[h][s].wt > wmax then wmax := op[h][s].wt; end;
    end;

    if prog[h][s].kind = K_FENCE then
      if prog[h][s].pr & prog[h][s].sr & rmax > rfloor then
        rfloor := rmax;
      end;
      if prog[h][s].pw & prog[h][s].sr & wmax > rfloor then
        rfloor := wmax;
      end;
      if prog[h][s].pr & prog[h][s].sw & rmax > wfloor then
        wfloor := rmax;
      end;
    end;

    if BUILD_TSO & (prog[h][s].kind = K_LR | prog[h][s].kind = K_SC) &
       wmax > rfloor then
      rfloor := wmax;
    end;
  end;
  return true;
end;

-- own stores seen by later reads
function CoherenceOk(h: hart_t): boolean;
begin
  for s: slot_t do
    if IsRead(h, s) & !op[h][s].fwd then
      for t: slot_t do
        if t < s & IsStore(h, t) & prog[h][t].addr = prog[h][s].addr then
          if !isundefined(op[h][t].wt) then
            if ValueStart(h, s) < op[h][t].wt then
              return false;
            end;
          end;
        end;
      end;
    end;
  end;
  return true;
end;

function AtomicOk(h: hart_t): boolean;
var lr: head_t;
begin
  lr := NOPS;
  for s: slot_t do
    if prog[h][s].kind = K_LR then
      lr := s;
    end;
    if prog[h][s].kind = K_SC then
      if op[h][s].ok then
        if lr = NOPS then
          return false;
        end;
        if NextWrite(prog[h][s].addr, WriteTime(op[h][lr].val)) != op[h][s].wt then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function V(h: hart_t; s: slot_t): value_t;
begin
  return op[h][s].val;
end;

function OutcomeAllowed(): boolean;
begin
  switch test
  case T_MP:
    return !(BUILD_TSO & V(1, 0) != 0 & V(1, 1) = 0);
  case T_MP_3:
    return !(BUILD_TSO & V(1, 0) != 0 & V(1, 1) = 0) &
           !(V(1, 0) != 0 & V(1, 2) = 0);
  case T_MP_FENCE:
    return !(V(1, 0) != 0 & V(1, 2) = 0);
  case T_SB_FENCE:
    return !(V(0, 2) = 0 & V(1, 2) = 0);
  case T_LB:
    return !(BUILD_TSO & V(0, 0) != 0 & V(1, 0) != 0);
  case T_CORR:
    return !(WriteTime(V(1, 1)) < WriteTime(V(1, 0)));
  case T_LR_LOAD:
    return !(V(1, 0) != 0 & V(1, 1) = 0);
  case T_LR_SC_2:
    return !(op[0][1].ok & op[1][1].ok &
             V(0, 0) = 0 & V(1, 0) = 0);
  case T_2_2W:
    return !(BUILD_TSO & mem[0] = StoreId(0, 0) & mem[1] = StoreId(1, 0));
  case T_STALE_FWD:
    return !(BUILD_TSO & V(0, 1) != 0 & V(0, 2) = StoreId(0, 0) &
             op[0][0].wt < op[1][0].wt);
  case T_DRAIN:
    return !(BUILD_TSO & V(1, 0) != 0 & V(1, 1) = 0);
  case T_DRAIN_WW:
    return !(BUILD_TSO & mem[1] = StoreId(0, 1) & mem[0] = StoreId(1, 0));
  else
    return true;
  end;
end;

-- ===========================================================================
-- Start
-- ===========================================================================

ruleset t: test_t do
  startstate "litmus"
  begin
    test := t;
    LoadTest(t);
    for h: hart_t do
      head[h] := 0;
      for s: slot_t do
        ResetOp(h, s);
        owed[h][s] := false;
        fill[h][s].pending := false;
        fill[h][s].ready := false;
        undefine fill[h][s].val;
        fill[h][s].live := false;
      end;
      for e: csb_t do
        FreeEntry(h, e);
        ClearWrite(h, e);
      end;
      atom_rsp[h].valid := false;
      undefine atom_rsp[h].val;
      undefine atom_rsp[h].ok;
      resv[h].valid := false;
      undefine resv[h].addr;
      for a: addr_t do
        copy[h][a] := false;
      end;
      undefine lr_addr[h];
      lr_lost[h] := false;
    end;
    for a: addr_t do
      mem[a] := 0;
    end;
    now := 0;
  end;
end;

-- ===========================================================================
-- LSU rules
-- ===========================================================================

ruleset h: hart_t; s: slot_t do

  -- load issue
  rule "issue load"
    prog[h][s].kind = K_LOAD & op[h][s].st = O_IDLE & !Barred(h, s) &
    !OlderScBlocks(h, s) & (FwdSource(h, s) != NOPS | !owed[h][s])
  ==>
  var src: head_t; a: addr_t;
  begin
    a := prog[h][s].addr;
    src := FwdSource(h, s);
    if src != NOPS then
      op[h][s].val := StoreId(h, src);
      op[h][s].fwd := true;
      op[h][s].fwdperf := !isundefined(op[h][src].wt);
      op[h][s].st := O_DONE;
    elsif copy[h][a] then
      op[h][s].val := mem[a];
      op[h][s].st := O_PIPE;
    else
      assert !fill[h][s].pending "second miss sent with an ID that is still outstanding";
      owed[h][s] := true;
      fill[h][s].pending := true;
      fill[h][s].live := true;
      op[h][s].st := O_MISS;
    end;
    if !BUILD_TSO then
      CheckMarks(h, s);
    end;
  end;

  rule "load response"
    op[h][s].st = O_PIPE
  ==>
  begin
    if op[h][s].drop then
      ResetOp(h, s);
    else
      op[h][s].st := O_DONE;
    end;
  end;

  -- L1D miss handling
  rule "fill read"
    fill[h][s].pending & !fill[h][s].ready
  ==>
  begin
    fill[h][s].val := mem[prog[h][s].addr];
    fill[h][s].ready := true;
    copy[h][prog[h][s].addr] := true;
  end;

  rule "fill deliver"
    fill[h][s].pending & fill[h][s].ready
  ==>
  begin
    assert owed[h][s] "miss data for an index that owes no response";
    owed[h][s] := false;
    if op[h][s].st = O_MISS then
      if op[h][s].drop then
        ResetOp(h, s);
      else
        assert fill[h][s].live "miss data of a killed load consumed";
        op[h][s].val := fill[h][s].val;
        op[h][s].st := O_DONE;
        if !BUILD_TSO & LATE_CHECKS_MARKS then
          CheckMarks(h, s);
        end;
      end;
    end;
    fill[h][s].pending := false;
    fill[h][s].ready := false;
    undefine fill[h][s].val;
    fill[h][s].live := false;
  end;

  -- ROB head
  rule "retire load"
    head[h] = s & prog[h][s].kind = K_LOAD & op[h][s].st = O_DONE
  ==>
  begin
    op[h][s].st := O_RETIRED;
    head[h] := s + 1;
  end;

  rule "commit store"
    head[h] = s & prog[h][s].kind = K_STORE & op[h][s].st = O_IDLE
  ==>
  begin
    op[h][s].st := O_COMMIT;
    head[h] := s + 1;
  end;

  rule "complete fence"
    head[h] = s & prog[h][s].kind = K_FENCE & op[h][s].st = O_IDLE &
    (!prog[h][s].pw | (!CommittedInSq(h) & CsbEmpty(h)))
  ==>
  begin
    op[h][s].st := O_RETIRED;
    head[h] := s + 1;
  end;

  rule "send lr"
    head[h] = s & prog[h][s].kind = K_LR & op[h][s].st = O_IDLE &
    !CommittedInSq(h) & CsbEmpty(h) & !atom_rsp[h].valid
  ==>
  var a: addr_t;
  begin
    assert !WritesOutstanding(h) "L1D atomic request with writes outstanding";
    a := prog[h][s].addr;
    atom_rsp[h].valid := true;
    atom_rsp[h].val := mem[a];
    undefine atom_rsp[h].ok;
    copy[h][a] := true;
    op[h][s].st := O_SENT;
    lr_addr[h] := a;
    lr_lost[h] := false;
    if RESV_AT_ACCEPT then
      resv[h].valid := true;
      resv[h].addr := a;
    end;
  end;

  rule "send sc"
    head[h] = s & prog[h][s].kind = K_SC & op[h][s].st = O_IDLE &
    !CommittedInSq(h) & CsbEmpty(h) & !atom_rsp[h].valid &
    !WriteBlocked(h, prog[h][s].addr)
  ==>
  var a: addr_t; hit: boolean;
  begin
    assert !WritesOutstanding(h) "L1D atomic request with writes outstanding";
    a := prog[h][s].addr;
    hit := resv[h].valid;
    if hit then
      hit := resv[h].addr = a;
    end;
    if hit then
      op[h][s].wt := now + 1;
      Perform(h, a, StoreId(h, s));
      CheckStoreOrder(h, s);
      op[h][s].st := O_SENT;
      atom_rsp[h].valid := true;
      undefine atom_rsp[h].val;
      atom_rsp[h].ok := true;
    else
      op[h][s].ok := false;
      op[h][s].st := O_RETIRED;
      head[h] := s + 1;
    end;
    resv[h].valid := false;
    undefine resv[h].addr;
    undefine lr_addr[h];
    lr_lost[h] := false;
  end;

end;

ruleset h: hart_t do

  rule "atomic response"
    atom_rsp[h].valid
  ==>
  var s: slot_t;
  begin
    assert head[h] != NOPS "atomic response with no operation at the head";
    s := head[h];
    assert op[h][s].st = O_SENT "atomic response not expected by the head";
    if prog[h][s].kind = K_LR then
      op[h][s].val := atom_rsp[h].val;
      if !RESV_AT_ACCEPT then
        resv[h].valid := true;
        resv[h].addr := prog[h][s].addr;
      end;
      if !BUILD_TSO & LR_CHECKS_MARKS then
        CheckMarks(h, s);
      end;
    else
      op[h][s].ok := atom_rsp[h].ok;
    end;
    op[h][s].st := O_RETIRED;
    head[h] := s + 1;
    atom_rsp[h].valid := false;
    undefine atom_rsp[h].val;
    undefine atom_rsp[h].ok;
  end;

  -- SQ head to CSB
  rule "csb insert"
    CommittedInSq(h)
  ==>
  var s: slot_t; a: addr_t; target: rank_t; n: rank_t; free: rank_t;
  begin
    s := 0;
    for t: slot_t do
      if op[h][NOPS - 1 - t].st = O_COMMIT then
        s := NOPS - 1 - t;
      end;
    end;
    a := prog[h][s].addr;
    n := CsbCount(h);

    -- merge
    target := NCSB;
    for e: csb_t do
      if csb[h][e].valid & !csb[h][e].sent & csb[h][e].addr = a then
        if BUILD_TSO then
          if csb[h][e].rank = n - 1 then
            target := e;
          end;
        else
          assert target = NCSB "two unsent entries of one line";
          target := e;
        end;
      end;
    end;

    -- allocate
    if target = NCSB & n < NCSB then
      for e: csb_t do
        if target = NCSB & !csb[h][e].valid then
          target := e;
        end;
      end;
      free := NCSB - n - 1;
      for e: csb_t do
        if csb[h][e].valid & (BUILD_TSO | free < 2) then
          csb[h][e].ready := true;
        end;
      end;
      csb[h][target].valid := true;
      csb[h][target].sent := false;
      csb[h][target].ready := free < 2;
      csb[h][target].addr := a;
      csb[h][target].rank := n;
    end;

    if target != NCSB then
      csb[h][target].val := StoreId(h, s);
      csb[h][target].members[s] := true;
      op[h][s].st := O_CSB;
    end;
  end;

end;

ruleset h: hart_t; e: csb_t do

  -- Any hold-back condition of the entry ends
  rule "csb release"
    csb[h][e].valid & !csb[h][e].sent & !csb[h][e].ready
  ==>
  begin
    csb[h][e].ready := true;
  end;

  -- Selection and acceptance by the L1D in one step
  rule "csb send"
    SendCandidate(h, e)
  ==>
  begin
    L1dAccept(h, e);
    csb[h][e].sent := true;
  end;

end;

ruleset h: hart_t; k: csb_t do

  rule "l1d perform"
    CanPerform(h, k)
  ==>
  begin
    for s: slot_t do
      if wr[h][k].members[s] then
        assert isundefined(op[h][s].wt) "store written twice";
        op[h][s].wt := now + 1;
      end;
    end;
    for s: slot_t do
      if wr[h][k].members[s] then
        CheckStoreOrder(h, s);
      end;
    end;
    Perform(h, wr[h][k].addr, wr[h][k].val);
    wr[h][k].perf := true;
  end;

  rule "l1d done"
    CanAnswer(h, k)
  ==>
  var e: csb_t;
  begin
    e := wr[h][k].id;
    assert csb[h][e].valid & csb[h][e].sent "done response for an entry with no write";
    for f: csb_t do
      if csb[h][f].valid & csb[h][f].rank < csb[h][e].rank then
        assert csb[h][f].addr != csb[h][e].addr "done responses of one line out of order";
      end;
    end;
    for s: slot_t do
      if csb[h][e].members[s] then
        assert !isundefined(op[h][s].wt) "store freed without being written";
        op[h][s].st := O_GONE;
      end;
    end;
    for f: csb_t do
      if csb[h][f].valid & csb[h][f].rank > csb[h][e].rank then
        csb[h][f].rank := csb[h][f].rank - 1;
      end;
    end;
    FreeEntry(h, e);

    for j: csb_t do
      if j >= k & j < NCSB - 1 then
        wr[h][j] := wr[h][j + 1];
      end;
    end;
    ClearWrite(h, NCSB - 1);
  end;

end;

-- ===========================================================================
-- L1D evictions
-- ===========================================================================

ruleset h: hart_t; a: addr_t do
  rule "evict"
    copy[h][a] & !(DONE_BEFORE_INV & DonePending(h, a))
  ==>
  begin
    copy[h][a] := false;
    LsuInval(h, a);
  end;
end;

-- ===========================================================================
-- Properties
-- ===========================================================================

invariant "reservation outlived a write by the other hart"
  forall h: hart_t do
    resv[h].valid -> !lr_lost[h]
  end;

invariant "load value not allowed by the memory model"
  AllDone() -> OutcomeAllowed();

invariant "load order broken"
  AllDone() -> forall h: hart_t do OrderOk(h) end;

invariant "own store not seen by a later load"
  AllDone() -> forall h: hart_t do CoherenceOk(h) end;

invariant "SC succeeded across another write"
  AllDone() -> forall h: hart_t do AtomicOk(h) end;

invariant "committed store lost or held twice by the CSB"
  forall h: hart_t do forall s: slot_t do
    HoldingEntries(h, s) = (op[h][s].st = O_CSB ? 1 : 0)
  end end;

invariant "L1D write and sent CSB entry do not pair up"
  forall h: hart_t do forall e: csb_t do
    WritesOfEntry(h, e) = ((csb[h][e].valid & csb[h][e].sent) ? 1 : 0)
  end end;

invariant "committed store never written"
  AllDone() -> forall h: hart_t do forall s: slot_t do
    prog[h][s].kind = K_STORE -> !isundefined(op[h][s].wt)
  end end;

liveness "every operation retires and the CSB drains"
  AllDone();
