// kg_lock parameter fields, decoded from the tracking parameter words
package kg_lock_pkg;
  import kg_pkg::*;

  typedef struct packed {
    logic [15:0] cn0_lock;
    logic [15:0] pli_lock;
    logic [3:0]  pli_shift;
    logic [2:0]  avg_max_shift;
    logic [7:0]  lock_windows;
    logic [15:0] slip_phase;
    logic [15:0] jump_phase;
    logic [7:0]  coast_default;
    logic [7:0]  pullin_limit;
    logic [7:0]  side_windows;
    logic [3:0]  side_margin;
    logic [15:0] stepup_margin;
    logic [7:0]  stepup_windows;
    logic [3:0]  stress_windows;
    logic [3:0]  fade_windows;
    logic [15:0] stress_phase;
    logic [7:0]  retry_windows;
    logic [7:0]  fll_lock;
    logic [15:0] quiet_snr;
    logic [15:0] fll_snr;
  } kg_lock_param_t;

  localparam int unsigned LockMsW = 16;
  localparam int unsigned LockCountW = 4;
  localparam int unsigned LockRetryW = 8;
  localparam int unsigned LockHoldW = 4;
  localparam int unsigned LockLevelW = 4;

  // Fade test of one window SNR level (generated table kg_lock_fade)
  typedef struct packed {
    logic [2:0] shift;
    logic [3:0] run;
    logic signed [15:0] snr;
  } kg_lock_fade_t;

  localparam logic signed [15:0] LockFadeNone = 16'sh7FFF;

  // Coast exit of one window SNR level (generated table kg_lock_exit)
  typedef struct packed {
    logic [7:0] dwell;
    logic restart;
    logic [3:0] run;
    logic signed [15:0] snr;
    logic signed [15:0] snr_down;
  } kg_lock_exit_t;

  // Counter words of the state RAM, words 2 and 3 of a channel
  typedef struct packed {
    logic [TiStepW-1:0] last_ti;
    logic [LockCountW-1:0] step_count;
    logic side_early;
    logic [LockCountW-1:0] side_count;
    logic [LockCountW-1:0] lock_count;
    logic [LockMsW-1:0] state_ms;
    logic signed [15:0] prev_phase;
    logic signed [15:0] pli;
  } kg_lock_misc_a_t;

  typedef struct packed {
    logic [1:0] reserved;
    logic descended;
    kg_tap_set_e last_set;
    logic [7:0] entry_count;
    logic handover;
    logic signed [15:0] pli_sin;
    logic fll_done;
    logic climbed;
    logic [LockHoldW-1:0] sat_hold;
    logic [LockHoldW-1:0] coast_hold;
    logic [LockCountW-1:0] shift_count;
    logic [LockLevelW-1:0] level_hold;
    logic [LockCountW-1:0] avg_count;
    logic prev_valid;
    logic [LockRetryW-1:0] retry_count;
    logic [LockCountW-1:0] stress_count;
  } kg_lock_misc_b_t;

  // Slip word of the state RAM, word 4 of a channel: the averaged phasor in
  // 2^-13 per unit, the short phasor in 2^-10 and its turn in sixteenths
  localparam int unsigned LockPhasorW = 15;
  localparam int unsigned LockShortW = 12;
  localparam int unsigned LockTurnW = 6;
  localparam logic signed [LockTurnW-1:0] LockTurnSlip = 6'sd12;
  localparam logic signed [LockTurnW-1:0] LockTurnDoubt = 6'sd4;

  typedef struct packed {
    logic [2:0] reserved;
    logic signed [LockTurnW-1:0] turn;
    logic signed [LockShortW-1:0] short_re;
    logic signed [LockShortW-1:0] short_im;
    logic phase_out;
    logic signed [LockPhasorW-1:0] phasor_re;
    logic signed [LockPhasorW-1:0] phasor_im;
  } kg_lock_misc_c_t;

  // Settle word of the state RAM, word 5 of a channel: recent averages of the
  // code discriminator in 2^-20 chip and of the phase error in 2^-24 cycle,
  // and the number of windows since the fresh start
  localparam int unsigned LockAvgW = 24;
  localparam int unsigned LockSpanW = 8;

  typedef struct packed {
    logic [7:0] reserved;
    logic [LockSpanW-1:0] span;
    logic signed [LockAvgW-1:0] code_avg;
    logic signed [LockAvgW-1:0] phase_avg;
  } kg_lock_misc_d_t;

  // Magnitude word of the state RAM, word 7 of a channel: averages of each
  // multipath-set tap against the prompt, (|X| - |P|) in 2^-13 of the
  // prompt's power-of-two scale
  localparam int unsigned LockMagW = 16;

  typedef struct packed {
    logic signed [LockMagW-1:0] l;
    logic signed [LockMagW-1:0] nl;
    logic signed [LockMagW-1:0] ne;
    logic signed [LockMagW-1:0] e;
  } kg_lock_mag_t;

  // Block word of the state RAM, word 6 of a channel: the squared-phasor sums
  // of the low-SNR E5a FLL in 2^-4 per unit, the windows in the current
  // block, the blocks of the current stage and the stage
  localparam int unsigned LockBlockW = 10;
  localparam int unsigned LockStageW = 2;

  typedef struct packed {
    logic [9:0] reserved;
    logic [LockStageW-1:0] stage;
    logic [6:0] blocks;
    logic [4:0] count;
    logic signed [LockBlockW-1:0] prev_re;
    logic signed [LockBlockW-1:0] prev_im;
    logic signed [LockBlockW-1:0] sum_re;
    logic signed [LockBlockW-1:0] sum_im;
  } kg_lock_misc_e_t;

  // Averaging shifts of one T_I step, 2^S windows near 1 / (2 B_N T_I) of
  // the step's own loop, for the code at 5 Hz (3.33 Hz at 60 ms)
  function automatic logic [3:0] kg_lock_code_shift(input kg_band_e band,
                                                    input logic [TiStepW-1:0] step);
    logic [3:0] e1_shift [8];
    logic [3:0] e5a_shift[8];
    e1_shift = '{4'd5, 4'd5, 4'd3, 4'd2, 4'd1, 4'd1, 4'd0, 4'd0};
    e5a_shift = '{4'd7, 4'd5, 4'd3, 4'd2, 4'd1, 4'd1, 4'd0, 4'd0};
    kg_lock_code_shift = (band == BandE1) ? e1_shift[step] : e5a_shift[step];
  endfunction

  // Window length of a T_I step as log2 of its milliseconds, rounded
  function automatic logic [2:0] kg_lock_window_log(input kg_band_e band,
                                                    input logic [TiStepW-1:0] step);
    logic [2:0] e1_log [8];
    logic [2:0] e5a_log[8];
    e1_log = '{3'd2, 3'd2, 3'd4, 3'd4, 3'd5, 3'd6, 3'd6, 3'd7};
    e5a_log = '{3'd0, 3'd2, 3'd3, 3'd4, 3'd5, 3'd6, 3'd6, 3'd7};
    kg_lock_window_log = (band == BandE1) ? e1_log[step] : e5a_log[step];
  endfunction

  // Code shift floor and code limit at a window SNR level (2 dB a level from
  // level 1 at -2 dB), from the model of dv/scripts/verdict_limits.py. The
  // limit is the least mean discriminator reading of a code 0.0625 to 0.3 chip
  // off, since a normalized discriminator loses gain as the SNR falls and the
  // BOC(1,1) one is steeper near zero. The floor is the shift at which the
  // average's noise is a quarter of that, at most 7, and where 7 is not
  // enough the limit rises to four times the noise instead.
  function automatic logic [3:0] kg_lock_code_floor(input kg_band_e band,
                                                    input logic [LockLevelW-1:0] level);
    logic [3:0] e1_floor [16];
    logic [3:0] e5a_floor[16];
    e1_floor = '{
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd6,
        4'd5,
        4'd4,
        4'd3,
        4'd2,
        4'd1,
        4'd1,
        4'd0
    };
    e5a_floor = '{
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd7,
        4'd6,
        4'd6,
        4'd5,
        4'd4,
        4'd4,
        4'd3,
        4'd2,
        4'd2,
        4'd1
    };
    kg_lock_code_floor = (band == BandE1) ? e1_floor[level] : e5a_floor[level];
  endfunction

  // Code limit in 2^-20 chip
  function automatic logic signed [LockAvgW-1:0] kg_lock_code_limit(
      input kg_band_e band, input logic [LockLevelW-1:0] level);
    logic [LockAvgW-1:0] e1_limit [16];
    logic [LockAvgW-1:0] e5a_limit[16];
    e1_limit = '{
        24'd51775,
        24'd52164,
        24'd52011,
        24'd51401,
        24'd50580,
        24'd49466,
        24'd47024,
        24'd54096,
        24'd70283,
        24'd87945,
        24'd103634,
        24'd117440,
        24'd128336,
        24'd127321,
        24'd122648,
        24'd119019
    };
    e5a_limit = '{
        24'd49313,
        24'd49023,
        24'd48987,
        24'd48497,
        24'd47462,
        24'd45614,
        24'd45836,
        24'd53610,
        24'd59087,
        24'd62863,
        24'd64202,
        24'd64161,
        24'd64617,
        24'd65307,
        24'd65246,
        24'd65656
    };
    kg_lock_code_limit = (band == BandE1) ? e1_limit[level] : e5a_limit[level];
  endfunction

  // and for the carrier at 10 Hz (8, 6 and 5 Hz from 60 ms)
  function automatic logic [3:0] kg_lock_phase_shift(input kg_band_e band,
                                                     input logic [TiStepW-1:0] step);
    logic [3:0] e1_shift [8];
    logic [3:0] e5a_shift[8];
    e1_shift = '{4'd3, 4'd3, 4'd1, 4'd1, 4'd0, 4'd0, 4'd0, 4'd0};
    e5a_shift = '{4'd5, 4'd3, 4'd2, 4'd1, 4'd0, 4'd0, 4'd0, 4'd0};
    kg_lock_phase_shift = (band == BandE1) ? e1_shift[step] : e5a_shift[step];
  endfunction

  // Noise power ratio of adjacent T_I steps, epochs(new) / epochs(old) in
  // 2^-13, with bit 16 set when the pair is adjacent or equal
  localparam int unsigned LockRatioW = 16;
  localparam int unsigned LockRatioFracW = 13;

  function automatic logic [LockRatioW:0] kg_lock_noise_ratio(
      input kg_band_e band, input logic [TiStepW-1:0] from_step, input logic [TiStepW-1:0] to_step);
    unique case ({
      band, from_step, to_step
    })
      {1'b0, 3'd0, 3'd1} : kg_lock_noise_ratio = {1'b1, 16'd8192};
      {1'b0, 3'd1, 3'd0} : kg_lock_noise_ratio = {1'b1, 16'd8192};
      {1'b0, 3'd1, 3'd2} : kg_lock_noise_ratio = {1'b1, 16'd24576};
      {1'b0, 3'd2, 3'd1} : kg_lock_noise_ratio = {1'b1, 16'd2731};
      {1'b0, 3'd2, 3'd3} : kg_lock_noise_ratio = {1'b1, 16'd13653};
      {1'b0, 3'd3, 3'd2} : kg_lock_noise_ratio = {1'b1, 16'd4915};
      {1'b0, 3'd3, 3'd4} : kg_lock_noise_ratio = {1'b1, 16'd16384};
      {1'b0, 3'd4, 3'd3} : kg_lock_noise_ratio = {1'b1, 16'd4096};
      {1'b0, 3'd4, 3'd5} : kg_lock_noise_ratio = {1'b1, 16'd12288};
      {1'b0, 3'd5, 3'd4} : kg_lock_noise_ratio = {1'b1, 16'd5461};
      {1'b0, 3'd5, 3'd6} : kg_lock_noise_ratio = {1'b1, 16'd10923};
      {1'b0, 3'd6, 3'd5} : kg_lock_noise_ratio = {1'b1, 16'd6144};
      {1'b0, 3'd6, 3'd7} : kg_lock_noise_ratio = {1'b1, 16'd10240};
      {1'b0, 3'd7, 3'd6} : kg_lock_noise_ratio = {1'b1, 16'd6554};
      {1'b1, 3'd0, 3'd1} : kg_lock_noise_ratio = {1'b1, 16'd32768};
      {1'b1, 3'd1, 3'd0} : kg_lock_noise_ratio = {1'b1, 16'd2048};
      {1'b1, 3'd1, 3'd2} : kg_lock_noise_ratio = {1'b1, 16'd20480};
      {1'b1, 3'd2, 3'd1} : kg_lock_noise_ratio = {1'b1, 16'd3277};
      {1'b1, 3'd2, 3'd3} : kg_lock_noise_ratio = {1'b1, 16'd16384};
      {1'b1, 3'd3, 3'd2} : kg_lock_noise_ratio = {1'b1, 16'd4096};
      {1'b1, 3'd3, 3'd4} : kg_lock_noise_ratio = {1'b1, 16'd16384};
      {1'b1, 3'd4, 3'd3} : kg_lock_noise_ratio = {1'b1, 16'd4096};
      {1'b1, 3'd4, 3'd5} : kg_lock_noise_ratio = {1'b1, 16'd12288};
      {1'b1, 3'd5, 3'd4} : kg_lock_noise_ratio = {1'b1, 16'd5461};
      {1'b1, 3'd5, 3'd6} : kg_lock_noise_ratio = {1'b1, 16'd10923};
      {1'b1, 3'd6, 3'd5} : kg_lock_noise_ratio = {1'b1, 16'd6144};
      {1'b1, 3'd6, 3'd7} : kg_lock_noise_ratio = {1'b1, 16'd10240};
      {1'b1, 3'd7, 3'd6} : kg_lock_noise_ratio = {1'b1, 16'd6554};
      default: begin
        kg_lock_noise_ratio = (from_step == to_step) ? {1'b1, 16'd8192} : '0;
      end
    endcase
  endfunction

  localparam logic signed [LockPhasorW-1:0] LockPhasorOne = 15'sd8192;

  // One more halving of the slip phasor for every 3 dB of window SNR below
  // 12 dB, up to six, which keeps a false slip below 1e-4 per window
  function automatic logic [2:0] kg_lock_phasor_shift(input logic signed [17:0] snr);
    logic [2:0] steps;
    steps = '0;
    for (int knee = 0; knee < 6; knee++) begin
      if (snr < $signed(18'(3072 - knee * 768))) steps = steps + 3'd1;
    end
    kg_lock_phasor_shift = steps;
  endfunction

  // Average update, X + (u/2 - X) / 2^s with the unit value u in 2^-14
  function automatic logic signed [LockPhasorW-1:0] kg_lock_phasor_step(
      input logic signed [LockPhasorW-1:0] average, input logic signed [15:0] unit,
      input logic [2:0] shift);
    logic signed [16:0] diff;
    diff = 17'(unit >>> 1) - 17'(average);
    kg_lock_phasor_step = LockPhasorW'(17'(average) + (diff >>> shift));
  endfunction

  // Angle of the phasor beyond 60 degrees: negative real part, or sqrt(3)
  // times it below the imaginary magnitude (sqrt(3) as 1 + 1/2 + 1/4 - 1/64
  // - 1/256, 0.1% low)
  function automatic logic kg_lock_phasor_out(input logic signed [LockPhasorW-1:0] re,
                                              input logic signed [LockPhasorW-1:0] im);
    logic [LockPhasorW+1:0] scaled;
    logic [LockPhasorW-1:0] im_mag;
    scaled = (LockPhasorW + 2)'(re) + (LockPhasorW + 2)'(re >>> 1) + (LockPhasorW + 2)'(re >>> 2)
        - (LockPhasorW + 2)'(re >>> 6) - (LockPhasorW + 2)'(re >>> 8);
    im_mag = im[LockPhasorW-1] ? LockPhasorW'(-im) : LockPhasorW'(im);
    kg_lock_phasor_out = re[LockPhasorW-1] || (scaled < (LockPhasorW + 2)'(im_mag));
  endfunction

  // Short phasor update, X + (u/16 - X) / 2^s with u in 2^-14
  function automatic logic signed [LockShortW-1:0] kg_lock_short_step(
      input logic signed [LockShortW-1:0] average, input logic signed [15:0] unit,
      input logic [2:0] shift);
    logic signed [13:0] diff;
    diff = 14'(unit >>> 4) - 14'(average);
    kg_lock_short_step = LockShortW'(14'(average) + (diff >>> shift));
  endfunction

  // Sector of a phasor in sixteenths of a turn, counterclockwise from the
  // positive real axis. The octant comes from the signs and the larger part,
  // its half from the smaller part against tan(22.5 deg) of the larger, with
  // tan(22.5 deg) as 1/4 + 1/8 + 1/32 + 1/128 (0.03% low).
  function automatic logic [3:0] kg_lock_sector(input logic signed [LockShortW-1:0] re,
                                                input logic signed [LockShortW-1:0] im);
    logic [1:0] quadrant;
    logic [2:0] octant;
    logic [LockShortW-1:0] re_mag;
    logic [LockShortW-1:0] im_mag;
    logic [LockShortW-1:0] minor_mag;
    logic [LockShortW-1:0] major_mag;
    logic [LockShortW-1:0] major_tan;
    quadrant = {im[LockShortW-1], re[LockShortW-1] ^ im[LockShortW-1]};
    re_mag = re[LockShortW-1] ? LockShortW'(-re) : LockShortW'(re);
    im_mag = im[LockShortW-1] ? LockShortW'(-im) : LockShortW'(im);
    octant = {quadrant, quadrant[0] ? (re_mag > im_mag) : (im_mag > re_mag)};
    minor_mag = (re_mag > im_mag) ? im_mag : re_mag;
    major_mag = (re_mag > im_mag) ? re_mag : im_mag;
    major_tan = (major_mag >> 2) + (major_mag >> 3) + (major_mag >> 5) + (major_mag >> 7);
    kg_lock_sector = {octant, (minor_mag > major_tan) ^ octant[0]};
  endfunction

  // A zero field selects its default
  function automatic logic [15:0] kg_lock_pick(input logic [15:0] value,
                                               input logic [15:0] default_value);
    kg_lock_pick = (value != '0) ? value : default_value;
  endfunction

  // Reserved bits are not passed in
  function automatic kg_lock_param_t kg_lock_decode(
      input logic [15:0] word0_low, input logic [22:0] word1_low, input logic [7:0] word1_high,
      input kg_word_t word2, input logic [27:0] word3, input kg_word_t word4, input kg_word_t word5,
      input kg_word_t word7);
    kg_lock_param_t p;
    p.cn0_lock = kg_lock_pick(word0_low, 16'd5120);
    p.pli_lock = kg_lock_pick(word1_low[15:0], 16'd3277);
    p.pli_shift = 4'(kg_lock_pick(16'(word1_low[19:16]), 16'd3));
    p.avg_max_shift = 3'(kg_lock_pick(16'(word1_low[22:20]), 16'd6));
    p.lock_windows = 8'(kg_lock_pick(16'(word1_high), 16'd8));
    p.slip_phase = kg_lock_pick(word2[15:0], 16'd10923);
    p.jump_phase = kg_lock_pick(word2[31:16], 16'd8192);
    p.coast_default = 8'(kg_lock_pick(16'(word3[7:0]), 16'd100));
    p.pullin_limit = 8'(kg_lock_pick(16'(word3[15:8]), 16'd50));
    p.side_windows = 8'(kg_lock_pick(16'(word3[23:16]), 16'd8));
    p.side_margin = 4'(kg_lock_pick(16'(word3[27:24]), 16'd3));
    p.stepup_margin = kg_lock_pick(word4[15:0], 16'd768);
    p.stepup_windows = 8'(kg_lock_pick(16'(word4[23:16]), 16'd3));
    p.stress_windows = 4'(kg_lock_pick(16'(word4[27:24]), 16'd3));
    p.fade_windows = 4'(kg_lock_pick(16'(word4[31:28]), 16'd1));
    p.stress_phase = kg_lock_pick(word5[15:0], 16'd8192);
    p.retry_windows = 8'(kg_lock_pick(16'(word5[23:16]), 16'd250));
    p.fll_lock = 8'(kg_lock_pick(16'(word5[31:24]), 16'd179));
    p.quiet_snr = kg_lock_pick(word7[15:0], 16'd3328);
    p.fll_snr = kg_lock_pick(word7[31:16], 16'd3840);
    kg_lock_decode = p;
  endfunction

  // Apply tick of a tap-set command after the window's end: the running
  // window's length less half an epoch, (L - 1/2) E, in ticks
  function automatic logic [TickW-1:0] kg_lock_tap_set_lead(input kg_band_e band,
                                                            input logic [TiStepW-1:0] step);
    logic [TickW-1:0] e1_lead [8];
    logic [TickW-1:0] e5a_lead[8];
    e1_lead = '{
        32'd48_000,
        32'd48_000,
        32'd240_000,
        32'd432_000,
        32'd912_000,
        32'd1_392_000,
        32'd1_872_000,
        32'd2_352_000
    };
    e5a_lead = '{
        32'd12_000,
        32'd84_000,
        32'd228_000,
        32'd468_000,
        32'd948_000,
        32'd1_428_000,
        32'd1_908_000,
        32'd2_388_000
    };
    kg_lock_tap_set_lead = (band == BandE1) ? e1_lead[step] : e5a_lead[step];
  endfunction

endpackage
