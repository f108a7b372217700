// Host commands, handover requests and acquisition jobs. A write to the
// command or handover issue register completes once the request has been
// taken. A job submit is offered to kg_acq for one cycle from a register and
// never waits: it is refused with a status bit when the acquisition queue is
// not ready. Results queue in a small FIFO whose head is visible in registers.
// A start, a handover request and a job carry the code fields of the named
// channel's active configuration as they stand when the request is formed.
// The block decodes a registered copy of the register bus, so every access
// here answers one cycle later than one to the global registers.
module kg_host_cmd
  import kg_pkg::*;
#(
    parameter int unsigned NumChan = 64
) (
    input logic clk,
    input logic rst_n,

    // Register bus, local to the 4 KB command window
    input  logic                   sel,
    input  logic                   write,
    input  logic [           11:0] addr,
    input  logic [  AxilDataW-1:0] wdata,
    input  logic [AxilDataW/8-1:0] wstrb,
    output logic                   rsp_valid,
    output logic [  AxilDataW-1:0] rsp_data,
    output logic                   rsp_err,

    input logic [TickW-1:0] time_now,
    input logic [GenW-1:0] chan_gen[NumChan],
    input kg_code_cfg_t chan_code[NumChan],

    output kg_nco_cmd_t host_cmd,
    output logic        host_cmd_valid,
    input  logic        host_cmd_ready,

    output kg_handover_req_t ho_req,
    output logic             ho_req_valid,
    input  logic             ho_req_ready,
    input  kg_handover_rsp_t ho_rsp,
    input  logic             ho_rsp_valid,
    output logic             handover_done,

    output kg_acq_job_t    acq_job,
    output logic           acq_job_valid,
    input  logic           acq_job_ready,
    output logic           acq_job_refused,
    input  kg_acq_result_t acq_result,
    input  logic           acq_result_valid
);

  localparam int unsigned ChanAddrW = $clog2(NumChan);
  localparam int unsigned CodeDelay = 3;
  localparam int unsigned ResultDepth = 8;
  localparam int unsigned ResultW = $bits(kg_acq_result_t);
  localparam int unsigned ResultCountW = $clog2(ResultDepth + 2);

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] value,
                                        input logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      merge[8*b+:8] = strb[b] ? value[8*b+:8] : old[8*b+:8];
    end
  endfunction

  // The bits each job word stores are its fields set to all ones. Writes keep
  // only these, so reserved bits read as zero.
  localparam kg_acq_job_t JobFields = '1;
  localparam logic [31:0] Job0Fields = 32'({
    JobFields.code.code_slot,
    JobFields.gen,
    JobFields.chan,
    JobFields.load,
    JobFields.mode,
    JobFields.id
  });
  localparam logic [31:0] Job1Fields = {
    JobFields.verify_n,
    JobFields.verify_m,
    JobFields.rounds_m1,
    2'd0,
    JobFields.dwell_ms_m1,
    2'd0,
    JobFields.code_half_chip
  };
  localparam logic [31:0] Job3Fields = 32'(JobFields.threshold_mult);

  // Staged command state
  logic [31:0] carr_cycles;
  logic [31:0] carr_phase;
  logic [31:0] carr_rate;
  logic [31:0] code_frac;
  logic [31:0] code_rate;
  logic [31:0] code_pos;
  logic [31:0] code_period;
  logic [31:0] apply_tick;
  logic [31:0] last_tick;
  logic [31:0] job_word[4];
  logic [31:0] ho_status;
  logic submit_refused;
  logic [15:0] result_drops;

  // Request register. The bus arrives late from the front end's arbitration
  // and the decode below enables several hundred flops, which an unbuffered
  // netlist cannot drive in the same cycle.
  logic req_sel;
  logic req_write;
  logic [11:0] req_addr;
  logic [AxilDataW-1:0] req_wdata;
  logic [AxilDataW/8-1:0] req_wstrb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_sel   <= 1'b0;
      req_write <= 1'b0;
      req_addr  <= '0;
      req_wdata <= '0;
      req_wstrb <= '0;
    end else begin
      req_sel   <= sel;
      req_write <= write;
      req_addr  <= addr;
      req_wdata <= wdata;
      req_wstrb <= wstrb;
    end
  end

  logic wr;
  logic rd;
  logic issue_write;
  logic ho_write;
  logic submit;
  logic pop_write;

  assign wr = req_sel && req_write;
  assign rd = req_sel && !req_write;
  logic issue_chan_ok;
  logic ho_chan_ok;

  assign issue_chan_ok = int'(req_wdata[5:0]) < NumChan;
  assign ho_chan_ok = (int'(req_wdata[5:0]) < NumChan) && (int'(req_wdata[13:8]) < NumChan);
  assign issue_write = wr && (req_addr == 12'h020) && issue_chan_ok;
  assign ho_write = wr && (req_addr == 12'h040) && ho_chan_ok;
  assign submit = wr && (req_addr == 12'h090);
  assign pop_write = wr && (req_addr == 12'h0B8);

  // Code fields of the channel a request names. The write registers the
  // channel, the next cycle decodes it to a one-hot select, and the fields
  // are read through an AND-OR in the cycle after, because a binary select
  // from the write data would fan out to thousands of mux inputs. Every
  // request leaves CodeDelay cycles after its write.
  logic request_q;
  logic [5:0] request_chan_q;
  logic [NumChan-1:0] code_select_q;
  kg_code_cfg_t code_read;
  kg_code_cfg_t code_q;
  kg_code_cfg_t job_code;
  logic [CodeDelay-1:0] issue_q;
  logic [CodeDelay-1:0] ho_q;
  logic [CodeDelay-1:0] submit_q;
  logic [5:0] request_chan;

  assign request_chan = submit ? job_word[0][15:10] : req_wdata[5:0];

  always_comb begin
    code_read = '0;
    for (int c = 0; c < NumChan; c++) begin
      code_read |= chan_code[c] & {$bits(kg_code_cfg_t) {code_select_q[c]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      request_chan_q <= '0;
      code_select_q <= '0;
      code_q <= '0;
      issue_q <= '0;
      ho_q <= '0;
      submit_q <= '0;
    end else begin
      request_q <= issue_write || ho_write || submit;
      if (issue_write || ho_write || submit) request_chan_q <= request_chan;
      if (request_q) begin
        for (int c = 0; c < NumChan; c++) begin
          code_select_q[c] <= (request_chan_q == 6'(c));
        end
      end
      code_q   <= code_read;
      issue_q  <= {issue_q[CodeDelay-2:0], issue_write};
      ho_q     <= {ho_q[CodeDelay-2:0], ho_write};
      submit_q <= {submit_q[CodeDelay-2:0], submit};
    end
  end

  // The job's code slot is its own, the rest is the channel's
  always_comb begin
    job_code = code_q;
    job_code.code_slot = job_word[0][28:24];
  end

  // Job offer. The job words cannot change until the write response, so the
  // job fields load a cycle after the submit and the code fields with the
  // offer, each group on its own stage of the submit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_job <= '0;
      acq_job_valid <= 1'b0;
    end else begin
      acq_job_valid <= submit_q[CodeDelay-1];
      if (submit_q[CodeDelay-1]) begin
        acq_job.code <= job_code;
      end
      if (submit_q[0]) begin
        acq_job.id <= job_word[0][7:0];
        acq_job.mode <= kg_acq_mode_e'(job_word[0][8]);
        acq_job.load <= job_word[0][9];
        acq_job.chan <= job_word[0][15:10];
        acq_job.gen <= job_word[0][23:16];
        acq_job.code_half_chip <= job_word[1][13:0];
        acq_job.dwell_ms_m1 <= job_word[1][17:16];
        acq_job.rounds_m1 <= job_word[1][23:20];
        acq_job.verify_m <= job_word[1][27:24];
        acq_job.verify_n <= job_word[1][31:28];
        acq_job.carr_rate <= job_word[2];
        acq_job.threshold_mult <= job_word[3][15:0];
        acq_job.from_channel <= 1'b0;
      end
    end
  end

  assign acq_job_refused = acq_job_valid && !acq_job_ready;

  // Result FIFO
  logic result_in_ready;
  kg_acq_result_t result_head;
  logic result_valid;
  logic [ResultCountW-1:0] result_count;
  logic result_pop;

  kg_acq_result_t result_shown;

  assign result_pop = pop_write && result_valid;

  kg_fifo #(
      .Depth(ResultDepth),
      .Width(ResultW)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_data  (acq_result),
      .in_valid (acq_result_valid),
      .in_ready (result_in_ready),
      .out_data (result_head),
      .out_valid(result_valid),
      .out_ready(result_pop),
      .count    (result_count)
  );

  // The FIFO's head stage keeps its last word after the pop that empties it,
  // so the result words are cleared while no result is held
  assign result_shown = result_valid ? result_head : '0;

  // Writes and requests
  logic cmd_wait;
  logic ho_wait;
  kg_cmd_op_e cmd_op;
  logic [ChanW-1:0] cmd_chan;
  logic [GenW-1:0] cmd_gen;
  kg_code_cfg_t cmd_code;
  logic [ChanW-1:0] ho_target;
  logic [ChanW-1:0] ho_source;
  kg_code_cfg_t ho_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carr_cycles <= '0;
      carr_phase <= '0;
      carr_rate <= '0;
      code_frac <= '0;
      code_rate <= '0;
      code_pos <= '0;
      code_period <= '0;
      apply_tick <= '0;
      last_tick <= '0;
      for (int i = 0; i < 4; i++) begin
        job_word[i] <= '0;
      end
      ho_status <= '0;
      submit_refused <= 1'b0;
      result_drops <= '0;
      cmd_op <= CmdStart;
      cmd_chan <= '0;
      cmd_gen <= '0;
      cmd_code <= '0;
      host_cmd_valid <= 1'b0;
      ho_target <= '0;
      ho_source <= '0;
      ho_code <= '0;
      ho_req_valid <= 1'b0;
      cmd_wait <= 1'b0;
      ho_wait <= 1'b0;
      handover_done <= 1'b0;
    end else begin
      handover_done <= ho_rsp_valid;

      if (wr) begin
        unique case (req_addr)
          12'h000: carr_cycles <= merge(carr_cycles, req_wdata, req_wstrb);
          12'h004: carr_phase <= merge(carr_phase, req_wdata, req_wstrb);
          12'h008: carr_rate <= merge(carr_rate, req_wdata, req_wstrb);
          12'h00C: code_frac <= merge(code_frac, req_wdata, req_wstrb);
          12'h010: code_rate <= merge(code_rate, req_wdata, req_wstrb);
          12'h014: code_pos <= merge(code_pos, req_wdata, req_wstrb) & 32'h007F_3FFF;
          12'h018: code_period <= merge(code_period, req_wdata, req_wstrb) & 32'h0000_FFFF;
          12'h01C: apply_tick <= merge(apply_tick, req_wdata, req_wstrb);
          12'h080: job_word[0] <= merge(job_word[0], req_wdata, req_wstrb) & Job0Fields;
          12'h084: job_word[1] <= merge(job_word[1], req_wdata, req_wstrb) & Job1Fields;
          12'h088: job_word[2] <= merge(job_word[2], req_wdata, req_wstrb);
          12'h08C: job_word[3] <= merge(job_word[3], req_wdata, req_wstrb) & Job3Fields;
          default: ;
        endcase
      end

      // Command issue. Only the fields that the write itself sets are
      // captured here, and the code fields follow with the valid.
      if (issue_write) begin
        cmd_op <= req_wdata[8] ? CmdStop : CmdStart;
        cmd_chan <= req_wdata[5:0];
        cmd_gen <= chan_gen[req_wdata[ChanAddrW-1:0]];
        last_tick <= req_wdata[9] ? apply_tick : time_now + TickW'(ApplyDelay);
        cmd_wait <= 1'b1;
      end else if (issue_q[CodeDelay-1]) begin
        cmd_code <= code_q;
        host_cmd_valid <= 1'b1;
      end else if (host_cmd_valid && host_cmd_ready) begin
        host_cmd_valid <= 1'b0;
      end
      if (cmd_wait && !host_cmd_valid && !(|issue_q)) begin
        cmd_wait <= 1'b0;
      end

      // Handover
      if (ho_write) begin
        ho_target <= req_wdata[5:0];
        ho_source <= req_wdata[13:8];
        ho_wait <= 1'b1;
        ho_status[31] <= 1'b0;
      end else if (ho_q[CodeDelay-1]) begin
        ho_code <= code_q;
        ho_req_valid <= 1'b1;
      end else if (ho_req_valid && ho_req_ready) begin
        ho_req_valid <= 1'b0;
      end
      if (ho_wait && !ho_req_valid && !(|ho_q)) begin
        ho_wait <= 1'b0;
      end
      if (ho_rsp_valid) begin
        ho_status <= {1'b1, 15'd0, 2'b00, ho_rsp.target, 6'd0, 2'(ho_rsp.status)};
      end

      // Acquisition submit and results
      if (acq_job_valid) begin
        submit_refused <= !acq_job_ready;
      end
      if (acq_result_valid && !result_in_ready && (result_drops != '1)) begin
        result_drops <= result_drops + 16'd1;
      end
    end
  end

  // A start carries the staged NCO state. It is read from the staged
  // registers themselves rather than copied at the issue, because no access
  // reaches them between the issue write and its response, which waits until
  // the command is taken, and a copy would put the issue decode on over 300
  // flop enables.
  always_comb begin
    host_cmd = '0;
    host_cmd.op = cmd_op;
    host_cmd.src = SrcHost;
    host_cmd.chan = cmd_chan;
    host_cmd.gen = cmd_gen;
    host_cmd.apply_tick = last_tick;
    host_cmd.carr_rate = carr_rate;
    host_cmd.code_rate = code_rate;
    host_cmd.code = cmd_code;
    host_cmd.nco = '{
        carr_cycles: carr_cycles,
        carr_phase: carr_phase,
        carr_rate: carr_rate,
        code_period: code_period[PeriodW-1:0],
        code_sec: code_pos[16+:SecW],
        code_chip: code_pos[ChipW-1:0],
        code_frac: code_frac,
        code_rate: code_rate
    };
  end

  assign ho_req = '{target: ho_target, source: ho_source, from_host: 1'b1, code: ho_code};

  // Responses: issue and handover writes answer once their request is taken,
  // and a submit once its offer has been decided
  logic [31:0] read_value;
  logic mapped;
  logic pending_rsp;

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    unique case (req_addr)
      12'h000: read_value = carr_cycles;
      12'h004: read_value = carr_phase;
      12'h008: read_value = carr_rate;
      12'h00C: read_value = code_frac;
      12'h010: read_value = code_rate;
      12'h014: read_value = code_pos;
      12'h018: read_value = code_period;
      12'h01C: read_value = apply_tick;
      12'h020: mapped = rd || issue_chan_ok;
      12'h024: read_value = last_tick;
      12'h040: mapped = rd || ho_chan_ok;
      12'h044: read_value = ho_status;
      12'h080: read_value = job_word[0];
      12'h084: read_value = job_word[1];
      12'h088: read_value = job_word[2];
      12'h08C: read_value = job_word[3];
      12'h090: read_value = '0;
      12'h094:
      read_value = {result_drops, 4'd0, 4'(result_count), 6'd0, result_valid, submit_refused};
      12'h0A0:
      read_value = {8'd0, result_shown.gen, 2'b00, result_shown.chan, 6'd0,
                             result_shown.verified, result_shown.detected} |
                            (32'(result_shown.id) << 24);
      12'h0A4: read_value = 32'(result_shown.code_half_chip);
      12'h0A8: read_value = result_shown.carr_rate;
      12'h0AC: read_value = 32'(result_shown.peak);
      12'h0B0: read_value = result_shown.threshold;
      12'h0B4: read_value = result_shown.tick;
      12'h0B8: read_value = '0;
      default: mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_data <= '0;
      rsp_err <= 1'b0;
      pending_rsp <= 1'b0;
    end else begin
      rsp_valid <= 1'b0;
      rsp_err   <= 1'b0;
      rsp_data  <= '0;
      if (req_sel && mapped && (issue_write || ho_write || submit)) begin
        pending_rsp <= 1'b1;
      end else if (req_sel) begin
        rsp_valid <= 1'b1;
        rsp_err   <= !mapped;
        rsp_data  <= (rd && mapped) ? read_value : '0;
      end
      if (pending_rsp && !cmd_wait && !ho_wait && !host_cmd_valid && !ho_req_valid && !(|submit_q)) begin
        pending_rsp <= 1'b0;
        rsp_valid   <= 1'b1;
      end
    end
  end

  // Assertions
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_cmd_valid && !host_cmd_ready |=> host_cmd_valid && $stable(
      host_cmd
  ));
  a_ho_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ho_req_valid && !ho_req_ready |=> ho_req_valid && $stable(
      ho_req
  ));
  a_job_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) acq_job_valid |=> !acq_job_valid);
  a_no_issue_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) req_sel |-> !pending_rsp);
  a_no_access_while_cmd_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_cmd_valid || ho_req_valid || acq_job_valid || (|submit_q) |-> !req_sel);

endmodule
