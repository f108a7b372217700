// Tracking-loop acceptance cases: starts from an acquisition hand-off, E1 at
// every T_I, and the jitter sweep

  // Starts as an aided search leaves them: the code within a quarter chip
  // and the Doppler within a quarter of the verification spacing, which is a
  // quarter of the 2/(3 T) step, so 41.7 Hz at a 1 ms dwell. Every channel
  // must reach track with the right secondary index within TrackLimit.
  localparam real TrackLimit = 1.0;

  task automatic test_acq_start(input int seed, input int runs);
    localparam int Cases = 8;
    real code_err[Cases] = '{0.25, -0.25, 0.2, -0.2, 0.1, -0.1, 0.25, -0.25};
    real freq_err[Cases] = '{41.7, -41.7, 30.0, -30.0, 20.0, -10.0, -41.7, 41.7};
    real cn0[Cases] = '{40.0, 40.0, 45.0, 45.0, 48.0, 48.0, 40.0, 48.0};
    int phase_deg[Cases] = '{37, -120, 90, 180, -45, 10, 150, -80};
    longint track_tick[NumChan];
    int failures;
    int chan;
    failures = 0;
    for (int run = 0; run < runs; run++) begin
      for (int k = 0; k < Cases; k++) begin
        chan = run * Cases + k;
        setup_channel(chan, 1'b1, 2, cn0[k], -2210.0, -0.8, freq_err[k], code_err[k], phase_deg[k],
                      (seed + run * 7 + k * 3) % 25, 2.0, 1.5, (seed + run) * 101 + k);
        track_tick[chan] = -1;
      end
    end
    forever begin
      bit done;
      run_batch(done);
      if (done) break;
      for (chan = 0; chan < runs * Cases; chan++) begin
        if (running[chan] && flags[chan].state == ChTrack && track_tick[chan] < 0) begin
          track_tick[chan] = trk_tick(chan);
        end
      end
    end
    $display("TRK seed cn0 code_err freq_err_hz phase_deg track_s sec_moved expect_sec slews worst_deg reacq result");
    for (int run = 0; run < runs; run++) begin
      for (int k = 0; k < Cases; k++) begin
        bit ok;
        real track_s;
        int sec_moved;
        chan = run * Cases + k;
        track_s = track_tick[chan] < 0 ? -1.0 : real'(track_tick[chan] - start_tick[chan]) / TickHz;
        sec_moved = ((int'(last_sec_slew[chan]) % 25) + 25) % 25;
        ok = track_s >= 0.0 && track_s <= TrackLimit && flags[chan].synced && sec_moved == expect_sec[chan]
            && flags[chan].state == ChTrack && reacq_seen[chan] == 0 && worst_dev[chan] < 0.25
            && commands_clean(chan) && old_gen_cmds[chan] == 0;
        $display("TRK %4d %4.0f %8.2f %11.1f %9d %7.3f %9d %10d %5d %9.2f %5d %s", seed + run, cn0[k], code_err[k],
                 freq_err[k], phase_deg[k], track_s, sec_moved, expect_sec[chan], slew_count[chan],
                 cycles_to_deg(worst_dev[chan]), reacq_seen[chan], ok ? "pass" : "FAIL");
        if (!ok) failures++;
      end
    end
    for (chan = 0; chan < runs * Cases; chan++) report_commands(chan);
    if (failures != 0) errors++;
  endtask

  // E5a starts as a handover leaves them: the carrier from a phase-locked E1
  // channel, so within 1 Hz, at 45 and 48 dB-Hz, with the carrier phase 47 to
  // 60 degrees from the nearer lock point of the two-quadrant PLL. Every
  // channel must hold phase lock within HandoverLockLimit and then stay in
  // track with its secondary sync. Each run adds eight channels on their own
  // noise.
  localparam real HandoverLockLimit = 0.05;
  localparam real HandoverRunS = 0.6;
  localparam real HandoverSettleS = 0.3;

  int fll_windows[NumChan] = '{default: 0};

  always @(posedge clk) begin
    if (rst_n && lock_txn_valid && lock_txn_ready && lock_txn.mode == LoopPullIn) begin
      fll_windows[int'(lock_txn.disc.chan)] <= fll_windows[int'(lock_txn.disc.chan)] + 1;
    end
  end

  task automatic test_e5a_handover(input int seed, input int runs);
    localparam int Cases = 8;
    real cn0[Cases] = '{45.0, 45.0, 45.0, 45.0, 48.0, 48.0, 48.0, 48.0};
    real freq_err[Cases] = '{0.8, -0.8, 0.4, -0.4, 0.8, -0.8, 0.4, -0.4};
    int phase_deg[Cases] = '{60, -60, 121, -133, 59, -47, 120, -120};
    longint lock_tick[NumChan];
    longint track_tick[NumChan];
    int fll_base[NumChan];
    int failures;
    int chan;
    failures = 0;
    for (int run = 0; run < runs; run++) begin
      for (int k = 0; k < Cases; k++) begin
        chan = run * Cases + k;
        setup_channel(chan, 1'b0, 3, cn0[k], -1650.0, 0.0, freq_err[k], 0.02, phase_deg[k], 0, HandoverRunS,
                      HandoverSettleS, (seed + run * 7) * 101 + k);
        lock_tick[chan] = -1;
        track_tick[chan] = -1;
        fll_base[chan] = fll_windows[chan];
      end
    end
    forever begin
      bit done;
      run_batch(done);
      if (done) break;
      for (chan = 0; chan < runs * Cases; chan++) begin
        if (running[chan] && flags[chan].phase_lock && lock_tick[chan] < 0) lock_tick[chan] = trk_tick(chan);
        if (running[chan] && flags[chan].state == ChTrack && track_tick[chan] < 0) track_tick[chan] = trk_tick(chan);
      end
    end
    $display("TRK chan cn0 freq_err_hz phase_deg fll_windows lock_s track_s sync_s worst_deg rms_deg lost reacq result");
    for (int run = 0; run < runs; run++) begin
      for (int k = 0; k < Cases; k++) begin
        real lock_s;
        bit ok;
        chan = run * Cases + k;
        lock_s = lock_tick[chan] < 0 ? -1.0 : real'(lock_tick[chan] - start_tick[chan]) / TickHz;
        ok = lock_s >= 0.0 && lock_s <= HandoverLockLimit && track_tick[chan] >= 0 && flags[chan].synced
            && worst_dev[chan] < 0.25 && lost[chan] == 0 && reacq_seen[chan] == 0 && commands_clean(chan)
            && old_gen_cmds[chan] == 0 && count[chan] > 0;
        $display("TRK %4d %4.0f %11.1f %9d %11d %6.3f %7.3f %6.3f %9.2f %7.2f %4d %5d %s", chan, cn0[k], freq_err[k],
                 phase_deg[k], fll_windows[chan] - fll_base[chan], lock_s,
                 track_tick[chan] < 0 ? -1.0 : real'(track_tick[chan] - start_tick[chan]) / TickHz,
                 sync_tick[chan] < 0 ? -1.0 : real'(sync_tick[chan] - start_tick[chan]) / TickHz,
                 cycles_to_deg(worst_dev[chan]),
                 cycles_to_deg($sqrt(sum_sq[chan] / real'(count[chan] > 0 ? count[chan] : 1))), lost[chan],
                 reacq_seen[chan], ok ? "pass" : "FAIL");
        if (!ok) failures++;
      end
    end
    for (chan = 0; chan < runs * Cases; chan++) report_commands(chan);
    if (failures != 0) errors++;
  endtask

  // E5a channels started by the host as an aided search leaves them, with
  // the code a quarter chip and the carrier 41.7 Hz off, at 30 and 40 dB-Hz,
  // one channel per T_I target and sign pair. Every channel must reach track
  // with the right secondary index within TrackLimit.
  task automatic test_e5a_host_start(input int seed, input real seconds);
    localparam int Signs = 4;
    real code_err[Signs] = '{0.25, -0.25, 0.25, -0.25};
    real freq_err[Signs] = '{41.7, -41.7, -41.7, 41.7};
    real cn0_set[2] = '{30.0, 40.0};
    longint track_tick[NumChan];
    int cases;
    int failures;
    int chan;
    cases = NumChan < 64 ? NumChan : 64;
    failures = 0;
    host_starts = 1'b1;
    for (chan = 0; chan < cases; chan++) begin
      setup_channel(chan, 1'b0, chan % 8, cn0_set[(chan / 8) % 2], 2000.0, -0.8, freq_err[chan / 16],
                    code_err[chan / 16], (chan * 53) % 360 - 180, (seed * 37 + chan * 11) % 100, seconds,
                    seconds - 0.3, seed * 101 + chan);
      track_tick[chan] = -1;
    end
    forever begin
      bit done;
      run_batch(done);
      if (done) break;
      for (chan = 0; chan < cases; chan++) begin
        if (running[chan] && flags[chan].state == ChTrack && track_tick[chan] < 0) track_tick[chan] = trk_tick(chan);
      end
    end
    $display("TRK chan cn0 ti_ms code_err freq_err_hz fll_windows track_s sec_moved expect_sec freq_end_hz worst_deg reacq result");
    for (chan = 0; chan < cases; chan++) begin
      bit ok;
      real track_s;
      int sec_moved;
      track_s = track_tick[chan] < 0 ? -1.0 : real'(track_tick[chan] - start_tick[chan]) / TickHz;
      sec_moved = ((int'(last_sec_slew[chan]) % 100) + 100) % 100;
      ok = track_s >= 0.0 && track_s <= TrackLimit && flags[chan].synced && sec_moved == expect_sec[chan]
          && flags[chan].state == ChTrack && reacq_seen[chan] == 0 && worst_dev[chan] < 0.25
          && commands_clean(chan) && old_gen_cmds[chan] == 0;
      $display("TRK %4d %4.0f %5d %8.2f %11.1f %11d %7.3f %9d %10d %11.2f %9.2f %5d %s", chan,
               cn0_set[(chan / 8) % 2], TiMs[chan % 8], code_err[chan / 16], freq_err[chan / 16], fll_windows[chan],
               track_s, sec_moved, expect_sec[chan], trk_freq_err(chan), cycles_to_deg(worst_dev[chan]),
               reacq_seen[chan], ok ? "pass" : "FAIL");
      if (!ok) failures++;
    end
    for (chan = 0; chan < cases; chan++) report_commands(chan);
    $display("TRK e5a_host_start channels=%0d failing=%0d", cases, failures);
    if (failures != 0) errors++;
  endtask

  // Secondary sync that cannot succeed. The testbench holds the carrier rate
  // of E5a channels 0 and 2 at 10 Hz above and below the signal in place of
  // the loop's, so the phase turns once per secondary period and no rotation
  // matches. Each channel must leave secondary sync within SyncLimitS for
  // reacquisition and ask its partner (an E1 channel tracking the same
  // signal) for a handover. The testbench answers the request with a load
  // 0.5 Hz off, released from the hold, which must reach track with its
  // secondary sync within TrackLimit.
  localparam real SyncLimitS = 1.0;

  task automatic test_sync_limit(input int seed);
    localparam int Cases = 4;
    localparam real Doppler = 1500.0;
    bit is_e1[Cases] = '{1'b0, 1'b1, 1'b0, 1'b1};
    real held_hz[Cases] = '{10.0, 0.0, -10.0, 0.0};
    longint sync_from[Cases];
    longint sync_to[Cases];
    kg_chan_state_e left_to[Cases];
    bit reloaded[Cases];
    longint reload_tick[Cases];
    longint track_tick[Cases];
    int failures;
    failures = 0;
    for (int chan = 0; chan < Cases; chan++) begin
      hold_rate[chan] = !is_e1[chan];
      hold_word[chan] = int'((Doppler + held_hz[chan]) * 4294967296.0 / TickHz);
      setup_channel(chan, is_e1[chan], 3, 40.0, Doppler, 0.0, is_e1[chan] ? 3.0 : held_hz[chan], 0.05, 0, 0, 3.0,
                    2.5, seed * 307 + chan);
      sync_from[chan] = -1;
      sync_to[chan] = -1;
      left_to[chan] = ChIdle;
      reloaded[chan] = 1'b0;
      reload_tick[chan] = -1;
      track_tick[chan] = -1;
    end
    forever begin
      bit done;
      run_batch(done);
      if (done) break;
      for (int chan = 0; chan < Cases; chan += 2) begin
        kg_chan_state_e state;
        state = flags[chan].state;
        if (!reloaded[chan]) begin
          if (state == ChSecSync && sync_from[chan] < 0) sync_from[chan] = trk_tick(chan);
          if (state != ChSecSync && sync_from[chan] >= 0 && sync_to[chan] < 0) begin
            sync_to[chan] = trk_tick(chan);
            left_to[chan] = state;
          end
          if (state == ChReacq && handover_asked[chan]) begin
            hold_rate[chan] = 1'b0;
            start_tick[chan] = trk_tick(chan) + 240_000;
            setup_channel(chan, 1'b0, 3, 40.0, Doppler, 0.0, 0.5, 0.05, 0, 0, 1.5, 1.2, seed * 311 + chan);
            reloaded[chan] = 1'b1;
            reload_tick[chan] = start_tick[chan];
          end
        end else if (state == ChTrack && flags[chan].synced && track_tick[chan] < 0) begin
          track_tick[chan] = trk_tick(chan);
        end
      end
    end
    $display("TRK chan held_hz sync_entry_s sync_s left_to reloaded_s track_after_s sec_moved expect_sec result");
    for (int chan = 0; chan < Cases; chan += 2) begin
      bit ok;
      real in_sync;
      real track_after;
      int sec_moved;
      in_sync = (sync_from[chan] < 0 || sync_to[chan] < 0) ? -1.0 : real'(sync_to[chan] - sync_from[chan]) / TickHz;
      track_after = track_tick[chan] < 0 ? -1.0 : real'(track_tick[chan] - reload_tick[chan]) / TickHz;
      sec_moved = ((int'(last_sec_slew[chan]) % 100) + 100) % 100;
      ok = in_sync >= 0.0 && in_sync <= SyncLimitS + 0.002 && left_to[chan] == ChReacq && reloaded[chan]
          && track_after >= 0.0 && track_after <= TrackLimit && flags[chan].state == ChTrack && flags[chan].synced
          && sec_moved == expect_sec[chan] && commands_clean(chan) && old_gen_cmds[chan] == 0;
      $display("TRK %4d %7.1f %12.3f %6.3f %7d %10.3f %13.3f %9d %10d %s", chan, held_hz[chan],
               sync_from[chan] < 0 ? -1.0 : real'(sync_from[chan]) / TickHz,
               in_sync, left_to[chan], reload_tick[chan] < 0 ? -1.0 : real'(reload_tick[chan]) / TickHz, track_after,
               sec_moved, expect_sec[chan], ok ? "pass" : "FAIL");
      if (!ok) failures++;
    end
    for (int chan = 0; chan < Cases; chan++) report_commands(chan);
    if (failures != 0) errors++;
  endtask

  localparam int E1TiMs[8] = '{4, 4, 12, 20, 40, 60, 80, 100};

  // Use case 1 acceptance on E1-C with the VEMLE DLL: one channel per T_I step
  // and noise seed, so several seeds share one run
  task automatic test_e1_ti(input int seed, input real seconds, input int runs);
    int failures;
    int chan;
    failures = 0;
    for (int run = 0; run < runs; run++) begin
      for (int step = 0; step < 8; step++) begin
        chan = run * 8 + step;
        setup_channel(chan, 1'b1, step, 30.0, 2000.0, -0.8, 3.0, 0.05, 0, 0, seconds, 1.5,
                      (seed + run) * 101 + step);
      end
    end
    run_all();
    $display("TRK seed ti_ms target reached t_reach_s sync_s worst_deg rms_deg lost off_target coasts reacq flagged_slips result");
    for (int run = 0; run < runs; run++) begin
      for (int step = 0; step < 8; step++) begin
        bit hold;
        chan = run * 8 + step;
        hold = worst_dev[chan] < 0.25 && lost[chan] == 0 && off_target[chan] == 0 && reacq_seen[chan] == 0
            && commands_clean(chan) && old_gen_cmds[chan] == 0 && rate_count[chan] > 0 && count[chan] > 0;
        $display("TRK %4d %6d %6d %7d %9.3f %6.3f %9.2f %7.2f %4d %10d %6d %5d %13d %s", seed + run, E1TiMs[step],
                 target[chan], flags[chan].ti_step,
                 ti_reached_tick[chan] < 0 ? -1.0 : real'(ti_reached_tick[chan] - start_tick[chan]) / TickHz,
                 sync_tick[chan] < 0 ? -1.0 : real'(sync_tick[chan] - start_tick[chan]) / TickHz,
                 cycles_to_deg(worst_dev[chan]),
                 cycles_to_deg($sqrt(sum_sq[chan] / real'(count[chan] > 0 ? count[chan] : 1))), lost[chan],
                 off_target[chan], coasts[chan], reacq_seen[chan], slips_after(chan), hold ? "hold" : "LOST");
        if (!hold) failures++;
      end
    end
    for (chan = 0; chan < runs * 8; chan++) report_commands(chan);
    if (failures != 0) errors++;
  endtask

  import "DPI-C" function void trk_ideal_code(input int chan, input int on);

  // Window means of the true phase error in track at the target step, with
  // the code error at the window's last epoch
  real jitter_series[NumChan][$];
  real jitter_code_sq[NumChan];
  int window_trace = 0;

  // Discriminator phase and loop mode of each channel's latest window
  real last_disc_phase[NumChan];
  kg_loop_mode_e last_loop_mode[NumChan];

  always @(posedge clk) begin
    if (rst_n && lock_txn_valid && lock_txn_ready) begin
      last_disc_phase[int'(lock_txn.disc.chan)] <= real'(lock_txn.disc.phase_err) / 65536.0;
      last_loop_mode[int'(lock_txn.disc.chan)] <= lock_txn.mode;
    end
  end

  function automatic void jitter_window(input int chan, input real mean);
    real code;
    code = trk_code_err(chan);
    jitter_series[chan].push_back(mean);
    jitter_code_sq[chan] += code * code;
    if (window_trace != 0) begin
      $display("WIN %0d %0d %0d %.7f %.7f %.6f %0d", chan, chan_cfg[chan].band == BandE1, target[chan], mean,
               last_disc_phase[chan], code, last_loop_mode[chan]);
    end
  endfunction

  // PLL jitter against the coherent-discriminator expression of the
  // reference thesis (section 3.6.2), sigma^2 = B_N (1 - B_N T_I / 2) / (C/N0),
  // at T_I of 20 ms and above. Points below 20 ms (full set only) are printed
  // against the dot-product expression of the same section for information.
  // A point pools ChanPerPoint channels with their own noise, each about its
  // own mean. Window means are correlated through the loop, so the confidence
  // interval of the standard deviation uses the effective count
  // n / (1 + 2 sum rho_k) over the lags whose pooled autocorrelation is still
  // positive, up to 20.
  localparam int ChanPerPoint = 8;
  localparam int MaxLag = 20;
  localparam int SweepSteps = 8;

  function automatic real bandwidth_at(input int ti_ms);
    return ti_ms <= 40 ? 10.0 : (ti_ms == 60 ? 8.0 : (ti_ms == 80 ? 6.0 : 5.0));
  endfunction

  // +points=short runs one C/N0 per band and T_I of 20 ms and above, +points=full
  // every 2.5 dB at every T_I. +ti_ms=N keeps one T_I, +ideal_code=1 correlates
  // the signal as if the code were exact and +window_trace=1 prints every
  // measured window (diagnostics).
  task automatic test_jitter_sweep(input int seed);
    string points;
    int ti_ms_e1[SweepSteps] = '{4, 4, 12, 20, 40, 60, 80, 100};
    int ti_ms_e5a[SweepSteps] = '{1, 4, 10, 20, 40, 60, 80, 100};
    real cn0_full[7] = '{25.0, 27.5, 30.0, 32.5, 35.0, 37.5, 40.0};
    real cn0_ci_e5a[SweepSteps] = '{0.0, 0.0, 0.0, 25.0, 30.0, 35.0, 40.0, 27.5};
    real cn0_ci_e1[SweepSteps] = '{0.0, 0.0, 0.0, 40.0, 35.0, 30.0, 25.0, 32.5};
    int bands;
    int only_ti;
    int ideal_code;
    int misses;
    int wide;
    if (!$value$plusargs("points=%s", points)) points = "short";
    if (!$value$plusargs("bands=%d", bands)) bands = 3;
    if (!$value$plusargs("ti_ms=%d", only_ti)) only_ti = 0;
    if (!$value$plusargs("ideal_code=%d", ideal_code)) ideal_code = 0;
    if (!$value$plusargs("window_trace=%d", window_trace)) window_trace = 0;
    misses = 0;
    wide = 0;
    $display("TRK band cn0 ti_ms bn_hz chans windows eff_windows measured_deg expected_deg ratio ci_pct slips coasts lost_epochs code_rms_chip reference result");
    for (int band = 0; band < 2; band++) begin
      bit is_e1;
      is_e1 = band == 1;
      if (((bands >> band) & 1) == 0) continue;
      for (int step = 0; step < SweepSteps; step++) begin
        real cn0_list[$];
        int windows_needed;
        real seconds;
        int ti_ms;
        bit coherent;
        ti_ms = is_e1 ? ti_ms_e1[step] : ti_ms_e5a[step];
        coherent = ti_ms >= 20;

        // E1 step 0 is the same 4 ms as step 1, so only step 1 is measured.
        // The short set measures E1 at every T_I of 20 ms and above and E5a
        // at 20 ms.
        if (is_e1 && step == 0) continue;
        if (only_ti != 0 && ti_ms != only_ti) continue;
        if (points == "full") foreach (cn0_full[k]) cn0_list.push_back(cn0_full[k]);
        else if (coherent && (is_e1 || ti_ms == 20)) cn0_list.push_back(is_e1 ? cn0_ci_e1[step] : cn0_ci_e5a[step]);
        if (cn0_list.size() == 0) continue;

        // Short windows are more correlated, so they need more of them
        windows_needed = ti_ms <= 40 ? 4000 : 2400;
        seconds = 2.0 + real'(windows_needed) * real'(ti_ms) * 1e-3 / real'(ChanPerPoint);
        for (int point = 0; point < cn0_list.size(); point++) begin
          for (int k = 0; k < ChanPerPoint; k++) begin
            int chan;
            chan = point * ChanPerPoint + k;
            start_tick[chan] = trk_tick(chan) + 240_000;
            setup_channel(chan, is_e1, step, 40.0, 2000.0, 0.0, 3.0, 0.05, 0, 0, seconds, 2.0,
                          seed * 1009 + band * 401 + step * 53 + point * 11 + k);
            trk_level(chan, 1.5, cn0_list[point] - 40.0);
            trk_ideal_code(chan, ideal_code);
            jitter_series[chan].delete();
            jitter_code_sq[chan] = 0.0;
          end
        end
        run_all();
        for (int point = 0; point < cn0_list.size(); point++) begin
          real sq;
          int count_all;
          real lag_sum[MaxLag + 1];
          int lag_count[MaxLag + 1];
          real rho_sum;
          real measured;
          real expected;
          real ratio;
          real eff;
          real ci;
          real loss;
          real bn;
          real cn0;
          real code_sq;
          int slips;
          int coast_count;
          int lost_count;
          bit clean;
          bit ok;
          sq = 0.0;
          count_all = 0;
          slips = 0;
          coast_count = 0;
          lost_count = 0;
          code_sq = 0.0;
          clean = 1'b1;
          for (int lag = 0; lag <= MaxLag; lag++) begin
            lag_sum[lag] = 0.0;
            lag_count[lag] = 0;
          end
          for (int k = 0; k < ChanPerPoint; k++) begin
            int chan;
            real mean;
            chan = point * ChanPerPoint + k;
            mean = 0.0;
            foreach (jitter_series[chan][w]) mean += jitter_series[chan][w];
            if (jitter_series[chan].size() > 0) mean /= real'(jitter_series[chan].size());
            foreach (jitter_series[chan][w]) begin
              for (int lag = 0; lag <= MaxLag && w + lag < jitter_series[chan].size(); lag++) begin
                lag_sum[lag] += (jitter_series[chan][w] - mean) * (jitter_series[chan][w+lag] - mean);
                lag_count[lag]++;
              end
            end
            count_all += jitter_series[chan].size() - 1;
            code_sq += jitter_code_sq[chan];
            slips += slips_after(chan);
            coast_count += coasts[chan];
            lost_count += lost[chan];
            if (reacq_seen[chan] != 0 || worst_dev[chan] >= 0.25 || !commands_clean(chan)) clean = 1'b0;
          end
          sq = lag_count[0] > 0 ? lag_sum[0] / real'(count_all > 0 ? count_all : 1) : 0.0;
          rho_sum = 0.0;
          for (int lag = 1; lag <= MaxLag; lag++) begin
            real rho;
            if (lag_count[lag] == 0 || lag_sum[0] <= 0.0) break;
            rho = (lag_sum[lag] / real'(lag_count[lag])) / (lag_sum[0] / real'(lag_count[0]));
            if (rho <= 0.0) break;
            rho_sum += rho;
          end
          eff = real'(count_all) / (1.0 + 2.0 * rho_sum);
          ci = eff > 1.0 ? 1.96 / $sqrt(2.0 * eff) : 1.0;
          measured = $sqrt(sq) * 360.0;
          loss = is_e1 ? 0.5 : 1.0;
          bn = bandwidth_at(ti_ms);
          cn0 = 10.0 ** ((cn0_list[point] - loss) / 10.0);
          expected = bn * (1.0 - 0.5 * bn * real'(ti_ms) * 1e-3) / cn0;
          if (!coherent) expected *= 1.0 + 1.0 / (2.0 * cn0 * real'(ti_ms) * 1e-3);
          expected = $sqrt(expected) * 180.0 / 3.14159265358979;
          ratio = measured / expected;
          ok = clean && count_all > 0 && ratio >= 0.85 && ratio <= 1.15;
          $display("TRK %4s %5.1f %5d %5.1f %5d %7d %11.0f %12.2f %12.2f %5.3f %6.1f %5d %6d %11d %13.4f %9s %s",
                   is_e1 ? "e1" : "e5a", cn0_list[point], ti_ms, bn, ChanPerPoint, count_all, eff, measured,
                   expected, ratio, ci * 100.0, slips, coast_count, lost_count,
                   $sqrt(code_sq / real'(count_all > 0 ? count_all : 1)), coherent ? "coherent" : "dot",
                   !coherent ? "info" : (ok ? (ci <= 0.05 ? "pass" : "pass-wide") : "MISS"));
          if (coherent && !ok) misses++;
          if (coherent && ci > 0.05) wide++;
        end
        for (int chan = 0; chan < NumChan; chan++) stop_channel(chan);
      end
    end
    $display("TRK jitter points missed=%0d confidence_wider_than_5pct=%0d", misses, wide);
    if (ideal_code != 0) begin
      $display("TRK diagnostic run with the code error removed from the signal, not a result");
      errors++;
    end
    if (misses != 0 || wide != 0) errors++;
  endtask

  // Carrier phase bias in track. Each channel's window means of the true
  // phase error and its reported C/N0 are summed per T_I step, once for the
  // windows before settle_tick (pull-in and the climb, printed only) and once
  // for those after it. The settled mean must stay within BiasLimitDeg at high
  // C/N0, where the thermal jitter of a window is a degree or two.
  localparam real BiasLimitDeg = 3.0;
  localparam int NumSteps = 8;

  typedef struct {
    real truth_sum;
    real truth_sq;
    real disc_sum;
    real cn0_sum;
    real cn0_sq;
    int count;
  } bias_sum_t;

  real bias_cn0_truth;
  bias_sum_t bias_climb[NumChan][NumSteps];
  bias_sum_t bias_settled[NumChan][NumSteps];

  function automatic void bias_add(ref bias_sum_t sum, input real mean, input real disc, input real cn0);
    sum.truth_sum += mean;
    sum.truth_sq += mean * mean;
    sum.disc_sum += disc;
    sum.cn0_sum += cn0;
    sum.cn0_sq += cn0 * cn0;
    sum.count++;
  endfunction

  // The reported C/N0 is averaged over runs of BlockWindows settled windows
  // at the target step (about 150 ms at 12 ms), the span of a few records
  localparam int BlockWindows = 12;
  real block_sum[NumChan];
  int block_len[NumChan];
  real block_worst;
  int blocks;
  int blocks_high;

  function automatic void bias_window(input int chan, input real mean, input int step, input bit in_track);
    real cn0;
    cn0 = real'(flags[chan].cn0) / 256.0;
    if (in_track && trk_tick(chan) >= settle_tick[chan] && step == target[chan]) begin
      block_sum[chan] += cn0 - bias_cn0_truth;
      block_len[chan]++;
      if (block_len[chan] == BlockWindows) begin
        real block_mean;
        block_mean = block_sum[chan] / real'(BlockWindows);
        blocks++;
        if (block_mean >= 1.0) blocks_high++;
        if (block_mean > block_worst) block_worst = block_mean;
        block_sum[chan] = 0.0;
        block_len[chan] = 0;
      end
    end
    if (window_trace != 0) begin
      $display("WIN %0d %.4f %0d %0d %0d %.3f %.3f %.3f %.2f", chan,
               real'(trk_tick(chan) - start_tick[chan]) / TickHz, in_track, step, last_loop_mode[chan],
               mean * 360.0, last_disc_phase[chan] * 360.0, trk_freq_err(chan), cn0);
    end
    if (!in_track) return;
    if (trk_tick(chan) < settle_tick[chan]) bias_add(bias_climb[chan][step], mean, last_disc_phase[chan], cn0);
    else bias_add(bias_settled[chan][step], mean, last_disc_phase[chan], cn0);
  endfunction

  // One line per T_I step, pooled over the channels. The C/N0 error is taken
  // against the model's C/N0 after its correlation loss.
  task automatic bias_report(input string phase, input string band, input real cn0_truth, ref bias_sum_t
                             sums[NumChan][NumSteps], input int check_step, output int misses);
    misses = 0;
    for (int step = 0; step < NumSteps; step++) begin
      bias_sum_t pool;
      real n;
      real mean;
      real worst;
      pool = '{0.0, 0.0, 0.0, 0.0, 0.0, 0};
      worst = 0.0;
      for (int chan = 0; chan < NumChan; chan++) begin
        if (sums[chan][step].count == 0) continue;
        pool.truth_sum += sums[chan][step].truth_sum;
        pool.truth_sq += sums[chan][step].truth_sq;
        pool.disc_sum += sums[chan][step].disc_sum;
        pool.cn0_sum += sums[chan][step].cn0_sum;
        pool.cn0_sq += sums[chan][step].cn0_sq;
        pool.count += sums[chan][step].count;
        mean = sums[chan][step].truth_sum / real'(sums[chan][step].count) * 360.0;
        if ((mean < 0.0 ? -mean : mean) > (worst < 0.0 ? -worst : worst)) worst = mean;
      end
      if (pool.count == 0) continue;
      n = real'(pool.count);
      mean = pool.truth_sum / n * 360.0;
      $display("TRK %7s %4s %5.1f %7d %7d %14.2f %13.2f %15.2f %13.2f %8.2f %10.2f %9.2f %s", phase, band,
               cn0_truth, step, pool.count, mean,
               $sqrt(pool.truth_sq / n - pool.truth_sum * pool.truth_sum / (n * n)) * 360.0, worst,
               pool.disc_sum / n * 360.0, pool.cn0_sum / n, pool.cn0_sum / n - cn0_truth,
               $sqrt(pool.cn0_sq / n - pool.cn0_sum * pool.cn0_sum / (n * n)),
               step != check_step ? "info" : ((mean < 0.0 ? -mean : mean) <= BiasLimitDeg ? "pass" : "MISS"));
      if (step == check_step && (mean < 0.0 ? -mean : mean) > BiasLimitDeg) misses++;
    end
  endtask

  // Every channel starts 3 Hz off at a constant Doppler and climbs to its
  // target step. +band=e1|e5a, +cn0=dB-Hz, +ti_step=target, +settle=seconds,
  // +freq_err=Hz (start error), +window_trace=1 prints every window.
  task automatic test_bias(input int seed, input real seconds);
    string band;
    real cn0;
    real settle;
    real freq_err;
    real loss;
    int ti_target;
    int misses;
    int unused;
    int clean;
    bit is_e1;
    if (!$value$plusargs("band=%s", band)) band = "e1";
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 48.0;
    if (!$value$plusargs("ti_step=%d", ti_target)) ti_target = 7;
    if (!$value$plusargs("settle=%f", settle)) settle = 2.0;
    if (!$value$plusargs("freq_err=%f", freq_err)) freq_err = 3.0;
    if (!$value$plusargs("window_trace=%d", window_trace)) window_trace = 0;
    is_e1 = band == "e1";
    loss = is_e1 ? 0.5 : 1.0;
    bias_cn0_truth = cn0 - loss;
    block_worst = -99.0;
    blocks = 0;
    blocks_high = 0;
    for (int chan = 0; chan < NumChan; chan++) begin
      setup_channel(chan, is_e1, ti_target, cn0, -2210.0, 0.0, freq_err, 0.05, 0, 0, seconds, settle,
                    seed * 101 + chan);
      for (int step = 0; step < NumSteps; step++) begin
        bias_climb[chan][step] = '{0.0, 0.0, 0.0, 0.0, 0.0, 0};
        bias_settled[chan][step] = '{0.0, 0.0, 0.0, 0.0, 0.0, 0};
      end
      block_sum[chan] = 0.0;
      block_len[chan] = 0;
    end
    bias_trace = 1;
    run_all();
    bias_trace = 0;
    $display("TRK phase band cn0 ti_step windows truth_mean_deg truth_std_deg worst_chan_deg disc_mean_deg cn0_mean cn0_err_db cn0_sd_db result");
    bias_report("climb", band, cn0 - loss, bias_climb, -1, unused);
    bias_report("settled", band, cn0 - loss, bias_settled, ti_target, misses);
    clean = 0;
    for (int chan = 0; chan < NumChan; chan++) begin
      if (reacq_seen[chan] == 0 && worst_dev[chan] < 0.25 && commands_clean(chan)
          && bias_settled[chan][ti_target].count > 0) begin
        clean++;
      end
    end
    $display("TRK cn0 blocks_of_%0d_windows=%0d at_least_1db_high=%0d worst_block_db=%.2f", BlockWindows, blocks,
             blocks_high, block_worst);
    $display("TRK bias limit_deg=%.1f misses=%0d clean_channels=%0d of %0d", BiasLimitDeg, misses, clean, NumChan);
    if (misses != 0 || clean != NumChan) errors++;
  endtask
