// Proof harness of kg_host_ring: one enabled run, a write master that grants,
// takes beats and answers OKAY in issue order, and a host that moves its tail
// only over published records
module kg_host_ring_formal
  import kg_pkg::*;
#(
    parameter int unsigned RecBeats = 4,
    parameter int unsigned FifoDepth = 8,
    parameter int unsigned BatchMax = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [RecBeats*AxiDataW-1:0] in_rec,
    input logic                      in_valid,
    input logic [31:0]               base,
    input logic [15:0]               size,
    input logic [31:0]               head_addr,
    input logic [15:0]               tail_step,
    input logic                      req_grant,
    input logic                      beat_pop,
    input logic                      done_valid,
    input logic [15:0]               coal_count,
    input logic [31:0]               coal_time
);

  localparam int unsigned RecBytes = RecBeats * AxiDataW / 8;
  localparam int unsigned Outstanding = 4;

  logic in_ready;
  logic [15:0] head;
  logic [31:0] seq;
  logic halted, running, busy, notify, halt_event;
  logic [1:0] err_resp, drop_full, drop_fifo;
  logic req_valid;
  logic [1:0] req_kind;
  logic [AxiAddrW-1:0] req_addr;
  logic [4:0] req_beats;
  logic [4:0] req_records;
  logic [15:0] req_head;
  logic [AxiDataW-1:0] beat_data;
  logic beat_valid;
  logic [15:0] tail;

  // Outstanding writes of the model master, oldest first
  logic [Outstanding-1:0] q_head_kind;
  logic [Outstanding-1:0][4:0] q_records;
  logic [Outstanding-1:0][15:0] q_head_value;
  logic [Outstanding-1:0][8:0] q_beats_needed;
  logic [2:0] q_count;
  logic [8:0] beats_popped;

  kg_host_ring
`ifndef FORMAL
  #(
      .RecBeats (RecBeats),
      .FifoDepth(FifoDepth),
      .NoStall  (1'b0),
      .BatchMax (BatchMax)
  )
`endif
  dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_rec         (in_rec),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_lost        (1'b0),
      .enable         (1'b1),
      .base           (base),
      .size           (size),
      .head_addr      (head_addr),
      .tail           (tail),
      .coal_count     (coal_count),
      .coal_time      (coal_time),
      .seq_load       (1'b0),
      .seq_value      (32'd0),
      .head           (head),
      .seq            (seq),
      .halted         (halted),
      .running        (running),
      .busy           (busy),
      .err_resp       (err_resp),
      .notify         (notify),
      .halt_event     (halt_event),
      .drop_full      (drop_full),
      .drop_fifo      (drop_fifo),
      .req_valid      (req_valid),
      .req_kind       (req_kind),
      .req_addr       (req_addr),
      .req_beats      (req_beats),
      .req_records    (req_records),
      .req_head       (req_head),
      .req_grant      (req_grant),
      .beat_data      (beat_data),
      .beat_valid     (beat_valid),
      .beat_pop       (beat_pop),
      .done_valid     (done_valid),
      .done_head      (q_head_kind[0]),
      .done_records   (q_records[0]),
      .done_head_value(q_head_value[0]),
      .done_resp      (2'b00)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // Ring set-up: fixed for the run, base aligned to a record, 2 to 5 records
  logic [31:0] base_q, head_addr_q;
  logic [15:0] size_q;
  always_ff @(posedge clk) begin
    base_q <= base;
    size_q <= size;
    head_addr_q <= head_addr;
  end
  m_setup_fixed : assume property (@(posedge clk) first || (base == base_q && size == size_q
      && head_addr == head_addr_q));
  m_setup_legal : assume property (@(posedge clk) size >= 16'd2 && size <= 16'd5
      && base[$clog2(RecBytes)-1:0] == '0 && base <= 32'hFFFF_0000 && head_addr[2:0] == '0);

  // Record contents play no part in the pointers
  m_records_zero : assume property (@(posedge clk) in_rec == '0);

  // Master: grants only with room, takes offered beats of granted bursts
  // only, answers a data write once its beats have gone
  logic grant, is_head_grant;
  logic [8:0] beats_issued;
  assign grant = req_valid && req_grant;
  m_grant_room : assume property (@(posedge clk) disable iff (!rst_n) q_count < 3'(Outstanding) || !req_grant);
  m_pop_offered : assume property (@(posedge clk) disable iff (!rst_n) !beat_pop || (beat_valid
      && beats_issued + ((grant && req_kind == 2'd0) ? 9'(req_beats) : 9'd0) != beats_popped));
  // Beat counts wrap, so the last beat of the oldest write has gone when the
  // difference is below half their range
  logic [8:0] beats_past_need;
  assign beats_past_need = beats_popped - q_beats_needed[0];
  m_done_ready : assume property (@(posedge clk) disable iff (!rst_n) !done_valid || (q_count != '0
      && !beats_past_need[8]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_count <= '0;
      beats_issued <= '0;
      beats_popped <= '0;
    end else begin
      logic [2:0] count;
      count = q_count;
      if (done_valid) begin
        for (int i = 0; i + 1 < Outstanding; i++) begin
          q_head_kind[i] <= q_head_kind[i+1];
          q_records[i] <= q_records[i+1];
          q_head_value[i] <= q_head_value[i+1];
          q_beats_needed[i] <= q_beats_needed[i+1];
        end
        count = count - 3'd1;
      end
      if (grant) begin
        q_head_kind[count] <= (req_kind == 2'd1);
        q_records[count] <= req_records;
        q_head_value[count] <= req_head;
        q_beats_needed[count] <= (req_kind == 2'd0) ? beats_issued + 9'(req_beats) : beats_issued;
        if (req_kind == 2'd0) beats_issued <= beats_issued + 9'(req_beats);
        count = count + 3'd1;
      end
      q_count <= count;
      if (beat_pop) beats_popped <= beats_popped + 9'd1;
    end
  end

  // Ring bookkeeping: next index written, records answered, head in memory
  logic [15:0] next_index, acked_index, memory_head;
  logic seen_head;
  logic [4:0] data_outstanding;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index <= '0;
      acked_index <= '0;
      memory_head <= '0;
      seen_head <= 1'b0;
      data_outstanding <= '0;
      tail <= '0;
    end else begin
      if (grant && req_kind == 2'd0) begin
        next_index <= (next_index + 16'(req_records) >= size) ? next_index + 16'(req_records) - size
                                                             : next_index + 16'(req_records);
      end
      if (grant && req_kind == 2'd1) seen_head <= 1'b1;
      data_outstanding <= data_outstanding + 5'(grant && req_kind == 2'd0)
          - 5'(done_valid && !q_head_kind[0]);
      if (done_valid && !q_head_kind[0]) begin
        acked_index <= (acked_index + 16'(q_records[0]) >= size) ? acked_index + 16'(q_records[0]) - size
                                                                 : acked_index + 16'(q_records[0]);
      end
      if (done_valid && q_head_kind[0]) memory_head <= q_head_value[0];

      // The host reads up to the head word in memory
      if (tail_step <= ((memory_head >= tail) ? memory_head - tail : memory_head + size - tail)) begin
        tail <= (tail + tail_step >= size) ? tail + tail_step - size : tail + tail_step;
      end
    end
  end

  // Records from the tail to the end of a burst
  logic [15:0] index_of_req, used, room_end;
  assign index_of_req = 16'((req_addr - base) / RecBytes);
  assign used = (next_index >= tail) ? next_index - tail : next_index + size - tail;

  // The first write is a head word of 0
  a_first_head : assert property (@(posedge clk) disable iff (!rst_n)
      seen_head || !grant || (req_kind == 2'd1 && req_head == '0));

  // Data: in index order, at the record's address, never over a record the
  // host has not read
  a_data_in_order : assert property (@(posedge clk) disable iff (!rst_n)
      !(grant && req_kind == 2'd0) || (index_of_req == next_index && req_addr >= base
      && req_addr[$clog2(RecBytes)-1:0] == '0 && 5'(req_beats) == 5'(req_records * RecBeats)));
  a_no_overwrite : assert property (@(posedge clk) disable iff (!rst_n)
      !(grant && req_kind == 2'd0) || (32'(used) + 32'(req_records) <= 32'(size) - 32'd1));

  // Head: after every data write before it has been answered, and covering exactly those
  a_head_after_data : assert property (@(posedge clk) disable iff (!rst_n)
      !(grant && req_kind == 2'd1) || (data_outstanding == '0 && req_head == acked_index
      && req_addr == {head_addr[31:3], 3'b000}));
  a_no_drop_kind : assert property (@(posedge clk) disable iff (!rst_n) !grant || req_kind != 2'd2);

endmodule
