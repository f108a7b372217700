// Testbench stand-in for kg_code_arb with a random grant latency per request,
// compiled in its place by code_mem_random and code_slot_random
//
// A request raised in cycle t gets a grant cycle drawn from the cycles of t+1
// to t+Bound that no other request holds. At most NumReq-1 other requests
// hold one, so a free cycle always exists while NumReq is at most Bound.
module kg_code_arb #(
    parameter int unsigned NumReq = 66,
    parameter int unsigned GroupSize = 8,
    localparam int unsigned IdW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [NumReq-1:0] req,
    output logic [NumReq-1:0] grant,
    output logic              grant_valid,
    output logic [   IdW-1:0] grant_id
);

  localparam int unsigned NumGroups = (NumReq + GroupSize - 1) / GroupSize;
  localparam int unsigned Bound = GroupSize * NumGroups;

  longint now;
  longint reserved[NumReq];
  longint latency_count[Bound+1];

  // Grant cycles held, indexed by cycle modulo Bound + 1. Every held cycle
  // lies from now to now + Bound, so no two of them share an entry.
  localparam int unsigned RingSize = Bound + 1;
  bit taken[RingSize];

  function automatic int unsigned ring_index(input longint cycle);
    return int'(cycle % longint'(RingSize));
  endfunction

  initial begin
    for (int latency = 0; latency <= int'(Bound); latency++) latency_count[latency] = 0;
    for (int entry = 0; entry < int'(RingSize); entry++) taken[entry] = 1'b0;
  end

  // Latencies from 1 to Bound that were never drawn, for the testbench's check
  function automatic int latencies_missing();
    latencies_missing = 0;
    for (int latency = 1; latency <= int'(Bound); latency++) begin
      if (latency_count[latency] == 0) latencies_missing++;
    end
  endfunction

  // Grant cycle for a request raised now
  function automatic longint pick_cycle();
    longint free_cycles[Bound];
    int free_count;
    free_count = 0;
    for (longint offset = 1; offset <= longint'(Bound); offset++) begin
      if (!taken[ring_index(now+offset)]) begin
        free_cycles[free_count] = now + offset;
        free_count++;
      end
    end
    if (free_count == 0) begin
      $error("random arbiter has no free grant cycle within %0d", Bound);
      return now + longint'(Bound);
    end
    return free_cycles[$urandom_range(free_count-1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      grant <= '0;
      grant_valid <= 1'b0;
      grant_id <= '0;
      for (int id = 0; id < NumReq; id++) reserved[id] <= -1;
      for (int entry = 0; entry < int'(RingSize); entry++) taken[entry] = 1'b0;
    end else begin
      logic [NumReq-1:0] next_grant;
      next_grant = '0;
      taken[ring_index(now)] = 1'b0;
      for (int id = 0; id < NumReq; id++) begin
        longint slot;
        slot = reserved[id];
        if (req[id] && !grant[id] && slot < 0) begin
          slot = pick_cycle();
          taken[ring_index(slot)] = 1'b1;
          latency_count[slot-now]++;
        end
        if (slot == now + 1) begin
          next_grant[id] = 1'b1;
          slot = -1;
        end
        reserved[id] <= slot;
      end
      now <= now + 1;
      grant <= next_grant;
      grant_valid <= (next_grant != '0);
      grant_id <= '0;
      for (int id = 0; id < NumReq; id++) begin
        if (next_grant[id]) grant_id <= IdW'(id);
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("more than one grant");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("grant to a requester that withdrew its request");

endmodule
