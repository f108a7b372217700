// ---------------------------------------------------------------------------
// top_reg_reserved: every writable register with reserved bits, written with
// all ones, reads back its fields only, and the acquisition result words read
// zero whenever no result is held, after reset and after a real result has
// been popped
// ---------------------------------------------------------------------------

// Fields of the register map, one mask per word
localparam logic [31:0] AcqJob0Fields = 32'h1FFF_FFFF;
localparam logic [31:0] AcqJob1Fields = 32'hFFF3_3FFF;
localparam logic [31:0] AcqJob3Fields = 32'h0000_FFFF;
localparam logic [31:0] CodePosFields = 32'h007F_3FFF;
localparam logic [31:0] CodePeriodFields = 32'h0000_FFFF;
localparam logic [31:0] ControlFields = 32'h0000_0001;
localparam logic [31:0] IrqEnableExtFields = 32'h0000_00FF;
localparam logic [31:0] RingCtrlFields = 32'h0000_0001;
localparam logic [31:0] RingIndexFields = 32'h0000_FFFF;
localparam logic [31:0] ChanStateFields = 32'h00FF_877F;
localparam logic [31:0] AcqStatusFields = 32'hFFFF_0F03;
localparam logic [31:0] AcqResult0Fields = 32'hFFFF_3F03;
localparam logic [31:0] AcqResult1Fields = 32'h0000_3FFF;
localparam logic [31:0] AcqResult3Fields = 32'h00FF_FFFF;
localparam logic [31:0] ShadowFields[8] = '{
    32'h3F07_1F01,
    32'h3FFF_3FFF,
    32'h3FFF_3FFF,
    32'hFFFF_FFFF,
    32'hFFFF_7F7F,
    32'h1F03_FF07,
    32'hFFFF_FFFF,
    32'hFFFF_FF03
};

// Fields of the parameter words at 0x100 to 0x1AC, indexed by word from
// 0x100. Unlisted bits and the words a document calls reserved are zero.
localparam int unsigned ParamWords = 44;
localparam logic [31:0] ParamFields[ParamWords] = '{
    // FE_PARAM_E1, kg_fe: Parameter words (word 0 control, word 1 AGC, word 2
    // blanking, word 3 blanking hold) and Notch filters, Control words (words
    // 4 and 6 control, words 5 and 7 the 32-bit start word w)
    32'h003F_0F1F,
    32'hFF0F_FFFF,
    32'h0F1F_0F03,
    32'h0000_FFFF,
    32'hEF1F_1FF3,
    32'hFFFF_FFFF,
    32'hEF1F_1FF3,
    32'hFFFF_FFFF,
    // FE_PARAM_E5A, the same tables
    32'h003F_0F1F,
    32'hFF0F_FFFF,
    32'h0F1F_0F03,
    32'h0000_FFFF,
    32'hEF1F_1FF3,
    32'hFFFF_FFFF,
    32'hEF1F_1FF3,
    32'hFFFF_FFFF,
    // TRK_PARAM, kg_lock: Parameters (words 8 to 15 reserved). Word 2 keeps
    // slip_phase in 15:0, which the table lists although it is not used.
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
    32'h0,
    // ACQ_PARAM, kg_acq: Parameters (words 4 to 7 reserved)
    32'h3F3F_3F3F,
    32'hFFFF_FFFF,
    32'h000F_FFFF,
    32'h0000_00FF,
    32'h0,
    32'h0,
    32'h0,
    32'h0,
    // MEAS_PARAM, kg_meas: Parameter words (word 3 reserved)
    32'h0000_0003,
    32'h00FF_FFFF,
    32'h0000_001F,
    32'h0
};

// Groups of parameter words: first word from 0x100 and word count
localparam int unsigned ParamGroups = 5;
localparam int unsigned ParamGroupFirst[ParamGroups] = '{0, 8, 16, 32, 40};
localparam int unsigned ParamGroupWords[ParamGroups] = '{8, 8, 16, 8, 4};

function automatic string param_group_name(input int unsigned group);
  case (group)
    0: return "FE_PARAM_E1";
    1: return "FE_PARAM_E5A";
    2: return "TRK_PARAM";
    3: return "ACQ_PARAM";
    default: return "MEAS_PARAM";
  endcase
endfunction

function automatic logic [31:0] param_addr(input int unsigned word);
  return KG_FE_PARAM_E1(0) + 32'(4 * word);
endfunction

function automatic logic [31:0] shadow_readback(input int unsigned word, input logic [31:0] value);
  return value & ShadowFields[word];
endfunction

// DLL mode 3 of word 7 reads as 0 in the active block
function automatic logic [31:0] active_readback(input int unsigned word, input logic [31:0] value);
  logic [31:0] masked = value & ShadowFields[word];
  if (word == 7 && masked[1:0] == 2'd3) masked[1:0] = 2'd0;
  return masked;
endfunction

// Writes a value, reads the word back and compares it with the value under
// the word's fields
task automatic reserved_case(input string name, input logic [31:0] addr, input logic [31:0] value,
                             input logic [31:0] expect_value);
  logic [31:0] data;
  wr(addr, value);
  rd(addr, data);
  check(data == expect_value, $sformatf(
        "%s (%h): wrote %h, read %h, expected %h", name, addr, value, data, expect_value));
  note($sformatf("%s: wrote %h, read %h, expected %h", name, value, data, expect_value));
endtask

task automatic acq_results_idle(input string when);
  logic [31:0] data;
  rd(KG_ACQ_STATUS, data);
  check((data & ~AcqStatusFields) == 0, $sformatf("ACQ_STATUS %h %s: reserved bits set", data, when
        ));
  check(KG_ACQ_STATUS_COUNT(data) == 0 && (data & KG_ACQ_STATUS_RESULT) == 0, $sformatf(
        "ACQ_STATUS %h %s: a result is held", data, when));
  for (int k = 0; k < 6; k++) begin
    rd(KG_ACQ_RESULT(k), data);
    check(data == 32'h0, $sformatf(
          "ACQ_RESULT%0d %s with no result held: %h, expected 0", k, when, data));
    note($sformatf("ACQ_RESULT%0d %s: %h", k, when, data));
  end
endtask

// All ones into every word of a group, the highest word first so that the
// grid's OFFSET is in place before GRID_EN, then every word read back. The
// old values go back afterwards, word 0 first.
task automatic param_group_case(input int unsigned group);
  logic [31:0] saved[16], data;
  int unsigned first = ParamGroupFirst[group];
  int unsigned words = ParamGroupWords[group];
  for (int w = 0; w < int'(words); w++) rd(param_addr(first + w), saved[w]);
  for (int w = int'(words) - 1; w >= 0; w--) wr(param_addr(first + w), '1);
  for (int w = 0; w < int'(words); w++) begin
    logic [31:0] fields = ParamFields[first+w];
    rd(param_addr(first + w), data);
    check(data == fields, $sformatf(
          "%s word %0d (%h): wrote ffffffff, read %h, expected %h (reserved bits read back %h, field bits missing %h)",
          param_group_name(
              group
          ),
          w,
          param_addr(
              first + w
          ),
          data,
          fields,
          data & ~fields,
          fields & ~data
          ));
    note($sformatf("%s word %0d: read %h, expected %h", param_group_name(group), w, data, fields));
  end
  for (int w = 0; w < int'(words); w++) wr(param_addr(first + w), saved[w]);
  for (int w = 0; w < int'(words); w++) rd_expect(param_addr(first + w), saved[w]);
endtask

// One short aided search on noise: 1 ms, one round, no verification dwell and
// a threshold of a quarter of the map mean, so the window's first cell is
// detected. The six result words are checked while the result is held, and
// must read zero once it is popped.
localparam logic [7:0] ResultJobId = 8'h5C;
localparam logic [7:0] ResultJobGen = 8'hA5;
localparam int unsigned ResultJobHalf = 1234;
localparam logic [31:0] ResultJobRate = 32'd178_957;  // 1 kHz
localparam logic [15:0] ResultJobMult = 16'h0040;

task automatic acq_result_popped();
  logic [31:0] status, result[6];
  logic refused, held;
  longint unsigned t_submit, t_seen;
  int unsigned chan = NumChan - 1;
  int unsigned offset;

  acq_params(16'd0);
  acq_stage(acq_job0(ResultJobId, 1'b1, 1'b0, chan, ResultJobGen, 9), acq_job1(
            ResultJobHalf, 1, 1, 0, 0), ResultJobRate, ResultJobMult);
  read_time(t_submit);
  acq_submit(refused);
  check(!refused, "aided job refused");
  acq_wait_result(tb_time + 4 * 24_000, held);
  read_time(t_seen);
  check(held, "no acquisition result within 4 ms of the submit");
  if (!held) return;

  // The held result, against the job and the register map's fields
  rd(KG_ACQ_STATUS, status);
  check(KG_ACQ_STATUS_COUNT(status) == 1 && KG_ACQ_STATUS_DROPS(status) == 0, $sformatf(
        "ACQ_STATUS %h with one result held", status));
  for (int k = 0; k < 6; k++) rd(KG_ACQ_RESULT(k), result[k]);
  note($sformatf(
       "held result: %h %h %h %h %h %h",
       result[0],
       result[1],
       result[2],
       result[3],
       result[4],
       result[5]
       ));
  check(KG_ACQ_RES_ID(result[0]) == 32'(ResultJobId) && KG_ACQ_RES_GEN(result[0]
        ) == 32'(ResultJobGen) && KG_ACQ_RES_CHAN(result[0]
        ) == chan && (result[0] & ~AcqResult0Fields) == 0, $sformatf(
        "ACQ_RESULT0 %h: id, generation, channel or reserved bits", result[0]));
  check(
      detected_verified(result[0]), $sformatf(
      "ACQ_RESULT0 %h: not detected and verified at a threshold of a quarter of the mean", result[0]
      ));
  offset = (KG_ACQ_RES_HALF_CHIP(result[1]) + 8184 + 6 - ResultJobHalf) % 8184;
  check((result[1] & ~AcqResult1Fields) == 0 && offset < 12, $sformatf(
        "ACQ_RESULT1 %h: outside the aided window around %0d", result[1], ResultJobHalf));
  check(result[2] == ResultJobRate, $sformatf(
        "ACQ_RESULT2 %h: expected the job's rate %h", result[2], ResultJobRate));
  check((result[3] & ~AcqResult3Fields) == 0 && result[4] != 0 && result[3] > result[4], $sformatf(
        "ACQ_RESULT3 %h and ACQ_RESULT4 %h: peak and threshold", result[3], result[4]));
  check(result[5] >= 32'(t_submit) && result[5] <= 32'(t_seen), $sformatf(
        "ACQ_RESULT5 %0d outside ticks %0d to %0d", result[5], t_submit, t_seen));

  // Popped: nothing held, every word zero
  wr(KG_ACQ_POP, 32'h1);
  acq_results_idle("after the pop");
endtask

task automatic test_reg_reserved();
  logic [31:0] data;
  int unsigned chan = NumChan - 1;

  load_setup({out_dir, "/setup.txt"});
  do_reset(6);
  repeat (20) @(posedge clk);

  // Result words at their reset value
  acq_results_idle("after reset");

  // Noise at both ADCs, and slot 9's code for the search at the end
  start_adc(out_dir);
  load_code_memory(1'b0);

  // Acquisition job and NCO staging words
  reserved_case("ACQ_JOB0", KG_ACQ_JOB(0), '1, AcqJob0Fields);
  reserved_case("ACQ_JOB1", KG_ACQ_JOB(1), '1, AcqJob1Fields);
  reserved_case("ACQ_JOB2", KG_ACQ_JOB(2), '1, '1);
  reserved_case("ACQ_JOB3", KG_ACQ_JOB(3), '1, AcqJob3Fields);
  reserved_case("CMD_CODE_POS", KG_CMD_CODE_POS, '1, CodePosFields);
  reserved_case("CMD_CODE_PERIOD", KG_CMD_CODE_PERIOD, '1, CodePeriodFields);

  // Global control and the extended interrupt enables, cleared again at once
  reserved_case("IRQ_ENABLE_EXT", KG_IRQ_ENABLE_EXT, '1, IrqEnableExtFields);
  wr(KG_IRQ_ENABLE_EXT, 32'h0);
  reserved_case("CONTROL", KG_CONTROL, '1, ControlFields);
  wr(KG_CONTROL, 32'h0);

  // Ring registers of both rings, each ring left disabled. The address
  // registers keep their low bits.
  for (int r = 0; r < 2; r++) begin
    reserved_case($sformatf("RING_CTRL(%0d)", r), KG_RING_CTRL(r), 32'hFFFF_FFFE, 32'h0);
    reserved_case($sformatf("RING_SIZE(%0d)", r), KG_RING_SIZE(r), '1, RingIndexFields);
    reserved_case($sformatf("RING_TAIL(%0d)", r), KG_RING_TAIL(r), '1, RingIndexFields);
    reserved_case($sformatf("RING_COAL_COUNT(%0d)", r), KG_RING_COAL_COUNT(r), '1, RingIndexFields);
    reserved_case($sformatf("RING_BASE(%0d)", r), KG_RING_BASE(r), '1, '1);
    reserved_case($sformatf("RING_BASE(%0d), low bits", r), KG_RING_BASE(r), 32'h0000_003F,
                  32'h0000_003F);
    reserved_case($sformatf("RING_HEAD_ADDR(%0d)", r), KG_RING_HEAD_ADDR(r), '1, '1);
    reserved_case($sformatf("RING_HEAD_ADDR(%0d), low bits", r), KG_RING_HEAD_ADDR(r),
                  32'h0000_0007, 32'h0000_0007);
    wr(KG_RING_SIZE(r), 32'h0);
    wr(KG_RING_TAIL(r), 32'h0);
    wr(KG_RING_COAL_COUNT(r), 32'h1);
    wr(KG_RING_BASE(r), 32'h0);
    wr(KG_RING_HEAD_ADDR(r), 32'h0);
  end

  // A channel's eight shadow words, then the same words in the active view
  // of the idle channel after a commit
  for (int w = 0; w < 8; w++)
    reserved_case($sformatf("channel %0d shadow word %0d", chan, w), KG_CHAN_SHADOW(chan, w), '1,
                  shadow_readback(w, '1));
  reserved_case($sformatf("channel %0d shadow word 7, DLL mode 2", chan), KG_CHAN_SHADOW(chan, 7),
                32'hFFFF_FFFE, shadow_readback(7, 32'hFFFF_FFFE));
  wr(KG_CHAN_SHADOW(chan, 7), '1);
  wr(KG_CHAN_COMMIT(chan), '1);
  repeat (64) @(posedge clk);
  for (int w = 0; w < 8; w++) begin
    rd(KG_CHAN_ACTIVE(chan, w), data);
    check(data == active_readback(w, '1), $sformatf(
          "channel %0d active word %0d after committing all ones: %h, expected %h",
          chan,
          w,
          data,
          active_readback(
              w, '1
          )
          ));
    note($sformatf(
         "channel %0d active word %0d: %h, expected %h", chan, w, data, active_readback(w, '1)));
  end
  rd(KG_CHAN_STATE(chan), data);
  check((data & ~ChanStateFields) == 0, $sformatf(
        "channel %0d state word %h: reserved bits set", chan, data));
  rd_expect(KG_CHAN_COMMIT(chan), 32'h0);
  for (int w = 0; w < 8; w++) wr(KG_CHAN_SHADOW(chan, w), 32'h0);
  wr(KG_CHAN_COMMIT(chan), 32'h1);

  // Parameter words of every unit, restored after each group
  for (int g = 0; g < int'(ParamGroups); g++) param_group_case(g);

  // The result words still read zero after the job words were written
  acq_results_idle("after the job words were written");

  // A real result, held and popped
  acq_result_popped();
endtask
