// kg_handover unit testbench. A probe model answers with the NCO state held
// for each channel, and every load is checked against a reference that works
// with whole positions and the modulo operator instead of the unit's
// compare-and-subtract steps.
module tb_handover;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgSmall;
  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned Watchdog = 2_000_000;
  localparam longint unsigned Frac = 64'd1 << 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Drivers act just after the falling edge and monitors sample on it, so
  // neither races the design's rising-edge updates
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  kg_chan_cfg_t chan_cfg[NumChan];
  kg_handover_cfg_t handover_cfg[NumChan];

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      handover_cfg[c] = kg_handover_cfg_of(chan_cfg[c]);
    end
  end
  kg_lock_flags_t lock_flags[NumChan];
  logic [TickW-1:0] time_now;
  kg_nco_cmd_t host_cmd;
  logic host_cmd_valid;
  kg_handover_req_t host_req;
  logic host_req_valid;
  logic host_req_ready;
  kg_handover_req_t lock_req;
  logic lock_req_valid;
  logic lock_req_ready;
  kg_probe_req_t probe_req;
  logic probe_req_valid;
  logic probe_req_ready;
  kg_probe_rsp_t probe_rsp;
  logic probe_rsp_valid;
  kg_nco_cmd_t cmd;
  logic cmd_valid;
  logic cmd_ready;
  kg_handover_rsp_t rsp;
  logic rsp_valid;

  kg_handover #(
      .Cfg(Cfg)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .handover_cfg   (handover_cfg),
      .lock_flags     (lock_flags),
      .time_now       (time_now),
      .host_cmd       (host_cmd),
      .host_cmd_valid (host_cmd_valid),
      .host_req       (host_req),
      .host_req_valid (host_req_valid),
      .host_req_ready (host_req_ready),
      .lock_req       (lock_req),
      .lock_req_valid (lock_req_valid),
      .lock_req_ready (lock_req_ready),
      .probe_req      (probe_req),
      .probe_req_valid(probe_req_valid),
      .probe_req_ready(probe_req_ready),
      .probe_rsp      (probe_rsp),
      .probe_rsp_valid(probe_rsp_valid),
      .cmd            (cmd),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .rsp            (rsp),
      .rsp_valid      (rsp_valid)
  );

  int errors = 0;
  int checks = 0;
  int cycles = 0;

  // Correct loads whose target position lies in another secondary period
  // than the source's, the requirements' corner case at handover
  int sec_boundary_loads = 0;

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("tb_handover: FAIL %s", what);
    end
  endtask

  // Tick counter, one tick every four cycles
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles[1:0] == 2'd3) time_now <= time_now + 1'b1;
    if (cycles > Watchdog) begin
      $display("tb_handover: FAIL watchdog");
      $fatal(1);
    end
    cmd_ready <= ($urandom_range(3) != 0);
  end

  // Probe model: NCO state and generation per channel. A channel probed
  // again within one handover is moved on by its code rate over the ticks
  // between the two probes.
  kg_nco_state_t nco_of[NumChan];
  logic [GenW-1:0] gen_of[NumChan];
  logic [NumChan-1:0] active_of;
  logic [TickW-1:0] probed_at[NumChan];
  logic [NumChan-1:0] probed;
  int probes = 0;

  function automatic kg_nco_state_t advance(input kg_nco_state_t s, input longint unsigned ticks);
    longint unsigned pos;
    pos = longint'(s.code_chip) * Frac + longint'(s.code_frac) + longint'(s.code_rate) * ticks;
    while (pos >= 64'd4092 * Frac) begin
      pos = pos - 64'd4092 * Frac;
      if (s.code_sec == 7'd24) begin
        s.code_sec = '0;
        s.code_period = s.code_period + 1'b1;
      end else begin
        s.code_sec = s.code_sec + 1'b1;
      end
    end
    s.code_chip = ChipW'(pos / Frac);
    s.code_frac = 32'(pos % Frac);
    advance = s;
  endfunction

  initial begin
    probe_req_ready = 1'b0;
    probe_rsp_valid = 1'b0;
    probe_rsp = '0;
    forever begin
      kg_probe_req_t r;
      step();
      if (!probe_req_valid) continue;
      repeat ($urandom_range(3)) step();
      probe_req_ready = 1'b1;
      r = probe_req;
      step();
      probe_req_ready = 1'b0;
      probes++;
      repeat ($urandom_range(1, 20)) step();
      probe_rsp.chan = r.chan;
      probe_rsp.gen = gen_of[r.chan];
      probe_rsp.active = active_of[r.chan];
      probe_rsp.band = chan_cfg[r.chan].band;
      // Now and then the probe tick has passed and a later tick is reported
      probe_rsp.tick = r.tick + (($urandom_range(3) == 0) ? 32'd5 : 32'd0);
      if (probed[r.chan]) begin
        nco_of[r.chan] = advance(nco_of[r.chan], longint'(probe_rsp.tick - probed_at[r.chan]));
      end
      probed[r.chan] = 1'b1;
      probed_at[r.chan] = probe_rsp.tick;
      probe_rsp.nco = nco_of[r.chan];
      probe_rsp_valid = 1'b1;
      step();
      probe_rsp_valid = 1'b0;
    end
  end

  kg_nco_cmd_t cmds[$];
  kg_handover_rsp_t rsps[$];
  logic [TickW-1:0] probe_tick_seen[$];

  // Monitors sample at the falling edge, where every output is settled
  always @(negedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) cmds.push_back(cmd);
    if (rst_n && rsp_valid) rsps.push_back(rsp);
    if (rst_n && probe_rsp_valid && chan_cfg[probe_rsp.chan].band == BandE1) begin
      probe_tick_seen.push_back(probe_rsp.tick);
    end
  end

  // Requests drop on the edge that accepts them, as a registered source would
  always @(posedge clk) begin
    if (host_req_valid && host_req_ready) host_req_valid <= 1'b0;
    if (lock_req_valid && lock_req_ready) lock_req_valid <= 1'b0;
  end

  // Reference load for source state s and offset (E5a chips)
  task automatic expected_load(input kg_nco_state_t s, input int offset, output int sec,
                               output int chip, output longint unsigned frac,
                               output logic [PeriodW-1:0] period);
    longint unsigned e1_period_units;
    longint unsigned e5_period_units;
    longint unsigned pos;
    longint signed e5;
    longint unsigned e5_pos;
    int periods;
    e1_period_units = 64'd102300 * Frac;
    e5_period_units = 64'd1023000 * Frac;
    pos = (longint'(s.code_sec) * 4092 + longint'(s.code_chip)) * Frac + longint'(s.code_frac)
        + longint'(s.code_rate) * 2048;
    periods = int'(pos / e1_period_units);
    pos = pos % e1_period_units;
    e5 = longint'(pos) * 10 + longint'(offset) * longint'(Frac);
    if (e5 < 0) begin
      e5 = e5 + longint'(e5_period_units);
      periods = periods - 1;
    end else if (e5 >= longint'(e5_period_units)) begin
      e5 = e5 - longint'(e5_period_units);
      periods = periods + 1;
    end
    e5_pos = longint'(e5);
    sec = int'(e5_pos / (64'd10230 * Frac));
    chip = int'((e5_pos / Frac) % 64'd10230);
    frac = e5_pos % Frac;
    period = s.code_period + PeriodW'(periods);
  endtask

  // The code fields of the last request: random, and never the target's
  // active ones, so a load that took them from the configuration shows
  kg_code_cfg_t last_req_code;

  task automatic request(input int source, input int target, input logic by_lock);
    kg_handover_req_t r;
    r.source = ChanW'(source);
    r.target = ChanW'(target);
    r.from_host = !by_lock;
    r.code = kg_code_cfg_t'({$urandom, $urandom, $urandom});
    r.code.band = BandE5a;
    r.code.code_slot = chan_cfg[target].code_slot + 5'd1;
    last_req_code = r.code;
    step();
    if (by_lock) begin
      lock_req = r;
      lock_req_valid = 1'b1;
      while (lock_req_valid) step();
    end else begin
      host_req = r;
      host_req_valid = 1'b1;
      while (host_req_valid) step();
    end
  endtask

  task automatic wait_rsp(output kg_handover_rsp_t r);
    int guard = 0;
    while (rsps.size() == 0 && guard < 20000) begin
      step();
      guard++;
    end
    check(rsps.size() != 0, "response arrives");
    r = (rsps.size() != 0) ? rsps.pop_front() : '0;
  endtask

  // One handover from channel 0 (E1) to channel 1 (E5a) and its checks
  task automatic handover(input kg_nco_state_t s, input int offset, input string name);
    kg_handover_rsp_t r;
    kg_nco_cmd_t c;
    int sec;
    int chip;
    longint unsigned frac;
    logic [PeriodW-1:0] period;
    real carrier;
    real code;
    int probe_count;
    nco_of[0] = s;
    probed = '0;
    chan_cfg[1].band_offset = 16'(offset);
    gen_of[1] = gen_of[1] + 8'd1;
    probe_tick_seen.delete();
    request(0, 1, 1'b0);
    wait_rsp(r);

    // The state used is the last probe's. Its tick must lie more than 2,048
    // ticks past the source's last epoch boundary, so that no loop update can
    // apply between n0 and n1, and the source is probed again only if the
    // first probe was closer than 2,112 ticks to it.
    probe_count = probe_tick_seen.size();
    check(longint'(nco_of[0].code_chip) * Frac + longint'(nco_of[0].code_frac)
          > longint'(nco_of[0].code_rate) * 2048, {name, ": no update due between n0 and n1"});
    check(probe_count == (longint'(s.code_chip) * Frac + longint'(s.code_frac)
          < longint'(s.code_rate) * 2112 ? 2 : 1), $sformatf(
          "%s: %0d source probes", name, probe_count));
    s = nco_of[0];
    check(r.status == HoDone && r.target == 1, {name, ": done"});
    check(cmds.size() == 1, {name, ": one load"});
    if (cmds.size() != 1) return;
    c = cmds.pop_front();
    expected_load(s, offset, sec, chip, frac, period);
    check(c.op == CmdLoad && c.src == SrcLoad && c.chan == 1 && c.gen == gen_of[1], {
          name, ": header and target generation"});
    check(c.code == last_req_code, {name, ": code fields of the request"});
    check(probe_count != 0 && c.apply_tick == probe_tick_seen[probe_count-1] + 32'd2048, {
          name, ": applies 2048 ticks after the last source probe"});
    check(
        int'(c.nco.code_sec) == sec && int'(c.nco.code_chip) == chip
          && longint'(c.nco.code_frac) == frac,
        $sformatf(
        "%s: position %0d/%0d/%0h expected %0d/%0d/%0h",
        name,
        c.nco.code_sec,
        c.nco.code_chip,
        c.nco.code_frac,
        sec,
        chip,
        frac
        ));
    check(c.nco.code_period == period, {name, ": period count"});
    if (c.nco.code_period == period && period != s.code_period && int'(c.nco.code_sec) == sec
        && int'(c.nco.code_chip) == chip) begin
      sec_boundary_loads++;
    end
    // Nominal E5a rate plus the code Doppler of the E1 carrier (1/154 chip per cycle)
    code = 10.23e6 / 24.0e6 * 4294967296.0 + real'(s.carr_rate) / 154.0;
    check(
        real'(c.nco.code_rate) - code <= 1.0 && code - real'(c.nco.code_rate) <= 1.0
          && c.code_rate == c.nco.code_rate,
        $sformatf("%s: code rate %0d for %0.2f", name, c.nco.code_rate, code));
    carrier = real'(s.carr_rate) * 115.0 / 154.0;
    check(
        real'(c.nco.carr_rate) - carrier <= 1.0 && carrier - real'(c.nco.carr_rate) <= 1.0
          && c.carr_rate == c.nco.carr_rate,
        $sformatf("%s: carrier %0d for %0.2f", name, c.nco.carr_rate, carrier));
  endtask

  // A host command seen on the command bus, as kg_host issues it
  task automatic host_command(input int chan, input logic [TickW-1:0] apply_tick);
    host_cmd = '0;
    host_cmd.op = CmdStop;
    host_cmd.src = SrcHost;
    host_cmd.chan = ChanW'(chan);
    host_cmd.apply_tick = apply_tick;
    host_cmd_valid = 1'b1;
    step();
    host_cmd_valid = 1'b0;
  endtask

  task automatic expect_reject(input int source, input int target,
                               input kg_handover_status_e status, input string name);
    kg_handover_rsp_t r;
    int probes_before;
    probes_before = probes;
    request(source, target, 1'b1);
    wait_rsp(r);
    check(r.status == status && r.target == ChanW'(target), $sformatf(
          "%s: rejected with status %0d target %0d", name, r.status, r.target));
    check(cmds.size() == 0 && probes == probes_before, {name, ": no probe and no load"});
  endtask

  initial begin
    kg_nco_state_t s;
    kg_handover_rsp_t r;
    for (int ch = 0; ch < NumChan; ch++) begin
      chan_cfg[ch] = '0;
      lock_flags[ch] = '0;
      nco_of[ch] = '0;
      gen_of[ch] = 8'(ch * 7);
    end
    active_of = '1;
    probed = '0;
    chan_cfg[1].band = BandE5a;
    chan_cfg[2].band = BandE5a;
    lock_flags[0].state = ChTrack;
    lock_flags[0].synced = 1'b1;
    time_now = 32'hFFFF_F000;
    host_req = '0;
    lock_req = '0;
    host_req_valid = 1'b0;
    lock_req_valid = 1'b0;
    host_cmd = '0;
    host_cmd_valid = 1'b0;
    repeat (5) step();
    rst_n = 1'b1;
    repeat (2) step();

    // End of the secondary period: index 24, chip 4030 crosses into index 0
    s = '0;
    s.code_sec = 7'd24;
    s.code_chip = 14'd4030;
    s.code_frac = 32'h8000_0000;
    s.code_rate = 32'd183073014;
    s.carr_rate = 32'sd357913;
    s.code_period = 16'd7;
    handover(s, 0, "end of period");
    handover(s, 10230, "end of period, largest offset");

    // Negative offset at index 0
    s.code_sec  = 7'd0;
    s.code_chip = 14'd2;
    s.code_frac = 32'd12345;
    s.carr_rate = -32'sd123456;
    handover(s, -10230, "negative offset at index 0");
    handover(s, -17, "small negative offset at index 0");

    // A source whose code rate carries its DLL's correction of the moment:
    // 59 units over the aided rate of its carrier, as in the end-to-end flow
    s.code_sec = 7'd0;
    s.code_chip = 14'd133;
    s.code_frac = 32'd1036643545;
    s.code_rate = 32'd183072783;
    s.carr_rate = -32'sd395570;
    handover(s, 0, "source code rate with a DLL correction");

    // Random positions, rates and offsets
    for (int n = 0; n < 60; n++) begin
      s.code_sec = SecW'($urandom_range(24));
      s.code_chip = ChipW'($urandom_range(4091));
      s.code_frac = $urandom;
      s.code_rate = 32'd183073014 + 32'($urandom_range(2000)) - 32'd1000;
      s.carr_rate = $signed(32'($urandom_range(1800000))) - 32'sd900000;
      s.code_period = 16'($urandom);
      handover(s, $urandom_range(20460) - 10230, $sformatf("random %0d", n));
    end

    // Rejections
    lock_flags[0].synced = 1'b0;
    expect_reject(0, 1, HoNotSynced, "unsynchronized source");
    lock_flags[0].synced = 1'b1;
    lock_flags[0].state  = ChCoast;
    expect_reject(0, 1, HoNotSynced, "coasting source");
    lock_flags[0].state = ChTrack;
    chan_cfg[1].band_offset = 16'sd10231;
    expect_reject(0, 1, HoBadOffset, "offset beyond a millisecond");
    chan_cfg[1].band_offset = -16'sd10231;
    expect_reject(0, 1, HoBadOffset, "negative offset beyond a millisecond");
    chan_cfg[1].band_offset = '0;
    expect_reject(1, 2, HoBadBand, "E5a source");

    // An idle target is loaded like an active one, with the generation its
    // probe reports, which starts it
    active_of[1] = 1'b0;
    s = '0;
    s.code_sec = 7'd11;
    s.code_chip = 14'd2500;
    s.code_rate = 32'd183073014;
    s.carr_rate = -32'sd200000;
    handover(s, 0, "idle target");
    active_of[1] = 1'b1;

    // Within 2,112 ticks of an epoch boundary the source is probed again
    s.code_sec = 7'd3;
    s.code_chip = 14'd40;
    s.code_frac = '0;
    s.code_rate = 32'd183073014;
    handover(s, 0, "source just past an epoch boundary");

    // Host commands with their own apply tick. One to another channel, or
    // one to the source that has applied before n0, leaves the handover
    // alone. One to the source that applies after n0, written before the
    // request or between the probe and the load, refuses it without a load.
    host_command(3, time_now + 32'd1000);
    handover(s, 0, "host command to another channel");
    host_command(0, time_now + 32'd20);
    repeat (200) step();
    handover(s, 0, "host command to the source applied before n0");
    host_command(0, time_now + 32'd1500);
    probed = '0;
    request(0, 1, 1'b0);
    wait_rsp(r);
    check(r.status == HoNotSynced && r.target == 1, "source with a host command pending refused");
    check(cmds.size() == 0, "no load while the source has a host command pending");
    repeat (6000) step();
    probed = '0;
    probe_tick_seen.delete();
    request(0, 1, 1'b0);
    while (probe_tick_seen.size() == 0) step();
    repeat (10) step();
    host_command(0, probe_tick_seen[0] + 32'd1000);
    wait_rsp(r);
    check(r.status == HoNotSynced && r.target == 1, "host command between n0 and n1 refuses the handover");
    check(cmds.size() == 0, "no load after a host command between n0 and n1");
    repeat (6000) step();
    handover(s, 0, "after the host commands have applied");

    // A host command to the source taken after the load has left, in the last
    // 512 ticks before n1. One that applies at or before n1 withdraws the
    // load with a stop of the target for n1; one due after n1 does not matter.
    for (int late = 0; late < 4; late++) begin
      kg_nco_cmd_t load;
      logic [TickW-1:0] n1;
      probed = '0;
      probe_tick_seen.delete();
      cmds.delete();
      request(0, 1, 1'b0);
      while (cmds.size() == 0) step();
      load = cmds[0];
      n1 = load.apply_tick;
      check(load.op == CmdLoad && !kg_tick_reached(time_now, n1), "late window: load leaves before n1");
      while (!kg_tick_reached(time_now, n1 - 32'd400 + 32'(late * 120))) step();
      host_command(0, (late == 3) ? n1 + 32'd1 : n1 - 32'(late * 100));
      wait_rsp(r);
      if (late == 3) begin
        check(r.status == HoDone && cmds.size() == 1, "host command due after n1 leaves the handover done");
        check(kg_tick_reached(time_now, n1), "a handover is answered at n1");
      end else begin
        check(r.status == HoNotSynced && r.target == 1, $sformatf(
              "late host command %0d refuses the handover", late));
        check(cmds.size() == 2 && cmds[1].op == CmdStop && cmds[1].chan == 1 && cmds[1].apply_tick == n1,
              $sformatf("late host command %0d stops the target at n1", late));
      end
      cmds.delete();
      repeat (6000) step();
    end
    handover(s, 0, "after the late host commands");

    // Host and kg_lock requests together are both served
    fork
      request(0, 1, 1'b0);
      request(0, 2, 1'b1);
    join
    wait_rsp(r);
    wait_rsp(r);
    check(cmds.size() == 2, "two loads for two requests");
    check(cmds.size() == 2 && cmds[0].chan != cmds[1].chan, "one load per target");
    cmds.delete();

    // Reset while a handover waits for its probes: no load and no response
    // afterwards, nothing accepted in the first cycle, then a clean handover
    host_req.source = 6'd0;
    host_req.target = 6'd1;
    host_req.from_host = 1'b1;
    host_req_valid = 1'b1;
    while (host_req_valid) step();
    repeat (4) step();
    rst_n = 1'b0;
    repeat (3) step();
    check(!cmd_valid && !rsp_valid && !probe_req_valid, "outputs low in reset");
    rst_n = 1'b1;
    host_req_valid = 1'b1;
    #1;
    check(!host_req_ready, "nothing accepted in the first cycle after reset");
    step();
    host_req_valid = 1'b0;
    repeat (60) step();
    check(cmds.size() == 0 && rsps.size() == 0, "the interrupted handover leaves nothing");
    rsps.delete();
    handover(s, 100, "after reset");

    if (checks < 300) begin
      $display("tb_handover: FAIL only %0d checks ran", checks);
      $fatal(1);
    end
    $display("tb_handover: corner case secondary_boundary_at_handover %0d", sec_boundary_loads);
    if (sec_boundary_loads == 0) begin
      $display("tb_handover: FAIL no handover crossed a secondary-code boundary");
      $fatal(1);
    end
    if (errors != 0) begin
      $display("tb_handover: FAIL %0d of %0d checks", errors, checks);
      $fatal(1);
    end
    $display("tb_handover: PASS %0d checks", checks);
    $finish;
  end

endmodule
