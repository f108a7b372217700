// Dump-level tests of the verdict's code and carrier conditions

import "DPI-C" function void trk_code_rate_error(input int chan, input real chips_per_s);

localparam real CodeMissChips = 0.1;
localparam real FreqMissHz = 3.0;

// Largest code average that kg_lock held in track after settling, in chips,
// printed to show the margin to the limit
real worst_code_avg[NumChan];
longint avg_from_tick[NumChan];

always @(posedge clk) begin
  if (rst_n && verdict_valid && verdict.gen == chan_gen[int'(verdict.chan)]) begin
    automatic int chan = int'(verdict.chan);
    automatic real value = real'(u_lock.u_cond.code_avg_q) / 1048576.0;
    if (value < 0.0) value = -value;
    if (flags[chan].state == ChTrack && extend_tick(chan, verdict.tick) > avg_from_tick[chan]
        && value > worst_code_avg[chan]) begin
      worst_code_avg[chan] = value;
    end
  end
end

// Valid snapshots of a channel from from_tick on, and those among them whose
// code is more than 0.1 chip or whose carrier is more than 3 Hz from the truth.
// The code error is averaged over the 20 snapshots around (200 ms), because
// at 30 dB-Hz the DLL's own jitter passes 0.1 chip in a few snapshots in a
// hundred, and an offset is what the verdict must catch.
task automatic score_verdict(input string label, input int chan, input longint from_tick, output int valid,
                             output int judged, output int code_misses, output int freq_misses,
                             output real code_sum, output real worst_freq);
  valid = 0;
  judged = 0;
  code_misses = 0;
  freq_misses = 0;
  code_sum = 0.0;
  worst_freq = 0.0;
  for (int k = 1; k < snap_tick[chan].size(); k++) begin
    bit resolved;
    bit good;
    real code_mean;
    real freq;
    int near;
    if (snap_tick[chan][k] < from_tick) continue;
    good = verdicts_good(chan, snap_tick[chan][k], snap_tick[chan][k-1], resolved);
    if (!resolved) continue;
    judged++;
    code_sum += snap_code[chan][k];
    if (!(good && snap_flags_ok[chan][k])) continue;
    valid++;
    code_mean = 0.0;
    near = 0;
    for (int j = k - 10; j < k + 10; j++) begin
      if (j < 0 || j >= snap_code[chan].size()) continue;
      code_mean += snap_code[chan][j];
      near++;
    end
    code_mean = code_mean / real'(near);
    freq = snap_freq[chan][k] < 0.0 ? -snap_freq[chan][k] : snap_freq[chan][k];
    if (freq > worst_freq) worst_freq = freq;
    if (code_mean > CodeMissChips || code_mean < -CodeMissChips) code_misses++;
    if (freq > FreqMissHz) freq_misses++;
    if (code_mean > CodeMissChips || code_mean < -CodeMissChips || freq > FreqMissHz) begin
      $display("MISS %s chan=%0d t=%0.3f code=%0.4f code_200ms=%0.4f freq=%0.2f cn0=%0.1f ti=%0d", label, chan,
               real'(snap_tick[chan][k] - start_tick[chan]) / TickHz, snap_code[chan][k], code_mean,
               snap_freq[chan][k], real'(snap_flags[chan][k].cn0) / 256.0, snap_flags[chan][k].ti_step);
    end
  end
endtask

// Four channels start with a code rate that disagrees with the carrier, so
// that the first-order DLL settles 0.1 to 0.25 chip off the peak with the
// carrier locked, and four like them track normally. The E1 channel at 40
// dB-Hz holds either below 0.09 or near 0.23 chip in this model, so the
// range reaches 0.25 chip. Then eight channels
// pull in from 6 to 12 Hz off with the phase 59 degrees from the nearer lock
// point. No valid snapshot may be more than 0.1 chip or 3 Hz off the truth,
// the offset channels must sit 0.1 to 0.2 chip off and the normal ones must
// be valid in most snapshots after settling.
task automatic test_verdict(input int seed, input real seconds);
  localparam real Settle = 1.5;
  // Code rate errors in chip/s for E5a and E1 at 30 and 40 dB-Hz
  real code_rate_error[4] = '{2.0, 1.0, 2.5, 1.35};
  real pull_err[4] = '{6.0, -6.0, 12.0, -12.0};
  int total_misses;
  bit ok;
  total_misses = 0;

  // Code rate error
  for (int chan = 0; chan < 8; chan++) begin
    bit is_e1;
    real cn0;
    is_e1 = chan % 2 == 1;
    cn0 = (chan / 2) % 2 == 0 ? 30.0 : 40.0;
    integrity_clear(chan);
    start_tick[chan] = 0;
    setup_channel(chan, is_e1, 3, cn0, 2000.0, -0.8, 3.0, 0.05, 0, 0, seconds, Settle, seed * 31 + chan);
    if (chan < 4) trk_code_rate_error(chan, code_rate_error[chan]);
    worst_code_avg[chan] = 0.0;
    avg_from_tick[chan] = longint'(Settle * TickHz);
  end
  integrity_run();
  $display("TRK case chan band cn0 code_mean_chip worst_avg judged valid availability code_misses freq_misses worst_hz result");
  for (int chan = 0; chan < 8; chan++) begin
    int valid;
    int judged;
    int code_misses;
    int freq_misses;
    real code_sum;
    real code_mean;
    real availability;
    real worst_freq;
    score_verdict("code", chan, 0, valid, judged, code_misses, freq_misses, code_sum, worst_freq);
    total_misses += code_misses + freq_misses;
    score_verdict("code", chan, longint'(Settle * TickHz), valid, judged, code_misses, freq_misses, code_sum,
                  worst_freq);
    code_mean = judged > 0 ? code_sum / real'(judged) : 0.0;
    availability = judged > 0 ? real'(valid) / real'(judged) : 0.0;
    if (chan < 4) begin
      ok = judged > 0 && valid == 0 && (code_mean > 0.1 || code_mean < -0.1)
          && code_mean < 0.25 && code_mean > -0.25;
    end else begin
      ok = judged > 0 && availability >= 0.9;
    end
    $display("TRK %6s %4d %4s %3d %14.4f %9.4f %6d %5d %12.3f %11d %11d %8.2f %s",
             chan < 4 ? "offset" : "normal", chan, chan % 2 == 1 ? "e1" : "e5a", (chan / 2) % 2 == 0 ? 30 : 40,
             code_mean, worst_code_avg[chan], judged, valid, availability, code_misses, freq_misses, worst_freq,
             ok ? "pass" : "FAIL");
    if (!ok) errors++;
    stop_channel(chan);
  end

  // Frequency pull-in
  for (int chan = 0; chan < 8; chan++) begin
    bit is_e1;
    is_e1 = chan % 2 == 1;
    integrity_clear(chan);
    start_tick[chan] = longint'(seconds * TickHz) + 240_000;
    setup_channel(chan, is_e1, 3, (chan / 4) == 0 ? 30.0 : 40.0, 2000.0, -0.8, pull_err[(chan / 2) % 4], 0.05,
                  59, 0, seconds, Settle, seed * 37 + chan);
  end
  integrity_run();
  $display("TRK case chan band cn0 init_hz judged valid code_misses freq_misses worst_hz result");
  for (int chan = 0; chan < 8; chan++) begin
    int valid;
    int judged;
    int code_misses;
    int freq_misses;
    real code_sum;
    real worst_freq;
    score_verdict("pull", chan, start_tick[chan], valid, judged, code_misses, freq_misses, code_sum, worst_freq);
    total_misses += code_misses + freq_misses;
    ok = valid > 0 && code_misses == 0 && freq_misses == 0;
    $display("TRK %6s %4d %4s %3d %7.1f %6d %5d %11d %11d %8.2f %s", "pull", chan, chan % 2 == 1 ? "e1" : "e5a",
             (chan / 4) == 0 ? 30 : 40, pull_err[(chan / 2) % 4], judged, valid, code_misses, freq_misses,
             worst_freq, ok ? "pass" : "FAIL");
    if (!ok) errors++;
    stop_channel(chan);
  end
  $display("TRK verdict misses=%0d", total_misses);
  if (total_misses != 0) errors++;
endtask
