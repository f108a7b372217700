// One correlator engine of four channel slots. Each slot has its own NCO
// state, code slot, accumulators and holding register, and the slots share
// one NCO datapath and one pipeline: slot s enters it in tick phase s, mixes
// its sample in cycle 3, reads its code window in cycle 7 and accumulates in
// cycle 8.
module kg_corr_engine
  import kg_pkg::*;
#(
    parameter int unsigned Engine = 0,
    parameter int unsigned NumChan = 64,
    localparam int unsigned ReaderIdW = $clog2(NumChan + 1),
    localparam int unsigned SecReaderIdW = $clog2(NumChan)
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] tick_phase,
    input kg_tick_sample_t sample,
    input logic sample_valid,
    input kg_corr_cfg_t cfg[SlotsPerEngine],
    input logic [LfsrW-1:0] lfsr_taps_a[1 << LfsrSetW],
    input logic [LfsrW-1:0] lfsr_taps_b[1 << LfsrSetW],

    // Code and secondary RAM readers of the four slots
    output logic [SlotsPerEngine-1:0] code_rd_valid,
    output logic [CodeAddrW-1:0] code_rd_addr[SlotsPerEngine],
    input logic [SlotsPerEngine-1:0] code_rd_grant,
    input logic code_rsp_valid,
    input logic [ReaderIdW-1:0] code_rsp_id,
    input logic [31:0] code_rsp_data,
    output logic [SlotsPerEngine-1:0] sec_rd_valid,
    output logic [SecAddrW-1:0] sec_rd_addr[SlotsPerEngine],
    input logic [SlotsPerEngine-1:0] sec_rd_grant,
    input logic sec_rsp_valid,
    input logic [SecReaderIdW-1:0] sec_rsp_id,
    input logic [31:0] sec_rsp_data,

    // Command bus
    input  kg_nco_cmd_t cmd,
    input  logic        cmd_valid,
    output logic        cmd_accept,

    // Holding registers
    output kg_dump_t hold[SlotsPerEngine],
    output logic [SlotsPerEngine-1:0] hold_full,
    output logic [SlotsPerEngine-1:0] hold_write,
    input logic [SlotsPerEngine-1:0] hold_drain,

    // Probe and snapshot
    input logic probe_busy,
    input logic [ChanW-1:0] probe_chan,
    input logic [TickW-1:0] probe_tick,
    output logic probe_hit,
    output kg_probe_rsp_t probe_data,
    input logic snap_req,
    input logic [TickW-1:0] snap_tick,
    output logic snap_pending,
    output kg_probe_rsp_t snap[SlotsPerEngine],

    output logic [SlotsPerEngine-1:0] chan_active,
    output logic [GenW-1:0] chan_gen[SlotsPerEngine],
    output logic [3:0] late_count,
    output logic [3:0] stale_count,
    output logic overrun,
    output logic sat_dump
);

  localparam int unsigned NumAcc = NumTaps + 1;  // nine taps and the half prompt
  localparam int unsigned FracW = 6;  // fraction bits that meet a sixty-fourth offset
  localparam int unsigned PosW = TapOffsetW + 1;
  localparam logic signed [TapOffsetW-1:0] OffsetMax = TapOffsetW'(64);
  localparam int unsigned HalfAcc = NumTaps;
  localparam int unsigned MixW = 9;
  localparam int unsigned AccSumW = DumpW + 1;
  localparam logic signed [AccSumW-1:0] AccMax = AccSumW'((1 << (DumpW - 1)) - 1);
  localparam logic signed [AccSumW-1:0] AccMin = -AccMax;

  typedef logic [1:0] slot_t;

  // Slot NCOs and code slots

  kg_nco_state_t u_state[SlotsPerEngine];
  logic [TickW-1:0] u_tick[SlotsPerEngine];
  logic [SlotsPerEngine-1:0] u_active;
  logic [GenW-1:0] u_gen[SlotsPerEngine];
  logic [SlotsPerEngine-1:0] u_first;
  logic [SlotsPerEngine-1:0] u_restart;
  logic [SlotsPerEngine-1:0] u_noise;
  logic [SlotsPerEngine-1:0] u_ready;
  logic [SlotsPerEngine-1:0] epoch_end;
  logic [SlotsPerEngine-1:0] code_step;
  logic [SlotsPerEngine-1:0] code_step_back;
  logic [SlotsPerEngine-1:0] code_load;
  logic [SlotsPerEngine-1:0] prep_valid;
  logic [ChipW-1:0] prep_chip[SlotsPerEngine];
  logic [CodeOverW-1:0] prep_over[SlotsPerEngine];
  logic [SecW-1:0] prep_sec[SlotsPerEngine];
  kg_seek_rsp_t seek_rsp[SlotsPerEngine];

  logic [2:0] pilot_chips[SlotsPerEngine];
  logic [2:0] data_chips[SlotsPerEngine];
  logic [SlotsPerEngine-1:0] sec_chip;
  logic [SlotsPerEngine-1:0] window_ok;
  logic [SlotsPerEngine-1:0] prep_done;

  logic cmd_here;
  assign cmd_here = cmd_valid && (cmd.chan[ChanW-1:2] == (ChanW - 2)'(Engine));

  kg_code_cfg_t slot_code[SlotsPerEngine];
  kg_code_cfg_t pending_code[SlotsPerEngine];
  kg_code_cfg_t prepared_code[SlotsPerEngine];
  kg_code_cfg_t running_code[SlotsPerEngine];
  kg_tap_set_e slot_tap_set[SlotsPerEngine];
  logic [SlotsPerEngine-1:0] tap_copy;
  logic [2:0] nco_late;
  logic [2:0] nco_stale;

  kg_nco #(
      .FirstChan(Engine * SlotsPerEngine)
  ) u_nco (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick_phase    (tick_phase),
      .sample_valid  (sample_valid),
      .sample_tick   (sample.tick),
      .cmd_valid     (cmd_here),
      .cmd           (cmd),
      .cmd_accept    (cmd_accept),
      .u_state       (u_state),
      .u_tick        (u_tick),
      .u_active      (u_active),
      .u_gen         (u_gen),
      .u_first       (u_first),
      .u_restart     (u_restart),
      .u_noise       (u_noise),
      .u_ready       (u_ready),
      .epoch_end     (epoch_end),
      .active        (chan_active),
      .gen           (chan_gen),
      .code          (slot_code),
      .prep_code     (pending_code),
      .tap_set       (slot_tap_set),
      .tap_copy      (tap_copy),
      .code_step     (code_step),
      .code_step_back(code_step_back),
      .code_load     (code_load),
      .prep_valid    (prep_valid),
      .prep_chip     (prep_chip),
      .prep_over     (prep_over),
      .prep_sec      (prep_sec),
      .prep_done     (prep_done),
      .late_count    (nco_late),
      .stale_count   (nco_stale)
  );

  assign late_count  = 4'(nco_late);
  assign stale_count = 4'(nco_stale);

  for (genvar s = 0; s < SlotsPerEngine; s++) begin : g_slot
    localparam int unsigned Chan = Engine * SlotsPerEngine + s;

    kg_code_slot #(
        .ReaderId    (Chan),
        .ReaderIdW   (ReaderIdW),
        .SecReaderId (Chan),
        .SecReaderIdW(SecReaderIdW)
    ) u_code_slot (
        .clk          (clk),
        .rst_n        (rst_n),
        .prep_code    (pending_code[s]),
        .prepared     (prepared_code[s]),
        .running      (running_code[s]),
        .taps_a       (lfsr_taps_a[running_code[s].lfsr_set]),
        .taps_b       (lfsr_taps_b[running_code[s].lfsr_set]),
        .prep_taps_a  (lfsr_taps_a[prepared_code[s].lfsr_set]),
        .prep_taps_b  (lfsr_taps_b[prepared_code[s].lfsr_set]),
        .prep_valid   (prep_valid[s]),
        .prep_chip    (prep_chip[s]),
        .prep_over    (prep_over[s]),
        .prep_sec     (prep_sec[s]),
        .seek_rsp     (seek_rsp[s]),
        .prep_done    (prep_done[s]),
        .load         (code_load[s]),
        .step         (code_step[s]),
        .step_back    (code_step_back[s]),
        .sec_index    (u_state[s].code_sec),
        .pilot_chips  (pilot_chips[s]),
        .data_chips   (data_chips[s]),
        .sec_chip     (sec_chip[s]),
        .window_ok    (window_ok[s]),
        .rd_valid     (code_rd_valid[s]),
        .rd_addr      (code_rd_addr[s]),
        .rd_grant     (code_rd_grant[s]),
        .rsp_valid    (code_rsp_valid),
        .rsp_id       (code_rsp_id),
        .rsp_data     (code_rsp_data),
        .sec_rd_valid (sec_rd_valid[s]),
        .sec_rd_addr  (sec_rd_addr[s]),
        .sec_rd_grant (sec_rd_grant[s]),
        .sec_rsp_valid(sec_rsp_valid),
        .sec_rsp_id   (sec_rsp_id),
        .sec_rsp_data (sec_rsp_data)
    );
  end


  // Offsets of the slot's tap set, copied in c2 of a set change or load
  kg_tap_offsets_t offsets[SlotsPerEngine];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SlotsPerEngine; s++) begin
      if (tap_copy[s]) begin
        offsets[s] <= (slot_tap_set[s] == TapSetMultipath) ? cfg[s].taps_mp : cfg[s].taps_std;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // c0 to c3: sample pipeline
  // ---------------------------------------------------------------------------

  typedef struct packed {
    slot_t slot;
    kg_sample_t e1;
    kg_sample_t e5a;
  } sample_stage_t;

  logic [3:1] sample_pipe_valid;
  sample_stage_t sample_pipe[1:3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_pipe_valid <= '0;
    end else begin
      sample_pipe_valid <= {sample_pipe_valid[2:1], sample_valid};
    end
  end

  always_ff @(posedge clk) begin
    sample_pipe[1].slot <= tick_phase;
    sample_pipe[1].e1   <= sample.e1;
    sample_pipe[1].e5a  <= sample.e5a;
    for (int k = 2; k <= 3; k++) begin
      sample_pipe[k] <= sample_pipe[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // c3: carrier wipe-off and tap positions from the state used for the sample
  // ---------------------------------------------------------------------------

  typedef struct packed {
    slot_t slot;
    logic e1;
    kg_tap_set_e tap_set;
    logic [NumTaps-1:0][1:0] chip_sel;  // window bit of each tap: K-1, K, K+1
    logic [NumTaps-1:0] boc;
    logic signed [MixW-1:0] mix_i;
    logic signed [MixW-1:0] mix_q;
    logic half;
    logic noise;
    logic restart;
    logic blank;
  } mix_stage_t;

  slot_t mix_slot;
  kg_band_e mix_band;
  logic [FracW-1:0] mix_frac;
  logic [CarrIndexW-1:0] mix_carr;
  logic [ChipW-1:0] mix_chip;
  kg_sample_t mix_sample;
  logic [ChipW-1:0] mix_half_len;
  logic signed [TapOffsetW-1:0] tap_offset[NumTaps];
  logic signed [PosW-1:0] tap_pos[NumTaps];
  carr_val_t carr_c;
  carr_val_t carr_s;
  mix_stage_t mix_next;
  logic mix_next_valid;

  function automatic logic signed [TapOffsetW-1:0] clamp_offset(
      input logic signed [TapOffsetW-1:0] offset);
    if (offset > OffsetMax) clamp_offset = OffsetMax;
    else if (offset < -OffsetMax) clamp_offset = -OffsetMax;
    else clamp_offset = offset;
  endfunction

  always_comb begin
    mix_slot = sample_pipe[3].slot;
    mix_band = slot_code[mix_slot].band;
    mix_frac = u_state[mix_slot].code_frac[PhaseW-1-:FracW];
    mix_carr = u_state[mix_slot].carr_phase[PhaseW-1-:CarrIndexW];
    mix_chip = u_state[mix_slot].code_chip;
    mix_sample = (mix_band == BandE1) ? sample_pipe[3].e1 : sample_pipe[3].e5a;
    mix_half_len = (mix_band == BandE1) ? ChipW'(E1CodeLen / 2) : ChipW'(E5CodeLen / 2);

    tap_offset[TapVe] = clamp_offset(offsets[mix_slot].ve);
    tap_offset[TapE] = clamp_offset(offsets[mix_slot].e);
    tap_offset[TapNe] = clamp_offset(offsets[mix_slot].ne);
    tap_offset[TapP] = '0;
    tap_offset[TapNl] = clamp_offset(offsets[mix_slot].nl);
    tap_offset[TapL] = clamp_offset(offsets[mix_slot].l);
    tap_offset[TapVl] = clamp_offset(offsets[mix_slot].vl);
    tap_offset[TapDp] = '0;
    tap_offset[TapN] = '0;

    mix_next_valid = sample_pipe_valid[3] && u_active[mix_slot];
    mix_next.slot = mix_slot;
    mix_next.e1 = (mix_band == BandE1);
    mix_next.tap_set = slot_tap_set[mix_slot];

    // Tap position in sixty-fourths of a chip, early taps ahead of the prompt
    for (int t = 0; t < NumTaps; t++) begin
      tap_pos[t] = PosW'({{(PosW - FracW) {1'b0}}, mix_frac}) - PosW'(tap_offset[t]);
      mix_next.chip_sel[t] = 2'(tap_pos[t][PosW-1:FracW] + 3'sd1);
      mix_next.boc[t] = tap_pos[t][FracW-1];
    end

    carr_c = kg_carr_cos(mix_carr);
    carr_s = kg_carr_sin(mix_carr);
    if (mix_sample.blank) begin
      mix_next.mix_i = '0;
      mix_next.mix_q = '0;
    end else begin
      mix_next.mix_i = MixW'(mix_sample.i) * MixW'(carr_c) + MixW'(mix_sample.q) * MixW'(carr_s);
      mix_next.mix_q = MixW'(mix_sample.q) * MixW'(carr_c) - MixW'(mix_sample.i) * MixW'(carr_s);
    end

    mix_next.half = (mix_chip < mix_half_len);
    mix_next.noise = u_noise[mix_slot];
    mix_next.restart = u_restart[mix_slot];
    mix_next.blank = mix_sample.blank;
  end

  logic [7:4] mix_pipe_valid;
  mix_stage_t mix_pipe[4:7];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_pipe_valid <= '0;
    end else begin
      mix_pipe_valid <= {mix_pipe_valid[6:4], mix_next_valid};
    end
  end

  always_ff @(posedge clk) begin
    mix_pipe[4] <= mix_next;
    for (int k = 5; k <= 7; k++) begin
      mix_pipe[k] <= mix_pipe[k-1];
    end
  end

  // Dump fields, taken in c5 while the slot's state and epoch flag are stable
  typedef struct packed {
    logic epoch_end;
    logic [GenW-1:0] gen;
    logic first;
    logic [TickW-1:0] tick;
    logic [SecW-1:0] sec_index;
    logic signed [RateW-1:0] carr_rate;
    logic [RateW-1:0] code_rate;
  } meta_t;

  meta_t meta_pipe [6:8];
  slot_t meta_slot;

  assign meta_slot = mix_pipe[5].slot;

  always_ff @(posedge clk) begin
    meta_pipe[6].epoch_end <= epoch_end[meta_slot];
    meta_pipe[6].gen <= u_gen[meta_slot];
    meta_pipe[6].first <= u_first[meta_slot];
    meta_pipe[6].tick <= u_tick[meta_slot] + 1'b1;
    meta_pipe[6].sec_index <= u_state[meta_slot].code_sec;
    meta_pipe[6].carr_rate <= u_state[meta_slot].carr_rate;
    meta_pipe[6].code_rate <= u_state[meta_slot].code_rate;
    meta_pipe[7] <= meta_pipe[6];
    meta_pipe[8] <= meta_pipe[7];
  end

  // ---------------------------------------------------------------------------
  // c7: replicas from the code window
  // ---------------------------------------------------------------------------

  typedef struct packed {
    slot_t slot;
    logic e1;
    kg_tap_set_e tap_set;
    logic restart;
    logic blank;
    logic half;
    logic sec_chip;
    logic signed [NumTaps-1:0][MixW-1:0] prod_i;
    logic signed [NumTaps-1:0][MixW-1:0] prod_q;
  } prod_stage_t;

  slot_t code_slot_sel;
  mix_stage_t code_in;
  logic [NumTaps-1:0] tap_neg;
  prod_stage_t prod_next;
  prod_stage_t prod_q;
  logic prod_valid;

  always_comb begin
    code_slot_sel = mix_pipe[7].slot;
    code_in = mix_pipe[7];
    for (int t = 0; t < NumTaps; t++) begin
      tap_neg[t] = pilot_chips[code_slot_sel][code_in.chip_sel[t]] ^ (code_in.e1 && code_in.boc[t]);
    end
    tap_neg[TapDp] = data_chips[code_slot_sel][1] ^ (code_in.e1 && code_in.boc[TapP]);
    tap_neg[TapN] = tap_neg[TapP] ^ code_in.noise;

    prod_next.slot = code_in.slot;
    prod_next.e1 = code_in.e1;
    prod_next.tap_set = code_in.tap_set;
    prod_next.restart = code_in.restart;
    prod_next.blank = code_in.blank;
    prod_next.half = code_in.half;
    prod_next.sec_chip = sec_chip[code_slot_sel];
    for (int t = 0; t < NumTaps; t++) begin
      prod_next.prod_i[t] = tap_neg[t] ? -code_in.mix_i : code_in.mix_i;
      prod_next.prod_q[t] = tap_neg[t] ? -code_in.mix_q : code_in.mix_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= mix_pipe_valid[7];
    end
  end

  always_ff @(posedge clk) begin
    prod_q <= prod_next;
  end

  // ---------------------------------------------------------------------------
  // c8: saturating accumulation and epoch dump
  // ---------------------------------------------------------------------------

  kg_cplx24_t acc[SlotsPerEngine][NumAcc];
  logic [BlankW-1:0] blank_q[SlotsPerEngine];
  logic [SlotsPerEngine-1:0] sat_q;

  slot_t acc_slot;
  logic signed [MixW-1:0] add_i[NumAcc];
  logic signed [MixW-1:0] add_q[NumAcc];
  logic signed [AccSumW-1:0] sum_i[NumAcc];
  logic signed [AccSumW-1:0] sum_q[NumAcc];
  kg_cplx24_t acc_next[NumAcc];
  logic [NumAcc-1:0] clamp;
  logic [BlankW-1:0] blank_next;
  logic sat_next;
  logic dump_now;
  kg_dump_t dump_next;

  function automatic logic signed [DumpW-1:0] clamp_acc(input logic signed [AccSumW-1:0] value);
    if (value > AccMax) clamp_acc = DumpW'(AccMax);
    else if (value < AccMin) clamp_acc = DumpW'(AccMin);
    else clamp_acc = DumpW'(value);
  endfunction

  always_comb begin
    acc_slot = prod_q.slot;
    for (int t = 0; t < NumTaps; t++) begin
      add_i[t] = prod_q.prod_i[t];
      add_q[t] = prod_q.prod_q[t];
    end
    add_i[HalfAcc] = prod_q.half ? prod_q.prod_i[TapP] : '0;
    add_q[HalfAcc] = prod_q.half ? prod_q.prod_q[TapP] : '0;

    for (int t = 0; t < NumAcc; t++) begin
      sum_i[t] = (prod_q.restart ? '0 : AccSumW'(acc[acc_slot][t].i)) + AccSumW'(add_i[t]);
      sum_q[t] = (prod_q.restart ? '0 : AccSumW'(acc[acc_slot][t].q)) + AccSumW'(add_q[t]);
      acc_next[t].i = clamp_acc(sum_i[t]);
      acc_next[t].q = clamp_acc(sum_q[t]);
      clamp[t] = (sum_i[t] > AccMax) || (sum_i[t] < AccMin)
               || (sum_q[t] > AccMax) || (sum_q[t] < AccMin);
    end

    blank_next = prod_q.restart ? '0 : blank_q[acc_slot];
    if (prod_q.blank && (blank_next != '1)) begin
      blank_next = blank_next + 1'b1;
    end
    sat_next = (!prod_q.restart && sat_q[acc_slot]) || (|clamp);

    dump_now = prod_valid && meta_pipe[8].epoch_end;

    dump_next.chan = ChanW'(Engine * SlotsPerEngine) + ChanW'(acc_slot);
    dump_next.gen = meta_pipe[8].gen;
    dump_next.first = meta_pipe[8].first;
    dump_next.band = prod_q.e1 ? BandE1 : BandE5a;
    dump_next.tap_set = prod_q.tap_set;
    dump_next.tick = meta_pipe[8].tick;
    dump_next.sec_chip = prod_q.sec_chip;
    dump_next.sec_index = meta_pipe[8].sec_index;
    dump_next.blank_count = blank_next;
    dump_next.sat = sat_next;
    dump_next.carr_rate = meta_pipe[8].carr_rate;
    dump_next.code_rate = meta_pipe[8].code_rate;
    for (int t = 0; t < NumTaps; t++) begin
      dump_next.taps[t] = acc_next[t];
    end
    dump_next.half_prompt = acc_next[HalfAcc];
  end

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      for (int t = 0; t < NumAcc; t++) begin
        acc[acc_slot][t] <= dump_now ? '0 : acc_next[t];
      end
      blank_q[acc_slot] <= dump_now ? '0 : blank_next;
    end
    if (dump_now) begin
      hold[acc_slot] <= dump_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_q <= '0;
      hold_full <= '0;
      hold_write <= '0;
      overrun <= 1'b0;
      sat_dump <= 1'b0;
    end else begin
      if (prod_valid) begin
        sat_q[acc_slot] <= dump_now ? 1'b0 : sat_next;
      end
      for (int s = 0; s < SlotsPerEngine; s++) begin
        if (hold_drain[s]) begin
          hold_full[s] <= 1'b0;
        end else if (dump_now && (acc_slot == slot_t'(s))) begin
          hold_full[s] <= 1'b1;
        end
      end
      for (int s = 0; s < SlotsPerEngine; s++) begin
        hold_write[s] <= dump_now && (acc_slot == slot_t'(s));
      end
      overrun  <= dump_now && hold_full[acc_slot];
      sat_dump <= dump_now && sat_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Probe and snapshot copies, taken in the cycle after the state is complete
  // ---------------------------------------------------------------------------

  logic [SlotsPerEngine-1:0] snap_armed;
  logic [TickW-1:0] snap_tick_q;
  kg_probe_rsp_t copy[SlotsPerEngine];

  // Each engine keeps its own copy of the snapshot tick, so the tick compare
  // and the copy enables start from a flop next to them
  always_ff @(posedge clk) begin
    if (snap_req) begin
      snap_tick_q <= snap_tick;
    end
  end

  always_comb begin
    for (int s = 0; s < SlotsPerEngine; s++) begin
      copy[s].chan = ChanW'(Engine * SlotsPerEngine + s);
      copy[s].gen = u_gen[s];
      copy[s].active = u_active[s];
      copy[s].band = slot_code[s].band;
      copy[s].tap_set = slot_tap_set[s];
      copy[s].tick = u_tick[s];
      copy[s].nco = u_state[s];
    end
  end

  // The NCO completes one slot per cycle, so one pair of tick compares
  // serves the four slots
  slot_t ready_slot;
  logic ready_any;
  logic [TickW-1:0] ready_tick;
  logic snap_due;
  logic probe_due;

  always_comb begin
    ready_slot = {u_ready[2] || u_ready[3], u_ready[1] || u_ready[3]};
    ready_any  = |u_ready;
    ready_tick = u_tick[ready_slot];
    snap_due   = ready_any && snap_armed[ready_slot] && kg_tick_reached(ready_tick, snap_tick_q);
    probe_due  = ready_any && probe_busy && (probe_chan == copy[ready_slot].chan);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_armed <= '0;
      probe_hit  <= 1'b0;
    end else begin
      probe_hit <= probe_due && kg_tick_reached(ready_tick, probe_tick);
      for (int s = 0; s < SlotsPerEngine; s++) begin
        if (snap_due && (ready_slot == slot_t'(s))) begin
          snap_armed[s] <= 1'b0;
        end
      end
      if (snap_req) begin
        snap_armed <= '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SlotsPerEngine; s++) begin
      if (snap_due && (ready_slot == slot_t'(s))) begin
        snap[s] <= copy[s];
      end
    end
    if (probe_due) begin
      probe_data <= copy[ready_slot];
    end
  end

  assign snap_pending = |snap_armed;

  // Shared LFSR seek
  logic [SlotsPerEngine-1:0] seek_start;
  logic [LfsrW-1:0] seek_taps_a[SlotsPerEngine];
  logic [LfsrW-1:0] seek_taps_b[SlotsPerEngine];

  always_comb begin
    for (int s = 0; s < SlotsPerEngine; s++) begin
      seek_start[s]  = prep_valid[s] && (pending_code[s].band == BandE5a);
      seek_taps_a[s] = lfsr_taps_a[prepared_code[s].lfsr_set];
      seek_taps_b[s] = lfsr_taps_b[prepared_code[s].lfsr_set];
    end
  end

  kg_code_seek_share u_seek (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (seek_start),
      .target_chip(prep_chip),
      .taps_a     (seek_taps_a),
      .taps_b     (seek_taps_b),
      .code       (prepared_code),
      .rsp        (seek_rsp)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Tap set of each slot's open epoch, for the check below
  logic [SlotsPerEngine-1:0] epoch_open;
  kg_tap_set_e epoch_set[SlotsPerEngine];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_open <= '0;
      epoch_set  <= '{default: TapSetStandard};
    end else if (prod_valid) begin
      epoch_open[acc_slot] <= !dump_now;
      if (prod_q.restart || !epoch_open[acc_slot]) begin
        epoch_set[acc_slot] <= prod_q.tap_set;
      end
    end
  end

  a_one_set_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    prod_valid && epoch_open[prod_q.slot] && !prod_q.restart
    |-> prod_q.tap_set == epoch_set[prod_q.slot]);
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
    prod_valid && meta_pipe[8].epoch_end |-> !hold_full[prod_q.slot]);
  // A slot becomes active only through a prepared load
  a_window_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    mix_pipe_valid[7] |-> window_ok[mix_pipe[7].slot]);
  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(u_ready));
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_pipe_valid[3] |-> sample_pipe[3].slot == tick_phase - 2'd3);

endmodule
