// Tap-set registers of the slots of one engine. A tap-set command waits in
// its slot's register, apart from the NCO pending registers, and is decided
// in the slot's c1: it applies at the first sample at or after its apply tick
// whose previous sample ended an epoch. A load or stop decided for the same
// slot wins, clears the register and returns the slot to the standard set.
module kg_nco_tapset
  import kg_pkg::*;
#(
    parameter  int unsigned Slots = SlotsPerEngine,
    localparam int unsigned SlotW = 2
) (
    input logic clk,
    input logic rst_n,

    // Landing of a checked tap-set command
    input logic                    land,
    input logic        [SlotW-1:0] land_slot,
    input logic        [TickW-1:0] land_tick,
    input logic        [ GenW-1:0] land_gen,
    input kg_tap_set_e             land_set,

    // c1 of a slot
    input logic             decide,
    input logic [SlotW-1:0] decide_slot,
    input logic [TickW-1:0] decide_tick,
    input logic [Slots-1:0] epoch_end,
    input logic             load,
    input logic             stop,
    input logic [ GenW-1:0] gen        [Slots],

    output kg_tap_set_e             tap_set[Slots],
    output logic        [Slots-1:0] copy,
    output logic                    due,
    output logic                    late
);

  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    logic [TickW-1:0] tick;
    logic [GenW-1:0] gen;
    kg_tap_set_e set;
  } tapset_cmd_t;

  logic [Slots-1:0] armed;
  logic [Slots-1:0] fresh;
  logic [Slots-1:0] reached_q;
  tapset_cmd_t pending[Slots];

  logic reached;

  always_comb begin
    reached = reached_q[decide_slot] || kg_tick_reached(decide_tick, pending[decide_slot].tick);
    due = decide && armed[decide_slot] && epoch_end[decide_slot] && reached && !load && !stop;
    late = decide && armed[decide_slot] && fresh[decide_slot] && reached
        && (decide_tick != pending[decide_slot].tick);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= '0;
      fresh <= '0;
      reached_q <= '0;
      copy <= '0;
      tap_set <= '{default: TapSetStandard};
    end else begin
      copy <= '0;
      for (int s = 0; s < Slots; s++) begin
        if (decide && (decide_slot == slot_t'(s))) begin
          fresh[s] <= 1'b0;
          // Once reached, the tick stays reached while the command waits for a boundary
          reached_q[s] <= armed[s] && reached;
          if (load || stop) begin
            armed[s]   <= 1'b0;
            tap_set[s] <= TapSetStandard;
            copy[s]    <= load;
          end else if (due) begin
            armed[s]   <= 1'b0;
            tap_set[s] <= pending[s].set;
            copy[s]    <= 1'b1;
          end
        end
        if (land && (land_slot == slot_t'(s))) begin
          armed[s] <= 1'b1;
          fresh[s] <= 1'b1;
          reached_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (land && (land_slot == slot_t'(s))) begin
        pending[s] <= '{tick: land_tick, gen: land_gen, set: land_set};
      end
    end
  end

  // Assertions
  a_land_not_decide :
  assert property (@(posedge clk) disable iff (!rst_n) land && decide |-> land_slot != decide_slot);
  a_tapset_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) decide && (load || stop) |=> !armed[$past(
      decide_slot
  )]);
  a_tapset_standard :
  assert property (@(posedge clk) disable iff (!rst_n) decide && (load || stop) |=> tap_set[$past(
      decide_slot
  )] == TapSetStandard);
  for (genvar s = 0; s < Slots; s++) begin : g_check
    a_tapset_gen :
    assert property (@(posedge clk) disable iff (!rst_n)
      armed[s] && !(land && land_slot == slot_t'(s)) |-> pending[s].gen == gen[s]);
  end

endmodule
