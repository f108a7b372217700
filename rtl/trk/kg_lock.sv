// Lock detection and the channel state machine. Every discriminator window is
// judged here before it reaches kg_loop: kg_lock updates the channel's power
// averages, C/N0 and PLI, flags slips and side peaks, runs the state machine
// (pull-in, secondary sync, track, coast, reacquisition), steps T_I, and then
// passes the window on with a loop mode and a verdict. Slews for secondary
// sync and side peaks, aided acquisition jobs and E5a handover requests also
// leave from here, and so do the tap-set commands that move a channel into
// and out of the multipath set. One window is processed at a time and
// reaches kg_loop 23 cycles after acceptance, or 40 when its T_I step changed.
module kg_lock
  import kg_pkg::*;
  import kg_lock_table_pkg::*;
  import kg_lock_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped,
    localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine
) (
    input logic clk,
    input logic rst_n,

    input kg_lock_cfg_t lock_cfg[NumChan],
    input kg_word_t param[TrkParamWords],
    input logic [NumChan-1:0] chan_active,
    input logic [GenW-1:0] chan_gen[NumChan],
    input logic [NumChan-1:0] taps_commit,

    input  kg_disc_txn_t disc_txn,
    input  logic         disc_txn_valid,
    output logic         disc_txn_ready,

    output kg_lock_txn_t txn,
    output logic         txn_valid,
    input  logic         txn_ready,

    output kg_nco_cmd_t cmd,
    output logic        cmd_valid,
    input  logic        cmd_ready,

    output kg_coh_ctrl_t   coh_ctrl[NumChan],
    output kg_lock_flags_t flags   [NumChan],

    output kg_verdict_t verdict,
    output logic        verdict_valid,

    output kg_acq_job_t reacq_job,
    output logic        reacq_job_valid,
    input  logic        reacq_job_ready,

    output kg_handover_req_t ho_req,
    output logic             ho_req_valid,
    input  logic             ho_req_ready,

    input kg_nco_cmd_t handover_cmd,
    input logic        handover_cmd_taken,
    input kg_nco_cmd_t host_cmd,
    input logic        host_cmd_taken,

    output kg_trk_events_t events
);

  localparam int unsigned StateAddrW = $clog2(Cfg.trk_ram_depth);
  localparam logic signed [PhaseW-1:0] HalfCycle = 32'sh8000_0000;
  localparam logic signed [PhaseW-1:0] HalfChipEarly = 32'sh7FFF_FFFF;
  localparam logic signed [PhaseW-1:0] HalfChipLate = 32'sh8000_0000;

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------

  // The host's parameter words arrive late in the cycle, so the decoded
  // fields are registered. A write takes effect one cycle later.
  kg_lock_param_t prm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prm_q <= '0;
    end else begin
      prm_q <= kg_lock_decode(
          param[0][15:0],
          param[1][22:0],
          param[1][31:24],
          param[2],
          param[3][27:0],
          param[4],
          param[5],
          param[7]
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Per-channel flags and control
  // ---------------------------------------------------------------------------

  kg_chan_state_e state_q[NumChan];
  logic [NumChan-1:0] synced_q;
  logic [NumChan-1:0] issued_q;
  logic [TiStepW-1:0] ti_q[NumChan];

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  typedef enum logic [4:0] {
    StIdle,
    StPre,
    StRead1,
    StRead2,
    StRead3,
    StStart,
    StWait,
    StCond,
    StEarly,
    StTurn,
    StDecide,
    StWrite0,
    StWrite1,
    StWrite2,
    StWrite3,
    StWrite4,
    StOut
  } stage_e;

  stage_e stage_q;
  logic   accept;

  // Low in reset and in the first cycle after it, when no port may accept
  logic   live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  logic stale;
  logic est_valid;
  logic rescale;
  logic out_done;

  kg_disc_txn_t t_q;

  assign disc_txn_ready = (stage_q == StIdle) && live_q;
  assign accept = disc_txn_valid && disc_txn_ready;
  assign stale = !chan_active[disc_txn.chan] || (disc_txn.gen != chan_gen[disc_txn.chan]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= StIdle;
    end else begin
      unique case (stage_q)
        StIdle: if (accept && !stale) stage_q <= StPre;
        StPre: stage_q <= StRead1;
        StRead1: stage_q <= StRead2;
        StRead2: stage_q <= StRead3;
        StRead3: stage_q <= StStart;
        StStart: stage_q <= StWait;
        StWait: if (est_valid) stage_q <= StCond;
        StCond: stage_q <= StEarly;
        StEarly: stage_q <= StTurn;
        StTurn: stage_q <= StDecide;
        StDecide: stage_q <= StWrite0;
        StWrite0: stage_q <= StWrite1;
        StWrite1: stage_q <= StWrite2;
        StWrite2: stage_q <= StWrite3;
        StWrite3: stage_q <= StWrite4;
        StWrite4: stage_q <= StOut;
        StOut: if (out_done) stage_q <= StIdle;
        default: stage_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_q <= '0;
    end else if (accept) begin
      t_q <= disc_txn;
    end
  end

  // The window's channel, one-hot. Every per-channel lookup selects with it,
  // because the binary channel number as the select of all those multiplexers
  // was one flop driving several hundred gates.
  logic [NumChan-1:0] chan_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_sel_q <= '0;
    end else if (accept) begin
      chan_sel_q <= NumChan'(1) << disc_txn.chan;
    end
  end

  // Per-channel state and configuration of the window's channel
  logic [15:0] chan_cn0;
  kg_chan_state_e chan_state;
  logic chan_synced;
  logic [TiStepW-1:0] chan_ti;
  logic chan_issued;
  logic chan_live;
  kg_lock_cfg_t chan_cfg_now;

  always_comb begin
    logic [2:0] state_bits;
    logic active_bit;
    logic [GenW-1:0] gen_bits;
    chan_cn0 = '0;
    state_bits = '0;
    chan_synced = 1'b0;
    chan_ti = '0;
    chan_issued = 1'b0;
    active_bit = 1'b0;
    gen_bits = '0;
    chan_cfg_now = '0;
    for (int index = 0; index < NumChan; index++) begin
      if (chan_sel_q[index]) begin
        chan_cn0 = chan_cn0 | flags[index].cn0;
        state_bits = state_bits | state_q[index];
        chan_synced = chan_synced | synced_q[index];
        chan_ti = chan_ti | ti_q[index];
        chan_issued = chan_issued | issued_q[index];
        active_bit = active_bit | chan_active[index];
        gen_bits = gen_bits | chan_gen[index];
        chan_cfg_now = chan_cfg_now | lock_cfg[index];
      end
    end
    chan_state = kg_chan_state_e'(state_bits);
    chan_live  = active_bit && (gen_bits == t_q.gen);
  end

  // ---------------------------------------------------------------------------
  // State RAM: word 0 prompt power average, word 1 noise power average,
  // words 2 and 3 counters, word 4 slip test, word 5 code and phase
  // averages, word 6 the E5a FLL blocks, word 7 tap magnitudes (see the
  // field layouts). The macro's output register makes a read two cycles
  // long, so each word is read one stage before the stage that takes it.
  // ---------------------------------------------------------------------------

  logic ram_en;
  logic ram_we;
  logic [2:0] ram_word;
  logic [ChanW-1:0] ram_chan;
  logic [StateAddrW-1:0] ram_addr;
  logic [63:0] ram_wdata;
  logic [63:0] ram_rdata;

  kg_lock_misc_a_t misc_a_q;
  kg_lock_misc_b_t misc_b_q;
  kg_lock_misc_a_t misc_a_new_q;
  kg_lock_misc_b_t misc_b_new_q;
  kg_lock_misc_c_t misc_c_q;
  kg_lock_misc_c_t misc_c_new_q;
  kg_lock_misc_d_t settle_new;
  logic wait_first_q;
  logic wait_second_q;
  logic wait_third_q;
  logic wait_fourth_q;
  kg_lock_mag_t mag_word_new;
  kg_lock_misc_e_t fll_word_new;
  logic settle_load;
  logic [63:0] p_avg_q;
  logic [63:0] n_avg_new;
  logic [63:0] p_avg_new;
  logic prompt_restart;
  logic prompt_restart_q;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_word = 3'd2;
    ram_chan = t_q.chan;
    ram_wdata = p_avg_new;
    unique case (stage_q)
      // A stale window reads word 2 as well, which is harmless and keeps the
      // generation compare off the macro's enable
      StIdle: begin
        ram_en   = accept;
        ram_chan = disc_txn.chan;
      end
      StPre: begin
        ram_en   = 1'b1;
        ram_word = 3'd3;
      end
      StRead1: begin
        ram_en   = 1'b1;
        ram_word = 3'd0;
      end
      StRead2: begin
        ram_en   = 1'b1;
        ram_word = 3'd1;
      end
      StRead3: begin
        ram_en   = 1'b1;
        ram_word = 3'd4;
      end
      StWrite0: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_word = 3'd0;
        ram_wdata = prompt_restart_q ? n_avg_new : p_avg_new;
      end
      StWrite1: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_word = 3'd1;
        ram_wdata = n_avg_new;
      end
      StWrite2: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_wdata = misc_a_new_q;
      end
      StWrite3: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_word = 3'd3;
        ram_wdata = misc_b_new_q;
      end
      StStart: begin
        ram_en   = 1'b1;
        ram_word = 3'd5;
      end
      StWrite4: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_word = 3'd4;
        ram_wdata = misc_c_new_q;
      end
      StWait: begin
        ram_en   = wait_first_q || wait_second_q;
        ram_word = wait_first_q ? 3'd6 : 3'd7;
      end
      StCond: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_word = 3'd7;
        ram_wdata = mag_word_new;
      end
      StDecide: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_word = 3'd6;
        ram_wdata = fll_word_new;
      end
      StEarly: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_word = 3'd5;
        ram_wdata = settle_new;
      end
      default: ;
    endcase
    ram_addr = StateAddrW'({ram_chan, ram_word});
  end

  kg_ram_sp #(
      .Depth (Cfg.trk_ram_depth),
      .Width (64),
      .OutReg(1'b1)
  ) u_state_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Fresh state on a first window, or on any window of an idle channel
  logic fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misc_a_q <= '0;
      misc_b_q <= '0;
      p_avg_q  <= '0;
      fresh_q  <= 1'b0;
    end else begin
      if (accept) fresh_q <= disc_txn.first || (state_q[disc_txn.chan] == ChIdle);
      if (stage_q == StRead1) misc_a_q <= fresh_q ? '0 : ram_rdata;
      if (stage_q == StRead2) misc_b_q <= fresh_q ? '0 : ram_rdata;
      if (stage_q == StRead3) p_avg_q <= ram_rdata;
    end
  end

  // Words 4 to 7 are read from StRead3 to the second cycle of StWait, so
  // each is taken from the output register two cycles after its read. Word
  // 7 is written back in StCond, word 5 in StEarly and word 6 in StDecide,
  // when the RAM is free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_first_q  <= 1'b0;
      wait_second_q <= 1'b0;
      wait_third_q  <= 1'b0;
      wait_fourth_q <= 1'b0;
    end else begin
      wait_first_q  <= stage_q == StStart;
      wait_second_q <= wait_first_q;
      wait_third_q  <= wait_second_q;
      wait_fourth_q <= wait_third_q;
    end
  end

  assign settle_load = (stage_q == StWait) && wait_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misc_c_q <= '0;
    end else if (stage_q == StWait && wait_first_q) begin
      misc_c_q <= fresh_q ? '0 : ram_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Power averages and C/N0
  // ---------------------------------------------------------------------------

  logic [8:0] window_ms;
  logic [2:0] avg_shift;
  logic [2:0] noise_shift;
  logic restart_avg;
  logic [15:0] cn0_new;

  assign window_ms   = (t_q.band == BandE1) ? {t_q.epochs, 2'b00} : {2'b00, t_q.epochs};

  assign restart_avg = fresh_q || (misc_a_q.last_ti != t_q.ti_step);

  // On a T_I change the prompt average restarts and the noise average is
  // scaled by the ratio of the window lengths
  logic [LockRatioW:0] ratio_entry;

  assign ratio_entry = kg_lock_noise_ratio(t_q.band, misc_a_q.last_ti, t_q.ti_step);
  assign rescale = !fresh_q && (misc_a_q.last_ti != t_q.ti_step) && ratio_entry[LockRatioW];

  // Averaging controls, registered in the last read cycle. The shifts come
  // from the fade table entry that kg_lock_cond registers in the same cycle.
  logic est_fresh_q;
  logic est_rescale_q;
  logic [LockRatioW-1:0] est_ratio_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_fresh_q   <= 1'b0;
      est_rescale_q <= 1'b0;
      est_ratio_q   <= '0;
    end else if (stage_q == StRead3) begin
      est_fresh_q   <= restart_avg;
      est_rescale_q <= rescale;
      est_ratio_q   <= ratio_entry[LockRatioW-1:0];
    end
  end

  kg_lock_est u_est (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_q == StStart),
      .power_p  (t_q.power_p),
      .power_n  (t_q.power_n),
      .p_avg    (p_avg_q),
      .n_avg    (ram_rdata),
      .fresh    (est_fresh_q),
      .rescale  (est_rescale_q),
      .ratio    (est_ratio_q),
      .shift    (avg_shift),
      .shift_n  (noise_shift),
      .band     (t_q.band),
      .ti_step  (t_q.ti_step),
      .out_valid(est_valid),
      .p_avg_new(p_avg_new),
      .n_avg_new(n_avg_new),
      .cn0      (cn0_new)
  );

  // ---------------------------------------------------------------------------
  // Window conditions
  // ---------------------------------------------------------------------------

  logic signed [15:0] pli_new_q;
  logic signed [15:0] pli_sin_new_q;
  logic [15:0] cn0_now_q;
  logic cn0_ok_q;
  logic cn0_back_q;
  logic pli_ok_q;
  logic steady_q;
  logic side_early_q;
  logic side_late_q;
  logic stress_q;
  logic fll_quiet_q;
  logic faded_q;
  logic [LockLevelW-1:0] level_target_q;
  logic [LockLevelW-1:0] level_start_q;
  logic [3:0] fade_run_q;
  logic [3:0] exit_run_q;
  logic [7:0] exit_dwell_q;
  logic exit_restart_q;
  logic step_cn0_ok_q;
  logic step_fast_ok_q;
  logic jump_q;
  logic doubt_q;
  logic signed [LockPhasorW-1:0] phasor_re_q;
  logic signed [LockPhasorW-1:0] phasor_im_q;
  logic signed [LockShortW-1:0] short_re_q;
  logic signed [LockShortW-1:0] short_im_q;
  logic code_off_q;
  logic unsettled_q;
  logic set_change;
  logic [3:0] code_shift;
  logic code_judged;
  logic prompt_weak_q;
  kg_lock_misc_c_t slip_word;
  kg_band_e cfg_band;
  logic [ChanW-1:0] cfg_partner;
  logic [TiStepW-1:0] cfg_ti_target;
  logic [7:0] cfg_coast_limit;
  logic cfg_handover;
  kg_dll_mode_e cfg_dll_mode;
  logic [7:0] cfg_mp_entry;
  logic [TiStepW-1:0] ti_now;
  logic [TiStepW-1:0] ti_next;

  assign ti_now = chan_ti;

  kg_lock_cond u_cond (
      .clk           (clk),
      .rst_n         (rst_n),
      .read          (stage_q == StRead3),
      .start         (stage_q == StStart),
      .cn0_valid     (stage_q == StWait && est_valid),
      .cond          (stage_q == StCond),
      .prm           (prm_q),
      .window        (t_q),
      .restart_avg   (restart_avg),
      .cn0_new       (cn0_new),
      .cn0_held      (chan_cn0),
      .p_avg         (p_avg_q),
      .ti_next       (ti_next),
      .misc_a        (misc_a_q),
      .misc_b        (misc_b_q),
      .misc_c        (misc_c_q),
      .settle_load   (settle_load),
      .settle_restart(fresh_q || set_change),
      .settle_hold   (!fresh_q && (chan_state == ChCoast || chan_state == ChReacq)),
      .settle_word   (kg_lock_misc_d_t'(ram_rdata)),
      .avg_shift     (avg_shift),
      .noise_shift   (noise_shift),
      .pli_new       (pli_new_q),
      .pli_sin_new   (pli_sin_new_q),
      .cn0_now       (cn0_now_q),
      .cn0_ok        (cn0_ok_q),
      .cn0_back      (cn0_back_q),
      .pli_ok        (pli_ok_q),
      .steady        (steady_q),
      .side_early    (side_early_q),
      .side_late     (side_late_q),
      .stress        (stress_q),
      .fll_quiet     (fll_quiet_q),
      .faded         (faded_q),
      .level_target  (level_target_q),
      .level_start   (level_start_q),
      .fade_run      (fade_run_q),
      .exit_run      (exit_run_q),
      .exit_dwell    (exit_dwell_q),
      .exit_restart  (exit_restart_q),
      .step_cn0_ok   (step_cn0_ok_q),
      .step_fast_ok  (step_fast_ok_q),
      .jump          (jump_q),
      .doubt         (doubt_q),
      .phasor_re     (phasor_re_q),
      .phasor_im     (phasor_im_q),
      .short_re      (short_re_q),
      .short_im      (short_im_q),
      .settle_new    (settle_new),
      .code_off      (code_off_q),
      .unsettled     (unsettled_q),
      .code_shift    (code_shift),
      .code_judged   (code_judged)
  );

  // Prompt test of multipath windows. The first window taken with a new set
  // restarts it and the settle averages, as a fresh window does.

  assign set_change = !fresh_q && (t_q.tap_set != misc_b_q.last_set);

  kg_lock_mag u_mag (
      .clk        (clk),
      .rst_n      (rst_n),
      .mag_e      (t_q.mag_e),
      .mag_ne     (t_q.mag_ne),
      .mag_p      (t_q.mag_p),
      .mag_nl     (t_q.mag_nl),
      .mag_l      (t_q.mag_l),
      .power_p    (t_q.power_p),
      .p_avg      (p_avg_q),
      .restart_avg(restart_avg),
      .load       (stage_q == StWait && wait_fourth_q),
      .restart    (fresh_q || set_change),
      .hold       (!fresh_q && (chan_state == ChCoast || chan_state == ChReacq)),
      .word       (kg_lock_mag_t'(ram_rdata)),
      .shift      (code_shift),
      .judged     (code_judged),
      .cond       (stage_q == StCond),
      .word_new   (mag_word_new),
      .prompt_weak(prompt_weak_q)
  );

  // The state machine sees the short phasor after this window's update
  always_comb begin
    slip_word = misc_c_q;
    slip_word.short_re = short_re_q;
    slip_word.short_im = short_im_q;
  end

  // E5a pull-in frequency. A window before sync is one epoch, and kg_disc's
  // FLL measures across its halves, 0.5 ms apart at half its SNR, so E5a
  // runs take the block measure of kg_lock_fll instead.
  logic fll_run;
  logic fll_handover;
  logic signed [15:0] fll_freq;
  logic fll_schedule_done;

  assign fll_handover = fresh_q ? cfg_handover : misc_b_q.handover;
  assign fll_run = (t_q.band == BandE5a) && !fll_handover
      && (fresh_q || (chan_state == ChPullIn && !misc_b_q.fll_done));

  kg_lock_fll u_fll (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (stage_q == StWait && wait_third_q),
      .word       (kg_lock_misc_e_t'(ram_rdata)),
      .sum_stage  (stage_q == StCond),
      .cross_stage(stage_q == StEarly),
      .out_stage  (stage_q == StTurn),
      .fresh      (fresh_q),
      .run        (fll_run),
      .phase_index(t_q.phase_err[14:9]),
      .level      (level_target_q),
      .freq_err   (fll_freq),
      .done       (fll_schedule_done),
      .word_new   (fll_word_new)
  );

  // ---------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------

  kg_chan_state_e state_now;
  kg_chan_state_e state_new;
  logic synced_new;
  logic phase_lock_new;
  logic slip;
  logic good;
  logic slew_sync;
  logic slew_side;
  logic want_job;
  logic want_handover;
  logic coast_flag;
  logic sat_flag;
  logic [TiStepW-1:0] ti_new;
  kg_lock_misc_a_t misc_a_new;
  kg_lock_misc_b_t misc_b_new;
  kg_lock_misc_c_t misc_c_new;
  kg_loop_mode_e mode_new;
  logic partner_ready;

  assign partner_ready = (32'(cfg_partner) < NumChan) && (state_q[cfg_partner] == ChTrack)
      && synced_q[cfg_partner] && chan_active[cfg_partner];

  kg_lock_fsm u_fsm (
      .clk            (clk),
      .rst_n          (rst_n),
      .early          (stage_q == StEarly),
      .turn_stage     (stage_q == StTurn),
      .lock_windows   (prm_q.lock_windows),
      .pullin_limit   (prm_q.pullin_limit),
      .coast_default  (prm_q.coast_default),
      .side_windows   (prm_q.side_windows),
      .stepup_windows (prm_q.stepup_windows),
      .stress_windows (prm_q.stress_windows),
      .retry_windows  (prm_q.retry_windows),
      .fresh          (fresh_q),
      .first          (t_q.first),
      .sync_found     (t_q.sync.found),
      .sat            (t_q.sat),
      .phase_err      (t_q.phase_err),
      .window_ti      (t_q.ti_step),
      .window_ms      (window_ms),
      .state_old      (chan_state),
      .synced_old     (chan_synced),
      .ti_old         (ti_now),
      .issued         (chan_issued),
      .misc_a         (misc_a_q),
      .misc_b         (misc_b_q),
      .misc_c         (slip_word),
      .pli_new        (pli_new_q),
      .pli_sin_new    (pli_sin_new_q),
      .steady         (steady_q),
      .cn0_ok         (cn0_ok_q),
      .faded          (faded_q),
      .fade_run       (fade_run_q),
      .cn0_back       (cn0_back_q),
      .exit_run       (exit_run_q),
      .exit_dwell     (exit_dwell_q),
      .exit_restart   (exit_restart_q),
      .pli_ok         (pli_ok_q),
      .phasor         ({phasor_re_q, phasor_im_q}),
      .jump           (jump_q),
      .doubt          (doubt_q),
      .side_early     (side_early_q),
      .side_late      (side_late_q),
      .stress         (stress_q),
      .step_cn0_ok    (step_cn0_ok_q),
      .step_fast_ok   (step_fast_ok_q),
      .fll_quiet      (fll_quiet_q),
      .level_target   (level_target_q),
      .level_start    (level_start_q),
      .restart_avg    (restart_avg),
      .avg_shift      (avg_shift),
      .cfg_band       (cfg_band),
      .cfg_ti_target  (cfg_ti_target),
      .cfg_coast_limit(cfg_coast_limit),
      .cfg_handover   (cfg_handover),
      .schedule_done  (fll_schedule_done),
      .partner_ready  (partner_ready),
      .state_now      (state_now),
      .state_new      (state_new),
      .synced_new     (synced_new),
      .phase_lock_new (phase_lock_new),
      .ti_new         (ti_new),
      .mode_new       (mode_new),
      .slip           (slip),
      .good           (good),
      .slew_sync      (slew_sync),
      .slew_side      (slew_side),
      .want_job       (want_job),
      .want_handover  (want_handover),
      .coast_flag     (coast_flag),
      .sat_flag       (sat_flag),
      .prompt_restart (prompt_restart),
      .misc_a_new     (misc_a_new),
      .misc_b_new     (misc_b_new),
      .misc_c_new     (misc_c_new)
  );

  // ---------------------------------------------------------------------------
  // Decision registers, outputs and per-channel updates
  // ---------------------------------------------------------------------------

  kg_lock_txn_t out_txn_q;
  kg_nco_cmd_t cmd_q;
  logic txn_pending_q;
  logic cmd_pending_q;
  logic verdict_pending_q;
  logic job_attempt_q;
  logic handover_attempt_q;
  logic reacq_entry_q;

  kg_nco_cmd_t tap_cmd_q;
  logic tap_pending_q;
  logic cmd_last;
  logic [7:0] entry_count_new;

  // One command output: the slew goes first and a tap-set command after it
  assign txn = out_txn_q;
  assign txn_valid = txn_pending_q && (stage_q == StOut);
  assign cmd = cmd_pending_q ? cmd_q : tap_cmd_q;
  assign cmd_valid = (cmd_pending_q || tap_pending_q) && (stage_q == StOut);
  assign cmd_last = !(cmd_pending_q && tap_pending_q);
  assign out_done = (!txn_pending_q || txn_ready)
      && (!(cmd_pending_q || tap_pending_q) || (cmd_ready && cmd_last));

  logic decide;

  // A coast that steps down to a longer prompt average writes the noise
  // average as the prompt average
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prompt_restart_q <= 1'b0;
    else if (decide) prompt_restart_q <= prompt_restart;
  end
  logic write_back;

  assign decide = (stage_q == StDecide);

  // A channel stopped or restarted during the window keeps what the host set
  assign write_back = decide && chan_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_txn_q <= '0;
      cmd_q <= '0;
      txn_pending_q <= 1'b0;
      cmd_pending_q <= 1'b0;
      verdict_pending_q <= 1'b0;
      verdict <= '0;
      misc_a_new_q <= '0;
      misc_b_new_q <= '0;
      misc_c_new_q <= '0;
      job_attempt_q <= 1'b0;
      handover_attempt_q <= 1'b0;
      reacq_entry_q <= 1'b0;
    end else begin
      verdict_pending_q <= 1'b0;
      job_attempt_q <= 1'b0;
      handover_attempt_q <= 1'b0;
      reacq_entry_q <= 1'b0;
      if (decide) begin
        out_txn_q.disc <= t_q;
        out_txn_q.disc.first <= fresh_q;
        if (t_q.band == BandE5a) out_txn_q.disc.freq_err <= fll_freq;
        out_txn_q.mode <= mode_new;
        txn_pending_q <= 1'b1;
        misc_a_new_q <= misc_a_new;
        misc_b_new_q <= misc_b_new;
        misc_c_new_q <= misc_c_new;
        misc_b_new_q.last_set <= t_q.tap_set;
        verdict_pending_q <= write_back;
        verdict.chan <= t_q.chan;
        verdict.gen <= t_q.gen;
        verdict.tick <= t_q.tick;
        verdict.slip <= slip;
        verdict.slew <= slew_sync || slew_side;
        verdict.good <= good && !t_q.sat && !unsettled_q
            && !((t_q.tap_set == TapSetMultipath) ? prompt_weak_q : code_off_q);
        cmd_q <= '0;
        cmd_q.op <= CmdSlew;
        cmd_q.src <= SrcLock;
        cmd_q.chan <= t_q.chan;
        cmd_q.gen <= t_q.gen;
        cmd_q.apply_tick <= t_q.tick + TickW'(ApplyDelay);
        if (slew_sync) begin
          cmd_q.carr_slew <= t_q.sync.complement ? HalfCycle : '0;
          cmd_q.sec_slew  <= sec_slew_of(t_q.sync.rotation, t_q.band);
        end else if (slew_side) begin
          cmd_q.code_slew <= misc_a_new.side_early ? HalfChipEarly : HalfChipLate;
        end
        cmd_pending_q <= write_back && (slew_sync || slew_side);
        job_attempt_q <= write_back && want_job;
        handover_attempt_q <= write_back && want_handover;
        reacq_entry_q <= write_back && (state_new == ChReacq) && (state_now != ChReacq);
      end else if (stage_q == StWrite0) begin
        misc_b_new_q.entry_count <= entry_count_new;
      end else if (stage_q == StOut) begin
        if (txn_ready) txn_pending_q <= 1'b0;
        if (cmd_ready) cmd_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multipath tap set. The decision's outcome is registered, and the set
  // change, the host commit and the running T_I step are worked out in the
  // cycle after it, StWrite0, well before the commands are offered.
  // ---------------------------------------------------------------------------

  logic dec_track_q;
  logic dec_stays_q;
  logic dec_in_track_q;
  logic dec_side_q;
  logic [TiStepW-1:0] dec_ti_new_q;
  logic [TiStepW-1:0] dec_ti_old_q;
  logic write_back_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_track_q <= 1'b0;
      dec_stays_q <= 1'b0;
      dec_in_track_q <= 1'b0;
      dec_side_q <= 1'b0;
      dec_ti_new_q <= '0;
      dec_ti_old_q <= '0;
      write_back_q <= 1'b0;
    end else if (decide) begin
      dec_track_q <= !fresh_q && (chan_state == ChTrack);
      dec_stays_q <= (state_new == ChTrack) && phase_lock_new;
      dec_in_track_q <= state_new == ChTrack;
      dec_side_q <= slew_side;
      dec_ti_new_q <= ti_new;
      dec_ti_old_q <= ti_now;
      write_back_q <= write_back;
    end
  end

  logic [NumChan-1:0] multipath;
  logic [NumChan-1:0] commit_pending;
  logic set_now;
  logic commit_now;
  logic mode_multipath;
  logic entry_counts;
  logic [7:0] entry_next;
  logic enter;
  logic leave;
  logic tap_send;
  logic set_update;
  kg_tap_set_e set_after;
  logic [TiStepW-1:0] ti_run_new;

  assign set_now = |(multipath & chan_sel_q);
  assign commit_now = |(commit_pending & chan_sel_q);
  assign mode_multipath = (cfg_dll_mode == DllNarrow) || (cfg_dll_mode == DllDoubleDelta);

  // Entry after mp_entry_windows windows in track with phase lock, taken with
  // the standard set; zero counts as one
  assign entry_counts = dec_track_q && dec_stays_q && (t_q.tap_set == TapSetStandard)
      && !set_now && mode_multipath;
  assign entry_next = !entry_counts ? '0
      : (misc_b_q.entry_count == '1) ? '1 : misc_b_q.entry_count + 8'd1;
  assign enter = entry_counts && (entry_next >= cfg_mp_entry) && (entry_next != '0);
  assign leave = set_now && (!dec_in_track_q || dec_side_q || !mode_multipath);
  assign entry_count_new = enter ? '0 : entry_next;

  assign set_after = enter ? TapSetMultipath : (leave ? TapSetStandard : kg_tap_set_e'(set_now));
  assign tap_send = dec_track_q && (enter || leave || commit_now);
  assign set_update = (stage_q == StWrite0) && write_back_q && chan_live;
  assign ti_run_new = tap_send ? dec_ti_old_q : dec_ti_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_cmd_q <= '0;
      tap_pending_q <= 1'b0;
    end else if (set_update) begin
      tap_cmd_q <= '0;
      tap_cmd_q.op <= CmdTapSet;
      tap_cmd_q.src <= SrcLock;
      tap_cmd_q.chan <= t_q.chan;
      tap_cmd_q.gen <= t_q.gen;
      tap_cmd_q.tap_set <= set_after;
      tap_cmd_q.apply_tick <= t_q.tick + kg_lock_tap_set_lead(t_q.band, dec_ti_old_q);
      tap_pending_q <= tap_send;
    end else if (stage_q == StOut && cmd_ready && !cmd_pending_q) begin
      tap_pending_q <= 1'b0;
    end
  end

  assign verdict_valid = verdict_pending_q;

  // Secondary slew in range of the signed field: E5a rotations above 63 go backwards
  function automatic logic signed [SecW-1:0] sec_slew_of(input logic [SecW-1:0] rotation,
                                                         input kg_band_e band);
    if (band == BandE5a && rotation > SecW'(63)) begin
      sec_slew_of = $signed(rotation - SecW'(E5SecLen));
    end else begin
      sec_slew_of = $signed(rotation);
    end
  endfunction

  // Load source. A channel whose last load came from kg_handover pulls in
  // without the FLL. A host start, load or stop, or the handover's own
  // cancelling stop, clears the mark.
  logic [NumChan-1:0] handover_load_q;
  logic host_run_cmd;
  logic unused_cmd_fields;

  assign host_run_cmd = host_cmd_taken
      && (host_cmd.op == CmdLoad || host_cmd.op == CmdStart || host_cmd.op == CmdStop);
  assign unused_cmd_fields = ^{handover_cmd, host_cmd};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handover_load_q <= '0;
    end else begin
      for (int index = 0; index < NumChan; index++) begin
        if (host_run_cmd && 32'(host_cmd.chan) == index) begin
          handover_load_q[index] <= 1'b0;
        end else if (handover_cmd_taken && 32'(handover_cmd.chan) == index) begin
          handover_load_q[index] <= handover_cmd.op == CmdLoad;
        end
      end
    end
  end

  // Channel configuration
  assign ti_next = (ti_now == 3'd7) ? ti_now : ti_now + 3'd1;
  // The fields are registered, because the host's configuration inputs
  // arrive late and the selection over all channels takes most of a cycle.
  // They are first used in the early stage, long after the window's channel
  // is known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_band <= BandE1;
      cfg_partner <= '0;
      cfg_ti_target <= '0;
      cfg_coast_limit <= '0;
      cfg_handover <= 1'b0;
      cfg_dll_mode <= DllStandard;
      cfg_mp_entry <= '0;
    end else begin
      cfg_band <= chan_cfg_now.code.band;
      cfg_partner <= chan_cfg_now.partner;
      cfg_ti_target <= chan_cfg_now.ti_target;
      cfg_coast_limit <= chan_cfg_now.coast_limit;
      cfg_handover <= |(handover_load_q & chan_sel_q);
      cfg_dll_mode <= chan_cfg_now.dll_mode;
      cfg_mp_entry <= chan_cfg_now.mp_entry_windows;
    end
  end

  // The channel of the last decided window, one-hot, for the same reason
  logic [NumChan-1:0] out_sel_q;
  kg_lock_cfg_t out_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sel_q <= '0;
    end else if (decide) begin
      out_sel_q <= chan_sel_q;
    end
  end

  always_comb begin
    out_cfg = '0;
    for (int index = 0; index < NumChan; index++) begin
      if (out_sel_q[index]) out_cfg = out_cfg | lock_cfg[index];
    end
  end

  // Per-channel flops
  logic request_sent;
  logic job_busy;

  assign request_sent = (job_attempt_q && !job_busy) || (handover_attempt_q && !ho_req_valid);

  kg_lock_chan #(
      .NumChan(NumChan)
  ) u_chan (
      .clk           (clk),
      .rst_n         (rst_n),
      .chan_active   (chan_active),
      .chan_gen      (chan_gen),
      .accepted      (stage_q == StRead1),
      .write_back    (write_back),
      .chan_sel      (chan_sel_q),
      .fresh         (fresh_q),
      .state_new     (state_new),
      .synced_new    (synced_new),
      .phase_lock_new(phase_lock_new),
      .coast_flag    (coast_flag),
      .sat_flag      (sat_flag),
      .cn0_new       (cn0_now_q),
      .ti_new        (ti_new),
      .slip          (slip),
      .slew_sync     (slew_sync),
      .leave_reacq   (fresh_q || state_new != ChReacq),
      .request_sent  (request_sent),
      .request_sel   (out_sel_q),
      .taps_commit   (taps_commit),
      .set_update    (set_update),
      .set_new       (set_after),
      .commit_taken  (tap_send),
      .ti_run_new    (ti_run_new),
      .state         (state_q),
      .synced        (synced_q),
      .ti_step       (ti_q),
      .issued        (issued_q),
      .coh_ctrl      (coh_ctrl),
      .flags         (flags),
      .multipath     (multipath),
      .commit_pending(commit_pending)
  );

  // ---------------------------------------------------------------------------
  // Aided acquisition job and handover request, one holding register each
  // ---------------------------------------------------------------------------

  kg_lock_req u_req (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_attempt     (job_attempt_q),
      .handover_attempt(handover_attempt_q),
      .chan            (out_txn_q.disc.chan),
      .gen             (out_txn_q.disc.gen),
      .tick            (out_txn_q.disc.tick),
      .carr_rate       (out_txn_q.disc.carr_rate),
      .code_rate       (out_txn_q.disc.code_rate),
      .code            (out_cfg.code),
      .partner         (out_cfg.partner),
      .job_word        (param[6][29:0]),
      .job_busy        (job_busy),
      .reacq_job       (reacq_job),
      .reacq_job_valid (reacq_job_valid),
      .reacq_job_ready (reacq_job_ready),
      .ho_req          (ho_req),
      .ho_req_valid    (ho_req_valid),
      .ho_req_ready    (ho_req_ready)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.stale_drop <= accept && stale;
      events.slip <= write_back && slip;
      events.lock_lost <= write_back && (state_new == ChCoast) && (state_now != ChCoast);
      events.reacq <= reacq_entry_q;
      events.sync <= write_back && slew_sync;
      events.handover_reject <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  assert property (@(posedge clk) disable iff (!rst_n)
                   txn_valid && !txn_ready |=> txn_valid && $stable(
      txn
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   reacq_job_valid && !reacq_job_ready |=> reacq_job_valid && $stable(
      reacq_job
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   ho_req_valid && !ho_req_ready |=> ho_req_valid && $stable(
      ho_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   reacq_job_valid |-> lock_cfg[reacq_job.chan].code.band == BandE1);
  assert property (@(posedge clk) disable iff (!rst_n) accept && !stale |=> !disc_txn_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   handover_cmd_taken |-> 32'(handover_cmd.chan) < NumChan);
  assert property (@(posedge clk) disable iff (!rst_n)
                   host_run_cmd |-> 32'(host_cmd.chan) < NumChan);
  // A host command to a channel always clears its load-source bit
  assert property (@(posedge clk) disable iff (!rst_n)
                   host_run_cmd |=> (handover_load_q & (NumChan'(1) << $past(
      host_cmd.chan
  ))) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   decide |-> misc_c_new.turn < LockTurnSlip && misc_c_new.turn > -LockTurnSlip);
  // Tap-set commands go only to channels that were in track, one per window,
  // and the multipath set only to a channel that stays there
  assert property (@(posedge clk) disable iff (!rst_n)
                   set_update && tap_send |-> !tap_pending_q && !fresh_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd.op == CmdTapSet && chan_live
                   |-> state_q[cmd.chan] == ChTrack || state_q[cmd.chan] == ChCoast);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd.op == CmdTapSet && cmd.tap_set == TapSetMultipath && chan_live
                   |-> state_q[cmd.chan] == ChTrack && multipath[cmd.chan]);
  // The command lands at least half an epoch after the judged window ends
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd.op == CmdTapSet |-> cmd.apply_tick - t_q.tick >= TickW'(12_000));
  // The slew comes before the tap-set command
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd_pending_q |-> cmd.op == CmdSlew);
  // A fresh window never changes the set, since a new run starts standard
  assert property (@(posedge clk) disable iff (!rst_n)
                   decide && fresh_q |-> !(|(multipath & chan_sel_q)) || !chan_live);
  // Word 7 arrives at least five cycles before the prompt test
  assert property (@(posedge clk) disable iff (!rst_n) stage_q == StCond |-> !$past(
      stage_q == StWait && wait_fourth_q, 1
  ) && !$past(
      stage_q == StWait && wait_fourth_q, 2
  ) && !$past(
      stage_q == StWait && wait_fourth_q, 3
  ) && !$past(
      stage_q == StWait && wait_fourth_q, 4
  ));
  // The settle averages take five cycles after word 5 arrives
  assert property (@(posedge clk) disable iff (!rst_n) stage_q == StCond |-> !$past(
      settle_load, 1
  ) && !$past(
      settle_load, 2
  ) && !$past(
      settle_load, 3
  ) && !$past(
      settle_load, 4
  ) && !$past(
      settle_load, 5
  ));

endmodule
