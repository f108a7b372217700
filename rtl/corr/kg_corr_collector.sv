// Dump collector. A round-robin pick over the full holding registers frees
// one register per cycle, the next cycle reads it out through a one-hot
// AND-OR tree, and a small FIFO absorbs the backpressure of the dump port.
// Every dump that enters the FIFO also goes to the prompt port, which has no
// backpressure.
module kg_corr_collector
  import kg_pkg::*;
#(
    parameter int unsigned NumChan = 64,
    parameter int unsigned NumEngines = NumChan / SlotsPerEngine,
    localparam int unsigned ChanIndexW = $clog2(NumChan)
) (
    input logic clk,
    input logic rst_n,

    input kg_dump_t hold[NumChan],
    input logic [NumChan-1:0] hold_full,
    input logic [NumChan-1:0] hold_write,
    input logic [NumEngines-1:0] hold_overrun,
    output logic [NumChan-1:0] hold_drain,

    output kg_dump_t dump,
    output logic dump_valid,
    input logic dump_ready,
    output kg_prompt_t prompt,
    output logic prompt_valid
);

  localparam int unsigned FifoDepth = 6;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 2);
  localparam int unsigned ReadW = $bits(kg_dump_t);
  localparam int unsigned SliceW = 64;
  localparam int unsigned NumSlices = (ReadW + SliceW - 1) / SliceW;
  localparam int unsigned QueueSliceW = 32;
  localparam int unsigned NumQueueSlices = (ReadW + QueueSliceW - 1) / QueueSliceW;

  // ---------------------------------------------------------------------------
  // Round-robin pick
  // ---------------------------------------------------------------------------

  logic [ChanIndexW-1:0] next_chan;
  logic [NumChan-1:0] upper_mask;
  logic [NumChan-1:0] candidates;
  logic [NumChan-1:0] pick_onehot;
  logic [ChanIndexW-1:0] pick_chan;
  logic pick;
  logic [FifoCountW-1:0] fifo_count;
  logic pick_valid_q;
  logic read_valid_q;
  logic [ReadW-1:0] read_bits;
  kg_dump_t read_q;
  logic credit;

  assign credit = (32'(fifo_count) + 32'(pick_valid_q) + 32'(read_valid_q)) < FifoDepth;

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      upper_mask[c] = (c >= 32'(next_chan));
    end
    candidates  = ((hold_full & upper_mask) != '0) ? (hold_full & upper_mask) : hold_full;
    pick_onehot = candidates & (~candidates + 1'b1);
    pick_chan   = '0;
    for (int c = 0; c < NumChan; c++) begin
      if (pick_onehot[c]) begin
        pick_chan = pick_chan | ChanIndexW'(c);
      end
    end
    pick = credit && (hold_full != '0);
    hold_drain = pick ? pick_onehot : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_chan <= '0;
      pick_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= pick;
      read_valid_q <= pick_valid_q;
      if (pick) begin
        next_chan <= (32'(pick_chan) == NumChan - 1) ? '0 : pick_chan + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read-out, one cycle after the pick
  // ---------------------------------------------------------------------------

  // Every 64-bit slice of the dump has its own copy of the one-hot select,
  // kept apart through synthesis, so that no select flop drives more than
  // SliceW loads. The select is all zero in a cycle without a pick, so the
  // read-out register loads every cycle and is used only when read_valid_q.
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    localparam int unsigned Low = slice * SliceW;
    localparam int unsigned Width = (ReadW - Low < SliceW) ? (ReadW - Low) : SliceW;

    logic [NumChan-1:0] select_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        select_q <= '0;
      end else begin
        select_q <= hold_drain;
      end
    end

    always_comb begin
      read_bits[Low+:Width] = '0;
      for (int c = 0; c < NumChan; c++) begin
        read_bits[Low+:Width] = read_bits[Low+:Width] | (hold[c][Low+:Width] & {Width{select_q[c]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    read_q <= kg_dump_t'(read_bits);
  end

  // Prompt port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_valid <= 1'b0;
    end else begin
      prompt_valid <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      prompt.chan <= read_q.chan;
      prompt.gen <= read_q.gen;
      prompt.tick <= read_q.tick;
      prompt.sec_chip <= read_q.sec_chip;
      prompt.pilot <= read_q.taps[TapP];
      prompt.data <= read_q.taps[TapDp];
    end
  end

  // Dump port
  // The FIFO is built from one narrow FIFO per 32-bit slice of the dump. Their
  // pointers and output stages step together, and each of them loads only its
  // own slice, so no pointer or enable drives the whole dump.
  logic fifo_in_ready;
  logic [NumQueueSlices-1:0] slice_in_ready;
  logic [NumQueueSlices-1:0] slice_out_valid;
  logic [FifoCountW-1:0] slice_count[NumQueueSlices];
  logic [ReadW-1:0] dump_bits;

  for (genvar slice = 0; slice < NumQueueSlices; slice++) begin : g_queue
    localparam int unsigned Low = slice * QueueSliceW;
    localparam int unsigned Width = (ReadW - Low < QueueSliceW) ? (ReadW - Low) : QueueSliceW;

    kg_fifo #(
        .Depth(FifoDepth),
        .Width(Width)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_data  (read_q[Low+:Width]),
        .in_valid (read_valid_q),
        .in_ready (slice_in_ready[slice]),
        .out_data (dump_bits[Low+:Width]),
        .out_valid(slice_out_valid[slice]),
        .out_ready(dump_ready),
        .count    (slice_count[slice])
    );
  end

  assign dump = kg_dump_t'(dump_bits);
  assign dump_valid = slice_out_valid[0];
  assign fifo_in_ready = slice_in_ready[0];
  assign fifo_count = slice_count[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Bookkeeping for the conservation check: every dump written is delivered,
  // overwritten or still on its way, so none is lost or duplicated.
  logic [31:0] written_total;
  logic [31:0] overrun_total;
  logic [31:0] delivered_total;
  logic [31:0] written_now;
  logic [31:0] overrun_now;
  logic [31:0] in_flight;

  always_comb begin
    written_now = written_total + 32'($countones(hold_write));
    overrun_now = overrun_total + 32'($countones(hold_overrun));
    in_flight = 32'($countones(hold_full)) + 32'(pick_valid_q) + 32'(read_valid_q) +
        32'(fifo_count);
  end

  // The checks are registered because Verilator evaluates assertions with
  // combinational nets as they are after the clock edge.
  logic balance_error;
  logic room_error;
  logic pick_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_total <= '0;
      overrun_total <= '0;
      delivered_total <= '0;
      balance_error <= 1'b0;
      room_error <= 1'b0;
      pick_error <= 1'b0;
    end else begin
      written_total <= written_now;
      overrun_total <= overrun_now;
      delivered_total <= delivered_total + 32'(dump_valid && dump_ready);
      balance_error <= (written_now - overrun_now) != (delivered_total + in_flight);
      room_error <= read_valid_q && !fifo_in_ready;
      pick_error <= pick && ((hold_drain == '0) || ((hold_drain & (hold_drain - 1'b1)) != '0)
          || ((hold_drain & hold_full) != hold_drain));
    end
  end

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) !balance_error);
  a_queue_slices_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    (slice_out_valid == '0 || slice_out_valid == '1)
    && (slice_in_ready == '0 || slice_in_ready == '1));
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !room_error);
  a_pick_full :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_error);
  a_dump_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dump_valid && !dump_ready |=> dump_valid && $stable(
      dump
  ));

endmodule
