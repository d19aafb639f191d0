// Edge search assertions

module pgw_edge_chk #(
    parameter integer LANES = 18,
    parameter integer TAP_W = 7,
    parameter integer STAT_W = 4,
    parameter integer EST_NO_PASS = 0,
    parameter integer EST_CLIP_LO = 1,
    parameter integer EST_CLIP_HI = 2,
    parameter integer EST_BOUND = 3
) (
    input wire clk,
    input wire rst_n,
    input wire edge_start,
    input wire edge_abort,
    input wire [LANES-1:0] edge_lane_en,
    input wire [LANES*TAP_W-1:0] edge_seed,
    input wire [7:0] edge_bound,
    input wire edge_busy,
    input wire prb_req_valid,
    input wire prb_req_ready,
    input wire [LANES-1:0] prb_req_mask,
    input wire [LANES*TAP_W-1:0] prb_req_codes,
    input wire prb_rsp_valid,
    input wire edge_done,
    input wire [LANES*TAP_W-1:0] edge_left,
    input wire [LANES*TAP_W-1:0] edge_right,
    input wire [LANES*TAP_W-1:0] edge_centre,
    input wire [LANES*STAT_W-1:0] edge_status
);

  localparam [TAP_W-1:0] CODE_MAX = {TAP_W{1'b1}};

  // Track the search independently of the unit
  reg run_open;
  reg probe_open;
  reg [LANES-1:0] lane_en_seen;
  reg [LANES-1:0] lane_dropped;
  reg [LANES*TAP_W-1:0] seed_seen;

  wire start_taken = edge_start && !edge_abort && !edge_busy;
  wire probe_issue = prb_req_valid && prb_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open <= 1'b0;
      probe_open <= 1'b0;
      lane_en_seen <= '0;
      lane_dropped <= '0;
      seed_seen <= '0;
    end else begin
      if (start_taken) begin
        run_open <= 1'b1;
        lane_en_seen <= edge_lane_en;
        lane_dropped <= '0;
        seed_seen <= edge_seed;
      end else if (edge_abort || edge_done) begin
        run_open <= 1'b0;
      end
      if (probe_issue) begin
        lane_dropped <= lane_dropped | (lane_en_seen & ~prb_req_mask);
      end

      // An abort cancels the outstanding probe, because the owner drops its
      // answer, so a response after it without a new probe is a stray one.
      if (edge_abort) begin
        probe_open <= 1'b0;
      end else if (probe_issue) begin
        probe_open <= 1'b1;
      end else if (prb_rsp_valid) begin
        probe_open <= 1'b0;
      end
    end
  end

  // Hold a probe request until it is taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prb_req_valid && !prb_req_ready && !edge_abort) |=> prb_req_valid)
  else $error("pgw_edge: prb_req_valid dropped before prb_req_ready");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prb_req_valid && !prb_req_ready && !edge_abort) |=>
      ($stable(
      prb_req_mask
  ) && $stable(
      prb_req_codes
  )))
  else $error("pgw_edge: probe payload changed while waiting for prb_req_ready");

  // Keep one probe in flight
  a_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) prb_rsp_valid |-> probe_open)
  else $error("pgw_edge: probe response without an outstanding request");

  a_one_probe :
  assert property (@(posedge clk) disable iff (!rst_n) probe_issue |-> !probe_open)
  else $error("pgw_edge: probe issued while another is outstanding");

  // Probe only enabled lanes that have not ended
  a_mask_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      prb_req_valid |-> ((prb_req_mask & ~lane_en_seen) == '0))
  else $error("pgw_edge: mask %h outside the enabled lanes %h", prb_req_mask, lane_en_seen);

  a_mask_not_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
      prb_req_valid |-> ((prb_req_mask & lane_dropped) == '0))
  else $error("pgw_edge: mask %h brings back an ended lane %h", prb_req_mask, lane_dropped);

  a_mask_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) prb_req_valid |-> (prb_req_mask != '0))
  else $error("pgw_edge: probe request with an empty mask");

  a_req_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) prb_req_valid |-> run_open)
  else $error("pgw_edge: probe request outside a search");

  // Finish each search exactly once
  a_done_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) edge_done |-> run_open)
  else $error("pgw_edge: edge_done without a started search");

  a_empty_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_taken && (edge_lane_en == '0)) |=> edge_done)
  else $error("pgw_edge: search with no lane enabled did not finish at once");

  a_busy_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) edge_busy |-> run_open)
  else $error("pgw_edge: edge_busy outside a search");

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) (run_open && !edge_done) |-> edge_busy)
  else $error("pgw_edge: edge_busy fell without edge_done or edge_abort");

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_abort |=> (!edge_busy && !prb_req_valid && !edge_done))
  else $error("pgw_edge: still busy after edge_abort");

  // Count the probes of each lane in the current search
  reg [7:0] bound_seen;
  reg [8:0] probes_seen[LANES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_seen <= '0;
      for (int k = 0; k < LANES; k++) probes_seen[k] <= '0;
    end else if (start_taken) begin
      bound_seen <= edge_bound;
      for (int k = 0; k < LANES; k++) probes_seen[k] <= '0;
    end else if (probe_issue) begin
      for (int k = 0; k < LANES; k++) begin
        if (prb_req_mask[k] && (probes_seen[k] != '1)) probes_seen[k] <= probes_seen[k] + 1'b1;
      end
    end
  end

  // Probe no lane more often than the bound
  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_bound
      a_lane_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          (probe_issue && prb_req_mask[b]) |-> (probes_seen[b] < {1'b0, bound_seen}))
      else $error("pgw_edge: lane %0d probed more than %0d times", b, bound_seen);
    end
  endgenerate

  // Start a search only while idle
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) edge_start |-> !edge_busy)
  else $error("pgw_edge: edge_start while a search is running");

  // Outcomes seen by the enabled lanes
  wire [LANES-1:0] lane_ok;
  wire [LANES-1:0] lane_no_pass;
  wire [LANES-1:0] lane_clip_lo;
  wire [LANES-1:0] lane_clip_hi;
  wire [LANES-1:0] lane_bound;

  // Check each lane's result when the search is done
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [ TAP_W-1:0] left = edge_left[l*TAP_W+:TAP_W];
      wire [ TAP_W-1:0] right = edge_right[l*TAP_W+:TAP_W];
      wire [ TAP_W-1:0] centre = edge_centre[l*TAP_W+:TAP_W];
      wire [ TAP_W-1:0] seed = seed_seen[l*TAP_W+:TAP_W];
      wire [STAT_W-1:0] status = edge_status[l*STAT_W+:STAT_W];
      wire [ TAP_W-1:0] half = TAP_W'(({1'b0, left} + {1'b0, right}) >> 1);

      a_centre :
      assert property (@(posedge clk) disable iff (!rst_n)
          (edge_done && lane_en_seen[l]) |-> (centre == half))
      else $error("pgw_edge: lane %0d centre %0d of %0d and %0d", l, centre, left, right);

      a_no_pass_seed :
      assert property (@(posedge clk) disable iff (!rst_n)
          (edge_done && lane_en_seen[l] && status[EST_NO_PASS]) |->
          ((left == seed) && (right == seed) && (centre == seed)))
      else $error("pgw_edge: lane %0d without a pass does not report its seed", l);

      a_clip_lo :
      assert property (@(posedge clk) disable iff (!rst_n)
          (edge_done && status[EST_CLIP_LO]) |->
          ((left == '0) && !status[EST_NO_PASS] && !status[EST_BOUND]))
      else $error("pgw_edge: lane %0d clipped low with left edge %0d", l, left);

      a_clip_hi :
      assert property (@(posedge clk) disable iff (!rst_n)
          (edge_done && status[EST_CLIP_HI] && !status[EST_NO_PASS]) |-> (right == CODE_MAX))
      else $error("pgw_edge: lane %0d clipped high with right edge %0d", l, right);

      a_one_end :
      assert property (@(posedge clk) disable iff (!rst_n)
          edge_done |-> !(status[EST_NO_PASS] && status[EST_BOUND]))
      else $error("pgw_edge: lane %0d ended both without a pass and at the bound", l);

      a_disabled_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          (edge_done && !lane_en_seen[l]) |-> (status == '0))
      else $error("pgw_edge: disabled lane %0d reports status %h", l, status);

      assign lane_ok[l] = lane_en_seen[l] && (status == '0);
      assign lane_no_pass[l] = lane_en_seen[l] && status[EST_NO_PASS];
      assign lane_clip_lo[l] = lane_en_seen[l] && status[EST_CLIP_LO];
      assign lane_clip_hi[l] = lane_en_seen[l] && status[EST_CLIP_HI];
      assign lane_bound[l] = lane_en_seen[l] && status[EST_BOUND];
    end
  endgenerate

  // Cover every search outcome
  c_edge_ok :
  cover property (@(posedge clk) disable iff (!rst_n) edge_done && (|lane_ok));

  c_edge_no_pass :
  cover property (@(posedge clk) disable iff (!rst_n) edge_done && (|lane_no_pass));

  c_edge_clip_lo :
  cover property (@(posedge clk) disable iff (!rst_n) edge_done && (|lane_clip_lo));

  c_edge_clip_hi :
  cover property (@(posedge clk) disable iff (!rst_n) edge_done && (|lane_clip_hi));

  c_edge_both_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      edge_done && (|(lane_clip_lo & lane_clip_hi)));

  c_edge_bound :
  cover property (@(posedge clk) disable iff (!rst_n) edge_done && (|lane_bound));

  c_edge_abort :
  cover property (@(posedge clk) disable iff (!rst_n) edge_abort && edge_busy);

endmodule

bind pgw_edge pgw_edge_chk #(
    .LANES(PGW_LANES),
    .TAP_W(PGW_TAP_W),
    .STAT_W(PGW_STAT_W),
    .EST_NO_PASS(PGW_EST_NO_PASS),
    .EST_CLIP_LO(PGW_EST_CLIP_LO),
    .EST_CLIP_HI(PGW_EST_CLIP_HI),
    .EST_BOUND(PGW_EST_BOUND)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .edge_start(edge_start),
    .edge_abort(edge_abort),
    .edge_lane_en(edge_lane_en),
    .edge_seed(edge_seed),
    .edge_bound(edge_bound),
    .edge_busy(edge_busy),
    .prb_req_valid(prb_req_valid),
    .prb_req_ready(prb_req_ready),
    .prb_req_mask(prb_req_mask),
    .prb_req_codes(prb_req_codes),
    .prb_rsp_valid(prb_rsp_valid),
    .edge_done(edge_done),
    .edge_left(edge_left),
    .edge_right(edge_right),
    .edge_centre(edge_centre),
    .edge_status(edge_status)
);
