// Slot replica testbench: eight kg_code_slot instances on a shipped-size
// kg_code_mem, checked tick by tick against reference codes
module tb_code_slot;
  import kg_pkg::*;

  localparam kg_cfg_t Cfg = KgCfgShipped;
  localparam int unsigned NumReaders = 65;
  localparam int unsigned NumSecReaders = 64;
  localparam int unsigned ReaderIdW = $clog2(NumReaders);
  localparam int unsigned SecReaderIdW = $clog2(NumSecReaders);
  localparam int unsigned NumSets = 1 << LfsrSetW;
  localparam int unsigned NumSlots = 8;
  // A request can wait for the seeks of the three other slots of its group
  localparam int unsigned SeekBound = SlotsPerEngine * 1282;
  localparam int unsigned RunCycles = 2_000_000;
  // Steps back come from code slews, at least a dump apart. A second step back
  // within the re-read of the word that the first one left (two reads, each
  // within the arbiter bound) may lower window_ok until that word is in, so a
  // step back within this distance of the last one starts a settling time.
  localparam longint StepBackGap = 1000;

  // Slots sit in different arbiter groups, one per group
  localparam int unsigned SlotIds[NumSlots] = '{0, 9, 18, 27, 36, 45, 54, 63};

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Code memory
  // ---------------------------------------------------------------------------

  logic [NumReaders-1:0] rd_valid;
  logic [CodeAddrW-1:0] rd_addr[NumReaders];
  logic [NumReaders-1:0] rd_grant;
  logic rsp_valid;
  logic [ReaderIdW-1:0] rsp_id;
  logic [31:0] rsp_data;
  logic [NumSecReaders-1:0] sec_rd_valid;
  logic [SecAddrW-1:0] sec_rd_addr[NumSecReaders];
  logic [NumSecReaders-1:0] sec_rd_grant;
  logic sec_rsp_valid;
  logic [SecReaderIdW-1:0] sec_rsp_id;
  logic [31:0] sec_rsp_data;
  logic [LfsrW-1:0] lfsr_taps_a[NumSets];
  logic [LfsrW-1:0] lfsr_taps_b[NumSets];
  kg_mem_req_t host_req;
  logic host_req_valid;
  logic host_req_ready;
  kg_mem_rsp_t host_rsp;
  logic host_rsp_valid;

  kg_code_mem #(
      .Cfg          (Cfg),
      .NumReaders   (NumReaders),
      .NumSecReaders(NumSecReaders)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_grant      (rd_grant),
      .rsp_valid     (rsp_valid),
      .rsp_id        (rsp_id),
      .rsp_data      (rsp_data),
      .sec_rd_valid  (sec_rd_valid),
      .sec_rd_addr   (sec_rd_addr),
      .sec_rd_grant  (sec_rd_grant),
      .sec_rsp_valid (sec_rsp_valid),
      .sec_rsp_id    (sec_rsp_id),
      .sec_rsp_data  (sec_rsp_data),
      .lfsr_taps_a   (lfsr_taps_a),
      .lfsr_taps_b   (lfsr_taps_b),
      .host_req      (host_req),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_rsp      (host_rsp),
      .host_rsp_valid(host_rsp_valid)
  );

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  // Code fields the slot runs on (as the reference sees them) and those of
  // the preparation under way
  kg_chan_cfg_t cfg[NumSlots];
  kg_chan_cfg_t prep_cfg[NumSlots];
  kg_code_cfg_t prepared_code[NumSlots];
  kg_code_cfg_t running_code[NumSlots];
  logic [NumSlots-1:0] prep_valid;
  logic [ChipW-1:0] prep_chip[NumSlots];
  logic [CodeOverW-1:0] prep_over[NumSlots];
  logic [SecW-1:0] prep_sec[NumSlots];
  kg_seek_rsp_t seek_rsp[NumSlots];
  logic [NumSlots-1:0] prep_done;
  logic [NumSlots-1:0] load;
  logic [NumSlots-1:0] step;
  logic [NumSlots-1:0] step_back;
  logic [SecW-1:0] sec_index[NumSlots];
  logic [2:0] pilot_chips[NumSlots];
  logic [2:0] data_chips[NumSlots];
  logic [NumSlots-1:0] sec_chip;
  logic [NumSlots-1:0] window_ok;
  logic [NumSlots-1:0] slot_rd_valid;
  logic [CodeAddrW-1:0] slot_rd_addr[NumSlots];
  logic [NumSlots-1:0] slot_sec_rd_valid;
  logic [SecAddrW-1:0] slot_sec_rd_addr[NumSlots];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    kg_code_slot #(
        .ReaderId    (SlotIds[slot]),
        .ReaderIdW   (ReaderIdW),
        .SecReaderId (SlotIds[slot]),
        .SecReaderIdW(SecReaderIdW)
    ) u_slot (
        .clk          (clk),
        .rst_n        (rst_n),
        .prep_code    (kg_code_of(prep_cfg[slot])),
        .prepared     (prepared_code[slot]),
        .running      (running_code[slot]),
        .taps_a       (lfsr_taps_a[running_code[slot].lfsr_set]),
        .taps_b       (lfsr_taps_b[running_code[slot].lfsr_set]),
        .prep_taps_a  (lfsr_taps_a[prepared_code[slot].lfsr_set]),
        .prep_taps_b  (lfsr_taps_b[prepared_code[slot].lfsr_set]),
        .prep_valid   (prep_valid[slot]),
        .prep_chip    (prep_chip[slot]),
        .prep_over    (prep_over[slot]),
        .prep_sec     (prep_sec[slot]),
        .seek_rsp     (seek_rsp[slot]),
        .prep_done    (prep_done[slot]),
        .load         (load[slot]),
        .step         (step[slot]),
        .step_back    (step_back[slot]),
        .sec_index    (sec_index[slot]),
        .pilot_chips  (pilot_chips[slot]),
        .data_chips   (data_chips[slot]),
        .sec_chip     (sec_chip[slot]),
        .window_ok    (window_ok[slot]),
        .rd_valid     (slot_rd_valid[slot]),
        .rd_addr      (slot_rd_addr[slot]),
        .rd_grant     (rd_grant[SlotIds[slot]]),
        .rsp_valid    (rsp_valid),
        .rsp_id       (rsp_id),
        .rsp_data     (rsp_data),
        .sec_rd_valid (slot_sec_rd_valid[slot]),
        .sec_rd_addr  (slot_sec_rd_addr[slot]),
        .sec_rd_grant (sec_rd_grant[SlotIds[slot]]),
        .sec_rsp_valid(sec_rsp_valid),
        .sec_rsp_id   (sec_rsp_id),
        .sec_rsp_data (sec_rsp_data)
    );
  end

  // One shared seek per four slots, as in an engine
  for (genvar group = 0; group < NumSlots / SlotsPerEngine; group++) begin : g_seek
    logic [SlotsPerEngine-1:0] start;
    logic [ChipW-1:0] chip[SlotsPerEngine];
    logic [LfsrW-1:0] taps_a[SlotsPerEngine];
    logic [LfsrW-1:0] taps_b[SlotsPerEngine];
    kg_code_cfg_t group_code[SlotsPerEngine];
    kg_seek_rsp_t rsp[SlotsPerEngine];

    always_comb begin
      for (int member = 0; member < SlotsPerEngine; member++) begin
        int slot;
        slot = group * SlotsPerEngine + member;
        start[member] = prep_valid[slot] && (prep_cfg[slot].band == BandE5a);
        chip[member] = prep_chip[slot];
        taps_a[member] = lfsr_taps_a[prepared_code[slot].lfsr_set];
        taps_b[member] = lfsr_taps_b[prepared_code[slot].lfsr_set];
        group_code[member] = prepared_code[slot];
        seek_rsp[slot] = rsp[member];
      end
    end

    kg_code_seek_share u_seek (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (start),
        .target_chip(chip),
        .taps_a     (taps_a),
        .taps_b     (taps_b),
        .code       (group_code),
        .rsp        (rsp)
    );
  end

  // ---------------------------------------------------------------------------
  // Other readers: idle, or flooding both arbiters
  // ---------------------------------------------------------------------------

  bit flood_on;
  logic [NumReaders-1:0] flood_valid;
  logic [CodeAddrW-1:0] flood_addr[NumReaders];
  logic [NumSecReaders-1:0] flood_sec_valid;
  logic [SecAddrW-1:0] flood_sec_addr[NumSecReaders];
  bit is_slot_id[NumReaders];

  always_comb begin
    rd_valid = flood_valid;
    rd_addr = flood_addr;
    sec_rd_valid = flood_sec_valid;
    sec_rd_addr = flood_sec_addr;
    for (int slot = 0; slot < NumSlots; slot++) begin
      rd_valid[SlotIds[slot]] = slot_rd_valid[slot];
      rd_addr[SlotIds[slot]] = slot_rd_addr[slot];
      sec_rd_valid[SlotIds[slot]] = slot_sec_rd_valid[slot];
      sec_rd_addr[SlotIds[slot]] = slot_sec_rd_addr[slot];
    end
  end

  bit flood_granted[NumReaders];
  bit flood_sec_granted[NumSecReaders];

  always @(negedge clk) begin
    if (!rst_n) begin
      flood_valid = '0;
      flood_sec_valid = '0;
      for (int id = 0; id < NumReaders; id++) flood_granted[id] = 1'b0;
      for (int id = 0; id < NumSecReaders; id++) flood_sec_granted[id] = 1'b0;
    end else begin
      for (int id = 0; id < NumReaders; id++) begin
        if (!is_slot_id[id]) begin
          if (flood_granted[id]) begin
            flood_valid[id]   = 1'b0;
            flood_granted[id] = 1'b0;
          end
          if (flood_valid[id] && rd_grant[id]) begin
            flood_granted[id] = 1'b1;
          end else if (!flood_valid[id] && flood_on) begin
            flood_valid[id] = 1'b1;
            flood_addr[id]  = CodeAddrW'($urandom);
          end
        end
      end
      for (int id = 0; id < NumSecReaders; id++) begin
        if (id >= NumReaders || !is_slot_id[id]) begin
          if (flood_sec_granted[id]) begin
            flood_sec_valid[id]   = 1'b0;
            flood_sec_granted[id] = 1'b0;
          end
          if (flood_sec_valid[id] && sec_rd_grant[id]) begin
            flood_sec_granted[id] = 1'b1;
          end else if (!flood_sec_valid[id] && flood_on) begin
            flood_sec_valid[id] = 1'b1;
            flood_sec_addr[id]  = SecAddrW'($urandom);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference codes
  // ---------------------------------------------------------------------------

  logic [31:0] code_model[1 << CodeAddrW];
  logic [31:0] sec_model[1 << SecAddrW];
  logic [LfsrW-1:0] taps_a_model[NumSets];
  logic [LfsrW-1:0] taps_b_model[NumSets];

  // E5a sequences of the slot's current configuration, built chip by chip
  bit e5_pilot[NumSlots][E5CodeLen];
  bit e5_data[NumSlots][E5CodeLen];

  function automatic void build_e5(input int slot);
    logic [LfsrW-1:0] reg_a;
    logic [LfsrW-1:0] reg_b;
    logic [LfsrW-1:0] mask_a;
    logic [LfsrW-1:0] mask_b;
    mask_a = taps_a_model[cfg[slot].lfsr_set];
    mask_b = taps_b_model[cfg[slot].lfsr_set];
    for (int code = 0; code < 2; code++) begin
      reg_a = (code == 0) ? cfg[slot].seed_pilot_a : cfg[slot].seed_data_a;
      reg_b = (code == 0) ? cfg[slot].seed_pilot_b : cfg[slot].seed_data_b;
      for (int chip = 0; chip < E5CodeLen; chip++) begin
        if (code == 0) e5_pilot[slot][chip] = reg_a[0] ^ reg_b[0];
        else e5_data[slot][chip] = reg_a[0] ^ reg_b[0];
        reg_a = {^(reg_a & mask_a), reg_a[LfsrW-1:1]};
        reg_b = {^(reg_b & mask_b), reg_b[LfsrW-1:1]};
      end
    end
  endfunction

  function automatic int code_len(input kg_band_e band);
    return (band == BandE1) ? E1CodeLen : E5CodeLen;
  endfunction

  function automatic bit ref_chip(input int slot, input bit pilot, input int chip);
    int length;
    int index;
    length = code_len(cfg[slot].band);
    index  = chip;
    if (index < 0) index += length;
    if (index >= length) index -= length;
    if (cfg[slot].band == BandE1) begin
      return code_model[{cfg[slot].code_slot, pilot, 7'(index/32)}][index%32];
    end else begin
      return pilot ? e5_pilot[slot][index] : e5_data[slot][index];
    end
  endfunction

  function automatic bit ref_sec(input int slot, input int index);
    if (cfg[slot].sec_len_pilot == 0) return 1'b0;
    return sec_model[{cfg[slot].code_slot, 1'b0, 2'(index/32)}][index%32];
  endfunction

  // ---------------------------------------------------------------------------
  // Slot stimulus and checks, in each slot's own cycle of the tick
  // ---------------------------------------------------------------------------

  typedef enum {
    SlotIdle,
    SlotPrepping,
    SlotActive
  } slot_mode_e;

  bit stimulus_on;
  slot_mode_e mode[NumSlots];
  bit checked_active[NumSlots];
  int ref_chip_index[NumSlots];
  int ref_over[NumSlots];
  int ref_sec_index[NumSlots];
  longint load_at[NumSlots];
  longint prep_at[NumSlots];
  longint idle_until[NumSlots];
  longint stop_at[NumSlots];
  longint back_at[NumSlots];
  bit back_again[NumSlots];
  longint quick_backs;
  longint quick_backs_boundary;
  bit prep_pending[NumSlots];
  bit prep_seen_done[NumSlots];
  int pending_chip[NumSlots];
  int pending_over[NumSlots];
  int pending_sec[NumSlots];
  longint unsigned phase_acc[NumSlots];
  longint unsigned phase_rate[NumSlots];

  // Measurements and coverage
  longint window_checks;
  longint e1_checks;
  longint e5_checks;
  longint sec_checks;
  longint steps_back;
  longint wraps_forward[2];
  longint wraps_back[2];
  longint loads_at_first[2];
  longint loads_at_last[2];
  longint loads_with_move;
  longint loads_while_active;
  longint sec_jumps;
  int prep_cycles_max[2];

  // Loads beyond the code (chip index and secondary index), the wraps from
  // there, and steps with a step back in one cycle
  longint loads_beyond[2];
  longint wraps_beyond[2];
  longint backs_beyond;
  longint loads_sec_beyond;
  longint step_back_pairs;

  // A preparation beyond the code over an active E1 position that is still
  // beyond the code must not wait for that position. A read of the reader
  // takes at most 76 cycles: up to the arbiter bound to its grant, two more
  // to the response and one back to idle before the next request. Such a
  // preparation makes eight reads (its pair and its wrap pair), the first
  // request comes two cycles after prep_valid and prep_done is registered
  // after the last response, so prep_done must be high 8 x 76 + 2 cycles
  // after prep_valid. A read already under way at prep_valid can come first,
  // and the running pair also reads first, two reads for every word it has
  // entered since its load.
  localparam int unsigned ArbBound = 8 * ((NumReaders + 8) / 8);
  localparam int unsigned ReadCycles = ArbBound + 4;
  localparam int unsigned PrepReads = 8 + 1;
  localparam int unsigned PrepBound = PrepReads * ReadCycles + 2;

  bit over_beyond[NumSlots];
  int run_moves[NumSlots];
  longint preps_over_beyond;
  longint preps_over_beyond_other;
  longint preps_done_beyond;
  int prep_over_beyond_max;
  int prep_still_max;
  int prep_over_beyond_margin;

  // How a running position beyond the code that met such a preparation left
  // the end of the code: its wrap (after prep_done or before), a stop, a step
  // back into the code, or the load of the new preparation
  bit beyond_met[NumSlots];
  longint left_by_wrap;
  longint left_by_wrap_done;
  longint left_by_stop;
  longint left_by_back;
  longint left_by_load;

  // Loads with the configuration unchanged after the host rewrote the
  // secondary RAM: the preparation alone must fetch the new words
  bit keep_config;
  longint kept_config_loads;

  // Preparations repeated at the same chip after the host rewrote the code
  // RAM, with the load held until the repeat
  bit e1_only;
  bit hold_load[NumSlots];
  bit repeat_prep[NumSlots];
  bit repeated[NumSlots];
  longint rewrite_loads;

  // A new preparation soon after the last one, while it may still fetch
  longint reprep_at[NumSlots];
  longint preps_over_prep;
  longint preps_other_slot;

  // A code slot changed under a running E1 slot, or a second step back came
  // soon after the first: the window may be invalid until the words are
  // read, and once valid it must be right
  bit settling[NumSlots];
  longint settle_start[NumSlots];
  longint slot_changes_loaded;
  longint backs_settled;

  function automatic int pick_chip(input kg_band_e band);
    int length;
    int choice;
    length = code_len(band);
    choice = $urandom_range(99);
    if (choice < 15) return 0;
    if (choice < 30) return length - 1;
    if (choice < 45) return length - 1 - $urandom_range(40);
    if (choice < 60) begin
      int near;
      near = 32 * $urandom_range(length / 32) + $urandom_range(4) - 2;
      if (near < 0) near += length;
      if (near >= length) near -= length;
      return near;
    end
    return $urandom_range(length - 1);
  endfunction

  function automatic void new_config(input int slot);
    kg_chan_cfg_t setting;
    int choice;
    setting = '0;
    setting.band = ($urandom_range(1) == 0) ? BandE1 : BandE5a;
    setting.code_slot = CodeSlotW'($urandom);
    setting.lfsr_set = LfsrSetW'($urandom);
    setting.seed_pilot_a = LfsrW'($urandom_range((1 << LfsrW) - 1, 1));
    setting.seed_pilot_b = LfsrW'($urandom_range((1 << LfsrW) - 1, 1));
    setting.seed_data_a = LfsrW'($urandom_range((1 << LfsrW) - 1, 1));
    setting.seed_data_b = LfsrW'($urandom_range((1 << LfsrW) - 1, 1));
    choice = $urandom_range(9);
    if (choice < 7)
      setting.sec_len_pilot = (setting.band == BandE1) ? SecW'(E1SecLen) : SecW'(E5SecLen);
    else if (choice == 7) setting.sec_len_pilot = '0;
    else setting.sec_len_pilot = SecW'($urandom_range(127, 1));
    setting.sec_len_data = setting.sec_len_pilot;
    cfg[slot] = setting;
    if (setting.band == BandE5a) build_e5(slot);

    // Nominal chip rates of about 23.5 (E1) and 2.35 (E5a) ticks per chip
    phase_rate[slot] = longint'((2.0 ** 32) / ((setting.band == BandE1) ? 23.5 : 2.35)
        * (1.0 + (real'($urandom_range(2000)) - 1000.0) * 1.0e-5));
  endfunction

  function automatic void leave_beyond(input int slot, inout longint count);
    if (beyond_met[slot]) begin
      beyond_met[slot] = 1'b0;
      count++;
    end
  endfunction

  // Word of the running pair's first entry, the word of chip K-2
  function automatic int run_word(input int slot);
    int length;
    length = code_len(cfg[slot].band);
    return ((ref_chip_index[slot] + length - 2) % length) / 32;
  endfunction

  // A chip index beyond the code is chip ref_chip_index plus ref_over code
  // lengths, and its next step ends the epoch. A secondary index at or above
  // the length returns to 0 at the epoch end. That step takes the running
  // wrap pair, so it reads nothing and is not counted in run_moves.
  function automatic void move_forward(input int slot);
    int word;
    bit jump;
    word = run_word(slot);
    jump = ref_over[slot] != 0;
    ref_chip_index[slot]++;
    if (jump) begin
      if (checked_active[slot]) wraps_beyond[cfg[slot].band]++;
      if (beyond_met[slot] && prep_seen_done[slot]) left_by_wrap_done++;
      leave_beyond(slot, left_by_wrap);
      ref_over[slot] = 0;
      ref_chip_index[slot] = code_len(cfg[slot].band);
    end
    if (ref_chip_index[slot] == code_len(cfg[slot].band)) begin
      ref_chip_index[slot] = 0;
      if (cfg[slot].sec_len_pilot != 0) begin
        ref_sec_index[slot] = (ref_sec_index[slot] + 1 >= cfg[slot].sec_len_pilot) ? 0 :
            ref_sec_index[slot] + 1;
      end
      if (checked_active[slot]) wraps_forward[cfg[slot].band]++;
    end
    if (!jump && run_word(slot) != word) run_moves[slot]++;
  endfunction

  function automatic void move_back(input int slot);
    int word;
    word = run_word(slot);
    if (ref_chip_index[slot] == 0) begin
      if (ref_over[slot] != 0) begin
        ref_over[slot]--;
        if (checked_active[slot]) backs_beyond++;
        if (ref_over[slot] == 0) leave_beyond(slot, left_by_back);
      end
      ref_chip_index[slot] = code_len(cfg[slot].band) - 1;
      if (cfg[slot].sec_len_pilot != 0) begin
        ref_sec_index[slot] = (ref_sec_index[slot] == 0) ? cfg[slot].sec_len_pilot - 1 :
            ref_sec_index[slot] - 1;
      end
      if (checked_active[slot]) wraps_back[cfg[slot].band]++;
    end else begin
      ref_chip_index[slot]--;
    end
    if (run_word(slot) != word) run_moves[slot]++;
  endfunction

  function automatic int prep_bound(input int slot);
    return (PrepReads + 2 * run_moves[slot]) * ReadCycles + 2;
  endfunction

  // A chip of -1 picks the chip at random, otherwise the load is at chip plus
  // over code lengths, to another code slot when slot_step is not zero
  function automatic void start_prep(input int slot, input int chip = -1, input int over = 0,
                                     input int slot_step = 0);
    int length;
    prep_cfg[slot] = cfg[slot];
    prep_cfg[slot].code_slot = cfg[slot].code_slot + CodeSlotW'(slot_step);
    length = code_len(cfg[slot].band);
    pending_chip[slot] = (chip < 0) ? pick_chip(cfg[slot].band) : chip;
    pending_sec[slot] = (cfg[slot].sec_len_pilot == 0) ? 0 :
        $urandom_range(cfg[slot].sec_len_pilot - 1);
    // One load in six lies beyond the code, as a 14-bit chip index above L-1
    // arrives: the chip reduced modulo L and the lengths above it
    pending_over[slot] = over;
    if (chip < 0 && $urandom_range(5) == 0) begin
      int most;
      most = ((1 << ChipW) - 1 - pending_chip[slot]) / length;
      if (most > 0) pending_over[slot] = $urandom_range(most, 1);
    end
    // One in eight secondary indices lies at or above the secondary length
    if (cfg[slot].sec_len_pilot != 0 && $urandom_range(7) == 0) begin
      pending_sec[slot] = $urandom_range((1 << SecW) - 1, cfg[slot].sec_len_pilot);
    end
    // Over an active E1 position still beyond the code
    over_beyond[slot] = pending_over[slot] != 0 && prep_cfg[slot].band == BandE1
        && checked_active[slot] && cfg[slot].band == BandE1 && ref_over[slot] != 0;
    if (over_beyond[slot]) begin
      beyond_met[slot] = 1'b1;
      preps_over_beyond++;
    end
    prep_valid[slot] = 1'b1;
    prep_chip[slot] = ChipW'(pending_chip[slot]);
    prep_over[slot] = CodeOverW'(pending_over[slot]);
    prep_sec[slot] = SecW'(pending_sec[slot]);
    prep_at[slot] = cycle;
    prep_pending[slot] = 1'b1;
    prep_seen_done[slot] = 1'b0;
    // An E5a load can come only after the longest wait for the shared seek
    load_at[slot] = cycle + ((cfg[slot].band == BandE5a) ? SeekBound : 1500) + $urandom_range(2500);
  endfunction

  function automatic void schedule_reprep(input int slot);
    reprep_at[slot] = ($urandom_range(7) == 0) ? cycle + 4 * $urandom_range(16, 1) : 0;
  endfunction

  function automatic void check_slot(input int slot);
    int chip;
    bit expected_pilot[3];
    bit expected_data [3];
    if (!checked_active[slot]) return;
    if (settling[slot]) begin
      if (!window_ok[slot]) begin
        if (cycle - settle_start[slot] > 20_000) begin
          fail($sformatf(
               "slot %0d window still invalid 20,000 cycles after a %s",
               slot,
               "second step back"
               ));
          settling[slot] = 1'b0;
        end
        return;
      end
      settling[slot] = 1'b0;
      backs_settled++;
    end
    if (!window_ok[slot]) begin
      fail($sformatf("slot %0d window_ok low while active at chip %0d", slot, ref_chip_index[slot]
           ));
      return;
    end
    chip = ref_chip_index[slot];
    for (int tap = 0; tap < 3; tap++) begin
      expected_pilot[tap] = ref_chip(slot, 1'b1, chip + tap - 1);
      expected_data[tap]  = ref_chip(slot, 1'b0, chip + tap - 1);
      if (pilot_chips[slot][tap] !== expected_pilot[tap]
          || data_chips[slot][tap] !== expected_data[tap]) begin
        fail($sformatf(
             "slot %0d band %0d chip %0d tap %0d: pilot %b data %b, expected %b %b",
             slot,
             cfg[slot].band,
             chip,
             tap - 1,
             pilot_chips[slot][tap],
             data_chips[slot][tap],
             expected_pilot[tap],
             expected_data[tap]
             ));
      end
    end
    if (sec_chip[slot] !== ref_sec(slot, ref_sec_index[slot])) begin
      fail($sformatf(
           "slot %0d secondary index %0d: chip %b, expected %b",
           slot,
           ref_sec_index[slot],
           sec_chip[slot],
           ref_sec(
               slot, ref_sec_index[slot]
           )
           ));
    end
    if (running_code[slot] != kg_code_of(cfg[slot])) begin
      fail($sformatf("slot %0d runs on code fields %p, loaded %p", slot, running_code[slot],
                     kg_code_of(cfg[slot])));
    end
    window_checks++;
    sec_checks++;
    if (cfg[slot].band == BandE1) e1_checks++;
    else e5_checks++;
  endfunction

  // Directed cases, one per slot, all E1. Each slot is loaded beyond the code
  // and then prepared beyond the code again over that running position:
  //   0  one slot cycle after the load, to another code slot, while the
  //      position runs on through its wrap
  //   1  as 0, but the channel stops before its wrap with a last step in the
  //      stop's cycle that still wraps, as the engine gives it
  //   2  after StillCycles without a step (code rate zero), to the same code
  //      slot, and loaded over the still position
  //   3  as 2, to another code slot
  //   4  as 3, but the position stands still on after prep_done, then steps,
  //      wraps and runs into word 1 before the load
  //   5  at chip 0 one length beyond the code, to another code slot, and the
  //      position steps back into the code
  // Each new preparation is loaded once prep_done is seen, and the new
  // position is checked through its own wrap.
  localparam int unsigned DirectedSlots = 6;
  localparam int FirstChip[DirectedSlots] = '{4000, 4001, 4000, 2500, 50, 0};
  localparam int FirstOver[DirectedSlots] = '{2, 2, 2, 3, 1, 1};
  localparam int NextChip[DirectedSlots] = '{100, 101, 4091, 2000, 300, 1000};
  localparam int NextOver[DirectedSlots] = '{1, 1, 1, 3, 2, 1};
  localparam int NextSlotStep[DirectedSlots] = '{1, 2, 0, 3, 4, 5};
  localparam bit StandStill[DirectedSlots] = '{0, 0, 1, 1, 1, 0};
  localparam bit RunToLoad[DirectedSlots] = '{1, 0, 0, 0, 1, 1};
  localparam longint StillCycles = 10_000;
  localparam longint StillAfterDone = 2_000;
  // A reader that never finishes would hold the case for ever
  localparam longint DirectedGiveUp = 4 * PrepBound;

  typedef enum {
    DirFirstPrep,
    DirFirstLoad,
    DirNextPrep,
    DirMove,
    DirStillDone,
    DirOldRun,
    DirNextLoad,
    DirNextRun,
    DirDone
  } dir_state_e;

  bit directed_on;
  dir_state_e dir_state[NumSlots];
  longint dir_mark[NumSlots];
  bit stop_check[NumSlots];
  longint directed_done;
  longint stopped_window_checks;

  function automatic void directed_load(input int slot);
    load[slot] = 1'b1;
    prep_pending[slot] = 1'b0;
    cfg[slot] = prep_cfg[slot];
    leave_beyond(slot, left_by_load);
    ref_chip_index[slot] = pending_chip[slot];
    ref_over[slot] = pending_over[slot];
    ref_sec_index[slot] = pending_sec[slot];
    run_moves[slot] = 0;
    phase_acc[slot] = 0;
    mode[slot] = SlotActive;
    checked_active[slot] = 1'b1;
    dir_mark[slot] = cycle;
  endfunction

  function automatic void directed_advance(input int slot);
    longint unsigned next_acc;
    next_acc = phase_acc[slot] + phase_rate[slot];
    if (next_acc >= 64'h1_0000_0000) begin
      step[slot] = 1'b1;
      move_forward(slot);
    end
    phase_acc[slot] = next_acc & 64'hFFFF_FFFF;
  endfunction

  function automatic bit directed_prepared(input int slot);
    return prep_done[slot] && cycle > prep_at[slot];
  endfunction

  function automatic void directed_cycle(input int slot);
    if (slot >= DirectedSlots) return;
    unique case (dir_state[slot])
      DirFirstPrep: begin
        do new_config(slot); while (cfg[slot].band != BandE1);
        start_prep(slot, FirstChip[slot], FirstOver[slot]);
        mode[slot] = SlotPrepping;
        dir_state[slot] = DirFirstLoad;
      end
      DirFirstLoad: begin
        if (directed_prepared(slot)) begin
          directed_load(slot);
          dir_state[slot] = DirNextPrep;
        end
      end
      DirNextPrep: begin
        if (!StandStill[slot] || cycle - dir_mark[slot] >= StillCycles) begin
          start_prep(slot, NextChip[slot], NextOver[slot], NextSlotStep[slot]);
          if (!over_beyond[slot]) begin
            fail($sformatf("slot %0d directed preparation not over a position beyond the code",
                           slot));
          end
          dir_state[slot] = DirMove;
        end
      end

      // Running position before the load
      DirMove: begin
        unique case (slot)
          0: begin
            directed_advance(slot);
            if (ref_over[slot] == 0) dir_state[slot] = DirNextLoad;
          end
          1: begin
            checked_active[slot] = 1'b0;
            mode[slot] = SlotIdle;
            leave_beyond(slot, left_by_stop);
            step[slot] = 1'b1;
            move_forward(slot);
            stop_check[slot] = 1'b1;
            dir_state[slot] = DirNextLoad;
          end
          4: begin
            if (directed_prepared(slot) || cycle - prep_at[slot] > DirectedGiveUp) begin
              dir_mark[slot] = cycle;
              dir_state[slot] = DirStillDone;
            end
          end
          5: begin
            step_back[slot] = 1'b1;
            move_back(slot);
            dir_state[slot] = DirNextLoad;
          end
          default: dir_state[slot] = DirNextLoad;
        endcase
      end
      DirStillDone: begin
        if (cycle - dir_mark[slot] >= StillAfterDone) dir_state[slot] = DirOldRun;
      end
      DirOldRun: begin
        directed_advance(slot);
        if (ref_over[slot] == 0 && ref_chip_index[slot] >= 36) dir_state[slot] = DirNextLoad;
      end

      DirNextLoad: begin
        // The stop's last step took the running wrap pair, so its window is right
        if (stop_check[slot]) begin
          stop_check[slot] = 1'b0;
          checked_active[slot] = 1'b1;
          check_slot(slot);
          checked_active[slot] = 1'b0;
          stopped_window_checks++;
        end
        if (directed_prepared(slot)) begin
          directed_load(slot);
          dir_state[slot] = DirNextRun;
        end else if (cycle - prep_at[slot] > DirectedGiveUp) begin
          fail($sformatf("slot %0d directed case given up, no prep_done %0d cycles %s", slot,
                         DirectedGiveUp, "after prep_valid"));
          checked_active[slot] = 1'b0;
          mode[slot] = SlotIdle;
          prep_pending[slot] = 1'b0;
          dir_state[slot] = DirDone;
        end else if (RunToLoad[slot]) begin
          directed_advance(slot);
        end
      end
      DirNextRun: begin
        directed_advance(slot);
        if (ref_over[slot] == 0 && ref_chip_index[slot] >= 8) begin
          checked_active[slot] = 1'b0;
          mode[slot] = SlotIdle;
          directed_done++;
          dir_state[slot] = DirDone;
        end
      end
      default: ;
    endcase
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      prep_valid = '0;
      load = '0;
      step = '0;
      step_back = '0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        mode[slot] = SlotIdle;
        checked_active[slot] = 1'b0;
        over_beyond[slot] = 1'b0;
        beyond_met[slot] = 1'b0;
        prep_pending[slot] = 1'b0;
        idle_until[slot] = 0;
        settling[slot] = 1'b0;
        back_at[slot] = 0;
        back_again[slot] = 1'b0;
        reprep_at[slot] = 0;
        repeat_prep[slot] = 1'b0;
        repeated[slot] = 1'b0;
      end
    end else begin
      prep_valid = '0;
      load = '0;
      step = '0;
      step_back = '0;

      for (int slot = 0; slot < NumSlots; slot++) begin
        // Preparation time
        if (prep_pending[slot] && prep_done[slot] && !prep_seen_done[slot]) begin
          int taken;
          prep_seen_done[slot] = 1'b1;
          taken = int'(cycle - prep_at[slot]);
          if (taken > prep_cycles_max[cfg[slot].band]) prep_cycles_max[cfg[slot].band] = taken;
          if (cfg[slot].band == BandE5a && taken > SeekBound) begin
            fail($sformatf("slot %0d E5a preparation took %0d cycles", slot, taken));
          end
          if (over_beyond[slot]) begin
            over_beyond[slot] = 1'b0;
            if (taken > prep_over_beyond_max) prep_over_beyond_max = taken;
            if (run_moves[slot] == 0 && taken > prep_still_max) prep_still_max = taken;
            if (prep_bound(slot) - taken < prep_over_beyond_margin) begin
              prep_over_beyond_margin = prep_bound(slot) - taken;
            end
            if (prep_cfg[slot].code_slot != cfg[slot].code_slot) preps_over_beyond_other++;
            if (beyond_met[slot]) preps_done_beyond++;
          end
        end
        if (over_beyond[slot] && cycle - prep_at[slot] > prep_bound(slot)) begin
          fail($sformatf("slot %0d prepared beyond the code over a running position %s %0d cycles",
                         slot, "beyond the code, prep_done still low after", prep_bound(slot)));
          over_beyond[slot] = 1'b0;
        end

        if (int'(cycle % 4) == slot % 4 && stimulus_on && directed_on) begin
          check_slot(slot);
          directed_cycle(slot);
          sec_index[slot] = SecW'(ref_sec_index[slot]);
        end else if (int'(cycle % 4) == slot % 4 && stimulus_on) begin
          check_slot(slot);

          // Preparation over a pending one, half of them to another code slot
          if (prep_pending[slot] && reprep_at[slot] != 0 && cycle >= reprep_at[slot]) begin
            reprep_at[slot] = 0;
            start_prep(slot);
            preps_over_prep++;
            if ($urandom_range(1) == 0) begin
              prep_cfg[slot].code_slot = cfg[slot].code_slot + CodeSlotW'($urandom_range(31, 1));
              preps_other_slot++;
            end
          end

          // Same preparation again after the code RAM rewrite
          if (repeat_prep[slot]) begin
            repeat_prep[slot] = 1'b0;
            hold_load[slot] = 1'b0;
            repeated[slot] = 1'b1;
            prep_valid[slot] = 1'b1;
            prep_at[slot] = cycle;
            prep_seen_done[slot] = 1'b0;
            load_at[slot] = cycle + 1500 + $urandom_range(2500);
          end

          unique case (mode[slot])
            SlotIdle: begin
              if (cycle >= idle_until[slot]) begin
                if (!keep_config) begin
                  do new_config(slot); while (e1_only && cfg[slot].band != BandE1);
                end
                start_prep(slot);
                schedule_reprep(slot);
                mode[slot] = SlotPrepping;
              end
            end
            default: begin
              if (prep_pending[slot] && cycle >= load_at[slot] && !hold_load[slot]) begin
                int move;
                if (!prep_done[slot]) begin
                  fail($sformatf("slot %0d band %0d load before prep_done, %0d cycles after %s %0d",
                                 slot, prep_cfg[slot].band, cycle - prep_at[slot],
                                 "prep_valid, lengths above the code", pending_over[slot]));
                end
                load[slot] = 1'b1;
                prep_pending[slot] = 1'b0;
                if (repeated[slot]) rewrite_loads++;
                repeated[slot] = 1'b0;
                if (prep_cfg[slot] != cfg[slot]) slot_changes_loaded++;
                cfg[slot] = prep_cfg[slot];
                if (mode[slot] == SlotActive) loads_while_active++;
                if (keep_config) kept_config_loads++;
                ref_chip_index[slot] = pending_chip[slot];
                ref_over[slot] = pending_over[slot];
                ref_sec_index[slot] = pending_sec[slot];
                leave_beyond(slot, left_by_load);
                run_moves[slot] = 0;
                if (pending_over[slot] != 0) loads_beyond[cfg[slot].band]++;
                if (pending_sec[slot] >= cfg[slot].sec_len_pilot && cfg[slot].sec_len_pilot != 0) begin
                  loads_sec_beyond++;
                end
                if (pending_chip[slot] == 0) loads_at_first[cfg[slot].band]++;
                if (pending_chip[slot] == code_len(cfg[slot].band) - 1) begin
                  loads_at_last[cfg[slot].band]++;
                end
                move = $urandom_range(19);
                if (move == 0) begin
                  step[slot] = 1'b1;
                  move_forward(slot);
                  loads_with_move++;
                end else if (move == 1) begin
                  step_back[slot] = 1'b1;
                  move_back(slot);
                  loads_with_move++;
                end
                phase_acc[slot] = 0;
                if (mode[slot] == SlotPrepping)
                  stop_at[slot] = cycle + 50_000 + $urandom_range(400_000);
                mode[slot] = SlotActive;
                checked_active[slot] = 1'b1;
              end else if (mode[slot] == SlotActive) begin
                longint unsigned next_acc;
                next_acc = phase_acc[slot] + phase_rate[slot];
                if (next_acc >= 64'h1_0000_0000) begin
                  step[slot] = 1'b1;
                  move_forward(slot);
                  // A step with a step back, as an epoch end meeting a slew back
                  if ($urandom_range(ref_over[slot] != 0 ? 3 : 63) == 0) begin
                    step_back[slot] = 1'b1;
                    move_back(slot);
                    step_back_pairs++;
                  end
                end else if ($urandom_range(
                        2999
                    ) == 0 || back_again[slot] || (ref_chip_index[slot] == 0 && $urandom_range(
                        9
                    ) == 0)) begin
                  // A quarter of the steps back get a second one in the slot's next cycle
                  if (cycle - back_at[slot] < StepBackGap) begin
                    quick_backs++;
                    if (cfg[slot].band == BandE1 && ref_chip_index[slot] % 32 == 1) begin
                      quick_backs_boundary++;
                    end
                    if (!settling[slot]) begin
                      settling[slot] = 1'b1;
                      settle_start[slot] = cycle;
                    end
                  end
                  back_again[slot] = !back_again[slot] && $urandom_range(3) == 0;
                  back_at[slot] = cycle;
                  step_back[slot] = 1'b1;
                  move_back(slot);
                  steps_back++;
                end else if (cfg[slot].sec_len_pilot != 0 && $urandom_range(19999) == 0) begin
                  ref_sec_index[slot] = $urandom_range(cfg[slot].sec_len_pilot - 1);
                  sec_jumps++;
                end
                phase_acc[slot] = next_acc & 64'hFFFF_FFFF;

                if (cycle >= stop_at[slot] && !prep_pending[slot]) begin
                  mode[slot] = SlotIdle;
                  checked_active[slot] = 1'b0;
                  settling[slot] = 1'b0;
                  idle_until[slot] = cycle + 4 * $urandom_range(20, 1);
                end else if (!prep_pending[slot] && $urandom_range(15_000) == 0) begin
                  start_prep(slot);
                  schedule_reprep(slot);
                end else if (!prep_pending[slot] && cfg[slot].band == BandE1
                             && $urandom_range(20_000) == 0) begin
                  // A new code slot reaches the running slot only with its load
                  start_prep(slot);
                  prep_cfg[slot].code_slot = cfg[slot].code_slot + CodeSlotW'($urandom_range(31, 1));
                  schedule_reprep(slot);
                end
              end
            end
          endcase
          sec_index[slot] = SecW'(ref_sec_index[slot]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Secondary reads of each preparation
  // ---------------------------------------------------------------------------

  // A preparation reads the pilot words of its code slot once each. A request
  // still waiting for its grant when the next preparation comes is granted
  // later with its address unchanged and is not counted against the new one.
  int sec_reads[NumSlots];
  int sec_words[NumSlots];
  logic [CodeSlotW-1:0] sec_code_slot[NumSlots];
  bit sec_carry[NumSlots];
  logic [SecAddrW-1:0] sec_carry_addr[NumSlots];
  longint sec_reads_total;
  longint preps_mid_fetch;

  function automatic bit sec_addr_ok(input int slot, input logic [SecAddrW-1:0] addr);
    return addr[SecAddrW-1-:CodeSlotW] == sec_code_slot[slot] && addr[2] == 1'b0
        && int'(addr[1:0]) < sec_words[slot];
  endfunction

  function automatic logic [NumSecReaders-1:0] slot_mask();
    slot_mask = '0;
    for (int slot = 0; slot < NumSlots; slot++) slot_mask[SlotIds[slot]] = 1'b1;
  endfunction

  localparam logic [NumSecReaders-1:0] SlotSecMask = slot_mask();

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        sec_reads[slot] = 0;
        sec_words[slot] = 0;
        sec_code_slot[slot] = '0;
        sec_carry[slot] = 1'b0;
      end
    end else if (prep_valid != '0 || (sec_rd_grant & SlotSecMask) != '0) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (sec_rd_grant[SlotIds[slot]]) begin
          sec_reads_total++;
          if (sec_carry[slot]) begin
            sec_carry[slot] = 1'b0;
            if (slot_sec_rd_addr[slot] != sec_carry_addr[slot]) begin
              fail($sformatf("slot %0d secondary request changed before its grant", slot));
            end
          end else begin
            sec_reads[slot]++;
            if (!sec_addr_ok(slot, slot_sec_rd_addr[slot])
                || sec_reads[slot] > sec_words[slot]) begin
              fail($sformatf(
                   "slot %0d secondary read %0d of address %h for code slot %0d with %0d words",
                   slot,
                   sec_reads[slot],
                   slot_sec_rd_addr[slot],
                   sec_code_slot[slot],
                   sec_words[slot]
                   ));
            end
          end
        end
        if (prep_valid[slot]) begin
          if (sec_reads[slot] < sec_words[slot]) preps_mid_fetch++;
          if (slot_sec_rd_valid[slot] && !sec_rd_grant[SlotIds[slot]] && !sec_carry[slot]) begin
            sec_carry[slot] = 1'b1;
            sec_carry_addr[slot] = slot_sec_rd_addr[slot];
            if (!sec_addr_ok(slot, slot_sec_rd_addr[slot])) begin
              fail($sformatf("slot %0d secondary request %h outside its preparation", slot,
                             slot_sec_rd_addr[slot]));
            end
          end
          sec_reads[slot] = 0;
          sec_words[slot] = (int'(prep_cfg[slot].sec_len_pilot) + 31) / 32;
          if (prep_cfg[slot].sec_len_pilot != 0 && prep_sec[slot] >= prep_cfg[slot].sec_len_pilot) begin
            sec_words[slot] = int'(prep_sec[slot]) / 32 + 1;
          end
          sec_code_slot[slot] = prep_cfg[slot].code_slot;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------

  task automatic host_write(input logic [15:0] addr, input logic [31:0] data);
    @(negedge clk);
    host_req_valid = 1'b1;
    host_req = '{write: 1'b1, addr: addr, data: data};
    while (!host_req_ready) @(negedge clk);
    @(negedge clk);
    host_req_valid = 1'b0;
  endtask

  task automatic write_taps();
    for (int set = 0; set < NumSets; set++) begin
      host_write(16'(16'h2100 + set), {2'b0, taps_b_model[set], 2'b0, taps_a_model[set]});
    end
    repeat (100) @(negedge clk);
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    if (window_ok != '0 || prep_done != '0) fail("slot outputs not cleared by reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  // Slot and reader inputs start here, in a block without timing controls.
  // Logic that reads an input written by a sequence with waits is also
  // evaluated in the active region at every clock edge, which cost about a
  // fifth of the run when the sequence below set them.
  initial begin
    for (int id = 0; id < NumReaders; id++) flood_addr[id] = '0;
    for (int id = 0; id < NumSecReaders; id++) flood_sec_addr[id] = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      cfg[slot] = '0;
      prep_cfg[slot] = '0;
      prep_chip[slot] = '0;
      prep_over[slot] = '0;
      prep_sec[slot] = '0;
      sec_index[slot] = '0;
    end
  end

  initial begin
    errors = 0;
    cycle = 0;
    stimulus_on = 1'b0;
    flood_on = 1'b0;
    host_req_valid = 1'b0;
    host_req = '0;
    window_checks = 0;
    e1_checks = 0;
    e5_checks = 0;
    sec_checks = 0;
    steps_back = 0;
    loads_with_move = 0;
    loads_while_active = 0;
    sec_jumps = 0;
    keep_config = 1'b0;
    kept_config_loads = 0;
    e1_only = 1'b0;
    rewrite_loads = 0;
    preps_over_prep = 0;
    preps_other_slot = 0;
    sec_reads_total = 0;
    preps_mid_fetch = 0;
    backs_beyond = 0;
    loads_sec_beyond = 0;
    step_back_pairs = 0;
    preps_over_beyond = 0;
    preps_over_beyond_other = 0;
    preps_done_beyond = 0;
    prep_over_beyond_max = 0;
    prep_still_max = 0;
    prep_over_beyond_margin = PrepBound;
    left_by_wrap = 0;
    left_by_wrap_done = 0;
    left_by_stop = 0;
    left_by_back = 0;
    left_by_load = 0;
    stopped_window_checks = 0;
    directed_on = 1'b0;
    directed_done = 0;
    slot_changes_loaded = 0;
    backs_settled = 0;
    quick_backs = 0;
    quick_backs_boundary = 0;
    for (int band = 0; band < 2; band++) begin
      wraps_forward[band] = 0;
      wraps_back[band] = 0;
      loads_at_first[band] = 0;
      loads_at_last[band] = 0;
      prep_cycles_max[band] = 0;
      loads_beyond[band] = 0;
      wraps_beyond[band] = 0;
    end
    for (int id = 0; id < NumReaders; id++) is_slot_id[id] = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      is_slot_id[SlotIds[slot]] = 1'b1;
      phase_acc[slot] = 0;
      phase_rate[slot] = 0;
      settling[slot] = 1'b0;
      ref_over[slot] = 0;
      over_beyond[slot] = 1'b0;
      beyond_met[slot] = 1'b0;
      run_moves[slot] = 0;
      dir_state[slot] = DirFirstPrep;
      stop_check[slot] = 1'b0;
      hold_load[slot] = 1'b0;
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // Random codes, secondary codes and tap masks (bit 0 set for steps back)
    for (int word = 0; word < (1 << CodeAddrW); word++) begin
      code_model[word] = $urandom;
      host_write(16'(word), code_model[word]);
    end
    for (int word = 0; word < (1 << SecAddrW); word++) begin
      sec_model[word] = $urandom;
      host_write(16'(16'h2000 + word), sec_model[word]);
    end
    for (int set = 0; set < NumSets; set++) begin
      taps_a_model[set] = LfsrW'($urandom) | LfsrW'(1);
      taps_b_model[set] = LfsrW'($urandom) | LfsrW'(1);
    end
    write_taps();

    // Quiet arbiter, then full load on both arbiters
    stimulus_on = 1'b1;
    repeat (RunCycles / 4) @(negedge clk);
    flood_on = 1'b1;
    repeat (RunCycles / 4) @(negedge clk);

    // Reset in mid-traffic; the tap table returns to zero and is written again
    stimulus_on = 1'b0;
    reset_pulse();
    write_taps();
    stimulus_on = 1'b1;
    repeat (RunCycles / 4) @(negedge clk);
    flood_on = 1'b0;
    repeat (RunCycles / 4) @(negedge clk);
    stimulus_on = 1'b0;

    // Directed cases, with the other slots idle and the other readers
    // flooding both arbiters, which brings the preparations near their bound
    @(posedge clk);
    for (int slot = 0; slot < NumSlots; slot++) begin
      mode[slot] = SlotIdle;
      checked_active[slot] = 1'b0;
      prep_pending[slot] = 1'b0;
      settling[slot] = 1'b0;
      over_beyond[slot] = 1'b0;
      beyond_met[slot] = 1'b0;
      dir_state[slot] = DirFirstPrep;
      stop_check[slot] = 1'b0;
    end
    @(negedge clk);
    directed_on = 1'b1;
    stimulus_on = 1'b1;
    flood_on = 1'b1;
    repeat (25_000) @(negedge clk);
    flood_on = 1'b0;
    stimulus_on = 1'b0;
    directed_on = 1'b0;

    // Every slot stops, the host rewrites the secondary RAM, and the slots
    // are prepared and loaded again with their configurations unchanged
    @(posedge clk);
    for (int slot = 0; slot < NumSlots; slot++) begin
      mode[slot] = SlotIdle;
      checked_active[slot] = 1'b0;
      prep_pending[slot] = 1'b0;
      idle_until[slot] = 0;
      settling[slot] = 1'b0;
      over_beyond[slot] = 1'b0;
      beyond_met[slot] = 1'b0;
    end
    @(negedge clk);
    for (int word = 0; word < (1 << SecAddrW); word++) begin
      sec_model[word] = ~sec_model[word] ^ $urandom;
      host_write(16'(16'h2000 + word), sec_model[word]);
    end
    keep_config = 1'b1;
    stimulus_on = 1'b1;
    repeat (RunCycles / 8) @(negedge clk);
    stimulus_on = 1'b0;

    // Every slot is prepared as an E1 slot and held before its load. The host
    // rewrites the code RAM words of the prepared code slots, and each slot is
    // prepared again at the same chip with the same code fields and loaded.
    @(posedge clk);
    for (int slot = 0; slot < NumSlots; slot++) begin
      mode[slot] = SlotIdle;
      checked_active[slot] = 1'b0;
      prep_pending[slot] = 1'b0;
      idle_until[slot] = 0;
      settling[slot] = 1'b0;
      over_beyond[slot] = 1'b0;
      beyond_met[slot] = 1'b0;
      hold_load[slot] = 1'b1;
    end
    @(negedge clk);
    keep_config = 1'b0;
    e1_only = 1'b1;
    stimulus_on = 1'b1;
    begin
      bit all_prepared;
      bit rewritten[1 << CodeSlotW];
      int waited;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
        all_prepared = 1'b1;
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (!prep_pending[slot] || !prep_done[slot] || reprep_at[slot] != 0) all_prepared = 1'b0;
        end
      end while (!all_prepared && waited < 20_000);
      if (!all_prepared) fail("slots not prepared for the code RAM rewrite");
      for (int code_slot = 0; code_slot < (1 << CodeSlotW); code_slot++) begin
        rewritten[code_slot] = 1'b0;
      end
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (!rewritten[prep_cfg[slot].code_slot]) begin
          rewritten[prep_cfg[slot].code_slot] = 1'b1;
          for (int word = 0; word < 256; word++) begin
            logic [CodeAddrW-1:0] addr;
            addr = {prep_cfg[slot].code_slot, 8'(word)};
            code_model[addr] = ~code_model[addr];
            host_write(16'(addr), code_model[addr]);
          end
        end
      end
    end
    // A write takes effect at its grant, which may come up to the arbiter
    // bound after it was accepted, so the repeated reads wait that long
    repeat (8 * ((NumReaders + 8) / 8)) @(negedge clk);
    for (int slot = 0; slot < NumSlots; slot++) repeat_prep[slot] = 1'b1;
    repeat (25_000) @(negedge clk);
    stimulus_on = 1'b0;

    $display("window checks %0d (E1 %0d, E5a %0d), secondary checks %0d", window_checks, e1_checks,
             e5_checks, sec_checks);
    $display("epoch wraps forward E1 %0d E5a %0d, back E1 %0d E5a %0d, steps back %0d",
             wraps_forward[0], wraps_forward[1], wraps_back[0], wraps_back[1], steps_back);
    $display("loads at chip 0: E1 %0d E5a %0d, at L-1: E1 %0d E5a %0d, with a move %0d",
             loads_at_first[0], loads_at_first[1], loads_at_last[0], loads_at_last[1],
             loads_with_move);
    $display("loads over a running channel %0d, secondary index jumps %0d", loads_while_active,
             sec_jumps);
    $display("longest preparation: E1 %0d cycles, E5a %0d cycles", prep_cycles_max[0],
             prep_cycles_max[1]);
    $display("loads after the secondary RAM rewrite, configuration kept %0d", kept_config_loads);
    $display("loads of another code slot over a running E1 slot %0d", slot_changes_loaded);
    $display("preparations over a pending one %0d (another code slot %0d), %s %0d",
             preps_over_prep, preps_other_slot, "with secondary words still to read",
             preps_mid_fetch);
    $display("secondary reads %0d, repeated E1 preparations loaded after the code RAM rewrite %0d",
             sec_reads_total, rewrite_loads);
    $display("second steps back soon after the first %0d (E1 across a word %0d), settled %0d",
             quick_backs, quick_backs_boundary, backs_settled);
    $display("loads beyond the code: E1 %0d E5a %0d, wraps from there: E1 %0d E5a %0d, %s %0d",
             loads_beyond[0], loads_beyond[1], wraps_beyond[0], wraps_beyond[1],
             "steps back across chip 0 there", backs_beyond);
    $display("secondary indices loaded beyond the length %0d, steps with a step back %0d",
             loads_sec_beyond, step_back_pairs);
    $display("preparations beyond the code over a running position %s %0d %s %0d), %s %0d",
             "beyond the code", preps_over_beyond, "(another code slot", preps_over_beyond_other,
             "done before that position left the end of the code", preps_done_beyond);
    $display("those positions left it by their wrap %0d (after prep_done %0d), %s %0d, %s %0d, %s",
             left_by_wrap, left_by_wrap_done, "by a stop", left_by_stop, "by a step back",
             left_by_back, $sformatf("by the new load %0d", left_by_load));
    $display("longest of those preparations %0d cycles (%0d with no running read), %s %0d %s",
             prep_over_beyond_max, prep_still_max, "least margin to its bound",
             prep_over_beyond_margin, "cycles");
    $display("windows checked after a stop %0d, directed cases done %0d", stopped_window_checks,
             directed_done);

    // A run that missed a case has not tested it
    if (e1_checks == 0 || e5_checks == 0 || wraps_forward[0] == 0 || wraps_forward[1] == 0
        || wraps_back[0] == 0 || wraps_back[1] == 0 || loads_at_first[0] == 0
        || loads_at_first[1] == 0 || loads_at_last[0] == 0 || loads_at_last[1] == 0
        || loads_with_move == 0 || loads_while_active == 0 || sec_jumps == 0
        || kept_config_loads == 0 || slot_changes_loaded == 0 || quick_backs_boundary == 0
        || backs_settled == 0 || preps_other_slot == 0 || preps_mid_fetch == 0
        || rewrite_loads != NumSlots || loads_beyond[0] == 0 || loads_beyond[1] == 0
        || wraps_beyond[0] == 0 || wraps_beyond[1] == 0 || loads_sec_beyond == 0
        || step_back_pairs == 0 || preps_done_beyond == 0 || left_by_wrap_done == 0
        || left_by_wrap == 0 || left_by_stop == 0 || left_by_back == 0 || left_by_load == 0
        || stopped_window_checks == 0 || directed_done != DirectedSlots) begin
      fail("a required case was not reached");
    end

`ifdef CODE_ARB_RANDOM
    // The random arbiter must have drawn every latency up to its bound
    if (u_mem.u_code_arb.latencies_missing() != 0 || u_mem.u_sec_arb.latencies_missing() != 0) begin
      fail($sformatf(
           "random arbiter left %0d code and %0d secondary latencies undrawn",
           u_mem.u_code_arb.latencies_missing(),
           u_mem.u_sec_arb.latencies_missing()
           ));
    end else begin
      $display("random arbiter: every grant latency from 1 cycle to the bound drawn");
    end
`endif

    if (errors == 0) begin
      $display("PASS tb_code_slot");
    end else begin
      $display("FAIL tb_code_slot: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    // Host writes of the whole RAM image take up to the bound each
    repeat (RunCycles + RunCycles / 8 + 300_000 + 100 * ((1 << CodeAddrW) + 2 * (1 << SecAddrW)))
    @(posedge clk);
    $display("FAIL tb_code_slot: watchdog");
    $finish;
  end

endmodule
