// Edge search lane

module pgw_edge_lane (
    clk,
    rst_n,
    lane_start,
    lane_abort,
    lane_en,
    lane_seed,
    cfg_step,
    cfg_hyst,
    cfg_hyst_m1,
    cfg_bound,
    lane_issue,
    lane_eval,
    lane_pass,
    lane_probe,
    lane_busy,
    lane_code,
    lane_left,
    lane_right,
    lane_centre,
    lane_status
);

  `include "pgw_defs.vh"

  // Lane states
  localparam integer LANE_ST_W = 5;
  localparam [LANE_ST_W-1:0] LANE_IDLE = 5'd0;
  localparam [LANE_ST_W-1:0] LANE_INIT = 5'd1;
  localparam [LANE_ST_W-1:0] LANE_SEED = 5'd2;
  localparam [LANE_ST_W-1:0] LANE_SCAN = 5'd3;
  localparam [LANE_ST_W-1:0] LANE_RCOARSE = 5'd4;
  localparam [LANE_ST_W-1:0] LANE_RBINARY = 5'd5;
  localparam [LANE_ST_W-1:0] LANE_RLINEAR = 5'd6;
  localparam [LANE_ST_W-1:0] LANE_LCOARSE = 5'd7;
  localparam [LANE_ST_W-1:0] LANE_LBINARY = 5'd8;
  localparam [LANE_ST_W-1:0] LANE_LLINEAR = 5'd9;
  localparam [LANE_ST_W-1:0] LANE_RCOARSE_NEXT = 5'd10;
  localparam [LANE_ST_W-1:0] LANE_RBINARY_NEXT = 5'd11;
  localparam [LANE_ST_W-1:0] LANE_LCOARSE_NEXT = 5'd12;
  localparam [LANE_ST_W-1:0] LANE_LBINARY_NEXT = 5'd13;
  localparam [LANE_ST_W-1:0] LANE_CENTRE = 5'd14;
  localparam [LANE_ST_W-1:0] LANE_END = 5'd15;

  localparam integer SUM_W = PGW_TAP_W + 1;
  localparam integer RUN_W = 3;
  localparam integer BOUND_W = 8;
  localparam integer STEP_W = 4;
  localparam [PGW_TAP_W-1:0] CODE_MIN = {PGW_TAP_W{1'b0}};
  localparam [PGW_TAP_W-1:0] CODE_MAX = PGW_TAP_MAX[PGW_TAP_W-1:0];
  localparam [SUM_W-1:0] SPAN_ONE = {{(SUM_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // Control and configuration
  input wire lane_start;
  input wire lane_abort;
  input wire lane_en;
  input wire [PGW_TAP_W-1:0] lane_seed;
  input wire [STEP_W-1:0] cfg_step;
  input wire [RUN_W-1:0] cfg_hyst;
  input wire [RUN_W-1:0] cfg_hyst_m1;
  input wire [BOUND_W-1:0] cfg_bound;

  // Probe handshake
  input wire lane_issue;
  input wire lane_eval;
  input wire lane_pass;
  output wire lane_probe;
  output wire lane_busy;
  output wire [PGW_TAP_W-1:0] lane_code;

  // Results
  output wire [PGW_TAP_W-1:0] lane_left;
  output wire [PGW_TAP_W-1:0] lane_right;
  output wire [PGW_TAP_W-1:0] lane_centre;
  output wire [PGW_STAT_W-1:0] lane_status;

  reg [LANE_ST_W-1:0] lane_state_q;
  reg [PGW_TAP_W-1:0] lane_seed_q;
  reg [PGW_TAP_W-1:0] lane_code_q;
  reg [PGW_TAP_W-1:0] lane_first_q;
  reg [PGW_TAP_W-1:0] lane_pass_code_q;
  reg [PGW_TAP_W-1:0] lane_fail_code_q;
  reg [RUN_W-1:0] lane_run_q;
  reg [BOUND_W-1:0] lane_count_q;
  reg [PGW_TAP_W-1:0] lane_left_q;
  reg [PGW_TAP_W-1:0] lane_right_q;
  reg [PGW_TAP_W-1:0] lane_centre_q;
  reg lane_left_found_q;
  reg lane_right_found_q;
  reg [PGW_STAT_W-1:0] lane_status_q;

  reg [LANE_ST_W-1:0] lane_state_d;
  reg [PGW_TAP_W-1:0] lane_code_d;
  reg [PGW_TAP_W-1:0] lane_first_d;
  reg [PGW_TAP_W-1:0] lane_pass_code_d;
  reg [PGW_TAP_W-1:0] lane_fail_code_d;
  reg [RUN_W-1:0] lane_run_d;
  reg [BOUND_W-1:0] lane_count_d;
  reg [PGW_TAP_W-1:0] lane_left_d;
  reg [PGW_TAP_W-1:0] lane_right_d;
  reg [PGW_TAP_W-1:0] lane_centre_d;
  reg lane_left_found_d;
  reg lane_right_found_d;
  reg [PGW_STAT_W-1:0] lane_status_d;
  reg lane_go;
  reg [LANE_ST_W-1:0] lane_go_state;
  reg [PGW_TAP_W-1:0] lane_go_code;
  reg lane_no_pass;

  wire [PGW_TAP_W-1:0] probe_code;
  wire [PGW_TAP_W-1:0] pass_code;
  wire [PGW_TAP_W-1:0] fail_code;
  wire [SUM_W-1:0] step_ext;
  wire [SUM_W-1:0] probe_up_sum;
  wire [SUM_W-1:0] pass_up_sum;
  wire [SUM_W-1:0] pass_down_diff;
  wire [SUM_W-1:0] mid_sum;
  wire [SUM_W-1:0] span_up;
  wire [SUM_W-1:0] span_down;
  wire [SUM_W-1:0] centre_sum;
  wire [PGW_TAP_W-1:0] probe_up_code;
  wire [PGW_TAP_W-1:0] pass_up_code;
  wire [PGW_TAP_W-1:0] pass_down_code;
  wire [PGW_TAP_W-1:0] mid_code;
  wire [PGW_TAP_W-1:0] run_top_code;
  wire [PGW_TAP_W-1:0] run_bottom_code;
  wire [RUN_W-1:0] run_next;
  wire run_found;
  wire span_up_wide;
  wire span_down_wide;
  wire bound_hit;
  wire state_probe;
  wire state_busy;
  wire unused_sum_lsb;

  assign probe_code = lane_code_q;
  assign pass_code = lane_pass_code_q;
  assign fail_code = lane_fail_code_q;

  // Step from the probed code and the last passing code
  assign step_ext = {{(SUM_W - STEP_W) {1'b0}}, cfg_step};
  assign probe_up_sum = {1'b0, probe_code} + step_ext;
  assign pass_up_sum = {1'b0, pass_code} + step_ext;
  assign pass_down_diff = {1'b0, pass_code} - step_ext;
  assign probe_up_code = probe_up_sum[PGW_TAP_W] ? CODE_MAX : probe_up_sum[PGW_TAP_W-1:0];
  assign pass_up_code = pass_up_sum[PGW_TAP_W] ? CODE_MAX : pass_up_sum[PGW_TAP_W-1:0];
  assign pass_down_code = pass_down_diff[PGW_TAP_W] ? CODE_MIN : pass_down_diff[PGW_TAP_W-1:0];

  // Split the pass and fail codes
  assign mid_sum = {1'b0, pass_code} + {1'b0, fail_code};
  assign mid_code = mid_sum[PGW_TAP_W:1];
  assign span_up = {1'b0, fail_code} - {1'b0, pass_code};
  assign span_down = {1'b0, pass_code} - {1'b0, fail_code};
  assign span_up_wide = !span_up[PGW_TAP_W] && (span_up > SPAN_ONE);
  assign span_down_wide = !span_down[PGW_TAP_W] && (span_down > SPAN_ONE);

  // Count passing runs
  assign run_next = lane_pass ? lane_run_q + 1'b1 : {RUN_W{1'b0}};
  assign run_found = lane_pass && (run_next == cfg_hyst);
  assign run_top_code = probe_code + {{(PGW_TAP_W - RUN_W) {1'b0}}, cfg_hyst_m1};
  assign run_bottom_code = probe_code - {{(PGW_TAP_W - RUN_W) {1'b0}}, cfg_hyst_m1};

  assign bound_hit = (lane_count_q == cfg_bound);
  assign centre_sum = {1'b0, lane_left_q} + {1'b0, lane_right_q};

  // Halve the sums, which drops their lowest bits
  assign unused_sum_lsb = mid_sum[0] ^ centre_sum[0];

  // Decode state groups
  assign state_probe = (lane_state_q >= LANE_SEED) && (lane_state_q <= LANE_LLINEAR);
  assign state_busy = (lane_state_q == LANE_INIT) ||
      ((lane_state_q >= LANE_RCOARSE_NEXT) && (lane_state_q <= LANE_CENTRE));

  // Search step
  always @* begin
    lane_state_d = lane_state_q;
    lane_code_d = lane_code_q;
    lane_first_d = lane_first_q;
    lane_pass_code_d = lane_pass_code_q;
    lane_fail_code_d = lane_fail_code_q;
    lane_run_d = lane_run_q;
    lane_count_d = lane_count_q;
    lane_left_d = lane_left_q;
    lane_right_d = lane_right_q;
    lane_centre_d = lane_centre_q;
    lane_left_found_d = lane_left_found_q;
    lane_right_found_d = lane_right_found_q;
    lane_status_d = lane_status_q;
    lane_go = 1'b0;
    lane_go_state = lane_state_q;
    lane_go_code = lane_code_q;
    lane_no_pass = 1'b0;

    if (state_probe && lane_issue) begin
      lane_count_d = lane_count_q + 1'b1;
    end

    case (lane_state_q)
      LANE_INIT: begin
        lane_go = 1'b1;
        lane_go_state = LANE_SEED;
        lane_go_code = lane_seed_q;
      end

      LANE_SEED: begin
        if (lane_eval) begin
          if (lane_pass) begin
            lane_first_d = probe_code;
            lane_pass_code_d = probe_code;
            lane_state_d = LANE_RCOARSE_NEXT;
          end else begin
            lane_go = 1'b1;
            lane_go_state = LANE_SCAN;
            lane_go_code = CODE_MIN;
          end
        end
      end

      LANE_SCAN: begin
        if (lane_eval) begin
          if (lane_pass) begin
            lane_first_d = probe_code;
            lane_pass_code_d = probe_code;
            lane_state_d = LANE_RCOARSE_NEXT;
          end else if (probe_code == CODE_MAX) begin
            lane_no_pass = 1'b1;
          end else begin
            lane_go = 1'b1;
            lane_go_state = LANE_SCAN;
            lane_go_code = probe_up_code;
          end
        end
      end

      LANE_RCOARSE, LANE_LCOARSE: begin
        if (lane_eval) begin
          if (lane_pass) begin
            lane_pass_code_d = probe_code;
            lane_state_d = (lane_state_q == LANE_RCOARSE) ? LANE_RCOARSE_NEXT : LANE_LCOARSE_NEXT;
          end else begin
            lane_fail_code_d = probe_code;
            lane_state_d = (lane_state_q == LANE_RCOARSE) ? LANE_RBINARY_NEXT : LANE_LBINARY_NEXT;
          end
        end
      end

      LANE_RBINARY, LANE_LBINARY: begin
        if (lane_eval) begin
          if (lane_pass) begin
            lane_pass_code_d = probe_code;
          end else begin
            lane_fail_code_d = probe_code;
          end
          lane_state_d = (lane_state_q == LANE_RBINARY) ? LANE_RBINARY_NEXT : LANE_LBINARY_NEXT;
        end
      end

      LANE_RLINEAR: begin
        if (lane_eval) begin
          lane_run_d = run_next;
          if (run_found) begin
            lane_right_d = run_top_code;
            lane_right_found_d = 1'b1;
            lane_pass_code_d = lane_first_q;
            lane_state_d = LANE_LCOARSE_NEXT;
          end else if (probe_code == CODE_MIN) begin
            lane_no_pass = 1'b1;
          end else begin
            lane_go = 1'b1;
            lane_go_state = LANE_RLINEAR;
            lane_go_code = probe_code - 1'b1;
          end
        end
      end

      LANE_LLINEAR: begin
        if (lane_eval) begin
          lane_run_d = run_next;
          if (run_found) begin
            lane_left_d = run_bottom_code;
            lane_left_found_d = 1'b1;
            lane_state_d = LANE_CENTRE;
          end else if (probe_code == CODE_MAX) begin
            lane_no_pass = 1'b1;
          end else begin
            lane_go = 1'b1;
            lane_go_state = LANE_LLINEAR;
            lane_go_code = probe_code + 1'b1;
          end
        end
      end

      LANE_RCOARSE_NEXT: begin
        if (pass_code == CODE_MAX) begin
          lane_right_d = CODE_MAX;
          lane_right_found_d = 1'b1;
          lane_status_d[PGW_EST_CLIP_HI] = 1'b1;
          lane_pass_code_d = lane_first_q;
          lane_state_d = LANE_LCOARSE_NEXT;
        end else begin
          lane_go = 1'b1;
          lane_go_state = LANE_RCOARSE;
          lane_go_code = pass_up_code;
        end
      end

      LANE_RBINARY_NEXT: begin
        lane_go = 1'b1;
        if (span_up_wide) begin
          lane_go_state = LANE_RBINARY;
          lane_go_code  = mid_code;
        end else begin
          lane_run_d = {RUN_W{1'b0}};
          lane_go_state = LANE_RLINEAR;
          lane_go_code = pass_code;
        end
      end

      LANE_LCOARSE_NEXT: begin
        if (pass_code == CODE_MIN) begin
          lane_left_d = CODE_MIN;
          lane_left_found_d = 1'b1;
          lane_status_d[PGW_EST_CLIP_LO] = 1'b1;
          lane_state_d = LANE_CENTRE;
        end else begin
          lane_go = 1'b1;
          lane_go_state = LANE_LCOARSE;
          lane_go_code = pass_down_code;
        end
      end

      LANE_LBINARY_NEXT: begin
        lane_go = 1'b1;
        if (span_down_wide) begin
          lane_go_state = LANE_LBINARY;
          lane_go_code  = mid_code;
        end else begin
          lane_run_d = {RUN_W{1'b0}};
          lane_go_state = LANE_LLINEAR;
          lane_go_code = pass_code;
        end
      end

      LANE_CENTRE: begin
        lane_centre_d = centre_sum[PGW_TAP_W:1];
        lane_state_d  = LANE_END;
      end

      default: begin
      end
    endcase

    // Probe the next code, or end at the bound without probing it
    if (lane_go) begin
      if (bound_hit) begin
        lane_status_d[PGW_EST_BOUND] = 1'b1;
        if (!lane_left_found_d) begin
          lane_left_d = lane_seed_q;
        end
        if (!lane_right_found_d) begin
          lane_right_d = lane_seed_q;
        end
        lane_state_d = LANE_CENTRE;
      end else begin
        lane_state_d = lane_go_state;
        lane_code_d  = lane_go_code;
      end
    end

    // End with no pass
    if (lane_no_pass) begin
      lane_status_d[PGW_EST_NO_PASS] = 1'b1;
      lane_left_d = lane_seed_q;
      lane_right_d = lane_seed_q;
      lane_state_d = LANE_CENTRE;
    end

    // Start or stop the search
    if (lane_abort) begin
      lane_state_d = LANE_IDLE;
    end else if (lane_start) begin
      lane_state_d = lane_en ? LANE_INIT : LANE_IDLE;
      lane_run_d = {RUN_W{1'b0}};
      lane_count_d = {BOUND_W{1'b0}};
      lane_left_d = {PGW_TAP_W{1'b0}};
      lane_right_d = {PGW_TAP_W{1'b0}};
      lane_centre_d = {PGW_TAP_W{1'b0}};
      lane_left_found_d = 1'b0;
      lane_right_found_d = 1'b0;
      lane_status_d = {PGW_STAT_W{1'b0}};
    end
  end

  // Register the lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_state_q <= LANE_IDLE;
      lane_seed_q <= {PGW_TAP_W{1'b0}};
      lane_code_q <= {PGW_TAP_W{1'b0}};
      lane_first_q <= {PGW_TAP_W{1'b0}};
      lane_pass_code_q <= {PGW_TAP_W{1'b0}};
      lane_fail_code_q <= {PGW_TAP_W{1'b0}};
      lane_run_q <= {RUN_W{1'b0}};
      lane_count_q <= {BOUND_W{1'b0}};
      lane_left_q <= {PGW_TAP_W{1'b0}};
      lane_right_q <= {PGW_TAP_W{1'b0}};
      lane_centre_q <= {PGW_TAP_W{1'b0}};
      lane_left_found_q <= 1'b0;
      lane_right_found_q <= 1'b0;
      lane_status_q <= {PGW_STAT_W{1'b0}};
    end else begin
      lane_state_q <= lane_state_d;
      if (lane_start && !lane_abort) begin
        lane_seed_q <= lane_seed;
      end
      lane_code_q <= lane_code_d;
      lane_first_q <= lane_first_d;
      lane_pass_code_q <= lane_pass_code_d;
      lane_fail_code_q <= lane_fail_code_d;
      lane_run_q <= lane_run_d;
      lane_count_q <= lane_count_d;
      lane_left_q <= lane_left_d;
      lane_right_q <= lane_right_d;
      lane_centre_q <= lane_centre_d;
      lane_left_found_q <= lane_left_found_d;
      lane_right_found_q <= lane_right_found_d;
      lane_status_q <= lane_status_d;
    end
  end

  assign lane_probe  = state_probe;
  assign lane_busy   = state_busy;
  assign lane_code   = lane_code_q;
  assign lane_left   = lane_left_q;
  assign lane_right  = lane_right_q;
  assign lane_centre = lane_centre_q;
  assign lane_status = lane_status_q;

endmodule
