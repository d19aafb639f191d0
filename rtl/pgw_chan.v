// One channel

module pgw_chan (
    clk,
    rst_n,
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
    csr_vref_ca_start,
    csr_vref_ca_step,
    csr_vref_dq_start,
    csr_hvref_start,
    csr_default_code,
    csr_blackout_limit,
    csr_step_limit,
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
    chan_upd_req,
    arb_upd_grant,
    chan_own,
    chan_busy,
    chan_step,
    chan_done,
    chan_failed,
    chan_aborted,
    chan_retries,
    chan_err,
    chan_fail_step,
    chan_trained,
    chan_sp,
    chan_step_status,
    chan_time,
    chan_blk_max,
    chan_blk_over,
    chan_blk_count,
    chan_edge,
    chan_evt_done,
    chan_evt_fail,
    chan_evt_retrain,
    chan_evt_proto,
    chan_init_accept,
    chan_eye_row_we,
    chan_eye_row_addr,
    chan_eye_row_data,
    chan_eye_row_clear,
    chan_eye_req,
    chan_eye_trials,
    chan_eye_cancel,
    eye_row_lock,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_max,
    eye_res_no_eye,
    chan_res_valid,
    res_ready,
    chan_res_we,
    chan_res_addr,
    chan_res_wdata,
    res_rvalid,
    res_rdata,
    csr_backoff,
    csr_trk_en,
    csr_trk_bursts,
    csr_trk_bound,
    csr_trk_dist,
    csr_trk_period,
    csr_trk_gain,
    csr_trk_mr4_low,
    csr_trk_mr4_high,
    chan_upd_stat,
    chan_trk_stat,
    clk_sp,
    clk_sw_busy,
    chan_sw_ready,
    chan_sw_ask,
    chan_sw_sp,
    chan_sw_op,
    chan_sw_wait,
    clk_sw_drop,
    clk_go,
    clk_fail,
    clk_chg,
    clk_op_done,
    chan_join,
    chan_join_sp,
    chan_join_cold,
    chan_join_borrow,
    chan_ca_trained,
    csr_rdq_cfg,
    csr_rvref_cfg,
    csr_wvref_cfg,
    csr_vref_dq_step,
    csr_hvref_step,
    csr_vref_ca_boot,
    csr_vref_dq_boot,
    csr_hvref_boot
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"

  input wire clk;
  input wire rst_n;

  // Table and configuration
  input wire csr_table_valid;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [PGW_NUM_STEPS-1:0] csr_step_en;
  input wire [3:0] csr_retry;
  input wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  input wire csr_cold_start;
  input wire csr_retrain;
  input wire csr_abort;
  input wire [PGW_CNT_W-1:0] csr_trials;
  input wire [PGW_CNT_W-1:0] csr_thresh;
  input wire [3:0] csr_coarse;
  input wire [2:0] csr_hyst;
  input wire [7:0] csr_bound;
  input wire [1:0] csr_pat_mode;
  input wire [22:0] csr_pat_seed;
  input wire [PGW_VROW_W-1:0] csr_cbt_row_first;
  input wire [PGW_VROW_W-1:0] csr_cbt_row_last;
  input wire [PGW_TAP_W-1:0] csr_cbt_seed;
  input wire [PGW_CA_W-1:0] csr_cbt_cs_pattern;
  input wire [PGW_VCODE_W-1:0] csr_vref_ca_start;
  input wire [1:0] csr_vref_ca_step;
  input wire [PGW_VCODE_W-1:0] csr_vref_dq_start;
  input wire [PGW_VCODE_W-1:0] csr_hvref_start;
  input wire [PGW_TAP_W-1:0] csr_default_code;
  input wire [7:0] csr_blackout_limit;
  input wire [3:0] csr_step_limit;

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

  // PHY codes
  output wire [NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] phy_ca_code;
  output wire [NUM_RANK*PGW_TAP_W-1:0] phy_cs_code;
  output wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_wdqs_code;
  output wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_gate_code;
  output wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] phy_gate_coarse;
  output wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_trk_code;
  output wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] phy_rdq_code;
  output wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] phy_wdq_code;
  output wire [PGW_VCODE_W-1:0] phy_hvref_code;

  // PHY training sideband
  output wire [PGW_DQ_W-1:0] phy_train_dq_oe;
  output wire [PGW_DQ_W-1:0] phy_train_dq;
  output wire [PGW_BYTES-1:0] phy_train_dqs;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;
  input wire [PGW_BYTES-1:0] phy_gate_dqs;
  input wire [NUM_RANK*PGW_BYTES-1:0] phy_trk_dqs;
  input wire phy_trk_valid;

  // Update window stagger
  output wire chan_upd_req;
  input wire arb_upd_grant;

  // Status
  output wire [1:0] chan_own;
  output wire chan_busy;
  output wire [PGW_STEP_W-1:0] chan_step;
  output wire chan_done;
  output wire chan_failed;
  output wire chan_aborted;
  output wire [3:0] chan_retries;
  output wire [PGW_ERR_W-1:0] chan_err;
  output wire [PGW_STEP_W-1:0] chan_fail_step;
  output wire [1:0] chan_trained;
  output wire chan_sp;
  output wire [2*PGW_NUM_STEPS-1:0] chan_step_status;
  output wire [31:0] chan_time;
  output wire [7:0] chan_blk_max;
  output wire chan_blk_over;
  output wire [15:0] chan_blk_count;
  output wire [31:0] chan_edge;
  output wire chan_evt_done;
  output wire chan_evt_fail;
  output wire chan_evt_retrain;
  output wire chan_evt_proto;
  output wire chan_init_accept;

  // Eye engine
  output wire chan_eye_row_we;
  output wire [PGW_VROW_W-1:0] chan_eye_row_addr;
  output wire [15:0] chan_eye_row_data;
  output wire chan_eye_row_clear;
  output wire chan_eye_req;
  output wire [PGW_CNT_W-1:0] chan_eye_trials;
  output wire chan_eye_cancel;
  input wire eye_row_lock;
  input wire eye_done;
  input wire [PGW_VROW_W-1:0] eye_res_row;
  input wire [PGW_TAP_W-1:0] eye_res_col;
  input wire [3:0] eye_res_max;
  input wire eye_res_no_eye;

  // Results store port
  output wire chan_res_valid;
  input wire res_ready;
  output wire chan_res_we;
  output wire [7:0] chan_res_addr;
  output wire [15:0] chan_res_wdata;
  input wire res_rvalid;
  input wire [15:0] res_rdata;

  // Update window and tracking configuration
  input wire [15:0] csr_backoff;
  input wire csr_trk_en;
  input wire [1:0] csr_trk_bursts;
  input wire [7:0] csr_trk_bound;
  input wire [7:0] csr_trk_dist;
  input wire [31:0] csr_trk_period;
  input wire [15:0] csr_trk_gain;
  input wire [7:0] csr_trk_mr4_low;
  input wire [7:0] csr_trk_mr4_high;

  // Update handshake and tracking status
  output wire [31:0] chan_upd_stat;
  output wire [31:0] chan_trk_stat;

  // Set-point clock and barriers
  input wire clk_sp;
  input wire clk_sw_busy;
  output wire chan_sw_ready;
  output wire chan_sw_ask;
  output wire chan_sw_sp;
  output wire chan_sw_op;
  output wire chan_sw_wait;
  input wire clk_sw_drop;
  input wire clk_go;
  input wire clk_fail;
  input wire clk_chg;
  input wire clk_op_done;
  output wire chan_join;
  output wire chan_join_sp;
  output wire chan_join_cold;
  output wire chan_join_borrow;
  output wire [2*NUM_RANK-1:0] chan_ca_trained;

  // DQ training configuration
  input wire [PGW_APB_DATA_W-1:0] csr_rdq_cfg;
  input wire [PGW_VC_W-1:0] csr_rvref_cfg;
  input wire [PGW_VC_W-1:0] csr_wvref_cfg;
  input wire [1:0] csr_vref_dq_step;
  input wire [1:0] csr_hvref_step;

  // Boot VREF values
  input wire [PGW_VCODE_W-1:0] csr_vref_ca_boot;
  input wire [PGW_VCODE_W-1:0] csr_vref_dq_boot;
  input wire [PGW_VCODE_W-1:0] csr_hvref_boot;

  // Engine port wires
  wire dfi_init_req;
  wire dfi_init_sp;
  wire dfi_init_restart;
  wire seq_init_done;
  wire [1:0] dfi_own_state;
  wire dfi_cmd_idle;
  wire dfi_upd_open;
  wire dfi_proto_err;
  wire dfi_sw_safe;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sequencer knows a borrowed step from its own run, the checker reads it
  wire cbt_borrowed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cbt_retry;
  wire cbt_sw_ask;
  wire cbt_sw_sp;
  wire cbt_sw_wait;
  wire [7*PGW_TAP_W+PGW_VCODE_W-1:0] cbt_final_codes;
  wire seq_sw_op;
  wire seq_sw_zero;
  wire seq_sw_wait;
  wire seq_held;
  wire dfi_window_open;

  wire cmd_valid;
  wire cmd_ready;
  wire [PGW_OP_W-1:0] cmd_op;
  wire cmd_rank;
  wire [5:0] cmd_addr;
  wire [7:0] cmd_data;
  wire [PGW_CA_W-1:0] cmd_ca;
  wire [PGW_TIDX_W-1:0] cmd_wait_idx;
  wire rsp_valid;
  wire [15:0] rsp_data;

  wire dly_req_valid;
  wire dly_req_ready;
  wire [2:0] dly_req_op;
  wire dly_req_rank;
  wire [PGW_GRP_W-1:0] dly_req_group;
  wire [PGW_LANES-1:0] dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] dly_req_codes;
  wire dly_rsp_valid;
  wire dly_rsp_at_target;
  wire [PGW_TAP_W-1:0] dly_rd_data;
  wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_ca;
  wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_dq;
  wire seq_commit_ca;
  wire seq_commit_dq;
  wire seq_commit_rank;
  wire [PGW_VCODE_W-1:0] seq_commit_code;
  wire cbt_commit_ca;
  wire cbt_commit_rank;
  wire [PGW_VCODE_W-1:0] cbt_commit_code;
  wire dqp_commit_dq;
  wire dqp_commit_rank;
  wire [PGW_VCODE_W-1:0] dqp_commit_code;

  // Sequencer wires
  wire [PGW_OWNER_W-1:0] seq_owner;
  wire seq_step_start;
  wire [PGW_STEP_W-1:0] seq_step_id;
  wire seq_step_rank;
  wire seq_step_sp;
  wire seq_step_abort;
  wire seq_step_kill;
  wire seq_cmd_valid;
  wire [PGW_OP_W-1:0] seq_cmd_op;
  wire seq_cmd_rank;
  wire [5:0] seq_cmd_addr;
  wire [7:0] seq_cmd_data;
  wire [PGW_CA_W-1:0] seq_cmd_ca;
  wire [PGW_TIDX_W-1:0] seq_cmd_wait_idx;
  wire seq_dly_req_valid;
  wire [2:0] seq_dly_req_op;
  wire seq_dly_req_rank;
  wire [PGW_GRP_W-1:0] seq_dly_req_group;
  wire [PGW_LANES-1:0] seq_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] seq_dly_req_codes;
  wire seq_dly_rd_rank;
  wire [PGW_SLOT_W-1:0] seq_dly_rd_slot;

  // Step result wires
  wire step_busy;
  wire step_done;
  wire step_ok;
  wire [PGW_ERR_W-1:0] step_err;

  // Tracking wires
  wire trk_done;
  wire trk_ok;
  wire [PGW_ERR_W-1:0] trk_err;
  wire trk_busy;
  wire trk_upd_due;
  wire [7:0] trk_upd_len;
  wire dfi_upd_go;
  wire trk_upd_done;
  wire trk_eng;
  wire trk_cmd_valid;
  wire [PGW_OP_W-1:0] trk_cmd_op;
  wire trk_cmd_rank;
  wire [5:0] trk_cmd_addr;
  wire [7:0] trk_cmd_data;
  wire [PGW_CA_W-1:0] trk_cmd_ca;
  wire [PGW_TIDX_W-1:0] trk_cmd_wait_idx;
  wire trk_dly_req_valid;
  wire [2:0] trk_dly_req_op;
  wire trk_dly_req_rank;
  wire [PGW_GRP_W-1:0] trk_dly_req_group;
  wire [PGW_LANES-1:0] trk_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] trk_dly_req_codes;
  wire dly_rsp_sat;
  wire [7:0] trk_taps_per_ck;
  wire trk_tracked;
  wire trk_retrain;
  wire trk_sat;
  wire trk_bound;
  wire trk_rem_due;
  wire [7:0] trk_mr4;
  wire [7:0] trk_full_count;
  wire [7:0] trk_rem_count;
  wire trk_evt_retrain;
  wire [NUM_RANK-1:0] trk_reacq_far;
  wire seq_gate_en;

  // Command bus training wires
  wire cbt_done;
  wire cbt_ok;
  wire [PGW_ERR_W-1:0] cbt_err;
  wire cbt_busy;
  wire [31:0] cbt_edge_info;
  wire [9*16-1:0] cbt_record;
  wire cbt_cmd_valid;
  wire [PGW_OP_W-1:0] cbt_cmd_op;
  wire cbt_cmd_rank;
  wire [5:0] cbt_cmd_addr;
  wire [7:0] cbt_cmd_data;
  wire [PGW_CA_W-1:0] cbt_cmd_ca;
  wire [PGW_TIDX_W-1:0] cbt_cmd_wait_idx;
  wire cbt_dly_req_valid;
  wire [2:0] cbt_dly_req_op;
  wire cbt_dly_req_rank;
  wire [PGW_GRP_W-1:0] cbt_dly_req_group;
  wire [PGW_LANES-1:0] cbt_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] cbt_dly_req_codes;
  wire [PGW_DQ_W-1:0] cbt_dq_oe;
  wire [PGW_DQ_W-1:0] cbt_dq;
  wire [PGW_BYTES-1:0] cbt_dqs;

  // Edge search wires
  wire cbt_edge_start;
  wire cbt_edge_abort;
  wire [PGW_LANES-1:0] cbt_edge_lane_en;
  wire [PGW_LANE_CODES_W-1:0] cbt_edge_seed;
  wire [3:0] cbt_edge_coarse;
  wire [2:0] cbt_edge_hyst;
  wire [PGW_CNT_W-1:0] cbt_edge_thresh;
  wire [7:0] cbt_edge_bound;
  wire edge_busy;
  wire prb_req_valid;
  wire cbt_prb_req_ready;
  wire [PGW_LANES-1:0] prb_req_mask;
  wire [PGW_LANE_CODES_W-1:0] prb_req_codes;
  wire cbt_prb_rsp_valid;
  wire [PGW_LANE_CNT_W-1:0] cbt_prb_rsp_count;
  wire edge_done;
  wire [PGW_LANE_CODES_W-1:0] edge_left;
  wire [PGW_LANE_CODES_W-1:0] edge_right;
  wire [PGW_LANE_CODES_W-1:0] edge_centre;
  wire [PGW_LANE_STAT_W-1:0] edge_status;

  // Shared edge search inputs
  wire edge_start;
  wire edge_abort;
  wire [PGW_LANES-1:0] edge_lane_en;
  wire [PGW_LANE_CODES_W-1:0] edge_seed;
  wire [3:0] edge_coarse;
  wire [2:0] edge_hyst;
  wire [PGW_CNT_W-1:0] edge_thresh;
  wire [7:0] edge_bound;
  wire prb_req_ready;
  wire prb_rsp_valid;
  wire [PGW_LANE_CNT_W-1:0] prb_rsp_count;

  // Write leveling and read gate wires
  wire wlvl_done;
  wire wlvl_ok;
  wire [PGW_ERR_W-1:0] wlvl_err;
  wire wlvl_busy;
  wire wlvl_cmd_valid;
  wire [PGW_OP_W-1:0] wlvl_cmd_op;
  wire wlvl_cmd_rank;
  wire [5:0] wlvl_cmd_addr;
  wire [7:0] wlvl_cmd_data;
  wire [PGW_CA_W-1:0] wlvl_cmd_ca;
  wire [PGW_TIDX_W-1:0] wlvl_cmd_wait_idx;
  wire wlvl_dly_req_valid;
  wire [2:0] wlvl_dly_req_op;
  wire wlvl_dly_req_rank;
  wire [PGW_GRP_W-1:0] wlvl_dly_req_group;
  wire [PGW_LANES-1:0] wlvl_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] wlvl_dly_req_codes;
  wire wlvl_edge_start;
  wire wlvl_edge_abort;
  wire [PGW_LANES-1:0] wlvl_edge_lane_en;
  wire [PGW_LANE_CODES_W-1:0] wlvl_edge_seed;
  wire [3:0] wlvl_edge_coarse;
  wire [2:0] wlvl_edge_hyst;
  wire [PGW_CNT_W-1:0] wlvl_edge_thresh;
  wire [7:0] wlvl_edge_bound;
  wire wlvl_prb_req_ready;
  wire wlvl_prb_rsp_valid;
  wire [PGW_LANE_CNT_W-1:0] wlvl_prb_rsp_count;
  wire [PGW_BYTES-1:0] wlvl_dqs;

  // Pattern wires
  wire cbt_pat_start;
  wire cbt_pat_clear;
  wire [1:0] cbt_pat_mode;
  wire [22:0] cbt_pat_seed;
  wire [PGW_CNT_W-1:0] cbt_pat_trials;
  wire [3:0] cbt_pat_beats;
  wire [4:0] cbt_pat_lanes;
  wire [PGW_LANES-1:0] cbt_pat_lane_en;
  wire gen_valid;
  wire cbt_gen_ready;
  wire [PGW_BEATS*PGW_LANES-1:0] gen_data;
  wire cbt_cmp_valid;
  wire [PGW_BEATS*PGW_LANES-1:0] cbt_cmp_data;
  wire res_valid;
  wire [PGW_LANE_CNT_W-1:0] res_count;
  wire [PGW_CNT_W-1:0] res_all_count;

  // DQ training wires
  wire dqt_done;
  wire dqt_ok;
  wire [PGW_ERR_W-1:0] dqt_err;
  wire dqt_busy;
  wire dqt_cmd_valid;
  wire [PGW_OP_W-1:0] dqt_cmd_op;
  wire dqt_cmd_rank;
  wire [5:0] dqt_cmd_addr;
  wire [7:0] dqt_cmd_data;
  wire [PGW_CA_W-1:0] dqt_cmd_ca;
  wire [PGW_TIDX_W-1:0] dqt_cmd_wait_idx;
  wire dqt_dly_req_valid;
  wire [2:0] dqt_dly_req_op;
  wire dqt_dly_req_rank;
  wire [PGW_GRP_W-1:0] dqt_dly_req_group;
  wire [PGW_LANES-1:0] dqt_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] dqt_dly_req_codes;
  wire dqt_edge_start;
  wire dqt_edge_abort;
  wire [PGW_LANES-1:0] dqt_edge_lane_en;
  wire [PGW_LANE_CODES_W-1:0] dqt_edge_seed;
  wire [3:0] dqt_edge_coarse;
  wire [2:0] dqt_edge_hyst;
  wire [PGW_CNT_W-1:0] dqt_edge_thresh;
  wire [7:0] dqt_edge_bound;
  wire dqt_prb_req_ready;
  wire dqt_prb_rsp_valid;
  wire [PGW_LANE_CNT_W-1:0] dqt_prb_rsp_count;
  wire dqt_eye_row_we;
  wire [PGW_VROW_W-1:0] dqt_eye_row_addr;
  wire [15:0] dqt_eye_row_data;
  wire dqt_eye_row_clear;
  wire dqt_eye_req;
  wire [PGW_CNT_W-1:0] dqt_eye_trials;
  wire dqt_eye_cancel;
  wire cbt_eye_row_we;
  wire [PGW_VROW_W-1:0] cbt_eye_row_addr;
  wire [15:0] cbt_eye_row_data;
  wire cbt_eye_row_clear;
  wire cbt_eye_req;
  wire [PGW_CNT_W-1:0] cbt_eye_trials;
  wire cbt_eye_cancel;
  wire dqt_probe_gap;

  // DQ probe wires
  wire dqt_probe_valid;
  wire dqp_ready;
  wire [1:0] dqt_probe_kind;
  wire dqt_probe_rank;
  wire dqt_probe_sp;
  wire [PGW_VCODE_W-1:0] dqt_probe_vcode;
  wire [PGW_LANES-1:0] dqt_probe_mask;
  wire [PGW_LANE_CODES_W-1:0] dqt_probe_codes;
  wire dqt_probe_stop;
  wire dqt_probe_commit;
  wire dqp_busy;
  wire dqp_rsp_valid;
  wire [PGW_LANE_CNT_W-1:0] dqp_rsp_count;
  wire [PGW_CNT_W-1:0] dqp_rsp_all;
  wire dqp_cmd_valid;
  wire [PGW_OP_W-1:0] dqp_cmd_op;
  wire dqp_cmd_rank;
  wire [5:0] dqp_cmd_addr;
  wire [7:0] dqp_cmd_data;
  wire [PGW_CA_W-1:0] dqp_cmd_ca;
  wire [PGW_TIDX_W-1:0] dqp_cmd_wait_idx;
  wire [2*PGW_BEATS*PGW_LANES-1:0] dqp_cmd_wrdata;
  wire dqt_probe_cmd_ready;
  wire dqt_probe_rsp_valid;
  wire dqp_dly_req_valid;
  wire [2:0] dqp_dly_req_op;
  wire dqp_dly_req_rank;
  wire [PGW_GRP_W-1:0] dqp_dly_req_group;
  wire [PGW_LANES-1:0] dqp_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] dqp_dly_req_codes;
  wire dqt_probe_dly_ready;
  wire dqt_probe_dly_rsp;
  wire dqp_pat_start;
  wire dqp_pat_pair;
  wire dqp_pat_fixed;
  wire [1:0] dqp_pat_mode;
  wire [22:0] dqp_pat_seed;
  wire [PGW_CNT_W-1:0] dqp_pat_trials;
  wire [3:0] dqp_pat_beats;
  wire [4:0] dqp_pat_lanes;
  wire [PGW_LANES-1:0] dqp_pat_lane_en;
  wire [2*PGW_BEATS-1:0] dqp_pat_fix_pattern;
  wire [PGW_DQ_W-1:0] dqp_pat_fix_invert;
  wire dqp_gen_ready;
  wire dfi_rd_trial_valid;
  wire [PGW_BEATS*PGW_LANES-1:0] dfi_rd_trial_data;

  // Select the engine owner
  wire owner_is_cbt = (seq_owner == PGW_OWNER_CBT);
  wire owner_is_wlvl = (seq_owner == PGW_OWNER_WLVL);
  wire owner_is_dqt = (seq_owner == PGW_OWNER_DQT);
  wire owner_is_trk = ~owner_is_cbt & ~owner_is_wlvl & ~owner_is_dqt &
      ((seq_owner == PGW_OWNER_TRK) | trk_eng);

  // Serve the command port
  wire base_cmd_valid = owner_is_cbt ? cbt_cmd_valid : (owner_is_trk ? trk_cmd_valid : seq_cmd_valid);
  wire [PGW_OP_W-1:0] base_cmd_op = owner_is_cbt ? cbt_cmd_op : (owner_is_trk ? trk_cmd_op : seq_cmd_op);
  wire base_cmd_rank = owner_is_cbt ? cbt_cmd_rank : (owner_is_trk ? trk_cmd_rank : seq_cmd_rank);
  wire [5:0] base_cmd_addr = owner_is_cbt ? cbt_cmd_addr : (owner_is_trk ? trk_cmd_addr : seq_cmd_addr);
  wire [7:0] base_cmd_data = owner_is_cbt ? cbt_cmd_data : (owner_is_trk ? trk_cmd_data : seq_cmd_data);
  wire [PGW_CA_W-1:0] base_cmd_ca = owner_is_cbt ? cbt_cmd_ca : (owner_is_trk ? trk_cmd_ca : seq_cmd_ca);
  wire [PGW_TIDX_W-1:0] base_cmd_wait_idx = owner_is_cbt ? cbt_cmd_wait_idx :
      (owner_is_trk ? trk_cmd_wait_idx : seq_cmd_wait_idx);

  assign cmd_valid = owner_is_wlvl ? wlvl_cmd_valid : (owner_is_dqt ? dqt_cmd_valid : base_cmd_valid);
  assign cmd_op = owner_is_wlvl ? wlvl_cmd_op : (owner_is_dqt ? dqt_cmd_op : base_cmd_op);
  assign cmd_rank = owner_is_wlvl ? wlvl_cmd_rank : (owner_is_dqt ? dqt_cmd_rank : base_cmd_rank);
  assign cmd_addr = owner_is_wlvl ? wlvl_cmd_addr : (owner_is_dqt ? dqt_cmd_addr : base_cmd_addr);
  assign cmd_data = owner_is_wlvl ? wlvl_cmd_data : (owner_is_dqt ? dqt_cmd_data : base_cmd_data);
  assign cmd_ca = owner_is_wlvl ? wlvl_cmd_ca : (owner_is_dqt ? dqt_cmd_ca : base_cmd_ca);
  assign cmd_wait_idx = owner_is_wlvl ? wlvl_cmd_wait_idx : (owner_is_dqt ? dqt_cmd_wait_idx : base_cmd_wait_idx);

  // Serve the delay register port
  wire base_dly_req_valid = owner_is_cbt ? cbt_dly_req_valid :
      (owner_is_trk ? trk_dly_req_valid : seq_dly_req_valid);
  wire [2:0] base_dly_req_op = owner_is_cbt ? cbt_dly_req_op :
      (owner_is_trk ? trk_dly_req_op : seq_dly_req_op);
  wire base_dly_req_rank = owner_is_cbt ? cbt_dly_req_rank :
      (owner_is_trk ? trk_dly_req_rank : seq_dly_req_rank);
  wire [PGW_GRP_W-1:0] base_dly_req_group = owner_is_cbt ? cbt_dly_req_group :
      (owner_is_trk ? trk_dly_req_group : seq_dly_req_group);
  wire [PGW_LANES-1:0] base_dly_req_mask = owner_is_cbt ? cbt_dly_req_mask :
      (owner_is_trk ? trk_dly_req_mask : seq_dly_req_mask);
  wire [PGW_LANE_CODES_W-1:0] base_dly_req_codes = owner_is_cbt ? cbt_dly_req_codes :
      (owner_is_trk ? trk_dly_req_codes : seq_dly_req_codes);

  assign dly_req_valid = owner_is_wlvl ? wlvl_dly_req_valid :
      (owner_is_dqt ? dqt_dly_req_valid : base_dly_req_valid);
  assign dly_req_op = owner_is_wlvl ? wlvl_dly_req_op :
      (owner_is_dqt ? dqt_dly_req_op : base_dly_req_op);
  assign dly_req_rank = owner_is_wlvl ? wlvl_dly_req_rank :
      (owner_is_dqt ? dqt_dly_req_rank : base_dly_req_rank);
  assign dly_req_group = owner_is_wlvl ? wlvl_dly_req_group :
      (owner_is_dqt ? dqt_dly_req_group : base_dly_req_group);
  assign dly_req_mask = owner_is_wlvl ? wlvl_dly_req_mask :
      (owner_is_dqt ? dqt_dly_req_mask : base_dly_req_mask);
  assign dly_req_codes = owner_is_wlvl ? wlvl_dly_req_codes :
      (owner_is_dqt ? dqt_dly_req_codes : base_dly_req_codes);

  // Share the edge search between the step units
  assign edge_start = cbt_edge_start | wlvl_edge_start | dqt_edge_start;
  assign edge_abort = cbt_edge_abort | wlvl_edge_abort | dqt_edge_abort;
  assign edge_lane_en = owner_is_wlvl ? wlvl_edge_lane_en :
      (owner_is_dqt ? dqt_edge_lane_en : cbt_edge_lane_en);
  assign edge_seed = owner_is_wlvl ? wlvl_edge_seed :
      (owner_is_dqt ? dqt_edge_seed : cbt_edge_seed);
  assign edge_coarse = owner_is_wlvl ? wlvl_edge_coarse :
      (owner_is_dqt ? dqt_edge_coarse : cbt_edge_coarse);
  assign edge_hyst = owner_is_wlvl ? wlvl_edge_hyst :
      (owner_is_dqt ? dqt_edge_hyst : cbt_edge_hyst);
  assign edge_thresh = owner_is_wlvl ? wlvl_edge_thresh :
      (owner_is_dqt ? dqt_edge_thresh : cbt_edge_thresh);
  assign edge_bound = owner_is_wlvl ? wlvl_edge_bound :
      (owner_is_dqt ? dqt_edge_bound : cbt_edge_bound);
  assign prb_req_ready = owner_is_wlvl ? wlvl_prb_req_ready : (owner_is_dqt ? dqt_prb_req_ready : cbt_prb_req_ready);
  assign prb_rsp_valid = owner_is_wlvl ? wlvl_prb_rsp_valid : (owner_is_dqt ? dqt_prb_rsp_valid : cbt_prb_rsp_valid);
  assign prb_rsp_count = owner_is_wlvl ? wlvl_prb_rsp_count : (owner_is_dqt ? dqt_prb_rsp_count : cbt_prb_rsp_count);

  // Merge the step results of the step units
  assign step_busy = cbt_busy | trk_busy | wlvl_busy | dqt_busy;
  assign step_done = cbt_done | trk_done | wlvl_done | dqt_done;
  assign step_ok = trk_done ? trk_ok : (wlvl_done ? wlvl_ok : (dqt_done ? dqt_ok : cbt_ok));
  assign step_err = trk_done ? trk_err : (wlvl_done ? wlvl_err : (dqt_done ? dqt_err : cbt_err));

  // Drive the training sideband only while training owns it
  assign phy_train_dq_oe = owner_is_cbt ? cbt_dq_oe : {PGW_DQ_W{1'b0}};
  assign phy_train_dq = owner_is_cbt ? cbt_dq : {PGW_DQ_W{1'b0}};
  assign phy_train_dqs = owner_is_cbt ? cbt_dqs : (owner_is_wlvl ? wlvl_dqs : {PGW_BYTES{1'b0}});

  assign dfi_window_open = (dfi_own_state == PGW_OWN_INIT) || (dfi_own_state == PGW_OWN_UPD);

  // Share the eye engine port between the two-dimensional steps
  assign chan_eye_row_we = owner_is_dqt ? dqt_eye_row_we : cbt_eye_row_we;
  assign chan_eye_row_addr = owner_is_dqt ? dqt_eye_row_addr : cbt_eye_row_addr;
  assign chan_eye_row_data = owner_is_dqt ? dqt_eye_row_data : cbt_eye_row_data;
  assign chan_eye_row_clear = owner_is_dqt ? dqt_eye_row_clear : cbt_eye_row_clear;
  assign chan_eye_req = owner_is_dqt ? dqt_eye_req : cbt_eye_req;
  assign chan_eye_trials = owner_is_dqt ? dqt_eye_trials : cbt_eye_trials;
  assign chan_eye_cancel = owner_is_dqt ? dqt_eye_cancel : cbt_eye_cancel;

  // Events and tracking status
  assign chan_evt_retrain = trk_evt_retrain;
  assign chan_evt_proto = dfi_proto_err;
  assign chan_trk_stat = {
    trk_rem_count,
    trk_full_count,
    3'b000,
    trk_rem_due,
    trk_bound,
    trk_sat,
    trk_retrain,
    trk_tracked,
    trk_mr4
  };

  // Status
  assign chan_own = dfi_own_state;

  // Meet the coordinator at barriers
  assign chan_sw_ready = dfi_sw_safe & (cbt_sw_ask | seq_sw_op | seq_sw_zero);
  assign chan_sw_ask = cbt_sw_ask | seq_sw_zero;
  assign chan_sw_sp = cbt_sw_sp & !seq_sw_zero;
  assign chan_sw_op = seq_sw_op;
  assign chan_sw_wait = seq_sw_wait;
  assign chan_edge = cbt_edge_info;

  // Refresh in a warm start, in front of the command port
  wire seq_warm;
  wire seq_ref_open;
  wire seq_ref_pull;
  wire wlvl_ref_hold;
  wire ref_cmd_valid;
  wire [PGW_OP_W-1:0] ref_cmd_op;
  wire ref_cmd_rank;
  wire [5:0] ref_cmd_addr;
  wire [7:0] ref_cmd_data;
  wire [PGW_CA_W-1:0] ref_cmd_ca;
  wire [PGW_TIDX_W-1:0] ref_cmd_wait_idx;
  wire eng_cmd_ready;
  wire eng_rsp_valid;
  wire edge_prb_req_valid;
  wire ref_prb_req_ready;
  wire ref_due;
  wire ref_urgent;
  wire ref_idle;
  wire ref_pulled;
  wire ref_entry_wait;
  wire ref_busy;
  wire cbt_ref_hold;
  wire own_ref_hold = (owner_is_cbt & cbt_ref_hold) | (owner_is_wlvl & wlvl_ref_hold) |
      (owner_is_dqt & ~dqt_probe_gap);

  pgw_seq_ref #(
      .NUM_RANK(NUM_RANK)
  ) u_seq_ref (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .clk_sp(clk_sp),
      .clk_sw_busy(clk_sw_busy),
      .mc_dfi_init_start(mc_dfi_init_start),
      .dfi_init_restart(dfi_init_restart),
      .seq_init_accept(chan_init_accept),
      .seq_warm(seq_warm),
      .seq_ref_open(seq_ref_open),
      .seq_own_eng(seq_owner == PGW_OWNER_SEQ),
      .seq_ref_pull(seq_ref_pull),
      .own_ref_hold(own_ref_hold),
      .own_wlvl(owner_is_wlvl),
      .own_cmd_valid(cmd_valid),
      .own_cmd_op(cmd_op),
      .own_cmd_rank(cmd_rank),
      .own_cmd_addr(cmd_addr),
      .own_cmd_data(cmd_data),
      .own_cmd_ca(cmd_ca),
      .own_cmd_wait_idx(cmd_wait_idx),
      .own_cmd_ready(cmd_ready),
      .ref_cmd_valid(ref_cmd_valid),
      .ref_cmd_op(ref_cmd_op),
      .ref_cmd_rank(ref_cmd_rank),
      .ref_cmd_addr(ref_cmd_addr),
      .ref_cmd_data(ref_cmd_data),
      .ref_cmd_ca(ref_cmd_ca),
      .ref_cmd_wait_idx(ref_cmd_wait_idx),
      .eng_cmd_ready(eng_cmd_ready),
      .eng_rsp_valid(eng_rsp_valid),
      .eng_rsp_data(rsp_data),
      .own_rsp_valid(rsp_valid),
      .dfi_cmd_idle(dfi_cmd_idle),
      .edge_prb_req_valid(edge_prb_req_valid),
      .own_prb_req_ready(prb_req_ready),
      .prb_rsp_valid(prb_rsp_valid),
      .ref_prb_req_valid(prb_req_valid),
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

  pgw_dfi #(
      .NUM_RANK(NUM_RANK)
  ) u_dfi (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table_valid(csr_table_valid),
      .csr_table(csr_table),
      .csr_blackout_limit(csr_blackout_limit),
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
      .mc_dfi_init_start(mc_dfi_init_start),
      .mc_dfi_frequency(mc_dfi_frequency),
      .mc_dfi_init_complete(mc_dfi_init_complete),
      .mc_dfi_phyupd_req(mc_dfi_phyupd_req),
      .mc_dfi_phyupd_type(mc_dfi_phyupd_type),
      .mc_dfi_phyupd_ack(mc_dfi_phyupd_ack),
      .mc_dfi_ctrlupd_req(mc_dfi_ctrlupd_req),
      .mc_dfi_ctrlupd_ack(mc_dfi_ctrlupd_ack),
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
      .phy_dq_sample(phy_dq_sample),
      .dfi_init_req(dfi_init_req),
      .dfi_init_sp(dfi_init_sp),
      .dfi_init_restart(dfi_init_restart),
      .seq_init_done(seq_init_done),
      .dfi_own_state(dfi_own_state),
      .cmd_valid(ref_cmd_valid),
      .cmd_ready(eng_cmd_ready),
      .cmd_op(ref_cmd_op),
      .cmd_rank(ref_cmd_rank),
      .cmd_addr(ref_cmd_addr),
      .cmd_data(ref_cmd_data),
      .cmd_ca(ref_cmd_ca),
      .cmd_wait_idx(ref_cmd_wait_idx),
      .rsp_valid(eng_rsp_valid),
      .rsp_data(rsp_data),
      .dfi_cmd_idle(dfi_cmd_idle),
      .upd_req(trk_upd_due),
      .upd_grant(arb_upd_grant),
      .dfi_upd_open(dfi_upd_open),
      .upd_done(trk_upd_done),
      .dfi_proto_err(dfi_proto_err),
      .dfi_blk_max(chan_blk_max),
      .dfi_blk_over(chan_blk_over),
      .dfi_blk_count(chan_blk_count),
      .csr_backoff(csr_backoff),
      .upd_len(trk_upd_len),
      .dfi_upd_req(chan_upd_req),
      .dfi_upd_go(dfi_upd_go),
      .dfi_upd_stat(chan_upd_stat),
      .clk_sp(clk_sp),
      .clk_sw_busy(clk_sw_busy),
      .dfi_sw_safe(dfi_sw_safe),
      .seq_held(seq_held),
      .cmd_wrdata(owner_is_dqt ? dqp_cmd_wrdata : {(2 * PGW_BEATS * PGW_LANES) {1'b0}}),
      .dfi_rd_trial_valid(dfi_rd_trial_valid),
      .dfi_rd_trial_data(dfi_rd_trial_data)
  );

  // Hold the CBT step's bound while the step waits at a barrier or for refresh
  // to be pulled in ahead of its first entry, because neither wait is its own work
  wire cbt_step_wait = cbt_sw_wait | (owner_is_cbt & ref_entry_wait);

  pgw_seq #(
      .NUM_RANK(NUM_RANK)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_step_en(csr_step_en),
      .csr_retry(csr_retry),
      .csr_wdog(csr_wdog),
      .csr_cold_start(csr_cold_start),
      .csr_retrain(csr_retrain),
      .csr_abort(csr_abort),
      .dfi_init_req(dfi_init_req),
      .dfi_init_sp(dfi_init_sp),
      .dfi_init_restart(dfi_init_restart),
      .seq_init_done(seq_init_done),
      .seq_init_accept(chan_init_accept),
      .dfi_own_state(dfi_own_state),
      .dfi_cmd_idle(dfi_cmd_idle),
      .seq_owner(seq_owner),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .step_busy(step_busy),
      .step_done(step_done),
      .step_ok(step_ok),
      .step_err(step_err),
      .cbt_record(cbt_record),
      .seq_cmd_valid(seq_cmd_valid),
      .cmd_ready(cmd_ready),
      .seq_cmd_op(seq_cmd_op),
      .seq_cmd_rank(seq_cmd_rank),
      .seq_cmd_addr(seq_cmd_addr),
      .seq_cmd_data(seq_cmd_data),
      .seq_cmd_ca(seq_cmd_ca),
      .seq_cmd_wait_idx(seq_cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .seq_dly_req_valid(seq_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .seq_dly_req_op(seq_dly_req_op),
      .seq_dly_req_rank(seq_dly_req_rank),
      .seq_dly_req_group(seq_dly_req_group),
      .seq_dly_req_mask(seq_dly_req_mask),
      .seq_dly_req_codes(seq_dly_req_codes),
      .seq_commit_ca(seq_commit_ca),
      .seq_commit_dq(seq_commit_dq),
      .seq_commit_rank(seq_commit_rank),
      .seq_commit_code(seq_commit_code),
      .dly_rsp_valid(dly_rsp_valid),
      .seq_dly_rd_rank(seq_dly_rd_rank),
      .seq_dly_rd_slot(seq_dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .seq_res_valid(chan_res_valid),
      .res_ready(res_ready),
      .seq_res_we(chan_res_we),
      .seq_res_addr(chan_res_addr),
      .seq_res_wdata(chan_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata),
      .seq_busy(chan_busy),
      .seq_step(chan_step),
      .seq_done(chan_done),
      .seq_failed(chan_failed),
      .seq_aborted(chan_aborted),
      .seq_retries(chan_retries),
      .seq_err(chan_err),
      .seq_fail_step(chan_fail_step),
      .seq_trained(chan_trained),
      .seq_sp(chan_sp),
      .seq_step_status(chan_step_status),
      .seq_time(chan_time),
      .seq_evt_done(chan_evt_done),
      .seq_evt_fail(chan_evt_fail),
      .seq_gate_en(seq_gate_en),
      .trk_eng(trk_eng),
      .trk_reacq_far(trk_reacq_far),
      .clk_sp(clk_sp),
      .clk_sw_busy(clk_sw_busy),
      .clk_go(clk_go),
      .clk_fail(clk_fail),
      .clk_chg(clk_chg),
      .clk_op_done(clk_op_done),
      .seq_join(chan_join),
      .seq_join_sp(chan_join_sp),
      .seq_join_cold(chan_join_cold),
      .seq_join_borrow(chan_join_borrow),
      .seq_sw_op(seq_sw_op),
      .seq_sw_zero(seq_sw_zero),
      .seq_sw_wait(seq_sw_wait),
      .clk_sw_drop(clk_sw_drop),
      .cbt_retry(cbt_retry),
      .cbt_sw_wait(cbt_step_wait),
      .seq_ca_trained(chan_ca_trained),
      .cbt_final_codes(cbt_final_codes),
      .seq_held(seq_held),
      .seq_warm(seq_warm),
      .seq_ref_open(seq_ref_open),
      .seq_ref_pull(seq_ref_pull),
      .ref_idle(ref_idle),
      .ref_busy(ref_busy),
      .ref_pulled(ref_pulled)
  );

  pgw_cbt #(
      .NUM_RANK(NUM_RANK)
  ) u_cbt (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_cbt_row_first(csr_cbt_row_first),
      .csr_cbt_row_last(csr_cbt_row_last),
      .csr_cbt_seed(csr_cbt_seed),
      .csr_cbt_cs_pattern(csr_cbt_cs_pattern),
      .csr_vref_ca_start(csr_vref_ca_start),
      .csr_vref_ca_step(csr_vref_ca_step),
      .csr_vref_ca_boot(csr_vref_ca_boot),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .cbt_done(cbt_done),
      .cbt_ok(cbt_ok),
      .cbt_err(cbt_err),
      .cbt_busy(cbt_busy),
      .cbt_edge_info(cbt_edge_info),
      .cbt_record(cbt_record),
      .cbt_cmd_valid(cbt_cmd_valid),
      .cmd_ready(cmd_ready & owner_is_cbt),
      .cbt_cmd_op(cbt_cmd_op),
      .cbt_cmd_rank(cbt_cmd_rank),
      .cbt_cmd_addr(cbt_cmd_addr),
      .cbt_cmd_data(cbt_cmd_data),
      .cbt_cmd_ca(cbt_cmd_ca),
      .cbt_cmd_wait_idx(cbt_cmd_wait_idx),
      .rsp_valid(rsp_valid & owner_is_cbt),
      .rsp_data(rsp_data),
      .phy_dq_sample(phy_dq_sample),
      .cbt_dly_req_valid(cbt_dly_req_valid),
      .dly_req_ready(dly_req_ready & owner_is_cbt),
      .cbt_dly_req_op(cbt_dly_req_op),
      .cbt_dly_req_rank(cbt_dly_req_rank),
      .cbt_dly_req_group(cbt_dly_req_group),
      .cbt_dly_req_mask(cbt_dly_req_mask),
      .cbt_dly_req_codes(cbt_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid & owner_is_cbt),
      .dly_vref_ca(dly_vref_ca),
      .cbt_edge_start(cbt_edge_start),
      .cbt_edge_abort(cbt_edge_abort),
      .cbt_edge_lane_en(cbt_edge_lane_en),
      .cbt_edge_seed(cbt_edge_seed),
      .cbt_edge_coarse(cbt_edge_coarse),
      .cbt_edge_hyst(cbt_edge_hyst),
      .cbt_edge_thresh(cbt_edge_thresh),
      .cbt_edge_bound(cbt_edge_bound),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid),
      .cbt_prb_req_ready(cbt_prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .cbt_prb_rsp_valid(cbt_prb_rsp_valid),
      .cbt_prb_rsp_count(cbt_prb_rsp_count),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status),
      .cbt_pat_start(cbt_pat_start),
      .cbt_pat_clear(cbt_pat_clear),
      .cbt_pat_mode(cbt_pat_mode),
      .cbt_pat_seed(cbt_pat_seed),
      .cbt_pat_trials(cbt_pat_trials),
      .cbt_pat_beats(cbt_pat_beats),
      .cbt_pat_lanes(cbt_pat_lanes),
      .cbt_pat_lane_en(cbt_pat_lane_en),
      .gen_valid(gen_valid),
      .cbt_gen_ready(cbt_gen_ready),
      .gen_data(gen_data),
      .cbt_cmp_valid(cbt_cmp_valid),
      .cbt_cmp_data(cbt_cmp_data),
      .res_valid(res_valid),
      .res_count(res_count),
      .res_all_count(res_all_count),
      .cbt_eye_row_we(cbt_eye_row_we),
      .cbt_eye_row_addr(cbt_eye_row_addr),
      .cbt_eye_row_data(cbt_eye_row_data),
      .cbt_eye_row_clear(cbt_eye_row_clear),
      .cbt_eye_req(cbt_eye_req),
      .cbt_eye_trials(cbt_eye_trials),
      .cbt_eye_cancel(cbt_eye_cancel),
      .eye_row_lock(eye_row_lock),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_max(eye_res_max),
      .eye_res_no_eye(eye_res_no_eye),
      .cbt_dq_oe(cbt_dq_oe),
      .cbt_dq(cbt_dq),
      .cbt_dqs(cbt_dqs),
      .cbt_commit_ca(cbt_commit_ca),
      .cbt_commit_rank(cbt_commit_rank),
      .cbt_commit_code(cbt_commit_code),
      .clk_sp(clk_sp),
      .csr_retry(csr_retry),
      .cbt_borrowed(cbt_borrowed),
      .cbt_retry(cbt_retry),
      .cbt_sw_ask(cbt_sw_ask),
      .cbt_sw_sp(cbt_sw_sp),
      .cbt_sw_wait(cbt_sw_wait),
      .cbt_final_codes(cbt_final_codes),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .cbt_ref_hold(cbt_ref_hold)
  );

  pgw_wlvl #(
      .NUM_RANK(NUM_RANK)
  ) u_wlvl (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_trials(csr_trials),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort & owner_is_wlvl),
      .seq_step_kill(seq_step_kill & owner_is_wlvl),
      .wlvl_done(wlvl_done),
      .wlvl_ok(wlvl_ok),
      .wlvl_err(wlvl_err),
      .wlvl_busy(wlvl_busy),
      .wlvl_cmd_valid(wlvl_cmd_valid),
      .cmd_ready(cmd_ready & owner_is_wlvl),
      .wlvl_cmd_op(wlvl_cmd_op),
      .wlvl_cmd_rank(wlvl_cmd_rank),
      .wlvl_cmd_addr(wlvl_cmd_addr),
      .wlvl_cmd_data(wlvl_cmd_data),
      .wlvl_cmd_ca(wlvl_cmd_ca),
      .wlvl_cmd_wait_idx(wlvl_cmd_wait_idx),
      .rsp_valid(rsp_valid & owner_is_wlvl),
      .wlvl_dly_req_valid(wlvl_dly_req_valid),
      .dly_req_ready(dly_req_ready & owner_is_wlvl),
      .wlvl_dly_req_op(wlvl_dly_req_op),
      .wlvl_dly_req_rank(wlvl_dly_req_rank),
      .wlvl_dly_req_group(wlvl_dly_req_group),
      .wlvl_dly_req_mask(wlvl_dly_req_mask),
      .wlvl_dly_req_codes(wlvl_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid & owner_is_wlvl),
      .wlvl_edge_start(wlvl_edge_start),
      .wlvl_edge_abort(wlvl_edge_abort),
      .wlvl_edge_lane_en(wlvl_edge_lane_en),
      .wlvl_edge_seed(wlvl_edge_seed),
      .wlvl_edge_coarse(wlvl_edge_coarse),
      .wlvl_edge_hyst(wlvl_edge_hyst),
      .wlvl_edge_thresh(wlvl_edge_thresh),
      .wlvl_edge_bound(wlvl_edge_bound),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid & owner_is_wlvl),
      .wlvl_prb_req_ready(wlvl_prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .wlvl_prb_rsp_valid(wlvl_prb_rsp_valid),
      .wlvl_prb_rsp_count(wlvl_prb_rsp_count),
      .edge_done(edge_done & owner_is_wlvl),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_status(edge_status),
      .wlvl_dqs(wlvl_dqs),
      .phy_dq_sample(phy_dq_sample),
      .phy_gate_dqs(phy_gate_dqs),
      .phy_trk_valid(phy_trk_valid),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .wlvl_ref_hold(wlvl_ref_hold)
  );

  pgw_dqt #(
      .NUM_RANK(NUM_RANK)
  ) u_dqt (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_rdq_cfg(csr_rdq_cfg),
      .csr_rvref_cfg(csr_rvref_cfg),
      .csr_wvref_cfg(csr_wvref_cfg),
      .csr_hvref_map({csr_hvref_step, 1'b0, csr_hvref_start}),
      .csr_vref_dq_map({csr_vref_dq_step, 1'b0, csr_vref_dq_start}),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort & owner_is_dqt),
      .seq_step_kill(seq_step_kill & owner_is_dqt),
      .dqt_done(dqt_done),
      .dqt_ok(dqt_ok),
      .dqt_err(dqt_err),
      .dqt_busy(dqt_busy),
      .dqt_cmd_valid(dqt_cmd_valid),
      .cmd_ready(cmd_ready & owner_is_dqt),
      .dqt_cmd_op(dqt_cmd_op),
      .dqt_cmd_rank(dqt_cmd_rank),
      .dqt_cmd_addr(dqt_cmd_addr),
      .dqt_cmd_data(dqt_cmd_data),
      .dqt_cmd_ca(dqt_cmd_ca),
      .dqt_cmd_wait_idx(dqt_cmd_wait_idx),
      .rsp_valid(rsp_valid & owner_is_dqt),
      .dqt_dly_req_valid(dqt_dly_req_valid),
      .dly_req_ready(dly_req_ready & owner_is_dqt),
      .dqt_dly_req_op(dqt_dly_req_op),
      .dqt_dly_req_rank(dqt_dly_req_rank),
      .dqt_dly_req_group(dqt_dly_req_group),
      .dqt_dly_req_mask(dqt_dly_req_mask),
      .dqt_dly_req_codes(dqt_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid & owner_is_dqt),
      .dly_rdq_code(phy_rdq_code),
      .dly_wdq_code(phy_wdq_code),
      .dly_vref_dq(dly_vref_dq),
      .dqt_edge_start(dqt_edge_start),
      .dqt_edge_abort(dqt_edge_abort),
      .dqt_edge_lane_en(dqt_edge_lane_en),
      .dqt_edge_seed(dqt_edge_seed),
      .dqt_edge_coarse(dqt_edge_coarse),
      .dqt_edge_hyst(dqt_edge_hyst),
      .dqt_edge_thresh(dqt_edge_thresh),
      .dqt_edge_bound(dqt_edge_bound),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid & owner_is_dqt),
      .dqt_prb_req_ready(dqt_prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .dqt_prb_rsp_valid(dqt_prb_rsp_valid),
      .dqt_prb_rsp_count(dqt_prb_rsp_count),
      .edge_done(edge_done & owner_is_dqt),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status),
      .dqt_eye_row_we(dqt_eye_row_we),
      .dqt_eye_row_addr(dqt_eye_row_addr),
      .dqt_eye_row_data(dqt_eye_row_data),
      .dqt_eye_row_clear(dqt_eye_row_clear),
      .dqt_eye_req(dqt_eye_req),
      .dqt_eye_trials(dqt_eye_trials),
      .dqt_eye_cancel(dqt_eye_cancel),
      .eye_row_lock(eye_row_lock),
      .eye_done(eye_done & owner_is_dqt),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_no_eye(eye_res_no_eye),
      .ref_hold(ref_busy),
      .dqt_probe_gap(dqt_probe_gap),
      .dqt_probe_valid(dqt_probe_valid),
      .dqp_ready(dqp_ready),
      .dqt_probe_kind(dqt_probe_kind),
      .dqt_probe_rank(dqt_probe_rank),
      .dqt_probe_sp(dqt_probe_sp),
      .dqt_probe_vcode(dqt_probe_vcode),
      .dqt_probe_mask(dqt_probe_mask),
      .dqt_probe_codes(dqt_probe_codes),
      .dqt_probe_stop(dqt_probe_stop),
      .dqt_probe_commit(dqt_probe_commit),
      .dqp_busy(dqp_busy),
      .dqp_rsp_valid(dqp_rsp_valid),
      .dqp_rsp_count(dqp_rsp_count),
      .dqp_rsp_all(dqp_rsp_all),
      .dqp_cmd_valid(dqp_cmd_valid),
      .dqp_cmd_op(dqp_cmd_op),
      .dqp_cmd_rank(dqp_cmd_rank),
      .dqp_cmd_addr(dqp_cmd_addr),
      .dqp_cmd_data(dqp_cmd_data),
      .dqp_cmd_ca(dqp_cmd_ca),
      .dqp_cmd_wait_idx(dqp_cmd_wait_idx),
      .dqt_probe_cmd_ready(dqt_probe_cmd_ready),
      .dqt_probe_rsp_valid(dqt_probe_rsp_valid),
      .dqp_dly_req_valid(dqp_dly_req_valid),
      .dqp_dly_req_op(dqp_dly_req_op),
      .dqp_dly_req_rank(dqp_dly_req_rank),
      .dqp_dly_req_group(dqp_dly_req_group),
      .dqp_dly_req_mask(dqp_dly_req_mask),
      .dqp_dly_req_codes(dqp_dly_req_codes),
      .dqt_probe_dly_ready(dqt_probe_dly_ready),
      .dqt_probe_dly_rsp(dqt_probe_dly_rsp)
  );

  pgw_dqt_probe u_dqt_probe (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_trials(csr_trials),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .csr_rdq_cfg(csr_rdq_cfg),
      .dqt_probe_valid(dqt_probe_valid),
      .dqp_ready(dqp_ready),
      .dqt_probe_kind(dqt_probe_kind),
      .dqt_probe_rank(dqt_probe_rank),
      .dqt_probe_sp(dqt_probe_sp),
      .dqt_probe_vcode(dqt_probe_vcode),
      .dqt_probe_mask(dqt_probe_mask),
      .dqt_probe_codes(dqt_probe_codes),
      .dqt_probe_stop(dqt_probe_stop),
      .dqt_probe_commit(dqt_probe_commit),
      .dqp_commit_dq(dqp_commit_dq),
      .dqp_commit_rank(dqp_commit_rank),
      .dqp_commit_code(dqp_commit_code),
      .dqp_busy(dqp_busy),
      .dqp_rsp_valid(dqp_rsp_valid),
      .dqp_rsp_count(dqp_rsp_count),
      .dqp_rsp_all(dqp_rsp_all),
      .dqp_cmd_valid(dqp_cmd_valid),
      .dqp_cmd_op(dqp_cmd_op),
      .dqp_cmd_rank(dqp_cmd_rank),
      .dqp_cmd_addr(dqp_cmd_addr),
      .dqp_cmd_data(dqp_cmd_data),
      .dqp_cmd_ca(dqp_cmd_ca),
      .dqp_cmd_wait_idx(dqp_cmd_wait_idx),
      .dqp_cmd_wrdata(dqp_cmd_wrdata),
      .dqt_probe_cmd_ready(dqt_probe_cmd_ready),
      .dqt_probe_rsp_valid(dqt_probe_rsp_valid),
      .dqp_dly_req_valid(dqp_dly_req_valid),
      .dqp_dly_req_op(dqp_dly_req_op),
      .dqp_dly_req_rank(dqp_dly_req_rank),
      .dqp_dly_req_group(dqp_dly_req_group),
      .dqp_dly_req_mask(dqp_dly_req_mask),
      .dqp_dly_req_codes(dqp_dly_req_codes),
      .dqt_probe_dly_ready(dqt_probe_dly_ready),
      .dqt_probe_dly_rsp(dqt_probe_dly_rsp),
      .dqp_pat_start(dqp_pat_start),
      .dqp_pat_pair(dqp_pat_pair),
      .dqp_pat_fixed(dqp_pat_fixed),
      .dqp_pat_mode(dqp_pat_mode),
      .dqp_pat_seed(dqp_pat_seed),
      .dqp_pat_trials(dqp_pat_trials),
      .dqp_pat_beats(dqp_pat_beats),
      .dqp_pat_lanes(dqp_pat_lanes),
      .dqp_pat_lane_en(dqp_pat_lane_en),
      .dqp_pat_fix_pattern(dqp_pat_fix_pattern),
      .dqp_pat_fix_invert(dqp_pat_fix_invert),
      .gen_valid(gen_valid),
      .dqp_gen_ready(dqp_gen_ready),
      .gen_data(gen_data),
      .res_valid(res_valid),
      .res_count(res_count),
      .res_all_count(res_all_count)
  );

  pgw_edge u_edge (
      .clk(clk),
      .rst_n(rst_n),
      .edge_start(edge_start),
      .edge_abort(edge_abort),
      .edge_lane_en(edge_lane_en),
      .edge_seed(edge_seed),
      .edge_coarse(edge_coarse),
      .edge_hyst(edge_hyst),
      .edge_thresh(edge_thresh),
      .edge_bound(edge_bound),
      .edge_busy(edge_busy),
      .prb_req_valid(edge_prb_req_valid),
      .prb_req_ready(ref_prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .prb_rsp_valid(prb_rsp_valid),
      .prb_rsp_count(prb_rsp_count),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status)
  );

  pgw_pat #(
      .FIFO_DEPTH(16)
  ) u_pat (
      .clk(clk),
      .rst_n(rst_n),
      .pat_start(owner_is_dqt ? dqp_pat_start : cbt_pat_start),
      .pat_clear(owner_is_dqt ? dqt_probe_stop : cbt_pat_clear),
      .pat_mode(owner_is_dqt ? dqp_pat_mode : cbt_pat_mode),
      .pat_seed(owner_is_dqt ? dqp_pat_seed : cbt_pat_seed),
      .pat_trials(owner_is_dqt ? dqp_pat_trials : cbt_pat_trials),
      .pat_beats(owner_is_dqt ? dqp_pat_beats : cbt_pat_beats),
      .pat_lanes(owner_is_dqt ? dqp_pat_lanes : cbt_pat_lanes),
      .pat_lane_en(owner_is_dqt ? dqp_pat_lane_en : cbt_pat_lane_en),
      .gen_valid(gen_valid),
      .gen_ready(owner_is_dqt ? dqp_gen_ready : cbt_gen_ready),
      .gen_data(gen_data),
      .cmp_valid(owner_is_dqt ? dfi_rd_trial_valid : cbt_cmp_valid),
      .cmp_data(owner_is_dqt ? dfi_rd_trial_data : cbt_cmp_data),
      .res_valid(res_valid),
      .res_count(res_count),
      .res_all_count(res_all_count),
      .pat_pair(owner_is_dqt & dqp_pat_pair),
      .pat_fixed(owner_is_dqt & dqp_pat_fixed),
      .pat_fix_pattern(dqp_pat_fix_pattern),
      .pat_fix_invert(dqp_pat_fix_invert)
  );

  // Gather the VREF commits of the owner that issued the command
  wire dly_commit_ca = seq_commit_ca | cbt_commit_ca;
  wire dly_commit_dq = seq_commit_dq | dqp_commit_dq;
  wire seq_commit = seq_commit_ca | seq_commit_dq;
  wire dly_commit_rank = seq_commit ? seq_commit_rank :
      (cbt_commit_ca ? cbt_commit_rank : dqp_commit_rank);
  wire [PGW_VCODE_W-1:0] dly_commit_code = seq_commit ? seq_commit_code :
      (cbt_commit_ca ? cbt_commit_code : dqp_commit_code);

  pgw_dly #(
      .NUM_RANK(NUM_RANK)
  ) u_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dfi_window_open(dfi_window_open),
      .csr_default_code(csr_default_code),
      .csr_step_limit(csr_step_limit),
      .csr_vref_ca_boot(csr_vref_ca_boot),
      .csr_vref_dq_boot(csr_vref_dq_boot),
      .csr_hvref_boot(csr_hvref_boot),
      .dly_fsp(seq_step_sp),
      .dly_dev_reset(!phy_dfi_reset_n),
      .dly_commit_ca(dly_commit_ca),
      .dly_commit_dq(dly_commit_dq),
      .dly_commit_rank(dly_commit_rank),
      .dly_commit_code(dly_commit_code),
      .dly_req_valid(dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .dly_req_op(dly_req_op),
      .dly_req_rank(dly_req_rank),
      .dly_req_group(dly_req_group),
      .dly_req_mask(dly_req_mask),
      .dly_req_codes(dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .dly_rsp_at_target(dly_rsp_at_target),
      .dly_rd_rank(seq_dly_rd_rank),
      .dly_rd_slot(seq_dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .dly_ca_code(phy_ca_code),
      .dly_cs_code(phy_cs_code),
      .dly_wdqs_code(phy_wdqs_code),
      .dly_gate_code(phy_gate_code),
      .dly_gate_coarse(phy_gate_coarse),
      .dly_trk_code(phy_trk_code),
      .dly_rdq_code(phy_rdq_code),
      .dly_wdq_code(phy_wdq_code),
      .dly_hvref_code(phy_hvref_code),
      .dly_vref_ca(dly_vref_ca),
      .dly_vref_dq(dly_vref_dq),
      .dly_taps_per_ck(trk_taps_per_ck),
      .dly_rsp_sat(dly_rsp_sat)
  );

  pgw_trk #(
      .NUM_RANK(NUM_RANK)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_trk_en(csr_trk_en),
      .csr_trk_bursts(csr_trk_bursts),
      .csr_trk_bound(csr_trk_bound),
      .csr_trk_dist(csr_trk_dist),
      .csr_trk_period(csr_trk_period),
      .csr_trk_gain(csr_trk_gain),
      .csr_trk_mr4_low(csr_trk_mr4_low),
      .csr_trk_mr4_high(csr_trk_mr4_high),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_gate_en(seq_gate_en),
      .seq_step_abort(seq_step_abort & owner_is_trk),
      .seq_step_kill(seq_step_kill & owner_is_trk),
      .trk_done(trk_done),
      .trk_ok(trk_ok),
      .trk_err(trk_err),
      .trk_busy(trk_busy),
      .trk_upd_due(trk_upd_due),
      .trk_upd_len(trk_upd_len),
      .dfi_upd_go(dfi_upd_go),
      .trk_upd_done(trk_upd_done),
      .trk_eng(trk_eng),
      .mc_dfi_init_start(mc_dfi_init_start),
      .dfi_own_state(dfi_own_state),
      .trk_cmd_valid(trk_cmd_valid),
      .cmd_ready(cmd_ready & owner_is_trk),
      .trk_cmd_op(trk_cmd_op),
      .trk_cmd_rank(trk_cmd_rank),
      .trk_cmd_addr(trk_cmd_addr),
      .trk_cmd_data(trk_cmd_data),
      .trk_cmd_ca(trk_cmd_ca),
      .trk_cmd_wait_idx(trk_cmd_wait_idx),
      .rsp_valid(rsp_valid & owner_is_trk),
      .rsp_data(rsp_data),
      .trk_dly_req_valid(trk_dly_req_valid),
      .dly_req_ready(dly_req_ready & owner_is_trk),
      .trk_dly_req_op(trk_dly_req_op),
      .trk_dly_req_rank(trk_dly_req_rank),
      .trk_dly_req_group(trk_dly_req_group),
      .trk_dly_req_mask(trk_dly_req_mask),
      .trk_dly_req_codes(trk_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid & owner_is_trk),
      .dly_rsp_at_target(dly_rsp_at_target),
      .dly_rsp_sat(dly_rsp_sat),
      .trk_taps_per_ck(trk_taps_per_ck),
      .dly_gate_code(phy_gate_code),
      .dly_gate_coarse(phy_gate_coarse),
      .dly_trk_code(phy_trk_code),
      .phy_trk_dqs(phy_trk_dqs),
      .phy_trk_valid(phy_trk_valid),
      .trk_tracked(trk_tracked),
      .trk_retrain(trk_retrain),
      .trk_sat(trk_sat),
      .trk_bound(trk_bound),
      .trk_rem_due(trk_rem_due),
      .trk_mr4(trk_mr4),
      .trk_full_count(trk_full_count),
      .trk_rem_count(trk_rem_count),
      .trk_evt_retrain(trk_evt_retrain),
      .trk_reacq_far(trk_reacq_far)
  );

endmodule
