// Refresh count across a restart

localparam [5:0] CARRY_CA_REFAB = 6'b101000;

// REFab per rank and device resets per channel, as seen on the PHY side
integer carry_refs[MAX_CH][MAX_RANK] = '{default: 0};
integer carry_resets[MAX_CH] = '{default: 0};
integer carry_cmd_clocks[MAX_CH] = '{default: 0};
reg [NUM_CH-1:0] carry_reset_q = '1;

always @(posedge clk) begin : carry_watch
  integer c;
  integer r;
  integer p;
  if (rst_n) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (r = 0; r < NUM_RANK; r = r + 1)
      for (p = 0; p < PGW_PHASES; p = p + 1)
      if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 && phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
          phy_dfi_address[c*PGW_ADDR_W+p*6+:6] === CARRY_CA_REFAB)
        carry_refs[c][r] = carry_refs[c][r] + 1;
      if (carry_reset_q[c] === 1'b1 && phy_dfi_reset_n[c] === 1'b0)
        carry_resets[c] = carry_resets[c] + 1;
      if (phy_dfi_cs[c*CMD_W+:CMD_W] !== '0) carry_cmd_clocks[c] = carry_cmd_clocks[c] + 1;
    end
  end
  carry_reset_q = phy_dfi_reset_n;
end

// Helpers

// Read the owed checker's count of one rank, in quarters of T_REFI
function automatic integer carry_count(input integer c, input integer r);
  return dut.u_owed_chk.count[c][r];
endfunction

// Quarter of T_REFI at a set point, in clocks
function automatic integer carry_quarter(input integer sp);
  integer q;
  q = timing(sp, PGW_T_REFI) / 4;
  return (q < 1) ? 1 : q;
endfunction

// Return the rank of a channel in CBT, or -1
function automatic integer carry_rank_in_cbt(input integer c);
  integer r;
  for (r = 0; r < NUM_RANK; r = r + 1) if (tb_pkg::dev_get(c, r).cbt) return r;
  return -1;
endfunction

// Raise init_start of one channel for hold clocks and return the clock of the fall
task automatic carry_restart(input integer c, input integer hold, output integer fall);
  /*verilator no_inline_task*/
  integer r;
  integer falls;
  falls = clk_start_fall_at[c].size();
  $display("carry: ch%0d init_start raised again at cycle %0d for %0d clocks", c, cyc, hold);
  for (r = 0; r < NUM_RANK; r = r + 1)
    $display("carry: ch%0d rank%0d at %0d/4 tREFI, %0sin CBT at the rise", c, r, carry_count(c, r),
             tb_pkg::dev_get(c, r).cbt ? "" : "not ");
  mc_force_start[c] <= 1'b1;
  repeat (hold) @(posedge clk);
  mc_force_start[c] <= 1'b0;
  while (clk_start_fall_at[c].size() == falls) @(posedge clk);
  @(posedge clk);
  fall = clk_start_fall_at[c][falls];
  $display("carry: ch%0d init_start fell at cycle %0d", c, fall);
endtask

// Check a channel's state after the run that followed the restart
task automatic carry_check_done(input integer c, input string when);
  /*verilator no_inline_task*/
  integer r;
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  $display("carry: ch%0d CH_STATE 0x%08h %0s", c, v, when);
  check_eq($sformatf("ch%0d done %0s", c, when), v[9], 1);
  check_eq($sformatf("ch%0d failed %0s", c, when), v[10], 0);
  check_eq($sformatf("ch%0d error code %0s", c, when), (v >> 16) & 'hF, PGW_ERR_NONE);
  check_eq($sformatf("ch%0d init_start falls %0s", c, when), clk_start_fall_at[c].size(), 2);
  for (r = 0; r < NUM_RANK; r = r + 1)
    check_eq($sformatf("ch%0d rank%0d device in CBT %0s", c, r, when), tb_pkg::dev_get(c, r).cbt, 0);
endtask

// Check the owed checker's tally of warm runs and restarts over one start
task automatic carry_check_judged(input integer runs_before, input integer restarts_before,
                                  input integer runs, input string when);
  /*verilator no_inline_task*/
  integer runs_after;
  ref_warm_runs(runs_after);
  check_eq($sformatf("warm runs judged %0s", when), runs_after - runs_before, runs);
  check_eq($sformatf("restarts seen by the owed checker %0s", when),
           dut.u_owed_chk.restarts_seen - restarts_before, 1);
  check_eq("owed checker errors", dut.u_owed_chk.errors, 0);
endtask

// Train set point 0 cold with CBT and save its results
task automatic carry_train_sp0();
  /*verilator no_inline_task*/
  config_random();
  cfg_sp = 0;
  $display("carry: cold start naming set point 0 with STEP_EN 0x003");
  cold_start_all(1'b1);
  wait_inits();
  check_trained(0, 1'b1);
  save_results(0);
  ref_set_rate();
endtask

// Tests

// Retrain set point 0 warm on one channel and raise init_start again inside CBT, either with
// the rank owing +owed REFab or, with +ahead, right after the pull-in of the entry. The new run
// is a restore that must still pay what the rank owed at the fall, or wait out its credit.
task automatic test_carry_warm_cbt();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer rank;
  integer owed;
  integer hold;
  integer fall;
  integer q;
  integer w;
  integer credit;
  integer least;
  integer ticks;
  integer refs;
  integer runs_before;
  integer restarts_before;
  integer refs_fall[MAX_RANK];
  integer count_fall[MAX_RANK];
  integer checked;
  integer distinct;
  bit ahead;
  bit reached;
  carry_train_sp0();
  ahead = $test$plusargs("ahead");
  if (!$value$plusargs("owed=%d", owed))
    owed = $urandom_range(1, (table_entry(REF_TBL_POSTPONE) & 'hF) / 2);
  if (!$value$plusargs("hold=%d", hold)) hold = $urandom_range(1, 6);
  c = $urandom_range(0, NUM_CH - 1);
  q = carry_quarter(0);

  // Start the warm retrain on one channel
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  ref_warm_runs(runs_before);
  restarts_before = dut.u_owed_chk.restarts_seen;
  ref_dev_on = 1'b1;
  if (ahead) $display("carry_warm_cbt: warm retrain of ch%0d, restart in CBT with a rank ahead", c);
  else $display("carry_warm_cbt: warm retrain of ch%0d, restart in CBT with a rank owing %0d REFab", c, owed);
  request_init(c, 0);
  while (clk_start_fall_at[c].size() == 0) @(posedge clk);

  // Wait for a rank in CBT with the count asked for
  reached = 1'b0;
  rank = -1;
  while (!reached && mc_dfi_init_complete[c] !== 1'b1) begin
    @(posedge clk);
    rank = carry_rank_in_cbt(c);
    if (rank >= 0)
      reached = ahead ? (carry_count(c, rank) <= -4) : (carry_count(c, rank) / 4 >= owed);
  end
  if (!reached) begin
    fail($sformatf("ch%0d completed at cycle %0d before a rank in CBT was %0s", c, cyc,
                   ahead ? "ahead" : $sformatf("owing %0d REFab", owed)));
    wait_inits();
    ref_dev_on = 1'b0;
    return;
  end
  $display("carry_warm_cbt: ch%0d rank%0d in CBT at %0d/4 tREFI at cycle %0d", c, rank,
           carry_count(c, rank), cyc);

  // Start over and keep what every rank owes at the fall
  carry_restart(c, hold, fall);
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    refs_fall[r] = carry_refs[c][r];
    count_fall[r] = carry_count(c, r);
  end
  if (ahead) begin
    if (count_fall[rank] > -4)
      fail($sformatf("ch%0d rank%0d at %0d/4 tREFI at the fall, not ahead", c, rank, count_fall[rank]));
  end else if (count_fall[rank] / 4 < owed) begin
    fail($sformatf("ch%0d rank%0d owes %0d/4 tREFI at the fall, fewer than %0d REFab", c, rank,
                   count_fall[rank], owed));
  end
  wait_inits();
  ref_dev_on = 1'b0;
  $display("carry_warm_cbt: ch%0d init_complete at cycle %0d, %0d clocks after the fall", c,
           clk_complete_at[c], clk_complete_at[c] - fall);

  // Every REFab owed at the fall and every tick after it is paid, within three quarters. The
  // quarter timer runs on through the restart, so one more tick may fall before init_complete.
  ticks = (clk_complete_at[c] - fall) / q;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    w = tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, r).ref_rate);
    refs = carry_refs[c][r] - refs_fall[r];
    $display("carry_warm_cbt: ch%0d rank%0d %0d/4 tREFI at the fall, %0d or %0d ticks of weight %0d, %0d REFab after the fall",
             c, r, count_fall[r], ticks, ticks + 1, w, refs);
    if (4 * refs < count_fall[r] + w * ticks - 3 || 4 * refs > count_fall[r] + w * (ticks + 1) + 3)
      fail($sformatf("ch%0d rank%0d got %0d REFab after the fall, %0d/4 tREFI owed at the fall and %0d or %0d ticks after it",
                     c, r, refs, count_fall[r], ticks, ticks + 1));

    // A credit of whole REFab lasts one interval each, less a part of one for the count's rounding
    if (count_fall[r] <= -4) begin
      credit = -count_fall[r] / 4;
      least = (credit - 1) * 4 * q / w;
      $display("carry_warm_cbt: ch%0d rank%0d %0d REFab ahead at the fall, init_complete expected no earlier than %0d clocks after it",
               c, r, credit, least);
      if (clk_complete_at[c] - fall < least)
        fail($sformatf("ch%0d init_complete %0d clocks after the fall, with rank%0d still ahead",
                       c, clk_complete_at[c] - fall, r));
    end
  end

  // The new run restores the stored set
  carry_check_done(c, "after the restart");
  check_results_saved(0, "after the restart");
  check_codes_stored(0, cfg_default_code, hv_boot(), "after the restart", checked, distinct);
  $display("carry_warm_cbt: %0d PHY codes equal the stored set after the restart", checked);
  carry_check_judged(runs_before, restarts_before, 1, "in the restarted retrain");
endtask

// Cold start with RETRAIN on one channel and raise init_start again inside CBT, after the device
// initialization. The new run is warm and counts from the fall, through the old run's cleanup.
task automatic test_carry_cold_init();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer rank;
  integer hold;
  integer fall;
  integer resets;
  integer q;
  integer w;
  integer ticks;
  integer refs_fall[MAX_RANK];
  integer refs;
  integer left;
  integer runs_before;
  integer restarts_before;
  integer checked;
  integer distinct;
  carry_train_sp0();
  if (!$value$plusargs("hold=%d", hold)) hold = $urandom_range(1, 6);
  c = $urandom_range(0, NUM_CH - 1);
  q = carry_quarter(0);

  // Start cold on one channel
  reg_write(PGW_REG_STEP_EN, 32'h003);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START) |
            (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  ref_warm_runs(runs_before);
  restarts_before = dut.u_owed_chk.restarts_seen;
  resets = carry_resets[c];
  $display("carry_cold_init: cold start of ch%0d with RETRAIN, restart in CBT", c);
  request_init(c, 0);
  while (clk_start_fall_at[c].size() == 0) @(posedge clk);

  // Wait for CBT, which follows the device initialization
  rank = -1;
  while (rank < 0 && mc_dfi_init_complete[c] !== 1'b1) begin
    @(posedge clk);
    if (carry_resets[c] > resets && phy_dfi_reset_n[c] === 1'b1) rank = carry_rank_in_cbt(c);
  end
  if (rank < 0) begin
    fail($sformatf("ch%0d completed at cycle %0d without a device reset and CBT", c, cyc));
    wait_inits();
    return;
  end
  $display("carry_cold_init: ch%0d rank%0d in CBT at cycle %0d after %0d device resets", c, rank,
           cyc, carry_resets[c] - resets);

  // Start over, counting from the fall
  ref_dev_on = 1'b1;
  carry_restart(c, hold, fall);
  for (r = 0; r < NUM_RANK; r = r + 1) refs_fall[r] = carry_refs[c][r];
  wait_inits();
  ref_dev_on = 1'b0;

  // Each tick from the fall is paid by init_complete, within three quarters
  ticks = (clk_complete_at[c] - fall) / q;
  $display("carry_cold_init: ch%0d init_complete at cycle %0d, %0d clocks and %0d ticks of %0d clocks after the fall",
           c, clk_complete_at[c], clk_complete_at[c] - fall, ticks, q);
  if (ticks == 0) fail($sformatf("ch%0d completed within one tick of the fall", c));
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    w = tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, r).ref_rate);
    refs = carry_refs[c][r] - refs_fall[r];
    left = w * ticks - 4 * refs;
    $display("carry_cold_init: ch%0d rank%0d %0d REFab after the fall, %0d/4 tREFI left at init_complete",
             c, r, refs, left);
    if (left > 3 || left < -3)
      fail($sformatf("ch%0d rank%0d handed back at %0d/4 tREFI counted from the fall", c, r, left));
  end

  // The new run is a warm restore of the stored set
  carry_check_done(c, "after the restart");
  check_results_saved(0, "after the restart");
  check_codes_stored(0, cfg_default_code, hv_boot(), "after the restart", checked, distinct);
  $display("carry_cold_init: %0d PHY codes equal the stored set after the restart", checked);
  check_eq($sformatf("ch%0d device resets, the cold start's only", c), carry_resets[c] - resets, 1);
  carry_check_judged(runs_before, restarts_before, 1, "in the restarted cold start");
endtask

// Train both set points, change to set point 0 and then to set point 1 warm, with one channel
// raising init_start again right after its first REFab of the change
task automatic test_carry_sp_change();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer target;
  integer hold;
  integer fall;
  integer refs_start;
  integer runs_before;
  integer restarts_before;
  integer last_other;
  bit any_ahead;
  config_random();
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  ref_set_rate();
  $display("carry_sp_change: warm change to set point 0");
  clk_change(0, 0);
  clk_check_restored(0, "after the change to set point 0");

  // Change to set point 1 and wait for the target's first REFab
  target = $urandom_range(0, NUM_CH - 1);
  if (!$value$plusargs("hold=%d", hold)) hold = $urandom_range(1, 6);
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  ref_warm_runs(runs_before);
  restarts_before = dut.u_owed_chk.restarts_seen;
  ref_dev_on = 1'b1;
  $display("carry_sp_change: warm change to set point 1, ch%0d starts again after its first REFab",
           target);
  request_init_all(1);
  while (clk_start_fall_at[target].size() == 0) @(posedge clk);
  refs_start = 0;
  for (r = 0; r < NUM_RANK; r = r + 1) refs_start = refs_start + carry_refs[target][r];
  while (clk_sp_cur === 1'b0 && mc_dfi_init_complete[target] !== 1'b1) begin
    @(posedge clk);
    r = 0;
    for (c = 0; c < NUM_RANK; c = c + 1) r = r + carry_refs[target][c];
    if (r > refs_start) break;
  end
  if (clk_sp_cur !== 1'b0 || mc_dfi_init_complete[target] === 1'b1) begin
    fail($sformatf("ch%0d sent no REFab before the switch to set point 1", target));
    wait_inits();
    ref_dev_on = 1'b0;
    return;
  end
  any_ahead = 1'b0;
  for (r = 0; r < NUM_RANK; r = r + 1) if (carry_count(target, r) <= -4) any_ahead = 1'b1;
  $display("carry_sp_change: ch%0d first REFab of the change at cycle %0d, %0d after the fall",
           target, cyc, cyc - clk_start_fall_at[target][0]);

  // Start over, then let the change end
  carry_restart(target, hold, fall);
  if (!any_ahead) fail($sformatf("no rank of ch%0d was ahead at the restart", target));
  wait_inits();
  ref_dev_on = 1'b0;
  clk_print_skew();
  last_other = -1;
  for (c = 0; c < NUM_CH; c = c + 1)
    if (c != target && clk_complete_at[c] > last_other) last_other = clk_complete_at[c];
  $display("carry_sp_change: ch%0d completed at cycle %0d, the other channels by cycle %0d", target,
           clk_complete_at[target], last_other);
  check_eq("clock set point after the change", clk_sp_cur, 1);
  for (r = 0; r < NUM_RANK; r = r + 1)
    $display("carry_sp_change: ch%0d rank%0d most ahead %0d/4 tREFI in the run (pull-in limit %0d REFab)",
             target, r, dut.u_owed_chk.ahead_max[target][r], table_entry(REF_TBL_PULLIN) & 'hF);
  carry_check_done(target, "after the change");
  check_results_saved(0, "after the change");
  check_results_saved(1, "after the change");
  carry_check_judged(runs_before, restarts_before, NUM_CH, "in the change to set point 1");
endtask

// Return whether the device model of a rank has taken a ZQ latch since its last reset
function automatic bit carry_zq_latched(input integer c, input integer r);
  tb_pkg::tb_dev_state st;
  st = tb_pkg::dev_get(c, r);
  foreach (st.cmd_log[i]) if (st.cmd_log[i] == ((2 << 16) | tb_pkg::tbl_mpc(tb_pkg::MPC_ZQ_LATCH))) return 1'b1;
  return 1'b0;
endfunction

// Return whether every rank of a channel has taken a ZQ latch since its last reset
function automatic bit carry_all_latched(input integer c);
  integer r;
  for (r = 0; r < NUM_RANK; r = r + 1) if (!carry_zq_latched(c, r)) return 1'b0;
  return 1'b1;
endfunction

// Retrain set point 0 warm on one channel with bounds that end CBT in the device-reset fallback,
// and raise init_start again in the fallback's device initialization, after its RST_HI and
// before the ZQ latch. The fallback's initialization runs to its end and the new run is warm.
// Inside the pulse, software also tries to mark a cold start, which the block must refuse while
// the channel is busy.
task automatic test_carry_warm_cold();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer hold;
  integer delay;
  integer fall;
  integer resets;
  integer resets_fall;
  integer entry;
  integer probe;
  integer runs_before;
  integer cold_before;
  integer restarts_before;
  integer fallbacks_before;
  integer falls;
  integer n;
  integer q;
  integer w;
  integer ticks;
  integer refs;
  integer init_end;
  integer first_reset;
  integer last_high;
  integer refs_init_end[MAX_RANK];
  integer refs_first_reset[MAX_RANK];
  integer refs_high[MAX_RANK];
  bit err;
  bit latched;
  bit reset_q;
  reg [31:0] v;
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
  if (!$value$plusargs("hold=%d", hold)) hold = $urandom_range(3, 8);
  delay = $urandom_range(1, 8);
  c = $urandom_range(0, NUM_CH - 1);
  q = carry_quarter(0);

  // Bound CBT and its cleanup as the fallback test does
  entry = timing(0, PGW_T_MRD) + timing(0, PGW_T_CACKEL) + timing(0, PGW_T_CAENT) + timing(
      0, PGW_T_DSTRAIN) + timing(0, PGW_T_DHTRAIN) + timing(0, PGW_T_VREFCA_LONG) + timing(
      0, PGW_T_CACD) + 20;
  probe = cfg_trials * (timing(0, PGW_T_CACD) + 1) + timing(0, PGW_T_ADR) + 10;
  cfg_wdog[PGW_STEP_CBT] = NUM_RANK * 10 * (timing(0, PGW_T_RFCAB) + 8) + entry + (5 * probe) / 2;
  cfg_wdog[PGW_STEP_CLEANUP] = $urandom_range(1, 16);
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), 32'(cfg_wdog[PGW_STEP_CBT]));
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(cfg_wdog[PGW_STEP_CLEANUP]));

  // Start the warm retrain on one channel
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  ref_warm_runs(runs_before);
  cold_before = dut.u_owed_chk.cold_runs;
  restarts_before = dut.u_owed_chk.restarts_seen;
  fallbacks_before = dut.u_owed_chk.fallback_restarts;
  resets = carry_resets[c];
  ref_dev_on = 1'b1;
  $display("carry_warm_cold: warm retrain of ch%0d with WDOG[1] %0d and WDOG[9] %0d, restart %0d clocks after the fallback's RST_HI",
           c, cfg_wdog[PGW_STEP_CBT], cfg_wdog[PGW_STEP_CLEANUP], delay);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  request_init(c, 0);
  while (clk_start_fall_at[c].size() == 0) @(posedge clk);

  // Wait for the RST_HI that follows the fallback's second device reset
  while (!(carry_resets[c] - resets >= 2 && phy_dfi_reset_n[c] === 1'b1) &&
         mc_dfi_init_complete[c] !== 1'b1)
    @(posedge clk);
  if (mc_dfi_init_complete[c] === 1'b1) begin
    fail($sformatf("ch%0d completed at cycle %0d after %0d device resets, before the fallback's device initialization",
                   c, cyc, carry_resets[c] - resets));
    wait_inits();
    ref_dev_on = 1'b0;
    return;
  end
  $display("carry_warm_cold: ch%0d RST_HI of the fallback's device initialization at cycle %0d", c, cyc);
  repeat (delay) @(posedge clk);
  latched = 1'b0;
  for (r = 0; r < NUM_RANK; r = r + 1) latched = latched | carry_zq_latched(c, r);
  if (latched) fail($sformatf("ch%0d device model took a ZQ latch before the restart at cycle %0d", c, cyc));

  // Start over, and try to mark a cold start inside the pulse
  falls = clk_start_fall_at[c].size();
  $display("carry_warm_cold: ch%0d init_start raised again at cycle %0d for %0d clocks", c, cyc, hold);
  mc_force_start[c] <= 1'b1;
  @(posedge clk);
  n = cyc;
  apb.write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START), err);
  $display("carry_warm_cold: CTRL write of COLD_START inside the pulse %0s", err ? "refused" : "accepted");
  if (!err) fail("CTRL write accepted inside the restart pulse, while the channel is busy");
  while (cyc - n < hold) @(posedge clk);
  mc_force_start[c] <= 1'b0;
  while (clk_start_fall_at[c].size() == falls) @(posedge clk);
  @(posedge clk);
  fall = clk_start_fall_at[c][falls];
  resets_fall = carry_resets[c];
  $display("carry_warm_cold: ch%0d init_start fell at cycle %0d", c, fall);

  // Follow the rest of the run: the end of the fallback's device initialization, the first device
  // reset after it and the last RST_HI before init_complete
  init_end = -1;
  first_reset = -1;
  last_high = -1;
  reset_q = phy_dfi_reset_n[c];
  while (mc_dfi_init_complete[c] !== 1'b1) begin
    @(posedge clk);
    if (init_end < 0 && carry_resets[c] == resets_fall && carry_all_latched(c)) begin
      init_end = cyc;
      for (r = 0; r < NUM_RANK; r = r + 1) refs_init_end[r] = carry_refs[c][r];
      $display("carry_warm_cold: ch%0d fallback's device initialization latched ZQ at cycle %0d, %0d clocks after the fall",
               c, cyc, cyc - fall);
    end
    if (first_reset < 0 && carry_resets[c] > resets_fall) begin
      first_reset = cyc;
      for (r = 0; r < NUM_RANK; r = r + 1) refs_first_reset[r] = carry_refs[c][r];
      $display("carry_warm_cold: ch%0d device reset at cycle %0d, %0d clocks after the fall", c, cyc,
               cyc - fall);
    end
    if (reset_q !== 1'b1 && phy_dfi_reset_n[c] === 1'b1) begin
      last_high = cyc;
      for (r = 0; r < NUM_RANK; r = r + 1) refs_high[r] = carry_refs[c][r];
    end
    reset_q = phy_dfi_reset_n[c];
  end
  $display("carry_warm_cold: ch%0d init_complete at cycle %0d, %0d device resets after the fall",
           c, clk_complete_at[c], carry_resets[c] - resets_fall);
  wait_inits();
  ref_dev_on = 1'b0;

  // The restart does not stop the fallback's device initialization
  if (init_end < 0) begin
    fail($sformatf("ch%0d fallback's device initialization did not latch ZQ on every rank before a device reset or init_complete",
                   c));
  end else begin

    // Pull-in ahead of the new run's CBT entry sends REFab, which no cold run does
    if (first_reset < 0) begin
      first_reset = clk_complete_at[c];
      for (r = 0; r < NUM_RANK; r = r + 1) refs_first_reset[r] = carry_refs[c][r];
    end
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      refs = refs_first_reset[r] - refs_init_end[r];
      $display("carry_warm_cold: ch%0d rank%0d %0d REFab between the end of the fallback's initialization and cycle %0d",
               c, r, refs, first_reset);
      if (refs == 0)
        fail($sformatf("ch%0d rank%0d got no REFab in the run after the restart, which must pull refresh in as a warm run",
                       c, r));
    end
  end

  // The watchdog registers cannot be written while the channel is busy, so the new run trains CBT
  // under the same bounds and ends in the fallback again, with its devices initialized
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  $display("carry: ch%0d CH_STATE 0x%08h after the restart", c, v);
  check_eq($sformatf("ch%0d done after the restart", c), v[9], 1);
  check_eq($sformatf("ch%0d failed after the restart", c), v[10], 1);
  check_eq($sformatf("ch%0d error code after the restart", c), (v >> 16) & 'hF, PGW_ERR_CLEANUP_TIMEOUT);
  check_eq($sformatf("ch%0d failed step after the restart", c), (v >> 20) & 'hF, PGW_STEP_CBT);
  check_eq($sformatf("ch%0d init_start falls", c), clk_start_fall_at[c].size(), 2);
  check_eq($sformatf("ch%0d device resets after the fall", c), carry_resets[c] - resets_fall, 2);
  check_eq($sformatf("ch%0d phy_dfi_reset_n after the run", c), phy_dfi_reset_n[c], 1);
  for (r = 0; r < NUM_RANK; r = r + 1)
    check_eq($sformatf("ch%0d rank%0d device in CBT after the restart", c, r), tb_pkg::dev_get(c, r).cbt, 0);

  // Each tick from the last RST_HI is paid by init_complete, within three quarters
  if (last_high < 0) begin
    fail($sformatf("ch%0d saw no RST_HI after the restart's fall", c));
  end else begin
    ticks = (clk_complete_at[c] - last_high) / q;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      w = tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, r).ref_rate);
      refs = carry_refs[c][r] - refs_high[r];
      $display("carry_warm_cold: ch%0d rank%0d %0d REFab from the RST_HI at cycle %0d to init_complete, %0d or %0d ticks of weight %0d",
               c, r, refs, last_high, ticks, ticks + 1, w);
      if (4 * refs < w * ticks - 3 || 4 * refs > w * (ticks + 1) + 3)
        fail($sformatf("ch%0d rank%0d got %0d REFab from the last RST_HI, %0d or %0d ticks of weight %0d",
                       c, r, refs, ticks, ticks + 1, w));
    end
  end

  // The owed checker judges the restarted retrain as one warm run
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL.COLD_START after the run", v[PGW_CTRL_COLD_START], 0);
  check_results_saved(0, "after the restart");
  check_eq("cold runs judged in the restarted retrain", dut.u_owed_chk.cold_runs - cold_before, 0);
  check_eq("restarts judged warm by the fallback's initialization",
           dut.u_owed_chk.fallback_restarts - fallbacks_before, 1);
  carry_check_judged(runs_before, restarts_before, 1, "in the restarted retrain");
  ref_wdog_default(PGW_STEP_CBT);
  ref_wdog_default(PGW_STEP_CLEANUP);
endtask

// Run a test of this file by name
task automatic run_carry_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "carry_warm_cbt": test_carry_warm_cbt();
    "carry_cold_init": test_carry_cold_init();
    "carry_sp_change": test_carry_sp_change();
    "carry_warm_cold": test_carry_warm_cold();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
