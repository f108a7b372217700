// kg_meas unit test: epoch grid, PPS stamp and alignment, snapshot records
// and the validity rule with verdicts that arrive after the snapshot, slews,
// and restarts of the grid at the smallest offset
module tb_meas
  import kg_pkg::*;
#(
    // Scale of the scenario: 1 runs the full 240,000-tick grid for the spacing
    // checks only, 100 runs everything on a 2,400-tick grid
    parameter int Scale = 100,
    // 64 channels and three snapshot RAM banks instead of 8 channels and one
    parameter bit FullSize = 1'b0
);

  localparam kg_cfg_t Cfg = FullSize ? KgCfgShipped : KgCfgSmall;
  localparam int NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int EpochTicks = 240_000 / Scale;
  localparam int MaxEpochs = 80;
  localparam int MaxWindows = 512;
  localparam longint Watchdog = 64'd12_000_000;
  // Smallest OFFSET that starts a grid at T + OFFSET, and the slew delay
  localparam int MinOffset = 64;
  localparam longint SlewDelay = 2_048;
  // The engines copy sample s in tick s + 22 and read out from phase 3
  localparam int CopyTicks = 22;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic e1_valid;
  logic pps;
  kg_word_t param[MeasParamWords];
  logic [1:0] tick_phase;
  logic tick_run;
  logic [TimeW-1:0] time_now;
  logic snap_req;
  logic [TickW-1:0] snap_tick;
  kg_probe_rsp_t snap_nco;
  logic snap_nco_valid;
  kg_chan_cfg_t chan_cfg[NumChan];
  kg_lock_flags_t lock_flags[NumChan];
  kg_verdict_t verdict;
  logic verdict_valid;
  kg_meas_rec_t rec;
  logic rec_valid;
  logic rec_ready;
  logic [TimeW-1:0] pps_stamp;
  logic [1:0] pps_phase;
  kg_meas_events_t events;

  kg_meas #(
      .Cfg       (Cfg),
      .EpochTicks(EpochTicks)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .e1_valid      (e1_valid),
      .pps           (pps),
      .param         (param),
      .tick_phase    (tick_phase),
      .tick_run      (tick_run),
      .time_now      (time_now),
      .snap_req      (snap_req),
      .snap_tick     (snap_tick),
      .snap_nco      (snap_nco),
      .snap_nco_valid(snap_nco_valid),
      .lock_flags    (lock_flags),
      .verdict       (verdict),
      .verdict_valid (verdict_valid),
      .rec           (rec),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .pps_stamp     (pps_stamp),
      .pps_phase     (pps_phase),
      .events        (events)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL tb_meas: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario state, shared by the drivers and the checker
  // ---------------------------------------------------------------------------

  // Per channel: active, generation, window period and first window end,
  // verdict delay and the windows judged bad
  logic chan_on[NumChan];
  logic [GenW-1:0] chan_gen_tb[NumChan];
  longint win_period[NumChan];
  longint win_first[NumChan];
  longint win_delay[NumChan];
  bit win_bad[NumChan][MaxWindows];
  bit win_slew[NumChan][MaxWindows];
  // Own flags per epoch index and channel
  bit own_bad[MaxEpochs][NumChan];
  bit coast_at[MaxEpochs][NumChan];

  longint snap_ticks[MaxEpochs];
  int epochs_taken = 0;
  bit stall = 1'b0;
  int overflow_count = 0;

  always @(posedge clk) begin
    if (rst_n && events.snap_overflow) overflow_count++;
  end

  // ---------------------------------------------------------------------------
  // Sample strobe and engine model
  // ---------------------------------------------------------------------------

  initial begin
    e1_valid = 1'b0;
    forever begin
      @(posedge clk);
      e1_valid <= ((cycle % 4) == 2) && rst_n;
    end
  end

  // Tap set of a slot at a snapshot, varied over channels and epochs
  function automatic kg_tap_set_e tap_for(input int chan, input longint tick);
    tap_for = kg_tap_set_e'(((tick / 16) + longint'(chan)) % 3 == 0);
  endfunction

  function automatic kg_nco_state_t nco_for(input int chan, input longint tick);
    kg_nco_state_t nco;
    nco.carr_cycles = 32'(tick >> 4) + 32'(chan * 1000);
    nco.carr_phase = 32'(tick * 7 + chan);
    nco.carr_rate = 32'(chan * 12345 - 50000);
    nco.code_period = 16'(tick >> 10);
    nco.code_sec = 7'(chan + 3);
    nco.code_chip = 14'(tick % 4092);
    nco.code_frac = 32'(tick * 131 + chan);
    nco.code_rate = 32'h4000_0000 + 32'(chan);
    return nco;
  endfunction

  // Engine model with the array's timing: the read-out of the snapshot at s
  // gives one channel per cycle from phase 3 of tick s + CopyTicks. A new
  // request before the last response breaks the array's spacing rule. In the
  // first part random gaps stretch the read-out.
  bit gaps = 1'b1;
  bit model_busy = 1'b0;
  bit model_out = 1'b0;
  int model_chan = 0;
  logic [TickW-1:0] model_target;

  always @(posedge clk) begin
    snap_nco_valid <= 1'b0;
    if (rst_n && snap_req) begin
      if (model_busy) begin
        fail(
            $sformatf(
            "request for tick %0d before the read-out of tick %0d finished", snap_tick, model_target
            ));
      end
      model_busy = 1'b1;
      model_out = 1'b0;
      model_chan = 0;
      model_target = snap_tick;
    end else if (model_busy && !model_out && time_now[TickW-1:0] == model_target + CopyTicks &&
                 tick_phase == 2'd2) begin
      model_out = 1'b1;
    end
    if (model_out && !(gaps && $urandom_range(3) == 0)) begin
      snap_nco <= '{
          chan: ChanW'(model_chan),
          gen: chan_gen_tb[model_chan],
          active: chan_on[model_chan],
          band: (model_chan % 2 == 1) ? BandE5a : BandE1,
          tap_set: tap_for(model_chan, longint'(model_target)),
          tick: model_target,
          nco: nco_for(model_chan, longint'(model_target))
      };
      snap_nco_valid <= 1'b1;
      model_chan++;
      if (model_chan == NumChan) begin
        model_out  = 1'b0;
        model_busy = 1'b0;
      end
    end
  end

  // Snapshot ticks as the engines see them, and the flags for the next epoch
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && snap_req) begin
        int k;
        k = epochs_taken;
        snap_ticks[k] = longint'(snap_tick);
        epochs_taken++;
        for (int c = 0; c < NumChan; c++) begin
          lock_flags[c] <= '{
              state: coast_at[k][c] ? ChCoast : (own_bad[k][c] ? ChPullIn : ChTrack),
              synced: 1'b1,
              phase_lock: !own_bad[k][c],
              coast_seen: 1'b0,
              sat_seen: 1'b0,
              slip_count: 16'(k),
              cn0: 16'(c * 256 + k),
              ti_step: 3'(c)
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verdicts: windows close at their end tick and report after their delay
  // ---------------------------------------------------------------------------

  int next_window[NumChan];

  initial begin
    verdict = '0;
    verdict_valid = 1'b0;
    for (int c = 0; c < NumChan; c++) next_window[c] = 0;
    forever begin
      @(posedge clk);
      verdict_valid <= 1'b0;
      if (tick_run && tick_phase == 2'd1) begin
        for (int c = 0; c < NumChan; c++) begin
          longint end_tick;
          end_tick = win_first[c] + longint'(next_window[c]) * win_period[c];
          if (chan_on[c] && win_period[c] != 0 && next_window[c] < MaxWindows &&
              longint'(time_now) >= end_tick + win_delay[c]) begin
            verdict <= '{
                chan: ChanW'(c),
                gen: chan_gen_tb[c],
                tick: TickW'(end_tick),
                good: !win_bad[c][next_window[c]],
                slip: win_bad[c][next_window[c]] && (c % 2 == 0),
                slew: win_slew[c][next_window[c]]
            };
            verdict_valid <= 1'b1;
            next_window[c]++;
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected validity, written from the rule and not from the design
  // ---------------------------------------------------------------------------

  function automatic bit windows_valid(input int k, input int c);
    longint prev;
    longint own;
    bit ok;
    int after_star;
    own = snap_ticks[k];
    prev = (k == 0) ? -64'sd1 : snap_ticks[k-1];
    ok = !own_bad[k][c] && !coast_at[k][c] && !(k > 0 && coast_at[k-1][c]);
    after_star = -1;
    for (int n = 0; n < MaxWindows; n++) begin
      longint end_tick;
      end_tick = win_first[c] + longint'(n) * win_period[c];
      if (end_tick > prev) begin
        if (win_bad[c][n]) ok = 1'b0;
        if (after_star >= 0) break;
        if (end_tick >= own) after_star = n;
      end
    end
    return ok;
  endfunction

  // A snapshot after the end D of a window that orders a slew and before the
  // slew's apply tick D + 2,048 still has the old state
  function automatic bit before_slew(input int k, input int c);
    before_slew = 1'b0;
    for (int n = 0; n < MaxWindows; n++) begin
      longint end_tick;
      end_tick = win_first[c] + longint'(n) * win_period[c];
      if (win_slew[c][n] && snap_ticks[k] > end_tick && snap_ticks[k] < end_tick + SlewDelay)
        before_slew = 1'b1;
    end
  endfunction

  function automatic bit expect_valid(input int k, input int c);
    return windows_valid(k, c) && !before_slew(k, c);
  endfunction

  // ---------------------------------------------------------------------------
  // Record checker
  // ---------------------------------------------------------------------------

  int epochs_seen = 0;
  int last_epoch = -1;
  int chan_expected = 0;
  int chan_seen_in_epoch = 0;
  int cur_epoch = -1;
  int valid_seen = 0;
  int invalid_seen = 0;
  int suspect_seen = 0;
  int mp_records = 0;
  int dropped_reported = 0;
  int active_chans = 0;
  int slew_invalid = 0;
  int slew_held = 0;
  int slew_apply_valid = 0;

  // A snapshot exactly at the apply tick of a slew of its channel
  function automatic bit at_slew_apply(input int k, input int c);
    at_slew_apply = 1'b0;
    for (int n = 0; n < MaxWindows; n++) begin
      if (win_slew[c][n] && snap_ticks[k] == win_first[c] + longint'(n) * win_period[c] + SlewDelay)
        at_slew_apply = 1'b1;
    end
  endfunction

  // A snapshot taken before the verdict of the slew that makes it invalid
  function automatic bit before_slew_verdict(input int k, input int c);
    before_slew_verdict = 1'b0;
    for (int n = 0; n < MaxWindows; n++) begin
      longint end_tick;
      end_tick = win_first[c] + longint'(n) * win_period[c];
      if (win_slew[c][n] && snap_ticks[k] > end_tick && snap_ticks[k] < end_tick + win_delay[c])
        before_slew_verdict = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    rec_ready <= !stall && ($urandom_range(3) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      if (rec.kind == 8'd0) begin
        if (cur_epoch >= 0 && chan_seen_in_epoch != chan_expected) begin
          fail($sformatf(
               "epoch %0d: %0d records, header said %0d",
               cur_epoch,
               chan_seen_in_epoch,
               chan_expected
               ));
        end
        cur_epoch = int'(rec.epoch);
        if (cur_epoch <= last_epoch) fail($sformatf("epoch %0d out of order", cur_epoch));
        if (cur_epoch != last_epoch + 1 + int'(rec.gen)) begin
          fail($sformatf(
               "epoch %0d after %0d with %0d drops reported", cur_epoch, last_epoch, rec.gen));
        end
        dropped_reported += int'(rec.gen);
        last_epoch = cur_epoch;
        chan_expected = int'(rec.chan);
        chan_seen_in_epoch = 0;
        if (chan_expected != active_chans) begin
          fail($sformatf(
               "epoch %0d header announces %0d records, %0d channels active",
               cur_epoch,
               chan_expected,
               active_chans
               ));
        end
        epochs_seen++;
        if (rec.tap_set != '0 || rec.reserved != '0) fail("header tap set or reserved bytes set");
        if (rec.time_tick != 64'(snap_ticks[cur_epoch])) begin
          fail($sformatf(
               "epoch %0d header tick %0d, snapshot at %0d",
               cur_epoch,
               rec.time_tick,
               snap_ticks[cur_epoch]
               ));
        end
      end else begin
        int c;
        kg_nco_state_t nco;
        bit want;
        c = int'(rec.chan);
        chan_seen_in_epoch++;
        nco = nco_for(c, snap_ticks[cur_epoch]);
        if (!chan_on[c]) fail($sformatf("record for inactive channel %0d", c));
        if (rec.epoch != 16'(cur_epoch)) fail("record epoch differs from its header");
        if (rec.carr_phase != {nco.carr_cycles, nco.carr_phase}) begin
          fail($sformatf(
               "epoch %0d chan %0d carrier phase %h expected %h",
               cur_epoch,
               c,
               rec.carr_phase,
               {
                 nco.carr_cycles, nco.carr_phase
               }
               ));
        end
        if (rec.code_phase != {nco.code_period, 1'b0, nco.code_sec, 2'b00, nco.code_chip,
                               nco.code_frac[31:8]}) begin
          fail($sformatf("epoch %0d chan %0d code phase", cur_epoch, c));
        end
        if (rec.tap_set != {7'd0, tap_for(c, snap_ticks[cur_epoch])} || rec.reserved != '0) begin
          fail($sformatf("epoch %0d chan %0d tap set %0d", cur_epoch, c, rec.tap_set));
        end
        if (rec.tap_set[0]) mp_records++;
        if (rec.carr_rate != nco.carr_rate || rec.code_rate != nco.code_rate) begin
          fail($sformatf("epoch %0d chan %0d rates", cur_epoch, c));
        end
        if (rec.cn0 != 16'(c * 256 + cur_epoch) || rec.slip_count != 16'(cur_epoch)) begin
          fail($sformatf("epoch %0d chan %0d flags copied from the wrong epoch", cur_epoch, c));
        end
        want = expect_valid(cur_epoch, c);
        if (rec.flags[0] != want) begin
          fail($sformatf(
               "epoch %0d chan %0d valid %0b, rule gives %0b", cur_epoch, c, rec.flags[0], want));
        end
        if (rec.flags[0]) valid_seen++;
        else invalid_seen++;
        if (!rec.flags[0] && windows_valid(cur_epoch, c) && before_slew(cur_epoch, c)) begin
          slew_invalid++;
          if (before_slew_verdict(cur_epoch, c)) slew_held++;
        end
        if (rec.flags[0] && at_slew_apply(cur_epoch, c)) slew_apply_valid++;
        if (rec.flags[6] != (cur_epoch > 0 && coast_at[cur_epoch-1][c] && !coast_at[cur_epoch][c]))
          fail($sformatf("epoch %0d chan %0d slip-after-coast flag %0b", cur_epoch, c, rec.flags[6]
               ));
        if (rec.flags[6]) suspect_seen++;
        if (rec.flags[7]) fail($sformatf("epoch %0d chan %0d released unresolved", cur_epoch, c));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic wait_ticks(input longint ticks);
    longint stop;
    stop = longint'(time_now) + ticks;
    while (longint'(time_now) < stop) @(posedge clk);
  endtask

  longint pps_expect_time;
  logic [1:0] pps_expect_phase;
  longint grid_start;

  // At the falling edge in the given tick and phase
  task automatic wait_at(input longint tick, input logic [1:0] phase);
    @(negedge clk);
    if (longint'(time_now) > tick) fail($sformatf("tick %0d already passed", tick));
    while (!(longint'(time_now) == tick && tick_phase == phase)) @(negedge clk);
  endtask

  // GRID_EN cleared in phase 2 of the tick before and set again, so that the
  // grid starts at tick T
  task automatic grid_restart(input longint tick);
    wait_at(tick - 1, 2'd2);
    param[0] = 32'd0;
    @(negedge clk);
    param[0] = 32'd1;
  endtask

  // PPS_ALIGN armed, then the pin raised in phase 0 so that the edge is
  // stamped in the same tick
  task automatic pps_restart(input longint tick);
    @(negedge clk);
    param[0] = 32'd1;
    @(negedge clk);
    param[0] = 32'd3;
    wait_at(tick, 2'd0);
    pps = 1'b1;
    repeat (6) @(negedge clk);
    pps = 1'b0;
    if (pps_stamp != 64'(tick))
      fail($sformatf("PPS stamped at %0d, raised in tick %0d", pps_stamp, tick));
  endtask

  longint slew_end;
  int slew_window;
  int first_restart;
  longint restart_ticks[$];

  initial begin
    for (int i = 0; i < MeasParamWords; i++) param[i] = '0;
    for (int c = 0; c < NumChan; c++) begin
      chan_cfg[c] = '0;
      lock_flags[c] = '0;
      chan_on[c] = (c != 5);
      if (chan_on[c]) active_chans++;
      chan_gen_tb[c] = 8'(c + 1);
      win_delay[c]   = 64'((2_000 + c * 1_500) / Scale + 1);
      win_period[c]  = 0;
      win_first[c]   = 0;
      for (int n = 0; n < MaxWindows; n++) win_bad[c][n] = 1'b0;
    end
    for (int k = 0; k < MaxEpochs; k++) begin
      for (int c = 0; c < NumChan; c++) begin
        own_bad[k][c]  = 1'b0;
        coast_at[k][c] = 1'b0;
      end
    end
    pps   = 1'b0;
    stall = 1'b0;

    // Reset, with an access in the first cycle after it
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (rec_valid || snap_req) fail("output active in the first cycle after reset");
    wait (tick_run);
    wait_ticks(100);

    // PPS stamp: the edge sampled at a clock edge is stamped two cycles later
    @(negedge clk);
    pps = 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    pps_expect_time  = longint'(time_now);
    pps_expect_phase = tick_phase;
    repeat (4) @(posedge clk);
    if (pps_stamp != 64'(pps_expect_time) || pps_phase != pps_expect_phase) begin
      fail($sformatf(
           "PPS stamp %0d.%0d, expected %0d.%0d",
           pps_stamp,
           pps_phase,
           pps_expect_time,
           pps_expect_phase
           ));
    end
    @(negedge clk);
    pps = 1'b0;

    // Windows: channel 0 at 100 ms with a slip late in window 3, channel 2 at
    // 20 ms with a bad window, channel 4 at 4 ms, the rest at 10 ms with one
    // channel in pull-in for an epoch and channel 3 coasting for one epoch.
    grid_start = longint'(time_now);
    for (int c = 0; c < NumChan; c++) begin
      win_period[c] = ((c == 0) ? 2_400_000 : (c == 2) ? 480_000 : (c == 4) ? 96_000 : 240_000) /
          Scale;
      win_first[c] = grid_start + (12_345 + c * 1_000) / Scale;
    end
    // Channel 7's windows end one tick after channel 1's
    win_first[7] = win_first[1] + 1;
    win_bad[0][3] = 1'b1;
    win_bad[2][9] = 1'b1;
    win_bad[4][70] = 1'b1;
    win_bad[6][12] = 1'b1;
    own_bad[4][1] = 1'b1;
    coast_at[6][3] = 1'b1;

    // Grid on: first epoch at the enabling tick plus the offset
    param[1] = 32'(EpochTicks / 5);
    repeat (4) @(posedge clk);
    grid_start = longint'(time_now);
    param[0]   = 32'd1;
    wait (epochs_taken == 2);
    if (snap_ticks[0] < grid_start + EpochTicks / 5 || snap_ticks[0] > grid_start + EpochTicks / 5 + 2)
      fail($sformatf("first epoch at %0d, enabled near %0d", snap_ticks[0], grid_start));
    if (snap_ticks[1] != snap_ticks[0] + EpochTicks) fail("epoch spacing");
    if (Scale == 1) begin
      if (errors == 0) $display("PASS tb_meas");
      else $display("FAIL tb_meas: %0d errors", errors);
      $finish;
    end

    // Run long enough for the 100 ms windows to close
    wait (epochs_seen >= 14);

    // Host stall: the snapshot RAM fills and the oldest epochs go
    stall = 1'b1;
    wait (overflow_count >= 2);
    stall = 1'b0;
    wait (epochs_seen >= 30);

    // Align to the next PPS: the next epoch falls exactly offset ticks after it
    param[1] = 32'(EpochTicks / 20);
    repeat (4) @(posedge clk);
    param[0] = 32'd3;
    wait_ticks(EpochTicks / 4);
    @(negedge clk);
    pps = 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    pps_expect_time = longint'(time_now);
    pps = 1'b0;
    wait (snap_req);
    if (longint'(snap_tick) != pps_expect_time + EpochTicks / 20) begin
      fail($sformatf("aligned epoch at %0d, PPS stamped at %0d", snap_tick, pps_expect_time));
    end
    @(posedge clk);
    wait (epochs_seen >= 33);

    // Second part: restarts at the smallest legal offset, each as close to
    // the previous request as a restart can fall, around windows of
    // channels 1, 7 and 3 that order slews and end at D, D + 1 and D + 20.
    // The grid stops and drains first, so that few epochs are held.
    param[0] = 32'd0;
    wait (epochs_seen + overflow_count == epochs_taken);
    wait (!model_busy);
    gaps = 1'b0;
    param[1] = 32'(MinOffset);
    slew_window = 0;
    while (win_first[1] + longint'(slew_window) * win_period[1] < longint'(time_now) + 3_000) begin
      slew_window++;
    end
    slew_end = win_first[1] + longint'(slew_window) * win_period[1];
    foreach (win_slew[c]) begin
      if (c == 1 || c == 3 || c == 7) begin
        win_slew[c][slew_window] = 1'b1;
        win_bad[c][slew_window]  = 1'b1;
      end
    end
    first_restart = epochs_taken;
    // Snapshots at D + 4, D + 60 (PPS in the tick of the previous request),
    // D + 117 (GRID_EN in the tick after the previous request), D + 305,
    // D + 709, D + 1,113, and D + 2,048, the apply tick of channel 1's slew
    restart_ticks = {
      slew_end - 60,
      slew_end - 4,
      slew_end + 53,
      slew_end + 241,
      slew_end + 645,
      slew_end + 1_049,
      slew_end + 1_984
    };
    grid_restart(restart_ticks[0]);
    pps_restart(restart_ticks[1]);
    grid_restart(restart_ticks[2]);
    pps_restart(restart_ticks[3]);
    grid_restart(restart_ticks[4]);
    pps_restart(restart_ticks[5]);
    grid_restart(restart_ticks[6]);

    // One grid epoch later, restarts in the tick of a request with offsets
    // below the smallest, which start the grid a period later: 63 and 30 by
    // PPS, then 30 by GRID_EN in the tick after a request
    wait (epochs_taken == first_restart + 8);
    param[1] = 32'(MinOffset - 1);
    repeat (4) @(posedge clk);
    pps_restart(slew_end + 6_840);
    param[1] = 32'd30;
    repeat (4) @(posedge clk);
    pps_restart(slew_end + 9_295);
    grid_restart(slew_end + 11_718);
    wait (epochs_taken == first_restart + 12);
    param[0] = 32'd0;
    begin
      longint want_ticks[$];
      want_ticks = {
        slew_end + 4,
        slew_end + 60,
        slew_end + 117,
        slew_end + 305,
        slew_end + 709,
        slew_end + 1_113,
        slew_end + SlewDelay,
        slew_end + SlewDelay + EpochTicks,
        slew_end + 6_848,
        slew_end + 6_840 + MinOffset - 1 + EpochTicks,
        slew_end + 9_295 + 30 + EpochTicks,
        slew_end + 11_718 + 30 + EpochTicks
      };
      foreach (want_ticks[i]) begin
        if (snap_ticks[first_restart+i] != want_ticks[i]) begin
          fail($sformatf(
               "restarted epoch %0d at %0d, expected %0d",
               i,
               snap_ticks[first_restart+i],
               want_ticks[i]
               ));
        end
      end
    end
    wait (epochs_seen + overflow_count == epochs_taken);
    repeat (8 * NumChan) @(posedge clk);
    if (chan_seen_in_epoch != chan_expected) begin
      fail($sformatf("last epoch: %0d records, header said %0d", chan_seen_in_epoch, chan_expected
           ));
    end
    if (slew_invalid != 16) begin
      fail($sformatf("%0d records invalid by the slew rule alone", slew_invalid));
    end
    if (slew_held == 0) fail("no snapshot held when its slew verdict arrived");
    if (slew_apply_valid != 1) fail("the snapshot at the apply tick is not valid");

    if (overflow_count == 0) fail("no snapshot overflow under a stalled host");
    if (dropped_reported != overflow_count) begin
      fail($sformatf("%0d epochs dropped, headers report %0d", overflow_count, dropped_reported));
    end
    if (invalid_seen == 0 || valid_seen == 0) fail("validity rule not exercised both ways");
    if (suspect_seen == 0) fail("no slip-after-coast flag seen");
    if (mp_records == 0) fail("no record taken with the multipath set");

    $display("epochs %0d, records valid %0d invalid %0d, overflows %0d", epochs_seen, valid_seen,
             invalid_seen, overflow_count);
    $display("slews: %0d records invalid by the slew rule alone, %0d of them held at the verdict",
             slew_invalid, slew_held);
    if (errors == 0) $display("PASS tb_meas");
    else $display("FAIL tb_meas: %0d errors", errors);
    $finish;
  end

endmodule
