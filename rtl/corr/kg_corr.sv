// Correlator array: the command router, the engines of four slots each, the
// dump collector, the probe port and the snapshot read-out. Commands reach
// every engine over one bus, and the engines' holding registers and snapshot
// copies are read out here one channel per cycle.
module kg_corr
  import kg_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped,
    localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine,
    localparam int unsigned NumCodeReaders = NumChan + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] tick_phase,
    input kg_tick_sample_t sample,
    input logic sample_valid,
    input kg_corr_cfg_t corr_cfg[NumChan],
    input logic [LfsrW-1:0] lfsr_taps_a[1 << LfsrSetW],
    input logic [LfsrW-1:0] lfsr_taps_b[1 << LfsrSetW],

    // Code and secondary RAM readers, one per channel
    output logic [NumChan-1:0] code_rd_valid,
    output logic [CodeAddrW-1:0] code_rd_addr[NumChan],
    input logic [NumChan-1:0] code_rd_grant,
    input logic code_rsp_valid,
    input logic [$clog2(NumCodeReaders)-1:0] code_rsp_id,
    input logic [31:0] code_rsp_data,
    output logic [NumChan-1:0] sec_rd_valid,
    output logic [SecAddrW-1:0] sec_rd_addr[NumChan],
    input logic [NumChan-1:0] sec_rd_grant,
    input logic sec_rsp_valid,
    input logic [$clog2(NumChan)-1:0] sec_rsp_id,
    input logic [31:0] sec_rsp_data,

    // Command sources
    input  kg_nco_cmd_t loop_cmd,
    input  logic        loop_cmd_valid,
    output logic        loop_cmd_ready,
    input  kg_nco_cmd_t lock_cmd,
    input  logic        lock_cmd_valid,
    output logic        lock_cmd_ready,
    input  kg_nco_cmd_t handover_cmd,
    input  logic        handover_cmd_valid,
    output logic        handover_cmd_ready,
    input  kg_nco_cmd_t acq_cmd,
    input  logic        acq_cmd_valid,
    output logic        acq_cmd_ready,
    input  kg_nco_cmd_t host_cmd,
    input  logic        host_cmd_valid,
    output logic        host_cmd_ready,

    // Dumps and prompts
    output kg_dump_t   dump,
    output logic       dump_valid,
    input  logic       dump_ready,
    output kg_prompt_t prompt,
    output logic       prompt_valid,

    // Probe
    input  kg_probe_req_t probe_req,
    input  logic          probe_req_valid,
    output logic          probe_req_ready,
    output kg_probe_rsp_t probe_rsp,
    output logic          probe_rsp_valid,

    // Snapshot
    input  logic                      snap_req,
    input  logic          [TickW-1:0] snap_tick,
    output kg_probe_rsp_t             snap_nco,
    output logic                      snap_nco_valid,

    output logic [NumChan-1:0] chan_active,
    output logic [GenW-1:0] chan_gen[NumChan],
    output kg_corr_events_t events
);

  localparam int unsigned NumEngines = Cfg.num_engines;
  localparam int unsigned NumSrc = 5;
  localparam int unsigned ChanIndexW = $clog2(NumChan);
  localparam int unsigned EventW = 12;

  // No port takes a transfer in reset or in the first cycle after it
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample capture
  // ---------------------------------------------------------------------------

  // A new tick stamp with sample_valid is captured once, and slot s takes it
  // in its next phase-s cycle. So the engines see every sample exactly once
  // whether the front end raises sample_valid for one cycle or for all four.
  kg_tick_sample_t held_sample;
  logic held_valid;
  logic [SlotsPerEngine-1:0] slot_done;
  logic sample_new;
  logic slot_sample_valid;
  logic round_complete;
  logic sample_steady;
  logic sample_lost;

  assign sample_new = sample_valid && (!held_valid || (sample.tick != held_sample.tick));
  assign slot_sample_valid = held_valid && !slot_done[tick_phase];
  assign round_complete = (slot_done | (SlotsPerEngine'(1) << tick_phase)) == '1;

  // The first sample after reset can appear part way through its tick and
  // reach only some slots, so losses count only once a full round was seen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      slot_done <= '1;
      sample_steady <= 1'b0;
      sample_lost <= 1'b0;
    end else begin
      sample_lost <= sample_new && held_valid && sample_steady && !round_complete;
      if (sample_new && held_valid && round_complete) begin
        sample_steady <= 1'b1;
      end
      if (sample_new) begin
        held_valid <= 1'b1;
        slot_done  <= '0;
      end else if (held_valid) begin
        slot_done[tick_phase] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_new) begin
      held_sample <= sample;
    end
  end

  // ---------------------------------------------------------------------------
  // Command router
  // ---------------------------------------------------------------------------

  kg_nco_cmd_t src_cmd[NumSrc];
  logic [NumSrc-1:0] src_valid;
  logic [NumSrc-1:0] src_ready;
  kg_nco_cmd_t bus_cmd;
  logic bus_valid;
  logic bus_accept;
  logic bus_drop;
  logic [NumEngines-1:0] engine_accept;

  always_comb begin
    src_cmd[0] = loop_cmd;
    src_cmd[1] = lock_cmd;
    src_cmd[2] = handover_cmd;
    src_cmd[3] = acq_cmd;
    src_cmd[4] = host_cmd;
    src_valid = {host_cmd_valid, acq_cmd_valid, handover_cmd_valid, lock_cmd_valid, loop_cmd_valid}
              & {NumSrc{open_q}};
    loop_cmd_ready = src_ready[0];
    lock_cmd_ready = src_ready[1];
    handover_cmd_ready = src_ready[2];
    acq_cmd_ready = src_ready[3];
    host_cmd_ready = src_ready[4];
  end

  assign bus_accept = |engine_accept;

  kg_corr_cmd #(
      .NumChan(NumChan)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .src_cmd   (src_cmd),
      .src_valid (src_valid),
      .src_ready (src_ready),
      .bus_cmd   (bus_cmd),
      .bus_valid (bus_valid),
      .bus_accept(bus_accept),
      .drop      (bus_drop)
  );

  // ---------------------------------------------------------------------------
  // Probe and snapshot control
  // ---------------------------------------------------------------------------

  logic probe_busy;
  kg_probe_req_t probe_q;
  logic probe_void;
  logic [NumEngines-1:0] probe_hit;
  kg_probe_rsp_t probe_data[NumEngines];

  logic snap_take;
  logic [NumEngines-1:0] snap_pending;
  kg_probe_rsp_t snap_copy[NumChan];

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------

  kg_dump_t hold[NumChan];
  logic [NumChan-1:0] hold_full;
  logic [NumChan-1:0] hold_write;
  logic [NumChan-1:0] hold_drain;
  logic [NumEngines-1:0] overrun;
  logic [NumEngines-1:0] sat_dump;
  logic [3:0] late_count[NumEngines];
  logic [3:0] stale_count[NumEngines];

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    localparam int unsigned Base = e * SlotsPerEngine;

    kg_corr_cfg_t engine_cfg[SlotsPerEngine];
    logic [CodeAddrW-1:0] engine_code_addr[SlotsPerEngine];
    logic [SecAddrW-1:0] engine_sec_addr[SlotsPerEngine];
    kg_dump_t engine_hold[SlotsPerEngine];
    kg_probe_rsp_t engine_snap[SlotsPerEngine];
    logic [GenW-1:0] engine_gen[SlotsPerEngine];

    for (genvar s = 0; s < SlotsPerEngine; s++) begin : g_map
      assign engine_cfg[s] = corr_cfg[Base+s];
      assign code_rd_addr[Base+s] = engine_code_addr[s];
      assign sec_rd_addr[Base+s] = engine_sec_addr[s];
      assign hold[Base+s] = engine_hold[s];
      assign snap_copy[Base+s] = engine_snap[s];
      assign chan_gen[Base+s] = engine_gen[s];
    end

    kg_corr_engine #(
        .Engine (e),
        .NumChan(NumChan)
    ) u_engine (
        .clk           (clk),
        .rst_n         (rst_n),
        .tick_phase    (tick_phase),
        .sample        (held_sample),
        .sample_valid  (slot_sample_valid),
        .cfg           (engine_cfg),
        .lfsr_taps_a   (lfsr_taps_a),
        .lfsr_taps_b   (lfsr_taps_b),
        .code_rd_valid (code_rd_valid[Base+:SlotsPerEngine]),
        .code_rd_addr  (engine_code_addr),
        .code_rd_grant (code_rd_grant[Base+:SlotsPerEngine]),
        .code_rsp_valid(code_rsp_valid),
        .code_rsp_id   (code_rsp_id),
        .code_rsp_data (code_rsp_data),
        .sec_rd_valid  (sec_rd_valid[Base+:SlotsPerEngine]),
        .sec_rd_addr   (engine_sec_addr),
        .sec_rd_grant  (sec_rd_grant[Base+:SlotsPerEngine]),
        .sec_rsp_valid (sec_rsp_valid),
        .sec_rsp_id    (sec_rsp_id),
        .sec_rsp_data  (sec_rsp_data),
        .cmd           (bus_cmd),
        .cmd_valid     (bus_valid),
        .cmd_accept    (engine_accept[e]),
        .hold          (engine_hold),
        .hold_full     (hold_full[Base+:SlotsPerEngine]),
        .hold_write    (hold_write[Base+:SlotsPerEngine]),
        .hold_drain    (hold_drain[Base+:SlotsPerEngine]),
        .probe_busy    (probe_busy),
        .probe_chan    (probe_q.chan),
        .probe_tick    (probe_q.tick),
        .probe_hit     (probe_hit[e]),
        .probe_data    (probe_data[e]),
        .snap_req      (snap_take),
        .snap_tick     (snap_tick),
        .snap_pending  (snap_pending[e]),
        .snap          (engine_snap),
        .chan_active   (chan_active[Base+:SlotsPerEngine]),
        .chan_gen      (engine_gen),
        .late_count    (late_count[e]),
        .stale_count   (stale_count[e]),
        .overrun       (overrun[e]),
        .sat_dump      (sat_dump[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Dump collector
  // ---------------------------------------------------------------------------

  kg_corr_collector #(
      .NumChan   (NumChan),
      .NumEngines(NumEngines)
  ) u_collector (
      .clk         (clk),
      .rst_n       (rst_n),
      .hold        (hold),
      .hold_full   (hold_full),
      .hold_write  (hold_write),
      .hold_overrun(overrun),
      .hold_drain  (hold_drain),
      .dump        (dump),
      .dump_valid  (dump_valid),
      .dump_ready  (dump_ready),
      .prompt      (prompt),
      .prompt_valid(prompt_valid)
  );

  // ---------------------------------------------------------------------------
  // Probe port: one probe at a time
  // ---------------------------------------------------------------------------

  kg_probe_rsp_t probe_found;

  assign probe_req_ready = open_q && !probe_busy;
  assign probe_void = probe_busy && (32'(probe_q.chan) >= NumChan);

  always_comb begin
    probe_found = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (probe_hit[e]) begin
        probe_found = probe_data[e];
      end
    end
    if (probe_void) begin
      probe_found.chan = probe_q.chan;
      probe_found.tick = probe_q.tick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_busy <= 1'b0;
      probe_rsp_valid <= 1'b0;
    end else begin
      probe_rsp_valid <= 1'b0;
      if (probe_req_valid && probe_req_ready) begin
        probe_busy <= 1'b1;
      end else if ((|probe_hit) || probe_void) begin
        probe_busy <= 1'b0;
        probe_rsp_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (probe_req_valid && probe_req_ready) begin
      probe_q <= probe_req;
    end
    if ((|probe_hit) || probe_void) begin
      probe_rsp <= probe_found;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot read-out in channel order, once every slot has its copy
  // ---------------------------------------------------------------------------

  localparam int unsigned SnapW = $bits(kg_probe_rsp_t);
  localparam int unsigned SnapSliceW = 64;
  localparam int unsigned NumSnapSlices = (SnapW + SnapSliceW - 1) / SnapSliceW;

  logic snap_wait;
  logic snap_out;
  logic snap_start;
  logic [SnapW-1:0] snap_bits;

  assign snap_take  = snap_req && open_q;
  assign snap_start = !snap_take && snap_wait && (snap_pending == '0);
  logic [ChanIndexW-1:0] snap_chan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_wait <= 1'b0;
      snap_out <= 1'b0;
      snap_chan <= '0;
      snap_nco_valid <= 1'b0;
    end else begin
      snap_nco_valid <= snap_out;
      if (snap_take) begin
        snap_wait <= 1'b1;
        snap_out  <= 1'b0;
      end else if (snap_start) begin
        snap_wait <= 1'b0;
        snap_out  <= 1'b1;
        snap_chan <= '0;
      end else if (snap_out) begin
        if (32'(snap_chan) == NumChan - 1) begin
          snap_out <= 1'b0;
        end else begin
          snap_chan <= snap_chan + 1'b1;
        end
      end
    end
  end

  // The read-out select is a one-hot bit that walks from channel 0 to the
  // last channel, copied per 64-bit slice of the copy and kept apart through
  // synthesis, so that no select flop drives more than SnapSliceW loads. It
  // runs without a stop because a new snapshot never starts during a
  // read-out, and outside a read-out the copy selected is zero.
  for (genvar slice = 0; slice < NumSnapSlices; slice++) begin : g_snap_slice
    localparam int unsigned Low = slice * SnapSliceW;
    localparam int unsigned Width = (SnapW - Low < SnapSliceW) ? (SnapW - Low) : SnapSliceW;

    logic [NumChan-1:0] select_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        select_q <= '0;
      end else begin
        select_q <= {select_q[NumChan-2:0], snap_start};
      end
    end

    always_comb begin
      snap_bits[Low+:Width] = '0;
      for (int c = 0; c < NumChan; c++) begin
        snap_bits[Low+:Width] = snap_bits[Low+:Width] | (snap_copy[c][Low+:Width] & {Width{select_q[c]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    snap_nco <= kg_probe_rsp_t'(snap_bits);
  end

  // ---------------------------------------------------------------------------
  // Events, one pulse per occurrence
  // ---------------------------------------------------------------------------

  // Several engines can raise one event in the same cycle, so each event has
  // a backlog counter that pays out one pulse per cycle.
  logic [EventW-1:0] late_backlog;
  logic [EventW-1:0] stale_backlog;
  logic [EventW-1:0] overrun_backlog;
  logic [EventW-1:0] sat_backlog;
  logic [EventW-1:0] late_new;
  logic [EventW-1:0] stale_new;
  logic [EventW-1:0] overrun_new;
  logic [EventW-1:0] sat_new;

  always_comb begin
    late_new = '0;
    stale_new = EventW'(bus_drop);
    overrun_new = '0;
    sat_new = '0;
    for (int e = 0; e < NumEngines; e++) begin
      late_new += EventW'(late_count[e]);
      stale_new += EventW'(stale_count[e]);
      overrun_new += EventW'(overrun[e]);
      sat_new += EventW'(sat_dump[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_backlog <= '0;
      stale_backlog <= '0;
      overrun_backlog <= '0;
      sat_backlog <= '0;
      events <= '0;
    end else begin
      events.late_cmd <= (late_backlog != '0);
      events.stale_drop <= (stale_backlog != '0);
      events.overrun <= (overrun_backlog != '0);
      events.sat <= (sat_backlog != '0);
      late_backlog <= late_backlog + late_new - EventW'(late_backlog != '0);
      stale_backlog <= stale_backlog + stale_new - EventW'(stale_backlog != '0);
      overrun_backlog <= overrun_backlog + overrun_new - EventW'(overrun_backlog != '0);
      sat_backlog <= sat_backlog + sat_new - EventW'(sat_backlog != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_sample_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !sample_lost);
  a_probe_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(probe_hit));
  a_probe_hit_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (|probe_hit) |-> probe_busy);
  a_snap_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) snap_take |-> !snap_wait && !snap_out);
  a_snap_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    g_snap_slice[0].select_q == (snap_out ? (NumChan'(1) << snap_chan) : '0));
  a_bus_lands_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(engine_accept));
  a_backlog_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_backlog < EventW'(1 << (EventW - 1)) && stale_backlog < EventW'(1 << (EventW - 1)));

endmodule
