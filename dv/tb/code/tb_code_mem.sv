// Code memory testbench: host map, arbiter bound under full load, reset
module tb_code_mem
  import kg_pkg::*;
#(
    parameter int unsigned NumReaders = 65,
    parameter int unsigned NumSecReaders = 64
);

  localparam kg_cfg_t Cfg = KgCfgShipped;
  localparam int unsigned ReaderIdW = $clog2(NumReaders);
  localparam int unsigned SecReaderIdW = $clog2(NumSecReaders);
  localparam int unsigned NumSets = 1 << LfsrSetW;

  // Wait bound of the two-level arbiter: group size times number of groups
  localparam int unsigned GroupSize = 8;
  localparam int unsigned CodeBound = GroupSize * ((NumReaders + 1 + GroupSize - 1) / GroupSize);
  localparam int unsigned SecBound = GroupSize * ((NumSecReaders + 1 + GroupSize - 1) / GroupSize);
  localparam int unsigned RspDelay = 2;
  localparam int unsigned HostRspDelay = 3;

  // Host scratch areas that the readers never read
  localparam int unsigned CodeScratch = 16'h1F00;
  localparam int unsigned SecScratch = 16'h00F8;

  logic clk;
  logic rst_n;

  logic [NumReaders-1:0] rd_valid;
  logic [CodeAddrW-1:0] rd_addr[NumReaders];
  logic [NumReaders-1:0] rd_grant;
  logic rsp_valid;
  logic [ReaderIdW-1:0] rsp_id;
  logic [31:0] rsp_data;
  logic [NumSecReaders-1:0] sec_rd_valid;
  logic [SecAddrW-1:0] sec_rd_addr[NumSecReaders];
  logic [NumSecReaders-1:0] sec_rd_grant;
  logic sec_rsp_valid;
  logic [SecReaderIdW-1:0] sec_rsp_id;
  logic [31:0] sec_rsp_data;
  logic [LfsrW-1:0] lfsr_taps_a[NumSets];
  logic [LfsrW-1:0] lfsr_taps_b[NumSets];
  kg_mem_req_t host_req;
  logic host_req_valid;
  logic host_req_ready;
  kg_mem_rsp_t host_rsp;
  logic host_rsp_valid;

  kg_code_mem #(
      .Cfg          (Cfg),
      .NumReaders   (NumReaders),
      .NumSecReaders(NumSecReaders)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_grant      (rd_grant),
      .rsp_valid     (rsp_valid),
      .rsp_id        (rsp_id),
      .rsp_data      (rsp_data),
      .sec_rd_valid  (sec_rd_valid),
      .sec_rd_addr   (sec_rd_addr),
      .sec_rd_grant  (sec_rd_grant),
      .sec_rsp_valid (sec_rsp_valid),
      .sec_rsp_id    (sec_rsp_id),
      .sec_rsp_data  (sec_rsp_data),
      .lfsr_taps_a   (lfsr_taps_a),
      .lfsr_taps_b   (lfsr_taps_b),
      .host_req      (host_req),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_rsp      (host_rsp),
      .host_rsp_valid(host_rsp_valid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  longint cycle;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference contents
  // ---------------------------------------------------------------------------

  logic [31:0] code_model[1 << CodeAddrW];
  logic [31:0] sec_model[1 << SecAddrW];
  logic [LfsrW-1:0] taps_a_model[NumSets];
  logic [LfsrW-1:0] taps_b_model[NumSets];

  // ---------------------------------------------------------------------------
  // Reader traffic and response checks
  // ---------------------------------------------------------------------------

  int load_percent;
  bit traffic_on;
  longint code_start[NumReaders];
  longint sec_start[NumSecReaders];
  int code_wait_max[NumReaders];
  int sec_wait_max[NumSecReaders];
  longint code_grants[NumReaders];
  longint sec_grants[NumSecReaders];

  typedef struct {
    longint due;
    int id;
    logic [31:0] data;
  } expect_t;

  expect_t code_expect[$];
  expect_t sec_expect [$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Readers drive and sample at the falling edge. A reader granted in a
  // cycle keeps its request through that cycle and may raise the next one in
  // the cycle after.
  bit code_granted[NumReaders];
  bit sec_granted[NumSecReaders];

  always @(negedge clk) begin
    if (!rst_n) begin
      rd_valid = '0;
      sec_rd_valid = '0;
      code_expect.delete();
      sec_expect.delete();
      for (int reader = 0; reader < NumReaders; reader++) code_granted[reader] = 1'b0;
      for (int reader = 0; reader < NumSecReaders; reader++) sec_granted[reader] = 1'b0;
    end else begin
      if ($countones(rd_grant) > 1) fail("more than one code grant");
      if ($countones(sec_rd_grant) > 1) fail("more than one secondary grant");

      for (int reader = 0; reader < NumReaders; reader++) begin
        if (code_granted[reader]) begin
          rd_valid[reader] = 1'b0;
          code_granted[reader] = 1'b0;
        end
        if (rd_grant[reader] && !rd_valid[reader])
          fail($sformatf("code grant to idle %0d", reader));
        if (rd_valid[reader] && rd_grant[reader]) begin
          int wait_cycles;
          wait_cycles = int'(cycle - code_start[reader]);
          if (wait_cycles > code_wait_max[reader]) code_wait_max[reader] = wait_cycles;
          if (wait_cycles > int'(CodeBound)) begin
            fail($sformatf("code reader %0d waited %0d cycles", reader, wait_cycles));
          end
          code_grants[reader]++;
          code_expect.push_back('{cycle + RspDelay, reader, code_model[rd_addr[reader]]});
          code_granted[reader] = 1'b1;
        end else if (!rd_valid[reader] && traffic_on && $urandom_range(99) < load_percent) begin
          rd_valid[reader] = 1'b1;
          rd_addr[reader] = CodeAddrW'($urandom_range(CodeScratch - 1));
          code_start[reader] = cycle;
        end
      end

      for (int reader = 0; reader < NumSecReaders; reader++) begin
        if (sec_granted[reader]) begin
          sec_rd_valid[reader] = 1'b0;
          sec_granted[reader]  = 1'b0;
        end
        if (sec_rd_grant[reader] && !sec_rd_valid[reader]) begin
          fail($sformatf("secondary grant to idle %0d", reader));
        end
        if (sec_rd_valid[reader] && sec_rd_grant[reader]) begin
          int wait_cycles;
          wait_cycles = int'(cycle - sec_start[reader]);
          if (wait_cycles > sec_wait_max[reader]) sec_wait_max[reader] = wait_cycles;
          if (wait_cycles > int'(SecBound)) begin
            fail($sformatf("secondary reader %0d waited %0d cycles", reader, wait_cycles));
          end
          sec_grants[reader]++;
          sec_expect.push_back('{cycle + RspDelay, reader, sec_model[sec_rd_addr[reader]]});
          sec_granted[reader] = 1'b1;
        end else if (!sec_rd_valid[reader] && traffic_on && $urandom_range(99) < load_percent) begin
          sec_rd_valid[reader] = 1'b1;
          sec_rd_addr[reader] = SecAddrW'($urandom_range(SecScratch - 1));
          sec_start[reader] = cycle;
        end
      end

      // Responses
      if (code_expect.size() != 0 && code_expect[0].due < cycle) begin
        fail("code response missing");
        void'(code_expect.pop_front());
      end
      if (rsp_valid) begin
        if (code_expect.size() == 0 || code_expect[0].due != cycle) begin
          fail("unexpected code response");
        end else begin
          if (int'(rsp_id) != code_expect[0].id || rsp_data != code_expect[0].data) begin
            fail($sformatf(
                 "code response id %0d data %08x, expected id %0d data %08x",
                 rsp_id,
                 rsp_data,
                 code_expect[0].id,
                 code_expect[0].data
                 ));
          end
          void'(code_expect.pop_front());
        end
      end
      if (sec_expect.size() != 0 && sec_expect[0].due < cycle) begin
        fail("secondary response missing");
        void'(sec_expect.pop_front());
      end
      if (sec_rsp_valid) begin
        if (sec_expect.size() == 0 || sec_expect[0].due != cycle) begin
          fail("unexpected secondary response");
        end else begin
          if (int'(sec_rsp_id) != sec_expect[0].id || sec_rsp_data != sec_expect[0].data) begin
            fail($sformatf(
                 "secondary response id %0d data %08x, expected id %0d data %08x",
                 sec_rsp_id,
                 sec_rsp_data,
                 sec_expect[0].id,
                 sec_expect[0].data
                 ));
          end
          void'(sec_expect.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------

  int host_latency_max;

  // Host tasks drive and sample at the falling edge
  task automatic host_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                             output logic [31:0] rdata);
    longint accepted;
    @(negedge clk);
    host_req_valid = 1'b1;
    host_req = '{write: write, addr: addr, data: data};
    while (!host_req_ready) @(negedge clk);
    accepted = cycle;
    @(negedge clk);
    host_req_valid = 1'b0;
    rdata = '0;
    if (!write) begin
      while (!host_rsp_valid) begin
        if (cycle - accepted > 1000) begin
          fail($sformatf("host read of %04x never answered", addr));
          return;
        end
        @(negedge clk);
      end
      rdata = host_rsp.data;
      if (int'(cycle - accepted) > host_latency_max) host_latency_max = int'(cycle - accepted);
      if (int'(cycle - accepted) > int'(CodeBound + HostRspDelay + 1)) begin
        fail($sformatf("host read answered after %0d cycles", cycle - accepted));
      end
    end
  endtask

  task automatic host_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    host_access(1'b1, addr, data, unused);
  endtask

  task automatic host_check(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    host_access(1'b0, addr, '0, rdata);
    if (rdata !== expected) begin
      fail($sformatf("host read %04x gave %08x, expected %08x", addr, rdata, expected));
    end
  endtask

  // Host writes and reads into the scratch areas while readers run
  task automatic host_scratch(input int count);
    for (int access = 0; access < count; access ++) begin
      logic [15:0] addr;
      logic [31:0] data;
      data = $urandom;
      if ($urandom_range(1) == 0) begin
        addr = 16'(CodeScratch + $urandom_range(255));
        if ($urandom_range(1) == 0) begin
          host_write(addr, data);
          code_model[addr[CodeAddrW-1:0]] = data;
        end
        host_check(addr, code_model[addr[CodeAddrW-1:0]]);
      end else begin
        addr = 16'(16'h2000 + SecScratch + $urandom_range(7));
        if ($urandom_range(1) == 0) begin
          host_write(addr, data);
          sec_model[addr[SecAddrW-1:0]] = data;
        end
        host_check(addr, sec_model[addr[SecAddrW-1:0]]);
      end
    end
  endtask

  task automatic check_taps();
    repeat (CodeBound + 4) @(negedge clk);
    for (int set = 0; set < NumSets; set++) begin
      if (lfsr_taps_a[set] !== taps_a_model[set] || lfsr_taps_b[set] !== taps_b_model[set]) begin
        fail($sformatf("tap outputs of set %0d differ from the table", set));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    errors = 0;
    cycle = 0;
    traffic_on = 1'b0;
    load_percent = 0;
    host_req_valid = 1'b0;
    host_req = '0;
    host_latency_max = 0;
    for (int reader = 0; reader < NumReaders; reader++) begin
      code_wait_max[reader] = 0;
      code_grants[reader] = 0;
      rd_addr[reader] = '0;
    end
    for (int reader = 0; reader < NumSecReaders; reader++) begin
      sec_wait_max[reader] = 0;
      sec_grants[reader]   = 0;
      sec_rd_addr[reader]  = '0;
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // Reset values of the tap table
    for (int set = 0; set < NumSets; set++) begin
      taps_a_model[set] = '0;
      taps_b_model[set] = '0;
    end
    check_taps();

    // Fill both RAMs and the tap table
    for (int word = 0; word < (1 << CodeAddrW); word++) begin
      code_model[word] = $urandom;
      host_write(16'(word), code_model[word]);
    end
    for (int word = 0; word < (1 << SecAddrW); word++) begin
      sec_model[word] = $urandom;
      host_write(16'(16'h2000 + word), sec_model[word]);
    end
    for (int set = 0; set < NumSets; set++) begin
      taps_a_model[set] = LfsrW'($urandom);
      taps_b_model[set] = LfsrW'($urandom);
      host_write(16'(16'h2100 + set), {2'b0, taps_b_model[set], 2'b0, taps_a_model[set]});
    end
    check_taps();

    // Read back, tap words and unmapped addresses
    for (int access = 0; access < 500; access ++) begin
      logic [CodeAddrW-1:0] word;
      word = CodeAddrW'($urandom);
      host_check(16'(word), code_model[word]);
    end
    for (int word = 0; word < (1 << SecAddrW); word++) begin
      host_check(16'(16'h2000 + word), sec_model[word]);
    end
    for (int set = 0; set < NumSets; set++) begin
      host_check(16'(16'h2100 + set), {2'b0, taps_b_model[set], 2'b0, taps_a_model[set]});
    end
    begin
      logic [15:0] unmapped[5] = '{16'h2108, 16'h2200, 16'h3000, 16'h8000, 16'hFFFF};
      foreach (unmapped[index]) begin
        host_write(unmapped[index], 32'hFFFF_FFFF);
        host_check(unmapped[index], 32'h0);
      end
    end
    check_taps();
    $display("host map: %0d code, %0d secondary, %0d tap words written and read back",
             1 << CodeAddrW, 1 << SecAddrW, NumSets);

    // Full load: every reader always requesting, host reading and writing
    load_percent = 100;
    traffic_on   = 1'b1;
    fork
      begin
        repeat (20000) @(negedge clk);
      end
      begin
        host_scratch(400);
      end
    join
    traffic_on = 1'b0;
    repeat (CodeBound + 10) @(negedge clk);
    report_waits("full load");

    // Random load with a reset in mid-traffic
    load_percent = 20;
    traffic_on   = 1'b1;
    fork
      begin
        repeat (5000) @(negedge clk);
      end
      begin
        host_scratch(100);
      end
    join
    mid_traffic_reset();
    load_percent = 100;
    fork
      begin
        repeat (5000) @(negedge clk);
      end
      begin
        host_scratch(100);
      end
    join
    traffic_on = 1'b0;
    repeat (CodeBound + 10) @(negedge clk);
    report_waits("after reset");
    check_taps();

`ifdef CODE_ARB_RANDOM
    // The random arbiter must have drawn every latency up to its bound
    if (u_dut.u_code_arb.latencies_missing() != 0 || u_dut.u_sec_arb.latencies_missing() != 0) begin
      fail($sformatf(
           "random arbiter left %0d code and %0d secondary latencies undrawn",
           u_dut.u_code_arb.latencies_missing(),
           u_dut.u_sec_arb.latencies_missing()
           ));
    end else begin
      $display("random arbiter: every grant latency from 1 cycle to the bound drawn");
    end
`endif

    if (errors == 0) begin
      $display("PASS tb_code_mem (%0d code readers, %0d secondary readers)", NumReaders,
               NumSecReaders);
    end else begin
      $display("FAIL tb_code_mem: %0d errors", errors);
    end
    $finish;
  end

  task automatic report_waits(input string phase);
    int code_max;
    int sec_max;
    longint code_min_grants;
    longint sec_min_grants;
    code_max = 0;
    sec_max = 0;
    code_min_grants = 64'h7FFF_FFFF_FFFF_FFFF;
    sec_min_grants = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int reader = 0; reader < NumReaders; reader++) begin
      if (code_wait_max[reader] > code_max) code_max = code_wait_max[reader];
      if (code_grants[reader] < code_min_grants) code_min_grants = code_grants[reader];
    end
    for (int reader = 0; reader < NumSecReaders; reader++) begin
      if (sec_wait_max[reader] > sec_max) sec_max = sec_wait_max[reader];
      if (sec_grants[reader] < sec_min_grants) sec_min_grants = sec_grants[reader];
    end
    if (code_min_grants == 0 || sec_min_grants == 0) fail("a reader was never served");
    $display("%s: longest wait code %0d (bound %0d), secondary %0d (bound %0d) cycles", phase,
             code_max, CodeBound, sec_max, SecBound);
    $display("%s: fewest grants per reader code %0d, secondary %0d; host read latency %0d", phase,
             code_min_grants, sec_min_grants, host_latency_max);
  endtask

  // Reset with requests and host accesses in flight, then an access in the
  // first cycle after release
  task automatic mid_traffic_reset();
    logic [31:0] rdata;
    @(negedge clk);
    rst_n = 1'b0;
    host_req_valid = 1'b1;
    host_req = '{write: 1'b0, addr: 16'(CodeScratch), data: '0};
    repeat (3) begin
      @(negedge clk);
      if (host_req_ready || rsp_valid || sec_rsp_valid || host_rsp_valid || rd_grant != '0) begin
        fail("port active in reset");
      end
    end

    // Release on a rising edge, as the reset synchronizer does
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    if (host_req_ready) fail("host port ready in the first cycle after reset");
    host_access(1'b0, 16'(CodeScratch), '0, rdata);
    if (rdata !== code_model[CodeAddrW'(CodeScratch)]) begin
      fail("host read after reset returned the wrong word");
    end

    // The tap table is in flops and returns to zero
    for (int set = 0; set < NumSets; set++) begin
      taps_a_model[set] = '0;
      taps_b_model[set] = '0;
    end
    check_taps();
  endtask

  initial begin
    repeat (2_000_000) @(posedge clk);
    $display("FAIL tb_code_mem: watchdog");
    $finish;
  end

endmodule
