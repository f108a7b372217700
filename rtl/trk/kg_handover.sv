// E1 to E5a handover. One request at a time is taken from the host or from
// kg_lock, checked against the source's lock flags, and the source and target
// are probed at n0. The source's code position is extrapolated to
// n1 = n0 + 2,048 ticks, scaled to E5a chips with the inter-band offset and
// reduced into the 100 ms secondary period, and a load command for n1 leaves
// with the target's generation. The source is probed again when n0 falls
// within 2,112 ticks of its last epoch boundary, so no loop update of the
// source can apply between n0 and n1. Every request gets one response.
module kg_handover
  import kg_pkg::*;
  import kg_loop_coef_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped,
    localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine
) (
    input logic clk,
    input logic rst_n,
    input kg_handover_cfg_t handover_cfg[NumChan],
    input kg_lock_flags_t lock_flags[NumChan],
    input logic [TickW-1:0] time_now,
    input kg_nco_cmd_t host_cmd,
    input logic host_cmd_valid,

    input  kg_handover_req_t host_req,
    input  logic             host_req_valid,
    output logic             host_req_ready,

    input  kg_handover_req_t lock_req,
    input  logic             lock_req_valid,
    output logic             lock_req_ready,

    output kg_probe_req_t probe_req,
    output logic          probe_req_valid,
    input  logic          probe_req_ready,
    input  kg_probe_rsp_t probe_rsp,
    input  logic          probe_rsp_valid,

    output kg_nco_cmd_t cmd,
    output logic        cmd_valid,
    input  logic        cmd_ready,

    output kg_handover_rsp_t rsp,
    output logic             rsp_valid
);

  // Probe lead over the current tick, so the probe reaches its slot in time
  localparam logic [TickW-1:0] ProbeMargin = 32'd64;
  // Updates apply 2,048 ticks after an epoch boundary of the source. A source
  // probed closer than this to its last boundary is probed again this far on.
  localparam logic [TickW-1:0] GuardTicks = 32'd2112;
  localparam int unsigned ApplyShift = $clog2(ApplyDelay);
  localparam int unsigned FracW = 32;
  localparam int unsigned PosW = FracW + 17;
  localparam logic [PosW-1:0] E1Epoch = PosW'(E1CodeLen) << FracW;
  localparam logic [PosW-1:0] E5Epoch = PosW'(E5CodeLen) << FracW;
  localparam int signed MaxOffset = E5CodeLen;
  // 115/154 in 2^-32
  localparam logic [31:0] CarrierRatio = 32'd3207280773;

  typedef logic signed [PosW:0] pos_t;

  localparam pos_t E5Epoch1 = pos_t'(E5Epoch);
  localparam pos_t E5Epoch2 = pos_t'(E5Epoch) <<< 1;
  localparam pos_t E5Epoch4 = pos_t'(E5Epoch) <<< 2;

  typedef enum logic [4:0] {
    StIdle,
    StCheck,
    StProbeSource,
    StWaitSource,
    StGuard,
    StProbeTarget,
    StWaitTarget,
    StExtend,
    StWrap,
    StScale,
    StOffset,
    StNorm4,
    StNorm2,
    StNorm1,
    StIndex,
    StCarrier,
    StCmd,
    StWatch,
    StCancel,
    StRespond
  } stage_e;

  stage_e stage_q;

  // Low in reset and in the first cycle after it, when no port may accept
  logic   live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Request arbitration, alternating when both wait
  // ---------------------------------------------------------------------------

  logic host_first_q;
  logic take_host;
  logic take_lock;
  struct packed {
    logic [ChanW-1:0] target;
    logic [ChanW-1:0] source;
    kg_code_cfg_t code;
  } req_q;

  assign take_host = (stage_q == StIdle) && live_q && host_req_valid && (host_first_q || !lock_req_valid);
  assign take_lock = (stage_q == StIdle) && live_q && lock_req_valid && !take_host;
  assign host_req_ready = take_host;
  assign lock_req_ready = take_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_first_q <= 1'b1;
      req_q <= '0;
    end else begin
      if (take_host) begin
        req_q.target <= host_req.target;
        req_q.source <= host_req.source;
        req_q.code   <= host_req.code;
        host_first_q <= 1'b0;
      end else if (take_lock) begin
        req_q.target <= lock_req.target;
        req_q.source <= lock_req.source;
        req_q.code   <= lock_req.code;
        host_first_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  kg_handover_status_e status_q;
  logic signed [15:0] offset;
  logic source_ok;
  logic bands_ok;
  logic offset_ok;

  assign offset = handover_cfg[req_q.target].band_offset;
  assign source_ok = (lock_flags[req_q.source].state == ChTrack) && lock_flags[req_q.source].synced;
  assign bands_ok = (handover_cfg[req_q.source].code.band == BandE1)
      && (handover_cfg[req_q.target].code.band == BandE5a);
  assign offset_ok = (offset <= 16'(MaxOffset)) && (offset >= -16'(MaxOffset));

  // ---------------------------------------------------------------------------
  // Probes
  // ---------------------------------------------------------------------------

  // Only the tick and NCO state of the source are kept
  struct packed {
    logic [TickW-1:0] tick;
    kg_nco_state_t nco;
  } source_q;
  logic [GenW-1:0] target_gen_q;

  // Code travelled since the last epoch boundary against the guard span
  logic retry_q;
  logic [TickW-1:0] retry_tick_q;
  logic [ChipW+FracW-1:0] guard_pos;
  logic in_guard;

  assign guard_pos = ((ChipW + FracW)'(source_q.nco.code_rate) << 11)
      + ((ChipW + FracW)'(source_q.nco.code_rate) << 6);
  assign in_guard = {source_q.nco.code_chip, source_q.nco.code_frac} < guard_pos;

  // The probe tick is registered, so time_now reaches no output through the
  // adder. It then lags time_now by at most one tick, which the margin covers.
  logic [TickW-1:0] probe_tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_tick_q <= '0;
    end else begin
      probe_tick_q <= time_now + ProbeMargin;
    end
  end

  // The probed channel is registered on entry to each probe stage, so the
  // request's wide fan-out into the configuration lookups stays off the port
  logic [ChanW-1:0] probe_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_chan_q <= '0;
    end else if (stage_q == StCheck) begin
      probe_chan_q <= req_q.source;
    end else if (stage_q == StGuard) begin
      probe_chan_q <= in_guard ? req_q.source : req_q.target;
    end
  end

  always_comb begin
    probe_req.chan  = probe_chan_q;
    probe_req.tick  = (stage_q == StProbeSource && retry_q) ? retry_tick_q : probe_tick_q;
    probe_req_valid = (stage_q == StProbeSource) || (stage_q == StProbeTarget);
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic fail_now;
  logic load_due;
  logic n1_reached;
  logic host_hit;
  logic host_hit_q;
  logic late_hit;
  logic offered_q;
  logic cancel_q;
  assign fail_now = !bands_ok || !offset_ok || !source_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q  <= StIdle;
      status_q <= HoDone;
    end else begin
      unique case (stage_q)
        StIdle: if (take_host || take_lock) stage_q <= StCheck;
        StCheck: begin
          if (!bands_ok) status_q <= HoBadBand;
          else if (!offset_ok) status_q <= HoBadOffset;
          else if (!source_ok) status_q <= HoNotSynced;
          else status_q <= HoDone;
          stage_q <= fail_now ? StRespond : StProbeSource;
        end
        StProbeSource: if (probe_req_ready) stage_q <= StWaitSource;
        StWaitSource: begin
          if (probe_rsp_valid && probe_rsp.chan == req_q.source) stage_q <= StGuard;
        end
        StGuard: stage_q <= in_guard ? StProbeSource : StProbeTarget;
        StProbeTarget: if (probe_req_ready) stage_q <= StWaitTarget;
        StWaitTarget: begin
          if (probe_rsp_valid && probe_rsp.chan == req_q.target) stage_q <= StExtend;
        end
        StExtend: stage_q <= StWrap;
        StWrap: stage_q <= StScale;
        StScale: stage_q <= StOffset;
        StOffset: stage_q <= StNorm4;
        StNorm4: stage_q <= StNorm2;
        StNorm2: stage_q <= StNorm1;
        StNorm1: stage_q <= StIndex;
        StIndex: stage_q <= StCarrier;
        StCarrier: if (load_due) stage_q <= StCmd;
        StCmd: begin
          if (host_hit) stage_q <= StRespond;
          else if (cmd_ready) stage_q <= (late_hit || cancel_q) ? StCancel : StWatch;
        end
        StWatch: begin
          if (late_hit) stage_q <= StCancel;
          else if (n1_reached) stage_q <= StRespond;
        end
        StCancel: if (cmd_ready) stage_q <= StRespond;
        StRespond: stage_q <= StIdle;
        default: stage_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q <= 1'b0;
      retry_tick_q <= '0;
    end else begin
      if (stage_q == StCheck) retry_q <= 1'b0;
      if (stage_q == StGuard && in_guard) begin
        retry_q <= 1'b1;
        retry_tick_q <= source_q.tick + GuardTicks;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= '0;
      target_gen_q <= '0;
    end else begin
      if (stage_q == StWaitSource && probe_rsp_valid && probe_rsp.chan == req_q.source) begin
        source_q.tick <= probe_rsp.tick;
        source_q.nco  <= probe_rsp.nco;
      end
      if (stage_q == StWaitTarget && probe_rsp_valid && probe_rsp.chan == req_q.target) begin
        target_gen_q <= probe_rsp.gen;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Code position: E1 chip and fraction extended by 2,048 ticks of code rate,
  // wrapped into the E1 epoch and the 25-chip secondary period
  // ---------------------------------------------------------------------------

  logic [PosW-1:0] e1_pos_q;
  logic [SecW-1:0] e1_sec_q;
  logic [PeriodW-1:0] period_q;
  pos_t e5_pos_q;
  logic signed [SecW+1:0] e5_index_q;
  logic [PosW-1:0] e1_extended;

  assign e1_extended = {3'd0, source_q.nco.code_chip, source_q.nco.code_frac}
      + (PosW'(source_q.nco.code_rate) << ApplyShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_pos_q   <= '0;
      e1_sec_q   <= '0;
      period_q   <= '0;
      e5_pos_q   <= '0;
      e5_index_q <= '0;
    end else begin
      unique case (stage_q)
        StExtend: begin
          e1_pos_q <= e1_extended;
          e1_sec_q <= source_q.nco.code_sec;
          period_q <= source_q.nco.code_period;
        end
        StWrap: begin
          if (e1_pos_q >= E1Epoch) begin
            e1_pos_q <= e1_pos_q - E1Epoch;
            if (e1_sec_q == SecW'(E1SecLen - 1)) begin
              e1_sec_q <= '0;
              period_q <= period_q + 1'b1;
            end else begin
              e1_sec_q <= e1_sec_q + 1'b1;
            end
          end
        end
        StScale: begin
          // Ten times the E1 position, in E5a chips
          e5_pos_q   <= (pos_t'(e1_pos_q) <<< 3) + (pos_t'(e1_pos_q) <<< 1);
          e5_index_q <= (SecW + 2)'({e1_sec_q, 2'b00});
        end
        StOffset: begin
          e5_pos_q <= e5_pos_q + (pos_t'(offset) <<< FracW);
        end
        StNorm4: begin
          if (e5_pos_q < 0) begin
            e5_pos_q   <= e5_pos_q + E5Epoch1;
            e5_index_q <= e5_index_q - 1'b1;
          end else if (e5_pos_q >= E5Epoch4) begin
            e5_pos_q   <= e5_pos_q - E5Epoch4;
            e5_index_q <= e5_index_q + (SecW + 2)'(4);
          end
        end
        StNorm2: begin
          if (e5_pos_q >= E5Epoch2) begin
            e5_pos_q   <= e5_pos_q - E5Epoch2;
            e5_index_q <= e5_index_q + (SecW + 2)'(2);
          end
        end
        StNorm1: begin
          if (e5_pos_q >= E5Epoch1) begin
            e5_pos_q   <= e5_pos_q - E5Epoch1;
            e5_index_q <= e5_index_q + 1'b1;
          end
        end
        StIndex: begin
          // One conditional add or subtract brings the index into the period
          if (e5_index_q < 0) begin
            e5_index_q <= e5_index_q + (SecW + 2)'(E5SecLen);
            period_q   <= period_q - 1'b1;
          end else if (e5_index_q >= (SecW + 2)'(E5SecLen)) begin
            e5_index_q <= e5_index_q - (SecW + 2)'(E5SecLen);
            period_q   <= period_q + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Rates: carrier times 115/154 in two halves, code from the carrier
  // ---------------------------------------------------------------------------

  localparam int unsigned AidHalfW = 17;
  localparam int unsigned AidPartW = RateW + AidHalfW + 2;
  localparam int unsigned AidW = RateW + 2 * AidHalfW + 1;
  localparam logic signed [AidHalfW:0] AidLow = {1'b0, LoopAidE5a[AidHalfW-1:0]};
  localparam logic signed [AidHalfW:0] AidHigh = {1'b0, LoopAidE5a[2*AidHalfW-1:AidHalfW]};
  localparam logic signed [63:0] Nominal = LoopNominalE5a;

  logic signed [48:0] carr_low_q;
  logic signed [48:0] carr_high_q;
  logic signed [RateW-1:0] carr_rate_q;
  logic signed [AidPartW-1:0] aid_low_q;
  logic signed [AidPartW-1:0] aid_high_q;
  logic signed [AidW-1:0] aid_q;
  logic signed [63:0] aid_rate;
  logic [RateW:0] code_sum;
  logic [RateW:0] code_half_q;
  logic [RateW-1:0] code_rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carr_low_q  <= '0;
      carr_high_q <= '0;
      carr_rate_q <= '0;
    end else begin
      if (stage_q == StExtend) begin
        carr_low_q  <= 49'(source_q.nco.carr_rate) * 49'($signed({1'b0, CarrierRatio[15:0]}));
        carr_high_q <= 49'(source_q.nco.carr_rate) * 49'($signed({1'b0, CarrierRatio[31:16]}));
      end
      if (stage_q == StWrap) begin
        carr_rate_q <= RateW'((50'(carr_high_q) + 50'(carr_low_q >>> 16) + 50'sd32768) >>> 16);
      end
    end
  end

  // The E5a code rate is the nominal rate plus the aiding of the E5a carrier
  // rate, the base that kg_loop computes. Ten times the source's code rate
  // would also carry ten times its DLL correction of the moment, which a
  // first-order DLL keeps as a code-rate error for the whole run.
  assign aid_rate = 64'(aid_q >>> (LoopAidFracW - 32));
  assign code_sum = (RateW + 1)'((Nominal + aid_rate) >>> 31);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aid_low_q <= '0;
      aid_high_q <= '0;
      aid_q <= '0;
      code_half_q <= '0;
      code_rate_q <= '0;
    end else begin
      unique case (stage_q)
        StScale: begin
          aid_low_q  <= AidPartW'(carr_rate_q) * AidPartW'(AidLow);
          aid_high_q <= AidPartW'(carr_rate_q) * AidPartW'(AidHigh);
        end
        StOffset: aid_q <= (AidW'(aid_high_q) <<< AidHalfW) + AidW'(aid_low_q);
        StNorm4:  code_half_q <= code_sum;
        StNorm2:  code_rate_q <= code_half_q[RateW:1] + RateW'(code_half_q[0]);
        default:  ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Load command and response
  // ---------------------------------------------------------------------------

  // The command is built in StCarrier, when every field is final, and leaves
  // from flops, because kg_corr's command router takes the other half of the
  // cycle. A load withdrawn by a late host command is followed by a stop of the
  // target for n1, which the engine takes before a load due at the same tick.
  kg_nco_cmd_t cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      if (stage_q == StCarrier) begin
        cmd_q <= '0;
        cmd_q.op <= CmdLoad;
        cmd_q.src <= SrcLoad;
        cmd_q.chan <= req_q.target;
        cmd_q.gen <= target_gen_q;
        cmd_q.code <= req_q.code;
        cmd_q.apply_tick <= source_q.tick + TickW'(ApplyDelay);
        cmd_q.carr_rate <= carr_rate_q;
        cmd_q.code_rate <= code_rate_q;
        cmd_q.nco.carr_rate <= carr_rate_q;
        cmd_q.nco.code_period <= period_q;
        cmd_q.nco.code_sec <= e5_index_q[SecW-1:0];
        cmd_q.nco.code_chip <= e5_pos_q[FracW+:ChipW];
        cmd_q.nco.code_frac <= e5_pos_q[FracW-1:0];
        cmd_q.nco.code_rate <= code_rate_q;
      end
      if ((stage_q == StWatch && late_hit) || (stage_q == StCmd && cmd_ready && (late_hit || cancel_q))) begin
        cmd_q.op <= CmdStop;
      end
    end
  end

  assign cmd = cmd_q;
  assign cmd_valid = ((stage_q == StCmd) && !host_hit) || (stage_q == StCancel);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid  <= (stage_q == StRespond);
      rsp.target <= req_q.target;
      rsp.status <= host_hit_q ? HoNotSynced : status_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Host commands to the source
  // ---------------------------------------------------------------------------

  // A host start or stop carries its own apply tick, which the epoch guard
  // does not cover. A channel stays marked from its host command until the
  // latest apply tick has passed. A source still marked when its probe is in,
  // or given a host command between the probe and the load, is refused
  // without a load. The load leaves LoadLead ticks before n1, and a host
  // command to the source taken after it that applies at or before n1 makes
  // the unit stop the target again.
  localparam logic [TickW-1:0] LoadLead = 32'd512;

  logic [NumChan-1:0] host_pending_q;
  logic [TickW-1:0] host_until_q[NumChan];
  logic [ChanW-1:0] sweep_q;
  logic host_to_source;
  logic host_seen_q;
  logic host_source_q;
  logic [ChanW-1:0] host_chan_q;
  logic [ChanW-1:0] req_source_next;
  logic [TickW-1:0] host_tick_q;
  logic unused_host_cmd;

  // The snoop's source match is taken a cycle early against the source that
  // req_q will hold, so cmd_valid does not wait on the request's fan-out
  always_comb begin
    req_source_next = req_q.source;
    if (take_host) req_source_next = host_req.source;
    else if (take_lock) req_source_next = lock_req.source;
  end

  // The bus handshake depends on this unit's command valid, so the snoop is
  // registered to keep the handshake free of a loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_seen_q   <= 1'b0;
      host_source_q <= 1'b0;
      host_chan_q   <= '0;
      host_tick_q   <= '0;
    end else begin
      host_seen_q   <= host_cmd_valid;
      host_chan_q   <= host_cmd.chan;
      host_tick_q   <= host_cmd.apply_tick;
      host_source_q <= host_cmd_valid && (host_cmd.chan == req_source_next);
    end
  end

  assign unused_host_cmd = ^host_cmd;

  // A handover source is read for its NCO state only, never its tap set
  logic unused_probe_set;
  assign unused_probe_set = probe_rsp.tap_set;

  assign load_due = kg_tick_reached(time_now, source_q.tick + TickW'(ApplyDelay) - LoadLead);
  assign n1_reached = kg_tick_reached(time_now, source_q.tick + TickW'(ApplyDelay));
  assign host_to_source = host_source_q;
  assign host_hit = (stage_q == StCmd) && !offered_q && (host_hit_q || host_to_source);

  // The snoop lags the bus by a cycle, so a command taken in the last cycle
  // before n1 is seen in the first cycle of n1 and still counts. A load once
  // offered cannot be withdrawn, so a command taken while it waits at the
  // bus counts as taken after the load left.
  assign late_hit = (stage_q == StWatch || (stage_q == StCmd && offered_q)) && host_to_source &&
      kg_tick_reached(
      source_q.tick + TickW'(ApplyDelay), host_tick_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
      cancel_q  <= 1'b0;
    end else begin
      offered_q <= (stage_q == StCmd) && cmd_valid && !cmd_ready;
      if (stage_q != StCmd || cmd_ready) cancel_q <= 1'b0;
      else if (late_hit) cancel_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pending_q <= '0;
      sweep_q <= '0;
      host_hit_q <= 1'b0;
      for (int index = 0; index < NumChan; index++) host_until_q[index] <= '0;
    end else begin
      // One channel a cycle is cleared once its last apply tick has passed
      sweep_q <= (32'(sweep_q) == NumChan - 1) ? '0 : sweep_q + 1'b1;
      if (host_pending_q[sweep_q] && kg_tick_reached(time_now, host_until_q[sweep_q] + 1'b1)) begin
        host_pending_q[sweep_q] <= 1'b0;
      end
      if (host_seen_q) begin
        host_pending_q[host_chan_q] <= 1'b1;
        if (!host_pending_q[host_chan_q] || kg_tick_reached(
                host_tick_q, host_until_q[host_chan_q]
            )) begin
          host_until_q[host_chan_q] <= host_tick_q;
        end
      end
      if (stage_q == StCheck) begin
        host_hit_q <= 1'b0;
      end else if (stage_q == StGuard && host_pending_q[req_q.source]) begin
        host_hit_q <= 1'b1;
      end else if (stage_q == StWatch || (stage_q == StCmd && offered_q)) begin
        if (late_hit) host_hit_q <= 1'b1;
      end else if (stage_q != StIdle && stage_q != StRespond && stage_q != StCancel && host_to_source) begin
        host_hit_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   probe_req_valid && !probe_req_ready |=> probe_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(host_req_ready && lock_req_ready));
  assert property (@(posedge clk) disable iff (!rst_n) host_req_valid |-> host_req.from_host);
  assert property (@(posedge clk) disable iff (!rst_n) lock_req_valid |-> !lock_req.from_host);
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_q == StWaitSource && probe_rsp_valid && probe_rsp.chan == req_q.source
                   |-> probe_rsp.active && probe_rsp.band == BandE1);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !in_guard);
  assert property (@(posedge clk) disable iff (!rst_n)
                   host_source_q == (host_seen_q && host_chan_q == req_q.source));
  assert property (@(posedge clk) disable iff (!rst_n)
                   probe_req_valid |-> probe_chan_q == ((stage_q == StProbeTarget) ? req_q.target : req_q.source));
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd.op == CmdLoad && !offered_q |-> !host_hit_q);
  assert property (@(posedge clk) disable iff (!rst_n) offered_q |-> cmd_valid && cmd.op == CmdLoad);
  assert property (@(posedge clk) disable iff (!rst_n) cancel_q |-> offered_q && host_hit_q);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd.op == CmdStop |-> host_hit_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   host_cmd_valid |-> 32'(host_cmd.chan) < NumChan);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !code_half_q[RateW]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid && cmd.op == CmdLoad |-> e5_index_q >= 0 && e5_index_q < (SecW + 2)'(E5SecLen)
                   && e5_pos_q >= 0 && e5_pos_q < E5Epoch1);

endmodule
