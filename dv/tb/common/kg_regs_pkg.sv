// Register map of sw/kg_regs.h for the testbenches, written by dv/scripts/gen_regs_pkg.py
// from the header. Do not edit: change the header and run the script.
package kg_regs_pkg;

  localparam logic [31:0] KG_ID = 32'h0000;
  localparam logic [31:0] KG_VERSION = 32'h0004;
  localparam logic [31:0] KG_CONTROL = 32'h0008;
  localparam logic [31:0] KG_STATUS = 32'h000C;
  localparam logic [31:0] KG_IRQ_ENABLE = 32'h0010;
  localparam logic [31:0] KG_IRQ_PENDING = 32'h0014;
  localparam logic [31:0] KG_TIME_LO = 32'h0018;
  localparam logic [31:0] KG_TIME_HI = 32'h001C;
  localparam logic [31:0] KG_PPS_LO = 32'h0020;
  localparam logic [31:0] KG_PPS_HI = 32'h0024;
  localparam logic [31:0] KG_PPS_PHASE = 32'h0028;
  localparam logic [31:0] KG_CHAN_ACTIVE_LO = 32'h0030;
  localparam logic [31:0] KG_CHAN_ACTIVE_HI = 32'h0034;
  localparam logic [31:0] KG_STATUS_EXT = 32'h0040;
  localparam logic [31:0] KG_IRQ_ENABLE_EXT = 32'h0044;
  localparam logic [31:0] KG_IRQ_PENDING_EXT = 32'h0048;
  localparam logic [31:0] KG_ID_VALUE = 32'h4B474E53;
  function automatic logic [31:0] KG_VERSION_MAJOR(input logic [63:0] arg_v);
    return 32'((((arg_v) >> 24) & 32'hFF));
  endfunction
  function automatic logic [31:0] KG_VERSION_MINOR(input logic [63:0] arg_v);
    return 32'((((arg_v) >> 16) & 32'hFF));
  endfunction
  function automatic logic [31:0] KG_VERSION_ENGINES(input logic [63:0] arg_v);
    return 32'((((arg_v) >> 8) & 32'hFF));
  endfunction
  function automatic logic [31:0] KG_VERSION_CHANNELS(input logic [63:0] arg_v);
    return 32'(((arg_v) & 32'hFF));
  endfunction
  localparam logic [31:0] KG_CONTROL_IRQ_EN = 32'((32'd1 << 0));
  localparam logic [31:0] KG_ST_FE_E1_BLANK = 32'((32'd1 << 0));
  localparam logic [31:0] KG_ST_FE_E1_ADC_SAT = 32'((32'd1 << 1));
  localparam logic [31:0] KG_ST_FE_E1_EXTRA = 32'((32'd1 << 2));
  localparam logic [31:0] KG_ST_FE_E1_MISSING = 32'((32'd1 << 3));
  localparam logic [31:0] KG_ST_FE_E5A_BLANK = 32'((32'd1 << 4));
  localparam logic [31:0] KG_ST_FE_E5A_ADC_SAT = 32'((32'd1 << 5));
  localparam logic [31:0] KG_ST_FE_E5A_EXTRA = 32'((32'd1 << 6));
  localparam logic [31:0] KG_ST_FE_E5A_MISSING = 32'((32'd1 << 7));
  localparam logic [31:0] KG_ST_CORR_SAT = 32'((32'd1 << 8));
  localparam logic [31:0] KG_ST_CORR_OVERRUN = 32'((32'd1 << 9));
  localparam logic [31:0] KG_ST_CORR_STALE_DROP = 32'((32'd1 << 10));
  localparam logic [31:0] KG_ST_CORR_LATE_CMD = 32'((32'd1 << 11));
  localparam logic [31:0] KG_ST_TRK_HANDOVER_REJECT = 32'((32'd1 << 12));
  localparam logic [31:0] KG_ST_TRK_SYNC = 32'((32'd1 << 13));
  localparam logic [31:0] KG_ST_TRK_REACQ = 32'((32'd1 << 14));
  localparam logic [31:0] KG_ST_TRK_LOCK_LOST = 32'((32'd1 << 15));
  localparam logic [31:0] KG_ST_TRK_SLIP = 32'((32'd1 << 16));
  localparam logic [31:0] KG_ST_TRK_STALE_DROP = 32'((32'd1 << 17));
  localparam logic [31:0] KG_ST_ACQ_LOAD_DROPPED = 32'((32'd1 << 18));
  localparam logic [31:0] KG_ST_ACQ_QUEUE_FULL = 32'((32'd1 << 19));
  localparam logic [31:0] KG_ST_ACQ_JOB_DONE = 32'((32'd1 << 20));
  localparam logic [31:0] KG_ST_MEAS_RECORD_DROP = 32'((32'd1 << 21));
  localparam logic [31:0] KG_ST_MEAS_SNAP_OVERFLOW = 32'((32'd1 << 22));
  localparam logic [31:0] KG_ST_MEAS_PPS = 32'((32'd1 << 23));
  localparam logic [31:0] KG_ST_MEAS_EPOCH = 32'((32'd1 << 24));
  localparam logic [31:0] KG_ST_MEAS_RING = 32'((32'd1 << 25));
  localparam logic [31:0] KG_ST_PROMPT_RING = 32'((32'd1 << 26));
  localparam logic [31:0] KG_ST_MEAS_RING_HALT = 32'((32'd1 << 27));
  localparam logic [31:0] KG_ST_PROMPT_RING_HALT = 32'((32'd1 << 28));
  localparam logic [31:0] KG_ST_MEAS_RING_DROP = 32'((32'd1 << 29));
  localparam logic [31:0] KG_ST_PROMPT_RING_DROP = 32'((32'd1 << 30));
  localparam logic [31:0] KG_ST_HANDOVER_DONE = 32'((32'd1 << 31));
  function automatic logic [31:0] KG_FE_PARAM_E1(input logic [63:0] arg_n);
    return 32'((32'h0100 + 32'd4 * (arg_n)));
  endfunction
  function automatic logic [31:0] KG_FE_PARAM_E5A(input logic [63:0] arg_n);
    return 32'((32'h0120 + 32'd4 * (arg_n)));
  endfunction
  function automatic logic [31:0] KG_TRK_PARAM(input logic [63:0] arg_n);
    return 32'((32'h0140 + 32'd4 * (arg_n)));
  endfunction
  function automatic logic [31:0] KG_ACQ_PARAM(input logic [63:0] arg_n);
    return 32'((32'h0180 + 32'd4 * (arg_n)));
  endfunction
  function automatic logic [31:0] KG_MEAS_PARAM(input logic [63:0] arg_n);
    return 32'((32'h01A0 + 32'd4 * (arg_n)));
  endfunction
  function automatic logic [31:0] KG_TRK_P3_PULLIN_LIMIT(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'hFF) << 8));
  endfunction
  function automatic logic [31:0] KG_TRK_P4_STEPUP_WINDOWS(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'hFF) << 16));
  endfunction
  function automatic logic [31:0] KG_TRK_P6_DWELL(input logic [63:0] arg_ms);
    return 32'(((32'(arg_ms) - 32'd1) & 32'h3));
  endfunction
  function automatic logic [31:0] KG_TRK_P6_ROUNDS(input logic [63:0] arg_r);
    return 32'((((32'(arg_r) - 32'd1) & 32'hF) << 2));
  endfunction
  function automatic logic [31:0] KG_TRK_P6_M(input logic [63:0] arg_m);
    return 32'(((32'(arg_m) & 32'hF) << 6));
  endfunction
  function automatic logic [31:0] KG_TRK_P6_N(input logic [63:0] arg_n);
    return 32'(((32'(arg_n) & 32'hF) << 10));
  endfunction
  function automatic logic [31:0] KG_TRK_P6_THRESHOLD(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'hFFFF) << 14));
  endfunction
  function automatic logic [31:0] KG_ACQ_P0_SHIFT(input logic [63:0] arg_k, input logic [63:0] arg_sh);
    return 32'(((32'(arg_sh) & 32'h3F) << (32'd8 * (32'(arg_k) & 32'h3))));
  endfunction
  function automatic logic [31:0] KG_ACQ_P2_BATCHES(input logic [63:0] arg_n);
    return 32'((32'(arg_n) & 32'hFFFF));
  endfunction
  function automatic logic [31:0] KG_ACQ_P2_TOLERANCE(input logic [63:0] arg_n);
    return 32'(((32'(arg_n) & 32'hF) << 16));
  endfunction
  function automatic logic [31:0] KG_ACQ_P3_SAMPLE_DELAY(input logic [63:0] arg_d);
    return 32'((32'(arg_d) & 32'hFF));
  endfunction
  localparam logic [31:0] KG_MEAS_P0_GRID_EN = 32'((32'd1 << 0));
  localparam logic [31:0] KG_MEAS_P0_PPS_ALIGN = 32'((32'd1 << 1));
  localparam logic [31:0] KG_MEAS_P1_OFFSET_MASK = 32'h00FFFFFF;
  localparam logic [31:0] KG_MEAS_P2_HOLD_MASK = 32'h0000001F;
  function automatic logic [31:0] KG_EVENT_COUNT(input logic [63:0] arg_bit);
    return 32'((32'h0200 + 32'd4 * (arg_bit)));
  endfunction
  localparam logic [31:0] KG_STX_FE_E1_BLANK_PULSE = 32'((32'd1 << 0));
  localparam logic [31:0] KG_STX_FE_E1_NOTCH = 32'((32'd1 << 1));
  localparam logic [31:0] KG_STX_FE_E5A_BLANK_PULSE = 32'((32'd1 << 2));
  localparam logic [31:0] KG_STX_FE_E5A_NOTCH = 32'((32'd1 << 3));
  localparam logic [31:0] KG_STX_COH_STALE = 32'((32'd1 << 4));
  localparam logic [31:0] KG_STX_COH_SET_MIX = 32'((32'd1 << 5));
  function automatic logic [31:0] KG_EXT_COUNT(input logic [63:0] arg_bit);
    return 32'((32'h0280 + 32'd4 * (arg_bit)));
  endfunction
  localparam logic [31:0] KG_RING_MEAS = 32'(32'd0);
  localparam logic [31:0] KG_RING_PROMPT = 32'(32'd1);
  function automatic logic [31:0] KG_RING_BASE_OF(input logic [63:0] arg_r);
    return 32'((32'h0400 + 32'h40 * (arg_r)));
  endfunction
  function automatic logic [31:0] KG_RING_CTRL(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h00));
  endfunction
  function automatic logic [31:0] KG_RING_BASE(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h04));
  endfunction
  function automatic logic [31:0] KG_RING_SIZE(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h08));
  endfunction
  function automatic logic [31:0] KG_RING_HEAD_ADDR(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h0C));
  endfunction
  function automatic logic [31:0] KG_RING_TAIL(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h10));
  endfunction
  function automatic logic [31:0] KG_RING_HEAD(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h14));
  endfunction
  function automatic logic [31:0] KG_RING_STATUS(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h18));
  endfunction
  function automatic logic [31:0] KG_RING_SEQ(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h1C));
  endfunction
  function automatic logic [31:0] KG_RING_DROP_FULL(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h20));
  endfunction
  function automatic logic [31:0] KG_RING_DROP_FIFO(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h24));
  endfunction
  function automatic logic [31:0] KG_RING_COAL_COUNT(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h28));
  endfunction
  function automatic logic [31:0] KG_RING_COAL_TIME(input logic [63:0] arg_r);
    return 32'((KG_RING_BASE_OF(arg_r) + 32'h2C));
  endfunction
  localparam logic [31:0] KG_RING_CTRL_ENABLE = 32'((32'd1 << 0));
  localparam logic [31:0] KG_RING_STATUS_HALTED = 32'((32'd1 << 0));
  localparam logic [31:0] KG_RING_STATUS_RUNNING = 32'((32'd1 << 1));
  function automatic logic [31:0] KG_RING_STATUS_RESP(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 2) & 32'h3));
  endfunction
  localparam logic [31:0] KG_RING_STATUS_BUSY = 32'((32'd1 << 4));
  function automatic logic [31:0] KG_CHAN_SHADOW(input logic [63:0] arg_c, input logic [63:0] arg_w);
    return 32'((32'h1000 + 32'h40 * (arg_c) + 32'd4 * (arg_w)));
  endfunction
  function automatic logic [31:0] KG_CHAN_COMMIT(input logic [63:0] arg_c);
    return 32'((32'h1000 + 32'h40 * (arg_c) + 32'h3C));
  endfunction
  function automatic logic [31:0] KG_CHAN_ACTIVE(input logic [63:0] arg_c, input logic [63:0] arg_w);
    return 32'((32'h2000 + 32'h40 * (arg_c) + 32'd4 * (arg_w)));
  endfunction
  function automatic logic [31:0] KG_CHAN_STATE(input logic [63:0] arg_c);
    return 32'((32'h2000 + 32'h40 * (arg_c) + 32'h20));
  endfunction
  function automatic logic [31:0] KG_CHAN_CN0_SLIPS(input logic [63:0] arg_c);
    return 32'((32'h2000 + 32'h40 * (arg_c) + 32'h24));
  endfunction
  localparam logic [31:0] KG_CHAN_STATE_MASK = 32'h7;
  localparam logic [31:0] KG_CHAN_STATE_SYNCED = 32'((32'd1 << 3));
  localparam logic [31:0] KG_CHAN_STATE_PHASE_LOCK = 32'((32'd1 << 4));
  localparam logic [31:0] KG_CHAN_STATE_COAST_SEEN = 32'((32'd1 << 5));
  localparam logic [31:0] KG_CHAN_STATE_SAT_SEEN = 32'((32'd1 << 6));
  localparam logic [31:0] KG_CHAN_STATE_TI_MASK = 32'((32'h7 << 8));
  function automatic logic [31:0] KG_CHAN_STATE_TI_STEP(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 8) & 32'h7));
  endfunction
  localparam logic [31:0] KG_CHAN_STATE_ACTIVE = 32'((32'd1 << 15));
  localparam logic [31:0] KG_CHAN_STATE_GEN_MASK = 32'((32'hFF << 16));
  function automatic logic [31:0] KG_CHAN_STATE_GEN(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 16) & 32'hFF));
  endfunction
  function automatic logic [31:0] KG_CHAN_CN0(input logic [63:0] arg_s);
    return 32'(((arg_s) & 32'hFFFF));
  endfunction
  function automatic logic [31:0] KG_CHAN_SLIPS(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 16) & 32'hFFFF));
  endfunction
  localparam logic [31:0] KG_CHAN_IDLE = 32'(32'd0);
  localparam logic [31:0] KG_CHAN_PULL_IN = 32'(32'd1);
  localparam logic [31:0] KG_CHAN_SEC_SYNC = 32'(32'd2);
  localparam logic [31:0] KG_CHAN_TRACK = 32'(32'd3);
  localparam logic [31:0] KG_CHAN_COAST = 32'(32'd4);
  localparam logic [31:0] KG_CHAN_REACQ = 32'(32'd5);
  localparam logic [31:0] KG_CFG0_BAND_E5A = 32'((32'd1 << 0));
  function automatic logic [31:0] KG_CFG0_CODE_SLOT(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'h1F) << 8));
  endfunction
  function automatic logic [31:0] KG_CFG0_LFSR_SET(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'h7) << 16));
  endfunction
  function automatic logic [31:0] KG_CFG0_PARTNER(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'h3F) << 24));
  endfunction
  function automatic logic [31:0] KG_CFG_SEEDS(input logic [63:0] arg_a, input logic [63:0] arg_b);
    return 32'(((32'(arg_a) & 32'h3FFF) | ((32'(arg_b) & 32'h3FFF) << 16)));
  endfunction
  function automatic logic [31:0] KG_CFG3_OFFSETS(input logic [63:0] arg_ve, input logic [63:0] arg_e, input logic [63:0] arg_l, input logic [63:0] arg_vl);
    return 32'(((32'(arg_ve) & 32'hFF) | ((32'(arg_e) & 32'hFF) << 8) | ((32'(arg_l) & 32'hFF) << 16) | ((32'(arg_vl) & 32'hFF) << 24)));
  endfunction
  function automatic logic [31:0] KG_CFG4_SEC_LEN_PILOT(input logic [63:0] arg_x);
    return 32'((32'(arg_x) & 32'h7F));
  endfunction
  function automatic logic [31:0] KG_CFG4_SEC_LEN_DATA(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'h7F) << 8));
  endfunction
  function automatic logic [31:0] KG_CFG4_BAND_OFFSET(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'hFFFF) << 16));
  endfunction
  function automatic logic [31:0] KG_CFG5_TI_TARGET(input logic [63:0] arg_x);
    return 32'((32'(arg_x) & 32'h7));
  endfunction
  function automatic logic [31:0] KG_CFG5_COAST_LIMIT(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'hFF) << 8));
  endfunction
  localparam logic [31:0] KG_CFG5_PLL_THIRD_ORDER = 32'((32'd1 << 16));
  localparam logic [31:0] KG_CFG5_DLL_SECOND_ORDER = 32'((32'd1 << 17));
  function automatic logic [31:0] KG_CFG5_SYNC_MAX_ERRORS(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'h1F) << 24));
  endfunction
  function automatic logic [31:0] KG_CFG6_OFFSETS(input logic [63:0] arg_e, input logic [63:0] arg_ne, input logic [63:0] arg_nl, input logic [63:0] arg_l);
    return 32'(((32'(arg_e) & 32'hFF) | ((32'(arg_ne) & 32'hFF) << 8) | ((32'(arg_nl) & 32'hFF) << 16) | ((32'(arg_l) & 32'hFF) << 24)));
  endfunction
  function automatic logic [31:0] KG_CFG7_DLL_MODE(input logic [63:0] arg_x);
    return 32'((32'(arg_x) & 32'h3));
  endfunction
  function automatic logic [31:0] KG_CFG7_MP_ENTRY_WINDOWS(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'hFF) << 8));
  endfunction
  function automatic logic [31:0] KG_CFG7_DLL_GAIN(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'hFFFF) << 16));
  endfunction
  localparam logic [31:0] KG_DLL_STANDARD = 32'(32'd0);
  localparam logic [31:0] KG_DLL_NARROW = 32'(32'd1);
  localparam logic [31:0] KG_DLL_DOUBLE_DELTA = 32'(32'd2);
  localparam logic [31:0] KG_CMD_CARR_CYCLES = 32'h3000;
  localparam logic [31:0] KG_CMD_CARR_PHASE = 32'h3004;
  localparam logic [31:0] KG_CMD_CARR_RATE = 32'h3008;
  localparam logic [31:0] KG_CMD_CODE_FRAC = 32'h300C;
  localparam logic [31:0] KG_CMD_CODE_RATE = 32'h3010;
  localparam logic [31:0] KG_CMD_CODE_POS = 32'h3014;
  localparam logic [31:0] KG_CMD_CODE_PERIOD = 32'h3018;
  localparam logic [31:0] KG_CMD_APPLY_TICK = 32'h301C;
  localparam logic [31:0] KG_CMD_ISSUE = 32'h3020;
  localparam logic [31:0] KG_CMD_LAST_TICK = 32'h3024;
  function automatic logic [31:0] KG_CMD_WORD(input logic [63:0] arg_k);
    return 32'((32'h3000 + 32'd4 * (arg_k)));
  endfunction
  function automatic logic [31:0] KG_CMD_ISSUE_CHAN(input logic [63:0] arg_c);
    return 32'((32'(arg_c) & 32'h3F));
  endfunction
  localparam logic [31:0] KG_CMD_ISSUE_STOP = 32'((32'd1 << 8));
  localparam logic [31:0] KG_CMD_ISSUE_TIMED = 32'((32'd1 << 9));
  localparam logic [31:0] KG_HO_REQ = 32'h3040;
  localparam logic [31:0] KG_HO_STATUS = 32'h3044;
  function automatic logic [31:0] KG_HO_REQ_VALUE(input logic [63:0] arg_target, input logic [63:0] arg_source);
    return 32'(((32'(arg_target) & 32'h3F) | ((32'(arg_source) & 32'h3F) << 8)));
  endfunction
  localparam logic [31:0] KG_HO_STATUS_DONE = 32'((32'd1 << 31));
  function automatic logic [31:0] KG_HO_STATUS_TARGET(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 8) & 32'h3F));
  endfunction
  function automatic logic [31:0] KG_HO_STATUS_CODE(input logic [63:0] arg_s);
    return 32'(((arg_s) & 32'h3));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB(input logic [63:0] arg_n);
    return 32'((32'h3080 + 32'd4 * (arg_n)));
  endfunction
  localparam logic [31:0] KG_ACQ_SUBMIT = 32'h3090;
  localparam logic [31:0] KG_ACQ_STATUS = 32'h3094;
  function automatic logic [31:0] KG_ACQ_RESULT(input logic [63:0] arg_n);
    return 32'((32'h30A0 + 32'd4 * (arg_n)));
  endfunction
  localparam logic [31:0] KG_ACQ_POP = 32'h30B8;
  localparam logic [31:0] KG_ACQ_STATUS_REFUSED = 32'((32'd1 << 0));
  localparam logic [31:0] KG_ACQ_STATUS_RESULT = 32'((32'd1 << 1));
  function automatic logic [31:0] KG_ACQ_STATUS_COUNT(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 8) & 32'hF));
  endfunction
  function automatic logic [31:0] KG_ACQ_STATUS_DROPS(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 16) & 32'hFFFF));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB0_ID(input logic [63:0] arg_x);
    return 32'((32'(arg_x) & 32'hFF));
  endfunction
  localparam logic [31:0] KG_ACQ_JOB0_AIDED = 32'((32'd1 << 8));
  localparam logic [31:0] KG_ACQ_JOB0_LOAD = 32'((32'd1 << 9));
  function automatic logic [31:0] KG_ACQ_JOB0_CHAN(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'h3F) << 10));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB0_GEN(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'hFF) << 16));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB0_CODE_SLOT(input logic [63:0] arg_x);
    return 32'(((32'(arg_x) & 32'h1F) << 24));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB1_HALF_CHIP(input logic [63:0] arg_x);
    return 32'((32'(arg_x) & 32'h3FFF));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB1_DWELL(input logic [63:0] arg_ms);
    return 32'((((32'(arg_ms) - 32'd1) & 32'h3) << 16));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB1_ROUNDS(input logic [63:0] arg_r);
    return 32'((((32'(arg_r) - 32'd1) & 32'hF) << 20));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB1_M(input logic [63:0] arg_m);
    return 32'(((32'(arg_m) & 32'hF) << 24));
  endfunction
  function automatic logic [31:0] KG_ACQ_JOB1_N(input logic [63:0] arg_n);
    return 32'(((32'(arg_n) & 32'hF) << 28));
  endfunction
  localparam logic [31:0] KG_ACQ_RES_DETECTED = 32'((32'd1 << 0));
  localparam logic [31:0] KG_ACQ_RES_VERIFIED = 32'((32'd1 << 1));
  function automatic logic [31:0] KG_ACQ_RES_CHAN(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 8) & 32'h3F));
  endfunction
  function automatic logic [31:0] KG_ACQ_RES_GEN(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 16) & 32'hFF));
  endfunction
  function automatic logic [31:0] KG_ACQ_RES_ID(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 24) & 32'hFF));
  endfunction
  function automatic logic [31:0] KG_ACQ_RES_HALF_CHIP(input logic [63:0] arg_s);
    return 32'(((arg_s) & 32'h3FFF));
  endfunction
  function automatic logic [31:0] KG_ACQ_RES_PEAK(input logic [63:0] arg_s);
    return 32'(((arg_s) & 32'hFFFFFF));
  endfunction
  localparam logic [31:0] KG_WIN_CODE = 32'h040000;
  localparam logic [31:0] KG_WIN_LOOP_TABLE = 32'h080000;
  localparam logic [31:0] KG_WIN_FE_E1 = 32'h0C0000;
  localparam logic [31:0] KG_WIN_FE_E5A = 32'h100000;
  localparam logic [31:0] KG_WIN_ACQ_MAP = 32'h140000;
  function automatic logic [31:0] KG_WIN_WORD(input logic [63:0] arg_win, input logic [63:0] arg_a);
    return 32'(((arg_win) + 32'd4 * 32'(arg_a)));
  endfunction
  localparam logic [31:0] KG_CODE_WIN_SEC = 32'h2000;
  localparam logic [31:0] KG_CODE_WIN_LFSR = 32'h2100;
  function automatic logic [31:0] KG_LOOP_WORD(input logic [63:0] arg_band, input logic [63:0] arg_ti, input logic [63:0] arg_slot);
    return 32'((((32'(arg_band) & 32'h1) << 7) | ((32'(arg_ti) & 32'h7) << 4) | (32'(arg_slot) & 32'hF)));
  endfunction
  localparam logic [31:0] KG_LOOP_SLOTS_USED = 32'(32'd9);
  localparam logic [31:0] KG_ACQ_WIN_STATUS = 32'h1004;
  localparam logic [31:0] KG_ACQ_WIN_DWELL_START = 32'h1005;
  function automatic logic [31:0] KG_ACQ_WIN_RESULT(input logic [63:0] arg_n);
    return 32'((32'h1008 + 32'(arg_n)));
  endfunction
  function automatic logic [31:0] KG_ACQ_WIN_QUEUE_COUNT(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 24) & 32'hFF));
  endfunction
  function automatic logic [31:0] KG_ACQ_WIN_JOB_ID(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 16) & 32'hFF));
  endfunction
  localparam logic [31:0] KG_ACQ_WIN_JOB_RUNNING = 32'((32'd1 << 8));
  function automatic logic [31:0] KG_ACQ_WIN_RES_ID(input logic [63:0] arg_s);
    return 32'(((arg_s) & 32'hFF));
  endfunction
  localparam logic [31:0] KG_ACQ_WIN_RES_DETECTED = 32'((32'd1 << 8));
  localparam logic [31:0] KG_ACQ_WIN_RES_VERIFIED = 32'((32'd1 << 9));
  function automatic logic [31:0] KG_ACQ_WIN_RES_CHAN(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 16) & 32'h3F));
  endfunction
  function automatic logic [31:0] KG_ACQ_WIN_RES_GEN(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 24) & 32'hFF));
  endfunction
  localparam logic [31:0] KG_FE_WORD_CONTROL = 32'(32'd0);
  localparam logic [31:0] KG_FE_WORD_AGC = 32'(32'd1);
  localparam logic [31:0] KG_FE_WORD_BLANK = 32'(32'd2);
  localparam logic [31:0] KG_FE_WORD_BLANK_HOLD = 32'(32'd3);
  function automatic logic [31:0] KG_FE_AGC_WINDOW(input logic [63:0] arg_w);
    return 32'((32'(arg_w) & 32'h1F));
  endfunction
  function automatic logic [31:0] KG_FE_AGC_BLANK_LIMIT(input logic [63:0] arg_n);
    return 32'(((32'(arg_n) & 32'h7) << 5));
  endfunction
  function automatic logic [31:0] KG_FE_AGC_TARGET(input logic [63:0] arg_t);
    return 32'(((32'(arg_t) & 32'hFFF) << 8));
  endfunction
  function automatic logic [31:0] KG_FE_AGC_TOLERANCE(input logic [63:0] arg_t);
    return 32'(((32'(arg_t) & 32'hFF) << 24));
  endfunction
  localparam logic [31:0] KG_FE_BLANK_SAMPLES = 32'h30;
  localparam logic [31:0] KG_FE_BLANK_PULSES = 32'h31;
  localparam logic [31:0] KG_FE_WIN_GAIN = 32'h20;
  localparam logic [31:0] KG_FE_BLANK_ENABLE = 32'((32'd1 << 0));
  localparam logic [31:0] KG_FE_BLANK_CLEAR = 32'((32'd1 << 1));
  function automatic logic [31:0] KG_FE_BLANK_WINDOW(input logic [63:0] arg_w);
    return 32'((((32'(arg_w) - 32'd1) & 32'hF) << 8));
  endfunction
  function automatic logic [31:0] KG_FE_BLANK_MIN_COUNT(input logic [63:0] arg_k);
    return 32'(((32'(arg_k) & 32'h1F) << 16));
  endfunction
  function automatic logic [31:0] KG_FE_BLANK_PRE(input logic [63:0] arg_p);
    return 32'(((32'(arg_p) & 32'hF) << 24));
  endfunction
  function automatic logic [31:0] KG_FE_BLANK_HOLD(input logic [63:0] arg_h);
    return 32'((32'(arg_h) & 32'hFFFF));
  endfunction
  function automatic logic [31:0] KG_FE_NOTCH_CTRL(input logic [63:0] arg_k);
    return 32'((32'd4 + 32'd2 * (arg_k)));
  endfunction
  function automatic logic [31:0] KG_FE_NOTCH_START(input logic [63:0] arg_k);
    return 32'((32'd5 + 32'd2 * (arg_k)));
  endfunction
  localparam logic [31:0] KG_FE_NOTCH_ENABLE = 32'((32'd1 << 0));
  localparam logic [31:0] KG_FE_NOTCH_FREEZE = 32'((32'd1 << 1));
  function automatic logic [31:0] KG_FE_NOTCH_RADIUS(input logic [63:0] arg_k);
    return 32'(((32'(arg_k) & 32'hF) << 4));
  endfunction
  function automatic logic [31:0] KG_FE_NOTCH_STEP(input logic [63:0] arg_s);
    return 32'(((32'(arg_s) & 32'h1F) << 8));
  endfunction
  function automatic logic [31:0] KG_FE_NOTCH_WINDOW(input logic [63:0] arg_w);
    return 32'(((32'(arg_w) & 32'h1F) << 16));
  endfunction
  function automatic logic [31:0] KG_FE_NOTCH_DEPTH(input logic [63:0] arg_d);
    return 32'(((32'(arg_d) & 32'hF) << 24));
  endfunction
  function automatic logic [31:0] KG_FE_NOTCH_GAIN(input logic [63:0] arg_g);
    return 32'(((32'(arg_g) & 32'h7) << 29));
  endfunction
  function automatic logic [31:0] KG_FE_WIN_NOTCH_FREQ(input logic [63:0] arg_k);
    return 32'((32'h40 + 32'h10 * (arg_k)));
  endfunction
  function automatic logic [31:0] KG_FE_WIN_NOTCH_STATUS(input logic [63:0] arg_k);
    return 32'((32'h41 + 32'h10 * (arg_k)));
  endfunction
  function automatic logic [31:0] KG_FE_WIN_NOTCH_PIN(input logic [63:0] arg_k);
    return 32'((32'h42 + 32'h10 * (arg_k)));
  endfunction
  function automatic logic [31:0] KG_FE_WIN_NOTCH_POUT(input logic [63:0] arg_k);
    return 32'((32'h43 + 32'h10 * (arg_k)));
  endfunction
  localparam logic [31:0] KG_FE_NOTCH_CONVERGED = 32'((32'd1 << 0));
  function automatic logic [31:0] KG_FE_NOTCH_CONVERGE_COUNT(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 8) & 32'hFF));
  endfunction
  function automatic logic [31:0] KG_FE_NOTCH_LOSS_COUNT(input logic [63:0] arg_s);
    return 32'((((arg_s) >> 16) & 32'hFF));
  endfunction

  typedef struct packed {
    logic [7:0] tap_set;
    logic [7:0] reserved2;
    logic [15:0] reserved1;
    logic [31:0] reserved0;
    logic [63:0] pps_stamp;
    logic [15:0] cn0;
    logic [15:0] slip_count;
    logic [7:0] state;
    logic [7:0] ti_step;
    logic [15:0] epoch;
    logic [31:0] carr_rate;
    logic [31:0] code_rate;
    logic [63:0] carr_phase;
    logic [63:0] code_phase;
    logic [63:0] time_tick;
    logic [31:0] seq;
    logic [7:0] kind;
    logic [7:0] chan;
    logic [7:0] gen;
    logic [7:0] flags;
  } kg_meas_rec_t;

  localparam logic [31:0] KG_REC_KIND_HEADER = 32'(32'd0);
  localparam logic [31:0] KG_REC_KIND_CHANNEL = 32'(32'd1);
  localparam logic [31:0] KG_REC_KIND_PROMPT = 32'(32'd2);
  localparam logic [31:0] KG_MEAS_FLAG_VALID = 32'((32'd1 << 0));
  localparam logic [31:0] KG_MEAS_FLAG_PHASE_LOCK = 32'((32'd1 << 1));
  localparam logic [31:0] KG_MEAS_FLAG_SYNCED = 32'((32'd1 << 2));
  localparam logic [31:0] KG_MEAS_FLAG_COAST = 32'((32'd1 << 3));
  localparam logic [31:0] KG_MEAS_FLAG_SAT = 32'((32'd1 << 4));
  localparam logic [31:0] KG_MEAS_FLAG_E5A = 32'((32'd1 << 5));
  localparam logic [31:0] KG_MEAS_FLAG_SLIP_SUSPECT = 32'((32'd1 << 6));
  localparam logic [31:0] KG_MEAS_FLAG_UNRESOLVED = 32'((32'd1 << 7));
  localparam logic [31:0] KG_MEAS_TAP_SET_MULTIPATH = 32'((32'd1 << 0));
  function automatic logic [31:0] KG_HDR_FLAG_PPS_PHASE(input logic [63:0] arg_f);
    return 32'(((arg_f) & 32'h3));
  endfunction
  localparam logic [31:0] KG_HDR_FLAG_PPS_SEEN = 32'((32'd1 << 2));
  function automatic logic [31:0] KG_CODE_PHASE_PERIOD(input logic [63:0] arg_p);
    return 32'((16'((arg_p) >> 48)));
  endfunction
  function automatic logic [31:0] KG_CODE_PHASE_SEC(input logic [63:0] arg_p);
    return 32'((8'(((arg_p) >> 40) & 32'h7F)));
  endfunction
  function automatic logic [31:0] KG_CODE_PHASE_CHIP(input logic [63:0] arg_p);
    return 32'((16'(((arg_p) >> 24) & 32'h3FFF)));
  endfunction
  function automatic logic [31:0] KG_CODE_PHASE_FRAC(input logic [63:0] arg_p);
    return 32'((32'((arg_p) & 32'hFFFFFF)));
  endfunction

  typedef struct packed {
    logic [31:0] data_q;
    logic [31:0] reserved;
    logic [31:0] pilot_q;
    logic [31:0] data_i;
    logic [31:0] tick;
    logic [31:0] pilot_i;
    logic [31:0] seq;
    logic [7:0] kind;
    logic [7:0] chan;
    logic [7:0] gen;
    logic [7:0] sec_chip;
  } kg_prompt_rec_t;

  localparam int unsigned KG_MEAS_REC_T_BYTES = 64;
  localparam int unsigned KG_PROMPT_REC_T_BYTES = 32;

endpackage
