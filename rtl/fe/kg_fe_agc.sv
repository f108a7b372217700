// Automatic gain control. Over a window of 2^W ticks it counts the I and Q
// codes at full scale (-8 or +7), scales the count to a fraction of the
// window's components in 2^-12, and steps the gain word down by one when the
// fraction is above target plus tolerance and up by one when it is below
// target minus tolerance. Blanked samples leave the full-scale count, so a
// trigger that fires on noise would pull the gain up without end. We count
// the blanked ticks too: above the blanking limit the gain steps down, and
// above half of it the gain never steps up. Manual mode drives the gain word
// from its field.
module kg_fe_agc
  import kg_pkg::*;
#(
    localparam int unsigned WindowLogW = 5,
    localparam int unsigned FracW      = 12,
    localparam int unsigned TolW       = 8,
    localparam int unsigned LimitW     = 3,
    localparam int unsigned MaxLog     = 24,
    localparam int unsigned CountW     = MaxLog + 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         enable,
    input  logic                         manual,
    input  logic        [     GainW-1:0] manual_gain,
    input  logic        [WindowLogW-1:0] window_log2,
    input  logic        [     FracW-1:0] target,
    input  logic        [      TolW-1:0] tolerance,
    input  logic        [    LimitW-1:0] blank_limit,
    input  logic                         in_new,
    input  logic signed [      AdcW-1:0] in_i,
    input  logic signed [      AdcW-1:0] in_q,
    input  logic                         in_blank,
    input  logic                         in_blanked,
    output logic        [     GainW-1:0] gain,
    output logic        [    CountW-1:0] last_count
);

  localparam logic [GainW-1:0] GainReset = GainW'(32);
  localparam logic [GainW-1:0] GainTop = {GainW{1'b1}};
  localparam logic [WindowLogW-1:0] MinLog = WindowLogW'(FracW - 1);
  localparam logic [WindowLogW-1:0] TopLog = WindowLogW'(MaxLog);
  localparam logic signed [AdcW-1:0] CodeMin = {1'b1, {(AdcW - 1) {1'b0}}};
  localparam logic signed [AdcW-1:0] CodeMax = {1'b0, {(AdcW - 1) {1'b1}}};

  function automatic logic full_scale(input logic signed [AdcW-1:0] code);
    full_scale = (code == CodeMin) || (code == CodeMax);
  endfunction

  logic [WindowLogW-1:0] log_used;
  logic [MaxLog-1:0] window_mask;
  logic [MaxLog-1:0] tick_count;
  logic [CountW-1:0] count;
  logic [MaxLog:0] blanked;
  logic [MaxLog:0] last_blanked;
  logic [MaxLog:0] blanked_high;
  logic [MaxLog:0] blanked_half;
  logic over_limit;
  logic over_half;
  logic [1:0] hits;
  logic window_end;
  logic scale_pending;
  logic decide_pending;
  logic [CountW-1:0] scaled;
  logic [FracW:0] limit_high;
  logic [FracW:0] limit_low;
  logic low_exists;
  logic too_high;
  logic too_low;

  // Window length, clamped to 2^11 .. 2^24 ticks
  always_comb begin
    if (window_log2 < MinLog) begin
      log_used = MinLog;
    end else if (window_log2 > TopLog) begin
      log_used = TopLog;
    end else begin
      log_used = window_log2;
    end
  end

  assign window_mask = ~({MaxLog{1'b1}} << log_used);
  assign window_end = (tick_count & window_mask) == window_mask;
  assign hits = {1'b0, !in_blank && full_scale(in_i)} + {1'b0, !in_blank && full_scale(in_q)};

  // Full-scale count per window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= '0;
      count <= '0;
      last_count <= '0;
      blanked <= '0;
      last_blanked <= '0;
      scale_pending <= 1'b0;
    end else begin
      scale_pending <= in_new && window_end;
      if (in_new) begin
        tick_count <= tick_count + MaxLog'(1);
        if (window_end) begin
          last_count <= count + CountW'(hits);
          last_blanked <= blanked + (MaxLog + 1)'(in_blanked);
          count <= '0;
          blanked <= '0;
        end else begin
          count   <= count + CountW'(hits);
          blanked <= blanked + (MaxLog + 1)'(in_blanked);
        end
      end
    end
  end

  // Blanking limit of 2^-(1 + blank_limit) of the window, and half of it
  assign blanked_high = (MaxLog + 1)'(1) << (log_used - WindowLogW'(1) - WindowLogW'(blank_limit));
  assign blanked_half = blanked_high >> 1;

  // Fraction of the window in 2^-12, blanked ticks against the limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_pending <= 1'b0;
      scaled <= '0;
      over_limit <= 1'b0;
      over_half <= 1'b0;
    end else begin
      decide_pending <= scale_pending;
      if (scale_pending) begin
        scaled <= last_count >> (log_used - MinLog);
        over_limit <= last_blanked > blanked_high;
        over_half <= last_blanked > blanked_half;
      end
    end
  end

  // Gain step
  assign limit_high = {1'b0, target} + (FracW + 1)'(tolerance);
  assign low_exists = target >= FracW'(tolerance);
  assign limit_low = {1'b0, target} - (FracW + 1)'(tolerance);
  assign too_high = scaled > CountW'(limit_high);
  assign too_low = low_exists && (scaled < CountW'(limit_low));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain <= GainReset;
    end else if (manual) begin
      gain <= manual_gain;
    end else if (enable && decide_pending) begin
      if ((over_limit || too_high) && (gain != '0)) begin
        gain <= gain - GainW'(1);
      end else if (too_low && !over_half && (gain != GainTop)) begin
        gain <= gain + GainW'(1);
      end
    end
  end

  // Assertions
  a_step_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) !manual && !$past(
      manual
  ) && $changed(
      gain
  ) |-> (gain == $past(
      gain
  ) + GainW'(1)) || (gain == $past(
      gain
  ) - GainW'(1)));
  a_no_rise_over_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !manual && !$past(
      manual
  ) && $past(
      over_half
  ) && $past(
      decide_pending
  ) |-> gain <= $past(
      gain
  ));
  a_step_once_per_window :
  assert property (@(posedge clk) disable iff (!rst_n) !manual && !$past(
      manual
  ) && $changed(
      gain
  ) |-> $past(
      decide_pending
  ));

endmodule
