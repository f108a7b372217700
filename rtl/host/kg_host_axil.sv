// AXI4-Lite slave front end. It takes one write (address and data) and one
// read at a time, passes each to the register bus as a single request and
// returns the bus response on B or R. Nothing is accepted until the first
// cycle after reset has passed.
module kg_host_axil
  import kg_pkg::*;
#(
    parameter type axil_req_t = kg_axil_req_t,
    parameter type axil_rsp_t = kg_axil_rsp_t,
    parameter int unsigned BusAddrW = 21
) (
    input  logic      clk,
    input  logic      rst_n,
    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,

    // Register bus
    output logic                   bus_valid,
    output logic                   bus_write,
    output logic [   BusAddrW-1:0] bus_addr,
    output logic [  AxilDataW-1:0] bus_wdata,
    output logic [AxilDataW/8-1:0] bus_wstrb,
    input  logic                   bus_rsp_valid,
    input  logic [  AxilDataW-1:0] bus_rsp_data,
    input  logic                   bus_rsp_err
);

  logic alive;
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [BusAddrW-1:0] aw_addr;
  logic [AxilDataW-1:0] w_data;
  logic [AxilDataW/8-1:0] w_strb;
  logic [BusAddrW-1:0] ar_addr;
  logic b_valid;
  logic b_err;
  logic r_valid;
  logic r_err;
  logic [AxilDataW-1:0] r_data;
  logic busy;
  logic busy_write;
  logic last_was_write;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic start_write;
  logic start_read;

  assign aw_take = s_axil_req.aw_valid && s_axil_rsp.aw_ready;
  assign w_take  = s_axil_req.w_valid && s_axil_rsp.w_ready;
  assign ar_take = s_axil_req.ar_valid && s_axil_rsp.ar_ready;

  // Reads and writes alternate when both wait
  always_comb begin
    start_write = 1'b0;
    start_read  = 1'b0;
    if (!busy) begin
      if (aw_held && w_held && !b_valid && (!ar_held || r_valid || !last_was_write)) begin
        start_write = 1'b1;
      end else if (ar_held && !r_valid) begin
        start_read = 1'b1;
      end
    end
  end

  always_comb begin
    s_axil_rsp = '0;
    s_axil_rsp.aw_ready = alive && !aw_held;
    s_axil_rsp.w_ready = alive && !w_held;
    s_axil_rsp.ar_ready = alive && !ar_held;
    s_axil_rsp.b_valid = b_valid;
    s_axil_rsp.b_resp = b_err ? RespSlvErr : RespOkay;
    s_axil_rsp.r_valid = r_valid;
    s_axil_rsp.r_data = r_data;
    s_axil_rsp.r_resp = r_err ? RespSlvErr : RespOkay;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      aw_addr <= '0;
      w_data <= '0;
      w_strb <= '0;
      ar_addr <= '0;
      b_valid <= 1'b0;
      b_err <= 1'b0;
      r_valid <= 1'b0;
      r_err <= 1'b0;
      r_data <= '0;
      busy <= 1'b0;
      busy_write <= 1'b0;
      last_was_write <= 1'b0;
    end else begin
      alive <= 1'b1;

      // Address and data capture
      if (aw_take) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_req.aw_addr[BusAddrW-1:0];
      end
      if (w_take) begin
        w_held <= 1'b1;
        w_data <= s_axil_req.w_data;
        w_strb <= s_axil_req.w_strb;
      end
      if (ar_take) begin
        ar_held <= 1'b1;
        ar_addr <= s_axil_req.ar_addr[BusAddrW-1:0];
      end

      // Bus request
      if (start_write || start_read) begin
        busy <= 1'b1;
        busy_write <= start_write;
        last_was_write <= start_write;
      end

      // Bus response, registered once more so that R and B come from flops and
      // every block's decode and read mux keeps a whole cycle
      if (busy && bus_rsp_valid) begin
        busy <= 1'b0;
        if (busy_write) begin
          b_valid <= 1'b1;
          b_err   <= bus_rsp_err;
        end else begin
          r_valid <= 1'b1;
          r_err   <= bus_rsp_err;
          r_data  <= bus_rsp_data;
        end
      end

      // Channel completion
      if (b_valid && s_axil_req.b_ready) begin
        b_valid <= 1'b0;
        aw_held <= 1'b0;
        w_held  <= 1'b0;
      end
      if (r_valid && s_axil_req.r_ready) begin
        r_valid <= 1'b0;
        ar_held <= 1'b0;
      end
    end
  end

  assign bus_valid = start_write || start_read;
  assign bus_write = start_write;
  assign bus_addr  = start_write ? aw_addr : ar_addr;
  assign bus_wdata = w_data;
  assign bus_wstrb = w_strb;

  // Upper address bits and protection are decoded by the interconnect
  logic unused_req;
  assign unused_req = ^{s_axil_req.aw_addr, s_axil_req.ar_addr, s_axil_req.aw_prot,
                        s_axil_req.ar_prot};

  // Assertions
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) bus_valid |-> !busy);
  a_rsp_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bus_rsp_valid |-> busy);
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rsp.b_valid && !s_axil_req.b_ready |=> s_axil_rsp.b_valid &&
    $stable(
      s_axil_rsp.b_resp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rsp.r_valid && !s_axil_req.r_ready |=> s_axil_rsp.r_valid &&
    $stable(
      s_axil_rsp.r_data
  ) && $stable(
      s_axil_rsp.r_resp
  ));
  a_aw_master_held :
  assume property (@(posedge clk) disable iff (!rst_n)
    s_axil_req.aw_valid && !s_axil_rsp.aw_ready |=> s_axil_req.aw_valid);
  a_no_accept_after_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !s_axil_rsp.aw_ready && !s_axil_rsp.w_ready && !s_axil_rsp.ar_ready);

endmodule
