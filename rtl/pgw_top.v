// Pungwe-CBT top level

module pgw_top (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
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
    phy_ca_code,
    phy_cs_code,
    phy_wdqs_code,
    phy_gate_code,
    phy_gate_coarse,
    phy_trk_code,
    phy_rdq_code,
    phy_wdq_code,
    phy_hvref_code,
    phy_train_dq_oe,
    phy_train_dq,
    phy_train_dqs,
    phy_dq_sample,
    phy_gate_dqs,
    phy_trk_dqs,
    phy_trk_valid,
    clk_sp_req,
    clk_sp_cur
);

  parameter integer NUM_CH = 4;
  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"
  `include "pgw_eye.vh"

  input wire clk;
  input wire rst_n;

  // APB4
  input wire [PGW_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PGW_APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [PGW_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // DFI, controller side
  input wire [NUM_CH*PGW_ADDR_W-1:0] mc_dfi_address;
  input wire [NUM_CH*PGW_PHASES*NUM_RANK-1:0] mc_dfi_cs;
  input wire [NUM_CH*PGW_PHASES*NUM_RANK-1:0] mc_dfi_cke;
  input wire [NUM_CH-1:0] mc_dfi_reset_n;
  input wire [NUM_CH*PGW_DATA_W-1:0] mc_dfi_wrdata;
  input wire [NUM_CH*PGW_MASK_W-1:0] mc_dfi_wrdata_mask;
  input wire [NUM_CH*PGW_PHASES-1:0] mc_dfi_wrdata_en;
  input wire [NUM_CH*PGW_PHASES-1:0] mc_dfi_rddata_en;
  output wire [NUM_CH*PGW_DATA_W-1:0] mc_dfi_rddata;
  output wire [NUM_CH*PGW_MASK_W-1:0] mc_dfi_rddata_dbi;
  output wire [NUM_CH*PGW_PHASES-1:0] mc_dfi_rddata_valid;
  input wire [NUM_CH-1:0] mc_dfi_init_start;
  input wire [NUM_CH-1:0] mc_dfi_frequency;
  output wire [NUM_CH-1:0] mc_dfi_init_complete;
  output wire [NUM_CH-1:0] mc_dfi_phyupd_req;
  output wire [NUM_CH*2-1:0] mc_dfi_phyupd_type;
  input wire [NUM_CH-1:0] mc_dfi_phyupd_ack;
  input wire [NUM_CH-1:0] mc_dfi_ctrlupd_req;
  output wire [NUM_CH-1:0] mc_dfi_ctrlupd_ack;

  // DFI, PHY side
  output wire [NUM_CH*PGW_ADDR_W-1:0] phy_dfi_address;
  output wire [NUM_CH*PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  output wire [NUM_CH*PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  output wire [NUM_CH-1:0] phy_dfi_reset_n;
  output wire [NUM_CH*PGW_DATA_W-1:0] phy_dfi_wrdata;
  output wire [NUM_CH*PGW_MASK_W-1:0] phy_dfi_wrdata_mask;
  output wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_wrdata_en;
  output wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_rddata_en;
  input wire [NUM_CH*PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [NUM_CH*PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  input wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_rddata_valid;

  // PHY delay and VREF codes
  output wire [NUM_CH*NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] phy_ca_code;
  output wire [NUM_CH*NUM_RANK*PGW_TAP_W-1:0] phy_cs_code;
  output wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_wdqs_code;
  output wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_gate_code;
  output wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] phy_gate_coarse;
  output wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_trk_code;
  output wire [NUM_CH*NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] phy_rdq_code;
  output wire [NUM_CH*NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] phy_wdq_code;
  output wire [NUM_CH*PGW_VCODE_W-1:0] phy_hvref_code;

  // PHY training sideband
  output wire [NUM_CH*PGW_DQ_W-1:0] phy_train_dq_oe;
  output wire [NUM_CH*PGW_DQ_W-1:0] phy_train_dq;
  output wire [NUM_CH*PGW_BYTES-1:0] phy_train_dqs;
  input wire [NUM_CH*PGW_DQ_W-1:0] phy_dq_sample;
  input wire [NUM_CH*PGW_BYTES-1:0] phy_gate_dqs;
  input wire [NUM_CH*NUM_RANK*PGW_BYTES-1:0] phy_trk_dqs;
  input wire [NUM_CH-1:0] phy_trk_valid;

  // Set-point clock
  output wire clk_sp_req;
  input wire clk_sp_cur;

  localparam integer CMD_W = PGW_PHASES * NUM_RANK;
  localparam integer RCA_W = NUM_RANK * PGW_CA_W * PGW_TAP_W;
  localparam integer RTAP_W = NUM_RANK * PGW_TAP_W;
  localparam integer RBYTE_W = NUM_RANK * PGW_BYTES * PGW_TAP_W;
  localparam integer RCOARSE_W = NUM_RANK * PGW_BYTES * PGW_COARSE_W;
  localparam integer RLANE_W = NUM_RANK * PGW_LANES * PGW_TAP_W;

  // Synchronized reset
  wire rst_sync_n;

  // Configuration from the registers
  wire csr_table_valid;
  wire [PGW_TBL_BUS_W-1:0] csr_table;
  wire [PGW_NUM_STEPS-1:0] csr_step_en;
  wire [3:0] csr_retry;
  wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  wire [NUM_CH-1:0] csr_cold_start;
  wire [NUM_CH-1:0] csr_retrain;
  wire [NUM_CH-1:0] csr_abort;
  wire [PGW_CNT_W-1:0] csr_trials;
  wire [PGW_CNT_W-1:0] csr_thresh;
  wire [3:0] csr_coarse;
  wire [2:0] csr_hyst;
  wire [7:0] csr_bound;
  wire [1:0] csr_pat_mode;
  wire [22:0] csr_pat_seed;
  wire [PGW_VROW_W-1:0] csr_cbt_row_first;
  wire [PGW_VROW_W-1:0] csr_cbt_row_last;
  wire [PGW_TAP_W-1:0] csr_cbt_seed;
  wire [PGW_CC_CS_PATTERN_W-1:0] csr_cbt_cs_pattern;
  wire [PGW_VCODE_W-1:0] csr_vref_ca_start;
  wire [1:0] csr_vref_ca_step;
  wire [PGW_VCODE_W-1:0] csr_vref_dq_start;
  wire [1:0] csr_vref_dq_step;
  wire [PGW_VCODE_W-1:0] csr_hvref_start;
  wire [1:0] csr_hvref_step;
  wire [PGW_VCODE_W-1:0] csr_vref_ca_boot;
  wire [PGW_VCODE_W-1:0] csr_vref_dq_boot;
  wire [PGW_VCODE_W-1:0] csr_hvref_boot;
  wire [PGW_APB_DATA_W-1:0] csr_rdq_cfg;
  wire [PGW_VC_W-1:0] csr_rvref_cfg;
  wire [PGW_VC_W-1:0] csr_wvref_cfg;
  wire [PGW_TAP_W-1:0] csr_default_code;
  wire [7:0] csr_blackout_limit;
  wire [3:0] csr_step_limit;
  wire [NUM_CH-1:0] csr_res_ready;
  wire [NUM_CH-1:0] csr_res_rvalid;
  wire [15:0] csr_res_rdata;
  wire [PGW_EYE_TAPS_W-1:0] csr_eye_row_coef;
  wire [PGW_EYE_TAPS_W-1:0] csr_eye_col_coef;
  wire [PGW_EYE_VMARGIN_W-1:0] csr_eye_value_margin;
  wire [PGW_EYE_RMARGIN_W-1:0] csr_eye_run_margin;
  wire [PGW_EYE_CELL_W-1:0] csr_eye_min;
  wire csr_eye_map_req;
  wire [PGW_EYE_MAP_IDX_W-1:0] csr_eye_map_addr;
  wire [PGW_EYE_RS_IDX_W-1:0] csr_eye_rs_addr;

  // Eye engine
  wire [NUM_CH-1:0] chan_eye_row_we;
  wire [NUM_CH*PGW_EYE_ROW_W-1:0] chan_eye_row_addr;
  wire [NUM_CH*PGW_EYE_ENTRY_W-1:0] chan_eye_row_data;
  wire [NUM_CH-1:0] chan_eye_row_clear;
  wire [NUM_CH-1:0] chan_eye_req;
  wire [NUM_CH*PGW_CNT_W-1:0] chan_eye_trials;
  wire [NUM_CH-1:0] chan_eye_cancel;
  wire [NUM_CH-1:0] eye_row_lock;
  wire [NUM_CH-1:0] eye_done;
  wire [PGW_EYE_ROW_W-1:0] eye_res_row;
  wire [PGW_EYE_COL_W-1:0] eye_res_col;
  wire [PGW_EYE_CELL_W-1:0] eye_res_max;
  wire eye_res_no_eye;
  wire eye_map_ack;
  wire [PGW_APB_DATA_W-1:0] eye_map_rdata;
  wire [PGW_EYE_ENTRY_W-1:0] eye_rs_rdata;

  // Channel status
  wire [NUM_CH*2-1:0] ch_own;
  wire [NUM_CH-1:0] ch_busy;
  wire [NUM_CH*PGW_STEP_W-1:0] ch_step;
  wire [NUM_CH-1:0] ch_done;
  wire [NUM_CH-1:0] ch_failed;
  wire [NUM_CH-1:0] ch_aborted;
  wire [NUM_CH*4-1:0] ch_retries;
  wire [NUM_CH*PGW_ERR_W-1:0] ch_err;
  wire [NUM_CH*PGW_STEP_W-1:0] ch_fail_step;
  wire [NUM_CH*2-1:0] ch_trained;
  wire [NUM_CH-1:0] ch_sp;
  wire [NUM_CH*2*PGW_NUM_STEPS-1:0] ch_step_status;
  wire [NUM_CH*32-1:0] ch_time;
  wire [NUM_CH*8-1:0] ch_blk_max;
  wire [NUM_CH-1:0] ch_blk_over;
  wire [NUM_CH*16-1:0] ch_blk_count;
  wire [NUM_CH*32-1:0] ch_edge;
  wire [NUM_CH-1:0] ch_evt_done;
  wire [NUM_CH-1:0] ch_evt_fail;
  wire [NUM_CH-1:0] ch_evt_retrain;
  wire [NUM_CH-1:0] ch_evt_proto;
  wire [NUM_CH-1:0] ch_init_accept;
  wire [NUM_CH-1:0] ch_res_valid;
  wire [NUM_CH-1:0] ch_res_we;
  wire [NUM_CH*8-1:0] ch_res_addr;
  wire [NUM_CH*16-1:0] ch_res_wdata;
  wire [NUM_CH-1:0] ch_upd_req;
  wire [NUM_CH-1:0] arb_upd_grant;

  // Update window and tracking registers
  wire [15:0] csr_backoff;
  wire csr_trk_en;
  wire [1:0] csr_trk_bursts;
  wire [7:0] csr_trk_bound;
  wire [7:0] csr_trk_dist;
  wire [31:0] csr_trk_period;
  wire [15:0] csr_trk_gain;
  wire [7:0] csr_trk_mr4_low;
  wire [7:0] csr_trk_mr4_high;
  wire [NUM_CH*32-1:0] ch_upd_stat;
  wire [NUM_CH*32-1:0] ch_trk_stat;

  // Set-point clock and barriers
  wire clk_sp;
  wire clk_sw_busy;
  wire clk_chg;
  wire clk_op_done;
  wire clk_sw_drop;
  wire clk_upd_block;
  wire [NUM_CH-1:0] clk_go;
  wire [NUM_CH-1:0] clk_fail;
  wire [NUM_CH-1:0] ch_sw_ready;
  wire [NUM_CH-1:0] ch_sw_ask;
  wire [NUM_CH-1:0] ch_sw_sp;
  wire [NUM_CH-1:0] ch_sw_op;
  wire [NUM_CH-1:0] ch_sw_wait;
  wire [NUM_CH-1:0] ch_join;
  wire [NUM_CH-1:0] ch_join_sp;
  wire [NUM_CH-1:0] ch_join_cold;
  wire [NUM_CH-1:0] ch_join_borrow;
  wire [NUM_CH*NUM_RANK*2-1:0] ch_ca_trained;
  wire [31:0] clk_status;
  wire [31:0] clk_count;

  pgw_rst_sync u_rst_sync (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  pgw_csr #(
      .NUM_CH  (NUM_CH),
      .NUM_RANK(NUM_RANK)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .csr_table_valid(csr_table_valid),
      .csr_table(csr_table),
      .csr_step_en(csr_step_en),
      .csr_retry(csr_retry),
      .csr_wdog(csr_wdog),
      .csr_cold_start(csr_cold_start),
      .csr_retrain(csr_retrain),
      .csr_abort(csr_abort),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .csr_cbt_row_first(csr_cbt_row_first),
      .csr_cbt_row_last(csr_cbt_row_last),
      .csr_cbt_seed(csr_cbt_seed),
      .csr_cbt_cs_pattern(csr_cbt_cs_pattern),
      .csr_eye_row_coef(csr_eye_row_coef),
      .csr_eye_col_coef(csr_eye_col_coef),
      .csr_eye_value_margin(csr_eye_value_margin),
      .csr_eye_run_margin(csr_eye_run_margin),
      .csr_eye_min(csr_eye_min),
      .csr_vref_ca_start(csr_vref_ca_start),
      .csr_vref_ca_step(csr_vref_ca_step),
      .csr_vref_dq_start(csr_vref_dq_start),
      .csr_vref_dq_step(csr_vref_dq_step),
      .csr_hvref_start(csr_hvref_start),
      .csr_hvref_step(csr_hvref_step),
      .csr_vref_ca_boot(csr_vref_ca_boot),
      .csr_vref_dq_boot(csr_vref_dq_boot),
      .csr_hvref_boot(csr_hvref_boot),
      .csr_rdq_cfg(csr_rdq_cfg),
      .csr_rvref_cfg(csr_rvref_cfg),
      .csr_wvref_cfg(csr_wvref_cfg),
      .csr_default_code(csr_default_code),
      .csr_blackout_limit(csr_blackout_limit),
      .csr_step_limit(csr_step_limit),
      .ch_own(ch_own),
      .ch_busy(ch_busy),
      .ch_step(ch_step),
      .ch_done(ch_done),
      .ch_failed(ch_failed),
      .ch_aborted(ch_aborted),
      .ch_retries(ch_retries),
      .ch_err(ch_err),
      .ch_fail_step(ch_fail_step),
      .ch_trained(ch_trained),
      .ch_sp(ch_sp),
      .ch_step_status(ch_step_status),
      .ch_time(ch_time),
      .ch_blk_max(ch_blk_max),
      .ch_blk_over(ch_blk_over),
      .ch_blk_count(ch_blk_count),
      .ch_edge(ch_edge),
      .ch_evt_done(ch_evt_done),
      .ch_evt_fail(ch_evt_fail),
      .ch_evt_retrain(ch_evt_retrain),
      .ch_evt_proto(ch_evt_proto),
      .ch_init_accept(ch_init_accept),
      .ch_res_valid(ch_res_valid),
      .csr_res_ready(csr_res_ready),
      .ch_res_we(ch_res_we),
      .ch_res_addr(ch_res_addr),
      .ch_res_wdata(ch_res_wdata),
      .csr_res_rvalid(csr_res_rvalid),
      .csr_res_rdata(csr_res_rdata),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_max(eye_res_max),
      .eye_res_no_eye(eye_res_no_eye),
      .csr_eye_map_req(csr_eye_map_req),
      .csr_eye_map_addr(csr_eye_map_addr),
      .eye_map_ack(eye_map_ack),
      .eye_map_rdata(eye_map_rdata),
      .csr_eye_rs_addr(csr_eye_rs_addr),
      .eye_rs_rdata(eye_rs_rdata),
      .csr_backoff(csr_backoff),
      .csr_trk_en(csr_trk_en),
      .csr_trk_bursts(csr_trk_bursts),
      .csr_trk_bound(csr_trk_bound),
      .csr_trk_dist(csr_trk_dist),
      .csr_trk_period(csr_trk_period),
      .csr_trk_gain(csr_trk_gain),
      .csr_trk_mr4_low(csr_trk_mr4_low),
      .csr_trk_mr4_high(csr_trk_mr4_high),
      .ch_upd_stat(ch_upd_stat),
      .ch_trk_stat(ch_trk_stat),
      .clk_status(clk_status),
      .clk_count(clk_count)
  );

  pgw_eye #(
      .NUM_CH(NUM_CH)
  ) u_eye (
      .clk(clk),
      .rst_n(rst_sync_n),
      .chan_eye_row_we(chan_eye_row_we),
      .chan_eye_row_addr(chan_eye_row_addr),
      .chan_eye_row_data(chan_eye_row_data),
      .chan_eye_row_clear(chan_eye_row_clear),
      .chan_eye_req(chan_eye_req),
      .chan_eye_trials(chan_eye_trials),
      .chan_eye_cancel(chan_eye_cancel),
      .eye_row_lock(eye_row_lock),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_max(eye_res_max),
      .eye_res_no_eye(eye_res_no_eye),
      .csr_eye_row_coef(csr_eye_row_coef),
      .csr_eye_col_coef(csr_eye_col_coef),
      .csr_eye_value_margin(csr_eye_value_margin),
      .csr_eye_run_margin(csr_eye_run_margin),
      .csr_eye_min(csr_eye_min),
      .csr_eye_map_req(csr_eye_map_req),
      .csr_eye_map_addr(csr_eye_map_addr),
      .eye_map_ack(eye_map_ack),
      .eye_map_rdata(eye_map_rdata),
      .csr_eye_rs_addr(csr_eye_rs_addr),
      .eye_rs_rdata(eye_rs_rdata)
  );

  pgw_seq_arb #(
      .NUM_CH(NUM_CH)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .arb_req(ch_upd_req),
      .arb_block(clk_upd_block),
      .arb_grant(arb_upd_grant)
  );

  pgw_seq_clk #(
      .NUM_CH(NUM_CH)
  ) u_clk (
      .clk(clk),
      .rst_n(rst_sync_n),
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
      .chan_join(ch_join),
      .chan_join_sp(ch_join_sp),
      .chan_join_cold(ch_join_cold),
      .chan_join_borrow(ch_join_borrow),
      .chan_own(ch_own),
      .chan_busy(ch_busy),
      .chan_sw_ready(ch_sw_ready),
      .chan_sw_ask(ch_sw_ask),
      .chan_sw_sp(ch_sw_sp),
      .chan_sw_op(ch_sw_op),
      .chan_sw_wait(ch_sw_wait),
      .clk_status(clk_status),
      .clk_count(clk_count)
  );

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_chan
      pgw_chan #(
          .NUM_RANK(NUM_RANK)
      ) u_chan (
          .clk(clk),
          .rst_n(rst_sync_n),
          .csr_table_valid(csr_table_valid),
          .csr_table(csr_table),
          .csr_step_en(csr_step_en),
          .csr_retry(csr_retry),
          .csr_wdog(csr_wdog),
          .csr_cold_start(csr_cold_start[ch]),
          .csr_retrain(csr_retrain[ch]),
          .csr_abort(csr_abort[ch]),
          .csr_trials(csr_trials),
          .csr_thresh(csr_thresh),
          .csr_coarse(csr_coarse),
          .csr_hyst(csr_hyst),
          .csr_bound(csr_bound),
          .csr_pat_mode(csr_pat_mode),
          .csr_pat_seed(csr_pat_seed),
          .csr_cbt_row_first(csr_cbt_row_first),
          .csr_cbt_row_last(csr_cbt_row_last),
          .csr_cbt_seed(csr_cbt_seed),
          .csr_cbt_cs_pattern(csr_cbt_cs_pattern),
          .csr_vref_ca_start(csr_vref_ca_start),
          .csr_vref_ca_step(csr_vref_ca_step),
          .csr_vref_dq_start(csr_vref_dq_start),
          .csr_hvref_start(csr_hvref_start),
          .csr_default_code(csr_default_code),
          .csr_blackout_limit(csr_blackout_limit),
          .csr_step_limit(csr_step_limit),
          .mc_dfi_address(mc_dfi_address[ch*PGW_ADDR_W+:PGW_ADDR_W]),
          .mc_dfi_cs(mc_dfi_cs[ch*CMD_W+:CMD_W]),
          .mc_dfi_cke(mc_dfi_cke[ch*CMD_W+:CMD_W]),
          .mc_dfi_reset_n(mc_dfi_reset_n[ch]),
          .mc_dfi_wrdata(mc_dfi_wrdata[ch*PGW_DATA_W+:PGW_DATA_W]),
          .mc_dfi_wrdata_mask(mc_dfi_wrdata_mask[ch*PGW_MASK_W+:PGW_MASK_W]),
          .mc_dfi_wrdata_en(mc_dfi_wrdata_en[ch*PGW_PHASES+:PGW_PHASES]),
          .mc_dfi_rddata_en(mc_dfi_rddata_en[ch*PGW_PHASES+:PGW_PHASES]),
          .mc_dfi_rddata(mc_dfi_rddata[ch*PGW_DATA_W+:PGW_DATA_W]),
          .mc_dfi_rddata_dbi(mc_dfi_rddata_dbi[ch*PGW_MASK_W+:PGW_MASK_W]),
          .mc_dfi_rddata_valid(mc_dfi_rddata_valid[ch*PGW_PHASES+:PGW_PHASES]),
          .mc_dfi_init_start(mc_dfi_init_start[ch]),
          .mc_dfi_frequency(mc_dfi_frequency[ch]),
          .mc_dfi_init_complete(mc_dfi_init_complete[ch]),
          .mc_dfi_phyupd_req(mc_dfi_phyupd_req[ch]),
          .mc_dfi_phyupd_type(mc_dfi_phyupd_type[ch*2+:2]),
          .mc_dfi_phyupd_ack(mc_dfi_phyupd_ack[ch]),
          .mc_dfi_ctrlupd_req(mc_dfi_ctrlupd_req[ch]),
          .mc_dfi_ctrlupd_ack(mc_dfi_ctrlupd_ack[ch]),
          .phy_dfi_address(phy_dfi_address[ch*PGW_ADDR_W+:PGW_ADDR_W]),
          .phy_dfi_cs(phy_dfi_cs[ch*CMD_W+:CMD_W]),
          .phy_dfi_cke(phy_dfi_cke[ch*CMD_W+:CMD_W]),
          .phy_dfi_reset_n(phy_dfi_reset_n[ch]),
          .phy_dfi_wrdata(phy_dfi_wrdata[ch*PGW_DATA_W+:PGW_DATA_W]),
          .phy_dfi_wrdata_mask(phy_dfi_wrdata_mask[ch*PGW_MASK_W+:PGW_MASK_W]),
          .phy_dfi_wrdata_en(phy_dfi_wrdata_en[ch*PGW_PHASES+:PGW_PHASES]),
          .phy_dfi_rddata_en(phy_dfi_rddata_en[ch*PGW_PHASES+:PGW_PHASES]),
          .phy_dfi_rddata(phy_dfi_rddata[ch*PGW_DATA_W+:PGW_DATA_W]),
          .phy_dfi_rddata_dbi(phy_dfi_rddata_dbi[ch*PGW_MASK_W+:PGW_MASK_W]),
          .phy_dfi_rddata_valid(phy_dfi_rddata_valid[ch*PGW_PHASES+:PGW_PHASES]),
          .phy_ca_code(phy_ca_code[ch*RCA_W+:RCA_W]),
          .phy_cs_code(phy_cs_code[ch*RTAP_W+:RTAP_W]),
          .phy_wdqs_code(phy_wdqs_code[ch*RBYTE_W+:RBYTE_W]),
          .phy_gate_code(phy_gate_code[ch*RBYTE_W+:RBYTE_W]),
          .phy_gate_coarse(phy_gate_coarse[ch*RCOARSE_W+:RCOARSE_W]),
          .phy_trk_code(phy_trk_code[ch*RBYTE_W+:RBYTE_W]),
          .phy_rdq_code(phy_rdq_code[ch*RLANE_W+:RLANE_W]),
          .phy_wdq_code(phy_wdq_code[ch*RLANE_W+:RLANE_W]),
          .phy_hvref_code(phy_hvref_code[ch*PGW_VCODE_W+:PGW_VCODE_W]),
          .phy_train_dq_oe(phy_train_dq_oe[ch*PGW_DQ_W+:PGW_DQ_W]),
          .phy_train_dq(phy_train_dq[ch*PGW_DQ_W+:PGW_DQ_W]),
          .phy_train_dqs(phy_train_dqs[ch*PGW_BYTES+:PGW_BYTES]),
          .phy_dq_sample(phy_dq_sample[ch*PGW_DQ_W+:PGW_DQ_W]),
          .phy_gate_dqs(phy_gate_dqs[ch*PGW_BYTES+:PGW_BYTES]),
          .phy_trk_dqs(phy_trk_dqs[ch*NUM_RANK*PGW_BYTES+:NUM_RANK*PGW_BYTES]),
          .phy_trk_valid(phy_trk_valid[ch]),
          .chan_upd_req(ch_upd_req[ch]),
          .arb_upd_grant(arb_upd_grant[ch]),
          .chan_own(ch_own[ch*2+:2]),
          .chan_busy(ch_busy[ch]),
          .chan_step(ch_step[ch*PGW_STEP_W+:PGW_STEP_W]),
          .chan_done(ch_done[ch]),
          .chan_failed(ch_failed[ch]),
          .chan_aborted(ch_aborted[ch]),
          .chan_retries(ch_retries[ch*4+:4]),
          .chan_err(ch_err[ch*PGW_ERR_W+:PGW_ERR_W]),
          .chan_fail_step(ch_fail_step[ch*PGW_STEP_W+:PGW_STEP_W]),
          .chan_trained(ch_trained[ch*2+:2]),
          .chan_sp(ch_sp[ch]),
          .chan_step_status(ch_step_status[ch*2*PGW_NUM_STEPS+:2*PGW_NUM_STEPS]),
          .chan_time(ch_time[ch*32+:32]),
          .chan_blk_max(ch_blk_max[ch*8+:8]),
          .chan_blk_over(ch_blk_over[ch]),
          .chan_blk_count(ch_blk_count[ch*16+:16]),
          .chan_edge(ch_edge[ch*32+:32]),
          .chan_evt_done(ch_evt_done[ch]),
          .chan_evt_fail(ch_evt_fail[ch]),
          .chan_evt_retrain(ch_evt_retrain[ch]),
          .chan_evt_proto(ch_evt_proto[ch]),
          .chan_init_accept(ch_init_accept[ch]),
          .chan_res_valid(ch_res_valid[ch]),
          .res_ready(csr_res_ready[ch]),
          .chan_res_we(ch_res_we[ch]),
          .chan_res_addr(ch_res_addr[ch*8+:8]),
          .chan_res_wdata(ch_res_wdata[ch*16+:16]),
          .res_rvalid(csr_res_rvalid[ch]),
          .res_rdata(csr_res_rdata),
          .chan_eye_row_we(chan_eye_row_we[ch]),
          .chan_eye_row_addr(chan_eye_row_addr[ch*PGW_EYE_ROW_W+:PGW_EYE_ROW_W]),
          .chan_eye_row_data(chan_eye_row_data[ch*PGW_EYE_ENTRY_W+:PGW_EYE_ENTRY_W]),
          .chan_eye_row_clear(chan_eye_row_clear[ch]),
          .chan_eye_req(chan_eye_req[ch]),
          .chan_eye_trials(chan_eye_trials[ch*PGW_CNT_W+:PGW_CNT_W]),
          .chan_eye_cancel(chan_eye_cancel[ch]),
          .eye_row_lock(eye_row_lock[ch]),
          .eye_done(eye_done[ch]),
          .eye_res_row(eye_res_row),
          .eye_res_col(eye_res_col),
          .eye_res_max(eye_res_max),
          .eye_res_no_eye(eye_res_no_eye),
          .csr_backoff(csr_backoff),
          .csr_trk_en(csr_trk_en),
          .csr_trk_bursts(csr_trk_bursts),
          .csr_trk_bound(csr_trk_bound),
          .csr_trk_dist(csr_trk_dist),
          .csr_trk_period(csr_trk_period),
          .csr_trk_gain(csr_trk_gain),
          .csr_trk_mr4_low(csr_trk_mr4_low),
          .csr_trk_mr4_high(csr_trk_mr4_high),
          .chan_upd_stat(ch_upd_stat[ch*32+:32]),
          .chan_trk_stat(ch_trk_stat[ch*32+:32]),
          .clk_sp(clk_sp),
          .clk_sw_busy(clk_sw_busy),
          .chan_sw_ready(ch_sw_ready[ch]),
          .chan_sw_ask(ch_sw_ask[ch]),
          .chan_sw_sp(ch_sw_sp[ch]),
          .chan_sw_op(ch_sw_op[ch]),
          .chan_sw_wait(ch_sw_wait[ch]),
          .clk_sw_drop(clk_sw_drop),
          .clk_go(clk_go[ch]),
          .clk_fail(clk_fail[ch]),
          .clk_chg(clk_chg),
          .clk_op_done(clk_op_done),
          .chan_join(ch_join[ch]),
          .chan_join_sp(ch_join_sp[ch]),
          .chan_join_cold(ch_join_cold[ch]),
          .chan_join_borrow(ch_join_borrow[ch]),
          .chan_ca_trained(ch_ca_trained[ch*NUM_RANK*2+:NUM_RANK*2]),
          .csr_rdq_cfg(csr_rdq_cfg),
          .csr_rvref_cfg(csr_rvref_cfg),
          .csr_wvref_cfg(csr_wvref_cfg),
          .csr_vref_dq_step(csr_vref_dq_step),
          .csr_hvref_step(csr_hvref_step),
          .csr_vref_ca_boot(csr_vref_ca_boot),
          .csr_vref_dq_boot(csr_vref_dq_boot),
          .csr_hvref_boot(csr_hvref_boot)
      );
    end
  endgenerate

endmodule
