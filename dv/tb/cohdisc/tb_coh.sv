// Unit testbench of kg_coh against a behavioural model of the coherent sums,
// the window rules and the secondary-code matcher
module tb_coh;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgShipped;
  localparam int NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int SyncMargin = 2;
  localparam longint CohMax = (64'sd1 <<< 31) - 1;
  localparam longint DumpMax = (64'sd1 <<< 23) - 1;
  localparam int BlankMax = (1 << BlankW) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  kg_chan_cfg_t chan_cfg[NumChan];
  kg_coh_cfg_t coh_cfg[NumChan];

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      coh_cfg[c] = kg_coh_cfg_of(chan_cfg[c]);
    end
  end
  kg_coh_ctrl_t ctrl[NumChan];
  kg_dump_t dump;
  logic dump_valid;
  logic dump_ready;
  kg_coh_txn_t txn;
  logic txn_valid;
  logic txn_ready;
  logic stale_drop;
  logic set_mix;

  kg_coh #(
      .Cfg(Cfg)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .coh_cfg   (coh_cfg),
      .ctrl      (ctrl),
      .dump      (dump),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .txn       (txn),
      .txn_valid (txn_valid),
      .txn_ready (txn_ready),
      .stale_drop(stale_drop),
      .set_mix   (set_mix)
  );

  // Stale drop and set-mix events, one pulse per dump
  int stale_events = 0;
  int mix_events = 0;
  always @(posedge clk) begin
    if (rst_n && stale_drop) stale_events <= stale_events + 1;
    if (rst_n && set_mix) mix_events <= mix_events + 1;
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [7:0] gen;
    int count;
    int length;
    int ti_step;
    bit sat;
    int blank;
    bit first;
    kg_tap_set_e tap_set;
    longint sum_i[NumCohTaps];
    longint sum_q[NumCohTaps];
    bit hist_live;
    int hist_count;
    bit sign_map[128];
    bit code_map[128];
  } chan_model_t;

  chan_model_t model[NumChan];
  kg_coh_txn_t expected[$];
  int errors = 0;
  int checked = 0;
  int found_count = 0;
  int dropped = 0;
  int mixed = 0;
  int mixed_windows = 0;
  bit window_mixed[NumChan];
  int pending_fresh_sync[$];

  function automatic int ti_epochs(kg_band_e band, int step);
    int e1[8] = '{1, 1, 3, 5, 10, 15, 20, 25};
    int e5[8] = '{1, 4, 10, 20, 40, 60, 80, 100};
    return band == BandE1 ? e1[step] : e5[step];
  endfunction

  function automatic longint clamp(longint value, longint limit, ref bit hit);
    if (value > limit) begin
      hit = 1;
      return limit;
    end
    if (value < -limit) begin
      hit = 1;
      return -limit;
    end
    return value;
  endfunction

  function automatic kg_sync_t match(int chan, int length, int max_errors);
    kg_sync_t result;
    int near;
    bit hit;
    int hit_rotation;
    bit hit_complement;
    near = 0;
    hit = 0;
    hit_rotation = 0;
    hit_complement = 0;
    for (int r = 0; r < length; r++) begin
      int e0;
      e0 = 0;
      for (int j = 0; j < length; j++) begin
        e0 += int'(model[chan].sign_map[j] ^ model[chan].code_map[(j+r)%length]);
      end
      for (int polarity = 0; polarity < 2; polarity++) begin
        int e;
        e = polarity ? length - e0 : e0;
        if (e <= max_errors + SyncMargin) near++;
        if (e <= max_errors) begin
          hit = 1;
          hit_rotation = r;
          hit_complement = polarity[0];
        end
      end
    end
    result = '0;
    if (hit && near == 1) begin
      result.found = 1;
      result.complement = hit_complement;
      result.rotation = SecW'(hit_rotation);
    end
    return result;
  endfunction

  function automatic void model_dump(kg_dump_t d, kg_coh_ctrl_t k, int max_errors);
    int c;
    bit stale;
    bit fresh;
    bit close;
    bit sat_hit;
    int sec_length;
    int tap_index  [NumCohTaps] = '{TapVe, TapE, TapP, TapL, TapVl, TapN, TapNe, TapNl};
    c = d.chan;
    sec_length = d.band == BandE1 ? E1SecLen : E5SecLen;
    stale = !d.first && d.gen != model[c].gen;
    if (stale) begin
      dropped++;
      return;
    end
    fresh = d.first || k.restart || model[c].count == 0;
    if (d.first) begin
      model[c].gen = d.gen;
      model[c].length = 1;
      model[c].ti_step = k.ti_step;
      model[c].first = 1;
    end else if (fresh) begin
      model[c].length  = k.synced ? ti_epochs(d.band, k.ti_step) : 1;
      model[c].ti_step = k.ti_step;
      model[c].first   = 0;
    end
    if (fresh) begin
      model[c].count = 0;
      model[c].sat   = 0;
      model[c].blank = 0;
      model[c].tap_set = d.tap_set;
      window_mixed[c] = 0;
      for (int t = 0; t < NumCohTaps; t++) begin
        model[c].sum_i[t] = 0;
        model[c].sum_q[t] = 0;
      end
    end
    if (!fresh && d.tap_set != model[c].tap_set) begin
      mixed++;
      if (!window_mixed[c]) mixed_windows++;
      window_mixed[c] = 1;
    end
    model[c].count++;
    close   = !k.synced || model[c].count >= model[c].length;
    sat_hit = 0;
    for (int t = 0; t < NumCohTaps; t++) begin
      longint ti;
      longint tq;
      ti = longint'(d.taps[tap_index[t]].i);
      tq = longint'(d.taps[tap_index[t]].q);
      if (d.sec_chip) begin
        ti = -ti;
        tq = -tq;
      end
      model[c].sum_i[t] = clamp(model[c].sum_i[t] + ti, CohMax, sat_hit);
      model[c].sum_q[t] = clamp(model[c].sum_q[t] + tq, CohMax, sat_hit);
    end
    model[c].sat   = model[c].sat | d.sat | sat_hit;
    model[c].blank = model[c].blank + int'(d.blank_count);
    if (model[c].blank > BlankMax) model[c].blank = BlankMax;

    // Sign history
    if (!k.synced) begin
      if (d.first || k.restart || !model[c].hist_live) begin
        model[c].hist_count = 0;
        model[c].sign_map   = '{default: 0};
        model[c].code_map   = '{default: 0};
      end
      if (d.sec_index < 100) begin
        model[c].sign_map[d.sec_index] = d.taps[TapP].i[DumpW-1];
        model[c].code_map[d.sec_index] = d.sec_chip;
      end
      model[c].hist_count = model[c].hist_count + 1;
      if (model[c].hist_count > sec_length) model[c].hist_count = sec_length;
      model[c].hist_live = 1;
    end else begin
      model[c].hist_live  = 0;
      model[c].hist_count = 0;
    end

    if (close) begin
      kg_coh_txn_t t;
      longint h;
      bit dummy;
      t = '0;
      t.chan = d.chan;
      t.gen = model[c].gen;
      t.first = model[c].first;
      t.band = d.band;
      t.tick = d.tick;
      t.epochs = TiEpochW'(model[c].count);
      t.ti_step = TiStepW'(model[c].ti_step);
      t.sat = model[c].sat;
      t.blank_count = BlankW'(model[c].blank);
      if (k.synced) begin
        t.sync.found = 1;
      end else if (model[c].hist_count >= sec_length) begin
        t.sync = match(c, sec_length, max_errors);
      end
      t.tap_set = model[c].tap_set;
      t.carr_rate = d.carr_rate;
      t.code_rate = d.code_rate;
      for (int x = 0; x < NumCohTaps; x++) begin
        t.taps[x].i = CohW'(model[c].sum_i[x]);
        t.taps[x].q = CohW'(model[c].sum_q[x]);
      end
      t.half_first = d.half_prompt;
      dummy = 0;
      h = clamp(longint'(d.taps[TapP].i) - longint'(d.half_prompt.i), DumpMax, dummy);
      t.half_second.i = DumpW'(h);
      h = clamp(longint'(d.taps[TapP].q) - longint'(d.half_prompt.q), DumpMax, dummy);
      t.half_second.q = DumpW'(h);
      expected.push_back(t);
      model[c].count = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver and checker
  // ---------------------------------------------------------------------------

  bit checking = 1;
  int ready_percent = 70;
  int gap_percent = 30;
  longint cycle = 0;
  longint last_progress = 0;
  localparam longint Watchdog = 20000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_progress > Watchdog) begin
      $display("ERROR: watchdog, no progress for %0d cycles", Watchdog);
      $fatal(1);
    end
  end

  always @(negedge clk) begin
    txn_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && checking && txn_valid && txn_ready) begin
      last_progress <= cycle;
      if (expected.size() == 0) begin
        $display("ERROR: unexpected txn chan %0d", txn.chan);
        errors++;
      end else begin
        kg_coh_txn_t e;
        e = expected.pop_front();
        checked++;
        if (cycle - last_accept[txn.chan] < min_latency)
          min_latency = cycle - last_accept[txn.chan];
        if (txn !== e) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR: txn mismatch chan %0d tick %0d", e.chan, e.tick);
            $display("  got  gen %0d first %0d epochs %0d ti %0d sat %0d blank %0d sync %b/%b/%0d",
                     txn.gen, txn.first, txn.epochs, txn.ti_step, txn.sat, txn.blank_count,
                     txn.sync.found, txn.sync.complement, txn.sync.rotation);
            $display("  want gen %0d first %0d epochs %0d ti %0d sat %0d blank %0d sync %b/%b/%0d",
                     e.gen, e.first, e.epochs, e.ti_step, e.sat, e.blank_count, e.sync.found,
                     e.sync.complement, e.sync.rotation);
            if (txn.tap_set !== e.tap_set)
              $display("  tap set got %0d want %0d", txn.tap_set, e.tap_set);
            for (int x = 0; x < NumCohTaps; x++) begin
              if (txn.taps[x] !== e.taps[x])
                $display(
                    "  tap %0d got %0d,%0d want %0d,%0d",
                    x,
                    txn.taps[x].i,
                    txn.taps[x].q,
                    e.taps[x].i,
                    e.taps[x].q
                );
            end
          end
        end
      end
    end
  end

  longint accept_cycles[$];
  longint last_accept[NumChan];
  longint min_latency = 1000000;

  // Tap sets of the random dumps: 0 a random set on every dump, 1 a random
  // set only on dumps that open a window, as kg_lock and the engine do
  int set_policy = 0;

  task automatic send(kg_dump_t d, kg_coh_ctrl_t k, int max_errors);
    if (set_policy == 1 && !(d.first || k.restart || model[d.chan].count == 0)) begin
      d.tap_set = model[d.chan].tap_set;
    end
    @(negedge clk);
    dump = d;
    dump_valid = 1'b1;
    ctrl[d.chan] = k;
    chan_cfg[d.chan].sync_max_errors = 5'(max_errors);
    while (!dump_ready) @(negedge clk);
    @(posedge clk);
    accept_cycles.push_back(cycle);
    last_accept[d.chan] = cycle;
    last_progress = cycle;
    model_dump(d, k, max_errors);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(negedge clk);
      dump_valid = 1'b0;
      @(posedge clk);
    end
  endtask

  function automatic kg_dump_t random_dump(int chan, int gen, bit first, kg_band_e band,
                                           int sec_index, bit sec_chip);
    kg_dump_t d;
    d = '0;
    d.chan = ChanW'(chan);
    d.gen = GenW'(gen);
    d.first = first;
    d.band = band;
    d.tick = $urandom;
    d.sec_chip = sec_chip;
    d.sec_index = SecW'(sec_index);
    d.blank_count = BlankW'($urandom_range(0, 200000));
    d.sat = ($urandom_range(99) < 3);
    d.carr_rate = $urandom;
    d.code_rate = $urandom;
    d.tap_set = kg_tap_set_e'($urandom_range(1));
    for (int t = 0; t < NumTaps; t++) begin
      d.taps[t].i = DumpW'($signed($urandom_range(0, 2 * DumpMax)) - DumpMax);
      d.taps[t].q = DumpW'($signed($urandom_range(0, 2 * DumpMax)) - DumpMax);
    end
    d.half_prompt.i = DumpW'($signed($urandom_range(0, 2 * DumpMax)) - DumpMax);
    d.half_prompt.q = DumpW'($signed($urandom_range(0, 2 * DumpMax)) - DumpMax);
    return d;
  endfunction

  task automatic drain();
    int wait_cycles;
    @(negedge clk);
    dump_valid  = 1'b0;
    wait_cycles = 0;
    while ((expected.size() != 0 || !dump_ready || dut.job_state != 0) && wait_cycles < 100000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (5) @(posedge clk);
    if (expected.size() != 0) begin
      $display("ERROR: %0d txns missing", expected.size());
      errors++;
      expected.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  int chan_gen[NumChan];
  int chan_index[NumChan];
  kg_band_e chan_band[NumChan];

  // Random windows on synchronized channels, with T_I changes, restarts,
  // stale dumps and loss of sync
  task automatic run_sums(int dumps);
    int active[$];
    kg_coh_ctrl_t k;
    for (int c = 0; c < NumChan; c += 5) active.push_back(c);
    foreach (active[n]) begin
      int c;
      c = active[n];
      chan_gen[c] = $urandom_range(255);
      chan_band[c] = kg_band_e'($urandom_range(1));
      chan_index[c] = $urandom_range(chan_band[c] == BandE1 ? 24 : 99);
      k = '{ti_step: TiStepW'($urandom), synced: 1'b1, restart: 1'b0};
      send(random_dump(c, chan_gen[c], 1, chan_band[c], chan_index[c], $urandom_range(1)), k, 3);
    end
    for (int n = 0; n < dumps; n++) begin
      int c;
      int roll;
      int gen;
      bit first;
      c = active[$urandom_range(active.size()-1)];
      roll = $urandom_range(99);
      k = '{ti_step: TiStepW'($urandom), synced: (roll >= 4), restart: (roll >= 96)};
      gen = chan_gen[c];
      first = 0;
      if (roll >= 90 && roll < 93) begin
        gen = gen + 1 + $urandom_range(250);
      end else if (roll == 93) begin
        chan_gen[c] = (chan_gen[c] + 1) % 256;
        chan_band[c] = kg_band_e'($urandom_range(1));
        gen = chan_gen[c];
        first = 1;
      end
      chan_index[c] = (chan_index[c] + 1) % (chan_band[c] == BandE1 ? E1SecLen : E5SecLen);
      send(random_dump(c, gen, first, chan_band[c], chan_index[c], $urandom_range(1)), k, 3);
    end
    drain();
  endtask

  // Sign history at one rotation and polarity with injected errors
  task automatic run_sync_case(int c, kg_band_e band, bit code[], int rotation, bit complement,
                               int max_errors, int sign_errors, int epochs, ref int found_here);
    int length;
    int start;
    int error_at[$];
    kg_coh_ctrl_t k;
    length = band == BandE1 ? E1SecLen : E5SecLen;
    start = $urandom_range(length - 1);
    chan_gen[c] = (chan_gen[c] + 1) % 256;
    for (int e = 0; e < sign_errors; e++) error_at.push_back($urandom_range(length - 1));
    k = '{ti_step: TiStepW'($urandom), synced: 1'b0, restart: 1'b0};
    found_here = 0;
    for (int n = 0; n < epochs; n++) begin
      kg_dump_t d;
      int index;
      bit sign;
      index = (start + n) % length;
      sign  = code[(index+rotation)%length] ^ complement;
      foreach (error_at[e]) if (error_at[e] == index) sign = ~sign;
      d = random_dump(c, chan_gen[c], n == 0, band, index, code[index]);
      d.sat = 0;
      d.taps[TapP].i = sign ? -DumpW'($urandom_range(1, 1000000)) :
          DumpW'($urandom_range(0, 1000000));
      send(d, k, max_errors);
    end
  endtask

  task automatic run_sync(kg_band_e band, int max_errors);
    int length;
    int cases;
    bit code[];
    length = band == BandE1 ? E1SecLen : E5SecLen;
    code   = new[length];
    foreach (code[j]) code[j] = $urandom_range(1);
    cases = 0;
    for (int r = 0; r < length; r++) begin
      for (int complement = 0; complement < 2; complement++) begin
        int c;
        int found_here;
        c = $urandom_range(NumChan - 1);
        run_sync_case(c, band, code, r, complement[0], max_errors, $urandom_range(max_errors),
                      length + 2, found_here);
        cases++;
      end
    end
    // Too many sign errors: the model decides, most of these must not sync
    for (int n = 0; n < 20; n++) begin
      int found_here;
      run_sync_case($urandom_range(NumChan - 1), band, code, $urandom_range(length - 1),
                    $urandom_range(1), max_errors, max_errors + 1 + $urandom_range(4), length + 1,
                    found_here);
      cases++;
    end
    drain();
    $display("sync %s: %0d cases run, 20 of them with more sign errors than the bound %0d",
             band == BandE1 ? "E1" : "E5a", cases, max_errors);
  endtask

  // Throughput: back-to-back mid-window dumps on all channels
  task automatic run_throughput(kg_band_e band, bit synced, int warm, output real per_dump);
    kg_coh_ctrl_t k;
    int saved_gap;
    int saved_ready;
    longint first_cycle;
    saved_gap = gap_percent;
    saved_ready = ready_percent;
    gap_percent = 0;
    ready_percent = 100;
    k = '{ti_step: 3'd7, synced: synced, restart: 1'b0};
    for (int c = 0; c < NumChan; c++) begin
      chan_gen[c] = (chan_gen[c] + 1) % 256;
      send(random_dump(c, chan_gen[c], 1, band, 0, 0), k, 3);
    end
    for (int n = 1; n < warm; n++) begin
      for (int c = 0; c < NumChan; c++) begin
        send(random_dump(c, chan_gen[c], 0, band, n, $urandom_range(1)), k, 3);
      end
    end
    accept_cycles.delete();
    min_latency = 1000000;
    for (int c = 0; c < NumChan; c++) begin
      send(random_dump(c, chan_gen[c], 0, band, warm % (band == BandE1 ? E1SecLen : E5SecLen), 1),
           k, 3);
    end
    first_cycle = accept_cycles[0];
    per_dump = real'(accept_cycles[NumChan-1] - first_cycle) / real'(NumChan - 1);
    drain();
    gap_percent   = saved_gap;
    ready_percent = saved_ready;
  endtask

  int sync_found_seen = 0;
  always @(posedge clk) begin
    if (rst_n && txn_valid && txn_ready && txn.sync.found && !txn.first) sync_found_seen++;
  end

  initial begin
    real per_dump;
    int  synced_windows;
    dump = '0;
    dump_valid = 1'b0;
    foreach (ctrl[c]) ctrl[c] = '0;
    foreach (chan_cfg[c]) chan_cfg[c] = '0;
    foreach (chan_gen[c]) chan_gen[c] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    last_progress = cycle;

    // Random sets on every dump: most windows mix, which the design asserts
    // against, so the assertion is off for this run
    $assertoff(0, tb_coh.dut.a_no_set_mix);
    run_sums(6000);
    $display("sums: %0d windows checked, %0d stale dumps dropped", checked, dropped);
    repeat (20) @(posedge clk);
    $asserton(0, tb_coh.dut.a_no_set_mix);
    $display("stale: %0d drop events for %0d dropped dumps", stale_events, dropped);
    if (stale_events != dropped || dropped == 0) begin
      $display("ERROR: stale drop events do not match the dropped dumps");
      errors++;
    end
    $display("set mix: %0d events for %0d mixed dumps in %0d windows", mix_events, mixed,
             mixed_windows);
    if (mix_events != mixed || mixed < 100) begin
      $display("ERROR: set-mix events do not match the mixed dumps");
      errors++;
    end
    set_policy = 1;

    synced_windows = sync_found_seen;
    run_sync(BandE1, 3);
    run_sync(BandE5a, 10);
    $display("sync: %0d windows reported found", sync_found_seen - synced_windows);

    // Reset in mid-traffic, then fresh starts
    checking = 0;
    fork
      repeat (60) @(posedge clk);
      begin
        kg_coh_ctrl_t k;
        k = '{ti_step: 3'd2, synced: 1'b1, restart: 1'b0};
        for (int n = 0; n < 10; n++) send(random_dump(n, 1, 1, BandE1, 0, 0), k, 3);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    dump_valid = 1'b0;
    expected.delete();
    repeat (3) @(posedge clk);
    if (txn_valid || dump_ready) begin
      $display("ERROR: output valid or input ready during reset");
      errors++;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    if (dump_ready) begin
      $display("ERROR: dump accepted in the first cycle after reset");
      errors++;
    end
    checking = 1;
    last_progress = cycle;
    foreach (model[c]) model[c].count = 0;
    mixed = 0;
    mix_events = 0;
    run_sums(1000);
    repeat (20) @(posedge clk);
    $display("set mix: %0d events with sets changed at window boundaries only", mix_events);
    if (mix_events != 0 || mixed != 0) begin
      $display("ERROR: set-mix event without a mixed window");
      errors++;
    end

    run_throughput(BandE1, 1, 1, per_dump);
    $display("throughput: %.2f cycles per dump (synced, mid-window, E1)", per_dump);
    $display("latency: %0d cycles from dump to window (synced, E1 one-epoch windows)", min_latency);
    if (per_dump > 14.0) begin
      $display("ERROR: throughput above 14 cycles per dump");
      errors++;
    end
    run_throughput(BandE1, 0, E1SecLen, per_dump);
    $display("throughput: %.2f cycles per dump (before sync, full E1 history)", per_dump);
    $display("latency: %0d cycles from dump to window (before sync, E1 match)", min_latency);
    if (per_dump > 14.0) begin
      $display("ERROR: throughput above 14 cycles per dump");
      errors++;
    end
    run_throughput(BandE5a, 0, E5SecLen, per_dump);
    $display("throughput: %.2f cycles per dump (before sync, full E5a history)", per_dump);
    $display("latency: %0d cycles from dump to window (before sync, E5a match)", min_latency);
    if (per_dump > 14.0) begin
      $display("ERROR: throughput above 14 cycles per dump");
      errors++;
    end

    $display("coh_unit: %0d txns checked, %0d errors", checked, errors);
    if (errors != 0 || checked < 1000) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
