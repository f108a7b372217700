// kg_host unit test: register map, commands, windows, counters and interrupt,
// and both DMA rings against a memory that stalls and answers out of order
module tb_host;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgSmall;
  localparam int NumChan = Cfg.num_engines * SlotsPerEngine;
  localparam longint Watchdog = 64'd4_000_000;

  // Register offsets
  localparam logic [31:0] RegId = 32'h000;
  localparam logic [31:0] RegVersion = 32'h004;
  localparam logic [31:0] RegControl = 32'h008;
  localparam logic [31:0] RegStatus = 32'h00C;
  localparam logic [31:0] RegIrqEnable = 32'h010;
  localparam logic [31:0] RegStatusExt = 32'h040;
  localparam logic [31:0] RegIrqEnableExt = 32'h044;
  localparam logic [31:0] RegIrqPendingExt = 32'h048;
  localparam logic [31:0] RegExtCounter = 32'h280;
  localparam logic [31:0] RegFeParamE1 = 32'h100;
  localparam logic [31:0] RegTrkParam = 32'h140;
  localparam logic [31:0] RegMeasParam = 32'h1A0;
  localparam logic [31:0] RegFeParamE5a = 32'h120;
  localparam logic [31:0] RegAcqParam = 32'h180;
  localparam logic [31:0] RegCounter = 32'h200;
  localparam logic [31:0] RegRing = 32'h400;
  localparam logic [31:0] RingCtrl = 32'h00;
  localparam logic [31:0] RingBase = 32'h04;
  localparam logic [31:0] RingSize = 32'h08;
  localparam logic [31:0] RingHeadAddr = 32'h0C;
  localparam logic [31:0] RingTail = 32'h10;
  localparam logic [31:0] RingHead = 32'h14;
  localparam logic [31:0] RingStatus = 32'h18;
  localparam logic [31:0] RingSeq = 32'h1C;
  localparam logic [31:0] RingDropFull = 32'h20;
  localparam logic [31:0] RingDropFifo = 32'h24;
  localparam logic [31:0] RingCoalCount = 32'h28;
  localparam logic [31:0] RingCoalTime = 32'h2C;
  localparam logic [31:0] RegChan = 32'h1000;
  localparam logic [31:0] RegChanActive = 32'h2000;
  localparam logic [31:0] RegCmd = 32'h3000;
  localparam logic [31:0] WinCode = 32'h40000;
  localparam logic [31:0] WinFeE1 = 32'hC0000;
  localparam logic [31:0] WinAcq = 32'h140000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL tb_host: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  // ---------------------------------------------------------------------------
  // DUT and models
  // ---------------------------------------------------------------------------

  kg_axil_req_t s_axil_req;
  kg_axil_rsp_t s_axil_rsp;
  kg_axi_req_t m_axi_req;
  kg_axi_rsp_t m_axi_rsp;
  logic irq;
  logic [TimeW-1:0] time_now;
  kg_chan_cfg_t chan_cfg[NumChan];
  kg_corr_cfg_t corr_cfg[NumChan];
  kg_coh_cfg_t coh_cfg[NumChan];
  kg_disc_cfg_t disc_cfg[NumChan];
  logic [NumChan-1:0] taps_commit;
  kg_handover_cfg_t handover_cfg[NumChan];
  kg_lock_cfg_t lock_cfg[NumChan];
  kg_loop_cfg_t loop_cfg[NumChan];
  kg_word_t fe_param_e1[FeParamWords];
  kg_word_t fe_param_e5a[FeParamWords];
  kg_word_t trk_param[TrkParamWords];
  kg_word_t acq_param[AcqParamWords];
  kg_word_t meas_param[MeasParamWords];
  logic [NumChan-1:0] chan_active;
  kg_verdict_t verdict = '0;
  logic verdict_valid = 1'b0;
  logic [GenW-1:0] chan_gen[NumChan];
  kg_lock_flags_t lock_flags[NumChan];
  kg_nco_cmd_t host_cmd;
  logic host_cmd_valid;
  logic host_cmd_ready;
  kg_handover_req_t ho_req;
  logic ho_req_valid;
  logic ho_req_ready;
  kg_handover_rsp_t ho_rsp;
  logic ho_rsp_valid;
  kg_acq_job_t acq_job;
  logic acq_job_valid;
  logic acq_job_ready;
  kg_acq_result_t acq_result;
  logic acq_result_valid;
  kg_mem_req_t win_req[5];
  logic win_req_valid[5];
  logic win_req_ready[5];
  kg_mem_rsp_t win_rsp[5];
  logic win_rsp_valid[5];
  kg_prompt_t prompt;
  logic prompt_valid;
  kg_meas_rec_t meas_rec;
  logic meas_rec_valid;
  logic meas_rec_ready;
  logic [TimeW-1:0] pps_stamp;
  logic [1:0] pps_phase;
  kg_fe_events_t fe_e1_events;
  kg_fe_events_t fe_e5a_events;
  kg_corr_events_t corr_events;
  kg_trk_events_t trk_events;
  kg_acq_events_t acq_events;
  kg_meas_events_t meas_events;
  logic [ExtEvents-1:0] ext_events;

  kg_host #(
      .Cfg(Cfg)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_req         (s_axil_req),
      .s_axil_rsp         (s_axil_rsp),
      .m_axi_req          (m_axi_req),
      .m_axi_rsp          (m_axi_rsp),
      .irq                (irq),
      .time_now           (time_now),
      .chan_cfg           (chan_cfg),
      .corr_cfg           (corr_cfg),
      .coh_cfg            (coh_cfg),
      .disc_cfg           (disc_cfg),
      .loop_cfg           (loop_cfg),
      .lock_cfg           (lock_cfg),
      .handover_cfg       (handover_cfg),
      .taps_commit        (taps_commit),
      .fe_param_e1        (fe_param_e1),
      .fe_param_e5a       (fe_param_e5a),
      .trk_param          (trk_param),
      .acq_param          (acq_param),
      .meas_param         (meas_param),
      .chan_active        (chan_active),
      .verdict            (verdict),
      .verdict_valid      (verdict_valid),
      .chan_gen           (chan_gen),
      .lock_flags         (lock_flags),
      .host_cmd           (host_cmd),
      .host_cmd_valid     (host_cmd_valid),
      .host_cmd_ready     (host_cmd_ready),
      .ho_req             (ho_req),
      .ho_req_valid       (ho_req_valid),
      .ho_req_ready       (ho_req_ready),
      .ho_rsp             (ho_rsp),
      .ho_rsp_valid       (ho_rsp_valid),
      .acq_job            (acq_job),
      .acq_job_valid      (acq_job_valid),
      .acq_job_ready      (acq_job_ready),
      .acq_result         (acq_result),
      .acq_result_valid   (acq_result_valid),
      .acq_rd_req         (win_req[4]),
      .acq_rd_req_valid   (win_req_valid[4]),
      .acq_rd_req_ready   (win_req_ready[4]),
      .acq_rd_rsp         (win_rsp[4]),
      .acq_rd_rsp_valid   (win_rsp_valid[4]),
      .code_req           (win_req[0]),
      .code_req_valid     (win_req_valid[0]),
      .code_req_ready     (win_req_ready[0]),
      .code_rsp           (win_rsp[0]),
      .code_rsp_valid     (win_rsp_valid[0]),
      .loop_tbl_req       (win_req[1]),
      .loop_tbl_req_valid (win_req_valid[1]),
      .loop_tbl_req_ready (win_req_ready[1]),
      .loop_tbl_rsp       (win_rsp[1]),
      .loop_tbl_rsp_valid (win_rsp_valid[1]),
      .fe_e1_rd_req       (win_req[2]),
      .fe_e1_rd_req_valid (win_req_valid[2]),
      .fe_e1_rd_req_ready (win_req_ready[2]),
      .fe_e1_rd_rsp       (win_rsp[2]),
      .fe_e1_rd_rsp_valid (win_rsp_valid[2]),
      .fe_e5a_rd_req      (win_req[3]),
      .fe_e5a_rd_req_valid(win_req_valid[3]),
      .fe_e5a_rd_req_ready(win_req_ready[3]),
      .fe_e5a_rd_rsp      (win_rsp[3]),
      .fe_e5a_rd_rsp_valid(win_rsp_valid[3]),
      .prompt             (prompt),
      .prompt_valid       (prompt_valid),
      .meas_rec           (meas_rec),
      .meas_rec_valid     (meas_rec_valid),
      .meas_rec_ready     (meas_rec_ready),
      .pps_stamp          (pps_stamp),
      .pps_phase          (pps_phase),
      .fe_e1_events       (fe_e1_events),
      .fe_e5a_events      (fe_e5a_events),
      .corr_events        (corr_events),
      .trk_events         (trk_events),
      .acq_events         (acq_events),
      .meas_events        (meas_events),
      .ext_events         (ext_events)
  );

  tb_axil_host u_bfm (
      .clk(clk),
      .req(s_axil_req),
      .rsp(s_axil_rsp)
  );

  tb_host_regcov u_regcov (
      .clk(clk),
      .req(s_axil_req),
      .rsp(s_axil_rsp)
  );

  tb_axi_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (m_axi_req),
      .rsp  (m_axi_rsp)
  );

  // ---------------------------------------------------------------------------
  // Unit-side stubs
  // ---------------------------------------------------------------------------

  bit win_mute[5];
  bit win_ready_high[5];
  int cmds_seen = 0;
  kg_nco_cmd_t last_cmd;
  longint last_cmd_time;
  int jobs_seen = 0;
  kg_acq_job_t last_job;
  kg_handover_req_t last_ho_req;
  bit ho_hold = 1'b0;

  initial begin
    time_now = '0;
    forever begin
      @(posedge clk);
      if (cycle % 4 == 0) time_now <= time_now + 1;
    end
  end

  always @(posedge clk) begin
    host_cmd_ready <= ($urandom_range(3) == 0);
    ho_req_ready   <= ($urandom_range(3) == 0) && !ho_hold;
    if (rst_n && host_cmd_valid && host_cmd_ready) begin
      cmds_seen++;
      last_cmd = host_cmd;
    end
    if (rst_n && ho_req_valid && ho_req_ready) last_ho_req = ho_req;
    if (rst_n && acq_job_valid && acq_job_ready) begin
      jobs_seen++;
      last_job = acq_job;
    end
  end

  // Tap commits: a pulse exactly in the cycle where a running channel's
  // offsets of either set or its DLL mode change, and never otherwise
  int taps_pulses[NumChan];
  kg_chan_cfg_t cfg_before[NumChan];
  logic active_before[NumChan];

  initial begin
    for (int c = 0; c < NumChan; c++) begin
      taps_pulses[c] = 0;
      cfg_before[c] = '0;
      active_before[c] = 1'b0;
    end
    forever begin
      @(negedge clk);
      for (int c = 0; c < NumChan; c++) begin
        bit changed;
        changed = (kg_corr_cfg_of(cfg_before[c]) != kg_corr_cfg_of(chan_cfg[c]))
            || (cfg_before[c].dll_mode != chan_cfg[c].dll_mode);
        if (rst_n && taps_commit[c]) taps_pulses[c]++;
        if (rst_n && (taps_commit[c] !== (changed && active_before[c]))) begin
          fail($sformatf("channel %0d: taps_commit %b with offsets or mode %s (%h to %h), channel %s",
                         c, taps_commit[c], changed ? "changed" : "unchanged",
                         kg_corr_cfg_of(cfg_before[c]), kg_corr_cfg_of(chan_cfg[c]),
                         active_before[c] ? "active" : "idle"));
        end
        cfg_before[c] = chan_cfg[c];
      end
    end
  end

  // The activity the host saw at the edge that applied a commit. Tests change
  // chan_active only away from rising edges.
  always @(posedge clk) begin
    for (int c = 0; c < NumChan; c++) active_before[c] = chan_active[c];
  end

  // Per-unit views follow the active configuration
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumChan; c++) begin
        if (corr_cfg[c].taps_std != '{ve: chan_cfg[c].off_ve, e: chan_cfg[c].off_e,
                                      ne: chan_cfg[c].mp_off_ne, nl: chan_cfg[c].mp_off_nl,
                                      l: chan_cfg[c].off_l, vl: chan_cfg[c].off_vl}
            || corr_cfg[c].taps_mp != '{ve: chan_cfg[c].off_ve, e: chan_cfg[c].mp_off_e,
                                        ne: chan_cfg[c].mp_off_ne, nl: chan_cfg[c].mp_off_nl,
                                        l: chan_cfg[c].mp_off_l, vl: chan_cfg[c].off_vl}
            || disc_cfg[c].dll_mode != chan_cfg[c].dll_mode
            || disc_cfg[c].dll_gain != chan_cfg[c].dll_gain
            || lock_cfg[c].dll_mode != chan_cfg[c].dll_mode
            || lock_cfg[c].mp_entry_windows != chan_cfg[c].mp_entry_windows
            || lock_cfg[c].code.code_slot != chan_cfg[c].code_slot
            || handover_cfg[c].code.band != chan_cfg[c].band) begin
          fail($sformatf("channel %0d: a unit view differs from the active configuration", c));
        end
      end
    end
  end

  // Windows answer reads two cycles after the request with a word made from
  // the window and address
  for (genvar w = 0; w < 5; w++) begin : g_win_stub
    logic [15:0] pend_addr;
    logic pend;
    logic [31:0] store[logic [15:0]];
    always @(posedge clk) begin
      win_req_ready[w] <= ($urandom_range(1) == 0) || win_ready_high[w];
      win_rsp_valid[w] <= 1'b0;
      if (!rst_n) begin
        pend <= 1'b0;
      end else begin
        if (win_req_valid[w] && win_req_ready[w]) begin
          if (win_req[w].write) store[win_req[w].addr] = win_req[w].data;
          else begin
            pend <= 1'b1;
            pend_addr <= win_req[w].addr;
          end
        end
        if (pend && !win_mute[w]) begin
          pend <= 1'b0;
          win_rsp_valid[w] <= 1'b1;
          win_rsp[w].data <= store.exists(pend_addr) ? store[pend_addr] : {8'(w), 8'hA5, pend_addr};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record sources and the ring scoreboard
  // ---------------------------------------------------------------------------

  // Records carry a serial in their payload; the reader matches each one to
  // what was sent under its sequence number
  longint meas_sent = 0;
  longint prompt_sent = 0;
  longint meas_offered = 0;
  int meas_target = 0;
  int prompt_target = 0;
  int prompt_gap_min = 12;
  int prompt_gap_max = 24;
  int prompt_back_to_back = 0;

  initial begin
    meas_rec_valid = 1'b0;
    meas_rec = '0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        meas_rec_valid <= 1'b0;
      end else if (meas_rec_valid && meas_rec_ready) begin
        meas_rec_valid <= 1'b0;
        meas_sent++;
      end else if (!meas_rec_valid && meas_offered < meas_target && $urandom_range(31) == 0) begin
        meas_rec <= '0;
        meas_rec.seq <= 32'hFFFF_FFFF;
        meas_rec.kind <= 8'd1;
        meas_rec.chan <= 8'(meas_offered % NumChan);
        meas_rec.time_tick <= 64'(meas_offered);
        {meas_rec.tap_set, meas_rec.reserved} <= {32'(meas_offered), 32'hC0DE_0000};
        meas_rec_valid <= 1'b1;
        meas_offered++;
      end
    end
  end

  initial begin
    prompt_valid = 1'b0;
    prompt = '0;
    forever begin
      int gap;
      @(posedge clk);
      prompt_valid <= 1'b0;
      if (rst_n && prompt_sent < prompt_target) begin
        gap = $urandom_range(prompt_gap_min, prompt_gap_max);
        prompt <= '{
            chan: ChanW'(prompt_sent % NumChan),
            gen: 8'(prompt_sent),
            tick: 32'(prompt_sent),
            sec_chip: 1'(prompt_sent),
            pilot: '{i: 24'(prompt_sent * 3), q: -24'sd5},
            data: '{i: 24'(prompt_sent), q: 24'(7)}
        };
        prompt_valid <= 1'b1;
        prompt_sent++;
        if (prompt_back_to_back > 0) begin
          prompt_back_to_back--;
        end else begin
          @(posedge clk);
          prompt_valid <= 1'b0;
          repeat (gap) @(posedge clk);
        end
      end
    end
  end

  // Software ring reader. Ring r: records of RecBytes at base, head word at
  // head address, tail written back through the register.
  logic [31:0] ring_base_tb[2];
  int ring_size_tb[2];
  int ring_tail_tb[2];
  longint ring_seq_next[2];
  longint ring_read[2];
  longint ring_gaps[2];
  bit reader_on[2];
  int rec_bytes[2] = '{64, 32};

  task automatic check_record(input int r, input int index);
    logic [31:0] addr;
    logic [63:0] beat0;
    logic [63:0] beat1;
    logic [31:0] seq;
    longint serial;
    addr  = ring_base_tb[r] + 32'(index * rec_bytes[r]);
    beat0 = u_mem.read64(addr);
    beat1 = u_mem.read64(addr + 8);
    seq   = beat0[63:32];
    if (seq != 32'(ring_seq_next[r])) begin
      ring_gaps[r] += longint'(seq - 32'(ring_seq_next[r]));
      if (seq - 32'(ring_seq_next[r]) > 32'h7FFF_FFFF) begin
        fail($sformatf(
             "ring %0d index %0d: sequence %h after %h (duplicate or reorder)",
             r,
             index,
             seq,
             32'(ring_seq_next[r])
             ));
      end
    end
    if (r == 0) begin
      serial = longint'(beat1);
      if (beat0[31:24] != 8'd1 || u_mem.read64(addr + 56) != {32'(serial), 32'hC0DE_0000}) begin
        fail($sformatf("meas ring index %0d: payload %h %h", index, beat0, beat1));
      end
    end else begin
      serial = longint'(beat1[63:32]);
      if (beat0[31:24] != 8'd2 || beat1[31:0] != 32'(serial * 3)) begin
        fail($sformatf("prompt ring index %0d: payload %h %h", index, beat0, beat1));
      end
    end
    ring_seq_next[r] = longint'(seq) + 1;
    ring_read[r]++;
  endtask

  task automatic reader_poll(input int r);
    logic [63:0] head_word;
    int head;
    logic [1:0] resp;
    head_word = u_mem.read64(r == 0 ? 32'h2000_0000 : 32'h2000_0040);
    head = int'(head_word[15:0]);
    if (head_word[63:16] != '0 || head >= ring_size_tb[r]) begin
      if (head_word != 64'hDEAD_BEEF_DEAD_BEEF)
        fail($sformatf("ring %0d head word %h", r, head_word));
      return;
    end
    while (ring_tail_tb[r] != head) begin
      check_record(r, ring_tail_tb[r]);
      ring_tail_tb[r] = (ring_tail_tb[r] + 1) % ring_size_tb[r];
    end
    u_bfm.write(RegRing + 32'(r * 'h40) + RingTail, 32'(ring_tail_tb[r]), 4'hF, resp);
    if (resp != RespOkay) fail("tail write refused");
  endtask

  // Software waits for the previous run to finish before reusing the head word
  task automatic wait_ring_idle(input int r);
    logic [31:0] status;
    logic [ 1:0] resp;
    do begin
      u_bfm.read(RegRing + 32'(r * 'h40) + RingStatus, status, resp);
    end while (status[4]);
  endtask

  task automatic ring_setup(input int r, input logic [31:0] base, input int size,
                            input int coal_count, input int coal_time);
    logic [ 1:0] resp;
    logic [31:0] regs;
    regs = RegRing + 32'(r * 'h40);
    ring_base_tb[r] = base;
    ring_size_tb[r] = size;
    ring_tail_tb[r] = 0;
    u_mem.ring_lo[r] = base;
    u_mem.ring_hi[r] = base + 32'(size * rec_bytes[r]);
    u_mem.head_addr[r] = (r == 0) ? 32'h2000_0000 : 32'h2000_0040;
    u_bfm.write(regs + RingCtrl, 32'd0, 4'hF, resp);
    wait_ring_idle(r);
    u_mem.mem.delete(longint'(u_mem.head_addr[r] >> 3));
    u_bfm.write(regs + RingBase, base, 4'hF, resp);
    u_bfm.write(regs + RingSize, 32'(size), 4'hF, resp);
    u_bfm.write(regs + RingHeadAddr, u_mem.head_addr[r], 4'hF, resp);
    u_bfm.write(regs + RingCoalCount, 32'(coal_count), 4'hF, resp);
    u_bfm.write(regs + RingCoalTime, 32'(coal_time), 4'hF, resp);
    u_bfm.write(regs + RingCtrl, 32'd1, 4'hF, resp);
    if (resp != RespOkay) fail("ring setup refused");
  endtask

  task automatic read_reg(input logic [31:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_bfm.read(addr, data, resp);
    if (resp != RespOkay) fail($sformatf("read %h answered %0d", addr, resp));
  endtask

  task automatic write_reg(input logic [31:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    u_bfm.write(addr, data, 4'hF, resp);
    if (resp != RespOkay) fail($sformatf("write %h answered %0d", addr, resp));
  endtask

  task automatic send_verdict(input int chan);
    @(negedge clk);
    verdict.chan = ChanW'(chan);
    verdict_valid = 1'b1;
    @(negedge clk);
    verdict_valid = 1'b0;
  endtask

  task automatic expect_reg(input logic [31:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    if (data != want) fail($sformatf("%s: read %h, expected %h", what, data, want));
  endtask

  // All ones written to a parameter word read back as its fields, and a
  // strobed write of zeros clears only the upper half. The word is left with
  // all ones written, for the check of the unit port.
  task automatic check_param_word(input logic [31:0] addr, input logic [31:0] fields,
                                  input string what);
    logic [1:0] resp;
    write_reg(addr, 32'hFFFF_FFFF);
    expect_reg(addr, fields, {"reserved bits of ", what});
    u_bfm.write(addr, 32'h0, 4'b1100, resp);
    expect_reg(addr, fields & 32'h0000_FFFF, {"upper half cleared in ", what});
    write_reg(addr, 32'hFFFF_FFFF);
  endtask

  // Interrupts must follow a head write's own response
  int irq_rises = 0;
  int acks_at_last_irq[2];
  bit irq_check_ring = 1'b0;
  int irq_check_r = 0;
  logic irq_last = 1'b0;

  always @(posedge clk) begin
    irq_last <= irq;
    if (rst_n && irq && !irq_last) begin
      irq_rises++;
      if (irq_check_ring) begin
        if (u_mem.head_acks[irq_check_r] <= acks_at_last_irq[irq_check_r]) begin
          fail("ring interrupt before the response to its head write");
        end
        acks_at_last_irq[irq_check_r] = u_mem.head_acks[irq_check_r];
      end
    end
  end

  task automatic run_stream(input int meas_count, input int prompt_count, input bit read_meas,
                            input bit read_prompt, input longint max_cycles);
    longint stop;
    meas_target += meas_count;
    prompt_target += prompt_count;
    stop = cycle + max_cycles;
    while ((meas_sent < longint'(meas_target) || prompt_sent < longint'(prompt_target)) &&
           cycle < stop) begin
      repeat (100) @(posedge clk);
      if (read_meas) reader_poll(0);
      if (read_prompt) reader_poll(1);
    end
    repeat (3000) @(posedge clk);
    if (read_meas) reader_poll(0);
    if (read_prompt) reader_poll(1);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  logic [31:0] data;
  logic [1:0] resp;
  longint t0;
  bit saw_ready;

  initial begin
    chan_active = '0;
    for (int c = 0; c < NumChan; c++) begin
      chan_gen[c]   = 8'(c + 10);
      lock_flags[c] = '0;
    end
    lock_flags[2].state = ChTrack;
    lock_flags[2].cn0 = 16'h2D00;
    lock_flags[2].slip_count = 16'd3;
    chan_active[2] = 1'b1;
    ho_rsp = '0;
    ho_rsp_valid = 1'b0;
    acq_job_ready = 1'b0;
    acq_result = '0;
    acq_result_valid = 1'b0;
    pps_stamp = 64'h0000_0012_3456_789A;
    pps_phase = 2'd2;
    fe_e1_events = '0;
    fe_e5a_events = '0;
    corr_events = '0;
    trk_events = '0;
    acq_events = '0;
    meas_events = '0;
    ext_events = '0;
    for (int w = 0; w < 5; w++) begin
      win_mute[w] = 1'b0;
      win_ready_high[w] = 1'b0;
    end
    for (int r = 0; r < 2; r++) begin
      ring_seq_next[r] = 0;
      ring_read[r] = 0;
      ring_gaps[r] = 0;
      acks_at_last_irq[r] = 0;
      u_mem.head_addr[r] = 32'hFFFF_FFF8;
      u_mem.ring_lo[r] = 32'hFFFF_FFFF;
      u_mem.ring_hi[r] = 32'hFFFF_FFFF;
    end

    // Reset, with an access waiting in the first cycle after it. The release
    // follows a clock edge, as from the reset synchronizer.
    repeat (4) @(posedge clk);
    u_bfm.arm(RegId, RegFeParamE1, 32'h1234_5678);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (s_axil_rsp.ar_ready || s_axil_rsp.aw_ready || s_axil_rsp.w_ready || m_axi_req.aw_valid ||
        m_axi_req.w_valid || m_axi_req.b_ready || irq) begin
      fail("a port accepted or drove a transfer in the first cycle after reset");
    end
    begin
      logic [1:0] rresp;
      logic [1:0] bresp;
      u_bfm.complete_armed(data, rresp, bresp);
      if (data != 32'h4B47_4E53 || rresp != RespOkay || bresp != RespOkay) begin
        fail("accesses waiting across reset");
      end
    end
    // Reserved bits of the front-end control word are dropped
    expect_reg(RegFeParamE1, 32'h0034_0618, "write accepted after reset");

    // Identification, parameter words and strobes
    expect_reg(RegId, 32'h4B47_4E53, "ID");
    expect_reg(RegVersion, {8'd1, 8'd1, 8'(Cfg.num_engines), 8'(NumChan)}, "version");
    write_reg(RegTrkParam + 32'd28, 32'hA5A5_0F0F);
    u_bfm.write(RegTrkParam + 32'd28, 32'h1122_3344, 4'b0101, resp);
    expect_reg(RegTrkParam + 32'd28, 32'hA522_0F44, "byte strobes");
    if (trk_param[7] != 32'hA522_0F44) fail("trk_param port");
    write_reg(RegMeasParam + 32'd4, 32'd777);
    if (meas_param[1] != 32'd777) fail("meas_param port");

    // Unmapped addresses
    begin
      logic [31:0] bad[14];
      bad = '{
          32'h0FFC,
          32'h0038,
          32'h4000,
          32'h180000,
          32'h1C0000,
          32'h002,
          32'h1000 + 32'(NumChan * 64),
          32'h1020,
          32'h1038,
          32'h2028,
          32'h2038,
          32'h2028,
          32'h30FC,
          32'h0264
      };
      foreach (bad[i]) begin
        u_bfm.read(bad[i], data, resp);
        if (resp != RespSlvErr) fail($sformatf("read of unmapped %h answered %0d", bad[i], resp));
        u_bfm.write(bad[i], 32'd0, 4'hF, resp);
        if (resp != RespSlvErr) fail($sformatf("write to unmapped %h answered %0d", bad[i], resp));
      end
    end
    u_bfm.write(RegChanActive, 32'd1, 4'hF, resp);
    if (resp != RespSlvErr) fail("write to the active configuration view");

    // Channel configuration: shadow, then commit
    write_reg(RegChan + 32'h0C0 + 32'h00, 32'h0503_0701);
    write_reg(RegChan + 32'h0C0 + 32'h04, 32'h1234_0567);
    write_reg(RegChan + 32'h0C0 + 32'h0C, 32'h4010_F0C0);
    write_reg(RegChan + 32'h0C0 + 32'h14, 32'h1203_1407);
    write_reg(RegChan + 32'h0C0 + 32'h18, 32'h0603_FDFA);
    write_reg(RegChan + 32'h0C0 + 32'h1C, 32'h042F_0C02);
    expect_reg(RegChan + 32'h0C0 + 32'h04, 32'h1234_0567, "shadow word");
    expect_reg(RegChan + 32'h0C0 + 32'h08, 32'h0, "unwritten shadow word");
    if (chan_cfg[3] != '0) fail("configuration applied before commit");
    write_reg(RegChan + 32'h0C0 + 32'h3C, 32'd1);
    if (chan_cfg[3].band != BandE5a || chan_cfg[3].code_slot != 5'd7 || chan_cfg[3].lfsr_set != 3'd3 ||
        chan_cfg[3].partner != 6'd5 || chan_cfg[3].seed_pilot_a != 14'h0567 ||
        chan_cfg[3].seed_pilot_b != 14'h1234 || chan_cfg[3].off_ve != -8'sd64 ||
        chan_cfg[3].off_e != -8'sd16 || chan_cfg[3].off_l != 8'sd16 || chan_cfg[3].off_vl != 8'sd64 ||
        chan_cfg[3].ti_target != 3'd7 || chan_cfg[3].coast_limit != 8'h14 ||
        !chan_cfg[3].pll_third_order || chan_cfg[3].sync_max_errors != 5'd18 ||
        chan_cfg[3].mp_off_e != -8'sd6 || chan_cfg[3].mp_off_ne != -8'sd3 ||
        chan_cfg[3].mp_off_nl != 8'sd3 || chan_cfg[3].mp_off_l != 8'sd6 ||
        chan_cfg[3].dll_mode != DllDoubleDelta || chan_cfg[3].mp_entry_windows != 8'd12 ||
        chan_cfg[3].dll_gain != 16'd1071) begin
      fail("committed configuration");
    end
    if (corr_cfg[3].taps_std != '{ve: -8'sd64, e: -8'sd16, ne: -8'sd3, nl: 8'sd3, l: 8'sd16, vl: 8'sd64}
        || corr_cfg[3].taps_mp != '{ve: -8'sd64, e: -8'sd6, ne: -8'sd3, nl: 8'sd3, l: 8'sd6, vl: 8'sd64}
        || disc_cfg[3] != '{dll_mode: DllDoubleDelta, dll_gain: 16'd1071}) begin
      fail("correlator and discriminator views of the committed configuration");
    end
    expect_reg(RegChanActive + 32'h0C0 + 32'h0C, 32'h4010_F0C0, "active view word 3");
    expect_reg(RegChanActive + 32'h0C0 + 32'h18, 32'h0603_FDFA, "active view word 6");
    expect_reg(RegChanActive + 32'h0C0 + 32'h1C, 32'h042F_0C02, "active view word 7");
    expect_reg(RegChan + 32'h0C0 + 32'h1C, 32'h042F_0C02, "shadow word 7");

    // The reserved DLL mode 3 runs as standard and reads back as 0
    write_reg(RegChan + 32'h040 + 32'h1C, 32'h0100_0003);
    write_reg(RegChan + 32'h040 + 32'h3C, 32'd1);
    if (chan_cfg[1].dll_mode != DllStandard || disc_cfg[1].dll_mode != DllStandard
        || chan_cfg[1].dll_gain != 16'h0100) begin
      fail("reserved DLL mode");
    end
    expect_reg(RegChanActive + 32'h040 + 32'h1C, 32'h0100_0000, "active view of DLL mode 3");
    expect_reg(RegChan + 32'h040 + 32'h1C, 32'h0100_0003, "shadow of DLL mode 3");
    if (chan_cfg[2] != '0) fail("commit touched another channel");
    expect_reg(RegChanActive + 32'h0C0 + 32'h00, 32'h0503_0701, "active view word 0");
    expect_reg(RegChanActive + 32'h080 + 32'h20, {8'd0, 8'd12, 1'b1, 4'd0, 3'd0, 5'd0, 3'(ChTrack)},
               "channel status word");
    expect_reg(RegChanActive + 32'h080 + 32'h24, {16'd3, 16'h2D00}, "channel C/N0 word");

    // A commit to an active channel (2) waits for that channel's next verdict
    write_reg(RegChan + 32'h080 + 32'h14, 32'h0000_0005);
    write_reg(RegChan + 32'h080 + 32'h3C, 32'd1);
    repeat (10) @(posedge clk);
    if (chan_cfg[2] != '0) fail("active channel's commit applied before its verdict");
    @(negedge clk);
    verdict.chan = 6'd3;
    verdict_valid = 1'b1;
    @(negedge clk);
    verdict_valid = 1'b0;
    repeat (10) @(posedge clk);
    if (chan_cfg[2] != '0) fail("active channel's commit applied on another channel's verdict");
    expect_reg(RegChanActive + 32'h080 + 32'h14, 32'h0, "active view before the verdict");
    @(negedge clk);
    verdict.chan = 6'd2;
    verdict_valid = 1'b1;
    @(negedge clk);
    verdict_valid = 1'b0;
    repeat (4) @(posedge clk);
    if (chan_cfg[2].ti_target != 3'd5) fail("active channel's commit applied at its verdict");
    expect_reg(RegChanActive + 32'h080 + 32'h14, 32'h5, "active view after the verdict");

    // A commit to a second active channel (4) while channel 2's commit waits:
    // its write response is held until channel 2's commit has been applied
    begin
      bit answered;
      logic [1:0] commit_resp;
      answered = 1'b0;
      chan_active[4] = 1'b1;
      write_reg(RegChan + 32'h080 + 32'h14, 32'h0000_0006);
      write_reg(RegChan + 32'h080 + 32'h3C, 32'd1);
      write_reg(RegChan + 32'h100 + 32'h14, 32'h0000_0003);
      fork
        begin
          u_bfm.write(RegChan + 32'h100 + 32'h3C, 32'd1, 4'hF, commit_resp);
          answered = 1'b1;
        end
      join_none
      repeat (40) @(posedge clk);
      if (answered) fail("second active commit answered while the first waits");
      @(negedge clk);
      verdict.chan = 6'd2;
      verdict_valid = 1'b1;
      @(negedge clk);
      verdict_valid = 1'b0;
      repeat (40) @(posedge clk);
      if (chan_cfg[2].ti_target != 3'd6) fail("first active commit not applied at its verdict");
      if (!answered || commit_resp != RespOkay) fail("second active commit not answered after the first");
      if (chan_cfg[4].ti_target == 3'd3) fail("second active commit applied before its verdict");
      @(negedge clk);
      verdict.chan = 6'd4;
      verdict_valid = 1'b1;
      @(negedge clk);
      verdict_valid = 1'b0;
      repeat (10) @(posedge clk);
      if (chan_cfg[4].ti_target != 3'd3) fail("second active commit not applied at its verdict");
      chan_active[4] = 1'b0;
    end

    // Commits to a running channel (2): a change of either tap set or of the
    // DLL mode pulses taps_commit once, at the verdict, and other fields do
    // not. The monitor above checks every cycle of every channel.
    begin
      int pulses;
      logic [31:0] steps[6][2];
      int expect_pulse[6];
      steps = '{
          '{32'h0C, 32'h2010_F0E0},  // standard set
          '{32'h0C, 32'h2010_F0E0},  // the same words again
          '{32'h18, 32'h0603_FDFA},  // multipath set
          '{32'h1C, 32'h042F_0000},  // gain and entry windows only
          '{32'h1C, 32'h042F_0001},  // DLL mode
          '{32'h00, 32'h0000_0B00}  // code slot
      };
      expect_pulse = '{1, 0, 1, 0, 1, 0};
      foreach (steps[k]) begin
        pulses = taps_pulses[2];
        write_reg(RegChan + 32'h080 + steps[k][0], steps[k][1]);
        write_reg(RegChan + 32'h080 + 32'h3C, 32'd1);
        repeat (10) @(posedge clk);
        if (taps_pulses[2] != pulses) fail($sformatf("tap commit step %0d: pulse before the verdict", k));
        send_verdict(2);
        repeat (4) @(posedge clk);
        if (taps_pulses[2] != pulses + expect_pulse[k]) begin
          fail($sformatf("tap commit step %0d: %0d pulses, %0d expected", k, taps_pulses[2] - pulses,
                         expect_pulse[k]));
        end
        expect_reg(RegChanActive + 32'h080 + steps[k][0], steps[k][1], "active word after a tap commit");
      end
      if (chan_cfg[2].code_slot != 5'd11 || corr_cfg[2].taps_std.ve != -8'sd32
          || disc_cfg[2].dll_mode != DllNarrow) begin
        fail("running channel's configuration after the tap commits");
      end

      // A channel that stops before its verdict takes the commit at once and
      // without a pulse
      pulses = taps_pulses[2];
      write_reg(RegChan + 32'h080 + 32'h0C, 32'h1008_F8F0);
      write_reg(RegChan + 32'h080 + 32'h3C, 32'd1);
      repeat (4) @(posedge clk);
      @(negedge clk);
      chan_active[2] = 1'b0;
      repeat (4) @(posedge clk);
      if (taps_pulses[2] != pulses || corr_cfg[2].taps_std.ve != -8'sd16) begin
        fail("commit of a channel that stopped before its verdict");
      end
      @(negedge clk);
      chan_active[2] = 1'b1;
    end

    // Code fields of a start come from the channel's active configuration
    write_reg(RegChan + 32'h180 + 32'h00, 32'h0002_0900);
    write_reg(RegChan + 32'h180 + 32'h04, 32'h2ABC_1DEF);
    write_reg(RegChan + 32'h180 + 32'h08, 32'h0123_0456);
    write_reg(RegChan + 32'h180 + 32'h10, 32'h0000_0019);
    write_reg(RegChan + 32'h180 + 32'h3C, 32'd1);

    // Host start at write tick plus 2,048, and a timed stop
    write_reg(RegCmd + 32'h000, 32'hFFFF_FFFE);
    write_reg(RegCmd + 32'h008, 32'h0123_4567);
    write_reg(RegCmd + 32'h010, 32'h0800_0000);
    write_reg(RegCmd + 32'h014, 32'h0011_0ABC);
    t0 = longint'(time_now);
    write_reg(RegCmd + 32'h020, 32'd6);
    if (cmds_seen != 1 || last_cmd.op != CmdStart || last_cmd.src != SrcHost ||
        last_cmd.chan != 6'd6 || last_cmd.nco.carr_cycles != 32'hFFFF_FFFE ||
        last_cmd.nco.carr_rate != 32'h0123_4567 || last_cmd.code_rate != 32'h0800_0000 ||
        last_cmd.nco.code_chip != 14'h0ABC || last_cmd.nco.code_sec != 7'h11) begin
      fail("host start command");
    end
    if (last_cmd.code != '{
            band: BandE1,
            code_slot: 5'd9,
            lfsr_set: 3'd2,
            seed_pilot_a: 14'h1DEF,
            seed_pilot_b: 14'h2ABC,
            seed_data_a: 14'h0456,
            seed_data_b: 14'h0123,
            sec_len_pilot: 7'd25,
            sec_len_data: 7'd0
        }) begin
      fail("code fields of the host start");
    end
    if (longint'(last_cmd.apply_tick) < t0 + 2048 || longint'(last_cmd.apply_tick) > t0 + 2048 + 40) begin
      fail($sformatf("default apply tick %0d for a write near tick %0d", last_cmd.apply_tick, t0));
    end
    write_reg(RegCmd + 32'h01C, 32'd99_999);
    write_reg(RegCmd + 32'h020, 32'h0000_0302);
    if (cmds_seen != 2 || last_cmd.op != CmdStop || last_cmd.apply_tick != 32'd99_999 ||
        last_cmd.chan != 6'd2 || last_cmd.gen != 8'd12) begin
      fail("timed host stop command");
    end

    u_bfm.write(RegCmd + 32'h020, 32'(NumChan + 1), 4'hF, resp);
    if (resp != RespSlvErr || cmds_seen != 2) fail("command to a channel beyond the configuration");

    // Handover request and its status. The request carries the target's code
    // fields as they stood at the write.
    write_reg(RegChan + 32'h140 + 32'h00, 32'h0100_0401);
    write_reg(RegChan + 32'h140 + 32'h04, 32'h0001_0002);
    write_reg(RegChan + 32'h140 + 32'h08, 32'h0003_0004);
    write_reg(RegChan + 32'h140 + 32'h10, 32'h0000_1464);
    write_reg(RegChan + 32'h140 + 32'h3C, 32'd1);
    write_reg(RegCmd + 32'h040, 32'h0000_0105);
    if (!(ho_req.target == 6'd5 && ho_req.source == 6'd1 && ho_req.from_host))
      fail("handover request");
    if (last_ho_req.code != '{
            band: BandE5a,
            code_slot: 5'd4,
            lfsr_set: 3'd0,
            seed_pilot_a: 14'h0002,
            seed_pilot_b: 14'h0001,
            seed_data_a: 14'h0004,
            seed_data_b: 14'h0003,
            sec_len_pilot: 7'd100,
            sec_len_data: 7'd20
        }) begin
      fail("code fields of the handover request");
    end

    // A request held at the handover unit keeps its code fields when a staged
    // commit to its running target lands meanwhile
    begin
      bit taken;
      logic [1:0] ho_resp;
      taken = 1'b0;
      @(negedge clk);
      chan_active[5] = 1'b1;
      write_reg(RegChan + 32'h140 + 32'h00, 32'h0100_0B01);
      write_reg(RegChan + 32'h140 + 32'h3C, 32'd1);
      ho_hold = 1'b1;
      fork
        begin
          u_bfm.write(RegCmd + 32'h040, 32'h0000_0105, 4'hF, ho_resp);
          taken = 1'b1;
        end
      join_none
      wait (ho_req_valid);
      send_verdict(5);
      repeat (4) @(posedge clk);
      if (chan_cfg[5].code_slot != 5'd11) fail("staged code commit of the handover target");
      if (ho_req.code.code_slot != 5'd4) fail("held handover request changed its code fields");
      ho_hold = 1'b0;
      wait (taken);
      if (ho_resp != RespOkay || last_ho_req.code.code_slot != 5'd4) begin
        fail("held handover request taken with new code fields");
      end
      write_reg(RegCmd + 32'h040, 32'h0000_0105);
      if (last_ho_req.code.code_slot != 5'd11) fail("next handover request after the commit");
      @(negedge clk);
      chan_active[5] = 1'b0;
    end
    @(posedge clk);
    ho_rsp <= '{target: 6'd5, status: HoNotSynced};
    ho_rsp_valid <= 1'b1;
    @(posedge clk);
    ho_rsp_valid <= 1'b0;
    expect_reg(RegCmd + 32'h044, 32'h8000_0501, "handover status");

    // Acquisition submit: refused while the queue is not ready
    write_reg(RegCmd + 32'h080, 32'h0900_0C42);
    write_reg(RegCmd + 32'h090, 32'd1);
    if (jobs_seen != 0) fail("job taken while the queue was not ready");
    expect_reg(RegCmd + 32'h094, 32'h0000_0001, "submit refused status");
    acq_job_ready = 1'b1;
    write_reg(RegCmd + 32'h090, 32'd1);
    acq_job_ready = 1'b0;
    if (jobs_seen != 1) fail("job not taken with the queue ready");

    // The job's code slot comes from the job registers and its other code
    // fields from the named channel (3)
    if (last_job.id != 8'h42 || last_job.chan != 6'd3 || last_job.code != '{
            band: BandE5a,
            code_slot: 5'd9,
            lfsr_set: 3'd3,
            seed_pilot_a: 14'h0567,
            seed_pilot_b: 14'h1234,
            seed_data_a: 14'h0000,
            seed_data_b: 14'h0000,
            sec_len_pilot: 7'd0,
            sec_len_data: 7'd0
        }) begin
      fail($sformatf("code fields of the acquisition job: id %h chan %0d code %h", last_job.id,
                     last_job.chan, last_job.code));
    end
    expect_reg(RegCmd + 32'h094, 32'h0000_0000, "submit accepted status");
    for (int i = 0; i < 10; i++) begin
      @(posedge clk);
      acq_result <= '0;
      acq_result.id <= 8'(i);
      acq_result.peak <= 24'(i * 100);
      acq_result.detected <= 1'b1;
      acq_result_valid <= 1'b1;
    end
    @(posedge clk);
    acq_result_valid <= 1'b0;
    repeat (4) @(posedge clk);
    read_reg(RegCmd + 32'h094, data);
    if (data[1] != 1'b1 || data[31:16] != 16'd2) fail($sformatf("result FIFO status %h", data));
    expect_reg(RegCmd + 32'h0AC, 32'd0, "first result peak");
    write_reg(RegCmd + 32'h0B8, 32'd1);
    expect_reg(RegCmd + 32'h0AC, 32'd100, "second result peak");

    // A result with every field set reads in the register map's layout, and
    // once the last result is popped the six words read zero
    for (int i = 1; i < 8; i++) write_reg(RegCmd + 32'h0B8, 32'd1);
    @(posedge clk);
    acq_result <= '{
        id: 8'hA5,
        detected: 1'b1,
        verified: 1'b1,
        chan: 6'h2B,
        gen: 8'h3C,
        code_half_chip: 14'h2ABC,
        carr_rate: 32'h8765_4321,
        peak: 24'hFE_DCBA,
        threshold: 32'h1357_2468,
        tick: 32'h9ABC_DEF0
    };
    acq_result_valid <= 1'b1;
    @(posedge clk);
    acq_result_valid <= 1'b0;
    repeat (4) @(posedge clk);
    begin
      logic [31:0] result_words[6] = '{
          32'hA53C_2B03, 32'h0000_2ABC, 32'h8765_4321, 32'h00FE_DCBA, 32'h1357_2468, 32'h9ABC_DEF0
      };
      expect_reg(RegCmd + 32'h094, 32'h0002_0102, "status with one result held");
      for (int w = 0; w < 6; w++) begin
        expect_reg(RegCmd + 32'h0A0 + 32'(4 * w), result_words[w], $sformatf("ACQ_RESULT%0d", w));
      end
      write_reg(RegCmd + 32'h0B8, 32'd1);
      expect_reg(RegCmd + 32'h094, 32'h0002_0000, "status with no result held");
      for (int w = 0; w < 6; w++) begin
        expect_reg(RegCmd + 32'h0A0 + 32'(4 * w), 32'h0, $sformatf("ACQ_RESULT%0d with no result held", w));
      end
    end

    // Windows: code memory write and read back, stub word, and a read timeout
    write_reg(WinCode + 32'h8004, 32'hCAFE_F00D);
    expect_reg(WinCode + 32'h8004, 32'hCAFE_F00D, "code window read back");
    if (win_req[0].addr != 16'h2001) fail("code window word address");
    expect_reg(32'h80000 + 32'h10, {8'd1, 8'hA5, 16'h0004}, "loop table window");
    expect_reg(32'h100000 + 32'h0C, {8'd3, 8'hA5, 16'h0003}, "E5a histogram window");
    win_mute[4] = 1'b1;
    u_bfm.read(WinAcq + 32'h40, data, resp);
    if (resp != RespSlvErr) fail("silent unit did not time out with SLVERR");
    win_mute[4] = 1'b0;
    repeat (10) @(posedge clk);
    expect_reg(WinAcq + 32'h44, {8'd4, 8'hA5, 16'h0011}, "acquisition window after a timeout");

    // Event counters, sticky status, interrupt
    for (int i = 0; i < 3; i++) begin
      @(posedge clk);
      fe_e1_events.missing <= 1'b1;
      trk_events.slip <= (i != 1);
      @(posedge clk);
      fe_e1_events <= '0;
      trk_events   <= '0;
    end
    repeat (3) @(posedge clk);
    expect_reg(RegCounter + 32'd12, 32'd3, "fe_e1 missing counter");
    expect_reg(RegCounter + 32'(4 * 16), 32'd2, "trk slip counter");
    read_reg(RegStatus, data);
    if (data[3] != 1'b1 || data[16] != 1'b1) fail($sformatf("sticky status %h", data));
    if (irq) fail("interrupt without enables");
    write_reg(RegIrqEnable, 32'h0001_0000);
    write_reg(RegControl, 32'd1);
    repeat (2) @(posedge clk);
    if (!irq) fail("interrupt from an enabled sticky bit");
    write_reg(RegStatus, 32'h0001_0000);
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt after W1C");
    write_reg(RegCounter + 32'd12, 32'd0);
    expect_reg(RegCounter + 32'd12, 32'd0, "counter clear");
    write_reg(RegStatus, 32'hFFFF_FFFF);

    // Extended status word, its counters and its interrupt
    for (int i = 0; i < 2; i++) begin
      @(posedge clk);
      ext_events <= ExtEvents'(8'h12);
      @(posedge clk);
      ext_events <= '0;
    end
    repeat (3) @(posedge clk);
    expect_reg(RegExtCounter + 32'd4, 32'd2, "extended counter 1");
    expect_reg(RegExtCounter + 32'd16, 32'd2, "extended counter 4");
    expect_reg(RegExtCounter + 32'd8, 32'd0, "extended counter 2");
    expect_reg(RegStatusExt, 32'h12, "extended sticky status");
    expect_reg(RegStatus, 32'h0, "first status word untouched");
    if (irq) fail("interrupt without extended enables");
    write_reg(RegIrqEnableExt, 32'h10);
    expect_reg(RegIrqPendingExt, 32'h10, "extended pending");
    repeat (2) @(posedge clk);
    if (!irq) fail("interrupt from an enabled extended bit");
    write_reg(RegStatusExt, 32'h10);
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt after extended W1C");
    expect_reg(RegStatusExt, 32'h02, "extended W1C");
    write_reg(RegExtCounter + 32'd4, 32'd0);
    expect_reg(RegExtCounter + 32'd4, 32'd0, "extended counter clear");
    write_reg(RegStatusExt, 32'hFF);
    write_reg(RegIrqEnableExt, 32'h0);

    // Rings under random stalls and out-of-order responses; the meas ring
    // starts just below 4 KB and near the end of the sequence space
    write_reg(RegIrqEnable, 32'h0600_0000);
    ring_setup(0, 32'h1000_0F00, 40, 6, 3000);
    ring_setup(1, 32'h1800_0000, 100, 16, 2000);
    write_reg(RegRing + RingSeq, 32'hFFFF_FFF0);
    ring_seq_next[0] = 64'h0FFFF_FFF0;
    reader_on[0] = 1'b1;
    reader_on[1] = 1'b1;
    irq_check_ring = 1'b0;
    run_stream(150, 600, 1'b1, 1'b1, 64'd1_500_000);
    if (ring_read[0] != 150 || ring_read[1] != 600 || ring_gaps[0] != 0 || ring_gaps[1] != 0) begin
      fail($sformatf(
           "stream: meas %0d read %0d gaps, prompt %0d read %0d gaps",
           ring_read[0],
           ring_gaps[0],
           ring_read[1],
           ring_gaps[1]
           ));
    end
    if (ring_seq_next[0][31:0] != 32'(150 - 16)) fail("meas sequence did not wrap through zero");
    expect_reg(RegRing + RingDropFull, 32'd0, "meas drops");
    expect_reg(RegRing + 32'h40 + RingDropFifo, 32'd0, "prompt FIFO drops");
    if (irq_rises == 0) fail("no ring interrupt during streaming");
    if (u_mem.crossings_near_4k == 0) fail("no burst ended at a 4 KB boundary");
    $display("stream: %0d bursts, %0d interrupts", u_mem.bursts, irq_rises);

    // Ring full: the prompt reader stops, drops are counted, the gap shows
    reader_on[1] = 1'b0;
    run_stream(0, 150, 1'b1, 1'b0, 64'd600_000);
    read_reg(RegRing + 32'h40 + RingDropFull, data);
    if (data != 32'd51) fail($sformatf("prompt ring full drops %0d, expected 51", data));
    reader_poll(1);
    run_stream(0, 10, 1'b1, 1'b1, 64'd100_000);
    if (ring_gaps[1] != 51) fail($sformatf("prompt gap %0d, expected 51", ring_gaps[1]));

    // Prompt bursts never stall: back-to-back dumps past the skid buffer
    prompt_back_to_back = 12;
    run_stream(0, 13, 1'b1, 1'b1, 64'd100_000);
    read_reg(RegRing + 32'h40 + RingDropFifo, data);
    if (ring_gaps[1] != 51 + longint'(data)) fail("prompt FIFO drops do not match the gap");
    $display("back-to-back prompts: %0d dropped at the FIFO", data);

    // Coalescing by time: one record, no interrupt until the timeout passes
    write_reg(RegStatus, 32'hFFFF_FFFF);
    write_reg(RegIrqEnable, 32'h0200_0000);
    write_reg(RegRing + RingCoalCount, 32'd100);
    write_reg(RegRing + RingCoalTime, 32'd5000);
    irq_check_ring = 1'b1;
    irq_check_r = 0;
    acks_at_last_irq[0] = u_mem.head_acks[0];
    begin
      int rises;
      rises = irq_rises;
      run_stream(1, 0, 1'b1, 1'b0, 64'd10_000);
      if (irq_rises != rises) fail("interrupt before the coalescing timeout");
      repeat (3000) @(posedge clk);
      if (irq_rises != rises + 1) fail("no interrupt after the coalescing timeout");
    end

    // Coalescing by count: the third record notifies, the first two do not
    write_reg(RegStatus, 32'hFFFF_FFFF);
    write_reg(RegRing + RingCoalCount, 32'd3);
    write_reg(RegRing + RingCoalTime, 32'd0);
    begin
      int rises;
      rises = irq_rises;
      for (int i = 0; i < 3; i++) begin
        run_stream(1, 0, 1'b1, 1'b0, 64'd10_000);
        if (irq_rises != rises + ((i == 2) ? 1 : 0)) begin
          fail($sformatf(
               "count coalescing: %0d interrupts after %0d records", irq_rises - rises, i + 1));
        end
      end
    end
    irq_check_ring = 1'b0;

    // AXI error: the meas ring halts, later records drop, a restart recovers
    write_reg(RegStatus, 32'hFFFF_FFFF);
    write_reg(RegIrqEnable, 32'h0800_0000);
    u_mem.err_lo = ring_base_tb[0] + 32'(((ring_tail_tb[0] + 2) % 40) * 64);
    u_mem.err_hi = u_mem.err_lo + 32'd64;
    begin
      longint read_before;
      read_before = ring_read[0];
      run_stream(6, 0, 1'b1, 1'b0, 64'd50_000);
      read_reg(RegRing + RingStatus, data);
      if (data[0] != 1'b1 || data[3:2] != RespSlvErr)
        fail($sformatf("ring status %h after error", data));
      if (!irq) fail("no interrupt on the halted ring");
      if (ring_read[0] - read_before > 2) fail("head moved past the failed burst");
      read_reg(RegRing + RingDropFull, data);
      run_stream(3, 0, 1'b0, 1'b0, 64'd50_000);
      expect_reg(RegRing + RingDropFull, data + 32'd3, "drops while halted");
    end
    u_mem.err_lo = '0;
    u_mem.err_hi = '0;
    write_reg(RegStatus, 32'hFFFF_FFFF);
    ring_setup(0, 32'h1000_0F00, 40, 1, 0);
    ring_seq_next[0] = longint'(dut.u_meas_ring.seq);
    begin
      longint read_before;
      read_before = ring_read[0];
      run_stream(20, 0, 1'b1, 1'b0, 64'd200_000);
      if (ring_read[0] - read_before != 20) fail("meas ring did not recover after restart");
    end

    // Meas ring full: with the reader stopped, 39 of 45 records fit in the
    // 40-record ring and 6 are dropped, which shows as a gap of 6
    begin
      logic [31:0] drops_before;
      longint gaps_before;
      longint read_before;
      read_reg(RegRing + RingDropFull, drops_before);
      gaps_before = ring_gaps[0];
      run_stream(45, 0, 1'b0, 1'b0, 64'd900_000);
      read_reg(RegRing + RingDropFull, data);
      if (data - drops_before != 32'd6) fail($sformatf("meas ring full drops %0d, expected 6", data - drops_before));
      read_before = ring_read[0];
      reader_poll(0);
      run_stream(1, 0, 1'b1, 1'b0, 64'd10_000);
      for (int poll = 0; poll < 50 && ring_read[0] - read_before < 40; poll++) begin
        repeat (1000) @(posedge clk);
        reader_poll(0);
      end
      if (ring_read[0] - read_before != 40 || ring_gaps[0] - gaps_before != 6)
        fail($sformatf("meas ring after the full case: %0d read, gap %0d, expected 40 and 6",
                       ring_read[0] - read_before, ring_gaps[0] - gaps_before));
      ring_gaps[0] = gaps_before;
    end

    // Meas FIFO full: with AW and W held low, 70 records meet a 100-record
    // ring whose FIFO holds 64. The ring must hold meas_rec_ready low rather
    // than drop, and every record must arrive once the memory lets go.
    ring_setup(0, 32'h1000_0F00, 100, 1, 0);
    ring_seq_next[0] = longint'(dut.u_meas_ring.seq);
    begin
      logic [31:0] drops_full_before;
      longint sent_before;
      longint sent_stalled;
      longint read_before;
      longint gaps_before;
      read_reg(RegRing + RingDropFull, drops_full_before);
      read_before = ring_read[0];
      gaps_before = ring_gaps[0];
      sent_before = meas_sent;
      u_mem.stall_pct = 100;
      meas_target += 70;
      repeat (6000) @(posedge clk);
      sent_stalled = meas_sent - sent_before;
      repeat (1000) @(posedge clk);
      if (sent_stalled >= 70 || meas_sent - sent_before != sent_stalled || !meas_rec_valid ||
          meas_rec_ready) begin
        fail($sformatf(
             "meas FIFO full: %0d of 70 records taken during the stall, ready %0b",
             meas_sent - sent_before,
             meas_rec_ready
             ));
      end
      expect_reg(RegRing + RingDropFifo, 32'd0, "meas FIFO drops");
      expect_reg(RegRing + RingDropFull, drops_full_before, "meas ring drops during the stall");
      u_mem.stall_pct = 30;
      run_stream(0, 0, 1'b1, 1'b0, 64'd200_000);
      for (int poll = 0; poll < 50 && ring_read[0] - read_before < 70; poll++) begin
        repeat (1000) @(posedge clk);
        reader_poll(0);
      end
      if (ring_read[0] - read_before != 70 || ring_gaps[0] != gaps_before) begin
        fail($sformatf(
             "meas FIFO full: %0d read, gap %0d, expected 70 and 0",
             ring_read[0] - read_before,
             ring_gaps[0] - gaps_before
             ));
      end
      $display("meas FIFO full: %0d of 70 records taken before the FIFO filled", sent_stalled);
    end
    ring_setup(0, 32'h1000_0F00, 40, 1, 0);
    ring_seq_next[0]  = longint'(dut.u_meas_ring.seq);

    // Restart with writes still unanswered: their late responses are ignored
    u_mem.max_b_delay = 400;
    meas_target += 12;
    while (meas_sent < longint'(meas_target)) @(posedge clk);
    while (dut.u_dma.tag_count == 0) @(posedge clk);
    write_reg(RegRing + RingCtrl, 32'd0);
    write_reg(RegRing + RingCtrl, 32'd1);
    if (dut.u_dma.tag_count == 0) fail("restart case found no write outstanding");
    read_reg(RegRing + RingStatus, data);
    if (data[1] || !data[4]) fail($sformatf("ring status %h while the old run drains", data));
    do begin
      read_reg(RegRing + RingStatus, data);
    end while (!data[1]);
    ring_tail_tb[0] = 0;
    u_mem.mem.delete(longint'(u_mem.head_addr[0] >> 3));
    read_reg(RegRing + RingSeq, data);
    ring_seq_next[0]  = longint'(data);
    u_mem.max_b_delay = 24;
    begin
      longint read_before;
      read_before = ring_read[0];
      run_stream(30, 0, 1'b1, 1'b0, 64'd300_000);
      if (ring_read[0] - read_before != 30 || ring_gaps[0] != 0) begin
        fail($sformatf("after a restart with writes in flight: %0d read", ring_read[0] - read_before
             ));
      end
    end

    // Reset in mid-burst, then an access in the first cycle after it
    meas_target += 400;
    prompt_gap_min = 2;
    prompt_gap_max = 6;
    prompt_target += 400;
    while (!(m_axi_req.w_valid && !m_axi_rsp.w_ready)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    u_bfm.abandon();
    repeat (3) @(posedge clk);
    if (m_axi_req.aw_valid || m_axi_req.w_valid) fail("master drives a transfer in reset");
    meas_target   = int'(meas_sent);
    meas_offered  = meas_sent;
    prompt_target = int'(prompt_sent);
    u_bfm.arm(RegRing + RingHead, RegMeasParam, 32'h55);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (s_axil_rsp.ar_ready || s_axil_rsp.aw_ready || m_axi_req.b_ready) begin
      fail("accept in the first cycle after a reset in mid-burst");
    end
    begin
      logic [1:0] rresp;
      logic [1:0] bresp;
      u_bfm.complete_armed(data, rresp, bresp);
      if (data != 32'd0 || rresp != RespOkay || bresp != RespOkay) fail("ring head not reset");
    end
    // MEAS_PARAM word 0 keeps bits 1:0
    expect_reg(RegMeasParam, 32'h1, "write in the first cycle after reset");
    prompt_gap_min = 12;
    prompt_gap_max = 24;
    ring_setup(0, 32'h1000_0F00, 40, 1, 0);
    ring_setup(1, 32'h1800_0000, 100, 1, 0);
    ring_seq_next[0] = 0;
    ring_seq_next[1] = 0;
    ring_gaps[0] = 0;
    ring_gaps[1] = 0;
    ring_read[0] = 0;
    ring_read[1] = 0;
    run_stream(60, 200, 1'b1, 1'b1, 64'd600_000);
    if (ring_read[0] != 60 || ring_read[1] != 200 || ring_gaps[0] != 0 || ring_gaps[1] != 0) begin
      fail($sformatf(
           "after reset: meas %0d read %0d gaps, prompt %0d read %0d gaps",
           ring_read[0],
           ring_gaps[0],
           ring_read[1],
           ring_gaps[1]
           ));
    end

    // Access latency with R and B ready held high. The window unit takes the
    // request at once and answers two cycles later, as kg_fe does.
    begin
      int edges;
      logic [1:0] rresp;
      u_bfm.read_timed(RegId, data, rresp, edges);
      $display("latency: global register read %0d edges", edges);
      if (data != 32'h4B47_4E53 || rresp != RespOkay || edges != 3) begin
        fail($sformatf("global register read: %h, response %0d, %0d edges", data, rresp, edges));
      end
      u_bfm.write_timed(RegMeasParam + 32'd8, 32'h0000_0321, rresp, edges);
      $display("latency: global register write %0d edges", edges);
      if (rresp != RespOkay || edges != 3 || meas_param[2] != 32'h0000_0001) begin
        fail($sformatf("global register write: response %0d, %0d edges", rresp, edges));
      end
      u_bfm.write_timed(RegCmd + 32'h00C, 32'h1357_9BDF, rresp, edges);
      $display("latency: command register write %0d edges", edges);
      if (rresp != RespOkay || edges != 4) begin
        fail($sformatf("command register write: response %0d, %0d edges", rresp, edges));
      end
      u_bfm.read_timed(RegCmd + 32'h00C, data, rresp, edges);
      $display("latency: command register read %0d edges", edges);
      if (data != 32'h1357_9BDF || rresp != RespOkay || edges != 4) begin
        fail($sformatf("command register read: %h, response %0d, %0d edges", data, rresp, edges));
      end
      write_reg(RegChan + 32'h048, 32'h0A0B_0C0D);
      u_bfm.read_timed(RegChan + 32'h048, data, rresp, edges);
      $display("latency: channel shadow word read %0d edges", edges);
      if (data != 32'h0A0B_0C0D || rresp != RespOkay || edges != 6) begin
        fail($sformatf("channel shadow word read: %h, response %0d, %0d edges", data, rresp, edges
             ));
      end
      u_bfm.read_timed(RegChanActive + 32'h0A4, data, rresp, edges);
      $display("latency: channel view word read %0d edges", edges);
      if (data != {16'd3, 16'h2D00} || rresp != RespOkay || edges != 4) begin
        fail($sformatf("channel view word read: %h, response %0d, %0d edges", data, rresp, edges));
      end
      win_ready_high[2] = 1'b1;
      repeat (2) @(posedge clk);
      u_bfm.read_timed(WinFeE1 + 32'h14, data, rresp, edges);
      $display("latency: front-end window read %0d edges", edges);
      if (data != {8'd2, 8'hA5, 16'h0005} || rresp != RespOkay || edges != 6) begin
        fail($sformatf("front-end window read: %h, response %0d, %0d edges", data, rresp, edges));
      end
    end

    // Register walk: every register of the map read, and written where the
    // write has no side effect. Read-only words must keep their value, the
    // drop counters clear, and the active channel block answers SLVERR.
    begin
      typedef enum {
        WalkRw,
        WalkRo,
        WalkMoving,
        WalkActive,
        WalkClear,
        WalkZero,
        WalkReadOnly
      } walk_e;
      typedef struct {
        logic [31:0] addr;
        walk_e kind;
      } walk_t;
      walk_t walk[$];
      logic [31:0] walk_ro[$] = '{
          RegId,
          RegVersion,
          32'h014,
          32'h020,
          32'h024,
          32'h028,
          32'h030,
          32'h034,
          RegIrqPendingExt,
          RegCmd + 32'h024,
          RegCmd + 32'h044,
          RegCmd + 32'h094,
          RegCmd + 32'h0A0,
          RegCmd + 32'h0A4,
          RegCmd + 32'h0A8,
          RegCmd + 32'h0AC,
          RegCmd + 32'h0B0,
          RegCmd + 32'h0B4
      };
      logic [31:0] walk_moving[$] = '{32'h018, 32'h01C};
      logic [31:0] walk_rw[$] = '{
          RegControl,
          RegIrqEnable,
          RegIrqEnableExt,
          32'h120,
          32'h180,
          RegCmd + 32'h000,
          RegCmd + 32'h004,
          RegCmd + 32'h008,
          RegCmd + 32'h00C,
          RegCmd + 32'h010,
          RegCmd + 32'h014,
          RegCmd + 32'h018,
          RegCmd + 32'h01C,
          RegCmd + 32'h080,
          RegCmd + 32'h084,
          RegCmd + 32'h088,
          RegCmd + 32'h08C
      };
      logic [31:0] walk_zero[$] = '{RegCmd + 32'h020, RegCmd + 32'h040, RegChan + 32'h03C};
      logic [31:0] walk_read[$] = '{
          RegStatus,
          RegStatusExt,
          RegFeParamE1,
          RegTrkParam,
          RegMeasParam,
          RegCounter,
          RegExtCounter,
          RegCmd + 32'h090,
          RegCmd + 32'h0B8
      };
      logic [31:0] walk_ring_read[$] = '{
          RingCtrl,
          RingBase,
          RingSize,
          RingHeadAddr,
          RingTail,
          RingSeq,
          RingCoalCount,
          RingCoalTime
      };
      logic [31:0] value, after;
      logic [1:0] wresp, rresp;
      int walked = 0;

      foreach (walk_ro[k]) walk.push_back('{walk_ro[k], WalkRo});
      foreach (walk_moving[k]) walk.push_back('{walk_moving[k], WalkMoving});
      foreach (walk_rw[k]) walk.push_back('{walk_rw[k], WalkRw});
      foreach (walk_zero[k]) walk.push_back('{walk_zero[k], WalkZero});
      foreach (walk_read[k]) walk.push_back('{walk_read[k], WalkReadOnly});
      for (int w = 0; w < 6; w++) begin
        walk.push_back('{RegChan + 32'(4 * w), WalkRw});
        walk.push_back('{RegChanActive + 32'(4 * w), WalkActive});
      end
      walk.push_back('{RegChanActive + 32'h20, WalkActive});
      walk.push_back('{RegChanActive + 32'h24, WalkActive});
      for (int r = 0; r < 2; r++) begin
        walk.push_back('{RegRing + 32'(r * 'h40) + RingHead, WalkMoving});
        walk.push_back('{RegRing + 32'(r * 'h40) + RingStatus, WalkMoving});
        walk.push_back('{RegRing + 32'(r * 'h40) + RingDropFull, WalkClear});
        walk.push_back('{RegRing + 32'(r * 'h40) + RingDropFifo, WalkClear});
        foreach (walk_ring_read[k]) walk.push_back('{RegRing + 32'(r * 'h40) + walk_ring_read[k], WalkReadOnly});
      end

      foreach (walk[k]) begin
        u_bfm.read(walk[k].addr, value, rresp);
        if (rresp != RespOkay) fail($sformatf("walk: read %h answered %0d", walk[k].addr, rresp));
        if (walk[k].kind == WalkZero && value != '0)
          fail($sformatf("walk: %h reads %h, not zero", walk[k].addr, value));
        if (walk[k].kind == WalkZero || walk[k].kind == WalkReadOnly) continue;
        u_bfm.write(walk[k].addr, walk[k].kind == WalkRw ? value : ~value, 4'hF, wresp);
        u_bfm.read(walk[k].addr, after, rresp);
        walked++;
        unique case (walk[k].kind)
          WalkRw, WalkRo:
          if (after != value) fail($sformatf("walk: %h reads %h after the write, was %h", walk[k].addr, after, value));
          WalkActive:
          if (wresp != RespSlvErr || after != value)
            fail($sformatf("walk: active word %h answered %0d and reads %h, was %h", walk[k].addr, wresp,
                           after, value));
          WalkClear:
          if (after != '0) fail($sformatf("walk: counter %h reads %h after a write", walk[k].addr, after));
          default: ;
        endcase
      end
      u_bfm.read(RegRing + 32'h30, value, rresp);
      u_bfm.write(RegRing + 32'h30, value, 4'hF, wresp);
      if (rresp != RespSlvErr || wresp != RespSlvErr)
        fail($sformatf("walk: unlisted ring offset 0x30 answered %0d and %0d", rresp, wresp));
      $display("register walk: %0d registers read, %0d written", walk.size(), walked);
    end

    // Reserved bits read as zero: all ones written to every register word
    // with reserved bits, read back as the register map's fields
    begin
      logic [31:0] shadow_fields[8] = '{
          32'h3F07_1F01,
          32'h3FFF_3FFF,
          32'h3FFF_3FFF,
          32'hFFFF_FFFF,
          32'hFFFF_7F7F,
          32'h1F03_FF07,
          32'hFFFF_FFFF,
          32'hFFFF_FF03
      };
      logic [31:0] job_fields[4] = '{32'h1FFF_FFFF, 32'hFFF3_3FFF, 32'hFFFF_FFFF, 32'h0000_FFFF};
      logic [31:0] shadow;
      logic [31:0] active;
      logic [31:0] saved;
      logic [31:0] ring_fields[3] = '{RingSize, RingTail, RingCoalCount};
      logic [31:0] fe_fields[8] = '{
          32'h003F_0F1F,
          32'hFF0F_FFFF,
          32'h0F1F_0F03,
          32'h0000_FFFF,
          32'hEF1F_1FF3,
          32'hFFFF_FFFF,
          32'hEF1F_1FF3,
          32'hFFFF_FFFF
      };
      logic [31:0] trk_fields[16] = '{
          32'h0000_FFFF,
          32'hFF7F_FFFF,
          32'hFFFF_FFFF,
          32'h0FFF_FFFF,
          32'hFFFF_FFFF,
          32'hFFFF_FFFF,
          32'h3FFF_FFFF,
          32'hFFFF_FFFF,
          32'h0,
          32'h0,
          32'h0,
          32'h0,
          32'h0,
          32'h0,
          32'h0,
          32'h0
      };
      logic [31:0] acq_fields[8] = '{
          32'h3F3F_3F3F,
          32'hFFFF_FFFF,
          32'h000F_FFFF,
          32'h0000_00FF,
          32'h0,
          32'h0,
          32'h0,
          32'h0
      };
      logic [31:0] meas_fields[4] = '{32'h0000_0003, 32'h00FF_FFFF, 32'h0000_001F, 32'h0};

      // The last channel, idle and not used above, with its lock flags all set
      shadow = RegChan + 32'(64 * (NumChan - 1));
      active = RegChanActive + 32'(64 * (NumChan - 1));
      lock_flags[NumChan-1] = '1;
      chan_gen[NumChan-1] = 8'hFF;
      for (int w = 0; w < 8; w++) begin
        write_reg(shadow + 32'(4 * w), 32'hFFFF_FFFF);
        expect_reg(shadow + 32'(4 * w), shadow_fields[w], $sformatf("reserved bits of shadow word %0d", w));
      end
      write_reg(shadow + 32'h3C, 32'd1);
      for (int w = 0; w < 7; w++) begin
        expect_reg(active + 32'(4 * w), shadow_fields[w], $sformatf("reserved bits of active word %0d", w));
      end
      // DLL mode 3 reads back as 0 in the active view
      expect_reg(active + 32'h1C, 32'hFFFF_FF00, "reserved bits of active word 7");
      expect_reg(active + 32'h20, 32'h00FF_077F, "reserved bits of the channel status word");
      expect_reg(active + 32'h24, 32'hFFFF_FFFF, "channel C/N0 word with every bit set");
      lock_flags[NumChan-1] = '0;

      for (int w = 0; w < 4; w++) begin
        write_reg(RegCmd + 32'h080 + 32'(4 * w), 32'hFFFF_FFFF);
        expect_reg(RegCmd + 32'h080 + 32'(4 * w), job_fields[w], $sformatf("reserved bits of ACQ_JOB%0d", w));
      end
      write_reg(RegCmd + 32'h014, 32'hFFFF_FFFF);
      expect_reg(RegCmd + 32'h014, 32'h007F_3FFF, "reserved bits of CMD_CODE_POS");
      write_reg(RegCmd + 32'h018, 32'hFFFF_FFFF);
      expect_reg(RegCmd + 32'h018, 32'h0000_FFFF, "reserved bits of CMD_CODE_PERIOD");

      // Control words keep their enable bits, so only the reserved bits are set
      read_reg(RegControl, saved);
      write_reg(RegControl, 32'hFFFF_FFFE | saved);
      expect_reg(RegControl, saved, "reserved bits of CONTROL");
      read_reg(RegIrqEnableExt, saved);
      write_reg(RegIrqEnableExt, 32'hFFFF_FFFF);
      expect_reg(RegIrqEnableExt, 32'h0000_00FF, "reserved bits of IRQ_ENABLE_EXT");
      write_reg(RegIrqEnableExt, saved);

      // Parameter words, with the fields of each unit's tables, as read and as
      // driven to the unit
      for (int w = 0; w < 8; w++) begin
        check_param_word(RegFeParamE1 + 32'(4 * w), fe_fields[w], $sformatf("FE_PARAM_E1 word %0d", w));
        if (fe_param_e1[w] != fe_fields[w]) fail($sformatf("fe_param_e1 port word %0d", w));
        check_param_word(RegFeParamE5a + 32'(4 * w), fe_fields[w], $sformatf("FE_PARAM_E5A word %0d", w));
        if (fe_param_e5a[w] != fe_fields[w]) fail($sformatf("fe_param_e5a port word %0d", w));
        check_param_word(RegAcqParam + 32'(4 * w), acq_fields[w], $sformatf("ACQ_PARAM word %0d", w));
        if (acq_param[w] != acq_fields[w]) fail($sformatf("acq_param port word %0d", w));
      end
      for (int w = 0; w < 16; w++) begin
        check_param_word(RegTrkParam + 32'(4 * w), trk_fields[w], $sformatf("TRK_PARAM word %0d", w));
        if (trk_param[w] != trk_fields[w]) fail($sformatf("trk_param port word %0d", w));
      end
      for (int w = 0; w < 4; w++) begin
        check_param_word(RegMeasParam + 32'(4 * w), meas_fields[w], $sformatf("MEAS_PARAM word %0d", w));
        if (meas_param[w] != meas_fields[w]) fail($sformatf("meas_param port word %0d", w));
      end

      for (int r = 0; r < 2; r++) begin
        logic [31:0] regs;
        regs = RegRing + 32'(r * 'h40);
        read_reg(regs + RingCtrl, saved);
        write_reg(regs + RingCtrl, 32'hFFFF_FFFE | saved);
        expect_reg(regs + RingCtrl, saved, $sformatf("reserved bits of ring %0d RING_CTRL", r));
        foreach (ring_fields[k]) begin
          read_reg(regs + ring_fields[k], saved);
          write_reg(regs + ring_fields[k], 32'hFFFF_FFFF);
          expect_reg(regs + ring_fields[k], 32'h0000_FFFF,
                     $sformatf("reserved bits of ring %0d register %h", r, ring_fields[k]));
          write_reg(regs + ring_fields[k], saved);
        end
      end
    end

    errors += u_mem.errors;
    if (errors == 0) $display("PASS tb_host");
    else $display("FAIL tb_host: %0d errors", errors);
    $finish;
  end

  // Functional coverage: each ring's index wrapping, alone and under
  // backpressure (earlier records still in the ring's FIFO, or the memory
  // stalling a write channel), and records meeting a full ring
  covergroup cg_ring with function sample (logic ring, logic wrap, logic stalled, logic full);
    ring_point: coverpoint ring {
      bins meas = {1'b0};
      bins prompt = {1'b1};
    }
    event_point: coverpoint {wrap, stalled, full} {
      bins wrap = {3'b100, 3'b101};
      bins wrap_stalled = {3'b110, 3'b111};
      bins full = {3'b001, 3'b011, 3'b101, 3'b111};
    }
    ring_event: cross ring_point, event_point;
  endgroup

  cg_ring ring_cov = new();
  logic axi_stall;
  logic [1:0] ring_wrap;
  logic [1:0] ring_full;
  logic [1:0] ring_backed;

  assign axi_stall = (m_axi_req.aw_valid && !m_axi_rsp.aw_ready)
      || (m_axi_req.w_valid && !m_axi_rsp.w_ready);
  assign ring_backed[0] = axi_stall || (dut.u_meas_ring.fifo_count != '0);
  assign ring_backed[1] = axi_stall || (dut.u_prompt_ring.fifo_count != '0);
  assign ring_wrap[0] = dut.u_meas_ring.take && (dut.u_meas_ring.accept_next == '0);
  assign ring_wrap[1] = dut.u_prompt_ring.take && (dut.u_prompt_ring.accept_next == '0);
  assign ring_full[0] = dut.u_meas_ring.in_valid && dut.u_meas_ring.run
      && !dut.u_meas_ring.ring_room;
  assign ring_full[1] = dut.u_prompt_ring.in_valid && dut.u_prompt_ring.run
      && !dut.u_prompt_ring.ring_room;

  always @(posedge clk) begin
    for (int r = 0; r < 2; r++)
      if (rst_n && (ring_wrap[r] || ring_full[r]))
        ring_cov.sample(1'(r), ring_wrap[r], ring_backed[r], ring_full[r]);
  end

endmodule
