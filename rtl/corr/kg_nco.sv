// Carrier and code NCOs of the channel slots of one engine, with four pending
// command registers per slot. The slots share one datapath: slot s decides
// its pending commands in tick phase s, applies the winners over the next two
// cycles and advances its state by one tick in the two after, so each stage
// serves exactly one slot per cycle and only the slot registers are per slot.
module kg_nco
  import kg_pkg::*;
#(
    parameter int unsigned FirstChan = 0,
    parameter int unsigned Slots = SlotsPerEngine,
    localparam int unsigned SlotW = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] tick_phase,
    input logic sample_valid,
    input logic [TickW-1:0] sample_tick,

    // Command landing, slot from the low channel bits
    input  logic        cmd_valid,
    input  kg_nco_cmd_t cmd,
    output logic        cmd_accept,

    // State used for the last processed sample
    output kg_nco_state_t u_state[Slots],
    output logic [TickW-1:0] u_tick[Slots],
    output logic [Slots-1:0] u_active,
    output logic [GenW-1:0] u_gen[Slots],
    output logic [Slots-1:0] u_first,
    output logic [Slots-1:0] u_restart,
    output logic [Slots-1:0] u_noise,
    output logic [Slots-1:0] u_ready,
    output logic [Slots-1:0] epoch_end,

    output logic [Slots-1:0] active,
    output logic [GenW-1:0] gen[Slots],

    // Code fields of the last applied load, and of the pending one
    output kg_code_cfg_t code[Slots],
    output kg_code_cfg_t prep_code[Slots],

    // Tap set in force, and a pulse in c2 to copy its offsets
    output kg_tap_set_e tap_set[Slots],
    output logic [Slots-1:0] tap_copy,

    // Code slot control
    output logic [Slots-1:0] code_step,
    output logic [Slots-1:0] code_step_back,
    output logic [Slots-1:0] code_load,
    output logic [Slots-1:0] prep_valid,
    output logic [ChipW-1:0] prep_chip[Slots],
    output logic [CodeOverW-1:0] prep_over[Slots],
    output logic [SecW-1:0] prep_sec[Slots],
    input logic [Slots-1:0] prep_done,

    output logic [2:0] late_count,
    output logic [2:0] stale_count
);

  typedef logic [SlotW-1:0] slot_t;

  // Slots is 1, 2 or 4, and a slot index is the tick phase masked to it
  localparam slot_t SlotMask = slot_t'(Slots - 1);

  // Pending registers
  typedef struct packed {
    logic [TickW-1:0] tick;
    logic [GenW-1:0] gen;
    logic signed [RateW-1:0] carr_rate;
    logic [RateW-1:0] code_rate;
  } rate_cmd_t;

  typedef struct packed {
    logic [TickW-1:0] tick;
    logic [GenW-1:0] gen;
    logic signed [PhaseW-1:0] carr_slew;
    logic signed [PhaseW-1:0] code_slew;
    logic signed [SecW-1:0] sec_slew;
  } slew_cmd_t;

  typedef struct packed {
    logic [TickW-1:0] tick;
    logic [GenW-1:0] gen;
    logic start;
    kg_code_cfg_t code;
    kg_nco_state_t nco;
  } load_cmd_t;

  logic [Slots-1:0] rate_valid;
  logic [Slots-1:0] slew_valid;
  logic [Slots-1:0] load_valid;
  logic [Slots-1:0] load_ready;
  logic [Slots-1:0] load_reached;
  logic [Slots-1:0] stop_valid;
  rate_cmd_t rate_q[Slots];
  slew_cmd_t slew_q[Slots];
  load_cmd_t load_q[Slots];
  logic [TickW-1:0] stop_tick[Slots];

  // Stage strobes and the slot in each stage (c0 is the slot's own tick cycle)
  logic go;
  slot_t slot0;
  logic [4:1] stage;
  slot_t stage_slot[1:4];

  assign go = sample_valid && ((tick_phase & ~SlotMask) == '0);
  assign slot0 = tick_phase & SlotMask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
      stage_slot <= '{default: '0};
    end else begin
      stage <= {stage[3:1], go};
      stage_slot[1] <= slot0;
      for (int k = 2; k <= 4; k++) begin
        stage_slot[k] <= stage_slot[k-1];
      end
    end
  end

  // Code length and secondary length of each slot's code
  logic [ChipW-1:0] code_last[Slots];
  logic [ SecW-1:0] sec_len  [Slots];

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      code_last[s] = (code[s].band == BandE1) ? ChipW'(E1CodeLen - 1) : ChipW'(E5CodeLen - 1);
      sec_len[s]   = code[s].sec_len_pilot;
      prep_code[s] = load_q[s].code;
    end
  end

  // Secondary index after an epoch end, with the period carry in the top bit.
  // The sum is one bit wider because a loaded index may be the field's top
  // value, whose increment would wrap to 0 and hide that it is past the length.
  function automatic logic [SecW:0] sec_forward(input logic [SecW-1:0] index,
                                                input logic [SecW-1:0] len);
    logic [SecW:0] next;
    next = {1'b0, index} + 1'b1;
    if ((len == '0) || (next >= {1'b0, len})) begin
      sec_forward = {1'b1, SecW'(0)};
    end else begin
      sec_forward = next;
    end
  endfunction

  kg_nco_state_t u_q[Slots];
  logic [SecW-1:0] u_sec_q[Slots];
  logic epoch_next;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      u_state[s] = u_q[s];
      u_state[s].code_sec = u_sec_q[s];
    end
  end

  // ---------------------------------------------------------------------------
  // c0: decide which pending commands of the slot apply at this sample
  // ---------------------------------------------------------------------------

  logic due_rate;
  logic due_slew;
  logic reach_load;
  logic due_load;
  logic due_stop;
  logic load_ok;
  logic rate_ok;
  logic slew_ok;
  logic take_rate;
  logic take_slew;
  logic take_load;
  logic take_stop;
  logic [3:0] late_now;
  logic [2:0] stale_decide;

  always_comb begin
    due_rate = rate_valid[slot0] && kg_tick_reached(sample_tick, rate_q[slot0].tick);
    due_slew = slew_valid[slot0] && kg_tick_reached(sample_tick, slew_q[slot0].tick);
    reach_load = load_reached[slot0] || kg_tick_reached(sample_tick, load_q[slot0].tick);
    due_load = load_valid[slot0] && load_ready[slot0] && reach_load;
    due_stop = stop_valid[slot0] && kg_tick_reached(sample_tick, stop_tick[slot0]);

    load_ok = load_q[slot0].start || (load_q[slot0].gen == gen[slot0]);
    rate_ok = active[slot0] && (rate_q[slot0].gen == gen[slot0]);
    slew_ok = active[slot0] && (slew_q[slot0].gen == gen[slot0]);

    take_stop = go && due_stop;
    take_load = go && !due_stop && due_load && load_ok;
    take_rate = go && !due_stop && !take_load && due_rate && rate_ok;
    take_slew = go && !due_stop && !take_load && due_slew && slew_ok;

    late_now[0] = take_stop && (stop_tick[slot0] != sample_tick);
    late_now[1] = take_load && (load_q[slot0].tick != sample_tick);
    late_now[2] = take_rate && (rate_q[slot0].tick != sample_tick);
    late_now[3] = take_slew && (slew_q[slot0].tick != sample_tick);

    stale_decide[0] = go && !due_stop && due_load && !load_ok;
    stale_decide[1] = go && !due_stop && !take_load && due_rate && !rate_ok;
    stale_decide[2] = go && !due_stop && !take_load && due_slew && !slew_ok;
  end

  // ---------------------------------------------------------------------------
  // Landing. A slot takes a command only in its cycles c2 and c3, because c0
  // consumes its pending registers and c1 still reads their contents. Loads
  // land in c3 alone, so their prep_valid never meets a code-slot load.
  // ---------------------------------------------------------------------------

  slot_t cmd_slot;
  logic [1:0] cmd_phase;
  logic unused_cmd;
  logic land;
  logic land_conditional;
  logic load_over_start;
  logic land_ok;
  logic stale_land;
  logic cmd_is_load;

  assign unused_cmd = ^{cmd.src, cmd.chan};

  always_comb begin
    cmd_slot = slot_t'(cmd.chan[1:0]) & SlotMask;
    cmd_phase = tick_phase - 2'(cmd_slot);
    cmd_is_load = (cmd.op == CmdLoad) || (cmd.op == CmdStart);
    cmd_accept = cmd_valid && (cmd_is_load ? (cmd_phase == 2'd3) : cmd_phase[1]);
    land_conditional = (cmd.op == CmdRate) || (cmd.op == CmdSlew) || (cmd.op == CmdTapSet);
    load_over_start = (cmd.op == CmdLoad) && load_valid[cmd_slot] && load_q[cmd_slot].start;
    land_ok = (cmd.op <= CmdTapSet)
        && (!land_conditional || (active[cmd_slot] && (cmd.gen == gen[cmd_slot])))
        && ((cmd.op != CmdLoad) || ((cmd.gen == gen[cmd_slot]) && !load_over_start));
    land = cmd_accept && land_ok;
    stale_land = cmd_accept && !land_ok;
  end

  // Preparation of a landed load: its chip index reduced modulo the code
  // length in two stages, 4L and 2L then L, so prep_valid follows the landing
  // by three cycles and still never meets a code-slot load in c3
  typedef struct packed {
    slot_t slot;
    logic e1;
    logic [ChipW-1:0] chip;
    logic [CodeOverW-1:0] over;
  } prep_stage_t;

  localparam int unsigned WideChipW = ChipW + 2;

  logic [2:1] prep_pipe_valid;
  prep_stage_t prep_pipe[1:2];
  prep_stage_t prep_half;
  prep_stage_t prep_reduced;
  logic [Slots-1:0] prep_busy;

  function automatic prep_stage_t reduce_by(input prep_stage_t value,
                                            input logic [CodeOverW-1:0] lengths);
    logic [WideChipW-1:0] span;
    logic [WideChipW-1:0] wide_chip;
    span = WideChipW'(lengths) * (value.e1 ? WideChipW'(E1CodeLen) : WideChipW'(E5CodeLen));
    wide_chip = WideChipW'(value.chip);
    reduce_by = value;
    if (wide_chip >= span) begin
      reduce_by.chip = ChipW'(wide_chip - span);
      reduce_by.over = value.over + lengths;
    end
  endfunction

  always_comb begin
    prep_half = reduce_by(reduce_by(prep_pipe[1], CodeOverW'(4)), CodeOverW'(2));
    prep_reduced = reduce_by(prep_pipe[2], CodeOverW'(1));
    for (int s = 0; s < Slots; s++) begin
      prep_busy[s] = (prep_pipe_valid[1] && (prep_pipe[1].slot == slot_t'(s)))
          || (prep_pipe_valid[2] && (prep_pipe[2].slot == slot_t'(s)));
    end
  end

  always_ff @(posedge clk) begin
    prep_pipe[1] <= '{
        slot: cmd_slot,
        e1: (cmd.code.band == BandE1),
        chip: cmd.nco.code_chip,
        over: '0
    };
    prep_pipe[2] <= prep_half;
    if (prep_pipe_valid[2]) begin
      prep_chip[prep_reduced.slot] <= prep_reduced.chip;
      prep_over[prep_reduced.slot] <= prep_reduced.over;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid <= '0;
      slew_valid <= '0;
      load_valid <= '0;
      load_reached <= '0;
      stop_valid <= '0;
      prep_valid <= '0;
      prep_pipe_valid <= '0;
      load_ready <= '0;
    end else begin
      prep_valid <= '0;
      prep_pipe_valid <= {prep_pipe_valid[1], land && cmd_is_load};
      if (prep_pipe_valid[2]) begin
        prep_valid[prep_reduced.slot] <= 1'b1;
      end
      for (int s = 0; s < Slots; s++) begin
        // The code slot's done level is current from the cycle after prep_valid
        if (!prep_busy[s] && !prep_valid[s] && prep_done[s]) begin
          load_ready[s] <= 1'b1;
        end
        if (go && (slot0 == slot_t'(s))) begin
          if (due_stop) begin
            rate_valid[s]   <= 1'b0;
            slew_valid[s]   <= 1'b0;
            load_valid[s]   <= 1'b0;
            load_reached[s] <= 1'b0;
            stop_valid[s]   <= 1'b0;
          end else begin
            if (due_load) load_valid[s] <= 1'b0;
            if (due_rate) rate_valid[s] <= 1'b0;
            if (due_slew) slew_valid[s] <= 1'b0;
            // A load that reached its tick while it waited for its
            // preparation stays due, however far the tick count moves on
            if (load_valid[s] && reach_load) load_reached[s] <= 1'b1;
          end
        end
        if (land && (cmd_slot == slot_t'(s))) begin
          unique case (cmd.op)
            CmdRate: rate_valid[s] <= 1'b1;
            CmdSlew: slew_valid[s] <= 1'b1;
            CmdLoad, CmdStart: begin
              load_valid[s]   <= 1'b1;
              load_reached[s] <= 1'b0;
              load_ready[s]   <= 1'b0;
            end
            CmdStop: stop_valid[s] <= 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (land && (cmd_slot == slot_t'(s))) begin
        unique case (cmd.op)
          CmdRate: begin
            rate_q[s].tick <= cmd.apply_tick;
            rate_q[s].gen <= cmd.gen;
            rate_q[s].carr_rate <= cmd.carr_rate;
            rate_q[s].code_rate <= cmd.code_rate;
          end
          CmdSlew: begin
            slew_q[s].tick <= cmd.apply_tick;
            slew_q[s].gen <= cmd.gen;
            slew_q[s].carr_slew <= cmd.carr_slew;
            slew_q[s].code_slew <= cmd.code_slew;
            slew_q[s].sec_slew <= cmd.sec_slew;
          end
          CmdLoad, CmdStart: begin
            load_q[s].tick <= cmd.apply_tick;
            load_q[s].gen <= cmd.gen;
            load_q[s].start <= (cmd.op == CmdStart);
            load_q[s].code <= cmd.code;
            load_q[s].nco <= cmd.nco;
            prep_sec[s] <= cmd.nco.code_sec;
          end
          CmdStop: stop_tick[s] <= cmd.apply_tick;
          default: ;
        endcase
      end
    end
  end

  // Decisions, held for c1. The late and stale events are flagged one by one
  // and counted a cycle later, because the tick compares behind them start
  // from the sample input late in the cycle.
  logic dec_rate;
  logic dec_slew;
  logic dec_load;
  logic dec_stop;
  logic [TickW-1:0] dec_tick;
  logic [4:0] late_flags;
  logic [3:0] stale_flags;
  logic tapset_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_rate <= 1'b0;
      dec_slew <= 1'b0;
      dec_load <= 1'b0;
      dec_stop <= 1'b0;
      late_flags <= '0;
      stale_flags <= '0;
      late_count <= '0;
      stale_count <= '0;
    end else begin
      dec_rate <= take_rate;
      dec_slew <= take_slew;
      dec_load <= take_load;
      dec_stop <= take_stop;
      late_flags <= {tapset_late, late_now};
      stale_flags <= {stale_decide, stale_land};
      late_count <= 3'(late_flags[0]) + 3'(late_flags[1]) + 3'(late_flags[2]) + 3'(late_flags[3])
          + 3'(late_flags[4]);
      stale_count <= 3'(stale_flags[0]) + 3'(stale_flags[1]) + 3'(stale_flags[2])
          + 3'(stale_flags[3]);
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      dec_tick <= sample_tick;
    end
  end

  // ---------------------------------------------------------------------------
  // c1: apply, low halves
  // ---------------------------------------------------------------------------

  // Advanced state, before this tick's commands. Its rates are never read,
  // because the used state keeps the same rates until c2 rewrites it.
  kg_nco_state_t adv_state[Slots];
  logic [Slots-1:0] adv_stepped;  // the last advance crossed a chip boundary
  logic [Slots-1:0] first_q;
  logic [NoiseLfsrW-1:0] noise_q[Slots];

  slot_t slot1;
  kg_nco_state_t base;
  logic slew_on;
  logic [PhaseW:0] carr_lo_sum;
  logic signed [PhaseW+1:0] frac_sum;

  assign slot1 = stage_slot[1] & SlotMask;

  always_comb begin
    base = dec_load ? load_q[slot1].nco : adv_state[slot1];
    if (!dec_load) begin
      base.carr_rate = dec_rate ? rate_q[slot1].carr_rate : u_q[slot1].carr_rate;
      base.code_rate = dec_rate ? rate_q[slot1].code_rate : u_q[slot1].code_rate;
    end
    slew_on = dec_slew;
    carr_lo_sum = {1'b0, base.carr_phase} + {1'b0, slew_on ? slew_q[slot1].carr_slew : '0};
    frac_sum = $signed({2'b00, base.code_frac}) +
        (slew_on ? (PhaseW + 2)'(slew_q[slot1].code_slew) : '0);
  end

  kg_nco_state_t s1_state;
  logic s1_carr_carry;
  logic s1_carr_neg;
  logic s1_fwd;
  logic s1_back;
  logic s1_chip_zero;
  logic signed [SecW-1:0] s1_sec_slew;
  logic s1_slewed;
  logic s1_load;
  logic s1_stepped;
  logic [TickW-1:0] s1_tick;

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      s1_state <= base;
      s1_state.carr_phase <= carr_lo_sum[PhaseW-1:0];
      s1_state.code_frac <= frac_sum[PhaseW-1:0];
      s1_carr_carry <= carr_lo_sum[PhaseW];
      s1_carr_neg <= slew_on && slew_q[slot1].carr_slew[PhaseW-1];
      s1_fwd <= !frac_sum[PhaseW+1] && frac_sum[PhaseW];
      s1_back <= frac_sum[PhaseW+1];
      s1_chip_zero <= (base.code_chip == '0);
      s1_sec_slew <= slew_on ? slew_q[slot1].sec_slew : '0;
      s1_slewed <= slew_on;
      s1_load <= dec_load;
      s1_stepped <= adv_stepped[slot1] && !dec_load;
      s1_tick <= dec_tick;
    end
  end

  // Slot registers that commands change directly
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      gen <= '{default: '0};
      first_q <= '0;
      code <= '{default: kg_code_cfg_t'(0)};
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (stage[1] && (slot1 == slot_t'(s))) begin
          // A stop retires the generation too, so a load made before it is stale
          if (dec_stop) begin
            active[s] <= 1'b0;
            if (active[s]) gen[s] <= gen[s] + 1'b1;
          end else if (dec_load) begin
            active[s] <= 1'b1;
            gen[s] <= gen[s] + 1'b1;
            first_q[s] <= 1'b1;
            code[s] <= load_q[s].code;
          end
        end
        if (stage[4] && (stage_slot[4] == slot_t'(s)) && u_active[s] && epoch_next) begin
          first_q[s] <= 1'b0;
        end
      end
    end
  end

  // Tap-set command, decided in c1 after the load and stop of c0
  logic due_tapset;
  logic tapset_land;

  assign tapset_land = land && (cmd.op == CmdTapSet);

  kg_nco_tapset #(
      .Slots(Slots)
  ) u_tapset (
      .clk        (clk),
      .rst_n      (rst_n),
      .land       (tapset_land),
      .land_slot  (cmd_slot),
      .land_tick  (cmd.apply_tick),
      .land_gen   (cmd.gen),
      .land_set   (cmd.tap_set),
      .decide     (stage[1]),
      .decide_slot(slot1),
      .decide_tick(dec_tick),
      .epoch_end  (epoch_end),
      .load       (dec_load),
      .stop       (dec_stop),
      .gen        (gen),
      .tap_set    (tap_set),
      .copy       (tap_copy),
      .due        (due_tapset),
      .late       (tapset_late)
  );

  // ---------------------------------------------------------------------------
  // c2: apply, high halves and epoch crossings of a code slew
  // ---------------------------------------------------------------------------

  slot_t slot2;
  logic [SecW-1:0] sec_len2;
  logic [ChipW-1:0] code_last2;
  logic s1_chip_last;
  logic [SecW-1:0] sec_fwd;
  logic [SecW-1:0] sec_back;
  logic period_fwd;
  logic period_back;
  logic [SecW-1:0] s2_sec;
  logic signed [SecW-1:0] s2_sec_slew;
  logic s2_slewed;

  assign slot2 = stage_slot[2] & SlotMask;
  assign sec_len2 = sec_len[slot2];
  assign code_last2 = code_last[slot2];
  assign s1_chip_last = (s1_state.code_chip >= code_last2);

  always_comb begin
    {period_fwd, sec_fwd} = sec_forward(s1_state.code_sec, sec_len2);
    if (sec_len2 == '0) begin
      sec_back = '0;
      period_back = 1'b1;
    end else if (s1_state.code_sec == '0) begin
      sec_back = sec_len2 - 1'b1;
      period_back = 1'b1;
    end else begin
      sec_back = s1_state.code_sec - 1'b1;
      period_back = 1'b0;
    end
  end

  kg_nco_state_t s2_state;

  always_comb begin
    s2_state = s1_state;
    s2_state.carr_cycles = s1_state.carr_cycles + (s1_carr_neg ? -32'sd1 : 32'sd0)
        + 32'(s1_carr_carry);
    if (s1_fwd) begin
      if (s1_chip_last) begin
        s2_state.code_chip   = '0;
        s2_state.code_period = s1_state.code_period + PeriodW'(period_fwd);
      end else begin
        s2_state.code_chip = s1_state.code_chip + 1'b1;
      end
    end else if (s1_back) begin
      if (s1_chip_zero) begin
        s2_state.code_chip   = code_last2;
        s2_state.code_period = s1_state.code_period - PeriodW'(period_back);
      end else begin
        s2_state.code_chip = s1_state.code_chip - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      s2_sec <= s1_state.code_sec;
      if (s1_fwd && s1_chip_last) begin
        s2_sec <= sec_fwd;
      end else if (s1_back && s1_chip_zero) begin
        s2_sec <= sec_back;
      end
      s2_sec_slew <= s1_sec_slew;
      s2_slewed   <= s1_slewed;
    end
    for (int s = 0; s < Slots; s++) begin
      if (stage[2] && (slot2 == slot_t'(s))) begin
        u_q[s] <= s2_state;
        u_tick[s] <= s1_tick;
        u_restart[s] <= s1_load;
        u_first[s] <= first_q[s];
        u_gen[s] <= gen[s];
        u_noise[s] <= noise_q[s][NoiseLfsrW-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_active <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (stage[2] && (slot2 == slot_t'(s))) begin
          u_active[s] <= active[s];
        end
      end
    end
  end

  // Code slot moves with the chip index: the last advance or a slew forward
  // steps, a slew back steps back. Both together mean the step first, which
  // matters when the step ends an epoch from a chip beyond the code.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_step <= '0;
      code_step_back <= '0;
      code_load <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        code_step[s] <= stage[2] && (slot2 == slot_t'(s)) && !s1_load && (s1_stepped || s1_fwd);
        code_step_back[s] <= stage[2] && (slot2 == slot_t'(s)) && !s1_load && s1_back;
        code_load[s] <= stage[2] && (slot2 == slot_t'(s)) && s1_load;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // c3: secondary slew modulo the secondary length, advance low halves
  // ---------------------------------------------------------------------------

  localparam int unsigned SecSumW = SecW + 4;

  slot_t slot3;
  logic [SecW-1:0] sec_len3;
  logic signed [SecSumW-1:0] sec_sum;
  logic signed [SecSumW-1:0] sec_len_x;
  logic signed [SecSumW-1:0] sec_len_x2;
  logic signed [SecSumW-1:0] sec_len_x3;
  logic signed [SecSumW-1:0] sec_try[7];
  logic [SecW-1:0] sec_slewed;

  assign slot3 = stage_slot[3] & SlotMask;
  assign sec_len3 = sec_len[slot3];

  // Candidates for -3 to +3 secondary periods, checked in parallel. Only a
  // slew reduces the index, so a loaded index at or above the length stays
  // until its epoch ends.
  always_comb begin
    sec_len_x = SecSumW'(sec_len3);
    sec_len_x2 = sec_len_x <<< 1;
    sec_len_x3 = sec_len_x2 + sec_len_x;
    sec_sum = SecSumW'(s2_sec) + SecSumW'(s2_sec_slew);
    sec_try[0] = sec_sum - sec_len_x3;
    sec_try[1] = sec_sum - sec_len_x2;
    sec_try[2] = sec_sum - sec_len_x;
    sec_try[3] = sec_sum;
    sec_try[4] = sec_sum + sec_len_x;
    sec_try[5] = sec_sum + sec_len_x2;
    sec_try[6] = sec_sum + sec_len_x3;
    sec_slewed = s2_sec;
    if (s2_slewed && (sec_len3 != '0)) begin
      for (int k = 6; k >= 0; k--) begin
        if (sec_try[k] >= 0 && sec_try[k] < sec_len_x) begin
          sec_slewed = sec_try[k][SecW-1:0];
        end
      end
    end
  end

  logic [PhaseW:0] adv_carr_sum;
  logic [PhaseW:0] adv_frac_sum;
  logic [PhaseW-1:0] s3_carr_lo;
  logic [PhaseW-1:0] s3_frac;
  logic s3_carr_carry;
  logic s3_frac_carry;

  assign adv_carr_sum = {1'b0, u_q[slot3].carr_phase} + {1'b0, u_q[slot3].carr_rate};
  assign adv_frac_sum = {1'b0, u_q[slot3].code_frac} + {1'b0, u_q[slot3].code_rate};

  always_ff @(posedge clk) begin
    if (stage[3]) begin
      s3_carr_lo <= adv_carr_sum[PhaseW-1:0];
      s3_frac <= adv_frac_sum[PhaseW-1:0];
      s3_carr_carry <= adv_carr_sum[PhaseW];
      s3_frac_carry <= adv_frac_sum[PhaseW];
    end
    for (int s = 0; s < Slots; s++) begin
      if (stage[3] && (slot3 == slot_t'(s))) begin
        u_sec_q[s] <= sec_slewed;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_ready <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        u_ready[s] <= stage[3] && (slot3 == slot_t'(s));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // c4: advance high halves, chip, epoch and secondary counts
  // ---------------------------------------------------------------------------

  slot_t slot4;
  logic [SecW-1:0] sec_len4;
  kg_nco_state_t used4;
  logic used4_active;
  logic [SecW-1:0] adv_sec;
  logic adv_period;
  kg_nco_state_t adv_next;

  assign slot4 = stage_slot[4] & SlotMask;
  assign sec_len4 = sec_len[slot4];
  assign used4 = u_state[slot4];
  assign used4_active = u_active[slot4];

  always_comb begin
    epoch_next = s3_frac_carry && (used4.code_chip >= code_last[slot4]);
    {adv_period, adv_sec} = sec_forward(used4.code_sec, sec_len4);

    adv_next = used4;
    if (used4_active) begin
      adv_next.carr_phase = s3_carr_lo;
      adv_next.carr_cycles = used4.carr_cycles + (used4.carr_rate[RateW-1] ? -32'sd1 : 32'sd0)
          + 32'(s3_carr_carry);
      adv_next.code_frac = s3_frac;
      if (s3_frac_carry) begin
        if (epoch_next) begin
          adv_next.code_chip = '0;
          adv_next.code_sec = adv_sec;
          adv_next.code_period = used4.code_period + PeriodW'(adv_period);
        end else begin
          adv_next.code_chip = used4.code_chip + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (stage[4] && (slot4 == slot_t'(s))) begin
        adv_state[s] <= adv_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_stepped <= '0;
      epoch_end   <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (stage[4] && (slot4 == slot_t'(s))) begin
          adv_stepped[s] <= used4_active && s3_frac_carry;
          epoch_end[s]   <= used4_active && epoch_next;
        end
      end
    end
  end

  // Noise sequence, one step per processed sample
  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (stage[1] && (slot1 == slot_t'(s)) && dec_load) begin
        noise_q[s] <= NoiseLfsrW'(15'h1A5 ^ (FirstChan + s));
      end else if (stage[4] && (slot4 == slot_t'(s)) && u_active[s]) begin
        noise_q[s] <= {
          noise_q[s][NoiseLfsrW-2:0], noise_q[s][NoiseLfsrW-1] ^ noise_q[s][NoiseLfsrW-2]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < Slots; s++) begin : g_check
    a_one_move :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {code_step[s] || code_step_back[s], code_load[s]}
    ));
    a_prep_not_c3 :
    assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid[s] |-> !(stage[3] && (slot3 == slot_t'(s))));
  end
  a_move_in_c3 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|{code_step, code_step_back, code_load}) |-> stage[3]);
  a_single_chip :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage[2] && !s1_load |-> !(s1_stepped && s1_fwd));
  a_stage_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage[1] |-> slot1 == ((tick_phase - 2'd1) & SlotMask));
  a_tapset_active :
  assert property (@(posedge clk) disable iff (!rst_n) due_tapset |-> stage[1] && active[slot1]);
  a_prep_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    prep_pipe_valid[2] |-> prep_reduced.chip < (prep_reduced.e1 ? ChipW'(E1CodeLen) : ChipW'(E5CodeLen)));
  a_tapset_landing :
  assert property (@(posedge clk) disable iff (!rst_n) tapset_land |-> cmd_phase[1]);

endmodule
