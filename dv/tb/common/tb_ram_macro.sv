// Testbench of the RAM wrappers built with KG_SRAM_MACROS on the PDK's
// behavioural macro models: every mapped size and two sizes left to flops, with
// random writes and reads checked against a plain array.
module tb_ram_macro;

  localparam int unsigned NumOps = 20000;

  logic clk = 1'b0;
  int errors = 0;
  int reads = 0;
  bit done[10];

  always #5 clk = ~clk;

  // Single port: random write or read of one address per cycle
  for (genvar size = 0; size < 8; size++) begin : g_sp
    localparam int unsigned Depth = (size == 0) ? 8192 : (size == 1) ? 512 : (size == 2) ? 512 :
        (size == 3) ? 4096 : (size == 4) ? 4096 : (size == 5) ? 256 : (size == 6) ? 1024 : 64;
    localparam int unsigned Width = (size == 0) ? 32 : (size == 1) ? 64 : (size == 2) ? 32 :
        (size == 3) ? 16 : (size == 4) ? 8 : (size == 5) ? 32 : (size == 6) ? 16 : 8;
    localparam int unsigned AddrW = $clog2(Depth);

    logic en;
    logic we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;
    logic [Width-1:0] model[Depth];
    bit written[Depth];

    kg_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    initial begin
      logic [Width-1:0] expected;
      logic [Width-1:0] held;
      bit check;
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      check = 1'b0;
      held = '0;
      @(negedge clk);
      for (int op = 0; op < NumOps; op++) begin
        en   = ($urandom_range(9) != 0);
        we   = ($urandom_range(2) == 0) || (op < 64);
        addr = AddrW'((op < 64) ? op : $urandom_range(Depth - 1));
        if (op >= 64 && !written[addr]) we = 1'b1;
        wdata = Width'({$urandom(), $urandom()});
        @(posedge clk);
        #1;
        if (en && !we) begin
          expected = model[addr];
          if (rdata !== expected) begin
            $display("ERROR kg_ram_sp %0dx%0d read %0d gave %h, expected %h", Depth, Width, addr,
                     rdata, expected);
            errors++;
          end
          held  = rdata;
          check = 1'b1;
          reads++;
        end else if (check && rdata !== held) begin
          $display("ERROR kg_ram_sp %0dx%0d output changed without a read", Depth, Width);
          errors++;
        end
        if (en && we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
        @(negedge clk);
      end
      done[size] = 1'b1;
    end
  end

  // Two port: a write and a read of another address in the same cycle
  for (genvar size = 0; size < 2; size++) begin : g_dp
    localparam int unsigned Depth = (size == 0) ? 512 : 256;
    localparam int unsigned Width = (size == 0) ? 64 : 32;
    localparam int unsigned AddrW = $clog2(Depth);

    logic wr_en;
    logic [AddrW-1:0] wr_addr;
    logic [Width-1:0] wr_data;
    logic rd_en;
    logic [AddrW-1:0] rd_addr;
    logic [Width-1:0] rd_data;
    logic [Width-1:0] model[Depth];
    bit written[Depth];

    kg_ram_dp #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    initial begin
      logic [Width-1:0] expected;
      wr_en   = 1'b0;
      rd_en   = 1'b0;
      wr_addr = '0;
      rd_addr = '0;
      wr_data = '0;
      @(negedge clk);
      for (int op = 0; op < Depth; op++) begin
        wr_en = 1'b1;
        wr_addr = AddrW'(op);
        wr_data = Width'({$urandom(), $urandom()});
        model[op] = wr_data;
        @(negedge clk);
      end
      for (int op = 0; op < NumOps; op++) begin
        wr_en   = ($urandom_range(1) == 0);
        wr_addr = AddrW'($urandom_range(Depth - 1));
        wr_data = Width'({$urandom(), $urandom()});
        rd_en   = ($urandom_range(3) != 0);
        rd_addr = AddrW'($urandom_range(Depth - 1));
        // The macros leave a read of the address written in the same cycle undefined
        if (wr_en && rd_addr == wr_addr) rd_addr = rd_addr + 1'b1;
        expected = model[rd_addr];
        @(posedge clk);
        #1;
        if (rd_en) begin
          if (rd_data !== expected) begin
            $display("ERROR kg_ram_dp %0dx%0d read %0d gave %h, expected %h", Depth, Width,
                     rd_addr, rd_data, expected);
            errors++;
          end
          reads++;
        end
        if (wr_en) model[wr_addr] = wr_data;
        @(negedge clk);
      end
      done[8+size] = 1'b1;
    end
  end

  initial begin
    wait (done.and());
    if (errors != 0) $fatal(1, "FAIL tb_ram_macro: %0d errors in %0d reads", errors, reads);
    $display("PASS tb_ram_macro: %0d reads", reads);
    $finish;
  end

endmodule
