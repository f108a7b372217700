// Code memory: the E1 code RAM, the secondary-code RAM and the LFSR tap table.
// Each RAM has its own two-level round-robin arbiter. The host holds one
// request at a time and takes the last arbiter id of the RAM its address
// decodes to (tap-table and unmapped accesses go through the code arbiter).
// A grant reads the RAM in its own cycle. Each RAM's read data goes straight
// into the wrapper's output register, which is broadcast to all readers with
// the reader's id two cycles after the grant. Host reads leave one cycle later,
// because the host multiplexer sits behind those registers.
module kg_code_mem
  import kg_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped,
    parameter int unsigned NumReaders = 65,
    parameter int unsigned NumSecReaders = 64,
    localparam int unsigned ReaderIdW = (NumReaders > 1) ? $clog2(NumReaders) : 1,
    localparam int unsigned SecReaderIdW = (NumSecReaders > 1) ? $clog2(NumSecReaders) : 1,
    localparam int unsigned NumLfsrSets = 1 << LfsrSetW
) (
    input logic clk,
    input logic rst_n,

    // Code RAM readers
    input  logic [NumReaders-1:0] rd_valid,
    input  logic [ CodeAddrW-1:0] rd_addr  [NumReaders],
    output logic [NumReaders-1:0] rd_grant,
    output logic                  rsp_valid,
    output logic [ ReaderIdW-1:0] rsp_id,
    output logic [          31:0] rsp_data,

    // Secondary RAM readers
    input  logic [NumSecReaders-1:0] sec_rd_valid,
    input  logic [     SecAddrW-1:0] sec_rd_addr  [NumSecReaders],
    output logic [NumSecReaders-1:0] sec_rd_grant,
    output logic                     sec_rsp_valid,
    output logic [ SecReaderIdW-1:0] sec_rsp_id,
    output logic [             31:0] sec_rsp_data,

    // Tap table
    output logic [LfsrW-1:0] lfsr_taps_a[NumLfsrSets],
    output logic [LfsrW-1:0] lfsr_taps_b[NumLfsrSets],

    // Host access
    input  kg_mem_req_t host_req,
    input  logic        host_req_valid,
    output logic        host_req_ready,
    output kg_mem_rsp_t host_rsp,
    output logic        host_rsp_valid
);

  localparam int unsigned CodeArbReq = NumReaders + 1;
  localparam int unsigned SecArbReq = NumSecReaders + 1;
  localparam int unsigned CodeArbIdW = $clog2(CodeArbReq);
  localparam int unsigned SecArbIdW = $clog2(SecArbReq);
  localparam int unsigned CodeHostId = NumReaders;
  localparam int unsigned SecHostId = NumSecReaders;

  // Host word map
  localparam logic [15:0] SecBase = 16'h2000;
  localparam logic [15:0] TapBase = 16'h2100;

  typedef enum logic [1:0] {
    HostCode = 2'd0,
    HostSec  = 2'd1,
    HostTap  = 2'd2,
    HostNone = 2'd3
  } host_target_e;

  // ---------------------------------------------------------------------------
  // Host request register
  // ---------------------------------------------------------------------------

  logic host_open;
  logic host_hold_valid;
  kg_mem_req_t host_hold;
  host_target_e host_target;
  host_target_e host_decode;
  logic host_code_grant;
  logic host_sec_grant;

  always_comb begin
    if (host_req.addr < 16'(Cfg.code_ram_words)) begin
      host_decode = HostCode;
    end else if (host_req.addr >= SecBase && host_req.addr < SecBase + 16'(Cfg.sec_ram_words)) begin
      host_decode = HostSec;
    end else if (host_req.addr >= TapBase && host_req.addr < TapBase + 16'(NumLfsrSets)) begin
      host_decode = HostTap;
    end else begin
      host_decode = HostNone;
    end
  end

  // The port opens one cycle after reset is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open <= 1'b0;
    end else begin
      host_open <= 1'b1;
    end
  end

  assign host_req_ready = host_open && !host_hold_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_hold_valid <= 1'b0;
      host_hold <= '0;
      host_target <= HostNone;
    end else if (host_req_valid && host_req_ready) begin
      host_hold_valid <= 1'b1;
      host_hold <= host_req;
      host_target <= host_decode;
    end else if (host_code_grant || host_sec_grant) begin
      host_hold_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Code RAM
  // ---------------------------------------------------------------------------

  logic [CodeArbReq-1:0] code_req;
  logic [CodeArbReq-1:0] code_grant;
  logic code_grant_valid;
  logic [CodeArbIdW-1:0] code_grant_id;
  logic [CodeAddrW-1:0] code_reader_addr;
  logic code_ram_en;
  logic code_ram_we;
  logic [CodeAddrW-1:0] code_ram_addr;
  logic [31:0] code_ram_rdata;

  assign code_req = {host_hold_valid && host_target != HostSec, rd_valid};

  kg_code_arb #(
      .NumReq(CodeArbReq)
  ) u_code_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (code_req),
      .grant      (code_grant),
      .grant_valid(code_grant_valid),
      .grant_id   (code_grant_id)
  );

  assign rd_grant = code_grant[NumReaders-1:0];
  assign host_code_grant = code_grant[CodeHostId];

  // One-hot address select
  always_comb begin
    code_reader_addr = '0;
    for (int reader = 0; reader < NumReaders; reader++) begin
      code_reader_addr |= rd_addr[reader] & {CodeAddrW{code_grant[reader]}};
    end
  end

  always_comb begin
    code_ram_en   = code_grant_valid && (!host_code_grant || host_target == HostCode);
    code_ram_we   = host_code_grant && host_hold.write;
    code_ram_addr = host_code_grant ? host_hold.addr[CodeAddrW-1:0] : code_reader_addr;
  end

  kg_ram_sp #(
      .Depth (Cfg.code_ram_words),
      .Width (32),
      .OutReg(1'b1)
  ) u_code_ram (
      .clk  (clk),
      .en   (code_ram_en),
      .we   (code_ram_we),
      .addr (code_ram_addr),
      .wdata(host_hold.data),
      .rdata(code_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Secondary RAM
  // ---------------------------------------------------------------------------

  logic [SecArbReq-1:0] sec_req;
  logic [SecArbReq-1:0] sec_grant;
  logic sec_grant_valid;
  logic [SecArbIdW-1:0] sec_grant_id;
  logic [SecAddrW-1:0] sec_reader_addr;
  logic sec_ram_we;
  logic [SecAddrW-1:0] sec_ram_addr;
  logic [31:0] sec_ram_rdata;

  assign sec_req = {host_hold_valid && host_target == HostSec, sec_rd_valid};

  kg_code_arb #(
      .NumReq(SecArbReq)
  ) u_sec_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sec_req),
      .grant      (sec_grant),
      .grant_valid(sec_grant_valid),
      .grant_id   (sec_grant_id)
  );

  assign sec_rd_grant   = sec_grant[NumSecReaders-1:0];
  assign host_sec_grant = sec_grant[SecHostId];

  always_comb begin
    sec_reader_addr = '0;
    for (int reader = 0; reader < NumSecReaders; reader++) begin
      sec_reader_addr |= sec_rd_addr[reader] & {SecAddrW{sec_grant[reader]}};
    end
  end

  always_comb begin
    sec_ram_we   = host_sec_grant && host_hold.write;
    sec_ram_addr = host_sec_grant ? host_hold.addr[SecAddrW-1:0] : sec_reader_addr;
  end

  kg_ram_sp #(
      .Depth (Cfg.sec_ram_words),
      .Width (32),
      .OutReg(1'b1)
  ) u_sec_ram (
      .clk  (clk),
      .en   (sec_grant_valid),
      .we   (sec_ram_we),
      .addr (sec_ram_addr),
      .wdata(host_hold.data),
      .rdata(sec_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Tap table
  // ---------------------------------------------------------------------------

  logic [LfsrSetW-1:0] tap_index;
  logic [31:0] tap_word;

  assign tap_index = host_hold.addr[LfsrSetW-1:0];

  // Zero masks after reset: an E5a channel needs its entry written first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < NumLfsrSets; set++) begin
        lfsr_taps_a[set] <= '0;
        lfsr_taps_b[set] <= '0;
      end
    end else if (host_code_grant && host_target == HostTap && host_hold.write) begin
      lfsr_taps_a[tap_index] <= host_hold.data[LfsrW-1:0];
      lfsr_taps_b[tap_index] <= host_hold.data[16+LfsrW-1:16];
    end
  end

  always_comb begin
    tap_word = '0;
    tap_word[LfsrW-1:0] = lfsr_taps_a[tap_index];
    tap_word[16+LfsrW-1:16] = lfsr_taps_b[tap_index];
  end

  // ---------------------------------------------------------------------------
  // Response pipeline
  // ---------------------------------------------------------------------------

  logic code_read_valid;
  logic [ReaderIdW-1:0] code_read_id;
  logic sec_read_valid;
  logic [SecReaderIdW-1:0] sec_read_id;
  logic host_read_valid;
  logic host_data_valid;
  host_target_e host_read_target;
  host_target_e host_data_target;
  logic unused_grant_ids;
  logic [31:0] host_read_tap;
  logic [31:0] host_data_tap;

  // Host ids sit above the reader ids and never reach the response ports
  assign unused_grant_ids = ^{code_grant_id, sec_grant_id};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_read_valid <= 1'b0;
      code_read_id <= '0;
      sec_read_valid <= 1'b0;
      sec_read_id <= '0;
      host_read_valid <= 1'b0;
      host_read_target <= HostNone;
      host_data_valid <= 1'b0;
      host_data_target <= HostNone;
      rsp_valid <= 1'b0;
      rsp_id <= '0;
      sec_rsp_valid <= 1'b0;
      sec_rsp_id <= '0;
      host_rsp_valid <= 1'b0;
    end else begin
      code_read_valid <= code_grant_valid && !host_code_grant;
      code_read_id <= ReaderIdW'(code_grant_id);
      sec_read_valid <= sec_grant_valid && !host_sec_grant;
      sec_read_id <= SecReaderIdW'(sec_grant_id);
      host_read_valid <= (host_code_grant || host_sec_grant) && !host_hold.write;
      host_read_target <= host_target;

      rsp_valid <= code_read_valid;
      rsp_id <= code_read_id;
      sec_rsp_valid <= sec_read_valid;
      sec_rsp_id <= sec_read_id;
      host_data_valid <= host_read_valid;
      host_data_target <= host_read_target;

      host_rsp_valid <= host_data_valid;
    end
  end

  // Reader data straight from the RAM output registers
  assign rsp_data = code_ram_rdata;
  assign sec_rsp_data = sec_ram_rdata;

  // Host data, selected behind the RAM output registers
  always_ff @(posedge clk) begin
    host_read_tap <= tap_word;
    host_data_tap <= host_read_tap;
    unique case (host_data_target)
      HostCode: host_rsp.data <= code_ram_rdata;
      HostSec:  host_rsp.data <= sec_ram_rdata;
      HostTap:  host_rsp.data <= host_data_tap;
      default:  host_rsp.data <= '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_host_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_hold_valid && !(host_code_grant || host_sec_grant) |=> host_hold_valid && $stable(
      host_hold
  ))
  else $error("host request changed before its grant");

  a_host_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_code_grant && host_sec_grant))
  else $error("host granted on both arbiters");

  a_host_target_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!host_sec_grant || host_target == HostSec) && (!host_code_grant || host_target != HostSec))
  else $error("host granted on the wrong arbiter");

`ifndef SYNTHESIS
  // A request must stay, with its address, until its grant
  for (genvar reader = 0; reader < NumReaders; reader++) begin : g_rd_assert
    logic waiting;
    logic [CodeAddrW-1:0] waiting_addr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting <= 1'b0;
        waiting_addr <= '0;
      end else begin
        waiting <= rd_valid[reader] && !rd_grant[reader];
        waiting_addr <= rd_addr[reader];
      end
    end

    a_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting |-> rd_valid[reader] && rd_addr[reader] == waiting_addr)
    else $error("code reader %0d dropped or changed its request before the grant", reader);
  end

  for (genvar reader = 0; reader < NumSecReaders; reader++) begin : g_sec_rd_assert
    logic waiting;
    logic [SecAddrW-1:0] waiting_addr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting <= 1'b0;
        waiting_addr <= '0;
      end else begin
        waiting <= sec_rd_valid[reader] && !sec_rd_grant[reader];
        waiting_addr <= sec_rd_addr[reader];
      end
    end

    a_sec_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting |-> sec_rd_valid[reader] && sec_rd_addr[reader] == waiting_addr)
    else $error("secondary reader %0d dropped or changed its request before the grant", reader);
  end
`endif

  initial begin
    assert (Cfg.code_ram_words == (1 << CodeAddrW))
    else $fatal(1, "code RAM depth must match CodeAddrW");
    assert (Cfg.sec_ram_words == (1 << SecAddrW))
    else $fatal(1, "secondary RAM depth must match SecAddrW");
  end

endmodule
