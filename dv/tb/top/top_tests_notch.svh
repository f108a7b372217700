// CW interference scenarios: E5a notches from the set-up file, C/N0 records and
// the notch window, included in tb_top

localparam longint unsigned NotchReadTicks = 12_000;

// Both notches of the E5a window (frequency, status, input and output power),
// then the gain word and the AGC's last full-scale count
task automatic read_notches(input int fd);
  logic [31:0] data;
  $fwrite(fd, "%h", tb_time);
  for (int k = 0; k < 2; k++) begin
    for (int w = 0; w < 4; w++) begin
      rd(KG_WIN_WORD(KG_WIN_FE_E5A, KG_FE_WIN_NOTCH_FREQ(k) + w), data);
      $fwrite(fd, " %h", data);
    end
  end
  for (int w = 0; w < 2; w++) begin
    rd(KG_WIN_WORD(KG_WIN_FE_E5A, KG_FE_WIN_GAIN + w), data);
    $fwrite(fd, " %h", data);
  end
  $fwrite(fd, "\n");
endtask

// E1 replays its codes and E5a quantizes its analog samples at the gain word
// of kg_fe, so the AGC closes the loop
task automatic start_adc_agc(input string dir);
  u_adc_e1.open({dir, "/e1.bin"});
  u_adc_e5a.open_analog({dir, "/e5a.analog"});
  repeat (12) @(posedge clk);
  u_adc_e1.start();
  u_adc_e5a.start();
  while (!tb_run) @(posedge clk);
endtask

task automatic test_cw();
  logic [31:0] data;
  int unsigned chan;
  longint unsigned ticks;
  int fd;
  logic notch_on;
  logic agc_loop;

  load_setup({out_dir, "/setup.txt"});
  chan  = int'(kv("chan"));
  ticks = kv("ticks");
  do_reset(6);
  repeat (4) @(posedge clk);

  // Notch words first, so both notches run from the first sample
  for (int w = KG_FE_NOTCH_CTRL(0); w <= KG_FE_NOTCH_START(1); w++) begin
    wr(KG_FE_PARAM_E5A(w), 32'(kv("notch", w)));
    rd_expect(KG_FE_PARAM_E5A(w), 32'(kv("notch", w)));
  end
  notch_on = (kv("notch", KG_FE_NOTCH_CTRL(0)) & KG_FE_NOTCH_ENABLE) != 0;
  // Clear every event bit of STATUS_EXT
  wr(KG_STATUS_EXT, 32'hFF);

  // Control and AGC words of the E5a front end in the AGC runs
  agc_loop = kv_or("agc", 0) != 0;
  if (agc_loop) begin
    for (int w = KG_FE_WORD_CONTROL; w <= KG_FE_WORD_AGC; w++) begin
      wr(KG_FE_PARAM_E5A(w), 32'(kv("agc", w + 1)));
      rd_expect(KG_FE_PARAM_E5A(w), 32'(kv("agc", w + 1)));
    end
    start_adc_agc(out_dir);
  end else begin
    start_adc(out_dir);
  end
  load_code_memory(1'b0);
  configure_channel(chan);
  zero_e5a_loop_gains();
  ring_start(0, MeasBase, 6, MeasHead, 1, 0);
  ring_start(1, PromptBase, 24, PromptHead, 1, 0);
  // A short run takes its one epoch 3 ms before the end, which leaves time for
  // the hold of the snapshot and its record
  meas_grid_on(ticks < 240_000 ? 32'(ticks - 72_000 - tb_time) : 32'd1000);
  start_channel(chan);

  fd = $fopen({out_dir, "/notch.txt"}, "w");
  while (tb_time + NotchReadTicks + 200 < ticks) begin
    run_ticks(NotchReadTicks);
    read_notches(fd);
  end
  run_ticks(ticks - tb_time - 200);
  read_notches(fd);
  $fclose(fd);
  ring_service(0);
  ring_service(1);
  dump_records(0, "meas.txt");

  check(!u_adc_e1.exhausted && !u_adc_e5a.exhausted, "sample files ran out");
  check_sequence(0, 0, "measurement ring");

  // Notch events reach STATUS_EXT bit 3 (E5a) and never bit 1 (E1, off)
  rd(KG_STATUS_EXT, data);
  note($sformatf("STATUS_EXT %h", data));
  check(((data & KG_STX_FE_E5A_NOTCH) != 0) == notch_on, $sformatf(
        "E5a notch event %b, notch on %b", (data & KG_STX_FE_E5A_NOTCH) != 0, notch_on));
  check((data & KG_STX_FE_E1_NOTCH) == 0, "E1 notch event with the E1 notches off");
endtask
