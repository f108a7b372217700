// Scenarios of the top-level tests, included in tb_top

localparam logic [31:0] MeasBase = 32'h8020_0F80;
localparam logic [31:0] MeasHead = 32'h8030_0008;
localparam logic [31:0] PromptBase = 32'h8010_0F00;
localparam logic [31:0] PromptHead = 32'h8030_0010;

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
  rd_expect(32'h000, 32'h4B47_4E53);
  rd_expect(32'h004, {8'd1, 8'd0, 8'(Cfg.num_engines), 8'(NumChan)});
  u_host.read_timed(32'h000, data, resp, latency);
  note($sformatf("register read: R taken %0d edges after AR", latency));

  t_first = tb_time;
  read_time(t);
  t_last = tb_time;
  check(t >= t_first && t <= t_last, $sformatf("TIME %0d outside %0d..%0d", t, t_first, t_last));

  // Parameter word with byte strobes
  wr(32'h1AC, 32'h1122_3344);
  begin
    logic [1:0] r;
    u_host.write(32'h1AC, 32'hAABB_CCDD, r, 4'b0101);
    check(r == RespOkay, "strobed write response");
  end
  rd_expect(32'h1AC, 32'h11BB_33DD);
  wr(32'h1AC, 32'h0);

  // Unmapped, unaligned, beyond the channels, read-only block
  rd(32'h0000_0038, data, RespSlvErr);
  rd(32'h0018_0000, data, RespSlvErr);
  rd(32'h0000_0002, data, RespSlvErr);
  wr(32'h0000_0038, 32'h1, RespSlvErr);
  if (NumChan < MaxChannels) begin
    rd(32'h1000 + 32'h40 * NumChan, data, RespSlvErr);
    wr(32'h1000 + 32'h40 * NumChan, 32'h1, RespSlvErr);
    wr(32'h3020, 32'(NumChan), RespSlvErr);
  end
  wr(32'h2000, 32'h1, RespSlvErr);
  rd(32'h1000 + 32'h20, data, RespSlvErr);
  rd_expect(32'h00C, 32'h0, 32'hFE00_0000);
endtask

// Loop coefficients of every E5a entry set to zero, after checking that the
// reset table is there
task automatic zero_e5a_loop_gains();
  logic [31:0] data;
  rd(32'h080000 + 4 * ((1 << 7) | (0 << 4) | 0), data);
  check(data != 0, "E5a step 0 pll2_k1 reads zero after reset");
  rd(32'h080000 + 4 * ((1 << 7) | (0 << 4) | 9), data);
  check(data == 0, "reserved loop table slot reads nonzero");
  for (int ti = 0; ti < 8; ti++)
    for (int slot = 0; slot < 9; slot++) wr(32'h080000 + 4 * ((1 << 7) | (ti << 4) | slot), 0);
  for (int slot = 0; slot < 9; slot++)
    rd_expect(32'h080000 + 4 * ((1 << 7) | (3 << 4) | slot), 32'h0);
endtask

// Timed host start of a channel from the "start" lines
task automatic start_channel(input int unsigned chan);
  logic [31:0] tick = 32'(kv("start_tick", chan));
  for (int k = 0; k < 7; k++) wr(32'h3000 + 4 * k, 32'(kv("start", chan * 8 + k)));
  wr(32'h301C, tick);
  check(tb_time + 64 < longint'(tick), $sformatf(
        "start of channel %0d issued at tick %0d, late for %0d", chan, tb_time, tick));
  wr(32'h3020, chan | (1 << 9));
  rd_expect(32'h3024, tick);
endtask

task automatic meas_grid_on(input int unsigned offset);
  wr(32'h1A4, offset);
  wr(32'h1A8, 32'd0);
  wr(32'h1A0, 32'd1);
endtask

// Sequence numbers of a ring: consecutive from first_seq, kinds as expected
task automatic check_sequence(input int unsigned r, input logic [31:0] first_seq,
                              input string name);
  logic [31:0] expect_seq = first_seq;
  int unsigned gaps = 0;
  foreach (ring_records[r][k]) begin
    logic [31:0] seq = ring_records[r][k][63:32];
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
    logic [ 7:0] kind = ring_records[0][k][31:24];
    logic [ 7:0] count = ring_records[0][k][23:16];
    logic [15:0] epoch = ring_records[0][k][5*64+:16];
    if (kind == 8'd0) begin
      check(pending == 0, $sformatf("header at %0d while %0d channel records missing", k, pending));
      if (headers != 0)
        check(epoch == last_epoch + 16'd1, $sformatf("epoch %0d after %0d", epoch, last_epoch));
      last_epoch = epoch;
      pending = count;
      headers++;
    end else begin
      check(kind == 8'd1 && pending != 0, $sformatf(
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
  reset_with_waiting_access(32'h010, 32'h0100_0000, 32'h000, data);
  check(data == 32'h4B47_4E53, $sformatf("ID read across reset: %h", data));
  rd_expect(32'h010, 32'h0100_0000);
  check(quiet_errors == 0, "ports active in reset");

  start_adc(out_dir);
  check_registers();
  load_code_memory(!shipped);
  configure_channel(chan);
  rd_expect(32'h2000 + 32'h40 * chan + 32'h20, 32'h0, 32'h0000_8000);
  if (!shipped) zero_e5a_loop_gains();

  // Rings and the epoch grid
  ring_start(0, MeasBase, 6, MeasHead, 1, 0);
  ring_start(1, PromptBase, 24, PromptHead, 1, 0);
  wr(32'h010, 32'h0600_0000);
  wr(32'h008, 32'h1);
  meas_grid_on(1000);

  start_channel(chan);
  wait_tick(kv("start_tick", chan) + 25);
  rd_expect(32'h2000 + 32'h40 * chan + 32'h20, 32'h0001_8000, 32'h00FF_8000);
  rd_expect(32'h030, 32'(1) << chan);

  if (shipped) begin
    // One dump's prompt record, E5a epochs are 1 ms
    run_ticks(ticks - tb_time - 200);
  end else begin
    fork
      u_pps.pulse(3100, 20);
    join_none
    run_ticks(ticks / 2 - tb_time);
    check(pps_expect_valid, "PPS edge not modelled");
    rd_expect(32'h020, 32'(pps_expect_time));
    rd_expect(32'h024, 32'(pps_expect_time >> 32));
    rd_expect(32'h028, 32'(pps_expect_phase));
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
    rd(32'h00C, data);
    check(data[26] && data[25], $sformatf("ring notifications not in STATUS %h", data));
    check(data[23], "PPS status bit not set");
    wr(32'h00C, 32'h0600_0000);
    rd_expect(32'h00C, 32'h0, 32'h0600_0000);
    repeat (3) @(posedge clk);
  end
  if (shipped) begin
    foreach (ring_records[1][k]) begin
      check(
          ring_records[1][k][31:24] == 8'd2 && ring_records[1][k][23:16] == 8'(chan) &&
            ring_records[1][k][15:8] == 8'd1,
          $sformatf("prompt record %0d header %h", k, ring_records[1][k][63:0]));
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
    logic [31:0] diff = ring_records[r][k][63:32] - ring_records[r][k-1][63:32];
    if (diff == 0 || diff[31])
      fail($sformatf(
           "%s: record %0d seq %h after %h",
           name,
           k,
           ring_records[r][k][63:32],
           ring_records[r][k-1][63:32]
           ));
    else gap += diff - 1;
  end
  return gap;
endfunction

// Reads and clears both drop counters of a ring
task automatic take_drops(input int unsigned r, output longint unsigned dropped);
  logic [31:0] full, fifo;
  rd(32'h400 + 32'h40 * r + 32'h20, full);
  rd(32'h400 + 32'h40 * r + 32'h24, fifo);
  wr(32'h400 + 32'h40 * r + 32'h20, 32'h0);
  wr(32'h400 + 32'h40 * r + 32'h24, 32'h0);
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
    if (setup_lines[k].key == "mem" && setup_lines[k].index >= 32'h2100)
      wr(32'h040000 + 4 * setup_lines[k].index, setup_lines[k].value[31:0]);
  end
  for (int c = 0; c < NumChan; c++) configure_channel(c);
  zero_e5a_loop_gains();
  ring_start(0, MeasBase, 16, MeasHead, 1, 0);
  wr(32'h440 + 32'h1C, prompt_seq);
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
  reset_with_waiting_access(32'h010, 32'h0, 32'h000, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  rings_setup(32'hFFFF_FFF0);
  wait_tick(kv("start_tick", 0) + 25);
  rd_expect(32'h030, 32'hFF);

  // Sequence wrap on a 16-record ring, drained every 0.1 ms
  run_ticks(3 * 24_000);
  check(ring_records[1].size() > 16 && ring_records[1][0][63:32] == 32'hFFFF_FFF0,
        "prompt sequence did not start at the written value");
  check(seq_gap(1, 0, ring_records[1].size(), "wrap") == 0, "gap around the wrap");
  note($sformatf(
       "wrap: %0d prompt records, last seq %0d", ring_records[1].size(), ring_records[1][$][63:32]
       ));

  // Ring full: the host stops reading for 3 ms
  wr(32'h00C, 32'hFFFF_FFFF);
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
  rd(32'h00C, data);
  check(data[30], "prompt drop status bit not set");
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
  wr(32'h010, 32'h0400_0000);
  wr(32'h008, 32'h1);
  wr(32'h00C, 32'hFFFF_FFFF);
  wait_irq(400_000, previous_at);
  ring_service(1);
  served = ring_records[1].size();
  wr(32'h00C, 32'h0400_0000);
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
  wr(32'h440 + 32'h28, 32'd1000);
  wr(32'h440 + 32'h2C, 32'd30_000);
  wr(32'h00C, 32'h0400_0000);
  wait_irq(400_000, previous_at);
  previous_time = irq_rise_time;
  wr(32'h00C, 32'h0400_0000);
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
  wr(32'h440 + 32'h28, 32'd1);
  wr(32'h440 + 32'h2C, 32'd0);
  run_ticks(24_000);
  take_drops(1, dropped);
  counted += dropped;
  mark = ring_records[1].size();
  gap  = seq_gap(1, 0, mark, "coalescing");
  check(gap == counted, $sformatf("coalescing: sequence gap %0d, drop counters %0d", gap, counted));

  // Error response: the next prompt burst answers SLVERR
  wr(32'h010, 32'h1000_0000);
  wr(32'h00C, 32'hFFFF_FFFF);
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
  rd(32'h440 + 32'h18, data);
  check(data[0] && data[3:2] == 2'b10, $sformatf("RING_STATUS after SLVERR: %h", data));
  rd(32'h00C, data);
  check(data[28], "prompt halt status bit not set");
  run_ticks(2 * 24_000);
  check(int'(u_mem.read64(PromptHead)) == head_before, $sformatf(
        "head moved from %0d to %0d after the failed burst", head_before, u_mem.read64(PromptHead)
        ));
  take_drops(1, dropped);
  check(dropped >= 16, $sformatf("only %0d records dropped while halted", dropped));
  counted = dropped;
  ring_start(1, PromptBase, 64, PromptHead, 1, 0);
  rd(32'h440 + 32'h18, data);
  check(data[1] && !data[0], $sformatf("RING_STATUS after restart: %h", data));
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
  reset_with_waiting_access(32'h010, 32'h0, 32'h000, data);
  check(data == 32'h4B47_4E53, "ID after the reset");
  rd_expect(32'h030, 32'h0);
  rd_expect(32'h440 + 32'h1C, 32'h0);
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
    rd(32'h2000 + 32'h40 * chan + 32'h20, state);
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
  for (int k = 0; k < 7; k++) wr(32'h3000 + 4 * k, (k == 4) ? code_rate : 32'h0);
  wr(32'h3020, chan);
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
  reset_with_waiting_access(32'h010, 32'h0, 32'h000, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  wr(32'h150, 32'h0001_0000);
  configure_channel(e1);
  ring_start(0, MeasBase, 64, MeasHead, 4, 20_000);
  ring_start(1, PromptBase, 256, PromptHead, 16, 20_000);
  meas_grid_on(1000);
  start_channel(e1);

  step_begin("secondary sync");
  poll_state(e1, 32'h0F, 32'h0B, 160 * 24_000, state);
  if (!step_failed) begin
    step_begin("T_I 100 ms");
    poll_state(e1, 32'h700, 32'h700, slip_tick - 24_000 - tb_time, state);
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
  rd(32'h2000 + 32'h40 * e1 + 32'h24, data);
  note($sformatf(
       "last step %s%s, %0d slips counted, %0d headers, %0d channel records",
       step_name,
       step_failed ? " (failed)" : "",
       data[31:16],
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
  reset_with_waiting_access(32'h010, 32'h0, 32'h000, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  foreach (setup_lines[k]) begin
    if (setup_lines[k].key == "mem" && setup_lines[k].index >= 32'h2100)
      wr(32'h040000 + 4 * setup_lines[k].index, setup_lines[k].value[31:0]);
  end
  for (int c = 0; c < NumChan; c++) configure_channel(c);
  ring_start(0, MeasBase, 16, MeasHead, 1, 0);
  ring_start(1, PromptBase, 256, PromptHead, 1, 0);
  for (int c = 0; c < NumChan; c++) start_channel(c);
  run_ticks(kv("ticks") - tb_time - 200);
  ring_service(1);
  dump_records(1, "prompt.txt");
  rd(32'h440 + 32'h20, full);
  rd(32'h440 + 32'h24, fifo);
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
