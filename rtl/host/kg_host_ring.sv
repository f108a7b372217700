// One DMA ring. Records take the ring's next sequence number on arrival,
// dropped ones included, and are split into 64-bit beats in the record FIFO.
// A record is only taken while the ring has room for it, so the planner never
// meets a full ring: it cuts the queued records into bursts at 16 beats, at
// 4 KB boundaries and at the ring's wrap. The head pointer is written once all
// data bursts before it have retired OKAY, and the interrupt count moves only
// on the head write's own OKAY.
module kg_host_ring
  import kg_pkg::*;
#(
    parameter int unsigned RecBeats = 8,
    parameter int unsigned FifoDepth = 512,
    parameter bit NoStall = 1'b0,
    parameter int unsigned BatchMax = 32,
    localparam int unsigned RecW = RecBeats * AxiDataW,
    localparam int unsigned BeatsW = 5
) (
    input logic clk,
    input logic rst_n,

    // Records, seq field (top 32 bits) written here
    input  logic [RecW-1:0] in_rec,
    input  logic            in_valid,
    output logic            in_ready,
    input  logic            in_lost,

    // Configuration
    input logic        enable,
    input logic [31:0] base,
    input logic [15:0] size,
    input logic [31:0] head_addr,
    input logic [15:0] tail,
    input logic [15:0] coal_count,
    input logic [31:0] coal_time,
    input logic        seq_load,
    input logic [31:0] seq_value,

    // Status
    output logic [15:0] head,
    output logic [31:0] seq,
    output logic        halted,
    output logic        running,
    output logic        busy,
    output logic [ 1:0] err_resp,
    output logic        notify,
    output logic        halt_event,
    output logic [ 1:0] drop_full,
    output logic [ 1:0] drop_fifo,

    // Requests to the write master
    output logic                req_valid,
    output logic [         1:0] req_kind,
    output logic [AxiAddrW-1:0] req_addr,
    output logic [  BeatsW-1:0] req_beats,
    output logic [         4:0] req_records,
    output logic [        15:0] req_head,
    input  logic                req_grant,

    // Beats to the write master
    output logic [AxiDataW-1:0] beat_data,
    output logic                beat_valid,
    input  logic                beat_pop,

    // In-order retirement of this ring's writes
    input logic        done_valid,
    input logic        done_head,
    input logic [ 4:0] done_records,
    input logic [15:0] done_head_value,
    input logic [ 1:0] done_resp
);

  localparam int unsigned RecBytes = RecBeats * 8;
  localparam int unsigned RecShift = $clog2(RecBytes);
  localparam int unsigned MaxRecords = 16 / RecBeats;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 2);
  localparam int unsigned BeatIdxW = $clog2(RecBeats);
  localparam int unsigned To4kW = 13 - RecShift;
  localparam int unsigned OutW = 6;

  // Request kinds on the master interface
  localparam logic [1:0] KindData = 2'd0;
  localparam logic [1:0] KindHead = 2'd1;
  localparam logic [1:0] KindDrop = 2'd2;

  function automatic logic [15:0] next_index(input logic [15:0] index, input logic [15:0] limit);
    next_index = (index == limit - 16'd1) ? '0 : index + 16'd1;
  endfunction

  // ---------------------------------------------------------------------------
  // Ring start
  // ---------------------------------------------------------------------------

  logic enable_last;
  logic start;
  logic run;
  logic restart_pending;
  logic restart_apply;

  // A restart waits until the previous run has nothing in flight. The ring
  // does not run in the cycle the enable rises either, because the pending
  // restart only shows from the next cycle and a due head write of the old
  // run would otherwise be issued.
  assign start   = enable && !enable_last;
  assign run     = enable && enable_last && !halted && !restart_pending;
  assign running = run;

  // ---------------------------------------------------------------------------
  // Intake and serializer
  // ---------------------------------------------------------------------------

  logic [15:0] accept_next;
  logic ring_room;
  logic [FifoCountW-1:0] fifo_count;
  logic fifo_room;
  logic fifo_space;
  logic ser_busy;
  logic [BeatIdxW-1:0] ser_beat;
  logic [RecW-1:0] ser_rec;
  logic take;
  logic drop_now_full;
  logic drop_now_fifo;
  logic [AxiDataW-1:0] fifo_in;
  logic fifo_in_ready;
  logic fifo_push;
  logic rec_complete;

  assign ring_room  = (accept_next != tail) && (size > 16'd1);
  assign fifo_space = (fifo_count <= FifoCountW'(FifoDepth - RecBeats));
  assign fifo_room  = !ser_busy && fifo_space;

  always_comb begin
    take = 1'b0;
    drop_now_full = 1'b0;
    drop_now_fifo = 1'b0;
    if (in_valid) begin
      if (!run || start || !ring_room) begin
        drop_now_full = 1'b1;
      end else if (fifo_room) begin
        take = 1'b1;
      end else if (NoStall && !fifo_space) begin
        drop_now_fifo = 1'b1;
      end
    end
  end

  assign in_ready = take || drop_now_full || drop_now_fifo;
  assign fifo_push = ser_busy;
  assign fifo_in = ser_rec[RecW-1-:AxiDataW];
  assign rec_complete = ser_busy && (ser_beat == BeatIdxW'(RecBeats - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_last <= 1'b0;
      seq <= '0;
      accept_next <= 16'd1;
      ser_busy <= 1'b0;
      ser_beat <= '0;
      drop_full <= '0;
      drop_fifo <= '0;
    end else begin
      enable_last <= enable;
      drop_full   <= 2'(drop_now_full) + 2'(req_valid && req_grant && (req_kind == KindDrop));
      drop_fifo   <= 2'(drop_now_fifo) + 2'(in_lost);
      if (seq_load) begin
        seq <= seq_value;
      end else begin
        seq <= seq + 32'(in_valid && in_ready) + 32'(in_lost);
      end
      if (restart_apply) begin
        accept_next <= 16'd1;
      end else if (take) begin
        accept_next <= next_index(accept_next, size);
      end
      if (take) begin
        ser_busy <= 1'b1;
        ser_beat <= '0;
      end else if (ser_busy) begin
        ser_beat <= ser_beat + 1'b1;
        if (ser_beat == BeatIdxW'(RecBeats - 1)) begin
          ser_busy <= 1'b0;
        end
      end
    end
  end

  // Every beat position of the serializer but the last has its own shift
  // flag, set at the take and cleared once no later beat has to pass through
  // it. A position that does not shift loads the arriving record in every
  // cycle, so neither the take nor ser_busy selects the whole record, and no
  // flag drives more than one beat.
  logic [RecW-1:0] ser_load;
  logic [RecBeats-2:0] ser_shift;

  assign ser_load = {seq, in_rec[RecW-33:0]};

  for (genvar p = 0; p < RecBeats; p++) begin : g_ser
    localparam int unsigned High = RecW - p * AxiDataW;

    if (p + 1 < RecBeats) begin : g_shift
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ser_shift[p] <= 1'b0;
          ser_rec[High-1-:AxiDataW] <= '0;
        end else begin
          if (take) begin
            ser_shift[p] <= 1'b1;
          end else if (ser_beat == BeatIdxW'(RecBeats - 2 - p)) begin
            ser_shift[p] <= 1'b0;
          end
          if (ser_shift[p]) begin
            ser_rec[High-1-:AxiDataW] <= ser_rec[High-1-AxiDataW-:AxiDataW];
          end else begin
            ser_rec[High-1-:AxiDataW] <= ser_load[High-1-:AxiDataW];
          end
        end
      end

      a_ser_shift :
      assert property (@(posedge clk) disable iff (!rst_n)
        ser_shift[p] == (ser_busy && ser_beat <= BeatIdxW'(RecBeats - 2 - p)));
    end else begin : g_last
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ser_rec[High-1-:AxiDataW] <= '0;
        end else begin
          ser_rec[High-1-:AxiDataW] <= ser_load[High-1-:AxiDataW];
        end
      end
    end
  end

  kg_fifo #(
      .Depth(FifoDepth),
      .Width(AxiDataW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (fifo_in),
      .in_valid (fifo_push),
      .in_ready (fifo_in_ready),
      .out_data (beat_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .count    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Burst planner
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PlIdle,
    PlSize,
    PlRequest
  } plan_state_e;

  plan_state_e plan_state;
  logic [8:0] queued;
  logic [15:0] wr_index;
  logic [AxiAddrW-1:0] wr_addr;
  logic [15:0] done_index;
  logic [5:0] batch;
  logic [OutW-1:0] out_data;
  logic head_busy;
  logic head_due;
  logic head_zero_due;

  logic [4:0] cap_queued;
  logic [4:0] cap_4k;
  logic [4:0] cap_wrap;
  logic [4:0] burst_records;
  logic [To4kW-1:0] to_4k;
  logic [15:0] to_wrap;

  assign to_4k = To4kW'(1 << (12 - RecShift)) - To4kW'(wr_addr[11:RecShift]);
  assign to_wrap = size - wr_index;
  assign head_due = (out_data == '0) && ((done_index != head) || head_zero_due) && !head_busy &&
      ((queued == '0) || (batch >= 6'(BatchMax)));
  assign busy = (out_data != '0) || head_busy || (plan_state != PlIdle) || (queued != '0) ||
      ser_busy;
  assign restart_apply = (plan_state == PlIdle) && restart_pending && (queued == '0) &&
      !ser_busy && (out_data == '0) && !head_busy;

  always_comb begin
    burst_records = cap_queued;
    if (cap_4k < burst_records) begin
      burst_records = cap_4k;
    end
    if (cap_wrap < burst_records) begin
      burst_records = cap_wrap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state <= PlIdle;
      restart_pending <= 1'b0;
      head_zero_due <= 1'b0;
      queued <= '0;
      wr_index <= '0;
      wr_addr <= '0;
      batch <= '0;
      cap_queued <= '0;
      cap_4k <= '0;
      cap_wrap <= '0;
      req_valid <= 1'b0;
      req_kind <= KindData;
      req_addr <= '0;
      req_beats <= '0;
      req_records <= '0;
      req_head <= '0;
    end else begin
      logic [8:0] queued_next;
      queued_next = queued + 9'(rec_complete);

      unique case (plan_state)
        PlIdle: begin
          if (restart_apply) begin
            wr_index <= '0;
            wr_addr <= {base[AxiAddrW-1:RecShift], RecShift'(0)};
            batch <= '0;
            restart_pending <= 1'b0;
            head_zero_due <= 1'b1;
          end else if (head_due && run) begin
            req_valid <= 1'b1;
            req_kind <= KindHead;
            req_addr <= {head_addr[AxiAddrW-1:3], 3'b000};
            req_beats <= BeatsW'(1);
            req_records <= '0;
            req_head <= done_index;
            plan_state <= PlRequest;
          end else if ((queued != '0) && !run) begin
            req_valid <= 1'b1;
            req_kind <= KindDrop;
            req_beats <= BeatsW'(RecBeats);
            req_records <= 5'd1;
            plan_state <= PlRequest;
          end else if ((queued != '0) && (batch < 6'(BatchMax))) begin
            cap_queued <= (queued > 9'(MaxRecords)) ? 5'(MaxRecords) : 5'(queued);
            cap_4k <= (to_4k > To4kW'(MaxRecords)) ? 5'(MaxRecords) : 5'(to_4k);
            cap_wrap <= (to_wrap > 16'(MaxRecords)) ? 5'(MaxRecords) : 5'(to_wrap);
            plan_state <= PlSize;
          end
        end
        PlSize: begin
          req_valid <= 1'b1;
          req_kind <= KindData;
          req_addr <= wr_addr;
          req_beats <= BeatsW'(burst_records * 5'(RecBeats));
          req_records <= burst_records;
          plan_state <= PlRequest;
        end
        PlRequest: begin
          if (req_grant) begin
            req_valid  <= 1'b0;
            plan_state <= PlIdle;
            if (req_kind != KindHead) begin
              queued_next = queued_next - 9'(req_records);
            end
            if (req_kind == KindData) begin
              batch <= batch + 6'(req_records);
              if (16'(req_records) == to_wrap) begin
                wr_index <= '0;
                wr_addr  <= {base[AxiAddrW-1:RecShift], RecShift'(0)};
              end else begin
                wr_index <= wr_index + 16'(req_records);
                wr_addr  <= wr_addr + (AxiAddrW'(req_records) << RecShift);
              end
            end else if (req_kind == KindHead) begin
              batch <= '0;
              head_zero_due <= 1'b0;
            end
          end
        end
        default: plan_state <= PlIdle;
      endcase

      if (start) begin
        restart_pending <= 1'b1;
      end
      queued <= queued_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement, head pointer and interrupt coalescing
  // ---------------------------------------------------------------------------

  logic [15:0] unreported;
  logic [15:0] head_delta;
  logic [31:0] timer;
  logic [15:0] coal_limit;
  logic issue_counted;

  assign coal_limit = (coal_count == '0) ? 16'd1 : coal_count;
  assign issue_counted = req_valid && req_grant && (req_kind != KindDrop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data <= '0;
      head_busy <= 1'b0;
      done_index <= '0;
      head <= '0;
      halted <= 1'b0;
      err_resp <= RespOkay;
      halt_event <= 1'b0;
      notify <= 1'b0;
      unreported <= '0;
      head_delta <= '0;
      timer <= '0;
    end else begin
      logic [OutW-1:0] out_next;
      logic [15:0] report;
      out_next = out_data;
      report   = unreported + head_delta;
      halt_event <= 1'b0;
      notify <= 1'b0;
      head_delta <= '0;

      if (issue_counted && (req_kind == KindData)) begin
        out_next = out_next + 1'b1;
      end
      if (issue_counted && (req_kind == KindHead)) begin
        head_busy <= 1'b1;
      end

      if (done_valid) begin
        if (!done_head) begin
          out_next = out_next - 1'b1;
        end else begin
          head_busy <= 1'b0;
        end
        if (done_resp != RespOkay) begin
          if (!halted) begin
            halt_event <= 1'b1;
            err_resp   <= done_resp;
          end
          halted <= 1'b1;
        end else if (!halted) begin
          // The records a head write retires reach the coalescing count a
          // cycle later, because the wrap-corrected delta takes a cycle of its own
          if (done_head) begin
            head_delta <= (done_head_value - head) + ((done_head_value < head) ? size : '0);
            head <= done_head_value;
          end else begin
            done_index <= (16'(done_records) + done_index == size) ? '0 :
                done_index + 16'(done_records);
          end
        end
      end
      out_data <= out_next;

      // Coalescing by count or by time since the first unreported record
      if (report == '0) begin
        timer <= '0;
      end else if (timer != '1) begin
        timer <= timer + 32'd1;
      end
      if ((report != '0) && ((report >= coal_limit) ||
                             ((coal_time != '0) && (timer >= coal_time)))) begin
        notify <= 1'b1;
        report = '0;
        timer <= '0;
      end
      unreported <= report;

      // Restart, with nothing in flight
      if (restart_apply) begin
        done_index <= '0;
        head <= '0;
        halted <= 1'b0;
        err_resp <= RespOkay;
        unreported <= '0;
        head_delta <= '0;
        timer <= '0;
      end
    end
  end

  // The sequence field is replaced, and addresses are aligned by truncation
  logic unused_bits;
  assign unused_bits = ^{in_rec[RecW-1-:32], base[RecShift-1:0], head_addr[2:0]};

  // Assertions
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready);
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_grant |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  ) && $stable(
      req_kind
  ));
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req_beats >= BeatsW'(1)) && (req_beats <= BeatsW'(16)));
  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && (req_kind == KindData) |->
    (13'(req_addr[11:0]) + 13'(req_beats) * 13'd8) <= 13'd4096);
  a_queued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queued) * RecBeats <= FifoDepth);
  a_head_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && (req_kind == KindHead) |-> (out_data == '0));

endmodule
