// Testbench of kg_acq_array: dwells of staggered lane rounds as kg_acq_dwell
// sends them, with the signed coherent I and Q sums of every dump checked
// against a model of the lanes. The power squares the sums, so a sign error
// in one of them is invisible in the map and must be caught here.
module tb_acq_array
  import kg_acq_pkg::*;
#(
    parameter int unsigned Lanes = 32
);

  localparam int unsigned NumDwells = 8;
  localparam int WipeMax = (1 << (WipeW - 1)) - 1;
  localparam longint unsigned Watchdog = 64'd1_000_000;

  typedef struct {
    int lane;
    int slot;
    bit first_round;
    bit last_round;
    int i;
    int q;
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bcast_t bcast;
  logic sum_valid;
  cell_sum_t sum;

  always #5 clk = ~clk;

  kg_acq_array #(
      .NumLanes(Lanes)
  ) u_array (
      .clk      (clk),
      .rst_n    (rst_n),
      .bcast    (bcast),
      .sum_valid(sum_valid),
      .sum      (sum)
  );

  // Lane model
  bit delay_line[2*Lanes-1];
  int acc_i[Lanes][NumSlots];
  int acc_q[Lanes][NumSlots];
  bit active[Lanes];
  record_t expected[$];

  longint unsigned cycle;
  int dumps;
  int errors;

  // Records leaving the array, in the order of their dumps
  always @(posedge clk) begin
    record_t want;
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_acq_array: watchdog at cycle %0d", cycle);
    if (rst_n && sum_valid) begin
      if (expected.size() == 0) begin
        $display("ERROR record of lane %0d slot %0d without a dump at cycle %0d", sum.lane,
                 sum.slot, cycle);
        errors++;
      end else begin
        want = expected.pop_front();
        if ((int'(sum.lane) != want.lane) || (int'(sum.slot) != want.slot)
            || (sum.first_round != want.first_round) || (sum.last_round != want.last_round)
            || (int'(sum.i) != want.i) || (int'(sum.q) != want.q)) begin
          $display("ERROR cycle %0d: lane %0d slot %0d first %0b last %0b I %0d Q %0d, expected ",
                   cycle, sum.lane, sum.slot, sum.first_round, sum.last_round, int'(sum.i),
                   int'(sum.q), "lane %0d slot %0d first %0b last %0b I %0d Q %0d", want.lane,
                   want.slot, want.first_round, want.last_round, want.i, want.q);
          errors++;
        end
        dumps++;
      end
    end
  end

  task automatic idle(input int cycles);
    bcast = '0;
    repeat (cycles) @(negedge clk);
  endtask

  // One replica shift, which lanes see from the next word on
  task automatic shift_word(input bit rep_bit);
    bcast = '0;
    bcast.shift = 1'b1;
    bcast.rep_bit = rep_bit;
    @(negedge clk);
    for (int tap = 2 * Lanes - 2; tap > 0; tap--) delay_line[tap] = delay_line[tap-1];
    delay_line[0] = rep_bit;
  endtask

  // One slot word of a sample, applied to the lane model as the lanes do
  task automatic slot_word(input int slot, input int lane, input edge_e kind,
                           input bit first_round);
    record_t dump;
    int sample_i;
    int sample_q;
    int term_i;
    int term_q;
    bit hit;
    sample_i = $urandom_range(2 * WipeMax) - WipeMax;
    sample_q = $urandom_range(2 * WipeMax) - WipeMax;
    bcast = '0;
    bcast.valid = 1'b1;
    bcast.slot = SlotW'(slot);
    bcast.i = WipeW'(sample_i);
    bcast.q = WipeW'(sample_q);
    bcast.edge_lane = 8'(lane);
    bcast.edge_kind = kind;
    bcast.first_round = first_round;
    for (int index = 0; index < Lanes; index++) begin
      hit = (kind != EdgeNone) && (index == lane);
      term_i = delay_line[2*index] ? -sample_i : sample_i;
      term_q = delay_line[2*index] ? -sample_q : sample_q;
      if (hit) begin
        if (kind inside {EdgeRestart, EdgeStop}) begin
          dump = '{
              lane,
              slot,
              first_round,
              kind == EdgeStop,
              acc_i[index][slot],
              acc_q[index][slot]
          };
          expected.push_back(dump);
        end
        acc_i[index][slot] = (kind == EdgeStop) ? 0 : term_i;
        acc_q[index][slot] = (kind == EdgeStop) ? 0 : term_q;
        if (slot == NumSlots - 1) active[index] = (kind != EdgeStop);
      end else if (active[index]) begin
        acc_i[index][slot] += term_i;
        acc_q[index][slot] += term_q;
      end
    end
    @(negedge clk);
  endtask

  // One dwell: every lane starts, restarts rounds - 1 times and stops, two
  // samples after the lane before it
  task automatic dwell(input int rounds, input int length, input int gap_percent);
    int lane;
    edge_e kind;
    repeat (2 * Lanes) shift_word($urandom_range(1));
    for (int round = 0; round <= rounds; round++) begin
      for (int position = 0; position < length; position++) begin
        if ((round == rounds) && (position > 2 * (Lanes - 1))) break;
        repeat ($urandom_range(2)) shift_word($urandom_range(1));
        lane = position / 2;
        kind = EdgeNone;
        if ((position % 2 == 0) && (lane < Lanes)) begin
          kind = (round == 0) ? EdgeStart : ((round == rounds) ? EdgeStop : EdgeRestart);
        end
        for (int slot = 0; slot < NumSlots; slot++) begin
          slot_word(slot, lane, kind, round == 1);
          if ($urandom_range(99) < gap_percent) idle($urandom_range(1, 3));
        end
      end
    end
    idle(8);
  endtask

  initial begin
    int sent;
    cycle  = 0;
    dumps  = 0;
    errors = 0;
    bcast  = '0;
    foreach (delay_line[tap]) delay_line[tap] = 1'b0;
    foreach (active[lane]) active[lane] = 1'b0;

    // The delay line has no reset, so it is filled before the first dwell
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int tap = 0; tap < 2 * Lanes - 1; tap++) shift_word(1'b0);
    idle(4);

    for (int count = 0; count < NumDwells; count++) begin
      dwell($urandom_range(1, 4), 2 * Lanes + $urandom_range(0, 9), (count % 2) * 20);

      // A reset between dwells, with the pipeline drained
      if (count == NumDwells / 2) begin
        rst_n = 1'b0;
        foreach (active[lane]) active[lane] = 1'b0;
        idle(3);
        rst_n = 1'b1;
        idle(8);
      end
    end
    idle(8);

    sent = dumps + expected.size();
    if (expected.size() != 0) begin
      $display("ERROR %0d dumps never left the array", expected.size());
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tb_acq_array: %0d errors in %0d dumps", errors, sent);
    $display("PASS tb_acq_array: %0d dumps of %0d lanes", dumps, Lanes);
    $finish;
  end

endmodule
