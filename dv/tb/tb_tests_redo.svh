// Restart tests of the refresh count

localparam integer REDO_TIMEOUT = 4000000;
localparam integer REDO_POLL_LIMIT = 400000;
localparam real REDO_DRIVE_DELAY = 0.2;

// Controller pulses

// Clocks left of each channel's forced init_start pulse
integer redo_force_left[MAX_CH] = '{default: 0};

always @(posedge clk) begin : redo_force_timer
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (redo_force_left[c] > 0) begin
      redo_force_left[c] = redo_force_left[c] - 1;
      if (redo_force_left[c] == 0) mc_force_start[c] <= 1'b0;
    end
  end
end

// Raise init_start on the channels of a mask for hold clocks, starting in the next clock. Return
// in that clock with its number, so the pulse is high from rise to rise + hold - 1.
task automatic redo_raise(input [NUM_CH-1:0] mask, input integer hold, output integer rise);
  /*verilator no_inline_task*/
  integer c;
  @(posedge clk);
  #(REDO_DRIVE_DELAY);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (mask[c]) begin
      mc_force_start[c] <= 1'b1;
      redo_force_left[c] = hold;
    end
  end
  rise = cyc;
endtask

// Raise init_start so that it is first high in clock at
task automatic redo_raise_at(input [NUM_CH-1:0] mask, input integer at, input integer hold);
  /*verilator no_inline_task*/
  integer rise;
  if (cyc >= at) fail($sformatf("clock %0d for a rise already passed at cycle %0d", at, cyc));
  while (cyc < at - 1) @(negedge clk);
  redo_raise(mask, hold, rise);
  if (rise != at) fail($sformatf("rise came in clock %0d, planned for %0d", rise, at));
endtask

// Wait for the fall of init_start on every channel after a request of the controller model
task automatic redo_wait_falls(output integer fall);
  /*verilator no_inline_task*/
  integer c;
  port_wait_fall(0, fall);
  for (c = 1; c < NUM_CH; c = c + 1) begin
    while (mc_dfi_init_start[c] !== 1'b0 || mc_dfi_init_complete[c] === 1'b1) @(negedge clk);
  end
endtask

// Wait for the falling edge of a clock
task automatic redo_wait_until(input integer at);
  /*verilator no_inline_task*/
  while (cyc < at) @(negedge clk);
endtask

// Refresh count

// Count of every rank in quarters of T_REFI from the last zero, with the REFab seen
integer redo_count[MAX_CH][MAX_RANK];
integer redo_refs[MAX_CH][MAX_RANK];
integer redo_timer[MAX_CH];
bit redo_counting[MAX_CH] = '{default: 1'b0};
bit redo_zero_at_fall[MAX_CH] = '{default: 1'b0};

// Edges of init_start and init_complete, and the sequencer's end of run
integer redo_rise_at[MAX_CH];
integer redo_fall_at[MAX_CH];
integer redo_complete_at[MAX_CH];
integer redo_complete_end_at[MAX_CH];
integer redo_completes[MAX_CH];
integer redo_done_at[MAX_CH];
reg [MAX_CH-1:0] redo_prev_start = '0;
reg [MAX_CH-1:0] redo_prev_complete = '0;
reg [MAX_CH-1:0] redo_seq_done = '0;
integer redo_irq_at = -1;
reg redo_prev_irq = 1'b0;

initial begin : redo_init
  integer c;
  integer r;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    redo_timer[c] = 0;
    redo_rise_at[c] = -1;
    redo_fall_at[c] = -1;
    redo_complete_at[c] = -1;
    redo_complete_end_at[c] = -1;
    redo_completes[c] = 0;
    redo_done_at[c] = -1;
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      redo_count[c][r] = 0;
      redo_refs[c][r] = 0;
    end
  end
end

// Follow the sequencer's end of run, the anchor of the tests at the finish
genvar redo_g;
generate
  for (redo_g = 0; redo_g < NUM_CH; redo_g = redo_g + 1) begin : g_redo_done
    always @(negedge clk) redo_seq_done[redo_g] = (dut.g_chan[redo_g].u_chan.u_seq.seq_init_done === 1'b1);
  end
endgenerate

always @(negedge clk) begin : redo_monitor
  integer c;
  integer r;
  integer p;
  integer q;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!monitor_on) continue;

    // Start the count at a fall that the test marked as a hand-over
    if (redo_prev_start[c] && mc_dfi_init_start[c] !== 1'b1) begin
      redo_fall_at[c] = cyc;
      if (redo_zero_at_fall[c]) begin
        redo_zero_at_fall[c] = 1'b0;
        redo_counting[c] = 1'b1;
        redo_timer[c] = 0;
        for (r = 0; r < NUM_RANK; r = r + 1) redo_count[c][r] = 0;
      end
    end
    if (!redo_prev_start[c] && mc_dfi_init_start[c] === 1'b1) redo_rise_at[c] = cyc;
    if (!redo_prev_complete[c] && mc_dfi_init_complete[c] === 1'b1) begin
      redo_complete_at[c] = cyc;
      redo_completes[c] = redo_completes[c] + 1;
      redo_counting[c] = 1'b0;
    end
    if (redo_prev_complete[c] && mc_dfi_init_complete[c] !== 1'b1) redo_complete_end_at[c] = cyc;
    if (redo_seq_done[c]) redo_done_at[c] = cyc;

    // Advance the quarter timer of the clock's set point
    if (redo_counting[c]) begin
      q = tb_pkg::tbl_timing(clk_sp_cur ? 1 : 0, tb_pkg::T_REFI) / 4;
      if (q == 0) q = 1;
      redo_timer[c] = redo_timer[c] + 1;
      if (redo_timer[c] >= q) begin
        redo_timer[c] = 0;
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          redo_count[c][r] = redo_count[c][r] + tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, r).ref_rate);
          if (redo_count[c][r] > 255) redo_count[c][r] = 255;
        end
      end
    end

    // Take every REFab to a rank with CKE high, and clear the count while the devices are in reset
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (p = 0; p < PGW_PHASES; p = p + 1) begin
        if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 && phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
            phy_dfi_address[c*PGW_ADDR_W+p*6+:6] === 6'b101000) begin
          redo_refs[c][r] = redo_refs[c][r] + 1;
          if (redo_counting[c]) redo_count[c][r] = redo_count[c][r] - 4;
        end
      end
      if (phy_dfi_reset_n[c] !== 1'b1) redo_count[c][r] = 0;
    end
  end
  if (monitor_on && !redo_prev_irq && irq === 1'b1) redo_irq_at = cyc;
  redo_prev_irq = (irq === 1'b1);
  redo_prev_start = MAX_CH'(mc_dfi_init_start);
  redo_prev_complete = MAX_CH'(mc_dfi_init_complete);
end

// Total REFab of a channel
function automatic integer redo_refs_of(input integer c);
  integer r;
  redo_refs_of = 0;
  for (r = 0; r < NUM_RANK; r = r + 1) redo_refs_of = redo_refs_of + redo_refs[c][r];
endfunction

function automatic string redo_counts_text(input integer c);
  integer r;
  redo_counts_text = "";
  for (r = 0; r < NUM_RANK; r = r + 1)
    redo_counts_text = {redo_counts_text, $sformatf(" rank%0d %0d/4 tREFI", r, redo_count[c][r])};
endfunction

// Tell whether every rank of a channel owes at least whole refreshes (negative: is that far ahead)
function automatic bit redo_count_reached(input integer c, input integer whole);
  integer r;
  redo_count_reached = 1'b1;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    if (whole > 0 && redo_count[c][r] < 4 * whole) redo_count_reached = 1'b0;
    if (whole < 0 && redo_count[c][r] > 4 * whole) redo_count_reached = 1'b0;
  end
endfunction

// Tell whether every rank of a channel is out of reset and got the whole device initialization
// as its first commands since its last reset, CKE left aside
function automatic bit redo_devinit_done(input integer c);
  integer r;
  integer i;
  integer seq[$];
  tb_pkg::tb_dev_state st;
  port_init_sequence(seq);
  redo_devinit_done = 1'b1;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    st = tb_pkg::dev_get(c, r);
    if (st.in_reset || st.cmd_log.size() < seq.size()) begin
      redo_devinit_done = 1'b0;
      continue;
    end
    for (i = 0; i < seq.size(); i = i + 1) if (st.cmd_log[i] != seq[i]) redo_devinit_done = 1'b0;
  end
endfunction

// Tell whether every rank of a channel is in CBT mode
function automatic bit redo_in_cbt(input integer c);
  integer r;
  redo_in_cbt = 1'b1;
  for (r = 0; r < NUM_RANK; r = r + 1) if (!tb_pkg::dev_get(c, r).cbt) redo_in_cbt = 1'b0;
endfunction

// Owed checker

integer redo_warm_before;
integer redo_restarts_before;

task automatic redo_chk_mark();
  /*verilator no_inline_task*/
  ref_warm_runs(redo_warm_before);
  redo_restarts_before = dut.u_owed_chk.restarts_seen;
endtask

// Check how many warm runs the owed checker judged and how many restarts it saw since the mark
task automatic redo_chk_expect(input integer warm, input integer restarts, input string when);
  /*verilator no_inline_task*/
  integer runs;
  ref_warm_runs(runs);
  $display("redo: owed checker judged %0d warm runs and saw %0d restarts %0s", runs - redo_warm_before,
           dut.u_owed_chk.restarts_seen - redo_restarts_before, when);
  check_eq($sformatf("warm runs judged by the owed checker %0s", when), runs - redo_warm_before,
           warm);
  check_eq($sformatf("restarts seen by the owed checker %0s", when),
           dut.u_owed_chk.restarts_seen - redo_restarts_before, restarts);
endtask

// Status

// Read CH_STATE.STEP of a channel until it shows step, and return the cycle, or -1 when the run
// completed or the limit passed first
task automatic redo_wait_step(input integer c, input integer step, output integer at);
  /*verilator no_inline_task*/
  integer n;
  reg [31:0] v;
  at = -1;
  n  = 0;
  while (n < REDO_POLL_LIMIT) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    if (integer'(v[7:4]) == step) begin
      at = cyc;
      return;
    end
    if (mc_dfi_init_complete[c] === 1'b1 && mc_dfi_init_start[c] !== 1'b1) return;
    n = n + 1;
  end
endtask

// Wait until every channel of a mask shows a step
task automatic redo_wait_step_all(input [NUM_CH-1:0] mask, input integer step, input string what);
  /*verilator no_inline_task*/
  integer c;
  integer at;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    redo_wait_step(c, step, at);
    if (at < 0) fail($sformatf("ch%0d never showed step %0d (%0s)", c, step, what));
    else $display("redo: ch%0d shows step %0d (%0s) at cycle %0d", c, step, what, at);
  end
endtask

// Check that every channel of a mask still shows a step
task automatic redo_check_step(input [NUM_CH-1:0] mask, input integer step, input string what);
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] v;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("redo: ch%0d CH_STATE 0x%08h (%0s) %0s", c, v, stop_state_text(v), what);
    check_eq($sformatf("ch%0d step %0s", c, what), v[7:4], step);
  end
endtask

// Check a channel that completed without failure at set point 0 with set point 0 trained
task automatic redo_check_passed(input integer c, input string when);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  $display("redo: ch%0d CH_STATE 0x%08h (%0s) %0s", c, v, stop_state_text(v), when);
  check_eq($sformatf("ch%0d ownership %0s", c, when), v[1:0], PGW_OWN_MC);
  check_eq($sformatf("ch%0d done %0s", c, when), v[9], 1);
  check_eq($sformatf("ch%0d failed %0s", c, when), v[10], 0);
  check_eq($sformatf("ch%0d aborted %0s", c, when), v[11], 0);
  check_eq($sformatf("ch%0d error %0s", c, when), v[19:16], PGW_ERR_NONE);
  check_eq($sformatf("ch%0d set point 0 trained %0s", c, when), v[24], 1);
  check_eq($sformatf("ch%0d set point %0s", c, when), v[26], 0);
  check_eq($sformatf("ch%0d phy_dfi_reset_n %0s", c, when), phy_dfi_reset_n[c], 1);
endtask

// Setup

// Write T_REFI of set point 0 (+refi) into the table and the testbench's copy
task automatic redo_set_refi();
  /*verilator no_inline_task*/
  integer refi;
  if (!$value$plusargs("refi=%d", refi)) return;
  tb_pkg::tbl[PGW_TBL_TIMING_SP0+PGW_T_REFI] = refi;
  reg_write(PGW_REG_TABLE_BASE + 16'(4 * (PGW_TBL_TIMING_SP0 + PGW_T_REFI)), 32'(refi));
  $display("redo: T_REFI of set point 0 set to %0d clocks", refi);
endtask

// Reset and configure for a cold start at set point 0 with STEP_EN 0x003, the refresh rate and
// the limits of the ref rows, without starting
task automatic redo_prepare_cold();
  /*verilator no_inline_task*/
  do_reset(8);
  record_power_on_vref();
  eyes_normal();
  write_config();
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  ref_set_rate();
  redo_set_refi();
  clear_irq();
  clear_monitor(1'b1);
  port_clear();
endtask

// Train set point 0 with a cold start and keep its stored set, set point 1 untrained
task automatic redo_train_sp0();
  /*verilator no_inline_task*/
  config_random();
  cfg_sp = 0;
  config_list_vref(0);
  mc_init_timeout = 32'd3000000;
  redo_prepare_cold();
  $display("redo: cold start naming set point 0");
  request_init_all(0);
  wait_inits();
  check_trained(0, 1'b1);
  save_results(0);
endtask

// Start a warm retrain of set point 0 on every channel and return at the fall, counting from it
task automatic redo_start_retrain(input string name, output integer fall);
  /*verilator no_inline_task*/
  integer c;
  clear_irq();
  clear_monitor(1'b0);
  port_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  for (c = 0; c < NUM_CH; c = c + 1) redo_zero_at_fall[c] = 1'b1;
  $display("%0s: warm retrain of set point 0 with RETRAIN", name);
  request_init_all(0);
  redo_wait_falls(fall);
endtask

// Tests

// Restart a cold start inside its device initialization. The new run is cold again: it resets
// and initializes the devices once more, and neither run sends REFab.
task automatic test_redo_cold_devinit();
  /*verilator no_inline_task*/
  integer c;
  integer fall;
  integer rise;
  integer at;
  integer first_hi;
  integer devinit_len;
  integer done_at[MAX_CH];
  integer refs_before[MAX_CH];
  integer hold;
  bit all_done;
  config_random();
  cfg_sp = 0;
  mc_init_timeout = 32'd3000000;

  // Time the device initialization of a cold start without a restart
  redo_prepare_cold();
  $display("redo_cold_devinit: first cold start after reset, timing its device initialization");
  request_init_all(0);
  redo_wait_falls(fall);
  for (c = 0; c < NUM_CH; c = c + 1) done_at[c] = -1;
  all_done = 1'b0;
  while (!all_done && cyc < fall + 200000) begin
    @(negedge clk);
    all_done = 1'b1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (done_at[c] < 0 && redo_devinit_done(c)) done_at[c] = cyc;
      if (done_at[c] < 0) all_done = 1'b0;
    end
  end
  wait_inits();
  devinit_len = 32'h7FFF_FFFF;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (done_at[c] < 0) fail($sformatf("ch%0d devices never initialized in the timing run", c));
    else if (done_at[c] - fall < devinit_len) devinit_len = done_at[c] - fall;
  end
  first_hi = port_first_hi[0] - fall;
  $display("redo_cold_devinit: device initialization ends %0d clocks after the fall, ch0 RST_HI %0d clocks after it",
           devinit_len, first_hi);
  if (first_hi < 0 || devinit_len < first_hi + 4) begin
    fail("no room for a restart inside the device initialization");
    return;
  end

  // Start cold again after a reset and restart inside the device initialization
  redo_prepare_cold();
  redo_chk_mark();
  for (c = 0; c < NUM_CH; c = c + 1) refs_before[c] = redo_refs_of(c);
  request_init_all(0);
  redo_wait_falls(fall);
  at = fall + $urandom_range(1, devinit_len - 2);
  if ($test$plusargs("after_rsthi")) at = fall + $urandom_range(first_hi + 1, devinit_len - 2);
  hold = $urandom_range(2, 12);
  redo_wait_until(at - 1);
  $display("redo_cold_devinit: init_start raised again in clock %0d, %0d clocks after the fall, held %0d clocks",
           at, at - fall, hold);
  redo_raise({NUM_CH{1'b1}}, hold, rise);

  // The case needs every channel's devices short of a complete initialization at the rise
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("redo_cold_devinit: ch%0d at the restart: %0d RST_HI so far, devices %0s", c,
             port_rst_hi[c], redo_devinit_done(c) ? "initialized" : "not yet initialized");
    if (redo_devinit_done(c)) fail($sformatf("ch%0d device initialization complete before the restart", c));
    port_rst_hi[c] = 0;
    port_first_hi[c] = -1;
  end
  wait_inits();

  // The new run must be cold and must not refresh
  port_check_no_cmd_in_reset("in the restarted cold start");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("redo_cold_devinit: ch%0d %0d RST_HI after the restart, %0d REFab in both runs", c,
             port_rst_hi[c], redo_refs_of(c) - refs_before[c]);
    check_eq($sformatf("ch%0d RST_HI after the restart", c), port_rst_hi[c] > 0, 1);
    check_eq($sformatf("ch%0d REFab in the two cold runs", c), redo_refs_of(c) - refs_before[c], 0);
    port_check_initialized(c, "after the restarted cold start");
    redo_check_passed(c, "after the restarted cold start");
  end
  port_check_device_rules("after the restarted cold start");
  redo_chk_expect(0, NUM_CH, "in the restarted cold start");
endtask

// Restart a cold start at set point 0 in a step after its device initialization (+step). The new
// run is warm and must count from the restart's fall, through the old run's cleanup.
task automatic test_redo_cold_step();
  /*verilator no_inline_task*/
  integer c;
  integer step;
  integer upto;
  integer fall;
  integer rise;
  integer hold;
  integer spread;
  integer clean_from;
  integer clean_to;
  integer n;
  integer refs_before[MAX_CH];
  integer lo_before[MAX_CH];
  integer seen_at[MAX_CH];
  integer delay[MAX_CH];
  reg [NUM_CH-1:0] left;
  reg [31:0] step_en;
  reg [31:0] v;
  if (!$value$plusargs("step=%d", step)) step = PGW_STEP_CBT;
  if (!$value$plusargs("upto=%d", upto)) upto = PGW_STEP_GATE;
  if (upto < step) upto = step;
  if (!$value$plusargs("spread=%d", spread)) spread = (step == PGW_STEP_CBT) ? 300 : 0;
  dqt_config_values();
  cfg_sp = 0;
  config_list_vref(0);
  wl_draw(0, 0);
  step_en = dqt_steps_upto(upto) | 32'h002;

  // Cold start after reset with the steps up to +upto
  do_reset(8);
  record_power_on_vref();
  eyes_normal();
  dqt_draw_eyes();
  dqt_write_config(step_en);
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  select_sp(0);
  ref_set_rate();
  redo_set_refi();
  clear_irq();
  clear_monitor(1'b1);
  port_clear();
  redo_chk_mark();
  $display("redo_cold_step: cold start at set point 0 with STEP_EN 0x%03h, restart in step %0d",
           step_en, step);
  request_init_all(0);
  redo_wait_falls(fall);

  // Restart each channel in the step, +spread clocks at most after its first read that shows it
  left = {NUM_CH{1'b1}};
  for (c = 0; c < NUM_CH; c = c + 1) seen_at[c] = -1;
  n = 0;
  while (left != '0 && n < REDO_POLL_LIMIT) begin
    n = n + 1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!left[c]) continue;
      reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
      if (integer'(v[7:4]) != step) begin
        if (seen_at[c] >= 0) begin
          fail($sformatf("ch%0d left step %0d at cycle %0d before its restart", c, step, cyc));
          left[c] = 1'b0;
        end
        continue;
      end
      if (seen_at[c] < 0) begin
        seen_at[c] = cyc;
        delay[c] = $urandom_range(0, spread);
      end
      if (cyc < seen_at[c] + delay[c]) continue;
      $display("redo_cold_step: ch%0d CH_STATE 0x%08h (%0s) %0d clocks after it first showed the step, count%0s",
               c, v, stop_state_text(v), cyc - seen_at[c], redo_counts_text(c));
      if (!redo_devinit_done(c)) fail($sformatf("ch%0d device initialization not complete at the restart", c));
      refs_before[c] = redo_refs_of(c);
      lo_before[c] = port_rst_lo[c];
      check_eq($sformatf("ch%0d REFab of the cold run before the restart", c), refs_before[c], 0);
      redo_zero_at_fall[c] = 1'b1;
      hold = $urandom_range(2, 8);
      mc_force_start[c] <= 1'b1;
      redo_force_left[c] = hold;
      left[c] = 1'b0;
      $display("redo_cold_step: ch%0d init_start raised again at cycle %0d, held %0d clocks", c,
               cyc, hold);
    end
    if (mc_dfi_init_complete != '0) break;
  end
  if (left != '0) fail($sformatf("channels %b never restarted in step %0d", left, step));

  // Time the old run's cleanup on the last channel raised
  rise = cyc;
  clean_from = -1;
  clean_to = -1;
  n = 0;
  c = NUM_CH - 1;
  while (n < REDO_POLL_LIMIT && mc_dfi_init_complete[c] !== 1'b1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    if (v[7:4] == PGW_STEP_CLEANUP && clean_from < 0) clean_from = cyc;
    if (v[7:4] == PGW_STEP_CLEANUP) clean_to = cyc;
    if (v[7:4] != PGW_STEP_CLEANUP && clean_from >= 0) break;
    n = n + 1;
  end
  if (clean_from >= 0)
    $display("redo_cold_step: ch%0d cleanup seen from %0d to %0d clocks after the restart, count%0s at its end",
             c, clean_from - rise, clean_to - rise, redo_counts_text(c));
  else $display("redo_cold_step: ch%0d cleanup too short to be read", c);
  wait_inits();

  // The new run is warm: no device reset, refresh sent, set point 0 trained
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("redo_cold_step: ch%0d %0d REFab after the restart, count%0s at init_complete", c,
             redo_refs_of(c) - refs_before[c], redo_counts_text(c));
    check_eq($sformatf("ch%0d RST_LO after the restart", c), port_rst_lo[c] - lo_before[c], 0);
    if (redo_refs_of(c) == refs_before[c]) fail($sformatf("ch%0d sent no REFab in the warm run after the restart", c));
    redo_check_passed(c, "after the restarted cold start");
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CBT status after the restart", c), (v >> 2) & 3, PGW_SST_OK);
  end
  port_check_device_rules("after the restarted cold start");
  redo_chk_expect(NUM_CH, NUM_CH, "in the restarted cold start");
endtask

// Try to mark a cold start while a warm retrain runs, then restart it. The mark write is refused
// while a channel is busy, so the new run stays warm and counts on from the old run.
task automatic test_redo_mark();
  /*verilator no_inline_task*/
  integer c;
  integer fall;
  integer rise;
  integer delay;
  integer refs_before[MAX_CH];
  integer lo_before[MAX_CH];
  integer owed_at[MAX_CH];
  bit err;
  bit busy;
  reg [31:0] v;
  redo_train_sp0();
  redo_chk_mark();
  redo_start_retrain("redo_mark", fall);
  redo_wait_step_all({NUM_CH{1'b1}}, PGW_STEP_CBT, "before the mark");
  delay = $urandom_range(0, 1000);
  repeat (delay) @(posedge clk);

  // Write the mark while the channels are busy
  busy = 1'b0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("redo_mark: ch%0d CH_STATE 0x%08h (%0s) before the mark", c, v, stop_state_text(v));
    if (v[8]) busy = 1'b1;
  end
  if (!busy) fail("no channel busy when the mark is written");
  apb.write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START), err);
  $display("redo_mark: CTRL.COLD_START written at cycle %0d, %0s", cyc, err ? "refused" : "taken");
  check_eq("CTRL write refused while a channel is busy", err, 1);
  reg_read(PGW_REG_CTRL, v);
  $display("redo_mark: CTRL 0x%08h after the write", v);
  check_eq("CTRL.COLD_START after the refused write", v[PGW_CTRL_COLD_START], 0);

  // Restart every channel
  for (c = 0; c < NUM_CH; c = c + 1) begin
    refs_before[c] = redo_refs_of(c);
    lo_before[c] = port_rst_lo[c];
    owed_at[c] = redo_count[c][0];
    $display("redo_mark: ch%0d count%0s at the restart", c, redo_counts_text(c));
  end
  redo_raise({NUM_CH{1'b1}}, $urandom_range(2, 8), rise);
  $display("redo_mark: init_start raised again at cycle %0d", rise);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("redo_mark: ch%0d %0d REFab after the restart, count%0s at init_complete", c,
             redo_refs_of(c) - refs_before[c], redo_counts_text(c));
    check_eq($sformatf("ch%0d RST_LO after the restart", c), port_rst_lo[c] - lo_before[c], 0);
    if (owed_at[c] >= 4 && redo_refs_of(c) == refs_before[c])
      fail($sformatf("ch%0d owed %0d/4 tREFI at the restart and the new run sent no REFab", c, owed_at[c]));
    redo_check_passed(c, "after the restarted warm retrain");
  end
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL.COLD_START after the runs", v[PGW_CTRL_COLD_START], 0);
  redo_chk_expect(NUM_CH, NUM_CH, "in the restarted warm retrain");
endtask

// Restart a warm retrain of set point 0 in CBT with an initialization naming untrained set point 1,
// which the block refuses, with every rank owing (+case=owed) or ahead (+case=ahead) by +whole
// refreshes. The refused run must still hand every rank back at zero.
task automatic test_redo_refused();
  /*verilator no_inline_task*/
  integer c;
  integer fall;
  integer rise;
  integer whole;
  integer n;
  integer q;
  integer w;
  integer restart_fall[MAX_CH];
  integer refs_at[MAX_CH];
  integer count_at[MAX_CH];
  reg [NUM_CH-1:0] left;
  string kind;
  reg [31:0] v;
  if (!$value$plusargs("case=%s", kind)) kind = "owed";
  if (!$value$plusargs("whole=%d", whole)) whole = 2;
  if (kind == "ahead") whole = -whole;
  redo_train_sp0();
  redo_chk_mark();
  redo_start_retrain("redo_refused", fall);
  for (c = 0; c < NUM_CH; c = c + 1) mc_freq[c] <= 1'b1;

  // Restart each channel once its ranks owe or are ahead by the wanted count inside CBT
  left = {NUM_CH{1'b1}};
  n = 0;
  while (left != '0 && n < REDO_TIMEOUT) begin
    @(negedge clk);
    n = n + 1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!left[c] || !redo_in_cbt(c) || !redo_count_reached(c, whole)) continue;
      $display("redo_refused: ch%0d in CBT with count%0s at cycle %0d, restart naming set point 1",
               c, redo_counts_text(c), cyc);
      count_at[c] = redo_count[c][0];
      refs_at[c] = redo_refs_of(c);
      left[c] = 1'b0;
      mc_force_start[c] <= 1'b1;
      redo_force_left[c] = $urandom_range(2, 6);
    end
    if (mc_dfi_init_complete != '0) break;
  end
  if (left != '0) begin
    fail($sformatf("channels %b never reached %0s of %0d whole refreshes in CBT", left, kind, whole));
    return;
  end
  wait_inits();

  // Every channel is refused with the untrained code and still hands back at zero
  q = timing(0, PGW_T_REFI) / 4;
  w = tb_dq_pkg::ref_weight(tb_pkg::dev_get(0, 0).ref_rate);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    restart_fall[c] = redo_fall_at[c];
    $display("redo_refused: ch%0d init_complete %0d clocks after the restart's fall, %0d REFab after the restart, count%0s at init_complete",
             c, redo_complete_at[c] - restart_fall[c], redo_refs_of(c) - refs_at[c], redo_counts_text(c));
    clk_check_state(c, 1, 0, PGW_ERR_UNTRAINED, PGW_STEP_CLK_WAIT, 1, 1);
    clk_check_not_run(c);
    if (kind == "owed" && redo_refs_of(c) - refs_at[c] < count_at[c] / 4)
      fail($sformatf("ch%0d owed %0d/4 tREFI at the restart, the refused run sent %0d REFab", c,
                     count_at[c], redo_refs_of(c) - refs_at[c]));
    if (kind == "ahead" && redo_complete_at[c] - restart_fall[c] < (-count_at[c] - 8) * q / w)
      fail($sformatf("ch%0d was %0d/4 tREFI ahead at the restart and completed %0d clocks after the fall",
                     c, -count_at[c], redo_complete_at[c] - restart_fall[c]));
  end
  check_eq("clk_sp_cur after the refused runs", clk_sp_cur, 0);
  clk_check_devices(0, '0);
  check_results_saved(0, "after the refused runs");
  redo_chk_expect(NUM_CH, NUM_CH, "in the refused runs");
endtask

// Raise init_start around the clock in which the sequencer ends a restore of set point 0 (from
// +from clocks before it) and in every later clock up to init_complete. A rise before the end is a restart. From the end on it is
// none: init_complete is high for one clock and the new run counts from its own fall. The end is
// taken from seq_init_done, a registered pulse, so the first rise that is no restart may come
// one clock before it.
task automatic test_redo_finish();
  /*verilator no_inline_task*/
  integer ch;
  integer k;
  integer k_first;
  integer rise;
  integer fall;
  integer end_rel;
  integer complete_rel;
  integer irq_rel;
  integer planned;
  integer hold;
  integer completes;
  integer first_complete;
  integer first_end;
  integer from;
  bit restarted;
  if (!$value$plusargs("ch=%d", ch)) ch = 0;
  if (!$value$plusargs("from=%d", from)) from = -2;
  redo_train_sp0();

  // Time a restore of one channel from its fall
  clear_irq();
  redo_zero_at_fall[ch] = 1'b1;
  redo_done_at[ch] = -1;
  redo_irq_at = -1;
  completes = redo_completes[ch];
  redo_raise(NUM_CH'(1) << ch, 3, rise);
  fall = rise + 3;
  while (redo_completes[ch] == completes && cyc < fall + REDO_TIMEOUT) @(negedge clk);
  end_rel = redo_done_at[ch] - fall;
  complete_rel = redo_complete_at[ch] - fall;
  irq_rel = redo_irq_at - fall;
  $display("redo_finish: ch%0d restore ends %0d clocks after the fall, irq rises %0d and init_complete %0d clocks after it",
           ch, end_rel, irq_rel, complete_rel);
  if (redo_done_at[ch] < fall || complete_rel < end_rel) begin
    fail("no end of run before init_complete in the timing run");
    return;
  end

  // Rise in each clock from +from clocks before the end to init_complete
  k_first = complete_rel - end_rel + 1;
  for (k = from; k <= complete_rel - end_rel; k = k + 1) begin
    repeat (40) @(posedge clk);
    clear_irq();
    redo_chk_mark();
    redo_zero_at_fall[ch] = 1'b1;
    redo_done_at[ch] = -1;
    completes = redo_completes[ch];
    redo_raise(NUM_CH'(1) << ch, 3, rise);
    fall = rise + 3;
    planned = fall + end_rel + k;
    hold = complete_rel - end_rel - k + 3;
    redo_raise_at(NUM_CH'(1) << ch, planned, hold);
    redo_wait_until(planned + hold);
    first_complete = (redo_completes[ch] > completes) ? redo_complete_at[ch] - fall : -1;
    first_end = (redo_done_at[ch] >= 0) ? redo_done_at[ch] - fall : -1;
    stop_wait_complete(NUM_CH'(1) << ch, "after the rise at the end of run");
    repeat (4) @(negedge clk);
    restarted = (redo_completes[ch] - completes == 1);
    $display("redo_finish: rise %0d clocks from the end of run (%0d after the fall), held %0d clocks: %0s",
             k, planned - fall, hold, restarted ? "restart" : "no restart");
    if (!restarted && first_end != end_rel)
      fail($sformatf("end of run %0d clocks after the fall, %0d in the timing run", first_end,
                     end_rel));
    if (!restarted) begin
      // The restore completes as timed, for one clock, and the new run follows
      if (k < k_first) k_first = k;
      check_eq($sformatf("init_complete pulses with the rise %0d clocks from the end", k),
               redo_completes[ch] - completes, 2);
      check_eq($sformatf("first init_complete with the rise %0d clocks from the end", k),
               first_complete, complete_rel);
      redo_chk_expect(2, 0, $sformatf("with the rise %0d clocks from the end", k));
    end else begin
      // A restart after a rise that was none breaks the order of the clocks
      if (k > k_first)
        fail($sformatf("the rise %0d clocks from the end restarts the run, the rise %0d clocks from it did not",
                       k, k_first));
      redo_chk_expect(1, 1, $sformatf("with the rise %0d clocks from the end", k));
    end
    redo_check_passed(ch, $sformatf("after the rise %0d clocks from the end", k));
  end
  $display("redo_finish: the first rise that is no restart comes %0d clocks from the end of run",
           k_first);
  if (k_first > 0) fail($sformatf("a rise in the clock of the end of run restarts it, the first rise that is none comes %0d clocks later",
                                  k_first));
  if (k_first < -1) fail($sformatf("a rise %0d clocks before the end of run is no restart", -k_first));
endtask

// Fail an init_complete that rises after a new rise of init_start and stays high for more than
// one clock, because the block must accept the waiting initialization at once
always @(negedge clk) begin : redo_pulse_watch
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (monitor_on && redo_complete_end_at[c] == cyc && redo_rise_at[c] < redo_complete_at[c] &&
        redo_complete_end_at[c] - redo_complete_at[c] != 1)
      fail($sformatf("ch%0d init_complete high for %0d clocks with init_start high", c,
                     redo_complete_end_at[c] - redo_complete_at[c]));
  end
end

// Abort a warm retrain of set point 0 in CBT, then restart it in the abort's cleanup (+at=cleanup)
// or in the restore that follows the failure (+at=restore). The new run restores set point 0.
task automatic test_redo_abort();
  /*verilator no_inline_task*/
  integer c;
  integer fall;
  integer rise;
  integer at;
  integer step;
  integer refs_before[MAX_CH];
  string where;
  if (!$value$plusargs("at=%s", where)) where = "cleanup";
  step = (where == "restore") ? PGW_STEP_RESTORE : PGW_STEP_CLEANUP;
  redo_train_sp0();
  redo_chk_mark();
  redo_start_retrain("redo_abort", fall);
  redo_wait_step_all({NUM_CH{1'b1}}, PGW_STEP_CBT, "before the abort");
  repeat ($urandom_range(0, 1500)) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) $display("redo_abort: ch%0d count%0s at the abort", c, redo_counts_text(c));
  reg_write(PGW_REG_ABORT, (32'h1 << NUM_CH) - 1);
  $display("redo_abort: ABORT written at cycle %0d, restart in the %0s", cyc, where);

  // Restart ch0 once it shows the step, and every other channel with it
  redo_wait_step(0, step, at);
  if (at < 0) begin
    fail($sformatf("ch0 never showed step %0d after the abort", step));
    return;
  end
  for (c = 0; c < NUM_CH; c = c + 1) begin
    refs_before[c] = redo_refs_of(c);
    $display("redo_abort: ch%0d count%0s at the restart", c, redo_counts_text(c));
  end
  redo_raise({NUM_CH{1'b1}}, $urandom_range(2, 6), rise);
  $display("redo_abort: init_start raised again at cycle %0d, %0d clocks after ch0 showed step %0d",
           rise, rise - at, step);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("redo_abort: ch%0d %0d REFab after the restart, count%0s at init_complete", c,
             redo_refs_of(c) - refs_before[c], redo_counts_text(c));
    redo_check_passed(c, "after the restart of the aborted retrain");
  end
  redo_check_codes();
  redo_chk_expect(NUM_CH, NUM_CH, "in the restarted aborted retrain");
endtask

// Check every PHY code against the stored set of set point 0
task automatic redo_check_codes();
  /*verilator no_inline_task*/
  integer checked;
  integer distinct;
  check_codes_stored(0, cfg_default_code, cfg_hv_start, "after the restored run", checked, distinct);
  $display("redo: %0d PHY codes equal the stored set of set point 0, %0d away from the defaults",
           checked, distinct);
  check_results_saved(0, "after the restored run");
endtask

// Restart a warm restore of set point 0 whose bound WDOG[9] is a third of a plain restore, before
// the bound expires. The new restore is stopped by the same bound and completes with the watchdog
// code, its devices out of reset and every rank back at zero.
task automatic test_redo_wdog();
  /*verilator no_inline_task*/
  integer c;
  integer fall;
  integer rise;
  integer restore_time;
  integer bound;
  integer refs_before[MAX_CH];
  integer lo_before[MAX_CH];
  redo_train_sp0();

  // Time a plain restore
  clear_irq();
  request_init_all(0);
  wait_inits();
  ref_shortest_time(restore_time);
  bound = (restore_time / 3 > 0) ? restore_time / 3 : 1;
  stop_wdog(PGW_STEP_CLEANUP, bound);
  $display("redo_wdog: restore of %0d clocks, WDOG[9] %0d, T_REFI %0d", restore_time, bound,
           timing(0, PGW_T_REFI));

  // Restore again and restart it halfway to the bound
  redo_chk_mark();
  clear_irq();
  port_clear();
  for (c = 0; c < NUM_CH; c = c + 1) redo_zero_at_fall[c] = 1'b1;
  request_init_all(0);
  redo_wait_falls(fall);
  redo_wait_step_all({NUM_CH{1'b1}}, PGW_STEP_RESTORE, "before the restart");
  repeat ($urandom_range(0, bound / 2)) @(posedge clk);
  redo_check_step({NUM_CH{1'b1}}, PGW_STEP_RESTORE, "before the restart");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    refs_before[c] = redo_refs_of(c);
    lo_before[c] = port_rst_lo[c];
    $display("redo_wdog: ch%0d count%0s at the restart", c, redo_counts_text(c));
  end
  redo_raise({NUM_CH{1'b1}}, $urandom_range(2, 6), rise);
  $display("redo_wdog: init_start raised again at cycle %0d, %0d clocks after the fall", rise,
           rise - fall);
  wait_inits();
  ref_check_error(PGW_ERR_WATCHDOG, "after the restarted restore");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("redo_wdog: ch%0d %0d REFab after the restart, count%0s at init_complete", c,
             redo_refs_of(c) - refs_before[c], redo_counts_text(c));
    check_eq($sformatf("ch%0d phy_dfi_reset_n after the stopped restore", c), phy_dfi_reset_n[c], 1);
    check_eq($sformatf("ch%0d RST_LO in the restarted restore", c), port_rst_lo[c] - lo_before[c], 0);
  end
  ref_wdog_default(PGW_STEP_CLEANUP);
  redo_chk_expect(NUM_CH, NUM_CH, "in the restarted restore");
endtask

// Restart a warm retrain of set point 0 at the nominal rate after its training, while the ranks
// still wait out the credit of the pull-in before init_complete. The new run restores and must
// wait out what is left.
task automatic test_redo_credit();
  /*verilator no_inline_task*/
  integer c;
  integer fall;
  integer rise;
  integer n;
  integer whole;
  integer count_at[MAX_CH];
  reg [31:0] v;
  reg [NUM_CH-1:0] trained;
  if (!$value$plusargs("whole=%d", whole)) whole = 2;
  redo_train_sp0();
  redo_chk_mark();
  redo_start_retrain("redo_credit", fall);

  // Wait for the end of command bus training on every channel
  trained = '0;
  n = 0;
  while (trained != {NUM_CH{1'b1}} && n < REDO_POLL_LIMIT && mc_dfi_init_complete == '0) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
      if (((v >> 2) & 3) == PGW_SST_OK) trained[c] = 1'b1;
    end
    n = n + 1;
  end
  $display("redo_credit: CBT passed on channels %b at cycle %0d", trained, cyc);

  // Let the result set go out, then restart while every rank is still ahead
  repeat (400) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    count_at[c] = redo_count[c][0];
    $display("redo_credit: ch%0d count%0s at cycle %0d, last command %0d clocks ago", c,
             redo_counts_text(c), cyc, cyc - port_last_cmd_at[c]);
    if (!redo_count_reached(c, -whole)) fail($sformatf("ch%0d is not %0d refreshes ahead at the restart", c, whole));
    if (mc_dfi_init_complete[c] === 1'b1) fail($sformatf("ch%0d completed before the restart", c));
  end
  redo_raise({NUM_CH{1'b1}}, $urandom_range(2, 6), rise);
  $display("redo_credit: init_start raised again at cycle %0d", rise);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("redo_credit: ch%0d init_complete %0d clocks after the restart's fall, count%0s at init_complete",
             c, redo_complete_at[c] - redo_fall_at[c], redo_counts_text(c));
    if (redo_complete_at[c] - redo_fall_at[c] < (-count_at[c] - 8) * (timing(0, PGW_T_REFI) / 4) /
        tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, 0).ref_rate))
      fail($sformatf("ch%0d was %0d/4 tREFI ahead at the restart and completed %0d clocks after the fall",
                     c, -count_at[c], redo_complete_at[c] - redo_fall_at[c]));
    redo_check_passed(c, "after the restart in the credit wait");
  end
  redo_chk_expect(NUM_CH, NUM_CH, "in the restart in the credit wait");
endtask

// Run a test of this file by name
task automatic run_redo_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "redo_cold_devinit": test_redo_cold_devinit();
    "redo_cold_step": test_redo_cold_step();
    "redo_mark": test_redo_mark();
    "redo_refused": test_redo_refused();
    "redo_finish": test_redo_finish();
    "redo_abort": test_redo_abort();
    "redo_wdog": test_redo_wdog();
    "redo_credit": test_redo_credit();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
