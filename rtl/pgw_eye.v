// Eye engine: job queue, phases and map RAM port

module pgw_eye (
    clk,
    rst_n,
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
    csr_eye_row_coef,
    csr_eye_col_coef,
    csr_eye_value_margin,
    csr_eye_run_margin,
    csr_eye_min,
    csr_eye_map_req,
    csr_eye_map_addr,
    eye_map_ack,
    eye_map_rdata,
    csr_eye_rs_addr,
    eye_rs_rdata
);

  parameter integer NUM_CH = 4;

  `include "pgw_defs.vh"
  `include "pgw_eye.vh"

  localparam integer CH_IDX_W = 2;
  localparam integer WCNT_W = 9;
  localparam [WCNT_W-1:0] WORDS_ALL = PGW_EYE_WORDS[WCNT_W-1:0];
  localparam [PGW_EYE_WADDR_W-1:0] WORD_LAST = 8'd255;
  localparam integer LANE_W = 32;
  localparam integer LANE_SEL_W = 2;
  localparam [CH_IDX_W-1:0] CH_LAST = NUM_CH[CH_IDX_W-1:0] - 1'b1;

  // Engine states
  localparam integer ES_W = 3;
  localparam [ES_W-1:0] ES_CLEAR = 3'd0;
  localparam [ES_W-1:0] ES_IDLE = 3'd1;
  localparam [ES_W-1:0] ES_FILL = 3'd2;
  localparam [ES_W-1:0] ES_ROW = 3'd3;
  localparam [ES_W-1:0] ES_COL = 3'd4;
  localparam [ES_W-1:0] ES_ARG = 3'd5;

  input wire clk;
  input wire rst_n;

  // Channel side
  input wire [NUM_CH-1:0] chan_eye_row_we;
  input wire [NUM_CH*PGW_EYE_ROW_W-1:0] chan_eye_row_addr;
  input wire [NUM_CH*PGW_EYE_ENTRY_W-1:0] chan_eye_row_data;
  input wire [NUM_CH-1:0] chan_eye_row_clear;
  input wire [NUM_CH-1:0] chan_eye_req;
  input wire [NUM_CH*PGW_CNT_W-1:0] chan_eye_trials;
  input wire [NUM_CH-1:0] chan_eye_cancel;
  output wire [NUM_CH-1:0] eye_row_lock;
  output wire [NUM_CH-1:0] eye_done;
  output wire [PGW_EYE_ROW_W-1:0] eye_res_row;
  output wire [PGW_EYE_COL_W-1:0] eye_res_col;
  output wire [PGW_EYE_CELL_W-1:0] eye_res_max;
  output wire eye_res_no_eye;

  // Settings
  input wire [PGW_EYE_TAPS_W-1:0] csr_eye_row_coef;
  input wire [PGW_EYE_TAPS_W-1:0] csr_eye_col_coef;
  input wire [PGW_EYE_VMARGIN_W-1:0] csr_eye_value_margin;
  input wire [PGW_EYE_RMARGIN_W-1:0] csr_eye_run_margin;
  input wire [PGW_EYE_CELL_W-1:0] csr_eye_min;

  // Debug reads
  input wire csr_eye_map_req;
  input wire [PGW_EYE_MAP_IDX_W-1:0] csr_eye_map_addr;
  output wire eye_map_ack;
  output wire [LANE_W-1:0] eye_map_rdata;
  input wire [PGW_EYE_RS_IDX_W-1:0] csr_eye_rs_addr;
  output wire [PGW_EYE_ENTRY_W-1:0] eye_rs_rdata;

  reg [ES_W-1:0] state_q;
  reg [CH_IDX_W-1:0] job_chan_q;
  reg [PGW_CNT_W-1:0] job_trials_q;
  reg [NUM_CH-1:0] lock_q;
  reg [NUM_CH-1:0] queued_q;
  reg [NUM_CH*PGW_CNT_W-1:0] trials_q;
  reg [CH_IDX_W-1:0] last_chan_q;
  reg [NUM_CH-1:0] done_q;
  reg [PGW_EYE_ROW_W-1:0] res_row_q;
  reg [PGW_EYE_COL_W-1:0] res_col_q;
  reg [PGW_EYE_CELL_W-1:0] res_max_q;
  reg res_no_eye_q;

  wire job_run = (state_q == ES_FILL) || (state_q == ES_ROW) || (state_q == ES_COL) ||
      (state_q == ES_ARG);
  wire fill_run = state_q == ES_FILL;

  // Requests and cancels that count
  wire [NUM_CH-1:0] req_take = chan_eye_req & ~lock_q & ~chan_eye_cancel;
  wire [NUM_CH-1:0] cancel_take = chan_eye_cancel & lock_q;
  wire [NUM_CH-1:0] job_onehot = {{(NUM_CH - 1) {1'b0}}, 1'b1} << job_chan_q;
  wire job_cancel = job_run && |(cancel_take & job_onehot);
  wire [NUM_CH-1:0] queued_ok = queued_q & ~cancel_take;

  // Pick the first queued channel after the one served last
  reg pick_any;
  reg [CH_IDX_W-1:0] pick_chan;
  reg [CH_IDX_W-1:0] pick_try;
  reg pick_hit;
  integer ip;

  always @(*) begin
    pick_any  = 1'b0;
    pick_chan = {CH_IDX_W{1'b0}};
    pick_try  = last_chan_q;
    for (ip = 0; ip < NUM_CH; ip = ip + 1) begin
      pick_try = (pick_try == CH_LAST) ? {CH_IDX_W{1'b0}} : pick_try + 1'b1;
      pick_hit = |(queued_ok & ({{(NUM_CH - 1) {1'b0}}, 1'b1} << pick_try));
      if (!pick_any && pick_hit) begin
        pick_any  = 1'b1;
        pick_chan = pick_try;
      end
    end
  end

  wire job_pick = (state_q == ES_IDLE) && pick_any;

  // Trial count of the picked channel
  reg [PGW_CNT_W-1:0] pick_trials;
  integer it;

  always @(*) begin
    pick_trials = {PGW_CNT_W{1'b0}};
    for (it = 0; it < NUM_CH; it = it + 1) begin
      if (pick_chan == it[CH_IDX_W-1:0]) begin
        pick_trials = trials_q[it*PGW_CNT_W+:PGW_CNT_W];
      end
    end
  end

  wire [NUM_CH-1:0] pick_onehot = {{(NUM_CH - 1) {1'b0}}, 1'b1} << pick_chan;

  // Row stores
  wire [PGW_EYE_ENTRY_W-1:0] fill_entry;
  reg [PGW_EYE_WADDR_W-1:0] fill_idx_q;

  pgw_eye_rows #(
      .NUM_CH(NUM_CH)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .rows_we(chan_eye_row_we & ~lock_q),
      .rows_addr(chan_eye_row_addr),
      .rows_data(chan_eye_row_data),
      .rows_clear(chan_eye_row_clear & ~lock_q),
      .fill_chan(job_chan_q),
      .fill_row(fill_idx_q[PGW_EYE_WADDR_W-1-:PGW_EYE_ROW_W]),
      .fill_entry(fill_entry),
      .dbg_addr(csr_eye_rs_addr),
      .dbg_entry(eye_rs_rdata)
  );

  // Fill word: N between the edges of a non-empty row
  reg [PGW_EYE_WORD_W-1:0] fill_word;
  reg [PGW_EYE_COL_W-1:0] fill_col;
  wire [PGW_EYE_COL_W-1:0] fill_left = fill_entry[PGW_EYE_LEFT_LSB+:PGW_EYE_COL_W];
  wire [PGW_EYE_COL_W-1:0] fill_right = fill_entry[PGW_EYE_RIGHT_LSB+:PGW_EYE_COL_W];
  wire fill_empty = fill_entry[PGW_EYE_EMPTY_BIT];
  integer ix;

  always @(*) begin
    fill_word = {PGW_EYE_WORD_W{1'b0}};
    fill_col  = {PGW_EYE_COL_W{1'b0}};
    for (ix = 0; ix < PGW_EYE_CELLS_PER_WORD; ix = ix + 1) begin
      fill_col = {fill_idx_q[PGW_EYE_QUARTER_W-1:0], ix[PGW_EYE_CELL_IDX_W-1:0]};
      if (fill_run && !fill_empty && fill_col >= fill_left && fill_col <= fill_right) begin
        fill_word[ix*PGW_EYE_CELL_W+:PGW_EYE_CELL_W] = job_trials_q;
      end
    end
  end

  // Sub-units and their handshakes
  wire filt_take;
  wire filt_wr_req;
  wire [PGW_EYE_WADDR_W-1:0] filt_wr_addr;
  wire [PGW_EYE_WORD_W-1:0] filt_wr_data;
  wire filt_done;
  wire [PGW_EYE_CELL_W-1:0] filt_max;
  wire arg_take;
  wire arg_done;
  wire [PGW_EYE_ROW_W-1:0] arg_row;
  wire [PGW_EYE_COL_W-1:0] arg_col;
  wire arg_no_eye;

  // Staged read word and the read sequence of the pass
  reg [PGW_EYE_WORD_W-1:0] stage_word_q;
  reg stage_valid_q;
  reg [WCNT_W-1:0] rd_count_q;
  reg rd_busy_q;
  reg [1:0] rd_pipe_q;
  reg [1:0] dbg_pipe_q;
  reg [LANE_SEL_W-1:0] dbg_lane_q;

  wire pass_run = (state_q == ES_ROW) || (state_q == ES_COL) || (state_q == ES_ARG);
  wire rd_want = pass_run && !stage_valid_q && !rd_busy_q && (rd_count_q < WORDS_ALL);
  wire [PGW_EYE_WADDR_W-1:0] rd_idx = rd_count_q[PGW_EYE_WADDR_W-1:0];
  wire [PGW_EYE_WADDR_W-1:0] rd_addr = (state_q == ES_COL) ?
      {rd_idx[PGW_EYE_ROW_W-1:0], rd_idx[PGW_EYE_WADDR_W-1-:PGW_EYE_QUARTER_W]} : rd_idx;
  wire dbg_want = csr_eye_map_req && (dbg_pipe_q == 2'b00) && (state_q != ES_CLEAR);

  // One RAM access per clock: pass write, pass read, debug read, then fill
  wire grant_wr = filt_wr_req;
  wire grant_rd = rd_want && !grant_wr;
  wire grant_dbg = dbg_want && !grant_wr && !grant_rd;
  wire grant_fill = (fill_run || (state_q == ES_CLEAR)) && !grant_dbg;
  wire fill_last = grant_fill && (fill_idx_q == WORD_LAST);

  reg ram_ce_q;
  reg ram_we_q;
  reg [PGW_EYE_WADDR_W-1:0] ram_addr_q;
  reg [PGW_EYE_WORD_W-1:0] ram_wdata_q;
  wire [PGW_EYE_WORD_W-1:0] ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_ce_q <= 1'b0;
      ram_we_q <= 1'b0;
      ram_addr_q <= {PGW_EYE_WADDR_W{1'b0}};
      ram_wdata_q <= {PGW_EYE_WORD_W{1'b0}};
    end else begin
      ram_ce_q <= grant_wr | grant_rd | grant_dbg | grant_fill;
      ram_we_q <= grant_wr | grant_fill;
      if (grant_wr) begin
        ram_addr_q  <= filt_wr_addr;
        ram_wdata_q <= filt_wr_data;
      end else if (grant_rd) begin
        ram_addr_q <= rd_addr;
      end else if (grant_dbg) begin
        ram_addr_q <= csr_eye_map_addr[PGW_EYE_MAP_IDX_W-1-:PGW_EYE_WADDR_W];
      end else if (grant_fill) begin
        ram_addr_q  <= fill_idx_q;
        ram_wdata_q <= fill_word;
      end
    end
  end

  pgw_ram_sp #(
      .DEPTH(PGW_EYE_WORDS),
      .WIDTH(PGW_EYE_WORD_W)
  ) u_map_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ram_ce(ram_ce_q),
      .ram_we(ram_we_q),
      .ram_addr(ram_addr_q),
      .ram_wdata(ram_wdata_q),
      .ram_rdata(ram_rdata)
  );

  // Track reads to the clock their data comes
  wire stage_take = filt_take | arg_take;
  wire pass_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pipe_q <= 2'b00;
      dbg_pipe_q <= 2'b00;
      dbg_lane_q <= {LANE_SEL_W{1'b0}};
      rd_busy_q <= 1'b0;
      rd_count_q <= {WCNT_W{1'b0}};
      stage_valid_q <= 1'b0;
      stage_word_q <= {PGW_EYE_WORD_W{1'b0}};
    end else begin
      rd_pipe_q  <= {rd_pipe_q[0], grant_rd};
      dbg_pipe_q <= {dbg_pipe_q[0], grant_dbg};
      if (grant_dbg) begin
        dbg_lane_q <= csr_eye_map_addr[LANE_SEL_W-1:0];
      end
      if (pass_start || job_cancel) begin
        rd_busy_q <= 1'b0;
        rd_count_q <= {WCNT_W{1'b0}};
        stage_valid_q <= 1'b0;
      end else begin
        if (grant_rd) begin
          rd_busy_q  <= 1'b1;
          rd_count_q <= rd_count_q + 1'b1;
        end else if (rd_pipe_q[1]) begin
          rd_busy_q <= 1'b0;
        end
        if (rd_pipe_q[1]) begin
          stage_valid_q <= 1'b1;
          stage_word_q  <= ram_rdata;
        end else if (stage_take) begin
          stage_valid_q <= 1'b0;
        end
      end
    end
  end

  assign eye_map_ack   = dbg_pipe_q[1];
  assign eye_map_rdata = ram_rdata[dbg_lane_q*LANE_W+:LANE_W];

  // Phase sequence
  wire fill_end = fill_run && fill_last;
  wire row_end = (state_q == ES_ROW) && filt_done;
  wire col_end = (state_q == ES_COL) && filt_done;
  wire arg_end = (state_q == ES_ARG) && arg_done;
  assign pass_start = fill_end | row_end | col_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ES_CLEAR;
      fill_idx_q <= {PGW_EYE_WADDR_W{1'b0}};
      job_chan_q <= {CH_IDX_W{1'b0}};
      job_trials_q <= {PGW_CNT_W{1'b0}};
      last_chan_q <= CH_LAST;
    end else begin
      if (grant_fill) begin
        fill_idx_q <= fill_idx_q + 1'b1;
      end
      if (job_cancel) begin
        state_q <= ES_IDLE;
        fill_idx_q <= {PGW_EYE_WADDR_W{1'b0}};
      end else begin
        case (state_q)
          ES_CLEAR: begin
            if (fill_last) begin
              state_q <= ES_IDLE;
            end
          end
          ES_IDLE: begin
            if (job_pick) begin
              state_q <= ES_FILL;
              job_chan_q <= pick_chan;
              job_trials_q <= pick_trials;
              last_chan_q <= pick_chan;
            end
          end
          ES_FILL: begin
            if (fill_end) begin
              state_q <= ES_ROW;
            end
          end
          ES_ROW: begin
            if (row_end) begin
              state_q <= ES_COL;
            end
          end
          ES_COL: begin
            if (col_end) begin
              state_q <= ES_ARG;
            end
          end
          ES_ARG: begin
            if (arg_end) begin
              state_q <= ES_IDLE;
            end
          end
          default: begin
            state_q <= ES_IDLE;
          end
        endcase
      end
    end
  end

  // Queue, lock and done
  integer ic;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= {NUM_CH{1'b0}};
      queued_q <= {NUM_CH{1'b0}};
      trials_q <= {(NUM_CH * PGW_CNT_W) {1'b0}};
      done_q <= {NUM_CH{1'b0}};
      res_row_q <= {PGW_EYE_ROW_W{1'b0}};
      res_col_q <= {PGW_EYE_COL_W{1'b0}};
      res_max_q <= {PGW_EYE_CELL_W{1'b0}};
      res_no_eye_q <= 1'b0;
    end else begin
      done_q <= {NUM_CH{1'b0}};
      for (ic = 0; ic < NUM_CH; ic = ic + 1) begin
        if (req_take[ic]) begin
          trials_q[ic*PGW_CNT_W+:PGW_CNT_W] <= chan_eye_trials[ic*PGW_CNT_W+:PGW_CNT_W];
        end
      end
      queued_q <= (queued_q | req_take) & ~cancel_take & ~(job_pick ? pick_onehot : {NUM_CH{1'b0}});

      // A cancel in the finishing clock wins
      if (arg_end && !job_cancel) begin
        done_q <= job_onehot;
        lock_q <= (lock_q | req_take) & ~cancel_take & ~job_onehot;
        res_row_q <= arg_row;
        res_col_q <= arg_col;
        res_max_q <= filt_max;
        res_no_eye_q <= arg_no_eye;
      end else begin
        lock_q <= (lock_q | req_take) & ~cancel_take;
      end
    end
  end

  assign eye_row_lock = lock_q;
  assign eye_done = done_q;
  assign eye_res_row = res_row_q;
  assign eye_res_col = res_col_q;
  assign eye_res_max = res_max_q;
  assign eye_res_no_eye = res_no_eye_q;

  // Filter passes
  wire filt_start = fill_end | row_end;

  pgw_eye_filt u_filt (
      .clk(clk),
      .rst_n(rst_n),
      .filt_start(filt_start),
      .filt_col(row_end),
      .filt_taps(row_end ? csr_eye_col_coef : csr_eye_row_coef),
      .filt_flush(job_cancel),
      .stage_valid(stage_valid_q & (state_q != ES_ARG)),
      .stage_word(stage_word_q),
      .filt_take(filt_take),
      .filt_wr_req(filt_wr_req),
      .filt_wr_addr(filt_wr_addr),
      .filt_wr_data(filt_wr_data),
      .filt_wr_grant(grant_wr),
      .filt_done(filt_done),
      .filt_max(filt_max)
  );

  pgw_eye_argmax u_argmax (
      .clk(clk),
      .rst_n(rst_n),
      .arg_start(col_end),
      .arg_flush(job_cancel),
      .arg_max(filt_max),
      .arg_value_margin(csr_eye_value_margin),
      .arg_run_margin(csr_eye_run_margin),
      .arg_min(csr_eye_min),
      .stage_valid(stage_valid_q & (state_q == ES_ARG)),
      .stage_word(stage_word_q),
      .arg_take(arg_take),
      .arg_done(arg_done),
      .arg_row(arg_row),
      .arg_col(arg_col),
      .arg_no_eye(arg_no_eye)
  );

endmodule
