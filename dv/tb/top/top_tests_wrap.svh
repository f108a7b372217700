// ---------------------------------------------------------------------------
// top_wrap_still: untimed host starts over runs that sit beyond the E1 code at
// code rate zero. Each channel's first run never carries, so it never dumps,
// and the second start must still apply at its tick.
// ---------------------------------------------------------------------------

// State word of a started channel that has not dumped: active, generation 1
localparam logic [31:0] WrapFirstRunState = 32'h0001_8000;

// Ticks from a second start's apply tick to the state word reads around it.
// The engines take sample n about 22 ticks after tick n, so the read before
// must be answered before then and the read after comes well after it.
localparam int unsigned WrapReadBefore = 30;
localparam int unsigned WrapReadAfter = 60;

typedef enum int {
  WrapSnap,
  WrapIssue,
  WrapReadOld,
  WrapReadNew
} wrap_step_e;

typedef struct {
  longint unsigned tick;
  wrap_step_e kind;
  int unsigned index;
} wrap_step_t;

// Untimed start of a channel, written from cycle q on. Returns the apply tick
// read back, which must lie 2,048 ticks after a tick of the write.
task automatic wrap_issue(input int unsigned chan, input longint unsigned q,
                          output longint unsigned apply);
  longint unsigned first, last;
  logic [31:0] data;
  check(now_q() <= q, $sformatf(
        "start of channel %0d for cycle %0d written at cycle %0d", chan, q, now_q()));
  while (now_q() < q) @(posedge clk);
  first = tb_time;
  wr(KG_CMD_ISSUE, KG_CMD_ISSUE_CHAN(chan));
  last = tb_time;
  rd(KG_CMD_LAST_TICK, data);
  apply = longint'(data);
  check(apply >= first + 2048 && apply <= last + 2048, $sformatf(
        "channel %0d: apply tick %0d for a write in ticks %0d to %0d", chan, apply, first, last));
endtask

task automatic wrap_stage(input string key, input int unsigned chan);
  for (int k = 0; k < 7; k++) wr(KG_CMD_WORD(k), 32'(kv(key, chan * 8 + k)));
endtask

task automatic test_wrap_still();
  logic [31:0] data;
  logic [1:0] stamp_phase;
  int unsigned chans[$];
  longint unsigned first_apply[int unsigned];
  longint unsigned second_apply[int unsigned];
  longint unsigned snaps[$];
  wrap_step_t steps[$];
  longint unsigned offset, delay, stamp, last_apply = 0;
  logic [31:0] active_mask = '0;
  logic delay_known = 1'b0;
  int unsigned headers, channels;
  int fd;

  load_setup({out_dir, "/setup.txt"});
  foreach (setup_lines[k]) begin
    if (setup_lines[k].key == "chan") chans.push_back(int'(setup_lines[k].value));
    if (setup_lines[k].key == "snap") snaps.push_back(setup_lines[k].value);
  end
  check(chans.size() != 0 && snaps.size() > 1, "set-up holds no channels or snapshots");
  offset = kv("snap_offset");

  // Register accesses without random skew, so that an untimed start written
  // in a given cycle always gets the same apply tick
  u_host.skew_max = 0;
  u_host.ready_delay_max = 0;
  do_reset(6);
  start_adc(out_dir);
  load_code_memory(1'b0);
  zero_loop_gains(BandE1);
  foreach (chans[k]) begin
    configure_channel(chans[k]);
    active_mask |= 32'(1) << chans[k];
  end
  ring_start(0, MeasBase, 128, MeasHead, 1, 0);
  ring_start(1, PromptBase, 64, PromptHead, 1, 0);

  // Grid on with no epoch inside the run (an offset below 64 puts the first
  // one a period later), HOLD 1 so that each snapshot releases the one before
  wr(KG_MEAS_PARAM(1), 32'h0);
  wr(KG_MEAS_PARAM(2), 32'd1);
  wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN);
  wr(KG_MEAS_PARAM(1), 32'(offset));
  pps_pulse(0, stamp, stamp_phase);
  note($sformatf("set-up done at tick %0d", tb_time));

  // First starts, 40 ticks apart at phase 0. Channel 2's code slot changes
  // between its first start and that start's apply tick, while it is idle.
  foreach (chans[k]) begin
    int unsigned chan = chans[k];
    longint unsigned at = kv("first_issue") + 40 * k;
    longint unsigned apply;
    wrap_stage("start", chan);
    wrap_issue(chan, 4 * at, apply);
    first_apply[chan] = apply;
    if (!delay_known) begin
      delay = apply - 2048 - at;
      delay_known = 1'b1;
      check(delay <= 4, $sformatf("untimed start written at tick %0d applies at %0d", at, apply));
    end
    check(apply - 2048 - at == delay, $sformatf(
          "channel %0d: apply tick %0d for a write at tick %0d, %0d before", chan, apply, at, delay
          ));
    if (setup_kv.exists($sformatf("new_cfg0.%0d", chan))) begin
      logic [31:0] word0 = 32'(kv("new_cfg0", chan));
      rd_expect(KG_CHAN_STATE(chan), 32'h0);
      wr(KG_CHAN_SHADOW(chan, 0), word0);
      wr(KG_CHAN_COMMIT(chan), 32'd1);
      rd_expect(KG_CHAN_ACTIVE(chan, 0), word0);
      check(tb_time + 100 < apply, $sformatf(
            "channel %0d: commit done at tick %0d, its start applies at %0d", chan, tb_time, apply
            ));
    end
    if (apply > last_apply) last_apply = apply;
  end
  note($sformatf(
       "first starts apply at ticks %0d to %0d, %0d ticks after their writes",
       first_apply[chans[0]],
       last_apply,
       2048 + delay
       ));

  wait_tick(last_apply + WrapReadAfter);
  foreach (chans[k]) rd_expect(KG_CHAN_STATE(chans[k]), WrapFirstRunState);
  rd_expect(KG_CHAN_ACTIVE_LO, active_mask);
  check(last_apply + 200 < snaps[0], $sformatf(
        "first starts apply up to tick %0d, first snapshot at %0d", last_apply, snaps[0]));

  // Snapshots by PPS alignment, second starts and the state reads around
  // them, in time order
  foreach (snaps[k]) steps.push_back('{snaps[k] - offset - 10, WrapSnap, k});
  foreach (chans[k]) begin
    longint unsigned apply = kv("apply2", chans[k]);
    steps.push_back('{apply - 2048 - delay - 25, WrapIssue, k});
    steps.push_back('{apply - WrapReadBefore, WrapReadOld, k});
    steps.push_back('{apply + WrapReadAfter, WrapReadNew, k});
  end
  steps.sort with (item.tick);
  foreach (steps[k]) begin
    wrap_step_t  step = steps[k];
    int unsigned chan = (step.kind == WrapSnap) ? 0 : chans[step.index];
    check(tb_time <= step.tick, $sformatf(
          "step %s of %0d due at tick %0d reached at %0d",
          step.kind.name(),
          step.index,
          step.tick,
          tb_time
          ));
    wait_tick(step.tick);
    case (step.kind)
      WrapSnap: begin
        wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN);
        wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN | KG_MEAS_P0_PPS_ALIGN);
        pps_pulse(4 * (snaps[step.index] - offset) + 1, stamp, stamp_phase);
        check(stamp + offset == snaps[step.index], $sformatf(
              "PPS for the snapshot at %0d stamped at %0d", snaps[step.index], stamp));
      end
      WrapIssue: begin
        longint unsigned want = kv("apply2", chan);
        longint unsigned apply;
        wrap_stage("restart", chan);
        wrap_issue(chan, 4 * (want - 2048 - delay), apply);
        second_apply[chan] = apply;
        check(apply == want, $sformatf(
              "channel %0d: second start applies at %0d, the signal was made for %0d",
              chan,
              apply,
              want
              ));
      end
      WrapReadOld: begin
        rd_expect(KG_CHAN_STATE(chan), WrapFirstRunState);
        check(tb_time < kv("apply2", chan) + 15, $sformatf(
              "channel %0d: state read before the apply tick answered at tick %0d", chan, tb_time));
      end
      WrapReadNew: begin
        rd(KG_CHAN_STATE(chan), data);
        check((data & KG_CHAN_STATE_ACTIVE) != 0 && KG_CHAN_STATE_GEN(data) == 2, $sformatf(
              "channel %0d: state %h %0d ticks after the second start's apply tick %0d",
              chan,
              data,
              WrapReadAfter,
              kv(
                  "apply2", chan
              )
              ));
      end
      default: fail("unknown step");
    endcase
  end

  // Records of the last snapshot's predecessors are out once it is taken
  wait_tick(snaps[$] + 300);
  ring_service(0);
  ring_service(1);
  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  foreach (chans[k]) begin
    rd(KG_CHAN_STATE(chans[k]), data);
    check((data & KG_CHAN_STATE_ACTIVE) != 0 && KG_CHAN_STATE_GEN(data) == 2, $sformatf(
          "channel %0d: state %h at the end", chans[k], data));
  end
  rd_expect(KG_CHAN_ACTIVE_LO, active_mask);
  rd_expect(KG_EVENT_COUNT($clog2(KG_ST_CORR_LATE_CMD)), 32'h0);
  rd_expect(KG_EVENT_COUNT($clog2(KG_ST_CORR_STALE_DROP)), 32'h0);
  rd_expect(KG_EVENT_COUNT($clog2(KG_ST_CORR_OVERRUN)), 32'h0);
  rd_expect(KG_EVENT_COUNT($clog2(KG_ST_CORR_SAT)), 32'h0);
  rd_expect(KG_EVENT_COUNT($clog2(KG_ST_MEAS_RECORD_DROP)), 32'h0);
  rd_expect(KG_EVENT_COUNT($clog2(KG_ST_MEAS_SNAP_OVERFLOW)), 32'h0);
  rd_expect(KG_RING_DROP_FULL(KG_RING_MEAS), 32'h0);
  rd_expect(KG_RING_DROP_FULL(KG_RING_PROMPT), 32'h0);
  rd_expect(KG_RING_DROP_FIFO(KG_RING_PROMPT), 32'h0);
  check_sequence(0, 0, "measurement ring");
  check_sequence(1, 0, "prompt ring");
  check_meas_structure(headers, channels);
  check(headers == snaps.size() - 1, $sformatf(
        "%0d epoch headers for %0d released snapshots", headers, snaps.size() - 1));
  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");

  // Apply ticks and the last tick served, for the checker
  fd = $fopen({out_dir, "/applies.txt"}, "w");
  foreach (chans[k]) begin
    $fwrite(fd, "apply %0d 1 %0d\n", chans[k], first_apply[chans[k]]);
    if (second_apply.exists(chans[k]))
      $fwrite(fd, "apply %0d 2 %0d\n", chans[k], second_apply[chans[k]]);
  end
  $fwrite(fd, "served %0d\n", tb_time);
  $fclose(fd);
  note($sformatf(
       "%0d prompt records, %0d epoch headers, %0d channel records",
       ring_records[1].size(),
       headers,
       channels
       ));
endtask
