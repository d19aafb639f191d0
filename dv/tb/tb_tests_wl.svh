// Write leveling and read gate training tests

import "DPI-C" function int pgw_ref_wl_start(
  input int id,
  input int step,
  input int trials,
  input int coarse,
  input int hyst,
  input int bound,
  input int taps_per_ck,
  input int offset
);
import "DPI-C" function int pgw_ref_wl_expect(
  input int id,
  input int byte_index
);
import "DPI-C" function int pgw_ref_wl_sample(
  input int id,
  input int byte_index,
  input int code,
  input int level
);
import "DPI-C" function int pgw_ref_wl_burst(
  input int id,
  input int position0,
  input int level0,
  input int position1,
  input int level1
);
import "DPI-C" function int pgw_ref_wl_state(input int id);
import "DPI-C" function int pgw_ref_wl_error(input int id);
import "DPI-C" function int pgw_ref_wl_result(
  input int id,
  input int what,
  input int byte_index
);
import "DPI-C" function int pgw_ref_wl_mismatches(input int id);

// Reference model states and results
localparam integer WL_RUNNING = 0;
localparam integer WL_PASSED = 1;
localparam integer WL_FAILED = 2;
localparam integer WL_RES_WDQS = 0;
localparam integer WL_RES_GATE = 3;
localparam integer WL_RES_COARSE = 4;
localparam integer WL_RES_SAMPLER = 5;

// Accuracy target: trained write DQS and gate edges within 2 taps for 95% of the eyes
localparam integer WL_TOLERANCE = 2;
localparam integer WL_TARGET_PCT = 95;

// Steps of these tests: device initialization, write leveling and read gate training
localparam [31:0] WL_STEP_EN = 32'h00D;
localparam [31:0] WL_STEP_EN_CBT = 32'h00F;
localparam integer WL_MISMATCH_PRINTS = 8;

// Reference model per channel and rank, and what it saw in the current initialization
bit wl_model_on = 1'b0;
integer wl_steps[MAX_CH][MAX_RANK][2];
integer wl_last_state[MAX_CH][MAX_RANK][2];
integer wl_last_error[MAX_CH][MAX_RANK][2];
integer wl_step_sp[MAX_CH][MAX_RANK][2];
integer wl_prior_retries[MAX_CH];
integer wl_sp0_attempts[MAX_CH][MAX_RANK][2];
integer wl_mismatch_prints;
bit wl_verbose = 1'b0;
integer wl_sp;
integer wl_offset;

// Accuracy over every run of a test
integer wl_eyes[2];
integer wl_misses[2];

// REFab sent to each rank, and the count at the rank's last write-leveling entry
integer wl_refs[MAX_CH][MAX_RANK];
integer wl_entry_refs[MAX_CH][MAX_RANK];

initial begin : wl_refs_init
  integer c;
  integer r;
  for (c = 0; c < MAX_CH; c = c + 1)
  for (r = 0; r < MAX_RANK; r = r + 1) begin
    wl_refs[c][r] = 0;
    wl_entry_refs[c][r] = 0;
  end
end

// Count REFab at the PHY, CS high on a rank with CKE high and CA[4:0] of a refresh
always @(negedge clk) begin : wl_ref_count
  integer c;
  integer r;
  integer p;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (p = 0; p < PGW_PHASES; p = p + 1)
  if (rst_n && phy_dfi_reset_n[c] === 1'b1 && phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
      phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
      phy_dfi_address[c*PGW_ADDR_W+p*PGW_CA_W+:5] === 5'b01000)
    wl_refs[c][r] = wl_refs[c][r] + 1;
end

function automatic integer wl_id(input integer c, input integer r);
  return c * 2 + r;
endfunction

function automatic integer wl_kind(input integer step);
  return step == PGW_STEP_WLVL ? 0 : 1;
endfunction

function automatic string wl_step_name(input integer kind);
  return kind == 0 ? "write leveling" : "read gate training";
endfunction

// Codes at the PHY

function automatic integer phy_wdqs(input integer c, input integer r, input integer y);
  return integer'(phy_wdqs_code[((c*NUM_RANK+r)*PGW_BYTES+y)*PGW_TAP_W+:PGW_TAP_W]);
endfunction

function automatic integer wl_phy_gate(input integer c, input integer r, input integer y);
  return integer'(phy_gate_code[((c*NUM_RANK+r)*PGW_BYTES+y)*PGW_TAP_W+:PGW_TAP_W]);
endfunction

function automatic integer wl_phy_coarse(input integer c, input integer r, input integer y);
  return integer'(phy_gate_coarse[((c*NUM_RANK+r)*PGW_BYTES+y)*PGW_COARSE_W+:PGW_COARSE_W]);
endfunction

function automatic integer wl_phy_sampler(input integer c, input integer r, input integer y);
  return integer'(phy_trk_code[((c*NUM_RANK+r)*PGW_BYTES+y)*PGW_TAP_W+:PGW_TAP_W]);
endfunction

function automatic integer wl_period(input integer sp);
  return timing(sp, PGW_T_TAPS_PER_CK);
endfunction

// Reference model feed

task automatic wl_model_fail(input string what);
  /*verilator no_inline_task*/
  if (wl_mismatch_prints < WL_MISMATCH_PRINTS) fail(what);
  else errors = errors + 1;
  wl_mismatch_prints = wl_mismatch_prints + 1;
endtask

// Start a step of the model at the set point that the devices run at, counting the attempts
// of the rank at that set point, because an initialization may train at the boot set point first
task automatic wl_model_start(input integer c, input integer r, input integer step);
  /*verilator no_inline_task*/
  integer kind;
  integer sp;
  kind = wl_kind(step);
  sp = tb_pkg::dev_get(c, r).sp;
  void'(pgw_ref_wl_start(kind == 0 ? wl_id(c, r) : wl_id(c, r) + 8, step, cfg_trials, cfg_coarse,
                         cfg_hyst, cfg_bound, wl_period(sp), wl_offset));
  // Keep the retries of set point 0's passed steps, which count in the same initialization
  if (wl_steps[c][r][kind] > 0 && wl_step_sp[c][r][kind] != sp) begin
    wl_prior_retries[c] = wl_prior_retries[c] + wl_steps[c][r][kind] - 1;
    wl_sp0_attempts[c][r][kind] = wl_steps[c][r][kind];
    wl_steps[c][r][kind] = 0;
  end
  wl_steps[c][r][kind] = wl_steps[c][r][kind] + 1;
  wl_step_sp[c][r][kind] = sp;
  wl_last_state[c][r][kind] = WL_RUNNING;
  wl_last_error[c][r][kind] = 0;
  $display("wl model: ch%0d rank%0d %0s attempt %0d at set point %0d starts at cycle %0d", c, r,
           wl_step_name(kind), wl_steps[c][r][kind], sp, cyc);
endtask

task automatic wl_model_end(input integer c, input integer r, input integer kind);
  /*verilator no_inline_task*/
  integer id;
  id = kind == 0 ? wl_id(c, r) : wl_id(c, r) + 8;
  wl_last_state[c][r][kind] = pgw_ref_wl_state(id);
  wl_last_error[c][r][kind] = pgw_ref_wl_error(id);
  $display("wl model: ch%0d rank%0d %0s ends %0s (error %0d) at cycle %0d", c, r,
           wl_step_name(kind), wl_last_state[c][r][kind] == WL_PASSED ? "passed" : "failed",
           wl_last_error[c][r][kind], cyc);
endtask

// Feed the device samples of write leveling
task automatic wl_feed_leveling();
  /*verilator no_inline_task*/
  tb_wl_pkg::wl_sample_t s;
  integer id;
  integer expected;
  integer answer;
  while (tb_wl_pkg::wl_samples.size() > 0) begin
    s  = tb_wl_pkg::wl_samples.pop_front();
    id = wl_id(s.ch, s.rank);
    if (s.y < 0) begin
      // An entry after a REFab goes on with the search, because a warm start leaves the mode
      // to refresh. A retry after a cleanup with a REFab in between is taken for such a leave.
      if (wl_last_state[s.ch][s.rank][0] == WL_RUNNING && wl_steps[s.ch][s.rank][0] > 0 &&
          wl_refs[s.ch][s.rank] != wl_entry_refs[s.ch][s.rank])
        $display("wl model: ch%0d rank%0d write leveling goes on after %0d REFab at cycle %0d",
                 s.ch, s.rank, wl_refs[s.ch][s.rank] - wl_entry_refs[s.ch][s.rank], cyc);
      else wl_model_start(s.ch, s.rank, PGW_STEP_WLVL);
      wl_entry_refs[s.ch][s.rank] = wl_refs[s.ch][s.rank];
      continue;
    end
    if (wl_last_state[s.ch][s.rank][0] != WL_RUNNING) begin
      wl_model_fail($sformatf(
                    "ch%0d rank%0d write leveling pulse of byte %0d at code %0d after the search ended",
                    s.ch, s.rank, s.y, s.code));
      continue;
    end
    expected = pgw_ref_wl_expect(id, s.y);
    answer = pgw_ref_wl_sample(id, s.y, s.code, s.level);
    if (wl_verbose)
      $display("wl sample: ch%0d rank%0d byte %0d code %0d level %0d clock %0d, model %0d answer %0d",
               s.ch, s.rank, s.y, s.code, s.level, s.cycle, expected, answer);
    if (answer < 0)
      wl_model_fail($sformatf(
                    "ch%0d rank%0d write leveling pulse of byte %0d at code %0d, model expects %0d",
                    s.ch, s.rank, s.y, s.code, expected));
    if (pgw_ref_wl_state(id) != WL_RUNNING) wl_model_end(s.ch, s.rank, 0);
  end
endtask

// Feed the gate samples of the read calibration bursts, two bytes a burst
task automatic wl_feed_gate();
  /*verilator no_inline_task*/
  tb_wl_pkg::gate_sample_t s0;
  tb_wl_pkg::gate_sample_t s1;
  integer id;
  integer e0;
  integer e1;
  integer answer;
  while (tb_wl_pkg::gate_samples.size() >= 2) begin
    s0 = tb_wl_pkg::gate_samples.pop_front();
    s1 = tb_wl_pkg::gate_samples.pop_front();
    if (!s0.is_cal || s0.y != 0 || s1.y != 1) continue;
    id = wl_id(s0.ch, s0.rank) + 8;

    // A burst after a failed or before any attempt, or at another set point, starts an attempt
    if (wl_last_state[s0.ch][s0.rank][1] == WL_PASSED &&
        wl_step_sp[s0.ch][s0.rank][1] == tb_pkg::dev_get(s0.ch, s0.rank).sp)
      continue;
    if (wl_last_state[s0.ch][s0.rank][1] != WL_RUNNING || wl_steps[s0.ch][s0.rank][1] == 0)
      wl_model_start(s0.ch, s0.rank, PGW_STEP_GATE);
    e0 = pgw_ref_wl_expect(id, 0);
    e1 = pgw_ref_wl_expect(id, 1);
    answer = pgw_ref_wl_burst(id, s0.position, s0.level, s1.position, s1.level);
    if (wl_verbose)
      $display("wl burst: ch%0d rank%0d positions %0d %0d levels %0d %0d clock %0d, model %0d %0d answer %0d",
               s0.ch, s0.rank, s0.position, s1.position, s0.level, s1.level, s0.cycle, e0, e1,
               answer);
    if (answer < 0)
      wl_model_fail($sformatf(
                    "ch%0d rank%0d gate burst at positions %0d and %0d, model expects %0d and %0d",
                    s0.ch, s0.rank, s0.position, s1.position, e0, e1));
    if (pgw_ref_wl_state(id) != WL_RUNNING) wl_model_end(s0.ch, s0.rank, 1);
  end
endtask

always @(negedge clk) begin : wl_model_feed
  if (wl_model_on) begin
    wl_feed_leveling();
    wl_feed_gate();
  end
end

// Arm the model and the sample records for one initialization
task automatic wl_model_arm(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer k;
  wl_sp = sp;
  wl_verbose = $test$plusargs("wl_verbose");
  wl_mismatch_prints = 0;
  wl_offset = table_entry(PGW_TBL_GATE_OFFSET) & 'h7F;
  for (c = 0; c < MAX_CH; c = c + 1) wl_prior_retries[c] = 0;
  for (c = 0; c < MAX_CH; c = c + 1)
  for (r = 0; r < MAX_RANK; r = r + 1)
  for (k = 0; k < 2; k = k + 1) begin
    wl_steps[c][r][k] = 0;
    wl_sp0_attempts[c][r][k] = 0;
    wl_last_state[c][r][k] = WL_RUNNING;
    wl_last_error[c][r][k] = 0;
    wl_step_sp[c][r][k] = sp;
  end
  tb_wl_pkg::wl_samples.delete();
  tb_wl_pkg::gate_samples.delete();
  tb_wl_pkg::record = 1'b1;
  wl_model_on = 1'b1;
endtask

// Configuration and starts

task automatic wl_config_values();
  /*verilator no_inline_task*/
  config_defaults();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 1;
  void'($value$plusargs("retry=%d", cfg_retry));
  void'($value$plusargs("trials=%d", cfg_trials));
  if (!$value$plusargs("thresh=%d", cfg_thresh)) cfg_thresh = cfg_trials - 1;
  void'($value$plusargs("coarse=%d", cfg_coarse));
  void'($value$plusargs("hyst=%d", cfg_hyst));
  void'($value$plusargs("bound=%d", cfg_bound));
endtask

task automatic wl_config(input [31:0] step_en);
  /*verilator no_inline_task*/
  write_config();
  reg_write(PGW_REG_STEP_EN, step_en);
  $display("wl config: set point %0d, STEP_EN 0x%03h, T_TAPS_PER_CK %0d, GATE_OFFSET %0d", cfg_sp,
           step_en, wl_period(cfg_sp), table_entry(PGW_TBL_GATE_OFFSET) & 'h7F);
endtask

// Reset, configure and start every channel cold, with the configuration values already chosen
task automatic wl_cold_start(input [31:0] step_en);
  /*verilator no_inline_task*/
  do_reset(8);
  record_power_on_vref();
  eyes_normal();
  wl_config(step_en);
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  select_sp(cfg_sp);
  set_table_valid();
  clear_monitor(1'b1);
  wl_model_arm(cfg_sp);
  request_init_all(cfg_sp);
endtask

// Draw the write DQS skews and the read DQS edges of every rank for a run
task automatic wl_draw(input integer run, input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer y;
  real skew_lo;
  real skew_hi;
  real edge_lo;
  real edge_hi;
  skew_lo = 0.0;
  skew_hi = 127.0;
  edge_lo = 8.0;
  edge_hi = 15.0 * real'(wl_period(sp));
  void'($value$plusargs("wl_skew_lo=%f", skew_lo));
  void'($value$plusargs("wl_skew_hi=%f", skew_hi));
  void'($value$plusargs("gate_edge_lo=%f", edge_lo));
  void'($value$plusargs("gate_edge_hi=%f", edge_hi));
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    tb_wl_pkg::wl_get(c, r).redraw(skew_lo, skew_hi, edge_lo, edge_hi);
    for (y = 0; y < PGW_BYTES; y = y + 1)
      $display("wl draw: run %0d ch%0d rank%0d byte %0d write DQS skew %0.1f (edge at code %0.1f), read DQS edge %0.1f",
               run, c, r, y, tb_wl_pkg::wl_get(c, r).wl_skew[y],
               tb_wl_pkg::wl_get(c, r).wl_true(sp, y), tb_pkg::dev_get(c, r).rdqs_edge(y));
  end
endtask

// Checks

// Compare the PHY codes and result slots of one rank with the model and count the accuracy
task automatic wl_check_rank(input integer c, input integer r, input integer sp,
                             input bit count_accuracy);
  /*verilator no_inline_task*/
  integer y;
  integer id;
  integer gid;
  integer p;
  integer found;
  real truth;
  reg [31:0] v;
  id  = wl_id(c, r);
  gid = id + 8;
  p   = wl_period(sp);
  for (y = 0; y < PGW_BYTES; y = y + 1) begin
    check_eq($sformatf("ch%0d rank%0d phy_wdqs_code byte %0d against the model", c, r, y),
             phy_wdqs(c, r, y), pgw_ref_wl_result(id, WL_RES_WDQS, y));
    check_eq($sformatf("ch%0d rank%0d phy_gate_code byte %0d against the model", c, r, y),
             wl_phy_gate(c, r, y), pgw_ref_wl_result(gid, WL_RES_GATE, y));
    check_eq($sformatf("ch%0d rank%0d phy_gate_coarse byte %0d against the model", c, r, y),
             wl_phy_coarse(c, r, y), pgw_ref_wl_result(gid, WL_RES_COARSE, y));
    check_eq($sformatf("ch%0d rank%0d phy_trk_code byte %0d against the model", c, r, y),
             wl_phy_sampler(c, r, y), pgw_ref_wl_result(gid, WL_RES_SAMPLER, y));
    reg_read(results_addr(c, r, sp, PGW_SLOT_WDQS + y), v);
    check_eq($sformatf("ch%0d rank%0d sp%0d slot %0d", c, r, sp, PGW_SLOT_WDQS + y), v,
             phy_wdqs(c, r, y));
    reg_read(results_addr(c, r, sp, PGW_SLOT_GATE + y), v);
    check_eq($sformatf("ch%0d rank%0d sp%0d slot %0d", c, r, sp, PGW_SLOT_GATE + y), v,
             wl_phy_gate(c, r, y));
    reg_read(results_addr(c, r, sp, PGW_SLOT_GATE_COARSE + y), v);
    check_eq($sformatf("ch%0d rank%0d sp%0d slot %0d", c, r, sp, PGW_SLOT_GATE_COARSE + y), v,
             wl_phy_coarse(c, r, y));
    reg_read(results_addr(c, r, sp, PGW_SLOT_TRK + y), v);
    check_eq($sformatf("ch%0d rank%0d sp%0d slot %0d", c, r, sp, PGW_SLOT_TRK + y), v,
             wl_phy_sampler(c, r, y));
    if (!count_accuracy) continue;

    // Judge the write DQS code against the nearest code at which DQS meets a CK rising edge
    truth = tb_wl_pkg::wl_get(c, r).wl_true(sp, y);
    found = phy_wdqs(c, r, y);
    truth = truth + real'(p) * $floor((real'(found) - truth) / real'(p) + 0.5);
    wl_eyes[0] = wl_eyes[0] + 1;
    if (real'(found) - truth > real'(WL_TOLERANCE) || truth - real'(found) > real'(WL_TOLERANCE))
    begin
      wl_misses[0] = wl_misses[0] + 1;
      $display("wl miss: ch%0d rank%0d byte %0d write DQS code %0d, true edge %0.2f", c, r, y,
               found, truth);
    end

    // Judge the gate's edge, the sampler's combined position, against the true read DQS edge
    truth = tb_pkg::dev_get(c, r).rdqs_edge(y);
    found = wl_phy_coarse(c, r, y) * p + wl_phy_sampler(c, r, y);
    wl_eyes[1] = wl_eyes[1] + 1;
    if (real'(found) - truth > real'(WL_TOLERANCE) || truth - real'(found) > real'(WL_TOLERANCE))
    begin
      wl_misses[1] = wl_misses[1] + 1;
      $display("wl miss: ch%0d rank%0d byte %0d gate edge %0d (coarse %0d, sampler %0d), true edge %0.2f",
               c, r, y, found, wl_phy_coarse(c, r, y), wl_phy_sampler(c, r, y), truth);
    end
    if (wl_phy_coarse(c, r, y) * p + wl_phy_gate(c, r, y) + wl_offset != found &&
        found >= wl_offset)
      fail($sformatf("ch%0d rank%0d byte %0d gate %0d taps before the sampler, expected %0d", c, r,
                     y, found - wl_phy_coarse(c, r, y) * p - wl_phy_gate(c, r, y), wl_offset));
  end
endtask

// Check that no device is left in write leveling or drives a feedback lane
task automatic wl_check_devices(input integer c);
  /*verilator no_inline_task*/
  integer r;
  integer f;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    for (f = 0; f < 2; f = f + 1)
      check_eq($sformatf("ch%0d rank%0d F_WRLEV of FSP copy %0d", c, r, f), tb_pkg::dev_get(
               c, r).field(f, tb_pkg::F_WRLEV), 0);
    check_eq($sformatf("ch%0d rank%0d device in write leveling", c, r), tb_wl_pkg::wl_get(
             c, r).leveling, 0);
  end
  for (f = 0; f < PGW_BYTES; f = f + 1)
    check_eq($sformatf("ch%0d write leveling feedback lane of byte %0d", c, f),
             phy_dq_sample[c*16+tb_wl_pkg::tbl_lane_wlfb(f)], 0);
endtask

// Wait until the model has taken every sample of the run
task automatic wl_model_drain();
  /*verilator no_inline_task*/
  repeat (4) @(negedge clk);
  wl_feed_leveling();
  wl_feed_gate();
endtask

// Check one channel after an initialization in which the model ran both steps
task automatic wl_check_trained_ch(input integer c, input integer sp, input bit count_accuracy);
  /*verilator no_inline_task*/
  integer r;
  integer k;
  integer fail_step;
  integer fail_err;
  integer attempts;
  integer retries;
  integer step_sp;
  bit held;
  bit held_sp0;
  reg [31:0] v;

  // A step that fails in set point 0's training of a cold start that names set point 1 leaves
  // the devices in reset, and the run ends with the reset held code before set point 1 runs
  held_sp0 = 1'b0;
  for (k = 0; k < 2; k = k + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  if (sp == 1 && wl_steps[c][r][k] > 0 && wl_step_sp[c][r][k] == 0 &&
      wl_last_state[c][r][k] == WL_FAILED)
    held_sp0 = 1'b1;
  step_sp = held_sp0 ? 0 : sp;

  // Find the step the model expects to fail, if any, the last attempt of each rank deciding
  fail_step = -1;
  fail_err  = 0;
  attempts  = 0;
  retries   = wl_prior_retries[c];
  for (k = 0; k < 2 && fail_step < 0; k = k + 1) begin
    for (r = 0; r < NUM_RANK && fail_step < 0; r = r + 1) begin
      attempts = wl_steps[c][r][k];
      if (wl_steps[c][r][k] > 0 && wl_step_sp[c][r][k] != step_sp)
        fail($sformatf("ch%0d rank%0d: the last %0s ran at set point %0d, expected %0d", c, r,
                       wl_step_name(k), wl_step_sp[c][r][k], step_sp));
      if (wl_steps[c][r][k] == 0) begin
        fail($sformatf("ch%0d rank%0d: the model saw no %0s", c, r, wl_step_name(k)));
      end else if (wl_last_state[c][r][k] == WL_FAILED) begin
        fail_step = k == 0 ? PGW_STEP_WLVL : PGW_STEP_GATE;
        fail_err  = wl_last_error[c][r][k];
      end else if (wl_last_state[c][r][k] != WL_PASSED) begin
        fail($sformatf("ch%0d rank%0d: the model's %0s did not end", c, r, wl_step_name(k)));
      end
      if (wl_last_state[c][r][k] == WL_PASSED) retries = retries + wl_steps[c][r][k] - 1;
      if (pgw_ref_wl_mismatches(k == 0 ? wl_id(c, r) : wl_id(c, r) + 8) > 0)
        $display("ch%0d rank%0d: %0d %0s probes differ from the model", c, r,
                 pgw_ref_wl_mismatches(k == 0 ? wl_id(c, r) : wl_id(c, r) + 8), wl_step_name(k));
    end
  end
  // Every caller checks the first cold start after reset, so set point 1 has no stored set and a
  // failure at its clock holds the devices in reset as well
  held = held_sp0 || (sp == 1 && fail_step >= 0);
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  if (fail_step < 0) begin
    if (v[10]) fail($sformatf("ch%0d failed (CH_STATE 0x%08h), the model passed both steps", c, v));
    check_eq($sformatf("ch%0d CH_STATE.RETRIES", c), (v >> 12) & 'hF, retries);
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS steps 2 and 3", c), (v >> 4) & 'hF,
             PGW_SST_OK | (PGW_SST_OK << 2));
    for (r = 0; r < NUM_RANK; r = r + 1) wl_check_rank(c, r, sp, count_accuracy);
  end else begin
    $display("ch%0d: the model expects %0s to fail with error %0d after %0d attempts%0s", c,
             wl_step_name(wl_kind(fail_step)), fail_err, attempts,
             held ? $sformatf(" at set point %0d, leaving the devices in reset", step_sp) : "");
    check_eq($sformatf("ch%0d CH_STATE failed", c), v[10], 1);
    check_eq($sformatf("ch%0d CH_STATE.ERR", c), (v >> 16) & 'hF,
             held ? PGW_ERR_RESET_HELD : fail_err);
    if (held) check_eq($sformatf("ch%0d phy_dfi_reset_n", c), phy_dfi_reset_n[c], 0);
    check_eq($sformatf("ch%0d CH_STATE.FAIL_STEP", c), (v >> 20) & 'hF, fail_step);
    check_eq($sformatf("ch%0d CH_STATE.RETRIES", c), (v >> 12) & 'hF, retries + attempts - 1);
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS of step %0d", c, fail_step), (v >> (2 * fail_step)) & 3,
             PGW_SST_FAILED);
    if (count_accuracy) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        for (k = 0; k < PGW_BYTES; k = k + 1) begin
          wl_eyes[0] = wl_eyes[0] + 1;
          wl_eyes[1] = wl_eyes[1] + 1;
          wl_misses[0] = wl_misses[0] + 1;
          wl_misses[1] = wl_misses[1] + 1;
          $display("wl miss: ch%0d rank%0d byte %0d not trained, the run failed", c, r, k);
        end
      end
    end
  end
  wl_check_devices(c);
endtask

// Print the accuracy and hold it to the target
task automatic wl_report_accuracy();
  /*verilator no_inline_task*/
  integer k;
  for (k = 0; k < 2; k = k + 1) begin
    $display("wl accuracy: %0s %0d of %0d eyes within %0d taps", k == 0 ? "write DQS" : "gate",
             wl_eyes[k] - wl_misses[k], wl_eyes[k], WL_TOLERANCE);
    if (wl_eyes[k] == 0) fail($sformatf("wl accuracy: no %0s eye was judged", k == 0 ?
                                        "write DQS" : "gate"));
    else if (100 * (wl_eyes[k] - wl_misses[k]) < WL_TARGET_PCT * wl_eyes[k])
      fail($sformatf("wl accuracy: %0s %0d of %0d eyes within %0d taps is below %0d%%",
                     k == 0 ? "write DQS" : "gate", wl_eyes[k] - wl_misses[k], wl_eyes[k],
                     WL_TOLERANCE, WL_TARGET_PCT));
  end
endtask

// Tests

// Train both steps on freshly drawn skews and edges, one cold start per run
task automatic test_wl_accuracy();
  /*verilator no_inline_task*/
  integer runs;
  integer run;
  integer c;
  reg [31:0] step_en;
  if (!$value$plusargs("runs=%d", runs)) runs = 2;
  step_en = $test$plusargs("cbt") ? WL_STEP_EN_CBT : WL_STEP_EN;
  wl_eyes[0] = 0;
  wl_eyes[1] = 0;
  wl_misses[0] = 0;
  wl_misses[1] = 0;
  for (run = 0; run < runs; run = run + 1) begin
    wl_config_values();
    $display("wl_accuracy: run %0d of %0d at set point %0d", run + 1, runs, cfg_sp);
    wl_draw(run, cfg_sp);
    wl_cold_start(step_en);
    wait_inits();
    wl_model_drain();
    print_times();
    for (c = 0; c < NUM_CH; c = c + 1) wl_check_trained_ch(c, cfg_sp, 1'b1);
  end
  wl_model_on = 1'b0;
  wl_report_accuracy();
endtask

// Retries of the passed steps that the model saw in the current initialization, at either set
// point
function automatic integer wl_passed_retries(input integer c);
  integer r;
  integer k;
  integer n;
  n = wl_prior_retries[c];
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (k = 0; k < 2; k = k + 1)
  if (wl_steps[c][r][k] > 0 && wl_last_state[c][r][k] == WL_PASSED)
    n = n + wl_steps[c][r][k] - 1;
  return n;
endfunction

// Check a channel whose run ended failed in a write leveling or read gate step at set point
// fail_sp. When set point 0's step fails in a cold start that names set point 1, the devices
// are left in reset and the run ends with the reset held code. When set point 1's own step
// fails after the operating switch, set point 0 stays trained and the devices run.
task automatic wl_check_failed_ch(input integer c, input integer step, input integer err,
                                  input integer retries, input bit aborted,
                                  input integer fail_sp);
  /*verilator no_inline_task*/
  reg [31:0] v;
  reg [31:0] irq_status;
  integer r;
  integer code;
  bit held;
  // A run that names set point 1 has no stored set point 1 here, so it fails into a reset hold
  // at either clock
  held = cfg_sp == 1;
  code = held ? PGW_ERR_RESET_HELD : err;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
           PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 1, aborted, retries, code, step,
           cfg_sp == 1 && fail_sp == 1, cfg_sp));
  check_eq($sformatf("ch%0d phy_dfi_reset_n", c), phy_dfi_reset_n[c], !held);
  reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
  check_eq($sformatf("ch%0d CH_STEP_STATUS of step %0d", c, step), (v >> (2 * step)) & 3,
           PGW_SST_FAILED);
  check_eq($sformatf("ch%0d CH_STEP_STATUS of step 0", c), v & 3, PGW_SST_OK);
  if (step == PGW_STEP_GATE)
    check_eq($sformatf("ch%0d CH_STEP_STATUS of step 2", c), (v >> 4) & 3, PGW_SST_OK);
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  if (!irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit clear", c));
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    reg_read(results_addr(c, r, cfg_sp, PGW_SLOT_VALID), v);
    check_eq($sformatf("ch%0d rank%0d sp%0d results slot 63", c, r, cfg_sp), v, 0);
  end
  wl_check_devices(c);
  check_phy_codes(c);
endtask

// Abort every channel in write leveling (+step=2) or read gate training (+step=3) of rank 0,
// in the step that runs at the set point +abort_sp names (0 when not given)
task automatic test_wl_abort();
  /*verilator no_inline_task*/
  integer step;
  integer c;
  integer n;
  integer abort_sp;
  integer target[MAX_CH];
  integer base[MAX_CH];
  integer count;
  integer retries;
  reg [NUM_CH-1:0] aborted;
  reg hit;
  if (!$value$plusargs("step=%d", step)) step = PGW_STEP_WLVL;
  if (!$value$plusargs("abort_sp=%d", abort_sp)) abort_sp = 0;
  wl_config_values();
  wl_draw(0, cfg_sp);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    target[c] = step == PGW_STEP_WLVL ? $urandom_range(4, 60) : $urandom_range(2, 80);
    base[c] = -1;
  end
  wl_cold_start(WL_STEP_EN);
  n = 0;
  aborted = '0;
  while (aborted != {NUM_CH{1'b1}} && n < 2000000) begin
    @(negedge clk);
    n = n + 1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (aborted[c]) continue;

      // Count pulses or bursts from the first clock of the step at the chosen set point
      count = step == PGW_STEP_WLVL ? tb_wl_pkg::wl_get(c, 0).wl_pulses :
          tb_wl_pkg::wl_get(c, 0).gate_bursts;
      if (base[c] < 0 && clk_sp_cur === 1'(abort_sp) &&
          (step != PGW_STEP_WLVL || tb_wl_pkg::wl_get(c, 0).leveling))
        base[c] = count;
      hit = base[c] >= 0 && count - base[c] >= target[c] &&
          (step != PGW_STEP_WLVL || tb_wl_pkg::wl_get(c, 0).leveling);
      if (hit) begin
        $display("wl_abort: abort ch%0d in %0s after %0d pulses and %0d bursts of rank 0 at cycle %0d, clock at set point %0d",
                 c, wl_step_name(wl_kind(step)), tb_wl_pkg::wl_get(c, 0).wl_pulses,
                 tb_wl_pkg::wl_get(c, 0).gate_bursts, cyc, clk_sp_cur);
        check_eq($sformatf("ch%0d clock set point at the abort", c), clk_sp_cur, abort_sp);
        reg_write(PGW_REG_ABORT, 32'(1 << c));
        aborted[c] = 1'b1;
      end
    end
  end
  if (aborted != {NUM_CH{1'b1}}) fail($sformatf("wl_abort: targets not reached, aborted %b", aborted));
  wait_inits();
  wl_model_drain();
  wl_model_on = 1'b0;
  expect_defaults();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    retries = abort_sp == 1 ? wl_passed_retries(c) : 0;
    wl_check_failed_ch(c, step, PGW_ERR_ABORTED, retries, 1'b1, abort_sp);

    // Count set point 0's entries too when the abort hits set point 1
    count = 1;
    if (abort_sp == 1)
      count = wl_sp0_attempts[c][0][0] + (step == PGW_STEP_WLVL ? 1 : wl_steps[c][0][0]);
    check_eq($sformatf("ch%0d rank0 leveling entries", c), tb_wl_pkg::wl_get(c, 0).wl_entries,
             count);
  end
endtask

// Let the watchdog of write leveling (+step=2) or read gate training (+step=3) expire mid-search,
// and with +cleanup_wdog=N let the cleanup run out of its bound too, which resets the devices
task automatic test_wl_watchdog();
  /*verilator no_inline_task*/
  integer step;
  integer c;
  integer bound;
  integer err;
  integer retries;
  wl_config_values();
  if (!$value$plusargs("step=%d", step)) step = PGW_STEP_WLVL;
  if (!$value$plusargs("wdog=%d", bound)) bound = step == PGW_STEP_WLVL ? 700 : 400;
  cfg_wdog[step] = bound;
  err = PGW_ERR_WATCHDOG;
  retries = cfg_retry;
  if ($value$plusargs("cleanup_wdog=%d", cfg_wdog[PGW_STEP_CLEANUP])) begin
    err = PGW_ERR_CLEANUP_TIMEOUT;
    retries = 0;
  end
  $display("wl_watchdog: WDOG[%0d] %0d clocks, WDOG[9] %0d clocks, %0d retries", step, bound,
           cfg_wdog[PGW_STEP_CLEANUP], cfg_retry);
  wl_draw(0, cfg_sp);
  wl_cold_start(WL_STEP_EN);
  wait_inits();
  wl_model_on = 1'b0;
  expect_defaults();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    wl_check_failed_ch(c, step, err, retries, 1'b0, 0);
    if (step == PGW_STEP_WLVL)
      check_eq($sformatf("ch%0d rank0 leveling entries", c), tb_wl_pkg::wl_get(c, 0).wl_entries,
               retries + 1);
  end
endtask

// Train with the model judging every outcome: no feedback (+wl_mute), a gate out of reach
task automatic test_wl_model();
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] v;
  wl_config_values();
  wl_draw(0, cfg_sp);
  wl_cold_start(WL_STEP_EN);
  wait_inits();
  wl_model_drain();
  wl_model_on = 1'b0;
  expect_defaults();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    wl_check_trained_ch(c, cfg_sp, 1'b0);
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    if (v[10]) check_phy_codes(c);
  end
endtask

// Store both set points, then restore each and compare the codes with the stored slots
task automatic test_wl_restore();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer y;
  integer sp;
  integer entries[MAX_CH][MAX_RANK];
  integer bursts[MAX_CH][MAX_RANK];
  reg [31:0] v;
  wl_config_values();
  cfg_sp = 1;
  wl_draw(0, 1);
  $display("wl_restore: train set point 1");
  wl_cold_start(WL_STEP_EN);
  wait_inits();
  wl_model_drain();
  for (c = 0; c < NUM_CH; c = c + 1) wl_check_trained_ch(c, 1, 1'b0);
  save_results(1);
  $display("wl_restore: train set point 0");
  clear_irq();

  // Ask for training, because a cold start may have stored the boot set point on its way
  reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_RETRAIN)));
  select_sp(0);
  wl_model_arm(0);
  request_init_all(0);
  wait_inits();
  wl_model_drain();
  for (c = 0; c < NUM_CH; c = c + 1) wl_check_trained_ch(c, 0, 1'b0);
  save_results(0);
  wl_model_on = 1'b0;
  for (sp = 1; sp >= 0; sp = sp - 1) begin
    $display("wl_restore: restore set point %0d", sp);
    for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      entries[c][r] = tb_wl_pkg::wl_get(c, r).wl_entries;
      bursts[c][r]  = tb_dq_pkg::dq_get(c, r).rdcal_count;
    end
    clear_irq();
    select_sp(sp);
    request_init_all(sp);
    wait_inits();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
      check_eq($sformatf("ch%0d CH_STEP_STATUS steps 2 and 3 after the restore", c), (v >> 4) & 'hF,
               PGW_SST_NOT_RUN | (PGW_SST_NOT_RUN << 2));
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        check_eq($sformatf("ch%0d rank%0d leveling entries during the restore", c, r),
                 tb_wl_pkg::wl_get(c, r).wl_entries - entries[c][r], 0);
        // A warm restore may read MR4 for refresh, so count the calibration bursts alone
        check_eq($sformatf("ch%0d rank%0d read calibration bursts during the restore", c, r),
                 tb_dq_pkg::dq_get(c, r).rdcal_count - bursts[c][r], 0);
        for (y = 0; y < PGW_BYTES; y = y + 1) begin
          check_eq($sformatf("ch%0d rank%0d sp%0d restored write DQS byte %0d", c, r, sp, y),
                   phy_wdqs(c, r, y), saved_set[c][r][sp][PGW_SLOT_WDQS+y]);
          check_eq($sformatf("ch%0d rank%0d sp%0d restored gate byte %0d", c, r, sp, y),
                   wl_phy_gate(c, r, y), saved_set[c][r][sp][PGW_SLOT_GATE+y]);
          check_eq($sformatf("ch%0d rank%0d sp%0d restored gate coarse byte %0d", c, r, sp, y),
                   wl_phy_coarse(c, r, y), saved_set[c][r][sp][PGW_SLOT_GATE_COARSE+y]);
          check_eq($sformatf("ch%0d rank%0d sp%0d restored sampler byte %0d", c, r, sp, y),
                   wl_phy_sampler(c, r, y), saved_set[c][r][sp][PGW_SLOT_TRK+y]);
        end
      end
      wl_check_devices(c);
    end
    check_results_saved(0, "after the restore");
    check_results_saved(1, "after the restore");
  end
endtask

task automatic run_wl_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "wl_accuracy": test_wl_accuracy();
    "wl_abort": test_wl_abort();
    "wl_watchdog": test_wl_watchdog();
    "wl_model": test_wl_model();
    "wl_restore": test_wl_restore();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
