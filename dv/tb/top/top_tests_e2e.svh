// ---------------------------------------------------------------------------
// top_e2e, top_e2e_short: aided E1 search that loads an idle channel,
// pull-in, secondary sync, handovers across the E1 secondary-code wrap to an
// idle and to an active E5a channel, E5a tracking, records in host memory
// ---------------------------------------------------------------------------

// Channel state word
task automatic chan_state(input int unsigned chan, output logic [31:0] state);
  rd(32'h2000 + 32'h40 * chan + 32'h20, state);
endtask

// Handover request, then HO_STATUS until the response is in
task automatic e2e_handover(input int unsigned target, input int unsigned source,
                            output logic [31:0] status);
  longint unsigned limit;
  wr(32'h3040, target | (source << 8));
  limit = tb_time + 24_000;
  do begin
    wait_ticks(200);
    rd(32'h3044, status);
  end while (!status[31] && tb_time < limit);
endtask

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
  reset_with_waiting_access(32'h010, 32'h0, 32'h000, data);
  start_adc(out_dir);
  load_code_memory(1'b0);

  // Acquisition: shifts 0, 1, 2, 2, nominal rate, sample delay 23
  wr(32'h180, 32'h0202_0100);
  wr(32'h184, 32'd183_072_981);
  wr(32'h188, 32'h0);
  wr(32'h18C, 32'd23);
  // Tracking: one window between T_I steps
  wr(32'h150, 32'h0001_0000);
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
  gen_e1 = state[23:16];
  check(!state[15] && gen_e1 == 8'd0, $sformatf("E1 channel before the search: state %h", state));
  wr(32'h3080, 32'h21 | (1 << 8) | (1 << 9) | (e1 << 10) | (32'(gen_e1) << 16) | (9 << 24));
  wr(32'h3084, 32'(kv("acq_half")) | (3 << 16) | (0 << 20) | (2 << 24) | (3 << 28));
  wr(32'h3088, 32'(kv("acq_rate")) + 32'd15_000);
  wr(32'h308C, 32'h0800);
  wr(32'h3090, 32'h1);
  rd(32'h3094, data);
  if (data[0]) step_fail("job refused");
  begin
    longint unsigned limit = tb_time + 40 * 24_000;
    do begin
      run_ticks(6000);
      rd(32'h3094, data);
    end while (!data[1] && tb_time < limit);
  end
  if (!data[1]) step_fail("no result within 40 ms");
  if (step_failed) return;
  for (int k = 0; k < 6; k++) rd(32'h30A0 + 4 * k, result[k]);
  wr(32'h30B8, 32'h1);
  code_err = int'(result[1][13:0]) - int'(kv("acq_half"));
  if (code_err > 4092) code_err -= 8184;
  if (code_err < -4092) code_err += 8184;
  rate_err = int'(result[2] - 32'(kv("acq_rate")));
  note($sformatf(
       "result: %h, half chip %0d (error %0d), rate error %0d, peak %0d, threshold %0d",
       result[0],
       result[1][13:0],
       code_err,
       rate_err,
       result[3],
       result[4]
       ));
  if (!(result[0][0] && result[0][1]))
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
    if (state[15]) step_fail($sformatf("E1 channel active before the load tick: %h", state));
  end
  wait_tick(load_tick + 100);
  chan_state(e1, state);
  if (state[23:16] != gen_e1 + 8'd1 || !state[15])
    step_fail($sformatf("state after the load tick: %h", state));
  if (step_failed) return;

  step_begin("pull-in");
  poll_state(e1, 32'h10, 32'h10, kv_or("pullin_ticks", 250 * 24_000), state, 8);
  if (step_failed) return;
  rd(32'h2000 + 32'h40 * e1 + 32'h24, data);
  note($sformatf("E1 phase lock, C/N0 %0d/256 dB-Hz, state %h", data[15:0], state));

  step_begin("secondary sync");
  poll_state(e1, 32'h0F, 32'h0B, 200 * 24_000, state);
  if (step_failed) return;
  rd(32'h00C, data);
  check(data[13], "sync status bit not set");

  // The first handover probes the source about 1,200 ticks before the E1
  // secondary code wraps, so its extrapolation to n1 crosses the wrap
  step_begin("handover");
  chan_state(e5, state);
  gen_e5 = state[23:16];
  if (state[15]) step_fail($sformatf("E5a channel %0d active before its handover: %h", e5, state));
  chan_state(e5_active, state);
  gen_active = state[23:16];
  if (!state[15]) step_fail($sformatf("E5a channel %0d idle before its handover", e5_active));
  wrap = next_sec_wrap(4_000);
  if (wrap == 0) step_fail("no secondary-code wrap left in the samples");
  if (step_failed) return;
  while (tb_time + 14_000 < wrap - 1_264) run_ticks(12_000);
  wait_tick(wrap - 1_264);
  request_tick = tb_time;
  e2e_handover(e5, e1, data);
  note($sformatf("handover to idle channel %0d requested at tick %0d, wrap at %0d: HO_STATUS %h",
                 e5, request_tick, wrap, data));
  if (!(data[31] && data[13:8] == 6'(e5) && data[1:0] == 2'd0))
    step_fail($sformatf("HO_STATUS %h", data));
  e2e_handover(e5_active, e1, data);
  note($sformatf("handover to active channel %0d: HO_STATUS %h", e5_active, data));
  if (!(data[31] && data[13:8] == 6'(e5_active) && data[1:0] == 2'd0))
    step_fail($sformatf("HO_STATUS %h", data));
  if (step_failed) return;
  wait_ticks(2200);
  chan_state(e5, state);
  if (state[23:16] != gen_e5 + 8'd1 || !state[15])
    step_fail($sformatf("E5a channel %0d after its load: %h", e5, state));
  chan_state(e5_active, state);
  if (state[23:16] != gen_active + 8'd1 || !state[15])
    step_fail($sformatf("E5a channel %0d after its load: %h", e5_active, state));
  if (step_failed) return;

  step_begin("E5a phase lock");
  poll_state(e5, 32'h10, 32'h10, 150 * 24_000, state, 8);
  if (step_failed) return;
  rd(32'h2000 + 32'h40 * e5 + 32'h24, data);
  note($sformatf("E5a phase lock, C/N0 %0d/256 dB-Hz, state %h", data[15:0], state));

  step_begin("E5a sync and track");
  poll_state(e5, 32'h0F, 32'h0B, 200 * 24_000, state);
  if (step_failed) return;
  poll_state(e5_active, 32'h0F, 32'h0B, 50 * 24_000, state);
  if (step_failed) return;
  step_begin("records");
  run_ticks(kv_or("records_ticks", 25 * 24_000));
endtask

task automatic test_e2e();
  int unsigned headers, channels;
  e2e_flow();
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
