// ---------------------------------------------------------------------------
// top_ho_snoop: host stops of a handover's source taken in the cycles around
// the load leaving kg_handover and around n1
// ---------------------------------------------------------------------------

localparam int unsigned SnoopTarget = 7;
localparam int unsigned SnoopSources = 7;

typedef enum int {
  SnoopNone,
  SnoopAtLoad,
  SnoopAtLoadDue,
  SnoopAtEnd
} snoop_kind_e;

// Monitor of the host command handshake and of kg_handover's documented
// probe, command and response ports. Edges are numbered by `cycle` as it
// reads at the edge, and the tick is tb_time as it reads there.
logic snoop_armed = 1'b0;
logic [ChanW-1:0] snoop_source = '0;
logic [ChanW-1:0] snoop_watch = '0;
longint snoop_host_offer = -1;
longint snoop_host_take = -1;
longint unsigned snoop_host_tick = 0;
logic snoop_host_valid_prev = 1'b0;
logic snoop_probe_open = 1'b0;
logic [31:0] snoop_probe_tick = '0;
int unsigned snoop_probes = 0;
logic snoop_target_probed = 1'b0;
longint snoop_load_offer = -1;
longint snoop_load_take = -1;
logic [31:0] snoop_load_tick = '0;
longint snoop_stop_take = -1;
logic [ChanW-1:0] snoop_stop_chan = '0;
logic [31:0] snoop_stop_tick = '0;
logic snoop_ho_valid_prev = 1'b0;
longint snoop_rsp_edge = -1;
kg_handover_rsp_t snoop_rsp = '0;
int unsigned snoop_rsp_count = 0;

always @(posedge clk) begin
  if (dut.host_cmd_valid && !snoop_host_valid_prev && dut.u_handover.host_cmd.chan == snoop_watch &&
      snoop_host_offer < 0)
    snoop_host_offer = longint'(cycle);
  if (dut.host_cmd_valid && dut.host_cmd_ready && dut.u_handover.host_cmd.chan == snoop_watch &&
      snoop_host_take < 0) begin
    snoop_host_take = longint'(cycle);
    snoop_host_tick = tb_time;
  end
  snoop_host_valid_prev = dut.host_cmd_valid;

  if (snoop_armed) begin
    if (dut.u_handover.probe_req_valid && dut.u_handover.probe_req_ready &&
        dut.u_handover.probe_req.chan == snoop_source)
      snoop_probe_open = 1'b1;
    if (dut.u_handover.probe_rsp_valid && snoop_probe_open &&
        dut.u_handover.probe_rsp.chan == snoop_source) begin
      snoop_probe_open = 1'b0;
      snoop_probe_tick = dut.u_handover.probe_rsp.tick;
      snoop_probes++;
    end
    if (dut.u_handover.probe_rsp_valid && snoop_probes != 0 &&
        dut.u_handover.probe_rsp.chan == ChanW'(SnoopTarget))
      snoop_target_probed = 1'b1;
    if (dut.u_handover.cmd_valid && !snoop_ho_valid_prev && snoop_load_offer < 0 &&
        dut.u_handover.cmd.op == CmdLoad)
      snoop_load_offer = longint'(cycle);
    if (dut.u_handover.cmd_valid && dut.u_handover.cmd_ready) begin
      if (dut.u_handover.cmd.op == CmdLoad) begin
        snoop_load_take = longint'(cycle);
        snoop_load_tick = dut.u_handover.cmd.apply_tick;
      end else begin
        snoop_stop_take = longint'(cycle);
        snoop_stop_chan = dut.u_handover.cmd.chan;
        snoop_stop_tick = dut.u_handover.cmd.apply_tick;
      end
    end
    if (dut.u_handover.rsp_valid) begin
      snoop_rsp_edge = longint'(cycle);
      snoop_rsp = dut.u_handover.rsp;
      snoop_rsp_count++;
    end
  end
  snoop_ho_valid_prev = dut.u_handover.cmd_valid;
end

task automatic snoop_arm(input int unsigned source, input int unsigned watch);
  snoop_source = ChanW'(source);
  snoop_watch = ChanW'(watch);
  snoop_host_offer = -1;
  snoop_host_take = -1;
  snoop_probe_open = 1'b0;
  snoop_probes = 0;
  snoop_target_probed = 1'b0;
  snoop_load_offer = -1;
  snoop_load_take = -1;
  snoop_stop_take = -1;
  snoop_rsp_edge = -1;
  snoop_rsp_count = 0;
  snoop_armed = 1'b1;
endtask

// Edge at which tb_time first reads `tick`, from the present edge
function automatic longint snoop_edge_of(input longint unsigned tick);
  return longint'(cycle) + 4 * (longint'(tick) - longint'(tb_time)) - longint'(tb_phase);
endfunction

task automatic snoop_wait_edge(input longint target_edge);
  while (longint'(cycle) < target_edge) @(posedge clk);
endtask

// CMD_ISSUE written with AW and W raised together in the call's edge
task automatic snoop_issue(input logic [31:0] word);
  int unsigned skew = u_host.skew_max;
  u_host.skew_max = 0;
  wr(KG_CMD_ISSUE, word);
  u_host.skew_max = skew;
endtask

// Host command path: edges from the CMD_ISSUE call to the offer on the
// command bus, and from the offer to the take, measured on a rough start of
// the idle target
int snoop_issue_lead = 0;
int snoop_host_wait = 0;

task automatic snoop_calibrate_host();
  longint call;
  for (int k = 0; k < 7; k++)
    wr(KG_CMD_WORD(k), (KG_CMD_WORD(k) == KG_CMD_CODE_RATE) ? 32'd1_830_727_680 : 32'h0);
  snoop_arm(SnoopTarget, SnoopTarget);
  snoop_armed = 1'b0;
  @(posedge clk);
  call = longint'(cycle);
  snoop_issue(KG_CMD_ISSUE_CHAN(SnoopTarget));
  snoop_issue_lead = int'(snoop_host_offer - call);
  snoop_host_wait  = int'(snoop_host_take - snoop_host_offer);
  note($sformatf("host command offered %0d edges after the CMD_ISSUE call, taken %0d after that",
                 snoop_issue_lead, snoop_host_wait));
  check(snoop_host_offer >= 0 && snoop_host_take > snoop_host_offer,
        "host command path: no offer or take seen");
endtask

// Target active before a case, started rough when a case left it idle
task automatic snoop_target_ready();
  logic [31:0] state;
  chan_state(SnoopTarget, state);
  if ((state & KG_CHAN_STATE_ACTIVE) != 0) return;
  start_rough(SnoopTarget, 32'd1_830_727_680);
  wait_ticks(2_200);
  chan_state(SnoopTarget, state);
  check((state & KG_CHAN_STATE_ACTIVE) != 0, $sformatf("target restart: state %h", state));
endtask

// Load offer and take edges of an undisturbed handover, relative to the edge
// at which tb_time reads n1 - 512
int snoop_load_lead = 0;
int snoop_load_wait = 0;
int snoop_cases = 0;
int snoop_failed_cases = 0;

// One handover from `source` to the target, with a timed host stop of the
// source offered at `offset` edges from the load's undisturbed offer
// (SnoopAtLoad, stop due n1 + 256; SnoopAtLoadDue, stop due n1) or from the
// edge at which tb_time reads n1 (SnoopAtEnd, stop due n1). The outcome is judged by the edges at which the
// bus took the stop and the load.
task automatic snoop_case(input int unsigned source, input snoop_kind_e kind, input int offset);
  logic [31:0] state, status;
  logic [7:0] gen_source, gen_target;
  logic target_active;
  longint unsigned n0, n1, due, request_tick;
  longint edge_load, edge_end, call;
  int unsigned errors_before = errors;
  string label = $sformatf("case %0d (source %0d, %s, offset %0d)", snoop_cases, source,
                           kind == SnoopNone ? "no command" : kind == SnoopAtLoad ? "at the load" :
                           kind == SnoopAtLoadDue ? "at the load, due n1" :
                           "at n1", offset);
  snoop_cases++;

  snoop_target_ready();
  chan_state(SnoopTarget, state);
  gen_target = 8'(KG_CHAN_STATE_GEN(state));
  target_active = (state & KG_CHAN_STATE_ACTIVE) != 0;
  chan_state(source, state);
  gen_source = 8'(KG_CHAN_STATE_GEN(state));
  check((state & TrackSyncedMask) == TrackSynced && (state & KG_CHAN_STATE_ACTIVE) != 0,
        $sformatf("%s: source state %h before the request", label, state));

  // Request, then both probes
  snoop_arm(source, source);
  request_tick = tb_time;
  wr(KG_HO_REQ, KG_HO_REQ_VALUE(SnoopTarget, source));
  while (!snoop_target_probed && tb_time < request_tick + 3_000) @(posedge clk);
  if (!snoop_target_probed) begin
    fail($sformatf("%s: no probe of the target, %0d source probes", label, snoop_probes));
    snoop_armed = 1'b0;
    return;
  end
  n0 = longint'(snoop_probe_tick);
  n1 = n0 + 2048;
  edge_load = snoop_edge_of(n1 - 512);
  edge_end = snoop_edge_of(n1);

  // Stop of the source, placed by the measured lead of the host path
  due = (kind == SnoopAtLoad) ? n1 + 256 : n1;
  if (kind != SnoopNone) begin
    wr(KG_CMD_APPLY_TICK, 32'(due));
    call = ((kind == SnoopAtLoad || kind == SnoopAtLoadDue) ? edge_load + snoop_load_lead :
        edge_end) + offset -
        snoop_issue_lead;
    if (longint'(cycle) >= call) begin
      fail($sformatf("%s: too late to place the stop (edge %0d, wanted %0d)", label, cycle, call));
      snoop_armed = 1'b0;
      return;
    end
    snoop_wait_edge(call);
    snoop_issue(KG_CMD_ISSUE_CHAN(source) | KG_CMD_ISSUE_STOP | KG_CMD_ISSUE_TIMED);
  end
  wait_tick(due + 300);
  snoop_armed = 1'b0;

  rd(KG_HO_STATUS, status);
  note($sformatf(
       "%s: n0 %0d (%0d probes), load offered %0d and taken %0d, stop offered %0d and taken %0d (tick %0d), edges from n1 - 512 %0d and from n1 %0d, response %0d, HO_STATUS %h",
       label, n0, snoop_probes, snoop_load_offer - edge_load, snoop_load_take - edge_load,
       snoop_host_offer - edge_load, snoop_host_take - edge_load, snoop_host_tick, edge_load,
       edge_end, snoop_rsp_edge - edge_end, status));
  check(snoop_rsp_count == 1, $sformatf("%s: %0d responses", label, snoop_rsp_count));
  check(KG_HO_STATUS_TARGET(status) == SnoopTarget, $sformatf(
        "%s: HO_STATUS %h names another target", label, status));

  if (kind == SnoopNone) begin
    // Undisturbed handover: load for n1, response one cycle after n1
    snoop_load_lead = int'(snoop_load_offer - edge_load);
    snoop_load_wait = int'(snoop_load_take - snoop_load_offer);
    check(KG_HO_STATUS_CODE(status) == HoDone, $sformatf("%s: HO_STATUS %h", label, status));
    check(snoop_load_take >= 0 && snoop_load_tick == 32'(n1), $sformatf(
          "%s: load taken at edge %0d for tick %0d, expected for %0d", label, snoop_load_take,
          snoop_load_tick, n1));
    check(snoop_stop_take < 0, $sformatf("%s: a stop from the handover", label));
    chan_state(SnoopTarget, state);
    check((state & KG_CHAN_STATE_ACTIVE) != 0 && KG_CHAN_STATE_GEN(state) == 32'(gen_target + 8'd1),
          $sformatf("%s: target state %h after the load, generation %0d before", label, state,
                    gen_target));
  end else begin
    logic taken_before_load;
    check(snoop_host_take >= 0, $sformatf("%s: stop never taken", label));
    // The load leaves when it is first offered, and an offer is never withdrawn
    taken_before_load = snoop_load_offer < 0 || snoop_host_take < snoop_load_offer;
    if (snoop_host_take == snoop_load_take)
      fail($sformatf("%s: stop and load taken in one edge", label));
    else if (taken_before_load) begin
      // Taken between the source's probe and the load's offer: refused, no load
      check(KG_HO_STATUS_CODE(status) == HoNotSynced, $sformatf(
            "%s: stop taken before the load, HO_STATUS %h, expected not synced", label, status));
      check(snoop_load_take < 0, $sformatf("%s: load taken at edge %0d after the stop", label,
                                           snoop_load_take - edge_load));
      check(snoop_stop_take < 0, $sformatf("%s: stop of the target after a refusal", label));
      chan_state(SnoopTarget, state);
      check(((state & KG_CHAN_STATE_ACTIVE) != 0) == target_active &&
            KG_CHAN_STATE_GEN(state) == 32'(gen_target), $sformatf(
            "%s: target state %h after a refusal, generation %0d before", label, state,
            gen_target));
    end else if (snoop_host_tick < n1 && due <= n1) begin
      // After the load left and due by n1: the target is stopped at n1
      check(KG_HO_STATUS_CODE(status) == HoNotSynced, $sformatf(
            "%s: stop taken after the load at tick %0d, HO_STATUS %h, expected not synced", label,
            snoop_host_tick, status));
      check(snoop_stop_take >= 0 && snoop_stop_chan == ChanW'(SnoopTarget) &&
            snoop_stop_tick == 32'(n1), $sformatf(
            "%s: target stop at edge %0d for channel %0d tick %0d, expected channel %0d tick %0d",
            label, snoop_stop_take, snoop_stop_chan, snoop_stop_tick, SnoopTarget, n1));
      chan_state(SnoopTarget, state);
      check((state & KG_CHAN_STATE_ACTIVE) == 0, $sformatf(
            "%s: target state %h after its stop", label, state));
    end else begin
      // After the load, and due after n1 or taken from n1 on: done
      check(KG_HO_STATUS_CODE(status) == HoDone, $sformatf(
            "%s: stop taken after the load at tick %0d, due %0d, HO_STATUS %h, expected done",
            label, snoop_host_tick, due, status));
      check(snoop_stop_take < 0, $sformatf("%s: stop of the target after a done handover", label));
      chan_state(SnoopTarget, state);
      check((state & KG_CHAN_STATE_ACTIVE) != 0 &&
            KG_CHAN_STATE_GEN(state) == 32'(gen_target + 8'd1), $sformatf(
            "%s: target state %h after the load, generation %0d before", label, state,
            gen_target));
    end

    // The stop's own effect: the source is idle with its generation moved on
    chan_state(source, state);
    check((state & KG_CHAN_STATE_ACTIVE) == 0 && KG_CHAN_STATE_GEN(state) == 32'(gen_source + 8'd1),
          $sformatf("%s: source state %h after its stop, generation %0d before", label, state,
                    gen_source));
  end
  if (errors != errors_before) snoop_failed_cases++;
endtask

// The cases that meet the load at the command bus are a test of their own
// (top_ho_snoop_wait), because the seven sources of the small build cannot
// serve every case in one run
task automatic test_ho_snoop(input logic at_bus);
  logic [31:0] data, state;
  load_setup({out_dir, "/setup.txt"});
  reset_with_waiting_access(KG_IRQ_ENABLE, 32'h0, KG_ID, data);
  start_adc(out_dir);
  load_code_memory(1'b0);
  for (int chan = 0; chan <= SnoopTarget; chan++) configure_channel(chan);
  ring_start(0, MeasBase, 64, MeasHead, 4, 20_000);
  ring_start(1, PromptBase, 256, PromptHead, 16, 20_000);
  for (int chan = 0; chan < SnoopSources; chan++) start_channel(chan);
  snoop_calibrate_host();

  step_begin("secondary sync");
  for (int chan = 0; chan < SnoopSources && !step_failed; chan++)
    poll_state(chan, TrackSyncedMask, TrackSynced, 160 * 24_000, state);
  if (step_failed) return;

  // Source 0 keeps its run through the undisturbed handover
  step_begin("handovers");
  snoop_case(0, SnoopNone, 0);
  note($sformatf("undisturbed load offered %0d edges after n1 - 512, taken %0d after that",
                 snoop_load_lead, snoop_load_wait));
  if (at_bus) begin
    snoop_case(0, SnoopAtLoad, -1);
    snoop_case(1, SnoopAtLoad, 0);
    snoop_case(2, SnoopAtLoad, -2);
    snoop_case(3, SnoopAtLoad, -3);
    snoop_case(4, SnoopAtLoadDue, -1);
    snoop_case(5, SnoopAtLoadDue, 0);
  end else begin
    snoop_case(0, SnoopAtEnd, -2);
    snoop_case(1, SnoopAtEnd, -1);
    snoop_case(2, SnoopAtEnd, 0);
    snoop_case(3, SnoopAtEnd, 1);
    snoop_case(4, SnoopAtLoad, 1);
    snoop_case(5, SnoopAtLoad, 2);
    snoop_case(6, SnoopAtLoad, 3);
  end
  note($sformatf("%0d handover cases, %0d with errors", snoop_cases, snoop_failed_cases));
endtask
