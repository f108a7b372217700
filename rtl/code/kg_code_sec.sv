// Secondary-code sequencer of one slot. The whole pilot secondary code (at
// most four words) is kept in flops, so any secondary index, after an epoch,
// a slew or a load, reads its chip at once. A load preparation fetches the
// code of the pending load into a second bank, one read at a time and
// starting with the word of the prepared index, and the load moves that bank
// into the one the chip is read from. A prepared index at or above the length
// also fetches the words up to its own.
module kg_code_sec
  import kg_pkg::*;
#(
    parameter int unsigned ReaderId  = 0,
    parameter int unsigned ReaderIdW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [CodeSlotW-1:0] prep_slot,
    input logic [     SecW-1:0] prep_len,
    input logic                 refresh,
    input logic [     SecW-1:0] refresh_index,
    input logic                 load,
    input logic [     SecW-1:0] sec_index,

    output logic sec_chip,
    output logic sec_ready,

    output logic                 rd_valid,
    output logic [ SecAddrW-1:0] rd_addr,
    input  logic                 rd_grant,
    input  logic                 rsp_valid,
    input  logic [ReaderIdW-1:0] rsp_id,
    input  logic [         31:0] rsp_data
);

  localparam int unsigned NumWords = 1 << (SecW - 5);
  localparam int unsigned WordW = SecW - 5;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchReq,
    FetchWait
  } fetch_state_e;

  fetch_state_e fetch_state;
  logic [CodeSlotW-1:0] tag_slot;
  logic [SecW-1:0] tag_len;
  logic [31:0] words[NumWords];
  logic [NumWords-1:0] need;
  logic [WordW-1:0] first_word;
  logic [WordW-1:0] fetch_word;
  logic [CodeSlotW-1:0] fetch_slot;
  logic stale;

  logic [SecW-1:0] run_len;
  logic [31:0] run_words[NumWords];

  logic [NumWords-1:0] in_code;
  logic [SecW-1:0] last_chip;
  logic pick_found;
  logic [WordW-1:0] pick_word;
  logic rsp_hit;

  // Words that hold the prepared code, and those up to the prepared index
  // when it lies beyond the code, so that every index down to 0 reads its bit
  always_comb begin
    last_chip = (refresh_index >= prep_len) ? refresh_index : prep_len - SecW'(1);
    for (int word = 0; word < NumWords; word++) begin
      in_code[word] = (prep_len != '0) && ((last_chip >> 5) >= SecW'(word));
    end
  end

  // Next word to fetch, from first_word upward
  always_comb begin
    logic [WordW-1:0] word;
    pick_found = 1'b0;
    pick_word  = '0;
    for (int offset = NumWords - 1; offset >= 0; offset--) begin
      word = first_word + WordW'(offset);
      if (need[word]) begin
        pick_found = 1'b1;
        pick_word  = word;
      end
    end
  end

  assign rsp_hit = (fetch_state == FetchWait) && rsp_valid && (rsp_id == ReaderIdW'(ReaderId));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state <= FetchIdle;
      tag_slot <= '0;
      tag_len <= '0;
      need <= '0;
      first_word <= '0;
      fetch_word <= '0;
      fetch_slot <= '0;
      stale <= 1'b0;
      run_len <= '0;
    end else begin
      unique case (fetch_state)
        FetchIdle: begin
          stale <= 1'b0;
          if (pick_found && !refresh) begin
            fetch_state <= FetchReq;
            fetch_word  <= pick_word;
            fetch_slot  <= tag_slot;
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
            if (!stale && !refresh) begin
              need[fetch_word] <= 1'b0;
            end
          end
        end
      endcase

      // A read already under way may return data of an older preparation
      if (refresh) begin
        need <= in_code;
        first_word <= WordW'(refresh_index >> 5);
        tag_slot <= prep_slot;
        tag_len <= prep_len;
        if (fetch_state != FetchIdle) begin
          stale <= 1'b1;
        end
      end

      if (load) begin
        run_len <= tag_len;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_hit && !stale && !refresh) begin
      words[fetch_word] <= rsp_data;
    end
    if (load) begin
      run_words <= words;
    end
  end

  assign rd_valid  = (fetch_state == FetchReq);
  assign rd_addr   = {fetch_slot, 1'b0, fetch_word};

  // Chip and status
  assign sec_chip  = (run_len != '0) && run_words[sec_index[SecW-1:5]][sec_index[4:0]];
  assign sec_ready = (need == '0) && !refresh;

  // Assertions
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_grant |=> rd_valid && $stable(
      rd_addr
  ))
  else $error("secondary request changed before its grant");

  a_no_stray_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_valid)
  else $error("secondary grant without request");

  a_load_complete :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> sec_ready)
  else $error("secondary bank moved before its words were in");

  initial begin
    assert (SecW == 7 && SecAddrW == CodeSlotW + 1 + WordW)
    else $fatal(1, "secondary address layout does not match SecW");
  end

endmodule
