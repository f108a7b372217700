// ---------------------------------------------------------------------------
// Epoch grid tests: snapshots placed by PPS alignment and GRID_EN restarts
// ---------------------------------------------------------------------------

// Smallest legal OFFSET of the kg_meas section (Epoch grid): the first epoch
// is at T + OFFSET from this value on, and one grid period later below it
localparam int unsigned MeasMinOffset = 64;

// PPS pulse: sub-cycle offset of the edge and width in cycles
localparam int unsigned PpsEdgePs = 3100;
localparam int unsigned PpsWidth = 8;

// Receiver time in cycles (tick * 4 + phase)
function automatic longint unsigned now_q();
  return tb_time * 4 + longint'(tb_phase);
endfunction

// Cycles from the call of pps_pulse to the cycle the edge is stamped in,
// measured by the first pulse of a test
longint unsigned pps_latency_q = 0;
logic pps_calibrated = 1'b0;

// One PPS pulse whose stamp lands at cycle target_q (or at once if target_q
// is 0), returning the stamp of the testbench's synchronizer model. With
// verify the stamp that kg_meas reports is read and must equal the model
// (kg_meas section, PPS); without it the pulse leaves the bus free at once.
task automatic pps_pulse(input longint unsigned target_q, output longint unsigned stamp,
                         output logic [1:0] phase, input logic verify = 1'b1);
  longint unsigned called;
  logic [31:0] lo, hi, ph;
  if (target_q != 0) begin
    check(now_q() + pps_latency_q <= target_q, $sformatf(
          "PPS for cycle %0d requested at cycle %0d, too late", target_q, now_q()));
    while (now_q() + pps_latency_q < target_q) @(posedge clk);
  end
  called = now_q();
  u_pps.pulse(PpsEdgePs, PpsWidth);
  repeat (2) @(posedge clk);
  if (!pps_calibrated) begin
    pps_latency_q  = pps_expect_time * 4 + longint'(pps_expect_phase) - called;
    pps_calibrated = 1'b1;
  end
  stamp = pps_expect_time;
  phase = pps_expect_phase;
  if (verify) begin
    rd(KG_PPS_LO, lo);
    rd(KG_PPS_HI, hi);
    rd(KG_PPS_PHASE, ph);
    check({hi, lo} == stamp && ph[1:0] == phase, $sformatf(
          "PPS stamp %0d phase %0d, model %0d phase %0d", {hi, lo}, ph[1:0], stamp, phase));
  end
endtask

// Headers of the measurement ring by their snapshot tick
typedef struct {
  int unsigned index;
  int unsigned records;
  int unsigned dropped;
} header_info_t;

function automatic void ring_headers(ref header_info_t headers[longint unsigned]);
  headers.delete();
  foreach (ring_records[0][k]) begin
    kg_regs_pkg::kg_meas_rec_t rec = meas_record(ring_records[0][k]);
    if (rec.kind == KG_REC_KIND_HEADER) begin
      header_info_t info;
      info.index = k;
      info.records = rec.chan;
      info.dropped = rec.gen;
      headers[longint'(rec.time_tick)] = info;
    end
  end
endfunction

// ---------------------------------------------------------------------------
// top_pps_offset: the aligned epoch of a PPS, or the first epoch of a GRID_EN
// restart, a few ticks after an epoch whose request is out. Both epochs must
// reach the ring with one record per active channel, and no assertion of
// the design may fire.
// ---------------------------------------------------------------------------

typedef struct {
  logic grid_restart;
  int unsigned offset;
  longint unsigned first;
  longint unsigned second;
  int position_q;
} grid_case_t;

grid_case_t grid_cases[$];
localparam longint unsigned GridCaseTicks = 7200;

// One case: an alignment at the offset gives epoch s, then a second PPS is
// stamped position_q cycles after phase 0 of s, or GRID_EN is cleared and set
// again from that cycle on
task automatic grid_case(input logic grid_restart, input int unsigned offset, input int position_q);
  longint unsigned start = tb_time;
  longint unsigned stamp;
  logic [1:0] phase;
  grid_case_t entry;

  wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN);
  wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN | KG_MEAS_P0_PPS_ALIGN);
  pps_pulse(0, stamp, phase, 1'b0);
  entry.grid_restart = grid_restart;
  entry.offset = offset;
  entry.first = stamp + offset;
  entry.position_q = position_q;

  if (!grid_restart) begin
    wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN);
    wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN | KG_MEAS_P0_PPS_ALIGN);
    pps_pulse(entry.first * 4 + longint'(position_q), stamp, phase);
    entry.second = stamp + offset;
    entry.position_q = int'(stamp * 4 + phase) - int'(entry.first * 4);
  end else begin
    longint unsigned target = entry.first * 4 + longint'(position_q);
    check(now_q() <= target, $sformatf(
          "GRID_EN restart for cycle %0d at cycle %0d, too late", target, now_q()));
    while (now_q() < target) @(posedge clk);
    wr(KG_MEAS_PARAM(0), 32'h0);
    wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN);
    entry.second = 0;
  end
  grid_cases.push_back(entry);
  wait_tick(start + GridCaseTicks);
  ring_service(0);
endtask

task automatic test_pps_offset();
  logic [31:0] data, drops, overflow, reacq, full;
  longint unsigned active;
  int unsigned headers, channels, failed_cases;
  header_info_t by_tick[longint unsigned];
  int unsigned  larger [2] = '{MeasMinOffset + 7, MeasMinOffset + 25};

  load_setup({out_dir, "/setup.txt"});
  check(kv("channels") == NumChan, $sformatf(
        "set-up for %0d channels, configuration has %0d", kv("channels"), NumChan));
  // Register accesses without random skew, so that the cases keep their timing
  u_host.skew_max = 0;
  u_host.ready_delay_max = 0;
  do_reset(6);
  start_adc(out_dir);
  load_code_memory(1'b0);
  for (int c = 0; c < NumChan; c++) configure_channel(c);
  ring_start(0, MeasBase, 1024, MeasHead, 1, 0);
  for (int c = 0; c < NumChan; c++) start_channel(c);
  wait_tick(kv("start_tick", 0) + 2400);
  rd(KG_CHAN_ACTIVE_LO, data);
  check(data == ({32{1'b1}} >> (32 - NumChan)), $sformatf("CHAN_ACTIVE_LO %h after the starts", data
        ));

  // Grid on at the smallest offset, then the cases: PPS at the smallest offset
  // on every tick from 7 ticks before s to 44 ticks after it (the phase in
  // turn), at two larger offsets every 17 cycles, and GRID_EN restarts at the
  // smallest offset every 5 cycles from 7 ticks before s
  wr(KG_MEAS_PARAM(1), MeasMinOffset);
  wr(KG_MEAS_PARAM(2), 32'h0);
  for (int q = -28; q <= 176; q += 4) grid_case(1'b0, MeasMinOffset, q + (q / 4 + 7) % 4);
  foreach (larger[k]) begin
    wr(KG_MEAS_PARAM(1), larger[k]);
    for (int q = -28; q <= 176; q += 17) grid_case(1'b0, larger[k], q);
  end
  wr(KG_MEAS_PARAM(1), MeasMinOffset);
  for (int q = -28; q <= 100; q += 5) grid_case(1'b1, MeasMinOffset, q);
  wr(KG_MEAS_PARAM(0), 32'h0);
  run_ticks(96_000, 1'b0);
  ring_service(0);

  // Every epoch of every case in the ring with a record per channel
  ring_headers(by_tick);
  failed_cases = 0;
  foreach (grid_cases[k]) begin
    grid_case_t entry = grid_cases[k];
    string name = $sformatf(
        "%s at OFFSET %0d, %0d cycles after epoch %0d",
        entry.grid_restart ? "GRID_EN restart" : "PPS",
        entry.offset,
        entry.position_q,
        entry.first
    );
    longint unsigned second = entry.second;
    logic ok = 1'b1;
    // A restart's first epoch lies at its start tick plus OFFSET, found in the ring
    if (entry.grid_restart) begin
      foreach (by_tick[t]) if (t > entry.first && t < entry.first + 400 && second == 0) second = t;
    end
    for (int j = 0; j < 2; j++) begin
      longint unsigned t = (j == 0) ? entry.first : second;
      string which = (j == 0) ? "first epoch" : "second epoch";
      if (t == 0 || !by_tick.exists(t)) begin
        fail($sformatf("%s: %s %0d not in the ring", name, which, t));
        ok = 1'b0;
      end else if (by_tick[t].records != NumChan || by_tick[t].dropped != 0) begin
        fail($sformatf(
             "%s: header of the %s %0d announces %0d records (%0d active), %0d dropped",
             name,
             which,
             t,
             by_tick[t].records,
             NumChan,
             by_tick[t].dropped
             ));
        ok = 1'b0;
      end
    end
    checks++;
    if (!ok) failed_cases++;
    note($sformatf(
         "case %0d: %s, second epoch %0d (%0d ticks after the first): %s",
         k,
         name,
         second,
         longint'(second) - longint'(entry.first),
         ok ? "delivered" : "LOST"
         ));
  end
  check(failed_cases == 0, $sformatf(
        "%0d of %0d cases lost records", failed_cases, grid_cases.size()));

  // No drop of any kind, and every channel active to the end
  rd(KG_EVENT_COUNT(21), drops);
  rd(KG_EVENT_COUNT(22), overflow);
  rd(KG_EVENT_COUNT(14), reacq);
  rd(KG_RING_DROP_FULL(0), full);
  check(drops == 0 && overflow == 0 && full == 0, $sformatf(
        "%0d snapshot responses dropped, %0d epochs dropped, %0d records dropped at the ring",
        drops,
        overflow,
        full
        ));
  check(reacq == 0, $sformatf("%0d reacquisitions", reacq));
  rd(KG_CHAN_ACTIVE_LO, data);
  active = data;
  check(active == ({32{1'b1}} >> (32 - NumChan)), $sformatf("CHAN_ACTIVE_LO %h at the end", data));
  dump_records(0, "meas.txt");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  note($sformatf("%0d cases, %0d headers, %0d channel records", grid_cases.size(), headers, channels
       ));
endtask

// ---------------------------------------------------------------------------
// top_sync_snap: an E1 channel starts eight code epochs off in its secondary
// index. Snapshots placed by PPS alignment 305, 709 and 1,113 ticks after its
// sync event lie before the sync slew applies, so their records must be
// invalid. The records go to the checker with the sync and snapshot ticks.
// ---------------------------------------------------------------------------

localparam int unsigned SyncSnapOffset = 300;
localparam int unsigned SyncSnapLead = 5;
localparam int unsigned SyncSnapStep = 404;

longint unsigned sync_rise_tick = 0;
logic sync_rise_seen = 1'b0;
logic sync_watch = 1'b0;

always @(posedge clk)
  if (sync_watch && irq && !irq_prev && !sync_rise_seen) begin
    sync_rise_tick <= tb_time;
    sync_rise_seen <= 1'b1;
  end

task automatic test_sync_snap();
  logic [31:0] data;
  int unsigned e1, headers, channels;
  longint unsigned limit, stamp;
  longint unsigned aligned[3];
  logic [1:0] phase;
  int fd;

  load_setup({out_dir, "/setup.txt"});
  e1 = int'(kv("e1_chan"));
  limit = kv("ticks") - 24 * 24_000;
  do_reset(6);
  start_adc(out_dir);
  load_code_memory(1'b0);
  configure_channel(e1);
  ring_start(0, MeasBase, 128, MeasHead, 1, 0);
  ring_start(1, PromptBase, 256, PromptHead, 1, 0);

  // Grid at OFFSET 300, one PPS to measure the stamp latency, then
  // alignment armed and the interrupt on the sync event
  wr(KG_MEAS_PARAM(1), SyncSnapOffset);
  wr(KG_MEAS_PARAM(2), 32'h0);
  wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN);
  pps_pulse(0, stamp, phase);
  wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN | KG_MEAS_P0_PPS_ALIGN);
  wr(KG_STATUS, '1);
  wr(KG_IRQ_ENABLE, KG_ST_TRK_SYNC);
  wr(KG_CONTROL, 32'h1);
  sync_watch = 1'b1;
  start_channel(e1);

  // The rings hold the whole run, so nothing is served until the sync
  while (!sync_rise_seen && tb_time < limit) @(posedge clk);
  if (!sync_rise_seen) begin
    fail($sformatf("no secondary sync by tick %0d", tb_time));
    return;
  end
  note($sformatf("sync event seen at tick %0d", sync_rise_tick));

  // Three aligned snapshots before the slew applies
  for (int k = 0; k < 3; k++) begin
    if (k != 0) begin
      wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN);
      wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN | KG_MEAS_P0_PPS_ALIGN);
    end
    pps_pulse((sync_rise_tick + SyncSnapLead + k * SyncSnapStep) * 4, stamp, phase);
    if (k == 0) begin
      wr(KG_CONTROL, 32'h0);
      wr(KG_STATUS, KG_ST_TRK_SYNC);
    end
    aligned[k] = stamp + SyncSnapOffset;
    note($sformatf(
         "PPS %0d stamped at tick %0d phase %0d, snapshot at %0d (%0d after the sync)",
         k,
         stamp,
         phase,
         aligned[k],
         aligned[k] - sync_rise_tick
         ));
  end

  // The epoch 10 ms after the last aligned one, and two windows for its release
  run_ticks(aligned[2] + 240_000 + 3 * 96_000 - tb_time);
  ring_service(0);
  ring_service(1);
  check(!u_adc_e1.exhausted, "sample file ran out");
  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");
  fd = $fopen({out_dir, "/marks.txt"}, "w");
  $fwrite(fd, "sync %0d\n", sync_rise_tick);
  foreach (aligned[k]) $fwrite(fd, "aligned %0d\n", aligned[k]);
  $fclose(fd);
  check_sequence(1, 0, "prompt ring");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  note($sformatf("%0d headers, %0d channel records", headers, channels));
endtask
