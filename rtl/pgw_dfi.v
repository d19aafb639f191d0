// DFI owner and command engine

module pgw_dfi (
    clk,
    rst_n,
    csr_table_valid,
    csr_table,
    csr_blackout_limit,
    mc_dfi_address,
    mc_dfi_cs,
    mc_dfi_cke,
    mc_dfi_reset_n,
    mc_dfi_wrdata,
    mc_dfi_wrdata_mask,
    mc_dfi_wrdata_en,
    mc_dfi_rddata_en,
    mc_dfi_rddata,
    mc_dfi_rddata_dbi,
    mc_dfi_rddata_valid,
    mc_dfi_init_start,
    mc_dfi_frequency,
    mc_dfi_init_complete,
    mc_dfi_phyupd_req,
    mc_dfi_phyupd_type,
    mc_dfi_phyupd_ack,
    mc_dfi_ctrlupd_req,
    mc_dfi_ctrlupd_ack,
    phy_dfi_address,
    phy_dfi_cs,
    phy_dfi_cke,
    phy_dfi_reset_n,
    phy_dfi_wrdata,
    phy_dfi_wrdata_mask,
    phy_dfi_wrdata_en,
    phy_dfi_rddata_en,
    phy_dfi_rddata,
    phy_dfi_rddata_dbi,
    phy_dfi_rddata_valid,
    phy_dq_sample,
    dfi_init_req,
    dfi_init_sp,
    dfi_init_restart,
    seq_init_done,
    dfi_own_state,
    cmd_valid,
    cmd_ready,
    cmd_op,
    cmd_rank,
    cmd_addr,
    cmd_data,
    cmd_ca,
    cmd_wait_idx,
    rsp_valid,
    rsp_data,
    dfi_cmd_idle,
    upd_req,
    upd_grant,
    dfi_upd_open,
    upd_done,
    dfi_proto_err,
    dfi_blk_max,
    dfi_blk_over,
    dfi_blk_count,
    csr_backoff,
    upd_len,
    dfi_upd_req,
    dfi_upd_go,
    dfi_upd_stat,
    clk_sp,
    clk_sw_busy,
    dfi_sw_safe,
    seq_held,
    cmd_wrdata,
    dfi_rd_trial_valid,
    dfi_rd_trial_data
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;

  // Table and configuration
  input wire csr_table_valid;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [7:0] csr_blackout_limit;

  // Controller side
  input wire [PGW_ADDR_W-1:0] mc_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cke;
  input wire mc_dfi_reset_n;
  input wire [PGW_DATA_W-1:0] mc_dfi_wrdata;
  input wire [PGW_MASK_W-1:0] mc_dfi_wrdata_mask;
  input wire [PGW_PHASES-1:0] mc_dfi_wrdata_en;
  input wire [PGW_PHASES-1:0] mc_dfi_rddata_en;
  output wire [PGW_DATA_W-1:0] mc_dfi_rddata;
  output wire [PGW_MASK_W-1:0] mc_dfi_rddata_dbi;
  output wire [PGW_PHASES-1:0] mc_dfi_rddata_valid;
  input wire mc_dfi_init_start;
  input wire mc_dfi_frequency;
  output wire mc_dfi_init_complete;
  output wire mc_dfi_phyupd_req;
  output wire [1:0] mc_dfi_phyupd_type;
  input wire mc_dfi_phyupd_ack;
  input wire mc_dfi_ctrlupd_req;
  output wire mc_dfi_ctrlupd_ack;

  // PHY side
  output wire [PGW_ADDR_W-1:0] phy_dfi_address;
  output wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  output wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  output wire phy_dfi_reset_n;
  output wire [PGW_DATA_W-1:0] phy_dfi_wrdata;
  output wire [PGW_MASK_W-1:0] phy_dfi_wrdata_mask;
  output wire [PGW_PHASES-1:0] phy_dfi_wrdata_en;
  output wire [PGW_PHASES-1:0] phy_dfi_rddata_en;
  input wire [PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_valid;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;

  // Initialization handshake with the sequencer
  output wire dfi_init_req;
  output wire dfi_init_sp;
  output wire dfi_init_restart;
  input wire seq_init_done;
  output wire [1:0] dfi_own_state;

  // Command port
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [PGW_OP_W-1:0] cmd_op;
  input wire cmd_rank;
  input wire [5:0] cmd_addr;
  input wire [7:0] cmd_data;
  input wire [PGW_CA_W-1:0] cmd_ca;
  input wire [PGW_TIDX_W-1:0] cmd_wait_idx;
  output wire rsp_valid;
  output wire [15:0] rsp_data;
  output wire dfi_cmd_idle;

  // Update windows
  input wire upd_req;
  input wire upd_grant;
  output wire dfi_upd_open;
  input wire upd_done;
  output wire dfi_proto_err;

  // Blackout meter
  output wire [7:0] dfi_blk_max;
  output wire dfi_blk_over;
  output wire [15:0] dfi_blk_count;

  // Window program, stagger request and handshake counts
  input wire [15:0] csr_backoff;
  input wire [7:0] upd_len;
  output wire dfi_upd_req;
  output wire dfi_upd_go;
  output wire [31:0] dfi_upd_stat;

  // Set-point clock
  input wire clk_sp;
  input wire clk_sw_busy;
  output wire dfi_sw_safe;

  // Devices held in reset until the next cold start
  input wire seq_held;

  // Write data of the block's write-FIFO bursts and words of its read bursts
  input wire [2*PGW_BEATS*PGW_LANES-1:0] cmd_wrdata;
  output wire dfi_rd_trial_valid;
  output wire [PGW_BEATS*PGW_LANES-1:0] dfi_rd_trial_data;

  // Local sizes
  localparam integer TIMING_BUS_W = PGW_TIMING_ENTRIES * PGW_TBL_W;
  localparam integer BLK_LEN_W = 9;
  localparam integer BLK_MAX_W = 8;
  localparam integer BLK_COUNT_W = 16;
  localparam [1:0] PHYUPD_TYPE_DRAM = 2'b00;
  localparam integer FIT_W = 9;
  localparam integer BACKOFF_W = 16;
  localparam integer STAT_W = 8;
  localparam [FIT_W-1:0] FIT_FLOOR = 3;

  // Set point named by the accepted initialization
  reg sp_q;

  // Timing block of the set point that the clock runs at
  wire [TIMING_BUS_W-1:0] tbl_sp0 = csr_table[PGW_TBL_TIMING_SP0*PGW_TBL_W+:TIMING_BUS_W];
  wire [TIMING_BUS_W-1:0] tbl_sp1 = csr_table[PGW_TBL_TIMING_SP1*PGW_TBL_W+:TIMING_BUS_W];
  wire [TIMING_BUS_W-1:0] tbl_cur = clk_sp ? tbl_sp1 : tbl_sp0;
  wire [PGW_TBL_W-1:0] sw_ckel = csr_table[PGW_TBL_T_SW_CKEL*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] sw_ckeh_entry = csr_table[PGW_TBL_T_SW_CKEH*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] sw_ckeh = (|sw_ckeh_entry) ? sw_ckeh_entry : {{(PGW_TBL_W - 1) {1'b0}}, 1'b1};
  wire [PGW_TBL_W-1:0] phyupd_resp = tbl_cur[PGW_T_PHYUPD_RESP*PGW_TBL_W+:PGW_TBL_W];

  // Ownership state
  reg [1:0] own_q;
  reg [1:0] own_next;
  reg init_hold_q;
  reg init_kept_q;
  reg init_kept_sp_q;
  reg init_req_q;
  reg init_restart_q;
  reg init_end_q;
  reg init_complete_q;

  // Update handshake
  reg phyupd_req_q;
  reg phyupd_ack_q;
  reg [PGW_TBL_W-1:0] phyupd_timer_q;
  reg phyupd_timer_zero_q;
  reg upd_open_q;
  reg upd_end_q;
  reg proto_err_q;

  // Blackout meter
  reg [BLK_LEN_W-1:0] blk_len_q;
  reg [BLK_MAX_W-1:0] blk_max_q;
  reg blk_over_q;
  reg [BLK_COUNT_W-1:0] blk_count_q;

  // Engine links
  wire eng_run;
  wire cmd_idle;
  wire ctrl_rd_zero;
  wire blk_rd_busy;
  wire blk_quiet;
  wire gap_fits;
  wire [PGW_ADDR_W-1:0] eng_address;
  wire [PGW_PHASES*NUM_RANK-1:0] eng_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] eng_cke;
  wire eng_reset_n;
  wire [PGW_PHASES-1:0] eng_rddata_en;
  wire [PGW_PHASES-1:0] eng_wrdata_en;
  wire [PGW_DATA_W-1:0] eng_wrdata;
  wire [PGW_MASK_W-1:0] eng_wrdata_mask;

  // Ownership states
  wire own_reset = (own_q == PGW_OWN_RESET);
  wire own_init = (own_q == PGW_OWN_INIT);
  wire own_mc = (own_q == PGW_OWN_MC);
  wire own_upd = (own_q == PGW_OWN_UPD);

  // Accept an initialization once the window's commands have finished. A
  // start seen inside the window is kept, because the controller may lower
  // it before then.
  wire init_open = own_reset | own_mc | (own_upd & cmd_idle);
  wire init_accept = (mc_dfi_init_start | init_kept_q) & csr_table_valid & init_open;

  // Hold INIT after the sequencer's done until the block is quiet, so that
  // the controller's first command keeps the gaps of the block's last ones.
  wire init_done = own_init & ~init_hold_q & ~init_end_q & seq_init_done;
  wire init_finish = own_init & init_end_q & blk_quiet;

  // A start that rises from the clock of the sequencer's done on is taken from
  // MC one clock after the finish instead of restarting a finished run.
  wire init_rise = own_init & ~init_hold_q & ~init_end_q & mc_dfi_init_start & ~seq_init_done;
  wire init_fall = own_init & init_hold_q & ~mc_dfi_init_start;
  wire sp_take = mc_dfi_init_start & (init_accept | init_rise | (own_init & init_hold_q));

  // Window check and back-off state
  reg ctl_chk1_q;
  reg ctl_chk2_q;
  reg ctl_ack_q;
  reg phy_chk1_q;
  reg phy_chk2_q;
  reg phy_chk3_q;
  reg upd_go_q;
  reg upd_run_q;
  reg no_fit_q;
  reg win_cmd_q;
  reg rel_q;
  reg [FIT_W-1:0] fit_limit_q;
  reg fit_room_q;
  reg backoff_on_q;
  reg [BACKOFF_W-1:0] backoff_q;
  reg [STAT_W-1:0] stat_timeout_q;
  reg [STAT_W-1:0] stat_late_q;
  reg [STAT_W-1:0] stat_no_fit_q;
  reg [STAT_W-1:0] stat_ctrlupd_q;

  // Ask for the stagger grant
  wire ctl_busy = ctl_chk1_q | ctl_chk2_q | ctl_ack_q;
  wire upd_ask = own_mc & upd_req & ~backoff_on_q & ~mc_dfi_init_start & ~mc_dfi_phyupd_ack &
      ~rel_q & ~phyupd_req_q & ~ctl_busy;
  wire upd_take = upd_ask & upd_grant;

  // Take an offered ctrlupd window, or raise a phyupd request
  wire ctl_start = upd_take & mc_dfi_ctrlupd_req;
  wire phyupd_raise = upd_take & ~mc_dfi_ctrlupd_req;
  wire window_fits = gap_fits & fit_room_q & upd_req;
  wire ctl_judge = ctl_chk2_q & mc_dfi_ctrlupd_req & ~init_accept;
  wire ctl_take = ctl_judge & window_fits;
  wire ctl_refuse = ctl_judge & ~window_fits;

  // Open the ctrlupd window only if the request is still up in the clock of
  // the acknowledge, and otherwise drop the acknowledge again
  wire ctl_enter = own_mc & ctl_ack_q & mc_dfi_ctrlupd_req & ~init_accept;
  wire ctl_drop = own_mc & ctl_ack_q & ~mc_dfi_ctrlupd_req;

  // Grant, withdraw and flag the phyupd request
  wire phyupd_grant = own_mc & phyupd_req_q & mc_dfi_phyupd_ack & ~init_accept;
  wire phyupd_expire = own_mc & phyupd_req_q & ~mc_dfi_phyupd_ack & phyupd_timer_zero_q &
      ~init_accept;
  wire phyupd_stray = mc_dfi_phyupd_ack & ~phyupd_ack_q & ~phyupd_req_q;
  wire [PGW_TBL_W-1:0] phyupd_timer_load = (|phyupd_resp) ? phyupd_resp - 1'b1 : {PGW_TBL_W{1'b0}};

  // Judge a phyupd window two clocks after its first clock
  wire phy_judge = phy_chk3_q & own_upd & ~init_accept;
  wire phy_fit = phy_judge & window_fits;
  wire phy_no_fit = phy_judge & ~window_fits;

  // End the window once the block is quiet, or at once when it issued nothing
  wire upd_end = own_upd & upd_run_q & upd_done;
  wire win_cmd = win_cmd_q | ~cmd_idle;
  wire upd_close = own_upd & upd_end_q & (blk_quiet | ~win_cmd) & ~init_accept;
  wire backoff_start = phyupd_expire | ctl_refuse | (upd_close & no_fit_q);

  // Choose the next owner
  always @* begin
    own_next = own_q;
    case (own_q)
      PGW_OWN_RESET: begin
        if (init_accept) own_next = PGW_OWN_INIT;
      end
      PGW_OWN_INIT: begin
        if (init_finish) own_next = PGW_OWN_MC;
      end
      PGW_OWN_MC: begin
        if (init_accept) own_next = PGW_OWN_INIT;
        else if (phyupd_grant || ctl_enter) own_next = PGW_OWN_UPD;
      end
      PGW_OWN_UPD: begin
        if (init_accept) own_next = PGW_OWN_INIT;
        else if (upd_close) own_next = PGW_OWN_MC;
      end
      default: own_next = PGW_OWN_RESET;
    endcase
  end

  // Step the ownership and initialization handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= PGW_OWN_RESET;
      init_hold_q <= 1'b0;
      init_kept_q <= 1'b0;
      init_kept_sp_q <= 1'b0;
      init_req_q <= 1'b0;
      init_restart_q <= 1'b0;
      init_end_q <= 1'b0;
      init_complete_q <= 1'b0;
      sp_q <= 1'b0;
    end else begin
      own_q <= own_next;
      init_req_q <= init_fall;
      init_restart_q <= init_rise;
      if (init_accept || init_rise) init_hold_q <= 1'b1;
      else if (init_fall) init_hold_q <= 1'b0;

      // Keep a start seen in a window and its set point until accepted
      if (init_accept) init_kept_q <= 1'b0;
      else if (own_upd & mc_dfi_init_start) init_kept_q <= 1'b1;
      if (own_upd & mc_dfi_init_start) init_kept_sp_q <= mc_dfi_frequency;

      if (init_done) init_end_q <= 1'b1;
      else if (init_finish) init_end_q <= 1'b0;
      if (init_accept) init_complete_q <= 1'b0;
      else if (init_finish) init_complete_q <= 1'b1;
      if (sp_take) sp_q <= mc_dfi_frequency;
      else if (init_accept) sp_q <= init_kept_sp_q;
    end
  end

  // Hold the update request until the window closes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phyupd_req_q <= 1'b0;
      phyupd_ack_q <= 1'b0;
      phyupd_timer_q <= {PGW_TBL_W{1'b0}};
      phyupd_timer_zero_q <= 1'b0;
      upd_open_q <= 1'b0;
      upd_end_q <= 1'b0;
      proto_err_q <= 1'b0;
    end else begin
      phyupd_ack_q <= mc_dfi_phyupd_ack;
      proto_err_q  <= phyupd_expire | phyupd_stray;
      upd_open_q   <= own_upd & (own_next == PGW_OWN_UPD);
      if (phyupd_raise) phyupd_req_q <= 1'b1;
      else if (init_accept || phyupd_expire || upd_close) phyupd_req_q <= 1'b0;
      if (init_accept || upd_close) upd_end_q <= 1'b0;
      else if (upd_end || phy_no_fit) upd_end_q <= 1'b1;
      // Load the timer in every clock without a request, so that the raise,
      // which depends on the other channels' grants, stays off its inputs
      if (!phyupd_req_q) begin
        phyupd_timer_q <= phyupd_timer_load;
        phyupd_timer_zero_q <= ~|phyupd_timer_load;
      end else begin
        if (|phyupd_timer_q) phyupd_timer_q <= phyupd_timer_q - 1'b1;
        phyupd_timer_zero_q <= ~|phyupd_timer_q[PGW_TBL_W-1:1];
      end
    end
  end

  // Check the fit, hand the engines over and count the handshakes
  wire [FIT_W:0] fit_room = {2'b00, csr_blackout_limit} - {2'b00, upd_len};
  wire fit_room_ok = ~fit_room[FIT_W] & (fit_room[FIT_W-1:0] >= FIT_FLOOR);
  wire [FIT_W-1:0] fit_phy_limit = fit_room[FIT_W-1:0] - FIT_FLOOR;
  wire [FIT_W-1:0] fit_ctl_limit = fit_room[FIT_W-1:0] + 1'b1;
  wire [STAT_W-1:0] stat_max = {STAT_W{1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_chk1_q <= 1'b0;
      ctl_chk2_q <= 1'b0;
      ctl_ack_q <= 1'b0;
      phy_chk1_q <= 1'b0;
      phy_chk2_q <= 1'b0;
      phy_chk3_q <= 1'b0;
      upd_go_q <= 1'b0;
      upd_run_q <= 1'b0;
      no_fit_q <= 1'b0;
      win_cmd_q <= 1'b0;
      rel_q <= 1'b0;
      fit_limit_q <= {FIT_W{1'b0}};
      fit_room_q <= 1'b0;
      backoff_on_q <= 1'b0;
      backoff_q <= {BACKOFF_W{1'b0}};
      stat_timeout_q <= {STAT_W{1'b0}};
      stat_late_q <= {STAT_W{1'b0}};
      stat_no_fit_q <= {STAT_W{1'b0}};
      stat_ctrlupd_q <= {STAT_W{1'b0}};
    end else begin
      ctl_chk1_q <= ctl_start & ~init_accept;
      ctl_chk2_q <= ctl_chk1_q & mc_dfi_ctrlupd_req & ~init_accept;
      phy_chk1_q <= phyupd_grant;
      phy_chk2_q <= phy_chk1_q & ~init_accept;
      phy_chk3_q <= phy_chk2_q & ~init_accept;
      upd_go_q <= ctl_enter | phy_fit;
      rel_q <= upd_close;

      // Pick the limit of the check one clock ahead
      fit_room_q <= fit_room_ok;
      fit_limit_q <= ctl_chk1_q ? fit_ctl_limit : fit_phy_limit;

      if (init_accept || upd_close || ctl_drop) ctl_ack_q <= 1'b0;
      else if (ctl_take) ctl_ack_q <= 1'b1;

      if (init_accept || upd_end || upd_close) upd_run_q <= 1'b0;
      else if (ctl_enter || phy_fit) upd_run_q <= 1'b1;

      if (init_accept || upd_close) no_fit_q <= 1'b0;
      else if (phy_no_fit) no_fit_q <= 1'b1;

      if (~own_upd) win_cmd_q <= 1'b0;
      else if (~cmd_idle) win_cmd_q <= 1'b1;

      // Hold the grant request off for the back-off
      if (init_accept) begin
        backoff_on_q <= 1'b0;
        backoff_q <= {BACKOFF_W{1'b0}};
      end else if (backoff_start) begin
        backoff_on_q <= |csr_backoff;
        backoff_q <= csr_backoff;
      end else if (backoff_on_q) begin
        backoff_on_q <= |backoff_q[BACKOFF_W-1:1];
        backoff_q <= backoff_q - 1'b1;
      end

      if (phyupd_expire && stat_timeout_q != stat_max) stat_timeout_q <= stat_timeout_q + 1'b1;
      if (phyupd_stray && stat_late_q != stat_max) stat_late_q <= stat_late_q + 1'b1;
      if ((phy_no_fit || ctl_refuse) && stat_no_fit_q != stat_max)
        stat_no_fit_q <= stat_no_fit_q + 1'b1;
      if (ctl_enter && stat_ctrlupd_q != stat_max) stat_ctrlupd_q <= stat_ctrlupd_q + 1'b1;
    end
  end

  // Measure the update windows
  wire upd_enter = ~own_upd & (own_next == PGW_OWN_UPD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_len_q   <= {BLK_LEN_W{1'b0}};
      blk_max_q   <= {BLK_MAX_W{1'b0}};
      blk_over_q  <= 1'b0;
      blk_count_q <= {BLK_COUNT_W{1'b0}};
    end else begin
      if (upd_enter) blk_len_q <= {{(BLK_LEN_W - 1) {1'b0}}, 1'b1};
      else if (own_upd && ~&blk_len_q) blk_len_q <= blk_len_q + 1'b1;
      if (upd_enter && ~&blk_count_q) blk_count_q <= blk_count_q + 1'b1;
      if (own_upd) begin
        if (blk_len_q[BLK_LEN_W-1]) blk_max_q <= {BLK_MAX_W{1'b1}};
        else if (blk_len_q[BLK_MAX_W-1:0] > blk_max_q) blk_max_q <= blk_len_q[BLK_MAX_W-1:0];
        if (blk_len_q > {1'b0, csr_blackout_limit}) blk_over_q <= 1'b1;
      end
    end
  end

  // Hold the engine across a switch and for T_SW_CKEH after it. A change of
  // clk_sp reloads the hold too, so a clock that arrives without a busy
  // clock is still held.
  reg sw_sp_seen_q;
  reg [PGW_TBL_W-1:0] sw_hold_q;
  reg sw_hold_on_q;
  reg [PGW_TBL_W-1:0] ckel_q;
  reg ckel_met_q;
  reg sw_safe_q;

  wire sw_load = clk_sw_busy | (clk_sp != sw_sp_seen_q);
  wire sw_hold = sw_load | sw_hold_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_sp_seen_q <= 1'b0;
      sw_hold_q <= {PGW_TBL_W{1'b0}};
      sw_hold_on_q <= 1'b0;
    end else begin
      sw_sp_seen_q <= clk_sp;
      if (sw_load) begin
        sw_hold_q <= sw_ckeh;
        sw_hold_on_q <= |sw_ckeh;
      end else if (sw_hold_on_q) begin
        sw_hold_q <= sw_hold_q - 1'b1;
        sw_hold_on_q <= |sw_hold_q[PGW_TBL_W-1:1];
      end
    end
  end

  // Time how long every rank's CKE has been low at the PHY
  wire phy_cke_any = |phy_dfi_cke;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckel_q <= {PGW_TBL_W{1'b0}};
      ckel_met_q <= 1'b0;
    end else if (phy_cke_any) begin
      ckel_q <= sw_ckel;
      ckel_met_q <= 1'b0;
    end else if (!ckel_met_q) begin
      if (|ckel_q) ckel_q <= ckel_q - 1'b1;
      ckel_met_q <= ~|ckel_q[PGW_TBL_W-1:1];
    end
  end

  // Keep held devices in reset with CKE low in every ownership state, so that
  // the controller cannot release them at a clock they were not trained for
  wire [PGW_PHASES*NUM_RANK-1:0] held_mask = {PGW_PHASES * NUM_RANK{~seq_held}};
  wire [PGW_PHASES*NUM_RANK-1:0] mc_cke_held = mc_dfi_cke & held_mask;
  wire mc_reset_n_held = mc_dfi_reset_n & ~seq_held;
  wire [PGW_PHASES*NUM_RANK-1:0] eng_cke_held = eng_cke & held_mask;
  wire eng_reset_n_held = eng_reset_n & ~seq_held;

  // Report a safe switch point
  wire sw_quiet = own_init & cmd_idle & ~cmd_valid & blk_quiet & (~phy_dfi_reset_n | ckel_met_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_safe_q <= 1'b0;
    end else begin
      sw_safe_q <= own_reset | sw_quiet;
    end
  end

  // Let the engine issue after the fall or inside an open window, until its
  // owner is done, and never across a switch
  assign eng_run = ((own_init & ~init_hold_q & ~init_end_q) | (upd_run_q & ~upd_end_q)) & ~sw_hold;

  pgw_dfi_cmd #(
      .NUM_RANK(NUM_RANK)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_cur(tbl_cur),
      .own_state(own_q),
      .eng_run(eng_run),
      .mc_dfi_init_start(mc_dfi_init_start),
      .mc_cke_last(mc_cke_held[(PGW_PHASES-1)*NUM_RANK+:NUM_RANK]),
      .mc_dfi_reset_n(mc_reset_n_held),
      .phy_dfi_address(phy_dfi_address),
      .phy_dfi_cs(phy_dfi_cs),
      .phy_dfi_rddata(phy_dfi_rddata),
      .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
      .phy_dq_sample(phy_dq_sample),
      .ctrl_rd_zero(ctrl_rd_zero),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_op(cmd_op),
      .cmd_rank(cmd_rank),
      .cmd_addr(cmd_addr),
      .cmd_data(cmd_data),
      .cmd_ca(cmd_ca),
      .cmd_wait_idx(cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .cmd_idle(cmd_idle),
      .eng_address(eng_address),
      .eng_cs(eng_cs),
      .eng_cke(eng_cke),
      .eng_reset_n(eng_reset_n),
      .eng_rddata_en(eng_rddata_en),
      .blk_rd_busy(blk_rd_busy),
      .blk_quiet(blk_quiet),
      .fit_limit(fit_limit_q),
      .gap_fits(gap_fits),
      .phy_rd_en(phy_dfi_rddata_en),
      .phy_dfi_rddata_dbi(phy_dfi_rddata_dbi),
      .cmd_wrdata(cmd_wrdata),
      .eng_wrdata_en(eng_wrdata_en),
      .eng_wrdata(eng_wrdata),
      .eng_wrdata_mask(eng_wrdata_mask),
      .rd_trial_valid(dfi_rd_trial_valid),
      .rd_trial_data(dfi_rd_trial_data)
  );

  pgw_dfi_mux #(
      .NUM_RANK(NUM_RANK)
  ) u_mux (
      .clk(clk),
      .rst_n(rst_n),
      .own_state(own_q),
      .mc_dfi_address(mc_dfi_address),
      .mc_dfi_cs(mc_dfi_cs),
      .mc_dfi_cke(mc_cke_held),
      .mc_dfi_reset_n(mc_reset_n_held),
      .mc_dfi_wrdata(mc_dfi_wrdata),
      .mc_dfi_wrdata_mask(mc_dfi_wrdata_mask),
      .mc_dfi_wrdata_en(mc_dfi_wrdata_en),
      .mc_dfi_rddata_en(mc_dfi_rddata_en),
      .mc_dfi_rddata(mc_dfi_rddata),
      .mc_dfi_rddata_dbi(mc_dfi_rddata_dbi),
      .mc_dfi_rddata_valid(mc_dfi_rddata_valid),
      .eng_address(eng_address),
      .eng_cs(eng_cs),
      .eng_cke(eng_cke_held),
      .eng_reset_n(eng_reset_n_held),
      .eng_rddata_en(eng_rddata_en),
      .phy_dfi_address(phy_dfi_address),
      .phy_dfi_cs(phy_dfi_cs),
      .phy_dfi_cke(phy_dfi_cke),
      .phy_dfi_reset_n(phy_dfi_reset_n),
      .phy_dfi_wrdata(phy_dfi_wrdata),
      .phy_dfi_wrdata_mask(phy_dfi_wrdata_mask),
      .phy_dfi_wrdata_en(phy_dfi_wrdata_en),
      .phy_dfi_rddata_en(phy_dfi_rddata_en),
      .phy_dfi_rddata(phy_dfi_rddata),
      .phy_dfi_rddata_dbi(phy_dfi_rddata_dbi),
      .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
      .blk_rd_busy(blk_rd_busy),
      .ctrl_rd_zero(ctrl_rd_zero),
      .eng_wrdata_en(eng_wrdata_en),
      .eng_wrdata(eng_wrdata),
      .eng_wrdata_mask(eng_wrdata_mask)
  );

  // Outputs
  assign dfi_own_state = own_q;
  assign dfi_init_req = init_req_q;
  assign dfi_init_sp = sp_q;
  assign dfi_init_restart = init_restart_q;
  assign mc_dfi_init_complete = init_complete_q;
  assign mc_dfi_phyupd_req = phyupd_req_q;
  assign mc_dfi_phyupd_type = PHYUPD_TYPE_DRAM;
  assign dfi_upd_open = upd_open_q;
  assign dfi_proto_err = proto_err_q;
  assign dfi_cmd_idle = cmd_idle;
  assign dfi_blk_max = blk_max_q;
  assign dfi_blk_over = blk_over_q;
  assign dfi_blk_count = blk_count_q;
  assign mc_dfi_ctrlupd_ack = ctl_ack_q;
  assign dfi_upd_req = upd_ask | phyupd_req_q | ctl_busy | own_upd;
  assign dfi_upd_go = upd_go_q;
  assign dfi_upd_stat = {stat_ctrlupd_q, stat_no_fit_q, stat_late_q, stat_timeout_q};
  assign dfi_sw_safe = sw_safe_q;

  // Table entries outside the timing blocks are read by other units
  wire unused_dfi = &{
    1'b0,
    csr_table[PGW_TBL_BUS_W-1:(PGW_TBL_TIMING_SP1+PGW_TIMING_ENTRIES)*PGW_TBL_W]
  };

endmodule
