// ---------------------------------------------------------------------------
// top_reg_reserved: every writable register with reserved bits, written with
// all ones, reads back its fields only, and the acquisition result words read
// their reset value while no result is held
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

// DLL mode 3 of word 7 reads back as 0
function automatic logic [31:0] shadow_readback(input int unsigned word, input logic [31:0] value);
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
  check(KG_ACQ_STATUS_COUNT(data) == 0 && (data & 32'h2) == 0, $sformatf(
        "ACQ_STATUS %h %s: a result is held", data, when));
  for (int k = 0; k < 6; k++) begin
    rd(KG_ACQ_RESULT(k), data);
    check(data == 32'h0, $sformatf(
          "ACQ_RESULT%0d %s with no result held: %h, expected 0", k, when, data));
    note($sformatf("ACQ_RESULT%0d %s: %h", k, when, data));
  end
endtask

task automatic test_reg_reserved();
  logic [31:0] data;
  int unsigned chan = NumChan - 1;

  do_reset(6);
  repeat (20) @(posedge clk);

  // Result words at their reset value
  acq_results_idle("after reset");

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

  // Ring registers of both rings, each ring left disabled
  for (int r = 0; r < 2; r++) begin
    reserved_case($sformatf("RING_CTRL(%0d)", r), KG_RING_CTRL(r), 32'hFFFF_FFFE, 32'h0);
    reserved_case($sformatf("RING_SIZE(%0d)", r), KG_RING_SIZE(r), '1, RingIndexFields);
    reserved_case($sformatf("RING_TAIL(%0d)", r), KG_RING_TAIL(r), '1, RingIndexFields);
    reserved_case($sformatf("RING_COAL_COUNT(%0d)", r), KG_RING_COAL_COUNT(r), '1, RingIndexFields);
    wr(KG_RING_SIZE(r), 32'h0);
    wr(KG_RING_TAIL(r), 32'h0);
    wr(KG_RING_COAL_COUNT(r), 32'h1);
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
    check(data == shadow_readback(w, '1), $sformatf(
          "channel %0d active word %0d after committing all ones: %h, expected %h",
          chan,
          w,
          data,
          shadow_readback(
              w, '1
          )
          ));
    note($sformatf(
         "channel %0d active word %0d: %h, expected %h", chan, w, data, shadow_readback(w, '1)));
  end
  rd(KG_CHAN_STATE(chan), data);
  check((data & ~ChanStateFields) == 0, $sformatf(
        "channel %0d state word %h: reserved bits set", chan, data));
  rd_expect(KG_CHAN_COMMIT(chan), 32'h0);
  for (int w = 0; w < 8; w++) wr(KG_CHAN_SHADOW(chan, w), 32'h0);
  wr(KG_CHAN_COMMIT(chan), 32'h1);

  // The result words still read zero after the job words were written
  acq_results_idle("after the job words were written");
endtask
