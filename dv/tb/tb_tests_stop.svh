// Stop tests of restores and the FSP copy step

localparam integer STOP_CMD_CLOCKS = 64;
localparam real STOP_DRIVE_DELAY = 0.2;
localparam integer STOP_TIMEOUT = 3000000;

// Controller commands

// Planned controller clocks of each channel, which overwrite the controller model's idle values
reg [PGW_ADDR_W-1:0] stop_cmd_address[MAX_CH][STOP_CMD_CLOCKS];
reg [CMD_W-1:0] stop_cmd_cs[MAX_CH][STOP_CMD_CLOCKS];
reg [PGW_PHASES-1:0] stop_cmd_wren[MAX_CH][STOP_CMD_CLOCKS];
integer stop_cmd_length[MAX_CH];
reg [MAX_CH-1:0] stop_cmd_done = '0;
event stop_cmd_ev;

genvar stop_g;
generate
  for (stop_g = 0; stop_g < NUM_CH; stop_g = stop_g + 1) begin : g_stop_cmd
    always @(stop_cmd_ev) begin : stop_cmd_driver
      integer k;
      for (k = 0; k < stop_cmd_length[stop_g]; k = k + 1) begin
        @(posedge clk);
        #(STOP_DRIVE_DELAY);
        g_ch[stop_g].mc.mc_dfi_address <= stop_cmd_address[stop_g][k];
        g_ch[stop_g].mc.mc_dfi_cs <= stop_cmd_cs[stop_g][k];
        g_ch[stop_g].mc.mc_dfi_wrdata_en <= stop_cmd_wren[stop_g][k];
      end
      stop_cmd_done[stop_g] = 1'b1;
    end
  end
endgenerate

// Put one command on the four phases of a planned clock
task automatic stop_cmd_put(input integer c, input integer k, input integer rank,
                            input [5:0] first, input [5:0] second, input [5:0] third,
                            input [5:0] fourth, input bit two_parts);
  /*verilator no_inline_task*/
  stop_cmd_address[c][k][0+:6] = first;
  stop_cmd_address[c][k][6+:6] = second;
  stop_cmd_address[c][k][12+:6] = third;
  stop_cmd_address[c][k][18+:6] = fourth;
  stop_cmd_cs[c][k][0*NUM_RANK+rank] = 1'b1;
  if (two_parts) stop_cmd_cs[c][k][2*NUM_RANK+rank] = 1'b1;
endtask

// Plan ACT, WR and PRE on rank 0, then a REFab of every rank
task automatic stop_cmd_plan(input integer c);
  /*verilator no_inline_task*/
  integer k;
  integer r;
  integer bank;
  integer col;
  reg [15:0] row;
  for (k = 0; k < STOP_CMD_CLOCKS; k = k + 1) begin
    stop_cmd_address[c][k] = PGW_ADDR_W'({$urandom, $urandom});
    stop_cmd_cs[c][k] = '0;
    stop_cmd_wren[c][k] = '0;
  end
  bank = $urandom_range(0, 7);
  row = 16'($urandom);
  col = $urandom_range(0, 255) << 2;
  stop_cmd_put(c, 0, 0, {row[15:12], 2'b01}, {row[11], row[10], 1'b0, 3'(bank)}, {row[9:6], 2'b11},
               row[5:0], 1'b1);
  stop_cmd_put(c, 12, 0, PGW_CA_WR1_A, {1'b0, 1'(col >> 9), 1'b0, 3'(bank)},
               PGW_CA_CAS2_A | {1'(col >> 8), 5'b0}, 6'(col >> 2), 1'b1);
  stop_cmd_wren[c][15] = '1;
  stop_cmd_put(c, 40, 0, PGW_CA_PRE_A | 6'b100000, 6'($urandom), 6'($urandom), 6'($urandom), 1'b0);
  for (r = 0; r < NUM_RANK; r = r + 1)
    stop_cmd_put(c, 52 + r, r, PGW_CA_REF_A | 6'b100000, 6'($urandom), 6'($urandom), 6'($urandom),
                 1'b0);
  stop_cmd_length[c] = 52 + NUM_RANK + 1;
endtask

// Clocks with CS high at the PHY side in MC, per channel
integer stop_mc_cs_clocks[MAX_CH] = '{default: 0};

always @(negedge clk) begin : stop_cs_count
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1)
    if (monitor_on && mc_dfi_init_complete[c] === 1'b1 && phy_dfi_cs[c*CMD_W+:CMD_W] !== '0)
      stop_mc_cs_clocks[c] = stop_mc_cs_clocks[c] + 1;
end

// Send the plan on every channel and check that no device reports a decode fault. Devices held
// in reset count the CS clocks instead of reporting them, because CS passes to them in MC.
task automatic stop_send_traffic(input [NUM_CH-1:0] held, input string when);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer n;
  integer cs_before[MAX_CH];
  integer reset_cs_before[MAX_CH][MAX_RANK];
  integer errors_before[MAX_CH];
  integer eye_before[MAX_CH][MAX_RANK];
  integer reset_cs;
  tb_pkg::tb_dev_state st;
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    stop_cmd_plan(c);
    cs_before[c] = stop_mc_cs_clocks[c];
    errors_before[c] = q_dev_errors[c];
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      st = tb_pkg::dev_get(c, r);
      st.reset_cs_ok = held[c];
      reset_cs_before[c][r] = st.reset_cs_clocks;
      eye_before[c][r] = st.rule_hits.exists("CMD_EYE") ? st.rule_hits["CMD_EYE"] : 0;
    end
  end
  $display("stop: ACT, WR, PRE and REFab on every channel %0s", when);
  stop_cmd_done = '0;
  ->stop_cmd_ev;
  n = 0;
  while (stop_cmd_done != {NUM_CH{1'b1}} && n < 1000) begin
    @(posedge clk);
    n = n + 1;
  end
  repeat (timing(tb_pkg::clk_sp, PGW_T_RFCAB) + 8) @(posedge clk);

  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("stop: ch%0d %0d command clocks at the PHY side in MC %0s", c,
             stop_mc_cs_clocks[c] - cs_before[c], when);
    check_eq($sformatf("ch%0d command clocks passed to the PHY %0s", c, when),
             stop_mc_cs_clocks[c] - cs_before[c], 3 + NUM_RANK);
    check_eq($sformatf("ch%0d device model errors in the traffic %0s", c, when),
             q_dev_errors[c] - errors_before[c], 0);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      st = tb_pkg::dev_get(c, r);
      reset_cs = st.reset_cs_clocks - reset_cs_before[c][r];
      st.reset_cs_ok = 1'b0;
      $display("stop: ch%0d rank%0d %0s, %0d CS clocks in reset", c, r,
               st.in_reset ? "in reset" : "out of reset", reset_cs);
      check_eq($sformatf("ch%0d rank%0d commands it could not decode %0s", c, r, when),
               (st.rule_hits.exists("CMD_EYE") ? st.rule_hits["CMD_EYE"] : 0) - eye_before[c][r],
               0);
      if (held[c]) check_eq($sformatf("ch%0d rank%0d device in reset %0s", c, r, when),
                            st.in_reset, 1);
    end
  end
endtask

// Reset hold

// Channels whose devices must stay in reset, checked every clock
reg [MAX_CH-1:0] stop_hold_on = '0;
integer stop_hold_errors[MAX_CH] = '{default: 0};
integer stop_hold_clocks[MAX_CH] = '{default: 0};

always @(negedge clk) begin : stop_hold_watch
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (monitor_on && stop_hold_on[c]) begin
      stop_hold_clocks[c] = stop_hold_clocks[c] + 1;
      if (phy_dfi_reset_n[c] !== 1'b0 || phy_dfi_cke[c*CMD_W+:CMD_W] !== '0) begin
        if (stop_hold_errors[c] == 0)
          $display("ERROR ch%0d held devices see phy_dfi_reset_n %b and phy_dfi_cke %b at cycle %0d",
                   c, phy_dfi_reset_n[c], phy_dfi_cke[c*CMD_W+:CMD_W], cyc);
        stop_hold_errors[c] = stop_hold_errors[c] + 1;
      end
    end
  end
end

// Stop watching and count the clocks that broke the hold as errors
task automatic stop_hold_end(input string when);
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!stop_hold_on[c]) continue;
    $display("stop: ch%0d hold watched for %0d clocks %0s, %0d of them broken", c,
             stop_hold_clocks[c], when, stop_hold_errors[c]);
    check_eq($sformatf("ch%0d clocks with the held devices out of reset or CKE high %0s", c, when),
             stop_hold_errors[c], 0);
    stop_hold_errors[c] = 0;
    stop_hold_clocks[c] = 0;
  end
  stop_hold_on = '0;
endtask

// Starts

// Raise init_start for a number of clocks on the channels of a mask, naming a set point, and
// return the clock of the fall
task automatic stop_start(input [NUM_CH-1:0] mask, input integer sp, input integer hold,
                          output integer fall);
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) if (mask[c]) mc_freq[c] <= sp[0];
  repeat (2) @(posedge clk);
  #(STOP_DRIVE_DELAY);
  mc_force_start <= NUM_CH'(mask);
  repeat (hold) @(posedge clk);
  #(STOP_DRIVE_DELAY);
  mc_force_start <= '0;
  @(negedge clk);
  fall = cyc;
endtask

// Wait until every channel of a mask has raised init_complete again
task automatic stop_wait_complete(input [NUM_CH-1:0] mask, input string when);
  /*verilator no_inline_task*/
  integer c;
  integer n;
  n = 0;
  while ((mc_dfi_init_complete & NUM_CH'(mask)) != NUM_CH'(mask) && n < STOP_TIMEOUT) begin
    @(negedge clk);
    n = n + 1;
  end
  if (n >= STOP_TIMEOUT)
    fail($sformatf("init_complete %b within %0d clocks %0s", mc_dfi_init_complete, STOP_TIMEOUT,
                   when));
  repeat (2) @(posedge clk);
endtask

// Status checks

function automatic string stop_state_text(input [31:0] v);
  return $sformatf("OWN %0d STEP %0d done %0d failed %0d aborted %0d ERR %0d FAIL_STEP %0d TRAINED %b SP %0d",
                   v[1:0], v[7:4], v[9], v[10], v[11], v[19:16], v[23:20], v[25:24], v[26]);
endfunction

// Check a channel that completed with its devices held in reset after a stopped restore or copy
task automatic stop_check_held(input integer c, input integer sp, input integer fail_step,
                               input bit aborted, input string when);
  /*verilator no_inline_task*/
  integer r;
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  $display("stop: ch%0d CH_STATE 0x%08h (%0s) %0s", c, v, stop_state_text(v), when);
  rev_check_held(c, PGW_ERR_RESET_HELD, fail_step, aborted, when);
  check_eq($sformatf("ch%0d ownership %0s", c, when), v[1:0], PGW_OWN_MC);
  check_eq($sformatf("ch%0d trained set points %0s", c, when), v[25:24], 3);
  check_eq($sformatf("ch%0d set point %0s", c, when), v[26], sp);
  check_eq($sformatf("ch%0d phy_dfi_cke %0s", c, when), phy_dfi_cke[c*CMD_W+:CMD_W], 0);
  for (r = 0; r < NUM_RANK; r = r + 1)
    check_eq($sformatf("ch%0d rank%0d device in reset %0s", c, r, when),
             tb_pkg::dev_get(c, r).in_reset, 1);
endtask

// Check a channel that completed without failure with the stored set of a set point
task automatic stop_check_restored(input integer c, input integer sp, input string when);
  /*verilator no_inline_task*/
  integer r;
  integer i;
  reg [31:0] v;
  reg [31:0] irq_status;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  $display("stop: ch%0d CH_STATE 0x%08h (%0s) %0s", c, v, stop_state_text(v), when);
  check_eq($sformatf("ch%0d ownership %0s", c, when), v[1:0], PGW_OWN_MC);
  check_eq($sformatf("ch%0d done %0s", c, when), v[9], 1);
  check_eq($sformatf("ch%0d failed %0s", c, when), v[10], 0);
  check_eq($sformatf("ch%0d aborted %0s", c, when), v[11], 0);
  check_eq($sformatf("ch%0d error %0s", c, when), v[19:16], PGW_ERR_NONE);
  check_eq($sformatf("ch%0d trained set points %0s", c, when), v[25:24], 3);
  check_eq($sformatf("ch%0d set point %0s", c, when), v[26], sp);
  check_eq($sformatf("ch%0d IRQ_STATUS done bit %0s", c, when), irq_status[PGW_IRQ_DONE_LSB+c], 1);
  check_eq($sformatf("ch%0d IRQ_STATUS failed bit %0s", c, when), irq_status[PGW_IRQ_FAIL_LSB+c],
           0);
  check_eq($sformatf("ch%0d phy_dfi_reset_n %0s", c, when), phy_dfi_reset_n[c], 1);
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][sp][i];
    expect_slots(c, r, slot_buf);
    check_eq($sformatf("ch%0d rank%0d FSP %0d VREF(CA) %0s", c, r, sp, when),
             clk_dev_field(c, r, sp, tb_pkg::F_VREF_CA), saved_set[c][r][sp][PGW_SLOT_VREF_CA]);
    check_eq($sformatf("ch%0d rank%0d FSP %0d VREF(DQ) %0s", c, r, sp, when),
             clk_dev_field(c, r, sp, tb_pkg::F_VREF_DQ), saved_set[c][r][sp][PGW_SLOT_VREF_DQ]);
  end
endtask

// Check every channel after a cold start that restored both set points' stored sets
task automatic stop_check_recovered(input integer sp, input string when);
  /*verilator no_inline_task*/
  integer c;
  integer checked;
  integer distinct;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    stop_check_restored(c, sp, when);
    port_check_initialized(c, when);
  end
  if (pulses.size() != 0) fail($sformatf("%0d CBT pulses %0s", pulses.size(), when));
  check_codes_stored(sp, cfg_default_code, cfg_hv_start, when, checked, distinct);
  $display("stop: %0d PHY codes equal the stored set of set point %0d %0s, %0d away from the defaults",
           checked, sp, when, distinct);
  clk_check_devices(sp, '0);
  check_eq($sformatf("clk_sp_cur %0s", when), clk_sp_cur, sp);
  check_results_saved(0, when);
  check_results_saved(1, when);
  port_check_device_rules(when);
  port_check_no_cmd_in_reset(when);
endtask

// Eyes and training

// Give set point 0 eyes around the default code and keep every set point 1 CA and CS eye clear of
// it by at least 6 taps
task automatic stop_eyes_off_default();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer width;
  integer centre;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < EYE_BITS; b = b + 1) begin
        add_eye(c, r, b, 0, cfg_default_code - 3 + $urandom_range(0, 6), $urandom_range(50, 60),
                eye_vref_centre(), 127);
        width = $urandom_range(40, 46);
        centre = width / 2 + $urandom_range(6, 10);
        if ($urandom_range(0, 1) == 0) centre = -centre;
        add_eye(c, r, b, 1, cfg_default_code + centre, width, eye_vref_centre(), 127);
      end
    end
  end
  apply_eyes();
endtask

// Set up with the default code of the reset value and 17 VREF(CA) rows, then train both set
// points with a cold start naming set point 1 and keep the stored sets
task automatic stop_train_both(input string name);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  config_random();
  cfg_sp = 1;
  cfg_default_code = PGW_RST_DEFAULT_CODE[6:0];
  cfg_seed_code = cfg_default_code;
  cfg_row_first = $urandom_range(0, 10);
  cfg_row_last = cfg_row_first + 16;
  stop_eyes_off_default();
  $display("%0s: cold start naming set point 1, default code %0d, %0d VREF(CA) rows", name,
           cfg_default_code, row_count());
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);

  // The stored set point 1 codes must differ from the default code, or a hold would not matter
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (b = 0; b < EYE_BITS; b = b + 1)
        if (saved_set[c][r][1][(b < PGW_CA_W) ? PGW_SLOT_CA + b : PGW_SLOT_CS] == cfg_default_code)
          fail($sformatf("ch%0d rank%0d set point 1 bit %0d stores the default code", c, r, b));
  port_check_device_rules("after the cold start naming set point 1");
endtask

// Set WDOG[i]
task automatic stop_wdog(input integer i, input integer bound);
  /*verilator no_inline_task*/
  cfg_wdog[i] = bound;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * i), 32'(bound));
endtask

// Mark a cold start, name a set point on every channel and wait for the completions
task automatic stop_cold_start(input integer sp);
  /*verilator no_inline_task*/
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  request_init_all(sp);
  wait_inits();
endtask

// Tests

// Stop a restore of set point 1 with no change by its bound at the set point 1 clock, where the
// default codes do not decode, then pass controller traffic and recover with two cold starts
task automatic test_stop_sp1_restore();
  /*verilator no_inline_task*/
  integer c;
  integer fall;
  integer bound;
  stop_train_both("stop_sp1_restore");
  if (!$value$plusargs("bound=%d", bound)) bound = 19;

  // Restore with no change, stopped by WDOG[9]
  stop_wdog(PGW_STEP_CLEANUP, bound);
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  stop_start({NUM_CH{1'b1}}, 1, 3, fall);
  $display("stop_sp1_restore: init_start naming set point 1 high for 3 clocks, fell at cycle %0d, WDOG[9] %0d",
           fall, bound);
  stop_wait_complete({NUM_CH{1'b1}}, "after the stopped restore");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("stop_sp1_restore: ch%0d init_complete at cycle %0d, %0d clocks after the fall", c,
             clk_complete_at[c], clk_complete_at[c] - fall);
    stop_check_held(c, 1, PGW_STEP_RESTORE, 1'b0, "after the stopped restore");
  end
  check_eq("clk_sp_cur after the stopped restore", clk_sp_cur, 1);
  port_check_no_cmd_in_reset("in the stopped restore");
  stop_hold_on = {NUM_CH{1'b1}};

  // Controller traffic in MC
  stop_send_traffic({NUM_CH{1'b1}}, "after the stopped restore");
  repeat (200) @(posedge clk);
  stop_hold_end("after the stopped restore");

  // Recover at set point 0, then at set point 1
  stop_wdog(PGW_STEP_CLEANUP, PGW_RST_WDOG);
  $display("stop_sp1_restore: cold start naming set point 0");
  stop_cold_start(0);
  stop_check_recovered(0, "after the cold start naming set point 0");
  $display("stop_sp1_restore: cold start naming set point 1");
  stop_cold_start(1);
  stop_check_recovered(1, "after the cold start naming set point 1");
endtask

// Run a test of this file by name
task automatic run_stop_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "stop_sp1_restore": test_stop_sp1_restore();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
