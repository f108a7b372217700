// Acquisition engine. Sixteen Doppler slots wipe each decimated E1 sample in
// turn and broadcast it to the code lanes, which correlate it against a
// BOC(1,1) replica delay line and dump, lane after lane, into a noncoherent
// map RAM. A job sequencer runs cold and aided searches with a CFAR threshold
// and M-of-N verification, and hands a verified satellite to its channel.
module kg_acq
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter kg_cfg_t Cfg = KgCfgShipped,
    parameter int unsigned NumCodeReaders = 65,
    localparam int unsigned ReaderIdW = $clog2(NumCodeReaders)
) (
    input logic clk,
    input logic rst_n,

    input kg_word_t             param   [AcqParamWords],
    input logic     [TickW-1:0] time_now,

    input  kg_acq_sample_t        sample,
    input  logic                  sample_valid,
    output logic           [31:0] decim_code_rate,

    input  kg_acq_job_t host_job,
    input  logic        host_job_valid,
    output logic        host_job_ready,
    input  kg_acq_job_t chan_job,
    input  logic        chan_job_valid,
    output logic        chan_job_ready,

    output logic                 code_rd_valid,
    output logic [CodeAddrW-1:0] code_rd_addr,
    input  logic                 code_rd_grant,
    input  logic                 code_rsp_valid,
    input  logic [ReaderIdW-1:0] code_rsp_id,
    input  logic [         31:0] code_rsp_data,

    output kg_nco_cmd_t cmd,
    output logic        cmd_valid,
    input  logic        cmd_ready,

    output kg_acq_result_t result,
    output logic           result_valid,

    input  kg_mem_req_t rd_req,
    input  logic        rd_req_valid,
    output logic        rd_req_ready,
    output kg_mem_rsp_t rd_rsp,
    output logic        rd_rsp_valid,

    output kg_acq_events_t events
);

  localparam int unsigned NumLanes = Cfg.num_lanes;
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned CellAddrW = LaneW + SlotW;
  localparam int unsigned SumW = CellW + CellAddrW;
  localparam int unsigned NumCells = NumLanes * NumSlots;

  // Host address map, 32-bit words
  localparam logic [15:0] AddrThreshold = 16'h1000;
  localparam logic [15:0] AddrMean = 16'h1001;
  localparam logic [15:0] AddrMax = 16'h1002;
  localparam logic [15:0] AddrMaxCell = 16'h1003;
  localparam logic [15:0] AddrStatus = 16'h1004;
  localparam logic [15:0] AddrStartCount = 16'h1005;
  localparam logic [15:0] AddrCountOffset = 16'h1006;
  localparam logic [15:0] AddrResultFlags = 16'h1008;
  localparam logic [15:0] AddrResultCode = 16'h1009;
  localparam logic [15:0] AddrResultRate = 16'h100A;
  localparam logic [15:0] AddrResultPeak = 16'h100B;
  localparam logic [15:0] AddrResultTick = 16'h100C;

  // Sizes the datapath is built for
  if ((NumLanes & (NumLanes - 1)) != 0 || NumLanes < 32 || NumLanes > 256) begin : g_bad_lanes
    $error("kg_acq: num_lanes must be a power of two from 32 to 256");
  end
  if (Cfg.num_dopp_slots != NumSlots) begin : g_bad_slots
    $error("kg_acq: num_dopp_slots must be 16");
  end

  logic open;
  logic [QuarterW-1:0] sample_count;
  logic [QuarterW-1:0] replica_drift;
  logic [QuarterW:0] drift_sum;
  logic [QuarterW-1:0] drift_count;

  kg_acq_job_t job;
  logic job_valid;
  logic job_ready;
  logic [7:0] queue_count;
  logic queue_refused;

  logic dwell_start;
  dwell_cfg_t dwell_cfg;
  logic [QuarterW-1:0] dwell_base_quarter;
  logic dwell_busy;
  logic dwell_done;
  logic [QuarterW-1:0] dwell_start_count;
  logic [QuarterW-1:0] count_offset;

  logic rep_restart;
  logic [CodeSlotW-1:0] rep_code_slot;
  logic [QuarterW-1:0] rep_start_quarter;
  logic rep_pop;
  logic rep_ready;
  logic rep_bit;

  bcast_t bcast;
  logic sum_valid;
  cell_sum_t sum;
  logic power_valid;
  cell_power_t power;
  logic stats_clear;
  logic map_idle;

  logic [SumW-1:0] stat_sum;
  logic [CellW-1:0] stat_max;
  logic [LaneW-1:0] stat_max_lane;
  logic [SlotW-1:0] stat_max_slot;
  logic stat_max_seen;
  logic [CellW-1:0] stat_window[WindowLen];

  logic ctrl_busy;
  logic [7:0] job_id;
  logic [31:0] last_threshold;
  logic [CellW-1:0] last_mean;
  kg_acq_result_t last_result;

  logic map_rd_valid;
  logic map_rd_ready;
  logic [CellW-1:0] map_rd_data;
  logic is_map;
  logic in_map;
  logic rsp_from_map;
  logic rsp_in_map;
  logic rsp_write;
  logic [31:0] rsp_reg_data;
  logic rsp_valid;
  logic data_from_map;
  logic data_in_map;
  logic data_write;
  logic [31:0] data_reg;
  logic data_valid;
  logic [31:0] rsp_data;
  logic load_dropped;
  logic queue_full_q;

  // Ports open one cycle after reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else begin
      open <= 1'b1;
    end
  end

  // Decimated sample count, one code period of samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count <= '0;
    end else if (sample_valid) begin
      sample_count <= (sample_count == QuarterW'(QuarterChips - 1)) ? '0 : sample_count + 1'b1;
    end
  end

  // The sequencer counts in the job's replica frame, which has gained the
  // code Doppler of the job's dwells. Both inputs hold still for many cycles
  // around the samples that the sequencer takes.
  assign drift_sum = (QuarterW + 1)'(sample_count) + (QuarterW + 1)'(replica_drift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_count <= '0;
    end else begin
      drift_count <= (drift_sum >= (QuarterW + 1)'(QuarterChips)) ?
          QuarterW'(drift_sum - (QuarterW + 1)'(QuarterChips)) : QuarterW'(drift_sum);
    end
  end

  // Jobs
  kg_acq_queue #(
      .Depth(Cfg.acq_queue_depth)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .host_job      (host_job),
      .host_job_valid(host_job_valid),
      .host_job_ready(host_job_ready),
      .chan_job      (chan_job),
      .chan_job_valid(chan_job_valid),
      .chan_job_ready(chan_job_ready),
      .job           (job),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .count         (queue_count),
      .refused       (queue_refused)
  );

  // The parameter words are registered on entry, so that the rate and shift
  // arithmetic behind them starts from a flop
  kg_word_t param_q[AcqParamWords];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < AcqParamWords; word++) begin
        param_q[word] <= '0;
      end
    end else begin
      param_q <= param;
    end
  end

  kg_acq_ctrl #(
      .NumLanes(NumLanes)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .param             (param_q),
      .time_now          (time_now),
      .sample_valid      (sample_valid),
      .sample_count      (drift_count),
      .job               (job),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .dwell_start       (dwell_start),
      .dwell_cfg         (dwell_cfg),
      .dwell_base_quarter(dwell_base_quarter),
      .dwell_done        (dwell_done),
      .stat_sum          (stat_sum),
      .stat_max          (stat_max),
      .stat_max_lane     (stat_max_lane),
      .stat_max_slot     (stat_max_slot),
      .stat_window       (stat_window),
      .result            (result),
      .result_valid      (result_valid),
      .cmd               (cmd),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .load_dropped      (load_dropped),
      .busy              (ctrl_busy),
      .job_id            (job_id),
      .count_offset      (count_offset),
      .last_threshold    (last_threshold),
      .decim_code_rate   (decim_code_rate),
      .last_mean         (last_mean)
  );

  // Datapath
  kg_acq_dwell #(
      .NumLanes(NumLanes)
  ) u_dwell (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_active       (ctrl_busy),
      .start            (dwell_start),
      .cfg              (dwell_cfg),
      .base_quarter     (dwell_base_quarter),
      .busy             (dwell_busy),
      .done             (dwell_done),
      .start_count      (dwell_start_count),
      .drift            (replica_drift),
      .sample           (sample),
      .sample_valid     (sample_valid),
      .sample_count     (sample_count),
      .rep_restart      (rep_restart),
      .rep_code_slot    (rep_code_slot),
      .rep_start_quarter(rep_start_quarter),
      .rep_pop          (rep_pop),
      .rep_ready        (rep_ready),
      .rep_bit          (rep_bit),
      .bcast            (bcast),
      .stats_clear      (stats_clear),
      .map_idle         (map_idle)
  );

  kg_acq_replica #(
      .NumCodeReaders(NumCodeReaders)
  ) u_replica (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (rep_restart),
      .code_slot     (rep_code_slot),
      .start_quarter (rep_start_quarter),
      .rep_pop       (rep_pop),
      .rep_ready     (rep_ready),
      .rep_bit       (rep_bit),
      .code_rd_valid (code_rd_valid),
      .code_rd_addr  (code_rd_addr),
      .code_rd_grant (code_rd_grant),
      .code_rsp_valid(code_rsp_valid),
      .code_rsp_id   (code_rsp_id),
      .code_rsp_data (code_rsp_data)
  );

  kg_acq_array #(
      .NumLanes(NumLanes)
  ) u_array (
      .clk      (clk),
      .rst_n    (rst_n),
      .bcast    (bcast),
      .sum_valid(sum_valid),
      .sum      (sum)
  );

  kg_acq_power u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .power_shift(dwell_cfg.power_shift),
      .sum_valid  (sum_valid),
      .sum        (sum),
      .power_valid(power_valid),
      .power      (power)
  );

  kg_acq_map #(
      .NumLanes(NumLanes)
  ) u_map (
      .clk          (clk),
      .rst_n        (rst_n),
      .power_valid  (power_valid),
      .power        (power),
      .stats_clear  (stats_clear),
      .idle         (map_idle),
      .host_rd_valid(map_rd_valid),
      .host_rd_addr (CellAddrW'(rd_req.addr)),
      .host_rd_ready(map_rd_ready),
      .host_rd_data (map_rd_data),
      .stat_sum     (stat_sum),
      .stat_max     (stat_max),
      .stat_max_lane(stat_max_lane),
      .stat_max_slot(stat_max_slot),
      .stat_max_seen(stat_max_seen),
      .stat_window  (stat_window)
  );

  // Last result for the host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_result <= '0;
    end else if (result_valid) begin
      last_result <= result;
    end
  end

  // Host reads: map cells below 0x1000, registers above
  assign is_map = (rd_req.addr[15:12] == 4'h0);
  assign in_map = (13'(rd_req.addr[11:0]) < 13'(NumCells));
  assign map_rd_valid = open && rd_req_valid && is_map && in_map && !rd_req.write;
  assign rd_req_ready = open && (!map_rd_valid || map_rd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid    <= 1'b0;
      rsp_from_map <= 1'b0;
      rsp_in_map   <= 1'b0;
      rsp_write    <= 1'b0;
      rsp_reg_data <= '0;
    end else begin
      rsp_valid    <= rd_req_valid && rd_req_ready;
      rsp_from_map <= is_map;
      rsp_in_map   <= in_map;
      rsp_write    <= rd_req.write;
      unique case (rd_req.addr)
        AddrThreshold: rsp_reg_data <= last_threshold;
        AddrMean: rsp_reg_data <= 32'(last_mean);
        AddrMax: rsp_reg_data <= 32'(stat_max);
        AddrMaxCell:
        rsp_reg_data <= 32'({stat_max_seen, 3'b000, 12'({stat_max_lane, stat_max_slot})});
        AddrStatus:
        rsp_reg_data <= {queue_count, job_id, 6'd0, dwell_busy, ctrl_busy, 8'(NumLanes >> 4)};
        AddrStartCount: rsp_reg_data <= 32'(dwell_start_count);
        AddrCountOffset: rsp_reg_data <= 32'(count_offset);
        AddrResultFlags:
        rsp_reg_data <= {
          8'(last_result.gen),
          2'b00,
          last_result.chan,
          6'd0,
          last_result.verified,
          last_result.detected,
          last_result.id
        };
        AddrResultCode: rsp_reg_data <= 32'(last_result.code_half_chip);
        AddrResultRate: rsp_reg_data <= last_result.carr_rate;
        AddrResultPeak: rsp_reg_data <= 32'(last_result.peak);
        AddrResultTick: rsp_reg_data <= last_result.tick;
        default: rsp_reg_data <= '0;
      endcase
    end
  end

  // The map word leaves its RAM output register a cycle after the request
  // stage, so the request is held for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid    <= 1'b0;
      data_from_map <= 1'b0;
      data_in_map   <= 1'b0;
      data_write    <= 1'b0;
      data_reg      <= '0;
    end else begin
      data_valid    <= rsp_valid;
      data_from_map <= rsp_from_map;
      data_in_map   <= rsp_in_map;
      data_write    <= rsp_write;
      data_reg      <= rsp_reg_data;
    end
  end

  always_comb begin
    if (data_write) begin
      rsp_data = '0;
    end else if (data_from_map) begin
      rsp_data = data_in_map ? 32'(map_rd_data) : '0;
    end else begin
      rsp_data = data_reg;
    end
  end

  // Registered answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp_valid <= 1'b0;
      rd_rsp       <= '0;
    end else begin
      rd_rsp_valid <= data_valid;
      rd_rsp.data  <= rsp_data;
    end
  end

  // Events. The refusal is registered on its way out, so that kg_host's event
  // merge starts from a flop. kg_host delays its own refusal of the same
  // submit to match.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_full_q <= 1'b0;
    end else begin
      queue_full_q <= queue_refused;
    end
  end

  assign events.job_done = result_valid;
  assign events.queue_full = queue_full_q;
  assign events.load_dropped = load_dropped;

  // Parameter words 3 to 7 are reserved
  logic unused_param;
  assign unused_param = ^{rd_req.data, last_result.threshold, param_q[2][31:20], param_q[3][31:8], param_q[4], param_q[5], param_q[6], param_q[7],
                          param_q[0][31:30], param_q[0][23:22], param_q[0][15:14], param_q[0][7:6]};

  // Assertions
  a_no_transfer_before_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !open |-> !rd_req_ready && !host_job_ready && !chan_job_ready);
  a_response_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> $past(
      rd_req_valid && rd_req_ready, 3
  ));

endmodule
