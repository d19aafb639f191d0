// Edge lane reset miter

module tb_m0007_miter (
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
    lane_pass
);

  `include "pgw_defs.vh"

  localparam integer RUN_W = 3;
  localparam integer BOUND_W = 8;
  localparam integer STEP_W = 4;
  localparam integer OUT_W = 2 + 4 * PGW_TAP_W + PGW_STAT_W;

  input wire clk;
  input wire rst_n;
  input wire lane_start;
  input wire lane_abort;
  input wire lane_en;
  input wire [PGW_TAP_W-1:0] lane_seed;
  input wire [STEP_W-1:0] cfg_step;
  input wire [RUN_W-1:0] cfg_hyst;
  input wire [RUN_W-1:0] cfg_hyst_m1;
  input wire [BOUND_W-1:0] cfg_bound;
  input wire lane_issue;
  input wire lane_eval;
  input wire lane_pass;

  wire orig_probe;
  wire orig_busy;
  wire [PGW_TAP_W-1:0] orig_code;
  wire [PGW_TAP_W-1:0] orig_left;
  wire [PGW_TAP_W-1:0] orig_right;
  wire [PGW_TAP_W-1:0] orig_centre;
  wire [PGW_STAT_W-1:0] orig_status;
  wire mut_probe;
  wire mut_busy;
  wire [PGW_TAP_W-1:0] mut_code;
  wire [PGW_TAP_W-1:0] mut_left;
  wire [PGW_TAP_W-1:0] mut_right;
  wire [PGW_TAP_W-1:0] mut_centre;
  wire [PGW_STAT_W-1:0] mut_status;
  wire [OUT_W-1:0] orig_out;
  wire [OUT_W-1:0] mut_out;

  // Original lane
  pgw_edge_lane u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .lane_start(lane_start),
      .lane_abort(lane_abort),
      .lane_en(lane_en),
      .lane_seed(lane_seed),
      .cfg_step(cfg_step),
      .cfg_hyst(cfg_hyst),
      .cfg_hyst_m1(cfg_hyst_m1),
      .cfg_bound(cfg_bound),
      .lane_issue(lane_issue),
      .lane_eval(lane_eval),
      .lane_pass(lane_pass),
      .lane_probe(orig_probe),
      .lane_busy(orig_busy),
      .lane_code(orig_code),
      .lane_left(orig_left),
      .lane_right(orig_right),
      .lane_centre(orig_centre),
      .lane_status(orig_status)
  );

  // Mutant lane
  pgw_edge_lane_mut u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .lane_start(lane_start),
      .lane_abort(lane_abort),
      .lane_en(lane_en),
      .lane_seed(lane_seed),
      .cfg_step(cfg_step),
      .cfg_hyst(cfg_hyst),
      .cfg_hyst_m1(cfg_hyst_m1),
      .cfg_bound(cfg_bound),
      .lane_issue(lane_issue),
      .lane_eval(lane_eval),
      .lane_pass(lane_pass),
      .lane_probe(mut_probe),
      .lane_busy(mut_busy),
      .lane_code(mut_code),
      .lane_left(mut_left),
      .lane_right(mut_right),
      .lane_centre(mut_centre),
      .lane_status(mut_status)
  );

  assign orig_out = {
    orig_probe, orig_busy, orig_code, orig_left, orig_right, orig_centre, orig_status
  };
  assign mut_out = {mut_probe, mut_busy, mut_code, mut_left, mut_right, mut_centre, mut_status};

  // Hold reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @* begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Compare every output in every cycle
  always @* begin
    assert (orig_out == mut_out);
  end

endmodule
