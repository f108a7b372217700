// Window bookkeeping behind measurement validity. Every held epoch has one
// column of three bits per channel: good (no bad window seen), star (the first
// window ending at or after the snapshot has closed) and done (the window after
// that one has closed too). A verdict updates its channel's row against the
// snapshot ticks of all held epochs in one cycle. A verdict that orders a slew
// also clears good, a cycle later, for every snapshot of its channel taken
// after the window, and leaves a mark that clears good of the channel's later
// snapshots until the slew's apply tick.
module kg_meas_valid
  import kg_pkg::*;
#(
    parameter int unsigned NumChan = 64,
    parameter int unsigned Depth = 24,
    localparam int unsigned SlotW = $clog2(Depth),
    localparam int unsigned ChanIdxW = $clog2(NumChan)
) (
    input logic clk,
    input logic rst_n,

    // Epoch allocation, whose snapshot tick is the current tick
    input logic [TickW-1:0] tick_now,
    input logic             alloc,
    input logic [SlotW-1:0] alloc_slot,

    // Snapshot response of one channel
    input logic             rsp_valid,
    input logic [ChanW-1:0] rsp_chan,
    input logic [SlotW-1:0] rsp_slot,
    input logic             rsp_active,
    input logic             rsp_restart,

    // Window verdicts from the lock unit
    input kg_verdict_t verdict,
    input logic        verdict_valid,

    // Release check and record lookup. The slot is loaded when its release
    // starts and holds until the next one.
    output logic [   Depth-1:0] slot_closed,
    input  logic                query_load,
    input  logic [   SlotW-1:0] query_slot,
    input  logic [ChanIdxW-1:0] query_chan,
    output logic                query_good,
    output logic                query_done
);

  // Each copy of the query slot selects the columns of ChanPerCopy channels
  localparam int unsigned ChanPerCopy = 8;
  localparam int unsigned QueryCopies = (NumChan + ChanPerCopy - 1) / ChanPerCopy;
  // A slew mark lives for less than ApplyDelay ticks, so the low bits of its
  // apply tick name the tick that ends it
  localparam int unsigned ApplyW = $clog2(ApplyDelay);

  logic [TickW-1:0] slot_tick[Depth];
  logic [TickW-1:0] slot_prev[Depth];
  logic [Depth-1:0] slot_has_prev;
  logic [TickW-1:0] last_tick;
  logic have_last;

  logic [Depth-1:0] row_good[NumChan];
  logic [Depth-1:0] row_star[NumChan];
  logic [Depth-1:0] row_done[NumChan];
  logic [NumChan-1:0] carry_good;

  // Registered verdict
  kg_verdict_t verdict_q;
  logic verdict_q_valid;
  logic verdict_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q_valid <= 1'b0;
      verdict_q <= '0;
    end else begin
      verdict_q_valid <= verdict_valid;
      if (verdict_valid) begin
        verdict_q <= verdict;
      end
    end
  end

  assign verdict_bad = !verdict_q.good || verdict_q.slip;

  // Slew marks. A mark ends in the last tick before the apply tick, so an
  // epoch allocated at the apply tick itself is clear of it: the engines copy
  // the state after that tick's commands.
  logic [TickW-1:0] slew_apply;
  logic slew_late;
  logic [ApplyW-1:0] tick_next;
  logic [NumChan-1:0] slew_open;
  logic [ApplyW-1:0] slew_end[NumChan];

  assign slew_apply = verdict_q.tick + TickW'(ApplyDelay);
  assign slew_late  = kg_tick_reached(tick_now, slew_apply);
  assign tick_next  = ApplyW'(tick_now + TickW'(1));

  // Tick compares against every held snapshot
  logic [Depth-1:0] after_prev;
  logic [Depth-1:0] reaches_own;
  logic after_last;

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      logic [TickW-1:0] own_tick;
      logic [TickW-1:0] prev_tick;
      logic has_prev;
      own_tick  = slot_tick[k];
      prev_tick = slot_prev[k];
      has_prev  = slot_has_prev[k];
      if (alloc && (alloc_slot == SlotW'(k))) begin
        own_tick  = tick_now;
        prev_tick = last_tick;
        has_prev  = have_last;
      end
      after_prev[k] = !has_prev ||
          (kg_tick_reached(verdict_q.tick, prev_tick) && (verdict_q.tick != prev_tick));
      reaches_own[k] = kg_tick_reached(verdict_q.tick, own_tick);
    end
    after_last = !have_last ||
        (kg_tick_reached(verdict_q.tick, last_tick) && (verdict_q.tick != last_tick));
  end

  // Snapshots after a slew window, cleared one cycle after its verdict. The
  // tick compares sit behind the allocation's slot select, the longest path
  // of the unit, and clearing the rows from them in the same cycle missed the
  // clock by 20 ns.
  logic slew_clear_q;
  logic [ChanW-1:0] slew_chan_q;
  logic [Depth-1:0] slew_after_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_clear_q <= 1'b0;
      slew_chan_q  <= '0;
      slew_after_q <= '0;
    end else begin
      slew_clear_q <= verdict_q_valid && verdict_q.slew;
      slew_chan_q  <= verdict_q.chan;
      slew_after_q <= ~reaches_own;
    end
  end

  // Per-slot snapshot ticks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tick <= '0;
      have_last <= 1'b0;
      slot_has_prev <= '0;
      for (int k = 0; k < Depth; k++) begin
        slot_tick[k] <= '0;
        slot_prev[k] <= '0;
      end
    end else if (alloc) begin
      slot_tick[alloc_slot] <= tick_now;
      slot_prev[alloc_slot] <= last_tick;
      slot_has_prev[alloc_slot] <= have_last;
      last_tick <= tick_now;
      have_last <= 1'b1;
    end
  end

  // Channel rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_good <= '1;
      for (int c = 0; c < NumChan; c++) begin
        row_good[c] <= '0;
        row_star[c] <= '0;
        row_done[c] <= '1;
      end
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        logic [Depth-1:0] good;
        logic [Depth-1:0] star;
        logic [Depth-1:0] done;
        logic carry;
        logic hit;
        good  = row_good[c];
        star  = row_star[c];
        done  = row_done[c];
        carry = carry_good[c];
        hit   = verdict_q_valid && (verdict_q.chan == ChanW'(c));

        // Every snapshot after a slew window is from before the slew
        if (slew_clear_q && (slew_chan_q == ChanW'(c))) begin
          good = good & ~slew_after_q;
        end

        // Fresh column, holding the verdicts that closed since the last
        // snapshot, and invalid while a slew is ordered and not applied
        if (alloc) begin
          good[alloc_slot] = carry && !slew_open[c];
          star[alloc_slot] = 1'b0;
          done[alloc_slot] = 1'b0;
          carry = 1'b1;
        end

        // Verdict against every open column
        if (hit) begin
          for (int k = 0; k < Depth; k++) begin
            if (!done[k] && after_prev[k]) begin
              if (verdict_bad) begin
                good[k] = 1'b0;
              end
              if (star[k]) begin
                done[k] = 1'b1;
              end else if (reaches_own[k]) begin
                star[k] = 1'b1;
              end
            end
          end
          if (after_last && verdict_bad && !alloc) begin
            carry = 1'b0;
          end
        end

        // A stopped or restarted channel never closes its older windows
        if (rsp_valid && (rsp_chan == ChanW'(c))) begin
          if (rsp_restart) begin
            for (int k = 0; k < Depth; k++) begin
              if ((k != int'(rsp_slot)) && !done[k]) begin
                done[k] = 1'b1;
                good[k] = 1'b0;
              end
            end
          end
          if (!rsp_active) begin
            done[rsp_slot] = 1'b1;
          end
        end

        row_good[c]   <= good;
        row_star[c]   <= star;
        row_done[c]   <= done;
        carry_good[c] <= carry;
      end
    end
  end

  // Slew marks, set by a verdict that arrives before its apply tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_open <= '0;
      for (int c = 0; c < NumChan; c++) begin
        slew_end[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        logic open;
        logic [ApplyW-1:0] open_end;
        open = slew_open[c];
        open_end = slew_end[c];
        if (verdict_q_valid && verdict_q.slew && (verdict_q.chan == ChanW'(c)) && !slew_late) begin
          open = 1'b1;
          open_end = ApplyW'(slew_apply);
        end
        if (open && (tick_next == open_end)) begin
          open = 1'b0;
        end
        slew_open[c] <= open;
        slew_end[c]  <= open_end;
      end
    end
  end

  // Verdicts of an older generation still count, which can only invalidate
  logic unused_gen;
  assign unused_gen = ^verdict_q.gen;

  // Release and lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_closed <= '0;
    end else begin
      for (int k = 0; k < Depth; k++) begin
        logic all_done;
        all_done = 1'b1;
        for (int c = 0; c < NumChan; c++) begin
          all_done &= row_done[c][k];
        end
        slot_closed[k] <= all_done && !(alloc && (alloc_slot == SlotW'(k)));
      end
    end
  end

  logic [SlotW-1:0] query_sel[QueryCopies];
  logic [NumChan-1:0] column_good;
  logic [NumChan-1:0] column_done;

  // The copies are kept apart in synthesis, so that none drives every row
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < QueryCopies; g++) begin
        query_sel[g] <= '0;
      end
    end else if (query_load) begin
      for (int g = 0; g < QueryCopies; g++) begin
        query_sel[g] <= query_slot;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      column_good[c] = row_good[c][query_sel[c/ChanPerCopy]];
      column_done[c] = row_done[c][query_sel[c/ChanPerCopy]];
    end
  end

  assign query_good = column_good[query_chan];
  assign query_done = column_done[query_chan];

  // Assertions
  a_alloc_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> int'(alloc_slot) < Depth);
  a_rsp_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid |-> (int'(rsp_chan) < NumChan) && (int'(rsp_slot) < Depth));
  a_verdict_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_q_valid |-> int'(verdict_q.chan) < NumChan);
  a_query_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) query_load |-> int'(query_slot) < Depth);
  a_fresh_slot_open :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |=> !slot_closed[$past(alloc_slot)]);
  a_slew_verdict_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_q_valid && verdict_q.slew |-> !slew_late);

endmodule
