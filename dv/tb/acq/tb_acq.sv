// Unit testbench of kg_acq: decimated E1 source with a planted satellite and
// Gaussian noise, code RAM with a random-latency arbiter, host read port and
// command sink with backpressure. Every case checks its own result.
module tb_acq
  import kg_pkg::*;
#(
    parameter int unsigned Lanes = 32,
    parameter bit Short = 1'b0
);

  localparam kg_cfg_t Cfg = '{
      num_engines: 2,
      num_lanes: Lanes,
      num_dopp_slots: 16,
      code_ram_words: 8192,
      sec_ram_words: 256,
      trk_ram_depth: 512,
      snap_epochs: 24,
      ring_fifo_depth: 512,
      acq_queue_depth: 8
  };
  localparam int unsigned NumCodeReaders = 9;
  localparam int unsigned ReaderIdW = $clog2(NumCodeReaders);
  localparam int unsigned NumCells = Lanes * 16;
  localparam int unsigned CellBits = $clog2(NumCells);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned CodeSlot = 5;
  localparam longint unsigned Watchdog = 64'd40_000_000;
  localparam int signed Step1ms = 119305;
  real  signal_amplitude = 1.2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  kg_word_t param[AcqParamWords];
  logic [TickW-1:0] time_now;
  kg_acq_sample_t sample;
  logic sample_valid;
  logic [31:0] unused_decim_code_rate;
  kg_acq_job_t host_job;
  logic host_job_valid;
  logic host_job_ready;
  kg_acq_job_t chan_job;
  logic chan_job_valid;
  logic chan_job_ready;
  logic code_rd_valid;
  logic [CodeAddrW-1:0] code_rd_addr;
  logic code_rd_grant;
  logic code_rsp_valid;
  logic [ReaderIdW-1:0] code_rsp_id;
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
      .NumCodeReaders(NumCodeReaders)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .param          (param),
      .time_now       (time_now),
      .sample         (sample),
      .sample_valid   (sample_valid),
      .decim_code_rate(unused_decim_code_rate),
      .host_job       (host_job),
      .host_job_valid (host_job_valid),
      .host_job_ready (host_job_ready),
      .chan_job       (chan_job),
      .chan_job_valid (chan_job_valid),
      .chan_job_ready (chan_job_ready),
      .code_rd_valid  (code_rd_valid),
      .code_rd_addr   (code_rd_addr),
      .code_rd_grant  (code_rd_grant),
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

  // ---------------------------------------------------------------------------
  // Time base and sample rhythm
  // ---------------------------------------------------------------------------

  // The sample rhythm starts at 70000 of 96000 so that the sample count and
  // receiver time agree to within 0.3 quarter chip, with the offset rounding
  // to zero: then the planted code phase is the receiver-time code phase.
  longint unsigned cycle;
  int unsigned rhythm;
  int unsigned errors;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end
  assign time_now = TickW'(cycle >> 2);

  // ---------------------------------------------------------------------------
  // Signal source
  // ---------------------------------------------------------------------------

  bit code_bits[32][4092];
  real amplitude;
  real noise_sigma;
  int unsigned true_quarter;  // planted code position at sample 0, quarter chips
  real true_cycles_per_sample;
  real carrier_phase;
  longint unsigned sample_index;
  logic signed [7:0] sample_log_i[65536];
  logic signed [7:0] sample_log_q[65536];

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic int clamp8(real value);
    int rounded;
    rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (rounded > 127) rounded = 127;
    if (rounded < -128) rounded = -128;
    return rounded;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rhythm <= 70000;
      sample_valid <= 1'b0;
      sample <= '0;
      sample_index <= 0;
      carrier_phase <= 0.0;
    end else begin
      sample_valid <= 1'b0;
      if (rhythm + 4092 >= 96000) begin
        int unsigned q;
        int signed   replica;
        real i_val, q_val;
        rhythm <= rhythm + 4092 - 96000;
        q = int'((longint'(true_quarter) + sample_index) % 16368);
        replica = (code_bits[CodeSlot][q>>2] ^ q[1]) ? -1 : 1;
        i_val = amplitude * replica * $cos(2.0 * 3.14159265358979 * carrier_phase) +
            noise_sigma * gauss();
        q_val = amplitude * replica * $sin(2.0 * 3.14159265358979 * carrier_phase) +
            noise_sigma * gauss();
        sample.i <= 8'(clamp8(i_val));
        sample.q <= 8'(clamp8(q_val));
        sample_log_i[sample_index[15:0]] = 8'(clamp8(i_val));
        sample_log_q[sample_index[15:0]] = 8'(clamp8(q_val));
        sample_valid <= 1'b1;
        sample_index <= sample_index + 1;
        carrier_phase <= carrier_phase + true_cycles_per_sample - $floor(
            carrier_phase + true_cycles_per_sample
        );
      end else begin
        rhythm <= rhythm + 4092;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code RAM behind an arbiter with random grant delay and response latency
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    logic [31:0] data;
  } code_rsp_t;

  code_rsp_t rsp_queue[$];
  int unsigned grant_wait;
  longint unsigned last_due;

  function automatic logic [31:0] code_word(logic [CodeAddrW-1:0] addr);
    logic [31:0] word;
    int unsigned slot;
    int unsigned index;
    slot  = addr[12:8];
    index = addr[6:0];
    word  = '0;
    for (int b = 0; b < 32; b++) begin
      if (index * 32 + b < 4092) word[b] = addr[7] ? code_bits[slot][index*32+b] : 1'b0;
    end
    return word;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_rd_grant <= 1'b0;
      code_rsp_valid <= 1'b0;
      code_rsp_id <= '0;
      code_rsp_data <= '0;
      grant_wait <= 0;
      last_due <= 0;
      rsp_queue.delete();
    end else begin
      code_rd_grant <= 1'b0;
      code_rsp_valid <= 1'b0;
      code_rsp_id <= ReaderIdW'($urandom_range(0, NumCodeReaders - 2));
      code_rsp_data <= $urandom;
      if (code_rd_valid && !code_rd_grant) begin
        if (grant_wait == 0) begin
          longint unsigned due;
          code_rd_grant <= 1'b1;
          grant_wait <= $urandom_range(0, 20);
          due = cycle + longint'($urandom_range(2, 190));
          if (due <= last_due) due = last_due + 1;
          last_due <= due;
          rsp_queue.push_back('{due: due, data: code_word(code_rd_addr)});
        end else begin
          grant_wait <= grant_wait - 1;
        end
      end
      // Other readers' responses pass by with other ids
      if (rsp_queue.size() != 0 && rsp_queue[0].due <= cycle) begin
        code_rsp_valid <= 1'b1;
        code_rsp_id <= ReaderIdW'(NumCodeReaders - 1);
        code_rsp_data <= rsp_queue[0].data;
        void'(rsp_queue.pop_front());
      end else if ($urandom_range(0, 3) == 0) begin
        code_rsp_valid <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command sink and result monitor
  // ---------------------------------------------------------------------------

  kg_nco_cmd_t cmd_log[$];
  kg_acq_result_t result_log[$];
  int unsigned queue_full_events;
  int unsigned load_dropped_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready <= 1'b0;
      queue_full_events <= 0;
      load_dropped_events <= 0;
    end else begin
      cmd_ready <= ($urandom_range(0, 3) == 0);
      if (cmd_valid && cmd_ready) cmd_log.push_back(cmd);
      if (result_valid) result_log.push_back(result);
      if (events.queue_full) queue_full_events <= queue_full_events + 1;
      if (events.load_dropped) load_dropped_events <= load_dropped_events + 1;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("FAIL tb_acq: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("ERROR %s (cycle %0d)", what, cycle);
    end
  endtask

  // Reads are pipelined in the design, so the testbench takes the answer
  // whenever it comes rather than on a fixed cycle
  localparam int unsigned ReadWaitCycles = 8;

  task automatic host_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    rd_req.write = 1'b0;
    rd_req.addr  = addr;
    rd_req.data  = '0;
    rd_req_valid = 1'b1;
    do @(posedge clk); while (!rd_req_ready);
    @(negedge clk);
    rd_req_valid = 1'b0;
    for (int wait_cycles = 1; wait_cycles < ReadWaitCycles && !rd_rsp_valid; wait_cycles++)
      @(negedge clk);
    check(rd_rsp_valid, $sformatf("read response within %0d cycles of acceptance", ReadWaitCycles));
    data = rd_rsp.data;
  endtask

  function automatic kg_acq_job_t make_job(input logic [7:0] id, input kg_acq_mode_e mode,
                                           input int unsigned half_chip, input int signed rate);
    kg_acq_job_t job;
    job = '0;
    job.id = id;
    job.mode = mode;
    job.load = 1'b1;
    job.chan = 6'd9;
    job.gen = 8'd77;
    job.code.code_slot = 5'(CodeSlot);
    job.code_half_chip = 14'(half_chip);
    job.carr_rate = rate;
    job.dwell_ms_m1 = 2'd0;
    job.rounds_m1 = 4'd1;
    job.verify_m = 4'd2;
    job.verify_n = 4'd3;
    job.threshold_mult = 16'd30 << 8;
    return job;
  endfunction

  task automatic submit_host(input kg_acq_job_t job, output bit accepted);
    @(negedge clk);
    host_job = job;
    host_job_valid = 1'b1;
    @(posedge clk);
    accepted = host_job_ready;
    @(negedge clk);
    host_job_valid = 1'b0;
  endtask

  task automatic wait_result(output kg_acq_result_t res);
    while (result_log.size() == 0) @(posedge clk);
    res = result_log.pop_front();
  endtask

  task automatic plant(input int unsigned half_chip, input int signed rate, input real amp);
    true_quarter = 2 * half_chip;
    true_cycles_per_sample = real'(rate) * 24.0e6 / 4294967296.0 / 4.092e6;
    amplitude = amp;
  endtask

  // Map read-back: threshold, largest index and zig-zag window, as specified
  task automatic check_map(input kg_acq_result_t res, input logic [15:0] mult, input bit aided,
                           input bit check_result_threshold, output int signed zigzag_lane);
    logic [31:0] data;
    longint unsigned sum;
    longint unsigned mean;
    longint unsigned threshold;
    logic [31:0] max_value;
    int unsigned max_cell;
    logic [31:0] cells[];
    cells = new[NumCells];
    sum = 0;
    max_value = 0;
    max_cell = 0;
    for (int index = 0; index < NumCells; index++) begin
      host_read(16'(index), data);
      cells[index] = data;
      sum += data;
      if (index == 0 || data > max_value) begin
        max_value = data;
        max_cell  = index;
      end
    end
    mean = sum >> CellBits;
    threshold = (mean * mult) >> 8;
    host_read(16'h1000, data);
    check(data == 32'(threshold), $sformatf("threshold register %0d, map gives %0d", data, threshold
          ));
    if (check_result_threshold) begin
      check(res.threshold == 32'(threshold), "result threshold matches the map");
    end
    host_read(16'h1002, data);
    check(data == max_value, "largest index register matches the map");
    host_read(16'h1003, data);
    check(data[11:0] == 12'(max_cell), "largest index index matches the map");
    zigzag_lane = -1;
    if (aided) begin
      for (int pos = 0; pos < 12; pos++) begin
        int signed   offset;
        int unsigned lane;
        offset = pos[0] ? -(pos / 2) - 1 : pos / 2;
        lane   = Lanes / 2 - offset;
        if (cells[lane*16+8] > threshold) begin
          zigzag_lane = lane;
          break;
        end
      end
    end
  endtask

  // Expected load: position at the apply tick from the planted receiver-time phase
  task automatic check_load(input kg_acq_result_t res, input int unsigned half_chip,
                            input int signed rate);
    kg_nco_cmd_t load;
    real expect_chips;
    real got_chips;
    real diff;
    int unsigned wait_cycles;
    wait_cycles = 0;
    while (cmd_log.size() == 0 && wait_cycles < 20000) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(cmd_log.size() == 1, "one load command");
    if (cmd_log.size() == 0) return;
    load = cmd_log.pop_front();
    check(load.op == CmdLoad && load.src == SrcLoad, "load opcode and source");
    check(load.chan == 6'd9 && load.gen == 8'd77, "load channel and generation");
    check(load.apply_tick == res.tick + 32'd2048, "apply tick is result tick + 2048");
    check(load.nco.carr_rate == res.carr_rate, "load carrier rate is the result's");
    expect_chips = (2.0 * half_chip + real'(load.apply_tick % 96000) * 16368.0 / 96000.0) / 4.0;
    while (expect_chips >= 4092.0) expect_chips -= 4092.0;
    got_chips = real'(load.nco.code_chip) + real'(load.nco.code_frac) / 4294967296.0;
    diff = got_chips - expect_chips;
    if (diff > 2046.0) diff -= 4092.0;
    if (diff < -2046.0) diff += 4092.0;
    check(diff < 0.25 && diff > -0.25, $sformatf(
          "load code position %f, expected %f", got_chips, expect_chips));
    check(load.nco.code_chip < 14'd4092, "load chip in range");
    check(load.nco.code_rate > 32'd183000000 && load.nco.code_rate < 32'd183150000,
          "load code rate near nominal");
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  task automatic case_cold();
    kg_acq_job_t job;
    kg_acq_result_t res;
    bit accepted;
    int signed zigzag_lane;
    int unsigned true_half;
    int signed true_rate;
    logic [31:0] data;
    longint unsigned start_cycle;
    true_half = 1000 + 11;
    true_rate = 3000 + (11 - 8) * Step1ms;
    plant(true_half, true_rate, signal_amplitude);
    job = make_job(8'd1, AcqCold, true_half - 20, 3000);
    start_cycle = cycle;
    submit_host(job, accepted);
    check(accepted, "cold job accepted");
    wait_result(res);
    $display("cold: %0d cycles from submission to result", cycle - start_cycle);
    $display("cold: detected %0d verified %0d half chip %0d rate %0d peak %0d threshold %0d",
             res.detected, res.verified, res.code_half_chip, res.carr_rate, res.peak,
             res.threshold);
    check(res.id == 8'd1 && res.detected && res.verified, "cold search detected and verified");
    check(res.code_half_chip == 14'(true_half), "cold detection on the planted code index");
    check(res.carr_rate >= true_rate - Step1ms / 4 && res.carr_rate <= true_rate + Step1ms / 4,
          "refined Doppler within a quarter step");
    check(res.peak > res.threshold, "peak above threshold");
    check_load(res, true_half, true_rate);
    host_read(16'h1006, data);
    check(data == 0, "sample-count offset is zero for this source's alignment");

    // Last-result, status and mean words of the window
    host_read(16'h1008, data);
    check(data == {res.gen, 2'b00, res.chan, 6'd0, res.verified, res.detected, res.id},
          "window: last result flags");
    host_read(16'h1009, data);
    check(data == 32'(res.code_half_chip), "window: last result code phase");
    host_read(16'h100A, data);
    check(data == res.carr_rate, "window: last result Doppler");
    host_read(16'h100B, data);
    check(data == 32'(res.peak), "window: last result peak");
    host_read(16'h100C, data);
    check(data == res.tick, "window: last result tick");
    host_read(16'h1004, data);
    check(data[7:0] == 8'(Lanes / 16) && data[31:24] == 8'd0, "window: lanes and queue count");
    host_read(16'h1001, data);
    check(data != 0 && data < 32'(res.peak), "window: mean of the last dwell below the peak");
    check_map(res, job.threshold_mult, 1'b0, 1'b0, zigzag_lane);
  endtask

  // Cold search over two batches and two Doppler groups of 2 ms dwells, with
  // the satellite in the last dwell of the plan
  task automatic case_cold_groups();
    kg_acq_job_t job;
    kg_acq_result_t res;
    bit accepted;
    int unsigned true_half;
    int signed true_rate;
    true_half = 7000 + Lanes + 5;
    true_rate = -1500 + 3 * 59652;
    plant(true_half, true_rate, signal_amplitude);
    param[2] = 32'h0002_0002;
    job = make_job(8'd70, AcqCold, 7000, -1500);
    job.dwell_ms_m1 = 2'd1;
    job.rounds_m1 = 4'd0;
    job.verify_m = 4'd1;
    job.verify_n = 4'd2;
    job.load = 1'b0;
    submit_host(job, accepted);
    wait_result(res);
    param[2] = 32'h0002_0001;
    $display("cold groups: detected %0d verified %0d half chip %0d rate %0d", res.detected,
             res.verified, res.code_half_chip, res.carr_rate);
    check(res.detected && res.verified, "two-batch cold search detected");
    check(res.code_half_chip == 14'(true_half), "two-batch cold search on the planted cell");
    check(res.carr_rate >= true_rate - 59652 / 4 && res.carr_rate <= true_rate + 59652 / 4,
          "two-group Doppler within a quarter step");
  endtask

  task automatic case_aided(input int signed offset);
    kg_acq_job_t job;
    kg_acq_result_t res;
    bit accepted;
    int signed zigzag_lane;
    int unsigned true_half;
    int signed true_rate;
    true_half = 5000 + 37 * (offset + 7);
    true_rate = -4000;
    plant(true_half, true_rate, signal_amplitude);
    job = make_job(8'(20 + offset), AcqAided, true_half - offset, true_rate);
    job.verify_m = 4'd1;
    job.verify_n = 4'd1;
    job.load = 1'b0;
    submit_host(job, accepted);
    check(accepted, "aided job accepted");
    wait_result(res);
    $display("aided offset %0d: detected %0d verified %0d half chip %0d (true %0d)", offset,
             res.detected, res.verified, res.code_half_chip, true_half);
    check(res.detected && res.verified, $sformatf("aided offset %0d detected", offset));
    check(res.code_half_chip == 14'(true_half), $sformatf(
          "aided offset %0d on the true index", offset));
    check(cmd_log.size() == 0, "no load without the load flag");
  endtask

  // The search dwell's window, read back before verification starts, must
  // give the same first crossing in zig-zag order as the engine's detection
  // Wiped sample rounded to 6 bits and limited to +/-31
  function automatic int signed wiped(input int signed value);
    int signed rounded;
    rounded = (value + 8) >>> 4;
    if (rounded > 31) rounded = 31;
    if (rounded < -31) rounded = -31;
    return rounded;
  endfunction

  // One cell of the last dwell computed from the logged samples by the
  // arithmetic rules of the specification
  function automatic longint unsigned spec_cell(
      input longint unsigned first_sample, input int unsigned start_count,
      input int unsigned count_offset, input int unsigned lane0_half, input int signed centre,
      input int signed slot_step, input int unsigned lane, input int unsigned slot,
      input int unsigned rounds, input int unsigned shift);
    longint signed tick_rate;
    logic [31:0] rate;
    longint unsigned value;
    int unsigned half;
    longint signed code_step;
    code_step = (longint'(centre) * 15974) >>> 20;
    tick_rate = longint'(centre) + longint'(int'(slot) - 8) * longint'(slot_step);
    rate = 32'((tick_rate * 24023) >>> 12);
    half = (lane0_half + 8184 - lane) % 8184;
    value = 0;
    for (int round = 0; round < rounds; round++) begin
      longint signed   sum_i;
      longint signed   sum_q;
      longint unsigned power;
      sum_i = 0;
      sum_q = 0;
      for (int m = 2 * lane + round * 4092; m < 2 * lane + (round + 1) * 4092; m++) begin
        logic [31:0] phase;
        logic [4:0] index;
        int signed c;
        int signed s;
        int signed in_i;
        int signed in_q;
        int unsigned q;
        int signed replica;
        longint unsigned n;
        longint signed extra;
        phase = 32'(longint'(m) * longint'(rate));
        index = phase[31:27];
        c = int'(kg_carr_cos(index));
        s = int'(kg_carr_sin(index));
        n = first_sample + longint'(m);
        in_i = int'(sample_log_i[n[15:0]]);
        in_q = int'(sample_log_q[n[15:0]]);
        extra = ((64'sd1 <<< 31) + longint'(m) * code_step) >>> 32;
        q = int'((longint'(2 * half + count_offset) + longint'(start_count) + longint'(m) + extra
                  + 64'sd163680) % 16368);
        replica = (code_bits[CodeSlot][q>>2] ^ q[1]) ? -1 : 1;
        sum_i += replica * wiped(in_i * c + in_q * s);
        sum_q += replica * wiped(in_q * c - in_i * s);
      end
      power = longint'(sum_i * sum_i + sum_q * sum_q);
      if (shift != 0) power = (power + (64'd1 << (shift - 1))) >> shift;
      if (power > 64'hFF_FFFF) power = 64'hFF_FFFF;
      value = (round == 0) ? power : value + power;
      if (value > 64'hFF_FFFF) value = 64'hFF_FFFF;
    end
    return value;
  endfunction

  task automatic case_zigzag_readback(input int signed offset);
    kg_acq_job_t job;
    kg_acq_result_t res;
    bit accepted;
    int signed zigzag_lane;
    int unsigned true_half;
    logic [31:0] start_count;
    logic [31:0] count_offset;
    logic [31:0] data;
    longint unsigned first_sample;
    int unsigned probe_lane[4];
    int unsigned probe_slot[4];
    true_half = 3000;
    plant(true_half, 12345, signal_amplitude);
    job = make_job(8'd40, AcqAided, true_half - offset, 12345);
    job.verify_m = 4'd0;
    job.verify_n = 4'd0;
    job.load = 1'b0;
    submit_host(job, accepted);
    wait_result(res);

    // Bit-exact cells against the logged samples
    host_read(16'h1005, start_count);
    host_read(16'h1006, count_offset);
    first_sample = sample_index - 1;
    while (first_sample % 16368 != longint'(start_count)) first_sample--;
    probe_lane = '{Lanes / 2 - offset, 0, Lanes - 1, 5};
    probe_slot = '{8, 0, 15, 3};
    for (int k = 0; k < 4; k++) begin
      longint unsigned expect_value;
      expect_value = spec_cell(
          first_sample,
          start_count,
          count_offset,
          (true_half - offset + Lanes / 2) % 8184,
          12345,
          Step1ms,
          probe_lane[k],
          probe_slot[k],
          2,
          0
      );
      host_read(16'(probe_lane[k] * 16 + probe_slot[k]), data);
      $display("bit-exact cell lane %0d slot %0d: map %0d, specification %0d", probe_lane[k],
               probe_slot[k], data, expect_value);
      check(longint'(data) == expect_value, $sformatf(
            "cell lane %0d slot %0d: map %0d, specification %0d",
            probe_lane[k],
            probe_slot[k],
            data,
            expect_value
            ));
    end

    check_map(res, job.threshold_mult, 1'b1, 1'b1, zigzag_lane);
    check(zigzag_lane >= 0, "read-back window has a crossing");
    check(res.detected && res.verified, "no-verification job reports verified");
    check(res.code_half_chip == 14'(true_half - offset + Lanes / 2 - zigzag_lane),
          "engine's zig-zag detection matches the read-back window");
    check(res.code_half_chip == 14'(true_half), "zig-zag detection on the true index");
  endtask

  task automatic case_verify_fail();
    kg_acq_job_t job;
    kg_acq_result_t res;
    bit accepted;
    int unsigned drops;
    plant(2500, 1000, signal_amplitude);
    job = make_job(8'd50, AcqAided, 2500, 1000);
    job.verify_m = 4'd2;
    job.verify_n = 4'd2;
    drops = load_dropped_events;
    submit_host(job, accepted);
    // Satellite lost after the search dwell
    wait (dut.u_ctrl.state != 5'd0);
    wait (dut.u_ctrl.phase == 2'd2);
    amplitude = 0.0;
    wait_result(res);
    $display("verify fail: detected %0d verified %0d", res.detected, res.verified);
    check(res.detected && !res.verified, "detected but not verified");
    check(res.code_half_chip == 14'd2500, "failed job reports the detected index");
    repeat (100) @(posedge clk);
    check(cmd_log.size() == 0, "no load after a failed verification");
    check(load_dropped_events == drops + 1, "load_dropped event");
  endtask

  task automatic case_queue_full();
    kg_acq_job_t job;
    kg_acq_result_t res;
    bit accepted;
    int unsigned fulls;
    plant(4000, 0, 0.0);
    fulls = queue_full_events;
    // First job occupies the sequencer, then the queue fills
    job = make_job(8'd100, AcqAided, 4000, 0);
    job.verify_n = 4'd0;
    job.verify_m = 4'd0;
    job.load = 1'b0;
    job.rounds_m1 = 4'd0;
    submit_host(job, accepted);
    check(accepted, "first queued job accepted");
    wait (dut.u_ctrl.state != 5'd0);
    for (int n = 0; n < QueueDepth; n++) begin
      job.id = 8'(101 + n);
      submit_host(job, accepted);
      check(accepted, $sformatf("job %0d accepted", n));
    end
    job.id = 8'd200;
    submit_host(job, accepted);
    check(!accepted, "host submit refused when full");
    repeat (2) @(posedge clk);
    check(queue_full_events == fulls + 1, "queue_full event counted once");
    // Channel request waits for space
    @(negedge clk);
    chan_job = job;
    chan_job.id = 8'd201;
    chan_job.from_channel = 1'b1;
    chan_job_valid = 1'b1;
    @(posedge clk);
    check(!chan_job_ready, "channel request held while full");
    while (!chan_job_ready) @(posedge clk);
    @(negedge clk);
    chan_job_valid = 1'b0;
    check(result_log.size() == 1 || result_log.size() == 0, "space came from a finished job");
    for (int n = 0; n < QueueDepth + 2; n++) begin
      wait_result(res);
      check(res.id == ((n == QueueDepth + 1) ? 8'd201 : 8'(100 + n)), $sformatf(
            "result %0d in queue order (id %0d)", n, res.id));
      check(!res.detected, "noise-only aided job not detected");
    end
  endtask

  // Reset in the middle of a dwell, then a fresh aided job on the restarted
  // source and time base
  task automatic case_reset();
    kg_acq_job_t job;
    kg_acq_result_t res;
    bit accepted;
    plant(6000, 2000, signal_amplitude);
    job = make_job(8'd60, AcqAided, 6000, 2000);
    job.verify_m = 4'd1;
    job.verify_n = 4'd1;
    job.load = 1'b0;
    submit_host(job, accepted);
    wait (dut.u_dwell.state == 3'd4);
    repeat (20000) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1
      check(
          !host_job_ready && !chan_job_ready && !rd_req_ready && !cmd_valid && !result_valid
             && !code_rd_valid,
          "ports quiet in reset");
    result_log.delete();
    cmd_log.delete();
    @(negedge clk);
    rst_n = 1'b1;
    #1 check(!host_job_ready && !rd_req_ready, "ports closed in the first cycle after reset");
    @(posedge clk);
    #1 check(host_job_ready && rd_req_ready, "ports open in the second cycle after reset");
    job.id = 8'd61;
    submit_host(job, accepted);
    check(accepted, "job accepted after reset");
    wait_result(res);
    $display("after reset: detected %0d verified %0d half chip %0d", res.detected, res.verified,
             res.code_half_chip);
    check(res.id == 8'd61 && res.detected && res.verified && res.code_half_chip == 14'd6000,
          "detection after a reset in mid-dwell");
    check(result_log.size() == 0, "no result of the job cut by reset");
  endtask

  initial begin
    for (int slot = 0; slot < 32; slot++) begin
      for (int chip = 0; chip < 4092; chip++) code_bits[slot][chip] = 1'($urandom);
    end
    // Power shifts 0, 1, 2, 2; nominal code rate; whole code unless limited
    param[0] = 32'h0202_0100;
    param[1] = 32'd183072981;
    param[2] = 32'h0002_0001;
    for (int word = 3; word < AcqParamWords; word++) param[word] = '0;
    host_job = '0;
    host_job_valid = 1'b0;
    chan_job = '0;
    chan_job_valid = 1'b0;
    rd_req = '0;
    rd_req_valid = 1'b0;
    noise_sigma = 6.0;
    amplitude = 0.0;
    true_quarter = 0;
    true_cycles_per_sample = 0.0;
    errors = 0;
    repeat (5) @(posedge clk);
    check(!host_job_ready && !chan_job_ready && !rd_req_ready, "ports closed in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #1 check(!host_job_ready && !rd_req_ready, "ports closed in the first cycle after reset");

    case_cold();
    if (!Short) begin
      case_cold_groups();
      foreach (offset_list[k]) case_aided(offset_list[k]);
      case_zigzag_readback(3);
      case_verify_fail();
      case_queue_full();
      case_reset();
    end

    if (errors == 0) begin
      $display("PASS tb_acq (%0d lanes, %0d cycles)", Lanes, cycle);
      $finish;
    end else begin
      $display("FAIL tb_acq: %0d errors", errors);
      $fatal(1);
    end
  end

  int signed offset_list[6] = '{0, -1, 1, -4, 5, -6};

  // Functional coverage: dwells of every job kind, as {from_channel, phase},
  // and the job queue at its limit
  covergroup cg_acq_dwell with function sample (logic [2:0] kind);
    coverpoint kind {
      bins cold = {3'b000};
      bins aided = {3'b001};
      bins verification = {3'b010, 3'b110};
      bins reacquisition = {3'b100, 3'b101};
    }
  endgroup

  covergroup cg_acq_queue with function sample (logic full, logic refused, logic chan_wait);
    coverpoint full {bins reached = {1'b1};}
    coverpoint refused {bins host_refused = {1'b1};}
    coverpoint chan_wait {bins channel_waits = {1'b1};}
  endgroup

  cg_acq_dwell dwell_cov = new();
  cg_acq_queue queue_cov = new();
  logic queue_full;
  logic chan_wait;

  assign queue_full = dut.queue_count == 8'(Cfg.acq_queue_depth);
  assign chan_wait  = chan_job_valid && !chan_job_ready && !host_job_valid;

  always @(posedge clk) begin
    if (rst_n && dut.dwell_start)
      dwell_cov.sample({dut.u_ctrl.job_reg.from_channel, dut.u_ctrl.phase});
    if (rst_n && (queue_full || dut.queue_refused || chan_wait))
      queue_cov.sample(queue_full, dut.queue_refused, chan_wait);
  end

endmodule
