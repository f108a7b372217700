// Testbench of kg_fe_decim: replays full-rate samples with their code-rate
// words and logs every decimated sum for the Python decimator to compare.
module tb_acq_decim
  import kg_pkg::*;
;

  localparam longint unsigned Watchdog = 64'd20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  kg_sample_t in_sample;
  logic [31:0] code_rate;
  kg_acq_sample_t out_sample;
  logic out_valid;

  always #5 clk = ~clk;

  kg_fe_decim u_decim (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_sample (in_sample),
      .code_rate (code_rate),
      .out_sample(out_sample),
      .out_valid (out_valid)
  );

  string case_dir;
  int in_fd;
  int log_fd;
  int sent;
  int received;
  longint unsigned cycle;
  logic [31:0] word_sample;
  logic [31:0] word_rate;

  // Decimated sums with the index of the input sample that closed them
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && out_valid) begin
      $fdisplay(log_fd, "OUT %0d %0d %0d", sent - 1, int'(out_sample.i), int'(out_sample.q));
      received <= received + 1;
    end
    if (cycle > Watchdog) begin
      $fdisplay(log_fd, "ERR watchdog");
      $finish;
    end
  end

  // Samples at one per four cycles or more, with random extra gaps. The
  // code-rate word is presented one cycle ahead of the sample it first
  // applies to, because the decimator registers it on entry.
  initial begin
    cycle = 0;
    sent = 0;
    received = 0;
    in_valid = 1'b0;
    in_sample = '0;
    code_rate = '0;
    if (!$value$plusargs("CaseDir=%s", case_dir)) $fatal(1, "CaseDir not given");
    in_fd  = $fopen({case_dir, "/samples.hex"}, "r");
    log_fd = $fopen({case_dir, "/tb.log"}, "w");
    if (in_fd == 0 || log_fd == 0) $fatal(1, "cannot open the case files");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    while ($fscanf(
        in_fd, "%h %h\n", word_sample, word_rate
    ) == 2) begin
      code_rate <= word_rate;
      @(posedge clk);
      in_valid <= 1'b1;
      in_sample.i <= word_sample[7:4];
      in_sample.q <= word_sample[3:0];
      in_sample.blank <= word_sample[8];
      sent <= sent + 1;
      @(posedge clk);
      in_valid <= 1'b0;
      repeat (3 + (($urandom % 8) == 0 ? $urandom % 5 : 0)) @(posedge clk);
    end
    repeat (4) @(posedge clk);
    $fdisplay(log_fd, "END %0d %0d", sent, received);
    $fclose(log_fd);
    $finish;
  end

endmodule
