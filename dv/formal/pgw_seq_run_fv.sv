// Step runner proof wrapper

module pgw_seq_run_fv (
    clk,
    rst_n,
    seq_state,
    seq_why,
    run_clear,
    run_load,
    run_load_step,
    run_en,
    run_retry_limit,
    run_reacq,
    run_borrow,
    restart_now,
    restart_pre,
    csr_abort,
    csr_wdog,
    wd_init,
    wd_clean,
    wd_copy,
    wd_off,
    stat_clear,
    stat_en,
    stat_init_ok,
    stat_init_fail,
    seq_cmd_valid,
    cmd_ready,
    rsp_valid,
    seq_dly_req_valid,
    dly_req_ready,
    dly_rsp_valid,
    dfi_cmd_idle,
    step_busy,
    step_done,
    step_ok,
    step_err,
    cbt_retry,
    cbt_sw_wait
);

  parameter integer NUM_RANK = 1;

  `include "pgw_defs.vh"
  `include "pgw_seq_states.vh"

  input wire clk;
  input wire rst_n;
  input wire [ST_W-1:0] seq_state;
  input wire [WHY_W-1:0] seq_why;
  input wire run_clear;
  input wire run_load;
  input wire [PGW_STEP_W-1:0] run_load_step;
  input wire [PGW_NUM_STEPS-1:0] run_en;
  input wire [3:0] run_retry_limit;
  input wire run_reacq;
  input wire run_borrow;
  input wire restart_now;
  input wire restart_pre;
  input wire csr_abort;
  input wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  input wire wd_init;
  input wire wd_clean;
  input wire wd_copy;
  input wire wd_off;
  input wire stat_clear;
  input wire [PGW_NUM_STEPS-1:0] stat_en;
  input wire stat_init_ok;
  input wire stat_init_fail;
  input wire seq_cmd_valid;
  input wire cmd_ready;
  input wire rsp_valid;
  input wire seq_dly_req_valid;
  input wire dly_req_ready;
  input wire dly_rsp_valid;
  input wire dfi_cmd_idle;
  input wire step_busy;
  input wire step_done;
  input wire step_ok;
  input wire [PGW_ERR_W-1:0] step_err;
  input wire cbt_retry;
  input wire cbt_sw_wait;

  localparam integer TIME_W = PGW_TIME_W;

  wire [PGW_OWNER_W-1:0] seq_owner;
  wire seq_step_start;
  wire [PGW_STEP_W-1:0] seq_step_id;
  wire seq_step_rank;
  wire seq_step_abort;
  wire seq_step_kill;
  wire [3:0] seq_retries;
  wire [2*PGW_NUM_STEPS-1:0] seq_step_status;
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

  pgw_seq_run #(
      .NUM_RANK(NUM_RANK)
  ) u_dut (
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
      .run_borrow(run_borrow),
      .restart_now(restart_now),
      .restart_pre(restart_pre),
      .csr_abort(csr_abort),
      .csr_wdog(csr_wdog),
      .wd_init(wd_init),
      .wd_clean(wd_clean),
      .wd_copy(wd_copy),
      .wd_off(wd_off),
      .stat_clear(stat_clear),
      .stat_en(stat_en),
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

  reg past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  always @(*) begin
    if (!past_valid) assume (!rst_n);
  end

  // Drive the runner as the sequencer does
  wire rule_reset;
  wire rule_follow;
  wire rule_entry;
  wire rule_quiet;
  wire rule_reacq;
  wire rule_wdog;

  pgw_seq_run_rules_fv u_rules (
      .clk(clk),
      .rst_n(rst_n),
      .seq_state(seq_state),
      .run_state(run_state),
      .run_stop(run_stop),
      .run_clear(run_clear),
      .run_load(run_load),
      .run_load_step(run_load_step),
      .run_reacq(run_reacq),
      .wd_init(wd_init),
      .wd_clean(wd_clean),
      .wd_copy(wd_copy),
      .wd_off(wd_off),
      .csr_wdog(csr_wdog),
      .rule_reset(rule_reset),
      .rule_follow(rule_follow),
      .rule_entry(rule_entry),
      .rule_quiet(rule_quiet),
      .rule_reacq(rule_reacq),
      .rule_wdog(rule_wdog)
  );

  always @(*) begin
    assume (rule_reset);
    assume (rule_follow);
    assume (rule_entry);
    assume (rule_quiet);
    assume (rule_reacq);
    assume (rule_wdog);
  end

  // Keep every watchdog bound above 0
  // A bound of 0 still takes one clock to expire, so it acts as 1. PGW_FV_WDOG_W below
  // PGW_TIME_W also keeps the bounds small, for the engines without the lemmas below.
`ifndef PGW_FV_WDOG_W
  `define PGW_FV_WDOG_W 24
`endif
  localparam integer SMALL_W = `PGW_FV_WDOG_W;

  genvar w;
  generate
    for (w = 0; w < PGW_NUM_WDOG; w = w + 1) begin : g_wdog
      always @(*) assume (csr_wdog[w*TIME_W+:TIME_W] != '0);
      if (SMALL_W < TIME_W) begin : g_small
        always @(*) assume (csr_wdog[w*TIME_W+SMALL_W+:TIME_W-SMALL_W] == '0);
      end
    end
  endgenerate

  // Time the step as pgw_step_bound_chk does
  wire ok_named;
  wire ok_bound;
  wire ok_clean;

  pgw_step_time_fv #(
      .COUNT_W(SMALL_W + 2)
  ) u_time (
      .clk(clk),
      .rst_n(rst_n),
      .csr_wdog(csr_wdog),
      .seq_step_start(seq_step_start),
      .seq_step_id(seq_step_id),
      .seq_step_abort(seq_step_abort),
      .seq_step_kill(seq_step_kill),
      .step_done(step_done),
      .cbt_retry(cbt_retry),
      .cbt_sw_wait(cbt_sw_wait),
      .ok_named(ok_named),
      .ok_bound(ok_bound),
      .ok_clean(ok_clean)
  );

  // Start only a training step or the re-acquire, and end every step within its bounds
  always @(posedge clk) begin
    if (past_valid && rst_n) begin
      a_step_named : assert (ok_named);
      a_step_bound : assert (ok_bound);
      a_clean_bound : assert (ok_clean);
    end
  end

`ifdef PGW_FV_LEMMAS
  // Tie the step time to the watchdog, so that k-induction closes
  wire [TIME_W-1:0] rem = u_dut.wd_rem_q;
  wire [TIME_W-1:0] step_w = u_dut.wdog_step;
  wire [TIME_W-1:0] clean_w = csr_wdog[PGW_STEP_CLEANUP*TIME_W+:TIME_W];
  wire [TIME_W+1:0] since = u_time.since;
  wire [TIME_W+1:0] clean_since = u_time.clean_since;
  wire [3:0] step = u_dut.cur_step_q;
  wire named = (step >= PGW_STEP_CBT) && (step <= PGW_STEP_OSC) || (step == PGW_STEP_REACQ);
  wire in_run = (seq_state == ST_STEP_RUN);
  wire in_clean = (seq_state == ST_STEP_CLEAN);
  wire in_kill = (seq_state == ST_KILL);
  wire in_late = (seq_state == ST_STEP_OWN) || in_run || in_clean || in_kill ||
      (seq_state == ST_STEP_RET);

  always @(posedge clk) begin
    if (past_valid && rst_n) begin
      l_next : assert ((seq_state != ST_STEP_NEXT) || (!run_reacq && (step >= PGW_STEP_CBT) &&
                                                      (step <= PGW_NUM_STEPS)));
      // A re-acquire run also retrains the read gate of a rank that was found too far
      l_late : assert (!in_late || (named && (run_reacq ? ((step == PGW_STEP_REACQ) ||
                                                           (step == PGW_STEP_GATE)) :
                                              (step != PGW_STEP_REACQ))));
      l_start : assert (!seq_step_start || (in_run && (seq_step_id == step) && u_dut.wd_on_q &&
                                            (rem == step_w)));
      l_abort : assert (!seq_step_abort || in_clean || in_kill);
      l_running : assert (!u_time.running || in_run || in_clean || in_kill);
      l_running_id : assert (!u_time.running || ((seq_step_id == step) &&
                                                 (u_time.bound == step_w + clean_w)));
      l_running_on : assert (!u_time.running || in_kill || u_dut.wd_on_q);
      l_running_run : assert (!u_time.running || !in_run || ((rem != 0) && (since + rem <= step_w)));
      l_running_clean :
      assert (!u_time.running || !in_clean ||
              ((rem != 0) && (rem <= clean_w) && seq_step_abort && (since + rem <= step_w + clean_w)));
      l_running_kill : assert (!u_time.running || !in_kill || seq_step_kill);
      l_cleaning : assert (!u_time.cleaning || (u_time.running && (in_clean || in_kill)));
      l_cleaning_clean :
      assert (!u_time.cleaning || !in_clean || (u_time.past_abort && (clean_since + rem <= clean_w)));
      l_clean_first :
      assert (!u_time.running || !in_clean || u_time.cleaning || !u_time.past_abort);
    end
  end
`endif

endmodule
