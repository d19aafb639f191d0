// Two-dimensional command bus training tests

localparam integer ACCURACY_TAPS = 2;
localparam integer ACCURACY_ROWS = 1;
localparam integer ACCURACY_PERCENT = 95;
localparam integer CBT_CLOCK_LIMIT = 400000;
localparam integer ISLAND_LEN_MAX = 3;

integer eye_shape_of[MAX_CH][MAX_RANK];
integer cs_hits = 0;
integer cs_total = 0;

function automatic string shape_label(input integer shape);
  case (shape)
    tb_pkg::SHAPE_DIAMOND: return "diamond";
    tb_pkg::SHAPE_FLAT: return "flat-topped";
    default: return "elliptical";
  endcase
endfunction

// Spread the six CA centres evenly over the skew in a shuffled bit order
task automatic draw_skew(input integer skew, output integer offset[PGW_CA_W]);
  /*verilator no_inline_task*/
  integer order[PGW_CA_W];
  integer i;
  integer j;
  integer t;
  for (i = 0; i < PGW_CA_W; i = i + 1) order[i] = i;
  for (i = PGW_CA_W - 1; i > 0; i = i - 1) begin
    j = $urandom_range(0, i);
    t = order[i];
    order[i] = order[j];
    order[j] = t;
  end
  for (i = 0; i < PGW_CA_W; i = i + 1)
    offset[order[i]] = (i * skew + (PGW_CA_W - 1) / 2) / (PGW_CA_W - 1) - skew / 2;
endtask

// Settings of the seeded eyes
string  acc_shape;
integer acc_skew;
integer acc_width_lo;
integer acc_width_hi;
integer acc_height_lo;
integer acc_height_hi;
integer acc_band_lo;
integer acc_band_hi;
integer acc_offset_lo;
integer acc_offset_hi;

task automatic accuracy_settings();
  /*verilator no_inline_task*/
  if (!$value$plusargs("shape=%s", acc_shape)) acc_shape = "mixed";
  if (!$value$plusargs("skew=%d", acc_skew)) acc_skew = 30;
  if (!$value$plusargs("width_lo=%d", acc_width_lo)) acc_width_lo = 56;
  if (!$value$plusargs("width_hi=%d", acc_width_hi)) acc_width_hi = 64;
  if (!$value$plusargs("height_lo=%d", acc_height_lo)) acc_height_lo = 18;
  if (!$value$plusargs("height_hi=%d", acc_height_hi)) acc_height_hi = 24;
  if (!$value$plusargs("band_lo=%d", acc_band_lo)) acc_band_lo = 3;
  if (!$value$plusargs("band_hi=%d", acc_band_hi)) acc_band_hi = 6;
  if (!$value$plusargs("offset_lo=%d", acc_offset_lo)) acc_offset_lo = 45;
  if (!$value$plusargs("offset_hi=%d", acc_offset_hi)) acc_offset_hi = 60;
endtask

task automatic print_eye_settings();
  /*verilator no_inline_task*/
  $display(
      "eyes: %0s, %0d taps of CA skew, width %0d to %0d, half-height %0d to %0d rows, flat band %0d to %0d, elliptical centre %0d%% to %0d%% of the half-height above the start",
      acc_shape, acc_skew, acc_width_lo, acc_width_hi, acc_height_lo, acc_height_hi, acc_band_lo,
      acc_band_hi, acc_offset_lo, acc_offset_hi);
endtask

// Rows from the start code to the VREF(CA) centre. CS centering runs at the start code with
// every CA bit at the default code, so the default must stay inside every skewed eye there,
// while the centre must sit far enough above the first row that the tie set is not cut.
function automatic integer centre_offset(input integer shape, input integer height,
                                         input integer band);
  case (shape)
    tb_pkg::SHAPE_DIAMOND: return 4;
    tb_pkg::SHAPE_FLAT:
    return band + ((height - band) * $urandom_range(acc_offset_lo, acc_offset_hi) + 50) / 100;
    default: return (height * $urandom_range(acc_offset_lo, acc_offset_hi) + 50) / 100;
  endcase
endfunction

// Draw the CS centre near the default code, or anywhere between +cs_lo and +cs_hi
function automatic integer cs_centre_draw();
  integer lo;
  integer hi;
  if ($value$plusargs("cs_lo=%d", lo) && $value$plusargs("cs_hi=%d", hi))
    return $urandom_range(lo, hi);
  return cfg_default_code - 2 + $urandom_range(0, 4);
endfunction

// Draw one seeded eye per rank above the boot code, or around a given code
task automatic eyes_seeded(input bit above_start, input integer vref_base);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer sp;
  integer shape;
  integer height;
  integer band;
  integer width;
  integer vref_centre;
  integer base;
  integer offset[PGW_CA_W];
  sp = cfg_sp;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      case (acc_shape)
        "ellipse": shape = tb_pkg::SHAPE_ELLIPSE;
        "diamond": shape = tb_pkg::SHAPE_DIAMOND;
        "flat": shape = tb_pkg::SHAPE_FLAT;
        default: shape = $urandom_range(tb_pkg::SHAPE_ELLIPSE, tb_pkg::SHAPE_FLAT);
      endcase
      eye_shape_of[c][r] = shape;
      height = $urandom_range(acc_height_lo, acc_height_hi);
      band = (shape == tb_pkg::SHAPE_FLAT) ? $urandom_range(acc_band_lo, acc_band_hi) : 0;
      if (above_start) vref_centre = vca_boot() + cfg_vca_step * centre_offset(shape, height, band);
      else vref_centre = vref_base - 2 + $urandom_range(0, 4);
      base = cfg_default_code - 2 + $urandom_range(0, 4);
      draw_skew(acc_skew, offset);
      for (b = 0; b < EYE_BITS; b = b + 1) begin
        width = $urandom_range(acc_width_lo, acc_width_hi);
        add_eye(c, r, b, sp, (b < PGW_CA_W) ? base + offset[b] : cs_centre_draw(), width,
                vref_centre, height);
        eye_shape(c, r, b, sp, shape, band);
      end
      $display("ch%0d rank%0d: %0s eye, VREF(CA) centre %0d (row %0d), half-height %0d, band %0d",
               c, r, shape_label(shape), vref_centre, (vref_centre - cfg_vca_start) / cfg_vca_step,
               height, band);
    end
  end
  apply_eyes();
endtask

// Judge one rank against the true centres and print a miss
task automatic judge_rank(input integer c, input integer r, input integer slot[64],
                          inout integer hits, inout integer total, inout integer bit_misses);
  /*verilator no_inline_task*/
  integer i;
  integer code;
  integer offset;
  integer row;
  bit hit;
  string why;
  hit = 1'b1;
  why = "";
  for (i = 0; i < EYE_BITS; i = i + 1) begin
    code   = (i < PGW_CA_W) ? slot[PGW_SLOT_CA+i] : slot[PGW_SLOT_CS];
    offset = code - q_true_centre[c][r][i];
    if (i == EYE_CS) begin
      cs_total = cs_total + 1;
      if (offset <= ACCURACY_TAPS && offset >= -ACCURACY_TAPS) cs_hits = cs_hits + 1;
    end
    if (offset > ACCURACY_TAPS || offset < -ACCURACY_TAPS) begin
      hit = 1'b0;
      bit_misses = bit_misses + 1;
      why = {
        why,
        $sformatf(
            " %0s %0d (true %0d)",
            (i < PGW_CA_W) ? $sformatf(
                "CA%0d", i
            ) : "CS",
            code,
            q_true_centre[c][r][i]
        )
      };
    end
  end
  row = slot[54] & 'h3F;
  if (q_true_row[c][r] < 0 || row - q_true_row[c][r] > ACCURACY_ROWS ||
      q_true_row[c][r] - row > ACCURACY_ROWS) begin
    hit = 1'b0;
    why = {why, $sformatf(" row %0d (true %0d)", row, q_true_row[c][r])};
  end
  total = total + 1;
  if (hit) hits = hits + 1;
  else
    $display(
        "accuracy miss: ch%0d rank%0d %0s eye:%0s", c, r, shape_label(eye_shape_of[c][r]), why
    );
endtask

// Train many seeded eyes, one cold start after another, and judge every rank
task automatic test_cbt_accuracy();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer k;
  integer iterations;
  integer hits;
  integer total;
  integer bit_misses;
  integer misses;
  integer misses_so_far;
  integer other;
  integer slot[64];
  integer shape_hits[3];
  integer shape_total[3];
  integer below;
  reg [31:0] v;
  config_defaults();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 1;
  if (!$value$plusargs("iterations=%d", iterations)) iterations = 4;
  void'($value$plusargs("cs_pattern=%d", cfg_cs_pattern));
  accuracy_settings();
  print_eye_settings();
  config_list_vref(cfg_sp);
  cfg_row_first = 0;
  if (!$value$plusargs("rows=%d", cfg_row_last)) cfg_row_last = 32;
  cfg_row_last = cfg_row_last - 1;

  // Start the sweep below the boot VREF(CA) so that the rows bracket eyes drawn near it
  if ($value$plusargs("start_below=%d", below)) begin
    cfg_boot_apart = 1'b1;
    cfg_vca_boot = cfg_vca_start;
    cfg_vdq_boot = cfg_vdq_start;
    cfg_hv_boot = cfg_hv_start;
    cfg_vca_start = cfg_vca_boot - below * cfg_vca_step;
    $display("accuracy: boot VREF(CA) %0d, sweep from %0d over %0d rows", cfg_vca_boot,
             cfg_vca_start, row_count());
  end
  cs_hits = 0;
  cs_total = 0;
  cfg_seed_code = cfg_default_code;
  hits = 0;
  total = 0;
  bit_misses = 0;
  for (k = 0; k < 3; k = k + 1) begin
    shape_hits[k]  = 0;
    shape_total[k] = 0;
  end
  for (k = 0; k < iterations; k = k + 1) begin
    // Reset between eyes, because a cold start initializes the devices at the codes it finds
    $display("accuracy: run %0d of %0d, VREF_CA_MAP start %0d, boot %0d", k + 1, iterations,
             cfg_vca_start, vca_boot());
    do_reset(8);
    eyes_seeded(1'b1, 0);
    write_config();
    load_table();
    reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
    set_table_valid();
    clear_monitor(1'b1);
    request_init_all(cfg_sp);
    wait_inits();
    check_sp_begin(cfg_sp, 1'b1, other);
    phy_query();
    query_true_rows();
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
      if (v[10] || !v[9]) begin
        fail($sformatf("ch%0d training failed in run %0d: CH_STATE 0x%08h", c, k + 1, v));
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          total = total + 1;
          shape_total[eye_shape_of[c][r]] = shape_total[eye_shape_of[c][r]] + 1;
          $display("accuracy miss: ch%0d rank%0d %0s eye: training failed", c, r, shape_label(
                   eye_shape_of[c][r]));
        end
        continue;
      end
      misses = 0;
      check_trained_ch(c, cfg_sp, 1'b1, 1'b0, misses);
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        read_results_set(c, r, cfg_sp, slot);
        shape_total[eye_shape_of[c][r]] = shape_total[eye_shape_of[c][r]] + 1;
        misses_so_far = total - hits;
        judge_rank(c, r, slot, hits, total, bit_misses);
        if (total - hits == misses_so_far)
          shape_hits[eye_shape_of[c][r]] = shape_hits[eye_shape_of[c][r]] + 1;
      end
    end
    cbt2d_check_last_map();
    check_sp_end(other);
    $display("accuracy: after run %0d, %0d of %0d eyes within target", k + 1, hits, total);
  end
  for (k = 0; k < 3; k = k + 1)
    if (shape_total[k] > 0)
      $display(
          "accuracy: %0s eyes %0d of %0d within target",
          shape_label(
              k
          ),
          shape_hits[k],
          shape_total[k]
      );
  $display("accuracy: %0d of %0d trained codes outside %0d taps", bit_misses, EYE_BITS * total,
           ACCURACY_TAPS);
  $display("accuracy: CS %0d of %0d within %0d taps at the chosen row", cs_hits, cs_total,
           ACCURACY_TAPS);
  $display("accuracy: %0d of %0d eyes within target (%0d%%)", hits, total,
           (total > 0) ? (100 * hits) / total : 0);
  if (total == 0) fail("accuracy: no eye was judged");
  else if (100 * hits < ACCURACY_PERCENT * total)
    fail($sformatf(
         "accuracy: %0d of %0d eyes within target, below %0d%%", hits, total, ACCURACY_PERCENT));
  cfg_boot_apart = 1'b0;
endtask

// Train 64 rows with the default table, every channel in lockstep, and time each rank
task automatic test_cbt_budget();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer worst;
  config_defaults();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 1;
  accuracy_settings();
  cfg_vca_start = ROWS;
  cfg_row_first = 0;
  cfg_row_last = ROWS - 1;
  acc_shape = "ellipse";
  acc_skew = 20;
  acc_height_lo = 40;
  acc_height_hi = 48;
  print_eye_settings();
  $display("budget: %0d rows from VREF(CA) code %0d, default configuration", row_count(),
           cfg_vca_start);
  do_reset(8);
  record_power_on_vref();
  // Centre the eyes between the start code and the boot code, where commands go out at the defaults
  eyes_seeded(1'b0, (cfg_vca_start + init_list_field(
              cfg_sp, tb_pkg::F_VREF_CA, VREF_CA_DEVICE_DEFAULT)) / 2);
  write_config();
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  clear_monitor(1'b1);
  request_init_all(cfg_sp);
  wait_inits();
  check_trained_judged(cfg_sp, 1'b1, 1'b0);
  worst = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      $display("budget: ch%0d rank%0d sp%0d CBT took %0d DFI clocks (limit %0d)", c, r, cfg_sp,
               watch_clocks[c][r][cfg_sp], CBT_CLOCK_LIMIT);
      if (watch_clocks[c][r][cfg_sp] == 0)
        fail($sformatf("budget: no CBT time measured for ch%0d rank%0d", c, r));
      if (watch_clocks[c][r][cfg_sp] > CBT_CLOCK_LIMIT)
        fail($sformatf(
             "budget: ch%0d rank%0d CBT took %0d DFI clocks, above %0d",
             c,
             r,
             watch_clocks[c][r][cfg_sp],
             CBT_CLOCK_LIMIT
             ));
      if (watch_clocks[c][r][cfg_sp] > worst) worst = watch_clocks[c][r][cfg_sp];
    end
  end
  $display("budget: longest CBT of a rank %0d DFI clocks over %0d ranks", worst, NUM_CH * NUM_RANK);
endtask

// Give every bit an eye wider than the delay range
task automatic test_cbt_wide_eye();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer i;
  integer slot[64];
  config_random();
  pick_sp();
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      for (b = 0; b < EYE_BITS; b = b + 1)
        add_eye(c, r, b, cfg_sp, (PGW_TAP_MAX >> 1) - 1 + $urandom_range(0, 3), 200,
                eye_vref_centre(), 127);
  apply_eyes();
  cold_start_all(1'b0);
  wait_inits();
  check_trained(cfg_sp, 1'b1);

  // Every search clips at both ends, so every code is the middle of the range
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      read_results_set(c, r, cfg_sp, slot);
      for (i = 0; i < PGW_CA_W; i = i + 1) begin
        check_eq($sformatf("ch%0d rank%0d CA%0d code of a clipped eye", c, r, i), slot[i],
                 PGW_TAP_MAX >> 1);
        check_eq($sformatf("ch%0d rank%0d CA%0d edges, clipped at both ends", c, r, i), slot[56+i],
                 (PGW_TAP_MAX << 8) | 16'h8080);
      end
      check_eq($sformatf("ch%0d rank%0d CS code of a clipped eye", c, r), slot[PGW_SLOT_CS],
               PGW_TAP_MAX >> 1);
      check_eq($sformatf("ch%0d rank%0d CS edges, clipped at both ends", c, r), slot[62],
               (PGW_TAP_MAX << 8) | 16'h8080);
      check_eq($sformatf("ch%0d rank%0d chosen column of a clipped eye", c, r),
               (slot[54] >> 8) & 'h7F, 63);
      check_eq($sformatf("ch%0d rank%0d rows with a pass", c, r), (slot[55] >> 8) & 'h7F,
               row_count());
    end
  end
endtask

// Close every eye at the swept rows, or raise the eye minimum above any map value. With
// +open_sp0 only set point 1's eyes close, so a cold start that names set point 1 trains set
// point 0 and then fails every attempt of the borrowed step inside one CBT entry.
task automatic test_cbt_no_eye();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer row;
  integer slot[64];
  bit no_eye;
  bit open_sp0;
  reg [31:0] v;
  config_random();
  pick_sp();
  no_eye = $test$plusargs("eye_min");
  open_sp0 = $test$plusargs("open_sp0") && !no_eye && cfg_sp == 1;
  cfg_retry = $urandom_range(0, 2);
  cfg_seed_code = cfg_default_code;
  config_list_vref(cfg_sp);
  if (no_eye) begin
    // A map of N at most never reaches a minimum of 15
    cfg_eye[4] = (cfg_eye[4] & ~32'h000F_0000) | 32'h000F_0000;
    eyes_around(cfg_vca_start, 100, 127);
    $display("no_eye: eye minimum 15 with %0d trials", cfg_trials);
  end else begin
    cfg_row_first = 30;
    cfg_row_last  = 33;
    eyes_around(cfg_vca_start, 22, 22);
    if (open_sp0) begin
      for (c = 0; c < NUM_CH; c = c + 1)
      for (r = 0; r < NUM_RANK; r = r + 1)
      for (row = 0; row < EYE_BITS; row = row + 1)
      add_eye(c, r, row, 0, cfg_default_code - 3 + $urandom_range(0, 6), $urandom_range(44, 56),
              eye_vref_centre(), 127);
      apply_eyes();
    end
    $display("no_eye: every eye%0s closed from VREF(CA) code %0d up, rows from code %0d",
             open_sp0 ? " of set point 1" : "", cfg_vca_start + 22, row_code(cfg_row_first));
  end
  cold_start_all(1'b0);
  if (open_sp0) bw_start();
  wait_inits();
  check_failed(cfg_sp, no_eye ? PGW_ERR_NO_EYE : PGW_ERR_NO_PASS, cfg_retry, 1'b0, M_SWEEP);
  check_stop("sweep", 127, {NUM_CH{1'b1}});

  // The last cleanup of the borrowed step restores set point 0's codes and VREF(CA)
  if (open_sp0) bw_check_homing();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_EYE), v);
    if (no_eye)
      check_eq($sformatf("ch%0d CH_EYE after a job with no eye", c), v & 32'hFF00_7FFF,
               32'h8100_0000);
    else if (open_sp0) begin
      // The last job was the one of set point 0's last rank
      read_results_set(c, NUM_RANK - 1, 0, slot);
      check_eq($sformatf("ch%0d CH_EYE kept from set point 0", c), v,
               (slot[54] & 'h3F) | (((slot[54] >> 8) & 'h7F) << 8) | ((slot[55] & 'hF) << 16) |
                   (1 << 31));
    end else check_eq($sformatf("ch%0d CH_EYE with no job asked for", c), v, 0);
    if (!no_eye) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        reg_read(eye_rows_addr(c, row), v);
        check_eq($sformatf("ch%0d row store row %0d empty bit", c, row), v[15], 1);
      end
    end
  end
endtask

// Put a pass island beside every eye
task automatic test_cbt_island();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer sp;
  integer centre;
  integer width;
  integer length;
  integer gap;
  config_random();
  pick_sp();
  cfg_seed_code = cfg_default_code;

  // Keep the hysteresis above the longest island. A coarse step can land on an island across a
  // gap narrower than S, and only the linear phase's k passes in a row reject it then.
  cfg_hyst = $urandom_range(ISLAND_LEN_MAX + 1, 7);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (sp = 0; sp < 2; sp = sp + 1) begin
        for (b = 0; b < EYE_BITS; b = b + 1) begin
          width  = $urandom_range(44, 50);
          centre = cfg_default_code - 3 + $urandom_range(0, 6);
          add_eye(c, r, b, sp, centre, width, eye_vref_centre(), 127);
          length = $urandom_range(1, ISLAND_LEN_MAX);
          gap = $urandom_range(3, 10);
          if ($urandom_range(0, 1) == 0) eye_island(c, r, b, sp, centre + width / 2 + gap, length);
          else eye_island(c, r, b, sp, centre - width / 2 - gap - length, length);
        end
      end
    end
  end
  apply_eyes();
  cold_start_all(1'b0);
  wait_inits();
  check_trained(cfg_sp, 1'b1);
endtask

// Wait until rank 0 of channel 0 reaches a phase
task automatic wait_phase(input integer phase, input integer timeout);
  /*verilator no_inline_task*/
  integer n;
  n = 0;
  while (watch_phase(
      0, 0
  ) != phase && n < timeout) begin
    @(negedge clk);
    n = n + 1;
  end
  if (watch_phase(0, 0) != phase)
    fail($sformatf(
         "ch0 rank0 did not reach the %0s phase in %0d clocks (phase %0s)",
         phase_name(
             phase
         ),
         timeout,
         phase_name(
             watch_phase(0, 0)
         )
         ));
endtask

// Reset the block in the sweep, the eye job or the re-centering, then start in the first clock
task automatic test_cbt_reset_phase();
  /*verilator no_inline_task*/
  integer c;
  integer k;
  integer phase;
  reg [15:0] addr;
  reg [31:0] v;
  string name;
  config_random();
  pick_sp();
  if (!$value$plusargs("phase=%s", name)) name = "sweep";
  case (name)
    "eye": phase = PH_EYE;
    "recentre": phase = PH_RECENTRE;
    default: phase = PH_SWEEP;
  endcase
  for (c = 0; c < NUM_CH; c = c + 1) mc_freq[c] = cfg_sp[0];
  cold_start_all(1'b1);
  wait_phase(phase, 2000000);
  if (phase == PH_SWEEP || phase == PH_RECENTRE) begin
    while (watch_row_pulses[0][0] == 0) @(negedge clk);
    repeat ($urandom_range(0, 40)) @(negedge clk);
  end else begin
    // Read the map and the row store while the job runs
    for (k = 0; k < 8; k = k + 1) begin
      addr = PGW_REG_EYE_MAP_BASE + 16'(4 * $urandom_range(0, 1023));
      reg_read(addr, v);
      if (apb.last_waits < 3)
        fail($sformatf(
             "eye map read 0x%04h during the job with %0d wait states", addr, apb.last_waits));
      addr = eye_rows_addr($urandom_range(0, NUM_CH - 1), $urandom_range(0, ROWS - 1));
      reg_read(addr, v);
      check_eq($sformatf("row-store read 0x%04h wait states during the job", addr), apb.last_waits,
               2);
    end
    repeat ($urandom_range(0, 4000)) @(negedge clk);
  end
  phy_query();
  $display(
      "reset_phase: reset in the %0s phase of ch0 rank0 (phase now %0s), %0d pulses, VREF(CA) %0d",
      name, phase_name(watch_phase(0, 0)), watch_pulses[0][0], q_vref_ca[0][0]);
  if (watch_phase(0, 0) != phase)
    fail($sformatf("reset_phase: ch0 rank0 left the %0s phase before the reset", name));
  check_eq("ch0 rank0 device in CBT before the reset", q_in_cbt[0][0], 1);
  first_clock_part($urandom_range(0, 1));
endtask

// Check the set point 0 result sets of the channels in mask after a cold start that named set
// point 1, from the pulses made at the set point 0 clock. The replay runs before any register
// read, because the clock monitor tags pulses again once a clock passes with the pulses kept.
task automatic check_sp0_sets_of(input [NUM_CH-1:0] mask);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer misses;
  integer slot[64];
  cbt2d_t m[MAX_CH][MAX_RANK];
  clk_pulses_keep(0);
  cbt2d_expect_cold_start();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    for (r = 0; r < NUM_RANK; r = r + 1) cbt2d_analyse(c, r, m[c][r]);
  end
  clk_pulses_restore();
  misses = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (m[c][r].sessions != 1 || m[c][r].complete == 0)
        fail($sformatf(
             "ch%0d rank%0d: %0d CBT sessions at the set point 0 clock, complete %0d, expected 1 complete session",
             c,
             r,
             m[c][r].sessions,
             m[c][r].complete
             ));
      read_results_set(c, r, 0, slot);
      clk_sp0_slot[c][r] = slot;
      check_rank_set(c, r, 0, slot, m[c][r], 1'b0, misses);
    end
  end
endtask

// Abort the channels or let the watchdog expire while their eye jobs wait or run. A cold start
// that names set point 1 trains set point 0 first, and both stops land in that training, whose
// failure holds the channel's devices in reset.
task automatic test_cbt_eye_stop();
  /*verilator no_inline_task*/
  integer c;
  integer n;
  integer run_at;
  integer wdog;
  integer latest;
  integer earliest;
  integer ch_eye[MAX_CH];
  string mode;
  reg [NUM_CH-1:0] stop;
  reg [NUM_CH-1:0] done;
  reg [31:0] v;
  config_random();
  pick_sp();
  if (!$value$plusargs("mode=%s", mode)) mode = "abort";
  cfg_retry = $urandom_range(0, 2);

  if (mode == "watchdog") begin
    // Time the sweep and the eye job of rank 0 in a first training of set point 0, where the
    // watchdog counts from the step start
    cfg_sp = 0;
    cold_start_all(1'b1);
    wait_inits();
    check_trained(0, 1'b1);
    pick_sp();
    latest   = 0;
    earliest = 32'h7FFF_FFFF;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      $display(
          "eye_stop: ch%0d rank0 sweep ended %0d clocks and the eye job %0d clocks after the entry",
          c, watch_sweep_end[c][0] - watch_entry_last[c][0],
          watch_job_end[c][0] - watch_entry_last[c][0]);
      if (watch_sweep_end[c][0] - watch_entry_last[c][0] > latest)
        latest = watch_sweep_end[c][0] - watch_entry_last[c][0];
      if (watch_job_end[c][0] - watch_entry_last[c][0] < earliest)
        earliest = watch_job_end[c][0] - watch_entry_last[c][0];
    end
    wdog = latest + 2000;
    if (wdog + 2000 > earliest)
      fail($sformatf(
           "eye_stop: no watchdog bound lands in every eye job (sweeps end by %0d, jobs end from %0d)",
           latest,
           earliest
           ));
    cfg_wdog[PGW_STEP_CBT] = wdog;
    $display("eye_stop: WDOG[1] %0d clocks, %0d retries", wdog, cfg_retry);
    for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 0;
    do_reset(8);
    write_config();
    load_table();
    reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
    set_table_valid();
    clear_monitor(1'b1);
    request_init_all(cfg_sp);
    wait_inits();
    check_failed(cfg_sp, PGW_ERR_WATCHDOG, cfg_retry, 1'b0, M_SWEEP);
    check_stop("sweep", 127, {NUM_CH{1'b1}});
    for (c = 0; c < NUM_CH; c = c + 1) begin
      reg_read(ch_reg(c, PGW_REG_CH_EYE), v);
      check_eq($sformatf("ch%0d CH_EYE after every job was cancelled", c), v, 0);
    end
  end else begin
    // Abort the even channels in their first eye jobs and let the others train both set points
    stop = '0;
    for (c = 0; c < NUM_CH; c = c + 2) stop[c] = 1'b1;
    cold_start_all(1'b1);
    done = '0;
    n = 0;
    while ((done & stop) != stop && n < 2000000) begin
      @(negedge clk);
      n = n + 1;
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (stop[c] && !done[c] && watch_phase(c, 0) == PH_EYE) begin
          run_at = cyc - watch_last_pulse[c][0];
          reg_write(PGW_REG_ABORT, 32'(1 << c));
          $display("eye_stop: abort ch%0d %0d clocks after its last sweep pulse", c, run_at);
          done[c] = 1'b1;
        end
      end
    end
    if ((done & stop) != stop) fail($sformatf("eye_stop: eye jobs not reached, aborted %b", done));
    wait_inits();
    phy_query();
    query_true_rows();
    n = 0;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (!stop[c]) continue;
      check_failed_ch(c, cfg_sp, PGW_ERR_ABORTED, 0, 1'b1, M_SWEEP);
      reg_read(ch_reg(c, PGW_REG_CH_EYE), v);
      check_eq($sformatf("ch%0d CH_EYE after its job was cancelled", c), v, 0);
    end
    if (cfg_sp == 1) begin
      check_sp0_sets_of(~stop);
      clk_pulses_keep(1);
      clk_start_set = 1'b1;
      cbt2d_expect_borrowed();
    end
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (stop[c]) continue;
      if (cfg_sp == 1) trained_sp[c] = 1;
      check_trained_ch(c, cfg_sp, 1'b1, 1'b1, n);
    end
    if (cfg_sp == 1) clk_pulses_restore();
    clk_start_set = 1'b0;
    cbt2d_check_last_map();
    check_stop("sweep", 127, stop);
  end
endtask

// Event log of the borrowed-clock watchdog test

localparam integer BW_PULSE = 0;
localparam integer BW_STROBE = 1;
localparam integer BW_SWITCH = 2;
localparam integer BW_CKE_HI = 3;
localparam integer BW_MRW = 4;
localparam integer BW_RESET = 5;
localparam integer BW_MARGIN = 2000;

typedef struct {
  integer kind;
  integer ch;
  integer rank;
  integer cyc;
  integer sp;
  integer value;
  integer data;
  integer cke;
  logic [48:0] codes;
} bw_event_t;

bit bw_on = 1'b0;
bw_event_t bw_log[$];
reg bw_prev_cke[MAX_CH][MAX_RANK];
reg bw_prev_dqs[MAX_CH];
reg bw_prev_rst[MAX_CH];
reg bw_prev_sp = 1'b0;

task automatic bw_push(input integer kind, input integer c, input integer r, input integer value,
                       input integer data);
  /*verilator no_inline_task*/
  bw_event_t ev;
  integer k;
  ev.kind = kind;
  ev.ch = c;
  ev.rank = r;
  ev.cyc = cyc;
  ev.sp = integer'(clk_sp_cur);
  ev.value = value;
  ev.data = data;
  ev.cke = 0;
  ev.codes = '0;
  if (c >= 0) begin
    for (k = 0; k < NUM_RANK; k = k + 1)
    if (phy_dfi_cke[c*CMD_W+k] === 1'b1) ev.cke = ev.cke | (1 << k);
    ev.codes = {phy_cs_code[(c*NUM_RANK)*7+:7], phy_ca_code[(c*NUM_RANK)*42+:42]};
  end
  bw_log.push_back(ev);
endtask

// Log clock switches and, per channel, rank 0's VREF(CA) strobes, CKE rises, MRWs, pulses and resets
always @(negedge clk) begin : bw_watch
  integer c;
  integer r;
  reg dqs_now;
  reg cke_now;
  reg [5:0] ca0;
  reg [5:0] ca2;
  if (bw_on && rst_n && clk_sp_cur !== bw_prev_sp)
    bw_push(BW_SWITCH, -1, 0, integer'(clk_sp_cur), 0);
  bw_prev_sp = clk_sp_cur;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    dqs_now = phy_train_dqs[c*2+(table_entry(PGW_TBL_LANE_VREF_STROBE)&1)];
    if (bw_on && rst_n && dqs_now === 1'b1 && bw_prev_dqs[c] !== 1'b1)
      bw_push(BW_STROBE, c, 0, lanes_vref_code(c), 0);
    bw_prev_dqs[c] = dqs_now;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cke_now = phy_dfi_cke[c*CMD_W+r];
      if (bw_on && rst_n && phy_dfi_reset_n[c] === 1'b1) begin
        if (cke_now === 1'b1 && bw_prev_cke[c][r] !== 1'b1) bw_push(BW_CKE_HI, c, r, 0, 0);
        if (cke_now === 1'b0 && phy_dfi_cs[c*CMD_W+r] === 1'b1) bw_push(BW_PULSE, c, r, 0, 0);
        ca0 = phy_dfi_address[c*PGW_ADDR_W+:6];
        ca2 = phy_dfi_address[c*PGW_ADDR_W+12+:6];
        if (cke_now === 1'b1 && phy_dfi_cs[c*CMD_W+r] === 1'b1 &&
            ca0[4:0] == PGW_CA_MRW1_A[4:0] && ca2[4:0] == PGW_CA_MRW2_A[4:0])
          bw_push(BW_MRW, c, r, integer'(phy_dfi_address[c*PGW_ADDR_W+6+:6]), integer'({
                  ca0[5], ca2[5], phy_dfi_address[c*PGW_ADDR_W+18+:6]}));
      end
      bw_prev_cke[c][r] = cke_now;
    end
    if (bw_on && rst_n && phy_dfi_reset_n[c] !== 1'b1 && bw_prev_rst[c] === 1'b1)
      bw_push(BW_RESET, c, 0, 0, 0);
    bw_prev_rst[c] = phy_dfi_reset_n[c];
  end
end

// Start a new event log
task automatic bw_start();
  /*verilator no_inline_task*/
  bw_log.delete();
  bw_on = 1'b1;
endtask

// Check every channel's cleanup and exit order after a failed borrowed step of rank 0 whose
// snapshot held the stored set point 0 codes. The saved VREF(CA) is FSP 1's committed code,
// which is the boot code after the cold start's device init.
task automatic bw_check_homing();
  /*verilator no_inline_task*/
  integer c;
  integer b;
  logic [48:0] codes;
  bw_on = 1'b0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    codes = 49'(clk_sp0_slot[c][0][PGW_SLOT_CS]) << 42;
    for (b = 0; b < PGW_CA_W; b = b + 1) codes[b*7+:7] = 7'(clk_sp0_slot[c][0][PGW_SLOT_CA+b]);
    bw_check_order(c, vca_boot(), codes);
  end
endtask

// Find the first event of a kind at or after index from, for channel c (any channel when -1)
function automatic integer bw_find(input integer from, input integer kind, input integer c);
  integer i;
  for (i = (from < 0) ? 0 : from; i < bw_log.size(); i = i + 1)
  if (bw_log[i].kind == kind && (c < 0 || bw_log[i].ch == c)) return i;
  return -1;
endfunction

// Time rank 0's borrowed step of every channel from the switch to set point 1: the load of the
// chosen row, which ends its eye job, and the arrival at the second barrier
task automatic bw_times(output integer job_end[MAX_CH], output integer arrive[MAX_CH],
                        output integer switch_at);
  /*verilator no_inline_task*/
  integer i;
  integer c;
  integer first;
  integer strobes[MAX_CH];
  first = -1;
  for (i = 0; i < bw_log.size() && first < 0; i = i + 1)
    if (bw_log[i].kind == BW_SWITCH && bw_log[i].value == 1) first = i;
  switch_at = (first < 0) ? -1 : bw_log[first].cyc;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    strobes[c] = 0;
    job_end[c] = -1;
    arrive[c]  = -1;
  end
  if (first < 0) return;

  // Count each channel's loads at the set point 1 clock: the entry load, the rows, the chosen row
  // and the load of the saved code
  for (i = first + 1; i < bw_log.size(); i = i + 1) begin
    if (bw_log[i].kind == BW_SWITCH) break;
    if (bw_log[i].kind != BW_STROBE) continue;
    c = bw_log[i].ch;
    strobes[c] = strobes[c] + 1;
    if (strobes[c] == 2 + row_count()) job_end[c] = bw_log[i].cyc - switch_at;
    if (strobes[c] == 3 + row_count())
      arrive[c] = bw_log[i].cyc - switch_at + timing(1, PGW_T_VREFCA_LONG);
  end
endtask

// Draw CA and CS eyes around the default code, wider ones at set point 1 for every channel but f
task automatic bw_eyes(input integer f);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer sp;
  integer height;
  bit wide;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (sp = 0; sp < 2; sp = sp + 1) begin
        wide   = (c != f && sp == 1);
        height = $urandom_range(100, 127);
        for (b = 0; b < EYE_BITS; b = b + 1)
        add_eye(c, r, b, sp, (b < PGW_CA_W) ? cfg_default_code - cfg_skew / 2 + $urandom_range(
                0, cfg_skew) : cfg_default_code - 3 + $urandom_range(0, 6), wide ? $urandom_range(
                66, 72) : $urandom_range(44, 56), eye_vref_centre(), height);
      end
    end
  end
  apply_eyes();
endtask

// Train set point 0 cold after a reset, then start the borrowed training of set point 1 with a
// cold-start request
task automatic bw_run(input integer wdog);
  /*verilator no_inline_task*/
  integer c;
  do_reset(8);
  record_power_on_vref();
  for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 0;
  write_config();
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  clear_monitor(1'b1);
  $display("borrow_watchdog: train set point 0 cold");
  request_init_all(0);
  wait_inits();
  check_trained(0, 1'b1);
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), 32'(wdog));
  clear_irq();
  clear_monitor(1'b0);
  bw_log.delete();
  bw_on = 1'b1;
  $display("borrow_watchdog: cold start that names set point 1 with WDOG[1] %0d clocks", wdog);
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  request_init_all(1);
  wait_inits();
  bw_on = 1'b0;
endtask

// Check the order of the stopped channel's cleanup at the borrowed clock and its exit at home
task automatic bw_check_order(input integer x, input integer saved_vref, input [48:0] saved_codes);
  /*verilator no_inline_task*/
  integer i;
  integer last_pulse;
  integer load;
  integer back;
  integer cke_rank[MAX_RANK];
  integer exit_mrw;
  integer vref_mrw;
  integer reset;
  integer r;
  integer field;
  integer after;

  // Last pulse of rank 0, at the set point 1 clock
  last_pulse = -1;
  for (i = 0; i < bw_log.size(); i = i + 1)
    if (bw_log[i].kind == BW_PULSE && bw_log[i].ch == x && bw_log[i].rank == 0) last_pulse = i;
  if (last_pulse < 0) begin
    fail($sformatf("ch%0d: no CBT pulse in the borrowed run", x));
    return;
  end
  check_eq($sformatf("ch%0d clock set point at the last pulse", x), bw_log[last_pulse].sp, 1);

  // The load of the saved code with the restored codes, CKE low on every rank, at set point 1
  load = bw_find(last_pulse, BW_STROBE, x);
  back = bw_find(last_pulse, BW_SWITCH, -1);
  if (load < 0 || back < 0 || back < load) begin
    fail($sformatf("ch%0d: cleanup load at event %0d, switch back at event %0d", x, load, back));
    return;
  end
  $display(
      "borrowed cleanup: ch%0d last pulse at cycle %0d, cleanup load at %0d, switch back at %0d",
      x, bw_log[last_pulse].cyc, bw_log[load].cyc, bw_log[back].cyc);
  check_eq($sformatf("ch%0d clock set point at the cleanup load", x), bw_log[load].sp, 1);
  check_eq($sformatf("ch%0d CKE of every rank at the cleanup load", x), bw_log[load].cke, 0);
  check_eq($sformatf("ch%0d VREF(CA) of the cleanup load", x), bw_log[load].value, saved_vref);
  check_eq($sformatf("ch%0d rank0 CA and CS codes at the cleanup load", x), bw_log[load].codes,
           saved_codes);
  if (bw_find(load + 1, BW_STROBE, x) >= 0 && bw_find(load + 1, BW_STROBE, x) < back)
    fail($sformatf("ch%0d: another VREF(CA) load after the cleanup load", x));
  check_eq($sformatf("ch%0d switch after the cleanup load goes to set point", x),
           bw_log[back].value, 0);

  // CKE high on rank 0 and then the other rank, then the exit and the VREF(CA) write at home
  after = back;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    cke_rank[r] = -1;
    for (i = back; i < bw_log.size() && cke_rank[r] < 0; i = i + 1)
    if (bw_log[i].kind == BW_CKE_HI && bw_log[i].ch == x && bw_log[i].rank == r) cke_rank[r] = i;
    if (cke_rank[r] < 0) fail($sformatf("ch%0d rank%0d: no CKE high after the switch back", x, r));
    else if (cke_rank[r] < after)
      fail($sformatf("ch%0d rank%0d CKE high before the rank before it", x, r));
    else after = cke_rank[r];
  end
  if (bw_find(back, BW_CKE_HI, x) >= 0 && bw_find(back, BW_CKE_HI, x) < back)
    fail($sformatf("ch%0d: CKE high before the switch back", x));
  exit_mrw = -1;
  vref_mrw = -1;
  for (i = after; i < bw_log.size() && vref_mrw < 0; i = i + 1) begin
    if (bw_log[i].kind != BW_MRW || bw_log[i].ch != x || bw_log[i].rank != 0) continue;
    if (exit_mrw < 0 && bw_log[i].value == tb_pkg::tbl_field_ma(tb_pkg::F_CBT)) exit_mrw = i;
    else if (exit_mrw >= 0 && bw_log[i].value == tb_pkg::tbl_field_ma(tb_pkg::F_VREF_CA))
      vref_mrw = i;
  end
  if (exit_mrw < 0 || vref_mrw < 0) begin
    fail($sformatf(
         "ch%0d: exit MRW at event %0d, VREF(CA) MRW at event %0d after CKE high",
         x,
         exit_mrw,
         vref_mrw
         ));
    return;
  end
  check_eq($sformatf("ch%0d clock set point at the exit MRW", x), bw_log[exit_mrw].sp, 0);
  check_eq($sformatf("ch%0d F_CBT of the exit MRW", x), tb_pkg::tbl_field_get(
           tb_pkg::F_CBT, bw_log[exit_mrw].data), 0);
  field = tb_pkg::tbl_field_get(tb_pkg::F_VREF_CA, bw_log[vref_mrw].data);
  check_eq($sformatf("ch%0d F_VREF_CA after the exit", x), field, saved_vref);
  $display("borrowed cleanup: ch%0d CKE high at %0d, exit MRW at %0d, VREF(CA) MRW 0x%02h at %0d",
           x, bw_log[cke_rank[0]].cyc, bw_log[exit_mrw].cyc, bw_log[vref_mrw].data,
           bw_log[vref_mrw].cyc);

  // The reset hold follows the exit and holds across every later switch
  reset = bw_find(vref_mrw, BW_RESET, x);
  if (reset < 0) begin
    fail($sformatf("ch%0d: no reset hold after the exit", x));
    return;
  end
  for (i = vref_mrw; i < reset; i = i + 1)
    if (bw_log[i].kind == BW_SWITCH)
      fail($sformatf("ch%0d: clock switch at cycle %0d before the reset hold", x, bw_log[i].cyc));
  for (i = reset + 1; i < bw_log.size(); i = i + 1)
    if (bw_log[i].ch == x && bw_log[i].kind != BW_STROBE)
      fail($sformatf(
           "ch%0d: event %0d at cycle %0d while its devices are held in reset",
           x,
           bw_log[i].kind,
           bw_log[i].cyc
           ));
  $display(
      "borrowed cleanup: ch%0d reset hold from cycle %0d, %0d switches after it, the last at cycle %0d",
      x, bw_log[reset].cyc, bw_switches_after(reset), bw_log[bw_last(BW_SWITCH)].cyc);
endtask

function automatic integer bw_last(input integer kind);
  integer i;
  for (i = bw_log.size() - 1; i >= 0; i = i - 1) if (bw_log[i].kind == kind) return i;
  return 0;
endfunction

function automatic integer bw_switches_after(input integer from);
  integer i;
  integer n;
  n = 0;
  for (i = from; i < bw_log.size(); i = i + 1) if (bw_log[i].kind == BW_SWITCH) n = n + 1;
  return n;
endfunction

// Let one channel's borrowed CBT step expire in its eye job, queued behind the other channels'
// jobs, while the others train on
task automatic test_cbt_borrow_watchdog();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer f;
  integer x;
  integer n;
  integer wdog;
  integer other_arrive;
  integer switch_at;
  integer job_end[MAX_CH];
  integer arrive[MAX_CH];
  integer cancels;
  integer i;
  bit order_ok;
  config_random();
  cfg_sp = 1;
  cfg_coarse = $urandom_range(4, 5);
  cfg_row_last = cfg_row_first + 7;
  cfg_retry = $urandom_range(0, 2);

  // Channel f, with the narrowest eyes, ends its sweep first and takes the eye engine. The others
  // queue during its job and the engine serves them in channel order after f, so x comes last.
  f = $urandom_range(0, NUM_CH - 1);
  x = (f + NUM_CH - 1) % NUM_CH;
  $display(
      "borrow_watchdog: ch%0d sweeps first, ch%0d waits last for the eye engine, %0d rows, coarse step %0d",
      f, x, row_count(), cfg_coarse);
  bw_eyes(f);

  // Time every channel's borrowed step with the reset bound
  bw_run(PGW_RST_WDOG);
  check_trained(1, 1'b1);
  bw_times(job_end, arrive, switch_at);
  other_arrive = -1;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display(
        "borrow_watchdog: ch%0d rank0 chosen row loaded %0d clocks and second barrier reached %0d clocks after the switch",
        c, job_end[c], arrive[c]);
    if (job_end[c] < 0 || arrive[c] < 0)
      fail($sformatf("borrow_watchdog: ch%0d rank0 borrowed step not timed", c));
    if (c != x && arrive[c] > other_arrive) other_arrive = arrive[c];
  end
  for (c = 0; c < NUM_CH; c = c + 1)
    if (c != f && job_end[c] >= 0 && job_end[c] < job_end[f])
      fail($sformatf("borrow_watchdog: ch%0d ended its eye job before ch%0d", c, f));
  if (NUM_CH < 2 || job_end[x] - other_arrive < 2 * BW_MARGIN) begin
    fail($sformatf(
         "borrow_watchdog: ch%0d ends its eye job %0d clocks after the switch, the others reach the barrier by %0d, no bound between",
         x,
         job_end[x],
         other_arrive
         ));
    return;
  end
  wdog = (other_arrive + job_end[x]) / 2;

  // Run again with a bound that the others meet and the wide channel misses in its eye job
  bw_run(wdog);
  for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 1;
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1) read_results_set(c, r, 0, clk_sp0_slot[c][r]);
  clk_borrowed_failure = 1'b1;
  clk_start_set = 1'b1;
  cbt2d_expect_borrowed();
  phy_query();
  query_true_rows();
  check_failed_ch(x, 1, PGW_ERR_WATCHDOG, 0, 1'b0, M_SWEEP);

  // Leave the eye map window unchecked, because the cancelled job of x filled part of the map
  n = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (c == x) continue;
    trained_sp[c] = 3;
    check_trained_ch(c, 1, 1'b1, 1'b1, n);
  end
  clk_borrowed_failure = 1'b0;
  clk_start_set = 1'b0;

  // The job of the stopped channel was cancelled once, and its cleanup ran in order
  cancels = 0;
  for (i = 0; i < eye_events.size(); i = i + 1)
    if (integer'(eye_events[i].ch) == x && integer'(eye_events[i].kind) == EYE_EV_CANCEL &&
        bw_log.size() > 0 && integer'(eye_events[i].cyc) >= bw_log[0].cyc)
      cancels = cancels + 1;
  check_eq($sformatf("ch%0d eye job cancels", x), cancels, 1);

  // The step starts after the device initialization's defaults request, so its snapshot holds
  // DEFAULT_CODE and its saved VREF(CA) is the boot code
  bw_check_order(x, vca_boot(), {7'(cfg_default_code), {PGW_CA_W{7'(cfg_default_code)}}});
  clk_check_devices(1, NUM_CH'(1 << x));
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");
endtask

// Stop a restore with the cleanup bound, then restore again. At the set point 1 clock the stopped
// restore holds the devices in reset, and the next start is a cold start that restores the set.
task automatic test_restore_watchdog();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer shortest;
  integer checked;
  integer distinct;
  bit held;
  reg [31:0] v;
  reg [31:0] irq_status;
  config_random();
  pick_sp();
  config_list_vref(cfg_sp);
  held = (cfg_sp == 1);

  // Train, then time one restore
  $display("restore_watchdog: train set point %0d", cfg_sp);
  cold_start_all(1'b1);
  wait_inits();
  check_trained(cfg_sp, 1'b1);
  save_results(cfg_sp);
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(cfg_sp);
  wait_inits();
  shortest = 32'h7FFF_FFFF;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE after the first restore", c), v, ch_state_value(
             PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 0, 0, 0, 0, 0, trained_sp[c], cfg_sp));
    reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
    $display("ch%0d: restore took %0d DFI clocks (CH_TIME)", c, v);
    if (integer'(v) < shortest) shortest = integer'(v);
  end

  // Cut the bound to a third of the shortest restore
  cfg_wdog[PGW_STEP_CLEANUP] = (shortest / 3 > 0) ? shortest / 3 : 1;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(cfg_wdog[PGW_STEP_CLEANUP]));
  $display("restore_watchdog: restore with WDOG[9] %0d clocks", cfg_wdog[PGW_STEP_CLEANUP]);
  clear_irq();
  clear_monitor(1'b0);
  port_clear();
  request_init_all(cfg_sp);
  wait_inits();

  // Failed in the restore with the defaults in place and the store untouched, held at set point 1
  phy_query();
  expect_defaults();
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  if (pulses.size() != 0) fail($sformatf("%0d CBT pulses during the restore", pulses.size()));
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE after the stopped restore", c), v, ch_state_value(
             PGW_OWN_MC,
             PGW_STEP_IDLE,
             0,
             1,
             1,
             0,
             0,
             held ? PGW_ERR_RESET_HELD : PGW_ERR_WATCHDOG,
             PGW_STEP_RESTORE,
             trained_sp[c],
             cfg_sp
             ));
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    $display("ch%0d: CH_STEP_STATUS 0x%08h after the stopped restore", c, v);
    if (irq_status[PGW_IRQ_DONE_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS done bit set", c));
    if (!irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit clear", c));
    check_eq($sformatf("ch%0d phy_dfi_reset_n after the stopped restore", c), phy_dfi_reset_n[c],
             !held);
    if (held)
      check_eq($sformatf("ch%0d phy_dfi_cke after the stopped restore", c),
               phy_dfi_cke[c*CMD_W+:CMD_W], 0);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), q_in_cbt[c][r], 0);

      // A device reset clears the mode registers, so VREF(CA) is compared only out of reset,
      // where the earlier restore and this one write the same stored value
      if (held) begin
        check_eq($sformatf("ch%0d rank%0d device in reset", c, r), tb_pkg::dev_get(c, r).in_reset,
                 1);
        continue;
      end
      check_eq($sformatf("ch%0d rank%0d device CKE", c, r), q_cke[c][r], 1);
      check_eq($sformatf("ch%0d rank%0d device VREF(CA)", c, r), q_vref_ca[c][r],
               saved_set[c][r][cfg_sp][PGW_SLOT_VREF_CA]);
    end
    check_phy_codes(c);
  end
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");
  port_check_no_cmd_in_reset("in the stopped restore");
  port_check_device_rules("in the stopped restore");
  check_results_saved(cfg_sp, "after the stopped restore");

  // The next start restores again, as a cold start when the devices are held
  cfg_wdog[PGW_STEP_CLEANUP] = PGW_RST_WDOG;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), PGW_RST_WDOG);
  $display("restore_watchdog: restore again with the reset bound%0s",
           held ? ", a cold start through the set point 0 clock" : "");
  clear_irq();
  clear_monitor(1'b0);
  port_clear();
  request_init_all(cfg_sp);
  wait_inits();
  if (pulses.size() != 0) fail($sformatf("%0d CBT pulses during the restore", pulses.size()));
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE after the second restore", c), v, ch_state_value(
             PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 0, 0, 0, 0, 0, trained_sp[c], cfg_sp));
    if (held) port_check_initialized(c, "after the second restore");
  end
  check_eq("clk_sp_cur after the second restore", clk_sp_cur, cfg_sp);
  port_check_no_cmd_in_reset("in the second restore");
  port_check_device_rules("in the second restore");
  check_codes_stored(cfg_sp, cfg_default_code, cfg_hv_start, "after the second restore", checked,
                     distinct);
  $display(
      "restore_watchdog: checked %0d PHY codes against the stored set, %0d differ from the defaults",
      checked, distinct);
  check_results_saved(cfg_sp, "after the second restore");
endtask

// Run a test of this file, found is clear when the name is not one of them
task automatic run_test_cbt2d(input string name, output bit found);
  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "cbt_accuracy": test_cbt_accuracy();
    "cbt_budget": test_cbt_budget();
    "cbt_wide_eye": test_cbt_wide_eye();
    "cbt_no_eye": test_cbt_no_eye();
    "cbt_island": test_cbt_island();
    "cbt_reset_phase": test_cbt_reset_phase();
    "cbt_eye_stop": test_cbt_eye_stop();
    "cbt_borrow_watchdog": test_cbt_borrow_watchdog();
    "restore_watchdog": test_restore_watchdog();
    default: found = 1'b0;
  endcase
endtask
