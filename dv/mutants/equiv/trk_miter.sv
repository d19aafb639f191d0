// Drift tracking miter

module tb_trk_miter (
    clk,
    rst_n,
    csr_table,
    csr_trk_en,
    csr_trk_bursts,
    csr_trk_bound,
    csr_trk_dist,
    csr_trk_period,
    csr_trk_gain,
    csr_trk_mr4_low,
    csr_trk_mr4_high,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_gate_en,
    seq_step_abort,
    seq_step_kill,
    dfi_upd_go,
    mc_dfi_init_start,
    dfi_own_state,
    cmd_ready,
    rsp_valid,
    rsp_data,
    dly_req_ready,
    dly_rsp_valid,
    dly_rsp_at_target,
    dly_rsp_sat,
    dly_gate_code,
    dly_gate_coarse,
    dly_trk_code,
    phy_trk_dqs,
    phy_trk_valid
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire csr_trk_en;
  input wire [2-1:0] csr_trk_bursts;
  input wire [8-1:0] csr_trk_bound;
  input wire [8-1:0] csr_trk_dist;
  input wire [32-1:0] csr_trk_period;
  input wire [16-1:0] csr_trk_gain;
  input wire [8-1:0] csr_trk_mr4_low;
  input wire [8-1:0] csr_trk_mr4_high;
  input wire seq_step_start;
  input wire [PGW_STEP_W-1:0] seq_step_id;
  input wire seq_step_rank;
  input wire seq_step_sp;
  input wire seq_gate_en;
  input wire seq_step_abort;
  input wire seq_step_kill;
  input wire dfi_upd_go;
  input wire mc_dfi_init_start;
  input wire [2-1:0] dfi_own_state;
  input wire cmd_ready;
  input wire rsp_valid;
  input wire [16-1:0] rsp_data;
  input wire dly_req_ready;
  input wire dly_rsp_valid;
  input wire dly_rsp_at_target;
  input wire dly_rsp_sat;
  input wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_gate_code;
  input wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] dly_gate_coarse;
  input wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] dly_trk_code;
  input wire [NUM_RANK*PGW_BYTES-1:0] phy_trk_dqs;
  input wire phy_trk_valid;

  wire orig_trk_done;
  wire orig_trk_ok;
  wire [PGW_ERR_W-1:0] orig_trk_err;
  wire orig_trk_busy;
  wire orig_trk_upd_due;
  wire [8-1:0] orig_trk_upd_len;
  wire orig_trk_upd_done;
  wire orig_trk_eng;
  wire orig_trk_cmd_valid;
  wire [PGW_OP_W-1:0] orig_trk_cmd_op;
  wire orig_trk_cmd_rank;
  wire [6-1:0] orig_trk_cmd_addr;
  wire [8-1:0] orig_trk_cmd_data;
  wire [PGW_CA_W-1:0] orig_trk_cmd_ca;
  wire [PGW_TIDX_W-1:0] orig_trk_cmd_wait_idx;
  wire orig_trk_dly_req_valid;
  wire [PGW_DLY_OP_W-1:0] orig_trk_dly_req_op;
  wire orig_trk_dly_req_rank;
  wire [PGW_GRP_W-1:0] orig_trk_dly_req_group;
  wire [PGW_LANES-1:0] orig_trk_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] orig_trk_dly_req_codes;
  wire [8-1:0] orig_trk_taps_per_ck;
  wire orig_trk_tracked;
  wire orig_trk_retrain;
  wire orig_trk_sat;
  wire orig_trk_bound;
  wire orig_trk_rem_due;
  wire [8-1:0] orig_trk_mr4;
  wire [8-1:0] orig_trk_full_count;
  wire [8-1:0] orig_trk_rem_count;
  wire orig_trk_evt_retrain;

  wire mut_trk_done;
  wire mut_trk_ok;
  wire [PGW_ERR_W-1:0] mut_trk_err;
  wire mut_trk_busy;
  wire mut_trk_upd_due;
  wire [8-1:0] mut_trk_upd_len;
  wire mut_trk_upd_done;
  wire mut_trk_eng;
  wire mut_trk_cmd_valid;
  wire [PGW_OP_W-1:0] mut_trk_cmd_op;
  wire mut_trk_cmd_rank;
  wire [6-1:0] mut_trk_cmd_addr;
  wire [8-1:0] mut_trk_cmd_data;
  wire [PGW_CA_W-1:0] mut_trk_cmd_ca;
  wire [PGW_TIDX_W-1:0] mut_trk_cmd_wait_idx;
  wire mut_trk_dly_req_valid;
  wire [PGW_DLY_OP_W-1:0] mut_trk_dly_req_op;
  wire mut_trk_dly_req_rank;
  wire [PGW_GRP_W-1:0] mut_trk_dly_req_group;
  wire [PGW_LANES-1:0] mut_trk_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] mut_trk_dly_req_codes;
  wire [8-1:0] mut_trk_taps_per_ck;
  wire mut_trk_tracked;
  wire mut_trk_retrain;
  wire mut_trk_sat;
  wire mut_trk_bound;
  wire mut_trk_rem_due;
  wire [8-1:0] mut_trk_mr4;
  wire [8-1:0] mut_trk_full_count;
  wire [8-1:0] mut_trk_rem_count;
  wire mut_trk_evt_retrain;

  pgw_trk #(
      .NUM_RANK(NUM_RANK)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_trk_en(csr_trk_en),
      .csr_trk_bursts(csr_trk_bursts),
      .csr_trk_bound(csr_trk_bound),
      .csr_trk_dist(csr_trk_dist),
      .csr_trk_period(csr_trk_period),
      .csr_trk_gain(csr_trk_gain),
      .csr_trk_mr4_low(csr_trk_mr4_low),
      .csr_trk_mr4_high(csr_trk_mr4_high),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_gate_en(seq_gate_en),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .dfi_upd_go(dfi_upd_go),
      .mc_dfi_init_start(mc_dfi_init_start),
      .dfi_own_state(dfi_own_state),
      .cmd_ready(cmd_ready),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .dly_req_ready(dly_req_ready),
      .dly_rsp_valid(dly_rsp_valid),
      .dly_rsp_at_target(dly_rsp_at_target),
      .dly_rsp_sat(dly_rsp_sat),
      .dly_gate_code(dly_gate_code),
      .dly_gate_coarse(dly_gate_coarse),
      .dly_trk_code(dly_trk_code),
      .phy_trk_dqs(phy_trk_dqs),
      .phy_trk_valid(phy_trk_valid),
      .trk_done(orig_trk_done),
      .trk_ok(orig_trk_ok),
      .trk_err(orig_trk_err),
      .trk_busy(orig_trk_busy),
      .trk_upd_due(orig_trk_upd_due),
      .trk_upd_len(orig_trk_upd_len),
      .trk_upd_done(orig_trk_upd_done),
      .trk_eng(orig_trk_eng),
      .trk_cmd_valid(orig_trk_cmd_valid),
      .trk_cmd_op(orig_trk_cmd_op),
      .trk_cmd_rank(orig_trk_cmd_rank),
      .trk_cmd_addr(orig_trk_cmd_addr),
      .trk_cmd_data(orig_trk_cmd_data),
      .trk_cmd_ca(orig_trk_cmd_ca),
      .trk_cmd_wait_idx(orig_trk_cmd_wait_idx),
      .trk_dly_req_valid(orig_trk_dly_req_valid),
      .trk_dly_req_op(orig_trk_dly_req_op),
      .trk_dly_req_rank(orig_trk_dly_req_rank),
      .trk_dly_req_group(orig_trk_dly_req_group),
      .trk_dly_req_mask(orig_trk_dly_req_mask),
      .trk_dly_req_codes(orig_trk_dly_req_codes),
      .trk_taps_per_ck(orig_trk_taps_per_ck),
      .trk_tracked(orig_trk_tracked),
      .trk_retrain(orig_trk_retrain),
      .trk_sat(orig_trk_sat),
      .trk_bound(orig_trk_bound),
      .trk_rem_due(orig_trk_rem_due),
      .trk_mr4(orig_trk_mr4),
      .trk_full_count(orig_trk_full_count),
      .trk_rem_count(orig_trk_rem_count),
      .trk_evt_retrain(orig_trk_evt_retrain)
  );

  pgw_trk_mut #(
      .NUM_RANK(NUM_RANK)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_trk_en(csr_trk_en),
      .csr_trk_bursts(csr_trk_bursts),
      .csr_trk_bound(csr_trk_bound),
      .csr_trk_dist(csr_trk_dist),
      .csr_trk_period(csr_trk_period),
      .csr_trk_gain(csr_trk_gain),
      .csr_trk_mr4_low(csr_trk_mr4_low),
      .csr_trk_mr4_high(csr_trk_mr4_high),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_gate_en(seq_gate_en),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .dfi_upd_go(dfi_upd_go),
      .mc_dfi_init_start(mc_dfi_init_start),
      .dfi_own_state(dfi_own_state),
      .cmd_ready(cmd_ready),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .dly_req_ready(dly_req_ready),
      .dly_rsp_valid(dly_rsp_valid),
      .dly_rsp_at_target(dly_rsp_at_target),
      .dly_rsp_sat(dly_rsp_sat),
      .dly_gate_code(dly_gate_code),
      .dly_gate_coarse(dly_gate_coarse),
      .dly_trk_code(dly_trk_code),
      .phy_trk_dqs(phy_trk_dqs),
      .phy_trk_valid(phy_trk_valid),
      .trk_done(mut_trk_done),
      .trk_ok(mut_trk_ok),
      .trk_err(mut_trk_err),
      .trk_busy(mut_trk_busy),
      .trk_upd_due(mut_trk_upd_due),
      .trk_upd_len(mut_trk_upd_len),
      .trk_upd_done(mut_trk_upd_done),
      .trk_eng(mut_trk_eng),
      .trk_cmd_valid(mut_trk_cmd_valid),
      .trk_cmd_op(mut_trk_cmd_op),
      .trk_cmd_rank(mut_trk_cmd_rank),
      .trk_cmd_addr(mut_trk_cmd_addr),
      .trk_cmd_data(mut_trk_cmd_data),
      .trk_cmd_ca(mut_trk_cmd_ca),
      .trk_cmd_wait_idx(mut_trk_cmd_wait_idx),
      .trk_dly_req_valid(mut_trk_dly_req_valid),
      .trk_dly_req_op(mut_trk_dly_req_op),
      .trk_dly_req_rank(mut_trk_dly_req_rank),
      .trk_dly_req_group(mut_trk_dly_req_group),
      .trk_dly_req_mask(mut_trk_dly_req_mask),
      .trk_dly_req_codes(mut_trk_dly_req_codes),
      .trk_taps_per_ck(mut_trk_taps_per_ck),
      .trk_tracked(mut_trk_tracked),
      .trk_retrain(mut_trk_retrain),
      .trk_sat(mut_trk_sat),
      .trk_bound(mut_trk_bound),
      .trk_rem_due(mut_trk_rem_due),
      .trk_mr4(mut_trk_mr4),
      .trk_full_count(mut_trk_full_count),
      .trk_rem_count(mut_trk_rem_count),
      .trk_evt_retrain(mut_trk_evt_retrain)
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

  // Mark the code bits that pgw_dly reads from a request. A write takes
  // codes[l*7 +: width] of every masked lane l of its group, with width 4 for
  // the gate coarse field and 7 otherwise. A track request takes the offset in
  // codes[7:0] and the byte moves in codes[11:8]. Every other request reads no
  // code bit.
  reg [PGW_LANE_CODES_W-1:0] read_bits;
  integer lane;
  integer lanes;
  integer width;

  always @* begin
    read_bits = {PGW_LANE_CODES_W{1'b0}};
    case (orig_trk_dly_req_group)
      PGW_GRP_CA: lanes = PGW_CA_W;
      PGW_GRP_CS: lanes = 1;
      PGW_GRP_WDQS, PGW_GRP_GATE, PGW_GRP_GATE_COARSE, PGW_GRP_TRK: lanes = PGW_BYTES;
      PGW_GRP_RDQ, PGW_GRP_WDQ: lanes = PGW_LANES;
      PGW_GRP_HVREF, PGW_GRP_VREF_CA, PGW_GRP_VREF_DQ: lanes = 1;
      default: lanes = 0;
    endcase
    width = (orig_trk_dly_req_group == PGW_GRP_GATE_COARSE) ? PGW_COARSE_W : PGW_TAP_W;
    if (orig_trk_dly_req_op == PGW_DLY_WRITE) begin
      for (lane = 0; lane < PGW_LANES; lane = lane + 1) begin
        if (lane < lanes && orig_trk_dly_req_mask[lane]) begin
          read_bits[lane*PGW_TAP_W+:PGW_TAP_W] = {PGW_TAP_W{1'b1}} >> (PGW_TAP_W - width);
        end
      end
    end else if (orig_trk_dly_req_op == PGW_DLY_TRACK) begin
      read_bits[11:0] = 12'hFFF;
    end
  end

  // Compare every output in every cycle, and the codes in the bits that pgw_dly reads
  always @* begin
    assert (orig_trk_done == mut_trk_done);
    assert (orig_trk_ok == mut_trk_ok);
    assert (orig_trk_err == mut_trk_err);
    assert (orig_trk_busy == mut_trk_busy);
    assert (orig_trk_upd_due == mut_trk_upd_due);
    assert (orig_trk_upd_len == mut_trk_upd_len);
    assert (orig_trk_upd_done == mut_trk_upd_done);
    assert (orig_trk_eng == mut_trk_eng);
    assert (orig_trk_cmd_valid == mut_trk_cmd_valid);
    assert (orig_trk_cmd_op == mut_trk_cmd_op);
    assert (orig_trk_cmd_rank == mut_trk_cmd_rank);
    assert (orig_trk_cmd_addr == mut_trk_cmd_addr);
    assert (orig_trk_cmd_data == mut_trk_cmd_data);
    assert (orig_trk_cmd_ca == mut_trk_cmd_ca);
    assert (orig_trk_cmd_wait_idx == mut_trk_cmd_wait_idx);
    assert (orig_trk_dly_req_valid == mut_trk_dly_req_valid);
    assert (orig_trk_dly_req_op == mut_trk_dly_req_op);
    assert (orig_trk_dly_req_rank == mut_trk_dly_req_rank);
    assert (orig_trk_dly_req_group == mut_trk_dly_req_group);
    assert (orig_trk_dly_req_mask == mut_trk_dly_req_mask);
    if (orig_trk_dly_req_valid) begin
      assert ((orig_trk_dly_req_codes & read_bits) == (mut_trk_dly_req_codes & read_bits));
    end
    assert (orig_trk_taps_per_ck == mut_trk_taps_per_ck);
    assert (orig_trk_tracked == mut_trk_tracked);
    assert (orig_trk_retrain == mut_trk_retrain);
    assert (orig_trk_sat == mut_trk_sat);
    assert (orig_trk_bound == mut_trk_bound);
    assert (orig_trk_rem_due == mut_trk_rem_due);
    assert (orig_trk_mr4 == mut_trk_mr4);
    assert (orig_trk_full_count == mut_trk_full_count);
    assert (orig_trk_rem_count == mut_trk_rem_count);
    assert (orig_trk_evt_retrain == mut_trk_evt_retrain);
  end

endmodule
