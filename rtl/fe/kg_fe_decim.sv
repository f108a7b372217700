// Integrate-and-dump decimator to about 4.092 MSPS. A 32-bit phase
// accumulator steps by four times the acquisition job's code-rate word per
// sample, so each output is a quarter of a received chip at the job's centre
// Doppler. The samples up to and including the one whose step carries out of
// the accumulator are summed into one output. Five or six samples of at most 7
// fit the eight-bit sums, which holds for any step above 2^32 / 6. The
// code-rate word is registered on entry and applies from the cycle after it
// is presented.
module kg_fe_decim
  import kg_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  kg_sample_t            in_sample,
    input  logic           [31:0] code_rate,
    output kg_acq_sample_t        out_sample,
    output logic                  out_valid
);

  localparam int unsigned AccW = 32;
  localparam logic [AccW-1:0] StepMin = AccW'(((64'd1 << AccW) + 64'd5) / 64'd6);

  // Five samples at most wait in the sums before the sixth is dumped
  localparam logic signed [AcqSampleW-1:0] SumMax = AcqSampleW'(5 * SampleMax);

  logic [AccW-1:0] code_rate_q;
  logic [AccW-1:0] step;
  logic [AccW-1:0] phase;
  logic [AccW:0] phase_next;
  logic signed [AcqSampleW-1:0] sum_i;
  logic signed [AcqSampleW-1:0] sum_q;
  logic signed [AcqSampleW-1:0] total_i;
  logic signed [AcqSampleW-1:0] total_q;

  // Blanked samples are already zero, and the code rate stays below 2^30
  logic unused_bits;
  assign unused_bits = ^{in_sample.blank, code_rate_q[AccW-1:AccW-2]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_rate_q <= '0;
    end else begin
      code_rate_q <= code_rate;
    end
  end

  // Quarter chips per tick
  assign step = {code_rate_q[AccW-3:0], 2'b00};
  assign phase_next = {1'b0, phase} + {1'b0, step};
  assign total_i = sum_i + AcqSampleW'(in_sample.i);
  assign total_q = sum_q + AcqSampleW'(in_sample.q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      sum_i <= '0;
      sum_q <= '0;
      out_valid <= 1'b0;
      out_sample <= '0;
    end else begin
      out_valid <= in_valid && phase_next[AccW];
      if (in_valid) begin
        phase <= phase_next[AccW-1:0];
        if (phase_next[AccW]) begin
          sum_i <= '0;
          sum_q <= '0;
          out_sample.i <= total_i;
          out_sample.q <= total_q;
        end else begin
          sum_i <= total_i;
          sum_q <= total_q;
        end
      end
    end
  end

  // Assertions
  a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid);
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> step >= StepMin);
  a_sum_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sum_i <= SumMax) && (sum_i >= -SumMax) && (sum_q <= SumMax) && (sum_q >= -SumMax));

endmodule
