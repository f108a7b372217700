// kg_lock unit testbench: directed scenarios through the channel state machine,
// with C/N0 checked against the estimator's definition computed in real
// arithmetic.
module tb_lock;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgSmall;
  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned Watchdog = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Drivers act just after the falling edge and monitors sample on it, so
  // neither races the design's rising-edge updates
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  kg_chan_cfg_t chan_cfg[NumChan];
  kg_lock_cfg_t lock_cfg[NumChan];

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      lock_cfg[c] = kg_lock_cfg_of(chan_cfg[c]);
    end
  end
  kg_word_t param[TrkParamWords];
  logic [NumChan-1:0] chan_active;
  logic [GenW-1:0] chan_gen[NumChan];
  kg_disc_txn_t disc_txn;
  logic disc_txn_valid;
  logic disc_txn_ready;
  kg_lock_txn_t txn;
  logic txn_valid;
  logic txn_ready;
  kg_nco_cmd_t cmd;
  logic cmd_valid;
  logic cmd_ready;
  kg_coh_ctrl_t coh_ctrl[NumChan];
  kg_lock_flags_t flags[NumChan];
  kg_verdict_t verdict;
  logic verdict_valid;
  kg_acq_job_t reacq_job;
  logic reacq_job_valid;
  logic reacq_job_ready;
  kg_handover_req_t ho_req;
  logic ho_req_valid;
  logic ho_req_ready;
  kg_trk_events_t events;
  kg_nco_cmd_t handover_cmd;
  logic handover_cmd_taken;
  kg_nco_cmd_t host_cmd;
  logic host_cmd_taken;
  logic [NumChan-1:0] taps_commit;

  kg_lock #(
      .Cfg(Cfg)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lock_cfg          (lock_cfg),
      .param             (param),
      .chan_active       (chan_active),
      .chan_gen          (chan_gen),
      .taps_commit       (taps_commit),
      .disc_txn          (disc_txn),
      .disc_txn_valid    (disc_txn_valid),
      .disc_txn_ready    (disc_txn_ready),
      .txn               (txn),
      .txn_valid         (txn_valid),
      .txn_ready         (txn_ready),
      .cmd               (cmd),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .coh_ctrl          (coh_ctrl),
      .flags             (flags),
      .verdict           (verdict),
      .verdict_valid     (verdict_valid),
      .reacq_job         (reacq_job),
      .reacq_job_valid   (reacq_job_valid),
      .reacq_job_ready   (reacq_job_ready),
      .ho_req            (ho_req),
      .ho_req_valid      (ho_req_valid),
      .ho_req_ready      (ho_req_ready),
      .handover_cmd      (handover_cmd),
      .handover_cmd_taken(handover_cmd_taken),
      .host_cmd          (host_cmd),
      .host_cmd_taken    (host_cmd_taken),
      .events            (events)
  );

  int errors = 0;
  int checks = 0;
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("tb_lock: FAIL watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_lock: FAIL %s (t=%0t)", what, $time);
    end
  endtask

  // Output monitors. Tap-set commands also drive the slot model that sets
  // each window's tap_set.
  kg_tap_set_e slot_set[NumChan];
  kg_tap_set_e set_next[NumChan];
  logic [TickW-1:0] set_tick[NumChan];
  logic set_pending[NumChan];
  int tap_cmds = 0;
  int slew_cmds = 0;
  kg_nco_cmd_t cmd_seen[$];
  kg_verdict_t verdict_seen[$];
  int stale_events = 0;
  int slip_events = 0;

  always @(posedge clk) begin
    txn_ready <= ($urandom_range(3) != 0);
    cmd_ready <= ($urandom_range(3) != 0);
  end

  // Monitors sample at the falling edge, where every output is settled
  always @(negedge clk) begin
    if (cmd_valid && cmd_ready) cmd_seen.push_back(cmd);
    if (cmd_valid && cmd_ready && cmd.op == CmdSlew) slew_cmds++;
    if (cmd_valid && cmd_ready && cmd.op == CmdTapSet) begin
      tap_cmds++;
      set_next[cmd.chan] = cmd.tap_set;
      set_tick[cmd.chan] = cmd.apply_tick;
      set_pending[cmd.chan] = 1'b1;
    end
    if (verdict_valid) verdict_seen.push_back(verdict);
    if (rst_n && events.stale_drop) stale_events++;
    if (rst_n && events.slip) slip_events++;
  end

  // Latency: the window is offered to kg_loop 23 cycles after its accepting
  // edge and its verdict pulses 18 cycles after it, both 17 cycles later when
  // the noise average is scaled for a change of T_I step
  int accept_cycle = 0;
  int scale_cycles = 0;
  logic [TiStepW-1:0] last_ti_sent[NumChan];
  logic offered = 1'b1;
  always @(negedge clk) begin
    if (rst_n && txn_valid && !offered) begin
      offered <= 1'b1;
      check(cycles - accept_cycle - 1 == 23 + scale_cycles, $sformatf(
            "window offered after %0d cycles", cycles - accept_cycle - 1));
    end
    if (rst_n && verdict_valid) begin
      check(cycles - accept_cycle - 1 == 18 + scale_cycles, $sformatf(
            "verdict after %0d cycles", cycles - accept_cycle - 1));
    end
  end

  // The aided job is offered 35 cycles after the verdict that raised it
  int   verdict_cycle = 0;
  logic job_seen = 1'b0;
  always @(negedge clk) begin
    if (rst_n && verdict_valid) verdict_cycle <= cycles;
    if (rst_n && reacq_job_valid && !job_seen) begin
      check(cycles - verdict_cycle == 35, $sformatf(
            "job offered %0d cycles after its verdict", cycles - verdict_cycle));
    end
    job_seen <= rst_n && reacq_job_valid;
  end

  // Channel stimulus state
  logic [TickW-1:0] tick[NumChan];
  kg_loop_mode_e last_mode;
  kg_tap_set_e last_tap_set;
  logic [TiStepW-1:0] last_ti;
  logic last_first;
  logic signed [15:0] last_freq;
  kg_verdict_t last_verdict;
  logic last_verdict_ok;

  function automatic real window_s(input kg_band_e band, input logic [TiStepW-1:0] step);
    window_s = real'(kg_ti_epochs(band, step)) * ((band == BandE1) ? 4e-3 : 1e-3);
  endfunction

  // One window through the unit: powers for a given C/N0, a phase error in
  // degrees and optional sync and side-tap values
  task automatic window(input int chan, input logic first, input real cn0_db, input real phase_deg,
                        input logic sync_found = 1'b0, input logic complement = 1'b0,
                        input int rotation = 0, input int side = 0,
                        input logic [GenW-1:0] gen_override = '0, input logic use_gen = 1'b0,
                        input logic sat = 1'b0, input real code_chips = 0.0, input int taps = 0);
    kg_disc_txn_t t;
    real ti;
    real noise;
    kg_band_e band;
    int sent_cmds;
    int slews_before;
    band = chan_cfg[chan].band;
    t = '0;
    t.chan = ChanW'(chan);
    t.gen = use_gen ? gen_override : chan_gen[chan];
    t.first = first;
    t.band = band;
    t.ti_step = first ? '0 : coh_ctrl[chan].ti_step;
    t.epochs = kg_ti_epochs(band, t.ti_step);
    ti = window_s(band, t.ti_step);
    tick[chan] = tick[chan] + TickW'(int'(ti * 24e6));
    t.tick = tick[chan];
    t.sat = sat;
    t.sync.found = sync_found;
    t.sync.complement = complement;
    t.sync.rotation = SecW'(rotation);
    t.carr_rate = 32'sd1000 + 32'(chan);
    t.code_rate = 32'd183073014;
    t.phase_err = 16'(int'(phase_deg / 360.0 * 65536.0));
    t.code_err = 16'(int'(code_chips * 16384.0));
    noise = 1048576.0 * real'(t.epochs);
    t.power_n = 64'(longint'(noise));
    t.power_p = 64'(longint'(noise * (1.0 + (10.0 ** (cn0_db / 10.0)) * ti)));
    t.mag_p = 32'd100000;
    // side -2: both outer taps above the prompt, VL the larger, as between a
    // side peak and the main peak
    t.mag_ve = (side > 0) ? 32'd130000 : (side == -2) ? 32'd120000 : 32'd50000;
    t.mag_vl = (side < 0) ? 32'd130000 : 32'd50000;
    // taps 1: NE above the prompt, 2: L above it
    t.mag_e = 32'd60000;
    t.mag_ne = (taps == 1) ? 32'd130000 : 32'd90000;
    t.mag_nl = 32'd90000;
    t.mag_l = (taps == 2) ? 32'd130000 : 32'd60000;
    // The slot switches at the first window start at or after the apply tick
    if (set_pending[chan] && $signed(
            tick[chan] - TickW'(int'(ti * 24e6)) - set_tick[chan]
        ) >= 0) begin
      slot_set[chan] = set_next[chan];
      set_pending[chan] = 1'b0;
    end
    t.tap_set = slot_set[chan];
    last_tap_set = t.tap_set;
    last_ti = t.ti_step;
    sent_cmds = cmd_seen.size();
    slews_before = slew_cmds;
    step();
    scale_cycles = (!first && flags[chan].state != ChIdle && t.ti_step != last_ti_sent[chan]
                    && t.gen == chan_gen[chan] && chan_active[chan]) ? 17 : 0;
    if (t.gen == chan_gen[chan] && chan_active[chan]) last_ti_sent[chan] = t.ti_step;
    disc_txn = t;
    disc_txn_valid = 1'b1;
    while (!disc_txn_ready) step();
    accept_cycle = cycles;
    offered = 1'b0;
    step();
    disc_txn_valid  = 1'b0;
    last_verdict_ok = 1'b0;
    if (t.gen == chan_gen[chan] && chan_active[chan]) begin
      while (!(txn_valid && txn_ready)) step();
      check(txn.disc.chan == t.chan && txn.disc.tick == t.tick, "window passed on to the loop");
      last_mode  = txn.mode;
      last_first = txn.disc.first;
      last_freq  = txn.disc.freq_err;
      step();
      while (!disc_txn_ready) step();
      if (verdict_seen.size() != 0) begin
        last_verdict = verdict_seen.pop_front();
        last_verdict_ok = 1'b1;
        check(last_verdict.chan == t.chan && last_verdict.tick == t.tick, "verdict of the window");
        check(last_verdict.slew == (slew_cmds != slews_before),
              "the verdict marks exactly the windows that order a slew");
      end
      check(verdict_seen.size() == 0, "one verdict per window");
    end else begin
      repeat (30) step();
    end
  endtask

  // Aided job code phase: the prompt is at chip 0 at the window end T, so at
  // the last multiple of 96,000 ticks it was (T mod 96,000) x rate chips back
  function automatic int expected_half_chip(input logic [TickW-1:0] end_tick,
                                            input logic [RateW-1:0] rate);
    longint tau;
    real chips;
    int back;
    tau = longint'(end_tick) % 64'd96000;
    chips = real'(tau) * real'(rate) / 4294967296.0;
    back = int'($floor(2.0 * chips + 0.5));
    expected_half_chip = (8184 - (back % 8184)) % 8184;
  endfunction

  // Unit phasor of twice a window's phase in 2^-4, from the 64-sector
  // cosine of the top six bits of twice the phase, as the lock unit's table
  function automatic int unit_part(input real phase_deg, input int quarter);
    logic [15:0] phase_err;
    int index;
    int table_value;
    phase_err = 16'(int'(phase_deg / 360.0 * 65536.0));
    index = (int'(phase_err[14:9]) - quarter + 64) % 64;
    table_value =
        int'($floor($cos(2.0 * 3.14159265358979 * (real'(index) + 0.5) / 64.0) * 16384.0 + 0.5));
    unit_part = int'($floor((real'(table_value) + 512.0) / 1024.0));
  endfunction

  // Cross product of the block of windows 4 to 7 with that of windows 0 to 3,
  // the window phases being start + step * w
  function automatic logic signed [15:0] expected_block_freq(input real start_deg,
                                                             input real step_deg);
    int first_re;
    int first_im;
    int second_re;
    int second_im;
    first_re  = 0;
    first_im  = 0;
    second_re = 0;
    second_im = 0;
    for (int w = 0; w < 4; w++) begin
      first_re += unit_part(start_deg + step_deg * w, 0);
      first_im += unit_part(start_deg + step_deg * w, 16);
      second_re += unit_part(start_deg + step_deg * (w + 4), 0);
      second_im += unit_part(start_deg + step_deg * (w + 4), 16);
    end
    expected_block_freq = 16'(second_im * first_re - second_re * first_im);
  endfunction

  // One command taken from kg_handover (from_handover) or from the host
  task automatic command_taken(input int chan, input kg_cmd_op_e op, input logic from_handover);
    handover_cmd = '0;
    host_cmd = '0;
    handover_cmd.op = op;
    handover_cmd.chan = ChanW'(chan);
    host_cmd.op = op;
    host_cmd.chan = ChanW'(chan);
    handover_cmd_taken = from_handover;
    host_cmd_taken = !from_handover;
    step();
    handover_cmd_taken = 1'b0;
    host_cmd_taken = 1'b0;
  endtask

  // E5a channels start as a handover load leaves them, E1 channels as a
  // host start
  task automatic start(input int chan, input kg_band_e band, input logic [GenW-1:0] gen);
    command_taken(chan, band == BandE5a ? CmdLoad : CmdStart, band == BandE5a);
    chan_cfg[chan].band = band;
    chan_gen[chan] = gen;
    chan_active[chan] = 1'b1;
    slot_set[chan] = TapSetStandard;
    set_pending[chan] = 1'b0;
  endtask

  // Expected apply tick of a tap-set command: half an epoch before the end of
  // the window that kg_coh opens at the judged window's end
  function automatic logic [TickW-1:0] tap_apply(
      input logic [TickW-1:0] end_tick, input kg_band_e band, input logic [TiStepW-1:0] step);
    real epoch_ticks;
    epoch_ticks = (band == BandE1) ? 96000.0 : 24000.0;
    tap_apply   = end_tick + TickW'(int'((real'(kg_ti_epochs(band, step)) - 0.5) * epoch_ticks));
  endfunction

  // Last tap-set command, after the window that should have sent it
  task automatic check_tap_cmd(input int chan, input kg_tap_set_e set, input string what);
    kg_nco_cmd_t last;
    last = cmd_seen[$];
    check(
        last.op == CmdTapSet && last.src == SrcLock && last.chan == ChanW'(chan)
          && last.gen == chan_gen[chan] && last.tap_set == set,
        {what, ": tap-set command"});
    check(last.apply_tick == tap_apply(tick[chan], chan_cfg[chan].band, coh_ctrl[chan].ti_step),
          $sformatf(
          "%s: apply tick %0d, expected %0d",
          what,
          last.apply_tick,
          tap_apply(
              tick[chan], chan_cfg[chan].band, coh_ctrl[chan].ti_step
          )
          ));
  endtask

  initial begin
    kg_nco_cmd_t c;
    int windows;
    int count_before;
    int events_before;
    logic [TiStepW-1:0] ti_before;
    kg_code_cfg_t code_held;
    logic deferred;
    logic [TiStepW-1:0] ti_decided;

    for (int ch = 0; ch < NumChan; ch++) begin
      chan_cfg[ch] = '0;
      chan_gen[ch] = '0;
      tick[ch] = 32'(ch * 1000);
      last_ti_sent[ch] = '0;
      slot_set[ch] = TapSetStandard;
      set_pending[ch] = 1'b0;
    end
    for (int w = 0; w < TrkParamWords; w++) param[w] = '0;
    param[6] = {2'b00, 16'h0400, 4'd3, 4'd2, 4'd3, 2'd1};
    chan_active = '0;
    handover_cmd = '0;
    handover_cmd_taken = 1'b0;
    host_cmd = '0;
    host_cmd_taken = 1'b0;
    taps_commit = '0;
    disc_txn = '0;
    disc_txn_valid = 1'b0;
    reacq_job_ready = 1'b0;
    ho_req_ready = 1'b0;
    repeat (5) step();
    rst_n = 1'b1;
    repeat (2) step();

    // Pull-in, secondary sync and track on E1 channel 0
    chan_cfg[0].ti_target = 3'd4;
    chan_cfg[0].partner = '0;
    chan_cfg[0].code_slot = 5'd9;
    chan_cfg[0].lfsr_set = 4'd5;
    chan_cfg[0].seed_pilot_a = 14'h1234;
    chan_cfg[0].sec_len_pilot = 7'd25;
    start(0, BandE1, 8'd5);
    window(0, 1'b1, 40.0, 2.0);
    check(last_mode == LoopPullIn, "first window pulls in");
    check(flags[0].state == ChPullIn, "state pull-in after the first window");
    // The PLI vector builds from zero past 0.7 in the tenth window, eight
    // steady windows end the FLL part, and eight locked windows then end
    // pull-in: windows 2 to 17 with the FLL, 18 to 25 without
    for (int w = 2; w <= 17; w++) window(0, 1'b0, 40.0, 2.0);
    check(flags[0].state == ChPullIn && last_mode == LoopTrack,
          "FLL off after eight steady windows, still in pull-in");
    for (int w = 18; w <= 24; w++) window(0, 1'b0, 40.0, 2.0);
    check(flags[0].state == ChPullIn, "seven locked windows without the FLL stay in pull-in");
    window(0, 1'b0, 40.0, 2.0);
    check(flags[0].state == ChSecSync, "pull-in ends in secondary sync after eight locked windows");
    check(last_mode == LoopTrack, "secondary sync runs the loop without the FLL");
    check(!flags[0].synced && !coh_ctrl[0].synced, "not synced before the match");
    count_before = cmd_seen.size();
    window(0, 1'b0, 40.0, 2.0, 1'b1, 1'b1, 17);
    check(flags[0].state == ChTrack && flags[0].synced, "sync moves the channel to track");
    check(coh_ctrl[0].synced && coh_ctrl[0].restart, "kg_coh told to restart synced");
    check(last_verdict_ok && !last_verdict.good,
          "the window that orders the sync slew is not good");
    check(last_verdict_ok && last_verdict.slew, "the sync window's verdict marks its slew");
    check(cmd_seen.size() == count_before + 1, "one slew for the sync");
    if (cmd_seen.size() == count_before + 1) begin
      c = cmd_seen.pop_back();
      check(c.op == CmdSlew && c.src == SrcLock && c.chan == 0 && c.gen == 8'd5, "slew header");
      check(c.sec_slew == 7'sd17 && c.carr_slew == 32'sh8000_0000 && c.code_slew == 0,
            "slew by the rotation and half a cycle for the complement");
      check(c.apply_tick == tick[0] + 32'd2048, "slew applies at the dump tick plus 2048");
    end
    window(0, 1'b0, 40.0, 2.0);
    check(!coh_ctrl[0].restart, "restart held for one window only");
    // The settle averages run from the fresh start, so the 26 windows of
    // pull-in and sync pass the 16 after which the code is judged (2^(S-1)
    // with S = 5 at 4 ms) and the first window after the sync is good
    check(last_verdict_ok && last_verdict.good && !last_verdict.slip, "tracking window is good");
    check(flags[0].phase_lock, "phase lock flag in track");
    check(flags[0].cn0 > 16'(int'(39.8 * 256)) && flags[0].cn0 < 16'(int'(40.2 * 256)), $sformatf(
          "C/N0 %0.3f dB-Hz at a 40 dB-Hz input", real'(flags[0].cn0) / 256.0));

    // T_I steps up to the target at 40 dB-Hz and stops there
    for (windows = 0; windows < 80 && flags[0].ti_step != 3'd4; windows++) begin
      window(0, 1'b0, 40.0, 2.0);
    end
    check(flags[0].ti_step == 3'd4, "T_I stepped up to the target");
    for (int w = 0; w < 15; w++) window(0, 1'b0, 40.0, 2.0);
    check(flags[0].ti_step == 3'd4, "T_I holds at the target");
    check(flags[0].cn0 > 16'(int'(39.8 * 256)) && flags[0].cn0 < 16'(int'(40.2 * 256)), $sformatf(
          "C/N0 %0.3f dB-Hz at 40 ms", real'(flags[0].cn0) / 256.0));

    // A code discriminator held 0.15 chip off fails the verdict once its
    // average passes the limit (0.1135 chip at 26 dB and up), and the
    // channel stays in track
    window(0, 1'b0, 40.0, 2.0, .code_chips(0.15));
    check(last_verdict_ok && last_verdict.good, "one window 0.15 chip off is still good");
    for (int w = 0; w < 19; w++) window(0, 1'b0, 40.0, 2.0, .code_chips(0.15));
    check(last_verdict_ok && !last_verdict.good, "twenty windows 0.15 chip off are not good");
    check(flags[0].state == ChTrack && flags[0].phase_lock,
          "a code offset keeps track and phase lock");
    for (int w = 0; w < 40; w++) window(0, 1'b0, 40.0, 2.0);
    check(last_verdict_ok && last_verdict.good, "good again once the code average is back");

    // The phase average of a 40 ms window is the window itself, and it must
    // stay within 45 degrees. Beyond 45 degrees such a quiet window is
    // stressed as well, so the average's own flag is checked there. The
    // steps between windows stay below the 45-degree jump limit.
    window(0, 1'b0, 40.0, 40.0);
    check(last_verdict_ok && last_verdict.good, "a 40 ms window 40 degrees off is good");
    check(!dut.unsettled_q, "40 degrees is settled");
    window(0, 1'b0, 40.0, 50.0);
    check(last_verdict_ok && !last_verdict.good, "a 40 ms window 50 degrees off is not good");
    check(dut.unsettled_q, "50 degrees is not settled");
    check(flags[0].state == ChTrack && flags[0].phase_lock, "50 degrees keeps phase lock");
    window(0, 1'b0, 40.0, 40.0);
    window(0, 1'b0, 40.0, 2.0);
    check(last_verdict_ok && last_verdict.good, "good again at 2 degrees");

    // A weak but locked signal is not driven down
    for (int w = 0; w < 20; w++) window(0, 1'b0, 27.0, 2.0);
    check(flags[0].state == ChTrack && flags[0].ti_step == 3'd4, "27 dB-Hz keeps T_I");
    check(flags[0].cn0 > 16'(int'(26.8 * 256)) && flags[0].cn0 < 16'(int'(27.2 * 256)), $sformatf(
          "C/N0 %0.3f dB-Hz at a 27 dB-Hz input", real'(flags[0].cn0) / 256.0));

    // Dynamic stress steps down
    for (int w = 0; w < 3; w++) window(0, 1'b0, 40.0, 52.0);
    check(flags[0].ti_step == 3'd3, "three stressed windows step T_I down once");

    // Slip beyond 60 degrees
    count_before  = flags[0].slip_count;
    events_before = slip_events;
    window(0, 1'b0, 40.0, 70.0);
    check(last_verdict_ok && last_verdict.slip && !last_verdict.good, "70 degrees flags a slip");
    check(slip_events == events_before + 1, "slip event pulsed once");
    check(flags[0].ti_step == 3'd3, "a slip alone does not step T_I down");
    check(flags[0].slip_count == 16'(count_before + 1), "slip counted");
    window(0, 1'b0, 40.0, 70.0);
    check(last_verdict_ok && !last_verdict.slip && !last_verdict.good,
          "a second window beyond 60 degrees is not good and no second slip");
    check(flags[0].slip_count == 16'(count_before + 1), "one slip per excursion");
    window(0, 1'b0, 40.0, 2.0);
    window(0, 1'b0, 40.0, 2.0);
    check(last_verdict.good, "good again after the slip");

    // Fade, coast and return within the coast limit
    chan_cfg[0].coast_limit = 8'd40;
    for (windows = 0; windows < 60 && flags[0].state != ChCoast; windows++) begin
      window(0, 1'b0, 10.0, 2.0);
    end
    check(flags[0].state == ChCoast && last_mode == LoopCoast, "fade enters coast");
    check(!last_verdict.good, "coasting window is not good");
    window(0, 1'b0, 10.0, 2.0);
    check(last_mode == LoopCoast, "coast holds the loop");
    count_before = flags[0].slip_count;
    for (windows = 0; windows < 20 && flags[0].state != ChTrack; windows++) begin
      window(0, 1'b0, 40.0, 2.0);
    end
    check(flags[0].state == ChTrack, "signal back: track without reacquisition");
    check(last_verdict.slip && !last_verdict.good, "first window after the coast reports a slip");
    check(flags[0].slip_count == 16'(count_before + 1), "coast exit counted as a possible slip");
    check(flags[0].coast_seen == (window_s(BandE1, flags[0].ti_step) <= 0.010),
          "coast flag at the coast exit kept only if the last coasting window ended 10 ms or less before");

    // Coast beyond the limit drops to reacquisition with an aided job. The
    // window ticks are moved off the 96,000-tick grid and past 2^31 first.
    chan_cfg[0].coast_limit = 8'd10;
    tick[0] = 32'd4_123_456_789;
    for (windows = 0; windows < 150 && flags[0].state != ChReacq; windows++) begin
      window(0, 1'b0, 5.0, 2.0);
    end
    check(flags[0].state == ChReacq, "coast past its limit reaches reacquisition");
    for (int wait_cycles = 0; wait_cycles < 60 && !reacq_job_valid; wait_cycles++) step();
    check(reacq_job_valid, "aided job raised");
    check(int'(reacq_job.code_half_chip) == expected_half_chip(tick[0], 32'd183073014), $sformatf(
          "aided job code phase %0d half chips, expected %0d",
          reacq_job.code_half_chip,
          expected_half_chip(
              tick[0], 32'd183073014
          )
          ));
    check(
        reacq_job.chan == 0 && reacq_job.gen == 8'd5 && reacq_job.mode == AcqAided
          && reacq_job.from_channel && reacq_job.load && reacq_job.code.code_slot == 5'd9
          && reacq_job.carr_rate == 32'sd1000,
        "aided job fields");
    check(reacq_job.code == kg_code_of(chan_cfg[0]), "aided job code fields from lock_cfg.code");
    code_held = kg_code_of(chan_cfg[0]);
    chan_cfg[0].code_slot = 5'd7;
    chan_cfg[0].seed_pilot_a = 14'h0777;
    repeat (50) step();
    check(reacq_job_valid, "job held until accepted");
    check(reacq_job.code == code_held, "held job keeps the code fields it was raised with");
    window(0, 1'b0, 5.0, 2.0);
    check(last_mode == LoopHold, "reacquisition holds the NCO");
    reacq_job_ready = 1'b1;
    step();
    reacq_job_ready = 1'b0;
    step();
    check(!reacq_job_valid, "job accepted once");
    window(0, 1'b0, 5.0, 2.0);
    repeat (3) step();
    check(!reacq_job_valid, "no second job while the first is out");

    // E5a channel 1 with partner 0: handover request waits for the partner
    chan_cfg[1].partner = 6'd0;
    chan_cfg[1].ti_target = 3'd0;
    chan_cfg[1].coast_limit = 8'd3;
    start(1, BandE5a, 8'd40);
    window(1, 1'b1, 45.0, 1.0);
    for (int w = 0; w < 8; w++) window(1, 1'b0, 45.0, 1.0);
    window(1, 1'b0, 45.0, 1.0, 1'b1, 1'b0, 80);
    check(flags[1].state == ChTrack, "E5a channel tracking after its check");
    c = cmd_seen.pop_back();
    check(c.sec_slew == -7'sd20, "E5a rotation 80 slews back by 20");
    for (windows = 0; windows < 200 && flags[1].state != ChReacq; windows++) begin
      window(1, 1'b0, 5.0, 1.0);
    end
    check(flags[1].state == ChReacq, "E5a channel in reacquisition");
    for (int w = 0; w < 10; w++) window(1, 1'b0, 5.0, 1.0);
    check(!ho_req_valid, "no handover while the partner is not synced");
    check(!reacq_job_valid, "E5a never asks kg_acq");

    // Partner restarted and synced: the request goes out and is held
    chan_gen[0] = 8'd6;
    window(0, 1'b1, 40.0, 2.0);
    for (int w = 0; w < 24; w++) window(0, 1'b0, 40.0, 2.0);
    window(0, 1'b0, 40.0, 2.0, 1'b1, 1'b0, 3);
    check(flags[0].state == ChTrack && flags[0].synced, "partner tracking with sync");
    window(1, 1'b0, 5.0, 1.0);
    repeat (3) step();
    check(ho_req_valid && ho_req.target == 1 && ho_req.source == 0 && !ho_req.from_host,
          "handover request to the partner");
    check(ho_req.code == kg_code_of(chan_cfg[1]) && ho_req.code.band == BandE5a,
          "handover request code fields from the target's lock_cfg.code");
    code_held = kg_code_of(chan_cfg[1]);
    chan_cfg[1].seed_data_b = 14'h2aaa;
    chan_cfg[1].lfsr_set = 4'd3;
    repeat (40) step();
    check(ho_req_valid, "handover request held until accepted");
    check(ho_req.code == code_held, "held handover request keeps its code fields");
    ho_req_ready = 1'b1;
    step();
    ho_req_ready = 1'b0;
    step();
    check(!ho_req_valid, "handover request accepted once");

    // Stale generation dropped
    count_before = stale_events;
    window(0, 1'b0, 40.0, 2.0, 1'b0, 1'b0, 0, 0, 8'd99, 1'b1);
    check(stale_events == count_before + 1, "stale window counted");
    check(stale_events == 1, $sformatf("only the stale window dropped (%0d)", stale_events));

    // Side peak on E1 channel 2: half-chip slew toward the early tap
    chan_cfg[2].ti_target = 3'd0;
    start(2, BandE1, 8'd1);
    window(2, 1'b1, 40.0, 1.0);
    for (int w = 0; w < 24; w++) window(2, 1'b0, 40.0, 1.0);
    window(2, 1'b0, 40.0, 1.0, 1'b1, 1'b0, 0);
    count_before = cmd_seen.size();
    for (int w = 0; w < 8; w++) window(2, 1'b0, 40.0, 1.0, 1'b0, 1'b0, 0, 1);
    check(cmd_seen.size() == count_before + 1, "one side-peak slew after eight windows");
    if (cmd_seen.size() == count_before + 1) begin
      c = cmd_seen.pop_back();
      check(c.op == CmdSlew && c.code_slew == 32'sh7FFF_FFFF && c.carr_slew == 0,
            "half chip toward the early tap");
    end
    count_before = cmd_seen.size();
    for (int w = 0; w < 8; w++) begin
      window(2, 1'b0, 40.0, 1.0, 1'b0, 1'b0, 0, -2);
      if (w > 0)
        check(last_verdict_ok && !last_verdict.good, "a window on a side peak is not good");
    end
    check(cmd_seen.size() == count_before + 1, "both outer taps above the prompt: one slew");
    if (cmd_seen.size() == count_before + 1) begin
      c = cmd_seen.pop_back();
      check(c.op == CmdSlew && c.code_slew == 32'sh8000_0000,
            "half chip toward the larger, late tap");
    end

    // Phase jumps are judged only when the window's SNR is high: at 30 dB-Hz
    // and 4 ms a 50-degree jump passes, at 45 dB-Hz it is a slip
    for (int w = 0; w < 12; w++) window(2, 1'b0, 30.0, 2.0);
    window(2, 1'b0, 30.0, 52.0);
    check(last_verdict_ok && !last_verdict.slip, "50-degree jump at a low window SNR");
    for (int w = 0; w < 12; w++) window(2, 1'b0, 45.0, 2.0);
    window(2, 1'b0, 45.0, 52.0);
    check(last_verdict_ok && last_verdict.slip, "50-degree jump at a high window SNR");

    // Pull-in at a low window SNR runs without the FLL
    chan_cfg[3].ti_target = 3'd0;
    start(3, BandE1, 8'd9);
    window(3, 1'b1, 28.0, 2.0);
    check(flags[3].state == ChPullIn && last_mode == LoopTrack, "no FLL at 4 ms and 28 dB-Hz");
    window(3, 1'b1, 45.0, 2.0);
    check(flags[3].state == ChPullIn && last_mode == LoopPullIn, "FLL at 4 ms and 45 dB-Hz");

    // A handover load pulls in without the FLL, whatever its window SNR
    start(5, BandE5a, 8'd2);
    window(5, 1'b1, 50.0, 50.0);
    check(flags[5].state == ChPullIn && last_mode == LoopTrack,
          "no FLL on a handover load at 1 ms and 50 dB-Hz");
    command_taken(5, CmdStop, 1'b1);
    window(5, 1'b0, 50.0, 50.0);
    check(flags[5].state == ChPullIn && last_mode == LoopTrack,
          "the run keeps its load's mark after a later command");

    // A host start of the same channel runs the FLL
    command_taken(5, CmdStart, 1'b0);
    chan_gen[5] = 8'd3;
    step();
    window(5, 1'b1, 50.0, 50.0);
    check(flags[5].state == ChPullIn && last_mode == LoopPullIn,
          "FLL on an E5a host start at 50 dB-Hz");
    check(last_freq == 16'sd0, "no frequency on the run's first window");
    window(5, 1'b0, 50.0, 50.0);
    check(flags[5].state == ChPullIn && last_mode == LoopPullIn, "FLL on the next window too");
    check(last_freq == 16'sd0, "no phase step, no frequency");

    // E5a frequency: the squared unit phasors of a block of four windows,
    // crossed with the block before. A fresh run turning 10 degrees a window
    // gives zero until its second block ends, then the expected cross product
    // (at 50 dB-Hz, level 11, scaled by 2^(5 - 2 - 3) = 1).
    command_taken(5, CmdStart, 1'b0);
    chan_gen[5] = 8'd6;
    step();
    for (int w = 0; w < 8; w++) begin
      window(5, w == 0, 50.0, 10.0 * w);
      if (w < 7)
        check(last_mode == LoopPullIn && last_freq == 16'sd0, "no frequency inside a block");
    end
    check(last_mode == LoopPullIn && last_freq == expected_block_freq(0.0, 10.0),
          "E5a frequency from the cross product of two blocks");

    // At 15 dB-Hz the lock count never runs, so the FLL part ends with the
    // block schedule: 61 blocks of 4 windows, 21 of 8 and 11 of 16, 588 in all
    command_taken(5, CmdStart, 1'b0);
    chan_gen[5] = 8'd7;
    step();
    for (int w = 0; w < 587; w++) window(5, w == 0, 15.0, 5.0);
    check(flags[5].state == ChPullIn && last_mode == LoopPullIn,
          "FLL on through the block schedule");
    window(5, 1'b0, 15.0, 5.0);
    check(flags[5].state == ChPullIn && last_mode == LoopTrack,
          "FLL part over with the block schedule");

    // A handover load cancelled by its stop, then a start: the FLL runs
    command_taken(5, CmdLoad, 1'b1);
    command_taken(5, CmdStop, 1'b1);
    chan_gen[5] = 8'd4;
    step();
    window(5, 1'b1, 50.0, 50.0);
    check(last_mode == LoopPullIn, "FLL after a handover load and its cancelling stop");

    // A host load after a handover load: the FLL runs
    command_taken(5, CmdLoad, 1'b1);
    command_taken(5, CmdLoad, 1'b0);
    chan_gen[5] = 8'd5;
    step();
    window(5, 1'b1, 50.0, 50.0);
    check(last_mode == LoopPullIn, "FLL after a host load that follows a handover load");

    // A new run on an active channel (a start or load without a stop): kg_coh
    // must see synced and restart low before the run's first dump, and a
    // first window that still reports a match must not sync the run
    for (int w = 0; w < 24; w++) window(3, 1'b0, 45.0, 2.0);
    window(3, 1'b0, 45.0, 2.0, 1'b0, 1'b0, 0, 0, '0, 1'b0, 1'b1);
    window(3, 1'b0, 45.0, 2.0, 1'b1, 1'b0, 5);
    check(coh_ctrl[3].synced && coh_ctrl[3].restart && flags[3].sat_seen,
          "channel 3 synced with a restart pending and a saturation seen");
    chan_gen[3] = 8'd10;
    step();
    step();
    check(!coh_ctrl[3].synced && !coh_ctrl[3].restart && coh_ctrl[3].ti_step == '0,
          "new run: kg_coh control fresh before the first dump");
    check(
        flags[3].state == ChIdle && !flags[3].synced && !flags[3].phase_lock
            && !flags[3].coast_seen && !flags[3].sat_seen && flags[3].slip_count == '0
            && flags[3].cn0 == '0 && flags[3].ti_step == '0,
        "new run: flags fresh");
    count_before = cmd_seen.size();
    window(3, 1'b1, 45.0, 2.0, 1'b1, 1'b0, 0);
    check(flags[3].state == ChPullIn && !flags[3].synced && !coh_ctrl[3].synced,
          "a match reported on the first window is not taken");
    check(cmd_seen.size() == count_before, "no slew from the first window");
    check(last_first, "first window of the new run reaches the loop as first");

    // Saturation flag held for 10 ms of E5a windows
    start(4, BandE5a, 8'd3);
    window(4, 1'b1, 45.0, 1.0);
    window(4, 1'b0, 45.0, 1.0, 1'b0, 1'b0, 0, 0, '0, 1'b0, 1'b1);
    check(flags[4].sat_seen, "saturated window sets sat_seen");
    for (int w = 0; w < 10; w++) window(4, 1'b0, 45.0, 1.0);
    check(flags[4].sat_seen, "sat_seen held 10 ms after the saturated window");
    window(4, 1'b0, 45.0, 1.0);
    check(!flags[4].sat_seen, "sat_seen cleared 11 ms after the saturated window");

    // Fade runs: at a high level one faded window coasts, at level 7 (window
    // SNR 10 to 12 dB, 41 dB-Hz at 1 ms) it takes three in a row
    window(4, 1'b0, 45.0, 1.0, 1'b1, 1'b0, 0);
    check(flags[4].state == ChTrack, "E5a channel 4 tracking");
    window(4, 1'b0, 10.0, 1.0);
    check(flags[4].state == ChCoast, "one faded window at 45 dB-Hz coasts");
    for (int w = 0; w < 5 && flags[4].state != ChTrack; w++) window(4, 1'b0, 45.0, 1.0);
    check(flags[4].state == ChTrack, "back in track");

    // A turn within three windows: the averaged phase leaves its cone once,
    // and at 270 degrees the short phasor's turn is a second slip
    for (int w = 0; w < 4; w++) window(4, 1'b0, 45.0, 2.0);
    window(4, 1'b0, 45.0, 100.0);
    check(last_verdict_ok && last_verdict.slip, "turn: 100 degrees leaves the cone");
    window(4, 1'b0, 45.0, -160.0);
    check(last_verdict_ok && !last_verdict.slip, "turn: 200 degrees, no second slip yet");
    window(4, 1'b0, 45.0, -60.0);
    check(last_verdict_ok && last_verdict.slip, "turn: 300 degrees is a slip");
    window(4, 1'b0, 45.0, 2.0);
    check(last_verdict_ok && !last_verdict.slip, "turn: back home, no slip");
    window(4, 1'b0, 45.0, 2.0);
    check(last_verdict_ok && !last_verdict.slip && flags[4].state == ChTrack,
          "turn: still tracking");
    for (int w = 0; w < 40; w++) window(4, 1'b0, 41.0, 1.0);
    window(4, 1'b0, 10.0, 1.0);
    window(4, 1'b0, 10.0, 1.0);
    window(4, 1'b0, 41.0, 1.0);
    window(4, 1'b0, 10.0, 1.0);
    window(4, 1'b0, 10.0, 1.0);
    check(flags[4].state == ChTrack, "two faded windows in a row at 41 dB-Hz do not coast");
    window(4, 1'b0, 10.0, 1.0);
    check(flags[4].state == ChCoast, "three faded windows in a row at 41 dB-Hz coast");

    // Coast exit: three coasting windows are judged at level 7 (36.45 dB-Hz
    // at 1 ms), then the coast steps down to level 6, where four windows in a
    // row at 34.60 dB-Hz or more end it
    count_before = flags[4].slip_count;
    window(4, 1'b0, 41.0, 1.0);
    window(4, 1'b0, 41.0, 1.0);
    window(4, 1'b0, 34.0, 1.0);
    for (int w = 0; w < 3; w++) window(4, 1'b0, 41.0, 1.0);
    check(flags[4].state == ChCoast && flags[4].slip_count == count_before,
          "three exit windows in a row at level 6 keep the coast");
    window(4, 1'b0, 41.0, 1.0);
    check(flags[4].state == ChTrack && last_verdict_ok && last_verdict.slip
              && flags[4].slip_count == 16'(count_before + 1),
          "the fourth exit window in a row ends the coast with a slip");
    for (int w = 0; w < 3; w++) window(4, 1'b0, 10.0, 1.0);
    check(flags[4].state == ChTrack, "after the exit at level 6 three faded windows stay in track");
    window(4, 1'b0, 10.0, 1.0);
    check(flags[4].state == ChCoast, "and the fourth coasts");

    // A channel stopped while coasting returns to idle
    chan_active[4] = 1'b0;
    step();
    step();
    check(flags[4].state == ChIdle, "channel stopped in coast idle");

    // A channel stopped in secondary sync returns to idle: E1 channel 5 runs
    // channel 0's pull-in (25 windows) and is stopped before a match
    chan_cfg[5] = chan_cfg[0];
    start(5, BandE1, 8'd2);
    window(5, 1'b1, 40.0, 2.0);
    for (int w = 2; w <= 25; w++) window(5, 1'b0, 40.0, 2.0);
    check(flags[5].state == ChSecSync, "channel 5 in secondary sync");
    chan_active[5] = 1'b0;
    step();
    step();
    check(flags[5].state == ChIdle, "channel stopped in secondary sync idle");

    // E1 channel 5 at 4 ms and 48 dB-Hz (level 14): fade below 34.53 dB-Hz,
    // coast exit on one window at 37.38 dB-Hz or more (levels 9 to 14, which
    // the coast steps down through)
    chan_cfg[5].ti_target = 3'd0;
    chan_cfg[5].coast_limit = 8'd2;
    start(5, BandE1, 8'd3);
    window(5, 1'b1, 48.0, 2.0);
    for (windows = 0; windows < 40 && flags[5].state == ChPullIn; windows++) begin
      window(5, 1'b0, 48.0, 2.0);
    end
    window(5, 1'b0, 48.0, 2.0, 1'b1, 1'b0, 3);
    for (int w = 0; w < 8; w++) window(5, 1'b0, 48.0, 2.0);
    check(flags[5].state == ChTrack && flags[5].ti_step == '0, "channel 5 in track at 4 ms");
    window(5, 1'b0, 35.0, 2.0);
    check(flags[5].state == ChTrack, "a window at 35 dB-Hz is not faded at level 14");
    count_before = flags[5].slip_count;
    window(5, 1'b0, 34.0, 2.0);
    check(flags[5].state == ChCoast, "a window at 34 dB-Hz starts a coast at level 14");
    window(5, 1'b0, 37.0, 2.0);
    check(flags[5].state == ChCoast && flags[5].slip_count == count_before,
          "37 dB-Hz does not end the coast");
    window(5, 1'b0, 38.0, 2.0);
    check(flags[5].state == ChTrack && flags[5].slip_count == 16'(count_before + 1),
          "one window at 38 dB-Hz ends the coast with a slip");
    // The exit window's level is 9, whose fade threshold is 25.64 dB-Hz
    window(5, 1'b0, 34.0, 2.0);
    check(flags[5].state == ChTrack, "the exit lowers the level to its own");

    // Signal lost for good: windows of noise up to a window SNR of 13 dB
    // neither end the coast nor report a slip, and with a coast limit of 20
    // ms the fifth window after the one that starts the coast reacquires
    for (int w = 0; w < 24; w++) window(5, 1'b0, 48.0, 2.0);
    count_before = flags[5].slip_count;
    window(5, 1'b0, 20.0, 2.0);
    check(flags[5].state == ChCoast, "noise at level 14 starts a coast");
    window(5, 1'b0, 21.0, 2.0);
    window(5, 1'b0, 37.0, 2.0);
    window(5, 1'b0, 30.0, 2.0);
    window(5, 1'b0, 37.0, 2.0);
    check(flags[5].state == ChCoast && flags[5].slip_count == count_before,
          "four windows of noise keep the coast and report no slip");
    window(5, 1'b0, 21.0, 2.0);
    check(flags[5].state == ChReacq && flags[5].slip_count == count_before,
          "coast time of 20 ms reaches reacquisition");
    for (int wait_cycles = 0; wait_cycles < 60 && !reacq_job_valid; wait_cycles++) step();
    check(reacq_job_valid && reacq_job.chan == 5, "aided job for channel 5");
    reacq_job_ready = 1'b1;
    step();
    reacq_job_ready = 1'b0;
    chan_active[5] = 1'b0;
    repeat (40) step();

    // A stopped channel returns to idle
    chan_active[1] = 1'b0;
    step();
    step();
    check(flags[1].state == ChIdle, "inactive channel idle");

    // Reset in the middle of a window of channel 0, then its next window
    // without first: kg_lock must treat it as fresh and pass first to the loop
    disc_txn = '0;
    disc_txn.chan = 6'd0;
    disc_txn.gen = chan_gen[0];
    disc_txn.band = BandE1;
    disc_txn.epochs = 7'd1;
    disc_txn_valid = 1'b1;
    while (!disc_txn_ready) step();
    step();
    disc_txn_valid = 1'b0;
    repeat (6) step();
    rst_n = 1'b0;
    repeat (3) step();
    check(!txn_valid && !cmd_valid && !verdict_valid && !reacq_job_valid && !ho_req_valid,
          "outputs low in reset");
    check(flags[0].state == ChIdle && !coh_ctrl[0].synced && !coh_ctrl[0].restart,
          "channel idle in reset");
    rst_n = 1'b1;
    disc_txn_valid = 1'b1;
    #1;
    check(!disc_txn_ready, "nothing accepted in the first cycle after reset");
    step();
    disc_txn_valid = 1'b0;
    offered = 1'b1;
    window(0, 1'b0, 40.0, 2.0);
    check(flags[0].state == ChPullIn && last_mode == LoopPullIn, "window after reset pulls in");
    check(last_first, "window after reset reaches the loop as first");

    // A channel stopped in pull-in returns to idle
    chan_active[0] = 1'b0;
    step();
    step();
    check(flags[0].state == ChIdle, "channel stopped in pull-in idle");

    // A pull-in and a secondary sync that outlast the pull-in limit (set to
    // 200 ms) end in reacquisition. E1 channel 6 sees no signal and stays in
    // pull-in, channel 7 reaches secondary sync after 100 ms and finds no match.
    param[3] = 32'h0000_0200;
    repeat (4) step();
    chan_cfg[6] = chan_cfg[5];
    chan_cfg[7] = chan_cfg[5];
    start(6, BandE1, 8'd1);
    window(6, 1'b1, 10.0, 90.0);
    for (windows = 0; windows < 80 && flags[6].state == ChPullIn; windows++) begin
      window(6, 1'b0, 10.0, 90.0);
    end
    check(flags[6].state == ChReacq, "pull-in past its limit reacquires");
    chan_active[6] = 1'b0;
    repeat (40) step();
    start(7, BandE1, 8'd1);
    window(7, 1'b1, 40.0, 2.0);
    for (int w = 2; w <= 25; w++) window(7, 1'b0, 40.0, 2.0);
    check(flags[7].state == ChSecSync, "channel 7 in secondary sync");
    for (windows = 0; windows < 80 && flags[7].state == ChSecSync; windows++) begin
      window(7, 1'b0, 40.0, 2.0);
    end
    check(flags[7].state == ChReacq, "secondary sync past the pull-in limit reacquires");

    // With the default pull-in limit, secondary sync alone gives up after
    // ten secondary periods (250 windows of 4 ms)
    param[3] = '0;
    chan_active[7] = 1'b0;
    repeat (40) step();
    start(7, BandE1, 8'd2);
    window(7, 1'b1, 40.0, 2.0);
    for (int w = 2; w <= 25; w++) window(7, 1'b0, 40.0, 2.0);
    check(flags[7].state == ChSecSync, "channel 7 in secondary sync again");
    for (int w = 0; w < 249; w++) window(7, 1'b0, 40.0, 2.0);
    check(flags[7].state == ChSecSync, "still in secondary sync after 996 ms");
    window(7, 1'b0, 40.0, 2.0);
    check(flags[7].state == ChReacq, "secondary sync ends in reacquisition at 1 s");

    // Multipath tap set on E1 channel 0, double-delta, entry after four
    // windows, with T_I climbing toward 12 ms from the sync
    check(tap_cmds == 0, "no tap-set command from channels in standard mode");
    chan_active[0] = 1'b0;
    repeat (4) step();
    chan_cfg[0].ti_target = 3'd2;
    chan_cfg[0].coast_limit = 8'd100;
    chan_cfg[0].dll_mode = DllDoubleDelta;
    chan_cfg[0].mp_entry_windows = 8'd4;
    start(0, BandE1, 8'd20);
    window(0, 1'b1, 40.0, 2.0);
    for (int w = 2; w <= 25; w++) window(0, 1'b0, 40.0, 2.0);
    window(0, 1'b0, 40.0, 2.0, 1'b1, 1'b0, 3);
    check(flags[0].state == ChTrack && tap_cmds == 0, "in track on the standard set");
    deferred = 1'b0;
    for (windows = 1; windows <= 10 && tap_cmds == 0; windows++) begin
      ti_before = coh_ctrl[0].ti_step;
      window(0, 1'b0, 40.0, 2.0);
    end
    check(windows - 1 == 4 && tap_cmds == 1, $sformatf(
          "multipath set entered after %0d windows in track", windows - 1));
    check_tap_cmd(0, TapSetMultipath, "entry");
    ti_decided = dut.u_chan.ti_q[0];
    check(ti_decided != ti_before && coh_ctrl[0].ti_step == ti_before,
          "T_I step of the entering window held for the set's boundary");
    check(flags[0].ti_step == coh_ctrl[0].ti_step, "flags show the running step");
    window(0, 1'b0, 40.0, 2.0);
    check(last_tap_set == TapSetStandard && last_ti == ti_before,
          "window after the entry still standard at the old T_I");
    check(coh_ctrl[0].ti_step == ti_decided, "T_I step released at the next decision");
    window(0, 1'b0, 40.0, 2.0);
    check(last_tap_set == TapSetMultipath && last_ti == ti_decided,
          "set and T_I change at one boundary");
    check(last_verdict_ok && !last_verdict.good,
          "first multipath window not good (code restarted)");
    for (windows = 1; windows <= 10 && !(last_verdict_ok && last_verdict.good); windows++) begin
      window(0, 1'b0, 40.0, 2.0);
    end
    check(last_verdict.good && windows <= 5, $sformatf(
          "multipath windows good after %0d more windows with the prompt strongest", windows - 1));

    // Prompt test: NE, then L above the prompt. The test averages over the
    // windows, so a single window with NE above the prompt still passes.
    window(0, 1'b0, 40.0, 2.0, .taps(1));
    check(last_verdict_ok && last_verdict.good, "one window with NE above the prompt still good");
    for (int w = 1; w < 6; w++) window(0, 1'b0, 40.0, 2.0, .taps(1));
    check(last_verdict_ok && !last_verdict.good && flags[0].state == ChTrack,
          "NE above the prompt fails the code test in track");
    for (windows = 1; windows <= 10 && !(last_verdict_ok && last_verdict.good); windows++) begin
      window(0, 1'b0, 40.0, 2.0);
    end
    check(last_verdict.good, "good again once the prompt is strongest");
    for (windows = 1; windows <= 12 && last_verdict.good; windows++) begin
      window(0, 1'b0, 40.0, 2.0, .taps(2));
    end
    check(last_verdict_ok && !last_verdict.good && flags[0].state == ChTrack, $sformatf(
          "L above the prompt fails the code test after %0d windows", windows - 1));
    for (windows = 1; windows <= 10 && !(last_verdict_ok && last_verdict.good); windows++) begin
      window(0, 1'b0, 40.0, 2.0);
    end
    check(last_verdict.good && tap_cmds == 1, "good again, and the set never left");

    // A slip keeps the set
    count_before = slip_events;
    window(0, 1'b0, 40.0, 70.0);
    check(slip_events == count_before + 1 && tap_cmds == 1, "slip flagged, no tap-set command");
    for (int w = 0; w < 3; w++) window(0, 1'b0, 40.0, 2.0);
    check(last_tap_set == TapSetMultipath && tap_cmds == 1, "multipath set kept through the slip");

    // Host commit: one command for the current set after the next window
    step();
    taps_commit[0] = 1'b1;
    step();
    taps_commit[0] = 1'b0;
    window(0, 1'b0, 40.0, 2.0);
    check(tap_cmds == 2, "host commit sent after the next window");
    check_tap_cmd(0, TapSetMultipath, "commit in the multipath set");
    window(0, 1'b0, 40.0, 2.0);
    check(tap_cmds == 2, "one command per commit");

    // Side peak: the slew first, then the command back to standard
    for (windows = 1; windows <= 10 && tap_cmds == 2; windows++) begin
      window(0, 1'b0, 40.0, 2.0, .side(1));
    end
    check(tap_cmds == 3 && cmd_seen.size() >= 2, "side-peak slew leaves the set");
    check(cmd_seen[$-1].op == CmdSlew && cmd_seen[$-1].code_slew != 0,
          "slew before the tap-set command");
    check_tap_cmd(0, TapSetStandard, "side-peak exit");
    window(0, 1'b0, 40.0, 2.0);
    check(last_tap_set == TapSetMultipath, "window after the exit still multipath");
    for (windows = 1; windows <= 10 && tap_cmds == 3; windows++) window(0, 1'b0, 40.0, 2.0);
    check(windows - 1 == 4 && tap_cmds == 4, $sformatf(
          "set entered again after %0d standard windows", windows - 1));
    check_tap_cmd(0, TapSetMultipath, "entry after the side peak");
    for (int w = 0; w < 2; w++) window(0, 1'b0, 40.0, 2.0);

    // The host sets the standard mode: back to standard, no entry in it
    chan_cfg[0].dll_mode = DllStandard;
    window(0, 1'b0, 40.0, 2.0);
    check(tap_cmds == 5, "standard mode leaves the set");
    check_tap_cmd(0, TapSetStandard, "mode exit");
    for (int w = 0; w < 8; w++) window(0, 1'b0, 40.0, 2.0);
    check(tap_cmds == 5 && last_tap_set == TapSetStandard, "no entry in standard mode");
    chan_cfg[0].dll_mode = DllNarrow;
    for (windows = 1; windows <= 10 && tap_cmds == 5; windows++) window(0, 1'b0, 40.0, 2.0);
    check(windows - 1 == 4 && tap_cmds == 6, "narrow mode enters after four windows");
    for (int w = 0; w < 2; w++) window(0, 1'b0, 40.0, 2.0);

    // A coast leaves the set, and a commit made in the coast waits for track
    for (windows = 1; windows <= 10 && flags[0].state == ChTrack; windows++) begin
      window(0, 1'b0, 5.0, 2.0);
    end
    check(flags[0].state == ChCoast && tap_cmds == 7, "coast leaves the set");
    check_tap_cmd(0, TapSetStandard, "coast exit");
    step();
    taps_commit[0] = 1'b1;
    step();
    taps_commit[0] = 1'b0;
    for (int w = 0; w < 3; w++) window(0, 1'b0, 5.0, 2.0);
    check(flags[0].state == ChCoast && tap_cmds == 7, "commit held in the coast");
    window(0, 1'b0, 40.0, 2.0);
    check(flags[0].state == ChTrack && tap_cmds == 7, "coast exit window sends nothing");
    window(0, 1'b0, 40.0, 2.0);
    check(tap_cmds == 8, "commit sent after the first window judged in track");
    check_tap_cmd(0, TapSetStandard, "commit in the standard set");

    // A new run clears the set state and a pending commit
    for (windows = 1; windows <= 10 && tap_cmds == 8; windows++) window(0, 1'b0, 40.0, 2.0);
    check(tap_cmds == 9 && dut.multipath[0], "in the multipath set again");
    step();
    taps_commit[0] = 1'b1;
    step();
    taps_commit[0] = 1'b0;
    check(dut.commit_pending[0], "commit pending");
    start(0, BandE1, 8'd21);
    repeat (2) step();
    check(!dut.multipath[0] && !dut.commit_pending[0] && coh_ctrl[0].ti_step == '0,
          "start clears the set state, the commit and the running step");
    window(0, 1'b0, 40.0, 2.0);
    check(tap_cmds == 9 && last_first, "new run starts fresh on the standard set");

    if (checks < 40) begin
      $display("tb_lock: FAIL only %0d checks ran", checks);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("tb_lock: FAIL %0d of %0d checks", errors, checks);
      $fatal(1);
    end
    $display("tb_lock: PASS %0d checks", checks);
    $finish;
  end


  tb_lock_cov #(
      .NumChan(NumChan)
  ) u_cov (
      .clk      (clk),
      .rst_n    (rst_n),
      .decide   (dut.write_back),
      .state_now(dut.state_now),
      .state_new(dut.state_new),
      .ti_now   (dut.ti_now),
      .ti_new   (dut.ti_new),
      .band     (dut.cfg_band),
      .flags    (flags)
  );

endmodule
