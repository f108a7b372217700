// Unit testbench of kg_timebase and both kg_fe instances
module kg_fe_tb;
  import kg_pkg::*;

  localparam int NumBands = 2;
  localparam int E1 = 0;
  localparam int E5 = 1;
  localparam int BlankDepth = 16;
  localparam int Latency = 4 + BlankDepth;
  localparam longint unsigned DecimStep = 64'd732_291_924;
  localparam longint Watchdog = 64'd80_000_000;

  // ---------------------------------------------------------------------------
  // Clock, DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic [AdcW-1:0] adc_i[NumBands];
  logic [AdcW-1:0] adc_q[NumBands];
  logic adc_valid[NumBands];
  logic [GainW-1:0] gain[NumBands];
  logic [1:0] tick_phase;
  logic tick_run;
  logic [TimeW-1:0] time_now;
  kg_word_t param[NumBands][FeParamWords];
  int unmapped_words[6] = '{'h24, 'h2F, 'h32, 'h3F, 'h44, 'h60};
  kg_sample_t sample[NumBands];
  logic sample_valid[NumBands];
  logic [TickW-1:0] sample_tick[NumBands];
  kg_acq_sample_t acq_sample[NumBands];
  logic acq_sample_valid[NumBands];
  kg_mem_req_t rd_req[NumBands];
  logic rd_req_valid[NumBands];
  logic rd_req_ready[NumBands];
  kg_mem_rsp_t rd_rsp[NumBands];
  logic rd_rsp_valid[NumBands];
  kg_fe_events_t events[NumBands];
  kg_fe_ext_events_t ext_events[NumBands];

  kg_timebase u_timebase (
      .clk       (clk),
      .rst_n     (rst_n),
      .e1_valid  (adc_valid[E1]),
      .tick_phase(tick_phase),
      .tick_run  (tick_run),
      .time_now  (time_now)
  );

  kg_fe #(
      .Band     (BandE1),
      .Decimator(1'b1)
  ) u_fe_e1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_i           (adc_i[E1]),
      .adc_q           (adc_q[E1]),
      .adc_valid       (adc_valid[E1]),
      .gain            (gain[E1]),
      .tick_phase      (tick_phase),
      .tick_run        (tick_run),
      .time_now        (time_now[TickW-1:0]),
      .param           (param[E1]),
      .sample          (sample[E1]),
      .sample_valid    (sample_valid[E1]),
      .sample_tick     (sample_tick[E1]),
      .acq_sample      (acq_sample[E1]),
      .acq_sample_valid(acq_sample_valid[E1]),
      .acq_code_rate   (32'(DecimStep >> 2)),
      .rd_req          (rd_req[E1]),
      .rd_req_valid    (rd_req_valid[E1]),
      .rd_req_ready    (rd_req_ready[E1]),
      .rd_rsp          (rd_rsp[E1]),
      .rd_rsp_valid    (rd_rsp_valid[E1]),
      .events          (events[E1]),
      .ext_events      (ext_events[E1])
  );

  kg_fe #(
      .Band     (BandE5a),
      .Decimator(1'b0)
  ) u_fe_e5a (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_i           (adc_i[E5]),
      .adc_q           (adc_q[E5]),
      .adc_valid       (adc_valid[E5]),
      .gain            (gain[E5]),
      .tick_phase      (tick_phase),
      .tick_run        (tick_run),
      .time_now        (time_now[TickW-1:0]),
      .param           (param[E5]),
      .sample          (sample[E5]),
      .sample_valid    (sample_valid[E5]),
      .sample_tick     (sample_tick[E5]),
      .acq_sample      (acq_sample[E5]),
      .acq_sample_valid(acq_sample_valid[E5]),
      .acq_code_rate   (32'(DecimStep >> 2)),
      .rd_req          (rd_req[E5]),
      .rd_req_valid    (rd_req_valid[E5]),
      .rd_req_ready    (rd_req_ready[E5]),
      .rd_rsp          (rd_rsp[E5]),
      .rd_rsp_valid    (rd_rsp_valid[E5]),
      .events          (events[E5]),
      .ext_events      (ext_events[E5])
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int errors = 0;
  longint cyc = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  // Parameter fields as doc/units/fe.rst defines them
  function automatic kg_word_t ctrl_word(input bit dc_en, input bit agc_en, input bit manual,
                                         input bit clear, input bit hold, input int shift,
                                         input int manual_gain);
    ctrl_word = 32'(dc_en) | (32'(agc_en) << 1) | (32'(manual) << 2) | (32'(clear) << 3) |
        (32'(hold) << 4) | (32'(shift) << 8) | (32'(manual_gain) << 16);
  endfunction

  function automatic kg_word_t agc_word(input int window_log2, input int target,
                                        input int tolerance);
    agc_word = 32'(window_log2) | (32'(target) << 8) | (32'(tolerance) << 24);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus state, set by the scenarios and applied by the driver
  // ---------------------------------------------------------------------------

  typedef enum int {
    CodesUniform,
    CodesNoise,
    CodesPlant,
    CodesPattern,
    CodesTones
  } codes_e;

  bit strobes_on = 1'b0;
  int strobe_offset[NumBands] = '{1, 3};
  int drop_pct = 0;
  int extra_pct = 0;
  codes_e codes = CodesUniform;
  real noise_dc_i[NumBands] = '{0.0, 0.0};
  real noise_dc_q[NumBands] = '{0.0, 0.0};
  real noise_sigma = 1.0;
  real plant_scale = 1.0;
  real tone_amp = 0.0;
  real pulse_amp = 0.0;
  real pulse_width = 8.0;
  // Tones of the notch part, per band: frequency in cycles per sample at
  // sample 0, its drift per sample, and amplitude in ADC steps
  real tone_freq[NumBands][2];
  real tone_drift[NumBands][2];
  real tone_level[NumBands][2];
  localparam int PatternPeriod = 1000;
  localparam real TwoPi = 6.283185307179586;
  bit hold_reset = 1'b1;
  int release_offset = -1;

  // ADC sample index of each strobe, for the pairing check
  longint strobe_index[NumBands];
  bit extra_pending[NumBands];

  function automatic real gauss();
    real sum = 0.0;
    for (int k = 0; k < 12; k++) sum += real'($urandom) / 4294967296.0;
    return sum - 6.0;
  endfunction

  function automatic logic [AdcW-1:0] adc_code(input real value);
    real level = $floor(value);
    if (level > 7.0) level = 7.0;
    if (level < -8.0) level = -8.0;
    return AdcW'(int'(level));
  endfunction

  // Gaussian pulse at position 500 of every pattern period, its carrier at
  // 1/16 of the sample rate
  function automatic real pulse_env(input longint index, input real amp, input real width);
    real offset = real'(index % PatternPeriod) - 500.0;
    if (amp == 0.0 || offset > 6.0 * width || offset < -6.0 * width) return 0.0;
    return amp * $exp(-0.5 * (offset / width) ** 2);
  endfunction

  task automatic make_code(input int band, input longint index, output logic [AdcW-1:0] code_i,
                           output logic [AdcW-1:0] code_q);
    real sigma;
    real gain_factor;
    real env;
    real turn;
    int  position;
    unique case (codes)
      CodesUniform: begin
        code_i = AdcW'($urandom);
        code_q = AdcW'($urandom);
      end
      CodesNoise: begin
        code_i = adc_code(noise_dc_i[band] + noise_sigma * gauss());
        code_q = adc_code(noise_dc_q[band] + noise_sigma * gauss());
      end
      CodesPattern: begin
        position = int'(index % PatternPeriod);
        env = pulse_env(index, 40.0, 8.0);
        turn = TwoPi * real'(position) / 16.0;
        code_i = adc_code(0.8 * gauss() + env * $cos(turn));
        code_q = adc_code(0.8 * gauss() + env * $sin(turn));
        if (position == 100) code_i = 4'd7;
        if (position == 200 || position == 205) code_q = 4'd8;
        if (position == 300) code_i = 4'd8;
        if (position == 303) code_q = 4'd7;
        if (position inside {700, 702, 716, 718, 740, 742}) code_i = 4'd7;
      end
      CodesTones: begin
        begin
          real sum_i = noise_sigma * gauss();
          real sum_q = noise_sigma * gauss();
          for (int k = 0; k < 2; k++) begin
            turn = TwoPi * (tone_freq[band][k] * real'(index) +
                            0.5 * tone_drift[band][k] * real'(index) * real'(index) + 0.3 * k);
            sum_i += tone_level[band][k] * $cos(turn);
            sum_q += tone_level[band][k] * $sin(turn);
          end
          code_i = adc_code(sum_i);
          code_q = adc_code(sum_q);
        end
      end
      default: begin
        gain_factor = plant_scale * (2.0 ** ((real'(gain[band]) - 32.0) / 8.0));
        env = pulse_env(index, pulse_amp, pulse_width);
        turn = TwoPi * real'(index % 16) / 16.0;
        code_i = adc_code(
            gain_factor * (gauss() + tone_amp * $cos(
                TwoPi * 0.0123 * real'(index)
            ) + env * $cos(
                turn))
        );
        code_q = adc_code(
            gain_factor * (gauss() + tone_amp * $sin(
                TwoPi * 0.0123 * real'(index)
            ) + env * $sin(
                turn))
        );
      end
    endcase
  endtask

  // Driver: inputs change on the falling edge for the next rising edge
  always @(negedge clk) begin
    longint next;
    bit regular;
    bit extra;
    logic [AdcW-1:0] code_i;
    logic [AdcW-1:0] code_q;
    next = cyc + 1;
    if (hold_reset) begin
      rst_n <= 1'b0;
    end else if (!rst_n && (release_offset < 0 || int'(next % 4) == release_offset)) begin
      rst_n <= 1'b1;
    end
    for (int b = 0; b < NumBands; b++) begin
      regular = strobes_on && (int'(next % 4) == strobe_offset[b]);
      extra   = strobes_on && extra_pending[b] && (int'(next % 4) == (strobe_offset[b] + 2) % 4);
      if (regular && $urandom_range(99) < drop_pct) regular = 1'b0;
      if (regular && $urandom_range(99) < extra_pct) extra_pending[b] = 1'b1;
      if (extra) extra_pending[b] = 1'b0;
      make_code(b, next / 4, code_i, code_q);
      adc_valid[b] <= regular || extra;
      adc_i[b] <= code_i;
      adc_q[b] <= code_q;
      strobe_index[b] = regular ? next / 4 : -1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model, stepped on every rising edge
  // ---------------------------------------------------------------------------

  typedef struct {
    longint due;
    int tick;
    int i;
    int q;
    bit blank;
  } exp_sample_t;

  typedef struct {
    longint due;
    int i;
    int q;
  } exp_acq_t;

  typedef struct {
    longint due;
    int gain;
  } exp_gain_t;

  bit m_armed;
  bit m_run;
  longint m_start;
  // capture window
  bit win_have[NumBands];
  int win_i[NumBands];
  int win_q[NumBands];
  longint win_index[NumBands];
  // event pulses: raised at the model edge, seen one edge later
  bit pend_missing[NumBands], due_missing[NumBands];
  bit pend_extra[NumBands], due_extra[NumBands];
  bit pend_sat[NumBands], due_sat[NumBands];
  int count_missing[NumBands], count_extra[NumBands], count_sat[NumBands];
  // pipeline results
  exp_sample_t exp_samples[NumBands][$];
  exp_sample_t held[NumBands];
  longint held_until[NumBands] = '{-1, -1};
  exp_acq_t exp_acq[$];
  exp_gain_t exp_gains[NumBands][$];
  int vis_gain[NumBands];
  // DC removal, histograms, AGC, decimator
  longint dc_est_i[NumBands], dc_est_q[NumBands];
  int hist_i[NumBands][16], hist_q[NumBands][16];
  int agc_count[NumBands];
  int agc_gain[NumBands];
  int agc_windows[NumBands];
  int agc_last_fraction[NumBands];
  int agc_blanked[NumBands];
  int agc_last_blanked[NumBands];
  longint unsigned decim_phase;
  int decim_sum_i, decim_sum_q;
  int acq_outputs;
  longint acq_first_tick, acq_last_tick;
  // blanking: sample history, delay line, hold, counters, and the event
  // pulses two edges after the close
  typedef struct {
    int i;
    int q;
    bit missing;
    bit held;
    int tick;
  } bl_entry_t;
  bit bl_sat[NumBands][$];
  bl_entry_t bl_line[NumBands][$];
  int bl_left[NumBands];
  bit bl_last[NumBands];
  int bl_count_samples[NumBands], bl_count_pulses[NumBands];
  bit bl_early_blank[NumBands], bl_late_blank[NumBands], due_blank[NumBands];
  bit bl_early_pulse[NumBands], bl_late_pulse[NumBands], due_pulse[NumBands];
  int count_blank[NumBands], count_pulse[NumBands];
  int log_fd = 0;
  // pairing of E1 and E5a ADC indices per tick
  longint pair_delta;
  bit pair_seen;
  bit pair_broken;

  function automatic int sgn4(input logic [AdcW-1:0] code);
    return int'($signed(code));
  endfunction

  function automatic bit full_scale(input int code);
    return code == -8 || code == 7;
  endfunction

  function automatic int requant(input longint wide);
    longint r = (wide + 8) >>> 4;
    if (r > 7) r = 7;
    if (r < -7) r = -7;
    return int'(r);
  endfunction

  function automatic void model_reset();
    m_armed = 1'b0;
    m_run   = 1'b0;
    for (int b = 0; b < NumBands; b++) begin
      bl_sat[b].delete();
      bl_line[b].delete();
      bl_left[b] = 0;
      bl_last[b] = 1'b0;
      bl_count_samples[b] = 0;
      bl_count_pulses[b] = 0;
      bl_early_blank[b] = 1'b0;
      bl_early_pulse[b] = 1'b0;
      bl_late_blank[b] = 1'b0;
      bl_late_pulse[b] = 1'b0;
      due_blank[b] = 1'b0;
      due_pulse[b] = 1'b0;
      win_have[b] = 1'b0;
      pend_missing[b] = 1'b0;
      due_missing[b] = 1'b0;
      pend_extra[b] = 1'b0;
      due_extra[b] = 1'b0;
      pend_sat[b] = 1'b0;
      due_sat[b] = 1'b0;
      exp_samples[b].delete();
      held_until[b] = -1;
      exp_gains[b].delete();
      vis_gain[b] = 32;
      agc_gain[b] = 32;
      agc_count[b] = 0;
      agc_blanked[b] = 0;
      dc_est_i[b] = 0;
      dc_est_q[b] = 0;
      for (int k = 0; k < 16; k++) begin
        hist_i[b][k] = 0;
        hist_q[b][k] = 0;
      end
    end
    exp_acq.delete();
    decim_phase = 0;
    decim_sum_i = 0;
    decim_sum_q = 0;
  endfunction

  function automatic void model_agc(input int b, input int n, input int code_i, input int code_q,
                                    input bit blank, input bit fired);
    kg_word_t ctrl = param[b][0];
    kg_word_t word = param[b][1];
    int log2 = int'(word[4:0]);
    int limit_log2 = int'(word[7:5]);
    int target = int'(word[19:8]);
    int tolerance = int'(word[31:24]);
    int hits = (!blank && full_scale(code_i) ? 1 : 0) + (!blank && full_scale(code_q) ? 1 : 0);
    int mask;
    if (log2 < 11) log2 = 11;
    if (log2 > 24) log2 = 24;
    mask = (1 << log2) - 1;
    agc_count[b] += hits;
    agc_blanked[b] += int'(fired);
    if ((n & mask) == mask) begin
      int fraction = agc_count[b] >> (log2 - 11);
      bit over_limit = agc_blanked[b] > (1 << (log2 - 1 - limit_log2));
      bit over_half = agc_blanked[b] > (1 << (log2 - 2 - limit_log2));
      agc_last_fraction[b] = fraction;
      agc_last_blanked[b] = agc_blanked[b];
      agc_count[b] = 0;
      agc_blanked[b] = 0;
      agc_windows[b]++;
      if (!ctrl[2] && ctrl[1]) begin
        if (over_limit || fraction > target + tolerance) begin
          if (agc_gain[b] > 0) agc_gain[b]--;
        end else if (target >= tolerance && fraction < target - tolerance && !over_half) begin
          if (agc_gain[b] < 63) agc_gain[b]++;
        end
        exp_gains[b].push_back('{due: m_start + 4 * (n + 2 + BlankDepth), gain: agc_gain[b]});
      end
    end
  endfunction

  function automatic void model_close(input int b, input int n);
    kg_word_t ctrl = param[b][0];
    kg_word_t blank_word = param[b][2];
    int code_i = win_have[b] ? win_i[b] : 0;
    int code_q = win_have[b] ? win_q[b] : 0;
    bit blank = !win_have[b];
    bit enable = blank_word[0];
    int window = int'(blank_word[11:8]) + 1;
    int min_count = int'(blank_word[20:16]);
    int pre = int'(blank_word[27:24]);
    int hits = 0;
    bit trigger;
    bit held = 1'b0;
    bit stage = 1'b0;
    bl_entry_t oldest;

    if (blank) pend_missing[b] = 1'b1;
    if (!blank && (full_scale(code_i) || full_scale(code_q))) pend_sat[b] = 1'b1;

    // histograms
    if (!blank && !ctrl[3] && !ctrl[4]) begin
      if (hist_i[b][code_i+8] < 24'hFF_FFFF) hist_i[b][code_i+8]++;
      if (hist_q[b][code_q+8] < 24'hFF_FFFF) hist_q[b][code_q+8]++;
    end

    if (log_fd != 0)
      $fwrite(
          log_fd,
          "C %0d %0d %0d %0d %0d %0d\n",
          b,
          n,
          win_have[b] ? win_index[b] : -1,
          code_i,
          code_q,
          blank
      );

    // blanking trigger and hold
    bl_sat[b].push_front(!blank && (full_scale(code_i) || full_scale(code_q)));
    if (bl_sat[b].size() > BlankDepth) void'(bl_sat[b].pop_back());
    for (int k = 0; k < window && k < bl_sat[b].size(); k++) hits += int'(bl_sat[b][k]);
    if (min_count == 0) min_count = 1;
    trigger = enable && hits >= min_count;
    if (!enable) begin
      bl_left[b] = 0;
      foreach (bl_line[b][k]) bl_line[b][k].held = 1'b0;
    end else if (trigger) begin
      held = 1'b1;
      bl_left[b] = int'(param[b][3][15:0]);
    end else if (bl_left[b] != 0) begin
      held = 1'b1;
      bl_left[b]--;
    end
    bl_line[b].push_front('{i: code_i, q: code_q, missing: blank, held: held, tick: n});
    if (bl_line[b].size() <= BlankDepth) return;

    // oldest sample leaves the delay line
    for (int j = 0; j <= pre; j++) stage |= bl_line[b][BlankDepth-j].held;
    stage &= enable;
    oldest = bl_line[b].pop_back();
    if (stage) begin
      bl_count_samples[b]++;
      if (!bl_last[b]) bl_count_pulses[b]++;
      bl_early_blank[b] = 1'b1;
      bl_early_pulse[b] = !bl_last[b];
    end
    bl_last[b] = stage;
    model_stage(b, oldest.tick, stage ? 0 : oldest.i, stage ? 0 : oldest.q, stage || oldest.missing,
                stage);
  endfunction

  function automatic void model_stage(input int b, input int n, input int code_i, input int code_q,
                                      input bit blank, input bit fired);
    kg_word_t ctrl = param[b][0];
    longint wide_i = 0;
    longint wide_q = 0;
    int shift = int'(ctrl[11:8]);
    exp_sample_t out;

    model_agc(b, n, code_i, code_q, blank, fired);

    // DC removal and requantization
    if (!ctrl[0]) begin
      dc_est_i[b] = 0;
      dc_est_q[b] = 0;
    end
    if (!blank) begin
      longint diff_i = longint'(code_i) * 65536 - dc_est_i[b];
      longint diff_q = longint'(code_q) * 65536 - dc_est_q[b];
      wide_i = diff_i >>> 12;
      wide_q = diff_q >>> 12;
      if (ctrl[0]) begin
        dc_est_i[b] += diff_i >>> shift;
        dc_est_q[b] += diff_q >>> shift;
      end
    end
    out.due = m_start + 4 * (n + Latency);
    out.tick = n;
    out.i = blank ? 0 : requant(wide_i);
    out.q = blank ? 0 : requant(wide_q);
    out.blank = blank;
    exp_samples[b].push_back(out);

    // decimator
    if (b == E1) begin
      decim_phase += DecimStep;
      if (decim_phase >= 64'h1_0000_0000) begin
        decim_phase -= 64'h1_0000_0000;
        exp_acq.push_back('{due: out.due + 1, i: decim_sum_i + out.i, q: decim_sum_q + out.q});
        decim_sum_i = 0;
        decim_sum_q = 0;
      end else begin
        decim_sum_i += out.i;
        decim_sum_q += out.q;
      end
    end
  endfunction

  always @(posedge clk) begin
    int n;
    cyc++;
    for (int b = 0; b < NumBands; b++) begin
      due_missing[b] = pend_missing[b];
      due_extra[b] = pend_extra[b];
      due_sat[b] = pend_sat[b];
      pend_missing[b] = 1'b0;
      pend_extra[b] = 1'b0;
      pend_sat[b] = 1'b0;
      due_blank[b] = bl_late_blank[b];
      due_pulse[b] = bl_late_pulse[b];
      bl_late_blank[b] = bl_early_blank[b];
      bl_late_pulse[b] = bl_early_pulse[b];
      bl_early_blank[b] = 1'b0;
      bl_early_pulse[b] = 1'b0;
    end
    if (!rst_n) begin
      model_reset();
    end else if (!m_armed) begin
      m_armed = 1'b1;
    end else begin
      if (!m_run && adc_valid[E1]) begin
        m_run   = 1'b1;
        m_start = cyc;
      end
      if (m_run) begin
        for (int b = 0; b < NumBands; b++) begin
          if (adc_valid[b]) begin
            if (win_have[b]) pend_extra[b] = 1'b1;
            win_have[b] = 1'b1;
            win_i[b] = sgn4(adc_i[b]);
            win_q[b] = sgn4(adc_q[b]);
            win_index[b] = strobe_index[b];
          end
        end
        if ((cyc - m_start) % 4 == 3) begin
          n = int'((cyc - m_start) / 4);
          if (win_have[E1] && win_have[E5] && win_index[E1] >= 0 && win_index[E5] >= 0) begin
            if (!pair_seen) begin
              pair_seen  = 1'b1;
              pair_delta = win_index[E5] - win_index[E1];
            end else if (pair_delta != win_index[E5] - win_index[E1]) begin
              pair_broken = 1'b1;
            end
          end
          for (int b = 0; b < NumBands; b++) begin
            model_close(b, n);
            win_have[b] = 1'b0;
          end
        end
      end
    end
    if (cyc > Watchdog) begin
      $display("FAIL: cycle watchdog");
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Checker, on every falling edge against the model
  // ---------------------------------------------------------------------------

  int released[NumBands];

  function automatic bit in_range(input kg_sample_t value);
    return sgn4(value.i) <= 7 && sgn4(value.i) >= -7 && sgn4(value.q) <= 7 && sgn4(value.q) >= -7;
  endfunction

  // With the notches on, the values are compared with the Python model from
  // the log, and only the stamp and the blank flag here
  bit notch_part = 1'b0;

  function automatic void check_sample(input int b);
    if (sample_tick[b] != TickW'(held[b].tick))
      fail($sformatf("band %0d: sample_tick %0d, model %0d", b, sample_tick[b], held[b].tick));
    if (notch_part) begin
      if (sample[b].blank != held[b].blank)
        fail($sformatf(
             "band %0d tick %0d: blank %0b, model %0b",
             b,
             held[b].tick,
             sample[b].blank,
             held[b].blank
             ));
      return;
    end
    if (sgn4(
            sample[b].i
        ) != held[b].i || sgn4(
            sample[b].q
        ) != held[b].q || sample[b].blank != held[b].blank)
      fail($sformatf(
           "band %0d tick %0d: sample (%0d,%0d,%0b), model (%0d,%0d,%0b)",
           b,
           held[b].tick,
           sgn4(
               sample[b].i
           ),
           sgn4(
               sample[b].q
           ),
           sample[b].blank,
           held[b].i,
           held[b].q,
           held[b].blank
           ));
  endfunction
  int range_violations;
  // output statistics for the DC test
  longint out_sum_i[NumBands], out_sum_q[NumBands];
  int out_stat_count[NumBands];
  bit out_stats_on;

  always @(negedge clk) begin
    exp_acq_t a;
    longint   tick_now;
    if (!rst_n) begin
      for (int b = 0; b < NumBands; b++) begin
        if (sample_valid[b] || acq_sample_valid[b] || rd_req_ready[b] || rd_rsp_valid[b])
          fail($sformatf("band %0d: output active in reset", b));
        if (gain[b] != GainW'(32)) fail($sformatf("band %0d: gain %0d in reset", b, gain[b]));
        if (events[b] != '0 || ext_events[b] != '0) fail($sformatf("band %0d: event in reset", b));
      end
      if (tick_run) fail("tick_run in reset");
    end else begin
      // time base
      if (tick_run !== m_run) fail($sformatf("tick_run %0b, model %0b", tick_run, m_run));
      if (m_run) begin
        if (tick_phase != 2'((cyc - m_start) % 4))
          fail($sformatf("tick_phase %0d, model %0d", tick_phase, (cyc - m_start) % 4));
        if (time_now != TimeW'((cyc - m_start) / 4))
          fail($sformatf("time_now %0d, model %0d", time_now, (cyc - m_start) / 4));
      end

      for (int b = 0; b < NumBands; b++) begin
        // events
        if (events[b].missing !== due_missing[b]) fail($sformatf("band %0d: missing pulse", b));
        if (events[b].extra !== due_extra[b]) fail($sformatf("band %0d: extra pulse", b));
        if (events[b].adc_sat !== due_sat[b]) fail($sformatf("band %0d: adc_sat pulse", b));
        if (events[b].blank !== due_blank[b]) fail($sformatf("band %0d: blank event", b));
        if (ext_events[b].blank_pulse !== due_pulse[b])
          fail($sformatf("band %0d: blank_pulse event", b));
        if (ext_events[b].notch !== 1'b0 && !notch_part)
          fail($sformatf("band %0d: notch event", b));
        count_blank[b] += int'(events[b].blank);
        count_pulse[b] += int'(ext_events[b].blank_pulse);
        count_missing[b] += int'(events[b].missing);
        count_extra[b] += int'(events[b].extra);
        count_sat[b] += int'(events[b].adc_sat);

        // released samples, valid and held for the four cycles of their tick
        if (exp_samples[b].size() != 0 && exp_samples[b][0].due == cyc) begin
          held[b] = exp_samples[b].pop_front();
          held_until[b] = cyc + 3;
          if (sample_valid[b]) released[b]++;
          if (log_fd != 0)
            $fwrite(
                log_fd,
                "R %0d %0d %0d %0d %0d\n",
                b,
                sample_tick[b],
                sgn4(
                    sample[b].i
                ),
                sgn4(
                    sample[b].q
                ),
                sample[b].blank
            );
          if (out_stats_on) begin
            out_sum_i[b] += held[b].i;
            out_sum_q[b] += held[b].q;
            out_stat_count[b]++;
          end
        end
        if (cyc <= held_until[b]) begin
          if (!sample_valid[b]) fail($sformatf("band %0d: sample %0d not valid", b, held[b].tick));
          else check_sample(b);
        end else if (sample_valid[b]) begin
          fail($sformatf("band %0d: unexpected sample_valid", b));
        end
        if (sample_valid[b] && !in_range(sample[b])) range_violations++;

        // gain word
        while (exp_gains[b].size() != 0 && exp_gains[b][0].due <= cyc) begin
          vis_gain[b] = exp_gains[b].pop_front().gain;
        end
        if (int'(gain[b]) != vis_gain[b])
          fail($sformatf("band %0d: gain %0d, model %0d", b, gain[b], vis_gain[b]));
      end

      // decimator
      if (exp_acq.size() != 0 && exp_acq[0].due == cyc) begin
        a = exp_acq.pop_front();
        if (!acq_sample_valid[E1]) begin
          fail("decimated sample missing");
        end else begin
          tick_now = (cyc - m_start) / 4;
          if (acq_outputs == 0) acq_first_tick = tick_now;
          acq_last_tick = tick_now;
          acq_outputs++;
          if (!notch_part && (int'(acq_sample[E1].i) != a.i || int'(acq_sample[E1].q) != a.q))
            fail(
                $sformatf(
                "decimated (%0d,%0d), model (%0d,%0d)", acq_sample[E1].i, acq_sample[E1].q, a.i, a.q
                ));
        end
      end else if (acq_sample_valid[E1]) begin
        fail("unexpected acq_sample_valid");
      end
      if (acq_sample_valid[E5] !== 1'b0 || acq_sample[E5] !== '0)
        fail("E5a decimator not tied off");
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  task automatic read_word(input int b, input int addr, output logic [31:0] data);
    longint accepted;
    @(negedge clk);
    rd_req[b].write <= 1'b0;
    rd_req[b].addr  <= 16'(addr);
    rd_req[b].data  <= 32'hDEAD_BEEF;
    rd_req_valid[b] <= 1'b1;
    do @(posedge clk); while (!rd_req_ready[b]);
    accepted = cyc;
    @(negedge clk);
    rd_req_valid[b] <= 1'b0;
    do @(negedge clk); while (!rd_rsp_valid[b] && cyc < accepted + 10);
    if (!rd_rsp_valid[b]) fail("read not answered");
    if (cyc != accepted + 2) fail($sformatf("read answered after %0d cycles", cyc - accepted));
    data = rd_rsp[b].data;
  endtask

  task automatic check_histograms(input string label);
    logic [31:0] data;
    for (int b = 0; b < NumBands; b++) begin
      for (int k = 0; k < 32; k++) begin
        int want = k < 16 ? hist_i[b][k] : hist_q[b][k-16];
        read_word(b, k, data);
        if (data != 32'(want))
          fail($sformatf("%s band %0d bin %0d: %0d, model %0d", label, b, k, data, want));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------

  task automatic wait_ticks(input int ticks);
    repeat (4 * ticks) @(negedge clk);
  endtask

  task automatic start_reset(input int cycles, input int release_at);
    @(negedge clk);
    hold_reset = 1'b1;
    repeat (cycles) @(negedge clk);
    release_offset = release_at;
    hold_reset = 1'b0;
    do @(negedge clk); while (!rst_n);
  endtask

  // Parameter changes stay clear of an AGC decision, which the model takes
  // at the window's last edge and the design a few cycles later
  task automatic wait_mid_window();
    do @(negedge clk); while (((cyc - m_start) / 4) % 2048 != 1000);
  endtask

  task automatic set_params(input int b, input kg_word_t ctrl, input kg_word_t agc);
    param[b][0] = ctrl;
    param[b][1] = agc;
    param[b][2] = '0;
    param[b][3] = $urandom;
    for (int w = 4; w < FeParamWords; w++) param[b][w] = 0;
  endtask

  task automatic expect_counts(input string label, input bit want_missing, input bit want_extra);
    for (int b = 0; b < NumBands; b++) begin
      if (released[b] == 0) fail($sformatf("%s band %0d: no samples released", label, b));
      if (want_missing && count_missing[b] == 0)
        fail($sformatf("%s band %0d: no missing samples", label, b));
      if (want_extra && count_extra[b] == 0)
        fail($sformatf("%s band %0d: no extra samples", label, b));
      $display("%s band %0d: released %0d, missing %0d, extra %0d, adc_sat %0d", label, b,
               released[b], count_missing[b], count_extra[b], count_sat[b]);
      released[b] = 0;
      count_missing[b] = 0;
      count_extra[b] = 0;
      count_sat[b] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Blanking and AGC helpers
  // ---------------------------------------------------------------------------

  function automatic kg_word_t blank_word(input bit enable, input bit clear, input int window,
                                          input int min_count, input int pre);
    blank_word = 32'(enable) | (32'(clear) << 1) | (32'(window - 1) << 8) |
        (32'(min_count) << 16) | (32'(pre) << 24);
  endfunction

  task automatic set_blanking(input int b, input kg_word_t word, input int hold);
    param[b][2] = word;
    param[b][3] = 32'(hold) | ($urandom & 32'hFFFF_0000);
  endtask

  task automatic log_params();
    if (log_fd == 0) return;
    for (int b = 0; b < NumBands; b++)
      $fwrite(log_fd, "P %0d %0d %0d %0d\n", b, param[b][0], param[b][2], param[b][3][15:0]);
  endtask

  task automatic wait_position(input int position);
    do @(negedge clk); while (int'(((cyc + 1) / 4) % PatternPeriod) != position);
  endtask

  // Strobes off and the delay lines drained, then both counters against the
  // model and against the event pulses
  task automatic check_blank_counters(input string label);
    logic [31:0] samples;
    logic [31:0] pulses;
    strobes_on = 1'b0;
    wait_ticks(3 * BlankDepth + 70);
    for (int b = 0; b < NumBands; b++) begin
      read_word(b, 'h30, samples);
      read_word(b, 'h31, pulses);
      $display("%s band %0d: %0d blanked samples in %0d pulses", label, b, samples, pulses);
      if (log_fd != 0) $fwrite(log_fd, "N %0d %0d %0d\n", b, samples, pulses);
      if (samples != 32'(bl_count_samples[b]) || pulses != 32'(bl_count_pulses[b]))
        fail($sformatf(
             "%s band %0d: counters %0d/%0d, model %0d/%0d",
             label,
             b,
             samples,
             pulses,
             bl_count_samples[b],
             bl_count_pulses[b]
             ));
      if (samples != 32'(count_blank[b]) || pulses != 32'(count_pulse[b]))
        fail($sformatf(
             "%s band %0d: counters %0d/%0d, events %0d/%0d",
             label,
             b,
             samples,
             pulses,
             count_blank[b],
             count_pulse[b]
             ));
      if (samples == 0 || pulses == 0) fail($sformatf("%s band %0d: nothing blanked", label, b));
    end
    strobes_on = 1'b1;
  endtask

  task automatic clear_event_counts();
    for (int b = 0; b < NumBands; b++) begin
      count_blank[b] = 0;
      count_pulse[b] = 0;
    end
  endtask

  // erfc after Numerical Recipes (erfcc), fractional error below 1.2e-7
  function automatic real erfc(input real x);
    real z = x < 0.0 ? -x : x;
    real t = 1.0 / (1.0 + 0.5 * z);
    real r = t * $exp(
        -z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
        t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
        t * (-0.82215223 + t * 0.17087277))))))))
    );
    return x >= 0.0 ? r : 2.0 - r;
  endfunction

  // Expected full-scale fraction in 2^-12 at gain word g: each component is
  // 2^((g - 32) / 8) (n + A cos phi) with unit Gaussian n, floor-coded, and
  // at full scale when it is at least 7 or below -7
  function automatic real agc_fraction(input int g, input real tone, input real unblanked);
    real s = 2.0 ** ((real'(g) - 32.0) / 8.0);
    real limit = 7.0 / s;
    real p = 0.0;
    for (int k = 0; k < 64; k++) begin
      real a = tone * $cos(TwoPi * (real'(k) + 0.5) / 64.0);
      p += 0.5 * erfc((limit - a) / $sqrt(2.0)) + 0.5 * erfc((limit + a) / $sqrt(2.0));
    end
    return 4096.0 * unblanked * p / 64.0;
  endfunction

  // Gain words whose expected fraction lies in the dead band
  task automatic agc_band(input real tone, input real unblanked, input int target,
                          input int tolerance, output int low, output int high);
    low  = 64;
    high = -1;
    for (int g = 0; g < 64; g++) begin
      real f = agc_fraction(g, tone, unblanked);
      if (f >= real'(target - tolerance) && f <= real'(target + tolerance)) begin
        if (g < low) low = g;
        if (g > high) high = g;
      end
    end
  endtask

  // The middle of the next AGC window, never the tick already in
  task automatic next_mid_window();
    wait_ticks(1);
    wait_mid_window();
  endtask

  // Mean gain word of E1 over a number of windows, sampled mid-window
  task automatic agc_mean(input int windows, output real mean);
    real sum = 0.0;
    for (int w = 0; w < windows; w++) begin
      next_mid_window();
      sum += real'(gain[E1]);
    end
    mean = sum / real'(windows);
  endtask

  // Mean gain word and blanked fraction of both bands over a number of
  // windows, against the clean gain and the blanking limit 2^-(1 + limit)
  localparam int NoiseGainSteps = 3;

  task automatic noise_blanking(input int limit, input int windows, input real clean_gain);
    logic [31:0] first[NumBands];
    logic [31:0] last;
    real sum[NumBands];
    real fraction;
    real mean;
    int highest[NumBands];
    for (int b = 0; b < NumBands; b++) begin
      read_word(b, 'h30, first[b]);
      sum[b] = 0.0;
      highest[b] = 0;
    end
    for (int w = 0; w < windows; w++) begin
      next_mid_window();
      for (int b = 0; b < NumBands; b++) begin
        sum[b] += real'(gain[b]);
        if (int'(gain[b]) > highest[b]) highest[b] = int'(gain[b]);
      end
    end
    for (int b = 0; b < NumBands; b++) begin
      read_word(b, 'h30, last);
      fraction = real'(last - first[b]) / (real'(windows) * 2048.0);
      mean = sum[b] / real'(windows);
      $display(
          "AGC noise trigger, limit %0d (%.4f): band %0d gain %.2f (highest %0d, clean %.1f), blanked %.4f",
          limit, 2.0 ** (-1.0 - real'(limit)), b, mean, highest[b], clean_gain, fraction);
      if (mean > clean_gain + NoiseGainSteps || mean < clean_gain - NoiseGainSteps)
        fail($sformatf(
             "band %0d: gain %.2f more than %0d steps from the clean %.1f",
             b,
             mean,
             NoiseGainSteps,
             clean_gain
             ));
      if (fraction > 2.0 ** (-1.0 - real'(limit)))
        fail($sformatf("band %0d: blanked fraction %.4f over the limit", b, fraction));
      if (fraction == 0.0) fail($sformatf("band %0d: the trigger did not fire on noise", b));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Notch helpers
  // ---------------------------------------------------------------------------

  // Control word fields as doc/units/fe.rst defines them
  function automatic kg_word_t notch_control(
      input bit enable, input bit freeze, input int radius_shift, input int step_shift,
      input int window_log2, input int depth, input int out_shift);
    notch_control = 32'(enable) | (32'(freeze) << 1) | (32'(radius_shift) << 4) |
        (32'(step_shift) << 8) | (32'(window_log2) << 16) | (32'(depth) << 24) |
        (32'(out_shift) << 29);
  endfunction

  function automatic kg_word_t notch_start(input real cycles);
    return kg_word_t'(longint'($floor(cycles * 4294967296.0 + 0.5)));
  endfunction

  // Words 4 to 7 change in phase 0 of a tick, clear of both notches' samples,
  // and the log names the tick
  task automatic set_notch_words(input int b, input kg_word_t control_first,
                                 input kg_word_t start_first, input kg_word_t control_second,
                                 input kg_word_t start_second);
    while (!(tick_run && tick_phase == 2'd0)) @(negedge clk);
    param[b][4] = control_first;
    param[b][5] = start_first;
    param[b][6] = control_second;
    param[b][7] = start_second;
    if (log_fd != 0)
      $fwrite(
          log_fd,
          "W %0d %0d %0d %0d %0d %0d\n",
          b,
          time_now,
          param[b][4],
          param[b][5],
          param[b][6],
          param[b][7]
      );
  endtask

  // Frequency, status and both powers of both notches
  task automatic log_notch_status();
    logic [31:0] data;
    string line;
    for (int b = 0; b < NumBands; b++) begin
      line = $sformatf("S %0d", b);
      for (int k = 0; k < 2; k++) begin
        for (int w = 0; w < 4; w++) begin
          read_word(b, 'h40 + 16 * k + w, data);
          line = {line, $sformatf(" %0d", data)};
        end
      end
      $fwrite(log_fd, "%s\n", line);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  longint delta_run[3];
  logic [31:0] word;
  string log_name;
  string part;
  real gain_before;
  real gain_after;
  real duty;
  int band_low;
  int band_high;
  logic [31:0] blank_start;

  initial begin
    real mean_i;
    real mean_q;
    real est_i;
    real est_q;
    real period;
    real rate;
    real ppm;
    for (int b = 0; b < NumBands; b++) begin
      rd_req_valid[b] = 1'b0;
      rd_req[b] = '0;
      adc_valid[b] = 1'b0;
      adc_i[b] = '0;
      adc_q[b] = '0;
      extra_pending[b] = 1'b0;
      set_params(b, ctrl_word(0, 0, 0, 0, 0, 6, 0), agc_word(11, 0, 0));
    end
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    model_reset();

    if (!$value$plusargs("part=%s", part)) part = "all";

    // Capture, histograms, DC removal and AGC (part "base")
    if (part == "all" || part == "base") begin
      // Alignment: random codes with missing and extra strobes, then a reset in
      // mid-traffic with the same strobe phases, then other phases
      $display("alignment, E1 phase 1, E5a phase 3");
      strobe_offset = '{1, 3};
      drop_pct = 3;
      extra_pct = 3;
      codes = CodesUniform;
      strobes_on = 1'b1;
      repeat (13) @(negedge clk);
      start_reset(1, -1);
      wait_ticks(3000);
      delta_run[0] = pair_delta;
      if (!pair_seen || pair_broken) fail("pairing not constant in run 1");
      expect_counts("run 1", 1, 1);

      $display("reset in mid-traffic");
      repeat ($urandom_range(3)) @(negedge clk);
      pair_seen = 1'b0;
      start_reset(7, -1);
      wait_ticks(3000);
      delta_run[1] = pair_delta;
      if (!pair_seen || pair_broken) fail("pairing not constant in run 2");
      if (delta_run[1] != delta_run[0])
        fail($sformatf("pairing moved across reset: %0d then %0d", delta_run[0], delta_run[1]));
      expect_counts("run 2", 1, 1);

      // Release so that an E1 strobe and a read fall in the first cycle after reset
      $display("E1 phase 2, E5a phase 0, strobe and read in the first cycle after reset");
      strobe_offset = '{2, 0};
      pair_seen = 1'b0;
      drop_pct = 0;
      @(negedge clk);
      hold_reset = 1'b1;
      repeat (5) @(negedge clk);
      while (int'((cyc + 1) % 4) != 1) @(negedge clk);
      release_offset = 2;
      hold_reset = 1'b0;
      @(negedge clk);
      rd_req[E1].addr  <= 16'h0020;
      rd_req_valid[E1] <= 1'b1;
      #4;
      if (!rst_n) fail("reset not released for the first-cycle check");
      if (rd_req_ready[E1]) fail("read port ready in the first cycle after reset");
      if (adc_valid[E1] !== 1'b1) fail("no E1 strobe in the first cycle after reset");
      @(negedge clk);
      drop_pct = 3;
      rd_req_valid[E1] <= 1'b0;
      repeat (4) begin
        @(negedge clk);
        if (rd_rsp_valid[E1]) fail("response to a request that was not accepted");
      end
      wait_ticks(3000);
      if (!pair_seen || pair_broken) fail("pairing not constant in run 3");
      delta_run[2] = pair_delta;
      expect_counts("run 3", 1, 1);

      // Histograms: stop the strobes so nothing is in flight, then read
      $display("histograms");
      strobe_offset = '{0, 1};
      drop_pct = 5;
      extra_pct = 2;
      start_reset(3, -1);
      wait_ticks(5000);
      strobes_on = 1'b0;
      wait_ticks(8);
      check_histograms("counts");
      for (int b = 0; b < NumBands; b++) begin
        read_word(b, 'h20, word);
        if (word != 32'(gain[b])) fail("gain read-back");
        read_word(b, 'h3F, word);
        if (word != 0) fail("unmapped address not zero");
      end
      for (int b = 0; b < NumBands; b++) begin
        set_params(b, ctrl_word(0, 0, 0, 1, 0, 6, 0), agc_word(11, 0, 0));
        for (int k = 0; k < 16; k++) begin
          hist_i[b][k] = 0;
          hist_q[b][k] = 0;
        end
      end
      wait_ticks(2);
      check_histograms("cleared");
      for (int b = 0; b < NumBands; b++)
      set_params(b, ctrl_word(0, 0, 0, 0, 1, 6, 0), agc_word(11, 0, 0));
      strobes_on = 1'b1;
      wait_ticks(500);
      strobes_on = 1'b0;
      wait_ticks(8);
      check_histograms("held");
      expect_counts("histograms", 1, 1);

      // DC removal
      $display("DC removal");
      for (int b = 0; b < NumBands; b++)
      set_params(b, ctrl_word(1, 0, 0, 0, 0, 9, 0), agc_word(11, 0, 0));
      strobe_offset = '{3, 2};
      drop_pct = 1;
      extra_pct = 1;
      codes = CodesNoise;
      noise_sigma = 1.5;
      noise_dc_i = '{2.3, -1.2};
      noise_dc_q = '{-1.7, 3.1};
      strobes_on = 1'b1;
      start_reset(2, -1);
      wait_ticks(4000);
      out_stats_on = 1'b1;
      wait_ticks(6000);
      out_stats_on = 1'b0;
      for (int b = 0; b < NumBands; b++) begin
        mean_i = real'(out_sum_i[b]) / real'(out_stat_count[b]);
        mean_q = real'(out_sum_q[b]) / real'(out_stat_count[b]);
        read_word(b, 'h22, word);
        est_i = real'($signed(word)) / 65536.0;
        read_word(b, 'h23, word);
        est_q = real'($signed(word)) / 65536.0;
        $display("band %0d: estimate (%.3f, %.3f), output mean (%.3f, %.3f)", b, est_i, est_q,
                 mean_i, mean_q);
        // The floor-coded ADC adds -0.5 to the mean of the codes. Integer codes
        // less a fractional estimate round with a bias of up to half a step, so
        // the output mean is held to 0.6 against input means above 1.
        if (est_i - (noise_dc_i[b] - 0.5) > 0.2 || est_i - (noise_dc_i[b] - 0.5) < -0.2)
          fail("DC estimate I not converged");
        if (est_q - (noise_dc_q[b] - 0.5) > 0.2 || est_q - (noise_dc_q[b] - 0.5) < -0.2)
          fail("DC estimate Q not converged");
        if (mean_i > 0.6 || mean_i < -0.6 || mean_q > 0.6 || mean_q < -0.6)
          fail("output mean not reduced by DC removal");
      end
      expect_counts("dc", 1, 1);

      // AGC: gain climbs from 32 toward the target, then steps down when the
      // plant gets louder; manual mode takes over and hands back
      $display("AGC");
      for (int b = 0; b < NumBands; b++)
      set_params(b, ctrl_word(0, 1, 0, 0, 0, 6, 0), agc_word(11, 205, 40));
      drop_pct = 1;
      extra_pct = 0;
      codes = CodesPlant;
      plant_scale = 1.0;
      start_reset(2, -1);
      wait_ticks(2048 * 30);
      for (int b = 0; b < NumBands; b++) begin
        $display("band %0d: gain %0d after %0d windows, last fraction %0d/4096", b, gain[b],
                 agc_windows[b], agc_last_fraction[b]);
        if (gain[b] < 40) fail("AGC did not raise the gain toward target");
        if (agc_last_fraction[b] < 205 - 40 - 100 || agc_last_fraction[b] > 205 + 40 + 100)
          fail("AGC fraction not near target");
      end
      plant_scale = 2.0;
      wait_ticks(2048 * 16);
      for (int b = 0; b < NumBands; b++) begin
        $display("band %0d: gain %0d after louder input, last fraction %0d/4096", b, gain[b],
                 agc_last_fraction[b]);
        if (agc_last_fraction[b] < 205 - 40 - 100 || agc_last_fraction[b] > 205 + 40 + 100)
          fail("AGC fraction not near target after step");
      end
      wait_mid_window();
      param[E1][0] = ctrl_word(0, 1, 1, 0, 0, 6, 10);
      exp_gains[E1].push_back('{due: cyc + 1, gain: 10});
      agc_gain[E1] = 10;
      wait_ticks(2048 * 2);
      if (gain[E1] != 10) fail("manual gain not applied");
      wait_mid_window();
      param[E1][0] = ctrl_word(0, 1, 0, 0, 0, 6, 10);
      wait_ticks(2048 * 3);
      if (gain[E1] <= 10) fail("AGC did not resume after manual mode");
      expect_counts("agc", 1, 0);

      // Window map: a disabled notch shows its start word, other addresses read zero
      for (int b = 0; b < NumBands; b++) begin
        logic [31:0] data;
        logic [31:0] start1;
        logic [31:0] start2;
        start1 = $urandom | 32'h1;
        start2 = $urandom | 32'h1;
        param[b][5] = start1;
        param[b][7] = start2;
        wait_ticks(8);
        read_word(b, 'h40, data);
        if (data != start1) fail($sformatf("band %0d notch 1 frequency %h, start word %h", b, data, start1));
        read_word(b, 'h50, data);
        if (data != start2) fail($sformatf("band %0d notch 2 frequency %h, start word %h", b, data, start2));
        foreach (unmapped_words[i]) begin
          read_word(b, unmapped_words[i], data);
          if (data != '0) fail($sformatf("band %0d word %h reads %h, not zero", b, unmapped_words[i], data));
        end
        param[b][5] = '0;
        param[b][7] = '0;
      end
    end

    // Blanking and the AGC under interference (part "blank")
    if (part == "all" || part == "blank") begin
      // Blanking, directed: isolated and unqualified full-scale codes, a pair
      // that triggers, a Gaussian pulse and triggers that restart the hold
      $display("blanking, directed pattern");
      if (!$value$plusargs("blank_log=%s", log_name)) log_name = "blank_log.txt";
      log_fd = $fopen(log_name, "w");
      if (log_fd == 0) fail($sformatf("cannot open %s", log_name));
      for (int b = 0; b < NumBands; b++)
      set_params(b, ctrl_word(0, 0, 0, 0, 0, 6, 0), agc_word(11, 0, 0));
      set_blanking(E1, blank_word(1, 0, 4, 2, 6), 20);
      set_blanking(E5, blank_word(1, 0, 8, 3, 15), 5);
      strobe_offset = '{1, 3};
      drop_pct = 0;
      extra_pct = 0;
      codes = CodesPattern;
      strobes_on = 1'b1;
      log_params();
      clear_event_counts();
      start_reset(2, -1);
      wait_ticks(3500);
      check_blank_counters("pattern");

      // Reset inside the held part of the E1 run (positions 696 to 763), where
      // only the hold keeps blanking
      $display("blanking, reset in mid-pulse");
      wait_position(722);
      clear_event_counts();
      start_reset(3, -1);
      for (int b = 0; b < NumBands; b++) begin
        read_word(b, 'h30, word);
        if (word != 0) fail("blanked samples not cleared by reset");
        read_word(b, 'h31, word);
        if (word != 0) fail("pulses not cleared by reset");
      end
      wait_ticks(2300);
      check_blank_counters("after reset");

      // Counter clear
      strobes_on = 1'b0;
      wait_ticks(3 * BlankDepth);
      for (int b = 0; b < NumBands; b++) param[b][2][1] = 1'b1;
      wait_ticks(2);
      for (int b = 0; b < NumBands; b++) begin
        read_word(b, 'h30, word);
        if (word != 0) fail("blanked samples not cleared");
        read_word(b, 'h31, word);
        if (word != 0) fail("pulses not cleared");
        param[b][2][1] = 1'b0;
        bl_count_samples[b] = 0;
        bl_count_pulses[b] = 0;
      end
      clear_event_counts();
      strobes_on = 1'b1;

      // Blanking, random codes with missing and extra strobes and DC removal
      $display("blanking, random codes");
      codes = CodesUniform;
      drop_pct = 2;
      extra_pct = 2;
      for (int b = 0; b < NumBands; b++)
      set_params(b, ctrl_word(1, 0, 0, 0, 0, 6, 0), agc_word(11, 0, 0));
      set_blanking(E1, blank_word(1, 0, 16, 5, 15), 3);
      set_blanking(E5, blank_word(1, 0, 2, 0, 0), 0);
      log_params();
      clear_event_counts();
      start_reset(2, -1);
      wait_ticks(1500);
      clear_event_counts();
      start_reset(2, -1);
      wait_ticks(1500);
      check_blank_counters("random");
      $fclose(log_fd);
      log_fd = 0;
      expect_counts("blanking", 1, 1);

      // AGC: a 10 dB step settles within 15 windows of 2^11 ticks
      $display("AGC, 10 dB step");
      for (int b = 0; b < NumBands; b++) begin
        set_params(b, ctrl_word(0, 1, 0, 0, 0, 6, 0), agc_word(11, 205, 40));
      end
      codes = CodesPlant;
      drop_pct = 0;
      extra_pct = 0;
      plant_scale = 1.0;
      start_reset(2, -1);
      wait_ticks(2048 * 30);
      agc_mean(10, gain_before);
      plant_scale = 3.1623;
      wait_mid_window();
      begin
        int trace[40];
        int settle = -1;
        for (int w = 0; w < 40; w++) begin
          trace[w] = int'(gain[E1]);
          next_mid_window();
        end
        agc_mean(20, gain_after);
        for (int w = 0; w < 40; w++) begin
          if (settle < 0 && real'(trace[w]) <= gain_after + 1.0) settle = w;
        end
        $display("AGC step: gain %.1f before, %.1f after, %0d windows to settle", gain_before,
                 gain_after, settle);
        $display("AGC step: gain word by window %p", trace);
        if (settle < 0 || settle > 15) fail("AGC did not settle within 15 windows after 10 dB");
        if (gain_before - gain_after < 11.0 || gain_before - gain_after > 15.5)
          fail("AGC step not near 10 dB / 0.75 dB");
      end

      // AGC with a CW tone 3 noise sigmas in each component
      $display("AGC, CW tone");
      tone_amp = 3.0;
      plant_scale = 1.0;
      start_reset(2, -1);
      wait_ticks(2048 * 35);
      agc_mean(20, gain_after);
      agc_band(3.0, 1.0, 205, 40, band_low, band_high);
      $display("AGC CW: gain %.2f, expected %0d to %0d", gain_after, band_low, band_high);
      if (band_high < band_low || gain_after < real'(band_low) - 0.5 ||
        gain_after > real'(band_high) + 0.5)
        fail("AGC with a CW tone off its expected gain");
      tone_amp = 0.0;

      // AGC with saturating pulses: blanked samples are not counted, so the
      // fraction is (1 - d) of the unblanked one
      $display("AGC, pulses blanked");
      // At the AGC's target about one sample in ten has a full-scale code, so
      // the trigger needs 4 of 4 to stay off the noise
      pulse_amp   = 60.0;
      pulse_width = 10.0;
      for (int b = 0; b < NumBands; b++) set_blanking(b, blank_word(1, 0, 4, 4, 15), 24);
      start_reset(2, -1);
      wait_ticks(2048 * 35);
      read_word(E1, 'h30, word);
      blank_start = word;
      agc_mean(20, gain_after);
      read_word(E1, 'h30, word);
      duty = real'(word - blank_start) / (20.0 * 2048.0);
      agc_band(0.0, 1.0 - duty, 205, 40, band_low, band_high);
      $display("AGC pulses: duty %.4f, gain %.2f, expected %0d to %0d", duty, gain_after, band_low,
               band_high);
      if (duty < 0.01 || duty > 0.2) fail("pulse duty cycle outside the planned range");
      if (band_high < band_low || gain_after < real'(band_low) - 0.5 ||
        gain_after > real'(band_high) + 0.5)
        fail("AGC with blanked pulses off its expected gain");
      set_blanking(E1, '0, 0);
      wait_ticks(2048 * 25);
      agc_mean(10, gain_after);
      $display("AGC pulses, blanking off: gain %.2f", gain_after);
      pulse_amp = 0.0;
      expect_counts("agc interference", 0, 0);

      // AGC with a trigger that fires on noise (2 of 4). Without the blanking
      // limit the gain ran to 63 with nearly every sample blanked.
      $display("AGC, trigger on noise");
      for (int limit = 0; limit <= 2; limit += 2) begin
        for (int b = 0; b < NumBands; b++) begin
          set_params(b, ctrl_word(0, 1, 0, 0, 0, 6, 0), agc_word(11, 205, 40) | (32'(limit) << 5));
          set_blanking(b, blank_word(1, 0, 4, 2, 2), 8);
        end
        start_reset(2, -1);
        wait_ticks(2048 * 40);
        noise_blanking(limit, 20, gain_before);
      end
      expect_counts("agc noise trigger", 0, 0);
    end

    // Both notches inside kg_fe against the Python model (part "notch")
    if (part == "all" || part == "notch") begin
      kg_word_t on_e1;
      kg_word_t on_e5;
      kg_word_t off;
      $display("notches");
      if (!$value$plusargs("notch_log=%s", log_name)) log_name = "notch_log.txt";
      log_fd = $fopen(log_name, "w");
      if (log_fd == 0) fail($sformatf("cannot open %s", log_name));
      notch_part = 1'b1;
      // E1: one tone at 1.5 MHz that moves 80 kHz in 30,000 samples, E5a: two
      // tones, 1.5 MHz at 5 steps and -3.1 MHz at 1 step. The second tone is
      // kept weak so that the first E5a notch can remove the 9.03 dB its
      // depth of 3 asks for and raise a convergence event.
      tone_freq = '{'{0.0625, 0.0}, '{0.0625, -0.129167}};
      tone_drift = '{'{1.1e-7, 0.0}, '{0.0, 0.0}};
      tone_level = '{'{5.0, 0.0}, '{5.0, 1.0}};
      noise_sigma = 0.8;
      codes = CodesTones;
      drop_pct = 1;
      extra_pct = 1;
      on_e1 = notch_control(1, 0, 4, 6, 10, 4, 1);
      on_e5 = notch_control(1, 0, 5, 6, 10, 3, 0);
      off = notch_control(0, 0, 4, 6, 10, 4, 0);
      for (int b = 0; b < NumBands; b++)
      set_params(b, ctrl_word(1, 0, 0, 0, 0, 10, 0), agc_word(11, 0, 0));
      param[E1][4] = on_e1;
      param[E1][5] = notch_start(0.0625 - 0.008);
      param[E1][6] = off;
      param[E1][7] = '0;
      param[E5][4] = on_e5;
      param[E5][5] = notch_start(0.0625 + 0.006);
      param[E5][6] = on_e5 | (32'd1 << 29);
      param[E5][7] = notch_start(-0.129167 - 0.006);
      log_params();
      for (int b = 0; b < NumBands; b++)
      $fwrite(
          log_fd, "W %0d 0 %0d %0d %0d %0d\n", b, param[b][4], param[b][5], param[b][6], param[b][7]
      );
      strobes_on = 1'b1;
      start_reset(2, -1);

      // Convergence, then both notches of both bands frozen while the E1 tone
      // moves on, then free again
      wait_ticks(12_000);
      set_notch_words(E1, on_e1 | 32'd2, param[E1][5], off, '0);
      set_notch_words(E5, on_e5 | 32'd2, param[E5][5], param[E5][6] | 32'd2, param[E5][7]);
      wait_ticks(4_000);
      set_notch_words(E1, on_e1, param[E1][5], off, '0);
      set_notch_words(E5, on_e5, param[E5][5], param[E5][6] & ~32'd2, param[E5][7]);
      wait_ticks(5_000);

      // The first notch off for 300 ticks and back from a new start word, and
      // the second E1 notch on the same tone
      set_notch_words(E1, off, param[E1][5], off, '0);
      set_notch_words(E5, off, param[E5][5], param[E5][6], param[E5][7]);
      wait_ticks(300);
      set_notch_words(E1, on_e1, notch_start(0.0625 + 0.004), notch_control(1, 0, 6, 7, 10, 4, 0),
                      notch_start(0.0625 + 0.02));
      set_notch_words(E5, on_e5, notch_start(0.0625 - 0.004), param[E5][6], param[E5][7]);
      wait_ticks(8_000);

      // Drain, so the status reads follow the last sample
      strobes_on = 1'b0;
      wait_ticks(3 * BlankDepth + 70);
      log_notch_status();
      $fclose(log_fd);
      log_fd = 0;
      notch_part = 1'b0;
      for (int b = 0; b < NumBands; b++) begin
        for (int w = 4; w < FeParamWords; w++) param[b][w] = 0;
        tone_level[b] = '{0.0, 0.0};
      end
      strobes_on = 1'b1;
      expect_counts("notches", 1, 1);
    end

    if (part == "all" || part == "base") begin
      // Decimator over a long run
      $display("decimator");
      for (int b = 0; b < NumBands; b++)
      set_params(b, ctrl_word(0, 0, 0, 0, 0, 6, 0), agc_word(11, 0, 0));
      codes = CodesUniform;
      drop_pct = 0;
      extra_pct = 0;
      acq_outputs = 0;
      start_reset(2, -1);
      wait_ticks(6_000_000);
      begin
        period = real'(acq_last_tick - acq_first_tick) / real'(acq_outputs - 1);
        rate = 24.0e6 / period;
        ppm = (rate / 4.092e6 - 1.0) * 1.0e6;
        $display("decimator: %0d outputs, %.4f Hz, %.4f ppm from 4.092 MHz", acq_outputs, rate,
                 ppm);
        if (acq_outputs < 1_000_000) fail("decimator produced too few outputs");
        if (ppm > 1.0 || ppm < -1.0) fail("decimator rate off by more than 1 ppm");
      end
      expect_counts("decimator", 0, 0);
    end

    if (range_violations != 0) fail($sformatf("%0d samples outside +/-7", range_violations));
    if (errors == 0) begin
      $display("PASS kg_fe_tb");
      $finish;
    end else begin
      $display("FAIL kg_fe_tb: %0d errors", errors);
      $fatal(1);
    end
  end

  // Functional coverage: front-end events of each band
  covergroup cg_fe_events with function sample (logic band, logic [1:0] kind);
    band_point: coverpoint band {
      bins e1 = {1'b0};
      bins e5a = {1'b1};
    }
    kind_point: coverpoint kind {
      bins blanked_sample = {2'd0};
      bins blank_pulse = {2'd1};
      bins notch = {2'd2};
      bins adc_saturation = {2'd3};
    }
    band_kind: cross band_point, kind_point;
  endgroup

  cg_fe_events fe_cov = new();

  always @(posedge clk) begin
    for (int b = 0; b < NumBands; b++) begin
      if (rst_n && events[b].blank) fe_cov.sample(1'(b), 2'd0);
      if (rst_n && ext_events[b].blank_pulse) fe_cov.sample(1'(b), 2'd1);
      if (rst_n && ext_events[b].notch) fe_cov.sample(1'(b), 2'd2);
      if (rst_n && events[b].adc_sat) fe_cov.sample(1'(b), 2'd3);
    end
  end

endmodule
