// ADC source of one band, one strobe per tick: replays a file of 4-bit codes,
// or quantizes a file of analog samples at the gain word of the RF front end
module top_adc_src
  import kg_pkg::*;
#(
    parameter int unsigned Phase = 0
) (
    input  logic             clk,
    input  logic [GainW-1:0] gain,
    output logic [ AdcW-1:0] adc_i,
    output logic [ AdcW-1:0] adc_q,
    output logic             adc_valid
);

  // Analog samples: I and Q as signed 32-bit words, big-endian, in 2^-16 of an
  // ADC step at gain word 32. Each gain step is 1 dB.
  localparam real AnalogUnit = 1.0 / 65536.0;
  localparam int GainRef = 32;
  localparam real GainStepDb = 1.0;
  localparam real CodeLimit = 7.0;

  int fd = 0;
  logic running = 1'b0;
  logic quantizing = 1'b0;
  logic short_read = 1'b0;
  logic [1:0] phase = '0;
  longint unsigned sent = 0;
  logic exhausted = 1'b0;
  real scale_now = 1.0;

  initial begin
    adc_i = '0;
    adc_q = '0;
    adc_valid = 1'b0;
  end

  task automatic open_file(input string name);
    if (fd != 0) $fclose(fd);
    fd = $fopen(name, "rb");
    if (fd == 0) begin
      $display("ERROR adc_src: cannot open %s", name);
      $finish;
    end
    sent = 0;
    exhausted = 1'b0;
  endtask

  // One byte per sample, I in bits 7:4 and Q in bits 3:0
  task automatic open(input string name);
    open_file(name);
    quantizing = 1'b0;
  endtask

  // Eight bytes per sample, quantized at the gain word of the strobe's cycle
  task automatic open_analog(input string name);
    open_file(name);
    quantizing = 1'b1;
  endtask

  // Strobes start in the cycle after the edge that follows the call
  task automatic start();
    phase   <= 2'(4 - Phase);
    running <= 1'b1;
  endtask

  task automatic stop();
    running <= 1'b0;
  endtask

  function automatic int read_word32();
    int value = 0;
    for (int k = 0; k < 4; k++) begin
      int c = (fd != 0) ? $fgetc(fd) : -1;
      if (c < 0) begin
        short_read = 1'b1;
        return 0;
      end
      value = (value << 8) | (c & 255);
    end
    return value;
  endfunction

  // Rounded to the nearest step and clipped to +/-7, as the replayed codes
  function automatic logic [AdcW-1:0] quantize(input real value);
    real level = $floor(value + 0.5);
    if (level > CodeLimit) level = CodeLimit;
    if (level < -CodeLimit) level = -CodeLimit;
    return AdcW'($rtoi(level));
  endfunction

  always @(posedge clk) begin
    adc_valid <= 1'b0;
    if (running) begin
      phase <= phase + 2'd1;
      if (phase == 2'd0) begin
        if (quantizing) begin
          int word_i;
          int word_q;
          short_read = 1'b0;
          word_i = read_word32();
          word_q = read_word32();
          if (short_read) begin
            exhausted <= 1'b1;
            word_i = 0;
            word_q = 0;
          end
          scale_now = AnalogUnit * 10.0 ** ((real'(gain) - real'(GainRef)) * GainStepDb / 20.0);
          adc_i <= quantize(real'(word_i) * scale_now);
          adc_q <= quantize(real'(word_q) * scale_now);
        end else begin
          int c;
          c = (fd != 0) ? $fgetc(fd) : -1;
          if (c < 0) begin
            exhausted <= 1'b1;
            c = 0;
          end
          adc_i <= c[7:4];
          adc_q <= c[3:0];
        end
        adc_valid <= 1'b1;
      end
      if (phase == 2'd0) sent <= sent + 1;
    end
  end

endmodule
