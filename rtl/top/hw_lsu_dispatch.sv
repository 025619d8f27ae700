// =============================================================================
// hw_lsu_dispatch.sv : D0 queue allocation and dispatch ready
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_dispatch
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       [DISP_WIDTH-1:0] disp_valid_i,
    input  disp_slot_t [DISP_WIDTH-1:0] disp_slot_i,
    output logic                        disp_ready_o,

    input logic flush_valid_i,
    input logic hold_i,

    input lq_ptr_t lq_tail_i,
    input sq_ptr_t sq_tail_i,
    input lq_cnt_t lq_free_i,
    input sq_cnt_t sq_free_i,

    output disp_alloc_t [DISP_WIDTH-1:0] alloc_o
);

  localparam int unsigned SlotCntW = $clog2(DISP_WIDTH + 1);

  typedef logic [SlotCntW-1:0] slot_cnt_t;

  logic                       ready_q;
  logic                       ready_d;
  logic                       accept;
  logic      [DISP_WIDTH-1:0] takes_lq;
  logic      [DISP_WIDTH-1:0] takes_sq;
  slot_cnt_t [  DISP_WIDTH:0] lq_before;
  slot_cnt_t [  DISP_WIDTH:0] sq_before;
  slot_cnt_t                  lq_taken;
  slot_cnt_t                  sq_taken;
  logic      [    LQ_CNT_W:0] lq_needed;
  logic      [    SQ_CNT_W:0] sq_needed;

  // ===========================================================================
  // Slot allocation
  // ===========================================================================

  // A flush kills every slot of its cycle, because they are all younger
  assign accept = ready_q && !flush_valid_i;

  always_comb begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      takes_lq[i] = disp_valid_i[i] && op_has_lq(disp_slot_i[i].op);
      takes_sq[i] = disp_valid_i[i] && op_has_sq(disp_slot_i[i].op);
    end
  end

  // Entries taken by the slots ahead of each slot
  always_comb begin
    for (int i = 0; i <= DISP_WIDTH; i++) begin
      lq_before[i] = '0;
      sq_before[i] = '0;
      for (int j = 0; j < i; j++) begin
        lq_before[i] += slot_cnt_t'(takes_lq[j]);
        sq_before[i] += slot_cnt_t'(takes_sq[j]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      alloc_o[i].lq_we    = accept && takes_lq[i];
      alloc_o[i].sq_we    = accept && takes_sq[i];
      alloc_o[i].lq_ptr   = lq_ptr_add(lq_tail_i, 32'(lq_before[i]));
      alloc_o[i].sq_ptr   = sq_ptr_add(sq_tail_i, 32'(sq_before[i]));
      alloc_o[i].lq_tail  = lq_ptr_add(lq_tail_i, 32'(lq_before[i+1]));
      alloc_o[i].sq_tail  = sq_ptr_add(sq_tail_i, 32'(sq_before[i]));
      alloc_o[i].ssit_idx = ssit_hash(disp_slot_i[i].pc);
      alloc_o[i].slot     = disp_slot_i[i];
    end
  end

  // ===========================================================================
  // Group ready
  // ===========================================================================

  assign lq_taken = accept ? lq_before[DISP_WIDTH] : '0;
  assign sq_taken = accept ? sq_before[DISP_WIDTH] : '0;

  // Room for a full group must remain after this cycle's allocation
  assign lq_needed = (LQ_CNT_W + 1)'(lq_taken) + (LQ_CNT_W + 1)'(DISP_WIDTH);
  assign sq_needed = (SQ_CNT_W + 1)'(sq_taken) + (SQ_CNT_W + 1)'(DISP_WIDTH);

  assign ready_d = !flush_valid_i
                && !hold_i
                && ({1'b0, lq_free_i} >= lq_needed)
                && ({1'b0, sq_free_i} >= sq_needed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  assign disp_ready_o = ready_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_KNOWN(a_ready_known, disp_ready_o)
  `HW_ASSERT_NEVER(a_lq_overflow, LQ_CNT_W'(lq_taken) > lq_free_i)
  `HW_ASSERT_NEVER(a_sq_overflow, SQ_CNT_W'(sq_taken) > sq_free_i)
  `HW_ASSERT(a_low_after_flush, $past(flush_valid_i) |-> !disp_ready_o)
  `HW_ASSERT(a_low_after_hold, $past(hold_i) |-> !disp_ready_o)

  for (genvar i = 0; i < DISP_WIDTH; i++) begin : g_assert
    `HW_ASSERT_NEVER(a_we_without_valid, (alloc_o[i].lq_we || alloc_o[i].sq_we) && !disp_valid_i[i])
    `HW_ASSERT_NEVER(a_we_in_flush, (alloc_o[i].lq_we || alloc_o[i].sq_we) && flush_valid_i)
  end

endmodule
