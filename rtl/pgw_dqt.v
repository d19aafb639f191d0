// DQ and DBI training

module pgw_dqt (
    clk,
    rst_n,
    csr_table,
    csr_trials,
    csr_thresh,
    csr_coarse,
    csr_hyst,
    csr_bound,
    csr_rdq_cfg,
    csr_rvref_cfg,
    csr_wvref_cfg,
    csr_hvref_map,
    csr_vref_dq_map,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_step_abort,
    seq_step_kill,
    dqt_done,
    dqt_ok,
    dqt_err,
    dqt_busy,
    dqt_cmd_valid,
    cmd_ready,
    dqt_cmd_op,
    dqt_cmd_rank,
    dqt_cmd_addr,
    dqt_cmd_data,
    dqt_cmd_ca,
    dqt_cmd_wait_idx,
    rsp_valid,
    dqt_dly_req_valid,
    dly_req_ready,
    dqt_dly_req_op,
    dqt_dly_req_rank,
    dqt_dly_req_group,
    dqt_dly_req_mask,
    dqt_dly_req_codes,
    dly_rsp_valid,
    dly_rdq_code,
    dly_wdq_code,
    dly_vref_dq,
    dqt_edge_start,
    dqt_edge_abort,
    dqt_edge_lane_en,
    dqt_edge_seed,
    dqt_edge_coarse,
    dqt_edge_hyst,
    dqt_edge_thresh,
    dqt_edge_bound,
    edge_busy,
    prb_req_valid,
    dqt_prb_req_ready,
    prb_req_mask,
    prb_req_codes,
    dqt_prb_rsp_valid,
    dqt_prb_rsp_count,
    edge_done,
    edge_left,
    edge_right,
    edge_centre,
    edge_status,
    dqt_eye_row_we,
    dqt_eye_row_addr,
    dqt_eye_row_data,
    dqt_eye_row_clear,
    dqt_eye_req,
    dqt_eye_trials,
    dqt_eye_cancel,
    eye_row_lock,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_no_eye,
    ref_hold,
    dqt_probe_gap,
    dqt_probe_valid,
    dqp_ready,
    dqt_probe_kind,
    dqt_probe_rank,
    dqt_probe_sp,
    dqt_probe_vcode,
    dqt_probe_mask,
    dqt_probe_codes,
    dqt_probe_stop,
    dqt_probe_commit,
    dqp_busy,
    dqp_rsp_valid,
    dqp_rsp_count,
    dqp_rsp_all,
    dqp_cmd_valid,
    dqp_cmd_op,
    dqp_cmd_rank,
    dqp_cmd_addr,
    dqp_cmd_data,
    dqp_cmd_ca,
    dqp_cmd_wait_idx,
    dqt_probe_cmd_ready,
    dqt_probe_rsp_valid,
    dqp_dly_req_valid,
    dqp_dly_req_op,
    dqp_dly_req_rank,
    dqp_dly_req_group,
    dqp_dly_req_mask,
    dqp_dly_req_codes,
    dqt_probe_dly_ready,
    dqt_probe_dly_rsp
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"

  localparam integer FIELD_W = 8;
  localparam integer PEND_W = 4;
  localparam integer RDQ_FIELDS = 4;
  localparam integer FIELD_IDX_W = 2;
  localparam integer FIELD_TOP_INT = FIELD_W - 1;
  localparam [PGW_FD_WID_W-1:0] FIELD_TOP = FIELD_TOP_INT[PGW_FD_WID_W-1:0];
  localparam integer RANK_CODES_W = PGW_LANE_CODES_W;
  localparam integer VMAP_W = PGW_VCODE_W + 3;
  localparam [PGW_LANES-1:0] LANE0 = {{(PGW_LANES - 1) {1'b0}}, 1'b1};
  localparam [PGW_LANES-1:0] ALL_LANES = {PGW_LANES{1'b1}};
  localparam [FIELD_IDX_W-1:0] FIELD_LAST = 2'd3;

  // Sweep modes
  localparam [1:0] MODE_DESKEW = 2'd0;
  localparam [1:0] MODE_SWEEP = 2'd1;
  localparam [1:0] MODE_RECENTRE = 2'd2;

  // Probe kind of a VREF(DQ) load
  localparam [1:0] KIND_DVREF = 2'd3;

  input wire clk;
  input wire rst_n;

  // Configuration, sampled at step start. The unit reads only its own entries.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PGW_APB_DATA_W-1:0] csr_rdq_cfg;
  input wire [PGW_VC_W-1:0] csr_rvref_cfg;
  input wire [PGW_VC_W-1:0] csr_wvref_cfg;
  input wire [PGW_CNT_W-1:0] csr_trials;
  input wire [PGW_CNT_W-1:0] csr_thresh;
  input wire [3:0] csr_coarse;
  input wire [2:0] csr_hyst;
  input wire [7:0] csr_bound;
  input wire [VMAP_W-1:0] csr_hvref_map;
  input wire [VMAP_W-1:0] csr_vref_dq_map;

  // Step control
  input wire seq_step_start;
  input wire [PGW_STEP_W-1:0] seq_step_id;
  input wire seq_step_rank;
  input wire seq_step_sp;
  input wire seq_step_abort;
  input wire seq_step_kill;
  output wire dqt_done;
  output wire dqt_ok;
  output wire [PGW_ERR_W-1:0] dqt_err;
  output wire dqt_busy;

  // Command port
  output wire dqt_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_OP_W-1:0] dqt_cmd_op;
  output wire dqt_cmd_rank;
  output wire [5:0] dqt_cmd_addr;
  output wire [7:0] dqt_cmd_data;
  output wire [PGW_CA_W-1:0] dqt_cmd_ca;
  output wire [PGW_TIDX_W-1:0] dqt_cmd_wait_idx;
  input wire rsp_valid;

  // Delay register port
  output wire dqt_dly_req_valid;
  input wire dly_req_ready;
  output wire [2:0] dqt_dly_req_op;
  output wire dqt_dly_req_rank;
  output wire [PGW_GRP_W-1:0] dqt_dly_req_group;
  output wire [PGW_LANES-1:0] dqt_dly_req_mask;
  output wire [PGW_LANE_CODES_W-1:0] dqt_dly_req_codes;
  input wire dly_rsp_valid;
  input wire [NUM_RANK*RANK_CODES_W-1:0] dly_rdq_code;
  input wire [NUM_RANK*RANK_CODES_W-1:0] dly_wdq_code;
  input wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_dq;

  // Edge search
  output wire dqt_edge_start;
  output wire dqt_edge_abort;
  output wire [PGW_LANES-1:0] dqt_edge_lane_en;
  output wire [PGW_LANE_CODES_W-1:0] dqt_edge_seed;
  output wire [3:0] dqt_edge_coarse;
  output wire [2:0] dqt_edge_hyst;
  output wire [PGW_CNT_W-1:0] dqt_edge_thresh;
  output wire [7:0] dqt_edge_bound;
  input wire edge_busy;
  input wire prb_req_valid;
  output wire dqt_prb_req_ready;
  input wire [PGW_LANES-1:0] prb_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] prb_req_codes;
  output wire dqt_prb_rsp_valid;
  output wire [PGW_LANE_CNT_W-1:0] dqt_prb_rsp_count;
  input wire edge_done;
  input wire [PGW_LANE_CODES_W-1:0] edge_left;
  input wire [PGW_LANE_CODES_W-1:0] edge_right;
  input wire [PGW_LANE_CODES_W-1:0] edge_centre;
  input wire [PGW_LANE_STAT_W-1:0] edge_status;

  // Eye engine
  output wire dqt_eye_row_we;
  output wire [PGW_VROW_W-1:0] dqt_eye_row_addr;
  output wire [15:0] dqt_eye_row_data;
  output wire dqt_eye_row_clear;
  output wire dqt_eye_req;
  output wire [PGW_CNT_W-1:0] dqt_eye_trials;
  output wire dqt_eye_cancel;
  input wire eye_row_lock;
  input wire eye_done;
  input wire [PGW_VROW_W-1:0] eye_res_row;
  input wire [PGW_TAP_W-1:0] eye_res_col;
  input wire eye_res_no_eye;

  // Refresh between probes
  input wire ref_hold;
  output wire dqt_probe_gap;

  // Probe unit requests and answers
  output wire dqt_probe_valid;
  input wire dqp_ready;
  output wire [1:0] dqt_probe_kind;
  output wire dqt_probe_rank;
  output wire dqt_probe_sp;
  output wire [PGW_VCODE_W-1:0] dqt_probe_vcode;
  output wire [PGW_LANES-1:0] dqt_probe_mask;
  output wire [PGW_LANE_CODES_W-1:0] dqt_probe_codes;
  output wire dqt_probe_stop;
  output wire dqt_probe_commit;
  input wire dqp_busy;
  input wire dqp_rsp_valid;
  input wire [PGW_LANE_CNT_W-1:0] dqp_rsp_count;
  input wire [PGW_CNT_W-1:0] dqp_rsp_all;

  // Probe unit commands and code writes, passed through while it is busy
  input wire dqp_cmd_valid;
  input wire [PGW_OP_W-1:0] dqp_cmd_op;
  input wire dqp_cmd_rank;
  input wire [5:0] dqp_cmd_addr;
  input wire [7:0] dqp_cmd_data;
  input wire [PGW_CA_W-1:0] dqp_cmd_ca;
  input wire [PGW_TIDX_W-1:0] dqp_cmd_wait_idx;
  output wire dqt_probe_cmd_ready;
  output wire dqt_probe_rsp_valid;
  input wire dqp_dly_req_valid;
  input wire [2:0] dqp_dly_req_op;
  input wire dqp_dly_req_rank;
  input wire [PGW_GRP_W-1:0] dqp_dly_req_group;
  input wire [PGW_LANES-1:0] dqp_dly_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] dqp_dly_req_codes;
  output wire dqt_probe_dly_ready;
  output wire dqt_probe_dly_rsp;

  // Step states
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_SNAP = 4'd1;
  localparam [STATE_W-1:0] S_PATTERN = 4'd2;
  localparam [STATE_W-1:0] S_SWEEP_GO = 4'd3;
  localparam [STATE_W-1:0] S_SWEEP = 4'd4;
  localparam [STATE_W-1:0] S_FIN_CODES = 4'd5;
  localparam [STATE_W-1:0] S_FIN_MIRROR = 4'd6;
  localparam [STATE_W-1:0] S_FIN_APPLY = 4'd7;
  localparam [STATE_W-1:0] S_DRAIN = 4'd8;
  localparam [STATE_W-1:0] S_CLEAN_VREF = 4'd9;
  localparam [STATE_W-1:0] S_CLEAN_RESTORE = 4'd10;
  localparam [STATE_W-1:0] S_FINISH = 4'd11;
  localparam [STATE_W-1:0] S_KILL_DRAIN = 4'd12;

  // Own probe request states
  localparam [1:0] O_IDLE = 2'd0;
  localparam [1:0] O_PRESENT = 2'd1;
  localparam [1:0] O_WAIT = 2'd2;
  localparam [1:0] O_DRAIN = 2'd3;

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

  integer f;

  // Sampled configuration
  reg rank_q;
  reg sp_q;
  reg write_q;
  reg vsweep_q;
  reg pattern_q;
  reg [1:0] mode_q;
  reg [PGW_CNT_W-1:0] trials_q;
  reg [PGW_CNT_W-1:0] thresh_q;
  reg [3:0] coarse_q;
  reg [2:0] hyst_q;
  reg [7:0] bound_q;
  reg [PGW_TAP_W-1:0] seed_q;
  reg [PGW_VROW_W-1:0] row_first_q;
  reg [PGW_VROW_W-1:0] row_last_q;
  reg [PGW_VCODE_W-1:0] vref_start_q;
  reg [1:0] vref_step_q;
  reg [RANK_CODES_W-1:0] deskew_q;
  reg [PGW_VCODE_W-1:0] saved_vref_q;
  reg [RDQ_FIELDS*PGW_FD_MA_W-1:0] field_ma_q;
  reg [RDQ_FIELDS*FIELD_W-1:0] field_data_q;

  // Step state
  reg [STATE_W-1:0] state_q;
  reg act_q;
  reg cleanup_q;
  reg done_q;
  reg ok_q;
  reg [PGW_ERR_W-1:0] err_q;
  reg [FIELD_IDX_W-1:0] field_q;
  reg sweep_start_q;
  reg sweep_stop_q;
  reg vref_moved_q;
  reg [PGW_TAP_W-1:0] kept_col_q;
  reg kept_valid_q;

  // Command port
  reg cmd_valid_q;
  reg [5:0] cmd_addr_q;
  reg [7:0] cmd_data_q;
  reg [PEND_W-1:0] pending_q;

  // Delay register port
  reg dly_valid_q;
  reg dly_wait_q;
  reg [2:0] dly_op_q;
  reg [PGW_GRP_W-1:0] dly_group_q;
  reg [PGW_LANES-1:0] dly_mask_q;
  reg [PGW_LANE_CODES_W-1:0] dly_codes_q;

  // Own probe request of the cleanup
  reg [1:0] own_q;

  // Sweep engine
  wire sweep_busy;
  wire sweep_done;
  wire [PGW_ERR_W-1:0] sweep_err;
  wire [PGW_LANE_CODES_W-1:0] sweep_final;
  wire [PGW_VCODE_W-1:0] sweep_vref_code;
  wire [PGW_TAP_W-1:0] sweep_column;
  wire sweep_probe_valid;
  wire [1:0] sweep_probe_kind;
  wire [PGW_VCODE_W-1:0] sweep_probe_vcode;
  wire [PGW_LANES-1:0] sweep_probe_mask;
  wire [PGW_LANE_CODES_W-1:0] sweep_probe_codes;
  wire sweep_probe_stop;
  wire sweep_probe_open;
  wire sweep_probe_row;

  wire is_dqt_step = (seq_step_id == PGW_STEP_RDQ) || (seq_step_id == PGW_STEP_RVREF) ||
      (seq_step_id == PGW_STEP_WDQ) || (seq_step_id == PGW_STEP_WVREF);
  wire step_start = seq_step_start && (state_q == S_IDLE) && is_dqt_step;
  wire kill_now = seq_step_kill && (state_q != S_IDLE) && (state_q != S_KILL_DRAIN);
  wire abort_now = seq_step_abort && !cleanup_q && (state_q != S_IDLE) && (state_q != S_FINISH) &&
      (state_q != S_KILL_DRAIN);

  // Own port handshakes, which never overlap a probe
  wire ctl_cmd_hs = cmd_valid_q && cmd_ready && !dqp_busy;
  wire ctl_dly_hs = dly_valid_q && dly_req_ready && !dqp_busy;
  wire ctl_rsp = rsp_valid && !dqp_busy;
  wire cmd_idle = !cmd_valid_q && (pending_q == {PEND_W{1'b0}});
  wire dly_idle = !dly_valid_q && !dly_wait_q;
  wire own_open = (own_q != O_IDLE);
  wire drained = cmd_idle && dly_idle && !sweep_busy && !own_open && !dqp_busy && !edge_busy;

  // Pick the rank's codes and field entries at the start
  wire [RANK_CODES_W-1:0] rdq_rank;
  wire [RANK_CODES_W-1:0] wdq_rank;
  wire [PGW_VCODE_W-1:0] vref_dq_rank;
  generate
    if (NUM_RANK > 1) begin : g_rank_pick
      assign rdq_rank = seq_step_rank ? dly_rdq_code[RANK_CODES_W+:RANK_CODES_W] :
          dly_rdq_code[0+:RANK_CODES_W];
      assign wdq_rank = seq_step_rank ? dly_wdq_code[RANK_CODES_W+:RANK_CODES_W] :
          dly_wdq_code[0+:RANK_CODES_W];
      assign vref_dq_rank = seq_step_rank ? dly_vref_dq[PGW_VCODE_W+:PGW_VCODE_W] :
          dly_vref_dq[0+:PGW_VCODE_W];
    end else begin : g_rank_one
      assign rdq_rank = dly_rdq_code[0+:RANK_CODES_W];
      assign wdq_rank = dly_wdq_code[0+:RANK_CODES_W];
      assign vref_dq_rank = dly_vref_dq[0+:PGW_VCODE_W];
    end
  endgenerate

  reg [RDQ_FIELDS*PGW_FD_MA_W-1:0] field_ma;
  reg [RDQ_FIELDS*FIELD_W-1:0] field_value;
  // Only the address, position and width of a descriptor are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PGW_TBL_W-1:0] desc;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FIELD_W-1:0] field_base;
  integer desc_idx;
  integer base_idx;
  always @(*) begin
    field_ma = {(RDQ_FIELDS * PGW_FD_MA_W) {1'b0}};
    field_value = {(RDQ_FIELDS * FIELD_W) {1'b0}};
    for (f = 0; f < RDQ_FIELDS; f = f + 1) begin
      desc_idx = PGW_TBL_FIELD + {28'd0, PGW_F_RDQ_PAT0} + f;
      base_idx = (seq_step_sp ? PGW_TBL_FIELD_BASE_SP1 : PGW_TBL_FIELD_BASE_SP0) +
          {28'd0, PGW_F_RDQ_PAT0} + f;
      desc = csr_table[desc_idx*PGW_TBL_W+:PGW_TBL_W];
      field_base = csr_table[base_idx*PGW_TBL_W+:FIELD_W];
      field_ma[f*PGW_FD_MA_W+:PGW_FD_MA_W] = desc[PGW_FD_MA_LSB+:PGW_FD_MA_W];
      field_value[f*FIELD_W+:FIELD_W] = field_data(
        desc[PGW_FD_OFS_LSB+:PGW_FD_OFS_W],
        desc[PGW_FD_WID_LSB+:PGW_FD_WID_W],
        field_base,
        csr_rdq_cfg[f*FIELD_W+:FIELD_W]
      );
    end
  end

  // Sample the configuration at the start
  wire start_write = (seq_step_id == PGW_STEP_WDQ) || (seq_step_id == PGW_STEP_WVREF);
  wire start_vsweep = (seq_step_id == PGW_STEP_RVREF) || (seq_step_id == PGW_STEP_WVREF);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PGW_VC_W-1:0] start_vcfg = start_write ? csr_wvref_cfg : csr_rvref_cfg;
  wire [VMAP_W-1:0] start_vmap = start_write ? csr_vref_dq_map : csr_hvref_map;
  /* verilator lint_on UNUSEDSIGNAL */
  wire start_rank = (NUM_RANK > 1) ? seq_step_rank : 1'b0;
  reg [1:0] start_mode;
  always @(*) begin
    if (!start_vsweep) begin
      start_mode = MODE_DESKEW;
    end else if (!start_write && start_rank) begin
      start_mode = MODE_RECENTRE;
    end else begin
      start_mode = MODE_SWEEP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= 1'b0;
      sp_q <= 1'b0;
      write_q <= 1'b0;
      vsweep_q <= 1'b0;
      pattern_q <= 1'b0;
      mode_q <= MODE_DESKEW;
      trials_q <= {PGW_CNT_W{1'b0}};
      thresh_q <= {PGW_CNT_W{1'b0}};
      coarse_q <= 4'd0;
      hyst_q <= 3'd0;
      bound_q <= 8'd0;
      seed_q <= {PGW_TAP_W{1'b0}};
      row_first_q <= {PGW_VROW_W{1'b0}};
      row_last_q <= {PGW_VROW_W{1'b0}};
      vref_start_q <= {PGW_VCODE_W{1'b0}};
      vref_step_q <= 2'd0;
      deskew_q <= {RANK_CODES_W{1'b0}};
      saved_vref_q <= {PGW_VCODE_W{1'b0}};
      field_ma_q <= {(RDQ_FIELDS * PGW_FD_MA_W) {1'b0}};
      field_data_q <= {(RDQ_FIELDS * FIELD_W) {1'b0}};
    end else if (step_start) begin
      rank_q <= start_rank;
      sp_q <= seq_step_sp;
      write_q <= start_write;
      vsweep_q <= start_vsweep;
      pattern_q <= !start_write;
      mode_q <= start_mode;
      trials_q <= csr_trials;
      thresh_q <= csr_thresh;
      coarse_q <= csr_coarse;
      hyst_q <= csr_hyst;
      bound_q <= csr_bound;
      seed_q <= start_vcfg[PGW_VC_SEED_LSB+:PGW_TAP_W];
      row_first_q <= start_vcfg[PGW_VC_ROW_FIRST_LSB+:PGW_VROW_W];
      row_last_q <= start_vcfg[PGW_VC_ROW_LAST_LSB+:PGW_VROW_W];
      vref_start_q <= start_vmap[PGW_VM_START_LSB+:PGW_VCODE_W];
      vref_step_q <= start_vmap[PGW_VM_STEP_LSB+:PGW_VM_STEP_W];
      deskew_q <= start_write ? wdq_rank : rdq_rank;
      saved_vref_q <= vref_dq_rank;
      field_ma_q <= field_ma;
      field_data_q <= field_value;
    end
  end

  // Count own responses in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {PEND_W{1'b0}};
    end else if (ctl_cmd_hs && !ctl_rsp) begin
      pending_q <= pending_q + 1'b1;
    end else if (!ctl_cmd_hs && ctl_rsp && (pending_q != {PEND_W{1'b0}})) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  // Wait for the delay unit's response to an own request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_wait_q <= 1'b0;
    end else begin
      dly_wait_q <= (dly_wait_q || ctl_dly_hs) && !(dly_rsp_valid && !dqp_busy);
    end
  end

  // Mark a VREF(DQ) load once the probe unit takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vref_moved_q <= 1'b0;
    end else if (step_start) begin
      vref_moved_q <= 1'b0;
    end else if (sweep_probe_valid && dqp_ready && (sweep_probe_kind == KIND_DVREF)) begin
      vref_moved_q <= 1'b1;
    end
  end

  // Load the saved VREF(DQ) back through the probe unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= O_IDLE;
    end else begin
      case (own_q)
        O_IDLE: begin
          if ((state_q == S_CLEAN_VREF) && !act_q && !ref_hold) begin
            own_q <= O_PRESENT;
          end
        end
        O_PRESENT: begin
          if (dqp_ready) begin
            own_q <= O_WAIT;
          end
        end
        O_WAIT: begin
          if (dqp_rsp_valid) begin
            own_q <= O_DRAIN;
          end
        end
        default: begin
          if (!dqp_busy) begin
            own_q <= O_IDLE;
          end
        end
      endcase
    end
  end

  // Keep the column that rank 0 chose in the host read VREF sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_col_q   <= 7'd64;
      kept_valid_q <= 1'b0;
    end else if (sweep_done && (sweep_err == PGW_ERR_NONE) && (mode_q == MODE_SWEEP) &&
                 !write_q && (state_q == S_SWEEP)) begin
      kept_col_q   <= sweep_column;
      kept_valid_q <= 1'b1;
    end
  end

  // Step sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      act_q <= 1'b0;
      cleanup_q <= 1'b0;
      done_q <= 1'b0;
      ok_q <= 1'b0;
      err_q <= PGW_ERR_NONE;
      field_q <= {FIELD_IDX_W{1'b0}};
      sweep_start_q <= 1'b0;
      sweep_stop_q <= 1'b0;
      cmd_valid_q <= 1'b0;
      cmd_addr_q <= 6'd0;
      cmd_data_q <= 8'd0;
      dly_valid_q <= 1'b0;
      dly_op_q <= PGW_DLY_SNAPSHOT;
      dly_group_q <= PGW_GRP_RDQ;
      dly_mask_q <= {PGW_LANES{1'b0}};
      dly_codes_q <= {PGW_LANE_CODES_W{1'b0}};
    end else begin
      done_q <= 1'b0;
      sweep_start_q <= 1'b0;
      sweep_stop_q <= 1'b0;
      if (ctl_cmd_hs) begin
        cmd_valid_q <= 1'b0;
      end
      if (ctl_dly_hs) begin
        dly_valid_q <= 1'b0;
      end

      if (kill_now) begin
        // Start nothing new and let the requests in flight finish
        sweep_stop_q <= 1'b1;
        state_q <= S_KILL_DRAIN;
      end else if (abort_now) begin
        sweep_stop_q <= 1'b1;
        cleanup_q <= 1'b1;
        err_q <= PGW_ERR_ABORTED;
        state_q <= S_DRAIN;
      end else begin
        case (state_q)
          S_IDLE: begin
            if (step_start) begin
              state_q <= S_SNAP;
              act_q <= 1'b0;
              cleanup_q <= 1'b0;
              ok_q <= 1'b0;
              err_q <= PGW_ERR_NONE;
            end
          end

          // Snapshot the codes
          S_SNAP: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_SNAPSHOT;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              field_q <= {FIELD_IDX_W{1'b0}};
              state_q <= pattern_q ? S_PATTERN : S_SWEEP_GO;
            end
          end

          // Load MR32, MR40, MR15 and MR20 for read DQ calibration
          S_PATTERN: begin
            if (!act_q) begin
              if (!ref_hold) begin
                cmd_valid_q <= 1'b1;
                cmd_addr_q <= field_ma_q[field_q*PGW_FD_MA_W+:PGW_FD_MA_W];
                cmd_data_q <= field_data_q[field_q*FIELD_W+:FIELD_W];
                act_q <= 1'b1;
              end
            end else if (cmd_idle) begin
              act_q   <= 1'b0;
              field_q <= field_q + 1'b1;
              if (field_q == FIELD_LAST) begin
                state_q <= S_SWEEP_GO;
              end
            end
          end

          S_SWEEP_GO: begin
            sweep_start_q <= 1'b1;
            state_q <= S_SWEEP;
          end

          S_SWEEP: begin
            if (sweep_done) begin
              if (sweep_err != PGW_ERR_NONE) begin
                err_q <= sweep_err;
                cleanup_q <= 1'b1;
                state_q <= S_DRAIN;
              end else begin
                state_q <= S_FIN_CODES;
              end
            end
          end

          // Write the trained codes, the VREF(DQ) mirror, and apply them
          S_FIN_CODES: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= write_q ? PGW_GRP_WDQ : PGW_GRP_RDQ;
              dly_mask_q <= ALL_LANES;
              dly_codes_q <= sweep_final;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= (write_q && vsweep_q) ? S_FIN_MIRROR : S_FIN_APPLY;
            end
          end

          S_FIN_MIRROR: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_VREF_DQ;
              dly_mask_q <= LANE0;
              dly_codes_q <= {PGW_LANES{sweep_vref_code}};
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_FIN_APPLY;
            end
          end

          S_FIN_APPLY: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_APPLY;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_FINISH;
            end
          end

          // Let every request and probe in flight finish
          S_DRAIN: begin
            if (drained) begin
              act_q   <= 1'b0;
              state_q <= vref_moved_q ? S_CLEAN_VREF : S_CLEAN_RESTORE;
            end
          end

          S_CLEAN_VREF: begin
            if (!act_q) begin
              act_q <= (own_q == O_PRESENT);
            end else if (!own_open) begin
              act_q   <= 1'b0;
              state_q <= S_CLEAN_RESTORE;
            end
          end

          S_CLEAN_RESTORE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_RESTORE;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q   <= 1'b0;
              state_q <= S_FINISH;
            end
          end

          // End a killed step without reporting
          S_KILL_DRAIN: begin
            if (drained) begin
              state_q <= S_IDLE;
            end
          end

          S_FINISH: begin
            done_q  <= 1'b1;
            ok_q    <= !cleanup_q;
            state_q <= S_IDLE;
          end

          default: begin
            state_q <= S_IDLE;
            act_q   <= 1'b0;
          end
        endcase
      end
    end
  end

  pgw_dqt_sweep u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_write(write_q),
      .cfg_trials(trials_q),
      .cfg_seed(seed_q),
      .cfg_row_first(row_first_q),
      .cfg_row_last(row_last_q),
      .cfg_vref_start(vref_start_q),
      .cfg_vref_step(vref_step_q),
      .cfg_deskew(deskew_q),
      .cfg_column(kept_valid_q ? kept_col_q : 7'd64),
      .sweep_start(sweep_start_q),
      .sweep_mode(mode_q),
      .sweep_stop(sweep_stop_q),
      .sweep_busy(sweep_busy),
      .sweep_done(sweep_done),
      .sweep_err(sweep_err),
      .sweep_final(sweep_final),
      .sweep_vref_code(sweep_vref_code),
      .sweep_column(sweep_column),
      .ref_hold(ref_hold),
      .sweep_edge_start(dqt_edge_start),
      .sweep_edge_abort(dqt_edge_abort),
      .sweep_edge_lane_en(dqt_edge_lane_en),
      .sweep_edge_seed(dqt_edge_seed),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid),
      .sweep_prb_req_ready(dqt_prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .sweep_prb_rsp_valid(dqt_prb_rsp_valid),
      .sweep_prb_rsp_count(dqt_prb_rsp_count),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status),
      .sweep_probe_valid(sweep_probe_valid),
      .dqp_ready(dqp_ready && !own_open),
      .sweep_probe_kind(sweep_probe_kind),
      .sweep_probe_vcode(sweep_probe_vcode),
      .sweep_probe_mask(sweep_probe_mask),
      .sweep_probe_codes(sweep_probe_codes),
      .sweep_probe_stop(sweep_probe_stop),
      .sweep_probe_open(sweep_probe_open),
      .sweep_probe_row(sweep_probe_row),
      .dqp_busy(dqp_busy),
      .dqp_rsp_valid(dqp_rsp_valid && !own_open),
      .dqp_rsp_count(dqp_rsp_count),
      .dqp_rsp_all(dqp_rsp_all),
      .sweep_eye_row_we(dqt_eye_row_we),
      .sweep_eye_row_addr(dqt_eye_row_addr),
      .sweep_eye_row_data(dqt_eye_row_data),
      .sweep_eye_row_clear(dqt_eye_row_clear),
      .sweep_eye_req(dqt_eye_req),
      .sweep_eye_trials(dqt_eye_trials),
      .sweep_eye_cancel(dqt_eye_cancel),
      .eye_row_lock(eye_row_lock),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_no_eye(eye_res_no_eye)
  );

  // Step outputs
  assign dqt_done = done_q;
  assign dqt_ok = ok_q;
  assign dqt_err = err_q;
  assign dqt_busy = (state_q != S_IDLE);

  // Edge search configuration
  assign dqt_edge_coarse = coarse_q;
  assign dqt_edge_hyst = hyst_q;
  assign dqt_edge_thresh = thresh_q;
  assign dqt_edge_bound = bound_q;

  // Probe requests, the sweep's or the cleanup's own
  wire own_present = (own_q == O_PRESENT);
  assign dqt_probe_valid = sweep_probe_valid || own_present;
  assign dqt_probe_kind = own_present ? KIND_DVREF : sweep_probe_kind;
  assign dqt_probe_rank = rank_q;
  assign dqt_probe_sp = sp_q;
  assign dqt_probe_vcode = own_present ? saved_vref_q : sweep_probe_vcode;
  assign dqt_probe_mask = own_present ? {PGW_LANES{1'b0}} : sweep_probe_mask;
  assign dqt_probe_codes = own_present ? {PGW_LANE_CODES_W{1'b0}} : sweep_probe_codes;
  assign dqt_probe_stop = sweep_probe_stop;
  assign dqt_probe_commit = own_present || !sweep_probe_row;
  assign dqt_probe_gap = !sweep_probe_open && !own_open && !dqp_busy && !cmd_valid_q &&
      (pending_q == {PEND_W{1'b0}});

  // Command port, the probe unit's while it is busy
  assign dqt_cmd_valid = dqp_busy ? dqp_cmd_valid : cmd_valid_q;
  assign dqt_cmd_op = dqp_busy ? dqp_cmd_op : PGW_OP_MRW;
  assign dqt_cmd_rank = dqp_busy ? dqp_cmd_rank : rank_q;
  assign dqt_cmd_addr = dqp_busy ? dqp_cmd_addr : cmd_addr_q;
  assign dqt_cmd_data = dqp_busy ? dqp_cmd_data : cmd_data_q;
  assign dqt_cmd_ca = dqp_busy ? dqp_cmd_ca : {PGW_CA_W{1'b0}};
  assign dqt_cmd_wait_idx = dqp_busy ? dqp_cmd_wait_idx : PGW_T_NONE;
  assign dqt_probe_cmd_ready = cmd_ready && dqp_busy;
  assign dqt_probe_rsp_valid = rsp_valid && dqp_busy;

  // Delay register port, the probe unit's while it is busy
  assign dqt_dly_req_valid = dqp_busy ? dqp_dly_req_valid : dly_valid_q;
  assign dqt_dly_req_op = dqp_busy ? dqp_dly_req_op : dly_op_q;
  assign dqt_dly_req_rank = dqp_busy ? dqp_dly_req_rank : rank_q;
  assign dqt_dly_req_group = dqp_busy ? dqp_dly_req_group : dly_group_q;
  assign dqt_dly_req_mask = dqp_busy ? dqp_dly_req_mask : dly_mask_q;
  assign dqt_dly_req_codes = dqp_busy ? dqp_dly_req_codes : dly_codes_q;
  assign dqt_probe_dly_ready = dly_req_ready && dqp_busy;
  assign dqt_probe_dly_rsp = dly_rsp_valid && dqp_busy;

endmodule
