// Unit testbench of kg_disc against a floating-point model of the
// discriminators and the integer steps of the specification, with random
// vectors over the whole input range
module tb_disc;
  import kg_pkg::*;

  localparam real Pi = 3.14159265358979323846;

  // Error bounds of the design (see the kg_disc section of the specification)
  localparam real AngleBound = 2.0;  // 2^-16 cycle
  localparam real CodeBound = 2.0;  // 2^-14 chip
  localparam real MagBoundAbs = 2.0;
  localparam real MagBoundRel = 1.0 / 67108864.0;  // 2^-26

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  kg_coh_txn_t coh_txn;
  logic coh_txn_valid;
  logic coh_txn_ready;
  kg_disc_txn_t txn;
  logic txn_valid;
  logic txn_ready;
  kg_disc_cfg_t disc_cfg[MaxChannels];

  kg_disc dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .disc_cfg     (disc_cfg),
      .coh_txn      (coh_txn),
      .coh_txn_valid(coh_txn_valid),
      .coh_txn_ready(coh_txn_ready),
      .txn          (txn),
      .txn_valid    (txn_valid),
      .txn_ready    (txn_ready)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  typedef struct {
    kg_coh_txn_t in;
    real phase;
    real freq;
    real code;
    real code_bound;
    real mag[7];
    longint unsigned power_p;
    longint unsigned power_n;
  } expect_t;

  expect_t expected[$];
  int errors = 0;
  int checked = 0;
  real max_phase_err = 0.0;
  real max_freq_err = 0.0;
  real max_code_err = 0.0;
  real max_code_err_std = 0.0;
  real max_code_err_mp = 0.0;
  real max_code_excess_mp = -1.0e9;
  int checked_mp = 0;
  real max_mag_err = 0.0;
  real max_mag_excess = -1.0e9;

  function automatic real magnitude(kg_cplx32_t v);
    real i;
    real q;
    i = real'(v.i);
    q = real'(v.q);
    return $sqrt(i * i + q * q);
  endfunction

  // Angle in 2^-16 cycle, not rounded; zero for a zero vector
  function automatic real angle(real y, real x);
    if (x == 0.0 && y == 0.0) return 0.0;
    return $atan2(y, x) / (2.0 * Pi) * 65536.0;
  endfunction

  // Multipath code error: the ratio, limited to +-2, times the gain word (4.12 chips), in
  // 2^-14 chip, saturated
  function automatic real multipath_code(real ratio, logic [15:0] gain);
    real code;
    if (ratio > 2.0) ratio = 2.0;
    if (ratio < -2.0) ratio = -2.0;
    code = ratio * real'(gain) / 4096.0 * 16384.0;
    if (code > 32767.0) code = 32767.0;
    if (code < -32768.0) code = -32768.0;
    return code;
  endfunction

  function automatic expect_t model(kg_coh_txn_t t, kg_disc_cfg_t cfg);
    expect_t e;
    real ratio;
    real i;
    real q;
    real ai;
    real aq;
    real bi;
    real bq;
    real early;
    real late;
    e.in = t;
    i = real'(t.taps[CohP].i);
    q = real'(t.taps[CohP].q);
    if (t.sync.found && !t.sync.complement && t.sync.rotation == 0) begin
      e.phase = angle(q, i);
    end else if (i < 0.0) begin
      e.phase = angle(-q, -i);
    end else begin
      e.phase = angle(q, i);
    end
    ai = real'(t.half_first.i);
    aq = real'(t.half_first.q);
    bi = real'(t.half_second.i);
    bq = real'(t.half_second.q);
    e.freq = angle(ai * bq - aq * bi, ai * bi + aq * bq);
    e.mag[0] = magnitude(t.taps[CohP]);
    e.mag[1] = magnitude(t.taps[CohVe]);
    e.mag[2] = magnitude(t.taps[CohE]);
    e.mag[3] = magnitude(t.taps[CohL]);
    e.mag[4] = magnitude(t.taps[CohVl]);
    e.mag[5] = magnitude(t.taps[CohNe]);
    e.mag[6] = magnitude(t.taps[CohNl]);
    e.code_bound = CodeBound;
    if (t.tap_set == TapSetMultipath && cfg.dll_mode == DllNarrow) begin
      early = e.mag[5];
      late = e.mag[6];
      ratio = (early + late == 0.0) ? 0.0 : (early - late) / (early + late);
      e.code = multipath_code(ratio, cfg.dll_gain);
      e.code_bound = CodeBound + real'(cfg.dll_gain) / 4096.0;
    end else if (t.tap_set == TapSetMultipath && cfg.dll_mode == DllDoubleDelta) begin
      ratio = (e.mag[0] == 0.0) ? 0.0 :
          ((e.mag[5] - e.mag[6]) - (e.mag[2] - e.mag[3]) / 2.0) / e.mag[0];
      e.code = multipath_code(ratio, cfg.dll_gain);
      e.code_bound = CodeBound + real'(cfg.dll_gain) / 4096.0;
    end else if (t.band == BandE1) begin
      early  = e.mag[1] + e.mag[2];
      late   = e.mag[3] + e.mag[4];
      e.code = (early + late == 0.0) ? 0.0 : 0.75 * (early - late) / (early + late) * 16384.0;
    end else begin
      early  = e.mag[2];
      late   = e.mag[3];
      e.code = (early + late == 0.0) ? 0.0 : 0.5 * (early - late) / (early + late) * 16384.0;
    end
    e.power_p = longint'(t.taps[CohP].i) * longint'(t.taps[CohP].i) +
        longint'(t.taps[CohP].q) * longint'(t.taps[CohP].q);
    e.power_n = longint'(t.taps[CohN].i) * longint'(t.taps[CohN].i) +
        longint'(t.taps[CohN].q) * longint'(t.taps[CohN].q);
    return e;
  endfunction


  // ---------------------------------------------------------------------------
  // Integer steps of the specification's bit-exact definition
  // ---------------------------------------------------------------------------

  localparam longint AtanSteps[16] = '{
      131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5
  };
  localparam longint unsigned InvGainWord = 64'd2608131497;

  typedef struct {
    int phase;
    int freq;
    int code;
    longint unsigned mag[7];
  } exact_t;

  function automatic int top_bit(longint unsigned b);
    for (int i = 63; i >= 0; i--) if (b[i]) return i;
    return -1;
  endfunction

  function automatic longint shift_by(longint v, int s);
    return s >= 0 ? v <<< s : v >>> (-s);
  endfunction

  function automatic longint unsigned fold(longint v);
    return longint'(v >= 0 ? v : ~v) | longint'(v < 0);
  endfunction

  // Vectoring: magnitude word x, normalization s, zero flag and angle z
  function automatic void exact_vector(longint i_in, longint q_in, bit four_quadrant,
                                       output longint x, output int s, output bit zero,
                                       output longint z);
    longint y;
    longint b;
    x = i_in;
    y = q_in;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      if (four_quadrant) z = (q_in < 0) ? -(64'sd1 <<< 19) : (64'sd1 <<< 19);
    end
    b = x | fold(y);
    zero = (b == 0);
    s = zero ? 0 : 33 - top_bit(b);
    x = shift_by(x, s);
    y = shift_by(y, s);
    for (int i = 0; i < 16; i++) begin
      longint x_next;
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + AtanSteps[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - AtanSteps[i];
      end
      x = x_next;
    end
  endfunction

  function automatic longint exact_divide(longint num, longint den);
    longint x;
    longint y;
    longint z;
    int s;
    s = 33 - top_bit(den | fold(num));
    x = shift_by(den, s);
    y = shift_by(num, s);
    z = 0;
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        y = y - (x >>> i);
        z = z + (64'sd1 <<< (20 - i));
      end else begin
        y = y + (x >>> i);
        z = z - (64'sd1 <<< (20 - i));
      end
    end
    return z;
  endfunction

  function automatic int wrap16(longint v);
    logic signed [15:0] low;
    low = 16'(v);
    return int'(low);
  endfunction

  function automatic exact_t exact_model(kg_coh_txn_t t, kg_disc_cfg_t cfg);
    exact_t e;
    longint raw[7];
    longint x;
    longint z;
    int s;
    bit zero;
    longint num;
    longint den;
    longint dot;
    longint cross_product;
    kg_coh_tap_e taps[7] = '{CohP, CohVe, CohE, CohL, CohVl, CohNe, CohNl};
    for (int k = 0; k < 7; k++) begin
      longint unsigned product;
      exact_vector(longint'(t.taps[taps[k]].i), longint'(t.taps[taps[k]].q),
                   k == 0 && t.sync.found && !t.sync.complement && t.sync.rotation == 0, x, s,
                   zero, z);
      raw[k] = s >= 16 ? x >>> (s - 16) : x <<< (16 - s);
      product = (longint'(x >>> 4) & 64'hFFFF_FFFF) * InvGainWord;
      product = product >> (28 + s);
      e.mag[k] = product > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : product;
      if (k == 0) e.phase = zero ? 0 : wrap16((z + 8) >>> 4);
    end
    dot = longint'(t.half_first.i) * longint'(t.half_second.i)
        + longint'(t.half_first.q) * longint'(t.half_second.q);
    cross_product = longint'(t.half_first.i) * longint'(t.half_second.q)
        - longint'(t.half_first.q) * longint'(t.half_second.i);
    exact_vector(dot, cross_product, 1, x, s, zero, z);
    e.freq = zero ? 0 : wrap16((z + 8) >>> 4);

    // raw: 0 P, 1 VE, 2 E, 3 L, 4 VL, 5 NE, 6 NL
    if (t.tap_set == TapSetMultipath && cfg.dll_mode == DllNarrow) begin
      num = raw[5] - raw[6];
      den = raw[5] + raw[6];
    end else if (t.tap_set == TapSetMultipath && cfg.dll_mode == DllDoubleDelta) begin
      num = (2 * raw[5] - raw[2]) - (2 * raw[6] - raw[3]);
      den = 2 * raw[0];
    end else if (t.band == BandE1) begin
      num = (raw[1] + raw[2]) - (raw[3] + raw[4]);
      den = (raw[1] + raw[2]) + (raw[3] + raw[4]);
    end else begin
      num = raw[2] - raw[3];
      den = raw[2] + raw[3];
    end
    if (den == 0) begin
      e.code = 0;
    end else begin
      z = exact_divide(num, den);
      if (t.tap_set == TapSetMultipath &&
          (cfg.dll_mode == DllNarrow || cfg.dll_mode == DllDoubleDelta)) begin
        longint c;
        c = (z * longint'(cfg.dll_gain) + (64'sd1 <<< 17)) >>> 18;
        e.code = c > 32767 ? 32767 : (c < -32768 ? -32768 : int'(c));
      end else if (t.band == BandE1) begin
        e.code = int'((3 * z + 128) >>> 8);
      end else begin
        e.code = int'((z + 64) >>> 7);
      end
    end
    return e;
  endfunction

  exact_t exact_expected[$];
  int code_by_tick[int unsigned];
  int exact_errors = 0;
  int exact_checked = 0;

  task automatic check_exact(kg_disc_txn_t got, exact_t e);
    logic [CohW-1:0] mags[7];
    bit bad;
    mags = '{got.mag_p, got.mag_ve, got.mag_e, got.mag_l, got.mag_vl, got.mag_ne, got.mag_nl};
    bad = (int'(got.code_err) != e.code) || (int'(got.phase_err) != e.phase)
        || (int'(got.freq_err) != e.freq);
    for (int k = 0; k < 7; k++) if (longint'(mags[k]) != e.mag[k]) bad = 1;
    exact_checked++;
    if (bad) begin
      exact_errors++;
      if (exact_errors < 10) begin
        $display("ERROR: integer steps differ at tick %h: code %0d/%0d phase %0d/%0d freq %0d/%0d",
                 got.tick, int'(got.code_err), e.code, int'(got.phase_err), e.phase,
                 int'(got.freq_err), e.freq);
        for (int k = 0; k < 7; k++)
          if (longint'(mags[k]) != e.mag[k]) $display("  magnitude %0d: %0d/%0d", k, mags[k], e.mag[k]);
      end
    end
  endtask

  // Distance of a 16-bit angle from a real one, modulo a cycle
  function automatic real angle_error(logic signed [15:0] got, real want);
    real diff;
    diff = real'(got) - want;
    while (diff > 32768.0) diff -= 65536.0;
    while (diff < -32768.0) diff += 65536.0;
    return diff < 0.0 ? -diff : diff;
  endfunction

  task automatic check(kg_disc_txn_t got, expect_t e);
    real phase_err;
    real freq_err;
    real code_err;
    logic [CohW-1:0] mags[7];
    bit bad;
    bad = 0;
    checked++;
    if (got.chan !== e.in.chan || got.gen !== e.in.gen || got.first !== e.in.first ||
        got.band !== e.in.band || got.tick !== e.in.tick || got.epochs !== e.in.epochs ||
        got.ti_step !== e.in.ti_step || got.sat !== e.in.sat ||
        got.blank_count !== e.in.blank_count || got.sync !== e.in.sync ||
        got.carr_rate !== e.in.carr_rate || got.code_rate !== e.in.code_rate ||
        got.tap_set !== e.in.tap_set) begin
      $display("ERROR: pass-through fields differ (chan %0d tick %0d)", e.in.chan, e.in.tick);
      bad = 1;
    end
    phase_err = angle_error(got.phase_err, e.phase);
    freq_err  = angle_error(got.freq_err, e.freq);
    code_err  = real'(got.code_err) - e.code;
    if (code_err < 0.0) code_err = -code_err;
    if (phase_err > max_phase_err) max_phase_err = phase_err;
    if (freq_err > max_freq_err) max_freq_err = freq_err;
    if (code_err > max_code_err) max_code_err = code_err;
    if (phase_err > AngleBound) begin
      $display("ERROR: phase %0d want %f (P %0d,%0d sync %b)", got.phase_err, e.phase,
               e.in.taps[CohP].i, e.in.taps[CohP].q, e.in.sync);
      bad = 1;
    end
    if (freq_err > AngleBound) begin
      $display("ERROR: freq %0d want %f", got.freq_err, e.freq);
      bad = 1;
    end
    if (e.code_bound == CodeBound && code_err > max_code_err_std) max_code_err_std = code_err;
    if (e.code_bound != CodeBound) begin
      checked_mp++;
      if (code_err - e.code_bound > max_code_excess_mp) max_code_excess_mp = code_err - e.code_bound;
      if (code_err > max_code_err_mp) max_code_err_mp = code_err;
    end
    if (code_err > e.code_bound) begin
      $display("ERROR: code %0d want %f (band %0d, set %0d, mode %0d, gain %0d)",
               int'(got.code_err), e.code, e.in.band, e.in.tap_set,
               disc_cfg[e.in.chan].dll_mode, disc_cfg[e.in.chan].dll_gain);
      bad = 1;
    end
    mags = '{got.mag_p, got.mag_ve, got.mag_e, got.mag_l, got.mag_vl, got.mag_ne, got.mag_nl};
    for (int k = 0; k < 7; k++) begin
      real err;
      real bound;
      err = real'(mags[k]) - e.mag[k];
      if (err < 0.0) err = -err;
      bound = MagBoundAbs + MagBoundRel * e.mag[k];
      if (err > max_mag_err) max_mag_err = err;
      if (err - bound > max_mag_excess) max_mag_excess = err - bound;
      if (err > bound) begin
        $display("ERROR: magnitude %0d is %0d want %f", k, mags[k], e.mag[k]);
        bad = 1;
      end
    end
    if (got.power_p !== e.power_p || got.power_n !== e.power_n) begin
      $display("ERROR: powers %0d %0d want %0d %0d", got.power_p, got.power_n, e.power_p,
               e.power_n);
      bad = 1;
    end
    if (bad) errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Driver and checker
  // ---------------------------------------------------------------------------

  int ready_percent = 80;
  longint cycle = 0;
  longint last_progress = 0;
  localparam longint Watchdog = 5000;
  longint accept_cycles[$];
  longint accept_fifo[$];
  longint min_latency = 1000000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_progress > Watchdog) begin
      $display("ERROR: watchdog, no progress for %0d cycles", Watchdog);
      $fatal(1);
    end
  end

  always @(negedge clk) txn_ready = ($urandom_range(99) < ready_percent);

  always @(posedge clk) begin
    if (rst_n && txn_valid && txn_ready) begin
      last_progress <= cycle;
      if (expected.size() == 0) begin
        $display("ERROR: unexpected output");
        errors++;
      end else begin
        check(txn, expected.pop_front());
        check_exact(txn, exact_expected.pop_front());
        code_by_tick[txn.tick] = int'(txn.code_err);
        if (accept_fifo.size() != 0) begin
          longint latency;
          latency = cycle - accept_fifo.pop_front();
          if (latency < min_latency) min_latency = latency;
        end
      end
    end
  end

  // Value of random sign and magnitude, up to 2^bits - 1
  function automatic longint random_value(int bits);
    int exponent;
    longint value;
    exponent = $urandom_range(bits - 1);
    value = longint'({$urandom, $urandom}) & ((64'sd1 <<< (exponent + 1)) - 1);
    if ($urandom_range(1)) value = -value;
    return value;
  endfunction

  function automatic kg_coh_txn_t random_txn(int n);
    kg_coh_txn_t t;
    t = '0;
    t.chan = ChanW'(n);
    t.gen = $urandom;
    t.first = $urandom;
    t.band = kg_band_e'($urandom_range(1));
    t.tick = $urandom;
    t.epochs = $urandom;
    t.ti_step = $urandom;
    t.sat = $urandom;
    t.blank_count = $urandom;
    t.sync = $urandom;
    if ($urandom_range(1)) t.sync = '{found: 1'b1, complement: 1'b0, rotation: '0};
    t.carr_rate = $urandom;
    t.code_rate = $urandom;
    t.tap_set = kg_tap_set_e'($urandom_range(1));
    for (int k = 0; k < NumCohTaps; k++) begin
      t.taps[k].i = CohW'(random_value(32));
      t.taps[k].q = CohW'(random_value(32));
      if ($urandom_range(99) < 2) t.taps[k] = '0;
    end
    t.half_first.i  = DumpW'(random_value(24));
    t.half_first.q  = DumpW'(random_value(24));
    t.half_second.i = DumpW'(random_value(24));
    t.half_second.q = DumpW'(random_value(24));
    if ($urandom_range(99) < 2) t.half_first = '0;
    return t;
  endfunction

  // Modes of every channel, with the gain words of the specification's examples and random ones
  function automatic void random_cfg();
    logic [15:0] words[4] = '{16'd2142, 16'd2194, 16'd6807, 16'd7355};
    for (int c = 0; c < MaxChannels; c++) begin
      disc_cfg[c].dll_mode = kg_dll_mode_e'($urandom_range(3));
      disc_cfg[c].dll_gain = $urandom_range(1) ? words[$urandom_range(3)] : 16'($urandom);
    end
  endfunction

  // A window near the correlation peak: NE and NL either side of P, E and L further out, so the
  // multipath ratios stay inside their linear range and code_err does not saturate
  function automatic kg_coh_txn_t peak_txn(int n);
    kg_coh_txn_t t;
    real amplitude;
    real offset;
    real angle;
    real level[NumCohTaps];
    t = random_txn(n);
    t.tap_set = TapSetMultipath;
    amplitude = real'($urandom_range(1 << 20, 1 << 30));
    offset = (real'($urandom_range(2000)) - 1000.0) / 20000.0;  // up to 0.05 chip
    angle = 2.0 * Pi * real'($urandom) / 4294967296.0;
    level[CohP] = 1.0 - 3.0 * (offset < 0.0 ? -offset : offset);
    level[CohNe] = 1.0 - 3.0 * ((offset + 3.0 / 64.0) < 0.0 ? -(offset + 3.0 / 64.0) : (offset + 3.0 / 64.0));
    level[CohNl] = 1.0 - 3.0 * ((offset - 3.0 / 64.0) < 0.0 ? -(offset - 3.0 / 64.0) : (offset - 3.0 / 64.0));
    level[CohE] = 1.0 - 3.0 * ((offset + 6.0 / 64.0) < 0.0 ? -(offset + 6.0 / 64.0) : (offset + 6.0 / 64.0));
    level[CohL] = 1.0 - 3.0 * ((offset - 6.0 / 64.0) < 0.0 ? -(offset - 6.0 / 64.0) : (offset - 6.0 / 64.0));
    level[CohVe] = 0.3;
    level[CohVl] = 0.3;
    level[CohN] = 0.01;
    for (int k = 0; k < NumCohTaps; k++) begin
      t.taps[k].i = CohW'(longint'(amplitude * level[k] * $cos(angle)));
      t.taps[k].q = CohW'(longint'(amplitude * level[k] * $sin(angle)));
    end
    return t;
  endfunction

  task automatic send(kg_coh_txn_t t);
    @(negedge clk);
    coh_txn = t;
    coh_txn_valid = 1'b1;
    while (!coh_txn_ready) @(negedge clk);
    @(posedge clk);
    accept_cycles.push_back(cycle);
    accept_fifo.push_back(cycle);
    last_progress = cycle;
    expected.push_back(model(t, disc_cfg[t.chan]));
    exact_expected.push_back(exact_model(t, disc_cfg[t.chan]));
  endtask

  task automatic drain();
    int wait_cycles;
    @(negedge clk);
    coh_txn_valid = 1'b0;
    wait_cycles   = 0;
    while (expected.size() != 0 && wait_cycles < 10000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (expected.size() != 0) begin
      $display("ERROR: %0d results missing", expected.size());
      errors++;
      expected.delete();
      exact_expected.delete();
    end
  endtask

  initial begin
    real per_txn;
    coh_txn = '0;
    coh_txn_valid = 1'b0;
    random_cfg();
    repeat (5) @(posedge clk);
    @(negedge clk);
    if (coh_txn_ready || txn_valid) begin
      $display("ERROR: handshake active in reset");
      errors++;
    end
    coh_txn = random_txn(0);
    coh_txn_valid = 1'b1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (dut.sched[0]) begin
      $display("ERROR: input accepted in the first cycle after reset");
      errors++;
    end
    @(negedge clk);
    while (!coh_txn_ready) @(negedge clk);
    @(posedge clk);
    expected.push_back(model(coh_txn, disc_cfg[coh_txn.chan]));
    exact_expected.push_back(exact_model(coh_txn, disc_cfg[coh_txn.chan]));
    accept_fifo.push_back(cycle);
    last_progress = cycle;

    // Random vectors with backpressure
    for (int n = 0; n < 4000; n++) begin
      send(random_txn(n % MaxChannels));
      if ($urandom_range(99) < 20) begin
        @(negedge clk);
        coh_txn_valid = 1'b0;
        repeat ($urandom_range(40)) @(posedge clk);
      end
    end
    drain();

    // Near the peak in the multipath set, under new modes and gain words
    for (int round = 0; round < 4; round++) begin
      random_cfg();
      for (int n = 0; n < 256; n++) send(peak_txn(n % MaxChannels));
      drain();
    end

    // Zero denominators, a double-delta quotient beyond 2 and a saturated gain
    disc_cfg[0] = '{dll_mode: DllNarrow, dll_gain: 16'd2142};
    disc_cfg[1] = '{dll_mode: DllDoubleDelta, dll_gain: 16'd2194};
    disc_cfg[2] = '{dll_mode: DllNarrow, dll_gain: 16'hFFFF};
    disc_cfg[3] = '{dll_mode: DllDoubleDelta, dll_gain: 16'd2048};
    for (int n = 0; n < 64; n++) begin
      kg_coh_txn_t t;
      t = random_txn(n % 4);
      t.tap_set = TapSetMultipath;
      t.tick = 32'h1000_0000 + n;
      unique case (n % 4)
        0: begin
          t.taps[CohNe] = '0;
          t.taps[CohNl] = '0;
        end
        1: t.taps[CohP] = '0;
        2: begin
          t.taps[CohNe] = '{i: CohW'(random_value(20)), q: 32'sd1500000000};
          t.taps[CohNl] = '{i: CohW'(n), q: 0};
        end
        default: begin
          t.taps[CohP] = '{i: CohW'($urandom_range(1, 4095)), q: CohW'(random_value(12))};
          t.taps[CohNe] = '{i: 32'sd2000000000, q: CohW'(random_value(20))};
          t.taps[CohNl] = '{i: 0, q: CohW'(random_value(8))};
        end
      endcase
      send(t);
    end
    drain();
    for (int n = 0; n < 64; n++) begin
      int want;
      // A quotient beyond 2 stops at 2 - 2^-15, which G = 2048 scales to
      // (2^21 - 2^5) * 2048 / 2^18 = 16383.75, rounded to 16384
      want = (n % 4 == 0 || n % 4 == 1) ? 0 : (n % 4 == 2 ? 32767 : 16384);
      if (n % 4 == 2 || n % 4 == 0 || n % 4 == 1) begin
        if (code_by_tick[32'h1000_0000+n] != want) begin
          $display("ERROR: directed case %0d gives code %0d, want %0d", n,
                   code_by_tick[32'h1000_0000+n], want);
          errors++;
        end
      end else if (code_by_tick[32'h1000_0000+n] != want) begin
        $display("ERROR: double-delta beyond 2 gives code %0d, want %0d",
                 code_by_tick[32'h1000_0000+n], want);
        errors++;
      end
    end

    // Sign convention: one window from a BPSK triangle shifted by a code
    // error, through the standard, narrow and double-delta discriminators
    disc_cfg[0] = '{dll_mode: DllStandard, dll_gain: 16'd0};
    disc_cfg[1] = '{dll_mode: DllNarrow, dll_gain: 16'd7355};
    disc_cfg[2] = '{dll_mode: DllDoubleDelta, dll_gain: 16'd6807};
    for (int n = 0; n < 16; n++) begin
      real error_chips;
      real offsets[NumCohTaps];
      kg_coh_txn_t t;
      error_chips = (n < 8 ? 1.0 : -1.0) * real'(1 + n % 8) / 128.0;
      offsets = '{-0.5, -0.25, 0.0, 0.25, 0.5, 0.0, -0.125, 0.125};
      t = random_txn(0);
      t.band = BandE5a;
      for (int k = 0; k < NumCohTaps; k++) begin
        real level;
        level = 1.0 - (offsets[k] - error_chips < 0.0 ? error_chips - offsets[k] :
                       offsets[k] - error_chips);
        t.taps[k] = '{i: CohW'(longint'(1.0e8 * level)), q: CohW'(longint'(3.0e7 * level))};
      end
      t.taps[CohN] = '{i: 1000, q: -1000};
      for (int mode = 0; mode < 3; mode++) begin
        t.chan = ChanW'(mode);
        t.tap_set = mode == 0 ? TapSetStandard : TapSetMultipath;
        t.tick = 32'h2000_0000 + 32'(4 * n + mode);
        send(t);
      end
    end
    drain();
    for (int n = 0; n < 16; n++) begin
      int standard;
      standard = code_by_tick[32'h2000_0000+4*n];
      for (int mode = 1; mode < 3; mode++) begin
        int code;
        code = code_by_tick[32'h2000_0000+32'(4*n+mode)];
        if (standard == 0 || code == 0 || (standard < 0) != (code < 0)) begin
          $display("ERROR: sign of mode %0d code %0d against EMLE %0d at case %0d", mode, code,
                   standard, n);
          errors++;
        end
      end
    end
    $display("sign convention: EMLE, narrow and double-delta agree on 16 code errors");

    // Axis and quadrant edges of the prompt
    for (int n = 0; n < 64; n++) begin
      kg_coh_txn_t t;
      longint a;
      t = random_txn(n);
      a = random_value(31);
      unique case (n % 8)
        0: t.taps[CohP] = '{i: CohW'(a), q: 0};
        1: t.taps[CohP] = '{i: 0, q: CohW'(a)};
        2: t.taps[CohP] = '{i: CohW'(a), q: CohW'(a)};
        3: t.taps[CohP] = '{i: CohW'(a), q: CohW'(-a)};
        4: t.taps[CohP] = '{i: -32'sd2147483647, q: CohW'(n)};
        5: t.taps[CohP] = '{i: -32'sd2147483647, q: -CohW'(n)};
        6: t.taps[CohP] = '{i: 32'sd2147483647, q: 32'sd2147483647};
        default: t.taps[CohP] = '{i: 1, q: -1};
      endcase
      send(t);
    end
    drain();

    // Reset in mid-traffic
    fork
      repeat (50) @(posedge clk);
      forever send(random_txn(0));
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    coh_txn_valid = 1'b0;
    expected.delete();
    exact_expected.delete();
    accept_fifo.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;

    // Throughput: 64 windows back to back, no backpressure
    ready_percent = 100;
    accept_cycles.delete();
    accept_fifo.delete();
    min_latency = 1000000;
    for (int n = 0; n < MaxChannels; n++) send(random_txn(n));
    per_txn = real'(accept_cycles[MaxChannels-1] - accept_cycles[0]) / real'(MaxChannels - 1);
    drain();
    $display("throughput: %.2f cycles per channel over %0d back-to-back windows", per_txn,
             MaxChannels);
    $display("latency: %0d cycles from window to result", min_latency);
    if (per_txn > 48.0) begin
      $display("ERROR: more than 48 cycles per channel");
      errors++;
    end

    $display("max errors: phase/freq %.3f/%.3f (2^-16 cycle), code %.3f (2^-14 chip), mag %.2f",
             max_phase_err, max_freq_err, max_code_err, max_mag_err);
    $display("code error: standard %.3f LSB, multipath %.3f LSB (%0d results, %.3f LSB under the bound)",
             max_code_err_std, max_code_err_mp, checked_mp, -max_code_excess_mp);
    $display("integer steps: %0d results compared bit for bit, %0d differ", exact_checked,
             exact_errors);
    $display("disc_unit: %0d results checked, %0d errors", checked, errors);
    if (errors != 0 || exact_errors != 0 || checked < 4000 || checked_mp < 1000
        || exact_checked != checked) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
