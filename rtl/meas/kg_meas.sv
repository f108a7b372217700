// Measurement unit. It keeps receiver time, stamps PPS edges and runs the
// 10 ms epoch grid. At each epoch the engines return every channel's NCO state
// for the snapshot tick, which is held in the snapshot RAM with the lock flags
// until every window covering it has closed (kg_meas_valid). The oldest held
// epoch then leaves as a header record and one record per active channel.
module kg_meas
  import kg_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped,
    parameter int unsigned EpochTicks = 240_000
) (
    input logic clk,
    input logic rst_n,

    input logic     e1_valid,
    input logic     pps,
    input kg_word_t param   [MeasParamWords],

    // Time base
    output logic [      1:0] tick_phase,
    output logic             tick_run,
    output logic [TimeW-1:0] time_now,

    // Snapshots
    output logic                       snap_req,
    output logic           [TickW-1:0] snap_tick,
    input  kg_probe_rsp_t              snap_nco,
    input  logic                       snap_nco_valid,
    input  kg_lock_flags_t             lock_flags    [Cfg.num_engines * SlotsPerEngine],
    input  kg_verdict_t                verdict,
    input  logic                       verdict_valid,

    // Records
    output kg_meas_rec_t rec,
    output logic         rec_valid,
    input  logic         rec_ready,

    output logic            [TimeW-1:0] pps_stamp,
    output logic            [      1:0] pps_phase,
    output kg_meas_events_t             events
);

  localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam int unsigned Depth = Cfg.snap_epochs;
  localparam int unsigned SlotW = $clog2(Depth);
  localparam int unsigned ChanAddrW = $clog2(NumChan);
  localparam int unsigned RamDepth = Depth * NumChan;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned CountW = $clog2(NumChan + 1);
  localparam int unsigned SnapLead = 8;
  // A restart can fall in the tick of a request, and the restarted grid's
  // first request must wait for that snapshot's read-out. The engines copy
  // sample s in tick s + 22 (20 ticks of front end, then capture and the NCO
  // stages) and read out one channel per cycle from phase 3 of that tick, so
  // with 64 channels the last response is in tick s + 38 and an offset of 55
  // is the least that works. We round it up to 64 to leave some room for
  // latency changes in the engines.
  localparam int unsigned MinOffset = 64;
  localparam int unsigned MaxHold = Depth - 2;

  typedef struct packed {
    logic active;
    kg_band_e band;
    logic [GenW-1:0] gen;
    logic slip_suspect;
    kg_tap_set_e tap_set;
    kg_nco_state_t nco;
    kg_lock_flags_t flags;
  } snap_entry_t;

  localparam int unsigned EntryW = $bits(snap_entry_t);

  typedef struct packed {
    logic [CountW-1:0] count;
    logic pps_seen;
    logic [1:0] pps_phase;
    logic [TimeW-1:0] time_tick;
    logic [15:0] epoch;
    logic [TimeW-1:0] pps;
  } slot_head_t;

  // Each copy of the header select drives one group of header bits
  localparam int unsigned HeadW = $bits(slot_head_t);
  localparam int unsigned SelGroupW = 16;
  localparam int unsigned HeadCopies = (HeadW + SelGroupW - 1) / SelGroupW;

  typedef enum logic [1:0] {
    StIdle,
    StHead,
    StChan,
    StDone
  } stream_state_e;

  // ---------------------------------------------------------------------------
  // Time base and PPS
  // ---------------------------------------------------------------------------

  kg_timebase u_timebase (
      .clk       (clk),
      .rst_n     (rst_n),
      .e1_valid  (e1_valid),
      .tick_phase(tick_phase),
      .tick_run  (tick_run),
      .time_now  (time_now)
  );

  logic tick_start;
  logic [TickW-1:0] tick_now;

  assign tick_start = tick_run && (tick_phase == 2'd0);
  assign tick_now   = time_now[TickW-1:0];

  logic pps_sync;
  logic pps_last;
  logic pps_edge;
  logic pps_seen;

  kg_sync u_pps_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(pps),
      .sync_out(pps_sync)
  );

  assign pps_edge = pps_sync && !pps_last && tick_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_last  <= 1'b0;
      pps_seen  <= 1'b0;
      pps_stamp <= '0;
      pps_phase <= '0;
    end else begin
      pps_last <= pps_sync;
      if (pps_edge) begin
        pps_seen  <= 1'b1;
        pps_stamp <= time_now;
        pps_phase <= tick_phase;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch grid
  // ---------------------------------------------------------------------------

  logic grid_enable;
  logic align_request;
  logic [23:0] offset;
  logic [4:0] hold_param;

  assign grid_enable = param[0][0];
  assign align_request = param[0][1];
  assign offset = param[1][23:0];
  assign hold_param = param[2][4:0];

  logic [TickW-1:0] offset_epoch;
  logic [TickW-1:0] offset_request;
  logic [4:0] hold_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_epoch <= TickW'(EpochTicks);
      offset_request <= TickW'(EpochTicks - SnapLead);
      hold_limit <= 5'(MaxHold);
    end else begin
      offset_epoch <= (offset < 24'(MinOffset)) ? TickW'(offset) + TickW'(EpochTicks) :
          TickW'(offset);
      offset_request <= offset_epoch - TickW'(SnapLead);
      hold_limit <= ((hold_param == '0) || (hold_param > 5'(MaxHold))) ? 5'(MaxHold) : hold_param;
    end
  end

  logic grid_on;
  logic align_last;
  logic align_armed;
  logic [TickW-1:0] next_request;
  logic [TickW-1:0] next_epoch;
  logic [15:0] epoch_count;
  logic issue;
  logic snap_pending;
  logic [TickW-1:0] pending_tick;
  logic [15:0] pending_epoch;
  logic alloc;

  assign issue = grid_on && tick_start && (tick_now == next_request) && !snap_pending;
  assign alloc = snap_pending && tick_start && (tick_now == pending_tick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_on <= 1'b0;
      align_last <= 1'b0;
      align_armed <= 1'b0;
      next_request <= '0;
      next_epoch <= '0;
      epoch_count <= '0;
      snap_pending <= 1'b0;
      pending_tick <= '0;
      pending_epoch <= '0;
      snap_req <= 1'b0;
      snap_tick <= '0;
    end else begin
      align_last <= align_request;
      snap_req   <= issue;

      if (align_request && !align_last) begin
        align_armed <= 1'b1;
      end

      // Request ahead of the epoch
      if (issue) begin
        snap_tick <= next_epoch;
        snap_pending <= 1'b1;
        pending_tick <= next_epoch;
        pending_epoch <= epoch_count;
        epoch_count <= epoch_count + 16'd1;
        next_request <= next_request + TickW'(EpochTicks);
        next_epoch <= next_epoch + TickW'(EpochTicks);
      end else if (alloc) begin
        snap_pending <= 1'b0;
      end

      // Start, stop and PPS alignment
      if (!grid_enable) begin
        grid_on <= 1'b0;
      end else if (!grid_on && tick_start) begin
        grid_on <= 1'b1;
        next_request <= tick_now + offset_request;
        next_epoch <= tick_now + offset_epoch;
      end else if (grid_on && pps_edge && align_armed) begin
        align_armed  <= 1'b0;
        next_request <= tick_now + offset_request;
        next_epoch   <= tick_now + offset_epoch;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held epochs: slot order, free slots and overflow
  // ---------------------------------------------------------------------------

  logic [SlotW-1:0] order[Depth];
  logic [SlotW:0] order_count;
  logic [Depth-1:0] slot_free;
  logic full;
  logic streaming;
  logic overflow;
  logic finish;
  logic [SlotW-1:0] first_free;
  logic [SlotW-1:0] new_slot;
  logic victim_pos;
  logic remove;
  logic [SlotW:0] remove_pos;

  always_comb begin
    first_free = '0;
    for (int k = Depth - 1; k >= 0; k--) begin
      if (slot_free[k]) begin
        first_free = SlotW'(k);
      end
    end
  end

  assign full = (order_count == (SlotW + 1)'(Depth));
  assign overflow = alloc && full;
  assign victim_pos = streaming;
  assign new_slot = overflow ? order[SlotW'(victim_pos)] : first_free;
  assign remove = overflow || finish;
  assign remove_pos = overflow ? (SlotW + 1)'(victim_pos) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count <= '0;
      slot_free   <= '1;
      for (int i = 0; i < Depth; i++) begin
        order[i] <= '0;
      end
    end else begin
      logic [SlotW:0] count;
      count = order_count;
      if (remove) begin
        for (int i = 0; i < Depth - 1; i++) begin
          if ((SlotW + 1)'(i) >= remove_pos) begin
            order[i] <= order[i+1];
          end
        end
        count = count - 1'b1;
      end
      if (alloc) begin
        order[count[SlotW-1:0]] <= new_slot;
        count = count + 1'b1;
      end
      order_count <= count;

      if (finish) begin
        slot_free[order[0]] <= 1'b1;
      end
      if (alloc) begin
        slot_free[new_slot] <= 1'b0;
      end
    end
  end

  // Per-epoch header data
  logic [TimeW-1:0] slot_time[Depth];
  logic [15:0] slot_epoch[Depth];
  logic [CountW-1:0] slot_count[Depth];
  logic [TimeW-1:0] slot_pps[Depth];
  logic [1:0] slot_pps_phase[Depth];
  logic [Depth-1:0] slot_pps_seen;
  logic [4:0] slot_age[Depth];
  logic [7:0] drops_since_header;
  logic header_load;

  // ---------------------------------------------------------------------------
  // Capture of snapshot responses
  // ---------------------------------------------------------------------------

  logic cap_active;
  logic [SlotW-1:0] cap_slot;
  logic [CountW-1:0] cap_seen;
  kg_lock_flags_t flags_copy[NumChan];
  logic [GenW-1:0] gen_seen[NumChan];
  logic [NumChan-1:0] active_seen;
  logic [NumChan-1:0] coast_last;

  logic rsp_take;
  logic rsp_drop;
  logic [ChanAddrW-1:0] rsp_chan;
  logic rsp_restart;
  logic rsp_coast;
  snap_entry_t rsp_entry;

  assign rsp_take = snap_nco_valid && cap_active;
  assign rsp_drop = snap_nco_valid && !cap_active;
  assign rsp_chan = snap_nco.chan[ChanAddrW-1:0];
  assign rsp_restart = !snap_nco.active || !active_seen[rsp_chan] ||
      (snap_nco.gen != gen_seen[rsp_chan]);
  assign rsp_coast = (flags_copy[rsp_chan].state == ChCoast) || flags_copy[rsp_chan].coast_seen;

  always_comb begin
    rsp_entry.active = snap_nco.active;
    rsp_entry.band = snap_nco.band;
    rsp_entry.gen = snap_nco.gen;
    rsp_entry.slip_suspect = snap_nco.active && active_seen[rsp_chan] && !rsp_restart &&
        coast_last[rsp_chan] && !rsp_coast;
    rsp_entry.tap_set = snap_nco.tap_set;
    rsp_entry.nco = snap_nco.nco;
    rsp_entry.flags = flags_copy[rsp_chan];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_active <= 1'b0;
      cap_slot <= '0;
      cap_seen <= '0;
      active_seen <= '0;
      coast_last <= '0;
      for (int c = 0; c < NumChan; c++) begin
        flags_copy[c] <= '0;
        gen_seen[c]   <= '0;
      end
    end else begin
      if (alloc) begin
        cap_active <= 1'b1;
        cap_slot   <= new_slot;
        cap_seen   <= '0;
        for (int c = 0; c < NumChan; c++) begin
          flags_copy[c] <= lock_flags[c];
        end
      end else if (rsp_take) begin
        cap_seen <= cap_seen + 1'b1;
        if (cap_seen == CountW'(NumChan - 1)) begin
          cap_active <= 1'b0;
        end
      end
      if (rsp_take) begin
        gen_seen[rsp_chan] <= snap_nco.gen;
        active_seen[rsp_chan] <= snap_nco.active;
        coast_last[rsp_chan] <= snap_nco.active && rsp_coast;
      end
    end
  end

  // Slot bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pps_seen <= '0;
      drops_since_header <= '0;
      for (int k = 0; k < Depth; k++) begin
        slot_time[k] <= '0;
        slot_epoch[k] <= '0;
        slot_count[k] <= '0;
        slot_pps[k] <= '0;
        slot_pps_phase[k] <= '0;
        slot_age[k] <= '0;
      end
    end else begin
      if (alloc) begin
        for (int k = 0; k < Depth; k++) begin
          if (slot_age[k] != '1) begin
            slot_age[k] <= slot_age[k] + 5'd1;
          end
        end
        slot_time[new_slot] <= time_now;
        slot_epoch[new_slot] <= pending_epoch;
        slot_count[new_slot] <= '0;
        slot_pps[new_slot] <= pps_stamp;
        slot_pps_phase[new_slot] <= pps_phase;
        slot_pps_seen[new_slot] <= pps_seen;
        slot_age[new_slot] <= '0;
      end
      if (rsp_take && snap_nco.active) begin
        slot_count[cap_slot] <= slot_count[cap_slot] + 1'b1;
      end
      if (overflow && (drops_since_header != '1)) begin
        drops_since_header <= drops_since_header + 8'd1;
      end else if (header_load) begin
        drops_since_header <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Validity
  // ---------------------------------------------------------------------------

  logic [Depth-1:0] slot_closed;
  logic [ChanAddrW-1:0] read_chan;
  logic [SlotW-1:0] release_slot;
  logic query_good;
  logic query_done;

  kg_meas_valid #(
      .NumChan(NumChan),
      .Depth  (Depth)
  ) u_valid (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick_now     (tick_now),
      .alloc        (alloc),
      .alloc_slot   (new_slot),
      .rsp_valid    (rsp_take),
      .rsp_chan     (ChanW'(rsp_chan)),
      .rsp_slot     (cap_slot),
      .rsp_active   (snap_nco.active),
      .rsp_restart  (rsp_restart),
      .verdict      (verdict),
      .verdict_valid(verdict_valid),
      .slot_closed  (slot_closed),
      .query_load   (header_load),
      .query_slot   (order[0]),
      .query_chan   (read_chan),
      .query_good   (query_good),
      .query_done   (query_done)
  );

  // ---------------------------------------------------------------------------
  // Snapshot RAM
  // ---------------------------------------------------------------------------

  logic [ChanAddrW:0] issue_chan;
  logic ram_en;
  logic ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic read_issue;

  assign ram_en = rsp_take || read_issue;
  assign ram_we = rsp_take;
  assign ram_addr = rsp_take ? RamAddrW'({cap_slot, rsp_chan}) :
      RamAddrW'({release_slot, issue_chan[ChanAddrW-1:0]});

  logic [EntryW-1:0] snap_word;
  logic snap_word_valid;

  kg_meas_snap #(
      .Depth(RamDepth),
      .Width(EntryW)
  ) u_snap (
      .clk        (clk),
      .rst_n      (rst_n),
      .en         (ram_en),
      .we         (ram_we),
      .addr       (ram_addr),
      .wdata      (EntryW'(rsp_entry)),
      .rdata_valid(snap_word_valid),
      .rdata      (snap_word)
  );

  // The word read for one channel
  snap_entry_t data_q;
  logic [ChanAddrW-1:0] data_chan;
  logic data_pending;
  logic data_good;
  logic data_done;

  assign data_q = snap_entry_t'(snap_word);

  // ---------------------------------------------------------------------------
  // Release and record stream
  // ---------------------------------------------------------------------------

  stream_state_e state;
  logic read_pending;
  logic releasable;
  logic out_free;

  // Header of the released epoch
  logic [HeadCopies*SelGroupW-1:0] slot_head[Depth];
  logic [HeadCopies*SelGroupW-1:0] head_word;
  logic [SlotW-1:0] head_sel[HeadCopies];
  slot_head_t head;
  logic [7:0] drops_q;
  logic [TimeW-1:0] release_time;
  logic [15:0] release_epoch;
  logic [TimeW-1:0] release_pps;

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      slot_head_t fields;
      fields.count = slot_count[k];
      fields.pps_seen = slot_pps_seen[k];
      fields.pps_phase = slot_pps_phase[k];
      fields.time_tick = slot_time[k];
      fields.epoch = slot_epoch[k];
      fields.pps = slot_pps[k];
      slot_head[k] = (HeadCopies * SelGroupW)'(fields);
    end
  end

  // One copy of the released slot per group of header bits, kept apart in
  // synthesis, so that no select drives all of the header multiplexers
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < HeadCopies; g++) begin
        head_sel[g] <= '0;
      end
    end else if (header_load) begin
      for (int g = 0; g < HeadCopies; g++) begin
        head_sel[g] <= order[0];
      end
    end
  end

  always_comb begin
    for (int g = 0; g < HeadCopies; g++) begin
      head_word[SelGroupW*g+:SelGroupW] = slot_head[head_sel[g]][SelGroupW*g+:SelGroupW];
    end
  end

  assign head = slot_head_t'(head_word[HeadW-1:0]);

  logic unused_head_pad;
  assign unused_head_pad = ^head_word;

  assign out_free = !rec_valid || rec_ready;
  assign streaming = (state != StIdle);
  assign releasable = (order_count != '0) && !alloc &&
      !(cap_active && (cap_slot == order[0])) &&
      (slot_closed[order[0]] || (slot_age[order[0]] >= hold_limit));
  assign read_issue = (state == StChan) && !rsp_take && !read_pending && !data_pending &&
      out_free && (issue_chan < (ChanAddrW + 1)'(NumChan));
  assign finish = (state == StDone) && out_free && !alloc;
  assign header_load = (state == StIdle) && releasable;

  function automatic kg_meas_rec_t header_record(input slot_head_t fields, input logic [7:0] drops);
    header_record = '0;
    header_record.kind = 8'd0;
    header_record.chan = 8'(fields.count);
    header_record.gen = drops;
    header_record.flags = {5'd0, fields.pps_seen, fields.pps_phase};
    header_record.time_tick = fields.time_tick;
    header_record.epoch = fields.epoch;
    header_record.pps_stamp = fields.pps;
  endfunction

  function automatic kg_meas_rec_t chan_record(input snap_entry_t entry,
                                               input logic [ChanAddrW-1:0] chan, input logic good,
                                               input logic done);
    logic own;
    logic coast;
    own = entry.active && (entry.flags.state == ChTrack) && entry.flags.phase_lock && entry.flags.synced &&
        !entry.flags.coast_seen && !entry.flags.sat_seen && !entry.slip_suspect;
    coast = (entry.flags.state == ChCoast) || entry.flags.coast_seen;
    chan_record = '0;
    chan_record.kind = 8'd1;
    chan_record.chan = 8'(chan);
    chan_record.gen = entry.gen;
    chan_record.flags = {
      !done,
      entry.slip_suspect,
      entry.band == BandE5a,
      entry.flags.sat_seen,
      coast,
      entry.flags.synced,
      entry.flags.phase_lock,
      own && good && done
    };
    chan_record.time_tick = release_time;
    chan_record.code_phase = {
      entry.nco.code_period,
      1'b0,
      entry.nco.code_sec,
      2'b00,
      entry.nco.code_chip,
      entry.nco.code_frac[PhaseW-1-:24]
    };
    chan_record.carr_phase = {entry.nco.carr_cycles, entry.nco.carr_phase};
    chan_record.carr_rate = entry.nco.carr_rate;
    chan_record.code_rate = entry.nco.code_rate;
    chan_record.cn0 = entry.flags.cn0;
    chan_record.slip_count = entry.flags.slip_count;
    chan_record.state = 8'(entry.flags.state);
    chan_record.ti_step = 8'(entry.flags.ti_step);
    chan_record.epoch = release_epoch;
    chan_record.pps_stamp = release_pps;
    chan_record.tap_set = {7'd0, entry.tap_set};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      release_slot <= '0;
      issue_chan <= '0;
      read_chan <= '0;
      read_pending <= 1'b0;
      data_pending <= 1'b0;
      data_chan <= '0;
      data_good <= 1'b0;
      data_done <= 1'b0;
      drops_q <= '0;
      release_time <= '0;
      release_epoch <= '0;
      release_pps <= '0;
      rec_valid <= 1'b0;
      rec <= '0;
    end else begin
      if (rec_valid && rec_ready) begin
        rec_valid <= 1'b0;
      end

      unique case (state)
        StIdle: begin
          if (header_load) begin
            release_slot <= order[0];
            drops_q <= drops_since_header;
            issue_chan <= '0;
            state <= StHead;
          end
        end
        StHead: begin
          rec <= header_record(head, drops_q);
          rec_valid <= 1'b1;
          release_time <= head.time_tick;
          release_epoch <= head.epoch;
          release_pps <= head.pps;
          state <= StChan;
        end
        StChan: begin
          if (read_issue) begin
            read_chan <= issue_chan[ChanAddrW-1:0];
            read_pending <= 1'b1;
            issue_chan <= issue_chan + 1'b1;
          end

          // Validity is looked up in the cycle the RAM word returns
          if (read_pending) begin
            read_pending <= 1'b0;
            data_pending <= 1'b1;
            data_chan <= read_chan;
            data_good <= query_good;
            data_done <= query_done;
          end

          if (data_pending) begin
            data_pending <= 1'b0;
            if (data_q.active) begin
              rec <= chan_record(data_q, data_chan, data_good, data_done);
              rec_valid <= 1'b1;
            end
            if (data_chan == ChanAddrW'(NumChan - 1)) begin
              state <= StDone;
            end
          end
        end
        StDone: begin
          if (finish) begin
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.epoch <= alloc;
      events.pps <= pps_edge;
      events.snap_overflow <= overflow;
      events.record_drop <= rsp_drop;
    end
  end

  // Configuration is read by the engines and the lock unit, not here
  logic unused_cfg;
  assign unused_cfg = ^{param[3], param[0][31:2], param[1][31:24], param[2][31:5]};

  // Assertions
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec
  ));
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= (SlotW + 1)'(Depth));
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      slot_free
  ) + int'(order_count) == Depth);
  a_rsp_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_take |-> snap_nco.tick == slot_time[cap_slot][TickW-1:0]);
  a_rsp_chan_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_nco_valid |-> int'(snap_nco.chan) < NumChan);
  a_no_alloc_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !cap_active);
  a_request_after_readout :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !cap_active);
  a_head_free :
  assert property (@(posedge clk) disable iff (!rst_n) state == StHead |-> !rec_valid);
  a_one_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_pending && data_pending));
  a_word_returns :
  assert property (@(posedge clk) disable iff (!rst_n) data_pending |-> snap_word_valid);
  a_release_not_capturing :
  assert property (@(posedge clk) disable iff (!rst_n)
    streaming |-> !(alloc && !overflow && (new_slot == release_slot)));

endmodule
