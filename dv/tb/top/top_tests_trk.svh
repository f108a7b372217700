// Top-level tracking scenarios, included in tb_top

// Event counter of one STATUS bit
task automatic read_event(input logic [31:0] status_bit, output logic [31:0] count);
  rd(KG_EVENT_COUNT($clog2(status_bit)), count);
endtask

// ---------------------------------------------------------------------------
// top_loop_latency and top_latency_small: every channel tracks the same E5a
// signal from the same state, so all of them dump in the same tick each
// millisecond and their loop updates share one apply tick
// ---------------------------------------------------------------------------

task automatic test_loop_latency();
  logic [31:0] data, late, overrun, corr_stale, trk_stale, reacq;
  logic [31:0] drop_full[2], drop_fifo[2];
  longint unsigned snap_tick, active;
  int unsigned headers, channels;

  load_setup({out_dir, "/setup.txt"});
  snap_tick = kv("snap_tick");
  check(kv("channels") == NumChan, $sformatf(
        "set-up for %0d channels, configuration has %0d", kv("channels"), NumChan));
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  for (int c = 0; c < NumChan; c++) configure_channel(c);
  ring_start(0, MeasBase, 256, MeasHead, 1, 0);
  ring_start(1, PromptBase, 512, PromptHead, 1, 0);

  // The grid starts at the tick GRID_EN is seen, a few ticks after this
  // point, so the epoch lands a few ticks after the fourth dump's apply tick
  meas_grid_on(int'(snap_tick - tb_time));
  for (int c = 0; c < NumChan; c++) start_channel(c);
  wait_tick(kv("start_tick", 0) + 25);
  rd(KG_CHAN_ACTIVE_LO, data);
  active = data;
  rd(KG_CHAN_ACTIVE_HI, data);
  active |= longint'(data) << 32;
  check(active == ({64{1'b1}} >> (64 - NumChan)), $sformatf(
        "CHAN_ACTIVE %h after the starts", active));

  if (setup_kv.exists("restart_tick.0")) begin
    run_ticks(kv("restart_tick") - 12_000 - tb_time);
    for (int k = 0; k < 7; k++) wr(KG_CMD_WORD(k), 32'(kv("restart", k)));
    wr(KG_CMD_APPLY_TICK, 32'(kv("restart_tick")));
    for (int c = 0; c < NumChan; c++) wr(KG_CMD_ISSUE, KG_CMD_ISSUE_CHAN(c) | KG_CMD_ISSUE_TIMED);
    check(tb_time + 64 < kv("restart_tick"), "restart issued late");
  end
  run_ticks(kv("ticks") - tb_time - 200);
  ring_service(0);
  ring_service(1);
  check(u_corner.seen("all_slots_dump"), "no tick with every channel dumping");
  if (setup_kv.exists("restart_tick.0"))
    check(u_corner.seen("nco_epoch") && u_corner.seen("doppler_zero"), "corner cases missing");

  read_event(KG_ST_CORR_LATE_CMD, late);
  read_event(KG_ST_CORR_OVERRUN, overrun);
  read_event(KG_ST_CORR_STALE_DROP, corr_stale);
  read_event(KG_ST_TRK_STALE_DROP, trk_stale);
  read_event(KG_ST_TRK_REACQ, reacq);
  for (int r = 0; r < 2; r++) begin
    rd(KG_RING_DROP_FULL(r), drop_full[r]);
    rd(KG_RING_DROP_FIFO(r), drop_fifo[r]);
    check(drop_full[r] == 0 && drop_fifo[r] == 0, $sformatf(
          "ring %0d dropped %0d records (full) and %0d (FIFO)", r, drop_full[r], drop_fifo[r]));
  end
  check(late == 0, $sformatf("%0d late commands", late));
  check(overrun == 0, $sformatf("%0d holding register overruns", overrun));
  // A restart makes the one dump of the old generation still in the pipeline stale
  check(corr_stale + trk_stale <= (setup_kv.exists("restart_tick.0") ? NumChan : 0), $sformatf(
        "stale drops: %0d at the engines, %0d in the pipeline", corr_stale, trk_stale));
  check(reacq == 0, $sformatf("%0d reacquisitions", reacq));

  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");
  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  check_sequence(1, 0, "prompt ring");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  check(headers >= 1 && channels == headers * NumChan, $sformatf(
        "%0d headers and %0d channel records", headers, channels));

  // A command that reaches its slot after its apply tick is applied at once
  // and counted, so with no late count every update applied at dump + 2,048
  note($sformatf(
       "%0d prompt records, %0d headers, %0d channel records, late commands %0d",
       ring_records[1].size(),
       headers,
       channels,
       late
       ));
  if (late == 0) note("dump to apply: 2048 ticks (85.33 us) for every loop update, against 100 us");
endtask

// ---------------------------------------------------------------------------
// top_side_peak: two E1 channels start with their code half a chip ahead of
// and behind a 40 dB-Hz signal, so each prompt sits on a BOC(1,1) side peak
// ---------------------------------------------------------------------------

task automatic test_side_peak();
  logic [31:0] data, state, reacq, lock_lost;
  int unsigned chans[2];
  int unsigned headers, channels;
  kg_chan_state_e last_state[2];

  load_setup({out_dir, "/setup.txt"});
  chans[0] = int'(kv("side_chan", 0));
  chans[1] = int'(kv("side_chan", 1));
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  foreach (chans[k]) configure_channel(chans[k]);
  ring_start(0, MeasBase, 64, MeasHead, 4, 20_000);
  ring_start(1, PromptBase, 256, PromptHead, 16, 20_000);
  meas_grid_on(1000);
  foreach (chans[k]) start_channel(chans[k]);
  wait_tick(kv("start_tick", chans[0]) + 25);

  // Poll both channels every 0.5 ms: never in reacquisition, never a new
  // generation, and never idle again once the first window has left idle
  last_state = '{default: ChIdle};
  while (tb_time + 12_200 < kv(
      "ticks"
  )) begin
    run_ticks(12_000);
    foreach (chans[k]) begin
      kg_chan_state_e now_state;
      rd(KG_CHAN_STATE(chans[k]), state);
      now_state = kg_chan_state_e'(state & KG_CHAN_STATE_MASK);
      check((state & KG_CHAN_STATE_ACTIVE) != 0 && KG_CHAN_STATE_GEN(state
            ) == 1 && now_state != ChReacq && !(now_state == ChIdle && last_state[k] != ChIdle),
            $sformatf("channel %0d state %h", chans[k], state));
      if (now_state != last_state[k])
        note($sformatf("channel %0d state %0d at tick %0d", chans[k], now_state, tb_time));
      last_state[k] = now_state;
    end
  end
  ring_service(0);
  ring_service(1);

  read_event(KG_ST_TRK_REACQ, reacq);
  read_event(KG_ST_TRK_LOCK_LOST, lock_lost);
  check(reacq == 0, $sformatf("%0d reacquisitions", reacq));
  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");
  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  check_sequence(1, 0, "prompt ring");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  note($sformatf(
       "%0d prompt records, %0d channel records, lock lost %0d, final states %0d and %0d",
       ring_records[1].size(),
       channels,
       lock_lost,
       last_state[0],
       last_state[1]
       ));
endtask
