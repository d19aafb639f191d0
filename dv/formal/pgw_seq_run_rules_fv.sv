// Step runner input rules

module pgw_seq_run_rules_fv (
    clk,
    rst_n,
    seq_state,
    run_state,
    run_stop,
    run_clear,
    run_load,
    run_load_step,
    run_reacq,
    wd_init,
    wd_clean,
    wd_copy,
    wd_off,
    csr_wdog,
    rule_reset,
    rule_follow,
    rule_entry,
    rule_quiet,
    rule_reacq,
    rule_wdog
);

  `include "pgw_defs.vh"
  `include "pgw_seq_states.vh"

  input wire clk;
  input wire rst_n;
  input wire [ST_W-1:0] seq_state;
  input wire [ST_W-1:0] run_state;
  input wire run_stop;
  input wire run_clear;
  input wire run_load;
  input wire [PGW_STEP_W-1:0] run_load_step;
  input wire run_reacq;
  input wire wd_init;
  input wire wd_clean;
  input wire wd_copy;
  input wire wd_off;
  input wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;
  output wire rule_reset;
  output wire rule_follow;
  output wire rule_entry;
  output wire rule_quiet;
  output wire rule_reacq;
  output wire rule_wdog;

  localparam [PGW_STEP_W-1:0] STEP_WLVL = PGW_STEP_CBT + 1'b1;

  function automatic in_step(input [ST_W-1:0] state);
    in_step = (state == ST_STEP_NEXT) || (state == ST_STEP_OWN) || (state == ST_STEP_RUN) ||
        (state == ST_STEP_CLEAN) || (state == ST_STEP_RET) || (state == ST_KILL);
  endfunction

  // Hold the previous clock
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg [ST_W-1:0] past_state;
  reg [ST_W-1:0] past_run_state;
  reg past_stop;
  reg past_clear;
  reg past_load;
  reg [PGW_STEP_W-1:0] past_load_step;
  reg past_reacq;
  reg [PGW_NUM_WDOG*PGW_TIME_W-1:0] past_wdog;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    past_state <= seq_state;
    past_run_state <= run_state;
    past_stop <= run_stop;
    past_clear <= run_clear;
    past_load <= run_load;
    past_load_step <= run_load_step;
    past_reacq <= run_reacq;
    past_wdog <= csr_wdog;
  end

  wire checked = past_valid && rst_n;
  wire was_step = past_rst_n && in_step(past_state);
  wire now_step = in_step(seq_state);

  // Idle in reset
  assign rule_reset = rst_n || (seq_state == ST_IDLE);

  // Follow the runner inside the step states, or leave for ST_FAIL on a stop
  assign rule_follow = !checked || !was_step || (seq_state == past_run_state) ||
      (past_stop && (seq_state == ST_FAIL));

  // Enter only ST_STEP_NEXT or ST_STEP_OWN, with a clear and a load that names a step
  wire entry_next = (seq_state == ST_STEP_NEXT) &&
      ((past_load_step == PGW_STEP_CBT) || (past_load_step == STEP_WLVL));
  wire entry_own = (seq_state == ST_STEP_OWN) &&
      ((past_load_step == PGW_STEP_CBT) || (past_load_step == PGW_STEP_REACQ));
  assign rule_entry = !checked || was_step || !now_step ||
      (past_rst_n && past_clear && past_load && (entry_next || entry_own));

  // Keep the loads and the watchdog controls quiet inside the step states
  assign rule_quiet = !rst_n || !now_step || !(run_clear || run_load || wd_init || wd_clean || wd_copy || wd_off);

  // Mark the re-acquire exactly from its load, and drop the mark only from ST_IDLE
  assign rule_reacq = !checked || !past_rst_n ||
      (past_load ? (run_reacq == (past_load_step == PGW_STEP_REACQ)) :
       ((run_reacq == past_reacq) || (!run_reacq && (past_state == ST_IDLE))));

  // Hold the watchdog bounds through the step states
  assign rule_wdog = !checked || !was_step || !now_step || (csr_wdog == past_wdog);

endmodule
