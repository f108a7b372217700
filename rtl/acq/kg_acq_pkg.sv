// Types and constants shared by the acquisition submodules
package kg_acq_pkg;

  localparam int unsigned NumSlots = 16;
  localparam int unsigned SlotW = 4;
  localparam int unsigned ProductW = 12;
  localparam int unsigned WipeShift = 4;
  localparam int unsigned WipeW = 6;
  localparam int unsigned AccW = 20;
  localparam int unsigned CellW = 24;
  localparam int unsigned PowerW = 2 * AccW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned HalfChipW = 14;
  localparam int unsigned QuarterW = 14;
  localparam int unsigned HalfChips = 8184;
  localparam int unsigned QuarterChips = 16368;
  localparam int unsigned SamplesPerMs = 4092;
  localparam int unsigned DwellSampleW = 15;
  localparam int unsigned DelayLen = 512;
  localparam int unsigned WindowLen = 12;
  localparam int unsigned CodeWordW = 7;
  localparam int unsigned CodePeriodTicks = 96000;
  localparam int unsigned TickModW = 17;

  // Tick rate over decimated sample rate is 24023 / 2^12
  localparam int unsigned RateScaleShift = 12;

  // Replica quarter chips per decimated sample per unit of carrier rate, 15974 / 2^20
  localparam int unsigned CodeDopplerShift = 20;

  // E1 code rate in 2^-32 chip per tick that the decimator runs at out of reset
  localparam logic [31:0] NominalCodeRate = 32'd183_072_981;

  // Quarter chips per tick at the nominal rate, 178782 / 2^20
  localparam int unsigned QuarterPerTick = 178782;
  localparam int unsigned QuarterPerTickShift = 20;

  // Boundary of a lane's coherent round, carried with each sample
  typedef enum logic [1:0] {
    EdgeNone    = 2'd0,
    EdgeStart   = 2'd1,
    EdgeRestart = 2'd2,
    EdgeStop    = 2'd3
  } edge_e;

  // One fan-out word: a delay-line shift or one slot's wiped sample
  typedef struct packed {
    logic shift;
    logic rep_bit;
    logic valid;
    logic [SlotW-1:0] slot;
    logic signed [WipeW-1:0] i;
    logic signed [WipeW-1:0] q;
    logic [7:0] edge_lane;
    edge_e edge_kind;
    logic first_round;
  } bcast_t;

  // One coherent cell leaving the lane array
  typedef struct packed {
    logic [7:0] lane;
    logic [SlotW-1:0] slot;
    logic first_round;
    logic last_round;
    logic signed [AccW-1:0] i;
    logic signed [AccW-1:0] q;
  } cell_sum_t;

  // Scaled power on its way into the noncoherent RAM
  typedef struct packed {
    logic [7:0] lane;
    logic [SlotW-1:0] slot;
    logic first_round;
    logic last_round;
    logic [CellW-1:0] power;
  } cell_power_t;

  // Dwell set-up from the job sequencer
  typedef struct packed {
    logic [kg_pkg::CodeSlotW-1:0] code_slot;
    logic signed [31:0] centre_rate;  // slot 8, 2^-32 cycle per tick
    logic signed [31:0] slot_step;  // between slots, 2^-32 cycle per tick
    logic signed [31:0] code_offset;  // slot 8 less the decimator's centre
    logic [1:0] dwell_ms_m1;
    logic [3:0] rounds_m1;
    logic [ShiftW-1:0] power_shift;
    logic align;  // start rounds on the code epoch of the cells
  } dwell_cfg_t;

  // Doppler step 2/(3 T) in 2^-32 cycle per tick, indexed by T in ms minus one
  function automatic logic [31:0] dopp_step(input logic [1:0] dwell_ms_m1);
    unique case (dwell_ms_m1)
      2'd0: dopp_step = 32'd119305;
      2'd1: dopp_step = 32'd59652;
      2'd2: dopp_step = 32'd39768;
      default: dopp_step = 32'd29826;
    endcase
  endfunction

  // Remainder of x below three moduli: both subtractions run side by side
  function automatic logic [16:0] mod_reduce(input logic [16:0] x, input logic [16:0] modulus);
    logic [17:0] less_one;
    logic [17:0] less_two;
    less_one = {1'b0, x} - {1'b0, modulus};
    less_two = {1'b0, x} - {modulus, 1'b0};
    if (!less_two[17]) begin
      mod_reduce = less_two[16:0];
    end else if (!less_one[17]) begin
      mod_reduce = less_one[16:0];
    end else begin
      mod_reduce = x;
    end
  endfunction

  // Zig-zag position of a code offset in the aided window (0, -1, +1, ... -6)
  function automatic logic [3:0] zigzag_pos(input logic signed [4:0] offset);
    if (offset > 0) begin
      zigzag_pos = 4'(offset) << 1;
    end else begin
      zigzag_pos = 4'((-offset) << 1) - 4'(offset != 0);
    end
  endfunction

  function automatic logic signed [4:0] zigzag_offset(input logic [3:0] pos);
    if (pos[0]) begin
      zigzag_offset = -5'(pos[3:1]) - 5'sd1;
    end else begin
      zigzag_offset = 5'(pos[3:1]);
    end
  endfunction

endpackage
