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
    dfi_blk_count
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

  // Local sizes
  localparam integer TIMING_BUS_W = PGW_TIMING_ENTRIES * PGW_TBL_W;
  localparam integer BLK_LEN_W = 9;
  localparam integer BLK_MAX_W = 8;
  localparam integer BLK_COUNT_W = 16;
  localparam [1:0] PHYUPD_TYPE_DRAM = 2'b00;

  // Timing block of the current set point
  reg sp_q;

  wire [TIMING_BUS_W-1:0] tbl_sp0 = csr_table[PGW_TBL_TIMING_SP0*PGW_TBL_W+:TIMING_BUS_W];
  wire [TIMING_BUS_W-1:0] tbl_sp1 = csr_table[PGW_TBL_TIMING_SP1*PGW_TBL_W+:TIMING_BUS_W];
  wire [TIMING_BUS_W-1:0] tbl_cur = sp_q ? tbl_sp1 : tbl_sp0;
  wire [PGW_TBL_W-1:0] phyupd_resp = tbl_cur[PGW_T_PHYUPD_RESP*PGW_TBL_W+:PGW_TBL_W];

  // Ownership state
  reg [1:0] own_q;
  reg [1:0] own_next;
  reg init_hold_q;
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
  wire [PGW_ADDR_W-1:0] eng_address;
  wire [PGW_PHASES*NUM_RANK-1:0] eng_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] eng_cke;
  wire eng_reset_n;
  wire [PGW_PHASES-1:0] eng_rddata_en;

  // Accept an initialization once the window's commands have finished
  wire own_reset = (own_q == PGW_OWN_RESET);
  wire own_init = (own_q == PGW_OWN_INIT);
  wire own_mc = (own_q == PGW_OWN_MC);
  wire own_upd = (own_q == PGW_OWN_UPD);

  wire init_open = own_reset | own_mc | (own_upd & cmd_idle);
  wire init_accept = mc_dfi_init_start & csr_table_valid & init_open;

  // Hold INIT after the sequencer's done until the block is quiet, so that
  // the controller's first command keeps the gaps of the block's last ones.
  wire init_done = own_init & ~init_hold_q & ~init_end_q & seq_init_done;
  wire init_finish = own_init & init_end_q & blk_quiet;

  // A start that rises from the clock of the sequencer's done on is taken from
  // MC one clock after the finish instead of restarting a finished run.
  wire init_rise = own_init & ~init_hold_q & ~init_end_q & mc_dfi_init_start & ~seq_init_done;
  wire init_fall = own_init & init_hold_q & ~mc_dfi_init_start;
  wire sp_take = mc_dfi_init_start & (init_accept | init_rise | (own_init & init_hold_q));

  // Request, grant and withdraw update windows
  wire phyupd_raise = own_mc & ~phyupd_req_q & upd_req & upd_grant & ~mc_dfi_init_start;
  wire phyupd_grant = own_mc & phyupd_req_q & mc_dfi_phyupd_ack & ~init_accept;
  wire phyupd_expire = own_mc & phyupd_req_q & ~mc_dfi_phyupd_ack & phyupd_timer_zero_q &
      ~init_accept;
  wire phyupd_stray = mc_dfi_phyupd_ack & ~phyupd_ack_q & ~phyupd_req_q;
  wire upd_end = own_upd & upd_done;
  wire upd_close = own_upd & upd_end_q & blk_quiet & ~init_accept;
  wire [PGW_TBL_W-1:0] phyupd_timer_load = (|phyupd_resp) ? phyupd_resp - 1'b1 : {PGW_TBL_W{1'b0}};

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
        else if (phyupd_grant) own_next = PGW_OWN_UPD;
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
      if (init_done) init_end_q <= 1'b1;
      else if (init_finish) init_end_q <= 1'b0;
      if (init_accept) init_complete_q <= 1'b0;
      else if (init_finish) init_complete_q <= 1'b1;
      if (sp_take) sp_q <= mc_dfi_frequency;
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
      else if (upd_end) upd_end_q <= 1'b1;
      if (phyupd_raise) begin
        phyupd_timer_q <= phyupd_timer_load;
        phyupd_timer_zero_q <= ~|phyupd_timer_load;
      end else begin
        if (|phyupd_timer_q) phyupd_timer_q <= phyupd_timer_q - 1'b1;
        phyupd_timer_zero_q <= ~|phyupd_timer_q[PGW_TBL_W-1:1];
      end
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

  // Let the engine issue after the fall or inside an open window, until its
  // owner is done
  assign eng_run = (own_init & ~init_hold_q & ~init_end_q) | (upd_open_q & ~upd_end_q);

  pgw_dfi_cmd #(
      .NUM_RANK(NUM_RANK)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_cur(tbl_cur),
      .own_state(own_q),
      .eng_run(eng_run),
      .mc_dfi_init_start(mc_dfi_init_start),
      .mc_cke_last(mc_dfi_cke[(PGW_PHASES-1)*NUM_RANK+:NUM_RANK]),
      .mc_dfi_reset_n(mc_dfi_reset_n),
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
      .blk_quiet(blk_quiet)
  );

  pgw_dfi_mux #(
      .NUM_RANK(NUM_RANK)
  ) u_mux (
      .clk(clk),
      .rst_n(rst_n),
      .own_state(own_q),
      .mc_dfi_address(mc_dfi_address),
      .mc_dfi_cs(mc_dfi_cs),
      .mc_dfi_cke(mc_dfi_cke),
      .mc_dfi_reset_n(mc_dfi_reset_n),
      .mc_dfi_wrdata(mc_dfi_wrdata),
      .mc_dfi_wrdata_mask(mc_dfi_wrdata_mask),
      .mc_dfi_wrdata_en(mc_dfi_wrdata_en),
      .mc_dfi_rddata_en(mc_dfi_rddata_en),
      .mc_dfi_rddata(mc_dfi_rddata),
      .mc_dfi_rddata_dbi(mc_dfi_rddata_dbi),
      .mc_dfi_rddata_valid(mc_dfi_rddata_valid),
      .eng_address(eng_address),
      .eng_cs(eng_cs),
      .eng_cke(eng_cke),
      .eng_reset_n(eng_reset_n),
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
      .ctrl_rd_zero(ctrl_rd_zero)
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

  // Controller updates are never taken in this release
  assign mc_dfi_ctrlupd_ack = 1'b0;

  // Table entries outside the timing blocks are read by other units
  wire unused_dfi = &{
    1'b0,
    mc_dfi_ctrlupd_req,
    csr_table[PGW_TBL_BUS_W-1:(PGW_TBL_TIMING_SP1+PGW_TIMING_ENTRIES)*PGW_TBL_W]
  };

endmodule
