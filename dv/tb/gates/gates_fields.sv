// Prints the bit of each handshake field in kg_top's bus ports, as Verilog
// defines for the reset check of the netlist (tb_gates_reset.v)
module gates_fields;
  import kg_pkg::*;

  kg_axil_rsp_t axil_rsp;
  kg_axi_req_t  axi_req;

  // The field's one bit in a vector that has no other bit set
  function automatic int bit_of(input logic [1023:0] vector);
    bit_of = -1;
    for (int i = 0; i < 1024; i++) if (vector[i]) bit_of = i;
  endfunction

  task automatic axil(input string name);
    $display("`define GATES_AXIL_%s %0d", name, bit_of(1024'(axil_rsp)));
    axil_rsp = '0;
  endtask

  task automatic axi(input string name);
    $display("`define GATES_AXI_%s %0d", name, bit_of(1024'(axi_req)));
    axi_req = '0;
  endtask

  initial begin
    axil_rsp = '0;
    axi_req  = '0;
    $display("`define GATES_AXIL_RSP_W %0d", $bits(kg_axil_rsp_t));
    $display("`define GATES_AXIL_REQ_W %0d", $bits(kg_axil_req_t));
    $display("`define GATES_AXI_REQ_W %0d", $bits(kg_axi_req_t));
    $display("`define GATES_AXI_RSP_W %0d", $bits(kg_axi_rsp_t));
    axil_rsp.aw_ready = 1'b1;
    axil("AW_READY");
    axil_rsp.w_ready = 1'b1;
    axil("W_READY");
    axil_rsp.b_valid = 1'b1;
    axil("B_VALID");
    axil_rsp.ar_ready = 1'b1;
    axil("AR_READY");
    axil_rsp.r_valid = 1'b1;
    axil("R_VALID");
    axi_req.aw_valid = 1'b1;
    axi("AW_VALID");
    axi_req.w_valid = 1'b1;
    axi("W_VALID");
    axi_req.b_ready = 1'b1;
    axi("B_READY");
    axi_req.ar_valid = 1'b1;
    axi("AR_VALID");
    axi_req.r_ready = 1'b1;
    axi("R_READY");
    $finish;
  end

endmodule
