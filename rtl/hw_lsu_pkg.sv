// =============================================================================
// hw_lsu_pkg.sv : Headway-LSU parameters, types and helper functions
// =============================================================================

package hw_lsu_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Tests and proofs at small sizes override these through defines only.

`ifdef HW_LSU_LQ_DEPTH
  localparam int unsigned LQ_DEPTH = `HW_LSU_LQ_DEPTH;
`else
  localparam int unsigned LQ_DEPTH = 64;
`endif
`ifdef HW_LSU_SQ_DEPTH
  localparam int unsigned SQ_DEPTH = `HW_LSU_SQ_DEPTH;
`else
  localparam int unsigned SQ_DEPTH = 48;
`endif
`ifdef HW_LSU_CSB_DEPTH
  localparam int unsigned CSB_DEPTH = `HW_LSU_CSB_DEPTH;
`else
  localparam int unsigned CSB_DEPTH = 16;
`endif
`ifdef HW_LSU_SSIT_DEPTH
  localparam int unsigned SSIT_DEPTH = `HW_LSU_SSIT_DEPTH;
`else
  localparam int unsigned SSIT_DEPTH = 2048;
`endif
`ifdef HW_LSU_LFST_DEPTH
  localparam int unsigned LFST_DEPTH = `HW_LSU_LFST_DEPTH;
`else
  localparam int unsigned LFST_DEPTH = 64;
`endif

  localparam int unsigned ROB_ID_W    = 9;
  localparam int unsigned PREG_W      = 8;
  localparam int unsigned PA_W        = 56;
  localparam int unsigned VA_W        = 64;
  localparam int unsigned XLEN        = 64;

  localparam int unsigned DISP_WIDTH  = 4;
  localparam int unsigned LD_PIPES    = 2;
  localparam int unsigned ST_PIPES    = 2;
  localparam int unsigned TLB_PORTS   = LD_PIPES + ST_PIPES;
  localparam int unsigned LD_RETIRE_W = 4;
  localparam int unsigned ST_RETIRE_W = 2;
  localparam int unsigned CSB_INSERT_W = 2;
  localparam int unsigned CMPL_PORTS  = 2;

  // ===========================================================================
  // Derived widths
  // ===========================================================================

  localparam int unsigned PAGE_OFS_W  = 12;
  localparam int unsigned LINE_OFS_W  = 6;
  localparam int unsigned DWORD_OFS_W = 3;
  localparam int unsigned LINE_BYTES  = 64;
  localparam int unsigned VPN_W       = VA_W - PAGE_OFS_W;
  localparam int unsigned PPN_W       = PA_W - PAGE_OFS_W;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFS_W;
  localparam int unsigned DW_ADDR_W   = PA_W - DWORD_OFS_W;
  localparam int unsigned DW_IN_PAGE_W = PAGE_OFS_W - DWORD_OFS_W;

  localparam int unsigned LQ_IDX_W    = $clog2(LQ_DEPTH);
  localparam int unsigned SQ_IDX_W    = $clog2(SQ_DEPTH);
  localparam int unsigned CSB_IDX_W   = $clog2(CSB_DEPTH);
  localparam int unsigned SSIT_IDX_W  = $clog2(SSIT_DEPTH);
  localparam int unsigned SSID_W      = $clog2(LFST_DEPTH);
  localparam int unsigned LQ_CNT_W    = $clog2(LQ_DEPTH + 1);
  localparam int unsigned SQ_CNT_W    = $clog2(SQ_DEPTH + 1);
  localparam int unsigned LD_RETIRE_CNT_W = $clog2(LD_RETIRE_W + 1);
  localparam int unsigned ST_RETIRE_CNT_W = $clog2(ST_RETIRE_W + 1);

  localparam int unsigned REG_ADDR_W  = 8;

  typedef logic [ROB_ID_W-1:0]    rob_id_t;
  typedef logic [PREG_W-1:0]      preg_t;
  typedef logic [VA_W-1:0]        vaddr_t;
  typedef logic [PA_W-1:0]        paddr_t;
  typedef logic [VPN_W-1:0]       vpn_t;
  typedef logic [PPN_W-1:0]       ppn_t;
  typedef logic [PAGE_OFS_W-1:0]  page_ofs_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [DW_ADDR_W-1:0]   dw_addr_t;
  typedef logic [XLEN-1:0]        xdata_t;
  typedef logic [7:0]             byte_mask_t;
  typedef logic [LQ_IDX_W-1:0]    lq_idx_t;
  typedef logic [SQ_IDX_W-1:0]    sq_idx_t;
  typedef logic [CSB_IDX_W-1:0]   csb_idx_t;
  typedef logic [SSIT_IDX_W-1:0]  ssit_idx_t;
  typedef logic [SSID_W-1:0]      ssid_t;
  typedef logic [LQ_CNT_W-1:0]    lq_cnt_t;
  typedef logic [SQ_CNT_W-1:0]    sq_cnt_t;

  // Queue pointers carry a wrap bit so that age is a subtraction from the head
  typedef struct packed {
    logic    wrap;
    lq_idx_t idx;
  } lq_ptr_t;

  typedef struct packed {
    logic    wrap;
    sq_idx_t idx;
  } sq_ptr_t;

  // ===========================================================================
  // Enumerations
  // ===========================================================================

  typedef enum logic [0:0] {
    MM_RVWMO = 1'b0,
    MM_RVTSO = 1'b1
  } mem_model_e;

  typedef enum logic [2:0] {
    OP_LOAD    = 3'd0,
    OP_STORE   = 3'd1,
    OP_LR      = 3'd2,
    OP_SC      = 3'd3,
    OP_AMO     = 3'd4,
    OP_FENCE   = 3'd5,
    OP_FENCE_I = 3'd6
  } mem_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  // RISC-V exception codes
  typedef enum logic [3:0] {
    EXC_LOAD_MISALIGNED  = 4'd4,
    EXC_LOAD_ACCESS      = 4'd5,
    EXC_STORE_MISALIGNED = 4'd6,
    EXC_STORE_ACCESS     = 4'd7,
    EXC_LOAD_PAGE        = 4'd13,
    EXC_STORE_PAGE       = 4'd15
  } exc_cause_e;

  typedef enum logic [1:0] {
    PRED_STORE_SET    = 2'd0,
    PRED_CONSERVATIVE = 2'd1,
    PRED_SPECULATIVE  = 2'd2
  } pred_mode_e;

  typedef enum logic [1:0] {
    L1D_HIT     = 2'd0,
    L1D_MISS    = 2'd1,
    L1D_REFUSED = 2'd2
  } l1d_status_e;

  typedef enum logic [1:0] {
    ATOM_LR  = 2'd0,
    ATOM_SC  = 2'd1,
    ATOM_AMO = 2'd2
  } atom_kind_e;

  // Why a load sits in its LQ entry
  typedef enum logic [3:0] {
    WAIT_NONE    = 4'd0,   // ready to replay
    WAIT_DEP     = 4'd1,   // predicted store not set-resolved
    WAIT_ADDR    = 4'd2,   // conservative mode, older store address unknown
    WAIT_DATA    = 4'd3,   // forwarding store has no data yet
    WAIT_SQ      = 4'd4,   // partial overlap or older split store, until it leaves
    WAIT_CSB     = 4'd5,   // partial overlap with a CSB entry, until it is freed
    WAIT_BARRIER = 4'd6,   // older fence or acquire
    WAIT_TLB     = 4'd7,   // DTLB miss
    WAIT_MSHR    = 4'd8,   // refused, MSHRs busy, or a response owed to the index
    WAIT_MISS    = 4'd9,   // miss data outstanding
    WAIT_HEAD    = 4'd10   // executed by the ordering unit at the ROB head
  } ld_wait_e;

  typedef enum logic [1:0] {
    FWD_NONE  = 2'd0,      // no older overlapping store, use the L1D data
    FWD_DATA  = 2'd1,      // contained forward
    FWD_WAIT  = 2'd2       // wait, reason and index given
  } fwd_kind_e;

  // ===========================================================================
  // LQ entry link
  // ===========================================================================
  // A parked load links the SQ entry it waits for, or the CSB entry under
  // WAIT_CSB, or its cause after a fault, and a done load its forwarding
  // store. No entry state needs two of them, so they share one field.

  function automatic int unsigned max_width(int unsigned a, int unsigned b);
    max_width = (a > b) ? a : b;
  endfunction

  localparam int unsigned SQ_PTR_W    = $bits(sq_ptr_t);
  localparam int unsigned EXC_CAUSE_W = $bits(exc_cause_e);
  localparam int unsigned LQ_LINK_W   = max_width(SQ_PTR_W, max_width(CSB_IDX_W, EXC_CAUSE_W));

  typedef logic [LQ_LINK_W-1:0] lq_link_t;

  // ===========================================================================
  // Top-level port payloads
  // ===========================================================================

  typedef struct packed {
    mem_op_e    op;
    amo_op_e    amo;
    mem_size_e  size;
    logic       is_unsigned;
    logic       aq;
    logic       rl;
    logic [3:0] fence_pred;   // I, O, R, W from bit 3 to bit 0
    logic [3:0] fence_succ;
    logic       fence_tso;
    rob_id_t    rob_id;
    preg_t      pdst;
    vaddr_t     pc;
  } disp_slot_t;

  typedef struct packed {
    lq_ptr_t   lq_ptr;
    xdata_t    base;
    logic [11:0] offset;
  } ld_issue_t;

  typedef struct packed {
    sq_ptr_t   sq_ptr;
    xdata_t    base;
    logic [11:0] offset;
  } st_issue_t;

  typedef struct packed {
    sq_ptr_t sq_ptr;
    xdata_t  data;
  } st_data_t;

  typedef struct packed {
    preg_t   pdst;
    rob_id_t rob_id;
    xdata_t  data;
  } wb_t;

  typedef struct packed {
    rob_id_t    rob_id;
    logic       exc;
    exc_cause_e cause;
    vaddr_t     tval;
  } head_cmpl_t;

  typedef struct packed {
    vpn_t vpn;
    logic store;
  } dtlb_req_t;

  typedef struct packed {
    logic hit;
    ppn_t ppn;
    logic page_fault;
    logic access_fault;
  } dtlb_rsp_t;

  typedef struct packed {
    lq_idx_t   id;
    page_ofs_t offset;
  } l1d_ld_req_t;

  typedef struct packed {
    logic kill;
    ppn_t ptag;
  } l1d_ld_tag_t;

  typedef struct packed {
    l1d_status_e status;
    xdata_t      data;
  } l1d_ld_rsp_t;

  typedef struct packed {
    lq_idx_t id;
    xdata_t  data;
  } l1d_fill_t;

  typedef struct packed {
    csb_idx_t               id;
    line_addr_t             line;
    logic [LINE_BYTES*8-1:0] data;
    logic [LINE_BYTES-1:0]   mask;
  } l1d_wr_t;

  typedef struct packed {
    atom_kind_e kind;
    amo_op_e    amo;
    mem_size_e  size;
    logic       aq;
    logic       rl;
    paddr_t     paddr;
    xdata_t     data;
  } l1d_amo_req_t;

  typedef struct packed {
    xdata_t data;
    logic   sc_fail;
  } l1d_amo_rsp_t;

  typedef struct packed {
    logic [REG_ADDR_W-1:0] addr;
    logic                  write;
    xdata_t                wdata;
  } reg_req_t;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [REG_ADDR_W-1:0] REG_CTRL            = 8'h00;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS          = 8'h08;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_LOADS       = 8'h10;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_STORES      = 8'h18;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_FORWARDS    = 8'h20;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_MISSES      = 8'h28;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_PRED_WAITS  = 8'h30;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_FALSE_WAITS = 8'h38;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_VIOLATIONS  = 8'h40;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_INV_SQUASH  = 8'h48;
  localparam logic [REG_ADDR_W-1:0] REG_CNT_REPLAY_BASE = 8'h80;  // one per wait reason, 8 bytes apart

  localparam int unsigned CTRL_MODE_LSB   = 0;
  localparam int unsigned CTRL_PERIOD_LSB = 32;
  localparam int unsigned CTRL_PERIOD_W   = 32;

  // ===========================================================================
  // Unit-to-unit payloads
  // ===========================================================================

  // Dispatch: one slot after D0 allocation
  typedef struct packed {
    logic       lq_we;
    logic       sq_we;
    lq_ptr_t    lq_ptr;     // entry taken by this slot when lq_we
    sq_ptr_t    sq_ptr;     // entry taken by this slot when sq_we
    lq_ptr_t    lq_tail;    // first LQ entry younger than this slot
    sq_ptr_t    sq_tail;    // first SQ entry younger than this slot's older stores
    ssit_idx_t  ssit_idx;
    disp_slot_t slot;
  } disp_alloc_t;

  // Store-set result of one slot at the end of D1
  typedef struct packed {
    logic    lq_we;
    lq_ptr_t lq_ptr;
    logic    dep_valid;     // load waits for this store
    sq_ptr_t dep_sq;
    logic    sq_we;
    sq_ptr_t sq_ptr;
    logic    pred_valid;    // store follows this store of its set
    sq_ptr_t pred_sq;
  } ssp_d1_t;

  // Store-set training request after a violation squash
  typedef struct packed {
    ssit_idx_t load_idx;
    ssit_idx_t store_idx;
  } ssp_train_t;

  // LQ entry fields read by a load pipe in L0
  typedef struct packed {
    mem_op_e   op;
    mem_size_e size;
    logic      is_unsigned;
    preg_t     pdst;
    rob_id_t   rob_id;
    sq_ptr_t   sq_tail;
    logic      dep_valid;
    sq_ptr_t   dep_sq;
    logic      translated;  // page holds the physical page
    vpn_t      page;
    page_ofs_t offset;
  } lq_rd_t;

  // LQ replay into a load pipe, registered, valid for one cycle. A half of a split load at the
  // ROB head brings its own address and bytes. A half with an empty mask only translates its
  // page, and a translated half carries the physical page and skips the DTLB.
  typedef struct packed {
    logic       valid;
    lq_ptr_t    lq_ptr;
    logic       half;
    logic       translated;
    vpn_t       page;
    page_ofs_t  offset;
    byte_mask_t mask;
  } lq_replay_t;

  // Outcome of one half of a split access, returned to the ordering unit
  typedef enum logic [1:0] {
    HALF_RETRY = 2'd0,  // DTLB miss, refused or blocked, send again
    HALF_DATA  = 2'd1,  // translated, and for a load the doubleword read
    HALF_MISS  = 2'd2,  // L1D miss, the miss data of the LQ index follows
    HALF_FAULT = 2'd3
  } half_status_e;

  typedef struct packed {
    logic         valid;
    half_status_e status;
    exc_cause_e   cause;
    ppn_t         ppn;
    xdata_t       data;
  } half_rsp_t;

  // Oldest incomplete barrier in the LQ
  typedef struct packed {
    logic    valid;
    lq_ptr_t lq_ptr;
  } lq_barrier_t;

  // Load pipe L2: translated address written to the LQ entry at the end of the stage
  typedef struct packed {
    logic       valid;      // a load in L2; a flush in this cycle kills it in L3, not here
    lq_ptr_t    lq_ptr;
    logic       translated; // DTLB hit without fault, search stage 2 ran
    ppn_t       ppn;
    page_ofs_t  offset;
    byte_mask_t mask;
  } ld_l2_t;

  // Load pipe L4: outcome of one pass
  typedef struct packed {
    logic       valid;
    lq_ptr_t    lq_ptr;
    logic       done;       // written back on the pipe port
    ld_wait_e   wait_reason;
    logic       wake_now;   // a wake event for wait_reason was seen in L1 to L4
    sq_ptr_t    wait_sq;
    csb_idx_t   wait_csb;
    logic       owed_set;   // the L1D answered miss, a fill is owed to this index
    logic       fwd_valid;  // data came from this SQ store
    logic       fwd_csb;    // data came from the CSB
    sq_ptr_t    fwd_sq;
    logic       dep_waited; // this pass followed a predicted-dependence wait
    logic       exc;
    exc_cause_e cause;
    vaddr_t     tval;
    logic       split;      // crosses a doubleword
  } ld_l4_t;

  // Store pipe S1: address written to the SQ entry at the end of the stage
  typedef struct packed {
    logic       valid;
    sq_ptr_t    sq_ptr;
    logic       tlb_miss;   // entry keeps the virtual page and waits for a refill
    logic       refill_seen;
    logic       exc;
    exc_cause_e cause;
    logic       split;
    vpn_t       page;       // physical page after a hit, virtual page otherwise
    page_ofs_t  offset;
    byte_mask_t mask;       // bytes of the first doubleword
  } st_s1_t;

  // Store pipe S2: violation search of the LQ
  typedef struct packed {
    logic       valid;
    sq_ptr_t    sq_ptr;
    lq_ptr_t    lq_tail;    // loads from here on are younger than the store
    dw_addr_t   dw_addr;
    byte_mask_t mask;
    ssit_idx_t  ssit_idx;
  } st_search_t;

  // SQ fields read by a store pipe in S0
  typedef struct packed {
    mem_op_e   op;
    mem_size_e size;
    rob_id_t   rob_id;
    lq_ptr_t   lq_tail;
    ssit_idx_t ssit_idx;
    logic      tlb_wait;    // replay after a DTLB miss, address from the entry
    vpn_t      page;
    page_ofs_t offset;
  } sq_rd_t;

  typedef struct packed {
    logic    valid;
    sq_ptr_t sq_ptr;
  } sq_replay_t;

  // SQ replay into a store pipe, with the address of a split store half at the ROB head
  typedef struct packed {
    logic       valid;
    sq_ptr_t    sq_ptr;
    logic       half;
    logic       prefetch;  // a half that asks for the write prefetch of its line
    vpn_t       page;
    page_ofs_t  offset;
    byte_mask_t mask;
  } st_replay_t;

  // Per-entry SQ state seen by the LQ, the forwarding unit and the predictor
  typedef struct packed {
    logic       valid;
    logic       committed;
    logic       addr_valid;  // physical address written
    logic       data_valid;
    logic       set_resolved;
    logic       split;
    ppn_t       ppn;
    logic [DW_IN_PAGE_W-1:0] dw_idx;  // address bits 11 to 3
    byte_mask_t mask;
    xdata_t     data;        // aligned to the doubleword
  } sq_view_t;

  // One committed store offered to the CSB
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic [LINE_OFS_W-DWORD_OFS_W-1:0] dw_in_line;
    byte_mask_t mask;
    xdata_t     data;        // aligned to the doubleword
  } csb_insert_t;

  // CSB search request of one load pipe (L1 and L2) and result (L3)
  typedef struct packed {
    logic       valid;
    logic [DW_IN_PAGE_W-1:0] dw_idx;
    byte_mask_t mask;
  } csb_search1_t;

  typedef struct packed {
    logic hit;      // an overlapping entry exists
    logic covers;   // the youngest overlapping entry writes every byte of the load
    csb_idx_t idx;
    xdata_t   data; // that entry's doubleword
  } csb_result_t;

  // Forwarding request of one load pipe in L1
  typedef struct packed {
    logic       valid;
    logic [DW_IN_PAGE_W-1:0] dw_idx;
    byte_mask_t mask;
    sq_ptr_t    sq_tail;
    logic       dep_valid;
    sq_ptr_t    dep_sq;
  } fwd_req_t;

  // Forwarding outcome for one load pipe in L3
  typedef struct packed {
    fwd_kind_e  kind;
    ld_wait_e   wait_reason;
    sq_ptr_t    sq_ptr;      // forwarding or waited-for store
    logic       from_sq;
    csb_idx_t   csb_idx;
    xdata_t     data;        // doubleword-aligned forwarded bytes
  } fwd_result_t;

  // Squash request from the LQ to the ROB and the predictor
  typedef struct packed {
    logic       valid;
    rob_id_t    rob_id;
    logic       violation;   // store-load violation, trains the predictor
    ssp_train_t train;
  } lq_squash_t;

  // LQ head seen by the ordering unit
  typedef struct packed {
    logic       valid;
    lq_ptr_t    lq_ptr;
    mem_op_e    op;
    amo_op_e    amo;
    mem_size_e  size;
    logic       is_unsigned;
    logic       aq;
    logic       rl;
    logic [3:0] fence_pred;
    logic [3:0] fence_succ;
    logic       fence_tso;
    rob_id_t    rob_id;
    preg_t      pdst;
    logic       at_head;      // parked with WAIT_HEAD
    logic       exc;
    exc_cause_e cause;
    vaddr_t     tval;
    logic       split;
    logic       translated;
    vpn_t       page;
    page_ofs_t  offset;
  } lq_head_t;

  // Oldest uncommitted SQ entry seen by the ordering unit
  typedef struct packed {
    logic       valid;
    sq_ptr_t    sq_ptr;
    mem_op_e    op;
    rob_id_t    rob_id;
    logic       addr_valid;
    logic       data_valid;
    logic       exc;
    exc_cause_e cause;
    logic       split;
    vpn_t       page;
    page_ofs_t  offset;
    mem_size_e  size;
    xdata_t     data;         // as written, not aligned
  } sq_head_t;

  // Physical doublewords and bytes of the two halves of a split load
  typedef struct packed {
    dw_addr_t   [1:0] dw;
    byte_mask_t [1:0] mask;
  } split_halves_t;

  // Late writeback request of the ordering unit
  typedef struct packed {
    logic          valid;
    logic          busy;    // flop copy of valid before the flush check, holds off miss data
    wb_t           wb;
    split_halves_t halves;  // split load result, for the marked-load compare
  } late_req_t;

  // Event pulses counted by the register block
  typedef struct packed {
    logic [1:0] loads;           // loads written back on the pipe ports
    logic       late_loads;
    logic [1:0] stores;          // stores completed
    logic [1:0] forwards;        // contained forwards
    logic [1:0] misses;
    logic [1:0] pred_waits;
    logic [1:0] false_waits;
    logic       violations;
    logic       inv_squashes;
    logic [1:0][3:0] replay_reason;  // wait reason of each pipe's park, WAIT_NONE when none
  } lsu_events_t;

  // Load pipe L3: whether the pass takes data, with the L1D response term kept apart. A pass
  // takes data when take is set, or when take_rsp and rsp are both set.
  typedef struct packed {
    logic    valid;      // a load pass, not a split half, live after the flush of L3
    lq_ptr_t lq_ptr;
    logic    take;       // takes data whatever the L1D answers
    logic    take_rsp;   // takes data when the L1D answers hit or miss
    logic    rsp;        // the L1D answered hit or miss
  } ld_take_t;

  // ===========================================================================
  // Helper functions
  // ===========================================================================

  function automatic lq_ptr_t lq_ptr_add(lq_ptr_t ptr, int unsigned n);
    logic [LQ_IDX_W:0] sum;
    sum = {1'b0, ptr.idx} + (LQ_IDX_W + 1)'(n);
    lq_ptr_add = ptr;
    if (sum >= (LQ_IDX_W + 1)'(LQ_DEPTH)) begin
      lq_ptr_add.idx  = LQ_IDX_W'(sum - (LQ_IDX_W + 1)'(LQ_DEPTH));
      lq_ptr_add.wrap = ~ptr.wrap;
    end else begin
      lq_ptr_add.idx = sum[LQ_IDX_W-1:0];
    end
  endfunction

  function automatic sq_ptr_t sq_ptr_add(sq_ptr_t ptr, int unsigned n);
    logic [SQ_IDX_W:0] sum;
    sum = {1'b0, ptr.idx} + (SQ_IDX_W + 1)'(n);
    sq_ptr_add = ptr;
    if (sum >= (SQ_IDX_W + 1)'(SQ_DEPTH)) begin
      sq_ptr_add.idx  = SQ_IDX_W'(sum - (SQ_IDX_W + 1)'(SQ_DEPTH));
      sq_ptr_add.wrap = ~ptr.wrap;
    end else begin
      sq_ptr_add.idx = sum[SQ_IDX_W-1:0];
    end
  endfunction

  // Distance from the head, 0 for the head itself
  function automatic logic [LQ_IDX_W:0] lq_age(lq_ptr_t ptr, lq_ptr_t head);
    if (ptr.wrap == head.wrap) begin
      lq_age = {1'b0, ptr.idx} - {1'b0, head.idx};
    end else begin
      lq_age = {1'b0, ptr.idx} + (LQ_IDX_W + 1)'(LQ_DEPTH) - {1'b0, head.idx};
    end
  endfunction

  function automatic logic [SQ_IDX_W:0] sq_age(sq_ptr_t ptr, sq_ptr_t head);
    if (ptr.wrap == head.wrap) begin
      sq_age = {1'b0, ptr.idx} - {1'b0, head.idx};
    end else begin
      sq_age = {1'b0, ptr.idx} + (SQ_IDX_W + 1)'(SQ_DEPTH) - {1'b0, head.idx};
    end
  endfunction

  // Pointer of a live entry, whose wrap bit follows from the head
  function automatic lq_ptr_t lq_entry_ptr(lq_idx_t idx, lq_ptr_t head);
    lq_entry_ptr.idx  = idx;
    lq_entry_ptr.wrap = (idx >= head.idx) ? head.wrap : !head.wrap;
  endfunction

  function automatic sq_ptr_t sq_entry_ptr(sq_idx_t idx, sq_ptr_t head);
    sq_entry_ptr.idx  = idx;
    sq_entry_ptr.wrap = (idx >= head.idx) ? head.wrap : !head.wrap;
  endfunction

  // ROB ids are ordered by distance from the ROB head
  function automatic rob_id_t rob_age(rob_id_t id, rob_id_t head);
    rob_age = id - head;
  endfunction

  function automatic logic rob_killed(rob_id_t id, rob_id_t flush_id, rob_id_t head);
    rob_killed = rob_age(id, head) >= rob_age(flush_id, head);
  endfunction

  function automatic logic [3:0] size_bytes(mem_size_e size);
    size_bytes = 4'd1 << size;
  endfunction

  // Bytes of the first doubleword touched by an access
  function automatic byte_mask_t dword_mask(logic [2:0] ofs, mem_size_e size);
    byte_mask_t bytes;
    case (size)
      SIZE_B:  bytes = 8'h01;
      SIZE_H:  bytes = 8'h03;
      SIZE_W:  bytes = 8'h0f;
      default: bytes = 8'hff;
    endcase
    dword_mask = bytes << ofs;
  endfunction

  function automatic logic crosses_dword(logic [2:0] ofs, mem_size_e size);
    crosses_dword = ({1'b0, ofs} + size_bytes(size)) > 4'd8;
  endfunction

  function automatic logic misaligned(logic [2:0] ofs, mem_size_e size);
    case (size)
      SIZE_H:  misaligned = ofs[0];
      SIZE_W:  misaligned = |ofs[1:0];
      SIZE_D:  misaligned = |ofs;
      default: misaligned = 1'b0;
    endcase
  endfunction

  // Extract, zero- or sign-extend a load from its doubleword
  function automatic xdata_t load_format(xdata_t dword, logic [2:0] ofs, mem_size_e size,
                                         logic is_unsigned);
    xdata_t shifted;
    shifted = dword >> {ofs, 3'b000};
    case (size)
      SIZE_B:  load_format = is_unsigned ? {56'd0, shifted[7:0]} : {{56{shifted[7]}}, shifted[7:0]};
      SIZE_H:  load_format = is_unsigned ? {48'd0, shifted[15:0]} :
                                           {{48{shifted[15]}}, shifted[15:0]};
      SIZE_W:  load_format = is_unsigned ? {32'd0, shifted[31:0]} :
                                           {{32{shifted[31]}}, shifted[31:0]};
      default: load_format = shifted;
    endcase
  endfunction

  function automatic ssit_idx_t ssit_hash(vaddr_t pc);
    ssit_hash = pc[SSIT_IDX_W:1] ^ pc[2*SSIT_IDX_W:SSIT_IDX_W+1];
  endfunction

  function automatic logic op_has_lq(mem_op_e op);
    op_has_lq = (op != OP_STORE);
  endfunction

  function automatic logic op_has_sq(mem_op_e op);
    op_has_sq = (op == OP_STORE) || (op == OP_SC) || (op == OP_AMO);
  endfunction

  // LQ entry link, zero-extended when written
  function automatic lq_link_t link_from_sq(sq_ptr_t ptr);
    link_from_sq = lq_link_t'(ptr);
  endfunction

  function automatic lq_link_t link_from_csb(csb_idx_t idx);
    link_from_csb = lq_link_t'(idx);
  endfunction

  function automatic lq_link_t link_from_cause(exc_cause_e cause);
    link_from_cause = lq_link_t'(cause);
  endfunction

  function automatic sq_ptr_t link_to_sq(lq_link_t link);
    link_to_sq = sq_ptr_t'(link[SQ_PTR_W-1:0]);
  endfunction

  function automatic csb_idx_t link_to_csb(lq_link_t link);
    link_to_csb = link[CSB_IDX_W-1:0];
  endfunction

  function automatic exc_cause_e link_to_cause(lq_link_t link);
    link_to_cause = exc_cause_e'(link[EXC_CAUSE_W-1:0]);
  endfunction

endpackage
