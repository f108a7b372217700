// One code-phase lane of the matched filter. Each slot word reads the sum of
// its slot, adds the wiped sample signed by the lane's replica tap and writes
// it back, so only that slot's flops change. At a round edge the old sum is
// offered on the dump output while the new round starts from zero.
module kg_acq_lane
  import kg_acq_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  bcast_t                 bcast,
    input  logic                   rep_bit,
    output logic                   dump_valid,
    output logic signed [AccW-1:0] dump_i,
    output logic signed [AccW-1:0] dump_q
);

  logic signed [AccW-1:0] slot_i[NumSlots];
  logic signed [AccW-1:0] slot_q[NumSlots];
  logic signed [AccW-1:0] head_i;
  logic signed [AccW-1:0] head_q;
  logic active;
  logic hit;
  logic restart;
  logic add;
  logic signed [AccW-1:0] base_i;
  logic signed [AccW-1:0] base_q;
  logic signed [AccW-1:0] term_i;
  logic signed [AccW-1:0] term_q;
  logic unused_fields;

  assign unused_fields = ^{bcast.shift, bcast.rep_bit, bcast.first_round};

  // Round edge decode
  assign hit = bcast.valid && (bcast.edge_lane == 8'(Index)) && (bcast.edge_kind != EdgeNone);
  assign restart = hit;
  assign add = hit ? (bcast.edge_kind != EdgeStop) : active;

  assign head_i = slot_i[bcast.slot];
  assign head_q = slot_q[bcast.slot];

  // Signed replica: a set bit is -1
  always_comb begin
    base_i = restart ? '0 : head_i;
    base_q = restart ? '0 : head_q;
    term_i = '0;
    term_q = '0;
    if (add) begin
      term_i = rep_bit ? -AccW'(bcast.i) : AccW'(bcast.i);
      term_q = rep_bit ? -AccW'(bcast.q) : AccW'(bcast.q);
    end
  end

  // Slot sums
  always_ff @(posedge clk) begin
    if (bcast.valid) begin
      slot_i[bcast.slot] <= base_i + term_i;
      slot_q[bcast.slot] <= base_q + term_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (hit && (bcast.slot == SlotW'(NumSlots - 1))) begin
      active <= (bcast.edge_kind != EdgeStop);
    end
  end

  // Dump of the finished round
  assign dump_valid = hit && (bcast.edge_kind inside {EdgeRestart, EdgeStop});
  assign dump_i = dump_valid ? head_i : '0;
  assign dump_q = dump_valid ? head_q : '0;

  // Assertions
  a_edge_only_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit && bcast.edge_kind inside {EdgeRestart, EdgeStop} |-> active);
  a_start_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit && bcast.edge_kind == EdgeStart && bcast.slot == '0 |-> !active);

endmodule
