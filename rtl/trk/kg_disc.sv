// Discriminators of the tracking pipeline. Every window runs a fixed 85-cycle
// schedule, and a new one can start every 38 cycles, through one pipelined
// CORDIC (the prompt angle and magnitude, the six side-tap magnitudes, the
// FLL angle and the code-error division) and one pipelined multiplier (prompt
// and noise powers, the FLL dot and cross products, the CORDIC gain
// correction). Each CORDIC input is first shifted so its larger component has
// its top bit at a fixed position, and magnitudes are shifted back afterwards.
// The window's tap set and the channel's DLL mode choose the code error.
module kg_disc
  import kg_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped
) (
    input logic clk,
    input logic rst_n,
    input kg_disc_cfg_t disc_cfg[Cfg.num_engines * SlotsPerEngine],

    input  kg_coh_txn_t coh_txn,
    input  logic        coh_txn_valid,
    output logic        coh_txn_ready,

    output kg_disc_txn_t txn,
    output logic         txn_valid,
    input  logic         txn_ready
);

  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned FrameLen = 38;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned CordicW = 37;
  localparam int unsigned AngleW = 22;
  localparam int unsigned NormW = 52;
  localparam int signed NormTop = 33;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned MagShiftBase = 28;
  localparam int signed MagFracBits = 16;
  localparam logic signed [AngleW-1:0] HalfCycle = AngleW'(1 << 19);

  // Round(2^32 / K) for the gain K of 16 micro-rotations
  localparam logic signed [32:0] InvGain = 33'sd2608131497;

  // Input-stage cycle of each operation, whose result comes ResultDelay later
  localparam int unsigned CordicLatency = 32;
  localparam int unsigned CycP = 0;
  localparam int unsigned CycVe = 1;
  localparam int unsigned CycE = 2;
  localparam int unsigned CycL = 3;
  localparam int unsigned CycVl = 4;
  localparam int unsigned CycNe = 5;
  localparam int unsigned CycNl = 6;
  localparam int unsigned CycLastTap = CycNl;
  localparam int unsigned MulDelay = 6;
  localparam int unsigned CycMulDot = 9;
  localparam int unsigned CycMulCross = 11;
  localparam int unsigned CycMulPower = 14;
  localparam int unsigned CycFll = CycMulCross + MulDelay + 3;
  localparam int unsigned CycMeta = 28;
  localparam int unsigned ResultDelay = 4 + CordicLatency;
  localparam int unsigned CycSums = CycLastTap + ResultDelay + 1;
  localparam int unsigned CycDiv = CycSums + 2;
  localparam int unsigned CycFields = CycFll + ResultDelay + 1;
  localparam int unsigned CycQuot = CycDiv + ResultDelay;
  localparam int unsigned CycOut = CycQuot + 3;
  localparam int unsigned SchedLen = CycOut + 1;

  typedef enum logic [3:0] {
    OpP   = 4'd0,
    OpVe  = 4'd1,
    OpE   = 4'd2,
    OpL   = 4'd3,
    OpVl  = 4'd4,
    OpNe  = 4'd5,
    OpNl  = 4'd6,
    OpFll = 4'd7,
    OpDiv = 4'd8
  } op_e;

  localparam int unsigned NumMagOps = 7;

  // Tap magnitudes, in the order of their operations
  typedef enum logic [2:0] {
    MagP  = 3'd0,
    MagVe = 3'd1,
    MagE  = 3'd2,
    MagL  = 3'd3,
    MagVl = 3'd4,
    MagNe = 3'd5,
    MagNl = 3'd6
  } mag_e;

  // Code error of the window
  typedef enum logic [1:0] {
    CodeVemle  = 2'd0,
    CodeEmle   = 2'd1,
    CodeNarrow = 2'd2,
    CodeDouble = 2'd3
  } code_mode_e;

  localparam int unsigned DllGainW = 16;
  localparam int unsigned ScaledW = AngleW + DllGainW + 1;
  localparam int signed CodeMax = 32767;
  localparam int signed CodeMin = -32768;

  // ---------------------------------------------------------------------------
  // Frame schedule and credits
  // ---------------------------------------------------------------------------

  logic run;
  logic [SchedLen-1:0] sched;
  logic accept;
  logic frame_busy;
  logic div_clash;
  logic [1:0] inflight;
  logic [1:0] out_count;
  logic fields_write;
  logic out_write;
  logic out_pop;

  // The division enters the input stage 45 cycles after the start, so a
  // window that starts 39 to 45 cycles after the previous one would put one
  // of its tap operations in the same cycle. Such a window waits until the
  // gap is 46.
  assign frame_busy = |sched[FrameLen-2:0];
  assign div_clash = |sched[CycDiv-1:CycDiv-1-CycLastTap];
  assign coh_txn_ready = run && !frame_busy && !div_clash
      && (3'(inflight) + 3'(out_count) < 3'(OutDepth));
  assign accept = coh_txn_valid && coh_txn_ready;
  assign fields_write = sched[CycFields];
  assign out_write = sched[CycOut];
  assign out_pop = txn_valid && txn_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
      sched <= '0;
      inflight <= '0;
    end else begin
      run <= 1'b1;
      sched <= {sched[SchedLen-2:0], accept};
      inflight <= inflight + 2'(accept) - 2'(out_write);
    end
  end

  kg_coh_txn_t  in_q;
  kg_disc_cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      in_q  <= coh_txn;
      cfg_q <= disc_cfg[coh_txn.chan];
    end
  end

  // Mode reserved (3) reads as standard
  code_mode_e in_mode;
  always_comb begin
    if (in_q.tap_set == TapSetMultipath && cfg_q.dll_mode == DllNarrow) begin
      in_mode = CodeNarrow;
    end else if (in_q.tap_set == TapSetMultipath && cfg_q.dll_mode == DllDoubleDelta) begin
      in_mode = CodeDouble;
    end else begin
      in_mode = (in_q.band == BandE1) ? CodeVemle : CodeEmle;
    end
  end

  // Four-quadrant ATAN2 only once the window was wiped with the code in phase
  logic four_quadrant;
  assign four_quadrant = in_q.sync.found && !in_q.sync.complement && (in_q.sync.rotation == '0);

  // ---------------------------------------------------------------------------
  // Multiplier schedule
  // ---------------------------------------------------------------------------

  logic signed [CordicW-1:0] cordic_x;
  logic signed [CordicW-1:0] cordic_y;
  logic signed [AngleW-1:0] cordic_z;

  logic signed [32:0] mul_a;
  logic signed [32:0] mul_b;
  logic signed [63:0] product;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (1'b1)
      sched[CycMulPower]: begin
        mul_a = 33'(in_q.taps[CohP].i);
        mul_b = 33'(in_q.taps[CohP].i);
      end
      sched[CycMulPower+1]: begin
        mul_a = 33'(in_q.taps[CohP].q);
        mul_b = 33'(in_q.taps[CohP].q);
      end
      sched[CycMulPower+2]: begin
        mul_a = 33'(in_q.taps[CohN].i);
        mul_b = 33'(in_q.taps[CohN].i);
      end
      sched[CycMulPower+3]: begin
        mul_a = 33'(in_q.taps[CohN].q);
        mul_b = 33'(in_q.taps[CohN].q);
      end
      sched[CycMulDot]: begin
        mul_a = 33'(in_q.half_first.i);
        mul_b = 33'(in_q.half_second.i);
      end
      sched[CycMulDot+1]: begin
        mul_a = 33'(in_q.half_first.q);
        mul_b = 33'(in_q.half_second.q);
      end
      sched[CycMulCross]: begin
        mul_a = 33'(in_q.half_first.i);
        mul_b = 33'(in_q.half_second.q);
      end
      sched[CycMulCross+2]: begin
        mul_a = 33'(in_q.half_first.q);
        mul_b = 33'(in_q.half_second.i);
      end
      sched[CycP+ResultDelay], sched[CycVe+ResultDelay], sched[CycE+ResultDelay],
          sched[CycL+ResultDelay], sched[CycVl+ResultDelay], sched[CycNe+ResultDelay],
          sched[CycNl+ResultDelay]: begin
        mul_a = {1'b0, 32'(cordic_x >>> 4)};
        mul_b = InvGain;
      end
      default: ;
    endcase
  end

  kg_disc_mul u_mul (
      .clk    (clk),
      .a      (mul_a),
      .b      (mul_b),
      .product(product)
  );

  // Powers and FLL products
  logic signed [63:0] product_even_q;
  logic [63:0] power_p_q;
  logic [63:0] power_n_q;
  logic [63:0] power_p_out_q;
  logic [63:0] power_n_out_q;
  logic signed [NormW-1:0] dot_q;
  logic signed [NormW-1:0] cross_q;

  always_ff @(posedge clk) begin
    if (sched[CycMulDot+MulDelay] || sched[CycMulCross+MulDelay] || sched[CycMulPower+MulDelay]
        || sched[CycMulPower+2+MulDelay]) begin
      product_even_q <= product;
    end
    if (sched[CycMulPower+1+MulDelay]) power_p_q <= product_even_q + product;
    if (sched[CycMulPower+3+MulDelay]) power_n_q <= product_even_q + product;
    if (sched[CycSums]) begin
      power_p_out_q <= power_p_q;
      power_n_out_q <= power_n_q;
    end
    if (sched[CycMulDot+1+MulDelay]) dot_q <= NormW'(product_even_q + product);
    if (sched[CycMulCross+2+MulDelay]) cross_q <= NormW'(product_even_q - product);
  end

  // ---------------------------------------------------------------------------
  // CORDIC input stage: select, half-turn, normalize
  // ---------------------------------------------------------------------------

  op_e select_op;
  logic select_valid;
  logic signed [NormW-1:0] select_x;
  logic signed [NormW-1:0] select_y;
  logic select_linear;
  logic select_quad;

  logic signed [NormW-1:0] early_q;
  logic signed [NormW-1:0] late_q;
  logic signed [NormW-1:0] num_q;
  logic signed [NormW-1:0] den_q;

  always_comb begin
    select_valid = 1'b1;
    select_op = OpP;
    select_x = '0;
    select_y = '0;
    select_linear = 1'b0;
    select_quad = 1'b0;
    case (1'b1)
      sched[CycP]: begin
        select_x = NormW'(in_q.taps[CohP].i);
        select_y = NormW'(in_q.taps[CohP].q);
        select_quad = four_quadrant;
      end
      sched[CycVe]: begin
        select_op = OpVe;
        select_x  = NormW'(in_q.taps[CohVe].i);
        select_y  = NormW'(in_q.taps[CohVe].q);
      end
      sched[CycE]: begin
        select_op = OpE;
        select_x  = NormW'(in_q.taps[CohE].i);
        select_y  = NormW'(in_q.taps[CohE].q);
      end
      sched[CycL]: begin
        select_op = OpL;
        select_x  = NormW'(in_q.taps[CohL].i);
        select_y  = NormW'(in_q.taps[CohL].q);
      end
      sched[CycVl]: begin
        select_op = OpVl;
        select_x  = NormW'(in_q.taps[CohVl].i);
        select_y  = NormW'(in_q.taps[CohVl].q);
      end
      sched[CycNe]: begin
        select_op = OpNe;
        select_x  = NormW'(in_q.taps[CohNe].i);
        select_y  = NormW'(in_q.taps[CohNe].q);
      end
      sched[CycNl]: begin
        select_op = OpNl;
        select_x  = NormW'(in_q.taps[CohNl].i);
        select_y  = NormW'(in_q.taps[CohNl].q);
      end
      sched[CycFll]: begin
        select_op = OpFll;
        select_x = dot_q;
        select_y = cross_q;
        select_quad = 1'b1;
      end
      sched[CycDiv]: begin
        select_op = OpDiv;
        select_x = den_q;
        select_y = num_q;
        select_linear = 1'b1;
      end
      default: select_valid = 1'b0;
    endcase
  end

  // Selected operands, registered before the half-turn
  logic sel_valid;
  op_e sel_op;
  logic sel_linear;
  logic sel_quad;
  logic signed [NormW-1:0] sel_x;
  logic signed [NormW-1:0] sel_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= select_valid;
    end
  end

  always_ff @(posedge clk) begin
    sel_op <= select_op;
    sel_linear <= select_linear;
    sel_quad <= select_quad;
    sel_x <= select_x;
    sel_y <= select_y;
  end

  // Half-turn so that x is never negative
  logic prep0_valid;
  op_e prep0_op;
  logic prep0_linear;
  logic signed [NormW-1:0] prep0_x;
  logic signed [NormW-1:0] prep0_y;
  logic signed [AngleW-1:0] prep0_z;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep0_valid <= 1'b0;
    end else begin
      prep0_valid <= sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic negate;
    negate = !sel_linear && sel_x[NormW-1];
    prep0_op <= sel_op;
    prep0_linear <= sel_linear;
    prep0_x <= negate ? -sel_x : sel_x;
    prep0_y <= negate ? -sel_y : sel_y;
    if (negate && sel_quad) begin
      prep0_z <= sel_y[NormW-1] ? -HalfCycle : HalfCycle;
    end else begin
      prep0_z <= '0;
    end
  end

  // Leading bit of the larger component
  logic prep1_valid;
  op_e prep1_op;
  logic prep1_linear;
  logic signed [NormW-1:0] prep1_x;
  logic signed [NormW-1:0] prep1_y;
  logic signed [AngleW-1:0] prep1_z;
  logic signed [ShiftW-1:0] prep1_shift;
  logic prep1_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep1_valid <= 1'b0;
    end else begin
      prep1_valid <= prep0_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [NormW-1:0] bits;
    logic signed [ShiftW-1:0] shift;
    bits  = prep0_x | (prep0_y ^ {NormW{prep0_y[NormW-1]}}) | NormW'(prep0_y[NormW-1]);
    shift = '0;
    for (int unsigned b = 0; b < NormW - 1; b++) begin
      if (bits[b]) begin
        shift = ShiftW'(NormTop - int'(b));
      end
    end
    prep1_op <= prep0_op;
    prep1_linear <= prep0_linear;
    prep1_x <= prep0_x;
    prep1_y <= prep0_y;
    prep1_z <= prep0_z;
    prep1_shift <= shift;
    prep1_zero <= (bits == '0);
  end

  // Shift
  logic prep2_valid;
  logic prep2_linear;
  logic signed [CordicW-1:0] prep2_x;
  logic signed [CordicW-1:0] prep2_y;
  logic signed [AngleW-1:0] prep2_z;
  logic signed [ShiftW-1:0] prep2_shift;
  logic prep2_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep2_valid <= 1'b0;
    end else begin
      prep2_valid <= prep1_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic [ShiftW-1:0] right;
    right = ShiftW'(-prep1_shift);
    if (prep1_shift[ShiftW-1]) begin
      prep2_x <= CordicW'(prep1_x >>> right);
      prep2_y <= CordicW'(prep1_y >>> right);
    end else begin
      prep2_x <= CordicW'(prep1_x <<< prep1_shift);
      prep2_y <= CordicW'(prep1_y <<< prep1_shift);
    end
    prep2_linear <= prep1_linear;
    prep2_z <= prep1_z;
    prep2_shift <= prep1_shift;
    prep2_zero <= prep1_zero;
  end

  // The shift and the zero flag travel beside the CORDIC, because the next
  // window starts before this one's results come out
  logic signed [ShiftW-1:0] shift_pipe[CordicLatency];
  logic [CordicLatency-1:0] zero_pipe;

  always_ff @(posedge clk) begin
    shift_pipe[0] <= prep2_shift;
    for (int unsigned stage = 1; stage < CordicLatency; stage++) begin
      shift_pipe[stage] <= shift_pipe[stage-1];
    end
    zero_pipe <= {zero_pipe[CordicLatency-2:0], prep2_zero};
  end

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------

  logic cordic_zero;
  logic signed [ShiftW-1:0] cordic_shift;
  logic cordic_done;

  kg_cordic #(
      .Width  (CordicW),
      .AngleW (AngleW),
      .Latency(CordicLatency)
  ) u_cordic (
      .clk   (clk),
      .rst_n (rst_n),
      .start (prep2_valid),
      .linear(prep2_linear),
      .x_in  (prep2_x),
      .y_in  (prep2_y),
      .z_in  (prep2_z),
      .done  (cordic_done),
      .x_out (cordic_x),
      .y_out (cordic_y),
      .z_out (cordic_z)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  assign cordic_zero  = zero_pipe[CordicLatency-1];
  assign cordic_shift = shift_pipe[CordicLatency-1];

  function automatic logic signed [15:0] round_angle(input logic signed [AngleW-1:0] angle);
    return 16'((angle + AngleW'(8)) >>> 4);
  endfunction

  // Window fields and configuration, passed through
  kg_coh_txn_t meta_q;
  code_mode_e meta_mode_q;
  logic [DllGainW-1:0] meta_gain_q;

  always_ff @(posedge clk) begin
    if (sched[CycMeta]) begin
      meta_q <= in_q;
      meta_mode_q <= in_mode;
      meta_gain_q <= cfg_q.dll_gain;
    end
  end

  // Magnitudes with 16 fraction bits and the CORDIC gain, for the code error
  logic signed [NormW-1:0] raw_mag_q[NumMagOps];
  logic signed [ShiftW-1:0] mag_shift_q[NumMagOps];
  logic [CohW-1:0] mag_q[NumMagOps];
  logic signed [15:0] phase_q;
  logic signed [15:0] freq_q;
  logic signed [15:0] code_q;
  logic den_zero_q;
  code_mode_e div_mode_q;
  logic [DllGainW-1:0] div_gain_q;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NumMagOps; k++) begin
      if (sched[CycP+k+ResultDelay]) begin
        if (int'(cordic_shift) >= MagFracBits) begin
          raw_mag_q[k] <= NormW'(cordic_x) >>> (int'(cordic_shift) - MagFracBits);
        end else begin
          raw_mag_q[k] <= NormW'(cordic_x) <<< (MagFracBits - int'(cordic_shift));
        end
        mag_shift_q[k] <= cordic_shift;
      end
      if (sched[CycP+k+ResultDelay+MulDelay]) begin
        logic [63:0] scaled;
        scaled = 64'(product) >> (MagShiftBase + 32'(mag_shift_q[k]));
        mag_q[k] <= (scaled > 64'(32'hFFFF_FFFF)) ? '1 : scaled[CohW-1:0];
      end
    end
    // A zero vector has no angle, so report zero
    if (sched[CycP+ResultDelay]) begin
      phase_q <= cordic_zero ? '0 : round_angle(cordic_z);
    end
    if (sched[CycFll+ResultDelay]) begin
      freq_q <= cordic_zero ? '0 : round_angle(cordic_z);
    end
    // Early and late sums of the mode, then their difference and sum. The
    // double-delta ratio is taken over 2|P| so that no halving truncates.
    if (sched[CycSums]) begin
      unique case (meta_mode_q)
        CodeVemle: begin
          early_q <= raw_mag_q[MagVe] + raw_mag_q[MagE];
          late_q  <= raw_mag_q[MagL] + raw_mag_q[MagVl];
        end
        CodeEmle: begin
          early_q <= raw_mag_q[MagE];
          late_q  <= raw_mag_q[MagL];
        end
        CodeNarrow: begin
          early_q <= raw_mag_q[MagNe];
          late_q  <= raw_mag_q[MagNl];
        end
        default: begin
          early_q <= (raw_mag_q[MagNe] <<< 1) - raw_mag_q[MagE];
          late_q  <= (raw_mag_q[MagNl] <<< 1) - raw_mag_q[MagL];
        end
      endcase
    end
    if (sched[CycSums+1]) begin
      num_q <= early_q - late_q;
      den_q <= (meta_mode_q == CodeDouble) ? raw_mag_q[MagP] <<< 1 : early_q + late_q;
    end
    // Copied late enough to hold until the quotient comes out
    if (sched[CycFields]) begin
      den_zero_q <= (den_q == '0);
      div_mode_q <= meta_mode_q;
      div_gain_q <= meta_gain_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Code error from the quotient
  // ---------------------------------------------------------------------------

  // The multipath gain is a 22 x 16 product in three stages: the partial
  // products of the gain's four nibbles, their sums in pairs, then the last
  // sum with rounding and saturation. The standard scaling is done in the
  // first stage and waits.
  logic signed [AngleW+4:0] part_q[4];
  logic signed [ScaledW-1:0] pair_q[2];
  logic signed [15:0] code_std_q;

  always_ff @(posedge clk) begin
    if (sched[CycQuot]) begin
      for (int unsigned j = 0; j < 4; j++) begin
        part_q[j] <= (AngleW + 5)'(cordic_z) * $signed({1'b0, div_gain_q[4*j+:4]});
      end
      if (div_mode_q == CodeVemle) begin
        // 0.75 chip per unit of the four-tap ratio
        code_std_q <= 16'(((AngleW + 2)'(cordic_z) * (AngleW + 2)'(3) + (AngleW + 2)'(128)) >>> 8);
      end else begin
        // 0.5 chip per unit of the early-late ratio
        code_std_q <= 16'(((AngleW + 2)'(cordic_z) + (AngleW + 2)'(64)) >>> 7);
      end
    end
    if (sched[CycQuot+1]) begin
      pair_q[0] <= ScaledW'(part_q[0]) + (ScaledW'(part_q[1]) <<< 4);
      pair_q[1] <= ScaledW'(part_q[2]) + (ScaledW'(part_q[3]) <<< 4);
    end
  end

  logic signed [ScaledW-1:0] scaled_code;
  logic signed [15:0] code_mp;
  always_comb begin
    scaled_code = (pair_q[0] + (pair_q[1] <<< 8) + ScaledW'(1 << 17)) >>> 18;
    if (scaled_code > ScaledW'(CodeMax)) begin
      code_mp = 16'(CodeMax);
    end else if (scaled_code < ScaledW'(CodeMin)) begin
      code_mp = 16'(CodeMin);
    end else begin
      code_mp = 16'(scaled_code);
    end
  end

  always_ff @(posedge clk) begin
    if (sched[CycQuot+2]) begin
      if (den_zero_q) begin
        code_q <= '0;
      end else if (div_mode_q == CodeNarrow || div_mode_q == CodeDouble) begin
        code_q <= code_mp;
      end else begin
        code_q <= code_std_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer of three windows
  // ---------------------------------------------------------------------------

  // An entry takes the window's fields at CycFields and its code error at
  // CycOut, when it becomes valid. The credit count leaves an entry for every
  // window accepted, so neither write ever lands on an entry still unread.

  kg_disc_txn_t result;
  always_comb begin
    result.chan = meta_q.chan;
    result.gen = meta_q.gen;
    result.first = meta_q.first;
    result.band = meta_q.band;
    result.tick = meta_q.tick;
    result.epochs = meta_q.epochs;
    result.ti_step = meta_q.ti_step;
    result.sat = meta_q.sat;
    result.blank_count = meta_q.blank_count;
    result.sync = meta_q.sync;
    result.tap_set = meta_q.tap_set;
    result.carr_rate = meta_q.carr_rate;
    result.code_rate = meta_q.code_rate;
    result.phase_err = phase_q;
    result.freq_err = freq_q;
    result.code_err = '0;
    result.mag_ve = mag_q[MagVe];
    result.mag_e = mag_q[MagE];
    result.mag_ne = mag_q[MagNe];
    result.mag_p = mag_q[MagP];
    result.mag_nl = mag_q[MagNl];
    result.mag_l = mag_q[MagL];
    result.mag_vl = mag_q[MagVl];
    result.power_p = power_p_out_q;
    result.power_n = power_n_out_q;
  end

  kg_disc_txn_t out_buf[OutDepth];
  logic [1:0] fields_ptr;
  logic [1:0] out_wr_ptr;
  logic [1:0] out_rd_ptr;

  function automatic logic [1:0] next_entry(input logic [1:0] entry);
    return (entry == 2'(OutDepth - 1)) ? 2'd0 : entry + 2'd1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_ptr <= '0;
      out_wr_ptr <= '0;
      out_rd_ptr <= '0;
      out_count  <= '0;
    end else begin
      if (fields_write) fields_ptr <= next_entry(fields_ptr);
      if (out_write) out_wr_ptr <= next_entry(out_wr_ptr);
      if (out_pop) out_rd_ptr <= next_entry(out_rd_ptr);
      out_count <= out_count + 2'(out_write) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fields_write) begin
      out_buf[fields_ptr] <= result;
    end
    if (out_write) begin
      out_buf[out_wr_ptr].code_err <= code_q;
    end
  end

  assign txn = out_buf[out_rd_ptr];
  assign txn_valid = (out_count != '0);

  // Fields that only feed assertions or are never needed
  logic unused;
  always_comb begin
    unused = ^{cordic_y, meta_q.half_first, meta_q.half_second, meta_q.taps};
    for (int unsigned c = 0; c < NumChan; c++) begin
      unused = unused ^ (^disc_cfg[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_txn_valid && !coh_txn_ready |=> coh_txn_valid && $stable(
      coh_txn
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      txn_valid && !txn_ready |=> txn_valid && $stable(
      txn
  ));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_write |-> out_count < 2'(OutDepth) || out_pop);

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      3'(inflight) + 3'(out_count) <= 3'(OutDepth));

  a_fields_first :
  assert property (@(posedge clk) disable iff (!rst_n) out_write |-> out_wr_ptr != fields_ptr);

  a_cordic_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched[CycP+ResultDelay] || sched[CycFll+ResultDelay] || sched[CycQuot] |-> cordic_done);

  a_mul_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        sched[CycMulPower+3:CycMulPower],
        sched[CycMulCross+2],
        sched[CycMulCross:CycMulDot],
        sched[CycP+ResultDelay],
        sched[CycVe+ResultDelay],
        sched[CycE+ResultDelay],
        sched[CycL+ResultDelay],
        sched[CycVl+ResultDelay],
        sched[CycNe+ResultDelay],
        sched[CycNl+ResultDelay]
      }
  ));

  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        sched[CycDiv],
        sched[CycFll],
        sched[CycNl],
        sched[CycNe],
        sched[CycVl],
        sched[CycL],
        sched[CycE],
        sched[CycVe],
        sched[CycP]
      }
  ));

  a_chan_range :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> 32'(coh_txn.chan) < NumChan);

  a_mag_shift_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep1_valid && 32'(prep1_op) < NumMagOps |-> !prep1_shift[ShiftW-1]);

endmodule
