// AXI4-Lite host bus-functional model: one access at a time, with random
// skew between address and data and random ready on the response channels
module tb_axil_host
  import kg_pkg::*;
(
    input  logic         clk,
    output kg_axil_req_t req,
    input  kg_axil_rsp_t rsp
);

  localparam int Timeout = 20_000;

  initial req = '0;

  task automatic write(input logic [31:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    int w_delay;
    int waited;
    bit aw_done;
    bit w_done;
    w_delay = $urandom_range(0, 2);
    aw_done = 1'b0;
    w_done  = 1'b0;
    waited  = 0;
    req.aw_valid <= 1'b1;
    req.aw_addr  <= addr;
    req.aw_prot  <= 3'b000;
    if (w_delay == 0) begin
      req.w_valid <= 1'b1;
      req.w_data  <= data;
      req.w_strb  <= strb;
    end
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (req.aw_valid && rsp.aw_ready) begin
        aw_done = 1'b1;
        req.aw_valid <= 1'b0;
      end
      if (req.w_valid && rsp.w_ready) begin
        w_done = 1'b1;
        req.w_valid <= 1'b0;
      end else if (!w_done && !req.w_valid) begin
        if (w_delay > 1) begin
          w_delay--;
        end else begin
          req.w_valid <= 1'b1;
          req.w_data  <= data;
          req.w_strb  <= strb;
        end
      end
      if (++waited > Timeout) $fatal(1, "axil write %h: no address or data handshake", addr);
    end
    req.b_ready <= ($urandom_range(1) == 1);
    forever begin
      @(posedge clk);
      if (rsp.b_valid && req.b_ready) break;
      req.b_ready <= ($urandom_range(2) != 0);
      if (++waited > Timeout) $fatal(1, "axil write %h: no response", addr);
    end
    resp = rsp.b_resp;
    req.b_ready <= 1'b0;
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int waited;
    waited = 0;
    req.ar_valid <= 1'b1;
    req.ar_addr  <= addr;
    req.ar_prot  <= 3'b000;
    forever begin
      @(posedge clk);
      if (req.ar_valid && rsp.ar_ready) break;
      if (++waited > Timeout) $fatal(1, "axil read %h: no address handshake", addr);
    end
    req.ar_valid <= 1'b0;
    req.r_ready  <= ($urandom_range(1) == 1);
    forever begin
      @(posedge clk);
      if (rsp.r_valid && req.r_ready) break;
      req.r_ready <= ($urandom_range(2) != 0);
      if (++waited > Timeout) $fatal(1, "axil read %h: no response", addr);
    end
    data = rsp.r_data;
    resp = rsp.r_resp;
    req.r_ready <= 1'b0;
  endtask

  // Read with R ready held from the start: edges from the AR handshake to the R handshake
  task automatic read_timed(input logic [31:0] addr, output logic [31:0] data,
                            output logic [1:0] resp, output int edges);
    req.ar_valid <= 1'b1;
    req.ar_addr  <= addr;
    req.ar_prot  <= 3'b000;
    req.r_ready  <= 1'b1;
    edges = 0;
    forever begin
      @(posedge clk);
      if (rsp.ar_ready) break;
      if (++edges > Timeout) $fatal(1, "axil read %h: no address handshake", addr);
    end
    req.ar_valid <= 1'b0;
    edges = 0;
    forever begin
      @(posedge clk);
      edges++;
      if (rsp.r_valid) break;
      if (edges > Timeout) $fatal(1, "axil read %h: no response", addr);
    end
    data = rsp.r_data;
    resp = rsp.r_resp;
    req.r_ready <= 1'b0;
  endtask

  // Write with AW and W together and B ready held: edges from the later
  // handshake to the B handshake
  task automatic write_timed(input logic [31:0] addr, input logic [31:0] data,
                             output logic [1:0] resp, output int edges);
    bit aw_done;
    bit w_done;
    aw_done = 1'b0;
    w_done  = 1'b0;
    req.aw_valid <= 1'b1;
    req.aw_addr  <= addr;
    req.aw_prot  <= 3'b000;
    req.w_valid  <= 1'b1;
    req.w_data   <= data;
    req.w_strb   <= 4'hF;
    req.b_ready  <= 1'b1;
    edges = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (req.aw_valid && rsp.aw_ready) begin
        aw_done = 1'b1;
        req.aw_valid <= 1'b0;
      end
      if (req.w_valid && rsp.w_ready) begin
        w_done = 1'b1;
        req.w_valid <= 1'b0;
      end
      if (++edges > Timeout) $fatal(1, "axil write %h: no address or data handshake", addr);
    end
    edges = 0;
    forever begin
      @(posedge clk);
      edges++;
      if (rsp.b_valid) break;
      if (edges > Timeout) $fatal(1, "axil write %h: no response", addr);
    end
    resp = rsp.b_resp;
    req.b_ready <= 1'b0;
  endtask

  // Present a read and a write at once and leave them waiting
  task automatic arm(input logic [31:0] raddr, input logic [31:0] waddr, input logic [31:0] wdata);
    req.ar_valid <= 1'b1;
    req.ar_addr  <= raddr;
    req.aw_valid <= 1'b1;
    req.aw_addr  <= waddr;
    req.w_valid  <= 1'b1;
    req.w_data   <= wdata;
    req.w_strb   <= 4'hF;
  endtask

  task automatic complete_armed(output logic [31:0] rdata, output logic [1:0] rresp,
                                output logic [1:0] bresp);
    bit r_done;
    bit b_done;
    int waited;
    r_done = 1'b0;
    b_done = 1'b0;
    waited = 0;
    req.r_ready <= 1'b1;
    req.b_ready <= 1'b1;
    while (!(r_done && b_done)) begin
      @(posedge clk);
      if (req.ar_valid && rsp.ar_ready) req.ar_valid <= 1'b0;
      if (req.aw_valid && rsp.aw_ready) req.aw_valid <= 1'b0;
      if (req.w_valid && rsp.w_ready) req.w_valid <= 1'b0;
      if (rsp.r_valid && req.r_ready && !r_done) begin
        r_done = 1'b1;
        rdata  = rsp.r_data;
        rresp  = rsp.r_resp;
        req.r_ready <= 1'b0;
      end
      if (rsp.b_valid && req.b_ready && !b_done) begin
        b_done = 1'b1;
        bresp  = rsp.b_resp;
        req.b_ready <= 1'b0;
      end
      if (++waited > Timeout) $fatal(1, "armed accesses never completed");
    end
  endtask

  // Drop everything on a reset of the block
  task automatic abandon();
    req <= '0;
  endtask

endmodule
