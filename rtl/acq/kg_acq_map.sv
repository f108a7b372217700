// Noncoherent map: read-modify-write of every scaled cell power into the
// 24-bit map RAM on one single-port RAM. The read data is registered straight
// behind the array, in the RAM wrapper, before the add, so a cell is written
// two cycles after its read, and two reads then two writes keep the port at
// two cycles per cell. In the last round the write side keeps the running sum,
// the largest cell and the twelve aided-window cells, so the decision never
// has to search the RAM.
module kg_acq_map
  import kg_acq_pkg::*;
#(
    parameter int unsigned NumLanes = 256,
    localparam int unsigned LaneW = $clog2(NumLanes),
    localparam int unsigned CellAddrW = LaneW + SlotW,
    localparam int unsigned SumW = CellW + CellAddrW
) (
    input logic clk,
    input logic rst_n,

    input  logic        power_valid,
    input  cell_power_t power,
    input  logic        stats_clear,
    output logic        idle,

    // Host read of one cell
    input  logic                 host_rd_valid,
    input  logic [CellAddrW-1:0] host_rd_addr,
    output logic                 host_rd_ready,
    output logic [    CellW-1:0] host_rd_data,

    // Last-round statistics
    output logic [ SumW-1:0] stat_sum,
    output logic [CellW-1:0] stat_max,
    output logic [LaneW-1:0] stat_max_lane,
    output logic [SlotW-1:0] stat_max_slot,
    output logic             stat_max_seen,
    output logic [CellW-1:0] stat_window  [WindowLen]
);

  localparam int unsigned Depth = NumLanes * NumSlots;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned HighW = 16;
  localparam int unsigned LowW = CellW - HighW;
  localparam int unsigned CentreSlot = NumSlots / 2;
  localparam int signed CentreLane = NumLanes / 2;

  cell_power_t queued;
  logic queued_valid;
  logic queued_ready;
  logic [$clog2(FifoDepth+2)-1:0] queued_count;
  logic queue_in_ready;

  logic read_cell;
  logic read_is_cell;
  cell_power_t read_cell_q;
  logic data_is_cell;
  cell_power_t data_cell_q;
  logic write_now;
  logic ram_en;
  logic ram_we;
  logic [CellAddrW-1:0] ram_addr;
  logic [CellW-1:0] ram_wdata;
  logic [CellW-1:0] ram_rdata;
  logic [CellW:0] added;
  logic [CellW-1:0] updated;
  logic host_take;
  logic written_valid;
  logic [CellW-1:0] written;
  logic [LaneW-1:0] written_lane;
  logic [SlotW-1:0] written_slot;
  logic signed [LaneW+1:0] written_offset;

  // Cell queue between the squarer and the RAM port
  kg_fifo #(
      .Depth(FifoDepth),
      .Width($bits(cell_power_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (power),
      .in_valid (power_valid),
      .in_ready (queue_in_ready),
      .out_data (queued),
      .out_valid(queued_valid),
      .out_ready(queued_ready),
      .count    (queued_count)
  );

  // Cell pipeline: read, register the read data, write
  assign write_now = data_is_cell;
  assign read_cell = queued_valid && !write_now;
  assign queued_ready = read_cell;
  assign host_rd_ready = !write_now && !queued_valid;
  assign host_take = host_rd_valid && host_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_is_cell <= 1'b0;
      data_is_cell <= 1'b0;
    end else begin
      read_is_cell <= read_cell;
      data_is_cell <= read_is_cell;
    end
  end

  always_ff @(posedge clk) begin
    if (read_cell) begin
      read_cell_q <= queued;
    end
    if (read_is_cell) begin
      data_cell_q <= read_cell_q;
    end
  end

  assign added = (CellW + 1)'(ram_rdata) + (CellW + 1)'(data_cell_q.power);
  assign updated = data_cell_q.first_round ? data_cell_q.power
                                           : (added[CellW] ? '1 : added[CellW-1:0]);

  always_comb begin
    ram_en = write_now || read_cell || host_take;
    ram_we = write_now;
    if (write_now) begin
      ram_addr = {LaneW'(data_cell_q.lane), data_cell_q.slot};
    end else if (read_cell) begin
      ram_addr = {LaneW'(queued.lane), queued.slot};
    end else begin
      ram_addr = host_rd_addr;
    end
    ram_wdata = updated;
  end

  kg_ram_sp #(
      .Depth (Depth),
      .Width (HighW),
      .OutReg(1'b1)
  ) u_ram_high (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata[CellW-1:LowW]),
      .rdata(ram_rdata[CellW-1:LowW])
  );

  kg_ram_sp #(
      .Depth (Depth),
      .Width (LowW),
      .OutReg(1'b1)
  ) u_ram_low (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata[LowW-1:0]),
      .rdata(ram_rdata[LowW-1:0])
  );

  // Host reads take the RAM output register, two cycles after the read
  assign host_rd_data = ram_rdata;
  assign idle = !power_valid && (queued_count == '0) && !read_is_cell && !data_is_cell
      && !written_valid;

  // Last-round statistics
  // The statistics run one cycle behind the write, off the RAM read path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= write_now && data_cell_q.last_round;
    end
  end

  always_ff @(posedge clk) begin
    written <= updated;
    written_lane <= LaneW'(data_cell_q.lane);
    written_slot <= data_cell_q.slot;
    written_offset <= (LaneW + 2)'(CentreLane) - (LaneW + 2)'(data_cell_q.lane);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_sum <= '0;
      stat_max <= '0;
      stat_max_lane <= '0;
      stat_max_slot <= '0;
      stat_max_seen <= 1'b0;
    end else if (stats_clear) begin
      stat_sum <= '0;
      stat_max <= '0;
      stat_max_lane <= '0;
      stat_max_slot <= '0;
      stat_max_seen <= 1'b0;
    end else if (written_valid) begin
      stat_sum <= stat_sum + SumW'(written);
      if (!stat_max_seen || (written > stat_max)) begin
        stat_max <= written;
        stat_max_lane <= written_lane;
        stat_max_slot <= written_slot;
        stat_max_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pos = 0; pos < WindowLen; pos++) begin
        stat_window[pos] <= '0;
      end
    end else if (stats_clear) begin
      for (int pos = 0; pos < WindowLen; pos++) begin
        stat_window[pos] <= '0;
      end
    end else if (written_valid && (written_slot == SlotW'(CentreSlot))
                 && (written_offset >= -6) && (written_offset <= 5)) begin
      stat_window[zigzag_pos(5'(written_offset))] <= written;
    end
  end

  // Assertions
  a_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) power_valid |-> queue_in_ready);
  a_write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> $past(read_cell, 2));
  a_rmw_stagger :
  assert property (@(posedge clk) disable iff (!rst_n)
      power_valid && (power.slot == '0) |-> (queued_count == '0) && !read_is_cell && !write_now);
  a_no_read_of_pending_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_cell && read_is_cell |-> {queued.lane, queued.slot} != {read_cell_q.lane, read_cell_q.slot});
  a_host_not_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) host_take |-> !ram_we);

endmodule
