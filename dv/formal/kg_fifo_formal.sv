// Proof harness of kg_fifo: a shadow queue of every accepted word
module kg_fifo_formal #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Width-1:0] in_data,
    input logic             in_valid,
    input logic             out_ready
);

  localparam int unsigned CountW = $clog2(Depth + 2);
  localparam int unsigned ShadowW = $clog2(Depth + 1);

  logic              in_ready;
  logic [Width-1:0]  out_data;
  logic              out_valid;
  logic [CountW-1:0] count;

  // The proof elaborates kg_fifo first, at these sizes, without its own
  // assertions, which Yosys cannot read
  kg_fifo
`ifndef FORMAL
  #(
      .Depth(Depth),
      .Width(Width)
  )
`endif
  dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (in_data),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .out_data (out_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .count    (count)
  );

  // Reset in the first cycle
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // Shadow queue
  logic [Depth-1:0][Width-1:0] shadow;
  logic [ShadowW-1:0] shadow_count;
  logic push;
  logic pop;
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (pop) begin
          if (i + 1 < Depth) shadow[i] <= shadow[i+1];
          if (push && (ShadowW'(i + 1) == shadow_count)) shadow[i] <= in_data;
        end else if (push && (ShadowW'(i) == shadow_count)) begin
          shadow[i] <= in_data;
        end
      end
      shadow_count <= shadow_count + ShadowW'(push) - ShadowW'(pop);
    end
  end

  // Cycles that a held word waits for out_valid
  logic [2:0] wait_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cycles <= '0;
    else if (out_valid || shadow_count == '0) wait_cycles <= '0;
    else wait_cycles <= wait_cycles + 3'd1;
  end

  // Properties
  a_count : assert property (@(posedge clk) disable iff (!rst_n) count == CountW'(shadow_count));
  a_no_pop_when_empty : assert property (@(posedge clk) disable iff (!rst_n) !out_valid || shadow_count != '0);
  a_head_data : assert property (@(posedge clk) disable iff (!rst_n) !out_valid || out_data == shadow[0]);
  a_no_push_when_full : assert property (@(posedge clk) disable iff (!rst_n) !in_ready || shadow_count < ShadowW'(Depth));
  a_head_within_3 : assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < 3'd3);
  a_ready_when_room : assert property (@(posedge clk) disable iff (!rst_n)
      $past(first) || !$past(rst_n) || shadow_count == ShadowW'(Depth) || in_ready);

endmodule
