// ---------------------------------------------------------------------------
// top_mp_flow: an E1 channel in double-delta mode under one reflected ray
// enters the multipath set in track, and an E5a channel is handed over from it.
// top_code_commit: a code-slot commit while the channel's reacquisition job
// waits in the acquisition queue.
// ---------------------------------------------------------------------------

// Bit 0 of a measurement record's tap_set byte, the top byte of its last beat
function automatic logic record_multipath(input record_t rec);
  return rec[504];
endfunction

function automatic logic record_is_channel(input record_t rec, input int unsigned chan);
  kg_regs_pkg::kg_meas_rec_t m = meas_record(rec);
  return m.kind == 8'd1 && m.chan == 8'(chan);
endfunction

// Ring records read so far of the channel, and how many of them are in the multipath set
function automatic void count_set(input int unsigned chan, output int unsigned records,
                                  output int unsigned multipath);
  records   = 0;
  multipath = 0;
  foreach (ring_records[0][k]) begin
    if (record_is_channel(ring_records[0][k], chan)) begin
      records++;
      if (record_multipath(ring_records[0][k])) multipath++;
    end
  end
endfunction

task automatic test_mp_flow();
  logic [31:0] data, state;
  int unsigned e1, e5, headers, channels, records, multipath;
  logic [7:0] gen_e5;
  longint unsigned limit;

  load_setup({out_dir, "/setup.txt"});
  e1 = int'(kv("e1_chan"));
  e5 = int'(kv("e5_chan"));
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  wr(KG_TRK_PARAM(4), KG_TRK_P4_STEPUP_WINDOWS(1));
  configure_channel(e1);
  configure_channel(e5);
  ring_start(0, MeasBase, 64, MeasHead, 4, 20_000);
  ring_start(1, PromptBase, 256, PromptHead, 16, 20_000);
  meas_grid_on(1000);
  start_channel(e1);

  step_begin("secondary sync");
  poll_state(e1, TrackSyncedMask, TrackSynced, 200 * 24_000, state);

  // The set shows in the records, which leave kg_meas once their windows are judged
  if (!step_failed) begin
    step_begin("multipath set");
    limit = tb_time + 300 * 24_000;
    do begin
      run_ticks(24_000);
      count_set(e1, records, multipath);
    end while (multipath == 0 && tb_time < limit && tb_time + 30_000 < kv("ticks"));
    if (multipath == 0)
      step_fail($sformatf("no record of channel %0d in the multipath set by tick %0d", e1,
                          tb_time));
  end

  if (!step_failed) begin
    step_begin("records in the multipath set");
    run_ticks(120 * 24_000);
    rd(KG_CHAN_STATE(e1), state);
    check((state & TrackSyncedMask) == TrackSynced, $sformatf(
          "E1 channel %0d left track in the multipath set: state %h", e1, state));
  end

  if (!step_failed) begin
    step_begin("handover");
    chan_state(e5, state);
    gen_e5 = 8'(KG_CHAN_STATE_GEN(state));
    e2e_handover(e5, e1, data);
    note($sformatf("handover to channel %0d from channel %0d in the multipath set: HO_STATUS %h",
                   e5, e1, data));
    if (!ho_done(data, e5)) step_fail($sformatf("HO_STATUS %h", data));
  end
  if (!step_failed) begin
    wait_ticks(2200);
    chan_state(e5, state);
    if (KG_CHAN_STATE_GEN(state) != 32'(gen_e5 + 8'd1) || (state & KG_CHAN_STATE_ACTIVE) == 0)
      step_fail($sformatf("E5a channel %0d after its load: %h", e5, state));
  end
  if (!step_failed) begin
    step_begin("E5a sync and track");
    poll_state(e5, TrackSyncedMask, TrackSynced, 250 * 24_000, state);
  end
  if (!step_failed) begin
    step_begin("records");
    run_ticks(kv("ticks") - tb_time - 2_000);
  end

  ring_service(0);
  ring_service(1);
  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");
  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  check_sequence(1, 0, "prompt ring");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  count_set(e1, records, multipath);
  note($sformatf("last step %s%s, channel %0d: %0d records, %0d in the multipath set",
                 step_name, step_failed ? " (failed)" : "", e1, records, multipath));
endtask

task automatic test_code_commit();
  logic [31:0] data, status, state, word0, result[6];
  logic refused, held;
  int unsigned e1, new_slot, headers, channels, taken;
  logic [7:0] gen_e1;
  longint unsigned limit, fade_start, load_tick;
  int fd;

  load_setup({out_dir, "/setup.txt"});
  e1 = int'(kv("e1_chan"));
  new_slot = int'(kv("new_slot"));
  fade_start = kv("fade", 0);
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  acq_params(16'd0);
  wr(KG_TRK_PARAM(4), KG_TRK_P4_STEPUP_WINDOWS(1));
  // Reacquisition jobs: 4 ms, one round, 2 of 3, threshold 8.0
  wr(KG_TRK_PARAM(6), KG_TRK_P6_DWELL(4) | KG_TRK_P6_ROUNDS(1) | KG_TRK_P6_M(2) | KG_TRK_P6_N(3) |
     KG_TRK_P6_THRESHOLD(16'h0800));
  configure_channel(e1);
  ring_start(0, MeasBase, 64, MeasHead, 4, 20_000);
  ring_start(1, PromptBase, 256, PromptHead, 16, 20_000);
  meas_grid_on(1000);
  start_channel(e1);

  step_begin("secondary sync");
  poll_state(e1, TrackSyncedMask, TrackSynced, 150 * 24_000, state);
  if (step_failed) return;
  chan_state(e1, state);
  gen_e1 = 8'(KG_CHAN_STATE_GEN(state));

  // Two aided host jobs of 16 rounds of 4 ms keep kg_acq busy from the fade on, so the
  // channel's job waits behind them
  step_begin("busy queue");
  wait_tick(fade_start);
  for (int k = 1; k <= 2; k++) begin
    acq_stage(acq_job0(8'(k), 1'b1, 1'b0, 0, 8'd0, new_slot), acq_job1(100, 4, 16, 0, 0), 32'h0,
              16'h0800);
    acq_submit(refused);
    if (refused) step_fail($sformatf("host job %0d refused", k));
  end
  if (step_failed) return;

  step_begin("reacquisition job queued");
  limit = tb_time + 120 * 24_000;
  do begin
    run_ticks(6_000);
    rd(KG_EVENT_COUNT($clog2(KG_ST_TRK_REACQ)), data);
  end while (data == 0 && tb_time < limit);
  if (data == 0) step_fail("no reacquisition within 120 ms of the fade");
  if (step_failed) return;
  run_ticks(2_400);
  rd(acq_window(KG_ACQ_WIN_STATUS), data);
  note($sformatf("tick %0d: acquisition status word %h with the channel in reacquisition",
                 tb_time, data));
  if (!((data & KG_ACQ_WIN_JOB_RUNNING) != 0 && KG_ACQ_WIN_JOB_ID(data) <= 2 &&
        KG_ACQ_WIN_QUEUE_COUNT(data) >= 1))
    step_fail($sformatf("the channel's job does not wait behind a host job: %h", data));
  rd(KG_CHAN_STATE(e1), state);
  if ((state & KG_CHAN_STATE_MASK) != 32'(ChReacq))
    step_fail($sformatf("channel state %h, expected reacquisition", state));
  if (step_failed) return;

  // The commit changes only the code slot of word 0. It reaches the active configuration of a
  // running channel at its next T_I boundary, which must come while the job still waits.
  step_begin("commit while queued");
  word0 = 32'(kv("cfg", e1 * 8));
  word0 = (word0 & ~32'h0000_1F00) | (32'(new_slot) << 8);
  wr(KG_CHAN_SHADOW(e1, 0), word0);
  wr(KG_CHAN_COMMIT(e1), 32'd1);
  limit = tb_time + 40 * 24_000;
  do begin
    run_ticks(1_200);
    rd(KG_CHAN_ACTIVE(e1, 0), data);
  end while (data != word0 && tb_time < limit);
  if (data != word0) step_fail($sformatf("active word 0 still %h 40 ms after the commit", data));
  rd(acq_window(KG_ACQ_WIN_STATUS), status);
  note($sformatf("tick %0d: code slot %0d active, acquisition status word %h", tb_time, new_slot,
                 status));
  if (!((status & KG_ACQ_WIN_JOB_RUNNING) != 0 && KG_ACQ_WIN_JOB_ID(status) <= 2 &&
        KG_ACQ_WIN_QUEUE_COUNT(status) >= 1))
    step_fail($sformatf("the channel's job no longer waits once the commit is active: %h",
                        status));
  if (step_failed) return;

  // Every result in queue order: the two host jobs, then the channel's
  step_begin("results");
  fd = $fopen({out_dir, "/acq_results.txt"}, "w");
  taken = 0;
  limit = tb_time + 250 * 24_000;
  while (taken < 3) begin
    acq_wait_result(limit, held);
    if (!held) break;
    acq_take(result);
    $fwrite(fd, "%h %h %h %h %h %h\n", result[0], result[1], result[2], result[3], result[4],
            result[5]);
    taken++;
  end
  $fclose(fd);
  if (taken < 3) step_fail($sformatf("%0d of 3 results by tick %0d", taken, tb_time));
  if (step_failed) return;
  if (!detected_verified(result[0]))
    step_fail($sformatf("the channel's job was not detected and verified: %h", result[0]));
  if (step_failed) return;

  step_begin("load and track");
  load_tick = longint'(result[5]) + 2048;
  if (tb_time < load_tick + 100) wait_tick(load_tick + 100);
  chan_state(e1, state);
  if (KG_CHAN_STATE_GEN(state) != 32'(gen_e1 + 8'd1) || !chan_active(state))
    step_fail($sformatf("channel state %h after the load tick %0d", state, load_tick));
  if (!step_failed) poll_state(e1, TrackSyncedMask, TrackSynced, 200 * 24_000, state);
  if (!step_failed) begin
    step_begin("records");
    run_ticks(kv("ticks") - tb_time - 2_000);
  end
  rd_expect(KG_CHAN_ACTIVE(e1, 0), word0);

  ring_service(0);
  ring_service(1);
  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");
  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  check_sequence(1, 0, "prompt ring");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  note($sformatf("last step %s%s, %0d headers, %0d channel records", step_name,
                 step_failed ? " (failed)" : "", headers, channels));
endtask
