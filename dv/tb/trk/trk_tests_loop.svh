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
