// Top-level tests

// Test configuration
integer cfg_sp;
integer cfg_row_first;
integer cfg_row_last;
integer cfg_seed_code;
integer cfg_cs_pattern;
integer cfg_trials;
integer cfg_thresh;
integer cfg_coarse;
integer cfg_hyst;
integer cfg_bound;
integer cfg_pat_mode;
integer cfg_pat_seed;
integer cfg_vca_start;
integer cfg_vca_step;
integer cfg_vdq_start;
integer cfg_hv_start;
integer cfg_vca_boot;
integer cfg_vdq_boot;
integer cfg_hv_boot;
bit cfg_boot_apart = 1'b0;
bit cfg_keep_step_en = 1'b0;
integer cfg_default_code;
integer cfg_retry;
integer cfg_skew;
integer cfg_wdog[PGW_NUM_WDOG];
integer trained_sp[MAX_CH];
integer vref_power_on[MAX_CH][MAX_RANK];
integer saved_set[MAX_CH][MAX_RANK][2][64];
integer slot_buf[64];
reg [NUM_CH-1:0] forbid_complete;

localparam integer KIND_RO = 1;
localparam integer KIND_RW = 2;
localparam integer EYE_CS = PGW_CA_W;
localparam integer EYE_BITS = PGW_CA_W + 1;
localparam integer VREF_CA_DEVICE_DEFAULT = 'h4D;
localparam integer ROWS = 64;
localparam integer REF_RATE_NOMINAL = 3;

// Eye engine registers, EYE_ROW_LO to EYE_CFG
localparam integer EYE_REGS = 5;
integer cfg_eye[EYE_REGS];

// Tolerance of the trained codes in tests other than the accuracy target, which judges 2 taps
localparam integer CENTRE_TOLERANCE = 3;
localparam real OPENING_TOLERANCE = 2.0;

initial forbid_complete = '0;

// Count a failed check
task automatic fail(input string what);
  /*verilator no_inline_task*/
  $display("ERROR %0s (cycle %0d, %0t)", what, cyc, $time);
  errors = errors + 1;
endtask

task automatic check_eq(input string what, input longint seen, input longint expected);
  /*verilator no_inline_task*/
  if (seen != expected) fail($sformatf("%0s: seen 0x%0h, expected 0x%0h", what, seen, expected));
endtask

// Flag init_complete while it must stay low
always @(negedge clk) begin
  if (rst_n && (forbid_complete & mc_dfi_init_complete) != '0) begin
    $display("ERROR init_complete %b high while it must stay low at %0t", mc_dfi_init_complete,
             $time);
    errors = errors + 1;
  end
end

// Reset and register access

// Hold reset, release it between edges and return at the first edge after the release
task automatic reset_to_first_edge(input integer clocks);
  /*verilator no_inline_task*/
  rst_n = 1'b0;
  repeat (clocks) @(posedge clk);
  #(0.3);
  rst_n = 1'b1;
  @(posedge clk);
endtask

task automatic do_reset(input integer clocks);
  /*verilator no_inline_task*/
  integer c;
  reset_to_first_edge(clocks);
  repeat (3) @(posedge clk);
  for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 0;
endtask

task automatic reg_write(input [15:0] addr, input [31:0] data);
  /*verilator no_inline_task*/
  bit err;
  apb.write(addr, data, err);
  if (err) fail($sformatf("APB write 0x%04h = 0x%08h refused", addr, data));
endtask

task automatic reg_read(input [15:0] addr, output [31:0] data);
  /*verilator no_inline_task*/
  bit err;
  apb.read(addr, data, err);
  if (err) fail($sformatf("APB read 0x%04h refused", addr));
endtask

function automatic [15:0] ch_reg(input integer c, input [15:0] ofs);
  return PGW_REG_CH_BASE + 16'(c) * PGW_REG_CH_STRIDE + ofs;
endfunction

function automatic [15:0] results_addr(input integer c, input integer r, input integer sp,
                                       input integer slot);
  return PGW_REG_RESULTS_BASE + 16'(4 * ((c << 8) | (r << 7) | (sp << 6) | slot));
endfunction

function automatic [15:0] eye_rows_addr(input integer c, input integer row);
  return PGW_REG_EYE_ROWS_BASE + 16'(4 * (c * ROWS + row));
endfunction

// Configuration

function automatic [31:0] trial_cfg_value();
  return 32'(cfg_trials | (cfg_thresh << 4) | (cfg_coarse << 8) | (cfg_hyst << 12) | (cfg_bound << 16));
endfunction

function automatic [31:0] pat_cfg_value();
  return 32'(cfg_pat_mode | (cfg_pat_seed << 8));
endfunction

function automatic [31:0] cbt_cfg_value();
  return 32'(cfg_row_first | (cfg_row_last << 8) | (cfg_seed_code << 16) | (cfg_cs_pattern << 24));
endfunction

// VREF(CA) code of a row, 7 bits and wrapping
function automatic integer row_code(input integer row);
  return (cfg_vca_start + row * cfg_vca_step) & 'h7F;
endfunction

// Boot VREF values, equal to the sweep starts unless a test sets them apart
function automatic integer vca_boot();
  return cfg_boot_apart ? cfg_vca_boot : cfg_vca_start;
endfunction

function automatic integer vdq_boot();
  return cfg_boot_apart ? cfg_vdq_boot : cfg_vdq_start;
endfunction

function automatic integer hv_boot();
  return cfg_boot_apart ? cfg_hv_boot : cfg_hv_start;
endfunction

function automatic [31:0] vref_map_value(input integer start, input integer step,
                                         input integer boot);
  return 32'((start & 'h7F) | ((step & 3) << 8) | ((boot & 'h7F) << 16));
endfunction

function automatic integer row_count();
  return cfg_row_last - cfg_row_first + 1;
endfunction

task automatic config_defaults();
  /*verilator no_inline_task*/
  integer i;
  cfg_sp = 1;
  cfg_row_first = PGW_RST_CBT_CFG[5:0];
  cfg_row_last = PGW_RST_CBT_CFG[13:8];
  cfg_seed_code = PGW_RST_CBT_CFG[22:16];
  cfg_cs_pattern = PGW_RST_CBT_CFG[29:24];
  cfg_trials = PGW_RST_TRIAL_CFG[3:0];
  cfg_thresh = PGW_RST_TRIAL_CFG[7:4];
  cfg_coarse = PGW_RST_TRIAL_CFG[11:8];
  cfg_hyst = PGW_RST_TRIAL_CFG[14:12];
  cfg_bound = PGW_RST_TRIAL_CFG[23:16];
  cfg_pat_mode = PGW_RST_PAT_CFG[1:0];
  cfg_pat_seed = PGW_RST_PAT_CFG[30:8];
  cfg_vca_start = PGW_RST_VREF_MAP[6:0];
  cfg_vca_step = PGW_RST_VREF_MAP[9:8];
  cfg_vdq_start = PGW_RST_VREF_MAP[6:0];
  cfg_hv_start = PGW_RST_VREF_MAP[6:0];
  cfg_default_code = PGW_RST_DEFAULT_CODE[6:0];
  cfg_retry = PGW_RST_RETRY_CFG[3:0];
  cfg_skew = 0;
  cfg_eye[0] = PGW_RST_EYE_TAPS_LO;
  cfg_eye[1] = PGW_RST_EYE_TAPS_HI;
  cfg_eye[2] = PGW_RST_EYE_TAPS_LO;
  cfg_eye[3] = PGW_RST_EYE_TAPS_HI;
  cfg_eye[4] = PGW_RST_EYE_CFG;
  for (i = 0; i < PGW_NUM_WDOG; i = i + 1) cfg_wdog[i] = PGW_RST_WDOG;
endtask

// Draw a legal configuration around the reset values, with a few VREF(CA) rows
task automatic config_random();
  /*verilator no_inline_task*/
  config_defaults();
  cfg_pat_mode = $urandom_range(0, 3);
  cfg_pat_seed = $urandom_range(1, 32'h7F_FFFF);
  cfg_vca_start = $urandom_range(60, 80);
  cfg_row_first = $urandom_range(0, 20);
  cfg_row_last = cfg_row_first + $urandom_range(2, 3);
  cfg_cs_pattern = $urandom_range(0, 63);
  cfg_skew = $urandom_range(0, 16);
  cfg_hv_start = $urandom_range(0, 40);
  cfg_vdq_start = $urandom_range(0, 40);
  cfg_default_code = $urandom_range(62, 66);
  cfg_coarse = $urandom_range(4, 10);
  cfg_hyst = $urandom_range(1, 3);
  cfg_trials = $urandom_range(6, 10);
  cfg_thresh = cfg_trials - $urandom_range(0, 1);
  cfg_seed_code = ($urandom_range(0, 1) == 0) ? cfg_default_code : $urandom_range(0, 127);
endtask

task automatic write_config();
  /*verilator no_inline_task*/
  integer i;
  reg_write(PGW_REG_TRIAL_CFG, trial_cfg_value());
  reg_write(PGW_REG_PAT_CFG, pat_cfg_value());
  reg_write(PGW_REG_CBT_CFG, cbt_cfg_value());
  reg_write(PGW_REG_VREF_CA_MAP, vref_map_value(cfg_vca_start, cfg_vca_step, vca_boot()));
  reg_write(PGW_REG_VREF_DQ_MAP, vref_map_value(cfg_vdq_start, 1, vdq_boot()));
  reg_write(PGW_REG_HVREF_MAP, vref_map_value(cfg_hv_start, 1, hv_boot()));
  reg_write(PGW_REG_DEFAULT_CODE, 32'(cfg_default_code));
  reg_write(PGW_REG_RETRY_CFG, 32'(cfg_retry));
  for (i = 0; i < EYE_REGS; i = i + 1) reg_write(PGW_REG_EYE_ROW_LO + 16'(4 * i), 32'(cfg_eye[i]));
  for (i = 0; i < PGW_NUM_WDOG; i = i + 1)
    reg_write(PGW_REG_WDOG_BASE + 16'(4 * i), 32'(cfg_wdog[i]));

  // Leave out the oscillator baseline and tracking, which the tracking tests turn on
  if (!cfg_keep_step_en) reg_write(PGW_REG_STEP_EN, 32'h003);
  reg_write(PGW_REG_TRK_CTRL, PGW_RST_TRK_CTRL & ~32'h1);
  $display(
      "config: rows %0d to %0d (VREF(CA) codes %0d to %0d), seed code %0d, CS pattern 0x%02h, trials %0d thresh %0d coarse %0d hyst %0d bound %0d, pattern mode %0d seed 0x%0h, default code %0d, retries %0d",
      cfg_row_first, cfg_row_last, row_code(cfg_row_first), row_code(cfg_row_last), cfg_seed_code,
      cfg_cs_pattern, cfg_trials, cfg_thresh, cfg_coarse, cfg_hyst, cfg_bound, cfg_pat_mode,
      cfg_pat_seed, cfg_default_code, cfg_retry);
endtask

task automatic load_table();
  /*verilator no_inline_task*/
  integer i;
  for (i = 0; i < PGW_TBL_ENTRIES; i = i + 1)
    reg_write(PGW_REG_TABLE_BASE + 16'(4 * i), 32'(table_entry(i)));
  $display("table: %0d entries written", PGW_TBL_ENTRIES);
endtask

task automatic set_table_valid();
  /*verilator no_inline_task*/
  reg_write(PGW_REG_CTRL, 32'h1 << PGW_CTRL_TABLE_VALID);
endtask

// Device models

task automatic phy_query();
  /*verilator no_inline_task*/
  ->phy_query_ev;
  #(0.01);
endtask

// Shapes, islands and true VREF(CA) rows, which tb_top does not pass on
integer x_set[MAX_CH][MAX_RANK][2][EYE_BITS];
integer x_shape[MAX_CH][MAX_RANK][2][EYE_BITS];
integer x_band[MAX_CH][MAX_RANK][2][EYE_BITS];
integer x_island_start[MAX_CH][MAX_RANK][2][EYE_BITS];
integer x_island_len[MAX_CH][MAX_RANK][2][EYE_BITS];
integer q_true_row[MAX_CH][MAX_RANK];
integer x_open_vref[MAX_CH][MAX_RANK][2];
real q_open[MAX_CH][MAX_RANK][2];
event dev_extra_ev;
event dev_row_query_ev;
event dev_open_query_ev;

initial begin : x_init
  integer c;
  integer r;
  integer s;
  integer b;
  for (c = 0; c < MAX_CH; c = c + 1)
  for (r = 0; r < MAX_RANK; r = r + 1)
  for (s = 0; s < 2; s = s + 1)
  for (b = 0; b < EYE_BITS; b = b + 1) x_set[c][r][s][b] = 0;
end

genvar dev_g;
generate
  for (dev_g = 0; dev_g < NUM_CH; dev_g = dev_g + 1) begin : g_dev
    always @(dev_extra_ev) begin : apply_extra
      integer r;
      integer s;
      integer b;
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        for (s = 0; s < 2; s = s + 1) begin
          for (b = 0; b < EYE_BITS; b = b + 1) begin
            if (x_set[dev_g][r][s][b] != 0) begin
              g_ch[dev_g].phy.set_eye_shape(r, b, s, x_shape[dev_g][r][s][b],
                                            x_band[dev_g][r][s][b]);
              g_ch[dev_g].phy.set_island(r, b, s, x_island_start[dev_g][r][s][b],
                                         x_island_len[dev_g][r][s][b]);
              x_set[dev_g][r][s][b] = 0;
            end
          end
        end
      end
    end

    always @(dev_row_query_ev) begin : row_query
      integer r;
      for (r = 0; r < NUM_RANK; r = r + 1)
      q_true_row[dev_g][r] = g_ch[dev_g].phy.true_vref_ca_row(
          r, cfg_vca_start, cfg_vca_step, cfg_row_first, cfg_row_last);
    end

    always @(dev_open_query_ev) begin : open_query
      integer r;
      integer k;
      for (r = 0; r < NUM_RANK; r = r + 1)
      for (k = 0; k < 2; k = k + 1)
      q_open[dev_g][r][k] = g_ch[dev_g].phy.composite_opening(r, x_open_vref[dev_g][r][k]);
    end
  end
endgenerate

task automatic add_eye(input integer c, input integer r, input integer b, input integer sp,
                       input integer centre, input integer width, input integer vref_centre,
                       input integer half_height);
  /*verilator no_inline_task*/
  eye_t e;
  e.ch = 8'(c);
  e.rank = 8'(r);
  e.bit_index = 8'(b);
  e.sp = 8'(sp);
  e.centre = 8'(centre);
  e.width = 8'(width);
  e.vref_centre = 8'(vref_centre);
  e.half_height = 8'(half_height);
  eye_cmds.push_back(e);
  x_set[c][r][sp][b] = 1;
  x_shape[c][r][sp][b] = tb_pkg::SHAPE_ELLIPSE;
  x_band[c][r][sp][b] = 0;
  x_island_start[c][r][sp][b] = 0;
  x_island_len[c][r][sp][b] = 0;
endtask

// Give an eye added before another shape or an island
task automatic eye_shape(input integer c, input integer r, input integer b, input integer sp,
                         input integer shape, input integer band);
  /*verilator no_inline_task*/
  x_shape[c][r][sp][b] = shape;
  x_band[c][r][sp][b]  = band;
endtask

task automatic eye_island(input integer c, input integer r, input integer b, input integer sp,
                          input integer start, input integer length);
  /*verilator no_inline_task*/
  x_island_start[c][r][sp][b] = start;
  x_island_len[c][r][sp][b] = length;
endtask

task automatic apply_eyes();
  /*verilator no_inline_task*/
  ->phy_setup_ev;
  #(0.01);
  ->dev_extra_ev;
  #(0.01);
  eye_cmds.delete();
endtask

task automatic query_true_rows();
  /*verilator no_inline_task*/
  ->dev_row_query_ev;
  #(0.01);
endtask

// Read the composite opening of a rank at two VREF(CA) codes
task automatic query_openings(input integer c, input integer r, input integer code0,
                              input integer code1, output real open0, output real open1);
  /*verilator no_inline_task*/
  x_open_vref[c][r][0] = code0;
  x_open_vref[c][r][1] = code1;
  ->dev_open_query_ev;
  #(0.01);
  open0 = q_open[c][r][0];
  open1 = q_open[c][r][1];
endtask

// VREF(CA) centre of the default eyes, the middle of the swept codes
function automatic integer eye_vref_centre();
  return row_code((cfg_row_first + cfg_row_last) / 2);
endfunction

// Put every CA eye within the skew around the default code and CS near it, at one VREF(CA) centre
task automatic eyes_around(input integer vref_centre, input integer height_lo,
                           input integer height_hi);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer sp;
  integer height;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (sp = 0; sp < 2; sp = sp + 1) begin
        height = $urandom_range(height_lo, height_hi);
        for (b = 0; b < PGW_CA_W; b = b + 1)
        add_eye(c, r, b, sp, cfg_default_code - cfg_skew / 2 + $urandom_range(0, cfg_skew),
                $urandom_range(44, 56), vref_centre, height);
        add_eye(c, r, EYE_CS, sp, cfg_default_code - 3 + $urandom_range(0, 6), $urandom_range(44, 56),
                vref_centre, height);
      end
    end
  end
  apply_eyes();
endtask

// Keep the eyes wide open over every VREF(CA) code that the tests use
task automatic eyes_normal();
  /*verilator no_inline_task*/
  eyes_around(eye_vref_centre(), 100, 127);
endtask

// Keep both the reset code and the configured default inside the eye, with codes below far outside
function automatic integer high_eye_centre();
  return ((cfg_default_code > PGW_RST_DEFAULT_CODE) ? cfg_default_code : PGW_RST_DEFAULT_CODE) + 8;
endfunction

// Place every CA and CS eye just above the default code, so that codes below it are far outside
task automatic eyes_high(input integer centre, input integer width);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer sp;
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (sp = 0; sp < 2; sp = sp + 1)
  for (b = 0; b < EYE_BITS; b = b + 1) add_eye(c, r, b, sp, centre, width, eye_vref_centre(), 127);
  apply_eyes();
endtask

task automatic record_power_on_vref();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) vref_power_on[c][r] = q_vref_ca[c][r];
  end
endtask

// CBT sessions seen at the ports

localparam integer PH_NONE = -1;
localparam integer PH_ENTRY = 1;
localparam integer PH_CENTRE = 2;
localparam integer PH_SWEEP = 4;
localparam integer PH_EYE = 5;
localparam integer PH_RECENTRE = 7;
localparam integer PH_CLEANUP = 10;
localparam integer EYE_QUIET = 400;

// Phases of the last pulse in the model's analysis
localparam integer M_CS = 0;
localparam integer M_DESKEW = 1;
localparam integer M_SWEEP = 2;
localparam integer M_RECENTRE = 3;

integer watch_sessions[MAX_CH][MAX_RANK];
integer watch_strobes[MAX_CH][MAX_RANK];
integer watch_pulses[MAX_CH][MAX_RANK];
integer watch_row_pulses[MAX_CH][MAX_RANK];
integer watch_last_pulse[MAX_CH][MAX_RANK];
integer watch_vref[MAX_CH][MAX_RANK];
integer watch_cs[MAX_CH][MAX_RANK];
integer watch_ca[MAX_CH][MAX_RANK][PGW_CA_W];
integer watch_entry[MAX_CH][MAX_RANK];
integer watch_entry_last[MAX_CH][MAX_RANK];
integer watch_sweep_end[MAX_CH][MAX_RANK];
integer watch_job_end[MAX_CH][MAX_RANK];
integer watch_exit[MAX_CH][MAX_RANK];
integer watch_clocks[MAX_CH][MAX_RANK][2];
reg watch_prev_cke[MAX_CH][MAX_RANK];
reg watch_prev_dqs[MAX_CH];

initial begin : watch_init
  integer c;
  integer r;
  integer i;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    watch_prev_dqs[c] = 1'b0;
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      watch_sessions[c][r] = 0;
      watch_strobes[c][r] = 0;
      watch_pulses[c][r] = 0;
      watch_row_pulses[c][r] = 0;
      watch_last_pulse[c][r] = 0;
      watch_vref[c][r] = -1;
      watch_cs[c][r] = -1;
      for (i = 0; i < PGW_CA_W; i = i + 1) watch_ca[c][r][i] = -1;
      watch_entry[c][r] = -1;
      watch_entry_last[c][r] = -1;
      watch_sweep_end[c][r] = -1;
      watch_job_end[c][r] = -1;
      watch_exit[c][r] = 0;
      watch_clocks[c][r][0] = 0;
      watch_clocks[c][r][1] = 0;
      watch_prev_cke[c][r] = 1'b0;
    end
  end
end

// Read the VREF(CA) code on the lanes of the table
function automatic integer lanes_vref_code(input integer c);
  integer i;
  integer v;
  v = 0;
  for (i = 0; i < 7; i = i + 1)
  if (phy_train_dq[c*16+(table_entry(PGW_TBL_LANE_VREF+i)&15)] === 1'b1) v = v | (1 << i);
  return v;
endfunction

always @(negedge clk) begin : cbt_watch
  integer c;
  integer r;
  integer i;
  integer ma;
  integer op;
  reg cke_now;
  reg dqs_now;
  reg [5:0] ca0;
  reg [5:0] ca2;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    dqs_now = phy_train_dqs[c*2+(table_entry(PGW_TBL_LANE_VREF_STROBE)&1)];
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cke_now = phy_dfi_cke[c*CMD_W+r];

      // Start a session at CKE low
      if (rst_n && phy_dfi_reset_n[c] === 1'b1 && watch_prev_cke[c][r] === 1'b1 && cke_now === 1'b0) begin
        watch_sessions[c][r] = watch_sessions[c][r] + 1;
        watch_strobes[c][r] = 0;
        watch_pulses[c][r] = 0;
        watch_row_pulses[c][r] = 0;
        watch_cs[c][r] = -1;
        for (i = 0; i < PGW_CA_W; i = i + 1) watch_ca[c][r][i] = -1;
      end
      watch_prev_cke[c][r] = cke_now;

      // Count the VREF(CA) loads and pulses of a rank in CKE low
      if (cke_now === 1'b0 && phy_dfi_reset_n[c] === 1'b1) begin
        if (dqs_now === 1'b1 && watch_prev_dqs[c] !== 1'b1) begin
          watch_strobes[c][r] = watch_strobes[c][r] + 1;
          watch_row_pulses[c][r] = 0;

          // Note the end of the sweep at the load of the chosen row
          if (watch_strobes[c][r] == 2 + row_count()) begin
            watch_sweep_end[c][r] = watch_last_pulse[c][r];
            watch_job_end[c][r]   = cyc;
          end
          watch_vref[c][r] = lanes_vref_code(c);
        end
        if (phy_dfi_cs[c*CMD_W+r] === 1'b1) begin
          watch_pulses[c][r] = watch_pulses[c][r] + 1;
          watch_row_pulses[c][r] = watch_row_pulses[c][r] + 1;
          watch_last_pulse[c][r] = cyc;
          watch_cs[c][r] = integer'(phy_cs_code[(c*NUM_RANK+r)*7+:7]);
          for (i = 0; i < PGW_CA_W; i = i + 1)
          watch_ca[c][r][i] = integer'(phy_ca_code[((c*NUM_RANK+r)*6+i)*7+:7]);
        end
      end

      // Time each rank from its CBT entry MRW to the VREF(CA) MRW after its exit
      ca0 = phy_dfi_address[c*PGW_ADDR_W+:6];
      ca2 = phy_dfi_address[c*PGW_ADDR_W+12+:6];
      if (rst_n && cke_now === 1'b1 && phy_dfi_cs[c*CMD_W+r] === 1'b1 &&
          ca0[4:0] == PGW_CA_MRW1_A[4:0] && ca2[4:0] == PGW_CA_MRW2_A[4:0]) begin
        ma = integer'(phy_dfi_address[c*PGW_ADDR_W+6+:6]);
        op = integer'({ca0[5], ca2[5], phy_dfi_address[c*PGW_ADDR_W+18+:6]});
        if (ma == tb_pkg::tbl_field_ma(tb_pkg::F_CBT)) begin
          if (tb_pkg::tbl_field_get(tb_pkg::F_CBT, op) != 0) begin
            watch_entry[c][r] = cyc;
            watch_entry_last[c][r] = cyc;
            watch_exit[c][r] = 0;
          end else if (watch_entry[c][r] >= 0) begin
            watch_exit[c][r] = 1;
          end
        end else if (ma == tb_pkg::tbl_field_ma(tb_pkg::F_VREF_CA) && watch_exit[c][r] == 1) begin
          watch_clocks[c][r][mc_dfi_frequency[c]] = cyc - watch_entry[c][r] + 1;
          watch_exit[c][r] = 0;
          watch_entry[c][r] = -1;
        end
      end
    end
    watch_prev_dqs[c] = dqs_now;
  end
end

// Name the phase of a rank's running session from its loads and pulses
function automatic integer watch_phase(input integer c, input integer r);
  integer k;
  k = watch_strobes[c][r];
  if (watch_sessions[c][r] == 0) return PH_NONE;
  if (k == 0) return PH_ENTRY;
  if (k == 1) return PH_CENTRE;
  if (k < 1 + row_count()) return PH_SWEEP;
  if (k == 1 + row_count())
    return (watch_pulses[c][r] > 0 && cyc - watch_last_pulse[c][r] > EYE_QUIET) ? PH_EYE : PH_SWEEP;
  if (k == 2 + row_count()) return PH_RECENTRE;
  return PH_CLEANUP;
endfunction

function automatic string phase_name(input integer ph);
  case (ph)
    PH_ENTRY: return "entry";
    PH_CENTRE: return "CS centering or deskew";
    PH_SWEEP: return "sweep";
    PH_EYE: return "eye job";
    PH_RECENTRE: return "re-centering";
    PH_CLEANUP: return "cleanup";
    default: return "none";
  endcase
endfunction

// Controller requests

task automatic request_init(input integer c, input integer sp);
  /*verilator no_inline_task*/
  mc_freq[c] <= sp[0];
  @(posedge clk);
  mc_init_req[c*16+:16] = mc_init_req[c*16+:16] + 16'd1;
endtask

task automatic request_init_all(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  for (c = 0; c < NUM_CH; c = c + 1) request_init(c, sp);
endtask

task automatic wait_inits();
  /*verilator no_inline_task*/
  integer c;
  repeat (4) @(posedge clk);
  while (mc_init_busy != '0) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (mc_init_result[c*2+:2] != 2'd1) fail($sformatf("ch%0d initialization did not complete", c));
  end
endtask

// Wait for init_complete of every channel without the controller model's sequence
task automatic wait_complete_all(input integer timeout);
  /*verilator no_inline_task*/
  integer n;
  n = 0;
  while (mc_dfi_init_complete != {NUM_CH{1'b1}}) begin
    @(posedge clk);
    n = n + 1;
    if (n > timeout) begin
      fail($sformatf("init_complete %b after %0d clocks", mc_dfi_init_complete, timeout));
      break;
    end
  end
endtask

task automatic print_times();
  /*verilator no_inline_task*/
  integer c;
  reg [31:0] v;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
    $display("ch%0d: training run took %0d DFI clocks (CH_TIME)", c, v);
  end
endtask

// Drop recorded pulses and device trials
task automatic clear_monitor(input bit drop_pending);
  /*verilator no_inline_task*/
  integer n;
  n = 0;
  while (!drop_pending && fb_ptr < pulses.size() && n < 1000) begin
    @(negedge clk);
    n = n + 1;
  end
  pulses.delete();
  pulse_fb.delete();
  fb_ptr = 0;
  cbt_return_log.delete();
  tb_pkg::cbt_trials.delete();
endtask

// Start every channel cold after a reset
task automatic cold_start_all(input bit eyes);
  /*verilator no_inline_task*/
  do_reset(8);
  record_power_on_vref();
  if (eyes) eyes_normal();
  write_config();
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  clear_monitor(1'b1);
  request_init_all(cfg_sp);
endtask

// Expected status

function automatic [31:0] ch_state_value(
    input integer own, input integer step, input bit busy, input bit done, input bit failed,
    input bit aborted, input integer retries, input integer err, input integer fail_step,
    input integer trained, input integer sp);
  return 32'(own | (step << 4) | (busy << 8) | (done << 9) | (failed << 10) | (aborted << 11) | (retries << 12) |
             (err << 16) | (fail_step << 20) | (trained << 24) | (sp << 26));
endfunction

function automatic [31:0] step_status_value(input integer s0, input integer s1, input integer rest);
  integer s;
  reg [31:0] v;
  v = 32'(s0 | (s1 << 2));
  for (s = 2; s < PGW_NUM_STEPS; s = s + 1) v = v | 32'(rest << (2 * s));

  return v;
endfunction

`include "tb_cbt2d.svh"

// Expected codes of every rank, the defaults where exp_set is clear
integer exp_set[MAX_CH][MAX_RANK];
integer exp_ca[MAX_CH][MAX_RANK][PGW_CA_W];
integer exp_cs[MAX_CH][MAX_RANK];

task automatic expect_defaults();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  for (c = 0; c < MAX_CH; c = c + 1) for (r = 0; r < MAX_RANK; r = r + 1) exp_set[c][r] = 0;
endtask

// Expect the codes of a stored result set
task automatic expect_slots(input integer c, input integer r, input integer slot[64]);
  /*verilator no_inline_task*/
  integer i;
  exp_set[c][r] = 1;
  for (i = 0; i < PGW_CA_W; i = i + 1) exp_ca[c][r][i] = slot[PGW_SLOT_CA+i];
  exp_cs[c][r] = slot[PGW_SLOT_CS];
endtask

// Check every code of a channel against the expected CA and CS codes and the defaults
task automatic check_phy_codes(input integer c);
  /*verilator no_inline_task*/
  integer r;
  integer i;
  integer k;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    k = c * NUM_RANK + r;
    for (i = 0; i < PGW_CA_W; i = i + 1)
    check_eq($sformatf("ch%0d rank%0d phy_ca_code bit %0d", c, r, i), phy_ca_code[(k*6+i)*7+:7],
             exp_set[c][r] ? exp_ca[c][r][i] : cfg_default_code);
    check_eq($sformatf("ch%0d rank%0d phy_cs_code", c, r), phy_cs_code[k*7+:7],
             exp_set[c][r] ? exp_cs[c][r] : cfg_default_code);
    for (i = 0; i < PGW_BYTES; i = i + 1) begin
      check_eq($sformatf("ch%0d rank%0d phy_wdqs_code byte %0d", c, r, i),
               phy_wdqs_code[(k*2+i)*7+:7], cfg_default_code);

      check_eq($sformatf("ch%0d rank%0d phy_gate_code byte %0d", c, r, i),
               phy_gate_code[(k*2+i)*7+:7], cfg_default_code);
      check_eq($sformatf("ch%0d rank%0d phy_gate_coarse byte %0d", c, r, i),
               phy_gate_coarse[(k*2+i)*4+:4], 0);
      check_eq($sformatf("ch%0d rank%0d phy_trk_code byte %0d", c, r, i),
               phy_trk_code[(k*2+i)*7+:7], cfg_default_code);
    end
    for (i = 0; i < PGW_LANES; i = i + 1) begin
      check_eq($sformatf("ch%0d rank%0d phy_rdq_code lane %0d", c, r, i),
               phy_rdq_code[(k*18+i)*7+:7], cfg_default_code);
      check_eq($sformatf("ch%0d rank%0d phy_wdq_code lane %0d", c, r, i),
               phy_wdq_code[(k*18+i)*7+:7], cfg_default_code);
    end
  end
  check_eq($sformatf("ch%0d phy_hvref_code", c), phy_hvref_code[c*7+:7], hv_boot());
  check_eq($sformatf("ch%0d phy_train_dq_oe", c), phy_train_dq_oe[c*16+:16], 0);
  check_eq($sformatf("ch%0d phy_train_dqs", c), phy_train_dqs[c*2+:2], 0);
endtask

// Read one rank's result set
task automatic read_results_set(input integer c, input integer r, input integer sp,
                                output integer slot[64]);
  /*verilator no_inline_task*/
  integer i;
  reg [31:0] v;
  for (i = 0; i < 64; i = i + 1) begin
    reg_read(results_addr(c, r, sp, i), v);
    if (apb.last_waits < 2) fail($sformatf("results read with %0d wait states", apb.last_waits));
    slot[i] = integer'(v);
  end
endtask

// Centre of an edge slot, left plus right shifted right by one
function automatic integer edge_centre(input integer s);
  return ((s & 'h7F) + ((s >> 8) & 'h7F)) >> 1;
endfunction

// Check one rank's stored set against itself, the model and the device's true centres
task automatic check_rank_set(input integer c, input integer r, input integer sp,
                              input integer slot[64], input cbt2d_t m, input bit judge,
                              inout integer misses);
  /*verilator no_inline_task*/
  integer i;
  integer row;
  integer offset;
  real open_chosen;
  real open_best;
  string who;
  who = $sformatf("ch%0d rank%0d sp%0d", c, r, sp);

  // Slots that follow from other slots
  check_eq({who, " valid mark"}, slot[PGW_SLOT_VALID], PGW_SLOT_VALID_MARK);
  for (i = 0; i < PGW_CA_W; i = i + 1)
  check_eq($sformatf("%0s CA%0d code against the centre of its re-centering edges (slot %0d)", who,
                     i, 56 + i), slot[PGW_SLOT_CA+i], edge_centre(slot[56+i]));
  check_eq({who, " CS code against the centre of its centering edges (slot 62)"}, slot[PGW_SLOT_CS],
           edge_centre(slot[62]));
  row = slot[54] & 'h3F;
  if (row < cfg_row_first || row > cfg_row_last)
    fail($sformatf("%0s chosen row %0d outside the swept rows %0d to %0d", who, row, cfg_row_first,
                   cfg_row_last));
  check_eq({who, " VREF(CA) slot against the chosen row's code"}, slot[PGW_SLOT_VREF_CA],
           row_code(row));
  check_eq({who, " no-eye bit of slot 55"}, (slot[55] >> 4) & 1, 0);

  // Slots of the steps that do not run
  for (i = PGW_SLOT_WDQS; i < PGW_SLOT_VREF_CA; i = i + 1)
  check_eq($sformatf("%0s slot %0d", who, i), slot[i],
           (i == PGW_SLOT_GATE_COARSE || i == PGW_SLOT_GATE_COARSE + 1) ? 0 : cfg_default_code);
  check_eq({who, " VREF(DQ) slot"}, slot[PGW_SLOT_VREF_DQ], vdq_boot());
  check_eq({who, " host VREF slot"}, slot[PGW_SLOT_HVREF], hv_boot());

  // The reference model, bit for bit
  for (i = 0; i < PGW_CA_W; i = i + 1)
  check_eq($sformatf("%0s CA%0d code against the model", who, i), slot[PGW_SLOT_CA+i], m.ca_code[i]);
  check_eq({who, " CS code against the model"}, slot[PGW_SLOT_CS], m.cs_code);
  check_eq({who, " chosen row against the model"}, row, m.vref_row);
  check_eq({who, " VREF(CA) code against the model"}, slot[PGW_SLOT_VREF_CA], m.vref_code);
  check_eq({who, " chosen column against the model"}, (slot[54] >> 8) & 'h7F, m.eye_col);
  check_eq({who, " eye maximum against the model"}, slot[55] & 'hF, m.eye_max);
  for (i = 54; i < 63; i = i + 1)
  if (m.slot[i] >= 0) check_eq($sformatf("%0s slot %0d against the model", who, i), slot[i], m.slot[i]);

  // The device model's true centres
  for (i = 0; i < EYE_BITS; i = i + 1) begin
    offset = ((i < PGW_CA_W) ? slot[PGW_SLOT_CA+i] : slot[PGW_SLOT_CS]) - q_true_centre[c][r][i];
    if (judge && (offset > CENTRE_TOLERANCE || offset < -CENTRE_TOLERANCE)) begin
      fail($sformatf("%0s %0s trained %0d taps from the true centre %0d", who,
                     (i < PGW_CA_W) ? $sformatf("CA%0d", i) : "CS", offset, q_true_centre[c][r][i]));
      misses = misses + 1;
    end
  end

  // The chosen row opens the composite eye nearly as wide as the widest row
  if (judge && q_true_row[c][r] < 0) begin
    fail($sformatf("%0s no row opens the device model's composite eye", who));
    misses = misses + 1;
  end else if (judge) begin
    query_openings(c, r, row_code(row), row_code(q_true_row[c][r]), open_chosen, open_best);
    if (open_chosen < open_best - OPENING_TOLERANCE) begin
      fail($sformatf("%0s chosen row %0d opens %0.1f taps, true row %0d opens %0.1f", who, row,
                     open_chosen, q_true_row[c][r], open_best));
      misses = misses + 1;
    end
  end
endtask

// Check the row store of a channel against the last rank's stored count
task automatic check_row_store(input integer c, input integer slot[64]);
  /*verilator no_inline_task*/
  integer row;
  integer full;
  reg [31:0] v;
  full = 0;
  for (row = 0; row < ROWS; row = row + 1) begin
    reg_read(eye_rows_addr(c, row), v);
    if (!v[15]) begin
      full = full + 1;
      if (row < cfg_row_first || row > cfg_row_last)
        fail($sformatf("ch%0d row store row %0d not empty outside the sweep: 0x%04h", c, row, v));
      if (v[6:0] > v[13:7])
        fail($sformatf("ch%0d row store row %0d left %0d above right %0d", c, row, v[6:0], v[13:7]));
    end
  end
  check_eq($sformatf("ch%0d rows of the row store that are not empty", c), full,
           (slot[55] >> 8) & 'h7F);
endtask

// Set when the set-point checks have given the step-start codes of the next analysis
bit clk_start_set = 1'b0;

// Set when a failed cold start that named set point 1 failed at the borrowed clock
bit clk_borrowed_failure = 1'b0;

// Result set of set point 0 of every rank, read by the set-point checks
integer clk_sp0_slot[MAX_CH][MAX_RANK][64];

// Fields of the reference model's plan of an initialization
localparam integer PLAN_ERR_MASK = 'hF;
localparam integer PLAN_FINAL_SP = 'h10;
localparam integer PLAN_TRAIN_SP0 = 'h20;
localparam integer PLAN_TRAIN_SP1 = 'h40;
localparam integer PLAN_SWITCH_SHIFT = 8;
localparam integer PLAN_SWITCH_MASK = 'hFF;
localparam integer PLAN_CHANGE = 'h10000;

// Check one channel and its devices after a successful training, accuracy misses counted
task automatic check_trained_ch(input integer c, input integer sp, input bit cold,
                                input bit judge, inout integer misses);
  /*verilator no_inline_task*/
  integer r;
  integer slot[64];
  integer last_slot[64];
  reg [31:0] v;
  reg [31:0] irq_status;
  cbt2d_t m;
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  trained_sp[c] = trained_sp[c] | (1 << sp);
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
           PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 0, 0, 0, 0, 0, trained_sp[c], sp));
  reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
  check_eq($sformatf("ch%0d CH_STEP_STATUS", c), v, step_status_value(
           cold ? PGW_SST_OK : PGW_SST_NOT_RUN, PGW_SST_OK, PGW_SST_DISABLED));
  reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
  $display("ch%0d: training run took %0d DFI clocks (CH_TIME)", c, v);
  if (v == 0) fail($sformatf("ch%0d CH_TIME is zero after a training run", c));
  if (!irq_status[PGW_IRQ_DONE_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS done bit clear", c));
  if (irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit set", c));

  // A cold start trains from the default codes and the start code
  if (clk_start_set);
  else if (cold) cbt2d_expect_cold_start();
  else cbt2d_expect_from_pulses();
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    cbt2d_analyse(c, r, m);
    read_results_set(c, r, sp, slot);
    $display(
        "ch%0d rank%0d: %0d sessions, %0d pulses, CA %0d %0d %0d %0d %0d %0d CS %0d, row %0d (VREF(CA) %0d), column %0d, max %0d, %0d rows with a pass, CBT %0d clocks",
        c, r, watch_sessions[c][r], m.trials, slot[0], slot[1], slot[2], slot[3], slot[4],
        slot[5], slot[6], slot[54] & 'h3F, slot[PGW_SLOT_VREF_CA], (slot[54] >> 8) & 'h7F,
        slot[55] & 'hF, (slot[55] >> 8) & 'h7F, watch_clocks[c][r][sp]);
    $display("ch%0d rank%0d: true centres CA %0d %0d %0d %0d %0d %0d CS %0d, true row %0d", c, r,
             q_true_centre[c][r][0], q_true_centre[c][r][1], q_true_centre[c][r][2],
             q_true_centre[c][r][3], q_true_centre[c][r][4], q_true_centre[c][r][5],
             q_true_centre[c][r][6], q_true_row[c][r]);
    if (m.sessions != 1)
      fail($sformatf("ch%0d rank%0d: %0d CBT sessions in the model, expected 1", c, r, m.sessions));
    if (m.complete == 0)
      fail($sformatf("ch%0d rank%0d: the model's flow did not reach the final codes", c, r));
    check_rank_set(c, r, sp, slot, m, judge, misses);
    expect_slots(c, r, slot);
    check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), q_in_cbt[c][r], 0);
    check_eq($sformatf("ch%0d rank%0d device CKE", c, r), q_cke[c][r], 1);
    check_eq($sformatf("ch%0d rank%0d device VREF(CA)", c, r), q_vref_ca[c][r],
             slot[PGW_SLOT_VREF_CA]);
    last_slot = slot;
  end
  check_phy_codes(c);

  // The last rank's CS re-centering and its eye job
  reg_read(ch_reg(c, PGW_REG_CH_EDGE), v);
  check_eq($sformatf("ch%0d CH_EDGE", c), v,
           (last_slot[62] & 'h7F) | (((last_slot[62] >> 8) & 'h7F) << 8) |
               (edge_centre(last_slot[62]) << 16) | (((last_slot[62] >> 7) & 1) << 25) |
               (((last_slot[62] >> 15) & 1) << 26));
  reg_read(ch_reg(c, PGW_REG_CH_EYE), v);
  check_eq($sformatf("ch%0d CH_EYE", c), v,
           (last_slot[54] & 'h3F) | (((last_slot[54] >> 8) & 'h7F) << 8) |
               ((last_slot[55] & 'hF) << 16) | (1 << 31));
  check_row_store(c, last_slot);
  cbt2d_check_rows(c, NUM_RANK - 1);
endtask

// Check every channel and its devices after a successful training
task automatic check_trained(input integer sp, input bit cold);
  /*verilator no_inline_task*/
  check_trained_judged(sp, cold, 1'b1);
endtask

// Check every channel after a successful training, the accuracy against the true centres if judge
task automatic check_trained_judged(input integer sp, input bit cold, input bit judge);
  /*verilator no_inline_task*/
  integer c;
  integer misses;
  integer other;
  check_sp_begin(sp, cold, other);
  phy_query();
  query_true_rows();
  misses = 0;
  for (c = 0; c < NUM_CH; c = c + 1) check_trained_ch(c, sp, cold, judge, misses);
  cbt2d_check_last_map();
  check_sp_end(other);
  if (misses != 0)
    $display("check_trained: %0d codes or rows outside %0d taps of the true centres or the widest row",
             misses, CENTRE_TOLERANCE);
endtask

// Check the set point 0 result sets that a cold start naming set point 1 trained first at their
// own clock, and leave only the pulses made at the clock of set point sp for the next checks
task automatic check_sp_begin(input integer sp, input bit cold, output integer other);
  /*verilator no_inline_task*/
  integer c;
  other = clk_pulses_at(1 - sp);
  if (other > 0 && sp == 0) fail($sformatf("%0d CBT pulses at the set point 1 clock", other));
  if (other > 0 && sp == 1) begin
    $display("check_trained: set point 0 trained first, %0d pulses at its clock", other);
    clk_check_sp0_sets(1'b0);
    for (c = 0; c < NUM_CH; c = c + 1) trained_sp[c] = trained_sp[c] | 1;
    if (cold) begin
      clk_start_set = 1'b1;
      cbt2d_expect_borrowed();
    end
  end
  if (other > 0) clk_pulses_keep(sp);
endtask

// Put every pulse back after check_sp_begin
task automatic check_sp_end(input integer other);
  /*verilator no_inline_task*/
  if (other > 0) clk_pulses_restore();
  clk_start_set = 1'b0;
endtask

// Check one channel and its devices after a failed or aborted cold-start training
task automatic check_failed_ch(input integer c, input integer sp, input integer err,
                               input integer retries, input bit aborted, input integer stop_phase);
  /*verilator no_inline_task*/
  integer r;
  integer sessions;
  bit held;
  bit borrowed;
  reg [31:0] v;
  reg [31:0] irq_status;
  cbt2d_t m;

  // A cold start that names set point 1 holds the devices of a failed channel in reset, and a
  // failure at the borrowed clock follows a complete set point 0 training with one CBT entry,
  // inside which the borrowed step makes its retries
  held = (sp == 1);
  borrowed = held && clk_borrowed_failure;
  if (held) err = PGW_ERR_RESET_HELD;
  sessions = borrowed ? 1 : retries + 1;
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  for (r = 0; r < MAX_RANK; r = r + 1) exp_set[c][r] = 0;
  reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
  $display("ch%0d: failed training run took %0d DFI clocks (CH_TIME)", c, v);
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
           PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 1, aborted, retries, err, PGW_STEP_CBT, trained_sp[c], sp));
  reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
  check_eq($sformatf("ch%0d CH_STEP_STATUS steps 0 and 1", c), v & 32'hF,
           PGW_SST_OK | (PGW_SST_FAILED << 2));
  if (irq_status[PGW_IRQ_DONE_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS done bit set", c));
  if (!irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit clear", c));
  if (!borrowed) cbt2d_expect_cold_start();
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    cbt2d_analyse(c, r, m);
    $display("ch%0d rank%0d: %0d sessions at the ports, model %0d sessions, %0d pulses, last phase %0d, last row %0d",
             c, r, watch_sessions[c][r], m.sessions, m.trials, m.phase, m.last_row);
    if (r == 0) begin
      if (m.sessions != sessions)
        fail($sformatf("ch%0d rank0: %0d CBT sessions, expected %0d", c, m.sessions, sessions));
      if (m.attempts != retries + 1)
        fail($sformatf("ch%0d rank0: %0d CBT attempts, expected %0d", c, m.attempts, retries + 1));
      if (m.complete != 0)
        fail($sformatf("ch%0d rank0: the model's flow completed before the step was stopped", c));
      if (stop_phase >= 0 && m.phase != stop_phase)
        fail($sformatf("ch%0d rank0: last pulse in phase %0d, expected phase %0d", c, m.phase,
                       stop_phase));
    end else if (m.trials != 0) begin
      fail($sformatf("ch%0d rank%0d: %0d CBT pulses after the failed step", c, r, m.trials));
    end
    reg_read(results_addr(c, r, sp, PGW_SLOT_VALID), v);
    check_eq($sformatf("ch%0d rank%0d sp%0d results slot 63", c, r, sp), v, 0);
    check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), q_in_cbt[c][r], 0);
    check_eq($sformatf("ch%0d rank%0d device CKE", c, r), q_cke[c][r], !held);
  end
  if (held) check_eq($sformatf("ch%0d phy_dfi_reset_n of a held channel", c), phy_dfi_reset_n[c], 0);

  // The saved VREF(CA) of a cold start is the boot code, and a held device has its reset value
  check_eq($sformatf("ch%0d rank0 device VREF(CA)", c), q_vref_ca[c][0],
           held ? vref_power_on[c][0] : vca_boot());

  // A held channel takes the defaults or the stored set point 0 codes
  if (borrowed && phy_ca_code[c*NUM_RANK*42+:7] !== 7'(cfg_default_code)) begin
    $display("ch%0d: the held channel took the stored set point 0 codes", c);
    for (r = 0; r < NUM_RANK; r = r + 1) expect_slots(c, r, clk_sp0_slot[c][r]);
  end
  check_phy_codes(c);
endtask

// Check every channel and its devices after a failed or aborted cold-start training
task automatic check_failed(input integer sp, input integer err, input integer retries,
                            input bit aborted, input integer stop_phase);
  /*verilator no_inline_task*/
  integer c;

  // A failure at the borrowed clock follows a complete set point 0 training of the same start
  clk_borrowed_failure = (sp == 1 && clk_pulses_at(1) > 0);
  if (clk_borrowed_failure) begin
    $display("check_failed: set point 0 trained first, the failure came at the borrowed clock");
    clk_check_sp0_sets(1'b0);
    for (c = 0; c < NUM_CH; c = c + 1) trained_sp[c] = trained_sp[c] | 1;
    clk_start_set = 1'b1;
    cbt2d_expect_borrowed();
    clk_pulses_keep(1);
  end
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) check_failed_ch(c, sp, err, retries, aborted, stop_phase);
  if (clk_borrowed_failure) clk_pulses_restore();
  clk_start_set = 1'b0;
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");
endtask

// Tests

// Take the set point, the rows and the skew from plusargs
task automatic pick_sp();
  /*verilator no_inline_task*/
  integer rows;
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 1;
  if ($value$plusargs("rows=%d", rows)) cfg_row_last = cfg_row_first + rows - 1;
  void'($value$plusargs("skew=%d", cfg_skew));
endtask

// Train every rank of every channel over a few rows
task automatic test_cbt_2d();
  /*verilator no_inline_task*/
  config_random();
  pick_sp();
  cold_start_all(1'b1);
  wait_inits();
  check_trained(cfg_sp, 1'b1);
endtask

task automatic test_passthrough();
  /*verilator no_inline_task*/
  integer c;
  integer cmds_before[MAX_CH];
  reg [RANK_CODES_W-1:0] trained_codes[MAX_CH];
  integer pulses_before;
  reg [31:0] v;
  config_random();
  pick_sp();
  do_reset(8);
  record_power_on_vref();
  eyes_normal();

  // Traffic in RESET is not forwarded
  $display("passthrough: traffic before the first initialization");
  mc_traffic_en = '1;
  repeat (800) @(posedge clk);
  mc_traffic_en = '0;
  repeat (20) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("ch%0d: %0d commands sent in RESET", c, mc_reset_cmds[c*32+:32]);
    if (mc_reset_cmds[c*32+:32] < 20)
      fail($sformatf("ch%0d sent only %0d commands in RESET", c, mc_reset_cmds[c*32+:32]));
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE.OWN before the first initialization", c), v[1:0],
             PGW_OWN_RESET);
  end

  // Train, then pass traffic through
  write_config();
  load_table();
  set_table_valid();
  clear_monitor(1'b1);
  request_init_all(cfg_sp);
  wait_inits();
  check_trained(cfg_sp, 1'b1);
  save_results(cfg_sp);
  $display("passthrough: traffic after training");
  for (c = 0; c < NUM_CH; c = c + 1) cmds_before[c] = mc_cmds[c*32+:32];
  mc_ctrlupd_en = '1;
  mc_traffic_en = '1;
  repeat (4000) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("ch%0d: %0d commands, %0d read phases returned, %0d ctrlupd requests", c,
             mc_cmds[c*32+:32] - cmds_before[c], mc_rd_phases[c*32+:32], mc_ctrlupds[c*32+:32]);
    if (mc_cmds[c*32+:32] - cmds_before[c] < 100)
      fail($sformatf("ch%0d sent too few commands in MC", c));
    if (mc_rd_phases[c*32+:32] == 0) fail($sformatf("ch%0d got no read data back", c));
    if (mc_ctrlupds[c*32+:32] == 0) fail($sformatf("ch%0d offered no ctrlupd window", c));
  end

  // Restore the trained set point with traffic around it
  $display("passthrough: second initialization restores the set point");
  pulses_before = pulses.size();
  for (c = 0; c < NUM_CH; c = c + 1) trained_codes[c] = channel_codes(c);
  request_init_all(cfg_sp);
  wait_inits();
  if (pulses.size() != pulses_before) fail("CBT pulses during a restore");
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (channel_codes(c) !== trained_codes[c])
      fail($sformatf("ch%0d PHY codes after the restore differ from the trained codes", c));
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE.OWN after the restore", c), v[1:0], PGW_OWN_MC);
    check_eq($sformatf("ch%0d CH_STATE.DONE after the restore", c), v[9], 1);
    check_eq($sformatf("ch%0d CH_STATE.FAILED after the restore", c), v[10], 0);
    check_eq($sformatf("ch%0d device VREF(CA) after the restore", c), q_vref_ca[c][0],
             saved_set[c][0][cfg_sp][PGW_SLOT_VREF_CA]);
  end
  repeat (3000) @(posedge clk);
  mc_traffic_en = '0;
  mc_ctrlupd_en = '0;
  repeat (200) @(posedge clk);
endtask

task automatic test_reset_mid_cbt();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer n;
  reg [31:0] v;
  config_random();
  pick_sp();
  cold_start_all(1'b1);

  // Wait for CBT pulses on every channel
  n = 0;
  while (pulses.size() < 12 * NUM_CH && n < 500000) begin
    @(posedge clk);
    n = n + 1;
  end
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (q_in_cbt[c][0] != 1)
      fail($sformatf("ch%0d rank0 device not in CBT when the reset comes", c));
    else check_eq($sformatf("ch%0d rank0 device VREF(CA) in CBT", c), q_vref_ca[c][0], vca_boot());
  end

  // Reset with init_start held high
  $display("reset_mid_cbt: reset during CBT after %0d pulses", pulses.size());
  mc_force_start <= '1;
  forbid_complete = '1;
  reset_to_first_edge(5);
  repeat (20) @(posedge clk);
  clear_monitor(1'b1);
  for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 0;
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      check_eq($sformatf("ch%0d rank%0d device in CBT after reset", c, r), q_in_cbt[c][r], 0);
      check_eq($sformatf("ch%0d rank%0d device VREF(CA) after reset", c, r), q_vref_ca[c][r],
               vref_power_on[c][r]);
    end
  end
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL.TABLE_VALID after reset", v[PGW_CTRL_TABLE_VALID], 0);
  repeat (1000) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE.OWN with TABLE_VALID clear", c), v[1:0], PGW_OWN_RESET);
  end

  // Reload and let the held request through
  write_config();
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  set_table_valid();
  repeat (4) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE.OWN with init_start held", c), v[1:0], PGW_OWN_INIT);
  end
  repeat ($urandom_range(0, 50)) @(posedge clk);
  forbid_complete = '0;
  mc_force_start <= '0;
  wait_inits();
  check_trained(cfg_sp, 1'b1);
endtask

// Check a transfer made in the first clock after reset
task automatic first_clock_part(input bit write_first);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  reg [31:0] v;
  reg [31:0] value;
  bit err;
  value = 32'(table_entry(PGW_TBL_LANE_CAFB));
  reset_to_first_edge(6);
  if (pready !== 1'b0) fail("pready high before reset ends");
  if (mc_dfi_init_complete !== '0) fail("init_complete high before reset ends");

  // Start the transfer and raise init_start in the clock that the next edge begins
  fork
    begin
      @(posedge clk);
      mc_force_start <= '1;
    end
    begin
      if (write_first) begin
        apb.write(PGW_REG_TABLE_BASE + 16'(4 * PGW_TBL_LANE_CAFB), value, err);
        if (err) fail("first-clock write refused");
        check_eq("first-clock write wait states", apb.last_waits, 0);
      end else begin
        apb.read(PGW_REG_ID, v, err);
        if (err) fail("first-clock read refused");
        check_eq("first-clock read of ID", v, PGW_ID_VALUE);
        check_eq("first-clock read wait states", apb.last_waits, 1);
      end
    end
  join
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      check_eq($sformatf("ch%0d rank%0d device in CBT after reset", c, r), q_in_cbt[c][r], 0);
      check_eq($sformatf("ch%0d rank%0d device VREF(CA) after reset", c, r), q_vref_ca[c][r],
               vref_power_on[c][r]);
    end
  end
  if (write_first) begin
    apb.read(PGW_REG_TABLE_BASE + 16'(4 * PGW_TBL_LANE_CAFB), v, err);
    if (err) fail("read after the first-clock write refused");
    check_eq("table entry written in the first clock", v, value);
    check_eq("register read wait states", apb.last_waits, 1);
  end else begin
    reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  end

  // Load and release the held request
  forbid_complete = '1;
  write_config();
  load_table();
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  clear_monitor(1'b1);
  set_table_valid();
  repeat (4) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE.OWN with init_start held from the first clock", c), v[1:0],
             PGW_OWN_INIT);
  end
  repeat ($urandom_range(0, 50)) @(posedge clk);
  forbid_complete = '0;
  @(posedge clk);
  mc_force_start <= '0;
  wait_complete_all(1000000);
  for (c = 0; c < MAX_CH; c = c + 1) trained_sp[c] = 0;
  check_trained(cfg_sp, 1'b1);
endtask

task automatic test_first_clock();
  /*verilator no_inline_task*/
  integer c;
  config_random();
  pick_sp();
  for (c = 0; c < NUM_CH; c = c + 1) mc_freq[c] = cfg_sp[0];
  repeat (4) @(posedge clk);
  do_reset(4);
  record_power_on_vref();
  eyes_normal();
  $display("first_clock: write in the first clock after reset");
  first_clock_part(1'b1);
  $display("first_clock: read in the first clock after reset");
  first_clock_part(1'b0);
endtask

// Check where each channel's last session stopped and that its cleanup loaded the saved VREF(CA)
task automatic check_stop(input string phase, input integer far_limit, input [NUM_CH-1:0] mask);
  /*verilator no_inline_task*/
  integer c;
  integer i;
  integer far;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (!mask[c]) continue;
    $display("ch%0d rank0: last pulse at CS %0d, CA %0d %0d %0d %0d %0d %0d, last VREF(CA) load %0d",
             c, watch_cs[c][0], watch_ca[c][0][0], watch_ca[c][0][1], watch_ca[c][0][2],
             watch_ca[c][0][3], watch_ca[c][0][4], watch_ca[c][0][5], watch_vref[c][0]);
    if (phase == "cs" && watch_cs[c][0] > far_limit)
      fail($sformatf("ch%0d rank0: the step stopped at CS code %0d, not far outside the eye (limit %0d)",
                     c, watch_cs[c][0], far_limit));
    if (phase == "deskew") begin
      far = 1;
      for (i = 0; i < PGW_CA_W; i = i + 1) if (watch_ca[c][0][i] > far_limit) far = 0;
      if (!far)
        fail($sformatf("ch%0d rank0: the step stopped with a CA code above %0d", c, far_limit));
    end
    // A borrowed step writes FSP 1, whose committed VREF(CA) after a device init is the boot code
    check_eq($sformatf("ch%0d rank0 last VREF(CA) load of the cleanup", c), watch_vref[c][0],
             vca_boot());
  end
endtask

// Stop the step with a software abort while the bus is far outside the eye
task automatic test_abort_worst();
  /*verilator no_inline_task*/
  integer c;
  integer i;
  integer n;
  integer stop;
  integer target[MAX_CH];
  string phase;
  reg [NUM_CH-1:0] aborted;
  reg hit;
  config_random();
  pick_sp();
  if (!$value$plusargs("phase=%s", phase)) phase = "cs";
  cfg_seed_code = 0;
  cfg_coarse = 8;
  cfg_retry = $urandom_range(0, 2);
  for (c = 0; c < NUM_CH; c = c + 1) target[c] = 8 * $urandom_range(0, 3);
  if (phase == "sweep") begin
    // Open the eyes around the start code only and sweep rows far above it
    config_list_vref(cfg_sp);
    cfg_seed_code = cfg_default_code;
    cfg_row_first = 30;
    cfg_row_last = 33;
    eyes_around(cfg_vca_start, 22, 22);
    stop = M_SWEEP;
  end else begin
    eyes_high(high_eye_centre(), 28);
    stop = (phase == "cs") ? M_CS : M_DESKEW;
  end
  $display("abort_worst: abort in the %0s phase", phase);
  cold_start_all(1'b0);

  // Abort each channel while its rank 0 probes its target
  n = 0;
  aborted = '0;
  while (aborted != {NUM_CH{1'b1}} && n < 1000000) begin
    @(negedge clk);
    n = n + 1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (aborted[c] || watch_sessions[c][0] == 0) continue;
      hit = 1'b0;
      if (phase == "cs")
        hit = watch_strobes[c][0] == 1 && watch_pulses[c][0] > 1 && watch_cs[c][0] == target[c];
      else if (phase == "deskew") begin
        hit = watch_strobes[c][0] == 1 && watch_pulses[c][0] > 1;
        for (i = 0; i < PGW_CA_W; i = i + 1) if (watch_ca[c][0][i] != target[c]) hit = 1'b0;
      end else hit = watch_strobes[c][0] == 3 && watch_row_pulses[c][0] > 0;
      if (hit) begin
        $display("abort_worst: abort ch%0d in the %0s phase at CS %0d, CA0 %0d, VREF(CA) %0d", c,
                 phase, watch_cs[c][0], watch_ca[c][0][0], watch_vref[c][0]);
        reg_write(PGW_REG_ABORT, 32'(1 << c));
        aborted[c] = 1'b1;
      end
    end
  end
  if (aborted != {NUM_CH{1'b1}})
    fail($sformatf("abort_worst: targets not reached, aborted %b", aborted));
  wait_inits();
  check_failed(cfg_sp, PGW_ERR_ABORTED, 0, 1'b1, stop);
  check_stop(phase, 40, {NUM_CH{1'b1}});
endtask

// Let the step watchdog expire in CS centering while the CS code is far below the eye
task automatic test_watchdog_worst();
  /*verilator no_inline_task*/
  integer entry;
  integer probe;
  integer sp;
  config_random();
  pick_sp();
  cfg_seed_code = 0;
  cfg_coarse = 8;
  if (!$value$plusargs("retry=%d", cfg_retry)) cfg_retry = $urandom_range(0, 2);

  // Time the watchdog at the set point 0 clock, where a cold start that names set point 1 trains
  // set point 0 first and meets the expiry
  sp = 0;
  entry = timing(sp, PGW_T_MRD) + timing(sp, PGW_T_CACKEL) + timing(sp, PGW_T_CAENT) +
      timing(sp, PGW_T_DSTRAIN) + timing(sp, PGW_T_DHTRAIN) + timing(sp, PGW_T_VREFCA_LONG) +
      timing(sp, PGW_T_CACD) + 20;
  probe = cfg_trials * (timing(sp, PGW_T_CACD) + 1) + timing(sp, PGW_T_ADR) + 10;
  cfg_wdog[PGW_STEP_CBT] = entry + (5 * probe) / 2;
  $display("watchdog_worst: WDOG[1] %0d clocks (entry about %0d, probe about %0d), %0d retries",
           cfg_wdog[PGW_STEP_CBT], entry, probe, cfg_retry);

  // Shorten the cleanup bound, so that a step that outlives its watchdog passes the bound checker's limit
  if ($value$plusargs("cleanup_wdog=%d", cfg_wdog[PGW_STEP_CLEANUP]))
    $display("watchdog_worst: WDOG[9] %0d clocks", cfg_wdog[PGW_STEP_CLEANUP]);
  eyes_high(high_eye_centre(), 28);
  cold_start_all(1'b0);
  wait_inits();
  check_failed(cfg_sp, PGW_ERR_WATCHDOG, cfg_retry, 1'b0, M_CS);
  check_stop("cs", 40, {NUM_CH{1'b1}});
endtask

// Refuse configuration writes while the channels train
task automatic test_cfg_refused();
  /*verilator no_inline_task*/
  integer i;
  integer n;
  integer k;
  reg [15:0] addr;
  reg [15:0] locked[$];
  reg [31:0] old_value;
  reg [31:0] after;
  reg [31:0] v;
  bit err;
  config_random();
  pick_sp();
  cold_start_all(1'b1);

  // Wait until channel 0 is busy
  n = 0;
  v = 0;
  while (!v[8] && n < 2000) begin
    reg_read(ch_reg(0, PGW_REG_CH_STATE), v);
    n = n + 1;
  end
  if (!v[8]) fail("channel 0 never reported BUSY");
  $display("cfg_refused: channel 0 busy, step %0d", v[7:4]);

  locked.push_back(PGW_REG_CTRL);
  for (addr = PGW_REG_STEP_EN; addr <= PGW_REG_EYE_ROW_LO + 4 * (EYE_REGS - 1); addr = addr + 4)
    locked.push_back(addr);
  for (i = 0; i < PGW_NUM_WDOG; i = i + 1) locked.push_back(PGW_REG_WDOG_BASE + 16'(4 * i));
  locked.push_back(PGW_REG_TABLE_BASE);
  locked.push_back(PGW_REG_TABLE_BASE + 16'(4 * (PGW_TBL_ENTRIES - 1)));
  for (i = 0; i < 6; i = i + 1)
    locked.push_back(PGW_REG_TABLE_BASE + 16'(4 * $urandom_range(0, PGW_TBL_ENTRIES - 1)));

  // Refused writes change nothing
  for (k = 0; k < locked.size(); k = k + 1) begin
    addr = locked[k];
    reg_read(addr, old_value);
    v = (old_value ^ 32'($urandom)) & apb.field_mask(addr);
    if (addr == PGW_REG_TRIAL_CFG) v = 32'h0040_3444;
    if (addr == PGW_REG_CTRL) v = 32'h0;
    // Keep a legal row range, so that only the busy channel refuses the write
    if (addr == PGW_REG_CBT_CFG) v = old_value ^ 32'h0001_0000;
    apb.write(addr, v, err);
    if (!err) fail($sformatf("write 0x%04h = 0x%08h accepted while busy", addr, v));
    reg_read(addr, after);
    check_eq($sformatf("register 0x%04h after a refused write", addr), after, old_value);
  end

  // Status reads and the always-writable registers
  reg_read(PGW_REG_ID, v);
  reg_read(PGW_REG_BUILD, v);
  reg_read(PGW_REG_IRQ_STATUS, v);
  for (i = 0; i < NUM_CH; i = i + 1) begin
    reg_read(ch_reg(i, PGW_REG_CH_STATE), v);
    reg_read(ch_reg(i, PGW_REG_CH_STEP_STATUS), v);
    reg_read(ch_reg(i, PGW_REG_CH_BLACKOUT), v);
    reg_read(ch_reg(i, PGW_REG_CH_TIME), v);
    reg_read(ch_reg(i, PGW_REG_CH_EDGE), v);
    reg_read(ch_reg(i, PGW_REG_CH_EYE), v);
    reg_read(eye_rows_addr(i, cfg_row_first), v);
    reg_read(results_addr(i, 0, cfg_sp, 0), v);
  end
  v = apb.group_mask() & 32'($urandom);
  reg_write(PGW_REG_IRQ_MASK, v);
  reg_read(PGW_REG_IRQ_MASK, after);
  check_eq("IRQ_MASK written while busy", after, v);
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  reg_write(PGW_REG_IRQ_STATUS, 32'h0);
  reg_write(PGW_REG_ABORT, 32'h0);
  reg_read(ch_reg(0, PGW_REG_CH_STATE), v);
  if (!v[8]) fail("channel 0 finished before the refusal checks ended; lengthen the training");

  wait_inits();
  check_trained(cfg_sp, 1'b1);
endtask

// Check reset values, access types, refusals and wait states
task automatic test_regs();
  /*verilator no_inline_task*/
  integer i;
  integer k;
  reg [15:0] addr;
  reg [15:0] list[$];
  reg [15:0] bad[$];
  reg [31:0] v;
  reg [31:0] w;
  reg [31:0] expected;
  reg [3:0] strb;
  bit err;
  config_defaults();
  do_reset(8);
  record_power_on_vref();

  // Every mapped register
  for (addr = 16'h0000; addr <= PGW_REG_EYE_ROW_LO + 4 * (EYE_REGS - 1); addr = addr + 4)
    list.push_back(addr);
  for (addr = PGW_REG_RDQ_CFG; addr <= PGW_REG_WVREF_CFG; addr = addr + 4) list.push_back(addr);
  for (i = 0; i < PGW_NUM_WDOG; i = i + 1) list.push_back(PGW_REG_WDOG_BASE + 16'(4 * i));
  for (addr = PGW_REG_UPD_CFG; addr <= PGW_REG_TRK_GAIN; addr = addr + 4) list.push_back(addr);
  list.push_back(PGW_REG_TRK_MR4);
  list.push_back(PGW_REG_CLK_STATE);
  list.push_back(PGW_REG_CLK_COUNT);
  for (i = 0; i < NUM_CH; i = i + 1) begin
    for (addr = 0; addr <= PGW_REG_CH_EYE; addr = addr + 4) list.push_back(ch_reg(i, addr));
    list.push_back(ch_reg(i, PGW_REG_CH_TRK));
    list.push_back(ch_reg(i, PGW_REG_CH_UPD));
  end
  for (i = 0; i < PGW_TBL_ENTRIES; i = i + 1) list.push_back(PGW_REG_TABLE_BASE + 16'(4 * i));

  // Reset values and read wait states
  $display("regs: reset values of %0d registers", list.size());
  for (k = 0; k < list.size(); k = k + 1) begin
    addr = list[k];
    reg_read(addr, v);
    expected = apb.reset_value(addr);
    // CH_STATE.STEP reads 15 while the channel is idle
    if (addr >= PGW_REG_CH_BASE && addr < PGW_REG_TABLE_BASE && ((addr - PGW_REG_CH_BASE) % PGW_REG_CH_STRIDE) == 0)
      expected = 32'(PGW_STEP_IDLE) << 4;
    check_eq($sformatf("reset value of 0x%04h", addr), v, expected);
    check_eq($sformatf("read wait states of 0x%04h", addr), apb.last_waits, 1);
  end
  check_eq("BUILD.NUM_CH", apb.reset_value(PGW_REG_BUILD) & 32'hF, NUM_CH);
  for (i = 0; i < NUM_CH; i = i + 1) begin
    reg_read(results_addr(i, NUM_RANK - 1, 1, 63), v);
    check_eq($sformatf("reset value of ch%0d results slot 63", i), v, 0);
    if (apb.last_waits < 2) fail($sformatf("results read with %0d wait states", apb.last_waits));
  end

  // Eye windows after reset
  $display("regs: eye map and row-store windows");
  for (i = 0; i < NUM_CH; i = i + 1) begin
    for (k = 0; k < 3; k = k + 1) begin
      addr = eye_rows_addr(i, (k == 0) ? 0 : (k == 1) ? ROWS - 1 : $urandom_range(1, ROWS - 2));
      reg_read(addr, v);
      check_eq($sformatf("reset value of row-store word 0x%04h", addr), v, 32'h8000);
      check_eq($sformatf("read wait states of row-store word 0x%04h", addr), apb.last_waits, 2);
    end
  end
  for (k = 0; k < 8; k = k + 1) begin
    addr = PGW_REG_EYE_MAP_BASE + 16'(4 * ((k == 0) ? 0 : (k == 1) ? 1023 : $urandom_range(1, 1022)));
    reg_read(addr, v);
    check_eq($sformatf("eye map word 0x%04h after reset", addr), v, 0);
    if (apb.last_waits < 3)
      fail($sformatf("eye map read 0x%04h with %0d wait states", addr, apb.last_waits));
  end

  // Read-write registers
  $display("regs: read-write registers");
  for (k = 0; k < list.size(); k = k + 1) begin
    addr = list[k];
    if (apb.kind(addr) != KIND_RW || addr == PGW_REG_CTRL) continue;
    v = 32'($urandom) & apb.field_mask(addr);
    if (addr == PGW_REG_STEP_EN) v = 32'($urandom) & 32'h1FF;
    if ((addr == PGW_REG_CBT_CFG || addr == PGW_REG_RVREF_CFG || addr == PGW_REG_WVREF_CFG) &&
        v[5:0] > v[13:8])
      v[13:8] = 6'($urandom_range(v[5:0], 63));
    if (addr == PGW_REG_TRIAL_CFG) begin
      v[3:0] = 4'($urandom_range(1, 15));
      v[7:4] = 4'($urandom_range(0, v[3:0]));
    end
    apb.write(addr, v, err);
    if (err) fail($sformatf("write 0x%04h = 0x%08h refused", addr, v));
    check_eq($sformatf("write wait states of 0x%04h", addr), apb.last_waits, 0);
    reg_read(addr, w);
    check_eq($sformatf("read-back of 0x%04h", addr), w, apb.rw_readback(addr, v));
  end
  reg_write(PGW_REG_STEP_EN, 32'h1FF);
  reg_read(PGW_REG_STEP_EN, w);
  check_eq("STEP_EN after writing every bit", w, 32'(PGW_STEPS_BUILT));

  // CTRL marks
  reg_write(PGW_REG_CTRL, 32'h1);
  reg_read(PGW_REG_CTRL, w);
  check_eq("CTRL after setting TABLE_VALID", w, 32'h1);
  reg_write(PGW_REG_CTRL, 32'h2);
  reg_read(PGW_REG_CTRL, w);
  check_eq("CTRL after marking COLD_START", w, 32'h2);
  reg_write(PGW_REG_CTRL, 32'h4);
  reg_read(PGW_REG_CTRL, w);
  check_eq("CTRL after marking RETRAIN and writing COLD_START 0", w, 32'h6);
  reg_write(PGW_REG_CTRL, 32'h0);
  reg_read(PGW_REG_CTRL, w);
  check_eq("CTRL after writing 0", w, 32'h6);

  // Refused transfers
  $display("regs: refused transfers");
  for (k = 0; k < list.size(); k = k + 1) begin
    addr = list[k];
    if (apb.kind(addr) != KIND_RO) continue;
    reg_read(addr, v);
    apb.write(addr, ~v, err);
    if (!err) fail($sformatf("write to read-only 0x%04h accepted", addr));
    reg_read(addr, w);
    check_eq($sformatf("read-only 0x%04h after a refused write", addr), w, v);
  end
  apb.write(results_addr(0, 0, 0, 5), 32'h1234, err);
  if (!err) fail("write to the results window accepted");
  apb.write(PGW_REG_EYE_MAP_BASE + 16'(4 * $urandom_range(0, 1023)), 32'h1234, err);
  if (!err) fail("write to the eye map window accepted");
  apb.write(eye_rows_addr(NUM_CH - 1, $urandom_range(0, ROWS - 1)), 32'h1234, err);
  if (!err) fail("write to the row-store window accepted");
  reg_read(PGW_REG_CBT_CFG, v);
  apb.write(PGW_REG_CBT_CFG, 32'h2A40_0A0B, err);
  if (!err) fail("CBT_CFG with ROW_FIRST 11 above ROW_LAST 10 accepted");
  reg_read(PGW_REG_CBT_CFG, w);
  check_eq("CBT_CFG after a refused row range", w, v);
  apb.write(PGW_REG_CBT_CFG, 32'h2A40_0A0A, err);
  if (err) fail("CBT_CFG with ROW_FIRST equal to ROW_LAST refused");
  for (i = 0; i < 2; i = i + 1) begin
    addr = i ? PGW_REG_WVREF_CFG : PGW_REG_RVREF_CFG;
    reg_read(addr, v);
    apb.write(addr, 32'h0040_0A0B, err);
    if (!err) fail($sformatf("0x%04h with ROW_FIRST 11 above ROW_LAST 10 accepted", addr));
    reg_read(addr, w);
    check_eq($sformatf("0x%04h after a refused row range", addr), w, v);
  end
  reg_read(results_addr(0, 0, 0, 5), w);
  check_eq("results word after a refused write", w, 0);
  bad.push_back(16'h006C);
  bad.push_back(PGW_REG_WDOG_BASE + 16'(4 * PGW_NUM_WDOG));
  bad.push_back(16'h00C4);
  bad.push_back(16'h00FC);
  bad.push_back(16'h0180);
  bad.push_back(16'h0200);
  bad.push_back(16'h0FFC);
  bad.push_back(PGW_REG_TABLE_BASE + 16'(4 * PGW_TBL_ENTRIES));
  bad.push_back(16'h1FFC);
  bad.push_back(PGW_REG_EYE_ROWS_BASE + 16'(4 * ROWS * MAX_CH));
  bad.push_back(16'hFFFC);
  if (NUM_CH < MAX_CH) begin
    bad.push_back(ch_reg(NUM_CH, PGW_REG_CH_STATE));
    bad.push_back(ch_reg(MAX_CH - 1, PGW_REG_CH_EDGE));
    bad.push_back(results_addr(NUM_CH, 0, 0, 0));
    bad.push_back(results_addr(MAX_CH - 1, 0, 1, 63));
    bad.push_back(eye_rows_addr(NUM_CH, 0));
    bad.push_back(eye_rows_addr(MAX_CH - 1, ROWS - 1));
  end
  for (k = 0; k < bad.size(); k = k + 1) begin
    apb.read(bad[k], v, err);
    if (!err) fail($sformatf("read of unmapped 0x%04h accepted", bad[k]));
    apb.write(bad[k], 32'h0000_0001, err);
    if (!err) fail($sformatf("write to unmapped 0x%04h accepted", bad[k]));
  end
  for (k = 0; k < 12; k = k + 1) begin
    addr = (k < 4) ? PGW_REG_TRIAL_CFG : (k < 8) ? PGW_REG_IRQ_MASK : PGW_REG_TABLE_BASE + 16'(4 * k);
    reg_read(addr, v);
    strb = 4'($urandom_range(0, 14));
    w = v ^ apb.field_mask(addr);
    if (addr == PGW_REG_TRIAL_CFG) w = 32'h0040_3222;
    apb.write_strb(addr, w, strb, err);
    if (!err) fail($sformatf("write 0x%04h with pstrb %b accepted", addr, strb));
    reg_read(addr, w);
    check_eq($sformatf("0x%04h after a refused pstrb %b write", addr, strb), w, v);
  end
  reg_write(PGW_REG_TRIAL_CFG, 32'h0040_3888);
  apb.write(PGW_REG_TRIAL_CFG, 32'h0040_3880, err);
  if (!err) fail("TRIAL_CFG with TRIALS 0 accepted");
  apb.write(PGW_REG_TRIAL_CFG, 32'h0040_3896, err);
  if (!err) fail("TRIAL_CFG with THRESH above TRIALS accepted");
  reg_read(PGW_REG_TRIAL_CFG, w);
  check_eq("TRIAL_CFG after refused writes", w, 32'h0040_3888);
  apb.write(PGW_REG_TRIAL_CFG, 32'h0040_3866, err);
  if (err) fail("TRIAL_CFG with THRESH equal to TRIALS refused");

  // Write-only ABORT with no running step
  reg_write(PGW_REG_ABORT, 32'((1 << NUM_CH) - 1));
  reg_read(PGW_REG_ABORT, w);
  check_eq("ABORT read", w, 0);

  // Write-one-to-clear status after a training run
  $display("regs: interrupt status after a training run");
  reg_write(PGW_REG_IRQ_MASK, 32'h0);
  reg_write(PGW_REG_CTRL, 32'h0);
  config_defaults();
  cfg_row_first = 20;
  cfg_row_last = 22;
  cfg_vca_start = 60;
  eyes_normal();
  write_config();
  for (i = 0; i < PGW_NUM_WDOG; i = i + 1) reg_write(PGW_REG_WDOG_BASE + 16'(4 * i), PGW_RST_WDOG);
  reg_write(PGW_REG_STEP_LIMIT, PGW_RST_STEP_LIMIT);
  reg_write(PGW_REG_BLACKOUT_LIMIT, PGW_RST_BLACKOUT_LIMIT);
  load_table();
  set_table_valid();
  clear_monitor(1'b1);
  request_init_all(cfg_sp);
  wait_inits();
  reg_read(PGW_REG_CTRL, w);
  check_eq("CTRL after the marks were consumed", w, 32'h1);
  check_trained(cfg_sp, 1'b1);
  reg_read(PGW_REG_IRQ_STATUS, v);
  check_eq("IRQ_STATUS after training", v, 32'((1 << NUM_CH) - 1));
  @(negedge clk);
  if (irq !== 1'b0) fail("irq high with IRQ_MASK zero");
  reg_write(PGW_REG_IRQ_MASK, 32'h1);
  @(negedge clk);
  if (irq !== 1'b1) fail("irq low with done bit 0 set and unmasked");
  reg_write(PGW_REG_IRQ_STATUS, 32'h0);
  reg_read(PGW_REG_IRQ_STATUS, w);
  check_eq("IRQ_STATUS after writing 0", w, v);
  reg_write(PGW_REG_IRQ_STATUS, 32'h1);
  reg_read(PGW_REG_IRQ_STATUS, w);
  check_eq("IRQ_STATUS after clearing bit 0", w, v & ~32'h1);
  @(negedge clk);
  if (irq !== 1'b0) fail("irq high after its status bit was cleared");
  reg_write(PGW_REG_IRQ_STATUS, apb.group_mask());
  reg_read(PGW_REG_IRQ_STATUS, w);
  check_eq("IRQ_STATUS after clearing every bit", w, 0);
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());
  @(negedge clk);
  if (irq !== 1'b0) fail("irq high with no status bit set");
endtask

// Every CA bit centred far from the default code at set point 1, trained at the borrowed clock
task automatic test_cbt_far_eye();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  config_random();
  pick_sp();
  cfg_sp = 1;
  cfg_seed_code = cfg_default_code;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < PGW_CA_W; b = b + 1) begin
        add_eye(c, r, b, 0, cfg_default_code, 44, eye_vref_centre(), 127);
        add_eye(c, r, b, 1, 104, 30, eye_vref_centre(), 127);
      end
      add_eye(c, r, EYE_CS, 0, cfg_default_code, 44, eye_vref_centre(), 127);
      add_eye(c, r, EYE_CS, 1, cfg_default_code, 44, eye_vref_centre(), 127);
    end
  end
  apply_eyes();
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
endtask

// Set point changes, restores and fallbacks

integer expected_mr[2][64];

// Name the set point of the next requests, which the clock unit, not the test, gives the models
task automatic select_sp(input integer sp);
  /*verilator no_inline_task*/
  cfg_sp = sp;
  eye_cmds.delete();
  ->phy_setup_ev;
  #(0.01);
endtask

// Draw set point 1 as eyes_normal does and give set point 0 a wider eye a few taps away, so that
// the codes trained at either set point still decode commands at the other
task automatic eyes_two_sp();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer centre;
  integer centre0;
  integer width;
  integer width0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < EYE_BITS; b = b + 1) begin
        width = $urandom_range(44, 56);
        if (b == EYE_CS) centre = cfg_default_code - 3 + $urandom_range(0, 6);
        else centre = cfg_default_code - cfg_skew / 2 + $urandom_range(0, cfg_skew);
        centre0 = centre + (($urandom_range(0, 1) == 0) ? -6 : 6);
        width0  = 2 * width;
        if (width0 > 2 * (centre0 - 4)) width0 = 2 * (centre0 - 4);
        if (width0 > 2 * (123 - centre0)) width0 = 2 * (123 - centre0);
        add_eye(c, r, b, 1, centre, width, eye_vref_centre(), 127);
        add_eye(c, r, b, 0, centre0, width0, eye_vref_centre(), 127);
      end
    end
  end
  apply_eyes();
endtask

task automatic clear_irq();
  /*verilator no_inline_task*/
  reg_write(PGW_REG_IRQ_STATUS, apb.group_mask());
endtask

// Read a field's last value from the initial MRW list of a set point
function automatic integer init_list_field(input integer sp, input integer field,
                                           input integer otherwise);
  integer i;
  integer entry;
  integer value;
  value = otherwise;
  for (i = 0; i < PGW_INIT_ENTRIES; i = i + 1) begin
    entry = tb_pkg::tbl_init_entry(sp, i);
    if (entry[PGW_IE_VALID_BIT] && ((entry >> PGW_IE_MA_LSB) & 'h3F) == tb_pkg::tbl_field_ma(field))
      value = tb_pkg::tbl_field_get(field, entry & 'hFF);
  end
  return value;
endfunction

// Start the VREF maps at the values that the initial MRW list leaves in the devices
task automatic config_list_vref(input integer sp);
  /*verilator no_inline_task*/
  cfg_vca_start = init_list_field(sp, tb_pkg::F_VREF_CA, VREF_CA_DEVICE_DEFAULT);
  cfg_vdq_start = init_list_field(sp, tb_pkg::F_VREF_DQ, VREF_CA_DEVICE_DEFAULT);
endtask

// Predict both FSP copies after a device reset and, with lists set, the device initialization,
// which writes FSP-WR 1 and the list of set point 1, then FSP-WR 0 and the list of set point 0
task automatic predict_init_mrs(input bit lists, input integer vref_ca_default);
  /*verilator no_inline_task*/
  integer f;
  integer a;
  integer i;
  integer entry;
  integer ma;
  integer fsp;
  integer sp;
  for (f = 0; f < 2; f = f + 1) begin
    for (a = 0; a < 64; a = a + 1) expected_mr[f][a] = 0;
    ma = tb_pkg::tbl_field_ma(tb_pkg::F_VREF_CA);
    expected_mr[f][ma] =
        tb_pkg::tbl_field_put(tb_pkg::F_VREF_CA, expected_mr[f][ma], vref_ca_default);
    ma = tb_pkg::tbl_field_ma(tb_pkg::F_VREF_DQ);
    expected_mr[f][ma] =
        tb_pkg::tbl_field_put(tb_pkg::F_VREF_DQ, expected_mr[f][ma], VREF_CA_DEVICE_DEFAULT);
    ma = tb_pkg::tbl_field_ma(tb_pkg::F_REF_RATE);
    expected_mr[f][ma] = tb_pkg::tbl_field_put(tb_pkg::F_REF_RATE, expected_mr[f][ma], REF_RATE_NOMINAL);
  end
  for (sp = 1; sp >= 0 && lists; sp = sp - 1) begin
    ma = tb_pkg::tbl_field_ma(tb_pkg::F_FSP_WR);
    expected_mr[0][ma] = tb_pkg::tbl_field_put(tb_pkg::F_FSP_WR,
                                               tb_pkg::tbl_field_base(0, tb_pkg::F_FSP_WR), sp);
    expected_mr[1][ma] = expected_mr[0][ma];
    fsp = sp;
    for (i = 0; i < PGW_INIT_ENTRIES; i = i + 1) begin
      entry = tb_pkg::tbl_init_entry(sp, i);
      if (!entry[PGW_IE_VALID_BIT]) continue;
      ma = (entry >> PGW_IE_MA_LSB) & 'h3F;
      if (ma == tb_pkg::tbl_field_ma(
              tb_pkg::F_CBT
          ) || ma == tb_pkg::tbl_field_ma(
              tb_pkg::F_FSP_WR
          ) || ma == tb_pkg::tbl_field_ma(
              tb_pkg::F_FSP_OP
          ) || ma == tb_pkg::tbl_field_ma(
              tb_pkg::F_OSC_RUNTIME
          )) begin
        expected_mr[0][ma] = entry & 'hFF;
        expected_mr[1][ma] = entry & 'hFF;
        fsp = tb_pkg::tbl_field_get(tb_pkg::F_FSP_WR,
                                    expected_mr[0][tb_pkg::tbl_field_ma(tb_pkg::F_FSP_WR)]) & 1;
      end else begin
        expected_mr[fsp][ma] = entry & 'hFF;
      end
    end
  end
endtask

// Compare every mode register of both FSP copies with the prediction
task automatic check_init_mrs(input bit lists);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer f;
  integer a;
  integer bad;
  integer fsp_op;
  bad = 0;
  for (f = 0; f < 2; f = f + 1) begin
    for (a = 0; a < 64; a = a + 1) begin
      q_mr_fsp = f;
      q_mr_ma  = a;
      phy_query();
      for (c = 0; c < NUM_CH; c = c + 1) begin
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          predict_init_mrs(lists, vref_power_on[c][r]);

          // Skip the oscillator count, which holds a measurement
          if (a == tb_pkg::tbl_field_ma(tb_pkg::F_OSC_LSB) || a == tb_pkg::tbl_field_ma(tb_pkg::F_OSC_MSB))
            continue;
          if (q_mr[c][r] != expected_mr[f][a] && bad < 20) begin
            fail($sformatf(
                 "ch%0d rank%0d FSP%0d MR%0d: seen 0x%02h, expected 0x%02h %0s",
                 c,
                 r,
                 f,
                 a,
                 q_mr[c][r],
                 expected_mr[f][a],
                 lists ? "after the device initialization" : "in reset"
                 ));
            bad = bad + 1;
          end
        end
      end
    end
  end
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      predict_init_mrs(lists, vref_power_on[c][r]);
      fsp_op = tb_pkg::tbl_field_get(tb_pkg::F_FSP_OP,
                                     expected_mr[0][tb_pkg::tbl_field_ma(tb_pkg::F_FSP_OP)]) & 1;
      check_eq($sformatf("ch%0d rank%0d device VREF(CA) %0s", c, r,
                         lists ? "after the device initialization" : "in reset"),
               q_vref_ca[c][r], tb_pkg::tbl_field_get(
               tb_pkg::F_VREF_CA, expected_mr[fsp_op][tb_pkg::tbl_field_ma(tb_pkg::F_VREF_CA)]));
    end
  end
  $display("checked 128 mode registers of every device %0s",
           lists ? "against the initial lists of both set points" : "against their reset values");
endtask

// Keep the stored result sets of a set point
task automatic save_results(input integer sp);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer slot;
  reg [31:0] v;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (slot = 0; slot < 64; slot = slot + 1) begin
        reg_read(results_addr(c, r, sp, slot), v);
        saved_set[c][r][sp][slot] = integer'(v);
      end
    end
  end
endtask

task automatic check_results_saved(input integer sp, input string when);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer slot;
  reg [31:0] v;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (slot = 0; slot < 64; slot = slot + 1) begin
        reg_read(results_addr(c, r, sp, slot), v);
        check_eq($sformatf("ch%0d rank%0d sp%0d results slot %0d %0s", c, r, sp, slot, when), v,
                 saved_set[c][r][sp][slot]);
      end
      check_eq($sformatf("ch%0d rank%0d sp%0d valid mark %0s", c, r, sp, when),
               saved_set[c][r][sp][PGW_SLOT_VALID], PGW_SLOT_VALID_MARK);
    end
  end
endtask

// Check that steps 2 to 8 report disabled
function automatic bit later_steps_disabled(input [31:0] v);
  return (v >> 4) == (step_status_value(0, 0, PGW_SST_DISABLED) >> 4);
endfunction

// Let a step watchdog expire and the cleanup run out of its bound. At set point 1 this happens at
// the borrowed clock of a cold start, where the fallback leaves the devices in reset. At set point 0
// it happens in a retrain at the set point 0 clock, where the fallback initializes the devices.
task automatic test_cleanup_timeout();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer k;
  integer n;
  integer x_sp;
  integer y_sp;
  integer entry;
  integer probe;
  integer first_pulse[MAX_CH];
  integer reset_fall[MAX_CH];
  integer reset_falls[MAX_CH];
  integer query_at[MAX_CH];
  integer pulses_seen;
  integer bound;
  integer err;
  integer plan;
  bit held;
  reg [NUM_CH-1:0] prev_reset_n;
  reg [31:0] v;
  reg [31:0] irq_status;
  cbt2d_t m;
  config_random();
  pick_sp();
  x_sp = cfg_sp;
  y_sp = 1 - x_sp;
  held = !pgw_ref_clk_fallback(x_sp, x_sp);
  cfg_retry = $urandom_range(1, 2);
  config_list_vref(x_sp);
  mc_init_timeout = 32'd3000000;

  // Train the other set point first, so that a stale trained flag would show as a restore
  $display("cleanup_timeout: train set point %0d from a cold start", y_sp);
  select_sp(y_sp);
  eyes_two_sp();
  clk_log_clear();
  cold_start_all(1'b0);
  wait_inits();
  check_trained(y_sp, 1'b1);
  save_results(y_sp);

  // Return to the set point 0 clock with a restore, so that the retrain there runs with no change
  if (!held) begin
    $display("cleanup_timeout: restore set point 0");
    clear_irq();
    clear_monitor(1'b0);
    request_init_all(0);
    wait_inits();
    if (pulses.size() != 0) fail($sformatf("%0d CBT pulses in the restore of set point 0", pulses.size()));
  end

  // Keep the stored set of the set point, which a failed run leaves as it was
  save_results(x_sp);

  // Watchdog expiry inside the search, cleanup bound shorter than any cleanup
  entry = timing(x_sp, PGW_T_MRD) + timing(x_sp, PGW_T_CACKEL) + timing(x_sp, PGW_T_CAENT) + timing(
      x_sp, PGW_T_DSTRAIN) + timing(x_sp, PGW_T_DHTRAIN) + timing(x_sp, PGW_T_VREFCA_LONG) +
      timing(x_sp, PGW_T_CACD) + 20;
  probe = cfg_trials * (timing(x_sp, PGW_T_CACD) + 1) + timing(x_sp, PGW_T_ADR) + 10;
  cfg_wdog[PGW_STEP_CBT] = entry + (5 * probe) / 2;
  if (!$value$plusargs("cleanup_wdog=%d", cfg_wdog[PGW_STEP_CLEANUP]))
    cfg_wdog[PGW_STEP_CLEANUP] = $urandom_range(1, 16);
  if (cfg_wdog[PGW_STEP_CLEANUP] >= timing(x_sp, PGW_T_VREFCA_LONG))
    fail($sformatf("WDOG[9] %0d leaves time for a cleanup with CKE low", cfg_wdog[PGW_STEP_CLEANUP]
         ));
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), 32'(cfg_wdog[PGW_STEP_CBT]));
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(cfg_wdog[PGW_STEP_CLEANUP]));
  $display("cleanup_timeout: set point %0d with WDOG[1] %0d and WDOG[9] %0d clocks, %0d retries, %0s",
           x_sp, cfg_wdog[PGW_STEP_CBT], cfg_wdog[PGW_STEP_CLEANUP], cfg_retry,
           held ? "cold start, CBT at the borrowed clock" : "retrain at the set point 0 clock");
  clear_irq();
  select_sp(x_sp);
  clear_monitor(1'b0);
  clk_log_clear();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) |
            (32'h1 << (held ? PGW_CTRL_COLD_START : PGW_CTRL_RETRAIN)));
  request_init_all(x_sp);

  // Watch the device reset of every channel, the fallback's being the first after a CBT pulse
  for (c = 0; c < MAX_CH; c = c + 1) begin
    first_pulse[c] = -1;
    reset_fall[c] = -1;
    reset_falls[c] = 0;
    query_at[c] = -1;
  end
  prev_reset_n = phy_dfi_reset_n;
  n = 0;
  while ((n < 16 || mc_init_busy != '0) && n < 3000000) begin
    @(negedge clk);
    n = n + 1;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      pulses_seen = 0;
      for (k = 0; k < pulses.size(); k = k + 1)
      if (integer'(pulses[k].ch) == c) begin
        pulses_seen = pulses_seen + 1;
        if (first_pulse[c] < 0) first_pulse[c] = integer'(pulses[k].cyc);
      end
      if (prev_reset_n[c] && !phy_dfi_reset_n[c]) begin
        reset_falls[c] = reset_falls[c] + 1;
        $display(
            "cleanup_timeout: ch%0d device reset %0d at cycle %0d, %0d CBT pulses before it, clock at set point %0d",
            c, reset_falls[c], cyc, pulses_seen, clk_sp_cur);
        if (pulses_seen == 0 && !(held && reset_falls[c] == 1))
          fail($sformatf("ch%0d device reset before any CBT pulse", c));
        if (pulses_seen > 0 && reset_fall[c] < 0) begin
          reset_fall[c] = cyc;
          bound = cfg_wdog[PGW_STEP_CBT] + cfg_wdog[PGW_STEP_CLEANUP] + 64;
          if (held)
            bound = bound + table_entry(PGW_TBL_T_SW_MAX) + table_entry(PGW_TBL_T_SW_CKEL) +
                table_entry(PGW_TBL_T_SW_CKEH);
          if (cyc - first_pulse[c] > bound)
            fail($sformatf(
                 "ch%0d fallback device reset %0d clocks after its first CBT pulse, bound %0d",
                 c,
                 cyc - first_pulse[c],
                 bound
                 ));
          if (held && clk_sp_cur !== 1'b1)
            fail($sformatf("ch%0d fallback device reset at the set point 0 clock", c));
        end
        query_at[c] = cyc + 2;
      end
      if (query_at[c] == cyc) begin
        phy_query();
        if (phy_dfi_reset_n[c] !== 1'b0)
          fail($sformatf("ch%0d device reset shorter than 2 clocks", c));
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          check_eq($sformatf("ch%0d rank%0d device in CBT during its reset", c, r), q_in_cbt[c][r],
                   0);
          check_eq($sformatf("ch%0d rank%0d device VREF(CA) during its reset", c, r),
                   q_vref_ca[c][r], vref_power_on[c][r]);
        end
      end
    end
    prev_reset_n = phy_dfi_reset_n;
  end
  wait_inits();

  // Failed with the cleanup timeout, defaults, devices held in reset or initialized again
  $display("cleanup_timeout: check the failed run");
  phy_query();
  expect_defaults();
  cbt2d_expect_from_pulses();
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  err = held ? PGW_ERR_RESET_HELD : PGW_ERR_CLEANUP_TIMEOUT;
  if (held) clk_expect(1'b1, 0, 1, 1, 1'b0, plan);
  else clk_expect(1'b0, 0, 0, 3, 1'b1, plan);

  // Every channel puts its devices into reset in its first borrowed round, so no channel asks to
  // switch back and the clock already runs at the target of the operating switch
  clk_check_switches(held ? pgw_ref_clk_switches(0, 1, 1, 0) : clk_plan_switches(plan),
                     clk_plan_sp(plan));
  for (c = 0; c < NUM_CH; c = c + 1) begin
    trained_sp[c] = 0;
    if (reset_fall[c] < 0) fail($sformatf("ch%0d devices were not reset after the CBT pulses", c));
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
             PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 1, 0, 0, err, PGW_STEP_CBT, 0, x_sp));
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    $display("ch%0d: CH_STEP_STATUS 0x%08h", c, v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS step 1", c), (v >> 2) & 3, PGW_SST_FAILED);
    if (!later_steps_disabled(v))
      fail($sformatf("ch%0d CH_STEP_STATUS 0x%08h: steps 2 to 8 not disabled", c, v));
    if (irq_status[PGW_IRQ_DONE_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS done bit set", c));
    if (!irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit clear", c));
    check_eq($sformatf("ch%0d phy_dfi_reset_n after the run", c), phy_dfi_reset_n[c], !held);
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cbt2d_analyse(c, r, m);
      $display("ch%0d rank%0d: %0d pulses in %0d sessions, last phase %0d", c, r, m.trials,
               m.sessions, m.phase);
      if (r == 0 && m.sessions != 1)
        fail($sformatf(
             "ch%0d rank0: %0d CBT sessions, expected 1 with no retry after a cleanup timeout",
             c,
             m.sessions
             ));
      if (r == 0 && m.complete != 0)
        fail($sformatf("ch%0d rank0: the training completed before the watchdog expired", c));
      if (r != 0 && m.trials != 0)
        fail($sformatf("ch%0d rank%0d: %0d CBT pulses after the failed step", c, r, m.trials));
      check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), q_in_cbt[c][r], 0);
      check_eq($sformatf("ch%0d rank%0d device CKE", c, r), q_cke[c][r], !held);
      reg_read(results_addr(c, r, x_sp, PGW_SLOT_VALID), v);
      check_eq($sformatf("ch%0d rank%0d sp%0d results slot 63 as before the run", c, r, x_sp), v,
               saved_set[c][r][x_sp][PGW_SLOT_VALID]);
    end
    check_phy_codes(c);
  end
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");
  check_init_mrs(!held);
  check_results_saved(y_sp, "after the cleanup timeout");

  // Both set points train again, the stored one included
  cfg_wdog[PGW_STEP_CBT] = PGW_RST_WDOG;
  cfg_wdog[PGW_STEP_CLEANUP] = PGW_RST_WDOG;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CBT), PGW_RST_WDOG);
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), PGW_RST_WDOG);
  for (k = 0; k < 2; k = k + 1) begin
    $display("cleanup_timeout: cold start that names set point %0d must train, not restore", k);
    clear_irq();
    select_sp(k);
    clear_monitor(1'b0);
    clk_log_clear();
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
    request_init_all(k);
    wait_inits();
    if (tb_pkg::cbt_trials.size() == 0) fail($sformatf("no CBT trials at set point %0d", k));
    if (clk_pulses_at(1 - k) != 0)
      fail($sformatf("%0d CBT pulses at the set point %0d clock", clk_pulses_at(1 - k), 1 - k));
    check_trained(k, 1'b1);
  end
endtask

// A retrain whose CS centering finds no pass restores the last complete set
task automatic test_retrain_fail();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer i;
  integer s;
  integer new_default;
  integer trained_cs[MAX_CH][MAX_RANK];
  reg [31:0] v;
  reg [31:0] irq_status;
  bit clash;
  cbt2d_t m;
  config_random();
  pick_sp();
  cfg_retry = $urandom_range(0, 2);
  config_list_vref(cfg_sp);

  // Train once
  $display("retrain_fail: train set point %0d", cfg_sp);
  cold_start_all(1'b1);
  wait_inits();
  check_trained(cfg_sp, 1'b1);
  save_results(cfg_sp);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      trained_cs[c][r] = saved_set[c][r][cfg_sp][PGW_SLOT_CS];
      $display("ch%0d rank%0d: trained CS code %0d", c, r, trained_cs[c][r]);
    end
  end

  // Pick a coarse step and seed whose probes all miss every trained CS code
  cfg_coarse = 0;
  for (s = 4; s <= 15 && cfg_coarse == 0; s = s + 1) begin
    clash = 1'b0;
    for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
    if (trained_cs[c][r] % s == 0 || trained_cs[c][r] == PGW_TAP_MAX) clash = 1'b1;
    if (!clash) cfg_coarse = s;
  end
  if (cfg_coarse == 0) begin
    fail("no coarse step misses every trained CS code");
    cfg_coarse = 4;
  end
  cfg_seed_code = 0;

  // Leave only the trained CS code passing, so that commands still decode and CS centering finds nothing
  for (c = 0; c < NUM_CH; c = c + 1)
    for (r = 0; r < NUM_RANK; r = r + 1)
      add_eye(c, r, EYE_CS, cfg_sp, trained_cs[c][r], 0, eye_vref_centre(), 127);
  apply_eyes();
  write_config();
  new_default = cfg_default_code + 3;
  reg_write(PGW_REG_DEFAULT_CODE, 32'(new_default));
  $display("retrain_fail: retrain with coarse step %0d, seed code %0d, DEFAULT_CODE now %0d",
           cfg_coarse, cfg_seed_code, new_default);
  reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_RETRAIN)));
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(cfg_sp);
  wait_inits();

  // Failed with no pass, last complete set back in place
  $display("retrain_fail: check the failed retrain");
  phy_query();
  cbt2d_expect_from_pulses();
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL after the retrain", v, 32'h1);
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
             PGW_OWN_MC,
             PGW_STEP_IDLE,
             0,
             1,
             1,
             0,
             cfg_retry,
             PGW_ERR_NO_PASS,
             PGW_STEP_CBT,
             trained_sp[c],
             cfg_sp
             ));
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS", c), v, step_status_value(
             PGW_SST_NOT_RUN, PGW_SST_FAILED, PGW_SST_DISABLED));
    if (irq_status[PGW_IRQ_DONE_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS done bit set", c));
    if (!irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit clear", c));

    // A lane with no pass reports the seed as both edges and centre
    reg_read(ch_reg(c, PGW_REG_CH_EDGE), v);
    check_eq($sformatf("ch%0d CH_EDGE after CS centering with no pass", c), v,
             cfg_seed_code | (cfg_seed_code << 8) | (cfg_seed_code << 16) |
                 (1 << (24 + PGW_EST_NO_PASS)));
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      cbt2d_analyse(c, r, m);
      $display("ch%0d rank%0d: %0d pulses in %0d sessions, last phase %0d, last CS code %0d", c, r,
               m.trials, m.sessions, m.phase, m.last_cs);
      if (r == 0) begin
        if (m.sessions != cfg_retry + 1)
          fail($sformatf("ch%0d rank0: %0d CBT sessions, expected %0d", c, m.sessions, cfg_retry + 1));
        if (m.phase != M_CS)
          fail($sformatf("ch%0d rank0: last pulse in phase %0d, expected CS centering", c, m.phase));
        check_eq($sformatf("ch%0d rank0 failure the model predicts", c), m.flags, PGW_ERR_NO_PASS);
      end else if (m.trials != 0) begin
        fail($sformatf("ch%0d rank%0d: %0d CBT pulses after the failed step", c, r, m.trials));
      end
      for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][cfg_sp][i];
      expect_slots(c, r, slot_buf);
      check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), q_in_cbt[c][r], 0);
      check_eq($sformatf("ch%0d rank%0d device CKE", c, r), q_cke[c][r], 1);
      check_eq($sformatf("ch%0d rank%0d device VREF(CA)", c, r), q_vref_ca[c][r],
               saved_set[c][r][cfg_sp][PGW_SLOT_VREF_CA]);
    end
    check_phy_codes(c);
  end
  if (irq !== 1'b1) fail("irq low with failed bits set and unmasked");
  check_results_saved(cfg_sp, "after the failed retrain");
endtask

// Return to a trained set point without RETRAIN
task automatic test_restore();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer i;
  integer first_row;
  integer last_row;
  integer train_time[MAX_CH];
  integer checked;
  integer distinct;
  reg [31:0] v;
  reg [31:0] irq_status;
  config_random();
  pick_sp();
  cfg_sp = 1;
  config_list_vref(cfg_sp);
  first_row = cfg_row_first;
  last_row  = cfg_row_last;

  // Train set point 1, then set point 0 at other VREF(CA) rows
  $display("restore: train set point 1 at rows %0d to %0d", cfg_row_first, cfg_row_last);
  eyes_two_sp();
  cold_start_all(1'b0);
  wait_inits();
  check_trained(1, 1'b1);
  save_results(1);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
    train_time[c] = integer'(v);
  end
  cfg_row_first = first_row + 5;
  cfg_row_last = last_row + 5;
  $display("restore: train set point 0 at rows %0d to %0d", cfg_row_first, cfg_row_last);
  reg_write(PGW_REG_CBT_CFG, cbt_cfg_value());
  clear_irq();
  select_sp(0);
  clear_monitor(1'b0);

  // Retrain set point 0, which the cold start that named set point 1 trained first
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  request_init_all(0);
  wait_inits();
  check_trained(0, 1'b0);
  save_results(0);

  // Back to set point 1
  cfg_row_first = first_row;
  cfg_row_last = last_row;
  reg_write(PGW_REG_CBT_CFG, cbt_cfg_value());
  $display("restore: return to set point 1");
  clear_irq();
  select_sp(1);
  clear_monitor(1'b0);
  request_init_all(1);
  wait_inits();
  phy_query();
  if (pulses.size() != 0 || tb_pkg::cbt_trials.size() != 0)
    fail($sformatf(
         "%0d CBT pulses and %0d device trials during the restore",
         pulses.size(),
         tb_pkg::cbt_trials.size()
         ));
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL after the restore", v, 32'h1);
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
             PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 0, 0, 0, 0, 0, 3, 1));
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS", c), v, step_status_value(
             PGW_SST_NOT_RUN, PGW_SST_NOT_RUN, PGW_SST_DISABLED));
    reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
    $display("ch%0d: restore took %0d DFI clocks (CH_TIME), training took %0d", c, v,
             train_time[c]);
    if (v == 0 || 4 * integer'(v) >= train_time[c])
      fail($sformatf("ch%0d CH_TIME %0d after the restore, training took %0d", c, v, train_time[c]
           ));
    if (!irq_status[PGW_IRQ_DONE_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS done bit clear", c));
    if (irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit set", c));
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      $display(
          "ch%0d rank%0d: CA0 code %0d and CS code %0d at set point 1, %0d and %0d at set point 0, VREF(CA) %0d and %0d",
          c, r, saved_set[c][r][1][PGW_SLOT_CA], saved_set[c][r][1][PGW_SLOT_CS],
          saved_set[c][r][0][PGW_SLOT_CA], saved_set[c][r][0][PGW_SLOT_CS],
          saved_set[c][r][1][PGW_SLOT_VREF_CA], saved_set[c][r][0][PGW_SLOT_VREF_CA]);
      for (i = 0; i < 64; i = i + 1) slot_buf[i] = saved_set[c][r][1][i];
      expect_slots(c, r, slot_buf);
      check_eq($sformatf("ch%0d rank%0d device VREF(CA)", c, r), q_vref_ca[c][r],
               saved_set[c][r][1][PGW_SLOT_VREF_CA]);
      check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), q_in_cbt[c][r], 0);
      check_eq($sformatf("ch%0d rank%0d device CKE", c, r), q_cke[c][r], 1);
    end
    check_phy_codes(c);
  end
  check_codes_stored(1, cfg_default_code, cfg_hv_start, "after the restore", checked, distinct);
  $display("restore: checked %0d PHY codes against the stored set, %0d differ from the defaults",
           checked, distinct);
  check_results_saved(1, "after the restore");
  check_results_saved(0, "after the restore");
endtask

// Compare one PHY code with its stored slot and count it
task automatic check_stored_code(input string what, input integer seen, input integer stored,
                                 input integer fallback, inout integer checked,
                                 inout integer distinct);
  /*verilator no_inline_task*/
  check_eq(what, seen, stored);
  checked = checked + 1;
  if (stored != fallback) distinct = distinct + 1;
endtask

// Compare every PHY code of every rank with the stored set of a set point
task automatic check_codes_stored(input integer sp, input integer default_code,
                                  input integer hvref_start, input string when,
                                  output integer checked, output integer distinct);
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer k;
  integer i;
  checked  = 0;
  distinct = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      k = c * NUM_RANK + r;
      for (i = 0; i < PGW_CA_W; i = i + 1)
      check_stored_code($sformatf("ch%0d rank%0d phy_ca_code bit %0d %0s", c, r, i, when),
                        integer'(phy_ca_code[(k*6+i)*7+:7]), saved_set[c][r][sp][PGW_SLOT_CA+i],
                        default_code, checked, distinct);
      check_stored_code($sformatf("ch%0d rank%0d phy_cs_code %0s", c, r, when),
                        integer'(phy_cs_code[k*7+:7]), saved_set[c][r][sp][PGW_SLOT_CS],
                        default_code, checked, distinct);
      for (i = 0; i < PGW_BYTES; i = i + 1) begin
        check_stored_code($sformatf("ch%0d rank%0d phy_wdqs_code byte %0d %0s", c, r, i, when),
                          integer'(phy_wdqs_code[(k*2+i)*7+:7]),
                          saved_set[c][r][sp][PGW_SLOT_WDQS+i], default_code, checked, distinct);
        check_stored_code($sformatf("ch%0d rank%0d phy_gate_code byte %0d %0s", c, r, i, when),
                          integer'(phy_gate_code[(k*2+i)*7+:7]),
                          saved_set[c][r][sp][PGW_SLOT_GATE+i], default_code, checked, distinct);
        check_stored_code($sformatf("ch%0d rank%0d phy_gate_coarse byte %0d %0s", c, r, i, when),
                          integer'(phy_gate_coarse[(k*2+i)*4+:4]),
                          saved_set[c][r][sp][PGW_SLOT_GATE_COARSE+i], 0, checked, distinct);
        check_stored_code($sformatf("ch%0d rank%0d phy_trk_code byte %0d %0s", c, r, i, when),
                          integer'(phy_trk_code[(k*2+i)*7+:7]), saved_set[c][r][sp][PGW_SLOT_TRK+i],
                          default_code, checked, distinct);
      end
      for (i = 0; i < PGW_LANES; i = i + 1) begin
        check_stored_code($sformatf("ch%0d rank%0d phy_rdq_code lane %0d %0s", c, r, i, when),
                          integer'(phy_rdq_code[(k*18+i)*7+:7]),
                          saved_set[c][r][sp][PGW_SLOT_RDQ+i], default_code, checked, distinct);
        check_stored_code($sformatf("ch%0d rank%0d phy_wdq_code lane %0d %0s", c, r, i, when),
                          integer'(phy_wdq_code[(k*18+i)*7+:7]),
                          saved_set[c][r][sp][PGW_SLOT_WDQ+i], default_code, checked, distinct);
      end
    end

    // The host VREF output carries slot 53 of rank 0
    check_stored_code($sformatf("ch%0d phy_hvref_code %0s", c, when),
                      integer'(phy_hvref_code[c*7+:7]), saved_set[c][0][sp][PGW_SLOT_HVREF],
                      hvref_start, checked, distinct);
  end
endtask

// Watch for the defaults request and the device reset of a cold start
reg watch_defaults = 1'b0;
integer watch_default_code;
integer watch_hvref_start;
reg [MAX_CH-1:0] defaults_seen;
integer device_resets[MAX_CH];
reg prev_dev_reset_n[MAX_CH];

// Return 1 when every code of a channel holds its defaults value
function automatic bit codes_at_defaults(input integer c, input integer default_code,
                                         input integer hvref_start);
  integer k;
  integer i;
  for (k = c * NUM_RANK; k < (c + 1) * NUM_RANK; k = k + 1) begin
    for (i = 0; i < PGW_CA_W; i = i + 1)
    if (integer'(phy_ca_code[(k*6+i)*7+:7]) != default_code) return 1'b0;
    if (integer'(phy_cs_code[k*7+:7]) != default_code) return 1'b0;
    for (i = 0; i < PGW_BYTES; i = i + 1) begin
      if (integer'(phy_wdqs_code[(k*2+i)*7+:7]) != default_code) return 1'b0;
      if (integer'(phy_gate_code[(k*2+i)*7+:7]) != default_code) return 1'b0;
      if (phy_gate_coarse[(k*2+i)*4+:4] != 4'd0) return 1'b0;
      if (integer'(phy_trk_code[(k*2+i)*7+:7]) != default_code) return 1'b0;
    end
    for (i = 0; i < PGW_LANES; i = i + 1) begin
      if (integer'(phy_rdq_code[(k*18+i)*7+:7]) != default_code) return 1'b0;
      if (integer'(phy_wdq_code[(k*18+i)*7+:7]) != default_code) return 1'b0;
    end
  end
  return integer'(phy_hvref_code[c*7+:7]) == hvref_start;
endfunction

always @(negedge clk) begin : defaults_watch
  integer c;
  if (watch_defaults) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (codes_at_defaults(c, watch_default_code, watch_hvref_start)) defaults_seen[c] = 1'b1;
      if (prev_dev_reset_n[c] === 1'b1 && phy_dfi_reset_n[c] === 1'b0)
        device_resets[c] = device_resets[c] + 1;
      prev_dev_reset_n[c] = phy_dfi_reset_n[c];
    end
  end
end

// Compare the committed VREF mirrors of every rank and FSP copy with the devices' mode
// registers whenever a channel raises init_complete with its devices out of reset (+mirror_chk).
// A field that no command has written since the device reset holds the device model's default
// while its mirror holds the BOOT field, so such a pair is counted apart and not failed: the
// test then programs a BOOT value that the initial list does not write.
bit mirror_chk_on = 1'b0;
integer mirror_chk_count = 0;
integer mirror_chk_unwritten = 0;
initial mirror_chk_on = $test$plusargs("mirror_chk");

generate
  for (genvar gm = 0; gm < NUM_CH; gm = gm + 1) begin : g_mirror_chk
    wire [NUM_RANK*4*PGW_VCODE_W-1:0] mirrors = dut.g_chan[gm].u_chan.u_dly.dly_mirror_flat;
    wire [PGW_VCODE_W-1:0] boot_ca = dut.g_chan[gm].u_chan.csr_vref_ca_boot;
    wire [PGW_VCODE_W-1:0] boot_dq = dut.g_chan[gm].u_chan.csr_vref_dq_boot;
    reg complete_q = 1'b0;

    always @(negedge clk) begin : mirror_watch
      integer r;
      integer f;
      integer k;
      integer got;
      integer want;
      integer unwritten;
      tb_pkg::tb_dev_state d;
      if (mirror_chk_on && monitor_on && mc_dfi_init_complete[gm] === 1'b1 && !complete_q &&
          phy_dfi_reset_n[gm] === 1'b1) begin
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          d = tb_pkg::dev_get(gm, r);
          void'(d.vref_ca());
          for (f = 0; f < 2; f = f + 1) begin
            for (k = 0; k < 2; k = k + 1) begin
              got = integer'(mirrors[((r*4)+(f*2)+k)*PGW_VCODE_W+:PGW_VCODE_W]);
              want = d.field(f, k == 0 ? tb_pkg::F_VREF_CA : tb_pkg::F_VREF_DQ);
              unwritten = (got == integer'(k == 0 ? boot_ca : boot_dq)) &&
                  (want == (k == 0 ? d.vref_default : tb_pkg::VREF_DEFAULT));
              if (got != want && unwritten) mirror_chk_unwritten = mirror_chk_unwritten + 1;
              else if (got != want)
                fail($sformatf(
                     "ch%0d rank%0d FSP copy %0d %0s mirror 0x%02h, device 0x%02h at init_complete",
                     gm,
                     r,
                     f,
                     k == 0 ? "VREF(CA)" : "VREF(DQ)",
                     got,
                     want
                     ));
            end
          end
        end
        mirror_chk_count = mirror_chk_count + 1;
        $display(
            "mirror_chk: ch%0d mirrors compared with the devices at cycle %0d (%0d so far, %0d unwritten boot fields)",
            gm, cyc, mirror_chk_count, mirror_chk_unwritten);
      end
      complete_q <= (mc_dfi_init_complete[gm] === 1'b1);
    end
  end
endgenerate

// Cold start a trained set point with new defaults and restore every code from the store
task automatic test_restore_full();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer old_default;
  integer old_hv_start;
  integer checked;
  integer distinct;
  reg [31:0] v;
  reg [31:0] irq_status;
  config_random();
  pick_sp();
  cfg_sp = 1;
  config_list_vref(cfg_sp);

  // Train set point 1 from a cold start
  $display("restore_full: train set point 1 at rows %0d to %0d from a cold start", cfg_row_first,
           cfg_row_last);
  cold_start_all(1'b1);
  wait_inits();
  check_trained(1, 1'b1);

  // Read the whole stored set of every rank
  save_results(1);
  $display("restore_full: read %0d stored slots over APB", NUM_CH * NUM_RANK * 64);

  // Move the defaults away from every stored code
  old_default = cfg_default_code;
  old_hv_start = cfg_hv_start;
  cfg_default_code = old_default + (($urandom_range(0, 1) == 0) ? -1 : 1) * $urandom_range(3, 5);
  cfg_hv_start = (old_hv_start + $urandom_range(5, 40)) % 64;
  $display("restore_full: DEFAULT_CODE %0d -> %0d, HVREF_MAP start %0d -> %0d", old_default,
           cfg_default_code, old_hv_start, cfg_hv_start);
  reg_write(PGW_REG_DEFAULT_CODE, 32'(cfg_default_code));
  reg_write(PGW_REG_HVREF_MAP, vref_map_value(cfg_hv_start, 1, hv_boot()));

  // Restore set point 0 first, because a cold start that names set point 1 starts at its clock
  $display("restore_full: restore set point 0");
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(0);
  wait_inits();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL with the cold start marked", v, 32'h3);

  // Start set point 1 again without RETRAIN
  $display("restore_full: cold start of set point 1 without RETRAIN");
  clear_irq();
  clear_monitor(1'b0);
  watch_default_code = cfg_default_code;
  watch_hvref_start = cfg_hv_start;
  defaults_seen = '0;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    device_resets[c] = 0;
    prev_dev_reset_n[c] = 1'b1;
  end
  watch_defaults = 1'b1;
  request_init_all(1);
  wait_inits();
  watch_defaults = 1'b0;
  phy_query();

  // Check that the run initialized the devices and restored without training
  if (pulses.size() != 0 || tb_pkg::cbt_trials.size() != 0)
    fail($sformatf(
         "%0d CBT pulses and %0d device trials during the restore",
         pulses.size(),
         tb_pkg::cbt_trials.size()
         ));
  reg_read(PGW_REG_CTRL, v);
  check_eq("CTRL after the cold restore", v, 32'h1);
  reg_read(PGW_REG_IRQ_STATUS, irq_status);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("ch%0d: %0d device resets, defaults seen %0d", c, device_resets[c], defaults_seen[c]);
    if (device_resets[c] != 1)
      fail($sformatf("ch%0d: %0d device resets in the cold start, expected 1", c, device_resets[c]
           ));
    if (!defaults_seen[c])
      fail($sformatf("ch%0d: the codes never held the new defaults during the cold start", c));
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    check_eq($sformatf("ch%0d CH_STATE", c), v, ch_state_value(
             PGW_OWN_MC, PGW_STEP_IDLE, 0, 1, 0, 0, 0, 0, 0, 3, 1));
    reg_read(ch_reg(c, PGW_REG_CH_STEP_STATUS), v);
    check_eq($sformatf("ch%0d CH_STEP_STATUS", c), v, step_status_value(
             PGW_SST_OK, PGW_SST_NOT_RUN, PGW_SST_DISABLED));
    if (!irq_status[PGW_IRQ_DONE_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS done bit clear", c));
    if (irq_status[PGW_IRQ_FAIL_LSB+c]) fail($sformatf("ch%0d IRQ_STATUS failed bit set", c));
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      check_eq($sformatf("ch%0d rank%0d device VREF(CA)", c, r), q_vref_ca[c][r],
               saved_set[c][r][1][PGW_SLOT_VREF_CA]);
      check_eq($sformatf("ch%0d rank%0d device in CBT", c, r), q_in_cbt[c][r], 0);
      check_eq($sformatf("ch%0d rank%0d device CKE", c, r), q_cke[c][r], 1);
    end
    check_eq($sformatf("ch%0d phy_train_dq_oe", c), phy_train_dq_oe[c*16+:16], 0);
    check_eq($sformatf("ch%0d phy_train_dqs", c), phy_train_dqs[c*2+:2], 0);
  end

  // Compare every code with the stored set
  check_codes_stored(1, cfg_default_code, cfg_hv_start, "after the cold restore", checked,
                     distinct);
  $display(
      "restore_full: checked %0d PHY codes against the stored set, %0d differ from the defaults",
      checked, distinct);
  check_results_saved(1, "after the cold restore");
endtask

// Controller traffic that ends with reads in flight before a warm retrain

localparam integer TAIL_CLOCKS = 64;
localparam integer TAIL_WORDS = 32;
localparam integer TAIL_LAST_REF = 0;
localparam integer TAIL_LAST_WR = 1;
localparam integer TAIL_LAST_RD = 2;
localparam integer TAIL_KIND_NONE = 0;
localparam integer TAIL_KIND_RD = 1;
localparam integer TAIL_KIND_WR = 2;
localparam integer TAIL_KIND_REF = 3;
localparam integer TAIL_KIND_PRE = 4;
localparam integer TAIL_KIND_ACT = 5;
localparam integer TAIL_KIND_MRW = 6;
localparam integer TAIL_KIND_MRR = 7;
localparam integer TAIL_KIND_MPC = 8;
localparam integer TAIL_KINDS = 9;
localparam real TAIL_DRIVE_DELAY = 0.2;

event tail_go_ev;
reg tail_armed;
reg [NUM_CH-1:0] tail_done;
integer tail_last;
integer tail_length[MAX_CH];
integer tail_offset[MAX_CH];
integer tail_hold[MAX_CH];
integer tail_words[MAX_CH];
reg [PGW_ADDR_W-1:0] tail_address[MAX_CH][TAIL_CLOCKS];
reg [CMD_W-1:0] tail_cs[MAX_CH][TAIL_CLOCKS];
reg [PGW_PHASES-1:0] tail_rden[MAX_CH][TAIL_CLOCKS];
reg [PGW_PHASES-1:0] tail_wren[MAX_CH][TAIL_CLOCKS];
reg [31:0] tail_word[MAX_CH][TAIL_WORDS];
integer tail_driven[MAX_CH];
integer tail_ctrl_enables[MAX_CH];
integer tail_ctrl_returns[MAX_CH];
integer tail_own_enables[MAX_CH];
integer tail_own_returns[MAX_CH];
integer tail_mc_returns[MAX_CH];
integer tail_mc_returns_init[MAX_CH];
integer tail_in_flight[MAX_CH];
integer tail_start_cycle[MAX_CH];
integer tail_accept_cycle[MAX_CH];
integer tail_first_cycle[MAX_CH];
reg [5:0] tail_first_ca[MAX_CH];
integer tail_last_cycle[MAX_CH][TAIL_KINDS];
reg [PGW_PHASES-1:0] tail_expect_valid[MAX_CH];
reg [PGW_DATA_W-1:0] tail_expect_data[MAX_CH];
reg tail_prev_mc[MAX_CH];
reg tail_reset_seen[MAX_CH];

initial begin
  tail_armed = 1'b0;
  tail_done  = '0;
end

function automatic integer count_phases(input [PGW_PHASES-1:0] v);
  integer p;
  integer n;
  n = 0;
  for (p = 0; p < PGW_PHASES; p = p + 1) n = n + ((v[p] === 1'b1) ? 1 : 0);
  return n;
endfunction

// Name the class of a command part from its first-cycle CA
function automatic integer tail_kind(input [5:0] ca);
  if (ca[0]) return ca[1] ? TAIL_KIND_NONE : TAIL_KIND_ACT;
  case (ca[4:0])
    PGW_CA_RD1_A[4:0]: return TAIL_KIND_RD;
    PGW_CA_WR1_A[4:0], PGW_CA_MWR1_A[4:0]: return TAIL_KIND_WR;
    PGW_CA_REF_A[4:0]: return TAIL_KIND_REF;
    PGW_CA_PRE_A[4:0]: return TAIL_KIND_PRE;
    PGW_CA_MRW1_A[4:0]: return TAIL_KIND_MRW;
    PGW_CA_MRR1_A[4:0]: return TAIL_KIND_MRR;
    PGW_CA_MPC_A[4:0]: return TAIL_KIND_MPC;
    default: return TAIL_KIND_NONE;
  endcase
endfunction

function automatic string tail_kind_name(input integer kind);
  case (kind)
    TAIL_KIND_RD: return "READ";
    TAIL_KIND_WR: return "WRITE";
    TAIL_KIND_REF: return "REF";
    TAIL_KIND_PRE: return "PRE";
    TAIL_KIND_ACT: return "ACT";
    TAIL_KIND_MRW: return "MRW";
    TAIL_KIND_MRR: return "MRR";
    TAIL_KIND_MPC: return "MPC";
    default: return "none";
  endcase
endfunction

// A warm retrain opens with a step's MRW or MRR, the MRR of MR4, or a REFab of the pull-in
function automatic bit tail_first_legal(input [5:0] ca);
  case (tail_kind(ca))
    TAIL_KIND_MRW, TAIL_KIND_MRR: return 1'b1;
    TAIL_KIND_REF: return ca == (PGW_CA_REF_A | 6'b100000);
    default: return 1'b0;
  endcase
endfunction

// Class gap of the controller's command classes
function automatic integer tail_gap_entry(input integer kind);
  case (kind)
    TAIL_KIND_RD: return PGW_T_RD_GAP;
    TAIL_KIND_WR: return PGW_T_WR_GAP;
    TAIL_KIND_REF: return PGW_T_RFCAB;
    TAIL_KIND_PRE: return PGW_T_PRE_GAP;
    TAIL_KIND_ACT: return PGW_T_ACT_GAP;
    default: return -1;
  endcase
endfunction

// Check the block's first command against the class gaps of the controller's last commands
task automatic tail_check_gaps(input integer c);
  /*verilator no_inline_task*/
  integer kind;
  integer gap;
  integer need;
  for (kind = 0; kind < TAIL_KINDS; kind = kind + 1) begin
    if (tail_gap_entry(kind) < 0 || tail_last_cycle[c][kind] < 0) continue;
    gap  = tail_first_cycle[c] - tail_last_cycle[c][kind];
    need = timing(mc_dfi_frequency[c], tail_gap_entry(kind));
    $display("ch%0d: first command of the block %0d clocks after the controller's last %0s, class gap %0d",
             c, gap, tail_kind_name(kind), need);
    if (gap < need)
      fail($sformatf(
           "ch%0d first command of the block (CA %b) %0d clocks after the controller's %0s at cycle %0d, class gap %0d",
           c,
           tail_first_ca[c],
           gap,
           tail_kind_name(kind),
           tail_last_cycle[c][kind],
           need
           ));
  end
endtask

task automatic tail_clear(input integer c);
  /*verilator no_inline_task*/
  integer kind;
  tail_driven[c] = 0;
  tail_ctrl_enables[c] = 0;
  tail_ctrl_returns[c] = 0;
  tail_own_enables[c] = 0;
  tail_own_returns[c] = 0;
  tail_mc_returns[c] = 0;
  tail_mc_returns_init[c] = 0;
  tail_in_flight[c] = -1;
  tail_start_cycle[c] = -1;
  tail_accept_cycle[c] = -1;
  tail_first_cycle[c] = -1;
  tail_first_ca[c] = '0;
  tail_expect_valid[c] = '0;
  tail_expect_data[c] = '0;
  tail_prev_mc[c] = (mc_dfi_init_complete[c] === 1'b1);
  tail_reset_seen[c] = 1'b0;
  for (kind = 0; kind < TAIL_KINDS; kind = kind + 1) tail_last_cycle[c][kind] = -1;
endtask

// Follow the read returns and the command stream of every channel
always @(negedge clk) begin : tail_monitor
  integer c;
  integer p;
  integer n;
  integer index;
  integer kind;
  reg [PGW_PHASES-1:0] seen;
  reg [PGW_PHASES-1:0] returned;
  reg [PGW_PHASES-1:0] expect_valid;
  reg [5:0] ca;
  reg mc_now;
  if (tail_armed === 1'b1 && rst_n) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      mc_now = (mc_dfi_init_complete[c] === 1'b1);

      // Compare the controller side with the returns that the PHY gave the controller last clock
      seen = mc_dfi_rddata_valid[c*PGW_PHASES+:PGW_PHASES];
      if (seen !== tail_expect_valid[c])
        fail($sformatf(
             "ch%0d mc_dfi_rddata_valid %b, expected %b from the PHY returns of the controller's reads",
             c,
             seen,
             tail_expect_valid[c]
             ));
      for (p = 0; p < PGW_PHASES; p = p + 1) begin
        if (seen[p] === 1'b1 && tail_expect_valid[c][p] &&
            mc_dfi_rddata[c*PGW_DATA_W+p*32+:32] !== tail_expect_data[c][p*32+:32])
          fail($sformatf(
               "ch%0d mc_dfi_rddata phase %0d 0x%08h, PHY returned 0x%08h",
               c,
               p,
               mc_dfi_rddata[c*PGW_DATA_W+p*32+:32],
               tail_expect_data[c][p*32+:32]
               ));
      end
      n = count_phases(seen);
      tail_mc_returns[c] = tail_mc_returns[c] + n;
      if (!mc_now) tail_mc_returns_init[c] = tail_mc_returns_init[c] + n;

      // Count the read enables, the controller's being those registered in MC
      n = count_phases(phy_dfi_rddata_en[c*PGW_PHASES+:PGW_PHASES]);
      if (tail_prev_mc[c]) begin
        tail_ctrl_enables[c] = tail_ctrl_enables[c] + n;
      end else if (n > 0) begin
        tail_own_enables[c] = tail_own_enables[c] + n;
        if (tail_ctrl_enables[c] > tail_ctrl_returns[c])
          fail($sformatf(
               "ch%0d block read enable %b with %0d read phases of the controller outstanding",
               c,
               phy_dfi_rddata_en[c*PGW_PHASES+:PGW_PHASES],
               tail_ctrl_enables[c] - tail_ctrl_returns[c]
               ));
      end

      // Sort this clock's PHY returns into the controller's and the block's
      returned = phy_dfi_rddata_valid[c*PGW_PHASES+:PGW_PHASES];
      expect_valid = '0;
      for (p = 0; p < PGW_PHASES; p = p + 1) begin
        if (returned[p] !== 1'b1) continue;
        if (tail_ctrl_returns[c] < tail_ctrl_enables[c]) begin
          expect_valid[p] = 1'b1;
          index = tail_ctrl_returns[c];
          if (index < tail_words[c] &&
              phy_dfi_rddata[c*PGW_DATA_W+p*32+:32] !== tail_word[c][index])
            fail($sformatf(
                 "ch%0d read phase %0d of the controller returned 0x%08h at the PHY, address gives 0x%08h",
                 c,
                 index,
                 phy_dfi_rddata[c*PGW_DATA_W+p*32+:32],
                 tail_word[c][index]
                 ));
          tail_ctrl_returns[c] = tail_ctrl_returns[c] + 1;
        end else begin
          tail_own_returns[c] = tail_own_returns[c] + 1;
        end
      end
      tail_expect_valid[c] = expect_valid;
      tail_expect_data[c]  = phy_dfi_rddata[c*PGW_DATA_W+:PGW_DATA_W];

      // Note the acceptance with the returns still in flight
      if (tail_prev_mc[c] && !mc_now && tail_accept_cycle[c] < 0) begin
        tail_accept_cycle[c] = cyc;
        tail_in_flight[c] = tail_ctrl_enables[c] - tail_ctrl_returns[c];
        $display("ch%0d: init_complete low at cycle %0d with %0d read phases of the controller in flight",
                 c, cyc, tail_in_flight[c]);
      end

      // Record the controller's commands and find the block's first
      for (p = 0; p < PGW_PHASES; p = p + 1) begin
        if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+:NUM_RANK] === '0) continue;
        if ((phy_dfi_cs[c*CMD_W+p*NUM_RANK+:NUM_RANK] & phy_dfi_cke[c*CMD_W+p*NUM_RANK+:NUM_RANK]) === '0)
          continue;
        ca   = phy_dfi_address[c*PGW_ADDR_W+p*PGW_CA_W+:PGW_CA_W];
        kind = tail_kind(ca);
        if (tail_prev_mc[c]) begin
          if (kind != TAIL_KIND_NONE) tail_last_cycle[c][kind] = cyc;
        end else if (tail_first_cycle[c] < 0) begin
          tail_first_cycle[c] = cyc;
          tail_first_ca[c] = ca;
          $display("ch%0d: first command of the block at cycle %0d, phase %0d, CA %b (%0s)", c, cyc,
                   p, ca, tail_kind_name(kind));
          tail_check_gaps(c);
        end
      end

      // A warm start leaves the devices out of reset
      if (!tail_prev_mc[c] && phy_dfi_reset_n[c] !== 1'b1 && !tail_reset_seen[c]) begin
        fail($sformatf("ch%0d phy_dfi_reset_n low in a warm start", c));
        tail_reset_seen[c] = 1'b1;
      end
      tail_prev_mc[c] = mc_now;
    end
  end
end

// Play the end of the traffic and the initialization request on each channel
genvar tail_g;
generate
  for (tail_g = 0; tail_g < NUM_CH; tail_g = tail_g + 1) begin : g_tail
    always @(tail_go_ev) begin : tail_driver
      integer k;
      integer n;
      integer phases;
      repeat (tail_offset[tail_g]) @(posedge clk);

      // Overwrite the controller model's idle values of each clock
      for (k = 0; k < tail_length[tail_g]; k = k + 1) begin
        @(posedge clk);
        #(TAIL_DRIVE_DELAY);
        g_ch[tail_g].mc.mc_dfi_address <= tail_address[tail_g][k];
        g_ch[tail_g].mc.mc_dfi_cs <= tail_cs[tail_g][k];
        g_ch[tail_g].mc.mc_dfi_rddata_en <= tail_rden[tail_g][k];
        g_ch[tail_g].mc.mc_dfi_wrdata_en <= tail_wren[tail_g][k];
        phases = count_phases(tail_rden[tail_g][k]);
        tail_driven[tail_g] = tail_driven[tail_g] + phases;
        g_ch[tail_g].mc.rd_outstanding <= g_ch[tail_g].mc.rd_outstanding + phases;

        // Raise init_start in the clock after the last command
        if (k == tail_length[tail_g] - 1) begin
          mc_force_start[tail_g] <= 1'b1;
          tail_start_cycle[tail_g] = cyc;
          $display("ch%0d: init_start high at cycle %0d", tail_g, cyc);
        end
      end

      // Lower it after init_complete falls and the hold
      n = 0;
      forever begin
        @(negedge clk);
        if (mc_dfi_init_complete[tail_g] !== 1'b1) break;
        n = n + 1;
        if (n > 1000) begin
          fail($sformatf("ch%0d init_complete did not fall after init_start", tail_g));
          break;
        end
      end
      repeat (tail_hold[tail_g]) @(posedge clk);
      @(posedge clk);
      #(TAIL_DRIVE_DELAY);
      mc_force_start[tail_g] <= 1'b0;
      $display("ch%0d: init_start low at cycle %0d, held %0d clocks after init_complete fell",
               tail_g, cyc, tail_hold[tail_g]);
      tail_done[tail_g] = 1'b1;
    end
  end
endgenerate

// Put one command on the four phases of a planned clock
task automatic tail_put(input integer c, input integer k, input integer rank_mask,
                        input [5:0] first, input [5:0] second, input [5:0] third,
                        input [5:0] fourth, input bit two_parts);
  /*verilator no_inline_task*/
  integer r;
  tail_address[c][k][0+:6] = first;
  tail_address[c][k][6+:6] = second;
  tail_address[c][k][12+:6] = third;
  tail_address[c][k][18+:6] = fourth;
  for (r = 0; r < NUM_RANK; r = r + 1) begin
    if (rank_mask[r]) begin
      tail_cs[c][k][0*NUM_RANK+r] = 1'b1;
      if (two_parts) tail_cs[c][k][2*NUM_RANK+r] = 1'b1;
    end
  end
endtask

// Plan a row, several reads and the last command of one channel
task automatic tail_plan(input integer c, input integer reads);
  /*verilator no_inline_task*/
  integer k;
  integer j;
  integer p;
  integer rank;
  integer bank;
  integer row;
  integer col;
  integer first_read;
  integer last_read;
  integer shift;
  integer ref_rank;
  reg [15:0] r16;
  for (k = 0; k < TAIL_CLOCKS; k = k + 1) begin
    tail_address[c][k] = PGW_ADDR_W'({$urandom, $urandom});
    tail_cs[c][k] = '0;
    tail_rden[c][k] = '0;
    tail_wren[c][k] = '0;
  end
  rank = $urandom_range(0, NUM_RANK - 1);
  bank = $urandom_range(0, 7);

  // Keep R10 equal to R11 so that the expected data does not depend on their order in ACT-1
  r16 = 16'($urandom);
  r16[11] = r16[10];
  row = integer'(r16);

  // Open the row
  tail_put(c, 0, 1 << rank, {r16[15:12], 2'b01}, {r16[11], r16[10], 1'b0, 3'(bank)},
           {r16[9:6], 2'b11}, r16[5:0], 1'b1);

  // Read after the ACT gap has run out, so that the gap of the last command decides
  first_read = timing(1, PGW_T_ACT_GAP) + $urandom_range(0, 3);
  if (first_read > TAIL_CLOCKS - 2 * reads - 4) first_read = TAIL_CLOCKS - 2 * reads - 4;
  tail_words[c] = 0;
  last_read = first_read;
  for (j = 0; j < reads; j = j + 1) begin
    k = first_read + 2 * j;
    col = $urandom_range(0, 255) << 2;
    tail_put(c, k, 1 << rank, PGW_CA_RD1_A, {1'b0, 1'(col >> 9), 1'b0, 3'(bank)},
             PGW_CA_CAS2_A | {1'(col >> 8), 5'b0}, 6'(col >> 2), 1'b1);

    // Start some bursts in a later phase, so that they spread over two clocks
    shift = (tail_last == TAIL_LAST_RD && j == reads - 1) ? 0 : $urandom_range(0, 3);
    tail_rden[c][k+1] = 4'(4'hF << shift);
    tail_rden[c][k+2] = 4'(4'hF >> (4 - shift));
    $display("ch%0d: read %0d of column 0x%03h, enables from phase %0d", c, j, col, shift);
    for (p = 0; p < PGW_PHASES; p = p + 1)
      tail_word[c][tail_words[c]+p] = {
        tb_pkg::tb_read_word(c, rank, bank, row, col, 2 * p + 1),
        tb_pkg::tb_read_word(c, rank, bank, row, col, 2 * p)
      };
    tail_words[c] = tail_words[c] + PGW_PHASES;
    last_read = k;
  end

  // End with the chosen command, init_start in the next clock
  case (tail_last)
    TAIL_LAST_REF: begin
      // Refresh one rank, because the PHY applies the CA codes of a single rank to a phase
      ref_rank = $urandom_range(0, NUM_RANK - 1);
      tail_put(c, last_read + 1, 1 << rank, PGW_CA_PRE_A | 6'b100000, 6'($urandom), 6'($urandom),
               6'($urandom), 1'b0);
      tail_put(c, last_read + 2, 1 << ref_rank, PGW_CA_REF_A | 6'b100000, 6'($urandom), 6'($urandom),
               6'($urandom), 1'b0);
      tail_length[c] = last_read + 4;
    end
    TAIL_LAST_WR: begin
      col = $urandom_range(0, 255) << 2;
      tail_put(c, last_read + 2, 1 << rank, PGW_CA_WR1_A, {1'b0, 1'(col >> 9), 1'b0, 3'(bank)},
               PGW_CA_CAS2_A | {1'(col >> 8), 5'b0}, 6'(col >> 2), 1'b1);
      tail_wren[c][last_read+2] = '1;
      tail_length[c] = last_read + 4;
    end
    default: begin
      tail_length[c] = last_read + 2;
    end
  endcase
  $display("ch%0d: plan of %0d clocks from an offset of %0d, rank %0d bank %0d row 0x%04h, %0d reads, hold %0d",
           c, tail_length[c], tail_offset[c], rank, bank, row, reads, tail_hold[c]);
endtask

// Train, pass traffic, then end it with reads in flight and start a warm retrain at once
task automatic test_init_after_traffic();
  /*verilator no_inline_task*/
  integer c;
  integer n;
  integer cmds_before[MAX_CH];
  string last_name;
  config_random();
  cfg_sp = 1;
  if (!$value$plusargs("last_cmd=%s", last_name)) last_name = "ref";
  case (last_name)
    "ref": tail_last = TAIL_LAST_REF;
    "wr": tail_last = TAIL_LAST_WR;
    "rd": tail_last = TAIL_LAST_RD;
    default: begin
      fail($sformatf("unknown +last_cmd=%0s", last_name));
      tail_last = TAIL_LAST_REF;
    end
  endcase

  // Train set point 1 from a cold start
  $display("init_after_traffic: cold start at set point 1, last command %0s", last_name);
  cold_start_all(1'b1);
  wait_inits();
  check_trained(1, 1'b1);

  // Pass random traffic, then let the model close its rows and collect its reads
  $display("init_after_traffic: random traffic");
  for (c = 0; c < NUM_CH; c = c + 1) cmds_before[c] = mc_cmds[c*32+:32];
  mc_traffic_en = '1;
  repeat (2000 + $urandom_range(0, 1000)) @(posedge clk);
  mc_traffic_en = '0;
  repeat (timing(1, PGW_T_RFCAB) + timing(1, PGW_T_RDLAT) + 100) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("ch%0d: %0d random commands", c, mc_cmds[c*32+:32] - cmds_before[c]);
    if (mc_cmds[c*32+:32] - cmds_before[c] < 50)
      fail($sformatf("ch%0d sent too few random commands", c));
  end

  // Ask for a warm retrain and plan the end of the traffic
  reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_RETRAIN)));
  clear_irq();
  clear_monitor(1'b0);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    tail_offset[c] = $urandom_range(0, 24);
    tail_hold[c] = (c == 0 || $urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 40);
    tail_plan(c, $urandom_range(2, 4));
  end

  // Arm the monitor between clocks and start every channel
  @(posedge clk);
  #(TAIL_DRIVE_DELAY);
  for (c = 0; c < NUM_CH; c = c + 1) tail_clear(c);
  tail_done = '0;
  tail_armed = 1'b1;
  ->tail_go_ev;
  n = 0;
  while (tail_done != {NUM_CH{1'b1}} && n < 10000) begin
    @(posedge clk);
    n = n + 1;
  end
  if (tail_done != {NUM_CH{1'b1}}) fail($sformatf("init_start sequence unfinished, done %b", tail_done));
  wait_complete_all(1000000);
  repeat (10) @(posedge clk);

  // Every return of the controller went to it once, inside INIT too
  $display("init_after_traffic: check the returns and the first commands");
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display(
        "ch%0d: %0d read phases driven, %0d enabled at the PHY, %0d returned at the PHY, %0d at the controller (%0d in INIT), block read enables %0d, block returns %0d",
        c, tail_driven[c], tail_ctrl_enables[c], tail_ctrl_returns[c], tail_mc_returns[c],
        tail_mc_returns_init[c], tail_own_enables[c], tail_own_returns[c]);
    check_eq($sformatf("ch%0d controller read phases at the PHY", c), tail_ctrl_enables[c],
             tail_driven[c]);
    check_eq($sformatf("ch%0d controller read phases returned at the PHY", c), tail_ctrl_returns[c],
             tail_driven[c]);
    check_eq($sformatf("ch%0d controller read phases returned at the controller", c),
             tail_mc_returns[c], tail_driven[c]);
    if (tail_in_flight[c] <= 0 || tail_mc_returns_init[c] == 0)
      fail($sformatf(
           "ch%0d no read of the controller was in flight when INIT began (%0d in flight, %0d returned in INIT)",
           c,
           tail_in_flight[c],
           tail_mc_returns_init[c]
           ));
    if (tail_first_cycle[c] < 0) begin
      fail($sformatf("ch%0d the block sent no command in the retrain", c));
    end else if (!tail_first_legal(tail_first_ca[c])) begin
      fail($sformatf("ch%0d first command of the block has CA %b, expected MRW, MRR or REFab", c,
                     tail_first_ca[c]));
    end
  end
  check_trained(1, 1'b0);

  // Traffic passes again
  $display("init_after_traffic: traffic after the retrain");
  for (c = 0; c < NUM_CH; c = c + 1) cmds_before[c] = mc_cmds[c*32+:32];
  mc_traffic_en = '1;
  repeat (1500) @(posedge clk);
  mc_traffic_en = '0;
  repeat (timing(1, PGW_T_RFCAB) + timing(1, PGW_T_RDLAT) + 100) @(posedge clk);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("ch%0d: %0d commands after the retrain", c, mc_cmds[c*32+:32] - cmds_before[c]);
    if (mc_cmds[c*32+:32] - cmds_before[c] < 20)
      fail($sformatf("ch%0d sent too few commands after the retrain", c));
    check_eq($sformatf("ch%0d read phases at the controller after the traffic", c),
             tail_mc_returns[c], tail_ctrl_enables[c]);
  end
  tail_armed = 1'b0;
endtask

`include "tb_tests_cbt2d.svh"
`include "tb_tests_trk.svh"
`include "tb_tests_clk.svh"

task automatic run_test(input string name);
  /*verilator no_inline_task*/
  bit found;
  case (name)
    "cbt_2d": test_cbt_2d();
    "passthrough": test_passthrough();
    "reset_mid_cbt": test_reset_mid_cbt();
    "first_clock": test_first_clock();
    "abort_worst": test_abort_worst();
    "watchdog_worst": test_watchdog_worst();
    "cfg_refused": test_cfg_refused();
    "regs": test_regs();
    "cbt_far_eye": test_cbt_far_eye();
    "cleanup_timeout": test_cleanup_timeout();
    "retrain_fail": test_retrain_fail();
    "restore": test_restore();
    "restore_full": test_restore_full();
    "init_after_traffic": test_init_after_traffic();
    default: begin
      bit known;
      run_test_cbt2d(name, found);
      known = found;
      if (!known) run_trk_test(name, known);
      if (!known) run_clk_test(name, known);
      if (!known) fail($sformatf("unknown test '%0s'", name));
    end
  endcase
endtask

// Count the controller read phases still owed on every channel
function automatic integer reads_owed();
  integer c;
  reads_owed = 0;
  for (c = 0; c < NUM_CH; c = c + 1) reads_owed = reads_owed + integer'(mc_rd_owed[c*32+:32]);
endfunction

// Sum every error source and end the run
task automatic finish_test();
  /*verilator no_inline_task*/
  integer c;
  integer n;
  integer total;
  repeat (10) @(posedge clk);

  // Stop the controller's traffic and wait for every read it issued in MC to return
  // A read that the block swallows outside MC leaves its phases owed for good.
  mc_traffic_en = '0;
  n = 0;
  while (n < 256 && reads_owed() != 0) begin
    @(posedge clk);
    n = n + 1;
  end
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (mc_rd_owed[c*32+:32] != 0)
      fail($sformatf("ch%0d: %0d controller read phases never returned", c, mc_rd_owed[c*32+:32]));
  end
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    if (q_dev_errors[c] != 0)
      fail($sformatf("device model of ch%0d reported %0d errors", c, q_dev_errors[c]));
  end
  report_blackout();
  total = errors + apb.errors + monitor_errors + code_errors + win_errors + trk_model_errors +
      trk_residual_errors + clku.error_count();
  for (c = 0; c < NUM_CH; c = c + 1) total = total + integer'(mc_errors[c*32+:32]);
  $display("tb_top: test %0s ended at cycle %0d with %0d errors (test %0d, APB %0d, monitors %0d)",
           test_name, cyc, total, errors, apb.errors, monitor_errors + code_errors);
  if (total == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED");
    $fatal(1, "%0d errors", total);
  end
endtask
