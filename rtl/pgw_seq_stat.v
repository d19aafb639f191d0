// Sequencer run status

module pgw_seq_stat (
    clk,
    rst_n,
    seq_state,
    seq_why,
    stat_busy,
    stat_start,
    stat_start_sp,
    stat_untrained,
    stat_init_fail,
    stat_run_fail,
    stat_pre_op,
    stat_hold,
    stat_held,
    stat_chg,
    stat_store_write,
    stat_store_stop,
    stat_copy_fail,
    stat_copy_soft,
    restart_stop,
    restart_now,
    end_now,
    engines_idle,
    run_failed,
    run_kill,
    run_soft,
    run_err,
    run_stat_step,
    clk_sp,
    clk_fail,
    seq_init_done,
    seq_done,
    seq_failed,
    seq_aborted,
    seq_err,
    seq_fail_step,
    seq_sp,
    seq_time,
    seq_evt_done,
    seq_evt_fail
);

  `include "pgw_defs.vh"
  `include "pgw_seq_states.vh"

  input wire clk;
  input wire rst_n;

  // Sequencer state
  input wire [ST_W-1:0] seq_state;
  input wire [WHY_W-1:0] seq_why;
  input wire stat_busy;
  input wire stat_start;
  input wire stat_start_sp;
  input wire stat_untrained;
  input wire stat_init_fail;
  input wire stat_run_fail;
  input wire stat_pre_op;
  input wire stat_hold;
  input wire stat_held;
  input wire stat_chg;
  input wire stat_store_write;
  input wire stat_store_stop;
  input wire stat_copy_fail;
  input wire stat_copy_soft;
  input wire restart_stop;
  input wire restart_now;
  input wire end_now;
  input wire engines_idle;

  // Step runner
  input wire run_failed;
  input wire run_kill;
  input wire run_soft;
  input wire [PGW_ERR_W-1:0] run_err;
  input wire [PGW_STEP_W-1:0] run_stat_step;

  // Set-point coordinator
  input wire clk_sp;
  input wire clk_fail;

  // Status
  output reg seq_init_done;
  output reg seq_done;
  output reg seq_failed;
  output reg seq_aborted;
  output reg [PGW_ERR_W-1:0] seq_err;
  output reg [PGW_STEP_W-1:0] seq_fail_step;
  output reg seq_sp;
  output reg [31:0] seq_time;
  output reg seq_evt_done;
  output reg seq_evt_fail;

  reg clk_err_q;

  // Find the failure of this clock
  // A restart before the operating switch overrides the state's own action
  wire act = !restart_stop;
  wire in_steps = (seq_state == ST_STEP_NEXT) || (seq_state == ST_STEP_OWN) ||
      (seq_state == ST_STEP_RUN) || (seq_state == ST_STEP_CLEAN) || (seq_state == ST_STEP_RET) ||
      (seq_state == ST_KILL);
  wire start = act && stat_start;
  wire fail_untrained = start && stat_untrained;
  wire fail_join = act && (seq_state == ST_JOIN) && !restart_now && clk_fail;
  wire fail_init = act && stat_init_fail;
  wire fail_held = act && (seq_state == ST_BRANCH) && !restart_now && !stat_pre_op && stat_held;
  wire fail_step = act && in_steps && (run_failed || run_kill);
  wire stop_restore = act && (seq_state == ST_STORE_DRAIN) && engines_idle && !stat_store_write &&
      stat_store_stop;
  wire fail_restore = stop_restore && !stat_run_fail;
  wire fail_copy = act && stat_copy_fail;
  wire fail = fail_untrained || fail_join || fail_init || fail_held || fail_step || fail_restore ||
      fail_copy;

  // Mark a channel held in reset
  wire hold_fallback = act && (seq_state == ST_FALLBACK) && (stat_chg || clk_sp);
  wire hold_fail = act && stat_hold;

  // Choose the error code and the failing step
  wire err_we = fail || hold_fallback || hold_fail;
  wire [PGW_ERR_W-1:0] err = fail_untrained ? PGW_ERR_UNTRAINED :
      (fail_join ? PGW_ERR_CLOCK :
      (fail_init ? ((seq_why == WHY_SOFT) ? PGW_ERR_ABORTED : PGW_ERR_WATCHDOG) :
      (fail_copy ? (stat_copy_soft ? PGW_ERR_ABORTED : PGW_ERR_WATCHDOG) :
      (fail_step ? (run_kill ? PGW_ERR_CLEANUP_TIMEOUT : run_err) :
      ((fail_restore && !hold_fail) ? (run_soft ? PGW_ERR_ABORTED : PGW_ERR_WATCHDOG) :
      PGW_ERR_RESET_HELD)))));
  // A channel held in reset names the switch only when nothing failed before
  wire step_we = fail_untrained || fail_join || fail_init || (fail_held && !stat_run_fail) ||
      fail_step || fail_restore || fail_copy;
  wire [PGW_STEP_W-1:0] step = fail_init ? PGW_STEP_DEVINIT : (fail_copy ? PGW_STEP_COPY :
      (fail_step ? run_stat_step : (fail_restore ? PGW_STEP_RESTORE : PGW_STEP_CLK_WAIT)));
  // Mark a restore stopped by an abort as aborted, also after a failed training
  wire abort_we = fail_init || fail_step || fail_copy || (stop_restore && run_soft);
  wire abort = fail_init ? (seq_why == WHY_SOFT) : (fail_copy ? stat_copy_soft : run_soft);
  wire finish = act && (seq_state == ST_END) && end_now && !restart_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_err_q <= 1'b0;
      seq_init_done <= 1'b0;
      seq_done <= 1'b0;
      seq_failed <= 1'b0;
      seq_aborted <= 1'b0;
      seq_err <= PGW_ERR_NONE;
      seq_fail_step <= PGW_STEP_DEVINIT;
      seq_sp <= 1'b0;
      seq_time <= 32'd0;
      seq_evt_done <= 1'b0;
      seq_evt_fail <= 1'b0;
    end else begin
      // Clear the one-clock pulses
      seq_init_done <= 1'b0;
      seq_evt_done <= 1'b0;
      seq_evt_fail <= 1'b0;

      // Remember a switch that overran its bound, and run the run timer
      if (stat_busy && clk_fail && seq_state != ST_JOIN) clk_err_q <= 1'b1;
      if (stat_busy) seq_time <= seq_time + 1'b1;

      // Clear the status of the last run
      if (start) begin
        clk_err_q <= 1'b0;
        seq_time <= 32'd1;
        seq_sp <= stat_start_sp;
        seq_done <= 1'b0;
        seq_failed <= 1'b0;
        seq_aborted <= 1'b0;
        seq_err <= PGW_ERR_NONE;
        seq_fail_step <= PGW_STEP_DEVINIT;
      end

      // Record a failure or a new error code
      if (fail) seq_failed <= 1'b1;
      if (abort_we) seq_aborted <= abort;
      if (err_we) seq_err <= err;
      if (step_we) seq_fail_step <= step;

      // Complete the run, failed if a switch overran its bound
      if (finish) begin
        seq_init_done <= 1'b1;
        seq_done <= 1'b1;
        seq_evt_done <= !stat_run_fail && !clk_err_q;
        seq_evt_fail <= stat_run_fail || clk_err_q;
        if (clk_err_q) begin
          seq_failed <= 1'b1;
          seq_err <= PGW_ERR_CLOCK;
          if (!stat_run_fail) seq_fail_step <= PGW_STEP_CLK_WAIT;
        end
      end
    end
  end

endmodule
