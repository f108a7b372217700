// ---------------------------------------------------------------------------
// top_e2e, top_e2e_short: aided E1 search that loads an idle channel,
// pull-in, secondary sync, handovers across the E1 secondary-code wrap to an
// idle and to an active E5a channel, E5a tracking, records in host memory
// ---------------------------------------------------------------------------

// Channel state word
task automatic chan_state(input int unsigned chan, output logic [31:0] state);
  rd(KG_CHAN_STATE(chan), state);
endtask

// Handover request, then HO_STATUS until the response is in
task automatic e2e_handover(input int unsigned target, input int unsigned source,
                            output logic [31:0] status);
  longint unsigned limit;
  wr(KG_HO_REQ, KG_HO_REQ_VALUE(target, source));
  limit = tb_time + 24_000;
  do begin
    wait_ticks(200);
    rd(KG_HO_STATUS, status);
  end while ((status & KG_HO_STATUS_DONE) == 0 && tb_time < limit);
endtask

// HO_STATUS of a completed handover to the target
function automatic logic ho_done(input logic [31:0] status, input int unsigned target);
  return (status & KG_HO_STATUS_DONE) != 0 && KG_HO_STATUS_TARGET(status) == target &&
      KG_HO_STATUS_CODE(status) == 0;
endfunction

// First E1 secondary-code wrap at least `lead` ticks ahead, 0 if none
function automatic longint unsigned next_sec_wrap(input longint unsigned lead);
  for (int k = 0; k < 7; k++) begin
    if (kv("sec_wrap", k) >= tb_time + lead) return kv("sec_wrap", k);
  end
  return 0;
endfunction

task automatic e2e_flow();
  logic [31:0] data, state, result[6];
  int unsigned e1, e5, e5_active;
  logic [7:0] gen_e1, gen_e5, gen_active;
  longint unsigned load_tick, wrap, request_tick;
  int signed code_err;
  int signed rate_err;

  load_setup({out_dir, "/setup.txt"});
  e1 = int'(kv("e1_chan"));
  e5 = int'(kv("e5_chan"));
  e5_active = int'(kv("e5_active_chan"));
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);

  // Acquisition: shifts 0, 1, 2, 2, nominal rate, sample delay 23
  wr(KG_ACQ_PARAM(0), KG_ACQ_P0_SHIFT(0, 0) | KG_ACQ_P0_SHIFT(1, 1) | KG_ACQ_P0_SHIFT(2, 2
     ) | KG_ACQ_P0_SHIFT(3, 2));
  wr(KG_ACQ_PARAM(1), 32'd183_072_981);
  wr(KG_ACQ_PARAM(2), KG_ACQ_P2_BATCHES(0));
  wr(KG_ACQ_PARAM(3), KG_ACQ_P3_SAMPLE_DELAY(23));
  // Tracking: one window between T_I steps
  wr(KG_TRK_PARAM(4), KG_TRK_P4_STEPUP_WINDOWS(1));
  configure_channel(e1);
  configure_channel(e5);
  configure_channel(e5_active);
  ring_start(0, MeasBase, 64, MeasHead, 4, 20_000);
  ring_start(1, PromptBase, 256, PromptHead, 16, 20_000);
  meas_grid_on(1000);

  // The E5a channel of the active case runs rough on noise until its handover
  start_rough(e5_active, 32'd1_830_727_680);

  // The load starts the idle E1 channel with the generation read here
  step_begin("acquisition");
  chan_state(e1, state);
  gen_e1 = 8'(KG_CHAN_STATE_GEN(state));
  check((state & KG_CHAN_STATE_ACTIVE) == 0 && gen_e1 == 8'd0, $sformatf(
        "E1 channel before the search: state %h", state));
  wr(KG_ACQ_JOB(0), acq_job0(8'h21, 1'b1, 1'b1, e1, gen_e1, 9));
  wr(KG_ACQ_JOB(1), acq_job1(int'(kv("acq_half")), 4, 1, 2, 3));
  wr(KG_ACQ_JOB(2), 32'(kv("acq_rate")) + 32'd15_000);
  wr(KG_ACQ_JOB(3), 32'h0800);
  wr(KG_ACQ_SUBMIT, 32'h1);
  rd(KG_ACQ_STATUS, data);
  if ((data & KG_ACQ_STATUS_REFUSED) != 0) step_fail("job refused");
  begin
    longint unsigned limit = tb_time + 40 * 24_000;
    do begin
      run_ticks(6000);
      rd(KG_ACQ_STATUS, data);
    end while ((data & KG_ACQ_STATUS_RESULT) == 0 && tb_time < limit);
  end
  if ((data & KG_ACQ_STATUS_RESULT) == 0) step_fail("no result within 40 ms");
  if (step_failed) return;
  for (int k = 0; k < 6; k++) rd(KG_ACQ_RESULT(k), result[k]);
  wr(KG_ACQ_POP, 32'h1);
  code_err = int'(KG_ACQ_RES_HALF_CHIP(result[1])) - int'(kv("acq_half"));
  if (code_err > 4092) code_err -= 8184;
  if (code_err < -4092) code_err += 8184;
  rate_err = int'(result[2] - 32'(kv("acq_rate")));
  note($sformatf(
       "result: %h, half chip %0d (error %0d), rate error %0d, peak %0d, threshold %0d",
       result[0],
       KG_ACQ_RES_HALF_CHIP(
           result[1]
       ),
       code_err,
       rate_err,
       result[3],
       result[4]
       ));
  if ((result[0] & (KG_ACQ_RES_DETECTED | KG_ACQ_RES_VERIFIED)) !=
      (KG_ACQ_RES_DETECTED | KG_ACQ_RES_VERIFIED))
    step_fail($sformatf("not detected and verified: %h", result[0]));
  if (code_err > 2 || code_err < -2)
    step_fail($sformatf("code phase %0d half chips off", code_err));
  if (rate_err > 7_500 || rate_err < -7_500)
    step_fail($sformatf("Doppler %0d units off", rate_err));
  if (step_failed) return;

  step_begin("load");
  load_tick = longint'(result[5]) + 2048;
  if (tb_time + 100 < load_tick) begin
    wait_tick(load_tick - 100);
    chan_state(e1, state);
    if ((state & KG_CHAN_STATE_ACTIVE) != 0)
      step_fail($sformatf("E1 channel active before the load tick: %h", state));
  end
  wait_tick(load_tick + 100);
  chan_state(e1, state);
  if (KG_CHAN_STATE_GEN(state) != 32'(gen_e1 + 8'd1) || (state & KG_CHAN_STATE_ACTIVE) == 0)
    step_fail($sformatf("state after the load tick: %h", state));
  if (step_failed) return;

  step_begin("pull-in");
  poll_state(e1, KG_CHAN_STATE_PHASE_LOCK, KG_CHAN_STATE_PHASE_LOCK, kv_or(
             "pullin_ticks", 250 * 24_000), state, 8);
  if (step_failed) return;
  rd(KG_CHAN_CN0_SLIPS(e1), data);
  note($sformatf("E1 phase lock, C/N0 %0d/256 dB-Hz, state %h", KG_CHAN_CN0(data), state));

  step_begin("secondary sync");
  poll_state(e1, TrackSyncedMask, TrackSynced, 200 * 24_000, state);
  if (step_failed) return;
  rd(KG_STATUS, data);
  check((data & KG_ST_TRK_SYNC) != 0, "sync status bit not set");

  // The first handover probes the source about 1,200 ticks before the E1
  // secondary code wraps, so its extrapolation to n1 crosses the wrap
  step_begin("handover");
  chan_state(e5, state);
  gen_e5 = 8'(KG_CHAN_STATE_GEN(state));
  if ((state & KG_CHAN_STATE_ACTIVE) != 0)
    step_fail($sformatf("E5a channel %0d active before its handover: %h", e5, state));
  chan_state(e5_active, state);
  gen_active = 8'(KG_CHAN_STATE_GEN(state));
  if ((state & KG_CHAN_STATE_ACTIVE) == 0)
    step_fail($sformatf("E5a channel %0d idle before its handover", e5_active));
  wrap = next_sec_wrap(4_000);
  if (wrap == 0) step_fail("no secondary-code wrap left in the samples");
  if (step_failed) return;
  while (tb_time + 14_000 < wrap - 1_264) run_ticks(12_000);
  wait_tick(wrap - 1_264);
  request_tick = tb_time;
  e2e_handover(e5, e1, data);
  note($sformatf(
       "handover to idle channel %0d requested at tick %0d, wrap at %0d: HO_STATUS %h",
       e5,
       request_tick,
       wrap,
       data
       ));
  if (!ho_done(data, e5)) step_fail($sformatf("HO_STATUS %h", data));
  e2e_handover(e5_active, e1, data);
  note($sformatf("handover to active channel %0d: HO_STATUS %h", e5_active, data));
  if (!ho_done(data, e5_active)) step_fail($sformatf("HO_STATUS %h", data));
  if (step_failed) return;
  wait_ticks(2200);
  chan_state(e5, state);
  if (KG_CHAN_STATE_GEN(state) != 32'(gen_e5 + 8'd1) || (state & KG_CHAN_STATE_ACTIVE) == 0)
    step_fail($sformatf("E5a channel %0d after its load: %h", e5, state));
  chan_state(e5_active, state);
  if (KG_CHAN_STATE_GEN(state) != 32'(gen_active + 8'd1) || (state & KG_CHAN_STATE_ACTIVE) == 0)
    step_fail($sformatf("E5a channel %0d after its load: %h", e5_active, state));
  if (step_failed) return;

  step_begin("E5a phase lock");
  poll_state(e5, KG_CHAN_STATE_PHASE_LOCK, KG_CHAN_STATE_PHASE_LOCK, 150 * 24_000, state, 8);
  if (step_failed) return;
  rd(KG_CHAN_CN0_SLIPS(e5), data);
  note($sformatf("E5a phase lock, C/N0 %0d/256 dB-Hz, state %h", KG_CHAN_CN0(data), state));

  step_begin("E5a sync and track");
  poll_state(e5, TrackSyncedMask, TrackSynced, 200 * 24_000, state);
  if (step_failed) return;
  poll_state(e5_active, TrackSyncedMask, TrackSynced, 50 * 24_000, state);
  if (step_failed) return;
  step_begin("records");
  run_ticks(kv_or("records_ticks", 25 * 24_000));
endtask

task automatic test_e2e();
  int unsigned headers, channels;
  e2e_flow();
  check(u_corner.seen("sec_handover"), "no handover load across a secondary period");
  ring_service(0);
  ring_service(1);
  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");
  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  check_sequence(1, 0, "prompt ring");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  note($sformatf(
       "last step %s%s, %0d prompt records, %0d headers, %0d channel records",
       step_name,
       step_failed ? " (failed)" : "",
       ring_records[1].size(),
       headers,
       channels
       ));
endtask
