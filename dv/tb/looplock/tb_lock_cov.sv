// Functional coverage of kg_lock: state machine transitions of every window,
// T_I steps per band, and channels returning to idle
module tb_lock_cov
  import kg_pkg::*;
#(
    parameter int unsigned NumChan = 8
) (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input kg_chan_state_e state_now,
    input kg_chan_state_e state_new,
    input logic [TiStepW-1:0] ti_now,
    input logic [TiStepW-1:0] ti_new,
    input kg_band_e band,
    input kg_lock_flags_t flags[NumChan]
);

  covergroup cg_lock with function sample (
      kg_chan_state_e state_now,
      kg_chan_state_e state_new,
      logic [TiStepW-1:0] ti_now,
      logic [TiStepW-1:0] ti_new,
      kg_band_e band
  );
    coverpoint state_new {
      bins pull_in = {ChPullIn};
      bins sec_sync = {ChSecSync};
      bins track = {ChTrack};
      bins coast = {ChCoast};
      bins reacq = {ChReacq};
    }
    state_move: coverpoint {
      state_now, state_new
    } {
      bins pull_in_stay = {{ChPullIn, ChPullIn}};
      bins pull_in_to_sec_sync = {{ChPullIn, ChSecSync}};
      bins pull_in_to_track = {{ChPullIn, ChTrack}};
      bins pull_in_to_reacq = {{ChPullIn, ChReacq}};
      bins sec_sync_stay = {{ChSecSync, ChSecSync}};
      bins sec_sync_to_track = {{ChSecSync, ChTrack}};
      bins sec_sync_to_reacq = {{ChSecSync, ChReacq}};
      bins track_stay = {{ChTrack, ChTrack}};
      bins track_to_coast = {{ChTrack, ChCoast}};
      bins coast_stay = {{ChCoast, ChCoast}};
      bins coast_to_track = {{ChCoast, ChTrack}};
      bins coast_to_reacq = {{ChCoast, ChReacq}};
      bins reacq_stay = {{ChReacq, ChReacq}};
    }
    band_point: coverpoint band {bins e1 = {BandE1}; bins e5a = {BandE5a};}
    ti: coverpoint ti_new;
    band_ti: cross band_point, ti;
    ti_move: coverpoint {ti_new > ti_now, ti_new < ti_now} {bins up = {2'b10}; bins down = {2'b01};}
  endgroup

  covergroup cg_lock_idle with function sample (kg_chan_state_e state_old);
    coverpoint state_old {
      bins pull_in = {ChPullIn};
      bins sec_sync = {ChSecSync};
      bins track = {ChTrack};
      bins coast = {ChCoast};
      bins reacq = {ChReacq};
    }
  endgroup

  cg_lock lock_cov = new();
  cg_lock_idle idle_cov = new();
  kg_chan_state_e state_seen[NumChan];

  always @(posedge clk) begin
    if (rst_n && decide) lock_cov.sample(state_now, state_new, ti_now, ti_new, band);
    for (int c = 0; c < NumChan; c++) begin
      if (rst_n && flags[c].state == ChIdle && state_seen[c] != ChIdle)
        idle_cov.sample(state_seen[c]);
      state_seen[c] = rst_n ? flags[c].state : ChIdle;
    end
  end

endmodule
