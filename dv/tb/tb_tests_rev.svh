// FSP copy, VREF mirror and CS lock-out tests

// FSP 1 fields at the first set point 1 request
integer rev_sw_cycle = -1;
integer rev_sw_vca[MAX_CH][MAX_RANK];
integer rev_sw_vdq[MAX_CH][MAX_RANK];
reg [MAX_CH-1:0] rev_sw_held;
reg rev_prev_req = 1'b0;

// Set point 1 requests and the reset state at the last
integer rev_sw_count = 0;
reg [MAX_CH-1:0] rev_sw_held_last;

always @(posedge clk) begin : rev_switch_watch
  integer c;
  integer r;
  if (clk_sp_req === 1'b1 && rev_prev_req !== 1'b1) begin
    rev_sw_count = rev_sw_count + 1;
    for (c = 0; c < NUM_CH; c = c + 1) rev_sw_held_last[c] = (phy_dfi_reset_n[c] !== 1'b1);
    if (rev_sw_cycle < 0) begin
      rev_sw_cycle = cyc;
      for (c = 0; c < NUM_CH; c = c + 1) begin
        rev_sw_held[c] = (phy_dfi_reset_n[c] !== 1'b1);
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          rev_sw_vca[c][r] = clk_dev_field(c, r, 1, tb_pkg::F_VREF_CA);
          rev_sw_vdq[c][r] = clk_dev_field(c, r, 1, tb_pkg::F_VREF_DQ);
        end
      end
    end
  end
  rev_prev_req = clk_sp_req;
end

task automatic rev_watch_clear();
  /*verilator no_inline_task*/
  rev_sw_cycle = -1;
  rev_sw_count = 0;
  rev_sw_held = '0;
  rev_sw_held_last = '0;
endtask

// Initial FSP 1 VREF fields
function automatic integer rev_init_vca();
  return init_list_field(1, tb_pkg::F_VREF_CA, VREF_CA_DEVICE_DEFAULT);
endfunction

function automatic integer rev_init_vdq();
  return init_list_field(1, tb_pkg::F_VREF_DQ, VREF_CA_DEVICE_DEFAULT);
endfunction

// Check FSP 1 at the first switch
task automatic rev_check_first_switch(input [NUM_CH-1:0] stored, input string when);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer want_ca;
  integer want_dq;
  if (rev_sw_cycle < 0) begin
    fail($sformatf("no request of the set point 1 clock %0s", when));
    return;
  end
  $display("rev: first request of the set point 1 clock %0s at cycle %0d", when, rev_sw_cycle);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (rev_sw_held[c]) begin
      $display("rev: ch%0d held in reset at that request", c);
      continue;
    end
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      want_ca = stored[c] ? saved_set[c][r][1][PGW_SLOT_VREF_CA] : rev_init_vca();
      want_dq = stored[c] ? saved_set[c][r][1][PGW_SLOT_VREF_DQ] : rev_init_vdq();
      $display("rev: ch%0d rank%0d FSP 1 VREF(CA) %0d VREF(DQ) %0d, expected %0d %0d (%0s)", c, r,
               rev_sw_vca[c][r], rev_sw_vdq[c][r], want_ca, want_dq,
               stored[c] ? "stored set" : "initial values");
      check_eq($sformatf("ch%0d rank%0d FSP 1 VREF(CA) before the first switch %0s", c, r, when),
               rev_sw_vca[c][r], want_ca);
      check_eq($sformatf("ch%0d rank%0d FSP 1 VREF(DQ) before the first switch %0s", c, r, when),
               rev_sw_vdq[c][r], want_dq);
    end
  end
endtask

// Count ranks whose copy would show
function automatic integer rev_stored_apart();
  integer c;
  integer r;
  integer apart;
  apart = 0;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  if (saved_set[c][r][1][PGW_SLOT_VREF_CA] != rev_init_vca()) apart = apart + 1;
  return apart;
endfunction

// Sweep rows clear of the initial FSP 1 VREF(CA)
task automatic rev_rows_off_init();
  /*verilator no_inline_task*/
  integer span;
  span = cfg_row_last - cfg_row_first + 1;
  while (row_code(cfg_row_first) <= rev_init_vca() && rev_init_vca() <= row_code(cfg_row_last)) begin
    cfg_row_first = cfg_row_first + span;
    cfg_row_last = cfg_row_last + span;
  end
endtask

// Train and keep both set points
task automatic rev_train_both();
  /*verilator no_inline_task*/
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  $display("rev: %0d of %0d ranks store a set point 1 VREF(CA) apart from the initial %0d",
           rev_stored_apart(), NUM_CH * NUM_RANK, rev_init_vca());
endtask

// Reset back to the set point 0 clock
task automatic rev_reset_to_sp0();
  /*verilator no_inline_task*/
  integer n;
  do_reset(8);
  n = 0;
  while ((clk_sp_cur !== 1'b0 || n < 2 * clk_entry(PGW_TBL_T_SW_MAX)) && n < 200000) begin
    @(posedge clk);
    n = n + 1;
  end
  check_eq("clk_sp_cur after the reset", clk_sp_cur, 0);
endtask

// First cold start naming set point 1
task automatic test_rev_fsp_first();
  /*verilator no_inline_task*/
  // Train before the reset when asked
  config_random();
  cfg_sp = 1;
  rev_rows_off_init();
  clk_eyes(6, 14);
  if ($test$plusargs("pretrain")) begin
    $display("rev_fsp_first: train both set points, then reset the block");
    rev_train_both();
    if (rev_stored_apart() == 0)
      fail("no stored set point 1 VREF(CA) differs from the initial value, a copy would not show");
    rev_reset_to_sp0();
  end

  // Start cold and check FSP 1 at the first switch
  rev_watch_clear();
  $display("rev_fsp_first: first cold start after reset naming set point 1");
  clk_cold_start_sp1();
  rev_check_first_switch('0, "in the first cold start");
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
endtask

// Check a failed channel held in reset
task automatic rev_check_held(input integer c, input integer err, input integer fail_step,
                              input bit aborted, input string when);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg [31:0] irq_status;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  $display("rev: ch%0d CH_STATE 0x%08h %0s", c, v, when);
  check_eq($sformatf("ch%0d done %0s", c, when), v[9], 1);
  check_eq($sformatf("ch%0d failed %0s", c, when), v[10], 1);
  check_eq($sformatf("ch%0d aborted %0s", c, when), v[11], aborted);
  check_eq($sformatf("ch%0d error %0s", c, when), (v >> 16) & 'hF, err);
  if (fail_step >= 0) check_eq($sformatf("ch%0d failed step %0s", c, when), (v >> 20) & 'hF, fail_step);
  check_eq($sformatf("ch%0d IRQ_STATUS failed bit %0s", c, when), irq_status[PGW_IRQ_FAIL_LSB+c], 1);
  check_eq($sformatf("ch%0d phy_dfi_reset_n %0s", c, when), phy_dfi_reset_n[c], 0);
endtask

// Check a restored channel
task automatic rev_check_restored(input integer c, input string when);
  /*verilator no_inline_task*/
  integer r;
  integer i;
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  $display("rev: ch%0d CH_STATE 0x%08h %0s", c, v, when);
  check_eq($sformatf("ch%0d done %0s", c, when), v[9], 1);
  check_eq($sformatf("ch%0d failed %0s", c, when), v[10], 0);
  check_eq($sformatf("ch%0d set point %0s", c, when), v[26], 1);
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][1][i];
    expect_slots(c, r, slot_buf);
    check_eq($sformatf("ch%0d rank%0d FSP 1 VREF(CA) %0s", c, r, when),
             clk_dev_field(c, r, 1, tb_pkg::F_VREF_CA), saved_set[c][r][1][PGW_SLOT_VREF_CA]);
  end
  check_phy_codes(c);
endtask

// Abort or watchdog expiry of the copy step
task automatic test_rev_fsp_copy();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer n;
  integer target;
  integer index;
  integer bound;
  integer err;
  integer step;
  integer abort_cycle;
  integer watch;
  string mode;
  bit via0;
  reg [NUM_CH-1:0] failing;
  reg [31:0] v;
  // Train both set points
  config_random();
  cfg_sp = 1;
  rev_rows_off_init();
  if (!$value$plusargs("mode=%s", mode)) mode = "abort";
  if (!$value$plusargs("copy_step=%d", step)) step = -1;
  clk_eyes(6, 14);
  rev_train_both();
  if (rev_stored_apart() == 0)
    fail("no stored set point 1 VREF(CA) differs from the initial value, a copy would not show");

  // Move to set point 0 when asked
  via0 = $test$plusargs("via0");
  if ($test$plusargs("from0") || via0) begin
    $display("rev_fsp_copy: %0s naming set point 0", via0 ? "cold start" : "change");
    if (via0)
      reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
    select_sp(0);
    clear_irq();
    request_init_all(0);
    wait_inits();
    select_sp(1);
  end

  // Check that the cold start left FSP 1 at the initial fields
  if (via0)
    for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
    check_eq($sformatf("ch%0d rank%0d FSP 1 VREF(CA) after the cold start naming set point 0", c, r),
             clk_dev_field(c, r, 1, tb_pkg::F_VREF_CA), rev_init_vca());

  // Set the copy bound or pick the aborted channel
  failing = '0;
  target = -1;
  if (!$value$plusargs("copy_err=%d", err)) err = PGW_ERR_RESET_HELD;
  if (mode == "none") begin
    $display("rev_fsp_copy: no fault");
  end else if (mode == "wdog") begin
    if (!$value$plusargs("copy_wdog=%d", index)) begin
      fail("no WDOG index of the copy step given (+copy_wdog)");
      return;
    end
    if (!$value$plusargs("copy_bound=%d", bound)) bound = 2;
    reg_write(PGW_REG_WDOG_BASE + 16'(4 * index), 32'(bound));
    reg_read(PGW_REG_WDOG_BASE + 16'(4 * index), v);
    check_eq($sformatf("WDOG[%0d] read back", index), v, bound);
    failing = '1;
    $display("rev_fsp_copy: copy step bound WDOG[%0d] %0d clocks", index, bound);
  end else begin
    if (!$value$plusargs("ch=%d", target)) begin
      target = $urandom_range(0, NUM_CH - 1);
      for (n = 0; n < NUM_CH; n = n + 1)
      if (saved_set[(target + n) % NUM_CH][0][1][PGW_SLOT_VREF_CA] != rev_init_vca()) begin
        target = (target + n) % NUM_CH;
        break;
      end
    end
    if (saved_set[target][0][1][PGW_SLOT_VREF_CA] == rev_init_vca())
      fail($sformatf("ch%0d rank0 stores the initial FSP 1 VREF(CA), its copy write would not show",
                     target));
    failing[target] = 1'b1;
  end

  // Name set point 1, cold unless the devices were just initialized
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  rev_watch_clear();
  if (!via0)
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  $display("rev_fsp_copy: %0s naming set point 1 at the set point %0d clock, %0s%0s",
           via0 ? "change" : "cold start", clk_sp_cur, mode,
           (target >= 0) ? $sformatf(" of ch%0d", target) : "");
  request_init_all(1);

  // Abort after the target's first field write
  abort_cycle = -1;
  if (target >= 0) begin
    // Wait for the device reset unless the devices were just initialized, then for the
    // initial field, then for the stored one
    n = 0;
    watch = via0 ? 1 : 0;
    while (n < 2000000 && watch < 3) begin
      @(posedge clk);
      n = n + 1;
      if (watch == 0 && phy_dfi_reset_n[target] !== 1'b1) watch = 1;
      if (watch == 1 && phy_dfi_reset_n[target] === 1'b1 &&
          clk_dev_field(target, 0, 1, tb_pkg::F_VREF_CA) == rev_init_vca())
        watch = 2;
      if (watch == 2 && clk_sp_cur === 1'b0 && phy_dfi_reset_n[target] === 1'b1 &&
          clk_dev_field(target, 0, 1, tb_pkg::F_VREF_CA) ==
          saved_set[target][0][1][PGW_SLOT_VREF_CA])
        watch = 3;
    end
    if (n >= 2000000) fail($sformatf("ch%0d never wrote its stored VREF(CA) into FSP 1", target));
    else begin
      abort_cycle = cyc;
      $display("rev_fsp_copy: ch%0d FSP 1 VREF(CA) of rank 0 written at cycle %0d, abort", target,
               cyc);
      reg_write(PGW_REG_ABORT, 32'(1 << target));
      $display("rev_fsp_copy: abort written at cycle %0d, %0d clocks after the field write", cyc,
               cyc - abort_cycle);
      reg_read(ch_reg(target, PGW_REG_CH_STATE), v);
      $display("rev_fsp_copy: ch%0d CH_STATE 0x%08h (step %0d) at cycle %0d", target, v, v[7:4],
               cyc);
    end
  end
  wait_inits();

  // Check every channel
  $display("rev_fsp_copy: %0d requests of the set point 1 clock", rev_sw_count);
  if (rev_sw_count == 0 && failing != '1) fail("no request of the set point 1 clock");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (failing[c]) begin
      if (rev_sw_count > 0)
        check_eq($sformatf("ch%0d held in reset at the last set point 1 request", c),
                 rev_sw_held_last[c], 1);
      rev_check_held(c, err, step, mode == "abort", "after the failed copy step");
    end else begin
      check_eq($sformatf("ch%0d held in reset at the last set point 1 request", c),
               rev_sw_held_last[c], 0);
      rev_check_restored(c, "after the cold start");
    end
  end
  if (rev_sw_count > 0) rev_check_first_switch({NUM_CH{1'b1}}, "after the copy step");
  clk_check_devices(1, failing);
  if (failing != '1) begin
    check_eq("clk_sp_cur at the end", clk_sp_cur, 1);
    check_results_saved(0, "after the cold start");
    check_results_saved(1, "after the cold start");
  end
endtask

// Change to set point 1 after the fallback
task automatic test_rev_fsp_fallback();
  /*verilator no_inline_task*/
  integer c;
  integer entry;
  integer probe;
  integer plan;
  integer trained;
  reg [31:0] v;
  // Train both set points
  config_random();
  cfg_sp = 1;
  rev_rows_off_init();
  cfg_retry = 0;
  clk_eyes(6, 14);
  rev_train_both();
  if (rev_stored_apart() == 0)
    fail("no stored set point 1 VREF(CA) differs from the initial value, a copy would not show");

  // Move to set point 0
  $display("rev_fsp_fallback: change to set point 0");
  select_sp(0);
  clear_irq();
  request_init_all(0);
  wait_inits();

  // Force the fallback at set point 0
  entry = timing(0, PGW_T_MRD) + timing(0, PGW_T_CACKEL) + timing(0, PGW_T_CAENT) + timing(
      0, PGW_T_DSTRAIN) + timing(0, PGW_T_DHTRAIN) + timing(0, PGW_T_VREFCA_LONG) +
      timing(0, PGW_T_CACD) + 20;
  probe = cfg_trials * (timing(0, PGW_T_CACD) + 1) + timing(0, PGW_T_ADR) + 10;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), 32'(entry + (5 * probe) / 2));
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'($urandom_range(1, 4)));
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  $display("rev_fsp_fallback: retrain set point 0 with WDOG[1] %0d and a cleanup bound of a few clocks",
           entry + (5 * probe) / 2);
  request_init_all(0);
  wait_inits();
  trained = 3;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("rev_fsp_fallback: ch%0d CH_STATE 0x%08h after the retrain", c, v);
    check_eq($sformatf("ch%0d error of the retrain", c), (v >> 16) & 'hF, PGW_ERR_CLEANUP_TIMEOUT);
    check_eq($sformatf("ch%0d phy_dfi_reset_n after the fallback", c), phy_dfi_reset_n[c], 1);
    trained = trained & integer'((v >> 24) & 3);
  end
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), PGW_RST_WDOG);
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), PGW_RST_WDOG);

  // Check the initialized devices
  for (c = 0; c < NUM_CH; c = c + 1) begin
    check_eq($sformatf("ch%0d rank0 FSP 1 VREF(CA) after the fallback", c),
             clk_dev_field(c, 0, 1, tb_pkg::F_VREF_CA), rev_init_vca());
  end

  // Request the change warm
  clk_expect(1'b0, 0, 1, trained, 1'b0, plan);
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  rev_watch_clear();
  select_sp(1);
  $display("rev_fsp_fallback: change to set point 1, trained flags %b", 2'(trained));
  request_init_all(1);
  wait_inits();
  clk_check_plan(plan);
  if ((trained & 2) != 0) begin
    rev_check_first_switch('1, "in the change after the fallback");
    for (c = 0; c < NUM_CH; c = c + 1) rev_check_restored(c, "after the change");
    clk_check_devices(1, '0);
    return;
  end

  // Start cold after a refused change
  if (rev_sw_count != 0) fail("a set point 1 request in a refused change");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d error of the refused change", c), (v >> 16) & 'hF,
             PGW_ERR_UNTRAINED);
  end
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  rev_watch_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  $display("rev_fsp_fallback: cold start naming set point 1 after the fallback");
  request_init_all(1);
  wait_inits();
  rev_check_first_switch('0, "in the cold start after the fallback");
  clk_check_cold_sp1({NUM_CH{1'b1}}, trained);
endtask

// VREF mirror

// Sweep around the boot VREF(CA)
task automatic rev_vref_config(input integer sp);
  /*verilator no_inline_task*/
  config_random();
  cfg_sp = sp;
  cfg_retry = 0;
  config_list_vref(sp);
  cfg_boot_apart = 1'b1;
  cfg_vca_boot = cfg_vca_start;
  cfg_vdq_boot = cfg_vdq_start;
  cfg_hv_boot = cfg_hv_start;
  cfg_vca_step = 1;
  cfg_vca_start = cfg_vca_boot - 10;
  cfg_row_first = 0;
  cfg_row_last = 19;
  eyes_around(cfg_vca_boot + 4, 8, 8);
  $display("rev: boot VREF(CA) %0d, rows %0d to %0d, eyes centred at %0d", cfg_vca_boot,
           row_code(cfg_row_first), row_code(cfg_row_last), cfg_vca_boot + 4);
endtask

// Require stored rows off the boot row
task automatic rev_require_apart(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  if (saved_set[c][r][sp][PGW_SLOT_VREF_CA] == cfg_vca_boot)
    fail($sformatf("ch%0d rank%0d stores the boot VREF(CA) %0d, a wrong restore would not show", c,
                   r, cfg_vca_boot));
endtask

// Device VREF(CA) before the step
integer rev_vca_before[MAX_CH][MAX_RANK];
integer rev_entry_fsp = -1;
reg rev_entry_seen[MAX_CH][MAX_RANK];
reg rev_exit_seen[MAX_CH][MAX_RANK];
integer rev_exits[MAX_CH][MAX_RANK];
integer rev_vca_exit[MAX_CH][MAX_RANK];
reg rev_prev_cbt[MAX_CH][MAX_RANK];

// Take each device's VREF(CA) at its first CBT entry of the run, because a run can restore the
// set point before its CBT step and so change the field before the step starts. Keep the field at
// the last exit, because a refresh leave exits CBT before the cleanup does.
always @(posedge clk) begin : rev_entry_watch
  integer c;
  integer r;
  bit now;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      now = tb_pkg::dev_get(c, r).cbt;

      // Let a VREF(CA) strobe whose settling time has passed reach the field first
      if (rev_entry_fsp >= 0) void'(tb_pkg::dev_get(c, r).vref_ca());
      if (rev_entry_fsp >= 0 && now && rev_prev_cbt[c][r] !== 1'b1 && !rev_entry_seen[c][r]) begin
        rev_entry_seen[c][r] = 1'b1;
        rev_vca_before[c][r] = clk_dev_field(c, r, rev_entry_fsp, tb_pkg::F_VREF_CA);
        $display("rev: ch%0d rank%0d enters CBT at cycle %0d with FSP %0d VREF(CA) %0d", c, r, cyc,
                 rev_entry_fsp, rev_vca_before[c][r]);
      end
      if (rev_entry_fsp >= 0 && !now && rev_prev_cbt[c][r] === 1'b1 && rev_entry_seen[c][r]) begin
        rev_exit_seen[c][r] = 1'b1;
        rev_exits[c][r] = rev_exits[c][r] + 1;
        rev_vca_exit[c][r] = clk_dev_field(c, r, rev_entry_fsp, tb_pkg::F_VREF_CA);
        $display("rev: ch%0d rank%0d leaves CBT at cycle %0d with FSP %0d VREF(CA) %0d (exit %0d)", c,
                 r, cyc, rev_entry_fsp, rev_vca_exit[c][r], rev_exits[c][r]);
      end
      rev_prev_cbt[c][r] = now;
    end
  end
end

task automatic rev_keep_vca(input integer fsp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    rev_entry_seen[c][r] = 1'b0;
    rev_exit_seen[c][r] = 1'b0;
    rev_exits[c][r] = 0;
    rev_vca_before[c][r] = clk_dev_field(c, r, fsp, tb_pkg::F_VREF_CA);
    $display("rev: ch%0d rank%0d FSP %0d VREF(CA) %0d at the start request", c, r, fsp,
             rev_vca_before[c][r]);
  end
  rev_entry_fsp = fsp;
endtask

// Abort a warm retrain in mid-sweep
task automatic rev_abort_in_sweep(input integer sp, input string when);
  /*verilator no_inline_task*/
  rev_keep_vca(sp);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  $display("rev: warm retrain of set point %0d %0s, abort at the VREF(CA) of row 3 (code %0d)", sp,
           when, row_code(3));
  request_init_all(sp);
  rev_abort_at_row(sp);
endtask

// Abort every channel once ch0 rank 0 is at the VREF(CA) of row 3 and check the VREF(CA) that
// each device leaves CBT with
task automatic rev_abort_at_row(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer row;
  integer clocks;
  reg [31:0] v;
  row = 3;
  rel_time_row(row_code(row), clocks);
  $display("rev: ch0 rank0 at row %0d %0d clocks after its CBT entry, abort at cycle %0d", row,
           clocks, cyc);
  reg_write(PGW_REG_ABORT, 32'((1 << NUM_CH) - 1));
  wait_inits();
  rev_entry_fsp = -1;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("rev: ch%0d CH_STATE 0x%08h after the abort", c, v);
    check_eq($sformatf("ch%0d aborted", c), v[11], 1);
    check_eq($sformatf("ch%0d error", c), (v >> 16) & 'hF, PGW_ERR_ABORTED);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      check_eq($sformatf("ch%0d rank%0d device in CBT after the abort", c, r),
               tb_pkg::dev_get(c, r).cbt, 0);
      if (!rev_entry_seen[c][r]) begin
        $display("rev: ch%0d rank%0d never entered CBT in the run", c, r);
        continue;
      end
      if (!rev_exit_seen[c][r]) begin
        fail($sformatf("ch%0d rank%0d never left CBT after the abort", c, r));
        continue;
      end
      $display("rev: ch%0d rank%0d FSP %0d VREF(CA) %0d at the last of %0d CBT exits, %0d at the entry, %0d at the end",
               c, r, sp, rev_vca_exit[c][r], rev_exits[c][r], rev_vca_before[c][r],
               clk_dev_field(c, r, sp, tb_pkg::F_VREF_CA));
      check_eq($sformatf("ch%0d rank%0d FSP %0d VREF(CA) at the CBT exit after the cleanup", c, r,
                         sp), rev_vca_exit[c][r], rev_vca_before[c][r]);
    end
  end
endtask

// Run one restore under a bound
task automatic rev_stopped_restore(input integer bound, output reg [MAX_CH-1:0] applied,
                                   output reg [MAX_CH-1:0] written);
  /*verilator no_inline_task*/
  integer c;
  integer i;
  integer k;
  integer code_state[MAX_CH];
  integer vref_state[MAX_CH];
  bit same;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(bound));
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  clear_irq();
  clear_monitor(1'b0);
  applied = '0;
  written = '0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    code_state[c] = 0;
    vref_state[c] = 0;
  end
  request_init_all(0);
  repeat (4) @(posedge clk);

  // Watch rank 0 of every channel
  while (mc_init_busy != '0) begin
    @(negedge clk);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      k = c * NUM_RANK;
      same = (phy_cs_code[k*7+:7] == 7'(saved_set[c][0][0][PGW_SLOT_CS]));
      for (i = 0; i < PGW_CA_W; i = i + 1)
      if (phy_ca_code[(k*6+i)*7+:7] != 7'(saved_set[c][0][0][PGW_SLOT_CA+i])) same = 1'b0;
      if (phy_dfi_reset_n[c] !== 1'b1) begin
        if (code_state[c] == 0) code_state[c] = 1;
        if (vref_state[c] == 0) vref_state[c] = 1;
      end
      if (code_state[c] == 1 && !same) code_state[c] = 2;
      if (code_state[c] == 2 && same) begin
        code_state[c] = 3;
        applied[c] = 1'b1;
      end
      if (vref_state[c] == 1 && phy_dfi_reset_n[c] === 1'b1 &&
          clk_dev_field(c, 0, 0, tb_pkg::F_VREF_CA) == cfg_vca_boot)
        vref_state[c] = 2;
      if (vref_state[c] == 2 &&
          clk_dev_field(c, 0, 0, tb_pkg::F_VREF_CA) == saved_set[c][0][0][PGW_SLOT_VREF_CA]) begin
        vref_state[c] = 3;
        written[c] = 1'b1;
      end
    end
  end
  for (c = 0; c < NUM_CH; c = c + 1)
  if (code_state[c] < 2 || vref_state[c] < 2)
    fail($sformatf("ch%0d: the cold start never left the stored codes (%0d) or never wrote the boot VREF(CA) (%0d)",
                   c, code_state[c], vref_state[c]));
  wait_inits();
  $display("rev: restore under WDOG[9] %0d: apply seen %b, VREF(CA) write seen %b", bound,
           applied, written);
endtask

// Start cold with the stored set of set point 0 and watch rank 0 of every channel take the
// defaults, then the stored codes, then the stored VREF(CA). With offset zero or more, abort every
// channel from that many clocks after ch0 took the defaults.
task automatic rev_restore_abort(input integer offset, output integer applied_at[MAX_CH],
                                 output integer written_at[MAX_CH]);
  /*verilator no_inline_task*/
  integer c;
  integer i;
  integer k;
  integer code_state[MAX_CH];
  integer defaults_at;
  integer aborted_at;
  reg [31:0] v;
  bit same;
  bit done;
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  clear_irq();
  clear_monitor(1'b0);
  for (c = 0; c < MAX_CH; c = c + 1) begin
    code_state[c] = 0;
    applied_at[c] = -1;
    written_at[c] = -1;
  end
  defaults_at = -1;
  aborted_at = -1;
  done = 1'b0;
  request_init_all(0);
  repeat (4) @(posedge clk);

  fork
    // Watch rank 0 of every channel
    begin
      while (mc_init_busy != '0) begin
        @(negedge clk);
        for (c = 0; c < NUM_CH; c = c + 1) begin
          k = c * NUM_RANK;
          same = (phy_cs_code[k*7+:7] == 7'(saved_set[c][0][0][PGW_SLOT_CS]));
          for (i = 0; i < PGW_CA_W; i = i + 1)
          if (phy_ca_code[(k*6+i)*7+:7] != 7'(saved_set[c][0][0][PGW_SLOT_CA+i])) same = 1'b0;
          if (code_state[c] == 0 && phy_dfi_reset_n[c] !== 1'b1) code_state[c] = 1;
          if (code_state[c] == 1 && phy_dfi_reset_n[c] === 1'b1 && !same) begin
            code_state[c] = 2;
            if (c == 0) defaults_at = cyc;
          end
          if (code_state[c] == 2 && same) begin
            code_state[c] = 3;
            applied_at[c] = cyc;
          end
          if (code_state[c] >= 1 && phy_dfi_reset_n[c] === 1'b1 && written_at[c] < 0 &&
              clk_dev_field(c, 0, 0, tb_pkg::F_VREF_CA) == saved_set[c][0][0][PGW_SLOT_VREF_CA])
            written_at[c] = cyc;
        end
      end
      done = 1'b1;
    end

    // Abort every channel at the offset
    begin
      while (!done && aborted_at < 0) begin
        @(negedge clk);
        if (offset >= 0 && defaults_at >= 0 && cyc >= defaults_at + offset) begin
          aborted_at = cyc;
          reg_write(PGW_REG_ABORT, 32'((1 << NUM_CH) - 1));
          reg_read(ch_reg(0, PGW_REG_CH_STATE), v);
          $display("rev_vref_restore: ch0 CH_STATE 0x%08h at cycle %0d, after the abort written from cycle %0d",
                   v, cyc, aborted_at);
        end
      end
    end
  join
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("rev_vref_restore: ch%0d took the stored codes at cycle %0d and the stored VREF(CA) at cycle %0d, ch0 took the defaults at cycle %0d, abort from cycle %0d, CH_STATE 0x%08h",
             c, applied_at[c], written_at[c], defaults_at, aborted_at, v);
  end
  if (defaults_at < 0 || applied_at[0] < 0 && offset < 0)
    fail("ch0 never left the stored codes or never took them again in the cold start");
  if (applied_at[0] >= 0) applied_at[0] = applied_at[0] - defaults_at;
  if (written_at[0] >= 0) written_at[0] = written_at[0] - defaults_at;
endtask

// Land an abort between the apply of ch0's stored codes and its VREF field writes, stepping the
// abort one clock earlier per cold start from the apply clock of a first run without abort
task automatic rev_abort_in_gap(output reg [MAX_CH-1:0] reached);
  /*verilator no_inline_task*/
  integer c;
  integer k;
  integer offset;
  integer apply;
  integer applied_at[MAX_CH];
  integer written_at[MAX_CH];
  reached = '0;
  rev_restore_abort(-1, applied_at, written_at);
  apply = applied_at[0];
  $display("rev_vref_restore: ch0 took the stored codes %0d clocks and the stored VREF(CA) %0d clocks after the defaults",
           apply, written_at[0]);
  for (k = 0; k <= 16 && apply >= 0; k = k + 1) begin
    offset = (apply - k > 0) ? apply - k : 0;
    rev_restore_abort(offset, applied_at, written_at);
    $display("rev_vref_restore: abort %0d clocks after the defaults, stored codes at %0d, stored VREF(CA) at %0d",
             offset, applied_at[0], written_at[0]);
    for (c = 0; c < NUM_CH; c = c + 1) reached[c] = (applied_at[c] >= 0) && (written_at[c] < 0);
    if (reached[0] || applied_at[0] < 0 || offset == 0) break;
  end
  for (c = 0; c < NUM_CH; c = c + 1)
  if (reached[c])
    $display("rev_vref_restore: ch%0d reached the gap, stopped after its apply and before its VREF field writes",
             c);
  else
    $display("rev_vref_restore: ch%0d not stopped between its apply and its VREF(CA) write", c);
  if (!reached[0])
    fail($sformatf("no abort lands between the apply and the VREF(CA) write of ch0 in %0d cold starts",
                   k + 2));
endtask

// Stopped restore, then aborted CBT
task automatic test_rev_vref_restore();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer i;
  integer lo;
  integer hi;
  integer mid;
  integer tries;
  integer early;
  bit apart;
  reg [MAX_CH-1:0] applied;
  reg [MAX_CH-1:0] written;
  reg [MAX_CH-1:0] reached;
  reg [31:0] v;
  string stop;
  if (!$value$plusargs("stop=%s", stop)) stop = "abort";

  // Train set point 0 cold
  rev_vref_config(0);
  cold_start_all(1'b0);
  wait_inits();
  check_trained(0, 1'b1);
  save_results(0);
  rev_require_apart(0);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    apart = 1'b0;
    for (i = 0; i < PGW_CA_W; i = i + 1)
    if (saved_set[c][0][0][PGW_SLOT_CA+i] != cfg_default_code) apart = 1'b1;
    if (saved_set[c][0][0][PGW_SLOT_CS] != cfg_default_code) apart = 1'b1;
    if (!apart) fail($sformatf("ch%0d rank0 stores the default codes, the apply would not show", c));
  end

  // Stop by a software abort, then abort the retrain
  if (stop == "abort") begin
    rev_abort_in_gap(reached);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
      $display("rev_vref_restore: ch%0d CH_STATE 0x%08h after the stopped restore", c, v);
      if (!reached[c]) continue;
      check_eq($sformatf("ch%0d aborted", c), v[11], 1);
      check_eq($sformatf("ch%0d error of the stopped restore", c), (v >> 16) & 'hF, PGW_ERR_ABORTED);
      check_eq($sformatf("ch%0d failed step of the stopped restore", c), (v >> 20) & 'hF,
               PGW_STEP_RESTORE);
      for (r = 0; r < NUM_RANK; r = r + 1)
      check_eq($sformatf("ch%0d rank%0d FSP 0 VREF(CA) after the stopped restore", c, r),
               clk_dev_field(c, r, 0, tb_pkg::F_VREF_CA), cfg_vca_boot);
    end
    rev_abort_in_sweep(0, "after the stopped restore");
    cfg_boot_apart = 1'b0;
    return;
  end

  // Halve the restore bound
  lo = 1;
  if (!$value$plusargs("restore_hi=%d", hi)) hi = 8192;
  tries = 0;
  early = -1;
  applied = '0;
  written = '0;
  while (lo <= hi && tries < 16) begin
    mid = (lo + hi) / 2;
    tries = tries + 1;
    rev_stopped_restore(mid, applied, written);
    if (applied[0] && !written[0]) break;
    if (applied[0]) hi = mid - 1;
    else begin
      lo = mid + 1;
      early = mid;
    end
  end

  // Go on from a restore stopped before its apply when no bound falls between
  if (!(applied[0] && !written[0])) begin
    fail($sformatf("no restore bound between the apply and the VREF(CA) write of ch0 in %0d runs",
                   tries));
    if (early < 0) return;

    // Keep clear of the apply, whose clock moves by a few clocks from one start to the next
    mid = (early > 16) ? early - 16 : 1;
    $display("rev_vref_restore: the rest runs after a restore stopped before its apply");
    rev_stopped_restore(mid, applied, written);
    if (applied[0]) begin
      fail($sformatf("WDOG[9] %0d no longer stops the restore of ch0 before its apply", mid));
      return;
    end
  end
  for (c = 1; c < NUM_CH; c = c + 1)
  if (!(applied[c] && !written[c]))
    $display("rev_vref_restore: ch%0d restore not stopped between its apply and its VREF(CA) write (apply %0d, write %0d)",
             c, applied[c], written[c]);

  // Check the stopped restore, then abort the retrain
  $display("rev_vref_restore: WDOG[9] %0d, apply seen %b, VREF(CA) write seen %b (run %0d)", mid,
           applied, written, tries);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("rev_vref_restore: ch%0d CH_STATE 0x%08h after the stopped restore", c, v);
    check_eq($sformatf("ch%0d error of the stopped restore", c), (v >> 16) & 'hF, PGW_ERR_WATCHDOG);
    check_eq($sformatf("ch%0d failed step of the stopped restore", c), (v >> 20) & 'hF,
             PGW_STEP_RESTORE);
    if (c == 0)
      check_eq("ch0 rank0 FSP 0 VREF(CA) after the stopped restore",
               clk_dev_field(0, 0, 0, tb_pkg::F_VREF_CA), cfg_vca_boot);
  end
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), PGW_RST_WDOG);
  rev_abort_in_sweep(0, "after the stopped restore");
  cfg_boot_apart = 1'b0;
endtask

// Aborted warm retrain after cold training
task automatic test_rev_vref_warm();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer sp;
  // Train cold, then abort the warm retrain
  if (!$value$plusargs("sp=%d", sp)) sp = 0;
  rev_vref_config(sp);
  if (sp == 0) begin
    cold_start_all(1'b0);
    wait_inits();
    check_trained(0, 1'b1);
  end else begin
    clk_cold_start_sp1();
  end
  save_results(0);
  save_results(1);
  rev_require_apart(sp);
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  check_eq($sformatf("ch%0d rank%0d FSP %0d VREF(CA) after the cold training", c, r, sp),
           clk_dev_field(c, r, sp, tb_pkg::F_VREF_CA), saved_set[c][r][sp][PGW_SLOT_VREF_CA]);
  rev_abort_in_sweep(sp, "after the cold training");
  if (sp == 1)
    for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
    check_eq($sformatf("ch%0d rank%0d FSP 0 VREF(CA) after the cleanup", c, r),
             clk_dev_field(c, r, 0, tb_pkg::F_VREF_CA), saved_set[c][r][0][PGW_SLOT_VREF_CA]);
  cfg_boot_apart = 1'b0;
endtask

// CS lock-out

// Pulses whose slot lost the pattern
bit rev_slot_broken[longint];
integer rev_slot_left[MAX_CH][MAX_RANK];
reg [5:0] rev_slot_pattern[MAX_CH][MAX_RANK];
longint rev_slot_key[MAX_CH][MAX_RANK];

initial begin : rev_slot_init
  integer c;
  integer r;
  for (c = 0; c < MAX_CH; c = c + 1) for (r = 0; r < MAX_RANK; r = r + 1) rev_slot_left[c][r] = 0;
end

function automatic longint rev_pulse_key(input integer c, input integer r, input integer at);
  return (longint'(c * MAX_RANK + r) << 32) | longint'(at);
endfunction

// Watch each pulse's tCACD slot
always @(negedge clk) begin : rev_slot_monitor
  integer c;
  integer r;
  integer p;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (rev_slot_left[c][r] > 0) begin
        for (p = 0; p < PGW_PHASES; p = p + 1)
        if (phy_dfi_address[c*PGW_ADDR_W+p*6+:6] !== rev_slot_pattern[c][r])
          rev_slot_broken[rev_slot_key[c][r]] = 1'b1;
        rev_slot_left[c][r] = rev_slot_left[c][r] - 1;
      end
      if (monitor_on && phy_dfi_reset_n[c] === 1'b1 && phy_dfi_cke[c*CMD_W+r] === 1'b0 &&
          phy_dfi_cs[c*CMD_W+r] === 1'b1) begin
        rev_slot_pattern[c][r] = phy_dfi_address[c*PGW_ADDR_W+:6];
        rev_slot_key[c][r] = rev_pulse_key(c, r, cyc);
        rev_slot_left[c][r] = timing(tb_pkg::clk_sp, PGW_T_CACD) - 1;
      end
    end
  end
end

// CS pulse totals
integer rev_cs_pulses;
integer rev_cs_locked;
integer rev_cs_locked_scored;
integer rev_cs_slot_broken;
integer rev_cs_unscored;
integer rev_cs_unscored_missed;
integer rev_cs_primes_missed;

task automatic rev_cs_clear();
  /*verilator no_inline_task*/
  rev_cs_pulses = 0;
  rev_cs_locked = 0;
  rev_cs_locked_scored = 0;
  rev_cs_slot_broken = 0;
  rev_cs_unscored = 0;
  rev_cs_unscored_missed = 0;
  rev_cs_primes_missed = 0;
  rev_slot_broken.delete();
endtask

// Walk one rank's CS pulses. Run cbt2d_analyse first, because it names each pulse's phase. Each
// CS pulse is judged against the lanes as the PHY presents them at the pulse's clock, and those are
// checked against the lanes rebuilt from the device model, which clears them at every CBT entry
// and return and keeps them on a missed pulse.
task automatic rev_cs_walk(input integer c, input integer r);
  /*verilator no_inline_task*/
  integer idx[$];
  integer tix[$];
  integer rix[$];
  integer i;
  integer k;
  integer n;
  integer rp;
  integer lanes;
  integer rebuilt;
  integer session_now;
  integer phase;
  integer kind;
  integer printed;
  bit returned;
  bit cs_pulse;
  pulse_t pl;
  tb_pkg::cbt_trial_t trial;
  for (i = 0; i < pulses.size(); i = i + 1)
  if (integer'(pulses[i].ch) == c && integer'(pulses[i].rank) == r) idx.push_back(i);
  for (i = 0; i < tb_pkg::cbt_trials.size(); i = i + 1)
  if (integer'(tb_pkg::cbt_trials[i].ch) == c && integer'(tb_pkg::cbt_trials[i].rank) == r)
    tix.push_back(i);
  for (i = 0; i < cbt_return_log.size(); i = i + 1)
  if (integer'(cbt_return_log[i] >> 32) == c * MAX_RANK + r)
    rix.push_back(integer'(cbt_return_log[i][31:0]));
  n = (idx.size() < tix.size()) ? idx.size() : tix.size();
  if (idx.size() != tix.size())
    fail($sformatf("ch%0d rank%0d: %0d pulses at the PHY, %0d seen by the device", c, r,
                   idx.size(), tix.size()));
  rebuilt = 0;
  session_now = -1;
  rp = 0;
  printed = 0;
  for (k = 0; k < n; k = k + 1) begin
    pl = pulses[idx[k]];
    trial = tb_pkg::cbt_trials[tix[k]];
    returned = 1'b0;
    while (rp < rix.size() && rix[rp] <= integer'(pl.cyc)) begin
      returned = 1'b1;
      rp = rp + 1;
    end
    if (integer'(pl.session) != session_now || returned) rebuilt = 0;
    if (integer'(pl.session) != session_now) session_now = integer'(pl.session);
    lanes = cbt2d_feedback(pl.lanes);

    // Cross-check the rebuilt lanes
    if (!trial.cs_pass && trial.captured != rebuilt) begin
      fail($sformatf("ch%0d rank%0d pulse %0d: lanes rebuilt as %b, the device holds %b", c, r, k,
                     6'(rebuilt), 6'(trial.captured)));
      rebuilt = trial.captured;
    end
    phase = cbt2d_pulse_phase.exists(idx[k]) ? cbt2d_pulse_phase[idx[k]] : -1;
    kind = cbt2d_pulse_kind.exists(idx[k]) ? cbt2d_pulse_kind[idx[k]] : -1;
    cs_pulse = returned || kind == CBT2D_KIND_SCORED || kind == CBT2D_KIND_PRIMING ||
        kind == CBT2D_KIND_UNSCORED;
    if (phase < 0 || kind < 0)
      fail($sformatf("ch%0d rank%0d pulse %0d has no phase from the model", c, r, k));
    if (cs_pulse && lanes != rebuilt)
      fail($sformatf("ch%0d rank%0d pulse %0d at cycle %0d: the PHY presents lanes %b, the device model holds %b",
                     c, r, k, integer'(pl.cyc), 6'(lanes), 6'(rebuilt)));
    if (cs_pulse) begin
      rev_cs_pulses = rev_cs_pulses + 1;
      if (kind == CBT2D_KIND_UNSCORED) begin
        rev_cs_unscored = rev_cs_unscored + 1;
        if (!trial.cs_pass) rev_cs_unscored_missed = rev_cs_unscored_missed + 1;
      end
      if (phase == CBT2D_PHASE_PRIME && kind == CBT2D_KIND_PRIMING && !trial.cs_pass)
        rev_cs_primes_missed = rev_cs_primes_missed + 1;
      if (integer'(pl.pattern) == lanes) begin
        rev_cs_locked = rev_cs_locked + 1;
        if (kind == CBT2D_KIND_SCORED) rev_cs_locked_scored = rev_cs_locked_scored + 1;
        if (printed < 8)
          $display("rev_cs: ch%0d rank%0d pulse %0d at cycle %0d (%0s%0s) carries %b, the lanes hold %b from pulse %0d (%0s)",
                   c, r, k, integer'(pl.cyc), cbt2d_phase_name(phase),
                   kind == CBT2D_KIND_UNSCORED ? ", unscored" :
                   kind == CBT2D_KIND_PRIMING ? ", priming" : "", pl.pattern, 6'(lanes), k - 1,
                   (k > 0 && cbt2d_pulse_phase.exists(idx[k-1])) ?
                   cbt2d_phase_name(cbt2d_pulse_phase[idx[k-1]]) : "none");
        printed = printed + 1;
      end
      if (rev_slot_broken.exists(rev_pulse_key(c, r, integer'(pl.cyc))))
        rev_cs_slot_broken = rev_cs_slot_broken + 1;
    end
    rebuilt = trial.captured;
  end
endtask

// Judge the CS pulse totals
task automatic rev_cs_judge(input bit need_unscored_miss);
  /*verilator no_inline_task*/
  $display("rev_cs: %0d CS pulses, %0d whose pattern equals the lanes (%0d scored), %0d whose CA left the pattern within tCACD",
           rev_cs_pulses, rev_cs_locked, rev_cs_locked_scored, rev_cs_slot_broken);
  $display("rev_cs: %0d priming pulses missed, %0d unscored pulses after a refresh leave, %0d of them missed",
           rev_cs_primes_missed, rev_cs_unscored, rev_cs_unscored_missed);
  if (rev_cs_pulses == 0) fail("no CS pulse was checked");
  if (rev_cs_locked_scored != 0)
    fail($sformatf("%0d scored CS pulses carry the pattern that the feedback lanes hold",
                   rev_cs_locked_scored));
  if (rev_cs_locked != rev_cs_locked_scored)
    fail($sformatf("%0d priming or unscored CS pulses carry the pattern that the feedback lanes hold",
                   rev_cs_locked - rev_cs_locked_scored));
  if (rev_cs_slot_broken != 0)
    fail($sformatf("%0d CS pulses lose their CA pattern within their tCACD slot",
                   rev_cs_slot_broken));
  if (need_unscored_miss && rev_cs_unscored_missed == 0)
    fail("no unscored pulse after a refresh leave was missed, the lock-out case was not reached");
  if (!need_unscored_miss && rev_cs_primes_missed == 0)
    fail("no priming pulse was missed, the lock-out case was not reached");
endtask

// Judge CS accuracy
task automatic rev_cs_accuracy(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer code;
  integer hits;
  reg [31:0] v;
  q_true_sp = sp;
  phy_query();
  q_true_sp = -1;
  hits = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    if (v[10] || !v[9]) begin
      fail($sformatf("ch%0d training failed: CH_STATE 0x%08h", c, v));
      continue;
    end
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      reg_read(results_addr(c, r, sp, PGW_SLOT_CS), v);
      code = integer'(v);
      $display("rev_cs: ch%0d rank%0d CS %0d, true centre %0d", c, r, code,
               q_true_centre[c][r][EYE_CS]);
      if (code - q_true_centre[c][r][EYE_CS] > ACCURACY_TAPS ||
          q_true_centre[c][r][EYE_CS] - code > ACCURACY_TAPS)
        fail($sformatf("ch%0d rank%0d CS %0d, true centre %0d, more than %0d taps apart", c, r,
                       code, q_true_centre[c][r][EYE_CS], ACCURACY_TAPS));
      else hits = hits + 1;
    end
  end
  $display("rev_cs: CS of %0d of %0d ranks within %0d taps", hits, NUM_CH * NUM_RANK,
           ACCURACY_TAPS);
endtask

// Cold start with a missed priming pulse
task automatic test_rev_cs_cold();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer width;
  integer centre;
  cbt2d_t m;
  // Move set point 1's CS eye off the start code
  config_defaults();
  cfg_sp = 1;
  void'($value$plusargs("cs_pattern=%d", cfg_cs_pattern));
  cfg_seed_code = cfg_default_code;
  clk_eyes(0, 6);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      width = $urandom_range(36, 44);
      centre = width / 2 + 12;
      centre = cfg_default_code + (($urandom_range(0, 1) == 0) ? -centre : centre);
      add_eye(c, r, EYE_CS, 1, centre, width, eye_vref_centre(), 127);
      $display("rev_cs_cold: ch%0d rank%0d set point 1 CS eye %0d taps wide at %0d", c, r, width,
               centre);
    end
  end
  apply_eyes();

  // Train both set points cold
  $display("rev_cs_cold: CS_PATTERN 0x%02h, cold start naming set point 1", cfg_cs_pattern);
  rev_cs_clear();
  clk_cold_start_sp1();
  rev_cs_accuracy(1);

  // Replay and walk the set point 1 pulses
  clk_expect_start_sp1();
  clk_pulses_keep(1);
  cbt2d_pulse_phase.delete();
  cbt2d_pulse_kind.delete();
  cbt2d_pulse_mask.delete();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cbt2d_analyse(c, r, m);
      if (m.mismatches != 0)
        fail($sformatf("ch%0d rank%0d: %0d CBT pulses differ from the model", c, r, m.mismatches));
      rev_cs_walk(c, r);
    end
  end
  clk_pulses_restore();
  clk_start_set = 1'b0;
  rev_cs_judge(1'b0);
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
endtask

// Warm retrain with refresh leaves. CS centering is seeded outside a narrow CS eye, so that a leave
// can follow a missed probe and its unscored pulse is then missed too.
task automatic test_rev_cs_warm();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer rate;
  integer limit;
  integer width;
  integer returns;
  integer returns_start[MAX_CH][MAX_RANK];
  reg [31:0] v;
  cbt2d_t m;
  // Train set point 0 cold with narrow CS eyes
  config_defaults();
  cfg_sp = 0;
  void'($value$plusargs("cs_pattern=%d", cfg_cs_pattern));
  if (!$value$plusargs("rate=%d", rate)) rate = 3;
  if (!$value$plusargs("postpone=%d", limit)) limit = 2;
  if (!$value$plusargs("width=%d", width)) width = 24;
  config_list_vref(0);
  cfg_row_first = 0;
  cfg_row_last = 3;
  cfg_seed_code = cfg_default_code;
  eyes_normal();
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  add_eye(c, r, EYE_CS, 0, cfg_default_code - 2 + $urandom_range(0, 4), width, eye_vref_centre(),
          127);
  $display("rev_cs_warm: CS_PATTERN 0x%02h, CS eyes %0d taps wide, cold start at set point 0",
           cfg_cs_pattern, width);
  apply_eyes();
  cold_start_all(1'b0);
  wait_inits();
  check_trained(0, 1'b1);
  save_results(0);

  // Retrain warm from an outside seed
  cfg_seed_code = cfg_default_code + width / 2 + 10;
  reg_write(PGW_REG_CBT_CFG, cbt_cfg_value());
  tb_pkg::tbl[DQT_TBL_REF_POSTPONE] = limit;
  reg_write(PGW_REG_TABLE_BASE + 16'(4 * DQT_TBL_REF_POSTPONE), 32'(limit));
  for (c = 0; c < NUM_CH; c = c + 1) set_ref_rate_all(c, rate);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  rev_cs_clear();
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1) returns_start[c][r] = cbt_returns[c][r];
  $display("rev_cs_warm: warm retrain, CS seed %0d, MR4 refresh rate %0d, postponement limit %0d",
           cfg_seed_code, rate, limit);
  request_init_all(0);
  wait_inits();

  // Count the returns and judge CS
  returns = 0;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1) returns = returns + cbt_returns[c][r] - returns_start[c][r];
  $display("rev_cs_warm: %0d returns to CBT after a refresh leave", returns);
  if (returns == 0) fail("CBT never left for refresh in the warm retrain");
  rev_cs_accuracy(0);

  // Replay and walk the warm pulses
  cbt2d_expect_from_pulses();
  cbt2d_pulse_phase.delete();
  cbt2d_pulse_kind.delete();
  cbt2d_pulse_mask.delete();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cbt2d_analyse(c, r, m);
      if (m.sessions != 1)
        fail($sformatf("ch%0d rank%0d: %0d CBT sessions in the model, expected 1", c, r,
                       m.sessions));
      if (m.mismatches != 0)
        fail($sformatf("ch%0d rank%0d: %0d CBT pulses differ from the model", c, r, m.mismatches));
      if (m.complete) cbt2d_check_results(c, r, 0, m);
      rev_cs_walk(c, r);
    end
  end
  rev_cs_judge(1'b1);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("rev_cs_warm: ch%0d CH_STATE 0x%08h", c, v);
  end
endtask

task automatic run_rev_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "rev_fsp_first": test_rev_fsp_first();
    "rev_fsp_copy": test_rev_fsp_copy();
    "rev_fsp_fallback": test_rev_fsp_fallback();
    "rev_vref_restore": test_rev_vref_restore();
    "rev_vref_warm": test_rev_vref_warm();
    "rev_cs_cold": test_rev_cs_cold();
    "rev_cs_warm": test_rev_cs_warm();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
