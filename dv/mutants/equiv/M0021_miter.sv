// Channel update request miter

module tb_m0021_miter (
    clk,
    rst_n,
    csr_table_valid,
    csr_table,
    csr_step_en,
    csr_retry,
    csr_wdog,
    csr_cold_start,
    csr_retrain,
    csr_abort,
    csr_trials,
    csr_thresh,
    csr_coarse,
    csr_hyst,
    csr_bound,
    csr_pat_mode,
    csr_pat_seed,
    csr_cbt_bit,
    csr_cbt_row,
    csr_cbt_seed,
    csr_vref_ca_start,
    csr_vref_ca_step,
    csr_vref_dq_start,
    csr_hvref_start,
    csr_default_code,
    csr_blackout_limit,
    csr_step_limit,
    mc_dfi_address,
    mc_dfi_cs,
    mc_dfi_cke,
    mc_dfi_reset_n,
    mc_dfi_wrdata,
    mc_dfi_wrdata_mask,
    mc_dfi_wrdata_en,
    mc_dfi_rddata_en,
    mc_dfi_init_start,
    mc_dfi_frequency,
    mc_dfi_phyupd_ack,
    mc_dfi_ctrlupd_req,
    phy_dfi_rddata,
    phy_dfi_rddata_dbi,
    phy_dfi_rddata_valid,
    phy_dq_sample,
    phy_gate_dqs,
    phy_trk_dqs,
    phy_trk_valid,
    orig_arb_upd_grant,
    mut_arb_upd_grant,
    res_ready,
    res_rvalid,
    res_rdata
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;
  input wire csr_table_valid;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [PGW_NUM_STEPS-1:0] csr_step_en;
  input wire [3:0] csr_retry;
  input wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  input wire csr_cold_start;
  input wire csr_retrain;
  input wire csr_abort;
  input wire [PGW_CNT_W-1:0] csr_trials;
  input wire [PGW_CNT_W-1:0] csr_thresh;
  input wire [3:0] csr_coarse;
  input wire [2:0] csr_hyst;
  input wire [7:0] csr_bound;
  input wire [1:0] csr_pat_mode;
  input wire [22:0] csr_pat_seed;
  input wire [2:0] csr_cbt_bit;
  input wire [PGW_VROW_W-1:0] csr_cbt_row;
  input wire [PGW_TAP_W-1:0] csr_cbt_seed;
  input wire [PGW_VCODE_W-1:0] csr_vref_ca_start;
  input wire [1:0] csr_vref_ca_step;
  input wire [PGW_VCODE_W-1:0] csr_vref_dq_start;
  input wire [PGW_VCODE_W-1:0] csr_hvref_start;
  input wire [PGW_TAP_W-1:0] csr_default_code;
  input wire [7:0] csr_blackout_limit;
  input wire [3:0] csr_step_limit;
  input wire [PGW_ADDR_W-1:0] mc_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cke;
  input wire mc_dfi_reset_n;
  input wire [PGW_DATA_W-1:0] mc_dfi_wrdata;
  input wire [PGW_MASK_W-1:0] mc_dfi_wrdata_mask;
  input wire [PGW_PHASES-1:0] mc_dfi_wrdata_en;
  input wire [PGW_PHASES-1:0] mc_dfi_rddata_en;
  input wire mc_dfi_init_start;
  input wire mc_dfi_frequency;
  input wire mc_dfi_phyupd_ack;
  input wire mc_dfi_ctrlupd_req;
  input wire [PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_valid;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;
  input wire [PGW_BYTES-1:0] phy_gate_dqs;
  input wire [NUM_RANK*PGW_BYTES-1:0] phy_trk_dqs;
  input wire phy_trk_valid;
  input wire orig_arb_upd_grant;
  input wire mut_arb_upd_grant;
  input wire res_ready;
  input wire res_rvalid;
  input wire [15:0] res_rdata;

  wire [PGW_DATA_W-1:0] orig_mc_dfi_rddata;
  wire [PGW_MASK_W-1:0] orig_mc_dfi_rddata_dbi;
  wire [PGW_PHASES-1:0] orig_mc_dfi_rddata_valid;
  wire orig_mc_dfi_init_complete;
  wire orig_mc_dfi_phyupd_req;
  wire [1:0] orig_mc_dfi_phyupd_type;
  wire orig_mc_dfi_ctrlupd_ack;
  wire [PGW_ADDR_W-1:0] orig_phy_dfi_address;
  wire [PGW_PHASES*NUM_RANK-1:0] orig_phy_dfi_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] orig_phy_dfi_cke;
  wire orig_phy_dfi_reset_n;
  wire [PGW_DATA_W-1:0] orig_phy_dfi_wrdata;
  wire [PGW_MASK_W-1:0] orig_phy_dfi_wrdata_mask;
  wire [PGW_PHASES-1:0] orig_phy_dfi_wrdata_en;
  wire [PGW_PHASES-1:0] orig_phy_dfi_rddata_en;
  wire [NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] orig_phy_ca_code;
  wire [NUM_RANK*PGW_TAP_W-1:0] orig_phy_cs_code;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] orig_phy_wdqs_code;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] orig_phy_gate_code;
  wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] orig_phy_gate_coarse;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] orig_phy_trk_code;
  wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] orig_phy_rdq_code;
  wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] orig_phy_wdq_code;
  wire [PGW_VCODE_W-1:0] orig_phy_hvref_code;
  wire [PGW_DQ_W-1:0] orig_phy_train_dq_oe;
  wire [PGW_DQ_W-1:0] orig_phy_train_dq;
  wire [PGW_BYTES-1:0] orig_phy_train_dqs;
  wire orig_chan_upd_req;
  wire [1:0] orig_chan_own;
  wire orig_chan_busy;
  wire [PGW_STEP_W-1:0] orig_chan_step;
  wire orig_chan_done;
  wire orig_chan_failed;
  wire orig_chan_aborted;
  wire [3:0] orig_chan_retries;
  wire [PGW_ERR_W-1:0] orig_chan_err;
  wire [PGW_STEP_W-1:0] orig_chan_fail_step;
  wire [1:0] orig_chan_trained;
  wire orig_chan_sp;
  wire [2*PGW_NUM_STEPS-1:0] orig_chan_step_status;
  wire [31:0] orig_chan_time;
  wire [7:0] orig_chan_blk_max;
  wire orig_chan_blk_over;
  wire [15:0] orig_chan_blk_count;
  wire [31:0] orig_chan_edge;
  wire orig_chan_evt_done;
  wire orig_chan_evt_fail;
  wire orig_chan_evt_retrain;
  wire orig_chan_evt_proto;
  wire orig_chan_init_accept;
  wire orig_chan_res_valid;
  wire orig_chan_res_we;
  wire [7:0] orig_chan_res_addr;
  wire [15:0] orig_chan_res_wdata;
  wire [PGW_DATA_W-1:0] mut_mc_dfi_rddata;
  wire [PGW_MASK_W-1:0] mut_mc_dfi_rddata_dbi;
  wire [PGW_PHASES-1:0] mut_mc_dfi_rddata_valid;
  wire mut_mc_dfi_init_complete;
  wire mut_mc_dfi_phyupd_req;
  wire [1:0] mut_mc_dfi_phyupd_type;
  wire mut_mc_dfi_ctrlupd_ack;
  wire [PGW_ADDR_W-1:0] mut_phy_dfi_address;
  wire [PGW_PHASES*NUM_RANK-1:0] mut_phy_dfi_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] mut_phy_dfi_cke;
  wire mut_phy_dfi_reset_n;
  wire [PGW_DATA_W-1:0] mut_phy_dfi_wrdata;
  wire [PGW_MASK_W-1:0] mut_phy_dfi_wrdata_mask;
  wire [PGW_PHASES-1:0] mut_phy_dfi_wrdata_en;
  wire [PGW_PHASES-1:0] mut_phy_dfi_rddata_en;
  wire [NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] mut_phy_ca_code;
  wire [NUM_RANK*PGW_TAP_W-1:0] mut_phy_cs_code;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] mut_phy_wdqs_code;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] mut_phy_gate_code;
  wire [NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] mut_phy_gate_coarse;
  wire [NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] mut_phy_trk_code;
  wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] mut_phy_rdq_code;
  wire [NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] mut_phy_wdq_code;
  wire [PGW_VCODE_W-1:0] mut_phy_hvref_code;
  wire [PGW_DQ_W-1:0] mut_phy_train_dq_oe;
  wire [PGW_DQ_W-1:0] mut_phy_train_dq;
  wire [PGW_BYTES-1:0] mut_phy_train_dqs;
  wire mut_chan_upd_req;
  wire [1:0] mut_chan_own;
  wire mut_chan_busy;
  wire [PGW_STEP_W-1:0] mut_chan_step;
  wire mut_chan_done;
  wire mut_chan_failed;
  wire mut_chan_aborted;
  wire [3:0] mut_chan_retries;
  wire [PGW_ERR_W-1:0] mut_chan_err;
  wire [PGW_STEP_W-1:0] mut_chan_fail_step;
  wire [1:0] mut_chan_trained;
  wire mut_chan_sp;
  wire [2*PGW_NUM_STEPS-1:0] mut_chan_step_status;
  wire [31:0] mut_chan_time;
  wire [7:0] mut_chan_blk_max;
  wire mut_chan_blk_over;
  wire [15:0] mut_chan_blk_count;
  wire [31:0] mut_chan_edge;
  wire mut_chan_evt_done;
  wire mut_chan_evt_fail;
  wire mut_chan_evt_retrain;
  wire mut_chan_evt_proto;
  wire mut_chan_init_accept;
  wire mut_chan_res_valid;
  wire mut_chan_res_we;
  wire [7:0] mut_chan_res_addr;
  wire [15:0] mut_chan_res_wdata;

  // Give each copy a grant of its own
  // The update request reaches only the stagger arbiter of the top, whose
  // grant returns to this unit, so the copies may see different grants.

  // Original unit
  pgw_chan #(
      .NUM_RANK(NUM_RANK)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table_valid(csr_table_valid),
      .csr_table(csr_table),
      .csr_step_en(csr_step_en),
      .csr_retry(csr_retry),
      .csr_wdog(csr_wdog),
      .csr_cold_start(csr_cold_start),
      .csr_retrain(csr_retrain),
      .csr_abort(csr_abort),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .csr_cbt_bit(csr_cbt_bit),
      .csr_cbt_row(csr_cbt_row),
      .csr_cbt_seed(csr_cbt_seed),
      .csr_vref_ca_start(csr_vref_ca_start),
      .csr_vref_ca_step(csr_vref_ca_step),
      .csr_vref_dq_start(csr_vref_dq_start),
      .csr_hvref_start(csr_hvref_start),
      .csr_default_code(csr_default_code),
      .csr_blackout_limit(csr_blackout_limit),
      .csr_step_limit(csr_step_limit),
      .mc_dfi_address(mc_dfi_address),
      .mc_dfi_cs(mc_dfi_cs),
      .mc_dfi_cke(mc_dfi_cke),
      .mc_dfi_reset_n(mc_dfi_reset_n),
      .mc_dfi_wrdata(mc_dfi_wrdata),
      .mc_dfi_wrdata_mask(mc_dfi_wrdata_mask),
      .mc_dfi_wrdata_en(mc_dfi_wrdata_en),
      .mc_dfi_rddata_en(mc_dfi_rddata_en),
      .mc_dfi_rddata(orig_mc_dfi_rddata),
      .mc_dfi_rddata_dbi(orig_mc_dfi_rddata_dbi),
      .mc_dfi_rddata_valid(orig_mc_dfi_rddata_valid),
      .mc_dfi_init_start(mc_dfi_init_start),
      .mc_dfi_frequency(mc_dfi_frequency),
      .mc_dfi_init_complete(orig_mc_dfi_init_complete),
      .mc_dfi_phyupd_req(orig_mc_dfi_phyupd_req),
      .mc_dfi_phyupd_type(orig_mc_dfi_phyupd_type),
      .mc_dfi_phyupd_ack(mc_dfi_phyupd_ack),
      .mc_dfi_ctrlupd_req(mc_dfi_ctrlupd_req),
      .mc_dfi_ctrlupd_ack(orig_mc_dfi_ctrlupd_ack),
      .phy_dfi_address(orig_phy_dfi_address),
      .phy_dfi_cs(orig_phy_dfi_cs),
      .phy_dfi_cke(orig_phy_dfi_cke),
      .phy_dfi_reset_n(orig_phy_dfi_reset_n),
      .phy_dfi_wrdata(orig_phy_dfi_wrdata),
      .phy_dfi_wrdata_mask(orig_phy_dfi_wrdata_mask),
      .phy_dfi_wrdata_en(orig_phy_dfi_wrdata_en),
      .phy_dfi_rddata_en(orig_phy_dfi_rddata_en),
      .phy_dfi_rddata(phy_dfi_rddata),
      .phy_dfi_rddata_dbi(phy_dfi_rddata_dbi),
      .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
      .phy_ca_code(orig_phy_ca_code),
      .phy_cs_code(orig_phy_cs_code),
      .phy_wdqs_code(orig_phy_wdqs_code),
      .phy_gate_code(orig_phy_gate_code),
      .phy_gate_coarse(orig_phy_gate_coarse),
      .phy_trk_code(orig_phy_trk_code),
      .phy_rdq_code(orig_phy_rdq_code),
      .phy_wdq_code(orig_phy_wdq_code),
      .phy_hvref_code(orig_phy_hvref_code),
      .phy_train_dq_oe(orig_phy_train_dq_oe),
      .phy_train_dq(orig_phy_train_dq),
      .phy_train_dqs(orig_phy_train_dqs),
      .phy_dq_sample(phy_dq_sample),
      .phy_gate_dqs(phy_gate_dqs),
      .phy_trk_dqs(phy_trk_dqs),
      .phy_trk_valid(phy_trk_valid),
      .chan_upd_req(orig_chan_upd_req),
      .arb_upd_grant(orig_arb_upd_grant),
      .chan_own(orig_chan_own),
      .chan_busy(orig_chan_busy),
      .chan_step(orig_chan_step),
      .chan_done(orig_chan_done),
      .chan_failed(orig_chan_failed),
      .chan_aborted(orig_chan_aborted),
      .chan_retries(orig_chan_retries),
      .chan_err(orig_chan_err),
      .chan_fail_step(orig_chan_fail_step),
      .chan_trained(orig_chan_trained),
      .chan_sp(orig_chan_sp),
      .chan_step_status(orig_chan_step_status),
      .chan_time(orig_chan_time),
      .chan_blk_max(orig_chan_blk_max),
      .chan_blk_over(orig_chan_blk_over),
      .chan_blk_count(orig_chan_blk_count),
      .chan_edge(orig_chan_edge),
      .chan_evt_done(orig_chan_evt_done),
      .chan_evt_fail(orig_chan_evt_fail),
      .chan_evt_retrain(orig_chan_evt_retrain),
      .chan_evt_proto(orig_chan_evt_proto),
      .chan_init_accept(orig_chan_init_accept),
      .chan_res_valid(orig_chan_res_valid),
      .res_ready(res_ready),
      .chan_res_we(orig_chan_res_we),
      .chan_res_addr(orig_chan_res_addr),
      .chan_res_wdata(orig_chan_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata)
  );

  // Mutant unit
  pgw_chan_mut #(
      .NUM_RANK(NUM_RANK)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table_valid(csr_table_valid),
      .csr_table(csr_table),
      .csr_step_en(csr_step_en),
      .csr_retry(csr_retry),
      .csr_wdog(csr_wdog),
      .csr_cold_start(csr_cold_start),
      .csr_retrain(csr_retrain),
      .csr_abort(csr_abort),
      .csr_trials(csr_trials),
      .csr_thresh(csr_thresh),
      .csr_coarse(csr_coarse),
      .csr_hyst(csr_hyst),
      .csr_bound(csr_bound),
      .csr_pat_mode(csr_pat_mode),
      .csr_pat_seed(csr_pat_seed),
      .csr_cbt_bit(csr_cbt_bit),
      .csr_cbt_row(csr_cbt_row),
      .csr_cbt_seed(csr_cbt_seed),
      .csr_vref_ca_start(csr_vref_ca_start),
      .csr_vref_ca_step(csr_vref_ca_step),
      .csr_vref_dq_start(csr_vref_dq_start),
      .csr_hvref_start(csr_hvref_start),
      .csr_default_code(csr_default_code),
      .csr_blackout_limit(csr_blackout_limit),
      .csr_step_limit(csr_step_limit),
      .mc_dfi_address(mc_dfi_address),
      .mc_dfi_cs(mc_dfi_cs),
      .mc_dfi_cke(mc_dfi_cke),
      .mc_dfi_reset_n(mc_dfi_reset_n),
      .mc_dfi_wrdata(mc_dfi_wrdata),
      .mc_dfi_wrdata_mask(mc_dfi_wrdata_mask),
      .mc_dfi_wrdata_en(mc_dfi_wrdata_en),
      .mc_dfi_rddata_en(mc_dfi_rddata_en),
      .mc_dfi_rddata(mut_mc_dfi_rddata),
      .mc_dfi_rddata_dbi(mut_mc_dfi_rddata_dbi),
      .mc_dfi_rddata_valid(mut_mc_dfi_rddata_valid),
      .mc_dfi_init_start(mc_dfi_init_start),
      .mc_dfi_frequency(mc_dfi_frequency),
      .mc_dfi_init_complete(mut_mc_dfi_init_complete),
      .mc_dfi_phyupd_req(mut_mc_dfi_phyupd_req),
      .mc_dfi_phyupd_type(mut_mc_dfi_phyupd_type),
      .mc_dfi_phyupd_ack(mc_dfi_phyupd_ack),
      .mc_dfi_ctrlupd_req(mc_dfi_ctrlupd_req),
      .mc_dfi_ctrlupd_ack(mut_mc_dfi_ctrlupd_ack),
      .phy_dfi_address(mut_phy_dfi_address),
      .phy_dfi_cs(mut_phy_dfi_cs),
      .phy_dfi_cke(mut_phy_dfi_cke),
      .phy_dfi_reset_n(mut_phy_dfi_reset_n),
      .phy_dfi_wrdata(mut_phy_dfi_wrdata),
      .phy_dfi_wrdata_mask(mut_phy_dfi_wrdata_mask),
      .phy_dfi_wrdata_en(mut_phy_dfi_wrdata_en),
      .phy_dfi_rddata_en(mut_phy_dfi_rddata_en),
      .phy_dfi_rddata(phy_dfi_rddata),
      .phy_dfi_rddata_dbi(phy_dfi_rddata_dbi),
      .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
      .phy_ca_code(mut_phy_ca_code),
      .phy_cs_code(mut_phy_cs_code),
      .phy_wdqs_code(mut_phy_wdqs_code),
      .phy_gate_code(mut_phy_gate_code),
      .phy_gate_coarse(mut_phy_gate_coarse),
      .phy_trk_code(mut_phy_trk_code),
      .phy_rdq_code(mut_phy_rdq_code),
      .phy_wdq_code(mut_phy_wdq_code),
      .phy_hvref_code(mut_phy_hvref_code),
      .phy_train_dq_oe(mut_phy_train_dq_oe),
      .phy_train_dq(mut_phy_train_dq),
      .phy_train_dqs(mut_phy_train_dqs),
      .phy_dq_sample(phy_dq_sample),
      .phy_gate_dqs(phy_gate_dqs),
      .phy_trk_dqs(phy_trk_dqs),
      .phy_trk_valid(phy_trk_valid),
      .chan_upd_req(mut_chan_upd_req),
      .arb_upd_grant(mut_arb_upd_grant),
      .chan_own(mut_chan_own),
      .chan_busy(mut_chan_busy),
      .chan_step(mut_chan_step),
      .chan_done(mut_chan_done),
      .chan_failed(mut_chan_failed),
      .chan_aborted(mut_chan_aborted),
      .chan_retries(mut_chan_retries),
      .chan_err(mut_chan_err),
      .chan_fail_step(mut_chan_fail_step),
      .chan_trained(mut_chan_trained),
      .chan_sp(mut_chan_sp),
      .chan_step_status(mut_chan_step_status),
      .chan_time(mut_chan_time),
      .chan_blk_max(mut_chan_blk_max),
      .chan_blk_over(mut_chan_blk_over),
      .chan_blk_count(mut_chan_blk_count),
      .chan_edge(mut_chan_edge),
      .chan_evt_done(mut_chan_evt_done),
      .chan_evt_fail(mut_chan_evt_fail),
      .chan_evt_retrain(mut_chan_evt_retrain),
      .chan_evt_proto(mut_chan_evt_proto),
      .chan_init_accept(mut_chan_init_accept),
      .chan_res_valid(mut_chan_res_valid),
      .res_ready(res_ready),
      .chan_res_we(mut_chan_res_we),
      .chan_res_addr(mut_chan_res_addr),
      .chan_res_wdata(mut_chan_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata)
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

  // Compare every output but the update request in every cycle
  always @* begin
    assert (orig_mc_dfi_rddata == mut_mc_dfi_rddata);
    assert (orig_mc_dfi_rddata_dbi == mut_mc_dfi_rddata_dbi);
    assert (orig_mc_dfi_rddata_valid == mut_mc_dfi_rddata_valid);
    assert (orig_mc_dfi_init_complete == mut_mc_dfi_init_complete);
    assert (orig_mc_dfi_phyupd_req == mut_mc_dfi_phyupd_req);
    assert (orig_mc_dfi_phyupd_type == mut_mc_dfi_phyupd_type);
    assert (orig_mc_dfi_ctrlupd_ack == mut_mc_dfi_ctrlupd_ack);
    assert (orig_phy_dfi_address == mut_phy_dfi_address);
    assert (orig_phy_dfi_cs == mut_phy_dfi_cs);
    assert (orig_phy_dfi_cke == mut_phy_dfi_cke);
    assert (orig_phy_dfi_reset_n == mut_phy_dfi_reset_n);
    assert (orig_phy_dfi_wrdata == mut_phy_dfi_wrdata);
    assert (orig_phy_dfi_wrdata_mask == mut_phy_dfi_wrdata_mask);
    assert (orig_phy_dfi_wrdata_en == mut_phy_dfi_wrdata_en);
    assert (orig_phy_dfi_rddata_en == mut_phy_dfi_rddata_en);
    assert (orig_phy_ca_code == mut_phy_ca_code);
    assert (orig_phy_cs_code == mut_phy_cs_code);
    assert (orig_phy_wdqs_code == mut_phy_wdqs_code);
    assert (orig_phy_gate_code == mut_phy_gate_code);
    assert (orig_phy_gate_coarse == mut_phy_gate_coarse);
    assert (orig_phy_trk_code == mut_phy_trk_code);
    assert (orig_phy_rdq_code == mut_phy_rdq_code);
    assert (orig_phy_wdq_code == mut_phy_wdq_code);
    assert (orig_phy_hvref_code == mut_phy_hvref_code);
    assert (orig_phy_train_dq_oe == mut_phy_train_dq_oe);
    assert (orig_phy_train_dq == mut_phy_train_dq);
    assert (orig_phy_train_dqs == mut_phy_train_dqs);
    assert (orig_chan_own == mut_chan_own);
    assert (orig_chan_busy == mut_chan_busy);
    assert (orig_chan_step == mut_chan_step);
    assert (orig_chan_done == mut_chan_done);
    assert (orig_chan_failed == mut_chan_failed);
    assert (orig_chan_aborted == mut_chan_aborted);
    assert (orig_chan_retries == mut_chan_retries);
    assert (orig_chan_err == mut_chan_err);
    assert (orig_chan_fail_step == mut_chan_fail_step);
    assert (orig_chan_trained == mut_chan_trained);
    assert (orig_chan_sp == mut_chan_sp);
    assert (orig_chan_step_status == mut_chan_step_status);
    assert (orig_chan_time == mut_chan_time);
    assert (orig_chan_blk_max == mut_chan_blk_max);
    assert (orig_chan_blk_over == mut_chan_blk_over);
    assert (orig_chan_blk_count == mut_chan_blk_count);
    assert (orig_chan_edge == mut_chan_edge);
    assert (orig_chan_evt_done == mut_chan_evt_done);
    assert (orig_chan_evt_fail == mut_chan_evt_fail);
    assert (orig_chan_evt_retrain == mut_chan_evt_retrain);
    assert (orig_chan_evt_proto == mut_chan_evt_proto);
    assert (orig_chan_init_accept == mut_chan_init_accept);
    assert (orig_chan_res_valid == mut_chan_res_valid);
    assert (orig_chan_res_we == mut_chan_res_we);
    assert (orig_chan_res_addr == mut_chan_res_addr);
    assert (orig_chan_res_wdata == mut_chan_res_wdata);
  end

endmodule
