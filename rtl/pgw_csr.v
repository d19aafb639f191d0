// Registers, table and results store

module pgw_csr (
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
    csr_table_valid,
    csr_table,
    csr_step_en,
    csr_retry,
    csr_wdog,
    csr_cold_start,
    csr_retrain,
    csr_abort,
    csr_trials,
    csr_thresh,
    csr_coarse,
    csr_hyst,
    csr_bound,
    csr_pat_mode,
    csr_pat_seed,
    csr_cbt_row_first,
    csr_cbt_row_last,
    csr_cbt_seed,
    csr_cbt_cs_pattern,
    csr_eye_row_coef,
    csr_eye_col_coef,
    csr_eye_value_margin,
    csr_eye_run_margin,
    csr_eye_min,
    csr_vref_ca_start,
    csr_vref_ca_step,
    csr_vref_dq_start,
    csr_vref_dq_step,
    csr_hvref_start,
    csr_hvref_step,
    csr_vref_ca_boot,
    csr_vref_dq_boot,
    csr_hvref_boot,
    csr_rdq_cfg,
    csr_rvref_cfg,
    csr_wvref_cfg,
    csr_default_code,
    csr_blackout_limit,
    csr_step_limit,
    ch_own,
    ch_busy,
    ch_step,
    ch_done,
    ch_failed,
    ch_aborted,
    ch_retries,
    ch_err,
    ch_fail_step,
    ch_trained,
    ch_sp,
    ch_step_status,
    ch_time,
    ch_blk_max,
    ch_blk_over,
    ch_blk_count,
    ch_edge,
    ch_evt_done,
    ch_evt_fail,
    ch_evt_retrain,
    ch_evt_proto,
    ch_init_accept,
    ch_res_valid,
    csr_res_ready,
    ch_res_we,
    ch_res_addr,
    ch_res_wdata,
    csr_res_rvalid,
    csr_res_rdata,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_max,
    eye_res_no_eye,
    csr_eye_map_req,
    csr_eye_map_addr,
    eye_map_ack,
    eye_map_rdata,
    csr_eye_rs_addr,
    eye_rs_rdata,
    csr_backoff,
    csr_trk_en,
    csr_trk_bursts,
    csr_trk_bound,
    csr_trk_dist,
    csr_trk_period,
    csr_trk_gain,
    csr_trk_mr4_low,
    csr_trk_mr4_high,
    ch_upd_stat,
    ch_trk_stat,
    clk_status,
    clk_count
);

  parameter integer NUM_CH = 4;
  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"
  `include "pgw_eye.vh"
  `include "pgw_csr_sel.vh"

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

  // Table and configuration
  output wire csr_table_valid;
  output wire [PGW_TBL_BUS_W-1:0] csr_table;
  output wire [PGW_NUM_STEPS-1:0] csr_step_en;
  output wire [3:0] csr_retry;
  output wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  output wire [NUM_CH-1:0] csr_cold_start;
  output wire [NUM_CH-1:0] csr_retrain;
  output wire [NUM_CH-1:0] csr_abort;
  output wire [PGW_CNT_W-1:0] csr_trials;
  output wire [PGW_CNT_W-1:0] csr_thresh;
  output wire [3:0] csr_coarse;
  output wire [2:0] csr_hyst;
  output wire [7:0] csr_bound;
  output wire [1:0] csr_pat_mode;
  output wire [22:0] csr_pat_seed;
  output wire [PGW_VROW_W-1:0] csr_cbt_row_first;
  output wire [PGW_VROW_W-1:0] csr_cbt_row_last;
  output wire [PGW_TAP_W-1:0] csr_cbt_seed;
  output wire [PGW_CC_CS_PATTERN_W-1:0] csr_cbt_cs_pattern;
  output wire [PGW_VCODE_W-1:0] csr_vref_ca_start;
  output wire [1:0] csr_vref_ca_step;
  output wire [PGW_VCODE_W-1:0] csr_vref_dq_start;
  output wire [1:0] csr_vref_dq_step;
  output wire [PGW_VCODE_W-1:0] csr_hvref_start;
  output wire [1:0] csr_hvref_step;
  output wire [PGW_VCODE_W-1:0] csr_vref_ca_boot;
  output wire [PGW_VCODE_W-1:0] csr_vref_dq_boot;
  output wire [PGW_VCODE_W-1:0] csr_hvref_boot;
  output wire [PGW_APB_DATA_W-1:0] csr_rdq_cfg;
  output wire [PGW_VC_W-1:0] csr_rvref_cfg;
  output wire [PGW_VC_W-1:0] csr_wvref_cfg;
  output wire [PGW_TAP_W-1:0] csr_default_code;
  output wire [7:0] csr_blackout_limit;
  output wire [3:0] csr_step_limit;

  // Eye engine settings
  output wire [PGW_EYE_TAPS_W-1:0] csr_eye_row_coef;
  output wire [PGW_EYE_TAPS_W-1:0] csr_eye_col_coef;
  output wire [PGW_EYE_VMARGIN_W-1:0] csr_eye_value_margin;
  output wire [PGW_EYE_RMARGIN_W-1:0] csr_eye_run_margin;
  output wire [PGW_EYE_CELL_W-1:0] csr_eye_min;

  // Channel status
  input wire [NUM_CH*2-1:0] ch_own;
  input wire [NUM_CH-1:0] ch_busy;
  input wire [NUM_CH*PGW_STEP_W-1:0] ch_step;
  input wire [NUM_CH-1:0] ch_done;
  input wire [NUM_CH-1:0] ch_failed;
  input wire [NUM_CH-1:0] ch_aborted;
  input wire [NUM_CH*4-1:0] ch_retries;
  input wire [NUM_CH*PGW_ERR_W-1:0] ch_err;
  input wire [NUM_CH*PGW_STEP_W-1:0] ch_fail_step;
  input wire [NUM_CH*2-1:0] ch_trained;
  input wire [NUM_CH-1:0] ch_sp;
  input wire [NUM_CH*2*PGW_NUM_STEPS-1:0] ch_step_status;
  input wire [NUM_CH*32-1:0] ch_time;
  input wire [NUM_CH*8-1:0] ch_blk_max;
  input wire [NUM_CH-1:0] ch_blk_over;
  input wire [NUM_CH*16-1:0] ch_blk_count;
  input wire [NUM_CH*32-1:0] ch_edge;

  // Channel events
  input wire [NUM_CH-1:0] ch_evt_done;
  input wire [NUM_CH-1:0] ch_evt_fail;
  input wire [NUM_CH-1:0] ch_evt_retrain;
  input wire [NUM_CH-1:0] ch_evt_proto;
  input wire [NUM_CH-1:0] ch_init_accept;

  // Results store ports of the channels
  input wire [NUM_CH-1:0] ch_res_valid;
  output wire [NUM_CH-1:0] csr_res_ready;
  input wire [NUM_CH-1:0] ch_res_we;
  input wire [NUM_CH*8-1:0] ch_res_addr;
  input wire [NUM_CH*16-1:0] ch_res_wdata;
  output wire [NUM_CH-1:0] csr_res_rvalid;
  output wire [15:0] csr_res_rdata;

  // Eye results and debug reads
  input wire [NUM_CH-1:0] eye_done;
  input wire [PGW_EYE_ROW_W-1:0] eye_res_row;
  input wire [PGW_EYE_COL_W-1:0] eye_res_col;
  input wire [PGW_EYE_CELL_W-1:0] eye_res_max;
  input wire eye_res_no_eye;
  output wire csr_eye_map_req;
  output wire [PGW_EYE_MAP_IDX_W-1:0] csr_eye_map_addr;
  input wire eye_map_ack;
  input wire [PGW_APB_DATA_W-1:0] eye_map_rdata;
  output wire [PGW_EYE_RS_IDX_W-1:0] csr_eye_rs_addr;
  input wire [PGW_EYE_ENTRY_W-1:0] eye_rs_rdata;

  // Update window and tracking registers
  output wire [15:0] csr_backoff;
  output wire csr_trk_en;
  output wire [1:0] csr_trk_bursts;
  output wire [7:0] csr_trk_bound;
  output wire [7:0] csr_trk_dist;
  output wire [31:0] csr_trk_period;
  output wire [15:0] csr_trk_gain;
  output wire [7:0] csr_trk_mr4_low;
  output wire [7:0] csr_trk_mr4_high;
  input wire [NUM_CH*32-1:0] ch_upd_stat;
  input wire [NUM_CH*32-1:0] ch_trk_stat;

  // Set-point clock status
  input wire [31:0] clk_status;
  input wire [31:0] clk_count;

  // Local sizes
  localparam integer IDX_W = PGW_RES_ADDR_W;
  localparam integer WORD_W = 16;

  localparam integer SEL_COUNT = 40;
  localparam [SEL_COUNT-1:0] SEL_ONE = 1;

  // Fixed read values
  localparam [7:0] BUILD_ENTRIES = PGW_TBL_ENTRIES[7:0];
  localparam [3:0] BUILD_RANKS = NUM_RANK[3:0];
  localparam [3:0] BUILD_CHANNELS = NUM_CH[3:0];
  localparam [31:0] BUILD_VALUE = {16'd0, BUILD_ENTRIES, BUILD_RANKS, BUILD_CHANNELS};
  localparam [PGW_NUM_STEPS-1:0] STEP_EN_RESET =
      PGW_RST_STEP_EN[PGW_NUM_STEPS-1:0] & PGW_STEPS_BUILT;
  localparam [PGW_VC_W-1:0] DQV_MASK = 23'h7F_3F3F;

  // APB phases
  wire apb_setup = psel & ~penable;
  wire apb_access = psel & penable;
  wire any_busy = |ch_busy;

  // Address decode in the setup cycle
  wire [SEL_W-1:0] dec_sel;
  wire [IDX_W-1:0] dec_idx;
  wire dec_guarded;
  wire dec_err;
  wire trk_dec_hit;
  wire [IDX_W-1:0] trk_dec_idx;
  wire trk_dec_unit_bad;
  wire trk_dec_read_only;
  wire trk_dec_guarded;
  wire [PGW_APB_DATA_W-1:0] trk_rd_data;

  pgw_csr_dec #(
      .NUM_CH  (NUM_CH),
      .NUM_RANK(NUM_RANK)
  ) u_dec (
      .paddr(paddr),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .trk_dec_hit(trk_dec_hit),
      .trk_dec_idx(trk_dec_idx),
      .trk_dec_unit_bad(trk_dec_unit_bad),
      .trk_dec_read_only(trk_dec_read_only),
      .trk_dec_guarded(trk_dec_guarded),
      .dec_sel(dec_sel),
      .dec_idx(dec_idx),
      .dec_guarded(dec_guarded),
      .dec_err(dec_err)
  );

  // Setup stage registers
  reg [SEL_W-1:0] apb_sel_q;
  reg [IDX_W-1:0] apb_idx_q;
  reg apb_err_q;
  reg apb_guarded_q;
  reg [PGW_APB_DATA_W-1:0] apb_wdata_q;
  reg apb_wr_q;
  reg apb_rd_q;
  reg [1:0] apb_res_err_q;
  reg apb_res_req_q;
  reg [1:0] apb_rows_q;
  reg apb_map_req_q;
  reg apb_done_q;
  reg [PGW_APB_DATA_W-1:0] apb_rdata_q;
  wire res_apb_grant;
  wire res_apb_rvalid;
  wire [WORD_W-1:0] res_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_sel_q <= SEL_NONE;
      apb_idx_q <= {IDX_W{1'b0}};
      apb_err_q <= 1'b0;
      apb_guarded_q <= 1'b0;
      apb_wdata_q <= {PGW_APB_DATA_W{1'b0}};
      apb_wr_q <= 1'b0;
      apb_rd_q <= 1'b0;
      apb_res_err_q <= 2'b00;
      apb_rows_q <= 2'b00;
    end else begin
      apb_wr_q <= apb_setup & pwrite;
      apb_rd_q <= apb_setup & ~pwrite & (dec_sel != SEL_RESULTS) & (dec_sel != SEL_EYE_MAP) &
          (dec_sel != SEL_EYE_ROWS);
      // A row-store read waits one more clock for the store's registered read
      apb_rows_q <= {apb_rows_q[0], apb_setup & ~pwrite & (dec_sel == SEL_EYE_ROWS)};
      // A refused results read still takes the two wait states of the window
      apb_res_err_q <= {apb_res_err_q[0], apb_setup & ~pwrite & (dec_sel == SEL_RESULTS) & dec_err};
      if (apb_setup) begin
        apb_sel_q <= dec_sel;
        apb_idx_q <= dec_idx;
        apb_err_q <= dec_err;
        apb_guarded_q <= pwrite & dec_guarded;
        apb_wdata_q <= pwdata;
      end
    end
  end

  // Hold the results read until the store takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_res_req_q <= 1'b0;
    end else if (apb_setup && !pwrite && dec_sel == SEL_RESULTS && !dec_err) begin
      apb_res_req_q <= 1'b1;
    end else if (res_apb_grant) begin
      apb_res_req_q <= 1'b0;
    end
  end

  // Hold the map read until the eye engine answers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_map_req_q <= 1'b0;
    end else if (apb_setup && !pwrite && dec_sel == SEL_EYE_MAP) begin
      apb_map_req_q <= 1'b1;
    end else if (eye_map_ack) begin
      apb_map_req_q <= 1'b0;
    end
  end

  assign csr_eye_map_req  = apb_map_req_q;
  assign csr_eye_map_addr = apb_idx_q;
  assign csr_eye_rs_addr  = apb_idx_q[PGW_EYE_RS_IDX_W-1:0];

  // Write strobes in the access cycle
  wire wr_fire = apb_access & apb_wr_q;
  wire wr_refuse = apb_err_q | (apb_guarded_q & any_busy);
  wire wr_commit = wr_fire & ~wr_refuse;

  assign pready  = apb_access & (apb_wr_q | apb_done_q);
  assign pslverr = pready & (apb_wr_q ? wr_refuse : apb_err_q);
  assign prdata  = apb_rdata_q;

  // One write enable per register select
  wire [SEL_COUNT-1:0] wr_en = wr_commit ? (SEL_ONE << apb_sel_q) : {SEL_COUNT{1'b0}};

  // Control and configuration registers
  reg table_valid_q;
  reg [NUM_CH-1:0] cold_mark_q;
  reg [NUM_CH-1:0] retrain_mark_q;
  reg [NUM_CH-1:0] abort_q;
  reg [PGW_NUM_STEPS-1:0] step_en_q;
  reg [PGW_CNT_W-1:0] trials_q;
  reg [PGW_CNT_W-1:0] thresh_q;
  reg [3:0] coarse_q;
  reg [PGW_TC_HYST_W-1:0] hyst_q;
  reg [PGW_TC_BOUND_W-1:0] bound_q;
  reg [1:0] pat_mode_q;
  reg [PGW_PC_SEED_W-1:0] pat_seed_q;
  reg [3:0] retry_q;
  reg [PGW_VROW_W-1:0] cbt_row_first_q;
  reg [PGW_VROW_W-1:0] cbt_row_last_q;
  reg [PGW_TAP_W-1:0] cbt_seed_q;
  reg [PGW_CC_CS_PATTERN_W-1:0] cbt_cs_pattern_q;
  reg [PGW_EYE_TAPS_W-1:0] eye_row_coef_q;
  reg [PGW_EYE_TAPS_W-1:0] eye_col_coef_q;
  reg [PGW_EYE_VMARGIN_W-1:0] eye_value_margin_q;
  reg [PGW_EYE_RMARGIN_W-1:0] eye_run_margin_q;
  reg [PGW_EYE_CELL_W-1:0] eye_min_q;
  reg [PGW_VCODE_W-1:0] vref_ca_start_q;
  reg [PGW_VM_STEP_W-1:0] vref_ca_step_q;
  reg [PGW_VCODE_W-1:0] vref_dq_start_q;
  reg [PGW_VM_STEP_W-1:0] vref_dq_step_q;
  reg [PGW_VCODE_W-1:0] hvref_start_q;
  reg [PGW_VM_STEP_W-1:0] hvref_step_q;
  reg [PGW_VCODE_W-1:0] vref_ca_boot_q;
  reg [PGW_VCODE_W-1:0] vref_dq_boot_q;
  reg [PGW_VCODE_W-1:0] hvref_boot_q;
  reg [PGW_TAP_W-1:0] default_code_q;
  reg [7:0] blackout_limit_q;
  reg [3:0] step_limit_q;
  reg [PGW_APB_DATA_W-1:0] rdq_cfg_q;
  reg [PGW_VC_W-1:0] rvref_cfg_q;
  reg [PGW_VC_W-1:0] wvref_cfg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q <= 1'b0;
      step_en_q <= STEP_EN_RESET;
      trials_q <= PGW_RST_TRIAL_CFG[PGW_TC_TRIALS_LSB+:PGW_CNT_W];
      thresh_q <= PGW_RST_TRIAL_CFG[PGW_TC_THRESH_LSB+:PGW_CNT_W];
      coarse_q <= PGW_RST_TRIAL_CFG[PGW_TC_COARSE_LSB+:4];
      hyst_q <= PGW_RST_TRIAL_CFG[PGW_TC_HYST_LSB+:PGW_TC_HYST_W];
      bound_q <= PGW_RST_TRIAL_CFG[PGW_TC_BOUND_LSB+:PGW_TC_BOUND_W];
      pat_mode_q <= PGW_RST_PAT_CFG[PGW_PC_MODE_LSB+:2];
      pat_seed_q <= PGW_RST_PAT_CFG[PGW_PC_SEED_LSB+:PGW_PC_SEED_W];
      retry_q <= PGW_RST_RETRY_CFG[3:0];
      cbt_row_first_q <= PGW_RST_CBT_CFG[PGW_CC_ROW_FIRST_LSB+:PGW_VROW_W];
      cbt_row_last_q <= PGW_RST_CBT_CFG[PGW_CC_ROW_LAST_LSB+:PGW_VROW_W];
      cbt_seed_q <= PGW_RST_CBT_CFG[PGW_CC_SEED_LSB+:PGW_TAP_W];
      cbt_cs_pattern_q <= PGW_RST_CBT_CFG[PGW_CC_CS_PATTERN_LSB+:PGW_CC_CS_PATTERN_W];
      eye_row_coef_q <= {PGW_RST_EYE_TAPS_HI[PGW_EYE_TAP_W-1:0], PGW_RST_EYE_TAPS_LO};
      eye_col_coef_q <= {PGW_RST_EYE_TAPS_HI[PGW_EYE_TAP_W-1:0], PGW_RST_EYE_TAPS_LO};
      eye_value_margin_q <= PGW_RST_EYE_CFG[PGW_EC_VALUE_MARGIN_LSB+:PGW_EYE_VMARGIN_W];
      eye_run_margin_q <= PGW_RST_EYE_CFG[PGW_EC_RUN_MARGIN_LSB+:PGW_EYE_RMARGIN_W];
      eye_min_q <= PGW_RST_EYE_CFG[PGW_EC_MIN_LSB+:PGW_EYE_CELL_W];
      vref_ca_start_q <= PGW_RST_VREF_MAP[PGW_VM_START_LSB+:PGW_VCODE_W];
      vref_ca_step_q <= PGW_RST_VREF_MAP[PGW_VM_STEP_LSB+:PGW_VM_STEP_W];
      vref_dq_start_q <= PGW_RST_VREF_MAP[PGW_VM_START_LSB+:PGW_VCODE_W];
      vref_dq_step_q <= PGW_RST_VREF_MAP[PGW_VM_STEP_LSB+:PGW_VM_STEP_W];
      hvref_start_q <= PGW_RST_VREF_MAP[PGW_VM_START_LSB+:PGW_VCODE_W];
      hvref_step_q <= PGW_RST_VREF_MAP[PGW_VM_STEP_LSB+:PGW_VM_STEP_W];
      vref_ca_boot_q <= PGW_RST_VREF_MAP[PGW_VM_BOOT_LSB+:PGW_VCODE_W];
      vref_dq_boot_q <= PGW_RST_VREF_MAP[PGW_VM_BOOT_LSB+:PGW_VCODE_W];
      hvref_boot_q <= PGW_RST_VREF_MAP[PGW_VM_BOOT_LSB+:PGW_VCODE_W];
      default_code_q <= PGW_RST_DEFAULT_CODE[PGW_TAP_W-1:0];
      blackout_limit_q <= PGW_RST_BLACKOUT_LIMIT[7:0];
      step_limit_q <= PGW_RST_STEP_LIMIT[3:0];
      rdq_cfg_q <= PGW_RST_RDQ_CFG;
      rvref_cfg_q <= PGW_RST_DQ_VREF_CFG[PGW_VC_W-1:0];
      wvref_cfg_q <= PGW_RST_DQ_VREF_CFG[PGW_VC_W-1:0];
    end else begin
      if (wr_en[SEL_CTRL]) begin
        table_valid_q <= apb_wdata_q[PGW_CTRL_TABLE_VALID];
      end
      if (wr_en[SEL_STEP_EN]) begin
        step_en_q <= apb_wdata_q[PGW_NUM_STEPS-1:0] & PGW_STEPS_BUILT;
      end
      if (wr_en[SEL_TRIAL_CFG]) begin
        trials_q <= apb_wdata_q[PGW_TC_TRIALS_LSB+:PGW_CNT_W];
        thresh_q <= apb_wdata_q[PGW_TC_THRESH_LSB+:PGW_CNT_W];
        coarse_q <= apb_wdata_q[PGW_TC_COARSE_LSB+:4];
        hyst_q   <= apb_wdata_q[PGW_TC_HYST_LSB+:PGW_TC_HYST_W];
        bound_q  <= apb_wdata_q[PGW_TC_BOUND_LSB+:PGW_TC_BOUND_W];
      end
      if (wr_en[SEL_PAT_CFG]) begin
        pat_mode_q <= apb_wdata_q[PGW_PC_MODE_LSB+:2];
        pat_seed_q <= apb_wdata_q[PGW_PC_SEED_LSB+:PGW_PC_SEED_W];
      end
      if (wr_en[SEL_RETRY_CFG]) begin
        retry_q <= apb_wdata_q[3:0];
      end
      if (wr_en[SEL_CBT_CFG]) begin
        cbt_row_first_q  <= apb_wdata_q[PGW_CC_ROW_FIRST_LSB+:PGW_VROW_W];
        cbt_row_last_q   <= apb_wdata_q[PGW_CC_ROW_LAST_LSB+:PGW_VROW_W];
        cbt_seed_q       <= apb_wdata_q[PGW_CC_SEED_LSB+:PGW_TAP_W];
        cbt_cs_pattern_q <= apb_wdata_q[PGW_CC_CS_PATTERN_LSB+:PGW_CC_CS_PATTERN_W];
      end
      if (wr_en[SEL_EYE_ROW_LO]) begin
        eye_row_coef_q[0+:PGW_APB_DATA_W] <= apb_wdata_q;
      end
      if (wr_en[SEL_EYE_ROW_HI]) begin
        eye_row_coef_q[PGW_APB_DATA_W+:PGW_EYE_TAP_W] <= apb_wdata_q[PGW_EYE_TAP_W-1:0];
      end
      if (wr_en[SEL_EYE_COL_LO]) begin
        eye_col_coef_q[0+:PGW_APB_DATA_W] <= apb_wdata_q;
      end
      if (wr_en[SEL_EYE_COL_HI]) begin
        eye_col_coef_q[PGW_APB_DATA_W+:PGW_EYE_TAP_W] <= apb_wdata_q[PGW_EYE_TAP_W-1:0];
      end
      if (wr_en[SEL_EYE_CFG]) begin
        eye_value_margin_q <= apb_wdata_q[PGW_EC_VALUE_MARGIN_LSB+:PGW_EYE_VMARGIN_W];
        eye_run_margin_q <= apb_wdata_q[PGW_EC_RUN_MARGIN_LSB+:PGW_EYE_RMARGIN_W];
        eye_min_q <= apb_wdata_q[PGW_EC_MIN_LSB+:PGW_EYE_CELL_W];
      end
      if (wr_en[SEL_VREF_CA_MAP]) begin
        vref_ca_start_q <= apb_wdata_q[PGW_VM_START_LSB+:PGW_VCODE_W];
        vref_ca_step_q  <= apb_wdata_q[PGW_VM_STEP_LSB+:PGW_VM_STEP_W];
        vref_ca_boot_q  <= apb_wdata_q[PGW_VM_BOOT_LSB+:PGW_VCODE_W];
      end
      if (wr_en[SEL_VREF_DQ_MAP]) begin
        vref_dq_start_q <= apb_wdata_q[PGW_VM_START_LSB+:PGW_VCODE_W];
        vref_dq_step_q  <= apb_wdata_q[PGW_VM_STEP_LSB+:PGW_VM_STEP_W];
        vref_dq_boot_q  <= apb_wdata_q[PGW_VM_BOOT_LSB+:PGW_VCODE_W];
      end
      if (wr_en[SEL_HVREF_MAP]) begin
        hvref_start_q <= apb_wdata_q[PGW_VM_START_LSB+:PGW_VCODE_W];
        hvref_step_q  <= apb_wdata_q[PGW_VM_STEP_LSB+:PGW_VM_STEP_W];
        hvref_boot_q  <= apb_wdata_q[PGW_VM_BOOT_LSB+:PGW_VCODE_W];
      end
      if (wr_en[SEL_DEFAULT_CODE]) begin
        default_code_q <= apb_wdata_q[PGW_TAP_W-1:0];
      end
      if (wr_en[SEL_BLACKOUT_LIMIT]) begin
        blackout_limit_q <= apb_wdata_q[7:0];
      end
      if (wr_en[SEL_STEP_LIMIT]) begin
        step_limit_q <= apb_wdata_q[3:0];
      end
      if (wr_en[SEL_RDQ_CFG]) begin
        rdq_cfg_q <= apb_wdata_q;
      end
      if (wr_en[SEL_RVREF_CFG]) begin
        rvref_cfg_q <= apb_wdata_q[PGW_VC_W-1:0] & DQV_MASK;
      end
      if (wr_en[SEL_WVREF_CFG]) begin
        wvref_cfg_q <= apb_wdata_q[PGW_VC_W-1:0] & DQV_MASK;
      end
    end
  end

  // Start requests, consumed per channel on acceptance
  wire ctrl_wr = wr_en[SEL_CTRL];
  wire [NUM_CH-1:0] cold_set = {NUM_CH{ctrl_wr & apb_wdata_q[PGW_CTRL_COLD_START]}};
  wire [NUM_CH-1:0] retrain_set = {NUM_CH{ctrl_wr & apb_wdata_q[PGW_CTRL_RETRAIN]}};

  // A new mark wins over the acceptance in the same clock, because the channel saw the old value.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cold_mark_q <= {NUM_CH{1'b0}};
      retrain_mark_q <= {NUM_CH{1'b0}};
      abort_q <= {NUM_CH{1'b0}};
    end else begin
      cold_mark_q <= (cold_mark_q & ~ch_init_accept) | cold_set;
      retrain_mark_q <= (retrain_mark_q & ~ch_init_accept) | retrain_set;
      abort_q <= wr_en[SEL_ABORT] ? apb_wdata_q[NUM_CH-1:0] : {NUM_CH{1'b0}};
    end
  end

  // Table and watchdog bounds
  wire [ PGW_TBL_W-1:0] table_rd;
  wire [PGW_TIME_W-1:0] wdog_rd;

  pgw_csr_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .table_wr(wr_en[SEL_TABLE]),
      .wdog_wr(wr_en[SEL_WDOG]),
      .apb_idx(apb_idx_q),
      .apb_wdata(apb_wdata_q[PGW_TBL_W-1:0]),
      .table_rd(table_rd),
      .wdog_rd(wdog_rd),
      .csr_table(csr_table),
      .csr_wdog(csr_wdog)
  );

  // Interrupt and channel status
  wire [PGW_APB_DATA_W-1:0] irq_status;
  wire [PGW_APB_DATA_W-1:0] irq_mask;
  wire [31:0] chan_state_rd;
  wire [31:0] chan_step_rd;
  wire [31:0] chan_blackout_rd;
  wire [31:0] chan_time_rd;
  wire [31:0] chan_edge_rd;
  wire [31:0] chan_eye_rd;

  pgw_csr_stat #(
      .NUM_CH(NUM_CH)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .irq_status_wr(wr_en[SEL_IRQ_STATUS]),
      .irq_mask_wr(wr_en[SEL_IRQ_MASK]),
      .apb_idx(apb_idx_q[2:0]),
      .apb_wdata(apb_wdata_q),
      .irq(irq),
      .irq_status(irq_status),
      .irq_mask(irq_mask),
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
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_max(eye_res_max),
      .eye_res_no_eye(eye_res_no_eye),
      .chan_state_rd(chan_state_rd),
      .chan_step_rd(chan_step_rd),
      .chan_blackout_rd(chan_blackout_rd),
      .chan_time_rd(chan_time_rd),
      .chan_edge_rd(chan_edge_rd),
      .chan_eye_rd(chan_eye_rd)
  );

  // Read mux from the registered select
  reg [PGW_APB_DATA_W-1:0] rd_mux;

  always @(*) begin
    rd_mux = {PGW_APB_DATA_W{1'b0}};
    case (apb_sel_q)
      SEL_ID: rd_mux = PGW_ID_VALUE;
      SEL_BUILD: rd_mux = BUILD_VALUE;
      SEL_CTRL: begin
        rd_mux[PGW_CTRL_TABLE_VALID] = table_valid_q;
        rd_mux[PGW_CTRL_COLD_START] = |cold_mark_q;
        rd_mux[PGW_CTRL_RETRAIN] = |retrain_mark_q;
      end
      SEL_IRQ_STATUS: rd_mux = irq_status;
      SEL_IRQ_MASK: rd_mux = irq_mask;
      SEL_STEP_EN: rd_mux[PGW_NUM_STEPS-1:0] = step_en_q;
      SEL_TRIAL_CFG: begin
        rd_mux[PGW_TC_TRIALS_LSB+:PGW_CNT_W] = trials_q;
        rd_mux[PGW_TC_THRESH_LSB+:PGW_CNT_W] = thresh_q;
        rd_mux[PGW_TC_COARSE_LSB+:4] = coarse_q;
        rd_mux[PGW_TC_HYST_LSB+:PGW_TC_HYST_W] = hyst_q;
        rd_mux[PGW_TC_BOUND_LSB+:PGW_TC_BOUND_W] = bound_q;
      end
      SEL_PAT_CFG: begin
        rd_mux[PGW_PC_MODE_LSB+:2] = pat_mode_q;
        rd_mux[PGW_PC_SEED_LSB+:PGW_PC_SEED_W] = pat_seed_q;
      end
      SEL_RETRY_CFG: rd_mux[3:0] = retry_q;
      SEL_CBT_CFG: begin
        rd_mux[PGW_CC_ROW_FIRST_LSB+:PGW_VROW_W] = cbt_row_first_q;
        rd_mux[PGW_CC_ROW_LAST_LSB+:PGW_VROW_W] = cbt_row_last_q;
        rd_mux[PGW_CC_SEED_LSB+:PGW_TAP_W] = cbt_seed_q;
        rd_mux[PGW_CC_CS_PATTERN_LSB+:PGW_CC_CS_PATTERN_W] = cbt_cs_pattern_q;
      end
      SEL_EYE_ROW_LO: rd_mux = eye_row_coef_q[0+:PGW_APB_DATA_W];
      SEL_EYE_ROW_HI: rd_mux[PGW_EYE_TAP_W-1:0] = eye_row_coef_q[PGW_APB_DATA_W+:PGW_EYE_TAP_W];
      SEL_EYE_COL_LO: rd_mux = eye_col_coef_q[0+:PGW_APB_DATA_W];
      SEL_EYE_COL_HI: rd_mux[PGW_EYE_TAP_W-1:0] = eye_col_coef_q[PGW_APB_DATA_W+:PGW_EYE_TAP_W];
      SEL_EYE_CFG: begin
        rd_mux[PGW_EC_VALUE_MARGIN_LSB+:PGW_EYE_VMARGIN_W] = eye_value_margin_q;
        rd_mux[PGW_EC_RUN_MARGIN_LSB+:PGW_EYE_RMARGIN_W] = eye_run_margin_q;
        rd_mux[PGW_EC_MIN_LSB+:PGW_EYE_CELL_W] = eye_min_q;
      end
      SEL_VREF_CA_MAP: begin
        rd_mux[PGW_VM_START_LSB+:PGW_VCODE_W]  = vref_ca_start_q;
        rd_mux[PGW_VM_STEP_LSB+:PGW_VM_STEP_W] = vref_ca_step_q;
        rd_mux[PGW_VM_BOOT_LSB+:PGW_VCODE_W]   = vref_ca_boot_q;
      end
      SEL_VREF_DQ_MAP: begin
        rd_mux[PGW_VM_START_LSB+:PGW_VCODE_W]  = vref_dq_start_q;
        rd_mux[PGW_VM_STEP_LSB+:PGW_VM_STEP_W] = vref_dq_step_q;
        rd_mux[PGW_VM_BOOT_LSB+:PGW_VCODE_W]   = vref_dq_boot_q;
      end
      SEL_HVREF_MAP: begin
        rd_mux[PGW_VM_START_LSB+:PGW_VCODE_W]  = hvref_start_q;
        rd_mux[PGW_VM_STEP_LSB+:PGW_VM_STEP_W] = hvref_step_q;
        rd_mux[PGW_VM_BOOT_LSB+:PGW_VCODE_W]   = hvref_boot_q;
      end
      SEL_DEFAULT_CODE: rd_mux[PGW_TAP_W-1:0] = default_code_q;
      SEL_BLACKOUT_LIMIT: rd_mux[7:0] = blackout_limit_q;
      SEL_STEP_LIMIT: rd_mux[3:0] = step_limit_q;
      SEL_WDOG: rd_mux[PGW_TIME_W-1:0] = wdog_rd;
      SEL_CH_STATE: rd_mux = chan_state_rd;
      SEL_CH_STEP_STATUS: rd_mux = chan_step_rd;
      SEL_CH_BLACKOUT: rd_mux = chan_blackout_rd;
      SEL_CH_TIME: rd_mux = chan_time_rd;
      SEL_CH_EDGE: rd_mux = chan_edge_rd;
      SEL_CH_EYE: rd_mux = chan_eye_rd;
      SEL_TABLE: rd_mux[PGW_TBL_W-1:0] = table_rd;
      SEL_TRK: rd_mux = trk_rd_data;
      SEL_CLK_STATE: rd_mux = clk_status;
      SEL_CLK_COUNT: rd_mux = clk_count;
      SEL_RDQ_CFG: rd_mux = rdq_cfg_q;
      SEL_RVREF_CFG: rd_mux[PGW_VC_W-1:0] = rvref_cfg_q;
      SEL_WVREF_CFG: rd_mux[PGW_VC_W-1:0] = wvref_cfg_q;
      default: rd_mux = {PGW_APB_DATA_W{1'b0}};
    endcase
  end

  // Register read data and completion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rdata_q <= {PGW_APB_DATA_W{1'b0}};
      apb_done_q  <= 1'b0;
    end else begin
      apb_done_q <= apb_rd_q | apb_res_err_q[1] | res_apb_rvalid | apb_rows_q[1] | eye_map_ack;
      if (apb_rd_q) begin
        apb_rdata_q <= apb_err_q ? {PGW_APB_DATA_W{1'b0}} : rd_mux;
      end else if (apb_rows_q[1]) begin
        apb_rdata_q <= apb_err_q ? {PGW_APB_DATA_W{1'b0}} :
            {{(PGW_APB_DATA_W - PGW_EYE_ENTRY_W) {1'b0}}, eye_rs_rdata};
      end else if (eye_map_ack) begin
        apb_rdata_q <= eye_map_rdata;
      end else if (apb_res_err_q[1]) begin
        apb_rdata_q <= {PGW_APB_DATA_W{1'b0}};
      end else if (res_apb_rvalid) begin
        apb_rdata_q <= {{(PGW_APB_DATA_W - WORD_W) {1'b0}}, res_word};
      end
    end
  end

  // Configuration outputs
  assign csr_table_valid = table_valid_q;
  assign csr_step_en = step_en_q;
  assign csr_retry = retry_q;
  assign csr_cold_start = cold_mark_q;
  assign csr_retrain = retrain_mark_q;
  assign csr_abort = abort_q;
  assign csr_trials = trials_q;
  assign csr_thresh = thresh_q;
  assign csr_coarse = coarse_q;
  assign csr_hyst = hyst_q;
  assign csr_bound = bound_q;
  assign csr_pat_mode = pat_mode_q;
  assign csr_pat_seed = pat_seed_q;
  assign csr_cbt_row_first = cbt_row_first_q;
  assign csr_cbt_row_last = cbt_row_last_q;
  assign csr_cbt_seed = cbt_seed_q;
  assign csr_cbt_cs_pattern = cbt_cs_pattern_q;
  assign csr_eye_row_coef = eye_row_coef_q;
  assign csr_eye_col_coef = eye_col_coef_q;
  assign csr_eye_value_margin = eye_value_margin_q;
  assign csr_eye_run_margin = eye_run_margin_q;
  assign csr_eye_min = eye_min_q;
  assign csr_vref_ca_start = vref_ca_start_q;
  assign csr_vref_ca_step = vref_ca_step_q;
  assign csr_vref_dq_start = vref_dq_start_q;
  assign csr_vref_dq_step = vref_dq_step_q;
  assign csr_hvref_start = hvref_start_q;
  assign csr_hvref_step = hvref_step_q;
  assign csr_vref_ca_boot = vref_ca_boot_q;
  assign csr_vref_dq_boot = vref_dq_boot_q;
  assign csr_hvref_boot = hvref_boot_q;
  assign csr_rdq_cfg = rdq_cfg_q;
  assign csr_rvref_cfg = rvref_cfg_q;
  assign csr_wvref_cfg = wvref_cfg_q;
  assign csr_default_code = default_code_q;
  assign csr_blackout_limit = blackout_limit_q;
  assign csr_step_limit = step_limit_q;

  // Update window and tracking registers
  pgw_csr_trk #(
      .NUM_CH(NUM_CH)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .trk_dec_hit(trk_dec_hit),
      .trk_dec_idx(trk_dec_idx),
      .trk_dec_unit_bad(trk_dec_unit_bad),
      .trk_dec_read_only(trk_dec_read_only),
      .trk_dec_guarded(trk_dec_guarded),
      .trk_wr(wr_en[SEL_TRK]),
      .apb_idx(apb_idx_q),
      .apb_wdata(apb_wdata_q),
      .trk_rd_data(trk_rd_data),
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
      .ch_trk_stat(ch_trk_stat)
  );

  // Results store
  pgw_csr_res #(
      .NUM_CH(NUM_CH)
  ) u_res (
      .clk(clk),
      .rst_n(rst_n),
      .apb_res_req(apb_res_req_q),
      .apb_res_addr(apb_idx_q),
      .res_apb_grant(res_apb_grant),
      .res_apb_rvalid(res_apb_rvalid),
      .res_apb_rdata(res_word),
      .ch_res_valid(ch_res_valid),
      .csr_res_ready(csr_res_ready),
      .ch_res_we(ch_res_we),
      .ch_res_addr(ch_res_addr),
      .ch_res_wdata(ch_res_wdata),
      .csr_res_rvalid(csr_res_rvalid),
      .csr_res_rdata(csr_res_rdata)
  );

endmodule
