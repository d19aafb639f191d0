// Tracking and update window tests

import "DPI-C" function int pgw_ref_trk_config(
  input int ch,
  input int ranks,
  input int bursts,
  input int gain,
  input int step_limit,
  input int taps_per_ck,
  input int mr4_low,
  input int mr4_high
);
import "DPI-C" function int pgw_ref_trk_fields(
  input int lsb_low,
  input int width_low,
  input int lsb_high,
  input int width_high,
  input int lsb_temp,
  input int width_temp
);
import "DPI-C" function int pgw_ref_trk_set_code(
  input int ch,
  input int rank,
  input int kind,
  input int index,
  input int value
);
import "DPI-C" function int pgw_ref_trk_code(
  input int ch,
  input int rank,
  input int kind,
  input int index
);
import "DPI-C" function int pgw_ref_trk_set_baseline(
  input int ch,
  input int rank,
  input int count
);
import "DPI-C" function int pgw_ref_trk_count_read(
  input int ch,
  input int rank,
  input int high,
  input int data
);
import "DPI-C" function int pgw_ref_trk_temp_read(
  input int ch,
  input int data
);
import "DPI-C" function int pgw_ref_trk_sample(
  input int ch,
  input int rank,
  input int levels
);
import "DPI-C" function int pgw_ref_trk_window(
  input int ch,
  input int full
);
import "DPI-C" function int pgw_ref_trk_result(
  input int ch,
  input int rank,
  input int what,
  input int index
);
import "DPI-C" function int pgw_ref_trk_offset(
  input int count,
  input int baseline,
  input int gain
);

// Reference model code kinds and results
localparam integer REF_WDQ = 0;
localparam integer REF_GATE = 1;
localparam integer REF_COARSE = 2;
localparam integer REF_SAMPLER = 3;
localparam integer REF_TRAINED = 4;
localparam integer REF_OFFSET = 0;
localparam integer REF_SAT = 1;
localparam integer REF_REM_DUE = 2;
localparam integer REF_RETRAIN = 4;

// Controller commands right before an acknowledge
localparam integer PRE_NONE = 0;
localparam integer PRE_REFAB = 1;
localparam integer PRE_WRITE = 2;
localparam integer PRE_READ = 3;
localparam integer ACK_NEVER = 16'hFFFF;

// Targets and defaults of the tracking tests
localparam integer RESIDUAL_TARGET = 2;
localparam real DRIFT_MAX = 1.0 / 16.0;
localparam integer TRK_GAIN_MODEL = 16'hFFF0;
localparam real OSC_PER_TAP = 16.0;
localparam integer CH_TRK_RETRAIN_BIT = 9;
localparam integer CH_TRK_SAT_BIT = 10;
localparam integer CH_TRK_TRACKED_BIT = 8;
localparam integer CH_TRK_BOUND_BIT = 11;

// Tracking configuration of a test
integer trk_bursts;
integer trk_bound;
integer trk_dist;
integer trk_gain;
integer trk_step_limit;
integer trk_mr4_low;
integer trk_mr4_high;
integer trk_backoff;
integer trk_verbose = 0;
bit trk_two_sp_eyes = 1'b0;

// Checks that are on, per channel
reg [MAX_CH-1:0] trk_residual_on = '0;
reg [MAX_CH-1:0] trk_model_on = '0;
reg [MAX_CH-1:0] trk_model_ready = '0;
reg [MAX_CH-1:0] trk_abandoned = '0;
reg [MAX_CH-1:0] trk_expect_retrain = '0;
reg [MAX_CH-1:0] trk_expect_sat = '0;
reg [MAX_CH-1:0] trk_expect_bound = '0;
reg [MAX_CH-1:0] trk_gate_check_on = '0;
integer trk_gate_misses = 0;
integer trk_init_kind[MAX_CH];

// Results kept per channel
integer trk_windows_full[MAX_CH];
integer trk_windows_rem[MAX_CH];
integer trk_windows_nofit[MAX_CH];
integer trk_model_errors;
integer trk_residual_errors;
real trk_read_max[MAX_CH][MAX_RANK];
real trk_write_max[MAX_CH][MAX_RANK];
integer trk_trained[MAX_CH][2][MAX_RANK][PGW_LANES];
integer trk_baseline[MAX_CH][2][MAX_RANK];
integer trk_has_baseline[MAX_CH][2];
tb_pkg::trk_event_t trk_pending[MAX_CH][$];

localparam integer INIT_TRAIN = 0;
localparam integer INIT_RESTORE = 1;

initial begin : trk_init
  integer c;
  integer r;
  integer s;
  trk_model_errors = 0;
  trk_residual_errors = 0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    trk_windows_full[c] = 0;
    trk_windows_rem[c] = 0;
    trk_windows_nofit[c] = 0;
    trk_init_kind[c] = INIT_TRAIN;
    for (s = 0; s < 2; s = s + 1) trk_has_baseline[c][s] = 0;
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      trk_read_max[c][r]  = 0.0;
      trk_write_max[c][r] = 0.0;
    end
  end
end

// Codes at the PHY

function automatic integer phy_wdq(input integer c, input integer r, input integer l);
  return integer'(phy_wdq_code[((c*NUM_RANK+r)*PGW_LANES+l)*PGW_TAP_W+:PGW_TAP_W]);
endfunction

function automatic integer phy_gate(input integer c, input integer r, input integer y);
  return integer'(phy_gate_code[((c*NUM_RANK+r)*PGW_BYTES+y)*PGW_TAP_W+:PGW_TAP_W]);
endfunction

function automatic integer phy_coarse(input integer c, input integer r, input integer y);
  return integer'(phy_gate_coarse[((c*NUM_RANK+r)*PGW_BYTES+y)*PGW_COARSE_W+:PGW_COARSE_W]);
endfunction

function automatic integer phy_sampler(input integer c, input integer r, input integer y);
  return integer'(phy_trk_code[((c*NUM_RANK+r)*PGW_BYTES+y)*PGW_TAP_W+:PGW_TAP_W]);
endfunction

function automatic integer taps_per_ck(input integer sp);
  return timing(sp, PGW_T_TAPS_PER_CK);
endfunction

// Combined position of a rank's tracking sampler
function automatic integer sampler_position(input integer c, input integer r, input integer y);
  return phy_coarse(c, r, y) * taps_per_ck(mc_dfi_frequency[c]) + phy_sampler(c, r, y);
endfunction

// Field of an MR value by a descriptor entry
function automatic integer field_lsb(input integer entry);
  return (table_entry(entry) >> 8) & 7;
endfunction

function automatic integer field_width(input integer entry);
  return ((table_entry(entry) >> 12) & 7) + 1;
endfunction

function automatic integer field_of(input integer entry, input integer data);
  return (data >> field_lsb(entry)) & ((1 << field_width(entry)) - 1);
endfunction

// TRK_GAIN as a signed number
function automatic integer gain_signed();
  return (trk_gain & 'h8000) ? (trk_gain & 'hFFFF) - 'h10000 : (trk_gain & 'hFFFF);
endfunction

// Model requests

task automatic trk_cmd(input integer c, input integer r, input integer index, input integer kind,
                       input real value);
  /*verilator no_inline_task*/
  trk_cmd_t t;
  t.ch = c;
  t.rank = r;
  t.index = index;
  t.kind = kind;
  t.value = value;
  trk_cmds.push_back(t);
endtask

task automatic trk_apply();
  /*verilator no_inline_task*/
  ->trk_setup_ev;
  #(0.01);
  trk_cmds.delete();
endtask

task automatic trk_query();
  /*verilator no_inline_task*/
  ->trk_query_ev;
  #(0.01);
endtask

// Set one drift rate on both bytes of every rank of a channel
task automatic drift_channel(input integer c, input real rate);
  /*verilator no_inline_task*/
  integer r;
  integer y;
  for (r = 0; r < NUM_RANK; r = r + 1)
    for (y = 0; y < PGW_BYTES; y = y + 1) trk_cmd(c, r, y, TRK_CMD_RATE, rate);
  trk_apply();
endtask

// Step the drift of both bytes of every rank of a channel
task automatic step_channel(input integer c, input real taps);
  /*verilator no_inline_task*/
  integer r;
  integer y;
  for (r = 0; r < NUM_RANK; r = r + 1)
    for (y = 0; y < PGW_BYTES; y = y + 1) trk_cmd(c, r, y, TRK_CMD_STEP, taps);
  trk_apply();
endtask

task automatic set_ref_rate_all(input integer c, input integer value);
  /*verilator no_inline_task*/
  integer r;
  for (r = 0; r < NUM_RANK; r = r + 1) trk_cmd(c, r, 0, TRK_CMD_REF_RATE, real'(value));
  trk_apply();
endtask

// Configuration

task automatic trk_config_defaults();
  /*verilator no_inline_task*/
  integer rows;
  trk_bursts = PGW_RST_TRK_CTRL[5:4];
  trk_bound = PGW_RST_TRK_CTRL[15:8];
  trk_dist = PGW_RST_TRK_CTRL[23:16];
  trk_gain = TRK_GAIN_MODEL;
  trk_step_limit = PGW_RST_STEP_LIMIT[3:0];
  trk_mr4_low = PGW_RST_TRK_MR4[7:0];
  trk_mr4_high = PGW_RST_TRK_MR4[15:8];
  trk_backoff = PGW_RST_UPD_CFG[15:0];
  void'($value$plusargs("trk_bound=%d", trk_bound));
  void'($value$plusargs("step_limit=%d", trk_step_limit));
  void'($value$plusargs("trk_bursts=%d", trk_bursts));

  // Sweep fewer VREF(CA) rows in a shortened CI row
  if ($value$plusargs("trk_rows=%d", rows)) cfg_row_last = cfg_row_first + rows - 1;
endtask

task automatic trk_write_config();
  /*verilator no_inline_task*/
  reg [31:0] steps;

  // Train device initialization and the baseline only, unless +trk_cbt asks for
  // command bus training too, so that drift during a long CBT does not move the
  // edges before the baseline. +trk_default_steps adds command bus training
  // through a read-back of the register, and +trk_full keeps the reset value.
  if ($test$plusargs("trk_full")) begin
    // Keep STEP_EN at its reset value, which must run every step with write DQ training
    reg_read(PGW_REG_STEP_EN, steps);
    check_eq("STEP_EN after reset, every step on", steps, 32'h1FF);
    $display("tracking config: the full sequence, STEP_EN 0x%03h", steps);
  end else if ($test$plusargs("trk_gate_steps")) begin
    reg_write(PGW_REG_STEP_EN, 32'h109);
    reg_read(PGW_REG_STEP_EN, steps);
    check_eq("STEP_EN after writing 0x109", steps, 32'h109 & 32'(PGW_STEPS_BUILT));
    $display("tracking config: read gate training steps, STEP_EN 0x%03h", steps);
  end else if ($test$plusargs("trk_default_steps")) begin
    reg_write(PGW_REG_STEP_EN, 32'h103);
    reg_read(PGW_REG_STEP_EN, steps);
    check_eq("STEP_EN after writing 0x103", steps, 32'h103 & 32'(PGW_STEPS_BUILT));
    $display("tracking config: command bus training steps, STEP_EN 0x%03h", steps);
  end else begin
    reg_write(PGW_REG_STEP_EN, $test$plusargs("trk_cbt") ? 32'h103 : 32'h101);
  end
  reg_write(PGW_REG_TRK_CTRL, 32'(1 | (trk_bursts << 4) | (trk_bound << 8) | (trk_dist << 16)));
  reg_write(PGW_REG_TRK_GAIN, 32'(trk_gain & 'hFFFF));
  reg_write(PGW_REG_STEP_LIMIT, 32'(trk_step_limit));
  reg_write(PGW_REG_TRK_MR4, 32'(trk_mr4_low | (trk_mr4_high << 8)));
  reg_write(PGW_REG_UPD_CFG, 32'(trk_backoff));
  $display(
      "tracking config: bursts %0d, bound %0d, distance %0d, gain 0x%04h, step limit %0d, MR4 %0d to %0d, back-off %0d",
      trk_bursts, trk_bound, trk_dist, trk_gain & 'hFFFF, trk_step_limit, trk_mr4_low,
      trk_mr4_high, trk_backoff);
endtask

// Start every channel cold with tracking configured
task automatic trk_cold_start(input integer sp);
  /*verilator no_inline_task*/
  trk_cold_start_begin(sp);
  wait_inits();
endtask

// Configure, then ask every channel for a cold start without waiting for it
task automatic trk_cold_start_begin(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  do_reset(8);
  record_power_on_vref();
  cfg_sp = sp;

  // Keep the codes trained at one set point inside the CA eyes of the other
  if (trk_two_sp_eyes) eyes_two_sp();
  else eyes_normal();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) trk_cmd(c, r, 0, TRK_CMD_OSC_SLOPE, OSC_PER_TAP);
    trk_init_kind[c] = INIT_TRAIN;
  end
  trk_apply();
  // Allow the full sequence, about 1.5 million clocks in the large build
  cfg_keep_step_en = $test$plusargs("trk_full");
  if (cfg_keep_step_en) mc_init_timeout = 32'd3000000;
  write_config();
  cfg_keep_step_en = 1'b0;
  load_table();
  trk_write_config();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  clear_monitor(1'b1);
  tb_pkg::trk_events.delete();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    trk_pending[c].delete();
    trk_windows_full[c]  = 0;
    trk_windows_rem[c]   = 0;
    trk_windows_nofit[c] = 0;
  end
  trk_abandoned = '0;
  trk_expect_sat = '0;
  trk_model_on  = '1;
  request_init_all(sp);
endtask

// Start one initialization of every channel and wait for it
task automatic trk_init_all(input integer sp, input integer kind);
  /*verilator no_inline_task*/
  trk_init_all_begin(sp, kind);
  wait_inits();
endtask

// Start one initialization of every channel and return once every channel accepted it
task automatic trk_init_all_begin(input integer sp, input integer kind);
  /*verilator no_inline_task*/
  integer c;
  integer n;
  reg [NUM_CH-1:0] moved;
  for (c = 0; c < NUM_CH; c = c + 1) trk_init_kind[c] = kind;

  // Clear the sticky saturation with the initialization
  trk_expect_sat = '0;
  request_init_all(sp);

  // Move each channel's models to the set point once it has accepted, before any command
  n = 0;
  moved = '0;
  while (moved != {NUM_CH{1'b1}} && n < 20000) begin
    @(negedge clk);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!moved[c] && mc_dfi_init_complete[c] === 1'b0) begin
        trk_cmd(c, 0, 0, TRK_CMD_SP, real'(sp));
        moved[c] = 1'b1;
      end
    end
    trk_apply();
    n = n + 1;
  end
  if (moved != {NUM_CH{1'b1}}) fail("init_complete did not fall on every channel");
  q_phy_sp = sp;
  cfg_sp   = sp;
endtask

// Event stream

// Move the models' tracking events into per-channel queues
function automatic void trk_drain_events();
  while (tb_pkg::trk_events.size() > 0) begin
    tb_pkg::trk_event_t e;
    e = tb_pkg::trk_events.pop_front();
    if (e.ch >= 0 && e.ch < NUM_CH) trk_pending[e.ch].push_back(e);
  end
endfunction

function automatic void trk_model_fail(input string what);
  $display("ERROR %0s (cycle %0d, %0t)", what, cyc, $time);
  trk_model_errors = trk_model_errors + 1;
endfunction

// Configure the reference model of a channel for its set point
function automatic void trk_model_config(input integer c);
  integer sp;
  sp = mc_dfi_frequency[c];
  void'(pgw_ref_trk_fields(
      field_lsb(
          PGW_TBL_FIELD + tb_pkg::F_OSC_LSB
      ),
      field_width(
          PGW_TBL_FIELD + tb_pkg::F_OSC_LSB
      ),
      field_lsb(
          PGW_TBL_FIELD + tb_pkg::F_OSC_MSB
      ),
      field_width(
          PGW_TBL_FIELD + tb_pkg::F_OSC_MSB
      ),
      field_lsb(
          'hA4
      ),
      field_width(
          'hA4)
  ));
  void'(pgw_ref_trk_config(
      c, NUM_RANK, trk_bursts, trk_gain, trk_step_limit, taps_per_ck(sp), trk_mr4_low, trk_mr4_high
  ));
endfunction

// Load the reference model from the PHY codes, with the trained codes and baselines of the set point
function automatic void trk_model_load(input integer c);
  integer sp;
  integer r;
  integer y;
  integer l;
  sp = mc_dfi_frequency[c];
  trk_model_config(c);
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    for (l = 0; l < PGW_LANES; l = l + 1) begin
      void'(pgw_ref_trk_set_code(c, r, REF_WDQ, l, phy_wdq(c, r, l)));
      void'(pgw_ref_trk_set_code(c, r, REF_TRAINED, l, trk_trained[c][sp][r][l]));
    end
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      void'(pgw_ref_trk_set_code(c, r, REF_GATE, y, phy_gate(c, r, y)));
      void'(pgw_ref_trk_set_code(c, r, REF_COARSE, y, phy_coarse(c, r, y)));
      void'(pgw_ref_trk_set_code(c, r, REF_SAMPLER, y, phy_sampler(c, r, y)));
    end
    void'(pgw_ref_trk_set_baseline(c, r, trk_baseline[c][sp][r]));
  end
endfunction

// Take the count of each rank from an event list, the last pair of reads winning
function automatic void trk_counts(input integer c, output integer count[MAX_RANK],
                                   output integer seen[MAX_RANK]);
  integer r;
  integer i;
  integer low [MAX_RANK];
  integer high[MAX_RANK];
  for (r = 0; r < MAX_RANK; r = r + 1) begin
    low[r]  = 0;
    high[r] = 0;
    seen[r] = 0;
  end
  for (i = 0; i < trk_pending[c].size(); i = i + 1) begin
    if (trk_pending[c][i].kind == tb_pkg::EV_OSC_LSB) begin
      low[trk_pending[c][i].rank] =
          field_of(PGW_TBL_FIELD + tb_pkg::F_OSC_LSB, trk_pending[c][i].value);
      seen[trk_pending[c][i].rank] = seen[trk_pending[c][i].rank] | 1;
    end
    if (trk_pending[c][i].kind == tb_pkg::EV_OSC_MSB) begin
      high[trk_pending[c][i].rank] =
          field_of(PGW_TBL_FIELD + tb_pkg::F_OSC_MSB, trk_pending[c][i].value);
      seen[trk_pending[c][i].rank] = seen[trk_pending[c][i].rank] | 2;
    end
  end
  for (r = 0; r < MAX_RANK; r = r + 1) count[r] = 256 * high[r] + low[r];
endfunction

// At init_complete, record the baseline of a training or check the re-acquired write codes
function automatic void trk_init_done(input integer c);
  integer sp;
  integer r;
  integer l;
  integer count[MAX_RANK];
  integer seen[MAX_RANK];
  integer offset;
  integer expected;
  integer bad;
  sp = mc_dfi_frequency[c];
  trk_drain_events();
  trk_counts(c, count, seen);
  bad = 0;
  if (trk_init_kind[c] == INIT_TRAIN) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (seen[r] != 3)
        trk_model_fail($sformatf("ch%0d rank%0d: no baseline count read in the training", c, r));
      trk_baseline[c][sp][r] = count[r];
      for (l = 0; l < PGW_LANES; l = l + 1) trk_trained[c][sp][r][l] = phy_wdq(c, r, l);
    end
    trk_has_baseline[c][sp] = 1;

    // Centre the write DQ eyes on the trained codes, which stands in for write DQ training.
    // The device model has one write eye for both set points, so only the first set point
    // trained moves it.
    if (!trk_has_baseline[c][1-sp]) trk_recentre[c] = 1'b1;
    $display("trk: ch%0d set point %0d trained, baselines %0d %0d", c, sp, count[0],
             (NUM_RANK > 1) ? count[1] : 0);
  end else if (trk_has_baseline[c][sp]) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (seen[r] != 3) begin
        trk_model_fail($sformatf("ch%0d rank%0d: no oscillator count read in the re-acquire", c, r
                       ));
        continue;
      end
      offset = pgw_ref_trk_offset(count[r], trk_baseline[c][sp][r], gain_signed());
      if (offset < -128) offset = -128;
      if (offset > 127) offset = 127;
      for (l = 0; l < PGW_LANES; l = l + 1) begin
        expected = trk_trained[c][sp][r][l] + offset;
        if (expected < 0) expected = 0;
        if (expected > 127) expected = 127;
        if (phy_wdq(c, r, l) != expected && bad < 4) begin
          trk_model_fail($sformatf(
                         "ch%0d rank%0d lane %0d after the re-acquire: write code %0d, expected %0d (trained %0d, offset %0d from count %0d, baseline %0d)",
                         c,
                         r,
                         l,
                         phy_wdq(
                             c, r, l
                         ),
                         expected,
                         trk_trained[c][sp][r][l],
                         offset,
                         count[r],
                         trk_baseline[c][sp][r]
                         ));
          bad = bad + 1;
        end
      end
      $display("trk: ch%0d rank%0d re-acquired, count %0d, offset %0d", c, r, count[r], offset);
    end
  end
  trk_pending[c].delete();
  if (trk_has_baseline[c][sp]) begin
    trk_model_load(c);
    trk_model_ready[c] = 1'b1;
  end else begin
    trk_model_ready[c] = 1'b0;
  end
endfunction

// At init_complete, judge each gate and tracking sampler against the device model's read DQS edge
function automatic void trk_check_gate(input integer c);
  integer r;
  integer y;
  integer p;
  integer offset;
  real edge_at;
  real sampler_err;
  real gate_err;
  p = taps_per_ck(mc_dfi_frequency[c]);
  offset = table_entry(PGW_TBL_GATE_OFFSET) & 'h7F;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      edge_at = tb_pkg::dev_get(c, r).rdqs_edge(y);
      sampler_err = real'(sampler_position(c, r, y)) - edge_at;
      gate_err = real'(phy_coarse(c, r, y) * p + phy_gate(c, r, y) + offset) - edge_at;
      $display("trk: ch%0d rank%0d byte %0d at init_complete: sampler %0d, gate %0d + offset %0d, read DQS edge %0.2f",
               c, r, y, sampler_position(c, r, y), phy_coarse(c, r, y) * p + phy_gate(c, r, y),
               offset, edge_at);
      if (sampler_err > real'(RESIDUAL_TARGET) || -sampler_err > real'(RESIDUAL_TARGET) ||
          gate_err > real'(RESIDUAL_TARGET) || -gate_err > real'(RESIDUAL_TARGET)) begin
        trk_model_fail($sformatf(
                       "ch%0d rank%0d byte %0d at init_complete: sampler %0.2f and gate %0.2f taps off the read DQS edge",
                       c, r, y, sampler_err, gate_err));
        trk_gate_misses = trk_gate_misses + 1;
      end
    end
  end
endfunction

// Compare every tracking code of a channel with the reference model
function automatic void trk_compare(input integer c, input string when);
  integer r;
  integer y;
  integer l;
  integer bad;
  bad = 0;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    for (l = 0; l < PGW_LANES; l = l + 1) begin
      if (phy_wdq(c, r, l) != pgw_ref_trk_code(c, r, REF_WDQ, l) && bad < 4) begin
        trk_model_fail($sformatf(
                       "ch%0d rank%0d lane %0d %0s: write code %0d, model %0d",
                       c,
                       r,
                       l,
                       when,
                       phy_wdq(
                           c, r, l
                       ),
                       pgw_ref_trk_code(
                           c, r, REF_WDQ, l
                       )
                       ));
        bad = bad + 1;
      end
    end
    for (y = 0; y < PGW_BYTES; y = y + 1) begin
      if ((phy_gate(
              c, r, y
          ) != pgw_ref_trk_code(
              c, r, REF_GATE, y
          ) || phy_coarse(
              c, r, y
          ) != pgw_ref_trk_code(
              c, r, REF_COARSE, y
          ) || phy_sampler(
              c, r, y
          ) != pgw_ref_trk_code(
              c, r, REF_SAMPLER, y
          )) && bad < 4) begin
        trk_model_fail($sformatf(
                       "ch%0d rank%0d byte %0d %0s: gate %0d coarse %0d sampler %0d, model %0d %0d %0d",
                       c,
                       r,
                       y,
                       when,
                       phy_gate(
                           c, r, y
                       ),
                       phy_coarse(
                           c, r, y
                       ),
                       phy_sampler(
                           c, r, y
                       ),
                       pgw_ref_trk_code(
                           c, r, REF_GATE, y
                       ),
                       pgw_ref_trk_code(
                           c, r, REF_COARSE, y
                       ),
                       pgw_ref_trk_code(
                           c, r, REF_SAMPLER, y
                       )
                       ));
        bad = bad + 1;
      end
    end
  end
endfunction

// Feed one window's reads to the reference model and compare the codes after it
function automatic void window_closed(input integer c, input integer start, input integer length,
                                      input bit is_ctrl);
  integer i;
  integer reads;
  integer missing;
  tb_pkg::trk_event_t e;
  trk_drain_events();
  if (trk_verbose != 0)
    $display(
        "window: ch%0d %0s from cycle %0d, %0d clocks, %0d reads",
        c,
        is_ctrl ? "ctrlupd" : "phyupd",
        start,
        length,
        trk_pending[c].size()
    );
  if (!trk_model_on[c] || !trk_model_ready[c] || mc_dfi_init_start[c] === 1'b1) begin
    if (mc_dfi_init_start[c] === 1'b1) trk_abandoned[c] = 1'b1;
    trk_pending[c].delete();
    return;
  end
  reads = 0;
  for (i = 0; i < trk_pending[c].size(); i = i + 1) begin
    e = trk_pending[c][i];
    case (e.kind)
      tb_pkg::EV_OSC_LSB: begin
        void'(pgw_ref_trk_count_read(c, e.rank, 0, e.value));
        reads = reads + 1;
      end
      tb_pkg::EV_OSC_MSB: begin
        void'(pgw_ref_trk_count_read(c, e.rank, 1, e.value));
        reads = reads + 1;
      end
      tb_pkg::EV_MR4: begin
        void'(pgw_ref_trk_temp_read(c, e.value));
        reads = reads + 1;
      end
      tb_pkg::EV_SAMPLE: begin
        void'(pgw_ref_trk_sample(c, e.rank, e.value));
        reads = reads + 1;
      end
      default: begin
      end
    endcase
  end
  trk_pending[c].delete();
  if (reads > 0) begin
    missing = pgw_ref_trk_window(c, 1);
    if (missing != 0)
      trk_model_fail(
          $sformatf(
          "ch%0d full window at cycle %0d: %0d reads or sample sets missing", c, start, missing));
    trk_windows_full[c] = trk_windows_full[c] + 1;

    // Follow CH_TRK.SAT, which holds until the next initialization
    if (pgw_ref_trk_result(c, 0, REF_SAT, 0) == 1) trk_expect_sat[c] = 1'b1;
  end else if (!is_ctrl && length == 4) begin
    trk_windows_nofit[c] = trk_windows_nofit[c] + 1;
  end else begin
    void'(pgw_ref_trk_window(c, 0));
    trk_windows_rem[c] = trk_windows_rem[c] + 1;
  end
  trk_compare(c, $sformatf("after the window at cycle %0d", start));
endfunction

// Take init_complete rises
reg [MAX_CH-1:0] trk_prev_complete = '0;

always @(negedge clk) begin : trk_init_monitor
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!rst_n) begin
      trk_prev_complete[c] = 1'b0;
      trk_model_ready[c]   = 1'b0;
    end else begin
      if (mc_dfi_init_complete[c] === 1'b1 && !trk_prev_complete[c] && trk_model_on[c]) begin
        trk_init_done(c);
        if (trk_gate_check_on[c]) trk_check_gate(c);
      end
      trk_prev_complete[c] = (mc_dfi_init_complete[c] === 1'b1);
    end
  end
end

// Residual against the models' true positions, every 16 clocks in MC
integer trk_residual_tick = 0;

always @(negedge clk) begin : trk_residual_monitor
  integer c;
  integer r;
  integer y;
  integer l;
  real err;
  trk_residual_tick = trk_residual_tick + 1;
  if (trk_residual_on != '0 && trk_residual_tick % 16 == 0) begin
    trk_query();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!trk_residual_on[c] || !rst_n || mc_dfi_init_complete[c] !== 1'b1 || window_open(c))
        continue;
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        for (y = 0; y < PGW_BYTES; y = y + 1) begin
          err = real'(sampler_position(c, r, y)) - q_rdqs_edge[c][r][y];
          if (err < 0.0) err = -err;
          if (err > trk_read_max[c][r]) trk_read_max[c][r] = err;
          if (err > real'(RESIDUAL_TARGET) && trk_residual_errors < 8) begin
            $display(
                "ERROR residual: ch%0d rank%0d byte %0d sampler at %0d, read DQS edge %0.2f (cycle %0d, %0t)",
                c, r, y, sampler_position(c, r, y), q_rdqs_edge[c][r][y], cyc, $time);
            trk_residual_errors = trk_residual_errors + 1;
          end
        end
        for (l = 0; l < PGW_LANES; l = l + 1) begin
          err = real'(phy_wdq(c, r, l)) - q_wdq_centre[c][r][l];
          if (err < 0.0) err = -err;
          if (err > trk_write_max[c][r]) trk_write_max[c][r] = err;
          if (err > real'(RESIDUAL_TARGET) && trk_residual_errors < 8) begin
            $display(
                "ERROR residual: ch%0d rank%0d lane %0d write code %0d, eye centre %0.2f (cycle %0d, %0t)",
                c, r, l, phy_wdq(c, r, l), q_wdq_centre[c][r][l], cyc, $time);
            trk_residual_errors = trk_residual_errors + 1;
          end
        end
      end
    end
  end
end

// Reports

task automatic trk_report();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  reg [31:0] v;
  reg [31:0] u;
  reg [31:0] b;

  // Check that tracking is active, then stop it so that no window races the counter reads
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_TRK), v);
    check_eq($sformatf("ch%0d CH_TRK.TRACKED", c), v[CH_TRK_TRACKED_BIT], 1);
  end
  reg_write(PGW_REG_TRK_CTRL, 32'(0 | (trk_bursts << 4) | (trk_bound << 8) | (trk_dist << 16)));
  repeat (600) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (window_open(c))
      fail($sformatf("ch%0d still in a window 600 clocks after tracking stopped", c));
    reg_read(ch_reg(c, PGW_REG_CH_TRK), v);
    reg_read(ch_reg(c, PGW_REG_CH_UPD), u);
    reg_read(ch_reg(c, PGW_REG_CH_BLACKOUT), b);
    $display(
        "trk: ch%0d windows full %0d remainder %0d no-fit %0d (CH_TRK 0x%08h, CH_UPD 0x%08h, CH_BLACKOUT 0x%08h)",
        c, trk_windows_full[c], trk_windows_rem[c], trk_windows_nofit[c], v, u, b);
    if (b[31:16] != 16'(win_count_reset[c]))
      fail($sformatf(
           "ch%0d CH_BLACKOUT counts %0d windows, the DFI monitor %0d since reset",
           c,
           b[31:16],
           win_count_reset[c]
           ));
    if (!trk_abandoned[c]) begin
      check_eq($sformatf("ch%0d CH_TRK.FULL_WINS", c), v[23:16],
               trk_windows_full[c] > 255 ? 255 : trk_windows_full[c]);
      check_eq($sformatf("ch%0d CH_TRK.REM_WINS", c), v[31:24],
               trk_windows_rem[c] > 255 ? 255 : trk_windows_rem[c]);
      // Refused ctrlupd requests open no window, so they count only in the block
      if (mc_ctrlupd_en[c]) begin
        if (u[23:16] < (trk_windows_nofit[c] > 255 ? 255 : trk_windows_nofit[c]))
          fail($sformatf(
               "ch%0d CH_UPD.NO_FIT %0d below the %0d windows released without a fit",
               c,
               u[23:16],
               trk_windows_nofit[c]
               ));
      end else begin
        check_eq($sformatf("ch%0d CH_UPD.NO_FIT", c), u[23:16],
                 trk_windows_nofit[c] > 255 ? 255 : trk_windows_nofit[c]);
      end
    end
    check_eq($sformatf("ch%0d CH_TRK.SAT", c), v[CH_TRK_SAT_BIT], trk_expect_sat[c]);
    check_eq($sformatf("ch%0d CH_TRK.RETRAIN", c), v[CH_TRK_RETRAIN_BIT], trk_expect_retrain[c]);
    check_eq($sformatf("ch%0d CH_TRK.BOUND", c), v[CH_TRK_BOUND_BIT], trk_expect_bound[c]);
    if (b[7:0] != 8'(win_max_reset[c] > 255 ? 255 : win_max_reset[c]))
      fail($sformatf(
           "ch%0d CH_BLACKOUT longest window %0d, the DFI monitor measured %0d since reset",
           c,
           b[7:0],
           win_max_reset[c]
           ));
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (trk_residual_on[c])
        $display(
            "residual: ch%0d rank%0d read max %0.2f taps, write max %0.2f taps",
            c,
            r,
            trk_read_max[c][r],
            trk_write_max[c][r]
        );
    end
  end
  $display("trk: %0d reference model mismatches, %0d residual violations", trk_model_errors,
           trk_residual_errors);
endtask

// Run for a time with progress every 100 us
task automatic trk_run_us(input integer us);
  /*verilator no_inline_task*/
  integer done;
  integer c;
  done = 0;
  while (done < us) begin
    #(1000.0 * ((us - done) < 100 ? (us - done) : 100));
    done = done + ((us - done) < 100 ? (us - done) : 100);
    $write("trk: %0d us of %0d, full windows", done, us);
    for (c = 0; c < NUM_CH; c = c + 1) $write(" %0d", trk_windows_full[c]);
    $display(", cycle %0d", cyc);
  end
endtask

// Require tracking windows on every channel in the residual check
task automatic trk_require_windows(input integer minimum);
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1)
    if (trk_residual_on[c] && trk_windows_full[c] < minimum)
      fail($sformatf(
           "ch%0d ran %0d full windows, at least %0d expected", c, trk_windows_full[c], minimum));
endtask

// Residual target: every rank drifts at the maximum rate for at least 1 ms
task automatic test_trk_residual();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer y;
  integer us;
  integer sp;
  integer mrr;
  real rate;
  string dir;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("dir=%s", dir)) dir = "up";
  if (!$value$plusargs("run_us=%d", us)) us = 1000;
  if (!$value$plusargs("sp=%d", sp)) sp = 1;
  rate = (dir == "down") ? -DRIFT_MAX : DRIFT_MAX;

  // Stretch T_MRR past the read latency when asked, so that the block's read
  // responses run out between the two count reads of a rank
  if ($value$plusargs("t_mrr=%d", mrr)) begin
    tb_pkg::tbl[(sp ? PGW_TBL_TIMING_SP1 : PGW_TBL_TIMING_SP0)+PGW_T_MRR] = mrr;
    $display("trk: T_MRR %0d at set point %0d", mrr, sp);
  end

  // Start the edges high enough that a millisecond of falling drift stays above tap 0
  if (dir == "down") begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) trk_cmd(c, r, y, TRK_CMD_EDGE, 88.5 + real'(2 * r + y));
    end
    trk_apply();
  end
  trk_cold_start(sp);
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, rate);
  trk_residual_on = '1;
  $display("trk: drifting %0.4f taps per us on every rank for %0d us", rate, us);
  trk_run_us(us);
  trk_require_windows(us / 10);
  trk_report();
endtask

// Late acknowledge on channel 0 while the others track
task automatic test_trk_late_ack();
  /*verilator no_inline_task*/
  integer c;
  integer delay;
  integer us;
  integer resp;
  integer acks_before;
  reg [31:0] u;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("ack_delay=%d", delay)) delay = 200;
  if (!$value$plusargs("run_us=%d", us)) us = 400;
  trk_cold_start(1);
  resp = timing(1, PGW_T_PHYUPD_RESP);
  mc_traffic_en = '1;
  mc_phyupd_delay[0+:16] = 16'(delay);
  mc_late_ack_en[0] = 1'b1;

  // Count only the acknowledges after the delay is set, because channel 0 may have
  // tracked while a slower channel still trained
  @(posedge clk);
  acks_before = mc_phyupd_acks[0+:32];
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
  trk_residual_on = '1;
  if (delay >= resp) trk_residual_on[0] = 1'b0;
  $display("trk: ch0 acknowledges after %0d clocks, T_PHYUPD_RESP %0d", delay, resp);
  trk_run_us(us);
  reg_read(ch_reg(0, PGW_REG_CH_UPD), u);
  $display("trk: ch0 time-outs %0d, late acknowledges %0d (controller sent %0d late)", u[7:0],
           u[15:8], mc_late_acks[0+:32]);
  if (delay >= resp) begin
    if (u[7:0] == 0) fail("ch0 never withdrew its request after T_PHYUPD_RESP");
    if (mc_late_acks[0+:32] != 0 && u[15:8] == 0) fail("ch0 counted no late acknowledge");
    if (mc_phyupd_acks[0+:32] != acks_before && delay != ACK_NEVER)
      fail($sformatf(
           "ch0 controller acknowledged %0d live requests after a delay past the limit",
           mc_phyupd_acks[0+:32] - acks_before
           ));
  end else begin
    if (u[7:0] != 0)
      fail($sformatf("ch0 withdrew %0d requests acknowledged within T_PHYUPD_RESP", u[7:0]));
  end
  trk_require_windows(us / 10);
  trk_report();
endtask

// Windows right after a REFab, WRITE or READ of the controller
task automatic test_trk_pre_ack();
  /*verilator no_inline_task*/
  integer c;
  integer kind;
  string which;
  reg [31:0] u;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("pre=%s", which)) which = "write";
  kind = (which == "refab") ? PRE_REFAB : (which == "read") ? PRE_READ : PRE_WRITE;
  trk_cold_start(1);
  for (c = 0; c < NUM_CH; c = c + 1) mc_pre_ack_cmd[c*2+:2] = 2'(kind);
  if (kind != PRE_REFAB) begin
    for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
    trk_residual_on = '1;
  end
  $display("trk: %0s right before every acknowledge", which);
  trk_run_us(kind == PRE_REFAB ? 40 : 200);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_UPD), u);
    $display("trk: ch%0d commands before an acknowledge %0d, no-fit %0d", c, mc_pre_acks[c*32+:32],
             u[23:16]);
    if (mc_pre_acks[c*32+:32] == 0)
      fail($sformatf("ch%0d sent no command before an acknowledge", c));
    if (kind == PRE_REFAB && (u[23:16] == 0 || trk_windows_nofit[c] == 0))
      fail($sformatf("ch%0d took a window right after a REFab", c));
    if (kind != PRE_REFAB && u[23:16] != 0)
      fail($sformatf("ch%0d refused %0d windows after a %0s", c, u[23:16], which));
  end

  // Let tracking catch up once the controller stops the REFab
  if (kind == PRE_REFAB) begin
    mc_pre_ack_cmd = '0;
    for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
    trk_residual_on = '1;
    trk_run_us(160);
  end
  trk_require_windows(10);
  trk_report();
endtask

// Windows offered by the controller with ctrlupd
task automatic test_trk_ctrlupd();
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] u;
  config_defaults();
  trk_config_defaults();
  trk_cold_start(1);
  mc_traffic_en = '1;
  mc_ctrlupd_en = '1;
  // Offer often enough that an offer is up when an update falls due on every channel, which
  // one offer in 200 idle clocks left to chance
  for (c = 0; c < NUM_CH; c = c + 1) begin
    mc_ctrlupd_hold[c*16+:16] = 16'd40;
    mc_ctrlupd_odds[c*8+:8]   = 8'd16;
    mc_phyupd_delay[c*16+:16] = 16'd120;
  end
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, -DRIFT_MAX);
  trk_residual_on = '1;
  trk_run_us(400);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_UPD), u);
    $display("trk: ch%0d ctrlupd offered %0d, taken %0d (CH_UPD.CTRLUPD %0d)", c,
             mc_ctrlupds[c*32+:32], mc_ctrlupd_acks[c*32+:32], u[31:24]);
    if (mc_ctrlupd_acks[c*32+:32] == 0) fail($sformatf("ch%0d took no ctrlupd window", c));
    if (u[31:24] != 8'(mc_ctrlupd_acks[c*32+:32] > 255 ? 255 : mc_ctrlupd_acks[c*32+:32]))
      fail($sformatf(
           "ch%0d CH_UPD.CTRLUPD %0d, controller saw %0d", c, u[31:24], mc_ctrlupd_acks[c*32+:32]));
  end
  trk_require_windows(30);
  trk_report();
endtask

// Every channel due at once, the controller slow to acknowledge
task automatic test_trk_all_due();
  /*verilator no_inline_task*/
  integer c;
  integer lo;
  integer hi;
  integer shared;
  integer windows_before[MAX_CH];
  config_defaults();
  trk_config_defaults();
  trk_cold_start(1);
  for (c = 0; c < NUM_CH; c = c + 1)
    mc_phyupd_delay[c*16+:16] = 16'(timing(1, PGW_T_PHYUPD_RESP) - 40);
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
  trk_residual_on = '1;

  // Count from here, because a channel that trained sooner has tracked longer
  for (c = 0; c < NUM_CH; c = c + 1) windows_before[c] = trk_windows_full[c];
  trk_run_us(300);
  lo = trk_windows_full[0] - windows_before[0];
  hi = lo;
  for (c = 1; c < NUM_CH; c = c + 1) begin
    shared = trk_windows_full[c] - windows_before[c];
    if (shared < lo) lo = shared;
    if (shared > hi) hi = shared;
  end
  if (hi - lo > 1) fail($sformatf("full windows per channel range from %0d to %0d", lo, hi));
  trk_require_windows(30);
  trk_report();
endtask

// A drift step that then holds still for 200 us
task automatic test_trk_step_hold();
  /*verilator no_inline_task*/
  integer c;
  real taps;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("step=%f", taps)) taps = 3.0;
  trk_cold_start(1);
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) step_channel(c, taps);

  // Allow the step to be taken up by a few windows before the residual counts
  trk_run_us(48);
  trk_residual_on = '1;
  $display("trk: drift stepped by %0.1f taps, holding for 200 us", taps);
  trk_run_us(200);
  trk_require_windows(25);
  trk_report();
endtask

// A change larger than the step limit, finished in remainder windows
task automatic test_trk_step_limit();
  /*verilator no_inline_task*/
  integer c;
  real taps;
  reg [31:0] v;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("step=%f", taps)) taps = -6.0;
  trk_cold_start(1);
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) step_channel(c, taps);
  trk_run_us(120);
  trk_residual_on = '1;
  trk_run_us(100);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_TRK), v);
    if (v[31:24] == 0 || trk_windows_rem[c] == 0)
      fail($sformatf(
           "ch%0d ran no remainder window after a step of %0.1f taps (CH_TRK 0x%08h)", c, taps, v));
  end
  trk_report();
endtask

// A stay of 320 us at the other set point, checked from the first clock of traffic back
task automatic test_trk_other_sp();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer l;
  integer stay;
  integer restored_us;
  integer count[MAX_RANK];
  integer seen[MAX_RANK];
  integer slot[64];
  integer base0[MAX_CH][MAX_RANK];
  realtime left_at;
  reg [31:0] v;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("stay_us=%d", stay)) stay = 320;
  trk_two_sp_eyes = 1'b1;
  trk_cold_start_begin(1);

  // Take the set point 0 baselines, which the cold start reads before its first switch
  repeat (4) @(posedge clk);
  while (clk_sp_req !== 1'b1 && mc_init_busy != '0) @(negedge clk);
  if (clk_sp_req !== 1'b1) fail("cold start to set point 1 requested no switch");
  trk_drain_events();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    trk_counts(c, count, seen);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (seen[r] != 3)
        trk_model_fail($sformatf("ch%0d rank%0d: no set point 0 baseline read in the cold start",
                                 c, r));
      base0[c][r] = count[r];
    end
    trk_pending[c].delete();
  end
  wait_inits();

  // Take the stored set point 0 write codes with those baselines into the model
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      read_results_set(c, r, 0, slot);
      check_eq($sformatf("ch%0d rank%0d set point 0 valid mark after the cold start", c, r),
               slot[PGW_SLOT_VALID], PGW_SLOT_VALID_MARK);
      for (l = 0; l < PGW_LANES; l = l + 1)
        trk_trained[c][0][r][l] = slot[PGW_SLOT_WDQ+l] & ((1 << PGW_TAP_W) - 1);
      trk_baseline[c][0][r] = base0[c][r];
    end
    trk_has_baseline[c][0] = 1;
    $display("trk: ch%0d set point 0 stored by the cold start, baselines %0d %0d", c, base0[c][0],
             (NUM_RANK > 1) ? base0[c][1] : 0);
  end
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
  trk_residual_on = '1;
  trk_run_us(50);

  // Leave for set point 0, which restores with re-acquire, and stay there while drifting.
  // The stay counts from the departure.
  trk_residual_on = '0;
  $display("trk: to set point 0 for %0d us", stay);
  left_at = $realtime;
  trk_init_all(0, INIT_RESTORE);
  restored_us = integer'(($realtime - left_at) / 1000.0);
  $display("trk: set point 0 restored after %0d us of the stay", restored_us);
  if (restored_us < stay) trk_run_us(stay - restored_us);

  // Come back: restore with re-acquire, residual from the first clock of traffic
  $display("trk: back to set point 1");
  trk_init_all_begin(1, INIT_RESTORE);
  trk_residual_on = '1;
  wait_inits();

  // The edges moved further than TRK_CTRL.DIST while away, so the re-acquire asks for a retrain
  trk_expect_retrain = '1;
  reg_read(PGW_REG_IRQ_STATUS, v);
  for (c = 0; c < NUM_CH; c = c + 1)
    check_eq($sformatf("ch%0d retrain interrupt after the re-acquire", c), v[PGW_IRQ_RETRAIN_LSB+c],
             1);
  trk_run_us(100);
  trk_report();
endtask

// A gate and sampler drifting past fine tap 127 and back
task automatic test_trk_gate_carry();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer y;
  integer carried;
  config_defaults();
  trk_config_defaults();
  trk_bound = 64;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) trk_cmd(c, r, y, TRK_CMD_EDGE, 116.5 + real'(y));
  trk_apply();
  trk_cold_start(1);
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
  trk_residual_on = '1;
  trk_run_us(300);
  carried = 0;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) if (phy_coarse(c, r, y) > 0) carried = carried + 1;
  $display("trk: %0d bytes carried into the coarse field", carried);
  if (carried != NUM_CH * NUM_RANK * PGW_BYTES) fail("not every byte carried past fine tap 127");
  // Drift back down across the carry point, where the fine codes stay above zero
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, -DRIFT_MAX);
  trk_run_us(300);
  trk_report();
endtask

// MR4 crossing each threshold, and held at each threshold
task automatic mr4_expect(input integer value, input bit retrain);
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] v;
  reg [31:0] irq;
  for (c = 0; c < NUM_CH; c = c + 1) set_ref_rate_all(c, value);

  // Give every rank two full windows of its turn
  trk_run_us(8 * 2 * NUM_RANK + 8);
  reg_read(PGW_REG_IRQ_STATUS, irq);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_TRK), v);
    $display("trk: ch%0d MR4 %0d gives CH_TRK 0x%08h", c, value, v);
    check_eq($sformatf("ch%0d CH_TRK.MR4 after MR4 %0d", c, value), v[7:0], value);
    check_eq($sformatf("ch%0d CH_TRK.RETRAIN after MR4 %0d", c, value), v[CH_TRK_RETRAIN_BIT],
             retrain);
    check_eq($sformatf("ch%0d retrain interrupt after MR4 %0d", c, value),
             irq[PGW_IRQ_RETRAIN_LSB+c], retrain);
    if (pgw_ref_trk_result(c, 0, REF_RETRAIN, 0) != integer'(retrain))
      fail($sformatf(
           "ch%0d reference model retrain %0d after MR4 %0d",
           c,
           pgw_ref_trk_result(
               c, 0, REF_RETRAIN, 0
           ),
           value
           ));
  end
endtask

// Clear the retrain status with a restore, which the reference model follows at init_complete
task automatic mr4_clear();
  /*verilator no_inline_task*/
  trk_init_all(1, INIT_RESTORE);
  reg_write(PGW_REG_IRQ_STATUS, 32'hFFFF_FFFF);
endtask

task automatic test_trk_mr4();
  /*verilator no_inline_task*/
  config_defaults();
  trk_config_defaults();
  trk_cold_start(1);
  mc_traffic_en = '1;
  mr4_expect(trk_mr4_high, 1'b0);
  mr4_expect(trk_mr4_high + 1, 1'b1);
  mr4_clear();
  mr4_expect(trk_mr4_low, 1'b0);
  mr4_expect(trk_mr4_low - 1, 1'b1);
  mr4_clear();
  mr4_expect(3, 1'b0);
  trk_report();
endtask

// Wait for a window of a channel to open, then a few clocks into it
task automatic wait_window(input integer c, input integer into);
  /*verilator no_inline_task*/
  integer n;
  n = 0;
  while (!window_open(
      c
  ) && n < 200000) begin
    @(negedge clk);
    n = n + 1;
  end
  if (!window_open(c)) fail($sformatf("ch%0d opened no window", c));
  repeat (into) @(negedge clk);
endtask

// Reset, software abort and init_start in the middle of a window
task automatic test_trk_mid_window();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer y;
  integer into;
  real first_edge[MAX_CH][MAX_RANK][PGW_BYTES];
  reg [31:0] v;
  bit err;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("into=%d", into)) into = 12;
  trk_cold_start(1);
  trk_query();
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) first_edge[c][r][y] = q_rdqs_edge[c][r][y];
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);

  // A software abort does not end a window
  wait_window(0, into);
  reg_write(PGW_REG_ABORT, 32'h1);
  trk_run_us(20);
  reg_read(ch_reg(0, PGW_REG_CH_STATE), v);
  if (v[11])
    fail($sformatf("ch0 reports an abort after an abort inside a window (CH_STATE 0x%08h)", v));
  trk_residual_on = '1;
  trk_run_us(30);

  // init_start inside a window ends it, then the set point is restored with a re-acquire
  wait_window(1 % NUM_CH, into);
  trk_residual_on = '0;
  trk_init_kind[1%NUM_CH] = INIT_RESTORE;
  request_init(1 % NUM_CH, 1);
  wait_inits();
  trk_residual_on = '1;
  trk_run_us(40);

  // Reset inside a window, with an APB read and init_start in the first clock after it
  wait_window(0, into);
  trk_residual_on = '0;
  trk_model_on = '0;
  mc_traffic_en = '0;
  reset_to_first_edge(4);
  fork
    begin
      @(posedge clk);
      mc_force_start <= '1;
    end
    begin
      apb.read(PGW_REG_ID, v, err);
      if (err) fail("first-clock read refused");
      check_eq("first-clock read of ID", v, PGW_ID_VALUE);
      check_eq("first-clock read wait states", apb.last_waits, 1);
    end
  join
  repeat (50) @(posedge clk);
  if (mc_dfi_init_complete != '0) fail("init_complete high before the table is valid");
  mc_force_start <= '0;
  repeat (3) @(posedge clk);

  // Start again from the edges of the first start, still, because the baseline search
  // starts at the default code and reaches only TRK_CTRL.BOUND taps from it
  for (c = 0; c < NUM_CH; c = c + 1) begin
    drift_channel(c, 0.0);
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (y = 0; y < PGW_BYTES; y = y + 1) trk_cmd(c, r, y, TRK_CMD_EDGE, first_edge[c][r][y]);
  end
  trk_apply();
  trk_cold_start(1);
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
  mc_traffic_en   = '1;
  trk_residual_on = '1;
  trk_run_us(50);
  trk_require_windows(4);
  trk_report();
endtask

// Write offsets past the code range with an oversized gain, held at 0 or 127 and flagged
task automatic test_trk_saturate();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer l;
  integer sat;
  config_defaults();
  trk_config_defaults();
  trk_gain = 16'h7FFF;
  trk_step_limit = 15;
  trk_cold_start(1);
  mc_traffic_en = '1;
  for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, -DRIFT_MAX);
  trk_run_us(60);

  // Every write code must have reached a limit, as the reference model has it
  sat = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1)
    for (l = 0; l < PGW_LANES; l = l + 1)
    if (phy_wdq(c, r, l) == 0 || phy_wdq(c, r, l) == 127) sat = sat + 1;
    if (pgw_ref_trk_result(c, 0, REF_SAT, 0) == 1) trk_expect_sat[c] = 1'b1;
  end
  $display("trk: %0d of %0d write codes at a limit", sat, NUM_CH * NUM_RANK * PGW_LANES);
  if (sat != NUM_CH * NUM_RANK * PGW_LANES) fail("write codes did not reach the ends of the range");
  if (trk_expect_sat != {NUM_CH{1'b1}})
    fail("the reference model saw no saturation in the last window");
  trk_report();
endtask

`include "tb_tests_trk2.svh"

// Run a tracking test by name, known low when the name is not one
task automatic run_trk_test(input string name, output bit known);
  /*verilator no_inline_task*/
  known = 1'b1;
  void'($value$plusargs("trk_verbose=%d", trk_verbose));
  case (name)
    "trk_residual": test_trk_residual();
    "trk_late_ack": test_trk_late_ack();
    "trk_pre_ack": test_trk_pre_ack();
    "trk_ctrlupd": test_trk_ctrlupd();
    "trk_all_due": test_trk_all_due();
    "trk_step_hold": test_trk_step_hold();
    "trk_step_limit": test_trk_step_limit();
    "trk_other_sp": test_trk_other_sp();
    "trk_gate_carry": test_trk_gate_carry();
    "trk_mr4": test_trk_mr4();
    "trk_mid_window": test_trk_mid_window();
    "trk_saturate": test_trk_saturate();
    default: run_trk2_test(name, known);
  endcase
endtask
