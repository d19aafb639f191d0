// Refresh count proof wrapper

module pgw_seq_ref_fv (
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
    eng_cmd_ready,
    eng_rsp_valid,
    eng_rsp_data,
    dfi_cmd_idle,
    edge_prb_req_valid,
    own_prb_req_ready,
    prb_rsp_valid,
    phy_dfi_cke,
    phy_dfi_reset_n
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer COUNT_W = 10;
  localparam integer WIDE_W = 12;
  localparam integer WEIGHT_W = 3;
  localparam integer UNREAD_W = 6;
  localparam integer SURPLUS_W = UNREAD_W + WEIGHT_W;
  localparam integer QTR_W = PGW_TBL_W - 2;
  localparam signed [WIDE_W-1:0] CEILING = 12'sd255;
  localparam signed [WIDE_W-1:0] ONE_REF = 12'sd4;
  localparam signed [WIDE_W-1:0] ONE_SUM_LIMIT = 12'sd251;
  localparam [UNREAD_W-1:0] UNREAD_MAX = {UNREAD_W{1'b1}};
  localparam [1:0] ARB_RSP = 2'd2;

  // Table entries that the unit reads
  localparam integer NUM_READ = 11;
  localparam integer READ_W = NUM_READ * PGW_TBL_W;
  localparam integer IDX_REFI0 = PGW_TBL_TIMING_SP0 + PGW_T_REFI;
  localparam integer IDX_REFI1 = PGW_TBL_TIMING_SP1 + PGW_T_REFI;
  localparam integer IDX_RFCAB0 = PGW_TBL_TIMING_SP0 + PGW_T_RFCAB;
  localparam integer IDX_RFCAB1 = PGW_TBL_TIMING_SP1 + PGW_T_RFCAB;
  localparam integer IDX_RATE = PGW_TBL_FIELD + PGW_F_REF_RATE;
  localparam integer IDX_CBT = PGW_TBL_FIELD + PGW_F_CBT;
  localparam integer IDX_WRLEV = PGW_TBL_FIELD + PGW_F_WRLEV;

  input wire clk;
  input wire rst_n;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire clk_sp;
  input wire clk_sw_busy;
  input wire mc_dfi_init_start;
  input wire dfi_init_restart;
  input wire seq_init_accept;
  input wire seq_warm;
  input wire seq_ref_open;
  input wire seq_own_eng;
  input wire seq_ref_pull;
  input wire own_ref_hold;
  input wire own_wlvl;
  input wire own_cmd_valid;
  input wire [PGW_OP_W-1:0] own_cmd_op;
  input wire own_cmd_rank;
  input wire [5:0] own_cmd_addr;
  input wire [7:0] own_cmd_data;
  input wire [PGW_CA_W-1:0] own_cmd_ca;
  input wire [PGW_TIDX_W-1:0] own_cmd_wait_idx;
  input wire eng_cmd_ready;
  input wire eng_rsp_valid;
  input wire [15:0] eng_rsp_data;
  input wire dfi_cmd_idle;
  input wire edge_prb_req_valid;
  input wire own_prb_req_ready;
  input wire prb_rsp_valid;
  input wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  input wire phy_dfi_reset_n;

  wire own_cmd_ready;
  wire ref_cmd_valid;
  wire [PGW_OP_W-1:0] ref_cmd_op;
  wire ref_cmd_rank;
  wire [5:0] ref_cmd_addr;
  wire [7:0] ref_cmd_data;
  wire [PGW_CA_W-1:0] ref_cmd_ca;
  wire [PGW_TIDX_W-1:0] ref_cmd_wait_idx;
  wire own_rsp_valid;
  wire ref_prb_req_valid;
  wire ref_prb_req_ready;
  wire ref_due;
  wire ref_urgent;
  wire ref_idle;
  wire ref_pulled;
  wire ref_entry_wait;
  wire ref_busy;

  pgw_seq_ref #(
      .NUM_RANK(NUM_RANK)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .clk_sp(clk_sp),
      .clk_sw_busy(clk_sw_busy),
      .mc_dfi_init_start(mc_dfi_init_start),
      .dfi_init_restart(dfi_init_restart),
      .seq_init_accept(seq_init_accept),
      .seq_warm(seq_warm),
      .seq_ref_open(seq_ref_open),
      .seq_own_eng(seq_own_eng),
      .seq_ref_pull(seq_ref_pull),
      .own_ref_hold(own_ref_hold),
      .own_wlvl(own_wlvl),
      .own_cmd_valid(own_cmd_valid),
      .own_cmd_op(own_cmd_op),
      .own_cmd_rank(own_cmd_rank),
      .own_cmd_addr(own_cmd_addr),
      .own_cmd_data(own_cmd_data),
      .own_cmd_ca(own_cmd_ca),
      .own_cmd_wait_idx(own_cmd_wait_idx),
      .own_cmd_ready(own_cmd_ready),
      .ref_cmd_valid(ref_cmd_valid),
      .ref_cmd_op(ref_cmd_op),
      .ref_cmd_rank(ref_cmd_rank),
      .ref_cmd_addr(ref_cmd_addr),
      .ref_cmd_data(ref_cmd_data),
      .ref_cmd_ca(ref_cmd_ca),
      .ref_cmd_wait_idx(ref_cmd_wait_idx),
      .eng_cmd_ready(eng_cmd_ready),
      .eng_rsp_valid(eng_rsp_valid),
      .eng_rsp_data(eng_rsp_data),
      .own_rsp_valid(own_rsp_valid),
      .dfi_cmd_idle(dfi_cmd_idle),
      .edge_prb_req_valid(edge_prb_req_valid),
      .own_prb_req_ready(own_prb_req_ready),
      .prb_rsp_valid(prb_rsp_valid),
      .ref_prb_req_valid(ref_prb_req_valid),
      .ref_prb_req_ready(ref_prb_req_ready),
      .phy_dfi_cke(phy_dfi_cke),
      .phy_dfi_reset_n(phy_dfi_reset_n),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .ref_idle(ref_idle),
      .ref_pulled(ref_pulled),
      .ref_entry_wait(ref_entry_wait),
      .ref_busy(ref_busy)
  );

  // Gather the entries that the unit reads
  function [READ_W-1:0] read_entries(input [PGW_TBL_BUS_W-1:0] table_bus);
    read_entries = {
      table_bus[IDX_REFI0*PGW_TBL_W+:PGW_TBL_W],
      table_bus[IDX_REFI1*PGW_TBL_W+:PGW_TBL_W],
      table_bus[IDX_RFCAB0*PGW_TBL_W+:PGW_TBL_W],
      table_bus[IDX_RFCAB1*PGW_TBL_W+:PGW_TBL_W],
      table_bus[IDX_RATE*PGW_TBL_W+:PGW_TBL_W],
      table_bus[IDX_CBT*PGW_TBL_W+:PGW_TBL_W],
      table_bus[IDX_WRLEV*PGW_TBL_W+:PGW_TBL_W],
      table_bus[PGW_TBL_REF_POSTPONE*PGW_TBL_W+:PGW_TBL_W],
      table_bus[PGW_TBL_REF_PULLIN*PGW_TBL_W+:PGW_TBL_W],
      table_bus[PGW_TBL_REF_BACK_CBT*PGW_TBL_W+:PGW_TBL_W],
      table_bus[PGW_TBL_REF_BACK_WL*PGW_TBL_W+:PGW_TBL_W]
    };
  endfunction

  // Hold the previous clock
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg past_start;
  reg past_restart;
  reg past_accept;
  reg [READ_W-1:0] past_entries;

  always @(posedge clk) begin
    past_valid   <= 1'b1;
    past_rst_n   <= rst_n;
    past_start   <= mc_dfi_init_start;
    past_restart <= dfi_init_restart;
    past_accept  <= seq_init_accept;
    past_entries <= read_entries(csr_table);
  end

  wire checked = past_valid && past_rst_n && rst_n;

  // Check the count at the ceiling too, or only below the one-sum limit
`ifdef PGW_FV_CARRY_FULL
  wire carry_full = 1'b1;
`else
  wire carry_full = 1'b0;
`endif

  // Start from reset, with a table that holds still
  always @(*) begin
    if (!past_valid) assume (!rst_n);
    if (past_valid) assume (read_entries(csr_table) == past_entries);
  end

  // Take dfi_init_restart and seq_init_accept as one-clock pulses. A restart
  // follows a clock with mc_dfi_init_start high, because pgw_dfi registers
  // the rise.
  always @(*) begin
    if (past_valid) begin
      assume (!(dfi_init_restart && past_restart));
      assume (!(seq_init_accept && past_accept));
      assume (!dfi_init_restart || past_start);
    end
  end

  // Take no command while mc_dfi_init_start is high, as pgw_dfi does
  always @(*) begin
    assume (!(eng_cmd_ready && mc_dfi_init_start));
  end

`ifdef PGW_FV_CEILING_PATH
  // Steer the search to a restart's fall at the ceiling. The count runs at
  // one tick a clock with the MRR of rank 0 held until clock 70, so that the
  // rank reaches 255 with 63 ticks weighed as 4, and MR4 returns in the
  // restart's pulse.
  localparam [7:0] READ_GO = 8'd70;
  reg [7:0] path_clock = 8'd0;

  always @(posedge clk) begin
    if (path_clock != 8'hFF) path_clock <= path_clock + 1'b1;
  end

  always @(*) begin
    assume (csr_table[IDX_REFI0*PGW_TBL_W+:PGW_TBL_W] == 24'd4);
    assume (csr_table[IDX_REFI1*PGW_TBL_W+:PGW_TBL_W] == 24'd4);
    if (path_clock != 8'd0) begin
      assume (rst_n && seq_warm && seq_ref_open && dfi_cmd_idle && !own_cmd_valid && !own_ref_hold);
      assume (!clk_sw_busy && phy_dfi_reset_n && (phy_dfi_cke == '1) && !seq_ref_pull);
      assume (!edge_prb_req_valid && !seq_own_eng && !prb_rsp_valid && !seq_init_accept && !clk_sp);
      assume (eng_cmd_ready == (path_clock == READ_GO));
      assume (mc_dfi_init_start == ((path_clock == READ_GO + 1) || (path_clock == READ_GO + 2)));
      assume (dfi_init_restart == (path_clock == READ_GO + 2));
      assume (eng_rsp_valid == (path_clock == READ_GO + 2));
    end
  end
`endif

`ifdef PGW_FV_PULLIN
  // Leave out a table without pull-in
  always @(*) begin
    assume (csr_table[PGW_TBL_REF_PULLIN*PGW_TBL_W+:4] != 4'd0);
  end
`endif

  // Decode the table
  wire [3:0] pullin = csr_table[PGW_TBL_REF_PULLIN*PGW_TBL_W+:4];
  wire signed [WIDE_W-1:0] floor_limit = -$signed({6'd0, pullin, 2'd0});
  wire [PGW_TBL_W-1:0] rate_desc = csr_table[IDX_RATE*PGW_TBL_W+:PGW_TBL_W];
  wire [2:0] rate_lowest = rate_desc[10:8];
  wire [2:0] rate_width_m1 = rate_desc[14:12];

  // Find the falls of mc_dfi_init_start
  reg start_seen;
  reg restart_seen;

  wire fall = start_seen && !mc_dfi_init_start;
  wire restart_fall = fall && (restart_seen || dfi_init_restart);
  wire hand_fall = fall && !restart_fall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen   <= 1'b0;
      restart_seen <= 1'b0;
    end else begin
      start_seen <= mc_dfi_init_start;
      if (fall) restart_seen <= 1'b0;
      else if (dfi_init_restart) restart_seen <= 1'b1;
    end
  end

  // Run the count through a restart until the sequencer accepts the new run
  reg carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) carry <= 1'b0;
    else if (hand_fall || seq_init_accept) carry <= 1'b0;
    else if (restart_fall || (dfi_init_restart && seq_warm)) carry <= 1'b1;
  end

  wire runs = seq_warm || carry;

  // Take the tick from the unit's own timer compare. Only the timer's value
  // after each fall is checked, below.
  wire tick = u_dut.tick;

  // Hold the falls of the previous clock
  reg past_restart_fall;
  reg past_hand_fall;
  reg past_keep_timer;
  reg [QTR_W-1:0] past_timer_next;

  always @(posedge clk) begin
    past_restart_fall <= restart_fall;
    past_hand_fall <= hand_fall;
    past_keep_timer <= restart_fall && runs;
    past_timer_next <= tick ? {{(QTR_W - 1) {1'b0}}, 1'b1} : u_dut.timer_q + 1'b1;
  end

  // Follow the arbiter's own commands from the port
  reg owed;
  reg [PGW_OP_W-1:0] owed_op;
  reg owed_rank;

  wire own_send = ref_busy && ref_cmd_valid && eng_cmd_ready;
  wire own_rsp = owed && eng_rsp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= 1'b0;
      owed_op <= PGW_OP_WAIT;
      owed_rank <= 1'b0;
    end else if (own_send) begin
      owed <= 1'b1;
      owed_op <= ref_cmd_op;
      owed_rank <= ref_cmd_rank;
    end else if (own_rsp) begin
      owed <= 1'b0;
    end
  end

  // Decode the refresh rate of a returned MR4
  wire [8:0] field_mask = (9'd2 << rate_width_m1) - 9'd1;
  wire [7:0] field = (eng_rsp_data[7:0] >> rate_lowest) & field_mask[7:0];
  wire [WEIGHT_W-1:0] new_weight = (field[2:0] < 3'd4) ? 3'd1 : ((field[2:0] == 3'd4) ? 3'd2 : 3'd4);

  // Keep each rank's weight, its ticks weighed as 4 and the surplus owed back
  genvar r;
  generate
    for (r = 0; r < NUM_RANK; r = r + 1) begin : g_rank
      reg [WEIGHT_W-1:0] weight;
      reg known;
      reg [UNREAD_W-1:0] unread;
      reg give;
      reg [SURPLUS_W-1:0] surplus;
      reg signed [WIDE_W-1:0] expect_view;

      wire read_done = own_rsp && (owed_op == PGW_OP_MRR) && (owed_rank == r);
      wire refab_sent = own_send && (ref_cmd_op == PGW_OP_REFAB) && (ref_cmd_rank == r);
      wire tick_unread = tick && runs && !known && (unread != UNREAD_MAX);
      wire [UNREAD_W-1:0] unread_now = unread + {{(UNREAD_W - 1) {1'b0}}, tick_unread};
      wire [SURPLUS_W-1:0] unread_wide = {{WEIGHT_W{1'b0}}, unread_now};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          weight <= 3'd4;
          known <= 1'b0;
          unread <= '0;
          give <= 1'b0;
          surplus <= '0;
        end else begin
          give <= read_done && !hand_fall && phy_dfi_reset_n;
          if (read_done) surplus <= unread_wide * (3'd4 - new_weight);
          if (hand_fall) begin
            weight <= 3'd4;
            known  <= 1'b0;
            unread <= '0;
          end else if (read_done) begin
            weight <= new_weight;
            known  <= 1'b1;
            unread <= '0;
          end else if (!phy_dfi_reset_n) begin
            unread <= '0;
          end else begin
            unread <= unread_now;
          end
        end
      end

      // Find a REFab to this rank that the arbiter has taken and not yet paid
      wire refab_owed = (u_dut.arb_q == 2'd1) && !u_dut.sel_read_q && (u_dut.sel_rank_q == r);
      wire signed [WIDE_W-1:0] pay_room = (floor_limit + ONE_REF < 12'sd0) ? floor_limit + ONE_REF : 12'sd0;

      // Apply the tick, the REFab and the surplus in turn
      wire signed [WIDE_W-1:0] view = $signed(u_dut.count_view[r*COUNT_W+:COUNT_W]);
      wire signed [WIDE_W-1:0] grown = (tick && runs) ? $signed({9'd0, weight}) : 12'sd0;
      wire signed [WIDE_W-1:0] add_step = (view + grown > CEILING) ? CEILING : view + grown;
      wire signed [WIDE_W-1:0] pay_step = !refab_sent ? add_step :
          ((add_step - ONE_REF < floor_limit) ? floor_limit : add_step - ONE_REF);
      wire signed [WIDE_W-1:0] back = $signed({3'd0, surplus});
      wire signed [WIDE_W-1:0] back_step = !give ? pay_step :
          ((pay_step - back < floor_limit) ? floor_limit : pay_step - back);

      always @(posedge clk) begin
        if (hand_fall || !phy_dfi_reset_n) expect_view <= 12'sd0;
        else expect_view <= back_step;
      end

      // Hold this rank's state of the previous clock
      reg past_read_done;
      reg [WEIGHT_W-1:0] past_new_weight;
      reg [WEIGHT_W-1:0] past_weight_q;
      reg past_known_q;
      reg [UNREAD_W-1:0] past_unread_next;
      reg past_give_next;
      reg past_view_low;

      always @(posedge clk) begin
        past_view_low <= view < ONE_SUM_LIMIT;
        past_read_done <= read_done;
        past_new_weight <= new_weight;
        past_weight_q <= u_dut.weight_q[r*WEIGHT_W+:WEIGHT_W];
        past_known_q <= u_dut.known_q[r];
        past_unread_next <= (read_done || !phy_dfi_reset_n) ? '0 :
            u_dut.unread_q[r*UNREAD_W+:UNREAD_W] + {{(UNREAD_W - 1) {1'b0}}, tick_unread};
        past_give_next <= read_done && phy_dfi_reset_n;
      end

      wire [WEIGHT_W-1:0] weight_q = u_dut.weight_q[r*WEIGHT_W+:WEIGHT_W];
      wire known_q = u_dut.known_q[r];
      wire [UNREAD_W-1:0] unread_q = u_dut.unread_q[r*UNREAD_W+:UNREAD_W];
      wire give_back_q = u_dut.give_back_q[r];
      wire signed [WIDE_W-1:0] stored = $signed(u_dut.count_q[r*COUNT_W+:COUNT_W]);

`ifdef PGW_FV_CARRY
      // Carry the count, the weight and the surplus state through a restart's fall
      always @(posedge clk) begin
        if (checked && past_restart_fall && (past_view_low || carry_full)) begin
          a_carry_count : assert (view == expect_view);
        end
        if (checked && past_restart_fall) begin
          a_carry_weight : assert (weight_q == (past_read_done ? past_new_weight : past_weight_q));
          a_carry_known : assert (known_q == (past_known_q || past_read_done));
          a_carry_unread : assert (unread_q == past_unread_next);
          a_carry_give : assert (give_back_q == past_give_next);
        end
      end

      // Start from zero after every other fall
      always @(posedge clk) begin
        if (checked && past_hand_fall) begin
          a_hand_count : assert (view == 12'sd0);
          a_hand_weight : assert (weight_q == 3'd4);
          a_hand_known : assert (!known_q);
          a_hand_unread : assert (unread_q == '0);
          a_hand_give : assert (!give_back_q);
        end
      end
`endif

`ifdef PGW_FV_STEP
      // Follow the count in every clock below the one-sum limit
      always @(posedge clk) begin
        if (checked && past_view_low) begin
          a_count_step : assert (view == expect_view);
        end
      end
`endif

`ifdef PGW_FV_BOUNDS
      // Keep the count between the pull-in floor and the ceiling
      always @(posedge clk) begin
        if (past_valid && rst_n) begin
          a_view_floor : assert (view >= floor_limit);
          a_view_ceiling : assert (view <= CEILING);
          a_stored_floor : assert (stored >= floor_limit);
          a_stored_ceiling : assert (stored <= CEILING);
        end
      end
`endif

`ifdef PGW_FV_ONE_SUM
      // Apply the register's own terms in turn, tick first
      wire hand_q = u_dut.hand_fall_q;
      wire signed [WIDE_W-1:0] base = hand_q ? 12'sd0 : stored;
      wire lower = u_dut.pay_q[r] && !hand_q;
      wire [SURPLUS_W-1:0] rtl_surplus = (weight_q == 3'd1) ? u_dut.back_x3_q :
          ((weight_q == 3'd2) ? u_dut.back_x2_q : '0);
      wire signed [WIDE_W-1:0] rtl_floor = $signed(u_dut.pull_floor_q);
      wire signed [WIDE_W-1:0] term_tick = u_dut.grow ? $signed({9'd0, weight_q}) : 12'sd0;
      wire signed [WIDE_W-1:0] term_back = $signed({3'd0, rtl_surplus});
      wire signed [WIDE_W-1:0] turn_add = (base + term_tick > CEILING) ? CEILING : base + term_tick;
      wire signed [WIDE_W-1:0] turn_pay = !lower ? turn_add :
          ((turn_add - ONE_REF < rtl_floor) ? rtl_floor : turn_add - ONE_REF);
      wire signed [WIDE_W-1:0] turn_back = !give_back_q ? turn_pay :
          ((turn_pay - term_back < rtl_floor) ? rtl_floor : turn_pay - term_back);
      wire signed [WIDE_W-1:0] one_sum = $signed(u_dut.count_next[r*COUNT_W+:COUNT_W]);

      // Take the claim over every state whose weight the unit can hold
      always @(*) begin
        if (rst_n) begin
          a_weight_legal : assert ((weight_q == 3'd1) || (weight_q == 3'd2) || (weight_q == 3'd4));
        end
        if (rst_n && phy_dfi_reset_n && (base < ONE_SUM_LIMIT)) begin
          a_one_sum : assert (one_sum == turn_back);
        end
      end
`endif

`ifdef PGW_FV_LEMMAS
      // Tie the model to the unit's registers
      always @(posedge clk) begin
        if (past_valid && rst_n && !past_rst_n) begin
          l_reset_count : assert (stored == 12'sd0);
          l_reset_rank : assert ((weight == 3'd4) && !known && (unread == '0) && !give);
        end
        if (past_valid && rst_n) begin
          l_weight_legal : assert ((weight == 3'd1) || (weight == 3'd2) || (weight == 3'd4));
          l_pay_state :
          assert (!u_dut.pay_q[r] || ((u_dut.arb_q == ARB_RSP) && !u_dut.sel_read_q && (u_dut.sel_rank_q == r)));
          l_give_state : assert (!give_back_q || ((u_dut.arb_q == 2'd0) && (u_dut.pay_q == '0)));
          l_known_unread : assert (!known || (unread == '0));
          l_known_weight : assert (known || (weight == 3'd4));
          l_give_known : assert (!give || known);
          l_surplus_max : assert (!give || ({3'd0, surplus} <= UNREAD_MAX * (3'd4 - weight)));
          l_surplus_step : assert (!give || ((weight == 3'd4) ? (surplus == '0) : ((surplus % (3'd4 - weight)) == '0)));
          l_pay_room : assert (!(refab_owed || u_dut.pay_q[r]) || (stored >= pay_room));
          l_floor_stored : assert (stored >= floor_limit);
          l_ceiling_stored : assert (stored <= CEILING);
          l_floor_view : assert (view >= floor_limit);
          l_weight : assert (weight_q == weight);
          l_known : assert (known_q == known);
          l_unread : assert (unread_q == unread);
          l_give : assert (give_back_q == give);
          l_surplus :
          assert (!give || (surplus == ((weight_q == 3'd1) ? u_dut.back_x3_q :
              ((weight_q == 3'd2) ? u_dut.back_x2_q : '0))));
        end
      end
`endif
    end
  endgenerate

`ifdef PGW_FV_CARRY
  // Keep the quarter timer at a restart's fall while the count runs
  always @(posedge clk) begin
    if (checked && past_restart_fall && past_keep_timer) begin
      a_carry_timer : assert (u_dut.timer_q == past_timer_next);
    end
    if (checked && (past_hand_fall || (past_restart_fall && !past_keep_timer))) begin
      a_fall_timer : assert (u_dut.timer_q == {{(QTR_W - 1) {1'b0}}, 1'b1});
    end
  end
`endif

`ifdef PGW_FV_LEMMAS
  // Tie the fall, carry and arbiter model to the unit's registers
  always @(posedge clk) begin
    if (past_valid && rst_n) begin
      l_start : assert (u_dut.init_start_q == start_seen);
      l_restart : assert (u_dut.restart_q == restart_seen);
      l_carry : assert (u_dut.carry_q == carry);
      l_arb_state : assert (u_dut.arb_q != 2'd3);
      l_owed : assert (owed == (u_dut.arb_q == ARB_RSP));
      l_owed_op : assert (!owed || (owed_op == (u_dut.sel_read_q ? PGW_OP_MRR : PGW_OP_REFAB)));
      l_owed_rank : assert (!owed || (owed_rank == u_dut.sel_rank_q));
      l_pay_start : assert ((u_dut.pay_q == '0) || !start_seen);
      l_give_one : assert ((u_dut.give_back_q & (u_dut.give_back_q - 1'b1)) == '0);
    end
    if (past_valid && rst_n && !past_rst_n) begin
      l_reset_floor : assert (u_dut.pull_floor_q == '0);
      l_reset_short : assert ($signed(u_dut.pull_short_q) == ONE_REF);
      l_reset_hand : assert (!u_dut.hand_fall_q);
      l_reset_pay : assert (u_dut.pay_q == '0);
      l_reset_model : assert (!start_seen && !restart_seen && !carry && !owed);
    end
    if (checked) begin
      l_hand_q : assert (u_dut.hand_fall_q == past_hand_fall);
      l_floor : assert ($signed(u_dut.pull_floor_q) == floor_limit);
      l_short : assert ($signed(u_dut.pull_short_q) == floor_limit + ONE_REF);
    end
  end
`endif

endmodule
