// Step runner of the sequencer

module pgw_seq_run (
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
    run_far,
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
    seq_owner,
    seq_step_start,
    seq_step_id,
    seq_step_rank,
    seq_step_abort,
    seq_step_kill,
    step_busy,
    step_done,
    step_ok,
    step_err,
    cbt_retry,
    cbt_sw_wait,
    seq_retries,
    seq_step_status,
    run_state,
    run_step,
    run_stat_step,
    run_rank,
    run_stop,
    run_start,
    run_abort,
    run_why,
    run_kill,
    run_back,
    run_list_end,
    run_borrow_end,
    run_failed,
    run_killed,
    run_soft,
    run_err,
    wd_expired,
    cmds_clear,
    dly_pend,
    engines_idle
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_seq_states.vh"

  input wire clk;
  input wire rst_n;

  // Requests of the sequencer
  input wire [ST_W-1:0] seq_state;
  input wire [WHY_W-1:0] seq_why;
  input wire run_clear;
  input wire run_load;
  input wire [PGW_STEP_W-1:0] run_load_step;
  input wire [PGW_NUM_STEPS-1:0] run_en;
  input wire [3:0] run_retry_limit;
  input wire run_reacq;
  input wire [NUM_RANK-1:0] run_far;
  input wire run_borrow;
  input wire restart_now;
  input wire restart_pre;
  input wire csr_abort;

  // Watchdog
  input wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  input wire wd_init;
  input wire wd_clean;
  input wire wd_copy;
  input wire wd_off;

  // Step status of the run
  input wire stat_clear;
  input wire [PGW_NUM_STEPS-1:0] stat_en;
  input wire stat_init_ok;
  input wire stat_init_fail;

  // Own traffic of the sequencer
  input wire seq_cmd_valid;
  input wire cmd_ready;
  input wire rsp_valid;
  input wire seq_dly_req_valid;
  input wire dly_req_ready;
  input wire dly_rsp_valid;
  input wire dfi_cmd_idle;

  // Engine ownership and step control
  output reg [PGW_OWNER_W-1:0] seq_owner;
  output reg seq_step_start;
  output reg [PGW_STEP_W-1:0] seq_step_id;
  output reg seq_step_rank;
  output reg seq_step_abort;
  output reg seq_step_kill;
  input wire step_busy;
  input wire step_done;
  input wire step_ok;
  input wire [PGW_ERR_W-1:0] step_err;
  input wire cbt_retry;
  input wire cbt_sw_wait;

  // Status
  output reg [3:0] seq_retries;
  output reg [2*PGW_NUM_STEPS-1:0] seq_step_status;

  // Progress
  output reg [ST_W-1:0] run_state;
  output wire [PGW_STEP_W-1:0] run_step;
  output wire [PGW_STEP_W-1:0] run_stat_step;
  output wire run_rank;

  // Events, each for one clock
  output wire run_stop;
  output wire run_start;
  output wire run_abort;
  output wire [WHY_W-1:0] run_why;
  output wire run_kill;
  output wire run_back;
  output wire run_list_end;
  output wire run_borrow_end;
  output wire run_failed;
  output wire run_killed;
  output wire run_soft;
  output wire [PGW_ERR_W-1:0] run_err;

  // Watchdog and engines
  output wire wd_expired;
  output wire cmds_clear;
  output wire dly_pend;
  output wire engines_idle;

  localparam integer OUT_W = 3;
  localparam integer WDOG_SEL_W = 16 * PGW_TIME_W;
  localparam integer LAST_RANK_I = NUM_RANK - 1;
  localparam [0:0] LAST_RANK = LAST_RANK_I[0:0];
  localparam [PGW_STEP_W-1:0] STEP_END = PGW_NUM_STEPS[PGW_STEP_W-1:0];

  reg [PGW_STEP_W-1:0] cur_step_q;
  reg cur_rank_q;
  reg [3:0] attempt_q;
  reg done_ok_q;
  reg [PGW_ERR_W-1:0] done_err_q;
  reg wd_on_q;
  reg [PGW_TIME_W-1:0] wd_rem_q;
  reg [OUT_W-1:0] out_cnt_q;
  reg dly_pend_q;
  reg [1:0] regated_q;

  // Count only the responses of own requests, never those of a step unit
  wire cmd_fire = seq_cmd_valid && cmd_ready;
  wire dly_fire = seq_dly_req_valid && dly_req_ready;
  wire own_engines = (seq_owner == PGW_OWNER_SEQ);
  wire own_rsp = rsp_valid && own_engines;
  wire own_dly_rsp = dly_rsp_valid && own_engines;

  // Count own commands whose response is due
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cnt_q  <= {OUT_W{1'b0}};
      dly_pend_q <= 1'b0;
    end else begin
      if (cmd_fire && !(own_rsp && out_cnt_q != 0)) out_cnt_q <= out_cnt_q + 1'b1;
      else if (!cmd_fire && own_rsp && out_cnt_q != 0) out_cnt_q <= out_cnt_q - 1'b1;
      if (dly_fire) dly_pend_q <= 1'b1;
      else if (own_dly_rsp) dly_pend_q <= 1'b0;
    end
  end

  wire dly_clear = !dly_pend_q && !seq_dly_req_valid;
  assign cmds_clear = (out_cnt_q == 0) && !seq_cmd_valid && dfi_cmd_idle;
  assign dly_pend = dly_pend_q;
  assign engines_idle = cmds_clear && dly_clear;

  // Look up the current step
  wire [15:0] en_wide = {{(16 - PGW_NUM_STEPS) {1'b0}}, run_en};
  wire step_enabled = en_wide[cur_step_q];
  wire step_last_rank = (cur_rank_q == LAST_RANK);
  wire step_is_wlvl = (cur_step_q == PGW_STEP_WLVL) || (cur_step_q == PGW_STEP_GATE);
  wire step_is_dqt = (cur_step_q >= PGW_STEP_RDQ) && (cur_step_q <= PGW_STEP_WVREF);
  wire step_is_trk = (cur_step_q == PGW_STEP_OSC) || (cur_step_q == PGW_STEP_REACQ);
  wire [PGW_OWNER_W-1:0] step_owner = (cur_step_q == PGW_STEP_CBT) ? PGW_OWNER_CBT :
      (step_is_trk ? PGW_OWNER_TRK :
      (step_is_wlvl ? PGW_OWNER_WLVL : (step_is_dqt ? PGW_OWNER_DQT : PGW_OWNER_SEQ)));

  // Select the watchdog bounds
  wire [WDOG_SEL_W-1:0] wdog_wide = {{(WDOG_SEL_W - PGW_NUM_WDOG * PGW_TIME_W) {1'b0}}, csr_wdog};
  // Time and report the re-acquire as the oscillator baseline step
  wire [PGW_STEP_W-1:0] stat_step = (cur_step_q == PGW_STEP_REACQ) ? PGW_STEP_OSC : cur_step_q;
  wire [PGW_TIME_W-1:0] wdog_step = wdog_wide[stat_step*PGW_TIME_W+:PGW_TIME_W];
  wire [PGW_TIME_W-1:0] wdog_init = csr_wdog[PGW_STEP_DEVINIT*PGW_TIME_W+:PGW_TIME_W];
  wire [PGW_TIME_W-1:0] wdog_cleanup = csr_wdog[PGW_STEP_CLEANUP*PGW_TIME_W+:PGW_TIME_W];
  wire [PGW_TIME_W-1:0] wdog_copy = csr_wdog[PGW_WDOG_COPY*PGW_TIME_W+:PGW_TIME_W];
  assign wd_expired = wd_on_q && (wd_rem_q[PGW_TIME_W-1:1] == 0);

  // Decode the events
  wire in_next = (seq_state == ST_STEP_NEXT);
  wire in_own = (seq_state == ST_STEP_OWN);
  wire in_clean = (seq_state == ST_STEP_CLEAN);
  wire in_ret = (seq_state == ST_STEP_RET);
  wire run_in_run = (seq_state == ST_STEP_RUN);
  wire run_in_kill = (seq_state == ST_KILL);
  wire abort_now = restart_now || restart_pre || csr_abort || wd_expired;
  wire may_retry = (seq_why != WHY_SOFT) && (seq_why != WHY_RESTART) &&
      (attempt_q < run_retry_limit) && !run_borrow;
  wire [3:0] retries_next = (seq_retries == 4'hF) ? seq_retries : seq_retries + 1'b1;

  assign run_step = cur_step_q;
  assign run_stat_step = stat_step;
  assign run_rank = cur_rank_q;
  assign run_stop = restart_pre && (in_next || in_own);
  assign run_start = in_own && !restart_pre && !restart_now && engines_idle;
  wire run_done = (run_in_run || in_clean) && step_done;
  assign run_abort = run_in_run && !step_done && abort_now;
  assign run_why   = (restart_now || restart_pre) ? WHY_RESTART : (csr_abort ? WHY_SOFT : WHY_WDOG);
  assign run_kill  = in_clean && !step_done && wd_expired;
  assign run_back  = in_ret && dfi_cmd_idle && dly_clear;
  wire run_skip = in_next && !restart_pre && !restart_now && (cur_step_q != STEP_END) &&
      !step_enabled;
  assign run_list_end = in_next && !restart_pre && !restart_now && (cur_step_q == STEP_END);
  wire run_more = run_back && !restart_now && done_ok_q;

  // Retrain the read gate of a rank whose re-acquire found the edge too far,
  // once in a run, and re-acquire the rank again from the trained edge
  wire [1:0] far_pair = {(NUM_RANK > 1) && run_far[NUM_RANK-1], run_far[0]};
  wire regate_go = run_more && run_reacq && (cur_step_q == PGW_STEP_REACQ) &&
      far_pair[cur_rank_q] && !regated_q[cur_rank_q] && en_wide[PGW_STEP_GATE];
  wire regate_back = run_more && run_reacq && (cur_step_q == PGW_STEP_GATE);
  wire rank_again = regate_go || regate_back;
  wire run_reacq_end = run_more && run_reacq && step_last_rank && !rank_again;
  assign run_borrow_end = run_more && !run_reacq && run_borrow && step_last_rank;
  wire run_step_ok = run_more && !run_reacq && !run_borrow && step_last_rank;
  wire run_retry = run_back && !restart_now && !done_ok_q && may_retry;
  assign run_failed = run_back && !restart_now && !done_ok_q && !may_retry;
  assign run_killed = run_in_kill && !seq_step_kill && !step_busy && dfi_cmd_idle;
  assign run_soft = (seq_why == WHY_SOFT);
  assign run_err = (seq_why == WHY_SOFT) ? PGW_ERR_ABORTED :
      ((seq_why == WHY_WDOG) ? PGW_ERR_WATCHDOG : done_err_q);

  // Choose the next state of a step
  always @* begin
    run_state = seq_state;
    case (seq_state)
      ST_STEP_NEXT: begin
        if (restart_now) run_state = ST_END;
        else if (cur_step_q == STEP_END) run_state = ST_STORE;
        else if (step_enabled) run_state = ST_STEP_OWN;
      end
      ST_STEP_OWN: begin
        if (restart_now) run_state = ST_END;
        else if (engines_idle) run_state = ST_STEP_RUN;
      end
      ST_STEP_RUN: begin
        if (step_done) run_state = ST_STEP_RET;
        else if (abort_now) run_state = ST_STEP_CLEAN;
      end
      ST_STEP_CLEAN: begin
        if (step_done) run_state = ST_STEP_RET;
        else if (wd_expired) run_state = ST_KILL;
      end
      ST_STEP_RET: begin
        if (!run_back) run_state = ST_STEP_RET;
        else if (restart_now || run_reacq_end) run_state = ST_END;
        else if (run_borrow_end) run_state = ST_BRANCH;
        else if (run_more) run_state = (run_reacq || run_borrow) ? ST_STEP_OWN : ST_STEP_NEXT;
        else if (run_retry) run_state = ST_STEP_OWN;
        else run_state = run_reacq ? ST_END : ST_FAIL;
      end
      ST_KILL: begin
        if (run_killed) run_state = ST_DLY;
      end
      default: run_state = seq_state;
    endcase
  end

  // Run the steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_step_q <= PGW_STEP_IDLE;
      cur_rank_q <= 1'b0;
      regated_q <= 2'b00;
      attempt_q <= 4'd0;
      done_ok_q <= 1'b0;
      done_err_q <= PGW_ERR_NONE;
      seq_owner <= PGW_OWNER_SEQ;
      seq_step_start <= 1'b0;
      seq_step_id <= PGW_STEP_IDLE;
      seq_step_rank <= 1'b0;
      seq_step_abort <= 1'b0;
      seq_step_kill <= 1'b0;
    end else begin
      seq_step_start <= 1'b0;
      seq_step_kill  <= 1'b0;

      // Take a request of the sequencer
      if (run_clear) begin
        cur_rank_q <= 1'b0;
        attempt_q  <= 4'd0;
      end
      if (run_load) cur_step_q <= run_load_step;
      if (run_skip) cur_step_q <= cur_step_q + 1'b1;

      // Hand the engines over and start the step
      if (run_start) begin
        seq_owner <= step_owner;
        seq_step_start <= 1'b1;
        seq_step_id <= cur_step_q;
        seq_step_rank <= cur_rank_q;
      end

      // Abort the step, and kill it when its cleanup overruns
      if (run_done) begin
        done_ok_q  <= run_in_run && step_ok;
        done_err_q <= step_err;
      end
      if (run_abort) seq_step_abort <= 1'b1;
      if ((in_clean && step_done) || run_in_kill) seq_step_abort <= 1'b0;
      if (run_kill) seq_step_kill <= 1'b1;

      // Take the engines back and judge the attempt
      if (run_back || run_killed) seq_owner <= PGW_OWNER_SEQ;
      if (run_back) attempt_q <= 4'd0;
      if (run_more && !step_last_rank && !rank_again) cur_rank_q <= cur_rank_q + 1'b1;
      if (run_clear) regated_q <= 2'b00;
      if (regate_go) cur_step_q <= PGW_STEP_GATE;
      if (regate_back) begin
        cur_step_q <= PGW_STEP_REACQ;
        regated_q[cur_rank_q] <= 1'b1;
      end
      if (run_step_ok) begin
        cur_step_q <= cur_step_q + 1'b1;
        cur_rank_q <= 1'b0;
      end
      if (run_retry) attempt_q <= attempt_q + 1'b1;
    end
  end

  // Run the watchdog
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_on_q  <= 1'b0;
      wd_rem_q <= {PGW_TIME_W{1'b0}};
    end else begin
      if (wd_on_q && wd_rem_q != 0) wd_rem_q <= wd_rem_q - 1'b1;

      // Hold the step bound while the step waits for a switch or retries
      if (run_in_run && (cbt_sw_wait || cbt_retry)) wd_rem_q <= wdog_step;
      if (in_clean && cbt_sw_wait) wd_rem_q <= wdog_cleanup;

      // Load a bound
      if (wd_init) wd_rem_q <= wdog_init;
      if (wd_copy) wd_rem_q <= wdog_copy;
      if (wd_clean || run_abort) wd_rem_q <= wdog_cleanup;
      if (run_start) wd_rem_q <= wdog_step;
      if (wd_init || wd_clean || wd_copy || run_start) wd_on_q <= 1'b1;
      if (wd_off || run_done || run_kill) wd_on_q <= 1'b0;
    end
  end

  // Mark the steps of a new run
  reg [2*PGW_NUM_STEPS-1:0] status_init;
  integer s;

  always @* begin
    for (s = 0; s < PGW_NUM_STEPS; s = s + 1) begin
      status_init[2*s+:2] = stat_en[s] ? PGW_SST_NOT_RUN : PGW_SST_DISABLED;
    end
  end

  // Keep the step status and the retry count of the run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_retries <= 4'd0;
      seq_step_status <= {2 * PGW_NUM_STEPS{1'b0}};
    end else begin
      if (stat_clear) begin
        seq_retries <= 4'd0;
        seq_step_status <= status_init;
      end
      if ((run_in_run && cbt_retry) || run_retry) seq_retries <= retries_next;
      if (stat_init_ok) seq_step_status[2*PGW_STEP_DEVINIT+:2] <= PGW_SST_OK;
      if (stat_init_fail) seq_step_status[2*PGW_STEP_DEVINIT+:2] <= PGW_SST_FAILED;
      if (run_step_ok || run_borrow_end) seq_step_status[2*cur_step_q+:2] <= PGW_SST_OK;
      if (run_kill || run_failed) seq_step_status[2*stat_step+:2] <= PGW_SST_FAILED;
    end
  end

endmodule
