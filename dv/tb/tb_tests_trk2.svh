// Tracking step stops, borrow and saturation tests

localparam integer CH_STATE_STEP_LSB = 4;
localparam integer CH_STATE_BUSY_BIT = 8;
localparam integer CH_STATE_DONE_BIT = 9;
localparam integer CH_STATE_FAILED_BIT = 10;
localparam integer CH_STATE_ABORTED_BIT = 11;
localparam integer CH_STATE_TRAINED_LSB = 24;

// Poll a channel's running step until it shows, every few clocks
task automatic trk_wait_step(input integer c, input integer step, input integer every,
                             input integer timeout);
  /*verilator no_inline_task*/
  integer n;
  reg [31:0] v;
  n = 0;
  forever begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    if (v[CH_STATE_STEP_LSB+:4] == 4'(step)) break;
    repeat (every) @(posedge clk);
    n = n + every;
    if (n > timeout) begin
      fail($sformatf("ch%0d never ran step %0d (CH_STATE 0x%08h)", c, step, v));
      break;
    end
  end
  $display("trk: ch%0d in step %0d at cycle %0d", c, step, cyc);
endtask

// Stop the running step with a software abort or an init start, then follow with an
// APB read and an init start in the first clock after the stop
task automatic trk_stop_step(input integer c, input string how);
  /*verilator no_inline_task*/
  integer hold;
  reg [31:0] v;
  bit err;
  hold = $urandom_range(1, 40);
  if (how == "abort") begin
    reg_write(PGW_REG_ABORT, 32'(1 << c));
    $display("trk: ch%0d software abort at cycle %0d", c, cyc);
  end else begin
    mc_force_start[c] <= 1'b1;
    repeat (hold) @(posedge clk);
    mc_force_start[c] <= 1'b0;
    @(posedge clk);
    $display("trk: ch%0d init_start held %0d clocks, fell at cycle %0d", c, hold, cyc);
  end

  // Raise init_start and read CH_STATE right away
  mc_force_start[c] <= 1'b1;
  apb.read(ch_reg(c, PGW_REG_CH_STATE), v, err);
  if (err) fail("first-clock read of CH_STATE refused");
  check_eq($sformatf("ch%0d CH_STATE.OWN right after the stop", c), v[1:0], PGW_OWN_INIT);
  check_eq($sformatf("ch%0d CH_STATE.BUSY right after the stop", c), v[CH_STATE_BUSY_BIT], 1);
  hold = $urandom_range(1, 40);
  repeat (hold) @(posedge clk);
  mc_force_start[c] <= 1'b0;
  $display("trk: ch%0d init_start for %0d clocks after the stop, CH_STATE 0x%08h", c, hold, v);
endtask

// Check that a channel's last initialization passed at a set point
task automatic trk_check_passed(input integer c, input integer sp);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  $display("trk: ch%0d CH_STATE 0x%08h", c, v);
  check_eq($sformatf("ch%0d CH_STATE.DONE", c), v[CH_STATE_DONE_BIT], 1);
  check_eq($sformatf("ch%0d CH_STATE.FAILED", c), v[CH_STATE_FAILED_BIT], 0);
  check_eq($sformatf("ch%0d CH_STATE.ABORTED", c), v[CH_STATE_ABORTED_BIT], 0);
  check_eq($sformatf("ch%0d CH_STATE.TRAINED of set point %0d", c, sp),
           v[CH_STATE_TRAINED_LSB+sp], 1);
endtask

// Check a channel left with its devices in reset after a failed or refused initialization
task automatic trk_check_held(input integer c, input integer err, input integer step,
                              input string when);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  $display("trk: ch%0d %0s, CH_STATE 0x%08h, reset_n %b", c, when, v, phy_dfi_reset_n[c]);
  check_eq($sformatf("ch%0d CH_STATE.DONE %0s", c, when), v[CH_STATE_DONE_BIT], 1);
  check_eq($sformatf("ch%0d CH_STATE.FAILED %0s", c, when), v[CH_STATE_FAILED_BIT], 1);
  check_eq($sformatf("ch%0d CH_STATE.ERR %0s", c, when), v[19:16], err);
  check_eq($sformatf("ch%0d CH_STATE.FAIL_STEP %0s", c, when), v[23:20], step);
  check_eq($sformatf("ch%0d CH_STATE.TRAINED %0s", c, when), v[25:24], 0);
  check_eq($sformatf("ch%0d phy_dfi_reset_n %0s", c, when), phy_dfi_reset_n[c], 0);
endtask

// Recover every channel with a cold start that names set point 0 and then one that names
// set point 1. The retrain mark makes each of them train, so every channel reads a baseline.
task automatic trk_recover_cold();
  /*verilator no_inline_task*/
  $display("trk: recovery with a cold start that names set point 0 at cycle %0d", cyc);
  reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_COLD_START) |
                              (1 << PGW_CTRL_RETRAIN)));
  trk_init_all(0, INIT_TRAIN);
  $display("trk: recovery with a cold start that names set point 1 at cycle %0d", cyc);
  reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_COLD_START) |
                              (1 << PGW_CTRL_RETRAIN)));
  trk_init_all(1, INIT_TRAIN);
endtask

// Wait for a channel's init_complete to rise
task automatic trk_wait_complete(input integer c, input integer timeout);
  /*verilator no_inline_task*/
  integer n;
  n = 0;
  while (mc_dfi_init_complete[c] !== 1'b1 || mc_dfi_init_start[c] !== 1'b0) begin
    @(posedge clk);
    n = n + 1;
    if (n > timeout) begin
      fail($sformatf("ch%0d init_complete did not rise within %0d clocks", c, timeout));
      break;
    end
  end
endtask

// Baseline step killed after its watchdog and a cleanup timeout on every channel. The
// baseline is set point 0's, inside the change that a cold start naming set point 1 makes,
// so the fallback leaves the devices in reset and the run ends with the reset held code.
task automatic trk_kill_baseline(input integer target);
  /*verilator no_inline_task*/
  integer c;
  integer hold;
  reg [31:0] v;
  bit err;
  cfg_wdog[PGW_STEP_OSC] = $urandom_range(40, 200);
  cfg_wdog[PGW_STEP_CLEANUP] = $urandom_range(1, 4);
  $display("trk: WDOG[8] %0d and WDOG[9] %0d clocks", cfg_wdog[PGW_STEP_OSC],
           cfg_wdog[PGW_STEP_CLEANUP]);
  trk_cold_start_begin(1);
  trk_model_on = '0;
  trk_wait_step(target, PGW_STEP_OSC, 4, 2000000);
  check_eq($sformatf("ch%0d clock set point in its first baseline", target), clk_sp_cur, 0);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1)
    trk_check_held(c, PGW_ERR_RESET_HELD, PGW_STEP_OSC, "after the kill");

  // Start again in the first clock after the target's init_complete. The devices are held in
  // reset, so the request is a cold start naming set point 1 at its clock, a change through set
  // point 0 whose gather gives up while the other channels stay in MC.
  mc_force_start[target] <= 1'b1;
  apb.read(ch_reg(target, PGW_REG_CH_STATE), v, err);
  if (err) fail("first-clock read of CH_STATE refused");
  hold = $urandom_range(1, 40);
  repeat (hold) @(posedge clk);
  mc_force_start[target] <= 1'b0;
  $display("trk: ch%0d init_start for %0d clocks, CH_STATE 0x%08h", target, hold, v);
  @(posedge clk);
  trk_wait_complete(target, 2000000);
  trk_check_held(target, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, "after the refused start");

  // Restore the bounds and recover every channel
  cfg_wdog[PGW_STEP_OSC] = PGW_RST_WDOG;
  cfg_wdog[PGW_STEP_CLEANUP] = PGW_RST_WDOG;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_OSC), 32'(cfg_wdog[PGW_STEP_OSC]));
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(cfg_wdog[PGW_STEP_CLEANUP]));
  trk_model_on = '1;
  trk_recover_cold();
endtask

// Software abort, init_start or kill in the baseline step, or abort or init_start in the re-acquire
task automatic test_trk_stop();
  /*verilator no_inline_task*/
  integer c;
  integer target;
  integer into;
  string how;
  string step;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("stop=%s", how)) how = "abort";
  if (!$value$plusargs("step=%s", step)) step = "baseline";
  if (!$value$plusargs("ch=%d", target)) target = NUM_CH - 1;
  into = $urandom_range(0, 150);
  if (how != "kill")
    $display("trk: %0s in the %0s step of ch%0d, %0d clocks after the step shows", how, step,
             target, into);

  // Leave the stopped channel's initialization out of the reference model until it passes
  if (how == "kill") begin
    trk_kill_baseline(target);
  end else if (step == "baseline") begin
    // The first baseline is set point 0's, before the operating switch of the change to set
    // point 1. The stop leaves the devices in reset, so the start that follows it is a cold
    // start naming set point 1 at its clock, whose gather gives up once the change has ended
    // because the other channels stay in MC. The channel then recovers with cold starts.
    trk_cold_start_begin(1);
    trk_model_on[target] = 1'b0;
    trk_wait_step(target, PGW_STEP_OSC, 16, 2000000);
    check_eq($sformatf("ch%0d clock set point in its first baseline", target), clk_sp_cur, 0);
    repeat (into) @(posedge clk);
    trk_stop_step(target, how);
    wait_inits();
    trk_check_held(target, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, "after the stop");
    trk_model_on[target] = 1'b1;
    trk_recover_cold();
  end else begin
    trk_cold_start(1);
    mc_traffic_en = '1;
    for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
    trk_residual_on = '1;
    trk_run_us(40);
    trk_residual_on = '0;
    mc_traffic_en   = '0;
    trk_model_on[target] = 1'b0;
    trk_init_all_begin(1, INIT_RESTORE);
    trk_wait_step(target, PGW_STEP_REACQ, 4, 200000);
    repeat (into) @(posedge clk);
    trk_stop_step(target, how);
    wait_inits();
    trk_init_kind[target] = INIT_RESTORE;
  end
  if (how != "kill" && step != "baseline") begin
    trk_model_on[target] = 1'b1;
    trk_init_done(target);
  end
  trk_check_passed(target, 1);

  // Track after the stop with the residual target
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
  trk_residual_on = '1;
  trk_run_us(60);
  trk_require_windows(4);
  trk_report();
endtask

// A gate and sampler carried into the coarse field at set point 0, then borrowed back
task automatic test_trk_borrow();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer y;
  integer us;
  integer carried;
  integer borrowed;
  reg [MAX_CH*MAX_RANK*PGW_BYTES-1:0] was_carried;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("run_us=%d", us)) us = 800;

  // Let the baseline search reach the edges past fine tap 127 from the default code
  trk_bound = 96;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) trk_cmd(c, r, y, TRK_CMD_EDGE, 128.5 + real'(y));
  trk_apply();
  trk_cold_start(0);
  was_carried = '0;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1)
        if (phy_coarse(c, r, y) > 0) was_carried[(c*MAX_RANK+r)*PGW_BYTES+y] = 1'b1;
  $display("trk: %0d bytes in the coarse field after the baseline, taps per CK %0d",
           $countones(was_carried), taps_per_ck(0));
  if ($countones(was_carried) != NUM_CH * NUM_RANK * PGW_BYTES)
    fail("not every byte carried into the coarse field in the baseline");

  // Drift down past the carry point until the fine codes borrow
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, -DRIFT_MAX);
  trk_residual_on = '1;
  trk_run_us(us);
  borrowed = 0;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1)
        if (was_carried[(c*MAX_RANK+r)*PGW_BYTES+y] && phy_coarse(c, r, y) == 0)
          borrowed = borrowed + 1;
  $display("trk: %0d bytes borrowed back from the coarse field", borrowed);
  if (borrowed != NUM_CH * NUM_RANK * PGW_BYTES) fail("not every byte borrowed below fine tap 0");
  trk_require_windows(us / 10);
  trk_report();
endtask

// A gate and sampler driven below combined tap 0, held there with CH_TRK.SAT
task automatic test_trk_edge_sat();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer y;
  integer at_zero;
  config_defaults();
  trk_config_defaults();

  // Start the edges a few taps above 0, within reach of the baseline search
  trk_bound = 80;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) trk_cmd(c, r, y, TRK_CMD_EDGE, 5.5 + real'(y));
  trk_apply();
  trk_cold_start(1);
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, -DRIFT_MAX);
  trk_run_us(240);

  // Every sampler must sit at combined tap 0, as in the reference model
  at_zero = 0;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) if (sampler_position(c, r, y) == 0) at_zero = at_zero + 1;
  $display("trk: %0d of %0d samplers at combined tap 0", at_zero, NUM_CH * NUM_RANK * PGW_BYTES);
  if (at_zero != NUM_CH * NUM_RANK * PGW_BYTES) fail("not every sampler held at combined tap 0");
  if (trk_expect_sat != {NUM_CH{1'b1}}) fail("the reference model saw no saturated move");
  trk_report();
endtask

// A stay at set point 0 long enough for set point 1's read DQS edges to move past
// TRK_CTRL.DIST, so that the restore back at set point 1 retrains the read gates
task automatic test_trk_regate();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer y;
  integer stay;
  integer restored_us;
  integer moved;
  integer moved_min;
  integer moved_max;
  integer left_pos[MAX_CH][MAX_RANK][PGW_BYTES];
  integer l;
  integer count[MAX_RANK];
  integer seen[MAX_RANK];
  integer slot[64];
  integer base0[MAX_CH][MAX_RANK];
  realtime left_at;
  reg [31:0] v;
  reg [31:0] irq;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("stay_us=%d", stay)) stay = 320;
  trk_two_sp_eyes = 1'b1;
  trk_cold_start_begin(1);

  // Take the set point 0 baselines, which the cold start reads before its first switch
  repeat (4) @(posedge clk);
  while (clk_sp_req !== 1'b1 && mc_init_busy != '0) @(negedge clk);
  if (clk_sp_req !== 1'b1) fail("cold start to set point 1 requested no switch");
  trk_drain_events();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    trk_counts(c, count, seen);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (seen[r] != 3)
        trk_model_fail($sformatf("ch%0d rank%0d: no set point 0 baseline read in the cold start",
                                 c, r));
      base0[c][r] = count[r];
    end
    trk_pending[c].delete();
  end
  wait_inits();

  // Take the stored set point 0 write codes with those baselines into the model
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      read_results_set(c, r, 0, slot);
      check_eq($sformatf("ch%0d rank%0d set point 0 valid mark after the cold start", c, r),
               slot[PGW_SLOT_VALID], PGW_SLOT_VALID_MARK);
      for (l = 0; l < PGW_LANES; l = l + 1)
        trk_trained[c][0][r][l] = slot[PGW_SLOT_WDQ+l] & ((1 << PGW_TAP_W) - 1);
      trk_baseline[c][0][r] = base0[c][r];
    end
    trk_has_baseline[c][0] = 1;
  end
  trk_gate_check_on = '1;

  // Track at set point 1 while drifting
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
  trk_residual_on = '1;
  trk_run_us(50);

  // Leave for set point 0 and note where set point 1's samplers were left
  trk_residual_on = '0;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) left_pos[c][r][y] = sampler_position(c, r, y);
  $display("trk: to set point 0 for %0d us", stay);
  left_at = $realtime;
  trk_init_all(0, INIT_RESTORE);
  restored_us = integer'(($realtime - left_at) / 1000.0);
  $display("trk: set point 0 restored after %0d us of the stay", restored_us);
  if (restored_us < stay) trk_run_us(stay - restored_us);

  // Come back and judge the move from the device model's edges against DIST and BOUND
  $display("trk: back to set point 1");
  trk_init_all_begin(1, INIT_RESTORE);
  trk_residual_on = '1;
  moved_min = 1 << 20;
  moved_max = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (y = 0; y < PGW_BYTES; y = y + 1) begin
        moved = integer'($floor(tb_pkg::dev_get(c, r).rdqs_edge(y) + 0.5)) - left_pos[c][r][y];
        if (moved < 0) moved = -moved;
        if (moved < moved_min) moved_min = moved;
        if (moved > moved_max) moved_max = moved;
      end
    end
  end
  $display("trk: read DQS edges moved %0d to %0d taps while away, distance %0d, bound %0d",
           moved_min, moved_max, trk_dist, trk_bound);
  if (moved_min <= trk_dist + 2) fail("the stay was too short to move every edge past the distance");
  if (moved_min > trk_bound + 2) trk_expect_bound = '1;
  else if (moved_max >= trk_bound - 2)
    fail("the edges moved too close to the bound to tell whether the re-acquire reaches it");
  wait_inits();

  // The gates were retrained in the restore, so no retrain is left asked for
  trk_expect_retrain = '0;
  reg_read(PGW_REG_IRQ_STATUS, irq);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    check_eq($sformatf("ch%0d retrain interrupt after the restore", c),
             irq[PGW_IRQ_RETRAIN_LSB+c], 0);
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE.FAILED after the restore", c), v[CH_STATE_FAILED_BIT], 0);
  end
  trk_gate_check_on = '0;
  $display("trk: %0d gates or samplers off the read DQS edge at init_complete", trk_gate_misses);
  trk_run_us(100);
  trk_report();
endtask

// Run a test of this file by name, known low when the name is not one
task automatic run_trk2_test(input string name, output bit known);
  /*verilator no_inline_task*/
  known = 1'b1;
  case (name)
    "trk_stop": test_trk_stop();
    "trk_borrow": test_trk_borrow();
    "trk_edge_sat": test_trk_edge_sat();
    "trk_regate": test_trk_regate();
    default: known = 1'b0;
  endcase
endtask
