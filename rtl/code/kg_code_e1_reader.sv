// E1 code reader of one slot. Two entries hold the words of the running
// position (the word of chip K-2 and the one after it) and two more hold the
// words of a prepared load, each entry with its pilot (E1-C) and data (E1-B)
// word. An entry is named by its code-RAM word, so a response fills every
// entry that names its word. The running pair moves on only when chip K-2
// enters a new word, which keeps the late taps and one step back in reach.
// The running entries are named with the running code slot and the prepared
// ones with the code slot of the pending load. A load beyond the code also
// prepares the wrap pair (words 127 and 0) and hands a copy of it to the
// running position, whose first step from beyond the code takes it over, so
// a new preparation never waits for the running position.
module kg_code_e1_reader
  import kg_pkg::*;
#(
    parameter int unsigned ReaderId  = 0,
    parameter int unsigned ReaderIdW = 7
) (
    input logic clk,
    input logic rst_n,

    input logic [CodeSlotW-1:0] code_slot,
    input logic [CodeSlotW-1:0] prep_slot,
    input logic                 running,
    input logic                 run_beyond,
    input logic [    ChipW-1:0] chip,
    input logic                 prep_start,
    input logic                 prep_active,
    input logic [    ChipW-1:0] prep_chip,
    input logic                 prep_wrap,
    input logic                 load,
    input logic                 wrap,

    output logic [2:0] pilot_chips,
    output logic [2:0] data_chips,
    output logic       window_ok,
    output logic       prep_ready,

    output logic                 rd_valid,
    output logic [CodeAddrW-1:0] rd_addr,
    input  logic                 rd_grant,
    input  logic                 rsp_valid,
    input  logic [ReaderIdW-1:0] rsp_id,
    input  logic [         31:0] rsp_data
);

  localparam int unsigned WordW = CodeAddrW - CodeSlotW - 1;
  localparam int unsigned TagW = CodeSlotW + WordW;
  localparam logic [ChipW-1:0] CodeLen = ChipW'(E1CodeLen);
  localparam logic [WordW-1:0] LastWord = WordW'((E1CodeLen - 1) >> 5);

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic pilot_ok;
    logic data_ok;
    logic [31:0] pilot;
    logic [31:0] data;
  } entry_t;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchReq,
    FetchWait
  } fetch_state_e;

  // Chip arithmetic modulo the code length
  function automatic logic [ChipW-1:0] chip_back(input logic [ChipW-1:0] value,
                                                 input logic [ChipW-1:0] amount);
    if (value >= amount) begin
      chip_back = value - amount;
    end else begin
      chip_back = value + CodeLen - amount;
    end
  endfunction

  function automatic logic [ChipW-1:0] chip_ahead(input logic [ChipW-1:0] value);
    if (value == CodeLen - ChipW'(1)) begin
      chip_ahead = '0;
    end else begin
      chip_ahead = value + ChipW'(1);
    end
  endfunction

  function automatic logic [WordW-1:0] word_of(input logic [ChipW-1:0] value);
    word_of = WordW'(value >> 5);
  endfunction

  function automatic logic [WordW-1:0] word_after(input logic [WordW-1:0] word);
    if (word == LastWord) begin
      word_after = '0;
    end else begin
      word_after = word + WordW'(1);
    end
  endfunction

  // Entry pairs: running, prepared, prepared wrap pair, running wrap pair
  localparam int unsigned RunEntry = 0;
  localparam int unsigned PrepEntry = 2;
  localparam int unsigned PrepWrapEntry = 4;
  localparam int unsigned RunWrapEntry = 6;
  localparam int unsigned NumEntries = 8;

  entry_t entries[NumEntries];
  entry_t filled[NumEntries];
  entry_t next_entries[NumEntries];

  // The prepared wrap pair belongs to the preparation alone. The load copies
  // it into the running wrap pair, which holds it until the next load.
  logic wrap_prep;
  logic wrap_run;
  logic [TagW-1:0] wrap_first;
  logic [TagW-1:0] wrap_second;
  logic wrap_take;

  fetch_state_e fetch_state;
  logic [CodeAddrW-1:0] fetch_addr;
  logic stale_prep;
  logic prep_renaming;
  logic rsp_hit;

  logic [TagW-1:0] run_first;
  logic [TagW-1:0] run_second;
  logic [TagW-1:0] prep_first;
  logic [TagW-1:0] prep_second;
  logic [WordW-1:0] run_word;
  logic [WordW-1:0] prep_word;

  assign run_word = word_of(chip_back(chip, ChipW'(2)));
  assign prep_word = word_of(chip_back(prep_chip, ChipW'(2)));
  assign run_first = {code_slot, run_word};
  assign run_second = {code_slot, word_after(run_word)};
  assign prep_first = {prep_slot, prep_word};
  assign prep_second = {prep_slot, word_after(prep_word)};
  assign wrap_first = {prep_slot, LastWord};
  assign wrap_second = {prep_slot, WordW'(0)};
  assign wrap_run = running && run_beyond;
  assign wrap_take = wrap && (load ? prep_active && wrap_prep : wrap_run);

  assign rsp_hit = (fetch_state == FetchWait) && rsp_valid && (rsp_id == ReaderIdW'(ReaderId));

  typedef struct packed {
    entry_t low;
    entry_t high;
  } pair_t;

  function automatic entry_t rename(input entry_t entry, input logic [TagW-1:0] tag);
    rename = entry;
    rename.tag = tag;
    rename.pilot_ok = 1'b0;
    rename.data_ok = 1'b0;
  endfunction

  // Retag a pair so that it names both wanted words. An entry that names
  // neither is reused and loses its data.
  function automatic pair_t retag(input pair_t pair, input logic [TagW-1:0] first,
                                  input logic [TagW-1:0] second);
    logic has_first;
    logic has_second;
    retag = pair;
    has_first = (pair.low.tag == first) || (pair.high.tag == first);
    has_second = (pair.low.tag == second) || (pair.high.tag == second);
    if (!has_first && !has_second) begin
      retag.low  = rename(pair.low, first);
      retag.high = rename(pair.high, second);
    end else if (!has_first) begin
      if (pair.low.tag == second) begin
        retag.high = rename(pair.high, first);
      end else begin
        retag.low = rename(pair.low, first);
      end
    end else if (!has_second) begin
      if (pair.low.tag == first) begin
        retag.high = rename(pair.high, second);
      end else begin
        retag.low = rename(pair.low, second);
      end
    end
  endfunction

  logic [TagW-1:0] fetch_tag;

  assign fetch_tag = {fetch_addr[CodeAddrW-1-:CodeSlotW], fetch_addr[WordW-1:0]};

  // Entry next state: response, load, preparation, retag
  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      filled[entry] = entries[entry];
      if (rsp_hit && entry < RunWrapEntry && (entry < PrepEntry || !stale_prep)
          && entries[entry].tag == fetch_tag) begin
        if (fetch_addr[WordW]) begin
          filled[entry].pilot = rsp_data;
          filled[entry].pilot_ok = 1'b1;
        end else begin
          filled[entry].data = rsp_data;
          filled[entry].data_ok = 1'b1;
        end
      end
    end

    next_entries = filled;

    // Running pair
    if (wrap_take) begin
      next_entries[RunEntry]   = load ? filled[PrepWrapEntry] : filled[RunWrapEntry];
      next_entries[RunEntry+1] = load ? filled[PrepWrapEntry+1] : filled[RunWrapEntry+1];
    end else if (load) begin
      next_entries[RunEntry]   = filled[PrepEntry];
      next_entries[RunEntry+1] = filled[PrepEntry+1];
    end else if (running) begin
      {next_entries[RunEntry], next_entries[RunEntry+1]} =
          retag({next_entries[RunEntry], next_entries[RunEntry+1]}, run_first, run_second);
    end

    // Running wrap pair, complete whenever a load beyond the code installs it
    if (load) begin
      if (wrap_prep) begin
        next_entries[RunWrapEntry]   = filled[PrepWrapEntry];
        next_entries[RunWrapEntry+1] = filled[PrepWrapEntry+1];
      end else begin
        for (int entry = RunWrapEntry; entry < NumEntries; entry++) begin
          next_entries[entry].pilot_ok = 1'b0;
          next_entries[entry].data_ok  = 1'b0;
        end
      end
    end

    // Prepared pair and prepared wrap pair
    if (prep_start) begin
      for (int entry = PrepEntry; entry < RunWrapEntry; entry++) begin
        next_entries[entry].pilot_ok = 1'b0;
        next_entries[entry].data_ok  = 1'b0;
      end
    end else if (prep_active) begin
      {next_entries[PrepEntry], next_entries[PrepEntry+1]} =
          retag({next_entries[PrepEntry], next_entries[PrepEntry+1]}, prep_first, prep_second);
      if (wrap_prep) begin
        {next_entries[PrepWrapEntry], next_entries[PrepWrapEntry+1]} = retag(
            {next_entries[PrepWrapEntry], next_entries[PrepWrapEntry+1]}, wrap_first, wrap_second);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_prep <= 1'b0;
    end else if (prep_start) begin
      wrap_prep <= prep_wrap;
    end
  end

  logic [TagW-1:0] entry_tag[NumEntries];
  logic [NumEntries-1:0] entry_pilot_ok;
  logic [NumEntries-1:0] entry_data_ok;
  logic [31:0] entry_pilot[NumEntries];
  logic [31:0] entry_data[NumEntries];

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      entries[entry] = '{
          tag: entry_tag[entry],
          pilot_ok: entry_pilot_ok[entry],
          data_ok: entry_data_ok[entry],
          pilot: entry_pilot[entry],
          data: entry_data[entry]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NumEntries; entry++) begin
        entry_tag[entry] <= '0;
      end
      entry_pilot_ok <= '0;
      entry_data_ok  <= '0;
    end else begin
      for (int entry = 0; entry < NumEntries; entry++) begin
        entry_tag[entry] <= next_entries[entry].tag;
        entry_pilot_ok[entry] <= next_entries[entry].pilot_ok;
        entry_data_ok[entry] <= next_entries[entry].data_ok;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      entry_pilot[entry] <= next_entries[entry].pilot;
      entry_data[entry]  <= next_entries[entry].data;
    end
  end

  // The running code slot changes only with a load, which brings its own
  // pair, and K moves by at most one chip or into the wrap pair, so a retag
  // keeps one word.
  logic pair_kept;

  always_comb begin
    logic has_first;
    logic has_second;
    has_first  = (entries[0].tag == run_first) || (entries[1].tag == run_first);
    has_second = (entries[0].tag == run_second) || (entries[1].tag == run_second);
    pair_kept  = !running || load || wrap || has_first || has_second;
  end

  // Fetch, one read at a time, running entries first and the prepared wrap pair last
  logic pick_found;
  logic [CodeAddrW-1:0] pick_addr;
  logic [NumEntries-1:0] fetch_on;

  always_comb begin
    logic [TagW-1:0] tag;
    fetch_on = {2'b00, {2{prep_active && wrap_prep}}, {2{prep_active}}, {2{running}}};
    tag = '0;
    pick_found = 1'b0;
    pick_addr = '0;
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (fetch_on[entry]) begin
        tag = entries[entry].tag;
        if (!entries[entry].data_ok) begin
          pick_found = 1'b1;
          pick_addr  = {tag[TagW-1-:CodeSlotW], 1'b0, tag[WordW-1:0]};
        end
        if (!entries[entry].pilot_ok) begin
          pick_found = 1'b1;
          pick_addr  = {tag[TagW-1-:CodeSlotW], 1'b1, tag[WordW-1:0]};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FetchIdle;
      fetch_addr <= '0;
      stale_prep <= 1'b0;
      prep_renaming <= 1'b0;
    end else begin
      unique case (fetch_state)
        FetchIdle: begin
          stale_prep <= 1'b0;
          if (pick_found && !load && !prep_start && !prep_renaming) begin
            fetch_state <= FetchReq;
            fetch_addr  <= pick_addr;
          end
        end
        FetchReq: begin
          if (rd_grant) begin
            fetch_state <= FetchWait;
          end
        end
        default: begin
          if (rsp_hit) begin
            fetch_state <= FetchIdle;
          end
        end
      endcase

      // A read already under way may return data from before the preparation
      if (prep_start && fetch_state != FetchIdle) begin
        stale_prep <= 1'b1;
      end

      // The prepared entries take their new names in the cycle after
      // prep_start, so no read is picked until then
      prep_renaming <= prep_start;
    end
  end

  assign rd_valid = (fetch_state == FetchReq);
  assign rd_addr  = fetch_addr;

  // Window lookup
  logic [ChipW-1:0] window_chip[3];
  logic [2:0] window_hit;

  assign window_chip[0] = chip_back(chip, ChipW'(1));
  assign window_chip[1] = chip;
  assign window_chip[2] = chip_ahead(chip);

  always_comb begin
    for (int tap = 0; tap < 3; tap++) begin
      logic [TagW-1:0] tag;
      tag = {code_slot, word_of(window_chip[tap])};
      window_hit[tap] = 1'b0;
      pilot_chips[tap] = 1'b0;
      data_chips[tap] = 1'b0;
      for (int entry = 0; entry < 2; entry++) begin
        if (entries[entry].tag == tag) begin
          window_hit[tap]  = entries[entry].pilot_ok && entries[entry].data_ok;
          pilot_chips[tap] = entries[entry].pilot[window_chip[tap][4:0]];
          data_chips[tap]  = entries[entry].data[window_chip[tap][4:0]];
        end
      end
    end
  end

  assign window_ok = running && (&window_hit);

  // Prepared pair complete, with the wrap pair for a load beyond the code
  always_comb begin
    logic has_first;
    logic has_second;
    logic has_wrap_first;
    logic has_wrap_second;
    has_first = 1'b0;
    has_second = 1'b0;
    has_wrap_first = 1'b0;
    has_wrap_second = 1'b0;
    for (int entry = PrepEntry; entry < RunWrapEntry; entry++) begin
      if (entries[entry].pilot_ok && entries[entry].data_ok) begin
        if (entry < PrepWrapEntry) begin
          has_first |= (entries[entry].tag == prep_first);
          has_second |= (entries[entry].tag == prep_second);
        end else begin
          has_wrap_first |= (entries[entry].tag == wrap_first);
          has_wrap_second |= (entries[entry].tag == wrap_second);
        end
      end
    end
    prep_ready = prep_active && has_first && has_second
        && (!wrap_prep || (has_wrap_first && has_wrap_second)) && !prep_start;
  end

  // Wrap pair complete when it is taken over
  logic wrap_pair_ok;

  always_comb begin
    int unsigned low;
    logic [TagW-1:0] last_tag;
    logic [TagW-1:0] zero_tag;
    logic [1:0] has_last;
    logic [1:0] has_zero;
    low = load ? PrepWrapEntry : RunWrapEntry;
    last_tag = load ? wrap_first : {code_slot, LastWord};
    zero_tag = load ? wrap_second : {code_slot, WordW'(0)};
    for (int entry = 0; entry < 2; entry++) begin
      has_last[entry] = entry_pilot_ok[low+entry] && entry_data_ok[low+entry]
          && (entry_tag[low+entry] == last_tag);
      has_zero[entry] = entry_pilot_ok[low+entry] && entry_data_ok[low+entry]
          && (entry_tag[low+entry] == zero_tag);
    end
    wrap_pair_ok = (|has_last) && (|has_zero);
  end

  // Assertions
  a_wrap_pair_ok :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_take |-> wrap_pair_ok)
  else $error("wrap pair taken over before both its words were read");

  logic [2*TagW+3:0] run_wrap_state;

  assign run_wrap_state = {
    entry_tag[RunWrapEntry],
    entry_tag[RunWrapEntry+1],
    entry_pilot_ok[RunWrapEntry+:2],
    entry_data_ok[RunWrapEntry+:2]
  };

  a_run_wrap_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !load |=> $stable(run_wrap_state))
  else $error("running wrap pair changed without a load");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_grant |=> rd_valid && $stable(
      rd_addr
  ))
  else $error("code request changed before its grant");

  a_no_stray_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_valid)
  else $error("code grant without request");

  a_pair_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(running) |-> pair_kept)
  else $error("running pair renamed whole");

  a_chip_in_code :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> chip < CodeLen)
  else $error("E1 chip index %0d beyond the code", chip);

  a_prep_chip_in_code :
  assert property (@(posedge clk) disable iff (!rst_n) prep_active |-> prep_chip < CodeLen)
  else $error("prepared E1 chip %0d beyond the code", prep_chip);

  initial begin
    assert (WordW == 7 && E1CodeLen <= (1 << (WordW + 5)))
    else $fatal(1, "code address layout does not hold an E1 code");
  end

endmodule
