// =============================================================================
// tb_protocol_checker.sv : channel assertions on the LSU ports
// =============================================================================

module tb_protocol_checker
  import hw_lsu_pkg::*;
  import tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [DISP_WIDTH-1:0] disp_valid_i,
    input disp_slot_t [DISP_WIDTH-1:0] disp_slot_i,
    input logic                        disp_ready_o,
    input lq_ptr_t                     lq_tail_o,
    input sq_ptr_t                     sq_tail_o,

    input logic      [LD_PIPES-1:0] ld_issue_valid_i,
    input ld_issue_t [LD_PIPES-1:0] ld_issue_i,
    input logic      [LD_PIPES-1:0] ld_issue_ready_o,
    input logic      [ST_PIPES-1:0] st_issue_valid_i,
    input st_issue_t [ST_PIPES-1:0] st_issue_i,
    input logic      [ST_PIPES-1:0] st_issue_ready_o,

    input logic       [  LD_PIPES-1:0] ld_wake_valid_o,
    input preg_t      [  LD_PIPES-1:0] ld_wake_pdst_o,
    input logic       [  LD_PIPES-1:0] ld_wb_valid_o,
    input wb_t        [  LD_PIPES-1:0] ld_wb_o,
    input logic       [  LD_PIPES-1:0] ld_cancel_valid_o,
    input preg_t      [  LD_PIPES-1:0] ld_cancel_pdst_o,
    input logic                        late_wb_valid_o,
    input logic       [CMPL_PORTS-1:0] st_cmpl_valid_o,
    input logic                        head_cmpl_valid_o,
    input head_cmpl_t                  head_cmpl_o,

    input rob_id_t    rob_head_id_i,
    input logic [2:0] ld_retire_cnt_i,
    input logic       flush_valid_i,
    input rob_id_t    flush_rob_id_i,
    input logic       flush_request_i,
    input logic       replay_valid_o,
    input rob_id_t    replay_rob_id_o,
    input logic       head_busy_o,

    input logic         [TLB_PORTS-1:0] dtlb_req_valid_o,
    input dtlb_req_t    [TLB_PORTS-1:0] dtlb_req_o,
    input dtlb_rsp_t    [TLB_PORTS-1:0] dtlb_rsp_i,
    input logic         [ LD_PIPES-1:0] l1d_ld_req_valid_o,
    input logic         [ LD_PIPES-1:0] l1d_ld_tag_valid_o,
    input logic                         l1d_fill_valid_i,
    input l1d_fill_t                    l1d_fill_i,
    input logic                         l1d_fill_ready_o,
    input logic                         l1d_wr_valid_o,
    input l1d_wr_t                      l1d_wr_o,
    input logic                         l1d_wr_ready_i,
    input logic         [ ST_PIPES-1:0] l1d_pf_valid_o,
    input logic                         l1d_amo_valid_o,
    input l1d_amo_req_t                 l1d_amo_o,
    input logic                         l1d_amo_ready_i,

    input logic reg_req_valid_i,
    input logic reg_rsp_valid_o
);

  logic valid_outputs;
  logic ready_outputs;

  assign valid_outputs = |ld_wake_valid_o || |ld_wb_valid_o || |ld_cancel_valid_o ||
                         late_wb_valid_o || |st_cmpl_valid_o || head_cmpl_valid_o ||
                         replay_valid_o || |dtlb_req_valid_o || |l1d_ld_req_valid_o ||
                         |l1d_ld_tag_valid_o || l1d_wr_valid_o || |l1d_pf_valid_o ||
                         l1d_amo_valid_o || reg_rsp_valid_o;
  assign ready_outputs = disp_ready_o || |ld_issue_ready_o || |st_issue_ready_o ||
                         l1d_fill_ready_o;

  // ===========================================================================
  // Live operations behind the DTLB requests
  // ===========================================================================
  // A replay carries no queue index, so a replayed lookup is matched by its
  // page against the entries whose first lookup missed, and against the two
  // pages of an access that crosses a doubleword, whose halves are looked up
  // again at the ROB head. Such an entry stays marked until a flush kills it
  // or its index is allocated again, which can only let a request pass, never
  // fail one.

  rob_id_t                 lq_rob_id   [LQ_DEPTH];
  logic                    lq_tlb_wait [LQ_DEPTH];
  vpn_t                    lq_page     [LQ_DEPTH];
  mem_size_e               lq_size     [LQ_DEPTH];
  logic                    lq_split    [LQ_DEPTH];
  vpn_t                    lq_split_page[LQ_DEPTH];
  rob_id_t                 sq_rob_id   [SQ_DEPTH];
  logic                    sq_tlb_wait [SQ_DEPTH];
  vpn_t                    sq_page     [SQ_DEPTH];
  mem_size_e               sq_size     [SQ_DEPTH];
  logic                    sq_split    [SQ_DEPTH];
  vpn_t                    sq_split_page[SQ_DEPTH];

  logic    [TLB_PORTS-1:0] issued_q;
  logic    [TLB_PORTS-1:0] replayed_q;
  vpn_t    [TLB_PORTS-1:0] issue_page_q;
  int unsigned             issue_idx_q [TLB_PORTS];
  logic    [TLB_PORTS-1:0] live_request;

  function automatic vaddr_t issue_va(xdata_t base, logic [11:0] offset);
    return base + {{(VA_W - 12) {offset[11]}}, offset};
  endfunction

  function automatic vpn_t issue_page(xdata_t base, logic [11:0] offset);
    vaddr_t va;
    va = issue_va(base, offset);
    return va[VA_W-1:PAGE_OFS_W];
  endfunction

  // Counted with the testbench's own size helper, not the design package's
  function automatic bit issue_crosses(xdata_t base, logic [11:0] offset, mem_size_e size);
    vaddr_t va;
    va = issue_va(base, offset);
    return int'(va[2:0]) + tb_bytes(size) > 8;
  endfunction

  function automatic bit takes_sq(mem_op_e op);
    return op == OP_STORE || op == OP_SC || op == OP_AMO;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LQ_DEPTH; i++) begin
        lq_tlb_wait[i] <= 1'b0;
        lq_split[i]    <= 1'b0;
      end
      for (int i = 0; i < SQ_DEPTH; i++) begin
        sq_tlb_wait[i] <= 1'b0;
        sq_split[i]    <= 1'b0;
      end
      issued_q   <= '0;
      replayed_q <= '0;
    end else begin
      int unsigned lq_count;
      int unsigned sq_count;

      // First lookup of an issued operation missed
      for (int q = 0; q < TLB_PORTS; q++) begin
        if (dtlb_req_valid_o[q] && !dtlb_rsp_i[q].hit && issued_q[q]) begin
          if (q < LD_PIPES) begin
            lq_tlb_wait[issue_idx_q[q]] <= 1'b1;
            lq_page[issue_idx_q[q]]     <= dtlb_req_o[q].vpn;
          end else begin
            sq_tlb_wait[issue_idx_q[q]] <= 1'b1;
            sq_page[issue_idx_q[q]]     <= dtlb_req_o[q].vpn;
          end
        end
      end

      // Flush
      if (flush_valid_i) begin
        for (int i = 0; i < LQ_DEPTH; i++) begin
          if (tb_killed(lq_rob_id[i], flush_rob_id_i, rob_head_id_i)) begin
            lq_tlb_wait[i] <= 1'b0;
            lq_split[i]    <= 1'b0;
          end
        end
        for (int i = 0; i < SQ_DEPTH; i++) begin
          if (tb_killed(sq_rob_id[i], flush_rob_id_i, rob_head_id_i)) begin
            sq_tlb_wait[i] <= 1'b0;
            sq_split[i]    <= 1'b0;
          end
        end
      end

      // Allocation
      lq_count = 0;
      sq_count = 0;
      if (|disp_valid_i && disp_ready_o && !flush_valid_i) begin
        for (int k = 0; k < DISP_WIDTH; k++) begin
          int unsigned idx;
          if (!disp_valid_i[k]) continue;
          if (disp_slot_i[k].op != OP_STORE) begin
            idx              = (int'(lq_tail_o.idx) + lq_count) % LQ_DEPTH;
            lq_rob_id[idx]   <= disp_slot_i[k].rob_id;
            lq_tlb_wait[idx] <= 1'b0;
            lq_size[idx]     <= disp_slot_i[k].size;
            lq_split[idx]    <= 1'b0;
            lq_count++;
          end
          if (takes_sq(disp_slot_i[k].op)) begin
            idx              = (int'(sq_tail_o.idx) + sq_count) % SQ_DEPTH;
            sq_rob_id[idx]   <= disp_slot_i[k].rob_id;
            sq_tlb_wait[idx] <= 1'b0;
            sq_size[idx]     <= disp_slot_i[k].size;
            sq_split[idx]    <= 1'b0;
            sq_count++;
          end
        end
      end

      // Issue and replay cycles seen by the next lookup
      for (int p = 0; p < LD_PIPES; p++) begin
        int unsigned idx;
        idx            = int'(ld_issue_i[p].lq_ptr.idx);
        issued_q[p]    <= ld_issue_valid_i[p] && ld_issue_ready_o[p] &&
                          !(flush_valid_i && tb_killed(lq_rob_id[idx], flush_rob_id_i, rob_head_id_i));
        replayed_q[p]  <= !ld_issue_ready_o[p];
        issue_page_q[p] <= issue_page(ld_issue_i[p].base, ld_issue_i[p].offset);
        issue_idx_q[p] <= idx;
        if (ld_issue_valid_i[p] && ld_issue_ready_o[p] &&
            issue_crosses(ld_issue_i[p].base, ld_issue_i[p].offset, lq_size[idx])) begin
          lq_split[idx]      <= 1'b1;
          lq_split_page[idx] <= issue_page(ld_issue_i[p].base, ld_issue_i[p].offset);
        end
      end
      for (int p = 0; p < ST_PIPES; p++) begin
        int unsigned idx;
        idx = int'(st_issue_i[p].sq_ptr.idx);
        issued_q[LD_PIPES+p] <= st_issue_valid_i[p] && st_issue_ready_o[p] &&
                                !(flush_valid_i && tb_killed(sq_rob_id[idx], flush_rob_id_i,
                                                             rob_head_id_i));
        replayed_q[LD_PIPES+p] <= !st_issue_ready_o[p];
        issue_page_q[LD_PIPES+p] <= issue_page(st_issue_i[p].base, st_issue_i[p].offset);
        issue_idx_q[LD_PIPES+p] <= idx;
        if (st_issue_valid_i[p] && st_issue_ready_o[p] &&
            issue_crosses(st_issue_i[p].base, st_issue_i[p].offset, sq_size[idx])) begin
          sq_split[idx]      <= 1'b1;
          sq_split_page[idx] <= issue_page(st_issue_i[p].base, st_issue_i[p].offset);
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < TLB_PORTS; q++) begin
      logic waiting;
      waiting = 1'b0;
      if (q < LD_PIPES) begin
        for (int i = 0; i < LQ_DEPTH; i++) begin
          if (lq_tlb_wait[i] && lq_page[i] == dtlb_req_o[q].vpn) waiting = 1'b1;
          if (lq_split[i] && (dtlb_req_o[q].vpn - lq_split_page[i]) <= vpn_t'(1)) waiting = 1'b1;
        end
      end else begin
        for (int i = 0; i < SQ_DEPTH; i++) begin
          if (sq_tlb_wait[i] && sq_page[i] == dtlb_req_o[q].vpn) waiting = 1'b1;
          if (sq_split[i] && (dtlb_req_o[q].vpn - sq_split_page[i]) <= vpn_t'(1)) waiting = 1'b1;
        end
      end
      live_request[q] = (dtlb_req_o[q].store == (q >= LD_PIPES)) &&
                        ((issued_q[q] && dtlb_req_o[q].vpn == issue_page_q[q]) ||
                         (replayed_q[q] && waiting));
    end
  end

  // ===========================================================================
  // Loads retired in the cycle
  // ===========================================================================
  // The LQ is empty in the first cycle after reset, so its head starts at the
  // tail shown then and moves by the retire count.

  logic    lq_head_known_q;
  lq_idx_t lq_head_q;
  lq_idx_t lq_head;
  logic    named_retires;

  assign lq_head = lq_head_known_q ? lq_head_q : lq_tail_o.idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_head_known_q <= 1'b0;
      lq_head_q       <= '0;
    end else begin
      lq_head_known_q <= 1'b1;
      lq_head_q       <= lq_idx_t'((int'(lq_head) + int'(ld_retire_cnt_i)) % LQ_DEPTH);
    end
  end

  always_comb begin
    named_retires = 1'b0;
    for (int k = 0; k < LD_RETIRE_W; k++) begin
      if (k < int'(ld_retire_cnt_i) &&
          lq_rob_id[(int'(lq_head) + k) % LQ_DEPTH] == replay_rob_id_o) begin
        named_retires = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Replay request to flush bound
  // ===========================================================================
  // The ROB flushes from a load named by a replay request within F cycles of
  // the request, unless an older flush kills the load first. A slot holds
  // each named load that is owed that flush, with the cycles since its first
  // request. A load retired in the cycle of its request is left to
  // a_named_not_retired. A test whose ROB must be slower waives the check.

  localparam int unsigned OwedSlots = 16;

  logic        owed_valid_q[OwedSlots];
  rob_id_t     owed_id_q   [OwedSlots];
  int unsigned owed_age_q  [OwedSlots];
  logic        bound_waived_q;
  logic        waiver_shown_q = 1'b0;
  logic        flush_overdue;
  rob_id_t     overdue_id;

  function automatic logic flush_kills(rob_id_t id);
    return flush_valid_i && tb_killed(id, flush_rob_id_i, rob_head_id_i);
  endfunction

  always_comb begin
    flush_overdue = 1'b0;
    overdue_id    = '0;
    for (int s = 0; s < OwedSlots; s++) begin
      if (owed_valid_q[s] && owed_age_q[s] >= REPLAY_FLUSH_MAX && !flush_kills(owed_id_q[s])) begin
        flush_overdue = 1'b1;
        overdue_id    = owed_id_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < OwedSlots; s++) begin
        owed_valid_q[s] <= 1'b0;
        owed_id_q[s]    <= '0;
        owed_age_q[s]   <= 0;
      end
    end else begin
      logic placed;
      placed = 1'b0;

      // Answered, reported or one cycle older
      for (int s = 0; s < OwedSlots; s++) begin
        if (owed_valid_q[s]) begin
          if (flush_kills(owed_id_q[s]) || owed_age_q[s] >= REPLAY_FLUSH_MAX) begin
            owed_valid_q[s] <= 1'b0;
          end else begin
            owed_age_q[s] <= owed_age_q[s] + 1;
          end
          if (replay_valid_o && owed_id_q[s] == replay_rob_id_o) placed = 1'b1;
        end
      end

      // New request
      if (replay_valid_o && !placed && !named_retires && !bound_waived_q &&
          !flush_kills(replay_rob_id_o)) begin
        for (int s = 0; s < OwedSlots; s++) begin
          if (!owed_valid_q[s] && !placed) begin
            owed_valid_q[s] <= 1'b1;
            owed_id_q[s]    <= replay_rob_id_o;
            owed_age_q[s]   <= 1;
            placed = 1'b1;
          end
        end
        if (!placed) tb_error("testbench: more loads owed a replay flush than the bound allows");
      end
    end
  end

  // Waiver and its reason, shown once
  always_ff @(posedge clk_i) begin
    bound_waived_q <= tb_replay_bound_waiver != "";
    if (tb_replay_bound_waiver != "" && !waiver_shown_q) begin
      tb_info($sformatf("replay request to flush bound F = %0d not checked in this test: %s",
                        REPLAY_FLUSH_MAX, tb_replay_bound_waiver));
      waiver_shown_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Closed load issue ports
  // ===========================================================================
  // Outside reset a load issue port is low in at most three consecutive
  // cycles. A longer run is reported once, in its fourth cycle.

  localparam int unsigned IssueClosedMax = 3;

  int unsigned issue_closed_q      [LD_PIPES];
  int unsigned issue_closed_longest[LD_PIPES] = '{default: 0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < LD_PIPES; p++) issue_closed_q[p] <= 0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        issue_closed_q[p] <= ld_issue_ready_o[p] ? 0 : issue_closed_q[p] + 1;
        if (!ld_issue_ready_o[p] && issue_closed_q[p] + 1 > issue_closed_longest[p]) begin
          issue_closed_longest[p] <= issue_closed_q[p] + 1;
        end
      end
    end
  end

  final begin
    $display("INFO  load issue ports: longest closed run %0d and %0d cycles, at most %0d allowed",
             issue_closed_longest[0], issue_closed_longest[1], IssueClosedMax);
  end

  // verilog_format: off

  a_replay_flush_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || bound_waived_q) !flush_overdue)
  else tb_error($sformatf("testbench: no flush from rob %0d within %0d cycles of its replay request",
                          overdue_id, REPLAY_FLUSH_MAX));

  // verilog_format: on

  // Properties keep their hand layout because the formatter splits $past()
  // and $stable() calls across lines.
  // verilog_format: off

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !valid_outputs && !ready_outputs)
  else tb_error("a valid or ready output is high during reset");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !$isunknown({valid_outputs, ready_outputs, head_busy_o}))
  else tb_error("a valid, ready or busy output is unknown");

  // ===========================================================================
  // Valid/ready stability
  // ===========================================================================

  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l1d_wr_valid_o && !l1d_wr_ready_i |=> l1d_wr_valid_o && $stable(l1d_wr_o))
  else tb_error("L1D write dropped or changed before it was taken");

  a_amo_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l1d_amo_valid_o && !l1d_amo_ready_i |=> l1d_amo_valid_o && $stable(l1d_amo_o))
  else tb_error("L1D atomic request dropped or changed before it was taken");

  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l1d_fill_valid_i && !l1d_fill_ready_o |=>
                   l1d_fill_valid_i && $stable(l1d_fill_i))
  else tb_error("testbench: miss data dropped or changed before it was taken");

  // Inputs from the core models may be withdrawn only in a cycle in which the
  // ROB asks for a flush, even one held back by head_busy_o, or in the cycle
  // after it
  a_disp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |disp_valid_i && !disp_ready_o && !flush_request_i |=>
                   flush_request_i || (disp_valid_i == $past(disp_valid_i) &&
                                       disp_slot_i == $past(disp_slot_i)))
  else tb_error("testbench: dispatch group changed before it was taken");

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_load_pipe

    a_issue_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_issue_valid_i[p] && !ld_issue_ready_o[p] && !flush_request_i |=>
                     flush_request_i || (ld_issue_valid_i[p] && $stable(ld_issue_i[p])))
    else tb_error($sformatf("testbench: load issue %0d changed before it was taken", p));

    a_issue_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !ld_issue_ready_o[p] |-> issue_closed_q[p] != IssueClosedMax)
    else tb_error($sformatf("load issue port %0d low in more than %0d consecutive cycles",
                            p, IssueClosedMax));

    a_tag_follows_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     l1d_ld_tag_valid_o[p] == $past(l1d_ld_req_valid_o[p]))
    else tb_error($sformatf("L1D tag on pipe %0d does not follow its request by one cycle", p));

    a_wake_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_wake_valid_o[p] |-> ##2
                     (ld_wb_valid_o[p] && ld_wb_o[p].pdst == $past(ld_wake_pdst_o[p], 2)) ||
                     (ld_cancel_valid_o[p] && ld_cancel_pdst_o[p] == $past(ld_wake_pdst_o[p], 2)))
    else tb_error($sformatf("load pipe %0d wakeup not followed by a writeback or cancel", p));

    a_wb_after_wake :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_wb_valid_o[p] |->
                     $past(ld_wake_valid_o[p], 2) && $past(ld_wake_pdst_o[p], 2) == ld_wb_o[p].pdst)
    else tb_error($sformatf("load pipe %0d writeback without its wakeup", p));

    a_cancel_after_wake :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_cancel_valid_o[p] |->
                     $past(ld_wake_valid_o[p], 2) && $past(ld_wake_pdst_o[p], 2) == ld_cancel_pdst_o[p])
    else tb_error($sformatf("load pipe %0d cancel without its wakeup", p));

    a_wb_or_cancel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(ld_wb_valid_o[p] && ld_cancel_valid_o[p]))
    else tb_error($sformatf("load pipe %0d shows a writeback and a cancel together", p));

  end

  for (genvar p = 0; p < ST_PIPES; p++) begin : g_store_pipe

    a_issue_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     st_issue_valid_i[p] && !st_issue_ready_o[p] && !flush_request_i |=>
                     flush_request_i || (st_issue_valid_i[p] && $stable(st_issue_i[p])))
    else tb_error($sformatf("testbench: store issue %0d changed before it was taken", p));

  end

  // ===========================================================================
  // DTLB requests
  // ===========================================================================

  // A lookup belongs to an operation issued or replayed into the pipe in the
  // cycle before and not flushed since
  for (genvar q = 0; q < TLB_PORTS; q++) begin : g_dtlb_port

    a_dtlb_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dtlb_req_valid_o[q] |-> live_request[q])
    else tb_error($sformatf("DTLB request on port %0d page %h store %0b for no live operation",
                            q, dtlb_req_o[q].vpn, dtlb_req_o[q].store));

  end

  // ===========================================================================
  // ROB head, atomics and registers
  // ===========================================================================

  a_named_not_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   replay_valid_o |-> !named_retires)
  else tb_check_failed("a_named_not_retired", $sformatf(
                       "testbench: ROB retires rob %0d in the cycle of its replay request",
                       replay_rob_id_o));

  // The ROB forms its flush for a request in a later cycle, and the LSU names
  // no load that the flush of the cycle kills, so the two never meet
  a_replay_not_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   replay_valid_o |-> !flush_kills(replay_rob_id_o))
  else tb_check_failed("a_replay_not_flushed", $sformatf(
                       "replay request names rob %0d, which the flush of the same cycle kills",
                       replay_rob_id_o));

  a_no_busy_head_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_valid_i && head_busy_o |-> flush_rob_id_i != rob_head_id_i)
  else tb_error("testbench: flush of the ROB head while head busy is high");

  a_head_cmpl_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_cmpl_valid_o |-> head_cmpl_o.rob_id == rob_head_id_i)
  else tb_error("head completion for an operation that is not at the ROB head");

  a_amo_after_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   l1d_amo_valid_o |-> head_busy_o && $past(head_busy_o))
  else tb_error("atomic request without head busy high since the cycle before");

  a_disp_held_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_valid_i |=> !disp_ready_o)
  else tb_error("dispatch ready in the cycle after a flush");

  a_reg_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reg_rsp_valid_o == ($past(reg_req_valid_i) && $past(rst_ni)))
  else tb_error("register response not exactly one cycle after its request");

  // verilog_format: on

  // ===========================================================================
  // End-to-end progress bound
  // ===========================================================================
  // Every operation accepted at dispatch is retired or flushed within the
  // bound of the Interface Specification, Section 9.5, computed from the
  // test's knobs. Only the oldest open operation is checked, because it was
  // dispatched first and so has waited longest.

  typedef struct {
    rob_id_t rob_id;
    longint  cycle;
  } e2e_op_t;

  e2e_op_t     e2e_open[$];
  longint      e2e_now;
  int unsigned e2e_bound;
  longint      e2e_longest;
  string       e2e_skip;
  bit          e2e_off;

  initial begin
    e2e_now     = 0;
    e2e_bound   = 0;
    e2e_longest = 0;
    e2e_off     = 1'b0;
  end

  always @(posedge clk_i) begin
    e2e_now++;
    if (!rst_ni) begin
      e2e_open.delete();
    end else begin
      // A test may move a knob outside its bound at any time, and the check
      // then stays off for the rest of the test
      if (!e2e_off) begin
        e2e_skip  = "no testbench environment";
        e2e_bound = (tb_bound_cfg != null) ? tb_bound_cfg.e2e_bound(e2e_skip) : 0;
        if (e2e_bound == 0) begin
          e2e_off = 1'b1;
          tb_info($sformatf("end-to-end bound not checked in this test: %s", e2e_skip));
        end
      end

      // Retired operations have fallen behind the ROB head
      while (e2e_open.size() > 0 &&
             int'(rob_age(e2e_open[0].rob_id, rob_head_id_i)) >= ROB_IDS / 2) begin
        void'(e2e_open.pop_front());
      end

      // A flush kills the youngest operations
      if (flush_valid_i) begin
        while (e2e_open.size() > 0 &&
               tb_killed(e2e_open[e2e_open.size()-1].rob_id, flush_rob_id_i, rob_head_id_i)) begin
          void'(e2e_open.pop_back());
        end
      end

      if (|disp_valid_i && disp_ready_o && !flush_valid_i) begin
        for (int k = 0; k < DISP_WIDTH; k++) begin
          if (disp_valid_i[k]) e2e_open.push_back('{rob_id: disp_slot_i[k].rob_id, cycle: e2e_now});
        end
      end

      if (e2e_open.size() > 0) begin
        longint waited;
        waited = e2e_now - e2e_open[0].cycle;
        if (waited > e2e_longest) e2e_longest = waited;
        if (!e2e_off && waited > longint'(e2e_bound)) begin
          tb_error($sformatf("rob %0d dispatched %0d cycles ago is neither retired nor flushed, bound %0d",
                             e2e_open[0].rob_id, waited, e2e_bound));
          void'(e2e_open.pop_front());
        end
      end
    end
  end

  final begin
    if (!e2e_off) begin
      $display("INFO  end-to-end: longest wait %0d cycles from dispatch to retirement or flush, bound %0d",
               e2e_longest, e2e_bound);
    end
  end

endmodule
