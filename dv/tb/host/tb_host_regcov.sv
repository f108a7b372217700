// Functional coverage of the register map: every global, parameter, ring,
// channel and command register written and read over AXI4-Lite
module tb_host_regcov
  import kg_pkg::*;
  import kg_regs_pkg::*;
(
    input logic         clk,
    input kg_axil_req_t req,
    input kg_axil_rsp_t rsp
);

  // Register of an access, with channel and counter blocks folded onto one entry
  function automatic logic [31:0] fold(input logic [31:0] addr);
    if (addr >= KG_EVENT_COUNT(0) && addr < KG_EVENT_COUNT(25)) return KG_EVENT_COUNT(0);
    if (addr >= KG_EXT_COUNT(0) && addr < KG_EXT_COUNT(5)) return KG_EXT_COUNT(0);
    if (addr >= 32'h1000 && addr < 32'h2000) return KG_CHAN_SHADOW(0, 0) + (addr & 32'h3C);
    if (addr >= 32'h2000 && addr < 32'h3000) return KG_CHAN_ACTIVE(0, 0) + (addr & 32'h3C);
    if (addr >= KG_FE_PARAM_E1(0) && addr < KG_MEAS_PARAM(4)) return addr & ~32'h1C;
    return addr;
  endfunction

  // Bins take constants, not function calls
  localparam logic [31:0] FeParamE10 = KG_FE_PARAM_E1(0);
  localparam logic [31:0] FeParamE5a0 = KG_FE_PARAM_E5A(0);
  localparam logic [31:0] TrkParam0 = KG_TRK_PARAM(0);
  localparam logic [31:0] TrkParam8 = KG_TRK_PARAM(8);
  localparam logic [31:0] AcqParam0 = KG_ACQ_PARAM(0);
  localparam logic [31:0] MeasParam0 = KG_MEAS_PARAM(0);
  localparam logic [31:0] EventCount0 = KG_EVENT_COUNT(0);
  localparam logic [31:0] ExtCount0 = KG_EXT_COUNT(0);
  localparam logic [31:0] RingCtrl0 = KG_RING_CTRL(0);
  localparam logic [31:0] RingCtrl1 = KG_RING_CTRL(1);
  localparam logic [31:0] RingBase0 = KG_RING_BASE(0);
  localparam logic [31:0] RingBase1 = KG_RING_BASE(1);
  localparam logic [31:0] RingSize0 = KG_RING_SIZE(0);
  localparam logic [31:0] RingSize1 = KG_RING_SIZE(1);
  localparam logic [31:0] RingHeadAddr0 = KG_RING_HEAD_ADDR(0);
  localparam logic [31:0] RingHeadAddr1 = KG_RING_HEAD_ADDR(1);
  localparam logic [31:0] RingTail0 = KG_RING_TAIL(0);
  localparam logic [31:0] RingTail1 = KG_RING_TAIL(1);
  localparam logic [31:0] RingHead0 = KG_RING_HEAD(0);
  localparam logic [31:0] RingHead1 = KG_RING_HEAD(1);
  localparam logic [31:0] RingStatus0 = KG_RING_STATUS(0);
  localparam logic [31:0] RingStatus1 = KG_RING_STATUS(1);
  localparam logic [31:0] RingSeq0 = KG_RING_SEQ(0);
  localparam logic [31:0] RingSeq1 = KG_RING_SEQ(1);
  localparam logic [31:0] RingDropFull0 = KG_RING_DROP_FULL(0);
  localparam logic [31:0] RingDropFull1 = KG_RING_DROP_FULL(1);
  localparam logic [31:0] RingDropFifo0 = KG_RING_DROP_FIFO(0);
  localparam logic [31:0] RingDropFifo1 = KG_RING_DROP_FIFO(1);
  localparam logic [31:0] RingCoalCount0 = KG_RING_COAL_COUNT(0);
  localparam logic [31:0] RingCoalCount1 = KG_RING_COAL_COUNT(1);
  localparam logic [31:0] RingCoalTime0 = KG_RING_COAL_TIME(0);
  localparam logic [31:0] RingCoalTime1 = KG_RING_COAL_TIME(1);
  localparam logic [31:0] ChanCommit0 = KG_CHAN_COMMIT(0);
  localparam logic [31:0] ChanState0 = KG_CHAN_STATE(0);
  localparam logic [31:0] ChanCn0Slips0 = KG_CHAN_CN0_SLIPS(0);

  localparam logic [31:0] ChanShadowWord0 = KG_CHAN_SHADOW(0, 0);
  localparam logic [31:0] ChanShadowWord1 = KG_CHAN_SHADOW(0, 1);
  localparam logic [31:0] ChanShadowWord2 = KG_CHAN_SHADOW(0, 2);
  localparam logic [31:0] ChanShadowWord3 = KG_CHAN_SHADOW(0, 3);
  localparam logic [31:0] ChanShadowWord4 = KG_CHAN_SHADOW(0, 4);
  localparam logic [31:0] ChanShadowWord5 = KG_CHAN_SHADOW(0, 5);
  localparam logic [31:0] ChanShadowWord6 = KG_CHAN_SHADOW(0, 6);
  localparam logic [31:0] ChanShadowWord7 = KG_CHAN_SHADOW(0, 7);
  localparam logic [31:0] ChanActiveWord0 = KG_CHAN_ACTIVE(0, 0);
  localparam logic [31:0] ChanActiveWord1 = KG_CHAN_ACTIVE(0, 1);
  localparam logic [31:0] ChanActiveWord2 = KG_CHAN_ACTIVE(0, 2);
  localparam logic [31:0] ChanActiveWord3 = KG_CHAN_ACTIVE(0, 3);
  localparam logic [31:0] ChanActiveWord4 = KG_CHAN_ACTIVE(0, 4);
  localparam logic [31:0] ChanActiveWord5 = KG_CHAN_ACTIVE(0, 5);
  localparam logic [31:0] ChanActiveWord6 = KG_CHAN_ACTIVE(0, 6);
  localparam logic [31:0] ChanActiveWord7 = KG_CHAN_ACTIVE(0, 7);
  localparam logic [31:0] AcqJobWord0 = KG_ACQ_JOB(0);
  localparam logic [31:0] AcqJobWord1 = KG_ACQ_JOB(1);
  localparam logic [31:0] AcqJobWord2 = KG_ACQ_JOB(2);
  localparam logic [31:0] AcqJobWord3 = KG_ACQ_JOB(3);
  localparam logic [31:0] AcqResultWord0 = KG_ACQ_RESULT(0);
  localparam logic [31:0] AcqResultWord1 = KG_ACQ_RESULT(1);
  localparam logic [31:0] AcqResultWord2 = KG_ACQ_RESULT(2);
  localparam logic [31:0] AcqResultWord3 = KG_ACQ_RESULT(3);
  localparam logic [31:0] AcqResultWord4 = KG_ACQ_RESULT(4);
  localparam logic [31:0] AcqResultWord5 = KG_ACQ_RESULT(5);

  covergroup cg_written with function sample (logic [31:0] addr);
    coverpoint addr {
      bins id = {KG_ID};
      bins version = {KG_VERSION};
      bins control = {KG_CONTROL};
      bins status = {KG_STATUS};
      bins irq_enable = {KG_IRQ_ENABLE};
      bins irq_pending = {KG_IRQ_PENDING};
      bins time_lo = {KG_TIME_LO};
      bins time_hi = {KG_TIME_HI};
      bins pps_lo = {KG_PPS_LO};
      bins pps_hi = {KG_PPS_HI};
      bins pps_phase = {KG_PPS_PHASE};
      bins chan_active_lo = {KG_CHAN_ACTIVE_LO};
      bins chan_active_hi = {KG_CHAN_ACTIVE_HI};
      bins status_ext = {KG_STATUS_EXT};
      bins irq_enable_ext = {KG_IRQ_ENABLE_EXT};
      bins irq_pending_ext = {KG_IRQ_PENDING_EXT};
      bins fe_param_e1 = {FeParamE10};
      bins fe_param_e5a = {FeParamE5a0};
      bins trk_param = {TrkParam0, TrkParam8};
      bins acq_param = {AcqParam0};
      bins meas_param = {MeasParam0};
      bins event_count = {EventCount0};
      bins ext_count = {ExtCount0};
      bins ring_ctrl = {RingCtrl0, RingCtrl1};
      bins ring_base = {RingBase0, RingBase1};
      bins ring_size = {RingSize0, RingSize1};
      bins ring_head_addr = {RingHeadAddr0, RingHeadAddr1};
      bins ring_tail = {RingTail0, RingTail1};
      bins ring_head = {RingHead0, RingHead1};
      bins ring_status = {RingStatus0, RingStatus1};
      bins ring_seq = {RingSeq0, RingSeq1};
      bins ring_drop_full = {RingDropFull0, RingDropFull1};
      bins ring_drop_fifo = {RingDropFifo0, RingDropFifo1};
      bins ring_coal_count = {RingCoalCount0, RingCoalCount1};
      bins ring_coal_time = {RingCoalTime0, RingCoalTime1};
      bins chan_shadow[] = {ChanShadowWord0, ChanShadowWord1, ChanShadowWord2, ChanShadowWord3, ChanShadowWord4, ChanShadowWord5, ChanShadowWord6, ChanShadowWord7};
      bins chan_commit = {ChanCommit0};
      bins chan_active[] = {ChanActiveWord0, ChanActiveWord1, ChanActiveWord2, ChanActiveWord3, ChanActiveWord4, ChanActiveWord5, ChanActiveWord6, ChanActiveWord7};
      bins chan_state = {ChanState0};
      bins chan_cn0_slips = {ChanCn0Slips0};
      bins cmd[] = {KG_CMD_CARR_CYCLES, KG_CMD_CARR_PHASE, KG_CMD_CARR_RATE, KG_CMD_CODE_FRAC, KG_CMD_CODE_RATE, KG_CMD_CODE_POS, KG_CMD_CODE_PERIOD, KG_CMD_APPLY_TICK, KG_CMD_ISSUE, KG_CMD_LAST_TICK};
      bins ho_req = {KG_HO_REQ};
      bins ho_status = {KG_HO_STATUS};
      bins acq_job[] = {AcqJobWord0, AcqJobWord1, AcqJobWord2, AcqJobWord3};
      bins acq_submit = {KG_ACQ_SUBMIT};
      bins acq_status = {KG_ACQ_STATUS};
      bins acq_result[] = {AcqResultWord0, AcqResultWord1, AcqResultWord2, AcqResultWord3, AcqResultWord4, AcqResultWord5};
      bins acq_pop = {KG_ACQ_POP};
    }
  endgroup

  covergroup cg_read with function sample (logic [31:0] addr);
    coverpoint addr {
      bins id = {KG_ID};
      bins version = {KG_VERSION};
      bins control = {KG_CONTROL};
      bins status = {KG_STATUS};
      bins irq_enable = {KG_IRQ_ENABLE};
      bins irq_pending = {KG_IRQ_PENDING};
      bins time_lo = {KG_TIME_LO};
      bins time_hi = {KG_TIME_HI};
      bins pps_lo = {KG_PPS_LO};
      bins pps_hi = {KG_PPS_HI};
      bins pps_phase = {KG_PPS_PHASE};
      bins chan_active_lo = {KG_CHAN_ACTIVE_LO};
      bins chan_active_hi = {KG_CHAN_ACTIVE_HI};
      bins status_ext = {KG_STATUS_EXT};
      bins irq_enable_ext = {KG_IRQ_ENABLE_EXT};
      bins irq_pending_ext = {KG_IRQ_PENDING_EXT};
      bins fe_param_e1 = {FeParamE10};
      bins fe_param_e5a = {FeParamE5a0};
      bins trk_param = {TrkParam0, TrkParam8};
      bins acq_param = {AcqParam0};
      bins meas_param = {MeasParam0};
      bins event_count = {EventCount0};
      bins ext_count = {ExtCount0};
      bins ring_ctrl = {RingCtrl0, RingCtrl1};
      bins ring_base = {RingBase0, RingBase1};
      bins ring_size = {RingSize0, RingSize1};
      bins ring_head_addr = {RingHeadAddr0, RingHeadAddr1};
      bins ring_tail = {RingTail0, RingTail1};
      bins ring_head = {RingHead0, RingHead1};
      bins ring_status = {RingStatus0, RingStatus1};
      bins ring_seq = {RingSeq0, RingSeq1};
      bins ring_drop_full = {RingDropFull0, RingDropFull1};
      bins ring_drop_fifo = {RingDropFifo0, RingDropFifo1};
      bins ring_coal_count = {RingCoalCount0, RingCoalCount1};
      bins ring_coal_time = {RingCoalTime0, RingCoalTime1};
      bins chan_shadow[] = {ChanShadowWord0, ChanShadowWord1, ChanShadowWord2, ChanShadowWord3, ChanShadowWord4, ChanShadowWord5, ChanShadowWord6, ChanShadowWord7};
      bins chan_commit = {ChanCommit0};
      bins chan_active[] = {ChanActiveWord0, ChanActiveWord1, ChanActiveWord2, ChanActiveWord3, ChanActiveWord4, ChanActiveWord5, ChanActiveWord6, ChanActiveWord7};
      bins chan_state = {ChanState0};
      bins chan_cn0_slips = {ChanCn0Slips0};
      bins cmd[] = {KG_CMD_CARR_CYCLES, KG_CMD_CARR_PHASE, KG_CMD_CARR_RATE, KG_CMD_CODE_FRAC, KG_CMD_CODE_RATE, KG_CMD_CODE_POS, KG_CMD_CODE_PERIOD, KG_CMD_APPLY_TICK, KG_CMD_ISSUE, KG_CMD_LAST_TICK};
      bins ho_req = {KG_HO_REQ};
      bins ho_status = {KG_HO_STATUS};
      bins acq_job[] = {AcqJobWord0, AcqJobWord1, AcqJobWord2, AcqJobWord3};
      bins acq_submit = {KG_ACQ_SUBMIT};
      bins acq_status = {KG_ACQ_STATUS};
      bins acq_result[] = {AcqResultWord0, AcqResultWord1, AcqResultWord2, AcqResultWord3, AcqResultWord4, AcqResultWord5};
      bins acq_pop = {KG_ACQ_POP};
    }
  endgroup

  cg_written written = new();
  cg_read read = new();

  always @(posedge clk) begin
    if (req.aw_valid && rsp.aw_ready) written.sample(fold(req.aw_addr));
    if (req.ar_valid && rsp.ar_ready) read.sample(fold(req.ar_addr));
  end

endmodule
