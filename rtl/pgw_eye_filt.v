// Eye filter passes on one multiply-accumulate datapath

module pgw_eye_filt (
    clk,
    rst_n,
    filt_start,
    filt_col,
    filt_taps,
    filt_flush,
    stage_valid,
    stage_word,
    filt_take,
    filt_wr_req,
    filt_wr_addr,
    filt_wr_data,
    filt_wr_grant,
    filt_done,
    filt_max
);

  `include "pgw_eye.vh"

  // Stream positions
  localparam integer POS_W = 14;
  localparam integer MAP_CELLS = PGW_EYE_ROWS * PGW_EYE_COLS;
  localparam [POS_W-1:0] POS_CELLS = MAP_CELLS[POS_W-1:0];
  localparam [POS_W-1:0] POS_END = POS_CELLS + 14'd2;
  localparam integer WCNT_W = 9;
  localparam [WCNT_W-1:0] WORDS_ALL = PGW_EYE_WORDS[WCNT_W-1:0];
  localparam integer SRC_CNT_W = 6;
  localparam [SRC_CNT_W-1:0] SRC_FULL = PGW_EYE_CELLS_PER_WORD[SRC_CNT_W-1:0];

  // Column window
  localparam integer WIN_ROWS = PGW_EYE_TAPS;
  localparam [1:0] PROLOGUE_DONE = 2'd3;
  localparam [PGW_EYE_ROW_W-1:0] ROW_LAST = 6'd63;
  localparam [PGW_EYE_ROW_W-1:0] ROW_LAST_READ = 6'd60;
  localparam [PGW_EYE_CELL_IDX_W-1:0] CELL_LAST = 5'd31;
  localparam [PGW_EYE_QUARTER_W-1:0] QUARTER_LAST = 2'd3;

  // Datapath widths
  localparam integer WIN_W = PGW_EYE_TAPS * PGW_EYE_CELL_W;
  localparam integer PROD_W = PGW_EYE_TAP_W + PGW_EYE_CELL_W + 1;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer SUM_W = PROD_W + 3;
  localparam signed [SUM_W-1:0] ROUND_HALF = 16'sd32;
  localparam [PGW_EYE_CELL_W-1:0] CELL_MAX = 4'd15;

  input wire clk;
  input wire rst_n;

  // Pass control
  input wire filt_start;
  input wire filt_col;
  input wire [PGW_EYE_TAPS_W-1:0] filt_taps;
  input wire filt_flush;

  // Staged read word
  input wire stage_valid;
  input wire [PGW_EYE_WORD_W-1:0] stage_word;
  output wire filt_take;

  // Write-back
  output wire filt_wr_req;
  output wire [PGW_EYE_WADDR_W-1:0] filt_wr_addr;
  output wire [PGW_EYE_WORD_W-1:0] filt_wr_data;
  input wire filt_wr_grant;

  // Pass end and map maximum
  output wire filt_done;
  output wire [PGW_EYE_CELL_W-1:0] filt_max;

  reg run_q;
  reg col_q;
  reg [PGW_EYE_TAPS_W-1:0] taps_q;
  reg filt_done_q;

  // Row pass source
  reg [POS_W-1:0] in_pos_q;
  reg [PGW_EYE_WORD_W-1:0] src_q;
  reg [SRC_CNT_W-1:0] src_cnt_q;
  reg [WCNT_W-1:0] words_in_q;
  reg [WIN_W-1:0] win_q;
  reg row_emit_q;
  reg [PGW_EYE_COL_W-1:0] row_emit_col_q;

  wire row_run = run_q & ~col_q;
  wire row_cells_left = in_pos_q < POS_CELLS;
  wire row_push = row_run & (row_cells_left ? (src_cnt_q != {SRC_CNT_W{1'b0}}) : (in_pos_q < POS_END));
  wire row_load = row_run & stage_valid & (words_in_q < WORDS_ALL) &
      ((src_cnt_q == {SRC_CNT_W{1'b0}}) | ((src_cnt_q == 6'd1) & row_push));
  wire [PGW_EYE_CELL_W-1:0] row_cell = row_cells_left ? src_q[PGW_EYE_CELL_W-1:0] : {PGW_EYE_CELL_W{1'b0}};
  wire [PGW_EYE_COL_W-1:0] row_out_col = in_pos_q[PGW_EYE_COL_W-1:0] - 7'd2;

  // Column pass window, rows r-2 to r+2 of the strip. The window holds row-pass values in flops,
  // so writing row r back in place never feeds a column result into a later output.
  reg [PGW_EYE_WORD_W-1:0] col_window_q[0:WIN_ROWS-1];
  reg [1:0] col_prologue_q;
  reg [PGW_EYE_ROW_W-1:0] col_row_q;
  reg [PGW_EYE_CELL_IDX_W-1:0] col_cell_q;
  reg [PGW_EYE_QUARTER_W-1:0] col_strip_q;
  reg col_in_done_q;

  wire col_run = run_q & col_q & ~col_in_done_q;
  wire col_in_prologue = col_prologue_q != PROLOGUE_DONE;
  wire col_last_cell = col_cell_q == CELL_LAST;
  wire col_need_word = col_last_cell & (col_row_q <= ROW_LAST_READ);
  wire col_strip_end = col_last_cell & (col_row_q == ROW_LAST);
  wire col_prologue_shift = col_run & col_in_prologue & stage_valid;
  wire col_emit = col_run & ~col_in_prologue & (~col_need_word | stage_valid);
  wire col_shift = col_prologue_shift | (col_emit & col_last_cell & ~col_strip_end);
  wire col_take = col_prologue_shift | (col_emit & col_need_word);

  assign filt_take = row_load | col_take;

  // Step the row pass source
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pos_q <= {POS_W{1'b0}};
      src_q <= {PGW_EYE_WORD_W{1'b0}};
      src_cnt_q <= {SRC_CNT_W{1'b0}};
      words_in_q <= {WCNT_W{1'b0}};
      win_q <= {WIN_W{1'b0}};
      row_emit_q <= 1'b0;
      row_emit_col_q <= {PGW_EYE_COL_W{1'b0}};
    end else if (filt_start || filt_flush) begin
      in_pos_q <= {POS_W{1'b0}};
      src_cnt_q <= {SRC_CNT_W{1'b0}};
      words_in_q <= {WCNT_W{1'b0}};
      win_q <= {WIN_W{1'b0}};
      row_emit_q <= 1'b0;
    end else begin
      row_emit_q <= row_push & (in_pos_q >= 14'd2);
      row_emit_col_q <= row_out_col;
      if (row_push) begin
        in_pos_q <= in_pos_q + 1'b1;
        win_q <= {row_cell, win_q[WIN_W-1:PGW_EYE_CELL_W]};
      end
      if (row_load) begin
        src_q <= stage_word;
        src_cnt_q <= SRC_FULL;
        words_in_q <= words_in_q + 1'b1;
      end else if (row_push && row_cells_left) begin
        src_q <= src_q >> PGW_EYE_CELL_W;
        src_cnt_q <= src_cnt_q - 1'b1;
      end
    end
  end

  // Step the column pass window
  integer iw;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (iw = 0; iw < WIN_ROWS; iw = iw + 1) begin
        col_window_q[iw] <= {PGW_EYE_WORD_W{1'b0}};
      end
      col_prologue_q <= 2'd0;
      col_row_q <= {PGW_EYE_ROW_W{1'b0}};
      col_cell_q <= {PGW_EYE_CELL_IDX_W{1'b0}};
      col_strip_q <= {PGW_EYE_QUARTER_W{1'b0}};
      col_in_done_q <= 1'b0;
    end else if (filt_start || filt_flush || (col_emit && col_strip_end)) begin
      for (iw = 0; iw < WIN_ROWS; iw = iw + 1) begin
        col_window_q[iw] <= {PGW_EYE_WORD_W{1'b0}};
      end
      col_prologue_q <= 2'd0;
      col_row_q <= {PGW_EYE_ROW_W{1'b0}};
      col_cell_q <= {PGW_EYE_CELL_IDX_W{1'b0}};
      if (filt_start || filt_flush) begin
        col_strip_q   <= {PGW_EYE_QUARTER_W{1'b0}};
        col_in_done_q <= 1'b0;
      end else begin
        col_strip_q   <= col_strip_q + 1'b1;
        col_in_done_q <= col_strip_q == QUARTER_LAST;
      end
    end else begin
      // Shift in the next row of the strip, zero below the map
      if (col_shift) begin
        for (iw = 0; iw < WIN_ROWS - 1; iw = iw + 1) begin
          col_window_q[iw] <= col_window_q[iw+1];
        end
        col_window_q[WIN_ROWS-1] <= col_take ? stage_word : {PGW_EYE_WORD_W{1'b0}};
      end
      if (col_prologue_shift) begin
        col_prologue_q <= col_prologue_q + 1'b1;
      end
      if (col_emit) begin
        col_cell_q <= col_cell_q + 1'b1;
        if (col_last_cell) begin
          col_row_q <= col_row_q + 1'b1;
        end
      end
    end
  end

  // Mask the row pass taps that fall outside the row
  reg [WIN_W-1:0] row_x;
  always @(*) begin
    row_x = win_q;
    if (row_emit_col_q < 7'd2) begin
      row_x[0*PGW_EYE_CELL_W+:PGW_EYE_CELL_W] = {PGW_EYE_CELL_W{1'b0}};
    end
    if (row_emit_col_q < 7'd1) begin
      row_x[1*PGW_EYE_CELL_W+:PGW_EYE_CELL_W] = {PGW_EYE_CELL_W{1'b0}};
    end
    if (row_emit_col_q > 7'd126) begin
      row_x[3*PGW_EYE_CELL_W+:PGW_EYE_CELL_W] = {PGW_EYE_CELL_W{1'b0}};
    end
    if (row_emit_col_q > 7'd125) begin
      row_x[4*PGW_EYE_CELL_W+:PGW_EYE_CELL_W] = {PGW_EYE_CELL_W{1'b0}};
    end
  end

  // Pick the column pass cells of one column
  reg [WIN_W-1:0] col_x;
  integer ik;
  always @(*) begin
    for (ik = 0; ik < PGW_EYE_TAPS; ik = ik + 1) begin
      col_x[ik*PGW_EYE_CELL_W+:PGW_EYE_CELL_W] = col_window_q[ik][col_cell_q*PGW_EYE_CELL_W+:PGW_EYE_CELL_W];
    end
  end

  // Stage 0: operands
  reg [WIN_W-1:0] s0_x_q;
  reg s0_valid_q;

  // Stage 1: products
  reg signed [PROD_W-1:0] s1_prod_q[0:PGW_EYE_TAPS-1];
  reg s1_valid_q;

  // Stage 2: pair sums
  reg signed [PAIR_W-1:0] s2_sum01_q;
  reg signed [PAIR_W-1:0] s2_sum23_q;
  reg signed [PROD_W-1:0] s2_prod4_q;
  reg s2_valid_q;

  // Stage 3: full sum
  reg signed [SUM_W-1:0] s3_sum_q;
  reg s3_valid_q;

  // Stage 4: rounded and clamped cell
  reg [PGW_EYE_CELL_W-1:0] s4_cell_q;
  reg s4_valid_q;

  wire signed [SUM_W-1:0] s3_round = s3_sum_q + ROUND_HALF;
  wire signed [SUM_W-1:0] s3_shift = s3_round >>> PGW_EYE_FRAC_W;
  wire [PGW_EYE_CELL_W-1:0] s3_cell = s3_shift[SUM_W-1] ? {PGW_EYE_CELL_W{1'b0}} :
      (s3_shift > $signed(
      {{(SUM_W - PGW_EYE_CELL_W) {1'b0}}, CELL_MAX}
  )) ? CELL_MAX : s3_shift[PGW_EYE_CELL_W-1:0];

  integer ip;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      col_q <= 1'b0;
      taps_q <= {PGW_EYE_TAPS_W{1'b0}};
      s0_x_q <= {WIN_W{1'b0}};
      s0_valid_q <= 1'b0;
      for (ip = 0; ip < PGW_EYE_TAPS; ip = ip + 1) begin
        s1_prod_q[ip] <= {PROD_W{1'b0}};
      end
      s1_valid_q <= 1'b0;
      s2_sum01_q <= {PAIR_W{1'b0}};
      s2_sum23_q <= {PAIR_W{1'b0}};
      s2_prod4_q <= {PROD_W{1'b0}};
      s2_valid_q <= 1'b0;
      s3_sum_q   <= {SUM_W{1'b0}};
      s3_valid_q <= 1'b0;
      s4_cell_q  <= {PGW_EYE_CELL_W{1'b0}};
      s4_valid_q <= 1'b0;
    end else begin
      // Operands from the pass that runs
      if (filt_start) begin
        run_q  <= 1'b1;
        col_q  <= filt_col;
        taps_q <= filt_taps;
      end else if (filt_flush || filt_done_q) begin
        run_q <= 1'b0;
      end
      s0_valid_q <= ~filt_start & ~filt_flush & (col_q ? col_emit : row_emit_q);
      s0_x_q <= col_q ? col_x : row_x;

      // Multiply each cell by its tap
      s1_valid_q <= s0_valid_q & ~filt_flush;
      for (ip = 0; ip < PGW_EYE_TAPS; ip = ip + 1) begin
        s1_prod_q[ip] <= $signed(taps_q[ip*PGW_EYE_TAP_W+:PGW_EYE_TAP_W]) *
            $signed({1'b0, s0_x_q[ip*PGW_EYE_CELL_W+:PGW_EYE_CELL_W]});
      end

      // Add pairs
      s2_valid_q <= s1_valid_q & ~filt_flush;
      s2_sum01_q <= s1_prod_q[0] + s1_prod_q[1];
      s2_sum23_q <= s1_prod_q[2] + s1_prod_q[3];
      s2_prod4_q <= s1_prod_q[4];

      // Add the rest
      s3_valid_q <= s2_valid_q & ~filt_flush;
      s3_sum_q <= {{(SUM_W - PAIR_W) {s2_sum01_q[PAIR_W-1]}}, s2_sum01_q} +
          {{(SUM_W - PAIR_W) {s2_sum23_q[PAIR_W-1]}}, s2_sum23_q} +
          {{(SUM_W - PROD_W) {s2_prod4_q[PROD_W-1]}}, s2_prod4_q};

      // Round and clamp to a cell
      s4_valid_q <= s3_valid_q & ~filt_flush;
      s4_cell_q <= s3_cell;
    end
  end

  // Gather 32 cells into a word and write it back in place
  reg [PGW_EYE_WORD_W-PGW_EYE_CELL_W-1:0] out_word_q;
  reg [PGW_EYE_CELL_IDX_W-1:0] out_cell_q;
  reg [PGW_EYE_WADDR_W-1:0] out_widx_q;
  reg wr_req_q;
  reg [PGW_EYE_WADDR_W-1:0] wr_addr_q;
  reg [PGW_EYE_WORD_W-1:0] wr_data_q;
  reg [WCNT_W-1:0] wr_count_q;
  reg [PGW_EYE_CELL_W-1:0] max_q;

  wire [PGW_EYE_WORD_W-1:0] out_word_next = {s4_cell_q, out_word_q};
  wire [PGW_EYE_WADDR_W-1:0] out_addr = col_q ?
      {out_widx_q[PGW_EYE_ROW_W-1:0], out_widx_q[PGW_EYE_WADDR_W-1-:PGW_EYE_QUARTER_W]} : out_widx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word_q <= {(PGW_EYE_WORD_W - PGW_EYE_CELL_W) {1'b0}};
      out_cell_q <= {PGW_EYE_CELL_IDX_W{1'b0}};
      out_widx_q <= {PGW_EYE_WADDR_W{1'b0}};
      wr_req_q <= 1'b0;
      wr_addr_q <= {PGW_EYE_WADDR_W{1'b0}};
      wr_data_q <= {PGW_EYE_WORD_W{1'b0}};
      wr_count_q <= {WCNT_W{1'b0}};
      filt_done_q <= 1'b0;
      max_q <= {PGW_EYE_CELL_W{1'b0}};
    end else if (filt_start || filt_flush) begin
      out_cell_q <= {PGW_EYE_CELL_IDX_W{1'b0}};
      out_widx_q <= {PGW_EYE_WADDR_W{1'b0}};
      wr_req_q <= 1'b0;
      wr_count_q <= {WCNT_W{1'b0}};
      filt_done_q <= 1'b0;
      max_q <= {PGW_EYE_CELL_W{1'b0}};
    end else begin
      filt_done_q <= 1'b0;
      if (s4_valid_q) begin
        out_word_q <= out_word_next[PGW_EYE_WORD_W-1:PGW_EYE_CELL_W];
        out_cell_q <= out_cell_q + 1'b1;
        if (s4_cell_q > max_q) begin
          max_q <= s4_cell_q;
        end
      end

      // Post a full word, which the RAM takes at once
      if (s4_valid_q && out_cell_q == CELL_LAST) begin
        wr_req_q   <= 1'b1;
        wr_addr_q  <= out_addr;
        wr_data_q  <= out_word_next;
        out_widx_q <= out_widx_q + 1'b1;
      end else if (filt_wr_grant) begin
        wr_req_q <= 1'b0;
      end

      // End the pass with the last write
      if (filt_wr_grant && wr_req_q) begin
        wr_count_q  <= wr_count_q + 1'b1;
        filt_done_q <= wr_count_q == WORDS_ALL - 1'b1;
      end
    end
  end

  assign filt_wr_req = wr_req_q;
  assign filt_wr_addr = wr_addr_q;
  assign filt_wr_data = wr_data_q;
  assign filt_done = filt_done_q;
  assign filt_max = max_q;

endmodule
