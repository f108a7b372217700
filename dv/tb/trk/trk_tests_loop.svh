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

  // Window means of the true phase error in track at the target step
  real jitter_series[NumChan][$];

  function automatic void jitter_window(input int chan, input real mean);
    jitter_series[chan].push_back(mean);
  endfunction

  // PLL jitter against the coherent-discriminator expression of the
  // reference thesis (section 3.6.2), sigma^2 = B_N (1 - B_N T_I / 2) / (C/N0),
  // at T_I of 20 ms and above. A point pools ChanPerPoint channels with their
  // own noise, each about its own mean. Window means are correlated through
  // the loop, so the confidence interval of the standard deviation uses the
  // effective count n / (1 + 2 sum rho_k) over the lags whose pooled
  // autocorrelation is still positive, up to 20.
  localparam int ChanPerPoint = 8;
  localparam int MaxLag = 20;

  function automatic real bandwidth_at(input int ti_ms);
    return ti_ms <= 40 ? 10.0 : (ti_ms == 60 ? 8.0 : (ti_ms == 80 ? 6.0 : 5.0));
  endfunction

  // +points=short runs one C/N0 per band and T_I, +points=full every 2.5 dB
  task automatic test_jitter_sweep(input int seed);
    string points;
    int ti_ms[5] = '{20, 40, 60, 80, 100};
    int ti_step_e1[5] = '{3, 4, 5, 6, 7};
    real cn0_full[7] = '{25.0, 27.5, 30.0, 32.5, 35.0, 37.5, 40.0};
    real cn0_ci_e5a[5] = '{25.0, 30.0, 35.0, 40.0, 27.5};
    real cn0_ci_e1[5] = '{40.0, 35.0, 30.0, 25.0, 32.5};
    int bands;
    int misses;
    int wide;
    if (!$value$plusargs("points=%s", points)) points = "short";
    if (!$value$plusargs("bands=%d", bands)) bands = 3;
    misses = 0;
    wide = 0;
    $display("TRK band cn0 ti_ms bn_hz chans windows eff_windows measured_deg expected_deg ratio ci_pct slips result");
    for (int band = 0; band < 2; band++) begin
      bit is_e1;
      is_e1 = band == 1;
      if (((bands >> band) & 1) == 0) continue;
      for (int ti = 0; ti < 5; ti++) begin
        real cn0_list[$];
        int windows_needed;
        real seconds;
        // The short set measures E1 at every T_I and E5a at 20 ms
        if (points == "full") foreach (cn0_full[k]) cn0_list.push_back(cn0_full[k]);
        else if (is_e1 || ti == 0) cn0_list.push_back(is_e1 ? cn0_ci_e1[ti] : cn0_ci_e5a[ti]);
        if (cn0_list.size() == 0) continue;

        // Short windows are more correlated, so they need more of them
        windows_needed = ti_ms[ti] <= 40 ? 4000 : 2400;
        seconds = 2.0 + real'(windows_needed) * real'(ti_ms[ti]) * 1e-3 / real'(ChanPerPoint);
        for (int point = 0; point < cn0_list.size(); point++) begin
          for (int k = 0; k < ChanPerPoint; k++) begin
            int chan;
            chan = point * ChanPerPoint + k;
            start_tick[chan] = trk_tick(chan) + 240_000;
            setup_channel(chan, is_e1, ti_step_e1[ti], 40.0, 2000.0, 0.0, 3.0, 0.05, 0, 0, seconds, 2.0,
                          seed * 1009 + band * 401 + ti * 53 + point * 11 + k);
            trk_level(chan, 1.5, cn0_list[point] - 40.0);
            jitter_series[chan].delete();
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
          int slips;
          bit clean;
          bit ok;
          sq = 0.0;
          count_all = 0;
          slips = 0;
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
            slips += slips_after(chan);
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
          expected = $sqrt(bandwidth_at(ti_ms[ti]) * (1.0 - 0.5 * bandwidth_at(ti_ms[ti]) * real'(ti_ms[ti]) * 1e-3)
                           / (10.0 ** ((cn0_list[point] - loss) / 10.0))) * 180.0 / 3.14159265358979;
          ratio = measured / expected;
          ok = clean && count_all > 0 && ratio >= 0.85 && ratio <= 1.15;
          $display("TRK %4s %5.1f %5d %5.1f %5d %7d %11.0f %12.2f %12.2f %5.3f %6.1f %5d %s", is_e1 ? "e1" : "e5a",
                   cn0_list[point], ti_ms[ti], bandwidth_at(ti_ms[ti]), ChanPerPoint, count_all, eff, measured,
                   expected, ratio, ci * 100.0, slips, ok ? (ci <= 0.05 ? "pass" : "pass-wide") : "MISS");
          if (!ok) misses++;
          if (ci > 0.05) wide++;
        end
        for (int chan = 0; chan < NumChan; chan++) stop_channel(chan);
      end
    end
    $display("TRK jitter points missed=%0d confidence_wider_than_5pct=%0d", misses, wide);
    if (misses != 0 || wide != 0) errors++;
  endtask
