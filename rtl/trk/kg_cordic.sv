// Pipelined CORDIC of kg_disc. Each of the 16 micro-rotations takes two
// register stages: the first adds the low halves of x, y and z and keeps the
// carries, the second adds the high halves. An operation can start in every
// cycle and its result is in the outputs Latency cycles later, held until the
// next result. Vectoring mode drives y to zero and accumulates the angle in
// 2^-20 cycle. Linear mode divides y by x (x > 0, |y/x| < 2) and accumulates
// the quotient in 2^-20.
module kg_cordic #(
    parameter int unsigned Width   = 37,
    parameter int unsigned AngleW  = 22,
    parameter int unsigned Latency = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                     start,
    input logic                     linear,
    input logic signed [ Width-1:0] x_in,
    input logic signed [ Width-1:0] y_in,
    input logic signed [AngleW-1:0] z_in,

    output logic                     done,
    output logic signed [ Width-1:0] x_out,
    output logic signed [ Width-1:0] y_out,
    output logic signed [AngleW-1:0] z_out
);

  localparam int unsigned Steps = 16;
  localparam int unsigned LowW = (Width + 1) / 2;
  localparam int unsigned HighW = Width - LowW;
  localparam int unsigned AngleLowW = (AngleW + 1) / 2;
  localparam int unsigned AngleHighW = AngleW - AngleLowW;

  // atan(2^-i) in 2^-20 cycle
  localparam int AtanTable[Steps] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

  typedef struct packed {
    logic signed [Width-1:0]  x;
    logic signed [Width-1:0]  y;
    logic signed [AngleW-1:0] z;
  } vec_t;

  // Operands of one micro-rotation. A subtraction adds the inverted operand
  // and a carry, so no negation sits ahead of the low halves.
  typedef struct packed {
    logic [Width-1:0]  x_op;
    logic [Width-1:0]  y_op;
    logic [AngleW-1:0] z_op;
  } step_t;

  // Low halves added, with the carries into the high halves. The high
  // stage takes its direction again from the sign of y, which is in y_high.
  typedef struct packed {
    logic [HighW-1:0]      x_high;
    logic [HighW-1:0]      y_high;
    logic [AngleHighW-1:0] z_high;
    logic                  x_carry;
    logic                  y_carry;
    logic                  z_carry;
    logic [LowW-1:0]       x_low;
    logic [LowW-1:0]       y_low;
    logic [AngleLowW-1:0]  z_low;
  } half_t;

  // Micro-rotation i turns down while y is not negative
  function automatic step_t step_of(input logic signed [Width-1:0] x,
                                    input logic signed [Width-1:0] y, input logic linear_mode,
                                    input int unsigned i);
    logic signed [Width-1:0] x_shift;
    logic signed [Width-1:0] y_shift;
    logic [AngleW-1:0] angle;
    logic down;
    step_t step;
    x_shift = x >>> i;
    y_shift = y >>> i;
    angle = linear_mode ? AngleW'(1 << (20 - i)) : AngleW'(AtanTable[i]);
    down = !y[Width-1];
    step.x_op = linear_mode ? '0 : (down ? y_shift : ~y_shift);
    step.y_op = down ? ~x_shift : x_shift;
    step.z_op = down ? angle : ~angle;
    return step;
  endfunction

  function automatic half_t add_low(input vec_t v, input logic linear_mode, input int unsigned i);
    half_t half;
    step_t step;
    logic  down;
    step = step_of(v.x, v.y, linear_mode, i);
    down = !v.y[Width-1];
    {half.x_carry, half.x_low} = (LowW + 1)'(v.x[LowW-1:0]) + (LowW + 1)'(step.x_op[LowW-1:0])
        + (LowW + 1)'(!linear_mode && !down);
    {half.y_carry, half.y_low} = (LowW + 1)'(v.y[LowW-1:0]) + (LowW + 1)'(step.y_op[LowW-1:0])
        + (LowW + 1)'(down);
    {half.z_carry, half.z_low} = (AngleLowW + 1)'(v.z[AngleLowW-1:0])
        + (AngleLowW + 1)'(step.z_op[AngleLowW-1:0]) + (AngleLowW + 1)'(!down);
    half.x_high = v.x[Width-1:LowW];
    half.y_high = v.y[Width-1:LowW];
    half.z_high = v.z[AngleW-1:AngleLowW];
    return half;
  endfunction

  // The high bits of the shifted operands depend on the high halves alone
  function automatic vec_t add_high(input half_t half, input logic linear_mode,
                                    input int unsigned i);
    step_t step;
    vec_t  v;
    step = step_of({half.x_high, LowW'(0)}, {half.y_high, LowW'(0)}, linear_mode, i);
    v.x  = {half.x_high + step.x_op[Width-1:LowW] + HighW'(half.x_carry), half.x_low};
    v.y  = {half.y_high + step.y_op[Width-1:LowW] + HighW'(half.y_carry), half.y_low};
    v.z  = {half.z_high + step.z_op[AngleW-1:AngleLowW] + AngleHighW'(half.z_carry), half.z_low};
    return v;
  endfunction

  logic [Latency-1:0] valid_q;
  half_t half_q[Steps];
  vec_t vec_q[Steps];
  logic linear_low_q[Steps];
  logic linear_q[Steps];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], start};
    end
  end

  for (genvar i = 0; i < Steps; i++) begin : g_step
    logic low_valid;
    logic low_linear;
    vec_t low_in;

    if (i == 0) begin : g_first
      assign low_valid = start;
      assign low_linear = linear;
      assign low_in = '{x: x_in, y: y_in, z: z_in};
    end else begin : g_next
      assign low_valid = valid_q[2*i-1];
      assign low_linear = linear_q[i-1];
      assign low_in = vec_q[i-1];
    end

    // Low halves
    always_ff @(posedge clk) begin
      if (low_valid) begin
        half_q[i] <= add_low(low_in, low_linear, i);
        linear_low_q[i] <= low_linear;
      end
    end

    // High halves
    always_ff @(posedge clk) begin
      if (valid_q[2*i]) begin
        vec_q[i] <= add_high(half_q[i], linear_low_q[i], i);
        linear_q[i] <= linear_low_q[i];
      end
    end
  end

  assign done  = valid_q[Latency-1];
  assign x_out = vec_q[Steps-1].x;
  assign y_out = vec_q[Steps-1].y;
  assign z_out = vec_q[Steps-1].z;

  // Assertions
  a_done_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##Latency done);

  initial begin
    assert (Latency == 2 * Steps)
    else $fatal(1, "Latency must be two cycles per micro-rotation");
  end

endmodule
