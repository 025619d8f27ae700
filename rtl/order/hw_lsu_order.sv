// =============================================================================
// hw_lsu_order.sv : Fences, atomics and faults at the ROB head
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_order
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
) (
    input logic clk_i,
    input logic rst_ni,

    input rob_id_t rob_head_id_i,
    input logic    flush_valid_i,
    input rob_id_t flush_rob_id_i,

    input  lq_head_t lq_head_i,
    output logic     lq_head_done_o,
    input  sq_head_t sq_head_i,
    output logic     sq_head_done_o,
    input  logic     sq_committed_empty_i,
    input  logic     csb_empty_i,
    output logic     csb_drain_o,

    input logic       l1d_online_i,
    input logic       inv_valid_i,
    input line_addr_t inv_line_i,

    output logic         amo_valid_o,
    output l1d_amo_req_t amo_o,
    input  logic         amo_ready_i,
    input  logic         amo_rsp_valid_i,
    input  l1d_amo_rsp_t amo_rsp_i,

    output late_req_t late_req_o,
    input  logic      late_gnt_i,

    output lq_replay_t ld_half_req_o,
    input  logic       ld_half_ready_i,
    input  half_rsp_t  ld_half_i,
    input  logic       fill_take_i,
    input  l1d_fill_t  fill_i,
    output st_replay_t st_half_req_o,
    input  logic       st_half_ready_i,
    input  half_rsp_t  st_half_i,
    output logic       split_done_o,
    output logic       split_ppn_we_o,
    output ppn_t       split_ppn_lo_o,
    output ppn_t       split_ppn_hi_o,

    output logic       head_cmpl_valid_o,
    output head_cmpl_t head_cmpl_o,
    output logic       head_busy_o
);

  localparam int unsigned FenceWriteBit = 0;

  typedef enum logic [3:0] {
    ORD_IDLE  = 4'd0,  // watching the ROB head
    ORD_ARM   = 4'd1,  // head busy raised, request goes out next cycle
    ORD_REQ   = 4'd2,  // atomic request presented
    ORD_RSP   = 4'd3,  // waiting for the atomic response
    ORD_WB    = 4'd4,  // result waiting for the late port
    ORD_DONE  = 4'd5,  // finished, until the ROB retires or flushes it
    ORD_SPLIT = 4'd6   // split access halves in the sequencer
  } ord_state_e;

  typedef logic [VPN_W+DW_IN_PAGE_W-1:0] vdw_t;

  typedef struct packed {
    rob_id_t                rob_id;
    mem_op_e                op;
    mem_size_e              size;
    logic                   is_unsigned;
    logic [DWORD_OFS_W-1:0] dw_ofs;
    preg_t                  pdst;
    line_addr_t             line;
    lq_ptr_t                lq_ptr;
    vdw_t                   vdw;          // virtual doubleword of a split access
  } head_op_t;

  ord_state_e   state_q;
  ord_state_e   state_d;
  head_op_t     op_q;
  head_op_t     op_d;
  logic         busy_q;
  logic         busy_d;
  logic         amo_valid_q;
  logic         amo_valid_d;
  l1d_amo_req_t amo_q;
  l1d_amo_req_t amo_d;
  logic         late_valid_q;
  logic         late_valid_d;
  wb_t          late_wb_q;
  wb_t          late_wb_d;
  logic         cmpl_valid_q;
  logic         cmpl_valid_d;
  head_cmpl_t   cmpl_q;
  head_cmpl_t   cmpl_d;
  logic         lq_done_q;
  logic         lq_done_d;
  logic         sq_done_q;
  logic         sq_done_d;
  logic         res_valid_q;
  logic         res_valid_d;
  line_addr_t   res_line_q;
  line_addr_t   res_line_d;

  // ROB head view
  logic         lq_at_head;
  logic         sq_at_head;
  logic         head_flushed;
  logic         op_killed;
  logic         drained;
  line_addr_t   lq_line;
  line_addr_t   sq_line;
  paddr_t       lq_paddr;
  paddr_t       sq_paddr;
  vaddr_t       sq_tval;
  logic         lq_mem;
  logic         lq_mem_at_head;
  logic         lq_atomic_sq;
  logic         lq_fence;
  logic         fence_drain;
  logic         sq_ready;

  // Head actions
  logic         lq_fault;
  logic         atomic_fault;
  logic         store_fault;
  logic         any_fault;
  logic         fence_go;
  logic         lr_go;
  logic         amo_go;
  logic         sc_ready;
  logic         sc_fail;
  logic         sc_go;
  logic         split_load_go;
  logic         split_store_go;

  // Reservation and response
  logic         inv_hits_res;
  logic         sc_res_ok;
  logic         armed_sc_ok;
  logic         sc_consume;
  logic         rsp_take;
  logic         lr_res_set;
  xdata_t       rsp_result;

  // Split access
  logic         split_store;
  logic         split_start;
  logic         split_load_done;
  xdata_t       split_load_data;
  logic         split_store_done;
  logic         split_fault;
  exc_cause_e   split_fault_cause;
  vaddr_t       split_fault_tval;

  // ===========================================================================
  // ROB head view
  // ===========================================================================

  assign lq_at_head = lq_head_i.valid && (lq_head_i.rob_id == rob_head_id_i);
  assign sq_at_head = sq_head_i.valid && (sq_head_i.rob_id == rob_head_id_i);
  assign head_flushed = flush_valid_i && rob_killed(rob_head_id_i, flush_rob_id_i, rob_head_id_i);
  // Kill only while the operation is the ROB head, because a retired one
  // falls behind the new head and would look killed
  assign op_killed = head_flushed && (op_q.rob_id == rob_head_id_i);
  assign drained = sq_committed_empty_i && csb_empty_i;

  // A head operation that waits for the drain ends the CSB hold-back
  logic csb_drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csb_drain_q <= 1'b0;
    end else begin
      csb_drain_q <= lq_at_head && !lq_head_i.exc && !csb_empty_i
                  && ((lq_fence && fence_drain) || (lq_head_i.op == OP_LR) || lq_atomic_sq
                      || ((lq_head_i.op == OP_LOAD) && lq_head_i.split));
    end
  end

  assign csb_drain_o = csb_drain_q;

  // Pages hold the physical page number once translated
  assign lq_paddr = {lq_head_i.page[PPN_W-1:0], lq_head_i.offset};
  assign sq_paddr = {sq_head_i.page[PPN_W-1:0], sq_head_i.offset};
  assign lq_line = lq_paddr[PA_W-1:LINE_OFS_W];
  assign sq_line = sq_paddr[PA_W-1:LINE_OFS_W];

  // A faulting store keeps its virtual page
  assign sq_tval = {sq_head_i.page, sq_head_i.offset};

  assign lq_mem = (lq_head_i.op == OP_LOAD) || (lq_head_i.op == OP_LR);
  assign lq_mem_at_head = lq_at_head && lq_mem;
  assign lq_atomic_sq = (lq_head_i.op == OP_SC) || (lq_head_i.op == OP_AMO);
  assign lq_fence = (lq_head_i.op == OP_FENCE) || (lq_head_i.op == OP_FENCE_I);
  assign sq_ready = sq_at_head && sq_head_i.addr_valid && sq_head_i.data_valid;

  assign fence_drain = (lq_head_i.op == OP_FENCE_I)
                    || lq_head_i.fence_pred[FenceWriteBit]
                    || lq_head_i.fence_tso;

  // ===========================================================================
  // Head actions
  // ===========================================================================

  assign lq_fault = lq_at_head && lq_mem && lq_head_i.exc;
  assign atomic_fault = lq_at_head && lq_atomic_sq && sq_at_head && sq_head_i.exc;
  assign store_fault = sq_at_head && (sq_head_i.op == OP_STORE) && sq_head_i.exc;
  assign any_fault = lq_fault || atomic_fault || store_fault;

  assign fence_go = lq_at_head && lq_fence && (!fence_drain || (drained && l1d_online_i));

  assign lr_go = lq_at_head
              && (lq_head_i.op == OP_LR)
              && !lq_head_i.exc
              && lq_head_i.at_head
              && lq_head_i.translated
              && !lq_head_i.split
              && drained
              && l1d_online_i;

  assign amo_go = lq_at_head
               && (lq_head_i.op == OP_AMO)
               && sq_ready
               && !sq_head_i.exc
               && drained
               && l1d_online_i;

  // An invalidation of the reserved line in the same cycle comes first
  assign inv_hits_res = inv_valid_i && res_valid_q && (inv_line_i == res_line_q);
  assign sc_res_ok = res_valid_q && !inv_hits_res && (res_line_q == sq_line);
  assign armed_sc_ok = res_valid_q && !inv_hits_res && (res_line_q == op_q.line);

  assign sc_ready = lq_at_head && (lq_head_i.op == OP_SC) && sq_ready && !sq_head_i.exc;
  assign sc_fail = sc_ready && !sc_res_ok;
  assign sc_go = sc_ready && sc_res_ok && drained && l1d_online_i;

  // A drained split load needs no forwarding, so each half reads the L1D alone
  assign split_load_go = lq_at_head
                      && (lq_head_i.op == OP_LOAD)
                      && lq_head_i.split
                      && !lq_head_i.exc
                      && lq_head_i.at_head
                      && drained
                      && l1d_online_i;

  // The split page register of the SQ is free once no committed store is left
  assign split_store_go = sq_at_head
                       && (sq_head_i.op == OP_STORE)
                       && sq_head_i.split
                       && !sq_head_i.exc
                       && sq_head_i.addr_valid
                       && sq_head_i.data_valid
                       && sq_committed_empty_i;

  // ===========================================================================
  // Split access sequencer
  // ===========================================================================

  assign split_store = op_q.op == OP_STORE;

  // A split load that crosses a page translates its first page before either half is read
  hw_lsu_order_split u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (split_start),
      .start_probe_i  (split_load_go && (&op_d.vdw[DW_IN_PAGE_W-1:0])),
      .start_store_i  (split_store_go),
      .kill_i         (op_killed),
      .store_i        (split_store),
      .vdw_i          (op_q.vdw),
      .dw_ofs_i       (op_q.dw_ofs),
      .size_i         (op_q.size),
      .is_unsigned_i  (op_q.is_unsigned),
      .lq_ptr_i       (op_q.lq_ptr),
      .sq_ptr_i       (sq_head_i.sq_ptr),
      .ld_half_req_o  (ld_half_req_o),
      .ld_half_ready_i(ld_half_ready_i),
      .ld_half_i      (ld_half_i),
      .fill_take_i    (fill_take_i),
      .fill_i         (fill_i),
      .st_half_req_o  (st_half_req_o),
      .st_half_ready_i(st_half_ready_i),
      .st_half_i      (st_half_i),
      .load_done_o    (split_load_done),
      .load_data_o    (split_load_data),
      .load_halves_o  (late_req_o.halves),
      .store_done_o   (split_store_done),
      .fault_o        (split_fault),
      .fault_cause_o  (split_fault_cause),
      .fault_tval_o   (split_fault_tval),
      .split_done_o   (split_done_o),
      .split_ppn_we_o (split_ppn_we_o),
      .split_ppn_lo_o (split_ppn_lo_o),
      .split_ppn_hi_o (split_ppn_hi_o)
  );

  // ===========================================================================
  // Atomic response
  // ===========================================================================

  assign rsp_take = amo_rsp_valid_i
                 && ((state_q == ORD_RSP) || ((state_q == ORD_REQ) && amo_ready_i));

  assign rsp_result = (op_q.op == OP_SC) ? XLEN'(amo_rsp_i.sc_fail) : load_format(
      amo_rsp_i.data, op_q.dw_ofs, op_q.size, op_q.is_unsigned
  );

  // The reservation starts when the L1D takes the LR, so that a store of another hart between
  // the read and the response still clears it
  assign lr_res_set = (state_q == ORD_REQ) && amo_ready_i && (op_q.op == OP_LR)
                   && !(inv_valid_i && (inv_line_i == op_q.line));

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_comb begin
    state_d      = state_q;
    op_d         = op_q;
    busy_d       = busy_q;
    amo_valid_d  = amo_valid_q;
    amo_d        = amo_q;
    late_valid_d = late_valid_q;
    late_wb_d    = late_wb_q;
    cmpl_valid_d = 1'b0;
    cmpl_d       = cmpl_q;
    lq_done_d    = 1'b0;
    sq_done_d    = 1'b0;
    sc_consume   = 1'b0;
    split_start  = 1'b0;

    unique case (state_q)
      ORD_IDLE: begin
        op_d.rob_id = rob_head_id_i;
        op_d.op = lq_at_head ? lq_head_i.op : OP_STORE;
        op_d.size = lq_at_head ? lq_head_i.size : sq_head_i.size;
        op_d.is_unsigned = lq_at_head && lq_head_i.is_unsigned && (lq_head_i.op == OP_LOAD);

        // A younger LR or load at the LQ head must not lend its address to a store at the head
        op_d.dw_ofs = lq_mem_at_head ? lq_head_i.offset[DWORD_OFS_W-1:0]
                                     : sq_head_i.offset[DWORD_OFS_W-1:0];
        op_d.line = lq_mem_at_head ? lq_line : sq_line;
        op_d.vdw = lq_mem_at_head ? {lq_head_i.page, lq_head_i.offset[PAGE_OFS_W-1:DWORD_OFS_W]}
                                  : {sq_head_i.page, sq_head_i.offset[PAGE_OFS_W-1:DWORD_OFS_W]};
        op_d.pdst = lq_head_i.pdst;
        op_d.lq_ptr = lq_head_i.lq_ptr;

        cmpl_d.rob_id = rob_head_id_i;
        cmpl_d.exc = any_fault;
        cmpl_d.cause = lq_fault ? lq_head_i.cause : sq_head_i.cause;
        cmpl_d.tval = lq_fault ? lq_head_i.tval : sq_tval;

        late_wb_d.pdst = lq_head_i.pdst;
        late_wb_d.rob_id = rob_head_id_i;
        late_wb_d.data = XLEN'(1);

        amo_d.kind  = (lq_head_i.op == OP_LR) ? ATOM_LR :
                      (lq_head_i.op == OP_SC) ? ATOM_SC : ATOM_AMO;
        amo_d.amo = lq_head_i.amo;
        amo_d.size = lq_head_i.size;
        amo_d.aq = lq_head_i.aq || (MemModel == MM_RVTSO);
        amo_d.rl = lq_head_i.rl || (MemModel == MM_RVTSO);
        amo_d.paddr = lq_mem_at_head ? lq_paddr : sq_paddr;
        amo_d.data = lq_mem_at_head ? '0 : sq_head_i.data;

        if (head_flushed) begin
          state_d = ORD_IDLE;
        end else if (any_fault) begin
          cmpl_valid_d = 1'b1;
          lq_done_d    = lq_fault || atomic_fault;
          sq_done_d    = atomic_fault || store_fault;
          state_d      = ORD_DONE;
        end else if (fence_go) begin
          cmpl_valid_d = 1'b1;
          lq_done_d    = 1'b1;
          state_d      = ORD_DONE;
        end else if (sc_fail) begin
          late_valid_d = 1'b1;
          sc_consume   = 1'b1;
          state_d      = ORD_WB;
        end else if (lr_go || amo_go || sc_go) begin
          busy_d  = 1'b1;
          state_d = ORD_ARM;
        end else if (split_load_go || split_store_go) begin
          split_start = 1'b1;
          state_d     = ORD_SPLIT;
        end
      end

      ORD_SPLIT: begin
        if (op_killed) begin
          state_d = ORD_IDLE;
        end else if (split_load_done) begin
          late_valid_d   = 1'b1;
          late_wb_d.data = split_load_data;
          state_d        = ORD_WB;
        end else if (split_store_done) begin
          state_d = ORD_DONE;
        end else if (split_fault) begin
          cmpl_valid_d = 1'b1;
          cmpl_d.exc   = 1'b1;
          cmpl_d.cause = split_fault_cause;
          cmpl_d.tval  = split_fault_tval;
          lq_done_d    = !split_store;
          sq_done_d    = split_store;
          state_d      = ORD_DONE;
        end
      end

      // A flush that takes the head in this cycle cancels the request
      ORD_ARM: begin
        if (op_killed) begin
          busy_d  = 1'b0;
          state_d = ORD_IDLE;
        end else if ((op_q.op == OP_SC) && !armed_sc_ok) begin
          busy_d       = 1'b0;
          late_valid_d = 1'b1;
          sc_consume   = 1'b1;
          state_d      = ORD_WB;
        end else begin
          amo_valid_d = 1'b1;
          sc_consume  = op_q.op == OP_SC;
          state_d     = ORD_REQ;
        end
      end

      ORD_REQ: begin
        if (amo_ready_i) begin
          amo_valid_d = 1'b0;
          state_d     = ORD_RSP;
        end
        if (rsp_take) begin
          late_valid_d   = 1'b1;
          late_wb_d.data = rsp_result;
          state_d        = ORD_WB;
        end
      end

      ORD_RSP: begin
        if (rsp_take) begin
          late_valid_d   = 1'b1;
          late_wb_d.data = rsp_result;
          state_d        = ORD_WB;
        end
      end

      // Only a local SC failure or a split load can be flushed here, because neither holds
      // head busy. An SC that failed in ORD_ARM dropped it on the way.
      ORD_WB: begin
        if (op_killed) begin
          busy_d       = 1'b0;
          late_valid_d = 1'b0;
          state_d      = ORD_IDLE;
        end else if (late_gnt_i) begin
          late_valid_d = 1'b0;
          lq_done_d    = 1'b1;
          sq_done_d    = (op_q.op == OP_SC) || (op_q.op == OP_AMO);
          state_d      = ORD_DONE;
        end
      end

      ORD_DONE: begin
        if ((rob_head_id_i != op_q.rob_id) || op_killed) begin
          busy_d  = 1'b0;
          state_d = ORD_IDLE;
        end
      end

      default: begin
        state_d = ORD_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ORD_IDLE;
      busy_q       <= 1'b0;
      amo_valid_q  <= 1'b0;
      late_valid_q <= 1'b0;
      cmpl_valid_q <= 1'b0;
      lq_done_q    <= 1'b0;
      sq_done_q    <= 1'b0;
    end else begin
      state_q      <= state_d;
      busy_q       <= busy_d;
      amo_valid_q  <= amo_valid_d;
      late_valid_q <= late_valid_d;
      cmpl_valid_q <= cmpl_valid_d;
      lq_done_q    <= lq_done_d;
      sq_done_q    <= sq_done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    op_q      <= op_d;
    amo_q     <= amo_d;
    late_wb_q <= late_wb_d;
    cmpl_q    <= cmpl_d;
  end

  // ===========================================================================
  // LR reservation
  // ===========================================================================

  // Any SC uses it up, and a flush of the ROB head (a trap) drops it
  always_comb begin
    res_valid_d = res_valid_q && !inv_hits_res && !head_flushed && !sc_consume;
    res_line_d  = res_line_q;
    if (lr_res_set) begin
      res_valid_d = 1'b1;
      res_line_d  = op_q.line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= res_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    res_line_q <= res_line_d;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign amo_valid_o       = amo_valid_q;
  assign amo_o             = amo_q;
  assign late_req_o.wb     = late_wb_q;
  assign head_cmpl_valid_o = cmpl_valid_q;
  assign head_cmpl_o       = cmpl_q;
  assign head_busy_o       = busy_q;
  assign lq_head_done_o    = lq_done_q;
  assign sq_head_done_o    = sq_done_q;

  // The kill masks the request to keep a dead ROB id off the late port,
  // because a local SC failure can be flushed in its writeback cycle
  assign late_req_o.valid  = late_valid_q && !op_killed;
  assign late_req_o.busy   = late_valid_q;

  logic unused_inputs;
  assign unused_inputs = ^lq_head_i.fence_succ;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_HANDSHAKE(a_amo_handshake, amo_valid_o, amo_ready_i, amo_o)
  `HW_ASSERT(a_late_handshake, (late_req_o.valid && !late_gnt_i) |=> late_valid_q)
  `HW_ASSERT(a_late_stable, (late_req_o.valid && !late_gnt_i) |=> $stable(late_wb_q))
  // A response owed from before a reset can arrive while the L1D is still offline
  `HW_ASSERT_NEVER(a_rsp_unexpected, amo_rsp_valid_i && l1d_online_i && !rsp_take)
  `HW_ASSERT_NEVER(a_busy_head_flushed, busy_q && (state_q != ORD_ARM) && op_killed)
  `HW_ASSERT_NEVER(a_request_without_busy, amo_valid_o && !head_busy_o)
  `HW_ASSERT(a_busy_leads_request, $rose(amo_valid_o) |-> $past(head_busy_o))
  `HW_ASSERT_NEVER(a_request_undrained, amo_valid_o && !drained)
  `HW_ASSERT_NEVER(a_sc_unreserved,
                   (state_q == ORD_ARM) && amo_valid_d && (op_q.op == OP_SC) && !armed_sc_ok)
  `HW_ASSERT(a_cmpl_pulse, head_cmpl_valid_o |=> !head_cmpl_valid_o)
  `HW_ASSERT(a_lq_done_pulse, lq_head_done_o |=> !lq_head_done_o)
  `HW_ASSERT_KNOWN(a_outputs_known, {amo_valid_o, late_req_o.valid, head_cmpl_valid_o, head_busy_o,
                                     lq_head_done_o, sq_head_done_o})

  `HW_ASSERT_NEVER(a_split_ppn_busy, split_ppn_we_o && !sq_committed_empty_i)
  `HW_ASSERT_NEVER(a_split_outcome_idle,
                   (split_load_done || split_store_done || split_fault) && (state_q != ORD_SPLIT))

  `HW_COVER(c_fence_drain_wait, (state_q == ORD_IDLE) && lq_at_head && lq_fence && !fence_go)
  `HW_COVER(c_sc_local_fail, (state_q == ORD_IDLE) && sc_fail && !head_flushed)
  `HW_COVER(c_sc_lost_when_armed, (state_q == ORD_ARM) && (op_q.op == OP_SC) && !armed_sc_ok)
  `HW_COVER(c_arm_cancelled, (state_q == ORD_ARM) && op_killed)

`ifndef SYNTHESIS
  // Cycles of a head operation's wait that are not spent on an input
  localparam int unsigned HeadOwnBound = 7;

  logic       head_waiting;
  logic       head_fault;
  logic       head_drains;
  logic       head_input_wait;
  logic [3:0] head_own_q;

  assign head_waiting = lq_at_head && lq_head_i.at_head && !lq_head_i.split;
  assign head_fault = lq_head_i.exc || (lq_atomic_sq && sq_at_head && sq_head_i.exc);
  assign head_drains = !head_fault && !((lq_head_i.op == OP_FENCE) && !fence_drain);
  assign head_input_wait = (head_drains && !(drained && l1d_online_i))
                        || (lq_atomic_sq && !sq_ready)
                        || ((state_q == ORD_REQ) && !amo_ready_i)
                        || ((state_q == ORD_RSP) && !amo_rsp_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_own_q <= '0;
    end else begin
      head_own_q <= (head_waiting && !head_flushed) ? head_own_q + 4'(!head_input_wait) : '0;
    end
  end
`endif

  `HW_ASSERT(a_head_own_bound, head_waiting |-> (32'(head_own_q) < HeadOwnBound))

endmodule
