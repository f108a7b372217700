// Shared testbench state and tasks, included in tb_top

// ---------------------------------------------------------------------------
// Time base model: the cycle after the edge that samples the first E1 strobe
// is phase 0 of tick 0
// ---------------------------------------------------------------------------

logic tb_run = 1'b0;
logic [1:0] tb_phase = '0;
longint unsigned tb_time = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    tb_run   <= 1'b0;
    tb_phase <= '0;
    tb_time  <= 0;
  end else if (!tb_run) begin
    if (e1_valid) begin
      tb_run   <= 1'b1;
      tb_phase <= '0;
      tb_time  <= 0;
    end
  end else begin
    tb_phase <= tb_phase + 2'd1;
    if (tb_phase == 2'd3) tb_time <= tb_time + 1;
  end
end

// ---------------------------------------------------------------------------
// Bookkeeping
// ---------------------------------------------------------------------------

string out_dir;
longint unsigned max_cycles;
longint unsigned cycle = 0;
int unsigned errors = 0;
int unsigned checks = 0;
string known_issues[$];

function automatic void fail(input string text);
  errors++;
  $display("ERROR %0d (tick %0d): %s", cycle, tb_time, text);
  $fflush();
endfunction

function automatic void check(input logic ok, input string text);
  checks++;
  if (!ok) fail(text);
endfunction

function automatic void note(input string text);
  $display("NOTE %s", text);
  $fflush();
endfunction

task automatic finish_test(input string name);
  errors += u_mem.errors;
  $display(
      "axi_mem: %0d bursts, %0d beats, %0d head writes, %0d reordered responses, %0d injected errors",
      u_mem.bursts, u_mem.beats, u_mem.head_writes[0] + u_mem.head_writes[1], u_mem.reordered,
      u_mem.injected);
  $display("tb_top: %0d checks, %0d errors", checks, errors);
  if (errors == 0) $display("PASS %s", name);
  else $display("FAIL %s", name);
  $finish;
endtask

// Cycle watchdog
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (max_cycles != 0 && cycle == max_cycles) begin
    $display("ERROR watchdog: %0d cycles", max_cycles);
    $display("FAIL watchdog");
    $finish;
  end
end

task automatic wait_ticks(input longint unsigned n);
  longint unsigned end_tick = tb_time + n;
  while (tb_time < end_tick) @(posedge clk);
endtask

task automatic wait_tick(input longint unsigned t);
  while (tb_time < t) @(posedge clk);
endtask

// ---------------------------------------------------------------------------
// Reset and register access
// ---------------------------------------------------------------------------

task automatic do_reset(input int unsigned cycles);
  u_adc_e1.stop();
  u_adc_e5a.stop();
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

function automatic string resp_name(input logic [1:0] resp);
  case (resp)
    2'b00:   return "OKAY";
    2'b01:   return "EXOKAY";
    2'b10:   return "SLVERR";
    default: return "DECERR";
  endcase
endfunction

task automatic wr(input logic [31:0] addr, input logic [31:0] data,
                  input logic [1:0] expect_resp = RespOkay);
  logic [1:0] resp;
  u_host.write(addr, data, resp);
  check(resp == expect_resp, $sformatf(
        "write %h: %s, expected %s", addr, resp_name(resp), resp_name(expect_resp)));
endtask

task automatic rd(input logic [31:0] addr, output logic [31:0] data,
                  input logic [1:0] expect_resp = RespOkay);
  logic [1:0] resp;
  u_host.read(addr, data, resp);
  check(resp == expect_resp, $sformatf(
        "read %h: %s, expected %s", addr, resp_name(resp), resp_name(expect_resp)));
endtask

task automatic rd_expect(input logic [31:0] addr, input logic [31:0] value,
                         input logic [31:0] mask = '1);
  logic [31:0] data;
  rd(addr, data);
  check((data & mask) == (value & mask), $sformatf(
        "read %h: %h, expected %h (mask %h)", addr, data, value, mask));
endtask

task automatic read_time(output longint unsigned t);
  logic [31:0] lo, hi;
  rd(KG_TIME_LO, lo);
  rd(KG_TIME_HI, hi);
  t = {hi, lo};
endtask

// ---------------------------------------------------------------------------
// Scenario set-up file: lines of "key index value", index and value in hex
// ---------------------------------------------------------------------------

longint unsigned setup_kv[string];
typedef struct {
  string key;
  logic [31:0] index;
  logic [63:0] value;
} setup_line_t;
setup_line_t setup_lines[$];

task automatic load_setup(input string name);
  int fd;
  int n;
  string key;
  logic [31:0] index;
  logic [63:0] value;
  fd = $fopen(name, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", name));
    finish_test("setup");
  end
  while (!$feof(
      fd
  )) begin
    n = $fscanf(fd, "%s %h %h\n", key, index, value);
    if (n == 3) begin
      setup_line_t line;
      line.key   = key;
      line.index = index;
      line.value = value;
      setup_lines.push_back(line);
      setup_kv[$sformatf("%s.%0d", key, index)] = value;
    end else if (n > 0) begin
      fail($sformatf("%s: unparsed line after %s", name, key));
    end
  end
  $fclose(fd);
  // Watchdog: the samples of the scenario plus 0.1 s
  if (max_cycles == 0) max_cycles = 4 * kv("ticks") + 64'd9_600_000;
endtask

function automatic longint unsigned kv(input string key, input int unsigned index = 0);
  string name = $sformatf("%s.%0d", key, index);
  if (!setup_kv.exists(name)) begin
    $display("ERROR setup key %s missing", name);
    return 0;
  end
  return setup_kv[name];
endfunction

function automatic longint unsigned kv_or(input string key, input longint unsigned fallback);
  return setup_kv.exists($sformatf("%s.0", key)) ? setup_kv[$sformatf("%s.0", key)] : fallback;
endfunction

// Writes every "mem" line through the code window and reads each back
task automatic load_code_memory(input logic verify);
  int unsigned count = 0;
  foreach (setup_lines[k]) begin
    if (setup_lines[k].key == "mem") begin
      wr(KG_WIN_WORD(KG_WIN_CODE, setup_lines[k].index), setup_lines[k].value[31:0]);
      count++;
    end
  end
  if (verify) begin
    foreach (setup_lines[k]) begin
      if (setup_lines[k].key == "mem")
        rd_expect(KG_WIN_WORD(KG_WIN_CODE, setup_lines[k].index), setup_lines[k].value[31:0]);
    end
  end
  note($sformatf("code memory: %0d words written%s", count, verify ? " and read back" : ""));
endtask

// ACQ_JOB0 and ACQ_JOB1 words
function automatic logic [31:0] acq_job0(input logic [7:0] id, input logic aided, input logic load,
                                         input int unsigned chan, input logic [7:0] gen,
                                         input int unsigned code_slot);
  logic [31:0] word = KG_ACQ_JOB0_ID(id) | KG_ACQ_JOB0_CHAN(chan) | KG_ACQ_JOB0_GEN(gen);
  if (aided) word |= KG_ACQ_JOB0_AIDED;
  if (load) word |= KG_ACQ_JOB0_LOAD;
  return word | KG_ACQ_JOB0_CODE_SLOT(code_slot);
endfunction

function automatic logic [31:0] acq_job1(input int unsigned half, input int unsigned dwell_ms,
                                         input int unsigned rounds, input int unsigned m,
                                         input int unsigned n);
  return KG_ACQ_JOB1_HALF_CHIP(half) | KG_ACQ_JOB1_DWELL(dwell_ms) | KG_ACQ_JOB1_ROUNDS(rounds) |
      KG_ACQ_JOB1_M(m) | KG_ACQ_JOB1_N(n);
endfunction

// Channel configuration from "cfg" lines (index = channel * 8 + word)
task automatic configure_channel(input int unsigned chan);
  for (int w = 0; w < 8; w++) wr(KG_CHAN_SHADOW(chan, w), 32'(kv("cfg", chan * 8 + w)));
  wr(KG_CHAN_COMMIT(chan), 32'd1);
  for (int w = 0; w < 8; w++) rd_expect(KG_CHAN_ACTIVE(chan, w), 32'(kv("cfg", chan * 8 + w)));
endtask

// ---------------------------------------------------------------------------
// Ring software model
// ---------------------------------------------------------------------------

typedef logic [511:0] record_t;

// Record layouts of the register header. A prompt record fills the low half.
function automatic kg_regs_pkg::kg_meas_rec_t meas_record(input record_t rec);
  return kg_regs_pkg::kg_meas_rec_t'(rec);
endfunction

function automatic kg_regs_pkg::kg_prompt_rec_t prompt_record(input record_t rec);
  return kg_regs_pkg::kg_prompt_rec_t'(rec[$bits(kg_regs_pkg::kg_prompt_rec_t)-1:0]);
endfunction

// Both kinds carry the sequence number in the same place
function automatic logic [31:0] record_seq(input record_t rec);
  kg_regs_pkg::kg_prompt_rec_t head = prompt_record(rec);
  return head.seq;
endfunction

logic [31:0] ring_base[2];
int unsigned ring_size[2];
logic [31:0] ring_head_addr[2];
int unsigned ring_tail[2] = '{default: 0};
int unsigned ring_beats[2] = '{8, 4};
record_t ring_records[2][$];
int unsigned ring_services[2] = '{default: 0};

task automatic ring_start(input int unsigned r, input logic [31:0] base, input int unsigned size,
                          input logic [31:0] head_addr, input int unsigned coal_count,
                          input int unsigned coal_time);
  logic [31:0] status;
  wr(KG_RING_CTRL(r), 32'd0);
  do rd(KG_RING_STATUS(r), status); while ((status & KG_RING_STATUS_BUSY) != 0);
  ring_base[r] = base;
  ring_size[r] = size;
  ring_head_addr[r] = head_addr;
  ring_tail[r] = 0;
  wr(KG_RING_BASE(r), base);
  wr(KG_RING_SIZE(r), size);
  wr(KG_RING_HEAD_ADDR(r), head_addr);
  wr(KG_RING_COAL_COUNT(r), coal_count);
  wr(KG_RING_COAL_TIME(r), coal_time);
  u_mem.write64(head_addr, 64'h0);
  u_mem.ring_lo[r]   = base;
  u_mem.ring_hi[r]   = base + size * ring_beats[r] * 8;
  u_mem.ring_head[r] = head_addr;
  wr(KG_RING_CTRL(r), KG_RING_CTRL_ENABLE);
endtask

// Reads every published record and hands the space back
task automatic ring_service(input int unsigned r);
  logic [63:0] head_word;
  int unsigned head;
  int unsigned moved = 0;
  head_word = u_mem.read64(ring_head_addr[r]);
  head = int'(head_word[15:0]);
  check(head_word[63:16] == '0 && head < ring_size[r], $sformatf(
        "ring %0d head word %h", r, head_word));
  if (head >= ring_size[r]) return;
  while (ring_tail[r] != head) begin
    record_t rec = '0;
    logic [31:0] addr = ring_base[r] + ring_tail[r] * ring_beats[r] * 8;
    for (int b = 0; b < ring_beats[r]; b++) rec[64*b+:64] = u_mem.read64(addr + 8 * b);
    ring_records[r].push_back(rec);
    ring_tail[r] = (ring_tail[r] + 1 == ring_size[r]) ? 0 : ring_tail[r] + 1;
    moved++;
  end
  if (moved != 0) begin
    wr(KG_RING_TAIL(r), ring_tail[r]);
    ring_services[r]++;
  end
endtask

// Runs for n ticks, serving both rings about every 0.1 ms
task automatic run_ticks(input longint unsigned n, input logic serve = 1'b1);
  longint unsigned end_tick = tb_time + n;
  while (tb_time < end_tick) begin
    longint unsigned span = (end_tick - tb_time > 2400) ? 2400 : end_tick - tb_time;
    wait_ticks(span);
    if (serve) begin
      ring_service(0);
      ring_service(1);
    end
  end
endtask

task automatic dump_records(input int unsigned r, input string name);
  int fd = $fopen({out_dir, "/", name}, "w");
  foreach (ring_records[r][k]) begin
    for (int b = 0; b < ring_beats[r]; b++) $fwrite(fd, "%h ", ring_records[r][k][64*b+:64]);
    $fwrite(fd, "\n");
  end
  $fclose(fd);
endtask
