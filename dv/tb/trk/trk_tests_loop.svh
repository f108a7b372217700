// Tracking-loop acceptance cases: starts from an acquisition hand-off, E1 at
// every T_I, and the jitter sweep

  // First tick at which a channel was in track, per run
  longint track_tick[NumChan] = '{default: -1};

  task automatic note_track(input int chan);
    if (flags[chan].state == ChTrack && track_tick[chan] < 0) track_tick[chan] = trk_tick(chan);
  endtask

  // Starts as an aided search leaves them: code within a quarter chip and the
  // Doppler within a quarter of the verification spacing
  task automatic test_acq_start(input int seed);
    localparam int Cases = 8;
    real code_err[Cases] = '{0.25, -0.25, 0.2, -0.15, 0.1, -0.25, 0.25, 0.0};
    real freq_err[Cases] = '{10.0, -10.0, 5.0, -5.0, 0.5, 3.0, -3.0, 10.0};
    int phase_deg[Cases] = '{37, -120, 90, 180, -45, 10, 150, -80};
    for (int chan = 0; chan < Cases; chan++) begin
      setup_channel(chan, 1'b1, 2, 48.0, -2210.0, -0.8, freq_err[chan], code_err[chan], phase_deg[chan],
                    (seed * 7 + chan * 3) % 25, 2.0, 1.5, seed * 101 + chan);
    end
    run_all();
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
