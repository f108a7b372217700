// Scenarios of the top-level tests, included in tb_top

localparam logic [31:0] MeasBase = 32'h8020_0F80;
localparam logic [31:0] MeasHead = 32'h8030_0008;
localparam logic [31:0] PromptBase = 32'h8010_0F00;
localparam logic [31:0] PromptHead = 32'h8030_0010;

// Ring and handover bits of STATUS
localparam logic [31:0] RingEvents = KG_ST_MEAS_RING | KG_ST_PROMPT_RING | KG_ST_MEAS_RING_HALT |
    KG_ST_PROMPT_RING_HALT | KG_ST_MEAS_RING_DROP | KG_ST_PROMPT_RING_DROP;

// Channel state word in track with secondary sync
localparam logic [31:0] TrackSyncedMask = KG_CHAN_STATE_MASK | KG_CHAN_STATE_SYNCED;
localparam logic [31:0] TrackSynced = 32'(ChTrack) | KG_CHAN_STATE_SYNCED;

// ---------------------------------------------------------------------------
// Monitors
// ---------------------------------------------------------------------------

longint unsigned rst_rise_cycle = 0;
longint signed first_aw = -1;
longint signed first_w = -1;
longint signed first_ar = -1;
int unsigned irq_rises = 0;
realtime irq_rise_time = 0.0;
logic irq_prev = 1'b0;
int unsigned quiet_errors = 0;
logic pps_prev = 1'b0;
int pps_countdown = -1;
longint unsigned pps_expect_time = 0;
logic [1:0] pps_expect_phase = '0;
logic pps_expect_valid = 1'b0;
longint unsigned cycles_out_of_reset = 0;

always @(posedge clk) begin
  if (!rst_n) cycles_out_of_reset <= 0;
  else cycles_out_of_reset <= cycles_out_of_reset + 1;

  // Handshakes at each edge after the release
  if (rst_n) begin
    if (axil_req.aw_valid && axil_rsp.aw_ready && first_aw < 0) first_aw <= cycle;
    if (axil_req.w_valid && axil_rsp.w_ready && first_w < 0) first_w <= cycle;
    if (axil_req.ar_valid && axil_rsp.ar_ready && first_ar < 0) first_ar <= cycle;
  end

  // Every output quiet in reset and in the first cycle after it
  if (cycle > 1 && (!rst_n || cycles_out_of_reset < 3)) begin
    if (axil_rsp.aw_ready || axil_rsp.w_ready || axil_rsp.ar_ready || axil_rsp.b_valid ||
        axil_rsp.r_valid || axi_req.aw_valid || axi_req.w_valid || irq) begin
      if (!rst_n || cycles_out_of_reset < 2) begin
        quiet_errors <= quiet_errors + 1;
        $display("ERROR %0d: port active in reset (%0d cycles after release)", cycle,
                 cycles_out_of_reset);
      end
    end
  end

  irq_prev <= irq;
  if (irq && !irq_prev) begin
    irq_rises <= irq_rises + 1;
    irq_rise_time <= $realtime;
  end

  // PPS stamp model: sampled high at edge k, stamped in the cycle after edge k + 1
  pps_prev <= pps;
  if (pps && !pps_prev && tb_run) pps_countdown <= 1;
  else if (pps_countdown > 0) pps_countdown <= pps_countdown - 1;
  else if (pps_countdown == 0) begin
    pps_expect_time <= tb_time;
    pps_expect_phase <= tb_phase;
    pps_expect_valid <= 1'b1;
    pps_countdown <= -1;
  end
end

// ---------------------------------------------------------------------------
// Common steps
// ---------------------------------------------------------------------------

// Reset with a write and a read already waiting on the slave
task automatic reset_with_waiting_access(input logic [31:0] waddr, input logic [31:0] wdata,
                                         input logic [31:0] raddr, output logic [31:0] rdata);
  logic ar_done = 1'b0, aw_done = 1'b0, w_done = 1'b0, r_done = 1'b0, b_done = 1'b0;
  longint unsigned start;
  do_reset(6);
  rst_rise_cycle = cycle;
  first_aw = -1;
  first_w = -1;
  first_ar = -1;
  u_host.post_both(waddr, wdata, raddr);
  start = cycle;
  while (!(r_done && b_done) && cycle - start < 200) begin
    @(posedge clk);
    if (axil_req.ar_valid && axil_rsp.ar_ready) u_host.req.ar_valid <= 1'b0;
    if (axil_req.aw_valid && axil_rsp.aw_ready) u_host.req.aw_valid <= 1'b0;
    if (axil_req.w_valid && axil_rsp.w_ready) u_host.req.w_valid <= 1'b0;
    if (axil_rsp.r_valid && axil_req.r_ready) begin
      r_done = 1'b1;
      rdata  = axil_rsp.r_data;
      check(axil_rsp.r_resp == RespOkay, "read across reset: response");
      u_host.req.r_ready <= 1'b0;
    end
    if (axil_rsp.b_valid && axil_req.b_ready) begin
      b_done = 1'b1;
      check(axil_rsp.b_resp == RespOkay, "write across reset: response");
      u_host.req.b_ready <= 1'b0;
    end
  end
  check(r_done && b_done, "access waiting across reset never completed");
  // rst_n is sampled high at edge +1, the logic leaves reset after edge +2, and
  // the first cycle after that (edge +3) takes nothing
  check(
      first_ar >= longint'(rst_rise_cycle + 4) && first_aw >= longint'(rst_rise_cycle + 4) &&
        first_w >= longint'(rst_rise_cycle + 4),
      $sformatf(
      "access taken %0d/%0d/%0d edges after rst_n rose",
      first_ar - rst_rise_cycle,
      first_aw - rst_rise_cycle,
      first_w - rst_rise_cycle
      ));
  note($sformatf(
       "waiting AR, AW, W taken at edges +%0d, +%0d, +%0d after rst_n rose",
       first_ar - rst_rise_cycle,
       first_aw - rst_rise_cycle,
       first_w - rst_rise_cycle
       ));
  u_host.idle();
  @(posedge clk);
endtask

task automatic start_adc(input string dir);
  u_adc_e1.open({dir, "/e1.bin"});
  u_adc_e5a.open({dir, "/e5a.bin"});
  repeat (12) @(posedge clk);
  u_adc_e1.start();
  u_adc_e5a.start();
  while (!tb_run) @(posedge clk);
endtask

// Identification, time and the SLVERR cases
task automatic check_registers();
  logic [31:0] data;
  longint unsigned t_first, t_last, t;
  int unsigned latency;
  logic [1:0] resp;
  rd_expect(KG_ID, KG_ID_VALUE);
  rd(KG_VERSION, data);
  check(KG_VERSION_MAJOR(data) == 1 && KG_VERSION_MINOR(data) == 1 && KG_VERSION_ENGINES(data
        ) == Cfg.num_engines && KG_VERSION_CHANNELS(data) == NumChan, $sformatf("VERSION %h", data
        ));
  u_host.read_timed(KG_ID, data, resp, latency);
  note($sformatf("register read: R taken %0d edges after AR", latency));

  t_first = tb_time;
  read_time(t);
  t_last = tb_time;
  check(t >= t_first && t <= t_last, $sformatf("TIME %0d outside %0d..%0d", t, t_first, t_last));

  // Parameter word with byte strobes, and a reserved word reading zero
  wr(KG_ACQ_PARAM(1), 32'h1122_3344);
  begin
    logic [1:0] r;
    u_host.write(KG_ACQ_PARAM(1), 32'hAABB_CCDD, r, 4'b0101);
    check(r == RespOkay, "strobed write response");
  end
  rd_expect(KG_ACQ_PARAM(1), 32'h11BB_33DD);
  wr(KG_ACQ_PARAM(1), 32'h0);
  wr(KG_MEAS_PARAM(3), 32'hFFFF_FFFF);
  rd_expect(KG_MEAS_PARAM(3), 32'h0);

  // Unmapped global word, unmapped window space and an unaligned address,
  // which the map has no name for
  rd(32'h0000_0038, data, RespSlvErr);
  rd(32'h0018_0000, data, RespSlvErr);
  rd(32'h0000_0002, data, RespSlvErr);
  wr(32'h0000_0038, 32'h1, RespSlvErr);

  // Beyond the channels, the active block, the state offset of the shadow block
  if (NumChan < MaxChannels) begin
    rd(KG_CHAN_SHADOW(NumChan, 0), data, RespSlvErr);
    wr(KG_CHAN_SHADOW(NumChan, 0), 32'h1, RespSlvErr);
    wr(KG_CMD_ISSUE, KG_CMD_ISSUE_CHAN(NumChan), RespSlvErr);
  end
  wr(KG_CHAN_ACTIVE(0, 0), 32'h1, RespSlvErr);
  rd(KG_CHAN_SHADOW(0, 0) + (KG_CHAN_STATE(0) - KG_CHAN_ACTIVE(0, 0)), data, RespSlvErr);
  rd_expect(KG_STATUS, 32'h0, RingEvents | KG_ST_HANDOVER_DONE);
endtask

// Loop coefficients of every E5a entry set to zero, after checking that the
// reset table is there
task automatic zero_e5a_loop_gains();
  logic [31:0] data;
  rd(KG_WIN_WORD(KG_WIN_LOOP_TABLE, KG_LOOP_WORD(BandE5a, 0, 0)), data);
  check(data != 0, "E5a step 0 pll2_k1 reads zero after reset");
  rd(KG_WIN_WORD(KG_WIN_LOOP_TABLE, KG_LOOP_WORD(BandE5a, 0, KG_LOOP_SLOTS_USED)), data);
  check(data == 0, "reserved loop table slot reads nonzero");
  for (int ti = 0; ti < 2 ** TiStepW; ti++)
    for (int slot = 0; slot < KG_LOOP_SLOTS_USED; slot++)
      wr(KG_WIN_WORD(KG_WIN_LOOP_TABLE, KG_LOOP_WORD(BandE5a, ti, slot)), 0);
  for (int slot = 0; slot < KG_LOOP_SLOTS_USED; slot++)
    rd_expect(KG_WIN_WORD(KG_WIN_LOOP_TABLE, KG_LOOP_WORD(BandE5a, 3, slot)), 32'h0);
endtask

// Timed host start of a channel from the "start" lines
task automatic start_channel(input int unsigned chan);
  logic [31:0] tick = 32'(kv("start_tick", chan));
  for (int k = 0; k < 7; k++) wr(KG_CMD_WORD(k), 32'(kv("start", chan * 8 + k)));
  wr(KG_CMD_APPLY_TICK, tick);
  check(tb_time + 64 < longint'(tick), $sformatf(
        "start of channel %0d issued at tick %0d, late for %0d", chan, tb_time, tick));
  wr(KG_CMD_ISSUE, KG_CMD_ISSUE_CHAN(chan) | KG_CMD_ISSUE_TIMED);
  rd_expect(KG_CMD_LAST_TICK, tick);
endtask

task automatic meas_grid_on(input int unsigned offset);
  wr(KG_MEAS_PARAM(1), offset & KG_MEAS_P1_OFFSET_MASK);
  wr(KG_MEAS_PARAM(2), 32'd0);
  wr(KG_MEAS_PARAM(0), KG_MEAS_P0_GRID_EN);
endtask

// Sequence numbers of a ring: consecutive from first_seq, kinds as expected
task automatic check_sequence(input int unsigned r, input logic [31:0] first_seq,
                              input string name);
  logic [31:0] expect_seq = first_seq;
  int unsigned gaps = 0;
  foreach (ring_records[r][k]) begin
    logic [31:0] seq = record_seq(ring_records[r][k]);
    if (seq != expect_seq) begin
      gaps++;
      if (gaps < 10)
        fail($sformatf("%s record %0d: seq %0d, expected %0d", name, k, seq, expect_seq));
    end
    expect_seq = seq + 1;
  end
  check(gaps == 0, $sformatf("%s: %0d sequence breaks", name, gaps));
endtask

// Measurement ring: every header is followed by exactly its channel records
task automatic check_meas_structure(output int unsigned headers, output int unsigned channels);
  int unsigned pending = 0;
  logic [15:0] last_epoch = '0;
  headers  = 0;
  channels = 0;
  foreach (ring_records[0][k]) begin
    kg_regs_pkg::kg_meas_rec_t rec = meas_record(ring_records[0][k]);
    logic [7:0] kind = rec.kind;
    logic [7:0] count = rec.chan;
    logic [15:0] epoch = rec.epoch;
    if (kind == KG_REC_KIND_HEADER) begin
      check(pending == 0, $sformatf("header at %0d while %0d channel records missing", k, pending));
      if (headers != 0)
        check(epoch == last_epoch + 16'd1, $sformatf("epoch %0d after %0d", epoch, last_epoch));
      last_epoch = epoch;
      pending = count;
      headers++;
    end else begin
      check(kind == KG_REC_KIND_CHANNEL && pending != 0, $sformatf(
            "record %0d: kind %0d, %0d pending", k, kind, pending));
      if (pending != 0) pending--;
      channels++;
    end
  end
endtask

// ---------------------------------------------------------------------------
// top_smoke_small and top_smoke_shipped
// ---------------------------------------------------------------------------

task automatic smoke_common(input logic shipped);
  logic [31:0] data;
  int unsigned chan;
  longint unsigned ticks;
  int unsigned headers, channels;

  load_setup({out_dir, "/setup.txt"});
  chan  = int'(kv("chan"));
  ticks = kv("ticks");

  // Power-up: an access waiting across reset
  reset_with_waiting_access(KG_IRQ_ENABLE, KG_ST_MEAS_EPOCH, KG_ID, data);
  check(data == KG_ID_VALUE, $sformatf("ID read across reset: %h", data));
  rd_expect(KG_IRQ_ENABLE, KG_ST_MEAS_EPOCH);
  check(quiet_errors == 0, "ports active in reset");

  start_adc(out_dir);
  check_registers();
  load_code_memory(!shipped);
  configure_channel(chan);
  rd_expect(KG_CHAN_STATE(chan), 32'h0, KG_CHAN_STATE_ACTIVE);
  if (!shipped) zero_e5a_loop_gains();

  // Rings and the epoch grid
  ring_start(0, MeasBase, 6, MeasHead, 1, 0);
  ring_start(1, PromptBase, 24, PromptHead, 1, 0);
  wr(KG_IRQ_ENABLE, KG_ST_MEAS_RING | KG_ST_PROMPT_RING);
  wr(KG_CONTROL, KG_CONTROL_IRQ_EN);
  meas_grid_on(1000);

  start_channel(chan);
  wait_tick(kv("start_tick", chan) + 25);
  rd(KG_CHAN_STATE(chan), data);
  check((data & KG_CHAN_STATE_ACTIVE) != 0 && KG_CHAN_STATE_GEN(data) == 1, $sformatf(
        "channel %0d state %h after its start", chan, data));
  rd_expect(KG_CHAN_ACTIVE_LO, 32'(1) << chan);

  if (shipped) begin
    // One dump's prompt record, E5a epochs are 1 ms
    run_ticks(ticks - tb_time - 200);
  end else begin
    fork
      u_pps.pulse(3100, 20);
    join_none
    run_ticks(ticks / 2 - tb_time);
    check(pps_expect_valid, "PPS edge not modelled");
    rd_expect(KG_PPS_LO, 32'(pps_expect_time));
    rd_expect(KG_PPS_HI, 32'(pps_expect_time >> 32));
    rd_expect(KG_PPS_PHASE, 32'(pps_expect_phase));
    run_ticks(ticks - tb_time - 200);
  end
  ring_service(0);
  ring_service(1);

  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");
  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  check_sequence(1, 0, "prompt ring");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  note($sformatf(
       "%0d prompt records, %0d headers, %0d channel records, %0d interrupts",
       ring_records[1].size(),
       headers,
       channels,
       irq_rises
       ));
  check(ring_records[1].size() >= (shipped ? 1 : 20), "too few prompt records");
  if (!shipped) begin
    check(headers >= 3 && channels >= 2, "too few measurement records");
    check(irq_rises != 0, "no ring interrupt");
    rd(KG_STATUS, data);
    check((data & KG_ST_PROMPT_RING) != 0 && (data & KG_ST_MEAS_RING) != 0, $sformatf(
          "ring notifications not in STATUS %h", data));
    check((data & KG_ST_MEAS_PPS) != 0, "PPS status bit not set");
    wr(KG_STATUS, KG_ST_MEAS_RING | KG_ST_PROMPT_RING);
    rd_expect(KG_STATUS, 32'h0, KG_ST_MEAS_RING | KG_ST_PROMPT_RING);
    repeat (3) @(posedge clk);
  end
  if (shipped) begin
    foreach (ring_records[1][k]) begin
      kg_regs_pkg::kg_prompt_rec_t rec = prompt_record(ring_records[1][k]);
      check(rec.kind == KG_REC_KIND_PROMPT && rec.chan == 8'(chan) && rec.gen == 8'd1, $sformatf(
            "prompt record %0d header %h", k, ring_records[1][k][63:0]));
    end
  end
endtask

task automatic test_smoke_small();
  smoke_common(1'b0);
endtask

task automatic test_smoke_shipped();
  smoke_common(1'b1);
endtask

// ---------------------------------------------------------------------------
// top_rings
// ---------------------------------------------------------------------------

// Sequence steps of ring r over records [from, to): the sum of the gaps, and
// an error for any duplicate or backward step
function automatic longint unsigned seq_gap(input int unsigned r, input int unsigned from,
                                            input int unsigned to, input string name);
  longint unsigned gap = 0;
  for (int unsigned k = from + 1; k < to; k++) begin
    logic [31:0] diff = record_seq(ring_records[r][k]) - record_seq(ring_records[r][k-1]);
    if (diff == 0 || diff[31])
      fail($sformatf(
           "%s: record %0d seq %h after %h",
           name,
           k,
           record_seq(
               ring_records[r][k]
           ),
           record_seq(
               ring_records[r][k-1]
           )
           ));
    else gap += diff - 1;
  end
  return gap;
endfunction

// Reads and clears both drop counters of a ring
task automatic take_drops(input int unsigned r, output longint unsigned dropped);
  logic [31:0] full, fifo;
  rd(KG_RING_DROP_FULL(r), full);
  rd(KG_RING_DROP_FIFO(r), fifo);
  wr(KG_RING_DROP_FULL(r), 32'h0);
  wr(KG_RING_DROP_FIFO(r), 32'h0);
  dropped = full + fifo;
endtask

// Waits until the prompt ring has published a new batch, serving it
task automatic wait_prompt_batch();
  int unsigned have = ring_records[1].size();
  longint unsigned limit = tb_time + 48_000;
  while (ring_records[1].size() == have && tb_time < limit) run_ticks(240);
  check(ring_records[1].size() != have, "no prompt batch within 2 ms");
endtask

task automatic wait_irq(input longint unsigned timeout_cycles, output longint unsigned at);
  int unsigned rises = irq_rises;
  longint unsigned limit = cycle + timeout_cycles;
  while (irq_rises == rises && cycle < limit) @(posedge clk);
  at = cycle;
  check(irq_rises != rises, $sformatf("no interrupt within %0d cycles", timeout_cycles));
endtask

task automatic rings_setup(input logic [31:0] prompt_seq);
  foreach (setup_lines[k]) begin
    if (setup_lines[k].key == "mem" && setup_lines[k].index >= KG_CODE_WIN_LFSR)
      wr(KG_WIN_WORD(KG_WIN_CODE, setup_lines[k].index), setup_lines[k].value[31:0]);
  end
  for (int c = 0; c < NumChan; c++) configure_channel(c);
  zero_e5a_loop_gains();
  ring_start(0, MeasBase, 16, MeasHead, 1, 0);
  wr(KG_RING_SEQ(KG_RING_PROMPT), prompt_seq);
  ring_start(1, PromptBase, 16, PromptHead, 1, 0);
  meas_grid_on(500);
  for (int c = 0; c < NumChan; c++) start_channel(c);
endtask

task automatic test_rings();
  logic [31:0] data;
  longint unsigned dropped, counted = 0, gap, at, previous_at;
  int unsigned mark, served, head_before, rises;
  realtime previous_time;
  record_t saved[$];

  load_setup({out_dir, "/setup.txt"});
  u_mem.aw_stall_pct  = 50;
  u_mem.w_stall_pct   = 40;
  u_mem.b_stall_pct   = 40;
  u_mem.b_latency_max = 64;
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  rings_setup(32'hFFFF_FFF0);
  wait_tick(kv("start_tick", 0) + 25);
  rd_expect(KG_CHAN_ACTIVE_LO, 32'((64'd1 << NumChan) - 1));

  // Sequence wrap on a 16-record ring, drained every 0.1 ms
  run_ticks(3 * 24_000);
  check(ring_records[1].size() > 16 && record_seq(ring_records[1][0]) == 32'hFFFF_FFF0,
        "prompt sequence did not start at the written value");
  check(seq_gap(1, 0, ring_records[1].size(), "wrap") == 0, "gap around the wrap");
  note($sformatf(
       "wrap: %0d prompt records, last seq %0d",
       ring_records[1].size(),
       record_seq(
           ring_records[1][$]
       )
       ));

  // Ring full: the host stops reading for 3 ms
  wr(KG_STATUS, '1);
  mark = ring_records[1].size();
  begin
    longint unsigned stop_at = tb_time + 72_000;
    while (tb_time < stop_at) begin
      wait_ticks(2400);
      ring_service(0);
    end
  end
  run_ticks(24_000);
  take_drops(1, dropped);
  counted += dropped;
  rd(KG_STATUS, data);
  check((data & KG_ST_PROMPT_RING_DROP) != 0, "prompt drop status bit not set");
  gap = seq_gap(1, 0, ring_records[1].size(), "full");
  check(dropped >= 8, $sformatf("only %0d records dropped by a full ring", dropped));
  check(gap == counted, $sformatf("full ring: sequence gap %0d, drop counters %0d", gap, counted));
  note($sformatf("full ring: %0d dropped and counted, gap %0d", dropped, gap));

  // Restart on a 64-record ring between batches
  wait_prompt_batch();
  wait_ticks(6000);
  ring_service(1);
  ring_start(1, PromptBase, 64, PromptHead, 12, 0);
  run_ticks(2 * 24_000);
  take_drops(1, dropped);
  counted += dropped;
  gap = seq_gap(1, 0, ring_records[1].size(), "restart");
  check(gap == counted, $sformatf("restart: sequence gap %0d, drop counters %0d", gap, counted));

  // Count coalescing: a notification per 12 records at least
  wr(KG_IRQ_ENABLE, KG_ST_PROMPT_RING);
  wr(KG_CONTROL, KG_CONTROL_IRQ_EN);
  wr(KG_STATUS, '1);
  wait_irq(400_000, previous_at);
  ring_service(1);
  served = ring_records[1].size();
  wr(KG_STATUS, KG_ST_PROMPT_RING);
  wait_irq(400_000, at);
  ring_service(1);
  check(ring_records[1].size() - served >= 12, $sformatf(
        "count coalescing: notified after %0d records", ring_records[1].size() - served));
  note($sformatf(
       "count 12: notified after %0d records, %0d cycles apart",
       ring_records[1].size() - served,
       at - previous_at
       ));

  // Timeout coalescing: count out of reach, 30,000 cycles from the head
  // write's response to the notification
  wr(KG_RING_COAL_COUNT(KG_RING_PROMPT), 32'd1000);
  wr(KG_RING_COAL_TIME(KG_RING_PROMPT), 32'd30_000);
  wr(KG_STATUS, KG_ST_PROMPT_RING);
  wait_irq(400_000, previous_at);
  previous_time = irq_rise_time;
  wr(KG_STATUS, KG_ST_PROMPT_RING);
  wait_irq(400_000, at);
  @(posedge clk);
  begin
    realtime first_head = 0.0;
    realtime since;
    foreach (u_mem.head_ok_log[1][k]) begin
      if (first_head == 0.0 && u_mem.head_ok_log[1][k] > previous_time)
        first_head = u_mem.head_ok_log[1][k];
    end
    since = (irq_rise_time - first_head) / (2 * HalfPeriod);
    check(since >= 29_999 && since <= 30_010, $sformatf(
          "timeout coalescing: notified %0.1f cycles after the first head response", since));
    note($sformatf(
         "timeout 30,000: notified %0.1f cycles after the first head response, %0d after the previous one",
         since,
         at - previous_at
         ));
  end
  wr(KG_RING_COAL_COUNT(KG_RING_PROMPT), 32'd1);
  wr(KG_RING_COAL_TIME(KG_RING_PROMPT), 32'd0);
  run_ticks(24_000);
  take_drops(1, dropped);
  counted += dropped;
  mark = ring_records[1].size();
  gap  = seq_gap(1, 0, mark, "coalescing");
  check(gap == counted, $sformatf("coalescing: sequence gap %0d, drop counters %0d", gap, counted));

  // Error response: the next prompt burst answers SLVERR
  wr(KG_IRQ_ENABLE, KG_ST_PROMPT_RING_HALT);
  wr(KG_STATUS, '1);
  wait_prompt_batch();
  wait_ticks(6000);
  ring_service(1);
  head_before = int'(u_mem.read64(PromptHead));
  rises = irq_rises;
  u_mem.err_lo = PromptBase;
  u_mem.err_hi = PromptBase + 64 * 32;
  u_mem.err_left = 1;
  begin
    longint unsigned limit = tb_time + 48_000;
    while (u_mem.injected == 0 && tb_time < limit) wait_ticks(100);
  end
  check(u_mem.injected == 1, "no prompt burst to fail");
  wait_ticks(100);
  check(irq && irq_rises != rises, "no interrupt on the halt");
  rd(KG_RING_STATUS(KG_RING_PROMPT), data);
  check((data & KG_RING_STATUS_HALTED) != 0 && KG_RING_STATUS_RESP(data) == RespSlvErr, $sformatf(
        "RING_STATUS after SLVERR: %h", data));
  rd(KG_STATUS, data);
  check((data & KG_ST_PROMPT_RING_HALT) != 0, "prompt halt status bit not set");
  run_ticks(2 * 24_000);
  check(int'(u_mem.read64(PromptHead)) == head_before, $sformatf(
        "head moved from %0d to %0d after the failed burst", head_before, u_mem.read64(PromptHead)
        ));
  take_drops(1, dropped);
  check(dropped >= 16, $sformatf("only %0d records dropped while halted", dropped));
  counted = dropped;
  ring_start(1, PromptBase, 64, PromptHead, 1, 0);
  rd(KG_RING_STATUS(KG_RING_PROMPT), data);
  check((data & KG_RING_STATUS_RUNNING) != 0 && (data & KG_RING_STATUS_HALTED) == 0, $sformatf(
        "RING_STATUS after restart: %h", data));
  run_ticks(2 * 24_000);
  take_drops(1, dropped);
  counted += dropped;
  gap = seq_gap(1, mark - 1, ring_records[1].size(), "halt");
  // The failed burst's records are lost uncounted, and so are later records
  // written but never published
  check(gap >= counted + (u_mem.err_len + 1) / 4 && gap <= counted + 32, $sformatf(
        "halt: gap %0d, %0d counted, failed burst of %0d records",
        gap,
        counted,
        (u_mem.err_len + 1) / 4
        ));
  note($sformatf(
       "halt: gap %0d, %0d counted, failed burst of %0d records",
       gap,
       counted,
       (u_mem.err_len + 1) / 4
       ));
  check(seq_gap(0, 0, ring_records[0].size(), "measurement") == 0,
        "measurement ring gap before the reset");
  check_sequence(0, 0, "measurement ring");

  // Reset in the middle of a burst
  begin
    longint unsigned limit = tb_time + 48_000;
    while (!(axi_req.w_valid && axi_rsp.w_ready && !axi_req.w_last) && tb_time < limit)
    @(posedge clk);
    check(tb_time < limit, "no burst in progress to reset");
  end
  saved = ring_records[1];
  dump_records(1, "prompt_pre.txt");
  dump_records(0, "meas_pre.txt");
  ring_records[0].delete();
  ring_records[1].delete();
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  check(data == KG_ID_VALUE, "ID after the reset");
  rd_expect(KG_CHAN_ACTIVE_LO, 32'h0);
  rd_expect(KG_RING_SEQ(KG_RING_PROMPT), 32'h0);
  start_adc(out_dir);
  rings_setup(32'h0);
  run_ticks(5 * 24_000);
  ring_service(0);
  ring_service(1);
  check_sequence(1, 0, "prompt ring after reset");
  check_sequence(0, 0, "measurement ring after reset");
  check(ring_records[1].size() >= 24, $sformatf(
        "%0d prompts after the reset", ring_records[1].size()));
  take_drops(1, dropped);
  check(dropped == 0, $sformatf("%0d prompt drops after the reset", dropped));
  dump_records(1, "prompt.txt");
  dump_records(0, "meas.txt");
  note($sformatf(
       "after reset: %0d prompt and %0d measurement records, no gap",
       ring_records[1].size(),
       ring_records[0].size()
       ));
  note($sformatf(
       "memory: %0d outstanding at most, %0d reordered responses",
       u_mem.max_outstanding,
       u_mem.reordered
       ));
endtask
// ---------------------------------------------------------------------------
// Steps of the tracking scenarios
// ---------------------------------------------------------------------------

string step_name = "";
logic  step_failed = 1'b0;

task automatic step_begin(input string name);
  step_name = name;
  note($sformatf("step %s at tick %0d", name, tb_time));
endtask

task automatic step_fail(input string text);
  fail($sformatf("step %s: %s", step_name, text));
  step_failed = 1'b1;
endtask

// Channel state word, polled every 0.5 ms until (state & mask) == value holds
// in `stable` polls in a row, or the timeout or the end of the samples
task automatic poll_state(input int unsigned chan, input logic [31:0] mask,
                          input logic [31:0] value, input longint unsigned timeout_ticks,
                          output logic [31:0] state, input int unsigned stable = 1);
  longint unsigned limit = tb_time + timeout_ticks;
  longint unsigned budget = kv("ticks") - 14_000;
  int unsigned run = 0;
  if (limit > budget) limit = budget;
  do begin
    run_ticks(12_000);
    rd(KG_CHAN_STATE(chan), state);
    run = ((state & mask) == value) ? run + 1 : 0;
  end while (run < stable && tb_time < limit);
  if (run < stable)
    step_fail($sformatf(
              "channel %0d state %h at tick %0d, waited for %h under %h%s",
              chan,
              state,
              tb_time,
              value,
              mask,
              (limit == budget) ? " until the samples ran out" : ""
              ));
endtask

// Untimed host start at a rough state: zero phase and Doppler, nominal code rate
task automatic start_rough(input int unsigned chan, input logic [31:0] code_rate);
  for (int k = 0; k < 7; k++)
    wr(KG_CMD_WORD(k), (KG_CMD_WORD(k) == KG_CMD_CODE_RATE) ? code_rate : 32'h0);
  wr(KG_CMD_ISSUE, KG_CMD_ISSUE_CHAN(chan));
endtask

// ---------------------------------------------------------------------------
// top_slip_validity: the E1 channel starts on the truth and steps up to
// T_I = 100 ms, then its carrier steps by 0.35 cycle in the middle of a window
// ---------------------------------------------------------------------------

task automatic test_slip_validity();
  logic [31:0] data, state;
  int unsigned e1, headers, channels;
  longint unsigned slip_tick;
  load_setup({out_dir, "/setup.txt"});
  e1 = int'(kv("e1_chan"));
  slip_tick = kv("slip_tick");
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  wr(KG_TRK_PARAM(4), KG_TRK_P4_STEPUP_WINDOWS(1));
  configure_channel(e1);
  ring_start(0, MeasBase, 64, MeasHead, 4, 20_000);
  ring_start(1, PromptBase, 256, PromptHead, 16, 20_000);
  meas_grid_on(1000);
  start_channel(e1);

  step_begin("secondary sync");
  poll_state(e1, TrackSyncedMask, TrackSynced, 160 * 24_000, state);
  if (!step_failed) begin
    step_begin("T_I 100 ms");
    poll_state(e1, KG_CHAN_STATE_TI_MASK, KG_CHAN_STATE_TI_MASK, slip_tick - 24_000 - tb_time,
               state);
  end
  if (!step_failed) begin
    step_begin("slip and release");
    run_ticks(kv("ticks") - tb_time - 200);
  end
  ring_service(0);
  ring_service(1);
  dump_records(0, "meas.txt");
  dump_records(1, "prompt.txt");
  check_sequence(1, 0, "prompt ring");
  check_sequence(0, 0, "measurement ring");
  check_meas_structure(headers, channels);
  rd(KG_CHAN_CN0_SLIPS(e1), data);
  note($sformatf(
       "last step %s%s, %0d slips counted, %0d headers, %0d channel records",
       step_name,
       step_failed ? " (failed)" : "",
       KG_CHAN_SLIPS(
           data
       ),
       headers,
       channels
       ));
endtask

// ---------------------------------------------------------------------------
// top_prompt_burst: eight channels dump in the same tick, the memory never
// stalls, and every prompt must arrive
// ---------------------------------------------------------------------------

task automatic test_prompt_burst();
  logic [31:0] data;
  logic [31:0] full, fifo;
  load_setup({out_dir, "/setup.txt"});
  u_mem.aw_stall_pct  = 0;
  u_mem.w_stall_pct   = 0;
  u_mem.b_stall_pct   = 0;
  u_mem.b_latency_max = 0;
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  foreach (setup_lines[k]) begin
    if (setup_lines[k].key == "mem" && setup_lines[k].index >= KG_CODE_WIN_LFSR)
      wr(KG_WIN_WORD(KG_WIN_CODE, setup_lines[k].index), setup_lines[k].value[31:0]);
  end
  for (int c = 0; c < NumChan; c++) configure_channel(c);
  ring_start(0, MeasBase, 16, MeasHead, 1, 0);
  ring_start(1, PromptBase, 256, PromptHead, 1, 0);
  for (int c = 0; c < NumChan; c++) start_channel(c);
  run_ticks(kv("ticks") - tb_time - 200);
  ring_service(1);
  dump_records(1, "prompt.txt");
  rd(KG_RING_DROP_FULL(KG_RING_PROMPT), full);
  rd(KG_RING_DROP_FIFO(KG_RING_PROMPT), fifo);
  note($sformatf(
       "%0d prompt records, RING_DROP_FULL %0d, RING_DROP_FIFO %0d",
       ring_records[1].size(),
       full,
       fifo
       ));
  check(full == 0 && fifo == 0, $sformatf("prompts dropped: %0d full, %0d FIFO", full, fifo));
  check_sequence(1, 0, "prompt ring");
  check(ring_records[1].size() >= 16, "too few prompt records");
  check(u_corner.seen("all_slots_dump"), "no tick with every channel dumping");
endtask
