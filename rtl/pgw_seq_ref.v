// Refresh in a warm start

module pgw_seq_ref (
    clk,
    rst_n,
    csr_table,
    clk_sp,
    clk_sw_busy,
    mc_dfi_init_start,
    dfi_init_restart,
    seq_init_accept,
    seq_warm,
    seq_ref_open,
    seq_own_eng,
    seq_ref_pull,
    own_ref_hold,
    own_wlvl,
    own_cmd_valid,
    own_cmd_op,
    own_cmd_rank,
    own_cmd_addr,
    own_cmd_data,
    own_cmd_ca,
    own_cmd_wait_idx,
    own_cmd_ready,
    ref_cmd_valid,
    ref_cmd_op,
    ref_cmd_rank,
    ref_cmd_addr,
    ref_cmd_data,
    ref_cmd_ca,
    ref_cmd_wait_idx,
    eng_cmd_ready,
    eng_rsp_valid,
    eng_rsp_data,
    own_rsp_valid,
    dfi_cmd_idle,
    edge_prb_req_valid,
    own_prb_req_ready,
    prb_rsp_valid,
    ref_prb_req_valid,
    ref_prb_req_ready,
    phy_dfi_cke,
    phy_dfi_reset_n,
    ref_due,
    ref_urgent,
    ref_idle,
    ref_pulled,
    ref_entry_wait,
    ref_busy
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire clk_sp;
  input wire clk_sw_busy;
  input wire mc_dfi_init_start;
  input wire dfi_init_restart;
  input wire seq_init_accept;

  // Sequencer state
  input wire seq_warm;
  input wire seq_ref_open;
  input wire seq_own_eng;
  input wire seq_ref_pull;
  input wire own_ref_hold;
  input wire own_wlvl;

  // Owner's command, after the owner multiplexer
  input wire own_cmd_valid;
  input wire [PGW_OP_W-1:0] own_cmd_op;
  input wire own_cmd_rank;
  input wire [5:0] own_cmd_addr;
  input wire [7:0] own_cmd_data;
  input wire [PGW_CA_W-1:0] own_cmd_ca;
  input wire [PGW_TIDX_W-1:0] own_cmd_wait_idx;
  output wire own_cmd_ready;

  // Command port of pgw_dfi
  output wire ref_cmd_valid;
  output wire [PGW_OP_W-1:0] ref_cmd_op;
  output wire ref_cmd_rank;
  output wire [5:0] ref_cmd_addr;
  output wire [7:0] ref_cmd_data;
  output wire [PGW_CA_W-1:0] ref_cmd_ca;
  output wire [PGW_TIDX_W-1:0] ref_cmd_wait_idx;
  input wire eng_cmd_ready;
  input wire eng_rsp_valid;
  input wire [15:0] eng_rsp_data;
  output wire own_rsp_valid;
  input wire dfi_cmd_idle;

  // Probe requests of pgw_edge
  input wire edge_prb_req_valid;
  input wire own_prb_req_ready;
  input wire prb_rsp_valid;
  output wire ref_prb_req_valid;
  output wire ref_prb_req_ready;

  // Device pins
  input wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  input wire phy_dfi_reset_n;

  // Refresh state for the step units and the sequencer
  output wire ref_due;
  output wire ref_urgent;
  output wire ref_idle;
  output wire ref_pulled;
  output wire ref_entry_wait;
  output wire ref_busy;

  localparam integer QTR_W = PGW_TBL_W - 2;
  localparam integer COUNT_W = 10;
  localparam integer SUM_W = COUNT_W + 1;
  localparam integer WIDE_W = COUNT_W + 2;
  localparam integer WEIGHT_W = 3;
  localparam integer POST_W = 4;
  localparam integer UNREAD_W = 6;
  localparam signed [COUNT_W-1:0] COUNT_MAX = 10'sd255;
  localparam signed [COUNT_W-1:0] ONE_REF = 10'sd4;
  localparam signed [WIDE_W-1:0] ONE_WIDE = 12'sd4;
  localparam [WEIGHT_W-1:0] WEIGHT_1X = 3'd1;
  localparam [WEIGHT_W-1:0] WEIGHT_2X = 3'd2;
  localparam [WEIGHT_W-1:0] WEIGHT_4X = 3'd4;
  localparam integer IDX_REFI0 = PGW_TBL_TIMING_SP0 + {27'd0, PGW_T_REFI};
  localparam integer IDX_REFI1 = PGW_TBL_TIMING_SP1 + {27'd0, PGW_T_REFI};
  localparam integer IDX_RFCAB0 = PGW_TBL_TIMING_SP0 + {27'd0, PGW_T_RFCAB};
  localparam integer IDX_RFCAB1 = PGW_TBL_TIMING_SP1 + {27'd0, PGW_T_RFCAB};
  localparam [QTR_W+1:0] HAND_GUARD = 16;
  localparam integer IDX_RATE_DESC = PGW_TBL_FIELD + {28'd0, PGW_F_REF_RATE};
  localparam integer RATE_DESC_LSB = IDX_RATE_DESC * PGW_TBL_W;
  localparam integer IDX_CBT_DESC = PGW_TBL_FIELD + {28'd0, PGW_F_CBT};
  localparam integer IDX_WRLEV_DESC = PGW_TBL_FIELD + {28'd0, PGW_F_WRLEV};
  localparam integer CBT_DESC_LSB = IDX_CBT_DESC * PGW_TBL_W;
  localparam integer WRLEV_DESC_LSB = IDX_WRLEV_DESC * PGW_TBL_W;

  // Arbiter states
  localparam integer ARB_W = 2;
  localparam [ARB_W-1:0] ARB_IDLE = 2'd0;
  localparam [ARB_W-1:0] ARB_SEND = 2'd1;
  localparam [ARB_W-1:0] ARB_RSP = 2'd2;

  // Take the table values
  wire [PGW_TBL_W-1:0] refi_sp0 = csr_table[IDX_REFI0*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] refi_sp1 = csr_table[IDX_REFI1*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] refi = clk_sp ? refi_sp1 : refi_sp0;
  wire [QTR_W-1:0] quarter_raw = refi[PGW_TBL_W-1:2];
  wire [QTR_W-1:0] quarter = (|quarter_raw) ? quarter_raw : {{(QTR_W - 1) {1'b0}}, 1'b1};
  wire [PGW_TBL_W-1:0] rfcab_sp0 = csr_table[IDX_RFCAB0*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] rfcab_sp1 = csr_table[IDX_RFCAB1*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] rfcab = clk_sp ? rfcab_sp1 : rfcab_sp0;
  wire [PGW_FD_MA_W-1:0] rate_ma = csr_table[RATE_DESC_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] rate_lowest = csr_table[RATE_DESC_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] rate_width = csr_table[RATE_DESC_LSB+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [POST_W-1:0] postpone = csr_table[PGW_TBL_REF_POSTPONE*PGW_TBL_W+:POST_W];
  wire [POST_W-1:0] pullin = csr_table[PGW_TBL_REF_PULLIN*PGW_TBL_W+:POST_W];
  wire [POST_W-1:0] back_cbt = csr_table[PGW_TBL_REF_BACK_CBT*PGW_TBL_W+:POST_W];
  wire [POST_W-1:0] back_wl = csr_table[PGW_TBL_REF_BACK_WL*PGW_TBL_W+:POST_W];
  wire [POST_W-1:0] back = own_wlvl ? back_wl : back_cbt;
  wire [PGW_FD_MA_W-1:0] cbt_ma = csr_table[CBT_DESC_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] cbt_lowest = csr_table[CBT_DESC_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_MA_W-1:0] wrlev_ma = csr_table[WRLEV_DESC_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] wrlev_lowest = csr_table[WRLEV_DESC_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];

  // Scale the limits to quarters
  wire signed [SUM_W-1:0] limit_quarters = $signed({5'd0, postpone, 2'd0});
  wire signed [COUNT_W-1:0] pull_floor_next = -$signed({4'd0, pullin, 2'd0});

  // Keep a copy of the set point's registers in every channel. Each channel
  // loads the same values, and one copy shared by all channels would put the
  // far channels' count loops behind a single long net.
  (* keep *) reg [QTR_W-1:0] quarter_q;
  (* keep *) reg [QTR_W-1:0] lead_q;
  (* keep *) reg window_q;
  (* keep *) reg signed [COUNT_W-1:0] pull_floor_q;
  (* keep *) reg signed [COUNT_W-1:0] pull_short_q;

  reg [ARB_W-1:0] arb_q;
  reg init_start_q;
  reg restart_q;
  reg carry_q;
  reg hand_fall_q;
  reg [NUM_RANK-1:0] pay_q;
  reg [NUM_RANK-1:0] pay_next;
  wire [NUM_RANK*COUNT_W-1:0] count_view;
  reg asked_q;
  reg [QTR_W-1:0] timer_q;
  reg prb_flight_q;
  reg sel_read_q;
  reg sel_rank_q;
  reg [NUM_RANK*COUNT_W-1:0] count_q;
  reg own_sent_q;
  reg entered_q;
  reg tick_near_q;
  reg [NUM_RANK*WEIGHT_W-1:0] weight_q;
  reg [NUM_RANK-1:0] read_due_q;
  reg [NUM_RANK*COUNT_W-1:0] count_next;
  reg [NUM_RANK*WEIGHT_W-1:0] weight_next;
  reg [NUM_RANK-1:0] read_due_next;
  reg [NUM_RANK*UNREAD_W-1:0] unread_q;
  reg [NUM_RANK*UNREAD_W-1:0] unread_next;
  reg [NUM_RANK-1:0] known_q;
  reg [NUM_RANK-1:0] known_next;
  reg [NUM_RANK-1:0] give_back_q;
  reg [NUM_RANK-1:0] give_back_next;
  reg [UNREAD_W+WEIGHT_W-1:0] back_x2_q;
  reg [UNREAD_W+WEIGHT_W-1:0] back_x3_q;
  reg [UNREAD_W+WEIGHT_W-1:0] back_x2_next;
  reg [UNREAD_W+WEIGHT_W-1:0] back_x3_next;

  // Find the start of a run and the ticks. A restart's fall hands nothing
  // over, because the controller cannot refresh while the block holds the
  // channel, so the count runs on from a warm run into the next one. After a
  // cold run it runs from the restart's fall.
  wire init_fall = init_start_q & ~mc_dfi_init_start;
  wire restart_fall = init_fall & (restart_q | dfi_init_restart);
  wire hand_fall = init_fall & ~restart_fall;
  wire count_run = seq_warm | carry_q;
  wire timer_zero = hand_fall | (restart_fall & ~count_run);

  // Leave the fall out of the tick, because every register that a tick moves
  // gives the fall priority, and the controller's input would otherwise run
  // through the count's adders
  wire tick = (timer_q >= quarter_q);

  // Find a tick that would fall before the controller gets the channel back.
  // The hand-back waits past it, because the last class gap (at most T_RFCAB)
  // still runs after the sequencer ends and a tick there would leave a refresh
  // owed. A quarter too short for the gap gets no such wait. The timer is
  // compared with the quarter less the gap, which is exact whenever the window
  // is open, because the gap is then shorter than the quarter, and keeps the
  // adder out of the timer's path.
  wire [QTR_W+1:0] span = {2'b00, rfcab[QTR_W-1:0]} + HAND_GUARD;
  wire [QTR_W-1:0] lead = quarter - span[QTR_W-1:0];
  wire tick_near = window_q & (timer_q >= lead_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q <= 1'b0;
      restart_q <= 1'b0;
      carry_q <= 1'b0;
      hand_fall_q <= 1'b0;
      asked_q <= 1'b0;
      timer_q <= {QTR_W{1'b0}};
      tick_near_q <= 1'b0;
      quarter_q <= {{(QTR_W - 1) {1'b0}}, 1'b1};
      pull_floor_q <= {COUNT_W{1'b0}};
      pull_short_q <= ONE_REF;
      lead_q <= {{(QTR_W - 1) {1'b0}}, 1'b1};
      window_q <= 1'b0;
    end else begin
      tick_near_q <= tick_near;

      // Register the set point's interval and the timer's lead on the gap,
      // which the clock select reaches late in every channel, and the pull-in
      // floor. They change only at a switch or a table write, which waits until
      // every channel is idle.
      quarter_q <= quarter;
      lead_q <= lead;
      pull_floor_q <= pull_floor_next;
      pull_short_q <= pull_floor_next + ONE_REF;
      window_q <= {2'b00, quarter} > span + HAND_GUARD;

      init_start_q <= mc_dfi_init_start;
      hand_fall_q <= hand_fall;
      if (init_fall) restart_q <= 1'b0;
      else if (dfi_init_restart) restart_q <= 1'b1;
      if (hand_fall || seq_init_accept) carry_q <= 1'b0;
      else if (restart_fall || (dfi_init_restart && seq_warm)) carry_q <= 1'b1;
      if (init_fall || !seq_warm) asked_q <= 1'b0;
      else if (tick || seq_ref_pull) asked_q <= 1'b1;
      if (timer_zero || tick) timer_q <= {{(QTR_W - 1) {1'b0}}, 1'b1};
      else timer_q <= timer_q + 1'b1;
    end
  end

  // Find an owner's write that puts a device into CBT or write-leveling mode
  wire own_mrw = own_cmd_valid & (own_cmd_op == PGW_OP_MRW);
  wire [7:0] cbt_bits = own_cmd_data >> cbt_lowest;
  wire [7:0] wrlev_bits = own_cmd_data >> wrlev_lowest;
  wire cbt_entry = (own_cmd_addr == cbt_ma) & cbt_bits[0];
  wire wrlev_entry = (own_cmd_addr == wrlev_ma) & wrlev_bits[0];
  wire mode_mrw = own_mrw & (cbt_entry | wrlev_entry);
  wire own_entry = mode_mrw & ~own_sent_q & seq_warm;

  // Decode the ranks that may take a command
  wire arb_idle = (arb_q == ARB_IDLE);
  wire arb_send = (arb_q == ARB_SEND);
  wire pulling = own_entry | seq_ref_pull;
  wire [NUM_RANK-1:0] cke_high;
  wire [NUM_RANK-1:0] owes;
  wire [NUM_RANK-1:0] short;
  wire [NUM_RANK-1:0] ahead;
  wire [NUM_RANK-1:0] urgent;
  wire [NUM_RANK-1:0] want_read;
  wire [NUM_RANK-1:0] want_ref;
  genvar r;
  generate
    for (r = 0; r < NUM_RANK; r = r + 1) begin : g_rank
      wire signed [COUNT_W-1:0] count = $signed(count_view[r*COUNT_W+:COUNT_W]);
      wire [WEIGHT_W-1:0] weight = weight_q[r*WEIGHT_W+:WEIGHT_W];
      wire [6:0] back_refs = {3'd0, back} * {4'd0, weight};
      wire signed [SUM_W-1:0] way_back = $signed({2'd0, back_refs, 2'd0});
      wire signed [SUM_W-1:0] at_return = count + way_back;
      assign cke_high[r] = phy_dfi_cke[r];
      assign owes[r] = (count >= ONE_REF);
      assign short[r] = (count >= pull_short_q);
      assign ahead[r] = (count < 0) & cke_high[r];
      assign urgent[r] = seq_warm & (at_return >= limit_quarters);
      assign want_read[r] = read_due_q[r] & cke_high[r];
      assign want_ref[r] = (pulling ? short[r] : owes[r]) & cke_high[r];
    end
  endgenerate

  // Pick MR4 reads first, lowest rank first, then REFab to the rank that owes most.
  // A held mode entry frees the port and lifts the owner's hold, because the
  // device is still in normal mode until the entry goes out.
  wire any_read = |want_read;
  wire [NUM_RANK-1:0] want_any = any_read ? want_read : want_ref;
  wire signed [COUNT_W-1:0] count_top = $signed(count_view[NUM_RANK*COUNT_W-1-:COUNT_W]);
  wire signed [COUNT_W-1:0] count_bottom = $signed(count_view[COUNT_W-1:0]);
  wire top_first = ~any_read & (count_top > count_bottom);
  wire pick_rank = (NUM_RANK > 1) && want_any[NUM_RANK-1] && (!want_any[0] || top_first);
  wire own_free = (~own_cmd_valid & ~own_ref_hold) | own_entry;
  wire may_take = seq_ref_open & dfi_cmd_idle & own_free & ~prb_flight_q & ~clk_sw_busy &
      phy_dfi_reset_n & ~mc_dfi_init_start & ~(|give_back_q);
  wire take = arb_idle & may_take & (|want_any);

  // Hold the entry while the arbiter works or a rank still falls short
  wire pull_due = any_read | (|(short & cke_high));
  wire entry_hold = own_entry & seq_ref_open & phy_dfi_reset_n & ~prb_flight_q & (~arb_idle | pull_due);

  // Hide probe requests from the clock of the take on. An owner that takes a
  // request with a registered ready holds refresh off from the next clock, so
  // a request that it saw is never hidden before its handshake.
  wire prb_pass = arb_idle & ~take;
  wire own_pass = arb_idle & ~entry_hold;
  wire prb_take = edge_prb_req_valid & own_prb_req_ready & prb_pass;

  // Run the arbiter
  wire send_go = (arb_q == ARB_SEND) & eng_cmd_ready;
  wire rsp_mine = (arb_q == ARB_RSP) & eng_rsp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_q <= ARB_IDLE;
      sel_read_q <= 1'b0;
      sel_rank_q <= 1'b0;
      prb_flight_q <= 1'b0;
      own_sent_q <= 1'b0;
      entered_q <= 1'b0;
    end else begin
      case (arb_q)
        ARB_IDLE: begin
          if (take) begin
            sel_read_q <= any_read;
            sel_rank_q <= pick_rank;
            arb_q <= ARB_SEND;
          end
        end
        ARB_SEND: begin
          if (eng_cmd_ready) arb_q <= ARB_RSP;
        end
        ARB_RSP: begin
          if (eng_rsp_valid) arb_q <= ARB_IDLE;
        end
        default: arb_q <= ARB_IDLE;
      endcase

      // Track the probe between pgw_edge and the owner. Forget it while the
      // port is closed, because a killed step unit never answers its probe, and
      // once the sequencer holds the engines, because an aborted one may not.
      if (!seq_ref_open || seq_own_eng) prb_flight_q <= 1'b0;
      else if (prb_take) prb_flight_q <= 1'b1;
      else if (prb_rsp_valid) prb_flight_q <= 1'b0;

      // Keep a command that has reached pgw_dfi there until it is taken
      own_sent_q <= ref_cmd_valid & ~arb_send & ~eng_cmd_ready;

      // Note the first mode entry of each step
      if (seq_own_eng) entered_q <= 1'b0;
      else if (mode_mrw & own_cmd_ready) entered_q <= 1'b1;
    end
  end

  // Extract the refresh-rate field and its weight
  wire [7:0] rate_shifted = eng_rsp_data[7:0] >> rate_lowest;
  wire [2:0] rate_mask = (rate_width == 3'd0) ? 3'b001 : ((rate_width == 3'd1) ? 3'b011 : 3'b111);
  wire [2:0] rate = rate_shifted[2:0] & rate_mask;
  wire [WEIGHT_W-1:0] rate_weight = (rate <= 3'd3) ? WEIGHT_1X : ((rate == 3'd4) ? WEIGHT_2X : WEIGHT_4X);

  // Read every count as zero in the clock after a hand-over instead of clearing
  // it at the fall, and take a sent REFab off in the clock after it is sent,
  // to keep the controller's input and the engine's ready out of the count's
  // adders. Every reader sees the same count as with both applied at once.
  genvar v;
  generate
    for (v = 0; v < NUM_RANK; v = v + 1) begin : g_view
      wire signed [COUNT_W-1:0] stored = $signed(count_q[v*COUNT_W+:COUNT_W]);
      wire signed [COUNT_W-1:0] paid = (stored - ONE_REF < pull_floor_q) ? pull_floor_q : stored - ONE_REF;
      assign count_view[v*COUNT_W+:COUNT_W] = hand_fall_q ? {COUNT_W{1'b0}} : (pay_q[v] ? paid : stored);
    end
  endgenerate

  // Keep each rank's owed count in quarters. The surplus of an MR4 read is
  // taken back a clock after the read returns, because the read data comes
  // straight from the PHY's samples and the count's adders would follow it in
  // one clock. Both surpluses that the rate can choose are kept, and the
  // rank's new weight selects one in that later clock, so the read data
  // reaches only the weight.
  wire ref_sent = send_go & ~sel_read_q;
  wire read_back = rsp_mine & sel_read_q;
  wire grow = tick & count_run;
  reg signed [COUNT_W-1:0] held;
  reg signed [COUNT_W-1:0] base;
  reg lower;
  reg signed [WIDE_W-1:0] grown;
  reg signed [WIDE_W-1:0] taken;
  reg signed [WIDE_W-1:0] sum_still;
  reg signed [WIDE_W-1:0] sum_grown;
  reg signed [COUNT_W-1:0] held_still;
  reg signed [COUNT_W-1:0] held_grown;
  reg [UNREAD_W-1:0] unread;
  reg [UNREAD_W+WEIGHT_W-1:0] unread_x2;
  reg [UNREAD_W+WEIGHT_W-1:0] unread_x3;
  reg [UNREAD_W+WEIGHT_W-1:0] surplus;
  reg [WEIGHT_W-1:0] rank_weight;
  reg mine;
  integer k;

  // Hold a sum between the pull-in floor and the ceiling
  function signed [COUNT_W-1:0] clamp;
    input signed [WIDE_W-1:0] value;
    input floored;
    input signed [COUNT_W-1:0] low;
    begin
      if (value > $signed({{(WIDE_W - COUNT_W) {1'b0}}, COUNT_MAX})) clamp = COUNT_MAX;
      else if (floored && (value < $signed({{(WIDE_W - COUNT_W) {low[COUNT_W-1]}}, low})))
        clamp = low;
      else clamp = value[COUNT_W-1:0];
    end
  endfunction

  always @* begin
    back_x2_next = back_x2_q;
    back_x3_next = back_x3_q;
    for (k = 0; k < NUM_RANK; k = k + 1) begin
      mine = (NUM_RANK == 1) || (sel_rank_q == k[0]);
      base = hand_fall_q ? {COUNT_W{1'b0}} : $signed(count_q[k*COUNT_W+:COUNT_W]);
      lower = pay_q[k] && !hand_fall_q;

      // Pay one refresh in the next clock's view, never past the pull-in limit
      pay_next[k] = ref_sent && mine && phy_dfi_reset_n;

      // Take back the surplus of the ticks weighed as 4 before MR4 returned
      unread = unread_q[k*UNREAD_W+:UNREAD_W];
      if (grow && !known_q[k] && !(&unread)) unread = unread + 1'b1;
      unread_x2 = {{(WEIGHT_W - 1) {1'b0}}, unread, 1'b0};
      unread_x3 = unread_x2 + {{WEIGHT_W{1'b0}}, unread};
      if (read_back && mine) begin
        back_x2_next = unread_x2;
        back_x3_next = unread_x3;
      end
      rank_weight = weight_q[k*WEIGHT_W+:WEIGHT_W];
      surplus = (rank_weight == WEIGHT_1X) ? back_x3_q :
          ((rank_weight == WEIGHT_2X) ? back_x2_q : {(UNREAD_W + WEIGHT_W) {1'b0}});
      give_back_next[k] = read_back && mine && !hand_fall && phy_dfi_reset_n;

      // Add the tick and take off the paid refresh and the surplus in one sum,
      // which is then held between the pull-in floor and the ceiling. A single
      // sum keeps the count's loop to one adder. It differs from applying the
      // three in turn only within four quarters of the ceiling, which no run
      // reaches below the postponement limit. The sum is formed and held both
      // with and without the tick, and the tick picks one at the end, so the
      // timer's compare does not run through the adder.
      grown = {{(WIDE_W - WEIGHT_W) {1'b0}}, rank_weight};
      taken = (lower ? $signed(ONE_WIDE) : {WIDE_W{1'b0}}) +
          (give_back_q[k] ? $signed({{(WIDE_W - UNREAD_W - WEIGHT_W) {1'b0}}, surplus}) :
          {WIDE_W{1'b0}});
      sum_still = $signed({{(WIDE_W - COUNT_W) {base[COUNT_W-1]}}, base}) - taken;
      sum_grown = $signed({{(WIDE_W - COUNT_W) {base[COUNT_W-1]}}, base}) + grown - taken;
      held_still = clamp(sum_still, lower || give_back_q[k], pull_floor_q);
      held_grown = clamp(sum_grown, lower || give_back_q[k], pull_floor_q);
      held = grow ? held_grown : held_still;
      if (!phy_dfi_reset_n) held = {COUNT_W{1'b0}};
      count_next[k*COUNT_W+:COUNT_W] = held;

      // Count the ticks weighed before MR4 returned
      known_next[k] = known_q[k];
      unread_next[k*UNREAD_W+:UNREAD_W] = unread;
      if (hand_fall) begin
        known_next[k] = 1'b0;
        unread_next[k*UNREAD_W+:UNREAD_W] = {UNREAD_W{1'b0}};
      end else if (read_back && mine) begin
        known_next[k] = 1'b1;
        unread_next[k*UNREAD_W+:UNREAD_W] = {UNREAD_W{1'b0}};
      end else if (!phy_dfi_reset_n) begin
        unread_next[k*UNREAD_W+:UNREAD_W] = {UNREAD_W{1'b0}};
      end

      weight_next[k*WEIGHT_W+:WEIGHT_W] = weight_q[k*WEIGHT_W+:WEIGHT_W];
      if (hand_fall) weight_next[k*WEIGHT_W+:WEIGHT_W] = WEIGHT_4X;
      else if (read_back && mine) weight_next[k*WEIGHT_W+:WEIGHT_W] = rate_weight;

      // Ask for MR4 at the first tick, so that a short restore sends nothing.
      // The pull-in of the operating switch asks for it too, because after a
      // change to set point 1 refresh opens before the restore has applied
      // the read codes.
      read_due_next[k] = read_due_q[k];
      if (init_fall || !seq_warm) read_due_next[k] = 1'b0;
      else if ((grow || seq_ref_pull) && !asked_q) read_due_next[k] = 1'b1;
      else if (read_back && mine) read_due_next[k] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {NUM_RANK * COUNT_W{1'b0}};
      weight_q <= {NUM_RANK{WEIGHT_4X}};
      read_due_q <= {NUM_RANK{1'b0}};
      unread_q <= {NUM_RANK * UNREAD_W{1'b0}};
      known_q <= {NUM_RANK{1'b0}};
      give_back_q <= {NUM_RANK{1'b0}};
      back_x2_q <= {(UNREAD_W + WEIGHT_W) {1'b0}};
      back_x3_q <= {(UNREAD_W + WEIGHT_W) {1'b0}};
      pay_q <= {NUM_RANK{1'b0}};
    end else begin
      count_q <= count_next;
      weight_q <= weight_next;
      read_due_q <= read_due_next;
      unread_q <= unread_next;
      known_q <= known_next;
      give_back_q <= give_back_next;
      back_x2_q <= back_x2_next;
      back_x3_q <= back_x3_next;
      pay_q <= pay_next;
    end
  end

  // Drive the command port
  assign ref_cmd_valid = arb_send | (own_pass & own_cmd_valid);
  assign ref_cmd_op = arb_send ? (sel_read_q ? PGW_OP_MRR : PGW_OP_REFAB) : own_cmd_op;
  assign ref_cmd_rank = arb_send ? sel_rank_q : own_cmd_rank;
  assign ref_cmd_addr = arb_send ? (sel_read_q ? rate_ma : 6'd0) : own_cmd_addr;
  assign ref_cmd_data = arb_send ? 8'd0 : own_cmd_data;
  assign ref_cmd_ca = arb_send ? {PGW_CA_W{1'b0}} : own_cmd_ca;
  assign ref_cmd_wait_idx = arb_send ? PGW_T_XP : own_cmd_wait_idx;
  assign own_cmd_ready = eng_cmd_ready & own_pass;
  assign own_rsp_valid = eng_rsp_valid & ~(arb_q == ARB_RSP);

  // Hold probe requests while the port is taken
  assign ref_prb_req_valid = edge_prb_req_valid & prb_pass;
  assign ref_prb_req_ready = own_prb_req_ready & prb_pass;

  // Report the refresh state. The hand-back waits out any credit also while
  // refresh is closed, because waiting needs no command.
  wire [NUM_RANK-1:0] pending = want_read | want_ref;
  wire settled = arb_idle & (~seq_ref_open | ~|pending);
  assign ref_due = |owes;
  assign ref_urgent = |urgent;
  assign ref_idle = ~seq_warm | ~phy_dfi_reset_n | (settled & ~|ahead & ~tick_near_q);
  assign ref_pulled = ~seq_warm | ~phy_dfi_reset_n | settled;
  assign ref_entry_wait = entry_hold & ~entered_q;
  assign ref_busy = ~arb_idle;

  // Most table entries and the upper CKE phases are read by other units
  wire unused_ref = &{1'b0, csr_table, refi[1:0], rfcab[PGW_TBL_W-1:QTR_W], rate_shifted[7:3], eng_rsp_data[15:8], phy_dfi_cke, cbt_bits[7:1],
      wrlev_bits[7:1]};

endmodule
