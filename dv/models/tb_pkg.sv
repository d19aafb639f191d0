// Testbench types and table

package tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  // Sizes
  localparam int TBL_ENTRIES = 192;
  localparam int TBL_VALUE_MAX = 32'h00FF_FFFF;
  localparam int MAX_CH = 4;
  localparam int MAX_RANK = 2;
  localparam int NUM_SP = 2;
  localparam int NUM_MR = 64;
  localparam int CA_BITS = 6;
  localparam int EYE_BITS = 7;
  localparam int EYE_CS = 6;
  localparam int TAP_MAX = 127;
  localparam int VREF_MAX = 127;

  // Eye shapes
  localparam int SHAPE_ELLIPSE = 0;
  localparam int SHAPE_DIAMOND = 1;
  localparam int SHAPE_FLAT = 2;
  localparam int SHAPE_MIXED = 3;
  localparam int BYTES = 2;
  localparam int LANES = 18;

  // Table blocks
  localparam int TBL_TIMING_STRIDE = 'h20;
  localparam int TBL_FIELD = 'h40;
  localparam int TBL_FIELD_BASE_SP0 = 'h50;
  localparam int TBL_FIELD_BASE_SP1 = 'h60;
  localparam int TBL_INIT_SP0 = 'h70;
  localparam int TBL_INIT_SP1 = 'h80;
  localparam int TBL_LANE_CAFB = 'h90;
  localparam int TBL_LANE_VREF = 'h96;
  localparam int TBL_LANE_CBT_MODE = 'h9D;
  localparam int TBL_LANE_VREF_STROBE = 'h9E;
  localparam int TBL_LANE_WLFB0 = 'h9F;
  localparam int TBL_MPC = 'hA8;

  // Block-wide clock switch entries
  localparam int TBL_SW_MAX = 'hA1;
  localparam int TBL_SKEW = 'hA2;
  localparam int TBL_SW_CKEL = 'hA3;
  localparam int TBL_SW_CKEH = 'hA5;

  // Timing offsets
  localparam int T_INIT1 = 0;
  localparam int T_INIT3 = 1;
  localparam int T_INIT5 = 2;
  localparam int T_ZQCAL = 3;
  localparam int T_ZQLAT = 4;
  localparam int T_MRW = 5;
  localparam int T_MRD = 6;
  localparam int T_MRR = 7;
  localparam int T_RDLAT = 8;
  localparam int T_CACKEL = 9;
  localparam int T_CAENT = 10;
  localparam int T_DSTRAIN = 11;
  localparam int T_DHTRAIN = 12;
  localparam int T_VREFCA_LONG = 13;
  localparam int T_VREFCA_SHORT = 14;
  localparam int T_CACD = 15;
  localparam int T_ADR = 16;
  localparam int T_XCBT = 17;
  localparam int T_CAEXT = 18;
  localparam int T_CKE = 19;
  localparam int T_XP = 20;
  localparam int T_RFCAB = 21;
  localparam int T_REFI = 22;
  localparam int T_RD_GAP = 23;
  localparam int T_WR_GAP = 24;
  localparam int T_ACT_GAP = 25;
  localparam int T_PRE_GAP = 26;
  localparam int T_MPC = 27;
  localparam int T_PHYUPD_RESP = 28;
  localparam int T_TAPS_PER_CK = 29;
  localparam int T_OSC_RUN = 30;

  // Field descriptors
  localparam int F_CBT = 0;
  localparam int F_FSP_WR = 1;
  localparam int F_FSP_OP = 2;
  localparam int F_VRCG = 3;
  localparam int F_WRLEV = 4;
  localparam int F_VREF_CA = 5;
  localparam int F_VREF_DQ = 6;
  localparam int F_OSC_LSB = 7;
  localparam int F_OSC_MSB = 8;
  localparam int F_REF_RATE = 9;
  localparam int F_RDQ_PAT0 = 10;
  localparam int F_RDQ_PAT1 = 11;
  localparam int F_RDQ_INV0 = 12;
  localparam int F_RDQ_INV1 = 13;
  localparam int F_OSC_RUNTIME = 14;

  // MPC operands
  localparam int MPC_ZQ_START = 0;
  localparam int MPC_ZQ_LATCH = 1;
  localparam int MPC_OSC_START = 2;
  localparam int MPC_OSC_STOP = 3;
  localparam int MPC_RD_FIFO = 4;
  localparam int MPC_WR_FIFO = 5;
  localparam int MPC_RD_DQCAL = 6;

  // Device defaults
  localparam int VREF_DEFAULT = 'h4D;
  localparam int DEFAULT_CODE = 'h40;

  // Table
  int unsigned tbl[TBL_ENTRIES];
  bit tbl_loaded;

  // CBT trials
  typedef struct {
    int ch;
    int rank;
    int codes[6];
    int cs_code;
    int pattern;
    int vref;
    bit cs_pass;
    int pass_mask;
    int captured;
    longint cycle;
  } cbt_trial_t;

  cbt_trial_t cbt_trials[$];

  // Read bursts
  typedef struct {
    int rank;
    longint cycle;
    longint t;
    bit is_mrr;
    bit is_cal;
    bit is_fifo;
    logic [LANES-1:0] beats[16];
    int value;
    int bank;
    int row;
    int col;
  } tb_read_t;

  // Tracking events seen by the models, in order, for the reference model
  localparam int EV_OSC_LSB = 0;
  localparam int EV_OSC_MSB = 1;
  localparam int EV_MR4 = 2;
  localparam int EV_SAMPLE = 3;
  localparam int EV_OSC_START = 4;

  typedef struct {
    int ch;
    int rank;
    int kind;
    int value;
    longint cycle;
  } trk_event_t;

  trk_event_t trk_events[$];

  function automatic void trk_event(int ch, int rank, int kind, int value, longint cycle);
    trk_event_t e;
    e.ch = ch;
    e.rank = rank;
    e.kind = kind;
    e.value = value;
    e.cycle = cycle;
    trk_events.push_back(e);
  endfunction

  // Data of a read DQ calibration burst: pattern bit of the beat, inverted per DQ
  function automatic logic [15:0] tb_cal_word(int pattern, int invert, int beat);
    logic [15:0] word;
    for (int d = 0; d < 16; d++) begin
      word[d] = pattern[beat&15] ^ invert[d];
    end
    return word;
  endfunction

  // Violations over every model
  int unsigned model_errors;

  // Set point of the clock and the switches made so far, kept by the clock unit model
  int clk_sp = 0;
  int clk_switches = 0;

  function automatic bit hex_digit(byte c, output int value);
    if (c >= "0" && c <= "9") begin
      value = int'(c) - 48;
      return 1'b1;
    end
    if (c >= "a" && c <= "f") begin
      value = int'(c) - 87;
      return 1'b1;
    end
    if (c >= "A" && c <= "F") begin
      value = int'(c) - 55;
      return 1'b1;
    end
    value = 0;
    return 1'b0;
  endfunction

  function automatic bit is_space(byte c);
    return c == " " || c == "\t" || c == "\n" || c == "\r";
  endfunction

  // Parse one hexadecimal word, with an optional 0x prefix
  function automatic bit parse_hex(string word, output longint unsigned value);
    int digit;
    int start;
    value = 0;
    start = 0;
    if (word.len() > 2 && word.getc(0) == "0" && (word.getc(1) == "x" || word.getc(1) == "X")) begin
      start = 2;
    end
    if (word.len() <= start || word.len() - start > 8) begin
      return 1'b0;
    end
    for (int i = start; i < word.len(); i++) begin
      if (!hex_digit(word.getc(i), digit)) begin
        return 1'b0;
      end
      value = (value << 4) | longint'(digit);
    end
    return 1'b1;
  endfunction

  // Load a table file, entries it omits are zero
  function automatic void load_table(string file);
    int fd;
    int line_number;
    int count;
    string line;
    string words[$];
    string word;
    longint unsigned index;
    longint unsigned value;
    bit seen[TBL_ENTRIES];
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $display("FATAL: table file %s cannot be opened", file);
      $fatal(1, "table file %s cannot be opened", file);
    end
    foreach (tbl[i]) begin
      tbl[i]  = 0;
      seen[i] = 1'b0;
    end
    line_number = 0;
    count = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) begin
        break;
      end
      line_number++;

      // Split into words up to a comment
      words.delete();
      word = "";
      for (int i = 0; i < line.len(); i++) begin
        byte c;
        c = line.getc(i);
        if (c == "#") begin
          break;
        end
        if (is_space(c)) begin
          if (word.len() > 0) begin
            words.push_back(word);
          end
          word = "";
        end else begin
          word = {word, string'(c)};
        end
      end
      if (word.len() > 0) begin
        words.push_back(word);
      end
      if (words.size() == 0) begin
        continue;
      end

      // Take an index and a value
      if (words.size() != 2 || !parse_hex(words[0], index) || !parse_hex(words[1], value)) begin
        $display("FATAL: %s:%0d: unparsed table line: %s", file, line_number, line);
        $fatal(1, "unparsed table line");
      end
      if (index >= longint'(TBL_ENTRIES)) begin
        $display("FATAL: %s:%0d: table index 0x%0h is not below %0d", file, line_number, index,
                 TBL_ENTRIES);
        $fatal(1, "table index out of range");
      end
      if (value > longint'(TBL_VALUE_MAX)) begin
        $display("FATAL: %s:%0d: table value 0x%0h is wider than 24 bits", file, line_number,
                 value);
        $fatal(1, "table value out of range");
      end
      if (seen[int'(index)]) begin
        $display("FATAL: %s:%0d: table index 0x%0h is listed twice", file, line_number, index);
        $fatal(1, "table index listed twice");
      end
      seen[int'(index)] = 1'b1;
      tbl[int'(index)]  = 32'(value);
      count++;
    end
    $fclose(fd);
    tbl_loaded = 1'b1;
    $display("tb_pkg: loaded %0d table entries from %s", count, file);
  endfunction

  // Load the table once, from +table=FILE or the default file
  function automatic void table_init();
    string file;
    if (tbl_loaded) begin
      return;
    end
    if (!$value$plusargs("table=%s", file)) begin
      file = "dv/tests/cases/table_default.txt";
    end
    load_table(file);
  endfunction

  // Table accessors
  function automatic int tbl_timing(int sp, int offset);
    return int'(tbl[sp*TBL_TIMING_STRIDE+offset]);
  endfunction

  function automatic int tbl_field_ma(int field);
    return int'(tbl[TBL_FIELD+field] & 'h3F);
  endfunction

  function automatic int tbl_field_lsb(int field);
    return int'((tbl[TBL_FIELD+field] >> 8) & 'h7);
  endfunction

  function automatic int tbl_field_width(int field);
    return int'((tbl[TBL_FIELD+field] >> 12) & 'h7) + 1;
  endfunction

  function automatic int tbl_field_mask(int field);
    return (((1 << tbl_field_width(field)) - 1) << tbl_field_lsb(field)) & 'hFF;
  endfunction

  function automatic int tbl_field_base(int sp, int field);
    return int'(tbl[(sp==0?TBL_FIELD_BASE_SP0 : TBL_FIELD_BASE_SP1)+field] & 'hFF);
  endfunction

  function automatic int tbl_field_get(int field, int mr_value);
    return (mr_value & tbl_field_mask(field)) >> tbl_field_lsb(field);
  endfunction

  function automatic int tbl_field_put(int field, int mr_value, int value);
    int mask;
    mask = tbl_field_mask(field);
    return (mr_value & ~mask & 'hFF) | ((value << tbl_field_lsb(field)) & mask);
  endfunction

  // Value an MRW carries for a field write at a set point
  function automatic int tbl_field_write(int sp, int field, int value);
    return tbl_field_put(field, tbl_field_base(sp, field), value);
  endfunction

  function automatic int tbl_lane_cafb(int ca_bit);
    return int'(tbl[TBL_LANE_CAFB+ca_bit] & 'hF);
  endfunction

  function automatic int tbl_lane_vref(int vref_bit);
    return int'(tbl[TBL_LANE_VREF+vref_bit] & 'hF);
  endfunction

  function automatic int tbl_lane_cbt_mode();
    return int'(tbl[TBL_LANE_CBT_MODE] & 'hF);
  endfunction

  function automatic int tbl_vref_strobe_byte();
    return int'(tbl[TBL_LANE_VREF_STROBE] & 'h1);
  endfunction

  function automatic int tbl_mpc(int operand);
    return int'(tbl[TBL_MPC+operand] & 'h7F);
  endfunction

  function automatic int tbl_init_entry(int sp, int index);
    return int'(tbl[(sp==0?TBL_INIT_SP0 : TBL_INIT_SP1)+index]);
  endfunction

  function automatic int shape_code(string name);
    case (name)
      "ellipse": return SHAPE_ELLIPSE;
      "diamond": return SHAPE_DIAMOND;
      "flat": return SHAPE_FLAT;
      "mixed": return SHAPE_MIXED;
      default: begin
        $display("FATAL: +eye_shape=%s is not ellipse, diamond, flat or mixed", name);
        $fatal(1, "unknown eye shape");
      end
    endcase
    return SHAPE_ELLIPSE;
  endfunction

  function automatic string shape_name(int shape);
    case (shape)
      SHAPE_DIAMOND: return "diamond";
      SHAPE_FLAT: return "flat";
      default: return "ellipse";
    endcase
  endfunction

  // Mix 64 bits, the splitmix64 finalizer
  function automatic longint unsigned mix64(longint unsigned x);
    longint unsigned z;
    z = x;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned seed_of(int seed, int ch, int rank, int stream);
    return mix64(
        mix64(
            longint'(seed) ^ 64'h5047_4342_0000_0000) ^ (longint'(ch) << 16) ^
                 (longint'(rank) << 8) ^ longint'(stream)
    );
  endfunction

  // Read data of an ordinary read, a fixed function of the address
  function automatic logic [15:0] tb_read_word(int ch, int rank, int bank, int row, int col,
                                               int beat);
    longint unsigned key;
    key = ((longint'(ch) & 3) << 60) | ((longint'(rank) & 1) << 59) | ((longint'(bank) & 7) << 56) |
        ((longint'(row) & 'hFFFF) << 24) | ((longint'(col) & 'h3FF) << 8) | (longint'(beat) & 'hFF);
    return mix64(key) [15:0];
  endfunction

  // Print and count one violation
  function automatic void report(int ch, int rank, string rule, string detail, bit expected);
    model_errors++;
    if (expected) begin
      $display("EXPECTED violation t=%0.3fns ch=%0d rank=%0d %s: %s", $realtime, ch, rank, rule,
               detail);
    end else begin
      $display("ERROR t=%0.3fns ch=%0d rank=%0d %s: %s", $realtime, ch, rank, rule, detail);
    end
  endfunction

  // Device state, eyes and mode registers of one rank
  class tb_dev_state;
    int ch;
    int rank;
    int seed;
    int sp;
    longint cycle;
    int errors;
    int rule_hits[string];
    bit cmd_eye_check;
    bit expect_violations;

    // A test that sends controller commands to devices held in reset sets reset_cs_ok, and the
    // clocks with CS high in reset are then counted instead of reported
    bit reset_cs_ok;
    int reset_cs_clocks;

    // Eye of each set point and bit, CS last
    real eye_c0[NUM_SP][EYE_BITS];
    real eye_w[NUM_SP][EYE_BITS];
    real eye_v0[NUM_SP][EYE_BITS];
    real eye_h[NUM_SP][EYE_BITS];
    real eye_drift[NUM_SP][EYE_BITS];
    real eye_tref[NUM_SP][EYE_BITS];
    int island_start[NUM_SP][EYE_BITS];
    int island_len[NUM_SP][EYE_BITS];
    int eye_shape[NUM_SP][EYE_BITS];
    real eye_flat[NUM_SP][EYE_BITS];
    real noise_pct;
    longint unsigned rng_eye;
    longint unsigned rng_noise;
    longint unsigned rng_shape;
    int guard_lo;
    int guard_hi;

    // Mode registers, one copy per FSP
    int mr[2][NUM_MR];
    int vref_default;
    bit cbt;
    bit cke;
    bit in_reset;

    // MRW and MPC commands since the last reset, MRW as 1 << 16 | MA << 8 | OP, MPC as
    // 2 << 16 | OP and any other command as 3 << 16 | its first part
    int cmd_log[$];

    // Latched VREF(CA) waiting to take effect
    bit vref_pending;
    int vref_pending_code;
    longint vref_effect_t;

    // Read bursts decoded and not yet returned
    tb_read_t reads[$];

    // Drift of the DQS tree per byte, in taps, and the true positions at zero drift
    real trk_d0[BYTES];
    real trk_rate[BYTES];
    real trk_tref[BYTES];
    real rdqs_edge0[BYTES];
    real wdq_centre0[NUM_SP][LANES];

    // DQS interval oscillator, times in CK phases
    int osc_base;
    real osc_per_tap;
    bit osc_running;
    longint osc_start_t;
    longint osc_end_t;
    int osc_count;
    int osc_runs;
    int osc_reads;

    // Refresh-rate field of MR4, which follows the temperature
    int ref_rate = 3;

    function new(int ch_index, int rank_index);
      int guard_code;
      real drift;
      string shape_arg;
      int shape;
      int skew;
      bit extended;
      ch   = ch_index;
      rank = rank_index;
      table_init();
      if (!$value$plusargs("seed=%d", seed)) begin
        seed = 1;
      end
      if (!$value$plusargs("edge_noise_pct=%f", noise_pct)) begin
        noise_pct = 5.0;
      end
      if (!$value$plusargs("default_code=%d", guard_code)) begin
        guard_code = DEFAULT_CODE;
      end
      if (!$value$plusargs("vref_ca_default=%d", vref_default)) begin
        vref_default = VREF_DEFAULT;
      end
      if (!$value$plusargs("drift=%f", drift)) begin
        drift = 0.0;
      end
      sp = clk_sp;
      cmd_eye_check = !$test$plusargs("no_cmd_eye_check");
      expect_violations = 1'b0;
      reset_cs_ok = 1'b0;
      reset_cs_clocks = 0;
      if (!$value$plusargs("eye_shape=%s", shape_arg)) begin
        shape_arg = "ellipse";
      end
      shape = shape_code(shape_arg);
      if (!$value$plusargs("ca_skew=%d", skew)) begin
        skew = 0;
      end
      rng_eye   = seed_of(seed, ch, rank, 1);
      rng_noise = seed_of(seed, ch, rank, 2);
      rng_shape = seed_of(seed, ch, rank, 3);
      extended  = $test$plusargs("eye_shape") || skew > 0;
      guard_range(extended);
      draw_eyes(guard_code, $test$plusargs("no_eye_guard"), $test$plusargs("ca_islands"), drift,
                extended, shape, skew);
      reset_registers();
      cbt = 1'b0;
      cke = 1'b0;
      in_reset = 1'b0;
      cycle = 0;
      errors = 0;
      draw_tracking(guard_code);
    endfunction

    // Draw the read DQS edges and the oscillator near the reset code, with no drift
    function void draw_tracking(int guard_code);
      for (int y = 0; y < BYTES; y++) begin
        trk_d0[y] = 0.0;
        trk_rate[y] = 0.0;
        trk_tref[y] = 0.0;
        rdqs_edge0[y] = real'(guard_code + rand_range(1'b0, -6, 6)) + 0.5;
      end
      for (int l = 0; l < LANES; l++) begin
        wdq_centre0[0][l] = real'(guard_code);
        wdq_centre0[1][l] = real'(guard_code);
      end
      osc_base = rand_range(1'b0, 2000, 3000);
      osc_per_tap = 16.0;
      osc_running = 1'b0;
      osc_start_t = 0;
      osc_end_t = 0;
      osc_count = 0;
      osc_runs = 0;
      osc_reads = 0;
    endfunction

    // Drift of one byte at a time in ns
    function real drift_at(int y, real t_ns);
      return trk_d0[y] + trk_rate[y] * (t_ns - trk_tref[y]) / 1000.0;
    endfunction

    function real drift_now(int y);
      return drift_at(y, $realtime);
    endfunction

    // Change the drift rate, the drift continuing from where it is now
    function void set_trk_rate(int y, real taps_per_us);
      trk_d0[y]   = drift_now(y);
      trk_tref[y] = $realtime;
      trk_rate[y] = taps_per_us;
    endfunction

    // Jump the drift by a number of taps now
    function void step_trk(int y, real taps);
      trk_d0[y]   = drift_now(y) + taps;
      trk_tref[y] = $realtime;
    endfunction

    // Read DQS edge now, in taps of the tracking sampler's combined position
    function real rdqs_edge(int y);
      return rdqs_edge0[y] + drift_now(y);
    endfunction

    // Write DQ eye centre now, lanes 16 and 17 being DBI0 and DBI1
    function real wdq_centre(int l);
      return wdq_centre_sp(sp, l);
    endfunction

    function real wdq_centre_sp(int s, int l);
      int y;
      y = (l < 16) ? l / 8 : l - 16;
      return wdq_centre0[s&1][l] + drift_now(y);
    endfunction

    // Put a write DQ eye centre at a position now, at one set point
    function void set_wdq_centre_sp(int s, int l, real centre);
      int y;
      y = (l < 16) ? l / 8 : l - 16;
      wdq_centre0[s&1][l] = centre - drift_now(y);
    endfunction

    // Oscillator count of a run ending at a time, falling as the DQS tree slows
    function int osc_value(real t_ns);
      real d;
      real v;
      d = (drift_at(0, t_ns) + drift_at(1, t_ns)) / 2.0;
      v = real'(osc_base) - d * osc_per_tap;
      if (v < 0.0) begin
        return 0;
      end
      if (v > 65535.0) begin
        return 65535;
      end
      return int'($floor(v + 0.5));
    endfunction

    // Latch the count of a run whose time is up into the count registers
    function void osc_update(longint t);
      if (osc_running && osc_end_t >= 0 && t >= osc_end_t) begin
        osc_latch($realtime);
      end
    endfunction

    function void osc_latch(real t_ns);
      osc_count   = osc_value(t_ns);
      osc_running = 1'b0;
      for (int f = 0; f < 2; f++) begin
        set_field(f, F_OSC_LSB, osc_count & 'hFF);
        set_field(f, F_OSC_MSB, (osc_count >> 8) & 'hFF);
      end
    endfunction

    // Set the refresh-rate field of MR4 in both copies, kept across a device reset
    function void set_ref_rate(int value);
      ref_rate = value;
      for (int f = 0; f < 2; f++) begin
        set_field(f, F_REF_RATE, value);
      end
    endfunction

    // Draw from the eye stream or the noise stream, splitmix64
    function longint unsigned next64(bit noise_stream);
      if (noise_stream) begin
        rng_noise += 64'h9E37_79B9_7F4A_7C15;
        return mix64(rng_noise);
      end
      rng_eye += 64'h9E37_79B9_7F4A_7C15;
      return mix64(rng_eye);
    endfunction

    // Draw from the shape stream, which the default draw never touches
    function int shape_range(int lo, int hi);
      longint span;
      rng_shape += 64'h9E37_79B9_7F4A_7C15;
      span = longint'(hi) - longint'(lo) + 1;
      return lo + int'(mix64(rng_shape) % span);
    endfunction

    // Choose the VREF(CA) codes at which the default codes must decode commands
    function void guard_range(bit boot_only);
      int ma;
      int value;
      guard_lo = 24;
      guard_hi = 104;

      // Narrow the range to the boot codes, where the block sends commands at its reset codes
      if (boot_only) begin
        guard_lo = vref_default;
        guard_hi = vref_default;
        ma = tbl_field_ma(F_VREF_CA);
        for (int s = 0; s < NUM_SP; s++) begin
          for (int i = 0; i < 16; i++) begin
            value = tbl_init_entry(s, i);
            if (value[16] && ((value >> 8) & 'h3F) == ma) begin
              value = tbl_field_get(F_VREF_CA, value & 'hFF);
              guard_lo = value < guard_lo ? value : guard_lo;
              guard_hi = value > guard_hi ? value : guard_hi;
            end
          end
        end
      end
      void'($value$plusargs("eye_guard_lo=%d", guard_lo));
      void'($value$plusargs("eye_guard_hi=%d", guard_hi));
    endfunction

    // Narrowest half width over the guard range, negative when the eye closes there
    function real guard_half_width(int s, int b);
      real half;
      real least;
      least = half_width(s, b, guard_lo);
      for (int v = guard_lo + 1; v <= guard_hi; v++) begin
        half  = half_width(s, b, v);
        least = half < least ? half : least;
      end
      return least;
    endfunction

    function real rand_unit(bit noise_stream);
      longint unsigned z;
      z = next64(noise_stream);
      return real'(longint'(z >> 11)) / 9007199254740992.0;
    endfunction

    function int rand_range(bit noise_stream, int lo, int hi);
      longint unsigned z;
      longint span;
      z = next64(noise_stream);
      span = longint'(hi) - longint'(lo) + 1;
      return lo + int'(z % span);
    endfunction

    // Draw the default eyes
    function void draw_eyes(int guard_code, bit no_guard, bit islands, real drift, bit extended,
                            int shape, int skew);
      real limit;
      int tries;
      int base[NUM_SP];
      int vref_base[NUM_SP];
      int offset[CA_BITS];
      for (int s = 0; s < NUM_SP; s++) begin
        if (skew > 0) begin
          draw_skew(skew, offset);
          base[s] = guard_code + shape_range(-2, 2);
        end
        if (extended) begin
          vref_base[s] = (guard_lo + guard_hi) / 2 + shape_range(-4, 4);
        end
        for (int b = 0; b < EYE_BITS; b++) begin
          eye_w[s][b] = real'(rand_range(1'b0, 36, 56));
          if (s == 0) begin
            eye_w[s][b] = eye_w[s][b] * 2.5;
          end
          eye_v0[s][b] = real'(rand_range(1'b0, 52, 76));
          eye_h[s][b]  = real'(rand_range(1'b0, 100, 127));
          eye_c0[s][b] = real'(rand_range(1'b0, 44, 84));
          draw_shape(s, b, shape);

          // Share one VREF(CA) centre per rank near the boot code, with eyes 60 to 90 codes tall
          if (extended) begin
            eye_v0[s][b] = real'(vref_base[s]);
            eye_h[s][b]  = real'(shape_range(30, 45));
          end
          if (skew > 0) begin
            eye_w[s][b] = real'(shape_range(44, 56)) * (s == 0 ? 2.5 : 1.0);
          end
          if (skew > 0 && b < CA_BITS) begin
            eye_c0[s][b] = real'(base[s] + offset[b]);
          end

          // Keep the reset code inside the eye over the guard range
          if (!no_guard) begin
            limit = guard_half_width(s, b) - eye_w[s][b] * noise_pct / 100.0 - 1.0;
            tries = 0;
            while (skew == 0 && (eye_c0[s][b] - real'(guard_code) > limit ||
                                 real'(guard_code) - eye_c0[s][b] > limit) && tries < 64) begin
              eye_c0[s][b] = real'(rand_range(1'b0, 44, 84));
              tries++;
            end
            if (eye_c0[s][b] - real'(guard_code) > limit) begin
              eye_c0[s][b] = real'(guard_code) + $floor(limit);
            end
            if (real'(guard_code) - eye_c0[s][b] > limit) begin
              eye_c0[s][b] = real'(guard_code) - $floor(limit);
            end
          end

          // Place an island beside one edge
          island_start[s][b] = 0;
          island_len[s][b]   = 0;
          if (islands && rand_range(1'b0, 0, 1) == 1) begin
            int len;
            int gap;
            len = rand_range(1'b0, 1, 3);
            gap = rand_range(1'b0, 3, 10);
            if (rand_range(1'b0, 0, 1) == 0) begin
              island_start[s][b] = int'($floor(eye_c0[s][b] - eye_w[s][b] / 2.0)) - gap - len;
            end else begin
              island_start[s][b] = int'($ceil(eye_c0[s][b] + eye_w[s][b] / 2.0)) + gap;
            end
            if (island_start[s][b] >= 0 && island_start[s][b] + len - 1 <= TAP_MAX) begin
              island_len[s][b] = len;
            end else begin
              island_start[s][b] = 0;
            end
          end
          eye_drift[s][b] = drift;
          eye_tref[s][b]  = 0.0;
        end
        if (extended) begin
          print_eyes(s);
        end
      end
    endfunction

    // Spread the CA centres evenly over the skew in a shuffled bit order
    function void draw_skew(int skew, output int offset[CA_BITS]);
      int order[CA_BITS];
      int j;
      int t;
      for (int i = 0; i < CA_BITS; i++) begin
        order[i] = i;
      end
      for (int i = CA_BITS - 1; i > 0; i--) begin
        j = shape_range(0, i);
        t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      for (int i = 0; i < CA_BITS; i++) begin
        offset[order[i]] = (i * skew + (CA_BITS - 1) / 2) / (CA_BITS - 1) - skew / 2;
      end
    endfunction

    // Draw the shape and the flat band of one eye
    function void draw_shape(int s, int b, int shape);
      int chosen;
      chosen = shape;
      if (shape == SHAPE_MIXED) begin
        chosen = shape_range(SHAPE_ELLIPSE, SHAPE_FLAT);
      end
      eye_shape[s][b] = chosen;
      eye_flat[s][b]  = 0.0;
      if (chosen == SHAPE_FLAT) begin
        eye_flat[s][b] = real'(shape_range(8, 24));
      end
    endfunction

    function void print_eyes(int s);
      string text;
      real   lo;
      real   hi;
      lo   = eye_c0[s][0];
      hi   = eye_c0[s][0];
      text = "";
      for (int b = 0; b < EYE_BITS; b++) begin
        text = {
          text,
          $sformatf(
              " %0s:%0s/%0.0f/w%0.0f/v%0.0f",
              b == EYE_CS ? "CS" : $sformatf(
                  "CA%0d", b
              ),
              shape_name(
                  eye_shape[s][b]
              ),
              eye_c0[s][b],
              eye_w[s][b],
              eye_v0[s][b]
          )
        };
        if (b < CA_BITS) begin
          lo = eye_c0[s][b] < lo ? eye_c0[s][b] : lo;
          hi = eye_c0[s][b] > hi ? eye_c0[s][b] : hi;
        end
      end
      $display("tb_pkg: ch%0d rank%0d sp%0d eyes%0s, CA spread %0.0f taps", ch, rank, s, text,
               hi - lo);
    endfunction

    // Eye centre at a time, drift included
    function real centre_at(int s, int b, real t_ns);
      return eye_c0[s][b] + eye_drift[s][b] * (t_ns - eye_tref[s][b]) / 1000.0;
    endfunction

    // Half width at a VREF(CA) code, negative when the eye is closed
    function real half_width(int s, int b, int vref);
      real d;
      real distance;
      if (eye_h[s][b] <= 0.0) begin
        return -1.0;
      end
      if (eye_shape[s][b] == SHAPE_ELLIPSE) begin
        d = (real'(vref) - eye_v0[s][b]) / eye_h[s][b];
        if (d >= 1.0 || d <= -1.0) begin
          return -1.0;
        end
        return eye_w[s][b] / 2.0 * $sqrt(1.0 - d * d);
      end
      distance = real'(vref) - eye_v0[s][b];
      distance = distance < 0.0 ? -distance : distance;
      if (distance >= eye_h[s][b]) begin
        return -1.0;
      end
      if (eye_shape[s][b] == SHAPE_DIAMOND) begin
        return eye_w[s][b] / 2.0 * (1.0 - distance / eye_h[s][b]);
      end

      // Close a flat-topped eye as an ellipse from the edge of its band
      if (distance <= eye_flat[s][b]) begin
        return eye_w[s][b] / 2.0;
      end
      d = (distance - eye_flat[s][b]) / (eye_h[s][b] - eye_flat[s][b]);
      return eye_w[s][b] / 2.0 * $sqrt(1.0 - d * d);
    endfunction

    // Decide whether a code captures its bit, with fresh edge noise when noisy
    function bit eye_pass(int s, int b, int code, int vref, bit noisy);
      real c;
      real half;
      real left;
      real right;
      real noise;
      half = half_width(s, b, vref);
      if (half < 0.0) begin
        return 1'b0;
      end
      if (island_len[s][b] > 0 && code >= island_start[s][b] &&
          code < island_start[s][b] + island_len[s][b]) begin
        return 1'b1;
      end
      c = centre_at(s, b, $realtime);
      left = c - half;
      right = c + half;
      if (noisy) begin
        noise = eye_w[s][b] * noise_pct / 100.0;
        left  = left + (2.0 * rand_unit(1'b1) - 1.0) * noise;
        right = right + (2.0 * rand_unit(1'b1) - 1.0) * noise;
      end
      return real'(code) >= left && real'(code) <= right;
    endfunction

    // Set one eye, its centre taking effect now
    function void set_eye(int s, int b, int centre, int width, int vref_centre, int half_height);
      eye_c0[s][b] = real'(centre);
      eye_tref[s][b] = $realtime;
      eye_w[s][b] = real'(width);
      eye_v0[s][b] = real'(vref_centre);
      eye_h[s][b] = real'(half_height > 0 ? half_height : 0);
    endfunction

    // Set the shape of one eye, the band counting only for flat-topped eyes
    function void set_shape(int s, int b, int shape, int band);
      eye_shape[s][b] = shape == SHAPE_MIXED ? SHAPE_ELLIPSE : shape;
      eye_flat[s][b]  = shape == SHAPE_FLAT ? real'(band) : 0.0;
    endfunction

    function void set_island(int s, int b, int start, int length);
      island_start[s][b] = start;
      island_len[s][b]   = length;
    endfunction

    // Change the drift rate, the centre continuing from where it is now
    function void set_drift(int s, int b, real taps_per_us);
      eye_c0[s][b] = centre_at(s, b, $realtime);
      eye_tref[s][b] = $realtime;
      eye_drift[s][b] = taps_per_us;
    endfunction

    function int true_centre(int b);
      return true_centre_sp(sp, b);
    endfunction

    function int true_centre_sp(int s, int b);
      return int'($floor(centre_at(s & 1, b, $realtime) + 0.5));
    endfunction

    // Delay centre at a VREF(CA) code, -1 where the eye is closed
    function int true_centre_at(int b, int vref);
      if (half_width(sp, b, vref) < 0.0) begin
        return -1;
      end
      return true_centre(b);
    endfunction

    // Width of the composite CA eye in common offsets, each bit deskewed to its own centre
    function real composite_opening(int vref);
      real half;
      real c;
      real left;
      real right;
      real lowest_right;
      real highest_left;
      if (half_width(sp, EYE_CS, vref) < 0.0) begin
        return 0.0;
      end
      lowest_right = 1.0e9;
      highest_left = -1.0e9;
      for (int b = 0; b < CA_BITS; b++) begin
        half = half_width(sp, b, vref);
        if (half < 0.0) begin
          return 0.0;
        end
        c = centre_at(sp, b, $realtime);
        right = half < real'(TAP_MAX) - c ? half : real'(TAP_MAX) - c;
        left = -half > -c ? -half : -c;
        lowest_right = right < lowest_right ? right : lowest_right;
        highest_left = left > highest_left ? left : highest_left;
      end
      return lowest_right > highest_left ? lowest_right - highest_left : 0.0;
    endfunction

    // VREF(CA) row of the widest composite opening, the middle row on a tie, -1 when none opens
    function int true_vref_row(int start, int step, int row_first, int row_last);
      real best;
      real opening;
      int  first;
      int  last;
      int  code;
      best  = 0.0;
      first = -1;
      last  = -1;
      for (int row = row_first; row <= row_last; row++) begin
        code = start + row * step;
        if (code > VREF_MAX) begin
          break;
        end
        opening = composite_opening(code);
        if (opening > best + 1.0e-6) begin
          best  = opening;
          first = row;
          last  = row;
        end else if (opening > 0.0 && opening >= best - 1.0e-6) begin
          last = row;
        end
      end
      if (first < 0) begin
        return -1;
      end
      return (first + last) >> 1;
    endfunction

    // Lowest and highest code inside the eye at the current VREF(CA), no noise
    function int true_left(int b);
      real half;
      half = half_width(sp, b, vref_ca());
      if (half < 0.0) begin
        return -1;
      end
      return int'($ceil(centre_at(sp, b, $realtime) - half));
    endfunction

    function int true_right(int b);
      real half;
      half = half_width(sp, b, vref_ca());
      if (half < 0.0) begin
        return -1;
      end
      return int'($floor(centre_at(sp, b, $realtime) + half));
    endfunction

    // Mode registers
    function bit mr_shared(int ma);
      return ma == tbl_field_ma(F_CBT) || ma == tbl_field_ma(F_FSP_WR) ||
          ma == tbl_field_ma(F_FSP_OP) || ma == tbl_field_ma(F_OSC_RUNTIME);
    endfunction

    function int fsp_wr();
      return tbl_field_get(F_FSP_WR, mr[0][tbl_field_ma(F_FSP_WR)]) & 1;
    endfunction

    function int fsp_op();
      return tbl_field_get(F_FSP_OP, mr[0][tbl_field_ma(F_FSP_OP)]) & 1;
    endfunction

    function void mr_write(int ma, int value);
      if (mr_shared(ma)) begin
        mr[0][ma] = value & 'hFF;
        mr[1][ma] = value & 'hFF;
      end else begin
        mr[fsp_wr()][ma] = value & 'hFF;
      end
    endfunction

    function int mr_read(int ma);
      return mr[fsp_wr()][ma];
    endfunction

    function int field(int fsp, int f);
      return tbl_field_get(f, mr[fsp][tbl_field_ma(f)]);
    endfunction

    function void set_field(int fsp, int f, int value);
      int ma;
      ma = tbl_field_ma(f);
      mr[fsp][ma] = tbl_field_put(f, mr[fsp][ma], value);
    endfunction

    // Clear the mode registers to their defaults
    function void reset_registers();
      for (int f = 0; f < 2; f++) begin
        for (int a = 0; a < NUM_MR; a++) begin
          mr[f][a] = 0;
        end
        set_field(f, F_VREF_CA, vref_default);
        set_field(f, F_VREF_DQ, VREF_DEFAULT);
        set_field(f, F_REF_RATE, ref_rate);
      end
      vref_pending = 1'b0;
      osc_running  = 1'b0;
    endfunction

    // Move a latched VREF(CA) into the FSP_WR copy once its time has come
    function void vref_commit(longint t);
      if (vref_pending && t >= vref_effect_t) begin
        if (mr_shared(tbl_field_ma(F_VREF_CA))) begin
          set_field(0, F_VREF_CA, vref_pending_code);
          set_field(1, F_VREF_CA, vref_pending_code);
        end else begin
          set_field(fsp_wr(), F_VREF_CA, vref_pending_code);
        end
        vref_pending = 1'b0;
      end
    endfunction

    // VREF(CA) code in effect, the FSP_WR copy while CKE is low in CBT
    function int vref_at(longint t);
      vref_commit(t);
      return field((cbt && !cke) ? fsp_wr() : fsp_op(), F_VREF_CA);
    endfunction

    function int vref_ca();
      return vref_at(4 * cycle);
    endfunction

    // Print and count one violation of this rank
    function void violation(string rule, string detail);
      errors++;
      if (rule_hits.exists(rule)) begin
        rule_hits[rule]++;
      end else begin
        rule_hits[rule] = 1;
      end
      report(ch, rank, rule, detail, expect_violations);
    endfunction
  endclass

  tb_dev_state dev_states[MAX_CH][MAX_RANK];

  function automatic int tbl_block(int index);
    return int'(tbl[index] & TBL_VALUE_MAX);
  endfunction

  // Move every device to the set point of a new clock period
  function automatic void clock_switched(int sp);
    clk_sp = sp & 1;
    clk_switches++;
    for (int c = 0; c < MAX_CH; c++) begin
      for (int r = 0; r < MAX_RANK; r++) begin
        if (dev_states[c][r] != null) begin
          dev_states[c][r].sp = clk_sp;
        end
      end
    end
  endfunction

  // State of one rank, made on first use
  function automatic tb_dev_state dev_get(int ch, int rank);
    if (ch < 0 || ch >= MAX_CH || rank < 0 || rank >= MAX_RANK) begin
      $display("FATAL: no device state for channel %0d rank %0d", ch, rank);
      $fatal(1, "device index out of range");
    end
    if (dev_states[ch][rank] == null) begin
      dev_states[ch][rank] = new(ch, rank);
    end
    return dev_states[ch][rank];
  endfunction

endpackage
