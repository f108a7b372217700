// Interference scenarios of the top-level tests, included in tb_top

// Blanking on 2 of 4 samples at full scale, 12 samples before the trigger and
// 24 after the last one
localparam logic [31:0] DmeTrigger = KG_FE_BLANK_WINDOW(4) | KG_FE_BLANK_MIN_COUNT(2);
localparam logic [31:0] DmeBlankWord = KG_FE_BLANK_ENABLE | DmeTrigger | KG_FE_BLANK_PRE(12);
localparam logic [31:0] DmeHoldWord = KG_FE_BLANK_HOLD(24);

// Loop coefficients of every entry of a band set to zero
task automatic zero_loop_gains(input int unsigned band);
  for (int ti = 0; ti < 2 ** TiStepW; ti++)
    for (int slot = 0; slot < KG_LOOP_SLOTS_USED; slot++)
      wr(KG_WIN_WORD(KG_WIN_LOOP_TABLE, KG_LOOP_WORD(band, ti, slot)), 0);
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

  wr(KG_FE_PARAM_E1(KG_FE_WORD_BLANK), blank_on ? DmeBlankWord : 32'h0);
  wr(KG_FE_PARAM_E1(KG_FE_WORD_BLANK_HOLD), DmeHoldWord);
  wr(KG_FE_PARAM_E5A(KG_FE_WORD_BLANK), blank_on ? DmeBlankWord : 32'h0);
  wr(KG_FE_PARAM_E5A(KG_FE_WORD_BLANK_HOLD), DmeHoldWord);
  load_code_memory(1'b0);
  configure_channel(int'(kv("chan", 0)));
  configure_channel(int'(kv("chan", 1)));
  zero_loop_gains(BandE1);
  zero_loop_gains(BandE5a);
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
    logic [31:0] window = band == 0 ? KG_WIN_FE_E1 : KG_WIN_FE_E5A;
    longint unsigned sent = band == 0 ? u_adc_e1.sent : u_adc_e5a.sent;
    rd(KG_WIN_WORD(window, KG_FE_BLANK_SAMPLES), samples);
    rd(KG_WIN_WORD(window, KG_FE_BLANK_PULSES), pulses);
    $fwrite(fd, "%s %0d %0d %0d %0d\n", run, band, samples, pulses, sent);
    note($sformatf(
         "%s band %0d: %0d blanked samples in %0d pulses, %0d samples sent",
         run,
         band,
         samples,
         pulses,
         sent
         ));
  end
  $fclose(fd);
  rd(KG_STATUS_EXT, samples);
  if (run == "on")
    check((samples & KG_STX_FE_E1_BLANK_PULSE) != 0 && (samples & KG_STX_FE_E5A_BLANK_PULSE) != 0,
          $sformatf("%s: blanking pulse bits not in STATUS_EXT %h", run, samples));
  if (!blank_on)
    check(
        (samples & (KG_STX_FE_E1_BLANK_PULSE | KG_STX_FE_E1_NOTCH | KG_STX_FE_E5A_BLANK_PULSE)) == 0,
        $sformatf("%s: STATUS_EXT %h", run, samples));
endtask

// Pulses with blanking, and in the long test before it a clean run and after
// it the pulses without blanking
task automatic test_dme();
  logic long_test;
  load_setup({out_dir, "/setup.txt"});
  long_test  = kv("runs") == 3;
  max_cycles = kv("runs") * (4 * kv("ticks") + 64'd2_400_000);
  if (long_test) dme_run("clean", "", 1'b1, 1'b1);
  dme_run("on", "_pulse", 1'b1, !long_test);
  if (long_test) dme_run("off", "_pulse", 1'b0, 1'b0);
  check(u_corner.seen("blank_straddle"), "no blanking burst across a dump");
endtask
