// Restarts inside set-point changes

localparam [5:0] MID_REFAB_CA = 6'b101000;
localparam integer MID_WAIT_LIMIT = 400000;

// Refresh judge at the device models

// The device models of every channel in mid_warm count its refresh from the fall of init_start
// that hands it over to init_complete. A rise while init_complete is low is a restart, and its fall
// keeps the count, so the models judge a run on through every restart.
bit mid_on = 1'b0;
reg [NUM_CH-1:0] mid_warm = '0;
reg [NUM_CH-1:0] mid_armed = '0;
reg [NUM_CH-1:0] mid_in_restart = '0;
reg [NUM_CH-1:0] mid_prev_start = '0;
reg [NUM_CH-1:0] mid_prev_complete = '0;
integer mid_refs[MAX_CH] = '{default: 0};
integer mid_refs_after[MAX_CH] = '{default: 0};
integer mid_refs_at_complete[MAX_CH] = '{default: 0};
integer mid_rise_at[MAX_CH] = '{default: -1};
integer mid_handover_at[MAX_CH] = '{default: -1};
integer mid_complete_at[MAX_CH] = '{default: -1};
integer mid_restart_rise[MAX_CH][$];
integer mid_restart_fall[MAX_CH][$];
integer mid_fall_quarters[MAX_CH][MAX_RANK];
integer mid_low[MAX_CH][MAX_RANK];
integer mid_high[MAX_CH][MAX_RANK];
bit mid_ahead_reported[MAX_CH][MAX_RANK];
integer mid_runs = 0;

function automatic integer mid_quarters(input integer c, input integer r);
  return tb_dq_pkg::dq_get(c, r).ref_quarters;
endfunction

// Clear the logs of one change
task automatic mid_log_clear();
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    mid_rise_at[c] = -1;
    mid_handover_at[c] = -1;
    mid_complete_at[c] = -1;
    mid_restart_rise[c].delete();
    mid_restart_fall[c].delete();
  end
endtask

always @(negedge clk) begin : mid_watch
  integer c;
  integer r;
  integer p;
  integer q;
  if (mid_on && rst_n) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin

      // Count the REFab of every rank with CKE high
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        for (p = 0; p < PGW_PHASES; p = p + 1) begin
          if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
              phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
              phy_dfi_address[c*PGW_ADDR_W+p*6+:6] === MID_REFAB_CA) begin
            mid_refs[c] = mid_refs[c] + 1;
            mid_refs_after[c] = mid_refs_after[c] + 1;
          end
        end
      end

      // Tell a restart from a hand-over at the rise
      if (mc_dfi_init_start[c] === 1'b1 && !mid_prev_start[c]) begin
        mid_in_restart[c] = mc_dfi_init_complete[c] !== 1'b1;
        if (mid_in_restart[c]) begin
          mid_restart_rise[c].push_back(cyc);
          $display("midchange: ch%0d restart rises at cycle %0d, %0d REFab since the hand-over, counts%0s",
                   c, cyc, mid_refs[c], mid_counts_text(c));
        end else begin
          mid_rise_at[c] = cyc;
        end
      end

      // Arm the models at a hand-over, and keep their counts at a restart's fall
      if (mc_dfi_init_start[c] !== 1'b1 && mid_prev_start[c]) begin
        if (mid_in_restart[c]) begin
          mid_restart_fall[c].push_back(cyc);
          mid_refs_after[c] = 0;
          for (r = 0; r < NUM_RANK; r = r + 1) mid_fall_quarters[c][r] = mid_quarters(c, r);
          $display("midchange: ch%0d restart falls at cycle %0d, counts%0s", c, cyc,
                   mid_counts_text(c));
        end else begin
          mid_handover_at[c] = cyc;
          mid_refs[c] = 0;
          mid_refs_after[c] = 0;
          if (mid_warm[c]) begin
            for (r = 0; r < NUM_RANK; r = r + 1) begin
              tb_dq_pkg::dq_get(c, r).ref_arm(0.0, tb_pkg::dev_get(c, r).cycle);
              tb_dq_pkg::dq_get(c, r).ref_limit_check = 1'b1;
              mid_low[c][r] = 0;
              mid_high[c][r] = 0;
              mid_ahead_reported[c][r] = 1'b0;
            end
            mid_armed[c] = 1'b1;
          end
        end
        mid_in_restart[c] = 1'b0;
      end

      // Hold every armed rank within the pull-in limit, with the three quarters that one REFab
      // leaves current
      if (mid_armed[c]) begin
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          q = mid_quarters(c, r);
          if (q < mid_low[c][r]) mid_low[c][r] = q;
          if (q > mid_high[c][r]) mid_high[c][r] = q;
          if (-q > 4 * tb_dq_pkg::ref_pullin() + 3 && !mid_ahead_reported[c][r]) begin
            fail($sformatf("ch%0d rank%0d device model %0d/4 tREFI ahead, more than REF_PULLIN %0d",
                           c, r, -q, tb_dq_pkg::ref_pullin()));
            mid_ahead_reported[c][r] = 1'b1;
          end
        end
      end

      // Judge the hand-back
      if (mc_dfi_init_complete[c] === 1'b1 && !mid_prev_complete[c]) begin
        mid_complete_at[c] = cyc;
        mid_refs_at_complete[c] = mid_refs_after[c];
        if (mid_armed[c]) begin
          for (r = 0; r < NUM_RANK; r = r + 1) begin
            q = mid_quarters(c, r);
            $display("midchange: ch%0d rank%0d hand-back at cycle %0d, %0d/4 tREFI by the device model, between %0d and %0d in the run, %0d restarts",
                     c, r, cyc, q, mid_low[c][r], mid_high[c][r], mid_restart_rise[c].size());
            if (q < -3 || q > 3)
              fail($sformatf("ch%0d rank%0d handed back at %0d/4 tREFI by the device model", c, r, q));
            tb_dq_pkg::dq_get(c, r).ref_end(tb_pkg::dev_get(c, r).cycle);
          end
          mid_armed[c] = 1'b0;
          mid_runs = mid_runs + 1;
        end
      end
    end
  end
  mid_prev_start = mc_dfi_init_start;
  mid_prev_complete = mc_dfi_init_complete;
end

function automatic string mid_counts_text(input integer c);
  integer r;
  string s;
  s = "";
  for (r = 0; r < NUM_RANK; r = r + 1) s = {s, $sformatf(" rank%0d %0d/4", r, mid_quarters(c, r))};
  return s;
endfunction

// Setup

// Set MR4 of every rank: +rate for rank 0, +rate1 for rank 1 and +xrate for every rank of the
// restarted channel, each 5 by default
task automatic mid_set_rates(input integer target);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer rate;
  integer rate1;
  integer xrate;
  integer v;
  ref_set_rate();
  if (!$value$plusargs("rate=%d", rate)) rate = 5;
  rate1 = rate;
  void'($value$plusargs("rate1=%d", rate1));
  xrate = -1;
  void'($value$plusargs("xrate=%d", xrate));
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      v = (c == target && xrate >= 0) ? xrate : (r == 1) ? rate1 : rate;
      trk_cmd(c, r, 0, TRK_CMD_REF_RATE, real'(v));
      $display("midchange: ch%0d rank%0d MR4 refresh rate %0d", c, r, v);
    end
  end
  trk_apply();
endtask

// Train both set points cold, set the refresh rates and bring the clock to the set point that the
// change to sp leaves
task automatic mid_setup(input integer sp, input integer target);
  /*verilator no_inline_task*/
  config_random();
  clk_eyes(0, 10);
  $display("midchange: cold start naming set point 1 trains both set points");
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  mid_set_rates(target);
  mid_on   = 1'b1;
  mid_warm = '1;
  if (sp == 1) begin
    $display("midchange: warm change to set point 0 ahead of the change under test");
    clk_change(0, 0);
    clk_check_restored(0, "after the change to set point 0");
  end
endtask

// Leave the cold mark with one channel alone. Every other channel consumes its mark in a start at
// set point 0 with STEP_EN[0] clear, which then runs warm and keeps FSP copy 1 as it is.
task automatic mid_keep_cold_mark(input integer cold);
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] v;
  $display("midchange: every channel but ch%0d consumes its cold mark in a warm start at set point 0",
           cold);
  clear_irq();
  clear_monitor(1'b0);
  reg_write(PGW_REG_STEP_EN, 32'h002);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  for (c = 0; c < NUM_CH; c = c + 1) if (c != cold) request_init(c, 0);
  wait_inits();
  reg_write(PGW_REG_STEP_EN, 32'h003);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (c == cold) continue;
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("midchange: ch%0d CH_STATE 0x%08h after its start", c, v);
    check_eq($sformatf("ch%0d error code after the start that took its mark", c), (v >> 16) & 'hF,
             PGW_ERR_NONE);
  end
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL.COLD_START with one channel's mark held", v[PGW_CTRL_COLD_START], 1);
endtask

// Steps of a change

// Raise init_start of a channel again for hold clocks from this negedge, naming set point sp
task automatic mid_restart(input integer c, input integer sp, input integer hold);
  /*verilator no_inline_task*/
  if (mc_freq[c] !== sp[0]) begin
    mc_freq[c] = sp[0];
    @(posedge clk);
    @(negedge clk);
  end
  if (mc_dfi_init_complete[c] === 1'b1)
    fail($sformatf("ch%0d completed before its restart at cycle %0d", c, cyc));
  $display("midchange: ch%0d init_start again at cycle %0d for %0d clocks, naming set point %0d", c,
           cyc, hold, sp);
  mc_force_start[c] = 1'b1;
  repeat (hold) @(negedge clk);
  mc_force_start[c] = 1'b0;
endtask

// Wait until a channel has sent a number of REFab since its hand-over
task automatic mid_wait_refs(input integer c, input integer count, input integer timeout,
                             output bit found);
  /*verilator no_inline_task*/
  integer n;
  n = 0;
  while (mid_refs[c] < count && n < timeout) begin
    @(negedge clk);
    n = n + 1;
  end
  found = mid_refs[c] >= count;
  if (!found)
    fail($sformatf("ch%0d sent %0d REFab within %0d clocks, %0d awaited", c, mid_refs[c], timeout,
                   count));
endtask

// Wait until every channel in mask has been handed over
task automatic mid_wait_handover(input [NUM_CH-1:0] mask, output integer last);
  /*verilator no_inline_task*/
  integer c;
  integer n;
  bit all;
  n = 0;
  last = -1;
  all = 1'b0;
  while (!all && n < MID_WAIT_LIMIT) begin
    all = 1'b1;
    for (c = 0; c < NUM_CH; c = c + 1) if (mask[c] && mid_handover_at[c] < 0) all = 1'b0;
    if (!all) begin
      @(negedge clk);
      n = n + 1;
    end
  end
  if (!all) fail("a channel of the change was never handed over");
  for (c = 0; c < NUM_CH; c = c + 1)
    if (mask[c] && mid_handover_at[c] > last) last = mid_handover_at[c];
endtask

// Return 1 when CKE is high on every rank and phase of a channel
function automatic bit mid_cke_high(input integer c);
  return phy_dfi_cke[c*CMD_W+:CMD_W] === {CMD_W{1'b1}};
endfunction

// Return the lowest device count of a channel's ranks
function automatic integer mid_lowest(input integer c);
  integer r;
  integer q;
  q = mid_quarters(c, 0);
  for (r = 1; r < NUM_RANK; r = r + 1) if (mid_quarters(c, r) < q) q = mid_quarters(c, r);
  return q;
endfunction

function automatic integer mid_field(input [31:0] v, input integer lsb, input integer width);
  return integer'((v >> lsb) & ((32'h1 << width) - 1));
endfunction

// Tests

// A change to +sp with one channel (+ch) restarted once in +phase, for +hold clocks. +refs names
// the REFab of the channel before its restart, +restart_sp the set point that the restart names and
// +left a channel that stays in MC, so that the gather never completes.
task automatic mid_run_change(input integer sp, input string phase, input integer target,
                              input integer hold, input integer refs, input integer restart_sp,
                              input integer left);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer late;
  integer cold;
  integer last;
  integer limit;
  integer first;
  integer at;
  integer n;
  integer runs_before;
  integer runs_after;
  integer judged_before;
  integer abandoned_before;
  integer abandon_at;
  integer abandon_low;
  integer warm_count;
  integer checked;
  integer distinct;
  integer last_other;
  reg [NUM_CH-1:0] started;
  reg [31:0] v;
  reg [31:0] state;
  reg [31:0] cold_state;
  bit found;
  bit case_ok;
  bit abandoning;
  string why;

  late = (phase == "gather") ? (target + 1) % NUM_CH : -1;
  cold = (phase == "barrier") ? (target + 1) % NUM_CH : -1;
  abandoning = left >= 0 || restart_sp != sp;
  if (phase == "barrier" && sp != 1) begin
    fail("the barrier phase needs a change to set point 1");
    return;
  end
  if (left == target || (left >= 0 && late >= 0)) begin
    fail("the channel left in MC must be another one, and not in the gather phase");
    return;
  end

  mid_setup(sp, target);
  if (cold >= 0) mid_keep_cold_mark(cold);

  // Start the change
  started = '1;
  if (left >= 0) started[left] = 1'b0;
  mid_warm = started;
  if (cold >= 0) mid_warm[cold] = 1'b0;
  warm_count = 0;
  for (c = 0; c < NUM_CH; c = c + 1) if (mid_warm[c]) warm_count = warm_count + 1;
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  mid_log_clear();
  ref_warm_runs(runs_before);
  judged_before = mid_runs;
  reg_read(PGW_REG_CLK_COUNT, v);
  abandoned_before = mid_field(v, 16, 16);
  $display("midchange: change to set point %0d, ch%0d restarts in the %0s phase%0s%0s%0s", sp, target,
           phase, (late >= 0) ? $sformatf(", ch%0d starts late", late) : "",
           (cold >= 0) ? $sformatf(", ch%0d is a cold start", cold) : "",
           (left >= 0) ? $sformatf(", ch%0d stays in MC", left) : "");
  for (c = 0; c < NUM_CH; c = c + 1) if (started[c] && c != late) request_init(c, sp);
  n = 0;
  while (mid_handover_at[target] < 0 && n < MID_WAIT_LIMIT) begin
    @(negedge clk);
    n = n + 1;
  end
  if (mid_handover_at[target] < 0) begin
    fail($sformatf("ch%0d was never handed over", target));
    return;
  end

  // Restart at the phase
  case_ok = 1'b0;
  why = "";
  case (phase)
    "gather": begin
      if (refs > 0) mid_wait_refs(target, refs, MID_WAIT_LIMIT, found);
      else begin
        race_wait_cycle(mid_handover_at[target] + $urandom_range(20, 200));
        @(negedge clk);
      end
      mid_restart(target, restart_sp, hold);
      repeat ($urandom_range(10, 100)) @(posedge clk);
      $display("midchange: ch%0d starts at cycle %0d", late, cyc);
      request_init(late, sp);
    end
    "gather_end": begin
      limit = table_entry(PGW_TBL_T_SKEW) + timing(1 - sp, PGW_T_PHYUPD_RESP) + PGW_RST_BLACKOUT_LIMIT;
      first = -1;
      for (c = 0; c < NUM_CH; c = c + 1)
        if (started[c] && mid_rise_at[c] >= 0 && (first < 0 || mid_rise_at[c] < first))
          first = mid_rise_at[c];
      at = first + limit - hold - $urandom_range(10, 40);
      $display("midchange: the change started at cycle %0d gives up after %0d clocks, restart at cycle %0d",
               first, limit, at);
      race_wait_cycle(at);
      @(negedge clk);
      mid_restart(target, restart_sp, hold);
    end
    "barrier": begin
      mid_wait_handover(started, last);
      mid_wait_refs(target, 1, MID_WAIT_LIMIT, found);
      if (mid_refs[target] < refs) mid_wait_refs(target, refs, MID_WAIT_LIMIT, found);
      reg_read(ch_reg(target, PGW_REG_CH_STATE), state);
      reg_read(ch_reg(cold, PGW_REG_CH_STATE), cold_state);
      @(negedge clk);
      $display("midchange: ch%0d CH_STATE 0x%08h with %0d REFab since the gather ended at cycle %0d, ch%0d CH_STATE 0x%08h",
               target, state, mid_refs[target], last, cold, cold_state);
      case_ok = (mid_field(cold_state, 4, 4) == PGW_STEP_DEVINIT ||
                 mid_field(cold_state, 4, 4) == PGW_STEP_COPY) && clk_sw_req_at.size() == 0 &&
          mid_cke_high(target) && mid_refs[target] >= 1 && mid_lowest(target) >= 0;
      why = "the channel waiting at the barrier with CKE high and a REFab sent, the cold channel still before it";

      // CH_STATE.STEP shows 12 while a channel waits for the clock, at a barrier as in the gather
      if ($test$plusargs("step_chk"))
        check_eq($sformatf("ch%0d CH_STATE.STEP waiting at the barrier", target),
                 mid_field(state, 4, 4), PGW_STEP_CLK_WAIT);
      mid_restart(target, restart_sp, hold);
    end
    "first", "pullin": begin
      mid_wait_refs(target, refs, MID_WAIT_LIMIT, found);
      mid_wait_handover(started, last);
      $display("midchange: ch%0d sent REFab %0d at cycle %0d, every channel was handed over by cycle %0d",
               target, mid_refs[target], cyc, last);
      case_ok = clk_sw_req_at.size() == 0 && mid_cke_high(target) && mid_lowest(target) < 0;
      why = "a rank ahead with CKE high before the switch, so in the pull-in of the operating switch";
      mid_restart(target, restart_sp, hold);
    end
    "restore": begin
      n = 0;
      while (clk_sp_cur !== sp[0] && n < MID_WAIT_LIMIT) begin
        @(negedge clk);
        n = n + 1;
      end
      state = '0;
      n = 0;
      while (mid_field(state, 4, 4) != PGW_STEP_RESTORE && mc_dfi_init_complete[target] !== 1'b1 &&
             n < 20000) begin
        reg_read(ch_reg(target, PGW_REG_CH_STATE), state);
        n = n + 1;
      end
      repeat ($urandom_range(0, 20)) @(negedge clk);
      @(negedge clk);
      $display("midchange: ch%0d CH_STATE 0x%08h at cycle %0d, the clock at set point %0d", target,
               state, cyc, clk_sp_cur);
      case_ok = mid_field(state, 4, 4) == PGW_STEP_RESTORE && clk_sp_cur === sp[0];
      why = "the restore after the operating switch";
      mid_restart(target, restart_sp, hold);
    end
    default: begin
      fail($sformatf("unknown phase '%0s'", phase));
      return;
    end
  endcase

  // Wait for every run, watching for a change that gives up
  abandon_at  = -1;
  abandon_low = 0;
  n = 0;
  while (mc_init_busy != '0 && n < 4 * MID_WAIT_LIMIT) begin
    if (abandoning && abandon_at < 0) begin
      reg_read(PGW_REG_CLK_COUNT, v);
      if (mid_field(v, 16, 16) != abandoned_before) begin
        abandon_at  = cyc;
        abandon_low = mid_lowest(target);
        $display("midchange: CLK_COUNT 0x%08h shows the change given up by cycle %0d, ch%0d counts%0s",
                 v, cyc, target, mid_counts_text(target));
      end
    end else begin
      @(posedge clk);
      n = n + 1;
    end
  end
  wait_inits();
  clk_print_skew();

  // The restart reached its case
  check_eq($sformatf("ch%0d restarts", target), mid_restart_rise[target].size(), 1);
  check_eq($sformatf("ch%0d restart falls", target), mid_restart_fall[target].size(), 1);
  if (phase == "gather") begin
    why = "the gather, before the late channel was gathered";
    case_ok = clk_start_fall_at[late].size() > 0 && mid_restart_fall[target].size() > 0 &&
        clk_start_fall_at[late][0] > mid_restart_fall[target][0];
    $display("midchange: ch%0d restart fell at cycle %0d, ch%0d first fell at cycle %0d", target,
             mid_restart_fall[target].size() ? mid_restart_fall[target][0] : -1, late,
             clk_start_fall_at[late].size() ? clk_start_fall_at[late][0] : -1);
  end
  if (phase == "gather_end") begin
    why = "the gather of a change that gave up, with a REFab owed at the restart's fall and sent before init_complete";
    case_ok = mid_restart_fall[target].size() > 0 && abandon_at >= 0 && mid_refs_at_complete[target] > 0;
    for (r = 0; r < NUM_RANK; r = r + 1) $display("midchange: ch%0d rank%0d %0d/4 tREFI at the restart's fall",
                                                target, r, mid_fall_quarters[target][r]);
    found = 1'b0;
    for (r = 0; r < NUM_RANK; r = r + 1) if (mid_fall_quarters[target][r] >= 4) found = 1'b1;
    case_ok = case_ok && found;
    $display("midchange: ch%0d sent %0d REFab after the restart's fall", target,
             mid_refs_at_complete[target]);
  end
  if (restart_sp != sp) begin
    $display("midchange: ch%0d lowest count %0d/4 tREFI when the change was seen given up at cycle %0d, init_complete at cycle %0d",
             target, abandon_low, abandon_at, mid_complete_at[target]);
    case_ok = case_ok && abandon_at >= 0 && abandon_low <= -4 && mid_complete_at[target] > abandon_at;
    why = {why, ", then a change of its own that gave up with a REFab of credit left"};
  end
  $display("midchange: the restart %0s %0s", case_ok ? "met" : "missed", why);
  if (!case_ok) fail($sformatf("the restart of ch%0d missed its case: %0s", target, why));

  // Every warm run was judged once, across the restart
  ref_warm_runs(runs_after);
  check_eq("warm runs judged by the owed checker", runs_after - runs_before, warm_count);
  check_eq("warm runs judged at the device models", mid_runs - judged_before, warm_count);

  // A change given up at the gather completes every gathered channel at the old set point
  if (left >= 0) begin
    clk_check_switches(0, 1 - sp);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!started[c]) continue;
      clk_check_state(c, 1, 0, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, 3, sp);
      clk_check_not_run(c);
    end
    clk_check_devices(1 - sp, '0);
    check_codes_stored(1 - sp, cfg_default_code, cfg_hv_start, "after the change that gave up",
                       checked, distinct);
    reg_read(PGW_REG_CLK_STATE, v);
    check_eq("CLK_STATE.ERR after the change that gave up", v[PGW_CK_ERR_BIT], 1);
    check_results_saved(0, "after the change that gave up");
    check_results_saved(1, "after the change that gave up");
    return;
  end

  // The restarted channel completes after every other channel of the change. A restart in the
  // gather is accepted before the change has gathered, which lets it join the change instead, so
  // there the switch alone bounds its completion.
  last_other = -1;
  for (c = 0; c < NUM_CH; c = c + 1)
    if (c != target && clk_complete_at[c] > last_other) last_other = clk_complete_at[c];
  $display("midchange: ch%0d completed at cycle %0d, the other channels by cycle %0d, so its new run %0s",
           target, clk_complete_at[target], last_other,
           (clk_complete_at[target] > last_other) ? "waited for the end of the change" : "joined the change");
  if (phase != "gather" && clk_complete_at[target] <= last_other)
    fail($sformatf("ch%0d completed at cycle %0d, before the change ended at cycle %0d", target,
                   clk_complete_at[target], last_other));

  // A restart naming the other set point gives up a change of its own
  if (restart_sp != sp) begin
    clk_check_switches(1, sp);
    clk_check_after_switch({NUM_CH{1'b1}});
    clk_check_state(target, 1, 0, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, 3, restart_sp);
    clk_check_not_run(target);
    for (c = 0; c < NUM_CH; c = c + 1) if (c != target) clk_check_state(c, 0, 0, PGW_ERR_NONE, 0, 3, sp);
    clk_check_devices(sp, '0);
    reg_read(PGW_REG_CLK_COUNT, v);
    check_eq("changes given up", mid_field(v, 16, 16) - abandoned_before, 1);
    check_results_saved(0, "after the change that gave up");
    check_results_saved(1, "after the change that gave up");
    return;
  end

  // Every channel is restored at the new set point
  reg_read(PGW_REG_CLK_COUNT, v);
  check_eq("changes given up", mid_field(v, 16, 16) - abandoned_before, 0);
  if (cold < 0) begin
    clk_check_restored(sp, "after the change with a restart");
    return;
  end
  clk_check_switches(1, sp);
  clk_check_after_switch({NUM_CH{1'b1}});
  if (pulses.size() != 0) fail($sformatf("%0d CBT pulses in the change", pulses.size()));
  for (c = 0; c < NUM_CH; c = c + 1) begin
    clk_check_state(c, 0, 0, PGW_ERR_NONE, 0, 3, sp);
    if (c == cold) continue;
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS after the change", c), v, step_status_value(
             PGW_SST_NOT_RUN, PGW_SST_NOT_RUN, PGW_SST_DISABLED));
  end
  clk_check_devices(sp, '0);
  check_codes_stored(sp, cfg_default_code, cfg_hv_start, "after the change with a restart", checked,
                     distinct);
  $display("midchange: %0d PHY codes equal the stored set of set point %0d, %0d away from the defaults",
           checked, sp, distinct);
  check_results_saved(0, "after the change with a restart");
  check_results_saved(1, "after the change with a restart");
endtask

// Restart one channel inside a warm change between trained set points
task automatic test_midchange_sp();
  /*verilator no_inline_task*/
  integer sp;
  integer target;
  integer hold;
  integer refs;
  integer restart_sp;
  string phase;
  if (!$value$plusargs("sp=%d", sp)) sp = 1;
  if (!$value$plusargs("phase=%s", phase)) phase = "pullin";
  if (!$value$plusargs("ch=%d", target)) target = $urandom_range(0, NUM_CH - 1);
  if (!$value$plusargs("hold=%d", hold)) hold = $urandom_range(1, 20);
  if (!$value$plusargs("refs=%d", refs)) begin
    if (phase == "pullin") refs = $urandom_range(2, NUM_RANK * 2 + 1);
    else if (phase == "gather") refs = 0;
    else refs = 1;
  end
  if (!$value$plusargs("restart_sp=%d", restart_sp)) restart_sp = sp;
  $display("midchange_sp: set point %0d, ch%0d restarts in the %0s phase after %0d REFab for %0d clocks, naming set point %0d",
           sp, target, phase, refs, hold, restart_sp);
  mid_run_change(sp, phase, target, hold, refs, restart_sp, -1);
endtask

// Restart one channel in a change that gives up. With +kind=owed another channel stays in MC and
// the restart, long enough to leave REFab owed, falls shortly before the gather gives up. With
// +kind=credit the restart comes in the pull-in of a change to +sp and names the other set point,
// so the run after it is a change of its own that gives up with the credit left.
task automatic test_midchange_abandon();
  /*verilator no_inline_task*/
  integer sp;
  integer target;
  integer hold;
  integer refs;
  integer q;
  string kind;
  if (!$value$plusargs("sp=%d", sp)) sp = 1;
  if (!$value$plusargs("kind=%s", kind)) kind = "owed";
  if (!$value$plusargs("ch=%d", target)) target = $urandom_range(0, NUM_CH - 1);
  if (!$value$plusargs("refs=%d", refs)) refs = 2;
  q = timing(1 - sp, PGW_T_REFI) / 4;
  if (kind == "owed") begin
    if (!$value$plusargs("hold=%d", hold)) hold = 2 * q + $urandom_range(0, 40);
    $display("midchange_abandon: set point %0d, ch%0d restarts for %0d clocks at the end of a gather that gives up",
             sp, target, hold);
    mid_run_change(sp, "gather_end", target, hold, 1, sp, (target + 1) % NUM_CH);
  end else if (kind == "credit") begin
    if (!$value$plusargs("hold=%d", hold)) hold = $urandom_range(1, 20);
    $display("midchange_abandon: set point %0d, ch%0d restarts in the pull-in after %0d REFab, naming set point %0d",
             sp, target, refs, 1 - sp);
    mid_run_change(sp, "pullin", target, hold, refs, 1 - sp, -1);
  end else begin
    fail($sformatf("unknown kind '%0s'", kind));
  end
endtask

task automatic run_midchange_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "midchange_sp": test_midchange_sp();
    "midchange_abandon": test_midchange_abandon();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
