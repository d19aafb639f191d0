// Edge search engine

module pgw_edge (
    clk,
    rst_n,
    edge_start,
    edge_abort,
    edge_lane_en,
    edge_seed,
    edge_coarse,
    edge_hyst,
    edge_thresh,
    edge_bound,
    edge_busy,
    prb_req_valid,
    prb_req_ready,
    prb_req_mask,
    prb_req_codes,
    prb_rsp_valid,
    prb_rsp_count,
    edge_done,
    edge_left,
    edge_right,
    edge_centre,
    edge_status
);

  parameter integer NUM_LANES = 18;

  `include "pgw_defs.vh"

  input wire clk;
  input wire rst_n;

  // Control and configuration, sampled at start
  input wire edge_start;
  input wire edge_abort;
  input wire [PGW_LANES-1:0] edge_lane_en;
  input wire [PGW_LANE_CODES_W-1:0] edge_seed;
  input wire [3:0] edge_coarse;
  input wire [2:0] edge_hyst;
  input wire [PGW_CNT_W-1:0] edge_thresh;
  input wire [7:0] edge_bound;
  output wire edge_busy;

  // Probe request
  output wire prb_req_valid;
  input wire prb_req_ready;
  output wire [PGW_LANES-1:0] prb_req_mask;
  output wire [PGW_LANE_CODES_W-1:0] prb_req_codes;

  // Probe response
  input wire prb_rsp_valid;
  input wire [PGW_LANE_CNT_W-1:0] prb_rsp_count;

  // Results, held until the next start
  output wire edge_done;
  output wire [PGW_LANE_CODES_W-1:0] edge_left;
  output wire [PGW_LANE_CODES_W-1:0] edge_right;
  output wire [PGW_LANE_CODES_W-1:0] edge_centre;
  output wire [PGW_LANE_STAT_W-1:0] edge_status;

  // Engine states
  localparam integer EDGE_ST_W = 3;
  localparam [EDGE_ST_W-1:0] EDGE_IDLE = 3'd0;
  localparam [EDGE_ST_W-1:0] EDGE_SETTLE = 3'd1;
  localparam [EDGE_ST_W-1:0] EDGE_REQ = 3'd2;
  localparam [EDGE_ST_W-1:0] EDGE_WAIT = 3'd3;
  localparam [EDGE_ST_W-1:0] EDGE_EVAL = 3'd4;

  localparam integer RUN_W = 3;
  localparam integer BOUND_W = 8;
  localparam integer STEP_W = 4;

  reg [EDGE_ST_W-1:0] edge_state_q;
  reg [STEP_W-1:0] edge_step_q;
  reg [RUN_W-1:0] edge_hyst_q;
  reg [RUN_W-1:0] edge_hyst_m1_q;
  reg [PGW_CNT_W-1:0] edge_thresh_q;
  reg [BOUND_W-1:0] edge_bound_q;
  reg [PGW_LANES-1:0] edge_pass_q;
  reg [PGW_LANES-1:0] edge_mask_q;
  reg edge_req_valid_q;
  reg edge_issue_q;
  reg edge_done_q;

  wire [PGW_LANES-1:0] lane_en_built;
  wire [PGW_LANES-1:0] lane_probe;
  wire [PGW_LANES-1:0] lane_busy;
  wire [PGW_LANES-1:0] lane_pass;
  wire [RUN_W-1:0] hyst_eff;
  wire edge_accept;
  wire edge_issue;
  wire edge_eval;
  wire any_busy;
  wire any_probe;

  // Accept a start only while idle
  assign edge_accept = edge_start && !edge_abort && (edge_state_q == EDGE_IDLE);
  assign edge_issue = edge_req_valid_q && prb_req_ready;
  assign edge_eval = (edge_state_q == EDGE_EVAL);
  assign any_busy = |lane_busy;
  assign any_probe = |lane_probe;
  assign hyst_eff = (edge_hyst == {RUN_W{1'b0}}) ? {{(RUN_W - 1) {1'b0}}, 1'b1} : edge_hyst;

  // Count a probe in the lanes a clock after it is taken, so that the ready
  // from the owner select does not reach every lane's bound count. The lanes
  // stay in their probe states until the answer is evaluated, which is at
  // least two clocks after the issue.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_issue_q <= 1'b0;
    end else begin
      edge_issue_q <= edge_issue;
    end
  end

  // Compare every count with the threshold
  genvar l;
  generate
    for (l = 0; l < PGW_LANES; l = l + 1) begin : g_pass
      assign lane_pass[l] = (prb_rsp_count[l*PGW_CNT_W+:PGW_CNT_W] >= edge_thresh_q);
    end
  endgenerate

  // Sample the configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_step_q <= {{(STEP_W - 1) {1'b0}}, 1'b1};
      edge_hyst_q <= {{(RUN_W - 1) {1'b0}}, 1'b1};
      edge_hyst_m1_q <= {RUN_W{1'b0}};
      edge_thresh_q <= {PGW_CNT_W{1'b0}};
      edge_bound_q <= {BOUND_W{1'b0}};
    end else if (edge_accept) begin
      edge_step_q <= (edge_coarse == {STEP_W{1'b0}}) ? {{(STEP_W - 1) {1'b0}}, 1'b1} : edge_coarse;
      edge_hyst_q <= hyst_eff;
      edge_hyst_m1_q <= hyst_eff - 1'b1;
      edge_thresh_q <= edge_thresh;
      edge_bound_q <= edge_bound;
    end
  end

  // Sequence the probes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_state_q <= EDGE_IDLE;
      edge_pass_q <= {PGW_LANES{1'b0}};
      edge_mask_q <= {PGW_LANES{1'b0}};
      edge_req_valid_q <= 1'b0;
      edge_done_q <= 1'b0;
    end else begin
      edge_done_q <= 1'b0;
      if (edge_abort) begin
        edge_state_q <= EDGE_IDLE;
        edge_req_valid_q <= 1'b0;
      end else begin
        case (edge_state_q)
          EDGE_IDLE: begin
            if (edge_accept) begin
              if (lane_en_built == {PGW_LANES{1'b0}}) begin
                edge_done_q <= 1'b1;
              end else begin
                edge_state_q <= EDGE_SETTLE;
              end
            end
          end

          EDGE_SETTLE: begin
            if (!any_busy) begin
              if (any_probe) begin
                edge_mask_q <= lane_probe;
                edge_req_valid_q <= 1'b1;
                edge_state_q <= EDGE_REQ;
              end else begin
                edge_done_q  <= 1'b1;
                edge_state_q <= EDGE_IDLE;
              end
            end
          end

          EDGE_REQ: begin
            if (prb_req_ready) begin
              edge_req_valid_q <= 1'b0;
              edge_state_q <= EDGE_WAIT;
            end
          end

          EDGE_WAIT: begin
            if (prb_rsp_valid) begin
              edge_pass_q  <= lane_pass;
              edge_state_q <= EDGE_EVAL;
            end
          end

          EDGE_EVAL: begin
            edge_state_q <= EDGE_SETTLE;
          end

          default: begin
            edge_state_q <= EDGE_IDLE;
          end
        endcase
      end
    end
  end

  // Lanes
  generate
    for (l = 0; l < PGW_LANES; l = l + 1) begin : g_lane
      if (l < NUM_LANES) begin : g_built
        assign lane_en_built[l] = edge_lane_en[l];

        pgw_edge_lane u_lane (
            .clk(clk),
            .rst_n(rst_n),
            .lane_start(edge_accept),
            .lane_abort(edge_abort),
            .lane_en(edge_lane_en[l]),
            .lane_seed(edge_seed[l*PGW_TAP_W+:PGW_TAP_W]),
            .cfg_step(edge_step_q),
            .cfg_hyst(edge_hyst_q),
            .cfg_hyst_m1(edge_hyst_m1_q),
            .cfg_bound(edge_bound_q),
            .lane_issue(edge_issue_q),
            .lane_eval(edge_eval),
            .lane_pass(edge_pass_q[l]),
            .lane_probe(lane_probe[l]),
            .lane_busy(lane_busy[l]),
            .lane_code(prb_req_codes[l*PGW_TAP_W+:PGW_TAP_W]),
            .lane_left(edge_left[l*PGW_TAP_W+:PGW_TAP_W]),
            .lane_right(edge_right[l*PGW_TAP_W+:PGW_TAP_W]),
            .lane_centre(edge_centre[l*PGW_TAP_W+:PGW_TAP_W]),
            .lane_status(edge_status[l*PGW_STAT_W+:PGW_STAT_W])
        );
      end else begin : g_absent
        assign lane_en_built[l] = 1'b0;
        assign lane_probe[l] = 1'b0;
        assign lane_busy[l] = 1'b0;
        assign prb_req_codes[l*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b0}};
        assign edge_left[l*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b0}};
        assign edge_right[l*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b0}};
        assign edge_centre[l*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b0}};
        assign edge_status[l*PGW_STAT_W+:PGW_STAT_W] = {PGW_STAT_W{1'b0}};
      end
    end
  endgenerate

  assign edge_busy = (edge_state_q != EDGE_IDLE);
  assign edge_done = edge_done_q;
  assign prb_req_valid = edge_req_valid_q;
  assign prb_req_mask = edge_mask_q;

endmodule
