// Prompt and noise power filters and the C/N0 estimate of kg_lock. The two
// powers are averaged over windows, and C/N0 is 10 log10((P - N) / N) plus
// 10 log10(1 / T_I), with both logarithms taken by leading one and a table.
// Nine cycles from in_valid to out_valid, or 26 when the noise average is
// first scaled for a change of T_I (16 shift-and-add steps and one more).
module kg_lock_est
  import kg_pkg::*;
  import kg_lock_table_pkg::*;
  import kg_lock_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      in_valid,
    input logic     [          63:0] power_p,
    input logic     [          63:0] power_n,
    input logic     [          63:0] p_avg,
    input logic     [          63:0] n_avg,
    input logic                      fresh,
    input logic                      rescale,
    input logic     [LockRatioW-1:0] ratio,
    input logic     [           2:0] shift,
    input logic     [           2:0] shift_n,
    input kg_band_e                  band,
    input logic     [   TiStepW-1:0] ti_step,

    output logic        out_valid,
    output logic [63:0] p_avg_new,
    output logic [63:0] n_avg_new,
    output logic [15:0] cn0
);

  localparam int unsigned PowW = 64;
  localparam int unsigned LogW = 17;
  localparam int unsigned IndexW = 6;
  localparam int unsigned MsbW = 6;
  localparam logic [15:0] DbPerLog = 16'd49321;

  typedef logic signed [PowW:0] wide_t;

  logic [8:0] valid_q;

  // Noise average times the ratio in 2^-13, saturating. Each shift-and-add
  // step adds the low half in one cycle and the high half, with the low
  // half's carry and top bit, in the next, so the high half runs a step
  // behind. The first step needs no adder and is taken on loading.
  localparam int unsigned ScaledW = PowW + LockRatioW;
  localparam int unsigned ScaledLowW = ScaledW / 2;
  localparam int unsigned ScaledHighW = ScaledW - ScaledLowW;

  logic scaling_q;
  logic scale_done_q;
  logic [3:0] scale_bit_q;
  logic [LockRatioW-1:0] ratio_bits_q;
  logic [PowW-1:0] noise_in_q;
  logic [ScaledLowW-1:0] scaled_low_q;
  logic [ScaledLowW-1:0] low_addend_q;
  logic [ScaledHighW-1:0] scaled_high_q;
  logic low_carry_q;
  logic low_top_q;
  logic high_bit_q;
  logic [PowW-1:0] noise_scaled;
  logic start;
  logic [PowW-1:0] n_avg_in;

  assign noise_scaled = (scaled_high_q[ScaledHighW-1:PowW+LockRatioFracW-ScaledLowW] != '0) ? '1
      : {scaled_high_q[PowW+LockRatioFracW-ScaledLowW-1:0], scaled_low_q[ScaledLowW-1:LockRatioFracW]};
  assign start = (in_valid && !rescale) || scale_done_q;
  assign n_avg_in = scale_done_q ? noise_scaled : n_avg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaling_q <= 1'b0;
      scale_done_q <= 1'b0;
      scale_bit_q <= '0;
      ratio_bits_q <= '0;
      noise_in_q <= '0;
      scaled_low_q <= '0;
      low_addend_q <= '0;
      scaled_high_q <= '0;
      low_carry_q <= 1'b0;
      low_top_q <= 1'b0;
      high_bit_q <= 1'b0;
    end else begin
      scale_done_q <= scaling_q && (scale_bit_q == '0);
      if (in_valid && rescale) begin
        scaling_q <= 1'b1;
        scale_bit_q <= 4'(LockRatioW - 1);
        ratio_bits_q <= {ratio[LockRatioW-2:0], 1'b0};
        noise_in_q <= n_avg;
        scaled_low_q <= ratio[LockRatioW-1] ? ScaledLowW'(n_avg) : '0;
        low_addend_q <= ratio[LockRatioW-2] ? ScaledLowW'(n_avg) : '0;
        scaled_high_q <= '0;
        low_carry_q <= 1'b0;
        low_top_q <= 1'b0;
        high_bit_q <= ratio[LockRatioW-1];
      end else if (scaling_q) begin
        // Low half of this step, while the high half finishes the last one.
        // The low addend is selected a step ahead.
        if (scale_bit_q != '0) begin
          {low_carry_q, scaled_low_q} <= (ScaledLowW + 1)'({scaled_low_q[ScaledLowW-2:0], 1'b0})
              + (ScaledLowW + 1)'(low_addend_q);
          low_addend_q <= ratio_bits_q[LockRatioW-2] ? noise_in_q[ScaledLowW-1:0] : '0;
          low_top_q <= scaled_low_q[ScaledLowW-1];
          high_bit_q <= ratio_bits_q[LockRatioW-1];
        end
        scaled_high_q <= {scaled_high_q[ScaledHighW-2:0], low_top_q}
            + (high_bit_q ? ScaledHighW'(noise_in_q[PowW-1:ScaledLowW]) : '0)
            + ScaledHighW'(low_carry_q);
        scale_bit_q <= scale_bit_q - 4'd1;
        ratio_bits_q <= {ratio_bits_q[LockRatioW-2:0], 1'b0};
        if (scale_bit_q == '0) scaling_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[7:0], start};
    end
  end

  assign out_valid = valid_q[8];

  // The noise average comes straight from the state RAM, whose read alone
  // takes most of a cycle, so it is registered before any arithmetic
  logic [PowW-1:0] n_in_q;
  logic            n_in_restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_in_q <= '0;
      n_in_restart_q <= 1'b0;
    end else if (start) begin
      n_in_q <= n_avg_in;
      n_in_restart_q <= fresh && !scale_done_q;
    end
  end

  // Window averages X + (x - X) / 2^s, the difference in one cycle and the
  // shift and sum in the next. A restart keeps x as the mean with no
  // difference. The other inputs hold until the window ends. The prompt's
  // inputs are held before the start, so its difference is formed in the
  // start cycle and shifted in a cycle of its own.
  wide_t             p_mean_q;
  wide_t             n_mean_q;
  wide_t             p_diff_q;
  wide_t             p_step_q;
  wide_t             n_diff_q;
  logic              p_restart;
  logic              n_restart;
  logic  [ PowW-1:0] p_avg_q;
  logic  [ PowW-1:0] n_avg_q;
  logic  [TiStepW:0] entry_q   [8];

  assign p_restart = fresh;
  assign n_restart = n_in_restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_mean_q <= '0;
      n_mean_q <= '0;
      p_diff_q <= '0;
      p_step_q <= '0;
      n_diff_q <= '0;
    end else begin
      if (start) begin
        p_diff_q <= p_restart ? '0 : wide_t'({1'b0, power_p}) - wide_t'({1'b0, p_avg});
      end
      if (valid_q[0]) begin
        p_mean_q <= wide_t'({1'b0, p_restart ? power_p : p_avg});
        n_mean_q <= wide_t'({1'b0, n_restart ? power_n : n_in_q});
        p_step_q <= p_diff_q >>> shift;
        n_diff_q <= n_restart ? '0 : wide_t'({1'b0, power_n}) - wide_t'({1'b0, n_in_q});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_avg_q <= '0;
      n_avg_q <= '0;
    end else if (valid_q[1]) begin
      p_avg_q <= PowW'(p_mean_q + p_step_q);
      n_avg_q <= PowW'(n_mean_q + (n_diff_q >>> shift_n));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < 8; stage++) entry_q[stage] <= '0;
    end else begin
      if (start) entry_q[0] <= {band, ti_step};
      for (int stage = 1; stage < 8; stage++) entry_q[stage] <= entry_q[stage-1];
    end
  end

  // Signal power and leading ones
  function automatic logic [MsbW-1:0] leading_one(input logic [PowW-1:0] value);
    leading_one = '0;
    for (int bit_index = 0; bit_index < PowW; bit_index++) begin
      if (value[bit_index]) leading_one = MsbW'(bit_index);
    end
  endfunction

  wide_t signal_diff_q;
  logic [PowW-1:0] noise_diff_q;
  logic [PowW-1:0] signal_q;
  logic [PowW-1:0] noise_q;
  logic valid_ratio_q;
  logic [MsbW-1:0] signal_msb_q;
  logic [MsbW-1:0] noise_msb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signal_diff_q <= '0;
      noise_diff_q  <= '0;
    end else begin
      signal_diff_q <= wide_t'({1'b0, p_avg_q}) - wide_t'({1'b0, n_avg_q});
      noise_diff_q  <= n_avg_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signal_q <= '0;
      noise_q <= '0;
      valid_ratio_q <= 1'b0;
      signal_msb_q <= '0;
      noise_msb_q <= '0;
    end else begin
      signal_q <= signal_diff_q[PowW-1:0];
      noise_q <= noise_diff_q;
      valid_ratio_q <= !signal_diff_q[PowW] && (signal_diff_q[PowW-1:0] != '0)
          && (noise_diff_q != '0);
      signal_msb_q <= leading_one(signal_diff_q[PowW-1:0]);
      noise_msb_q <= leading_one(noise_diff_q);
    end
  end

  // Normalize and look up the fraction
  function automatic logic [LogW-1:0] log2_of(input logic [PowW-1:0] value,
                                              input logic [MsbW-1:0] msb);
    log2_of = {
      1'b0,
      msb,
      kg_lock_log2_frac(IndexW'((value << (MsbW'(PowW - 1) - msb)) >> (PowW - 1 - IndexW)))
    };
  endfunction

  logic [LogW-1:0] signal_log_q;
  logic [LogW-1:0] noise_log_q;
  logic valid_log_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signal_log_q <= '0;
      noise_log_q  <= '0;
      valid_log_q  <= 1'b0;
    end else begin
      signal_log_q <= log2_of(signal_q, signal_msb_q);
      noise_log_q  <= log2_of(noise_q, noise_msb_q);
      valid_log_q  <= valid_ratio_q;
    end
  end

  // Ratio in decibels, the difference and the product in cycles of their own
  logic signed [LogW:0] log_diff_q;
  logic valid_diff_q;
  logic signed [LogW+17:0] db_product_q;
  logic valid_db_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_diff_q   <= '0;
      valid_diff_q <= 1'b0;
      db_product_q <= '0;
      valid_db_q   <= 1'b0;
    end else begin
      log_diff_q   <= $signed({1'b0, signal_log_q}) - $signed({1'b0, noise_log_q});
      valid_diff_q <= valid_log_q;
      db_product_q <= (LogW + 18)'(log_diff_q) * (LogW + 18)'($signed({1'b0, DbPerLog}));
      valid_db_q   <= valid_diff_q;
    end
  end

  logic signed [LogW+17:0] cn0_sum;

  assign cn0_sum = (db_product_q >>> 16) + (LogW + 18)'($signed(
      {1'b0, kg_lock_ti_db(entry_q[7][TiStepW], entry_q[7][TiStepW-1:0])}
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn0 <= '0;
      p_avg_new <= '0;
      n_avg_new <= '0;
    end else if (valid_q[7]) begin
      if (!valid_db_q || cn0_sum < 0) begin
        cn0 <= '0;
      end else if (cn0_sum > (LogW + 18)'(16'hFFFF)) begin
        cn0 <= 16'hFFFF;
      end else begin
        cn0 <= cn0_sum[15:0];
      end
      begin
        p_avg_new <= p_avg_q;
        n_avg_new <= n_avg_q;
      end
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid |-> !(|valid_q[7:0]) && !scaling_q && !scale_done_q);

endmodule
