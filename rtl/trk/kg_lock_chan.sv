// Per-channel flags of kg_lock and its control of kg_coh. Each channel's
// flops change at the decision of its windows and return to the idle state
// when the channel stops or a new run begins, which is seen as a change of its
// generation, so nothing of a previous run reaches kg_coh or kg_meas.
module kg_lock_chan
  import kg_pkg::*;
#(
    parameter int unsigned NumChan = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [NumChan-1:0] chan_active,
    input logic [   GenW-1:0] chan_gen   [NumChan],

    // High in the cycle after a window of the chan_sel channel is accepted
    input logic accepted,

    input logic                         write_back,
    input logic           [NumChan-1:0] chan_sel,
    input logic                         fresh,
    input kg_chan_state_e               state_new,
    input logic                         synced_new,
    input logic                         phase_lock_new,
    input logic                         coast_flag,
    input logic                         sat_flag,
    input logic           [       15:0] cn0_new,
    input logic           [TiStepW-1:0] ti_new,
    input logic                         slip,
    input logic                         slew_sync,
    input logic                         leave_reacq,

    input logic               request_sent,
    input logic [NumChan-1:0] request_sel,

    // Tap set and running T_I step, in the cycle after the decision
    input logic        [NumChan-1:0] taps_commit,
    input logic                      set_update,
    input kg_tap_set_e               set_new,
    input logic                      commit_taken,
    input logic        [TiStepW-1:0] ti_run_new,

    output kg_chan_state_e               state         [NumChan],
    output logic           [NumChan-1:0] synced,
    output logic           [TiStepW-1:0] ti_step       [NumChan],
    output logic           [NumChan-1:0] issued,
    output kg_coh_ctrl_t                 coh_ctrl      [NumChan],
    output kg_lock_flags_t               flags         [NumChan],
    output logic           [NumChan-1:0] multipath,
    output logic           [NumChan-1:0] commit_pending
);

  kg_chan_state_e state_q[NumChan];
  logic [NumChan-1:0] synced_q;
  logic [NumChan-1:0] phase_lock_q;
  logic [NumChan-1:0] coast_seen_q;
  logic [NumChan-1:0] sat_seen_q;
  logic [NumChan-1:0] restart_q;
  logic [NumChan-1:0] issued_q;
  logic [15:0] slip_count_q[NumChan];
  logic [15:0] cn0_q[NumChan];
  logic [TiStepW-1:0] ti_q[NumChan];
  logic [GenW-1:0] gen_seen_q[NumChan];
  logic [NumChan-1:0] new_run;
  logic [TiStepW-1:0] ti_run_q[NumChan];

  always_comb begin
    for (int index = 0; index < NumChan; index++) begin
      new_run[index] = chan_gen[index] != gen_seen_q[index];
      state[index] = state_q[index];
      ti_step[index] = ti_q[index];
      flags[index].state = state_q[index];
      flags[index].synced = synced_q[index];
      flags[index].phase_lock = phase_lock_q[index];
      flags[index].coast_seen = coast_seen_q[index];
      flags[index].sat_seen = sat_seen_q[index];
      flags[index].slip_count = slip_count_q[index];
      flags[index].cn0 = cn0_q[index];
      flags[index].ti_step = ti_run_q[index];
      coh_ctrl[index].ti_step = ti_run_q[index];
      coh_ctrl[index].synced = synced_q[index];
      coh_ctrl[index].restart = restart_q[index];
    end
  end

  // Slip count of the decided channel, so that one incrementer serves all
  logic [15:0] slip_count_sel;

  always_comb begin
    slip_count_sel = '0;
    for (int index = 0; index < NumChan; index++) begin
      if (chan_sel[index]) slip_count_sel = slip_count_sel | slip_count_q[index];
    end
  end

  assign synced = synced_q;
  assign issued = issued_q;

  // Tap set state, pending host commits and the T_I step of the running
  // window. A decision that sends a tap-set command leaves the running step
  // alone until the channel's next decision, so that a T_I step starts at the
  // set's boundary. A stop or a new run clears all three, and that wins over
  // an update in the same cycle.
  logic [NumChan-1:0] multipath_q;
  logic [NumChan-1:0] commit_q;

  assign multipath = multipath_q;
  assign commit_pending = commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multipath_q <= '0;
      commit_q <= '0;
      for (int index = 0; index < NumChan; index++) ti_run_q[index] <= '0;
    end else begin
      for (int index = 0; index < NumChan; index++) begin
        if (set_update && chan_sel[index]) begin
          multipath_q[index] <= set_new == TapSetMultipath;
          ti_run_q[index] <= ti_run_new;
          if (commit_taken) commit_q[index] <= 1'b0;
        end
        if (taps_commit[index]) commit_q[index] <= 1'b1;
        if (!chan_active[index] || new_run[index]) begin
          multipath_q[index] <= 1'b0;
          commit_q[index] <= 1'b0;
          ti_run_q[index] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NumChan; index++) begin
        state_q[index] <= ChIdle;
        slip_count_q[index] <= '0;
        cn0_q[index] <= '0;
        ti_q[index] <= '0;
        gen_seen_q[index] <= '0;
      end
      synced_q <= '0;
      phase_lock_q <= '0;
      coast_seen_q <= '0;
      sat_seen_q <= '0;
      restart_q <= '0;
      issued_q <= '0;
    end else begin
      // Stop or new run
      for (int index = 0; index < NumChan; index++) begin
        gen_seen_q[index] <= chan_gen[index];
        if (!chan_active[index] || new_run[index]) begin
          state_q[index] <= ChIdle;
          synced_q[index] <= 1'b0;
          phase_lock_q[index] <= 1'b0;
          coast_seen_q[index] <= 1'b0;
          sat_seen_q[index] <= 1'b0;
          restart_q[index] <= 1'b0;
          issued_q[index] <= 1'b0;
          ti_q[index] <= '0;
        end
        if (new_run[index]) begin
          slip_count_q[index] <= '0;
          cn0_q[index] <= '0;
        end
      end

      // Window decision, only for the channel's current run. The channel
      // comes one-hot, so that no flop selects all 64 channels.
      for (int index = 0; index < NumChan; index++) begin
        // The restart is cleared in the cycle after acceptance, from the
        // one-hot channel, to keep the window's channel field off these
        // flops. kg_coh reads it only at dumps, which are 1 ms apart or more.
        if (accepted && chan_sel[index]) restart_q[index] <= 1'b0;
        if (write_back && chan_sel[index]) begin
          state_q[index] <= state_new;
          synced_q[index] <= synced_new;
          phase_lock_q[index] <= phase_lock_new;
          coast_seen_q[index] <= coast_flag;
          sat_seen_q[index] <= sat_flag;
          cn0_q[index] <= cn0_new;
          ti_q[index] <= ti_new;
          if (fresh) slip_count_q[index] <= slip ? 16'd1 : 16'd0;
          else if (slip) slip_count_q[index] <= slip_count_sel + 16'd1;
          if (slew_sync) restart_q[index] <= 1'b1;
          if (leave_reacq) issued_q[index] <= 1'b0;
        end
        if (request_sent && request_sel[index]) issued_q[index] <= 1'b1;
      end
    end
  end

  // Assertions
  for (genvar index = 0; index < NumChan; index++) begin : g_check
    // The multipath set is a tracking state. The set follows a decision one
    // cycle later.
    assert property (@(posedge clk) disable iff (!rst_n)
                     multipath_q[index] && state_q[index] != ChTrack |-> $past(
        write_back && chan_sel[index]
    ));
    // A start, load or stop puts the channel back in the standard set
    assert property (@(posedge clk) disable iff (!rst_n)
                     new_run[index] || !chan_active[index]
                     |=> !multipath_q[index] && !commit_q[index] && ti_run_q[index] == '0);
    // The running step trails the decided one by at most one step
    assert property (@(posedge clk) disable iff (!rst_n)
                     ti_run_q[index] == ti_q[index] || ti_run_q[index] + 3'd1 == ti_q[index]
                     || ti_run_q[index] == ti_q[index] + 3'd1 || state_q[index] != ChTrack);
    assert property (@(posedge clk) disable iff (!rst_n)
                     !chan_active[index] |=> state_q[index] == ChIdle || chan_active[index]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     new_run[index] && !(write_back && chan_sel[index])
                     |=> !synced_q[index] && !restart_q[index] && state_q[index] == ChIdle);
  end

endmodule
