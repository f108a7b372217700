// Interference scenarios of the top-level tests, included in tb_top

localparam logic [31:0] FeParamE1 = 32'h100;
localparam logic [31:0] FeParamE5a = 32'h120;
localparam logic [31:0] FeWindowE1 = 32'h0C_0000;
localparam logic [31:0] FeWindowE5a = 32'h10_0000;

// Blanking on 2 of 4 samples at full scale, 12 samples before the trigger and
// 24 after the last one
localparam logic [31:0] DmeBlankWord = 32'h0C02_0301;
localparam logic [31:0] DmeHoldWord = 32'd24;

// Loop coefficients of every entry of a band set to zero
task automatic zero_loop_gains(input int unsigned band);
  for (int ti = 0; ti < 8; ti++)
    for (int slot = 0; slot < 9; slot++) wr(32'h080000 + 4 * ((band << 7) | (ti << 4) | slot), 0);
endtask

// One run over a pair of sample files: reset, set-up, both channels started on
// the truth, records and blanking counters written to the test directory
task automatic dme_run(input string run, input string suffix, input logic blank_on,
                       input logic first);
  logic [31:0] samples;
  logic [31:0] pulses;
  longint unsigned ticks = kv("ticks");
  int fd;

  do_reset(6);
  ring_records[0].delete();
  ring_records[1].delete();
  u_adc_e1.open({out_dir, "/e1", suffix, ".bin"});
  u_adc_e5a.open({out_dir, "/e5a", suffix, ".bin"});
  repeat (12) @(posedge clk);
  u_adc_e1.start();
  u_adc_e5a.start();
  while (!tb_run) @(posedge clk);

  wr(FeParamE1 + 4 * 2, blank_on ? DmeBlankWord : 32'h0);
  wr(FeParamE1 + 4 * 3, DmeHoldWord);
  wr(FeParamE5a + 4 * 2, blank_on ? DmeBlankWord : 32'h0);
  wr(FeParamE5a + 4 * 3, DmeHoldWord);
  load_code_memory(1'b0);
  configure_channel(int'(kv("chan", 0)));
  configure_channel(int'(kv("chan", 1)));
  zero_loop_gains(0);
  zero_loop_gains(1);
  ring_start(0, MeasBase, 32, MeasHead, 1, 0);
  meas_grid_on(1000);
  start_channel(int'(kv("chan", 0)));
  start_channel(int'(kv("chan", 1)));

  // Only the measurement ring runs, so only it is served
  while (tb_time + 2400 < ticks - 200) begin
    wait_ticks(2400);
    ring_service(0);
  end
  wait_tick(ticks - 200);
  ring_service(0);
  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  check_sequence(0, 0, {"measurement ring, ", run});
  dump_records(0, {"meas_", run, ".txt"});

  // Strobes stop, so every sent sample leaves the delay line and the hold
  // ends before the counters are read
  u_adc_e1.stop();
  u_adc_e5a.stop();
  wait_ticks(200);
  fd = $fopen({out_dir, "/blank_counts.txt"}, first ? "w" : "a");
  for (int band = 0; band < 2; band++) begin
    logic [31:0] window = band == 0 ? FeWindowE1 : FeWindowE5a;
    longint unsigned sent = band == 0 ? u_adc_e1.sent : u_adc_e5a.sent;
    rd(window + 4 * 32'h30, samples);
    rd(window + 4 * 32'h31, pulses);
    $fwrite(fd, "%s %0d %0d %0d %0d\n", run, band, samples, pulses, sent);
    note($sformatf("%s band %0d: %0d blanked samples in %0d pulses, %0d samples sent", run, band,
                   samples, pulses, sent));
  end
  $fclose(fd);
  rd(32'h040, samples);
  if (run == "on")
    check(samples[0] && samples[2], $sformatf("%s: blanking pulse bits not in STATUS_EXT %h", run,
                                              samples));
  if (!blank_on) check(samples[2:0] == '0, $sformatf("%s: STATUS_EXT %h", run, samples));
endtask

// Pulses with blanking, and in the long test before it a clean run and after
// it the pulses without blanking
task automatic test_dme();
  logic long_test;
  load_setup({out_dir, "/setup.txt"});
  long_test = kv("runs") == 3;
  max_cycles = kv("runs") * (4 * kv("ticks") + 64'd2_400_000);
  if (long_test) dme_run("clean", "", 1'b1, 1'b1);
  dme_run("on", "_pulse", 1'b1, !long_test);
  if (long_test) dme_run("off", "_pulse", 1'b0, 1'b0);
  check(u_corner.seen("blank_straddle"), "no blanking burst across a dump");
endtask
