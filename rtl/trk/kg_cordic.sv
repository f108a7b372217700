// Pipelined CORDIC of kg_disc. The 16 micro-rotations are spread over Stages
// register stages with fixed shifts, so an operation can start in every cycle
// and its result is in the outputs Stages cycles later, held until the next
// result. Vectoring mode drives y to zero and accumulates the angle in 2^-20
// cycle. Linear mode divides y by x (x > 0, |y/x| < 2) and accumulates the
// quotient in 2^-20.
module kg_cordic #(
    parameter int unsigned Width  = 37,
    parameter int unsigned AngleW = 22,
    parameter int unsigned Stages = 8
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
  localparam int unsigned StepsPerStage = Steps / Stages;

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

  function automatic vec_t micro_rotate(input vec_t v, input logic linear_mode,
                                        input int unsigned step);
    vec_t next;
    logic signed [Width-1:0] x_shift;
    logic signed [Width-1:0] y_shift;
    logic signed [AngleW-1:0] angle;
    x_shift = v.x >>> step;
    y_shift = v.y >>> step;
    angle = linear_mode ? AngleW'(1 << (20 - step)) : AngleW'(AtanTable[step]);
    next = v;
    if (!v.y[Width-1]) begin
      if (!linear_mode) next.x = v.x + y_shift;
      next.y = v.y - x_shift;
      next.z = v.z + angle;
    end else begin
      if (!linear_mode) next.x = v.x - y_shift;
      next.y = v.y + x_shift;
      next.z = v.z - angle;
    end
    return next;
  endfunction

  logic [Stages-1:0] valid_q;
  vec_t vec_q[Stages];
  logic linear_q[Stages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start};
    end
  end

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    logic stage_valid;
    logic stage_linear;
    vec_t stage_in;
    vec_t stage_out;

    if (s == 0) begin : g_first
      assign stage_valid = start;
      assign stage_linear = linear;
      assign stage_in = '{x: x_in, y: y_in, z: z_in};
    end else begin : g_next
      assign stage_valid = valid_q[s-1];
      assign stage_linear = linear_q[s-1];
      assign stage_in = vec_q[s-1];
    end

    // Shifts are constants within a stage
    always_comb begin
      stage_out = stage_in;
      for (int unsigned j = 0; j < StepsPerStage; j++) begin
        stage_out = micro_rotate(stage_out, stage_linear, s * StepsPerStage + j);
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        vec_q[s] <= stage_out;
        linear_q[s] <= stage_linear;
      end
    end
  end

  assign done  = valid_q[Stages-1];
  assign x_out = vec_q[Stages-1].x;
  assign y_out = vec_q[Stages-1].y;
  assign z_out = vec_q[Stages-1].z;

  // Assertions
  a_done_after_stages :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##Stages done);

  initial begin
    assert (Stages > 1 && Steps % Stages == 0)
    else $fatal(1, "Stages must divide the 16 micro-rotations");
  end

endmodule
