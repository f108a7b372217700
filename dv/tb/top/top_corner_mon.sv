// Corner cases of the requirements, counted inside kg_top
module top_corner_mon
  import kg_pkg::*;
#(
    parameter int unsigned NumEngines = 2,
    localparam int unsigned NumChan = NumEngines * SlotsPerEngine
);

  logic clk;
  logic rst_n;

  assign clk   = tb_top.dut.clk;
  assign rst_n = tb_top.dut.rst_sync_n;

  // Per-slot events of this cycle
  logic [NumChan-1:0] cmd_first;
  logic [NumChan-1:0] cmd_last;
  logic [NumChan-1:0] rate_zero;
  logic [NumChan-1:0] blank_dump;
  logic [NumChan-1:0] dump_write;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    for (genvar s = 0; s < SlotsPerEngine; s++) begin : g_slot
      localparam int unsigned Chan = e * SlotsPerEngine + s;

      // The engine's NCO datapath works on this slot in c1 and c4 when the
      // stage holds it
      logic in_c1;
      logic in_c4;

      assign in_c1 = tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.stage[1]
          && (tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.slot1 == 2'(s));
      assign in_c4 = tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.stage[4]
          && (tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.slot4 == 2'(s));

      // NCO write on the first or the last sample of an epoch. In c1 the
      // epoch flag still holds the previous sample's crossing, and the
      // sample's own crossing is decided in c4.
      logic applied;
      logic applied_q;
      logic rate_cross_q;
      logic blanked_dump_q;

      assign applied = in_c1
          && (tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.dec_rate
          || tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.dec_slew
          || tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.dec_load);

      assign cmd_first[Chan] = applied && tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.epoch_end[s];

      assign cmd_last[Chan] = applied_q && in_c4
          && tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.u_active[s]
          && tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.epoch_next;

      // Carrier rate command that crosses or reaches zero, counted at the
      // slot's next dump
      logic signed [RateW-1:0] rate_old;
      logic signed [RateW-1:0] rate_new;
      logic rate_cross;

      assign rate_old = tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.u_q[s].carr_rate;
      assign rate_new = tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.rate_q[s].carr_rate;
      assign rate_cross = in_c1
          && tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.dec_rate
          && !tb_top.dut.u_corr.g_engine[e].u_engine.u_nco.dec_load
          && (rate_old != '0) && ((rate_new == '0) || (rate_new[RateW-1] != rate_old[RateW-1]));

      assign dump_write[Chan] = tb_top.dut.u_corr.g_engine[e].u_engine.hold_write[s];
      assign rate_zero[Chan] = rate_cross_q && dump_write[Chan];

      // Blanked last sample of a dump followed by a blanked first sample
      logic acc_here;
      logic acc_blank;
      logic acc_dump;

      assign acc_here = tb_top.dut.u_corr.g_engine[e].u_engine.prod_valid
          && (tb_top.dut.u_corr.g_engine[e].u_engine.prod_q.slot == 2'(s));
      assign acc_blank = tb_top.dut.u_corr.g_engine[e].u_engine.prod_q.blank;
      assign acc_dump = tb_top.dut.u_corr.g_engine[e].u_engine.dump_now;
      assign blank_dump[Chan] = acc_here && blanked_dump_q && acc_blank;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          applied_q <= 1'b0;
          rate_cross_q <= 1'b0;
          blanked_dump_q <= 1'b0;
        end else begin
          if (applied) applied_q <= 1'b1;
          else if (in_c4) applied_q <= 1'b0;

          if (rate_cross) rate_cross_q <= 1'b1;
          else if (dump_write[Chan]) rate_cross_q <= 1'b0;

          if (acc_here) blanked_dump_q <= acc_dump && acc_blank;
        end
      end
    end
  end

  // Every channel dumping within one tick, so within four cycles
  logic [NumChan-1:0] write_q[3];
  logic [NumChan-1:0] tick_writes;
  logic all_dump;
  logic all_dump_q;

  assign tick_writes = dump_write | write_q[0] | write_q[1] | write_q[2];
  assign all_dump = &tick_writes;

  // Handover load whose target lies in another secondary period than its
  // source's probe
  logic handover_wrap;

  assign handover_wrap = tb_top.dut.u_handover.cmd_valid && tb_top.dut.u_handover.cmd_ready
      && (tb_top.dut.u_handover.cmd.op == CmdLoad)
      && (tb_top.dut.u_handover.cmd.nco.code_period
      != tb_top.dut.u_handover.source_q.nco.code_period);

  longint unsigned nco_epoch = 0;
  longint unsigned sec_handover = 0;
  longint unsigned doppler_zero = 0;
  longint unsigned blank_straddle = 0;
  longint unsigned all_slots_dump = 0;

  // Counters live through resets, so a scenario of several runs sums them
  always @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '{default: '0};
      all_dump_q <= 1'b0;
    end else begin
      write_q <= '{dump_write, write_q[0], write_q[1]};
      all_dump_q <= all_dump;
      nco_epoch <= nco_epoch + longint'($countones(cmd_first)) + longint'($countones(cmd_last));
      doppler_zero <= doppler_zero + longint'($countones(rate_zero));
      blank_straddle <= blank_straddle + longint'($countones(blank_dump));
      if (all_dump && !all_dump_q) all_slots_dump <= all_slots_dump + 1;
      if (handover_wrap) sec_handover <= sec_handover + 1;
    end
  end

  // Coverage bins of the five cases
  c_nco_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) |{cmd_first, cmd_last});
  c_sec_handover :
  cover property (@(posedge clk) disable iff (!rst_n) handover_wrap);
  c_doppler_zero :
  cover property (@(posedge clk) disable iff (!rst_n) |rate_zero);
  c_blank_straddle :
  cover property (@(posedge clk) disable iff (!rst_n) |blank_dump);
  c_all_slots_dump :
  cover property (@(posedge clk) disable iff (!rst_n) all_dump && !all_dump_q);

  function automatic longint unsigned count(input string name);
    case (name)
      "nco_epoch": return nco_epoch;
      "sec_handover": return sec_handover;
      "doppler_zero": return doppler_zero;
      "blank_straddle": return blank_straddle;
      "all_slots_dump": return all_slots_dump;
      default: return 0;
    endcase
  endfunction

  // Prints the count of a case and tells whether it occurred
  function automatic logic seen(input string name);
    $display("corner %s: %0d", name, count(name));
    return count(name) != 0;
  endfunction

  final
    $display(
        "corner cases: nco_epoch %0d, sec_handover %0d, doppler_zero %0d, blank_straddle %0d, all_slots_dump %0d",
        nco_epoch,
        sec_handover,
        doppler_zero,
        blank_straddle,
        all_slots_dump
    );

endmodule
