// Kirkcaldy-GNSS baseband top level. Two front ends feed the correlator
// engines and the acquisition engine, the dump collector feeds the tracking
// pipeline (kg_coh, kg_disc, kg_lock, kg_loop) whose commands return to the
// engines, and kg_meas and kg_host deliver records to host memory by DMA.
module kg_top
  import kg_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped,
    parameter type axil_req_t = kg_axil_req_t,
    parameter type axil_rsp_t = kg_axil_rsp_t,
    parameter type axi_req_t = kg_axi_req_t,
    parameter type axi_rsp_t = kg_axi_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // E1 front end
    input  logic [AdcW-1:0] e1_i,
    input  logic [AdcW-1:0] e1_q,
    input  logic            e1_valid,
    output logic [GainW-1:0] e1_gain,

    // E5a front end
    input  logic [AdcW-1:0] e5a_i,
    input  logic [AdcW-1:0] e5a_q,
    input  logic            e5a_valid,
    output logic [GainW-1:0] e5a_gain,

    input logic pps,

    // Host
    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    output axi_req_t  m_axi_req,
    input  axi_rsp_t  m_axi_rsp,
    output logic      irq
);

  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned NumCodeReaders = NumChan + 1;

  // ---------------------------------------------------------------------------
  // Reset and time base
  // ---------------------------------------------------------------------------

  logic rst_sync_n;

  kg_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_n      (rst_sync_n)
  );

  logic [1:0] tick_phase;
  logic tick_run;
  logic [TimeW-1:0] time_now;

  // ---------------------------------------------------------------------------
  // Host-side configuration
  // ---------------------------------------------------------------------------

  kg_chan_cfg_t chan_cfg[NumChan];
  kg_corr_cfg_t corr_cfg[NumChan];
  kg_coh_cfg_t coh_cfg[NumChan];
  kg_disc_cfg_t disc_cfg[NumChan];
  kg_loop_cfg_t loop_cfg[NumChan];
  kg_lock_cfg_t lock_cfg[NumChan];
  kg_handover_cfg_t handover_cfg[NumChan];
  logic [NumChan-1:0] taps_commit;
  kg_word_t fe_param_e1[FeParamWords];
  kg_word_t fe_param_e5a[FeParamWords];
  kg_word_t trk_param[TrkParamWords];
  kg_word_t acq_param[AcqParamWords];
  kg_word_t meas_param[MeasParamWords];

  // ---------------------------------------------------------------------------
  // Front ends
  // ---------------------------------------------------------------------------

  kg_sample_t fe_e1_sample;
  kg_sample_t fe_e5a_sample;
  logic fe_e1_valid;
  logic fe_e5a_valid;
  logic [TickW-1:0] fe_e1_tick;
  logic [TickW-1:0] fe_e5a_tick;
  kg_fe_events_t fe_e1_events;
  kg_fe_events_t fe_e5a_events;
  kg_fe_ext_events_t fe_e1_ext_events;
  kg_fe_ext_events_t fe_e5a_ext_events;
  logic coh_stale_drop;
  logic coh_set_mix;
  logic [ExtEvents-1:0] ext_events;
  kg_acq_sample_t acq_sample;
  logic acq_sample_valid;
  logic [31:0] acq_code_rate;
  kg_acq_sample_t unused_acq_sample;
  logic unused_acq_sample_valid;

  kg_mem_req_t fe_e1_rd_req;
  logic fe_e1_rd_req_valid;
  logic fe_e1_rd_req_ready;
  kg_mem_rsp_t fe_e1_rd_rsp;
  logic fe_e1_rd_rsp_valid;
  kg_mem_req_t fe_e5a_rd_req;
  logic fe_e5a_rd_req_valid;
  logic fe_e5a_rd_req_ready;
  kg_mem_rsp_t fe_e5a_rd_rsp;
  logic fe_e5a_rd_rsp_valid;

  kg_fe #(
      .Band     (BandE1),
      .Decimator(1'b1)
  ) u_fe_e1 (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .adc_i           (e1_i),
      .adc_q           (e1_q),
      .adc_valid       (e1_valid),
      .gain            (e1_gain),
      .tick_phase      (tick_phase),
      .tick_run        (tick_run),
      .time_now        (time_now[TickW-1:0]),
      .param           (fe_param_e1),
      .sample          (fe_e1_sample),
      .sample_valid    (fe_e1_valid),
      .sample_tick     (fe_e1_tick),
      .acq_sample      (acq_sample),
      .acq_sample_valid(acq_sample_valid),
      .acq_code_rate   (acq_code_rate),
      .rd_req          (fe_e1_rd_req),
      .rd_req_valid    (fe_e1_rd_req_valid),
      .rd_req_ready    (fe_e1_rd_req_ready),
      .rd_rsp          (fe_e1_rd_rsp),
      .rd_rsp_valid    (fe_e1_rd_rsp_valid),
      .events          (fe_e1_events),
      .ext_events      (fe_e1_ext_events)
  );

  kg_fe #(
      .Band     (BandE5a),
      .Decimator(1'b0)
  ) u_fe_e5a (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .adc_i           (e5a_i),
      .adc_q           (e5a_q),
      .adc_valid       (e5a_valid),
      .gain            (e5a_gain),
      .tick_phase      (tick_phase),
      .tick_run        (tick_run),
      .time_now        (time_now[TickW-1:0]),
      .param           (fe_param_e5a),
      .sample          (fe_e5a_sample),
      .sample_valid    (fe_e5a_valid),
      .sample_tick     (fe_e5a_tick),
      .acq_sample      (unused_acq_sample),
      .acq_sample_valid(unused_acq_sample_valid),
      .acq_code_rate   (acq_code_rate),
      .rd_req          (fe_e5a_rd_req),
      .rd_req_valid    (fe_e5a_rd_req_valid),
      .rd_req_ready    (fe_e5a_rd_req_ready),
      .rd_rsp          (fe_e5a_rd_rsp),
      .rd_rsp_valid    (fe_e5a_rd_rsp_valid),
      .events          (fe_e5a_events),
      .ext_events      (fe_e5a_ext_events)
  );

  // Both front ends share one latency, so their samples pair up by tick
  kg_tick_sample_t tick_sample;
  logic tick_sample_valid;

  always_comb begin
    tick_sample.tick = fe_e1_tick;
    tick_sample.e1 = fe_e1_sample;
    tick_sample.e5a = fe_e5a_sample;
    tick_sample_valid = fe_e1_valid;
  end

  // ---------------------------------------------------------------------------
  // Code memory
  // ---------------------------------------------------------------------------

  logic [NumCodeReaders-1:0] code_rd_valid;
  logic [CodeAddrW-1:0] code_rd_addr[NumCodeReaders];
  logic [NumCodeReaders-1:0] code_rd_grant;
  logic code_rsp_valid;
  logic [$clog2(NumCodeReaders)-1:0] code_rsp_id;
  logic [31:0] code_rsp_data;

  logic [NumChan-1:0] sec_rd_valid;
  logic [SecAddrW-1:0] sec_rd_addr[NumChan];
  logic [NumChan-1:0] sec_rd_grant;
  logic sec_rsp_valid;
  logic [$clog2(NumChan)-1:0] sec_rsp_id;
  logic [31:0] sec_rsp_data;

  // Engine readers take ids 0 to NumChan-1, the acquisition replica the last
  logic [NumChan-1:0] corr_code_rd_valid;
  logic [CodeAddrW-1:0] corr_code_rd_addr[NumChan];
  logic [NumChan-1:0] corr_code_rd_grant;
  logic acq_code_rd_valid;
  logic [CodeAddrW-1:0] acq_code_rd_addr;
  logic acq_code_rd_grant;

  always_comb begin
    code_rd_valid = {acq_code_rd_valid, corr_code_rd_valid};
    for (int reader = 0; reader < NumChan; reader++) begin
      code_rd_addr[reader] = corr_code_rd_addr[reader];
    end
    code_rd_addr[NumChan] = acq_code_rd_addr;
    corr_code_rd_grant = code_rd_grant[NumChan-1:0];
    acq_code_rd_grant = code_rd_grant[NumChan];
  end

  logic [LfsrW-1:0] lfsr_taps_a[1 << LfsrSetW];
  logic [LfsrW-1:0] lfsr_taps_b[1 << LfsrSetW];

  kg_mem_req_t code_host_req;
  logic code_host_req_valid;
  logic code_host_req_ready;
  kg_mem_rsp_t code_host_rsp;
  logic code_host_rsp_valid;

  kg_code_mem #(
      .Cfg       (Cfg),
      .NumReaders(NumCodeReaders),
      .NumSecReaders(NumChan)
  ) u_code_mem (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .rd_valid      (code_rd_valid),
      .rd_addr       (code_rd_addr),
      .rd_grant      (code_rd_grant),
      .rsp_valid     (code_rsp_valid),
      .rsp_id        (code_rsp_id),
      .rsp_data      (code_rsp_data),
      .sec_rd_valid  (sec_rd_valid),
      .sec_rd_addr   (sec_rd_addr),
      .sec_rd_grant  (sec_rd_grant),
      .sec_rsp_valid (sec_rsp_valid),
      .sec_rsp_id    (sec_rsp_id),
      .sec_rsp_data  (sec_rsp_data),
      .lfsr_taps_a   (lfsr_taps_a),
      .lfsr_taps_b   (lfsr_taps_b),
      .host_req      (code_host_req),
      .host_req_valid(code_host_req_valid),
      .host_req_ready(code_host_req_ready),
      .host_rsp      (code_host_rsp),
      .host_rsp_valid(code_host_rsp_valid)
  );

  // ---------------------------------------------------------------------------
  // Correlator engines, command router and dump collector
  // ---------------------------------------------------------------------------

  kg_nco_cmd_t loop_cmd;
  logic loop_cmd_valid;
  logic loop_cmd_ready;
  kg_nco_cmd_t lock_cmd;
  logic lock_cmd_valid;
  logic lock_cmd_ready;
  kg_nco_cmd_t handover_cmd;
  logic handover_cmd_valid;
  logic handover_cmd_ready;
  kg_nco_cmd_t acq_cmd;
  logic acq_cmd_valid;
  logic acq_cmd_ready;
  kg_nco_cmd_t host_cmd;
  logic host_cmd_valid;
  logic host_cmd_ready;

  kg_dump_t dump;
  logic dump_valid;
  logic dump_ready;
  kg_prompt_t prompt;
  logic prompt_valid;

  kg_probe_req_t probe_req;
  logic probe_req_valid;
  logic probe_req_ready;
  kg_probe_rsp_t probe_rsp;
  logic probe_rsp_valid;

  logic snap_req;
  logic [TickW-1:0] snap_tick;
  kg_probe_rsp_t snap_nco;
  logic snap_nco_valid;

  logic [NumChan-1:0] chan_active;
  logic [GenW-1:0] chan_gen[NumChan];
  kg_corr_events_t corr_events;

  // Every unit takes its own view, so the whole configuration has no reader
  logic unused_chan_cfg;

  always_comb begin
    unused_chan_cfg = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      unused_chan_cfg ^= ^chan_cfg[c];
    end
  end


  kg_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .tick_phase        (tick_phase),
      .sample            (tick_sample),
      .sample_valid      (tick_sample_valid),
      .corr_cfg          (corr_cfg),
      .lfsr_taps_a       (lfsr_taps_a),
      .lfsr_taps_b       (lfsr_taps_b),
      .code_rd_valid     (corr_code_rd_valid),
      .code_rd_addr      (corr_code_rd_addr),
      .code_rd_grant     (corr_code_rd_grant),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_id       (code_rsp_id),
      .code_rsp_data     (code_rsp_data),
      .sec_rd_valid      (sec_rd_valid),
      .sec_rd_addr       (sec_rd_addr),
      .sec_rd_grant      (sec_rd_grant),
      .sec_rsp_valid     (sec_rsp_valid),
      .sec_rsp_id        (sec_rsp_id),
      .sec_rsp_data      (sec_rsp_data),
      .loop_cmd          (loop_cmd),
      .loop_cmd_valid    (loop_cmd_valid),
      .loop_cmd_ready    (loop_cmd_ready),
      .lock_cmd          (lock_cmd),
      .lock_cmd_valid    (lock_cmd_valid),
      .lock_cmd_ready    (lock_cmd_ready),
      .handover_cmd      (handover_cmd),
      .handover_cmd_valid(handover_cmd_valid),
      .handover_cmd_ready(handover_cmd_ready),
      .acq_cmd           (acq_cmd),
      .acq_cmd_valid     (acq_cmd_valid),
      .acq_cmd_ready     (acq_cmd_ready),
      .host_cmd          (host_cmd),
      .host_cmd_valid    (host_cmd_valid),
      .host_cmd_ready    (host_cmd_ready),
      .dump              (dump),
      .dump_valid        (dump_valid),
      .dump_ready        (dump_ready),
      .prompt            (prompt),
      .prompt_valid      (prompt_valid),
      .probe_req         (probe_req),
      .probe_req_valid   (probe_req_valid),
      .probe_req_ready   (probe_req_ready),
      .probe_rsp         (probe_rsp),
      .probe_rsp_valid   (probe_rsp_valid),
      .snap_req          (snap_req),
      .snap_tick         (snap_tick),
      .snap_nco          (snap_nco),
      .snap_nco_valid    (snap_nco_valid),
      .chan_active       (chan_active),
      .chan_gen          (chan_gen),
      .events            (corr_events)
  );

  // ---------------------------------------------------------------------------
  // Tracking pipeline
  // ---------------------------------------------------------------------------

  kg_coh_txn_t coh_txn;
  logic coh_txn_valid;
  logic coh_txn_ready;
  kg_coh_ctrl_t coh_ctrl[NumChan];

  kg_coh #(
      .Cfg(Cfg)
  ) u_coh (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .coh_cfg    (coh_cfg),
      .ctrl       (coh_ctrl),
      .dump       (dump),
      .dump_valid (dump_valid),
      .dump_ready (dump_ready),
      .txn        (coh_txn),
      .txn_valid  (coh_txn_valid),
      .txn_ready  (coh_txn_ready),
      .stale_drop (coh_stale_drop),
      .set_mix    (coh_set_mix)
  );

  kg_disc_txn_t disc_txn;
  logic disc_txn_valid;
  logic disc_txn_ready;

  kg_disc #(
      .Cfg(Cfg)
  ) u_disc (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .disc_cfg     (disc_cfg),
      .coh_txn      (coh_txn),
      .coh_txn_valid(coh_txn_valid),
      .coh_txn_ready(coh_txn_ready),
      .txn          (disc_txn),
      .txn_valid    (disc_txn_valid),
      .txn_ready    (disc_txn_ready)
  );

  kg_lock_txn_t lock_txn;
  logic lock_txn_valid;
  logic lock_txn_ready;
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

  kg_lock #(
      .Cfg(Cfg)
  ) u_lock (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .lock_cfg          (lock_cfg),
      .param             (trk_param),
      .chan_active       (chan_active),
      .chan_gen          (chan_gen),
      .taps_commit       (taps_commit),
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
      .handover_cmd      (handover_cmd),
      .handover_cmd_taken(handover_cmd_valid && handover_cmd_ready),
      .host_cmd          (host_cmd),
      .host_cmd_taken    (host_cmd_valid && host_cmd_ready),
      .events            (lock_events)
  );

  kg_mem_req_t loop_tbl_req;
  logic loop_tbl_req_valid;
  logic loop_tbl_req_ready;
  kg_mem_rsp_t loop_tbl_rsp;
  logic loop_tbl_rsp_valid;

  kg_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk          (clk),
      .rst_n        (rst_sync_n),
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

  kg_handover_req_t host_ho_req;
  logic host_ho_req_valid;
  logic host_ho_req_ready;
  kg_handover_rsp_t ho_rsp;
  logic ho_rsp_valid;

  kg_handover #(
      .Cfg(Cfg)
  ) u_handover (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .handover_cfg     (handover_cfg),
      .lock_flags       (lock_flags),
      .time_now         (time_now[TickW-1:0]),
      .host_cmd         (host_cmd),
      .host_cmd_valid   (host_cmd_valid && host_cmd_ready),
      .host_req         (host_ho_req),
      .host_req_valid   (host_ho_req_valid),
      .host_req_ready   (host_ho_req_ready),
      .lock_req         (lock_ho_req),
      .lock_req_valid   (lock_ho_req_valid),
      .lock_req_ready   (lock_ho_req_ready),
      .probe_req        (probe_req),
      .probe_req_valid  (probe_req_valid),
      .probe_req_ready  (probe_req_ready),
      .probe_rsp        (probe_rsp),
      .probe_rsp_valid  (probe_rsp_valid),
      .cmd              (handover_cmd),
      .cmd_valid        (handover_cmd_valid),
      .cmd_ready        (handover_cmd_ready),
      .rsp              (ho_rsp),
      .rsp_valid        (ho_rsp_valid)
  );

  // Handover rejects join the tracking events
  kg_trk_events_t trk_events;

  always_comb begin
    trk_events = lock_events;
    trk_events.handover_reject = ho_rsp_valid && (ho_rsp.status != HoDone);
  end

  // Events of the extended status word
  assign ext_events = {2'b00, coh_set_mix, coh_stale_drop, fe_e5a_ext_events, fe_e1_ext_events};

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------

  kg_acq_job_t host_job;
  logic host_job_valid;
  logic host_job_ready;
  kg_acq_result_t acq_result;
  logic acq_result_valid;
  kg_mem_req_t acq_rd_req;
  logic acq_rd_req_valid;
  logic acq_rd_req_ready;
  kg_mem_rsp_t acq_rd_rsp;
  logic acq_rd_rsp_valid;
  kg_acq_events_t acq_events;

  kg_acq #(
      .Cfg(Cfg),
      .NumCodeReaders(NumCodeReaders)
  ) u_acq (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .param           (acq_param),
      .time_now        (time_now[TickW-1:0]),
      .sample          (acq_sample),
      .sample_valid    (acq_sample_valid),
      .decim_code_rate (acq_code_rate),
      .host_job        (host_job),
      .host_job_valid  (host_job_valid),
      .host_job_ready  (host_job_ready),
      .chan_job        (reacq_job),
      .chan_job_valid  (reacq_job_valid),
      .chan_job_ready  (reacq_job_ready),
      .code_rd_valid   (acq_code_rd_valid),
      .code_rd_addr    (acq_code_rd_addr),
      .code_rd_grant   (acq_code_rd_grant),
      .code_rsp_valid  (code_rsp_valid),
      .code_rsp_id     (code_rsp_id),
      .code_rsp_data   (code_rsp_data),
      .cmd             (acq_cmd),
      .cmd_valid       (acq_cmd_valid),
      .cmd_ready       (acq_cmd_ready),
      .result          (acq_result),
      .result_valid    (acq_result_valid),
      .rd_req          (acq_rd_req),
      .rd_req_valid    (acq_rd_req_valid),
      .rd_req_ready    (acq_rd_req_ready),
      .rd_rsp          (acq_rd_rsp),
      .rd_rsp_valid    (acq_rd_rsp_valid),
      .events          (acq_events)
  );

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------

  kg_meas_rec_t meas_rec;
  logic meas_rec_valid;
  logic meas_rec_ready;
  logic [TimeW-1:0] pps_stamp;
  logic [1:0] pps_phase;
  kg_meas_events_t meas_events;

  kg_meas #(
      .Cfg(Cfg)
  ) u_meas (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .e1_valid      (e1_valid),
      .pps           (pps),
      .param         (meas_param),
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
      .rec           (meas_rec),
      .rec_valid     (meas_rec_valid),
      .rec_ready     (meas_rec_ready),
      .pps_stamp     (pps_stamp),
      .pps_phase     (pps_phase),
      .events        (meas_events)
  );

  // ---------------------------------------------------------------------------
  // Host interface, rings and interrupt
  // ---------------------------------------------------------------------------

  kg_host #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t)
  ) u_host (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_req         (s_axil_req),
      .s_axil_rsp         (s_axil_rsp),
      .m_axi_req          (m_axi_req),
      .m_axi_rsp          (m_axi_rsp),
      .irq                (irq),
      .time_now           (time_now),
      .chan_cfg           (chan_cfg),
      .corr_cfg           (corr_cfg),
      .coh_cfg            (coh_cfg),
      .disc_cfg           (disc_cfg),
      .loop_cfg           (loop_cfg),
      .lock_cfg           (lock_cfg),
      .handover_cfg       (handover_cfg),
      .taps_commit        (taps_commit),
      .fe_param_e1        (fe_param_e1),
      .fe_param_e5a       (fe_param_e5a),
      .trk_param          (trk_param),
      .acq_param          (acq_param),
      .meas_param         (meas_param),
      .chan_active        (chan_active),
      .chan_gen           (chan_gen),
      .lock_flags         (lock_flags),
      .verdict            (verdict),
      .verdict_valid      (verdict_valid),
      .host_cmd           (host_cmd),
      .host_cmd_valid     (host_cmd_valid),
      .host_cmd_ready     (host_cmd_ready),
      .ho_req             (host_ho_req),
      .ho_req_valid       (host_ho_req_valid),
      .ho_req_ready       (host_ho_req_ready),
      .ho_rsp             (ho_rsp),
      .ho_rsp_valid       (ho_rsp_valid),
      .acq_job            (host_job),
      .acq_job_valid      (host_job_valid),
      .acq_job_ready      (host_job_ready),
      .acq_result         (acq_result),
      .acq_result_valid   (acq_result_valid),
      .acq_rd_req         (acq_rd_req),
      .acq_rd_req_valid   (acq_rd_req_valid),
      .acq_rd_req_ready   (acq_rd_req_ready),
      .acq_rd_rsp         (acq_rd_rsp),
      .acq_rd_rsp_valid   (acq_rd_rsp_valid),
      .code_req           (code_host_req),
      .code_req_valid     (code_host_req_valid),
      .code_req_ready     (code_host_req_ready),
      .code_rsp           (code_host_rsp),
      .code_rsp_valid     (code_host_rsp_valid),
      .loop_tbl_req       (loop_tbl_req),
      .loop_tbl_req_valid (loop_tbl_req_valid),
      .loop_tbl_req_ready (loop_tbl_req_ready),
      .loop_tbl_rsp       (loop_tbl_rsp),
      .loop_tbl_rsp_valid (loop_tbl_rsp_valid),
      .fe_e1_rd_req       (fe_e1_rd_req),
      .fe_e1_rd_req_valid (fe_e1_rd_req_valid),
      .fe_e1_rd_req_ready (fe_e1_rd_req_ready),
      .fe_e1_rd_rsp       (fe_e1_rd_rsp),
      .fe_e1_rd_rsp_valid (fe_e1_rd_rsp_valid),
      .fe_e5a_rd_req      (fe_e5a_rd_req),
      .fe_e5a_rd_req_valid(fe_e5a_rd_req_valid),
      .fe_e5a_rd_req_ready(fe_e5a_rd_req_ready),
      .fe_e5a_rd_rsp      (fe_e5a_rd_rsp),
      .fe_e5a_rd_rsp_valid(fe_e5a_rd_rsp_valid),
      .prompt             (prompt),
      .prompt_valid       (prompt_valid),
      .meas_rec           (meas_rec),
      .meas_rec_valid     (meas_rec_valid),
      .meas_rec_ready     (meas_rec_ready),
      .pps_stamp          (pps_stamp),
      .pps_phase          (pps_phase),
      .fe_e1_events       (fe_e1_events),
      .fe_e5a_events      (fe_e5a_events),
      .ext_events         (ext_events),
      .corr_events        (corr_events),
      .trk_events         (trk_events),
      .acq_events         (acq_events),
      .meas_events        (meas_events)
  );

  // Assertions
  a_band_pairing :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    (fe_e1_valid == fe_e5a_valid) && (!fe_e1_valid || fe_e1_tick == fe_e5a_tick));

endmodule
