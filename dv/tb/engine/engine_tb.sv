// Engine array testbench: replays a generated case and logs what the array returns
module engine_tb;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgSmall;
  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned NumReaders = NumChan + 1;
  localparam int unsigned NumSecReaders = NumChan;
  localparam int unsigned ReaderIdW = $clog2(NumReaders);
  localparam int unsigned SecReaderIdW = $clog2(NumSecReaders);
  localparam int unsigned NumPorts = 5;
  localparam int unsigned CmdW = $bits(kg_nco_cmd_t);
  localparam int unsigned CfgW = $bits(kg_corr_cfg_t);

  typedef logic [CmdW-1:0] cmd_bits_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Engine array ports
  logic [1:0] tick_phase;
  kg_tick_sample_t sample;
  logic sample_valid;
  kg_corr_cfg_t corr_cfg[NumChan];
  logic [LfsrW-1:0] lfsr_taps_a[8];
  logic [LfsrW-1:0] lfsr_taps_b[8];

  logic [NumChan-1:0] code_rd_valid;
  logic [CodeAddrW-1:0] code_rd_addr[NumChan];
  logic [NumChan-1:0] code_rd_grant;
  logic code_rsp_valid;
  logic [ReaderIdW-1:0] code_rsp_id;
  logic [31:0] code_rsp_data;
  logic [NumChan-1:0] sec_rd_valid;
  logic [SecAddrW-1:0] sec_rd_addr[NumChan];
  logic [NumChan-1:0] sec_rd_grant;
  logic sec_rsp_valid;
  logic [SecReaderIdW-1:0] sec_rsp_id;
  logic [31:0] sec_rsp_data;

  kg_nco_cmd_t cmd[NumPorts];
  logic [NumPorts-1:0] cmd_valid;
  logic [NumPorts-1:0] cmd_ready;

  kg_dump_t dump;
  logic dump_valid;
  logic dump_ready;
  kg_prompt_t prompt;
  logic prompt_valid;
  kg_probe_req_t probe_req;
  logic probe_req_valid;
  logic probe_req_ready;
  kg_probe_rsp_t probe_rsp;
  logic probe_rsp_valid;
  logic snap_req;
  logic [TickW-1:0] snap_tick;
  kg_probe_rsp_t snap_nco;
  logic snap_nco_valid;
  logic [NumChan-1:0] chan_active;
  logic [GenW-1:0] chan_gen[NumChan];
  kg_corr_events_t events;

  // Code memory ports
  logic [NumReaders-1:0] mem_rd_valid;
  logic [CodeAddrW-1:0] mem_rd_addr[NumReaders];
  logic [NumReaders-1:0] mem_rd_grant;
  kg_mem_req_t host_req;
  logic host_req_valid;
  logic host_req_ready;
  kg_mem_rsp_t host_rsp;
  logic host_rsp_valid;

  kg_corr #(
      .Cfg(Cfg)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .tick_phase(tick_phase),
      .sample(sample),
      .sample_valid(sample_valid),
      .corr_cfg(corr_cfg),
      .lfsr_taps_a(lfsr_taps_a),
      .lfsr_taps_b(lfsr_taps_b),
      .code_rd_valid(code_rd_valid),
      .code_rd_addr(code_rd_addr),
      .code_rd_grant(code_rd_grant),
      .code_rsp_valid(code_rsp_valid),
      .code_rsp_id(code_rsp_id),
      .code_rsp_data(code_rsp_data),
      .sec_rd_valid(sec_rd_valid),
      .sec_rd_addr(sec_rd_addr),
      .sec_rd_grant(sec_rd_grant),
      .sec_rsp_valid(sec_rsp_valid),
      .sec_rsp_id(sec_rsp_id),
      .sec_rsp_data(sec_rsp_data),
      .loop_cmd(cmd[0]),
      .loop_cmd_valid(cmd_valid[0]),
      .loop_cmd_ready(cmd_ready[0]),
      .lock_cmd(cmd[1]),
      .lock_cmd_valid(cmd_valid[1]),
      .lock_cmd_ready(cmd_ready[1]),
      .handover_cmd(cmd[2]),
      .handover_cmd_valid(cmd_valid[2]),
      .handover_cmd_ready(cmd_ready[2]),
      .acq_cmd(cmd[3]),
      .acq_cmd_valid(cmd_valid[3]),
      .acq_cmd_ready(cmd_ready[3]),
      .host_cmd(cmd[4]),
      .host_cmd_valid(cmd_valid[4]),
      .host_cmd_ready(cmd_ready[4]),
      .dump(dump),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .prompt(prompt),
      .prompt_valid(prompt_valid),
      .probe_req(probe_req),
      .probe_req_valid(probe_req_valid),
      .probe_req_ready(probe_req_ready),
      .probe_rsp(probe_rsp),
      .probe_rsp_valid(probe_rsp_valid),
      .snap_req(snap_req),
      .snap_tick(snap_tick),
      .snap_nco(snap_nco),
      .snap_nco_valid(snap_nco_valid),
      .chan_active(chan_active),
      .chan_gen(chan_gen),
      .events(events)
  );

  // Reader NumChan belongs to acquisition and stays idle here
  always_comb begin
    mem_rd_valid = {1'b0, code_rd_valid};
    for (int c = 0; c < NumChan; c++) mem_rd_addr[c] = code_rd_addr[c];
    mem_rd_addr[NumChan] = '0;
    code_rd_grant = mem_rd_grant[NumChan-1:0];
  end

  kg_code_mem #(
      .Cfg(Cfg),
      .NumReaders(NumReaders),
      .NumSecReaders(NumSecReaders)
  ) u_code_mem (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(mem_rd_valid),
      .rd_addr(mem_rd_addr),
      .rd_grant(mem_rd_grant),
      .rsp_valid(code_rsp_valid),
      .rsp_id(code_rsp_id),
      .rsp_data(code_rsp_data),
      .sec_rd_valid(sec_rd_valid),
      .sec_rd_addr(sec_rd_addr),
      .sec_rd_grant(sec_rd_grant),
      .sec_rsp_valid(sec_rsp_valid),
      .sec_rsp_id(sec_rsp_id),
      .sec_rsp_data(sec_rsp_data),
      .lfsr_taps_a(lfsr_taps_a),
      .lfsr_taps_b(lfsr_taps_b),
      .host_req(host_req),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_rsp(host_rsp),
      .host_rsp_valid(host_rsp_valid)
  );

  // Case files
  string case_dir;
  int events_fd;
  int samples_fd;
  int log_fd;
  longint unsigned num_ticks;
  logic [TickW-1:0] tick_base;
  int sample_phase;
  int resume_midtick;

  // Time base
  longint unsigned tick_now;
  longint unsigned cycle;

  // Stimulus queues
  cmd_bits_t cmd_queue[NumPorts][$];
  kg_mem_req_t mem_queue[$];
  logic [TickW-1:0] snap_queue[$];
  kg_probe_req_t probe_queue[$];
  int ready_percent;
  int reset_cycles;
  longint unsigned next_event_tick;
  string next_event_kind;
  bit events_done;
  int accepted[NumPorts];

  function automatic void read_event_head();
    int code;
    code = $fscanf(events_fd, "%d %s", next_event_tick, next_event_kind);
    if (code != 2) begin
      $display("engine_tb: malformed event file");
      $fatal(1);
    end
  endfunction

  // Runs every event stamped with the current tick
  task automatic run_events(input longint unsigned tick);
    int code;
    int port;
    int chan;
    cmd_bits_t bits;
    logic [CfgW-1:0] cfg_bits;
    logic [15:0] addr;
    logic [31:0] data;
    logic [TickW-1:0] stamp;
    kg_mem_req_t request;
    kg_probe_req_t probe;
    while (!events_done && next_event_tick == tick) begin
      case (next_event_kind)
        "M": begin
          code = $fscanf(events_fd, "%h %h", addr, data);
          request.write = 1'b1;
          request.addr = addr;
          request.data = data;
          mem_queue.push_back(request);
        end
        "F": begin
          code = $fscanf(events_fd, "%d %h", chan, cfg_bits);
          corr_cfg[chan] = kg_corr_cfg_t'(cfg_bits);
        end
        "B": code = $fscanf(events_fd, "%d", ready_percent);
        "C": begin
          code = $fscanf(events_fd, "%d %h", port, bits);
          cmd_queue[port].push_back(bits);
        end
        "S": begin
          code = $fscanf(events_fd, "%h", stamp);
          snap_queue.push_back(stamp);
        end
        "P": begin
          code = $fscanf(events_fd, "%d %h", chan, stamp);
          probe.chan = ChanW'(chan);
          probe.tick = stamp;
          probe_queue.push_back(probe);
        end
        "R": code = $fscanf(events_fd, "%d", reset_cycles);
        "E": begin
          events_done = 1'b1;
          code = 1;
        end
        default: begin
          $display("engine_tb: unknown event %s", next_event_kind);
          $fatal(1);
        end
      endcase
      if (code < 1) begin
        $display("engine_tb: bad arguments for event %s", next_event_kind);
        $fatal(1);
      end
      if (!events_done) read_event_head();
    end
  endtask

  initial begin
    int code;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("engine_tb: +case=<folder> missing");
      $fatal(1);
    end
    events_fd = $fopen({case_dir, "/events.txt"}, "r");
    samples_fd = $fopen({case_dir, "/samples.hex"}, "r");
    log_fd = $fopen({case_dir, "/tb_log.txt"}, "w");
    if (events_fd == 0 || samples_fd == 0 || log_fd == 0) begin
      $display("engine_tb: cannot open the case files in %s", case_dir);
      $fatal(1);
    end
    code = $fscanf(events_fd, "%d %h %d %d", num_ticks, tick_base, sample_phase, resume_midtick);
    if (code != 4) begin
      $display("engine_tb: malformed case header");
      $fatal(1);
    end
    $fdisplay(log_fd, "W %0d %0d %0d %0d %0d", $bits(kg_nco_cmd_t), $bits(kg_corr_cfg_t),
              $bits(kg_dump_t), $bits(kg_probe_rsp_t), $bits(kg_prompt_t));
    read_event_head();
  end

  // Tick and sample stream. Sample n is held for the four cycles of tick n. sample_valid is high
  // in all four cycles, or in cycle sample_phase alone when the case gives one. Like the front
  // end, the stream is idle in reset and resumes at the next tick boundary after it, unless the
  // case asks for it to resume in the middle of a tick.
  logic [2*$bits(kg_sample_t)-1:0] sample_word;
  logic sample_gate;

  always @(posedge clk) begin
    int code;
    cycle <= cycle + 1;
    tick_phase <= tick_phase + 2'd1;
    if (!rst_n) sample_gate <= 1'b0;
    else if (tick_phase == 2'd3 || resume_midtick != 0) sample_gate <= 1'b1;
    sample_valid <= rst_n && (sample_gate || tick_phase == 2'd3 || resume_midtick != 0) &&
        (sample_phase < 0 || (tick_phase + 2'd1) == 2'(sample_phase));
    if (tick_phase == 2'd3) begin
      tick_now <= tick_now + 1;
      code = $fscanf(samples_fd, "%h", sample_word);
      if (code != 1) sample_word = '0;
      sample.tick <= tick_base + TickW'(tick_now + 1);
      sample.e1   <= kg_sample_t'(sample_word[17:9]);
      sample.e5a  <= kg_sample_t'(sample_word[8:0]);
    end
  end

  initial begin
    cycle = 0;
    tick_phase = 2'd3;
    tick_now = '1;
    sample = '0;
    sample_valid = 1'b0;
    sample_gate = 1'b0;
    rst_n = 1'b1;
    for (int c = 0; c < NumChan; c++) corr_cfg[c] = '0;
    cmd_valid = '0;
    for (int p = 0; p < NumPorts; p++) begin
      cmd[p] = '0;
      accepted[p] = 0;
    end
    host_req_valid = 1'b0;
    host_req = '0;
    probe_req_valid = 1'b0;
    probe_req = '0;
    snap_req = 1'b0;
    snap_tick = '0;
    dump_ready = 1'b1;
    ready_percent = 100;
    reset_cycles = 0;
    events_done = 1'b0;
    // A falling edge, so that asynchronously reset flops see it from the start
    #1 rst_n = 1'b0;
  end

  // Event reader and reset control. The events of tick n are read in the last cycle of tick n-1,
  // so that they are presented from its first cycle.
  always @(posedge clk) begin
    if (tick_phase == 2'd3 && !events_done) run_events(tick_now + 1);
    if (reset_cycles > 0) begin
      if (rst_n) $fdisplay(log_fd, "R %0d %0d %0d", tick_now, tick_phase, cycle);
      rst_n <= 1'b0;
      reset_cycles <= reset_cycles - 1;
    end else if (!rst_n && cycle > 2) begin
      rst_n <= 1'b1;
      $fdisplay(log_fd, "r %0d %0d %0d", tick_now, tick_phase, cycle);
    end
    if (events_done && tick_now >= num_ticks) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (cmd_queue[p].size() != 0 || cmd_valid[p]) begin
          $fdisplay(log_fd, "U %0d %0d", p, cmd_queue[p].size() + int'(cmd_valid[p]));
        end
      end
      for (int c = 0; c < NumChan; c++) begin
        $fdisplay(log_fd, "Z %0d %0d %0d", c, chan_active[c], chan_gen[c]);
      end
      $fdisplay(log_fd, "END %0d", cycle);
      $fclose(log_fd);
      $finish;
    end
  end

  // Command ports
  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (cmd_valid[p] && cmd_ready[p]) begin
        $fdisplay(log_fd, "A %0d %0d %0d %0d %0d", p, accepted[p], tick_now, tick_phase, cycle);
        accepted[p] = accepted[p] + 1;
        cmd_valid[p] <= 1'b0;
      end
      if ((!cmd_valid[p] || cmd_ready[p]) && cmd_queue[p].size() != 0) begin
        cmd[p] <= kg_nco_cmd_t'(cmd_queue[p].pop_front());
        cmd_valid[p] <= 1'b1;
      end
    end
  end

  // Host port of the code memory
  always @(posedge clk) begin
    if (host_req_valid && host_req_ready) begin
      host_req_valid <= 1'b0;
      if (mem_queue.size() == 0) $fdisplay(log_fd, "h %0d %0d", tick_now, cycle);
    end
    if ((!host_req_valid || host_req_ready) && mem_queue.size() != 0) begin
      host_req <= mem_queue.pop_front();
      host_req_valid <= 1'b1;
    end
    if (host_rsp_valid) $fdisplay(log_fd, "H %0d %h", tick_now, host_rsp.data);
  end

  // Snapshots and probes
  always @(posedge clk) begin
    snap_req <= 1'b0;
    if (snap_queue.size() != 0 && rst_n) begin
      snap_req  <= 1'b1;
      snap_tick <= snap_queue.pop_front();
    end
    if (probe_req_valid && probe_req_ready) begin
      probe_req_valid <= 1'b0;
      $fdisplay(log_fd, "p %0d %0d %0d", tick_now, tick_phase, cycle);
    end
    if ((!probe_req_valid || probe_req_ready) && probe_queue.size() != 0) begin
      probe_req <= probe_queue.pop_front();
      probe_req_valid <= 1'b1;
    end
    if (snap_nco_valid) $fdisplay(log_fd, "N %0d %0d %h", tick_now, cycle, snap_nco);
    if (probe_rsp_valid) $fdisplay(log_fd, "Q %0d %0d %h", tick_now, cycle, probe_rsp);
  end

  // Dump sink with random backpressure
  always @(posedge clk) begin
    if (dump_valid && dump_ready) $fdisplay(log_fd, "D %0d %0d %h", tick_now, cycle, dump);
    if (prompt_valid) $fdisplay(log_fd, "T %0d %0d %h", tick_now, cycle, prompt);
    if (|events) $fdisplay(log_fd, "V %0d %0d %b", tick_now, cycle, events);
    dump_ready <= $urandom_range(99) < ready_percent;
  end

  // Handshake rules seen from outside. A violation is logged and the run goes on, so that the
  // checker reports it with everything else.
  function automatic void violation(input string name);
    $fdisplay(log_fd, "X %0d %0d %s", tick_now, cycle, name);
  endfunction

  property hold_until_ready(valid, ready, data);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_dump_hold :
  assert property (hold_until_ready(dump_valid, dump_ready, dump))
  else violation("dump changed or dropped before dump_ready");

  for (genvar p = 0; p < NumPorts; p++) begin : g_cmd_reset
    a_no_accept_in_reset :
    assert property (@(posedge clk) !rst_n |-> !cmd_ready[p])
    else violation($sformatf("command port %0d ready in reset", p));
  end

  a_no_dump_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dump_valid)
  else violation("dump_valid in reset");

  a_no_snap_in_reset :
  assert property (@(posedge clk) !rst_n |-> !snap_nco_valid && !probe_rsp_valid && !prompt_valid)
  else violation("snapshot, probe or prompt valid in reset");

  a_no_probe_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !probe_req_ready)
  else violation("probe_req_ready in reset");

  a_no_host_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !host_req_ready)
  else violation("host_req_ready in reset");

  // Functional coverage: pending commands of a slot that fall due on the same
  // sample, as {stop, load, rate, slew}
  covergroup cg_cmd_meet with function sample (logic [3:0] due);
    coverpoint due {
      bins slew_alone = {4'b0001};
      bins rate_alone = {4'b0010};
      bins load_alone = {4'b0100};
      bins stop_alone = {4'b1000};
      bins rate_slew = {4'b0011, 4'b0111, 4'b1011, 4'b1111};
      bins load_slew = {4'b0101, 4'b0111, 4'b1101, 4'b1111};
      bins load_rate = {4'b0110, 4'b0111, 4'b1110, 4'b1111};
      bins stop_slew = {4'b1001, 4'b1011, 4'b1101, 4'b1111};
      bins stop_rate = {4'b1010, 4'b1011, 4'b1110, 4'b1111};
      bins stop_load = {4'b1100, 4'b1101, 4'b1110, 4'b1111};
    }
  endgroup

  cg_cmd_meet cmd_meet = new();

  // A tap-set boundary and the commands due on the same sample, as {stop, load, rate, slew}
  covergroup cg_tapset_meet with function sample (logic [3:0] due);
    coverpoint due {
      bins tapset_alone = {4'b0000};
      bins tapset_slew = {4'b0001, 4'b0011};
      bins tapset_rate = {4'b0010, 4'b0011};
      bins tapset_load = {[4'b0100 : 4'b0111]};
      bins tapset_stop = {[4'b1000 : 4'b1111]};
    }
  endgroup

  cg_tapset_meet tapset_meet = new();

  // The engine's NCO datapath decides one slot per cycle
  for (genvar e = 0; e < Cfg.num_engines; e++) begin : g_cov_engine
    logic [3:0] due;

    assign due = {
      u_corr.g_engine[e].u_engine.u_nco.due_stop,
      u_corr.g_engine[e].u_engine.u_nco.due_load,
      u_corr.g_engine[e].u_engine.u_nco.due_rate,
      u_corr.g_engine[e].u_engine.u_nco.due_slew
    };

    always @(posedge clk)
      if (rst_n && u_corr.g_engine[e].u_engine.u_nco.go && (due != '0))
        cmd_meet.sample(due);

    // The tap-set decision comes one cycle after the other commands of its slot
    logic go_q;
    logic [3:0] due_q;

    always @(posedge clk) begin
      go_q  <= u_corr.g_engine[e].u_engine.u_nco.go;
      due_q <= due;
      if (rst_n && go_q && u_corr.g_engine[e].u_engine.u_nco.due_tapset) tapset_meet.sample(due_q);
    end
  end

endmodule
