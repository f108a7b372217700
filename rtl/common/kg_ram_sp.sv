// Single-port RAM wrapper with one cycle of read latency, or two with OutReg.
// With KG_SRAM_MACROS defined, the sizes below map to SG13G2 SRAM macros and
// every other size is built from the behavioural model, which then draws an
// elaboration warning when it exceeds 4,096 bits. Without the define the model
// is used for all sizes. A write leaves rdata unchanged, as in the macros.
// OutReg puts a register straight behind the array, because a macro's clock
// to output (9.5 ns for the 8192x32 at the slow corner) leaves no time for
// logic in the same cycle. The register follows the array a cycle later, so
// rdata still holds until the next read.
module kg_ram_sp #(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 64,
    parameter  bit          OutReg = 1'b0,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  logic [Width-1:0] array_rdata;

`ifdef KG_SRAM_MACROS
  localparam bit Is8192x32 = (Depth == 8192) && (Width == 32);
  localparam bit Is512x64 = (Depth == 512) && (Width == 64);
  localparam bit Is512x32 = (Depth == 512) && (Width == 32);
  localparam bit Is4096x16 = (Depth == 4096) && (Width == 16);
  localparam bit Is4096x8 = (Depth == 4096) && (Width == 8);
  localparam bit Is256x32 = (Depth == 256) && (Width == 32);
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = Is8192x32 || Is512x64 || Is512x32 || Is4096x16 || Is4096x8 || Is256x32;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          array_rdata <= mem[addr];
        end
      end
    end
  end

`ifdef KG_SRAM_MACROS
  // The synthesis front end does not take elaboration tasks
`ifndef SYNTHESIS
  if (!UseMacro && (Depth * Width > MacroMinBits)) begin : g_no_macro
    $warning("kg_ram_sp: no SRAM macro for %0dx%0d, built from flops", Depth, Width);
  end
`endif

  // The 8192x32 macro has neither bit mask nor BIST pins
  if (Is8192x32) begin : g_macro_8192x32
    RM_IHPSG13_1P_8192x32_c4 u_macro (
        .A_CLK (clk),
        .A_MEN (en),
        .A_WEN (we),
        .A_REN (~we),
        .A_ADDR(addr),
        .A_DIN (wdata),
        .A_DLY (1'b1),
        .A_DOUT(array_rdata)
    );
  end

  if (Is512x64) begin : g_macro_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (en),
        .A_WEN      (we),
        .A_REN      (~we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (array_rdata),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end

  if (Is512x32) begin : g_macro_512x32
    RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (en),
        .A_WEN      (we),
        .A_REN      (~we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (array_rdata),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end

  if (Is4096x16) begin : g_macro_4096x16
    RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (en),
        .A_WEN      (we),
        .A_REN      (~we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (array_rdata),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end

  if (Is4096x8) begin : g_macro_4096x8
    RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (en),
        .A_WEN      (we),
        .A_REN      (~we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (array_rdata),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end

  if (Is256x32) begin : g_macro_256x32
    RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (en),
        .A_WEN      (we),
        .A_REN      (~we),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (array_rdata),
        .A_BM       ({Width{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end
`endif

  // Output register
  if (OutReg) begin : g_out_reg
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      rdata_q <= array_rdata;
    end

    assign rdata = rdata_q;
  end else begin : g_no_out_reg
    assign rdata = array_rdata;
  end

endmodule
