// Step time bound checks

module pgw_step_bound_chk (
    input wire clk,
    input wire rst_n,
    input wire [11*24-1:0] csr_wdog,
    input wire [4:0] seq_state,
    input wire seq_step_start,
    input wire [3:0] seq_step_id,
    input wire seq_step_kill,
    input wire step_done,
    input wire cbt_retry,
    input wire cbt_sw_wait
);

  localparam integer TIME_W = 24;
  localparam integer CLEANUP_I = 9;
  localparam integer COPY_I = 10;
  localparam [4:0] ST_COLD = 5'd21;
  localparam [4:0] ST_ZERO_WAIT = 5'd25;
  localparam [4:0] ST_FSP_VREF = 5'd26;
  localparam [3:0] STEP_OSC = 4'd8;
  localparam [3:0] STEP_REACQ = 4'd11;

  // Pick the bound of the started step
  // The re-acquire runs under the oscillator baseline's bound.
  wire [3:0] bound_id = (seq_step_id == STEP_REACQ) ? STEP_OSC : seq_step_id;
  wire [TIME_W+1:0] start_bound = csr_wdog[bound_id*TIME_W+:TIME_W] + csr_wdog[CLEANUP_I*TIME_W+:TIME_W];

  // Count the clocks since the start, the last barrier release or the last retry
  reg running;
  reg [TIME_W+1:0] since;
  reg [TIME_W+1:0] bound;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      since   <= '0;
      bound   <= '0;
    end else if (seq_step_start) begin
      running <= 1'b1;
      since   <= '0;
      bound   <= start_bound;
    end else if (running) begin
      if (step_done || seq_step_kill) running <= 1'b0;
      since <= (cbt_sw_wait || cbt_retry) ? '0 : since + 1'b1;
    end
  end

  // End every step within its own bound plus the cleanup bound
  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> since <= bound)
  else
    $error(
        "pgw_step_bound_chk: step %0d ran %0d clocks past its last restart, bound %0d",
        seq_step_id,
        since,
        bound
    );

  // Time each part of the FSP copy step
  wire [TIME_W-1:0] copy_wdog = csr_wdog[COPY_I*TIME_W+:TIME_W];
  wire [TIME_W+1:0] copy_bound = copy_wdog + csr_wdog[CLEANUP_I*TIME_W+:TIME_W];
  wire copy_part = (seq_state == ST_ZERO_WAIT) || (seq_state == ST_FSP_VREF);
  reg [4:0] copy_state_q;
  reg [TIME_W+1:0] copy_since;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_state_q <= 5'd0;
      copy_since <= '0;
    end else begin
      copy_state_q <= seq_state;
      copy_since <= copy_part ? copy_since + 1'b1 : '0;
    end
  end

  // End the copy write within its own bound plus the cleanup bound
  a_copy_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state == ST_FSP_VREF |-> copy_since <= copy_bound)
  else
    $error("pgw_step_bound_chk: FSP copy write ran %0d clocks, bound %0d", copy_since, copy_bound);

  // Go on to the device initialization only from a wait for set point 0 within its bound
  // The wait ends only at the set point 0 clock, so a stopped wait shows as a failed run instead.
  a_copy_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_state_q == ST_ZERO_WAIT && seq_state == ST_COLD |-> $past(copy_since) < copy_wdog + 2)
  else
    $error(
        "pgw_step_bound_chk: wait for set point 0 ran %0d clocks and went on, bound %0d",
        $past(copy_since) + 1,
        copy_wdog
    );

  // Stop the count only at a barrier of a borrowed-clock step
  a_step_wait_cbt :
  assert property (@(posedge clk) disable iff (!rst_n) running && cbt_sw_wait |-> seq_step_id == 4'd1);

  c_step_barrier_wait :
  cover property (@(posedge clk) disable iff (!rst_n) running && $fell(cbt_sw_wait));

  c_step_kill :
  cover property (@(posedge clk) disable iff (!rst_n) running && seq_step_kill);

endmodule

bind pgw_seq_run pgw_step_bound_chk u_step_bound_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_wdog(csr_wdog),
    .seq_state(seq_state),
    .seq_step_start(seq_step_start),
    .seq_step_id(seq_step_id),
    .seq_step_kill(seq_step_kill),
    .step_done(step_done),
    .cbt_retry(cbt_retry),
    .cbt_sw_wait(cbt_sw_wait)
);
