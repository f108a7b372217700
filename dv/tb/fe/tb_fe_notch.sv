// Two kg_fe_notch in cascade, driven from a stimulus file and recorded for the model check
`timescale 1ns / 1ps
module tb_fe_notch
  import kg_pkg::*;
;

  localparam int unsigned DataW = 16;
  localparam longint unsigned Watchdog = 64'd50_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5.208ns clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  kg_word_t control[2];
  kg_word_t start[2];
  logic in_valid = 1'b0;
  logic signed [DataW-1:0] in_i = '0;
  logic signed [DataW-1:0] in_q = '0;
  logic in_blank = 1'b0;

  logic valid[3];
  logic signed [DataW-1:0] data_i[3];
  logic signed [DataW-1:0] data_q[3];
  logic blank[3];
  logic [31:0] frequency[2];
  logic converged[2];
  logic [7:0] converge_count[2];
  logic [7:0] loss_count[2];
  logic [31:0] power_in[2];
  logic [31:0] power_out[2];
  logic notch_event[2];

  assign valid[0]  = in_valid;
  assign data_i[0] = in_i;
  assign data_q[0] = in_q;
  assign blank[0]  = in_blank;

  for (genvar k = 0; k < 2; k++) begin : g_notch
    kg_fe_notch #(
        .DataW(DataW)
    ) u_notch (
        .clk           (clk),
        .rst_n         (rst_n),
        .control       (control[k]),
        .start_freq    (start[k]),
        .in_valid      (valid[k]),
        .in_i          (data_i[k]),
        .in_q          (data_q[k]),
        .in_blank      (blank[k]),
        .out_valid     (valid[k+1]),
        .out_i         (data_i[k+1]),
        .out_q         (data_q[k+1]),
        .out_blank     (blank[k+1]),
        .frequency     (frequency[k]),
        .converged     (converged[k]),
        .converge_count(converge_count[k]),
        .loss_count    (loss_count[k]),
        .power_in      (power_in[k]),
        .power_out     (power_out[k]),
        .notch_event   (notch_event[k])
    );
  end

  // Output records, tagged with the sample index in flight
  int out_file;
  int unsigned events[2] = '{0, 0};
  int index_queue[2][$];
  int errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++) begin
        if (notch_event[k]) events[k]++;
        if (valid[k+1]) begin
          if (index_queue[k].size() == 0) begin
            $display("ERROR %0d: notch %0d output without a sample", cycle, k);
            errors++;
          end else begin
            automatic int index = index_queue[k].pop_front();
            $fdisplay(out_file, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", k, index,
                      data_i[k+1], data_q[k+1], blank[k+1], frequency[k], converged[k],
                      converge_count[k], loss_count[k], power_in[k], power_out[k], cycle);
            if (k == 0) index_queue[1].push_back(index);
          end
        end
      end
    end
  end

  task automatic do_reset(input int index);
    for (int k = 0; k < 2; k++) begin
      foreach (index_queue[k][j]) $fdisplay(out_file, "L %0d %0d", k, index_queue[k][j]);
    end
    index_queue[0].delete();
    index_queue[1].delete();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // The first cycle after reset takes no sample
    repeat (2) @(posedge clk);
    $fdisplay(out_file, "R %0d", index);
  endtask

  initial begin
    string dir;
    int in_file;
    int count = 0;
    int reset_now, gap, xi, xq, xb;
    longint unsigned c0, s0, c1, s1;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    in_file  = $fopen({dir, "/notch_in.txt"}, "r");
    out_file = $fopen({dir, "/notch_out.txt"}, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "tb_fe_notch: cannot open files in %s", dir);
    control = '{default: '0};
    start   = '{default: '0};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    while ($fscanf(
        in_file, "%d %d %d %d %d %d %d %d %d", reset_now, gap, xi, xq, xb, c0, s0, c1, s1
    ) == 9) begin
      if (reset_now != 0) do_reset(count);
      repeat (gap - 1) @(posedge clk);
      control[0] <= c0;
      start[0] <= s0;
      control[1] <= c1;
      start[1] <= s1;
      in_valid <= 1'b1;
      in_i <= DataW'(xi);
      in_q <= DataW'(xq);
      in_blank <= xb[0];
      index_queue[0].push_back(count);
      @(posedge clk);
      in_valid <= 1'b0;
      count++;
    end
    repeat (16) @(posedge clk);
    $fdisplay(out_file, "E %0d %0d %0d", events[0], events[1], count);
    $fclose(out_file);
    $display("tb_fe_notch: %0d samples in %0d cycles, %0d errors", count, cycle, errors);
    if (errors == 0) $display("DONE tb_fe_notch");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > Watchdog) $fatal(1, "tb_fe_notch: watchdog at cycle %0d", cycle);
  end

  // Functional coverage: convergence and loss events of both notches
  covergroup cg_notch with function sample (logic second, logic loss);
    notch_point: coverpoint second {bins first = {1'b0}; bins second = {1'b1};}
    event_point: coverpoint loss {bins converged = {1'b0}; bins lost = {1'b1};}
    notch_event: cross notch_point, event_point;
  endgroup

  cg_notch notch_cov = new();
  logic [7:0] converge_seen[2] = '{0, 0};
  logic [7:0] loss_seen[2] = '{0, 0};

  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (rst_n && converge_count[k] != converge_seen[k]) notch_cov.sample(1'(k), 1'b0);
      if (rst_n && loss_count[k] != loss_seen[k]) notch_cov.sample(1'(k), 1'b1);
      converge_seen[k] = rst_n ? converge_count[k] : 8'd0;
      loss_seen[k] = rst_n ? loss_count[k] : 8'd0;
    end
  end

endmodule
