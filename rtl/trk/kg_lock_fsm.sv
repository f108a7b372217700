// Channel state machine of kg_lock, one window at a time. From the window's
// conditions and the channel's counter words it chooses the next state, the
// loop mode, the T_I step, slips, slews and requests, and the counter words to
// write back. The slip phasor tests and the time sums are registered in the
// two cycles before the decision (early, then turn), and the decision itself
// is combinational, so kg_lock registers the result.
module kg_lock_fsm
  import kg_pkg::*;
  import kg_lock_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic early,
    input logic turn_stage,

    input logic [7:0] lock_windows,
    input logic [7:0] pullin_limit,
    input logic [7:0] coast_default,
    input logic [7:0] side_windows,
    input logic [7:0] stepup_windows,
    input logic [3:0] stress_windows,
    input logic [7:0] retry_windows,

    input logic                      fresh,
    input logic                      first,
    input logic                      sync_found,
    input logic                      sat,
    input logic signed [       15:0] phase_err,
    input logic        [TiStepW-1:0] window_ti,
    input logic        [        8:0] window_ms,

    input kg_chan_state_e                state_old,
    input logic                          synced_old,
    input logic            [TiStepW-1:0] ti_old,
    input logic                          issued,
    input kg_lock_misc_a_t               misc_a,
    input kg_lock_misc_b_t               misc_b,
    input kg_lock_misc_c_t               misc_c,
    input logic signed     [       15:0] pli_new,
    input logic signed     [       15:0] pli_sin_new,
    input logic                          steady,

    input logic cn0_ok,
    input logic faded,
    input logic [3:0] fade_run,
    input logic cn0_back,
    input logic [3:0] exit_run,
    input logic [7:0] exit_dwell,
    input logic exit_restart,
    input logic pli_ok,
    input logic [2*LockPhasorW-1:0] phasor,
    input logic jump,
    input logic doubt,
    input logic side_early,
    input logic side_late,
    input logic stress,
    input logic step_cn0_ok,
    input logic step_fast_ok,
    input logic fll_quiet,
    input logic [LockLevelW-1:0] level_target,
    input logic [LockLevelW-1:0] level_start,
    input logic restart_avg,
    input logic [2:0] avg_shift,

    input kg_band_e               cfg_band,
    input logic     [TiStepW-1:0] cfg_ti_target,
    input logic     [        7:0] cfg_coast_limit,
    input logic                   cfg_handover,
    input logic                   schedule_done,
    input logic                   partner_ready,

    output kg_chan_state_e                state_now,
    output kg_chan_state_e                state_new,
    output logic                          synced_new,
    output logic                          phase_lock_new,
    output logic            [TiStepW-1:0] ti_new,
    output kg_loop_mode_e                 mode_new,
    output logic                          slip,
    output logic                          good,
    output logic                          slew_sync,
    output logic                          slew_side,
    output logic                          want_job,
    output logic                          want_handover,
    output logic                          coast_flag,
    output logic                          sat_flag,
    output logic                          prompt_restart,
    output kg_lock_misc_a_t               misc_a_new,
    output kg_lock_misc_b_t               misc_b_new,
    output kg_lock_misc_c_t               misc_c_new
);

  localparam logic [LockHoldW-1:0] HoldFull = '1;
  localparam logic [LockHoldW-1:0] HoldFlag = 4'd5;

  // Secondary sync gives up after ten secondary periods (100 ms on both
  // bands). At 1 ms and 30 dB-Hz the pull-in lock test can pass before the
  // PLL holds the phase, so the limit leaves room for the rest of the pull-in
  // as well as for three full periods of fresh signs.
  localparam logic [LockMsW-1:0] SyncLimitMs = 16'd1000;

  localparam logic [2:0] LevelRiseRun = 3'd4;
  localparam logic [LockLevelW-1:0] LevelRunFrom = 4'd5;

  function automatic logic [LockCountW-1:0] bump(input logic [LockCountW-1:0] count);
    bump = (count == '1) ? count : count + 1'b1;
  endfunction

  // Event flags stay set until a later window ends more than 10 ms after the
  // last window with the event, so a 10 ms snapshot cannot fall between them
  function automatic logic [LockHoldW-1:0] hold_after(
      input logic event_seen, input logic [LockHoldW-1:0] hold, input logic [8:0] span_ms);
    if (event_seen) hold_after = HoldFull;
    else if (9'(hold) > span_ms) hold_after = hold - LockHoldW'(span_ms);
    else hold_after = '0;
  endfunction

  logic synced_now;
  logic locked;
  logic [TiStepW-1:0] ti_now;
  logic [TiStepW-1:0] ti_next;
  logic [LockCountW-1:0] avg_windows;
  logic settled;
  logic signed [LockPhasorW-1:0] phasor_re;
  logic signed [LockPhasorW-1:0] phasor_im;
  logic phase_out;
  logic side_suspect;
  logic turn_doubt;
  logic signed [LockTurnW-1:0] turn;
  logic handover_run;
  logic fll_used;
  logic coast_step;
  logic [LockRetryW-1:0] coast_dwell;

  assign {phasor_re, phasor_im} = phasor;

  // ---------------------------------------------------------------------------
  // Early terms, registered in the two cycles before the decision. Their
  // inputs hold from the condition stage to the end of the window.
  // ---------------------------------------------------------------------------

  logic [3:0] sector;
  logic [3:0] sector_q;
  logic [3:0] sector_step;
  logic signed [LockTurnW-1:0] turn_sum;
  logic signed [LockTurnW-1:0] turn_wrapped;
  logic turn_slip;
  logic [LockMsW-1:0] state_ms_sum;
  logic [7:0] coast_limit;
  logic [LockMsW-1:0] coast_limit_ms;
  logic [LockMsW-1:0] pullin_limit_ms;

  // The short phasor's sector steps are summed, a half turn being taken as
  // no step, and a sum of 270 degrees is a slip. The sum then drops by a full
  // turn, so noise must undo half a turn before it can count again.
  assign sector = kg_lock_sector(misc_c.short_re, misc_c.short_im);
  assign sector_step = sector_q - misc_c.turn[3:0];
  assign turn_sum = misc_c.turn + LockTurnW'($signed(sector_step == 4'd8 ? 4'd0 : sector_step));
  assign turn_slip = turn_sum >= LockTurnSlip || turn_sum <= -LockTurnSlip;
  assign turn_wrapped = !turn_slip ? turn_sum : turn_sum[LockTurnW-1] ? turn_sum + 6'sd16
      : turn_sum - 6'sd16;

  assign state_ms_sum = (misc_a.state_ms > LockMsW'(16'hFFFF) - LockMsW'(window_ms)) ? '1
      : misc_a.state_ms + LockMsW'(window_ms);
  assign coast_limit = (cfg_coast_limit != '0) ? cfg_coast_limit : coast_default;
  assign coast_limit_ms = LockMsW'(coast_limit) * LockMsW'(10);
  assign pullin_limit_ms = LockMsW'(pullin_limit) * LockMsW'(100);

  logic signed [LockTurnW-1:0] turn_q;
  logic turn_slip_q;
  logic phase_out_q;
  logic [LockMsW-1:0] state_ms_sum_q;
  logic pullin_over_q;
  logic sync_over_q;
  logic coast_over_q;
  logic [LockHoldW-1:0] coast_decay_q;
  logic [LockHoldW-1:0] sat_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_q <= '0;
      phase_out_q <= 1'b0;
      state_ms_sum_q <= '0;
      pullin_over_q <= 1'b0;
      sync_over_q <= 1'b0;
      coast_over_q <= 1'b0;
      coast_decay_q <= '0;
      sat_hold_q <= '0;
    end else if (early) begin
      sector_q <= sector;
      phase_out_q <= kg_lock_phasor_out(phasor_re, phasor_im);
      state_ms_sum_q <= state_ms_sum;
      pullin_over_q <= state_ms_sum >= pullin_limit_ms;
      sync_over_q <= state_ms_sum >= SyncLimitMs;
      coast_over_q <= state_ms_sum >= coast_limit_ms;
      coast_decay_q <= hold_after(1'b0, misc_b.coast_hold, window_ms);
      sat_hold_q <= hold_after(sat, misc_b.sat_hold, window_ms);
    end
  end

  // Turn count, from the sector registered in the early cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      turn_slip_q <= 1'b0;
    end else if (turn_stage) begin
      turn_q <= turn_wrapped;
      turn_slip_q <= turn_slip;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  assign state_now = fresh ? ChPullIn : state_old;
  assign synced_now = fresh ? 1'b0 : synced_old;
  assign ti_now = fresh ? '0 : ti_old;
  assign ti_next = (ti_now == 3'd7) ? ti_now : ti_now + 3'd1;
  assign locked = cn0_ok && pli_ok;

  // A run loaded by kg_handover pulls in on the PLL alone. Its carrier comes
  // from a phase-locked E1 channel and is well within the PLL's reach, while
  // at 1 ms the FLL's noise walks the frequency integrator by several hertz.
  // The fresh window takes the mark of the run's load, later windows keep it.
  assign handover_run = fresh ? cfg_handover : misc_b.handover;
  assign fll_used = (fll_quiet || cfg_band == BandE5a) && !handover_run;

  // A fade is judged only once the average holds min(2^s, 15) windows
  assign avg_windows = restart_avg ? 4'd1 : bump(misc_b.avg_count);
  assign settled = (avg_windows == '1) || (5'(avg_windows) >= (5'd1 << avg_shift));

  always_comb begin
    state_new = state_now;
    synced_new = synced_now;
    ti_new = ti_now;
    slip = 1'b0;
    slew_sync = 1'b0;
    slew_side = 1'b0;
    want_job = 1'b0;
    want_handover = 1'b0;
    misc_a_new = misc_a;
    misc_b_new = misc_b;
    misc_c_new = misc_c;
    misc_a_new.pli = pli_new;
    misc_b_new.pli_sin = pli_sin_new;
    misc_a_new.prev_phase = phase_err;
    misc_a_new.last_ti = window_ti;
    misc_a_new.state_ms = state_ms_sum_q;
    misc_b_new.prev_valid = 1'b1;
    misc_b_new.handover = handover_run;
    misc_b_new.reserved = '0;
    coast_step = 1'b0;
    prompt_restart = 1'b0;
    coast_dwell = (misc_b.retry_count == '1) ? '1 : misc_b.retry_count + 1'b1;
    misc_c_new.reserved = '0;
    misc_c_new.phasor_re = LockPhasorOne;
    misc_c_new.phasor_im = '0;
    misc_c_new.phase_out = 1'b0;
    misc_c_new.turn = LockTurnW'($signed(sector_q));
    phase_out = 1'b0;
    turn = '0;
    turn_doubt = 1'b0;
    misc_b_new.avg_count = avg_windows;
    misc_b_new.shift_count = bump(misc_b.shift_count);

    // Side peak (E1 only, while there is a signal to judge)
    if (cn0_ok && (side_early || side_late) && (state_now != ChCoast)
        && (state_now != ChReacq)) begin
      if (misc_a.side_count != '0 && misc_a.side_early == side_early) begin
        misc_a_new.side_count = bump(misc_a.side_count);
      end else begin
        misc_a_new.side_count = 4'd1;
        misc_a_new.side_early = side_early;
      end
    end else begin
      misc_a_new.side_count = '0;
    end

    unique case (state_now)
      ChPullIn: begin
        // Pull-in runs in two parts. With the FLL on, the lock counter counts
        // windows whose phase holds still (the PLI as a vector is long) near 0
        // or 180 degrees (the PLI passes its threshold), so the FLL stays on
        // while the two-quadrant PLL hangs near 90 degrees. The FLL is then
        // switched off and the counter starts again on phase lock.
        // The E5a FLL part also ends when its block schedule is done, because
        // at low window SNR the phasor vector never grows long enough.
        if (fll_used && !misc_b.fll_done) begin
          misc_a_new.lock_count = (cn0_ok && steady && pli_ok) ? bump(misc_a.lock_count) : '0;
          if (8'(misc_a_new.lock_count) >= lock_windows
              || (misc_a_new.lock_count == '1 && lock_windows > 8'd15) || schedule_done) begin
            misc_b_new.fll_done   = 1'b1;
            misc_a_new.lock_count = '0;
          end
        end else begin
          misc_a_new.lock_count = locked ? bump(misc_a.lock_count) : '0;
        end

        // A window opened by a first dump holds one sign, so a match on it
        // can only be the previous run's synced flag seen by kg_coh. Before
        // phase lock the signs may be those of a rotating phase, so a match
        // then is not trusted either.
        if (sync_found && !synced_now && !first && locked && (misc_b.fll_done || !fll_used)) begin
          slew_sync  = 1'b1;
          synced_new = 1'b1;
        end
        if ((misc_b.fll_done || !fll_used)
            && (8'(misc_a_new.lock_count) >= lock_windows
                || (misc_a_new.lock_count == '1 && lock_windows > 8'd15))) begin
          state_new = synced_new ? ChTrack : ChSecSync;
          misc_a_new.state_ms = '0;
          misc_a_new.lock_count = '0;
        end else if (pullin_over_q) begin
          state_new = ChReacq;
          misc_a_new.state_ms = '0;
        end
      end
      ChSecSync: begin
        if (sync_found) begin
          slew_sync = 1'b1;
          synced_new = 1'b1;
          state_new = ChTrack;
          misc_a_new.state_ms = '0;
          misc_a_new.lock_count = '0;
          misc_a_new.step_count = '0;
        end else if (sync_over_q || pullin_over_q) begin
          state_new = ChReacq;
          misc_a_new.state_ms = '0;
        end
      end
      ChTrack: begin
        // In track the lock counter holds the run of faded windows
        misc_a_new.lock_count = (faded && settled) ? bump(misc_a.lock_count) : '0;
        if (misc_a_new.lock_count >= fade_run) begin
          state_new = ChCoast;
          misc_a_new.state_ms = '0;
          misc_a_new.lock_count = '0;
          misc_b_new.retry_count = '0;
          misc_b_new.descended = 1'b0;
        end else begin
          // One slip per excursion of the averaged phase beyond 60 degrees,
          // and no good verdict until it is back
          phase_out = phase_out_q;
          misc_c_new.phasor_re = phasor_re;
          misc_c_new.phasor_im = phasor_im;
          misc_c_new.phase_out = phase_out;
          slip = (phase_out && !misc_c.phase_out) || jump;

          // The short phasor follows a slip that the signal completes within
          // a few windows, which the averaged one smooths away
          turn = turn_q;
          if (turn_slip_q) slip = 1'b1;
          misc_c_new.turn = turn;

          // A short phasor a quarter turn or more from its start may be a
          // slip under way, so the window is not good
          turn_doubt = turn >= LockTurnDoubt || turn <= -LockTurnDoubt;
          misc_b_new.stress_count = stress ? bump(misc_b.stress_count) : '0;
          if ((misc_b_new.stress_count >= stress_windows || ti_now > cfg_ti_target)
              && ti_now != '0) begin
            ti_new = ti_now - 3'd1;
            misc_a_new.step_count = '0;
            misc_b_new.stress_count = '0;
          end else if (ti_now < cfg_ti_target && pli_ok && step_cn0_ok
                       && (8'(misc_a.step_count) >= stepup_windows
                           || (step_fast_ok && !misc_b.climbed && misc_a.step_count != '0 && !slip))) begin
            ti_new = ti_next;
            misc_a_new.step_count = '0;
          end else begin
            misc_a_new.step_count = bump(misc_a.step_count);
          end
          if (misc_a_new.side_count != '0 && 8'(misc_a_new.side_count) >= side_windows) begin
            slew_side = 1'b1;
            misc_a_new.side_count = '0;
          end
        end
      end
      ChCoast: begin
        // In coast the lock counter holds the run of windows that show the
        // signal again
        misc_a_new.lock_count = cn0_back ? bump(misc_a.lock_count) : '0;
        if (misc_a_new.lock_count >= exit_run) begin
          state_new = ChTrack;
          slip = 1'b1;
          misc_a_new.state_ms = '0;
          misc_a_new.step_count = '0;
          misc_a_new.lock_count = '0;
          misc_b_new.descended = 1'b0;
        end else if (coast_over_q) begin
          state_new = ChReacq;
          misc_a_new.state_ms = '0;
          misc_b_new.retry_count = '0;
        end else if (exit_dwell != '0 && coast_dwell >= exit_dwell) begin
          // Step down a level to look for a weaker signal. Where the shift
          // grows, the prompt average restarts at the noise average, so that
          // its spread never exceeds that of the settled average.
          coast_step = 1'b1;
          misc_b_new.retry_count = '0;
          misc_b_new.descended = 1'b1;
          if (exit_restart) begin
            prompt_restart = 1'b1;
            misc_a_new.lock_count = '0;
          end
        end else begin
          misc_b_new.retry_count = coast_dwell;
        end
      end
      ChReacq: begin
        misc_b_new.retry_count = (misc_b.retry_count == '1) ? '1 : misc_b.retry_count + 1'b1;
      end
      default: ;
    endcase

    // The fast climb serves only the first approach to the target
    if (state_new == ChTrack && ti_new == cfg_ti_target) misc_b_new.climbed = 1'b1;

    // Side peaks before track move the code as well
    if ((state_now == ChPullIn || state_now == ChSecSync) && misc_a_new.side_count != '0
        && 8'(misc_a_new.side_count) >= side_windows && !slew_sync) begin
      slew_side = 1'b1;
      misc_a_new.side_count = '0;
    end

    // Level for the next window: it follows every window before track. In
    // track it moves one step per four windows toward the fourth window's
    // level, except that from level 5 up a rise needs four windows in a row
    // above it. Faded windows never lower it, so that a fade does not
    // weaken its own test. Each coasting window lowers it by one down to the
    // coast floor, so that the exit looks for a weaker signal as the coast
    // goes on, and the window that ends a coast may lower it to its own level.
    if (fresh || state_new == ChPullIn || state_new == ChSecSync) begin
      misc_b_new.level_hold  = level_target;
      misc_b_new.shift_count = '0;
    end else if (restart_avg) begin
      // A T_I change keeps the level that the last C/N0 gave, because the
      // restarted prompt average holds a single window
      misc_b_new.level_hold  = level_start;
      misc_b_new.shift_count = '0;
    end else if (state_now == ChCoast && state_new == ChTrack) begin
      misc_b_new.level_hold = (level_target < misc_b.level_hold) ? level_target : misc_b.level_hold;
      misc_b_new.shift_count = '0;
    end else if (coast_step) begin
      misc_b_new.level_hold  = misc_b.level_hold - 1'b1;
      misc_b_new.shift_count = '0;
    end else if (state_new == ChCoast || state_now == ChCoast) begin
      misc_b_new.level_hold  = misc_b.level_hold;
      misc_b_new.shift_count = '0;
    end else if (misc_b.level_hold < LevelRunFrom) begin
      if (misc_b.shift_count >= 4'd3) begin
        misc_b_new.shift_count = '0;
        if (level_target > misc_b.level_hold) begin
          misc_b_new.level_hold = misc_b.level_hold + 1'b1;
        end else if (level_target < misc_b.level_hold && !faded) begin
          misc_b_new.level_hold = misc_b.level_hold - 1'b1;
        end
      end
    end else if (level_target > misc_b.level_hold) begin
      // A rise into the levels judged on single windows needs a run of
      // windows above the level, because such a window often reads a level
      // above the signal. The counter's top bit marks such a run.
      misc_b_new.shift_count = misc_b.shift_count[3] ? misc_b.shift_count + 1'b1 : 4'b1001;
      if (misc_b_new.shift_count[2:0] >= LevelRiseRun) begin
        misc_b_new.level_hold  = misc_b.level_hold + 1'b1;
        misc_b_new.shift_count = '0;
      end
    end else begin
      misc_b_new.shift_count = misc_b.shift_count[3] ? 4'd1 : misc_b.shift_count + 1'b1;
      if (misc_b_new.shift_count >= 4'd4) begin
        misc_b_new.shift_count = '0;
        if (level_target < misc_b.level_hold && !faded) begin
          misc_b_new.level_hold = misc_b.level_hold - 1'b1;
        end
      end
    end

    // Reacquisition requests, sent again after retry_windows windows
    if (state_new == ChReacq && (!issued || misc_b.retry_count >= retry_windows)) begin
      if (cfg_band == BandE1) begin
        want_job = 1'b1;
        misc_b_new.retry_count = '0;
      end else if (partner_ready) begin
        want_handover = 1'b1;
        misc_b_new.retry_count = '0;
      end
    end

    // No jump test across a sync slew or a coast
    if (slew_sync || state_new == ChCoast) misc_b_new.prev_valid = 1'b0;

    phase_lock_new = locked && (state_new != ChCoast) && (state_new != ChReacq);

    // Verdict. A sync or side slew applies 2,048 ticks after this window, so
    // the window that orders it cannot vouch for a snapshot taken before
    // then. Windows with a side tap seen twice in a row may sit on a side
    // peak.
    side_suspect = slew_side || (misc_a_new.side_count > 4'd1);
    good = (state_new == ChTrack) && synced_new && phase_lock_new && !slip && !phase_out
        && !slew_sync && !side_suspect && !doubt && !turn_doubt;

    unique case (state_new)
      ChPullIn: mode_new = (fll_used && !misc_b_new.fll_done) ? LoopPullIn : LoopTrack;
      ChSecSync, ChTrack: mode_new = LoopTrack;
      ChCoast: mode_new = LoopCoast;
      default: mode_new = LoopHold;
    endcase

    // Sticky event flags
    misc_b_new.coast_hold = (mode_new == LoopCoast) ? HoldFull : coast_decay_q;
    misc_b_new.sat_hold = sat_hold_q;
    coast_flag = misc_b_new.coast_hold >= HoldFlag;
    sat_flag = misc_b_new.sat_hold >= HoldFlag;
  end

endmodule
