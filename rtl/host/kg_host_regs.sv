// Global registers: identification, sticky status and interrupt, unit
// parameter words, event counters and the ring registers. Every access
// answers in the cycle after its request.
module kg_host_regs
  import kg_pkg::*;
#(
    parameter int unsigned NumChan = 64,
    parameter int unsigned NumEngines = 16,
    localparam int unsigned NumEvents = 25,
    localparam int unsigned NumRings = 2
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  logic                   sel,
    input  logic                   write,
    input  logic [           11:0] addr,
    input  logic [  AxilDataW-1:0] wdata,
    input  logic [AxilDataW/8-1:0] wstrb,
    output logic                   rsp_valid,
    output logic [  AxilDataW-1:0] rsp_data,
    output logic                   rsp_err,

    // Parameter words
    output kg_word_t fe_param_e1 [ FeParamWords],
    output kg_word_t fe_param_e5a[ FeParamWords],
    output kg_word_t trk_param   [TrkParamWords],
    output kg_word_t acq_param   [AcqParamWords],
    output kg_word_t meas_param  [MeasParamWords],

    // Observed state
    input logic [  TimeW-1:0] time_now,
    input logic [  TimeW-1:0] pps_stamp,
    input logic [        1:0] pps_phase,
    input logic [NumChan-1:0] chan_active,

    // Events and other status sources
    input logic [NumEvents-1:0] event_bits,
    input logic [ExtEvents-1:0] ext_event_bits,
    input logic                 handover_done,

    // Rings
    output logic        ring_enable    [NumRings],
    output logic [31:0] ring_base      [NumRings],
    output logic [15:0] ring_size      [NumRings],
    output logic [31:0] ring_head_addr [NumRings],
    output logic [15:0] ring_tail      [NumRings],
    output logic [15:0] ring_coal_count[NumRings],
    output logic [31:0] ring_coal_time [NumRings],
    output logic        ring_seq_load  [NumRings],
    output logic [31:0] ring_seq_value,
    input  logic [15:0] ring_head      [NumRings],
    input  logic [31:0] ring_seq       [NumRings],
    input  logic        ring_halted    [NumRings],
    input  logic        ring_running   [NumRings],
    input  logic        ring_busy      [NumRings],
    input  logic [ 1:0] ring_err_resp  [NumRings],
    input  logic        ring_notify    [NumRings],
    input  logic        ring_halt      [NumRings],
    input  logic [ 1:0] ring_drop_full [NumRings],
    input  logic [ 1:0] ring_drop_fifo [NumRings],

    output logic irq
);

  localparam logic [31:0] IdValue = 32'h4B47_4E53;
  localparam logic [31:0] VersionValue = {8'd1, 8'd1, 8'(NumEngines), 8'(NumChan)};

  // Status bit positions above the event bits
  localparam int unsigned StMeasRing = 25;
  localparam int unsigned StPromptRing = 26;
  localparam int unsigned StMeasHalt = 27;
  localparam int unsigned StPromptHalt = 28;
  localparam int unsigned StMeasDrop = 29;
  localparam int unsigned StPromptDrop = 30;
  localparam int unsigned StHandover = 31;

  // Field bits of the front-end words (kg_fe, Parameter words and the notch
  // Control words table)
  localparam kg_word_t FeFields[FeParamWords] = '{
      32'h003F_0F1F,  // control
      32'hFF0F_FFFF,  // AGC
      32'h0F1F_0F03,  // blanking
      32'h0000_FFFF,  // blanking hold
      32'hEF1F_1FF3,  // first notch control
      32'hFFFF_FFFF,  // first notch start frequency
      32'hEF1F_1FF3,  // second notch control
      32'hFFFF_FFFF  // second notch start frequency
  };

  // Field bits of the tracking words (kg_lock, Parameters table). Words 8 to
  // 15 have no fields.
  localparam kg_word_t TrkFields[TrkParamWords] = '{
      32'h0000_FFFF,  // C/N0 lock
      32'hFF7F_FFFF,  // PLI, averaging and lock windows
      32'hFFFF_FFFF,  // slip and jump phases
      32'h0FFF_FFFF,  // coast, pull-in and side peak
      32'hFFFF_FFFF,  // step-up, stress and fade
      32'hFFFF_FFFF,  // stress phase, retry and FLL lock
      32'h3FFF_FFFF,  // aided job
      32'hFFFF_FFFF,  // quiet and FLL SNR
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  // Field bits of the acquisition words (kg_acq, Parameters table)
  localparam kg_word_t AcqFields[AcqParamWords] = '{
      32'h3F3F_3F3F,  // power shifts
      32'hFFFF_FFFF,  // nominal code rate
      32'h000F_FFFF,  // cold batches and tolerance
      32'h0000_00FF,  // sample delay
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  // Field bits of the measurement words (kg_meas, Parameter words table)
  localparam kg_word_t MeasFields[MeasParamWords] = '{
      32'h0000_0003,  // grid enable and PPS alignment
      32'h00FF_FFFF,  // offset
      32'h0000_001F,  // hold
      32'h0000_0000
  };

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] value,
                                        input logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      merge[8*b+:8] = strb[b] ? value[8*b+:8] : old[8*b+:8];
    end
  endfunction

  logic [31:0] control;
  logic [31:0] status;
  logic [31:0] irq_enable;
  logic [31:0] time_high;
  logic [31:0] counter[NumEvents];
  logic [ExtEvents-1:0] status_ext;
  logic [ExtEvents-1:0] irq_enable_ext;
  logic [31:0] ext_counter[ExtEvents];
  logic [31:0] drop_full_count[NumRings];
  logic [31:0] drop_fifo_count[NumRings];

  logic wr;
  logic rd;
  assign wr = sel && write;
  assign rd = sel && !write;

  // Events come from other units through logic of their own, so they are
  // registered before they set status bits and count
  logic [NumEvents-1:0] event_q;
  logic [ExtEvents-1:0] ext_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
      ext_event_q <= '0;
    end else begin
      event_q <= event_bits;
      ext_event_q <= ext_event_bits;
    end
  end

  // Sticky status sources
  logic [31:0] status_set;

  always_comb begin
    status_set = '0;
    status_set[NumEvents-1:0] = event_q;
    status_set[StMeasRing] = ring_notify[0];
    status_set[StPromptRing] = ring_notify[1];
    status_set[StMeasHalt] = ring_halt[0];
    status_set[StPromptHalt] = ring_halt[1];
    status_set[StMeasDrop] = (ring_drop_full[0] != '0) || (ring_drop_fifo[0] != '0);
    status_set[StPromptDrop] = (ring_drop_full[1] != '0) || (ring_drop_fifo[1] != '0);
    status_set[StHandover] = handover_done;
  end

  // A sequence number write takes effect for the ring's next record
  always_comb begin
    ring_seq_value = wdata;
    for (int r = 0; r < NumRings; r++) begin
      ring_seq_load[r] = wr && (addr == 12'(12'h41C + 12'h40 * r)) && (wstrb == 4'hF);
    end
  end

  // Register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control <= '0;
      status <= '0;
      irq_enable <= '0;
      status_ext <= '0;
      irq_enable_ext <= '0;
      for (int r = 0; r < NumRings; r++) begin
        ring_enable[r] <= 1'b0;
        ring_base[r] <= '0;
        ring_size[r] <= '0;
        ring_head_addr[r] <= '0;
        ring_tail[r] <= '0;
        ring_coal_count[r] <= 16'd1;
        ring_coal_time[r] <= '0;
      end
    end else begin
      logic [31:0] clear;
      logic [ExtEvents-1:0] clear_ext;
      clear = '0;
      clear_ext = '0;
      if (wr) begin
        unique casez (addr)
          12'h008: control <= merge(control, wdata, wstrb) & 32'h1;
          12'h00C: clear = merge('0, wdata, wstrb);
          12'h010: irq_enable <= merge(irq_enable, wdata, wstrb);
          12'h040: clear_ext = ExtEvents'(merge('0, wdata, wstrb));
          12'h044: irq_enable_ext <= ExtEvents'(merge(32'(irq_enable_ext), wdata, wstrb));
          default: ;
        endcase
        for (int r = 0; r < NumRings; r++) begin
          if (addr[11:6] == 6'(16 + r)) begin
            unique case (addr[5:0])
              6'h00: begin
                ring_enable[r] <= wstrb[0] ? wdata[0] : ring_enable[r];
                if (wstrb[0] && wdata[0] && !ring_enable[r]) begin
                  ring_tail[r] <= '0;
                end
              end
              6'h04:   ring_base[r] <= merge(ring_base[r], wdata, wstrb);
              6'h08:   ring_size[r] <= 16'(merge(32'(ring_size[r]), wdata, wstrb));
              6'h0C:   ring_head_addr[r] <= merge(ring_head_addr[r], wdata, wstrb);
              6'h10:   ring_tail[r] <= 16'(merge(32'(ring_tail[r]), wdata, wstrb));
              6'h28:   ring_coal_count[r] <= 16'(merge(32'(ring_coal_count[r]), wdata, wstrb));
              6'h2C:   ring_coal_time[r] <= merge(ring_coal_time[r], wdata, wstrb);
              default: ;
            endcase
          end
        end
      end
      status <= (status & ~clear) | status_set;
      status_ext <= (status_ext & ~clear_ext) | ext_event_q;
    end
  end

  // Parameter words keep only their field bits, so reserved bits read as
  // zero. The mask is applied at the write to keep logic off the read path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < FeParamWords; i++) begin
        fe_param_e1[i]  <= '0;
        fe_param_e5a[i] <= '0;
      end
      for (int i = 0; i < TrkParamWords; i++) begin
        trk_param[i] <= '0;
      end
      for (int i = 0; i < AcqParamWords; i++) begin
        acq_param[i] <= '0;
      end
      for (int i = 0; i < MeasParamWords; i++) begin
        meas_param[i] <= '0;
      end
    end else if (wr) begin
      for (int i = 0; i < FeParamWords; i++) begin
        if (addr == 12'(12'h100 + 4 * i)) begin
          fe_param_e1[i] <= merge(fe_param_e1[i], wdata, wstrb) & FeFields[i];
        end
        if (addr == 12'(12'h120 + 4 * i)) begin
          fe_param_e5a[i] <= merge(fe_param_e5a[i], wdata, wstrb) & FeFields[i];
        end
      end
      for (int i = 0; i < TrkParamWords; i++) begin
        if (addr == 12'(12'h140 + 4 * i)) begin
          trk_param[i] <= merge(trk_param[i], wdata, wstrb) & TrkFields[i];
        end
      end
      for (int i = 0; i < AcqParamWords; i++) begin
        if (addr == 12'(12'h180 + 4 * i)) begin
          acq_param[i] <= merge(acq_param[i], wdata, wstrb) & AcqFields[i];
        end
      end
      for (int i = 0; i < MeasParamWords; i++) begin
        if (addr == 12'(12'h1A0 + 4 * i)) begin
          meas_param[i] <= merge(meas_param[i], wdata, wstrb) & MeasFields[i];
        end
      end
    end
  end

  // Event and drop counters, cleared by any write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumEvents; i++) begin
        counter[i] <= '0;
      end
      for (int i = 0; i < ExtEvents; i++) begin
        ext_counter[i] <= '0;
      end
      for (int r = 0; r < NumRings; r++) begin
        drop_full_count[r] <= '0;
        drop_fifo_count[r] <= '0;
      end
    end else begin
      for (int i = 0; i < NumEvents; i++) begin
        if (wr && (addr == 12'(12'h200 + 4 * i))) begin
          counter[i] <= '0;
        end else if (event_q[i]) begin
          counter[i] <= counter[i] + 32'd1;
        end
      end
      for (int i = 0; i < ExtEvents; i++) begin
        if (wr && (addr == 12'(12'h280 + 4 * i))) begin
          ext_counter[i] <= '0;
        end else if (ext_event_q[i]) begin
          ext_counter[i] <= ext_counter[i] + 32'd1;
        end
      end
      for (int r = 0; r < NumRings; r++) begin
        if (wr && (addr == 12'(12'h420 + 12'h40 * r))) begin
          drop_full_count[r] <= '0;
        end else begin
          drop_full_count[r] <= drop_full_count[r] + 32'(ring_drop_full[r]);
        end
        if (wr && (addr == 12'(12'h424 + 12'h40 * r))) begin
          drop_fifo_count[r] <= '0;
        end else begin
          drop_fifo_count[r] <= drop_fifo_count[r] + 32'(ring_drop_fifo[r]);
        end
      end
    end
  end

  // Decode
  logic [31:0] read_value;
  logic mapped;
  logic [63:0] active_wide;

  assign active_wide = 64'(chan_active);

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    unique casez (addr)
      12'h000: read_value = IdValue;
      12'h004: read_value = VersionValue;
      12'h008: read_value = control;
      12'h00C: read_value = status;
      12'h010: read_value = irq_enable;
      12'h014: read_value = status & irq_enable;
      12'h040: read_value = 32'(status_ext);
      12'h044: read_value = 32'(irq_enable_ext);
      12'h048: read_value = 32'(status_ext & irq_enable_ext);
      12'h018: read_value = time_now[31:0];
      12'h01C: read_value = time_high;
      12'h020: read_value = pps_stamp[31:0];
      12'h024: read_value = pps_stamp[63:32];
      12'h028: read_value = 32'(pps_phase);
      12'h030: read_value = active_wide[31:0];
      12'h034: read_value = active_wide[63:32];
      12'b0001_000?_??00: read_value = fe_param_e1[addr[4:2]];
      12'b0001_001?_??00: read_value = fe_param_e5a[addr[4:2]];
      12'b0001_01??_??00: read_value = trk_param[addr[5:2]];
      12'b0001_100?_??00: read_value = acq_param[addr[4:2]];
      12'b0001_1010_??00: read_value = meas_param[addr[3:2]];
      default: mapped = 1'b0;
    endcase
    if (addr[11:7] == 5'b0010_0) begin
      mapped = (addr[1:0] == 2'b00) && (int'(addr[6:2]) < NumEvents);
      read_value = mapped ? counter[addr[6:2]] : '0;
    end
    if (addr[11:5] == 7'b0010_100) begin
      mapped = (addr[1:0] == 2'b00) && (int'(addr[4:2]) < ExtEvents);
      read_value = mapped ? ext_counter[addr[4:2]] : '0;
    end
    for (int r = 0; r < NumRings; r++) begin
      if (addr[11:6] == 6'(16 + r)) begin
        mapped = 1'b1;
        unique case (addr[5:0])
          6'h00: read_value = 32'(ring_enable[r]);
          6'h04: read_value = ring_base[r];
          6'h08: read_value = 32'(ring_size[r]);
          6'h0C: read_value = ring_head_addr[r];
          6'h10: read_value = 32'(ring_tail[r]);
          6'h14: read_value = 32'(ring_head[r]);
          6'h18:
          read_value = {27'd0, ring_busy[r], ring_err_resp[r], ring_running[r], ring_halted[r]};
          6'h1C: read_value = ring_seq[r];
          6'h20: read_value = drop_full_count[r];
          6'h24: read_value = drop_fifo_count[r];
          6'h28: read_value = 32'(ring_coal_count[r]);
          6'h2C: read_value = ring_coal_time[r];
          default: mapped = 1'b0;
        endcase
      end
    end
  end

  // Response and the latched upper time word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_data <= '0;
      rsp_err <= 1'b0;
      time_high <= '0;
      irq <= 1'b0;
    end else begin
      rsp_valid <= sel;
      rsp_err   <= sel && !mapped;
      rsp_data  <= (rd && mapped) ? read_value : '0;
      if (rd && (addr == 12'h018)) begin
        time_high <= time_now[63:32];
      end
      irq <= control[0] && (((status & irq_enable) != '0) || ((status_ext & irq_enable_ext) != '0));
    end
  end

  // Assertions
  a_rsp_follows_sel :
  assert property (@(posedge clk) disable iff (!rst_n) sel |=> rsp_valid);
  a_irq_from_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq |-> $past(
      control[0] && (((status & irq_enable) != '0) || ((status_ext & irq_enable_ext) != '0))
  ));

endmodule
