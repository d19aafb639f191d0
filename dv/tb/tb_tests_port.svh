// Sequencer start and stop tests

// Reset level and commands at the PHY side since the last clear
integer port_rst_lo[MAX_CH];
integer port_rst_hi[MAX_CH];
integer port_first_lo[MAX_CH];
integer port_first_hi[MAX_CH];
integer port_cmd_in_reset[MAX_CH];
integer port_first_cmd_in_reset[MAX_CH];
integer port_rise_in_mc[MAX_CH];
integer port_cmds[MAX_CH];
integer port_cmds_at_sp1[MAX_CH];
integer port_last_cmd_at[MAX_CH];
reg port_prev_reset_n[MAX_CH];
reg port_prev_start[MAX_CH];
integer port_fall_at[MAX_CH];

initial begin : port_init
  integer c;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    port_prev_reset_n[c] = 1'b0;
    port_prev_start[c] = 1'b0;
  end
end

task automatic port_clear();
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    port_rst_lo[c] = 0;
    port_rst_hi[c] = 0;
    port_first_lo[c] = -1;
    port_first_hi[c] = -1;
    port_cmd_in_reset[c] = 0;
    port_first_cmd_in_reset[c] = -1;
    port_rise_in_mc[c] = 0;
    port_cmds[c] = 0;
    port_cmds_at_sp1[c] = 0;
    port_last_cmd_at[c] = -1;
    port_fall_at[c] = -1;
  end
endtask

initial port_clear();

// Tell the controller model which channels may complete into a hold without a visible RST_LO
reg [MAX_CH-1:0] port_hold_if_low = '0;
event port_hold_ev;

genvar port_g;
generate
  for (port_g = 0; port_g < NUM_CH; port_g = port_g + 1) begin : g_port
    always @(port_hold_ev) g_ch[port_g].mc.hold_if_low = port_hold_if_low[port_g];
  end
endgenerate

task automatic port_set_hold_if_low(input [MAX_CH-1:0] mask);
  /*verilator no_inline_task*/
  port_hold_if_low = mask;
  ->port_hold_ev;
  #(0.01);
endtask

// Watch RESET_n, commands and the fall of init_start on every channel
always @(negedge clk) begin : port_monitor
  integer c;
  reg reset_now;
  reg cmd_now;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reset_now = (phy_dfi_reset_n[c] === 1'b1);
    cmd_now = (phy_dfi_cs[c*CMD_W+:CMD_W] !== '0);
    if (monitor_on) begin
      if (port_prev_reset_n[c] && !reset_now) begin
        port_rst_lo[c] = port_rst_lo[c] + 1;
        if (port_first_lo[c] < 0) port_first_lo[c] = cyc;
        $display("port: ch%0d RST_LO at cycle %0d", c, cyc);
      end
      if (!port_prev_reset_n[c] && reset_now) begin
        port_rst_hi[c] = port_rst_hi[c] + 1;
        if (port_first_hi[c] < 0) port_first_hi[c] = cyc;
        if (mc_dfi_init_complete[c] === 1'b1) port_rise_in_mc[c] = port_rise_in_mc[c] + 1;
        $display("port: ch%0d RST_HI at cycle %0d%0s", c, cyc,
                 (mc_dfi_init_complete[c] === 1'b1) ? " in MC" : "");
      end
      if (cmd_now && !reset_now) begin
        if (port_first_cmd_in_reset[c] < 0) begin
          port_first_cmd_in_reset[c] = cyc;
          $display("port: ch%0d command (CS %b, CA 0x%06h) with phy_dfi_reset_n low at cycle %0d",
                   c, phy_dfi_cs[c*CMD_W+:CMD_W], phy_dfi_address[c*PGW_ADDR_W+:PGW_ADDR_W], cyc);
        end
        port_cmd_in_reset[c] = port_cmd_in_reset[c] + 1;
      end
      if (cmd_now) begin
        port_cmds[c] = port_cmds[c] + 1;
        port_last_cmd_at[c] = cyc;
        if (clk_sp_cur === 1'b1) port_cmds_at_sp1[c] = port_cmds_at_sp1[c] + 1;
      end
      if (port_prev_start[c] && mc_dfi_init_start[c] !== 1'b1) port_fall_at[c] = cyc;
    end
    port_prev_reset_n[c] = reset_now;
    port_prev_start[c] = (mc_dfi_init_start[c] === 1'b1);
  end
end

// Expected device commands

// Build the device initialization that every rank must see first after RST_HI: FSP-WR 1 and
// the list of set point 1, FSP-WR 0 and the list of set point 0, ZQ start and ZQ latch
function automatic void port_init_sequence(output integer seq[$]);
  integer sp;
  integer i;
  integer entry;
  integer ma;
  seq.delete();
  ma = tb_pkg::tbl_field_ma(tb_pkg::F_FSP_WR);
  for (sp = 1; sp >= 0; sp = sp - 1) begin
    seq.push_back((1 << 16) | (ma << 8) |
                  (tb_pkg::tbl_field_put(tb_pkg::F_FSP_WR,
                                         tb_pkg::tbl_field_base(0, tb_pkg::F_FSP_WR), sp) & 'hFF));
    for (i = 0; i < PGW_INIT_ENTRIES; i = i + 1) begin
      entry = tb_pkg::tbl_init_entry(sp, i);
      if (entry[PGW_IE_VALID_BIT])
        seq.push_back((1 << 16) | (((entry >> PGW_IE_MA_LSB) & 'h3F) << 8) | (entry & 'hFF));
    end
  end
  seq.push_back((2 << 16) | tb_pkg::tbl_mpc(tb_pkg::MPC_ZQ_START));
  seq.push_back((2 << 16) | tb_pkg::tbl_mpc(tb_pkg::MPC_ZQ_LATCH));
endfunction

function automatic string port_cmd_text(input integer entry);
  case (entry >> 16)
    1: return $sformatf("MRW MR%0d 0x%02h", (entry >> 8) & 'h3F, entry & 'hFF);
    2: return $sformatf("MPC 0x%02h", entry & 'h7F);
    default: return $sformatf("command part %0d", entry & 'hFF);
  endcase
endfunction

// Return 1 when every rank of a channel is out of reset with CKE high and has received the whole
// device initialization as its first commands since its last reset
function automatic bit port_initialized(input integer c, input bit verbose);
  integer r;
  integer i;
  integer seq[$];
  tb_pkg::tb_dev_state st;
  port_init_sequence(seq);
  port_initialized = 1'b1;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    st = tb_pkg::dev_get(c, r);
    if (st.in_reset || !st.cke) begin
      if (verbose)
        $display("port: ch%0d rank%0d device %0s", c, r, st.in_reset ? "in reset" : "with CKE low");
      port_initialized = 1'b0;
      continue;
    end
    for (i = 0; i < seq.size(); i = i + 1) begin
      if (i >= st.cmd_log.size()) begin
        if (verbose)
          $display("port: ch%0d rank%0d received %0d commands since reset, the device initialization has %0d, next %0s missing",
                   c, r, st.cmd_log.size(), seq.size(), port_cmd_text(seq[i]));
        port_initialized = 1'b0;
        break;
      end
      if (st.cmd_log[i] != seq[i]) begin
        if (verbose)
          $display("port: ch%0d rank%0d command %0d since reset is %0s, the device initialization sends %0s",
                   c, r, i, port_cmd_text(st.cmd_log[i]), port_cmd_text(seq[i]));
        port_initialized = 1'b0;
        break;
      end
    end
  end
endfunction

task automatic port_check_initialized(input integer c, input string when);
  /*verilator no_inline_task*/
  if (!port_initialized(c, 1'b1))
    fail($sformatf("ch%0d devices not initialized %0s", c, when));
  else
    $display("port: ch%0d devices out of reset with the whole device initialization %0s", c, when);
endtask

// Check that no command went out while RESET_n was low since the last clear
task automatic port_check_no_cmd_in_reset(input string when);
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (port_cmd_in_reset[c] != 0)
      fail($sformatf("ch%0d sent commands in %0d clocks with phy_dfi_reset_n low %0s, first at cycle %0d",
                     c, port_cmd_in_reset[c], when, port_first_cmd_in_reset[c]));
  end
endtask

// Print and check the device model's rule hits that these tests are about
task automatic port_check_device_rules(input string when);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  tb_pkg::tb_dev_state st;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      st = tb_pkg::dev_get(c, r);
      if (st.rule_hits.exists("RESET"))
        fail($sformatf("ch%0d rank%0d device model reports %0d RESET violations %0s", c, r,
                       st.rule_hits["RESET"], when));
      if (st.rule_hits.exists("CMD_EYE"))
        fail($sformatf("ch%0d rank%0d device model reports %0d commands it could not decode %0s",
                       c, r, st.rule_hits["CMD_EYE"], when));
    end
  end
endtask

// Read CTRL and compare it with the expected bits
task automatic port_check_ctrl(input [31:0] expected, input string when);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg_read(PGW_REG_CTRL, v);
  $display("port: CTRL 0x%08h %0s", v, when);
  check_eq($sformatf("CTRL %0s", when), v, expected);
endtask

// Check a channel held in reset after a run that failed in the device initialization
task automatic port_check_held(input integer c, input bit aborted, input string when);
  /*verilator no_inline_task*/
  integer r;
  rev_check_held(c, PGW_ERR_RESET_HELD, PGW_STEP_DEVINIT, aborted, when);
  check_eq($sformatf("ch%0d phy_dfi_cke %0s", c, when), phy_dfi_cke[c*CMD_W+:CMD_W], 0);
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    check_eq($sformatf("ch%0d rank%0d device in reset %0s", c, r, when),
             tb_pkg::dev_get(c, r).in_reset, 1);
  end
endtask

// Judge a channel whose device initialization was stopped: either the devices are held in reset
// with the reset held code, or they are initialized and usable. A stop that came after the last
// command of the device initialization (late) may also leave a run that completes without failure.
task automatic port_judge_stopped(input integer c, input integer err, input bit aborted,
                                  input string expect_outcome, input bit late, output bit held);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  held = (phy_dfi_reset_n[c] !== 1'b1);
  $display("port: ch%0d CH_STATE 0x%08h after the stop (done %0d failed %0d aborted %0d ERR %0d FAIL_STEP %0d), phy_dfi_reset_n %b",
           c, v, v[9], v[10], v[11], v[19:16], v[23:20], phy_dfi_reset_n[c]);
  if (late && !held && !v[10])
    $display("port: ch%0d the stop came after the last command of the device initialization at cycle %0d, and the run completed",
             c, port_last_cmd_at[c]);
  else if (expect_outcome == "held" && !held) fail($sformatf("ch%0d not held in reset", c));
  if (expect_outcome == "init" && held) fail($sformatf("ch%0d held in reset", c));
  if (held) begin
    $display("port: ch%0d outcome: devices held in reset", c);
    port_check_held(c, aborted, "after the stopped device initialization");
    return;
  end
  $display("port: ch%0d outcome: device initialization completed", c);
  port_check_initialized(c, "after the stopped device initialization");
  check_eq($sformatf("ch%0d done", c), v[9], 1);
  if (v[10]) begin
    check_eq($sformatf("ch%0d error of a failed run with initialized devices", c), v[19:16], err);
    check_eq($sformatf("ch%0d failed step", c), v[23:20], PGW_STEP_DEVINIT);
    check_eq($sformatf("ch%0d aborted", c), v[11], aborted);
  end else begin
    check_eq($sformatf("ch%0d error", c), v[19:16], PGW_ERR_NONE);
    check_eq($sformatf("ch%0d aborted", c), v[11], 0);
  end
endtask

localparam integer START_SLACK = 8;

// Wait for the next fall of init_start on a channel
task automatic port_wait_fall(input integer c, output integer fall);
  /*verilator no_inline_task*/
  integer n;
  n = 0;
  port_fall_at[c] = -1;
  while (port_fall_at[c] < 0 && n < 200000) begin
    @(posedge clk);
    n = n + 1;
  end
  fall = port_fall_at[c];
  if (fall < 0) fail($sformatf("ch%0d init_start never fell", c));
endtask

// Stop the device initialization with an abort or with the watchdog of step 0
task automatic test_port_devinit_stop();
  /*verilator no_inline_task*/
  integer c;
  integer at;
  integer fall;
  integer bound;
  integer err;
  integer r;
  integer i;
  integer abort_at;
  bit again;
  bit held;
  bit late;
  bit abort;
  string stop;
  string outcome;
  reg [NUM_CH-1:0] stopped;
  reg [NUM_CH-1:0] held_ch;
  reg [31:0] v;
  config_random();
  cfg_sp = 0;
  again = $test$plusargs("again");
  if (!$value$plusargs("stop=%s", stop)) stop = "abort";
  if (!$value$plusargs("expect=%s", outcome)) outcome = "either";
  abort = (stop == "abort");
  if (!$value$plusargs("at=%d", at)) at = again ? $urandom_range(5, 190) : $urandom_range(1, 1100);
  if (!$value$plusargs("wdog_bound=%d", bound)) bound = $urandom_range(5, 1000);
  err = abort ? PGW_ERR_ABORTED : PGW_ERR_WATCHDOG;

  // Train set point 0 cold first when asked
  if (again) begin
    $display("port_devinit_stop: first cold start naming set point 0");
    cold_start_all(1'b1);
    wait_inits();
    check_trained(0, 1'b1);
    save_results(0);
    port_check_device_rules("in the first cold start");
    clear_irq();
    clear_monitor(1'b0);
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  end else begin
    do_reset(8);
    record_power_on_vref();
    eyes_normal();
    write_config();
    reg_write(PGW_REG_STEP_EN, 32'h1);
    load_table();
    reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
    set_table_valid();
    clear_monitor(1'b1);
  end
  if (!abort) begin
    reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_DEVINIT), 32'(bound));
    $display("port_devinit_stop: WDOG[0] %0d clocks", bound);
  end

  // Start every channel cold naming set point 0 and stop channel 0, or every channel by the
  // watchdog
  port_clear();
  $display("port_devinit_stop: %0s start naming set point 0, %0s",
           again ? "second cold" : "first", abort ? $sformatf("ABORT of ch0 %0d clocks after the fall of init_start", at) : "watchdog of step 0");
  stopped = abort ? 1 : '1;
  port_set_hold_if_low(MAX_CH'(stopped));
  request_init_all(0);
  if (abort) begin
    port_wait_fall(0, fall);
    $display("port_devinit_stop: ch0 init_start fell at cycle %0d", fall);
    while (cyc < fall + at - 1) @(posedge clk);
    if (again && port_rst_hi[0] != 0) fail("ch0 sent RST_HI before the abort");
    reg_write(PGW_REG_ABORT, 32'h1);
    abort_at = cyc;
    $display("port_devinit_stop: ABORT written at cycle %0d, %0d clocks after the fall, RST_LO %0d RST_HI %0d so far",
             cyc, cyc - fall, port_rst_lo[0], port_rst_hi[0]);
    reg_read(ch_reg(0, PGW_REG_CH_STATE), v);
    $display("port_devinit_stop: ch0 CH_STATE 0x%08h (busy %0d, step %0d) after the abort", v, v[8],
             v[7:4]);
  end
  wait_inits();

  // Check every channel
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("port: ch%0d %0d RST_LO (first at %0d), %0d RST_HI (first at %0d), %0d command clocks",
             c, port_rst_lo[c], port_first_lo[c], port_rst_hi[c], port_first_hi[c], port_cmds[c]);
    if (again && !stopped[c] && port_rst_lo[c] == 0)
      fail($sformatf("ch%0d sent no RST_LO in the second cold start", c));
  end
  port_check_no_cmd_in_reset("in the stopped run");
  held_ch = '0;
  expect_defaults();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (stopped[c]) begin
      // The watchdog counts from the step's start, which follows the fall by a few clocks that the
      // ports do not show, so allow START_SLACK clocks there
      late = !again && port_last_cmd_at[c] >= 0 &&
          (abort ? abort_at > port_last_cmd_at[c] :
                   port_fall_at[c] + bound + START_SLACK > port_last_cmd_at[c]);
      port_judge_stopped(c, err, abort, outcome, late, held);
      held_ch[c] = held;
    end else begin
      reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
      $display("port: ch%0d CH_STATE 0x%08h", c, v);
      check_eq($sformatf("ch%0d failed", c), v[10], 0);
      port_check_initialized(c, "after the cold start");
    end

    // A second cold start that initialized the devices restores the stored set point 0
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    if (again && !held_ch[c] && !v[10]) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][0][i];
        expect_slots(c, r, slot_buf);
      end
      check_phy_codes(c);
    end
  end

  // Keep the held devices in reset in MC while the controller drives RESET_n high
  repeat (500) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (port_rise_in_mc[c] != 0 && !port_initialized(c, 1'b0))
      fail($sformatf("ch%0d phy_dfi_reset_n rose in MC with uninitialized devices", c));
    if (held_ch[c]) begin
      check_eq($sformatf("ch%0d phy_dfi_reset_n of a held channel 500 clocks into MC", c),
               phy_dfi_reset_n[c], 0);
      check_eq($sformatf("ch%0d phy_dfi_reset_n rises in MC while held", c), port_rise_in_mc[c], 0);
    end
  end
  port_check_device_rules("after the stopped run");

  // Recover every channel with a cold start
  port_set_hold_if_low('0);
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_DEVINIT), PGW_RST_WDOG);
  clear_irq();
  clear_monitor(1'b0);
  port_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  $display("port_devinit_stop: recovering cold start naming set point 0");
  request_init_all(0);
  wait_inits();
  port_check_no_cmd_in_reset("in the recovering cold start");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("port: ch%0d CH_STATE 0x%08h after the recovering cold start", c, v);
    check_eq($sformatf("ch%0d failed after the recovering cold start", c), v[10], 0);
    check_eq($sformatf("ch%0d RST_HI in the recovering cold start", c), port_rst_hi[c] > 0, 1);
    port_check_initialized(c, "after the recovering cold start");
  end
  port_check_device_rules("after the recovering cold start");
  port_check_ctrl(32'h1 << PGW_CTRL_TABLE_VALID, "after every channel took its cold start");
endtask

// Give a channel's warm start after an abandoned cold start
task automatic test_port_cold_mark();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer i;
  integer sp;
  integer trained;
  integer checked;
  integer distinct;
  reg [31:0] v;
  config_random();
  if (!$value$plusargs("sp=%d", sp)) sp = 0;

  // Train and store the set points, ending at the clock of sp
  if (sp == 1) begin
    clk_eyes(0, 12);
    clk_cold_start_sp1();
    clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
    save_results(0);
    save_results(1);
    trained = 3;
  end else begin
    cfg_sp = 0;
    cold_start_all(1'b1);
    wait_inits();
    check_trained(0, 1'b1);
    save_results(0);
    trained = 1;
  end
  port_check_device_rules("after the training");
  check_eq("clk_sp_cur after the training", clk_sp_cur, sp);

  // Mark a cold start and start channel 1 alone naming set point 1
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  port_check_ctrl(32'h3, "after the write of COLD_START");
  $display("port_cold_mark: ch1 alone starts naming set point 1 at the set point %0d clock", sp);
  request_init(1, 1);
  wait_inits();
  clk_check_state(1, 1, 0, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, trained, 1);
  clk_check_not_run(1);
  check_eq("ch1 RST_LO in the abandoned start", port_rst_lo[1], 0);
  check_eq("clk_sp_cur after the abandoned start", clk_sp_cur, sp);
  port_check_ctrl(32'h3, "while the other channels hold their mark");

  // Start channel 1 warm naming the set point the clock runs at
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  $display("port_cold_mark: ch1 starts again naming set point %0d, warm", sp);
  request_init(1, sp);
  wait_inits();
  $display("port: ch1 %0d RST_LO, %0d RST_HI, %0d command clocks, %0d CBT pulses, %0d switches", port_rst_lo[1],
           port_rst_hi[1], port_cmds[1], pulses.size(), clk_sw_req_at.size());
  check_eq("ch1 RST_LO in the warm start", port_rst_lo[1], 0);
  check_eq("CBT pulses in the warm start", pulses.size(), 0);
  check_eq("clock switches in the warm start", clk_sw_req_at.size(), 0);
  clk_check_state(1, 0, 0, PGW_ERR_NONE, 0, trained, sp);
  reg_read(ch_reg(1, PGW_REG_CH_STEP_STATUS), v);
  check_eq("ch1 CH_STEP_STATUS of the restore", v, step_status_value(
           PGW_SST_NOT_RUN, PGW_SST_NOT_RUN, PGW_SST_DISABLED));
  expect_defaults();
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[1][r][sp][i];
    expect_slots(1, r, slot_buf);
    check_eq($sformatf("ch1 rank%0d FSP%0d VREF(CA) after the warm start", r, sp),
             clk_dev_field(1, r, sp, tb_pkg::F_VREF_CA), saved_set[1][r][sp][PGW_SLOT_VREF_CA]);
  end
  check_phy_codes(1);
  clk_check_devices(sp, '0);
  port_check_ctrl(32'h3, "after the warm start of ch1");

  // At set point 0, start the other channels cold, which consumes the last marks
  if (sp == 0) begin
    clear_irq();
    clear_monitor(1'b0);
    port_clear();
    $display("port_cold_mark: the other channels start cold naming set point 0");
    for (c = 0; c < NUM_CH; c = c + 1) if (c != 1) request_init(c, 0);
    wait_inits();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (c == 1) continue;
      check_eq($sformatf("ch%0d RST_LO in the cold start", c), port_rst_lo[c] > 0, 1);
      port_check_initialized(c, "after the cold start");
      clk_check_state(c, 0, 0, PGW_ERR_NONE, 0, trained, 0);
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][0][i];
        expect_slots(c, r, slot_buf);
      end
      check_phy_codes(c);
    end
    check_eq("ch1 RST_LO while the other channels start cold", port_rst_lo[1], 0);
    port_check_ctrl(32'h1, "after every channel consumed its mark");
  end
  port_check_no_cmd_in_reset("in the starts after the mark");
  port_check_device_rules("after the starts");
  check_codes_stored(sp, cfg_default_code, hv_boot(), "at the end", checked, distinct);
  check_results_saved(0, "at the end");
  if (sp == 1) check_results_saved(1, "at the end");
endtask

// Hold every channel in reset with an abort of set point 0's command bus training in a cold
// start naming set point 1
task automatic port_make_hold();
  /*verilator no_inline_task*/
  integer c;
  integer n;
  mc_init_timeout = 32'd3000000;
  cfg_sp = 1;
  write_config();
  reg_write(PGW_REG_STEP_EN, 32'h3);
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  clear_monitor(1'b1);
  $display("port_cold_first: cold start naming set point 1, aborted in the set point 0 CBT");
  request_init_all(1);
  n = 0;
  while (pulses.size() < 8 && n < 200000) begin
    @(posedge clk);
    n = n + 1;
  end
  if (pulses.size() < 8) fail("no CBT pulses at the set point 0 clock");
  check_eq("clk_sp_cur at the abort", clk_sp_cur, 0);
  reg_write(PGW_REG_ABORT, 32'((1 << NUM_CH) - 1));
  $display("port_cold_first: ABORT of every channel at cycle %0d after %0d CBT pulses", cyc,
           pulses.size());
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1)
    rev_check_held(c, PGW_ERR_RESET_HELD, PGW_STEP_CBT, 1'b1, "after the aborted cold start");
  select_sp(0);
  cfg_sp = 0;
endtask

// Hold every channel in reset through the device-reset fallback of a warm retrain at the set point
// 1 clock, whose CBT bound expires inside the search and whose cleanup bound is a few clocks
task automatic port_make_fallback_hold();
  /*verilator no_inline_task*/
  integer c;
  integer entry;
  integer probe;
  reg [31:0] v;
  mc_init_timeout = 32'd3000000;
  cfg_sp = 1;
  write_config();
  reg_write(PGW_REG_STEP_EN, 32'h3);
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  clear_monitor(1'b1);
  $display("port_cold_first: cold start naming set point 1");
  request_init_all(1);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d failed in the cold start naming set point 1", c), v[10], 0);
  end

  // Retrain set point 1 with bounds that end in the fallback
  entry = timing(1, PGW_T_MRD) + timing(1, PGW_T_CACKEL) + timing(1, PGW_T_CAENT) + timing(
      1, PGW_T_DSTRAIN) + timing(1, PGW_T_DHTRAIN) + timing(1, PGW_T_VREFCA_LONG) +
      timing(1, PGW_T_CACD) + 20;
  probe = cfg_trials * (timing(1, PGW_T_CACD) + 1) + timing(1, PGW_T_ADR) + 10;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), 32'(entry + (5 * probe) / 2));
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'($urandom_range(1, 4)));
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  $display("port_cold_first: warm retrain of set point 1 with WDOG[1] %0d and a cleanup bound of a few clocks",
           entry + (5 * probe) / 2);
  request_init_all(1);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1)
    rev_check_held(c, PGW_ERR_RESET_HELD, -1, 1'b0, "after the fallback at the set point 1 clock");
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), PGW_RST_WDOG);
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), PGW_RST_WDOG);
  select_sp(0);
  cfg_sp = 0;
endtask

// Raise init_start again a while after the first RST_HI of channel 0
task automatic port_restart_in_devinit();
  /*verilator no_inline_task*/
  integer n;
  integer wait_clocks;
  n = 0;
  while (port_rst_hi[0] == 0 && n < 5000) begin
    @(posedge clk);
    n = n + 1;
  end
  if (port_rst_hi[0] == 0) fail("ch0 sent no RST_HI within 5000 clocks of the start");
  wait_clocks = $urandom_range(1, 600);
  repeat (wait_clocks) @(posedge clk);
  $display("port_cold_first: init_start raised again at cycle %0d, %0d clocks after the RST_HI of ch0",
           cyc, wait_clocks);
  mc_force_start <= '1;
  repeat ($urandom_range(2, 20)) @(posedge clk);
  mc_force_start <= '0;

  // Count RST_HI from the restart on
  for (n = 0; n < MAX_CH; n = n + 1) begin
    port_rst_hi[n] = 0;
    port_first_hi[n] = -1;
  end
endtask

// Run the device initialization on a start whose devices were never initialized since their
// last reset, whatever STEP_EN[0] holds: the first start after reset, a restart inside the device
// initialization (+restart), a start after a reset hold (+after_hold) and a start after the
// fallback left the devices in reset (+after_fallback)
task automatic test_port_cold_first();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer step_en;
  bit after_hold;
  bit after_fallback;
  bit restart;
  reg [31:0] v;
  config_random();
  cfg_sp = 0;
  if (!$value$plusargs("step_en=%d", step_en)) step_en = 2;
  after_hold = $test$plusargs("after_hold");
  after_fallback = $test$plusargs("after_fallback");
  restart = $test$plusargs("restart");
  do_reset(8);
  record_power_on_vref();
  eyes_normal();
  if (after_hold) port_make_hold();
  if (after_fallback) port_make_fallback_hold();
  write_config();
  reg_write(PGW_REG_STEP_EN, 32'(step_en));
  if (!after_hold && !after_fallback) begin
    load_table();
    reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
    set_table_valid();
  end
  clear_irq();
  clear_monitor(1'b1);
  port_clear();
  $display("port_cold_first: %0s naming set point 0 with STEP_EN 0x%03h",
           after_hold ? "start after the reset hold" :
           after_fallback ? "start after the fallback" : "first start after reset", step_en);
  request_init_all(0);
  if (restart) port_restart_in_devinit();
  wait_inits();
  port_check_no_cmd_in_reset("in the start");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("port: ch%0d %0d RST_LO, %0d RST_HI (first at %0d), first command with RESET_n low at %0d",
             c, port_rst_lo[c], port_rst_hi[c], port_first_hi[c], port_first_cmd_in_reset[c]);
    check_eq($sformatf("ch%0d RST_HI in the start", c), port_rst_hi[c] > 0, 1);
    port_check_initialized(c, "after the start");
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("port: ch%0d CH_STATE 0x%08h", c, v);
    check_eq($sformatf("ch%0d done", c), v[9], 1);
    check_eq($sformatf("ch%0d failed", c), v[10], 0);
    check_eq($sformatf("ch%0d set point 0 trained", c), v[24], step_en[1]);
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    if (step_en[1])
      check_eq($sformatf("ch%0d CBT step status", c), (v >> 2) & 3, PGW_SST_OK);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), tb_pkg::dev_get(c, r).cbt, 0);
      reg_read(results_addr(c, r, 0, PGW_SLOT_VALID), v);
      if (step_en[1])
        check_eq($sformatf("ch%0d rank%0d sp0 valid mark", c, r), v, PGW_SLOT_VALID_MARK);
    end
  end
  port_check_device_rules("after the start");
endtask

// Place every set point 1 CA eye clear of the default code
task automatic port_eyes_off_default();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer centre;
  integer width;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < EYE_BITS; b = b + 1) begin
        add_eye(c, r, b, 0, cfg_default_code - 3 + $urandom_range(0, 6), $urandom_range(50, 60),
                eye_vref_centre(), 127);
        width = $urandom_range(40, 46);
        if (b == EYE_CS) centre = cfg_default_code - 3 + $urandom_range(0, 6);
        else begin
          centre = width / 2 + $urandom_range(6, 10);
          if ($urandom_range(0, 1) == 0) centre = -centre;
          centre = cfg_default_code + centre;
        end
        add_eye(c, r, b, 1, centre, width, eye_vref_centre(), 127);
      end
    end
  end
  apply_eyes();
endtask

// Check that every CA and CS code of a channel lies in its set point 1 eye, without noise
task automatic port_check_codes_decode(input integer c, input integer sp, input string when);
  /*verilator no_inline_task*/
  integer r;
  integer b;
  integer code;
  integer vref;
  tb_pkg::tb_dev_state st;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    st = tb_pkg::dev_get(c, r);
    vref = st.vref_ca();
    for (b = 0; b < EYE_BITS; b = b + 1) begin
      code = (b < PGW_CA_W) ? integer'(phy_ca_code[((c*NUM_RANK+r)*PGW_CA_W+b)*7+:7]) :
          integer'(phy_cs_code[(c*NUM_RANK+r)*7+:7]);
      if (!st.eye_pass(sp, b, code, vref, 1'b0))
        fail($sformatf("ch%0d rank%0d %0s code %0d outside its set point %0d eye (centre %0d) %0s",
                       c, r, (b < PGW_CA_W) ? $sformatf("CA%0d", b) : "CS", code, sp,
                       st.true_centre_sp(sp, b), when));
    end
  end
endtask

// Abort write leveling at the set point 1 clock with set point 1 eyes away from the default code
task automatic test_port_sp1_codes();
  /*verilator no_inline_task*/
  integer c;
  integer at;
  integer entry[MAX_CH];
  integer n;
  integer r;
  integer i;
  string outcome;
  bit stored;
  reg [NUM_CH-1:0] aborted;
  reg [31:0] v;
  config_random();
  cfg_sp = 1;
  stored = $test$plusargs("stored");
  cfg_default_code = PGW_RST_DEFAULT_CODE[6:0];
  if (!$value$plusargs("at=%d", at)) at = 30;
  if (!$value$plusargs("expect=%s", outcome)) outcome = "either";
  wl_draw(0, 1);
  port_eyes_off_default();

  // Start every channel cold naming set point 1 with write leveling
  mc_init_timeout = 32'd3000000;
  do_reset(8);
  record_power_on_vref();
  write_config();
  reg_write(PGW_REG_STEP_EN, 32'h7);
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  clear_monitor(1'b1);
  clk_log_clear();
  port_clear();
  $display("port_sp1_codes: cold start naming set point 1 with STEP_EN 0x007, default code %0d",
           cfg_default_code);
  request_init_all(1);

  // Store both set points first when asked, then retrain set point 1 warm
  if (stored) begin
    wait_inits();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
      $display("port: ch%0d CH_STATE 0x%08h after the first cold start", c, v);
      check_eq($sformatf("ch%0d failed in the first cold start", c), v[10], 0);
      check_eq($sformatf("ch%0d trained set points", c), v[25:24], 3);
    end
    save_results(1);
    clear_irq();
    clear_monitor(1'b0);
    clk_log_clear();
    port_clear();
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
    $display("port_sp1_codes: warm retrain of set point 1 at the set point 1 clock");
    request_init_all(1);
  end

  // Abort each channel a few clocks into its write leveling at the set point 1 clock
  for (c = 0; c < MAX_CH; c = c + 1) entry[c] = -1;
  aborted = '0;
  n = 0;
  while (aborted != {NUM_CH{1'b1}} && mc_init_busy != '0 && n < 3000000) begin
    @(negedge clk);
    n = n + 1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (aborted[c]) continue;
      if (entry[c] < 0 && clk_sp_cur === 1'b1 && tb_wl_pkg::wl_get(c, 0).leveling) begin
        entry[c] = cyc;
        $display("port_sp1_codes: ch%0d rank0 enters write leveling at the set point 1 clock at cycle %0d",
                 c, cyc);
      end
      if (entry[c] >= 0 && cyc >= entry[c] + at) begin
        port_check_codes_decode(c, 1, "in write leveling at the set point 1 clock");
        reg_write(PGW_REG_ABORT, 32'(1 << c));
        $display("port_sp1_codes: ABORT of ch%0d at cycle %0d", c, cyc);
        aborted[c] = 1'b1;
      end
    end
  end
  if (aborted != {NUM_CH{1'b1}})
    fail($sformatf("write leveling at the set point 1 clock not reached, aborted %b", aborted));
  wait_inits();

  // Check each channel in MC at the set point 1 clock
  check_eq("clk_sp_cur after the aborted run", clk_sp_cur, 1);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("port: ch%0d CH_STATE 0x%08h after the abort (ERR %0d FAIL_STEP %0d), phy_dfi_reset_n %b",
             c, v, v[19:16], v[23:20], phy_dfi_reset_n[c]);
    check_eq($sformatf("ch%0d failed", c), v[10], 1);
    check_eq($sformatf("ch%0d aborted", c), v[11], 1);
    check_eq($sformatf("ch%0d failed step", c), v[23:20], PGW_STEP_WLVL);
    if (outcome == "held" && phy_dfi_reset_n[c] === 1'b1) fail($sformatf("ch%0d not held in reset", c));
    if (outcome == "kept" && phy_dfi_reset_n[c] !== 1'b1) fail($sformatf("ch%0d held in reset", c));
    if (phy_dfi_reset_n[c] === 1'b1) begin
      check_eq($sformatf("ch%0d error", c), v[19:16], PGW_ERR_ABORTED);
      port_check_codes_decode(c, 1, "in MC after the abort");

      // A stored set point 1 is restored after the failure
      for (r = 0; r < NUM_RANK && stored; r = r + 1) begin
        for (i = 0; i < PGW_CA_W; i = i + 1)
          check_eq($sformatf("ch%0d rank%0d phy_ca_code bit %0d after the abort", c, r, i),
                   phy_ca_code[((c*NUM_RANK+r)*PGW_CA_W+i)*7+:7], saved_set[c][r][1][PGW_SLOT_CA+i]);
        check_eq($sformatf("ch%0d rank%0d phy_cs_code after the abort", c, r),
                 phy_cs_code[(c*NUM_RANK+r)*7+:7], saved_set[c][r][1][PGW_SLOT_CS]);
      end
    end else begin
      check_eq($sformatf("ch%0d error of a held channel", c), v[19:16], PGW_ERR_RESET_HELD);
    end
  end
  port_check_device_rules("after the aborted run");

  // Move back to set point 0 with a cold start
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  $display("port_sp1_codes: cold start naming set point 0 at the set point 1 clock");
  request_init_all(0);
  wait_inits();
  check_eq("clk_sp_cur after the cold start", clk_sp_cur, 0);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("port: ch%0d CH_STATE 0x%08h after the cold start, %0d command clocks at the set point 1 clock",
             c, v, port_cmds_at_sp1[c]);
    check_eq($sformatf("ch%0d failed after the cold start", c), v[10], 0);
    port_check_initialized(c, "after the cold start naming set point 0");
  end
  port_check_no_cmd_in_reset("in the cold start naming set point 0");
  port_check_device_rules("after the cold start naming set point 0");
endtask

task automatic run_port_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "port_devinit_stop": test_port_devinit_stop();
    "port_cold_mark": test_port_cold_mark();
    "port_cold_first": test_port_cold_first();
    "port_sp1_codes": test_port_sp1_codes();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
