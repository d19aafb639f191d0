// Set-point clock tests

// Switch log of the clock port
integer clk_sw_req_at[$];
integer clk_sw_done_at[$];
integer clk_sw_to[$];
integer clk_sw_cbt[$];
integer clk_sp_changes;
reg clk_prev_req;
reg clk_prev_cur;
reg clk_after_reset;
reg clk_seen_reset;
reg clk_prev_rst_n;
reg clk_asked;
integer clk_cke_fell_at[MAX_CH][MAX_RANK];
integer clk_cke_high_at_sp1[$];
integer clk_complete_at[MAX_CH];
reg clk_prev_complete[MAX_CH];
reg clk_prev_cbt[MAX_CH][MAX_RANK];
reg clk_prev_cke[MAX_CH][MAX_RANK];
integer clk_cbt_enter[MAX_CH][MAX_RANK][$];
integer clk_cbt_leave[MAX_CH][MAX_RANK][$];
integer clk_cmd_clocks[MAX_CH];
integer clk_start_fall_at[MAX_CH][$];
integer clk_window_open_at[$];
reg clk_prev_start[MAX_CH];
reg clk_prev_window[MAX_CH];
integer pulse_sp[$];

// Pulses kept aside while the analysis sees one set point
pulse_t clk_all_pulses[$];
logic [15:0] clk_all_fb[$];
tb_pkg::cbt_trial_t clk_all_trials[$];
integer clk_all_fb_ptr;

initial begin : clk_log_init
  integer c;
  integer r;
  clk_prev_req = 1'b0;
  clk_prev_cur = 1'b0;
  clk_after_reset = 1'b0;
  clk_seen_reset = 1'b0;
  clk_prev_rst_n = 1'b1;
  clk_asked = 1'b0;
  clk_sp_changes = 0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    clk_complete_at[c] = -1;
    clk_prev_complete[c] = 1'b0;
    clk_cmd_clocks[c] = 0;
    clk_prev_start[c] = 1'b0;
    clk_prev_window[c] = 1'b0;
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      clk_cke_fell_at[c][r] = -1;
      clk_prev_cbt[c][r] = 1'b0;
      clk_prev_cke[c][r] = 1'b0;
    end
  end
end

// Clear the switch, CBT and completion logs
task automatic clk_log_clear();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  clk_sw_req_at.delete();
  clk_sw_done_at.delete();
  clk_sw_to.delete();
  clk_sw_cbt.delete();
  clk_cke_high_at_sp1.delete();
  clk_window_open_at.delete();
  for (c = 0; c < MAX_CH; c = c + 1) begin
    clk_complete_at[c] = -1;
    clk_start_fall_at[c].delete();
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      clk_cbt_enter[c][r].delete();
      clk_cbt_leave[c][r].delete();
    end
  end
endtask

function automatic integer clk_entry(input integer index);
  return table_entry(index);
endfunction

function automatic bit clk_rank_live(input integer c);
  return phy_dfi_reset_n[c] === 1'b1;
endfunction

// Number of devices in CBT mode
function automatic integer clk_devices_in_cbt();
  integer c;
  integer r;
  integer n;
  n = 0;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1) if (tb_pkg::dev_get(c, r).cbt) n = n + 1;
  return n;
endfunction

// Watch the clock port, CKE around every switch and the CBT mode of every device
always @(negedge clk) begin : clk_monitor
  integer c;
  integer r;
  integer low_for;
  reg cke_now;
  reg cbt_now;

  // Start at the first reset
  if (!rst_n) clk_seen_reset = 1'b1;
  if (!clk_seen_reset) disable clk_monitor;

  // Tag every new pulse with the clock's set point
  if (pulses.size() < pulse_sp.size()) pulse_sp.delete();
  while (pulse_sp.size() < pulses.size()) pulse_sp.push_back(integer'(clk_sp_cur));

  // Hold the request at 0 in reset and send nothing until the clock runs at set point 0
  if (!rst_n) begin
    clk_after_reset = 1'b1;
    clk_sp_changes = 0;
    clk_asked = 1'b0;
    if (!clk_prev_rst_n && clk_sp_req !== 1'b0) fail("clk_sp_req not 0 in reset");
  end else if (clk_after_reset) begin
    if (clk_sp_req !== 1'b0) fail("clk_sp_req left 0 before the clock ran at set point 0");
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (phy_dfi_cs[c*CMD_W+:CMD_W] !== '0 || phy_dfi_cke[c*CMD_W+:CMD_W] !== '0)
        fail($sformatf(
             "ch%0d CS or CKE high after reset while the clock runs at set point %0d", c, clk_sp_cur
             ));
    end
    if (clk_sp_cur === 1'b0) clk_after_reset = 1'b0;
  end

  // Log the request and check CKE before it
  if (rst_n && clk_sp_req !== clk_prev_req) begin
    clk_asked = 1'b1;
    clk_sw_req_at.push_back(cyc);
    clk_sw_to.push_back(integer'(clk_sp_req));
    clk_sw_cbt.push_back(clk_devices_in_cbt());
    $display("clock: switch to set point %0d requested at cycle %0d", clk_sp_req, cyc);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!clk_rank_live(c)) continue;
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        low_for = (clk_cke_fell_at[c][r] < 0) ? -1 : cyc - clk_cke_fell_at[c][r];
        if (phy_dfi_cke[c*CMD_W+r] !== 1'b0)
          fail($sformatf("ch%0d rank%0d CKE high at the switch request", c, r));
        else if (low_for >= 0 && low_for < clk_entry(PGW_TBL_T_SW_CKEL))
          fail($sformatf(
               "ch%0d rank%0d CKE low %0d clocks before the switch request, T_SW_CKEL %0d",
               c,
               r,
               low_for,
               clk_entry(
                   PGW_TBL_T_SW_CKEL
               )
               ));
      end
    end
  end
  if (rst_n && clk_sp_cur !== clk_prev_cur) begin
    clk_sw_done_at.push_back(cyc);
    if (clk_asked) clk_sp_changes = clk_sp_changes + 1;
    $display("clock: running at set point %0d from cycle %0d", clk_sp_cur, cyc);
    if (clk_sp_cur !== clk_sp_req) fail("clk_sp_cur moved to a set point that is not requested");
  end
  clk_prev_req   = clk_sp_req;
  clk_prev_cur   = clk_sp_cur;
  clk_prev_rst_n = rst_n;

  // Follow CKE, commands and CBT mode
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (rst_n && phy_dfi_cs[c*CMD_W+:CMD_W] !== '0) clk_cmd_clocks[c] = clk_cmd_clocks[c] + 1;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cke_now = phy_dfi_cke[c*CMD_W+r];
      if (!clk_rank_live(c) || cke_now !== 1'b0) clk_cke_fell_at[c][r] = -1;
      else if (clk_cke_fell_at[c][r] < 0) clk_cke_fell_at[c][r] = cyc;

      // Note CKE high at set point 1, which only the operating switch allows
      if (rst_n && clk_rank_live(
              c
          ) && cke_now === 1'b1 && clk_sp_cur === 1'b1 && clk_sw_done_at.size() > 0 &&
              clk_sw_to[$] == 1 && clk_cke_high_at_sp1.size() < 4096)
        clk_cke_high_at_sp1.push_back(cyc);

      // Check the wait after a switch before CKE rises
      if (rst_n && clk_rank_live(
              c
          ) && cke_now === 1'b1 && clk_prev_cke[c][r] !== 1'b1 && clk_sw_done_at.size() > 0 &&
              cyc - clk_sw_done_at[$] < clk_entry(
              PGW_TBL_T_SW_CKEH
          ))
        fail($sformatf(
             "ch%0d rank%0d CKE high %0d clocks after the switch, T_SW_CKEH %0d",
             c,
             r,
             cyc - clk_sw_done_at[$],
             clk_entry(
                 PGW_TBL_T_SW_CKEH
             )
             ));
      clk_prev_cke[c][r] = cke_now;

      cbt_now = tb_pkg::dev_get(c, r).cbt;
      if (rst_n && cbt_now && !clk_prev_cbt[c][r])
        clk_cbt_enter[c][r].push_back(integer'(clk_sp_cur));
      if (rst_n && !cbt_now && clk_prev_cbt[c][r] && clk_rank_live(c))
        clk_cbt_leave[c][r].push_back(integer'(clk_sp_cur));
      clk_prev_cbt[c][r] = cbt_now;
    end
    if (rst_n && mc_dfi_init_complete[c] === 1'b1 && !clk_prev_complete[c])
      clk_complete_at[c] = cyc;
    if (rst_n && clk_prev_start[c] && mc_dfi_init_start[c] !== 1'b1)
      clk_start_fall_at[c].push_back(cyc);
    clk_prev_start[c] = rst_n && mc_dfi_init_start[c] === 1'b1;
    if (rst_n && window_open(c) && !clk_prev_window[c]) clk_window_open_at.push_back(cyc);
    clk_prev_window[c]   = rst_n && window_open(c);
    clk_prev_complete[c] = rst_n && mc_dfi_init_complete[c] === 1'b1;
  end
end

// Pulse analysis at one set point

// Wait for the feedback of every pulse, then keep only the pulses made at the clock of a set point
task automatic clk_pulses_keep(input integer sp);
  /*verilator no_inline_task*/
  integer i;
  integer c;
  integer r;
  integer k;
  integer count[MAX_CH][MAX_RANK];
  bit keep[MAX_CH][MAX_RANK][$];
  integer n;
  n = 0;
  while (fb_ptr < pulses.size() && n < 1000) begin
    @(negedge clk);
    n = n + 1;
  end
  clk_all_pulses = pulses;
  clk_all_fb = pulse_fb;
  clk_all_trials = tb_pkg::cbt_trials;
  clk_all_fb_ptr = fb_ptr;
  pulses.delete();
  pulse_fb.delete();
  tb_pkg::cbt_trials.delete();
  for (c = 0; c < MAX_CH; c = c + 1) for (r = 0; r < MAX_RANK; r = r + 1) count[c][r] = 0;
  for (i = 0; i < clk_all_pulses.size(); i = i + 1) begin
    c = integer'(clk_all_pulses[i].ch);
    r = integer'(clk_all_pulses[i].rank);
    keep[c][r].push_back(i < pulse_sp.size() && pulse_sp[i] == sp);
    if (keep[c][r][$]) begin
      pulses.push_back(clk_all_pulses[i]);
      if (i < clk_all_fb.size()) pulse_fb.push_back(clk_all_fb[i]);
    end
  end
  for (i = 0; i < clk_all_trials.size(); i = i + 1) begin
    c = clk_all_trials[i].ch;
    r = clk_all_trials[i].rank;
    k = count[c][r];
    count[c][r] = k + 1;
    if (k < keep[c][r].size() && keep[c][r][k]) tb_pkg::cbt_trials.push_back(clk_all_trials[i]);
  end
  fb_ptr = pulse_fb.size();
  $display("clock: %0d of %0d CBT pulses were made at the set point %0d clock", pulses.size(),
           clk_all_pulses.size(), sp);
endtask

// Put every pulse back
task automatic clk_pulses_restore();
  /*verilator no_inline_task*/
  pulses = clk_all_pulses;
  pulse_fb = clk_all_fb;
  tb_pkg::cbt_trials = clk_all_trials;
  fb_ptr = clk_all_fb_ptr;
endtask

// Count the pulses made at the clock of a set point
function automatic integer clk_pulses_at(input integer sp);
  integer i;
  integer n;
  n = 0;
  for (i = 0; i < pulse_sp.size() && i < pulses.size(); i = i + 1) if (pulse_sp[i] == sp) n = n + 1;
  return n;
endfunction

// Device state

function automatic integer clk_dev_field(input integer c, input integer r, input integer fsp,
                                         input integer field);
  tb_pkg::tb_dev_state st;
  st = tb_pkg::dev_get(c, r);
  return tb_pkg::tbl_field_get(field, st.mr[fsp][tb_pkg::tbl_field_ma(field)]);
endfunction

// Check FSP-OP, FSP-WR, CKE and CBT mode of every device that is out of reset
task automatic clk_check_devices(input integer sp, input [NUM_CH-1:0] in_reset);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  tb_pkg::tb_dev_state st;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      st = tb_pkg::dev_get(c, r);
      if (in_reset[c]) begin
        check_eq($sformatf("ch%0d phy_dfi_reset_n of a channel left in reset", c),
                 phy_dfi_reset_n[c], 0);
        check_eq($sformatf("ch%0d rank%0d device in CBT while held in reset", c, r), st.cbt, 0);
        continue;
      end
      check_eq($sformatf("ch%0d phy_dfi_reset_n", c), phy_dfi_reset_n[c], 1);
      check_eq($sformatf("ch%0d rank%0d FSP-OP", c, r), clk_dev_field(c, r, 0, tb_pkg::F_FSP_OP
               ) & 1, sp);
      check_eq($sformatf("ch%0d rank%0d FSP-WR", c, r), clk_dev_field(c, r, 0, tb_pkg::F_FSP_WR
               ) & 1, sp);
      check_eq($sformatf("ch%0d rank%0d device CKE", c, r), st.cke, 1);
      check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), st.cbt, 0);
    end
  end
endtask

// Check that every CBT entry and exit happened at the set point 0 clock
task automatic clk_check_cbt_at_sp0(input integer c, input integer r, input integer sessions);
  /*verilator no_inline_task*/
  integer i;
  check_eq($sformatf("ch%0d rank%0d CBT entries", c, r), clk_cbt_enter[c][r].size(), sessions);
  check_eq($sformatf("ch%0d rank%0d CBT exits", c, r), clk_cbt_leave[c][r].size(), sessions);
  for (i = 0; i < clk_cbt_enter[c][r].size(); i = i + 1)
    check_eq($sformatf("ch%0d rank%0d clock set point at CBT entry %0d", c, r, i),
             clk_cbt_enter[c][r][i], 0);
  for (i = 0; i < clk_cbt_leave[c][r].size(); i = i + 1)
    check_eq($sformatf("ch%0d rank%0d clock set point at CBT exit %0d", c, r, i),
             clk_cbt_leave[c][r][i], 0);
endtask

// Switch checks

// Print the switch log and check that it alternates and ends at a set point
task automatic clk_check_switches(input integer expected, input integer final_sp);
  /*verilator no_inline_task*/
  integer i;
  for (i = 0; i < clk_sw_req_at.size(); i = i + 1)
    $display(
        "clock: switch %0d to set point %0d requested at cycle %0d, done at cycle %0d, %0d devices in CBT",
        i,
        clk_sw_to[i],
        clk_sw_req_at[i],
        (i < clk_sw_done_at.size()) ? clk_sw_done_at[i] : -1,
        clk_sw_cbt[i]
    );
  if (expected < 0) fail("the reference model gave no switch count");
  else check_eq("clock switches", clk_sw_req_at.size(), expected);
  check_eq("completed clock switches", clk_sw_done_at.size(), clk_sw_req_at.size());
  for (i = 1; i < clk_sw_to.size(); i = i + 1)
    if (clk_sw_to[i] == clk_sw_to[i-1])
      fail($sformatf("switch %0d requests the set point again", i));
  check_eq("clk_sp_req at the end", clk_sp_req, final_sp);
  check_eq("clk_sp_cur at the end", clk_sp_cur, final_sp);
endtask

// Check that no channel completed before the last switch and that CKE stayed low at a borrowed
// clock
task automatic clk_check_after_switch(input [NUM_CH-1:0] mask);
  /*verilator no_inline_task*/
  integer c;
  integer i;
  integer k;
  integer last;
  last = (clk_sw_done_at.size() > 0) ? clk_sw_done_at[$] : -1;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    if (clk_complete_at[c] < 0) fail($sformatf("ch%0d init_complete did not rise", c));
    else if (clk_complete_at[c] < last)
      fail($sformatf(
           "ch%0d init_complete rose at cycle %0d, before the last switch at cycle %0d",
           c,
           clk_complete_at[c],
           last
           ));
  end

  // A switch to set point 1 that is not the last one lends the clock until the next switch
  for (i = 0; i < clk_cke_high_at_sp1.size(); i = i + 1) begin
    for (k = 0; k + 1 < clk_sw_done_at.size(); k = k + 1) begin
      if (clk_sw_to[k] == 1 && clk_cke_high_at_sp1[i] >= clk_sw_done_at[k] &&
          clk_cke_high_at_sp1[i] < clk_sw_done_at[k+1]) begin
        fail($sformatf(
             "CKE high at cycle %0d at the borrowed set point 1 clock of switch %0d",
             clk_cke_high_at_sp1[i],
             k
             ));
        i = clk_cke_high_at_sp1.size();
        break;
      end
    end
  end
endtask

// Expected outcomes from the reference model

// Ask the reference model for the plan of an initialization, trained holding one bit per set point
task automatic clk_expect(input bit cold, input integer clock_sp, input integer target,
                          input integer trained, input bit retrain, output integer plan);
  /*verilator no_inline_task*/
  plan = pgw_ref_clk_plan(cold, clock_sp, target, trained & 1, (trained >> 1) & 1, retrain, 1,
                          NUM_RANK);
  if (plan < 0) fail("the reference model refused the arguments of a plan");
  $display(
      "clock: plan of a %0s start naming %0d at the set point %0d clock with trained %b%0s: error %0d, %0d switches, final set point %0d, trains%0s%0s",
      cold ? "cold" : "warm", target, clock_sp, 2'(trained), retrain ? " and RETRAIN" : "",
      plan & PLAN_ERR_MASK, clk_plan_switches(plan), clk_plan_sp(plan),
      (plan & PLAN_TRAIN_SP0) ? " set point 0" : "", (plan & PLAN_TRAIN_SP1) ? " set point 1" : "");
endtask

function automatic integer clk_plan_switches(input integer plan);
  return (plan >> PLAN_SWITCH_SHIFT) & PLAN_SWITCH_MASK;
endfunction

function automatic integer clk_plan_sp(input integer plan);
  return (plan & PLAN_FINAL_SP) ? 1 : 0;
endfunction

// Check CLK_STATE and the switch count of CLK_COUNT after a run, the change fields only when a
// change ran, with every channel gathered
task automatic clk_check_status(input integer plan);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg [31:0] expected;
  reg [31:0] mask;
  integer sp;
  sp = clk_plan_sp(plan);
  expected = 32'(sp | (sp << PGW_CK_REQ_BIT));
  mask = 32'h0000_01F7;
  if (plan & PLAN_CHANGE) begin
    expected = expected | 32'(sp << PGW_CK_TARGET_BIT) | ({NUM_CH{1'b1}} << PGW_CK_GATHERED_LSB);
    mask = 32'h000F_01FF;
  end
  reg_read(PGW_REG_CLK_STATE, v);
  check_eq("CLK_STATE", v & mask, expected);
  reg_read(PGW_REG_CLK_COUNT, v);
  check_eq("CLK_COUNT switches since reset", v[15:0], clk_sp_changes);
endtask

// Check the switch log and the clock status against a plan
task automatic clk_check_plan(input integer plan);
  /*verilator no_inline_task*/
  clk_check_status(plan);
  clk_check_switches(clk_plan_switches(plan), clk_plan_sp(plan));
  if (!(plan & PLAN_TRAIN_SP0) && clk_pulses_at(0) != 0)
    fail($sformatf(
         "%0d CBT pulses at the set point 0 clock, the plan trains no set point 0", clk_pulses_at(0)
         ));
  if (!(plan & PLAN_TRAIN_SP1) && clk_pulses_at(1) != 0)
    fail($sformatf(
         "%0d CBT pulses at the set point 1 clock, the plan trains no set point 1", clk_pulses_at(1)
         ));
endtask

// Status

// Check CH_STATE and the interrupt bits of a channel
task automatic clk_check_state(input integer c, input bit failed, input bit aborted,
                               input integer err, input integer fail_step, input integer trained,
                               input integer sp);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg [31:0] irq_status;
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
           PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, failed, aborted, 0, err, fail_step, trained, sp
           ) | (v & 32'h0000_F000));
  check_eq($sformatf("ch%0d IRQ_STATUS done bit", c), irq_status[PGW_IRQ_DONE_LSB+c], !failed);
  check_eq($sformatf("ch%0d IRQ_STATUS failed bit", c), irq_status[PGW_IRQ_FAIL_LSB+c], failed);
endtask

// Check that no step of a refused or abandoned run ran
task automatic clk_check_not_run(input integer c);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
  check_eq($sformatf("ch%0d CH_STEP_STATUS of a run without a command", c), v, step_status_value(
           PGW_SST_NOT_RUN, PGW_SST_NOT_RUN, PGW_SST_DISABLED));
endtask

// Check the result set of set point 0 after a cold start that named set point 1
task automatic clk_check_sp0_sets(input bit judge);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer misses;
  integer slot[64];
  integer centre;
  integer code;
  tb_pkg::tb_dev_state st;
  cbt2d_t m[MAX_CH][MAX_RANK];
  cbt2d_expect_cold_start();
  clk_pulses_keep(0);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cbt2d_analyse(c, r, m[c][r]);
      if (m[c][r].sessions != 1)
        fail($sformatf(
             "ch%0d rank%0d: %0d CBT sessions at the set point 0 clock, expected 1",
             c,
             r,
             m[c][r].sessions
             ));
      if (m[c][r].complete == 0)
        fail($sformatf("ch%0d rank%0d: the set point 0 training did not reach the final codes", c, r
             ));
    end
  end
  clk_pulses_restore();
  misses = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      read_results_set(c, r, 0, slot);
      clk_sp0_slot[c][r] = slot;
      check_rank_set(c, r, 0, slot, m[c][r], 1'b0, misses);
      st = tb_pkg::dev_get(c, r);
      for (b = 0; b < EYE_BITS && judge; b = b + 1) begin
        centre = integer'(st.eye_c0[0][b]);
        code   = (b < PGW_CA_W) ? slot[PGW_SLOT_CA+b] : slot[PGW_SLOT_CS];
        if (code - centre > CENTRE_TOLERANCE || centre - code > CENTRE_TOLERANCE)
          fail($sformatf(
               "ch%0d rank%0d sp0 bit %0d trained at %0d, eye centre %0d", c, r, b, code, centre));
      end
      if (phy_dfi_reset_n[c] === 1'b1)
        check_eq($sformatf("ch%0d rank%0d FSP0 VREF(CA) against the set point 0 result", c, r),
                 clk_dev_field(c, r, 0, tb_pkg::F_VREF_CA), slot[PGW_SLOT_VREF_CA]);
    end
  end
endtask

// Expect every attempt of the borrowed set point 1 training to start from the default codes and
// VREF_CA_MAP.START, whatever set point 0 trained in the same start
task automatic clk_expect_start_sp1();
  /*verilator no_inline_task*/
  clk_start_set = 1'b1;
  cbt2d_expect_borrowed();
endtask

// Check a cold start that named set point 1 from the set point 0 clock on every channel in mask,
// with trained holding the trained flags before it
task automatic clk_check_cold_sp1(input [NUM_CH-1:0] mask, input integer trained);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer misses;
  integer plan;
  clk_expect(1'b1, 0, 1, trained, 1'b0, plan);
  clk_check_plan(plan);
  clk_check_after_switch(mask);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    for (r = 0; r < NUM_RANK; r = r + 1)
    clk_check_cbt_at_sp0(c, r,
                         ((plan & PLAN_TRAIN_SP0) ? 1 : 0) + ((plan & PLAN_TRAIN_SP1) ? 1 : 0));
  end
  if (plan & PLAN_TRAIN_SP0) clk_check_sp0_sets(1'b1);

  // Set point 1 with the checks of every training, its pulses alone
  clk_expect_start_sp1();
  clk_pulses_keep(1);
  phy_query();
  query_true_rows();
  misses = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    trained_sp[c] = trained | ((plan & PLAN_TRAIN_SP0) ? 1 : 0);
    check_trained_ch(c, 1, 1'b1, 1'b1, misses);
  end
  cbt2d_check_last_map();
  clk_pulses_restore();
  clk_start_set = 1'b0;
  clk_check_devices(1, ~mask);
  if (misses != 0)
    $display("clock: %0d codes or rows outside the tolerance at set point 1", misses);
endtask

// Start every channel cold at set point 1 with a long controller time-out
task automatic clk_cold_start_sp1();
  /*verilator no_inline_task*/
  mc_init_timeout = 32'd3000000;
  cfg_sp = 1;
  clk_log_clear();
  cold_start_all(1'b0);
  wait_inits();
endtask

// Eyes

// Give set point 0 eyes around the default code and set point 1 eyes drawn within an offset of it
task automatic clk_eyes(input integer offset_lo, input integer offset_hi);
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
        width = $urandom_range(40, 50);
        if (b == EYE_CS) centre = cfg_default_code - 3 + $urandom_range(0, 6);
        else begin
          centre = $urandom_range(offset_lo, offset_hi);
          if ($urandom_range(0, 1) == 0) centre = -centre;
          centre = cfg_default_code + centre;
        end
        add_eye(c, r, b, 1, centre, width, eye_vref_centre(), 127);
      end
    end
  end
  apply_eyes();
endtask

// Tests

// A cold start that names set point 1 trains both set points and ends at FSP-OP 1
task automatic test_sp_cold();
  /*verilator no_inline_task*/
  config_random();
  cfg_sp = 1;
  clk_eyes(0, 12);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
endtask

// Move between trained set points with restore, 1 to 0 and back
task automatic clk_change(input integer sp, input integer skew);
  /*verilator no_inline_task*/
  integer c;
  integer at[MAX_CH];
  integer first;
  integer n;
  reg [NUM_CH-1:0] asked;
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  for (c = 0; c < NUM_CH; c = c + 1) at[c] = (skew > 0) ? $urandom_range(0, skew) : 0;
  if (skew > 0) at[$urandom_range(0, NUM_CH-1)] = skew;
  $display("clock: change to set point %0d, init starts %0d %0d %0d %0d clocks after the first",
           sp, at[0], at[1%MAX_CH], at[2%MAX_CH], at[3%MAX_CH]);
  asked = '0;
  n = 0;
  while (asked != {NUM_CH{1'b1}}) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!asked[c] && at[c] <= n) begin
        mc_freq[c] <= sp[0];
        mc_init_req[c*16+:16] = mc_init_req[c*16+:16] + 16'd1;
        asked[c] = 1'b1;
      end
    end
    @(posedge clk);
    n = n + 1;
  end
  wait_inits();
  clk_print_skew();
endtask

// First and last fall of init_start in the log, and the skew between them
task automatic clk_fall_range(output integer first, output integer last);
  /*verilator no_inline_task*/
  integer c;
  first = -1;
  last  = -1;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (clk_start_fall_at[c].size() == 0) continue;
    if (first < 0 || clk_start_fall_at[c][0] < first) first = clk_start_fall_at[c][0];
    if (clk_start_fall_at[c][0] > last) last = clk_start_fall_at[c][0];
  end
endtask

task automatic clk_print_skew();
  /*verilator no_inline_task*/
  integer first;
  integer last;
  clk_fall_range(first, last);
  $display("clock: init_start fell from cycle %0d to cycle %0d, a skew of %0d clocks (T_SKEW %0d)",
           first, last, last - first, clk_entry(PGW_TBL_T_SKEW));
endtask

// Check a change between trained set points that restored every channel
task automatic clk_check_restored(input integer sp, input string when);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer i;
  integer checked;
  integer distinct;
  integer plan;
  reg [31:0] v;
  clk_expect(1'b0, 1 - sp, sp, 3, 1'b0, plan);
  clk_check_plan(plan);
  clk_check_after_switch({NUM_CH{1'b1}});
  if (pulses.size() != 0) fail($sformatf("%0d CBT pulses in a restore %0s", pulses.size(), when));
  for (c = 0; c < NUM_CH; c = c + 1) begin
    clk_check_state(c, 0, 0, plan & PLAN_ERR_MASK, 0, 3, sp);
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS %0s", c, when), v, step_status_value(
             PGW_SST_NOT_RUN, PGW_SST_NOT_RUN, PGW_SST_DISABLED));
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      check_eq($sformatf("ch%0d rank%0d CBT entries %0s", c, r, when), clk_cbt_enter[c][r].size(),
               0);
      for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][sp][i];
      expect_slots(c, r, slot_buf);
      check_eq($sformatf("ch%0d rank%0d FSP%0d VREF(CA) %0s", c, r, sp, when), clk_dev_field(
               c, r, sp, tb_pkg::F_VREF_CA), saved_set[c][r][sp][PGW_SLOT_VREF_CA]);
    end
  end
  clk_check_devices(sp, '0);
  check_codes_stored(sp, cfg_default_code, cfg_hv_start, when, checked, distinct);
  $display(
      "clock: %0d PHY codes equal the stored set of set point %0d %0s, %0d away from the defaults",
      checked, sp, when, distinct);
  check_results_saved(0, when);
  check_results_saved(1, when);
endtask

// Changes 1 to 0 and 0 to 1 between trained set points, init starts skewed within the limit
task automatic test_sp_change();
  /*verilator no_inline_task*/
  integer skew;
  integer first;
  integer last;
  config_random();
  if (!$value$plusargs("skew_clocks=%d", skew)) skew = 0;

  // Leave room for the controller model's hold of init_start, up to 50 clocks
  if (skew < 0) skew = clk_entry(PGW_TBL_T_SKEW) - 60;
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  clk_change(0, skew);
  clk_fall_range(first, last);
  if (last - first > clk_entry(PGW_TBL_T_SKEW)) fail("the init starts were skewed past T_SKEW");
  clk_check_restored(0, "after the change to set point 0");
  clk_change(1, skew);
  clk_fall_range(first, last);
  if (last - first > clk_entry(PGW_TBL_T_SKEW)) fail("the init starts were skewed past T_SKEW");
  clk_check_restored(1, "after the change to set point 1");
endtask

// Init starts skewed past the limit: the change is abandoned with the clock error
task automatic test_sp_skew_past();
  /*verilator no_inline_task*/
  integer c;
  integer n;
  integer late;
  integer bound;
  integer start;
  reg [31:0] v;
  config_random();
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  bound = clk_entry(PGW_TBL_T_SKEW) + timing(1, PGW_T_PHYUPD_RESP) + PGW_RST_BLACKOUT_LIMIT;
  late  = $urandom_range(0, NUM_CH - 1);
  $display("clock: change to set point 0 with ch%0d starting %0d clocks late, limit %0d", late,
           bound + 200, bound);
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  for (c = 0; c < NUM_CH; c = c + 1) if (c != late) request_init(c, 0);
  repeat (bound + 200) @(posedge clk);
  request_init(late, 0);
  wait_inits();
  clk_check_switches(0, 1);
  clk_fall_range(start, n);
  if (pgw_ref_clk_gather_fails(
          n - start, clk_entry(PGW_TBL_T_SKEW), timing(1, PGW_T_PHYUPD_RESP), PGW_RST_BLACKOUT_LIMIT
      ) != 1)
    fail($sformatf("the reference model does not give up on a skew of %0d clocks", n - start));
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("ch%0d: init_complete at cycle %0d, %0d clocks after the first fall of init_start", c,
             clk_complete_at[c], clk_complete_at[c] - start);
    clk_check_state(c, 1, 0, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, 3, 0);
    clk_check_not_run(c);
    if (c != late && clk_complete_at[c] - start > bound + 100)
      fail($sformatf(
           "ch%0d gave up %0d clocks after the change started, limit %0d",
           c,
           clk_complete_at[c] - start,
           bound
           ));
  end
  clk_check_devices(1, '0);
  reg_read(PGW_REG_CLK_STATE, v);
  check_eq("CLK_STATE.ERR after the abandoned change", v[PGW_CK_ERR_BIT], 1);
  check_eq("CLK_STATE.CHANGE after the abandoned change", v[PGW_CK_CHANGE_BIT], 0);
  reg_read(PGW_REG_CLK_COUNT, v);
  $display("clock: CLK_COUNT 0x%08h", v);
  if (v[31:16] == 0) fail("CLK_COUNT counts no abandoned change");
  check_results_saved(0, "after the abandoned change");
  check_results_saved(1, "after the abandoned change");
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");
endtask

// An initialization naming untrained set point 1 outside a cold start fails at once
task automatic test_sp_untrained();
  /*verilator no_inline_task*/
  integer c;
  integer plan;
  integer r;
  integer i;
  integer cmds[MAX_CH];
  integer checked;
  integer distinct;
  config_random();
  cfg_sp = 0;
  clk_eyes(0, 10);
  mc_init_timeout = 32'd3000000;
  clk_log_clear();
  cold_start_all(1'b0);
  wait_inits();
  clk_expect(1'b1, 0, 0, 0, 1'b0, plan);
  clk_check_plan(plan);
  check_trained(0, 1'b1);
  save_results(0);

  // Ask for set point 1 without a cold start
  $display("clock: initialization naming untrained set point 1 outside a cold start");
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  for (c = 0; c < NUM_CH; c = c + 1) cmds[c] = clk_cmd_clocks[c];
  request_init_all(1);
  wait_inits();
  clk_expect(1'b0, 0, 1, 1, 1'b0, plan);
  clk_check_plan(plan);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    check_eq($sformatf("ch%0d clocks with a command during the refused initialization", c),
             clk_cmd_clocks[c] - cmds[c], 0);
    clk_check_state(c, 1, 0, plan & PLAN_ERR_MASK, PGW_STEP_CLK_WAIT, 1, 1);
    clk_check_not_run(c);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][0][i];
      expect_slots(c, r, slot_buf);
    end
  end
  clk_check_devices(0, '0);
  check_codes_stored(0, cfg_default_code, cfg_hv_start, "after the refused initialization", checked,
                     distinct);
  check_results_saved(0, "after the refused initialization");
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");

  // A cold start that names set point 1 now trains set point 1 alone
  $display("clock: cold start that names set point 1 with set point 0 trained");
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  request_init_all(1);
  wait_inits();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 1);
  check_results_saved(0, "after the cold start that named set point 1");
  save_results(1);

  // Another cold start that names set point 1 at its own clock runs as a change through set
  // point 0 and restores both set points
  $display("clock: cold start that names set point 1 at the set point 1 clock");
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  rel_clear_switch_watch();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  request_init_all(1);
  wait_inits();
  rel_check_cold_again(1, 1'b0);
endtask

// A switch that takes longer than T_SW_MAX fails the change with the clock code once the clock
// arrives
task automatic test_sp_switch_late();
  /*verilator no_inline_task*/
  integer c;
  integer extra;
  integer plan;
  reg [31:0] v;
  config_random();
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);

  // Stall the next switch past its bound
  extra = $urandom_range(20, 200);
  clku.set_stall(extra);
  $display("clock: change to set point 0 with a switch %0d clocks past T_SW_MAX %0d", extra,
           clk_entry(PGW_TBL_T_SW_MAX));
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  request_init_all(0);
  wait_inits();
  $display("clock: the switch took %0d running clocks", clku.last_switch_clocks());
  if (pgw_ref_clk_switch_late(clku.last_switch_clocks(), clk_entry(PGW_TBL_T_SW_MAX)) != 1)
    fail("the reference model does not count the stalled switch as late");
  clk_expect(1'b0, 1, 0, 3, 1'b0, plan);
  clk_check_switches(clk_plan_switches(plan), clk_plan_sp(plan));
  clk_check_after_switch({NUM_CH{1'b1}});
  for (c = 0; c < NUM_CH; c = c + 1) clk_check_state(c, 1, 0, PGW_ERR_CLOCK, PGW_STEP_CLK_WAIT, 3, 0);
  reg_read(PGW_REG_CLK_STATE, v);
  check_eq("CLK_STATE.ERR after the late switch", v[PGW_CK_ERR_BIT], 1);
  check_eq("CLK_STATE.CUR after the late switch", v[PGW_CK_CUR_BIT], 0);
  check_results_saved(0, "after the late switch");
  check_results_saved(1, "after the late switch");
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");
endtask

// A change to set point 0 requested while channel 0 retrains set point 1 in its CA sweep
task automatic test_sp_sweep();
  /*verilator no_inline_task*/
  integer c;
  integer plan;
  integer r;
  integer i;
  integer n;
  integer misses;
  reg hit;
  config_random();
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);

  // Retrain channel 0 at its own clock and wait for its sweep
  $display("clock: retrain ch0 at the set point 1 clock");
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  request_init(0, 1);
  n   = 0;
  hit = 1'b0;
  while (!hit && n < 2000000) begin
    @(negedge clk);
    n   = n + 1;
    hit = watch_sessions[0][0] > 0 && watch_phase(0, 0) == PH_SWEEP;
  end
  if (!hit) fail("ch0 never reached its sweep");

  // Start the change on every channel, raising init_start of channel 0 again in its retrain
  $display("clock: change to set point 0 during the ch0 sweep at cycle %0d", cyc);
  for (c = 1; c < NUM_CH; c = c + 1) request_init(c, 0);
  mc_freq[0] <= 1'b0;
  @(posedge clk);
  mc_force_start[0] <= 1'b1;
  repeat ($urandom_range(2, 20)) @(posedge clk);
  mc_force_start[0] <= 1'b0;
  wait_inits();
  clk_print_skew();
  clk_expect(1'b0, 1, 0, 3, 1'b1, plan);
  clk_check_switches(clk_plan_switches(plan), clk_plan_sp(plan));
  check_eq("devices in CBT at the switch", clk_sw_cbt[0], 0);
  clk_check_after_switch({NUM_CH{1'b1}});
  if (clk_cbt_leave[0][0].size() == 0) fail("ch0 rank0 never left CBT");
  else check_eq("clock set point at the ch0 CBT exit", clk_cbt_leave[0][0][0], 1);
  check_results_saved(1, "after the interrupted retrain");

  // Channel 0 restored set point 0, the others restored and retrained it on their marks
  clk_check_state(0, 0, 0, 0, 0, 3, 0);
  clk_pulses_keep(0);
  phy_query();
  query_true_rows();
  misses = 0;
  for (c = 1; c < NUM_CH; c = c + 1) begin
    trained_sp[c] = 3;
    check_trained_ch(c, 0, 1'b0, 1'b1, misses);
  end
  clk_pulses_restore();
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[0][r][0][i];
    expect_slots(0, r, slot_buf);
  end
  check_phy_codes(0);
  clk_check_devices(0, '0);
endtask

// A change that starts while one channel is inside a phyupd window
task automatic test_sp_phyupd();
  /*verilator no_inline_task*/
  integer c;
  integer plan;
  integer n;
  integer w;
  integer first;
  integer last;
  reg hit;
  config_random();
  cfg_sp = 1;
  do_reset(8);
  record_power_on_vref();
  clk_eyes(0, 10);
  write_config();
  reg_write(PGW_REG_STEP_EN, 32'h103);
  reg_write(PGW_REG_TRK_CTRL, PGW_RST_TRK_CTRL | 32'h1);
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  clear_monitor(1'b1);
  clk_log_clear();
  mc_init_timeout = 32'd3000000;
  request_init_all(1);
  wait_inits();
  clk_expect(1'b1, 0, 1, 0, 1'b0, plan);
  clk_check_plan(plan);
  save_results(0);
  save_results(1);

  // Wait for a window and start the change inside it
  n   = 0;
  hit = 1'b0;
  while (!hit && n < 400000) begin
    @(negedge clk);
    n = n + 1;
    for (c = 0; c < NUM_CH; c = c + 1) if (window_open(c)) hit = 1'b1;
  end
  if (!hit) fail("no update window opened");
  for (c = 0; c < NUM_CH; c = c + 1) if (window_open(c)) w = c;
  $display("clock: change to set point 0 inside the ch%0d window at cycle %0d", w, cyc);
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  for (c = 0; c < NUM_CH; c = c + 1) request_init(c, 0);
  wait_inits();
  clk_print_skew();
  clk_fall_range(first, last);
  last = -1;
  for (c = 0; c < NUM_CH; c = c + 1)
    if (last < 0 || (clk_complete_at[c] >= 0 && clk_complete_at[c] < last))
      last = clk_complete_at[c];
  for (n = 0; n < clk_window_open_at.size(); n = n + 1)
    if (clk_window_open_at[n] >= first && clk_window_open_at[n] < last)
      fail($sformatf("an update window opened at cycle %0d during the change", clk_window_open_at[n]
           ));
  clk_expect(1'b0, 1, 0, 3, 1'b0, plan);
  clk_check_plan(plan);
  clk_check_after_switch({NUM_CH{1'b1}});
  for (c = 0; c < NUM_CH; c = c + 1) clk_check_state(c, 0, 0, plan & PLAN_ERR_MASK, 0, 3, 0);
  clk_check_devices(0, '0);
  check_results_saved(0, "after the change");
endtask

// Stop one channel at the borrowed clock while the others train set point 1
task automatic test_sp_stop();
  /*verilator no_inline_task*/
  integer c;
  integer plan;
  integer r;
  integer b;
  integer x;
  integer n;
  integer err;
  integer slot[64];
  string mode;
  reg [31:0] v;
  reg hit;
  config_random();
  cfg_sp = 1;
  cfg_retry = $urandom_range(0, 1);
  if (!$value$plusargs("mode=%s", mode)) mode = "fail";
  x = $urandom_range(0, NUM_CH - 1);
  clk_eyes(0, 10);

  // Close the set point 1 CS eye of the stopped channel at every VREF(CA) code with a height of
  // zero, so that its CS centering finds no pass
  if (mode == "fail") begin
    for (r = 0; r < NUM_RANK; r = r + 1)
      add_eye(x, r, EYE_CS, 1, cfg_default_code, 50, eye_vref_centre(), 0);
    apply_eyes();
  end
  // Abort the stopped channel with a cleanup bound shorter than its VREF(CA) load with CKE low, so
  // that only its cleanup times out
  if (mode == "cleanup") begin
    cfg_wdog[PGW_STEP_CLEANUP] = $urandom_range(1, 16);
    if (cfg_wdog[PGW_STEP_CLEANUP] >= timing(1, PGW_T_VREFCA_LONG))
      fail($sformatf("WDOG[9] %0d leaves time for the cleanup", cfg_wdog[PGW_STEP_CLEANUP]));
  end
  $display("clock: stop ch%0d at the borrowed clock by %0s, %0d retries, WDOG[9] %0d", x, mode,
           cfg_retry, cfg_wdog[PGW_STEP_CLEANUP]);
  mc_init_timeout = 32'd3000000;
  clk_log_clear();
  cold_start_all(1'b0);

  // Wait for the stopped channel's set point 1 sweep at the borrowed clock
  if (mode == "abort" || mode == "cleanup" || mode == "reset") begin
    n   = 0;
    hit = 1'b0;
    while (!hit && n < 2000000) begin
      @(negedge clk);
      n   = n + 1;
      hit = clk_sp_cur === 1'b1 && watch_phase(x, 0) == PH_SWEEP && clk_pulses_at(1) > 0;
    end
    if (!hit) fail($sformatf("ch%0d never reached its sweep at the borrowed clock", x));
    $display("clock: ch%0d in its sweep at the set point 1 clock at cycle %0d", x, cyc);
    if (mode != "reset") reg_write(PGW_REG_ABORT, 32'(1 << x));
  end
  if (mode == "reset") begin
    clk_reset_at_sp1();
    return;
  end
  wait_inits();

  // The others train both set points, the stopped channel keeps its devices in reset
  clk_expect(1'b1, 0, 1, 0, 1'b0, plan);
  clk_check_plan(plan);
  clk_check_after_switch({NUM_CH{1'b1}});
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (c == x) begin
      clk_check_state(c, 1, mode != "fail", PGW_ERR_RESET_HELD, PGW_STEP_CBT,
                      (mode == "cleanup") ? 0 : 1, 1);
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        reg_read(results_addr(c, r, 1, PGW_SLOT_VALID), v);
        check_eq($sformatf("ch%0d rank%0d sp1 results slot 63", c, r), v, 0);
        if (mode != "cleanup" && r == 0) begin
          check_eq($sformatf("ch%0d rank0 CBT exits at set point 0", c),
                   clk_cbt_leave[c][r].size() >= 2, 1);
          for (b = 0; b < clk_cbt_leave[c][r].size(); b = b + 1)
          check_eq($sformatf("ch%0d rank0 clock set point at CBT exit %0d", c, b),
                   clk_cbt_leave[c][r][b], 0);
        end
      end
    end
  end
  clk_check_sp0_sets(1'b1);
  clk_expect_start_sp1();
  clk_pulses_keep(1);
  phy_query();
  query_true_rows();
  n = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (c == x) continue;
    trained_sp[c] = 1;
    check_trained_ch(c, 1, 1'b1, 1'b1, n);
  end
  clk_pulses_restore();
  clk_start_set = 1'b0;
  clk_check_devices(1, NUM_CH'(1 << x));
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");
endtask

// Reset the block at the borrowed clock, then access APB and raise init_start in the first clock
task automatic clk_reset_at_sp1();
  /*verilator no_inline_task*/
  integer c;
  integer n;
  reg [31:0] v;
  bit err;
  $display("clock: block reset at the set point 1 clock at cycle %0d", cyc);
  for (c = 0; c < NUM_CH; c = c + 1) mc_freq[c] = 1'b1;
  reset_to_first_edge(6);
  fork
    begin
      @(posedge clk);
      mc_force_start <= '1;
    end
    begin
      apb.read(PGW_REG_ID, v, err);
      if (err) fail("first-clock read refused");
      check_eq("first-clock read of ID", v, PGW_ID_VALUE);
    end
  join
  n = 0;
  while (clk_sp_cur !== 1'b0 && n < 100000) begin
    @(negedge clk);
    n = n + 1;
  end
  check_eq("clock set point after the reset", clk_sp_cur, 0);
  repeat (4) @(posedge clk);
  reg_read(PGW_REG_CLK_STATE, v);
  check_eq("CLK_STATE after the reset", v, 0);
  reg_read(PGW_REG_CLK_COUNT, v);
  check_eq("CLK_COUNT after the reset", v, 0);
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    check_eq($sformatf("ch%0d phy_dfi_reset_n after the reset", c), phy_dfi_reset_n[c], 0);
    for (n = 0; n < NUM_RANK; n = n + 1)
    check_eq($sformatf("ch%0d rank%0d device in CBT after the reset", c, n), q_in_cbt[c][n], 0);
  end

  // Load and release the held request, which trains both set points again
  for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 0;
  forbid_complete = '1;
  write_config();
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  clear_monitor(1'b1);
  clk_log_clear();
  set_table_valid();
  repeat ($urandom_range(4, 50)) @(posedge clk);
  forbid_complete = '0;
  @(posedge clk);
  mc_force_start <= '0;
  wait_complete_all(3000000);
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
endtask

// A second init_start on one channel after the operating switch of a change to set point 0. The
// new initialization waits until the change has ended and then restores without a switch.
task automatic test_sp_restart();
  /*verilator no_inline_task*/
  integer c;
  integer target;
  integer delay;
  integer hold;
  integer n;
  integer last_other;
  config_random();
  clk_eyes(0, 10);
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);

  // Start the change on every channel and wait for its operating switch
  target = $urandom_range(0, NUM_CH - 1);
  delay  = $urandom_range(1, clk_entry(PGW_TBL_T_SW_CKEH) - 1);
  hold   = $urandom_range(1, 40);
  $display("clock: change to set point 0, ch%0d starts again %0d clocks after the switch", target,
           delay);
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  request_init_all(0);
  n = 0;
  while (clk_sp_cur !== 1'b0 && n < 400000) begin
    @(posedge clk);
    n = n + 1;
  end
  if (clk_sp_cur !== 1'b0) fail("the clock never reached set point 0");

  // Raise init_start again while the channel still works on the change
  repeat (delay) @(posedge clk);
  if (mc_dfi_init_complete[target] === 1'b1)
    fail($sformatf("ch%0d completed within %0d clocks of the switch", target, delay));
  $display("clock: ch%0d init_start again at cycle %0d for %0d clocks", target, cyc, hold);
  mc_force_start[target] <= 1'b1;
  repeat (hold) @(posedge clk);
  mc_force_start[target] <= 1'b0;
  wait_inits();
  clk_print_skew();

  // The restarted channel completes only after every other channel of the change
  last_other = -1;
  for (c = 0; c < NUM_CH; c = c + 1)
    if (c != target && clk_complete_at[c] > last_other) last_other = clk_complete_at[c];
  $display("clock: ch%0d completed at cycle %0d, the other channels by cycle %0d", target,
           clk_complete_at[target], last_other);
  if (clk_complete_at[target] <= last_other)
    fail($sformatf("ch%0d completed at cycle %0d, before the change ended at cycle %0d", target,
                   clk_complete_at[target], last_other));
  if (clk_start_fall_at[target].size() < 2)
    fail($sformatf("ch%0d init_start fell %0d times, expected 2", target,
                   clk_start_fall_at[target].size()));
  clk_check_restored(0, "after the second init start");
endtask

// Run a test of this file by name
task automatic run_clk_test(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "sp_cold": test_sp_cold();
    "sp_change": test_sp_change();
    "sp_skew_past": test_sp_skew_past();
    "sp_untrained": test_sp_untrained();
    "sp_stop": test_sp_stop();
    "sp_sweep": test_sp_sweep();
    "sp_phyupd": test_sp_phyupd();
    "sp_switch_late": test_sp_switch_late();
    "sp_restart": test_sp_restart();
    default: found = 1'b0;
  endcase
endtask
