// kg_top around its netlist (kg_top_netlist), which was synthesized at KgCfgSmall
module kg_top
  import kg_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgSmall,
    parameter type axil_req_t = kg_axil_req_t,
    parameter type axil_rsp_t = kg_axil_rsp_t,
    parameter type axi_req_t = kg_axi_req_t,
    parameter type axi_rsp_t = kg_axi_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic [ AdcW-1:0] e1_i,
    input  logic [ AdcW-1:0] e1_q,
    input  logic             e1_valid,
    output logic [GainW-1:0] e1_gain,

    input  logic [ AdcW-1:0] e5a_i,
    input  logic [ AdcW-1:0] e5a_q,
    input  logic             e5a_valid,
    output logic [GainW-1:0] e5a_gain,

    input logic pps,

    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    output axi_req_t  m_axi_req,
    input  axi_rsp_t  m_axi_rsp,
    output logic      irq
);

  if (Cfg != KgCfgSmall) begin : g_wrong_cfg
    $fatal(1, "kg_top: the netlist holds the KgCfgSmall configuration only");
  end

  kg_top_netlist u_netlist (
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
      .s_axil_req(s_axil_req),
      .s_axil_rsp(s_axil_rsp),
      .m_axi_req (m_axi_req),
      .m_axi_rsp (m_axi_rsp),
      .irq       (irq)
  );

endmodule
