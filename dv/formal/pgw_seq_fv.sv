// Sequencer rule proof wrapper

module pgw_seq_fv (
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
    cbt_record,
    cmd_ready,
    rsp_valid,
    rsp_data,
    dly_req_ready,
    dly_rsp_valid,
    dly_rd_data,
    res_ready,
    res_rvalid,
    res_rdata,
    trk_eng,
    clk_sp,
    clk_sw_busy,
    clk_go,
    clk_fail,
    clk_chg,
    clk_op_done,
    cbt_retry,
    cbt_sw_wait,
    cbt_final_codes,
    ref_idle,
    ref_pulled,
    clk_sw_drop
);

  parameter integer NUM_RANK = 1;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_seq_states.vh"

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
  input wire [9*16-1:0] cbt_record;
  input wire cmd_ready;
  input wire rsp_valid;
  input wire [15:0] rsp_data;
  input wire dly_req_ready;
  input wire dly_rsp_valid;
  input wire [PGW_TAP_W-1:0] dly_rd_data;
  input wire res_ready;
  input wire res_rvalid;
  input wire [15:0] res_rdata;
  input wire trk_eng;
  input wire clk_sp;
  input wire clk_sw_busy;
  input wire clk_go;
  input wire clk_fail;
  input wire clk_chg;
  input wire clk_op_done;
  input wire cbt_retry;
  input wire cbt_sw_wait;
  input wire [PGW_FINAL_W-1:0] cbt_final_codes;
  input wire ref_idle;
  input wire ref_pulled;
  input wire clk_sw_drop;

  wire seq_init_done;
  wire seq_init_accept;
  wire [PGW_OWNER_W-1:0] seq_owner;
  wire seq_step_start;
  wire [PGW_STEP_W-1:0] seq_step_id;
  wire seq_step_rank;
  wire seq_step_sp;
  wire seq_step_abort;
  wire seq_step_kill;
  wire seq_cmd_valid;
  wire [PGW_OP_W-1:0] seq_cmd_op;
  wire seq_cmd_rank;
  wire [5:0] seq_cmd_addr;
  wire [7:0] seq_cmd_data;
  wire [PGW_CA_W-1:0] seq_cmd_ca;
  wire [PGW_TIDX_W-1:0] seq_cmd_wait_idx;
  wire seq_dly_req_valid;
  wire [2:0] seq_dly_req_op;
  wire seq_dly_req_rank;
  wire [PGW_GRP_W-1:0] seq_dly_req_group;
  wire [PGW_LANES-1:0] seq_dly_req_mask;
  wire [PGW_LANE_CODES_W-1:0] seq_dly_req_codes;
  wire seq_dly_rd_rank;
  wire [PGW_SLOT_W-1:0] seq_dly_rd_slot;
  wire seq_res_valid;
  wire seq_res_we;
  wire [7:0] seq_res_addr;
  wire [15:0] seq_res_wdata;
  wire seq_busy;
  wire [PGW_STEP_W-1:0] seq_step;
  wire seq_done;
  wire seq_failed;
  wire seq_aborted;
  wire [3:0] seq_retries;
  wire [PGW_ERR_W-1:0] seq_err;
  wire [PGW_STEP_W-1:0] seq_fail_step;
  wire [1:0] seq_trained;
  wire seq_sp;
  wire [2*PGW_NUM_STEPS-1:0] seq_step_status;
  wire [31:0] seq_time;
  wire seq_evt_done;
  wire seq_evt_fail;
  wire seq_join;
  wire seq_join_sp;
  wire seq_join_cold;
  wire seq_join_borrow;
  wire seq_sw_op;
  wire seq_sw_zero;
  wire [NUM_RANK*2-1:0] seq_ca_trained;
  wire seq_held;
  wire seq_warm;
  wire seq_ref_open;
  wire seq_ref_pull;
  wire seq_sw_wait;

  pgw_seq #(
      .NUM_RANK(NUM_RANK)
  ) u_dut (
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
      .seq_init_done(seq_init_done),
      .seq_init_accept(seq_init_accept),
      .dfi_own_state(dfi_own_state),
      .dfi_cmd_idle(dfi_cmd_idle),
      .seq_owner(seq_owner),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_sp(seq_step_sp),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .step_busy(step_busy),
      .step_done(step_done),
      .step_ok(step_ok),
      .step_err(step_err),
      .cbt_record(cbt_record),
      .seq_cmd_valid(seq_cmd_valid),
      .cmd_ready(cmd_ready),
      .seq_cmd_op(seq_cmd_op),
      .seq_cmd_rank(seq_cmd_rank),
      .seq_cmd_addr(seq_cmd_addr),
      .seq_cmd_data(seq_cmd_data),
      .seq_cmd_ca(seq_cmd_ca),
      .seq_cmd_wait_idx(seq_cmd_wait_idx),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .seq_dly_req_valid(seq_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .seq_dly_req_op(seq_dly_req_op),
      .seq_dly_req_rank(seq_dly_req_rank),
      .seq_dly_req_group(seq_dly_req_group),
      .seq_dly_req_mask(seq_dly_req_mask),
      .seq_dly_req_codes(seq_dly_req_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .seq_dly_rd_rank(seq_dly_rd_rank),
      .seq_dly_rd_slot(seq_dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .seq_res_valid(seq_res_valid),
      .res_ready(res_ready),
      .seq_res_we(seq_res_we),
      .seq_res_addr(seq_res_addr),
      .seq_res_wdata(seq_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata),
      .seq_busy(seq_busy),
      .seq_step(seq_step),
      .seq_done(seq_done),
      .seq_failed(seq_failed),
      .seq_aborted(seq_aborted),
      .seq_retries(seq_retries),
      .seq_err(seq_err),
      .seq_fail_step(seq_fail_step),
      .seq_trained(seq_trained),
      .seq_sp(seq_sp),
      .seq_step_status(seq_step_status),
      .seq_time(seq_time),
      .seq_evt_done(seq_evt_done),
      .seq_evt_fail(seq_evt_fail),
      .trk_eng(trk_eng),
      .clk_sp(clk_sp),
      .clk_sw_busy(clk_sw_busy),
      .clk_go(clk_go),
      .clk_fail(clk_fail),
      .clk_chg(clk_chg),
      .clk_op_done(clk_op_done),
      .seq_join(seq_join),
      .seq_join_sp(seq_join_sp),
      .seq_join_cold(seq_join_cold),
      .seq_join_borrow(seq_join_borrow),
      .seq_sw_op(seq_sw_op),
      .seq_sw_zero(seq_sw_zero),
      .seq_sw_wait(seq_sw_wait),
      .clk_sw_drop(clk_sw_drop),
      .cbt_retry(cbt_retry),
      .cbt_sw_wait(cbt_sw_wait),
      .seq_ca_trained(seq_ca_trained),
      .cbt_final_codes(cbt_final_codes),
      .seq_held(seq_held),
      .seq_warm(seq_warm),
      .seq_ref_open(seq_ref_open),
      .seq_ref_pull(seq_ref_pull),
      .ref_idle(ref_idle),
      .ref_pulled(ref_pulled)
  );
  reg past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  always @(*) begin
    if (!past_valid) assume (!rst_n);
  end

  // Read the rules where the sequencer drives the step runner
  wire rule_reset;
  wire rule_follow;
  wire rule_entry;
  wire rule_quiet;
  wire rule_reacq;
  wire rule_wdog;

  pgw_seq_run_rules_fv u_rules (
      .clk(clk),
      .rst_n(rst_n),
      .seq_state(u_dut.u_run.seq_state),
      .run_state(u_dut.u_run.run_state),
      .run_stop(u_dut.u_run.run_stop),
      .run_clear(u_dut.u_run.run_clear),
      .run_load(u_dut.u_run.run_load),
      .run_load_step(u_dut.u_run.run_load_step),
      .run_reacq(u_dut.u_run.run_reacq),
      .wd_init(u_dut.u_run.wd_init),
      .wd_clean(u_dut.u_run.wd_clean),
      .wd_copy(u_dut.u_run.wd_copy),
      .wd_off(u_dut.u_run.wd_off),
      .csr_wdog(csr_wdog),
      .rule_reset(rule_reset),
      .rule_follow(rule_follow),
      .rule_entry(rule_entry),
      .rule_quiet(rule_quiet),
      .rule_reacq(rule_reacq),
      .rule_wdog(rule_wdog)
  );

`ifdef PGW_FV_ENTRY
  // Enter the step states only with a load
  always @(posedge clk) begin
    if (past_valid) a_rule_entry : assert (rule_entry);
  end
`else
  // Drive the other rules of the step runner
  always @(posedge clk) begin
    if (past_valid) begin
      a_rule_reset : assert (rule_reset);
      a_rule_follow : assert (rule_follow);
      a_rule_quiet : assert (rule_quiet);
      a_rule_reacq : assert (rule_reacq);
    end
  end
`endif

endmodule
