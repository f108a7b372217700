// A netlist started from an unknown state: after reset, every bus handshake,
// irq and gain word that it has must be known. GATES_BLOCK requires all of
// kg_top's, and a unit netlist is checked on the ones among its outputs.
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

`ifdef GATES_BLOCK
`ifndef GATES_HAS_E1_GAIN
  GATES_BLOCK_NEEDS_E1_GAIN missing ();
`endif
`ifndef GATES_HAS_E5A_GAIN
  GATES_BLOCK_NEEDS_E5A_GAIN missing ();
`endif
`ifndef GATES_HAS_S_AXIL_RSP
  GATES_BLOCK_NEEDS_S_AXIL_RSP missing ();
`endif
`ifndef GATES_HAS_M_AXI_REQ
  GATES_BLOCK_NEEDS_M_AXI_REQ missing ();
`endif
`ifndef GATES_HAS_IRQ
  GATES_BLOCK_NEEDS_IRQ missing ();
`endif
`endif

  // With +inject_x one checked bit reads as unknown, which must be reported
  reg inject;
  wire inject_bit = inject ? 1'bx : 1'b0;

  integer errors = 0;
  integer checked = 0;

  task expect_known(input integer cycle, input [8*16-1:0] name, input value_x);
    begin
      checked = checked + 1;
      if (value_x !== 1'b0) begin
        $display("ERROR cycle %0d after reset: %0s is unknown", cycle, name);
        errors = errors + 1;
      end
    end
  endtask

  task check_outputs(input integer cycle);
    begin
`ifdef GATES_HAS_S_AXIL_RSP
      expect_known(cycle, "axil aw_ready", ^s_axil_rsp[`GATES_AXIL_AW_READY] === 1'bx);
      expect_known(cycle, "axil w_ready", ^s_axil_rsp[`GATES_AXIL_W_READY] === 1'bx);
      expect_known(cycle, "axil b_valid", ^s_axil_rsp[`GATES_AXIL_B_VALID] === 1'bx);
      expect_known(cycle, "axil ar_ready", ^s_axil_rsp[`GATES_AXIL_AR_READY] === 1'bx);
      expect_known(cycle, "axil r_valid", ^s_axil_rsp[`GATES_AXIL_R_VALID] === 1'bx);
      $display("cycle %0d after reset: axil aw_ready w_ready b_valid ar_ready r_valid %b%b%b%b%b",
               cycle, s_axil_rsp[`GATES_AXIL_AW_READY], s_axil_rsp[`GATES_AXIL_W_READY],
               s_axil_rsp[`GATES_AXIL_B_VALID], s_axil_rsp[`GATES_AXIL_AR_READY],
               s_axil_rsp[`GATES_AXIL_R_VALID]);
`endif
`ifdef GATES_HAS_M_AXI_REQ
      expect_known(cycle, "axi aw_valid", ^m_axi_req[`GATES_AXI_AW_VALID] === 1'bx);
      expect_known(cycle, "axi w_valid", ^m_axi_req[`GATES_AXI_W_VALID] === 1'bx);
      expect_known(cycle, "axi b_ready", ^m_axi_req[`GATES_AXI_B_READY] === 1'bx);
      expect_known(cycle, "axi ar_valid", ^m_axi_req[`GATES_AXI_AR_VALID] === 1'bx);
      expect_known(cycle, "axi r_ready", ^m_axi_req[`GATES_AXI_R_READY] === 1'bx);
      $display("cycle %0d after reset: axi aw_valid w_valid b_ready ar_valid r_ready %b%b%b%b%b",
               cycle, m_axi_req[`GATES_AXI_AW_VALID], m_axi_req[`GATES_AXI_W_VALID],
               m_axi_req[`GATES_AXI_B_READY], m_axi_req[`GATES_AXI_AR_VALID],
               m_axi_req[`GATES_AXI_R_READY]);
`endif
`ifdef GATES_HAS_IRQ
      expect_known(cycle, "irq", ^irq === 1'bx);
      $display("cycle %0d after reset: irq %b", cycle, irq);
`endif
`ifdef GATES_HAS_E1_GAIN
      expect_known(cycle, "e1_gain", ^e1_gain === 1'bx);
      $display("cycle %0d after reset: e1_gain %h", cycle, e1_gain);
`endif
`ifdef GATES_HAS_E5A_GAIN
      expect_known(cycle, "e5a_gain", ^e5a_gain === 1'bx);
      $display("cycle %0d after reset: e5a_gain %h", cycle, e5a_gain);
`endif
`ifdef GATES_HAS_GAIN
      expect_known(cycle, "gain", ^gain === 1'bx);
      $display("cycle %0d after reset: gain %h", cycle, gain);
`endif
      expect_known(cycle, "injected bit", ^inject_bit === 1'bx);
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
    // The injected bit is counted with the outputs, so at least one
    // output must have been checked besides it
    if (checked <= CheckCycles) begin
      $display("ERROR no output of the netlist was checked");
      errors = errors + 1;
    end
    $display("%s gates_reset: %0d unknown in %0d checks over %0d cycles after reset",
             errors == 0 ? "PASS" : "FAIL", errors, checked - CheckCycles, CheckCycles);
    $finish;
  end

endmodule
