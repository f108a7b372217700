// Top-level testbench: kg_top among its bus models, scenario chosen by +test=
`timescale 1ns / 1ps
module tb_top
  import kg_pkg::*;
  import kg_regs_pkg::*;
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
      .gain     (e1_gain),
      .adc_i    (e1_i),
      .adc_q    (e1_q),
      .adc_valid(e1_valid)
  );

  top_adc_src #(
      .Phase(2)
  ) u_adc_e5a (
      .clk      (clk),
      .gain     (e5a_gain),
      .adc_i    (e5a_i),
      .adc_q    (e5a_q),
      .adc_valid(e5a_valid)
  );

  top_pps_src u_pps (
      .clk(clk),
      .pps(pps)
  );

  // A netlist keeps no hierarchy, so its builds (KG_GATES) count no corner
  // cases and leave out the handover snoop, which reads kg_top's inner ports
`ifdef KG_GATES
  top_corner_off u_corner ();
`else
  top_corner_mon #(.NumEngines(Cfg.num_engines)) u_corner ();
`endif

  `include "top_infra.svh"
  `include "top_tests.svh"
  `include "top_tests_e2e.svh"
  `include "top_tests_trk.svh"
  `include "top_tests_acq.svh"
  `include "top_tests_blank.svh"
  `include "top_tests_notch.svh"
  `include "top_tests_events.svh"
  `include "top_tests_regs.svh"
  `include "top_tests_meas.svh"
  `include "top_tests_wrap.svh"
`ifndef KG_GATES
  `include "top_tests_snoop.svh"
  `include "top_tests_mp.svh"
`endif

  // One initial block per scenario, so that each is compiled as a coroutine
  // of its own. A single block dispatching by name inlines every test into
  // one C++ function, and its compile takes about 20 minutes on one core.
  string test_name = "";

  function automatic logic selected(input string name);
    string test;
    if (!$value$plusargs("test=%s", test)) test = "top_smoke_small";
    if (test != name) return 1'b0;
    test_name = test;
    if (!$value$plusargs("dir=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd0;
    if ($test$plusargs("axi_trace")) u_mem.trace = 1'b1;
    $display("tb_top: %s, %0d channels", test, NumChan);
    return 1'b1;
  endfunction

  initial
    if (selected("top_smoke_small") || selected("top_smoke_shipped")) begin
      smoke_common(test_name == "top_smoke_shipped");
      finish_test(test_name);
    end

  initial
    if (selected("top_rings")) begin
      test_rings();
      finish_test(test_name);
    end

  initial
    if (selected("top_e2e") || selected("top_e2e_short")) begin
      test_e2e();
      finish_test(test_name);
    end

  initial
    if (selected("top_loop_latency") || selected("top_latency_small")) begin
      test_loop_latency();
      finish_test(test_name);
    end

  initial
    if (selected("top_corner_small")) begin
      test_loop_latency();
      finish_test(test_name);
    end

  initial
    if (selected("top_side_peak")) begin
      test_side_peak();
      finish_test(test_name);
    end

  initial
    if (selected("top_slip_validity")) begin
      test_slip_validity();
      finish_test(test_name);
    end

  initial
    if (selected("top_prompt_burst")) begin
      test_prompt_burst();
      finish_test(test_name);
    end

  initial
    if (selected("top_acq_cold")) begin
      test_acq_cold();
      finish_test(test_name);
    end

  initial
    if (selected("top_acq_cold_full")) begin
      test_acq_cold_full();
      finish_test(test_name);
    end

  initial
    if (selected("top_acq_refuse") || selected("top_acq_queue")) begin
      test_acq_queue(test_name == "top_acq_queue");
      finish_test(test_name);
    end

  initial
    if (selected("top_dme") || selected("top_dme_long")) begin
      test_dme();
      finish_test(test_name);
    end

  initial
    if (selected("top_cw")) begin
      test_cw();
      finish_test(test_name);
    end

  initial
    if (selected("top_ho_reject")) begin
      test_ho_reject();
      finish_test(test_name);
    end

  initial
    if (selected("top_reg_reserved")) begin
      test_reg_reserved();
      finish_test(test_name);
    end

  initial
    if (selected("top_pps_offset")) begin
      test_pps_offset();
      finish_test(test_name);
    end

  initial
    if (selected("top_sync_snap")) begin
      test_sync_snap();
      finish_test(test_name);
    end

`ifndef KG_GATES
  initial
    if (selected("top_ho_snoop") || selected("top_ho_snoop_wait")) begin
      test_ho_snoop(test_name == "top_ho_snoop_wait");
      finish_test(test_name);
    end
`endif

  initial
    if (selected("top_mp_flow")) begin
      test_mp_flow();
      finish_test(test_name);
    end

  initial
    if (selected("top_code_commit")) begin
      test_code_commit();
      finish_test(test_name);
    end

  initial
    if (selected("top_wrap_still")) begin
      test_wrap_still();
      finish_test(test_name);
    end

  // Unknown name
  initial begin
    #0;
    if (test_name == "") begin
      string test;
      if (!$value$plusargs("test=%s", test)) test = "top_smoke_small";
      fail($sformatf("unknown test %s", test));
      finish_test(test);
    end
  end

endmodule
