// Prompt test of kg_lock for windows of the multipath tap set. Each of E, NE,
// NL and L is compared with the prompt by an average of (|X| - |P|) over the
// recent windows, scaled to the prompt's power of two and averaged with the
// code average's shift. The window fails when the code is not yet judged or
// any tap averages above the prompt.
module kg_lock_mag
  import kg_pkg::*;
  import kg_lock_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CohW-1:0] mag_e,
    input logic [CohW-1:0] mag_ne,
    input logic [CohW-1:0] mag_p,
    input logic [CohW-1:0] mag_nl,
    input logic [CohW-1:0] mag_l,
    input logic [63:0] power_p,
    input logic [63:0] p_avg,
    input logic restart_avg,

    input logic load,
    input logic restart,
    input logic hold,
    input kg_lock_mag_t word,

    input logic [3:0] shift,
    input logic judged,
    input logic cond,

    output kg_lock_mag_t word_new,
    output logic prompt_weak
);

  localparam int unsigned FracW = 13;
  localparam int unsigned DiffW = CohW + 1;
  localparam int unsigned ScaledW = DiffW + FracW;
  localparam logic signed [LockMagW-1:0] MagMax = {1'b0, {(LockMagW - 1) {1'b1}}};
  localparam logic signed [LockMagW-1:0] MagMin = {1'b1, {(LockMagW - 1) {1'b0}}};

  function automatic logic [5:0] leading_one(input logic [63:0] value);
    leading_one = '0;
    for (int bit_index = 1; bit_index < 64; bit_index++) begin
      if (value[bit_index]) leading_one = 6'(bit_index);
    end
  endfunction

  function automatic logic signed [LockMagW-1:0] clamp(input logic signed [ScaledW-1:0] value);
    if (value > ScaledW'(MagMax)) clamp = MagMax;
    else if (value < ScaledW'(MagMin)) clamp = MagMin;
    else clamp = LockMagW'(value);
  endfunction

  // Prompt scale, from the average before this window's update or from the
  // window itself when the average restarts
  logic [63:0] reference_q;
  logic [ 4:0] scale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= '0;
      scale_q <= '0;
    end else begin
      reference_q <= restart_avg ? power_p : p_avg;
      scale_q <= 5'(leading_one(reference_q) >> 1);
    end
  end

  // Tap differences against the prompt, scaled and clamped
  logic [CohW-1:0] tap_mag[4];
  logic signed [DiffW-1:0] diff_q[4];
  logic signed [ScaledW-1:0] scaled_q[4];
  logic signed [LockMagW-1:0] sample_q[4];

  assign tap_mag[0] = mag_e;
  assign tap_mag[1] = mag_ne;
  assign tap_mag[2] = mag_nl;
  assign tap_mag[3] = mag_l;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tap = 0; tap < 4; tap++) begin
        diff_q[tap]   <= '0;
        scaled_q[tap] <= '0;
        sample_q[tap] <= '0;
      end
    end else begin
      for (int tap = 0; tap < 4; tap++) begin
        diff_q[tap]   <= $signed({1'b0, tap_mag[tap]}) - $signed({1'b0, mag_p});
        scaled_q[tap] <= $signed({diff_q[tap], FracW'(0)}) >>> scale_q;
        sample_q[tap] <= clamp(scaled_q[tap]);
      end
    end
  end

  // Stored averages, taken once in the cycle the word arrives
  kg_lock_mag_t stored_q;
  logic hold_q;
  logic signed [LockMagW-1:0] stored[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
      hold_q   <= 1'b0;
    end else if (load) begin
      stored_q <= restart ? '0 : word;
      hold_q   <= hold;
    end
  end

  assign stored[0] = stored_q.e;
  assign stored[1] = stored_q.ne;
  assign stored[2] = stored_q.nl;
  assign stored[3] = stored_q.l;

  // Averaging, registered in every cycle from the held values
  logic signed [LockMagW:0] step_q[4];
  logic signed [LockMagW-1:0] average_q[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tap = 0; tap < 4; tap++) begin
        step_q[tap] <= '0;
        average_q[tap] <= '0;
      end
    end else begin
      for (int tap = 0; tap < 4; tap++) begin
        step_q[tap] <= ((LockMagW + 1)'(sample_q[tap]) - (LockMagW + 1)'(stored[tap])) >>> shift;
        average_q[tap] <= LockMagW'((LockMagW + 1)'(stored[tap]) + step_q[tap]);
      end
    end
  end

  always_comb begin
    word_new = stored_q;
    if (!hold_q) begin
      word_new.e  = average_q[0];
      word_new.ne = average_q[1];
      word_new.nl = average_q[2];
      word_new.l  = average_q[3];
    end
  end

  // Prompt test
  logic tap_above;

  always_comb begin
    tap_above = 1'b0;
    for (int tap = 0; tap < 4; tap++) begin
      if (average_q[tap] > 0) tap_above = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_weak <= 1'b0;
    end else if (cond) begin
      prompt_weak <= !judged || tap_above;
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) shift <= 4'd7);
  assert property (@(posedge clk) disable iff (!rst_n) load |=> !load);

endmodule
