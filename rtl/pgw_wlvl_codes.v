// Write leveling and gate codes

module pgw_wlvl_codes (
    clk,
    rst_n,
    csr_table,
    step_start,
    step_sp,
    cfg_gate,
    cfg_half,
    lanes,
    again,
    scan_clear,
    scan_take,
    scan_base_load,
    place_load,
    place_step,
    probe_rsp_high,
    scan_mask,
    scan_coarse,
    scan_codes,
    scan_end,
    scan_fail,
    edge_left,
    edge_right,
    edge_status,
    search_no_pass,
    search_bound,
    search_low,
    next_seed,
    placed_all,
    wdqs_lanes,
    base_coarse_lanes,
    coarse_lanes,
    gate_lanes,
    sampler_lanes
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer SCAN_W = 6;
  localparam integer POS_W = 10;
  localparam integer BYTE_CNT_W = PGW_BYTES * PGW_CNT_W;
  localparam integer BYTE_COARSE_W = PGW_BYTES * PGW_COARSE_W;
  localparam integer BYTE_CODES_W = PGW_BYTES * PGW_TAP_W;
  localparam integer IDX_TAPS0 = PGW_TBL_TIMING_SP0 + {27'd0, PGW_T_TAPS_PER_CK};
  localparam integer IDX_TAPS1 = PGW_TBL_TIMING_SP1 + {27'd0, PGW_T_TAPS_PER_CK};
  localparam [SCAN_W-1:0] SCAN_LAST = 6'd63;
  localparam [PGW_COARSE_W-1:0] COARSE_MAX = 4'd15;
  localparam signed [POS_W-1:0] POS_ZERO = 10'sd0;
  localparam signed [POS_W-1:0] CODE_TOP = 10'sd127;

  input wire clk;
  input wire rst_n;

  // Configuration, sampled at step start
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire step_start;
  input wire step_sp;
  input wire cfg_gate;
  input wire [PGW_CNT_W-1:0] cfg_half;
  input wire [PGW_BYTES-1:0] lanes;
  input wire again;

  // Updates from the step sequence
  input wire scan_clear;
  input wire scan_take;
  input wire scan_base_load;
  input wire place_load;
  input wire place_step;

  // Coarse scan
  input wire [BYTE_CNT_W-1:0] probe_rsp_high;
  output wire [PGW_BYTES-1:0] scan_mask;
  output wire [BYTE_COARSE_W-1:0] scan_coarse;
  output wire [BYTE_CODES_W-1:0] scan_codes;
  output wire scan_end;
  output reg scan_fail;

  // Edge search results and their judgement
  input wire [PGW_LANE_CODES_W-1:0] edge_left;
  input wire [PGW_LANE_CODES_W-1:0] edge_right;
  input wire [PGW_LANE_STAT_W-1:0] edge_status;
  output reg search_no_pass;
  output reg search_bound;
  output reg [PGW_BYTES-1:0] search_low;
  output reg [BYTE_CODES_W-1:0] next_seed;

  // Final codes per lane
  output wire placed_all;
  output reg [PGW_LANE_CODES_W-1:0] wdqs_lanes;
  output reg [PGW_LANE_CODES_W-1:0] base_coarse_lanes;
  output reg [PGW_LANE_CODES_W-1:0] coarse_lanes;
  output reg [PGW_LANE_CODES_W-1:0] gate_lanes;
  output reg [PGW_LANE_CODES_W-1:0] sampler_lanes;

  integer y;

  // Sampled configuration
  reg [7:0] taps_q;
  reg [PGW_TAP_W:0] skip_q;
  reg [PGW_TAP_W-1:0] offset_q;

  // Coarse scan
  reg [SCAN_W-1:0] scan_q;
  reg [PGW_BYTES-1:0] scanning_q;
  reg [PGW_BYTES*SCAN_W-1:0] scan_hit_q;

  // Edges and placement per byte
  reg [BYTE_CODES_W-1:0] rise_q;
  reg [BYTE_COARSE_W-1:0] base_coarse_q;
  reg [PGW_BYTES*POS_W-1:0] place_fine_q;
  reg [BYTE_COARSE_W-1:0] place_coarse_q;
  reg [PGW_BYTES-1:0] placed_q;

  wire [7:0] taps_sp0 = csr_table[IDX_TAPS0*PGW_TBL_W+:8];
  wire [7:0] taps_sp1 = csr_table[IDX_TAPS1*PGW_TBL_W+:8];

  // Step from the top of a high run to the middle of the next one
  wire [7:0] skip_sp0 = taps_sp0 - {1'b0, taps_sp0[7:1]} + {2'b00, taps_sp0[7:2]};
  wire [7:0] skip_sp1 = taps_sp1 - {1'b0, taps_sp1[7:1]} + {2'b00, taps_sp1[7:2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q   <= 8'd0;
      skip_q   <= {(PGW_TAP_W + 1) {1'b0}};
      offset_q <= {PGW_TAP_W{1'b0}};
    end else if (step_start) begin
      taps_q   <= step_sp ? taps_sp1 : taps_sp0;
      skip_q   <= step_sp ? skip_sp1 : skip_sp0;
      offset_q <= csr_table[PGW_TBL_GATE_OFFSET*PGW_TBL_W+:PGW_TAP_W];
    end
  end

  // Form the coarse scan position, a quarter CK per index
  wire [PGW_TAP_W-1:0] quarter = {1'b0, taps_q[7:2]};
  wire [PGW_TAP_W-1:0] half = {taps_q[7:2], 1'b0};
  wire [PGW_TAP_W-1:0] three_quarter = quarter + half;
  reg  [PGW_TAP_W-1:0] scan_fine;
  always @(*) begin
    case (scan_q[1:0])
      2'd0: scan_fine = {PGW_TAP_W{1'b0}};
      2'd1: scan_fine = quarter;
      2'd2: scan_fine = half;
      default: scan_fine = three_quarter;
    endcase
  end

  // Find the bytes that read high and their coarse fields two quarters back
  reg [PGW_BYTES-1:0] scan_high;
  reg [BYTE_COARSE_W-1:0] scan_base;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SCAN_W-1:0] scan_back;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      scan_high[y] = scanning_q[y] && (probe_rsp_high[y*PGW_CNT_W+:PGW_CNT_W] >= cfg_half);
      scan_back = scan_hit_q[y*SCAN_W+:SCAN_W] - 6'd2;
      scan_base[y*PGW_COARSE_W+:PGW_COARSE_W] = (scan_hit_q[y*SCAN_W+:SCAN_W] < 6'd2) ?
          {PGW_COARSE_W{1'b0}} : scan_back[SCAN_W-1:2];
    end
  end

  // Fail a byte that never read high or read high at position 0
  always @(*) begin
    scan_fail = 1'b0;
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      if (scanning_q[y] || (scan_hit_q[y*SCAN_W+:SCAN_W] == {SCAN_W{1'b0}})) begin
        scan_fail = 1'b1;
      end
    end
  end

  // Record each scan answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= {SCAN_W{1'b0}};
      scanning_q <= {PGW_BYTES{1'b0}};
      scan_hit_q <= {PGW_BYTES * SCAN_W{1'b0}};
    end else if (scan_clear) begin
      scan_q <= {SCAN_W{1'b0}};
      scanning_q <= {PGW_BYTES{1'b1}};
    end else if (scan_take) begin
      scanning_q <= scanning_q & ~scan_high;
      for (y = 0; y < PGW_BYTES; y = y + 1) begin
        if (scan_high[y]) begin
          scan_hit_q[y*SCAN_W+:SCAN_W] <= scan_q;
        end
      end
      scan_q <= scan_q + 1'b1;
    end
  end

  assign scan_mask = scanning_q;
  assign scan_coarse = {PGW_BYTES{scan_q[SCAN_W-1:2]}};
  assign scan_codes = {PGW_BYTES{scan_fine}};
  assign scan_end = (scan_q == SCAN_LAST) || ((scanning_q & ~scan_high) == {PGW_BYTES{1'b0}});

  // Judge the searched lanes. A run of high samples that reaches code 0 has
  // its rising edge below the range, and a run narrower than the hysteresis
  // there ends with no pass. Write leveling then searches again from the
  // middle of the next high run, and read gate training fails.
  reg [PGW_TAP_W+1:0] next_sum;
  always @(*) begin
    search_no_pass = 1'b0;
    search_bound = 1'b0;
    search_low = {PGW_BYTES{1'b0}};
    next_seed = {BYTE_CODES_W{1'b0}};
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      if (edge_status[y*PGW_STAT_W+PGW_EST_NO_PASS]) begin
        next_sum = {1'b0, skip_q};
      end else begin
        next_sum = {2'b00, edge_right[y*PGW_TAP_W+:PGW_TAP_W]} + {1'b0, skip_q} + 1'b1;
      end
      next_seed[y*PGW_TAP_W+:PGW_TAP_W] = (next_sum > {2'b00, PGW_TAP_MAX[PGW_TAP_W-1:0]}) ?
          PGW_TAP_MAX[PGW_TAP_W-1:0] : next_sum[PGW_TAP_W-1:0];
      if (lanes[y]) begin
        search_low[y] = edge_status[y*PGW_STAT_W+PGW_EST_CLIP_LO] ||
            edge_status[y*PGW_STAT_W+PGW_EST_NO_PASS];
        if (edge_status[y*PGW_STAT_W+PGW_EST_BOUND]) begin
          search_bound = 1'b1;
        end
      end
    end
    if ((search_low != {PGW_BYTES{1'b0}}) && (cfg_gate || again)) begin
      search_no_pass = 1'b1;
    end
  end

  // Step the placement of each byte by one CK toward its range
  wire signed [POS_W-1:0] taps_wide = $signed({{(POS_W - 8) {1'b0}}, taps_q});
  wire signed [POS_W-1:0] offset_wide = $signed({{(POS_W - PGW_TAP_W) {1'b0}}, offset_q});
  reg [PGW_BYTES*POS_W-1:0] place_fine_next;
  reg [BYTE_COARSE_W-1:0] place_coarse_next;
  reg [PGW_BYTES-1:0] placed_next;
  reg signed [POS_W-1:0] fine_now;
  reg [PGW_COARSE_W-1:0] coarse_now;
  always @(*) begin
    place_fine_next = place_fine_q;
    place_coarse_next = place_coarse_q;
    placed_next = placed_q;
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      fine_now   = $signed(place_fine_q[y*POS_W+:POS_W]);
      coarse_now = place_coarse_q[y*PGW_COARSE_W+:PGW_COARSE_W];
      if (!placed_q[y]) begin
        if ((fine_now < POS_ZERO) && (coarse_now != {PGW_COARSE_W{1'b0}})) begin
          place_fine_next[y*POS_W+:POS_W] = fine_now + taps_wide;
          place_coarse_next[y*PGW_COARSE_W+:PGW_COARSE_W] = coarse_now - 1'b1;
        end else if ((fine_now >= taps_wide) && (coarse_now != COARSE_MAX)) begin
          place_fine_next[y*POS_W+:POS_W] = fine_now - taps_wide;
          place_coarse_next[y*PGW_COARSE_W+:PGW_COARSE_W] = coarse_now + 1'b1;
        end else begin
          placed_next[y] = 1'b1;
        end
      end
    end
  end

  // Load the edges, then place the gate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_q <= {BYTE_CODES_W{1'b0}};
      base_coarse_q <= {BYTE_COARSE_W{1'b0}};
      place_fine_q <= {PGW_BYTES * POS_W{1'b0}};
      place_coarse_q <= {BYTE_COARSE_W{1'b0}};
      placed_q <= {PGW_BYTES{1'b0}};
    end else begin
      if (scan_base_load) begin
        base_coarse_q <= scan_base;
      end
      if (place_load) begin
        for (y = 0; y < PGW_BYTES; y = y + 1) begin
          if (lanes[y]) begin
            rise_q[y*PGW_TAP_W+:PGW_TAP_W] <= edge_left[y*PGW_TAP_W+:PGW_TAP_W];
          end
          place_coarse_q[y*PGW_COARSE_W+:PGW_COARSE_W] <=
              base_coarse_q[y*PGW_COARSE_W+:PGW_COARSE_W];
          place_fine_q[y*POS_W+:POS_W] <= {
            {(POS_W - PGW_TAP_W) {1'b0}}, edge_left[y*PGW_TAP_W+:PGW_TAP_W]
          } - {{(POS_W - PGW_TAP_W) {1'b0}}, offset_q};
        end
        placed_q <= {PGW_BYTES{1'b0}};
      end else if (place_step) begin
        place_fine_q <= place_fine_next;
        place_coarse_q <= place_coarse_next;
        placed_q <= placed_next;
      end
    end
  end

  assign placed_all = (placed_q == {PGW_BYTES{1'b1}});

  // Gather the final codes of every byte
  reg signed [POS_W-1:0] fine_final;
  reg signed [POS_W-1:0] sampler_sum;
  always @(*) begin
    wdqs_lanes = {PGW_LANE_CODES_W{1'b0}};
    coarse_lanes = {PGW_LANE_CODES_W{1'b0}};
    gate_lanes = {PGW_LANE_CODES_W{1'b0}};
    sampler_lanes = {PGW_LANE_CODES_W{1'b0}};
    base_coarse_lanes = {PGW_LANE_CODES_W{1'b0}};
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      fine_final = $signed(place_fine_q[y*POS_W+:POS_W]);
      sampler_sum = fine_final + offset_wide;
      wdqs_lanes[y*PGW_TAP_W+:PGW_TAP_W] = rise_q[y*PGW_TAP_W+:PGW_TAP_W];
      coarse_lanes[y*PGW_TAP_W+:PGW_TAP_W] = {
        {(PGW_TAP_W - PGW_COARSE_W) {1'b0}}, place_coarse_q[y*PGW_COARSE_W+:PGW_COARSE_W]
      };
      base_coarse_lanes[y*PGW_TAP_W+:PGW_TAP_W] = {
        {(PGW_TAP_W - PGW_COARSE_W) {1'b0}}, base_coarse_q[y*PGW_COARSE_W+:PGW_COARSE_W]
      };
      gate_lanes[y*PGW_TAP_W+:PGW_TAP_W] = (fine_final < POS_ZERO) ? {PGW_TAP_W{1'b0}} :
          fine_final[PGW_TAP_W-1:0];
      sampler_lanes[y*PGW_TAP_W+:PGW_TAP_W] = (sampler_sum > CODE_TOP) ? {PGW_TAP_W{1'b1}} :
          sampler_sum[PGW_TAP_W-1:0];
    end
  end

endmodule
