// Release tests

localparam [31:0] REL_STEP_EN_ALL = 32'h1FF;
localparam integer REL_RECORD_FIRST = 54;
localparam integer REL_RECORD_LAST = 62;

// FSP 1 VREF fields of every device at the last request of the set point 1 clock
integer rel_fsp1_vca[MAX_CH][MAX_RANK];
integer rel_fsp1_vdq[MAX_CH][MAX_RANK];
integer rel_sp1_requests;
reg rel_prev_req = 1'b0;

initial rel_sp1_requests = 0;

always @(posedge clk) begin : rel_switch_watch
  integer c;
  integer r;
  if (clk_sp_req === 1'b1 && rel_prev_req !== 1'b1) begin
    rel_sp1_requests = rel_sp1_requests + 1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        rel_fsp1_vca[c][r] = clk_dev_field(c, r, 1, tb_pkg::F_VREF_CA);
        rel_fsp1_vdq[c][r] = clk_dev_field(c, r, 1, tb_pkg::F_VREF_DQ);
      end
    end
  end
  rel_prev_req = clk_sp_req;
end

task automatic rel_clear_switch_watch();
  /*verilator no_inline_task*/
  rel_sp1_requests = 0;
endtask

// Compare the CBT record slots of one set point with the kept copy
task automatic rel_check_record(input integer sp, input string when);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer slot;
  reg [31:0] v;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (slot = REL_RECORD_FIRST; slot <= REL_RECORD_LAST; slot = slot + 1) begin
        reg_read(results_addr(c, r, sp, slot), v);
        check_eq($sformatf("ch%0d rank%0d sp%0d record slot %0d %0s", c, r, sp, slot, when), v,
                 saved_set[c][r][sp][slot]);
      end
    end
  end
endtask

// Count the ranks whose two set-point records differ, so that a swap can be seen
function automatic integer rel_records_apart();
  integer c;
  integer r;
  integer slot;
  integer apart;
  apart = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (slot = REL_RECORD_FIRST; slot <= REL_RECORD_LAST; slot = slot + 1) begin
        if (saved_set[c][r][0][slot] != saved_set[c][r][1][slot]) begin
          apart = apart + 1;
          break;
        end
      end
    end
  end
  return apart;
endfunction

// Every step is on after reset, and a start that writes no STEP_EN runs the full sequence
task automatic test_rel_step_en();
  /*verilator no_inline_task*/
  integer c;
  integer s;
  reg [31:0] v;
  dqt_config_values();
  wl_draw(0, cfg_sp);
  cfg_keep_step_en = 1'b1;
  $display("rel_step_en: cold start at set point %0d without a write of STEP_EN", cfg_sp);
  dqt_cold_start(REL_STEP_EN_ALL);
  reg_read(PGW_REG_STEP_EN, v);
  $display("rel_step_en: STEP_EN reads 0x%03h after reset", v);
  check_eq("STEP_EN after reset", v, REL_STEP_EN_ALL);
  wait_inits();
  print_times();
  dqt_check_run(cfg_sp, 1'b0);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    $display("rel_step_en: ch%0d CH_STEP_STATUS 0x%08h", c, v);
    for (s = 0; s < PGW_NUM_STEPS; s = s + 1)
      check_eq($sformatf("ch%0d CH_STEP_STATUS of step %0d", c, s), (v >> (2 * s)) & 3,
               PGW_SST_OK);
  end
  cfg_keep_step_en = 1'b0;
  dqt_model_on = 1'b0;
  wl_model_on = 1'b0;
endtask

// Retrain the clock's set point without CBT and check both set points' CBT records
task automatic rel_retrain_without_cbt(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] v;
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(sp);
  wait_inits();
  if (pulses.size() != 0) fail($sformatf("%0d CBT pulses with CBT disabled", pulses.size()));
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("rel_cbt_record: ch%0d CH_STATE 0x%08h after the retrain of set point %0d", c, v, sp);
    if (v[10]) fail($sformatf("ch%0d failed the retrain of set point %0d", c, sp));
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d write leveling status in the retrain of set point %0d", c, sp),
             (v >> (2 * PGW_STEP_WLVL)) & 3, PGW_SST_OK);
  end
  rel_check_record(0, $sformatf("after the retrain of set point %0d without CBT", sp));
  rel_check_record(1, $sformatf("after the retrain of set point %0d without CBT", sp));
  check_results_saved(1 - sp, $sformatf("after the retrain of set point %0d without CBT", sp));
endtask

// A run without command bus training keeps each set point's own CBT record
task automatic test_rel_cbt_record();
  /*verilator no_inline_task*/
  integer apart;
  config_random();
  cfg_sp = 1;
  clk_eyes(6, 14);
  wl_draw(0, 0);
  wl_draw(0, 1);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  apart = rel_records_apart();
  $display("rel_cbt_record: %0d of %0d ranks hold different records at the two set points", apart,
           NUM_CH * NUM_RANK);
  if (apart == 0) fail("the two set points hold the same CBT records, a swap would not show");

  // Change to set point 0, which restores it, then retrain it with leveling alone, so that a set
  // is written by a run without command bus training
  $display("rel_cbt_record: restore set point 0, then retrain it with STEP_EN 0x00D");
  reg_write(PGW_REG_STEP_EN, 32'h00D);
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  select_sp(0);
  request_init_all(0);
  wait_inits();
  rel_retrain_without_cbt(0);

  // Change back to set point 1, which restores it, then retrain it the same way
  $display("rel_cbt_record: restore set point 1, then retrain it with STEP_EN 0x00D");
  save_results(0);
  clear_irq();
  clk_log_clear();
  select_sp(1);
  request_init_all(1);
  wait_inits();
  rel_retrain_without_cbt(1);

  // A cold start naming set point 0 that retrains it without CBT, with no restore before
  $display("rel_cbt_record: cold start naming set point 0 with RETRAIN and STEP_EN 0x00D");
  save_results(1);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  clear_irq();
  clk_log_clear();
  select_sp(0);
  rel_retrain_without_cbt(0);
endtask

// Check a cold start that named set point 1 with both set points stored
task automatic rel_check_cold_again(input integer clock_sp, input bit retrain);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer i;
  integer plan;
  integer misses;
  integer checked;
  integer distinct;
  reg [31:0] v;
  clk_expect(1'b1, clock_sp, 1, 3, retrain, plan);
  clk_check_plan(plan);
  clk_check_after_switch({NUM_CH{1'b1}});
  if (rel_sp1_requests == 0) fail("no request of the set point 1 clock in the cold start");

  // The stored or newly trained VREF fields sit in FSP 1 before the operating switch
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      reg_read(results_addr(c, r, 1, PGW_SLOT_VREF_CA), v);
      check_eq($sformatf("ch%0d rank%0d FSP 1 VREF(CA) at the operating switch", c, r),
               rel_fsp1_vca[c][r], v);
      reg_read(results_addr(c, r, 1, PGW_SLOT_VREF_DQ), v);
      check_eq($sformatf("ch%0d rank%0d FSP 1 VREF(DQ) at the operating switch", c, r),
               rel_fsp1_vdq[c][r], v);
    end
  end

  if (retrain) begin
    // Set point 1 trained again from the defaults at the borrowed clock, matched to the model
    clk_expect_start_sp1();
    clk_pulses_keep(1);
    phy_query();
    query_true_rows();
    misses = 0;
    for (c = 0; c < NUM_CH; c = c + 1) check_trained_ch(c, 1, 1'b1, 1'b0, misses);
    clk_pulses_restore();
    clk_start_set = 1'b0;
    check_results_saved(0, "after the cold start again");
  end else begin
    if (pulses.size() != 0)
      fail($sformatf("%0d CBT pulses in a cold start that restores both set points", pulses.size()));
    for (c = 0; c < NUM_CH; c = c + 1) begin
      clk_check_state(c, 0, 0, 0, 0, 3, 1);
      reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
      $display("rel_cold_again: ch%0d CH_STEP_STATUS 0x%08h", c, v);
      check_eq($sformatf("ch%0d device initialization status", c), v & 3, PGW_SST_OK);
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][1][i];
        expect_slots(c, r, slot_buf);
      end
    end
    check_codes_stored(1, cfg_default_code, hv_boot(), "after the cold start again", checked,
                       distinct);
    $display("rel_cold_again: %0d PHY codes equal the stored set, %0d away from the defaults",
             checked, distinct);
    check_results_saved(0, "after the cold start again");
    check_results_saved(1, "after the cold start again");
  end
  clk_check_devices(1, '0);
endtask

// A second cold start naming set point 1 while the clock runs at set point 1
task automatic test_rel_cold_again();
  /*verilator no_inline_task*/
  integer c;
  integer late;
  integer n;
  bit retrain;
  reg [31:0] ctrl;
  config_random();
  cfg_sp = 1;
  clk_eyes(0, 12);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  retrain = $test$plusargs("retrain");
  if (!$value$plusargs("mc_ch=%d", late)) late = -1;
  ctrl = (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START);
  if (retrain) ctrl = ctrl | (32'h1 << PGW_CTRL_RETRAIN);

  // Move to set point 0 first when asked, which restores it
  if ($test$plusargs("from0")) begin
    $display("rel_cold_again: change to set point 0");
    select_sp(0);
    request_init_all(0);
    wait_inits();
    select_sp(1);
  end

  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  rel_clear_switch_watch();
  reg_write(PGW_REG_CTRL, ctrl);

  if (late >= 0 && late < NUM_CH) begin
    // One channel stays in MC, so the gather gives up with the clock error
    $display("rel_cold_again: cold start naming set point 1 with ch%0d left in MC", late);
    for (c = 0; c < NUM_CH; c = c + 1) if (c != late) request_init(c, 1);
    wait_inits();
    clk_check_switches(0, 1);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (c == late) continue;
      clk_check_state(c, 1, 0, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, 3, 1);
      clk_check_not_run(c);
    end
    if (pulses.size() != 0) fail($sformatf("%0d CBT pulses in an abandoned change", pulses.size()));
    clk_check_devices(1, '0);
    check_results_saved(0, "after the abandoned cold start");
    check_results_saved(1, "after the abandoned cold start");
    return;
  end

  if ($test$plusargs("reset_mid")) begin
    // Reset the block once the change has reached the set point 0 clock
    $display("rel_cold_again: cold start naming set point 1, block reset at the set point 0 clock");
    request_init_all(1);
    n = 0;
    while (clk_sp_cur !== 1'b0 && n < 200000) begin
      @(posedge clk);
      n = n + 1;
    end
    if (clk_sp_cur !== 1'b0) begin
      fail("the clock never reached set point 0 in the cold start");
      return;
    end
    repeat ($urandom_range(200, 4000)) @(posedge clk);
    $display("rel_cold_again: reset at cycle %0d with init_start held", cyc);
    mc_force_start <= '1;
    forbid_complete = '1;
    reset_to_first_edge(5);
    repeat (20) @(posedge clk);
    for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 0;
    check_eq("clk_sp_req after the reset", clk_sp_req, 0);

    // Let a switch that was in flight at the reset end before the log starts again
    n = 0;
    while ((clk_sp_cur !== 1'b0 || n < 2 * clk_entry(PGW_TBL_T_SW_MAX)) && n < 200000) begin
      @(posedge clk);
      n = n + 1;
    end
    check_eq("clk_sp_cur after the reset", clk_sp_cur, 0);
    clear_monitor(1'b1);
    clk_log_clear();
    write_config();
    load_table();
    reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
    set_table_valid();
    repeat ($urandom_range(0, 50)) @(posedge clk);
    forbid_complete = '0;
    mc_force_start <= '0;
    wait_inits();
    clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
    return;
  end

  $display("rel_cold_again: cold start naming set point 1 at the set point %0d clock%0s",
           clk_sp_cur, retrain ? " with RETRAIN" : "");
  request_init_all(1);
  wait_inits();
  rel_check_cold_again($test$plusargs("from0") ? 0 : 1, retrain);
endtask

// A warm retrain of set point 1 after a restore stopped by its bound and the two cold starts that
// recover the held devices, at four times the nominal refresh rate
task automatic test_rel_warm_stopped();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer shortest;
  integer misses;
  integer warm_before;
  reg [31:0] v;
  config_random();
  cfg_sp = 1;
  cfg_seed_code = cfg_default_code;

  // Keep the default codes outside every CA eye of set point 1
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < PGW_CA_W; b = b + 1) begin
        add_eye(c, r, b, 0, cfg_default_code, 44, eye_vref_centre(), 127);
        add_eye(c, r, b, 1, 104, 30, eye_vref_centre(), 127);
      end
      add_eye(c, r, EYE_CS, 0, cfg_default_code, 44, eye_vref_centre(), 127);
      add_eye(c, r, EYE_CS, 1, cfg_default_code, 44, eye_vref_centre(), 127);
    end
  end
  apply_eyes();
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);

  // Time one restore, then stop the next one with a third of that bound
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(1);
  wait_inits();
  shortest = 32'h7FFF_FFFF;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
    if (integer'(v) < shortest) shortest = integer'(v);
  end
  cfg_wdog[PGW_STEP_CLEANUP] = (shortest / 3 > 0) ? shortest / 3 : 1;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(cfg_wdog[PGW_STEP_CLEANUP]));
  $display("rel_warm_stopped: restore of %0d clocks stopped with WDOG[9] %0d", shortest,
           cfg_wdog[PGW_STEP_CLEANUP]);
  clear_irq();
  port_clear();
  request_init_all(1);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("rel_warm_stopped: ch%0d CH_STATE 0x%08h after the stopped restore", c, v);
    stop_check_held(c, 1, PGW_STEP_RESTORE, 1'b0, "after the stopped restore");
  end
  port_check_device_rules("in the stopped restore");
  port_check_no_cmd_in_reset("in the stopped restore");

  // Recover at set point 0, then at set point 1
  cfg_wdog[PGW_STEP_CLEANUP] = PGW_RST_WDOG;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), PGW_RST_WDOG);
  $display("rel_warm_stopped: cold start naming set point 0");
  stop_cold_start(0);
  stop_check_recovered(0, "after the cold start naming set point 0");
  $display("rel_warm_stopped: cold start naming set point 1");
  stop_cold_start(1);
  stop_check_recovered(1, "after the cold start naming set point 1");

  // Retrain set point 1 warm at four times the nominal refresh rate
  for (c = 0; c < NUM_CH; c = c + 1) set_ref_rate_all(c, 5);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  warm_before = dut.u_owed_chk.warm_runs;
  $display("rel_warm_stopped: warm retrain of set point 1 at four times the nominal refresh rate");
  request_init_all(1);
  wait_inits();
  check_eq("warm runs judged by the owed checker", dut.u_owed_chk.warm_runs - warm_before,
           NUM_CH);
  clk_check_switches(0, 1);
  cbt2d_expect_from_pulses();
  phy_query();
  query_true_rows();
  misses = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("rel_warm_stopped: ch%0d CH_STATE 0x%08h after the warm retrain", c, v);
    if (v[10]) fail($sformatf("ch%0d failed the warm retrain", c));
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cbt2d_t m;
      cbt2d_analyse(c, r, m);
      if (m.mismatches != 0)
        fail($sformatf("ch%0d rank%0d: %0d CBT pulses differ from the model", c, r, m.mismatches));
      if (m.complete) cbt2d_check_codes(c, r, m);
      else fail($sformatf("ch%0d rank%0d: the model's CBT did not complete", c, r));
    end
  end
  clk_check_devices(1, '0);
  check_results_saved(0, "after the warm retrain of set point 1");
endtask

// Result sets of the two eye placements of the store test
integer rel_set[2][MAX_CH][MAX_RANK][64];
integer rel_centre[2][MAX_CH][MAX_RANK][EYE_BITS];

// Place every eye at one of two drawn placements
task automatic rel_place_eyes(input integer which);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (b = 0; b < EYE_BITS; b = b + 1)
  add_eye(c, r, b, cfg_sp, rel_centre[which][c][r][b], 50, eye_vref_centre(), 127);
  apply_eyes();
endtask

// Clocks from the fall of init_start to the first CH_STATE read of each channel that no longer
// shows a training step, taken by rel_retrain when rel_poll is set
bit rel_poll = 1'b0;
integer rel_steps_end[MAX_CH];

// Retrain warm and return the clocks from the fall of init_start to the rise of ch0's init_complete,
// with an abort written abort_at clocks after the fall when abort_at is not negative
task automatic rel_retrain(input integer abort_at, output integer length);
  /*verilator no_inline_task*/
  integer fall;
  integer c;
  reg [31:0] state;
  bit in_step[MAX_CH];
  for (c = 0; c < MAX_CH; c = c + 1) begin
    rel_steps_end[c] = -1;
    in_step[c] = 1'b0;
  end
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(cfg_sp);
  while (mc_dfi_init_start[0] !== 1'b1) @(posedge clk);
  while (mc_dfi_init_start[0] !== 1'b0) @(posedge clk);
  fall = cyc;
  length = -1;

  // Run until every channel has completed, because a channel may end its steps or its store
  // write after ch0 has completed
  while (mc_dfi_init_complete[NUM_CH-1:0] !== {NUM_CH{1'b1}} && cyc < fall + 500000) begin
    if (length < 0 && mc_dfi_init_complete[0] === 1'b1) length = cyc - fall;
    if (abort_at >= 0 && cyc >= fall + abort_at) begin
      $display("rel_store_abort: abort at cycle %0d, %0d clocks after the fall of init_start", cyc,
               cyc - fall);
      reg_write(PGW_REG_ABORT, 32'((1 << NUM_CH) - 1));
      abort_at = -1;
    end else if (rel_poll) begin
      // Poll every channel's running step
      for (c = 0; c < NUM_CH; c = c + 1) begin
        reg_read(ch_reg(c, PGW_REG_CH_STATE), state);
        if (((state >> 4) & 'hF) <= 8) in_step[c] = 1'b1;
        else if (in_step[c] && rel_steps_end[c] < 0) rel_steps_end[c] = cyc - fall;
      end
    end else @(posedge clk);
  end
  if (length < 0) length = cyc - fall;
  if (mc_dfi_init_complete[NUM_CH-1:0] !== {NUM_CH{1'b1}}) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_STATE), state);
      fail($sformatf("ch%0d has not completed 500000 clocks after the fall of init_start, CH_STATE 0x%08h",
                     c, state));
    end
    finish_test();
  end
  wait_inits();
endtask

// Keep the stored set of every rank as the set of a placement
task automatic rel_keep_set(input integer which);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer i;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (i = 0; i < 64; i = i + 1) rel_set[which][c][r][i] = saved_set[c][r][cfg_sp][i];
endtask

// Tell whether every rank's stored set equals the kept set of a placement
function automatic bit rel_match_all(input integer which);
  integer c;
  integer r;
  integer i;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (i = 0; i < 64; i = i + 1) if (saved_set[c][r][cfg_sp][i] != rel_set[which][c][r][i]) begin
    $display("rel_store_abort: ch%0d rank%0d slot %0d holds 0x%04h, kept 0x%04h", c, r, i,
             saved_set[c][r][cfg_sp][i], rel_set[which][c][r][i]);
    return 1'b0;
  end
  return 1'b1;
endfunction

// Tell which whole placement set a rank's stored set equals, -1 for none
function automatic integer rel_set_match(input integer c, input integer r);
  integer k;
  integer i;
  bit same;
  for (k = 0; k < 2; k = k + 1) begin
    same = 1'b1;
    for (i = 0; i < 64; i = i + 1) if (saved_set[c][r][cfg_sp][i] != rel_set[k][c][r][i]) same = 1'b0;
    if (same) return k;
  end
  return -1;
endfunction

// Return the earliest and latest end of the steps over the channels of the last polled retrain
task automatic rel_steps_range(output integer first, output integer last);
  /*verilator no_inline_task*/
  integer c;
  first = 32'h7FFF_FFFF;
  last = -1;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (rel_steps_end[c] < 0) fail($sformatf("ch%0d never left a training step before init_complete", c));
    if (rel_steps_end[c] < first) first = rel_steps_end[c];
    if (rel_steps_end[c] > last) last = rel_steps_end[c];
  end
endtask

// Aborts timed across the end of training, each followed by a restore, never leave a mixed set
task automatic test_rel_store_abort();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer i;
  integer k;
  integer span;
  integer stride;
  integer stored;
  integer target;
  integer match;
  integer length[2];
  integer seen;
  integer counts[3];
  integer checked;
  integer distinct;
  integer first_end[2];
  integer last_end[2];
  integer from;
  bit settled;
  config_random();
  cfg_sp = 0;
  cfg_row_last = cfg_row_first + 1;
  if (!$value$plusargs("span=%d", span)) span = 128 * NUM_CH * NUM_RANK + 100;
  if (!$value$plusargs("stride=%d", stride)) stride = span / 8;
  rel_poll = 1'b1;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (b = 0; b < EYE_BITS; b = b + 1) begin
    rel_centre[0][c][r][b] = cfg_default_code - 4 + $urandom_range(0, 8);
    rel_centre[1][c][r][b] = rel_centre[0][c][r][b] + (($urandom_range(0, 1) == 0) ? -6 : 6);
  end

  // Train placement 0 cold, then alternate warm retrains without an abort until a retrain of
  // each placement stores the same set twice, because a retrain starts from the stored VREF(CA)
  rel_place_eyes(0);
  cold_start_all(1'b0);
  wait_inits();
  check_trained(cfg_sp, 1'b1);
  save_results(cfg_sp);
  rel_keep_set(0);
  settled = 0;
  for (k = 0; k < 4 && !settled; k = k + 1) begin
    rel_place_eyes(1);
    rel_retrain(-1, length[1]);
    rel_steps_range(first_end[1], last_end[1]);
    save_results(cfg_sp);
    settled = (k > 0 && rel_match_all(1));
    rel_keep_set(1);
    rel_place_eyes(0);
    rel_retrain(-1, length[0]);
    rel_steps_range(first_end[0], last_end[0]);
    save_results(cfg_sp);
    settled = settled && rel_match_all(0);
    rel_keep_set(0);
  end
  rel_poll = 1'b0;
  if (!settled) fail("clean retrains of the two placements never stored the same set twice");
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  if (rel_set[0][c][r][PGW_SLOT_CA] == rel_set[1][c][r][PGW_SLOT_CA])
    fail($sformatf("ch%0d rank%0d: both placements store CA0 %0d, a mix would not show", c, r,
                   rel_set[0][c][r][PGW_SLOT_CA]));
  $display("rel_store_abort: a retrain takes %0d clocks to placement 0 and %0d to placement 1",
           length[0], length[1]);
  for (k = 0; k < 2; k = k + 1)
    $display("rel_store_abort: the channels leave their last step %0d to %0d clocks after the fall of init_start for placement %0d",
             first_end[k], last_end[k], k);

  // Abort every channel at clocks spread from span before the end of the steps to span after,
  // because the result store write starts when a channel's training completes, whichever step
  // CH_STATE shows during the write
  stored = 0;
  counts[0] = 0;
  counts[1] = 0;
  counts[2] = 0;
  for (k = -span; k <= span; k = k + stride) begin
    target = 1 - stored;
    rel_place_eyes(target);
    from = (k < 0) ? first_end[target] : last_end[target];
    rel_retrain(from + k, seen);
    save_results(cfg_sp);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        match = rel_set_match(c, r);
        if (match < 0) begin
          fail($sformatf("ch%0d rank%0d: abort %0d clocks from the end of the steps left a set that is neither placement", c, r, k));
          counts[2] = counts[2] + 1;
        end else counts[match == target ? 1 : 0] = counts[match == target ? 1 : 0] + 1;
        if (r > 0 && rel_set_match(c, r) != rel_set_match(c, 0))
          fail($sformatf("ch%0d: ranks hold sets of different trainings after abort %0d", c, k));
      end
    end
    $display("rel_store_abort: abort %0d clocks from the end of the steps, training to placement %0d: ch0 rank0 holds placement %0d",
             k, target, rel_set_match(0, 0));

    // A restore loads exactly the stored set
    clear_irq();
    request_init_all(cfg_sp);
    wait_inits();
    check_codes_stored(cfg_sp, cfg_default_code, hv_boot(), $sformatf("after abort %0d", k),
                       checked, distinct);
    if (rel_set_match(0, 0) >= 0) stored = rel_set_match(0, 0);
  end
  $display("rel_store_abort: %0d ranks kept the old set, %0d hold the new one, %0d mixed",
           counts[0], counts[1], counts[2]);
  if (counts[0] == 0 || counts[1] == 0)
    fail("the aborts did not land on both sides of the store write");
endtask

// Wait for ch0 rank0 to show a VREF(CA) code in CBT and return the clocks since it entered CBT
task automatic rel_time_row(input integer code, output integer clocks);
  /*verilator no_inline_task*/
  integer entry;
  integer n;
  n = 0;
  while (!tb_pkg::dev_get(0, 0).cbt && n < 4000000) begin
    @(posedge clk);
    n = n + 1;
  end
  entry = cyc;
  while ((!tb_pkg::dev_get(0, 0).cbt || tb_pkg::dev_get(0, 0).vref_ca() != code) && n < 4000000) begin
    @(posedge clk);
    n = n + 1;
  end
  clocks = cyc - entry;
  if (n >= 4000000) fail($sformatf("VREF(CA) code %0d never reached in CBT", code));
endtask

// A watchdog expiry at the first or last row of a sweep that brackets the eye
task automatic test_rel_sweep_watchdog();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer code;
  integer clocks;
  integer v;
  string row;
  reg [31:0] state;
  config_random();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 0;
  if (!$value$plusargs("row=%s", row)) row = "first";
  cfg_retry = 0;
  config_list_vref(cfg_sp);
  cfg_boot_apart = 1'b1;
  cfg_vca_boot = cfg_vca_start;
  cfg_vdq_boot = cfg_vdq_start;
  cfg_hv_boot = cfg_hv_start;
  cfg_vca_step = 1;
  cfg_vca_start = cfg_vca_boot - 10;
  cfg_row_first = 0;
  cfg_row_last = 19;
  code = (row == "last") ? row_code(cfg_row_last) : row_code(cfg_row_first);
  $display("rel_sweep_watchdog: boot VREF(CA) %0d, rows %0d to %0d, expiry at the %0s row (code %0d), set point %0d",
           cfg_vca_boot, row_code(cfg_row_first), row_code(cfg_row_last), row, code, cfg_sp);

  // Train cleanly once and time the row from the CBT entry of ch0 rank0
  eyes_around(cfg_vca_boot, 6, 6);
  if (cfg_sp == 0) begin
    cold_start_all(1'b0);
    rel_time_row(code, clocks);
    wait_inits();
  end else begin
    clk_cold_start_sp1();
    save_results(0);
    save_results(1);
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
    clear_irq();
    clear_monitor(1'b0);
    request_init_all(1);
    rel_time_row(code, clocks);
    wait_inits();
    save_results(0);
    save_results(1);
  end
  $display("rel_sweep_watchdog: the %0s row's VREF(CA) holds %0d clocks after the CBT entry", row,
           clocks);

  // Run again with the CBT bound placed inside that row
  cfg_wdog[PGW_STEP_CBT] = clocks + 120;
  if (cfg_sp == 0) begin
    do_reset(8);
    record_power_on_vref();
    write_config();
    load_table();
    reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
    set_table_valid();
    clear_monitor(1'b1);
    request_init_all(0);
  end else begin
    reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), 32'(cfg_wdog[PGW_STEP_CBT]));
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
    clear_irq();
    clear_monitor(1'b0);
    request_init_all(1);
  end
  rel_time_row(code, clocks);
  wait_inits();

  // The devices left CBT with the committed VREF(CA) of the copy that the step wrote
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), state);
    $display("rel_sweep_watchdog: ch%0d CH_STATE 0x%08h", c, state);
    check_eq($sformatf("ch%0d failed", c), state[10], 1);
    check_eq($sformatf("ch%0d error", c), (state >> 16) & 'hF, PGW_ERR_WATCHDOG);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      check_eq($sformatf("ch%0d rank%0d device in CBT after the expiry", c, r),
               tb_pkg::dev_get(c, r).cbt, 0);
      v = clk_dev_field(c, r, cfg_sp, tb_pkg::F_VREF_CA);
      check_eq($sformatf("ch%0d rank%0d FSP %0d VREF(CA) after the expiry", c, r, cfg_sp), v,
               (cfg_sp == 0) ? cfg_vca_boot : saved_set[c][r][1][PGW_SLOT_VREF_CA]);
      if (cfg_sp == 1)
        check_eq($sformatf("ch%0d rank%0d FSP 0 VREF(CA) after the expiry", c, r),
                 clk_dev_field(c, r, 0, tb_pkg::F_VREF_CA), saved_set[c][r][0][PGW_SLOT_VREF_CA]);
    end
  end
  cfg_boot_apart = 1'b0;
endtask

task automatic run_rel_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "rel_step_en": test_rel_step_en();
    "rel_cbt_record": test_rel_cbt_record();
    "rel_cold_again": test_rel_cold_again();
    "rel_warm_stopped": test_rel_warm_stopped();
    "rel_store_abort": test_rel_store_abort();
    "rel_sweep_watchdog": test_rel_sweep_watchdog();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
