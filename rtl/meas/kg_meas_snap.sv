// Snapshot RAM of kg_meas, in banks of 512 x 64 so that it maps onto the SRAM
// macros. A read returns its word two cycles later, because the macro output
// takes most of the period and each bank's word is registered straight behind
// the array. The bank multiplexer follows those registers.
module kg_meas_snap #(
    parameter  int unsigned Depth = 1536,
    parameter  int unsigned Width = 250,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic             en,
    input logic             we,
    input logic [AddrW-1:0] addr,
    input logic [Width-1:0] wdata,

    output logic             rdata_valid,
    output logic [Width-1:0] rdata
);

  localparam int unsigned Lanes = (Width + 63) / 64;
  localparam int unsigned BankDepth = (Depth < 512) ? Depth : 512;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned NumBanks = (Depth + BankDepth - 1) / BankDepth;
  localparam int unsigned BankSelW = (NumBanks > 1) ? $clog2(NumBanks) : 1;

  logic [Lanes*64-1:0] lane_wdata;
  logic [BankSelW-1:0] bank;
  logic [BankSelW-1:0] read_bank[Lanes];
  logic [BankSelW-1:0] word_bank[Lanes];
  logic [Lanes*64-1:0] bank_rdata[NumBanks];
  logic [Lanes*64-1:0] word;
  logic read;
  logic read_q;

  assign lane_wdata = (Lanes * 64)'(wdata);
  assign bank = BankSelW'(addr >> BankAddrW);
  assign read = en && !we;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      kg_ram_sp #(
          .Depth (BankDepth),
          .Width (64),
          .OutReg(1'b1)
      ) u_snap_ram (
          .clk  (clk),
          .en   (en && (bank == BankSelW'(b))),
          .we   (we),
          .addr (addr[BankAddrW-1:0]),
          .wdata(lane_wdata[64*lane+:64]),
          .rdata(bank_rdata[b][64*lane+:64])
      );
    end
  end

  // One copy of the bank select per lane, kept apart in synthesis, so that
  // none drives the whole read word. The second stage follows the RAM output
  // registers.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        read_bank[lane] <= '0;
        word_bank[lane] <= '0;
      end
    end else begin
      if (read) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          read_bank[lane] <= bank;
        end
      end
      if (read_q) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          word_bank[lane] <= read_bank[lane];
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      word[64*lane+:64] = bank_rdata[word_bank[lane]][64*lane+:64];
    end
  end

  // Read valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      rdata_valid <= 1'b0;
    end else begin
      read_q <= read;
      rdata_valid <= read_q;
    end
  end

  assign rdata = word[Width-1:0];

  logic unused_pad;
  assign unused_pad = ^word;

  // Assertions
  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> int'(addr) < Depth);
  a_bank_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_bank[Lanes-1] == read_bank[0] && word_bank[Lanes-1] == word_bank[0]);

endmodule
