// Per-channel step sequencer

module pgw_seq (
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
    seq_init_done,
    seq_init_accept,
    dfi_own_state,
    dfi_cmd_idle,
    seq_owner,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_sp,
    seq_step_abort,
    seq_step_kill,
    step_busy,
    step_done,
    step_ok,
    step_err,
    cbt_record,
    seq_cmd_valid,
    cmd_ready,
    seq_cmd_op,
    seq_cmd_rank,
    seq_cmd_addr,
    seq_cmd_data,
    seq_cmd_ca,
    seq_cmd_wait_idx,
    rsp_valid,
    rsp_data,
    seq_dly_req_valid,
    dly_req_ready,
    seq_dly_req_op,
    seq_dly_req_rank,
    seq_dly_req_group,
    seq_dly_req_mask,
    seq_dly_req_codes,
    seq_commit_ca,
    seq_commit_dq,
    seq_commit_rank,
    seq_commit_code,
    dly_rsp_valid,
    seq_dly_rd_rank,
    seq_dly_rd_slot,
    dly_rd_data,
    seq_res_valid,
    res_ready,
    seq_res_we,
    seq_res_addr,
    seq_res_wdata,
    res_rvalid,
    res_rdata,
    seq_busy,
    seq_step,
    seq_done,
    seq_failed,
    seq_aborted,
    seq_retries,
    seq_err,
    seq_fail_step,
    seq_trained,
    seq_sp,
    seq_step_status,
    seq_time,
    seq_evt_done,
    seq_evt_fail,
    seq_gate_en,
    trk_eng,
    trk_reacq_far,
    clk_sp,
    clk_sw_busy,
    clk_go,
    clk_fail,
    clk_chg,
    clk_op_done,
    seq_join,
    seq_join_sp,
    seq_join_cold,
    seq_join_borrow,
    seq_sw_op,
    seq_sw_zero,
    seq_sw_wait,
    clk_sw_drop,
    cbt_retry,
    cbt_sw_wait,
    seq_ca_trained,
    cbt_final_codes,
    seq_held,
    seq_warm,
    seq_ref_open,
    seq_ref_pull,
    ref_idle,
    ref_busy,
    ref_pulled
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_seq_states.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [PGW_NUM_STEPS-1:0] csr_step_en;
  input wire [3:0] csr_retry;
  input wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  input wire csr_cold_start;
  input wire csr_retrain;
  input wire csr_abort;

  // Initialization handshake
  input wire dfi_init_req;
  input wire dfi_init_sp;
  input wire dfi_init_restart;
  output wire seq_init_done;
  output wire seq_init_accept;
  /* verilator lint_off UNUSEDSIGNAL */
  // The initialization handshake already tells the sequencer when the channel is in INIT
  input wire [1:0] dfi_own_state;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dfi_cmd_idle;

  // Engine ownership and step control
  output wire [PGW_OWNER_W-1:0] seq_owner;
  output wire seq_step_start;
  output wire [PGW_STEP_W-1:0] seq_step_id;
  output wire seq_step_rank;
  output wire seq_step_sp;
  output wire seq_step_abort;
  output wire seq_step_kill;
  input wire step_busy;
  input wire step_done;
  input wire step_ok;
  input wire [PGW_ERR_W-1:0] step_err;
  input wire [9*16-1:0] cbt_record;

  // Command port while the sequencer owns the engines
  output wire seq_cmd_valid;
  input wire cmd_ready;
  output wire [PGW_OP_W-1:0] seq_cmd_op;
  output wire seq_cmd_rank;
  output wire [5:0] seq_cmd_addr;
  output wire [7:0] seq_cmd_data;
  output wire [PGW_CA_W-1:0] seq_cmd_ca;
  output wire [PGW_TIDX_W-1:0] seq_cmd_wait_idx;
  input wire rsp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // No sequencer command returns data that it uses
  input wire [15:0] rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Delay register port while the sequencer owns the engines
  output wire seq_dly_req_valid;
  input wire dly_req_ready;
  output wire [2:0] seq_dly_req_op;
  output wire seq_dly_req_rank;
  output wire [PGW_GRP_W-1:0] seq_dly_req_group;
  output wire [PGW_LANES-1:0] seq_dly_req_mask;
  output wire [PGW_LANE_CODES_W-1:0] seq_dly_req_codes;
  input wire dly_rsp_valid;
  output wire seq_commit_ca;
  output wire seq_commit_dq;
  output wire seq_commit_rank;
  output wire [PGW_VCODE_W-1:0] seq_commit_code;
  output wire seq_dly_rd_rank;
  output wire [PGW_SLOT_W-1:0] seq_dly_rd_slot;
  input wire [PGW_TAP_W-1:0] dly_rd_data;

  // Results store port
  output wire seq_res_valid;
  input wire res_ready;
  output wire seq_res_we;
  output wire [7:0] seq_res_addr;
  output wire [15:0] seq_res_wdata;
  input wire res_rvalid;
  input wire [15:0] res_rdata;

  // Status
  output wire seq_busy;
  output wire [PGW_STEP_W-1:0] seq_step;
  output wire seq_done;
  output wire seq_failed;
  output wire seq_aborted;
  output wire [3:0] seq_retries;
  output wire [PGW_ERR_W-1:0] seq_err;
  output wire [PGW_STEP_W-1:0] seq_fail_step;
  output wire [1:0] seq_trained;
  output wire seq_sp;
  output wire [2*PGW_NUM_STEPS-1:0] seq_step_status;
  output wire [31:0] seq_time;
  output wire seq_evt_done;
  output wire seq_evt_fail;

  // Tracking holds the engines inside an update window
  input wire trk_eng;

  // Read gate retrain after a re-acquire that found the edge too far
  output wire seq_gate_en;
  input wire [NUM_RANK-1:0] trk_reacq_far;

  // Set-point coordinator
  input wire clk_sp;
  input wire clk_sw_busy;
  input wire clk_go;
  input wire clk_fail;
  input wire clk_chg;
  input wire clk_op_done;
  output wire seq_join;
  output wire seq_join_sp;
  output wire seq_join_cold;
  output wire seq_join_borrow;
  output wire seq_sw_op;
  output wire seq_sw_zero;
  output wire seq_sw_wait;
  input wire clk_sw_drop;

  // Command bus training at a borrowed clock
  input wire cbt_retry;
  input wire cbt_sw_wait;

  // Codes of each rank trained for a set point, bit rank*2+sp
  output wire [NUM_RANK*2-1:0] seq_ca_trained;

  // CA and CS codes of a successful CBT step at a borrowed clock
  input wire [PGW_FINAL_W-1:0] cbt_final_codes;

  // The devices are held in reset until the next cold start
  output wire seq_held;

  // Refresh in a warm run
  output wire seq_warm;
  output wire seq_ref_open;
  output wire seq_ref_pull;
  input wire ref_idle;
  input wire ref_busy;
  input wire ref_pulled;

  wire init_busy;
  wire init_cmd_valid;
  wire [PGW_OP_W-1:0] init_cmd_op;
  wire init_cmd_rank;
  wire [5:0] init_cmd_addr;
  wire [7:0] init_cmd_data;
  wire [PGW_TIDX_W-1:0] init_cmd_wait_idx;

  wire store_busy;
  wire store_lead_done;
  wire store_cmd_valid;
  wire [PGW_OP_W-1:0] store_cmd_op;
  wire store_cmd_rank;
  wire [5:0] store_cmd_addr;
  wire [7:0] store_cmd_data;
  wire store_dly_valid;
  wire [PGW_DLY_OP_W-1:0] store_dly_op;
  wire store_dly_rank;
  wire [PGW_GRP_W-1:0] store_dly_group;
  wire [PGW_LANES-1:0] store_dly_mask;
  wire [PGW_LANE_CODES_W-1:0] store_dly_codes;

  // Step order
  wire [ST_W-1:0] seq_state;
  wire [WHY_W-1:0] seq_why;
  wire [PGW_NUM_STEPS-1:0] run_en;
  wire [3:0] run_retry_limit;
  wire run_reacq;
  wire run_borrow;
  wire run_clear;
  wire run_load;
  wire [PGW_STEP_W-1:0] run_load_step;
  wire restart_now;
  wire restart_pre;
  wire restart_stop;
  wire end_now;
  wire wd_init;
  wire wd_clean;
  wire wd_copy;
  wire wd_off;
  wire [PGW_NUM_STEPS-1:0] en_run;
  wire stat_init_ok;
  wire stat_init_fail;
  wire start_sp;
  wire start_untrained;
  wire pre_op;
  wire fail_hold;
  wire copy_fail;
  wire copy_soft;
  wire stat_busy;
  wire stat_run_fail;
  wire stat_chg;
  wire store_write;
  wire store_stop;
  wire init_go;
  wire [PGW_PROG_W-1:0] init_prog;
  wire init_stop;
  wire store_go_write;
  wire store_go_restore;
  wire record_we;
  wire own_dly_valid;
  wire [PGW_DLY_OP_W-1:0] own_dly_op;
  wire keep_we;
  wire back_enter;
  wire back_step;
  wire back_cbt;
  wire back_skip;
  wire defaults_fire;
  wire back_apply_fire;
  wire restore_hold;
  wire flag_record;

  // Code keeper
  wire back_req;
  wire [PGW_DLY_OP_W-1:0] back_op;
  wire back_done;
  wire back_rank;
  wire [PGW_LANE_CODES_W-1:0] back_codes;
  wire [PGW_LANES-1:0] back_mask;
  wire [PGW_GRP_W-1:0] back_group;
  wire keep_sp1_all;

  // Step runner
  wire [ST_W-1:0] run_state;
  wire [PGW_STEP_W-1:0] run_step;
  wire [PGW_STEP_W-1:0] run_stat_step;
  wire run_rank;
  wire run_stop;
  wire run_start;
  wire run_abort;
  wire [WHY_W-1:0] run_why;
  wire run_kill;
  wire run_back;
  wire run_list_end;
  wire run_borrow_end;
  wire run_failed;
  wire run_killed;
  wire run_soft;
  wire [PGW_ERR_W-1:0] run_err;
  wire wd_expired;
  wire cmds_clear;
  wire dly_pend;
  wire engines_idle;

  // Merge the command sources
  assign seq_cmd_valid = init_cmd_valid || store_cmd_valid;
  assign seq_cmd_op = store_cmd_valid ? store_cmd_op : init_cmd_op;
  assign seq_cmd_rank = store_cmd_valid ? store_cmd_rank : init_cmd_rank;
  assign seq_cmd_addr = store_cmd_valid ? store_cmd_addr : init_cmd_addr;
  assign seq_cmd_data = store_cmd_valid ? store_cmd_data : init_cmd_data;
  assign seq_cmd_ca = {PGW_CA_W{1'b0}};
  assign seq_cmd_wait_idx = store_cmd_valid ? PGW_T_NONE : init_cmd_wait_idx;

  wire own_write = (own_dly_op == PGW_DLY_WRITE);

  // Merge the delay register sources
  assign seq_dly_req_valid = own_dly_valid || store_dly_valid;
  assign seq_dly_req_op = store_dly_valid ? store_dly_op : own_dly_op;
  assign seq_dly_req_rank = store_dly_valid ? store_dly_rank : (own_write && back_rank);
  assign seq_dly_req_group = store_dly_valid ? store_dly_group :
      (own_write ? back_group : PGW_GRP_CA);
  assign seq_dly_req_mask = store_dly_valid ? store_dly_mask :
      (own_write ? back_mask : {PGW_LANES{1'b0}});
  assign seq_dly_req_codes = store_dly_valid ? store_dly_codes :
      (own_write ? back_codes : {PGW_LANE_CODES_W{1'b0}});

  pgw_seq_ctl u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .csr_step_en(csr_step_en),
      .csr_retry(csr_retry),
      .csr_cold_start(csr_cold_start),
      .csr_retrain(csr_retrain),
      .csr_abort(csr_abort),
      .dfi_init_req(dfi_init_req),
      .dfi_init_sp(dfi_init_sp),
      .dfi_init_restart(dfi_init_restart),
      .seq_init_accept(seq_init_accept),
      .seq_busy(seq_busy),
      .seq_step(seq_step),
      .seq_step_sp(seq_step_sp),
      .seq_trained(seq_trained),
      .seq_gate_en(seq_gate_en),
      .trk_eng(trk_eng),
      .step_done(step_done),
      .step_ok(step_ok),
      .dly_req_ready(dly_req_ready),
      .seq_state(seq_state),
      .seq_why(seq_why),
      .run_en(run_en),
      .run_retry_limit(run_retry_limit),
      .run_reacq(run_reacq),
      .run_borrow(run_borrow),
      .run_clear(run_clear),
      .run_load(run_load),
      .run_load_step(run_load_step),
      .restart_now(restart_now),
      .restart_pre(restart_pre),
      .restart_stop(restart_stop),
      .end_now(end_now),
      .wd_init(wd_init),
      .wd_clean(wd_clean),
      .wd_copy(wd_copy),
      .wd_off(wd_off),
      .en_run(en_run),
      .stat_init_ok(stat_init_ok),
      .stat_init_fail(stat_init_fail),
      .run_state(run_state),
      .run_step(run_step),
      .run_stop(run_stop),
      .run_start(run_start),
      .run_abort(run_abort),
      .run_why(run_why),
      .run_kill(run_kill),
      .run_back(run_back),
      .run_list_end(run_list_end),
      .run_borrow_end(run_borrow_end),
      .run_failed(run_failed),
      .run_killed(run_killed),
      .wd_expired(wd_expired),
      .cmds_clear(cmds_clear),
      .dly_pend(dly_pend),
      .engines_idle(engines_idle),
      .start_sp(start_sp),
      .start_untrained(start_untrained),
      .pre_op(pre_op),
      .fail_hold(fail_hold),
      .copy_fail(copy_fail),
      .copy_soft(copy_soft),
      .stat_busy(stat_busy),
      .stat_run_fail(stat_run_fail),
      .stat_chg(stat_chg),
      .store_write(store_write),
      .store_stop(store_stop),
      .init_go(init_go),
      .init_prog(init_prog),
      .init_stop(init_stop),
      .init_busy(init_busy),
      .store_go_write(store_go_write),
      .store_go_restore(store_go_restore),
      .record_we(record_we),
      .store_busy(store_busy),
      .own_dly_valid(own_dly_valid),
      .own_dly_op(own_dly_op),
      .keep_we(keep_we),
      .back_enter(back_enter),
      .back_step(back_step),
      .back_cbt(back_cbt),
      .back_skip(back_skip),
      .back_req(back_req),
      .back_op(back_op),
      .back_done(back_done),
      .defaults_fire(defaults_fire),
      .back_apply_fire(back_apply_fire),
      .restore_hold(restore_hold),
      .flag_record(flag_record),
      .keep_sp1_all(keep_sp1_all),
      .clk_sp(clk_sp),
      .clk_sw_busy(clk_sw_busy),
      .clk_go(clk_go),
      .clk_fail(clk_fail),
      .clk_chg(clk_chg),
      .clk_op_done(clk_op_done),
      .clk_sw_drop(clk_sw_drop),
      .seq_join(seq_join),
      .seq_join_sp(seq_join_sp),
      .seq_join_cold(seq_join_cold),
      .seq_join_borrow(seq_join_borrow),
      .seq_sw_op(seq_sw_op),
      .seq_sw_zero(seq_sw_zero),
      .seq_sw_wait(seq_sw_wait),
      .seq_held(seq_held),
      .seq_warm(seq_warm),
      .seq_ref_open(seq_ref_open),
      .seq_ref_pull(seq_ref_pull),
      .ref_idle(ref_idle),
      .ref_busy(ref_busy),
      .ref_pulled(ref_pulled)
  );

  pgw_seq_run #(
      .NUM_RANK(NUM_RANK)
  ) u_run (
      .clk(clk),
      .rst_n(rst_n),
      .seq_state(seq_state),
      .seq_why(seq_why),
      .run_clear(run_clear),
      .run_load(run_load),
      .run_load_step(run_load_step),
      .run_en(run_en),
      .run_retry_limit(run_retry_limit),
      .run_reacq(run_reacq),
      .run_far(trk_reacq_far),
      .run_borrow(run_borrow),
      .restart_now(restart_now),
      .restart_pre(restart_pre),
      .csr_abort(csr_abort),
      .csr_wdog(csr_wdog),
      .wd_init(wd_init),
      .wd_clean(wd_clean),
      .wd_copy(wd_copy),
      .wd_off(wd_off),
      .stat_clear(seq_init_accept),
      .stat_en(en_run),
      .stat_init_ok(stat_init_ok),
      .stat_init_fail(stat_init_fail),
      .seq_cmd_valid(seq_cmd_valid),
      .cmd_ready(cmd_ready),
      .rsp_valid(rsp_valid),
      .seq_dly_req_valid(seq_dly_req_valid),
      .dly_req_ready(dly_req_ready),
      .dly_rsp_valid(dly_rsp_valid),
      .dfi_cmd_idle(dfi_cmd_idle),
      .seq_owner(seq_owner),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_rank(seq_step_rank),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .step_busy(step_busy),
      .step_done(step_done),
      .step_ok(step_ok),
      .step_err(step_err),
      .cbt_retry(cbt_retry),
      .cbt_sw_wait(cbt_sw_wait),
      .seq_retries(seq_retries),
      .seq_step_status(seq_step_status),
      .run_state(run_state),
      .run_step(run_step),
      .run_stat_step(run_stat_step),
      .run_rank(run_rank),
      .run_stop(run_stop),
      .run_start(run_start),
      .run_abort(run_abort),
      .run_why(run_why),
      .run_kill(run_kill),
      .run_back(run_back),
      .run_list_end(run_list_end),
      .run_borrow_end(run_borrow_end),
      .run_failed(run_failed),
      .run_killed(run_killed),
      .run_soft(run_soft),
      .run_err(run_err),
      .wd_expired(wd_expired),
      .cmds_clear(cmds_clear),
      .dly_pend(dly_pend),
      .engines_idle(engines_idle)
  );

  pgw_seq_keep #(
      .NUM_RANK(NUM_RANK)
  ) u_keep (
      .clk(clk),
      .rst_n(rst_n),
      .keep_we(keep_we),
      .keep_rank(run_rank),
      .cbt_final_codes(cbt_final_codes),
      .back_enter(back_enter),
      .back_step(back_step),
      .back_target(seq_join_sp),
      .back_cbt(back_cbt),
      .back_skip(back_skip),
      .back_req(back_req),
      .back_op(back_op),
      .back_done(back_done),
      .back_rank(back_rank),
      .back_codes(back_codes),
      .back_mask(back_mask),
      .back_group(back_group),
      .flag_defaults(defaults_fire),
      .flag_restore(store_lead_done),
      .flag_record(flag_record),
      .flag_apply(back_apply_fire),
      .flag_rank(run_rank),
      .flag_sp(seq_step_sp),
      .seq_ca_trained(seq_ca_trained),
      .keep_sp1_all(keep_sp1_all)
  );

  pgw_seq_stat u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .seq_state(seq_state),
      .seq_why(seq_why),
      .stat_busy(stat_busy),
      .stat_start(seq_init_accept),
      .stat_start_sp(start_sp),
      .stat_untrained(start_untrained),
      .stat_init_fail(stat_init_fail),
      .stat_run_fail(stat_run_fail),
      .stat_pre_op(pre_op),
      .stat_hold(fail_hold || restore_hold),
      .stat_held(seq_held),
      .stat_chg(stat_chg),
      .stat_store_write(store_write),
      .stat_store_stop(store_stop),
      .stat_copy_fail(copy_fail),
      .stat_copy_soft(copy_soft),
      .restart_stop(restart_stop),
      .restart_now(restart_now),
      .end_now(end_now),
      .engines_idle(engines_idle),
      .run_failed(run_failed),
      .run_kill(run_kill),
      .run_soft(run_soft),
      .run_err(run_err),
      .run_stat_step(run_stat_step),
      .clk_sp(clk_sp),
      .clk_fail(clk_fail),
      .seq_init_done(seq_init_done),
      .seq_done(seq_done),
      .seq_failed(seq_failed),
      .seq_aborted(seq_aborted),
      .seq_err(seq_err),
      .seq_fail_step(seq_fail_step),
      .seq_sp(seq_sp),
      .seq_time(seq_time),
      .seq_evt_done(seq_evt_done),
      .seq_evt_fail(seq_evt_fail)
  );

  pgw_seq_init #(
      .NUM_RANK(NUM_RANK)
  ) u_init (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .init_go(init_go),
      .init_prog(init_prog),
      .init_sp(seq_join_sp),
      .init_clk_sp(clk_sp),
      .init_stop(init_stop),
      .init_busy(init_busy),
      .init_cmd_valid(init_cmd_valid),
      .cmd_ready(cmd_ready),
      .init_cmd_op(init_cmd_op),
      .init_cmd_rank(init_cmd_rank),
      .init_cmd_addr(init_cmd_addr),
      .init_cmd_data(init_cmd_data),
      .init_cmd_wait_idx(init_cmd_wait_idx)
  );

  pgw_seq_res #(
      .NUM_RANK(NUM_RANK)
  ) u_res (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .store_go_write(store_go_write),
      .store_go_restore(store_go_restore),
      .store_sp(seq_step_sp),
      .store_stop(store_stop),
      .store_lead_done(store_lead_done),
      .record_we(record_we),
      .record_rank(run_rank),
      .record_data(cbt_record),
      .store_busy(store_busy),
      .store_cmd_valid(store_cmd_valid),
      .cmd_ready(cmd_ready),
      .store_cmd_op(store_cmd_op),
      .store_cmd_rank(store_cmd_rank),
      .store_cmd_addr(store_cmd_addr),
      .store_cmd_data(store_cmd_data),
      .store_commit_ca(seq_commit_ca),
      .store_commit_dq(seq_commit_dq),
      .store_commit_rank(seq_commit_rank),
      .store_commit_code(seq_commit_code),
      .store_dly_valid(store_dly_valid),
      .dly_req_ready(dly_req_ready),
      .store_dly_op(store_dly_op),
      .store_dly_rank(store_dly_rank),
      .store_dly_group(store_dly_group),
      .store_dly_mask(store_dly_mask),
      .store_dly_codes(store_dly_codes),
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
      .res_rdata(res_rdata)
  );

endmodule
