// Restarts of warm runs

localparam integer AGAIN_MAX = 4;
localparam integer AGAIN_WAIT_TIMEOUT = 3000000;
localparam integer AGAIN_FRESH = 16;
localparam integer AGAIN_QUIET = 64;
localparam real AGAIN_DRIVE_DELAY = 0.1;

// Refresh count of the test

// A count per rank in quarters of T_REFI, weighted by the device's MR4 field, from the fall of
// init_start that hands the channel over to init_complete. A restart's fall keeps the count and
// the quarter timer, because a restart hands nothing over.
bit again_on = 1'b0;
bit again_dev_on = 1'b0;
reg [MAX_CH-1:0] again_start_q = '0;
reg [MAX_CH-1:0] again_high_done = '0;
reg [MAX_CH-1:0] again_running = '0;
reg [MAX_CH-1:0] again_reset_seen = '0;
bit again_over_told[MAX_CH][MAX_RANK];
bit again_ahead_told[MAX_CH][MAX_RANK];
integer again_timer[MAX_CH];
integer again_count[MAX_CH][MAX_RANK];
integer again_worst[MAX_CH][MAX_RANK];
integer again_ahead_most[MAX_CH][MAX_RANK];
integer again_refs[MAX_CH][MAX_RANK];
integer again_last_cmd[MAX_CH];
integer again_rise_cyc[MAX_CH];
integer again_rise_count[MAX_CH][MAX_RANK];
integer again_fall_cyc[MAX_CH];
integer again_fall_count[MAX_CH][MAX_RANK];
bit again_fall_restart[MAX_CH];
integer again_handovers[MAX_CH];
integer again_handbacks[MAX_CH];
integer again_high_refs[MAX_CH];
integer again_errors;

initial begin : again_init
  integer c;
  integer r;
  again_errors = 0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    again_timer[c] = 0;
    again_last_cmd[c] = 0;
    again_rise_cyc[c] = -1;
    again_fall_cyc[c] = -1;
    again_fall_restart[c] = 1'b0;
    again_handovers[c] = 0;
    again_handbacks[c] = 0;
    again_high_refs[c] = 0;
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      again_count[c][r] = 0;
      again_worst[c][r] = 0;
      again_ahead_most[c][r] = 0;
      again_refs[c][r] = 0;
      again_rise_count[c][r] = 0;
      again_fall_count[c][r] = 0;
    end
  end
end

function automatic integer again_quarter();
  integer q;
  q = tb_pkg::tbl_timing(clk_sp_cur ? 1 : 0, tb_pkg::T_REFI) / 4;
  return (q < 1) ? 1 : q;
endfunction

function automatic bit again_is_refab(input integer c, input integer r, input integer p);
  return phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 && phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
      phy_dfi_address[c*PGW_ADDR_W+p*PGW_CA_W+:PGW_CA_W] === 6'b101000;
endfunction

// Fail in the test's own log, which the runner reads
task automatic again_error(input string what);
  /*verilator no_inline_task*/
  $display("ERROR again: %0s (cycle %0d)", what, cyc);
  again_errors = again_errors + 1;
endtask

// Judge a rank handed back at init_complete
task automatic again_hand_back(input integer c);
  /*verilator no_inline_task*/
  integer r;
  again_handbacks[c] = again_handbacks[c] + 1;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    $display("again: ch%0d rank%0d handed back at %0d/4 tREFI at cycle %0d, %0d REFab, worst %0d/4 owed, most %0d/4 ahead",
             c, r, again_count[c][r], cyc, again_refs[c][r], again_worst[c][r],
             again_ahead_most[c][r]);
    if (again_count[c][r] >= 4 || again_count[c][r] <= -4)
      again_error($sformatf("ch%0d rank%0d handed back at %0d/4 tREFI, a whole refresh %0s", c, r,
                            again_count[c][r], again_count[c][r] > 0 ? "owed" : "ahead"));
    if (again_dev_on) tb_dq_pkg::dq_get(c, r).ref_end(tb_pkg::dev_get(c, r).cycle);
  end
endtask

always @(posedge clk) begin : again_track
  integer c;
  integer r;
  integer p;
  integer q;
  integer limit;
  integer pullin;
  reg start_now;
  reg done_now;
  tb_dq_pkg::tb_dq_state state;
  if (!rst_n || !again_on) begin
    again_start_q = '0;
    again_running = '0;
  end else begin
    q = again_quarter();
    limit = table_entry(REF_TBL_POSTPONE) & 'hF;
    pullin = table_entry(REF_TBL_PULLIN) & 'hF;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      start_now = mc_dfi_init_start[c] === 1'b1;
      done_now  = mc_dfi_init_complete[c] === 1'b1;
      if (phy_dfi_cs[c*CMD_W+:CMD_W] !== '0) again_last_cmd[c] = cyc;

      // Refuse a command, a REFab above all, registered while init_start was high
      if (again_start_q[c] && phy_dfi_cs[c*CMD_W+:CMD_W] !== '0) begin
        for (r = 0; r < NUM_RANK; r = r + 1)
        for (p = 0; p < PGW_PHASES; p = p + 1)
        if (again_is_refab(c, r, p)) again_high_refs[c] = again_high_refs[c] + 1;
        again_error($sformatf("ch%0d command on the bus while init_start was high, CS %b, CA %h, CKE %b%0s",
                              c, phy_dfi_cs[c*CMD_W+:CMD_W], phy_dfi_address[c*PGW_ADDR_W+:PGW_ADDR_W],
                              phy_dfi_cke[c*CMD_W+:CMD_W], again_high_refs[c] > 0 ? ", a REFab" : ""));
      end

      // Take a rise outside INIT, or a completion inside the pulse, as a hand-over at the fall
      if (start_now && !again_start_q[c]) begin
        again_high_done[c] = done_now || !again_running[c];
        again_rise_cyc[c]  = cyc;
        for (r = 0; r < NUM_RANK; r = r + 1) again_rise_count[c][r] = again_count[c][r];
      end else if (start_now && done_now) begin
        again_high_done[c] = 1'b1;
      end
      if (again_running[c] && done_now) begin
        again_running[c] = 1'b0;
        again_hand_back(c);
      end

      if (!start_now && again_start_q[c]) begin
        again_fall_cyc[c] = cyc;
        again_fall_restart[c] = !again_high_done[c];
        if (again_high_done[c]) begin
          // Hand-over with every rank current
          again_running[c] = 1'b1;
          again_reset_seen[c] = 1'b0;
          again_timer[c] = 0;
          again_handovers[c] = again_handovers[c] + 1;
          for (r = 0; r < NUM_RANK; r = r + 1) begin
            again_count[c][r] = 0;
            again_worst[c][r] = 0;
            again_ahead_most[c][r] = 0;
            again_refs[c][r] = 0;
            again_fall_count[c][r] = 0;
            again_over_told[c][r] = 1'b0;
            again_ahead_told[c][r] = 1'b0;
            if (again_dev_on) begin
              state = tb_dq_pkg::dq_get(c, r);
              state.ref_arm(0.0, tb_pkg::dev_get(c, r).cycle);
              state.ref_limit_check = 1'b1;
            end
          end
          $display("again: ch%0d handed over at cycle %0d", c, cyc);
          again_start_q[c] = start_now;
          continue;
        end
      end

      if (again_running[c]) begin
        // Advance the quarter timer and add each rank's weight at a tick
        again_timer[c] = again_timer[c] + 1;
        if (again_timer[c] >= q) begin
          again_timer[c] = 0;
          for (r = 0; r < NUM_RANK; r = r + 1) begin
            again_count[c][r] = again_count[c][r] + tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, r).ref_rate);
            if (again_count[c][r] > 255) again_count[c][r] = 255;
          end
        end

        // Take every REFab, and clear while the devices are in reset
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          for (p = 0; p < PGW_PHASES; p = p + 1) begin
            if (again_is_refab(c, r, p)) begin
              again_count[c][r] = again_count[c][r] - 4;
              again_refs[c][r]  = again_refs[c][r] + 1;
              if (c == again_poll_ch && again_poll_on && again_step_now >= PGW_STEP_CLEANUP &&
                  again_step_now != PGW_STEP_IDLE)
                $display("again: ch%0d rank%0d REFab at cycle %0d with step %0d shown", c, r, cyc,
                         again_step_now);
            end
          end
          if (phy_dfi_reset_n[c] !== 1'b1) begin
            again_count[c][r] = 0;
            again_reset_seen[c] = 1'b1;
          end
          if (again_count[c][r] > again_worst[c][r]) again_worst[c][r] = again_count[c][r];
          if (-again_count[c][r] > again_ahead_most[c][r])
            again_ahead_most[c][r] = -again_count[c][r];
          if (!again_reset_seen[c] && again_count[c][r] / 4 > limit && !again_over_told[c][r]) begin
            again_over_told[c][r] = 1'b1;
            again_error($sformatf("ch%0d rank%0d owes %0d/4 tREFI, more than REF_POSTPONE %0d",
                                  c, r, again_count[c][r], limit));
          end
          if (-(again_count[c][r] / 4) > pullin && !again_ahead_told[c][r]) begin
            again_ahead_told[c][r] = 1'b1;
            again_error($sformatf("ch%0d rank%0d ahead by %0d/4 tREFI, more than REF_PULLIN %0d",
                                  c, r, -again_count[c][r], pullin));
          end
        end
      end

      if (!start_now && again_start_q[c]) begin
        for (r = 0; r < NUM_RANK; r = r + 1) again_fall_count[c][r] = again_count[c][r];
      end
      again_start_q[c] = start_now;
    end
  end
end

// Ticks that fall within the next n clocks
function automatic integer again_ticks_within(input integer c, input integer n);
  return (again_timer[c] + n) / again_quarter();
endfunction

// Clocks until no rank of a channel is ahead, counted from the tracker's timer
function automatic integer again_clocks_to_zero(input integer c);
  integer r;
  integer w;
  integer ticks;
  integer most;
  integer clocks;
  most = 0;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    if (again_count[c][r] >= 0) continue;
    w = tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, r).ref_rate);
    ticks = (-again_count[c][r] + w - 1) / w;
    clocks = (again_quarter() - again_timer[c]) + (ticks - 1) * again_quarter();
    if (clocks > most) most = clocks;
  end
  return most;
endfunction

// Status poll

// Read CH_STATE of one channel back to back while again_poll_on is set
bit again_poll_on = 1'b0;
bit again_poll_busy = 1'b0;
integer again_poll_ch = 0;
integer again_step_now = -1;
integer again_step_cyc = -1;
reg [31:0] again_state_now = '0;
integer again_cleanup_end = -1;

initial begin : again_poller
  reg [31:0] v;
  forever begin
    wait (again_poll_on);
    again_poll_busy = 1'b1;
    reg_read(ch_reg(again_poll_ch, PGW_REG_CH_STATE), v);
    if (integer'(v[7:4]) != again_step_now)
      $display("again: ch%0d CH_STATE 0x%08h, step %0d at cycle %0d", again_poll_ch, v, v[7:4], cyc);
    if (again_step_now == PGW_STEP_CLEANUP && integer'(v[7:4]) != PGW_STEP_CLEANUP)
      again_cleanup_end = cyc;
    again_state_now = v;
    again_step_now = integer'(v[7:4]);
    again_step_cyc = cyc;
    again_poll_busy = 1'b0;
    @(posedge clk);
  end
end

task automatic again_poll_start(input integer c);
  /*verilator no_inline_task*/
  if (again_poll_ch != c) begin
    again_step_now = -1;
    again_step_cyc = -1;
  end
  again_poll_ch = c;
  again_poll_on = 1'b1;
endtask

task automatic again_poll_stop();
  /*verilator no_inline_task*/
  again_poll_on = 1'b0;
  wait (!again_poll_busy);
endtask

// Plan

string again_where[$];
string again_want[$];
integer again_pulse[$];
integer again_into[$];
integer again_ch;
integer again_other;
integer again_gap;
string again_other_mode;
string again_setup;
bit again_retrain_first;

// Split a comma-separated plusarg into its items
task automatic again_split(input string text, ref string items[$]);
  /*verilator no_inline_task*/
  integer i;
  integer from;
  items.delete();
  from = 0;
  for (i = 0; i <= text.len(); i = i + 1) begin
    if (i == text.len() || text.getc(i) == ",") begin
      if (i > from) items.push_back(text.substr(from, i - 1));
      from = i + 1;
    end
  end
endtask

function automatic integer again_step_of(input string where);
  case (where)
    "cbt": return PGW_STEP_CBT;
    "wlvl": return PGW_STEP_WLVL;
    "gate": return PGW_STEP_GATE;
    "rdq": return PGW_STEP_RDQ;
    "rvref": return PGW_STEP_RVREF;
    "wdq": return PGW_STEP_WDQ;
    "wvref": return PGW_STEP_WVREF;
    "restore": return PGW_STEP_RESTORE;
    "reacq": return PGW_STEP_REACQ;
    default: return -1;
  endcase
endfunction

function automatic bit again_is_training(input string where);
  integer s;
  s = again_step_of(where);
  return s >= PGW_STEP_CBT && s <= PGW_STEP_WVREF;
endfunction

// Pulse that outlasts a cleanup and stays a quarter of REF_POSTPONE refresh intervals
function automatic integer again_long_pulse(input integer c);
  integer w;
  integer limit;
  w = tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, 0).ref_rate);
  limit = table_entry(REF_TBL_POSTPONE) & 'hF;
  return limit * tb_pkg::tbl_timing(clk_sp_cur ? 1 : 0, tb_pkg::T_REFI) / (4 * w);
endfunction

task automatic again_read_plan();
  /*verilator no_inline_task*/
  string text;
  string items[$];
  integer i;
  integer n;
  if (!$value$plusargs("where=%s", text)) text = "cbt";
  again_split(text, again_where);
  if (!$value$plusargs("want=%s", text)) text = "any";
  again_split(text, again_want);
  if (!$value$plusargs("pulse=%s", text)) text = "0";
  again_split(text, items);
  again_pulse.delete();
  n = again_where.size();
  if (n == 0 || n > AGAIN_MAX) fail($sformatf("again: %0d restarts planned, 1 to %0d allowed", n, AGAIN_MAX));
  for (i = 0; i < n; i = i + 1) begin
    if (i >= again_want.size()) again_want.push_back(again_want[again_want.size()-1]);
    text = (i < items.size()) ? items[i] : items[items.size()-1];
    // 0 draws 1 to 6 clocks, and long asks for the long pulse
    if (text == "long") again_pulse.push_back(-1);
    else if (text.atoi() == 0) again_pulse.push_back($urandom_range(1, 6));
    else again_pulse.push_back(text.atoi());
  end
  if (!$value$plusargs("ch=%d", again_ch)) again_ch = 0;
  again_other = (NUM_CH > 1) ? 1 - again_ch : -1;
  if (!$value$plusargs("other=%s", again_other_mode)) again_other_mode = "with";
  if (again_other < 0) again_other_mode = "none";
  if (!$value$plusargs("into=%s", text)) text = "200";
  again_split(text, items);
  again_into.delete();
  for (i = 0; i < n; i = i + 1) again_into.push_back(items[(i < items.size()) ? i : items.size() - 1].atoi());
  if (!$value$plusargs("gap=%d", again_gap)) again_gap = 64;
  if (!$value$plusargs("setup=%s", again_setup)) again_setup = "dq";
  again_retrain_first = again_is_training(again_where[0]) || $test$plusargs("retrain");

  // A write of CTRL is refused while a channel is busy, so every run that a restart starts restores
  for (i = 1; i < n; i = i + 1)
    if (again_is_training(again_where[i]))
      fail($sformatf("again: restart %0d planned in %0s, but only the first run can retrain", i + 1,
                     again_where[i]));
  for (i = 0; i < n; i = i + 1)
    $display("again: plan restart %0d of ch%0d at %0s, rank %0s, pulse %0s", i + 1, again_ch,
             again_where[i], again_want[i],
             (again_pulse[i] < 0) ? "long" : $sformatf("%0d clocks", again_pulse[i]));
  $display("again: first run %0s, other channel %0s", again_retrain_first ? "retrains" : "restores",
           again_other_mode);
endtask

// Setup

// Steps of the cold start: every step up to the last planned one, read gate training at least
function automatic [31:0] again_steps();
  integer i;
  integer s;
  integer last;
  reg [31:0] v;
  if ($value$plusargs("step_en=%h", v)) return v;
  last = PGW_STEP_GATE;
  v = 32'h0;
  for (i = 0; i < again_where.size(); i = i + 1) begin
    s = again_step_of(again_where[i]);
    if (s == PGW_STEP_CBT) v = v | 32'h002;
    if (again_is_training(again_where[i]) && s > last) last = s;
  end
  return v | dqt_steps_upto(last);
endfunction

// Check that a channel's last run passed at the set point
task automatic again_check_passed(input integer c, input string when);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  $display("again: ch%0d CH_STATE 0x%08h %0s", c, v, when);
  check_eq($sformatf("ch%0d CH_STATE.OWN %0s", c, when), v[1:0], PGW_OWN_MC);
  check_eq($sformatf("ch%0d CH_STATE.DONE %0s", c, when), v[9], 1);
  check_eq($sformatf("ch%0d CH_STATE.FAILED %0s", c, when), v[10], 0);
  check_eq($sformatf("ch%0d CH_STATE.ABORTED %0s", c, when), v[11], 0);
  check_eq($sformatf("ch%0d CH_STATE.ERR %0s", c, when), v[19:16], PGW_ERR_NONE);
  check_eq($sformatf("ch%0d CH_STATE.TRAINED of set point %0d %0s", c, cfg_sp, when),
           v[24+cfg_sp], 1);
  check_eq($sformatf("ch%0d CH_STATE.SP %0s", c, when), v[26], cfg_sp);
endtask

// Train cold at the set point and keep the stored sets
task automatic again_train_cold();
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] step_en;
  if (again_setup == "trk") begin
    config_defaults();
    trk_config_defaults();
    if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 1;
    $display("again: cold start with tracking at set point %0d", cfg_sp);
    trk_cold_start(cfg_sp);
  end else begin
    dqt_config_values();
    wl_draw(0, cfg_sp);
    step_en = again_steps();
    $display("again: cold start at set point %0d, STEP_EN 0x%03h", cfg_sp, step_en);
    dqt_cold_start(step_en);
    wait_inits();
    dqt_model_on = 1'b0;
    wl_model_on  = 1'b0;
  end
  for (c = 0; c < NUM_CH; c = c + 1) again_check_passed(c, "after the cold start");
  save_results(cfg_sp);
endtask

// Restarts

// Counts at which a restart takes the case: a whole refresh owed, a whole refresh ahead, within
// one REFab of the pull-in limit (pulled), or neither (zero)
function automatic bit again_case_of(input integer counts[MAX_RANK], input string want);
  integer r;
  integer pulled;
  bit owe;
  bit ahead;
  bit deep;
  bit zero;
  pulled = -4 * ((table_entry(REF_TBL_PULLIN) & 'hF) - 1);
  owe = 1'b0;
  ahead = 1'b0;
  deep = 1'b0;
  zero = 1'b1;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    if (counts[r] >= 4) owe = 1'b1;
    if (counts[r] <= -4) ahead = 1'b1;
    if (counts[r] <= -4 && counts[r] <= pulled) deep = 1'b1;
    if (counts[r] >= 4 || counts[r] <= -4) zero = 1'b0;
  end
  case (want)
    "owe": return owe;
    "ahead": return ahead;
    "pulled": return deep;
    "zero": return zero;
    default: return 1'b1;
  endcase
endfunction

// Tell whether the case still holds at the fall of a pulse raised now, with no REFab inside it
function automatic bit again_holds(input integer c, input string want, input integer pulse);
  integer r;
  integer ticks;
  integer counts[MAX_RANK];
  ticks = again_ticks_within(c, pulse + 2);
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    if (again_count[c][r] >= 4) counts[r] = again_count[c][r];
    else counts[r] = again_count[c][r] + tb_dq_pkg::ref_weight(tb_pkg::dev_get(c, r).ref_rate) * ticks;
  end
  return again_case_of(counts, want);
endfunction

function automatic bit again_reached(input integer c, input string want);
  integer r;
  integer counts[MAX_RANK];
  for (r = 0; r < NUM_RANK; r = r + 1) counts[r] = again_fall_count[c][r];
  return again_case_of(counts, want);
endfunction

function automatic bit again_fresh(input integer step);
  return again_step_now == step && again_step_cyc >= cyc - AGAIN_FRESH;
endfunction

// Wait for a channel's run to show a step, failing when the run ends first
task automatic again_wait_step(input integer c, input integer step, output bit found);
  /*verilator no_inline_task*/
  integer n;
  bit in_run;
  found = 1'b0;
  in_run = 1'b0;
  for (n = 0; n < AGAIN_WAIT_TIMEOUT; n = n + 1) begin
    @(negedge clk);
    if (again_fresh(step)) begin
      found = 1'b1;
      return;
    end
    if (mc_dfi_init_complete[c] === 1'b0) in_run = 1'b1;
    else if (in_run && mc_dfi_init_start[c] === 1'b0) break;
  end
  fail($sformatf("ch%0d run ended or timed out before step %0d showed", c, step));
endtask

// Wait for the planned count inside a step, or anywhere with step -1
task automatic again_wait_want(input integer c, input integer step, input string want,
                               input integer pulse, output bit found);
  /*verilator no_inline_task*/
  integer n;
  found = 1'b0;
  for (n = 0; n < AGAIN_WAIT_TIMEOUT; n = n + 1) begin
    if (step >= 0 && !again_fresh(step) && again_step_cyc >= cyc - AGAIN_FRESH) break;
    if (mc_dfi_init_complete[c] === 1'b1) break;
    if (again_holds(c, want, pulse)) begin
      found = 1'b1;
      return;
    end
    @(negedge clk);
  end
  fail($sformatf("ch%0d: no clock with the rank %0s %0s", c, want,
                 (step >= 0) ? $sformatf("in step %0d", step) : "before the run ended"));
endtask

// Wait for a clock in which the run waits out its credit, lead clocks before no rank is ahead any
// more, or at a random clock of the wait's second half with lead 0
task automatic again_wait_credit(input integer c, input integer lead, output bit found);
  /*verilator no_inline_task*/
  integer n;
  integer left;
  found = 1'b0;
  for (n = 0; n < AGAIN_WAIT_TIMEOUT; n = n + 1) begin
    @(negedge clk);
    if (mc_dfi_init_complete[c] === 1'b1) break;
    if (mc_dfi_init_start[c] === 1'b1 || cyc - again_last_cmd[c] < AGAIN_QUIET) continue;
    left = again_clocks_to_zero(c);
    // Keep the first half of the wait free, so that credit is left for the run that follows
    if (lead == 0 && left > 2) begin
      lead = $urandom_range(left / 2 + 1, left);
      $display("again: ch%0d waits out a credit of %0d clocks, restart %0d clocks before its end", c,
               left, lead);
    end
    if (left > 0 && left <= lead) begin
      found = 1'b1;
      $display("again: ch%0d waits out its credit, %0d clocks left by the test's count, step %0d read at cycle %0d",
               c, left, again_step_now, again_step_cyc);
      return;
    end
  end
  fail($sformatf("ch%0d: the run never waited out a credit", c));
endtask

// Raise init_start of a channel for a number of clocks and tell whether the poll saw the old
// run's cleanup inside the pulse
task automatic again_fire(input integer c, input integer pulse, output bit cleanup_seen);
  /*verilator no_inline_task*/
  integer n;
  cleanup_seen = 1'b0;

  // Drive just after the falling edge, so that the controller model's checks at that edge see the
  // old level
  @(negedge clk);
  #(AGAIN_DRIVE_DELAY);
  mc_force_start[c] = 1'b1;
  for (n = 0; n < pulse; n = n + 1) begin
    @(negedge clk);
    if (again_step_cyc > again_rise_cyc[c] + 1 && again_step_now == PGW_STEP_CLEANUP)
      cleanup_seen = 1'b1;
  end
  #(AGAIN_DRIVE_DELAY);
  mc_force_start[c] = 1'b0;
  repeat (2) @(negedge clk);
endtask

// Wait for the end of the cleanup that a restart started and return its clocks after the fall,
// negative when it ended inside the pulse
task automatic again_cleanup_length(input integer c, output integer length, output bit seen);
  /*verilator no_inline_task*/
  integer n;
  length = 0;
  seen = 1'b0;
  for (n = 0; n < AGAIN_WAIT_TIMEOUT; n = n + 1) begin
    if (again_cleanup_end > again_rise_cyc[c]) begin
      length = again_cleanup_end - again_fall_cyc[c];
      seen = 1'b1;
      return;
    end
    if (again_step_cyc > again_fall_cyc[c] + AGAIN_FRESH && again_step_now != PGW_STEP_CLEANUP)
      return;
    @(negedge clk);
  end
endtask

integer again_taken;
bit again_retrained;

task automatic again_restart(input integer k);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer step;
  integer pulse;
  integer into;
  integer lead;
  string where;
  string want;
  bit found;
  bit cleanup_seen;
  bit timed;
  integer cleanup;
  c = again_ch;
  where = again_where[k];
  want = again_want[k];
  step = again_step_of(where);
  while (!again_running[c]) @(negedge clk);

  pulse = (again_pulse[k] < 0) ? again_long_pulse(c) : again_pulse[k];

  // Find the clock
  found = 1'b0;
  if (where == "soon") begin
    into = $urandom_range(1, again_gap);
    $display("again: restart %0d, %0d clocks after the fall at cycle %0d", k + 1, into,
             again_fall_cyc[c]);
    while (cyc < again_fall_cyc[c] + into) @(negedge clk);
    again_wait_want(c, -1, want, pulse, found);
  end else if (where == "credit") begin
    lead = $urandom_range(2, 24);
    $display("again: restart %0d, %0d clocks before the credit runs out", k + 1, lead);
    again_wait_credit(c, lead, found);
  end else if (where == "waiting") begin
    $display("again: restart %0d at a random clock of a credit wait", k + 1);
    again_wait_credit(c, 0, found);
  end else if (step < 0) begin
    fail($sformatf("again: unknown restart place '%0s'", where));
  end else begin
    again_wait_step(c, step, found);
    if (found) begin
      into = $urandom_range(0, again_into[k]);
      $display("again: ch%0d in step %0d at cycle %0d, restart %0d from %0d clocks on with the rank %0s",
               c, step, cyc, k + 1, into, want);
      repeat (into) @(negedge clk);
      again_wait_want(c, step, want, pulse, found);
    end
  end
  if (!found) return;

  // Restart
  $display("again: restart %0d of ch%0d at cycle %0d for %0d clocks, step %0d read at cycle %0d, %0s",
           k + 1, c, cyc + 1, pulse, again_step_now, again_step_cyc,
           "the new run restores");
  for (r = 0; r < NUM_RANK; r = r + 1)
    $display("again: ch%0d rank%0d at %0d/4 tREFI, timer %0d of %0d", c, r, again_count[c][r],
             again_timer[c], again_quarter());
  if (again_other_mode == "late" && k == 0) begin
    $display("again: ch%0d starts its warm run with the restart", again_other);
    fork
      request_init(again_other, cfg_sp);
    join_none
  end
  again_fire(c, pulse, cleanup_seen);

  // Judge the case at the fall
  for (r = 0; r < NUM_RANK; r = r + 1)
    $display("again: ch%0d rank%0d at %0d/4 tREFI at the rise, %0d/4 tREFI at the fall (cycle %0d)",
             c, r, again_rise_count[c][r], again_fall_count[c][r], again_fall_cyc[c]);
  if (!again_fall_restart[c])
    fail($sformatf("ch%0d restart %0d was not taken as a restart (init_complete rose around it)",
                   c, k + 1));
  else again_taken = again_taken + 1;
  if (!again_reached(c, want))
    fail($sformatf("ch%0d restart %0d: the rank was not %0s at the fall", c, k + 1, want));

  // Time the cleanup unless the next restart comes before its end
  if (k + 1 < again_where.size() && again_where[k+1] == "soon") return;
  again_cleanup_length(c, cleanup, timed);
  if (!timed) $display("again: ch%0d restart %0d ran no cleanup that the poll saw", c, k + 1);
  else
    $display("again: ch%0d cleanup of restart %0d ended %0d clocks after the fall, %0s in the pulse",
             c, k + 1, cleanup, cleanup_seen ? "shown" : "not shown");

  // The cleanup's commands wait for the fall, so a long pulse must last longer than the cleanup
  // that follows it
  if (again_pulse[k] < 0) begin
    if (!timed) fail($sformatf("ch%0d: the cleanup after the long pulse was not timed", c));
    else if (pulse <= cleanup)
      fail($sformatf("ch%0d: the long pulse of %0d clocks is no longer than its cleanup of %0d", c,
                     pulse, cleanup));
    if (!cleanup_seen) fail($sformatf("ch%0d: the long pulse did not start the old run's cleanup", c));
  end
endtask

// Tests

task automatic test_again_warm();
  /*verilator no_inline_task*/
  integer c;
  integer k;
  integer ran;
  integer runs_before;
  integer runs_after;
  reg [31:0] v;
  again_read_plan();
  again_train_cold();
  ref_set_rate();

  // Let the warm run train fewer steps, so that a step starts with the credit of a pull-in
  if ($value$plusargs("warm_en=%h", v)) begin
    reg_write(PGW_REG_STEP_EN, v);
    $display("again: STEP_EN 0x%03h for the warm runs", v);
  end
  ref_warm_runs(runs_before);
  clear_irq();
  clear_monitor(1'b0);
  if (again_retrain_first)
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  if (again_setup == "trk") begin
    for (c = 0; c < NUM_CH; c = c + 1) trk_init_kind[c] = again_retrain_first ? INIT_TRAIN : INIT_RESTORE;
    trk_model_on[again_ch] = 1'b0;
  end

  // Start the warm runs
  again_on = 1'b1;
  again_dev_on = 1'b1;
  again_taken = 0;
  again_retrained = again_retrain_first;
  $display("again: warm %0s of ch%0d at set point %0d", again_retrain_first ? "retrain" : "restore",
           again_ch, cfg_sp);
  request_init(again_ch, cfg_sp);
  if (again_other_mode == "with") begin
    $display("again: warm %0s of ch%0d beside it", again_retrain_first ? "retrain" : "restore",
             again_other);
    request_init(again_other, cfg_sp);
  end
  again_poll_start(again_ch);
  for (k = 0; k < again_where.size(); k = k + 1) again_restart(k);
  wait_inits();
  again_poll_stop();
  repeat (4) @(posedge clk);
  again_on = 1'b0;
  again_dev_on = 1'b0;

  // Judge the runs
  ran = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (c != again_ch && again_other_mode == "none") continue;
    ran = ran + 1;
    again_check_passed(c, "after the warm run");
    check_eq($sformatf("ch%0d runs handed back", c), again_handbacks[c], 1);
    check_eq($sformatf("ch%0d REFab with init_start high", c), again_high_refs[c], 0);
    for (k = 0; k < NUM_RANK; k = k + 1) begin
      reg_read(results_addr(c, k, cfg_sp, PGW_SLOT_VALID), v);
      check_eq($sformatf("ch%0d rank%0d valid mark after the warm run", c, k), v, PGW_SLOT_VALID_MARK);
    end
  end
  check_eq("restarts taken", again_taken, again_where.size());
  check_eq("clk_sp_cur after the warm runs", clk_sp_cur, cfg_sp);
  ref_warm_runs(runs_after);
  $display("again: the owed checker judged %0d warm runs", runs_after - runs_before);
  if (runs_after - runs_before < ran)
    fail($sformatf("the owed checker judged %0d warm runs of %0d channels", runs_after - runs_before,
                   ran));

  // A retrain clears the tracked flag of the set point, after which a restore re-acquires nothing
  if (again_setup == "trk" && again_retrained) begin
    $display("again: ch%0d re-acquire of the last run not judged, a retrain cleared the tracked flag",
             again_ch);
  end else if (again_setup == "trk") begin
    trk_init_kind[again_ch] = INIT_RESTORE;
    trk_model_on[again_ch] = 1'b1;
    trk_init_done(again_ch);
  end
  errors = errors + again_errors;
endtask

// Run a test of this file by name
task automatic run_again_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "again_warm": test_again_warm();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
