// Command bus training step control

module pgw_cbt (
    clk,
    rst_n,
    csr_table,
    csr_cbt_row_first,
    csr_cbt_row_last,
    csr_cbt_seed,
    csr_cbt_cs_pattern,
    csr_vref_ca_start,
    csr_vref_ca_step,
    csr_vref_ca_boot,
    csr_trials,
    csr_thresh,
    csr_coarse,
    csr_hyst,
    csr_bound,
    csr_pat_mode,
    csr_pat_seed,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_step_abort,
    seq_step_kill,
    cbt_done,
    cbt_ok,
    cbt_err,
    cbt_busy,
    cbt_edge_info,
    cbt_record,
    cbt_cmd_valid,
    cmd_ready,
    cbt_cmd_op,
    cbt_cmd_rank,
    cbt_cmd_addr,
    cbt_cmd_data,
    cbt_cmd_ca,
    cbt_cmd_wait_idx,
    rsp_valid,
    rsp_data,
    phy_dq_sample,
    cbt_dly_req_valid,
    dly_req_ready,
    cbt_dly_req_op,
    cbt_dly_req_rank,
    cbt_dly_req_group,
    cbt_dly_req_mask,
    cbt_dly_req_codes,
    dly_rsp_valid,
    dly_vref_ca,
    cbt_edge_start,
    cbt_edge_abort,
    cbt_edge_lane_en,
    cbt_edge_seed,
    cbt_edge_coarse,
    cbt_edge_hyst,
    cbt_edge_thresh,
    cbt_edge_bound,
    edge_busy,
    prb_req_valid,
    cbt_prb_req_ready,
    prb_req_mask,
    prb_req_codes,
    cbt_prb_rsp_valid,
    cbt_prb_rsp_count,
    edge_done,
    edge_left,
    edge_right,
    edge_centre,
    edge_status,
    cbt_pat_start,
    cbt_pat_clear,
    cbt_pat_mode,
    cbt_pat_seed,
    cbt_pat_trials,
    cbt_pat_beats,
    cbt_pat_lanes,
    cbt_pat_lane_en,
    gen_valid,
    cbt_gen_ready,
    gen_data,
    cbt_cmp_valid,
    cbt_cmp_data,
    res_valid,
    res_count,
    res_all_count,
    cbt_eye_row_we,
    cbt_eye_row_addr,
    cbt_eye_row_data,
    cbt_eye_row_clear,
    cbt_eye_req,
    cbt_eye_trials,
    cbt_eye_cancel,
    eye_row_lock,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_max,
    eye_res_no_eye,
    cbt_dq_oe,
    cbt_dq,
    cbt_dqs,
    cbt_commit_ca,
    cbt_commit_rank,
    cbt_commit_code,
    clk_sp,
    csr_retry,
    cbt_borrowed,
    cbt_retry,
    cbt_sw_ask,
    cbt_sw_sp,
    cbt_sw_wait,
    cbt_final_codes,
    ref_due,
    ref_urgent,
    cbt_ref_hold
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_cbt.vh"

  localparam integer RECORD_W = 9 * 16;
  localparam integer FB_LANES_W = PGW_CA_W * PGW_LANE_IDX_W;
  localparam integer FINAL_CA_W = PGW_CA_W * PGW_TAP_W;
  localparam integer FINAL_W = FINAL_CA_W + PGW_TAP_W + PGW_VCODE_W;

  input wire clk;
  input wire rst_n;

  // Configuration, sampled at step start
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [PGW_VROW_W-1:0] csr_cbt_row_first;
  input wire [PGW_VROW_W-1:0] csr_cbt_row_last;
  input wire [PGW_TAP_W-1:0] csr_cbt_seed;
  input wire [PGW_CA_W-1:0] csr_cbt_cs_pattern;
  input wire [PGW_VCODE_W-1:0] csr_vref_ca_start;
  input wire [1:0] csr_vref_ca_step;
  input wire [PGW_VCODE_W-1:0] csr_vref_ca_boot;
  input wire [PGW_CNT_W-1:0] csr_trials;
  input wire [PGW_CNT_W-1:0] csr_thresh;
  input wire [3:0] csr_coarse;
  input wire [2:0] csr_hyst;
  input wire [7:0] csr_bound;
  input wire [1:0] csr_pat_mode;
  input wire [22:0] csr_pat_seed;

  // Step control
  input wire seq_step_start;
  input wire [PGW_STEP_W-1:0] seq_step_id;
  input wire seq_step_rank;
  input wire seq_step_sp;
  input wire seq_step_abort;
  input wire seq_step_kill;
  output wire cbt_done;
  output wire cbt_ok;
  output wire [PGW_ERR_W-1:0] cbt_err;
  output wire cbt_busy;
  output wire [31:0] cbt_edge_info;
  output wire [RECORD_W-1:0] cbt_record;

  // Command port
  output wire cbt_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_OP_W-1:0] cbt_cmd_op;
  output wire cbt_cmd_rank;
  output wire [5:0] cbt_cmd_addr;
  output wire [7:0] cbt_cmd_data;
  output wire [PGW_CA_W-1:0] cbt_cmd_ca;
  output wire [PGW_TIDX_W-1:0] cbt_cmd_wait_idx;
  input wire rsp_valid;
  input wire [15:0] rsp_data;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;

  // Delay register port
  output wire cbt_dly_req_valid;
  input wire dly_req_ready;
  output wire [2:0] cbt_dly_req_op;
  output wire cbt_dly_req_rank;
  output wire [PGW_GRP_W-1:0] cbt_dly_req_group;
  output wire [PGW_LANES-1:0] cbt_dly_req_mask;
  output wire [PGW_LANE_CODES_W-1:0] cbt_dly_req_codes;
  input wire dly_rsp_valid;
  input wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_ca;

  // Edge search
  output wire cbt_edge_start;
  output wire cbt_edge_abort;
  output wire [PGW_LANES-1:0] cbt_edge_lane_en;
  output wire [PGW_LANE_CODES_W-1:0] cbt_edge_seed;
  output wire [3:0] cbt_edge_coarse;
  output wire [2:0] cbt_edge_hyst;
  output wire [PGW_CNT_W-1:0] cbt_edge_thresh;
  output wire [7:0] cbt_edge_bound;
  input wire edge_busy;
  input wire prb_req_valid;
  output wire cbt_prb_req_ready;
  input wire [PGW_LANES-1:0] prb_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] prb_req_codes;
  output wire cbt_prb_rsp_valid;
  output wire [PGW_LANE_CNT_W-1:0] cbt_prb_rsp_count;
  input wire edge_done;
  input wire [PGW_LANE_CODES_W-1:0] edge_left;
  input wire [PGW_LANE_CODES_W-1:0] edge_right;
  input wire [PGW_LANE_CODES_W-1:0] edge_centre;
  input wire [PGW_LANE_STAT_W-1:0] edge_status;

  // Pattern generator
  output wire cbt_pat_start;
  output wire cbt_pat_clear;
  output wire [1:0] cbt_pat_mode;
  output wire [22:0] cbt_pat_seed;
  output wire [PGW_CNT_W-1:0] cbt_pat_trials;
  output wire [3:0] cbt_pat_beats;
  output wire [4:0] cbt_pat_lanes;
  output wire [PGW_LANES-1:0] cbt_pat_lane_en;
  input wire gen_valid;
  output wire cbt_gen_ready;
  input wire [PGW_BEATS*PGW_LANES-1:0] gen_data;
  output wire cbt_cmp_valid;
  output wire [PGW_BEATS*PGW_LANES-1:0] cbt_cmp_data;
  input wire res_valid;
  input wire [PGW_LANE_CNT_W-1:0] res_count;
  input wire [PGW_CNT_W-1:0] res_all_count;

  // Eye engine
  output wire cbt_eye_row_we;
  output wire [PGW_VROW_W-1:0] cbt_eye_row_addr;
  output wire [15:0] cbt_eye_row_data;
  output wire cbt_eye_row_clear;
  output wire cbt_eye_req;
  output wire [PGW_CNT_W-1:0] cbt_eye_trials;
  output wire cbt_eye_cancel;
  input wire eye_row_lock;
  input wire eye_done;
  input wire [PGW_VROW_W-1:0] eye_res_row;
  input wire [PGW_TAP_W-1:0] eye_res_col;
  input wire [3:0] eye_res_max;
  input wire eye_res_no_eye;

  // Training sideband
  output wire [PGW_DQ_W-1:0] cbt_dq_oe;
  output wire [PGW_DQ_W-1:0] cbt_dq;
  output wire [PGW_BYTES-1:0] cbt_dqs;

  // Chosen VREF(CA) row committed, in the issue clock of its strobe or field write
  output wire cbt_commit_ca;
  output wire cbt_commit_rank;
  output wire [PGW_VCODE_W-1:0] cbt_commit_code;

  // Set-point clock and barriers
  input wire clk_sp;
  input wire [3:0] csr_retry;
  output wire cbt_borrowed;
  output wire cbt_retry;
  output wire cbt_sw_ask;
  output wire cbt_sw_sp;
  output wire cbt_sw_wait;
  output wire [FINAL_W-1:0] cbt_final_codes;

  // Refresh in a warm start
  input wire ref_due;
  input wire ref_urgent;
  output wire cbt_ref_hold;

  localparam integer FIELD_W = 8;
  localparam [3:0] CA_BEATS = 4'd1;
  localparam [4:0] CA_LANES = PGW_CA_W[4:0];
  localparam integer FIELD_TOP_INT = FIELD_W - 1;
  localparam [PGW_FD_WID_W-1:0] FIELD_TOP = FIELD_TOP_INT[PGW_FD_WID_W-1:0];
  localparam integer IDX_CBT_DESC = PGW_TBL_FIELD + {28'd0, PGW_F_CBT};
  localparam integer IDX_VREF_DESC = PGW_TBL_FIELD + {28'd0, PGW_F_VREF_CA};
  localparam integer CBT_DESC_LSB = IDX_CBT_DESC * PGW_TBL_W;
  localparam integer IDX_FSP_DESC = PGW_TBL_FIELD + {28'd0, PGW_F_FSP_WR};
  localparam integer FSP_DESC_LSB = IDX_FSP_DESC * PGW_TBL_W;
  localparam integer IDX_FSP_BASE0 = PGW_TBL_FIELD_BASE_SP0 + {28'd0, PGW_F_FSP_WR};
  localparam integer IDX_FSP_BASE1 = PGW_TBL_FIELD_BASE_SP1 + {28'd0, PGW_F_FSP_WR};
  localparam integer VREF_DESC_LSB = IDX_VREF_DESC * PGW_TBL_W;
  localparam integer IDX_CBT_BASE0 = PGW_TBL_FIELD_BASE_SP0 + {28'd0, PGW_F_CBT};
  localparam integer IDX_CBT_BASE1 = PGW_TBL_FIELD_BASE_SP1 + {28'd0, PGW_F_CBT};
  localparam integer IDX_VREF_BASE0 = PGW_TBL_FIELD_BASE_SP0 + {28'd0, PGW_F_VREF_CA};
  localparam integer IDX_VREF_BASE1 = PGW_TBL_FIELD_BASE_SP1 + {28'd0, PGW_F_VREF_CA};
  localparam integer VREF_BITS = PGW_VCODE_W;
  localparam integer VREF_LANES_W = VREF_BITS * PGW_LANE_IDX_W;

  // Build the MRW data of a field write
  function automatic [FIELD_W-1:0] field_data;
    input [PGW_FD_OFS_W-1:0] lowest;
    input [PGW_FD_WID_W-1:0] width_m1;
    input [FIELD_W-1:0] base;
    input [FIELD_W-1:0] value;
    reg [FIELD_W-1:0] mask;
    begin
      mask = ({FIELD_W{1'b1}} >> (FIELD_TOP - width_m1)) << lowest;
      field_data = (base & ~mask) | ((value << lowest) & mask);
    end
  endfunction

  integer i;

  // Sampled configuration
  reg rank_q;
  reg [PGW_TAP_W-1:0] seed_q;
  reg [PGW_CA_W-1:0] cs_pattern_q;
  reg [PGW_VROW_W-1:0] row_first_q;
  reg [PGW_VROW_W-1:0] row_last_q;
  reg [PGW_VCODE_W-1:0] vref_start_q;
  reg [1:0] vref_step_q;
  reg [PGW_VCODE_W-1:0] vref_boot_q;
  reg [PGW_CNT_W-1:0] trials_q;
  reg [PGW_CNT_W-1:0] thresh_q;
  reg [3:0] coarse_q;
  reg [2:0] hyst_q;
  reg [7:0] bound_q;
  reg [1:0] pat_mode_q;
  reg [22:0] pat_seed_q;
  reg [PGW_VCODE_W-1:0] saved_vref_q;
  reg [FB_LANES_W-1:0] fb_lanes_q;
  reg [VREF_LANES_W-1:0] vref_lanes_q;
  reg [PGW_LANE_IDX_W-1:0] mode_lane_q;
  reg strobe_byte_q;
  reg [PGW_FD_MA_W-1:0] cbt_ma_q;
  reg [PGW_FD_OFS_W-1:0] cbt_lowest_q;
  reg [PGW_FD_WID_W-1:0] cbt_width_q;
  reg [FIELD_W-1:0] cbt_base_q;
  reg [PGW_FD_MA_W-1:0] vref_ma_q;
  reg [PGW_FD_OFS_W-1:0] vref_lowest_q;
  reg [PGW_FD_WID_W-1:0] vref_width_q;
  reg [FIELD_W-1:0] vref_base_q;
  reg borrowed_q;
  reg home_sp_q;
  reg target_sp_q;
  reg fsp_apart_q;
  reg [PGW_FD_MA_W-1:0] fsp_ma_q;
  reg [FIELD_W-1:0] fsp_data_q;
  reg [3:0] retry_limit_q;

  // Step sequence
  wire step_start;
  wire kill_now;
  wire abort_now;
  wire sweep_stop;
  wire [PGW_CBT_STATE_W-1:0] step_state;
  wire step_act;
  wire step_cleanup;
  wire step_leave;
  wire step_rearm;
  wire step_vref_long;
  wire [PGW_VCODE_W-1:0] step_vref_value;
  wire [1:0] step_mode_level;
  wire sweep_start;
  wire vload_done;
  wire sweep_prime;
  wire prb_block;
  wire step_sw_want;
  wire step_retry;
  wire step_done;
  wire step_ok;
  wire [PGW_ERR_W-1:0] step_err;

  // Searches and sweep
  wire sweep_busy;
  wire sweep_done;
  wire [PGW_ERR_W-1:0] sweep_err;
  wire sweep_vload_req;
  wire [PGW_VCODE_W-1:0] sweep_vload_code;
  wire [PGW_VCODE_W-1:0] sweep_vref_code;
  wire sweep_vload_pick;
  wire step_load_pick;
  wire sweep_cmd_valid;
  wire [PGW_CA_W-1:0] sweep_cmd_ca;
  wire sweep_dly_valid;
  wire [2:0] sweep_dly_op;
  wire [PGW_GRP_W-1:0] sweep_dly_group;
  wire [PGW_LANES-1:0] sweep_dly_mask;
  wire [PGW_LANE_CODES_W-1:0] sweep_dly_codes;
  wire [PGW_CA_W-1:0] sweep_cmp_ca;
  wire [FINAL_CA_W-1:0] sweep_final_ca;
  wire [PGW_TAP_W-1:0] sweep_cs_code;
  wire sweep_cmd_ready;
  wire sweep_dly_ready;
  wire sweep_prime_done;

  // Port and device state
  wire cmd_idle;
  wire dly_idle;
  wire entered;
  wire cke_low;
  wire vref_dirty;

  // Pick the rank's current VREF(CA) mirror
  wire [PGW_VCODE_W-1:0] vref_now;
  generate
    if (NUM_RANK > 1) begin : g_vref_rank
      wire [PGW_VCODE_W-1:0] vref_rank0 = dly_vref_ca[0+:PGW_VCODE_W];
      wire [PGW_VCODE_W-1:0] vref_rank1 = dly_vref_ca[PGW_VCODE_W+:PGW_VCODE_W];
      assign vref_now = seq_step_rank ? vref_rank1 : vref_rank0;
    end else begin : g_vref_one
      assign vref_now = dly_vref_ca[0+:PGW_VCODE_W];
    end
  endgenerate

  // Sample the configuration and the table at the start
  wire [PGW_FD_MA_W-1:0] cbt_ma = csr_table[CBT_DESC_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] cbt_lowest = csr_table[CBT_DESC_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] cbt_width = csr_table[CBT_DESC_LSB+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [PGW_FD_MA_W-1:0] vref_ma = csr_table[VREF_DESC_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] vref_lowest = csr_table[VREF_DESC_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] vref_width = csr_table[VREF_DESC_LSB+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [FIELD_W-1:0] cbt_base_sp0 = csr_table[IDX_CBT_BASE0*PGW_TBL_W+:FIELD_W];
  wire [FIELD_W-1:0] cbt_base_sp1 = csr_table[IDX_CBT_BASE1*PGW_TBL_W+:FIELD_W];
  wire [FIELD_W-1:0] vref_base_sp0 = csr_table[IDX_VREF_BASE0*PGW_TBL_W+:FIELD_W];
  wire [FIELD_W-1:0] vref_base_sp1 = csr_table[IDX_VREF_BASE1*PGW_TBL_W+:FIELD_W];
  wire [PGW_LANE_IDX_W-1:0] mode_lane = csr_table[PGW_TBL_LANE_CBT_MODE*PGW_TBL_W+:PGW_LANE_IDX_W];
  wire strobe_byte = csr_table[PGW_TBL_LANE_VREF_STROBE*PGW_TBL_W];

  // Fold FSP-WR into the CBT writes, based on the clock's set point
  wire [PGW_FD_MA_W-1:0] fsp_ma = csr_table[FSP_DESC_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] fsp_lowest = csr_table[FSP_DESC_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] fsp_width = csr_table[FSP_DESC_LSB+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [FIELD_W-1:0] fsp_base_sp0 = csr_table[IDX_FSP_BASE0*PGW_TBL_W+:FIELD_W];
  wire [FIELD_W-1:0] fsp_base_sp1 = csr_table[IDX_FSP_BASE1*PGW_TBL_W+:FIELD_W];
  wire fsp_shared = (fsp_ma == cbt_ma);
  wire [FIELD_W-1:0] fsp_value = {{(FIELD_W - 1) {1'b0}}, seq_step_sp};
  wire [FIELD_W-1:0] cbt_base_clock = clk_sp ? cbt_base_sp1 : cbt_base_sp0;
  wire [FIELD_W-1:0] fsp_base_clock = clk_sp ? fsp_base_sp1 : fsp_base_sp0;
  wire [FIELD_W-1:0] cbt_base_fsp = field_data(fsp_lowest, fsp_width, cbt_base_clock, fsp_value);
  wire [FIELD_W-1:0] fsp_alone = field_data(fsp_lowest, fsp_width, fsp_base_clock, fsp_value);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= 1'b0;
      seed_q <= {PGW_TAP_W{1'b0}};
      cs_pattern_q <= {PGW_CA_W{1'b0}};
      row_first_q <= {PGW_VROW_W{1'b0}};
      row_last_q <= {PGW_VROW_W{1'b0}};
      vref_start_q <= {PGW_VCODE_W{1'b0}};
      vref_step_q <= 2'd0;
      vref_boot_q <= {PGW_VCODE_W{1'b0}};
      trials_q <= {PGW_CNT_W{1'b0}};
      thresh_q <= {PGW_CNT_W{1'b0}};
      coarse_q <= 4'd0;
      hyst_q <= 3'd0;
      bound_q <= 8'd0;
      pat_mode_q <= 2'd0;
      pat_seed_q <= 23'd0;
      saved_vref_q <= {PGW_VCODE_W{1'b0}};
      fb_lanes_q <= {FB_LANES_W{1'b0}};
      mode_lane_q <= {PGW_LANE_IDX_W{1'b0}};
      strobe_byte_q <= 1'b0;
      cbt_ma_q <= {PGW_FD_MA_W{1'b0}};
      cbt_lowest_q <= {PGW_FD_OFS_W{1'b0}};
      cbt_width_q <= {PGW_FD_WID_W{1'b0}};
      cbt_base_q <= {FIELD_W{1'b0}};
      vref_ma_q <= {PGW_FD_MA_W{1'b0}};
      vref_lowest_q <= {PGW_FD_OFS_W{1'b0}};
      vref_width_q <= {PGW_FD_WID_W{1'b0}};
      vref_base_q <= {FIELD_W{1'b0}};
      borrowed_q <= 1'b0;
      home_sp_q <= 1'b0;
      target_sp_q <= 1'b0;
      fsp_apart_q <= 1'b0;
      fsp_ma_q <= {PGW_FD_MA_W{1'b0}};
      fsp_data_q <= {FIELD_W{1'b0}};
      retry_limit_q <= 4'd0;
      vref_lanes_q <= {VREF_LANES_W{1'b0}};
    end else if (step_start) begin
      rank_q <= (NUM_RANK > 1) ? seq_step_rank : 1'b0;
      seed_q <= csr_cbt_seed;
      cs_pattern_q <= csr_cbt_cs_pattern;
      row_first_q <= csr_cbt_row_first;
      row_last_q <= csr_cbt_row_last;
      vref_start_q <= csr_vref_ca_start;
      vref_step_q <= csr_vref_ca_step;
      vref_boot_q <= csr_vref_ca_boot;
      trials_q <= csr_trials;
      thresh_q <= csr_thresh;
      coarse_q <= csr_coarse;
      hyst_q <= csr_hyst;
      bound_q <= csr_bound;
      pat_mode_q <= csr_pat_mode;
      pat_seed_q <= csr_pat_seed;
      saved_vref_q <= vref_now;
      mode_lane_q <= mode_lane;
      strobe_byte_q <= strobe_byte;
      cbt_ma_q <= cbt_ma;
      cbt_lowest_q <= cbt_lowest;
      cbt_width_q <= cbt_width;
      cbt_base_q <= fsp_shared ? cbt_base_fsp : cbt_base_clock;
      borrowed_q <= (seq_step_sp != clk_sp);
      home_sp_q <= clk_sp;
      target_sp_q <= seq_step_sp;
      fsp_apart_q <= !fsp_shared;
      fsp_ma_q <= fsp_ma;
      fsp_data_q <= fsp_alone;
      retry_limit_q <= csr_retry;
      vref_ma_q <= vref_ma;
      vref_lowest_q <= vref_lowest;
      vref_width_q <= vref_width;
      vref_base_q <= seq_step_sp ? vref_base_sp1 : vref_base_sp0;
      for (i = 0; i < PGW_CA_W; i = i + 1) begin
        fb_lanes_q[i*PGW_LANE_IDX_W+:PGW_LANE_IDX_W] <=
            csr_table[(PGW_TBL_LANE_CAFB+i)*PGW_TBL_W+:PGW_LANE_IDX_W];
      end
      for (i = 0; i < VREF_BITS; i = i + 1) begin
        vref_lanes_q[i*PGW_LANE_IDX_W+:PGW_LANE_IDX_W] <=
            csr_table[(PGW_TBL_LANE_VREF+i)*PGW_TBL_W+:PGW_LANE_IDX_W];
      end
    end
  end

  // Field write data
  wire [FIELD_W-1:0] cbt_on_data = field_data(
      cbt_lowest_q, cbt_width_q, cbt_base_q, {{(FIELD_W - 1) {1'b0}}, 1'b1}
  );
  wire [FIELD_W-1:0] cbt_off_data = field_data(
      cbt_lowest_q, cbt_width_q, cbt_base_q, {FIELD_W{1'b0}}
  );
  wire [PGW_VCODE_W-1:0] exit_vref = (step_cleanup || step_leave) ? saved_vref_q : sweep_vref_code;
  wire [FIELD_W-1:0] exit_vref_data = field_data(
      vref_lowest_q, vref_width_q, vref_base_q, {1'b0, exit_vref}
  );
  wire [FIELD_W-1:0] saved_vref_data = field_data(
      vref_lowest_q, vref_width_q, vref_base_q, {1'b0, saved_vref_q}
  );

  // Hold back the next probe request while CBT is left
  wire sweep_prb_ready;
  assign cbt_prb_req_ready = sweep_prb_ready && !prb_block;

  // Entry, exit, cleanup and leaves for refresh
  pgw_cbt_mode #(
      .NUM_RANK(NUM_RANK)
  ) u_mode (
      .clk(clk),
      .rst_n(rst_n),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .clk_sp(clk_sp),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .cfg_borrowed(borrowed_q),
      .cfg_home_sp(home_sp_q),
      .cfg_target_sp(target_sp_q),
      .cfg_fsp_apart(fsp_apart_q),
      .cfg_saved_vref(saved_vref_q),
      .cfg_vref_boot(vref_boot_q),
      .cfg_retry_limit(retry_limit_q),
      .issue_cmd_idle(cmd_idle),
      .issue_dly_idle(dly_idle),
      .issue_entered(entered),
      .issue_cke_low(cke_low),
      .issue_vref_dirty(vref_dirty),
      .sweep_busy(sweep_busy),
      .sweep_done(sweep_done),
      .sweep_err(sweep_err),
      .sweep_vload_req(sweep_vload_req),
      .sweep_vload_code(sweep_vload_code),
      .sweep_vload_pick(sweep_vload_pick),
      .sweep_prime_done(sweep_prime_done),
      .sweep_prb_ready(sweep_prb_ready),
      .sweep_eye_req(cbt_eye_req),
      .prb_req_valid(prb_req_valid),
      .eye_done(eye_done),
      .mode_start(step_start),
      .mode_kill(kill_now),
      .mode_abort(abort_now),
      .mode_stop(sweep_stop),
      .mode_state(step_state),
      .mode_act(step_act),
      .mode_cleanup(step_cleanup),
      .mode_leave(step_leave),
      .mode_rearm(step_rearm),
      .mode_vref_long(step_vref_long),
      .mode_vref_value(step_vref_value),
      .mode_load_pick(step_load_pick),
      .mode_level(step_mode_level),
      .mode_sweep_start(sweep_start),
      .mode_vload_done(vload_done),
      .mode_prime(sweep_prime),
      .mode_prb_block(prb_block),
      .mode_sw_want(step_sw_want),
      .mode_retry(step_retry),
      .mode_done(step_done),
      .mode_ok(step_ok),
      .mode_err(step_err)
  );

  // Commands, code requests and lanes of each state
  pgw_cbt_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .step_start(step_start),
      .seq_step_kill(seq_step_kill),
      .step_kill(kill_now),
      .step_abort(abort_now),
      .step_state(step_state),
      .step_act(step_act),
      .step_cleanup(step_cleanup),
      .step_leave(step_leave),
      .step_rearm(step_rearm),
      .step_vref_long(step_vref_long),
      .step_vref_value(step_vref_value),
      .step_load_pick(step_load_pick),
      .step_mode_level(step_mode_level),
      .cfg_rank(rank_q),
      .cfg_cbt_ma(cbt_ma_q),
      .cfg_vref_ma(vref_ma_q),
      .cfg_fsp_ma(fsp_ma_q),
      .cfg_fsp_data(fsp_data_q),
      .cfg_cbt_on_data(cbt_on_data),
      .cfg_cbt_off_data(cbt_off_data),
      .cfg_exit_vref_data(exit_vref_data),
      .cfg_saved_vref_data(saved_vref_data),
      .cfg_mode_lane(mode_lane_q),
      .cfg_vref_lanes(vref_lanes_q),
      .cfg_strobe_byte(strobe_byte_q),
      .sweep_busy(sweep_busy),
      .sweep_cmd_valid(sweep_cmd_valid),
      .sweep_dly_valid(sweep_dly_valid),
      .sweep_dly_op(sweep_dly_op),
      .sweep_dly_group(sweep_dly_group),
      .sweep_dly_mask(sweep_dly_mask),
      .sweep_dly_codes(sweep_dly_codes),
      .issue_sweep_cmd_ready(sweep_cmd_ready),
      .issue_sweep_dly_ready(sweep_dly_ready),
      .issue_cmd_idle(cmd_idle),
      .issue_dly_idle(dly_idle),
      .issue_entered(entered),
      .issue_cke_low(cke_low),
      .issue_vref_dirty(vref_dirty),
      .issue_cmd_valid(cbt_cmd_valid),
      .cmd_ready(cmd_ready),
      .issue_cmd_op(cbt_cmd_op),
      .issue_cmd_rank(cbt_cmd_rank),
      .issue_cmd_addr(cbt_cmd_addr),
      .issue_cmd_data(cbt_cmd_data),
      .issue_cmd_wait_idx(cbt_cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .issue_dly_req_valid(cbt_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .issue_dly_req_op(cbt_dly_req_op),
      .issue_dly_req_rank(cbt_dly_req_rank),
      .issue_dly_req_group(cbt_dly_req_group),
      .issue_dly_req_mask(cbt_dly_req_mask),
      .issue_dly_req_codes(cbt_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .issue_dq_oe(cbt_dq_oe),
      .issue_dq(cbt_dq),
      .issue_dqs(cbt_dqs),
      .issue_commit(cbt_commit_ca)
  );

  pgw_cbt_sweep u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_trials(trials_q),
      .cfg_seed(seed_q),
      .cfg_cs_pattern(cs_pattern_q),
      .cfg_row_first(row_first_q),
      .cfg_row_last(row_last_q),
      .cfg_vref_start(vref_start_q),
      .cfg_vref_step(vref_step_q),
      .cfg_fb_lanes(fb_lanes_q),
      .sweep_start(sweep_start),
      .sweep_stop(sweep_stop),
      .sweep_prime(sweep_prime),
      .sweep_prime_done(sweep_prime_done),
      .sweep_busy(sweep_busy),
      .sweep_done(sweep_done),
      .sweep_err(sweep_err),
      .sweep_vload_req(sweep_vload_req),
      .sweep_vload_code(sweep_vload_code),
      .sweep_vload_pick(sweep_vload_pick),
      .vload_done(vload_done),
      .sweep_vref_code(sweep_vref_code),
      .sweep_record(cbt_record),
      .sweep_edge_info(cbt_edge_info),
      .sweep_cmd_valid(sweep_cmd_valid),
      .cmd_ready(sweep_cmd_ready),
      .sweep_cmd_ca(sweep_cmd_ca),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .phy_dq_sample(phy_dq_sample),
      .sweep_dly_valid(sweep_dly_valid),
      .dly_req_ready(sweep_dly_ready),
      .sweep_dly_op(sweep_dly_op),
      .sweep_dly_group(sweep_dly_group),
      .sweep_dly_mask(sweep_dly_mask),
      .sweep_dly_codes(sweep_dly_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .sweep_edge_start(cbt_edge_start),
      .sweep_edge_abort(cbt_edge_abort),
      .sweep_edge_lane_en(cbt_edge_lane_en),
      .sweep_edge_seed(cbt_edge_seed),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid && !prb_block),
      .sweep_prb_req_ready(sweep_prb_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .sweep_prb_rsp_valid(cbt_prb_rsp_valid),
      .sweep_prb_rsp_count(cbt_prb_rsp_count),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status),
      .sweep_pat_start(cbt_pat_start),
      .sweep_pat_clear(cbt_pat_clear),
      .gen_valid(gen_valid),
      .sweep_gen_ready(cbt_gen_ready),
      .gen_data(gen_data),
      .sweep_cmp_valid(cbt_cmp_valid),
      .sweep_cmp_ca(sweep_cmp_ca),
      .res_valid(res_valid),
      .res_count(res_count),
      .res_all_count(res_all_count),
      .sweep_eye_row_we(cbt_eye_row_we),
      .sweep_eye_row_addr(cbt_eye_row_addr),
      .sweep_eye_row_data(cbt_eye_row_data),
      .sweep_eye_row_clear(cbt_eye_row_clear),
      .sweep_eye_req(cbt_eye_req),
      .sweep_eye_trials(cbt_eye_trials),
      .sweep_eye_cancel(cbt_eye_cancel),
      .eye_row_lock(eye_row_lock),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_max(eye_res_max),
      .eye_res_no_eye(eye_res_no_eye),
      .sweep_final_ca(sweep_final_ca),
      .sweep_cs_code(sweep_cs_code)
  );

  // Step outputs
  assign cbt_done = step_done;
  assign cbt_ok = step_ok;
  assign cbt_err = step_err;
  assign cbt_busy = (step_state != PGW_CBT_S_IDLE);

  // CA of the CBT pulses
  assign cbt_cmd_ca = sweep_cmd_ca;

  // Let the arbiter refresh only while CBT has been left
  assign cbt_ref_hold = (step_state != PGW_CBT_S_REF_HOLD);

  // Edge search configuration
  assign cbt_edge_coarse = coarse_q;
  assign cbt_edge_hyst = hyst_q;
  assign cbt_edge_thresh = thresh_q;
  assign cbt_edge_bound = bound_q;

  // Pattern configuration
  assign cbt_pat_mode = pat_mode_q;
  assign cbt_pat_seed = pat_seed_q;
  assign cbt_pat_trials = trials_q;
  assign cbt_pat_beats = CA_BEATS;
  assign cbt_pat_lanes = CA_LANES;
  assign cbt_pat_lane_en = {{(PGW_LANES - PGW_CA_W) {1'b0}}, {PGW_CA_W{1'b1}}};
  assign cbt_cmp_data = {{(PGW_BEATS * PGW_LANES - PGW_CA_W) {1'b0}}, sweep_cmp_ca};

  // Barrier outputs
  assign cbt_borrowed = borrowed_q && (step_state != PGW_CBT_S_IDLE);
  assign cbt_retry = step_retry;
  assign cbt_sw_ask = (step_state == PGW_CBT_S_SW_WAIT) && (clk_sp != step_sw_want);
  assign cbt_sw_sp = step_sw_want;
  assign cbt_sw_wait = (step_state == PGW_CBT_S_SW_WAIT);

  // Final codes of the last sweep, for the write-back after a borrowed step
  assign cbt_final_codes = {sweep_vref_code, sweep_cs_code, sweep_final_ca};
  assign cbt_commit_rank = rank_q;
  assign cbt_commit_code = sweep_vref_code;

endmodule
