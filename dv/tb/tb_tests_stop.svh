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

// Lower init_start when the count of a start runs out
integer stop_force_left = 0;

always @(posedge clk) begin : stop_force_timer
  if (stop_force_left > 0) begin
    stop_force_left = stop_force_left - 1;
    if (stop_force_left == 0) mc_force_start <= '0;
  end
end

// Raise init_start for a number of clocks on the channels of a mask, naming a set point. Return
// in the first clock with init_start high, with the clock of the fall.
task automatic stop_start(input [NUM_CH-1:0] mask, input integer sp, input integer hold,
                          output integer fall);
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) if (mask[c]) mc_freq[c] <= sp[0];
  repeat (2) @(posedge clk);
  #(STOP_DRIVE_DELAY);
  mc_force_start <= NUM_CH'(mask);
  stop_force_left = hold;
  @(negedge clk);
  fall = cyc + hold;
endtask

// Wait for the falling edge of a clock
task automatic stop_wait_until(input integer at);
  /*verilator no_inline_task*/
  if (cyc > at) fail($sformatf("clock %0d already passed at cycle %0d", at, cyc));
  while (cyc < at) @(negedge clk);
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

// Give set point 0 eyes 3 to 6 taps off the default code and every set point 1 CA and CS eye a
// centre 36 to 42 taps from it, so that no code trained at set point 1 decodes at set point 0
task automatic stop_eyes_far();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer centre;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < EYE_BITS; b = b + 1) begin
        centre = $urandom_range(3, 6);
        if ($urandom_range(0, 1) == 0) centre = -centre;
        add_eye(c, r, b, 0, cfg_default_code + centre, $urandom_range(40, 46), eye_vref_centre(),
                127);
        centre = $urandom_range(36, 42);
        if ($urandom_range(0, 1) == 0) centre = -centre;
        add_eye(c, r, b, 1, cfg_default_code + centre, $urandom_range(28, 34), eye_vref_centre(),
                127);
      end
    end
  end
  apply_eyes();
endtask

localparam integer STOP_EYES_NEAR = 0;
localparam integer STOP_EYES_OFF = 1;
localparam integer STOP_EYES_FAR = 2;

// Set up with the default code of the reset value and 17 VREF(CA) rows from row_first (drawn when
// negative, and moved clear of the initial FSP 1 VREF(CA) when off_init), then train both set
// points with a cold start naming set point 1 and keep the stored sets. Every set point 1 CA and
// CS eye lies within 6 to 14 taps of the default code with STOP_EYES_NEAR, at least 6 taps clear
// of it with STOP_EYES_OFF, and 36 to 42 taps from it with STOP_EYES_FAR.
task automatic stop_train_both(input string name, input integer row_first, input bit off_init,
                               input integer eyes);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  config_random();
  cfg_sp = 1;
  cfg_default_code = PGW_RST_DEFAULT_CODE[6:0];
  cfg_seed_code = cfg_default_code;
  cfg_row_first = (row_first < 0) ? $urandom_range(0, 10) : row_first;
  cfg_row_last = cfg_row_first + 16;
  if (off_init) rev_rows_off_init();
  case (eyes)
    STOP_EYES_OFF: stop_eyes_off_default();
    STOP_EYES_FAR: stop_eyes_far();
    default: clk_eyes(6, 14);
  endcase
  $display("%0s: cold start naming set point 1, default code %0d, %0d VREF(CA) rows from row %0d",
           name, cfg_default_code, row_count(), cfg_row_first);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);

  // The stored set point 1 codes must differ from the default code, or a hold would not matter
  for (c = 0; c < NUM_CH && eyes != STOP_EYES_NEAR; c = c + 1)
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
  stop_train_both("stop_sp1_restore", -1, 1'b0, STOP_EYES_OFF);
  if (!$value$plusargs("bound=%d", bound)) bound = 19;

  // Restore with no change, stopped by WDOG[9]
  stop_wdog(PGW_STEP_CLEANUP, bound);
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  stop_start({NUM_CH{1'b1}}, 1, 3, fall);
  stop_wait_until(fall);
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

// Commands of each rank up to the first RST_LO after an RST_HI of the run

int stop_log[MAX_CH][MAX_RANK][$];
integer stop_rst_hi[MAX_CH];
bit stop_log_taken[MAX_CH];
reg [MAX_CH-1:0] stop_prev_reset_n = '0;

task automatic stop_log_clear();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    stop_rst_hi[c] = 0;
    stop_log_taken[c] = 1'b0;
    for (r = 0; r < NUM_RANK; r = r + 1) stop_log[c][r].delete();
  end
endtask

// Copy the log at the RST_LO, before the device model clears it at the next rising edge
always @(negedge clk) begin : stop_log_watch
  integer c;
  integer r;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (monitor_on && stop_prev_reset_n[c] !== 1'b1 && phy_dfi_reset_n[c] === 1'b1)
      stop_rst_hi[c] = stop_rst_hi[c] + 1;
    if (monitor_on && stop_prev_reset_n[c] === 1'b1 && phy_dfi_reset_n[c] !== 1'b1 &&
        stop_rst_hi[c] > 0 && !stop_log_taken[c]) begin
      stop_log_taken[c] = 1'b1;
      for (r = 0; r < NUM_RANK; r = r + 1) stop_log[c][r] = tb_pkg::dev_get(c, r).cmd_log;
    end
    stop_prev_reset_n[c] = phy_dfi_reset_n[c];
  end
end

// Check that each rank of a channel held after a stopped copy step got no copy MRW or all four,
// the last naming copy 0. Devices that never left reset in the run got none.
task automatic stop_check_copy_mrws(input integer c, input string when);
  /*verilator no_inline_task*/
  integer r;
  integer i;
  integer from;
  integer seq[$];
  integer want[4];
  integer n;
  if (stop_rst_hi[c] == 0) begin
    $display("stop: ch%0d devices stayed in reset through the run %0s, no copy write", c, when);
    return;
  end
  if (!stop_log_taken[c]) begin
    fail($sformatf("ch%0d no RST_LO of the hold after the RST_HI of the run %0s", c, when));
    return;
  end
  port_init_sequence(seq);
  from = seq.size();
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    want[0] = (1 << 16) | (tb_pkg::tbl_field_ma(tb_pkg::F_FSP_WR) << 8) |
        tb_pkg::tbl_field_write(0, tb_pkg::F_FSP_WR, 1);
    want[1] = (1 << 16) | (tb_pkg::tbl_field_ma(tb_pkg::F_VREF_CA) << 8) |
        tb_pkg::tbl_field_write(1, tb_pkg::F_VREF_CA, saved_set[c][r][1][PGW_SLOT_VREF_CA]);
    want[2] = (1 << 16) | (tb_pkg::tbl_field_ma(tb_pkg::F_VREF_DQ) << 8) |
        tb_pkg::tbl_field_write(1, tb_pkg::F_VREF_DQ, saved_set[c][r][1][PGW_SLOT_VREF_DQ]);
    want[3] = (1 << 16) | (tb_pkg::tbl_field_ma(tb_pkg::F_FSP_WR) << 8) |
        tb_pkg::tbl_field_write(0, tb_pkg::F_FSP_WR, 0);
    n = stop_log[c][r].size() - from;
    $display("stop: ch%0d rank%0d %0d commands after the device initialization and before the hold %0s",
             c, r, n, when);
    for (i = 0; i < from && i < stop_log[c][r].size(); i = i + 1)
      if (stop_log[c][r][i] != seq[i])
        fail($sformatf("ch%0d rank%0d command %0d after RST_HI is %0s, the device initialization sends %0s",
                       c, r, i, port_cmd_text(stop_log[c][r][i]), port_cmd_text(seq[i])));
    if (n != 0 && n != 4) begin
      fail($sformatf("ch%0d rank%0d got %0d commands of the copy write before the hold %0s", c, r,
                     n, when));
      for (i = from; i < stop_log[c][r].size(); i = i + 1)
        $display("stop: ch%0d rank%0d command %0s", c, r, port_cmd_text(stop_log[c][r][i]));
      continue;
    end
    for (i = 0; i < n; i = i + 1)
      if (stop_log[c][r][from+i] != want[i])
        fail($sformatf("ch%0d rank%0d copy command %0d is %0s, expected %0s %0s", c, r, i,
                       port_cmd_text(stop_log[c][r][from+i]), port_cmd_text(want[i]), when));
  end
endtask

// Check the channels that a copy step stop left out: each completes at set point 1 with the
// stored set, its FSP 1 fields stored before the first switch, while every held channel was held
// at the last request of the set point 1 clock
task automatic stop_copy_others(input [NUM_CH-1:0] held, input string when);
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (rev_sw_count == 0) begin
      fail($sformatf("no request of the set point 1 clock %0s", when));
      return;
    end
    check_eq($sformatf("ch%0d held in reset at the last set point 1 request %0s", c, when),
             rev_sw_held_last[c], held[c]);
    if (held[c]) continue;
    stop_check_restored(c, 1, when);
    port_check_initialized(c, when);
  end
  rev_check_first_switch({NUM_CH{1'b1}}, when);
  check_eq($sformatf("clk_sp_cur %0s", when), clk_sp_cur, 1);
  check_results_saved(0, when);
  check_results_saved(1, when);
endtask

// Offset runs

// A run is one initialization of every channel, timed from an anchor: the fall of init_start, or
// the first clock after it in which phy_dfi_reset_n of the target channel rises. Runs without a stop are alike from their
// anchor, so CH_STATE.STEP read in four such runs, each a clock later than the last, gives the step
// of every clock. A stop run writes ABORT (or sets a bound) at one offset from the anchor.
localparam integer STOP_ANCHOR_FALL = 0;
localparam integer STOP_ANCHOR_RSTHI = 1;
localparam integer STOP_TL_MAX = 8192;
localparam integer STOP_POLL_PERIOD = 4;

integer stop_run_sp = 1;
integer stop_target = 0;
bit stop_run_cold = 1'b0;
bit stop_run_from0 = 1'b0;
integer stop_tl[2][MAX_CH][STOP_TL_MAX];
integer stop_done_rel[2][MAX_CH];
integer stop_tl_sw[MAX_CH][16];
integer stop_sp0_min;
integer stop_sp0_max;
bit stop_measured[2];

// Clocks of a run at which clk_sp_req falls after the start, clk_sp_cur follows it, clk_sp_req
// rises again and clk_sp_cur follows that, or -1
integer stop_req0_at = -1;
integer stop_sp0_at = -1;
integer stop_req1_at = -1;
integer stop_sp1_at = -1;
bit stop_sw_armed = 1'b0;
reg stop_prev_req = 1'b0;
reg stop_prev_cur = 1'b0;

always @(negedge clk) begin : stop_switch_watch
  if (stop_sw_armed) begin
    if (stop_req0_at < 0 && stop_prev_req === 1'b1 && clk_sp_req === 1'b0) stop_req0_at = cyc;
    if (stop_sp0_at < 0 && stop_prev_cur === 1'b1 && clk_sp_cur === 1'b0) stop_sp0_at = cyc;
    if (stop_sp0_at >= 0 && stop_req1_at < 0 && stop_prev_req === 1'b0 && clk_sp_req === 1'b1)
      stop_req1_at = cyc;
    if (stop_sp0_at >= 0 && stop_sp1_at < 0 && stop_prev_cur === 1'b0 && clk_sp_cur === 1'b1)
      stop_sp1_at = cyc;
  end
  stop_prev_req = clk_sp_req;
  stop_prev_cur = clk_sp_cur;
end

// Start a run and return at its anchor
task automatic stop_run_begin(input integer kind, output integer fall, output integer anchor);
  /*verilator no_inline_task*/
  integer n;
  if (stop_run_from0 && clk_sp_cur !== 1'b0) begin
    $display("stop: cold start naming set point 0 before the run");
    stop_cold_start(0);
  end
  stop_req0_at = -1;
  stop_sp0_at = -1;
  stop_req1_at = -1;
  stop_sp1_at = -1;
  stop_sw_armed = 1'b1;
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  rev_watch_clear();
  stop_log_clear();
  if (stop_run_cold)
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  stop_start({NUM_CH{1'b1}}, stop_run_sp, 3, fall);
  anchor = fall;
  if (kind == STOP_ANCHOR_RSTHI) begin
    stop_wait_until(fall);
    n = 0;
    while (phy_dfi_reset_n[stop_target] === 1'b1 && n < STOP_TIMEOUT) begin
      @(negedge clk);
      n = n + 1;
    end
    while (phy_dfi_reset_n[stop_target] !== 1'b1 && n < STOP_TIMEOUT) begin
      @(negedge clk);
      n = n + 1;
    end
    if (n >= STOP_TIMEOUT) fail($sformatf("ch%0d RST_HI never came in the run", stop_target));
    anchor = cyc;
  end
endtask

// Read CH_STATE of one channel every STOP_POLL_PERIOD clocks through a run without a stop. The
// clock unit shows a new set point zero to two clocks after the restart, so a run is alike from
// the fall only up to its first switch and from the switch to set point 0 only up to the next.
// Reads outside that span are dropped, and the runs are compared by the clock of the next
// request of the clock, or of the completion when there is none.
task automatic stop_poll(input integer kind, input integer c, input integer phase);
  /*verilator no_inline_task*/
  integer fall;
  integer anchor;
  integer t;
  integer after;
  integer ch;
  integer mark;
  string what;
  reg [31:0] v;
  stop_run_begin(kind, fall, anchor);
  stop_wait_until((kind == STOP_ANCHOR_FALL) ? anchor - 3 + phase : anchor + 1 + phase);
  after = 0;
  while (after < 3) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    @(negedge clk);
    t = cyc - 1 - anchor;
    if (t >= STOP_TL_MAX) begin
      fail($sformatf("run longer than %0d clocks from its anchor", STOP_TL_MAX));
      break;
    end
    if (t >= 0 && (kind == STOP_ANCHOR_RSTHI ? (stop_sp1_at < 0 || anchor + t < stop_sp1_at) :
                   (stop_sp0_at < 0 || anchor + t < stop_sp0_at)))
      stop_tl[kind][c][t] = integer'(v[7:4]);

    // Keep the first reads after the switch by their distance from it
    if (kind == STOP_ANCHOR_FALL && stop_sp0_at >= 0 && anchor + t >= stop_sp0_at &&
        anchor + t < stop_sp0_at + 16)
      stop_tl_sw[c][anchor+t-stop_sp0_at] = integer'(v[7:4]);
    if (mc_dfi_init_complete == {NUM_CH{1'b1}}) after = after + 1;
  end
  stop_wait_complete({NUM_CH{1'b1}}, "in a run without a stop");
  if (kind == STOP_ANCHOR_FALL && stop_sp0_at >= 0) begin
    if (!stop_measured[kind] || stop_sp0_at - fall < stop_sp0_min) stop_sp0_min = stop_sp0_at - fall;
    if (!stop_measured[kind] || stop_sp0_at - fall > stop_sp0_max) stop_sp0_max = stop_sp0_at - fall;
  end

  // Every run must be alike and end without failure
  for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
    reg_read(ch_reg(ch, PGW_REG_CH_STATE), v);
    if (v[10]) fail($sformatf("ch%0d failed a run without a stop: CH_STATE 0x%08h", ch, v));
    if (kind == STOP_ANCHOR_RSTHI) begin
      mark = stop_req1_at;
      what = "request of the set point 1 clock";
    end else if (stop_req0_at >= 0) begin
      mark = stop_req0_at;
      what = "request of the set point 0 clock";
    end else begin
      mark = clk_complete_at[ch];
      what = "completion";
    end
    if (mark < 0) fail($sformatf("no %0s in a run without a stop", what));
    if (!stop_measured[kind]) stop_done_rel[kind][ch] = mark - anchor;
    else if (mark - anchor != stop_done_rel[kind][ch])
      fail($sformatf("ch%0d %0s %0d clocks after the anchor, %0d in the first run", ch, what,
                     mark - anchor, stop_done_rel[kind][ch]));
  end
  stop_measured[kind] = 1'b1;
endtask

// Last clock with a step read
function automatic integer stop_known(input integer kind, input integer c);
  integer t;
  for (t = STOP_TL_MAX - 1; t >= 0; t = t - 1) if (stop_tl[kind][c][t] >= 0) return t;
  return -1;
endfunction

// Print the steps of a channel as runs of equal values
task automatic stop_print_steps(input integer kind, input integer c);
  /*verilator no_inline_task*/
  integer t;
  integer from;
  integer last;
  from = 0;
  last = stop_known(kind, c);
  for (t = 1; t <= last + 1; t = t + 1) begin
    if (t > last || stop_tl[kind][c][t] != stop_tl[kind][c][from]) begin
      $display("stop: ch%0d CH_STATE.STEP %0d from clock %0d to %0d after the %0s", c,
               stop_tl[kind][c][from], from, t - 1,
               (kind == STOP_ANCHOR_FALL) ? "fall of init_start" : "RST_HI");
      from = t;
    end
  end
endtask

// Read the steps of every channel of a mask in four runs
task automatic stop_measure(input integer kind, input [NUM_CH-1:0] mask);
  /*verilator no_inline_task*/
  integer c;
  integer t;
  integer phase;
  integer lo;
  integer hi;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (t = 0; t < STOP_TL_MAX; t = t + 1) stop_tl[kind][c][t] = -1;
    for (t = 0; t < 16; t = t + 1) stop_tl_sw[c][t] = -1;
  end
  stop_measured[kind] = 1'b0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    for (phase = 0; phase < STOP_POLL_PERIOD; phase = phase + 1) stop_poll(kind, c, phase);
    lo = (kind == STOP_ANCHOR_RSTHI) ? 4 : 0;
    hi = stop_known(kind, c) - STOP_POLL_PERIOD;
    for (t = lo; t <= hi; t = t + 1)
      if (stop_tl[kind][c][t] < 0) fail($sformatf("ch%0d clock %0d has no step read", c, t));
    stop_print_steps(kind, c);
  end
endtask

// First and last clock at which a channel shows a step
function automatic integer stop_first(input integer kind, input integer c, input integer step);
  integer t;
  for (t = 0; t < STOP_TL_MAX; t = t + 1) if (stop_tl[kind][c][t] == step) return t;
  return -1;
endfunction

// Last clock of the run of equal steps that holds a clock
function automatic integer stop_run_end(input integer kind, input integer c, input integer from);
  integer t;
  if (from < 0) return -1;
  for (t = from; t + 1 < STOP_TL_MAX; t = t + 1)
    if (stop_tl[kind][c][t+1] != stop_tl[kind][c][from]) return t;
  return STOP_TL_MAX - 1;
endfunction

function automatic integer stop_last(input integer kind, input integer c, input integer step);
  integer t;
  for (t = STOP_TL_MAX - 1; t >= 0; t = t - 1) if (stop_tl[kind][c][t] == step) return t;
  return -1;
endfunction

// Return 1 when a channel shows a step where an ABORT written in access clock t acts. The write
// takes effect in clock t + 1, and CH_STATE.STEP shows a step one clock after the clock in which
// an abort counts for it, so the step is the one shown at t + 2. One clock either side is
// accepted as well, and judge_near prints where only a neighbour matched.
function automatic bit stop_near(input integer kind, input integer c, input integer t,
                                 input integer step);
  integer d;
  for (d = 1; d <= 3; d = d + 1)
    if (t + d >= 0 && t + d < STOP_TL_MAX && stop_tl[kind][c][t+d] == step) return 1'b1;
  return 1'b0;
endfunction

// Step shown where an ABORT written in access clock t acts
function automatic integer stop_shown(input integer kind, input integer c, input integer t);
  return (t + 2 < STOP_TL_MAX) ? stop_tl[kind][c][t+2] : -1;
endfunction

// Offsets to run, every clock from lo to hi, or with +spread=N the offsets whose ABORT acts within
// two clocks of a change of a channel's step and N more spread between lo and hi
task automatic stop_offsets(input integer kind, input integer c, input integer lo,
                            input integer hi, output integer list[$]);
  /*verilator no_inline_task*/
  integer spread;
  integer t;
  integer d;
  bit pick;
  list.delete();
  if (!$value$plusargs("spread=%d", spread)) spread = 0;
  for (t = lo; t <= hi; t = t + 1) begin
    pick = (spread == 0);
    for (d = 0; d <= 4 && !pick; d = d + 1)
      if (t + d > 0 && t + d < STOP_TL_MAX && stop_tl[kind][c][t+d] != stop_tl[kind][c][t+d-1])
        pick = 1'b1;
    if (!pick && spread > 0 && hi > lo && ((t - lo) * spread) / (hi - lo + 1) !=
                                          ((t - lo + 1) * spread) / (hi - lo + 1))
      pick = 1'b1;
    if (pick) list.push_back(t);
  end
  $display("stop: %0d offsets from %0d to %0d", list.size(), lo, hi);
endtask

// Write ABORT for the channels of a mask so that the write's access clock is anchor + k
task automatic stop_abort_at(input integer anchor, input integer k, input [NUM_CH-1:0] mask);
  /*verilator no_inline_task*/
  stop_wait_until(anchor + k - 2);
  reg_write(PGW_REG_ABORT, 32'(mask));
  @(negedge clk);
  check_eq($sformatf("access clock of the ABORT write at offset %0d", k), cyc - 1 - anchor, k);
endtask

// Judge one channel after a stop run. A run that completes without failure is an ignored stop,
// which the step at the stop's clock must allow (12 or 15). A failed run must name the step that
// was running as FAIL_STEP. A restore stopped at the set point 0 clock takes the defaults, and
// every other stop holds the devices in reset.
task automatic stop_judge(input integer kind, input integer c, input integer k, input bit aborted,
                          input string when, output integer outcome);
  /*verilator no_inline_task*/
  integer f;
  reg [31:0] v;
  reg [31:0] irq_status;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  f = integer'(v[23:20]);
  outcome = v[10] ? f : PGW_STEP_IDLE;
  if (!v[10]) begin
    if (!stop_near(kind, c, k, PGW_STEP_IDLE) && !stop_near(kind, c, k, PGW_STEP_CLK_WAIT))
      fail($sformatf("ch%0d %0s: the stop was ignored while CH_STATE.STEP read %0d", c, when,
                     stop_shown(kind, c, k)));
    stop_check_restored(c, stop_run_sp, when);
    if (stop_run_cold) port_check_initialized(c, when);
    return;
  end
  if (f == PGW_STEP_IDLE || f == PGW_STEP_CLK_WAIT || !stop_near(kind, c, k, f))
    fail($sformatf("ch%0d %0s: the run failed step %0d while CH_STATE.STEP read %0d", c, when, f,
                   stop_shown(kind, c, k)));
  else if (stop_shown(kind, c, k) != f)
    $display("stop: ch%0d %0s: failed step %0d matches a neighbouring clock only", c, when, f);
  if (f == PGW_STEP_RESTORE && clk_sp_cur === 1'b0) begin
    reg_read(PGW_REG_IRQ_STATUS, irq_status);
    $display("stop: ch%0d CH_STATE 0x%08h (%0s) %0s", c, v, stop_state_text(v), when);
    check_eq($sformatf("ch%0d done %0s", c, when), v[9], 1);
    check_eq($sformatf("ch%0d aborted %0s", c, when), v[11], aborted);
    check_eq($sformatf("ch%0d error %0s", c, when), v[19:16],
             aborted ? PGW_ERR_ABORTED : PGW_ERR_WATCHDOG);
    check_eq($sformatf("ch%0d trained set points %0s", c, when), v[25:24], 3);
    check_eq($sformatf("ch%0d set point %0s", c, when), v[26], 0);
    check_eq($sformatf("ch%0d IRQ_STATUS failed bit %0s", c, when),
             irq_status[PGW_IRQ_FAIL_LSB+c], 1);
    check_eq($sformatf("ch%0d phy_dfi_reset_n %0s", c, when), phy_dfi_reset_n[c], 1);
    expect_defaults();
    check_phy_codes(c);
  end else begin
    stop_check_held(c, stop_run_sp, f, aborted, when);
  end
endtask

// Stopped restores

// Abort a warm retrain at set point 0 in mid-sweep and check the VREF(CA) of every device
task automatic stop_sweep_abort(input string when);
  /*verilator no_inline_task*/
  check_eq($sformatf("clk_sp_cur before the aborted retrain %0s", when), clk_sp_cur, 0);
  rev_abort_in_sweep(0, when);
endtask

// Stop the restore of a start with no change by ABORT at every offset from the fall of init_start
// to the completion, at the set point +sp clock
task automatic test_stop_restore_abort();
  /*verilator no_inline_task*/
  integer c;
  integer i;
  integer k;
  integer sp;
  integer fall;
  integer anchor;
  integer last;
  integer outcome;
  integer mirrors;
  integer offsets[$];
  integer stopped;
  integer ignored;
  bit any_stop;
  string when;
  string line;
  if (!$value$plusargs("sp=%d", sp)) sp = 1;
  if (!mirror_chk_on) fail("the mirror check is off, run the row with +mirror_chk");
  clku.set_delay(16, 64);
  stop_train_both("stop_restore_abort", 0, 1'b0, STOP_EYES_OFF);
  if (sp == 0) begin
    $display("stop_restore_abort: warm change to set point 0");
    clk_change(0, 0);
    clk_check_restored(0, "after the change to set point 0");
  end

  // Read the steps of every channel in runs without a stop
  stop_run_sp = sp;
  stop_run_cold = 1'b0;
  stop_measure(STOP_ANCHOR_FALL, {NUM_CH{1'b1}});
  last = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("stop_restore_abort: ch%0d restore shown from clock %0d to %0d, completion at %0d", c,
             stop_first(STOP_ANCHOR_FALL, c, PGW_STEP_RESTORE),
             stop_last(STOP_ANCHOR_FALL, c, PGW_STEP_RESTORE), stop_done_rel[STOP_ANCHOR_FALL][c]);
    if (stop_first(STOP_ANCHOR_FALL, c, PGW_STEP_RESTORE) < 0)
      fail($sformatf("ch%0d never showed the restore step", c));
    if (stop_done_rel[STOP_ANCHOR_FALL][c] > last) last = stop_done_rel[STOP_ANCHOR_FALL][c];
  end
  stop_offsets(STOP_ANCHOR_FALL, 0, 0, last + 2, offsets);

  // Abort every channel at each offset
  stopped = 0;
  ignored = 0;
  for (i = 0; i < offsets.size(); i = i + 1) begin
    k = offsets[i];
    when = $sformatf("after an abort %0d clocks after the fall", k);
    mirrors = mirror_chk_count;
    stop_run_begin(STOP_ANCHOR_FALL, fall, anchor);
    stop_abort_at(anchor, k, {NUM_CH{1'b1}});
    stop_wait_complete({NUM_CH{1'b1}}, when);
    any_stop = 1'b0;
    line = "";
    for (c = 0; c < NUM_CH; c = c + 1) begin
      stop_judge(STOP_ANCHOR_FALL, c, k, 1'b1, when, outcome);
      line = {line, $sformatf(" ch%0d step %0d %0s", c, stop_shown(STOP_ANCHOR_FALL, c, k),
                              (outcome == PGW_STEP_IDLE) ? "ignored" :
                              $sformatf("stopped (FAIL_STEP %0d)", outcome))};
      if (outcome != PGW_STEP_IDLE) any_stop = 1'b1;
    end
    $display("stop_restore_abort: offset %0d:%0s", k, line);
    if (any_stop) stopped = stopped + 1;
    else ignored = ignored + 1;

    // Mirrors of the channels out of reset, compared at their completion
    if (sp == 0)
      check_eq($sformatf("mirror comparisons %0s", when), mirror_chk_count - mirrors, NUM_CH);
    if (!any_stop) continue;

    // Recover the held channels, then abort a retrain at set point 0 in mid-sweep
    if (sp == 1) begin
      for (c = 0; c < NUM_CH; c = c + 1) stop_hold_on[c] = (phy_dfi_reset_n[c] !== 1'b1);
      repeat (50) @(posedge clk);
      stop_hold_end(when);
      stop_cold_start(0);
      stop_check_recovered(0, {"in the cold start naming set point 0 ", when});
    end
    stop_sweep_abort(when);
    if (sp == 1) begin
      stop_cold_start(1);
      stop_check_recovered(1, {"in the cold start naming set point 1 ", when});
    end
  end
  $display("stop_restore_abort: %0d runs with a stop, %0d with every abort ignored", stopped,
           ignored);
  if (stopped == 0) fail("no abort stopped a restore");
endtask

// Stop the FSP copy step by ABORT of one channel or by WDOG[10] at each clock of the step
task automatic test_stop_copy_step();
  /*verilator no_inline_task*/
  integer c;
  integer i;
  integer k;
  integer b;
  integer fall;
  integer anchor;
  integer target;
  integer outcome;
  integer first;
  integer last;
  integer len;
  integer tol;
  integer part_len[MAX_CH];
  integer write_len[MAX_CH];
  integer t;
  integer offsets[$];
  integer picked[$];
  integer kind;
  integer pass;
  string mode;
  string part;
  string when;
  bit pick;
  bit past;
  reg [NUM_CH-1:0] held;
  reg [31:0] v;
  if (!$value$plusargs("mode=%s", mode)) mode = "abort";
  if (!$value$plusargs("part=%s", part)) part = "wait";
  if (!$value$plusargs("ch=%d", target)) target = 0;
  stop_target = target;
  clku.set_delay(24, 24);
  stop_train_both("stop_copy_step", -1, 1'b1, STOP_EYES_FAR);
  if (rev_stored_apart() == 0)
    fail("no stored set point 1 VREF(CA) differs from the initial value, a copy would not show");
  stop_run_sp = 1;
  stop_run_cold = 1'b1;

  if (mode == "abort") begin
    // Read the steps of the target from the fall and from the RST_HI of the device initialization
    stop_measure(STOP_ANCHOR_FALL, NUM_CH'(1 << target));
    stop_measure(STOP_ANCHOR_RSTHI, NUM_CH'(1 << target));
    $display("stop_copy_step: the clock reached set point 0 %0d to %0d clocks after the fall",
             stop_sp0_min, stop_sp0_max);
    for (pass = 0; pass < 2; pass = pass + 1) begin
      kind = (pass == 0) ? STOP_ANCHOR_FALL : STOP_ANCHOR_RSTHI;
      first = stop_first(kind, target, PGW_STEP_COPY);
      last = (pass == 0) ? stop_sp0_min - 4 : stop_run_end(kind, target, first);
      $display("stop_copy_step: ch%0d copy step shown from clock %0d to %0d after the %0s", target,
               first, stop_run_end(kind, target, first), (pass == 0) ? "fall" : "RST_HI");
      if (first < 0) begin
        fail($sformatf("ch%0d never showed the copy step after the %0s", target,
                       (pass == 0) ? "fall" : "RST_HI"));
        continue;
      end
      first = (first > 4) ? first - 4 : 0;
      if (pass == 1) last = last + 1;
      stop_offsets(kind, target, first, last, offsets);
      for (i = 0; i < offsets.size(); i = i + 1) begin
        k = offsets[i];
        when = $sformatf("after an abort of ch%0d %0d clocks after the %0s", target, k,
                         (pass == 0) ? "fall" : "RST_HI");
        stop_run_begin(kind, fall, anchor);
        stop_abort_at(anchor, k, NUM_CH'(1 << target));
        stop_wait_complete({NUM_CH{1'b1}}, when);
        stop_judge(kind, target, k, 1'b1, when, outcome);
        $display("stop_copy_step: offset %0d after the %0s: ch%0d step %0d %0s", k,
                 (pass == 0) ? "fall" : "RST_HI", target, stop_shown(kind, target, k),
                 (outcome == PGW_STEP_IDLE) ? "ignored" :
                 $sformatf("stopped (FAIL_STEP %0d)", outcome));
        held = '0;
        if (outcome != PGW_STEP_IDLE) held[target] = 1'b1;
        if (outcome == PGW_STEP_COPY) stop_check_copy_mrws(target, when);
        stop_copy_others(held, when);
      end
    end
    return;
  end

  // Bound the wait at the set point 1 clock, or the write from a start at the set point 0 clock.
  // The wait ends at the switch, which the clock unit shows up to two clocks late. The writes of
  // the channels share the results store's port, so a stopped channel moves the end of another
  // channel's write by up to two clocks. Each length is therefore judged within three clocks.
  stop_run_from0 = (part == "write");
  stop_measure(STOP_ANCHOR_FALL, {NUM_CH{1'b1}});
  tol = 3;
  len = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    first = stop_first(STOP_ANCHOR_FALL, c, PGW_STEP_COPY);
    last = stop_run_end(STOP_ANCHOR_FALL, c, first);
    part_len[c] = last - first + 1;

    // Add the clocks of the wait that CH_STATE shows after the switch
    if (part == "wait" && last + 1 >= stop_sp0_min) begin
      for (t = 0; t < 16; t = t + 1)
        $display("stop_copy_step: ch%0d CH_STATE.STEP %0d at %0d clocks after the switch", c,
                 stop_tl_sw[c][t], t);
      t = 0;
      while (t < 16 && (stop_tl_sw[c][t] == PGW_STEP_COPY || stop_tl_sw[c][t] < 0)) t = t + 1;
      part_len[c] = stop_sp0_min - first + t;
    end
    $display("stop_copy_step: ch%0d %0s part from clock %0d after the fall, %0d clocks", c, part,
             first, part_len[c]);
    if (first < 0) fail($sformatf("ch%0d never showed the copy step", c));
    if (part_len[c] > len) len = part_len[c];
  end

  // Time the write that follows the wait from the RST_HI of the device initialization. The same
  // WDOG[10] bounds it, so a bound that passes the wait can still stop the write.
  if (part == "wait") begin
    stop_measure(STOP_ANCHOR_RSTHI, {NUM_CH{1'b1}});
    for (c = 0; c < NUM_CH; c = c + 1) begin
      first = stop_first(STOP_ANCHOR_RSTHI, c, PGW_STEP_COPY);
      last = stop_run_end(STOP_ANCHOR_RSTHI, c, first);
      write_len[c] = last - first + 1;
      $display("stop_copy_step: ch%0d write part from clock %0d after the RST_HI, %0d clocks", c,
               first, write_len[c]);
      if (first < 0) begin
        fail($sformatf("ch%0d never showed the copy step after the RST_HI", c));
        write_len[c] = 0;
      end
      if (write_len[c] > len) len = write_len[c];
    end
  end

  // Pick the bounds, adding every bound near a part's length to a spread
  if (!$value$plusargs("wdog_hi=%d", b)) b = len + tol + 4;
  stop_offsets(STOP_ANCHOR_FALL, 0, 1, b, offsets);
  if (part == "wait") begin
    picked = offsets;
    offsets.delete();
    for (k = 1; k <= b; k = k + 1) begin
      pick = 1'b0;
      for (i = 0; i < picked.size(); i = i + 1) if (picked[i] == k) pick = 1'b1;
      for (c = 0; c < NUM_CH; c = c + 1)
        if ((k >= part_len[c] - tol - 1 && k <= part_len[c] + tol + 1) ||
            (k >= write_len[c] - tol - 1 && k <= write_len[c] + tol + 1))
          pick = 1'b1;
      if (pick) offsets.push_back(k);
    end
    $display("stop_copy_step: %0d bounds with those near the parts' lengths", offsets.size());
  end

  for (i = 0; i < offsets.size(); i = i + 1) begin
    b = offsets[i];
    when = $sformatf("with WDOG[10] %0d", b);
    stop_wdog(PGW_WDOG_COPY, b);
    stop_run_begin(STOP_ANCHOR_FALL, fall, anchor);
    stop_wait_until(fall);
    stop_wait_complete({NUM_CH{1'b1}}, when);
    stop_wdog(PGW_WDOG_COPY, PGW_RST_WDOG);
    held = '0;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
      $display("stop_copy_step: WDOG[10] %0d, ch%0d part of %0d clocks, CH_STATE 0x%08h (%0s)", b,
               c, part_len[c], v, stop_state_text(v));
      if (v[10]) held[c] = 1'b1;
      if (part == "wait") begin
        // Tell the parts apart by the RST_HI of the device initialization, which a stopped wait skips
        past = (stop_rst_hi[c] > 0);
        $display("stop_copy_step: WDOG[10] %0d, ch%0d wait of %0d and write of %0d clocks, %0s", b,
                 c, part_len[c], write_len[c],
                 !v[10] ? "not stopped" : past ? "stopped in the write" : "stopped in the wait");
        if (v[10] && !past && b > part_len[c] + tol)
          fail($sformatf("ch%0d stopped in the wait by a bound of %0d clocks on a wait of %0d", c,
                         b, part_len[c]));
        if (!(v[10] && !past) && b < part_len[c] - tol)
          fail($sformatf("ch%0d not stopped in the wait by a bound of %0d clocks on a wait of %0d",
                         c, b, part_len[c]));
        if (v[10] && past && b > write_len[c] + tol)
          fail($sformatf("ch%0d stopped in the write by a bound of %0d clocks on a write of %0d",
                         c, b, write_len[c]));
        if (!v[10] && b < write_len[c] - tol)
          fail($sformatf("ch%0d not stopped in the write by a bound of %0d clocks on a write of %0d",
                         c, b, write_len[c]));
      end else if (v[10] && b > part_len[c] + tol) begin
        fail($sformatf("ch%0d stopped by a bound of %0d clocks on a part of %0d", c, b,
                       part_len[c]));
      end else if (!v[10] && b < part_len[c] - tol) begin
        fail($sformatf("ch%0d not stopped by a bound of %0d clocks on a part of %0d", c, b,
                       part_len[c]));
      end
      if (v[10]) begin
        stop_check_held(c, 1, PGW_STEP_COPY, 1'b0, when);
        stop_check_copy_mrws(c, when);
      end
    end
    stop_copy_others(held, when);
  end
  stop_run_from0 = 1'b0;
endtask

// Codes of the device initialization

// From each RST_HI, every command clock of a rank is checked until the device has logged the
// whole device initialization
bit stop_init_on = 1'b0;
integer stop_init_length = 0;
reg [MAX_CH-1:0] stop_init_rst_hi = '0;
reg [MAX_CH-1:0] stop_init_prev_reset_n = '0;
integer stop_init_clocks[MAX_CH][MAX_RANK];
integer stop_init_wrong[MAX_CH][MAX_RANK];
integer stop_init_at_sp1[MAX_CH][MAX_RANK];

always @(negedge clk) begin : stop_init_watch
  integer c;
  integer r;
  integer p;
  integer i;
  integer k;
  bit sent;
  bit wrong;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (stop_init_on && stop_init_prev_reset_n[c] !== 1'b1 && phy_dfi_reset_n[c] === 1'b1)
      stop_init_rst_hi[c] = 1'b1;
    stop_init_prev_reset_n[c] = phy_dfi_reset_n[c];
    if (!stop_init_on || !stop_init_rst_hi[c] || phy_dfi_reset_n[c] !== 1'b1) continue;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (tb_pkg::dev_get(c, r).cmd_log.size() >= stop_init_length) continue;
      sent = 1'b0;
      for (p = 0; p < PGW_PHASES; p = p + 1)
        if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1) sent = 1'b1;
      if (!sent) continue;
      k = c * NUM_RANK + r;
      wrong = (phy_cs_code[k*7+:7] !== 7'(cfg_default_code));
      for (i = 0; i < PGW_CA_W; i = i + 1)
        if (phy_ca_code[(k*6+i)*7+:7] !== 7'(cfg_default_code)) wrong = 1'b1;
      stop_init_clocks[c][r] = stop_init_clocks[c][r] + 1;
      if (clk_sp_cur !== 1'b0) stop_init_at_sp1[c][r] = stop_init_at_sp1[c][r] + 1;
      if (wrong) begin
        if (stop_init_wrong[c][r] < 4)
          $display("ERROR ch%0d rank%0d device initialization command at cycle %0d with CA codes %0d %0d %0d %0d %0d %0d CS %0d, DEFAULT_CODE %0d",
                   c, r, cyc, phy_ca_code[(k*6+0)*7+:7], phy_ca_code[(k*6+1)*7+:7],
                   phy_ca_code[(k*6+2)*7+:7], phy_ca_code[(k*6+3)*7+:7],
                   phy_ca_code[(k*6+4)*7+:7], phy_ca_code[(k*6+5)*7+:7], phy_cs_code[k*7+:7],
                   cfg_default_code);
        stop_init_wrong[c][r] = stop_init_wrong[c][r] + 1;
      end
    end
  end
end

task automatic stop_init_watch_begin();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer seq[$];
  port_init_sequence(seq);
  stop_init_length = seq.size();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    stop_init_prev_reset_n[c] = phy_dfi_reset_n[c];
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      stop_init_clocks[c][r] = 0;
      stop_init_wrong[c][r] = 0;
      stop_init_at_sp1[c][r] = 0;
    end
  end
  stop_init_rst_hi = '0;
  stop_init_on = 1'b1;
endtask

// Every rank must have had its device initialization at the set point 0 clock with every CA and
// CS code at DEFAULT_CODE
task automatic stop_init_watch_end(input string when);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  stop_init_on = 1'b0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    check_eq($sformatf("ch%0d RST_HI seen %0s", c, when), stop_init_rst_hi[c], 1);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      $display("stop: ch%0d rank%0d %0d command clocks of the device initialization %0s, %0d at the set point 1 clock, %0d with a code other than DEFAULT_CODE",
               c, r, stop_init_clocks[c][r], when, stop_init_at_sp1[c][r], stop_init_wrong[c][r]);
      if (stop_init_clocks[c][r] < stop_init_length)
        fail($sformatf("ch%0d rank%0d only %0d command clocks for %0d commands of the device initialization %0s",
                       c, r, stop_init_clocks[c][r], stop_init_length, when));
      check_eq($sformatf("ch%0d rank%0d device initialization command clocks at the set point 1 clock %0s",
                         c, r, when), stop_init_at_sp1[c][r], 0);
      check_eq($sformatf("ch%0d rank%0d device initialization command clocks with a code other than DEFAULT_CODE %0s",
                         c, r, when), stop_init_wrong[c][r], 0);
    end
  end
endtask

// Count the CMD_EYE hits of every device
task automatic stop_eye_hits(output integer hits[MAX_CH][MAX_RANK]);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  tb_pkg::tb_dev_state st;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      st = tb_pkg::dev_get(c, r);
      hits[c][r] = st.rule_hits.exists("CMD_EYE") ? st.rule_hits["CMD_EYE"] : 0;
    end
endtask

// Check that the device model would report set point 1's stored codes at the set point 0 clock:
// the decode check is on and no stored CA or CS code of set point 1 lies within 3 taps of a set
// point 0 eye, widened by the edge noise
task automatic stop_check_armed();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer code;
  integer d;
  integer near;
  tb_pkg::tb_dev_state st;
  near = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      st = tb_pkg::dev_get(c, r);
      check_eq($sformatf("ch%0d rank%0d decode check of the device model", c, r),
               st.cmd_eye_check, 1);
      for (b = 0; b < EYE_BITS; b = b + 1) begin
        code = saved_set[c][r][1][(b < PGW_CA_W) ? PGW_SLOT_CA + b : PGW_SLOT_CS];
        for (d = -3; d <= 3; d = d + 1)
          if (real'(code + d) >= st.eye_c0[0][b] - st.eye_w[0][b] * (0.5 + st.noise_pct / 100.0) &&
              real'(code + d) <= st.eye_c0[0][b] + st.eye_w[0][b] * (0.5 + st.noise_pct / 100.0))
            near = near + 1;
      end
    end
  end
  if (near != 0)
    fail($sformatf("%0d stored set point 1 codes lie near a set point 0 eye, a wrong code would not show",
                   near));
  else
    $display("stop: no stored set point 1 CA or CS code decodes at the set point 0 clock");
endtask

// Train both set points with set point 1's eyes far from the default code, then run a cold start
// naming set point 1 from the set point 1 clock, or with +from=0 from the set point 0 clock after
// a restore of set point 0. The device initialization must go out at the set point 0 clock with
// DEFAULT_CODE on every CA and CS delay and decode, and the run must end at set point 1 with the
// stored sets.
task automatic test_stop_init_codes();
  /*verilator no_inline_task*/
  integer from;
  integer c;
  integer r;
  integer plan;
  integer hits_before[MAX_CH][MAX_RANK];
  integer hits_after[MAX_CH][MAX_RANK];
  string when;
  if (!$value$plusargs("from=%d", from)) from = 1;
  stop_train_both("stop_init_codes", -1, 1'b0, STOP_EYES_FAR);
  stop_check_armed();
  if (from == 0) begin
    $display("stop_init_codes: warm change to set point 0");
    clk_change(0, 0);
    clk_check_restored(0, "after the change to set point 0");
  end
  when = $sformatf("in the cold start naming set point 1 from the set point %0d clock", from);
  $display("stop_init_codes: cold start naming set point 1 at the set point %0d clock", from);
  stop_eye_hits(hits_before);
  stop_init_watch_begin();
  stop_cold_start(1);
  stop_init_watch_end(when);
  stop_eye_hits(hits_after);
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      check_eq($sformatf("ch%0d rank%0d commands the device could not decode %0s", c, r, when),
               hits_after[c][r] - hits_before[c][r], 0);
  clk_expect(1'b1, from, 1, 3, 1'b0, plan);
  clk_check_status(plan);
  clk_check_switches(clk_plan_switches(plan), clk_plan_sp(plan));
  stop_check_recovered(1, when);
endtask

// Stored VREF slots of set point 0

// Keep every CA and CS eye near the default code at both set points, so that either set point's
// codes decode at the other's clock, and centre the VREF(CA) of the eyes on one row per set point
task automatic stop_eyes_rows(input integer vref0, input integer vref1, input integer height);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < EYE_BITS; b = b + 1) begin
        add_eye(c, r, b, 0, cfg_default_code - 3 + $urandom_range(0, 6), $urandom_range(50, 60),
                vref0, height);
        add_eye(c, r, b, 1, cfg_default_code - 3 + $urandom_range(0, 6), $urandom_range(44, 50),
                vref1, height);
      end
    end
  end
  apply_eyes();
endtask

// Check the VREF slots of set point 0's stored set and both FSP copies of every device
task automatic stop_check_vref_slots(input integer vca0[MAX_CH][MAX_RANK], input integer vdq0,
                                     input string when);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  reg [31:0] vca;
  reg [31:0] vdq;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      reg_read(results_addr(c, r, 0, PGW_SLOT_VREF_CA), vca);
      reg_read(results_addr(c, r, 0, PGW_SLOT_VREF_DQ), vdq);
      $display("stop_sp0_slots: ch%0d rank%0d set point 0 stores VREF(CA) %0d VREF(DQ) %0d, trained %0d %0d, set point 1 stores %0d %0d %0s",
               c, r, vca, vdq, vca0[c][r], vdq0, saved_set[c][r][1][PGW_SLOT_VREF_CA],
               saved_set[c][r][1][PGW_SLOT_VREF_DQ], when);
      check_eq($sformatf("ch%0d rank%0d set point 0 slot 51 %0s", c, r, when), vca, vca0[c][r]);
      check_eq($sformatf("ch%0d rank%0d set point 0 slot 52 %0s", c, r, when), vdq, vdq0);
      check_eq($sformatf("ch%0d rank%0d FSP 0 VREF(CA) %0s", c, r, when),
               clk_dev_field(c, r, 0, tb_pkg::F_VREF_CA), vca0[c][r]);
      check_eq($sformatf("ch%0d rank%0d FSP 0 VREF(DQ) %0s", c, r, when),
               clk_dev_field(c, r, 0, tb_pkg::F_VREF_DQ), vdq0);
      check_eq($sformatf("ch%0d rank%0d FSP 1 VREF(CA) %0s", c, r, when),
               clk_dev_field(c, r, 1, tb_pkg::F_VREF_CA), saved_set[c][r][1][PGW_SLOT_VREF_CA]);
      check_eq($sformatf("ch%0d rank%0d FSP 1 VREF(DQ) %0s", c, r, when),
               clk_dev_field(c, r, 1, tb_pkg::F_VREF_DQ), saved_set[c][r][1][PGW_SLOT_VREF_DQ]);
    end
  end
endtask

// Train set point 0 and then set point 1 with VREF(CA) rows and VREF(DQ) boot values that differ,
// run the FSP copy step in a warm change to set point 1 after a cold start naming set point 0,
// then change back to set point 0 with command bus training and the VREF(DQ) sweep disabled
// (with +retrain a retrain, else a restore). Set point 0's VREF slots and the devices' FSP 0 must
// hold set point 0's own values.
task automatic test_stop_sp0_slots();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer boot;
  integer vdq[2];
  integer vca0[MAX_CH][MAX_RANK];
  integer apart;
  bit retrain;
  reg [31:0] steps;
  string when;
  retrain = $test$plusargs("retrain");

  // Sweep rows around the VREF(CA) that the initial lists and a device reset leave, eyes 8 apart
  config_random();
  cfg_default_code = PGW_RST_DEFAULT_CODE[6:0];
  cfg_seed_code = cfg_default_code;
  boot = init_list_field(1, tb_pkg::F_VREF_CA, VREF_CA_DEVICE_DEFAULT);
  if (init_list_field(0, tb_pkg::F_VREF_CA, VREF_CA_DEVICE_DEFAULT) != boot ||
      boot != VREF_CA_DEVICE_DEFAULT)
    fail("the initial lists and the device reset leave different VREF(CA) codes");
  vdq[0] = init_list_field(0, tb_pkg::F_VREF_DQ, VREF_CA_DEVICE_DEFAULT);
  vdq[1] = vdq[0] - 7;
  cfg_boot_apart = 1'b1;
  cfg_vca_boot = boot;
  cfg_vdq_boot = vdq[0];
  cfg_hv_boot = cfg_hv_start;
  cfg_vca_step = 1;
  cfg_vca_start = boot - 8;
  cfg_row_first = 0;
  cfg_row_last = 16;
  stop_eyes_rows(boot - 4, boot + 4, 12);
  mc_init_timeout = 32'd3000000;
  $display("stop_sp0_slots: VREF(CA) rows %0d to %0d, eyes centred at %0d (set point 0) and %0d (set point 1), VREF(DQ) boot %0d then %0d, %0s",
           row_code(cfg_row_first), row_code(cfg_row_last), boot - 4, boot + 4, vdq[0], vdq[1],
           retrain ? "retrain" : "restore");

  // Train set point 0, keeping the VREF(CA) that each device got
  $display("stop_sp0_slots: cold start naming set point 0");
  cfg_sp = 0;
  cold_start_all(1'b0);
  wait_inits();
  check_trained(0, 1'b1);
  save_results(0);
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      vca0[c][r] = clk_dev_field(c, r, 0, tb_pkg::F_VREF_CA);
      check_eq($sformatf("ch%0d rank%0d stored VREF(CA) against FSP 0 after training", c, r),
               saved_set[c][r][0][PGW_SLOT_VREF_CA], vca0[c][r]);
    end

  // Train set point 1 with the other VREF(DQ) boot value
  cfg_vdq_boot = vdq[1];
  reg_write(PGW_REG_VREF_DQ_MAP, vref_map_value(cfg_vdq_start, 1, vdq_boot()));
  $display("stop_sp0_slots: cold start naming set point 1");
  cfg_sp = 1;
  stop_cold_start(1);
  clk_check_cold_sp1({NUM_CH{1'b1}}, 1);
  save_results(1);
  apart = 0;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      if (saved_set[c][r][1][PGW_SLOT_VREF_CA] != vca0[c][r] &&
          saved_set[c][r][1][PGW_SLOT_VREF_DQ] != vdq[0])
        apart = apart + 1;
  $display("stop_sp0_slots: %0d of %0d ranks store both VREF fields apart at the two set points",
           apart, NUM_CH * NUM_RANK);
  if (apart != NUM_CH * NUM_RANK) fail("a rank stores a VREF field alike at both set points");

  // Start cold naming set point 0 from the set point 1 clock
  $display("stop_sp0_slots: cold start naming set point 0");
  cfg_sp = 0;
  stop_cold_start(0);
  stop_check_recovered(0, "after the cold start naming set point 0");

  // Change warm to set point 1, which runs the FSP copy step
  when = "after the warm change to set point 1";
  $display("stop_sp0_slots: warm change to set point 1");
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  rev_watch_clear();
  request_init_all(1);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1) stop_check_restored(c, 1, when);
  rev_check_first_switch({NUM_CH{1'b1}}, when);
  check_results_saved(0, when);
  check_results_saved(1, when);

  // Change warm to set point 0 without command bus training and the VREF(DQ) sweep
  reg_read(PGW_REG_STEP_EN, steps);
  steps = steps & ~32'h082;
  reg_write(PGW_REG_STEP_EN, steps);
  if (retrain)
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  when = $sformatf("after the warm change to set point 0 with STEP_EN 0x%03h%0s", steps,
                   retrain ? " and RETRAIN" : "");
  $display("stop_sp0_slots: warm change to set point 0, STEP_EN 0x%03h%0s", steps,
           retrain ? ", RETRAIN" : "");
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  request_init_all(0);
  wait_inits();
  if (pulses.size() != 0) fail($sformatf("%0d CBT pulses %0s", pulses.size(), when));
  port_check_ctrl(32'h1 << PGW_CTRL_TABLE_VALID, when);
  for (c = 0; c < NUM_CH; c = c + 1) stop_check_restored(c, 0, when);
  stop_check_vref_slots(vca0, vdq[0], when);
  check_results_saved(0, when);
  check_results_saved(1, when);
  port_check_device_rules(when);
endtask

// Run a test of this file by name
task automatic run_stop_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "stop_sp1_restore": test_stop_sp1_restore();
    "stop_restore_abort": test_stop_restore_abort();
    "stop_copy_step": test_stop_copy_step();
    "stop_init_codes": test_stop_init_codes();
    "stop_sp0_slots": test_stop_sp0_slots();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
