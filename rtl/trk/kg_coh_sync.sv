// Secondary-code matcher of kg_coh. It compares the prompt sign map of a
// channel with every rotation of the code map and its complement, ten
// rotations per cycle, and reports the single candidate within the error
// bound when no other candidate comes within the bound plus a margin.
module kg_coh_sync
  import kg_pkg::*;
#(
    parameter int unsigned Lanes  = 10,
    parameter int unsigned Margin = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input kg_band_e                band,
    input logic     [E5SecLen-1:0] sign_map,
    input logic     [E5SecLen-1:0] code_map,
    input logic     [         4:0] max_errors,

    output logic     busy,
    output logic     done,
    output kg_sync_t result
);

  localparam int unsigned MapW = E5SecLen;
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupW = MapW / Groups;
  localparam int unsigned GroupCountW = $clog2(GroupW + 1);
  localparam int unsigned ErrW = $clog2(MapW + 1);

  typedef logic [MapW-1:0] map_t;

  // Bit j of the result is bit (j + amount) mod length of the map
  function automatic map_t rotate(input map_t map, input kg_band_e map_band,
                                  input int unsigned amount);
    map_t rotated;
    rotated = '0;
    if (map_band == BandE1) begin
      for (int unsigned j = 0; j < E1SecLen; j++) begin
        rotated[j] = map[(j+amount)%E1SecLen];
      end
    end else begin
      for (int unsigned j = 0; j < MapW; j++) begin
        rotated[j] = map[(j+amount)%MapW];
      end
    end
    return rotated;
  endfunction

  function automatic logic [GroupCountW-1:0] count_ones(input logic [GroupW-1:0] bits);
    logic [GroupCountW-1:0] total;
    total = '0;
    for (int unsigned j = 0; j < GroupW; j++) begin
      total = total + GroupCountW'(bits[j]);
    end
    return total;
  endfunction

  // Job registers
  kg_band_e band_q;
  map_t sign_q;
  map_t code_q;
  map_t mask_q;
  logic [ErrW-1:0] length_q;
  logic [ErrW-1:0] bound_q;
  logic [ErrW-1:0] margin_bound_q;
  logic [SecW-1:0] base_q;
  logic issuing;

  logic issue_last;
  assign issue_last = issuing && (32'(base_q) + Lanes >= 32'(length_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      base_q  <= '0;
    end else if (start) begin
      issuing <= 1'b1;
      base_q  <= '0;
    end else if (issuing) begin
      issuing <= !issue_last;
      base_q  <= base_q + SecW'(Lanes);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      band_q <= band;
      sign_q <= sign_map;
      code_q <= code_map;
      mask_q <= (band == BandE1) ? map_t'((MapW'(1) << E1SecLen) - 1'b1) : '1;
      length_q <= (band == BandE1) ? ErrW'(E1SecLen) : ErrW'(E5SecLen);
      bound_q <= ErrW'(max_errors);
      margin_bound_q <= ErrW'(max_errors) + ErrW'(Margin);
    end else if (issuing) begin
      code_q <= rotate(code_q, band_q, Lanes);
    end
  end

  // Stage 1: XOR with each lane's rotation and count per group
  logic [GroupCountW-1:0] group_count_q[Lanes][Groups];
  logic [Lanes-1:0] lane_valid_q;
  logic [SecW-1:0] base1_q;
  logic last1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
      last1_q <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        lane_valid_q[k] <= issuing && (32'(base_q) + k < 32'(length_q));
      end
      last1_q <= issue_last;
    end
  end

  // The counts change only while a job issues. Stage 2 masks them with the
  // lane valid flags, so idle cycles need not recount the old maps.
  always_ff @(posedge clk) begin
    if (issuing) begin
      base1_q <= base_q;
      for (int unsigned k = 0; k < Lanes; k++) begin
        map_t diff;
        diff = (sign_q ^ rotate(code_q, band_q, k)) & mask_q;
        for (int unsigned g = 0; g < Groups; g++) begin
          group_count_q[k][g] <= count_ones(diff[g*GroupW+:GroupW]);
        end
      end
    end
  end

  // Stage 2: errors of both polarities against the two bounds
  logic [Lanes-1:0] within_bound_q[2];
  logic [Lanes-1:0] within_margin_q[2];
  logic [SecW-1:0] base2_q;
  logic last2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      within_bound_q <= '{default: '0};
      within_margin_q <= '{default: '0};
      last2_q <= 1'b0;
    end else begin
      if (|lane_valid_q) begin
        for (int unsigned k = 0; k < Lanes; k++) begin
          logic [ErrW-1:0] errors;
          logic [ErrW-1:0] errors_complement;
          errors = '0;
          for (int unsigned g = 0; g < Groups; g++) begin
            errors = errors + ErrW'(group_count_q[k][g]);
          end
          errors_complement = length_q - errors;
          within_bound_q[0][k]  <= lane_valid_q[k] && (errors <= bound_q);
          within_bound_q[1][k]  <= lane_valid_q[k] && (errors_complement <= bound_q);
          within_margin_q[0][k] <= lane_valid_q[k] && (errors <= margin_bound_q);
          within_margin_q[1][k] <= lane_valid_q[k] && (errors_complement <= margin_bound_q);
        end
      end else begin
        within_bound_q  <= '{default: '0};
        within_margin_q <= '{default: '0};
      end
      last2_q <= last1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (|lane_valid_q) begin
      base2_q <= base1_q;
    end
  end

  // Stage 3: count candidates near the bound and keep the matching one
  logic [2*Lanes-1:0] near_flags;
  logic near_one;
  logic near_two;
  logic hit_one;
  logic [SecW-1:0] hit_rotation;
  logic hit_complement;

  assign near_flags = {within_margin_q[1], within_margin_q[0]};
  assign near_one   = |near_flags;

  always_comb begin
    logic seen;
    seen = 1'b0;
    near_two = 1'b0;
    for (int unsigned f = 0; f < 2 * Lanes; f++) begin
      near_two = near_two | (near_flags[f] & seen);
      seen = seen | near_flags[f];
    end
  end

  always_comb begin
    hit_one = 1'b0;
    hit_rotation = '0;
    hit_complement = 1'b0;
    for (int k = Lanes - 1; k >= 0; k--) begin
      if (within_bound_q[1][k]) begin
        hit_one = 1'b1;
        hit_rotation = base2_q + SecW'(k);
        hit_complement = 1'b1;
      end
      if (within_bound_q[0][k]) begin
        hit_one = 1'b1;
        hit_rotation = base2_q + SecW'(k);
        hit_complement = 1'b0;
      end
    end
  end

  logic near_any_q;
  logic near_many_q;
  logic hit_q;
  logic [SecW-1:0] hit_rotation_q;
  logic hit_complement_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_any_q <= 1'b0;
      near_many_q <= 1'b0;
      hit_q <= 1'b0;
      hit_rotation_q <= '0;
      hit_complement_q <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= last2_q;
      if (start) begin
        near_any_q <= 1'b0;
        near_many_q <= 1'b0;
        hit_q <= 1'b0;
        hit_rotation_q <= '0;
        hit_complement_q <= 1'b0;
      end else begin
        near_any_q  <= near_any_q | near_one;
        near_many_q <= near_many_q | near_two | (near_any_q & near_one);
        if (hit_one && !hit_q) begin
          hit_q <= 1'b1;
          hit_rotation_q <= hit_rotation;
          hit_complement_q <= hit_complement;
        end
      end
    end
  end

  logic found;
  assign found = hit_q && !near_many_q;
  assign result = '{
          found: found,
          complement: found && hit_complement_q,
          rotation: found ? hit_rotation_q : '0
      };

  assign busy = issuing || (|lane_valid_q) || last1_q || last2_q;

  // Assertions
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_hit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) done && found |->
      32'(hit_rotation_q) < 32'(length_q));

endmodule
