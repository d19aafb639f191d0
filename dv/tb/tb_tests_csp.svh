// CS pattern tests

// Eye cases of set point 1
localparam integer CSP_MISS_PRIMING = 1;
localparam integer CSP_INVERT_CA = 2;

// Pulse totals of one training
integer csp_cs_pulses;
integer csp_locked[4];
integer csp_masks_first;
integer csp_masks_second;
integer csp_primes_missed;
integer csp_inverted;
integer csp_printed;

task automatic csp_clear();
  /*verilator no_inline_task*/
  integer k;
  csp_cs_pulses = 0;
  for (k = 0; k < 4; k = k + 1) csp_locked[k] = 0;
  csp_masks_first = 0;
  csp_masks_second = 0;
  csp_primes_missed = 0;
  csp_inverted = 0;
  csp_printed = 0;
endtask

function automatic string csp_kind_name(input integer kind);
  case (kind)
    CBT2D_KIND_SCORED: return "scored";
    CBT2D_KIND_PRIMING: return "priming";
    CBT2D_KIND_UNSCORED: return "unscored";
    default: return "CA trial";
  endcase
endfunction

// Walk one rank's CS pulses after cbt2d_analyse has named their kinds
task automatic csp_walk(input integer c, input integer r);
  /*verilator no_inline_task*/
  integer idx[$];
  integer tix[$];
  integer i;
  integer k;
  integer n;
  integer kind;
  integer lanes;
  pulse_t pl;
  tb_pkg::cbt_trial_t trial;
  for (i = 0; i < pulses.size(); i = i + 1)
  if (integer'(pulses[i].ch) == c && integer'(pulses[i].rank) == r) idx.push_back(i);
  for (i = 0; i < tb_pkg::cbt_trials.size(); i = i + 1)
  if (integer'(tb_pkg::cbt_trials[i].ch) == c && integer'(tb_pkg::cbt_trials[i].rank) == r)
    tix.push_back(i);
  n = (idx.size() < tix.size()) ? idx.size() : tix.size();
  for (k = 0; k < n; k = k + 1) begin
    pl = pulses[idx[k]];
    trial = tb_pkg::cbt_trials[tix[k]];
    if (!cbt2d_pulse_kind.exists(idx[k])) begin
      fail($sformatf("ch%0d rank%0d pulse %0d was not replayed in the model", c, r, k));
      continue;
    end
    kind = cbt2d_pulse_kind[idx[k]];
    if (kind == CBT2D_KIND_CA) continue;
    lanes = cbt2d_feedback(pl.lanes);
    csp_cs_pulses = csp_cs_pulses + 1;

    // A missed pulse leaves the device's last capture on the lanes
    if (!trial.cs_pass && trial.captured != lanes)
      fail($sformatf("ch%0d rank%0d pulse %0d at cycle %0d: the PHY presents lanes %b, the device holds %b",
                     c, r, k, integer'(pl.cyc), 6'(lanes), 6'(trial.captured)));

    // Tally the cases that the rule is for
    if (kind == CBT2D_KIND_PRIMING && !trial.cs_pass) csp_primes_missed = csp_primes_missed + 1;
    if (trial.cs_pass && trial.pass_mask != 'h3F) csp_inverted = csp_inverted + 1;
    if (cbt2d_pulse_mask[idx[k]] == 'h15) csp_masks_first = csp_masks_first + 1;
    if (cbt2d_pulse_mask[idx[k]] == 'h2A) csp_masks_second = csp_masks_second + 1;

    // Check the pattern against the lanes' value
    if (integer'(pl.pattern) == lanes) begin
      csp_locked[kind] = csp_locked[kind] + 1;
      if (csp_printed < 8)
        fail($sformatf("ch%0d rank%0d pulse %0d at cycle %0d (%0s, %0s) carries %b, the value of the lanes",
                       c, r, k, integer'(pl.cyc), csp_kind_name(kind),
                       cbt2d_phase_name(cbt2d_pulse_phase[idx[k]]), pl.pattern));
      csp_printed = csp_printed + 1;
    end
  end
endtask

// Replay the pulses made at one set point's clock and walk them
task automatic csp_replay(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  cbt2d_t m;
  if (sp == 1) clk_expect_start_sp1();
  else cbt2d_expect_cold_start();
  clk_pulses_keep(sp);
  cbt2d_pulse_phase.delete();
  cbt2d_pulse_kind.delete();
  cbt2d_pulse_mask.delete();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cbt2d_analyse(c, r, m);
      if (m.mismatches != 0)
        fail($sformatf("ch%0d rank%0d set point %0d: %0d CBT pulses differ from the model", c, r,
                       sp, m.mismatches));
      if (!m.complete)
        fail($sformatf("ch%0d rank%0d set point %0d: the model's run did not complete", c, r, sp));
      csp_walk(c, r);
    end
  end
  clk_pulses_restore();
  clk_start_set = 1'b0;
endtask

// Check every rank's CS code against the device model's true centre
task automatic csp_accuracy(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer code;
  integer centre;
  reg [31:0] v;
  q_true_sp = sp;
  phy_query();
  q_true_sp = -1;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      reg_read(results_addr(c, r, sp, PGW_SLOT_CS), v);
      code = integer'(v);
      centre = q_true_centre[c][r][EYE_CS];
      $display("csp: ch%0d rank%0d set point %0d CS %0d, true centre %0d", c, r, sp, code, centre);
      if (code - centre > ACCURACY_TAPS || centre - code > ACCURACY_TAPS)
        fail($sformatf("ch%0d rank%0d set point %0d CS %0d, more than %0d taps from the true centre %0d",
                       c, r, sp, code, ACCURACY_TAPS, centre));
    end
  end
endtask

// Draw the eyes of one training. Set point 0 keeps every eye around the default code. At set
// point 1 the CS eye leaves out the default code for CSP_MISS_PRIMING, and the CA bits in invert
// have their eyes away from it for CSP_INVERT_CA, so the device captures them inverted at the
// step-start codes.
task automatic csp_eyes(input integer cases, input integer invert);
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
        width = $urandom_range(36, 44);
        centre = cfg_default_code - 3 + $urandom_range(0, 6);
        if ((b == EYE_CS && (cases & CSP_MISS_PRIMING) != 0) ||
            (b < PGW_CA_W && (cases & CSP_INVERT_CA) != 0 && invert[b])) begin
          centre = width / 2 + 8 + $urandom_range(0, 6);
          centre = cfg_default_code + (($urandom_range(0, 1) == 0) ? -centre : centre);
        end
        add_eye(c, r, b, 1, centre, width, eye_vref_centre(), 127);
      end
    end
  end
  apply_eyes();
endtask

function automatic string csp_case_name(input integer cases);
  case (cases)
    CSP_MISS_PRIMING: return "missed priming";
    CSP_INVERT_CA: return "inverted CA";
    default: return "missed priming and inverted CA";
  endcase
endfunction

// One cold start naming set point 1 with one CS_PATTERN and one eye case
task automatic csp_train(input integer pattern, input integer cases, input integer invert);
  /*verilator no_inline_task*/
  integer k;
  integer n;
  integer locked;
  cfg_cs_pattern = pattern;
  cfg_sp = 1;
  cfg_seed_code = cfg_default_code;
  $display("csp_patterns: CS_PATTERN 0x%02h, %0s%0s at set point 1", pattern,
           csp_case_name(cases), (cases & CSP_INVERT_CA) ? $sformatf(" (bits %b)", 6'(invert)) : "");
  csp_eyes(cases, invert);

  // Bring the clock back to set point 0 first, because the switch of a reset at set point 1
  // would land in the clock checks of the next start
  if (clk_sp_cur !== 1'b0) begin
    do_reset(8);
    n = 0;
    while (clk_sp_cur !== 1'b0 && n < 20000) begin
      @(posedge clk);
      n = n + 1;
    end
    if (clk_sp_cur !== 1'b0) fail("the clock did not return to set point 0 after a reset");
    repeat (20) @(posedge clk);
  end
  clk_cold_start_sp1();

  // Walk the pulses of both set points before any check takes time, because the clock monitor
  // tags the pulses again while they are filtered
  locked = 0;
  csp_clear();
  csp_replay(0);
  $display("csp_patterns: set point 0, %0d CS pulses, masks 0x15 %0d and 0x2A %0d", csp_cs_pulses,
           csp_masks_first, csp_masks_second);
  for (k = 0; k < 3; k = k + 1) locked = locked + csp_locked[k];
  csp_clear();
  csp_replay(1);
  $display("csp_patterns: set point 1, %0d CS pulses, %0d priming pulses missed, %0d captures with inverted CA bits, masks 0x15 %0d and 0x2A %0d",
           csp_cs_pulses, csp_primes_missed, csp_inverted, csp_masks_first, csp_masks_second);
  for (k = 0; k < 3; k = k + 1) locked = locked + csp_locked[k];

  // Check the training, then the CS pulses and the cases that set point 1 was drawn for
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  csp_accuracy(0);
  csp_accuracy(1);
  if (locked != 0)
    fail($sformatf("CS_PATTERN 0x%02h: %0d CS pulses carry the lanes' value", pattern, locked));
  if (csp_cs_pulses == 0) fail("no CS pulse was walked at set point 1");
  if ((cases & CSP_MISS_PRIMING) != 0 && csp_primes_missed == 0)
    fail("no priming pulse was missed at set point 1");
  if ((cases & CSP_INVERT_CA) != 0 && csp_inverted == 0)
    fail("no CS pulse was captured with inverted CA bits at set point 1");
endtask

// Train with a spread of CS_PATTERN values, each with a missed priming pulse, CA bits captured
// inverted, or both. +random sets the number of drawn patterns after 0x00, 0x3F, 0x15 and 0x2A,
// and +every_case trains each pattern in every case instead of one case in turn.
task automatic test_csp_patterns();
  /*verilator no_inline_task*/
  integer patterns[$];
  integer extra;
  integer i;
  integer cases;
  integer invert;
  bit every_case;
  config_random();
  if ($value$plusargs("rows=%d", i)) cfg_row_last = cfg_row_first + i - 1;
  if (!$value$plusargs("random=%d", extra)) extra = 2;
  every_case = $test$plusargs("every_case");
  patterns = '{'h00, 'h3F, 'h15, 'h2A};
  for (i = 0; i < extra; i = i + 1) patterns.push_back($urandom_range(0, 63));
  $display("csp_patterns: %0d patterns, rows %0d to %0d, %0s", patterns.size(), cfg_row_first,
           cfg_row_last, every_case ? "every case" : "one case each");
  foreach (patterns[i]) begin
    for (cases = 1; cases <= 3; cases = cases + 1) begin
      if (!every_case && cases != i % 3 + 1) continue;

      // Invert every CA bit or a drawn set of bits, taking turns so that both eye cases get both
      invert = 'h3F;
      if ((i + cases) % 2 == 1) invert = $urandom_range(1, 62);
      csp_train(patterns[i], cases, invert);
    end
  end
endtask

// CA eyes moved away in the CS centering

// While csp_move_on is set, the CA eyes of a rank move 40 taps away from its step-start codes
// whenever the device is in CBT with CKE low and no CA code of the rank has left its step-start
// value. The device then captures every CA bit of a CS centering pulse inverted, while the
// entry, the exit and the REFab of a leave, which go out at the step-start codes with CKE high,
// still decode. The first CA code that the deskew applies puts the eyes back for the rest of the
// run.
bit csp_move_on = 1'b0;
integer csp_start_code[MAX_CH][MAX_RANK][PGW_CA_W];
bit csp_codes_left[MAX_CH][MAX_RANK];
bit csp_away[MAX_CH][MAX_RANK];
integer csp_away_sp[MAX_CH][MAX_RANK];
real csp_home[MAX_CH][MAX_RANK][PGW_CA_W];
integer csp_moves[MAX_CH][MAX_RANK];

always @(negedge clk) begin : csp_eye_mover
  integer c;
  integer r;
  integer b;
  integer k;
  integer code;
  bit want;
  tb_pkg::tb_dev_state st;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      st = tb_pkg::dev_get(c, r);
      k = c * NUM_RANK + r;
      if (csp_move_on)
        for (b = 0; b < PGW_CA_W; b = b + 1)
          if (phy_ca_code[(k*6+b)*7+:7] !== 7'(csp_start_code[c][r][b])) csp_codes_left[c][r] = 1'b1;
      want = csp_move_on && st.cbt && !st.cke && !st.in_reset && !csp_codes_left[c][r];
      if (want && !csp_away[c][r]) begin
        csp_away_sp[c][r] = st.sp;
        for (b = 0; b < PGW_CA_W; b = b + 1) begin
          code = csp_start_code[c][r][b];
          csp_home[c][r][b] = st.eye_c0[st.sp][b];
          st.eye_c0[st.sp][b] = real'((code < 64) ? code + 40 : code - 40);
        end
        csp_away[c][r] = 1'b1;
        csp_moves[c][r] = csp_moves[c][r] + 1;
      end else if (!want && csp_away[c][r]) begin
        for (b = 0; b < PGW_CA_W; b = b + 1) st.eye_c0[csp_away_sp[c][r]][b] = csp_home[c][r][b];
        csp_away[c][r] = 1'b0;
      end
    end
  end
end

// Arm the mover with the codes that the PHY applies now
task automatic csp_move_arm();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < PGW_CA_W; b = b + 1)
        csp_start_code[c][r][b] = integer'(phy_ca_code[((c*NUM_RANK+r)*6+b)*7+:7]);
      csp_codes_left[c][r] = 1'b0;
      csp_away[c][r] = 1'b0;
      csp_moves[c][r] = 0;
    end
  csp_move_on = 1'b1;
endtask

// Ways back inside the CS centering, over every rank
integer csp_backs;
integer csp_backs_framed;
integer csp_backs_odd;

// Walk one rank's replayed pulses: every pulse of the CS centering that the device captured must
// have every CA bit inverted, and each way back inside the CS centering is printed with the
// masked scored pulses since the priming or unscored pulse before it and after it
task automatic csp_walk_backs(input integer c, input integer r);
  /*verilator no_inline_task*/
  integer idx[$];
  integer tix[$];
  integer i;
  integer k;
  integer n;
  integer kind;
  integer phase;
  integer mask;
  integer since;
  integer open_cyc;
  integer open_before;
  integer open_after;
  integer first_mask;
  integer captured;
  integer straight;
  tb_pkg::cbt_trial_t trial;
  for (i = 0; i < pulses.size(); i = i + 1)
    if (integer'(pulses[i].ch) == c && integer'(pulses[i].rank) == r) idx.push_back(i);
  for (i = 0; i < tb_pkg::cbt_trials.size(); i = i + 1)
    if (integer'(tb_pkg::cbt_trials[i].ch) == c && integer'(tb_pkg::cbt_trials[i].rank) == r)
      tix.push_back(i);
  n = (idx.size() < tix.size()) ? idx.size() : tix.size();
  since = 0;
  open_cyc = -1;
  open_before = 0;
  open_after = 0;
  first_mask = 0;
  captured = 0;
  straight = 0;
  for (k = 0; k <= n; k = k + 1) begin
    kind = -1;
    phase = -1;
    mask = 0;
    if (k < n) begin
      if (!cbt2d_pulse_kind.exists(idx[k])) begin
        fail($sformatf("ch%0d rank%0d pulse %0d was not replayed in the model", c, r, k));
        continue;
      end
      kind = cbt2d_pulse_kind[idx[k]];
      phase = cbt2d_pulse_phase[idx[k]];
      mask = cbt2d_pulse_mask[idx[k]];
      trial = tb_pkg::cbt_trials[tix[k]];
      if ((phase == CBT2D_PHASE_PRIME || phase == CBT2D_PHASE_CS) && kind != CBT2D_KIND_CA &&
          trial.cs_pass) begin
        captured = captured + 1;
        if (trial.pass_mask != 0) begin
          if (straight < 4)
            $display("ERROR ch%0d rank%0d CS centering pulse %0d at cycle %0d captured with CA bits %b as sent",
                     c, r, k, integer'(pulses[idx[k]].cyc), 6'(trial.pass_mask));
          straight = straight + 1;
        end
      end
    end

    // Close the open way back at the next priming or unscored pulse or when the CS centering ends
    if (open_cyc >= 0 && (kind == CBT2D_KIND_PRIMING || kind == CBT2D_KIND_UNSCORED ||
                          (phase != CBT2D_PHASE_CS && phase != CBT2D_PHASE_PRIME))) begin
      $display("csp_mask_leave: ch%0d rank%0d way back at cycle %0d inside the CS centering, %0d masked scored pulses before it (next mask 0x%02h without the restart), %0d after it%0s",
               c, r, open_cyc, open_before, (open_before % 2 == 1) ? 'h2A : 'h15, open_after,
               (open_after > 0) ? $sformatf(", the first with 0x%02h", first_mask) : "");
      csp_backs = csp_backs + 1;
      if (open_before > 0 && open_after > 0) begin
        csp_backs_framed = csp_backs_framed + 1;
        if (open_before % 2 == 1) csp_backs_odd = csp_backs_odd + 1;
      end
      open_cyc = -1;
    end
    if (k == n) break;

    // Count masked scored pulses since the last priming or unscored pulse
    if (kind == CBT2D_KIND_PRIMING || kind == CBT2D_KIND_UNSCORED) begin
      if (kind == CBT2D_KIND_UNSCORED && phase == CBT2D_PHASE_CS) begin
        open_cyc = integer'(pulses[idx[k]].cyc);
        open_before = since;
        open_after = 0;
      end
      since = 0;
    end else if (kind == CBT2D_KIND_SCORED && phase == CBT2D_PHASE_CS && mask != 0) begin
      since = since + 1;
      if (open_cyc >= 0) begin
        if (open_after == 0) first_mask = mask;
        open_after = open_after + 1;
      end
    end
  end
  $display("csp_mask_leave: ch%0d rank%0d %0d CS centering pulses captured, %0d with a CA bit as sent, eyes moved away %0d times",
           c, r, captured, straight, csp_moves[c][r]);
  if (captured == 0) fail($sformatf("ch%0d rank%0d captured no CS centering pulse", c, r));
  if (straight != 0)
    fail($sformatf("ch%0d rank%0d captured %0d CS centering pulses with a CA bit as sent", c, r,
                   straight));
endtask

// Train cold, then retrain warm at four times the refresh rate while the device captures every
// CA bit of the CS centering inverted. Every pulse is replayed through the reference model, and a
// way back must fall inside the CS centering between masked scored pulses, after an odd number
// of them, where the mask sequence must start again at 0x15.
task automatic test_csp_mask_leave();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer returns;
  integer returns_start[MAX_CH][MAX_RANK];
  reg [31:0] v;
  cbt2d_t m;

  // Train cold with an odd number of scored pulses per probe, so that the mask sequence does not
  // come back to 0x15 at every probe boundary
  config_random();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 1;
  if (!$value$plusargs("cs_pattern=%d", cfg_cs_pattern)) cfg_cs_pattern = 'h3F;
  if (cfg_trials % 2 == 0) cfg_trials = cfg_trials - 1;
  if (cfg_thresh > cfg_trials) cfg_thresh = cfg_trials;
  cfg_seed_code = cfg_default_code;
  eyes_normal();
  $display("csp_mask_leave: set point %0d, CS_PATTERN 0x%02h, %0d scored pulses per probe",
           cfg_sp, cfg_cs_pattern, cfg_trials);
  if (cfg_sp == 0) begin
    cold_start_all(1'b0);
    wait_inits();
    check_trained(0, 1'b1);
  end else begin
    clk_cold_start_sp1();
    clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  end
  save_results(cfg_sp);

  // Retrain warm with the CA eyes away in the CS centering
  leave_set_refresh();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1) returns_start[c][r] = cbt_returns[c][r];
  csp_move_arm();
  ref_dev_on = 1'b1;
  $display("csp_mask_leave: warm retrain of set point %0d", cfg_sp);
  request_init_all(cfg_sp);
  wait_inits();
  ref_dev_on = 1'b0;
  csp_move_on = 1'b0;
  @(negedge clk);
  returns = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("csp_mask_leave: ch%0d CH_STATE 0x%08h after the warm retrain", c, v);
    if (v[10]) fail($sformatf("ch%0d failed the warm retrain", c));
    for (r = 0; r < NUM_RANK; r = r + 1) returns = returns + cbt_returns[c][r] - returns_start[c][r];
  end
  $display("csp_mask_leave: %0d returns to CBT after a refresh leave", returns);
  if (returns == 0) fail("command bus training never left CBT for refresh");

  // Replay every rank from the stored codes and walk its CS centering
  cbt2d_expect_from_pulses();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < PGW_CA_W; b = b + 1)
        cbt2d_start_code[c][r][b] = saved_set[c][r][cfg_sp][PGW_SLOT_CA+b];
      cbt2d_start_code[c][r][PGW_CA_W] = saved_set[c][r][cfg_sp][PGW_SLOT_CS];
      cbt2d_entry_vref[c][r] = saved_set[c][r][cfg_sp][PGW_SLOT_VREF_CA];
    end
  end
  cbt2d_pulse_phase.delete();
  cbt2d_pulse_kind.delete();
  cbt2d_pulse_mask.delete();
  csp_backs = 0;
  csp_backs_framed = 0;
  csp_backs_odd = 0;
  csp_clear();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      leave_analyse(c, r, m);
      leave_print_rank(c, r);
      if (m.sessions != 1)
        fail($sformatf("ch%0d rank%0d: %0d CBT sessions in the model, expected 1", c, r,
                       m.sessions));
      if (m.mismatches != 0)
        fail($sformatf("ch%0d rank%0d: %0d CBT pulses differ from the model", c, r, m.mismatches));
      if (!m.complete) begin
        fail($sformatf("ch%0d rank%0d: the model's CBT did not complete", c, r));
        continue;
      end
      cbt2d_check_codes(c, r, m);
      cbt2d_check_results(c, r, cfg_sp, m);
      csp_walk(c, r);
      csp_walk_backs(c, r);
    end
  end
  $display("csp_mask_leave: %0d CS pulses, masks 0x15 %0d and 0x2A %0d, %0d carry the lanes' value",
           csp_cs_pulses, csp_masks_first, csp_masks_second,
           csp_locked[0] + csp_locked[1] + csp_locked[2]);
  $display("csp_mask_leave: %0d ways back inside the CS centering, %0d with masked scored pulses before and after, %0d of them after an odd number",
           csp_backs, csp_backs_framed, csp_backs_odd);
  if (csp_locked[0] + csp_locked[1] + csp_locked[2] != 0)
    fail("CS pulses carry the lanes' value");
  if (csp_masks_second == 0) fail("no scored pulse used the mask 0x2A");
  if (csp_backs_framed == 0)
    fail("no way back inside the CS centering with masked scored pulses before and after it");
  if (csp_backs_odd == 0)
    fail("no way back inside the CS centering after an odd number of masked scored pulses, a missing restart would not show");
  port_check_device_rules("in the warm retrain");
endtask

task automatic run_csp_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "csp_patterns": test_csp_patterns();
    "csp_mask_leave": test_csp_mask_leave();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
