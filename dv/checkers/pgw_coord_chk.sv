// Set-point change order checks

module pgw_coord_chk #(
    parameter integer NUM_CH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [192*24-1:0] csr_table,
    input wire [7:0] csr_blackout_limit,
    input wire clk_sp_req,
    input wire clk_sw_busy,
    input wire clk_chg,
    input wire [NUM_CH-1:0] clk_go,
    input wire [NUM_CH-1:0] chan_join_sp,
    input wire [NUM_CH-1:0] chan_busy,
    input wire [NUM_CH-1:0] chan_sw_ready,
    input wire [31:0] clk_status
);

  localparam integer ENTRY_W = 24;
  localparam integer BOUND_W = ENTRY_W + 3;
  localparam integer SKEW_I = 'hA2;
  localparam integer RESP0_I = 'h00 + 28;
  localparam integer RESP1_I = 'h20 + 28;
  localparam [2:0] PHASE_GATHER = 3'd1;
  localparam [2:0] PHASE_BARRIER = 3'd2;
  localparam [2:0] PHASE_SWITCH = 3'd3;

  // Decode the status word
  wire change = clk_status[2];
  wire target = clk_status[3];
  wire [2:0] phase = clk_status[6:4];
  wire [NUM_CH-1:0] gathered = clk_status[16+:NUM_CH];

  // Drop a gathered channel for good once its run ends
  reg [NUM_CH-1:0] left;
  wire [NUM_CH-1:0] ended = left | (gathered & ~chan_busy);
  wire [NUM_CH-1:0] member = gathered & ~ended;
  wire all_ready = ((member & ~chan_sw_ready) == '0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) left <= '0;
    else if (!change) left <= '0;
    else left <= ended;
  end

  // Switch only from a barrier that every gathered channel has reached
  a_coord_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      clk_sp_req
  ) |-> $past(
      phase == PHASE_BARRIER && !clk_sw_busy && all_ready
  ))
  else
    $error(
        "pgw_coord_chk: switch requested with channels %b not at the barrier",
        $past(
            member & ~chan_sw_ready
        )
    );

  // Keep every gathered channel ready while the switch is in flight
  a_coord_busy_ready :
  assert property (@(posedge clk) disable iff (!rst_n) clk_sw_busy && change |-> all_ready)
  else
    $error("pgw_coord_chk: channels %b left the barrier during a switch", member & ~chan_sw_ready);

  // Hold one target and start only the joins that name it
  a_coord_target_held :
  assert property (@(posedge clk) disable iff (!rst_n) change && $past(change) |-> $stable(target));

  a_coord_gathered_grow :
  assert property (@(posedge clk) disable iff (!rst_n) change && $past(
      change
  ) |-> ($past(
      gathered
  ) & ~gathered) == '0);

  a_coord_gathered_by_go :
  assert property (@(posedge clk) disable iff (!rst_n) change |-> (gathered & ~$past(
      gathered
  ) & ~(clk_go &{NUM_CH{clk_chg}})) == '0);

  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_chan
      a_coord_go_target :
      assert property (@(posedge clk) disable iff (!rst_n) clk_go[c] && clk_chg |-> $past(
          chan_join_sp[c]
      ) == target && $past(
          phase
      ) == PHASE_GATHER);
    end
  endgenerate

  // Count the clocks spent in the gather and switch phases
  wire [ENTRY_W-1:0] skew = csr_table[SKEW_I*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] resp0 = csr_table[RESP0_I*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] resp1 = csr_table[RESP1_I*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] resp_max = (resp0 > resp1) ? resp0 : resp1;
  wire [BOUND_W-1:0] gather_bound = skew + resp_max + csr_blackout_limit + 3'd2;
  localparam integer ARRIVED_BOUND = 2;

  reg [BOUND_W-1:0] gather_clocks;
  reg [BOUND_W-1:0] switch_clocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_clocks <= '0;
      switch_clocks <= '0;
    end else begin
      gather_clocks <= (phase == PHASE_GATHER) ? gather_clocks + 1'b1 : '0;
      switch_clocks <= (phase == PHASE_SWITCH && !clk_sw_busy) ? switch_clocks + 1'b1 : '0;
    end
  end

  // Leave the gather and switch phases within their bounds
  // The switch phase is timed from the clock's arrival, because a late clock unit
  // keeps it waiting by design.
  a_coord_gather_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gather_clocks <= gather_bound)
  else
    $error("pgw_coord_chk: gather phase lasted %0d clocks, bound %0d", gather_clocks, gather_bound);

  a_coord_switch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) switch_clocks <= ARRIVED_BOUND)
  else
    $error("pgw_coord_chk: switch phase lasted %0d clocks after the clock arrived", switch_clocks);

  // Show that the barrier and both bounds were reached
  c_coord_switch :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(clk_sp_req));

  c_coord_gather_end :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(phase == PHASE_GATHER));

endmodule

bind pgw_seq_clk pgw_coord_chk #(
    .NUM_CH(NUM_CH)
) u_coord_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_table(csr_table),
    .csr_blackout_limit(csr_blackout_limit),
    .clk_sp_req(clk_sp_req),
    .clk_sw_busy(clk_sw_busy),
    .clk_chg(clk_chg),
    .clk_go(clk_go),
    .chan_join_sp(chan_join_sp),
    .chan_busy(chan_busy),
    .chan_sw_ready(chan_sw_ready),
    .clk_status(clk_status)
);
