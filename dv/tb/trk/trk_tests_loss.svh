// Dump-level test of a signal lost for good

// Windows to see a 25 dB fade by window SNR level, from the fade table of the
// kg_lock section (zero where the table gives no figure). A loss for good is
// deeper than 25 dB, so it must be seen no later.
localparam real FadeSeeWindows[16] = '{
    0.0, 0.0, 124.0, 54.0, 28.0, 16.0, 7.3, 3.8, 2.2, 1.1, 1.0, 1.0, 1.0, 1.0, 1.0, 1.0
};

// The model applies a level change at its sub-steps (under 1,600 ticks), so a
// window counts as noise alone only if it starts this long after the loss
localparam longint LossMargin = 2_048;

// Flags after each verdict of a channel, in the order of verdict_tick
bit loss_hooks = 1'b0;
kg_chan_state_e loss_state[NumChan][$];
int loss_slips[NumChan][$];
real loss_cn0[NumChan][$];
int loss_ti[NumChan][$];
bit loss_locked[NumChan][$];
int loss_merged[NumChan];

task automatic loss_clear(input int chan);
  loss_state[chan].delete();
  loss_slips[chan].delete();
  loss_cn0[chan].delete();
  loss_ti[chan].delete();
  loss_locked[chan].delete();
  loss_merged[chan] = 0;
endtask

// Called by integrity_run after every batch. A channel gives at most one dump
// a batch, so at most one verdict is new.
task automatic loss_after_batch();
  if (!loss_hooks) return;
  for (int chan = 0; chan < NumChan; chan++) begin
    if (!running[chan]) continue;
    if (loss_state[chan].size() + 1 < verdict_tick[chan].size()) loss_merged[chan]++;
    while (loss_state[chan].size() < verdict_tick[chan].size()) begin
      loss_state[chan].push_back(flags[chan].state);
      loss_slips[chan].push_back(int'(flags[chan].slip_count));
      loss_cn0[chan].push_back(real'(flags[chan].cn0) / 256.0);
      loss_ti[chan].push_back(int'(flags[chan].ti_step));
      loss_locked[chan].push_back(flags[chan].state == ChTrack && flags[chan].synced && flags[chan].phase_lock);
    end
  end
endtask

function automatic int snr_level(input real snr_db);
  int level;
  level = $rtoi($floor(snr_db / 2.0)) + 2;
  if (level < 0) level = 0;
  if (level > 15) level = 15;
  return level;
endfunction

// States after each verdict from the given one on, one letter a window (idle,
// pull-in, sync, track, coast, reacquisition), at most count of them
function automatic string loss_states(input int chan, input int from, input int count);
  string text;
  text = "";
  for (int k = from; k >= 0 && k < loss_state[chan].size() && k < from + count; k++) begin
    case (loss_state[chan][k])
      ChIdle: text = {text, "I"};
      ChPullIn: text = {text, "P"};
      ChSecSync: text = {text, "S"};
      ChTrack: text = {text, "T"};
      ChCoast: text = {text, "C"};
      ChReacq: text = {text, "R"};
      default: text = {text, "?"};
    endcase
  end
  return text;
endfunction

// Use case 2 on a total loss. Channels track in steady state, then the
// signal is removed and noise alone remains. Each must coast within the
// fade table's time for its level, stay in coast, and drop to reacquisition
// when its coast time passes the coast limit of its configuration (the
// window after which the time first exceeds the limit, give or take one).
// From the first window that starts after the loss, no window may report a
// slip, raise the slip count or be good, and no snapshot may be valid.
task automatic test_loss(input int seed, input int runs);
  localparam int Cases = 4;
  localparam real AfterLoss = 1.0;
  localparam real LowerAt = 0.8;
  bit is_e1[Cases] = '{1'b1, 1'b0, 1'b1, 1'b0};
  int step[Cases] = '{1, 0, 3, 3};
  int ti_ms[Cases] = '{4, 1, 20, 20};
  real cn0[Cases] = '{48.0, 48.0, 35.0, 35.0};
  int coast_units[Cases] = '{2, 2, 20, 20};
  real loss_at[Cases] = '{1.2, 1.2, 2.2, 2.2};
  int case_fail[Cases];
  int case_setup[Cases];
  int case_returns[Cases];
  int case_slips[Cases];
  int case_good[Cases];
  int case_valid[Cases];
  int case_late[Cases];
  int case_never[Cases];
  int case_channels[Cases];
  int round;
  round = 0;
  loss_hooks = 1'b1;
  $display("TRK case band ti_ms cn0 coast_ms seed cn0_est level see_allow coast_win returns track_win slips slip_flags good_after valid_after reacq_win reacq_expect reacq_ms result");
  for (int index = 0; index < Cases; index++) begin
    case_fail[index] = 0;
    case_setup[index] = 0;
    case_returns[index] = 0;
    case_slips[index] = 0;
    case_good[index] = 0;
    case_valid[index] = 0;
    case_late[index] = 0;
    case_never[index] = 0;
    case_channels[index] = 0;
    for (int first = 0; first < runs; first += NumChan) begin
      int members;
      longint base;
      members = runs - first < NumChan ? runs - first : NumChan;
      base = longint'(round) * 120_000_000;
      round++;
      for (int chan = 0; chan < members; chan++) begin
        real start_cn0;
        start_cn0 = cn0[index] < 40.0 ? 40.0 : cn0[index];
        integrity_clear(chan);
        loss_clear(chan);
        start_tick[chan] = base;
        setup_channel(chan, is_e1[index], step[index], start_cn0, 2000.0, -0.8, 3.0, 0.05, 0, 0,
                      loss_at[index] + AfterLoss, loss_at[index], seed * 1013 + index * 101 + first + chan);
        chan_cfg[chan].coast_limit = 8'(coast_units[index]);
        if (start_cn0 != cn0[index]) trk_level(chan, LowerAt, cn0[index] - start_cn0);
        trk_level(chan, loss_at[index], -300.0);
      end
      integrity_run();
      for (int chan = 0; chan < members; chan++) begin
        longint loss_tick;
        longint window_ticks;
        int last_before;
        int first_after;
        int total;
        real loss_db;
        real est;
        int est_windows;
        int level;
        int allow;
        int coast_k;
        int reacq_k;
        int expect_k;
        int returns;
        int track_windows;
        int left_reacq;
        int slips;
        int slip_flags;
        int good_after;
        int valid_after;
        bit setup_ok;
        bit ok;
        string why;
        string result;
        loss_tick = start_tick[chan] + longint'(loss_at[index] * TickHz);
        window_ticks = longint'(ti_ms[index]) * 24_000;
        total = loss_state[chan].size();
        last_before = -1;
        first_after = -1;
        for (int k = 0; k < total; k++) begin
          if (verdict_tick[chan][k] <= loss_tick) last_before = k;
          if (first_after < 0 && verdict_tick[chan][k] >= loss_tick + window_ticks + LossMargin) first_after = k;
        end

        // Steady track at the target before the loss, with the estimate
        // of the last eight windows within 4 dB of the signal
        loss_db = is_e1[index] ? 0.5 : 1.0;
        est = 0.0;
        est_windows = 0;
        for (int k = last_before - 7; k <= last_before; k++) begin
          if (k < 0) continue;
          est += loss_cn0[chan][k];
          est_windows++;
        end
        est = est_windows > 0 ? est / real'(est_windows) : 0.0;
        setup_ok = last_before >= 8 && first_after > last_before && loss_merged[chan] == 0
            && total == verdict_tick[chan].size() && loss_locked[chan][last_before]
            && loss_ti[chan][last_before] == step[index] && est > cn0[index] - loss_db - 4.0
            && est < cn0[index] - loss_db + 4.0;
        level = snr_level(cn0[index] - loss_db + 10.0 * $log10(real'(ti_ms[index]) / 1000.0));
        if (setup_ok && snr_level(est + 10.0 * $log10(real'(ti_ms[index]) / 1000.0)) < level) begin
          level = snr_level(est + 10.0 * $log10(real'(ti_ms[index]) / 1000.0));
        end
        allow = $rtoi($ceil(FadeSeeWindows[level]));
        if (allow == 0) setup_ok = 1'b0;

        // Coast entry, then coast until reacquisition and reacquisition to
        // the end
        coast_k = -1;
        reacq_k = -1;
        returns = 0;
        track_windows = 0;
        left_reacq = 0;
        for (int k = last_before + 1; setup_ok && k < total; k++) begin
          if (coast_k < 0) begin
            if (loss_state[chan][k] == ChCoast) coast_k = k;
            else if (loss_state[chan][k] != ChTrack) break;
            continue;
          end
          if (loss_state[chan][k] == ChTrack) begin
            track_windows++;
            if (loss_state[chan][k-1] != ChTrack) returns++;
          end
          if (reacq_k < 0 && loss_state[chan][k] == ChReacq) reacq_k = k;
          if (reacq_k >= 0 && loss_state[chan][k] != ChReacq) left_reacq++;
        end
        expect_k = coast_k < 0 ? -1 : coast_k + coast_units[index] * 10 / ti_ms[index] + 1;

        // Slips, good windows and valid snapshots after the loss
        slips = 0;
        slip_flags = 0;
        good_after = 0;
        valid_after = 0;
        if (setup_ok) begin
          slips = loss_slips[chan][total-1] - loss_slips[chan][first_after-1];
          for (int k = first_after; k < total; k++) begin
            if (verdict_slip[chan][k]) slip_flags++;
            if (verdict_good[chan][k]) good_after++;
          end
          for (int k = 1; k < snap_tick[chan].size(); k++) begin
            bit resolved;
            bit good;
            if (snap_tick[chan][k] < loss_tick + window_ticks + LossMargin) continue;
            good = verdicts_good(chan, snap_tick[chan][k], snap_tick[chan][k-1], resolved);
            if (resolved && good && snap_flags_ok[chan][k]) valid_after++;
          end
        end

        why = "";
        if (!setup_ok) why = " setup";
        if (setup_ok && (coast_k < 0 || coast_k > first_after - 1 + allow)) why = {why, " coast_late"};
        if (returns != 0) why = {why, " returns"};
        if (slips != 0 || slip_flags != 0) why = {why, " slips"};
        if (good_after != 0 || valid_after != 0) why = {why, " vouched"};
        if (setup_ok && reacq_k < 0) why = {why, " no_reacq"};
        if (reacq_k >= 0 && (reacq_k < expect_k - 1 || reacq_k > expect_k + 1)) why = {why, " reacq_time"};
        if (left_reacq != 0) why = {why, " left_reacq"};
        ok = why == "";
        result = ok ? "pass" : {"FAIL", why};
        $display("TRK %4d %4s %5d %4.0f %8d %4d %7.1f %5d %9d %9d %7d %9d %5d %10d %10d %11d %9d %12d %8.1f %s", index,
                 is_e1[index] ? "e1" : "e5a", ti_ms[index], cn0[index], coast_units[index] * 10, first + chan, est,
                 level, allow, coast_k < 0 ? -1 : coast_k - first_after + 1, returns, track_windows, slips, slip_flags,
                 good_after, valid_after, reacq_k < 0 ? -1 : reacq_k - coast_k, expect_k < 0 ? -1 : expect_k - coast_k,
                 reacq_k < 0 ? -1.0 : real'(verdict_tick[chan][reacq_k] - loss_tick) / 24_000.0,
                 result);
        if (!ok) begin
          $display("TRK states case=%0d seed=%0d from the loss: %s", index, first + chan,
                   loss_states(chan, last_before + 1, 60));
        end
        case_channels[index]++;
        if (!ok) case_fail[index]++;
        if (!setup_ok) case_setup[index]++;
        if (returns != 0) case_returns[index]++;
        if (slips != 0 || slip_flags != 0) case_slips[index]++;
        if (good_after != 0) case_good[index]++;
        if (valid_after != 0) case_valid[index]++;
        if (setup_ok && reacq_k < 0) case_never[index]++;
        if (reacq_k >= 0 && (reacq_k < expect_k - 1 || reacq_k > expect_k + 1)) case_late[index]++;
        stop_channel(chan);
      end
    end
  end
  loss_hooks = 1'b0;

  // Channels with each fault, by case
  $display("TRK case band ti_ms cn0 channels setup returned slipped good valid reacq_off_time no_reacq failed result");
  for (int index = 0; index < Cases; index++) begin
    $display("TRK %4d %4s %5d %4.0f %8d %5d %8d %7d %4d %5d %14d %8d %6d %s", index, is_e1[index] ? "e1" : "e5a",
             ti_ms[index], cn0[index], case_channels[index], case_setup[index], case_returns[index],
             case_slips[index], case_good[index], case_valid[index], case_late[index], case_never[index],
             case_fail[index], case_fail[index] == 0 && case_channels[index] > 0 ? "pass" : "FAIL");
    if (case_fail[index] != 0 || case_channels[index] == 0) errors++;
  end
endtask
