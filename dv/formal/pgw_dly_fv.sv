// Delay register proof wrapper

module pgw_dly_fv (
    clk,
    rst_n,
    dfi_window_open,
    csr_default_code,
    csr_step_limit,
    csr_vref_ca_boot,
    csr_vref_dq_boot,
    csr_hvref_boot,
    dly_fsp,
    dly_dev_reset,
    dly_commit_ca,
    dly_commit_dq,
    dly_commit_rank,
    dly_commit_code,
    dly_req_valid,
    dly_req_op,
    dly_req_rank,
    dly_req_group,
    dly_req_mask,
    dly_req_codes,
    dly_rd_rank,
    dly_rd_slot,
    dly_taps_per_ck
);

  parameter integer NUM_RANK = 1;
  parameter integer LIMIT_LANE = 0;

  `include "pgw_defs.vh"

  localparam integer CODES_W = NUM_RANK * (PGW_CA_W + 1 + 3 * PGW_BYTES + 2 * PGW_LANES) *
      PGW_TAP_W + NUM_RANK * PGW_BYTES * PGW_COARSE_W + PGW_VCODE_W;
  localparam integer WDQ_W = NUM_RANK * PGW_LANES * PGW_TAP_W;
  localparam integer DLY_REQ_W = 3 + 1 + PGW_GRP_W + PGW_LANES + PGW_LANE_CODES_W;

  input wire clk;
  input wire rst_n;
  input wire dfi_window_open;
  input wire [PGW_TAP_W-1:0] csr_default_code;
  input wire [3:0] csr_step_limit;
  input wire [PGW_VCODE_W-1:0] csr_vref_ca_boot;
  input wire [PGW_VCODE_W-1:0] csr_vref_dq_boot;
  input wire [PGW_VCODE_W-1:0] csr_hvref_boot;
  input wire dly_fsp;
  input wire dly_dev_reset;
  input wire dly_commit_ca;
  input wire dly_commit_dq;
  input wire dly_commit_rank;
  input wire [PGW_VCODE_W-1:0] dly_commit_code;
  input wire dly_req_valid;
  input wire [2:0] dly_req_op;
  input wire dly_req_rank;
  input wire [PGW_GRP_W-1:0] dly_req_group;
  input wire [PGW_LANES-1:0] dly_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] dly_req_codes;
  input wire dly_rd_rank;
  input wire [PGW_SLOT_W-1:0] dly_rd_slot;
  input wire [7:0] dly_taps_per_ck;

  wire dly_req_ready;
  wire dly_rsp_valid;
  wire dly_rsp_at_target;
  wire dly_rsp_sat;
  wire [PGW_TAP_W-1:0] dly_rd_data;
  wire [NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] dly_ca_code;
  wire [NUM_RANK*PGW_TAP_W-1:0] dly_cs_code;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_wdqs_code;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_gate_code;
  wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] dly_gate_coarse;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_trk_code;
  wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] dly_rdq_code;
  wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] dly_wdq_code;
  wire [PGW_VCODE_W-1:0] dly_hvref_code;
  wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_ca;
  wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_dq;

  pgw_dly #(
      .NUM_RANK(NUM_RANK)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .dfi_window_open(dfi_window_open),
      .csr_default_code(csr_default_code),
      .csr_step_limit(csr_step_limit),
      .csr_vref_ca_boot(csr_vref_ca_boot),
      .csr_vref_dq_boot(csr_vref_dq_boot),
      .csr_hvref_boot(csr_hvref_boot),
      .dly_fsp(dly_fsp),
      .dly_dev_reset(dly_dev_reset),
      .dly_commit_ca(dly_commit_ca),
      .dly_commit_dq(dly_commit_dq),
      .dly_commit_rank(dly_commit_rank),
      .dly_commit_code(dly_commit_code),
      .dly_req_valid(dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .dly_req_op(dly_req_op),
      .dly_req_rank(dly_req_rank),
      .dly_req_group(dly_req_group),
      .dly_req_mask(dly_req_mask),
      .dly_req_codes(dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .dly_rsp_at_target(dly_rsp_at_target),
      .dly_rd_rank(dly_rd_rank),
      .dly_rd_slot(dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .dly_ca_code(dly_ca_code),
      .dly_cs_code(dly_cs_code),
      .dly_wdqs_code(dly_wdqs_code),
      .dly_gate_code(dly_gate_code),
      .dly_gate_coarse(dly_gate_coarse),
      .dly_trk_code(dly_trk_code),
      .dly_rdq_code(dly_rdq_code),
      .dly_wdq_code(dly_wdq_code),
      .dly_hvref_code(dly_hvref_code),
      .dly_vref_ca(dly_vref_ca),
      .dly_vref_dq(dly_vref_dq),
      .dly_taps_per_ck(dly_taps_per_ck),
      .dly_rsp_sat(dly_rsp_sat)
  );

  wire [CODES_W-1:0] phy_codes = {
    dly_ca_code,
    dly_cs_code,
    dly_wdqs_code,
    dly_gate_code,
    dly_gate_coarse,
    dly_trk_code,
    dly_rdq_code,
    dly_wdq_code,
    dly_hvref_code
  };
  wire req_fire = dly_req_valid && dly_req_ready;
  wire [DLY_REQ_W-1:0] req_payload = {
    dly_req_op, dly_req_rank, dly_req_group, dly_req_mask, dly_req_codes
  };

  // Hold the previous clock and the request in flight
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg past_window;
  reg past_wait;
  reg [DLY_REQ_W-1:0] past_payload;
  reg [3:0] past_step_limit;
  reg [CODES_W-1:0] past_codes;
  reg [WDQ_W-1:0] past_wdq;
  reg [WDQ_W-1:0] start_wdq;
  reg req_open;
  reg [2:0] open_op;
  reg limit_in_flight_q;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    past_window <= dfi_window_open;
    past_wait <= dly_req_valid && !dly_req_ready;
    past_payload <= req_payload;
    past_step_limit <= csr_step_limit;
    past_codes <= phy_codes;
    past_wdq <= dly_wdq_code;
    limit_in_flight_q <= (req_fire && (dly_req_op == PGW_DLY_APPLY_LIMIT)) ||
        (req_open && (open_op == PGW_DLY_APPLY_LIMIT));
    if (req_fire && (dly_req_op == PGW_DLY_APPLY_LIMIT)) start_wdq <= dly_wdq_code;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_open <= 1'b0;
      open_op  <= 3'd0;
    end else if (req_fire) begin
      req_open <= 1'b1;
      open_op  <= dly_req_op;
    end else if (dly_rsp_valid) begin
      req_open <= 1'b0;
    end
  end

  wire checked = past_valid && past_rst_n && rst_n;

  // Keep to the request port protocol of the owners
  always @(*) begin
    if (!past_valid) assume (!rst_n);
    if (dly_req_valid) assume (!dly_req_rank);
    if (checked && past_wait) assume (dly_req_valid && (req_payload == past_payload));
    if (checked && (req_open || past_wait)) assume (csr_step_limit == past_step_limit);
  end

  // Find each write DQ lane that moved further than the limit in a clock
  reg [NUM_RANK*PGW_LANES-1:0] lane_overstep_clock;
  integer l;
  integer m;

  always @(*) begin
    for (l = 0; l < NUM_RANK * PGW_LANES; l = l + 1) begin
      lane_overstep_clock[l] = (dly_wdq_code[l*PGW_TAP_W+:PGW_TAP_W] > past_wdq[l*PGW_TAP_W+:PGW_TAP_W]) ?
          (dly_wdq_code[l*PGW_TAP_W+:PGW_TAP_W] - past_wdq[l*PGW_TAP_W+:PGW_TAP_W] >
          {3'd0, past_step_limit}) :
          (past_wdq[l*PGW_TAP_W+:PGW_TAP_W] - dly_wdq_code[l*PGW_TAP_W+:PGW_TAP_W] >
          {3'd0, past_step_limit});
    end
  end

  // Find each write DQ lane that moved further than the limit since the request
  reg [NUM_RANK*PGW_LANES-1:0] lane_overstep_total;

  always @(*) begin
    for (m = 0; m < NUM_RANK * PGW_LANES; m = m + 1) begin
      lane_overstep_total[m] = (dly_wdq_code[m*PGW_TAP_W+:PGW_TAP_W] > start_wdq[m*PGW_TAP_W+:PGW_TAP_W]) ?
          (dly_wdq_code[m*PGW_TAP_W+:PGW_TAP_W] - start_wdq[m*PGW_TAP_W+:PGW_TAP_W] >
          {3'd0, past_step_limit}) :
          (start_wdq[m*PGW_TAP_W+:PGW_TAP_W] - dly_wdq_code[m*PGW_TAP_W+:PGW_TAP_W] >
          {3'd0, past_step_limit});
    end
  end

  always @(posedge clk) begin
    if (checked) begin
`ifdef PGW_FV_WINDOW
      a_codes_in_window : assert (past_window || (phy_codes == past_codes));
`endif
`ifdef PGW_FV_LIMIT
      a_limit_step : assert (!limit_in_flight_q || !lane_overstep_clock[LIMIT_LANE]);
`endif
`ifdef PGW_FV_LIMIT_TOTAL
      a_limit_total : assert (!limit_in_flight_q || !lane_overstep_total[LIMIT_LANE]);
`endif
`ifdef PGW_FV_PORT
      a_one_in_flight : assert (!(req_fire && req_open));
      a_rsp_in_flight : assert (!dly_rsp_valid || req_open);
`endif
    end
  end

endmodule
