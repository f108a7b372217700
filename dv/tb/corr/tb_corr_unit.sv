// Directed sanity test of the correlator array with one E1 and one E5a channel

module tb_corr_unit;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgSmall;
  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned NumCodeReaders = NumChan + 1;

  localparam int unsigned ChE1 = 0;
  localparam int unsigned ChE5 = 5;
  localparam int unsigned ChSlew = 2;
  localparam int unsigned E1Slot = 0;
  localparam int unsigned E5Slot = 1;
  localparam int unsigned StartTick = 3000;
  localparam int unsigned Amplitude = 4;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  // Test signal rates, faster than the real chip rates to keep the run short
  localparam logic [31:0] E1CodeRate = 32'(longint'(0.34 * 4294967296.0));
  localparam logic [31:0] E5CodeRate = 32'(longint'(0.70 * 4294967296.0));
  localparam logic signed [31:0] E1CarrRate = 32'sd42949673;  // 0.01 cycle per tick
  localparam logic signed [31:0] E5CarrRate = -32'sd25769804;  // -0.006 cycle per tick
  localparam logic [LfsrW-1:0] TapsA = 14'h2B03;
  localparam logic [LfsrW-1:0] TapsB = 14'h1A4D;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR @%0t: %s", $time, text);
  endtask

  // ---------------------------------------------------------------------------
  // Time base and samples
  // ---------------------------------------------------------------------------

  logic [1:0] tick_phase;
  logic [31:0] tick;
  logic running;
  kg_tick_sample_t sample;
  logic sample_valid;

  // Code tables of the test
  bit e1_pilot[E1CodeLen];
  bit e1_data[E1CodeLen];
  bit e5_pilot[E5CodeLen];
  bit e5_data[E5CodeLen];
  bit e1_sec[E1SecLen];
  bit e5_sec[E5SecLen];
  logic [LfsrW-1:0] seed_pa;
  logic [LfsrW-1:0] seed_pb;
  logic [LfsrW-1:0] seed_da;
  logic [LfsrW-1:0] seed_db;

  // Samples as sent, for the reference correlator
  localparam int unsigned MaxTicks = 260000;
  kg_sample_t sent_e1[MaxTicks];
  kg_sample_t sent_e5a[MaxTicks];

  // True signal state at the start tick
  longint unsigned e1_pos0;
  longint unsigned e5_pos0;
  longint unsigned e1_carr0;
  longint unsigned e5_carr0;
  int blank_first;
  int blank_last;

  function automatic longint unsigned code_span(input int unsigned len);
    code_span = longint'(len) << 32;
  endfunction

  function automatic longint unsigned code_pos(input longint unsigned pos0, input logic [31:0] rate,
                                               input int unsigned len, input longint n);
    longint unsigned span;
    span = code_span(len);
    code_pos = (pos0 + longint'(n - StartTick) * longint'(rate)) % span;
  endfunction

  function automatic longint unsigned carr_pos(input longint unsigned carr0,
                                               input logic signed [31:0] rate, input longint n);
    carr_pos = carr0 + longint'(n - StartTick) * longint'(rate);
  endfunction

  function automatic logic signed [3:0] quantize(input real value);
    int rounded;
    rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (rounded > 7) rounded = 7;
    if (rounded < -7) rounded = -7;
    quantize = 4'(rounded);
  endfunction

  function automatic kg_sample_t make_sample(input int replica, input longint unsigned carr,
                                             input bit blank);
    real angle;
    int  noise_i;
    int  noise_q;
    angle = 6.283185307179586 * real'(carr[31:0]) / 4294967296.0;
    noise_i = $urandom_range(2) - 1;
    noise_q = $urandom_range(2) - 1;
    make_sample.i = quantize((real'(Amplitude) * real'(replica)) * $cos(angle) + real'(noise_i));
    make_sample.q = quantize((real'(Amplitude) * real'(replica)) * $sin(angle) + real'(noise_q));
    make_sample.blank = blank;
    if (blank) begin
      make_sample.i = '0;
      make_sample.q = '0;
    end
  endfunction

  function automatic kg_tick_sample_t signal_at(input longint n);
    longint unsigned pos;
    int chip;
    int replica;
    signal_at.tick = 32'(n);
    if (n < StartTick) begin
      signal_at.e1  = make_sample(0, 0, 1'b0);
      signal_at.e5a = make_sample(0, 0, 1'b0);
    end else begin
      pos = code_pos(e1_pos0, E1CodeRate, E1CodeLen, n);
      chip = int'(pos >> 32);
      replica = (e1_pilot[chip] ^ pos[31]) ? -1 : 1;
      signal_at.e1 = make_sample(replica, carr_pos(e1_carr0, E1CarrRate, n),
                                 (n >= blank_first) && (n <= blank_last));
      pos = code_pos(e5_pos0, E5CodeRate, E5CodeLen, n);
      chip = int'(pos >> 32);
      replica = e5_pilot[chip] ? -1 : 1;
      signal_at.e5a = make_sample(replica, carr_pos(e5_carr0, E5CarrRate, n), 1'b0);
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_phase <= '0;
      tick <= '0;
      running <= 1'b0;
      sample_valid <= 1'b0;
    end else begin
      running <= 1'b1;
      tick_phase <= tick_phase + 1'b1;
      if (running && tick_phase == 2'd3) begin
        tick <= tick + 1'b1;
      end
      if (tick_phase == 2'd3) begin
        kg_tick_sample_t next_sample;
        next_sample = signal_at(running ? longint'(tick) + 1 : 0);
        sample <= next_sample;
        sample_valid <= 1'b1;
        if (running && tick + 1 < MaxTicks) begin
          sent_e1[tick+1]  = next_sample.e1;
          sent_e5a[tick+1] = next_sample.e5a;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test with the code memory
  // ---------------------------------------------------------------------------

  kg_chan_cfg_t chan_cfg[NumChan];
  kg_corr_cfg_t corr_cfg[NumChan];
  logic [LfsrW-1:0] lfsr_taps_a[1 << LfsrSetW];

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      corr_cfg[c] = kg_corr_cfg_of(chan_cfg[c]);
    end
  end
  logic [LfsrW-1:0] lfsr_taps_b[1 << LfsrSetW];

  logic [NumCodeReaders-1:0] code_rd_valid;
  logic [CodeAddrW-1:0] code_rd_addr[NumCodeReaders];
  logic [NumCodeReaders-1:0] code_rd_grant;
  logic code_rsp_valid;
  logic [$clog2(NumCodeReaders)-1:0] code_rsp_id;
  logic [31:0] code_rsp_data;
  logic [NumChan-1:0] sec_rd_valid;
  logic [SecAddrW-1:0] sec_rd_addr[NumChan];
  logic [NumChan-1:0] sec_rd_grant;
  logic sec_rsp_valid;
  logic [$clog2(NumChan)-1:0] sec_rsp_id;
  logic [31:0] sec_rsp_data;
  logic [CodeAddrW-1:0] corr_code_rd_addr[NumChan];

  kg_mem_req_t mem_req;
  logic mem_req_valid;
  logic mem_req_ready;
  kg_mem_rsp_t mem_rsp;
  logic mem_rsp_valid;

  always_comb begin
    code_rd_valid[NumChan] = 1'b0;
    code_rd_addr[NumChan]  = '0;
    for (int c = 0; c < NumChan; c++) begin
      code_rd_addr[c] = corr_code_rd_addr[c];
    end
  end

  kg_code_mem #(
      .Cfg          (Cfg),
      .NumReaders   (NumCodeReaders),
      .NumSecReaders(NumChan)
  ) u_code_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (code_rd_valid),
      .rd_addr       (code_rd_addr),
      .rd_grant      (code_rd_grant),
      .rsp_valid     (code_rsp_valid),
      .rsp_id        (code_rsp_id),
      .rsp_data      (code_rsp_data),
      .sec_rd_valid  (sec_rd_valid),
      .sec_rd_addr   (sec_rd_addr),
      .sec_rd_grant  (sec_rd_grant),
      .sec_rsp_valid (sec_rsp_valid),
      .sec_rsp_id    (sec_rsp_id),
      .sec_rsp_data  (sec_rsp_data),
      .lfsr_taps_a   (lfsr_taps_a),
      .lfsr_taps_b   (lfsr_taps_b),
      .host_req      (mem_req),
      .host_req_valid(mem_req_valid),
      .host_req_ready(mem_req_ready),
      .host_rsp      (mem_rsp),
      .host_rsp_valid(mem_rsp_valid)
  );

  kg_nco_cmd_t src_cmd[5];
  logic [4:0] src_valid;
  logic [4:0] src_ready;
  kg_dump_t dump;
  logic dump_valid;
  logic dump_ready;
  kg_prompt_t prompt;
  logic prompt_valid;
  kg_probe_req_t probe_req;
  logic probe_req_valid;
  logic probe_req_ready;
  kg_probe_rsp_t probe_rsp;
  logic probe_rsp_valid;
  logic snap_req;
  logic [TickW-1:0] snap_tick;
  kg_probe_rsp_t snap_nco;
  logic snap_nco_valid;
  logic [NumChan-1:0] chan_active;
  logic [GenW-1:0] chan_gen[NumChan];
  kg_corr_events_t events;

  kg_corr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .tick_phase        (tick_phase),
      .sample            (sample),
      .sample_valid      (sample_valid),
      .corr_cfg          (corr_cfg),
      .lfsr_taps_a       (lfsr_taps_a),
      .lfsr_taps_b       (lfsr_taps_b),
      .code_rd_valid     (code_rd_valid[NumChan-1:0]),
      .code_rd_addr      (corr_code_rd_addr),
      .code_rd_grant     (code_rd_grant[NumChan-1:0]),
      .code_rsp_valid    (code_rsp_valid),
      .code_rsp_id       (code_rsp_id),
      .code_rsp_data     (code_rsp_data),
      .sec_rd_valid      (sec_rd_valid),
      .sec_rd_addr       (sec_rd_addr),
      .sec_rd_grant      (sec_rd_grant),
      .sec_rsp_valid     (sec_rsp_valid),
      .sec_rsp_id        (sec_rsp_id),
      .sec_rsp_data      (sec_rsp_data),
      .loop_cmd          (src_cmd[0]),
      .loop_cmd_valid    (src_valid[0]),
      .loop_cmd_ready    (src_ready[0]),
      .lock_cmd          (src_cmd[1]),
      .lock_cmd_valid    (src_valid[1]),
      .lock_cmd_ready    (src_ready[1]),
      .handover_cmd      (src_cmd[2]),
      .handover_cmd_valid(src_valid[2]),
      .handover_cmd_ready(src_ready[2]),
      .acq_cmd           (src_cmd[3]),
      .acq_cmd_valid     (src_valid[3]),
      .acq_cmd_ready     (src_ready[3]),
      .host_cmd          (src_cmd[4]),
      .host_cmd_valid    (src_valid[4]),
      .host_cmd_ready    (src_ready[4]),
      .dump              (dump),
      .dump_valid        (dump_valid),
      .dump_ready        (dump_ready),
      .prompt            (prompt),
      .prompt_valid      (prompt_valid),
      .probe_req         (probe_req),
      .probe_req_valid   (probe_req_valid),
      .probe_req_ready   (probe_req_ready),
      .probe_rsp         (probe_rsp),
      .probe_rsp_valid   (probe_rsp_valid),
      .snap_req          (snap_req),
      .snap_tick         (snap_tick),
      .snap_nco          (snap_nco),
      .snap_nco_valid    (snap_nco_valid),
      .chan_active       (chan_active),
      .chan_gen          (chan_gen),
      .events            (events)
  );

  // ---------------------------------------------------------------------------
  // Event counters and dump capture
  // ---------------------------------------------------------------------------

  int late_events = 0;
  int stale_events = 0;
  int overrun_events = 0;
  int sat_events = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      late_events += int'(events.late_cmd);
      stale_events += int'(events.stale_drop);
      overrun_events += int'(events.overrun);
      sat_events += int'(events.sat);
    end
  end

  kg_dump_t dumps[NumChan][$];
  int prompts[NumChan];

  // Dump latency: from the cycle in which the last sample of the epoch enters
  // its slot to the first cycle the dump is offered. Samples appear in phase 0
  // and are captured there, so slot s takes them in phase s, slot 0 a tick later.
  function automatic longint slot_entry(input logic [31:0] at, input logic [ChanW-1:0] chan);
    int slot;
    slot = int'(chan) % SlotsPerEngine;
    slot_entry = tick_cycle[at-1] + longint'((slot == 0) ? SlotsPerEngine : slot);
  endfunction

  longint cycle = 0;
  longint tick_cycle[MaxTicks];
  longint dump_latency_min = 1000000;
  longint dump_latency_max = 0;
  bit dump_offered = 1'b0;
  longint prompt_latency_min = 1000000;
  longint prompt_latency_max = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && tick_phase == 2'd0 && tick < MaxTicks) tick_cycle[tick] = cycle;
    if (rst_n && dump_valid && !dump_offered) begin
      longint latency;
      latency = cycle - slot_entry(dump.tick, dump.chan);
      if (latency < dump_latency_min) dump_latency_min = latency;
      if (latency > dump_latency_max) dump_latency_max = latency;
    end
    dump_offered = dump_valid && !dump_ready;
    if (rst_n && prompt_valid) begin
      longint latency;
      latency = cycle - slot_entry(prompt.tick, prompt.chan);
      if (latency < prompt_latency_min) prompt_latency_min = latency;
      if (latency > prompt_latency_max) prompt_latency_max = latency;
    end
  end

  always @(posedge clk) begin
    dump_ready <= ($urandom_range(99) < 70);
    if (rst_n && dump_valid && dump_ready) begin
      dumps[dump.chan].push_back(dump);
    end
    if (rst_n && prompt_valid) begin
      prompts[prompt.chan]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus tasks
  // ---------------------------------------------------------------------------

  // Inputs change just after a falling edge and handshakes are checked
  // there, so a ready is seen in the cycle whose rising edge takes the transfer.
  task automatic settle();
    @(negedge clk);
    #1;
  endtask

  task automatic mem_write(input logic [15:0] addr, input logic [31:0] data);
    settle();
    mem_req.write = 1'b1;
    mem_req.addr  = addr;
    mem_req.data  = data;
    mem_req_valid = 1'b1;
    #1;
    while (!mem_req_ready) settle();
    @(posedge clk);
    #1;
    mem_req_valid = 1'b0;
  endtask

  task automatic send(input int source, input kg_nco_cmd_t cmd);
    settle();
    src_cmd[source]   = cmd;
    src_valid[source] = 1'b1;
    #1;
    while (!src_ready[source]) settle();
    @(posedge clk);
    #1;
    src_valid[source] = 1'b0;
  endtask

  task automatic probe(input int chan, input logic [31:0] at, output kg_probe_rsp_t rsp);
    settle();
    probe_req.chan  = ChanW'(chan);
    probe_req.tick  = at;
    probe_req_valid = 1'b1;
    #1;
    while (!probe_req_ready) settle();
    @(posedge clk);
    #1;
    probe_req_valid = 1'b0;
    while (!probe_rsp_valid) settle();
    rsp = probe_rsp;
  endtask

  task automatic wait_tick(input logic [31:0] at);
    while (!kg_tick_reached(tick, at)) @(posedge clk);
  endtask

  function automatic kg_nco_cmd_t blank_cmd(input kg_cmd_op_e op, input int chan,
                                            input logic [GenW-1:0] gen,
                                            input logic [31:0] apply_tick);
    blank_cmd = '0;
    blank_cmd.op = op;
    blank_cmd.chan = ChanW'(chan);
    blank_cmd.gen = gen;
    blank_cmd.apply_tick = apply_tick;
    blank_cmd.code = kg_code_of(chan_cfg[chan]);
  endfunction

  // Expected NCO state of an untouched channel at tick n
  function automatic kg_nco_state_t expected_state(
      input longint unsigned pos0, input logic [31:0] code_rate, input int unsigned len,
      input longint unsigned carr0, input logic signed [31:0] carr_rate, input int unsigned sec_len,
      input longint n);
    longint unsigned carr;
    longint unsigned travel;
    longint unsigned wraps;
    longint unsigned pos;
    carr = carr_pos(carr0, carr_rate, n);
    travel = pos0 + longint'(n - StartTick) * longint'(code_rate);
    wraps = travel / code_span(len);
    pos = travel % code_span(len);
    expected_state.carr_cycles = carr[63:32];
    expected_state.carr_phase = carr[31:0];
    expected_state.carr_rate = carr_rate;
    expected_state.code_rate = code_rate;
    expected_state.code_chip = ChipW'(pos >> 32);
    expected_state.code_frac = pos[31:0];
    expected_state.code_sec = SecW'(wraps % sec_len);
    expected_state.code_period = PeriodW'(wraps / sec_len);
  endfunction

  function automatic longint power(input kg_cplx24_t value);
    power = longint'(value.i) * longint'(value.i) + longint'(value.q) * longint'(value.q);
  endfunction


  // ---------------------------------------------------------------------------
  // Reference correlator for an untouched channel, written from the
  // specification's arithmetic, over the samples of ticks first to last
  // ---------------------------------------------------------------------------

  typedef struct {
    longint i[NumTaps+1];
    longint q[NumTaps+1];
    bit sat;
  } ref_sums_t;

  function automatic int code_bit(input bit e1, input bit pilot, input int chip);
    if (e1) code_bit = pilot ? e1_pilot[chip] : e1_data[chip];
    else code_bit = pilot ? e5_pilot[chip] : e5_data[chip];
  endfunction

  function automatic ref_sums_t ref_epoch(input int chan, input bit e1, input longint unsigned pos0,
                                          input logic [31:0] rate, input longint unsigned carr0,
                                          input logic signed [31:0] carr_rate, input longint first,
                                          input longint last, input bit multipath = 1'b0);
    kg_tap_offsets_t set;
    int unsigned len;
    longint unsigned pos;
    longint unsigned tap_pos;
    longint unsigned carr;
    int offsets[NumTaps];
    logic [NoiseLfsrW-1:0] noise;
    kg_sample_t smp;
    int c;
    int s;
    int mix_i;
    int mix_q;
    int sign[NumTaps];
    int chip;
    longint limit;
    len = e1 ? E1CodeLen : E5CodeLen;
    limit = (longint'(1) << 23) - 1;
    set = multipath ? corr_cfg[chan].taps_mp : corr_cfg[chan].taps_std;
    offsets[TapVe] = set.ve;
    offsets[TapE] = set.e;
    offsets[TapNe] = set.ne;
    offsets[TapP] = 0;
    offsets[TapNl] = set.nl;
    offsets[TapL] = set.l;
    offsets[TapVl] = set.vl;
    offsets[TapDp] = 0;
    offsets[TapN] = 0;
    for (int t = 0; t <= NumTaps; t++) begin
      ref_epoch.i[t] = 0;
      ref_epoch.q[t] = 0;
    end
    ref_epoch.sat = 0;
    noise = NoiseLfsrW'(15'h1A5 ^ chan);
    for (longint n = StartTick; n <= last; n++) begin
      if (n >= first) begin
        pos = code_pos(pos0, rate, len, n);
        carr = carr_pos(carr0, carr_rate, n);
        smp = e1 ? sent_e1[n] : sent_e5a[n];
        c = kg_carr_cos(carr[31:27]);
        s = kg_carr_sin(carr[31:27]);
        mix_i = smp.blank ? 0 : int'(smp.i) * c + int'(smp.q) * s;
        mix_q = smp.blank ? 0 : int'(smp.q) * c - int'(smp.i) * s;
        for (int t = 0; t < NumTaps; t++) begin
          tap_pos = (pos + code_span(len) - (longint'(offsets[t]) <<< 26)) % code_span(len);
          chip = int'(tap_pos >> 32);
          sign[t] = code_bit(e1, t != TapDp, chip) ? -1 : 1;
          if (e1 && tap_pos[31]) sign[t] = -sign[t];
        end
        sign[TapN] = sign[TapP] * (noise[NoiseLfsrW-1] ? -1 : 1);
        for (int t = 0; t <= NumTaps; t++) begin
          int k;
          k = (t == NumTaps) ? TapP : t;
          if (t == NumTaps && (pos >> 32) >= len / 2) continue;
          ref_epoch.i[t] += sign[k] * mix_i;
          ref_epoch.q[t] += sign[k] * mix_q;
          if (ref_epoch.i[t] > limit || ref_epoch.i[t] < -limit
              || ref_epoch.q[t] > limit || ref_epoch.q[t] < -limit) begin
            ref_epoch.sat = 1;
          end
        end
      end
      noise = {noise[NoiseLfsrW-2:0], noise[NoiseLfsrW-1] ^ noise[NoiseLfsrW-2]};
    end
  endfunction

  task automatic compare_epoch(input int chan, input int index, input kg_dump_t d,
                               input ref_sums_t want);
    for (int t = 0; t <= NumTaps; t++) begin
      kg_cplx24_t got;
      got = (t == NumTaps) ? d.half_prompt : d.taps[t];
      if (longint'(got.i) != want.i[t] || longint'(got.q) != want.q[t]) begin
        fail($sformatf(
             "ch%0d dump %0d tap %0d: got (%0d,%0d), reference (%0d,%0d)",
             chan,
             index,
             t,
             longint'(got.i),
             longint'(got.q),
             want.i[t],
             want.q[t]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dump checks: count, spacing, tick, secondary chip, blanking, tap powers
  // ---------------------------------------------------------------------------

  task automatic check_dumps(input int chan, input longint unsigned pos0, input logic [31:0] rate,
                             input int unsigned len, input int unsigned sec_len, input bit e1,
                             input int upto);
    longint expected_tick;
    longint previous;
    int count;
    int blank_expected;
    bit sec_code_bit;
    kg_dump_t d;

    // Expected epoch ends from the true code phase
    count = 0;
    previous = StartTick;
    for (int k = 0; k < dumps[chan].size() && k < upto; k++) begin
      d = dumps[chan][k];
      expected_tick = StartTick + longint
          '(((longint'(k + 1) * code_span(len)) - pos0 + longint'(rate) - 1) / longint'(rate));
      if (longint'(d.tick) != expected_tick) begin
        fail($sformatf("ch%0d dump %0d tick %0d, expected %0d", chan, k, d.tick, expected_tick));
      end
      if (d.gen != 8'd1 || d.first != (k == 0)) begin
        fail($sformatf("ch%0d dump %0d gen %0d first %0d", chan, k, d.gen, d.first));
      end
      if (d.sec_index != SecW'((longint'(k)) % sec_len)) begin
        fail($sformatf("ch%0d dump %0d sec_index %0d", chan, k, d.sec_index));
      end
      sec_code_bit = e1 ? e1_sec[d.sec_index] : e5_sec[d.sec_index];
      if (d.sec_chip != sec_code_bit) begin
        fail($sformatf(
             "ch%0d dump %0d sec_chip %0d, expected %0d", chan, k, d.sec_chip, sec_code_bit));
      end
      blank_expected = 0;
      if (e1) begin
        for (longint t = previous; t < expected_tick; t++) begin
          if (t >= blank_first && t <= blank_last) blank_expected++;
        end
      end
      if (int'(d.blank_count) != blank_expected) begin
        fail($sformatf(
             "ch%0d dump %0d blank_count %0d, expected %0d", chan, k, d.blank_count, blank_expected
             ));
      end
      if (d.sat) fail($sformatf("ch%0d dump %0d saturated", chan, k));
      if (k > 0 && k < 4) begin
        compare_epoch(chan, k, d, ref_epoch(
                      chan,
                      e1,
                      pos0,
                      rate,
                      e1 ? e1_carr0 : e5_carr0,
                      e1 ? E1CarrRate : E5CarrRate,
                      previous,
                      expected_tick - 1
                      ));
      end
      if (k > 0 && d.tap_set == TapSetStandard) begin
        // Full epoch: the prompt dominates every tap but the near pair
        for (int t = 0; t < NumTaps; t++) begin
          if (t == TapP || t == TapNe || t == TapNl) continue;
          if (power(d.taps[TapP]) < 3 * power(d.taps[t])) begin
            fail($sformatf(
                 "ch%0d dump %0d prompt power %0d vs tap %0d power %0d",
                 chan,
                 k,
                 power(
                     d.taps[TapP]
                 ),
                 t,
                 power(
                     d.taps[t]
                 )
                 ));
          end
        end
        if (power(
                d.taps[TapP]
            ) < 100 * power(
                d.taps[TapDp]
            ) || power(
                d.taps[TapP]
            ) < 100 * power(
                d.taps[TapN]
            )) begin
          fail($sformatf("ch%0d dump %0d data or noise tap too strong", chan, k));
        end
        if (longint'(d.taps[TapP].i) < 100000) begin
          fail($sformatf("ch%0d dump %0d prompt I only %0d", chan, k, longint'(d.taps[TapP].i)));
        end
        if (power(
                d.half_prompt
            ) * 8 < power(
                d.taps[TapP]
            ) || power(
                d.half_prompt
            ) * 2 > power(
                d.taps[TapP]
            )) begin
          fail($sformatf(
               "ch%0d dump %0d half prompt %0d of prompt %0d",
               chan,
               k,
               power(
                   d.half_prompt
               ),
               power(
                   d.taps[TapP]
               )
               ));
        end
        $display("ch%0d dump %0d tick %0d P=(%0d,%0d) E=(%0d,%0d) L=(%0d,%0d) N=(%0d,%0d)", chan,
                 k, d.tick, longint'(d.taps[TapP].i), longint'(d.taps[TapP].q),
                 longint'(d.taps[TapE].i), longint'(d.taps[TapE].q), longint'(d.taps[TapL].i),
                 longint'(d.taps[TapL].q), longint'(d.taps[TapN].i), longint'(d.taps[TapN].q));
      end
      if (k > 0 && (longint'(d.tick) - previous) > (code_span(len) / longint'(rate)) + 1) begin
        fail($sformatf("ch%0d dump %0d spacing %0d", chan, k, longint'(d.tick) - previous));
      end
      previous = longint'(d.tick);
      count++;
    end
    if (count < upto) fail($sformatf("ch%0d only %0d dumps", chan, count));
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  kg_nco_cmd_t cmd;
  kg_nco_cmd_t rate_cmd;
  kg_probe_rsp_t rsp_a;
  kg_probe_rsp_t rsp_b;
  kg_nco_state_t want;
  logic [31:0] at;
  longint unsigned carr_a;
  longint unsigned carr_b;
  int late_before;
  int stale_before;
  int e5_dumps;

  initial begin
    src_valid = '0;
    mem_req_valid = 1'b0;
    mem_req = '0;
    probe_req_valid = 1'b0;
    probe_req = '0;
    snap_req = 1'b0;
    snap_tick = '0;
    blank_first = 20000;
    blank_last = 20009;
    for (int k = 0; k < 5; k++) src_cmd[k] = '0;

    // Codes
    for (int k = 0; k < E1CodeLen; k++) begin
      e1_pilot[k] = 1'($urandom);
      e1_data[k]  = 1'($urandom);
    end
    for (int k = 0; k < E1SecLen; k++) e1_sec[k] = 1'($urandom);
    for (int k = 0; k < E5SecLen; k++) e5_sec[k] = 1'($urandom);
    seed_pa = 14'h1ACE;
    seed_pb = 14'h0F31;
    seed_da = 14'h2277;
    seed_db = 14'h3C05;
    begin
      logic [LfsrW-1:0] a;
      logic [LfsrW-1:0] b;
      logic [LfsrW-1:0] c;
      logic [LfsrW-1:0] d;
      a = seed_pa;
      b = seed_pb;
      c = seed_da;
      d = seed_db;
      for (int k = 0; k < E5CodeLen; k++) begin
        e5_pilot[k] = a[0] ^ b[0];
        e5_data[k] = c[0] ^ d[0];
        a = {^(a & TapsA), a[LfsrW-1:1]};
        b = {^(b & TapsB), b[LfsrW-1:1]};
        c = {^(c & TapsA), c[LfsrW-1:1]};
        d = {^(d & TapsB), d[LfsrW-1:1]};
      end
    end

    // True state at the start tick
    e1_pos0  = (longint'(1000) << 32) + 64'h0000_0000_1234_5678;
    e5_pos0  = (longint'(7000) << 32) + 64'h0000_0000_9abc_def0;
    e1_carr0 = 64'h0000_0005_4000_0000;
    e5_carr0 = 64'hffff_fff0_c000_0000;

    // Channel configuration
    for (int c = 0; c < NumChan; c++) begin
      chan_cfg[c] = '0;
      chan_cfg[c].band = BandE1;
    end
    chan_cfg[ChE1].band = BandE1;
    chan_cfg[ChE1].code_slot = E1Slot;
    chan_cfg[ChE1].off_ve = -8'sd32;
    chan_cfg[ChE1].off_e = -8'sd16;
    chan_cfg[ChE1].off_l = 8'sd16;
    chan_cfg[ChE1].off_vl = 8'sd32;
    chan_cfg[ChE1].mp_off_e = -8'sd6;
    chan_cfg[ChE1].mp_off_ne = -8'sd3;
    chan_cfg[ChE1].mp_off_nl = 8'sd3;
    chan_cfg[ChE1].mp_off_l = 8'sd6;
    chan_cfg[ChE1].sec_len_pilot = SecW'(E1SecLen);
    chan_cfg[ChE1].sec_len_data = '0;
    chan_cfg[ChE5].band = BandE5a;
    chan_cfg[ChE5].code_slot = E5Slot;
    chan_cfg[ChE5].lfsr_set = 3'd2;
    chan_cfg[ChE5].seed_pilot_a = seed_pa;
    chan_cfg[ChE5].seed_pilot_b = seed_pb;
    chan_cfg[ChE5].seed_data_a = seed_da;
    chan_cfg[ChE5].seed_data_b = seed_db;
    chan_cfg[ChE5].off_ve = -8'sd64;
    chan_cfg[ChE5].off_e = -8'sd32;
    chan_cfg[ChE5].off_l = 8'sd32;
    chan_cfg[ChE5].off_vl = 8'sd64;
    chan_cfg[ChE5].mp_off_e = -8'sd16;
    chan_cfg[ChE5].mp_off_ne = -8'sd8;
    chan_cfg[ChE5].mp_off_nl = 8'sd8;
    chan_cfg[ChE5].mp_off_l = 8'sd16;
    chan_cfg[ChE5].sec_len_pilot = SecW'(E5SecLen);
    chan_cfg[ChSlew] = chan_cfg[ChE5];

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Code memory: E1-B and E1-C words, secondary codes, tap set 2
    for (int w = 0; w < 128; w++) begin
      logic [31:0] word_c;
      logic [31:0] word_b;
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        word_c[bit_index] = (w * 32 + bit_index < E1CodeLen) ? e1_pilot[w*32+bit_index] : 1'b0;
        word_b[bit_index] = (w * 32 + bit_index < E1CodeLen) ? e1_data[w*32+bit_index] : 1'b0;
      end
      mem_write(16'((E1Slot << 8) | (1 << 7) | w), word_c);
      mem_write(16'((E1Slot << 8) | w), word_b);
    end
    for (int w = 0; w < 4; w++) begin
      logic [31:0] word_e1;
      logic [31:0] word_e5;
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        word_e1[bit_index] = (w * 32 + bit_index < E1SecLen) ? e1_sec[w*32+bit_index] : 1'b0;
        word_e5[bit_index] = (w * 32 + bit_index < E5SecLen) ? e5_sec[w*32+bit_index] : 1'b0;
      end
      mem_write(16'h2000 + 16'((E1Slot << 3) | w), word_e1);
      mem_write(16'h2000 + 16'((E5Slot << 3) | w), word_e5);
    end
    mem_write(16'h2100 + 16'd2, {2'b00, TapsB, 2'b00, TapsA});

    // Host starts of both channels at the start tick
    cmd = blank_cmd(CmdStart, ChE1, '0, StartTick);
    cmd.src = SrcHost;
    cmd.nco =
        expected_state(e1_pos0, E1CodeRate, E1CodeLen, e1_carr0, E1CarrRate, E1SecLen, StartTick);
    send(4, cmd);
    cmd = blank_cmd(CmdStart, ChE5, '0, StartTick);
    cmd.src = SrcHost;
    cmd.nco =
        expected_state(e5_pos0, E5CodeRate, E5CodeLen, e5_carr0, E5CarrRate, E5SecLen, StartTick);
    send(4, cmd);

    wait_tick(StartTick + 8);
    if (!chan_active[ChE1] || !chan_active[ChE5] || chan_gen[ChE1] != 8'd1
        || chan_gen[ChE5] != 8'd1) begin
      fail("channels not started with generation 1");
    end
    if (late_events != 0) fail("start counted as late");

    // Probe the untouched E1 channel against the true state
    at = StartTick + 777;
    probe(ChE1, at, rsp_a);
    want = expected_state(e1_pos0, E1CodeRate, E1CodeLen, e1_carr0, E1CarrRate, E1SecLen, at);
    if (rsp_a.tick != at || rsp_a.nco != want || !rsp_a.active) begin
      fail($sformatf("E1 probe at %0d: got %p, expected %p", at, rsp_a.nco, want));
    end

    // Let both channels run four full E5a epochs
    wait_tick(StartTick + 5 * 14620);
    check_dumps(ChE1, e1_pos0, E1CodeRate, E1CodeLen, E1SecLen, 1'b1, 6);
    check_dumps(ChE5, e5_pos0, E5CodeRate, E5CodeLen, E5SecLen, 1'b0, 5);
    if (prompts[ChE1] != dumps[ChE1].size() && prompts[ChE1] != dumps[ChE1].size() + 1) begin
      fail($sformatf("prompts %0d for %0d dumps", prompts[ChE1], dumps[ChE1].size()));
    end

    // Rate update exact at its apply tick
    at = tick + 600;
    rate_cmd = blank_cmd(CmdRate, ChE5, 8'd1, at);
    rate_cmd.src = SrcLoop;
    rate_cmd.carr_rate = E5CarrRate + 32'sd1000;
    rate_cmd.code_rate = E5CodeRate;
    send(0, rate_cmd);
    probe(ChE5, at - 5, rsp_a);
    probe(ChE5, at + 5, rsp_b);
    carr_a = {rsp_a.nco.carr_cycles, rsp_a.nco.carr_phase};
    carr_b = {rsp_b.nco.carr_cycles, rsp_b.nco.carr_phase};
    if (carr_b - carr_a != longint'(5 * E5CarrRate) + longint'(5 * rate_cmd.carr_rate)) begin
      fail($sformatf("rate applied off its tick: advance %0d", carr_b - carr_a));
    end
    if (rsp_a.nco.carr_rate != E5CarrRate || rsp_b.nco.carr_rate != rate_cmd.carr_rate) begin
      fail("rates around the apply tick");
    end
    if (late_events != 0) fail("timely rate counted as late");

    // Late rate: applied at the next processed tick and counted
    late_before = late_events;
    rate_cmd.apply_tick = tick - 100;
    rate_cmd.carr_rate = E5CarrRate;
    send(0, rate_cmd);
    repeat (40) @(posedge clk);
    probe(ChE5, tick, rsp_a);
    if (rsp_a.nco.carr_rate != E5CarrRate) fail("late rate not applied");
    if (late_events != late_before + 1) fail($sformatf("late events %0d", late_events));

    // Stale generation and inactive slot: dropped and counted
    stale_before = stale_events;
    rate_cmd.apply_tick = tick + 300;
    rate_cmd.gen = 8'd7;
    rate_cmd.carr_rate = 32'sd12345;
    send(0, rate_cmd);
    rate_cmd.chan = ChanW'(3);
    rate_cmd.gen  = 8'd0;
    send(1, rate_cmd);
    wait_tick(rate_cmd.apply_tick + 10);
    probe(ChE5, tick, rsp_a);
    if (rsp_a.nco.carr_rate != E5CarrRate) fail("stale rate applied");
    if (stale_events != stale_before + 2) fail($sformatf("stale events %0d", stale_events));

    // A load wins over a rate of its tick
    e5_dumps = dumps[ChE5].size();
    at = tick + 2048;
    cmd = blank_cmd(CmdLoad, ChE5, 8'd1, at);
    cmd.src = SrcLoad;
    cmd.nco = expected_state(e5_pos0, E5CodeRate, E5CodeLen, e5_carr0, E5CarrRate, E5SecLen, at);
    cmd.nco.carr_rate = E5CarrRate;
    send(3, cmd);
    rate_cmd = blank_cmd(CmdRate, ChE5, 8'd1, at);
    rate_cmd.carr_rate = 32'sd777;
    rate_cmd.code_rate = 32'd5;
    send(0, rate_cmd);
    probe(ChE5, at, rsp_a);
    if (rsp_a.tick != at || rsp_a.nco != cmd.nco || rsp_a.gen != 8'd2) begin
      fail($sformatf("load at %0d: got %p gen %0d", at, rsp_a.nco, rsp_a.gen));
    end

    // The first dump after the load is tagged and carries the new generation
    while (dumps[ChE5].size() == e5_dumps) wait_tick(tick + 100);
    if (dumps[ChE5][e5_dumps].gen != 8'd2 || !dumps[ChE5][e5_dumps].first) begin
      fail("first dump after the load");
    end

    // Rate and slew of one tick both apply
    at = tick + 300;
    rate_cmd = blank_cmd(CmdRate, ChE5, 8'd2, at);
    rate_cmd.carr_rate = E5CarrRate + 32'sd5000;
    rate_cmd.code_rate = E5CodeRate + 32'd100;
    send(0, rate_cmd);
    cmd = blank_cmd(CmdSlew, ChE5, 8'd2, at);
    cmd.src = SrcLock;
    cmd.carr_slew = 32'sh8000_0000;
    cmd.code_slew = 32'sd1 <<< 30;
    cmd.sec_slew = 7'sd3;
    send(1, cmd);
    probe(ChE5, at - 1, rsp_a);
    probe(ChE5, at, rsp_b);
    carr_a = {rsp_a.nco.carr_cycles, rsp_a.nco.carr_phase};
    carr_b = {rsp_b.nco.carr_cycles, rsp_b.nco.carr_phase};
    if (carr_b - carr_a != longint'(E5CarrRate) + longint'(cmd.carr_slew)) begin
      fail("carrier slew with rate");
    end
    if (rsp_b.nco.carr_rate != rate_cmd.carr_rate || rsp_b.nco.code_rate != rate_cmd.code_rate) begin
      fail("rate with slew not applied");
    end
    begin
      longint unsigned pos_before;
      longint unsigned pos_after;
      pos_before = {18'd0, rsp_a.nco.code_chip, rsp_a.nco.code_frac};
      pos_after  = pos_before + longint'(E5CodeRate) + (longint'(1) << 30);
      if (pos_after >= code_span(E5CodeLen)) fail("test assumes no epoch crossing");
      if ({rsp_b.nco.code_chip, rsp_b.nco.code_frac} != 46'(pos_after)) begin
        fail("code slew with rate");
      end
      if (rsp_b.nco.code_sec != SecW'((int'(rsp_a.nco.code_sec) + 3) % E5SecLen)) begin
        fail("secondary slew");
      end
    end

    // A stop wins over a rate of its tick and clears a later slew
    stale_before = stale_events;
    at = tick + 400;
    cmd = blank_cmd(CmdSlew, ChE5, 8'd2, at + 100);
    send(1, cmd);
    rate_cmd = blank_cmd(CmdRate, ChE5, 8'd2, at);
    rate_cmd.carr_rate = 32'sd999;
    send(0, rate_cmd);
    cmd = blank_cmd(CmdStop, ChE5, 8'd0, at);
    cmd.src = SrcHost;
    send(4, cmd);
    probe(ChE5, at - 1, rsp_a);
    if (!rsp_a.active) fail("stopped early");
    probe(ChE5, at, rsp_b);
    if (rsp_b.active || chan_active[ChE5]) fail("stop not applied at its tick");
    if (rsp_b.nco.carr_rate == 32'sd999) fail("rate applied over a stop");
    e5_dumps = dumps[ChE5].size();
    wait_tick(at + 15000);
    if (stale_events != stale_before) fail("stop left the later slew pending");
    if (dumps[ChE5].size() != e5_dumps) fail("dump after stop");

    // Slews across the epoch boundary on a channel parked at rate zero. Each
    // step gives the slew and the state it must leave, worked by hand.
    begin
      typedef struct {
        logic signed [31:0] carr_slew;
        logic signed [31:0] code_slew;
        logic signed [6:0] sec_slew;
        logic [ChipW-1:0] chip;
        logic [31:0] frac;
        logic [SecW-1:0] sec;
        logic [PeriodW-1:0] period;
        longint unsigned carr;
      } slew_step_t;
      slew_step_t steps[6];
      kg_nco_state_t parked;

      // Forward crossing wraps the index 99 to 0 and counts a period, then -2
      steps[0] = '{
          32'sh4000_0000,
          32'sh7800_0000,
          -7'sd2,
          14'd0,
          32'h0800_0000,
          7'd98,
          16'd6,
          64'h0000_0003_4000_0000
      };
      // Backward crossing 98 to 97, then +2, carrier borrows a cycle
      steps[1] = '{
          -32'sh7000_0000,
          -32'sh1000_0000,
          7'sd2,
          14'd10229,
          32'hF800_0000,
          7'd99,
          16'd6,
          64'h0000_0002_D000_0000
      };
      // Forward crossing 99 to 0 counts a period, then +1
      steps[2] = '{
          32'sd0,
          32'sh1000_0000,
          7'sd1,
          14'd0,
          32'h0800_0000,
          7'd1,
          16'd7,
          64'h0000_0002_D000_0000
      };
      // Secondary slew alone, 1 to 0
      steps[3] = '{
          32'sd0,
          32'sd0,
          -7'sd1,
          14'd0,
          32'h0800_0000,
          7'd0,
          16'd7,
          64'h0000_0002_D000_0000
      };
      // Backward crossing from index 0 wraps to 99 and takes a period back
      steps[4] = '{
          32'sd0,
          -32'sh1000_0000,
          7'sd0,
          14'd10229,
          32'hF800_0000,
          7'd99,
          16'd6,
          64'h0000_0002_D000_0000
      };
      // Large secondary slew, 99 - 63 = 36
      steps[5] = '{
          32'sd0,
          32'sd0,
          -7'sd63,
          14'd10229,
          32'hF800_0000,
          7'd36,
          16'd6,
          64'h0000_0002_D000_0000
      };

      parked = '0;
      parked.carr_cycles = 32'sd3;
      parked.code_chip = 14'd10229;
      parked.code_frac = 32'h9000_0000;
      parked.code_sec = 7'd99;
      parked.code_period = 16'd5;
      at = tick + 2048;
      cmd = blank_cmd(CmdStart, ChSlew, '0, at);
      cmd.src = SrcHost;
      cmd.nco = parked;
      send(4, cmd);
      probe(ChSlew, at, rsp_a);
      if (rsp_a.nco != parked || !rsp_a.active || rsp_a.gen != 8'd1) fail("parked start");
      for (int k = 0; k < 6; k++) begin
        at = tick + 200;
        cmd = blank_cmd(CmdSlew, ChSlew, 8'd1, at);
        cmd.src = SrcLock;
        cmd.carr_slew = steps[k].carr_slew;
        cmd.code_slew = steps[k].code_slew;
        cmd.sec_slew = steps[k].sec_slew;
        send(1, cmd);
        probe(ChSlew, at, rsp_a);
        if (rsp_a.nco.code_chip != steps[k].chip || rsp_a.nco.code_frac != steps[k].frac
            || rsp_a.nco.code_sec != steps[k].sec || rsp_a.nco.code_period != steps[k].period
            || {rsp_a.nco.carr_cycles, rsp_a.nco.carr_phase} != steps[k].carr) begin
          fail($sformatf(
               "slew step %0d: chip %0d frac %h sec %0d period %0d carrier %h",
               k,
               rsp_a.nco.code_chip,
               rsp_a.nco.code_frac,
               rsp_a.nco.code_sec,
               rsp_a.nco.code_period,
               {
                 rsp_a.nco.carr_cycles, rsp_a.nco.carr_phase
               }
               ));
        end
      end
      if (late_events != late_before + 1 || stale_events != stale_before) begin
        fail("slew steps counted late or stale");
      end
    end

    // Snapshot of all channels in channel order
    at = tick + 50;
    settle();
    snap_req  = 1'b1;
    snap_tick = at;
    settle();
    snap_req = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      do settle(); while (!snap_nco_valid);
      if (int'(snap_nco.chan) != c || snap_nco.tick != at) begin
        fail($sformatf("snapshot %0d: chan %0d tick %0d", c, snap_nco.chan, snap_nco.tick));
      end
      if (c == ChE1) begin
        want = expected_state(e1_pos0, E1CodeRate, E1CodeLen, e1_carr0, E1CarrRate, E1SecLen, at);
        if (snap_nco.nco != want || !snap_nco.active) fail("E1 snapshot state");
      end
      if (c == ChE5 && snap_nco.active) fail("E5a snapshot active after stop");
    end

    // Loads to the stopped E5a slot. Its stop made it generation 3, so a load
    // for the stopped run (2) is stale and one with 3 starts it as a start would.
    begin
      kg_nco_state_t idle_nco;
      kg_nco_state_t start_nco;
      idle_nco = '0;
      idle_nco.code_chip = 14'd1234;
      idle_nco.code_sec = 7'd3;
      idle_nco.code_rate = E5CodeRate;
      idle_nco.carr_rate = E5CarrRate;
      start_nco = idle_nco;
      start_nco.code_chip = 14'd4321;
      stale_before = stale_events;
      e5_dumps = dumps[ChE5].size();
      at = tick + 2048;
      cmd = blank_cmd(CmdLoad, ChE5, 8'd2, at);
      cmd.src = SrcLoad;
      cmd.nco = idle_nco;
      send(3, cmd);
      probe(ChE5, at, rsp_a);
      if (rsp_a.active) fail("load for the stopped run started the idle slot");
      if (stale_events != stale_before + 1) fail("load for the stopped run not counted stale");
      at = tick + 2048;
      cmd.gen = 8'd3;
      cmd.apply_tick = at;
      send(3, cmd);
      probe(ChE5, at, rsp_a);
      if (!rsp_a.active || rsp_a.gen != 8'd4 || rsp_a.nco != idle_nco) begin
        fail($sformatf("load to the idle slot: active %0d gen %0d", rsp_a.active, rsp_a.gen));
      end
      wait_tick(at + 24000);
      if (dumps[ChE5].size() == e5_dumps || dumps[ChE5][e5_dumps].gen != 8'd4
          || !dumps[ChE5][e5_dumps].first) begin
        fail("first dump after the load to the idle slot");
      end

      // A load that lands while a host start is pending is stale, and the start applies
      at = tick + 3000;
      cmd = blank_cmd(CmdStart, ChE5, '0, at);
      cmd.src = SrcHost;
      cmd.nco = start_nco;
      send(4, cmd);
      cmd = blank_cmd(CmdLoad, ChE5, 8'd4, at - 500);
      cmd.src = SrcLoad;
      cmd.nco = idle_nco;
      send(3, cmd);
      probe(ChE5, at - 500, rsp_a);
      probe(ChE5, at, rsp_b);
      if (rsp_a.gen != 8'd4 || rsp_b.gen != 8'd5 || rsp_b.nco != start_nco) begin
        fail($sformatf("load over a pending start: gen %0d then %0d", rsp_a.gen, rsp_b.gen));
      end
      if (stale_events != stale_before + 2) fail("load over a pending start not counted stale");

      // A host start that lands while a load is pending replaces it
      at = tick + 3000;
      cmd = blank_cmd(CmdLoad, ChE5, 8'd5, at - 500);
      cmd.src = SrcLoad;
      cmd.nco = idle_nco;
      send(3, cmd);
      cmd = blank_cmd(CmdStart, ChE5, '0, at);
      cmd.src = SrcHost;
      cmd.nco = start_nco;
      send(4, cmd);
      probe(ChE5, at - 500, rsp_a);
      probe(ChE5, at, rsp_b);
      if (rsp_a.gen != 8'd5 || rsp_b.gen != 8'd6 || rsp_b.nco != start_nco) begin
        fail($sformatf("start over a pending load: gen %0d then %0d", rsp_a.gen, rsp_b.gen));
      end
      if (stale_events != stale_before + 2) fail("replaced load counted stale");
    end

    // Tap sets on the E1 channel: the multipath set from the first epoch
    // boundary at or after the apply tick, a stale command dropped, and a late
    // one back to the standard set at the next boundary
    begin
      longint boundary[$];
      int first_mp;
      int e1_dumps;
      late_before = late_events;
      stale_before = stale_events;
      at = tick + 700;
      cmd = blank_cmd(CmdTapSet, ChE1, 8'd1, at);
      cmd.src = SrcLock;
      cmd.tap_set = TapSetMultipath;
      send(1, cmd);
      cmd.gen = 8'd9;
      cmd.tap_set = TapSetStandard;
      send(1, cmd);
      e1_dumps = dumps[ChE1].size();
      while (dumps[ChE1].size() < e1_dumps + 3) wait_tick(tick + 100);
      first_mp = -1;
      for (int k = e1_dumps - 1; k < dumps[ChE1].size(); k++) begin
        if (first_mp < 0 && kg_tick_reached(dumps[ChE1][k].tick, at)) first_mp = k + 1;
      end
      if (first_mp < 0 || first_mp + 1 >= dumps[ChE1].size()) begin
        fail("no epoch boundary after the tap-set tick");
      end else begin
        for (int k = e1_dumps; k <= first_mp; k++) begin
          if (dumps[ChE1][k].tap_set != ((k == first_mp) ? TapSetMultipath : TapSetStandard)) begin
            fail($sformatf("E1 dump %0d tap set %0d, first multipath dump %0d", k,
                           dumps[ChE1][k].tap_set, first_mp));
          end
        end
        compare_epoch(ChE1, first_mp, dumps[ChE1][first_mp], ref_epoch(
                      ChE1, 1'b1, e1_pos0, E1CodeRate, e1_carr0, E1CarrRate,
                      longint'(dumps[ChE1][first_mp-1].tick), longint'(dumps[ChE1][first_mp].tick) - 1,
                      1'b1));
      end
      if (stale_events != stale_before + 1) fail("stale tap-set command not dropped");
      if (late_events != late_before) fail("timely tap-set command counted late");

      // Late command back to the standard set
      cmd = blank_cmd(CmdTapSet, ChE1, 8'd1, tick - 50);
      cmd.src = SrcLock;
      cmd.tap_set = TapSetStandard;
      e1_dumps = dumps[ChE1].size();
      send(1, cmd);
      repeat (40) @(posedge clk);
      if (late_events != late_before + 1) fail("late tap-set command not counted");
      while (dumps[ChE1].size() < e1_dumps + 2) wait_tick(tick + 100);
      if (dumps[ChE1][e1_dumps].tap_set != TapSetMultipath
          || dumps[ChE1][e1_dumps+1].tap_set != TapSetStandard) begin
        fail("late tap-set command not applied at the next boundary");
      end
    end

    // Late load to the E5a channel. It applies at the first processed sample
    // after its preparation, k ticks before the probe, so the probed state is
    // the load's state advanced by k rates with k below the probe's distance
    // from the apply tick.
    begin
      kg_nco_state_t late_nco;
      longint unsigned code_moved;
      longint unsigned carr_moved;
      longint unsigned ticks_run;
      late_nco = '0;
      late_nco.code_chip = 14'd100;
      late_nco.code_sec = 7'd10;
      late_nco.code_period = 16'd3;
      late_nco.code_rate = E5CodeRate;
      late_nco.carr_rate = E5CarrRate;
      late_before = late_events;
      stale_before = stale_events;
      at = tick - 20;
      cmd = blank_cmd(CmdLoad, ChE5, 8'd6, at);
      cmd.src = SrcLoad;
      cmd.nco = late_nco;
      send(3, cmd);
      wait_tick(tick + 1500);
      probe(ChE5, tick, rsp_a);
      code_moved = {18'd0, rsp_a.nco.code_chip, rsp_a.nco.code_frac} - (longint'(100) << 32);
      carr_moved = {rsp_a.nco.carr_cycles, rsp_a.nco.carr_phase};
      ticks_run = code_moved / longint'(E5CodeRate);
      if (!rsp_a.active || rsp_a.gen != 8'd7) begin
        fail($sformatf("late load: active %0d gen %0d", rsp_a.active, rsp_a.gen));
      end
      if (code_moved % longint'(E5CodeRate) != 0 || ticks_run >= longint'(rsp_a.tick - at)
          || carr_moved != 64'(longint'(ticks_run) * longint'(E5CarrRate))
          || rsp_a.nco.code_sec != late_nco.code_sec
          || rsp_a.nco.code_period != late_nco.code_period
          || rsp_a.nco.code_rate != late_nco.code_rate
          || rsp_a.nco.carr_rate != late_nco.carr_rate) begin
        fail($sformatf("late load state at %0d: %p", rsp_a.tick, rsp_a.nco));
      end
      if (late_events != late_before + 1) begin
        fail($sformatf("late load counted %0d times", late_events - late_before));
      end
      if (stale_events != stale_before) fail("late load counted stale");
    end

    // E1 kept running through all of it, one dump per epoch
    check_dumps(ChE1, e1_pos0, E1CodeRate, E1CodeLen, E1SecLen, 1'b1, dumps[ChE1].size());
    if (overrun_events != 0 || sat_events != 0) fail("overrun or saturation events");

    $display("measured dump latency %0d to %0d cycles, prompt latency %0d to %0d cycles",
             dump_latency_min, dump_latency_max, prompt_latency_min, prompt_latency_max);
    if (errors == 0) begin
      $display("PASS corr_unit: %0d E1 dumps, %0d E5a dumps", dumps[ChE1].size(),
               dumps[ChE5].size());
    end else begin
      $display("FAIL corr_unit: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    errors++;
    $display("FAIL corr_unit: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "corr_unit failed");
  end

endmodule
