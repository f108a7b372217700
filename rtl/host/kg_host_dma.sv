// AXI4 64-bit write master shared by the two rings. Each granted burst takes
// a tag, which is also its AXI ID, so responses may return in any order. The
// tag table retires them in issue order and reports each to its ring. Write
// data follows the address order through a small queue, which also carries
// the record drops that only pop a ring's FIFO.
module kg_host_dma
  import kg_pkg::*;
#(
    parameter type axi_req_t = kg_axi_req_t,
    parameter type axi_rsp_t = kg_axi_rsp_t,
    localparam int unsigned NumRings = 2,
    localparam int unsigned BeatsW = 5
) (
    input logic clk,
    input logic rst_n,

    output axi_req_t m_axi_req,
    input  axi_rsp_t m_axi_rsp,

    // Ring requests
    input  logic                req_valid  [NumRings],
    input  logic [         1:0] req_kind   [NumRings],
    input  logic [AxiAddrW-1:0] req_addr   [NumRings],
    input  logic [  BeatsW-1:0] req_beats  [NumRings],
    input  logic [         4:0] req_records[NumRings],
    input  logic [        15:0] req_head   [NumRings],
    output logic                req_grant  [NumRings],

    // Ring beats
    input  logic [AxiDataW-1:0] beat_data [NumRings],
    input  logic                beat_valid[NumRings],
    output logic                beat_pop  [NumRings],

    // Retirement
    output logic        done_valid     [NumRings],
    output logic        done_head      [NumRings],
    output logic [ 4:0] done_records   [NumRings],
    output logic [15:0] done_head_value[NumRings],
    output logic [ 1:0] done_resp      [NumRings]
);

  localparam int unsigned NumTags = 1 << AxiIdW;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueW = $clog2(QueueDepth);

  localparam logic [1:0] KindData = 2'd0;
  localparam logic [1:0] KindHead = 2'd1;
  localparam logic [1:0] KindDrop = 2'd2;

  logic alive;

  // ---------------------------------------------------------------------------
  // Tags and the data queue
  // ---------------------------------------------------------------------------

  logic [NumTags-1:0] tag_ring;
  logic [NumTags-1:0] tag_is_head;
  logic [4:0] tag_records[NumTags];
  logic [15:0] tag_head[NumTags];
  logic [NumTags-1:0] tag_done;
  logic [1:0] tag_resp[NumTags];
  logic [AxiIdW-1:0] tag_wr;
  logic [AxiIdW-1:0] tag_rd;
  logic [AxiIdW:0] tag_count;

  logic [QueueDepth-1:0] wq_ring;
  logic [1:0] wq_kind[QueueDepth];
  logic [BeatsW-1:0] wq_beats[QueueDepth];
  logic [15:0] wq_head[QueueDepth];
  logic [QueueW-1:0] wq_wr;
  logic [QueueW-1:0] wq_rd;
  logic [QueueW:0] wq_count;

  // ---------------------------------------------------------------------------
  // Grant and the address channel
  // ---------------------------------------------------------------------------

  logic aw_valid;
  logic [AxiIdW-1:0] aw_id;
  logic [AxiAddrW-1:0] aw_addr;
  logic [7:0] aw_len;
  logic last_ring;
  logic grant_any;
  logic grant_ring;
  logic [NumRings-1:0] eligible;
  logic queue_room;
  logic tag_room;
  logic wq_pop;

  assign queue_room = (wq_count < (QueueW + 1)'(QueueDepth));
  assign tag_room   = (tag_count < (AxiIdW + 1)'(NumTags));

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      eligible[r] = alive && req_valid[r] && queue_room &&
          ((req_kind[r] == KindDrop) || (!aw_valid && tag_room));
    end
    grant_any  = |eligible;
    grant_ring = eligible[1] && (!eligible[0] || !last_ring);
    for (int r = 0; r < NumRings; r++) begin
      req_grant[r] = grant_any && (grant_ring == 1'(r));
    end
  end

  logic grant_kind_drop;
  assign grant_kind_drop = (req_kind[grant_ring] == KindDrop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      last_ring <= 1'b1;
      aw_valid <= 1'b0;
      aw_id <= '0;
      aw_addr <= '0;
      aw_len <= '0;
    end else begin
      alive <= 1'b1;
      if (aw_valid && m_axi_rsp.aw_ready) begin
        aw_valid <= 1'b0;
      end
      if (grant_any) begin
        last_ring <= grant_ring;
        if (!grant_kind_drop) begin
          aw_valid <= 1'b1;
          aw_id <= tag_wr;
          aw_addr <= req_addr[grant_ring];
          aw_len <= 8'(req_beats[grant_ring] - 1'b1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  logic wq_any;
  logic wq_ring_head;
  logic [1:0] wq_kind_head;
  logic [BeatsW-1:0] wq_beats_head;
  logic [BeatsW-1:0] beat_count;
  logic beat_last;
  logic w_valid;
  logic [AxiDataW-1:0] w_data;
  logic w_take;
  logic w_slice_ready;
  logic drop_take;

  assign wq_any = (wq_count != '0);
  assign wq_ring_head = wq_ring[wq_rd];
  assign wq_kind_head = wq_kind[wq_rd];
  assign wq_beats_head = wq_beats[wq_rd];
  assign beat_last = (beat_count == wq_beats_head - 1'b1);

  always_comb begin
    w_valid = 1'b0;
    w_data  = beat_data[wq_ring_head];
    if (alive && wq_any) begin
      if (wq_kind_head == KindHead) begin
        w_valid = 1'b1;
        w_data  = {48'd0, wq_head[wq_rd]};
      end else if (wq_kind_head == KindData) begin
        w_valid = beat_valid[wq_ring_head];
      end
    end
  end

  assign w_take = w_valid && w_slice_ready;
  assign drop_take = alive && wq_any && (wq_kind_head == KindDrop) && beat_valid[wq_ring_head];
  assign wq_pop = (w_take || drop_take) && beat_last;

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      beat_pop[r] = (w_take || drop_take) && (wq_kind_head != KindHead) && (wq_ring_head == 1'(r));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
      wq_wr <= '0;
      wq_rd <= '0;
      wq_count <= '0;
      wq_ring <= '0;
      for (int i = 0; i < QueueDepth; i++) begin
        wq_kind[i]  <= KindData;
        wq_beats[i] <= '0;
        wq_head[i]  <= '0;
      end
    end else begin
      if (w_take || drop_take) begin
        beat_count <= beat_last ? '0 : beat_count + 1'b1;
      end
      if (grant_any) begin
        wq_ring[wq_wr] <= grant_ring;
        wq_kind[wq_wr] <= req_kind[grant_ring];
        wq_beats[wq_wr] <= req_beats[grant_ring];
        wq_head[wq_wr] <= req_head[grant_ring];
        wq_wr <= wq_wr + 1'b1;
      end
      if (wq_pop) begin
        wq_rd <= wq_rd + 1'b1;
      end
      wq_count <= wq_count + (QueueW + 1)'(grant_any) - (QueueW + 1)'(wq_pop);
    end
  end

  // The write channel leaves through a register slice, because the head of
  // the queue selects its ring's beat too late for the port's budget
  logic [AxiDataW-1:0] w_out_data;
  logic w_out_last;
  logic w_out_valid;
  logic [2:0] unused_w_count;

  kg_fifo #(
      .Depth(4),
      .Width(AxiDataW + 1)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  ({beat_last, w_data}),
      .in_valid (w_valid),
      .in_ready (w_slice_ready),
      .out_data ({w_out_last, w_out_data}),
      .out_valid(w_out_valid),
      .out_ready(m_axi_rsp.w_ready),
      .count    (unused_w_count)
  );

  // ---------------------------------------------------------------------------
  // Responses and in-order retirement
  // ---------------------------------------------------------------------------

  logic b_take;
  logic retire;
  logic tag_grant;

  assign b_take = alive && m_axi_rsp.b_valid;
  assign retire = (tag_count != '0) && tag_done[tag_rd];
  assign tag_grant = grant_any && !grant_kind_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr <= '0;
      tag_rd <= '0;
      tag_count <= '0;
      tag_ring <= '0;
      tag_is_head <= '0;
      tag_done <= '0;
      for (int t = 0; t < NumTags; t++) begin
        tag_records[t] <= '0;
        tag_head[t] <= '0;
        tag_resp[t] <= RespOkay;
      end
      for (int r = 0; r < NumRings; r++) begin
        done_valid[r] <= 1'b0;
        done_head[r] <= 1'b0;
        done_records[r] <= '0;
        done_head_value[r] <= '0;
        done_resp[r] <= RespOkay;
      end
    end else begin
      if (tag_grant) begin
        tag_ring[tag_wr] <= grant_ring;
        tag_is_head[tag_wr] <= (req_kind[grant_ring] == KindHead);
        tag_records[tag_wr] <= req_records[grant_ring];
        tag_head[tag_wr] <= req_head[grant_ring];
        tag_wr <= tag_wr + 1'b1;
      end
      if (b_take) begin
        tag_done[m_axi_rsp.b_id] <= 1'b1;
        tag_resp[m_axi_rsp.b_id] <= m_axi_rsp.b_resp;
      end
      for (int r = 0; r < NumRings; r++) begin
        done_valid[r] <= retire && (tag_ring[tag_rd] == 1'(r));
      end
      if (retire) begin
        tag_done[tag_rd] <= 1'b0;
        tag_rd <= tag_rd + 1'b1;
        for (int r = 0; r < NumRings; r++) begin
          done_head[r] <= tag_is_head[tag_rd];
          done_records[r] <= tag_records[tag_rd];
          done_head_value[r] <= tag_head[tag_rd];
          done_resp[r] <= tag_resp[tag_rd];
        end
      end
      tag_count <= tag_count + (AxiIdW + 1)'(tag_grant) - (AxiIdW + 1)'(retire);
    end
  end

  // ---------------------------------------------------------------------------
  // Bus outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    m_axi_req = '0;
    m_axi_req.aw_valid = aw_valid;
    m_axi_req.aw_id = aw_id;
    m_axi_req.aw_addr = aw_addr;
    m_axi_req.aw_len = aw_len;
    m_axi_req.aw_size = 3'd3;
    m_axi_req.aw_burst = 2'b01;
    m_axi_req.aw_cache = 4'b0010;
    m_axi_req.aw_prot = 3'b000;
    m_axi_req.w_valid = w_out_valid;
    m_axi_req.w_data = w_out_data;
    m_axi_req.w_strb = '1;
    m_axi_req.w_last = w_out_last;
    m_axi_req.b_ready = alive;
    m_axi_req.ar_valid = 1'b0;
    m_axi_req.r_ready = 1'b1;
  end

  // The master never reads
  logic unused_rsp;
  assign unused_rsp = ^{m_axi_rsp.ar_ready, m_axi_rsp.r_valid, m_axi_rsp.r_id, m_axi_rsp.r_data,
                        m_axi_rsp.r_resp, m_axi_rsp.r_last};

  // Assertions
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.aw_valid && !m_axi_rsp.aw_ready |=> m_axi_req.aw_valid &&
    $stable(
      m_axi_req.aw_addr
  ) && $stable(
      m_axi_req.aw_len
  ) && $stable(
      m_axi_req.aw_id
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.w_valid && !m_axi_rsp.w_ready |=> m_axi_req.w_valid &&
    $stable(
      m_axi_req.w_data
  ) && $stable(
      m_axi_req.w_last
  ));
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.aw_valid |-> m_axi_req.aw_len <= 8'd15);
  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.aw_valid |->
    (13'(m_axi_req.aw_addr[11:0]) + (13'(m_axi_req.aw_len) + 13'd1) * 13'd8) <= 13'd4096);
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_take |-> (tag_count != '0) && !tag_done[m_axi_rsp.b_id]);
  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wq_count <= (QueueW + 1)'(QueueDepth)) && (tag_count <= (AxiIdW + 1)'(NumTags)));
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_grant[0] && req_grant[1]));

endmodule
