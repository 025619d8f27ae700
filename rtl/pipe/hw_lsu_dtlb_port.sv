// =============================================================================
// hw_lsu_dtlb_port.sv : DTLB request and response decode of one pipe
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_dtlb_port
  import hw_lsu_pkg::*;
#(
    parameter logic Store = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup from the L1 or S1 flop
    input logic req_i,
    input vpn_t vpn_i,

    // DTLB
    output logic      dtlb_req_valid_o,
    output dtlb_req_t dtlb_req_o,
    input  dtlb_rsp_t dtlb_rsp_i,

    // Outcome
    output logic       miss_o,
    output logic       fault_o,
    output logic       hit_o,
    output ppn_t       ppn_o,
    output exc_cause_e cause_o
);

  logic fault;

  assign dtlb_req_valid_o = req_i;
  assign dtlb_req_o.vpn = vpn_i;
  assign dtlb_req_o.store = Store;

  assign fault   = dtlb_rsp_i.page_fault || dtlb_rsp_i.access_fault;
  assign miss_o  = req_i && !dtlb_rsp_i.hit;
  assign fault_o = req_i && dtlb_rsp_i.hit && fault;
  assign hit_o   = req_i && dtlb_rsp_i.hit && !fault;
  assign ppn_o   = dtlb_rsp_i.ppn;

  // Page fault first
  always_comb begin
    if (Store) begin
      cause_o = dtlb_rsp_i.page_fault ? EXC_STORE_PAGE : EXC_STORE_ACCESS;
    end else begin
      cause_o = dtlb_rsp_i.page_fault ? EXC_LOAD_PAGE : EXC_LOAD_ACCESS;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_ONEHOT0(a_one_outcome, {miss_o, fault_o, hit_o})
  `HW_ASSERT(a_outcome_per_request, req_i |-> (miss_o || fault_o || hit_o))
  `HW_ASSERT(a_response_known, req_i |-> !$isunknown({dtlb_rsp_i.hit, fault}))

endmodule
