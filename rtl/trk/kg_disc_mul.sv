// Six-stage signed 33 x 33 multiplier of kg_disc: magnitudes, eight 16 x 8
// partial products, four 16 x 16 ones, their sum, then the sign in two
// halves. One product per cycle.
module kg_disc_mul (
    input logic clk,

    input  logic signed [32:0] a,
    input  logic signed [32:0] b,
    output logic signed [63:0] product
);

  // Magnitudes and sign
  logic [31:0] a_mag_q;
  logic [31:0] b_mag_q;
  logic sign1_q;

  always_ff @(posedge clk) begin
    a_mag_q <= 32'(a[32] ? -a : a);
    b_mag_q <= 32'(b[32] ? -b : b);
    sign1_q <= a[32] ^ b[32];
  end

  // Partial products of a 16-bit half of a and a byte of b
  logic [23:0] byte_q[2][4];
  logic sign2_q;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int part = 0; part < 4; part++) begin
        byte_q[half][part] <= 24'(a_mag_q[16*half+:16]) * 24'(b_mag_q[8*part+:8]);
      end
    end
    sign2_q <= sign1_q;
  end

  // Partial products of the 16-bit halves
  logic [31:0] high_high_q;
  logic [31:0] high_low_q;
  logic [31:0] low_high_q;
  logic [31:0] low_low_q;
  logic sign3_q;

  always_ff @(posedge clk) begin
    high_high_q <= {byte_q[1][3], 8'd0} + 32'(byte_q[1][2]);
    high_low_q <= {byte_q[1][1], 8'd0} + 32'(byte_q[1][0]);
    low_high_q <= {byte_q[0][3], 8'd0} + 32'(byte_q[0][2]);
    low_low_q <= {byte_q[0][1], 8'd0} + 32'(byte_q[0][0]);
    sign3_q <= sign2_q;
  end

  // Sum
  logic [63:0] magnitude_q;
  logic sign4_q;

  always_ff @(posedge clk) begin
    magnitude_q <= {high_high_q, 32'd0} + ({31'd0, 33'(high_low_q) + 33'(low_high_q)} << 16) +
        64'(low_low_q);
    sign4_q <= sign3_q;
  end

  // Sign, as the inverted magnitude plus one, the low half first
  logic [63:0] flipped;
  logic [31:0] low_q;
  logic [31:0] high_q;
  logic carry_q;

  assign flipped = sign4_q ? ~magnitude_q : magnitude_q;

  always_ff @(posedge clk) begin
    {carry_q, low_q} <= 33'(flipped[31:0]) + 33'(sign4_q);
    high_q <= flipped[63:32];
  end

  always_ff @(posedge clk) begin
    product <= {high_q + 32'(carry_q), low_q};
  end

endmodule
