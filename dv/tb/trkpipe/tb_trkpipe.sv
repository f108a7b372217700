// Tracking pipeline testbench: dumps from the dump-level signal model through
// kg_coh, kg_disc, kg_lock and kg_loop, with every transaction logged for the
// reference model.
module tb_trkpipe;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgSmall;
  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam longint unsigned WatchdogCycles = 64'd5_000_000;
  localparam int unsigned IdleCycles = 200;

  // Signal model
  import "DPI-C" function void trk_init(
    input int chan,
    input int is_e1,
    input real cn0_dbhz,
    input real loss_db,
    input real doppler_hz,
    input real doppler_rate,
    input real init_err_hz,
    input real code_err_chips,
    input int init_phase_deg,
    input int sec_offset,
    input int seed,
    input longint start_tick,
    input int gen
  );
  import "DPI-C" function void trk_level(
    input int chan,
    input real at_s,
    input real rel_db
  );
  import "DPI-C" function void trk_rate(
    input int chan,
    input longint apply_tick,
    input int gen,
    input int carr_rate,
    input int code_rate
  );
  import "DPI-C" function void trk_slew(
    input int chan,
    input longint apply_tick,
    input int gen,
    input int carr_slew,
    input int code_slew,
    input int sec_slew
  );
  import "DPI-C" function void trk_epoch(
    input int chan,
    input int off_ve,
    input int off_e,
    input int off_l,
    input int off_vl,
    output int out[21]
  );
  import "DPI-C" function longint trk_tick(input int chan);
  import "DPI-C" function real trk_phase_err(input int chan);
  import "DPI-C" function int trk_sec_offset(input int chan);
  import "DPI-C" function int trk_stale_dropped(input int chan);
  import "DPI-C" function int trk_late_received(input int chan);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Pipeline wiring, as in kg_top
  kg_chan_cfg_t chan_cfg[NumChan];
  kg_coh_cfg_t coh_cfg[NumChan];
  kg_lock_cfg_t lock_cfg[NumChan];
  kg_loop_cfg_t loop_cfg[NumChan];
  kg_disc_cfg_t disc_cfg[NumChan];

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
  logic lock_cmd_ready;
  kg_lock_flags_t lock_flags[NumChan];
  kg_verdict_t verdict;
  logic verdict_valid;
  kg_acq_job_t reacq_job;
  logic reacq_job_valid;
  logic reacq_job_ready;
  kg_handover_req_t lock_ho_req;
  logic lock_ho_req_valid;
  logic lock_ho_req_ready;
  kg_trk_events_t lock_events;

  kg_nco_cmd_t loop_cmd;
  logic loop_cmd_valid;
  logic loop_cmd_ready;
  kg_mem_req_t loop_tbl_req;
  logic loop_tbl_req_valid;
  logic loop_tbl_req_ready;
  kg_mem_rsp_t loop_tbl_rsp;
  logic loop_tbl_rsp_valid;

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
      .taps_commit       ('0),
      .disc_txn          (disc_txn),
      .disc_txn_valid    (disc_txn_valid),
      .disc_txn_ready    (disc_txn_ready),
      .txn               (lock_txn),
      .txn_valid         (lock_txn_valid),
      .txn_ready         (lock_txn_ready),
      .cmd               (lock_cmd),
      .cmd_valid         (lock_cmd_valid),
      .cmd_ready         (lock_cmd_ready),
      .coh_ctrl          (coh_ctrl),
      .flags             (lock_flags),
      .verdict           (verdict),
      .verdict_valid     (verdict_valid),
      .reacq_job         (reacq_job),
      .reacq_job_valid   (reacq_job_valid),
      .reacq_job_ready   (reacq_job_ready),
      .ho_req            (lock_ho_req),
      .ho_req_valid      (lock_ho_req_valid),
      .ho_req_ready      (lock_ho_req_ready),
      .handover_cmd      ('0),
      .handover_cmd_taken(1'b0),
      .host_cmd          ('0),
      .host_cmd_taken    (1'b0),
      .events            (lock_events)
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
      .cmd_ready    (loop_cmd_ready),
      .tbl_req      (loop_tbl_req),
      .tbl_req_valid(loop_tbl_req_valid),
      .tbl_req_ready(loop_tbl_req_ready),
      .tbl_rsp      (loop_tbl_rsp),
      .tbl_rsp_valid(loop_tbl_rsp_valid)
  );

  // Scenario
  typedef struct {
    bit used;
    int band;
    real cn0;
    real loss;
    real doppler;
    real doppler_rate;
    real init_err;
    real code_err;
    int phase_deg;
    int sec_offset;
    int seed;
    longint start_tick;
  } chan_plan_t;

  chan_plan_t plan[NumChan];
  int dumps_done[NumChan];
  int offsets[NumChan][4];
  int restart_at[NumChan];
  real restart_doppler[NumChan];
  int stale_at[NumChan];
  int sat_at[NumChan];
  int stop_at[NumChan];
  bit acq_load[NumChan];
  bit acq_load_pending[NumChan];
  longint run_ticks;
  string replay_path;
  int cmd_ready_pct;
  int gap_max;
  int log_fd;
  int errors;
  longint unsigned cycle;
  int idle_count;

  // Command ports and the other outputs of kg_lock
  always_ff @(posedge clk) begin
    loop_cmd_ready <= rst_n && ($urandom_range(99) < cmd_ready_pct);
    lock_cmd_ready <= rst_n && ($urandom_range(99) < cmd_ready_pct);
  end
  assign reacq_job_ready = rst_n;
  assign lock_ho_req_ready = rst_n;
  assign loop_tbl_req = '0;
  assign loop_tbl_req_valid = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1;
  end

  // Transaction log. Fields are printed one by one with explicit widths,
  // because struct arguments to string functions lost their sign here.
  function automatic string c24(input logic signed [DumpW-1:0] i, input logic signed [DumpW-1:0] q);
    return $sformatf("%0d %0d", i, q);
  endfunction

  function automatic string c32(input logic signed [CohW-1:0] i, input logic signed [CohW-1:0] q);
    return $sformatf("%0d %0d", i, q);
  endfunction

`define TRK_DISC_ARGS(t) \
      t.chan, t.gen, t.first, t.band, t.tick, t.epochs, t.ti_step, t.sat, t.blank_count, \
      t.sync.found, t.sync.complement, t.sync.rotation, $signed(t.carr_rate), t.code_rate, \
      $signed(t.phase_err), $signed(t.freq_err), $signed(t.code_err), t.mag_ve, t.mag_e, \
      t.mag_p, t.mag_l, t.mag_vl, t.power_p, t.power_n, cycle
`define TRK_DISC_FMT "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d"
`define TRK_CMD_ARGS(c) \
      c.op, c.src, c.chan, c.gen, c.apply_tick, $signed(c.carr_rate), c.code_rate, \
      $signed(c.carr_slew), $signed(c.code_slew), $signed(c.sec_slew), cycle
`define TRK_CMD_FMT "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d"

  always @(posedge clk) begin
    if (rst_n && log_fd != 0) begin
      if (dump_valid && dump_ready) begin
        $fdisplay(log_fd, "DUMP %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %s %s %s %s %s %s %s %s %0d %0d %0d %0d",
                  dump.chan, dump.gen, dump.first, dump.band, dump.tick, dump.sec_chip,
                  dump.sec_index, dump.blank_count, dump.sat, $signed(dump.carr_rate),
                  dump.code_rate, c24(dump.taps[TapVe].i, dump.taps[TapVe].q),
                  c24(dump.taps[TapE].i, dump.taps[TapE].q), c24(dump.taps[TapP].i, dump.taps[TapP].q),
                  c24(dump.taps[TapL].i, dump.taps[TapL].q), c24(dump.taps[TapVl].i, dump.taps[TapVl].q),
                  c24(dump.taps[TapDp].i, dump.taps[TapDp].q), c24(dump.taps[TapN].i, dump.taps[TapN].q),
                  c24(dump.half_prompt.i, dump.half_prompt.q), coh_ctrl[dump.chan].ti_step,
                  coh_ctrl[dump.chan].synced, coh_ctrl[dump.chan].restart, cycle);
      end
      if (coh_txn_valid && coh_txn_ready) begin
        $fdisplay(log_fd,
                  "COH %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %s %s %s %s %s %s %s %s %0d",
                  coh_txn.chan, coh_txn.gen, coh_txn.first, coh_txn.band, coh_txn.tick,
                  coh_txn.epochs, coh_txn.ti_step, coh_txn.sat, coh_txn.blank_count,
                  coh_txn.sync.found, coh_txn.sync.complement, coh_txn.sync.rotation,
                  $signed(coh_txn.carr_rate), coh_txn.code_rate,
                  c32(coh_txn.taps[CohVe].i, coh_txn.taps[CohVe].q),
                  c32(coh_txn.taps[CohE].i, coh_txn.taps[CohE].q),
                  c32(coh_txn.taps[CohP].i, coh_txn.taps[CohP].q),
                  c32(coh_txn.taps[CohL].i, coh_txn.taps[CohL].q),
                  c32(coh_txn.taps[CohVl].i, coh_txn.taps[CohVl].q),
                  c32(coh_txn.taps[CohN].i, coh_txn.taps[CohN].q),
                  c24(coh_txn.half_first.i, coh_txn.half_first.q),
                  c24(coh_txn.half_second.i, coh_txn.half_second.q), cycle);
      end
      if (disc_txn_valid && disc_txn_ready) begin
        $fwrite(log_fd, "DISC ");
        $fdisplay(log_fd, `TRK_DISC_FMT, `TRK_DISC_ARGS(disc_txn));
      end
      if (lock_txn_valid && lock_txn_ready) begin
        $fwrite(log_fd, "LOCK %0d ", lock_txn.mode);
        $fdisplay(log_fd, `TRK_DISC_FMT, `TRK_DISC_ARGS(lock_txn.disc));
      end
      if (loop_cmd_valid && loop_cmd_ready) begin
        $fwrite(log_fd, "LOOPCMD ");
        $fdisplay(log_fd, `TRK_CMD_FMT, `TRK_CMD_ARGS(loop_cmd));
      end
      if (lock_cmd_valid && lock_cmd_ready) begin
        $fwrite(log_fd, "LOCKCMD ");
        $fdisplay(log_fd, `TRK_CMD_FMT, `TRK_CMD_ARGS(lock_cmd));
      end
      if (verdict_valid) begin
        $fdisplay(log_fd, "VERDICT %0d %0d %0d %0d %0d %0d", verdict.chan, verdict.gen,
                  verdict.tick, verdict.good, verdict.slip, cycle);
      end
      if (reacq_job_valid && reacq_job_ready) begin
        $fdisplay(log_fd, "REACQ %0d %0d %0d %0d %0d", reacq_job.chan, reacq_job.gen,
                  reacq_job.code_half_chip, reacq_job.carr_rate, cycle);
      end
      if (lock_ho_req_valid && lock_ho_req_ready) begin
        $fdisplay(log_fd, "HOREQ %0d %0d %0d", lock_ho_req.target, lock_ho_req.source, cycle);
      end
      if (lock_events != '0) begin
        $fdisplay(log_fd, "EVENT %0d %0d %0d %0d %0d %0d %0d", lock_events.stale_drop,
                  lock_events.slip, lock_events.lock_lost, lock_events.reacq, lock_events.sync,
                  lock_events.handover_reject, cycle);
      end
    end
  end

  // Commands back to the signal model
  always @(posedge clk) begin
    if (rst_n) begin
      if (loop_cmd_valid && loop_cmd_ready && loop_cmd.op == CmdRate) begin
        trk_rate(int'(loop_cmd.chan), longint'(loop_cmd.apply_tick), int'(loop_cmd.gen),
                 int'(loop_cmd.carr_rate), int'(loop_cmd.code_rate));
      end
      if (lock_cmd_valid && lock_cmd_ready && lock_cmd.op == CmdSlew) begin
        trk_slew(int'(lock_cmd.chan), longint'(lock_cmd.apply_tick), int'(lock_cmd.gen),
                 int'(lock_cmd.carr_slew), int'(lock_cmd.code_slew), int'(lock_cmd.sec_slew));
      end
    end
  end

  // The testbench stands in for kg_acq: an aided job of a channel marked in
  // the scenario loads that channel again before its next epoch.
  always @(posedge clk) begin
    if (rst_n && reacq_job_valid && reacq_job_ready && acq_load[reacq_job.chan]) begin
      acq_load_pending[reacq_job.chan] = 1'b1;
    end
  end

  // Idle detection
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count <= 0;
    end else if (dump_valid || coh_txn_valid || disc_txn_valid || lock_txn_valid || loop_cmd_valid ||
        lock_cmd_valid || verdict_valid) begin
      idle_count <= 0;
    end else begin
      idle_count <= idle_count + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("tb_trkpipe: ERROR watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Handshake checks
  property p_hold(valid, ready, data);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(data);
  endproperty

  a_coh_hold :
  assert property (p_hold(coh_txn_valid, coh_txn_ready, coh_txn))
  else errors++;
  a_disc_hold :
  assert property (p_hold(disc_txn_valid, disc_txn_ready, disc_txn))
  else errors++;
  a_lock_hold :
  assert property (p_hold(lock_txn_valid, lock_txn_ready, lock_txn))
  else errors++;
  a_loop_cmd_hold :
  assert property (p_hold(loop_cmd_valid, loop_cmd_ready, loop_cmd))
  else errors++;
  a_lock_cmd_hold :
  assert property (p_hold(lock_cmd_valid, lock_cmd_ready, lock_cmd))
  else errors++;

  typedef struct {
    int chan;
    real start_s;
    real length_s;
    real depth_db;
  } fade_t;
  fade_t fade_list[$];

  // Scenario reader
  task automatic read_scenario(input string path);
    int fd;
    string line;
    string kind;
    int chan;
    int count;
    int value;
    int band, ti_target, coast, pll3, dll2, sync_max, ve, e, l, vl;
    real a, b, c;
    real cn0, init_err, code_err;
    int phase_deg, sec_offset, seed;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb_trkpipe: ERROR cannot open %s", path);
      $finish;
    end
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 2) continue;
      count = $sscanf(line, "%s", kind);
      if (kind == "CHAN") begin
        count = $sscanf(line, "CHAN %d %d %f %f %f %f %f %f %d %d %d %d", chan, band, cn0, a, b,
                        c, init_err, code_err, phase_deg, sec_offset, seed, value);
        plan[chan].used = 1'b1;
        plan[chan].band = band;
        plan[chan].cn0 = cn0;
        plan[chan].loss = a;
        plan[chan].doppler = b;
        plan[chan].doppler_rate = c;
        plan[chan].init_err = init_err;
        plan[chan].code_err = code_err;
        plan[chan].phase_deg = phase_deg;
        plan[chan].sec_offset = sec_offset;
        plan[chan].seed = seed;
        plan[chan].start_tick = longint'(value);
      end else if (kind == "CFG") begin
        count = $sscanf(line, "CFG %d %d %d %d %d %d %d %d %d %d", chan, ti_target, coast, pll3,
                        dll2, sync_max, ve, e, l, vl);
        chan_cfg[chan].ti_target = TiStepW'(ti_target);
        chan_cfg[chan].coast_limit = 8'(coast);
        chan_cfg[chan].pll_third_order = pll3[0];
        chan_cfg[chan].dll_second_order = dll2[0];
        chan_cfg[chan].sync_max_errors = 5'(sync_max);
        offsets[chan] = '{ve, e, l, vl};
        chan_cfg[chan].off_ve = TapOffsetW'(ve);
        chan_cfg[chan].off_e = TapOffsetW'(e);
        chan_cfg[chan].off_l = TapOffsetW'(l);
        chan_cfg[chan].off_vl = TapOffsetW'(vl);
      end else if (kind == "FADE") begin
        count = $sscanf(line, "FADE %d %f %f %f", chan, a, b, c);
        fade_list.push_back('{chan, a, b, c});
      end else if (kind == "RESTART") begin
        count = $sscanf(line, "RESTART %d %d %f", chan, value, a);
        restart_at[chan] = value;
        restart_doppler[chan] = a;
      end else if (kind == "STALE") begin
        count = $sscanf(line, "STALE %d %d", chan, value);
        stale_at[chan] = value;
      end else if (kind == "SAT") begin
        count = $sscanf(line, "SAT %d %d", chan, value);
        sat_at[chan] = value;
      end else if (kind == "STOP") begin
        count = $sscanf(line, "STOP %d %d", chan, value);
        stop_at[chan] = value;
      end else if (kind == "PARAM") begin
        count = $sscanf(line, "PARAM %d %d", chan, value);
        trk_param[chan] = kg_word_t'(value);
      end else if (kind == "ACQLOAD") begin
        count = $sscanf(line, "ACQLOAD %d", chan);
        acq_load[chan] = 1'b1;
      end else if (kind == "BAND") begin
        count = $sscanf(line, "BAND %d %d", chan, value);
        plan[chan].used = 1'b1;
        plan[chan].band = value;
      end else if (kind == "REPLAY") begin
        count = $sscanf(line, "REPLAY %s", replay_path);
      end else if (kind == "RUN") begin
        count = $sscanf(line, "RUN %d %d %d", value, cmd_ready_pct, gap_max);
        run_ticks = longint'(value);
      end else begin
        $display("tb_trkpipe: ERROR unknown scenario line: %s", line);
        $finish;
      end
    end
    $fclose(fd);
  endtask

  // Channel start: a new generation and a first-tagged dump
  task automatic start_channel(input int chan, input real doppler, input longint start_tick,
                               input bit with_fades);
    chan_gen[chan] = chan_gen[chan] + 8'd1;
    chan_active[chan] = 1'b1;
    trk_init(chan, plan[chan].band == 0, plan[chan].cn0, plan[chan].loss, doppler,
             plan[chan].doppler_rate, plan[chan].init_err, plan[chan].code_err,
             plan[chan].phase_deg, plan[chan].sec_offset, plan[chan].seed + int'(chan_gen[chan]),
             start_tick, int'(chan_gen[chan]));
    foreach (fade_list[k]) begin
      if (with_fades && fade_list[k].chan == chan) begin
        trk_level(chan, fade_list[k].start_s, -fade_list[k].depth_db);
        trk_level(chan, fade_list[k].start_s + fade_list[k].length_s, 0.0);
      end
    end
    $fdisplay(log_fd, "START %0d %0d %0d %0d", chan, chan_gen[chan], plan[chan].band, cycle);
  endtask

  // Dump driver
  kg_dump_t dump_queue[$];
  int gap_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump_valid <= 1'b0;
      gap_count <= 0;
    end else if (dump_valid && !dump_ready) begin
      dump_valid <= dump_valid;
    end else if (gap_count > 0) begin
      dump_valid <= 1'b0;
      gap_count <= gap_count - 1;
    end else if (dump_queue.size() > 0) begin
      dump <= dump_queue.pop_front();
      dump_valid <= 1'b1;
      gap_count <= $urandom_range(gap_max);
    end else begin
      dump_valid <= 1'b0;
    end
  end

  task automatic send_dump(input kg_dump_t value);
    dump_queue.push_back(value);
  endtask

  function automatic kg_dump_t epoch_dump(input int chan, input logic first);
    int out[21];
    kg_dump_t d;
    trk_epoch(chan, offsets[chan][0], offsets[chan][1], offsets[chan][2], offsets[chan][3], out);
    d = '0;
    d.chan = ChanW'(chan);
    d.gen = chan_gen[chan];
    d.first = first;
    d.band = plan[chan].band == 0 ? BandE1 : BandE5a;
    d.tick = TickW'(out[16]);
    d.sec_chip = out[17][0];
    d.sec_index = SecW'(out[18]);
    d.carr_rate = out[19];
    d.code_rate = out[20];
    for (int t = 0; t < NumTaps; t++) begin
      d.taps[t] = '{i: DumpW'(out[2*t]), q: DumpW'(out[2*t+1])};
    end
    d.half_prompt.i = DumpW'(out[14]);
    d.half_prompt.q = DumpW'(out[15]);
    d.blank_count = ($urandom_range(7) == 0) ? BlankW'($urandom_range(3000)) : '0;
    d.sat = (sat_at[chan] == dumps_done[chan]);
    return d;
  endfunction

  logic first_pending[NumChan];

  task automatic wait_drained();
    @(posedge clk);
    while (dump_queue.size() > 0 || dump_valid || idle_count < IdleCycles) @(posedge clk);
  endtask

  // Replay of logged dumps, open loop. A batch ends before a channel's next
  // dump, so every dump meets the control word that a live run would give it.
  task automatic replay(input string path);
    int fd;
    string line;
    int v[27];
    int count;
    bit in_batch[NumChan];
    kg_dump_t d;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb_trkpipe: ERROR cannot open %s", path);
      $finish;
    end
    foreach (in_batch[c]) in_batch[c] = 1'b0;
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 5 || line.substr(0, 4) != "DUMP ") continue;
      count = $sscanf(line,
                      "DUMP %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                      v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11],
                      v[12], v[13], v[14], v[15], v[16], v[17], v[18], v[19], v[20], v[21],
                      v[22], v[23], v[24], v[25], v[26]);
      if (count != 27) begin
        $display("tb_trkpipe: ERROR unparsed dump line in %s", path);
        errors++;
        continue;
      end
      if (in_batch[v[0]]) begin
        wait_drained();
        foreach (in_batch[c]) in_batch[c] = 1'b0;
      end
      in_batch[v[0]] = 1'b1;
      d = '0;
      d.chan = ChanW'(v[0]);
      d.gen = GenW'(v[1]);
      d.first = v[2][0];
      d.band = kg_band_e'(v[3][0]);
      d.tick = TickW'(v[4]);
      d.sec_chip = v[5][0];
      d.sec_index = SecW'(v[6]);
      d.blank_count = BlankW'(v[7]);
      d.sat = v[8][0];
      d.carr_rate = v[9];
      d.code_rate = v[10];
      for (int t = 0; t < NumTaps; t++) begin
        d.taps[t] = '{i: DumpW'(v[11+2*t]), q: DumpW'(v[12+2*t])};
      end
      d.half_prompt = '{i: DumpW'(v[25]), q: DumpW'(v[26])};
      if (d.first) begin
        chan_gen[v[0]] = d.gen;
        chan_active[v[0]] = 1'b1;
        $fdisplay(log_fd, "START %0d %0d %0d %0d", v[0], d.gen, v[3], cycle);
      end
      dumps_done[v[0]]++;
      send_dump(d);
    end
    $fclose(fd);
    wait_drained();
  endtask

  initial begin
    string scenario;
    string log_path;
    longint next_end[NumChan];
    longint earliest;
    int batch[$];
    kg_dump_t d;
    kg_dump_t stale;

    errors = 0;
    log_fd = 0;
    chan_active = '0;
    cmd_ready_pct = 100;
    gap_max = 0;
    run_ticks = 0;
    replay_path = "";
    for (int c = 0; c < NumChan; c++) begin
      chan_cfg[c] = '0;
      chan_gen[c] = 8'd0;
      plan[c] = '{default: 0};
      dumps_done[c] = 0;
      restart_at[c] = -1;
      stale_at[c] = -1;
      sat_at[c] = -1;
      stop_at[c] = -1;
      acq_load[c] = 1'b0;
      acq_load_pending[c] = 1'b0;
      first_pending[c] = 1'b0;
    end
    for (int w = 0; w < TrkParamWords; w++) trk_param[w] = '0;

    if (!$value$plusargs("scenario=%s", scenario)) begin
      $display("tb_trkpipe: ERROR no +scenario");
      $finish;
    end
    if (!$value$plusargs("log=%s", log_path)) log_path = "trkpipe.log";
    read_scenario(scenario);
    log_fd = $fopen(log_path, "w");
    for (int c = 0; c < NumChan; c++) begin
      if (plan[c].used) begin
        chan_cfg[c].band = plan[c].band == 0 ? BandE1 : BandE5a;
        chan_cfg[c].sec_len_pilot = plan[c].band == 0 ? SecW'(E1SecLen) : SecW'(E5SecLen);
        $fdisplay(log_fd, "CFG %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", c, chan_cfg[c].band,
                  chan_cfg[c].ti_target, chan_cfg[c].coast_limit, chan_cfg[c].pll_third_order,
                  chan_cfg[c].dll_second_order, chan_cfg[c].sync_max_errors,
                  offsets[c][0], offsets[c][1], offsets[c][2], offsets[c][3]);
      end
    end
    for (int w = 0; w < TrkParamWords; w++) $fdisplay(log_fd, "PARAM %0d %0d", w, trk_param[w]);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (replay_path != "") begin
      replay(replay_path);
      run_ticks = 0;
    end
    for (int c = 0; c < NumChan; c++) begin
      if (plan[c].used && replay_path == "") begin
        start_channel(c, plan[c].doppler, plan[c].start_tick, 1'b1);
        first_pending[c] = 1'b1;
      end
    end

    // Batches of epochs that end within one apply delay of each other. Every
    // channel appears at most once, and the pipeline drains between batches,
    // so each epoch is computed with every command of the previous dump known.
    while (replay_path == "") begin
      earliest = -1;
      for (int c = 0; c < NumChan; c++) begin
        if (chan_active[c]) begin
          next_end[c] = trk_tick(c) + (plan[c].band == 0 ? longint'(96000) : longint'(24000));
          if (earliest < 0 || next_end[c] < earliest) earliest = next_end[c];
        end
      end
      if (earliest < 0 || earliest > run_ticks) break;
      batch.delete();
      for (int c = 0; c < NumChan; c++) begin
        if (chan_active[c] && next_end[c] < earliest + longint'(ApplyDelay)) batch.push_back(c);
      end
      batch.sort() with (next_end[item]);
      foreach (batch[k]) begin
        automatic int c = batch[k];
        if (acq_load_pending[c]) begin
          acq_load_pending[c] = 1'b0;
          start_channel(c, plan[c].doppler, trk_tick(c), 1'b0);
          $fdisplay(log_fd, "LOAD %0d %0d %0d", c, chan_gen[c], cycle);
          first_pending[c] = 1'b1;
        end
        d = epoch_dump(c, first_pending[c]);
        $fdisplay(log_fd, "SEC %0d %0d %0d %0d %f", c, d.gen, d.tick, trk_sec_offset(c),
                  trk_phase_err(c));
        first_pending[c] = 1'b0;
        send_dump(d);
        dumps_done[c]++;
        if (stale_at[c] == dumps_done[c]) begin
          stale = d;
          stale.gen = d.gen - 8'd1;
          stale.first = 1'b0;
          send_dump(stale);
        end
        if (restart_at[c] == dumps_done[c]) begin
          start_channel(c, restart_doppler[c], trk_tick(c), 1'b0);
          first_pending[c] = 1'b1;
        end
        if (stop_at[c] == dumps_done[c]) begin
          chan_active[c] = 1'b0;
          $fdisplay(log_fd, "STOP %0d %0d", c, cycle);
        end
      end
      wait_drained();
    end

    for (int c = 0; c < NumChan; c++) begin
      if (plan[c].used && replay_path == "") begin
        $fdisplay(log_fd, "TRUTH %0d %0d %f %0d %0d %0d %0d %0d %0d %0d %0d %0d", c,
                  dumps_done[c], trk_phase_err(c), trk_sec_offset(c), trk_stale_dropped(c),
                  trk_late_received(c), lock_flags[c].state, lock_flags[c].synced,
                  lock_flags[c].phase_lock, lock_flags[c].ti_step, lock_flags[c].cn0,
                  chan_gen[c]);
      end
    end
    $fdisplay(log_fd, "END %0d %0d", errors, cycle);
    $fclose(log_fd);
    $display("tb_trkpipe: done, %0d assertion errors, %0d cycles", errors, cycle);
    $finish;
  end

endmodule
