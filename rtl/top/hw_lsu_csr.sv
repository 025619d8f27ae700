// =============================================================================
// hw_lsu_csr.sv : control, status and event counter registers
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_csr
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     req_valid_i,
    input  reg_req_t req_i,
    output logic     rsp_valid_o,
    output xdata_t   rsp_rdata_o,

    input lsu_events_t               events_i,
    input lq_cnt_t                   lq_count_i,
    input sq_cnt_t                   sq_count_i,
    input logic        [CSB_IDX_W:0] csb_count_i,
    input logic                      l1d_online_i,

    output pred_mode_e                     mode_o,
    output logic       [CTRL_PERIOD_W-1:0] clear_period_o
);

  // ===========================================================================
  // Register layout
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned StatusLqLsb     = 0;
  localparam int unsigned StatusSqLsb     = 8;
  localparam int unsigned StatusCsbLsb    = 16;
  localparam int unsigned StatusOnlineBit = 24;
  localparam int unsigned StatusBuildBit  = 25;
  localparam int unsigned StatusCountW    = 8;

  // Replay counters exist for the wait reasons WAIT_DEP to WAIT_HEAD
  localparam int unsigned ReasonFirst = 1;
  localparam int unsigned ReasonLast  = 10;

  localparam int unsigned CntLoads      = 0;
  localparam int unsigned CntStores     = 1;
  localparam int unsigned CntForwards   = 2;
  localparam int unsigned CntMisses     = 3;
  localparam int unsigned CntPredWaits  = 4;
  localparam int unsigned CntFalseWaits = 5;
  localparam int unsigned CntViolations = 6;
  localparam int unsigned CntInvSquash  = 7;
  localparam int unsigned CntReplay     = 8;
  localparam int unsigned NumCounters   = CntReplay + ReasonLast - ReasonFirst + 1;

  localparam int unsigned IncW = 2;
  // verilog_format: on

  typedef logic [IncW-1:0] inc_t;

  function automatic inc_t popcount2(logic [1:0] bits);
    popcount2 = inc_t'(bits[0]) + inc_t'(bits[1]);
  endfunction

  function automatic logic [REG_ADDR_W-1:0] counter_addr(int unsigned index);
    case (index)
      CntLoads:      counter_addr = REG_CNT_LOADS;
      CntStores:     counter_addr = REG_CNT_STORES;
      CntForwards:   counter_addr = REG_CNT_FORWARDS;
      CntMisses:     counter_addr = REG_CNT_MISSES;
      CntPredWaits:  counter_addr = REG_CNT_PRED_WAITS;
      CntFalseWaits: counter_addr = REG_CNT_FALSE_WAITS;
      CntViolations: counter_addr = REG_CNT_VIOLATIONS;
      CntInvSquash:  counter_addr = REG_CNT_INV_SQUASH;
      default: begin
        counter_addr = REG_CNT_REPLAY_BASE + REG_ADDR_W'(8 * (index - CntReplay + ReasonFirst));
      end
    endcase
  endfunction

  // ===========================================================================
  // Request decode
  // ===========================================================================

  logic                   write;
  logic                   ctrl_write;
  logic [NumCounters-1:0] cnt_write;

  assign write      = req_valid_i && req_i.write;
  assign ctrl_write = write && (req_i.addr == REG_CTRL);

  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      cnt_write[c] = write && (req_i.addr == counter_addr(c));
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  pred_mode_e                     mode_q;
  logic       [CTRL_PERIOD_W-1:0] period_q;
  pred_mode_e                     mode_wdata;

  assign mode_wdata = pred_mode_e'(req_i.wdata[CTRL_MODE_LSB+:2]);

  // The reserved mode value 3 is not stored, so the mode output is always legal
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q   <= PRED_STORE_SET;
      period_q <= '0;
    end else if (ctrl_write) begin
      if (mode_wdata inside {PRED_STORE_SET, PRED_CONSERVATIVE, PRED_SPECULATIVE}) begin
        mode_q <= mode_wdata;
      end
      period_q <= req_i.wdata[CTRL_PERIOD_LSB+:CTRL_PERIOD_W];
    end
  end

  assign mode_o         = mode_q;
  assign clear_period_o = period_q;

  // ===========================================================================
  // Event counters
  // ===========================================================================

  // Events are registered first so the 64-bit increment has a whole cycle
  lsu_events_t                   events_q;
  inc_t        [NumCounters-1:0] cnt_inc;
  xdata_t      [NumCounters-1:0] cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  always_comb begin
    cnt_inc                  = '0;
    cnt_inc[CntLoads]      = popcount2(events_q.loads) + inc_t'(events_q.late_loads);
    cnt_inc[CntStores]     = popcount2(events_q.stores);
    cnt_inc[CntForwards]   = popcount2(events_q.forwards);
    cnt_inc[CntMisses]     = popcount2(events_q.misses);
    cnt_inc[CntPredWaits]  = popcount2(events_q.pred_waits);
    cnt_inc[CntFalseWaits] = popcount2(events_q.false_waits);
    cnt_inc[CntViolations] = inc_t'(events_q.violations);
    cnt_inc[CntInvSquash]  = inc_t'(events_q.inv_squashes);
    for (int r = ReasonFirst; r <= ReasonLast; r++) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        cnt_inc[CntReplay+r-ReasonFirst] += inc_t'(events_q.replay_reason[p] == 4'(r));
      end
    end
  end

  // A write in the cycle of an event sets the counter and the event is lost
  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[c] <= '0;
      end else if (cnt_write[c]) begin
        cnt_q[c] <= req_i.wdata;
      end else begin
        cnt_q[c] <= cnt_q[c] + XLEN'(cnt_inc[c]);
      end
    end
  end

  // ===========================================================================
  // Read response
  // ===========================================================================

  xdata_t status;
  xdata_t rdata;
  logic   rsp_valid_q;
  xdata_t rsp_rdata_q;

  always_comb begin
    status                             = '0;
    status[StatusLqLsb+:StatusCountW]  = StatusCountW'(lq_count_i);
    status[StatusSqLsb+:StatusCountW]  = StatusCountW'(sq_count_i);
    status[StatusCsbLsb+:StatusCountW] = StatusCountW'(csb_count_i);
    status[StatusOnlineBit]            = l1d_online_i;
    status[StatusBuildBit]             = (MemModel == MM_RVTSO);
  end

  always_comb begin
    rdata = '0;
    if (req_i.addr == REG_CTRL) begin
      rdata[CTRL_MODE_LSB+:2]               = mode_q;
      rdata[CTRL_PERIOD_LSB+:CTRL_PERIOD_W] = period_q;
    end
    if (req_i.addr == REG_STATUS) begin
      rdata = status;
    end
    for (int c = 0; c < NumCounters; c++) begin
      if (req_i.addr == counter_addr(c)) begin
        rdata = cnt_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= req_valid_i;
    end
  end

  // A write returns zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_rdata_q <= '0;
    end else if (req_valid_i) begin
      rsp_rdata_q <= req_i.write ? '0 : rdata;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_rdata_o = rsp_rdata_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_o)
  `HW_ASSERT_KNOWN(a_req_valid_known, req_valid_i)
  `HW_ASSERT(a_rsp_follows_req, rsp_valid_o == ($past(req_valid_i) && $past(rst_ni)))
  `HW_ASSERT(a_rsp_known, rsp_valid_o |-> !$isunknown(rsp_rdata_o))
  `HW_ASSERT(a_mode_legal, mode_o inside {PRED_STORE_SET, PRED_CONSERVATIVE, PRED_SPECULATIVE})
  `HW_ASSERT_ONEHOT0(a_one_counter_written, cnt_write)

endmodule
