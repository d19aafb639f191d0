// Kill tests of the planted-fault gaps

integer kill_falls[MAX_CH];
integer kill_fall_cycle[MAX_CH];
integer kill_step_cycle[MAX_CH];
reg kill_watch = 1'b0;
reg [MAX_CH-1:0] kill_prev_reset_n;

// Count the device resets after each channel's step start in every clock. The register reads
// of the test take several clocks, and the high time between the fallback's RST_HI and the
// device initialization's RST_LO is shorter than that.
always @(negedge clk) begin : kill_reset_watch
  integer c;
  if (kill_watch) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (kill_prev_reset_n[c] === 1'b1 && phy_dfi_reset_n[c] === 1'b0 && kill_step_cycle[c] >= 0)
      begin
        kill_falls[c] = kill_falls[c] + 1;
        if (kill_fall_cycle[c] < 0) kill_fall_cycle[c] = cyc;
        $display("kill_dqt: ch%0d device reset at cycle %0d, %0d clocks after the step start", c,
                 cyc, cyc - kill_step_cycle[c]);
      end
      kill_prev_reset_n[c] = phy_dfi_reset_n[c];
    end
  end
end

// Let the watchdog of a DQ step (+step=N, +wdog=N clocks) expire and the cleanup overrun WDOG[9]
// (+cleanup_wdog=N), so that the sequencer kills the step and resets the devices
task automatic test_kill_dqt();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer n;
  integer bound;
  integer err;
  reg [31:0] v;
  reg [31:0] irq_status;
  dqt_config_values();
  cfg_sp = 0;
  if (!$value$plusargs("wdog=%d", bound)) bound = 3000;
  cfg_wdog[dqt_step] = bound;
  if (!$value$plusargs("cleanup_wdog=%d", cfg_wdog[PGW_STEP_CLEANUP]))
    cfg_wdog[PGW_STEP_CLEANUP] = $urandom_range(1, 3);
  cfg_retry = $urandom_range(1, 2);

  // The fallback initializes the devices only at the set point 0 clock, so the step runs there
  err = PGW_ERR_CLEANUP_TIMEOUT;
  $display("kill_dqt: %0s at set point %0d, WDOG[%0d] %0d clocks, WDOG[9] %0d clocks, %0d retries",
           dqt_step_name(dqt_step), cfg_sp, dqt_step, bound, cfg_wdog[PGW_STEP_CLEANUP], cfg_retry);
  wl_draw(0, cfg_sp);
  dqt_cold_start(dqt_steps_upto(dqt_step));

  // A retry after a watchdog expiry starts the step again, which the model does not follow
  dqt_model_on = 1'b0;
  tb_dq_pkg::record = 1'b0;

  // Watch the step start in CH_STATE and the device resets after it
  for (c = 0; c < MAX_CH; c = c + 1) begin
    kill_falls[c] = 0;
    kill_fall_cycle[c] = -1;
    kill_step_cycle[c] = -1;
  end
  kill_prev_reset_n = MAX_CH'(phy_dfi_reset_n);
  kill_watch = 1'b1;
  n = 0;
  while ((n < 16 || mc_init_busy != '0) && n < max_cycles) begin
    @(negedge clk);
    n = n + 1;
    if (n % 32 == 0) begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (kill_step_cycle[c] >= 0) continue;
        reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
        if (v[7:4] == 4'(dqt_step)) begin
          kill_step_cycle[c] = cyc;
          $display("kill_dqt: ch%0d runs %0s at cycle %0d", c, dqt_step_name(dqt_step), cyc);
        end
      end
    end
  end
  wait_inits();
  kill_watch = 1'b0;
  dqt_model_on = 1'b0;
  wl_model_on = 1'b0;

  // Check the failed run, the device reset and the defaults
  $display("kill_dqt: check the failed run");
  phy_query();
  expect_defaults();
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    trained_sp[c] = 0;
    if (kill_step_cycle[c] < 0) fail($sformatf("ch%0d never ran %0s", c, dqt_step_name(dqt_step)));
    // The fallback's own RST_LO comes first, then the device initialization's
    check_eq($sformatf("ch%0d device resets after the step start", c), kill_falls[c], 2);
    if (kill_fall_cycle[c] >= 0 && kill_fall_cycle[c] - kill_step_cycle[c] >
        bound + cfg_wdog[PGW_STEP_CLEANUP] + 64)
      fail($sformatf("ch%0d fallback reset %0d clocks after the step start, bound %0d", c,
                     kill_fall_cycle[c] - kill_step_cycle[c],
                     bound + cfg_wdog[PGW_STEP_CLEANUP] + 64));
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
             PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 1, 0, 0, err, dqt_step, 0, cfg_sp));
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS of step %0d", c, dqt_step), (v >> (2 * dqt_step)) & 3,
             PGW_SST_FAILED);
    if (irq_status[PGW_IRQ_DONE_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS done bit set", c));
    if (!irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit clear", c));
    check_eq($sformatf("ch%0d phy_dfi_reset_n after the run", c), phy_dfi_reset_n[c], 1);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      reg_read(results_addr(c, r, cfg_sp, PGW_SLOT_VALID), v);
      check_eq($sformatf("ch%0d rank%0d sp%0d results slot 63", c, r, cfg_sp), v, 0);
      check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), q_in_cbt[c][r], 0);
      check_eq($sformatf("ch%0d rank%0d device CKE", c, r), q_cke[c][r], 1);
    end
    wl_check_devices(c);
    check_phy_codes(c);
  end

  // The devices hold the initial lists again, their VREF(DQ) included
  check_init_mrs(1'b1);
endtask

// Track at set point 0 with a short read latency (+t_rdlat=N) and a long MRR gap (+t_mrr=N), so that
// the read responses run out between the two oscillator count reads of a rank. The window fits the
// blackout limit with one rank only, so the test runs in the small build.
task automatic test_kill_trk_mrr();
  /*verilator no_inline_task*/
  integer c;
  integer us;
  integer rdlat;
  integer mrr;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("run_us=%d", us)) us = 300;
  if (!$value$plusargs("t_rdlat=%d", rdlat)) rdlat = 2;
  if (!$value$plusargs("t_mrr=%d", mrr)) mrr = 8;
  tb_pkg::tbl[PGW_TBL_TIMING_SP0+PGW_T_RDLAT] = rdlat;
  tb_pkg::tbl[PGW_TBL_TIMING_SP0+PGW_T_MRR] = mrr;
  $display("kill_trk_mrr: T_RDLAT %0d and T_MRR %0d at set point 0", rdlat, mrr);
  trk_cold_start(0);
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
  trk_residual_on = '1;
  $display("kill_trk_mrr: drifting %0.4f taps per us on every rank for %0d us", DRIFT_MAX, us);
  trk_run_us(us);
  trk_require_windows(us / 10);
  trk_report();
endtask

task automatic run_close_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "kill_dqt": test_kill_dqt();
    "kill_trk_mrr": test_kill_trk_mrr();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
