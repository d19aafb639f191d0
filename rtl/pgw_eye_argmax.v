// Eye argmax, four cells per clock

module pgw_eye_argmax (
    clk,
    rst_n,
    arg_start,
    arg_flush,
    arg_max,
    arg_value_margin,
    arg_run_margin,
    arg_min,
    stage_valid,
    stage_word,
    arg_take,
    arg_done,
    arg_row,
    arg_col,
    arg_no_eye
);

  `include "pgw_eye.vh"

  localparam integer CELLS_PER_CLK = 4;
  localparam integer GROUP_IDX_W = 3;
  localparam [GROUP_IDX_W-1:0] GROUP_LAST = 3'd7;
  localparam integer WCNT_W = 9;
  localparam [WCNT_W-1:0] WORDS_ALL = PGW_EYE_WORDS[WCNT_W-1:0];
  localparam [PGW_EYE_QUARTER_W-1:0] QUARTER_LAST = 2'd3;
  localparam [PGW_EYE_ROW_W-1:0] ROW_LAST = 6'd63;
  localparam [PGW_EYE_CELL_W-1:0] CELL_ONE = 4'd1;
  localparam [PGW_EYE_RUN_W-1:0] RUN_ONE = 8'd1;

  // Argmax states
  localparam integer AS_W = 3;
  localparam [AS_W-1:0] AS_IDLE = 3'd0;
  localparam [AS_W-1:0] AS_ROWS = 3'd1;
  localparam [AS_W-1:0] AS_TIE = 3'd2;
  localparam [AS_W-1:0] AS_SCAN = 3'd3;
  localparam [AS_W-1:0] AS_PICK = 3'd4;
  localparam [AS_W-1:0] AS_RESULT = 3'd5;

  input wire clk;
  input wire rst_n;

  // Start with the settings of the job
  input wire arg_start;
  input wire arg_flush;
  input wire [PGW_EYE_CELL_W-1:0] arg_max;
  input wire [PGW_EYE_VMARGIN_W-1:0] arg_value_margin;
  input wire [PGW_EYE_RMARGIN_W-1:0] arg_run_margin;
  input wire [PGW_EYE_CELL_W-1:0] arg_min;

  // Staged read word
  input wire stage_valid;
  input wire [PGW_EYE_WORD_W-1:0] stage_word;
  output wire arg_take;

  // Result, held after the done pulse
  output wire arg_done;
  output wire [PGW_EYE_ROW_W-1:0] arg_row;
  output wire [PGW_EYE_COL_W-1:0] arg_col;
  output wire arg_no_eye;

  reg [AS_W-1:0] state_q;
  reg [PGW_EYE_CELL_W-1:0] max_q;
  reg [PGW_EYE_CELL_W-1:0] min_q;
  reg [PGW_EYE_RMARGIN_W-1:0] run_margin_q;
  reg [PGW_EYE_CELL_W-1:0] thresh_q;

  // Candidate flags of the current word, consumed four cells per clock
  reg [PGW_EYE_CELLS_PER_WORD-1:0] candidate_q;
  reg word_valid_q;
  reg [GROUP_IDX_W-1:0] group_q;
  reg [PGW_EYE_WADDR_W-1:0] word_idx_q;
  reg [WCNT_W-1:0] words_in_q;

  wire rows_run = state_q == AS_ROWS;
  wire group_step = rows_run & word_valid_q;
  wire group_last = group_q == GROUP_LAST;
  wire word_load = rows_run & stage_valid & (words_in_q < WORDS_ALL) &
      (~word_valid_q | (group_step & group_last));
  wire row_end = group_step & group_last & (word_idx_q[PGW_EYE_QUARTER_W-1:0] == QUARTER_LAST);
  wire [PGW_EYE_COL_W-1:0] group_col = {word_idx_q[PGW_EYE_QUARTER_W-1:0], group_q, 2'b00};

  assign arg_take = word_load;

  // Compare every cell of the incoming word with the threshold. The threshold is at least one, so a
  // cell of value zero is never a candidate.
  reg [PGW_EYE_CELLS_PER_WORD-1:0] stage_cand;
  integer iw;

  always @(*) begin
    for (iw = 0; iw < PGW_EYE_CELLS_PER_WORD; iw = iw + 1) begin
      stage_cand[iw] = stage_word[iw*PGW_EYE_CELL_W+:PGW_EYE_CELL_W] >= thresh_q;
    end
  end

  // Longest run of the row so far, first one on a tie
  reg [PGW_EYE_RUN_W-1:0] run_len_q;
  reg [PGW_EYE_COL_W-1:0] run_start_q;
  reg [PGW_EYE_RUN_W-1:0] best_len_q;
  reg [PGW_EYE_COL_W-1:0] best_start_q;
  reg [PGW_EYE_RUN_W-1:0] run_len_n;
  reg [PGW_EYE_COL_W-1:0] run_start_n;
  reg [PGW_EYE_RUN_W-1:0] best_len_n;
  reg [PGW_EYE_COL_W-1:0] best_start_n;
  integer ic;

  // Split the group into its leading run and the runs after its first zero
  reg [2:0] lead_len;
  reg [1:0] inner_len;
  reg [1:0] inner_off;
  reg [2:0] tail_len;
  reg lead_on;
  reg zero_seen;

  always @(*) begin
    lead_on = 1'b1;
    zero_seen = 1'b0;
    lead_len = 3'd0;
    inner_len = 2'd0;
    inner_off = 2'd0;
    tail_len = 3'd0;
    for (ic = 0; ic < CELLS_PER_CLK; ic = ic + 1) begin
      lead_on = lead_on & candidate_q[ic];
      if (lead_on) begin
        lead_len = lead_len + 1'b1;
      end
      if (!candidate_q[ic]) begin
        zero_seen = 1'b1;
        tail_len  = 3'd0;
      end else begin
        tail_len = tail_len + 1'b1;
        if (zero_seen && tail_len[1:0] > inner_len) begin
          inner_len = tail_len[1:0];
          inner_off = ic[1:0] + 1'b1 - tail_len[1:0];
        end
      end
    end
  end

  // Compare the leading run with the best through one subtraction from the
  // registers, so that no adder of the run length feeds a comparator
  wire lead_any = candidate_q[0];
  wire lead_full = lead_len[2];
  wire [PGW_EYE_RUN_W:0] best_gap = {1'b0, best_len_q} - {1'b0, run_len_q};
  wire gap_neg = best_gap[PGW_EYE_RUN_W];
  reg [PGW_EYE_RUN_W-1:0] lead_sum;
  reg lead_beats;

  always @(*) begin
    case (lead_len)
      3'd1: begin
        lead_sum = run_len_q + 8'd1;
        lead_beats = gap_neg | (best_gap < 9'd1);
      end
      3'd2: begin
        lead_sum = run_len_q + 8'd2;
        lead_beats = gap_neg | (best_gap < 9'd2);
      end
      3'd3: begin
        lead_sum = run_len_q + 8'd3;
        lead_beats = gap_neg | (best_gap < 9'd3);
      end
      3'd4: begin
        lead_sum = run_len_q + 8'd4;
        lead_beats = gap_neg | (best_gap < 9'd4);
      end
      default: begin
        lead_sum = run_len_q;
        lead_beats = 1'b0;
      end
    endcase
  end

  // The leading run comes first, so it wins a tie with a later run. A later
  // run beats the best only when it is longer than the leading run.
  wire [PGW_EYE_COL_W-1:0] lead_start = (run_len_q == {PGW_EYE_RUN_W{1'b0}}) ? group_col : run_start_q;
  wire [PGW_EYE_COL_W-1:0] inner_start = {group_col[PGW_EYE_COL_W-1:2], inner_off};
  wire [2:0] lead_low = {1'b0, run_len_q[1:0]} + lead_len;
  wire lead_long = (run_len_q[PGW_EYE_RUN_W-1:2] != 0) | (lead_low >= {1'b0, inner_len});
  wire lead_first = lead_any & lead_long;
  wire lead_wins = lead_first & lead_beats;
  wire inner_wins = ~lead_first & (best_len_q < {6'd0, inner_len});
  wire [1:0] tail_off = 2'd0 - tail_len[1:0];

  always @(*) begin
    if (lead_full) begin
      run_len_n = lead_sum;
      run_start_n = lead_start;
    end else begin
      run_len_n = {5'd0, tail_len};
      run_start_n = (tail_len == 3'd0) ? group_col : {group_col[PGW_EYE_COL_W-1:2], tail_off};
    end

    if (lead_wins) begin
      best_len_n = lead_sum;
      best_start_n = lead_start;
    end else if (inner_wins) begin
      best_len_n = {6'd0, inner_len};
      best_start_n = inner_start;
    end else begin
      best_len_n = best_len_q;
      best_start_n = best_start_q;
    end
  end

  // Row records
  reg [PGW_EYE_RUN_W-1:0] len_q[0:PGW_EYE_ROWS-1];
  reg [PGW_EYE_COL_W-1:0] mid_q[0:PGW_EYE_ROWS-1];
  reg rec_valid_q;
  reg [PGW_EYE_ROW_W-1:0] rec_row_q;
  reg [PGW_EYE_RUN_W-1:0] rec_len_q;
  reg [PGW_EYE_COL_W-1:0] rec_start_q;
  reg [PGW_EYE_RUN_W-1:0] best_all_q;

  wire [PGW_EYE_RUN_W-1:0] rec_len_m1 = rec_len_q - RUN_ONE;
  wire [PGW_EYE_COL_W-1:0] rec_mid = (rec_len_q == {PGW_EYE_RUN_W{1'b0}}) ? {PGW_EYE_COL_W{1'b0}} :
      rec_start_q + rec_len_m1[PGW_EYE_RUN_W-1:1];

  // Tie set
  reg [PGW_EYE_RUN_W-1:0] tie_thresh_q;
  reg [PGW_EYE_ROW_W-1:0] scan_row_q;
  reg tie_any_q;
  reg [PGW_EYE_ROW_W-1:0] tie_first_q;
  reg [PGW_EYE_ROW_W-1:0] tie_last_q;
  reg [PGW_EYE_ROW_W-1:0] pick_row_q;
  reg done_q;
  reg [PGW_EYE_ROW_W-1:0] res_row_q;
  reg [PGW_EYE_COL_W-1:0] res_col_q;
  reg res_no_eye_q;

  wire scan_tie = len_q[scan_row_q] >= tie_thresh_q;
  wire [PGW_EYE_ROW_W:0] tie_sum = {1'b0, tie_first_q} + {1'b0, tie_last_q};
  wire [PGW_EYE_RUN_W-1:0] run_margin_ext = {1'b0, run_margin_q};
  wire pick_no_eye = (max_q == {PGW_EYE_CELL_W{1'b0}}) || (max_q < min_q) || !tie_any_q ||
      (len_q[pick_row_q] == {PGW_EYE_RUN_W{1'b0}});
  integer ir;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AS_IDLE;
      max_q <= {PGW_EYE_CELL_W{1'b0}};
      min_q <= {PGW_EYE_CELL_W{1'b0}};
      run_margin_q <= {PGW_EYE_RMARGIN_W{1'b0}};
      thresh_q <= CELL_ONE;
      candidate_q <= {PGW_EYE_CELLS_PER_WORD{1'b0}};
      word_valid_q <= 1'b0;
      group_q <= {GROUP_IDX_W{1'b0}};
      word_idx_q <= {PGW_EYE_WADDR_W{1'b0}};
      words_in_q <= {WCNT_W{1'b0}};
      run_len_q <= {PGW_EYE_RUN_W{1'b0}};
      run_start_q <= {PGW_EYE_COL_W{1'b0}};
      best_len_q <= {PGW_EYE_RUN_W{1'b0}};
      best_start_q <= {PGW_EYE_COL_W{1'b0}};
      for (ir = 0; ir < PGW_EYE_ROWS; ir = ir + 1) begin
        len_q[ir] <= {PGW_EYE_RUN_W{1'b0}};
        mid_q[ir] <= {PGW_EYE_COL_W{1'b0}};
      end
      rec_valid_q <= 1'b0;
      rec_row_q <= {PGW_EYE_ROW_W{1'b0}};
      rec_len_q <= {PGW_EYE_RUN_W{1'b0}};
      rec_start_q <= {PGW_EYE_COL_W{1'b0}};
      best_all_q <= {PGW_EYE_RUN_W{1'b0}};
      tie_thresh_q <= RUN_ONE;
      scan_row_q <= {PGW_EYE_ROW_W{1'b0}};
      tie_any_q <= 1'b0;
      tie_first_q <= {PGW_EYE_ROW_W{1'b0}};
      tie_last_q <= {PGW_EYE_ROW_W{1'b0}};
      pick_row_q <= {PGW_EYE_ROW_W{1'b0}};
      done_q <= 1'b0;
      res_row_q <= {PGW_EYE_ROW_W{1'b0}};
      res_col_q <= {PGW_EYE_COL_W{1'b0}};
      res_no_eye_q <= 1'b0;
    end else if (arg_flush) begin
      state_q <= AS_IDLE;
      word_valid_q <= 1'b0;
      rec_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else if (arg_start) begin
      // Take the settings and the candidate threshold
      state_q <= AS_ROWS;
      max_q <= arg_max;
      min_q <= arg_min;
      run_margin_q <= arg_run_margin;
      thresh_q <= (arg_max > arg_value_margin) ? arg_max - arg_value_margin : CELL_ONE;
      word_valid_q <= 1'b0;
      group_q <= {GROUP_IDX_W{1'b0}};
      words_in_q <= {WCNT_W{1'b0}};
      run_len_q <= {PGW_EYE_RUN_W{1'b0}};
      best_len_q <= {PGW_EYE_RUN_W{1'b0}};
      rec_valid_q <= 1'b0;
      best_all_q <= {PGW_EYE_RUN_W{1'b0}};
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // Load the next word as the last group of the current one goes
      if (word_load) begin
        candidate_q  <= stage_cand;
        word_valid_q <= 1'b1;
        word_idx_q   <= words_in_q[PGW_EYE_WADDR_W-1:0];
        words_in_q   <= words_in_q + 1'b1;
      end else if (group_step) begin
        candidate_q <= candidate_q >> CELLS_PER_CLK;
        if (group_last) begin
          word_valid_q <= 1'b0;
        end
      end

      // Step the runs of the row
      if (group_step) begin
        group_q <= group_q + 1'b1;
        if (row_end) begin
          run_len_q  <= {PGW_EYE_RUN_W{1'b0}};
          best_len_q <= {PGW_EYE_RUN_W{1'b0}};
        end else begin
          run_len_q <= run_len_n;
          run_start_q <= run_start_n;
          best_len_q <= best_len_n;
          best_start_q <= best_start_n;
        end
      end

      // Record each row's longest run and middle
      rec_valid_q <= row_end;
      if (row_end) begin
        rec_row_q   <= word_idx_q[PGW_EYE_WADDR_W-1-:PGW_EYE_ROW_W];
        rec_len_q   <= best_len_n;
        rec_start_q <= best_start_n;
      end
      if (rec_valid_q) begin
        len_q[rec_row_q] <= rec_len_q;
        mid_q[rec_row_q] <= rec_mid;
        if (rec_len_q > best_all_q) begin
          best_all_q <= rec_len_q;
        end
      end

      case (state_q)
        AS_ROWS: begin
          if (rec_valid_q && rec_row_q == ROW_LAST) begin
            state_q <= AS_TIE;
          end
        end
        AS_TIE: begin
          tie_thresh_q <= (best_all_q > run_margin_ext) ? best_all_q - run_margin_ext : RUN_ONE;
          scan_row_q <= {PGW_EYE_ROW_W{1'b0}};
          tie_any_q <= 1'b0;
          state_q <= AS_SCAN;
        end
        AS_SCAN: begin
          // The threshold is at least one, so a tie row has a run
          if (scan_tie) begin
            if (!tie_any_q) begin
              tie_first_q <= scan_row_q;
            end
            tie_last_q <= scan_row_q;
            tie_any_q  <= 1'b1;
          end
          scan_row_q <= scan_row_q + 1'b1;
          if (scan_row_q == ROW_LAST) begin
            state_q <= AS_PICK;
          end
        end
        AS_PICK: begin
          pick_row_q <= tie_sum[PGW_EYE_ROW_W:1];
          state_q <= AS_RESULT;
        end
        AS_RESULT: begin
          res_no_eye_q <= pick_no_eye;
          res_row_q <= pick_no_eye ? {PGW_EYE_ROW_W{1'b0}} : pick_row_q;
          res_col_q <= pick_no_eye ? {PGW_EYE_COL_W{1'b0}} : mid_q[pick_row_q];
          done_q <= 1'b1;
          state_q <= AS_IDLE;
        end
        default: begin
          state_q <= AS_IDLE;
        end
      endcase
    end
  end

  assign arg_done = done_q;
  assign arg_row = res_row_q;
  assign arg_col = res_col_q;
  assign arg_no_eye = res_no_eye_q;

endmodule
