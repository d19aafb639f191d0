// Set-point coordinator proof wrapper

module pgw_seq_clk_fv (
    clk,
    rst_n,
    csr_table,
    csr_blackout_limit,
    clk_sp_cur,
    chan_join,
    chan_join_sp,
    chan_join_borrow,
    chan_own,
    chan_busy,
    chan_sw_ready,
    chan_sw_ask,
    chan_sw_sp,
    chan_sw_op,
    chan_sw_wait
);

  parameter integer NUM_CH = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer ENTRY_W = PGW_TBL_W;
  localparam integer BOUND_W = ENTRY_W + 3;
  localparam integer RESP0_I = PGW_TBL_TIMING_SP0 + PGW_T_PHYUPD_RESP;
  localparam integer RESP1_I = PGW_TBL_TIMING_SP1 + PGW_T_PHYUPD_RESP;
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_GATHER = 3'd1;
  localparam [2:0] PHASE_BARRIER = 3'd2;
  localparam [2:0] PHASE_SWITCH = 3'd3;

  input wire clk;
  input wire rst_n;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [7:0] csr_blackout_limit;
  input wire clk_sp_cur;
  input wire [NUM_CH-1:0] chan_join;
  input wire [NUM_CH-1:0] chan_join_sp;
  input wire [NUM_CH-1:0] chan_join_borrow;
  input wire [NUM_CH*2-1:0] chan_own;
  input wire [NUM_CH-1:0] chan_busy;
  input wire [NUM_CH-1:0] chan_sw_ready;
  input wire [NUM_CH-1:0] chan_sw_ask;
  input wire [NUM_CH-1:0] chan_sw_sp;
  input wire [NUM_CH-1:0] chan_sw_op;
  input wire [NUM_CH-1:0] chan_sw_wait;

  wire clk_sp_req;
  wire clk_sp;
  wire clk_sw_busy;
  wire clk_chg;
  wire clk_op_done;
  wire clk_sw_drop;
  wire clk_upd_block;
  wire [NUM_CH-1:0] clk_go;
  wire [NUM_CH-1:0] clk_fail;
  wire [31:0] clk_status;
  wire [31:0] clk_count;

  pgw_seq_clk #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rst_async_n(rst_n),
      .csr_table(csr_table),
      .csr_blackout_limit(csr_blackout_limit),
      .clk_sp_req(clk_sp_req),
      .clk_sp_cur(clk_sp_cur),
      .clk_sp(clk_sp),
      .clk_sw_busy(clk_sw_busy),
      .clk_chg(clk_chg),
      .clk_op_done(clk_op_done),
      .clk_sw_drop(clk_sw_drop),
      .clk_upd_block(clk_upd_block),
      .clk_go(clk_go),
      .clk_fail(clk_fail),
      .chan_join(chan_join),
      .chan_join_sp(chan_join_sp),
      .chan_join_borrow(chan_join_borrow),
      .chan_own(chan_own),
      .chan_busy(chan_busy),
      .chan_sw_ready(chan_sw_ready),
      .chan_sw_ask(chan_sw_ask),
      .chan_sw_sp(chan_sw_sp),
      .chan_sw_op(chan_sw_op),
      .chan_sw_wait(chan_sw_wait),
      .clk_status(clk_status),
      .clk_count(clk_count)
  );

  // Decode the status word
  wire change = clk_status[2];
  wire target = clk_status[3];
  wire [2:0] phase = clk_status[6:4];
  wire [NUM_CH-1:0] gathered = clk_status[16+:NUM_CH];

  // Drop a gathered channel for good once its run ends
  reg [NUM_CH-1:0] left;
  wire [NUM_CH-1:0] ended = left | (gathered & ~chan_busy);
  wire [NUM_CH-1:0] member = gathered & ~ended;

  always @(posedge clk) begin
    if (!rst_n || !change) left <= '0;
    else left <= ended;
  end
  wire all_ready = ((member & ~chan_sw_ready) == '0);

  // Hold the previous clock
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg past_req;
  reg past_change;
  reg past_target;
  reg [2:0] past_phase;
  reg past_busy;
  reg past_all_ready;
  reg [NUM_CH-1:0] past_gathered;
  reg [NUM_CH-1:0] past_go;
  reg past_chg;
  reg [NUM_CH-1:0] past_join;
  reg [NUM_CH-1:0] past_join_sp;
  reg [NUM_CH-1:0] past_member;
  reg [NUM_CH-1:0] past_ready;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    past_req <= clk_sp_req;
    past_change <= change;
    past_target <= target;
    past_phase <= phase;
    past_busy <= clk_sw_busy;
    past_all_ready <= all_ready;
    past_gathered <= gathered;
    past_go <= clk_go;
    past_chg <= clk_chg;
    past_join <= chan_join;
    past_join_sp <= chan_join_sp;
    past_member <= member;
    past_ready <= chan_sw_ready;
  end

  wire checked = past_valid && past_rst_n && rst_n;

  always @(*) begin
    if (!past_valid) assume (!rst_n);
  end

  // Track the channels that run after their start pulse
  reg [NUM_CH-1:0] running;

  always @(posedge clk) begin
    if (!rst_n) running <= '0;
    else running <= (running | clk_go) & chan_busy;
  end

  // Keep a running channel in INIT and out of a new join
  genvar e;
  generate
    for (e = 0; e < NUM_CH; e = e + 1) begin : g_env
      always @(*) begin
        if (rst_n) begin
          assume (!chan_join[e] || chan_busy[e]);
          assume (!chan_join[e] || !running[e]);
          assume (!chan_busy[e] || (chan_own[e*2+:2] == PGW_OWN_INIT));
        end
      end
    end
  endgenerate

  // Channel ready rule, proved on the channel side
  // A channel that is ready and still in its run stays so while a switch is in flight.
  always @(*) begin
    if (checked && clk_sw_busy) begin
      assume ((past_member & past_ready & ~(chan_busy & chan_sw_ready)) == '0);
    end
  end

  // Move the clock only toward the request
  reg past_cur;

  always @(posedge clk) past_cur <= clk_sp_cur;

  always @(*) begin
    if (past_valid) assume ((clk_sp_cur == past_cur) || (clk_sp_cur == past_req));
  end

`ifdef PGW_FV_ANY_START
  // Start runs only at a settled clock
  always @(posedge clk) begin
    if (checked) begin
      a_go_settled : assert ((clk_go == '0) || !past_busy);
    end
  end
`else
  // Leave reset with the clock at set point 0
  always @(*) begin
    if (!rst_n) assume (!clk_sp_cur);
  end
`endif

`ifdef PGW_FV_BOUND
  // Build a small table that holds still
  // Only the block-wide clock entries and both tphyupd_resp entries are set, every
  // other entry reads zero, and each set entry is below 4 to keep the proof small.
  localparam integer SMALL_W = 2;
  localparam integer FIRST_CLK_I = 'hA0;
  localparam integer NUM_CLK_I = 6;

  reg [SMALL_W-1:0] clock_entry[NUM_CLK_I];
  reg [SMALL_W-1:0] resp0_entry;
  reg [SMALL_W-1:0] resp1_entry;
  reg [SMALL_W-1:0] blackout_entry;
  reg [PGW_TBL_BUS_W-1:0] small_table;
  integer i;

  always @(*) begin
    small_table = '0;
    for (i = 0; i < NUM_CLK_I; i = i + 1) begin
      small_table[(FIRST_CLK_I+i)*ENTRY_W+:ENTRY_W] = {
        {(ENTRY_W - SMALL_W) {1'b0}}, clock_entry[i]
      };
    end
    small_table[RESP0_I*ENTRY_W+:ENTRY_W] = {{(ENTRY_W - SMALL_W) {1'b0}}, resp0_entry};
    small_table[RESP1_I*ENTRY_W+:ENTRY_W] = {{(ENTRY_W - SMALL_W) {1'b0}}, resp1_entry};
  end

  // Pick the entries once
  // The registers start at any value and then hold it.
  always @(posedge clk) begin
    for (i = 0; i < NUM_CLK_I; i = i + 1) clock_entry[i] <= clock_entry[i];
    resp0_entry <= resp0_entry;
    resp1_entry <= resp1_entry;
    blackout_entry <= blackout_entry;
  end

  wire [SMALL_W-1:0] sw_max = clock_entry[PGW_TBL_T_SW_MAX-FIRST_CLK_I];
  wire [SMALL_W-1:0] skew = clock_entry[PGW_TBL_T_SKEW-FIRST_CLK_I];
  wire [SMALL_W-1:0] resp_max = (resp0_entry > resp1_entry) ? resp0_entry : resp1_entry;
  wire [BOUND_W-1:0] gather_bound = skew + resp_max + blackout_entry + 3'd2;
  wire [BOUND_W-1:0] switch_bound = sw_max + 3'd3;

  // Keep the clock unit within its switch time
  reg  [BOUND_W-1:0] unit_clocks;
  reg  [BOUND_W-1:0] gather_clocks;
  reg  [BOUND_W-1:0] switch_clocks;

  always @(posedge clk) begin
    if (!rst_n || (clk_sp_cur == clk_sp_req)) unit_clocks <= '0;
    else if (unit_clocks != '1) unit_clocks <= unit_clocks + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n || (phase != PHASE_GATHER)) gather_clocks <= '0;
    else if (gather_clocks != '1) gather_clocks <= gather_clocks + 1'b1;
    if (!rst_n || (phase != PHASE_SWITCH)) switch_clocks <= '0;
    else if (switch_clocks != '1) switch_clocks <= switch_clocks + 1'b1;
  end

  always @(*) begin
    assume (csr_table == small_table);
    assume (csr_blackout_limit == {{(8 - SMALL_W) {1'b0}}, blackout_entry});
    assume (unit_clocks <= sw_max);
  end

  // Leave the gather and switch phases in time
  always @(posedge clk) begin
    if (rst_n) begin
      a_gather_bound : assert (gather_clocks <= gather_bound);
      a_switch_bound : assert (switch_clocks <= switch_bound);
    end
  end
`else
  // Switch only from a barrier that every gathered channel has reached
  reg past_barrier_ok;

  always @(posedge clk) begin
    past_barrier_ok <= (phase == PHASE_BARRIER) && !clk_sw_busy && all_ready;
  end

  always @(posedge clk) begin
    if (checked) begin
      a_barrier : assert ((clk_sp_req == past_req) || past_barrier_ok);
      a_busy_ready : assert (!clk_sw_busy || !change || all_ready);
    end
  end

  // Hold one target and gather only joins that name it
  always @(posedge clk) begin
    if (checked) begin
      a_target_held : assert (!past_change || !change || (target == past_target));
      a_gathered_grow : assert (!past_change || !change || ((past_gathered & ~gathered) == '0));
      a_gathered_by_go :
      assert (!change || ((gathered & ~past_gathered & ~(clk_go &{NUM_CH{clk_chg}})) == '0));
      a_go_gathered : assert (!clk_chg || ((clk_go & ~gathered) == '0));
      a_op_target : assert (!clk_op_done || (clk_sp == target));
      a_drop_barrier : assert (!clk_sw_drop || (phase == PHASE_BARRIER));
    end
  end

  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_chan
      always @(posedge clk) begin
        if (checked) begin
          a_go_joined : assert (!clk_go[c] || past_join[c]);
          a_go_names_target : assert (!clk_go[c] || !clk_chg || (past_join_sp[c] == target));
          a_go_from_gather : assert (!clk_go[c] || !clk_chg || (past_phase == PHASE_GATHER));
        end
      end
    end
  endgenerate
`endif

endmodule
