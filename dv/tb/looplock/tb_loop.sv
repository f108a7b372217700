// kg_loop unit testbench: replays the model's stimulus and checks every rate
// command, every integrator word and every table read against the model.
module tb_loop;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgShipped;
  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned Watchdog = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Drivers act just after the falling edge and monitors sample on it, so
  // neither races the design's rising-edge updates
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  kg_chan_cfg_t chan_cfg[NumChan];
  kg_loop_cfg_t loop_cfg[NumChan];

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      loop_cfg[c] = kg_loop_cfg_of(chan_cfg[c]);
    end
  end
  kg_lock_txn_t txn;
  logic txn_valid;
  logic txn_ready;
  kg_nco_cmd_t cmd;
  logic cmd_valid;
  logic cmd_ready;
  kg_mem_req_t tbl_req;
  logic tbl_req_valid;
  logic tbl_req_ready;
  kg_mem_rsp_t tbl_rsp;
  logic tbl_rsp_valid;

  kg_loop #(
      .Cfg(Cfg)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .loop_cfg     (loop_cfg),
      .txn          (txn),
      .txn_valid    (txn_valid),
      .txn_ready    (txn_ready),
      .cmd          (cmd),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .tbl_req      (tbl_req),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_rsp      (tbl_rsp),
      .tbl_rsp_valid(tbl_rsp_valid)
  );

  int errors = 0;
  int checked = 0;
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("tb_loop: FAIL watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("tb_loop: mismatch at check %0d: %s", checked, what);
  endtask

  // Random ready with a bounded wait
  always @(posedge clk) cmd_ready <= ($urandom_range(3) != 0);

  task automatic run_txn(input kg_lock_txn_t t, input logic third, input logic dll2,
                         input logic [31:0] exp_carr, input logic [31:0] exp_code,
                         input logic [63:0] exp_x1, input logic [63:0] exp_x2,
                         input logic [63:0] exp_xc, input logic send, input logic [31:0] exp_tick);
    logic [63:0] word;
    repeat ($urandom_range(2)) step();
    chan_cfg[t.disc.chan].pll_third_order = third;
    chan_cfg[t.disc.chan].dll_second_order = dll2;
    txn = t;
    txn_valid = 1'b1;
    while (!txn_ready) step();
    accept_cycle = cycles;
    offered = 1'b0;
    step();
    txn_valid = 1'b0;
    txn = '0;
    if (send) begin
      while (!(cmd_valid && cmd_ready)) step();
      if (cmd.op != CmdRate || cmd.src != SrcLoop) fail("op/src");
      if (cmd.chan != t.disc.chan || cmd.gen != t.disc.gen) fail("chan/gen");
      if (cmd.apply_tick != exp_tick) fail("apply_tick");
      if (cmd.carr_rate != exp_carr) begin
        fail($sformatf("carr_rate %h expected %h", cmd.carr_rate, exp_carr));
      end
      if (cmd.code_rate != exp_code) begin
        fail($sformatf("code_rate %h expected %h", cmd.code_rate, exp_code));
      end
    end
    step();
    while (!txn_ready) step();
    if (cmd_valid) fail("command after return to idle");
    word = dut.u_state_ram.g_model.mem[{t.disc.chan, 3'd0}];
    if (word != exp_x1) fail($sformatf("carrier integrator %h expected %h", word, exp_x1));
    word = dut.u_state_ram.g_model.mem[{t.disc.chan, 3'd1}];
    if (word != exp_x2) fail($sformatf("acceleration integrator %h expected %h", word, exp_x2));
    word = dut.u_state_ram.g_model.mem[{t.disc.chan, 3'd2}];
    if (word != exp_xc) fail($sformatf("code integrator %h expected %h", word, exp_xc));
    checked++;
  endtask

  // Every command is counted against the transactions that expect one
  int commands = 0;
  int sends = 0;
  always @(negedge clk) if (rst_n && cmd_valid && cmd_ready) commands <= commands + 1;

  // Latency: the command is offered a fixed 24 cycles after the accepting edge.
  // accept_cycle counts the rising edges before the accepting one.
  int   accept_cycle = 0;
  logic offered = 1'b1;
  always @(negedge clk) begin
    if (rst_n && cmd_valid && !offered) begin
      offered <= 1'b1;
      if (cycles - accept_cycle - 1 != 24) begin
        errors++;
        $display("tb_loop: command %0d cycles after its transaction", cycles - accept_cycle - 1);
      end
    end
  end

  // Reset in the middle of a window. The window may or may not have sent its
  // command, nothing may be accepted in the first cycle after the release,
  // and the unit must be idle with no command afterwards.
  int resets = 0;
  task automatic reset_during(input kg_lock_txn_t t);
    int commands_before;
    commands_before = commands;
    txn = t;
    txn_valid = 1'b1;
    while (!txn_ready) step();
    accept_cycle = cycles;
    offered = 1'b0;
    step();
    txn_valid = 1'b0;
    txn = '0;
    repeat ($urandom_range(20)) step();
    rst_n   = 1'b0;
    offered = 1'b1;
    repeat (3) step();
    if (cmd_valid || tbl_rsp_valid) fail("outputs valid in reset");
    rst_n = 1'b1;
    txn_valid = 1'b1;
    tbl_req_valid = 1'b1;
    tbl_req.write = 1'b0;
    #1;
    if (txn_ready || tbl_req_ready) fail("accepting in the first cycle after reset");
    step();
    txn_valid = 1'b0;
    tbl_req_valid = 1'b0;
    if (!txn_ready || !tbl_req_ready) fail("not ready after reset");
    if (cmd_valid) fail("command after reset");
    step();
    if (commands - commands_before > 1) fail("more than one command for the interrupted window");
    sends += commands - commands_before;
    resets++;
    checked++;
  endtask

  initial begin
    int stim;
    int expect_file;
    string dir;
    string kind;
    int code;
    logic [31:0] a, b, c;
    kg_lock_txn_t t;
    logic [31:0] f[14];
    logic [63:0] e[7];

    if (!$value$plusargs("dir=%s", dir)) dir = "build/looplock";
    stim = $fopen({dir, "/loop_stim.txt"}, "r");
    expect_file = $fopen({dir, "/loop_expect.txt"}, "r");
    if (stim == 0 || expect_file == 0) begin
      $display("tb_loop: FAIL cannot open stimulus in %s", dir);
      $fatal(1);
    end

    for (int ch = 0; ch < NumChan; ch++) chan_cfg[ch] = '0;
    txn = '0;
    txn_valid = 1'b0;
    tbl_req = '0;
    tbl_req_valid = 1'b0;
    repeat (5) step();
    rst_n = 1'b1;
    step();

    while (!$feof(
        stim
    )) begin
      code = $fscanf(stim, "%s", kind);
      if (code != 1) break;
      if (kind == "W") begin
        code = $fscanf(stim, "%h %h", a, b);
        tbl_req.write = 1'b1;
        tbl_req.addr = a[15:0];
        tbl_req.data = b;
        tbl_req_valid = 1'b1;
        step();
        tbl_req_valid = 1'b0;
        if (tbl_rsp_valid) fail("response to a write");
      end else if (kind == "R") begin
        code = $fscanf(stim, "%h %h", a, c);
        tbl_req.write = 1'b0;
        tbl_req.addr = a[15:0];
        tbl_req_valid = 1'b1;
        step();
        tbl_req_valid = 1'b0;
        if (!tbl_rsp_valid || tbl_rsp.data != c) begin
          fail($sformatf("table read %h gave %h expected %h", a, tbl_rsp.data, c));
        end
        checked++;
      end else if (kind == "T") begin
        for (int i = 0; i < 14; i++) code = $fscanf(stim, "%h", f[i]);
        for (int i = 0; i < 7; i++) code = $fscanf(expect_file, "%h", e[i]);
        if (code != 1) begin
          $display("tb_loop: FAIL expectation file short");
          $fatal(1);
        end
        t = '0;
        t.disc.chan = f[0][ChanW-1:0];
        t.disc.gen = f[1][GenW-1:0];
        t.disc.first = f[2][0];
        t.disc.band = kg_band_e'(f[3][0]);
        t.disc.tick = f[4];
        t.disc.ti_step = f[5][TiStepW-1:0];
        t.disc.phase_err = f[6][15:0];
        t.disc.freq_err = f[7][15:0];
        t.disc.code_err = f[8][15:0];
        t.disc.carr_rate = f[9];
        t.disc.code_rate = f[10];
        t.mode = kg_loop_mode_e'(f[11][1:0]);
        sends += int'(e[0][0]);
        run_txn(t, f[12][0], f[13][0], e[1][31:0], e[2][31:0], e[3], e[4], e[5], e[0][0],
                e[6][31:0]);
      end else if (kind == "X") begin
        for (int i = 0; i < 14; i++) code = $fscanf(stim, "%h", f[i]);
        t = '0;
        t.disc.chan = f[0][ChanW-1:0];
        t.disc.gen = f[1][GenW-1:0];
        t.disc.band = kg_band_e'(f[3][0]);
        t.disc.tick = f[4];
        t.disc.ti_step = f[5][TiStepW-1:0];
        t.disc.phase_err = f[6][15:0];
        t.mode = kg_loop_mode_e'(f[11][1:0]);
        reset_during(t);
      end else begin
        $display("tb_loop: FAIL unparsed stimulus line '%s'", kind);
        $fatal(1);
      end
    end

    if (resets < 5) begin
      $display("tb_loop: FAIL only %0d resets ran", resets);
      $fatal(1);
    end
    if (checked < 1000) begin
      $display("tb_loop: FAIL only %0d checks ran", checked);
      $fatal(1);
    end
    if (commands != sends)
      fail($sformatf("%0d commands for %0d sending transactions", commands, sends));
    if (errors != 0) begin
      $display("tb_loop: FAIL %0d mismatches in %0d checks", errors, checked);
      $fatal(1);
    end
    $display("tb_loop: PASS %0d checks", checked);
    $finish;
  end

endmodule
