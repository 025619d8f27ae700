// =============================================================================
// asap7_seq_cells.v : ASAP7 flops of the layout netlist for Verilator
// =============================================================================

// Under Verilator, the testbench's assertions saw the outputs of the
// platform's UDP flop models from before or after the clock edge depending
// on the optimization level, and the netlist failed the smoke test that the
// RTL passed. These two cells, the only flops in the netlist, update with
// nonblocking assignments as RTL flops do. The Icarus run keeps the
// platform models.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// SETN wins over RESETN, as in the platform's table
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
