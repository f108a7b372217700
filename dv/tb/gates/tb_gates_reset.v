// A netlist started from an unknown state: after reset, every bus handshake,
// irq and both gain words must be known. With GATES_NO_GAINS the gains are
// not checked, for kg_host's netlist, which has the bus ports but no gains.
`timescale 1ns / 1ps
`include "gates_fields.vh"
module tb_gates_reset;

  localparam integer ResetCycles = 8;
  localparam integer CheckCycles = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5.208 clk = ~clk;

  // Every input but the clock and reset is held at 0 (gates_prep.py)
  `include "gates_dut.vh"

  // With +inject_x one bit reads as unknown, which the check must report
  reg inject;
  wire irq_seen = irq ^ (inject ? 1'bx : 1'b0);

  integer errors = 0;

  task expect_known(input integer cycle, input [8*16-1:0] name, input value_x);
    if (value_x !== 1'b0) begin
      $display("ERROR cycle %0d after reset: %0s is unknown", cycle, name);
      errors = errors + 1;
    end
  endtask

  task check_outputs(input integer cycle);
    begin
      expect_known(cycle, "axil aw_ready", ^s_axil_rsp[`GATES_AXIL_AW_READY] === 1'bx);
      expect_known(cycle, "axil w_ready", ^s_axil_rsp[`GATES_AXIL_W_READY] === 1'bx);
      expect_known(cycle, "axil b_valid", ^s_axil_rsp[`GATES_AXIL_B_VALID] === 1'bx);
      expect_known(cycle, "axil ar_ready", ^s_axil_rsp[`GATES_AXIL_AR_READY] === 1'bx);
      expect_known(cycle, "axil r_valid", ^s_axil_rsp[`GATES_AXIL_R_VALID] === 1'bx);
      expect_known(cycle, "axi aw_valid", ^m_axi_req[`GATES_AXI_AW_VALID] === 1'bx);
      expect_known(cycle, "axi w_valid", ^m_axi_req[`GATES_AXI_W_VALID] === 1'bx);
      expect_known(cycle, "axi b_ready", ^m_axi_req[`GATES_AXI_B_READY] === 1'bx);
      expect_known(cycle, "axi ar_valid", ^m_axi_req[`GATES_AXI_AR_VALID] === 1'bx);
      expect_known(cycle, "axi r_ready", ^m_axi_req[`GATES_AXI_R_READY] === 1'bx);
      expect_known(cycle, "irq", ^irq_seen === 1'bx);
`ifndef GATES_NO_GAINS
      expect_known(cycle, "e1_gain", ^e1_gain === 1'bx);
      expect_known(cycle, "e5a_gain", ^e5a_gain === 1'bx);
      $display("cycle %0d after reset: gains %h %h", cycle, e1_gain, e5a_gain);
`endif
      $display("cycle %0d after reset: axil rsp %b%b%b%b%b, axi req %b%b%b%b%b, irq %b",
               cycle, s_axil_rsp[`GATES_AXIL_AW_READY], s_axil_rsp[`GATES_AXIL_W_READY],
               s_axil_rsp[`GATES_AXIL_B_VALID], s_axil_rsp[`GATES_AXIL_AR_READY],
               s_axil_rsp[`GATES_AXIL_R_VALID], m_axi_req[`GATES_AXI_AW_VALID],
               m_axi_req[`GATES_AXI_W_VALID], m_axi_req[`GATES_AXI_B_READY],
               m_axi_req[`GATES_AXI_AR_VALID], m_axi_req[`GATES_AXI_R_READY], irq_seen);
    end
  endtask

  integer cycle;

  initial begin
    inject = $test$plusargs("inject_x");
    if (`GATES_AXIL_AW_READY < 0 || `GATES_AXIL_W_READY < 0 || `GATES_AXIL_B_VALID < 0 ||
        `GATES_AXIL_AR_READY < 0 || `GATES_AXIL_R_VALID < 0 || `GATES_AXI_AW_VALID < 0 ||
        `GATES_AXI_W_VALID < 0 || `GATES_AXI_B_READY < 0 || `GATES_AXI_AR_VALID < 0 ||
        `GATES_AXI_R_READY < 0) begin
      $display("ERROR a handshake field was not found in the bus types");
      errors = errors + 1;
    end

    // Reset is released between clock edges, and each cycle is sampled in
    // its middle, where a neighbour would see it at the next edge
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    for (cycle = 1; cycle <= CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs(cycle);
    end
    $display("%s gates_reset: %0d unknown outputs in %0d cycles after reset",
             errors == 0 ? "PASS" : "FAIL", errors, CheckCycles);
    $finish;
  end

endmodule
