// Replica source of one channel slot. It follows the prompt chip K through
// steps, steps back and loads, and shows the pilot and data chips at K-1, K
// and K+1 with the pilot secondary chip. E1 chips come from the code-RAM
// reader, E5a chips from two LFSR pairs that the engine's shared seek sets to
// the prepared chip. The code fields of a pending load are kept apart from
// those the slot runs on until the load. Outputs follow a step or load two
// cycles later. A load may name a chip beyond the code, as the chip index
// reduced modulo the code length and the number of whole lengths above it,
// and then the next step ends the epoch at chip 0 whatever the chip.
module kg_code_slot
  import kg_pkg::*;
#(
    parameter int unsigned ReaderId = 0,
    parameter int unsigned ReaderIdW = 7,
    parameter int unsigned SecReaderId = 0,
    parameter int unsigned SecReaderIdW = 6
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  kg_code_cfg_t             prep_code,
    output kg_code_cfg_t             prepared,
    output kg_code_cfg_t             running,
    input  logic         [LfsrW-1:0] taps_a,
    input  logic         [LfsrW-1:0] taps_b,
    input  logic         [LfsrW-1:0] prep_taps_a,
    input  logic         [LfsrW-1:0] prep_taps_b,

    // Load preparation
    input  logic                         prep_valid,
    input  logic         [    ChipW-1:0] prep_chip,
    input  logic         [CodeOverW-1:0] prep_over,
    input  logic         [     SecW-1:0] prep_sec,
    input  kg_seek_rsp_t                 seek_rsp,
    output logic                         prep_done,

    // Apply and move
    input logic            load,
    input logic            step,
    input logic            step_back,
    input logic [SecW-1:0] sec_index,

    output logic [2:0] pilot_chips,
    output logic [2:0] data_chips,
    output logic       sec_chip,
    output logic       window_ok,

    // Code RAM reader
    output logic                 rd_valid,
    output logic [CodeAddrW-1:0] rd_addr,
    input  logic                 rd_grant,
    input  logic                 rsp_valid,
    input  logic [ReaderIdW-1:0] rsp_id,
    input  logic [         31:0] rsp_data,

    // Secondary RAM reader
    output logic                    sec_rd_valid,
    output logic [    SecAddrW-1:0] sec_rd_addr,
    input  logic                    sec_rd_grant,
    input  logic                    sec_rsp_valid,
    input  logic [SecReaderIdW-1:0] sec_rsp_id,
    input  logic [            31:0] sec_rsp_data
);

  localparam logic [ChipW-1:0] E1Last = ChipW'(E1CodeLen - 1);
  localparam logic [ChipW-1:0] E5Last = ChipW'(E5CodeLen - 1);

  // LFSR index: pilot A, pilot B, data A, data B
  localparam int unsigned PilotA = 0;
  localparam int unsigned PilotB = 1;
  localparam int unsigned DataA = 2;
  localparam int unsigned DataB = 3;

  function automatic logic [LfsrW-1:0] lfsr_forward(input logic [LfsrW-1:0] state,
                                                    input logic [LfsrW-1:0] taps);
    lfsr_forward = {^(state & taps), state[LfsrW-1:1]};
  endfunction

  // Needs taps[0] set, as every maximal-length mask has
  function automatic logic lfsr_back_bit(input logic [LfsrW-1:0] state,
                                         input logic [LfsrW-2:0] upper_taps);
    lfsr_back_bit = state[LfsrW-1] ^ (^(state[LfsrW-2:0] & upper_taps));
  endfunction

  function automatic logic [LfsrW-1:0] lfsr_backward(input logic [LfsrW-1:0] state,
                                                     input logic [LfsrW-2:0] upper_taps);
    lfsr_backward = {state[LfsrW-2:0], lfsr_back_bit(state, upper_taps)};
  endfunction

  // ---------------------------------------------------------------------------
  // Position state
  // ---------------------------------------------------------------------------

  logic loaded;
  kg_band_e live_band;
  logic lfsr_ok;
  logic prep_seen;
  kg_band_e prep_band;
  logic [ChipW-1:0] prep_position;
  logic [CodeOverW-1:0] prep_position_over;

  assign live_band = running.band;
  assign prep_band = prepared.band;
  logic [ChipW-1:0] chip;
  logic [CodeOverW-1:0] over;
  logic [LfsrW-1:0] lfsr[4];
  logic [LfsrW-1:0] wrap[4];

  logic [LfsrW-1:0] seeds[4];
  logic [LfsrW-1:0] base_seeds[4];
  logic [LfsrW-1:0] lfsr_taps[4];
  logic seek_done;
  logic [LfsrW-1:0] seek_target[4];
  logic [LfsrW-1:0] seek_wrap[4];

  always_comb begin
    seek_done = seek_rsp.done;
    for (int index = 0; index < 4; index++) begin
      seek_target[index] = seek_rsp.target[index];
      seek_wrap[index]   = seek_rsp.wrap[index];
    end
  end

  kg_band_e base_band;
  logic [ChipW-1:0] base_chip;
  logic [CodeOverW-1:0] base_over;
  logic [ChipW-1:0] base_last;
  logic forward_wraps;
  logic wrap_jump;
  logic [LfsrW-1:0] base_lfsr[4];
  logic [LfsrW-1:0] base_wrap[4];
  logic [ChipW-1:0] next_chip;
  logic [CodeOverW-1:0] next_over;
  logic [LfsrW-1:0] next_lfsr[4];

  always_comb begin
    seeds[PilotA] = running.seed_pilot_a;
    seeds[PilotB] = running.seed_pilot_b;
    seeds[DataA] = running.seed_data_a;
    seeds[DataB] = running.seed_data_b;
    base_seeds[PilotA] = load ? prepared.seed_pilot_a : running.seed_pilot_a;
    base_seeds[PilotB] = load ? prepared.seed_pilot_b : running.seed_pilot_b;
    base_seeds[DataA] = load ? prepared.seed_data_a : running.seed_data_a;
    base_seeds[DataB] = load ? prepared.seed_data_b : running.seed_data_b;
    lfsr_taps[PilotA] = load ? prep_taps_a : taps_a;
    lfsr_taps[PilotB] = load ? prep_taps_b : taps_b;
    lfsr_taps[DataA] = load ? prep_taps_a : taps_a;
    lfsr_taps[DataB] = load ? prep_taps_b : taps_b;
  end

  // A load and a step in one cycle move from the loaded position. A step
  // together with a step back is the step first. From a chip beyond the code
  // (base_over not zero) a step goes to chip 0, as the NCO's epoch end does.
  always_comb begin
    base_band = load ? prep_band : live_band;
    base_chip = load ? prep_position : chip;
    base_over = load ? prep_position_over : over;
    base_last = (base_band == BandE1) ? E1Last : E5Last;
    forward_wraps = (base_chip == base_last) || (base_over != '0);
    wrap_jump = step && (base_over != '0);
    for (int index = 0; index < 4; index++) begin
      base_lfsr[index] = load ? seek_target[index] : lfsr[index];
      base_wrap[index] = load ? seek_wrap[index] : wrap[index];
    end

    next_chip = base_chip;
    next_over = base_over;
    next_lfsr = base_lfsr;
    if (step && step_back) begin
      if (forward_wraps) begin
        next_chip = base_last;
        next_over = '0;
        next_lfsr = base_wrap;
      end
    end else if (step) begin
      if (forward_wraps) begin
        next_chip = '0;
        next_over = '0;
        next_lfsr = base_seeds;
      end else begin
        next_chip = base_chip + ChipW'(1);
        for (int index = 0; index < 4; index++) begin
          next_lfsr[index] = lfsr_forward(base_lfsr[index], lfsr_taps[index]);
        end
      end
    end else if (step_back) begin
      if (base_chip == '0) begin
        next_chip = base_last;
        next_over = (base_over == '0) ? '0 : base_over - CodeOverW'(1);
        next_lfsr = base_wrap;
      end else begin
        next_chip = base_chip - ChipW'(1);
        for (int index = 0; index < 4; index++) begin
          next_lfsr[index] = lfsr_backward(base_lfsr[index], lfsr_taps[index][LfsrW-1:1]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
      lfsr_ok <= 1'b0;
      prep_seen <= 1'b0;
      prepared <= '0;
      running <= '0;
      prep_position <= '0;
      prep_position_over <= '0;
      chip <= '0;
      over <= '0;
    end else begin
      chip <= next_chip;
      over <= next_over;
      if (prep_valid) begin
        prep_seen <= 1'b1;
        prepared <= prep_code;
        prep_position <= prep_chip;
        prep_position_over <= prep_over;
      end
      if (load) begin
        loaded  <= 1'b1;
        running <= prepared;
        lfsr_ok <= (prep_band == BandE5a) && seek_done;
      end
    end
  end

  // LFSR states move only on an E5a slot
  always_ff @(posedge clk) begin
    if (base_band == BandE5a) begin
      lfsr <= next_lfsr;
      wrap <= base_wrap;
    end
  end

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  logic e1_running;
  logic [2:0] e1_pilot;
  logic [2:0] e1_data;
  logic e1_window_ok;
  logic e1_prep_ready;

  assign e1_running = loaded && (live_band == BandE1);

  kg_code_e1_reader #(
      .ReaderId (ReaderId),
      .ReaderIdW(ReaderIdW)
  ) u_e1_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_slot  (running.code_slot),
      .prep_slot  (prepared.code_slot),
      .running    (e1_running),
      .run_beyond (over != '0),
      .chip       (chip),
      .prep_start (prep_valid && prep_code.band == BandE1),
      .prep_active(prep_seen && prep_band == BandE1),
      .prep_chip  (prep_position),
      .prep_wrap  (prep_over != '0),
      .load       (load),
      .wrap       (wrap_jump),
      .pilot_chips(e1_pilot),
      .data_chips (e1_data),
      .window_ok  (e1_window_ok),
      .prep_ready (e1_prep_ready),
      .rd_valid   (rd_valid),
      .rd_addr    (rd_addr),
      .rd_grant   (rd_grant),
      .rsp_valid  (rsp_valid),
      .rsp_id     (rsp_id),
      .rsp_data   (rsp_data)
  );

  logic sec_chip_now;
  logic sec_ready;

  kg_code_sec #(
      .ReaderId (SecReaderId),
      .ReaderIdW(SecReaderIdW)
  ) u_sec (
      .clk          (clk),
      .rst_n        (rst_n),
      .prep_slot    (prep_code.code_slot),
      .prep_len     (prep_code.sec_len_pilot),
      .refresh      (prep_valid),
      .refresh_index(prep_sec),
      .load         (load),
      .sec_index    (sec_index),
      .sec_chip     (sec_chip_now),
      .sec_ready    (sec_ready),
      .rd_valid     (sec_rd_valid),
      .rd_addr      (sec_rd_addr),
      .rd_grant     (sec_rd_grant),
      .rsp_valid    (sec_rsp_valid),
      .rsp_id       (sec_rsp_id),
      .rsp_data     (sec_rsp_data)
  );

  // E5a window
  logic [2:0] e5_pilot;
  logic [2:0] e5_data;
  logic at_first;
  logic at_last;

  assign at_first = (chip == '0);
  assign at_last  = (chip == E5Last);

  always_comb begin
    e5_pilot[1] = lfsr[PilotA][0] ^ lfsr[PilotB][0];
    e5_data[1]  = lfsr[DataA][0] ^ lfsr[DataB][0];

    if (at_last) begin
      e5_pilot[2] = seeds[PilotA][0] ^ seeds[PilotB][0];
      e5_data[2]  = seeds[DataA][0] ^ seeds[DataB][0];
    end else begin
      e5_pilot[2] = lfsr[PilotA][1] ^ lfsr[PilotB][1];
      e5_data[2]  = lfsr[DataA][1] ^ lfsr[DataB][1];
    end

    if (at_first) begin
      e5_pilot[0] = wrap[PilotA][0] ^ wrap[PilotB][0];
      e5_data[0]  = wrap[DataA][0] ^ wrap[DataB][0];
    end else begin
      e5_pilot[0] = lfsr_back_bit(lfsr[PilotA], taps_a[LfsrW-1:1]) ^
          lfsr_back_bit(lfsr[PilotB], taps_b[LfsrW-1:1]);
      e5_data[0] = lfsr_back_bit(lfsr[DataA], taps_a[LfsrW-1:1]) ^
          lfsr_back_bit(lfsr[DataB], taps_b[LfsrW-1:1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  logic source_ok;

  assign source_ok = (live_band == BandE1) ? e1_window_ok : lfsr_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_chips <= '0;
      data_chips <= '0;
      sec_chip <= 1'b0;
      window_ok <= 1'b0;
      prep_done <= 1'b0;
    end else begin
      pilot_chips <= (live_band == BandE1) ? e1_pilot : e5_pilot;
      data_chips <= (live_band == BandE1) ? e1_data : e5_data;
      sec_chip <= sec_chip_now;
      window_ok <= loaded && source_ok;
      prep_done <= prep_seen && !prep_valid && sec_ready
          && ((prep_band == BandE1) ? e1_prep_ready : seek_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_prep_not_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(prep_valid && load))
  else $error("prep_valid and load in one cycle");

  a_prep_chip_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid |-> prep_chip <= ((prep_code.band == BandE1) ? E1Last : E5Last))
  else $error("prepared chip %0d beyond the code", prep_chip);

  // The chip index before its reduction fits the command's 14 bits
  a_prep_over_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid |-> (ChipW + CodeOverW)'(prep_over) * (ChipW + CodeOverW)'(
      (prep_code.band == BandE1) ? E1CodeLen : E5CodeLen) + (ChipW + CodeOverW)'(prep_chip)
      < (ChipW + CodeOverW)'(1 << ChipW))
  else $error("prepared chip %0d and %0d code lengths beyond 14 bits", prep_chip, prep_over);

  a_load_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> prep_done)
  else $error("load before its preparation completed");

  a_back_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_back && base_band == BandE5a |-> lfsr_taps[PilotA][0] && lfsr_taps[PilotB][0])
  else $error("step back with a tap mask whose bit 0 is clear");

endmodule
