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

  // Run length and start after each cell of the group, all four in parallel
  reg [PGW_EYE_RUN_W-1:0] cell_len[0:CELLS_PER_CLK-1];
  reg [PGW_EYE_COL_W-1:0] cell_start[0:CELLS_PER_CLK-1];
  reg [CELLS_PER_CLK-1:0] cell_wins;
  reg prefix_all;
  reg [PGW_EYE_COL_W-1:0] after_zero;
  integer ij;

  always @(*) begin
    prefix_all = 1'b1;
    after_zero = group_col;
    for (ic = 0; ic < CELLS_PER_CLK; ic = ic + 1) begin
      prefix_all = prefix_all & candidate_q[ic];
      if (!candidate_q[ic]) begin
        cell_len[ic] = {PGW_EYE_RUN_W{1'b0}};
        cell_start[ic] = group_col;
        after_zero = group_col + ic[PGW_EYE_COL_W-1:0] + 1'b1;
      end else if (prefix_all) begin
        cell_len[ic]   = run_len_q + ic[PGW_EYE_RUN_W-1:0] + RUN_ONE;
        cell_start[ic] = (run_len_q == {PGW_EYE_RUN_W{1'b0}}) ? group_col : run_start_q;
      end else begin
        cell_len[ic]   = {1'b0, group_col} + ic[PGW_EYE_RUN_W-1:0] + RUN_ONE - {1'b0, after_zero};
        cell_start[ic] = after_zero;
      end
    end
  end

  // The first cell that reaches the greatest length beats the row's best so far
  always @(*) begin
    for (ic = 0; ic < CELLS_PER_CLK; ic = ic + 1) begin
      cell_wins[ic] = cell_len[ic] > best_len_q;
      for (ij = 0; ij < CELLS_PER_CLK; ij = ij + 1) begin
        if (ij < ic && !(cell_len[ic] > cell_len[ij])) begin
          cell_wins[ic] = 1'b0;
        end
        if (ij > ic && cell_len[ic] < cell_len[ij]) begin
          cell_wins[ic] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    run_len_n = cell_len[CELLS_PER_CLK-1];
    run_start_n = cell_start[CELLS_PER_CLK-1];
    best_len_n = best_len_q;
    best_start_n = best_start_q;
    for (ic = 0; ic < CELLS_PER_CLK; ic = ic + 1) begin
      if (cell_wins[ic]) begin
        best_len_n   = cell_len[ic];
        best_start_n = cell_start[ic];
      end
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
