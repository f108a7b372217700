// Holding registers for kg_lock's aided acquisition job and handover request.
// Each takes a new request only when empty and keeps it valid until accepted.
// The job's code phase is referred to the last multiple of 96,000 ticks by a
// sequential remainder and a shift-and-add multiply, 35 cycles in all. The
// remainder's divisor and the multiplier's bits come from shift registers, so
// no step selects by the step count.
module kg_lock_req
  import kg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     job_attempt,
    input logic                     handover_attempt,
    input logic         [ChanW-1:0] chan,
    input logic         [ GenW-1:0] gen,
    input logic         [TickW-1:0] tick,
    input logic signed  [RateW-1:0] carr_rate,
    input logic         [RateW-1:0] code_rate,
    input kg_code_cfg_t             code,
    input logic         [ChanW-1:0] partner,
    input logic         [     29:0] job_word,

    output logic        job_busy,
    output kg_acq_job_t reacq_job,
    output logic        reacq_job_valid,
    input  logic        reacq_job_ready,

    output kg_handover_req_t ho_req,
    output logic             ho_req_valid,
    input  logic             ho_req_ready
);

  localparam int unsigned EpochTicks = 96_000;
  localparam int unsigned RemW = 17;
  localparam int unsigned ModSteps = 16;
  localparam int unsigned ProductW = RemW + RateW;
  localparam int unsigned HalfChipW = 14;
  localparam logic [HalfChipW:0] HalfChips = 15'(2 * E1CodeLen);

  typedef enum logic [2:0] {
    JobIdle,
    JobMod,
    JobMul,
    JobRound,
    JobOffer
  } job_state_e;

  job_state_e job_state_q;
  logic [TickW-1:0] rem_q;
  logic [TickW-1:0] divisor_q;
  logic [RemW-1:0] rem_bits_q;
  logic [4:0] bit_q;
  logic [RateW-1:0] code_rate_q;
  logic [ProductW-1:0] product_q;

  // Remainder step: subtract 96,000 x 2^bit when it fits
  logic [TickW:0] trial;
  assign trial = {1'b0, rem_q} - {1'b0, divisor_q};

  // The window ends at chip 0, so the phase at the last multiple of 96,000
  // ticks is minus the code travelled since, in half chips and rounded
  logic [ProductW-1:0] rounded;
  logic [HalfChipW+1:0] travelled;
  logic signed [HalfChipW+2:0] back;
  logic [HalfChipW-1:0] half_chip;

  assign rounded = product_q + ProductW'(64'd1 << 30);
  assign travelled = (HalfChipW + 2)'(rounded >> 31);
  assign back = $signed({2'b00, HalfChips}) - $signed({1'b0, travelled});
  always_comb begin
    if (back <= 0) half_chip = HalfChipW'(back + $signed({2'b00, HalfChips}));
    else if (back >= $signed({2'b00, HalfChips})) half_chip = '0;
    else half_chip = HalfChipW'(back);
  end

  assign job_busy = (job_state_q != JobIdle);
  assign reacq_job_valid = (job_state_q == JobOffer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reacq_job <= '0;
      job_state_q <= JobIdle;
      rem_q <= '0;
      divisor_q <= '0;
      rem_bits_q <= '0;
      bit_q <= '0;
      code_rate_q <= '0;
      product_q <= '0;
    end else begin
      unique case (job_state_q)
        JobIdle: begin
          if (job_attempt) begin
            job_state_q <= JobMod;
            rem_q <= tick;
            divisor_q <= TickW'(EpochTicks) << (ModSteps - 1);
            bit_q <= 5'(ModSteps - 1);
            code_rate_q <= code_rate;
            reacq_job <= '0;
            reacq_job.id <= {2'b01, chan};
            reacq_job.mode <= AcqAided;
            reacq_job.from_channel <= 1'b1;
            reacq_job.load <= 1'b1;
            reacq_job.chan <= chan;
            reacq_job.gen <= gen;
            reacq_job.code <= code;
            reacq_job.carr_rate <= carr_rate;
            reacq_job.dwell_ms_m1 <= job_word[1:0];
            reacq_job.rounds_m1 <= job_word[5:2];
            reacq_job.verify_m <= job_word[9:6];
            reacq_job.verify_n <= job_word[13:10];
            reacq_job.threshold_mult <= job_word[29:14];
          end
        end
        JobMod: begin
          if (!trial[TickW]) rem_q <= trial[TickW-1:0];
          divisor_q <= divisor_q >> 1;
          if (bit_q == '0) begin
            job_state_q <= JobMul;
            bit_q <= 5'(RemW - 1);
            rem_bits_q <= RemW'(trial[TickW] ? rem_q : trial[TickW-1:0]);
            product_q <= '0;
          end else begin
            bit_q <= bit_q - 5'd1;
          end
        end
        JobMul: begin
          product_q <= {product_q[ProductW-2:0], 1'b0}
              + (rem_bits_q[RemW-1] ? ProductW'(code_rate_q) : '0);
          rem_bits_q <= {rem_bits_q[RemW-2:0], 1'b0};
          if (bit_q == '0) job_state_q <= JobRound;
          else bit_q <= bit_q - 5'd1;
        end
        JobRound: begin
          reacq_job.code_half_chip <= half_chip;
          job_state_q <= JobOffer;
        end
        JobOffer: begin
          if (reacq_job_ready) job_state_q <= JobIdle;
        end
        default: job_state_q <= JobIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_req <= '0;
      ho_req_valid <= 1'b0;
    end else begin
      if (ho_req_valid && ho_req_ready) ho_req_valid <= 1'b0;
      if (handover_attempt && !ho_req_valid) begin
        ho_req_valid <= 1'b1;
        ho_req.target <= chan;
        ho_req.source <= partner;
        ho_req.from_host <= 1'b0;
        ho_req.code <= code;
      end
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_state_q == JobMul |-> rem_q < TickW'(EpochTicks));
  assert property (@(posedge clk) disable iff (!rst_n)
                   reacq_job_valid && !reacq_job_ready |=> reacq_job_valid && $stable(
      reacq_job
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   ho_req_valid && !ho_req_ready |=> ho_req_valid && $stable(
      ho_req
  ));

endmodule
