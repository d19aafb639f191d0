// DQ searches and VREF sweeps

module pgw_dqt_sweep (
    clk,
    rst_n,
    cfg_write,
    cfg_trials,
    cfg_seed,
    cfg_row_first,
    cfg_row_last,
    cfg_vref_start,
    cfg_vref_step,
    cfg_deskew,
    cfg_column,
    sweep_start,
    sweep_mode,
    sweep_stop,
    sweep_busy,
    sweep_done,
    sweep_err,
    sweep_final,
    sweep_vref_code,
    sweep_column,
    ref_hold,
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
    sweep_probe_valid,
    dqp_ready,
    sweep_probe_kind,
    sweep_probe_vcode,
    sweep_probe_mask,
    sweep_probe_codes,
    sweep_probe_stop,
    sweep_probe_open,
    sweep_probe_row,
    dqp_busy,
    dqp_rsp_valid,
    dqp_rsp_count,
    dqp_rsp_all,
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
    eye_res_no_eye
);

  `include "pgw_defs.vh"

  localparam integer ROWS_W = PGW_VROW_W + 1;
  localparam integer SUM_W = PGW_TAP_W + 1;
  localparam [SUM_W-1:0] OFFSET_ZERO = 8'd64;
  localparam [SUM_W-1:0] OFFSET_TOP = 8'd191;
  localparam [PGW_TAP_W-1:0] COLUMN_MID = 7'd64;
  localparam [PGW_TAP_W-1:0] CODE_MAX = 7'd127;
  localparam [PGW_LANES-1:0] LANE0 = {{(PGW_LANES - 1) {1'b0}}, 1'b1};
  localparam [PGW_LANES-1:0] ALL_LANES = {PGW_LANES{1'b1}};

  // Sweep modes, a deskew otherwise
  localparam [1:0] MODE_SWEEP = 2'd1;
  localparam [1:0] MODE_RECENTRE = 2'd2;

  // Probe kinds
  localparam [1:0] KIND_READ = 2'd0;
  localparam [1:0] KIND_WRITE = 2'd1;
  localparam [1:0] KIND_HVREF = 2'd2;
  localparam [1:0] KIND_DVREF = 2'd3;

  input wire clk;
  input wire rst_n;

  // Configuration held by the step control
  input wire cfg_write;
  input wire [PGW_CNT_W-1:0] cfg_trials;
  input wire [PGW_TAP_W-1:0] cfg_seed;
  input wire [PGW_VROW_W-1:0] cfg_row_first;
  input wire [PGW_VROW_W-1:0] cfg_row_last;
  input wire [PGW_VCODE_W-1:0] cfg_vref_start;
  input wire [1:0] cfg_vref_step;
  input wire [PGW_LANE_CODES_W-1:0] cfg_deskew;
  input wire [PGW_TAP_W-1:0] cfg_column;

  // Control
  input wire sweep_start;
  input wire [1:0] sweep_mode;
  input wire sweep_stop;
  output wire sweep_busy;
  output wire sweep_done;
  output wire [PGW_ERR_W-1:0] sweep_err;
  output wire [PGW_LANE_CODES_W-1:0] sweep_final;
  output wire [PGW_VCODE_W-1:0] sweep_vref_code;
  output wire [PGW_TAP_W-1:0] sweep_column;
  input wire ref_hold;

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
  // Only lane 0's edges are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGW_LANE_CODES_W-1:0] edge_left;
  input wire [PGW_LANE_CODES_W-1:0] edge_right;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PGW_LANE_CODES_W-1:0] edge_centre;
  input wire [PGW_LANE_STAT_W-1:0] edge_status;

  // Probe unit
  output wire sweep_probe_valid;
  input wire dqp_ready;
  output wire [1:0] sweep_probe_kind;
  output wire [PGW_VCODE_W-1:0] sweep_probe_vcode;
  output wire [PGW_LANES-1:0] sweep_probe_mask;
  output wire [PGW_LANE_CODES_W-1:0] sweep_probe_codes;
  output wire sweep_probe_stop;
  output wire sweep_probe_open;
  output wire sweep_probe_row;
  input wire dqp_busy;
  input wire dqp_rsp_valid;
  input wire [PGW_LANE_CNT_W-1:0] dqp_rsp_count;
  input wire [PGW_CNT_W-1:0] dqp_rsp_all;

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
  input wire eye_res_no_eye;

  // Search phases
  localparam [1:0] PH_DESKEW = 2'd0;
  localparam [1:0] PH_ROW = 2'd1;
  localparam [1:0] PH_RECENTRE = 2'd2;

  // Sweep states
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] W_IDLE = 4'd0;
  localparam [STATE_W-1:0] W_EDGE_START = 4'd1;
  localparam [STATE_W-1:0] W_SEARCH = 4'd2;
  localparam [STATE_W-1:0] W_JUDGE = 4'd3;
  localparam [STATE_W-1:0] W_ROW_CLEAR = 4'd4;
  localparam [STATE_W-1:0] W_ROW_MAP = 4'd5;
  localparam [STATE_W-1:0] W_ROW_VREF = 4'd6;
  localparam [STATE_W-1:0] W_ROW_WRITE = 4'd7;
  localparam [STATE_W-1:0] W_EYE_REQ = 4'd8;
  localparam [STATE_W-1:0] W_EYE_WAIT = 4'd9;
  localparam [STATE_W-1:0] W_PICK_MAP = 4'd10;
  localparam [STATE_W-1:0] W_PICK_VREF = 4'd11;
  localparam [STATE_W-1:0] W_RC_SEED = 4'd12;
  localparam [STATE_W-1:0] W_FINISH = 4'd13;
  localparam [STATE_W-1:0] W_MID_MAP = 4'd14;
  localparam [STATE_W-1:0] W_MID_VREF = 4'd15;

  // Probe request states
  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_PRESENT = 3'd1;
  localparam [2:0] P_WAIT = 3'd2;
  localparam [2:0] P_DRAIN = 3'd3;
  localparam [2:0] P_ANSWER = 3'd4;

  integer i;

  reg [STATE_W-1:0] state_q;
  reg [1:0] phase_q;
  reg [1:0] map_wait_q;
  reg done_q;
  reg [PGW_ERR_W-1:0] err_q;

  // Edge search control
  reg edge_start_q;
  reg edge_abort_q;
  reg [PGW_LANES-1:0] lane_en_q;
  reg [PGW_LANE_CODES_W-1:0] seed_q;

  // Results kept through the step
  reg [PGW_LANE_CODES_W-1:0] final_q;

  // Sweep state
  reg [PGW_VROW_W-1:0] row_q;
  reg [PGW_TAP_W-1:0] seed_col_q;
  reg [ROWS_W-1:0] rows_q;
  reg [PGW_VCODE_W-1:0] row_step_q;
  reg [PGW_VCODE_W-1:0] row_code_q;
  reg [PGW_VCODE_W-1:0] pick_code_q;
  reg [PGW_TAP_W-1:0] pick_col_q;
  reg row_clip_q;

  // Eye engine requests
  reg row_we_q;
  reg [PGW_VROW_W-1:0] row_addr_q;
  reg [15:0] row_data_q;
  reg row_clear_q;
  reg eye_req_q;
  reg eye_cancel_q;
  reg eye_pending_q;

  // Probe requests
  reg [2:0] prq_q;
  reg prq_edge_q;
  reg prq_stop_q;
  reg prq_stopping_q;
  reg [1:0] prq_kind_q;
  reg [PGW_VCODE_W-1:0] prq_vcode_q;
  reg [PGW_LANES-1:0] prq_mask_q;
  reg [PGW_LANE_CODES_W-1:0] prq_codes_q;
  reg [PGW_LANE_CNT_W-1:0] prq_count_q;
  reg prq_rsp_q;
  reg vref_go_q;
  reg vref_done_q;

  wire search_end = (state_q == W_SEARCH) && edge_done;
  wire edge_take = (prq_q == P_IDLE) && !vref_go_q && !ref_hold && !prq_stopping_q &&
      (state_q == W_SEARCH) && prb_req_valid;
  wire vref_take = (prq_q == P_IDLE) && vref_go_q && !ref_hold && !prq_stopping_q;
  wire column_mode = (phase_q == PH_ROW);
  wire [1:0] search_kind = cfg_write ? KIND_WRITE : KIND_READ;
  wire [1:0] vref_kind = cfg_write ? KIND_DVREF : KIND_HVREF;
  // Halve the sum of the first and last rows
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PGW_VROW_W:0] row_sum = {1'b0, cfg_row_first} + {1'b0, cfg_row_last};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PGW_VROW_W-1:0] row_mid = row_sum[PGW_VROW_W:1];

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
    for (i = 0; i < PGW_LANES; i = i + 1) begin
      any_no_pass = any_no_pass | edge_status[i*PGW_STAT_W+PGW_EST_NO_PASS];
      any_bound   = any_bound | edge_status[i*PGW_STAT_W+PGW_EST_BOUND];
    end
  end
  wire row_empty = flags0[PGW_EST_NO_PASS] || flags0[PGW_EST_BOUND];
  wire row_clip = row_clip_q || flags0[PGW_EST_CLIP_LO] || flags0[PGW_EST_CLIP_HI];

  // Add a common offset to every deskewed code, held at the code range
  function automatic [PGW_LANE_CODES_W:0] offset_codes;
    input [PGW_LANE_CODES_W-1:0] deskew;
    input [PGW_TAP_W-1:0] column;
    reg [SUM_W-1:0] sum;
    integer k;
    begin
      offset_codes = {(PGW_LANE_CODES_W + 1) {1'b0}};
      for (k = 0; k < PGW_LANES; k = k + 1) begin
        sum = {1'b0, deskew[k*PGW_TAP_W+:PGW_TAP_W]} + {1'b0, column};
        if (sum < OFFSET_ZERO) begin
          offset_codes[k*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b0}};
          offset_codes[PGW_LANE_CODES_W] = 1'b1;
        end else if (sum > OFFSET_TOP) begin
          offset_codes[k*PGW_TAP_W+:PGW_TAP_W] = CODE_MAX;
          offset_codes[PGW_LANE_CODES_W] = 1'b1;
        end else begin
          offset_codes[k*PGW_TAP_W+:PGW_TAP_W] = sum[PGW_TAP_W-1:0] - OFFSET_ZERO[PGW_TAP_W-1:0];
        end
      end
    end
  endfunction

  wire [PGW_LANE_CODES_W:0] column_codes = offset_codes(cfg_deskew, prb_req_codes[0+:PGW_TAP_W]);
  // A seed held at a limit needs no flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PGW_LANE_CODES_W:0] recentre_seed = offset_codes(cfg_deskew, pick_col_q);
  /* verilator lint_on UNUSEDSIGNAL */

  // Map the row to its VREF code over two stages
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

  // Carry one probe at a time to the probe unit and its answer back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prq_q <= P_IDLE;
      prq_edge_q <= 1'b0;
      prq_stop_q <= 1'b0;
      prq_stopping_q <= 1'b0;
      prq_kind_q <= KIND_READ;
      prq_vcode_q <= {PGW_VCODE_W{1'b0}};
      prq_mask_q <= {PGW_LANES{1'b0}};
      prq_codes_q <= {PGW_LANE_CODES_W{1'b0}};
      prq_count_q <= {PGW_LANE_CNT_W{1'b0}};
      prq_rsp_q <= 1'b0;
      row_clip_q <= 1'b0;
      vref_done_q <= 1'b0;
    end else begin
      prq_rsp_q   <= 1'b0;
      prq_stop_q  <= 1'b0;
      vref_done_q <= 1'b0;
      if (sweep_stop) begin
        prq_stopping_q <= 1'b1;
      end
      if (state_q == W_EDGE_START) begin
        row_clip_q <= 1'b0;
      end
      case (prq_q)
        P_IDLE: begin
          if (prq_stopping_q) begin
            prq_stopping_q <= 1'b0;
          end else if (vref_take) begin
            prq_edge_q <= 1'b0;
            prq_kind_q <= vref_kind;
            prq_vcode_q <= row_code_q;
            prq_mask_q <= {PGW_LANES{1'b0}};
            prq_q <= P_PRESENT;
          end else if (edge_take) begin
            prq_edge_q <= 1'b1;
            prq_kind_q <= search_kind;
            if (column_mode) begin
              prq_mask_q  <= ALL_LANES;
              prq_codes_q <= column_codes[PGW_LANE_CODES_W-1:0];
              if (column_codes[PGW_LANE_CODES_W]) begin
                row_clip_q <= 1'b1;
              end
            end else begin
              prq_mask_q  <= prb_req_mask;
              prq_codes_q <= prb_req_codes;
            end
            prq_q <= P_PRESENT;
          end
        end

        // A presented request stays up until the probe unit takes it
        P_PRESENT: begin
          if (dqp_ready) begin
            prq_q <= P_WAIT;
          end
        end

        P_WAIT: begin
          if (prq_stopping_q) begin
            prq_stop_q <= 1'b1;
            prq_q <= P_DRAIN;
          end else if (dqp_rsp_valid) begin
            if (column_mode) begin
              prq_count_q <= {{(PGW_LANE_CNT_W - PGW_CNT_W) {1'b0}}, dqp_rsp_all};
            end else begin
              prq_count_q <= dqp_rsp_count;
            end
            prq_q <= P_DRAIN;
          end
        end

        P_DRAIN: begin
          if (!dqp_busy) begin
            prq_q <= prq_stopping_q ? P_IDLE : P_ANSWER;
          end
        end

        // Answer nothing once a stop has come, because the search is aborted
        P_ANSWER: begin
          prq_rsp_q <= prq_edge_q && !sweep_stop;
          vref_done_q <= !prq_edge_q && !sweep_stop;
          prq_q <= P_IDLE;
        end

        default: prq_q <= P_IDLE;
      endcase
    end
  end

  // Sweep sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= W_IDLE;
      phase_q <= PH_DESKEW;
      map_wait_q <= 2'd0;
      done_q <= 1'b0;
      err_q <= PGW_ERR_NONE;
      edge_start_q <= 1'b0;
      edge_abort_q <= 1'b0;
      lane_en_q <= {PGW_LANES{1'b0}};
      seed_q <= {PGW_LANE_CODES_W{1'b0}};
      final_q <= {PGW_LANE_CODES_W{1'b0}};
      row_q <= {PGW_VROW_W{1'b0}};
      seed_col_q <= COLUMN_MID;
      rows_q <= {ROWS_W{1'b0}};
      pick_code_q <= {PGW_VCODE_W{1'b0}};
      pick_col_q <= COLUMN_MID;
      row_we_q <= 1'b0;
      row_addr_q <= {PGW_VROW_W{1'b0}};
      row_data_q <= 16'd0;
      row_clear_q <= 1'b0;
      eye_req_q <= 1'b0;
      eye_cancel_q <= 1'b0;
      eye_pending_q <= 1'b0;
      vref_go_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      edge_start_q <= 1'b0;
      edge_abort_q <= 1'b0;
      row_we_q <= 1'b0;
      row_clear_q <= 1'b0;
      eye_req_q <= 1'b0;
      eye_cancel_q <= 1'b0;
      if (eye_done) begin
        eye_pending_q <= 1'b0;
      end
      if (vref_take) begin
        vref_go_q <= 1'b0;
      end

      if (sweep_stop) begin
        // Cancel the search and any eye job, and start nothing new
        state_q <= W_IDLE;
        edge_abort_q <= 1'b1;
        vref_go_q <= 1'b0;
        eye_cancel_q <= eye_pending_q && !eye_done;
        eye_pending_q <= 1'b0;
      end else begin
        case (state_q)
          W_IDLE: begin
            if (sweep_start) begin
              err_q <= PGW_ERR_NONE;
              pick_col_q <= cfg_column;
              case (sweep_mode)
                MODE_SWEEP: begin
                  state_q <= W_ROW_CLEAR;
                end
                MODE_RECENTRE: begin
                  state_q <= W_RC_SEED;
                end
                default: begin
                  row_q <= row_mid;
                  map_wait_q <= 2'd0;
                  state_q <= W_MID_MAP;
                end
              endcase
            end
          end

          // Deskew at the VREF of the middle row
          W_MID_MAP: begin
            map_wait_q <= map_wait_q + 1'b1;
            if (map_wait_q == 2'd2) begin
              vref_go_q <= 1'b1;
              state_q   <= W_MID_VREF;
            end
          end

          W_MID_VREF: begin
            if (vref_done_q) begin
              phase_q <= PH_DESKEW;
              lane_en_q <= ALL_LANES;
              seed_q <= {PGW_LANES{cfg_seed}};
              state_q <= W_EDGE_START;
            end
          end

          W_EDGE_START: begin
            edge_start_q <= 1'b1;
            state_q <= W_SEARCH;
          end

          W_SEARCH: begin
            if (search_end) begin
              state_q <= W_JUDGE;
            end
          end

          // Judge the finished search once its last answer is out
          W_JUDGE: begin
            if (prq_q == P_IDLE) begin
              if (phase_q == PH_ROW) begin
                row_data_q <= {row_empty, row_clip, right0, left0};
                if (!row_empty) begin
                  seed_col_q <= centre0;
                  rows_q <= rows_q + 1'b1;
                end
                state_q <= W_ROW_WRITE;
              end else if (any_no_pass) begin
                err_q   <= PGW_ERR_NO_PASS;
                state_q <= W_FINISH;
              end else if (any_bound) begin
                err_q   <= PGW_ERR_BOUND;
                state_q <= W_FINISH;
              end else begin
                final_q <= edge_centre;
                state_q <= W_FINISH;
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

          // Let the row code settle, then set the row's VREF
          W_ROW_MAP: begin
            map_wait_q <= map_wait_q + 1'b1;
            if (map_wait_q == 2'd2) begin
              vref_go_q <= 1'b1;
              state_q   <= W_ROW_VREF;
            end
          end

          W_ROW_VREF: begin
            if (vref_done_q) begin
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
              pick_col_q <= eye_res_col;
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

          // Set the chosen VREF
          W_PICK_MAP: begin
            map_wait_q <= map_wait_q + 1'b1;
            if (map_wait_q == 2'd2) begin
              vref_go_q <= 1'b1;
              pick_code_q <= row_code_q;
              state_q <= W_PICK_VREF;
            end
          end

          W_PICK_VREF: begin
            if (vref_done_q) begin
              state_q <= W_RC_SEED;
            end
          end

          // Seed each bit at its deskewed code plus the chosen offset
          W_RC_SEED: begin
            phase_q <= PH_RECENTRE;
            lane_en_q <= ALL_LANES;
            seed_q <= recentre_seed[PGW_LANE_CODES_W-1:0];
            state_q <= W_EDGE_START;
          end

          // Report once the engines are quiet
          W_FINISH: begin
            if ((prq_q == P_IDLE) && !edge_busy) begin
              done_q  <= 1'b1;
              state_q <= W_IDLE;
            end
          end

          default: begin
            state_q <= W_IDLE;
          end
        endcase
      end
    end
  end

  // Control outputs
  assign sweep_busy = (state_q != W_IDLE) || (prq_q != P_IDLE) || edge_busy || edge_abort_q ||
      eye_cancel_q || prq_stopping_q;
  assign sweep_done = done_q;
  assign sweep_err = err_q;
  assign sweep_final = final_q;
  assign sweep_vref_code = pick_code_q;
  assign sweep_column = pick_col_q;

  // Edge search outputs
  assign sweep_edge_start = edge_start_q;
  assign sweep_edge_abort = edge_abort_q;
  assign sweep_edge_lane_en = lane_en_q;
  assign sweep_edge_seed = seed_q;
  // Take the search's probe in the clock it is offered, so that a request held
  // back by the refresh arbiter is never half taken
  assign sweep_prb_req_ready = edge_take;
  assign sweep_prb_rsp_valid = prq_rsp_q;
  assign sweep_prb_rsp_count = prq_count_q;

  // Probe unit outputs
  assign sweep_probe_valid = (prq_q == P_PRESENT);
  assign sweep_probe_kind = prq_kind_q;
  assign sweep_probe_vcode = prq_vcode_q;
  assign sweep_probe_mask = prq_mask_q;
  assign sweep_probe_codes = prq_codes_q;
  assign sweep_probe_stop = prq_stop_q;
  assign sweep_probe_open = (prq_q != P_IDLE);
  assign sweep_probe_row = (state_q == W_ROW_VREF);

  // Eye engine outputs
  assign sweep_eye_row_we = row_we_q;
  assign sweep_eye_row_addr = row_addr_q;
  assign sweep_eye_row_data = row_data_q;
  assign sweep_eye_row_clear = row_clear_q;
  assign sweep_eye_req = eye_req_q;
  assign sweep_eye_trials = cfg_trials;
  assign sweep_eye_cancel = eye_cancel_q;

endmodule
