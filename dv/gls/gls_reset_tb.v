// =============================================================================
// gls_reset_tb.v : Netlist control outputs after reset from unknown flops
// =============================================================================

`timescale 1ns / 1ps

module gls_reset_tb;

  localparam integer ResetCycles = 4;
  localparam integer CheckCycles = 32;

  reg     clk_i;
  reg     rst_ni;
  integer cycle;
  integer errors;

  // Inputs idle, with a ready L1D
  hw_lsu u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .disp_valid_i       ('0),
      .disp_slot_i        ('0),
      .ld_issue_valid_i   ('0),
      .ld_issue_i         ('0),
      .st_issue_valid_i   ('0),
      .st_issue_i         ('0),
      .st_data_valid_i    ('0),
      .st_data_i          ('0),
      .rob_head_id_i      ('0),
      .ld_retire_cnt_i    ('0),
      .st_retire_cnt_i    ('0),
      .flush_valid_i      (1'b0),
      .flush_rob_id_i     ('0),
      .dtlb_rsp_i         ('0),
      .dtlb_refill_i      (1'b0),
      .l1d_ld_rsp_valid_i ('0),
      .l1d_ld_rsp_i       ('0),
      .l1d_mshr_free_i    (1'b1),
      .l1d_idle_i         (1'b1),
      .l1d_fill_valid_i   (1'b0),
      .l1d_fill_i         ('0),
      .l1d_wr_ready_i     (1'b1),
      .l1d_wr_done_valid_i(1'b0),
      .l1d_wr_done_id_i   ('0),
      .l1d_amo_ready_i    (1'b1),
      .l1d_amo_rsp_valid_i(1'b0),
      .l1d_amo_rsp_i      ('0),
      .l1d_inv_valid_i    (1'b0),
      .l1d_inv_line_i     ('0),
      .reg_req_valid_i    (1'b0),
      .reg_req_i          ('0)
  );

`define CHECK_KNOWN(port, name) \
  if (^u_dut.port === 1'bx) begin \
    $display("unknown %s = %b, cycle %0d after reset", name, u_dut.port, cycle); \
    errors = errors + 1; \
  end

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // Reset falls and rises between clock edges
  initial begin
    errors = 0;
    cycle  = 0;
    #0.5;
    rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk_i);
`include "gls_controls.vh"
    end

    if (errors == 0) begin
      $display("PASS gls_reset, %0d cycles after reset", CheckCycles);
    end else begin
      $display("FAIL gls_reset, %0d unknown control values", errors);
    end
    $finish;
  end

endmodule
