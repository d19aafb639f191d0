// Sequencer init stop miter

module tb_m0017_miter (
    clk,
    rst_n,
    csr_table,
    csr_step_en,
    csr_retry,
    csr_wdog,
    csr_cold_start,
    csr_retrain,
    csr_abort,
    dfi_init_req,
    dfi_init_sp,
    dfi_init_restart,
    dfi_own_state,
    dfi_cmd_idle,
    step_busy,
    step_done,
    step_ok,
    step_err,
    cbt_edge_info,
    cmd_ready,
    rsp_valid,
    rsp_data,
    dly_req_ready,
    dly_rsp_valid,
    dly_rd_data,
    res_ready,
    res_rvalid,
    res_rdata
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [PGW_NUM_STEPS-1:0] csr_step_en;
  input wire [3:0] csr_retry;
  input wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  input wire csr_cold_start;
  input wire csr_retrain;
  input wire csr_abort;
  input wire dfi_init_req;
  input wire dfi_init_sp;
  input wire dfi_init_restart;
  input wire [1:0] dfi_own_state;
  input wire dfi_cmd_idle;
  input wire step_busy;
  input wire step_done;
  input wire step_ok;
  input wire [PGW_ERR_W-1:0] step_err;
  input wire [31:0] cbt_edge_info;
  input wire cmd_ready;
  input wire rsp_valid;
  input wire [15:0] rsp_data;
  input wire dly_req_ready;
  input wire dly_rsp_valid;
  input wire [PGW_TAP_W-1:0] dly_rd_data;
  input wire res_ready;
  input wire res_rvalid;
  input wire [15:0] res_rdata;

  wire orig_seq_init_done;
  wire orig_seq_init_accept;
  wire [PGW_OWNER_W-1:0] orig_seq_owner;
  wire orig_seq_step_start;
  wire [PGW_STEP_W-1:0] orig_seq_step_id;
  wire orig_seq_step_rank;
  wire orig_seq_step_sp;
  wire orig_seq_step_abort;
  wire orig_seq_step_kill;
  wire orig_seq_cmd_valid;
  wire [PGW_OP_W-1:0] orig_seq_cmd_op;
  wire orig_seq_cmd_rank;
  wire [5:0] orig_seq_cmd_addr;
  wire [7:0] orig_seq_cmd_data;
  wire [PGW_CA_W-1:0] orig_seq_cmd_ca;
  wire [PGW_TIDX_W-1:0] orig_seq_cmd_wait_idx;
  wire orig_seq_dly_req_valid;
  wire [2:0] orig_seq_dly_req_op;
  wire orig_seq_dly_req_rank;
  wire [PGW_GRP_W-1:0] orig_seq_dly_req_group;
  wire [PGW_LANES-1:0] orig_seq_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] orig_seq_dly_req_codes;
  wire orig_seq_dly_rd_rank;
  wire [PGW_SLOT_W-1:0] orig_seq_dly_rd_slot;
  wire orig_seq_res_valid;
  wire orig_seq_res_we;
  wire [7:0] orig_seq_res_addr;
  wire [15:0] orig_seq_res_wdata;
  wire orig_seq_busy;
  wire [PGW_STEP_W-1:0] orig_seq_step;
  wire orig_seq_done;
  wire orig_seq_failed;
  wire orig_seq_aborted;
  wire [3:0] orig_seq_retries;
  wire [PGW_ERR_W-1:0] orig_seq_err;
  wire [PGW_STEP_W-1:0] orig_seq_fail_step;
  wire [1:0] orig_seq_trained;
  wire orig_seq_sp;
  wire [2*PGW_NUM_STEPS-1:0] orig_seq_step_status;
  wire [31:0] orig_seq_time;
  wire orig_seq_evt_done;
  wire orig_seq_evt_fail;
  wire mut_seq_init_done;
  wire mut_seq_init_accept;
  wire [PGW_OWNER_W-1:0] mut_seq_owner;
  wire mut_seq_step_start;
  wire [PGW_STEP_W-1:0] mut_seq_step_id;
  wire mut_seq_step_rank;
  wire mut_seq_step_sp;
  wire mut_seq_step_abort;
  wire mut_seq_step_kill;
  wire mut_seq_cmd_valid;
  wire [PGW_OP_W-1:0] mut_seq_cmd_op;
  wire mut_seq_cmd_rank;
  wire [5:0] mut_seq_cmd_addr;
  wire [7:0] mut_seq_cmd_data;
  wire [PGW_CA_W-1:0] mut_seq_cmd_ca;
  wire [PGW_TIDX_W-1:0] mut_seq_cmd_wait_idx;
  wire mut_seq_dly_req_valid;
  wire [2:0] mut_seq_dly_req_op;
  wire mut_seq_dly_req_rank;
  wire [PGW_GRP_W-1:0] mut_seq_dly_req_group;
  wire [PGW_LANES-1:0] mut_seq_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] mut_seq_dly_req_codes;
  wire mut_seq_dly_rd_rank;
  wire [PGW_SLOT_W-1:0] mut_seq_dly_rd_slot;
  wire mut_seq_res_valid;
  wire mut_seq_res_we;
  wire [7:0] mut_seq_res_addr;
  wire [15:0] mut_seq_res_wdata;
  wire mut_seq_busy;
  wire [PGW_STEP_W-1:0] mut_seq_step;
  wire mut_seq_done;
  wire mut_seq_failed;
  wire mut_seq_aborted;
  wire [3:0] mut_seq_retries;
  wire [PGW_ERR_W-1:0] mut_seq_err;
  wire [PGW_STEP_W-1:0] mut_seq_fail_step;
  wire [1:0] mut_seq_trained;
  wire mut_seq_sp;
  wire [2*PGW_NUM_STEPS-1:0] mut_seq_step_status;
  wire [31:0] mut_seq_time;
  wire mut_seq_evt_done;
  wire mut_seq_evt_fail;

  // Original unit
  pgw_seq #(
      .NUM_RANK(NUM_RANK)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_step_en(csr_step_en),
      .csr_retry(csr_retry),
      .csr_wdog(csr_wdog),
      .csr_cold_start(csr_cold_start),
      .csr_retrain(csr_retrain),
      .csr_abort(csr_abort),
      .dfi_init_req(dfi_init_req),
      .dfi_init_sp(dfi_init_sp),
      .dfi_init_restart(dfi_init_restart),
      .seq_init_done(orig_seq_init_done),
      .seq_init_accept(orig_seq_init_accept),
      .dfi_own_state(dfi_own_state),
      .dfi_cmd_idle(dfi_cmd_idle),
      .seq_owner(orig_seq_owner),
      .seq_step_start(orig_seq_step_start),
      .seq_step_id(orig_seq_step_id),
      .seq_step_rank(orig_seq_step_rank),
      .seq_step_sp(orig_seq_step_sp),
      .seq_step_abort(orig_seq_step_abort),
      .seq_step_kill(orig_seq_step_kill),
      .step_busy(step_busy),
      .step_done(step_done),
      .step_ok(step_ok),
      .step_err(step_err),
      .cbt_edge_info(cbt_edge_info),
      .seq_cmd_valid(orig_seq_cmd_valid),
      .cmd_ready(cmd_ready),
      .seq_cmd_op(orig_seq_cmd_op),
      .seq_cmd_rank(orig_seq_cmd_rank),
      .seq_cmd_addr(orig_seq_cmd_addr),
      .seq_cmd_data(orig_seq_cmd_data),
      .seq_cmd_ca(orig_seq_cmd_ca),
      .seq_cmd_wait_idx(orig_seq_cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .seq_dly_req_valid(orig_seq_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .seq_dly_req_op(orig_seq_dly_req_op),
      .seq_dly_req_rank(orig_seq_dly_req_rank),
      .seq_dly_req_group(orig_seq_dly_req_group),
      .seq_dly_req_mask(orig_seq_dly_req_mask),
      .seq_dly_req_codes(orig_seq_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .seq_dly_rd_rank(orig_seq_dly_rd_rank),
      .seq_dly_rd_slot(orig_seq_dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .seq_res_valid(orig_seq_res_valid),
      .res_ready(res_ready),
      .seq_res_we(orig_seq_res_we),
      .seq_res_addr(orig_seq_res_addr),
      .seq_res_wdata(orig_seq_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata),
      .seq_busy(orig_seq_busy),
      .seq_step(orig_seq_step),
      .seq_done(orig_seq_done),
      .seq_failed(orig_seq_failed),
      .seq_aborted(orig_seq_aborted),
      .seq_retries(orig_seq_retries),
      .seq_err(orig_seq_err),
      .seq_fail_step(orig_seq_fail_step),
      .seq_trained(orig_seq_trained),
      .seq_sp(orig_seq_sp),
      .seq_step_status(orig_seq_step_status),
      .seq_time(orig_seq_time),
      .seq_evt_done(orig_seq_evt_done),
      .seq_evt_fail(orig_seq_evt_fail)
  );

  // Mutant unit
  pgw_seq_mut #(
      .NUM_RANK(NUM_RANK)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .csr_step_en(csr_step_en),
      .csr_retry(csr_retry),
      .csr_wdog(csr_wdog),
      .csr_cold_start(csr_cold_start),
      .csr_retrain(csr_retrain),
      .csr_abort(csr_abort),
      .dfi_init_req(dfi_init_req),
      .dfi_init_sp(dfi_init_sp),
      .dfi_init_restart(dfi_init_restart),
      .seq_init_done(mut_seq_init_done),
      .seq_init_accept(mut_seq_init_accept),
      .dfi_own_state(dfi_own_state),
      .dfi_cmd_idle(dfi_cmd_idle),
      .seq_owner(mut_seq_owner),
      .seq_step_start(mut_seq_step_start),
      .seq_step_id(mut_seq_step_id),
      .seq_step_rank(mut_seq_step_rank),
      .seq_step_sp(mut_seq_step_sp),
      .seq_step_abort(mut_seq_step_abort),
      .seq_step_kill(mut_seq_step_kill),
      .step_busy(step_busy),
      .step_done(step_done),
      .step_ok(step_ok),
      .step_err(step_err),
      .cbt_edge_info(cbt_edge_info),
      .seq_cmd_valid(mut_seq_cmd_valid),
      .cmd_ready(cmd_ready),
      .seq_cmd_op(mut_seq_cmd_op),
      .seq_cmd_rank(mut_seq_cmd_rank),
      .seq_cmd_addr(mut_seq_cmd_addr),
      .seq_cmd_data(mut_seq_cmd_data),
      .seq_cmd_ca(mut_seq_cmd_ca),
      .seq_cmd_wait_idx(mut_seq_cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .seq_dly_req_valid(mut_seq_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .seq_dly_req_op(mut_seq_dly_req_op),
      .seq_dly_req_rank(mut_seq_dly_req_rank),
      .seq_dly_req_group(mut_seq_dly_req_group),
      .seq_dly_req_mask(mut_seq_dly_req_mask),
      .seq_dly_req_codes(mut_seq_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .seq_dly_rd_rank(mut_seq_dly_rd_rank),
      .seq_dly_rd_slot(mut_seq_dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .seq_res_valid(mut_seq_res_valid),
      .res_ready(res_ready),
      .seq_res_we(mut_seq_res_we),
      .seq_res_addr(mut_seq_res_addr),
      .seq_res_wdata(mut_seq_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata),
      .seq_busy(mut_seq_busy),
      .seq_step(mut_seq_step),
      .seq_done(mut_seq_done),
      .seq_failed(mut_seq_failed),
      .seq_aborted(mut_seq_aborted),
      .seq_retries(mut_seq_retries),
      .seq_err(mut_seq_err),
      .seq_fail_step(mut_seq_fail_step),
      .seq_trained(mut_seq_trained),
      .seq_sp(mut_seq_sp),
      .seq_step_status(mut_seq_step_status),
      .seq_time(mut_seq_time),
      .seq_evt_done(mut_seq_evt_done),
      .seq_evt_fail(mut_seq_evt_fail)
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
    assert (orig_seq_init_done == mut_seq_init_done);
    assert (orig_seq_init_accept == mut_seq_init_accept);
    assert (orig_seq_owner == mut_seq_owner);
    assert (orig_seq_step_start == mut_seq_step_start);
    assert (orig_seq_step_id == mut_seq_step_id);
    assert (orig_seq_step_rank == mut_seq_step_rank);
    assert (orig_seq_step_sp == mut_seq_step_sp);
    assert (orig_seq_step_abort == mut_seq_step_abort);
    assert (orig_seq_step_kill == mut_seq_step_kill);
    assert (orig_seq_cmd_valid == mut_seq_cmd_valid);
    assert (orig_seq_cmd_op == mut_seq_cmd_op);
    assert (orig_seq_cmd_rank == mut_seq_cmd_rank);
    assert (orig_seq_cmd_addr == mut_seq_cmd_addr);
    assert (orig_seq_cmd_data == mut_seq_cmd_data);
    assert (orig_seq_cmd_ca == mut_seq_cmd_ca);
    assert (orig_seq_cmd_wait_idx == mut_seq_cmd_wait_idx);
    assert (orig_seq_dly_req_valid == mut_seq_dly_req_valid);
    assert (orig_seq_dly_req_op == mut_seq_dly_req_op);
    assert (orig_seq_dly_req_rank == mut_seq_dly_req_rank);
    assert (orig_seq_dly_req_group == mut_seq_dly_req_group);
    assert (orig_seq_dly_req_mask == mut_seq_dly_req_mask);
    assert (orig_seq_dly_req_codes == mut_seq_dly_req_codes);
    assert (orig_seq_dly_rd_rank == mut_seq_dly_rd_rank);
    assert (orig_seq_dly_rd_slot == mut_seq_dly_rd_slot);
    assert (orig_seq_res_valid == mut_seq_res_valid);
    assert (orig_seq_res_we == mut_seq_res_we);
    assert (orig_seq_res_addr == mut_seq_res_addr);
    assert (orig_seq_res_wdata == mut_seq_res_wdata);
    assert (orig_seq_busy == mut_seq_busy);
    assert (orig_seq_step == mut_seq_step);
    assert (orig_seq_done == mut_seq_done);
    assert (orig_seq_failed == mut_seq_failed);
    assert (orig_seq_aborted == mut_seq_aborted);
    assert (orig_seq_retries == mut_seq_retries);
    assert (orig_seq_err == mut_seq_err);
    assert (orig_seq_fail_step == mut_seq_fail_step);
    assert (orig_seq_trained == mut_seq_trained);
    assert (orig_seq_sp == mut_seq_sp);
    assert (orig_seq_step_status == mut_seq_step_status);
    assert (orig_seq_time == mut_seq_time);
    assert (orig_seq_evt_done == mut_seq_evt_done);
    assert (orig_seq_evt_fail == mut_seq_evt_fail);
  end

endmodule
