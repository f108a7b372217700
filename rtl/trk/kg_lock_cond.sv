// Window conditions of kg_lock. From the window, its fresh C/N0 and the
// channel's counter words this registers the tests that the state machine
// reads: lock and fade thresholds, PLI, side taps, stress, T_I step, the slip
// phasors and the jump test, and the code and carrier tests of the verdict.
// The PLI averages update in the start stage, the code and phase averages
// while the C/N0 is formed, the window SNR and its tests in the cycle the
// fresh C/N0 arrives (cn0_valid) and everything else in the condition stage.
module kg_lock_cond
  import kg_pkg::*;
  import kg_lock_table_pkg::*;
  import kg_lock_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic read,
    input logic start,
    input logic cn0_valid,
    input logic cond,

    input kg_lock_param_t prm,
    input kg_disc_txn_t window,
    input logic restart_avg,
    input logic [15:0] cn0_new,
    input logic [15:0] cn0_held,
    input logic [63:0] p_avg,
    input logic [TiStepW-1:0] ti_next,
    input kg_lock_misc_a_t misc_a,
    input kg_lock_misc_b_t misc_b,
    input kg_lock_misc_c_t misc_c,
    input logic settle_load,
    input logic settle_restart,
    input logic settle_hold,
    input kg_lock_misc_d_t settle_word,

    output logic [2:0] avg_shift,
    output logic [2:0] noise_shift,

    output logic signed [15:0] pli_new,
    output logic signed [15:0] pli_sin_new,
    output logic [15:0] cn0_now,
    output logic cn0_ok,
    output logic cn0_back,
    output logic pli_ok,
    output logic steady,
    output logic side_early,
    output logic side_late,
    output logic stress,
    output logic fll_quiet,
    output logic faded,
    output logic [LockLevelW-1:0] level_target,
    output logic [LockLevelW-1:0] level_start,
    output logic [3:0] fade_run,
    output logic [3:0] exit_run,
    output logic [7:0] exit_dwell,
    output logic exit_restart,
    output logic step_cn0_ok,
    output logic step_fast_ok,
    output logic jump,
    output logic doubt,
    output logic signed [LockPhasorW-1:0] phasor_re,
    output logic signed [LockPhasorW-1:0] phasor_im,
    output logic signed [LockShortW-1:0] short_re,
    output logic signed [LockShortW-1:0] short_im,
    output kg_lock_misc_d_t settle_new,
    output logic code_off,
    output logic unsettled,
    output logic [3:0] code_shift,
    output logic code_judged
);

  function automatic logic [15:0] magnitude(input logic signed [15:0] value);
    magnitude = value[15] ? 16'(-value) : value;
  endfunction

  // Window SNR level, 2 dB a level from level 1 at -2 dB: it selects the
  // averaging shift and the fade test of the generated table
  function automatic logic [LockLevelW-1:0] level_for(input logic [15:0] cn0, input kg_band_e band,
                                                      input logic [TiStepW-1:0] step);
    logic signed [17:0] snr;
    logic signed [ 9:0] level;
    snr   = $signed({2'b00, cn0}) - $signed({2'b00, kg_lock_ti_db(band, step)});
    level = 10'(snr >>> 9) + 10'sd2;
    if (level < 0) level_for = '0;
    else if (level > 10'sd15) level_for = '1;
    else level_for = level[LockLevelW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Fade level and averaging shifts
  // ---------------------------------------------------------------------------

  // The table entry is registered in the last read cycle and holds to the
  // end of the window. Its inputs hold as well, except the held C/N0 on a new
  // generation, and such a window writes nothing back.
  logic [LockLevelW-1:0] level_now;
  kg_lock_fade_t fade_entry;
  kg_lock_exit_t exit_entry;
  logic signed [17:0] fade_cn0;
  logic signed [17:0] exit_cn0;

  assign level_now = restart_avg ? level_for(
      cn0_held, window.band, window.ti_step
  ) : misc_b.level_hold;

  logic [3:0] code_floor_q;
  logic signed [LockAvgW-1:0] code_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fade_entry   <= '0;
      exit_entry   <= '0;
      level_start  <= '0;
      code_floor_q <= '0;
      code_limit_q <= '0;
    end else if (read) begin
      fade_entry   <= kg_lock_fade_t'(kg_lock_fade(level_now));
      exit_entry   <= kg_lock_exit_t'(kg_lock_exit(level_now));
      level_start  <= level_now;
      code_floor_q <= kg_lock_code_floor(window.band, level_now);
      code_limit_q <= kg_lock_code_limit(window.band, level_now);
    end
  end

  // Both shifts are registered as well, first used in the cycle after the start
  logic [2:0] shift_now;

  assign shift_now = (fade_entry.shift > prm.avg_max_shift) ? prm.avg_max_shift : fade_entry.shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_shift   <= '0;
      noise_shift <= '0;
    end else begin
      avg_shift   <= shift_now;
      // Noise does not fade, so its average is always three halvings longer
      noise_shift <= (shift_now > 3'd4) ? 3'd7 : shift_now + 3'd3;
    end
  end

  // Fade and coast exit thresholds, window SNRs of the level made C/N0.
  // The two lowest levels have no fade threshold of their own and fall back
  // on the lock threshold.
  assign fade_cn0 = (fade_entry.snr == LockFadeNone) ? $signed(
      {2'b00, prm.cn0_lock}
  ) : $signed(
      {2'b00, kg_lock_ti_db(window.band, window.ti_step)}
  ) + 18'(fade_entry.snr);
  assign exit_cn0 = $signed(
      {2'b00, kg_lock_ti_db(window.band, window.ti_step)}
  ) + 18'(misc_b.descended ? exit_entry.snr_down : exit_entry.snr);

  // ---------------------------------------------------------------------------
  // PLI: average of cos 2phi over windows
  // ---------------------------------------------------------------------------

  logic signed [15:0] cos_q;
  logic signed [15:0] sin_q;
  logic signed [16:0] pli_diff;
  logic signed [16:0] pli_sin_diff;

  // The top six bits of 2 phi index the table. The window holds from its
  // acceptance, so the table reads are registered in every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cos_q <= '0;
      sin_q <= '0;
    end else begin
      cos_q <= kg_lock_cos(window.phase_err[14:9]);
      sin_q <= kg_lock_cos(window.phase_err[14:9] - 6'd16);
    end
  end

  // The differences are registered in every cycle too. The counter words are
  // read before the start and hold, so they are ready by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pli_diff <= '0;
      pli_sin_diff <= '0;
    end else begin
      pli_diff <= 17'(cos_q) - 17'(misc_a.pli);
      pli_sin_diff <= 17'(sin_q) - 17'(misc_b.pli_sin);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pli_new <= '0;
      pli_sin_new <= '0;
    end else if (start) begin
      // Both averages start from zero, so one lucky window cannot show lock.
      // A fresh window reads its counter words as zero, so no select on
      // fresh is needed here.
      pli_new <= 16'(17'(misc_a.pli) + (pli_diff >>> prm.pli_shift));
      pli_sin_new <= 16'(17'(misc_b.pli_sin) + (pli_sin_diff >>> prm.pli_shift));
    end
  end

  // ---------------------------------------------------------------------------
  // Window conditions
  // ---------------------------------------------------------------------------

  // The window's own SNR, C/N0 T_I, must be high enough for its phase noise to
  // stay well below the jump and stress thresholds before either is judged
  logic signed [17:0] window_snr;
  logic quiet_now;
  logic quiet;
  logic fll_quiet_now;
  logic fll_quiet_snr;
  logic signed [15:0] jump_phase;
  logic jump_quiet_now;
  logic jump_quiet;
  logic [31:0] steady_limit;

  assign window_snr = $signed(
      {2'b00, cn0_new}
  ) - $signed(
      {2'b00, kg_lock_ti_db(window.band, window.ti_step)}
  );
  assign quiet_now = window_snr >= $signed({2'b00, prm.quiet_snr});
  assign fll_quiet_now = window_snr >= $signed({2'b00, prm.fll_snr});
  assign steady_limit = 32'({prm.fll_lock, 6'd0}) * 32'({prm.fll_lock, 6'd0});

  // Side tap limit, the prompt plus 1/2^side_margin of it, registered in
  // every cycle from the held window, the shift a cycle before the sum
  logic [31:0] side_part_q;
  logic [32:0] side_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_part_q  <= '0;
      side_limit_q <= '0;
    end else begin
      side_part_q  <= window.mag_p >> prm.side_margin;
      side_limit_q <= 33'(window.mag_p) + 33'(side_part_q);
    end
  end

  // Squared length of the PLI vector, registered in every cycle. Both
  // averages change only at the start, long before the condition stage.
  // Each square is formed from the products by the value's signed high byte
  // and its low byte, then summed in the next cycle.
  function automatic logic signed [23:0] times_high(input logic signed [15:0] value);
    return 24'(value * $signed(value[15:8]));
  endfunction

  function automatic logic signed [24:0] times_low(input logic signed [15:0] value);
    return 25'(value * $signed({1'b0, value[7:0]}));
  endfunction

  logic signed [23:0] cos_high_q;
  logic signed [24:0] cos_low_q;
  logic signed [23:0] sin_high_q;
  logic signed [24:0] sin_low_q;
  logic [31:0] pli_cos_square_q;
  logic [31:0] pli_sin_square_q;
  logic [31:0] pli_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cos_high_q <= '0;
      cos_low_q <= '0;
      sin_high_q <= '0;
      sin_low_q <= '0;
      pli_cos_square_q <= '0;
      pli_sin_square_q <= '0;
      pli_power_q <= '0;
    end else begin
      cos_high_q <= times_high(pli_new);
      cos_low_q <= times_low(pli_new);
      sin_high_q <= times_high(pli_sin_new);
      sin_low_q <= times_low(pli_sin_new);
      pli_cos_square_q <= {cos_high_q, 8'd0} + 32'(cos_low_q);
      pli_sin_square_q <= {sin_high_q, 8'd0} + 32'(sin_low_q);
      pli_power_q <= pli_cos_square_q + pli_sin_square_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn0_ok <= 1'b0;
      cn0_back <= 1'b0;
      pli_ok <= 1'b0;
      steady <= 1'b0;
      side_early <= 1'b0;
      side_late <= 1'b0;
      stress <= 1'b0;
      fll_quiet <= 1'b0;
      faded <= 1'b0;
      level_target <= '0;
      fade_run <= '0;
      exit_run <= '0;
      exit_dwell <= '0;
      exit_restart <= 1'b0;
      step_cn0_ok <= 1'b0;
      step_fast_ok <= 1'b0;
      cn0_now <= '0;
    end else if (cond) begin
      cn0_now <= cn0_new;
      cn0_ok <= cn0_new >= prm.cn0_lock;
      cn0_back <= $signed({2'b00, cn0_new}) >= exit_cn0;
      pli_ok <= pli_new >= $signed(prm.pli_lock);
      steady <= pli_power_q >= steady_limit;
      side_early <= (window.band == BandE1) && (window.mag_ve >= window.mag_vl)
          && (33'(window.mag_ve) > side_limit_q);
      side_late <= (window.band == BandE1) && (window.mag_vl > window.mag_ve)
          && (33'(window.mag_vl) > side_limit_q);
      stress <= quiet && (magnitude(window.phase_err) > prm.stress_phase);
      fll_quiet <= fll_quiet_snr;
      faded <= $signed({2'b00, cn0_new}) < fade_cn0;
      level_target <= level_for(cn0_new, window.band, window.ti_step);
      fade_run <= (fade_entry.run > prm.fade_windows) ? fade_entry.run : prm.fade_windows;
      exit_run <= exit_entry.run;
      exit_dwell <= exit_entry.dwell;
      exit_restart <= exit_entry.restart;
      step_cn0_ok <= 18'(cn0_new) >= 18'(kg_lock_step_cn0(
          window.band, ti_next
      )) + 18'(prm.stepup_margin);
      step_fast_ok <= 18'(cn0_new) >= 18'(kg_lock_step_cn0(
          window.band, ti_next
      )) + 18'({prm.stepup_margin, 1'b0});
    end
  end

  // ---------------------------------------------------------------------------
  // Doubt: the window cannot vouch for the phase although no slip is flagged.
  // From a window SNR of 6 dB its own phase noise stays well below the limits,
  // so a step between windows beyond a quarter turn (its direction is not
  // known), an error beyond 60 degrees, or a prompt power 9 dB below the
  // average (a deep amplitude fade, where the phase turns fast) is doubtful.
  // The limits tighten as the SNR rises: from quiet_snr a step beyond
  // jump_phase and a power 6 dB down, and from 3 dB above it a power 3 dB
  // down. A cycle turned within one window shows only as such a power loss
  // and a step of under 90 degrees.
  // ---------------------------------------------------------------------------

  localparam logic signed [17:0] DoubtSnr = 18'sd1536;
  localparam logic [15:0] QuarterTurn = 16'd16384;
  localparam logic [15:0] SixtyDegrees = 16'd10923;

  logic doubt_snr_now;
  logic doubt_snr;
  logic step_doubt;
  logic error_doubt;
  logic fade_doubt;

  assign doubt_snr_now = window_snr >= DoubtSnr;
  assign step_doubt = misc_b.prev_valid && (magnitude(
      jump_phase
  ) > (quiet ? prm.jump_phase : QuarterTurn));
  assign error_doubt = magnitude(window.phase_err) > SixtyDegrees;
  assign fade_doubt = window.power_p < (p_avg >> (jump_quiet ? 1 : (quiet ? 2 : 3)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doubt <= 1'b0;
    end else if (cond) begin
      doubt <= (doubt_snr && (step_doubt || error_doubt || fade_doubt)) ||
          (quiet && (magnitude(window.phase_err) > prm.stress_phase));
    end
  end

  // ---------------------------------------------------------------------------
  // Slip phasor: the window's unit phasor averaged with a shift that grows as
  // the window SNR falls
  // ---------------------------------------------------------------------------

  logic        [ 2:0] phasor_shift_now;
  logic        [ 2:0] phasor_shift;
  logic        [ 2:0] short_shift;
  logic        [15:0] phase_round;
  logic signed [15:0] round_cos_q;
  logic signed [15:0] round_sin_q;
  logic               unused_slip;

  // The phasor takes the top six bits of the rounded phase, and slip_phase
  // has no use since the phasor test replaced the plain 60-degree test. The
  // structs carry fields for other stages.
  assign unused_slip = ^{phase_round[9:0], prm, window, misc_a, misc_b, misc_c};

  assign jump_phase = window.phase_err - misc_a.prev_phase;
  assign phasor_shift_now = kg_lock_phasor_shift(window_snr);
  assign phase_round = window.phase_err + 16'sd512;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_cos_q <= '0;
      round_sin_q <= '0;
    end else begin
      round_cos_q <= kg_lock_cos(phase_round[15:10]);
      round_sin_q <= kg_lock_cos(phase_round[15:10] - 6'd16);
    end
  end

  // The short phasor averages two halvings less, and not at all from 6 dB
  // up, so that it can still follow a turn made within two windows
  assign short_shift  = (phasor_shift > 3'd4) ? 3'd3 :
                        (phasor_shift > 3'd2) ? phasor_shift - 3'd2 : 3'd0;

  // The jump test compares two windows, so it waits for 3 dB more than
  // quiet_snr. Near 13 dB the difference of two windows' noise alone passes
  // 45 degrees too often.
  assign jump_quiet_now = window_snr >= $signed({2'b00, prm.quiet_snr}) + 18'sd768;

  // The SNR tests are registered in the cycle the fresh C/N0 arrives, one
  // before the condition stage, because the table lookup and the subtraction
  // leave no room for the tests that depend on them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 1'b0;
      fll_quiet_snr <= 1'b0;
      jump_quiet <= 1'b0;
      doubt_snr <= 1'b0;
      phasor_shift <= '0;
    end else if (cn0_valid) begin
      quiet <= quiet_now;
      fll_quiet_snr <= fll_quiet_now;
      jump_quiet <= jump_quiet_now;
      doubt_snr <= doubt_snr_now;
      phasor_shift <= phasor_shift_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phasor_re <= '0;
      phasor_im <= '0;
      short_re <= '0;
      short_im <= '0;
      jump <= 1'b0;
    end else if (cond) begin
      jump <= misc_b.prev_valid && jump_quiet && (magnitude(jump_phase) > prm.jump_phase);
      phasor_re <= kg_lock_phasor_step(misc_c.phasor_re, round_cos_q, phasor_shift);
      phasor_im <= kg_lock_phasor_step(misc_c.phasor_im, round_sin_q, phasor_shift);
      short_re <= kg_lock_short_step(misc_c.short_re, round_cos_q, short_shift);
      short_im <= kg_lock_short_step(misc_c.short_im, round_sin_q, short_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Code and carrier settling. The code discriminator and the phase error are
  // averaged over the recent windows, with a time constant of 2^S windows
  // that follows B_N T_I of the step's loop (for the code no shorter than
  // the window SNR allows), and a plain mean while fewer windows than that
  // have passed since the channel's fresh start. Pull-in is averaged too, so
  // that its windows have left the averages by the time the channel syncs.
  // A channel whose code rate disagrees with its carrier settles off the
  // correlation peak with its carrier locked, and its code average shows the
  // offset. A carrier still pulling in from a frequency error keeps its
  // phase error on one side.
  // ---------------------------------------------------------------------------

  // 45 degrees from a window SNR of 6 dB, 30 degrees below
  localparam logic signed [LockAvgW-1:0] PhaseLimit = 24'sd2097152;
  localparam logic signed [LockAvgW-1:0] PhaseLimitLow = 24'sd1398101;

  function automatic logic [3:0] span_log(input logic [LockSpanW-1:0] span);
    span_log = '0;
    for (int bit_index = 1; bit_index < LockSpanW; bit_index++) begin
      if (span[bit_index]) span_log = 4'(bit_index);
    end
  endfunction

  kg_lock_misc_d_t settle_q;
  logic [LockSpanW-1:0] span_next_q;
  logic signed [LockAvgW:0] code_diff_q;
  logic signed [LockAvgW:0] phase_diff_q;
  logic [3:0] code_max_q;
  logic [3:0] phase_max_q;
  logic [3:0] span_log_q;
  logic [3:0] code_shift_q;
  logic [3:0] phase_shift_q;
  logic code_judged_q;
  logic signed [LockAvgW:0] code_step_q;
  logic signed [LockAvgW:0] phase_step_q;
  logic signed [LockAvgW-1:0] code_avg_q;
  logic signed [LockAvgW-1:0] phase_avg_q;
  logic hold_q;
  logic unused_settle;

  assign unused_settle = ^settle_q.reserved;

  // When the window length changes, the span is scaled by the nearest power
  // of two of the length ratio, so that it keeps counting time and the code
  // is judged only once enough windows of the new length are in
  logic [          2:0] log_old;
  logic [          2:0] log_new;
  logic                 span_longer_q;
  logic [          2:0] span_scale_q;
  logic [LockSpanW-1:0] span_scaled;

  logic [          3:0] code_loop_shift;

  assign code_loop_shift = kg_lock_code_shift(window.band, window.ti_step);
  assign log_old = kg_lock_window_log(window.band, misc_a.last_ti);
  assign log_new = kg_lock_window_log(window.band, window.ti_step);

  // The stored word arrives once, and every later step is registered in each
  // cycle from the held values, so the averages are ready five cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
      hold_q <= 1'b0;
      span_longer_q <= 1'b0;
      span_scale_q <= '0;
    end else if (settle_load) begin
      settle_q <= settle_restart ? '0 : settle_word;
      hold_q <= settle_hold;
      span_longer_q <= log_new > log_old;
      span_scale_q <= (log_new > log_old) ? log_new - log_old : log_old - log_new;
    end
  end

  always_comb begin
    if (span_longer_q) begin
      span_scaled = settle_q.span >> span_scale_q;
    end else if ((settle_q.span >> (LockSpanW - 32'(span_scale_q))) != '0) begin
      span_scaled = '1;
    end else begin
      span_scaled = settle_q.span << span_scale_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_next_q <= '0;
      code_diff_q <= '0;
      phase_diff_q <= '0;
      code_max_q <= '0;
      phase_max_q <= '0;
      span_log_q <= '0;
      code_shift_q <= '0;
      phase_shift_q <= '0;
      code_judged_q <= 1'b0;
      code_step_q <= '0;
      phase_step_q <= '0;
      code_avg_q <= '0;
      phase_avg_q <= '0;
    end else begin
      // Differences and the span with this window
      span_next_q <= (span_scaled == '1) ? span_scaled : span_scaled + 1'b1;
      code_diff_q <= (LockAvgW + 1)'($signed(
          {window.code_err, 6'd0}
      )) - (LockAvgW + 1)'(settle_q.code_avg);
      phase_diff_q <= (LockAvgW + 1)'($signed(
          {window.phase_err, 8'd0}
      )) - (LockAvgW + 1)'(settle_q.phase_avg);
      code_max_q <= (code_loop_shift > code_floor_q) ? code_loop_shift : code_floor_q;
      phase_max_q <= kg_lock_phase_shift(window.band, window.ti_step);

      // Shifts: the whole span until it reaches the step's own
      span_log_q <= span_log(span_next_q);
      code_shift_q <= (span_log_q < code_max_q) ? span_log_q : code_max_q;
      phase_shift_q <= (span_log_q < phase_max_q) ? span_log_q : phase_max_q;
      code_judged_q <= 5'(span_log_q) + 5'd1 >= 5'(code_max_q);

      code_step_q <= code_diff_q >>> code_shift_q;
      phase_step_q <= phase_diff_q >>> phase_shift_q;
      code_avg_q <= LockAvgW'((LockAvgW + 1)'(settle_q.code_avg) + code_step_q);
      phase_avg_q <= LockAvgW'((LockAvgW + 1)'(settle_q.phase_avg) + phase_step_q);
    end
  end

  // A coast or reacquisition window leaves the word as it was
  always_comb begin
    settle_new = settle_q;
    if (!hold_q) begin
      settle_new.reserved = '0;
      settle_new.span = span_next_q;
      settle_new.code_avg = code_avg_q;
      settle_new.phase_avg = phase_avg_q;
    end
  end

  assign code_shift  = code_shift_q;
  assign code_judged = code_judged_q;

  // Below 6 dB a window's own phase is not tested against 60 degrees (see
  // doubt above), so the average keeps a wider margin there
  logic signed [LockAvgW-1:0] phase_limit;

  assign phase_limit = doubt_snr ? PhaseLimit : PhaseLimitLow;

  // The code is judged from half a time constant after a fresh start on. The
  // limit does not widen for the short mean, because an offset that is still
  // building up would pass a wider one. Its level is that of the window's
  // start, like the fade test's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_off  <= 1'b0;
      unsettled <= 1'b0;
    end else if (cond) begin
      code_off  <= !code_judged_q || (code_avg_q > code_limit_q) || (code_avg_q < -code_limit_q);
      unsettled <= (phase_avg_q > phase_limit) || (phase_avg_q < -phase_limit);
    end
  end

endmodule
