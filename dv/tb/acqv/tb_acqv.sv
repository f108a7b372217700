// kg_acq replay testbench: decimated samples, host and channel jobs, map reads, all logged
module tb_acqv;
  import kg_pkg::*;

  parameter bit Shipped = 1'b0;
  string CaseDir = "build/acqv/case";
  parameter int unsigned PollCycles = 256;
  parameter longint unsigned MaxCycles = 64'd400_000_000;

  localparam kg_cfg_t Cfg = Shipped ? KgCfgShipped : KgCfgSmall;
  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned NumReaders = NumChan + 1;
  localparam int unsigned AcqReader = NumChan;
  localparam int unsigned NumCells = Cfg.num_lanes * Cfg.num_dopp_slots;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Time base: phase 0 of tick 0 is the first cycle after reset release
  // ---------------------------------------------------------------------------

  logic [1:0] tick_phase = '0;
  logic [TickW-1:0] time_now = '0;
  longint unsigned cycle = 0;
  bit time_run = 1'b0;
  logic rst_q = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_q <= rst_n;
    if (rst_n) time_run <= 1'b1;
    if (time_run) begin
      tick_phase <= tick_phase + 2'd1;
      if (tick_phase == 2'd3) time_now <= time_now + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // DUT and code memory
  // ---------------------------------------------------------------------------

  kg_word_t param[AcqParamWords];
  kg_acq_sample_t sample;
  logic sample_valid;
  logic [31:0] decim_code_rate;
  logic [31:0] decim_code_rate_seen;
  kg_acq_job_t host_job;
  logic host_job_valid;
  logic host_job_ready;
  kg_acq_job_t chan_job;
  logic chan_job_valid;
  logic chan_job_ready;
  logic acq_rd_valid;
  logic [CodeAddrW-1:0] acq_rd_addr;
  logic acq_rd_grant;
  logic code_rsp_valid;
  logic [$clog2(NumReaders)-1:0] code_rsp_id;
  logic [31:0] code_rsp_data;
  kg_nco_cmd_t cmd;
  logic cmd_valid;
  logic cmd_ready;
  kg_acq_result_t result;
  logic result_valid;
  kg_mem_req_t rd_req;
  logic rd_req_valid;
  logic rd_req_ready;
  kg_mem_rsp_t rd_rsp;
  logic rd_rsp_valid;
  kg_acq_events_t events;

  kg_acq #(
      .Cfg           (Cfg),
      .NumCodeReaders(NumReaders)
  ) u_acq (
      .clk            (clk),
      .rst_n          (rst_n),
      .param          (param),
      .time_now       (time_now),
      .sample         (sample),
      .sample_valid   (sample_valid),
      .decim_code_rate(decim_code_rate),
      .host_job       (host_job),
      .host_job_valid (host_job_valid),
      .host_job_ready (host_job_ready),
      .chan_job       (chan_job),
      .chan_job_valid (chan_job_valid),
      .chan_job_ready (chan_job_ready),
      .code_rd_valid  (acq_rd_valid),
      .code_rd_addr   (acq_rd_addr),
      .code_rd_grant  (acq_rd_grant),
      .code_rsp_valid (code_rsp_valid),
      .code_rsp_id    (code_rsp_id),
      .code_rsp_data  (code_rsp_data),
      .cmd            (cmd),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .result         (result),
      .result_valid   (result_valid),
      .rd_req         (rd_req),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_rsp         (rd_rsp),
      .rd_rsp_valid   (rd_rsp_valid),
      .events         (events)
  );

  logic [NumReaders-1:0] code_rd_valid;
  logic [CodeAddrW-1:0] code_rd_addr[NumReaders];
  logic [NumReaders-1:0] code_rd_grant;
  logic [NumChan-1:0] sec_rd_valid;
  logic [SecAddrW-1:0] sec_rd_addr[NumChan];
  logic [NumChan-1:0] sec_rd_grant;
  logic sec_rsp_valid;
  logic [$clog2(NumChan)-1:0] sec_rsp_id;
  logic [31:0] sec_rsp_data;
  logic [LfsrW-1:0] lfsr_taps_a[1 << LfsrSetW];
  logic [LfsrW-1:0] lfsr_taps_b[1 << LfsrSetW];
  kg_mem_req_t code_host_req;
  logic code_host_req_valid;
  logic code_host_req_ready;
  kg_mem_rsp_t code_host_rsp;
  logic code_host_rsp_valid;

  // Other readers load the arbiter with random reads
  logic [NumChan-1:0] other_valid;
  logic [CodeAddrW-1:0] other_addr[NumChan];
  int unsigned other_load_pct = 0;

  always_comb begin
    code_rd_valid = {acq_rd_valid, other_valid};
    for (int reader = 0; reader < NumChan; reader++) code_rd_addr[reader] = other_addr[reader];
    code_rd_addr[AcqReader] = acq_rd_addr;
    acq_rd_grant = code_rd_grant[AcqReader];
  end

  always @(posedge clk) begin
    for (int reader = 0; reader < NumChan; reader++) begin
      if (!rst_n) begin
        other_valid[reader] <= 1'b0;
        other_addr[reader]  <= '0;
      end else if (!other_valid[reader] || code_rd_grant[reader]) begin
        other_valid[reader] <= ($urandom_range(99) < other_load_pct);
        other_addr[reader]  <= CodeAddrW'($urandom);
      end
    end
  end

  assign sec_rd_valid = '0;
  always_comb for (int reader = 0; reader < NumChan; reader++) sec_rd_addr[reader] = '0;

  kg_code_mem #(
      .Cfg          (Cfg),
      .NumReaders   (NumReaders),
      .NumSecReaders(NumChan)
  ) u_code_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (code_rd_valid),
      .rd_addr       (code_rd_addr),
      .rd_grant      (code_rd_grant),
      .rsp_valid     (code_rsp_valid),
      .rsp_id        (code_rsp_id),
      .rsp_data      (code_rsp_data),
      .sec_rd_valid  (sec_rd_valid),
      .sec_rd_addr   (sec_rd_addr),
      .sec_rd_grant  (sec_rd_grant),
      .sec_rsp_valid (sec_rsp_valid),
      .sec_rsp_id    (sec_rsp_id),
      .sec_rsp_data  (sec_rsp_data),
      .lfsr_taps_a   (lfsr_taps_a),
      .lfsr_taps_b   (lfsr_taps_b),
      .host_req      (code_host_req),
      .host_req_valid(code_host_req_valid),
      .host_req_ready(code_host_req_ready),
      .host_rsp      (code_host_rsp),
      .host_rsp_valid(code_host_rsp_valid)
  );

  // ---------------------------------------------------------------------------
  // Log
  // ---------------------------------------------------------------------------

  int log_fd;
  int errors = 0;

  task automatic log_error(input string text);
    errors++;
    $fdisplay(log_fd, "ERR %0d %s", cycle, text);
    $display("tb_acqv: ERROR cycle %0d: %s", cycle, text);
  endtask

  // ---------------------------------------------------------------------------
  // Decimated sample source
  // ---------------------------------------------------------------------------

  // Each line of samples.hex is the tick of the strobe and the 8-bit I and Q.
  // The strobe is placed in phase 1 of that tick, as the E1 decimator does.
  int sample_fd;
  longint unsigned samples_sent = 0;
  bit sample_have = 1'b0;
  bit samples_done = 1'b0;
  logic [TickW-1:0] next_tick;
  logic [7:0] next_i;
  logic [7:0] next_q;

  task automatic fetch_sample();
    int count;
    count = $fscanf(sample_fd, "%h %h %h", next_tick, next_i, next_q);
    sample_have = (count == 3);
    if (!sample_have) samples_done = 1'b1;
  endtask

  always @(posedge clk) begin
    sample_valid <= 1'b0;
    if (time_run && sample_have && tick_phase == 2'd0 && time_now == next_tick) begin
      // Driven at the end of phase 0, so the strobe is seen in phase 1
      sample.i <= next_i;
      sample.q <= next_q;
      sample_valid <= 1'b1;
      samples_sent <= samples_sent + 1;
      fetch_sample();
    end else if (time_run && sample_have && tick_phase == 2'd0 && kg_tick_reached(
            time_now, next_tick
        ) && time_now != next_tick) begin
      log_error($sformatf("sample for tick %0d missed", next_tick));
      fetch_sample();
    end
  end

  // ---------------------------------------------------------------------------
  // Port monitors
  // ---------------------------------------------------------------------------

  int unsigned cmd_ready_pct = 100;
  bit in_reset_window;
  longint unsigned result_count = 0;

  assign in_reset_window = !rst_n || !rst_q;

  always @(posedge clk) begin
    if (rst_n) cmd_ready <= ($urandom_range(99) < cmd_ready_pct);
    else cmd_ready <= 1'b0;
  end

  always @(posedge clk) begin
    if (in_reset_window) begin
      decim_code_rate_seen <= '0;
      if (host_job_ready || chan_job_ready || rd_req_ready)
        log_error("a port is ready in reset or in the first cycle after it");
      if (result_valid || cmd_valid || rd_rsp_valid || (events != '0))
        log_error("an output is valid in reset or in the first cycle after it");
    end else begin
      if (result_valid) begin
        result_count <= result_count + 1;
        $fdisplay(log_fd, "RES %0d %0d %0d %h", cycle, time_now, samples_sent, result);
      end
      // Sample on which the sequencer takes the job's time link, which the
      // checker needs exactly once the stream runs off the nominal rate
      if (u_acq.u_ctrl.mod_start) begin
        $fdisplay(log_fd, "SNAP %0d %0d %0d", cycle, time_now, samples_sent - 1);
      end
      // Decimator rate requested by the job
      if (decim_code_rate != decim_code_rate_seen) begin
        $fdisplay(log_fd, "DR %0d %0d %0d %h", cycle, time_now, samples_sent, decim_code_rate);
      end
      decim_code_rate_seen <= decim_code_rate;
      if (cmd_valid && cmd_ready) begin
        $fdisplay(log_fd, "CMD %0d %0d %0d %h", cycle, time_now, samples_sent, cmd);
      end
      if (events != '0) begin
        $fdisplay(log_fd, "EV %0d %0d %0d %b", cycle, time_now, samples_sent, events);
      end
      if (events.job_done != result_valid) log_error("job_done does not match result_valid");
    end
  end

  // A held load command keeps its value until it is taken
  kg_nco_cmd_t cmd_last;
  logic cmd_wait;
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_wait <= 1'b0;
    end else begin
      if (cmd_wait && (!cmd_valid || cmd != cmd_last))
        log_error("cmd dropped or changed before cmd_ready");
      cmd_wait <= cmd_valid && !cmd_ready;
      cmd_last <= cmd;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel job holder: a channel's request stays up until it is taken
  // ---------------------------------------------------------------------------

  kg_acq_job_t chan_pending[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      chan_job_valid <= 1'b0;
    end else begin
      if (chan_job_valid && chan_job_ready) begin
        $fdisplay(log_fd, "ACC chan %0d %0d %0d %0d", cycle, time_now, samples_sent, chan_job.id);
        void'(chan_pending.pop_front());
      end
      if (chan_pending.size() > 0) begin
        chan_job <= chan_pending[0];
        chan_job_valid <= 1'b1;
      end else begin
        chan_job_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host read port
  // ---------------------------------------------------------------------------

  // Script tasks drive and sample at the falling edge, so a value seen there is
  // the one the design samples at the next rising edge
  bit read_busy = 1'b0;
  localparam int unsigned ReadWaitCycles = 8;

  task automatic host_read(input logic [15:0] addr, output logic [31:0] data);
    bit accepted;
    @(negedge clk);
    while (read_busy) @(negedge clk);
    read_busy = 1'b1;
    rd_req.write = 1'b0;
    rd_req.addr = addr;
    rd_req.data = '0;
    rd_req_valid = 1'b1;
    do begin
      #1 accepted = rd_req_ready;
      @(negedge clk);
    end while (!accepted);
    rd_req_valid = 1'b0;
    #1;
    for (int wait_cycles = 1; wait_cycles < ReadWaitCycles && !rd_rsp_valid; wait_cycles++) begin
      @(negedge clk);
      #1;
    end
    if (!rd_rsp_valid)
      log_error($sformatf(
                "no read response within %0d cycles of acceptance (0x%h)", ReadWaitCycles, addr));
    data = rd_rsp.data;
    read_busy = 1'b0;
  endtask

  // Last dwell start and sample offset, polled while a job runs
  logic [31:0] last_s0 = '1;
  logic [31:0] last_status = '1;

  // Verification dwells of one cell can start on the same sample count, so a
  // dwell start is logged even when S0 reads the same. S0 is set a few tens of
  // cycles after the start pulse.
  int unsigned dwell_starts_pending = 0;
  longint unsigned dwell_start_cycle = 0;
  always @(posedge clk) begin
    if (u_acq.dwell_start) begin
      dwell_starts_pending++;
      dwell_start_cycle = cycle;
    end
  end

  task automatic poll_registers();
    logic [31:0] value;
    host_read(16'h1005, value);
    if (value != last_s0 || (dwell_starts_pending != 0 && cycle > dwell_start_cycle + 64)) begin
      $fdisplay(log_fd, "S0 %0d %0d %0d %0d", cycle, time_now, samples_sent, value);
      last_s0 = value;
      dwell_starts_pending = 0;
    end
    host_read(16'h1004, value);
    if (value[15:0] != last_status[15:0]) begin
      $fdisplay(log_fd, "ST %0d %0d %0d %h", cycle, time_now, samples_sent, value);
      last_status = value;
    end
  endtask

  initial begin
    longint unsigned next_poll = 0;
    forever begin
      @(negedge clk);
      if (rst_n && rst_q && cycle >= next_poll) begin
        next_poll = cycle + PollCycles;
        poll_registers();
      end
    end
  end

  task automatic read_map();
    logic [31:0] value;
    $fdisplay(log_fd, "MAPBEGIN %0d %0d %0d", cycle, time_now, samples_sent);
    for (int unsigned addr = 16'h1000; addr <= 16'h100C; addr++) begin
      host_read(16'(addr), value);
      $fdisplay(log_fd, "REG %h %h", addr[15:0], value);
    end
    for (int unsigned cell_index = 0; cell_index < NumCells; cell_index++) begin
      host_read(16'(cell_index), value);
      $fdisplay(log_fd, "MAP %0d %h", cell_index, value);
    end
    $fdisplay(log_fd, "MAPEND %0d %0d %0d", cycle, time_now, samples_sent);
  endtask

  // ---------------------------------------------------------------------------
  // Code RAM writes through the memory's host port
  // ---------------------------------------------------------------------------

  task automatic code_access(input bit write, input logic [15:0] addr, input logic [31:0] data);
    bit accepted;
    @(negedge clk);
    code_host_req.write = write;
    code_host_req.addr  = addr;
    code_host_req.data  = data;
    code_host_req_valid = 1'b1;
    do begin
      #1 accepted = code_host_req_ready;
      @(negedge clk);
    end while (!accepted);
    code_host_req_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------

  task automatic wait_results(input longint unsigned target);
    while (result_count < target) begin
      @(posedge clk);
      if (samples_done) begin
        log_error("sample file ran out while waiting for results");
        finish_run();
      end
      if (cycle > MaxCycles) begin
        log_error("cycle watchdog expired while waiting for results");
        finish_run();
      end
    end
  endtask

  // Called at a falling edge. With hold clear the job is offered for one cycle.
  task automatic offer_host_job(input kg_acq_job_t job, input bit hold);
    host_job = job;
    host_job_valid = 1'b1;
    forever begin
      #1;
      if (host_job_ready) begin
        @(posedge clk);
        $fdisplay(log_fd, "ACC host %0d %0d %0d %0d", cycle, time_now, samples_sent, job.id);
        break;
      end
      if (!hold) begin
        $fdisplay(log_fd, "REFUSED host %0d %0d %0d %0d", cycle, time_now, samples_sent, job.id);
        @(posedge clk);
        #1;
        if (!events.queue_full) log_error("refused host job without a queue_full pulse after it");
        break;
      end
      @(negedge clk);
      if (cycle > MaxCycles) begin
        log_error("cycle watchdog expired while offering a job");
        finish_run();
      end
    end
    @(negedge clk);
    host_job_valid = 1'b0;
  endtask

  task automatic finish_run();
    $fdisplay(log_fd, "END %0d %0d %0d errors=%0d", cycle, time_now, samples_sent, errors);
    $fclose(log_fd);
    if (errors != 0) $display("tb_acqv: FAIL with %0d testbench errors", errors);
    else $display("tb_acqv: run complete");
    $finish;
  endtask

  initial begin
    int script_fd;
    logic script_done;
    string op;
    logic [255:0] word;
    logic [255:0] word2;
    longint unsigned number;
    int count;
    logic [31:0] value;

    rd_req = '0;
    rd_req_valid = 1'b0;
    host_job = '0;
    host_job_valid = 1'b0;
    code_host_req = '0;
    code_host_req_valid = 1'b0;
    for (int word_index = 0; word_index < AcqParamWords; word_index++) param[word_index] = '0;

    if (!$value$plusargs("CaseDir=%s", CaseDir)) CaseDir = "build/acqv/case";
    log_fd = $fopen({CaseDir, "/tb.log"}, "w");
    script_fd = $fopen({CaseDir, "/script.txt"}, "r");
    sample_fd = $fopen({CaseDir, "/samples.hex"}, "r");
    if (log_fd == 0 || script_fd == 0 || sample_fd == 0) begin
      $display("tb_acqv: FAIL cannot open case files in %s", CaseDir);
      $finish;
    end
    fetch_sample();

    script_done = 1'b0;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      count = $fscanf(script_fd, "%s", op);
      if (count != 1 || script_done) break;
      case (op)
        "param": begin
          count = $fscanf(script_fd, "%d %h", number, value);
          param[number] = value;
        end
        "code": begin
          count = $fscanf(script_fd, "%h %h", number, value);
          code_access(1'b1, 16'(number), value);
        end
        "load": begin
          count = $fscanf(script_fd, "%d", number);
          other_load_pct = int'(number);
        end
        "cmdready": begin
          count = $fscanf(script_fd, "%d", number);
          cmd_ready_pct = int'(number);
        end
        "until": begin
          count = $fscanf(script_fd, "%d", number);
          while (!kg_tick_reached(time_now, TickW'(number))) @(posedge clk);
        end
        "job": begin
          count = $fscanf(script_fd, "%h", word);
          @(negedge clk);
          offer_host_job(kg_acq_job_t'(word), 1'b1);
        end
        "job1": begin
          count = $fscanf(script_fd, "%h", word);
          @(negedge clk);
          offer_host_job(kg_acq_job_t'(word), 1'b0);
        end
        "chan": begin
          count = $fscanf(script_fd, "%h", word);
          chan_pending.push_back(kg_acq_job_t'(word));
        end
        "both": begin
          // Host and channel offered in one cycle: the host job is taken
          count = $fscanf(script_fd, "%h %h", word, word2);
          @(negedge clk);
          chan_pending.push_back(kg_acq_job_t'(word2));
          @(negedge clk);
          offer_host_job(kg_acq_job_t'(word), 1'b1);
        end
        "results": begin
          count = $fscanf(script_fd, "%d", number);
          wait_results(number);
        end
        "map": read_map();
        "end": begin
          script_done = 1'b1;
          finish_run();
        end
        default: begin
          log_error({"unknown script operation ", op});
          finish_run();
        end
      endcase
    end
    // $finish ends the run only at the end of the time step, so the loop
    // must stop by itself after the end operation
    if (!script_done) begin
      log_error("script ended without an end operation");
      finish_run();
    end
  end

endmodule
