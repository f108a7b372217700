// Round-robin arbiter in two levels for the code and secondary RAMs.
// Requesters are split into groups of GroupSize, each with its own round
// robin, and a second round robin over the groups that have a request picks
// one member per cycle into the issue register, which grants it in the next
// cycle. Requests stay at the requesters until their grant, so the issue
// register holds the decoded grant only.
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
  localparam int unsigned MemberW = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned PaddedReq = NumGroups * GroupSize;
  localparam int unsigned TopSize = 1 << GroupW;

  // Lowest set bit as a one-hot vector. The prefix OR is built in log steps.
  function automatic logic [31:0] lowest_onehot(input logic [31:0] value);
    logic [31:0] below;
    below = value << 1;
    for (int shift = 1; shift < 32; shift = shift * 2) begin
      below = below | (below << shift);
    end
    lowest_onehot = value & ~below;
  endfunction

  function automatic logic [4:0] encode(input logic [31:0] onehot);
    encode = '0;
    for (int index = 0; index < 32; index++) begin
      encode |= onehot[index] ? 5'(index) : 5'd0;
    end
  endfunction

  logic [PaddedReq-1:0] req_padded;
  logic [PaddedReq-1:0] grant_padded;
  logic [PaddedReq-1:0] next_grant;

  logic [GroupSize-1:0] group_onehot[NumGroups];
  logic [MemberW-1:0] group_ptr[NumGroups];
  logic [NumGroups-1:0] group_found;
  logic [MemberW-1:0] group_pick[NumGroups];

  logic [GroupW-1:0] top_ptr;
  logic top_found;
  logic [GroupW-1:0] top_pick;
  logic [NumGroups-1:0] top_taken;

  logic issue_valid;
  logic [IdW-1:0] issue_id;

  assign grant = grant_padded[NumReq-1:0];
  assign grant_valid = issue_valid;
  assign grant_id = issue_id;
  assign req_padded = PaddedReq'(req);

  // Group round robins
  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    logic [GroupSize-1:0] eligible;
    logic [GroupSize-1:0] above;
    logic [GroupSize-1:0] masked;

    // The member in the issue register still shows its request in its grant
    // cycle, so it is masked there.
    always_comb begin
      for (int member = 0; member < GroupSize; member++) begin
        eligible[member] = req_padded[group*GroupSize+member]
            && !grant_padded[group*GroupSize+member];
        above[member] = (MemberW'(member) > group_ptr[group]);
      end
    end

    always_comb begin
      masked = ((eligible & above) != '0) ? (eligible & above) : eligible;
      group_found[group] = (eligible != '0);
      group_onehot[group] = GroupSize'(lowest_onehot(32'(masked)));
      group_pick[group] = MemberW'(encode(32'(group_onehot[group])));
    end

    // The pointer moves only when the group is served, so no member is
    // passed twice by the same other member.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_ptr[group] <= '0;
      end else if (top_taken[group]) begin
        group_ptr[group] <= group_pick[group];
      end
    end
  end

  // Top round robin over the groups with a request
  logic [TopSize-1:0] top_valid;
  logic [TopSize-1:0] top_above;
  logic [TopSize-1:0] top_masked;
  logic [TopSize-1:0] top_onehot;
  logic [MemberW-1:0] top_member;

  always_comb begin
    top_valid = TopSize'(group_found);
    for (int group = 0; group < TopSize; group++) begin
      top_above[group] = (GroupW'(group) > top_ptr);
    end
    top_masked = ((top_valid & top_above) != '0) ? (top_valid & top_above) : top_valid;
    top_onehot = TopSize'(lowest_onehot(32'(top_masked)));
    top_found  = (top_valid != '0);
    top_pick   = GroupW'(encode(32'(top_onehot)));
    top_taken  = top_onehot[NumGroups-1:0];
  end

  // The issue register keeps the grant decoded
  always_comb begin
    top_member = '0;
    for (int group = 0; group < NumGroups; group++) begin
      top_member |= top_taken[group] ? group_pick[group] : '0;
      for (int member = 0; member < GroupSize; member++) begin
        next_grant[group*GroupSize+member] = top_taken[group] && group_onehot[group][member];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_ptr <= '0;
      issue_valid <= 1'b0;
      issue_id <= '0;
      grant_padded <= '0;
    end else begin
      issue_valid  <= top_found;
      grant_padded <= next_grant;
      if (top_found) begin
        top_ptr  <= top_pick;
        issue_id <= IdW'({top_pick, top_member});
      end
    end
  end

  // Assertions
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("more than one grant");

  a_grant_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & $past(grant)) == '0)
  else $error("one requester granted in two cycles in a row");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("grant without request");

  a_grant_matches_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid == (grant_padded != '0) && (!issue_valid || grant_padded[issue_id]))
  else $error("issue register and grant vector disagree");

  a_issue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> int'(issue_id) < NumReq)
  else $error("issued id out of range");

  initial begin
    assert ((GroupSize & (GroupSize - 1)) == 0)
    else $fatal(1, "GroupSize must be a power of two");
  end

endmodule
