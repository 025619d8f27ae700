// =============================================================================
// fakeram7_2048x39.v : SSIT macro model for gate-level simulation
// =============================================================================

module fakeram7_2048x39 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [10:0] addr_in,
    input      [38:0] wd_in,
    output reg [38:0] rd_out
);

  reg     [38:0] mem[0:2047];
  integer        word;

  // Unknown control corrupts every word, as the macro gives no guarantee then
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && ^{ce_in, we_in, addr_in} === 1'bx) begin
      for (word = 0; word < 2048; word = word + 1) begin
        mem[word] <= {39{1'bx}};
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end

    // Read data is valid only in the cycle after a read, so that the netlist
    // cannot rely on data that the macro does not hold
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {39{1'bx}};
    end
  end

endmodule
