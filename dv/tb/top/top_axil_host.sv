// AXI4-Lite host: one write or read at a time, random AW/W skew and ready
module top_axil_host
  import kg_pkg::*;
(
    input  logic         clk,
    output kg_axil_req_t req,
    input  kg_axil_rsp_t rsp
);

  int unsigned skew_max = 3;
  int unsigned ready_delay_max = 2;
  longint unsigned cycle = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  initial begin
    req = '0;
    req.aw_prot = 3'b000;
    req.ar_prot = 3'b000;
  end

  // The tasks set the request in `drive` and one process copies it to the
  // port by a nonblocking assignment. A nonblocking assignment in the tasks
  // themselves would be copied into every inlined call, and Verilator then
  // tests several thousand commit flags at every clock edge.
  kg_axil_req_t drive = '0;

  always @(drive) req <= drive;

  // Request channels are driven after an edge and sampled at the next edge
  task automatic write(input logic [31:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    int unsigned aw_wait = $urandom_range(0, skew_max);
    int unsigned w_wait = $urandom_range(0, skew_max);
    fork
      begin
        repeat (aw_wait) @(posedge clk);
        drive.aw_valid = 1'b1;
        drive.aw_addr  = addr;
        do @(posedge clk); while (!rsp.aw_ready);
        drive.aw_valid = 1'b0;
      end
      begin
        repeat (w_wait) @(posedge clk);
        drive.w_valid = 1'b1;
        drive.w_data  = data;
        drive.w_strb  = strb;
        do @(posedge clk); while (!rsp.w_ready);
        drive.w_valid = 1'b0;
      end
    join
    repeat ($urandom_range(0, ready_delay_max)) @(posedge clk);
    drive.b_ready = 1'b1;
    do @(posedge clk); while (!rsp.b_valid);
    resp = rsp.b_resp;
    drive.b_ready = 1'b0;
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    drive.ar_valid = 1'b1;
    drive.ar_addr  = addr;
    do @(posedge clk); while (!rsp.ar_ready);
    drive.ar_valid = 1'b0;
    repeat ($urandom_range(0, ready_delay_max)) @(posedge clk);
    drive.r_ready = 1'b1;
    do @(posedge clk); while (!rsp.r_valid);
    data = rsp.r_data;
    resp = rsp.r_resp;
    drive.r_ready = 1'b0;
  endtask

  // Read with the R ready held high, returning the cycles from AR taken to R
  task automatic read_timed(input logic [31:0] addr, output logic [31:0] data,
                            output logic [1:0] resp, output int unsigned latency);
    longint unsigned taken;
    drive.ar_valid = 1'b1;
    drive.ar_addr  = addr;
    drive.r_ready  = 1'b1;
    do @(posedge clk); while (!rsp.ar_ready);
    taken = cycle;
    drive.ar_valid = 1'b0;
    do @(posedge clk); while (!rsp.r_valid);
    latency = int'(cycle - taken);
    data = rsp.r_data;
    resp = rsp.r_resp;
    drive.r_ready = 1'b0;
  endtask

  // Raise AW, W and AR together and leave them waiting (reset tests)
  task automatic post_both(input logic [31:0] waddr, input logic [31:0] wdata,
                           input logic [31:0] raddr);
    drive.aw_valid = 1'b1;
    drive.aw_addr  = waddr;
    drive.w_valid  = 1'b1;
    drive.w_data   = wdata;
    drive.w_strb   = 4'hF;
    drive.ar_valid = 1'b1;
    drive.ar_addr  = raddr;
    drive.b_ready  = 1'b1;
    drive.r_ready  = 1'b1;
  endtask

  task automatic idle();
    drive.aw_valid = 1'b0;
    drive.w_valid  = 1'b0;
    drive.ar_valid = 1'b0;
    drive.b_ready  = 1'b0;
    drive.r_ready  = 1'b0;
  endtask

endmodule
