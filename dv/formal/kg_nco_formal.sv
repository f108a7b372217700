// Proof harness of kg_nco with one slot: pending commands against the
// meeting rules, and each used state against the one before it advanced by
// its own rates. Every property is a named wire, asserted below for
// simulation and added by the proof script, because the proof reads kg_nco
// without its own assertions.
module kg_nco_formal
  import kg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sample_valid,
    input logic        [     3:0] tick_gap,
    input kg_band_e               band,
    input logic        [SecW-1:0] sec_len,
    input logic                   cmd_valid,
    input kg_nco_cmd_t            cmd,
    input logic                   prep_done
);

  localparam int unsigned CarrW = 2 * PhaseW;

  logic [1:0] phase;
  logic [TickW-1:0] sample_tick;

  logic cmd_accept;
  kg_nco_state_t u_state;
  logic [TickW-1:0] u_tick;
  logic u_active;
  logic [GenW-1:0] u_gen;
  logic u_first;
  logic u_restart;
  logic u_noise;
  logic u_ready;
  logic epoch_end;
  logic active;
  logic [GenW-1:0] gen;
  logic code_step;
  logic code_step_back;
  logic code_load;
  logic prep_valid;
  logic [ChipW-1:0] prep_chip;
  logic [CodeOverW-1:0] prep_over;
  logic [SecW-1:0] prep_sec;
  logic [2:0] late_count;
  logic [2:0] stale_count;

  // One slot, so the shared datapath serves it in phase 0 of every tick
  kg_code_cfg_t code_slots[1];
  kg_code_cfg_t prep_code_slots[1];
  kg_tap_set_e tap_set_slots[1];
  logic tap_copy;
  kg_nco_state_t u_state_slots[1];
  logic [TickW-1:0] u_tick_slots[1];
  logic [GenW-1:0] u_gen_slots[1];
  logic [GenW-1:0] gen_slots[1];
  logic [ChipW-1:0] prep_chip_slots[1];
  logic [CodeOverW-1:0] prep_over_slots[1];
  logic [SecW-1:0] prep_sec_slots[1];

  assign u_state = u_state_slots[0];
  assign u_tick = u_tick_slots[0];
  assign u_gen = u_gen_slots[0];
  assign gen = gen_slots[0];
  assign prep_chip = prep_chip_slots[0];
  assign prep_over = prep_over_slots[0];
  assign prep_sec = prep_sec_slots[0];

  kg_nco #(
      .Slots(1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick_phase    (phase),
      .sample_valid  (sample_valid),
      .sample_tick   (sample_tick),
      .cmd_valid     (cmd_valid),
      .cmd           (cmd),
      .cmd_accept    (cmd_accept),
      .u_state       (u_state_slots),
      .u_tick        (u_tick_slots),
      .u_active      (u_active),
      .u_gen         (u_gen_slots),
      .u_first       (u_first),
      .u_restart     (u_restart),
      .u_noise       (u_noise),
      .u_ready       (u_ready),
      .epoch_end     (epoch_end),
      .active        (active),
      .gen           (gen_slots),
      .code          (code_slots),
      .prep_code     (prep_code_slots),
      .tap_set       (tap_set_slots),
      .tap_copy      (tap_copy),
      .code_step     (code_step),
      .code_step_back(code_step_back),
      .code_load     (code_load),
      .prep_valid    (prep_valid),
      .prep_chip     (prep_chip_slots),
      .prep_over     (prep_over_slots),
      .prep_sec      (prep_sec_slots),
      .prep_done     (prep_done),
      .late_count    (late_count),
      .stale_count   (stale_count)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  (* keep *) logic q_reset_first;
  assign q_reset_first = !first || !rst_n;
  m_reset_first :
  assume property (@(posedge clk) q_reset_first);

  // Tick phase and sample ticks, up to 15 ticks without a sample between two.
  // Both start anywhere, so the tick can wrap.
  logic go;
  assign go = sample_valid && (phase == 2'd0);

  always_ff @(posedge clk) begin
    phase <= phase + 2'd1;
    if (go) sample_tick <= sample_tick + TickW'(1) + TickW'(tick_gap);
  end

  // Secondary slews below three secondary lengths, which the specification
  // reduces exactly
  function automatic logic sec_slew_legal(input logic signed [SecW-1:0] slew);
    logic signed [SecW+2:0] magnitude;
    magnitude = (slew < 0) ? -(SecW + 3)'(slew) : (SecW + 3)'(slew);
    sec_slew_legal = sec_len == '0 || magnitude < 3 * (SecW + 3)'(sec_len);
  endfunction

  // Configuration fixed for the run, and loads (with any chip and secondary
  // index) with the run's band and secondary length as their code fields. The
  // proof leaves tap-set commands out, which the engine cases and the
  // assertions of kg_nco_tapset cover.
  kg_band_e band_q;
  logic [SecW-1:0] sec_len_q;
  always_ff @(posedge clk) begin
    band_q <= band;
    sec_len_q <= sec_len;
  end
  (* keep *)logic q_config_fixed;
  (* keep *)logic q_load_legal;
  (* keep *)logic q_slew_legal;
  assign q_config_fixed = first || (band == band_q && sec_len == sec_len_q);
  assign q_load_legal = !cmd_valid || cmd.op != CmdTapSet && (!(cmd.op == CmdLoad || cmd.op == CmdStart)
      || (cmd.code.band == band && cmd.code.sec_len_pilot == sec_len));
  assign q_slew_legal = !cmd_valid || cmd.op != CmdSlew || sec_slew_legal(cmd.sec_slew);
  m_config_fixed :
  assume property (@(posedge clk) q_config_fixed);
  m_load_legal :
  assume property (@(posedge clk) q_load_legal);
  m_slew_legal :
  assume property (@(posedge clk) q_slew_legal);

  logic [ChipW-1:0] code_last;
  assign code_last = (band == BandE1) ? ChipW'(E1CodeLen - 1) : ChipW'(E5CodeLen - 1);

  // Landing rules
  logic take;
  logic land_rate, land_slew, land_load, land_stop, land_stale;
  logic [3:1] land_load_d;
  logic exp_active;
  logic [GenW-1:0] exp_gen;

  logic s_rate_valid, s_slew_valid, s_load_valid, s_stop_valid;
  logic s_load_ready, s_load_armed, s_load_reached;
  logic [TickW-1:0] s_rate_tick, s_slew_tick, s_load_tick, s_stop_tick;
  logic [GenW-1:0] s_rate_gen, s_slew_gen, s_load_gen;
  logic s_load_start;
  logic signed [RateW-1:0] s_carr_rate;
  logic [RateW-1:0] s_code_rate;
  logic signed [PhaseW-1:0] s_carr_slew;
  logic signed [PhaseW-1:0] s_code_slew;
  logic signed [SecW-1:0] s_sec_slew;
  kg_nco_state_t s_load_nco;

  assign take = cmd_valid && cmd_accept;
  assign land_rate = take && cmd.op == CmdRate && exp_active && cmd.gen == exp_gen;
  assign land_slew = take && cmd.op == CmdSlew && exp_active && cmd.gen == exp_gen;
  assign land_load = take && (cmd.op == CmdStart || (cmd.op == CmdLoad && cmd.gen == exp_gen
      && !(s_load_valid && s_load_start)));
  assign land_stop = take && cmd.op == CmdStop;
  assign land_stale = take && !land_rate && !land_slew && !land_load && !land_stop;

  // Decision at the sample
  logic due_stop, reach_load, due_load, due_rate, due_slew;
  logic load_ok, rate_ok, slew_ok;
  logic apply_stop, apply_load, apply_rate, apply_slew;
  logic [1:0] stale_now, late_now;

  always_comb begin
    due_stop = s_stop_valid && kg_tick_reached(sample_tick, s_stop_tick);
    reach_load = s_load_reached || kg_tick_reached(sample_tick, s_load_tick);
    due_load = s_load_valid && s_load_ready && reach_load;
    due_rate = s_rate_valid && kg_tick_reached(sample_tick, s_rate_tick);
    due_slew = s_slew_valid && kg_tick_reached(sample_tick, s_slew_tick);
    load_ok = s_load_start || s_load_gen == exp_gen;
    rate_ok = exp_active && s_rate_gen == exp_gen;
    slew_ok = exp_active && s_slew_gen == exp_gen;
    apply_stop = due_stop;
    apply_load = !due_stop && due_load && load_ok;
    apply_rate = !due_stop && !apply_load && due_rate && rate_ok;
    apply_slew = !due_stop && !apply_load && due_slew && slew_ok;
    stale_now = 2'(!due_stop && due_load && !load_ok) + 2'(!due_stop && !apply_load && due_rate && !rate_ok)
        + 2'(!due_stop && !apply_load && due_slew && !slew_ok);
    late_now = 2'(apply_stop && s_stop_tick != sample_tick) + 2'(apply_load && s_load_tick != sample_tick)
        + 2'(apply_rate && s_rate_tick != sample_tick) + 2'(apply_slew && s_slew_tick != sample_tick);
  end

  // Shadow pending registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_rate_valid <= 1'b0;
      s_slew_valid <= 1'b0;
      s_load_valid <= 1'b0;
      s_stop_valid <= 1'b0;
      s_load_ready <= 1'b0;
      s_load_armed <= 1'b0;
      s_load_reached <= 1'b0;
      land_load_d <= '0;
    end else begin
      land_load_d <= {land_load_d[2:1], land_load};
      if (go && due_stop) begin
        s_rate_valid   <= 1'b0;
        s_slew_valid   <= 1'b0;
        s_load_valid   <= 1'b0;
        s_stop_valid   <= 1'b0;
        s_load_reached <= 1'b0;
      end else if (go) begin
        if (due_load) s_load_valid <= 1'b0;
        if (due_rate) s_rate_valid <= 1'b0;
        if (due_slew) s_slew_valid <= 1'b0;
        // A load that has reached its tick stays due until it is taken
        if (s_load_valid && reach_load) s_load_reached <= 1'b1;
      end

      // Preparation counts from the cycle after prep_valid, three cycles
      // after the landing
      if (land_load) begin
        s_load_ready   <= 1'b0;
        s_load_armed   <= 1'b0;
        s_load_reached <= 1'b0;
      end else if (land_load_d[3]) begin
        s_load_armed <= 1'b1;
      end else if (s_load_armed && prep_done) begin
        s_load_ready <= 1'b1;
      end

      if (land_rate) begin
        s_rate_valid <= 1'b1;
        s_rate_tick  <= cmd.apply_tick;
        s_rate_gen   <= cmd.gen;
        s_carr_rate  <= cmd.carr_rate;
        s_code_rate  <= cmd.code_rate;
      end
      if (land_slew) begin
        s_slew_valid <= 1'b1;
        s_slew_tick  <= cmd.apply_tick;
        s_slew_gen   <= cmd.gen;
        s_carr_slew  <= cmd.carr_slew;
        s_code_slew  <= cmd.code_slew;
        s_sec_slew   <= cmd.sec_slew;
      end
      if (land_load) begin
        s_load_valid <= 1'b1;
        s_load_tick  <= cmd.apply_tick;
        s_load_gen   <= cmd.gen;
        s_load_start <= (cmd.op == CmdStart);
        s_load_nco   <= cmd.nco;
      end
      if (land_stop) begin
        s_stop_valid <= 1'b1;
        s_stop_tick  <= cmd.apply_tick;
      end
    end
  end

  // Outcome of each sample, held until its used state is complete in c4
  logic [3:0] go_delay;
  logic d_stop, d_load, d_rate, d_slew, d_active;
  logic [GenW-1:0] d_gen;
  logic [TickW-1:0] d_tick;
  logic signed [RateW-1:0] d_carr_rate;
  logic [RateW-1:0] d_code_rate;
  logic signed [PhaseW-1:0] d_carr_slew;
  logic signed [PhaseW-1:0] d_code_slew;
  logic signed [SecW-1:0] d_sec_slew;
  kg_nco_state_t d_load_nco;
  logic [1:0] stale_expected;
  logic [1:0] late_expected;
  logic [1:0] stale_counted;
  logic [1:0] late_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_delay <= '0;
      exp_active <= 1'b0;
      exp_gen <= '0;
      stale_expected <= '0;
      late_expected <= '0;
      stale_counted <= '0;
      late_counted <= '0;
    end else begin
      go_delay <= {go_delay[2:0], go};
      stale_expected <= (go ? stale_now : 2'd0) + 2'(land_stale);
      late_expected <= go ? late_now : 2'd0;
      stale_counted <= stale_expected;
      late_counted <= late_expected;
      if (go_delay[0]) begin
        exp_active <= d_active;
        exp_gen <= d_gen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      d_stop <= apply_stop;
      d_load <= apply_load;
      d_rate <= apply_rate;
      d_slew <= apply_slew;
      d_active <= apply_stop ? 1'b0 : (apply_load ? 1'b1 : exp_active);
      d_gen <= ((apply_stop && exp_active) || apply_load) ? exp_gen + 1'b1 : exp_gen;
      d_carr_rate <= s_carr_rate;
      d_code_rate <= s_code_rate;
      d_carr_slew <= s_carr_slew;
      d_code_slew <= s_code_slew;
      d_sec_slew <= s_sec_slew;
      d_load_nco <= s_load_nco;
      d_tick <= sample_tick;
    end
  end

  // The previous used state, from the first load after reset on. Before it
  // the state is data left from before the reset, which no sample uses.
  logic prev_known;
  logic prev_active;
  kg_nco_state_t prev;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_known <= 1'b0;
    end else if (go_delay[3] && d_load) begin
      prev_known <= 1'b1;
    end
  end
  always_ff @(posedge clk) begin
    if (go_delay[3]) begin
      prev <= u_state;
      prev_active <= u_active;
    end
  end

  // The advance of the previous used state: carrier phase plus the
  // sign-extended rate, code fraction plus rate with its carry into the chip
  logic [CarrW-1:0] carr_prev, carr_used, carr_advanced, carr_expected;
  logic [PhaseW:0] frac_sum;
  logic epoch;
  logic sec_wrap;
  logic [ChipW-1:0] chip_expected;
  logic [SecW-1:0] sec_expected;
  logic [PeriodW-1:0] period_expected;

  always_comb begin
    carr_prev = {prev.carr_cycles, prev.carr_phase};
    carr_used = {u_state.carr_cycles, u_state.carr_phase};
    carr_advanced = carr_prev + (prev_active ? CarrW'(prev.carr_rate) : '0);
    carr_expected = carr_advanced + (d_slew ? CarrW'(d_carr_slew) : '0);
    frac_sum = {1'b0, prev.code_frac} + (prev_active ? {1'b0, prev.code_rate} : '0);
    epoch = frac_sum[PhaseW] && prev.code_chip >= code_last;
    sec_wrap = sec_len == '0 || {1'b0, prev.code_sec} + 1'b1 >= {1'b0, sec_len};
    chip_expected = epoch ? '0 : prev.code_chip + ChipW'(frac_sum[PhaseW]);
    sec_expected = (epoch && sec_wrap) ? '0 : (epoch ? prev.code_sec + 1'b1 : prev.code_sec);
    period_expected = prev.code_period + PeriodW'(epoch && sec_wrap);
  end

  // The slew of the sample: the code slew moves the chip index at most one
  // step either way, across the epoch boundary with the secondary index and
  // period count, then the secondary slew is added modulo the length
  logic signed [PhaseW+1:0] slew_sum;
  logic slew_forward, slew_back;
  logic [ChipW-1:0] chip_slewed;
  logic [SecW-1:0] sec_moved;
  logic [SecW-1:0] sec_slewed;
  logic [PeriodW-1:0] period_slewed;
  logic signed [SecW+3:0] sec_total;

  always_comb begin
    slew_sum = $signed({2'b00, frac_sum[PhaseW-1:0]}) + (PhaseW + 2)'(d_code_slew);
    slew_forward = !slew_sum[PhaseW+1] && slew_sum[PhaseW];
    slew_back = slew_sum[PhaseW+1];
    chip_slewed = chip_expected;
    sec_moved = sec_expected;
    period_slewed = period_expected;
    if (slew_forward) begin
      if (chip_expected >= code_last) begin
        chip_slewed = '0;
        if (sec_len == '0 || {1'b0, sec_expected} + 1'b1 >= {1'b0, sec_len}) begin
          sec_moved = '0;
          period_slewed = period_expected + 1'b1;
        end else begin
          sec_moved = sec_expected + 1'b1;
        end
      end else begin
        chip_slewed = chip_expected + 1'b1;
      end
    end else if (slew_back) begin
      if (chip_expected == '0) begin
        chip_slewed = code_last;
        if (sec_len == '0) begin
          sec_moved = '0;
          period_slewed = period_expected - 1'b1;
        end else if (sec_expected == '0) begin
          sec_moved = sec_len - 1'b1;
          period_slewed = period_expected - 1'b1;
        end else begin
          sec_moved = sec_expected - 1'b1;
        end
      end else begin
        chip_slewed = chip_expected - 1'b1;
      end
    end
    sec_total  = $signed({4'b0000, sec_moved}) + (SecW + 4)'(d_sec_slew);
    sec_slewed = sec_moved;
    if (sec_len != '0) begin
      for (int k = -3; k <= 3; k++) begin
        if (sec_total + k * $signed(
                {4'b0000, sec_len}
            ) >= 0 && sec_total + k * $signed(
                {4'b0000, sec_len}
            ) < $signed(
                {4'b0000, sec_len}
            )) begin
          sec_slewed = SecW'(sec_total + k * $signed({4'b0000, sec_len}));
        end
      end
    end
  end

  logic check;
  logic check_advance;
  assign check = go_delay[3];
  assign check_advance = go_delay[3] && prev_known && !d_load;

  // Landing in c2 and c3, loads in c3 only, and prep_valid three cycles
  // later with the chip index reduced modulo the code length
  (* keep *) logic p_accept_cycle;
  (* keep *) logic p_prep;
  logic [ChipW+CodeOverW-1:0] code_len;
  assign code_len = (band == BandE1) ? (ChipW + CodeOverW)'(E1CodeLen) : (ChipW + CodeOverW)'(E5CodeLen);
  assign p_accept_cycle = cmd_accept == (cmd_valid && ((cmd.op == CmdLoad || cmd.op == CmdStart) ? phase == 2'd3
                                                                                                 : phase[1]));
  assign p_prep = prep_valid == land_load_d[3] && (!prep_valid
      || ((ChipW + CodeOverW)'(prep_chip) < code_len && (ChipW + CodeOverW)'(prep_over) * code_len
      + (ChipW + CodeOverW)'(prep_chip) == (ChipW + CodeOverW)'(s_load_nco.code_chip)
      && prep_sec == s_load_nco.code_sec));

  // Slot state and events
  (* keep *)logic p_active;
  (* keep *)logic p_gen;
  (* keep *)logic p_stale_count;
  (* keep *)logic p_late_count;
  (* keep *)logic p_used_ready;
  assign p_active = active == exp_active;
  assign p_gen = gen == exp_gen;
  assign p_stale_count = stale_count == 3'(stale_counted);
  assign p_late_count = late_count == 3'(late_counted);
  assign p_used_ready = u_ready == go_delay[3];

  // Meeting rules at the sample: a stop wins its tick, a load discards a
  // rate or slew of its tick, a stale command never applies
  (* keep *)logic p_stop_wins;
  (* keep *)logic p_load_wins;
  (* keep *)logic p_used_restart;
  (* keep *)logic p_used_active;
  (* keep *)logic p_used_gen;
  (* keep *)logic p_used_tick;
  (* keep *)logic p_used_rates;
  assign p_stop_wins = !(check && d_stop) || (!u_restart && !u_active && !d_rate && !d_slew);
  assign p_load_wins = !(check && d_load) || (u_restart && u_active
      && u_state.carr_rate == d_load_nco.carr_rate && u_state.code_rate == d_load_nco.code_rate);
  assign p_used_restart = !check || u_restart == d_load;
  assign p_used_active = !check || u_active == d_active;
  assign p_used_gen = !check || u_gen == d_gen;
  assign p_used_tick = !check || u_tick == d_tick;
  assign p_used_rates = !check_advance || (u_state.carr_rate == (d_rate ? d_carr_rate : prev.carr_rate)
      && u_state.code_rate == (d_rate ? d_code_rate : prev.code_rate));

  // Phase accumulation: the previous phase plus the previous rate, and the
  // new rate only from the sample at which it applies
  (* keep *)logic p_load_state;
  (* keep *)logic p_carrier_phase;
  (* keep *)logic p_code_phase;
  assign p_load_state = !(check && d_load) || u_state == d_load_nco;
  assign p_carrier_phase = !check_advance || carr_used == carr_expected;
  assign p_code_phase = !check_advance || (d_slew ? (u_state.code_frac == slew_sum[PhaseW-1:0]
      && u_state.code_chip == chip_slewed && u_state.code_sec == sec_slewed
      && u_state.code_period == period_slewed) : (u_state.code_frac == frac_sum[PhaseW-1:0]
      && u_state.code_chip == chip_expected && u_state.code_sec == sec_expected
      && u_state.code_period == period_expected));

  // Code slot moves in c3: a load, or a step for the advance carry or a
  // slew forward and a step back for a slew back, both together when an
  // advance carry meets a slew back. A carry with a slew forward breaks the
  // specification's one-chip limit and is left out.
  logic move_step;
  logic move_back;
  logic move_known;
  assign move_step = (prev_active && frac_sum[PhaseW]) || (d_slew && slew_forward);
  assign move_back = d_slew && slew_back;
  assign move_known = go_delay[2] && (d_load || (prev_known
      && !(prev_active && frac_sum[PhaseW] && d_slew && slew_forward)));

  (* keep *)logic p_code_move;
  (* keep *)logic p_epoch_end;
  assign p_code_move = (go_delay[2] || !(code_step || code_step_back || code_load)) && (!move_known
      || (code_load == d_load && code_step == (!d_load && move_step)
          && code_step_back == (!d_load && move_back)));
  assign p_epoch_end = !prev_known || epoch_end == (prev_active && epoch);

  a_code_move :
  assert property (@(posedge clk) disable iff (!rst_n) p_code_move);
  a_epoch_end :
  assert property (@(posedge clk) disable iff (!rst_n) p_epoch_end);

  a_accept_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) p_accept_cycle);
  a_prep :
  assert property (@(posedge clk) disable iff (!rst_n) p_prep);
  a_active :
  assert property (@(posedge clk) disable iff (!rst_n) p_active);
  a_gen :
  assert property (@(posedge clk) disable iff (!rst_n) p_gen);
  a_stale_count :
  assert property (@(posedge clk) disable iff (!rst_n) p_stale_count);
  a_late_count :
  assert property (@(posedge clk) disable iff (!rst_n) p_late_count);
  a_used_ready :
  assert property (@(posedge clk) disable iff (!rst_n) p_used_ready);
  a_stop_wins :
  assert property (@(posedge clk) disable iff (!rst_n) p_stop_wins);
  a_load_wins :
  assert property (@(posedge clk) disable iff (!rst_n) p_load_wins);
  a_used_restart :
  assert property (@(posedge clk) disable iff (!rst_n) p_used_restart);
  a_used_active :
  assert property (@(posedge clk) disable iff (!rst_n) p_used_active);
  a_used_gen :
  assert property (@(posedge clk) disable iff (!rst_n) p_used_gen);
  a_used_tick :
  assert property (@(posedge clk) disable iff (!rst_n) p_used_tick);
  a_used_rates :
  assert property (@(posedge clk) disable iff (!rst_n) p_used_rates);
  a_load_state :
  assert property (@(posedge clk) disable iff (!rst_n) p_load_state);
  a_carrier_phase :
  assert property (@(posedge clk) disable iff (!rst_n) p_carrier_phase);
  a_code_phase :
  assert property (@(posedge clk) disable iff (!rst_n) p_code_phase);

  // Helper invariants for the induction, on kg_nco's own registers: the
  // stage strobes, the pending registers equal to the shadow ones, and the
  // advanced state equal to the last used state advanced
  (* keep *)logic h_stage;
  (* keep *)logic h_pending;
  (* keep *)logic h_load_ready;
  (* keep *)logic h_advanced;
  (* keep *)logic h_code;
  assign h_stage = dut.stage == go_delay;
  assign h_code = !dut.u_tapset.armed[0]
      && ((dut.code[0].band == band && dut.code[0].sec_len_pilot == sec_len)
      || (dut.code[0].sec_len_pilot == '0 && !(dut.active[0] || dut.u_active[0]
      || (prev_known && prev_active))))
      && (!dut.dec_load || (dut.load_q[0].code.band == band
                            && dut.load_q[0].code.sec_len_pilot == sec_len));
  assign h_pending = dut.rate_valid[0] == s_rate_valid && dut.slew_valid[0] == s_slew_valid
      && dut.load_valid[0] == s_load_valid && dut.stop_valid[0] == s_stop_valid
      && (!s_rate_valid || (dut.rate_q[0].tick == s_rate_tick && dut.rate_q[0].gen == s_rate_gen
                            && dut.rate_q[0].carr_rate == s_carr_rate && dut.rate_q[0].code_rate == s_code_rate))
      && (!s_slew_valid || (dut.slew_q[0].tick == s_slew_tick && dut.slew_q[0].gen == s_slew_gen
                            && dut.slew_q[0].carr_slew == s_carr_slew && dut.slew_q[0].code_slew == s_code_slew
                            && dut.slew_q[0].sec_slew == s_sec_slew))
      && (!s_load_valid || (dut.load_q[0].tick == s_load_tick && dut.load_q[0].gen == s_load_gen
                            && dut.load_q[0].start == s_load_start && dut.load_q[0].nco == s_load_nco))
      && (!s_stop_valid || dut.stop_tick[0] == s_stop_tick)
      && (!s_load_valid || (dut.load_q[0].code.band == band
                            && dut.load_q[0].code.sec_len_pilot == sec_len))
      && (!s_slew_valid || sec_slew_legal(
      s_sec_slew
  ));
  assign h_load_ready = (!s_load_valid || (dut.load_ready[0] == s_load_ready
      && dut.load_reached[0] == s_load_reached && ((|land_load_d) || s_load_armed)))
      && dut.prep_pipe_valid == land_load_d[2:1]
      && (!land_load_d[1] || (dut.prep_pipe[1].chip == s_load_nco.code_chip && dut.prep_pipe[1].over == '0
                              && dut.prep_pipe[1].e1 == (band == BandE1)))
      && (!land_load_d[2] || ((ChipW + CodeOverW)'(dut.prep_pipe[2].chip) < 2 * code_len
                              && (ChipW + CodeOverW)'(dut.prep_pipe[2].over) * code_len
                              + (ChipW + CodeOverW)'(dut.prep_pipe[2].chip)
                              == (ChipW + CodeOverW)'(s_load_nco.code_chip)
                              && dut.prep_pipe[2].e1 == (band == BandE1)));
  assign h_advanced = !prev_known || (dut.adv_state[0].carr_phase == carr_advanced[PhaseW-1:0]
      && dut.adv_state[0].carr_cycles == carr_advanced[CarrW-1:PhaseW]
      && dut.adv_state[0].code_frac == frac_sum[PhaseW-1:0] && dut.adv_state[0].code_chip == chip_expected
      && dut.adv_state[0].code_sec == sec_expected && dut.adv_state[0].code_period == period_expected
      && (go_delay[2] || go_delay[3] || (dut.u_q[0].carr_rate == prev.carr_rate
      && dut.u_q[0].code_rate == prev.code_rate))
      && dut.adv_stepped[0] == (prev_active && frac_sum[PhaseW]));

  a_stage :
  assert property (@(posedge clk) disable iff (!rst_n) h_stage);
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) h_pending);
  a_load_ready :
  assert property (@(posedge clk) disable iff (!rst_n) h_load_ready);
  a_advanced :
  assert property (@(posedge clk) disable iff (!rst_n) h_advanced);
  a_code :
  assert property (@(posedge clk) disable iff (!rst_n) h_code);

endmodule
