// Synchronous FIFO with valid/ready on both sides, built on the dual-port RAM
// wrapper. The RAM read is issued ahead into a two-entry output stage (head
// and skid), so one push and one pop can be taken in every cycle once Depth
// is 4 or more. The input is not ready in reset or in the cycle after it.
module kg_fifo #(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned Width  = 64,
    localparam int unsigned AddrW  = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 2)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [ Width-1:0] in_data,
    input  logic              in_valid,
    output logic              in_ready,
    output logic [ Width-1:0] out_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [CountW-1:0] count
);

  // The RAM is cut into slices of up to 32 bits, each read through its own
  // copy of the read pointer and of the skid select, so that no register
  // drives the multiplexers of a whole wide word
  localparam int unsigned SliceW = 32;
  localparam int unsigned Slices = (Width + SliceW - 1) / SliceW;

  logic [AddrW-1:0] wr_ptr;
  logic [AddrW-1:0] rd_addr[Slices];
  logic skid_sel[Slices];
  logic [CountW-1:0] ram_count;
  logic ram_rd;
  logic ram_data_pending;
  logic [Width-1:0] ram_rd_data;
  logic [Width-1:0] skid_data;
  logic skid_valid;
  logic [1:0] stage_after;
  logic accept;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign in_ready = accept && (count < CountW'(Depth));
  assign pop = out_valid && out_ready;

  // Read ahead while the stage will have room for the word one cycle later
  assign stage_after = 2'(out_valid) + 2'(skid_valid) + 2'(ram_data_pending) - 2'(pop);
  assign ram_rd = (ram_count != '0) && (stage_after <= 2'd1);

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    localparam int unsigned Low = slice * SliceW;
    localparam int unsigned High = (Low + SliceW < Width) ? Low + SliceW : Width;

    kg_ram_dp #(
        .Depth(Depth),
        .Width(High - Low)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push),
        .wr_addr(wr_ptr),
        .wr_data(in_data[High-1:Low]),
        .rd_en  (ram_rd),
        .rd_addr(rd_addr[slice]),
        .rd_data(ram_rd_data[High-1:Low])
    );
  end

  // Pointer and select copies, kept apart in synthesis
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slice = 0; slice < Slices; slice++) begin
        rd_addr[slice]  <= '0;
        skid_sel[slice] <= 1'b0;
      end
    end else begin
      for (int slice = 0; slice < Slices; slice++) begin
        if (ram_rd) begin
          rd_addr[slice] <= (rd_addr[slice] == AddrW'(Depth - 1)) ? '0 : rd_addr[slice] + 1'b1;
        end
        if (pop || !out_valid) begin
          skid_sel[slice] <= skid_valid && ram_data_pending;
        end else if (ram_data_pending) begin
          skid_sel[slice] <= 1'b1;
        end
      end
    end
  end

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept <= 1'b0;
      wr_ptr <= '0;
      ram_count <= '0;
      count <= '0;
      ram_data_pending <= 1'b0;
    end else begin
      accept <= 1'b1;
      if (push) begin
        wr_ptr <= (wr_ptr == AddrW'(Depth - 1)) ? '0 : wr_ptr + 1'b1;
      end
      ram_count <= ram_count + CountW'(push) - CountW'(ram_rd);
      count <= count + CountW'(push) - CountW'(pop);
      ram_data_pending <= ram_rd;
    end
  end

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (pop || !out_valid) begin
        out_valid  <= skid_valid || ram_data_pending;
        skid_valid <= skid_valid && ram_data_pending;
      end else if (ram_data_pending) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // Head and skid words, one slice per select copy. A loop over the bits would
  // give the same logic, but simulators then update every bit on its own.
  for (genvar slice = 0; slice < Slices; slice++) begin : g_stage
    localparam int unsigned Low = slice * SliceW;
    localparam int unsigned High = (Low + SliceW < Width) ? Low + SliceW : Width;

    always_ff @(posedge clk) begin
      if (pop || !out_valid) begin
        out_data[High-1:Low] <= skid_sel[slice] ? skid_data[High-1:Low] : ram_rd_data[High-1:Low];
        if (skid_sel[slice] && ram_data_pending) begin
          skid_data[High-1:Low] <= ram_rd_data[High-1:Low];
        end
      end else if (ram_data_pending) begin
        skid_data[High-1:Low] <= ram_rd_data[High-1:Low];
      end
    end
  end

  // Assertions
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |-> !push);
  a_stage_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_data_pending && out_valid && !pop |-> !skid_valid);
  a_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid);
  a_no_read_of_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd |-> ram_count != '0);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  a_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_addr[Slices-1] == rd_addr[0] && skid_sel[Slices-1] == skid_valid);
  a_count_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
    count == ram_count + CountW'(ram_data_pending) + CountW'(out_valid) + CountW'(skid_valid));

endmodule
