// Saturation-triggered pulse blanking. A sample triggers when at least
// min_count of the last window samples had an I or Q code at full scale, and
// the hold keeps blanking for hold samples after the last trigger. Samples
// pass through a delay line of Depth ticks, so a sample is blanked when any
// of itself and the pre samples after it was triggered or held, which also
// catches the leading edge of a pulse. The trigger logic of the newest sample
// runs in the cycles after it arrives, because the oldest sample needs only
// the hold bits of the samples before it.
module kg_fe_blank
  import kg_pkg::*;
#(
    parameter  int unsigned Depth    = 16,
    localparam int unsigned DepthW   = $clog2(Depth),
    localparam int unsigned CountW   = $clog2(Depth + 1),
    localparam int unsigned HoldW    = 16,
    localparam int unsigned CounterW = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enable,
    input  logic                       count_clear,
    input  logic        [  DepthW-1:0] window_m1,
    input  logic        [  CountW-1:0] min_count,
    input  logic        [  DepthW-1:0] pre,
    input  logic        [   HoldW-1:0] hold,
    input  logic                       in_new,
    input  logic signed [    AdcW-1:0] in_i,
    input  logic signed [    AdcW-1:0] in_q,
    input  logic                       in_blank,
    output logic                       out_valid,
    output logic signed [    AdcW-1:0] out_i,
    output logic signed [    AdcW-1:0] out_q,
    output logic                       out_blank,
    output logic                       out_blanked,
    output logic                       out_pulse,
    output logic        [CounterW-1:0] blanked_count,
    output logic        [CounterW-1:0] pulse_count
);

  localparam logic signed [AdcW-1:0] CodeMin = {1'b1, {(AdcW - 1) {1'b0}}};
  localparam logic signed [AdcW-1:0] CodeMax = {1'b0, {(AdcW - 1) {1'b1}}};
  localparam logic [CounterW-1:0] CounterTop = {CounterW{1'b1}};

  if (Depth != 2 ** DepthW) begin : g_bad_depth
    $error("kg_fe_blank: Depth must be a power of two");
  end

  function automatic logic full_scale(input logic signed [AdcW-1:0] code);
    full_scale = (code == CodeMin) || (code == CodeMax);
  endfunction

  // Delay line, entry 0 newest
  logic signed [AdcW-1:0] line_i[Depth];
  logic signed [AdcW-1:0] line_q[Depth];
  logic [Depth-1:0] line_blank;
  logic [Depth-1:0] line_valid;
  logic [Depth-1:0] line_hold;

  // Trigger state
  logic [Depth-1:0] sat_history;
  logic [Depth-1:0] window_mask;
  logic [CountW-1:0] sat_count;
  logic count_ready;
  logic decide;
  logic trigger;
  logic [HoldW-1:0] hold_left;
  logic held;

  // Blank decision of the oldest entry
  logic [Depth-1:0] pre_mask;
  logic stage_blank;
  logic stage_blank_last;

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
      line_blank <= '0;
    end else if (in_new) begin
      line_valid <= {line_valid[Depth-2:0], 1'b1};
      line_blank <= {line_blank[Depth-2:0], in_blank};
    end
  end

  always_ff @(posedge clk) begin
    if (in_new) begin
      line_i[0] <= in_i;
      line_q[0] <= in_q;
      for (int k = 1; k < Depth; k++) begin
        line_i[k] <= line_i[k-1];
        line_q[k] <= line_q[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger: full-scale count over the window, then the hold
  // ---------------------------------------------------------------------------

  assign window_mask = ~({Depth{1'b1}} << ({1'b0, window_m1} + (DepthW + 1)'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_history <= '0;
      count_ready <= 1'b0;
      decide <= 1'b0;
      sat_count <= '0;
    end else begin
      count_ready <= in_new;
      decide <= count_ready;
      if (in_new) begin
        sat_history <= {
          sat_history[Depth-2:0], !in_blank && (full_scale(in_i) || full_scale(in_q))
        };
      end
      if (count_ready) begin
        sat_count <= CountW'($countones(sat_history & window_mask));
      end
    end
  end

  // A min_count of zero acts as one
  assign trigger = enable && (sat_count >= min_count) && (sat_count != '0);
  assign held = trigger || (hold_left != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left <= '0;
      line_hold <= '0;
    end else if (!enable) begin
      hold_left <= '0;
      line_hold <= '0;
    end else if (in_new) begin
      line_hold <= {line_hold[Depth-2:0], 1'b0};
    end else if (decide) begin
      line_hold[0] <= held;
      if (trigger) begin
        hold_left <= hold;
      end else if (hold_left != '0) begin
        hold_left <= hold_left - HoldW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output: the oldest sample, blanked if it or one of the pre samples after
  // it is held
  // ---------------------------------------------------------------------------

  assign pre_mask = ~({Depth{1'b1}} >> ({1'b0, pre} + (DepthW + 1)'(1)));
  assign stage_blank = enable && ((line_hold & pre_mask) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_blanked <= 1'b0;
      out_pulse <= 1'b0;
      stage_blank_last <= 1'b0;
    end else begin
      out_valid   <= in_new && line_valid[Depth-1];
      out_blanked <= in_new && line_valid[Depth-1] && stage_blank;
      out_pulse   <= in_new && line_valid[Depth-1] && stage_blank && !stage_blank_last;
      if (in_new && line_valid[Depth-1]) begin
        stage_blank_last <= stage_blank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_new) begin
      out_i <= stage_blank ? '0 : line_i[Depth-1];
      out_q <= stage_blank ? '0 : line_q[Depth-1];
      out_blank <= stage_blank || line_blank[Depth-1];
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blanked_count <= '0;
      pulse_count   <= '0;
    end else if (count_clear) begin
      blanked_count <= '0;
      pulse_count   <= '0;
    end else begin
      if (out_blanked && (blanked_count != CounterTop)) begin
        blanked_count <= blanked_count + CounterW'(1);
      end
      if (out_pulse && (pulse_count != CounterTop)) begin
        pulse_count <= pulse_count + CounterW'(1);
      end
    end
  end

  // Assertions
  a_new_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_new |=> !in_new [* 3]);
  a_pulse_is_blanked :
  assert property (@(posedge clk) disable iff (!rst_n) out_pulse |-> out_blanked);
  a_blanked_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_blanked |-> out_valid && out_blank);
  a_blanked_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_blanked |-> (out_i == '0) && (out_q == '0));
  a_trigger_marks_newest :
  assert property (@(posedge clk) disable iff (!rst_n) decide && trigger |=> line_hold[0]);
  a_quiet_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(enable) |-> !out_blanked);
  a_valid_fills_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) line_valid[Depth-1] |-> (&line_valid));

endmodule
