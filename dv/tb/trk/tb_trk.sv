// Dump-level closed loop: the production kg_coh, kg_disc, kg_lock and kg_loop,
// wired as in kg_top, tracking the C++ signal model of trk_signal.cpp through
// DPI-C. Rate and slew commands go back to the model, which applies them at
// their apply ticks, so the loop sees the engine's timing without simulating
// samples. Time is compressed: dumps that end close together are offered as
// one batch, and the next batch waits only until the pipeline is idle.
module tb_trk #(
    parameter bit Shipped = 1'b0
);
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = Shipped ? KgCfgShipped : KgCfgSmall;
  localparam int NumChan = int'(Cfg.num_engines * SlotsPerEngine);
  localparam int IdleCycles = 64;
  localparam int LatencyBudget = int'(ApplyDelay) * 4;
  localparam real TickHz = 24.0e6;
  localparam longint BatchSpan = 12_000;

  // Secondary sync error allowance. At 30 dB-Hz less the 1 dB correlation
  // loss a 1 ms E5a prompt has the wrong sign about 10 times in 100 even
  // when phase locked (standard deviation 3), so E5a allows 20. E1 epochs
  // are four times longer and see well under one error in 25.
  localparam logic [4:0] SyncErrorsE1 = 5'd3;
  localparam logic [4:0] SyncErrorsE5a = 5'd20;

  import "DPI-C" function void trk_init(
    input int chan, input int is_e1, input real cn0_dbhz, input real loss_db, input real doppler_hz,
    input real doppler_rate, input real init_err_hz, input real code_err_chips, input int init_phase_deg,
    input int sec_offset, input int seed, input longint start_tick, input int gen);
  import "DPI-C" function void trk_level(input int chan, input real at_s, input real rel_db);
  import "DPI-C" function void trk_rate(input int chan, input longint apply_tick, input int gen,
                                        input int carr_rate, input int code_rate);
  import "DPI-C" function void trk_slew(input int chan, input longint apply_tick, input int gen,
                                        input int carr_slew, input int code_slew, input int sec_slew);
  import "DPI-C" function void trk_epoch(input int chan, input int off_ve, input int off_e, input int off_l,
                                         input int off_vl, output int out[21]);
  import "DPI-C" function void trk_epoch_taps(input int chan, output int out[26]);
  import "DPI-C" function void trk_taps(input int chan, input int std_set[6], input int mp_set[6]);
  import "DPI-C" function void trk_tapset(input int chan, input longint apply_tick, input int gen, input int set);
  import "DPI-C" function real trk_phase_err(input int chan);
  import "DPI-C" function real trk_code_err(input int chan);
  import "DPI-C" function real trk_freq_err(input int chan);
  import "DPI-C" function real trk_phase_unwrapped(input int chan);
  import "DPI-C" function int trk_sec_offset(input int chan);
  import "DPI-C" function longint trk_tick(input int chan);
  import "DPI-C" function int trk_stale_dropped(input int chan);
  import "DPI-C" function int trk_late_received(input int chan);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------

  kg_chan_cfg_t chan_cfg[NumChan];
  kg_coh_cfg_t coh_cfg[NumChan];
  kg_lock_cfg_t lock_cfg[NumChan];
  kg_loop_cfg_t loop_cfg[NumChan];
  kg_disc_cfg_t disc_cfg[NumChan];
  logic [NumChan-1:0] offset_commit;

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      coh_cfg[c] = kg_coh_cfg_of(chan_cfg[c]);
      disc_cfg[c] = kg_disc_cfg_of(chan_cfg[c]);
      lock_cfg[c] = kg_lock_cfg_of(chan_cfg[c]);
      loop_cfg[c] = kg_loop_cfg_of(chan_cfg[c]);
    end
  end
  kg_word_t trk_param[TrkParamWords];
  logic [NumChan-1:0] chan_active;
  logic [GenW-1:0] chan_gen[NumChan];

  kg_dump_t dump;
  logic dump_valid;
  logic dump_ready;
  kg_coh_txn_t coh_txn;
  logic coh_txn_valid;
  logic coh_txn_ready;
  kg_coh_ctrl_t coh_ctrl[NumChan];
  kg_disc_txn_t disc_txn;
  logic disc_txn_valid;
  logic disc_txn_ready;
  kg_lock_txn_t lock_txn;
  logic lock_txn_valid;
  logic lock_txn_ready;
  kg_nco_cmd_t lock_cmd;
  logic lock_cmd_valid;
  kg_nco_cmd_t loop_cmd;
  logic loop_cmd_valid;
  kg_lock_flags_t flags[NumChan];
  kg_verdict_t verdict;
  logic verdict_valid;
  kg_acq_job_t reacq_job;
  logic reacq_job_valid;
  kg_handover_req_t ho_req;
  logic ho_req_valid;
  kg_trk_events_t events;
  kg_mem_req_t tbl_req;
  kg_mem_rsp_t tbl_rsp;
  logic tbl_req_ready;
  logic tbl_rsp_valid;
  kg_nco_cmd_t handover_cmd;
  logic handover_cmd_taken;
  kg_nco_cmd_t host_cmd;
  logic host_cmd_taken;

  kg_coh #(
      .Cfg(Cfg)
  ) u_coh (
      .clk       (clk),
      .rst_n     (rst_n),
      .coh_cfg   (coh_cfg),
      .ctrl      (coh_ctrl),
      .dump      (dump),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .txn       (coh_txn),
      .txn_valid (coh_txn_valid),
      .txn_ready (coh_txn_ready)
  );

  kg_disc #(
      .Cfg(Cfg)
  ) u_disc (
      .clk          (clk),
      .rst_n        (rst_n),
      .disc_cfg     (disc_cfg),
      .coh_txn      (coh_txn),
      .coh_txn_valid(coh_txn_valid),
      .coh_txn_ready(coh_txn_ready),
      .txn          (disc_txn),
      .txn_valid    (disc_txn_valid),
      .txn_ready    (disc_txn_ready)
  );

  kg_lock #(
      .Cfg(Cfg)
  ) u_lock (
      .clk               (clk),
      .rst_n             (rst_n),
      .lock_cfg          (lock_cfg),
      .param             (trk_param),
      .chan_active       (chan_active),
      .chan_gen          (chan_gen),
      .taps_commit       (offset_commit),
      .disc_txn          (disc_txn),
      .disc_txn_valid    (disc_txn_valid),
      .disc_txn_ready    (disc_txn_ready),
      .txn               (lock_txn),
      .txn_valid         (lock_txn_valid),
      .txn_ready         (lock_txn_ready),
      .cmd               (lock_cmd),
      .cmd_valid         (lock_cmd_valid),
      .cmd_ready         (1'b1),
      .coh_ctrl          (coh_ctrl),
      .flags             (flags),
      .verdict           (verdict),
      .verdict_valid     (verdict_valid),
      .reacq_job         (reacq_job),
      .reacq_job_valid   (reacq_job_valid),
      .reacq_job_ready   (1'b1),
      .ho_req            (ho_req),
      .ho_req_valid      (ho_req_valid),
      .ho_req_ready      (1'b1),
      .handover_cmd      (handover_cmd),
      .handover_cmd_taken(handover_cmd_taken),
      .host_cmd          (host_cmd),
      .host_cmd_taken    (host_cmd_taken),
      .events            (events)
  );

  // +fade_trace=N prints the averages, level and fade and coast-exit tests
  // of every window of channel N-1
  int fade_trace = 0;

  always @(posedge clk) begin
    if (rst_n && fade_trace > 0 && u_lock.write_back && int'(u_lock.t_q.chan) == fade_trace - 1) begin
      $display("FADE tick=%0d state=%0d>%0d ti=%0d>%0d cn0=%0.2f level=%0d>%0d target=%0d shift=%0d avg=%0d faded=%0d run=%0d/%0d back=%0d fade_cn0=%0.2f exit_cn0=%0.2f p=%0d n=%0d p_avg=%0d n_avg=%0d",
               u_lock.t_q.tick, u_lock.state_now, u_lock.state_new, u_lock.misc_a_q.last_ti, u_lock.t_q.ti_step,
               real'(u_lock.cn0_new) / 256.0, u_lock.level_start_q, u_lock.misc_b_new.level_hold,
               u_lock.level_target_q, u_lock.avg_shift, u_lock.misc_b_new.avg_count, u_lock.faded_q,
               u_lock.misc_a_new.lock_count, u_lock.fade_run_q, u_lock.cn0_back_q,
               real'(u_lock.u_cond.fade_cn0) / 256.0, real'(u_lock.u_cond.exit_cn0) / 256.0,
               u_lock.t_q.power_p, u_lock.t_q.power_n, u_lock.p_avg_new, u_lock.n_avg_new);
    end
  end

  tb_lock_cov #(
      .NumChan(NumChan)
  ) u_lock_cov (
      .clk      (clk),
      .rst_n    (rst_n),
      .decide   (u_lock.write_back),
      .state_now(u_lock.state_now),
      .state_new(u_lock.state_new),
      .ti_now   (u_lock.ti_now),
      .ti_new   (u_lock.ti_new),
      .band     (u_lock.cfg_band),
      .flags    (flags)
  );

  kg_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .loop_cfg     (loop_cfg),
      .txn          (lock_txn),
      .txn_valid    (lock_txn_valid),
      .txn_ready    (lock_txn_ready),
      .cmd          (loop_cmd),
      .cmd_valid    (loop_cmd_valid),
      .cmd_ready    (1'b1),
      .tbl_req      (tbl_req),
      .tbl_req_valid(1'b0),
      .tbl_req_ready(tbl_req_ready),
      .tbl_rsp      (tbl_rsp),
      .tbl_rsp_valid(tbl_rsp_valid)
  );

  // ---------------------------------------------------------------------------
  // Channel scenario and statistics
  // ---------------------------------------------------------------------------

  int errors = 0;
  longint cycle = 0;
  int trace_ms = 0;
  int bias_trace = 0;

  bit running[NumChan];
  bit first_pending[NumChan];
  int target[NumChan];
  longint start_tick[NumChan];
  longint end_tick[NumChan];
  longint settle_tick[NumChan];
  longint last_dump_tick[NumChan];
  longint offer_cycle[NumChan];

  // Truth statistics after settling
  bit have_ref[NumChan];
  real ref_cycles[NumChan];
  real worst_dev[NumChan];
  real sum_sq[NumChan];
  int count[NumChan];
  int lost[NumChan];
  int off_target[NumChan];
  int reacq_seen[NumChan];
  int slip_base[NumChan];
  int coasts[NumChan];
  kg_chan_state_e last_state[NumChan];
  longint ti_reached_tick[NumChan];
  longint sync_tick[NumChan];

  // Fade bookkeeping
  longint fade_from[NumChan];
  longint fade_to[NumChan];
  longint coast_tick[NumChan];
  longint unlock_tick[NumChan];
  longint relock_tick[NumChan];
  bit coast_state_seen[NumChan];
  int lost_before_fade[NumChan];
  longint loss_coast_tick[NumChan];
  longint loss_reacq_tick[NumChan];
  int loss_returns[NumChan];
  int loss_slip_base[NumChan];

  // Jitter in track at the target step, of window means and of epochs
  real jit_sum[NumChan];
  real jit_sq[NumChan];
  int jit_count[NumChan];
  real epoch_sum[NumChan];
  real epoch_sq[NumChan];
  int epoch_count[NumChan];
  real win_sum[NumChan];
  int win_len[NumChan];
  int win_rates[NumChan];

  // Commands seen
  int rate_count[NumChan];
  int slew_count[NumChan];
  int bad_apply[NumChan];
  int old_gen_cmds[NumChan];
  int late_cmds[NumChan];
  longint worst_latency;
  longint worst_latency_chan[NumChan];
  logic signed [RateW-1:0] first_rate[NumChan];
  bit have_first_rate[NumChan];
  logic signed [PhaseW-1:0] last_carr_slew[NumChan];
  logic signed [PhaseW-1:0] last_code_slew[NumChan];
  logic signed [SecW-1:0] last_sec_slew[NumChan];
  int expect_sec[NumChan];
  real phase_at_slew[NumChan];
  int reacq_requests;
  int handover_requests;
  bit handover_asked[NumChan];

  // Start source: E5a channels load as a handover leaves them and E1
  // channels start from the host, unless a test starts E5a from the host
  bit host_starts = 1'b0;

  // Carrier rate held by the testbench in place of the loop's, per channel
  bit hold_rate[NumChan];
  int hold_word[NumChan];
  bit hold_code[NumChan];
  int hold_code_word[NumChan];
  int event_slips;
  int event_stale;

  // ---------------------------------------------------------------------------
  // Commands back to the model
  // ---------------------------------------------------------------------------

  function automatic longint extend_tick(input int chan, input logic [TickW-1:0] stamp);
    logic [TickW-1:0] base;
    logic signed [TickW-1:0] delta;
    base = TickW'(last_dump_tick[chan]);
    delta = stamp - base;
    return last_dump_tick[chan] + longint'(delta);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (loop_cmd_valid) begin
        automatic int chan = int'(loop_cmd.chan);
        automatic longint latency = cycle - offer_cycle[chan];
        if (loop_cmd.op != CmdRate) begin
          $display("ERROR loop command of op %0d on channel %0d", loop_cmd.op, chan);
          errors++;
        end
        if (loop_cmd.gen != chan_gen[chan]) old_gen_cmds[chan]++;
        if (loop_cmd.apply_tick != TickW'(last_dump_tick[chan] + longint'(ApplyDelay))) bad_apply[chan]++;
        if (latency > LatencyBudget) late_cmds[chan]++;
        if (latency > worst_latency) worst_latency <= latency;
        if (latency > worst_latency_chan[chan]) worst_latency_chan[chan] <= latency;
        if (loop_cmd.gen == chan_gen[chan] && !have_first_rate[chan]) begin
          first_rate[chan] <= loop_cmd.carr_rate;
          have_first_rate[chan] <= 1'b1;
        end
        trk_rate(chan, extend_tick(chan, loop_cmd.apply_tick), int'(loop_cmd.gen),
                 hold_rate[chan] ? hold_word[chan] : int'(loop_cmd.carr_rate),
                 hold_code[chan] ? hold_code_word[chan] : int'(loop_cmd.code_rate));
        rate_count[chan] <= rate_count[chan] + 1;
      end
      if (lock_cmd_valid) begin
        automatic int chan = int'(lock_cmd.chan);
        automatic longint latency = cycle - offer_cycle[chan];
        if (lock_cmd.op != CmdSlew && lock_cmd.op != CmdTapSet) begin
          $display("ERROR lock command of op %0d on channel %0d", lock_cmd.op, chan);
          errors++;
        end
        if (lock_cmd.gen != chan_gen[chan]) old_gen_cmds[chan]++;
        if (lock_cmd.op == CmdTapSet) begin
          tapset_cmd(chan, lock_cmd);
        end else begin
          if (lock_cmd.apply_tick != TickW'(last_dump_tick[chan] + longint'(ApplyDelay))) bad_apply[chan]++;
          if (latency > LatencyBudget) late_cmds[chan]++;
          if (latency > worst_latency) worst_latency <= latency;
          if (latency > worst_latency_chan[chan]) worst_latency_chan[chan] <= latency;
          last_carr_slew[chan] <= lock_cmd.carr_slew;
          last_code_slew[chan] <= lock_cmd.code_slew;
          last_sec_slew[chan] <= lock_cmd.sec_slew;
          expect_sec[chan] <= trk_sec_offset(chan);
          phase_at_slew[chan] <= trk_phase_err(chan);
          trk_slew(chan, extend_tick(chan, lock_cmd.apply_tick), int'(lock_cmd.gen), int'(lock_cmd.carr_slew),
                   int'(lock_cmd.code_slew), int'(lock_cmd.sec_slew));
          slew_count[chan] <= slew_count[chan] + 1;
        end
      end
      if (reacq_job_valid) reacq_requests <= reacq_requests + 1;
      if (ho_req_valid) begin
        handover_requests <= handover_requests + 1;
        if (32'(ho_req.target) < NumChan) handover_asked[int'(ho_req.target)] <= 1'b1;
      end
      if (events.slip) event_slips <= event_slips + 1;
      if (events.stale_drop) event_stale <= event_stale + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel set-up
  // ---------------------------------------------------------------------------

  // Every parameter word at zero selects the specification's defaults
  task automatic set_params();
    for (int word = 0; word < int'(TrkParamWords); word++) trk_param[word] = '0;
  endtask

  task automatic setup_channel(input int chan, input bit is_e1, input int ti_target, input real cn0,
                               input real doppler, input real doppler_rate, input real init_err,
                               input real code_err, input int phase_deg, input int sec_offset,
                               input real seconds, input real settle_s, input int seed);
    longint now;
    now = start_tick[chan];
    chan_cfg[chan] = '0;
    chan_cfg[chan].band = is_e1 ? BandE1 : BandE5a;
    chan_cfg[chan].off_ve = is_e1 ? -8'sd32 : -8'sd64;
    chan_cfg[chan].off_e = is_e1 ? -8'sd16 : -8'sd32;
    chan_cfg[chan].off_l = is_e1 ? 8'sd16 : 8'sd32;
    chan_cfg[chan].off_vl = is_e1 ? 8'sd32 : 8'sd64;
    chan_cfg[chan].sec_len_pilot = is_e1 ? SecW'(E1SecLen) : SecW'(E5SecLen);
    chan_cfg[chan].ti_target = TiStepW'(ti_target);
    chan_cfg[chan].partner = ChanW'(chan ^ 1);
    chan_cfg[chan].sync_max_errors = is_e1 ? SyncErrorsE1 : SyncErrorsE5a;
    target[chan] = ti_target;

    handover_cmd = '0;
    handover_cmd.op = CmdLoad;
    handover_cmd.chan = ChanW'(chan);
    host_cmd = '0;
    host_cmd.op = CmdStart;
    host_cmd.chan = ChanW'(chan);
    @(negedge clk);
    handover_cmd_taken = !is_e1 && !host_starts;
    host_cmd_taken = is_e1 || host_starts;
    @(negedge clk);
    handover_cmd_taken = 1'b0;
    host_cmd_taken = 1'b0;
    chan_gen[chan] = chan_gen[chan] + 8'd1;

    mp_setup(chan, is_e1);
    send_taps(chan);

    // Correlation loss of the reference thesis at the front-end bandwidth
    // (16 MHz for E1, 20 MHz for E5a)
    trk_init(chan, int'(is_e1), cn0, is_e1 ? 0.5 : 1.0, doppler, doppler_rate, init_err, code_err, phase_deg,
             sec_offset, seed, now, int'(chan_gen[chan]));
    mp_after_init(chan);
    end_tick[chan] = now + longint'(seconds * TickHz);
    settle_tick[chan] = now + longint'(settle_s * TickHz);
    last_dump_tick[chan] = now;
    first_pending[chan] = 1'b1;
    have_ref[chan] = 1'b0;
    worst_dev[chan] = 0.0;
    sum_sq[chan] = 0.0;
    count[chan] = 0;
    lost[chan] = 0;
    off_target[chan] = 0;
    reacq_seen[chan] = 0;
    slip_base[chan] = -1;
    coasts[chan] = 0;
    last_state[chan] = ChIdle;
    ti_reached_tick[chan] = -1;
    sync_tick[chan] = -1;
    jit_sum[chan] = 0.0;
    jit_sq[chan] = 0.0;
    jit_count[chan] = 0;
    epoch_sum[chan] = 0.0;
    epoch_sq[chan] = 0.0;
    epoch_count[chan] = 0;
    win_sum[chan] = 0.0;
    win_len[chan] = 0;
    win_rates[chan] = rate_count[chan];
    have_first_rate[chan] = 1'b0;
    last_carr_slew[chan] = '0;
    last_code_slew[chan] = '0;
    last_sec_slew[chan] = '0;
    expect_sec[chan] = 0;
    phase_at_slew[chan] = 0.0;
    fade_from[chan] = -1;
    fade_to[chan] = -1;
    coast_tick[chan] = -1;
    unlock_tick[chan] = -1;
    relock_tick[chan] = -1;
    coast_state_seen[chan] = 1'b0;
    lost_before_fade[chan] = 0;
    loss_coast_tick[chan] = -1;
    loss_reacq_tick[chan] = -1;
    loss_returns[chan] = 0;
    loss_slip_base[chan] = -1;
    handover_asked[chan] = 1'b0;
    running[chan] = 1'b1;
    chan_active[chan] = 1'b1;
  endtask

  task automatic stop_channel(input int chan);
    running[chan] = 1'b0;
    chan_active[chan] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Dumps
  // ---------------------------------------------------------------------------

  function automatic kg_dump_t make_dump(input int chan);
    kg_dump_t d;
    int words[26];
    trk_epoch_taps(chan, words);
    d = '0;
    d.chan = ChanW'(chan);
    d.gen = chan_gen[chan];
    d.first = first_pending[chan];
    d.band = chan_cfg[chan].band;
    d.tick = TickW'(trk_tick(chan));
    d.sec_chip = words[21][0];
    d.sec_index = SecW'(words[22]);
    d.carr_rate = words[23];
    d.code_rate = words[24];
    d.tap_set = kg_tap_set_e'(words[25][0]);
    for (int tap = 0; tap < NumTaps; tap++) begin
      d.taps[tap].i = DumpW'(words[2*tap]);
      d.taps[tap].q = DumpW'(words[2*tap+1]);
    end
    d.half_prompt.i = DumpW'(words[18]);
    d.half_prompt.q = DumpW'(words[19]);
    dump_seen(d);
    return d;
  endfunction

  // Drives just after the falling edge and takes the handshake from the ready
  // seen there, which holds until the next rising edge
  task automatic offer(input kg_dump_t d);
    @(negedge clk);
    #1;
    dump = d;
    dump_valid = 1'b1;
    while (!dump_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
  endtask

  function automatic bit busy();
    return dump_valid || !dump_ready || coh_txn_valid || !coh_txn_ready || disc_txn_valid || !disc_txn_ready
        || lock_txn_valid || !lock_txn_ready || loop_cmd_valid || lock_cmd_valid || verdict_valid;
  endfunction

  task automatic drain();
    int idle;
    idle = 0;
    while (idle < IdleCycles) begin
      @(posedge clk);
      #1;
      if (busy()) idle = 0;
      else idle++;
    end
  endtask

  task automatic evaluate(input int chan);
    real wrapped;
    real unwrapped;
    real dev;
    longint now;
    kg_chan_state_e state;
    wrapped = trk_phase_err(chan);
    unwrapped = trk_phase_unwrapped(chan);
    now = trk_tick(chan);
    state = flags[chan].state;
    if (state == ChReacq || state == ChIdle) reacq_seen[chan]++;
    if (flags[chan].synced && sync_tick[chan] < 0) sync_tick[chan] = now;
    if (int'(flags[chan].ti_step) == target[chan] && ti_reached_tick[chan] < 0) ti_reached_tick[chan] = now;
    if (fade_from[chan] >= 0 && now > fade_from[chan]) begin
      if (flags[chan].coast_seen && coast_tick[chan] < 0) coast_tick[chan] = now;
      if (state == ChCoast) coast_state_seen[chan] = 1'b1;
      if (loss_slip_base[chan] < 0) loss_slip_base[chan] = int'(flags[chan].slip_count);
      if (state == ChCoast && loss_coast_tick[chan] < 0) loss_coast_tick[chan] = now;
      if (state == ChTrack && loss_coast_tick[chan] >= 0) loss_returns[chan]++;
      if (state == ChReacq && loss_reacq_tick[chan] < 0) loss_reacq_tick[chan] = now;
      if ((!flags[chan].phase_lock || state != ChTrack) && unlock_tick[chan] < 0) unlock_tick[chan] = now;
      if (now > fade_to[chan] && flags[chan].phase_lock && state == ChTrack && relock_tick[chan] < 0)
        relock_tick[chan] = now;
    end
    if (now >= settle_tick[chan]) begin
      if (!have_ref[chan]) begin
        ref_cycles[chan] = real'(longint'(unwrapped));
        have_ref[chan] = 1'b1;
        slip_base[chan] = int'(flags[chan].slip_count);
      end
      if (state == ChCoast && last_state[chan] != ChCoast) coasts[chan]++;
      dev = unwrapped - ref_cycles[chan];
      if (dev < 0.0) dev = -dev;
      if (dev > worst_dev[chan]) worst_dev[chan] = dev;
      sum_sq[chan] += wrapped * wrapped;
      count[chan]++;
      if (state != ChTrack) lost[chan]++;
      if (state != ChTrack && fade_from[chan] >= 0 && now <= fade_from[chan]) lost_before_fade[chan]++;
      if (int'(flags[chan].ti_step) != target[chan]) off_target[chan]++;
      if (state == ChTrack && int'(flags[chan].ti_step) == target[chan]) begin
        epoch_sum[chan] += wrapped;
        epoch_sq[chan] += wrapped * wrapped;
        epoch_count[chan]++;
      end
    end

    // A rate command marks the end of a window, whose mean truth error is
    // the phase its discriminator saw
    win_sum[chan] += wrapped;
    win_len[chan]++;
    if (rate_count[chan] != win_rates[chan]) begin
      real mean;
      mean = win_sum[chan] / real'(win_len[chan]);
      if (now >= settle_tick[chan] && state == ChTrack && int'(flags[chan].ti_step) == target[chan]) begin
        jit_sum[chan] += mean;
        jit_sq[chan] += mean * mean;
        jit_count[chan]++;
        jitter_window(chan, mean);
      end
      if (bias_trace != 0) bias_window(chan, mean, int'(flags[chan].ti_step), state == ChTrack);
      win_sum[chan] = 0.0;
      win_len[chan] = 0;
      win_rates[chan] = rate_count[chan];
    end
    last_state[chan] = state;
    if (trace_ms > 0 && (int'((now - start_tick[chan]) / 24_000) % trace_ms) == 0) begin
      $display("EPOCH chan=%0d t=%0.3f phase=%0.3f unwrapped=%0.3f code=%0.4f freq=%0.3f state=%0d ti=%0d synced=%0d lock=%0d cn0=%0.1f",
               chan, real'(now - start_tick[chan]) / TickHz, wrapped, unwrapped, trk_code_err(chan),
               trk_freq_err(chan), flags[chan].state, flags[chan].ti_step, flags[chan].synced,
               flags[chan].phase_lock, real'(flags[chan].cn0) / 256.0);
    end
  endtask

  // Offers one epoch of every running channel whose next dump is due in this
  // batch, in tick order, waits until the pipeline is idle and then scores
  // each channel. Each channel gives at most one dump per batch, so every
  // command of its previous dump has reached the model before its next epoch
  // is computed.
  task automatic run_batch(output bit done);
    longint least;
    int members[$];
    kg_dump_t batch[$];
    longint batch_start;
    least = -1;
    for (int chan = 0; chan < NumChan; chan++) begin
      if (running[chan] && trk_tick(chan) < end_tick[chan]) begin
        if (least < 0 || trk_tick(chan) < least) least = trk_tick(chan);
      end
    end
    done = (least < 0);
    if (done) return;
    for (int chan = 0; chan < NumChan; chan++) begin
      if (running[chan] && trk_tick(chan) < end_tick[chan] && trk_tick(chan) <= least + BatchSpan) begin
        kg_dump_t d;
        d = make_dump(chan);
        first_pending[chan] = 1'b0;
        last_dump_tick[chan] = trk_tick(chan);
        members.push_back(chan);
        batch.push_back(d);
      end
    end
    batch.sort() with (item.tick - TickW'(least));
    batch_start = cycle;
    foreach (batch[index]) offer_cycle[int'(batch[index].chan)] = batch_start;
    foreach (batch[index]) offer(batch[index]);
    @(negedge clk);
    #1;
    dump_valid = 1'b0;
    drain();
    foreach (members[index]) evaluate(members[index]);
  endtask

  task automatic run_until(input longint stop);
    bit done;
    forever begin
      longint least;
      least = -1;
      for (int chan = 0; chan < NumChan; chan++) begin
        if (running[chan] && trk_tick(chan) < end_tick[chan]) begin
          if (least < 0 || trk_tick(chan) < least) least = trk_tick(chan);
        end
      end
      if (least < 0 || least >= stop) break;
      run_batch(done);
      if (done) break;
    end
  endtask

  task automatic run_all();
    run_until(64'h7fff_ffff_ffff_ffff);
  endtask

  function automatic real cycles_to_deg(input real value);
    return value * 360.0;
  endfunction

  function automatic real slew_cycles(input logic signed [PhaseW-1:0] slew);
    return real'(slew) / 4294967296.0;
  endfunction

  function automatic int slips_after(input int chan);
    return slip_base[chan] < 0 ? 0 : int'(flags[chan].slip_count) - slip_base[chan];
  endfunction

  function automatic bit commands_clean(input int chan);
    return bad_apply[chan] == 0 && trk_late_received(chan) == 0 && late_cmds[chan] == 0;
  endfunction

  task automatic report_commands(input int chan);
    $display("TRK chan=%0d rates=%0d slews=%0d bad_apply=%0d model_late=%0d over_budget=%0d stale_dropped=%0d worst_latency=%0d",
             chan, rate_count[chan], slew_count[chan], bad_apply[chan], trk_late_received(chan), late_cmds[chan],
             trk_stale_dropped(chan), worst_latency_chan[chan]);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  localparam int TiMs[8] = '{1, 4, 10, 20, 40, 60, 80, 100};

  `include "trk_tests_integrity.svh"
  `include "trk_tests_verdict.svh"
  `include "trk_tests_multipath.svh"
  `include "trk_tests_loss.svh"

  // Use case 1 acceptance on E5a-Q: one channel per T_I step
  task automatic test_e5a_ti(input int seed, input real seconds);
    int failures;
    for (int chan = 0; chan < 8; chan++) begin
      setup_channel(chan, 1'b0, chan, 30.0, 2000.0, -0.8, 3.0, 0.2, 0, 0, seconds, 1.0, seed * 101 + chan);
    end
    run_all();
    failures = 0;
    $display("TRK ti_ms target reached t_reach_s sync_s worst_deg rms_deg lost off_target coasts reacq flagged_slips result");
    for (int chan = 0; chan < 8; chan++) begin
      bit hold;
      hold = worst_dev[chan] < 0.25 && lost[chan] == 0 && off_target[chan] == 0 && reacq_seen[chan] == 0
          && commands_clean(chan) && old_gen_cmds[chan] == 0 && rate_count[chan] > 0 && count[chan] > 0;
      $display("TRK %6d %6d %7d %9.3f %6.3f %9.2f %7.2f %4d %10d %6d %5d %13d %s", TiMs[chan], target[chan],
               flags[chan].ti_step,
               ti_reached_tick[chan] < 0 ? -1.0 : real'(ti_reached_tick[chan] - start_tick[chan]) / TickHz,
               sync_tick[chan] < 0 ? -1.0 : real'(sync_tick[chan] - start_tick[chan]) / TickHz,
               cycles_to_deg(worst_dev[chan]), cycles_to_deg($sqrt(sum_sq[chan] / real'(count[chan] > 0 ? count[chan] : 1))),
               lost[chan], off_target[chan], coasts[chan], reacq_seen[chan], slips_after(chan), hold ? "hold" : "LOST");
      if (!hold) failures++;
    end
    for (int chan = 0; chan < 8; chan++) report_commands(chan);
    if (failures != 0) errors++;
  endtask

  // E1 pull-in from 0, 90 and 180 degrees and from wrong secondary indices,
  // and two E5a channels started as after a handover at 0 and 180 degrees
  task automatic test_e1_pullin(input int seed);
    localparam int Cases = 8;
    int phase_deg[Cases] = '{0, 180, 0, 180, 90, 0, 0, 180};
    int sec_off[Cases] = '{0, 0, 17, 17, 6, 24, 0, 0};
    bit is_e1[Cases] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0};
    for (int chan = 0; chan < Cases; chan++) begin
      setup_channel(chan, is_e1[chan], 1, 40.0, 2000.0, -0.8, 3.0, 0.05, phase_deg[chan], sec_off[chan], 2.0, 1.5,
                    seed * 101 + chan);
    end
    run_all();
    $display("TRK chan band phase_deg sec_offset sync_s slews sec_slew expect_sec carr_slew_cyc phase_at_slew expect_half worst_dev_deg rms_deg result");
    for (int chan = 0; chan < Cases; chan++) begin
      bit expect_half;
      bit half_seen;
      int sec_len;
      int sec_moved;
      bit ok;
      real carr;
      expect_half = phase_at_slew[chan] > 0.25 || phase_at_slew[chan] < -0.25;
      carr = slew_cycles(last_carr_slew[chan]);
      if (carr < 0.0) carr = -carr;
      half_seen = carr > 0.49;
      sec_len = is_e1[chan] ? 25 : 100;
      sec_moved = ((int'(last_sec_slew[chan]) % sec_len) + sec_len) % sec_len;
      ok = flags[chan].synced && slew_count[chan] == 1 && sec_moved == expect_sec[chan]
          && (half_seen == expect_half) && (carr < 0.01 || half_seen) && last_code_slew[chan] == 0
          && worst_dev[chan] < 0.25 && $sqrt(sum_sq[chan] / real'(count[chan] > 0 ? count[chan] : 1)) < 0.05
          && count[chan] > 0 && commands_clean(chan) && reacq_seen[chan] == 0;
      $display("TRK %4d %4s %9d %10d %6.3f %5d %8d %10d %13.4f %13.3f %11d %12.2f %11.2f %s", chan,
               is_e1[chan] ? "e1" : "e5a", phase_deg[chan],
               sec_off[chan], sync_tick[chan] < 0 ? -1.0 : real'(sync_tick[chan] - start_tick[chan]) / TickHz,
               slew_count[chan], sec_moved, expect_sec[chan],
               slew_cycles(last_carr_slew[chan]), phase_at_slew[chan], expect_half,
               cycles_to_deg(worst_dev[chan]), cycles_to_deg($sqrt(sum_sq[chan] / real'(count[chan] > 0 ? count[chan] : 1))),
               ok ? "pass" : "FAIL");
      if (!ok) errors++;
    end
    for (int chan = 0; chan < Cases; chan++) report_commands(chan);
  endtask


  // Use case 2: a 200 ms fade 25 dB deep in steady track, each case twice on
  // its own noise. Channels start at 40 dB-Hz and the 30 dB-Hz cases drop to
  // their level at 1 s, so the test does not depend on pull-in at 30 dB-Hz
  // (trk_e5a_ti covers that). The tick stamp wraps through 2^32 at 1 s.
  task automatic test_fade(input int seed);
    localparam int Cases = 8;
    localparam real FadeAt = 3.0;
    localparam real FadeLength = 0.2;
    bit is_e1[Cases] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
    real cn0[Cases] = '{30.0, 30.0, 40.0, 40.0, 30.0, 30.0, 40.0, 40.0};
    int ti[Cases] = '{3, 3, 5, 1, 3, 3, 5, 1};
    longint base;
    base = longint'(64'h1_0000_0000) - longint'(TickHz);
    $display("TRK chan band cn0 ti_step fade_s coast_seen_s unlock_s relock_s relock_after_s coast_state coasts reacq lost_before end_dev_cyc worst_dev_cyc flagged_slips result");
    for (int chan = 0; chan < Cases; chan++) begin
      start_tick[chan] = base;
      setup_channel(chan, is_e1[chan], ti[chan], 40.0, 2000.0, -0.8, 3.0, 0.05, 0, 0, 5.0, 2.0,
                    seed * 101 + chan);
      trk_level(chan, 1.0, cn0[chan] - 40.0);
      trk_level(chan, FadeAt, cn0[chan] - 40.0 - 25.0);
      trk_level(chan, FadeAt + FadeLength, cn0[chan] - 40.0);
      fade_from[chan] = base + longint'(FadeAt * TickHz);
      fade_to[chan] = base + longint'((FadeAt + FadeLength) * TickHz);
    end
    run_all();
    for (int chan = 0; chan < Cases; chan++) begin
      bit ok;
      real end_dev;
      real after;
      end_dev = trk_phase_unwrapped(chan) - ref_cycles[chan];
      after = relock_tick[chan] < 0 ? -1.0 : real'(relock_tick[chan] - fade_to[chan]) / TickHz;
      ok = have_ref[chan] && relock_tick[chan] >= 0 && after <= 1.0 && reacq_seen[chan] == 0
          && end_dev < 0.5 && end_dev > -0.5 && commands_clean(chan) && reacq_requests == 0
          && handover_requests == 0;
      $display("TRK %4d %4s %4.0f %7d %6.2f %12.3f %8.3f %8.3f %14.3f %11d %6d %5d %11d %11.3f %13.3f %13d %s", chan,
               is_e1[chan] ? "e1" : "e5a", cn0[chan], ti[chan], FadeAt,
               coast_tick[chan] < 0 ? -1.0 : real'(coast_tick[chan] - start_tick[chan]) / TickHz,
               unlock_tick[chan] < 0 ? -1.0 : real'(unlock_tick[chan] - start_tick[chan]) / TickHz,
               relock_tick[chan] < 0 ? -1.0 : real'(relock_tick[chan] - start_tick[chan]) / TickHz, after,
               coast_state_seen[chan], coasts[chan], reacq_seen[chan], lost_before_fade[chan], end_dev, worst_dev[chan],
               slips_after(chan),
               ok ? "pass" : "FAIL");
      if (!ok) errors++;
    end
    for (int chan = 0; chan < Cases; chan++) report_commands(chan);
  endtask

  // A signal lost for good in steady track: the channel must coast once,
  // never return to track, report no slip and reacquire when its coast time
  // reaches its coast limit. Channels start at 48 dB-Hz, drop to their level
  // at 1 s, and their signal goes at 3 s.
  task automatic test_coast_loss(input int seed);
    localparam int Cases = 8;
    localparam real LossAt = 3.0;
    bit is_e1[Cases] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
    real cn0[Cases] = '{48.0, 48.0, 40.0, 40.0, 40.0, 35.0, 40.0, 30.0};
    int ti[Cases] = '{0, 0, 0, 1, 3, 3, 5, 0};
    int limit_ms[Cases] = '{20, 20, 100, 100, 20, 200, 120, 500};
    longint base;
    base = longint'(64'h1_0000_0000) - longint'(TickHz);
    $display("TRK chan band cn0 ti_ms limit_ms coast_after_s reacq_after_coast_s returns slips result");
    for (int chan = 0; chan < Cases; chan++) begin
      start_tick[chan] = base;
      setup_channel(chan, is_e1[chan], ti[chan], 48.0, 2000.0, -0.8, 3.0, 0.05, 0, 0, 5.0, 2.0,
                    seed * 211 + chan);
      chan_cfg[chan].coast_limit = 8'(limit_ms[chan] / 10);
      trk_level(chan, 1.0, cn0[chan] - 48.0);
      trk_level(chan, LossAt, -300.0);
      fade_from[chan] = base + longint'(LossAt * TickHz);
      fade_to[chan] = base + longint'(5.0 * TickHz);
    end
    run_all();
    for (int chan = 0; chan < Cases; chan++) begin
      bit ok;
      real window_s;
      real coast_after;
      real reacq_after;
      int slips;
      window_s = (is_e1[chan] && ti[chan] == 0) ? 4e-3 : real'(TiMs[ti[chan]]) * 1e-3;
      coast_after = loss_coast_tick[chan] < 0 ? -1.0 : real'(loss_coast_tick[chan] - fade_from[chan]) / TickHz;
      reacq_after = (loss_coast_tick[chan] < 0 || loss_reacq_tick[chan] < 0) ? -1.0
          : real'(loss_reacq_tick[chan] - loss_coast_tick[chan]) / TickHz;
      slips = loss_slip_base[chan] < 0 ? -1 : int'(flags[chan].slip_count) - loss_slip_base[chan];
      ok = loss_coast_tick[chan] >= 0 && coasts[chan] == 1 && loss_returns[chan] == 0 && slips == 0
          && loss_reacq_tick[chan] >= 0 && reacq_after > real'(limit_ms[chan]) * 1e-3 - window_s - 1e-4
          && reacq_after < real'(limit_ms[chan]) * 1e-3 + window_s + 1e-4;
      $display("TRK %4d %4s %4.0f %5d %8d %13.3f %19.3f %7d %5d %s", chan, is_e1[chan] ? "e1" : "e5a",
               cn0[chan], int'(window_s * 1e3), limit_ms[chan], coast_after, reacq_after, loss_returns[chan], slips,
               ok ? "pass" : "FAIL");
      if (!ok) errors++;
    end
  endtask

  // PLL jitter against the coherent-discriminator expression of the
  // reference thesis (section 3.6.2), in track at 20 ms on E5a and at 80 ms
  // on E1. Channels pull in at 40 dB-Hz and drop to their level at 2 s. The
  // 80 ms points run four times longer to get as many windows.
  task automatic test_jitter(input int seed, input real seconds);
    localparam int Cases = 8;
    real cn0[Cases] = '{25.0, 30.0, 35.0, 40.0, 25.0, 30.0, 35.0, 40.0};
    bit is_e1[Cases] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1};
    int ti[Cases] = '{3, 3, 3, 3, 6, 6, 6, 6};
    real bandwidth[Cases] = '{10.0, 10.0, 10.0, 10.0, 6.0, 6.0, 6.0, 6.0};
    real ti_s[Cases] = '{0.02, 0.02, 0.02, 0.02, 0.08, 0.08, 0.08, 0.08};
    real loss_db[Cases] = '{1.0, 1.0, 1.0, 1.0, 0.5, 0.5, 0.5, 0.5};
    int misses;
    for (int chan = 0; chan < Cases; chan++) begin
      setup_channel(chan, is_e1[chan], ti[chan], 40.0, 2000.0, 0.0, 3.0, 0.05, 0, 0,
                    is_e1[chan] ? 4.0 * seconds : seconds, 3.0, seed * 101 + chan);
      trk_level(chan, 2.0, cn0[chan] - 40.0);
    end
    run_all();
    misses = 0;
    $display("TRK band cn0 ti_ms bn_hz windows measured_deg expected_deg ratio epoch_jitter_deg slips result");
    for (int chan = 0; chan < Cases; chan++) begin
      real mean;
      real measured;
      real expected;
      real ratio;
      real cn0_linear;
      real epoch_jitter;
      bit ok;
      mean = jit_count[chan] > 0 ? jit_sum[chan] / real'(jit_count[chan]) : 0.0;
      measured = jit_count[chan] > 1 ? $sqrt(jit_sq[chan] / real'(jit_count[chan]) - mean * mean) * 360.0 : -1.0;
      mean = epoch_count[chan] > 0 ? epoch_sum[chan] / real'(epoch_count[chan]) : 0.0;
      epoch_jitter = epoch_count[chan] > 1 ? $sqrt(epoch_sq[chan] / real'(epoch_count[chan]) - mean * mean) * 360.0 : -1.0;
      cn0_linear = 10.0 ** ((cn0[chan] - loss_db[chan]) / 10.0);
      expected = $sqrt(bandwidth[chan] * (1.0 - 0.5 * bandwidth[chan] * ti_s[chan]) / cn0_linear) * 180.0 / 3.14159265358979;
      ratio = measured / expected;
      ok = jit_count[chan] > 0 && ratio >= 0.85 && ratio <= 1.15 && reacq_seen[chan] == 0 && worst_dev[chan] < 0.25;
      $display("TRK %4s %4.0f %5d %5.1f %7d %12.2f %12.2f %5.2f %16.2f %5d %s", is_e1[chan] ? "e1" : "e5a",
               cn0[chan], int'(ti_s[chan] * 1000.0),
               bandwidth[chan], jit_count[chan], measured, expected, ratio, epoch_jitter, slips_after(chan),
               ok ? "pass" : "MISS");
      if (!ok) misses++;
    end
    for (int chan = 0; chan < Cases; chan++) report_commands(chan);
    if (misses != 0) errors++;
  endtask

  // Stop and restart in mid-window at another Doppler. The last dump of the
  // old run is still delivered after the restart, as the collector would.
  task automatic test_restart(input int seed);
    localparam int Cases = 4;
    bit is_e1[Cases] = '{1'b0, 1'b1, 1'b0, 1'b0};
    real stop_s[Cases] = '{1.507, 1.510, 0.050, 1.203};
    int restarts[Cases] = '{1, 1, 1, 4};
    logic [GenW-1:0] old_gen[Cases];
    real first_hz[Cases];
    bit restarted[Cases];
    for (int chan = 0; chan < Cases; chan++) begin
      setup_channel(chan, is_e1[chan], 3, 40.0, 3000.0, -0.8, 3.0, 0.05, 0, 0, 10.0, 1.0, seed * 101 + chan);
      restarted[chan] = 1'b0;
    end
    for (int step = 0; step < Cases; step++) begin
      int chan;
      kg_dump_t leftover;
      // next channel to stop, in order of its stop time
      chan = -1;
      for (int other = 0; other < Cases; other++) begin
        if (!restarted[other] && (chan < 0 || stop_s[other] < stop_s[chan])) chan = other;
      end
      run_until(start_tick[chan] + longint'(stop_s[chan] * TickHz));
      leftover = make_dump(chan);
      last_dump_tick[chan] = trk_tick(chan);
      stop_channel(chan);
      old_gen[chan] = chan_gen[chan];
      for (int again = 0; again < restarts[chan]; again++) begin
        repeat (20) @(posedge clk);
        start_tick[chan] = trk_tick(chan) + 240_000;
        setup_channel(chan, is_e1[chan], 3, 40.0, -2000.0, -0.8, 3.0, 0.05, 0, 0, 3.0, 1.0, seed * 211 + chan);
        if (again + 1 < restarts[chan]) stop_channel(chan);
      end
      restarted[chan] = 1'b1;
      // old-generation dump delivered late
      offer_cycle[chan] = cycle;
      offer(leftover);
      @(negedge clk);
      #1;
      dump_valid = 1'b0;
      drain();
    end
    run_all();
    $display("TRK chan band stop_s restarts old_gen new_gen old_gen_cmds_after first_rate_hz loaded_hz worst_dev_cyc lost reacq result");
    for (int chan = 0; chan < Cases; chan++) begin
      bit ok;
      real loaded;
      loaded = -2000.0 + 3.0;
      first_hz[chan] = have_first_rate[chan] ? real'(first_rate[chan]) * TickHz / 4294967296.0 : 1e9;
      ok = old_gen_cmds[chan] == 0 && have_first_rate[chan] && first_hz[chan] - loaded < 20.0
          && first_hz[chan] - loaded > -20.0 && worst_dev[chan] < 0.25 && lost[chan] == 0 && reacq_seen[chan] == 0
          && commands_clean(chan);
      $display("TRK %4d %4s %6.3f %8d %7d %7d %18d %13.2f %9.2f %13.3f %4d %5d %s", chan, is_e1[chan] ? "e1" : "e5a",
               stop_s[chan], restarts[chan], old_gen[chan], chan_gen[chan], old_gen_cmds[chan], first_hz[chan], loaded,
               worst_dev[chan], lost[chan], reacq_seen[chan], ok ? "pass" : "FAIL");
      if (!ok) errors++;
    end
    for (int chan = 0; chan < Cases; chan++) report_commands(chan);
  endtask

  // Load into a running channel. Every channel starts rough, its NCO at
  // 0 Hz with the code far off, so it tracks noise (on seed 1 every channel
  // has reached secondary sync on it by the load). After 1 s
  // channels 0 and 1 are loaded without a stop, and channels 2 and 3 are
  // stopped first, all at -2,210 Hz with the code 0.05 chip off. The last
  // dump of the old run is delivered after the load.
  task automatic test_load(input int seed);
    localparam int Cases = 4;
    localparam real LoadS = 1.0;
    localparam real RunS = 2.5;
    localparam real SettleS = 1.5;
    bit is_e1[Cases] = '{1'b0, 1'b1, 1'b0, 1'b1};
    bit stop_first[Cases] = '{1'b0, 1'b0, 1'b1, 1'b1};
    real worst_code[Cases];
    real last_code[Cases];
    longint load_tick[Cases];
    for (int chan = 0; chan < Cases; chan++) begin
      setup_channel(chan, is_e1[chan], 1, 45.0, -1650.0, 0.0, 1650.0, is_e1[chan] ? 1500.3 : 4000.3, 0, 0,
                    LoadS + 0.2, 0.0, seed * 101 + chan);
      worst_code[chan] = 0.0;
      last_code[chan] = 0.0;
    end
    run_until(start_tick[0] + longint'(LoadS * TickHz));
    for (int chan = 0; chan < Cases; chan++) begin
      kg_dump_t leftover;
      leftover = make_dump(chan);
      last_dump_tick[chan] = trk_tick(chan);
      $display("TRK chan=%0d state=%0d ti=%0d before the load", chan, flags[chan].state, flags[chan].ti_step);
      if (stop_first[chan]) begin
        stop_channel(chan);
        repeat (20) @(posedge clk);
      end
      start_tick[chan] = trk_tick(chan) + 240_000;
      load_tick[chan] = start_tick[chan];
      setup_channel(chan, is_e1[chan], 1, 45.0, -2210.0, 0.0, 3.0, 0.05, 0, 0, RunS, SettleS,
                    seed * 211 + chan);
      offer_cycle[chan] = cycle;
      offer(leftover);
      @(negedge clk);
      #1;
      dump_valid = 1'b0;
      drain();
    end
    for (int step = 1; step <= int'(RunS * 100.0); step++) begin
      run_until(load_tick[0] + longint'(real'(step) * 0.01 * TickHz));
      for (int chan = 0; chan < Cases; chan++) begin
        real code;
        code = trk_code_err(chan);
        if (code < 0.0) code = -code;
        if (real'(step) * 0.01 >= SettleS && code > worst_code[chan]) worst_code[chan] = code;
        last_code[chan] = trk_code_err(chan);
      end
    end
    run_all();
    $display("TRK chan band stop_first worst_code_chip last_code_chip old_gen_cmds_after lost reacq result");
    for (int chan = 0; chan < Cases; chan++) begin
      bit ok;
      ok = worst_code[chan] < 0.05 && old_gen_cmds[chan] == 0 && lost[chan] == 0 && reacq_seen[chan] == 0
          && commands_clean(chan);
      $display("TRK %4d %4s %10d %15.4f %14.4f %18d %4d %5d %s", chan, is_e1[chan] ? "e1" : "e5a",
               stop_first[chan], worst_code[chan], last_code[chan], old_gen_cmds[chan], lost[chan],
               reacq_seen[chan], ok ? "pass" : "FAIL");
      if (!ok) errors++;
    end
    for (int chan = 0; chan < Cases; chan++) report_commands(chan);
  endtask

  // Every channel ends a window in the same tick: each command must be
  // produced within the 2,048 ticks (8,192 cycles) to its apply tick
  task automatic test_latency(input int seed, input real seconds);
    int over;
    for (int chan = 0; chan < NumChan; chan++) begin
      bit is_e1;
      is_e1 = (chan % 2) == 1;
      setup_channel(chan, is_e1, 0, 45.0, 1500.0, 0.0, 3.0, 0.05, 0, is_e1 ? chan % 25 : chan % 100, seconds,
                    0.2, seed * 101 + chan);
    end
    run_all();
    over = 0;
    for (int chan = 0; chan < NumChan; chan++) begin
      if (!commands_clean(chan) || rate_count[chan] == 0) over++;
      if (old_gen_cmds[chan] != 0) over++;
    end
    $display("TRK channels=%0d worst_dump_to_command_cycles=%0d budget_cycles=%0d channels_failing=%0d",
             NumChan, worst_latency, LatencyBudget, over);
    for (int chan = 0; chan < NumChan; chan++) report_commands(chan);
    if (over != 0 || worst_latency > LatencyBudget) errors++;
  endtask

  `include "trk_tests_loop.svh"

  initial begin
    string test;
    int seed;
    real seconds;
    string scenario;
    int runs;

    if (!$value$plusargs("test=%s", test)) test = "e5a_ti";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("seconds=%f", seconds)) seconds = 5.0;
    if (!$value$plusargs("trace_ms=%d", trace_ms)) trace_ms = 0;
    if (!$value$plusargs("fade_trace=%d", fade_trace)) fade_trace = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    if (!$value$plusargs("runs=%d", runs)) runs = 1;

    for (int chan = 0; chan < NumChan; chan++) begin
      chan_cfg[chan] = '0;
      chan_gen[chan] = '0;
      running[chan] = 1'b0;
      start_tick[chan] = 0;
      rate_count[chan] = 0;
      slew_count[chan] = 0;
      bad_apply[chan] = 0;
      old_gen_cmds[chan] = 0;
      late_cmds[chan] = 0;
      worst_latency_chan[chan] = 0;
      offer_cycle[chan] = 0;
      last_dump_tick[chan] = 0;
      hold_rate[chan] = 1'b0;
      hold_word[chan] = 0;
      hold_code[chan] = 1'b0;
      hold_code_word[chan] = 0;
      handover_asked[chan] = 1'b0;
    end
    handover_cmd = '0;
    handover_cmd_taken = 1'b0;
    host_cmd = '0;
    host_cmd_taken = 1'b0;
    worst_latency = 0;
    reacq_requests = 0;
    handover_requests = 0;
    event_slips = 0;
    event_stale = 0;
    chan_active = '0;
    offset_commit = '0;
    dump_valid = 1'b0;
    dump = '0;
    tbl_req = '0;
    set_params();
    begin
      int fll_snr;
      if ($value$plusargs("fll_snr=%d", fll_snr)) trk_param[7][31:16] = 16'(fll_snr);
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    case (test)
      "e5a_ti": test_e5a_ti(seed, seconds);
      "e1_pullin": test_e1_pullin(seed);
      "fade": test_fade(seed);
      "coast_loss": test_coast_loss(seed);
      "jitter": test_jitter(seed, seconds);
      "restart": test_restart(seed);
      "load": test_load(seed);
      "latency": test_latency(seed, seconds);
      "boc_shape": test_boc_shape(seed);
      "side_peak": test_side_peak(seed);
      "slip": test_slip(seed, seconds);
      "slip_rate": test_slip_rate(seed, seconds);
      "slip_detect": test_slip_detect(seed, runs);
      "fade_seeds": test_fade_seeds(seed);
      "loss": test_loss(seed, runs);
      "sync_gap": test_sync_gap(seed);
      "verdict": test_verdict(seed, seconds);
      "verdict_first": test_verdict_first(seed, seconds);
      "verdict_settled": test_verdict_settled(seed, seconds);
      "scint": test_scint(seed, seconds, scenario);
      "acq_start": test_acq_start(seed, runs);
      "e5a_handover": test_e5a_handover(seed, runs);
      "e5a_host_start": test_e5a_host_start(seed, seconds);
      "sync_limit": test_sync_limit(seed);
      "e1_ti": test_e1_ti(seed, seconds, runs);
      "jitter_sweep": test_jitter_sweep(seed);
      "bias": test_bias(seed, seconds);
      "mp_envelope": test_mp_envelope(seed);
      "mp_jitter": test_mp_jitter(seed, seconds);
      "mp_switch": test_mp_switch(seed);
      "mp_integrity": test_mp_integrity(seed);
      "mp_avail": test_mp_avail(seed, seconds);
      default: begin
        $display("ERROR unknown test %s", test);
        errors++;
      end
    endcase

    $display("TRK test=%s seed=%0d reacq_requests=%0d handover_requests=%0d slip_events=%0d stale_events=%0d worst_latency_cycles=%0d cycles=%0d",
             test, seed, reacq_requests, handover_requests, event_slips, event_stale, worst_latency, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (400_000_000) @(posedge clk);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
