// Miter of pgw_eye_filt for M0036

module tb_m0036_miter (
    input wire clk,
    input wire rst_n,
    input wire filt_start,
    input wire filt_col,
    input wire [39:0] filt_taps,
    input wire filt_flush,
    input wire stage_valid,
    input wire [127:0] stage_word,
    input wire filt_wr_grant
);

  wire gold_take, gate_take;
  wire gold_wr_req, gate_wr_req;
  wire [7:0] gold_wr_addr, gate_wr_addr;
  wire [127:0] gold_wr_data, gate_wr_data;
  wire gold_done, gate_done;
  wire [3:0] gold_max, gate_max;

  pgw_eye_filt u_gold (
      .clk(clk), .rst_n(rst_n), .filt_start(filt_start), .filt_col(filt_col), .filt_taps(filt_taps),
      .filt_flush(filt_flush), .stage_valid(stage_valid), .stage_word(stage_word), .filt_take(gold_take),
      .filt_wr_req(gold_wr_req), .filt_wr_addr(gold_wr_addr), .filt_wr_data(gold_wr_data),
      .filt_wr_grant(filt_wr_grant), .filt_done(gold_done), .filt_max(gold_max)
  );

  pgw_eye_filt_mut u_gate (
      .clk(clk), .rst_n(rst_n), .filt_start(filt_start), .filt_col(filt_col), .filt_taps(filt_taps),
      .filt_flush(filt_flush), .stage_valid(stage_valid), .stage_word(stage_word), .filt_take(gate_take),
      .filt_wr_req(gate_wr_req), .filt_wr_addr(gate_wr_addr), .filt_wr_data(gate_wr_data),
      .filt_wr_grant(filt_wr_grant), .filt_done(gate_done), .filt_max(gate_max)
  );

  // Compare every output
  always @(*) begin
    o_take : assert (gold_take == gate_take);
    o_wr_req : assert (gold_wr_req == gate_wr_req);
    o_wr_addr : assert (gold_wr_addr == gate_wr_addr);
    o_wr_data : assert (gold_wr_data == gate_wr_data);
    o_done : assert (gold_done == gate_done);
    o_max : assert (gold_max == gate_max);
  end

  // Filter idle since reset
  wire gold_idle = !u_gold.run_q && !u_gold.col_q && !u_gold.row_emit_q && !u_gold.s0_valid_q &&
      !u_gold.s1_valid_q && !u_gold.s2_valid_q && !u_gold.s3_valid_q && !u_gold.wr_req_q && !u_gold.filt_done_q;

  // Hold every other register equal
  always @(*) begin
    l_run_q : assert (u_gold.run_q == u_gate.run_q);
    l_col_q : assert (u_gold.col_q == u_gate.col_q);
    l_taps_q : assert (u_gold.taps_q == u_gate.taps_q);
    l_filt_done_q : assert (u_gold.filt_done_q == u_gate.filt_done_q);
    l_in_pos_q : assert (u_gold.in_pos_q == u_gate.in_pos_q);
    l_src_q : assert (u_gold.src_q == u_gate.src_q);
    l_src_cnt_q : assert (u_gold.src_cnt_q == u_gate.src_cnt_q);
    l_words_in_q : assert (u_gold.words_in_q == u_gate.words_in_q);
    l_row_emit_q : assert (u_gold.row_emit_q == u_gate.row_emit_q);
    l_row_emit_col_q : assert (u_gold.row_emit_col_q == u_gate.row_emit_col_q);
    l_col_window_q_0 : assert (u_gold.col_window_q[0] == u_gate.col_window_q[0]);
    l_col_window_q_1 : assert (u_gold.col_window_q[1] == u_gate.col_window_q[1]);
    l_col_window_q_2 : assert (u_gold.col_window_q[2] == u_gate.col_window_q[2]);
    l_col_window_q_3 : assert (u_gold.col_window_q[3] == u_gate.col_window_q[3]);
    l_col_window_q_4 : assert (u_gold.col_window_q[4] == u_gate.col_window_q[4]);
    l_col_prologue_q : assert (u_gold.col_prologue_q == u_gate.col_prologue_q);
    l_col_row_q : assert (u_gold.col_row_q == u_gate.col_row_q);
    l_col_cell_q : assert (u_gold.col_cell_q == u_gate.col_cell_q);
    l_col_strip_q : assert (u_gold.col_strip_q == u_gate.col_strip_q);
    l_col_in_done_q : assert (u_gold.col_in_done_q == u_gate.col_in_done_q);
    l_s0_valid_q : assert (u_gold.s0_valid_q == u_gate.s0_valid_q);
    l_s1_valid_q : assert (u_gold.s1_valid_q == u_gate.s1_valid_q);
    l_s2_valid_q : assert (u_gold.s2_valid_q == u_gate.s2_valid_q);
    l_s3_valid_q : assert (u_gold.s3_valid_q == u_gate.s3_valid_q);
    l_s4_valid_q : assert (u_gold.s4_valid_q == u_gate.s4_valid_q);
    l_out_word_q : assert (u_gold.out_word_q == u_gate.out_word_q);
    l_out_cell_q : assert (u_gold.out_cell_q == u_gate.out_cell_q);
    l_out_widx_q : assert (u_gold.out_widx_q == u_gate.out_widx_q);
    l_wr_req_q : assert (u_gold.wr_req_q == u_gate.wr_req_q);
    l_wr_addr_q : assert (u_gold.wr_addr_q == u_gate.wr_addr_q);
    l_wr_data_q : assert (u_gold.wr_data_q == u_gate.wr_data_q);
    l_wr_count_q : assert (u_gold.wr_count_q == u_gate.wr_count_q);
    l_max_q : assert (u_gold.max_q == u_gate.max_q);
  end

  // Bound the planted difference
  wire window_differ = u_gold.win_q != u_gate.win_q;
  wire operands_differ = u_gold.s0_x_q != u_gate.s0_x_q;
  wire products_differ = u_gold.s1_prod_q[0] != u_gate.s1_prod_q[0] || u_gold.s1_prod_q[1] != u_gate.s1_prod_q[1] ||
      u_gold.s1_prod_q[2] != u_gate.s1_prod_q[2] || u_gold.s1_prod_q[3] != u_gate.s1_prod_q[3] ||
      u_gold.s1_prod_q[4] != u_gate.s1_prod_q[4];
  wire pairs_differ = u_gold.s2_sum01_q != u_gate.s2_sum01_q || u_gold.s2_sum23_q != u_gate.s2_sum23_q ||
      u_gold.s2_prod4_q != u_gate.s2_prod4_q;
  wire sum_differ = u_gold.s3_sum_q != u_gate.s3_sum_q;
  wire cell_differ = u_gold.s4_cell_q != u_gate.s4_cell_q;
  always @(*) begin
    if (window_differ) begin
      d_window : assert (gold_idle && u_gold.taps_q == 40'd0 && u_gold.win_q == 20'd0 && u_gate.win_q == 20'hfffff);
    end
    if (operands_differ) begin
      d_operands : assert (!u_gold.s0_valid_q && (!window_differ || u_gold.taps_q == 40'd0));
    end
    if (products_differ) begin
      d_products : assert (!u_gold.s1_valid_q);
    end
    if (pairs_differ) begin
      d_pairs : assert (!u_gold.s2_valid_q);
    end
    if (sum_differ) begin
      d_sum : assert (!u_gold.s3_valid_q);
    end
    if (cell_differ) begin
      d_cell : assert (!u_gold.s4_valid_q);
    end
  end

endmodule
