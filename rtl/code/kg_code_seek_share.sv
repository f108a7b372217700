// One LFSR seek shared by the slots of an engine. A request waits in its
// slot's pending flag and the seek serves pending slots in round-robin order,
// one whole seek (1,279 cycles) at a time. A new request from the slot being
// served abandons its seek and queues it again. Each slot keeps the target and
// wrap states of its last finished seek.
module kg_code_seek_share
  import kg_pkg::*;
#(
    parameter int unsigned NumSlots = SlotsPerEngine,
    localparam int unsigned SlotW = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic         [NumSlots-1:0] start,
    input logic         [   ChipW-1:0] target_chip[NumSlots],
    input logic         [   LfsrW-1:0] taps_a     [NumSlots],
    input logic         [   LfsrW-1:0] taps_b     [NumSlots],
    input kg_code_cfg_t                code       [NumSlots],

    output kg_seek_rsp_t rsp[NumSlots]
);

  logic [NumSlots-1:0] pending;
  logic [NumSlots-1:0] done;
  logic [LfsrW-1:0] target_state[NumSlots][4];
  logic [LfsrW-1:0] wrap_state[NumSlots][4];
  logic [ChipW-1:0] chip_q[NumSlots];
  logic busy;
  logic [SlotW-1:0] active;
  logic [SlotW-1:0] rr_next;

  logic pick_valid;
  logic [SlotW-1:0] pick;
  logic issue;

  logic seek_done;
  logic seek_done_q;
  logic finish;
  logic [LfsrW-1:0] seeds[4];
  logic [LfsrW-1:0] seek_target[4];
  logic [LfsrW-1:0] seek_wrap[4];
  logic [LfsrW-1:0] seek_taps_a;
  logic [LfsrW-1:0] seek_taps_b;

  // Round-robin pick from rr_next. A slot that asks again in this cycle waits
  // a cycle, so its seek starts from the new chip.
  always_comb begin
    pick_valid = 1'b0;
    pick = rr_next;
    for (int offset = NumSlots - 1; offset >= 0; offset--) begin
      logic [SlotW-1:0] slot;
      slot = SlotW'((int'(rr_next) + offset) % NumSlots);
      if (pending[slot] && !start[slot]) begin
        pick_valid = 1'b1;
        pick = slot;
      end
    end
  end

  assign issue  = !busy && pick_valid;
  assign finish = busy && seek_done && !seek_done_q;

  // Seeds at the start, taps held for the whole seek. The taps are registered
  // at the issue because the eight chained steps take most of the cycle.
  always_ff @(posedge clk) begin
    if (issue) begin
      seek_taps_a <= taps_a[pick];
      seek_taps_b <= taps_b[pick];
    end
  end

  always_comb begin
    seeds[0] = code[pick].seed_pilot_a;
    seeds[1] = code[pick].seed_pilot_b;
    seeds[2] = code[pick].seed_data_a;
    seeds[3] = code[pick].seed_data_b;
  end

  kg_code_seek u_seek (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (issue),
      .target_chip (chip_q[pick]),
      .taps_a      (seek_taps_a),
      .taps_b      (seek_taps_b),
      .seeds       (seeds),
      .done        (seek_done),
      .target_state(seek_target),
      .wrap_state  (seek_wrap)
  );

  // Queue and service
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      done <= '0;
      busy <= 1'b0;
      active <= '0;
      rr_next <= '0;
      seek_done_q <= 1'b0;
    end else begin
      seek_done_q <= seek_done;

      if (finish) begin
        busy <= 1'b0;
        done[active] <= 1'b1;
      end

      if (issue) begin
        busy <= 1'b1;
        active <= pick;
        rr_next <= (32'(pick) == NumSlots - 1) ? '0 : pick + SlotW'(1);
        pending[pick] <= 1'b0;
      end

      // A new request wins over a finish or issue in the same cycle
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (start[slot]) begin
          pending[slot] <= 1'b1;
          done[slot] <= 1'b0;
          if (busy && active == SlotW'(slot)) begin
            busy <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (start[slot]) begin
        chip_q[slot] <= target_chip[slot];
      end
    end

    if (finish) begin
      target_state[active] <= seek_target;
      wrap_state[active]   <= seek_wrap;
    end
  end

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      rsp[slot].done = done[slot];
      for (int lfsr = 0; lfsr < 4; lfsr++) begin
        rsp[slot].target[lfsr] = target_state[slot][lfsr];
        rsp[slot].wrap[lfsr]   = wrap_state[slot][lfsr];
      end
    end
  end

  // Assertions
  a_issue_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> pending[pick] && !start[pick]);

  a_served_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !pending[active] || start[active]);

  a_done_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(done & pending)));

endmodule
