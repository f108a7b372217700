// Dwell sequencer. It sets up the sixteen slot NCOs, primes the replica delay
// line, starts the dwell on a chosen decimated sample and then, for every
// sample, sends one delay-line shift and sixteen wiped slot words to the lane
// array together with the one lane whose coherent round begins or ends there.
// Lane l starts two samples after lane l-1, so the dumps reach the
// noncoherent RAM one lane at a time.
module kg_acq_dwell
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter int unsigned NumLanes = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic                      job_active,
    input  logic                      start,
    input  dwell_cfg_t                cfg,
    input  logic       [QuarterW-1:0] base_quarter,
    output logic                      busy,
    output logic                      done,
    output logic       [QuarterW-1:0] start_count,
    output logic       [QuarterW-1:0] drift,

    input kg_acq_sample_t                sample,
    input logic                          sample_valid,
    input logic           [QuarterW-1:0] sample_count,

    output logic                 rep_restart,
    output logic [CodeSlotW-1:0] rep_code_slot,
    output logic [ QuarterW-1:0] rep_start_quarter,
    output logic                 rep_pop,
    input  logic                 rep_ready,
    input  logic                 rep_bit,

    output bcast_t bcast,
    output logic   stats_clear,
    input  logic   map_idle
);

  localparam int unsigned StartLead = 64;
  localparam int unsigned DrainCycles = 16;
  localparam int unsigned WideW = 48;
  localparam int unsigned RoundW = 5;
  localparam int unsigned FirstSlotWord = 2;
  localparam int unsigned LastWord = NumSlots + FirstSlotWord - 1;
  localparam int unsigned FracW = 32;
  localparam logic signed [WipeW-1:0] WipeMax = WipeW'((1 << (WipeW - 1)) - 1);

  typedef enum logic [2:0] {
    StIdle,
    StRates,
    StPreroll,
    StWait,
    StRun,
    StDrain
  } state_e;

  state_e state;
  logic [CodeSlotW-1:0] code_slot;
  logic signed [RateW-1:0] slot_step;
  logic [1:0] dwell_ms_m1;
  logic [3:0] rounds_m1;
  logic unused_cfg;
  logic [QuarterW-1:0] base_reg;
  logic [QuarterW-1:0] start_sample;
  logic [16:0] start_lead;
  logic [QuarterW-1:0] start_next;
  logic [16:0] replica_sum;
  logic [QuarterW-1:0] start_pair;
  logic [QuarterW-1:0] replica_next;
  logic [QuarterW-1:0] start_ready;
  logic [QuarterW-1:0] replica_final;
  logic [QuarterW-1:0] start_final;

  // Epoch alignment of verification dwells
  logic align_reg;
  logic [QuarterW-1:0] align_len;
  logic [QuarterW-1:0] half_rem;
  logic [QuarterW-1:0] start_half;
  logic [QuarterW-1:0] replica_half;
  logic [QuarterW-1:0] align_rem;
  logic [QuarterW-1:0] start_rem;
  logic [QuarterW-1:0] replica_rem;
  logic signed [QuarterW+1:0] align_gap;
  logic [QuarterW-1:0] start_gap;
  logic [QuarterW-1:0] replica_gap;
  logic [QuarterW-1:0] align_wait;
  logic [QuarterW-1:0] start_wait;
  logic [QuarterW-1:0] replica_wait;
  logic [QuarterW-1:0] start_aligned;
  logic [QuarterW-1:0] replica_aligned;

  // Slot NCO rings
  logic signed [RateW-1:0] slot_rate[NumSlots];
  logic [31:0] slot_phase[NumSlots];
  logic [4:0] setup_count;
  logic signed [RateW-1:0] tick_rate;
  logic signed [WideW-1:0] scale_high;
  logic signed [WideW-1:0] scale_low;
  logic scale_valid;
  logic signed [RateW-1:0] scaled_rate;
  logic scaled_valid;

  // Preroll and per-sample emission
  logic [9:0] preroll_count;
  kg_acq_sample_t held;
  logic [4:0] word_count;
  logic emitting;
  logic [DwellSampleW-1:0] round_pos;
  logic [DwellSampleW-1:0] dwell_len;
  logic [RoundW-1:0] round_index;
  logic [RoundW-1:0] rounds;
  logic [4:0] drain_count;
  logic last_sample;
  logic [7:0] edge_lane;
  edge_e edge_kind;
  logic hit_start;
  logic slot_word;
  logic signed [ProductW-1:0] product_i;
  logic signed [ProductW-1:0] product_q;
  logic signed [WipeW-1:0] wipe_i;
  logic signed [WipeW-1:0] wipe_q;

  // Replica code-Doppler NCO
  logic signed [RateW-1:0] centre_reg;
  logic signed [WideW-1:0] code_high;
  logic signed [WideW-1:0] code_low;
  logic signed [RateW-1:0] code_step;
  logic [FracW-1:0] replica_frac;
  logic [QuarterW-1:0] replica_drift;
  logic [FracW+1:0] code_sum;
  logic pop_first;
  logic pop_second;
  kg_pkg::carr_val_t carr_cos;
  kg_pkg::carr_val_t carr_sin;

  assign busy = (state != StIdle);
  assign start_count = start_sample;
  assign hit_start = sample_valid && (sample_count == start_sample);
  assign rounds = RoundW'(rounds_m1) + 1'b1;
  assign unused_cfg = ^cfg.power_shift;

  // Coherent length in decimated samples
  always_comb begin
    unique case (dwell_ms_m1)
      2'd0: dwell_len = DwellSampleW'(SamplesPerMs);
      2'd1: dwell_len = DwellSampleW'(2 * SamplesPerMs);
      2'd2: dwell_len = DwellSampleW'(3 * SamplesPerMs);
      default: dwell_len = DwellSampleW'(4 * SamplesPerMs);
    endcase
  end

  // Round length in samples, or one code period for 3 ms rounds
  always_comb begin
    unique case (dwell_ms_m1)
      2'd0: align_len = QuarterW'(SamplesPerMs);
      2'd1: align_len = QuarterW'(2 * SamplesPerMs);
      default: align_len = QuarterW'(QuarterChips);
    endcase
  end

  // Start sample and replica start, modulo one code period of samples. Both
  // are registered every cycle as a matched pair, one adder per stage. The
  // replica start includes the code Doppler gained by earlier dwells of the
  // job, which only changes while a dwell runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_lead <= '0;
      start_next <= '0;
      replica_sum <= '0;
      replica_next <= '0;
      start_pair <= '0;
      start_ready <= '0;
      replica_final <= '0;
      start_final <= '0;
    end else begin
      start_lead <= 17'(sample_count) + 17'(StartLead);
      start_next <= QuarterW'(mod_reduce(start_lead, 17'(QuarterChips)));
      replica_sum <= 17'(base_reg) + 17'(start_next) + 17'(QuarterChips - DelayLen);
      start_pair <= start_next;
      replica_next <= QuarterW'(mod_reduce(replica_sum, 17'(QuarterChips)));
      start_ready <= start_pair;
      replica_final <= QuarterW'(mod_reduce(
          17'(replica_next) + 17'(replica_drift), 17'(QuarterChips)
      ));
      start_final <= start_ready;
    end
  end

  // A verification dwell waits until the replica at its start sample is on a
  // multiple of the round length. Every lane then starts its rounds on its own
  // code epoch, so no round of the found cell straddles an E1-C secondary chip,
  // whose sign change would split the Doppler peak that verification refines.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_rem <= '0;
      start_half <= '0;
      replica_half <= '0;
      align_rem <= '0;
      start_rem <= '0;
      replica_rem <= '0;
      align_gap <= '0;
      start_gap <= '0;
      replica_gap <= '0;
      align_wait <= '0;
      start_wait <= '0;
      replica_wait <= '0;
      start_aligned <= '0;
      replica_aligned <= '0;
    end else begin
      half_rem <= QuarterW'(mod_reduce(17'(replica_final), 17'(2 * SamplesPerMs)));
      start_half <= start_final;
      replica_half <= replica_final;

      if (dwell_ms_m1 == 2'd0) begin
        align_rem <= QuarterW'(mod_reduce(17'(half_rem), 17'(SamplesPerMs)));
      end else if (dwell_ms_m1 == 2'd1) begin
        align_rem <= half_rem;
      end else begin
        align_rem <= replica_half;
      end
      start_rem <= start_half;
      replica_rem <= replica_half;

      align_gap <= (QuarterW + 2)'(align_len) - (QuarterW + 2)'(DelayLen)
          - (QuarterW + 2)'(align_rem);
      start_gap <= start_rem;
      replica_gap <= replica_rem;

      if (!align_reg) begin
        align_wait <= '0;
      end else if (align_gap < 0) begin
        align_wait <= QuarterW'(align_gap + (QuarterW + 2)'(align_len));
      end else begin
        align_wait <= QuarterW'(align_gap);
      end
      start_wait <= start_gap;
      replica_wait <= replica_gap;

      start_aligned <= QuarterW'(mod_reduce(17'(start_wait) + 17'(align_wait), 17'(QuarterChips)));
      replica_aligned <= QuarterW'(mod_reduce(
          17'(replica_wait) + 17'(align_wait), 17'(QuarterChips)
      ));
    end
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      code_slot <= '0;
      slot_step <= '0;
      centre_reg <= '0;
      dwell_ms_m1 <= '0;
      rounds_m1 <= '0;
      base_reg <= '0;
      align_reg <= 1'b0;
      start_sample <= '0;
      setup_count <= '0;
      preroll_count <= '0;
      drain_count <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        StIdle: begin
          if (start) begin
            code_slot <= cfg.code_slot;
            slot_step <= cfg.slot_step;
            centre_reg <= cfg.code_offset;
            dwell_ms_m1 <= cfg.dwell_ms_m1;
            rounds_m1 <= cfg.rounds_m1;
            base_reg <= base_quarter;
            align_reg <= cfg.align;
            setup_count <= '0;
            state <= StRates;
          end
        end
        StRates: begin
          setup_count <= setup_count + 1'b1;
          if (setup_count == 5'(NumSlots + 2)) begin
            start_sample <= start_aligned;
            preroll_count <= '0;
            state <= StPreroll;
          end
        end
        StPreroll: begin
          if (hit_start) begin
            start_sample  <= start_aligned;
            preroll_count <= '0;
          end else if (rep_pop) begin
            preroll_count <= preroll_count + 1'b1;
            if (preroll_count == 10'(DelayLen - 1)) begin
              state <= StWait;
            end
          end
        end
        StWait: begin
          if (hit_start) begin
            state <= StRun;
          end
        end
        StRun: begin
          if (emitting && last_sample && (word_count == 5'(LastWord))) begin
            drain_count <= '0;
            state <= StDrain;
          end
        end
        default: begin
          if (drain_count != 5'(DrainCycles)) begin
            drain_count <= drain_count + 1'b1;
          end else if (map_idle) begin
            done  <= 1'b1;
            state <= StIdle;
          end
        end
      endcase
    end
  end

  // A start sample missed during the preroll restarts the replica with a new
  // start sample, because the replica position is tied to that sample.
  assign rep_restart = ((state == StRates) && (setup_count == 5'(NumSlots + 2)))
      || ((state == StPreroll) && hit_start);
  assign rep_code_slot = code_slot;
  assign rep_start_quarter = replica_aligned;
  assign stats_clear = rep_restart;

  // Slot rates: centre - 8 steps, then one step per slot, scaled to samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_rate <= '0;
      scale_valid <= 1'b0;
      scaled_valid <= 1'b0;
    end else begin
      scale_valid  <= (state == StRates) && (setup_count < 5'(NumSlots));
      scaled_valid <= scale_valid;
      if (state == StIdle) begin
        tick_rate <= cfg.centre_rate - (cfg.slot_step <<< 3);
      end else if (state == StRates) begin
        tick_rate <= tick_rate + slot_step;
      end
    end
  end

  // 24023 = 2^14 + 2^13 - 2^9 - 2^5 - 2^3 - 1
  always_ff @(posedge clk) begin
    scale_high <= (WideW'(tick_rate) <<< 14) + (WideW'(tick_rate) <<< 13)
        - (WideW'(tick_rate) <<< 9);
    scale_low <= (WideW'(tick_rate) <<< 5) + (WideW'(tick_rate) <<< 3) + WideW'(tick_rate);
    scaled_rate <= RateW'((scale_high - scale_low) >>> RateScaleShift);
  end

  // The decimator follows the code Doppler of the job's centre, so the replica
  // advances by the code Doppler of the dwell's offset from it, 15974 =
  // 2^14 - 2^8 - 2^7 - 2^4 - 2^3 - 2^1, computed while the slot rates load
  always_ff @(posedge clk) begin
    code_high <= (WideW'(centre_reg) <<< 14) - (WideW'(centre_reg) <<< 8)
        - (WideW'(centre_reg) <<< 7);
    code_low <= (WideW'(centre_reg) <<< 4) + (WideW'(centre_reg) <<< 3)
        + (WideW'(centre_reg) <<< 1);
    code_step <= RateW'((code_high - code_low) >>> CodeDopplerShift);
  end

  // Each later sample of a dwell adds the step, and a carry pops two replica
  // samples and a borrow none. The fraction and the quarter chips gained carry
  // over from dwell to dwell and restart with every job, at one half so that
  // the replica rounds.
  assign code_sum = {2'b00, replica_frac} + {{2{code_step[RateW-1]}}, code_step};
  assign drift = replica_drift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replica_frac <= '0;
      replica_drift <= '0;
      pop_first <= 1'b0;
      pop_second <= 1'b0;
    end else if (!job_active) begin
      replica_frac  <= FracW'(1) << (FracW - 1);
      replica_drift <= '0;
    end else if ((state == StWait) && hit_start) begin
      pop_first  <= 1'b1;
      pop_second <= 1'b0;
    end else if ((state == StRun) && sample_valid) begin
      replica_frac <= code_sum[FracW-1:0];
      pop_first <= (code_sum[FracW+1:FracW] != 2'b11);
      pop_second <= (code_sum[FracW+1:FracW] == 2'b01);
      if (code_sum[FracW+1:FracW] == 2'b01) begin
        replica_drift <= (replica_drift == QuarterW'(QuarterChips - 1)) ? '0 : replica_drift + 1'b1;
      end else if (code_sum[FracW+1:FracW] == 2'b11) begin
        replica_drift <= (replica_drift == '0) ? QuarterW'(QuarterChips - 1) : replica_drift - 1'b1;
      end
    end
  end

  // Slot NCO rings turn once per slot word
  assign slot_word = emitting && (word_count >= 5'(FirstSlotWord));

  always_ff @(posedge clk) begin
    if (scaled_valid) begin
      for (int slot = 0; slot < NumSlots - 1; slot++) begin
        slot_rate[slot] <= slot_rate[slot+1];
      end
      slot_rate[NumSlots-1] <= scaled_rate;
    end else if (slot_word) begin
      for (int slot = 0; slot < NumSlots - 1; slot++) begin
        slot_rate[slot]  <= slot_rate[slot+1];
        slot_phase[slot] <= slot_phase[slot+1];
      end
      slot_rate[NumSlots-1]  <= slot_rate[0];
      slot_phase[NumSlots-1] <= slot_phase[0] + 32'(slot_rate[0]);
    end else if (state == StWait) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        slot_phase[slot] <= '0;
      end
    end
  end

  // Per-sample emission: words 0 and 1 may shift the delay line, words 2 to 17
  // carry the slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitting <= 1'b0;
      word_count <= '0;
      round_pos <= '0;
      round_index <= '0;
    end else begin
      if (((state == StWait) && hit_start) || ((state == StRun) && sample_valid)) begin
        emitting   <= 1'b1;
        word_count <= '0;
      end else if (emitting) begin
        word_count <= word_count + 1'b1;
        if (word_count == 5'(LastWord)) begin
          emitting <= 1'b0;
        end
      end
      if (state == StWait) begin
        round_pos   <= '0;
        round_index <= '0;
      end else if (emitting && (word_count == 5'(LastWord))) begin
        if (round_pos == dwell_len - 1'b1) begin
          round_pos   <= '0;
          round_index <= round_index + 1'b1;
        end else begin
          round_pos <= round_pos + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (((state == StWait) && hit_start) || ((state == StRun) && sample_valid)) begin
      held <= sample;
    end
  end

  // Lane whose round edge falls on this sample
  always_comb begin
    edge_lane = 8'(round_pos[DwellSampleW-1:1]);
    edge_kind = EdgeNone;
    if (!round_pos[0] && (round_pos[DwellSampleW-1:1] < (DwellSampleW - 1)'(NumLanes))) begin
      if (round_index == '0) begin
        edge_kind = EdgeStart;
      end else if (round_index == rounds) begin
        edge_kind = EdgeStop;
      end else begin
        edge_kind = EdgeRestart;
      end
    end
  end

  assign last_sample = (round_index == rounds) && (round_pos == DwellSampleW'(2 * (NumLanes - 1)));

  // Carrier wipe-off with the head slot's phase, rounded to the lane width
  always_comb begin
    carr_cos = kg_carr_cos(slot_phase[0][31:27]);
    carr_sin = kg_carr_sin(slot_phase[0][31:27]);
    product_i = ProductW'(held.i) * ProductW'(carr_cos) + ProductW'(held.q) * ProductW'(carr_sin)
        + ProductW'(1 << (WipeShift - 1));
    product_q = ProductW'(held.q) * ProductW'(carr_cos) - ProductW'(held.i) * ProductW'(carr_sin)
        + ProductW'(1 << (WipeShift - 1));
    wipe_i = narrow(product_i >>> WipeShift);
    wipe_q = narrow(product_q >>> WipeShift);
  end

  function automatic logic signed [WipeW-1:0] narrow(input logic signed [ProductW-1:0] value);
    if (value > ProductW'(WipeMax)) begin
      narrow = WipeMax;
    end else if (value < -ProductW'(WipeMax)) begin
      narrow = -WipeMax;
    end else begin
      narrow = WipeW'(value);
    end
  endfunction

  // Replica pops: one per preroll cycle, none to two per sample in the run
  assign rep_pop = ((state == StPreroll) && !hit_start && rep_ready)
      || (emitting && (word_count == 5'd0) && pop_first)
      || (emitting && (word_count == 5'd1) && pop_second);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast <= '0;
    end else begin
      bcast <= '0;
      if (rep_pop) begin
        bcast.shift   <= 1'b1;
        bcast.rep_bit <= rep_bit;
      end
      if (slot_word) begin
        bcast.valid <= 1'b1;
        bcast.slot <= SlotW'(word_count - 5'(FirstSlotWord));
        bcast.i <= wipe_i;
        bcast.q <= wipe_q;
        bcast.edge_lane <= edge_lane;
        bcast.edge_kind <= edge_kind;
        bcast.first_round <= (round_index == RoundW'(1));
      end
    end
  end

  // Assertions
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (state == StRun) && sample_valid |-> !emitting);
  a_replica_ready_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) emitting && rep_pop |-> rep_ready);
  a_drift_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) replica_drift < QuarterW'(QuarterChips));
  a_one_step_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_second && !pop_first));
  a_aligned_start :
  assert property (@(posedge clk) disable iff (!rst_n) rep_restart && align_reg
      |-> (17'(replica_aligned) + 17'(DelayLen) == 17'(QuarterChips))
      || ((dwell_ms_m1 != 2'd2) && (dwell_ms_m1 != 2'd3)
          && (17'(replica_aligned) + 17'(DelayLen) == 17'(2 * SamplesPerMs)))
      || ((dwell_ms_m1 == 2'd0) && ((17'(replica_aligned) + 17'(DelayLen) == 17'(SamplesPerMs))
          || (17'(replica_aligned) + 17'(DelayLen) == 17'(3 * SamplesPerMs)))));
  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == StIdle);
  a_lane_edge_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) bcast.valid && bcast.edge_kind != EdgeNone
      |-> 9'(bcast.edge_lane) < 9'(NumLanes));

endmodule
