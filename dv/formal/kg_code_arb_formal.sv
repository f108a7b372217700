// Proof harness of kg_code_arb: grants go to requesters, one per cycle, and
// a request raised in cycle t is granted by cycle t + 8G
module kg_code_arb_formal #(
    parameter int unsigned NumReq = 10,
    parameter int unsigned GroupSize = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic [NumReq-1:0] req
);

  localparam int unsigned IdW = $clog2(NumReq);
  localparam int unsigned Groups = (NumReq + GroupSize - 1) / GroupSize;
  localparam int unsigned Bound = 8 * Groups;
  localparam int unsigned AgeW = $clog2(Bound + 2);

  logic [NumReq-1:0] grant;
  logic grant_valid;
  logic [IdW-1:0] grant_id;

  kg_code_arb
`ifndef FORMAL
  #(
      .NumReq   (NumReq),
      .GroupSize(GroupSize)
  )
`endif
  dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_id   (grant_id)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (!rst_n);

  // A requester holds its request up to and including its grant
  logic [NumReq-1:0] waiting_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting_q <= '0;
    else waiting_q <= req & ~grant;
  end
  m_request_held : assume property (@(posedge clk) disable iff (!rst_n) (waiting_q & ~req) == '0);

  // Cycles each request has waited
  logic [NumReq-1:0][AgeW-1:0] age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= '0;
    else begin
      for (int i = 0; i < NumReq; i++) begin
        age[i] <= (req[i] && !grant[i]) ? age[i] + AgeW'(1) : '0;
      end
    end
  end

  logic [IdW-1:0] granted_id;
  always_comb begin
    granted_id = '0;
    for (int i = 0; i < NumReq; i++) begin
      if (grant[i]) granted_id = IdW'(i);
    end
  end

  a_no_grant_in_reset : assert property (@(posedge clk) rst_n || first || grant == '0);

  a_grant_to_requester : assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_one_grant : assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0);
  a_grant_valid : assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (grant != '0));
  a_grant_id : assert property (@(posedge clk) disable iff (!rst_n) !grant_valid || grant_id == granted_id);

  for (genvar i = 0; i < NumReq; i++) begin : g_bound
    a_wait_bound : assert property (@(posedge clk) disable iff (!rst_n) age[i] <= AgeW'(Bound));
  end

endmodule
