// =============================================================================
// hw_onehot_mux.sv : AND-OR multiplexer under a one-hot select
// =============================================================================

`include "hw_assert.svh"

module hw_onehot_mux #(
    parameter int unsigned Entries = 2,
    parameter int unsigned Width   = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Entries-1:0][Width-1:0] data_i,
    input  logic [Entries-1:0]            select_i,
    output logic [  Width-1:0]            data_o
);

  // An AND-OR tree keeps each select bit local to its entry, where a binary mux tree would
  // fan every index bit out to all entries. No select bit gives zero.
  always_comb begin
    data_o = '0;
    for (int i = 0; i < Entries; i++) begin
      data_o = data_o | (data_i[i] & {Width{select_i[i]}});
    end
  end

  `HW_ASSERT_ONEHOT0(a_select_onehot, select_i)

endmodule
