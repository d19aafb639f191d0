// Set-point clock coordinator

module pgw_seq_clk (
    clk,
    rst_n,
    rst_async_n,
    csr_table,
    csr_blackout_limit,
    clk_sp_req,
    clk_sp_cur,
    clk_sp,
    clk_sw_busy,
    clk_chg,
    clk_op_done,
    clk_sw_drop,
    clk_upd_block,
    clk_go,
    clk_fail,
    chan_join,
    chan_join_sp,
    chan_join_cold,
    chan_join_borrow,
    chan_own,
    chan_busy,
    chan_sw_ready,
    chan_sw_ask,
    chan_sw_sp,
    chan_sw_op,
    chan_sw_wait,
    clk_status,
    clk_count
);

  parameter integer NUM_CH = 4;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire rst_async_n;

  // Configuration
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the set-point clock entries and tphyupd_resp are read here
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [7:0] csr_blackout_limit;

  // Clock unit
  output reg clk_sp_req;
  input wire clk_sp_cur;

  // Broadcast to the channels
  output reg clk_sp;
  output wire clk_sw_busy;
  output wire clk_chg;
  output wire clk_op_done;
  output reg clk_sw_drop;
  output wire clk_upd_block;
  output reg [NUM_CH-1:0] clk_go;
  output reg [NUM_CH-1:0] clk_fail;

  // Channel state
  input wire [NUM_CH-1:0] chan_join;
  input wire [NUM_CH-1:0] chan_join_sp;
  input wire [NUM_CH-1:0] chan_join_cold;
  input wire [NUM_CH-1:0] chan_join_borrow;
  input wire [NUM_CH*2-1:0] chan_own;
  input wire [NUM_CH-1:0] chan_busy;
  input wire [NUM_CH-1:0] chan_sw_ready;
  input wire [NUM_CH-1:0] chan_sw_ask;
  input wire [NUM_CH-1:0] chan_sw_sp;
  input wire [NUM_CH-1:0] chan_sw_op;
  input wire [NUM_CH-1:0] chan_sw_wait;

  // Status
  output wire [31:0] clk_status;
  output wire [31:0] clk_count;

  localparam integer LIM_W = PGW_TBL_W + 2;
  localparam integer LIM_LO_W = LIM_W / 2;
  localparam integer LIM_HI_W = LIM_W - LIM_LO_W;
  localparam integer CNT_W = 16;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam integer GATHER_W = 4;
  localparam integer RESP_OFF_I = {27'd0, PGW_T_PHYUPD_RESP};
  localparam integer RESP0_I = PGW_TBL_TIMING_SP0 + RESP_OFF_I;
  localparam integer RESP1_I = PGW_TBL_TIMING_SP1 + RESP_OFF_I;

  reg [PGW_CK_PHASE_W-1:0] phase_q;
  reg target_q;
  reg via_zero_q;
  reg op_switch_q;
  reg err_q;
  reg late_q;
  reg [NUM_CH-1:0] gathered_q;
  reg [LIM_W-1:0] lim_base_q;
  reg [LIM_LO_W:0] lim_lo_q;
  reg [LIM_HI_W-1:0] lim_hi_base_q;
  reg [LIM_HI_W-1:0] lim_hi_resp_q;
  reg [LIM_W-1:0] lim_q;
  reg [LIM_W-1:0] gather_rem_q;
  reg [PGW_TBL_W-1:0] sw_time_q;
  reg [CNT_W-1:0] switches_q;
  reg [CNT_W-1:0] abandoned_q;

  // Look up the block-wide entries
  wire [PGW_TBL_W-1:0] t_sw_max = csr_table[PGW_TBL_T_SW_MAX*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] t_skew = csr_table[PGW_TBL_T_SKEW*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] t_resp0 = csr_table[RESP0_I*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] t_resp1 = csr_table[RESP1_I*PGW_TBL_W+:PGW_TBL_W];
  reg [PGW_TBL_W-1:0] t_resp_q;

  // Classify the channels
  reg [NUM_CH-1:0] in_reset;
  integer c;

  always @* begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      in_reset[c] = (chan_own[c*2+:2] == PGW_OWN_RESET);
    end
  end

  // Ignore a join in the clock of its own start or give-up pulse, which the channel has not seen yet
  wire [NUM_CH-1:0] join_live = chan_join & ~clk_go & ~clk_fail;
  wire [NUM_CH-1:0] join_cur = join_live & ~(chan_join_sp ^{NUM_CH{clk_sp}});
  wire [NUM_CH-1:0] join_other = join_live & (chan_join_sp ^ {NUM_CH{clk_sp}});
  // A cold start that names set point 1 at its clock needs the set point 0 clock for the device init
  wire [NUM_CH-1:0] join_reset = join_live & chan_join_cold & chan_join_sp & {NUM_CH{clk_sp}};
  wire [NUM_CH-1:0] join_target = chan_join & ~(chan_join_sp ^{NUM_CH{target_q}}) &
      (chan_join_cold | {NUM_CH{!via_zero_q}});
  wire [NUM_CH-1:0] gather_ok = join_target | (in_reset & ~chan_join & ~chan_busy);
  // A gathered channel that waits to join again has ended its run of the change
  wire [NUM_CH-1:0] part = gathered_q & chan_busy & ~join_live;
  wire all_ready = &(chan_sw_ready | ~part);
  wire all_arrived = &(chan_sw_ready | chan_sw_wait | ~part);
  wire ask_any = |(part & chan_sw_ask & (chan_sw_sp ^{NUM_CH{clk_sp}}));
  wire ask_none = ~|(part & chan_sw_ask);
  wire op_all = &(chan_sw_op | ~part);

  wire in_idle = (phase_q == PGW_CK_PHASE_IDLE);
  wire in_gather = (phase_q == PGW_CK_PHASE_GATHER);
  wire in_barrier = (phase_q == PGW_CK_PHASE_BARRIER);
  wire in_switch = (phase_q == PGW_CK_PHASE_SWITCH);
  wire in_work = (phase_q == PGW_CK_PHASE_WORK);

  wire gather_expired = in_gather && (gather_rem_q == 0);
  // Give up a change that gathers a warm channel with one that needs the borrowed CBT,
  // because the warm channel would wait with CKE low and no refresh through that step.
  wire join_clash = (|(join_target & ~chan_join_cold)) && (|(join_target & chan_join_borrow));
  wire gather_done = in_gather && !clk_sw_busy && (&gather_ok) && (|join_target) && !join_clash;
  wire gather_clash = in_gather && (&gather_ok) && join_clash;
  wire sw_arrived = in_switch && (clk_sp == clk_sp_req);
  wire sw_overdue = in_switch && !sw_arrived && !late_q && (sw_time_q == t_sw_max);

  assign clk_sw_busy = (clk_sp_req != clk_sp);
  assign clk_chg = !in_idle;
  assign clk_op_done = in_work;
  assign clk_upd_block = !in_idle;

  // Register the clock unit's set point once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clk_sp <= 1'b0;
    else clk_sp <= clk_sp_cur;
  end

  // Sum the gather limit in four stages. Split the last sum into halves,
  // because one 26-bit add was built as a ripple chain that missed the clock.
  // The limit then trails clk_sp and the table by three clocks, fewer than a
  // join takes after either of them changes.
  wire [LIM_W-1:0] resp_wide = {2'b00, t_resp_q};
  wire [LIM_HI_W-1:0] lim_carry = {{(LIM_HI_W - 1) {1'b0}}, lim_lo_q[LIM_LO_W]};
  wire [LIM_HI_W-1:0] lim_hi_sum = lim_hi_base_q + lim_hi_resp_q + lim_carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_resp_q <= {PGW_TBL_W{1'b0}};
      lim_base_q <= {LIM_W{1'b0}};
      lim_lo_q <= {(LIM_LO_W + 1) {1'b0}};
      lim_hi_base_q <= {LIM_HI_W{1'b0}};
      lim_hi_resp_q <= {LIM_HI_W{1'b0}};
      lim_q <= {LIM_W{1'b0}};
    end else begin
      t_resp_q <= clk_sp ? t_resp1 : t_resp0;
      lim_base_q <= {2'b00, t_skew} + {{(LIM_W - 8) {1'b0}}, csr_blackout_limit};
      lim_lo_q <= {1'b0, lim_base_q[LIM_LO_W-1:0]} + {1'b0, resp_wide[LIM_LO_W-1:0]};
      lim_hi_base_q <= lim_base_q[LIM_W-1:LIM_LO_W];
      lim_hi_resp_q <= resp_wide[LIM_W-1:LIM_LO_W];
      lim_q <= {lim_hi_sum, lim_lo_q[LIM_LO_W-1:0]};
    end
  end

  // Choose the next request at a passed barrier
  wire barrier_pass = in_barrier && (part != 0) && all_ready && !clk_sw_busy;
  reg  req_next;

  always @* begin
    req_next = clk_sp_req;
    if (barrier_pass && ask_any) req_next = ~clk_sp;
    else if (barrier_pass && ask_none && op_all) req_next = target_q;
  end

  // Clear the request from the raw reset so that it is low from the start of reset.
  // Its release needs no synchronizer, since the phases stay idle and hold the value at 0 until the synchronized reset ends.
  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) clk_sp_req <= 1'b0;
    else clk_sp_req <= req_next;
  end

  // Let the channels that wait with CKE high drop it once every channel has
  // arrived. Keep the release until the barrier passes, because a released
  // channel is neither waiting nor ready while it pulls refresh in.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clk_sw_drop <= 1'b0;
    else if (!in_barrier || barrier_pass || (part == 0)) clk_sw_drop <= 1'b0;
    else if (all_arrived) clk_sw_drop <= 1'b1;
  end

  // Run the change phases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PGW_CK_PHASE_IDLE;
      target_q <= 1'b0;
      via_zero_q <= 1'b0;
      op_switch_q <= 1'b0;
      err_q <= 1'b0;
      late_q <= 1'b0;
      gathered_q <= {NUM_CH{1'b0}};
      gather_rem_q <= {LIM_W{1'b0}};
      sw_time_q <= {PGW_TBL_W{1'b0}};
      switches_q <= {CNT_W{1'b0}};
      abandoned_q <= {CNT_W{1'b0}};
      clk_go <= {NUM_CH{1'b0}};
      clk_fail <= {NUM_CH{1'b0}};
    end else begin
      clk_go   <= {NUM_CH{1'b0}};
      clk_fail <= {NUM_CH{1'b0}};
      if (gather_rem_q != 0) gather_rem_q <= gather_rem_q - 1'b1;

      case (phase_q)
        // Start runs at the clock's set point, or a change to the other one
        PGW_CK_PHASE_IDLE: begin
          if (!clk_sw_busy) begin
            if ((|join_other) || (|join_reset)) begin
              target_q <= (|join_other) ? ~clk_sp : clk_sp;
              via_zero_q <= ~|join_other;
              err_q <= 1'b0;
              late_q <= 1'b0;
              gathered_q <= {NUM_CH{1'b0}};
              gather_rem_q <= lim_q;
              phase_q <= PGW_CK_PHASE_GATHER;
            end else begin
              clk_go <= join_cur;
            end
          end
        end

        // Wait for every channel to join or rest in reset
        PGW_CK_PHASE_GATHER: begin
          if (gather_done) begin
            clk_go <= join_target;
            gathered_q <= join_target;
            phase_q <= PGW_CK_PHASE_BARRIER;
          end else if (gather_expired || gather_clash) begin
            clk_fail <= join_target;
            gathered_q <= join_target;
            err_q <= 1'b1;
            if (abandoned_q != CNT_MAX) abandoned_q <= abandoned_q + 1'b1;
            phase_q <= PGW_CK_PHASE_IDLE;
          end
        end

        // Switch once every gathered channel waits
        PGW_CK_PHASE_BARRIER: begin
          if (part == 0) begin
            phase_q <= PGW_CK_PHASE_IDLE;
          end else if (all_ready && !clk_sw_busy) begin
            if (ask_any) begin
              op_switch_q <= 1'b0;
              sw_time_q <= {PGW_TBL_W{1'b0}};
              phase_q <= PGW_CK_PHASE_SWITCH;
            end else if (ask_none && op_all) begin
              op_switch_q <= 1'b1;
              sw_time_q   <= {PGW_TBL_W{1'b0}};
              if (clk_sp != target_q) begin
                phase_q <= PGW_CK_PHASE_SWITCH;
              end else begin
                phase_q <= PGW_CK_PHASE_WORK;
              end
            end
          end
        end

        // Time the switch
        PGW_CK_PHASE_SWITCH: begin
          if (sw_arrived) begin
            if (switches_q != CNT_MAX) switches_q <= switches_q + 1'b1;
            phase_q <= op_switch_q ? PGW_CK_PHASE_WORK : PGW_CK_PHASE_BARRIER;
          end else begin
            if (sw_time_q != t_sw_max) sw_time_q <= sw_time_q + 1'b1;
            if (sw_overdue) begin
              late_q <= 1'b1;
              err_q <= 1'b1;
              clk_fail <= part;
            end
          end
        end

        // Hold the change until every gathered run has ended
        PGW_CK_PHASE_WORK: begin
          if (part == 0) phase_q <= PGW_CK_PHASE_IDLE;
        end

        default: phase_q <= PGW_CK_PHASE_IDLE;
      endcase
    end
  end

  // Assemble the status words
  reg [GATHER_W-1:0] gathered_wide;

  always @* begin
    gathered_wide = {GATHER_W{1'b0}};
    gathered_wide[NUM_CH-1:0] = gathered_q;
  end

  assign clk_status = {
    12'd0, gathered_wide, 7'd0, err_q, 1'b0, phase_q, target_q, !in_idle, clk_sp_req, clk_sp
  };
  assign clk_count = {abandoned_q, switches_q};

endmodule
