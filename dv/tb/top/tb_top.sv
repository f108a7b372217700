// Top-level testbench: kg_top among its bus models, scenario chosen by +test=
`timescale 1ns / 1ps
module tb_top
  import kg_pkg::*;
#(
    parameter int Shipped  = 0,
    parameter int AcqLanes = 0
);

  // AcqLanes other than 0 replaces the lane count of the chosen configuration
  function automatic kg_cfg_t with_lanes(input kg_cfg_t base, input int lanes);
    with_lanes = base;
    if (lanes != 0) with_lanes.num_lanes = lanes;
  endfunction

  localparam kg_cfg_t Cfg = with_lanes(Shipped ? KgCfgShipped : KgCfgSmall, AcqLanes);
  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam realtime HalfPeriod = 5.208ns;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [AdcW-1:0] e1_i, e1_q, e5a_i, e5a_q;
  logic e1_valid, e5a_valid;
  logic [GainW-1:0] e1_gain, e5a_gain;
  logic pps;
  logic irq;
  kg_axil_req_t axil_req;
  kg_axil_rsp_t axil_rsp;
  kg_axi_req_t axi_req;
  kg_axi_rsp_t axi_rsp;

  always #(HalfPeriod) clk = ~clk;

  kg_top #(
      .Cfg(Cfg)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .e1_i      (e1_i),
      .e1_q      (e1_q),
      .e1_valid  (e1_valid),
      .e1_gain   (e1_gain),
      .e5a_i     (e5a_i),
      .e5a_q     (e5a_q),
      .e5a_valid (e5a_valid),
      .e5a_gain  (e5a_gain),
      .pps       (pps),
      .s_axil_req(axil_req),
      .s_axil_rsp(axil_rsp),
      .m_axi_req (axi_req),
      .m_axi_rsp (axi_rsp),
      .irq       (irq)
  );

  top_axil_host u_host (
      .clk(clk),
      .req(axil_req),
      .rsp(axil_rsp)
  );

  top_axi_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (axi_req),
      .rsp  (axi_rsp)
  );

  // E5a strobes two cycles after E1, so both land in the same tick
  top_adc_src #(
      .Phase(0)
  ) u_adc_e1 (
      .clk      (clk),
      .adc_i    (e1_i),
      .adc_q    (e1_q),
      .adc_valid(e1_valid)
  );

  top_adc_src #(
      .Phase(2)
  ) u_adc_e5a (
      .clk      (clk),
      .adc_i    (e5a_i),
      .adc_q    (e5a_q),
      .adc_valid(e5a_valid)
  );

  top_pps_src u_pps (
      .clk(clk),
      .pps(pps)
  );

  `include "top_infra.svh"
  `include "top_tests.svh"
  `include "top_tests_trk.svh"
  `include "top_tests_acq.svh"
  `include "top_tests_blank.svh"
  `include "top_tests_notch.svh"

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "top_smoke_small";
    if (!$value$plusargs("dir=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd0;
    if ($test$plusargs("axi_trace")) u_mem.trace = 1'b1;
    $display("tb_top: %s, %0d channels", test, NumChan);
    case (test)
      "top_smoke_small": test_smoke_small();
      "top_smoke_shipped": test_smoke_shipped();
      "top_rings": test_rings();
      "top_e2e": test_e2e();
      "top_e2e_short": test_e2e();
      "top_loop_latency": test_loop_latency();
      "top_latency_small": test_loop_latency();
      "top_side_peak": test_side_peak();
      "top_slip_validity": test_slip_validity();
      "top_prompt_burst": test_prompt_burst();
      "top_acq_cold": test_acq_cold();
      "top_acq_cold_full": test_acq_cold_full();
      "top_acq_refuse": test_acq_queue(1'b0);
      "top_acq_queue": test_acq_queue(1'b1);
      "top_dme", "top_dme_long": test_dme();
      "top_cw": test_cw();
      default: fail($sformatf("unknown test %s", test));
    endcase
    finish_test(test);
  end

endmodule
