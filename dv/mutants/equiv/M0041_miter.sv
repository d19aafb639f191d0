// Miter of pgw_eye_argmax for M0041

module tb_m0041_miter (
    input wire clk,
    input wire rst_n,
    input wire arg_start,
    input wire arg_flush,
    input wire [3:0] arg_max,
    input wire [3:0] arg_value_margin,
    input wire [6:0] arg_run_margin,
    input wire [3:0] arg_min,
    input wire stage_valid,
    input wire [127:0] stage_word
);

  wire gold_take, gate_take;
  wire gold_done, gate_done;
  wire [5:0] gold_row, gate_row;
  wire [6:0] gold_col, gate_col;
  wire gold_no_eye, gate_no_eye;

  pgw_eye_argmax u_gold (
      .clk(clk), .rst_n(rst_n), .arg_start(arg_start), .arg_flush(arg_flush), .arg_max(arg_max),
      .arg_value_margin(arg_value_margin), .arg_run_margin(arg_run_margin), .arg_min(arg_min),
      .stage_valid(stage_valid), .stage_word(stage_word), .arg_take(gold_take), .arg_done(gold_done),
      .arg_row(gold_row), .arg_col(gold_col), .arg_no_eye(gold_no_eye)
  );

  pgw_eye_argmax_mut u_gate (
      .clk(clk), .rst_n(rst_n), .arg_start(arg_start), .arg_flush(arg_flush), .arg_max(arg_max),
      .arg_value_margin(arg_value_margin), .arg_run_margin(arg_run_margin), .arg_min(arg_min),
      .stage_valid(stage_valid), .stage_word(stage_word), .arg_take(gate_take), .arg_done(gate_done),
      .arg_row(gate_row), .arg_col(gate_col), .arg_no_eye(gate_no_eye)
  );

  // Compare every output
  always @(*) begin
    o_take : assert (gold_take == gate_take);
    o_done : assert (gold_done == gate_done);
    o_row : assert (gold_row == gate_row);
    o_col : assert (gold_col == gate_col);
    o_no_eye : assert (gold_no_eye == gate_no_eye);
  end

  // Hold every register equal
  always @(*) begin
    l_state_q : assert (u_gold.state_q == u_gate.state_q);
    l_max_q : assert (u_gold.max_q == u_gate.max_q);
    l_min_q : assert (u_gold.min_q == u_gate.min_q);
    l_run_margin_q : assert (u_gold.run_margin_q == u_gate.run_margin_q);
    l_thresh_q : assert (u_gold.thresh_q == u_gate.thresh_q);
    l_candidate_q : assert (u_gold.candidate_q == u_gate.candidate_q);
    l_word_valid_q : assert (u_gold.word_valid_q == u_gate.word_valid_q);
    l_group_q : assert (u_gold.group_q == u_gate.group_q);
    l_word_idx_q : assert (u_gold.word_idx_q == u_gate.word_idx_q);
    l_words_in_q : assert (u_gold.words_in_q == u_gate.words_in_q);
    l_run_len_q : assert (u_gold.run_len_q == u_gate.run_len_q);
    l_run_start_q : assert (u_gold.run_start_q == u_gate.run_start_q);
    l_best_len_q : assert (u_gold.best_len_q == u_gate.best_len_q);
    l_best_start_q : assert (u_gold.best_start_q == u_gate.best_start_q);
    l_rec_valid_q : assert (u_gold.rec_valid_q == u_gate.rec_valid_q);
    l_rec_row_q : assert (u_gold.rec_row_q == u_gate.rec_row_q);
    l_rec_len_q : assert (u_gold.rec_len_q == u_gate.rec_len_q);
    l_rec_start_q : assert (u_gold.rec_start_q == u_gate.rec_start_q);
    l_best_all_q : assert (u_gold.best_all_q == u_gate.best_all_q);
    l_tie_thresh_q : assert (u_gold.tie_thresh_q == u_gate.tie_thresh_q);
    l_scan_row_q : assert (u_gold.scan_row_q == u_gate.scan_row_q);
    l_tie_any_q : assert (u_gold.tie_any_q == u_gate.tie_any_q);
    l_tie_first_q : assert (u_gold.tie_first_q == u_gate.tie_first_q);
    l_tie_last_q : assert (u_gold.tie_last_q == u_gate.tie_last_q);
    l_pick_row_q : assert (u_gold.pick_row_q == u_gate.pick_row_q);
    l_done_q : assert (u_gold.done_q == u_gate.done_q);
    l_res_row_q : assert (u_gold.res_row_q == u_gate.res_row_q);
    l_res_col_q : assert (u_gold.res_col_q == u_gate.res_col_q);
    l_res_no_eye_q : assert (u_gold.res_no_eye_q == u_gate.res_no_eye_q);
  end

  genvar row;
  generate
    for (row = 0; row < 64; row = row + 1) begin : g_row
      always @(*) begin
        l_len : assert (u_gold.len_q[row] == u_gate.len_q[row]);
        l_mid : assert (u_gold.mid_q[row] == u_gate.mid_q[row]);
      end
    end
  endgenerate

  // Bound every run by the cells of the row already scanned, so a recorded run never exceeds 128
  wire [1:0] quarter = u_gold.word_idx_q[1:0];
  wire [8:0] scanned = {2'b00, quarter, u_gold.group_q, 2'b00};
  wire [8:0] word_end = (quarter == 2'd3) ? 9'd0 : ({7'd0, quarter} + 9'd1) << 5;
  always @(*) begin
    if (u_gold.state_q == 3'd1) begin
      if (u_gold.word_valid_q) begin
        r_loaded : assert (u_gold.words_in_q != 9'd0);
        r_scan_run : assert ({1'b0, u_gold.run_len_q} <= scanned && {1'b0, u_gold.best_len_q} <= scanned);
      end else begin
        r_gap_group : assert (u_gold.group_q == 3'd0);
        if (u_gold.words_in_q == 9'd0) begin
          r_start_run : assert (u_gold.run_len_q == 8'd0 && u_gold.best_len_q == 8'd0);
        end else begin
          r_gap_run : assert ({1'b0, u_gold.run_len_q} <= word_end && {1'b0, u_gold.best_len_q} <= word_end);
        end
      end
      if (u_gold.words_in_q != 9'd0) begin
        r_next_word : assert (u_gold.words_in_q[1:0] == quarter + 2'd1);
      end
    end
    r_record : assert (u_gold.rec_len_q <= 8'd128);
  end

endmodule
