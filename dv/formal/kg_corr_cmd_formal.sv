// Proof harness of kg_corr_cmd: every command taken from a source reaches the
// bus exactly once and unchanged, grants follow the round robin among the
// sources that waited, and a waiting source is served within a fixed bound
module kg_corr_cmd_formal
  import kg_pkg::*;
#(
    parameter int unsigned NumChan = 4
) (
    input logic              clk,
    input logic              rst_n,
    input kg_nco_cmd_t       src_cmd   [5],
    input logic        [4:0] src_valid,
    input logic              bus_accept
);

  localparam int unsigned NumSrc = 5;
  localparam int unsigned LandCycles = 4;
  // A source that raises its valid just after its own command was taken
  // waits for the four others, each held on the bus for a whole tick
  localparam int unsigned WaitBound = NumSrc * LandCycles - 1;
  localparam int unsigned AgeW = $clog2(WaitBound + 2);

  logic [NumSrc-1:0] src_ready;
  kg_nco_cmd_t bus_cmd;
  logic bus_valid;
  logic drop;

  kg_corr_cmd #(
      .NumChan(NumChan)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .src_cmd   (src_cmd),
      .src_valid (src_valid),
      .src_ready (src_ready),
      .bus_cmd   (bus_cmd),
      .bus_valid (bus_valid),
      .bus_accept(bus_accept),
      .drop      (drop)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  (* keep *) logic q_reset_first;
  assign q_reset_first = !first || !rst_n;
  m_reset_first :
  assume property (@(posedge clk) q_reset_first);

  // Sources hold valid and command up to the ready
  logic [NumSrc-1:0] waited;
  kg_nco_cmd_t src_cmd_q[NumSrc];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited <= '0;
    else waited <= src_valid & ~src_ready;
  end
  always_ff @(posedge clk) begin
    for (int k = 0; k < NumSrc; k++) src_cmd_q[k] <= src_cmd[k];
  end
  (* keep *) logic q_source_held;
  always_comb begin
    q_source_held = 1'b1;
    for (int k = 0; k < NumSrc; k++) begin
      if (waited[k] && !(src_valid[k] && src_cmd[k] == src_cmd_q[k])) q_source_held = 1'b0;
    end
    q_source_held = q_source_held || !rst_n;
  end
  m_source_held :
  assume property (@(posedge clk) q_source_held);

  // Bus: a slot lands a command within one tick of four cycles, and only
  // while it is offered
  logic bus_void;
  logic bus_leave;
  logic [1:0] bus_age;
  assign bus_void  = bus_valid && (32'(bus_cmd.chan) >= NumChan);
  assign bus_leave = bus_valid && (bus_accept || bus_void);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_age <= '0;
    else bus_age <= (bus_valid && !bus_leave) ? bus_age + 2'd1 : '0;
  end
  (* keep *)logic q_accept_offered;
  (* keep *)logic q_land_in_tick;
  assign q_accept_offered = !rst_n || !bus_accept || bus_valid;
  assign q_land_in_tick   = !rst_n || !(bus_valid && bus_age == 2'(LandCycles - 1)) || bus_leave;
  m_accept_offered :
  assume property (@(posedge clk) q_accept_offered);
  m_land_in_tick :
  assume property (@(posedge clk) q_land_in_tick);

  // Model of the grant: first source that waited, from the one after the last
  // served
  logic [2:0] last_served;
  logic grant_any;
  logic [2:0] grant_model;
  always_comb begin
    grant_any   = 1'b0;
    grant_model = '0;
    for (int step = NumSrc; step >= 1; step--) begin
      int unsigned candidate;
      candidate = (32'(last_served) + 32'(step)) % NumSrc;
      if (waited[candidate]) begin
        grant_any   = 1'b1;
        grant_model = 3'(candidate);
      end
    end
  end

  logic [NumSrc-1:0] ready_model;
  always_comb begin
    ready_model = '0;
    if (grant_any && (!bus_valid || bus_leave)) ready_model[grant_model] = 1'b1;
  end

  logic granted;
  kg_nco_cmd_t granted_cmd;
  always_comb begin
    granted_cmd = '0;
    for (int k = 0; k < NumSrc; k++) begin
      if (src_ready[k]) granted_cmd = src_cmd[k];
    end
  end
  assign granted = src_ready != '0;

  // Scoreboard: the command taken last, commands taken and commands gone
  // from the bus, and how long each source has waited
  kg_nco_cmd_t taken_cmd;
  logic taken;
  logic bus_held;
  kg_nco_cmd_t bus_cmd_q;
  logic [1:0] taken_count;
  logic [1:0] left_count;
  logic leave_q;
  logic void_q;
  logic [NumSrc-1:0][AgeW-1:0] age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_served <= 3'(NumSrc - 1);
      taken <= 1'b0;
      bus_held <= 1'b0;
      taken_count <= '0;
      left_count <= '0;
      leave_q <= 1'b0;
      void_q <= 1'b0;
      age <= '0;
    end else begin
      for (int k = 0; k < NumSrc; k++) begin
        if (src_ready[k]) last_served <= 3'(k);
        age[k] <= (src_valid[k] && !src_ready[k]) ? age[k] + AgeW'(1) : '0;
      end
      taken <= granted;
      bus_held <= bus_valid && !bus_leave;
      taken_count <= taken_count + 2'(granted);
      left_count <= left_count + 2'(bus_leave);
      leave_q <= bus_leave;
      void_q <= bus_void;
    end
  end
  always_ff @(posedge clk) begin
    taken_cmd <= granted_cmd;
    bus_cmd_q <= bus_cmd;
  end

  // Grants: to a source that waited, one at a time, in turn, whenever the
  // bus is free
  (* keep *)logic p_ready_model;
  (* keep *)logic p_ready_waited;
  (* keep *)logic p_one_ready;
  (* keep *)logic p_wait_bound;
  assign p_ready_model = src_ready == ready_model;
  assign p_ready_waited = (src_ready & ~waited) == '0;
  assign p_one_ready = (src_ready & (src_ready - 1'b1)) == '0;
  always_comb begin
    p_wait_bound = 1'b1;
    for (int k = 0; k < NumSrc; k++) begin
      if (age[k] > AgeW'(WaitBound)) p_wait_bound = 1'b0;
    end
  end

  // Bus: a taken command is on the bus in the next cycle, held there until it
  // leaves, and the bus carries nothing else
  (* keep *)logic p_bus_load;
  (* keep *)logic p_bus_hold;
  (* keep *)logic p_bus_source;
  (* keep *)logic p_conserve;
  (* keep *)logic p_drop;
  assign p_bus_load = !taken || (bus_valid && bus_cmd == taken_cmd);
  assign p_bus_hold = !bus_held || (bus_valid && bus_cmd == bus_cmd_q && !taken);
  assign p_bus_source = !bus_valid || taken || bus_held;
  assign p_conserve = taken_count - left_count == 2'(bus_valid);
  assign p_drop = drop == void_q;

  a_ready_model :
  assert property (@(posedge clk) disable iff (!rst_n) p_ready_model);
  a_ready_waited :
  assert property (@(posedge clk) disable iff (!rst_n) p_ready_waited);
  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) p_one_ready);
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) p_wait_bound);
  a_bus_load :
  assert property (@(posedge clk) disable iff (!rst_n) p_bus_load);
  a_bus_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_bus_hold);
  a_bus_source :
  assert property (@(posedge clk) disable iff (!rst_n) p_bus_source);
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) p_conserve);
  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n) p_drop);

  // Helper invariants for the induction, on kg_corr_cmd's own registers
  (* keep *)logic h_turn;
  (* keep *)logic h_waiting;
  assign h_turn = last_served < 3'(NumSrc) && 32'(dut.next_src) == (32'(last_served) + 32'd1) % NumSrc;
  assign h_waiting = dut.waiting_q == waited;

  // The wait of a source plus four cycles for every source ahead of it in
  // turn plus what is left of the bus's tick never exceeds the bound
  logic [4:0] bus_left;
  (* keep *) logic h_wait;
  assign bus_left = bus_valid ? 5'(LandCycles - 1) - 5'(bus_age) : '0;
  always_comb begin
    h_wait = bus_valid || bus_age == '0;
    for (int k = 0; k < NumSrc; k++) begin
      int unsigned ahead;
      ahead = (32'(k) + NumSrc - (32'(last_served) + 1) % NumSrc) % NumSrc;
      if (waited[k] ? (32'(age[k]) + LandCycles * ahead + 32'(bus_left) > WaitBound) : (age[k] != '0)) begin
        h_wait = 1'b0;
      end
    end
  end
  a_turn :
  assert property (@(posedge clk) disable iff (!rst_n) h_turn);
  a_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) h_waiting);
  a_wait :
  assert property (@(posedge clk) disable iff (!rst_n) h_wait);

endmodule
