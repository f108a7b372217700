// Proof harness of kg_host_axil: AXI4-Lite rules on the slave side, and one
// register-bus request per access carrying the access's address and data
module kg_host_axil_formal
  import kg_pkg::*;
#(
    parameter int unsigned BusAddrW = 21
) (
    input logic                   clk,
    input logic                   rst_n,
    input kg_axil_req_t           req,
    input logic                   bus_rsp_valid,
    input logic [  AxilDataW-1:0] bus_rsp_data,
    input logic                   bus_rsp_err
);

  kg_axil_rsp_t           rsp;
  logic                   bus_valid;
  logic                   bus_write;
  logic [   BusAddrW-1:0] bus_addr;
  logic [  AxilDataW-1:0] bus_wdata;
  logic [AxilDataW/8-1:0] bus_wstrb;

  kg_host_axil dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axil_req   (req),
      .s_axil_rsp   (rsp),
      .bus_valid    (bus_valid),
      .bus_write    (bus_write),
      .bus_addr     (bus_addr),
      .bus_wdata    (bus_wdata),
      .bus_wstrb    (bus_wstrb),
      .bus_rsp_valid(bus_rsp_valid),
      .bus_rsp_data (bus_rsp_data),
      .bus_rsp_err  (bus_rsp_err)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  logic aw_take, w_take, ar_take, b_take, r_take;
  assign aw_take = req.aw_valid && rsp.aw_ready;
  assign w_take  = req.w_valid && rsp.w_ready;
  assign ar_take = req.ar_valid && rsp.ar_ready;
  assign b_take  = rsp.b_valid && req.b_ready;
  assign r_take  = rsp.r_valid && req.r_ready;

  // Previous cycle, for the stability rules
  logic aw_wait_q, w_wait_q, ar_wait_q, b_wait_q, r_wait_q;
  kg_axil_req_t req_q;
  kg_axil_rsp_t rsp_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
      ar_wait_q <= 1'b0;
      b_wait_q  <= 1'b0;
      r_wait_q  <= 1'b0;
    end else begin
      aw_wait_q <= req.aw_valid && !rsp.aw_ready;
      w_wait_q  <= req.w_valid && !rsp.w_ready;
      ar_wait_q <= req.ar_valid && !rsp.ar_ready;
      b_wait_q  <= rsp.b_valid && !req.b_ready;
      r_wait_q  <= rsp.r_valid && !req.r_ready;
    end
  end
  always_ff @(posedge clk) begin
    req_q <= req;
    rsp_q <= rsp;
  end

  // The master holds a request until it is taken
  m_aw_held : assume property (@(posedge clk) disable iff (!rst_n)
      !aw_wait_q || (req.aw_valid && req.aw_addr == req_q.aw_addr));
  m_w_held : assume property (@(posedge clk) disable iff (!rst_n)
      !w_wait_q || (req.w_valid && req.w_data == req_q.w_data && req.w_strb == req_q.w_strb));
  m_ar_held : assume property (@(posedge clk) disable iff (!rst_n)
      !ar_wait_q || (req.ar_valid && req.ar_addr == req_q.ar_addr));

  // Accesses held by the slave: accepted and not yet answered
  logic aw_held, w_held, ar_held, write_sent, read_sent;
  logic [AxilAddrW-1:0] aw_addr, ar_addr;
  logic [AxilDataW-1:0] w_data;
  logic [AxilDataW/8-1:0] w_strb;
  logic bus_busy, bus_is_write;
  logic write_answered, read_answered, write_err, read_err;
  logic [AxilDataW-1:0] read_data;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      write_sent <= 1'b0;
      read_sent <= 1'b0;
      bus_busy <= 1'b0;
      write_answered <= 1'b0;
      read_answered <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held <= 1'b1;
        aw_addr <= req.aw_addr;
      end
      if (w_take) begin
        w_held <= 1'b1;
        w_data <= req.w_data;
        w_strb <= req.w_strb;
      end
      if (ar_take) begin
        ar_held <= 1'b1;
        ar_addr <= req.ar_addr;
      end
      if (bus_valid) begin
        bus_busy <= 1'b1;
        bus_is_write <= bus_write;
        if (bus_write) write_sent <= 1'b1;
        else read_sent <= 1'b1;
      end
      if (bus_rsp_valid && bus_busy) begin
        bus_busy <= 1'b0;
        if (bus_is_write) begin
          write_answered <= 1'b1;
          write_err <= bus_rsp_err;
        end else begin
          read_answered <= 1'b1;
          read_err <= bus_rsp_err;
          read_data <= bus_rsp_data;
        end
      end
      if (b_take) begin
        aw_held <= 1'b0;
        w_held <= 1'b0;
        write_sent <= 1'b0;
        write_answered <= 1'b0;
      end
      if (r_take) begin
        ar_held <= 1'b0;
        read_sent <= 1'b0;
        read_answered <= 1'b0;
      end
    end
  end

  // The register bus answers each request once, one to five cycles later
  logic [2:0] bus_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_wait <= '0;
    else if (!bus_busy || bus_rsp_valid) bus_wait <= '0;
    else bus_wait <= bus_wait + 3'd1;
  end
  m_bus_answers_request : assume property (@(posedge clk) disable iff (!rst_n) bus_busy || !bus_rsp_valid);
  m_bus_answers_in_time : assume property (@(posedge clk) disable iff (!rst_n)
      bus_wait != 3'd4 || bus_rsp_valid);

  // Cycles a whole write or read has waited for its response
  logic [4:0] write_age, read_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_age <= '0;
      read_age <= '0;
    end else begin
      write_age <= (aw_held && w_held && !rsp.b_valid) ? write_age + 5'd1 : '0;
      read_age <= (ar_held && !rsp.r_valid) ? read_age + 5'd1 : '0;
    end
  end

  // Cycles a request waits at a slave that holds nothing on its channel
  logic [2:0] aw_idle_wait, w_idle_wait, ar_idle_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_idle_wait <= '0;
      w_idle_wait  <= '0;
      ar_idle_wait <= '0;
    end else begin
      aw_idle_wait <= (req.aw_valid && !rsp.aw_ready && !aw_held) ? aw_idle_wait + 3'd1 : '0;
      w_idle_wait  <= (req.w_valid && !rsp.w_ready && !w_held) ? w_idle_wait + 3'd1 : '0;
      ar_idle_wait <= (req.ar_valid && !rsp.ar_ready && !ar_held) ? ar_idle_wait + 3'd1 : '0;
    end
  end

  // Nothing is accepted or answered in reset, from its first clock edge
  a_reset_quiet : assert property (@(posedge clk) rst_n || first || (!rsp.aw_ready && !rsp.w_ready
      && !rsp.ar_ready && !rsp.b_valid && !rsp.r_valid && !bus_valid));

  // Responses are held until taken, with their payload
  a_b_held : assert property (@(posedge clk) disable iff (!rst_n)
      !b_wait_q || (rsp.b_valid && rsp.b_resp == rsp_q.b_resp));
  a_r_held : assert property (@(posedge clk) disable iff (!rst_n)
      !r_wait_q || (rsp.r_valid && rsp.r_resp == rsp_q.r_resp && rsp.r_data == rsp_q.r_data));

  // One write and one read at a time
  a_one_aw : assert property (@(posedge clk) disable iff (!rst_n) !(aw_held && rsp.aw_ready));
  a_one_w : assert property (@(posedge clk) disable iff (!rst_n) !(w_held && rsp.w_ready));
  a_one_ar : assert property (@(posedge clk) disable iff (!rst_n) !(ar_held && rsp.ar_ready));

  // One bus request per access, with its address and data, after the handshakes
  a_bus_one : assert property (@(posedge clk) disable iff (!rst_n) !(bus_valid && bus_busy));
  a_bus_write : assert property (@(posedge clk) disable iff (!rst_n)
      !(bus_valid && bus_write) || (aw_held && w_held && !write_sent && bus_addr == aw_addr[BusAddrW-1:0]
                                     && bus_wdata == w_data && bus_wstrb == w_strb));
  a_bus_read : assert property (@(posedge clk) disable iff (!rst_n)
      !(bus_valid && !bus_write) || (ar_held && !read_sent && bus_addr == ar_addr[BusAddrW-1:0]));

  // A response only for an answered access, carrying the bus answer
  a_b_answer : assert property (@(posedge clk) disable iff (!rst_n)
      !rsp.b_valid || (write_answered && rsp.b_resp == (write_err ? RespSlvErr : RespOkay)));
  a_r_answer : assert property (@(posedge clk) disable iff (!rst_n)
      !rsp.r_valid || (read_answered && rsp.r_resp == (read_err ? RespSlvErr : RespOkay)
                       && rsp.r_data == read_data));

  // Progress: a whole access is answered within a bound
  a_write_bound : assert property (@(posedge clk) disable iff (!rst_n) write_age < 5'd16);
  a_read_bound : assert property (@(posedge clk) disable iff (!rst_n) read_age < 5'd16);
  a_aw_taken : assert property (@(posedge clk) disable iff (!rst_n) aw_idle_wait < 3'd2);
  a_w_taken : assert property (@(posedge clk) disable iff (!rst_n) w_idle_wait < 3'd2);
  a_ar_taken : assert property (@(posedge clk) disable iff (!rst_n) ar_idle_wait < 3'd2);

endmodule
