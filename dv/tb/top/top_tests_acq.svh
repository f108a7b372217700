// Acquisition scenarios of the top-level tests, included in tb_top

localparam logic [31:0] AcqNominalRate = 32'd183_072_981;

// Acquisition parameters: shifts 0, 1, 2, 2, nominal code rate, sample delay 23
task automatic acq_params(input logic [15:0] batches);
  wr(KG_ACQ_PARAM(0), KG_ACQ_P0_SHIFT(0, 0) | KG_ACQ_P0_SHIFT(1, 1) | KG_ACQ_P0_SHIFT(2, 2
     ) | KG_ACQ_P0_SHIFT(3, 2));
  wr(KG_ACQ_PARAM(1), AcqNominalRate);
  wr(KG_ACQ_PARAM(2), KG_ACQ_P2_BATCHES(batches));
  wr(KG_ACQ_PARAM(3), KG_ACQ_P3_SAMPLE_DELAY(23));
endtask

// Word of the acquisition map window
function automatic logic [31:0] acq_window(input logic [31:0] word);
  return KG_WIN_WORD(KG_WIN_ACQ_MAP, word);
endfunction

function automatic logic chan_active(input logic [31:0] state);
  return (state & KG_CHAN_STATE_ACTIVE) != 0;
endfunction

function automatic logic detected_verified(input logic [31:0] result0);
  return (result0 & KG_ACQ_RES_DETECTED) != 0 && (result0 & KG_ACQ_RES_VERIFIED) != 0;
endfunction

task automatic acq_stage(input logic [31:0] job0, input logic [31:0] job1, input logic [31:0] rate,
                         input logic [15:0] mult);
  wr(KG_ACQ_JOB(0), job0);
  wr(KG_ACQ_JOB(1), job1);
  wr(KG_ACQ_JOB(2), rate);
  wr(KG_ACQ_JOB(3), 32'(mult));
endtask

// Submit the staged job and return bit 0 of ACQ_STATUS
task automatic acq_submit(output logic refused);
  logic [31:0] status;
  wr(KG_ACQ_SUBMIT, 32'h1);
  rd(KG_ACQ_STATUS, status);
  refused = (status & KG_ACQ_STATUS_REFUSED) != 0;
endtask

// Oldest result from ACQ_RESULT0 to ACQ_RESULT5, then popped
task automatic acq_take(output logic [31:0] result[6]);
  for (int k = 0; k < 6; k++) rd(KG_ACQ_RESULT(k), result[k]);
  wr(KG_ACQ_POP, 32'h1);
endtask

// Waits until a result is held, polling every 0.25 ms up to the given tick
task automatic acq_wait_result(input longint unsigned limit, output logic held);
  logic [31:0] status;
  do begin
    run_ticks(6000, 1'b0);
    rd(KG_ACQ_STATUS, status);
  end while ((status & KG_ACQ_STATUS_RESULT) == 0 && tb_time < limit);
  held = (status & KG_ACQ_STATUS_RESULT) != 0;
endtask

// ---------------------------------------------------------------------------
// top_acq_cold: cold E1 search over four batches, 2-of-3 verification and the
// load of channel 2. The checker compares the result with the truth.
// ---------------------------------------------------------------------------

task automatic test_acq_cold();
  logic [31:0] data, state, result[6], window[5];
  logic refused, held;
  int unsigned e1;
  logic [7:0] gen;
  longint unsigned submit_tick, load_tick;
  int fd;

  load_setup({out_dir, "/setup.txt"});
  e1 = int'(kv("e1_chan"));
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  acq_params(16'(kv("acq_batches")));
  configure_channel(e1);

  // The load needs an active channel, so the channel is started rough first
  step_begin("rough start");
  start_rough(e1, AcqNominalRate);
  wait_ticks(2100);
  rd(KG_CHAN_STATE(e1), state);
  gen = 8'(KG_CHAN_STATE_GEN(state));
  check(chan_active(state) && gen == 8'd1, $sformatf("rough start: state %h", state));

  // Cold, 1 ms by 16 rounds, 2 of 3, threshold 2.5 times the mean
  step_begin("cold search");
  acq_stage(acq_job0(8'h31, 1'b0, 1'b1, e1, gen, 9), acq_job1(int'(kv("acq_c0")), 1, 16, 2, 3),
            32'h0, 16'h0280);
  acq_submit(refused);
  submit_tick = tb_time;
  if (refused) step_fail("job refused");
  acq_wait_result(kv("ticks") - 30 * 24_000, held);
  if (!held) step_fail("no result before the last 30 ms of samples");
  if (step_failed) return;
  acq_take(result);
  for (int k = 0; k < 5; k++) rd(acq_window(KG_ACQ_WIN_RESULT(k)), window[k]);
  note($sformatf(
       "result %h, half chip %0d, rate %0d, peak %0d, threshold %0d, tick %0d (submitted %0d)",
       result[0],
       KG_ACQ_RES_HALF_CHIP(
           result[1]
       ),
       int'(result[2]),
       result[3],
       result[4],
       result[5],
       submit_tick
       ));
  fd = $fopen({out_dir, "/acq_result.txt"}, "w");
  $fwrite(fd, "%0d %h %h %h %h %h %h\n", submit_tick, result[0], result[1], result[2], result[3],
          result[4], result[5]);
  $fclose(fd);

  // Result registers against the job and the unit's own result words
  if (!detected_verified(result[0]))
    step_fail($sformatf("not detected and verified: %h", result[0]));
  check(KG_ACQ_RES_ID(result[0]) == 'h31 && KG_ACQ_RES_GEN(result[0]) == gen && KG_ACQ_RES_CHAN(
        result[0]) == e1, $sformatf("ACQ_RESULT0 %h: id, generation or channel", result[0]));
  check(KG_ACQ_WIN_RES_ID(window[0]
        ) == 'h31 && ((window[0] & KG_ACQ_WIN_RES_DETECTED) != 0) ==
            ((result[0] & KG_ACQ_RES_DETECTED) != 0) && ((window[0] & KG_ACQ_WIN_RES_VERIFIED) != 0)
            == ((result[0] & KG_ACQ_RES_VERIFIED) != 0) && KG_ACQ_WIN_RES_CHAN(
        window[0]) == e1 && KG_ACQ_WIN_RES_GEN(window[0]) == gen, $sformatf(
        "window result word 0 %h against ACQ_RESULT0 %h", window[0], result[0]));
  check(KG_ACQ_RES_HALF_CHIP(window[1]) == KG_ACQ_RES_HALF_CHIP(result[1]
        ) && window[2] == result[2] && KG_ACQ_RES_PEAK(window[3]) == KG_ACQ_RES_PEAK(result[3]
        ) && window[4] == result[5],
        "window result words 1 to 4 differ from ACQ_RESULT1 to ACQ_RESULT5");
  rd(KG_STATUS, data);
  check((data & KG_ST_ACQ_JOB_DONE) != 0 && (data & KG_ST_ACQ_LOAD_DROPPED) == 0, $sformatf(
        "STATUS %h: job done or load dropped", data));
  if (step_failed) return;

  // The load applies 2,048 ticks after the result
  step_begin("load");
  load_tick = longint'(result[5]) + 2048;
  wait_tick(load_tick + 100);
  rd(KG_CHAN_STATE(e1), state);
  if (!(chan_active(state) && KG_CHAN_STATE_GEN(state) == 32'(gen + 8'd1)))
    step_fail($sformatf("state after the load tick: %h", state));
  if (step_failed) return;

  // Five 4 ms windows later the channel pulls in on the signal
  step_begin("running");
  run_ticks(20 * 24_000, 1'b0);
  rd(KG_CHAN_STATE(e1), state);
  rd(KG_CHAN_CN0_SLIPS(e1), data);
  note($sformatf("state %h, C/N0 %0d/256 dB-Hz", state, KG_CHAN_CN0(data)));
  if (!(chan_active(
          state
      ) && KG_CHAN_STATE_GEN(
          state
      ) == 32'(gen + 8'd1) && (state & KG_CHAN_STATE_MASK) == 32'(ChPullIn)))
    step_fail($sformatf("state 20 ms after the load: %h", state));
  if (KG_CHAN_CN0(data) < 5120)
    step_fail($sformatf("C/N0 %0d/256 dB-Hz below cn0_lock", KG_CHAN_CN0(data)));
endtask

// ---------------------------------------------------------------------------
// top_acq_cold_full: cold search of the whole E1 code over +/-5 kHz at 256
// lanes with the satellite in the last batch, then the load. The testbench
// counts the dwells from the dwell start count at 0x1005, which changes with
// every dwell, and records the result's tick against the submission.
// ---------------------------------------------------------------------------

task automatic test_acq_cold_full();
  logic [31:0] data, state, status, start_count, result[6];
  logic refused;
  int unsigned e1, dwells;
  logic [7:0] gen;
  longint unsigned submit_tick, load_tick;
  int fd;

  load_setup({out_dir, "/setup.txt"});
  e1 = int'(kv("e1_chan"));
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  acq_params(16'(kv("acq_batches")));
  configure_channel(e1);

  step_begin("rough start");
  start_rough(e1, AcqNominalRate);
  wait_ticks(2100);
  rd(KG_CHAN_STATE(e1), state);
  gen = 8'(KG_CHAN_STATE_GEN(state));
  check(chan_active(state) && gen == 8'd1, $sformatf("rough start: state %h", state));

  // Cold, centre 0 Hz, 1 ms by R rounds, 2 of 3, threshold multiplier from the set-up
  step_begin("cold search of the whole code");
  rd(acq_window(KG_ACQ_WIN_DWELL_START), start_count);
  acq_stage(acq_job0(8'h32, 1'b0, 1'b1, e1, gen, 9), acq_job1(
            int'(kv("acq_c0")), 1, int'(kv("acq_rounds")), 2, 3), 32'h0, 16'(kv("acq_mult")));
  acq_submit(refused);
  submit_tick = tb_time;
  if (refused) step_fail("job refused");
  dwells = 0;
  do begin
    run_ticks(6000, 1'b0);
    rd(acq_window(KG_ACQ_WIN_DWELL_START), data);
    if (data != start_count) dwells++;
    start_count = data;
    rd(KG_ACQ_STATUS, status);
  end while ((status & KG_ACQ_STATUS_RESULT) == 0 && tb_time < kv(
      "ticks"
  ) - 3 * 24_000);
  if ((status & KG_ACQ_STATUS_RESULT) == 0) step_fail("no result before the last 3 ms of samples");
  if (step_failed) return;
  acq_take(result);
  note($sformatf(
       "result %h, half chip %0d, rate %0d, peak %0d, threshold %0d, tick %0d (submitted %0d), %0d dwells",
       result[0],
       KG_ACQ_RES_HALF_CHIP(
           result[1]
       ),
       int'(result[2]),
       result[3],
       result[4],
       result[5],
       submit_tick,
       dwells
       ));
  fd = $fopen({out_dir, "/acq_result.txt"}, "w");
  $fwrite(fd, "%0d %h %h %h %h %h %h %0d\n", submit_tick, result[0], result[1], result[2],
          result[3], result[4], result[5], dwells);
  $fclose(fd);
  if (!detected_verified(result[0]))
    step_fail($sformatf("not detected and verified: %h", result[0]));
  if (step_failed) return;

  step_begin("load");
  load_tick = longint'(result[5]) + 2048;
  wait_tick(load_tick + 100);
  rd(KG_CHAN_STATE(e1), state);
  if (!(chan_active(state) && KG_CHAN_STATE_GEN(state) == 32'(gen + 8'd1)))
    step_fail($sformatf("state after the load tick: %h", state));
endtask

// ---------------------------------------------------------------------------
// top_acq_refuse and top_acq_queue: a running job and eight waiting host jobs
// fill the queue, and a tenth submit is refused. In top_acq_queue both
// channels reach reacquisition at the pull-in limit while the queue is full,
// so the E1 channel's job waits and must run after the host jobs, and the
// E5a channel must raise no job.
// ---------------------------------------------------------------------------

task automatic test_acq_queue(input logic reacq);
  logic [31:0] data, status, state, job_word, result[6];
  logic refused, held;
  int unsigned e1, e5, expected, taken;
  longint unsigned limit;
  int fd;

  load_setup({out_dir, "/setup.txt"});
  e1 = int'(kv("e1_chan"));
  e5 = int'(kv("e5_chan"));
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  acq_params(16'd0);

  if (reacq) begin
    // Pull-in limit 100 ms. Reacquisition jobs: 1 ms, one round, 1 of 1, 8.0
    wr(KG_TRK_PARAM(3), KG_TRK_P3_PULLIN_LIMIT(1));
    job_word = KG_TRK_P6_DWELL(1) | KG_TRK_P6_ROUNDS(1) | KG_TRK_P6_M(1) | KG_TRK_P6_N(1);
    wr(KG_TRK_PARAM(6), job_word | KG_TRK_P6_THRESHOLD(16'h0800));
    configure_channel(e1);
    configure_channel(e5);
    start_channel(e1);
    start_channel(e5);
    wait_tick(60 * 24_000);
  end

  // Job 1 runs (4 ms by 16 rounds, or 1 ms by 4), jobs 2 to 9 wait, 10 is refused
  step_begin("fill");
  for (int k = 1; k <= 10; k++) begin
    logic [31:0] job1 = acq_job1(100, 1, 1, 0, 0);
    if (k == 1) job1 = reacq ? acq_job1(100, 4, 16, 0, 0) : acq_job1(100, 1, 4, 0, 0);
    acq_stage(acq_job0(8'(k), 1'b1, 1'b0, 0, 8'd0, 9), job1, 32'h0, 16'h0800);
    acq_submit(refused);
    if (refused != (k == 10))
      step_fail($sformatf("submit %0d: ACQ_STATUS bit 0 is %0d", k, refused));
  end
  rd(acq_window(KG_ACQ_WIN_STATUS), data);
  note($sformatf("acquisition status word %h after the fill", data));
  if (!(KG_ACQ_WIN_QUEUE_COUNT(
          data
      ) == 8 && KG_ACQ_WIN_JOB_ID(
          data
      ) == 1 && (data & KG_ACQ_WIN_JOB_RUNNING) != 0))
    step_fail($sformatf("queue count, running id or running bit: %h", data));
  rd(KG_STATUS, status);
  check((status & KG_ST_ACQ_QUEUE_FULL) != 0, $sformatf("STATUS %h: queue full not set", status));
  rd_expect(KG_EVENT_COUNT($clog2(KG_ST_ACQ_QUEUE_FULL)), 32'd1);

  // Both channels reach the pull-in limit behind job 1
  if (reacq) begin
    step_begin("reacquisition while full");
    limit = 125 * 24_000;
    do begin
      run_ticks(12_000, 1'b0);
      rd(KG_EVENT_COUNT($clog2(KG_ST_TRK_REACQ)), data);
    end while (data < 2 && tb_time < limit);
    rd(KG_CHAN_STATE(e1), state);
    if ((state & KG_CHAN_STATE_MASK) != 32'(ChReacq))
      step_fail($sformatf("E1 channel state %h", state));
    rd(KG_CHAN_STATE(e5), state);
    if ((state & KG_CHAN_STATE_MASK) != 32'(ChReacq))
      step_fail($sformatf("E5a channel state %h", state));
    check(data == 2, $sformatf("%0d reacquisition events, expected 2", data));
    run_ticks(24_000, 1'b0);
    rd(acq_window(KG_ACQ_WIN_STATUS), data);
    rd(KG_ACQ_STATUS, status);
    note($sformatf("tick %0d: status word %h, ACQ_STATUS %h", tb_time, data, status));
    if (!(KG_ACQ_WIN_QUEUE_COUNT(
            data
        ) == 8 && KG_ACQ_WIN_JOB_ID(
            data
        ) == 1 && (status & KG_ACQ_STATUS_RESULT) == 0))
      step_fail($sformatf("status word %h, ACQ_STATUS %h", data, status));
  end

  // Drain: every result in queue order, popped as it comes
  step_begin("drain");
  expected = reacq ? 10 : 9;
  taken = 0;
  fd = $fopen({out_dir, "/acq_results.txt"}, "w");
  limit = kv("ticks") - 3 * 24_000;
  while (taken < expected) begin
    acq_wait_result(limit, held);
    if (!held) break;
    acq_take(result);
    $fwrite(fd, "%h %h %h %h %h %h\n", result[0], result[1], result[2], result[3], result[4],
            result[5]);
    taken++;
  end
  if (taken < expected)
    step_fail($sformatf("%0d of %0d results by tick %0d", taken, expected, tb_time));

  // Nothing more arrives, in particular no job of the E5a channel
  run_ticks(2 * 24_000, 1'b0);
  rd(KG_ACQ_STATUS, status);
  while ((status & KG_ACQ_STATUS_RESULT) != 0) begin
    acq_take(result);
    $fwrite(fd, "%h %h %h %h %h %h\n", result[0], result[1], result[2], result[3], result[4],
            result[5]);
    rd(KG_ACQ_STATUS, status);
  end
  $fclose(fd);
  rd(acq_window(KG_ACQ_WIN_STATUS), data);
  check(KG_ACQ_WIN_QUEUE_COUNT(data) == 0 && (data & KG_ACQ_WIN_JOB_RUNNING) == 0, $sformatf(
        "queue not empty at the end: %h", data));
  rd(KG_STATUS, status);
  note($sformatf("STATUS %h after the drain", status));
  if (reacq) begin
    check((status & KG_ST_ACQ_LOAD_DROPPED) != 0,
          "reacquisition job not verified, but no load-dropped event");
    check((status & KG_ST_HANDOVER_DONE) == 0, "handover response without a synced partner");
    rd_expect(KG_EVENT_COUNT($clog2(KG_ST_TRK_REACQ)), 32'd2);
  end
endtask
