// DQ training probe engine

module pgw_dqt_probe (
    clk,
    rst_n,
    csr_table,
    csr_trials,
    csr_pat_mode,
    csr_pat_seed,
    csr_rdq_cfg,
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
    dqp_commit_dq,
    dqp_commit_rank,
    dqp_commit_code,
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
    dqp_cmd_wrdata,
    dqt_probe_cmd_ready,
    dqt_probe_rsp_valid,
    dqp_dly_req_valid,
    dqp_dly_req_op,
    dqp_dly_req_rank,
    dqp_dly_req_group,
    dqp_dly_req_mask,
    dqp_dly_req_codes,
    dqt_probe_dly_ready,
    dqt_probe_dly_rsp,
    dqp_pat_start,
    dqp_pat_pair,
    dqp_pat_fixed,
    dqp_pat_mode,
    dqp_pat_seed,
    dqp_pat_trials,
    dqp_pat_beats,
    dqp_pat_lanes,
    dqp_pat_lane_en,
    dqp_pat_fix_pattern,
    dqp_pat_fix_invert,
    gen_valid,
    dqp_gen_ready,
    gen_data,
    res_valid,
    res_count,
    res_all_count
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  // Probe kinds
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_READ = 2'd0;
  localparam [KIND_W-1:0] KIND_WRITE = 2'd1;
  localparam [KIND_W-1:0] KIND_HVREF = 2'd2;
  localparam [KIND_W-1:0] KIND_VREF_DQ = 2'd3;

  // Sizes
  localparam integer WORD_W = PGW_BEATS * PGW_LANES;
  localparam integer BURST_W = 2 * WORD_W;
  localparam integer WORDS_W = PGW_CNT_W + 2;
  localparam integer PEND_W = 4;
  localparam integer ROUND_W = 3;
  localparam integer HOLD_W = 8;
  localparam integer FIELD_W = 8;
  localparam integer FIELD_TOP_INT = FIELD_W - 1;
  localparam [PGW_FD_WID_W-1:0] FIELD_TOP = FIELD_TOP_INT[PGW_FD_WID_W-1:0];
  localparam [ROUND_W-1:0] ROUND_MAX = 3'd4;
  localparam [ROUND_W-1:0] ROUND_MIN = 3'd1;
  localparam [PGW_LANES-1:0] LANE0 = {{(PGW_LANES - 1) {1'b0}}, 1'b1};
  localparam [3:0] BEATS_ALL = PGW_BEATS[3:0];
  localparam [4:0] LANES_ALL = PGW_LANES[4:0];

  // Table entries read by the probe
  localparam integer IDX_VREF_DQ_DESC = PGW_TBL_FIELD + {28'd0, PGW_F_VREF_DQ};
  localparam integer VREF_DQ_DESC_LSB = IDX_VREF_DQ_DESC * PGW_TBL_W;
  localparam integer IDX_VREF_DQ_BASE0 = PGW_TBL_FIELD_BASE_SP0 + {28'd0, PGW_F_VREF_DQ};
  localparam integer IDX_VREF_DQ_BASE1 = PGW_TBL_FIELD_BASE_SP1 + {28'd0, PGW_F_VREF_DQ};

  input wire clk;
  input wire rst_n;

  // Configuration, stable while the channel is busy. The probe reads only its
  // own table entries.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PGW_CNT_W-1:0] csr_trials;
  input wire [1:0] csr_pat_mode;
  input wire [22:0] csr_pat_seed;
  input wire [31:0] csr_rdq_cfg;

  // Probe requests of pgw_dqt
  input wire dqt_probe_valid;
  output wire dqp_ready;
  input wire [KIND_W-1:0] dqt_probe_kind;
  input wire dqt_probe_rank;
  input wire dqt_probe_sp;
  input wire [PGW_VCODE_W-1:0] dqt_probe_vcode;
  input wire [PGW_LANES-1:0] dqt_probe_mask;
  input wire [PGW_LANE_CODES_W-1:0] dqt_probe_codes;
  input wire dqt_probe_stop;

  // VREF(DQ) write of a value that the step leaves, in its issue clock
  input wire dqt_probe_commit;
  output reg dqp_commit_dq;
  output wire dqp_commit_rank;
  output wire [PGW_VCODE_W-1:0] dqp_commit_code;
  output wire dqp_busy;
  output wire dqp_rsp_valid;
  output wire [PGW_LANE_CNT_W-1:0] dqp_rsp_count;
  output wire [PGW_CNT_W-1:0] dqp_rsp_all;

  // Commands, passed through pgw_dqt
  output wire dqp_cmd_valid;
  output wire [PGW_OP_W-1:0] dqp_cmd_op;
  output wire dqp_cmd_rank;
  output wire [5:0] dqp_cmd_addr;
  output wire [7:0] dqp_cmd_data;
  output wire [PGW_CA_W-1:0] dqp_cmd_ca;
  output wire [PGW_TIDX_W-1:0] dqp_cmd_wait_idx;
  output wire [BURST_W-1:0] dqp_cmd_wrdata;
  input wire dqt_probe_cmd_ready;
  input wire dqt_probe_rsp_valid;

  // Code writes, passed through pgw_dqt
  output wire dqp_dly_req_valid;
  output wire [PGW_DLY_OP_W-1:0] dqp_dly_req_op;
  output wire dqp_dly_req_rank;
  output wire [PGW_GRP_W-1:0] dqp_dly_req_group;
  output wire [PGW_LANES-1:0] dqp_dly_req_mask;
  output wire [PGW_LANE_CODES_W-1:0] dqp_dly_req_codes;
  input wire dqt_probe_dly_ready;
  input wire dqt_probe_dly_rsp;

  // Pattern unit
  output wire dqp_pat_start;
  output wire dqp_pat_pair;
  output wire dqp_pat_fixed;
  output wire [1:0] dqp_pat_mode;
  output wire [22:0] dqp_pat_seed;
  output wire [PGW_CNT_W-1:0] dqp_pat_trials;
  output wire [3:0] dqp_pat_beats;
  output wire [4:0] dqp_pat_lanes;
  output wire [PGW_LANES-1:0] dqp_pat_lane_en;
  output wire [2*PGW_BEATS-1:0] dqp_pat_fix_pattern;
  output wire [PGW_DQ_W-1:0] dqp_pat_fix_invert;
  input wire gen_valid;
  output wire dqp_gen_ready;
  input wire [WORD_W-1:0] gen_data;
  input wire res_valid;
  input wire [PGW_LANE_CNT_W-1:0] res_count;
  input wire [PGW_CNT_W-1:0] res_all_count;

  // Probe states
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_VREF_MRW = 4'd1;
  localparam [STATE_W-1:0] S_WRITE = 4'd2;
  localparam [STATE_W-1:0] S_APPLY = 4'd3;
  localparam [STATE_W-1:0] S_HOLD = 4'd4;
  localparam [STATE_W-1:0] S_SETTLE = 4'd5;
  localparam [STATE_W-1:0] S_BURSTS = 4'd6;
  localparam [STATE_W-1:0] S_FINISH = 4'd7;
  localparam [STATE_W-1:0] S_ANSWER = 4'd8;
  localparam [STATE_W-1:0] S_DRAIN = 4'd9;

  // Set one field of an MR value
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

  reg [STATE_W-1:0] state_q;
  reg [KIND_W-1:0] kind_q;
  reg rank_q;
  reg [PGW_VCODE_W-1:0] vcode_q;
  reg [PGW_LANES-1:0] mask_q;
  reg [PGW_LANE_CODES_W-1:0] codes_q;
  reg stop_q;

  // Command register
  reg cmd_valid_q;
  reg [PGW_OP_W-1:0] cmd_op_q;
  reg [5:0] cmd_addr_q;
  reg [7:0] cmd_data_q;
  reg [PGW_TIDX_W-1:0] cmd_wait_q;
  reg [BURST_W-1:0] cmd_wrdata_q;
  reg [PEND_W-1:0] pending_q;

  // Delay register request
  reg dly_valid_q;
  reg [PGW_DLY_OP_W-1:0] dly_op_q;
  reg dly_rank_q;
  reg [PGW_GRP_W-1:0] dly_group_q;
  reg [PGW_LANES-1:0] dly_mask_q;
  reg [PGW_LANE_CODES_W-1:0] dly_codes_q;
  reg dly_wait_q;
  reg dly_group_done_q;
  reg dly_apply_done_q;

  // Burst bookkeeping
  reg [PGW_CNT_W:0] sent_q;
  reg [WORDS_W-1:0] handed_q;
  reg [PGW_CNT_W:0] left_q;
  reg writing_q;
  reg [ROUND_W-1:0] wr_left_q;
  reg [ROUND_W-1:0] rd_left_q;
  reg [1:0] buf_words_q;
  reg [BURST_W-1:0] buf_q;
  reg res_seen_q;
  reg [PGW_LANE_CNT_W-1:0] count_q;
  reg [PGW_CNT_W-1:0] all_q;
  reg [HOLD_W-1:0] hold_q;
  reg pat_start_q;

  // Table entries
  wire [PGW_FD_MA_W-1:0] vref_ma = csr_table[VREF_DQ_DESC_LSB+PGW_FD_MA_LSB+:PGW_FD_MA_W];
  wire [PGW_FD_OFS_W-1:0] vref_lowest = csr_table[VREF_DQ_DESC_LSB+PGW_FD_OFS_LSB+:PGW_FD_OFS_W];
  wire [PGW_FD_WID_W-1:0] vref_width = csr_table[VREF_DQ_DESC_LSB+PGW_FD_WID_LSB+:PGW_FD_WID_W];
  wire [FIELD_W-1:0] vref_base_sp0 = csr_table[IDX_VREF_DQ_BASE0*PGW_TBL_W+:FIELD_W];
  wire [FIELD_W-1:0] vref_base_sp1 = csr_table[IDX_VREF_DQ_BASE1*PGW_TBL_W+:FIELD_W];
  wire [FIELD_W-1:0] vref_base = dqt_probe_sp ? vref_base_sp1 : vref_base_sp0;
  wire [PGW_VCODE_W-1:0] op_rd_dqcal = csr_table[PGW_TBL_MPC_RD_DQCAL*PGW_TBL_W+:PGW_VCODE_W];
  wire [PGW_VCODE_W-1:0] op_rd_fifo = csr_table[PGW_TBL_MPC_RD_FIFO*PGW_TBL_W+:PGW_VCODE_W];
  wire [PGW_VCODE_W-1:0] op_wr_fifo = csr_table[PGW_TBL_MPC_WR_FIFO*PGW_TBL_W+:PGW_VCODE_W];
  wire [ROUND_W-1:0] round_entry = csr_table[PGW_TBL_WR_FIFO_BURSTS*PGW_TBL_W+:ROUND_W];
  wire [HOLD_W-1:0] hvref_hold = csr_table[PGW_TBL_T_HVREF*PGW_TBL_W+:HOLD_W];

  // Keep a write-FIFO round within the devices' five FIFO entries
  wire [ROUND_W-1:0] round_max = (round_entry == 3'd0) ? ROUND_MIN :
      ((round_entry > ROUND_MAX) ? ROUND_MAX : round_entry);
  wire [ROUND_W-1:0] round_size = (left_q < {2'b00, round_max}) ? left_q[ROUND_W-1:0] : round_max;

  // Handshakes
  wire take = dqt_probe_valid & (state_q == S_IDLE);
  wire cmd_hs = cmd_valid_q & dqt_probe_cmd_ready;
  wire cmd_free = ~cmd_valid_q | dqt_probe_cmd_ready;
  wire dly_hs = dly_valid_q & dqt_probe_dly_ready;
  wire dly_idle = ~dly_valid_q & ~dly_wait_q;
  wire stopping = stop_q | dqt_probe_stop;
  wire cmds_done = ~cmd_valid_q & (pending_q == {PEND_W{1'b0}});
  wire kind_bursts = (kind_q == KIND_READ) | (kind_q == KIND_WRITE);
  wire in_bursts = (state_q == S_BURSTS);
  wire word_hs = gen_valid & dqp_gen_ready;

  // Take words for the pattern unit's expected-data FIFO
  wire rd_take = in_bursts & (kind_q == KIND_READ);
  wire wr_take = in_bursts & (kind_q == KIND_WRITE) & writing_q & (wr_left_q != 3'd0) &
      (buf_words_q != 2'd2) & ~stopping;

  // Present a read burst once its two expected words are in the FIFO
  wire [WORDS_W-1:0] words_needed = {sent_q, 1'b0} + {{(WORDS_W - 2) {1'b0}}, 2'd2};
  wire rd_next = rd_take & (sent_q != {1'b0, csr_trials}) & (handed_q >= words_needed);
  wire wr_next = in_bursts & (kind_q == KIND_WRITE) & writing_q & (buf_words_q == 2'd2);
  wire back_next = in_bursts & (kind_q == KIND_WRITE) & ~writing_q & (rd_left_q != 3'd0);

  // A stopped write probe still reads back the bursts it has written, so that
  // the devices' write FIFO is empty for the next probe
  wire burst_load = cmd_free & (stopping ? back_next : (rd_next | wr_next | back_next));
  wire flushed = (kind_q != KIND_WRITE) | (~writing_q & (rd_left_q == 3'd0));

  // Find the end of the burst phase
  wire rd_all_sent = (kind_q == KIND_READ) & (sent_q == {1'b0, csr_trials});
  wire wr_all_sent = (kind_q == KIND_WRITE) & ~writing_q & (rd_left_q == 3'd0) &
      (left_q == {(PGW_CNT_W + 1) {1'b0}});
  wire wr_round_end = (kind_q == KIND_WRITE) & ~writing_q & (rd_left_q == 3'd0) &
      (left_q != {(PGW_CNT_W + 1) {1'b0}});

  // Step the probe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      kind_q <= KIND_READ;
      rank_q <= 1'b0;
      vcode_q <= {PGW_VCODE_W{1'b0}};
      mask_q <= {PGW_LANES{1'b0}};
      codes_q <= {PGW_LANE_CODES_W{1'b0}};
      stop_q <= 1'b0;
      hold_q <= {HOLD_W{1'b0}};
      pat_start_q <= 1'b0;
    end else begin
      pat_start_q <= 1'b0;
      if (state_q == S_IDLE) stop_q <= 1'b0;
      else if (dqt_probe_stop) stop_q <= 1'b1;
      if (hold_q != {HOLD_W{1'b0}}) hold_q <= hold_q - 1'b1;

      case (state_q)
        S_IDLE: begin
          if (take) begin
            kind_q <= dqt_probe_kind;
            rank_q <= dqt_probe_rank;
            vcode_q <= dqt_probe_vcode;
            mask_q <= dqt_probe_mask;
            codes_q <= dqt_probe_codes;
            // Start the pattern unit now, so its first words wait ready while the
            // codes are written and applied
            pat_start_q <= (dqt_probe_kind == KIND_READ) || (dqt_probe_kind == KIND_WRITE);
            state_q <= (dqt_probe_kind == KIND_VREF_DQ) ? S_VREF_MRW : S_WRITE;
          end
        end

        // Write the VREF(DQ) field first, so that the settling wait counts from it
        S_VREF_MRW: begin
          if (stopping) state_q <= S_DRAIN;
          else if (cmd_hs) state_q <= S_WRITE;
        end

        S_WRITE: begin
          if (stopping && !dly_valid_q) state_q <= S_DRAIN;
          else if (dly_wait_q && dqt_probe_dly_rsp) state_q <= S_APPLY;
        end

        S_APPLY: begin
          if (stopping && !dly_valid_q) begin
            state_q <= S_DRAIN;
          end else if (dly_wait_q && dqt_probe_dly_rsp) begin
            case (kind_q)
              KIND_HVREF: begin
                hold_q  <= hvref_hold;
                state_q <= S_HOLD;
              end
              KIND_VREF_DQ: state_q <= S_SETTLE;
              default: state_q <= S_BURSTS;
            endcase
          end
        end

        S_HOLD: begin
          if (stopping) state_q <= S_DRAIN;
          else if (hold_q == {HOLD_W{1'b0}}) state_q <= S_FINISH;
        end

        S_SETTLE: begin
          if (stopping) state_q <= S_DRAIN;
          else if (cmd_hs) state_q <= S_FINISH;
        end

        S_BURSTS: begin
          if (stopping && flushed) state_q <= S_DRAIN;
          else if (!stopping && (rd_all_sent || wr_all_sent)) state_q <= S_FINISH;
        end

        S_FINISH: begin
          if (stopping) state_q <= S_DRAIN;
          else if (cmds_done && (res_seen_q || !kind_bursts)) state_q <= S_ANSWER;
        end

        S_ANSWER: begin
          state_q <= S_IDLE;
        end

        S_DRAIN: begin
          if (cmds_done && dly_idle) state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Present the probe's commands
  // A WAIT that has not been taken is withdrawn on a stop, every other command
  // is held until the engine takes it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_op_q <= PGW_OP_WAIT;
      cmd_addr_q <= 6'd0;
      cmd_data_q <= 8'd0;
      cmd_wait_q <= PGW_T_NONE;
      cmd_wrdata_q <= {BURST_W{1'b0}};
    end else begin
      if (cmd_hs) cmd_valid_q <= 1'b0;
      if (stopping && cmd_valid_q && (cmd_op_q == PGW_OP_WAIT)) cmd_valid_q <= 1'b0;
      if (take && (dqt_probe_kind == KIND_VREF_DQ)) begin
        cmd_valid_q <= 1'b1;
        cmd_op_q <= PGW_OP_MRW;
        cmd_addr_q <= vref_ma;
        cmd_data_q <= field_data(vref_lowest, vref_width, vref_base, {1'b0, dqt_probe_vcode});
        cmd_wait_q <= PGW_T_NONE;
      end else if ((state_q == S_APPLY) && (kind_q == KIND_VREF_DQ) && dly_wait_q &&
                   dqt_probe_dly_rsp && !stopping) begin
        cmd_valid_q <= 1'b1;
        cmd_op_q <= PGW_OP_WAIT;
        cmd_data_q <= 8'd0;
        cmd_wait_q <= PGW_T_VREFCA_LONG;
      end else if (burst_load) begin
        cmd_valid_q <= 1'b1;
        cmd_wait_q  <= PGW_T_NONE;
        if (wr_next) begin
          cmd_op_q <= PGW_OP_MPC_WR;
          cmd_data_q <= {1'b0, op_wr_fifo};
          cmd_wrdata_q <= buf_q;
        end else begin
          cmd_op_q   <= PGW_OP_MPC_RD_BURST;
          cmd_data_q <= {1'b0, rd_next ? op_rd_dqcal : op_rd_fifo};
        end
      end
    end
  end

  // Commit the VREF(DQ) write in the clock after it is taken, its issue clock
  reg commit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      dqp_commit_dq <= 1'b0;
    end else begin
      if (take) commit_q <= dqt_probe_commit;
      dqp_commit_dq <= cmd_hs && (cmd_op_q == PGW_OP_MRW) && commit_q;
    end
  end

  assign dqp_commit_rank = rank_q;
  assign dqp_commit_code = vcode_q;

  // Count the responses owed to the probe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {PEND_W{1'b0}};
    end else begin
      pending_q <= pending_q + {{(PEND_W - 1) {1'b0}}, cmd_hs} -
          {{(PEND_W - 1) {1'b0}}, dqt_probe_rsp_valid};
    end
  end

  // Present the code writes and applies, one at a time
  wire write_grp_read = (kind_q == KIND_READ);
  wire write_grp_write = (kind_q == KIND_WRITE);
  wire write_grp_hvref = (kind_q == KIND_HVREF);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_valid_q <= 1'b0;
      dly_op_q <= PGW_DLY_WRITE;
      dly_rank_q <= 1'b0;
      dly_group_q <= PGW_GRP_RDQ;
      dly_mask_q <= {PGW_LANES{1'b0}};
      dly_codes_q <= {PGW_LANE_CODES_W{1'b0}};
      dly_wait_q <= 1'b0;
    end else begin
      if (dly_hs) begin
        dly_valid_q <= 1'b0;
        dly_wait_q  <= 1'b1;
      end else if (dly_wait_q && dqt_probe_dly_rsp) begin
        dly_wait_q <= 1'b0;
      end

      // Present the code write, then the apply
      if (!stopping && !dly_valid_q && !dly_wait_q) begin
        if ((state_q == S_WRITE) && !dly_group_done_q) begin
          dly_valid_q <= 1'b1;
          dly_op_q <= PGW_DLY_WRITE;
          dly_rank_q <= write_grp_hvref ? 1'b0 : rank_q;
          if (write_grp_read) begin
            dly_group_q <= PGW_GRP_RDQ;
            dly_mask_q  <= mask_q;
            dly_codes_q <= codes_q;
          end else if (write_grp_write) begin
            dly_group_q <= PGW_GRP_WDQ;
            dly_mask_q  <= mask_q;
            dly_codes_q <= codes_q;
          end else begin
            dly_group_q <= write_grp_hvref ? PGW_GRP_HVREF : PGW_GRP_VREF_DQ;
            dly_mask_q  <= LANE0;
            dly_codes_q <= {PGW_LANES{vcode_q}};
          end
        end else if ((state_q == S_APPLY) && !dly_apply_done_q) begin
          dly_valid_q <= 1'b1;
          dly_op_q <= PGW_DLY_APPLY;
          dly_mask_q <= {PGW_LANES{1'b0}};
        end
      end
    end
  end

  // Note which request of the probe has gone out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_group_done_q <= 1'b0;
      dly_apply_done_q <= 1'b0;
    end else if (state_q == S_IDLE) begin
      dly_group_done_q <= 1'b0;
      dly_apply_done_q <= 1'b0;
    end else if (dly_hs) begin
      if (dly_op_q == PGW_DLY_WRITE) dly_group_done_q <= 1'b1;
      else dly_apply_done_q <= 1'b1;
    end
  end

  // Run the bursts of a read or write probe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= {(PGW_CNT_W + 1) {1'b0}};
      handed_q <= {WORDS_W{1'b0}};
      left_q <= {(PGW_CNT_W + 1) {1'b0}};
      writing_q <= 1'b0;
      wr_left_q <= 3'd0;
      rd_left_q <= 3'd0;
      buf_words_q <= 2'd0;
      buf_q <= {BURST_W{1'b0}};
    end else if (pat_start_q) begin
      sent_q <= {(PGW_CNT_W + 1) {1'b0}};
      handed_q <= {WORDS_W{1'b0}};
      left_q <= {1'b0, csr_trials};
      writing_q <= 1'b0;
      wr_left_q <= 3'd0;
      rd_left_q <= 3'd0;
      buf_words_q <= 2'd0;
    end else if (in_bursts) begin
      if (word_hs) begin
        handed_q <= handed_q + 1'b1;
        if (buf_words_q == 2'd0) buf_q[0+:WORD_W] <= gen_data;
        else buf_q[WORD_W+:WORD_W] <= gen_data;
      end

      // Open a write round, then read its bursts back
      if (wr_round_end && !stopping) begin
        writing_q <= 1'b1;
        wr_left_q <= round_size;
        rd_left_q <= round_size;
        left_q <= left_q - {2'b00, round_size};
      end else if (writing_q && stopping) begin
        writing_q   <= 1'b0;
        wr_left_q   <= 3'd0;
        rd_left_q   <= rd_left_q - wr_left_q;
        buf_words_q <= 2'd0;
      end else if (writing_q && (wr_left_q == 3'd0) && (buf_words_q == 2'd0)) begin
        writing_q <= 1'b0;
      end

      if (burst_load && rd_next) sent_q <= sent_q + 1'b1;
      if (burst_load && wr_next) wr_left_q <= wr_left_q - 1'b1;
      if (burst_load && back_next) rd_left_q <= rd_left_q - 1'b1;

      if (burst_load && wr_next) buf_words_q <= 2'd0;
      else if (word_hs && wr_take) buf_words_q <= buf_words_q + 1'b1;
    end
  end

  // Keep the pattern unit's counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_seen_q <= 1'b0;
      count_q <= {PGW_LANE_CNT_W{1'b0}};
      all_q <= {PGW_CNT_W{1'b0}};
    end else if (take) begin
      res_seen_q <= 1'b0;
      count_q <= {PGW_LANE_CNT_W{1'b0}};
      all_q <= {PGW_CNT_W{1'b0}};
    end else if (res_valid && kind_bursts && (state_q != S_IDLE)) begin
      res_seen_q <= 1'b1;
      count_q <= res_count;
      all_q <= res_all_count;
    end
  end

  // Clear the counts of lanes outside the mask
  genvar g;
  generate
    for (g = 0; g < PGW_LANES; g = g + 1) begin : g_count
      assign dqp_rsp_count[g*PGW_CNT_W+:PGW_CNT_W] = mask_q[g] ? count_q[g*PGW_CNT_W+:PGW_CNT_W] :
          {PGW_CNT_W{1'b0}};
    end
  endgenerate

  // Outputs
  assign dqp_ready = (state_q == S_IDLE);
  assign dqp_busy = (state_q != S_IDLE);
  assign dqp_rsp_valid = (state_q == S_ANSWER);
  assign dqp_rsp_all = all_q;

  assign dqp_cmd_valid = cmd_valid_q;
  assign dqp_cmd_op = cmd_op_q;
  assign dqp_cmd_rank = rank_q;
  assign dqp_cmd_addr = cmd_addr_q;
  assign dqp_cmd_data = cmd_data_q;
  assign dqp_cmd_ca = {PGW_CA_W{1'b0}};
  assign dqp_cmd_wait_idx = cmd_wait_q;
  assign dqp_cmd_wrdata = cmd_wrdata_q;

  assign dqp_dly_req_valid = dly_valid_q;
  assign dqp_dly_req_op = dly_op_q;
  assign dqp_dly_req_rank = dly_rank_q;
  assign dqp_dly_req_group = dly_group_q;
  assign dqp_dly_req_mask = dly_mask_q;
  assign dqp_dly_req_codes = dly_codes_q;

  assign dqp_pat_start = pat_start_q;
  assign dqp_pat_pair = 1'b1;
  assign dqp_pat_fixed = (kind_q == KIND_READ);
  assign dqp_pat_mode = csr_pat_mode;
  assign dqp_pat_seed = csr_pat_seed;
  assign dqp_pat_trials = csr_trials;
  assign dqp_pat_beats = BEATS_ALL;
  assign dqp_pat_lanes = LANES_ALL;
  assign dqp_pat_lane_en = mask_q;
  assign dqp_pat_fix_pattern = csr_rdq_cfg[15:0];
  assign dqp_pat_fix_invert = csr_rdq_cfg[31:16];
  assign dqp_gen_ready = rd_take | wr_take;

endmodule
