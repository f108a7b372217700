// Command router: the five command sources take turns, round robin, onto one
// bus register that every engine watches. The bus holds a command until its
// slot lands it, so a source waits at most for the commands ahead of it. The
// turn is decided among the sources that were already waiting in the cycle
// before, so no ready depends on a valid of the same cycle.
module kg_corr_cmd
  import kg_pkg::*;
#(
    parameter  int unsigned NumChan = 64,
    localparam int unsigned NumSrc  = 5
) (
    input logic clk,
    input logic rst_n,

    // Sources in order: loop, lock, handover, acquisition, host
    input  kg_nco_cmd_t              src_cmd  [NumSrc],
    input  logic        [NumSrc-1:0] src_valid,
    output logic        [NumSrc-1:0] src_ready,

    output kg_nco_cmd_t bus_cmd,
    output logic        bus_valid,
    input  logic        bus_accept,

    output logic drop
);

  typedef logic [$clog2(NumSrc)-1:0] src_index_t;

  src_index_t next_src;  // first source in turn
  logic [NumSrc-1:0] waiting_q;
  src_index_t grant_src;
  logic grant_any;
  logic bus_free;
  logic bus_void;

  // Channels beyond the configuration have no slot to land in
  assign bus_void = bus_valid && (32'(bus_cmd.chan) >= NumChan);
  assign bus_free = !bus_valid || bus_accept || bus_void;

  always_comb begin
    grant_any = 1'b0;
    grant_src = next_src;
    for (int k = NumSrc - 1; k >= 0; k--) begin
      int unsigned candidate;
      candidate = 32'(next_src) + 32'(k);
      if (candidate >= NumSrc) candidate = candidate - NumSrc;
      if (waiting_q[candidate]) begin
        grant_any = 1'b1;
        grant_src = src_index_t'(candidate);
      end
    end
  end

  always_comb begin
    src_ready = '0;
    if (bus_free && grant_any) begin
      src_ready[grant_src] = 1'b1;
    end
  end

  // A source that was waiting keeps its valid and command until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= src_valid & ~src_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid <= 1'b0;
      next_src <= '0;
      drop <= 1'b0;
    end else begin
      drop <= bus_void;
      if (bus_free) begin
        bus_valid <= grant_any;
        if (grant_any) begin
          next_src <= (grant_src == src_index_t'(NumSrc - 1)) ? '0 : grant_src + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bus_free && grant_any) begin
      bus_cmd <= src_cmd[grant_src];
    end
  end

  // Assertions. Verilator evaluates them with combinational nets as they
  // are after the clock edge, so the handshake checks use registered copies.
  logic [NumSrc-1:0] src_wait_q;
  logic [NumSrc-1:0] src_valid_q;
  logic bus_wait_q;
  kg_nco_cmd_t bus_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_wait_q  <= '0;
      src_valid_q <= '0;
      bus_wait_q  <= 1'b0;
    end else begin
      src_wait_q  <= src_valid & ~src_ready;
      src_valid_q <= src_valid;
      bus_wait_q  <= bus_valid && !bus_free;
    end
  end

  always_ff @(posedge clk) begin
    bus_cmd_q <= bus_cmd;
  end

  for (genvar k = 0; k < NumSrc; k++) begin : g_stable
    kg_nco_cmd_t held_q;
    kg_nco_cmd_t held_q2;
    logic wait_q2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q2 <= 1'b0;
      end else begin
        wait_q2 <= src_wait_q[k];
      end
    end

    always_ff @(posedge clk) begin
      held_q  <= src_cmd[k];
      held_q2 <= held_q;
    end

    a_src_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      wait_q2 |-> src_valid_q[k] && (held_q == held_q2));
  end

  a_bus_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_ready));
  a_bus_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bus_wait_q |-> bus_valid && (bus_cmd == bus_cmd_q));

endmodule
