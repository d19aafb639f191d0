// Miter of pgw_dqt with codes compared as the delay unit reads them

module tb_m0110_miter (
    clk,
    rst_n,
    csr_table,
    csr_trials,
    csr_thresh,
    csr_coarse,
    csr_hyst,
    csr_bound,
    csr_rdq_cfg,
    csr_rvref_cfg,
    csr_wvref_cfg,
    csr_hvref_map,
    csr_vref_dq_map,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_step_abort,
    seq_step_kill,
    cmd_ready,
    rsp_valid,
    dly_req_ready,
    dly_rsp_valid,
    dly_rdq_code,
    dly_wdq_code,
    dly_vref_dq,
    edge_busy,
    prb_req_valid,
    prb_req_mask,
    prb_req_codes,
    edge_done,
    edge_left,
    edge_right,
    edge_centre,
    edge_status,
    eye_row_lock,
    eye_done,
    eye_res_row,
    eye_res_col,
    eye_res_no_eye,
    ref_hold,
    dqp_ready,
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
    dqp_dly_req_valid,
    dqp_dly_req_op,
    dqp_dly_req_rank,
    dqp_dly_req_group,
    dqp_dly_req_mask,
    dqp_dly_req_codes
);

  input wire [0:0] clk;
  input wire [0:0] rst_n;
  input wire [4607:0] csr_table;
  input wire [3:0] csr_trials;
  input wire [3:0] csr_thresh;
  input wire [3:0] csr_coarse;
  input wire [2:0] csr_hyst;
  input wire [7:0] csr_bound;
  input wire [31:0] csr_rdq_cfg;
  input wire [22:0] csr_rvref_cfg;
  input wire [22:0] csr_wvref_cfg;
  input wire [9:0] csr_hvref_map;
  input wire [9:0] csr_vref_dq_map;
  input wire [0:0] seq_step_start;
  input wire [3:0] seq_step_id;
  input wire [0:0] seq_step_rank;
  input wire [0:0] seq_step_sp;
  input wire [0:0] seq_step_abort;
  input wire [0:0] seq_step_kill;
  input wire [0:0] cmd_ready;
  input wire [0:0] rsp_valid;
  input wire [0:0] dly_req_ready;
  input wire [0:0] dly_rsp_valid;
  input wire [251:0] dly_rdq_code;
  input wire [251:0] dly_wdq_code;
  input wire [13:0] dly_vref_dq;
  input wire [0:0] edge_busy;
  input wire [0:0] prb_req_valid;
  input wire [17:0] prb_req_mask;
  input wire [125:0] prb_req_codes;
  input wire [0:0] edge_done;
  input wire [125:0] edge_left;
  input wire [125:0] edge_right;
  input wire [125:0] edge_centre;
  input wire [71:0] edge_status;
  input wire [0:0] eye_row_lock;
  input wire [0:0] eye_done;
  input wire [5:0] eye_res_row;
  input wire [6:0] eye_res_col;
  input wire [0:0] eye_res_no_eye;
  input wire [0:0] ref_hold;
  input wire [0:0] dqp_ready;
  input wire [0:0] dqp_busy;
  input wire [0:0] dqp_rsp_valid;
  input wire [71:0] dqp_rsp_count;
  input wire [3:0] dqp_rsp_all;
  input wire [0:0] dqp_cmd_valid;
  input wire [3:0] dqp_cmd_op;
  input wire [0:0] dqp_cmd_rank;
  input wire [5:0] dqp_cmd_addr;
  input wire [7:0] dqp_cmd_data;
  input wire [5:0] dqp_cmd_ca;
  input wire [4:0] dqp_cmd_wait_idx;
  input wire [0:0] dqp_dly_req_valid;
  input wire [2:0] dqp_dly_req_op;
  input wire [0:0] dqp_dly_req_rank;
  input wire [3:0] dqp_dly_req_group;
  input wire [17:0] dqp_dly_req_mask;
  input wire [125:0] dqp_dly_req_codes;

  wire [0:0] gold_dqt_done;
  wire [0:0] gate_dqt_done;
  wire [0:0] gold_dqt_ok;
  wire [0:0] gate_dqt_ok;
  wire [3:0] gold_dqt_err;
  wire [3:0] gate_dqt_err;
  wire [0:0] gold_dqt_busy;
  wire [0:0] gate_dqt_busy;
  wire [0:0] gold_dqt_cmd_valid;
  wire [0:0] gate_dqt_cmd_valid;
  wire [3:0] gold_dqt_cmd_op;
  wire [3:0] gate_dqt_cmd_op;
  wire [0:0] gold_dqt_cmd_rank;
  wire [0:0] gate_dqt_cmd_rank;
  wire [5:0] gold_dqt_cmd_addr;
  wire [5:0] gate_dqt_cmd_addr;
  wire [7:0] gold_dqt_cmd_data;
  wire [7:0] gate_dqt_cmd_data;
  wire [5:0] gold_dqt_cmd_ca;
  wire [5:0] gate_dqt_cmd_ca;
  wire [4:0] gold_dqt_cmd_wait_idx;
  wire [4:0] gate_dqt_cmd_wait_idx;
  wire [0:0] gold_dqt_dly_req_valid;
  wire [0:0] gate_dqt_dly_req_valid;
  wire [2:0] gold_dqt_dly_req_op;
  wire [2:0] gate_dqt_dly_req_op;
  wire [0:0] gold_dqt_dly_req_rank;
  wire [0:0] gate_dqt_dly_req_rank;
  wire [3:0] gold_dqt_dly_req_group;
  wire [3:0] gate_dqt_dly_req_group;
  wire [17:0] gold_dqt_dly_req_mask;
  wire [17:0] gate_dqt_dly_req_mask;
  wire [125:0] gold_dqt_dly_req_codes;
  wire [125:0] gate_dqt_dly_req_codes;
  wire [0:0] gold_dqt_edge_start;
  wire [0:0] gate_dqt_edge_start;
  wire [0:0] gold_dqt_edge_abort;
  wire [0:0] gate_dqt_edge_abort;
  wire [17:0] gold_dqt_edge_lane_en;
  wire [17:0] gate_dqt_edge_lane_en;
  wire [125:0] gold_dqt_edge_seed;
  wire [125:0] gate_dqt_edge_seed;
  wire [3:0] gold_dqt_edge_coarse;
  wire [3:0] gate_dqt_edge_coarse;
  wire [2:0] gold_dqt_edge_hyst;
  wire [2:0] gate_dqt_edge_hyst;
  wire [3:0] gold_dqt_edge_thresh;
  wire [3:0] gate_dqt_edge_thresh;
  wire [7:0] gold_dqt_edge_bound;
  wire [7:0] gate_dqt_edge_bound;
  wire [0:0] gold_dqt_prb_req_ready;
  wire [0:0] gate_dqt_prb_req_ready;
  wire [0:0] gold_dqt_prb_rsp_valid;
  wire [0:0] gate_dqt_prb_rsp_valid;
  wire [71:0] gold_dqt_prb_rsp_count;
  wire [71:0] gate_dqt_prb_rsp_count;
  wire [0:0] gold_dqt_eye_row_we;
  wire [0:0] gate_dqt_eye_row_we;
  wire [5:0] gold_dqt_eye_row_addr;
  wire [5:0] gate_dqt_eye_row_addr;
  wire [15:0] gold_dqt_eye_row_data;
  wire [15:0] gate_dqt_eye_row_data;
  wire [0:0] gold_dqt_eye_row_clear;
  wire [0:0] gate_dqt_eye_row_clear;
  wire [0:0] gold_dqt_eye_req;
  wire [0:0] gate_dqt_eye_req;
  wire [3:0] gold_dqt_eye_trials;
  wire [3:0] gate_dqt_eye_trials;
  wire [0:0] gold_dqt_eye_cancel;
  wire [0:0] gate_dqt_eye_cancel;
  wire [0:0] gold_dqt_probe_gap;
  wire [0:0] gate_dqt_probe_gap;
  wire [0:0] gold_dqt_probe_valid;
  wire [0:0] gate_dqt_probe_valid;
  wire [1:0] gold_dqt_probe_kind;
  wire [1:0] gate_dqt_probe_kind;
  wire [0:0] gold_dqt_probe_rank;
  wire [0:0] gate_dqt_probe_rank;
  wire [0:0] gold_dqt_probe_sp;
  wire [0:0] gate_dqt_probe_sp;
  wire [6:0] gold_dqt_probe_vcode;
  wire [6:0] gate_dqt_probe_vcode;
  wire [17:0] gold_dqt_probe_mask;
  wire [17:0] gate_dqt_probe_mask;
  wire [125:0] gold_dqt_probe_codes;
  wire [125:0] gate_dqt_probe_codes;
  wire [0:0] gold_dqt_probe_stop;
  wire [0:0] gate_dqt_probe_stop;
  wire [0:0] gold_dqt_probe_cmd_ready;
  wire [0:0] gate_dqt_probe_cmd_ready;
  wire [0:0] gold_dqt_probe_rsp_valid;
  wire [0:0] gate_dqt_probe_rsp_valid;
  wire [0:0] gold_dqt_probe_dly_ready;
  wire [0:0] gate_dqt_probe_dly_ready;
  wire [0:0] gold_dqt_probe_dly_rsp;
  wire [0:0] gate_dqt_probe_dly_rsp;

  pgw_dqt u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_rdq_cfg(csr_rdq_cfg),
      .csr_rvref_cfg(csr_rvref_cfg),
      .csr_wvref_cfg(csr_wvref_cfg),
      .csr_hvref_map(csr_hvref_map),
      .csr_vref_dq_map(csr_vref_dq_map),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .cmd_ready(cmd_ready),
      .rsp_valid(rsp_valid),
      .dly_req_ready(dly_req_ready),
      .dly_rsp_valid(dly_rsp_valid),
      .dly_rdq_code(dly_rdq_code),
      .dly_wdq_code(dly_wdq_code),
      .dly_vref_dq(dly_vref_dq),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status),
      .eye_row_lock(eye_row_lock),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_no_eye(eye_res_no_eye),
      .ref_hold(ref_hold),
      .dqp_ready(dqp_ready),
      .dqp_busy(dqp_busy),
      .dqp_rsp_valid(dqp_rsp_valid),
      .dqp_rsp_count(dqp_rsp_count),
      .dqp_rsp_all(dqp_rsp_all),
      .dqp_cmd_valid(dqp_cmd_valid),
      .dqp_cmd_op(dqp_cmd_op),
      .dqp_cmd_rank(dqp_cmd_rank),
      .dqp_cmd_addr(dqp_cmd_addr),
      .dqp_cmd_data(dqp_cmd_data),
      .dqp_cmd_ca(dqp_cmd_ca),
      .dqp_cmd_wait_idx(dqp_cmd_wait_idx),
      .dqp_dly_req_valid(dqp_dly_req_valid),
      .dqp_dly_req_op(dqp_dly_req_op),
      .dqp_dly_req_rank(dqp_dly_req_rank),
      .dqp_dly_req_group(dqp_dly_req_group),
      .dqp_dly_req_mask(dqp_dly_req_mask),
      .dqp_dly_req_codes(dqp_dly_req_codes),
      .dqt_done(gold_dqt_done),
      .dqt_ok(gold_dqt_ok),
      .dqt_err(gold_dqt_err),
      .dqt_busy(gold_dqt_busy),
      .dqt_cmd_valid(gold_dqt_cmd_valid),
      .dqt_cmd_op(gold_dqt_cmd_op),
      .dqt_cmd_rank(gold_dqt_cmd_rank),
      .dqt_cmd_addr(gold_dqt_cmd_addr),
      .dqt_cmd_data(gold_dqt_cmd_data),
      .dqt_cmd_ca(gold_dqt_cmd_ca),
      .dqt_cmd_wait_idx(gold_dqt_cmd_wait_idx),
      .dqt_dly_req_valid(gold_dqt_dly_req_valid),
      .dqt_dly_req_op(gold_dqt_dly_req_op),
      .dqt_dly_req_rank(gold_dqt_dly_req_rank),
      .dqt_dly_req_group(gold_dqt_dly_req_group),
      .dqt_dly_req_mask(gold_dqt_dly_req_mask),
      .dqt_dly_req_codes(gold_dqt_dly_req_codes),
      .dqt_edge_start(gold_dqt_edge_start),
      .dqt_edge_abort(gold_dqt_edge_abort),
      .dqt_edge_lane_en(gold_dqt_edge_lane_en),
      .dqt_edge_seed(gold_dqt_edge_seed),
      .dqt_edge_coarse(gold_dqt_edge_coarse),
      .dqt_edge_hyst(gold_dqt_edge_hyst),
      .dqt_edge_thresh(gold_dqt_edge_thresh),
      .dqt_edge_bound(gold_dqt_edge_bound),
      .dqt_prb_req_ready(gold_dqt_prb_req_ready),
      .dqt_prb_rsp_valid(gold_dqt_prb_rsp_valid),
      .dqt_prb_rsp_count(gold_dqt_prb_rsp_count),
      .dqt_eye_row_we(gold_dqt_eye_row_we),
      .dqt_eye_row_addr(gold_dqt_eye_row_addr),
      .dqt_eye_row_data(gold_dqt_eye_row_data),
      .dqt_eye_row_clear(gold_dqt_eye_row_clear),
      .dqt_eye_req(gold_dqt_eye_req),
      .dqt_eye_trials(gold_dqt_eye_trials),
      .dqt_eye_cancel(gold_dqt_eye_cancel),
      .dqt_probe_gap(gold_dqt_probe_gap),
      .dqt_probe_valid(gold_dqt_probe_valid),
      .dqt_probe_kind(gold_dqt_probe_kind),
      .dqt_probe_rank(gold_dqt_probe_rank),
      .dqt_probe_sp(gold_dqt_probe_sp),
      .dqt_probe_vcode(gold_dqt_probe_vcode),
      .dqt_probe_mask(gold_dqt_probe_mask),
      .dqt_probe_codes(gold_dqt_probe_codes),
      .dqt_probe_stop(gold_dqt_probe_stop),
      .dqt_probe_cmd_ready(gold_dqt_probe_cmd_ready),
      .dqt_probe_rsp_valid(gold_dqt_probe_rsp_valid),
      .dqt_probe_dly_ready(gold_dqt_probe_dly_ready),
      .dqt_probe_dly_rsp(gold_dqt_probe_dly_rsp)
  );

  pgw_dqt_mut u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_rdq_cfg(csr_rdq_cfg),
      .csr_rvref_cfg(csr_rvref_cfg),
      .csr_wvref_cfg(csr_wvref_cfg),
      .csr_hvref_map(csr_hvref_map),
      .csr_vref_dq_map(csr_vref_dq_map),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .cmd_ready(cmd_ready),
      .rsp_valid(rsp_valid),
      .dly_req_ready(dly_req_ready),
      .dly_rsp_valid(dly_rsp_valid),
      .dly_rdq_code(dly_rdq_code),
      .dly_wdq_code(dly_wdq_code),
      .dly_vref_dq(dly_vref_dq),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status),
      .eye_row_lock(eye_row_lock),
      .eye_done(eye_done),
      .eye_res_row(eye_res_row),
      .eye_res_col(eye_res_col),
      .eye_res_no_eye(eye_res_no_eye),
      .ref_hold(ref_hold),
      .dqp_ready(dqp_ready),
      .dqp_busy(dqp_busy),
      .dqp_rsp_valid(dqp_rsp_valid),
      .dqp_rsp_count(dqp_rsp_count),
      .dqp_rsp_all(dqp_rsp_all),
      .dqp_cmd_valid(dqp_cmd_valid),
      .dqp_cmd_op(dqp_cmd_op),
      .dqp_cmd_rank(dqp_cmd_rank),
      .dqp_cmd_addr(dqp_cmd_addr),
      .dqp_cmd_data(dqp_cmd_data),
      .dqp_cmd_ca(dqp_cmd_ca),
      .dqp_cmd_wait_idx(dqp_cmd_wait_idx),
      .dqp_dly_req_valid(dqp_dly_req_valid),
      .dqp_dly_req_op(dqp_dly_req_op),
      .dqp_dly_req_rank(dqp_dly_req_rank),
      .dqp_dly_req_group(dqp_dly_req_group),
      .dqp_dly_req_mask(dqp_dly_req_mask),
      .dqp_dly_req_codes(dqp_dly_req_codes),
      .dqt_done(gate_dqt_done),
      .dqt_ok(gate_dqt_ok),
      .dqt_err(gate_dqt_err),
      .dqt_busy(gate_dqt_busy),
      .dqt_cmd_valid(gate_dqt_cmd_valid),
      .dqt_cmd_op(gate_dqt_cmd_op),
      .dqt_cmd_rank(gate_dqt_cmd_rank),
      .dqt_cmd_addr(gate_dqt_cmd_addr),
      .dqt_cmd_data(gate_dqt_cmd_data),
      .dqt_cmd_ca(gate_dqt_cmd_ca),
      .dqt_cmd_wait_idx(gate_dqt_cmd_wait_idx),
      .dqt_dly_req_valid(gate_dqt_dly_req_valid),
      .dqt_dly_req_op(gate_dqt_dly_req_op),
      .dqt_dly_req_rank(gate_dqt_dly_req_rank),
      .dqt_dly_req_group(gate_dqt_dly_req_group),
      .dqt_dly_req_mask(gate_dqt_dly_req_mask),
      .dqt_dly_req_codes(gate_dqt_dly_req_codes),
      .dqt_edge_start(gate_dqt_edge_start),
      .dqt_edge_abort(gate_dqt_edge_abort),
      .dqt_edge_lane_en(gate_dqt_edge_lane_en),
      .dqt_edge_seed(gate_dqt_edge_seed),
      .dqt_edge_coarse(gate_dqt_edge_coarse),
      .dqt_edge_hyst(gate_dqt_edge_hyst),
      .dqt_edge_thresh(gate_dqt_edge_thresh),
      .dqt_edge_bound(gate_dqt_edge_bound),
      .dqt_prb_req_ready(gate_dqt_prb_req_ready),
      .dqt_prb_rsp_valid(gate_dqt_prb_rsp_valid),
      .dqt_prb_rsp_count(gate_dqt_prb_rsp_count),
      .dqt_eye_row_we(gate_dqt_eye_row_we),
      .dqt_eye_row_addr(gate_dqt_eye_row_addr),
      .dqt_eye_row_data(gate_dqt_eye_row_data),
      .dqt_eye_row_clear(gate_dqt_eye_row_clear),
      .dqt_eye_req(gate_dqt_eye_req),
      .dqt_eye_trials(gate_dqt_eye_trials),
      .dqt_eye_cancel(gate_dqt_eye_cancel),
      .dqt_probe_gap(gate_dqt_probe_gap),
      .dqt_probe_valid(gate_dqt_probe_valid),
      .dqt_probe_kind(gate_dqt_probe_kind),
      .dqt_probe_rank(gate_dqt_probe_rank),
      .dqt_probe_sp(gate_dqt_probe_sp),
      .dqt_probe_vcode(gate_dqt_probe_vcode),
      .dqt_probe_mask(gate_dqt_probe_mask),
      .dqt_probe_codes(gate_dqt_probe_codes),
      .dqt_probe_stop(gate_dqt_probe_stop),
      .dqt_probe_cmd_ready(gate_dqt_probe_cmd_ready),
      .dqt_probe_rsp_valid(gate_dqt_probe_rsp_valid),
      .dqt_probe_dly_ready(gate_dqt_probe_dly_ready),
      .dqt_probe_dly_rsp(gate_dqt_probe_dly_rsp)
  );

  always @(*) begin
    assert (gold_dqt_done == gate_dqt_done);
    assert (gold_dqt_ok == gate_dqt_ok);
    assert (gold_dqt_err == gate_dqt_err);
    assert (gold_dqt_busy == gate_dqt_busy);
    assert (gold_dqt_cmd_valid == gate_dqt_cmd_valid);
    assert (gold_dqt_cmd_op == gate_dqt_cmd_op);
    assert (gold_dqt_cmd_rank == gate_dqt_cmd_rank);
    assert (gold_dqt_cmd_addr == gate_dqt_cmd_addr);
    assert (gold_dqt_cmd_data == gate_dqt_cmd_data);
    assert (gold_dqt_cmd_ca == gate_dqt_cmd_ca);
    assert (gold_dqt_cmd_wait_idx == gate_dqt_cmd_wait_idx);
    assert (gold_dqt_dly_req_valid == gate_dqt_dly_req_valid);
    assert (gold_dqt_dly_req_op == gate_dqt_dly_req_op);
    assert (gold_dqt_dly_req_rank == gate_dqt_dly_req_rank);
    assert (gold_dqt_dly_req_group == gate_dqt_dly_req_group);
    assert (gold_dqt_dly_req_mask == gate_dqt_dly_req_mask);
    // Compare the codes only on a write or track request, the two ops that read them
    if (gold_dqt_dly_req_valid != 0 && (gold_dqt_dly_req_op == 3'd0 || gold_dqt_dly_req_op == 3'd6))
      assert (gold_dqt_dly_req_codes == gate_dqt_dly_req_codes);
    assert (gold_dqt_edge_start == gate_dqt_edge_start);
    assert (gold_dqt_edge_abort == gate_dqt_edge_abort);
    assert (gold_dqt_edge_lane_en == gate_dqt_edge_lane_en);
    assert (gold_dqt_edge_seed == gate_dqt_edge_seed);
    assert (gold_dqt_edge_coarse == gate_dqt_edge_coarse);
    assert (gold_dqt_edge_hyst == gate_dqt_edge_hyst);
    assert (gold_dqt_edge_thresh == gate_dqt_edge_thresh);
    assert (gold_dqt_edge_bound == gate_dqt_edge_bound);
    assert (gold_dqt_prb_req_ready == gate_dqt_prb_req_ready);
    assert (gold_dqt_prb_rsp_valid == gate_dqt_prb_rsp_valid);
    assert (gold_dqt_prb_rsp_count == gate_dqt_prb_rsp_count);
    assert (gold_dqt_eye_row_we == gate_dqt_eye_row_we);
    assert (gold_dqt_eye_row_addr == gate_dqt_eye_row_addr);
    assert (gold_dqt_eye_row_data == gate_dqt_eye_row_data);
    assert (gold_dqt_eye_row_clear == gate_dqt_eye_row_clear);
    assert (gold_dqt_eye_req == gate_dqt_eye_req);
    assert (gold_dqt_eye_trials == gate_dqt_eye_trials);
    assert (gold_dqt_eye_cancel == gate_dqt_eye_cancel);
    assert (gold_dqt_probe_gap == gate_dqt_probe_gap);
    assert (gold_dqt_probe_valid == gate_dqt_probe_valid);
    assert (gold_dqt_probe_kind == gate_dqt_probe_kind);
    assert (gold_dqt_probe_rank == gate_dqt_probe_rank);
    assert (gold_dqt_probe_sp == gate_dqt_probe_sp);
    assert (gold_dqt_probe_vcode == gate_dqt_probe_vcode);
    assert (gold_dqt_probe_mask == gate_dqt_probe_mask);
    assert (gold_dqt_probe_codes == gate_dqt_probe_codes);
    assert (gold_dqt_probe_stop == gate_dqt_probe_stop);
    assert (gold_dqt_probe_cmd_ready == gate_dqt_probe_cmd_ready);
    assert (gold_dqt_probe_rsp_valid == gate_dqt_probe_rsp_valid);
    assert (gold_dqt_probe_dly_ready == gate_dqt_probe_dly_ready);
    assert (gold_dqt_probe_dly_rsp == gate_dqt_probe_dly_rsp);
  end

endmodule
