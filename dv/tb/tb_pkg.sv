// =============================================================================
// tb_pkg.sv : Headway-LSU testbench types and models
// =============================================================================

package tb_pkg;

  import hw_lsu_pkg::*;

  // ===========================================================================
  // Testbench sizes
  // ===========================================================================

  localparam int unsigned TLB_SLOTS = 64;
  localparam int unsigned ROB_IDS = 1 << ROB_ID_W;
  localparam int unsigned MAX_ERRORS = 20;

  // Cycles within which the ROB flushes from a load named by a replay request (F)
  localparam int unsigned REPLAY_FLUSH_MAX = 8;

  // ===========================================================================
  // DUT drive and sample bundles
  // ===========================================================================

  typedef struct packed {
    logic [DISP_WIDTH-1:0]       disp_valid;
    disp_slot_t [DISP_WIDTH-1:0] disp_slot;
    logic [LD_PIPES-1:0]         ld_issue_valid;
    ld_issue_t [LD_PIPES-1:0]    ld_issue;
    logic [ST_PIPES-1:0]         st_issue_valid;
    st_issue_t [ST_PIPES-1:0]    st_issue;
    logic [ST_PIPES-1:0]         st_data_valid;
    st_data_t [ST_PIPES-1:0]     st_data;
    rob_id_t                     rob_head_id;
    logic [2:0]                  ld_retire_cnt;
    logic [1:0]                  st_retire_cnt;
    logic                        flush_valid;
    rob_id_t                     flush_rob_id;
    logic                        dtlb_refill;
    logic [LD_PIPES-1:0]         l1d_ld_rsp_valid;
    l1d_ld_rsp_t [LD_PIPES-1:0]  l1d_ld_rsp;
    logic                        l1d_mshr_free;
    logic                        l1d_idle;
    logic                        l1d_fill_valid;
    l1d_fill_t                   l1d_fill;
    logic                        l1d_wr_ready;
    logic                        l1d_wr_done_valid;
    csb_idx_t                    l1d_wr_done_id;
    logic                        l1d_amo_ready;
    logic                        l1d_amo_rsp_valid;
    l1d_amo_rsp_t                l1d_amo_rsp;
    logic                        l1d_inv_valid;
    line_addr_t                  l1d_inv_line;
    logic                        reg_req_valid;
    reg_req_t                    reg_req;
  } tb_drive_t;

  typedef struct packed {
    logic                       disp_ready;
    lq_ptr_t                    lq_tail;
    sq_ptr_t                    sq_tail;
    logic [LD_PIPES-1:0]        ld_issue_ready;
    logic [ST_PIPES-1:0]        st_issue_ready;
    logic [LD_PIPES-1:0]        ld_wake_valid;
    preg_t [LD_PIPES-1:0]       ld_wake_pdst;
    logic [LD_PIPES-1:0]        ld_wb_valid;
    wb_t [LD_PIPES-1:0]         ld_wb;
    logic [LD_PIPES-1:0]        ld_cancel_valid;
    preg_t [LD_PIPES-1:0]       ld_cancel_pdst;
    logic                       late_wb_valid;
    wb_t                        late_wb;
    logic [CMPL_PORTS-1:0]      st_cmpl_valid;
    rob_id_t [CMPL_PORTS-1:0]   st_cmpl_rob_id;
    logic                       head_cmpl_valid;
    head_cmpl_t                 head_cmpl;
    logic                       replay_valid;
    rob_id_t                    replay_rob_id;
    logic                       head_busy;
    logic [TLB_PORTS-1:0]       dtlb_req_valid;
    dtlb_req_t [TLB_PORTS-1:0]  dtlb_req;
    dtlb_rsp_t [TLB_PORTS-1:0]  dtlb_rsp;
    logic [LD_PIPES-1:0]        l1d_ld_req_valid;
    l1d_ld_req_t [LD_PIPES-1:0] l1d_ld_req;
    logic [LD_PIPES-1:0]        l1d_ld_tag_valid;
    l1d_ld_tag_t [LD_PIPES-1:0] l1d_ld_tag;
    logic                       l1d_fill_ready;
    logic                       l1d_wr_valid;
    l1d_wr_t                    l1d_wr;
    logic [ST_PIPES-1:0]        l1d_pf_valid;
    line_addr_t [ST_PIPES-1:0]  l1d_pf_line;
    logic                       l1d_amo_valid;
    l1d_amo_req_t               l1d_amo;
    logic                       reg_rsp_valid;
    xdata_t                     reg_rsp_rdata;
  } tb_sample_t;

  // Operations that the ROB means to retire in a cycle, oldest first. An
  // open operation was not complete when the plan was made. It is a store,
  // retired only when its completion is shown in the cycle of the plan, or a
  // load that does not cross a doubleword, retired only when its writeback
  // is shown on the late port (miss data). A plan with retire_named set
  // breaks the ROB rule on purpose, for a negative test.
  localparam int unsigned RETIRE_OPS = 8;

  typedef struct packed {
    logic                           retire_named;
    logic [3:0]                     ops;
    rob_id_t [RETIRE_OPS-1:0]       rob_id;
    logic [RETIRE_OPS-1:0]          holds_lq;
    logic [RETIRE_OPS-1:0]          holds_sq;
    logic [RETIRE_OPS-1:0]          open;
  } tb_retire_plan_t;

  function automatic logic tb_late_shown(rob_id_t id, tb_sample_t s);
    return s.late_wb_valid && s.late_wb.rob_id == id;
  endfunction

  function automatic logic tb_store_shown(rob_id_t id, tb_sample_t s);
    logic shown;
    shown = 1'b0;
    for (int k = 0; k < CMPL_PORTS; k++) begin
      if (s.st_cmpl_valid[k] && s.st_cmpl_rob_id[k] == id) shown = 1'b1;
    end
    return shown;
  endfunction

  // A store's completion or a load's miss data, shown in this cycle
  function automatic logic tb_completion_shown(logic store, rob_id_t id, tb_sample_t s);
    return store ? tb_store_shown(id, s) : tb_late_shown(id, s);
  endfunction

  // Retirement stops at the first open operation that shows no completion in
  // the cycle, and short of a load named by the replay request of the cycle,
  // so the retire counts follow the LSU outputs combinationally
  function automatic tb_drive_t tb_retire_counts(tb_drive_t d, tb_retire_plan_t plan,
                                                 tb_sample_t s);
    int unsigned loads;
    int unsigned stores;
    bit          stopped;
    loads   = 0;
    stores  = 0;
    stopped = 1'b0;
    for (int k = 0; k < RETIRE_OPS; k++) begin
      if (k >= int'(plan.ops)) stopped = 1'b1;
      if (plan.open[k] && !tb_completion_shown(plan.holds_sq[k], plan.rob_id[k], s)) begin
        stopped = 1'b1;
      end
      if (!plan.retire_named && s.replay_valid && plan.rob_id[k] == s.replay_rob_id) begin
        stopped = 1'b1;
      end
      if (!stopped) begin
        loads += int'(plan.holds_lq[k]);
        stores += int'(plan.holds_sq[k]);
      end
    end
    d.ld_retire_cnt = 3'(loads);
    d.st_retire_cnt = 2'(stores);
    return d;
  endfunction

  // ===========================================================================
  // DTLB view
  // ===========================================================================

  typedef struct packed {
    logic valid;
    vpn_t vpn;
    ppn_t ppn;
    logic readable;
    logic writable;
    logic access_fault;
  } tb_tlb_entry_t;

  typedef tb_tlb_entry_t [TLB_SLOTS-1:0] tb_tlb_view_t;

  // Same-cycle DTLB answer from the installed entries
  function automatic dtlb_rsp_t tb_tlb_lookup(tb_tlb_view_t view, dtlb_req_t req);
    dtlb_rsp_t rsp;
    rsp = '0;
    for (int i = 0; i < TLB_SLOTS; i++) begin
      if (view[i].valid && view[i].vpn == req.vpn) begin
        rsp.hit          = 1'b1;
        rsp.ppn          = view[i].ppn;
        rsp.page_fault   = req.store ? !view[i].writable : !view[i].readable;
        rsp.access_fault = !rsp.page_fault && view[i].access_fault;
      end
    end
    return rsp;
  endfunction

  // ===========================================================================
  // Program and ROB records
  // ===========================================================================

  typedef struct {
    mem_op_e     op;
    amo_op_e     amo;
    mem_size_e   size;
    logic        is_unsigned;
    logic        aq;
    logic        rl;
    logic [3:0]  fence_pred;
    logic [3:0]  fence_succ;
    logic        fence_tso;
    vaddr_t      va;
    xdata_t      data;
    vaddr_t      pc;
    int unsigned gap;          // non-memory ROB ids ahead of this operation
    int unsigned hold;         // idle dispatch cycles ahead of this operation
    int unsigned issue_delay;  // extra cycles before the scheduler may issue it
  } tb_op_t;

  typedef struct {
    rob_id_t     rob_id;
    int          prog_idx;        // -1 for non-memory and wrong-path entries
    logic        phantom;         // non-memory operation, complete at dispatch
    logic        wrong_path;
    tb_op_t      op;
    lq_ptr_t     lq_ptr;
    sq_ptr_t     sq_ptr;
    preg_t       pdst;
    logic        completed;
    int unsigned wb_count;
    int unsigned cmpl_count;
    xdata_t      wb_data;
    logic        exc;
    exc_cause_e  cause;
    vaddr_t      tval;
    logic        replay_pending;
    longint      replay_cycle;
    longint      flush_cycle;     // wrong path: cycle of the branch flush
  } tb_rob_entry_t;

  typedef struct {
    rob_id_t rob_id;
    tb_op_t  op;
    lq_ptr_t lq_ptr;
    sq_ptr_t sq_ptr;
    longint  addr_cycle;  // earliest address issue
    longint  data_cycle;  // earliest data issue
    logic    need_load;
    logic    need_addr;
    logic    need_data;
  } tb_sched_item_t;

  typedef struct packed {
    logic valid;
    logic readable;
    logic writable;
    logic access_fault;
    ppn_t ppn;
  } tb_pte_t;

  // ===========================================================================
  // Simulation status
  // ===========================================================================

  longint tb_cycle;
  int unsigned tb_errors;
  bit tb_hung;
  bit tb_trace;

  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", tb_cycle, msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("INFO  cycle %0d: %s", tb_cycle, msg);
  endfunction

  // ===========================================================================
  // Expected check failures and waived checks
  // ===========================================================================
  // Only the checker assertion named by tb_expected_check is counted instead
  // of failing, and only a test that breaks a rule on purpose names one. The
  // test then fails unless that assertion fired.

  string       tb_expected_check;
  int unsigned tb_expected_fires;
  string       tb_replay_bound_waiver;

  function automatic void tb_check_failed(string check, string msg);
    if (tb_expected_check != "" && check == tb_expected_check) begin
      tb_expected_fires++;
      $display("EXPECTED cycle %0d: %s: %s", tb_cycle, check, msg);
    end else begin
      tb_error(msg);
    end
  endfunction

  // A test whose ROB must flush later than the bound F turns that one check
  // off, and the protocol checker prints the reason
  function automatic void tb_waive_replay_bound(string reason);
    tb_replay_bound_waiver = reason;
  endfunction

  // ===========================================================================
  // Architectural helpers
  // ===========================================================================
  // Written here rather than taken from the design package so that expected
  // values never share code with the design.

  function automatic int unsigned tb_bytes(mem_size_e size);
    case (size)
      SIZE_B:  return 1;
      SIZE_H:  return 2;
      SIZE_W:  return 4;
      default: return 8;
    endcase
  endfunction

  function automatic logic tb_aligned(vaddr_t va, mem_size_e size);
    return (va % 64'(tb_bytes(size))) == 0;
  endfunction

  function automatic xdata_t tb_extend(xdata_t raw, mem_size_e size, logic is_unsigned);
    int unsigned bits;
    xdata_t      mask;
    bits = 8 * tb_bytes(size);
    if (bits == 64) return raw;
    mask = (64'd1 << bits) - 64'd1;
    raw  = raw & mask;
    if (!is_unsigned && raw[bits-1]) raw = raw | ~mask;
    return raw;
  endfunction

  function automatic logic tb_killed(rob_id_t id, rob_id_t flush_id, rob_id_t head);
    rob_id_t id_age;
    rob_id_t flush_age;
    id_age    = id - head;
    flush_age = flush_id - head;
    return id_age >= flush_age;
  endfunction

  function automatic logic [7:0] tb_init_byte(paddr_t pa);
    logic [63:0] h;
    h = 64'(pa) * 64'h9e37_79b9_7f4a_7c15;
    h = h ^ (h >> 29);
    return h[15:8];
  endfunction

  function automatic paddr_t tb_pa(ppn_t ppn, vaddr_t va);
    return {ppn, va[PAGE_OFS_W-1:0]};
  endfunction

  typedef class tb_cfg;
  typedef class tb_random;
  typedef class tb_memory;
  typedef class tb_page_table;
  typedef class tb_program;
  typedef class tb_ref_model;
  typedef class tb_rob;
  typedef class tb_dispatch;
  typedef class tb_scheduler;
  typedef class tb_dtlb;
  typedef class tb_l1d;
  typedef class tb_regs;
  typedef class tb_isa_trace;
  typedef class tb_env;

  `include "tb_cfg.svh"
  `include "tb_random.svh"
  `include "tb_memory.svh"
  `include "tb_page_table.svh"
  `include "tb_program.svh"
  `include "tb_ref_model.svh"
  `include "tb_rob.svh"
  `include "tb_dispatch.svh"
  `include "tb_scheduler.svh"
  `include "tb_dtlb.svh"
  `include "tb_l1d.svh"
  `include "tb_regs.svh"
  `include "tb_trace.svh"
  `include "tb_env.svh"

  // Knobs of the running environment, read by the end-to-end bound check
  tb_cfg tb_bound_cfg;

endpackage
