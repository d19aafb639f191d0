// Drift tracking

module pgw_trk (
    clk,
    rst_n,
    csr_table,
    csr_trk_en,
    csr_trk_bursts,
    csr_trk_bound,
    csr_trk_dist,
    csr_trk_period,
    csr_trk_gain,
    csr_trk_mr4_low,
    csr_trk_mr4_high,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_gate_en,
    seq_step_abort,
    seq_step_kill,
    trk_done,
    trk_ok,
    trk_err,
    trk_busy,
    trk_upd_due,
    trk_upd_len,
    dfi_upd_go,
    trk_upd_done,
    trk_eng,
    mc_dfi_init_start,
    dfi_own_state,
    trk_cmd_valid,
    cmd_ready,
    trk_cmd_op,
    trk_cmd_rank,
    trk_cmd_addr,
    trk_cmd_data,
    trk_cmd_ca,
    trk_cmd_wait_idx,
    rsp_valid,
    rsp_data,
    trk_dly_req_valid,
    dly_req_ready,
    trk_dly_req_op,
    trk_dly_req_rank,
    trk_dly_req_group,
    trk_dly_req_mask,
    trk_dly_req_codes,
    dly_rsp_valid,
    dly_rsp_at_target,
    dly_rsp_sat,
    trk_taps_per_ck,
    dly_gate_code,
    dly_gate_coarse,
    dly_trk_code,
    phy_trk_dqs,
    phy_trk_valid,
    trk_tracked,
    trk_retrain,
    trk_sat,
    trk_bound,
    trk_rem_due,
    trk_mr4,
    trk_full_count,
    trk_rem_count,
    trk_evt_retrain,
    trk_reacq_far
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  // Local sizes
  localparam integer TIMING_BUS_W = PGW_TIMING_ENTRIES * PGW_TBL_W;
  localparam integer COUNT_W = 16;
  localparam integer PERIOD_W = 16;
  localparam integer LEN_W = 8;
  localparam integer OFFSET_W = 8;
  localparam integer MOVE_W = 2;
  localparam integer FIELD_W = 8;
  localparam integer WIN_W = 8;
  localparam integer PROBE_W = 8;
  localparam integer BYTE_CODES_W = PGW_BYTES * PGW_TAP_W;
  localparam integer KEEP_W = PGW_COARSE_W + 2 * PGW_TAP_W;
  localparam integer RANK_KEEP_W = PGW_BYTES * KEEP_W;
  localparam integer BYTE_MOVES_W = PGW_BYTES * MOVE_W;
  localparam integer LAST_RANK_I = NUM_RANK - 1;

  // Per-rank state is sized for two ranks, so that a rank index never passes
  // the end of a vector in the build with one rank
  localparam integer RANK_SLOTS = 2;
  localparam [0:0] LAST_RANK = LAST_RANK_I[0:0];
  localparam [1:0] RANKS = NUM_RANK[1:0];
  localparam [LEN_W-1:0] LEN_REMAINDER = 12;

  // A byte that holds its position
  localparam [MOVE_W-1:0] MOVE_NONE = 2'b00;

  // Command lists
  localparam integer LIST_W = 2;
  localparam [LIST_W-1:0] LIST_WINDOW = 2'd0;
  localparam [LIST_W-1:0] LIST_OSC = 2'd1;
  localparam [LIST_W-1:0] LIST_PROBE = 2'd2;
  localparam [LIST_W-1:0] LIST_RUN = 2'd3;

  // Unit states
  localparam integer ST_W = 5;
  localparam [ST_W-1:0] ST_IDLE = 5'd0;
  localparam [ST_W-1:0] ST_DLY = 5'd1;
  localparam [ST_W-1:0] ST_CMD = 5'd2;
  localparam [ST_W-1:0] ST_KEEP = 5'd3;
  localparam [ST_W-1:0] ST_OSC = 5'd4;
  localparam [ST_W-1:0] ST_OSC_DONE = 5'd5;
  localparam [ST_W-1:0] ST_PROBE = 5'd6;
  localparam [ST_W-1:0] ST_DECIDE = 5'd7;
  localparam [ST_W-1:0] ST_PROBE_APPLY = 5'd8;
  localparam [ST_W-1:0] ST_PROBE_NEXT = 5'd9;
  localparam [ST_W-1:0] ST_ACQ_END = 5'd10;
  localparam [ST_W-1:0] ST_OFFSET = 5'd11;
  localparam [ST_W-1:0] ST_OFFSET_APPLY = 5'd12;
  localparam [ST_W-1:0] ST_RUN = 5'd13;
  localparam [ST_W-1:0] ST_FINISH = 5'd14;
  localparam [ST_W-1:0] ST_FAIL = 5'd15;
  localparam [ST_W-1:0] ST_CLEAN = 5'd16;
  localparam [ST_W-1:0] ST_ABORTED = 5'd17;
  localparam [ST_W-1:0] ST_DRAIN = 5'd18;
  localparam [ST_W-1:0] ST_WINDOW = 5'd19;
  localparam [ST_W-1:0] ST_WIN_END = 5'd20;

  input wire clk;
  input wire rst_n;

  // Table and configuration
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tracking timings, three field descriptors and two operands are read
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire csr_trk_en;
  input wire [1:0] csr_trk_bursts;
  input wire [7:0] csr_trk_bound;
  input wire [7:0] csr_trk_dist;
  input wire [2*PERIOD_W-1:0] csr_trk_period;
  input wire [15:0] csr_trk_gain;
  input wire [FIELD_W-1:0] csr_trk_mr4_low;
  input wire [FIELD_W-1:0] csr_trk_mr4_high;

  // Step control
  input wire seq_step_start;
  input wire [PGW_STEP_W-1:0] seq_step_id;
  input wire seq_step_rank;
  input wire seq_step_sp;
  input wire seq_gate_en;
  input wire seq_step_abort;
  input wire seq_step_kill;
  output reg trk_done;
  output reg trk_ok;
  output reg [PGW_ERR_W-1:0] trk_err;
  output wire trk_busy;

  // Update windows
  output wire trk_upd_due;
  output wire [LEN_W-1:0] trk_upd_len;
  input wire dfi_upd_go;
  output reg trk_upd_done;
  output wire trk_eng;
  input wire mc_dfi_init_start;
  input wire [1:0] dfi_own_state;

  // Command port
  output wire trk_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_OP_W-1:0] trk_cmd_op;
  output wire trk_cmd_rank;
  output wire [5:0] trk_cmd_addr;
  output wire [7:0] trk_cmd_data;
  output wire [PGW_CA_W-1:0] trk_cmd_ca;
  output wire [PGW_TIDX_W-1:0] trk_cmd_wait_idx;
  input wire rsp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // MRR data carries one byte
  input wire [15:0] rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Delay register port
  output wire trk_dly_req_valid;
  input wire dly_req_ready;
  output reg [PGW_DLY_OP_W-1:0] trk_dly_req_op;
  output reg trk_dly_req_rank;
  output reg [PGW_GRP_W-1:0] trk_dly_req_group;
  output reg [PGW_LANES-1:0] trk_dly_req_mask;
  output reg [PGW_LANE_CODES_W-1:0] trk_dly_req_codes;
  input wire dly_rsp_valid;
  input wire dly_rsp_at_target;
  input wire dly_rsp_sat;
  output wire [7:0] trk_taps_per_ck;

  // Active gate and sampler codes
  input wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_gate_code;
  input wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] dly_gate_coarse;
  input wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_trk_code;

  // Tracking sampler
  input wire [NUM_RANK*PGW_BYTES-1:0] phy_trk_dqs;
  input wire phy_trk_valid;

  // Status
  output wire trk_tracked;
  output reg trk_retrain;
  output reg trk_sat;
  output reg trk_bound;
  output wire trk_rem_due;
  output reg [FIELD_W-1:0] trk_mr4;
  output reg [WIN_W-1:0] trk_full_count;
  output reg [WIN_W-1:0] trk_rem_count;
  output reg trk_evt_retrain;
  output wire [NUM_RANK-1:0] trk_reacq_far;

  integer i;
  genvar g;

  // Table entries
  reg sp_q;

  wire [TIMING_BUS_W-1:0] tbl_sp0 = csr_table[PGW_TBL_TIMING_SP0*PGW_TBL_W+:TIMING_BUS_W];
  wire [TIMING_BUS_W-1:0] tbl_sp1 = csr_table[PGW_TBL_TIMING_SP1*PGW_TBL_W+:TIMING_BUS_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // Five timing entries of the block are read
  wire [TIMING_BUS_W-1:0] tbl_cur = sp_q ? tbl_sp1 : tbl_sp0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PGW_TBL_W-1:0] t_mrr = tbl_cur[PGW_T_MRR*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] t_mpc = tbl_cur[PGW_T_MPC*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] t_rdlat = tbl_cur[PGW_T_RDLAT*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] t_taps = tbl_cur[PGW_T_TAPS_PER_CK*PGW_TBL_W+:PGW_TBL_W];
  wire [PGW_TBL_W-1:0] t_osc_run = tbl_cur[PGW_T_OSC_RUN*PGW_TBL_W+:PGW_TBL_W];
  localparam integer FD_LSB = (PGW_TBL_FIELD + {28'd0, PGW_F_OSC_LSB}) * PGW_TBL_W;
  localparam integer FD_MSB = (PGW_TBL_FIELD + {28'd0, PGW_F_OSC_MSB}) * PGW_TBL_W;
  localparam integer FD_TEMP = PGW_TBL_F_TEMP * PGW_TBL_W;
  wire [PGW_FD_MA_W-1:0] lsb_ma = csr_table[FD_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] lsb_lowest = csr_table[FD_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] lsb_width = csr_table[FD_LSB+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [PGW_FD_MA_W-1:0] msb_ma = csr_table[FD_MSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] msb_lowest = csr_table[FD_MSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] msb_width = csr_table[FD_MSB+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [PGW_FD_MA_W-1:0] temp_ma = csr_table[FD_TEMP+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] temp_lowest = csr_table[FD_TEMP+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] temp_width = csr_table[FD_TEMP+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [6:0] mpc_osc_start = csr_table[PGW_TBL_MPC_OSC_START*PGW_TBL_W+:7];
  wire [6:0] mpc_rd_cal = csr_table[PGW_TBL_MPC_RD_DQCAL*PGW_TBL_W+:7];
  wire [PERIOD_W-1:0] period = csr_trk_period[sp_q*PERIOD_W+:PERIOD_W];
  wire [1:0] bursts = (csr_trk_bursts == 2'd0) ? 2'd1 : csr_trk_bursts;
  wire [PROBE_W-1:0] probe_bound = (csr_trk_bound == 8'd0) ? 8'd1 : csr_trk_bound;

  assign trk_cmd_ca = {PGW_CA_W{1'b0}};

  // Unit state
  reg [ST_W-1:0] state_q;
  reg [ST_W-1:0] after_q;
  reg step_q;
  reg reacq_q;
  reg kill_q;
  reg clean_q;
  reg window_q;
  reg full_q;
  reg rank_q;

  // Tracking state per set point
  reg [1:0] tracked_q;
  reg [2*RANK_SLOTS*COUNT_W-1:0] baseline_q;
  reg [2*RANK_SLOTS*RANK_KEEP_W-1:0] keep_q;
  reg [2*RANK_SLOTS-1:0] keep_valid_q;
  reg [2*RANK_SLOTS-1:0] gate_trained_q;
  reg [RANK_SLOTS-1:0] run_q;
  reg [PGW_TBL_W-1:0] run_age_q;
  reg [PERIOD_W-1:0] timer_q;
  reg rem_q;
  reg due_q;
  reg due_full_q;
  reg [LEN_W-1:0] len_q;
  reg temp_rank_q;
  reg [1:0] own_prev_q;

  // Counts, samples and offsets of the program
  wire [RANK_SLOTS*COUNT_W-1:0] count_q;
  wire [RANK_SLOTS*2-1:0] bursts_seen_q;
  reg [RANK_SLOTS*OFFSET_W-1:0] offset_q;
  reg [RANK_SLOTS-1:0] offset_valid_q;
  reg [RANK_SLOTS-1:0] offset_clamped_q;
  reg [1:0] track_rank_q;
  reg apply_sent_q;

  // Edge acquisition of one rank
  reg [PGW_BYTES-1:0] found_q;
  reg [BYTE_MOVES_W-1:0] dir_q;
  reg [PGW_BYTES*PROBE_W-1:0] moves_q;
  reg [PROBE_W-1:0] probes_q;
  reg acq_bound_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The build with one rank leaves the second slot unread
  reg [RANK_SLOTS-1:0] reacq_far_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] keep_step_q;

  // Command list
  wire [LIST_W-1:0] list_kind;
  wire list_start;
  wire list_cancel;
  wire samples_clear;
  wire cmd_idle;
  wire run_start;
  wire count_valid;
  wire count_rank;
  wire count_rank_next;
  wire [COUNT_W-1:0] count_value;
  wire temp_valid;
  wire [FIELD_W-1:0] temp_value;
  wire [RANK_SLOTS*BYTE_MOVES_W-1:0] moves_now;

  // Delay request
  reg dly_valid_q;
  reg dly_wait_q;

  // Offset pipeline
  wire calc_out_valid;
  wire calc_out_rank;
  wire [OFFSET_W-1:0] calc_offset;
  wire calc_clamped;
  wire [LEN_W-1:0] len_full;

  // Handshakes of this clock
  wire dly_fire = dly_valid_q && dly_req_ready;
  wire dly_idle = !dly_valid_q && !dly_wait_q;

  // Let a window's next request follow in the clock after an answer
  wire dly_free = !dly_valid_q && (!dly_wait_q || dly_rsp_valid);
  wire temp_out = (temp_value > csr_trk_mr4_high) || (temp_value < csr_trk_mr4_low);

  // Step starts addressed to this unit
  wire start_base = seq_step_start && (seq_step_id == PGW_STEP_OSC) && (state_q == ST_IDLE);
  wire start_reacq = seq_step_start && (seq_step_id == PGW_STEP_REACQ) && (state_q == ST_IDLE);
  wire start_gate = seq_step_start && (seq_step_id == PGW_STEP_GATE);
  wire step_rank = (NUM_RANK > 1) && seq_step_rank;
  wire [1:0] step_sp_rank = {seq_step_sp, step_rank};

  // Keep the set point tracked through the gate retrain of a far re-acquire
  wire start_regate = start_gate && reacq_far_q[step_rank] && (seq_step_sp == sp_q);
  wire start_other = seq_step_start && (seq_step_id != PGW_STEP_REACQ) && !start_regate;

  // Start a baseline from the kept position unless read gate training placed the edge
  wire base_from_keep = keep_valid_q[step_sp_rank] && !gate_trained_q[step_sp_rank];
  wire reacq_from_keep = !gate_trained_q[step_sp_rank];

  // Judge tracking and the due windows
  wire own_live = (dfi_own_state == PGW_OWN_MC) || (dfi_own_state == PGW_OWN_UPD);
  localparam [RANK_SLOTS-1:0] RANK_ABSENT = (NUM_RANK > 1) ? 2'b00 : 2'b10;
  localparam [RANK_SLOTS-1:0] RANK_BUILT = ~RANK_ABSENT;
  wire runs_all = &(run_q | RANK_ABSENT);
  wire active = csr_trk_en && tracked_q[sp_q] && runs_all && own_live && !mc_dfi_init_start;
  wire full_due = active && (timer_q >= period) && (run_age_q >= t_osc_run);
  wire rem_due = active && rem_q;
  wire due_rise = !due_q && (state_q == ST_IDLE) && !step_q && (full_due || rem_due);
  wire go_take = dfi_upd_go && due_q && (state_q == ST_IDLE) && !mc_dfi_init_start;
  wire stop_window = window_q && mc_dfi_init_start && (state_q != ST_DRAIN);
  wire step_ending = (state_q == ST_FINISH) || (state_q == ST_FAIL) || (state_q == ST_ABORTED);
  wire abort_step = step_q && seq_step_abort && !kill_q && !clean_q && !step_ending &&
      (state_q != ST_IDLE);
  wire kill_step = step_q && seq_step_kill && !kill_q && (state_q != ST_IDLE);

  wire [BYTE_MOVES_W-1:0] rank_moves = moves_now[rank_q*BYTE_MOVES_W+:BYTE_MOVES_W];
  wire [OFFSET_W-1:0] rank_offset = offset_q[rank_q*OFFSET_W+:OFFSET_W];

  // Active codes as kept positions, and the sampler levels of every rank
  wire [RANK_SLOTS*RANK_KEEP_W-1:0] codes_keep;
  wire [RANK_SLOTS*PGW_BYTES-1:0] trk_dqs_all;

  generate
    for (g = 0; g < RANK_SLOTS * PGW_BYTES; g = g + 1) begin : g_keep
      if (g < NUM_RANK * PGW_BYTES) begin : g_built
        assign codes_keep[g*KEEP_W+:KEEP_W] = {
          dly_gate_coarse[g*PGW_COARSE_W+:PGW_COARSE_W],
          dly_gate_code[g*PGW_TAP_W+:PGW_TAP_W],
          dly_trk_code[g*PGW_TAP_W+:PGW_TAP_W]
        };
        assign trk_dqs_all[g] = phy_trk_dqs[g];
      end else begin : g_absent
        assign codes_keep[g*KEEP_W+:KEEP_W] = {KEEP_W{1'b0}};
        assign trk_dqs_all[g] = 1'b0;
      end
    end
  endgenerate

  wire [1:0] sp_rank = {sp_q, rank_q};

  // Ask software for a retrain only when the sequencer retrains no gate
  wire far_asks = !seq_gate_en || gate_trained_q[sp_rank];

  wire [RANK_KEEP_W-1:0] kept_rank = keep_q[sp_rank*RANK_KEEP_W+:RANK_KEEP_W];

  // Select the counted rank's baseline a clock ahead, so that the offset
  // pipeline starts at flops. The register follows the set point, the counted
  // rank and a baseline write in the clock they change, and the checker
  // compares it with the selected baseline every clock.
  reg [COUNT_W-1:0] calc_base_q;

  wire sp_next = (start_base || start_reacq) ? seq_step_sp : sp_q;
  wire [1:0] base_slot_next = {sp_next, count_rank_next};
  wire base_write = (state_q == ST_OSC_DONE) && !reacq_q;
  wire base_bypass = base_write && (base_slot_next == sp_rank);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_base_q <= {COUNT_W{1'b0}};
    end else if (base_bypass) begin
      calc_base_q <= count_q[rank_q*COUNT_W+:COUNT_W];
    end else begin
      calc_base_q <= baseline_q[base_slot_next*COUNT_W+:COUNT_W];
    end
  end

  // Decide the acquisition of each byte at this probe
  reg [PGW_BYTES-1:0] found_next;
  reg [BYTE_MOVES_W-1:0] dir_next;
  reg [BYTE_MOVES_W-1:0] step_moves;
  reg [PGW_BYTES-1:0] over_dist;

  always @* begin
    for (i = 0; i < PGW_BYTES; i = i + 1) begin
      found_next[i] = found_q[i];
      dir_next[i*MOVE_W+:MOVE_W] = dir_q[i*MOVE_W+:MOVE_W];
      step_moves[i*MOVE_W+:MOVE_W] = MOVE_NONE;
      if (!found_q[i]) begin
        if (rank_moves[i*MOVE_W+:MOVE_W] == MOVE_NONE) begin
          found_next[i] = 1'b1;
        end else if (probes_q == 0) begin
          dir_next[i*MOVE_W+:MOVE_W]   = rank_moves[i*MOVE_W+:MOVE_W];
          step_moves[i*MOVE_W+:MOVE_W] = rank_moves[i*MOVE_W+:MOVE_W];
        end else if (rank_moves[i*MOVE_W+:MOVE_W] == dir_q[i*MOVE_W+:MOVE_W]) begin
          step_moves[i*MOVE_W+:MOVE_W] = rank_moves[i*MOVE_W+:MOVE_W];
        end else begin
          found_next[i] = 1'b1;
        end
      end
      over_dist[i] = (moves_q[i*PROBE_W+:PROBE_W] > csr_trk_dist);
    end
  end

  // Start a command list from the one-clock states and a full window's grant
  wire win_start = go_take && due_full_q;

  assign list_start = win_start || (state_q == ST_OSC) || (state_q == ST_PROBE) ||
      (state_q == ST_RUN);
  assign list_kind = win_start ? LIST_WINDOW : ((state_q == ST_OSC) ? LIST_OSC :
      ((state_q == ST_PROBE) ? LIST_PROBE : LIST_RUN));
  assign list_cancel = kill_step || abort_step || stop_window;
  assign samples_clear = win_start || (state_q == ST_PROBE);

  // Present one delay request
  task automatic request;
    input [PGW_DLY_OP_W-1:0] op;
    input [PGW_GRP_W-1:0] group;
    input [PGW_LANES-1:0] mask;
    input [PGW_LANE_CODES_W-1:0] codes;
    begin
      dly_valid_q <= 1'b1;
      trk_dly_req_op <= op;
      trk_dly_req_rank <= rank_q;
      trk_dly_req_group <= group;
      trk_dly_req_mask <= mask;
      trk_dly_req_codes <= codes;
    end
  endtask

  // Widen a track request's offset and moves to the codes field
  function automatic [PGW_LANE_CODES_W-1:0] track_codes;
    input [OFFSET_W-1:0] offset;
    input [BYTE_MOVES_W-1:0] moves;
    begin
      track_codes = {{(PGW_LANE_CODES_W - OFFSET_W - BYTE_MOVES_W) {1'b0}}, moves, offset};
    end
  endfunction

  // Widen the kept codes of one field to the codes field
  function automatic [PGW_LANE_CODES_W-1:0] keep_codes;
    input [RANK_KEEP_W-1:0] keep;
    input [1:0] field;
    reg [BYTE_CODES_W-1:0] codes;
    integer y;
    begin
      codes = {BYTE_CODES_W{1'b0}};
      for (y = 0; y < PGW_BYTES; y = y + 1) begin
        case (field)
          2'd0: codes[y*PGW_TAP_W+:PGW_TAP_W] = keep[y*KEEP_W+PGW_TAP_W+:PGW_TAP_W];
          2'd1: codes[y*PGW_TAP_W+:PGW_TAP_W] = keep[y*KEEP_W+:PGW_TAP_W];
          default: begin
            codes[y*PGW_TAP_W+:PGW_TAP_W] = {
              {(PGW_TAP_W - PGW_COARSE_W) {1'b0}}, keep[y*KEEP_W+2*PGW_TAP_W+:PGW_COARSE_W]
            };
          end
        endcase
      end
      keep_codes = {{(PGW_LANE_CODES_W - BYTE_CODES_W) {1'b0}}, codes};
    end
  endfunction

  localparam [PGW_LANES-1:0] ALL_LANES = {PGW_LANES{1'b1}};
  localparam [PGW_LANES-1:0] BYTE_LANES = {{(PGW_LANES - PGW_BYTES) {1'b0}}, {PGW_BYTES{1'b1}}};
  localparam [PGW_LANES-1:0] NO_LANES = {PGW_LANES{1'b0}};
  localparam [PGW_LANE_CODES_W-1:0] NO_CODES = {PGW_LANE_CODES_W{1'b0}};

  // Main sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      after_q <= ST_IDLE;
      step_q <= 1'b0;
      reacq_q <= 1'b0;
      kill_q <= 1'b0;
      clean_q <= 1'b0;
      window_q <= 1'b0;
      full_q <= 1'b0;
      rank_q <= 1'b0;
      sp_q <= 1'b0;
      tracked_q <= 2'b00;
      baseline_q <= {2 * RANK_SLOTS * COUNT_W{1'b0}};
      keep_q <= {2 * RANK_SLOTS * RANK_KEEP_W{1'b0}};
      keep_valid_q <= {2 * RANK_SLOTS{1'b0}};
      gate_trained_q <= {2 * RANK_SLOTS{1'b0}};
      run_q <= {RANK_SLOTS{1'b0}};
      rem_q <= 1'b0;
      due_q <= 1'b0;
      due_full_q <= 1'b0;
      len_q <= LEN_REMAINDER;
      temp_rank_q <= 1'b0;
      offset_valid_q <= {RANK_SLOTS{1'b0}};
      offset_q <= {RANK_SLOTS * OFFSET_W{1'b0}};
      offset_clamped_q <= {RANK_SLOTS{1'b0}};
      track_rank_q <= 2'd0;
      apply_sent_q <= 1'b0;
      found_q <= {PGW_BYTES{1'b0}};
      dir_q <= {BYTE_MOVES_W{1'b0}};
      moves_q <= {PGW_BYTES * PROBE_W{1'b0}};
      probes_q <= {PROBE_W{1'b0}};
      acq_bound_q <= 1'b0;
      reacq_far_q <= {RANK_SLOTS{1'b0}};
      keep_step_q <= 2'd0;
      dly_valid_q <= 1'b0;
      dly_wait_q <= 1'b0;
      trk_dly_req_op <= PGW_DLY_WRITE;
      trk_dly_req_rank <= 1'b0;
      trk_dly_req_group <= PGW_GRP_CA;
      trk_dly_req_mask <= NO_LANES;
      trk_dly_req_codes <= NO_CODES;
      trk_done <= 1'b0;
      trk_ok <= 1'b0;
      trk_err <= PGW_ERR_NONE;
      trk_upd_done <= 1'b0;
      trk_retrain <= 1'b0;
      trk_sat <= 1'b0;
      trk_bound <= 1'b0;
      trk_mr4 <= {FIELD_W{1'b0}};
      trk_full_count <= {WIN_W{1'b0}};
      trk_rem_count <= {WIN_W{1'b0}};
      trk_evt_retrain <= 1'b0;
    end else begin
      trk_done <= 1'b0;
      trk_upd_done <= 1'b0;
      trk_evt_retrain <= 1'b0;

      // Clear the sticky status when an initialization is accepted
      if (own_prev_q != PGW_OWN_INIT && dfi_own_state == PGW_OWN_INIT) begin
        trk_retrain <= 1'b0;
        trk_sat <= 1'b0;
        trk_bound <= 1'b0;
      end

      // Forget the runs and any remainder on an initialization start
      if (mc_dfi_init_start) begin
        run_q <= {RANK_SLOTS{1'b0}};
        rem_q <= 1'b0;
      end

      // Forget a rank's far edge when its next re-acquire starts
      if (start_reacq) begin
        reacq_far_q[step_rank] <= 1'b0;
      end

      // Training at a set point invalidates its tracking state
      if (start_other) begin
        tracked_q[seq_step_sp] <= 1'b0;
      end

      // Note read gate training of each rank since the initialization start
      if (mc_dfi_init_start) begin
        gate_trained_q <= {2 * RANK_SLOTS{1'b0}};
      end else if (start_gate) begin
        gate_trained_q[step_sp_rank] <= 1'b1;
      end

      // Raise the window request with its kind and length
      if (due_rise) begin
        due_q <= 1'b1;
        due_full_q <= full_due;
        len_q <= full_due ? len_full : LEN_REMAINDER;
      end

      // Take the MR4 value
      if (temp_valid) begin
        trk_mr4 <= temp_value;
        if (temp_out) begin
          trk_retrain <= 1'b1;
          trk_evt_retrain <= !trk_retrain;
        end
      end

      // Take each offset as it leaves the pipeline
      if (calc_out_valid) begin
        offset_q[calc_out_rank*OFFSET_W+:OFFSET_W] <= calc_offset;
        offset_clamped_q[calc_out_rank] <= calc_clamped;
        offset_valid_q[calc_out_rank] <= 1'b1;
      end

      // Track the delay request
      if (dly_fire) begin
        dly_valid_q <= 1'b0;
        dly_wait_q  <= 1'b1;
      end else if (dly_rsp_valid && dly_wait_q) begin
        dly_wait_q <= 1'b0;
        if (trk_dly_req_op == PGW_DLY_TRACK && dly_rsp_sat) trk_sat <= 1'b1;
        if (trk_dly_req_op == PGW_DLY_APPLY_LIMIT) rem_q <= !dly_rsp_at_target;
      end

      case (state_q)
        ST_IDLE: begin
          kill_q  <= 1'b0;
          clean_q <= 1'b0;
          if (start_base || start_reacq) begin
            step_q <= 1'b1;
            reacq_q <= start_reacq;
            window_q <= 1'b0;
            rank_q <= step_rank;
            sp_q <= seq_step_sp;
            if (start_base) tracked_q[seq_step_sp] <= 1'b0;
            if (start_reacq && !tracked_q[seq_step_sp]) begin
              trk_done <= 1'b1;
              trk_ok   <= 1'b1;
              trk_err  <= PGW_ERR_NONE;
              step_q   <= 1'b0;
            end else begin
              request(PGW_DLY_SNAPSHOT, PGW_GRP_CA, NO_LANES, NO_CODES);
              keep_step_q <= 2'd0;
              after_q <= ((start_reacq && reacq_from_keep) || base_from_keep) ? ST_KEEP : ST_OSC;
              state_q <= ST_DLY;
            end
          end else if (go_take) begin
            window_q <= 1'b1;
            full_q   <= due_full_q;
            if (due_full_q) begin
              offset_valid_q <= {RANK_SLOTS{1'b0}};
              track_rank_q <= 2'd0;
              apply_sent_q <= 1'b0;
              state_q <= ST_WINDOW;
            end else begin
              request(PGW_DLY_APPLY_LIMIT, PGW_GRP_CA, NO_LANES, NO_CODES);
              track_rank_q <= RANKS;
              apply_sent_q <= 1'b1;
              state_q <= ST_WINDOW;
            end
          end
        end

        // Wait for the delay request's answer
        ST_DLY: begin
          if (dly_idle) state_q <= after_q;
        end

        // Wait for the command list and every response
        ST_CMD: begin
          if (cmd_idle) state_q <= after_q;
        end

        // Put the kept position of the re-acquired set point back
        ST_KEEP: begin
          keep_step_q <= keep_step_q + 2'd1;
          after_q <= (keep_step_q == 2'd3) ? ST_OSC : ST_KEEP;
          state_q <= ST_DLY;
          case (keep_step_q)
            2'd0: request(PGW_DLY_WRITE, PGW_GRP_GATE, BYTE_LANES, keep_codes(kept_rank, 2'd0));
            2'd1: request(PGW_DLY_WRITE, PGW_GRP_TRK, BYTE_LANES, keep_codes(kept_rank, 2'd1));
            2'd2: begin
              request(PGW_DLY_WRITE, PGW_GRP_GATE_COARSE, BYTE_LANES, keep_codes(kept_rank, 2'd2));
            end
            default: request(PGW_DLY_APPLY, PGW_GRP_CA, NO_LANES, NO_CODES);
          endcase
        end

        // Run the oscillator once and read its count
        ST_OSC: begin
          offset_valid_q <= {RANK_SLOTS{1'b0}};
          after_q <= ST_OSC_DONE;
          state_q <= ST_CMD;
        end

        ST_OSC_DONE: begin
          if (!reacq_q) begin
            baseline_q[sp_rank*COUNT_W+:COUNT_W] <= count_q[rank_q*COUNT_W+:COUNT_W];
          end
          found_q <= {PGW_BYTES{1'b0}};
          dir_q <= {BYTE_MOVES_W{1'b0}};
          moves_q <= {PGW_BYTES * PROBE_W{1'b0}};
          probes_q <= {PROBE_W{1'b0}};
          acq_bound_q <= 1'b0;
          state_q <= ST_PROBE;
        end

        // Sample the edge with one probe of bursts
        ST_PROBE: begin
          after_q <= ST_DECIDE;
          state_q <= ST_CMD;
        end

        ST_DECIDE: begin
          found_q <= found_next;
          dir_q <= dir_next;
          probes_q <= probes_q + 1'b1;
          for (i = 0; i < PGW_BYTES; i = i + 1) begin
            if (step_moves[i*MOVE_W+:MOVE_W] != MOVE_NONE) begin
              moves_q[i*PROBE_W+:PROBE_W] <= moves_q[i*PROBE_W+:PROBE_W] + 1'b1;
            end
          end
          if (|step_moves) begin
            request(PGW_DLY_TRACK, PGW_GRP_CA, NO_LANES, track_codes(8'd0, step_moves));
            after_q <= ST_PROBE_APPLY;
            state_q <= ST_DLY;
          end else begin
            state_q <= ST_PROBE_NEXT;
          end
        end

        ST_PROBE_APPLY: begin
          request(PGW_DLY_APPLY, PGW_GRP_CA, NO_LANES, NO_CODES);
          after_q <= ST_PROBE_NEXT;
          state_q <= ST_DLY;
        end

        ST_PROBE_NEXT: begin
          if (&found_q) begin
            state_q <= ST_ACQ_END;
          end else if (probes_q >= probe_bound) begin
            acq_bound_q <= 1'b1;
            trk_bound <= 1'b1;
            state_q <= ST_ACQ_END;
          end else begin
            state_q <= ST_PROBE;
          end
        end

        // Close the acquisition and take the trained write codes
        ST_ACQ_END: begin
          if (!reacq_q && acq_bound_q) begin
            state_q <= ST_FAIL;
          end else begin
            if (reacq_q && (acq_bound_q || |over_dist)) begin
              if (far_asks) begin
                trk_retrain <= 1'b1;
                trk_evt_retrain <= !trk_retrain;
              end
              reacq_far_q[rank_q] <= 1'b1;
            end

            // The re-acquire after a gate retrain leaves the marks of the first
            // one, whose offset already moved the active write codes
            if (reacq_q && gate_trained_q[sp_rank]) begin
              state_q <= ST_OFFSET;
            end else begin
              request(PGW_DLY_MARK, PGW_GRP_WDQ, ALL_LANES, NO_CODES);
              after_q <= reacq_q ? ST_OFFSET : ST_RUN;
              state_q <= ST_DLY;
            end
          end
        end

        // Apply the full write offset of the re-acquire at once
        ST_OFFSET: begin
          if (offset_valid_q[rank_q]) begin
            if (offset_clamped_q[rank_q]) trk_sat <= 1'b1;
            request(PGW_DLY_TRACK, PGW_GRP_WDQ, ALL_LANES, track_codes(
                    rank_offset, {BYTE_MOVES_W{1'b0}}));
            after_q <= ST_OFFSET_APPLY;
            state_q <= ST_DLY;
          end
        end

        ST_OFFSET_APPLY: begin
          request(PGW_DLY_APPLY, PGW_GRP_CA, NO_LANES, NO_CODES);
          after_q <= ST_RUN;
          state_q <= ST_DLY;
        end

        // Start the run that the first window reads
        ST_RUN: begin
          after_q <= ST_FINISH;
          state_q <= ST_CMD;
        end

        ST_FINISH: begin
          keep_q[sp_rank*RANK_KEEP_W+:RANK_KEEP_W] <= codes_keep[rank_q*RANK_KEEP_W+:RANK_KEEP_W];
          keep_valid_q[sp_rank] <= 1'b1;
          run_q[rank_q] <= 1'b1;
          if (!reacq_q && rank_q == LAST_RANK) tracked_q[sp_q] <= 1'b1;
          trk_done <= 1'b1;
          trk_ok   <= 1'b1;
          trk_err  <= PGW_ERR_NONE;
          step_q   <= 1'b0;
          state_q  <= ST_IDLE;
        end

        ST_FAIL: begin
          trk_done <= 1'b1;
          trk_ok   <= 1'b0;
          trk_err  <= PGW_ERR_BOUND;
          step_q   <= 1'b0;
          state_q  <= ST_IDLE;
        end

        // Restore the snapshot once nothing is in flight
        ST_CLEAN: begin
          if (cmd_idle && dly_idle) begin
            request(PGW_DLY_RESTORE, PGW_GRP_CA, NO_LANES, NO_CODES);
            after_q <= ST_ABORTED;
            state_q <= ST_DLY;
          end
        end

        ST_ABORTED: begin
          trk_done <= 1'b1;
          trk_ok   <= 1'b0;
          trk_err  <= PGW_ERR_ABORTED;
          step_q   <= 1'b0;
          state_q  <= ST_IDLE;
        end

        // Let everything in flight return, then let the engines go
        ST_DRAIN: begin
          if (cmd_idle && dly_idle) begin
            step_q   <= 1'b0;
            window_q <= 1'b0;
            state_q  <= ST_IDLE;
          end
        end

        // Send the track request of each rank once its counts and samples are in
        ST_WINDOW: begin
          if (dly_free && !apply_sent_q) begin
            if (track_rank_q < RANKS) begin
              if (offset_valid_q[track_rank_q[0]] &&
                  bursts_seen_q[track_rank_q[0]*2+:2] == bursts) begin
                if (offset_clamped_q[track_rank_q[0]]) trk_sat <= 1'b1;
                dly_valid_q <= 1'b1;
                trk_dly_req_op <= PGW_DLY_TRACK;
                trk_dly_req_rank <= track_rank_q[0];
                trk_dly_req_group <= PGW_GRP_WDQ;
                trk_dly_req_mask <= ALL_LANES;
                trk_dly_req_codes <= track_codes(
                    offset_q[track_rank_q[0]*OFFSET_W+:OFFSET_W],
                    moves_now[track_rank_q[0]*BYTE_MOVES_W+:BYTE_MOVES_W]
                );
                track_rank_q <= track_rank_q + 2'd1;
              end
            end else if (cmd_idle) begin
              request(PGW_DLY_APPLY_LIMIT, PGW_GRP_CA, NO_LANES, NO_CODES);
              apply_sent_q <= 1'b1;
            end
          end
          if (apply_sent_q && dly_wait_q && dly_rsp_valid) begin
            trk_upd_done <= 1'b1;
            due_q <= 1'b0;
            state_q <= ST_WIN_END;
          end
        end

        ST_WIN_END: begin
          window_q <= 1'b0;
          if (full_q) begin
            keep_q[sp_q*RANK_SLOTS*RANK_KEEP_W+:RANK_SLOTS*RANK_KEEP_W] <= codes_keep;
            keep_valid_q[sp_q*RANK_SLOTS+:RANK_SLOTS] <= RANK_BUILT;
            temp_rank_q <= (NUM_RANK > 1) && !temp_rank_q;
            if (~&trk_full_count) trk_full_count <= trk_full_count + 1'b1;
          end else begin
            if (~&trk_rem_count) trk_rem_count <= trk_rem_count + 1'b1;
          end
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase

      // Stop a window on an initialization start
      if (stop_window) begin
        due_q <= 1'b0;
        apply_sent_q <= 1'b0;
        state_q <= ST_DRAIN;
      end

      // Clean up after an abort, or drain after a kill
      if (kill_step) begin
        kill_q  <= 1'b1;
        state_q <= ST_DRAIN;
      end else if (abort_step) begin
        clean_q <= 1'b1;
        state_q <= ST_CLEAN;
      end

      // Drop a window request and the far edges on an initialization start
      if (mc_dfi_init_start && state_q == ST_IDLE) due_q <= 1'b0;
      if (mc_dfi_init_start) reacq_far_q <= {RANK_SLOTS{1'b0}};
    end
  end

  // Register the engine hold with the state, so that the owner select of the
  // engine ports starts at a flop. Every state other than ST_IDLE holds them.
  reg eng_q;
  reg eng_next;

  always @* begin
    case (state_q)
      ST_IDLE: begin
        if (start_base || start_reacq) eng_next = !(start_reacq && !tracked_q[seq_step_sp]);
        else eng_next = go_take;
      end
      ST_FINISH, ST_FAIL, ST_ABORTED, ST_WIN_END: eng_next = 1'b0;
      ST_DRAIN: eng_next = !(cmd_idle && dly_idle);
      ST_DLY: eng_next = !(dly_idle && (after_q == ST_IDLE));
      ST_CMD: eng_next = !(cmd_idle && (after_q == ST_IDLE));
      ST_KEEP, ST_OSC, ST_OSC_DONE, ST_PROBE, ST_DECIDE, ST_PROBE_APPLY,
          ST_PROBE_NEXT, ST_ACQ_END, ST_OFFSET, ST_OFFSET_APPLY, ST_RUN, ST_CLEAN, ST_WINDOW:
      eng_next = 1'b1;
      default: eng_next = 1'b0;
    endcase
    if (kill_step || abort_step || stop_window) eng_next = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_q <= 1'b0;
    end else begin
      eng_q <= eng_next;
    end
  end

  // Register the taps per CK for the moves in the delay registers
  reg [7:0] taps_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= 8'd0;
    end else begin
      taps_q <= (|t_taps[PGW_TBL_W-1:8]) ? 8'hFF : t_taps[7:0];
    end
  end

  assign trk_taps_per_ck = taps_q;

  // Count the period and the age of the last oscillator start
  wire timer_clear = !active || win_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= {PERIOD_W{1'b0}};
      run_age_q <= {PGW_TBL_W{1'b0}};
      own_prev_q <= PGW_OWN_RESET;
    end else begin
      own_prev_q <= dfi_own_state;
      if (timer_clear) timer_q <= {PERIOD_W{1'b0}};
      else if (~&timer_q) timer_q <= timer_q + 1'b1;
      if (run_start) run_age_q <= {PGW_TBL_W{1'b0}};
      else if (~&run_age_q) run_age_q <= run_age_q + 1'b1;
    end
  end

  pgw_trk_cmd #(
      .NUM_RANK(NUM_RANK)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bursts(bursts),
      .cfg_lsb_ma(lsb_ma),
      .cfg_lsb_lowest(lsb_lowest),
      .cfg_lsb_width(lsb_width),
      .cfg_msb_ma(msb_ma),
      .cfg_msb_lowest(msb_lowest),
      .cfg_msb_width(msb_width),
      .cfg_temp_ma(temp_ma),
      .cfg_temp_lowest(temp_lowest),
      .cfg_temp_width(temp_width),
      .cfg_osc_start(mpc_osc_start),
      .cfg_rd_cal(mpc_rd_cal),
      .list_start(list_start),
      .list_kind(list_kind),
      .list_rank(win_start ? 1'b0 : rank_q),
      .list_temp_rank(temp_rank_q),
      .list_cancel(list_cancel),
      .cmd_withdraw(stop_window),
      .samples_clear(samples_clear),
      .trk_cmd_valid(trk_cmd_valid),
      .cmd_ready(cmd_ready),
      .trk_cmd_op(trk_cmd_op),
      .trk_cmd_rank(trk_cmd_rank),
      .trk_cmd_addr(trk_cmd_addr),
      .trk_cmd_data(trk_cmd_data),
      .trk_cmd_wait_idx(trk_cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .rsp_byte(rsp_data[7:0]),
      .phy_trk_valid(phy_trk_valid),
      .trk_dqs(trk_dqs_all),
      .cmd_idle(cmd_idle),
      .cmd_run_start(run_start),
      .count_valid(count_valid),
      .count_rank(count_rank),
      .count_rank_next(count_rank_next),
      .count_value(count_value),
      .count_all(count_q),
      .temp_valid(temp_valid),
      .temp_value(temp_value),
      .rank_moves(moves_now),
      .bursts_seen(bursts_seen_q)
  );

  pgw_trk_calc u_calc (
      .clk(clk),
      .rst_n(rst_n),
      .calc_in_valid(count_valid),
      .calc_in_rank(count_rank),
      .calc_count(count_value),
      .calc_baseline(calc_base_q),
      .calc_gain(csr_trk_gain),
      .calc_out_valid(calc_out_valid),
      .calc_out_rank(calc_out_rank),
      .calc_offset(calc_offset),
      .calc_clamped(calc_clamped),
      .len_num_rank(RANKS),
      .len_bursts(bursts),
      .len_t_mrr(t_mrr),
      .len_t_mpc(t_mpc),
      .len_t_rdlat(t_rdlat),
      .len_full(len_full)
  );

  // Outputs
  assign trk_busy = step_q;
  assign trk_eng = eng_q;
  assign trk_upd_due = due_q;
  assign trk_upd_len = len_q;
  assign trk_dly_req_valid = dly_valid_q;
  assign trk_tracked = active;
  assign trk_rem_due = rem_q;
  assign trk_reacq_far = reacq_far_q[NUM_RANK-1:0];

endmodule
