// Testbench of kg_acq_mod at the size kg_acq_ctrl uses: tick counts over the
// whole 32-bit range, exact multiples of the code period and their neighbours.
module tb_acq_mod
  import kg_pkg::*;
  import kg_acq_pkg::*;
;

  localparam int unsigned Shifts = 16;
  localparam int unsigned Latency = Shifts + 1;
  localparam int unsigned RW = $clog2(CodePeriodTicks);
  localparam int unsigned NumRandom = 20000;
  localparam longint unsigned Watchdog = 64'd2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start;
  logic [TickW-1:0] x;
  logic done;
  logic [RW-1:0] remainder;

  always #5 clk = ~clk;

  kg_acq_mod #(
      .XW     (TickW),
      .Modulus(CodePeriodTicks),
      .Shifts (Shifts)
  ) u_mod (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .x        (x),
      .done     (done),
      .remainder(remainder)
  );

  longint unsigned cycle;
  int checked;
  int errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_acq_mod: watchdog at cycle %0d", cycle);
  end

  // One remainder: start loads the value, then one step per cycle
  task automatic check(input logic [TickW-1:0] value);
    int wait_cycles;
    longint unsigned expected;
    @(negedge clk);
    x = value;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    x = $urandom();
    wait_cycles = 1;
    while (!done) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 2 * Latency) $fatal(1, "tb_acq_mod: no done for %0d", value);
    end
    expected = longint'(value) % longint'(CodePeriodTicks);
    if (wait_cycles != Latency) begin
      $display("ERROR done after %0d cycles for %0d", wait_cycles, value);
      errors++;
    end
    if (longint'(remainder) != expected) begin
      $display("ERROR %0d mod %0d gave %0d, expected %0d", value, CodePeriodTicks, remainder,
               expected);
      errors++;
    end
    @(negedge clk);
    if (done) begin
      $display("ERROR done held for %0d", value);
      errors++;
    end
    checked++;
  endtask

  initial begin
    longint unsigned multiple;
    longint unsigned last_multiple;
    cycle = 0;
    checked = 0;
    errors = 0;
    start = 1'b0;
    x = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Edges of the range
    check('0);
    check(TickW'(1));
    check(TickW'(CodePeriodTicks - 1));
    check(TickW'(CodePeriodTicks));
    check(TickW'(CodePeriodTicks + 1));
    check(TickW'(32'h7fff_ffff));
    check(TickW'(32'h8000_0000));
    check('1);

    // Multiples of the code period and their neighbours
    last_multiple = (64'd1 << TickW) / CodePeriodTicks;
    for (int k = 0; k < 200; k++) begin
      multiple = (k < 100) ? longint'(k) : last_multiple - longint'(k - 100);
      multiple = multiple * CodePeriodTicks;
      check(TickW'(multiple));
      if (multiple > 0) check(TickW'(multiple - 1));
      if (multiple + 1 < (64'd1 << TickW)) check(TickW'(multiple + 1));
    end

    // Random ticks, half of them in the upper half of the range
    for (int n = 0; n < NumRandom; n++) begin
      check((n % 2 == 0) ? TickW'($urandom()) : TickW'({1'b1, 31'($urandom())}));
    end

    // A reset in the middle of a division leaves no done behind
    @(negedge clk);
    x = TickW'(32'hdead_beef);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2 * Shifts) begin
      @(negedge clk);
      if (done) begin
        $display("ERROR done after a reset");
        errors++;
      end
    end
    check(TickW'(32'hdead_beef));

    if (errors != 0) $fatal(1, "FAIL tb_acq_mod: %0d errors in %0d remainders", errors, checked);
    $display("PASS tb_acq_mod: %0d remainders", checked);
    $finish;
  end

endmodule
