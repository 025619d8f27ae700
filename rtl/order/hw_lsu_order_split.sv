// =============================================================================
// hw_lsu_order_split.sv : Split access halves at the ROB head
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_order_split
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Head operation held by the ordering unit
    input logic                               start_i,
    input logic                               start_probe_i,
    input logic                               start_store_i,
    input logic                               kill_i,
    input logic                               store_i,
    input logic      [VPN_W+DW_IN_PAGE_W-1:0] vdw_i,
    input logic      [       DWORD_OFS_W-1:0] dw_ofs_i,
    input mem_size_e                          size_i,
    input logic                               is_unsigned_i,
    input lq_ptr_t                            lq_ptr_i,
    input sq_ptr_t                            sq_ptr_i,

    // Halves through pipe 0
    output lq_replay_t ld_half_req_o,
    input  logic       ld_half_ready_i,
    input  half_rsp_t  ld_half_i,
    input  logic       fill_take_i,
    input  l1d_fill_t  fill_i,
    output st_replay_t st_half_req_o,
    input  logic       st_half_ready_i,
    input  half_rsp_t  st_half_i,

    // Outcome
    output logic          load_done_o,
    output xdata_t        load_data_o,
    output split_halves_t load_halves_o,
    output logic          store_done_o,
    output logic          fault_o,
    output exc_cause_e    fault_cause_o,
    output vaddr_t        fault_tval_o,

    // Split page register of the SQ
    output logic split_done_o,
    output logic split_ppn_we_o,
    output ppn_t split_ppn_lo_o,
    output ppn_t split_ppn_hi_o
);

  typedef enum logic [1:0] {
    SPLIT_IDLE = 2'd0,
    SPLIT_SEND = 2'd1,  // half request to pipe 0
    SPLIT_WAIT = 2'd2,  // half offered or in the pipe
    SPLIT_FILL = 2'd3   // load half missed, waiting for its miss data
  } split_state_e;

  // Parts of a load in the order they are sent. A store sends its first doubleword first.
  typedef enum logic [1:0] {
    PART_PROBE = 2'd0,  // first page of a split load, translated without a read
    PART_HIGH  = 2'd1,  // second doubleword
    PART_LOW   = 2'd2   // first doubleword
  } split_part_e;

  localparam int unsigned DwInLineW = LINE_OFS_W - DWORD_OFS_W;

  typedef logic [VPN_W+DW_IN_PAGE_W-1:0] vdw_t;
  typedef logic [DW_IN_PAGE_W-1:0] dw_idx_t;

  split_state_e         state_q;
  split_state_e         state_d;
  split_part_e          part_q;
  split_part_e          part_d;
  lq_replay_t           ld_req_q;
  lq_replay_t           ld_req_d;
  st_replay_t           st_req_q;
  st_replay_t           st_req_d;
  ppn_t                 ppn_lo_q;
  ppn_t                 ppn_lo_d;
  ppn_t                 ppn_hi_q;
  ppn_t                 ppn_hi_d;
  logic                 ppn_we_q;
  logic                 ppn_we_d;
  logic                 split_done_q;
  logic                 split_done_d;
  xdata_t               high_data_q;
  xdata_t               high_data_d;

  logic                 page_cross;
  logic                 line_cross;
  split_part_e          last_part;
  logic                 part_translated;
  dw_idx_t              high_dw_idx;
  vdw_t                 half_vdw;
  logic         [ 15:0] split_bytes;
  byte_mask_t           half_mask;
  lq_replay_t           ld_half_req;
  st_replay_t           st_half_req;
  half_rsp_t            half_rsp;
  logic                 half_fill;
  logic                 half_taken;
  xdata_t               half_data;
  logic         [127:0] split_pair;
  xdata_t               split_joined;

  // ===========================================================================
  // Half requests
  // ===========================================================================

  // The second half starts at the next doubleword, which may be in the next page
  assign page_cross = &vdw_i[DW_IN_PAGE_W-1:0];
  assign line_cross = &vdw_i[DwInLineW-1:0];
  assign half_vdw = vdw_i + vdw_t'(part_q == PART_HIGH);
  assign last_part = store_i ? PART_HIGH : PART_LOW;
  assign split_bytes = 16'(dword_mask(3'd0, size_i)) << dw_ofs_i;

  always_comb begin
    unique case (part_q)
      PART_HIGH: half_mask = split_bytes[15:8];
      PART_LOW:  half_mask = split_bytes[7:0];
      default:   half_mask = '0;
    endcase
  end

  // The first half of a load reuses the page found by the probe or by the second half, so no
  // translation can fault after a half has read the L1D
  assign part_translated = (part_q == PART_LOW) && !store_i;

  always_comb begin
    ld_half_req = '0;
    ld_half_req.valid = 1'b1;
    ld_half_req.lq_ptr = lq_ptr_i;
    ld_half_req.half = 1'b1;
    ld_half_req.translated = part_translated;
    ld_half_req.page       = part_translated ? vpn_t'(ppn_lo_q)
                                             : half_vdw[VPN_W+DW_IN_PAGE_W-1:DW_IN_PAGE_W];
    ld_half_req.offset = {half_vdw[DW_IN_PAGE_W-1:0], 3'b000};
    ld_half_req.mask = half_mask;
  end

  always_comb begin
    st_half_req          = '0;
    st_half_req.valid    = 1'b1;
    st_half_req.sq_ptr   = sq_ptr_i;
    st_half_req.half     = 1'b1;
    st_half_req.page     = half_vdw[VPN_W+DW_IN_PAGE_W-1:DW_IN_PAGE_W];
    st_half_req.offset   = {half_vdw[DW_IN_PAGE_W-1:0], 3'b000};
    st_half_req.mask     = half_mask;

    // The first pass of the store prefetched its first line
    st_half_req.prefetch = (part_q == PART_HIGH) && line_cross;
  end

  // ===========================================================================
  // Half outcomes
  // ===========================================================================

  assign half_rsp = store_i ? st_half_i : ld_half_i;
  assign half_fill = fill_take_i && (fill_i.id == lq_ptr_i.idx);
  assign half_data = (state_q == SPLIT_FILL) ? fill_i.data : half_rsp.data;

  assign half_taken = (state_q == SPLIT_FILL) && half_fill
                   || (state_q == SPLIT_WAIT) && half_rsp.valid && (half_rsp.status == HALF_DATA);

  // The first half arrives last and is joined with the second
  assign split_pair = {high_data_q, half_data};
  assign split_joined = split_pair[{1'b0, dw_ofs_i, 3'b000}+:XLEN];

  assign load_data_o = load_format(split_joined, 3'd0, size_i, is_unsigned_i);
  assign load_done_o = !kill_i && half_taken && (part_q == PART_LOW) && !store_i;
  assign store_done_o = !kill_i && half_taken && (part_q == PART_HIGH) && store_i;

  // Halves of the load result, for the marked-load compare of the LQ
  assign high_dw_idx = vdw_i[DW_IN_PAGE_W-1:0] + dw_idx_t'(1);

  always_comb begin
    load_halves_o.dw[0]   = {ppn_lo_q, vdw_i[DW_IN_PAGE_W-1:0]};
    load_halves_o.dw[1]   = {ppn_hi_q, high_dw_idx};
    load_halves_o.mask[0] = split_bytes[7:0];
    load_halves_o.mask[1] = split_bytes[15:8];
  end

  // Only a fault of the next page names the next doubleword. The first page of either kind is
  // translated before it, so a fault there is the first faulting byte.
  assign fault_o = !kill_i && (state_q == SPLIT_WAIT) && half_rsp.valid
                && (half_rsp.status == HALF_FAULT);
  assign fault_cause_o = half_rsp.cause;
  assign fault_tval_o = ((part_q == PART_HIGH) && page_cross) ? {half_vdw, 3'b000}
                                                              : {vdw_i, dw_ofs_i};

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_comb begin
    state_d      = state_q;
    part_d       = part_q;
    ld_req_d     = '0;
    st_req_d     = '0;
    ppn_lo_d     = ppn_lo_q;
    ppn_hi_d     = ppn_hi_q;
    ppn_we_d     = 1'b0;
    split_done_d = 1'b0;
    high_data_d  = high_data_q;

    unique case (state_q)
      SPLIT_IDLE: begin
        if (start_i) begin
          part_d  = start_probe_i ? PART_PROBE : start_store_i ? PART_LOW : PART_HIGH;
          state_d = SPLIT_SEND;
        end
      end

      // The replay select takes the request from the next cycle on
      SPLIT_SEND: begin
        if (kill_i) begin
          state_d = SPLIT_IDLE;
        end else begin
          if (store_i) begin
            st_req_d = st_half_req;
          end else begin
            ld_req_d = ld_half_req;
          end
          state_d = SPLIT_WAIT;
        end
      end

      SPLIT_WAIT, SPLIT_FILL: begin
        // Pipe 0 can stay closed to a half for two cycles, so the request is held until taken
        if (!kill_i && ld_req_q.valid && !ld_half_ready_i) begin
          ld_req_d = ld_req_q;
        end
        if (!kill_i && st_req_q.valid && !st_half_ready_i) begin
          st_req_d = st_req_q;
        end

        if ((state_q == SPLIT_WAIT) && half_rsp.valid && (part_q == PART_HIGH)
            && ((half_rsp.status == HALF_DATA) || (half_rsp.status == HALF_MISS))) begin
          ppn_hi_d = half_rsp.ppn;
          if (!page_cross && !store_i) begin
            ppn_lo_d = half_rsp.ppn;
          end
        end

        if (kill_i) begin
          state_d = SPLIT_IDLE;
        end else if (half_taken) begin
          if (part_q == last_part) begin
            ppn_we_d     = store_i;
            split_done_d = store_i;
            state_d      = SPLIT_IDLE;
          end else if (part_q == PART_HIGH) begin
            high_data_d = half_data;
            part_d      = PART_LOW;
            state_d     = SPLIT_SEND;
          end else begin
            // Probe of a load or first doubleword of a store, both on the first page
            ppn_lo_d = half_rsp.ppn;
            part_d   = PART_HIGH;
            state_d  = SPLIT_SEND;
          end
        end else if ((state_q == SPLIT_WAIT) && half_rsp.valid) begin
          unique case (half_rsp.status)
            HALF_MISS:  state_d = SPLIT_FILL;
            HALF_FAULT: state_d = SPLIT_IDLE;
            default:    state_d = SPLIT_SEND;
          endcase
        end
      end

      default: begin
        state_d = SPLIT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SPLIT_IDLE;
      part_q       <= PART_HIGH;
      ld_req_q     <= '0;
      st_req_q     <= '0;
      ppn_we_q     <= 1'b0;
      split_done_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      part_q       <= part_d;
      ld_req_q     <= ld_req_d;
      st_req_q     <= st_req_d;
      ppn_we_q     <= ppn_we_d;
      split_done_q <= split_done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ppn_lo_q    <= ppn_lo_d;
    ppn_hi_q    <= ppn_hi_d;
    high_data_q <= high_data_d;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign ld_half_req_o  = ld_req_q;
  assign st_half_req_o  = st_req_q;
  assign split_done_o   = split_done_q;
  assign split_ppn_we_o = ppn_we_q;
  assign split_ppn_lo_o = ppn_lo_q;
  assign split_ppn_hi_o = ppn_hi_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_NEVER(a_half_unexpected,
                   (ld_half_i.valid || st_half_i.valid) && (state_q != SPLIT_WAIT))
  `HW_ASSERT_NEVER(a_start_busy, start_i && (state_q != SPLIT_IDLE))
  `HW_ASSERT(a_half_req_pulse, ld_half_req_o.valid && ld_half_ready_i |=> !ld_half_req_o.valid)
  `HW_ASSERT(a_st_half_req_pulse, st_half_req_o.valid && st_half_ready_i |=> !st_half_req_o.valid)
  `HW_ASSERT_HANDSHAKE(a_half_req_held, ld_half_req_o.valid, ld_half_ready_i, ld_half_req_o,
                       kill_i)
  `HW_ASSERT_HANDSHAKE(a_st_half_req_held, st_half_req_o.valid, st_half_ready_i, st_half_req_o,
                       kill_i)
  `HW_ASSERT_NEVER(a_store_probe, st_half_req_o.valid && (st_half_req_o.mask == '0))
  `HW_ASSERT_NEVER(a_probe_miss,
                   ld_half_i.valid && (ld_half_i.status == HALF_MISS) && (part_q == PART_PROBE))
  `HW_ASSERT_ONEHOT0(a_one_outcome, {load_done_o, store_done_o, fault_o})
  `HW_ASSERT(a_store_first_part_first, start_i && start_store_i |=> (part_q == PART_LOW))
  `HW_ASSERT_NEVER(a_store_probe_part, store_i && (state_q != SPLIT_IDLE) && (part_q == PART_PROBE))
  `HW_ASSERT_NEVER(a_first_part_prefetch,
                   st_half_req_o.valid && st_half_req_o.prefetch && st_half_req_o.mask[7])
  `HW_ASSERT_KNOWN(a_outputs_known, {ld_half_req_o.valid, st_half_req_o.valid, split_done_o,
                                     split_ppn_we_o})

  `HW_COVER(c_split_load_fill, (state_q == SPLIT_FILL) && half_fill)
  `HW_COVER(c_split_load_retry, ld_half_i.valid && (ld_half_i.status == HALF_RETRY))
  `HW_COVER(c_split_load_fault, ld_half_i.valid && (ld_half_i.status == HALF_FAULT))
  `HW_COVER(c_split_store_fault, st_half_i.valid && (st_half_i.status == HALF_FAULT))
  `HW_COVER(
      c_store_second_page_fault,
      st_half_i.valid && (st_half_i.status == HALF_FAULT) && (part_q == PART_HIGH) && page_cross)
  `HW_COVER(c_store_second_line_prefetch, st_half_req_o.valid && st_half_req_o.prefetch)
  `HW_COVER(c_probe_fault,
            ld_half_i.valid && (ld_half_i.status == HALF_FAULT) && (part_q == PART_PROBE))

endmodule
