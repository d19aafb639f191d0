// Step time tracker

module pgw_step_time_fv (
    clk,
    rst_n,
    csr_wdog,
    seq_step_start,
    seq_step_id,
    seq_step_abort,
    seq_step_kill,
    step_done,
    cbt_retry,
    cbt_sw_wait,
    ok_named,
    ok_bound,
    ok_clean
);

  parameter integer COUNT_W = 26;

  `include "pgw_defs.vh"

  localparam integer TIME_W = PGW_TIME_W;
  localparam integer BOUND_W = TIME_W + 2;

  input wire clk;
  input wire rst_n;
  input wire [PGW_NUM_WDOG*TIME_W-1:0] csr_wdog;
  input wire seq_step_start;
  input wire [PGW_STEP_W-1:0] seq_step_id;
  input wire seq_step_abort;
  input wire seq_step_kill;
  input wire step_done;
  input wire cbt_retry;
  input wire cbt_sw_wait;
  output wire ok_named;
  output wire ok_bound;
  output wire ok_clean;

  // Pick the bound of the started step as pgw_step_bound_chk does
  wire [3:0] bound_id = (seq_step_id == PGW_STEP_REACQ) ? PGW_STEP_OSC : seq_step_id;
  wire [16*TIME_W-1:0] wdog_wide = {{((16 - PGW_NUM_WDOG) * TIME_W) {1'b0}}, csr_wdog};
  wire [TIME_W-1:0] wdog_cleanup = csr_wdog[PGW_STEP_CLEANUP*TIME_W+:TIME_W];
  wire [BOUND_W-1:0] start_bound = wdog_wide[bound_id*TIME_W+:TIME_W] + wdog_cleanup;

  // Count the clocks since the last restart and since the abort
  // The counts stop at their top value, which lies above every bound that the proof allows.
  reg running;
  reg cleaning;
  reg past_abort;
  reg [COUNT_W-1:0] since;
  reg [COUNT_W-1:0] clean_since;
  reg [BOUND_W-1:0] bound;

  always @(posedge clk) begin
    past_abort <= seq_step_abort;
    if (!rst_n) begin
      running <= 1'b0;
      cleaning <= 1'b0;
      since <= '0;
      clean_since <= '0;
      bound <= '0;
    end else if (seq_step_start) begin
      // A done in the start clock already ends the step in the runner
      running <= !step_done;
      cleaning <= 1'b0;
      since <= '0;
      clean_since <= '0;
      bound <= start_bound;
    end else if (running) begin
      if (step_done || seq_step_kill) begin
        running  <= 1'b0;
        cleaning <= 1'b0;
      end else if (seq_step_abort && !past_abort) begin
        cleaning <= 1'b1;
      end
      if (cbt_sw_wait || cbt_retry) since <= '0;
      else if (since != '1) since <= since + 1'b1;
      if ((seq_step_abort && !past_abort) || cbt_sw_wait) clean_since <= '0;
      else if (clean_since != '1) clean_since <= clean_since + 1'b1;
    end
  end

  assign ok_named = !seq_step_start || (seq_step_id >= PGW_STEP_CBT) && (seq_step_id <= PGW_STEP_OSC) ||
      (seq_step_id == PGW_STEP_REACQ);
  assign ok_bound = !running || (since <= bound);
  assign ok_clean = !cleaning || (clean_since <= wdog_cleanup);

endmodule
