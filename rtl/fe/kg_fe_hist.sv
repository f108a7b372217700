// ADC histogram of one component: sixteen saturating counts, bin b counting
// code b - 8. Each new unblanked sample reads its bin in one cycle and writes
// the incremented count back in the next, so one shared incrementer serves
// all counts. Both reads go through one-hot AND-OR selects, so the sample
// code and the host's bin select each drive a decoder rather than every count
// bit.
module kg_fe_hist
  import kg_pkg::*;
#(
    parameter int unsigned CountW = 24,
    localparam int unsigned BinW = AdcW,
    localparam int unsigned NumBins = 2 ** AdcW
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               hold,
    input  logic               in_new,
    input  logic [   AdcW-1:0] in_code,
    input  logic               in_blank,
    input  logic [NumBins-1:0] rd_select,
    output logic [ CountW-1:0] rd_count
);

  localparam logic [BinW-1:0] OffsetBinary = {1'b1, {(BinW - 1) {1'b0}}};

  logic [CountW-1:0] counts[NumBins];
  logic [BinW-1:0] in_bin;
  logic [NumBins-1:0] in_select;
  logic [CountW-1:0] in_count;
  logic update;
  logic [BinW-1:0] update_bin;
  logic [CountW-1:0] update_count;

  assign in_bin = in_code ^ OffsetBinary;

  always_comb begin
    in_count = '0;
    rd_count = '0;
    for (int b = 0; b < NumBins; b++) begin
      in_select[b] = (in_bin == BinW'(b));
      in_count = in_count | (counts[b] & {CountW{in_select[b]}});
      rd_count = rd_count | (counts[b] & {CountW{rd_select[b]}});
    end
  end

  // Read and increment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update <= 1'b0;
    end else begin
      update <= in_new && !in_blank && !hold && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (in_new) begin
      update_bin   <= in_bin;
      update_count <= (&in_count) ? in_count : in_count + CountW'(1);
    end
  end

  // Write back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBins; b++) begin
        counts[b] <= '0;
      end
    end else if (clear) begin
      for (int b = 0; b < NumBins; b++) begin
        counts[b] <= '0;
      end
    end else if (update) begin
      counts[update_bin] <= update_count;
    end
  end

  // Assertions
  a_read_one_bin :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_select));
  a_one_update_per_tick :
  assert property (@(posedge clk) disable iff (!rst_n) update |-> !$past(update));

endmodule
