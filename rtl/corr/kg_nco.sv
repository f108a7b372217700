// Carrier and code NCO of one channel slot, with its four pending command
// registers. In the slot's tick cycle the pending registers are compared with
// the sample tick, the winners are applied over two cycles to give the state
// used for the sample, and the next two cycles advance it by one tick.
module kg_nco
  import kg_pkg::*;
#(
    parameter int unsigned Chan = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] phase,
    input logic sample_valid,
    input logic [TickW-1:0] sample_tick,
    input kg_band_e band,
    input logic [SecW-1:0] sec_len,

    // Command landing
    input  logic        cmd_valid,
    input  kg_nco_cmd_t cmd,
    output logic        cmd_accept,

    // State used for the last processed sample
    output kg_nco_state_t u_state,
    output logic [TickW-1:0] u_tick,
    output logic u_active,
    output logic [GenW-1:0] u_gen,
    output logic u_first,
    output logic u_restart,
    output logic u_noise,
    output logic u_ready,
    output logic epoch_end,

    output logic active,
    output logic [GenW-1:0] gen,

    // Code slot control
    output logic code_step,
    output logic code_step_back,
    output logic code_load,
    output logic prep_valid,
    output logic [ChipW-1:0] prep_chip,
    output logic [SecW-1:0] prep_sec,
    input logic prep_done,

    output logic [1:0] late_count,
    output logic [1:0] stale_count
);

  localparam logic [NoiseLfsrW-1:0] NoiseSeed = NoiseLfsrW'(15'h1A5 ^ Chan);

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
    kg_nco_state_t nco;
  } load_cmd_t;

  logic rate_valid;
  logic slew_valid;
  logic load_valid;
  logic load_ready;
  logic stop_valid;
  rate_cmd_t rate_q;
  slew_cmd_t slew_q;
  load_cmd_t load_q;
  logic [TickW-1:0] stop_tick;

  // Stage strobes (c0 is the slot's own tick cycle)
  logic go;
  logic [4:1] stage;

  assign go = sample_valid && (phase == 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[3:1], go};
    end
  end

  // Code length of the band
  logic [ChipW-1:0] code_last;

  assign code_last = (band == BandE1) ? ChipW'(E1CodeLen - 1) : ChipW'(E5CodeLen - 1);

  kg_nco_state_t u_q;
  logic [SecW-1:0] u_sec_q;
  logic epoch_next;

  always_comb begin
    u_state = u_q;
    u_state.code_sec = u_sec_q;
  end

  // ---------------------------------------------------------------------------
  // c0: decide which pending commands apply at this sample
  // ---------------------------------------------------------------------------

  logic due_rate;
  logic due_slew;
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
    due_rate = rate_valid && kg_tick_reached(sample_tick, rate_q.tick);
    due_slew = slew_valid && kg_tick_reached(sample_tick, slew_q.tick);
    due_load = load_valid && load_ready && kg_tick_reached(sample_tick, load_q.tick);
    due_stop = stop_valid && kg_tick_reached(sample_tick, stop_tick);

    load_ok = load_q.start || (load_q.gen == gen);
    rate_ok = active && (rate_q.gen == gen);
    slew_ok = active && (slew_q.gen == gen);

    take_stop = go && due_stop;
    take_load = go && !due_stop && due_load && load_ok;
    take_rate = go && !due_stop && !take_load && due_rate && rate_ok;
    take_slew = go && !due_stop && !take_load && due_slew && slew_ok;

    late_now[0] = take_stop && (stop_tick != sample_tick);
    late_now[1] = take_load && (load_q.tick != sample_tick);
    late_now[2] = take_rate && (rate_q.tick != sample_tick);
    late_now[3] = take_slew && (slew_q.tick != sample_tick);

    stale_decide[0] = go && !due_stop && due_load && !load_ok;
    stale_decide[1] = go && !due_stop && !take_load && due_rate && !rate_ok;
    stale_decide[2] = go && !due_stop && !take_load && due_slew && !slew_ok;
  end

  // ---------------------------------------------------------------------------
  // Landing. The slot takes a command only in cycles c2 and c3, because c0
  // consumes the pending registers and c1 still reads their contents. Loads
  // land in c3 alone, so their prep_valid never meets a code-slot load.
  // ---------------------------------------------------------------------------

  logic unused_cmd;
  logic land;
  logic land_conditional;
  logic load_over_start;
  logic land_ok;
  logic stale_land;
  logic cmd_is_load;

  assign unused_cmd = ^{cmd.src, cmd.chan};

  always_comb begin
    cmd_is_load = (cmd.op == CmdLoad) || (cmd.op == CmdStart);
    cmd_accept = cmd_valid && (cmd_is_load ? (phase == 2'd3) : phase[1]);
    land_conditional = (cmd.op == CmdRate) || (cmd.op == CmdSlew);
    load_over_start = (cmd.op == CmdLoad) && load_valid && load_q.start;
    land_ok = (cmd.op <= CmdStop) && (!land_conditional || (active && (cmd.gen == gen)))
        && ((cmd.op != CmdLoad) || ((cmd.gen == gen) && !load_over_start));
    land = cmd_accept && land_ok;
    stale_land = cmd_accept && !land_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid <= 1'b0;
      slew_valid <= 1'b0;
      load_valid <= 1'b0;
      stop_valid <= 1'b0;
      prep_valid <= 1'b0;
      load_ready <= 1'b0;
    end else begin
      prep_valid <= 1'b0;
      // The code slot's done level is current from the cycle after prep_valid
      if (!prep_valid && prep_done) begin
        load_ready <= 1'b1;
      end
      if (go && due_stop) begin
        rate_valid <= 1'b0;
        slew_valid <= 1'b0;
        load_valid <= 1'b0;
        stop_valid <= 1'b0;
      end else if (go) begin
        if (due_load) load_valid <= 1'b0;
        if (due_rate) rate_valid <= 1'b0;
        if (due_slew) slew_valid <= 1'b0;
      end
      if (land) begin
        unique case (cmd.op)
          CmdRate: rate_valid <= 1'b1;
          CmdSlew: slew_valid <= 1'b1;
          CmdLoad, CmdStart: begin
            load_valid <= 1'b1;
            load_ready <= 1'b0;
            prep_valid <= 1'b1;
          end
          default: stop_valid <= 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (land) begin
      unique case (cmd.op)
        CmdRate: begin
          rate_q.tick <= cmd.apply_tick;
          rate_q.gen <= cmd.gen;
          rate_q.carr_rate <= cmd.carr_rate;
          rate_q.code_rate <= cmd.code_rate;
        end
        CmdSlew: begin
          slew_q.tick <= cmd.apply_tick;
          slew_q.gen <= cmd.gen;
          slew_q.carr_slew <= cmd.carr_slew;
          slew_q.code_slew <= cmd.code_slew;
          slew_q.sec_slew <= cmd.sec_slew;
        end
        CmdLoad, CmdStart: begin
          load_q.tick <= cmd.apply_tick;
          load_q.gen <= cmd.gen;
          load_q.start <= (cmd.op == CmdStart);
          load_q.nco <= cmd.nco;
          prep_chip <= cmd.nco.code_chip;
          prep_sec <= cmd.nco.code_sec;
        end
        default: stop_tick <= cmd.apply_tick;
      endcase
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
  logic [3:0] late_flags;
  logic [3:0] stale_flags;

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
      late_flags <= late_now;
      stale_flags <= {stale_decide, stale_land};
      late_count <= 2'(late_flags[0]) + 2'(late_flags[1]) + 2'(late_flags[2]) + 2'(late_flags[3]);
      stale_count <= 2'(stale_flags[0]) + 2'(stale_flags[1]) + 2'(stale_flags[2])
          + 2'(stale_flags[3]);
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

  kg_nco_state_t adv_state;  // advanced state, before this tick's commands
  logic adv_stepped;  // the last advance crossed a chip boundary
  logic first_q;
  logic [NoiseLfsrW-1:0] noise_q;

  kg_nco_state_t base;
  logic slew_on;
  logic [PhaseW:0] carr_lo_sum;
  logic signed [PhaseW+1:0] frac_sum;

  always_comb begin
    base = dec_load ? load_q.nco : adv_state;
    if (!dec_load && dec_rate) begin
      base.carr_rate = rate_q.carr_rate;
      base.code_rate = rate_q.code_rate;
    end
    slew_on = dec_slew;
    carr_lo_sum = {1'b0, base.carr_phase} + {1'b0, slew_on ? slew_q.carr_slew : '0};
    frac_sum = $signed({2'b00, base.code_frac}) + (slew_on ? (PhaseW + 2)'(slew_q.code_slew) : '0);
  end

  kg_nco_state_t s1_state;
  logic s1_carr_carry;
  logic s1_carr_neg;
  logic s1_fwd;
  logic s1_back;
  logic s1_chip_last;
  logic s1_chip_zero;
  logic signed [SecW-1:0] s1_sec_slew;
  logic s1_load;
  logic s1_stepped;
  logic [TickW-1:0] s1_tick;

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      s1_state <= base;
      s1_state.carr_phase <= carr_lo_sum[PhaseW-1:0];
      s1_state.code_frac <= frac_sum[PhaseW-1:0];
      s1_carr_carry <= carr_lo_sum[PhaseW];
      s1_carr_neg <= slew_on && slew_q.carr_slew[PhaseW-1];
      s1_fwd <= !frac_sum[PhaseW+1] && frac_sum[PhaseW];
      s1_back <= frac_sum[PhaseW+1];
      s1_chip_last <= (base.code_chip >= code_last);
      s1_chip_zero <= (base.code_chip == '0);
      s1_sec_slew <= slew_on ? slew_q.sec_slew : '0;
      s1_load <= dec_load;
      s1_stepped <= adv_stepped && !dec_load;
      s1_tick <= dec_tick;
    end
  end

  // Slot registers that commands change directly
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      gen <= '0;
      first_q <= 1'b0;
    end else begin
      if (stage[1]) begin
        // A stop retires the generation too, so a load made before it is stale
        if (dec_stop) begin
          active <= 1'b0;
          if (active) gen <= gen + 1'b1;
        end else if (dec_load) begin
          active <= 1'b1;
          gen <= gen + 1'b1;
          first_q <= 1'b1;
        end
      end
      if (stage[4] && u_active && epoch_next) begin
        first_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // c2: apply, high halves and epoch crossings of a code slew
  // ---------------------------------------------------------------------------

  logic [SecW-1:0] sec_fwd;
  logic [SecW-1:0] sec_back;
  logic period_fwd;
  logic period_back;
  logic [SecW-1:0] s2_sec;
  logic signed [SecW-1:0] s2_sec_slew;

  always_comb begin
    if ((sec_len == '0) || ((s1_state.code_sec + 1'b1) >= sec_len)) begin
      sec_fwd = '0;
      period_fwd = 1'b1;
    end else begin
      sec_fwd = s1_state.code_sec + 1'b1;
      period_fwd = 1'b0;
    end
    if (sec_len == '0) begin
      sec_back = '0;
      period_back = 1'b1;
    end else if (s1_state.code_sec == '0) begin
      sec_back = sec_len - 1'b1;
      period_back = 1'b1;
    end else begin
      sec_back = s1_state.code_sec - 1'b1;
      period_back = 1'b0;
    end
  end

  logic [1:0] chip_move;

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      u_q <= s1_state;
      u_q.carr_cycles <= s1_state.carr_cycles + (s1_carr_neg ? -32'sd1 : 32'sd0)
                           + 32'(s1_carr_carry);
      s2_sec <= s1_state.code_sec;
      if (s1_fwd) begin
        if (s1_chip_last) begin
          u_q.code_chip <= '0;
          s2_sec <= sec_fwd;
          u_q.code_period <= s1_state.code_period + PeriodW'(period_fwd);
        end else begin
          u_q.code_chip <= s1_state.code_chip + 1'b1;
        end
      end else if (s1_back) begin
        if (s1_chip_zero) begin
          u_q.code_chip <= code_last;
          s2_sec <= sec_back;
          u_q.code_period <= s1_state.code_period - PeriodW'(period_back);
        end else begin
          u_q.code_chip <= s1_state.code_chip - 1'b1;
        end
      end
      s2_sec_slew <= s1_sec_slew;
      u_tick <= s1_tick;
      u_restart <= s1_load;
      u_first <= first_q;
      u_gen <= gen;
      u_noise <= noise_q[NoiseLfsrW-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_active <= 1'b0;
    end else if (stage[2]) begin
      u_active <= active;
    end
  end

  // Code slot moves with the chip index: the last advance plus this slew
  always_comb begin
    chip_move = 2'(s1_stepped) + (s1_fwd ? 2'd1 : 2'd0) - (s1_back ? 2'd1 : 2'd0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_step <= 1'b0;
      code_step_back <= 1'b0;
      code_load <= 1'b0;
    end else begin
      code_step <= stage[2] && !s1_load && (chip_move == 2'd1 || chip_move == 2'd2);
      code_step_back <= stage[2] && !s1_load && (chip_move == 2'd3);
      code_load <= stage[2] && s1_load;
    end
  end

  // ---------------------------------------------------------------------------
  // c3: secondary slew modulo the secondary length, advance low halves
  // ---------------------------------------------------------------------------

  localparam int unsigned SecSumW = SecW + 4;

  logic signed [SecSumW-1:0] sec_sum;
  logic signed [SecSumW-1:0] sec_len_x;
  logic signed [SecSumW-1:0] sec_len_x2;
  logic signed [SecSumW-1:0] sec_len_x3;
  logic signed [SecSumW-1:0] sec_try[7];
  logic [SecW-1:0] sec_slewed;

  // Candidates for -3 to +3 secondary periods, checked in parallel
  always_comb begin
    sec_len_x = SecSumW'(sec_len);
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
    if (sec_len != '0) begin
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

  assign adv_carr_sum = {1'b0, u_state.carr_phase} + {1'b0, u_state.carr_rate};
  assign adv_frac_sum = {1'b0, u_state.code_frac} + {1'b0, u_state.code_rate};

  always_ff @(posedge clk) begin
    if (stage[3]) begin
      u_sec_q <= sec_slewed;
      s3_carr_lo <= adv_carr_sum[PhaseW-1:0];
      s3_frac <= adv_frac_sum[PhaseW-1:0];
      s3_carr_carry <= adv_carr_sum[PhaseW];
      s3_frac_carry <= adv_frac_sum[PhaseW];
    end
  end

  // ---------------------------------------------------------------------------
  // c4: advance high halves, chip, epoch and secondary counts
  // ---------------------------------------------------------------------------

  logic [SecW-1:0] adv_sec;
  logic adv_period;

  always_comb begin
    epoch_next = s3_frac_carry && (u_state.code_chip >= code_last);
    if ((sec_len == '0) || ((u_state.code_sec + 1'b1) >= sec_len)) begin
      adv_sec = '0;
      adv_period = 1'b1;
    end else begin
      adv_sec = u_state.code_sec + 1'b1;
      adv_period = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage[4]) begin
      adv_state <= u_state;
      if (u_active) begin
        adv_state.carr_phase <= s3_carr_lo;
        adv_state.carr_cycles <= u_state.carr_cycles
                               + (u_state.carr_rate[RateW-1] ? -32'sd1 : 32'sd0)
                               + 32'(s3_carr_carry);
        adv_state.code_frac <= s3_frac;
        if (s3_frac_carry) begin
          if (epoch_next) begin
            adv_state.code_chip <= '0;
            adv_state.code_sec <= adv_sec;
            adv_state.code_period <= u_state.code_period + PeriodW'(adv_period);
          end else begin
            adv_state.code_chip <= u_state.code_chip + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_stepped <= 1'b0;
      epoch_end <= 1'b0;
      u_ready <= 1'b0;
    end else begin
      u_ready <= stage[3];
      if (stage[4]) begin
        adv_stepped <= u_active && s3_frac_carry;
        epoch_end   <= u_active && epoch_next;
      end
    end
  end

  // Noise sequence, one step per processed sample
  always_ff @(posedge clk) begin
    if (stage[1] && dec_load) begin
      noise_q <= NoiseSeed;
    end else if (stage[4] && u_active) begin
      noise_q <= {noise_q[NoiseLfsrW-2:0], noise_q[NoiseLfsrW-1] ^ noise_q[NoiseLfsrW-2]};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_one_move :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {code_step, code_step_back, code_load}
  ));
  a_move_in_c3 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (code_step || code_step_back || code_load) |-> stage[3]);
  a_single_chip :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage[2] && !s1_load |-> !(s1_stepped && s1_fwd));

endmodule
