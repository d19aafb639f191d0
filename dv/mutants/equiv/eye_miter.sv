// Miter of pgw_eye for M0046 and M0047

module tb_eye_miter #(
    parameter integer NUM_CH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_CH-1:0] chan_eye_row_we,
    input wire [NUM_CH*6-1:0] chan_eye_row_addr,
    input wire [NUM_CH*16-1:0] chan_eye_row_data,
    input wire [NUM_CH-1:0] chan_eye_row_clear,
    input wire [NUM_CH-1:0] chan_eye_req,
    input wire [NUM_CH*4-1:0] chan_eye_trials,
    input wire [NUM_CH-1:0] chan_eye_cancel,
    input wire [39:0] csr_eye_row_coef,
    input wire [39:0] csr_eye_col_coef,
    input wire [3:0] csr_eye_value_margin,
    input wire [6:0] csr_eye_run_margin,
    input wire [3:0] csr_eye_min,
    input wire csr_eye_map_req,
    input wire [9:0] csr_eye_map_addr,
    input wire [7:0] csr_eye_rs_addr
);

  wire [NUM_CH-1:0] gold_eye_row_lock, gate_eye_row_lock;
  wire [NUM_CH-1:0] gold_eye_done, gate_eye_done;
  wire [5:0] gold_eye_res_row, gate_eye_res_row;
  wire [6:0] gold_eye_res_col, gate_eye_res_col;
  wire [3:0] gold_eye_res_max, gate_eye_res_max;
  wire gold_eye_res_no_eye, gate_eye_res_no_eye;
  wire gold_eye_map_ack, gate_eye_map_ack;
  wire [31:0] gold_eye_map_rdata, gate_eye_map_rdata;
  wire [15:0] gold_eye_rs_rdata, gate_eye_rs_rdata;

  pgw_eye #(
      .NUM_CH(NUM_CH)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .chan_eye_row_we(chan_eye_row_we),
      .chan_eye_row_addr(chan_eye_row_addr),
      .chan_eye_row_data(chan_eye_row_data),
      .chan_eye_row_clear(chan_eye_row_clear),
      .chan_eye_req(chan_eye_req),
      .chan_eye_trials(chan_eye_trials),
      .chan_eye_cancel(chan_eye_cancel),
      .csr_eye_row_coef(csr_eye_row_coef),
      .csr_eye_col_coef(csr_eye_col_coef),
      .csr_eye_value_margin(csr_eye_value_margin),
      .csr_eye_run_margin(csr_eye_run_margin),
      .csr_eye_min(csr_eye_min),
      .csr_eye_map_req(csr_eye_map_req),
      .csr_eye_map_addr(csr_eye_map_addr),
      .csr_eye_rs_addr(csr_eye_rs_addr),
      .eye_row_lock(gold_eye_row_lock),
      .eye_done(gold_eye_done),
      .eye_res_row(gold_eye_res_row),
      .eye_res_col(gold_eye_res_col),
      .eye_res_max(gold_eye_res_max),
      .eye_res_no_eye(gold_eye_res_no_eye),
      .eye_map_ack(gold_eye_map_ack),
      .eye_map_rdata(gold_eye_map_rdata),
      .eye_rs_rdata(gold_eye_rs_rdata)
  );

  pgw_eye_mut #(
      .NUM_CH(NUM_CH)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .chan_eye_row_we(chan_eye_row_we),
      .chan_eye_row_addr(chan_eye_row_addr),
      .chan_eye_row_data(chan_eye_row_data),
      .chan_eye_row_clear(chan_eye_row_clear),
      .chan_eye_req(chan_eye_req),
      .chan_eye_trials(chan_eye_trials),
      .chan_eye_cancel(chan_eye_cancel),
      .csr_eye_row_coef(csr_eye_row_coef),
      .csr_eye_col_coef(csr_eye_col_coef),
      .csr_eye_value_margin(csr_eye_value_margin),
      .csr_eye_run_margin(csr_eye_run_margin),
      .csr_eye_min(csr_eye_min),
      .csr_eye_map_req(csr_eye_map_req),
      .csr_eye_map_addr(csr_eye_map_addr),
      .csr_eye_rs_addr(csr_eye_rs_addr),
      .eye_row_lock(gate_eye_row_lock),
      .eye_done(gate_eye_done),
      .eye_res_row(gate_eye_res_row),
      .eye_res_col(gate_eye_res_col),
      .eye_res_max(gate_eye_res_max),
      .eye_res_no_eye(gate_eye_res_no_eye),
      .eye_map_ack(gate_eye_map_ack),
      .eye_map_rdata(gate_eye_map_rdata),
      .eye_rs_rdata(gate_eye_rs_rdata)
  );

  // Compare every output, the map word only with its acknowledge
  always @(*) begin
    o_row_lock : assert (gold_eye_row_lock == gate_eye_row_lock);
    o_done : assert (gold_eye_done == gate_eye_done);
    o_res_row : assert (gold_eye_res_row == gate_eye_res_row);
    o_res_col : assert (gold_eye_res_col == gate_eye_res_col);
    o_res_max : assert (gold_eye_res_max == gate_eye_res_max);
    o_res_no_eye : assert (gold_eye_res_no_eye == gate_eye_res_no_eye);
    o_map_ack : assert (gold_eye_map_ack == gate_eye_map_ack);
    if (gold_eye_map_ack) begin
      o_map_rdata : assert (gold_eye_map_rdata == gate_eye_map_rdata);
    end
    o_rs_rdata : assert (gold_eye_rs_rdata == gate_eye_rs_rdata);
  end

  // Give both copies the same row-store entries, since their row stores see the same writes
  always @(*) begin
    a_rows_fill : assume (u_gold.u_rows.fill_entry == u_gate.u_rows.fill_entry);
    a_rows_dbg : assume (u_gold.u_rows.dbg_entry == u_gate.u_rows.dbg_entry);
    l_rows_we : assert (u_gold.u_rows.rows_we == u_gate.u_rows.rows_we);
    l_rows_addr : assert (u_gold.u_rows.rows_addr == u_gate.u_rows.rows_addr);
    l_rows_data : assert (u_gold.u_rows.rows_data == u_gate.u_rows.rows_data);
    l_rows_clear : assert (u_gold.u_rows.rows_clear == u_gate.u_rows.rows_clear);
    l_rows_fill_chan : assert (u_gold.u_rows.fill_chan == u_gate.u_rows.fill_chan);
    l_rows_fill_row : assert (u_gold.u_rows.fill_row == u_gate.u_rows.fill_row);
    l_rows_dbg_addr : assert (u_gold.u_rows.dbg_addr == u_gate.u_rows.dbg_addr);
  end

  // Read the same word in both copies where both read one address, and write the same words
  wire gold_ram_read = u_gold.u_map_ram.g_macro_128.u_macro.ce_in && !u_gold.u_map_ram.g_macro_128.u_macro.we_in;
  wire gate_ram_read = u_gate.u_map_ram.g_macro_128.u_macro.ce_in && !u_gate.u_map_ram.g_macro_128.u_macro.we_in;
  wire gold_ram_write = u_gold.u_map_ram.g_macro_128.u_macro.ce_in && u_gold.u_map_ram.g_macro_128.u_macro.we_in;
  wire gate_ram_write = u_gate.u_map_ram.g_macro_128.u_macro.ce_in && u_gate.u_map_ram.g_macro_128.u_macro.we_in;
  always @(*) begin
    if (gold_ram_read && gate_ram_read && u_gold.u_map_ram.g_macro_128.u_macro.addr_in == u_gate.u_map_ram.g_macro_128.u_macro.addr_in) begin
      a_ram_fetch : assume (u_gold.u_map_ram.g_macro_128.u_macro.fetch == u_gate.u_map_ram.g_macro_128.u_macro.fetch);
    end
    l_ram_write : assert (gold_ram_write == gate_ram_write);
    if (gold_ram_write) begin
      l_ram_write_addr : assert (u_gold.u_map_ram.g_macro_128.u_macro.addr_in == u_gate.u_map_ram.g_macro_128.u_macro.addr_in);
      l_ram_write_data : assert (u_gold.u_map_ram.g_macro_128.u_macro.wd_in == u_gate.u_map_ram.g_macro_128.u_macro.wd_in);
    end
  end

  // Use read data only in the clock after a read of both copies
  wire read_used = u_gold.rd_pipe_q[1] || u_gold.dbg_pipe_q[1];
  wire read_issued = u_gold.rd_pipe_q[0] || u_gold.dbg_pipe_q[0];
  always @(*) begin
    if (read_issued) begin
      l_read_issued : assert (gold_ram_read && gate_ram_read);
    end
    if (read_used) begin
      l_read_used : assert (u_gold.u_map_ram.g_macro_128.u_macro.rd_out == u_gate.u_map_ram.g_macro_128.u_macro.rd_out);
    end
  end

  // Hold every other register equal
  always @(*) begin
    l_state_q : assert (u_gold.state_q == u_gate.state_q);
    l_job_chan_q : assert (u_gold.job_chan_q == u_gate.job_chan_q);
    l_job_trials_q : assert (u_gold.job_trials_q == u_gate.job_trials_q);
    l_lock_q : assert (u_gold.lock_q == u_gate.lock_q);
    l_queued_q : assert (u_gold.queued_q == u_gate.queued_q);
    l_trials_q : assert (u_gold.trials_q == u_gate.trials_q);
    l_last_chan_q : assert (u_gold.last_chan_q == u_gate.last_chan_q);
    l_done_q : assert (u_gold.done_q == u_gate.done_q);
    l_res_row_q : assert (u_gold.res_row_q == u_gate.res_row_q);
    l_res_col_q : assert (u_gold.res_col_q == u_gate.res_col_q);
    l_res_max_q : assert (u_gold.res_max_q == u_gate.res_max_q);
    l_res_no_eye_q : assert (u_gold.res_no_eye_q == u_gate.res_no_eye_q);
    l_fill_idx_q : assert (u_gold.fill_idx_q == u_gate.fill_idx_q);
    l_stage_word_q : assert (u_gold.stage_word_q == u_gate.stage_word_q);
`ifndef PGW_EQUIV_M0047
    l_stage_valid_q : assert (u_gold.stage_valid_q == u_gate.stage_valid_q);
`endif
    l_rd_count_q : assert (u_gold.rd_count_q == u_gate.rd_count_q);
    l_rd_busy_q : assert (u_gold.rd_busy_q == u_gate.rd_busy_q);
    l_rd_pipe_q : assert (u_gold.rd_pipe_q == u_gate.rd_pipe_q);
    l_dbg_pipe_q : assert (u_gold.dbg_pipe_q == u_gate.dbg_pipe_q);
    l_dbg_lane_q : assert (u_gold.dbg_lane_q == u_gate.dbg_lane_q);
`ifdef PGW_EQUIV_M0047
    l_ram_ce_q : assert (u_gold.ram_ce_q == u_gate.ram_ce_q);
`endif
    l_ram_we_q : assert (u_gold.ram_we_q == u_gate.ram_we_q);
    l_ram_addr_q : assert (u_gold.ram_addr_q == u_gate.ram_addr_q);
    l_ram_wdata_q : assert (u_gold.ram_wdata_q == u_gate.ram_wdata_q);
    l_filt_run_q : assert (u_gold.u_filt.run_q == u_gate.u_filt.run_q);
    l_filt_col_q : assert (u_gold.u_filt.col_q == u_gate.u_filt.col_q);
    l_filt_taps_q : assert (u_gold.u_filt.taps_q == u_gate.u_filt.taps_q);
    l_filt_filt_done_q : assert (u_gold.u_filt.filt_done_q == u_gate.u_filt.filt_done_q);
    l_filt_in_pos_q : assert (u_gold.u_filt.in_pos_q == u_gate.u_filt.in_pos_q);
    l_filt_src_q : assert (u_gold.u_filt.src_q == u_gate.u_filt.src_q);
    l_filt_src_cnt_q : assert (u_gold.u_filt.src_cnt_q == u_gate.u_filt.src_cnt_q);
    l_filt_words_in_q : assert (u_gold.u_filt.words_in_q == u_gate.u_filt.words_in_q);
    l_filt_win_q : assert (u_gold.u_filt.win_q == u_gate.u_filt.win_q);
    l_filt_row_emit_q : assert (u_gold.u_filt.row_emit_q == u_gate.u_filt.row_emit_q);
    l_filt_row_emit_col_q : assert (u_gold.u_filt.row_emit_col_q == u_gate.u_filt.row_emit_col_q);
    l_filt_col_window_q_0 : assert (u_gold.u_filt.col_window_q[0] == u_gate.u_filt.col_window_q[0]);
    l_filt_col_window_q_1 : assert (u_gold.u_filt.col_window_q[1] == u_gate.u_filt.col_window_q[1]);
    l_filt_col_window_q_2 : assert (u_gold.u_filt.col_window_q[2] == u_gate.u_filt.col_window_q[2]);
    l_filt_col_window_q_3 : assert (u_gold.u_filt.col_window_q[3] == u_gate.u_filt.col_window_q[3]);
    l_filt_col_window_q_4 : assert (u_gold.u_filt.col_window_q[4] == u_gate.u_filt.col_window_q[4]);
    l_filt_col_prologue_q : assert (u_gold.u_filt.col_prologue_q == u_gate.u_filt.col_prologue_q);
    l_filt_col_row_q : assert (u_gold.u_filt.col_row_q == u_gate.u_filt.col_row_q);
    l_filt_col_cell_q : assert (u_gold.u_filt.col_cell_q == u_gate.u_filt.col_cell_q);
    l_filt_col_strip_q : assert (u_gold.u_filt.col_strip_q == u_gate.u_filt.col_strip_q);
    l_filt_col_in_done_q : assert (u_gold.u_filt.col_in_done_q == u_gate.u_filt.col_in_done_q);
    l_filt_s0_x_q : assert (u_gold.u_filt.s0_x_q == u_gate.u_filt.s0_x_q);
    l_filt_s0_valid_q : assert (u_gold.u_filt.s0_valid_q == u_gate.u_filt.s0_valid_q);
    l_filt_s1_prod_q_0 : assert (u_gold.u_filt.s1_prod_q[0] == u_gate.u_filt.s1_prod_q[0]);
    l_filt_s1_prod_q_1 : assert (u_gold.u_filt.s1_prod_q[1] == u_gate.u_filt.s1_prod_q[1]);
    l_filt_s1_prod_q_2 : assert (u_gold.u_filt.s1_prod_q[2] == u_gate.u_filt.s1_prod_q[2]);
    l_filt_s1_prod_q_3 : assert (u_gold.u_filt.s1_prod_q[3] == u_gate.u_filt.s1_prod_q[3]);
    l_filt_s1_prod_q_4 : assert (u_gold.u_filt.s1_prod_q[4] == u_gate.u_filt.s1_prod_q[4]);
    l_filt_s1_valid_q : assert (u_gold.u_filt.s1_valid_q == u_gate.u_filt.s1_valid_q);
    l_filt_s2_sum01_q : assert (u_gold.u_filt.s2_sum01_q == u_gate.u_filt.s2_sum01_q);
    l_filt_s2_sum23_q : assert (u_gold.u_filt.s2_sum23_q == u_gate.u_filt.s2_sum23_q);
    l_filt_s2_prod4_q : assert (u_gold.u_filt.s2_prod4_q == u_gate.u_filt.s2_prod4_q);
    l_filt_s2_valid_q : assert (u_gold.u_filt.s2_valid_q == u_gate.u_filt.s2_valid_q);
    l_filt_s3_sum_q : assert (u_gold.u_filt.s3_sum_q == u_gate.u_filt.s3_sum_q);
    l_filt_s3_valid_q : assert (u_gold.u_filt.s3_valid_q == u_gate.u_filt.s3_valid_q);
    l_filt_s4_cell_q : assert (u_gold.u_filt.s4_cell_q == u_gate.u_filt.s4_cell_q);
    l_filt_s4_valid_q : assert (u_gold.u_filt.s4_valid_q == u_gate.u_filt.s4_valid_q);
    l_filt_out_word_q : assert (u_gold.u_filt.out_word_q == u_gate.u_filt.out_word_q);
    l_filt_out_cell_q : assert (u_gold.u_filt.out_cell_q == u_gate.u_filt.out_cell_q);
    l_filt_out_widx_q : assert (u_gold.u_filt.out_widx_q == u_gate.u_filt.out_widx_q);
    l_filt_wr_req_q : assert (u_gold.u_filt.wr_req_q == u_gate.u_filt.wr_req_q);
    l_filt_wr_addr_q : assert (u_gold.u_filt.wr_addr_q == u_gate.u_filt.wr_addr_q);
    l_filt_wr_data_q : assert (u_gold.u_filt.wr_data_q == u_gate.u_filt.wr_data_q);
    l_filt_wr_count_q : assert (u_gold.u_filt.wr_count_q == u_gate.u_filt.wr_count_q);
    l_filt_max_q : assert (u_gold.u_filt.max_q == u_gate.u_filt.max_q);
    l_arg_state_q : assert (u_gold.u_argmax.state_q == u_gate.u_argmax.state_q);
    l_arg_max_q : assert (u_gold.u_argmax.max_q == u_gate.u_argmax.max_q);
    l_arg_min_q : assert (u_gold.u_argmax.min_q == u_gate.u_argmax.min_q);
    l_arg_run_margin_q : assert (u_gold.u_argmax.run_margin_q == u_gate.u_argmax.run_margin_q);
    l_arg_thresh_q : assert (u_gold.u_argmax.thresh_q == u_gate.u_argmax.thresh_q);
    l_arg_candidate_q : assert (u_gold.u_argmax.candidate_q == u_gate.u_argmax.candidate_q);
    l_arg_word_valid_q : assert (u_gold.u_argmax.word_valid_q == u_gate.u_argmax.word_valid_q);
    l_arg_group_q : assert (u_gold.u_argmax.group_q == u_gate.u_argmax.group_q);
    l_arg_word_idx_q : assert (u_gold.u_argmax.word_idx_q == u_gate.u_argmax.word_idx_q);
    l_arg_words_in_q : assert (u_gold.u_argmax.words_in_q == u_gate.u_argmax.words_in_q);
    l_arg_run_len_q : assert (u_gold.u_argmax.run_len_q == u_gate.u_argmax.run_len_q);
    l_arg_run_start_q : assert (u_gold.u_argmax.run_start_q == u_gate.u_argmax.run_start_q);
    l_arg_best_len_q : assert (u_gold.u_argmax.best_len_q == u_gate.u_argmax.best_len_q);
    l_arg_best_start_q : assert (u_gold.u_argmax.best_start_q == u_gate.u_argmax.best_start_q);
    l_arg_rec_valid_q : assert (u_gold.u_argmax.rec_valid_q == u_gate.u_argmax.rec_valid_q);
    l_arg_rec_row_q : assert (u_gold.u_argmax.rec_row_q == u_gate.u_argmax.rec_row_q);
    l_arg_rec_len_q : assert (u_gold.u_argmax.rec_len_q == u_gate.u_argmax.rec_len_q);
    l_arg_rec_start_q : assert (u_gold.u_argmax.rec_start_q == u_gate.u_argmax.rec_start_q);
    l_arg_best_all_q : assert (u_gold.u_argmax.best_all_q == u_gate.u_argmax.best_all_q);
    l_arg_tie_thresh_q : assert (u_gold.u_argmax.tie_thresh_q == u_gate.u_argmax.tie_thresh_q);
    l_arg_scan_row_q : assert (u_gold.u_argmax.scan_row_q == u_gate.u_argmax.scan_row_q);
    l_arg_tie_any_q : assert (u_gold.u_argmax.tie_any_q == u_gate.u_argmax.tie_any_q);
    l_arg_tie_first_q : assert (u_gold.u_argmax.tie_first_q == u_gate.u_argmax.tie_first_q);
    l_arg_tie_last_q : assert (u_gold.u_argmax.tie_last_q == u_gate.u_argmax.tie_last_q);
    l_arg_pick_row_q : assert (u_gold.u_argmax.pick_row_q == u_gate.u_argmax.pick_row_q);
    l_arg_done_q : assert (u_gold.u_argmax.done_q == u_gate.u_argmax.done_q);
    l_arg_res_row_q : assert (u_gold.u_argmax.res_row_q == u_gate.u_argmax.res_row_q);
    l_arg_res_col_q : assert (u_gold.u_argmax.res_col_q == u_gate.u_argmax.res_col_q);
    l_arg_res_no_eye_q : assert (u_gold.u_argmax.res_no_eye_q == u_gate.u_argmax.res_no_eye_q);
  end

  genvar row;
  generate
    for (row = 0; row < 64; row = row + 1) begin : g_row
      always @(*) begin
        l_arg_len : assert (u_gold.u_argmax.len_q[row] == u_gate.u_argmax.len_q[row]);
        l_arg_mid : assert (u_gold.u_argmax.mid_q[row] == u_gate.u_argmax.mid_q[row]);
      end
    end
  endgenerate

  // Bound the planted difference, the staged-word valid for M0047 and the RAM enable for M0046
  always @(*) begin
`ifdef PGW_EQUIV_M0047
    if (u_gold.stage_valid_q != u_gate.stage_valid_q) begin
      d_stage : assert (u_gate.stage_valid_q && u_gold.state_q <= 3'd2 && !u_gold.u_filt.run_q &&
          u_gold.u_argmax.state_q == 3'd0 && !u_gold.rd_busy_q && u_gold.rd_pipe_q == 2'b00);
`else
    if (u_gold.ram_ce_q != u_gate.ram_ce_q) begin
      d_enable : assert (u_gate.ram_ce_q && !u_gold.ram_we_q && u_gold.rd_pipe_q == 2'b00 &&
          u_gold.dbg_pipe_q == 2'b00);
`endif
    end
  end

endmodule
