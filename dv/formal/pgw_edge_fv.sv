// Edge search proof wrapper

module pgw_edge_fv (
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
    prb_req_ready,
    prb_rsp_valid,
    prb_rsp_count
);

  parameter integer NUM_LANES = 2;

  `include "pgw_defs.vh"

  localparam integer COUNT_W = 9;

  input wire clk;
  input wire rst_n;
  input wire edge_start;
  input wire edge_abort;
  input wire [PGW_LANES-1:0] edge_lane_en;
  input wire [PGW_LANE_CODES_W-1:0] edge_seed;
  input wire [3:0] edge_coarse;
  input wire [2:0] edge_hyst;
  input wire [PGW_CNT_W-1:0] edge_thresh;
  input wire [7:0] edge_bound;
  input wire prb_req_ready;
  input wire prb_rsp_valid;
  input wire [PGW_LANE_CNT_W-1:0] prb_rsp_count;

  wire edge_busy;
  wire prb_req_valid;
  wire [PGW_LANES-1:0] prb_req_mask;
  wire [PGW_LANE_CODES_W-1:0] prb_req_codes;
  wire edge_done;
  wire [PGW_LANE_CODES_W-1:0] edge_left;
  wire [PGW_LANE_CODES_W-1:0] edge_right;
  wire [PGW_LANE_CODES_W-1:0] edge_centre;
  wire [PGW_LANE_STAT_W-1:0] edge_status;

  pgw_edge #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .edge_start(edge_start),
      .edge_abort(edge_abort),
      .edge_lane_en(edge_lane_en),
      .edge_seed(edge_seed),
      .edge_coarse(edge_coarse),
      .edge_hyst(edge_hyst),
      .edge_thresh(edge_thresh),
      .edge_bound(edge_bound),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid),
      .prb_req_ready(prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .prb_rsp_valid(prb_rsp_valid),
      .prb_rsp_count(prb_rsp_count),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status)
  );

  wire start_taken = edge_start && !edge_abort && !edge_busy;
  wire probe_issue = prb_req_valid && prb_req_ready;

  // Track the search, the probe in flight and the probes of each lane
  reg past_valid = 1'b0;
  reg run_open;
  reg probe_open;
  reg [7:0] bound_q;
  reg [PGW_LANES-1:0] lane_en_q;
  reg [COUNT_W-1:0] probes_q;
  reg [COUNT_W-1:0] lane_probes_q[NUM_LANES];
  integer l;

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open <= 1'b0;
      probe_open <= 1'b0;
      bound_q <= 8'd0;
      lane_en_q <= '0;
      probes_q <= '0;
      for (l = 0; l < NUM_LANES; l = l + 1) lane_probes_q[l] <= '0;
    end else begin
      if (start_taken) begin
        run_open  <= 1'b1;
        bound_q   <= edge_bound;
        lane_en_q <= edge_lane_en;
        probes_q  <= '0;
        for (l = 0; l < NUM_LANES; l = l + 1) lane_probes_q[l] <= '0;
      end else begin
        if (edge_abort || edge_done) run_open <= 1'b0;
        if (probe_issue && (probes_q != '1)) probes_q <= probes_q + 1'b1;
        for (l = 0; l < NUM_LANES; l = l + 1) begin
          if (probe_issue && prb_req_mask[l] && (lane_probes_q[l] != '1)) begin
            lane_probes_q[l] <= lane_probes_q[l] + 1'b1;
          end
        end
      end
      if (edge_abort) probe_open <= 1'b0;
      else if (probe_issue) probe_open <= 1'b1;
      else if (prb_rsp_valid) probe_open <= 1'b0;
    end
  end

  // Keep to the owner's side of the probe port
  always @(*) begin
    if (!past_valid) assume (!rst_n);
    if (edge_start) assume (!edge_busy);
    if (prb_rsp_valid) assume (probe_open && !probe_issue);
  end

  // Probe each lane at most its bound and only while it is enabled
  always @(posedge clk) begin
    if (rst_n) begin
      a_probes_bound : assert (probes_q <= {1'b0, bound_q});
      a_mask_enabled : assert (!prb_req_valid || ((prb_req_mask & ~lane_en_q) == '0));
      a_req_in_run : assert (!prb_req_valid || run_open);
      a_done_in_run : assert (!edge_done || run_open);
    end
  end

  // Tie the unit's sampled bound to the one seen at the start
`ifdef PGW_FV_LEMMAS
  always @(posedge clk) begin
    if (rst_n) begin
      l_bound : assert (!edge_busy || (u_dut.edge_bound_q == bound_q));
      l_busy : assert (!edge_busy || run_open);
      l_req_state : assert (prb_req_valid == (u_dut.edge_state_q == 3'd2));
      l_open_state : assert (probe_open == (u_dut.edge_state_q == 3'd3));
      l_mask_some : assert (!prb_req_valid || (prb_req_mask != '0));
      l_mask_probe : assert (!prb_req_valid || (prb_req_mask == u_dut.lane_probe));
    end
  end
`endif

  genvar g;
  generate
    for (g = 0; g < NUM_LANES; g = g + 1) begin : g_lane
      always @(posedge clk) begin
        if (rst_n) begin
          a_lane_bound : assert (lane_probes_q[g] <= {1'b0, bound_q});
`ifdef PGW_FV_LEMMAS
          l_lane_count :
          assert (!(u_dut.lane_probe[g] || u_dut.lane_busy[g]) ||
                  ({1'b0, u_dut.g_lane[g].g_built.u_lane.lane_count_q} +
                   (u_dut.edge_issue_q && u_dut.lane_probe[g]) == lane_probes_q[g]));
          l_lane_enabled : assert (!(u_dut.lane_probe[g] || u_dut.lane_busy[g]) || lane_en_q[g]);
          l_lane_all :
          assert (!(u_dut.lane_probe[g] || u_dut.lane_busy[g]) || (lane_probes_q[g] == probes_q));
          l_lane_below :
          assert (!prb_req_valid || !prb_req_mask[g] || (lane_probes_q[g] < {1'b0, bound_q}));
`endif
        end
      end
    end
  endgenerate

endmodule
