// Job sequencer. It takes one job at a time from the queue, ties the
// decimated sample count to receiver time, runs the search dwells (cold
// batches and Doppler groups, or the aided window), forms the CFAR threshold
// after each dwell's last write, decides, runs the M-of-N verification dwells
// around the detected cell, reports the result and, for a verified job with
// load set, sends the channel load. Set-up arithmetic takes one adder per
// state, because none of it limits throughput.
module kg_acq_ctrl
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter int unsigned NumLanes = 256,
    localparam int unsigned LaneW = $clog2(NumLanes),
    localparam int unsigned CellAddrW = LaneW + SlotW,
    localparam int unsigned SumW = CellW + CellAddrW
) (
    input logic clk,
    input logic rst_n,

    input kg_word_t                param       [AcqParamWords],
    input logic     [   TickW-1:0] time_now,
    input logic                    sample_valid,
    input logic     [QuarterW-1:0] sample_count,

    input  kg_acq_job_t job,
    input  logic        job_valid,
    output logic        job_ready,

    output logic                      dwell_start,
    output dwell_cfg_t                dwell_cfg,
    output logic       [QuarterW-1:0] dwell_base_quarter,
    input  logic                      dwell_done,

    input logic [ SumW-1:0] stat_sum,
    input logic [CellW-1:0] stat_max,
    input logic [LaneW-1:0] stat_max_lane,
    input logic [SlotW-1:0] stat_max_slot,
    input logic [CellW-1:0] stat_window  [WindowLen],

    output kg_acq_result_t result,
    output logic           result_valid,
    output kg_nco_cmd_t    cmd,
    output logic           cmd_valid,
    input  logic           cmd_ready,
    output logic           load_dropped,

    output logic                busy,
    output logic [         7:0] job_id,
    output logic [QuarterW-1:0] count_offset,
    output logic [        31:0] last_threshold,
    output logic [   CellW-1:0] last_mean,
    output logic [        31:0] decim_code_rate
);

  localparam int unsigned CentreLane = NumLanes / 2;
  localparam int unsigned CentreSlot = NumSlots / 2;
  localparam int unsigned ElapsedW = 16;
  localparam logic [16:0] QuarterMod = 17'(QuarterChips);
  localparam logic [16:0] HalfMod = 17'(HalfChips);
  localparam logic [16:0] ChipMod = 17'(E1CodeLen);

  typedef enum logic [4:0] {
    StIdle,
    StSnap,
    StTickMod,
    StTickScale,
    StOffsetSum,
    StOffset,
    StPlan,
    StPlanBase,
    StPlanReduce,
    StStart,
    StDwell,
    StThreshold,
    StDecide,
    StScan,
    StCandidate,
    StNext,
    StVerifyPlan,
    StResult,
    StRateAid,
    StCodeRate,
    StLoadSnap,
    StLoadScale,
    StLoadPos,
    StLoadChip,
    StCmd
  } state_e;

  typedef enum logic [1:0] {
    PhaseCold,
    PhaseAided,
    PhaseVerify
  } phase_e;

  state_e state;
  phase_e phase;
  kg_acq_job_t job_reg;
  logic unused_scale_busy;
  logic unused_thr_busy;
  logic unused_load_busy;
  logic unused_job_fields;

  // Time-base link
  logic [TickW-1:0] time_now_q;
  logic [TickW-1:0] sample_tick;
  logic [QuarterW-1:0] snap_count;
  logic mod_start;
  logic mod_done;
  logic [TickModW-1:0] tick_mod;
  logic scale_start;
  logic scale_done;
  logic [TickModW+QuarterPerTickShift-1:0] scale_product;
  logic [16:0] offset_sum;

  // Search plan
  logic [15:0] batches;
  logic [15:0] batch;
  logic [1:0] group;
  logic [HalfChipW-1:0] plan_half_chip;
  logic signed [31:0] plan_rate;
  logic signed [31:0] plan_step;
  logic [HalfChipW-1:0] lane0_half_chip;
  logic [16:0] base_sum;
  logic [QuarterW-1:0] base_quarter;
  logic [ShiftW-1:0] power_shift;
  logic signed [31:0] step;
  logic signed [31:0] cold_first_rate;

  // Threshold and decision
  logic thr_start;
  logic thr_done;
  logic [CellW+16-1:0] thr_product;
  logic [31:0] threshold;
  logic [31:0] search_threshold;
  logic [31:0] compare_threshold;
  logic [3:0] scan_pos;
  logic hit;
  logic [LaneW-1:0] hit_lane;
  logic [SlotW-1:0] hit_slot;
  logic [CellW-1:0] hit_value;
  logic [3:0] slot_offset;
  logic signed [31:0] slot_offset_rate;
  logic signed [31:0] cand_offset_rate;
  logic [16:0] cand_sum;
  logic [LaneW:0] lane_distance;
  logic [3:0] tolerance;

  // Detection and verification
  logic detected;
  logic verified;
  logic [HalfChipW-1:0] found_half_chip;
  logic signed [31:0] found_rate;
  logic [CellW-1:0] found_peak;
  logic [3:0] passes;
  logic [3:0] verify_done;

  // Load
  logic [TickW-1:0] apply_tick;
  logic [31:0] code_rate;
  logic signed [41:0] rate_aid;
  logic signed [41:0] rate_aid_sum;
  logic load_mult_start;
  logic load_mult_done;
  logic [ElapsedW+32-1:0] load_product;
  logic [16:0] load_quarter_sum;
  logic [QuarterW-1:0] load_quarter;
  logic [47:0] load_position;
  logic [13:0] load_chip;
  logic [31:0] load_frac;

  // Receiver time is registered on entry. The strobes that start the modulo
  // and the load multiplier are delayed by the same cycle, so both still take
  // the tick of the sample strobe.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now_q <= '0;
    end else begin
      time_now_q <= time_now;
    end
  end

  // A decimated sample belongs to the middle of its sum, some ticks before
  // its strobe
  assign sample_tick = time_now_q - TickW'(param[3][7:0]);

  assign busy = (state != StIdle);
  assign job_id = job_reg.id;
  assign unused_job_fields = ^{job_reg.mode, job_reg.from_channel};
  assign step = signed'(dopp_step(job_reg.dwell_ms_m1));
  assign tolerance = (param[2][19:16] == '0) ? 4'd2 : param[2][19:16];

  always_comb begin
    unique case (job_reg.dwell_ms_m1)
      2'd0: power_shift = param[0][5:0];
      2'd1: power_shift = param[0][13:8];
      2'd2: power_shift = param[0][21:16];
      default: power_shift = param[0][29:24];
    endcase
  end

  // Cold batches: the whole code unless the host limits it
  always_comb begin
    if (param[2][15:0] != '0) begin
      batches = param[2][15:0];
    end else begin
      batches = 16'((HalfChips + NumLanes - 1) >> LaneW);
    end
  end

  // First cold group: centre less 8 (G - 1) steps for G = dwell length in ms
  always_comb begin
    unique case (job_reg.dwell_ms_m1)
      2'd0: cold_first_rate = job_reg.carr_rate;
      2'd1: cold_first_rate = job_reg.carr_rate - (step <<< 3);
      2'd2: cold_first_rate = job_reg.carr_rate - (step <<< 4);
      default: cold_first_rate = job_reg.carr_rate - ((step <<< 4) + (step <<< 3));
    endcase
  end

  // Receiver time modulo one code period, scaled to quarter chips
  kg_acq_mod #(
      .XW     (TickW),
      .Modulus(CodePeriodTicks),
      .Shifts (16)
  ) u_tick_mod (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (mod_start),
      .x        (sample_tick),
      .done     (mod_done),
      .remainder(tick_mod)
  );

  kg_acq_mult #(
      .AW(TickModW),
      .BW(QuarterPerTickShift)
  ) u_tick_scale (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (scale_start),
      .a      (tick_mod),
      .b      (QuarterPerTickShift'(QuarterPerTick)),
      .busy   (unused_scale_busy),
      .done   (scale_done),
      .product(scale_product)
  );

  // Threshold: (sum >> log2 cells) x multiplier >> 8
  kg_acq_mult #(
      .AW(CellW),
      .BW(16)
  ) u_threshold (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (thr_start),
      .a      (CellW'(stat_sum >> CellAddrW)),
      .b      (job_reg.threshold_mult),
      .busy   (unused_thr_busy),
      .done   (thr_done),
      .product(thr_product)
  );

  assign threshold = 32'(thr_product >> 8);

  // Slot offset (slot - 8) times the plan's slot step
  always_comb begin
    slot_offset = hit_slot ^ 4'b1000;
    slot_offset_rate = '0;
    if (slot_offset[0]) slot_offset_rate = slot_offset_rate + plan_step;
    if (slot_offset[1]) slot_offset_rate = slot_offset_rate + (plan_step <<< 1);
    if (slot_offset[2]) slot_offset_rate = slot_offset_rate + (plan_step <<< 2);
    if (slot_offset[3]) slot_offset_rate = slot_offset_rate - (plan_step <<< 3);
  end

  assign lane_distance = (stat_max_lane >= LaneW'(CentreLane))
      ? (LaneW + 1)'(stat_max_lane - LaneW'(CentreLane))
      : (LaneW + 1)'(LaneW'(CentreLane) - stat_max_lane);

  // Load position at the apply tick
  kg_acq_mult #(
      .AW(32),
      .BW(ElapsedW)
  ) u_load (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (load_mult_start),
      .a      (code_rate),
      .b      (ElapsedW'(apply_tick - sample_tick)),
      .busy   (unused_load_busy),
      .done   (load_mult_done),
      .product(load_product)
  );

  // Decision on the kept cell
  assign hit = (32'(hit_value) > compare_threshold)
      && ((phase != PhaseVerify) || (lane_distance <= (LaneW + 1)'(tolerance)));

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      phase <= PhaseCold;
      job_reg <= '0;
      snap_count <= '0;
      offset_sum <= '0;
      count_offset <= '0;
      batch <= '0;
      group <= '0;
      plan_half_chip <= '0;
      plan_rate <= '0;
      plan_step <= '0;
      lane0_half_chip <= '0;
      base_sum <= '0;
      base_quarter <= '0;
      search_threshold <= '0;
      compare_threshold <= '0;
      scan_pos <= '0;
      hit_lane <= '0;
      hit_slot <= '0;
      hit_value <= '0;
      cand_sum <= '0;
      cand_offset_rate <= '0;
      detected <= 1'b0;
      verified <= 1'b0;
      found_half_chip <= '0;
      found_rate <= '0;
      found_peak <= '0;
      passes <= '0;
      verify_done <= '0;
      apply_tick <= '0;
      code_rate <= '0;
      rate_aid <= '0;
      rate_aid_sum <= '0;
      load_quarter_sum <= '0;
      load_quarter <= '0;
      load_position <= '0;
      load_chip <= '0;
      load_frac <= '0;
      last_threshold <= '0;
      last_mean <= '0;
      decim_code_rate <= NominalCodeRate;
    end else begin
      unique case (state)
        StIdle: begin
          if (job_valid) begin
            job_reg <= job;
            phase <= (job.mode == AcqAided) ? PhaseAided : PhaseCold;
            batch <= '0;
            group <= '0;
            detected <= 1'b0;
            verified <= 1'b0;
            passes <= '0;
            verify_done <= '0;
            found_half_chip <= '0;
            found_rate <= '0;
            rate_aid <= (42'(job.carr_rate) <<< 9) + (42'(job.carr_rate) <<< 7)
                + (42'(job.carr_rate) <<< 5);
            state <= StSnap;
          end
        end

        // Link the sample count to receiver time. The decimator's code rate
        // for the job's centre is formed alongside, and a few samples at the
        // old rate after the link cost a few ppm of a quarter chip.
        StSnap: begin
          rate_aid_sum <= rate_aid + (42'(job_reg.carr_rate) <<< 3) + 42'(job_reg.carr_rate);
          if (sample_valid) begin
            snap_count <= sample_count;
            state <= StTickMod;
          end
        end
        StTickMod: begin
          decim_code_rate <= param[1] + 32'(rate_aid_sum >>> 20);
          if (mod_done) begin
            state <= StTickScale;
          end
        end
        StTickScale: begin
          if (scale_done) begin
            offset_sum <= 17'((scale_product + (1 << (QuarterPerTickShift - 1)))
                >> QuarterPerTickShift);
            state <= StOffsetSum;
          end
        end
        StOffsetSum: begin
          offset_sum <= offset_sum + QuarterMod - 17'(snap_count);
          state <= StOffset;
        end
        StOffset: begin
          count_offset <= QuarterW'(mod_reduce(offset_sum, QuarterMod));
          plan_step <= step;
          if (phase == PhaseAided) begin
            plan_half_chip <= job_reg.code_half_chip + HalfChipW'(CentreLane);
            plan_rate <= job_reg.carr_rate;
          end else begin
            plan_half_chip <= job_reg.code_half_chip + HalfChipW'(NumLanes - 1);
            plan_rate <= cold_first_rate;
          end
          state <= StPlan;
        end

        // Lane 0 cell and its quarter position in sample counts
        StPlan: begin
          lane0_half_chip <= HalfChipW'(mod_reduce(17'(plan_half_chip), HalfMod));
          state <= StPlanBase;
        end
        StPlanBase: begin
          base_sum <= (17'(lane0_half_chip) << 1) + 17'(count_offset);
          state <= StPlanReduce;
        end
        StPlanReduce: begin
          base_quarter <= QuarterW'(mod_reduce(base_sum, QuarterMod));
          state <= StStart;
        end
        StStart: begin
          state <= StDwell;
        end
        StDwell: begin
          if (dwell_done) begin
            last_mean <= CellW'(stat_sum >> CellAddrW);
            state <= StThreshold;
          end
        end
        StThreshold: begin
          if (thr_done) begin
            last_threshold <= threshold;
            if (phase == PhaseVerify) begin
              compare_threshold <= search_threshold;
            end else begin
              search_threshold  <= threshold;
              compare_threshold <= threshold;
            end
            scan_pos <= '0;
            state <= (phase == PhaseAided) ? StScan : StDecide;
          end
        end

        // Aided window in zig-zag order
        StScan: begin
          if (32'(stat_window[scan_pos]) > compare_threshold) begin
            hit_lane <= LaneW'(CentreLane) - LaneW'(zigzag_offset(scan_pos));
            hit_slot <= SlotW'(CentreSlot);
            hit_value <= stat_window[scan_pos];
            state <= StCandidate;
          end else if (scan_pos == 4'(WindowLen - 1)) begin
            hit_value <= stat_window[scan_pos];
            state <= StCandidate;
          end else begin
            scan_pos <= scan_pos + 1'b1;
          end
        end

        // Largest cell against the threshold
        StDecide: begin
          hit_lane <= stat_max_lane;
          hit_slot <= stat_max_slot;
          hit_value <= stat_max;
          state <= StCandidate;
        end

        StCandidate: begin
          cand_sum <= 17'(lane0_half_chip) + HalfMod - 17'(hit_lane);
          cand_offset_rate <= slot_offset_rate;
          state <= StNext;
        end

        StNext: begin
          if (phase == PhaseVerify) begin
            verify_done <= verify_done + 1'b1;
            if (hit) begin
              passes <= passes + 1'b1;
              found_half_chip <= HalfChipW'(mod_reduce(cand_sum, HalfMod));
              found_rate <= plan_rate + cand_offset_rate;
              found_peak <= hit_value;
            end
            state <= StVerifyPlan;
          end else if (hit) begin
            detected <= 1'b1;
            found_half_chip <= HalfChipW'(mod_reduce(cand_sum, HalfMod));
            found_rate <= plan_rate + cand_offset_rate;
            found_peak <= hit_value;
            state <= StVerifyPlan;
          end else if ((phase == PhaseCold) && ((batch != batches - 1'b1)
                       || (group != job_reg.dwell_ms_m1))) begin
            if (group != job_reg.dwell_ms_m1) begin
              group <= group + 1'b1;
              plan_rate <= plan_rate + (plan_step <<< 4);
            end else begin
              group <= '0;
              batch <= batch + 1'b1;
              plan_rate <= cold_first_rate;
              plan_half_chip <= lane0_half_chip + HalfChipW'(NumLanes);
            end
            state <= StPlan;
          end else begin
            found_peak <= stat_max;
            state <= StResult;
          end
        end

        // Verification dwells a quarter step apart around the found cell
        StVerifyPlan: begin
          phase <= PhaseVerify;
          if (passes >= job_reg.verify_m) begin
            verified <= 1'b1;
            state <= StResult;
          end else if ((verify_done == job_reg.verify_n)
                       || ((job_reg.verify_n - verify_done) < (job_reg.verify_m - passes))) begin
            state <= StResult;
          end else begin
            plan_half_chip <= found_half_chip + HalfChipW'(CentreLane);
            plan_rate <= found_rate;
            plan_step <= step >>> 2;
            state <= StPlan;
          end
        end

        // Result, then the load of a verified job
        StResult: begin
          apply_tick <= time_now + TickW'(ApplyDelay);
          rate_aid <= (42'(found_rate) <<< 9) + (42'(found_rate) <<< 7) + (42'(found_rate) <<< 5);
          state <= (verified && job_reg.load) ? StRateAid : StIdle;
        end
        StRateAid: begin
          rate_aid_sum <= rate_aid + (42'(found_rate) <<< 3) + 42'(found_rate);
          state <= StCodeRate;
        end
        StCodeRate: begin
          code_rate <= param[1] + 32'(rate_aid_sum >>> 20);
          state <= StLoadSnap;
        end
        StLoadSnap: begin
          if (sample_valid) begin
            snap_count <= sample_count;
            state <= StLoadScale;
          end
        end
        StLoadScale: begin
          load_quarter_sum <= (17'(found_half_chip) << 1) + 17'(count_offset) + 17'(snap_count);
          load_quarter <= QuarterW'(mod_reduce(load_quarter_sum, QuarterMod));
          if (load_mult_done) begin
            state <= StLoadPos;
          end
        end
        StLoadPos: begin
          load_position <= {4'b0000, load_quarter, 30'd0} + load_product;
          state <= StLoadChip;
        end
        StLoadChip: begin
          load_chip <= 14'(mod_reduce(load_position[48-1:32], ChipMod));
          load_frac <= load_position[31:0];
          state <= StCmd;
        end
        default: begin
          if (cmd_ready) begin
            state <= StIdle;
          end
        end
      endcase
    end
  end

  assign job_ready = (state == StIdle);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod_start <= 1'b0;
      load_mult_start <= 1'b0;
    end else begin
      mod_start <= (state == StSnap) && sample_valid;
      load_mult_start <= (state == StLoadSnap) && sample_valid;
    end
  end

  assign scale_start = (state == StTickMod) && mod_done;
  assign thr_start = (state == StDwell) && dwell_done;

  // Dwell request
  assign dwell_start = (state == StStart);
  assign dwell_base_quarter = base_quarter;
  always_comb begin
    dwell_cfg = '0;
    dwell_cfg.code_slot = job_reg.code.code_slot;
    dwell_cfg.centre_rate = plan_rate;
    dwell_cfg.slot_step = plan_step;
    dwell_cfg.code_offset = plan_rate - job_reg.carr_rate;
    dwell_cfg.dwell_ms_m1 = job_reg.dwell_ms_m1;
    dwell_cfg.rounds_m1 = job_reg.rounds_m1;
    dwell_cfg.power_shift = power_shift;
    dwell_cfg.align = (phase == PhaseVerify);
  end

  // Result record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result <= '0;
      result_valid <= 1'b0;
    end else begin
      result_valid <= (state == StResult);
      if (state == StResult) begin
        result.id <= job_reg.id;
        result.detected <= detected;
        result.verified <= verified;
        result.chan <= job_reg.chan;
        result.gen <= job_reg.gen;
        result.code_half_chip <= found_half_chip;
        result.carr_rate <= found_rate;
        result.peak <= found_peak;
        result.threshold <= search_threshold;
        result.tick <= time_now;
      end
    end
  end

  // Channel load
  always_comb begin
    cmd = '0;
    cmd.op = CmdLoad;
    cmd.src = SrcLoad;
    cmd.chan = job_reg.chan;
    cmd.gen = job_reg.gen;
    cmd.code = job_reg.code;
    cmd.apply_tick = apply_tick;
    cmd.carr_rate = found_rate;
    cmd.code_rate = code_rate;
    cmd.nco.carr_rate = found_rate;
    cmd.nco.code_chip = load_chip;
    cmd.nco.code_frac = load_frac;
    cmd.nco.code_rate = code_rate;
  end

  assign cmd_valid = (state == StCmd);
  assign load_dropped = (state == StResult) && job_reg.load && !verified;

  // Assertions
  a_dwell_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dwell_done |-> state == StDwell);
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_load_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> !kg_tick_reached(
      time_now, apply_tick
  ));
  a_one_result_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !result_valid);
  a_cells_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      dwell_start |-> base_quarter < QuarterW'(QuarterChips));

endmodule
