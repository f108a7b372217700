// Host interface. The AXI4-Lite front end feeds one register bus, decoded
// here into the global registers, the channel configuration, the command block
// and the windows onto unit tables and RAMs. Measurement and prompt records go
// to two DMA rings sharing one AXI4 write master.
module kg_host
  import kg_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped,
    parameter type axil_req_t = kg_axil_req_t,
    parameter type axil_rsp_t = kg_axil_rsp_t,
    parameter type axi_req_t = kg_axi_req_t,
    parameter type axi_rsp_t = kg_axi_rsp_t,
    localparam int unsigned NumChan = Cfg.num_engines * SlotsPerEngine
) (
    input logic clk,
    input logic rst_n,

    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    output axi_req_t  m_axi_req,
    input  axi_rsp_t  m_axi_rsp,
    output logic      irq,

    input logic [TimeW-1:0] time_now,

    // Configuration and parameter words
    output kg_chan_cfg_t     chan_cfg    [NumChan],
    output kg_corr_cfg_t     corr_cfg    [NumChan],
    output kg_coh_cfg_t      coh_cfg     [NumChan],
    output kg_disc_cfg_t     disc_cfg    [NumChan],
    output kg_loop_cfg_t     loop_cfg    [NumChan],
    output kg_lock_cfg_t     lock_cfg    [NumChan],
    output kg_handover_cfg_t handover_cfg[NumChan],
    output logic [NumChan-1:0] taps_commit,
    output kg_word_t     fe_param_e1 [  FeParamWords],
    output kg_word_t     fe_param_e5a[  FeParamWords],
    output kg_word_t     trk_param   [ TrkParamWords],
    output kg_word_t     acq_param   [ AcqParamWords],
    output kg_word_t     meas_param  [MeasParamWords],

    // Channel state
    input logic           [NumChan-1:0] chan_active,
    input logic           [   GenW-1:0] chan_gen   [NumChan],
    input kg_lock_flags_t               lock_flags [NumChan],
    input kg_verdict_t                  verdict,
    input logic                         verdict_valid,

    // Commands, handover and acquisition
    output kg_nco_cmd_t      host_cmd,
    output logic             host_cmd_valid,
    input  logic             host_cmd_ready,
    output kg_handover_req_t ho_req,
    output logic             ho_req_valid,
    input  logic             ho_req_ready,
    input  kg_handover_rsp_t ho_rsp,
    input  logic             ho_rsp_valid,
    output kg_acq_job_t      acq_job,
    output logic             acq_job_valid,
    input  logic             acq_job_ready,
    input  kg_acq_result_t   acq_result,
    input  logic             acq_result_valid,

    // Table and RAM windows
    output kg_mem_req_t acq_rd_req,
    output logic        acq_rd_req_valid,
    input  logic        acq_rd_req_ready,
    input  kg_mem_rsp_t acq_rd_rsp,
    input  logic        acq_rd_rsp_valid,
    output kg_mem_req_t code_req,
    output logic        code_req_valid,
    input  logic        code_req_ready,
    input  kg_mem_rsp_t code_rsp,
    input  logic        code_rsp_valid,
    output kg_mem_req_t loop_tbl_req,
    output logic        loop_tbl_req_valid,
    input  logic        loop_tbl_req_ready,
    input  kg_mem_rsp_t loop_tbl_rsp,
    input  logic        loop_tbl_rsp_valid,
    output kg_mem_req_t fe_e1_rd_req,
    output logic        fe_e1_rd_req_valid,
    input  logic        fe_e1_rd_req_ready,
    input  kg_mem_rsp_t fe_e1_rd_rsp,
    input  logic        fe_e1_rd_rsp_valid,
    output kg_mem_req_t fe_e5a_rd_req,
    output logic        fe_e5a_rd_req_valid,
    input  logic        fe_e5a_rd_req_ready,
    input  kg_mem_rsp_t fe_e5a_rd_rsp,
    input  logic        fe_e5a_rd_rsp_valid,

    // Records
    input  kg_prompt_t   prompt,
    input  logic         prompt_valid,
    input  kg_meas_rec_t meas_rec,
    input  logic         meas_rec_valid,
    output logic         meas_rec_ready,

    input logic [TimeW-1:0] pps_stamp,
    input logic [      1:0] pps_phase,

    // Events
    input kg_fe_events_t   fe_e1_events,
    input kg_fe_events_t   fe_e5a_events,
    input kg_corr_events_t corr_events,
    input kg_trk_events_t  trk_events,
    input kg_acq_events_t  acq_events,
    input kg_meas_events_t meas_events,
    input logic [ExtEvents-1:0] ext_events
);

  localparam int unsigned BusAddrW = 21;
  localparam int unsigned NumRings = 2;
  localparam int unsigned NumWindows = 5;
  localparam int unsigned BeatsW = 5;
  localparam int unsigned MeasBeats = $bits(kg_meas_rec_t) / AxiDataW;
  localparam int unsigned PromptBeats = $bits(kg_prompt_rec_t) / AxiDataW;
  // One prompt per channel, so a burst of every channel dumping in one tick
  // never drops at the ring input
  localparam int unsigned PromptSkid = NumChan;

  // Targets of the register bus
  typedef enum logic [2:0] {
    TgtNone,
    TgtRegs,
    TgtChan,
    TgtCmd,
    TgtWindow
  } target_e;

  // ---------------------------------------------------------------------------
  // AXI4-Lite front end and decode
  // ---------------------------------------------------------------------------

  logic bus_valid;
  logic bus_write;
  logic [BusAddrW-1:0] bus_addr;
  logic [AxilDataW-1:0] bus_wdata;
  logic [AxilDataW/8-1:0] bus_wstrb;
  logic bus_rsp_valid;
  logic [AxilDataW-1:0] bus_rsp_data;
  logic bus_rsp_err;

  kg_host_axil #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .BusAddrW  (BusAddrW)
  ) u_axil (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axil_req   (s_axil_req),
      .s_axil_rsp   (s_axil_rsp),
      .bus_valid    (bus_valid),
      .bus_write    (bus_write),
      .bus_addr     (bus_addr),
      .bus_wdata    (bus_wdata),
      .bus_wstrb    (bus_wstrb),
      .bus_rsp_valid(bus_rsp_valid),
      .bus_rsp_data (bus_rsp_data),
      .bus_rsp_err  (bus_rsp_err)
  );

  target_e target;
  logic [2:0] window;

  always_comb begin
    target = TgtNone;
    window = '0;
    if (bus_addr[1:0] == 2'b00) begin
      unique case (bus_addr[20:18])
        3'd0: begin
          unique case (bus_addr[17:12])
            6'd0: target = TgtRegs;
            6'd1, 6'd2: target = TgtChan;
            6'd3: target = TgtCmd;
            default: target = TgtNone;
          endcase
        end
        3'd1, 3'd2, 3'd3, 3'd4, 3'd5: begin
          target = TgtWindow;
          window = bus_addr[20:18] - 3'd1;
        end
        default: target = TgtNone;
      endcase
    end
  end

  // Unmapped accesses answer SLVERR at once
  logic none_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      none_rsp <= 1'b0;
    end else begin
      none_rsp <= bus_valid && (target == TgtNone);
    end
  end

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------

  logic regs_rsp_valid;
  logic [AxilDataW-1:0] regs_rsp_data;
  logic regs_rsp_err;
  logic handover_done;
  logic [24:0] event_bits;
  logic acq_job_refused;
  logic acq_job_refused_q;
  kg_acq_events_t acq_events_all;

  // kg_acq raises no queue-full event while it is not yet open, so a refused
  // submit raises one here too. Our refusal is delayed by a cycle to meet
  // kg_acq's registered event for the same offer, so the two give one pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_job_refused_q <= 1'b0;
    end else begin
      acq_job_refused_q <= acq_job_refused;
    end
  end

  always_comb begin
    acq_events_all = acq_events;
    acq_events_all.queue_full = acq_events.queue_full || acq_job_refused_q;
  end

  assign event_bits = {
    meas_events, acq_events_all, trk_events, corr_events, fe_e5a_events, fe_e1_events
  };

  logic ring_enable[NumRings];
  logic [31:0] ring_base[NumRings];
  logic [15:0] ring_size[NumRings];
  logic [31:0] ring_head_addr[NumRings];
  logic [15:0] ring_tail[NumRings];
  logic [15:0] ring_coal_count[NumRings];
  logic [31:0] ring_coal_time[NumRings];
  logic ring_seq_load[NumRings];
  logic [31:0] ring_seq_value;
  logic [15:0] ring_head[NumRings];
  logic [31:0] ring_seq[NumRings];
  logic ring_halted[NumRings];
  logic ring_running[NumRings];
  logic ring_busy[NumRings];
  logic [1:0] ring_err_resp[NumRings];
  logic ring_notify[NumRings];
  logic ring_halt[NumRings];
  logic [1:0] ring_drop_full[NumRings];
  logic [1:0] ring_drop_fifo[NumRings];

  kg_host_regs #(
      .NumChan   (NumChan),
      .NumEngines(Cfg.num_engines)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .sel            (bus_valid && (target == TgtRegs)),
      .write          (bus_write),
      .addr           (bus_addr[11:0]),
      .wdata          (bus_wdata),
      .wstrb          (bus_wstrb),
      .rsp_valid      (regs_rsp_valid),
      .rsp_data       (regs_rsp_data),
      .rsp_err        (regs_rsp_err),
      .fe_param_e1    (fe_param_e1),
      .fe_param_e5a   (fe_param_e5a),
      .trk_param      (trk_param),
      .acq_param      (acq_param),
      .meas_param     (meas_param),
      .time_now       (time_now),
      .pps_stamp      (pps_stamp),
      .pps_phase      (pps_phase),
      .chan_active    (chan_active),
      .event_bits     (event_bits),
      .ext_event_bits (ext_events),
      .handover_done  (handover_done),
      .ring_enable    (ring_enable),
      .ring_base      (ring_base),
      .ring_size      (ring_size),
      .ring_head_addr (ring_head_addr),
      .ring_tail      (ring_tail),
      .ring_coal_count(ring_coal_count),
      .ring_coal_time (ring_coal_time),
      .ring_seq_load  (ring_seq_load),
      .ring_seq_value (ring_seq_value),
      .ring_head      (ring_head),
      .ring_seq       (ring_seq),
      .ring_halted    (ring_halted),
      .ring_running   (ring_running),
      .ring_busy      (ring_busy),
      .ring_err_resp  (ring_err_resp),
      .ring_notify    (ring_notify),
      .ring_halt      (ring_halt),
      .ring_drop_full (ring_drop_full),
      .ring_drop_fifo (ring_drop_fifo),
      .irq            (irq)
  );

  // ---------------------------------------------------------------------------
  // Channel configuration and commands
  // ---------------------------------------------------------------------------

  logic chan_rsp_valid;
  logic [AxilDataW-1:0] chan_rsp_data;
  logic chan_rsp_err;

  kg_host_chan #(
      .NumChan(NumChan)
  ) u_chan (
      .clk        (clk),
      .rst_n      (rst_n),
      .sel        (bus_valid && (target == TgtChan)),
      .write      (bus_write),
      .addr       ({bus_addr[13], bus_addr[11:0]}),
      .wdata      (bus_wdata),
      .wstrb      (bus_wstrb),
      .rsp_valid  (chan_rsp_valid),
      .rsp_data   (chan_rsp_data),
      .rsp_err    (chan_rsp_err),
      .chan_cfg   (chan_cfg),
      .taps_commit(taps_commit),
      .chan_active(chan_active),
      .chan_gen   (chan_gen),
      .lock_flags (lock_flags),
      .verdict    (verdict),
      .verdict_valid(verdict_valid)
  );

  logic cmd_rsp_valid;
  logic [AxilDataW-1:0] cmd_rsp_data;
  logic cmd_rsp_err;
  kg_code_cfg_t chan_code[NumChan];

  kg_host_cmd #(
      .NumChan(NumChan)
  ) u_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .sel             (bus_valid && (target == TgtCmd)),
      .write           (bus_write),
      .addr            (bus_addr[11:0]),
      .wdata           (bus_wdata),
      .wstrb           (bus_wstrb),
      .rsp_valid       (cmd_rsp_valid),
      .rsp_data        (cmd_rsp_data),
      .rsp_err         (cmd_rsp_err),
      .time_now        (time_now[TickW-1:0]),
      .chan_gen        (chan_gen),
      .chan_code       (chan_code),
      .host_cmd        (host_cmd),
      .host_cmd_valid  (host_cmd_valid),
      .host_cmd_ready  (host_cmd_ready),
      .ho_req          (ho_req),
      .ho_req_valid    (ho_req_valid),
      .ho_req_ready    (ho_req_ready),
      .ho_rsp          (ho_rsp),
      .ho_rsp_valid    (ho_rsp_valid),
      .handover_done   (handover_done),
      .acq_job         (acq_job),
      .acq_job_valid   (acq_job_valid),
      .acq_job_ready   (acq_job_ready),
      .acq_job_refused (acq_job_refused),
      .acq_result      (acq_result),
      .acq_result_valid(acq_result_valid)
  );

  // ---------------------------------------------------------------------------
  // Windows: code memory, loop table, front-end histograms, acquisition map
  // ---------------------------------------------------------------------------

  kg_mem_req_t win_req[NumWindows];
  logic win_req_valid[NumWindows];
  logic win_req_ready[NumWindows];
  kg_mem_rsp_t win_rsp[NumWindows];
  logic win_rsp_valid[NumWindows];
  logic win_out_valid[NumWindows];
  logic [AxilDataW-1:0] win_out_data[NumWindows];
  logic win_out_err[NumWindows];

  always_comb begin
    code_req = win_req[0];
    code_req_valid = win_req_valid[0];
    win_req_ready[0] = code_req_ready;
    win_rsp[0] = code_rsp;
    win_rsp_valid[0] = code_rsp_valid;

    loop_tbl_req = win_req[1];
    loop_tbl_req_valid = win_req_valid[1];
    win_req_ready[1] = loop_tbl_req_ready;
    win_rsp[1] = loop_tbl_rsp;
    win_rsp_valid[1] = loop_tbl_rsp_valid;

    fe_e1_rd_req = win_req[2];
    fe_e1_rd_req_valid = win_req_valid[2];
    win_req_ready[2] = fe_e1_rd_req_ready;
    win_rsp[2] = fe_e1_rd_rsp;
    win_rsp_valid[2] = fe_e1_rd_rsp_valid;

    fe_e5a_rd_req = win_req[3];
    fe_e5a_rd_req_valid = win_req_valid[3];
    win_req_ready[3] = fe_e5a_rd_req_ready;
    win_rsp[3] = fe_e5a_rd_rsp;
    win_rsp_valid[3] = fe_e5a_rd_rsp_valid;

    acq_rd_req = win_req[4];
    acq_rd_req_valid = win_req_valid[4];
    win_req_ready[4] = acq_rd_req_ready;
    win_rsp[4] = acq_rd_rsp;
    win_rsp_valid[4] = acq_rd_rsp_valid;
  end

  for (genvar w = 0; w < NumWindows; w++) begin : g_window
    kg_host_win u_win (
        .clk          (clk),
        .rst_n        (rst_n),
        .sel          (bus_valid && (target == TgtWindow) && (window == 3'(w))),
        .write        (bus_write),
        .word_addr    (bus_addr[17:2]),
        .wdata        (bus_wdata),
        .rsp_valid    (win_out_valid[w]),
        .rsp_data     (win_out_data[w]),
        .rsp_err      (win_out_err[w]),
        .mem_req      (win_req[w]),
        .mem_req_valid(win_req_valid[w]),
        .mem_req_ready(win_req_ready[w]),
        .mem_rsp      (win_rsp[w]),
        .mem_rsp_valid(win_rsp_valid[w])
    );
  end

  // Response merge: only the addressed block answers
  always_comb begin
    bus_rsp_valid = none_rsp || regs_rsp_valid || chan_rsp_valid || cmd_rsp_valid;
    bus_rsp_data  = regs_rsp_data | chan_rsp_data | cmd_rsp_data;
    bus_rsp_err   = none_rsp || regs_rsp_err || chan_rsp_err || cmd_rsp_err;
    for (int w = 0; w < NumWindows; w++) begin
      bus_rsp_valid |= win_out_valid[w];
      bus_rsp_data |= win_out_data[w];
      bus_rsp_err |= win_out_err[w];
    end
  end

  // ---------------------------------------------------------------------------
  // Rings
  // ---------------------------------------------------------------------------

  // Prompt records never wait: a skid of one prompt per channel absorbs a
  // burst of dumps. We keep it in a 512-entry two-port RAM, the smallest
  // macro, and hold its occupancy to PromptSkid, because a flop array of that
  // size needs a read select with thousands of loads.
  localparam int unsigned SkidRamDepth = 512;
  localparam int unsigned SkidWidth = 32 * (($bits(kg_prompt_t) + 31) / 32);
  localparam int unsigned SkidCountW = $clog2(SkidRamDepth + 2);

  kg_prompt_t prompt_head;
  logic prompt_head_valid;
  logic prompt_skid_ready;
  logic prompt_lost;
  logic prompt_take;
  kg_prompt_rec_t prompt_rec;
  logic [SkidWidth-1:0] skid_out;
  logic [SkidCountW-1:0] skid_count;
  logic skid_room;
  logic skid_in_ready;

  assign skid_room = skid_count < SkidCountW'(PromptSkid);
  assign prompt_skid_ready = skid_in_ready && skid_room;

  kg_fifo #(
      .Depth(SkidRamDepth),
      .Width(SkidWidth)
  ) u_prompt_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (SkidWidth'(prompt)),
      .in_valid (prompt_valid && skid_room),
      .in_ready (skid_in_ready),
      .out_data (skid_out),
      .out_valid(prompt_head_valid),
      .out_ready(prompt_take),
      .count    (skid_count)
  );

  assign prompt_head = kg_prompt_t'(skid_out[$bits(kg_prompt_t)-1:0]);
  assign prompt_lost = prompt_valid && !prompt_skid_ready;

  logic unused_skid_pad;
  assign unused_skid_pad = ^skid_out[SkidWidth-1:$bits(kg_prompt_t)];

  always_comb begin
    prompt_rec = '0;
    prompt_rec.kind = 8'd2;
    prompt_rec.chan = 8'(prompt_head.chan);
    prompt_rec.gen = prompt_head.gen;
    prompt_rec.sec_chip = 8'(prompt_head.sec_chip);
    prompt_rec.tick = prompt_head.tick;
    prompt_rec.pilot_i = 32'(prompt_head.pilot.i);
    prompt_rec.pilot_q = 32'(prompt_head.pilot.q);
    prompt_rec.data_i = 32'(prompt_head.data.i);
    prompt_rec.data_q = 32'(prompt_head.data.q);
  end

  logic req_valid[NumRings];
  logic [1:0] req_kind[NumRings];
  logic [AxiAddrW-1:0] req_addr[NumRings];
  logic [BeatsW-1:0] req_beats[NumRings];
  logic [4:0] req_records[NumRings];
  logic [15:0] req_head[NumRings];
  logic req_grant[NumRings];
  logic [AxiDataW-1:0] beat_data[NumRings];
  logic beat_valid[NumRings];
  logic beat_pop[NumRings];
  logic done_valid[NumRings];
  logic done_head[NumRings];
  logic [4:0] done_records[NumRings];
  logic [15:0] done_head_value[NumRings];
  logic [1:0] done_resp[NumRings];

  kg_host_ring #(
      .RecBeats (MeasBeats),
      .FifoDepth(Cfg.ring_fifo_depth),
      .NoStall  (1'b0)
  ) u_meas_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_rec         (meas_rec),
      .in_valid       (meas_rec_valid),
      .in_ready       (meas_rec_ready),
      .in_lost        (1'b0),
      .enable         (ring_enable[0]),
      .base           (ring_base[0]),
      .size           (ring_size[0]),
      .head_addr      (ring_head_addr[0]),
      .tail           (ring_tail[0]),
      .coal_count     (ring_coal_count[0]),
      .coal_time      (ring_coal_time[0]),
      .seq_load       (ring_seq_load[0]),
      .seq_value      (ring_seq_value),
      .head           (ring_head[0]),
      .seq            (ring_seq[0]),
      .halted         (ring_halted[0]),
      .running        (ring_running[0]),
      .busy           (ring_busy[0]),
      .err_resp       (ring_err_resp[0]),
      .notify         (ring_notify[0]),
      .halt_event     (ring_halt[0]),
      .drop_full      (ring_drop_full[0]),
      .drop_fifo      (ring_drop_fifo[0]),
      .req_valid      (req_valid[0]),
      .req_kind       (req_kind[0]),
      .req_addr       (req_addr[0]),
      .req_beats      (req_beats[0]),
      .req_records    (req_records[0]),
      .req_head       (req_head[0]),
      .req_grant      (req_grant[0]),
      .beat_data      (beat_data[0]),
      .beat_valid     (beat_valid[0]),
      .beat_pop       (beat_pop[0]),
      .done_valid     (done_valid[0]),
      .done_head      (done_head[0]),
      .done_records   (done_records[0]),
      .done_head_value(done_head_value[0]),
      .done_resp      (done_resp[0])
  );

  kg_host_ring #(
      .RecBeats (PromptBeats),
      .FifoDepth(Cfg.ring_fifo_depth),
      .NoStall  (1'b1)
  ) u_prompt_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_rec         (prompt_rec),
      .in_valid       (prompt_head_valid),
      .in_ready       (prompt_take),
      .in_lost        (prompt_lost),
      .enable         (ring_enable[1]),
      .base           (ring_base[1]),
      .size           (ring_size[1]),
      .head_addr      (ring_head_addr[1]),
      .tail           (ring_tail[1]),
      .coal_count     (ring_coal_count[1]),
      .coal_time      (ring_coal_time[1]),
      .seq_load       (ring_seq_load[1]),
      .seq_value      (ring_seq_value),
      .head           (ring_head[1]),
      .seq            (ring_seq[1]),
      .halted         (ring_halted[1]),
      .running        (ring_running[1]),
      .busy           (ring_busy[1]),
      .err_resp       (ring_err_resp[1]),
      .notify         (ring_notify[1]),
      .halt_event     (ring_halt[1]),
      .drop_full      (ring_drop_full[1]),
      .drop_fifo      (ring_drop_fifo[1]),
      .req_valid      (req_valid[1]),
      .req_kind       (req_kind[1]),
      .req_addr       (req_addr[1]),
      .req_beats      (req_beats[1]),
      .req_records    (req_records[1]),
      .req_head       (req_head[1]),
      .req_grant      (req_grant[1]),
      .beat_data      (beat_data[1]),
      .beat_valid     (beat_valid[1]),
      .beat_pop       (beat_pop[1]),
      .done_valid     (done_valid[1]),
      .done_head      (done_head[1]),
      .done_records   (done_records[1]),
      .done_head_value(done_head_value[1]),
      .done_resp      (done_resp[1])
  );

  kg_host_dma #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_axi_req      (m_axi_req),
      .m_axi_rsp      (m_axi_rsp),
      .req_valid      (req_valid),
      .req_kind       (req_kind),
      .req_addr       (req_addr),
      .req_beats      (req_beats),
      .req_records    (req_records),
      .req_head       (req_head),
      .req_grant      (req_grant),
      .beat_data      (beat_data),
      .beat_valid     (beat_valid),
      .beat_pop       (beat_pop),
      .done_valid     (done_valid),
      .done_head      (done_head),
      .done_records   (done_records),
      .done_head_value(done_head_value),
      .done_resp      (done_resp)
  );

  // Per-unit views of the active configuration
  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      chan_code[c] = kg_code_of(chan_cfg[c]);
      corr_cfg[c] = kg_corr_cfg_of(chan_cfg[c]);
      coh_cfg[c] = kg_coh_cfg_of(chan_cfg[c]);
      disc_cfg[c] = kg_disc_cfg_of(chan_cfg[c]);
      loop_cfg[c] = kg_loop_cfg_of(chan_cfg[c]);
      lock_cfg[c] = kg_lock_cfg_of(chan_cfg[c]);
      handover_cfg[c] = kg_handover_cfg_of(chan_cfg[c]);
    end
  end

  // Assertions
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        none_rsp,
        regs_rsp_valid,
        chan_rsp_valid,
        cmd_rsp_valid,
        win_out_valid[0],
        win_out_valid[1],
        win_out_valid[2],
        win_out_valid[3],
        win_out_valid[4]
      }
  ));
  a_prompt_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    prompt_valid |-> prompt_skid_ready || prompt_lost);
  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n) skid_count <= SkidCountW'(PromptSkid));

endmodule
