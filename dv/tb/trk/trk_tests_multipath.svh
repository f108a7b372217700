// Dump-level tests of the multipath correlators: error envelope, code jitter,
// tap set changes and the verdict in the multipath set

import "DPI-C" function void trk_band_limited(input int chan, input int on);
import "DPI-C" function real trk_band_loss_db(input int is_e1);
import "DPI-C" function real trk_table(input int is_e1, input real x);
import "DPI-C" function void trk_ray(input int chan, input real delay_chips, input real amp_ratio,
                                     input real phase_deg, input real fade_hz, input real at_s, input real ramp_s);
import "DPI-C" function void trk_reseed(input int chan, input int seed);
import "DPI-C" function int trk_true_code_word(input int chan);
import "DPI-C" function int trk_tap_set(input int chan);
import "DPI-C" function int trk_tapset_late(input int chan);
import "DPI-C" function int trk_tapset_applied(input int chan);
import "DPI-C" function int trk_tapset_stale(input int chan);
import "DPI-C" function int trk_active_offset(input int chan, input int index);

localparam string MpCasesFile = "dv/tests/cases/trk_multipath.txt";
localparam longint HoldBoundTicks = 11 * SnapTicks;

// Channel set-up of the multipath tests; all zero is release 1.0's channel
int mp_dll_mode[NumChan];
int mp_taps[NumChan][4];  // E, NE, NL, L of the multipath set, sixty-fourths
int mp_std_near[NumChan][2];  // NE, NL when only the standard set is used
int mp_gain[NumChan];
int mp_entry[NumChan];
bit mp_band[NumChan];
int mp_noise_seed[NumChan];
real ray_delay[NumChan];
real ray_amp[NumChan];
real ray_phase_deg[NumChan];
real ray_fade_hz[NumChan];
real ray_at_s[NumChan];
real ray_ramp_s[NumChan];

// Expected values of the float model (dv/model/kg_multipath.py --cases)
real model_envelope[string];
int model_gain[string];
real model_jitter_k[string];
real model_loss_db[string];
bit model_loaded = 1'b0;

// Dumps, windows and tap set commands of the current generation
longint dump_log_tick[NumChan][$];
bit dump_log_set[NumChan][$];
longint dump_log_taps[NumChan][$];  // the six offsets the epoch was taken with
longint coh_log_tick[NumChan][$];
int coh_log_epochs[NumChan][$];
bit coh_log_set[NumChan][$];
int disc_set_mismatch[NumChan];
longint tapset_arrival[NumChan][$];
longint tapset_apply[NumChan][$];
bit tapset_value[NumChan][$];
bit tapset_log_on = 1'b0;

// Events scheduled by a test and run between batches
bit mp_hooks = 1'b0;
longint force_tick[NumChan];
real force_chips[NumChan];
bit force_hold[NumChan];
bit forced[NumChan];
longint main_after_force[NumChan];

// Names as strings, because a conditional of literals pads the shorter one
function automatic string mp_mode_name(input int mode);
  string name;
  if (mode == 1) name = "narrow";
  else if (mode == 2) name = "double_delta";
  else name = "standard";
  return name;
endfunction

function automatic string band_name(input bit is_e1);
  string name;
  if (is_e1) name = "e1";
  else name = "e5a";
  return name;
endfunction

task automatic mp_load_cases();
  int fd;
  string line;
  string band;
  string mode;
  int phase;
  int word;
  real delay;
  real value;
  real second;
  int table_points;
  if (model_loaded) return;
  table_points = 0;
  fd = $fopen(MpCasesFile, "r");
  if (fd == 0) begin
    $display("ERROR cannot open %s", MpCasesFile);
    errors++;
    return;
  end
  while ($fgets(line, fd) != 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "envelope %s %s %d %f %f", band, mode, phase, delay, value) == 5) begin
      model_envelope[$sformatf("%s %s %0d %0.2f", band, mode, phase, delay)] = value;
    end else if ($sscanf(line, "gain %s %s %d %f", band, mode, word, value) == 4) begin
      model_gain[{band, " ", mode}] = word;
    end else if ($sscanf(line, "jitter %s %s %f %f", band, mode, value, second) == 4) begin
      model_jitter_k[{band, " ", mode}] = value;
      model_loss_db[{band, " ", mode}] = second;
    end else if ($sscanf(line, "table %s %f %f", band, delay, value) == 3) begin
      real seen;
      seen = trk_table(band == "e1", delay);
      table_points++;
      if (seen - value > 1e-6 || value - seen > 1e-6) begin
        $display("ERROR correlation table of %s at %0.6f chip: %0.9f, the float model has %0.9f", band, delay, seen,
                 value);
        errors++;
      end
    end else begin
      $display("ERROR unparsed line in %s: %s", MpCasesFile, line);
      errors++;
    end
  end
  $fclose(fd);
  if (table_points == 0) begin
    $display("ERROR no table points in %s", MpCasesFile);
    errors++;
  end
  $display("TRK model cases loaded, %0d table points within 1e-6 of the C++ table", table_points);
  model_loaded = 1'b1;
endtask

function automatic real model_value(input string key);
  if (!model_envelope.exists(key)) begin
    $display("ERROR no model point %s", key);
    errors++;
    return 0.0;
  end
  return model_envelope[key];
endfunction

// Standard offsets of the band and the multipath set of a mode
// (narrow 3/32 and double-delta 3/32, 3/16 on E1; 1/4 and 1/2, 1 on E5a)
task automatic mp_config(input int chan, input bit is_e1, input int mode);
  string key;
  mp_load_cases();
  mp_dll_mode[chan] = mode;
  mp_band[chan] = 1'b1;
  mp_entry[chan] = 8;
  if (is_e1) mp_taps[chan] = mode == 2 ? '{-6, -3, 3, 6} : '{-16, -3, 3, 16};
  else mp_taps[chan] = mode == 2 ? '{-32, -16, 16, 32} : '{-32, -8, 8, 32};
  key = {band_name(is_e1), " ", mp_mode_name(mode == 0 ? 2 : mode)};
  mp_gain[chan] = model_gain.exists(key) ? model_gain[key] : 0;
endtask

task automatic mp_clear(input int chan);
  mp_dll_mode[chan] = 0;
  mp_taps[chan] = '{0, 0, 0, 0};
  mp_gain[chan] = 0;
  mp_entry[chan] = 0;
  mp_band[chan] = 1'b0;
  mp_noise_seed[chan] = 0;
  ray_amp[chan] = 0.0;
  force_tick[chan] = -1;
  forced[chan] = 1'b0;
  main_after_force[chan] = -1;
endtask

// Called by setup_channel before the model starts
task automatic mp_setup(input int chan, input bit is_e1);
  chan_cfg[chan].mp_off_e = TapOffsetW'(mp_taps[chan][0]);
  chan_cfg[chan].mp_off_ne = TapOffsetW'(mp_taps[chan][1]);
  chan_cfg[chan].mp_off_nl = TapOffsetW'(mp_taps[chan][2]);
  chan_cfg[chan].mp_off_l = TapOffsetW'(mp_taps[chan][3]);
  chan_cfg[chan].dll_mode = kg_dll_mode_e'(mp_dll_mode[chan][1:0]);
  chan_cfg[chan].dll_gain = 16'(mp_gain[chan]);
  chan_cfg[chan].mp_entry_windows = 8'(mp_entry[chan]);
  dump_log_tick[chan].delete();
  dump_log_set[chan].delete();
  dump_log_taps[chan].delete();
  coh_log_tick[chan].delete();
  coh_log_epochs[chan].delete();
  coh_log_set[chan].delete();
  tapset_arrival[chan].delete();
  tapset_apply[chan].delete();
  tapset_value[chan].delete();
  disc_set_mismatch[chan] = 0;
  hold_code[chan] = 1'b0;
endtask

// Both tap sets onto the model's configuration port
task automatic send_taps(input int chan);
  kg_corr_cfg_t view;
  int std_set[6];
  int mp_set[6];
  view = kg_corr_cfg_of(chan_cfg[chan]);
  std_set = '{int'(view.taps_std.ve), int'(view.taps_std.e), int'(view.taps_std.ne), int'(view.taps_std.nl),
              int'(view.taps_std.l), int'(view.taps_std.vl)};
  mp_set = '{int'(view.taps_mp.ve), int'(view.taps_mp.e), int'(view.taps_mp.ne), int'(view.taps_mp.nl),
             int'(view.taps_mp.l), int'(view.taps_mp.vl)};
  trk_taps(chan, std_set, mp_set);
endtask

task automatic mp_after_init(input int chan);
  if (mp_band[chan]) trk_band_limited(chan, 1);
  if (ray_amp[chan] != 0.0) begin
    trk_ray(chan, ray_delay[chan], ray_amp[chan], ray_phase_deg[chan], ray_fade_hz[chan], ray_at_s[chan],
            ray_ramp_s[chan]);
  end
  if (mp_noise_seed[chan] != 0) trk_reseed(chan, mp_noise_seed[chan]);
endtask

// ---------------------------------------------------------------------------
// Logs
// ---------------------------------------------------------------------------

function automatic void dump_seen(input kg_dump_t d);
  int chan;
  chan = int'(d.chan);
  dump_log_tick[chan].push_back(trk_tick(chan));
  dump_log_set[chan].push_back(d.tap_set);
  begin
    longint taps;
    taps = 0;
    for (int k = 0; k < 6; k++) taps = (taps << 8) | longint'(trk_active_offset(chan, k) & 8'hff);
    dump_log_taps[chan].push_back(taps);
  end
endfunction

function automatic void tapset_cmd(input int chan, input kg_nco_cmd_t cmd);
  if (cmd.gen == chan_gen[chan]) begin
    tapset_arrival[chan].push_back(last_dump_tick[chan]);
    tapset_apply[chan].push_back(extend_tick(chan, cmd.apply_tick));
    tapset_value[chan].push_back(cmd.tap_set);
  end
  trk_tapset(chan, extend_tick(chan, cmd.apply_tick), int'(cmd.gen), int'(cmd.tap_set));
endfunction

always @(posedge clk) begin
  if (rst_n && coh_txn_valid && coh_txn_ready && coh_txn.gen == chan_gen[int'(coh_txn.chan)]) begin
    automatic int chan = int'(coh_txn.chan);
    coh_log_tick[chan].push_back(extend_tick(chan, coh_txn.tick));
    coh_log_epochs[chan].push_back(int'(coh_txn.epochs));
    coh_log_set[chan].push_back(coh_txn.tap_set);
  end
  if (rst_n && disc_txn_valid && disc_txn_ready && disc_txn.gen == chan_gen[int'(disc_txn.chan)]) begin
    automatic int chan = int'(disc_txn.chan);
    automatic int last = coh_log_tick[chan].size() - 1;
    if (last < 0 || coh_log_tick[chan][last] != extend_tick(chan, disc_txn.tick)
        || coh_log_set[chan][last] != disc_txn.tap_set) begin
      disc_set_mismatch[chan]++;
    end
  end
end

// ---------------------------------------------------------------------------
// Window and set checks of one channel from from_tick on
// ---------------------------------------------------------------------------

typedef struct {
  int windows;
  int gaps;         // windows whose epochs do not match the dumps since the previous one
  int mixed;        // windows holding a dump of another set than the window's, or two sets of offsets
  int unjudged;     // windows without a verdict
  longint worst_hold;  // ticks from a 10 ms snapshot to the first verdict at or after it
  int changes;      // changes of set or offsets in the dumps
  int off_boundary; // changes not at the end of the window after the command's judged window
  int commands;
} mp_window_stats_t;

function automatic int dumps_between(input int chan, input longint after, input longint upto);
  int n;
  n = 0;
  foreach (dump_log_tick[chan][k]) begin
    if (dump_log_tick[chan][k] > after && dump_log_tick[chan][k] <= upto) n++;
  end
  return n;
endfunction

// Index of the last dump at or before a tick
function automatic int dumps_upto(input int chan, input longint upto);
  int last;
  last = 0;
  foreach (dump_log_tick[chan][k]) if (dump_log_tick[chan][k] <= upto) last = k;
  return last;
endfunction

function automatic mp_window_stats_t mp_windows(input int chan, input longint from_tick);
  mp_window_stats_t st;
  int first;
  st = '{default: 0};
  first = -1;
  foreach (coh_log_tick[chan][k]) begin
    if (coh_log_tick[chan][k] < from_tick || k == 0) continue;
    if (first < 0) first = k;
    st.windows++;
    if (dumps_between(chan, coh_log_tick[chan][k-1], coh_log_tick[chan][k]) != coh_log_epochs[chan][k]) st.gaps++;
    foreach (dump_log_tick[chan][j]) begin
      if (dump_log_tick[chan][j] > coh_log_tick[chan][k-1] && dump_log_tick[chan][j] <= coh_log_tick[chan][k]
          && (dump_log_set[chan][j] != coh_log_set[chan][k]
              || dump_log_taps[chan][j] != dump_log_taps[chan][dumps_upto(chan, coh_log_tick[chan][k])])) begin
        st.mixed++;
        break;
      end
    end
    begin
      bit judged;
      judged = 1'b0;
      foreach (verdict_tick[chan][v]) if (verdict_tick[chan][v] == coh_log_tick[chan][k]) judged = 1'b1;
      if (!judged) st.unjudged++;
    end
  end

  // Hold of every 10 ms snapshot up to the last verdict
  if (first >= 0 && verdict_tick[chan].size() > 0) begin
    longint last_verdict;
    last_verdict = verdict_tick[chan][verdict_tick[chan].size()-1];
    for (longint snap = (coh_log_tick[chan][first] / SnapTicks + 1) * SnapTicks; snap <= last_verdict;
         snap += SnapTicks) begin
      foreach (verdict_tick[chan][v]) begin
        if (verdict_tick[chan][v] >= snap) begin
          if (verdict_tick[chan][v] - snap > st.worst_hold) st.worst_hold = verdict_tick[chan][v] - snap;
          break;
        end
      end
    end
  end

  // Each set change must fall at the end of the window that was running
  // when the last command before it arrived
  for (int j = 1; j < dump_log_tick[chan].size(); j++) begin
    longint boundary;
    int cmd;
    longint expected;
    if ((dump_log_set[chan][j] == dump_log_set[chan][j-1] && dump_log_taps[chan][j] == dump_log_taps[chan][j-1])
        || dump_log_tick[chan][j-1] < from_tick) continue;
    st.changes++;
    boundary = dump_log_tick[chan][j-1];
    cmd = -1;
    foreach (tapset_arrival[chan][c]) if (tapset_arrival[chan][c] < boundary) cmd = c;
    expected = -1;
    if (cmd >= 0) begin
      foreach (coh_log_tick[chan][k]) begin
        if (coh_log_tick[chan][k] > tapset_arrival[chan][cmd]) begin
          expected = coh_log_tick[chan][k];
          break;
        end
      end
    end
    if (expected != boundary) begin
      st.off_boundary++;
      $display("TRK chan=%0d set change at t=%0.4f, expected at the window end t=%0.4f", chan,
               real'(boundary - start_tick[chan]) / TickHz,
               expected < 0 ? -1.0 : real'(expected - start_tick[chan]) / TickHz);
    end
  end
  foreach (tapset_arrival[chan][c]) if (tapset_arrival[chan][c] >= from_tick) st.commands++;
  return st;
endfunction

function automatic bit windows_clean(input mp_window_stats_t st);
  return st.gaps == 0 && st.mixed == 0 && st.unjudged == 0 && st.worst_hold <= HoldBoundTicks && st.off_boundary == 0;
endfunction

// ---------------------------------------------------------------------------
// Scheduled events between batches: code offsets forced by the testbench
// ---------------------------------------------------------------------------

task automatic mp_after_batch();
  if (!mp_hooks) return;
  for (int chan = 0; chan < NumChan; chan++) begin
    real code;
    if (!running[chan]) continue;
    if (force_tick[chan] >= 0 && !forced[chan] && trk_tick(chan) >= force_tick[chan]) begin
      // A negative slew moves the replica back, so the code error grows by
      // it. A slew word holds less than half a chip, so it goes in quarters.
      for (real left = force_chips[chan]; left > 1e-9 || left < -1e-9;) begin
        real part;
        part = left > 0.25 ? 0.25 : (left < -0.25 ? -0.25 : left);
        trk_slew(chan, trk_tick(chan), int'(chan_gen[chan]), 0, int'(-part * 4294967296.0), 0);
        left -= part;
      end
      if (force_hold[chan]) begin
        hold_code[chan] = 1'b1;
        hold_code_word[chan] = trk_true_code_word(chan);
      end
      forced[chan] = 1'b1;
    end
    code = trk_code_err(chan);
    if (code < 0.0) code = -code;
    if (forced[chan] && main_after_force[chan] < 0 && code < 0.15 && trk_tick(chan) > force_tick[chan] + 48_000)
      main_after_force[chan] = trk_tick(chan);
    if (forced[chan] && code > 0.3) main_after_force[chan] = -1;
  end
endtask

// Strongest of E, NE, P, NL and L on the model's correlation at a code
// error, with one ray: true when the prompt is the strongest
function automatic bit prompt_strongest(input bit is_e1, input int taps[4], input real err, input real delay,
                                        input real amp, input real phase_deg);
  real best;
  real prompt;
  int offsets[5];
  real c;
  real s;
  c = amp * $cos(phase_deg * 3.14159265358979 / 180.0);
  s = amp * $sin(phase_deg * 3.14159265358979 / 180.0);
  offsets = '{taps[0], taps[1], 0, taps[2], taps[3]};
  best = 0.0;
  prompt = 0.0;
  foreach (offsets[k]) begin
    real x;
    real re;
    real im;
    real mag;
    x = err + real'(offsets[k]) / 64.0;
    re = trk_table(int'(is_e1), x) + c * trk_table(int'(is_e1), x - delay);
    im = s * trk_table(int'(is_e1), x - delay);
    mag = $sqrt(re * re + im * im);
    if (offsets[k] == 0) prompt = mag;
    else if (mag > best) best = mag;
  end
  return prompt > best;
endfunction

// ---------------------------------------------------------------------------
// Per-epoch statistics over a span: code error mean and spread, epochs out
// of track and epochs taken in another set than wanted
// ---------------------------------------------------------------------------

longint stat_from[NumChan];
longint stat_to[NumChan];
int stat_want_set[NumChan];  // -1 any
real stat_sum[NumChan];
real stat_sq[NumChan];
int stat_count[NumChan];
int stat_off_track[NumChan];
int stat_wrong_set[NumChan];

task automatic stat_clear(input int chan, input real from_s, input real to_s, input int want_set);
  stat_from[chan] = start_tick[chan] + longint'(from_s * TickHz);
  stat_to[chan] = start_tick[chan] + longint'(to_s * TickHz);
  stat_want_set[chan] = want_set;
  stat_sum[chan] = 0.0;
  stat_sq[chan] = 0.0;
  stat_count[chan] = 0;
  stat_off_track[chan] = 0;
  stat_wrong_set[chan] = 0;
endtask

task automatic stat_run();
  forever begin
    bit done;
    longint tick_prev[NumChan];
    for (int chan = 0; chan < NumChan; chan++) tick_prev[chan] = trk_tick(chan);
    run_batch(done);
    if (done) break;
    mp_after_batch();
    for (int chan = 0; chan < NumChan; chan++) begin
      longint now;
      real code;
      if (!running[chan] || trk_tick(chan) == tick_prev[chan]) continue;
      now = trk_tick(chan);
      if (now <= stat_from[chan] || now > stat_to[chan]) continue;
      code = trk_code_err(chan);
      stat_sum[chan] += code;
      stat_sq[chan] += code * code;
      stat_count[chan]++;
      if (flags[chan].state != ChTrack || !flags[chan].phase_lock) stat_off_track[chan]++;
      if (stat_want_set[chan] >= 0 && trk_tap_set(chan) != stat_want_set[chan]) stat_wrong_set[chan]++;
    end
  end
endtask

function automatic real stat_mean(input int chan);
  return stat_count[chan] > 0 ? stat_sum[chan] / real'(stat_count[chan]) : 0.0;
endfunction

function automatic real stat_rms(input int chan);
  real mean;
  mean = stat_mean(chan);
  return stat_count[chan] > 1 ? $sqrt(stat_sq[chan] / real'(stat_count[chan]) - mean * mean) : -1.0;
endfunction

// ---------------------------------------------------------------------------
// Multipath error envelope: one ray at half amplitude, grown from 2.0 s to
// 3.0 s after the channel has entered its set, mean code error from 3.5 s
// to 4.5 s against the float model. +part=N runs the N-th group of up to
// NumChan cases: E1 standard, narrow and double-delta at every 0.05 chip from
// 0 to 1.5 chip in and against phase, then E5a standard and double-delta at
// six delays.
// ---------------------------------------------------------------------------

localparam real EnvelopeFloor = 0.005;
localparam real EnvelopeShare = 0.10;

task automatic test_mp_envelope(input int seed);
  int part;
  int case_band[$];
  int case_mode[$];
  int case_phase[$];
  real case_delay[$];
  int first;
  int count;
  int misses;
  real e5a_delays[6] = '{0.1, 0.25, 0.5, 0.75, 1.0, 1.25};
  real cn0;
  real ramp;
  if (!$value$plusargs("part=%d", part)) part = 0;
  // Other levels and ramps for diagnosis only; the make target uses the defaults
  if (!$value$plusargs("cn0=%f", cn0)) cn0 = 45.0;
  if (!$value$plusargs("ramp=%f", ramp)) ramp = -0.8;
  mp_load_cases();
  for (int mode = 0; mode < 3; mode++)
    for (int phase = 0; phase < 2; phase++)
      for (int k = 0; k <= 30; k++) begin
        case_band.push_back(1);
        case_mode.push_back(mode);
        case_phase.push_back(phase);
        case_delay.push_back(real'(k) * 0.05);
      end
  for (int mode = 0; mode < 3; mode += 2)
    for (int phase = 0; phase < 2; phase++)
      foreach (e5a_delays[k]) begin
        case_band.push_back(0);
        case_mode.push_back(mode);
        case_phase.push_back(phase);
        case_delay.push_back(e5a_delays[k]);
      end
  first = part * NumChan;
  count = case_band.size() - first;
  if (count > NumChan) count = NumChan;
  if (count <= 0) begin
    $display("ERROR envelope part %0d is empty (%0d cases)", part, case_band.size());
    errors++;
    return;
  end
  for (int chan = 0; chan < count; chan++) begin
    int index;
    bit is_e1;
    index = first + chan;
    is_e1 = case_band[index] == 1;
    mp_clear(chan);
    mp_config(chan, is_e1, case_mode[index]);
    ray_delay[chan] = case_delay[index];
    ray_amp[chan] = 0.5;
    ray_phase_deg[chan] = case_phase[index] == 0 ? 0.0 : 180.0;
    ray_fade_hz[chan] = 0.0;
    ray_at_s[chan] = 2.0;
    ray_ramp_s[chan] = 1.0;
    integrity_clear(chan);
    start_tick[chan] = 0;
    setup_channel(chan, is_e1, 3, cn0, 2000.0, ramp, 3.0, 0.0, 0, 0, 4.5, 1.0, seed * 53 + index);
    stat_clear(chan, 3.5, 4.5, case_mode[index] == 0 ? 0 : 1);
  end
  stat_run();
  misses = 0;
  $display("TRK envelope band mode phase delay_chip model_chip measured_chip miss_chip limit_chip epochs off_track wrong_set slews result");
  for (int chan = 0; chan < count; chan++) begin
    int index;
    string key;
    real expected;
    real measured;
    real miss;
    real limit;
    bit ok;
    index = first + chan;
    key = $sformatf("%s %s %0d %0.2f", band_name(case_band[index] == 1), mp_mode_name(case_mode[index]),
                    case_phase[index], case_delay[index]);
    expected = model_value(key);
    measured = stat_mean(chan);
    miss = measured - expected;
    if (miss < 0.0) miss = -miss;
    limit = EnvelopeShare * (expected < 0.0 ? -expected : expected);
    if (limit < EnvelopeFloor) limit = EnvelopeFloor;
    ok = stat_count[chan] > 0 && miss <= limit && stat_off_track[chan] == 0 && stat_wrong_set[chan] == 0
        && reacq_seen[chan] == 0;
    $display("TRK envelope %4s %12s %5s %10.2f %10.4f %13.4f %9.4f %10.4f %6d %9d %9d %5d %s",
             band_name(case_band[index] == 1), mp_mode_name(case_mode[index]),
             case_phase[index] == 0 ? "  in" : "anti", case_delay[index], expected, measured, miss, limit,
             stat_count[chan], stat_off_track[chan], stat_wrong_set[chan], slew_count[chan], ok ? "pass" : "MISS");
    if (!ok) misses++;
  end
  $display("TRK envelope part=%0d cases=%0d misses=%0d", part, count, misses);
  if (misses != 0) errors++;
endtask

// ---------------------------------------------------------------------------
// Code jitter without a ray: E1 narrow and double-delta at 30 to 45 dB-Hz,
// T_I 4 and 20 ms, against the coherent early-minus-late expression of the
// band-limited function (dv/model/kg_multipath.py). Channels pull in at
// 45 dB-Hz, enter the set and drop to their level at 2 s. Copies of every
// point on other noise are pooled.
// ---------------------------------------------------------------------------

localparam real JitterTolerance = 0.20;

task automatic test_mp_jitter(input int seed, input real seconds);
  localparam int Points = 16;
  real cn0[4] = '{30.0, 35.0, 40.0, 45.0};
  int copies;
  int misses;
  copies = NumChan / Points;
  if (copies < 1) copies = 1;
  for (int chan = 0; chan < Points * copies && chan < NumChan; chan++) begin
    int point;
    point = chan % Points;
    mp_clear(chan);
    mp_config(chan, 1'b1, (point / 8) == 0 ? 1 : 2);
    integrity_clear(chan);
    start_tick[chan] = 0;
    setup_channel(chan, 1'b1, ((point / 4) % 2) == 0 ? 1 : 3, 45.0, 2000.0, -0.8, 3.0, 0.0, 0, 0, seconds, 1.0,
                  seed * 59 + chan);
    trk_level(chan, 2.0, cn0[point % 4] - 45.0);
    stat_clear(chan, 3.0, seconds, 1);
  end
  stat_run();
  for (int chan = 0; chan < Points * copies && chan < NumChan; chan++) begin
    if (reacq_seen[chan] != 0) begin
      $display("ERROR jitter channel %0d reached reacquisition", chan);
      errors++;
    end
  end
  misses = 0;
  $display("TRK jitter mode cn0 ti_ms bn_hz epochs measured_chip expected_chip ratio off_track wrong_set result");
  for (int point = 0; point < Points; point++) begin
    real sum;
    real sq;
    int n;
    int off;
    int wrong;
    real measured;
    real expected;
    real ti_s;
    real k;
    real loss;
    string key;
    bit ok;
    sum = 0.0;
    sq = 0.0;
    n = 0;
    off = 0;
    wrong = 0;
    for (int chan = point; chan < Points * copies && chan < NumChan; chan += Points) begin
      real mean;
      mean = stat_mean(chan);
      // Pool the spread about each channel's own mean
      sq += stat_sq[chan] - real'(stat_count[chan]) * mean * mean;
      n += stat_count[chan];
      off += stat_off_track[chan];
      wrong += stat_wrong_set[chan];
    end
    measured = n > 1 ? $sqrt(sq / real'(n)) : -1.0;
    ti_s = ((point / 4) % 2) == 0 ? 0.004 : 0.020;
    key = {"e1 ", mp_mode_name((point / 8) == 0 ? 1 : 2)};
    k = model_jitter_k.exists(key) ? model_jitter_k[key] : -1.0;
    loss = model_loss_db.exists(key) ? model_loss_db[key] : 0.0;
    expected = k > 0.0 ? $sqrt(5.0 * (1.0 - 0.5 * 5.0 * ti_s) * k / (10.0 ** ((cn0[point % 4] - loss) / 10.0)))
        : -1.0;
    // Epochs out of track or lock are counted and printed, not judged
    ok = n > 1 && expected > 0.0 && measured >= (1.0 - JitterTolerance) * expected
        && measured <= (1.0 + JitterTolerance) * expected && wrong == 0;
    $display("TRK jitter %12s %4.0f %5d %5.1f %6d %13.5f %13.5f %5.2f %9d %9d %s", mp_mode_name((point / 8) == 0 ? 1 : 2),
             cn0[point % 4], int'(ti_s * 1000.0), 5.0, n, measured, expected, expected > 0.0 ? measured / expected : 0.0,
             off, wrong, ok ? "pass" : "MISS");
    if (!ok) misses++;
  end
  if (misses != 0) errors++;
endtask

// ---------------------------------------------------------------------------
// Tap set changes (design review findings 16, 17 and 22). Channels 0 to 3
// switch between the sets as the host turns the DLL mode off and on, at T_I
// 4 and 100 ms on E1 and 4 ms on E5a; channel 2 also sees an offset commit
// every 90 ms. Channel 4 is stopped in the multipath set and loaded 0.2 chip
// off, channel 5 slips in the multipath set, channels 6 and 7 stay in it.
// Every window must hold one set, every epoch must be judged, no snapshot
// may wait past the hold bound, and every change must fall at the end of
// the window after the verdict that sent it.
// ---------------------------------------------------------------------------

task automatic host_dll_mode(input int chan, input int mode);
  chan_cfg[chan].dll_mode = kg_dll_mode_e'(mode[1:0]);
endtask

// Pulse of a host commit that changes a running channel's offsets, as
// kg_host gives it to kg_lock
task automatic offsets_committed(input int chan);
  @(negedge clk);
  offset_commit[chan] = 1'b1;
  @(negedge clk);
  offset_commit[chan] = 1'b0;
endtask

// Offset commit to a running channel: the configuration port changes at
// once and kg_lock is told, so that the slot takes it at a window boundary
task automatic host_offsets(input int chan, input int taps[4]);
  chan_cfg[chan].mp_off_e = TapOffsetW'(taps[0]);
  chan_cfg[chan].mp_off_ne = TapOffsetW'(taps[1]);
  chan_cfg[chan].mp_off_nl = TapOffsetW'(taps[2]);
  chan_cfg[chan].mp_off_l = TapOffsetW'(taps[3]);
  send_taps(chan);
  offsets_committed(chan);
endtask

task automatic test_mp_switch(input int seed);
  localparam int Cases = 8;
  localparam real RunS = 4.5;
  localparam real LoadS = 2.5;
  localparam real SlipS = 3.0;
  localparam real QuietS = 3.8;
  bit is_e1[Cases] = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1};
  int ti[Cases] = '{1, 7, 7, 1, 3, 3, 1, 7};
  int mode[Cases] = '{2, 2, 2, 2, 2, 2, 1, 1};
  real toggle_s[Cases] = '{0.37, 0.53, 0.0, 0.29, 0.0, 0.0, 0.0, 0.0};
  int wide[4] = '{-8, -4, 4, 8};
  int near[4] = '{-6, -3, 3, 6};
  int commits;
  longint load_tick;
  longint next_toggle[Cases];
  longint next_commit;
  bit loaded;
  int slip_set_drops;
  longint track_tick_after_load;
  longint first_mp_after_load;
  real worst_code_after_load;
  mp_hooks = 1'b1;
  for (int chan = 0; chan < Cases; chan++) begin
    mp_clear(chan);
    mp_config(chan, is_e1[chan], mode[chan]);
    // Two windows to enter at 100 ms, so that the set is entered between toggles
    if (ti[chan] == 7) mp_entry[chan] = 2;
    integrity_clear(chan);
    start_tick[chan] = 0;
    setup_channel(chan, is_e1[chan], ti[chan], 45.0, 2000.0, -0.8, 3.0, 0.02, 0, 0, RunS, 1.5, seed * 61 + chan);
    next_toggle[chan] = toggle_s[chan] > 0.0 ? longint'(1.5 * TickHz) : -1;
  end
  trk_phase_event(5, start_tick[5], SlipS, 0.5, 0.0);
  next_commit = longint'(2.0 * TickHz);
  commits = 0;
  loaded = 1'b0;
  load_tick = -1;
  track_tick_after_load = -1;
  first_mp_after_load = -1;
  worst_code_after_load = 0.0;

  forever begin
    bit done;
    longint now;
    run_batch(done);
    if (done) break;
    now = trk_tick(0);
    // DLL mode off and on
    for (int chan = 0; chan < Cases; chan++) begin
      if (next_toggle[chan] >= 0 && trk_tick(chan) >= next_toggle[chan] && trk_tick(chan) < longint'(QuietS * TickHz)) begin
        host_dll_mode(chan, int'(chan_cfg[chan].dll_mode) == 0 ? mode[chan] : 0);
        next_toggle[chan] += longint'(toggle_s[chan] * TickHz);
      end
    end
    // Offset commits on channel 2 every 90 ms
    if (trk_tick(2) >= next_commit && trk_tick(2) < longint'(QuietS * TickHz)) begin
      if (commits % 2 == 0) host_offsets(2, wide);
      else host_offsets(2, near);
      commits++;
      next_commit += longint'(0.09 * TickHz);
    end
    // Stop in the multipath set, then load 0.2 chip off
    if (!loaded && trk_tick(4) >= longint'(LoadS * TickHz)) begin
      $display("TRK chan=4 set=%0d state=%0d before the stop", trk_tap_set(4), flags[4].state);
      stop_channel(4);
      repeat (20) @(posedge clk);
      start_tick[4] = trk_tick(4) + 240_000;
      load_tick = start_tick[4];
      integrity_clear(4);
      setup_channel(4, 1'b1, 3, 45.0, 2000.0, -0.8, 3.0, 0.2, 0, 0, RunS - LoadS - 0.01, 1.0, seed * 67 + 4);
      loaded = 1'b1;
    end
    if (loaded && trk_tick(4) > load_tick) begin
      real code;
      code = trk_code_err(4);
      if (code < 0.0) code = -code;
      if (flags[4].state == ChTrack && track_tick_after_load < 0) track_tick_after_load = trk_tick(4);
      if (trk_tap_set(4) == 1 && first_mp_after_load < 0) first_mp_after_load = trk_tick(4);
      if (trk_tick(4) > load_tick + longint'(1.0 * TickHz) && code > worst_code_after_load) worst_code_after_load = code;
    end
  end

  $display("TRK switch chan band ti_step mode windows gaps mixed unjudged worst_hold_ms changes off_boundary commands late stale disc_set reacq result");
  for (int chan = 0; chan < Cases; chan++) begin
    mp_window_stats_t st;
    bit ok;
    st = mp_windows(chan, start_tick[chan] + longint'(1.5 * TickHz));
    ok = windows_clean(st) && trk_tapset_late(chan) == 0 && disc_set_mismatch[chan] == 0 && reacq_seen[chan] == 0
        && commands_clean(chan) && st.windows > 0;
    // Channels that switch must have switched, the others must be in the set
    if (chan <= 3) ok = ok && st.changes >= 2;
    if (chan == 2) ok = ok && st.commands >= 2;
    if (chan >= 6) ok = ok && trk_tap_set(chan) == 1;
    // The last commit has reached the slot by the end
    if (chan == 2) begin
      kg_corr_cfg_t view;
      view = kg_corr_cfg_of(chan_cfg[chan]);
      ok = ok && trk_tap_set(chan) == 1 && trk_active_offset(chan, 1) == int'(view.taps_mp.e)
          && trk_active_offset(chan, 2) == int'(view.taps_mp.ne) && trk_active_offset(chan, 3) == int'(view.taps_mp.nl)
          && trk_active_offset(chan, 4) == int'(view.taps_mp.l);
      begin
        int distinct;
        distinct = 0;
        for (int j = 1; j < dump_log_taps[chan].size(); j++)
          if (dump_log_taps[chan][j] != dump_log_taps[chan][j-1]) distinct++;
        $display("TRK chan=2 offset changes in the dumps=%0d applied=%0d first=%h last=%h", distinct, trk_tapset_applied(chan),
                 dump_log_taps[chan][0], dump_log_taps[chan][dump_log_taps[chan].size()-1]);
      end
      $display("TRK commits chan=2 commits=%0d slot_offsets=%0d,%0d,%0d,%0d configured=%0d,%0d,%0d,%0d", commits,
               trk_active_offset(chan, 1), trk_active_offset(chan, 2), trk_active_offset(chan, 3),
               trk_active_offset(chan, 4), int'(view.taps_mp.e), int'(view.taps_mp.ne), int'(view.taps_mp.nl),
               int'(view.taps_mp.l));
    end
    $display("TRK switch %4d %4s %7d %12s %7d %4d %5d %8d %13.1f %7d %12d %8d %4d %5d %8d %5d %s", chan,
             band_name(is_e1[chan]), ti[chan], mp_mode_name(mode[chan]), st.windows, st.gaps, st.mixed,
             st.unjudged, real'(st.worst_hold) / TickHz * 1000.0, st.changes, st.off_boundary, st.commands,
             trk_tapset_late(chan), trk_tapset_stale(chan), disc_set_mismatch[chan], reacq_seen[chan],
             ok ? "pass" : "FAIL");
    if (!ok) errors++;
  end

  // Load in the multipath set: pull-in on the standard set, then the set again
  begin
    bit ok;
    ok = track_tick_after_load >= 0 && worst_code_after_load < 0.05
        && (first_mp_after_load < 0 || first_mp_after_load > track_tick_after_load) && trk_tap_set(4) == 1;
    $display("TRK load chan=4 code_err=0.2 track_s=%0.3f first_mp_s=%0.3f worst_code_after_1s=%0.4f set_at_end=%0d %s",
             track_tick_after_load < 0 ? -1.0 : real'(track_tick_after_load - load_tick) / TickHz,
             first_mp_after_load < 0 ? -1.0 : real'(first_mp_after_load - load_tick) / TickHz,
             worst_code_after_load, trk_tap_set(4), ok ? "pass" : "FAIL");
    if (!ok) errors++;
  end

  // Slip in the multipath set: flagged, and the set kept
  begin
    int slips;
    int drops;
    bit ok;
    slips = 0;
    foreach (verdict_tick[5][v]) begin
      if (verdict_tick[5][v] >= longint'(SlipS * TickHz) && verdict_tick[5][v] < longint'((SlipS + 0.5) * TickHz)
          && verdict_slip[5][v]) slips++;
    end
    drops = 0;
    foreach (tapset_arrival[5][c]) begin
      if (tapset_arrival[5][c] >= longint'(SlipS * TickHz) && tapset_value[5][c] == 1'b0) drops++;
    end
    ok = slips > 0 && drops == 0 && trk_tap_set(5) == 1;
    $display("TRK slip chan=5 slips_flagged=%0d commands_to_standard=%0d set_at_end=%0d %s", slips, drops,
             trk_tap_set(5), ok ? "pass" : "FAIL");
    if (!ok) errors++;
  end
  mp_hooks = 1'b0;
endtask

// ---------------------------------------------------------------------------
// Verdict in the multipath set (design review findings 18 and 19). E1
// double-delta channels are forced half the inner spacing and 0.2 chip off
// with the code rate held (the code test must catch them), E1 and E5a
// channels track a ray at 0.25 chip (it must not), E1 channels in the set are
// forced half a chip off, four at 30 dB-Hz and two at 40 (they must reach the
// main peak within 2 s), and a
// 200 ms fade 25 dB deep must give back phase lock within 1 s and the set.
// Expected outcomes of the code test come from the model's correlation.
// ---------------------------------------------------------------------------

task automatic test_mp_integrity(input int seed);
  localparam int Cases = 22;
  localparam real ForceS = 2.5;
  localparam real RunS = 5.5;
  localparam real FadeS = 3.0;
  // kind: 0 forced offset, 1 ray, 2 side peak, 3 fade
  int kind[Cases] = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 2, 2, 2, 2};
  bit is_e1[Cases] = '{1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 1, 1, 1, 1, 1, 1, 0, 0, 1, 1, 1, 1};
  int mode[Cases] = '{2, 2, 2, 2, 1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2};
  real offset[Cases] = '{0.046875, -0.046875, 0.2, -0.2, 0.2, 0.0, 0, 0, 0, 0, 0.5, -0.5, 0.5, -0.5, 0, 0, 0, 0, 0.5,
                         -0.5, 0.5, -0.5};
  real cn0[Cases] = '{45, 45, 45, 45, 45, 45, 45, 45, 45, 45, 30, 30, 40, 40, 40, 40, 40, 40, 30, 30, 30, 30};
  int ti[Cases] = '{3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 7, 3, 7, 3, 3, 3, 3};
  real ray_phase[Cases] = '{0, 0, 0, 0, 0, 0, 0, 180, 0, 180, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  if (NumChan < Cases) begin
    $display("ERROR mp_integrity needs %0d channels", Cases);
    errors++;
    return;
  end
  mp_hooks = 1'b1;
  for (int chan = 0; chan < Cases; chan++) begin
    mp_clear(chan);
    mp_config(chan, is_e1[chan], mode[chan]);
    integrity_clear(chan);
    start_tick[chan] = 0;
    if (kind[chan] == 1) begin
      ray_delay[chan] = 0.25;
      ray_amp[chan] = 0.5;
      ray_phase_deg[chan] = ray_phase[chan];
      ray_at_s[chan] = 2.0;
      ray_ramp_s[chan] = 0.5;
    end
    setup_channel(chan, is_e1[chan], ti[chan], cn0[chan], 2000.0, kind[chan] == 0 ? 0.0 : -0.8, 3.0, 0.02, 0, 0,
                  RunS, 1.5, seed * 71 + chan);
    if ((kind[chan] == 0 && offset[chan] != 0.0) || kind[chan] == 2) begin
      force_tick[chan] = longint'(ForceS * TickHz);
      force_chips[chan] = offset[chan];
      force_hold[chan] = kind[chan] == 0;
    end
    if (kind[chan] == 3) begin
      trk_level(chan, FadeS, -25.0);
      trk_level(chan, FadeS + 0.2, 0.0);
      fade_from[chan] = longint'(FadeS * TickHz);
      fade_to[chan] = longint'((FadeS + 0.2) * TickHz);
    end
  end
  integrity_run();

  $display("TRK integrity chan kind band mode offset_chip ray_deg expect_caught valid judged share set_at_end result");
  for (int chan = 0; chan < Cases; chan++) begin
    int judged;
    int valid;
    bit ok;
    bit caught;
    real share;
    real settled;
    string detail;
    judged = 0;
    valid = 0;
    caught = 1'b0;
    detail = "";
    if (kind[chan] == 0) begin
      // Prompt not the strongest at the forced offset: every window after
      // the code average has seen it is judged not good
      caught = offset[chan] != 0.0 && !prompt_strongest(is_e1[chan], mp_taps[chan], offset[chan], 0.0, 0.0, 0.0);
      count_valid(chan, longint'((ForceS + 0.5) * TickHz), judged, valid);
      share = judged > 0 ? real'(valid) / real'(judged) : 0.0;
      ok = judged > 0 && (caught ? valid == 0 : share >= 0.99) && trk_tap_set(chan) == 1;
    end else if (kind[chan] == 1) begin
      settled = model_value($sformatf("%s double_delta %0d 0.25", band_name(is_e1[chan]),
                                      ray_phase[chan] == 0.0 ? 0 : 1));
      caught = !prompt_strongest(is_e1[chan], mp_taps[chan], settled, 0.25, 0.5, ray_phase[chan]);
      count_valid(chan, longint'(3.0 * TickHz), judged, valid);
      share = judged > 0 ? real'(valid) / real'(judged) : 0.0;
      ok = judged > 0 && (caught ? valid == 0 : share >= 0.99) && trk_tap_set(chan) == 1;
      detail = $sformatf(" settled_model=%0.4f", settled);
    end else if (kind[chan] == 2) begin
      int good_before;
      bit sign_ok;
      real main_s;
      longint limit;
      // Valid snapshots after the force, up to the later of the slew and the
      // main peak, as in trk_side_peak
      limit = side_slew_tick[chan] > main_after_force[chan] ? side_slew_tick[chan] : main_after_force[chan];
      good_before = 0;
      for (int k = 1; k < snap_tick[chan].size(); k++) begin
        if (snap_tick[chan][k] <= force_tick[chan] || (limit >= 0 && snap_tick[chan][k] >= limit)) continue;
        if (snap_valid(chan, k)) good_before++;
      end
      sign_ok = offset[chan] > 0.0 ? side_slew_value[chan] > 0 : side_slew_value[chan] < 0;
      main_s = main_after_force[chan] < 0 ? -1.0 : real'(main_after_force[chan] - force_tick[chan]) / TickHz;
      count_valid(chan, longint'((RunS - 0.5) * TickHz), judged, valid);
      share = judged > 0 ? real'(valid) / real'(judged) : 0.0;
      ok = side_slews[chan] <= 1 && (sign_ok || side_slews[chan] == 0) && main_s >= 0.0 && main_s <= 2.0
          && good_before == 0 && reacq_seen[chan] == 0 && flags[chan].state == ChTrack;
      detail = $sformatf(" side_slews=%0d slew_chip=%0.3f slew_s=%0.3f main_after_s=%0.3f valid_before=%0d",
                         side_slews[chan], real'(side_slew_value[chan]) / 4294967296.0,
                         side_slew_tick[chan] < 0 ? -1.0 : real'(side_slew_tick[chan] - force_tick[chan]) / TickHz,
                         main_s, good_before);
    end else begin
      real after;
      after = relock_tick[chan] < 0 ? -1.0 : real'(relock_tick[chan] - fade_to[chan]) / TickHz;
      count_valid(chan, longint'((RunS - 1.0) * TickHz), judged, valid);
      share = judged > 0 ? real'(valid) / real'(judged) : 0.0;
      ok = relock_tick[chan] >= 0 && after <= 1.0 && reacq_seen[chan] == 0 && trk_tap_set(chan) == 1;
      detail = $sformatf(" relock_after_s=%0.3f", after);
    end
    $display("TRK integrity %4d %4d %4s %12s %11.4f %7.0f %13d %5d %6d %5.3f %10d %s%s", chan, kind[chan],
             band_name(is_e1[chan]), mp_mode_name(mode[chan]), offset[chan], kind[chan] == 1 ? ray_phase[chan] : 0.0,
             caught, valid, judged, share, trk_tap_set(chan), ok ? "pass" : "FAIL", detail);
    if (!ok) errors++;
  end
  mp_hooks = 1'b0;
endtask

// ---------------------------------------------------------------------------
// Settled availability in the multipath set against the standard set on the
// same noise: pairs of channels, one with the DLL mode off, on E1 and E5a at
// T_I 4 and 20 ms and 35 to 48 dB-Hz
// ---------------------------------------------------------------------------

task automatic test_mp_avail(input int seed, input real seconds);
  real cn0[4] = '{35.0, 40.0, 45.0, 48.0};
  int cases;
  int misses;
  cases = 32;
  if (cases > NumChan) begin
    $display("ERROR mp_avail needs %0d channels", cases);
    errors++;
    return;
  end
  for (int chan = 0; chan < cases; chan++) begin
    int pair;
    bit is_e1;
    pair = chan / 2;
    is_e1 = (pair % 2) == 0;
    mp_clear(chan);
    mp_config(chan, is_e1, chan % 2 == 0 ? 0 : 2);
    mp_noise_seed[chan] = seed * 1000 + pair + 1;
    integrity_clear(chan);
    start_tick[chan] = 0;
    setup_channel(chan, is_e1, ((pair / 2) % 2) == 0 ? 1 : 3, cn0[pair / 4], 2000.0, -0.8, 3.0, 0.05, 0, 0, seconds,
                  1.2, seed * 43 + pair);
    clear_causes(chan);
  end
  integrity_run();
  misses = 0;
  $display("TRK avail band ti_ms cn0 judged_std valid_std share_std judged_mp valid_mp share_mp set_at_end result not_good_from_1.2s_std/mp: code phase doubt turn unlocked slip side");
  for (int pair = 0; pair < cases / 2; pair++) begin
    int judged[2];
    int valid[2];
    real share[2];
    bit ok;
    for (int side = 0; side < 2; side++) begin
      int chan;
      chan = 2 * pair + side;
      judged[side] = 0;
      valid[side] = 0;
      if (sync_tick[chan] >= 0) count_valid(chan, sync_tick[chan] + longint'(SettledAfterSyncS * TickHz), judged[side], valid[side]);
      share[side] = judged[side] > 0 ? real'(valid[side]) / real'(judged[side]) : 0.0;
    end
    ok = judged[0] > 0 && judged[1] > 0 && share[1] >= share[0] && trk_tap_set(2 * pair + 1) == 1;
    $display("TRK avail %4s %5d %4.0f %10d %9d %9.4f %9d %8d %8.4f %10d %s %0d/%0d %0d/%0d %0d/%0d %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
             band_name((pair % 2) == 0), ((pair / 2) % 2) == 0 ? 4 : 20, cn0[pair / 4], judged[0], valid[0], share[0],
             judged[1], valid[1], share[1], trk_tap_set(2 * pair + 1), ok ? "pass" : "MISS", bad_code[2 * pair],
             bad_code[2 * pair + 1], bad_phase[2 * pair], bad_phase[2 * pair + 1], bad_doubt[2 * pair],
             bad_doubt[2 * pair + 1], bad_turn[2 * pair], bad_turn[2 * pair + 1], bad_lock[2 * pair],
             bad_lock[2 * pair + 1], bad_slip[2 * pair], bad_slip[2 * pair + 1], bad_side[2 * pair],
             bad_side[2 * pair + 1]);
    if (!ok) misses++;
  end
  if (misses != 0) errors++;
endtask
