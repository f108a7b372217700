// The proof harnesses in simulation: random stimulus within each harness's
// assumptions, so that their properties also run as Verilator assertions
module tb_formal_sim;
  import kg_pkg::*;

  localparam int Cycles = 200_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic fifo_rst_n = 1'b0;
  logic axil_rst_n = 1'b0;
  logic arb_rst_n = 1'b0;
  logic nco_rst_n = 1'b0;
  logic ring_rst_n = 1'b0;
  logic cmd_rst_n = 1'b0;

  // FIFO
  logic [3:0] fifo_in_data;
  logic fifo_in_valid;
  logic fifo_out_ready;

  kg_fifo_formal #(
      .Depth(4),
      .Width(4)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .in_data  (fifo_in_data),
      .in_valid (fifo_in_valid),
      .out_ready(fifo_out_ready)
  );

  // AXI4-Lite slave
  kg_axil_req_t axil_req;
  logic bus_rsp_valid;
  logic [AxilDataW-1:0] bus_rsp_data;
  logic bus_rsp_err;

  kg_host_axil_formal u_axil (
      .clk          (clk),
      .rst_n        (axil_rst_n),
      .req          (axil_req),
      .bus_rsp_valid(bus_rsp_valid),
      .bus_rsp_data (bus_rsp_data),
      .bus_rsp_err  (bus_rsp_err)
  );

  // Code RAM arbiter
  logic [9:0] arb_req;

  kg_code_arb_formal #(
      .NumReq(10)
  ) u_arb (
      .clk  (clk),
      .rst_n(arb_rst_n),
      .req  (arb_req)
  );

  // NCO of one slot, E1 with a secondary length of 25
  localparam logic [SecW-1:0] NcoSecLen = SecW'(25);

  logic nco_sample_valid;
  logic [3:0] nco_tick_gap;
  logic nco_cmd_valid;
  kg_nco_cmd_t nco_cmd;
  logic nco_prep_done;

  kg_nco_formal u_nco (
      .clk         (clk),
      .rst_n       (nco_rst_n),
      .sample_valid(nco_sample_valid),
      .tick_gap    (nco_tick_gap),
      .band        (BandE1),
      .sec_len     (NcoSecLen),
      .cmd_valid   (nco_cmd_valid),
      .cmd         (nco_cmd),
      .prep_done   (nco_prep_done)
  );

  // DMA ring of five 4-beat records, placed so that bursts cross a 4 KB line
  logic ring_in_valid;
  logic [15:0] ring_tail_step;
  logic ring_req_grant;
  logic ring_beat_pop;
  logic ring_done_valid;
  logic [15:0] ring_coal_count;
  logic [31:0] ring_coal_time;

  kg_host_ring_formal #(
      .RecBeats (4),
      .FifoDepth(8),
      .BatchMax (4)
  ) u_ring (
      .clk       (clk),
      .rst_n     (ring_rst_n),
      .in_rec    ('0),
      .in_valid  (ring_in_valid),
      .enable    (1'b1),
      .base      (32'h0000_0FC0),
      .size      (16'd5),
      .head_addr (32'h0000_2000),
      .tail_step (ring_tail_step),
      .req_grant (ring_req_grant),
      .beat_pop  (ring_beat_pop),
      .done_valid(ring_done_valid),
      .done_resp (RespOkay),
      .coal_count(ring_coal_count),
      .coal_time (ring_coal_time)
  );

  // Command router of four channels, with commands to channels beyond them
  kg_nco_cmd_t cmd_src_cmd[5];
  logic [4:0] cmd_src_valid;
  logic cmd_bus_accept;

  kg_corr_cmd_formal #(
      .NumChan(4)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (cmd_rst_n),
      .src_cmd   (cmd_src_cmd),
      .src_valid (cmd_src_valid),
      .bus_accept(cmd_bus_accept)
  );

  // The same ring with error responses and restarts, so without the helper
  // invariants of a single run
  logic restart_rst_n = 1'b0;
  logic restart_in_valid;
  logic restart_enable;
  logic [15:0] restart_tail_step;
  logic restart_req_grant;
  logic restart_beat_pop;
  logic restart_done_valid;
  logic [1:0] restart_done_resp;
  int restart_enable_low = 0;

  kg_host_ring_formal #(
      .RecBeats (4),
      .FifoDepth(8),
      .BatchMax (4),
      .OneRun   (1'b0)
  ) u_restart (
      .clk       (clk),
      .rst_n     (restart_rst_n),
      .in_rec    ('0),
      .in_valid  (restart_in_valid),
      .enable    (restart_enable),
      .base      (32'h0000_0FC0),
      .size      (16'd5),
      .head_addr (32'h0000_2000),
      .tail_step (restart_tail_step),
      .req_grant (restart_req_grant),
      .beat_pop  (restart_beat_pop),
      .done_valid(restart_done_valid),
      .done_resp (restart_done_resp),
      .coal_count(16'd2),
      .coal_time (32'd10)
  );

  int cycle = 0;
  int fifo_pops = 0;
  int axil_writes = 0;
  int axil_reads = 0;
  int arb_grants = 0;
  int ring_data = 0;
  int ring_heads = 0;
  int ring_errors = 0;
  int ring_restarts = 0;
  int ring_data_restarted = 0;
  int nco_rates = 0;
  int nco_loads = 0;
  int nco_stops = 0;
  int nco_stale = 0;
  int nco_advances = 0;
  int cmd_grants = 0;
  int cmd_drops = 0;
  int cmd_long_waits = 0;
  int cmd_wait_max = 0;

  initial begin
    fifo_in_valid = 1'b0;
    fifo_out_ready = 1'b0;
    fifo_in_data = '0;
    axil_req = '0;
    bus_rsp_valid = 1'b0;
    bus_rsp_data = '0;
    bus_rsp_err = 1'b0;
    arb_req = '0;
    nco_sample_valid = 1'b0;
    nco_tick_gap = '0;
    ring_in_valid = 1'b0;
    ring_tail_step = '0;
    ring_req_grant = 1'b0;
    ring_beat_pop = 1'b0;
    ring_done_valid = 1'b0;
    ring_coal_count = '0;
    ring_coal_time = '0;
    restart_in_valid = 1'b0;
    restart_enable = 1'b0;
    restart_tail_step = '0;
    restart_req_grant = 1'b0;
    restart_beat_pop = 1'b0;
    restart_done_valid = 1'b0;
    restart_done_resp = RespOkay;
    nco_cmd_valid = 1'b0;
    nco_cmd = '0;
    nco_prep_done = 1'b0;
    cmd_src_cmd = '{default: '0};
    cmd_src_valid = '0;
    cmd_bus_accept = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (fifo_rst_n && u_fifo.pop) fifo_pops <= fifo_pops + 1;
    if (axil_rst_n && u_axil.b_take) axil_writes <= axil_writes + 1;
    if (axil_rst_n && u_axil.r_take) axil_reads <= axil_reads + 1;
    if (arb_rst_n && u_arb.grant_valid) arb_grants <= arb_grants + 1;
    if (ring_rst_n && u_ring.grant && u_ring.req_kind == 2'd0) ring_data <= ring_data + 1;
    if (ring_rst_n && u_ring.grant && u_ring.req_kind == 2'd1) ring_heads <= ring_heads + 1;
    if (restart_rst_n && u_restart.done_error && !u_restart.failed) ring_errors <= ring_errors + 1;
    if (restart_rst_n && u_restart.restart) ring_restarts <= ring_restarts + 1;
    if (restart_rst_n && u_restart.c_restart_data) ring_data_restarted <= ring_data_restarted + 1;
    if (nco_rst_n && u_nco.check_advance && u_nco.d_rate) nco_rates <= nco_rates + 1;
    if (nco_rst_n && u_nco.check && u_nco.d_load) nco_loads <= nco_loads + 1;
    if (nco_rst_n && u_nco.check && u_nco.d_stop && u_nco.prev_active) nco_stops <= nco_stops + 1;
    if (nco_rst_n) nco_stale <= nco_stale + int'(u_nco.stale_count);
    if (nco_rst_n && u_nco.check_advance && u_nco.prev_active) nco_advances <= nco_advances + 1;
    if (cmd_rst_n && u_cmd.granted) cmd_grants <= cmd_grants + 1;
    if (cmd_rst_n && u_cmd.drop) cmd_drops <= cmd_drops + 1;
    if (cmd_rst_n && u_cmd.granted && u_cmd.age[u_cmd.grant_model] >= 5'd12)
      cmd_long_waits <= cmd_long_waits + 1;
    if (cmd_rst_n && u_cmd.granted && int'(u_cmd.age[u_cmd.grant_model]) > cmd_wait_max)
      cmd_wait_max <= int'(u_cmd.age[u_cmd.grant_model]);
  end

  // Stimulus between the clock edges, within the harness assumptions
  always @(negedge clk) begin
    // Resets: long low at the start, then rarely in mid-traffic
    fifo_rst_n <= (cycle >= 3) && ($urandom_range(4999) != 0);
    axil_rst_n <= (cycle >= 3) && ($urandom_range(4999) != 0);
    arb_rst_n <= (cycle >= 3) && ($urandom_range(4999) != 0);
    nco_rst_n <= (cycle >= 3) && ($urandom_range(4999) != 0);
    ring_rst_n <= (cycle >= 3) && ($urandom_range(4999) != 0);
    restart_rst_n <= (cycle >= 3) && ($urandom_range(4999) != 0);
    cmd_rst_n <= (cycle >= 3) && ($urandom_range(4999) != 0);

    fifo_in_valid <= $urandom_range(2) != 0;
    fifo_in_data <= 4'($urandom);
    fifo_out_ready <= $urandom_range(3) != 0;

    // The master holds a request until it is taken
    if (!u_axil.aw_wait_q || !axil_rst_n) begin
      axil_req.aw_valid <= $urandom_range(3) == 0;
      axil_req.aw_addr  <= $urandom;
    end
    if (!u_axil.w_wait_q || !axil_rst_n) begin
      axil_req.w_valid <= $urandom_range(3) == 0;
      axil_req.w_data  <= $urandom;
      axil_req.w_strb  <= 4'($urandom);
    end
    if (!u_axil.ar_wait_q || !axil_rst_n) begin
      axil_req.ar_valid <= $urandom_range(3) == 0;
      axil_req.ar_addr  <= $urandom;
    end
    axil_req.b_ready <= $urandom_range(2) != 0;
    axil_req.r_ready <= $urandom_range(2) != 0;

    // The register bus answers a request 1 to 5 cycles after it
    bus_rsp_valid <= u_axil.bus_busy && (u_axil.bus_wait == 3'd4 || $urandom_range(2) == 0);
    bus_rsp_data <= $urandom;
    bus_rsp_err <= $urandom_range(3) == 0;

    // Requesters hold their request up to the grant
    arb_req <= u_arb.waiting_q | (10'($urandom) & 10'($urandom));

    // The ring's master grants with room, takes offered beats and answers a
    // write once its beats have gone
    ring_in_valid <= $urandom_range(1) == 0;
    ring_tail_step <= 16'($urandom_range(3));
    ring_req_grant <= u_ring.q_count < 3'd4 && $urandom_range(2) != 0;
    ring_beat_pop <= u_ring.beat_valid && u_ring.beats_popped != u_ring.beats_issued
        && $urandom_range(
        2
    ) != 0;
    ring_done_valid <= u_ring.q_count != '0 && !u_ring.beats_past_need[8] && $urandom_range(2) != 0;
    ring_coal_count <= 16'($urandom_range(3));
    ring_coal_time <= 32'($urandom_range(20));
    // The same master for the second ring, with an error response now and
    // then and the enable cleared for 1 to 20 cycles, which restarts it
    restart_in_valid <= $urandom_range(1) == 0;
    restart_tail_step <= 16'($urandom_range(3));
    restart_req_grant <= u_restart.q_count < 3'd4 && $urandom_range(2) != 0;
    restart_beat_pop <= u_restart.beat_valid && u_restart.beats_popped != u_restart.beats_issued
        && $urandom_range(
        2
    ) != 0;
    restart_done_valid <= u_restart.q_count != '0 && !u_restart.beats_past_need[8]
        && $urandom_range(
        2
    ) != 0;
    restart_done_resp <= ($urandom_range(99) == 0) ? 2'($urandom_range(3, 1)) : RespOkay;
    if (restart_enable_low != 0) begin
      restart_enable_low <= restart_enable_low - 1;
    end else if ($urandom_range(299) == 0) begin
      restart_enable_low <= $urandom_range(20, 1);
    end
    restart_enable <= restart_enable_low == 0;

    // Router sources hold a command until it is taken, and the bus lands a
    // command within four cycles
    for (int k = 0; k < 5; k++) begin
      if (!u_cmd.waited[k] || !cmd_rst_n) begin
        cmd_src_valid[k] <= $urandom_range(2) == 0;
        cmd_src_cmd[k] <= random_nco_cmd(TickW'($urandom), GenW'($urandom));
        cmd_src_cmd[k].chan <= ChanW'($urandom_range(5));
      end
    end
    cmd_bus_accept <= u_cmd.bus_valid && !u_cmd.bus_void
        && (u_cmd.bus_age == 2'd3 || $urandom_range(
        2
    ) == 0);
    // Commands near the sample tick, mostly of the slot's own generation
    nco_sample_valid <= $urandom_range(7) != 0;
    nco_tick_gap <= ($urandom_range(7) == 0) ? 4'($urandom) : 4'd0;
    nco_prep_done <= $urandom_range(1) == 0;
    nco_cmd_valid <= $urandom_range(2) == 0;
    nco_cmd <= nco_harness_cmd(random_nco_cmd(u_nco.sample_tick, u_nco.gen));
  end

  // The NCO harness leaves tap-set commands out, and its loads carry the
  // run's band and secondary length
  function automatic kg_nco_cmd_t nco_harness_cmd(input kg_nco_cmd_t cmd);
    nco_harness_cmd = cmd;
    if (cmd.op == CmdTapSet) nco_harness_cmd.op = kg_cmd_op_e'(3'd6);
    nco_harness_cmd.code.band = BandE1;
    nco_harness_cmd.code.sec_len_pilot = NcoSecLen;
  endfunction

  function automatic kg_nco_cmd_t random_nco_cmd(input logic [TickW-1:0] tick,
                                                 input logic [GenW-1:0] gen);
    kg_nco_cmd_t cmd;
    int unsigned pick;
    cmd  = '0;
    pick = $urandom_range(99);
    if (pick < 35) cmd.op = CmdRate;
    else if (pick < 55) cmd.op = CmdSlew;
    else if (pick < 70) cmd.op = CmdLoad;
    else if (pick < 80) cmd.op = CmdStart;
    else if (pick < 95) cmd.op = CmdStop;
    else cmd.op = kg_cmd_op_e'(3'd5 + 3'($urandom_range(2)));
    cmd.gen = ($urandom_range(3) != 0) ? gen : GenW'($urandom);
    cmd.apply_tick = tick + TickW'($urandom_range(12)) - TickW'(3);
    cmd.carr_rate = $urandom;
    cmd.code_rate = {1'b0, 31'($urandom)};
    cmd.carr_slew = $urandom;
    cmd.code_slew = PhaseW'(signed'(30'($urandom)));
    cmd.sec_slew = SecW'($urandom_range(60)) - SecW'(30);
    cmd.nco.carr_cycles = $urandom;
    cmd.nco.carr_phase = $urandom;
    cmd.nco.carr_rate = $urandom;
    cmd.nco.code_period = 16'($urandom);
    cmd.nco.code_sec = SecW'($urandom_range(24));
    cmd.nco.code_chip = ChipW'($urandom_range(E1CodeLen - 1));
    cmd.nco.code_frac = $urandom;
    cmd.nco.code_rate = {1'b0, 31'($urandom)};
    return cmd;
  endfunction

  initial begin
    wait (cycle == Cycles);
    $display("fifo pops %0d, AXI4-Lite writes %0d and reads %0d, arbiter grants %0d", fifo_pops,
             axil_writes, axil_reads, arb_grants);
    $display("DMA ring: %0d data bursts and %0d head writes", ring_data, ring_heads);
    $display(
        "DMA ring with errors: %0d halts, %0d restarts, %0d restarts after a halt that wrote data",
        ring_errors, ring_restarts, ring_data_restarted);
    $display(
        "NCO: %0d advances, %0d applied rates, %0d loads, %0d stops of an active slot, %0d stale drops",
        nco_advances, nco_rates, nco_loads, nco_stops, nco_stale);
    if (fifo_pops < 1000 || axil_writes < 1000 || axil_reads < 1000 || arb_grants < 1000
        || nco_advances < 1000 || nco_rates < 1000 || nco_loads < 1000 || nco_stops < 1000
        || nco_stale < 1000 || ring_data < 1000 || ring_heads < 1000 || ring_errors < 100
        || ring_restarts < 100 || ring_data_restarted < 20) begin
      $display("FAIL tb_formal_sim: too little traffic");
      $fatal(1);
    end
    $display(
        "Command router: %0d commands taken, %0d dropped, %0d after a wait of 12 cycles or more",
        cmd_grants, cmd_drops, cmd_long_waits);
    $display("Command router: longest wait %0d cycles", cmd_wait_max);
    if (cmd_grants < 1000 || cmd_drops < 100 || cmd_long_waits < 100) begin
      $display("FAIL tb_formal_sim: too little router traffic");
      $fatal(1);
    end
    $display("PASS tb_formal_sim");
    $finish;
  end

endmodule
