// Discriminators of the tracking pipeline. Every window runs a fixed 80-cycle
// schedule, and a new one can start every 32 cycles, through one pipelined
// CORDIC (the prompt angle and magnitude, the four side-tap magnitudes, the
// FLL angle and the code-error division) and one pipelined multiplier (prompt
// and noise powers, the FLL dot and cross products, the CORDIC gain
// correction). Each CORDIC input is first shifted so its larger component has
// its top bit at a fixed position, and magnitudes are shifted back afterwards.
module kg_disc
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  kg_coh_txn_t coh_txn,
    input  logic        coh_txn_valid,
    output logic        coh_txn_ready,

    output kg_disc_txn_t txn,
    output logic         txn_valid,
    input  logic         txn_ready
);

  localparam int unsigned FrameLen = 32;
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
  localparam int unsigned MulDelay = 6;
  localparam int unsigned CycMulDot = 9;
  localparam int unsigned CycMulCross = 11;
  localparam int unsigned CycMulPower = 14;
  localparam int unsigned CycFll = CycMulCross + MulDelay + 3;
  localparam int unsigned CycMeta = 28;
  localparam int unsigned CycSums = 41;
  localparam int unsigned CycDiv = 42;
  localparam int unsigned ResultDelay = 4 + CordicLatency;
  localparam int unsigned CycFields = CycFll + ResultDelay + 1;
  localparam int unsigned CycOut = CycDiv + ResultDelay + 1;
  localparam int unsigned SchedLen = CycOut + 1;

  typedef enum logic [2:0] {
    OpP   = 3'd0,
    OpVe  = 3'd1,
    OpE   = 3'd2,
    OpL   = 3'd3,
    OpVl  = 3'd4,
    OpFll = 3'd5,
    OpDiv = 3'd6
  } op_e;

  localparam int unsigned NumMagOps = 5;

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

  // The division enters the CORDIC 42 cycles after the start, so a window
  // that starts 38 to 42 cycles after the previous one would put one of its
  // tap operations in the same cycle. Such a window waits until the gap is 43.
  assign frame_busy = |sched[FrameLen-2:0];
  assign div_clash = |sched[CycDiv-1:CycDiv-1-CycVl];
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

  kg_coh_txn_t in_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      in_q <= coh_txn;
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
          sched[CycL+ResultDelay], sched[CycVl+ResultDelay]: begin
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
  logic signed [NormW-1:0] early_minus_q;
  logic signed [NormW-1:0] early_plus_q;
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

  // Window fields passed through
  kg_coh_txn_t meta_q;

  always_ff @(posedge clk) begin
    if (sched[CycMeta]) begin
      meta_q <= in_q;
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
  kg_band_e div_band_q;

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
    // Code-error sums, one addition a cycle as each magnitude arrives. The
    // last magnitude (VL) lands the cycle before CycSums.
    if (sched[CycSums-2]) begin
      early_q <= (meta_q.band == BandE1) ? raw_mag_q[OpVe] + raw_mag_q[OpE] : raw_mag_q[OpE];
    end
    if (sched[CycSums-1]) begin
      early_minus_q <= early_q - raw_mag_q[OpL];
      early_plus_q  <= early_q + raw_mag_q[OpL];
    end
    if (sched[CycSums]) begin
      logic signed [NormW-1:0] very_late;
      very_late = (meta_q.band == BandE1) ? raw_mag_q[OpVl] : '0;
      num_q <= early_minus_q - very_late;
      den_q <= early_plus_q + very_late;
    end
    // Copied late enough to hold until the quotient comes out
    if (sched[CycFields]) begin
      den_zero_q <= (den_q == '0);
      div_band_q <= meta_q.band;
    end
    if (sched[CycDiv+ResultDelay]) begin
      logic signed [15:0] code;
      if (div_band_q == BandE1) begin
        // 0.75 chip per unit of the four-tap ratio
        code = 16'(((AngleW + 2)'(cordic_z) * (AngleW + 2)'(3) + (AngleW + 2)'(128)) >>> 8);
      end else begin
        // 0.5 chip per unit of the early-late ratio
        code = 16'(((AngleW + 2)'(cordic_z) + (AngleW + 2)'(64)) >>> 7);
      end
      code_q <= den_zero_q ? '0 : code;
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
    result.carr_rate = meta_q.carr_rate;
    result.code_rate = meta_q.code_rate;
    result.phase_err = phase_q;
    result.freq_err = freq_q;
    result.code_err = '0;
    result.mag_ve = mag_q[OpVe];
    result.mag_e = mag_q[OpE];
    result.mag_p = mag_q[OpP];
    result.mag_l = mag_q[OpL];
    result.mag_vl = mag_q[OpVl];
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
  assign unused = ^{cordic_y, meta_q.half_first, meta_q.half_second, meta_q.taps};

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
      sched[CycP+ResultDelay] || sched[CycFll+ResultDelay] || sched[CycDiv+ResultDelay]
      |-> cordic_done);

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
        sched[CycVl+ResultDelay]
      }
  ));

  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        sched[CycDiv],
        sched[CycFll],
        sched[CycVl],
        sched[CycL],
        sched[CycE],
        sched[CycVe],
        sched[CycP]
      }
  ));

  a_mag_shift_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep1_valid && 32'(prep1_op) < NumMagOps |-> !prep1_shift[ShiftW-1]);

endmodule
