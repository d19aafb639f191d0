// Command bus training miter

module tb_cbt_miter (
    clk,
    rst_n,
    csr_table,
    csr_cbt_bit,
    csr_cbt_row,
    csr_cbt_seed,
    csr_vref_ca_start,
    csr_vref_ca_step,
    csr_trials,
    csr_thresh,
    csr_coarse,
    csr_hyst,
    csr_bound,
    csr_pat_mode,
    csr_pat_seed,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_step_abort,
    seq_step_kill,
    cmd_ready,
    rsp_valid,
    rsp_data,
    dly_req_ready,
    dly_rsp_valid,
    dly_vref_ca,
    edge_busy,
    prb_req_valid,
    prb_req_mask,
    prb_req_codes,
    edge_done,
    edge_left,
    edge_right,
    edge_centre,
    edge_status,
    gen_valid,
    gen_data,
    res_valid,
    res_count
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [2:0] csr_cbt_bit;
  input wire [PGW_VROW_W-1:0] csr_cbt_row;
  input wire [PGW_TAP_W-1:0] csr_cbt_seed;
  input wire [PGW_VCODE_W-1:0] csr_vref_ca_start;
  input wire [1:0] csr_vref_ca_step;
  input wire [PGW_CNT_W-1:0] csr_trials;
  input wire [PGW_CNT_W-1:0] csr_thresh;
  input wire [3:0] csr_coarse;
  input wire [2:0] csr_hyst;
  input wire [7:0] csr_bound;
  input wire [1:0] csr_pat_mode;
  input wire [22:0] csr_pat_seed;
  input wire seq_step_start;
  input wire [PGW_STEP_W-1:0] seq_step_id;
  input wire seq_step_rank;
  input wire seq_step_sp;
  input wire seq_step_abort;
  input wire seq_step_kill;
  input wire cmd_ready;
  input wire rsp_valid;
  input wire [15:0] rsp_data;
  input wire dly_req_ready;
  input wire dly_rsp_valid;
  input wire [NUM_RANK*PGW_VCODE_W-1:0] dly_vref_ca;
  input wire edge_busy;
  input wire prb_req_valid;
  input wire [PGW_LANES-1:0] prb_req_mask;
  input wire [PGW_LANE_CODES_W-1:0] prb_req_codes;
  input wire edge_done;
  input wire [PGW_LANE_CODES_W-1:0] edge_left;
  input wire [PGW_LANE_CODES_W-1:0] edge_right;
  input wire [PGW_LANE_CODES_W-1:0] edge_centre;
  input wire [PGW_LANE_STAT_W-1:0] edge_status;
  input wire gen_valid;
  input wire [PGW_BEATS*PGW_LANES-1:0] gen_data;
  input wire res_valid;
  input wire [PGW_LANE_CNT_W-1:0] res_count;

  wire orig_cbt_done;
  wire orig_cbt_ok;
  wire [PGW_ERR_W-1:0] orig_cbt_err;
  wire orig_cbt_busy;
  wire [31:0] orig_cbt_edge_info;
  wire orig_cbt_cmd_valid;
  wire [PGW_OP_W-1:0] orig_cbt_cmd_op;
  wire orig_cbt_cmd_rank;
  wire [5:0] orig_cbt_cmd_addr;
  wire [7:0] orig_cbt_cmd_data;
  wire [PGW_CA_W-1:0] orig_cbt_cmd_ca;
  wire [PGW_TIDX_W-1:0] orig_cbt_cmd_wait_idx;
  wire orig_cbt_dly_req_valid;
  wire [2:0] orig_cbt_dly_req_op;
  wire orig_cbt_dly_req_rank;
  wire [PGW_GRP_W-1:0] orig_cbt_dly_req_group;
  wire [PGW_LANES-1:0] orig_cbt_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] orig_cbt_dly_req_codes;
  wire orig_cbt_edge_start;
  wire orig_cbt_edge_abort;
  wire [PGW_LANES-1:0] orig_cbt_edge_lane_en;
  wire [PGW_LANE_CODES_W-1:0] orig_cbt_edge_seed;
  wire [3:0] orig_cbt_edge_coarse;
  wire [2:0] orig_cbt_edge_hyst;
  wire [PGW_CNT_W-1:0] orig_cbt_edge_thresh;
  wire [7:0] orig_cbt_edge_bound;
  wire orig_cbt_prb_req_ready;
  wire orig_cbt_prb_rsp_valid;
  wire [PGW_LANE_CNT_W-1:0] orig_cbt_prb_rsp_count;
  wire orig_cbt_pat_start;
  wire orig_cbt_pat_clear;
  wire [1:0] orig_cbt_pat_mode;
  wire [22:0] orig_cbt_pat_seed;
  wire [PGW_CNT_W-1:0] orig_cbt_pat_trials;
  wire [3:0] orig_cbt_pat_beats;
  wire [4:0] orig_cbt_pat_lanes;
  wire [PGW_LANES-1:0] orig_cbt_pat_lane_en;
  wire orig_cbt_gen_ready;
  wire orig_cbt_cmp_valid;
  wire [PGW_BEATS*PGW_LANES-1:0] orig_cbt_cmp_data;
  wire [PGW_DQ_W-1:0] orig_cbt_dq_oe;
  wire [PGW_DQ_W-1:0] orig_cbt_dq;
  wire [PGW_BYTES-1:0] orig_cbt_dqs;
  wire mut_cbt_done;
  wire mut_cbt_ok;
  wire [PGW_ERR_W-1:0] mut_cbt_err;
  wire mut_cbt_busy;
  wire [31:0] mut_cbt_edge_info;
  wire mut_cbt_cmd_valid;
  wire [PGW_OP_W-1:0] mut_cbt_cmd_op;
  wire mut_cbt_cmd_rank;
  wire [5:0] mut_cbt_cmd_addr;
  wire [7:0] mut_cbt_cmd_data;
  wire [PGW_CA_W-1:0] mut_cbt_cmd_ca;
  wire [PGW_TIDX_W-1:0] mut_cbt_cmd_wait_idx;
  wire mut_cbt_dly_req_valid;
  wire [2:0] mut_cbt_dly_req_op;
  wire mut_cbt_dly_req_rank;
  wire [PGW_GRP_W-1:0] mut_cbt_dly_req_group;
  wire [PGW_LANES-1:0] mut_cbt_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] mut_cbt_dly_req_codes;
  wire mut_cbt_edge_start;
  wire mut_cbt_edge_abort;
  wire [PGW_LANES-1:0] mut_cbt_edge_lane_en;
  wire [PGW_LANE_CODES_W-1:0] mut_cbt_edge_seed;
  wire [3:0] mut_cbt_edge_coarse;
  wire [2:0] mut_cbt_edge_hyst;
  wire [PGW_CNT_W-1:0] mut_cbt_edge_thresh;
  wire [7:0] mut_cbt_edge_bound;
  wire mut_cbt_prb_req_ready;
  wire mut_cbt_prb_rsp_valid;
  wire [PGW_LANE_CNT_W-1:0] mut_cbt_prb_rsp_count;
  wire mut_cbt_pat_start;
  wire mut_cbt_pat_clear;
  wire [1:0] mut_cbt_pat_mode;
  wire [22:0] mut_cbt_pat_seed;
  wire [PGW_CNT_W-1:0] mut_cbt_pat_trials;
  wire [3:0] mut_cbt_pat_beats;
  wire [4:0] mut_cbt_pat_lanes;
  wire [PGW_LANES-1:0] mut_cbt_pat_lane_en;
  wire mut_cbt_gen_ready;
  wire mut_cbt_cmp_valid;
  wire [PGW_BEATS*PGW_LANES-1:0] mut_cbt_cmp_data;
  wire [PGW_DQ_W-1:0] mut_cbt_dq_oe;
  wire [PGW_DQ_W-1:0] mut_cbt_dq;
  wire [PGW_BYTES-1:0] mut_cbt_dqs;

  // Original unit
  pgw_cbt #(
      .NUM_RANK(NUM_RANK)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_cbt_bit(csr_cbt_bit),
      .csr_cbt_row(csr_cbt_row),
      .csr_cbt_seed(csr_cbt_seed),
      .csr_vref_ca_start(csr_vref_ca_start),
      .csr_vref_ca_step(csr_vref_ca_step),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .cbt_done(orig_cbt_done),
      .cbt_ok(orig_cbt_ok),
      .cbt_err(orig_cbt_err),
      .cbt_busy(orig_cbt_busy),
      .cbt_edge_info(orig_cbt_edge_info),
      .cbt_cmd_valid(orig_cbt_cmd_valid),
      .cmd_ready(cmd_ready),
      .cbt_cmd_op(orig_cbt_cmd_op),
      .cbt_cmd_rank(orig_cbt_cmd_rank),
      .cbt_cmd_addr(orig_cbt_cmd_addr),
      .cbt_cmd_data(orig_cbt_cmd_data),
      .cbt_cmd_ca(orig_cbt_cmd_ca),
      .cbt_cmd_wait_idx(orig_cbt_cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .cbt_dly_req_valid(orig_cbt_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .cbt_dly_req_op(orig_cbt_dly_req_op),
      .cbt_dly_req_rank(orig_cbt_dly_req_rank),
      .cbt_dly_req_group(orig_cbt_dly_req_group),
      .cbt_dly_req_mask(orig_cbt_dly_req_mask),
      .cbt_dly_req_codes(orig_cbt_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .dly_vref_ca(dly_vref_ca),
      .cbt_edge_start(orig_cbt_edge_start),
      .cbt_edge_abort(orig_cbt_edge_abort),
      .cbt_edge_lane_en(orig_cbt_edge_lane_en),
      .cbt_edge_seed(orig_cbt_edge_seed),
      .cbt_edge_coarse(orig_cbt_edge_coarse),
      .cbt_edge_hyst(orig_cbt_edge_hyst),
      .cbt_edge_thresh(orig_cbt_edge_thresh),
      .cbt_edge_bound(orig_cbt_edge_bound),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid),
      .cbt_prb_req_ready(orig_cbt_prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .cbt_prb_rsp_valid(orig_cbt_prb_rsp_valid),
      .cbt_prb_rsp_count(orig_cbt_prb_rsp_count),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status),
      .cbt_pat_start(orig_cbt_pat_start),
      .cbt_pat_clear(orig_cbt_pat_clear),
      .cbt_pat_mode(orig_cbt_pat_mode),
      .cbt_pat_seed(orig_cbt_pat_seed),
      .cbt_pat_trials(orig_cbt_pat_trials),
      .cbt_pat_beats(orig_cbt_pat_beats),
      .cbt_pat_lanes(orig_cbt_pat_lanes),
      .cbt_pat_lane_en(orig_cbt_pat_lane_en),
      .gen_valid(gen_valid),
      .cbt_gen_ready(orig_cbt_gen_ready),
      .gen_data(gen_data),
      .cbt_cmp_valid(orig_cbt_cmp_valid),
      .cbt_cmp_data(orig_cbt_cmp_data),
      .res_valid(res_valid),
      .res_count(res_count),
      .cbt_dq_oe(orig_cbt_dq_oe),
      .cbt_dq(orig_cbt_dq),
      .cbt_dqs(orig_cbt_dqs)
  );

  // Mutant unit
  pgw_cbt_mut #(
      .NUM_RANK(NUM_RANK)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_cbt_bit(csr_cbt_bit),
      .csr_cbt_row(csr_cbt_row),
      .csr_cbt_seed(csr_cbt_seed),
      .csr_vref_ca_start(csr_vref_ca_start),
      .csr_vref_ca_step(csr_vref_ca_step),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .cbt_done(mut_cbt_done),
      .cbt_ok(mut_cbt_ok),
      .cbt_err(mut_cbt_err),
      .cbt_busy(mut_cbt_busy),
      .cbt_edge_info(mut_cbt_edge_info),
      .cbt_cmd_valid(mut_cbt_cmd_valid),
      .cmd_ready(cmd_ready),
      .cbt_cmd_op(mut_cbt_cmd_op),
      .cbt_cmd_rank(mut_cbt_cmd_rank),
      .cbt_cmd_addr(mut_cbt_cmd_addr),
      .cbt_cmd_data(mut_cbt_cmd_data),
      .cbt_cmd_ca(mut_cbt_cmd_ca),
      .cbt_cmd_wait_idx(mut_cbt_cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .cbt_dly_req_valid(mut_cbt_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .cbt_dly_req_op(mut_cbt_dly_req_op),
      .cbt_dly_req_rank(mut_cbt_dly_req_rank),
      .cbt_dly_req_group(mut_cbt_dly_req_group),
      .cbt_dly_req_mask(mut_cbt_dly_req_mask),
      .cbt_dly_req_codes(mut_cbt_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .dly_vref_ca(dly_vref_ca),
      .cbt_edge_start(mut_cbt_edge_start),
      .cbt_edge_abort(mut_cbt_edge_abort),
      .cbt_edge_lane_en(mut_cbt_edge_lane_en),
      .cbt_edge_seed(mut_cbt_edge_seed),
      .cbt_edge_coarse(mut_cbt_edge_coarse),
      .cbt_edge_hyst(mut_cbt_edge_hyst),
      .cbt_edge_thresh(mut_cbt_edge_thresh),
      .cbt_edge_bound(mut_cbt_edge_bound),
      .edge_busy(edge_busy),
      .prb_req_valid(prb_req_valid),
      .cbt_prb_req_ready(mut_cbt_prb_req_ready),
      .prb_req_mask(prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .cbt_prb_rsp_valid(mut_cbt_prb_rsp_valid),
      .cbt_prb_rsp_count(mut_cbt_prb_rsp_count),
      .edge_done(edge_done),
      .edge_left(edge_left),
      .edge_right(edge_right),
      .edge_centre(edge_centre),
      .edge_status(edge_status),
      .cbt_pat_start(mut_cbt_pat_start),
      .cbt_pat_clear(mut_cbt_pat_clear),
      .cbt_pat_mode(mut_cbt_pat_mode),
      .cbt_pat_seed(mut_cbt_pat_seed),
      .cbt_pat_trials(mut_cbt_pat_trials),
      .cbt_pat_beats(mut_cbt_pat_beats),
      .cbt_pat_lanes(mut_cbt_pat_lanes),
      .cbt_pat_lane_en(mut_cbt_pat_lane_en),
      .gen_valid(gen_valid),
      .cbt_gen_ready(mut_cbt_gen_ready),
      .gen_data(gen_data),
      .cbt_cmp_valid(mut_cbt_cmp_valid),
      .cbt_cmp_data(mut_cbt_cmp_data),
      .res_valid(res_valid),
      .res_count(res_count),
      .cbt_dq_oe(mut_cbt_dq_oe),
      .cbt_dq(mut_cbt_dq),
      .cbt_dqs(mut_cbt_dqs)
  );

  // Hold reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @* begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Compare every output in every cycle
  always @* begin
    assert (orig_cbt_done == mut_cbt_done);
    assert (orig_cbt_ok == mut_cbt_ok);
    assert (orig_cbt_err == mut_cbt_err);
    assert (orig_cbt_busy == mut_cbt_busy);
    assert (orig_cbt_edge_info == mut_cbt_edge_info);
    assert (orig_cbt_cmd_valid == mut_cbt_cmd_valid);
    assert (orig_cbt_cmd_op == mut_cbt_cmd_op);
    assert (orig_cbt_cmd_rank == mut_cbt_cmd_rank);
    assert (orig_cbt_cmd_addr == mut_cbt_cmd_addr);
    assert (orig_cbt_cmd_data == mut_cbt_cmd_data);
    assert (orig_cbt_cmd_ca == mut_cbt_cmd_ca);
    assert (orig_cbt_cmd_wait_idx == mut_cbt_cmd_wait_idx);
    assert (orig_cbt_dly_req_valid == mut_cbt_dly_req_valid);
    assert (orig_cbt_dly_req_op == mut_cbt_dly_req_op);
    assert (orig_cbt_dly_req_rank == mut_cbt_dly_req_rank);
    assert (orig_cbt_dly_req_group == mut_cbt_dly_req_group);
    assert (orig_cbt_dly_req_mask == mut_cbt_dly_req_mask);
    assert (orig_cbt_dly_req_codes == mut_cbt_dly_req_codes);
    assert (orig_cbt_edge_start == mut_cbt_edge_start);
    assert (orig_cbt_edge_abort == mut_cbt_edge_abort);
    assert (orig_cbt_edge_lane_en == mut_cbt_edge_lane_en);
    assert (orig_cbt_edge_seed == mut_cbt_edge_seed);
    assert (orig_cbt_edge_coarse == mut_cbt_edge_coarse);
    assert (orig_cbt_edge_hyst == mut_cbt_edge_hyst);
    assert (orig_cbt_edge_thresh == mut_cbt_edge_thresh);
    assert (orig_cbt_edge_bound == mut_cbt_edge_bound);
    assert (orig_cbt_prb_req_ready == mut_cbt_prb_req_ready);
    assert (orig_cbt_prb_rsp_valid == mut_cbt_prb_rsp_valid);
    assert (orig_cbt_prb_rsp_count == mut_cbt_prb_rsp_count);
    assert (orig_cbt_pat_start == mut_cbt_pat_start);
    assert (orig_cbt_pat_clear == mut_cbt_pat_clear);
    assert (orig_cbt_pat_mode == mut_cbt_pat_mode);
    assert (orig_cbt_pat_seed == mut_cbt_pat_seed);
    assert (orig_cbt_pat_trials == mut_cbt_pat_trials);
    assert (orig_cbt_pat_beats == mut_cbt_pat_beats);
    assert (orig_cbt_pat_lanes == mut_cbt_pat_lanes);
    assert (orig_cbt_pat_lane_en == mut_cbt_pat_lane_en);
    assert (orig_cbt_gen_ready == mut_cbt_gen_ready);
    assert (orig_cbt_cmp_valid == mut_cbt_cmp_valid);
    assert (orig_cbt_cmp_data == mut_cbt_cmp_data);
    assert (orig_cbt_dq_oe == mut_cbt_dq_oe);
    assert (orig_cbt_dq == mut_cbt_dq);
    assert (orig_cbt_dqs == mut_cbt_dqs);
  end

endmodule
