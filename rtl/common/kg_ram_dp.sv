// Dual-port RAM wrapper: one write port and one read port with one cycle of
// read latency. With KG_SRAM_MACROS defined, a depth of 512 and a width that
// is a multiple of 32 map to side-by-side 512x32 two-port SG13G2 macros, and
// other sizes over 4,096 bits draw an elaboration warning. A read of the
// address written in the same cycle is undefined in the macros, so callers
// must avoid it (the model returns the old word).
module kg_ram_dp #(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

`ifdef KG_SRAM_MACROS
  localparam int unsigned MacroWidth = 32;
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = (Depth == 512) && (Width % MacroWidth == 0);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

`ifdef KG_SRAM_MACROS
  // The synthesis front end does not take elaboration tasks
`ifndef SYNTHESIS
  if (!UseMacro && (Depth * Width > MacroMinBits)) begin : g_no_macro
    $warning("kg_ram_dp: no SRAM macro for %0dx%0d, built from flops", Depth, Width);
  end
`endif

  // Port A writes and port B reads
  if (UseMacro) begin : g_macro_512
    for (genvar m = 0; m < Width / MacroWidth; m++) begin : g_slice
      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (wr_en),
          .A_WEN      (wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (wr_addr),
          .A_DIN      (wr_data[m*MacroWidth+:MacroWidth]),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (rd_en),
          .B_WEN      (1'b0),
          .B_REN      (rd_en),
          .B_ADDR     (rd_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (rd_data[m*MacroWidth+:MacroWidth]),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end
  end
`endif

endmodule
