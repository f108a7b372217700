// Dump-level tests of slips, side peaks, the sync verdict and scintillation

import "DPI-C" function void trk_scint(input int chan, input longint start_tick, input real at_s, input real seconds,
                                       input real s4, input real sigma_phi, input real tau_s, input int seed);
import "DPI-C" function void trk_phase_event(input int chan, input longint start_tick, input real at_s,
                                             input real cycles, input real span_s);
import "DPI-C" function real trk_scint_s4(input int chan);
import "DPI-C" function real trk_scint_sigma_phi(input int chan);

localparam longint SnapTicks = 240_000;
localparam real SixtyDeg = 1.0 / 6.0;

// Verdicts and slews of every channel, in arrival order
longint verdict_tick[NumChan][$];
bit verdict_good[NumChan][$];
bit verdict_slip[NumChan][$];
longint side_slew_tick[NumChan];
logic signed [PhaseW-1:0] side_slew_value[NumChan];
int side_slews[NumChan];
longint sync_slew_tick[NumChan][$];

// 10 ms snapshots: flags at the snapshot and the truth phase error
longint snap_tick[NumChan][$];
bit snap_flags_ok[NumChan][$];
kg_lock_flags_t snap_flags[NumChan][$];
real snap_err[NumChan][$];
real snap_code[NumChan][$];
real snap_freq[NumChan][$];

always @(posedge clk) begin
  if (rst_n && verdict_valid) begin
    automatic int chan = int'(verdict.chan);
    if (verdict.gen == chan_gen[chan]) begin
      verdict_tick[chan].push_back(extend_tick(chan, verdict.tick));
      verdict_good[chan].push_back(verdict.good);
      verdict_slip[chan].push_back(verdict.slip);
    end
  end
  if (rst_n && lock_cmd_valid && lock_cmd.op == CmdSlew && lock_cmd.gen == chan_gen[int'(lock_cmd.chan)]) begin
    automatic int chan = int'(lock_cmd.chan);
    if (lock_cmd.code_slew != 0) begin
      side_slews[chan] <= side_slews[chan] + 1;
      side_slew_tick[chan] <= extend_tick(chan, lock_cmd.apply_tick);
      side_slew_value[chan] <= lock_cmd.code_slew;
    end else begin
      sync_slew_tick[chan].push_back(extend_tick(chan, lock_cmd.apply_tick));
    end
  end
end

task automatic integrity_clear(input int chan);
  verdict_tick[chan].delete();
  verdict_good[chan].delete();
  verdict_slip[chan].delete();
  sync_slew_tick[chan].delete();
  snap_tick[chan].delete();
  snap_flags_ok[chan].delete();
  snap_flags[chan].delete();
  snap_err[chan].delete();
  snap_code[chan].delete();
  snap_freq[chan].delete();
  side_slews[chan] = 0;
  side_slew_tick[chan] = -1;
  side_slew_value[chan] = '0;
endtask

// Runs every channel to its end and takes a snapshot at every 10 ms tick of
// the grid. The flags are those after the last window judged before the
// snapshot, and the truth error is interpolated between the epoch ends
// around it.
task automatic integrity_run();
  bit done;
  longint tick_before[NumChan];
  real err_before[NumChan];
  kg_lock_flags_t flags_before[NumChan];
  bit coast_before[NumChan];
  for (int chan = 0; chan < NumChan; chan++) coast_before[chan] = 1'b0;
  forever begin
    for (int chan = 0; chan < NumChan; chan++) begin
      tick_before[chan] = trk_tick(chan);
      err_before[chan] = trk_phase_unwrapped(chan);
      flags_before[chan] = flags[chan];
    end
    run_batch(done);
    if (done) break;
    mp_after_batch();
    loss_after_batch();
    for (int chan = 0; chan < NumChan; chan++) begin
      longint tick_after;
      longint snap;
      if (!running[chan]) continue;
      tick_after = trk_tick(chan);
      if (tick_after == tick_before[chan]) continue;
      snap = (tick_before[chan] / SnapTicks + 1) * SnapTicks;
      while (snap <= tick_after) begin
        real share;
        real err;
        kg_lock_flags_t f;
        share = real'(snap - tick_before[chan]) / real'(tick_after - tick_before[chan]);
        err = err_before[chan] + share * (trk_phase_unwrapped(chan) - err_before[chan]);
        f = flags_before[chan];
        snap_tick[chan].push_back(snap);
        snap_flags[chan].push_back(f);
        snap_flags_ok[chan].push_back(f.state == ChTrack && f.phase_lock && f.synced && !f.coast_seen
                                      && !f.sat_seen && !coast_before[chan]);
        snap_err[chan].push_back(err);
        snap_code[chan].push_back(trk_code_err(chan));
        snap_freq[chan].push_back(trk_freq_err(chan));
        coast_before[chan] = f.coast_seen || f.state == ChCoast;
        snap += SnapTicks;
      end
    end
  end
endtask

// Verdict part of a snapshot's validity: every window ending after the
// previous snapshot, up to the first ending at or tick_after this one, and the
// one tick_after that, must be good. Unresolved when those windows are not all in.
function automatic bit verdicts_good(input int chan, input longint snap, input longint previous,
                                     output bit resolved);
  bit good;
  int after_count;
  good = 1'b1;
  after_count = 0;
  resolved = 1'b0;
  for (int index = 0; index < verdict_tick[chan].size(); index++) begin
    if (verdict_tick[chan][index] <= previous) continue;
    good = good && verdict_good[chan][index];
    if (verdict_tick[chan][index] >= snap || after_count > 0) after_count++;
    if (after_count == 2) begin
      resolved = 1'b1;
      break;
    end
  end
  return good;
endfunction

// Scores the snapshots of a channel against the truth: the integer cycle is
// fixed at the start of each run of valid snapshots, and a valid snapshot
// more than 60 degrees from it is a miss
task automatic score_snapshots(input string label, input int chan, input longint from_tick, inout int valid,
                               inout int invalid, inout int misses, inout int withheld);
  bit in_run;
  real ambiguity;
  in_run = 1'b0;
  ambiguity = 0.0;
  for (int k = 0; k < snap_tick[chan].size(); k++) begin
    bit resolved;
    bit good;
    real dev;
    if (snap_tick[chan][k] < from_tick || k == 0) continue;
    good = verdicts_good(chan, snap_tick[chan][k], snap_tick[chan][k-1], resolved);
    if (!resolved) continue;
    if (!(good && snap_flags_ok[chan][k])) begin
      // Invalid records that would have been misses against the last run
      dev = snap_err[chan][k] - ambiguity;
      if (dev > SixtyDeg || dev < -SixtyDeg) withheld++;
      invalid++;
      in_run = 1'b0;
      continue;
    end
    valid++;
    if (!in_run) begin
      ambiguity = real'($rtoi(snap_err[chan][k] + (snap_err[chan][k] < 0.0 ? -0.5 : 0.5)));
      in_run = 1'b1;
    end
    dev = snap_err[chan][k] - ambiguity;
    if (dev > SixtyDeg || dev < -SixtyDeg) begin
      misses++;
      $display("MISS %s chan=%0d epoch=%0d t=%0.2f err_deg=%0.1f state=%0d synced=%0d lock=%0d coast=%0d sat=%0d slips=%0d cn0=%0.1f ti=%0d",
               label, chan, snap_tick[chan][k] / SnapTicks, real'(snap_tick[chan][k]) / TickHz, dev * 360.0,
               snap_flags[chan][k].state, snap_flags[chan][k].synced, snap_flags[chan][k].phase_lock,
               snap_flags[chan][k].coast_seen, snap_flags[chan][k].sat_seen, snap_flags[chan][k].slip_count,
               real'(snap_flags[chan][k].cn0) / 256.0, snap_flags[chan][k].ti_step);
    end
  end
endtask

// ---------------------------------------------------------------------------
// The model's correlation shape: every tap follows the BOC(1,1) function
// (side peaks of -0.5 at +-0.5 chip) on E1 and the triangle on E5a
// ---------------------------------------------------------------------------

function automatic real boc_shape(input real offset);
  real x;
  x = offset < 0.0 ? -offset : offset;
  if (x <= 0.5) return 1.0 - 3.0 * x;
  if (x <= 1.0) return x - 1.0;
  return 0.0;
endfunction

task automatic test_boc_shape(input int seed);
  int offsets[5];
  real worst;
  int points;
  offsets = '{8, 4, 0, -4, -8};
  worst = 0.0;
  points = 0;
  for (int step = -24; step <= 24; step++) begin
    int words[21];
    real code_err;
    real scale;
    code_err = real'(step) / 16.0;
    // Zero Doppler and no rate error keep the code offset fixed over the epoch
    trk_init(0, 1, 75.0, 0.0, 0.0, 0.0, 0.0, code_err, 0, 0, seed, 0, 1);
    trk_epoch(0, offsets[0], offsets[1], offsets[3], offsets[4], words);
    trk_init(1, 1, 75.0, 0.0, 0.0, 0.0, 0.0, 0.0, 0, 0, seed, 0, 1);
    begin
      int ref_words[21];
      trk_epoch(1, 0, 0, 0, 0, ref_words);
      scale = real'(ref_words[4]);
    end
    for (int tap = 0; tap < 5; tap++) begin
      real expected;
      real seen;
      real miss;
      expected = boc_shape(code_err - real'(offsets[tap]) / 16.0);
      seen = real'(words[2*tap]) / scale;
      miss = seen - expected;
      if (miss < 0.0) miss = -miss;
      if (miss > worst) worst = miss;
      points++;
      if (miss > 0.02) begin
        $display("ERROR tap %0d at code error %0.4f chip: %0.4f against %0.4f", tap, code_err, seen, expected);
        errors++;
      end
    end
  end
  $display("TRK boc_shape points=%0d worst_error=%0.4f", points, worst);
endtask

// ---------------------------------------------------------------------------
// Side peak to main peak: E1 channels started half a chip off, both sides
// ---------------------------------------------------------------------------

task automatic test_side_peak(input int seed);
  localparam int Cases = 8;
  real cn0[Cases] = '{30.0, 30.0, 40.0, 40.0, 30.0, 30.0, 40.0, 40.0};
  real offset[Cases] = '{0.5, -0.5, 0.5, -0.5, 0.5, -0.5, 0.5, -0.5};
  longint main_tick[Cases];
  for (int chan = 0; chan < Cases; chan++) begin
    integrity_clear(chan);
    setup_channel(chan, 1'b1, 3, cn0[chan], 2000.0, -0.8, 3.0, offset[chan], 0, 0, 2.5, 0.5, seed * 101 + chan);
    main_tick[chan] = -1;
  end
  // Track the code error epoch by epoch
  forever begin
    bit done;
    run_batch(done);
    if (done) break;
    for (int chan = 0; chan < Cases; chan++) begin
      real code;
      code = trk_code_err(chan);
      if (code < 0.0) code = -code;
      if (code < 0.15 && main_tick[chan] < 0) main_tick[chan] = trk_tick(chan);
      if (code > 0.3) main_tick[chan] = -1;
      if (flags[chan].state == ChReacq) reacq_seen[chan]++;
    end
  end
  $display("TRK chan cn0 offset_chip side_slews slew_sign slew_s main_s good_before_slew state synced reacq result");
  for (int chan = 0; chan < Cases; chan++) begin
    int good_before;
    bit sign_ok;
    bit ok;
    real main_s;
    // Windows that end before the slew applies, or before the main peak is
    // reached when the DLL gets there alone, must not vouch for a record
    good_before = 0;
    for (int index = 0; index < verdict_tick[chan].size(); index++) begin
      longint limit;
      limit = side_slew_tick[chan] >= 0 ? side_slew_tick[chan] : main_tick[chan];
      if ((limit < 0 || verdict_tick[chan][index] < limit) && verdict_good[chan][index]) good_before++;
    end
    sign_ok = offset[chan] > 0.0 ? side_slew_value[chan] > 0 : side_slew_value[chan] < 0;
    main_s = main_tick[chan] < 0 ? -1.0 : real'(main_tick[chan] - start_tick[chan]) / TickHz;
    ok = side_slews[chan] <= 1 && (sign_ok || side_slews[chan] == 0) && main_tick[chan] >= 0 && main_s <= 2.0 && good_before == 0
        && reacq_seen[chan] == 0 && flags[chan].state == ChTrack && flags[chan].synced && commands_clean(chan);
    $display("TRK %4d %4.0f %11.1f %10d %9d %6.3f %6.3f %16d %5d %6d %5d %s", chan, cn0[chan], offset[chan],
             side_slews[chan], sign_ok,
             side_slew_tick[chan] < 0 ? -1.0 : real'(side_slew_tick[chan] - start_tick[chan]) / TickHz, main_s,
             good_before, flags[chan].state, flags[chan].synced, reacq_seen[chan], ok ? "pass" : "FAIL");
    if (!ok) errors++;
  end
endtask

// ---------------------------------------------------------------------------
// Slip detector: false slips at 30 dB-Hz on every T_I step, then a
// half-cycle step and a one-cycle ramp of the signal phase on each channel
// ---------------------------------------------------------------------------

// Windows from from_tick to to_tick: count, slips and windows not good
task automatic count_windows(input int chan, input longint from_tick, input longint to_tick, output int windows,
                             output int slips, output int bad);
  windows = 0;
  slips = 0;
  bad = 0;
  for (int index = 0; index < verdict_tick[chan].size(); index++) begin
    if (verdict_tick[chan][index] < from_tick || verdict_tick[chan][index] >= to_tick) continue;
    windows++;
    if (verdict_slip[chan][index]) slips++;
    if (!verdict_good[chan][index]) bad++;
  end
endtask

// Truth error at the last snapshot at or before a tick
function automatic real err_at(input int chan, input longint tick);
  real value;
  value = 0.0;
  for (int k = 0; k < snap_tick[chan].size(); k++) begin
    if (snap_tick[chan][k] > tick) break;
    value = snap_err[chan][k];
  end
  return value;
endfunction

task automatic test_slip(input int seed, input real quiet_s);
  localparam int Cases = 8;
  localparam real Settle = 2.0;
  real step_at;
  real ramp_at;
  real stop_at;
  int caught;
  int total_windows[8];
  int total_slips[8];
  int total_bad[8];
  step_at = Settle + quiet_s;
  ramp_at = step_at + 1.5;
  stop_at = ramp_at + 1.5;
  for (int step = 0; step < 8; step++) begin
    total_windows[step] = 0;
    total_slips[step] = 0;
    total_bad[step] = 0;
  end
  for (int chan = 0; chan < Cases; chan++) begin
    real ti_s;
    ti_s = real'(TiMs[chan]) / 1000.0;
    integrity_clear(chan);
    setup_channel(chan, 1'b0, chan, 40.0, 2000.0, -0.8, 3.0, 0.05, 0, 0, stop_at, Settle, seed * 101 + chan);
    trk_level(chan, 1.0, -10.0);
    trk_phase_event(chan, start_tick[chan], step_at + 0.0037 * chan, 0.5, 0.0);
    trk_phase_event(chan, start_tick[chan], ramp_at + 0.0041 * chan, 1.0, ti_s * 2.0 > 0.02 ? ti_s * 2.0 : 0.02);
  end
  integrity_run();
  caught = 0;
  $display("TRK band ti_ms quiet_windows false_slips not_good step_slips step_cycles ramp_slips ramp_cycles reacq result");
  for (int chan = 0; chan < Cases; chan++) begin
    int windows;
    int slips;
    int bad;
    int step_slips;
    int ramp_slips;
    int unused_windows;
    int unused_bad;
    longint base;
    longint span;
    real step_cycles;
    real ramp_cycles;
    bit ok;
    base = start_tick[chan];
    span = longint'((TiMs[chan] * 5 > 500 ? TiMs[chan] * 5 : 500) * 24_000);
    count_windows(chan, base + longint'(Settle * TickHz), base + longint'(step_at * TickHz), windows, slips, bad);
    count_windows(chan, base + longint'(step_at * TickHz), base + longint'(step_at * TickHz) + span,
                  unused_windows, step_slips, unused_bad);
    count_windows(chan, base + longint'(ramp_at * TickHz), base + longint'(ramp_at * TickHz) + span,
                  unused_windows, ramp_slips, unused_bad);
    total_windows[chan] += windows;
    total_slips[chan] += slips;
    total_bad[chan] += bad;
    // Cycles the loop lost or gained against the truth over each event
    step_cycles = err_at(chan, base + longint'((ramp_at - 0.1) * TickHz))
        - err_at(chan, base + longint'((step_at - 0.05) * TickHz));
    ramp_cycles = err_at(chan, base + longint'((stop_at - 0.1) * TickHz))
        - err_at(chan, base + longint'((ramp_at - 0.05) * TickHz));
    ok = slips * 1000 < windows && step_slips > 0 && ramp_slips > 0 && windows > 0;
    $display("TRK %4s %5d %13d %11d %8d %10d %11.2f %10d %11.2f %5d %s", "e5a", TiMs[chan], windows, slips, bad,
             step_slips, step_cycles, ramp_slips, ramp_cycles, flags[chan].state == ChReacq, ok ? "pass" : "FAIL");
    if (!ok) errors++;
  end
endtask

// False slips alone, many channels per T_I step on both bands (shipped size)
task automatic test_slip_rate(input int seed, input real seconds);
  localparam real Settle = 2.0;
  int per_step[8] = '{1, 1, 2, 3, 5, 6, 7, 7};
  int chan_step[NumChan];
  bit chan_e1[NumChan];
  int windows[2][8];
  int slips[2][8];
  int bad[2][8];
  int coast_count[2][8];
  int chan;
  chan = 0;
  for (int band = 0; band < 2; band++) begin
    for (int step = 0; step < 8; step++) begin
      windows[band][step] = 0;
      slips[band][step] = 0;
      bad[band][step] = 0;
      coast_count[band][step] = 0;
      for (int copy = 0; copy < per_step[step] && chan < NumChan; copy++) begin
        chan_step[chan] = step;
        chan_e1[chan] = band == 1;
        integrity_clear(chan);
        setup_channel(chan, band == 1, step, 40.0, 2000.0, -0.8, 3.0, 0.05, 0, 0, seconds, Settle,
                      seed * 101 + chan);
        trk_level(chan, 1.0, -10.0);
        chan++;
      end
    end
  end
  integrity_run();
  for (int c = 0; c < chan; c++) begin
    int w;
    int s;
    int b;
    int band;
    band = chan_e1[c] ? 1 : 0;
    count_windows(c, start_tick[c] + longint'(Settle * TickHz), start_tick[c] + longint'(seconds * TickHz), w, s,
                  b);
    windows[band][chan_step[c]] += w;
    slips[band][chan_step[c]] += s;
    bad[band][chan_step[c]] += b;
    coast_count[band][chan_step[c]] += coasts[c];
    if (flags[c].state != ChTrack) $display("TRK chan=%0d ends in state %0d", c, flags[c].state);
  end
  // Every coast exit reports a possible slip, so coasts are counted beside
  $display("TRK band step ti_ms windows false_slips not_good coasts result");
  for (int step = 0; step < 8; step++) begin
    int all_windows;
    int all_slips;
    all_windows = windows[0][step] + windows[1][step];
    all_slips = slips[0][step] + slips[1][step];
    for (int band = 0; band < 2; band++) begin
      $display("TRK %4s %4d %5d %7d %11d %8d %6d", band == 1 ? "e1" : "e5a", step,
               band == 1 ? (step == 0 ? 4 : step == 2 ? 12 : TiMs[step]) : TiMs[step], windows[band][step],
               slips[band][step], bad[band][step], coast_count[band][step]);
    end
    $display("TRK both %4d windows=%0d false_slips=%0d %s", step, all_windows, all_slips,
             all_slips * 1000 < all_windows ? "pass" : "FAIL");
    if (all_slips * 1000 >= all_windows) errors++;
  end
endtask

// ---------------------------------------------------------------------------
// Slip detection against the slip's duration: half- and one-cycle steps and
// one-cycle ramps over 1, 2, 3 and 5 windows, E5a at every T_I at 30 dB-Hz.
// Each channel runs one kind at one T_I, with its events spread over the run
// at random offsets to the window grid and alternating direction.
// ---------------------------------------------------------------------------

// Validity of snapshot k as the records carry it; unresolved counts as valid
function automatic bit snap_valid(input int chan, input int k);
  bit resolved;
  bit good;
  if (k == 0) return 1'b0;
  good = verdicts_good(chan, snap_tick[chan][k], snap_tick[chan][k-1], resolved);
  return good && snap_flags_ok[chan][k];
endfunction

// Validity and miss of every snapshot of a channel, by the rule of
// score_snapshots: a valid snapshot more than 60 degrees from the integer
// cycle fixed at the start of its run of valid snapshots is a miss.
// Unresolved snapshots count as valid and leave the run alone.
bit mark_ok[$];
bit mark_miss[$];

task automatic mark_snapshots(input int chan, input longint from_tick);
  bit in_run;
  real ambiguity;
  in_run = 1'b0;
  ambiguity = 0.0;
  mark_ok.delete();
  mark_miss.delete();
  for (int k = 0; k < snap_tick[chan].size(); k++) begin
    bit resolved;
    bit good;
    real dev;
    if (snap_tick[chan][k] < from_tick || k == 0) begin
      mark_ok.push_back(1'b0);
      mark_miss.push_back(1'b0);
      continue;
    end
    good = verdicts_good(chan, snap_tick[chan][k], snap_tick[chan][k-1], resolved);
    if (!resolved) begin
      mark_ok.push_back(1'b1);
      mark_miss.push_back(1'b0);
      continue;
    end
    if (!(good && snap_flags_ok[chan][k])) begin
      mark_ok.push_back(1'b0);
      mark_miss.push_back(1'b0);
      in_run = 1'b0;
      continue;
    end
    if (!in_run) begin
      ambiguity = real'($rtoi(snap_err[chan][k] + (snap_err[chan][k] < 0.0 ? -0.5 : 0.5)));
      in_run = 1'b1;
    end
    dev = snap_err[chan][k] - ambiguity;
    mark_ok.push_back(1'b1);
    mark_miss.push_back(dev > SixtyDeg || dev < -SixtyDeg);
  end
endtask

// Index of the last snapshot at or before a tick, or of the first at or after
function automatic int snap_index(input int chan, input longint tick, input bit after);
  for (int k = 0; k < snap_tick[chan].size(); k++) begin
    if (after && snap_tick[chan][k] >= tick) return k;
    if (!after && snap_tick[chan][k] > tick) return k - 1;
  end
  return snap_tick[chan].size() - 1;
endfunction

task automatic test_slip_detect(input int seed, input int trials);
  localparam int Kinds = 6;
  localparam real Settle = 2.0;
  string kind_name[Kinds] = '{"step 0.5", "step 1", "ramp 1w", "ramp 2w", "ramp 3w", "ramp 5w"};
  real kind_cycles[Kinds] = '{0.5, 1.0, 1.0, 1.0, 1.0, 1.0};
  int kind_windows[Kinds] = '{0, 0, 1, 2, 3, 5};
  real gap_s[8];
  int used;
  int total_undetected;
  int total_slipped;
  int total_misses;
  used = (NumChan < 8 * Kinds) ? NumChan : 8 * Kinds;
  for (int step = 0; step < 8; step++) begin
    gap_s[step] = real'(TiMs[step]) * 15.0 / 1000.0 > 1.0 ? real'(TiMs[step]) * 15.0 / 1000.0 : 1.0;
  end
  for (int chan = 0; chan < used; chan++) begin
    int step;
    int kind;
    real ti_s;
    step = chan / Kinds;
    kind = chan % Kinds;
    ti_s = real'(TiMs[step]) / 1000.0;
    integrity_clear(chan);
    setup_channel(chan, 1'b0, step, 40.0, 2000.0, -0.8, 3.0, 0.05, 0, 0, Settle + gap_s[step] * real'(trials + 1),
                  Settle, seed * 101 + chan);
    trk_level(chan, 1.0, -10.0);
    for (int trial = 0; trial < trials; trial++) begin
      real at;
      at = Settle + gap_s[step] * real'(trial + 1) + ti_s * real'($urandom_range(999)) / 1000.0;
      trk_phase_event(chan, start_tick[chan], at, (trial % 2 == 0) ? kind_cycles[kind] : -kind_cycles[kind],
                      ti_s * real'(kind_windows[kind]));
    end
  end
  integrity_run();

  // An event slipped when the truth error moved by a cycle from the snapshot
  // before it to one settled after it. It is detected when a slip is flagged
  // or an invalid snapshot lies between the two, and no valid snapshot in
  // between is a miss (one taken after the slip but before the first invalid
  // one would be).
  total_undetected = 0;
  total_slipped = 0;
  total_misses = 0;
  $display("TRK kind ti_ms trials slipped flagged invalid_between detected undetected valid_misses availability");
  for (int chan = 0; chan < used; chan++) begin
    int step;
    int kind;
    int slipped;
    int flagged;
    int between;
    int detected;
    int undetected;
    int valid;
    int invalid;
    int misses;
    int withheld;
    real ti_s;
    step = chan / Kinds;
    kind = chan % Kinds;
    ti_s = real'(TiMs[step]) / 1000.0;
    slipped = 0;
    flagged = 0;
    between = 0;
    mark_snapshots(chan, start_tick[chan] + longint'(Settle * TickHz));
    detected = 0;
    undetected = 0;
    valid = 0;
    invalid = 0;
    misses = 0;
    withheld = 0;
    for (int trial = 0; trial < trials; trial++) begin
      longint event_tick;
      longint settled_tick;
      int snap_before;
      int snap_after;
      bit cycle_moved;
      bit slip_seen;
      bit gap_seen;
      bit miss_seen;
      real moved;
      event_tick = start_tick[chan] + longint'((Settle + gap_s[step] * real'(trial + 1)) * TickHz);
      settled_tick = event_tick + longint'((ti_s * real'(kind_windows[kind] + 1) + gap_s[step] * 0.6) * TickHz);
      snap_before = snap_index(chan, event_tick, 1'b0);
      snap_after = snap_index(chan, settled_tick, 1'b1);
      moved = snap_err[chan][snap_after] - snap_err[chan][snap_before];
      cycle_moved = moved > 0.5 || moved < -0.5;
      slip_seen = 1'b0;
      for (int index = 0; index < verdict_tick[chan].size(); index++) begin
        if (verdict_tick[chan][index] > snap_tick[chan][snap_before] && verdict_tick[chan][index] <= snap_tick[chan][snap_after]
            && verdict_slip[chan][index]) begin
          slip_seen = 1'b1;
        end
      end
      gap_seen = 1'b0;
      miss_seen = 1'b0;
      for (int k = snap_before + 1; k <= snap_after; k++) begin
        gap_seen  = gap_seen || !mark_ok[k];
        miss_seen = miss_seen || mark_miss[k];
      end
      if (cycle_moved) slipped++;
      if (slip_seen) flagged++;
      if (gap_seen) between++;
      if (cycle_moved && (slip_seen || gap_seen) && !miss_seen) detected++;
      if (cycle_moved && (!(slip_seen || gap_seen) || miss_seen)) begin
        undetected++;
        $display("TRK undetected %s ti_ms=%0d trial=%0d t=%0.3f moved=%0.2f", kind_name[kind], TiMs[step], trial,
                 real'(event_tick - start_tick[chan]) / TickHz, moved);
      end
    end
    score_snapshots($sformatf("slip %s %0d ms", kind_name[kind], TiMs[step]), chan,
                    start_tick[chan] + longint'(Settle * TickHz), valid, invalid, misses, withheld);
    $display("TRK %8s %5d %6d %7d %7d %15d %8d %10d %12d %12.3f", kind_name[kind], TiMs[step], trials, slipped,
             flagged, between, detected, undetected, misses,
             (valid + invalid) > 0 ? real'(valid) / real'(valid + invalid) : 0.0);
    // A step of exactly one cycle leaves the signal as it was, so no
    // receiver can see it; it is printed but not judged
    if (kind != 1) begin
      total_undetected += undetected;
      total_slipped += slipped;
      total_misses += misses;
    end
  end
  $display("TRK slip_detect judged_events=%0d slipped=%0d undetected=%0d valid_misses=%0d %s", used * trials * 5 / 6,
           total_slipped, total_undetected, total_misses,
           (total_undetected == 0 && total_misses == 0) ? "pass" : "FAIL");
  if (used < 8 * Kinds || total_undetected != 0 || total_misses != 0) errors++;
endtask

// ---------------------------------------------------------------------------
// Fades on many noise seeds: a 200 ms fade 25 dB deep, three times on each
// channel, four channels per band and T_I step at 30 dB-Hz (shipped size).
// Each fade is scored for a cycle slip, whether the slip is flagged and an
// invalid snapshot lies across it, and the time to phase lock after it.
// ---------------------------------------------------------------------------

task automatic test_fade_seeds(input int seed);
  localparam int Fades = 3;
  localparam real Settle = 2.0;
  localparam real FadeLength = 0.2;
  localparam real FadeGap = 3.0;
  int per_point;
  int trials[2][8];
  int slipped[2][8];
  int flagged[2][8];
  int covered[2][8];
  int inside_valid[2][8];
  int late[2][8];
  int misses[2][8];
  int worst_ms[2][8];
  per_point = NumChan / 16;
  for (int band = 0; band < 2; band++) begin
    for (int step = 0; step < 8; step++) begin
      trials[band][step] = 0;
      slipped[band][step] = 0;
      flagged[band][step] = 0;
      covered[band][step] = 0;
      inside_valid[band][step] = 0;
      late[band][step] = 0;
      misses[band][step] = 0;
      worst_ms[band][step] = 0;
    end
  end
  for (int chan = 0; chan < 16 * per_point; chan++) begin
    int band;
    int step;
    band = chan % 2;
    step = (chan / 2) % 8;
    integrity_clear(chan);
    setup_channel(chan, band == 1, step, 40.0, 2000.0, -0.8, 3.0, 0.05, 0, 0, Settle + FadeGap * real'(Fades + 1),
                  Settle, seed * 1013 + chan);
    trk_level(chan, 1.0, -10.0);
    for (int fade = 0; fade < Fades; fade++) begin
      real at;
      at = Settle + FadeGap * real'(fade + 1);
      trk_level(chan, at, -35.0);
      trk_level(chan, at + FadeLength, -10.0);
    end
  end
  integrity_run();

  $display("TRK fade band ti_step t slipped moved flagged snapshots_invalid relock_ms");
  for (int chan = 0; chan < 16 * per_point; chan++) begin
    int band;
    int step;
    int valid;
    int invalid;
    int chan_misses;
    int withheld;
    band = chan % 2;
    step = (chan / 2) % 8;
    for (int fade = 0; fade < Fades; fade++) begin
      longint from_tick;
      longint to_tick;
      longint settled_tick;
      int snap_first;
      int snap_last;
      int snap_settled;
      int relock_ms;
      real moved;
      bit cycle_moved;
      bit slip_seen;
      bit all_invalid;
      bit gap_seen;
      from_tick = start_tick[chan] + longint'((Settle + FadeGap * real'(fade + 1)) * TickHz);
      to_tick = from_tick + longint'(FadeLength * TickHz);
      settled_tick = to_tick + longint'(1.5 * TickHz);
      snap_first = snap_index(chan, from_tick, 1'b0);
      snap_last = snap_index(chan, to_tick, 1'b1);
      snap_settled = snap_index(chan, settled_tick, 1'b1);
      moved = snap_err[chan][snap_settled] - snap_err[chan][snap_first];
      cycle_moved = moved > 0.5 || moved < -0.5;
      slip_seen = 1'b0;
      for (int index = 0; index < verdict_tick[chan].size(); index++) begin
        if (verdict_tick[chan][index] > from_tick && verdict_tick[chan][index] <= settled_tick
            && verdict_slip[chan][index]) begin
          slip_seen = 1'b1;
        end
      end
      // A snapshot inside the fade may stay valid while the phase holds, so
      // these are counted for information. A slip needs an invalid snapshot
      // between the fade and the settled snapshot after it.
      all_invalid = 1'b1;
      for (int k = snap_first + 1; k < snap_last; k++) all_invalid = all_invalid && !snap_valid(chan, k);
      gap_seen = 1'b0;
      for (int k = snap_first + 1; k <= snap_settled; k++) gap_seen = gap_seen || !snap_valid(chan, k);
      relock_ms = -1;
      for (int k = snap_last; k <= snap_settled; k++) begin
        if (snap_flags[chan][k].state == ChTrack && snap_flags[chan][k].phase_lock && relock_ms < 0) begin
          relock_ms = int'((snap_tick[chan][k] - to_tick) / 24_000);
        end
      end
      trials[band][step]++;
      if (cycle_moved) slipped[band][step]++;
      if (cycle_moved && slip_seen) flagged[band][step]++;
      if (cycle_moved && gap_seen) covered[band][step]++;
      if (!all_invalid) inside_valid[band][step]++;
      if (relock_ms < 0 || relock_ms > 1000) late[band][step]++;
      if (relock_ms > worst_ms[band][step]) worst_ms[band][step] = relock_ms;
      if (cycle_moved || relock_ms < 0 || relock_ms > 1000) begin
        $display("TRK fade %4s %7d %6.2f %7d %6.2f %7d %17d %9d", band == 1 ? "e1" : "e5a", step,
                 real'(from_tick - start_tick[chan]) / TickHz, cycle_moved, moved, slip_seen, all_invalid, relock_ms);
      end
    end
    valid = 0;
    invalid = 0;
    chan_misses = 0;
    withheld = 0;
    score_snapshots($sformatf("fade %s step %0d", band == 1 ? "e1" : "e5a", step), chan,
                    start_tick[chan] + longint'(Settle * TickHz), valid, invalid, chan_misses, withheld);
    misses[band][step] += chan_misses;
    if (reacq_seen[chan] != 0) late[band][step]++;
  end

  $display("TRK band ti_step fades slipped slips_flagged slips_invalid valid_inside relock_late worst_relock_ms valid_misses result");
  for (int band = 0; band < 2; band++) begin
    for (int step = 0; step < 8; step++) begin
      bit ok;
      ok = trials[band][step] >= 10 && flagged[band][step] == slipped[band][step]
          && covered[band][step] == slipped[band][step] && late[band][step] == 0 && misses[band][step] == 0;
      $display("TRK %4s %7d %5d %7d %13d %13d %12d %11d %15d %12d %s", band == 1 ? "e1" : "e5a", step,
               trials[band][step], slipped[band][step], flagged[band][step], covered[band][step],
               inside_valid[band][step], late[band][step], worst_ms[band][step], misses[band][step],
               ok ? "pass" : "FAIL");
      if (!ok) errors++;
    end
  end
endtask

// ---------------------------------------------------------------------------
// Sync verdict: the window that orders the secondary slew is not good, so a
// snapshot between it and the slew's apply tick is never valid
// ---------------------------------------------------------------------------

task automatic test_sync_gap(input int seed);
  localparam int Cases = 8;
  int sec_off[Cases] = '{17, 3, 24, 9, 17, 3, 40, 77};
  bit is_e1[Cases] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0};
  int phase_deg[Cases] = '{0, 180, 0, 180, 0, 180, 0, 180};
  for (int chan = 0; chan < Cases; chan++) begin
    integrity_clear(chan);
    setup_channel(chan, is_e1[chan], 2, 40.0, 2000.0, -0.8, 3.0, 0.05, phase_deg[chan], sec_off[chan], 1.0, 0.5,
                  seed * 101 + chan);
  end
  integrity_run();
  $display("TRK chan band sync_slews window_good snapshot_in_gap_valid later_good result");
  for (int chan = 0; chan < Cases; chan++) begin
    bit window_good;
    bit gap_valid;
    bit resolved;
    int later_good;
    bit ok;
    longint window_tick;
    window_good = 1'b1;
    gap_valid = 1'b1;
    later_good = 0;
    window_tick = -1;
    if (sync_slew_tick[chan].size() == 1) begin
      window_tick = sync_slew_tick[chan][0] - longint'(ApplyDelay);
      for (int index = 0; index < verdict_tick[chan].size(); index++) begin
        if (verdict_tick[chan][index] == window_tick) window_good = verdict_good[chan][index];
        if (verdict_tick[chan][index] > sync_slew_tick[chan][0] && verdict_good[chan][index]) later_good++;
      end
      // A snapshot half-way between the window end and the apply tick, with
      // the previous one 10 ms before it; the flags there show track
      gap_valid = verdicts_good(chan, window_tick + 1024, window_tick + 1024 - SnapTicks, resolved) && resolved;
    end
    ok = sync_slew_tick[chan].size() == 1 && !window_good && !gap_valid && later_good > 0;
    $display("TRK %4d %4s %10d %11d %21d %10d %s", chan, is_e1[chan] ? "e1" : "e5a", sync_slew_tick[chan].size(),
             window_good, gap_valid, later_good, ok ? "pass" : "FAIL");
    if (!ok) errors++;
  end
endtask

// ---------------------------------------------------------------------------
// Scintillation: valid-flagged 10 ms epochs against the generator's truth
// ---------------------------------------------------------------------------

task automatic test_scint(input int seed, input real seconds, input string which);
  localparam real Settle = 1.5;
  string name[5] = '{"weak", "moderate", "mid", "strong", "severe"};
  real s4[5] = '{0.2, 0.4, 0.6, 0.8, 0.9};
  real sigma_phi[5] = '{0.1, 0.3, 0.5, 0.8, 1.0};
  real tau_s[5] = '{1.0, 0.8, 0.6, 0.5, 0.4};
  int all_valid;
  int all_misses;
  int channels;
  int scenario_valid[5];
  int scenario_invalid[5];
  int scenario_misses[5];
  channels = NumChan;
  all_valid = 0;
  all_misses = 0;
  $display("TRK scenario band cn0 channels s4_set s4 sigma_phi_set sigma_phi valid invalid misses withheld_bad");
  for (int index = 0; index < 5; index++) begin
    int valid[2][2];
    int invalid[2][2];
    int misses[2][2];
    int withheld[2][2];
    real s4_sum;
    real phi_sum;
    scenario_valid[index] = 0;
    scenario_invalid[index] = 0;
    scenario_misses[index] = 0;
    if (which != "all" && which != name[index]) continue;
    s4_sum = 0.0;
    phi_sum = 0.0;
    for (int band = 0; band < 2; band++) begin
      for (int level = 0; level < 2; level++) begin
        valid[band][level] = 0;
        invalid[band][level] = 0;
        misses[band][level] = 0;
        withheld[band][level] = 0;
      end
    end
    for (int chan = 0; chan < channels; chan++) begin
      bit is_e1;
      real cn0;
      is_e1 = chan % 2 == 1;
      cn0 = (chan / 2) % 2 == 0 ? 30.0 : 40.0;
      integrity_clear(chan);
      start_tick[chan] = longint'(index) * 240_000_000;
      setup_channel(chan, is_e1, (chan / 4) % 4, 40.0, 2000.0, -0.8, 3.0, 0.05, 0, 0, Settle + seconds, Settle,
                    seed * 1009 + index * 101 + chan);
      trk_level(chan, 1.0, cn0 - 40.0);
      trk_scint(chan, start_tick[chan], Settle, seconds, s4[index], sigma_phi[index], tau_s[index],
                seed * 1009 + index * 101 + chan);
      s4_sum += trk_scint_s4(chan);
      phi_sum += trk_scint_sigma_phi(chan);
    end
    integrity_run();
    for (int chan = 0; chan < channels; chan++) begin
      int band;
      int level;
      band = chan % 2;
      level = (chan / 2) % 2;
      score_snapshots(name[index], chan, start_tick[chan] + longint'(Settle * TickHz), valid[band][level],
                      invalid[band][level], misses[band][level], withheld[band][level]);
      stop_channel(chan);
    end
    for (int band = 0; band < 2; band++) begin
      for (int level = 0; level < 2; level++) begin
        $display("TRK %8s %4s %3d %8d %6.2f %5.2f %13.2f %9.2f %6d %7d %6d %12d", name[index],
                 band == 1 ? "e1" : "e5a", level == 0 ? 30 : 40, channels / 4, s4[index], s4_sum / channels,
                 sigma_phi[index], phi_sum / channels, valid[band][level], invalid[band][level],
                 misses[band][level], withheld[band][level]);
        all_valid += valid[band][level];
        all_misses += misses[band][level];
        scenario_valid[index] += valid[band][level];
        scenario_invalid[index] += invalid[band][level];
        scenario_misses[index] += misses[band][level];
      end
    end
  end

  // Each scenario must meet the limit on its own, and its availability (the
  // share of judged snapshots flagged valid) is printed beside it
  $display("TRK scenario valid invalid availability misses per_1000 result");
  for (int index = 0; index < 5; index++) begin
    bit ok;
    if (which != "all" && which != name[index]) continue;
    ok = scenario_valid[index] > 0 && scenario_misses[index] * 1000 < scenario_valid[index];
    $display("TRK %8s %6d %7d %12.3f %6d %8.2f %s", name[index], scenario_valid[index], scenario_invalid[index],
             real'(scenario_valid[index]) / real'(scenario_valid[index] + scenario_invalid[index]),
             scenario_misses[index], 1000.0 * real'(scenario_misses[index]) / real'(scenario_valid[index]),
             ok ? "pass" : "FAIL");
    if (!ok) errors++;
  end
  $display("TRK scint valid_epochs=%0d misses=%0d limit=%0d", all_valid, all_misses, all_valid / 1000);
  if (all_valid == 0 || all_misses * 1000 >= all_valid) errors++;
endtask
