// Command bus training searches and VREF(CA) sweep

module pgw_cbt_sweep (
    clk,
    rst_n,
    cfg_trials,
    cfg_seed,
    cfg_cs_pattern,
    cfg_row_first,
    cfg_row_last,
    cfg_vref_start,
    cfg_vref_step,
    cfg_fb_lanes,
    sweep_start,
    sweep_stop,
    sweep_prime,
    sweep_prime_done,
    sweep_busy,
    sweep_done,
    sweep_err,
    sweep_vload_req,
    sweep_vload_code,
    sweep_vload_pick,
    vload_done,
    sweep_vref_code,
    sweep_record,
    sweep_edge_info,
    sweep_cmd_valid,
    cmd_ready,
    sweep_cmd_ca,
    rsp_valid,
    rsp_data,
    phy_dq_sample,
    sweep_dly_valid,
    dly_req_ready,
    sweep_dly_op,
    sweep_dly_group,
    sweep_dly_mask,
    sweep_dly_codes,
    dly_rsp_valid,
    sweep_edge_start,
    sweep_edge_abort,
    sweep_edge_lane_en,
    sweep_edge_seed,
    edge_busy,
    prb_req_valid,
    sweep_prb_req_ready,
    prb_req_mask,
    prb_req_codes,
    sweep_prb_rsp_valid,
    sweep_prb_rsp_count,
    edge_done,
    edge_left,
    edge_right,
    edge_centre,
    edge_status,
    sweep_pat_start,
    sweep_pat_clear,
    gen_valid,
    sweep_gen_ready,
    gen_data,
    sweep_cmp_valid,
    sweep_cmp_ca,
    res_valid,
    res_count,
    res_all_count,
    sweep_eye_row_we,
    sweep_eye_row_addr,
    sweep_eye_row_data,
    sweep_eye_row_clear,
    sweep_eye_req,
    sweep_eye_trials,
    sweep_eye_cancel,
    eye_row_lock,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_max,
    eye_res_no_eye,
    sweep_final_ca,
    sweep_cs_code
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer FB_LANES_W = PGW_CA_W * PGW_LANE_IDX_W;
  localparam integer DESKEW_W = PGW_CA_W * PGW_TAP_W;
  localparam integer SLOT_WORD_W = 16;
  localparam integer RECORD_SLOTS = 9;
  localparam integer RECORD_W = RECORD_SLOTS * SLOT_WORD_W;
  localparam integer ROWS_W = PGW_VROW_W + 1;
  localparam integer SUM_W = PGW_TAP_W + 1;
  localparam [SUM_W-1:0] OFFSET_ZERO = 8'd64;
  localparam [SUM_W-1:0] OFFSET_TOP = 8'd191;
  localparam [PGW_TAP_W-1:0] COLUMN_MID = 7'd64;
  localparam [PGW_TAP_W-1:0] CODE_MAX = 7'd127;
  localparam [PGW_LANES-1:0] LANE0 = {{(PGW_LANES - 1) {1'b0}}, 1'b1};
  localparam [PGW_LANES-1:0] CA_LANES = {{(PGW_LANES - PGW_CA_W) {1'b0}}, {PGW_CA_W{1'b1}}};

  input wire clk;
  input wire rst_n;

  // Configuration sampled by the step control
  input wire [PGW_CNT_W-1:0] cfg_trials;
  input wire [PGW_TAP_W-1:0] cfg_seed;
  input wire [PGW_CA_W-1:0] cfg_cs_pattern;
  input wire [PGW_VROW_W-1:0] cfg_row_first;
  input wire [PGW_VROW_W-1:0] cfg_row_last;
  input wire [PGW_VCODE_W-1:0] cfg_vref_start;
  input wire [1:0] cfg_vref_step;
  input wire [FB_LANES_W-1:0] cfg_fb_lanes;

  // Control
  input wire sweep_start;
  input wire sweep_stop;
  input wire sweep_prime;
  output wire sweep_prime_done;
  output wire sweep_busy;
  output wire sweep_done;
  output wire [PGW_ERR_W-1:0] sweep_err;
  output wire sweep_vload_req;
  output wire [PGW_VCODE_W-1:0] sweep_vload_code;
  output wire sweep_vload_pick;
  input wire vload_done;
  output wire [PGW_VCODE_W-1:0] sweep_vref_code;
  output wire [PGW_CA_W*PGW_TAP_W-1:0] sweep_final_ca;
  output wire [PGW_TAP_W-1:0] sweep_cs_code;
  output wire [RECORD_W-1:0] sweep_record;
  output wire [31:0] sweep_edge_info;

  // Command port
  output wire sweep_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_CA_W-1:0] sweep_cmd_ca;
  input wire rsp_valid;
  input wire [15:0] rsp_data;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;

  // Delay register port
  output wire sweep_dly_valid;
  input wire dly_req_ready;
  output wire [2:0] sweep_dly_op;
  output wire [PGW_GRP_W-1:0] sweep_dly_group;
  output wire [PGW_LANES-1:0] sweep_dly_mask;
  output wire [PGW_LANE_CODES_W-1:0] sweep_dly_codes;
  input wire dly_rsp_valid;

  // Edge search
  output wire sweep_edge_start;
  output wire sweep_edge_abort;
  output wire [PGW_LANES-1:0] sweep_edge_lane_en;
  output wire [PGW_LANE_CODES_W-1:0] sweep_edge_seed;
  input wire edge_busy;
  input wire prb_req_valid;
  output wire sweep_prb_req_ready;
  input wire [PGW_LANES-1:0] prb_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] prb_req_codes;
  output wire sweep_prb_rsp_valid;
  output wire [PGW_LANE_CNT_W-1:0] sweep_prb_rsp_count;
  input wire edge_done;
  // Only the six CA lanes of the results are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGW_LANE_CODES_W-1:0] edge_left;
  input wire [PGW_LANE_CODES_W-1:0] edge_right;
  input wire [PGW_LANE_CODES_W-1:0] edge_centre;
  input wire [PGW_LANE_STAT_W-1:0] edge_status;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pattern unit
  output wire sweep_pat_start;
  output wire sweep_pat_clear;
  input wire gen_valid;
  output wire sweep_gen_ready;
  input wire [PGW_BEATS*PGW_LANES-1:0] gen_data;
  output wire sweep_cmp_valid;
  output wire [PGW_CA_W-1:0] sweep_cmp_ca;
  input wire res_valid;
  input wire [PGW_LANE_CNT_W-1:0] res_count;
  input wire [PGW_CNT_W-1:0] res_all_count;

  // Eye engine
  output wire sweep_eye_row_we;
  output wire [PGW_VROW_W-1:0] sweep_eye_row_addr;
  output wire [15:0] sweep_eye_row_data;
  output wire sweep_eye_row_clear;
  output wire sweep_eye_req;
  output wire [PGW_CNT_W-1:0] sweep_eye_trials;
  output wire sweep_eye_cancel;
  input wire eye_row_lock;
  input wire eye_done;
  input wire [PGW_VROW_W-1:0] eye_res_row;
  input wire [PGW_TAP_W-1:0] eye_res_col;
  input wire [3:0] eye_res_max;
  input wire eye_res_no_eye;

  // Search phases
  localparam integer PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_CS = 3'd0;
  localparam [PHASE_W-1:0] PH_DESKEW = 3'd1;
  localparam [PHASE_W-1:0] PH_ROW = 3'd2;
  localparam [PHASE_W-1:0] PH_RECENTER = 3'd3;
  localparam [PHASE_W-1:0] PH_CS_RECENTER = 3'd4;

  // Probe modes
  localparam [1:0] MODE_CS = 2'd0;
  localparam [1:0] MODE_BITS = 2'd1;
  localparam [1:0] MODE_COLUMN = 2'd2;

  // Sweep states
  localparam integer STATE_W = 5;
  localparam [STATE_W-1:0] W_IDLE = 5'd0;
  localparam [STATE_W-1:0] W_PRIME = 5'd1;
  localparam [STATE_W-1:0] W_EDGE_START = 5'd2;
  localparam [STATE_W-1:0] W_SEARCH = 5'd3;
  localparam [STATE_W-1:0] W_JUDGE = 5'd4;
  localparam [STATE_W-1:0] W_CS_WRITE = 5'd5;
  localparam [STATE_W-1:0] W_CS_APPLY = 5'd6;
  localparam [STATE_W-1:0] W_ROW_CLEAR = 5'd7;
  localparam [STATE_W-1:0] W_ROW_MAP = 5'd8;
  localparam [STATE_W-1:0] W_ROW_VREF = 5'd9;
  localparam [STATE_W-1:0] W_ROW_WRITE = 5'd10;
  localparam [STATE_W-1:0] W_EYE_REQ = 5'd11;
  localparam [STATE_W-1:0] W_EYE_WAIT = 5'd12;
  localparam [STATE_W-1:0] W_PICK_MAP = 5'd13;
  localparam [STATE_W-1:0] W_PICK_VREF = 5'd14;
  localparam [STATE_W-1:0] W_RC_SEED = 5'd15;
  localparam [STATE_W-1:0] W_FIN_WRITE = 5'd16;
  localparam [STATE_W-1:0] W_MIR_WRITE = 5'd17;
  localparam [STATE_W-1:0] W_FIN_APPLY = 5'd18;
  localparam [STATE_W-1:0] W_FINISH = 5'd19;

  integer i;

  reg [STATE_W-1:0] state_q;
  reg act_q;
  reg [PHASE_W-1:0] phase_q;
  reg [1:0] map_wait_q;
  reg done_q;
  reg [PGW_ERR_W-1:0] err_q;

  // Edge search control
  reg edge_start_q;
  reg edge_abort_q;
  reg pat_clear_q;
  reg [PGW_LANES-1:0] lane_en_q;
  reg [PGW_LANE_CODES_W-1:0] seed_q;
  reg prime_q;
  reg clip_clear_q;

  // Results kept through the step
  reg [DESKEW_W-1:0] deskew_q;
  reg [DESKEW_W-1:0] final_q;
  reg [PGW_TAP_W-1:0] cs_centre_q;
  reg [SLOT_WORD_W-1:0] cs_edges_q;
  reg [PGW_CA_W*SLOT_WORD_W-1:0] ca_edges_q;
  reg [31:0] edge_info_q;

  // Sweep state
  reg [PGW_VROW_W-1:0] row_q;
  reg [PGW_TAP_W-1:0] seed_col_q;
  reg [ROWS_W-1:0] rows_q;
  reg [PGW_VCODE_W-1:0] row_step_q;
  reg [PGW_VCODE_W-1:0] row_code_q;
  reg [PGW_VCODE_W-1:0] pick_code_q;
  reg [PGW_VROW_W-1:0] pick_row_q;
  reg [PGW_TAP_W-1:0] pick_col_q;
  reg [3:0] pick_max_q;
  reg pick_no_eye_q;

  // Eye engine requests
  reg row_we_q;
  reg [PGW_VROW_W-1:0] row_addr_q;
  reg [15:0] row_data_q;
  reg row_clear_q;
  reg eye_req_q;
  reg eye_cancel_q;
  reg eye_pending_q;
  reg vload_req_q;
  reg [PGW_VCODE_W-1:0] vload_code_q;

  // Own delay requests
  reg dly_valid_q;
  reg dly_wait_q;
  reg [2:0] dly_op_q;
  reg [PGW_GRP_W-1:0] dly_group_q;
  reg [PGW_LANES-1:0] dly_mask_q;
  reg [PGW_LANE_CODES_W-1:0] dly_codes_q;

  // Probe engine
  wire probe_prime_done;
  wire probe_clip;
  wire probe_busy;
  wire probe_dly_valid;
  wire [2:0] probe_dly_op;
  wire [PGW_GRP_W-1:0] probe_dly_group;
  wire [PGW_LANES-1:0] probe_dly_mask;
  wire [PGW_LANE_CODES_W-1:0] probe_dly_codes;
  wire probe_on = (state_q == W_SEARCH);
  wire cs_phase = (phase_q == PH_CS) || (phase_q == PH_CS_RECENTER);
  wire [1:0] probe_mode = cs_phase ? MODE_CS : ((phase_q == PH_ROW) ? MODE_COLUMN : MODE_BITS);

  wire dly_hs = dly_valid_q && dly_req_ready;
  wire dly_idle = !dly_valid_q && !dly_wait_q;
  wire search_end = (state_q == W_SEARCH) && edge_done;

  // Lane 0 and the failure flags of the lockstep lanes
  wire [PGW_STAT_W-1:0] flags0 = edge_status[0+:PGW_STAT_W];
  wire [PGW_TAP_W-1:0] left0 = edge_left[0+:PGW_TAP_W];
  wire [PGW_TAP_W-1:0] right0 = edge_right[0+:PGW_TAP_W];
  wire [PGW_TAP_W-1:0] centre0 = edge_centre[0+:PGW_TAP_W];
  reg any_no_pass;
  reg any_bound;
  always @(*) begin
    any_no_pass = 1'b0;
    any_bound   = 1'b0;
    for (i = 0; i < PGW_CA_W; i = i + 1) begin
      any_no_pass = any_no_pass | edge_status[i*PGW_STAT_W+PGW_EST_NO_PASS];
      any_bound   = any_bound | edge_status[i*PGW_STAT_W+PGW_EST_BOUND];
    end
  end
  wire row_empty = flags0[PGW_EST_NO_PASS] || flags0[PGW_EST_BOUND];
  wire row_clip = probe_clip || flags0[PGW_EST_CLIP_LO] || flags0[PGW_EST_CLIP_HI];

  // Seed each bit at its deskewed code plus the chosen offset
  reg [PGW_LANE_CODES_W-1:0] recentre_seed;
  reg [SUM_W-1:0] seed_sum;
  always @(*) begin
    recentre_seed = {PGW_LANE_CODES_W{1'b0}};
    seed_sum = {SUM_W{1'b0}};
    for (i = 0; i < PGW_CA_W; i = i + 1) begin
      seed_sum = {1'b0, deskew_q[i*PGW_TAP_W+:PGW_TAP_W]} + {1'b0, pick_col_q};
      if (seed_sum < OFFSET_ZERO) begin
        recentre_seed[i*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b0}};
      end else if (seed_sum > OFFSET_TOP) begin
        recentre_seed[i*PGW_TAP_W+:PGW_TAP_W] = CODE_MAX;
      end else begin
        recentre_seed[i*PGW_TAP_W+:PGW_TAP_W] = seed_sum[PGW_TAP_W-1:0] -
            OFFSET_ZERO[PGW_TAP_W-1:0];
      end
    end
  end

  // Map the row to its VREF(CA) code over two stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_step_q <= {PGW_VCODE_W{1'b0}};
      row_code_q <= {PGW_VCODE_W{1'b0}};
    end else begin
      row_step_q <= (cfg_vref_step[0] ? {1'b0, row_q} : {PGW_VCODE_W{1'b0}}) +
          (cfg_vref_step[1] ? {row_q, 1'b0} : {PGW_VCODE_W{1'b0}});
      row_code_q <= cfg_vref_start + row_step_q;
    end
  end

  // Wait for the delay unit's response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_wait_q <= 1'b0;
    end else begin
      dly_wait_q <= (dly_wait_q || dly_hs) && !dly_rsp_valid;
    end
  end

  // Sweep sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= W_IDLE;
      act_q <= 1'b0;
      phase_q <= PH_CS;
      map_wait_q <= 2'd0;
      done_q <= 1'b0;
      err_q <= PGW_ERR_NONE;
      edge_start_q <= 1'b0;
      edge_abort_q <= 1'b0;
      pat_clear_q <= 1'b0;
      lane_en_q <= {PGW_LANES{1'b0}};
      seed_q <= {PGW_LANE_CODES_W{1'b0}};
      prime_q <= 1'b0;
      clip_clear_q <= 1'b0;
      deskew_q <= {DESKEW_W{1'b0}};
      final_q <= {DESKEW_W{1'b0}};
      cs_centre_q <= {PGW_TAP_W{1'b0}};
      cs_edges_q <= {SLOT_WORD_W{1'b0}};
      ca_edges_q <= {(PGW_CA_W * SLOT_WORD_W) {1'b0}};
      edge_info_q <= 32'd0;
      row_q <= {PGW_VROW_W{1'b0}};
      seed_col_q <= COLUMN_MID;
      rows_q <= {ROWS_W{1'b0}};
      pick_code_q <= {PGW_VCODE_W{1'b0}};
      pick_row_q <= {PGW_VROW_W{1'b0}};
      pick_col_q <= {PGW_TAP_W{1'b0}};
      pick_max_q <= 4'd0;
      pick_no_eye_q <= 1'b0;
      row_we_q <= 1'b0;
      row_addr_q <= {PGW_VROW_W{1'b0}};
      row_data_q <= 16'd0;
      row_clear_q <= 1'b0;
      eye_req_q <= 1'b0;
      eye_cancel_q <= 1'b0;
      eye_pending_q <= 1'b0;
      vload_req_q <= 1'b0;
      vload_code_q <= {PGW_VCODE_W{1'b0}};
      dly_valid_q <= 1'b0;
      dly_op_q <= PGW_DLY_WRITE;
      dly_group_q <= PGW_GRP_CA;
      dly_mask_q <= {PGW_LANES{1'b0}};
      dly_codes_q <= {PGW_LANE_CODES_W{1'b0}};
    end else begin
      done_q <= 1'b0;
      edge_start_q <= 1'b0;
      edge_abort_q <= 1'b0;
      pat_clear_q <= 1'b0;
      prime_q <= 1'b0;
      clip_clear_q <= 1'b0;
      row_we_q <= 1'b0;
      row_clear_q <= 1'b0;
      eye_req_q <= 1'b0;
      eye_cancel_q <= 1'b0;
      vload_req_q <= 1'b0;
      if (eye_done) begin
        eye_pending_q <= 1'b0;
      end
      if (dly_hs) begin
        dly_valid_q <= 1'b0;
      end

      if (sweep_stop) begin
        // Cancel the search, the pattern run and any eye job, and start
        // nothing new. A presented code write stays up until it is taken.
        state_q <= W_IDLE;
        act_q <= 1'b0;
        edge_abort_q <= 1'b1;
        pat_clear_q <= 1'b1;
        eye_cancel_q <= eye_pending_q && !eye_done;
        eye_pending_q <= 1'b0;
      end else begin
        case (state_q)
          W_IDLE: begin
            if (sweep_start) begin
              err_q <= PGW_ERR_NONE;
              phase_q <= PH_CS;
              lane_en_q <= LANE0;
              seed_q <= {PGW_LANES{cfg_seed}};
              prime_q <= 1'b1;
              state_q <= W_PRIME;
            end
          end

          // Prime the CS feedback reference
          W_PRIME: begin
            if (probe_prime_done) begin
              state_q <= W_EDGE_START;
            end
          end

          W_EDGE_START: begin
            edge_start_q <= 1'b1;
            clip_clear_q <= 1'b1;
            state_q <= W_SEARCH;
          end

          W_SEARCH: begin
            if (search_end) begin
              edge_info_q <= {4'd0, flags0, 1'b0, centre0, 1'b0, right0, 1'b0, left0};
              state_q <= W_JUDGE;
            end
          end

          // Judge the finished search of the phase
          W_JUDGE: begin
            act_q <= 1'b0;
            case (phase_q)
              PH_CS, PH_CS_RECENTER: begin
                if (flags0[PGW_EST_NO_PASS]) begin
                  err_q   <= PGW_ERR_NO_PASS;
                  state_q <= W_FINISH;
                end else if (flags0[PGW_EST_BOUND]) begin
                  err_q   <= PGW_ERR_BOUND;
                  state_q <= W_FINISH;
                end else begin
                  cs_centre_q <= centre0;
                  cs_edges_q <= {flags0[PGW_EST_CLIP_HI], right0, flags0[PGW_EST_CLIP_LO], left0};
                  state_q <= W_CS_WRITE;
                end
              end

              PH_ROW: begin
                row_data_q <= {row_empty, row_clip, right0, left0};
                if (!row_empty) begin
                  seed_col_q <= centre0;
                  rows_q <= rows_q + 1'b1;
                end
                state_q <= W_ROW_WRITE;
              end

              default: begin
                if (any_no_pass) begin
                  err_q   <= PGW_ERR_NO_PASS;
                  state_q <= W_FINISH;
                end else if (any_bound) begin
                  err_q   <= PGW_ERR_BOUND;
                  state_q <= W_FINISH;
                end else if (phase_q == PH_DESKEW) begin
                  deskew_q <= edge_centre[DESKEW_W-1:0];
                  state_q  <= W_ROW_CLEAR;
                end else begin
                  final_q <= edge_centre[DESKEW_W-1:0];
                  for (i = 0; i < PGW_CA_W; i = i + 1) begin
                    ca_edges_q[i*SLOT_WORD_W+:SLOT_WORD_W] <= {
                      edge_status[i*PGW_STAT_W+PGW_EST_CLIP_HI],
                      edge_right[i*PGW_TAP_W+:PGW_TAP_W],
                      edge_status[i*PGW_STAT_W+PGW_EST_CLIP_LO],
                      edge_left[i*PGW_TAP_W+:PGW_TAP_W]
                    };
                  end
                  state_q <= W_FIN_WRITE;
                end
              end
            endcase
          end

          // Write and apply the CS centre, then deskew or end
          W_CS_WRITE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_CS;
              dly_mask_q <= LANE0;
              dly_codes_q <= {PGW_LANES{cs_centre_q}};
              act_q <= 1'b1;
            end else if (dly_idle) begin
              state_q <= W_CS_APPLY;
              act_q   <= 1'b0;
            end
          end

          W_CS_APPLY: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_APPLY;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              act_q <= 1'b0;
              if (phase_q == PH_CS_RECENTER) begin
                state_q <= W_FINISH;
              end else begin
                phase_q <= PH_DESKEW;
                lane_en_q <= CA_LANES;
                seed_q <= {PGW_LANES{cfg_seed}};
                state_q <= W_EDGE_START;
              end
            end
          end

          // Clear the row store and start at the first row
          W_ROW_CLEAR: begin
            if (!eye_row_lock) begin
              row_clear_q <= 1'b1;
              row_q <= cfg_row_first;
              seed_col_q <= COLUMN_MID;
              rows_q <= {ROWS_W{1'b0}};
              phase_q <= PH_ROW;
              lane_en_q <= LANE0;
              map_wait_q <= 2'd0;
              state_q <= W_ROW_MAP;
            end
          end

          // Let the row code settle, then load it
          W_ROW_MAP: begin
            map_wait_q <= map_wait_q + 1'b1;
            if (map_wait_q == 2'd2) begin
              vload_req_q <= 1'b1;
              vload_code_q <= row_code_q;
              state_q <= W_ROW_VREF;
            end
          end

          W_ROW_VREF: begin
            if (vload_done) begin
              seed_q  <= {PGW_LANES{seed_col_q}};
              state_q <= W_EDGE_START;
            end
          end

          // Write the row entry and go on
          W_ROW_WRITE: begin
            if (!eye_row_lock) begin
              row_we_q   <= 1'b1;
              row_addr_q <= row_q;
              map_wait_q <= 2'd0;
              if (row_q >= cfg_row_last) begin
                state_q <= W_EYE_REQ;
              end else begin
                row_q   <= row_q + 1'b1;
                state_q <= W_ROW_MAP;
              end
            end
          end

          // Ask for the eye job, or fail when every row was empty
          W_EYE_REQ: begin
            if (rows_q == {ROWS_W{1'b0}}) begin
              err_q   <= PGW_ERR_NO_PASS;
              state_q <= W_FINISH;
            end else if (!eye_row_lock && !row_we_q) begin
              eye_req_q <= 1'b1;
              eye_pending_q <= 1'b1;
              state_q <= W_EYE_WAIT;
            end
          end

          W_EYE_WAIT: begin
            if (eye_done && eye_pending_q) begin
              pick_row_q <= eye_res_row;
              pick_col_q <= eye_res_col;
              pick_max_q <= eye_res_max;
              pick_no_eye_q <= eye_res_no_eye;
              if (eye_res_no_eye) begin
                err_q   <= PGW_ERR_NO_EYE;
                state_q <= W_FINISH;
              end else begin
                row_q <= eye_res_row;
                map_wait_q <= 2'd0;
                state_q <= W_PICK_MAP;
              end
            end
          end

          // Load the chosen VREF(CA)
          W_PICK_MAP: begin
            map_wait_q <= map_wait_q + 1'b1;
            if (map_wait_q == 2'd2) begin
              vload_req_q <= 1'b1;
              vload_code_q <= row_code_q;
              pick_code_q <= row_code_q;
              state_q <= W_PICK_VREF;
            end
          end

          W_PICK_VREF: begin
            if (vload_done) begin
              state_q <= W_RC_SEED;
            end
          end

          W_RC_SEED: begin
            phase_q <= PH_RECENTER;
            lane_en_q <= CA_LANES;
            seed_q <= recentre_seed;
            state_q <= W_EDGE_START;
          end

          // Write the final CA codes and the VREF(CA) mirror, then apply
          W_FIN_WRITE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_CA;
              dly_mask_q <= CA_LANES;
              dly_codes_q <= {{(PGW_LANE_CODES_W - DESKEW_W) {1'b0}}, final_q};
              act_q <= 1'b1;
            end else if (dly_idle) begin
              state_q <= W_MIR_WRITE;
              act_q   <= 1'b0;
            end
          end

          W_MIR_WRITE: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_WRITE;
              dly_group_q <= PGW_GRP_VREF_CA;
              dly_mask_q <= LANE0;
              dly_codes_q <= {PGW_LANES{pick_code_q}};
              act_q <= 1'b1;
            end else if (dly_idle) begin
              state_q <= W_FIN_APPLY;
              act_q   <= 1'b0;
            end
          end

          // Centre CS again at the final CA codes, from its first centre
          W_FIN_APPLY: begin
            if (!act_q) begin
              dly_valid_q <= 1'b1;
              dly_op_q <= PGW_DLY_APPLY;
              act_q <= 1'b1;
            end else if (dly_idle) begin
              phase_q <= PH_CS_RECENTER;
              lane_en_q <= LANE0;
              seed_q <= {PGW_LANES{cs_centre_q}};
              prime_q <= 1'b1;
              state_q <= W_PRIME;
              act_q <= 1'b0;
            end
          end

          // Report to the step control once the engines are quiet
          W_FINISH: begin
            if (!probe_busy && !edge_busy && dly_idle) begin
              done_q  <= 1'b1;
              state_q <= W_IDLE;
            end
          end

          default: begin
            state_q <= W_IDLE;
            act_q   <= 1'b0;
          end
        endcase
      end
    end
  end

  pgw_cbt_probe u_probe (
      .clk(clk),
      .rst_n(rst_n),
      .probe_mode(probe_mode),
      .probe_enable(probe_on),
      .probe_stop(sweep_stop),
      .probe_prime(prime_q || sweep_prime),
      .probe_prime_done(probe_prime_done),
      .probe_clip_clear(clip_clear_q),
      .probe_clip(probe_clip),
      .probe_busy(probe_busy),
      .cfg_trials(cfg_trials),
      .cfg_cs_pattern(cfg_cs_pattern),
      .cfg_fb_lanes(cfg_fb_lanes),
      .cfg_deskew(deskew_q),
      .prb_req_valid(prb_req_valid),
      .probe_prb_req_ready(sweep_prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .probe_prb_rsp_valid(sweep_prb_rsp_valid),
      .probe_prb_rsp_count(sweep_prb_rsp_count),
      .probe_pat_start(sweep_pat_start),
      .gen_valid(gen_valid),
      .probe_gen_ready(sweep_gen_ready),
      .gen_data(gen_data),
      .probe_cmp_valid(sweep_cmp_valid),
      .probe_cmp_ca(sweep_cmp_ca),
      .res_valid(res_valid),
      .res_count(res_count),
      .res_all_count(res_all_count),
      .probe_cmd_valid(sweep_cmd_valid),
      .cmd_ready(cmd_ready),
      .probe_cmd_ca(sweep_cmd_ca),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .phy_dq_sample(phy_dq_sample),
      .probe_dly_valid(probe_dly_valid),
      .dly_req_ready(dly_req_ready && !dly_valid_q),
      .probe_dly_op(probe_dly_op),
      .probe_dly_group(probe_dly_group),
      .probe_dly_mask(probe_dly_mask),
      .probe_dly_codes(probe_dly_codes),
      .dly_rsp_valid(dly_rsp_valid)
  );

  // Control outputs
  assign sweep_busy = (state_q != W_IDLE) || probe_busy || !dly_idle || edge_busy ||
      edge_abort_q || eye_cancel_q;
  assign sweep_done = done_q;
  assign sweep_prime_done = probe_prime_done;
  assign sweep_err = err_q;
  assign sweep_vload_req = vload_req_q;
  assign sweep_vload_code = vload_code_q;
  assign sweep_vload_pick = (state_q == W_PICK_VREF);
  assign sweep_vref_code = pick_code_q;
  assign sweep_edge_info = edge_info_q;

  // Result slots 54 to 62
  assign sweep_record = {
    cs_edges_q,
    ca_edges_q,
    {1'b0, rows_q, 3'd0, pick_no_eye_q, pick_max_q},
    {1'b0, pick_col_q, 2'd0, pick_row_q}
  };

  // Delay register port, own requests ahead of the probe engine's
  assign sweep_dly_valid = dly_valid_q || probe_dly_valid;
  assign sweep_dly_op = dly_valid_q ? dly_op_q : probe_dly_op;
  assign sweep_dly_group = dly_valid_q ? dly_group_q : probe_dly_group;
  assign sweep_dly_mask = dly_valid_q ? dly_mask_q : probe_dly_mask;
  assign sweep_dly_codes = dly_valid_q ? dly_codes_q : probe_dly_codes;

  // Edge search outputs
  assign sweep_edge_start = edge_start_q;
  assign sweep_edge_abort = edge_abort_q;
  assign sweep_edge_lane_en = lane_en_q;
  assign sweep_edge_seed = seed_q;
  assign sweep_pat_clear = pat_clear_q;

  // Eye engine outputs
  assign sweep_eye_row_we = row_we_q;
  assign sweep_eye_row_addr = row_addr_q;
  assign sweep_eye_row_data = row_data_q;
  assign sweep_eye_row_clear = row_clear_q;
  assign sweep_eye_req = eye_req_q;
  assign sweep_eye_trials = cfg_trials;
  assign sweep_eye_cancel = eye_cancel_q;

  // Final codes
  assign sweep_final_ca = final_q;
  assign sweep_cs_code = cs_centre_q;

endmodule
