// =============================================================================
// tb_lq_types.svh : load queue testbench types and random source
// =============================================================================

typedef enum int {
  ST_FREE,
  ST_IDLE,
  ST_PIPE,
  ST_PARK,
  ST_DONE
} lq_state_e;

typedef enum int {
  DROP_NO,
  DROP_YES,
  DROP_MAYBE
} drop_e;

typedef enum int {
  PLAN_NONE,
  PLAN_HIT,
  PLAN_MISS,
  PLAN_REFUSE,
  PLAN_FWD_SQ,
  PLAN_FWD_CSB,
  PLAN_WAIT,
  PLAN_TLB,
  PLAN_FAULT,
  PLAN_HEAD
} plan_e;

// Outcome of one pass, chosen in L0 and adjusted by L1 to L3 events
typedef struct {
  plan_e      kind;
  ld_wait_e   reason;
  sq_ptr_t    wait_sq;
  csb_idx_t   wait_csb;
  sq_ptr_t    fwd_sq;
  logic       l2_report;
  logic       also_miss;
  exc_cause_e cause;
} plan_t;

// One LQ entry
typedef struct {
  lq_state_e  state;
  lq_ptr_t    ptr;
  disp_slot_t slot;
  ssit_idx_t  ssit;
  logic       barrier;
  sq_ptr_t    sq_tail;
  logic       dep_valid;
  sq_ptr_t    dep_sq;
  longint     alloc_cycle;

  // Address of the access, fixed at dispatch
  vaddr_t     vaddr;
  ppn_t       ppn;
  byte_mask_t mask;

  // What the entry holds
  logic       translated;
  logic       addr_known;
  vpn_t       page;
  page_ofs_t  offset;

  // Wait and replay
  ld_wait_e   reason;
  sq_ptr_t    wait_sq;
  csb_idx_t   wait_csb;
  logic       blocked;
  longint     park_cycle;
  longint     ready_may;
  longint     ready_sure;
  longint     maybe_fill;

  // Searches
  logic       search_finished;
  logic       fwd_valid;
  logic       fwd_csb;
  sq_ptr_t    fwd_sq;
  drop_e      drop;
  logic       marked;
  logic       exc;
  exc_cause_e cause;
  vaddr_t     tval;

  // Completion
  longint     done_cycle;
  logic       squash_seen;
} lq_entry_t;

// A load in one stage of one load pipe
typedef struct {
  logic       valid;
  logic       killed;
  longint     kill_cycle;
  logic       replay;
  lq_ptr_t    ptr;
  rob_id_t    rob_id;
  mem_op_e    op;
  plan_t      plan;
  logic       translated;
  ppn_t       ppn;
  page_ofs_t  offset;
  byte_mask_t mask;
  logic       blocked;
  logic       barrier_hit;
  logic       inv_hit;
  logic       owed_set;
  logic       seen_refill;
  logic       seen_mshr;
  logic       seen_addr;
  longint     l0_cycle;
} pass_t;

// One ROB operation, in program order
typedef struct {
  rob_id_t    rob_id;
  logic       has_lq;
  lq_ptr_t    lq_ptr;
  logic       has_sq;
  sq_ptr_t    sq_ptr;
  longint     ready_cycle;
} rob_op_t;

// One SQ entry as seen by the LQ
typedef struct {
  logic       valid;
  sq_ptr_t    ptr;
  rob_id_t    rob_id;
  logic       store_only;
  lq_ptr_t    lq_tail;
  ssit_idx_t  ssit;
  logic       committed;
  logic       addr_valid;
  logic       data_valid;
  logic       set_resolved;
  logic       searched;
  longint     search_cycle;
  dw_addr_t   dw_addr;
  byte_mask_t mask;
} sq_entry_t;

// Squash candidate of one cycle
typedef struct {
  lq_ptr_t    ptr;
  rob_id_t    rob_id;
  logic       must;
  logic       from_store;
  logic       from_inv;
  sq_ptr_t    store_ptr;
  ssit_idx_t  store_ssit;
  ssit_idx_t  load_ssit;
  int         src_pipe;
  int         src_stage;
} cand_t;

// Late-port result expected in a window of cycles
typedef struct {
  longint     first;
  longint     last;
  wb_t        wb;
  logic       maybe;
  logic       from_fill;
  lq_ptr_t    ptr;
} late_exp_t;

// Squash owed by a given cycle for a late-port trigger
typedef struct {
  lq_ptr_t    ptr;
  rob_id_t    rob_id;
  longint     deadline;
  logic       fresh_mark;
} oblig_t;

typedef struct {
  lq_idx_t    id;
  xdata_t     data;
  longint     ready;
  logic       stale;
} fill_t;

function automatic plan_t empty_plan();
  return '{kind: PLAN_NONE, reason: WAIT_NONE, cause: EXC_LOAD_MISALIGNED, default: '0};
endfunction

function automatic pass_t empty_pass();
  return '{op: OP_LOAD, plan: empty_plan(), default: '0};
endfunction

function automatic lq_entry_t empty_entry();
  return '{state: ST_FREE, reason: WAIT_NONE, drop: DROP_NO, cause: EXC_LOAD_MISALIGNED,
           slot: '0, default: '0};
endfunction

// Expected values are formed here rather than by the package helpers that
// the design uses
function automatic xdata_t format_load(xdata_t dword, logic [2:0] ofs, mem_size_e size,
                                      logic is_unsigned);
  int unsigned bytes = 1 << int'(size);
  xdata_t      value = '0;
  for (int b = 0; b < 8; b++) begin
    if (b < bytes) value[8*b+:8] = dword[8*(int'(ofs)+b)+:8];
    else if (!is_unsigned && value[8*bytes-1]) value[8*b+:8] = 8'hff;
  end
  return value;
endfunction

function automatic byte_mask_t bytes_of(logic [2:0] ofs, mem_size_e size);
  byte_mask_t mask = '0;
  for (int b = 0; b < (1 << int'(size)); b++) begin
    if (int'(ofs) + b < 8) mask[int'(ofs)+b] = 1'b1;
  end
  return mask;
endfunction

// xorshift64*, one per testbench
class tb_lq_random;

  logic [63:0] state;

  function new(int unsigned seed);
    state = {32'(seed), 32'h9e37_79b9} ^ 64'h2545_f491_4f6c_dd1d;
    if (state == '0) state = 64'd1;
    repeat (4) void'(next());
  endfunction

  function logic [63:0] next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + int'(next() % (64'(high) - 64'(low) + 64'd1));
  endfunction

  function bit chance(int unsigned pct);
    return range(0, 99) < pct;
  endfunction

  function bit permille(int unsigned rate);
    return range(0, 999) < rate;
  endfunction

endclass

// Traffic rates in percent unless named otherwise
class tb_lq_knobs;
  int unsigned dispatch      = 60;
  int unsigned issue         = 70;
  int unsigned retire        = 80;
  int unsigned gap_op        = 20;
  int unsigned store_op      = 25;
  int unsigned lr_op         = 2;
  int unsigned sc_op         = 1;
  int unsigned amo_op        = 1;
  int unsigned fence_op      = 2;
  int unsigned aq_bit        = 30;
  int unsigned dep_pred      = 10;

  // Pass outcome weights
  int unsigned w_hit         = 40;
  int unsigned w_miss        = 15;
  int unsigned w_refuse      = 5;
  int unsigned w_fwd_sq      = 8;
  int unsigned w_fwd_csb     = 3;
  int unsigned w_wait        = 15;
  int unsigned w_tlb         = 6;
  int unsigned w_fault       = 1;

  int unsigned store_search  = 30;
  int unsigned store_hit     = 50;
  int unsigned flush_pm      = 4;
  int unsigned inv           = 5;
  int unsigned inv_hit       = 60;
  int unsigned fill_min      = 2;
  int unsigned fill_max      = 30;
  int unsigned fill_pct      = 60;
  int unsigned mshr_pulse    = 8;
  int unsigned refill_pulse  = 6;
  int unsigned addr_pulse    = 4;
  int unsigned csb_set       = 2;
  int unsigned csb_clear     = 6;
  int unsigned sq_data       = 15;
  int unsigned sq_resolve    = 20;
  int unsigned sq_leave      = 50;
  int unsigned late_busy     = 3;
  int unsigned online_delay  = 6;
  int unsigned also_miss     = 15;
endclass
