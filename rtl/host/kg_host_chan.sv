// Channel configuration registers. Host writes land in a shadow RAM of eight
// words per channel, and a write to the channel's commit register copies the
// eight words into the active configuration: at once for an inactive channel,
// at the channel's next window verdict for an active one. The active copy and
// the channel's live flags can be read back in a second window. A commit that
// changes a running channel's tap offsets or DLL mode pulses taps_commit in
// the cycle the new configuration appears.
module kg_host_chan
  import kg_pkg::*;
#(
    parameter  int unsigned NumChan  = 64,
    localparam int unsigned CfgWords = 8
) (
    input logic clk,
    input logic rst_n,

    // Register bus, local to the 8 KB channel window
    input  logic                   sel,
    input  logic                   write,
    input  logic [           12:0] addr,
    input  logic [  AxilDataW-1:0] wdata,
    input  logic [AxilDataW/8-1:0] wstrb,
    output logic                   rsp_valid,
    output logic [  AxilDataW-1:0] rsp_data,
    output logic                   rsp_err,

    output kg_chan_cfg_t                 chan_cfg     [NumChan],
    output logic           [NumChan-1:0] taps_commit,
    input  logic           [NumChan-1:0] chan_active,
    input  logic           [   GenW-1:0] chan_gen     [NumChan],
    input  kg_lock_flags_t               lock_flags   [NumChan],
    input  kg_verdict_t                  verdict,
    input  logic                         verdict_valid
);

  localparam int unsigned ChanAddrW = $clog2(NumChan);
  localparam int unsigned RamDepth = NumChan * 8;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam logic [3:0] CommitWord = 4'hF;
  localparam int unsigned WordW = 3;
  localparam int unsigned IndexW = 4;
  localparam int unsigned ViewWords = CfgWords + 2;

  // Shadow words to the read data register, then to the commit capture
  localparam int unsigned ReadLatency = 2;

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StWait,
    StMerge,
    StCommit,
    StApply,
    StHold,
    StView
  } state_e;

  function automatic kg_chan_cfg_t words_to_cfg(input logic [31:0] word[CfgWords]);
    words_to_cfg.band = kg_band_e'(word[0][0]);
    words_to_cfg.code_slot = word[0][12:8];
    words_to_cfg.lfsr_set = word[0][18:16];
    words_to_cfg.partner = word[0][29:24];
    words_to_cfg.seed_pilot_a = word[1][13:0];
    words_to_cfg.seed_pilot_b = word[1][29:16];
    words_to_cfg.seed_data_a = word[2][13:0];
    words_to_cfg.seed_data_b = word[2][29:16];
    words_to_cfg.off_ve = word[3][7:0];
    words_to_cfg.off_e = word[3][15:8];
    words_to_cfg.off_l = word[3][23:16];
    words_to_cfg.off_vl = word[3][31:24];
    words_to_cfg.sec_len_pilot = word[4][6:0];
    words_to_cfg.sec_len_data = word[4][14:8];
    words_to_cfg.band_offset = word[4][31:16];
    words_to_cfg.ti_target = word[5][2:0];
    words_to_cfg.coast_limit = word[5][15:8];
    words_to_cfg.pll_third_order = word[5][16];
    words_to_cfg.dll_second_order = word[5][17];
    words_to_cfg.sync_max_errors = word[5][28:24];
    words_to_cfg.mp_off_e = word[6][7:0];
    words_to_cfg.mp_off_ne = word[6][15:8];
    words_to_cfg.mp_off_nl = word[6][23:16];
    words_to_cfg.mp_off_l = word[6][31:24];
    // The reserved mode 3 runs as standard
    words_to_cfg.dll_mode = (word[7][1:0] == 2'd3) ? DllStandard : kg_dll_mode_e'(word[7][1:0]);
    words_to_cfg.mp_entry_windows = word[7][15:8];
    words_to_cfg.dll_gain = word[7][31:16];
  endfunction

  // What a running slot and its discriminator see of a commit
  typedef struct packed {
    kg_corr_cfg_t corr;
    kg_dll_mode_e dll_mode;
  } taps_view_t;

  function automatic taps_view_t taps_of(input kg_chan_cfg_t cfg);
    taps_of.corr = kg_corr_cfg_of(cfg);
    taps_of.dll_mode = cfg.dll_mode;
  endfunction

  function automatic logic [31:0] cfg_word(input kg_chan_cfg_t cfg, input logic [WordW-1:0] index);
    cfg_word = '0;
    unique case (index)
      3'd0: begin
        cfg_word[0] = cfg.band;
        cfg_word[12:8] = cfg.code_slot;
        cfg_word[18:16] = cfg.lfsr_set;
        cfg_word[29:24] = cfg.partner;
      end
      3'd1: cfg_word = {2'b00, cfg.seed_pilot_b, 2'b00, cfg.seed_pilot_a};
      3'd2: cfg_word = {2'b00, cfg.seed_data_b, 2'b00, cfg.seed_data_a};
      3'd3: cfg_word = {cfg.off_vl, cfg.off_l, cfg.off_e, cfg.off_ve};
      3'd4: cfg_word = {cfg.band_offset, 1'b0, cfg.sec_len_data, 1'b0, cfg.sec_len_pilot};
      3'd5: begin
        cfg_word[2:0] = cfg.ti_target;
        cfg_word[15:8] = cfg.coast_limit;
        cfg_word[16] = cfg.pll_third_order;
        cfg_word[17] = cfg.dll_second_order;
        cfg_word[28:24] = cfg.sync_max_errors;
      end
      3'd6: cfg_word = {cfg.mp_off_l, cfg.mp_off_nl, cfg.mp_off_ne, cfg.mp_off_e};
      3'd7: cfg_word = {cfg.dll_gain, cfg.mp_entry_windows, 6'd0, cfg.dll_mode};
      default: ;
    endcase
  endfunction

  function automatic logic [31:0] status_word(input logic [GenW-1:0] gen, input logic active,
                                              input kg_lock_flags_t flags, input logic second);
    if (second) begin
      status_word = {flags.slip_count, flags.cn0};
    end else begin
      status_word = {
        8'd0,
        gen,
        active,
        4'd0,
        flags.ti_step,
        1'b0,
        flags.sat_seen,
        flags.coast_seen,
        flags.phase_lock,
        flags.synced,
        flags.state
      };
    end
  endfunction

  // A configuration of all ones gives the field bits of each word. Shadow
  // writes keep only those, so reserved bits read as zero in both views.
  localparam kg_chan_cfg_t CfgFields = '1;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] value,
                                        input logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      merge[8*b+:8] = strb[b] ? value[8*b+:8] : old[8*b+:8];
    end
  endfunction

  // Decode
  logic active_view;
  logic [5:0] chan_field;
  logic [3:0] word_field;
  logic chan_present;
  logic [ChanAddrW-1:0] chan;

  assign active_view = addr[12];
  assign chan_field = addr[11:6];
  assign word_field = addr[5:2];
  assign chan_present = (int'(chan_field) < NumChan) && (addr[1:0] == 2'b00);
  assign chan = chan_field[ChanAddrW-1:0];

  // Shadow RAM; words never written read as zero
  logic ram_en;
  logic ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic [31:0] ram_wdata;
  logic [31:0] ram_rdata;
  logic [CfgWords-1:0] written[NumChan];

  kg_ram_sp #(
      .Depth (RamDepth),
      .Width (32),
      .OutReg(1'b1)
  ) u_shadow (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  state_e state;
  logic [ChanAddrW-1:0] op_chan;
  logic [WordW-1:0] op_word;
  logic op_write;
  logic [31:0] op_wdata;
  logic [3:0] op_wstrb;
  logic [IndexW-1:0] commit_index;
  logic [WordW-1:0] capture_index;
  logic [31:0] commit_word[CfgWords];
  logic read_was_written;
  logic [CfgWords-1:0] op_written_q;
  logic [RamAddrW-1:0] ram_addr_q;

  // Active view read. The request registers a one-hot select of channel and
  // word, and the selected word is read through an AND-OR a cycle later.
  // This keeps the 64-channel multiplexer off the bus address, which would
  // otherwise drive a couple of thousand loads, and no select flop drives
  // more than a word.
  logic [NumChan-1:0][ViewWords-1:0] view_select_q;
  logic [31:0] view_data;

  always_comb begin
    view_data = '0;
    for (int c = 0; c < NumChan; c++) begin
      for (int w = 0; w < CfgWords; w++) begin
        view_data |= cfg_word(chan_cfg[c], WordW'(w)) & {32{view_select_q[c][w]}};
      end
      for (int s = 0; s < 2; s++) begin
        view_data |= status_word(chan_gen[c], chan_active[c], lock_flags[c], s[0]) &
            {32{view_select_q[c][CfgWords+s]}};
      end
    end
  end

  // The per-channel writes and selects decode a copy of op_chan, taken a
  // cycle after it, so op_chan itself drives only the RAM address and a few
  // compares. Every state that decodes it is at least two cycles after the
  // access was taken.
  logic [ChanAddrW-1:0] op_chan_copy_q;
  logic [NumChan-1:0] op_select;
  logic op_active;

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      op_select[c] = (op_chan_copy_q == ChanAddrW'(c));
    end
  end

  assign op_active = |(op_select & chan_active);

  // Written flags of the access's channel, for the commit capture, which
  // starts two cycles after the copy is current, and for a shadow read or
  // merge, three cycles after the access was taken
  logic [CfgWords-1:0] op_written;

  always_comb begin
    op_written = '0;
    for (int c = 0; c < NumChan; c++) begin
      op_written |= written[c] & {CfgWords{op_select[c]}};
    end
  end

  assign read_was_written = op_written_q[op_word];

  // One commit of an active channel waits here for the channel's next
  // window verdict. The words stay in commit_word until then.
  logic staged_q;
  logic [ChanAddrW-1:0] staged_chan_q;
  logic boundary_q;
  logic staged_apply;
  logic unused_verdict;

  assign unused_verdict = ^{verdict.gen, verdict.tick, verdict.slip, verdict.good, verdict.slew};

  logic [NumChan-1:0] staged_select_q;
  logic staged_active;

  assign staged_active = |(staged_select_q & chan_active);

  // The decision to apply and its tap change are registered, and the copy
  // follows a cycle later, because chan_active arrives late and the copy
  // loads thousands of flops. commit_word still holds the staged words then:
  // a new commit captures its first word three cycles after it starts.
  logic apply_q;
  logic apply_taps_q;
  logic op_active_q;

  assign staged_apply = staged_q && !apply_q && (boundary_q || !staged_active)
      && (state != StCommit) && (state != StApply);
  assign capture_index = WordW'(commit_index - IndexW'(ReadLatency));

  kg_chan_cfg_t commit_cfg;
  logic staged_taps_change;

  assign commit_cfg = words_to_cfg(commit_word);

  // The staged channel's present taps, read through a one-hot AND-OR and
  // registered, to keep a wide mux off the apply path. A staged commit lands
  // on a verdict at least two cycles after it was staged, and its channel's
  // taps change only by that commit, so the register is current by then.
  taps_view_t staged_taps_read;
  taps_view_t staged_taps_q;

  always_comb begin
    staged_taps_read = '0;
    for (int c = 0; c < NumChan; c++) begin
      staged_taps_read |= taps_of(chan_cfg[c]) & {$bits(taps_view_t) {staged_select_q[c]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_taps_q <= '0;
    end else begin
      staged_taps_q <= staged_taps_read;
    end
  end

  assign staged_taps_change = staged_active && (staged_taps_q != taps_of(commit_cfg));

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = ram_addr_q;
    ram_wdata = '0;
    unique case (state)
      StRead:   ram_en = 1'b1;
      StMerge: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_wdata = merge(read_was_written ? ram_rdata : '0, op_wdata, op_wstrb) &
            cfg_word(CfgFields, op_word);
      end
      StCommit: ram_en = (commit_index < IndexW'(CfgWords));
      default:  ;
    endcase
  end

  // Access sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      op_chan <= '0;
      op_chan_copy_q <= '0;
      op_written_q <= '0;
      ram_addr_q <= '0;
      op_word <= '0;
      op_write <= 1'b0;
      op_wdata <= '0;
      op_wstrb <= '0;
      commit_index <= '0;
      rsp_valid <= 1'b0;
      rsp_data <= '0;
      rsp_err <= 1'b0;
      for (int w = 0; w < CfgWords; w++) begin
        commit_word[w] <= '0;
      end
      for (int c = 0; c < NumChan; c++) begin
        written[c]  <= '0;
        chan_cfg[c] <= '0;
      end
      taps_commit <= '0;
      view_select_q <= '0;
      apply_q <= 1'b0;
      apply_taps_q <= 1'b0;
      op_active_q <= 1'b0;
      staged_q <= 1'b0;
      staged_chan_q <= '0;
      staged_select_q <= '0;
      boundary_q <= 1'b0;
    end else begin
      rsp_valid <= 1'b0;
      rsp_data <= '0;
      rsp_err <= 1'b0;
      taps_commit <= '0;
      op_chan_copy_q <= op_chan;
      op_written_q <= op_written;
      view_select_q <= '0;

      // Staged commit, applied after the channel's next window verdict
      if (staged_q && verdict_valid && verdict.chan == ChanW'(staged_chan_q)) boundary_q <= 1'b1;
      apply_q <= staged_apply;
      apply_taps_q <= staged_taps_change;
      op_active_q <= op_active;
      if (apply_q) begin
        for (int c = 0; c < NumChan; c++) begin
          if (staged_select_q[c]) chan_cfg[c] <= commit_cfg;
        end
        taps_commit <= staged_select_q & {NumChan{apply_taps_q}};
        staged_q <= 1'b0;
        boundary_q <= 1'b0;
      end

      unique case (state)
        StIdle: begin
          if (sel) begin
            op_chan <= chan;
            ram_addr_q <= RamAddrW'({
              chan, (word_field == CommitWord) ? WordW'(0) : word_field[WordW-1:0]
            });
            op_word <= word_field[WordW-1:0];
            op_write <= write;
            op_wdata <= wdata;
            op_wstrb <= wstrb;
            if (!chan_present) begin
              rsp_valid <= 1'b1;
              rsp_err   <= 1'b1;
            end else if (active_view) begin
              // Active view is read only
              rsp_valid <= write || (word_field >= 4'(ViewWords));
              if (write) begin
                rsp_err <= 1'b1;
              end else if (word_field < 4'(ViewWords)) begin
                for (int c = 0; c < NumChan; c++) begin
                  for (int w = 0; w < ViewWords; w++) begin
                    view_select_q[c][w] <= (chan == ChanAddrW'(c)) && (word_field == 4'(w));
                  end
                end
                state <= StView;
              end else begin
                rsp_err <= 1'b1;
              end
            end else if (word_field == CommitWord) begin
              if (write && staged_q && staged_chan_q != chan) begin
                state <= StHold;
              end else if (write) begin
                commit_index <= '0;
                state <= StCommit;
              end else begin
                rsp_valid <= 1'b1;
              end
            end else if (word_field < 4'(CfgWords)) begin
              state <= StRead;
            end else begin
              rsp_valid <= 1'b1;
              rsp_err   <= 1'b1;
            end
          end
        end
        StRead:  state <= StWait;
        StWait: begin
          if (op_write) begin
            state <= StMerge;
          end else begin
            state <= StApply;
          end
        end
        StMerge: begin
          for (int c = 0; c < NumChan; c++) begin
            if (op_select[c]) written[c][op_word] <= 1'b1;
          end
          rsp_valid <= 1'b1;
          state <= StIdle;
        end
        StCommit: begin
          // One word read per cycle, each landing two cycles later behind the
          // RAM's output register
          commit_index <= commit_index + IndexW'(1);
          ram_addr_q   <= RamAddrW'({op_chan, commit_index[WordW-1:0] + WordW'(1)});
          if (commit_index >= IndexW'(ReadLatency)) begin
            commit_word[capture_index] <= op_written_q[capture_index] ? ram_rdata : '0;
          end
          if (commit_index == IndexW'(CfgWords + ReadLatency - 1)) begin
            state <= StApply;
          end
        end
        StHold: begin
          // A second active channel's commit waits for the staged one
          if (!staged_q) begin
            commit_index <= '0;
            ram_addr_q <= RamAddrW'({op_chan, WordW'(0)});
            state <= StCommit;
          end
        end
        StView: begin
          rsp_valid <= 1'b1;
          rsp_data  <= view_data;
          state     <= StIdle;
        end
        StApply: begin
          rsp_valid <= 1'b1;
          if (op_write && op_active_q) begin
            if (!staged_q) boundary_q <= 1'b0;
            staged_q <= 1'b1;
            staged_chan_q <= op_chan;
            staged_select_q <= op_select;
          end else if (op_write) begin
            for (int c = 0; c < NumChan; c++) begin
              if (op_select[c]) chan_cfg[c] <= commit_cfg;
            end
          end else begin
            rsp_data <= read_was_written ? ram_rdata : '0;
          end
          state <= StIdle;
        end
        default: state <= StIdle;
      endcase
    end
  end

  // Assertions
  a_sel_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sel |-> state == StIdle);
  a_staged_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == StApply && op_write && staged_q |-> staged_chan_q == op_chan);
  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == StCommit |-> commit_index <= IndexW'(CfgWords + ReadLatency - 1));
  a_copy_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {StMerge, StApply} |-> op_chan_copy_q == op_chan);
  a_read_written_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {StMerge, StApply} |-> op_written_q == written[op_chan]);
  a_view_one :
  assert property (@(posedge clk) disable iff (!rst_n) state == StView |-> $onehot(view_select_q));
  a_view_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state != StView |-> view_select_q == '0);
  a_written_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == StCommit && commit_index >= IndexW'(ReadLatency) |-> op_written_q == written[op_chan]);
  a_staged_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    staged_q |-> staged_select_q == (NumChan'(1) << staged_chan_q));
  a_taps_commit_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taps_commit));

endmodule
