// =============================================================================
// hw_lsu_csb_hold.sv : CSB hold-back counters and ready flags
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_csb_hold
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries and the inserts of this cycle
    input logic [CSB_DEPTH-1:0]                 valid_i,
    input logic [CSB_DEPTH-1:0][LINE_BYTES-1:0] mask_i,
    input logic [CSB_DEPTH-1:0]                 alloc_i,
    input logic [CSB_DEPTH-1:0]                 new0_i,
    input logic [CSB_DEPTH-1:0]                 new1_i,
    input logic [CSB_DEPTH-1:0]                 written_i,
    input logic                                 two_free_i,

    // Hold-back ends
    input logic [CSB_DEPTH-1:0] load_wait_i,
    input logic                 drain_req_i,

    output logic [CSB_DEPTH-1:0] ready_o
);

  // verilog_format: off
  localparam logic        Tso       = (MemModel == MM_RVTSO);
  localparam int unsigned IdleLimit = 4;
  localparam int unsigned AgeLimit  = 64;
  localparam int unsigned IdleW     = $clog2(IdleLimit);
  localparam int unsigned AgeW      = $clog2(AgeLimit);
  // verilog_format: on

  typedef logic [CSB_DEPTH-1:0] entry_vec_t;
  typedef logic [IdleW-1:0] idle_count_t;
  typedef logic [AgeW-1:0] age_count_t;

  // ===========================================================================
  // Ready flags
  // ===========================================================================

  entry_vec_t ready_q;
  entry_vec_t hold_end;
  entry_vec_t mask_full;
  entry_vec_t idle_end;
  entry_vec_t age_end;
  logic       younger_alloc;

  assign younger_alloc = Tso && (alloc_i != '0);

  always_comb begin
    for (int i = 0; i < CSB_DEPTH; i++) begin
      mask_full[i] = &mask_i[i];
      hold_end[i]  = mask_full[i]
                  || idle_end[i]
                  || age_end[i]
                  || younger_alloc
                  || !two_free_i
                  || load_wait_i[i]
                  || drain_req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      for (int i = 0; i < CSB_DEPTH; i++) begin
        if (alloc_i[i]) begin
          ready_q[i] <= Tso && new0_i[i] && (new1_i != '0);
        end else begin
          ready_q[i] <= valid_i[i] && (ready_q[i] || hold_end[i]);
        end
      end
    end
  end

  assign ready_o = ready_q;

  // ===========================================================================
  // Idle and age counters
  // ===========================================================================

  // The idle count is the number of cycles since the last store less one. The
  // age count restarts at 1, so the age seen in cycle A + 63 makes an entry
  // allocated in cycle A ready in cycle A + 64. In RVTSO only the youngest
  // entry can be held back and only it takes stores, so one pair of counters
  // serves every entry.
  localparam int unsigned Counters = Tso ? 1 : CSB_DEPTH;

  logic        [Counters-1:0] count_alloc;
  logic        [Counters-1:0] count_write;
  idle_count_t [Counters-1:0] idle_q;
  age_count_t  [Counters-1:0] age_q;

  if (Tso) begin : g_count_shared
    assign count_alloc = alloc_i != '0;
    assign count_write = written_i != '0;
  end else begin : g_count_entry
    assign count_alloc = alloc_i;
    assign count_write = written_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
      age_q  <= '0;
    end else begin
      for (int c = 0; c < Counters; c++) begin
        if (count_alloc[c]) begin
          age_q[c] <= age_count_t'(1);
        end else if (age_q[c] != age_count_t'(AgeLimit - 1)) begin
          age_q[c] <= age_q[c] + age_count_t'(1);
        end
        if (count_write[c]) begin
          idle_q[c] <= '0;
        end else if (idle_q[c] != idle_count_t'(IdleLimit - 1)) begin
          idle_q[c] <= idle_q[c] + idle_count_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < CSB_DEPTH; i++) begin
      idle_end[i] = (idle_q[i%Counters] == idle_count_t'(IdleLimit - 1)) && !written_i[i];
      age_end[i]  = age_q[i%Counters] == age_count_t'(AgeLimit - 1);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_KNOWN(a_ready_known, ready_o)
  `HW_ASSERT_NEVER(a_new_outside_alloc, |((new0_i | new1_i) & ~alloc_i))

endmodule
