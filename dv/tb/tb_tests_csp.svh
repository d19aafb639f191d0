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

task automatic run_csp_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "csp_patterns": test_csp_patterns();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
