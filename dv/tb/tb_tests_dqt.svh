// DQ training tests

// Steps of these tests, device initialization, leveling and gate first
localparam [31:0] DQT_STEP_EN_DQ = 32'h0FD;
localparam [31:0] DQT_STEP_EN_FULL = 32'h1FF;

// Accuracy and clock targets
localparam integer DQT_TOL_TAPS = 2;
localparam integer DQT_TOL_VREF = 1;
localparam integer DQT_TARGET_PCT = 95;
localparam integer DQT_FULL_LIMIT = 2000000;

// Rows between the first swept row and the boot VREF in the accuracy runs
localparam integer DQT_BOOT_BELOW = 24;

// Quantities judged for accuracy
localparam integer DQT_Q_RDQ = 0;
localparam integer DQT_Q_WDQ = 1;
localparam integer DQT_Q_HVREF = 2;
localparam integer DQT_Q_VDQ = 3;
localparam integer DQT_Q_WDQS = 4;
localparam integer DQT_Q_GATE = 5;
localparam integer DQT_Q_CA = 6;
localparam integer DQT_Q_VCA = 7;
localparam integer DQT_QUANTITIES = 8;

// Postponement limit of REFab, table entry 0xB0
localparam integer DQT_TBL_REF_POSTPONE = 'hB0;

// Configuration of the DQ steps
integer dqt_rdq_cfg;
integer dqt_rv_first;
integer dqt_rv_last;
integer dqt_rv_seed;
integer dqt_wv_first;
integer dqt_wv_last;
integer dqt_wv_seed;
integer dqt_step;
reg [31:0] dqt_step_en;
bit dqt_warm = 1'b0;

// Accuracy over every run of a test
integer dqt_eyes[DQT_QUANTITIES];
integer dqt_misses[DQT_QUANTITIES];

function automatic string dqt_quantity_name(input integer q);
  case (q)
    DQT_Q_RDQ: return "read DQ and DBI";
    DQT_Q_WDQ: return "write DQ and DBI";
    DQT_Q_HVREF: return "host read VREF";
    DQT_Q_VDQ: return "VREF(DQ)";
    DQT_Q_WDQS: return "write DQS";
    DQT_Q_GATE: return "read gate";
    DQT_Q_CA: return "CA and CS";
    default: return "VREF(CA)";
  endcase
endfunction

function automatic string dqt_step_name(input integer step);
  case (step)
    PGW_STEP_RDQ: return "read DQ deskew";
    PGW_STEP_RVREF: return "host read VREF sweep";
    PGW_STEP_WDQ: return "write DQ deskew";
    PGW_STEP_WVREF: return "DRAM VREF(DQ) sweep";
    default: return $sformatf("step %0d", step);
  endcase
endfunction

// Codes at the PHY and in the devices

function automatic integer dqt_phy_rdq(input integer c, input integer r, input integer l);
  return integer'(phy_rdq_code[((c*NUM_RANK+r)*PGW_LANES+l)*PGW_TAP_W+:PGW_TAP_W]);
endfunction

function automatic integer dqt_phy_wdq(input integer c, input integer r, input integer l);
  return integer'(phy_wdq_code[((c*NUM_RANK+r)*PGW_LANES+l)*PGW_TAP_W+:PGW_TAP_W]);
endfunction

function automatic integer dqt_phy_hvref(input integer c);
  return integer'(phy_hvref_code[c*PGW_VCODE_W+:PGW_VCODE_W]);
endfunction

// VREF(DQ) that a rank's devices hold in one FSP copy
function automatic integer dqt_dev_vdq(input integer c, input integer r, input integer fsp);
  return tb_pkg::dev_get(c, r).field(fsp, tb_pkg::F_VREF_DQ);
endfunction

function automatic integer dqt_vdq_code(input integer row);
  return (cfg_vdq_start + row) & 'h7F;
endfunction

function automatic integer dqt_hv_code(input integer row);
  return (cfg_hv_start + row) & 'h7F;
endfunction

// Refresh monitor

// REFab per rank seen at the PHY, counted while armed
bit dqt_ref_armed = 1'b0;
integer dqt_ref_start;
integer dqt_ref_interval;
integer dqt_ref_limit;
integer dqt_ref_count[MAX_CH][MAX_RANK];
integer dqt_ref_last[MAX_CH][MAX_RANK];
integer dqt_ref_gap_max[MAX_CH][MAX_RANK];
integer dqt_ref_owed_max[MAX_CH][MAX_RANK];
reg [NUM_CH-1:0] dqt_ref_done;

// Owed count of a rank at a cycle: intervals begun since the start, less the REFab sent
function automatic integer dqt_ref_owed(input integer c, input integer r, input integer at);
  return (at - dqt_ref_start) / dqt_ref_interval - dqt_ref_count[c][r];
endfunction

always @(negedge clk) begin : dqt_ref_monitor
  integer c;
  integer r;
  integer p;
  integer owed;
  reg [5:0] ca;
  if (dqt_ref_armed && rst_n) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (phy_dfi_reset_n[c] !== 1'b1 || dqt_ref_done[c]) continue;
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        for (p = 0; p < PGW_PHASES; p = p + 1) begin
          ca = phy_dfi_address[c*PGW_ADDR_W+p*PGW_CA_W+:PGW_CA_W];
          if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 && phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
              ca[4:0] === 5'b01000) begin
            if (ca[5] !== 1'b1) begin
              fail($sformatf("ch%0d rank%0d per-bank REF from the block", c, r));
            end
            if (tb_wl_pkg::wl_get(c, r).leveling) begin
              fail($sformatf("ch%0d rank%0d REFab while in write leveling", c, r));
            end
            if (cyc - dqt_ref_last[c][r] > dqt_ref_gap_max[c][r])
              dqt_ref_gap_max[c][r] = cyc - dqt_ref_last[c][r];
            dqt_ref_last[c][r]  = cyc;
            dqt_ref_count[c][r] = dqt_ref_count[c][r] + 1;
          end
        end
        owed = dqt_ref_owed(c, r, cyc);
        if (owed > dqt_ref_owed_max[c][r]) begin
          dqt_ref_owed_max[c][r] = owed;
          if (owed == dqt_ref_limit + 1) begin
            fail($sformatf("ch%0d rank%0d owes %0d REFab, more than the limit of %0d", c, r, owed,
                           dqt_ref_limit));
          end
        end
      end
    end
  end
end

// Start counting REFab with one interval in clocks and the postponement limit
task automatic dqt_ref_arm(input integer interval, input integer limit);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  dqt_ref_start = cyc;
  dqt_ref_interval = interval;
  dqt_ref_limit = limit;
  dqt_ref_done = '0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      dqt_ref_count[c][r] = 0;
      dqt_ref_last[c][r] = cyc;
      dqt_ref_gap_max[c][r] = 0;
      dqt_ref_owed_max[c][r] = 0;
    end
  end
  dqt_ref_armed = 1'b1;
endtask

// Stop counting a channel at its init_complete
always @(negedge clk) begin : dqt_ref_stop
  integer c;
  integer r;
  if (dqt_ref_armed) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!dqt_ref_done[c] && mc_dfi_init_complete[c] === 1'b1 && cyc > dqt_ref_start + 8) begin
        dqt_ref_done[c] = 1'b1;
        $display("dqt refresh: ch%0d completes at cycle %0d, %0d clocks after the start", c, cyc,
                 cyc - dqt_ref_start);

        // The controller gets the devices back with at most one refresh owed
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          if (dqt_warm) tb_dq_pkg::dq_get(c, r).ref_end(tb_pkg::dev_get(c, r).cycle);
          if (dqt_ref_owed(c, r, cyc) > 1) begin
            fail($sformatf("ch%0d rank%0d owes %0d REFab at init_complete", c, r,
                           dqt_ref_owed(c, r, cyc)));
          end
        end
      end
    end
  end
end

// Configuration and starts

task automatic dqt_config_values(input integer bracket = 0);
  /*verilator no_inline_task*/
  integer below;
  bit ca_below;
  integer rows;
  config_defaults();

  // A cold start that trains every DQ step of two ranks at both set points takes over a million clocks
  mc_init_timeout = 32'd8000000;
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 1;
  void'($value$plusargs("retry=%d", cfg_retry));
  void'($value$plusargs("trials=%d", cfg_trials));
  if (!$value$plusargs("thresh=%d", cfg_thresh)) cfg_thresh = cfg_trials - 1;
  void'($value$plusargs("coarse=%d", cfg_coarse));
  void'($value$plusargs("hyst=%d", cfg_hyst));
  void'($value$plusargs("bound=%d", cfg_bound));
  void'($value$plusargs("cs_pattern=%d", cfg_cs_pattern));
  dqt_rdq_cfg = PGW_RST_RDQ_CFG;
  void'($value$plusargs("rdq_cfg=%h", dqt_rdq_cfg));
  dqt_rv_first = PGW_RST_DQ_VREF_CFG[5:0];
  dqt_rv_last = PGW_RST_DQ_VREF_CFG[13:8];
  dqt_rv_seed = PGW_RST_DQ_VREF_CFG[22:16];
  dqt_wv_first = dqt_rv_first;
  dqt_wv_last = dqt_rv_last;
  dqt_wv_seed = dqt_rv_seed;
  void'($value$plusargs("rv_first=%d", dqt_rv_first));
  void'($value$plusargs("rv_last=%d", dqt_rv_last));
  void'($value$plusargs("wv_first=%d", dqt_wv_first));
  config_list_vref(cfg_sp);
  if ($value$plusargs("rows=%d", rows)) cfg_row_last = cfg_row_first + rows - 1;

  // Keep every swept VREF code within 7 bits, as the VREF maps require
  if (cfg_row_last > PGW_TAP_MAX - cfg_vca_start) cfg_row_last = PGW_TAP_MAX - cfg_vca_start;
  if (!$value$plusargs("hv_start=%d", cfg_hv_start)) cfg_hv_start = 45;
  void'($value$plusargs("vdq_start=%d", cfg_vdq_start));
  if (!$value$plusargs("wv_last=%d", dqt_wv_last))
    if (dqt_wv_last > PGW_TAP_MAX - cfg_vdq_start) dqt_wv_last = PGW_TAP_MAX - cfg_vdq_start;
  if (!$value$plusargs("step=%d", dqt_step)) dqt_step = PGW_STEP_WVREF;

  // Start the host read VREF and VREF(DQ) sweeps below their boot values, and VREF(CA) as well
  // when +boot_below asks
  cfg_boot_apart = 1'b0;
  below = bracket;
  ca_below = $value$plusargs("boot_below=%d", below);
  if (below > 0) begin
    cfg_boot_apart = 1'b1;
    cfg_vca_boot = cfg_vca_start;
    cfg_vdq_boot = cfg_vdq_start;
    cfg_hv_boot = cfg_hv_start;
    if (ca_below) cfg_vca_start = cfg_vca_boot - below * cfg_vca_step;
    cfg_vdq_start = cfg_vdq_boot - below;
    cfg_hv_start = cfg_hv_boot - below;
    if (cfg_vca_start < 0 || cfg_vdq_start < 0 || cfg_hv_start < 0)
      fail($sformatf("dqt config: %0d rows below the boot values leave a sweep start below code 0",
                     below));
    if (cfg_row_last > PGW_TAP_MAX - cfg_vca_start) cfg_row_last = PGW_TAP_MAX - cfg_vca_start;
    if (!$value$plusargs("wv_last=%d", dqt_wv_last))
      dqt_wv_last = (PGW_TAP_MAX - cfg_vdq_start < 63) ? PGW_TAP_MAX - cfg_vdq_start : 63;
    if (!$value$plusargs("rv_last=%d", dqt_rv_last))
      dqt_rv_last = (PGW_TAP_MAX - cfg_hv_start < 63) ? PGW_TAP_MAX - cfg_hv_start : 63;
    $display("dqt config: boot VREF(CA) %0d, VREF(DQ) %0d and host VREF %0d, sweeps from %0d, %0d and %0d",
             cfg_vca_boot, cfg_vdq_boot, cfg_hv_boot, cfg_vca_start, cfg_vdq_start, cfg_hv_start);
  end
endtask

// Steps up to and including one DQ step
function automatic [31:0] dqt_steps_upto(input integer step);
  return 32'h00D | (((32'h1 << (step + 1)) - 1) & 32'h0F0);
endfunction

task automatic dqt_write_config(input [31:0] step_en);
  /*verilator no_inline_task*/
  write_config();
  reg_write(PGW_REG_RDQ_CFG, 32'(dqt_rdq_cfg));
  reg_write(PGW_REG_RVREF_CFG, 32'(dqt_rv_first | (dqt_rv_last << 8) | (dqt_rv_seed << 16)));
  reg_write(PGW_REG_WVREF_CFG, 32'(dqt_wv_first | (dqt_wv_last << 8) | (dqt_wv_seed << 16)));
  if (!cfg_keep_step_en) reg_write(PGW_REG_STEP_EN, step_en);
  dqt_step_en = step_en;
  $display("dqt config: set point %0d, STEP_EN 0x%03h, RDQ_CFG 0x%08h, host VREF rows %0d to %0d (codes %0d to %0d), VREF(DQ) rows %0d to %0d (codes %0d to %0d), deskew seeds %0d and %0d",
           cfg_sp, step_en, dqt_rdq_cfg, dqt_rv_first, dqt_rv_last, dqt_hv_code(dqt_rv_first),
           dqt_hv_code(dqt_rv_last), dqt_wv_first, dqt_wv_last, dqt_vdq_code(dqt_wv_first),
           dqt_vdq_code(dqt_wv_last), dqt_rv_seed, dqt_wv_seed);
endtask

// Reset, configure and start every channel cold
task automatic dqt_cold_start(input [31:0] step_en);
  /*verilator no_inline_task*/
  do_reset(8);
  record_power_on_vref();
  eyes_normal();
  dqt_draw_eyes();
  dqt_write_config(step_en);
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  select_sp(cfg_sp);
  set_table_valid();
  clear_monitor(1'b1);
  wl_model_arm(cfg_sp);
  dqt_model_arm();
  request_init_all(cfg_sp);
endtask

// Checks

// Judge one value against its truth and count a miss
task automatic dqt_judge(input integer q, input string who, input real found, input real truth,
                         input real tolerance);
  /*verilator no_inline_task*/
  dqt_eyes[q] = dqt_eyes[q] + 1;
  if (found - truth > tolerance || truth - found > tolerance) begin
    dqt_misses[q] = dqt_misses[q] + 1;
    $display("dqt miss: %0s %0s %0.0f, true centre %0.2f", who, dqt_quantity_name(q), found, truth);
  end
endtask

// Check the stored codes of one rank against the PHY and the devices
task automatic dqt_check_slots(input integer c, input integer r, input integer sp);
  /*verilator no_inline_task*/
  integer l;
  reg [31:0] v;
  string who;
  who = $sformatf("ch%0d rank%0d sp%0d", c, r, sp);
  reg_read(results_addr(c, r, sp, PGW_SLOT_VALID), v);
  check_eq({who, " valid mark"}, v, PGW_SLOT_VALID_MARK);
  for (l = 0; l < PGW_LANES; l = l + 1) begin
    reg_read(results_addr(c, r, sp, PGW_SLOT_RDQ + l), v);
    check_eq($sformatf("%0s slot %0d against phy_rdq_code lane %0d", who, PGW_SLOT_RDQ + l, l), v,
             dqt_phy_rdq(c, r, l));
    reg_read(results_addr(c, r, sp, PGW_SLOT_WDQ + l), v);
    check_eq($sformatf("%0s slot %0d against phy_wdq_code lane %0d", who, PGW_SLOT_WDQ + l, l), v,
             dqt_phy_wdq(c, r, l));
  end
  reg_read(results_addr(c, r, sp, PGW_SLOT_VREF_DQ), v);
  check_eq($sformatf("%0s slot %0d against the devices' VREF(DQ) in FSP %0d", who,
                     PGW_SLOT_VREF_DQ, sp), v, dqt_dev_vdq(c, r, sp));
  if (r == 0) begin
    reg_read(results_addr(c, r, sp, PGW_SLOT_HVREF), v);
    check_eq($sformatf("%0s slot %0d against phy_hvref_code", who, PGW_SLOT_HVREF), v,
             dqt_phy_hvref(c));
  end
endtask

// Expected status of a step in CH_STEP_STATUS after a successful run
function automatic integer dqt_expected_status(input integer step);
  return dqt_step_en[step] ? PGW_SST_OK : PGW_SST_DISABLED;
endfunction

// Check one channel after a run that the model passed
task automatic dqt_check_trained_ch(input integer c, input integer sp, input bit judge);
  /*verilator no_inline_task*/
  integer r;
  integer s;
  reg [31:0] v;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  if (v[10])
    fail($sformatf("ch%0d failed step %0d with error %0d (CH_STATE 0x%08h)", c, (v >> 20) & 'hF,
                   (v >> 16) & 'hF, v));
  check_eq($sformatf("ch%0d CH_STATE.DONE", c), v[9], 1);
  reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
  for (s = PGW_STEP_RDQ; s <= PGW_STEP_WVREF; s = s + 1)
    check_eq($sformatf("ch%0d CH_STEP_STATUS of step %0d (%0s)", c, s, dqt_step_name(s)),
             (v >> (2 * s)) & 3, dqt_expected_status(s));
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    dqt_check_slots(c, r, sp);
    dqt_model_check_rank(c, r, sp);
    if (judge) dqt_judge_rank(c, r, sp);
  end
  wl_check_devices(c);
endtask

// Print the accuracy of every judged quantity and hold it to the target
task automatic dqt_report_accuracy(input integer first, input integer last);
  /*verilator no_inline_task*/
  integer q;
  for (q = first; q <= last; q = q + 1) begin
    $display("dqt accuracy: %0s %0d of %0d eyes within target", dqt_quantity_name(q),
             dqt_eyes[q] - dqt_misses[q], dqt_eyes[q]);
    if (dqt_eyes[q] == 0) fail($sformatf("dqt accuracy: no %0s eye was judged", dqt_quantity_name(q)));
    else if (100 * (dqt_eyes[q] - dqt_misses[q]) < DQT_TARGET_PCT * dqt_eyes[q])
      fail($sformatf("dqt accuracy: %0s %0d of %0d eyes within target is below %0d%%",
                     dqt_quantity_name(q), dqt_eyes[q] - dqt_misses[q], dqt_eyes[q],
                     DQT_TARGET_PCT));
  end
endtask

task automatic dqt_clear_accuracy();
  /*verilator no_inline_task*/
  integer q;
  for (q = 0; q < DQT_QUANTITIES; q = q + 1) begin
    dqt_eyes[q]   = 0;
    dqt_misses[q] = 0;
  end
endtask

// Eyes

// Settings of the drawn eyes
integer dqt_skew;
integer dqt_width_lo;
integer dqt_width_hi;
integer dqt_rdq_vref;
integer dqt_wdq_vref;
integer dqt_half_lo;
integer dqt_half_hi;
string dqt_shape;

task automatic dqt_eye_settings();
  /*verilator no_inline_task*/
  if (!$value$plusargs("dq_skew=%d", dqt_skew)) dqt_skew = 30;
  if (!$value$plusargs("dq_width_lo=%d", dqt_width_lo)) dqt_width_lo = 40;
  if (!$value$plusargs("dq_width_hi=%d", dqt_width_hi)) dqt_width_hi = 56;
  if (!$value$plusargs("dq_eye_shape=%s", dqt_shape)) dqt_shape = "ellipse";
  if (!$value$plusargs("dq_half_lo=%d", dqt_half_lo)) dqt_half_lo = 30;
  if (!$value$plusargs("dq_half_hi=%d", dqt_half_hi)) dqt_half_hi = 45;

  // Centre the VREF of the eyes inside the swept rows, clear of both ends
  if (!$value$plusargs("rdq_vref=%d", dqt_rdq_vref))
    dqt_rdq_vref = dqt_hv_code((dqt_rv_first + dqt_rv_last) / 2);
  if (!$value$plusargs("wdq_vref=%d", dqt_wdq_vref))
    dqt_wdq_vref = dqt_vdq_code((dqt_wv_first + dqt_wv_last) / 2);
endtask

// Draw new read and write eyes of every rank at both set points
task automatic dqt_draw_eyes();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer s;
  integer shape;
  dqt_eye_settings();
  shape = tb_pkg::shape_code(dqt_shape);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (s = 0; s < 2; s = s + 1) begin
        tb_dq_pkg::dq_get(c, r).draw_group(tb_dq_pkg::GROUP_READ, s, dqt_skew, dqt_width_lo,
                                           dqt_width_hi, cfg_default_code, dqt_rdq_vref, dqt_half_lo,
                                           dqt_half_hi, shape);
        tb_dq_pkg::dq_get(c, r).draw_group(tb_dq_pkg::GROUP_WRITE, s, dqt_skew, dqt_width_lo,
                                           dqt_width_hi, cfg_default_code, dqt_wdq_vref, dqt_half_lo,
                                           dqt_half_hi, shape);
      end
    end
  end
  $display("dqt eyes: %0s, %0d taps of skew, %0d to %0d taps wide, read VREF centre %0d, VREF(DQ) centre %0d",
           dqt_shape, dqt_skew, dqt_width_lo, dqt_width_hi, dqt_rdq_vref, dqt_wdq_vref);
endtask

// Group of the eyes that a step trains
function automatic integer dqt_group(input integer step);
  return (step == PGW_STEP_RDQ || step == PGW_STEP_RVREF) ? tb_dq_pkg::GROUP_READ :
      tb_dq_pkg::GROUP_WRITE;
endfunction

// Make every eye of a group wider than the delay range
task automatic dqt_eyes_wide(input integer g);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer s;
  integer l;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (s = 0; s < 2; s = s + 1)
  for (l = 0; l < PGW_LANES; l = l + 1)
  tb_dq_pkg::dq_get(c, r).set_eye(g, s, l, 60 + $urandom_range(0, 8), 200 + $urandom_range(0, 40),
                                  g == tb_dq_pkg::GROUP_READ ? dqt_rdq_vref : dqt_wdq_vref, 127);
endtask

// Close every eye of a group at every VREF code
task automatic dqt_eyes_closed_ch(input integer c, input integer g);
  /*verilator no_inline_task*/
  integer r;
  integer s;
  integer l;
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (s = 0; s < 2; s = s + 1)
  for (l = 0; l < PGW_LANES; l = l + 1) tb_dq_pkg::dq_get(c, r).set_closed(g, s, l);
endtask

task automatic dqt_eyes_closed(input integer g);
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) dqt_eyes_closed_ch(c, g);
endtask

// Put an isolated pass island of 1 to 3 codes beside every eye of a group
task automatic dqt_eyes_island(input integer g);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer s;
  integer l;
  integer start;
  real centre;
  real half;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (s = 0; s < 2; s = s + 1)
  for (l = 0; l < PGW_LANES; l = l + 1) begin
    centre = tb_dq_pkg::dq_get(c, r).centre(g, s, l);
    half = tb_dq_pkg::dq_get(c, r).eye_w[g][s][l] / 2.0;
    if ($urandom_range(0, 1) == 0) start = integer'($floor(centre + half)) + $urandom_range(8, 12);
    else start = integer'($floor(centre - half)) - $urandom_range(10, 14);
    if (start < 0) start = 0;
    if (start > PGW_TAP_MAX - 3) start = PGW_TAP_MAX - 3;
    tb_dq_pkg::dq_get(c, r).set_island(g, s, l, start, $urandom_range(1, 3));
  end
endtask

// Accuracy against the device model

// Fail a run whose widest composite row is not strictly inside the swept rows
task automatic dqt_check_bracket(input string who, input integer row, input integer first,
                                 input integer last);
  /*verilator no_inline_task*/
  if (row <= first || row >= last)
    fail($sformatf("%0s: the widest row %0d does not lie inside the swept rows %0d to %0d", who, row,
                   first, last));
endtask

// Judge every trained DQ code and VREF of one rank against the true centres
task automatic dqt_judge_rank(input integer c, input integer r, input integer sp);
  /*verilator no_inline_task*/
  integer l;
  integer row;
  integer code;
  string who;
  who = $sformatf("ch%0d rank%0d sp%0d", c, r, sp);
  for (l = 0; l < PGW_LANES; l = l + 1) begin
    if (dqt_step_en[PGW_STEP_RDQ] || dqt_step_en[PGW_STEP_RVREF])
      dqt_judge(DQT_Q_RDQ, $sformatf("%0s lane %0d", who, l), real'(dqt_phy_rdq(c, r, l)),
                tb_dq_pkg::dq_get(c, r).centre(tb_dq_pkg::GROUP_READ, sp, l), DQT_TOL_TAPS);
    if (dqt_step_en[PGW_STEP_WDQ] || dqt_step_en[PGW_STEP_WVREF])
      dqt_judge(DQT_Q_WDQ, $sformatf("%0s lane %0d", who, l), real'(dqt_phy_wdq(c, r, l)),
                tb_dq_pkg::dq_get(c, r).centre(tb_dq_pkg::GROUP_WRITE, sp, l), DQT_TOL_TAPS);
  end

  // The host VREF is one per channel, trained on rank 0
  if (r == 0 && dqt_step_en[PGW_STEP_RVREF]) begin
    row = tb_dq_pkg::dq_get(c, 0).true_row(tb_dq_pkg::GROUP_READ, sp, cfg_hv_start, 1,
                                           dqt_rv_first, dqt_rv_last);
    code = dqt_phy_hvref(c);
    dqt_check_bracket($sformatf("ch%0d sp%0d host read VREF", c, sp), row, dqt_rv_first, dqt_rv_last);
    dqt_judge(DQT_Q_HVREF, $sformatf("ch%0d sp%0d row", c, sp), real'(code - cfg_hv_start),
              real'(row), DQT_TOL_VREF);
  end
  if (dqt_step_en[PGW_STEP_WVREF]) begin
    row = tb_dq_pkg::dq_get(c, r).true_row(tb_dq_pkg::GROUP_WRITE, sp, cfg_vdq_start, 1,
                                           dqt_wv_first, dqt_wv_last);
    code = dqt_dev_vdq(c, r, sp);
    dqt_check_bracket({who, " VREF(DQ)"}, row, dqt_wv_first, dqt_wv_last);
    dqt_judge(DQT_Q_VDQ, $sformatf("%0s row", who), real'((code - cfg_vdq_start) & 'h7F),
              real'(row), DQT_TOL_VREF);
  end
endtask

// Judge the CA, CS and VREF(CA) codes that command bus training stored for one rank
task automatic dqt_judge_cbt(input integer c, input integer r, input integer sp);
  /*verilator no_inline_task*/
  integer b;
  reg [31:0] v;
  for (b = 0; b <= PGW_CA_W; b = b + 1) begin
    reg_read(results_addr(c, r, sp, PGW_SLOT_CA + b), v);
    dqt_judge(DQT_Q_CA, $sformatf("ch%0d rank%0d sp%0d bit %0d", c, r, sp, b), real'(v),
              real'(q_true_centre[c][r][b]), DQT_TOL_TAPS);
  end
  reg_read(results_addr(c, r, sp, PGW_SLOT_CBT_RECORD), v);
  dqt_judge(DQT_Q_VCA, $sformatf("ch%0d rank%0d sp%0d row", c, r, sp), real'(v & 'h3F),
            real'(q_true_row[c][r]), DQT_TOL_VREF);
endtask

// Reference model over DPI

import "DPI-C" function int pgw_ref_dq_config(
  input int id,
  input int item,
  input int value
);
import "DPI-C" function int pgw_ref_dq_start(
  input int id,
  input int run
);
import "DPI-C" function int pgw_ref_dq_code(
  input int id,
  input int lane,
  input int code
);
import "DPI-C" function int pgw_ref_dq_trial(
  input int id,
  input int vref,
  input int pass_mask
);
import "DPI-C" function int pgw_ref_dq_expect(
  input int id,
  input int what
);
import "DPI-C" function int pgw_ref_dq_eye_run(input int id);
import "DPI-C" function int pgw_ref_dq_eye_window(
  input int id,
  input int index
);
import "DPI-C" function int pgw_ref_dq_result(
  input int id,
  input int what,
  input int index
);

// Model items, runs, expectations and results
localparam integer DQM_CFG_TRIAL = 0;
localparam integer DQM_CFG_MAP = 1;
localparam integer DQM_CFG_ROW_FIRST = 2;
localparam integer DQM_CFG_ROW_LAST = 3;
localparam integer DQM_CFG_SEED = 4;
localparam integer DQM_CFG_COL = 5;
localparam integer DQM_CFG_EYE_REG = 6;
localparam integer DQM_CFG_KIND = 11;
localparam integer DQM_CFG_VREF = 12;
localparam integer DQM_CFG_START = 32;
localparam integer DQM_RUN_DESKEW = 0;
localparam integer DQM_RUN_SWEEP = 1;
localparam integer DQM_RUN_RECENTER = 2;
localparam integer DQM_MISS_MASK = 'hFF;
localparam integer DQM_EXP_VREF = 18;
localparam integer DQM_EXP_PHASE = 19;
localparam integer DQM_EXP_ERROR = 23;
localparam integer DQM_RES_ROW_ENTRY = 4;
localparam integer DQM_RES_EYE_ROW = 5;
localparam integer DQM_RES_EYE_COL = 6;
localparam integer DQM_RES_EYE_MAX = 7;
localparam integer DQM_RES_VREF_CODE = 9;
localparam integer DQM_RES_FINAL = 10;
localparam integer DQM_PRINT_LIMIT = 12;
localparam integer DQM_PHASE_EYE = 2;
localparam integer DQM_PHASE_DONE = 4;
localparam integer DQM_PHASE_FAILED = 5;

// Outcome of a model run
localparam integer DQM_IDLE = 0;
localparam integer DQM_RUNNING = 1;
localparam integer DQM_PASSED = 2;
localparam integer DQM_FAILED = 3;

// Runs of one training in the sequencer's order, per channel
localparam integer DQM_PLAN_MAX = 8;
bit dqt_model_on = 1'b0;

// Group whose eyes close on a channel once its last rank's deskew has passed, or -1
integer dqt_close_group = -1;
integer dqm_plan_step[MAX_CH][DQM_PLAN_MAX];
integer dqm_plan_rank[MAX_CH][DQM_PLAN_MAX];
integer dqm_plan_len[MAX_CH];
integer dqm_pos[MAX_CH];
integer dqm_state[MAX_CH];
integer dqm_sp[MAX_CH];
integer dqm_prints[MAX_CH];
integer dqm_trials[MAX_CH];
integer dqm_attempts[MAX_CH][PGW_NUM_STEPS][MAX_RANK];
integer dqm_outcome[MAX_CH][PGW_NUM_STEPS][MAX_RANK];
integer dqm_error[MAX_CH][PGW_NUM_STEPS][MAX_RANK];

// Codes that each rank's group holds after its last passing run, and the chosen VREF and column
integer dqm_codes[MAX_CH][MAX_RANK][2][PGW_LANES];
integer dqm_vref[MAX_CH][MAX_RANK][2];
integer dqm_col[MAX_CH];
integer dqm_eye_row[MAX_CH][MAX_RANK][2];
integer dqm_eye_col[MAX_CH][MAX_RANK][2];
integer dqm_eye_max[MAX_CH][MAX_RANK][2];
integer dqm_rows[MAX_CH][MAX_RANK][2][64];

function automatic integer dqm_id(input integer c, input integer r);
  return c * 2 + r;
endfunction

// Group that the trials of a record kind train
function automatic integer dqm_group_of_kind(input integer kind);
  return kind == tb_dq_pkg::KIND_RDCAL ? tb_dq_pkg::GROUP_READ : tb_dq_pkg::GROUP_WRITE;
endfunction

task automatic dqm_fail(input integer c, input string what);
  /*verilator no_inline_task*/
  if (dqm_prints[c] < DQM_PRINT_LIMIT) fail(what);
  else errors = errors + 1;
  dqm_prints[c] = dqm_prints[c] + 1;
endtask

// Lay out the runs that STEP_EN asks for, each step for rank 0 and then rank 1
task automatic dqm_plan(input integer c);
  /*verilator no_inline_task*/
  integer s;
  integer r;
  dqm_plan_len[c] = 0;
  for (s = PGW_STEP_RDQ; s <= PGW_STEP_WVREF; s = s + 1) begin
    if (!dqt_step_en[s]) continue;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      dqm_plan_step[c][dqm_plan_len[c]] = s;
      dqm_plan_rank[c][dqm_plan_len[c]] = r;
      dqm_plan_len[c] = dqm_plan_len[c] + 1;
    end
  end
endtask

// Restart the channel's plan at a set point, every group at the codes of a reset
task automatic dqm_restart(input integer c, input integer sp);
  /*verilator no_inline_task*/
  integer r;
  integer g;
  integer l;
  integer s;
  dqm_plan(c);
  dqm_pos[c] = -1;
  dqm_state[c] = DQM_IDLE;
  dqm_sp[c] = sp;
  dqm_col[c] = 64;
  for (r = 0; r < MAX_RANK; r = r + 1) begin
    for (g = 0; g < 2; g = g + 1) begin
      for (l = 0; l < PGW_LANES; l = l + 1) dqm_codes[c][r][g][l] = cfg_default_code;
      dqm_vref[c][r][g] = g == tb_dq_pkg::GROUP_READ ? hv_boot() : vdq_boot();
      dqm_eye_row[c][r][g] = -1;
    end
    for (s = 0; s < PGW_NUM_STEPS; s = s + 1) begin
      dqm_attempts[c][s][r] = 0;
      dqm_outcome[c][s][r] = DQM_IDLE;
      dqm_error[c][s][r] = 0;
    end
  end
endtask

// VREF code of the middle swept row of a group, at which its deskew runs
function automatic integer dqm_middle_code(input integer g);
  if (g == tb_dq_pkg::GROUP_READ) return dqt_hv_code((dqt_rv_first + dqt_rv_last) >> 1);
  return dqt_vdq_code((dqt_wv_first + dqt_wv_last) >> 1);
endfunction

// Configure and start the model for one run of the plan
task automatic dqm_start_run(input integer c, input integer pos);
  /*verilator no_inline_task*/
  integer id;
  integer step;
  integer r;
  integer g;
  integer l;
  integer run;
  id = dqm_id(c, dqm_plan_rank[c][pos]);
  step = dqm_plan_step[c][pos];
  r = dqm_plan_rank[c][pos];
  g = dqt_group(step);
  if (step == PGW_STEP_RDQ || step == PGW_STEP_WDQ) run = DQM_RUN_DESKEW;
  else if (step == PGW_STEP_RVREF && r != 0) run = DQM_RUN_RECENTER;
  else run = DQM_RUN_SWEEP;
  void'(pgw_ref_dq_config(id, DQM_CFG_TRIAL, trial_cfg_value()));
  void'(pgw_ref_dq_config(id, DQM_CFG_KIND, g));
  for (l = 0; l < 5; l = l + 1) void'(pgw_ref_dq_config(id, DQM_CFG_EYE_REG + l, cfg_eye[l]));
  for (l = 0; l < PGW_LANES; l = l + 1)
    void'(pgw_ref_dq_config(id, DQM_CFG_START + l, dqm_codes[c][r][g][l]));
  if (g == tb_dq_pkg::GROUP_READ) begin
    void'(pgw_ref_dq_config(id, DQM_CFG_MAP, cfg_hv_start | (1 << 8)));
    void'(pgw_ref_dq_config(id, DQM_CFG_ROW_FIRST, dqt_rv_first));
    void'(pgw_ref_dq_config(id, DQM_CFG_ROW_LAST, dqt_rv_last));
    void'(pgw_ref_dq_config(id, DQM_CFG_SEED, dqt_rv_seed));
  end else begin
    void'(pgw_ref_dq_config(id, DQM_CFG_MAP, cfg_vdq_start | (1 << 8)));
    void'(pgw_ref_dq_config(id, DQM_CFG_ROW_FIRST, dqt_wv_first));
    void'(pgw_ref_dq_config(id, DQM_CFG_ROW_LAST, dqt_wv_last));
    void'(pgw_ref_dq_config(id, DQM_CFG_SEED, dqt_wv_seed));
  end
  void'(pgw_ref_dq_config(id, DQM_CFG_COL, dqm_col[c]));

  // A deskew runs at the code of the middle swept row, and rank 1's re-centering at rank 0's
  // chosen host VREF. A warm start that skips a step keeps an earlier training's VREF there.
  if (run == DQM_RUN_DESKEW) void'(pgw_ref_dq_config(id, DQM_CFG_VREF, dqm_middle_code(g)));
  else if (run == DQM_RUN_RECENTER && !dqt_warm)
    void'(pgw_ref_dq_config(id, DQM_CFG_VREF, dqm_vref[c][0][tb_dq_pkg::GROUP_READ]));
  else void'(pgw_ref_dq_config(id, DQM_CFG_VREF, -1));
  void'(pgw_ref_dq_start(id, run));
  dqm_pos[c] = pos;
  dqm_state[c] = DQM_RUNNING;
  dqm_trials[c] = 0;
  dqm_attempts[c][step][r] = dqm_attempts[c][step][r] + 1;
  dqm_outcome[c][step][r] = DQM_RUNNING;
  $display("dqt model: ch%0d rank%0d %0s attempt %0d at set point %0d starts at cycle %0d", c, r,
           dqt_step_name(step), dqm_attempts[c][step][r], dqm_sp[c], cyc);
endtask

// Take the model's outcome when a run has ended
task automatic dqm_end_run(input integer c);
  /*verilator no_inline_task*/
  integer id;
  integer step;
  integer r;
  integer g;
  integer l;
  integer phase_error;
  step = dqm_plan_step[c][dqm_pos[c]];
  r = dqm_plan_rank[c][dqm_pos[c]];
  g = dqt_group(step);
  id = dqm_id(c, r);
  phase_error = pgw_ref_dq_expect(id, DQM_EXP_ERROR);
  if (phase_error != 0) begin
    dqm_state[c] = DQM_FAILED;
    dqm_outcome[c][step][r] = DQM_FAILED;
    dqm_error[c][step][r] = phase_error;
  end else begin
    dqm_state[c] = DQM_PASSED;
    dqm_outcome[c][step][r] = DQM_PASSED;
    for (l = 0; l < PGW_LANES; l = l + 1)
      dqm_codes[c][r][g][l] = pgw_ref_dq_result(id, DQM_RES_FINAL, l);
    if (step == PGW_STEP_RDQ || step == PGW_STEP_WDQ) dqm_vref[c][r][g] = dqm_middle_code(g);

    // Close the eyes before the sweep's first probe, so that it starts from the deskewed codes
    if ((step == PGW_STEP_RDQ || step == PGW_STEP_WDQ) && g == dqt_close_group && r == NUM_RANK - 1) begin
      dqt_eyes_closed_ch(c, g);
      $display("dqt model: ch%0d %0s eyes closed at every VREF at cycle %0d", c,
               g == tb_dq_pkg::GROUP_READ ? "read" : "write", cyc);
    end
    if (step == PGW_STEP_RVREF && r == 0 || step == PGW_STEP_WVREF) begin
      dqm_vref[c][r][g] = pgw_ref_dq_result(id, DQM_RES_VREF_CODE, 0);
      dqm_eye_row[c][r][g] = pgw_ref_dq_result(id, DQM_RES_EYE_ROW, 0);
      dqm_eye_col[c][r][g] = pgw_ref_dq_result(id, DQM_RES_EYE_COL, 0);
      dqm_eye_max[c][r][g] = pgw_ref_dq_result(id, DQM_RES_EYE_MAX, 0);
      for (l = 0; l < 64; l = l + 1)
        dqm_rows[c][r][g][l] = pgw_ref_dq_result(id, DQM_RES_ROW_ENTRY, l);
      if (step == PGW_STEP_RVREF) dqm_col[c] = pgw_ref_dq_result(id, DQM_RES_EYE_COL, 0);
    end
  end
  $display("dqt model: ch%0d rank%0d %0s ends %0s (error %0d) after %0d trials at cycle %0d", c,
           r, dqt_step_name(step), phase_error == 0 ? "passed" : "failed", phase_error,
           dqm_trials[c], cyc);
endtask

// Find the run of the plan that a trial of a rank and group belongs to, starting it when needed
function automatic integer dqm_next_pos(input integer c, input integer r, input integer g);
  integer pos;
  pos = dqm_state[c] == DQM_FAILED ? dqm_pos[c] : dqm_pos[c] + 1;
  if (pos < 0) pos = 0;
  if (pos < dqm_plan_len[c] && dqm_plan_rank[c][pos] == r && dqt_group(dqm_plan_step[c][pos]) == g)
    return pos;
  return -1;
endfunction

// Feed one trial record to the model
task automatic dqm_feed(input tb_dq_pkg::dq_trial_t t);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer g;
  integer id;
  integer pos;
  integer l;
  integer rc;
  integer phase;
  integer row;
  integer sp;
  string seen;
  string expected;
  c  = t.ch;
  r  = t.rank;
  g  = dqm_group_of_kind(t.kind);
  id = dqm_id(c, r);
  sp = tb_pkg::dev_get(c, r).sp;
  if (sp != dqm_sp[c]) dqm_restart(c, sp);

  // Skip the short calibration bursts of read gate training and tracking
  if (t.kind == tb_dq_pkg::KIND_RDCAL && t.beats < tb_dq_pkg::MAX_BEATS) return;

  // A trial of another rank or group than the running run's ends the run in a mismatch
  if (dqm_state[c] == DQM_RUNNING &&
      (dqm_plan_rank[c][dqm_pos[c]] != r || dqt_group(dqm_plan_step[c][dqm_pos[c]]) != g)) begin
    dqm_fail(c, $sformatf("ch%0d: a trial of rank %0d, %0s group, while the model runs %0s of rank %0d",
                          c, r, g == tb_dq_pkg::GROUP_READ ? "read" : "write",
                          dqt_step_name(dqm_plan_step[c][dqm_pos[c]]), dqm_plan_rank[c][dqm_pos[c]]));
    dqm_state[c] = DQM_FAILED;
  end
  if (dqm_state[c] != DQM_RUNNING) begin
    pos = dqm_next_pos(c, r, g);
    if (pos < 0) begin
      dqm_fail(c, $sformatf("ch%0d rank%0d: a %0s trial that no planned run expects", c, r,
                            g == tb_dq_pkg::GROUP_READ ? "read" : "write"));
      return;
    end
    dqm_start_run(c, pos);
  end

  // Compare the codes and the VREF with the model's next trial
  expected = "";
  seen = "";
  for (l = 0; l < PGW_LANES; l = l + 1) begin
    expected = {expected, $sformatf(" %0d", pgw_ref_dq_expect(id, l))};
    seen = {seen, $sformatf(" %0d", t.codes[l])};
  end
  expected = {expected, $sformatf(", VREF %0d", pgw_ref_dq_expect(id, DQM_EXP_VREF))};
  seen = {seen, $sformatf(", VREF %0d", t.vref)};
  for (l = 0; l < PGW_LANES; l = l + 1) void'(pgw_ref_dq_code(id, l, t.codes[l]));
  rc = pgw_ref_dq_trial(id, t.vref, t.pass);
  dqm_trials[c] = dqm_trials[c] + 1;
  if ((rc & DQM_MISS_MASK) != 0)
    dqm_fail(c, $sformatf("ch%0d rank%0d %0s trial %0d at cycle %0d differs from the model (0x%0h): codes%0s, model%0s",
                          c, r, dqt_step_name(dqm_plan_step[c][dqm_pos[c]]), dqm_trials[c],
                          t.cycle, rc & DQM_MISS_MASK, seen, expected));

  // Run the eye job when the sweep has ended, then see whether the run has ended
  phase = pgw_ref_dq_expect(id, DQM_EXP_PHASE);
  if (phase == DQM_PHASE_EYE) begin
    row = pgw_ref_dq_eye_run(id);
    $display("dqt model: ch%0d rank%0d eye job after %0d trials chooses row %0d", c, r,
             dqm_trials[c], row);
    phase = pgw_ref_dq_expect(id, DQM_EXP_PHASE);
  end
  if (phase == DQM_PHASE_DONE || phase == DQM_PHASE_FAILED) dqm_end_run(c);
endtask

always @(negedge clk) begin : dqt_model_feed
  if (dqt_model_on) begin
    while (tb_dq_pkg::dq_trials.size() > 0) dqm_feed(tb_dq_pkg::dq_trials.pop_front());
  end
end

// Arm the model and the trial records for one initialization
task automatic dqt_model_arm();
  /*verilator no_inline_task*/
  integer c;
  dqt_warm = 1'b0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    dqm_prints[c] = 0;
    dqm_restart(c, -1);
  end
  tb_dq_pkg::dq_trials.delete();
  tb_dq_pkg::record = 1'b1;
  dqt_model_on = 1'b1;
endtask

task automatic dqt_model_drain();
  /*verilator no_inline_task*/
  repeat (4) @(negedge clk);
  while (tb_dq_pkg::dq_trials.size() > 0) dqm_feed(tb_dq_pkg::dq_trials.pop_front());
endtask

// Rank and group of a channel's last sweep in the plan, the rank negative when there is none
task automatic dqm_last_sweep(output integer r, output integer g);
  /*verilator no_inline_task*/
  r = -1;
  g = tb_dq_pkg::GROUP_READ;
  if (dqt_step_en[PGW_STEP_WVREF]) begin
    r = NUM_RANK - 1;
    g = tb_dq_pkg::GROUP_WRITE;
  end else if (dqt_step_en[PGW_STEP_RVREF]) begin
    r = 0;
  end
endtask

// Check CH_EYE, the row-store window and the map of the engine's last job against the model's
// last sweep of each channel
task automatic dqt_check_eye_windows();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer g;
  integer row;
  integer i;
  integer last;
  integer misses;
  reg [31:0] v;
  dqm_last_sweep(r, g);
  if (r < 0) return;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_EYE), v);
    check_eq($sformatf("ch%0d CH_EYE against the model's last sweep", c), v,
             dqm_eye_row[c][r][g] | (dqm_eye_col[c][r][g] << 8) | (dqm_eye_max[c][r][g] << 16) |
                 (1 << 31));
    for (row = 0; row < ROWS; row = row + 1) begin
      reg_read(eye_rows_addr(c, row), v);
      check_eq($sformatf("ch%0d row-store entry %0d against the model's last sweep", c, row), v,
               dqm_rows[c][r][g][row]);
    end
  end

  // The map holds the filtered map of the job that ended last
  last = -1;
  for (i = eye_events.size() - 1; i >= 0 && last < 0; i = i - 1)
    if (integer'(eye_events[i].kind) == EYE_EV_DONE) last = integer'(eye_events[i].ch);
  if (last < 0) begin
    fail("eye map: no eye job has ended, nothing to check");
    return;
  end
  misses = 0;
  for (i = 0; i < 1024; i = i + 1) begin
    reg_read(PGW_REG_EYE_MAP_BASE + 16'(4 * i), v);
    if (v != 32'(pgw_ref_dq_eye_window(dqm_id(last, r), i))) begin
      if (misses < DQM_PRINT_LIMIT)
        fail($sformatf("eye map word %0d after ch%0d's last job: seen 0x%08h, model 0x%08h", i,
                       last, v, pgw_ref_dq_eye_window(dqm_id(last, r), i)));
      misses = misses + 1;
    end
  end
  $display("dqt eye: CH_EYE and row stores of %0d channels and the map of ch%0d's last job checked, %0d map words differ",
           NUM_CH, last, misses);
endtask

// Check one rank's codes at the PHY and in the devices against the model's runs
task automatic dqt_model_check_rank(input integer c, input integer r, input integer sp);
  /*verilator no_inline_task*/
  integer s;
  integer l;
  integer g;
  for (s = PGW_STEP_RDQ; s <= PGW_STEP_WVREF; s = s + 1) begin
    if (!dqt_step_en[s]) continue;
    if (dqm_outcome[c][s][r] != DQM_PASSED)
      fail($sformatf("ch%0d rank%0d: the model's %0s did not pass at set point %0d (outcome %0d, %0d attempts)",
                     c, r, dqt_step_name(s), sp, dqm_outcome[c][s][r], dqm_attempts[c][s][r]));
  end
  if (dqm_sp[c] != sp)
    fail($sformatf("ch%0d: the model's last runs were at set point %0d, expected %0d", c,
                   dqm_sp[c], sp));
  for (l = 0; l < PGW_LANES; l = l + 1) begin
    g = tb_dq_pkg::GROUP_READ;
    if (dqt_step_en[PGW_STEP_RDQ] || dqt_step_en[PGW_STEP_RVREF])
      check_eq($sformatf("ch%0d rank%0d phy_rdq_code lane %0d against the model", c, r, l),
               dqt_phy_rdq(c, r, l), dqm_codes[c][r][g][l]);
    g = tb_dq_pkg::GROUP_WRITE;
    if (dqt_step_en[PGW_STEP_WDQ] || dqt_step_en[PGW_STEP_WVREF])
      check_eq($sformatf("ch%0d rank%0d phy_wdq_code lane %0d against the model", c, r, l),
               dqt_phy_wdq(c, r, l), dqm_codes[c][r][g][l]);
  end
  if (r == 0 && dqt_step_en[PGW_STEP_RVREF])
    check_eq($sformatf("ch%0d phy_hvref_code against the model", c), dqt_phy_hvref(c),
             dqm_vref[c][0][tb_dq_pkg::GROUP_READ]);
  if (dqt_step_en[PGW_STEP_WVREF])
    check_eq($sformatf("ch%0d rank%0d VREF(DQ) in FSP %0d against the model", c, r, sp),
             dqt_dev_vdq(c, r, sp), dqm_vref[c][r][tb_dq_pkg::GROUP_WRITE]);
endtask

// Tests

// Steps that a test trains: up to +upto=N of the DQ steps, or every step with +full
function automatic [31:0] dqt_test_steps();
  integer upto;
  reg [31:0] v;
  if (!$value$plusargs("upto=%d", upto)) upto = PGW_STEP_WVREF;
  v = dqt_steps_upto(upto);
  if ($test$plusargs("cbt") || $test$plusargs("full")) v = v | 32'h002;
  if ($test$plusargs("full")) v = v | 32'h100;
  return v;
endfunction

// Check every channel of a passing run, the accuracy as well when judge is set
task automatic dqt_check_run(input integer sp, input bit judge);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  dqt_model_drain();
  wl_model_drain();
  if (dqt_step_en[PGW_STEP_CBT] && judge) begin
    q_true_sp = sp;
    phy_query();
    query_true_rows();
    q_true_sp = -1;
  end
  for (c = 0; c < NUM_CH; c = c + 1) begin
    dqt_check_trained_ch(c, sp, judge);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      // The oscillator baseline moves the gate and the sampler to the edge it acquires, so a run
      // with step 8 leaves the leveling codes to the leveling tests
      if (dqt_step_en[PGW_STEP_WLVL] && dqt_step_en[PGW_STEP_GATE] && !dqt_step_en[PGW_STEP_OSC])
        wl_check_rank(c, r, sp, judge);
      if (judge && dqt_step_en[PGW_STEP_CBT]) dqt_judge_cbt(c, r, sp);
    end
  end
  dqt_check_eye_windows();
endtask

// Fold the leveling model's accuracy counts into this test's
task automatic dqt_take_wl_accuracy();
  /*verilator no_inline_task*/
  dqt_eyes[DQT_Q_WDQS] = wl_eyes[0];
  dqt_misses[DQT_Q_WDQS] = wl_misses[0];
  dqt_eyes[DQT_Q_GATE] = wl_eyes[1];
  dqt_misses[DQT_Q_GATE] = wl_misses[1];
endtask

// Train the DQ steps on freshly drawn eyes, one cold start per run, the model comparing every
// trial, and with +judge hold every trained code and VREF to the accuracy target
task automatic test_dqt_train();
  /*verilator no_inline_task*/
  integer runs;
  integer run;
  bit judge;
  if (!$value$plusargs("runs=%d", runs)) runs = 1;
  judge = $test$plusargs("judge");
  dqt_clear_accuracy();
  wl_eyes[0] = 0;
  wl_eyes[1] = 0;
  wl_misses[0] = 0;
  wl_misses[1] = 0;
  for (run = 0; run < runs; run = run + 1) begin
    dqt_config_values(judge ? DQT_BOOT_BELOW : 0);
    $display("dqt_train: run %0d of %0d at set point %0d", run + 1, runs, cfg_sp);
    wl_draw(run, cfg_sp);
    dqt_cold_start(dqt_test_steps());
    wait_inits();
    print_times();
    dqt_check_run(cfg_sp, judge);
  end
  dqt_model_on = 1'b0;
  wl_model_on = 1'b0;
  dqt_take_wl_accuracy();
  if (judge) begin
    dqt_report_accuracy(DQT_Q_RDQ, DQT_Q_VDQ);
    if (!dqt_step_en[PGW_STEP_OSC]) dqt_report_accuracy(DQT_Q_WDQS, DQT_Q_GATE);
    if (dqt_step_en[PGW_STEP_CBT]) dqt_report_accuracy(DQT_Q_CA, DQT_Q_VCA);
  end
endtask

// Measure a cold start that trains both set points with every step on every channel
task automatic test_dqt_budget();
  /*verilator no_inline_task*/
  integer c;
  integer start;
  integer last;
  reg [NUM_CH-1:0] seen;
  reg [31:0] v;
  dqt_config_values();
  cfg_sp = 1;
  wl_draw(0, 1);
  dqt_cold_start(DQT_STEP_EN_FULL);
  start = cyc;
  seen = '0;
  last = start;
  while (seen != {NUM_CH{1'b1}} && cyc - start < max_cycles) begin
    @(negedge clk);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!seen[c] && mc_dfi_init_complete[c] === 1'b1) begin
        seen[c] = 1'b1;
        last = cyc;
        $display("dqt_budget: ch%0d completes %0d DFI clocks after the initialization request", c,
                 cyc - start);
      end
    end
  end
  wait_inits();
  print_times();
  $display("dqt_budget: full training of both set points took %0d DFI clocks (limit %0d)",
           last - start, DQT_FULL_LIMIT);
  if (last - start > DQT_FULL_LIMIT)
    fail($sformatf("full training took %0d DFI clocks, more than %0d", last - start,
                   DQT_FULL_LIMIT));
  dqt_check_run(1, 1'b0);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE.TRAINED", c), (v >> 24) & 3, 3);
  end
endtask

// Check a channel whose run failed in a DQ step, with every code back at its default
task automatic dqt_check_failed_ch(input integer c, input integer step, input integer err,
                                   input integer retries, input bit aborted);
  /*verilator no_inline_task*/
  integer r;
  integer f;
  reg [31:0] v;
  reg [31:0] irq_status;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
           PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 1, aborted, retries, err, step, 0, cfg_sp));
  reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
  check_eq($sformatf("ch%0d CH_STEP_STATUS of step %0d", c, step), (v >> (2 * step)) & 3,
           PGW_SST_FAILED);
  for (f = PGW_STEP_WLVL; f < step; f = f + 1)
    check_eq($sformatf("ch%0d CH_STEP_STATUS of step %0d", c, f), (v >> (2 * f)) & 3,
             dqt_step_en[f] ? PGW_SST_OK : PGW_SST_DISABLED);
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  if (!irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit clear", c));
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    reg_read(results_addr(c, r, cfg_sp, PGW_SLOT_VALID), v);
    check_eq($sformatf("ch%0d rank%0d sp%0d results slot 63", c, r, cfg_sp), v, 0);

    // The devices keep the VREF(DQ) of the step start, which the write deskew leaves at the
    // middle swept row
    for (f = 0; f < 2; f = f + 1)
      check_eq($sformatf("ch%0d rank%0d VREF(DQ) of FSP copy %0d", c, r, f), dqt_dev_vdq(c, r, f),
               (f == cfg_sp && step == PGW_STEP_WVREF && dqt_step_en[PGW_STEP_WDQ]) ?
               dqm_middle_code(tb_dq_pkg::GROUP_WRITE) : vdq_boot());
    check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), tb_pkg::dev_get(c, r).cbt, 0);
  end
  wl_check_devices(c);
  check_phy_codes(c);
endtask

// Corner cases of one DQ step (+step=N): eyes wider than the range (+case=wide), no pass at any
// VREF (+case=no_pass) and a pass island beside every eye (+case=island)
task automatic test_dqt_corner();
  /*verilator no_inline_task*/
  string kind;
  integer c;
  integer r;
  integer l;
  integer g;
  bit sweep;
  reg [31:0] step_en;
  dqt_config_values();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 0;
  if (!$value$plusargs("case=%s", kind)) kind = "wide";
  g = dqt_group(dqt_step);
  sweep = dqt_step == PGW_STEP_RVREF || dqt_step == PGW_STEP_WVREF;
  wl_draw(0, cfg_sp);

  // A deskew runs at a swept row, so the eyes of a sweep with no pass close only once its deskew has
  // passed on every rank, unless +no_deskew leaves the deskew out
  step_en = dqt_steps_upto(dqt_step);
  if (kind == "no_pass" && sweep && $test$plusargs("no_deskew"))
    step_en = step_en & ~(32'h1 << (dqt_step - 1));
  $display("dqt_corner: %0s eyes in %0s at set point %0d", kind, dqt_step_name(dqt_step), cfg_sp);
  do_reset(8);
  record_power_on_vref();
  eyes_normal();
  dqt_draw_eyes();
  dqt_close_group = -1;
  if (kind == "wide") dqt_eyes_wide(g);
  else if (kind == "island") dqt_eyes_island(g);
  else if (sweep && step_en[dqt_step-1]) dqt_close_group = g;
  else dqt_eyes_closed(g);
  dqt_write_config(step_en);
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  select_sp(cfg_sp);
  set_table_valid();
  clear_monitor(1'b1);
  wl_model_arm(cfg_sp);
  dqt_model_arm();
  request_init_all(cfg_sp);
  wait_inits();
  dqt_model_drain();
  wl_model_drain();
  if (kind == "no_pass") begin
    expect_defaults();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        if (dqm_outcome[c][dqt_step][r] == DQM_FAILED)
          check_eq($sformatf("ch%0d rank%0d error of the model's last %0s", c, r,
                             dqt_step_name(dqt_step)), dqm_error[c][dqt_step][r], PGW_ERR_NO_PASS);
      end
      if (dqm_outcome[c][dqt_step][0] != DQM_FAILED)
        fail($sformatf("ch%0d: the model's %0s of rank 0 did not fail", c, dqt_step_name(dqt_step)));

      // The sweep must have started from the codes of a passing deskew on every rank
      if (dqt_close_group >= 0) begin
        for (r = 0; r < NUM_RANK; r = r + 1)
          if (dqm_outcome[c][dqt_step-1][r] != DQM_PASSED)
            fail($sformatf("ch%0d rank%0d: the model's %0s did not pass", c, r,
                           dqt_step_name(dqt_step - 1)));
      end
      check_eq($sformatf("ch%0d attempts of %0s on rank 0", c, dqt_step_name(dqt_step)),
               dqm_attempts[c][dqt_step][0], cfg_retry + 1);
      dqt_check_failed_ch(c, dqt_step, PGW_ERR_NO_PASS, cfg_retry, 1'b0);
    end
  end else begin
    dqt_clear_accuracy();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      dqt_check_trained_ch(c, cfg_sp, kind == "island");

      // A deskew of an eye wider than the range clips at both ends and centres every lane at 63
      if (kind == "wide" && !sweep) begin
        for (r = 0; r < NUM_RANK; r = r + 1)
        for (l = 0; l < PGW_LANES; l = l + 1)
        check_eq($sformatf("ch%0d rank%0d lane %0d code of the wide eye", c, r, l),
                 g == tb_dq_pkg::GROUP_READ ? dqt_phy_rdq(c, r, l) : dqt_phy_wdq(c, r, l), 63);
      end
    end
    if (kind == "island") dqt_report_accuracy(g == tb_dq_pkg::GROUP_READ ? DQT_Q_RDQ : DQT_Q_WDQ,
                                              g == tb_dq_pkg::GROUP_READ ? DQT_Q_RDQ : DQT_Q_WDQ);
  end
  dqt_close_group = -1;
  dqt_model_on = 1'b0;
  wl_model_on = 1'b0;
endtask

// Wait until every channel runs a DQ step on a rank with at least a number of model trials in it
task automatic dqt_wait_in_step(input integer step, input integer rank, input integer trials,
                                output reg [NUM_CH-1:0] reached);
  /*verilator no_inline_task*/
  integer c;
  integer n;
  reached = '0;
  n = 0;
  while (reached != {NUM_CH{1'b1}} && n < max_cycles) begin
    @(negedge clk);
    n = n + 1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!reached[c] && dqm_state[c] == DQM_RUNNING && dqm_plan_step[c][dqm_pos[c]] == step &&
          dqm_plan_rank[c][dqm_pos[c]] == rank && dqm_trials[c] >= trials)
        reached[c] = 1'b1;
    end
  end
endtask

// Stop a DQ step (+step=N) of rank 0 by a software abort (+mode=abort) or its watchdog
// (+mode=watchdog, +wdog=N clocks), and check that it leaves the devices and codes as they were
task automatic test_dqt_stop();
  /*verilator no_inline_task*/
  string mode;
  integer c;
  integer n;
  integer bound;
  integer target[MAX_CH];
  reg [NUM_CH-1:0] aborted;
  dqt_config_values();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 0;
  if (!$value$plusargs("mode=%s", mode)) mode = "abort";
  if (mode == "watchdog") begin
    if (!$value$plusargs("wdog=%d", bound)) bound = 3000;
    cfg_wdog[dqt_step] = bound;
    $display("dqt_stop: WDOG[%0d] %0d clocks, %0d retries", dqt_step, bound, cfg_retry);
  end
  wl_draw(0, cfg_sp);
  dqt_cold_start(dqt_steps_upto(dqt_step));

  // A retry after a watchdog expiry starts the step again, which the model does not follow
  if (mode == "watchdog") begin
    dqt_model_on = 1'b0;
    tb_dq_pkg::record = 1'b0;
  end
  if (mode == "abort") begin
    for (c = 0; c < NUM_CH; c = c + 1) target[c] = $urandom_range(2, 40);
    aborted = '0;
    n = 0;
    while (aborted != {NUM_CH{1'b1}} && n < max_cycles) begin
      @(negedge clk);
      n = n + 1;
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (!aborted[c] && dqm_state[c] == DQM_RUNNING && dqm_plan_step[c][dqm_pos[c]] == dqt_step
            && dqm_plan_rank[c][dqm_pos[c]] == 0 && dqm_trials[c] >= target[c]) begin
          $display("dqt_stop: abort ch%0d in %0s after %0d trials at cycle %0d", c,
                   dqt_step_name(dqt_step), dqm_trials[c], cyc);
          reg_write(PGW_REG_ABORT, 32'(1 << c));
          aborted[c] = 1'b1;
        end
      end
    end
    if (aborted != {NUM_CH{1'b1}})
      fail($sformatf("dqt_stop: not every channel reached %0s, aborted %b", dqt_step_name(dqt_step),
                     aborted));
  end
  wait_inits();
  dqt_model_on = 1'b0;
  wl_model_on = 1'b0;
  expect_defaults();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (mode == "abort") dqt_check_failed_ch(c, dqt_step, PGW_ERR_ABORTED, 0, 1'b1);
    else dqt_check_failed_ch(c, dqt_step, PGW_ERR_WATCHDOG, cfg_retry, 1'b0);
  end
endtask

// Reset the block during a DQ step (+step=N), with an APB access and init_start in the first
// clock after the reset, then reload the table and train to the end
task automatic test_dqt_reset();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer f;
  reg [NUM_CH-1:0] reached;
  reg [31:0] v;
  bit err;
  dqt_config_values();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 0;
  wl_draw(0, cfg_sp);
  dqt_cold_start(dqt_steps_upto(dqt_step));
  dqt_wait_in_step(dqt_step, 0, $urandom_range(2, 30), reached);
  if (reached != {NUM_CH{1'b1}})
    fail($sformatf("dqt_reset: not every channel reached %0s, reached %b", dqt_step_name(dqt_step),
                   reached));
  $display("dqt_reset: reset in %0s at cycle %0d", dqt_step_name(dqt_step), cyc);
  forbid_complete = '1;
  reset_to_first_edge(5);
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
  for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 0;

  // The devices come out of reset with their default VREF(DQ), the host VREF code at zero
  repeat (20) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (f = 0; f < 2; f = f + 1)
        check_eq($sformatf("ch%0d rank%0d VREF(DQ) of FSP copy %0d after reset", c, r, f),
                 dqt_dev_vdq(c, r, f), tb_pkg::VREF_DEFAULT);
      for (f = 0; f < PGW_LANES; f = f + 1) begin
        check_eq($sformatf("ch%0d rank%0d phy_rdq_code lane %0d after reset", c, r, f),
                 dqt_phy_rdq(c, r, f), PGW_RST_DEFAULT_CODE);
        check_eq($sformatf("ch%0d rank%0d phy_wdq_code lane %0d after reset", c, r, f),
                 dqt_phy_wdq(c, r, f), PGW_RST_DEFAULT_CODE);
      end
    end
    check_eq($sformatf("ch%0d phy_hvref_code after reset", c), dqt_phy_hvref(c), 0);
  end
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL.TABLE_VALID after reset", v[PGW_CTRL_TABLE_VALID], 0);

  // Reload and let the held request through
  dqt_write_config(dqt_steps_upto(dqt_step));
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  clear_monitor(1'b1);
  wl_model_arm(cfg_sp);
  dqt_model_arm();
  set_table_valid();
  repeat ($urandom_range(0, 50)) @(posedge clk);
  forbid_complete = '0;
  mc_force_start <= '0;
  wait_complete_all(max_cycles);
  dqt_check_run(cfg_sp, 1'b0);
  dqt_model_on = 1'b0;
  wl_model_on = 1'b0;
endtask

// Train cold, then retrain warm with every rank at four times the nominal refresh rate (+rate=N
// for another MR4 value), checking the REFab of every rank against the owed count
task automatic test_dqt_refresh();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer rate;
  integer q;
  integer weight;
  integer limit;
  integer refs;
  integer returns;
  integer returns_start[MAX_CH][MAX_RANK];
  reg [31:0] step_en;
  cbt2d_t m;
  dqt_config_values();
  if (!$value$plusargs("rate=%d", rate)) rate = 5;
  step_en = dqt_test_steps() & ~32'h100;
  limit = table_entry(DQT_TBL_REF_POSTPONE) & 'hF;
  if ($value$plusargs("postpone=%d", limit)) begin
    tb_pkg::tbl[DQT_TBL_REF_POSTPONE] = limit;
  end
  wl_draw(0, cfg_sp);

  // Train cold, which sends no refresh
  $display("dqt_refresh: cold start at set point %0d, STEP_EN 0x%03h", cfg_sp, step_en);
  dqt_cold_start(step_en);
  dqt_ref_arm(1 << 30, 1 << 30);
  wait_inits();
  dqt_check_run(cfg_sp, 1'b0);
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  check_eq($sformatf("ch%0d rank%0d REFab in the cold start", c, r), dqt_ref_count[c][r], 0);
  dqt_ref_armed = 1'b0;

  // Retrain warm at the new rate
  q = timing(cfg_sp, PGW_T_REFI) / 4;
  if (q == 0) q = 1;
  weight = (rate >= 5) ? 4 : (rate == 4) ? 2 : 1;
  for (c = 0; c < NUM_CH; c = c + 1) set_ref_rate_all(c, rate);
  reg_write(PGW_REG_TABLE_BASE + 16'(4 * DQT_TBL_REF_POSTPONE), 32'(limit));
  reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_RETRAIN)));
  clear_irq();
  clear_monitor(1'b0);
  wl_model_arm(cfg_sp);
  dqt_model_arm();
  dqt_warm = 1'b1;
  $display("dqt_refresh: warm retrain with MR4 refresh rate %0d, interval %0d clocks, postponement limit %0d",
           rate, 4 * q / weight, limit);
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1) returns_start[c][r] = cbt_returns[c][r];
  request_init_all(cfg_sp);
  while (mc_dfi_init_start[0] !== 1'b1) @(negedge clk);
  while (mc_dfi_init_start[0] !== 1'b0) @(negedge clk);
  dqt_ref_arm(4 * q / weight, limit);
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  tb_dq_pkg::dq_get(c, r).ref_arm(0.0, tb_pkg::dev_get(c, r).cycle);
  wait_inits();
  dqt_check_run(cfg_sp, 1'b0);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      refs = dqt_ref_count[c][r];
      $display("dqt_refresh: ch%0d rank%0d %0d REFab, longest gap %0d clocks, at most %0d owed, %0d owed at the end (device model: %0d REFab, at most %0.2f owed)",
               c, r, refs, dqt_ref_gap_max[c][r], dqt_ref_owed_max[c][r],
               dqt_ref_owed(c, r, dqt_ref_last[c][r]), tb_dq_pkg::dq_get(c, r).ref_count,
               tb_dq_pkg::dq_get(c, r).ref_owed_max);
      if (refs == 0) fail($sformatf("ch%0d rank%0d got no REFab in the warm retrain", c, r));
    end
  end

  // Count the returns to CBT after a refresh, which an owed count past the limit needs
  returns = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      $display("dqt_refresh: ch%0d rank%0d left CBT for refresh %0d times", c, r,
               cbt_returns[c][r] - returns_start[c][r]);
      returns = returns + cbt_returns[c][r] - returns_start[c][r];
    end
  end
  if ((step_en & 32'h2) != 0 && rate >= 5 && returns == 0)
    fail("command bus training never left CBT for refresh at four times the nominal rate");

  // Replay each rank's warm CBT through the reference model, one session across its leaves
  if ((step_en & 32'h2) != 0) begin
    cbt2d_expect_from_pulses();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        cbt2d_analyse(c, r, m);
        if (m.sessions != 1)
          fail($sformatf("ch%0d rank%0d: %0d CBT sessions in the model, expected 1", c, r,
                         m.sessions));
        if (m.mismatches != 0)
          fail($sformatf("ch%0d rank%0d: %0d CBT pulses differ from the model", c, r,
                         m.mismatches));
        cbt2d_check_results(c, r, cfg_sp, m);
      end
    end
    if ($test$plusargs("leave_cover")) cbt2d_check_leave_cover();
  end
  dqt_ref_armed = 1'b0;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  tb_dq_pkg::dq_get(c, r).ref_armed = 1'b0;
  dqt_model_on = 1'b0;
  wl_model_on = 1'b0;
endtask

// Train both set points cold, then restore each and compare every DQ code and VREF with its slot
task automatic test_dqt_restore();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer l;
  integer sp;
  integer rdcal[MAX_CH][MAX_RANK];
  reg [31:0] v;
  dqt_config_values();
  cfg_sp = 1;
  wl_draw(0, 1);
  $display("dqt_restore: train both set points");
  dqt_cold_start(DQT_STEP_EN_DQ);
  wait_inits();
  dqt_check_run(1, 1'b0);
  save_results(0);
  save_results(1);
  dqt_model_on = 1'b0;
  wl_model_on = 1'b0;
  for (sp = 0; sp < 2; sp = sp + 1) begin
    $display("dqt_restore: restore set point %0d", sp);
    for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1) rdcal[c][r] = tb_dq_pkg::dq_get(c, r).rdcal_count;
    clear_irq();
    select_sp(sp);
    request_init_all(sp);
    wait_inits();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
      check_eq($sformatf("ch%0d CH_STEP_STATUS steps 4 to 7 after the restore", c), (v >> 8) & 'hFF, 0);
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        check_eq($sformatf("ch%0d rank%0d read calibration bursts during the restore", c, r),
                 tb_dq_pkg::dq_get(c, r).rdcal_count - rdcal[c][r], 0);
        for (l = 0; l < PGW_LANES; l = l + 1) begin
          check_eq($sformatf("ch%0d rank%0d sp%0d restored read DQ lane %0d", c, r, sp, l),
                   dqt_phy_rdq(c, r, l), saved_set[c][r][sp][PGW_SLOT_RDQ+l]);
          check_eq($sformatf("ch%0d rank%0d sp%0d restored write DQ lane %0d", c, r, sp, l),
                   dqt_phy_wdq(c, r, l), saved_set[c][r][sp][PGW_SLOT_WDQ+l]);
        end
        check_eq($sformatf("ch%0d rank%0d sp%0d restored VREF(DQ) in FSP %0d", c, r, sp, sp),
                 dqt_dev_vdq(c, r, sp), saved_set[c][r][sp][PGW_SLOT_VREF_DQ]);
      end
      check_eq($sformatf("ch%0d sp%0d restored host VREF", c, sp), dqt_phy_hvref(c),
               saved_set[c][0][sp][PGW_SLOT_HVREF]);
    end
    check_results_saved(0, "after the restore");
    check_results_saved(1, "after the restore");
  end
endtask

task automatic run_dqt_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "dqt_train": test_dqt_train();
    "dqt_budget": test_dqt_budget();
    "dqt_corner": test_dqt_corner();
    "dqt_stop": test_dqt_stop();
    "dqt_reset": test_dqt_reset();
    "dqt_refresh": test_dqt_refresh();
    "dqt_restore": test_dqt_restore();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
