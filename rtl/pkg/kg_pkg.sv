// Shared configuration, widths and transaction types of the baseband
package kg_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_engines;      // correlator engines of four slots
    int unsigned num_lanes;        // acquisition code lanes
    int unsigned num_dopp_slots;   // acquisition Doppler slots
    int unsigned code_ram_words;   // 32-bit words of code RAM
    int unsigned sec_ram_words;    // 32-bit words of secondary-code RAM
    int unsigned trk_ram_depth;    // per-channel state RAM depth of each tracking unit
    int unsigned snap_epochs;      // snapshot epochs held per channel
    int unsigned ring_fifo_depth;  // 64-bit beats in each record FIFO
    int unsigned acq_queue_depth;  // acquisition job queue entries
  } kg_cfg_t;

  localparam kg_cfg_t KgCfgShipped = '{
      num_engines: 16,
      num_lanes: 256,
      num_dopp_slots: 16,
      code_ram_words: 8192,
      sec_ram_words: 256,
      trk_ram_depth: 512,
      snap_epochs: 24,
      ring_fifo_depth: 512,
      acq_queue_depth: 8
  };

  // Two engines and 32 lanes: fast tests and layout trials
  localparam kg_cfg_t KgCfgSmall = '{
      num_engines: 2,
      num_lanes: 32,
      num_dopp_slots: 16,
      code_ram_words: 8192,
      sec_ram_words: 256,
      trk_ram_depth: 512,
      snap_epochs: 24,
      ring_fifo_depth: 512,
      acq_queue_depth: 8
  };

  // ---------------------------------------------------------------------------
  // Fixed widths (the register map never changes with the configuration)
  // ---------------------------------------------------------------------------

  localparam int unsigned SlotsPerEngine = 4;
  localparam int unsigned MaxChannels = 64;
  localparam int unsigned ChanW = 6;
  localparam int unsigned GenW = 8;
  localparam int unsigned TickW = 32;
  localparam int unsigned TimeW = 64;
  localparam int unsigned AdcW = 4;
  localparam int unsigned SampleW = 4;
  localparam int unsigned GainW = 6;
  localparam int unsigned CarrTableW = 4;
  localparam int unsigned CarrIndexW = 5;
  localparam int unsigned DumpW = 24;
  localparam int unsigned CohW = 32;
  localparam int unsigned PhaseW = 32;
  localparam int unsigned RateW = 32;
  localparam int unsigned ChipW = 14;
  localparam int unsigned SecW = 7;
  localparam int unsigned PeriodW = 16;
  localparam int unsigned BlankW = 17;
  localparam int unsigned TapOffsetW = 8;  // sixty-fourths of a chip, -64 to +64
  localparam int unsigned CodeSlotW = 5;
  localparam int unsigned LfsrW = 14;
  localparam int unsigned LfsrSetW = 3;
  localparam int unsigned TiStepW = 3;
  localparam int unsigned TiEpochW = 7;
  localparam int unsigned NoiseLfsrW = 15;

  // Command and load delay from the request tick, in ticks
  localparam int unsigned ApplyDelay = 2048;

  // Code lengths in chips
  localparam int unsigned E1CodeLen = 4092;
  localparam int unsigned E5CodeLen = 10230;
  localparam int unsigned E1SecLen = 25;
  localparam int unsigned E5SecLen = 100;

  // Whole code lengths that a 14-bit chip index can lie above the code (E1)
  localparam int unsigned CodeOverW = 3;

  // Requantized sample range is symmetric
  localparam int signed SampleMax = 7;

  // ---------------------------------------------------------------------------
  // Carrier table: round(6 cos(2 pi (k + 0.5) / 32)) and the matching sine.
  // The half-step offset keeps the table free of a DC term. With |I|,|Q| <= 7
  // the largest mixed component is 7 * 9 = 63 per tick, so a 96,000-tick E1
  // epoch stays below 6.05e6, inside the 24-bit dump range.
  // ---------------------------------------------------------------------------

  typedef logic signed [CarrTableW-1:0] carr_val_t;

  function automatic carr_val_t kg_carr_cos(input logic [CarrIndexW-1:0] index);
    unique case (index)
      5'd0: kg_carr_cos = carr_val_t'(6);
      5'd1: kg_carr_cos = carr_val_t'(6);
      5'd2: kg_carr_cos = carr_val_t'(5);
      5'd3: kg_carr_cos = carr_val_t'(5);
      5'd4: kg_carr_cos = carr_val_t'(4);
      5'd5: kg_carr_cos = carr_val_t'(3);
      5'd6: kg_carr_cos = carr_val_t'(2);
      5'd7: kg_carr_cos = carr_val_t'(1);
      5'd8: kg_carr_cos = carr_val_t'(-1);
      5'd9: kg_carr_cos = carr_val_t'(-2);
      5'd10: kg_carr_cos = carr_val_t'(-3);
      5'd11: kg_carr_cos = carr_val_t'(-4);
      5'd12: kg_carr_cos = carr_val_t'(-5);
      5'd13: kg_carr_cos = carr_val_t'(-5);
      5'd14: kg_carr_cos = carr_val_t'(-6);
      5'd15: kg_carr_cos = carr_val_t'(-6);
      5'd16: kg_carr_cos = carr_val_t'(-6);
      5'd17: kg_carr_cos = carr_val_t'(-6);
      5'd18: kg_carr_cos = carr_val_t'(-5);
      5'd19: kg_carr_cos = carr_val_t'(-5);
      5'd20: kg_carr_cos = carr_val_t'(-4);
      5'd21: kg_carr_cos = carr_val_t'(-3);
      5'd22: kg_carr_cos = carr_val_t'(-2);
      5'd23: kg_carr_cos = carr_val_t'(-1);
      5'd24: kg_carr_cos = carr_val_t'(1);
      5'd25: kg_carr_cos = carr_val_t'(2);
      5'd26: kg_carr_cos = carr_val_t'(3);
      5'd27: kg_carr_cos = carr_val_t'(4);
      5'd28: kg_carr_cos = carr_val_t'(5);
      5'd29: kg_carr_cos = carr_val_t'(5);
      5'd30: kg_carr_cos = carr_val_t'(6);
      default: kg_carr_cos = carr_val_t'(6);
    endcase
  endfunction

  function automatic carr_val_t kg_carr_sin(input logic [CarrIndexW-1:0] index);
    kg_carr_sin = kg_carr_cos(index - 5'd8);
  endfunction

  // ---------------------------------------------------------------------------
  // Bands and samples
  // ---------------------------------------------------------------------------

  typedef enum logic {
    BandE1  = 1'b0,
    BandE5a = 1'b1
  } kg_band_e;

  // Requantized sample released to the engines once per tick
  typedef struct packed {
    logic signed [SampleW-1:0] i;
    logic signed [SampleW-1:0] q;
    logic blank;
  } kg_sample_t;

  // Both bands' samples of one tick, stamped with the tick they were captured in
  typedef struct packed {
    logic [TickW-1:0] tick;
    kg_sample_t e1;
    kg_sample_t e5a;
  } kg_tick_sample_t;

  // Decimated E1 stream for acquisition (4.092 MSPS, 8-bit signed sums)
  localparam int unsigned AcqSampleW = 8;
  typedef struct packed {
    logic signed [AcqSampleW-1:0] i;
    logic signed [AcqSampleW-1:0] q;
  } kg_acq_sample_t;

  // ---------------------------------------------------------------------------
  // Channel configuration (active copy, after the host's shadow)
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    DllStandard    = 2'd0,  // VEMLE on E1, EMLE on E5a
    DllNarrow      = 2'd1,  // normalized early-minus-late on NE and NL
    DllDoubleDelta = 2'd2   // (NE - NL) - (E - L) / 2 over the prompt
  } kg_dll_mode_e;

  typedef enum logic {
    TapSetStandard  = 1'b0,
    TapSetMultipath = 1'b1
  } kg_tap_set_e;

  // Code tap offsets of one tap set, in sixty-fourths of a chip from the prompt
  typedef struct packed {
    logic signed [TapOffsetW-1:0] ve;
    logic signed [TapOffsetW-1:0] e;
    logic signed [TapOffsetW-1:0] ne;
    logic signed [TapOffsetW-1:0] nl;
    logic signed [TapOffsetW-1:0] l;
    logic signed [TapOffsetW-1:0] vl;
  } kg_tap_offsets_t;

  // Fields that choose a channel's code. They reach a slot only with a start
  // or a load, never while it runs.
  typedef struct packed {
    kg_band_e band;
    logic [CodeSlotW-1:0] code_slot;
    logic [LfsrSetW-1:0] lfsr_set;
    logic [LfsrW-1:0] seed_pilot_a;
    logic [LfsrW-1:0] seed_pilot_b;
    logic [LfsrW-1:0] seed_data_a;
    logic [LfsrW-1:0] seed_data_b;
    logic [SecW-1:0] sec_len_pilot;
    logic [SecW-1:0] sec_len_data;
  } kg_code_cfg_t;

  typedef struct packed {
    kg_band_e band;
    logic [CodeSlotW-1:0] code_slot;
    logic [LfsrSetW-1:0] lfsr_set;
    logic [LfsrW-1:0] seed_pilot_a;
    logic [LfsrW-1:0] seed_pilot_b;
    logic [LfsrW-1:0] seed_data_a;
    logic [LfsrW-1:0] seed_data_b;
    logic signed [TapOffsetW-1:0] off_ve;
    logic signed [TapOffsetW-1:0] off_e;
    logic signed [TapOffsetW-1:0] off_l;
    logic signed [TapOffsetW-1:0] off_vl;
    logic [SecW-1:0] sec_len_pilot;
    logic [SecW-1:0] sec_len_data;
    logic [ChanW-1:0] partner;
    logic signed [15:0] band_offset;  // E5a chips, bounded to +/-10,230
    logic [TiStepW-1:0] ti_target;
    logic [7:0] coast_limit;  // in 10 ms units
    logic pll_third_order;
    logic dll_second_order;
    logic [4:0] sync_max_errors;
    // Multipath set: E, NE, NL and L. VE and VL stay at the standard set's
    // offsets, and NE and NL sit at these offsets in the standard set too.
    logic signed [TapOffsetW-1:0] mp_off_e;
    logic signed [TapOffsetW-1:0] mp_off_ne;
    logic signed [TapOffsetW-1:0] mp_off_nl;
    logic signed [TapOffsetW-1:0] mp_off_l;
    kg_dll_mode_e dll_mode;
    logic [15:0] dll_gain;  // chips per unit of the multipath discriminators, 4.12
    logic [7:0] mp_entry_windows;  // windows in track with phase lock before the multipath set
  } kg_chan_cfg_t;

  // Per-unit views of the active channel configuration
  typedef struct packed {
    kg_tap_offsets_t taps_std;
    kg_tap_offsets_t taps_mp;
  } kg_corr_cfg_t;

  typedef struct packed {logic [4:0] sync_max_errors;} kg_coh_cfg_t;

  typedef struct packed {
    kg_dll_mode_e dll_mode;
    logic [15:0]  dll_gain;
  } kg_disc_cfg_t;

  typedef struct packed {
    logic pll_third_order;
    logic dll_second_order;
  } kg_loop_cfg_t;

  typedef struct packed {
    kg_code_cfg_t code;
    logic [ChanW-1:0] partner;
    logic [TiStepW-1:0] ti_target;
    logic [7:0] coast_limit;
    kg_dll_mode_e dll_mode;
    logic [7:0] mp_entry_windows;
  } kg_lock_cfg_t;

  typedef struct packed {
    kg_code_cfg_t code;
    logic signed [15:0] band_offset;
  } kg_handover_cfg_t;

  function automatic kg_code_cfg_t kg_code_of(input kg_chan_cfg_t cfg);
    kg_code_of.band = cfg.band;
    kg_code_of.code_slot = cfg.code_slot;
    kg_code_of.lfsr_set = cfg.lfsr_set;
    kg_code_of.seed_pilot_a = cfg.seed_pilot_a;
    kg_code_of.seed_pilot_b = cfg.seed_pilot_b;
    kg_code_of.seed_data_a = cfg.seed_data_a;
    kg_code_of.seed_data_b = cfg.seed_data_b;
    kg_code_of.sec_len_pilot = cfg.sec_len_pilot;
    kg_code_of.sec_len_data = cfg.sec_len_data;
  endfunction

  function automatic kg_coh_cfg_t kg_coh_cfg_of(input kg_chan_cfg_t cfg);
    kg_coh_cfg_of.sync_max_errors = cfg.sync_max_errors;
  endfunction

  function automatic kg_disc_cfg_t kg_disc_cfg_of(input kg_chan_cfg_t cfg);
    kg_disc_cfg_of.dll_mode = cfg.dll_mode;
    kg_disc_cfg_of.dll_gain = cfg.dll_gain;
  endfunction

  function automatic kg_loop_cfg_t kg_loop_cfg_of(input kg_chan_cfg_t cfg);
    kg_loop_cfg_of.pll_third_order  = cfg.pll_third_order;
    kg_loop_cfg_of.dll_second_order = cfg.dll_second_order;
  endfunction

  function automatic kg_lock_cfg_t kg_lock_cfg_of(input kg_chan_cfg_t cfg);
    kg_lock_cfg_of.code = kg_code_of(cfg);
    kg_lock_cfg_of.partner = cfg.partner;
    kg_lock_cfg_of.ti_target = cfg.ti_target;
    kg_lock_cfg_of.coast_limit = cfg.coast_limit;
    kg_lock_cfg_of.dll_mode = cfg.dll_mode;
    kg_lock_cfg_of.mp_entry_windows = cfg.mp_entry_windows;
  endfunction

  function automatic kg_handover_cfg_t kg_handover_cfg_of(input kg_chan_cfg_t cfg);
    kg_handover_cfg_of.code = kg_code_of(cfg);
    kg_handover_cfg_of.band_offset = cfg.band_offset;
  endfunction

  function automatic kg_corr_cfg_t kg_corr_cfg_of(input kg_chan_cfg_t cfg);
    kg_corr_cfg_of.taps_std = '{
        ve: cfg.off_ve,
        e: cfg.off_e,
        ne: cfg.mp_off_ne,
        nl: cfg.mp_off_nl,
        l: cfg.off_l,
        vl: cfg.off_vl
    };
    kg_corr_cfg_of.taps_mp = '{
        ve: cfg.off_ve,
        e: cfg.mp_off_e,
        ne: cfg.mp_off_ne,
        nl: cfg.mp_off_nl,
        l: cfg.mp_off_l,
        vl: cfg.off_vl
    };
  endfunction

  // Last finished LFSR seek of a slot: the registers at the prepared chip and
  // at the last chip, in the order pilot A, pilot B, data A, data B
  typedef struct packed {
    logic done;
    logic [3:0][LfsrW-1:0] target;
    logic [3:0][LfsrW-1:0] wrap;
  } kg_seek_rsp_t;

  // ---------------------------------------------------------------------------
  // NCO state and commands
  // ---------------------------------------------------------------------------

  // Full NCO state of one slot, as loaded, snapshotted and probed
  typedef struct packed {
    logic signed [31:0] carr_cycles;
    logic [PhaseW-1:0] carr_phase;
    logic signed [RateW-1:0] carr_rate;
    logic [PeriodW-1:0] code_period;
    logic [SecW-1:0] code_sec;
    logic [ChipW-1:0] code_chip;
    logic [PhaseW-1:0] code_frac;
    logic [RateW-1:0] code_rate;
  } kg_nco_state_t;

  typedef enum logic [2:0] {
    CmdRate   = 3'd0,
    CmdSlew   = 3'd1,
    CmdLoad   = 3'd2,
    CmdStart  = 3'd3,
    CmdStop   = 3'd4,
    CmdTapSet = 3'd5
  } kg_cmd_op_e;

  typedef enum logic [1:0] {
    SrcLoop = 2'd0,
    SrcLock = 2'd1,
    SrcLoad = 2'd2,
    SrcHost = 2'd3
  } kg_cmd_src_e;

  // One command on the engine command bus. Fields unused by an operation are
  // don't-care. A load carries its full state in nco, a start takes its state
  // the same way from the host's registers. Slews add carr_slew (2^-32 cycle)
  // to the carrier, code_slew (2^-32 chip, signed) to the code phase and
  // sec_slew to the secondary index. Loads and starts install code, and a tap
  // set command switches the slot to tap_set at an epoch boundary.
  typedef struct packed {
    kg_cmd_op_e op;
    kg_cmd_src_e src;
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic [TickW-1:0] apply_tick;
    logic signed [RateW-1:0] carr_rate;
    logic [RateW-1:0] code_rate;
    logic signed [PhaseW-1:0] carr_slew;
    logic signed [PhaseW-1:0] code_slew;
    logic signed [SecW-1:0] sec_slew;
    kg_tap_set_e tap_set;
    kg_code_cfg_t code;
    kg_nco_state_t nco;
  } kg_nco_cmd_t;

  // ---------------------------------------------------------------------------
  // Dumps
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic signed [DumpW-1:0] i;
    logic signed [DumpW-1:0] q;
  } kg_cplx24_t;

  typedef struct packed {
    logic signed [CohW-1:0] i;
    logic signed [CohW-1:0] q;
  } kg_cplx32_t;

  typedef enum logic [3:0] {
    TapVe = 4'd0,
    TapE  = 4'd1,
    TapP  = 4'd2,
    TapL  = 4'd3,
    TapVl = 4'd4,
    TapDp = 4'd5,
    TapN  = 4'd6,
    TapNe = 4'd7,
    TapNl = 4'd8
  } kg_tap_e;

  localparam int unsigned NumTaps = 9;

  // One epoch of one channel, as drained by the dump collector. tick is the
  // tick of the first sample of the following epoch.
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic first;
    kg_band_e band;
    logic [TickW-1:0] tick;
    logic sec_chip;
    logic [SecW-1:0] sec_index;
    logic [BlankW-1:0] blank_count;
    logic sat;
    kg_tap_set_e tap_set;
    logic signed [RateW-1:0] carr_rate;
    logic [RateW-1:0] code_rate;
    kg_cplx24_t [NumTaps-1:0] taps;
    kg_cplx24_t half_prompt;
  } kg_dump_t;

  // Prompt ring payload forwarded by the collector
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic [TickW-1:0] tick;
    logic sec_chip;
    kg_cplx24_t pilot;
    kg_cplx24_t data;
  } kg_prompt_t;

  // ---------------------------------------------------------------------------
  // Tracking pipeline
  // ---------------------------------------------------------------------------

  localparam int unsigned NumCohTaps = 8;  // VE, E, P, L, VL, N, NE, NL

  typedef enum logic [2:0] {
    CohVe = 3'd0,
    CohE  = 3'd1,
    CohP  = 3'd2,
    CohL  = 3'd3,
    CohVl = 3'd4,
    CohN  = 3'd5,
    CohNe = 3'd6,
    CohNl = 3'd7
  } kg_coh_tap_e;

  // Result of secondary-code matching, reported with the window it closed
  typedef struct packed {
    logic found;
    logic complement;
    logic [SecW-1:0] rotation;
  } kg_sync_t;

  // Completed coherent window, kg_coh to kg_disc
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic first;
    kg_band_e band;
    logic [TickW-1:0] tick;
    logic [TiEpochW-1:0] epochs;
    logic [TiStepW-1:0] ti_step;
    logic sat;
    logic [BlankW-1:0] blank_count;
    kg_sync_t sync;
    kg_tap_set_e tap_set;
    logic signed [RateW-1:0] carr_rate;
    logic [RateW-1:0] code_rate;
    kg_cplx32_t [NumCohTaps-1:0] taps;
    kg_cplx24_t half_first;
    kg_cplx24_t half_second;
  } kg_coh_txn_t;

  // Discriminator outputs, kg_disc to kg_lock. Angles are in 2^-16 cycle,
  // code_err in 2^-14 chip, magnitudes in the coherent-sum scale.
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic first;
    kg_band_e band;
    logic [TickW-1:0] tick;
    logic [TiEpochW-1:0] epochs;
    logic [TiStepW-1:0] ti_step;
    logic sat;
    logic [BlankW-1:0] blank_count;
    kg_sync_t sync;
    logic signed [RateW-1:0] carr_rate;
    logic [RateW-1:0] code_rate;
    logic signed [15:0] phase_err;
    logic signed [15:0] freq_err;
    logic signed [15:0] code_err;
    kg_tap_set_e tap_set;
    logic [CohW-1:0] mag_ve;
    logic [CohW-1:0] mag_e;
    logic [CohW-1:0] mag_ne;
    logic [CohW-1:0] mag_p;
    logic [CohW-1:0] mag_nl;
    logic [CohW-1:0] mag_l;
    logic [CohW-1:0] mag_vl;
    logic [63:0] power_p;
    logic [63:0] power_n;
  } kg_disc_txn_t;

  typedef enum logic [2:0] {
    ChIdle    = 3'd0,
    ChPullIn  = 3'd1,
    ChSecSync = 3'd2,
    ChTrack   = 3'd3,
    ChCoast   = 3'd4,
    ChReacq   = 3'd5
  } kg_chan_state_e;

  // Loop instructions, kg_lock to kg_loop, sent only after the window's verdict
  typedef enum logic [1:0] {
    LoopPullIn = 2'd0,  // FLL assisted PLL, DLL
    LoopTrack  = 2'd1,  // PLL and DLL
    LoopCoast  = 2'd2,  // integrators frozen, rates from the integrators alone
    LoopHold   = 2'd3   // no command
  } kg_loop_mode_e;

  typedef struct packed {
    kg_disc_txn_t  disc;
    kg_loop_mode_e mode;
  } kg_lock_txn_t;

  // Per-window verdict for measurement validity, kg_lock to kg_meas
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic [TickW-1:0] tick;  // window end
    logic good;
    logic slip;
    logic slew;  // the window orders a slew, applied at tick + 2,048
  } kg_verdict_t;

  // Live per-channel flags, copied by kg_meas at every snapshot
  typedef struct packed {
    kg_chan_state_e state;
    logic synced;
    logic phase_lock;
    logic coast_seen;
    logic sat_seen;
    logic [15:0] slip_count;
    logic [15:0] cn0;  // dB-Hz in 2^-8
    logic [TiStepW-1:0] ti_step;
  } kg_lock_flags_t;

  // Per-channel control from kg_lock to kg_coh
  typedef struct packed {
    logic [TiStepW-1:0] ti_step;
    logic synced;
    logic restart;  // restart the window at the next dump
  } kg_coh_ctrl_t;

  // ---------------------------------------------------------------------------
  // Handover
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [ChanW-1:0] target;
    logic [ChanW-1:0] source;
    logic from_host;
    kg_code_cfg_t code;  // the target's code fields when the request was queued
  } kg_handover_req_t;

  typedef enum logic [1:0] {
    HoDone      = 2'd0,
    HoNotSynced = 2'd1,
    HoBadBand   = 2'd2,
    HoBadOffset = 2'd3
  } kg_handover_status_e;

  typedef struct packed {
    logic [ChanW-1:0] target;
    kg_handover_status_e status;
  } kg_handover_rsp_t;

  // Probe of one slot's NCO state at a given tick
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [TickW-1:0] tick;
  } kg_probe_req_t;

  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic active;
    kg_band_e band;
    kg_tap_set_e tap_set;
    logic [TickW-1:0] tick;
    kg_nco_state_t nco;
  } kg_probe_rsp_t;

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------

  typedef enum logic {
    AcqCold  = 1'b0,
    AcqAided = 1'b1
  } kg_acq_mode_e;

  typedef struct packed {
    logic [7:0] id;
    kg_acq_mode_e mode;
    logic from_channel;
    logic load;  // load the named channel once verified
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    kg_code_cfg_t code;  // code fields in force when the job was queued
    logic [13:0] code_half_chip;  // aided centre or cold start, half chips
    logic signed [RateW-1:0] carr_rate;  // aided centre Doppler in NCO units
    logic [1:0] dwell_ms_m1;  // 1 to 4 ms
    logic [3:0] rounds_m1;  // noncoherent rounds
    logic [3:0] verify_m;
    logic [3:0] verify_n;
    logic [15:0] threshold_mult;  // 8.8 multiple of the cell mean
  } kg_acq_job_t;

  typedef struct packed {
    logic [7:0] id;
    logic detected;
    logic verified;
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic [13:0] code_half_chip;
    logic signed [RateW-1:0] carr_rate;
    logic [23:0] peak;
    logic [31:0] threshold;
    logic [TickW-1:0] tick;
  } kg_acq_result_t;

  // ---------------------------------------------------------------------------
  // Measurements and rings
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [GenW-1:0] gen;
    logic active;
    kg_band_e band;
    kg_nco_state_t nco;
    kg_lock_flags_t flags;
  } kg_snap_t;

  // 64-byte measurement record, eight 64-bit beats. The sequence number is
  // written by the ring writer.
  typedef struct packed {
    logic [31:0] seq;
    logic [7:0] kind;  // 0 epoch header, 1 channel
    logic [7:0] chan;
    logic [7:0] gen;
    logic [7:0] flags;  // valid, lock, synced, coast, sat, band, possible slip, unresolved
    logic [63:0] time_tick;
    logic [63:0] code_phase;  // period 63:48, secondary 46:40, chip 37:24, 2^-24 chip
    logic [63:0] carr_phase;  // cycles and 2^-32 cycle fraction
    logic [31:0] carr_rate;
    logic [31:0] code_rate;
    logic [15:0] cn0;
    logic [15:0] slip_count;
    logic [7:0] state;
    logic [7:0] ti_step;
    logic [15:0] epoch;
    logic [63:0] pps_stamp;
    logic [7:0] tap_set;  // bit 0: taken with the multipath tap set
    logic [55:0] reserved;
  } kg_meas_rec_t;

  // 32-byte prompt record, four beats
  typedef struct packed {
    logic [31:0] seq;
    logic [7:0]  kind;
    logic [7:0]  chan;
    logic [7:0]  gen;
    logic [7:0]  sec_chip;
    logic [31:0] tick;
    logic [31:0] pilot_i;
    logic [31:0] pilot_q;
    logic [31:0] data_i;
    logic [31:0] data_q;
    logic [31:0] reserved;
  } kg_prompt_rec_t;

  // ---------------------------------------------------------------------------
  // Host table and RAM ports
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic write;
    logic [15:0] addr;
    logic [31:0] data;
  } kg_mem_req_t;

  typedef struct packed {logic [31:0] data;} kg_mem_rsp_t;

  // ---------------------------------------------------------------------------
  // AXI4-Lite (32-bit) and AXI4 (64-bit) structs
  // ---------------------------------------------------------------------------

  localparam int unsigned AxilAddrW = 32;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 4;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } kg_axi_resp_e;

  typedef struct packed {
    logic aw_valid;
    logic [AxilAddrW-1:0] aw_addr;
    logic [2:0] aw_prot;
    logic w_valid;
    logic [AxilDataW-1:0] w_data;
    logic [AxilDataW/8-1:0] w_strb;
    logic b_ready;
    logic ar_valid;
    logic [AxilAddrW-1:0] ar_addr;
    logic [2:0] ar_prot;
    logic r_ready;
  } kg_axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [1:0] b_resp;
    logic ar_ready;
    logic r_valid;
    logic [AxilDataW-1:0] r_data;
    logic [1:0] r_resp;
  } kg_axil_rsp_t;

  typedef struct packed {
    logic aw_valid;
    logic [AxiIdW-1:0] aw_id;
    logic [AxiAddrW-1:0] aw_addr;
    logic [7:0] aw_len;
    logic [2:0] aw_size;
    logic [1:0] aw_burst;
    logic [3:0] aw_cache;
    logic [2:0] aw_prot;
    logic w_valid;
    logic [AxiDataW-1:0] w_data;
    logic [AxiDataW/8-1:0] w_strb;
    logic w_last;
    logic b_ready;
    logic ar_valid;
    logic [AxiIdW-1:0] ar_id;
    logic [AxiAddrW-1:0] ar_addr;
    logic [7:0] ar_len;
    logic [2:0] ar_size;
    logic [1:0] ar_burst;
    logic [3:0] ar_cache;
    logic [2:0] ar_prot;
    logic r_ready;
  } kg_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [AxiIdW-1:0] b_id;
    logic [1:0] b_resp;
    logic ar_ready;
    logic r_valid;
    logic [AxiIdW-1:0] r_id;
    logic [AxiDataW-1:0] r_data;
    logic [1:0] r_resp;
    logic r_last;
  } kg_axi_rsp_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Tick order modulo 2^32: true when tick a is at or after tick b
  function automatic logic kg_tick_reached(input logic [TickW-1:0] a, input logic [TickW-1:0] b);
    logic [TickW-1:0] diff;
    diff = a - b;
    kg_tick_reached = ~diff[TickW-1];
  endfunction

  // Integration-time steps in primary epochs
  function automatic logic [TiEpochW-1:0] kg_ti_epochs(input kg_band_e band,
                                                       input logic [TiStepW-1:0] step);
    if (band == BandE1) begin
      unique case (step)
        3'd0, 3'd1: kg_ti_epochs = TiEpochW'(1);  // 4 ms
        3'd2: kg_ti_epochs = TiEpochW'(3);  // 12 ms
        3'd3: kg_ti_epochs = TiEpochW'(5);  // 20 ms
        3'd4: kg_ti_epochs = TiEpochW'(10);  // 40 ms
        3'd5: kg_ti_epochs = TiEpochW'(15);  // 60 ms
        3'd6: kg_ti_epochs = TiEpochW'(20);  // 80 ms
        default: kg_ti_epochs = TiEpochW'(25);  // 100 ms
      endcase
    end else begin
      unique case (step)
        3'd0: kg_ti_epochs = TiEpochW'(1);
        3'd1: kg_ti_epochs = TiEpochW'(4);
        3'd2: kg_ti_epochs = TiEpochW'(10);
        3'd3: kg_ti_epochs = TiEpochW'(20);
        3'd4: kg_ti_epochs = TiEpochW'(40);
        3'd5: kg_ti_epochs = TiEpochW'(60);
        3'd6: kg_ti_epochs = TiEpochW'(80);
        default: kg_ti_epochs = TiEpochW'(100);
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Parameter words and events
  // ---------------------------------------------------------------------------

  // Unit parameters reach their units as raw register words. Each unit's
  // section of the specification gives the fields of its own words.
  localparam int unsigned FeParamWords = 8;
  localparam int unsigned TrkParamWords = 16;
  localparam int unsigned AcqParamWords = 8;
  localparam int unsigned MeasParamWords = 4;

  typedef logic [31:0] kg_word_t;

  typedef struct packed {
    logic missing;
    logic extra;
    logic adc_sat;
    logic blank;
  } kg_fe_events_t;

  // Front-end events beyond the first status word
  typedef struct packed {
    logic notch;
    logic blank_pulse;
  } kg_fe_ext_events_t;

  localparam int unsigned ExtEvents = 8;

  typedef struct packed {
    logic late_cmd;
    logic stale_drop;
    logic overrun;
    logic sat;
  } kg_corr_events_t;

  typedef struct packed {
    logic stale_drop;
    logic slip;
    logic lock_lost;
    logic reacq;
    logic sync;
    logic handover_reject;
  } kg_trk_events_t;

  typedef struct packed {
    logic job_done;
    logic queue_full;
    logic load_dropped;
  } kg_acq_events_t;

  typedef struct packed {
    logic epoch;
    logic pps;
    logic snap_overflow;
    logic record_drop;
  } kg_meas_events_t;

  // Code and secondary RAM read ports behind the round-robin arbiters
  localparam int unsigned CodeAddrW = 13;
  localparam int unsigned SecAddrW = 8;

endpackage
