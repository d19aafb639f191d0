// Refresh tests of warm runs

localparam integer REF_TBL_POSTPONE = 'hB0;
localparam integer REF_TBL_PULLIN = 'hB3;

// Device refresh check

// Arm the device model's check at the fall of init_start that hands a warm start over and end it
// at init_complete. A restart hands nothing over, so the devices' refresh state carries across it.
bit ref_dev_on = 1'b0;
reg [NUM_CH-1:0] ref_start_prev = '0;
reg [NUM_CH-1:0] ref_complete_prev = '0;
reg [NUM_CH-1:0] ref_run_open = '0;
reg [NUM_CH-1:0] ref_restart = '0;
integer ref_reset_falls[MAX_CH] = '{default: 0};
reg [NUM_CH-1:0] ref_reset_prev = '1;

always @(negedge clk) begin : ref_dev_watch
  integer c;
  integer r;
  tb_dq_pkg::tb_dq_state state;
  if (!rst_n) begin
    ref_run_open = '0;
    ref_restart = '0;
  end else begin
    for (c = 0; c < NUM_CH; c = c + 1) begin

      // Take a rise before the run has completed as a restart
      if (ref_start_prev[c] !== 1'b1 && mc_dfi_init_start[c] === 1'b1)
        ref_restart[c] = ref_run_open[c] && mc_dfi_init_complete[c] !== 1'b1;

      // End the run at init_complete, also in a pulse whose rise then was no restart
      if (ref_complete_prev[c] !== 1'b1 && mc_dfi_init_complete[c] === 1'b1) begin
        if (ref_dev_on) begin
          for (r = 0; r < NUM_RANK; r = r + 1) begin
            $display("ref: ch%0d rank%0d device model at init_complete: %0d REFab, at most %0.2f owed by exact clocks",
                     c, r, tb_dq_pkg::dq_get(c, r).ref_count, tb_dq_pkg::dq_get(c, r).ref_owed_max);
            tb_dq_pkg::dq_get(c, r).ref_end(tb_pkg::dev_get(c, r).cycle);
          end
        end
        ref_run_open[c] = 1'b0;
        ref_restart[c] = 1'b0;
      end

      // Arm at a hand-over. At a restart's fall keep an armed rank, and arm a rank that a cold
      // run has brought out of reset, because the block counts for it from this fall.
      if (ref_start_prev[c] === 1'b1 && mc_dfi_init_start[c] !== 1'b1) begin
        for (r = 0; r < NUM_RANK && ref_dev_on; r = r + 1) begin
          state = tb_dq_pkg::dq_get(c, r);
          if (!ref_restart[c]) begin
            state.ref_arm(0.0, tb_pkg::dev_get(c, r).cycle);
            state.ref_limit_check = 1'b1;
          end else if (state.ref_armed) begin
            $display("ref: ch%0d rank%0d device model carries %0.2f owed, %0d/4 tREFI across the restart",
                     c, r, state.ref_owed, state.ref_quarters);
          end else if (phy_dfi_reset_n[c] === 1'b1) begin
            $display("ref: ch%0d rank%0d device model armed at the restart's fall", c, r);
            state.ref_arm(0.0, tb_pkg::dev_get(c, r).cycle);
            state.ref_limit_check = 1'b1;
          end
        end
        if (!ref_restart[c]) ref_run_open[c] = 1'b1;
        ref_restart[c] = 1'b0;
      end

      // Count the device resets
      if (ref_dev_on && ref_reset_prev[c] === 1'b1 && phy_dfi_reset_n[c] === 1'b0) begin
        ref_reset_falls[c] = ref_reset_falls[c] + 1;
        $display("ref: ch%0d device reset at cycle %0d", c, cyc);
      end
    end
  end
  ref_start_prev = mc_dfi_init_start;
  ref_complete_prev = mc_dfi_init_complete;
  ref_reset_prev = phy_dfi_reset_n;
end

// Setup

// Set every device's MR4 refresh rate (+rate, 4x by default), the postponement limit
// (+postpone) and the pull-in limit (+pullin)
task automatic ref_set_rate();
  /*verilator no_inline_task*/
  integer c;
  integer rate;
  integer limit;
  integer pullin;
  if (!$value$plusargs("rate=%d", rate)) rate = 5;
  limit = table_entry(REF_TBL_POSTPONE) & 'hF;
  pullin = table_entry(REF_TBL_PULLIN) & 'hF;
  if ($value$plusargs("postpone=%d", limit)) tb_pkg::tbl[REF_TBL_POSTPONE] = limit;
  if ($value$plusargs("pullin=%d", pullin)) tb_pkg::tbl[REF_TBL_PULLIN] = pullin;
  for (c = 0; c < NUM_CH; c = c + 1) set_ref_rate_all(c, rate);
  reg_write(PGW_REG_TABLE_BASE + 16'(4 * REF_TBL_POSTPONE), 32'(limit));
  reg_write(PGW_REG_TABLE_BASE + 16'(4 * REF_TBL_PULLIN), 32'(pullin));
  set_table_valid();
  $display("ref: MR4 refresh rate %0d (%0dx nominal), postponement limit %0d, pull-in limit %0d",
           rate, (rate >= 5) ? 4 : (rate == 4) ? 2 : 1, limit, pullin);
endtask

// Check that the owed checker is on and return its count of judged warm runs
task automatic ref_warm_runs(output integer runs);
  /*verilator no_inline_task*/
  if (!dut.u_owed_chk.enabled) fail("the owed checker is off, run the row with +owed_chk");
  runs = dut.u_owed_chk.warm_runs;
endtask

// Restore a step's bound to its reset value
task automatic ref_wdog_default(input integer step);
  /*verilator no_inline_task*/
  cfg_wdog[step] = PGW_RST_WDOG;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * step), PGW_RST_WDOG);
endtask

// Read the shortest CH_TIME of the channels
task automatic ref_shortest_time(output integer shortest);
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] v;
  shortest = 32'h7FFF_FFFF;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
    if (integer'(v) < shortest) shortest = integer'(v);
  end
endtask

// Check every channel's error code after a warm run
task automatic ref_check_error(input integer err, input string when);
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] v;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("ref: ch%0d CH_STATE 0x%08h %0s", c, v, when);
    check_eq($sformatf("ch%0d error code %0s", c, when), (v >> 16) & 'hF, err);
  end
endtask

// Tests

// Train both set points cold, then change to set point 0 and back to 1 as warm restores at the
// chosen refresh rate and postponement limit
task automatic test_ref_sp_change();
  /*verilator no_inline_task*/
  integer runs_before;
  integer runs_after;
  config_random();
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  ref_set_rate();
  ref_dev_on = 1'b1;

  // Change to set point 0
  ref_warm_runs(runs_before);
  $display("ref_sp_change: warm change to set point 0");
  clk_change(0, 0);
  clk_check_restored(0, "after the change to set point 0");
  ref_warm_runs(runs_after);
  check_eq("warm runs judged in the change to set point 0", runs_after - runs_before, NUM_CH);

  // Change back to set point 1
  ref_warm_runs(runs_before);
  $display("ref_sp_change: warm change to set point 1");
  clk_change(1, 0);
  clk_check_restored(1, "after the change to set point 1");
  ref_warm_runs(runs_after);
  check_eq("warm runs judged in the change to set point 1", runs_after - runs_before, NUM_CH);
  ref_dev_on = 1'b0;
endtask

// Stop the restore of a warm change to set point +sp with its bound, after the switch from the
// other set point, and check that every channel still hands its ranks back with nothing owed. At
// set point 1 the stopped restore holds the devices in reset.
task automatic test_ref_stopped();
  /*verilator no_inline_task*/
  integer c;
  integer sp;
  integer runs_before;
  integer runs_after;
  integer restore_time[2];
  config_random();
  if (!$value$plusargs("sp=%d", sp)) sp = 1;
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  ref_set_rate();
  ref_dev_on = 1'b1;

  // Time a restore at each clock with no change
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(1);
  wait_inits();
  ref_shortest_time(restore_time[1]);
  clk_change(0, 0);
  clk_check_restored(0, "after the change to set point 0");
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(0);
  wait_inits();
  ref_shortest_time(restore_time[0]);
  $display("ref_stopped: restores of %0d clocks at set point 0 and %0d at set point 1",
           restore_time[0], restore_time[1]);

  // Start from the other clock
  if (sp == 0) begin
    clk_change(1, 0);
    clk_check_restored(1, "after the change to set point 1");
  end

  // Change to the set point with a third of its restore time as the bound
  cfg_wdog[PGW_STEP_CLEANUP] = (restore_time[sp] / 3 > 0) ? restore_time[sp] / 3 : 1;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(cfg_wdog[PGW_STEP_CLEANUP]));
  $display("ref_stopped: change to set point %0d with the restore stopped by WDOG[9] %0d", sp,
           cfg_wdog[PGW_STEP_CLEANUP]);
  ref_warm_runs(runs_before);
  for (c = 0; c < MAX_CH; c = c + 1) ref_reset_falls[c] = 0;
  clk_change(sp, 0);
  ref_check_error((sp == 1) ? PGW_ERR_RESET_HELD : PGW_ERR_WATCHDOG, "after the stopped restore");
  ref_warm_runs(runs_after);
  check_eq("warm runs judged in the stopped restore", runs_after - runs_before, NUM_CH);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (sp == 1) stop_check_held(c, 1, PGW_STEP_RESTORE, 1'b0, "after the stopped restore");
    else
      check_eq($sformatf("ch%0d phy_dfi_reset_n after the stopped restore", c), phy_dfi_reset_n[c],
               1);
    check_eq($sformatf("ch%0d device resets in the stopped restore", c), ref_reset_falls[c], sp);
  end
  ref_wdog_default(PGW_STEP_CLEANUP);
  ref_dev_on = 1'b0;
endtask

// Retrain set point 0 warm with a step bound that expires in command bus training and a cleanup
// bound shorter than any cleanup, so the run ends in the device-reset fallback
task automatic test_ref_fallback();
  /*verilator no_inline_task*/
  integer c;
  integer k;
  integer n;
  integer runs_before;
  integer runs_after;
  integer entry;
  integer probe;
  config_random();
  cfg_sp = 0;
  cfg_retry = 1;
  config_list_vref(0);
  mc_init_timeout = 32'd3000000;
  cold_start_all(1'b1);
  wait_inits();
  check_trained(0, 1'b1);
  save_results(0);
  ref_set_rate();
  ref_dev_on = 1'b1;

  // Leave time for the MR4 reads and the pull-in of every rank ahead of the entry, then a few probes
  entry = timing(0, PGW_T_MRD) + timing(0, PGW_T_CACKEL) + timing(0, PGW_T_CAENT) + timing(
      0, PGW_T_DSTRAIN) + timing(0, PGW_T_DHTRAIN) + timing(0, PGW_T_VREFCA_LONG) + timing(
      0, PGW_T_CACD) + 20;
  probe = cfg_trials * (timing(0, PGW_T_CACD) + 1) + timing(0, PGW_T_ADR) + 10;
  cfg_wdog[PGW_STEP_CBT] = NUM_RANK * 10 * (timing(0, PGW_T_RFCAB) + 8) + entry + (5 * probe) / 2;
  cfg_wdog[PGW_STEP_CLEANUP] = $urandom_range(1, 16);
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), 32'(cfg_wdog[PGW_STEP_CBT]));
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(cfg_wdog[PGW_STEP_CLEANUP]));
  $display("ref_fallback: warm retrain of set point 0 with WDOG[1] %0d and WDOG[9] %0d",
           cfg_wdog[PGW_STEP_CBT], cfg_wdog[PGW_STEP_CLEANUP]);

  // Retrain and count the device resets, the fallback's and then the one of the device initialization
  for (c = 0; c < MAX_CH; c = c + 1) ref_reset_falls[c] = 0;
  ref_warm_runs(runs_before);
  clear_irq();
  clear_monitor(1'b0);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  request_init_all(0);
  wait_inits();
  ref_check_error(PGW_ERR_CLEANUP_TIMEOUT, "after the fallback");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    n = 0;
    for (k = 0; k < pulses.size(); k = k + 1) if (integer'(pulses[k].ch) == c) n = n + 1;
    $display("ref_fallback: ch%0d sent %0d CBT pulses before the fallback", c, n);
    if (n == 0) fail($sformatf("ch%0d: the step bound expired before the first CBT pulse", c));
    check_eq($sformatf("ch%0d device resets in the retrain", c), ref_reset_falls[c], 2);
    check_eq($sformatf("ch%0d phy_dfi_reset_n after the fallback", c), phy_dfi_reset_n[c], 1);
  end
  ref_warm_runs(runs_after);
  check_eq("warm runs judged in the retrain", runs_after - runs_before, NUM_CH);
  ref_wdog_default(PGW_STEP_CBT);
  ref_wdog_default(PGW_STEP_CLEANUP);
  ref_dev_on = 1'b0;
endtask

// Change to set point 1 with channel 0 warm while every other channel needs the borrowed CBT step,
// which the block abandons at the gather, then recover with a cold start of every channel
task automatic test_ref_borrowed();
  /*verilator no_inline_task*/
  integer c;
  integer rows;
  integer runs_before;
  integer runs_after;
  reg [31:0] v;
  reg [31:0] irq_status;
  config_random();
  if (!$value$plusargs("rows=%d", rows)) rows = 17;
  cfg_row_first = $urandom_range(0, 10);
  cfg_row_last = cfg_row_first + rows - 1;
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  ref_set_rate();

  // Bring the clock back to set point 0 with the owed checker off, because the ref_sp_change rows
  // judge this change
  ref_warm_runs(runs_before);
  dut.u_owed_chk.enabled = 1'b0;
  $display("ref_borrowed: warm change to set point 0, owed checker off");
  clk_change(0, 0);
  clk_check_restored(0, "after the change to set point 0");

  // Cold start channel 0 alone, which leaves the cold mark of every other channel
  $display("ref_borrowed: cold start of ch0 alone at set point 0");
  clear_irq();
  clear_monitor(1'b0);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  request_init(0, 0);
  wait_inits();
  reg_read(ch_reg(0, PGW_REG_CH_STATE), v);
  $display("ref_borrowed: ch0 CH_STATE 0x%08h after its cold start", v);
  check_eq("ch0 error code after its cold start", (v >> 16) & 'hF, PGW_ERR_NONE);
  reg_read(PGW_REG_CTRL, v);
  if (NUM_CH > 1) check_eq("CTRL.COLD_START with the other channels' marks held",
                           v[PGW_CTRL_COLD_START], 1);

  // Change to set point 1 with retraining, channel 0 warm and the others cold
  $display("ref_borrowed: change to set point 1 with RETRAIN, ch0 warm and the others cold, owed checker on");
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  for (c = 0; c < MAX_CH; c = c + 1) ref_reset_falls[c] = 0;
  dut.u_owed_chk.enabled = 1'b1;
  ref_dev_on = 1'b1;
  ref_warm_runs(runs_before);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  request_init_all(1);
  wait_inits();
  ref_warm_runs(runs_after);

  // The change is abandoned at the gather without a command
  clk_check_switches(0, 0);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("ref_borrowed: ch%0d CH_STATE 0x%08h after the abandoned change", c, v);
    clk_check_state(c, 1, 0, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, 3, 1);
    clk_check_not_run(c);
    check_eq($sformatf("ch%0d device resets in the abandoned change", c), ref_reset_falls[c], 0);
  end
  if (pulses.size() != 0) fail($sformatf("%0d CBT pulses in the abandoned change", pulses.size()));
  clk_check_devices(0, '0);
  reg_read(PGW_REG_CLK_STATE, v);
  $display("ref_borrowed: CLK_STATE 0x%08h after the abandoned change", v);
  check_eq("CLK_STATE.ERR after the abandoned change", v[PGW_CK_ERR_BIT], 1);
  check_eq("CLK_STATE.CUR after the abandoned change", v[PGW_CK_CUR_BIT], 0);
  check_eq("CLK_STATE.GATHERED after the abandoned change", (v >> PGW_CK_GATHERED_LSB) & 'hF,
           (1 << NUM_CH) - 1);
  // No channel resets its devices in the abandoned change, so the owed checker judges the run of
  // every channel as warm, the cold channels' runs included
  check_eq("warm runs judged in the abandoned change", runs_after - runs_before, NUM_CH);
  check_results_saved(0, "after the abandoned change");
  check_results_saved(1, "after the abandoned change");

  // Recover with a cold start of every channel naming set point 1
  $display("ref_borrowed: recovery, cold start with RETRAIN of every channel naming set point 1");
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START) |
            (32'h1 << PGW_CTRL_RETRAIN));
  request_init_all(1);
  wait_inits();
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("ref_borrowed: ch%0d CH_STATE 0x%08h after the recovery", c, v);
    check_eq($sformatf("ch%0d error code after the recovery", c), (v >> 16) & 'hF, PGW_ERR_NONE);
    check_eq($sformatf("ch%0d failed after the recovery", c), v[10], 0);
    check_eq($sformatf("ch%0d set point after the recovery", c), v[26], 1);
    check_eq($sformatf("ch%0d set point 1 trained after the recovery", c), v[25], 1);
    check_eq($sformatf("ch%0d IRQ_STATUS done bit after the recovery", c),
             irq_status[PGW_IRQ_DONE_LSB+c], 1);
    check_eq($sformatf("ch%0d IRQ_STATUS failed bit after the recovery", c),
             irq_status[PGW_IRQ_FAIL_LSB+c], 0);
  end
  clk_check_devices(1, '0);
  reg_read(PGW_REG_CLK_STATE, v);
  $display("ref_borrowed: CLK_STATE 0x%08h after the recovery", v);
  check_eq("CLK_STATE.CUR after the recovery", v[PGW_CK_CUR_BIT], 1);
  check_eq("CLK_STATE.ERR after the recovery", v[PGW_CK_ERR_BIT], 0);
  ref_dev_on = 1'b0;
endtask

// Run a test of this file by name
task automatic run_ref_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "ref_sp_change": test_ref_sp_change();
    "ref_stopped": test_ref_stopped();
    "ref_fallback": test_ref_fallback();
    "ref_borrowed": test_ref_borrowed();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
