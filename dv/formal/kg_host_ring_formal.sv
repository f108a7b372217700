// Proof harness of kg_host_ring: a write master that grants, takes beats and
// answers in issue order, and a host that moves its tail only over published
// records and may clear and set the enable at any time. The proof script
// either fixes the enable and every response to OKAY (one run) or leaves both
// free (errors and restarts). Every property is a named wire, asserted below
// for simulation and added by the proof script, because the proof reads
// kg_host_ring without its own assertions.
module kg_host_ring_formal
  import kg_pkg::*;
#(
    parameter int unsigned RecBeats  = 4,
    parameter int unsigned FifoDepth = 8,
    parameter int unsigned BatchMax  = 4,
    parameter bit          OneRun    = 1'b1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [RecBeats*AxiDataW-1:0] in_rec,
    input logic                         in_valid,
    input logic                         enable,
    input logic [                 31:0] base,
    input logic [                 15:0] size,
    input logic [                 31:0] head_addr,
    input logic [                 15:0] tail_step,
    input logic                         req_grant,
    input logic                         beat_pop,
    input logic                         done_valid,
    input logic [                  1:0] done_resp,
    input logic [                 15:0] coal_count,
    input logic [                 31:0] coal_time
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
  logic [Outstanding-1:0][15:0] q_start;
  logic [15:0] next_index, acked_index, memory_head;
  logic [2:0] q_count;
  logic [8:0] beats_popped;

  kg_host_ring #(
      .RecBeats (RecBeats),
      .FifoDepth(FifoDepth),
      .NoStall  (1'b0),
      .BatchMax (BatchMax)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_rec         (in_rec),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_lost        (1'b0),
      .enable         (enable),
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
      .done_resp      (done_resp)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  (* keep *) logic q_reset_first;
  assign q_reset_first = !first || !rst_n;
  m_reset_first :
  assume property (@(posedge clk) q_reset_first);

  // Ring set-up: fixed for the run, base aligned to a record, 2 to 5 records
  logic [31:0] base_q, head_addr_q;
  logic [15:0] size_q;
  always_ff @(posedge clk) begin
    base_q <= base;
    size_q <= size;
    head_addr_q <= head_addr;
  end
  (* keep *)logic q_setup_fixed;
  (* keep *)logic q_setup_legal;
  assign q_setup_fixed = first || (base == base_q && size == size_q && head_addr == head_addr_q);
  assign q_setup_legal = size >= 16'd2 && size <= 16'd5 && base[$clog2(
      RecBytes
  )-1:0] == '0 && base <= 32'hFFFF_0000 && head_addr[2:0] == '0;
  m_setup_fixed :
  assume property (@(posedge clk) q_setup_fixed);
  m_setup_legal :
  assume property (@(posedge clk) q_setup_legal);

  // One run: enabled throughout and every write answered OKAY
  (* keep *)logic q_enable_fixed;
  (* keep *)logic q_resp_okay;
  assign q_enable_fixed = enable;
  assign q_resp_okay = !done_valid || done_resp == RespOkay;

  // Record contents play no part in the pointers
  (* keep *) logic q_records_zero;
  assign q_records_zero = in_rec == '0;
  m_records_zero :
  assume property (@(posedge clk) q_records_zero);

  // Master: grants only with room, takes offered beats of granted bursts
  // and drops only, answers a data write once its beats have gone
  logic grant, is_head_grant;
  logic [8:0] beats_issued;
  assign grant = req_valid && req_grant;
  // Beat counts wrap, so the last beat of the oldest write has gone when the
  // difference is below half their range
  logic [8:0] beats_past_need;
  assign beats_past_need = beats_popped - q_beats_needed[0];
  (* keep *)logic q_grant_room;
  (* keep *)logic q_pop_offered;
  (* keep *)logic q_done_ready;
  assign q_grant_room = !rst_n || q_count < 3'(Outstanding) || !req_grant;
  assign q_pop_offered = !rst_n || !beat_pop || (beat_valid
      && beats_issued + ((grant && req_kind != 2'd1) ? 9'(req_beats) : 9'd0) != beats_popped);
  assign q_done_ready = !rst_n || !done_valid || (q_count != '0 && !beats_past_need[8]);
  m_grant_room :
  assume property (@(posedge clk) q_grant_room);
  m_pop_offered :
  assume property (@(posedge clk) q_pop_offered);
  m_done_ready :
  assume property (@(posedge clk) q_done_ready);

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
          q_start[i] <= q_start[i+1];
        end
        count = count - 3'd1;
      end
      if (grant && req_kind == 2'd2) beats_issued <= beats_issued + 9'(req_beats);
      if (grant && req_kind != 2'd2) begin
        q_head_kind[count] <= (req_kind == 2'd1);
        q_records[count] <= req_records;
        q_head_value[count] <= req_head;
        q_start[count] <= next_index;
        q_beats_needed[count] <= (req_kind == 2'd0) ? beats_issued + 9'(req_beats) : beats_issued;
        if (req_kind == 2'd0) beats_issued <= beats_issued + 9'(req_beats);
        count = count + 3'd1;
      end
      q_count <= count;
      if (beat_pop) beats_popped <= beats_popped + 9'd1;
    end
  end

  // Ring bookkeeping: next index written, records answered OKAY before the
  // first error, head in memory, and the run's error state. A restart starts
  // the ring over at index 0 with head and tail 0.
  logic seen_head;
  logic [4:0] data_outstanding;
  logic failed;
  logic [1:0] failed_resp;
  logic [1:0] data_after_error;
  logic done_error;
  logic restart;
  assign done_error = done_valid && done_resp != RespOkay;
  assign restart = dut.restart_apply;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index <= '0;
      acked_index <= '0;
      memory_head <= '0;
      seen_head <= 1'b0;
      data_outstanding <= '0;
      tail <= '0;
      failed <= 1'b0;
      failed_resp <= RespOkay;
      data_after_error <= '0;
    end else if (restart) begin
      next_index <= '0;
      acked_index <= '0;
      memory_head <= '0;
      seen_head <= 1'b0;
      data_outstanding <= '0;
      tail <= '0;
      failed <= 1'b0;
      failed_resp <= RespOkay;
      data_after_error <= '0;
    end else begin
      if (done_error && !failed) failed_resp <= done_resp;
      if (done_error) failed <= 1'b1;
      if (failed && grant && req_kind == 2'd0 && data_after_error != '1) begin
        data_after_error <= data_after_error + 2'd1;
      end
      if (grant && req_kind == 2'd0) begin
        next_index <= (next_index + 16'(req_records) >= size) ? next_index + 16'(req_records) - size
                                                             : next_index + 16'(req_records);
      end
      if (grant && req_kind == 2'd1) seen_head <= 1'b1;
      data_outstanding <= data_outstanding + 5'(grant && req_kind == 2'd0)
          - 5'(done_valid && !q_head_kind[0]);
      if (done_valid && !q_head_kind[0] && !done_error && !failed) begin
        acked_index <= (acked_index + 16'(q_records[0]) >= size) ? acked_index + 16'(q_records[0]) - size
                                                                 : acked_index + 16'(q_records[0]);
      end
      if (done_valid && q_head_kind[0] && !done_error) memory_head <= q_head_value[0];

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
  (* keep *) logic p_first_head;
  assign p_first_head = seen_head || !grant || (req_kind == 2'd1 && req_head == '0);

  // Data: in index order, at the record's address, never over a record the
  // host has not read
  (* keep *)logic p_data_in_order;
  (* keep *)logic p_no_overwrite;
  assign p_data_in_order = !(grant && req_kind == 2'd0) || (index_of_req == next_index && req_addr >= base
      && req_addr[$clog2(
      RecBytes
  )-1:0] == '0 && 5'(req_beats) == 5'(req_records * RecBeats));
  assign p_no_overwrite = !(grant && req_kind == 2'd0) || (32'(used) + 32'(req_records) <= 32'(size) - 32'd1);

  // Head: after every data write before it has been answered, and covering exactly those
  (* keep *)logic p_head_after_data;
  (* keep *)logic p_no_drop_kind;
  assign p_head_after_data = !(grant && req_kind == 2'd1) || (data_outstanding == '0 && req_head == acked_index
      && req_addr == {head_addr[31:3], 3'b000});
  assign p_no_drop_kind = !grant || req_kind != 2'd2;

  // Records are dropped only while the ring is not running
  (* keep *) logic p_drop_stopped;
  assign p_drop_stopped = !(grant && req_kind == 2'd2) || !running;

  // Errors: the halt shows the first error response, no head write follows
  // it, at most the one data burst already planned is still written, and
  // records arriving while halted are dropped
  logic arrive_halted;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arrive_halted <= 1'b0;
    else arrive_halted <= failed && !restart && in_valid;
  end
  (* keep *)logic p_halt_status;
  (* keep *)logic p_no_head_after_error;
  (* keep *)logic p_data_after_error;
  (* keep *)logic p_drop_halted;
  assign p_halt_status = halted == failed && (!failed || err_resp == failed_resp) && (!halted || !running);
  assign p_no_head_after_error = !(failed && grant && req_kind == 2'd1);
  assign p_data_after_error = data_after_error <= 2'd1;
  assign p_drop_halted = (!(failed && in_valid) || in_ready) && (!arrive_halted || drop_full != '0);

  // Restart: only once every write of the previous run is answered, and the
  // ring shows running only from then on
  logic running_q;
  logic restart_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      running_q <= running;
      restart_q <= restart;
    end
  end
  // Once the enable is clear and the busy bit has cleared, no write of the
  // old run is issued, so software may rewrite the ring's memory
  logic quiet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= 1'b0;
    else if (restart) quiet <= 1'b0;
    else if (!enable && !busy) quiet <= 1'b1;
  end
  (* keep *)logic p_restart_quiet;
  (* keep *)logic p_running_rise;
  (* keep *)logic p_busy_quiet;
  assign p_restart_quiet = !restart || (q_count == '0 && !req_valid && !grant);
  assign p_running_rise = !(running && !running_q) || restart_q;
  assign p_busy_quiet = !(quiet && grant && req_kind != 2'd2) && (!quiet || q_count == '0);

  // Reach: a data burst written after an error, and the first data burst of
  // a run restarted after an error
  logic restarted_after_error;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restarted_after_error <= 1'b0;
    else if (restart && failed) restarted_after_error <= 1'b1;
    else if (grant && req_kind == 2'd0) restarted_after_error <= 1'b0;
  end
  (* keep *)logic c_data_after_error;
  (* keep *)logic c_restart_data;
  assign c_data_after_error = failed && grant && req_kind == 2'd0;
  assign c_restart_data = restarted_after_error && grant && req_kind == 2'd0;

  a_halt_status :
  assert property (@(posedge clk) disable iff (!rst_n) p_halt_status);
  a_no_head_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) p_no_head_after_error);
  a_data_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) p_data_after_error);
  a_drop_halted :
  assert property (@(posedge clk) disable iff (!rst_n) p_drop_halted);
  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) p_restart_quiet);
  a_busy_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) p_busy_quiet);
  a_running_rise :
  assert property (@(posedge clk) disable iff (!rst_n) p_running_rise);

  a_first_head :
  assert property (@(posedge clk) disable iff (!rst_n) p_first_head);
  a_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_data_in_order);
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) p_no_overwrite);
  a_head_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) p_head_after_data);
  a_drop_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) p_drop_stopped);

  // Helper invariants for the induction, on kg_host_ring's own registers
  function automatic logic [15:0] ring_distance(input logic [15:0] from, input logic [15:0] to,
                                                input logic [15:0] limit);
    ring_distance = (to >= from) ? to - from : to + limit - from;
  endfunction

  function automatic logic [15:0] ring_add(input logic [15:0] index, input logic [15:0] step,
                                           input logic [15:0] limit);
    ring_add = (index + step >= limit) ? index + step - limit : index + step;
  endfunction

  // The master's queue: data writes follow on from the last answered record,
  // none crosses the wrap, the head write covers the records answered before
  // it, and the last data write ends at the next index
  logic queue_chain;
  logic [2:0] queue_heads;
  logic [4:0] queue_data;
  logic [15:0] queue_records;
  always_comb begin
    logic [15:0] index;
    index = acked_index;
    queue_chain = 1'b1;
    queue_heads = '0;
    queue_data = '0;
    queue_records = '0;
    for (int i = 0; i < Outstanding; i++) begin
      if (3'(i) < q_count) begin
        if (q_head_kind[i]) begin
          queue_heads = queue_heads + 3'd1;
          queue_chain = queue_chain && q_head_value[i] == index;
        end else begin
          queue_data = queue_data + 5'd1;
          queue_records = queue_records + 16'(q_records[i]);
          queue_chain = queue_chain && q_start[i] == index && q_records[i] != '0
              && 16'(q_records[i]) <= size - index;
          index = ring_add(index, 16'(q_records[i]), size);
        end
      end
    end
    queue_chain = queue_chain && index == next_index &&
        queue_records == ring_distance(acked_index, next_index, size);
  end

  logic [15:0] accepted;
  logic [31:0] ring_span;
  logic [AxiAddrW-1:0] index_addr;
  assign accepted = 16'(dut.queued) + 16'(dut.ser_busy);
  assign ring_span = 32'(ring_distance(
      tail, memory_head, size
  )) + 32'(ring_distance(
      memory_head, acked_index, size
  )) + 32'(ring_distance(
      acked_index, next_index, size
  )) + 32'(accepted);
  assign index_addr = {base[AxiAddrW-1:$clog2(
      RecBytes
  )], $clog2(
      RecBytes
  )'(0)} + (AxiAddrW'(next_index) << $clog2(
      RecBytes
  ));

  (* keep *)logic h_idle_start;
  (* keep *)logic h_first_head;
  (* keep *)logic h_indices;
  (* keep *)logic h_queue;
  (* keep *)logic h_plan;
  (* keep *)logic h_request;
  assign h_idle_start = (dut.enable_last && !dut.restart_pending) || (dut.plan_state == 2'd0
      && !req_valid && dut.queued == '0 && !dut.ser_busy && dut.out_data == '0 && !dut.head_busy
      && !dut.head_zero_due && q_count == '0 && !seen_head && data_outstanding == '0 && next_index == '0
      && acked_index == '0 && memory_head == '0 && tail == '0 && head == '0 && dut.done_index == '0
      && dut.wr_index == '0 && dut.accept_next == 16'd1);
  assign h_first_head = !dut.head_zero_due || (!seen_head && q_count == '0 && dut.out_data == '0
      && !dut.head_busy && dut.wr_index == '0 && dut.done_index == '0 && head == '0 && next_index == '0
      && acked_index == '0 && memory_head == '0 && tail == '0 && ((dut.plan_state == 2'd0 && !req_valid
      && dut.queued == '0 && !dut.ser_busy) || (dut.plan_state == 2'd2 && req_valid && req_kind == 2'd1
      && req_head == '0)));
  assign h_indices = !halted && (!dut.enable_last || dut.restart_pending || ((dut.head_zero_due || seen_head)
      && dut.wr_index == next_index && dut.done_index == acked_index && head == memory_head
      && next_index < size && acked_index < size && memory_head < size && tail < size
      && dut.accept_next < size && dut.accept_next == ring_add(
      next_index, accepted + 16'd1, size
  ) && ring_span <= 32'(size) - 32'd1 && dut.wr_addr == index_addr));
  assign h_queue = q_count <= 3'(Outstanding) && queue_chain && queue_heads <= 3'd1
      && dut.head_busy == (queue_heads == 3'd1) && 5'(dut.out_data) == queue_data
      && data_outstanding == queue_data && dut.out_data <= 6'(Outstanding);
  assign h_plan = dut.plan_state != 2'd3 && (req_valid == (dut.plan_state == 2'd2))
      && (dut.plan_state != 2'd1 || (dut.cap_queued != '0 && 9'(dut.cap_queued) <= dut.queued
          && dut.cap_queued <= 5'(16 / RecBeats) && dut.cap_4k != '0 && dut.cap_4k <= 5'(16 / RecBeats)
          && dut.cap_wrap != '0
          && dut.cap_wrap <= 5'(16 / RecBeats) && 16'(dut.cap_wrap) <= size - next_index));
  assign h_request = !req_valid || (req_kind == 2'd0 && req_addr == index_addr && req_records != '0
      && 9'(req_records) <= dut.queued && 16'(req_records) <= size - next_index
      && req_records <= 5'(16 / RecBeats) && req_beats == 5'(req_records * RecBeats))
      || (req_kind == 2'd1 && req_head == dut.done_index && req_addr == {head_addr[31:3], 3'b000}
          && dut.out_data == '0 && !dut.head_busy);

  // The helper invariants hold for a single run only
  if (OneRun) begin : g_one_run
    a_no_drop_kind :
    assert property (@(posedge clk) disable iff (!rst_n) p_no_drop_kind);
    a_idle_start :
    assert property (@(posedge clk) disable iff (!rst_n) h_idle_start);
    a_first_head_due :
    assert property (@(posedge clk) disable iff (!rst_n) h_first_head);
    a_indices :
    assert property (@(posedge clk) disable iff (!rst_n) h_indices);
    a_queue :
    assert property (@(posedge clk) disable iff (!rst_n) h_queue);
    a_plan :
    assert property (@(posedge clk) disable iff (!rst_n) h_plan);
    a_request :
    assert property (@(posedge clk) disable iff (!rst_n) h_request);
  end

endmodule
