// DQ training models

package tb_dq_pkg;

  timeunit 1ns; timeprecision 1ps;

  import tb_pkg::*;

  // Table entries of DQ training and refresh
  localparam int T_WRLAT = 31;
  localparam int TBL_REF_POSTPONE = 'hB0;
  localparam int REF_POSTPONE_DEFAULT = 8;
  localparam int TBL_REF_PULLIN = 'hB3;
  localparam int TBL_WR_FIFO_BURSTS = 'hB1;
  localparam int TBL_T_HVREF = 'hB2;

  // Eye groups
  localparam int GROUP_READ = 0;
  localparam int GROUP_WRITE = 1;

  // Kinds of trial records
  localparam int KIND_RDCAL = 0;
  localparam int KIND_FIFO = 1;

  // Burst and FIFO sizes
  localparam int MAX_BEATS = 16;
  localparam int FIFO_MAX = 8;
  localparam int FIFO_DEPTH_DEFAULT = 5;

  // VREF centre of the read and write eyes, the middle of the reset sweep of codes 0 to 63,
  // where the deskew of steps 4 and 6 runs
  localparam int DQ_VREF_DEFAULT = 32;

  // Draw streams of this package, beside those of tb_pkg and tb_wl_pkg
  localparam int STREAM_DQ = 7;
  localparam int STREAM_DQ_NOISE = 8;
  localparam int STREAM_DQ_SHAPE = 9;
  localparam int STREAM_DQ_CHANNEL = 10;

  typedef logic [LANES-1:0] lanes_t;

  // One trial at the PHY: a read calibration burst, or a read-FIFO burst with its write
  typedef struct {
    int ch;
    int rank;
    int kind;
    longint cycle;
    int codes[LANES];
    int vref;
    int pass;
    int write_pass;
    int read_pass;
    longint write_cycle;
    int read_codes[LANES];
    int read_vref;
    int beats;
  } dq_trial_t;

  // One write FIFO entry, as captured and as sent
  typedef struct {
    lanes_t data[MAX_BEATS];
    lanes_t sent[MAX_BEATS];
    int codes[LANES];
    int vref;
    int pass;
    longint cycle;
    bit written;
  } fifo_entry_t;

  bit record = 1'b1;
  dq_trial_t dq_trials[$];

  // Refresh multiplier of tREFI for the MR4 refresh-rate field
  function automatic real ref_multiplier(int rate);
    case (rate & 7)
      0, 1: return 4.0;
      2: return 2.0;
      3: return 1.0;
      4: return 0.5;
      default: return 0.25;
    endcase
  endfunction

  // Weight of a quarter tick in the block's owed count, by the MR4 refresh-rate value
  function automatic int ref_weight(int rate);
    case (rate & 7)
      0, 1, 2, 3: return 1;
      4: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic int ref_postpone();
    int value;
    value = int'(tbl[TBL_REF_POSTPONE] & 'hF);
    return value == 0 ? REF_POSTPONE_DEFAULT : value;
  endfunction

  // Refreshes that a rank may be ahead, as entry REF_PULLIN gives them
  function automatic int ref_pullin();
    return int'(tbl[TBL_REF_PULLIN] & 'hF);
  endfunction

  // Calibration data of one beat on 18 lanes: MR32 for beats 0 to 7 and MR40 for 8 to 15,
  // each DQ inverted by its bit of MR15 or MR20, the DBI lanes as set by +rdq_dbi_invert
  function automatic lanes_t cal_beat(int pattern, int invert, int beat, bit dbi_invert);
    lanes_t word;
    word[15:0] = tb_cal_word(pattern, invert, beat);
    word[16] = pattern[beat&15] ^ (dbi_invert & invert[0]);
    word[17] = pattern[beat&15] ^ (dbi_invert & invert[8]);
    return word;
  endfunction

  // Eyes, FIFO and refresh state of one rank
  class tb_dq_state;
    int ch;
    int rank;
    int seed;
    real noise_pct;
    longint unsigned rng_draw;
    longint unsigned rng_noise;
    longint unsigned rng_shape;
    longint unsigned rng_channel;

    // Eyes of each group, set point and lane; the write centre lives in the device state
    real eye_c0[2][NUM_SP][LANES];
    real eye_w[2][NUM_SP][LANES];
    real eye_v0[2][NUM_SP][LANES];
    real eye_h[2][NUM_SP][LANES];
    int eye_shape[2][NUM_SP][LANES];
    real eye_flat[2][NUM_SP][LANES];
    int island_start[2][NUM_SP][LANES];
    int island_len[2][NUM_SP][LANES];
    bit dbi_invert;

    // Write FIFO, its pointers and the writes waiting for their data
    int fifo_depth;
    fifo_entry_t fifo[FIFO_MAX];
    int wr_ptr;
    int rd_ptr;
    longint wr_due[$];
    longint wr_issue[$];
    fifo_entry_t rd_pending[$];
    int rdcal_count;
    int wfifo_count;
    int rfifo_count;

    // Refresh check
    bit ref_armed;
    real ref_owed;
    real ref_owed_max;
    int ref_count;
    longint ref_last;
    longint ref_max_gap;
    bit ref_over;

    // Owed count of the warm-start guarantee, in quarters of a refresh interval
    int ref_timer;
    int ref_quarters;
    int ref_quarters_max;
    bit ref_limit_check;
    bit ref_limit_over;

    function new(int ch_index, int rank_index);
      int skew;
      int width_lo;
      int width_hi;
      int centre;
      int shape;
      int rdq_vref;
      int wdq_vref[NUM_SP];
      int half_lo;
      int half_hi;
      string shape_arg;
      ch   = ch_index;
      rank = rank_index;
      if (!$value$plusargs("seed=%d", seed)) begin
        seed = 1;
      end
      if (!$value$plusargs("dq_noise_pct=%f", noise_pct)) begin
        if (!$value$plusargs("edge_noise_pct=%f", noise_pct)) begin
          noise_pct = 5.0;
        end
      end
      if (!$value$plusargs("dq_skew=%d", skew)) begin
        skew = 16;
      end
      if (!$value$plusargs("dq_width_lo=%d", width_lo)) begin
        width_lo = 40;
      end
      if (!$value$plusargs("dq_width_hi=%d", width_hi)) begin
        width_hi = 56;
      end
      if (!$value$plusargs("dq_centre=%d", centre)) begin
        centre = DEFAULT_CODE;
      end
      if (!$value$plusargs("dq_eye_shape=%s", shape_arg)) begin
        shape_arg = "ellipse";
      end
      shape = shape_code(shape_arg);
      if (!$value$plusargs("rdq_vref=%d", rdq_vref)) begin
        rdq_vref = DQ_VREF_DEFAULT;
      end
      if (!$value$plusargs("dq_vref_half_lo=%d", half_lo)) begin
        half_lo = 40;
      end
      if (!$value$plusargs("dq_vref_half_hi=%d", half_hi)) begin
        half_hi = 55;
      end
      if (!$value$plusargs("wdq_vref=%d", wdq_vref[0])) begin
        wdq_vref[0] = DQ_VREF_DEFAULT;
      end
      wdq_vref[1] = wdq_vref[0];
      dbi_invert = $test$plusargs("rdq_dbi_invert");
      if (!$value$plusargs("wfifo_depth=%d", fifo_depth)) begin
        fifo_depth = FIFO_DEPTH_DEFAULT;
      end
      if (fifo_depth < 1 || fifo_depth > FIFO_MAX) begin
        $display("FATAL: +wfifo_depth=%0d is not 1 to %0d", fifo_depth, FIFO_MAX);
        $fatal(1, "bad FIFO depth");
      end
      rng_draw = seed_of(seed, ch, rank, STREAM_DQ);
      rng_noise = seed_of(seed, ch, rank, STREAM_DQ_NOISE);
      rng_shape = seed_of(seed, ch, rank, STREAM_DQ_SHAPE);
      rng_channel = seed_of(seed, ch, 0, STREAM_DQ_CHANNEL);
      for (int s = 0; s < NUM_SP; s++) begin
        draw_group(GROUP_READ, s, skew, width_lo, width_hi, centre, rdq_vref, half_lo, half_hi,
                   shape);
        draw_group(GROUP_WRITE, s, skew, width_lo, width_hi, centre, wdq_vref[s], half_lo, half_hi,
                   shape);
      end
      fifo_reset();
      rdcal_count = 0;
      wfifo_count = 0;
      rfifo_count = 0;
      ref_armed = 1'b0;
      ref_owed = 0.0;
      ref_owed_max = 0.0;
      ref_count = 0;
      ref_last = -1;
      ref_max_gap = 0;
      ref_over = 1'b0;
      ref_limit_check = 1'b1;
      ref_clear();
    endfunction

    function void ref_clear();
      ref_timer = 0;
      ref_quarters = 0;
      ref_quarters_max = 0;
      ref_limit_over = 1'b0;
    endfunction

    // Refreshes owed by the guarantee's count, rounded down
    function int ref_guarantee_owed();
      return ref_quarters >= 0 ? ref_quarters / 4 : -((3 - ref_quarters) / 4);
    endfunction

    // Step one of the four streams, splitmix64
    function longint unsigned next64(int stream);
      case (stream)
        STREAM_DQ_NOISE: begin
          rng_noise += 64'h9E37_79B9_7F4A_7C15;
          return mix64(rng_noise);
        end
        STREAM_DQ_SHAPE: begin
          rng_shape += 64'h9E37_79B9_7F4A_7C15;
          return mix64(rng_shape);
        end
        STREAM_DQ_CHANNEL: begin
          rng_channel += 64'h9E37_79B9_7F4A_7C15;
          return mix64(rng_channel);
        end
        default: begin
          rng_draw += 64'h9E37_79B9_7F4A_7C15;
          return mix64(rng_draw);
        end
      endcase
    endfunction

    function int draw_range(int stream, int lo, int hi);
      longint span;
      span = longint'(hi) - longint'(lo) + 1;
      return lo + int'(next64(stream) % span);
    endfunction

    function real noise_unit();
      return real'(longint'(next64(STREAM_DQ_NOISE) >> 11)) / 9007199254740992.0;
    endfunction

    // Draw the eyes of one group and set point
    function void draw_group(int g, int s, int skew, int width_lo, int width_hi, int centre,
                             int vref, int half_lo, int half_hi, int shape);
      int order[LANES];
      int j;
      int t;
      int base;
      int vref_base;
      int offset;
      real scale;
      scale = (s == 0) ? 1.5 : 1.0;

      // Spread the centres evenly over the skew in a shuffled lane order
      for (int l = 0; l < LANES; l++) begin
        order[l] = l;
      end
      for (int l = LANES - 1; l > 0; l--) begin
        j = draw_range(STREAM_DQ_SHAPE, 0, l);
        t = order[l];
        order[l] = order[j];
        order[j] = t;
      end
      base = centre + draw_range(STREAM_DQ, -2, 2);

      // Share the read VREF centre across the ranks of a channel, because the receiver is the PHY's
      if (g == GROUP_READ) begin
        vref_base = vref + draw_range(STREAM_DQ_CHANNEL, -4, 4);
      end else begin
        vref_base = vref + draw_range(STREAM_DQ, -4, 4);
      end
      for (int i = 0; i < LANES; i++) begin
        int l;
        l = order[i];
        offset = (i * skew + (LANES - 1) / 2) / (LANES - 1) - skew / 2;
        eye_c0[g][s][l] = real'(base + offset);
        eye_w[g][s][l] = $floor(real'(draw_range(STREAM_DQ, width_lo, width_hi)) * scale);
        eye_v0[g][s][l] = real'(vref_base);
        eye_h[g][s][l] = real'(draw_range(STREAM_DQ, half_lo, half_hi));
        eye_shape[g][s][l] = shape == SHAPE_MIXED ? draw_range(STREAM_DQ_SHAPE, SHAPE_ELLIPSE, SHAPE_FLAT)
            : shape;
        eye_flat[g][s][l] = eye_shape[g][s][l] == SHAPE_FLAT ? real'(draw_range(STREAM_DQ_SHAPE, 8, 24))
            : 0.0;
        island_start[g][s][l] = 0;
        island_len[g][s][l] = 0;
        if ($test$plusargs("dq_islands") && draw_range(STREAM_DQ_SHAPE, 0, 1) == 1) begin
          draw_island(g, s, l);
        end
      end

      // Hand the write centres to the device state, which drifts them
      if (g == GROUP_WRITE) begin
        tb_dev_state st;
        st = dev_get(ch, rank);
        for (int l = 0; l < LANES; l++) begin
          st.wdq_centre0[s][l] = eye_c0[g][s][l];
        end
      end
    endfunction

    // Place an island of 1 to 3 codes 3 to 10 codes beside one edge
    function void draw_island(int g, int s, int l);
      int len;
      int gap;
      int start;
      len = draw_range(STREAM_DQ_SHAPE, 1, 3);
      gap = draw_range(STREAM_DQ_SHAPE, 3, 10);
      if (draw_range(STREAM_DQ_SHAPE, 0, 1) == 0) begin
        start = int'($floor(eye_c0[g][s][l] - eye_w[g][s][l] / 2.0)) - gap - len;
      end else begin
        start = int'($ceil(eye_c0[g][s][l] + eye_w[g][s][l] / 2.0)) + gap;
      end
      if (start >= 0 && start + len - 1 <= TAP_MAX) begin
        island_start[g][s][l] = start;
        island_len[g][s][l] = len;
      end
    endfunction

    // Eye centre now, the write centre with the drift of its byte
    function real centre(int g, int s, int l);
      if (g == GROUP_WRITE) begin
        return dev_get(ch, rank).wdq_centre_sp(s, l);
      end
      return eye_c0[g][s][l];
    endfunction

    // Half width at a VREF code, negative when the eye is closed
    function real half_width(int g, int s, int l, int vref);
      real d;
      real distance;
      real w;
      real h;
      w = eye_w[g][s][l];
      h = eye_h[g][s][l];
      if (h <= 0.0) begin
        return -1.0;
      end
      distance = real'(vref) - eye_v0[g][s][l];
      distance = distance < 0.0 ? -distance : distance;
      if (distance >= h) begin
        return -1.0;
      end
      case (eye_shape[g][s][l])
        SHAPE_DIAMOND: return w / 2.0 * (1.0 - distance / h);
        SHAPE_FLAT: begin
          if (distance <= eye_flat[g][s][l]) begin
            return w / 2.0;
          end
          d = (distance - eye_flat[g][s][l]) / (h - eye_flat[g][s][l]);
          return w / 2.0 * $sqrt(1.0 - d * d);
        end
        default: begin
          d = distance / h;
          return w / 2.0 * $sqrt(1.0 - d * d);
        end
      endcase
    endfunction

    // Decide whether a code captures its lane, with fresh edge noise when noisy
    function bit pass(int g, int s, int l, int code, int vref, bit noisy);
      real half;
      real c;
      real left;
      real right;
      real noise;
      half = half_width(g, s, l, vref);
      if (half < 0.0) begin
        return 1'b0;
      end
      if (island_len[g][s][l] > 0 && code >= island_start[g][s][l] &&
          code < island_start[g][s][l] + island_len[g][s][l]) begin
        return 1'b1;
      end
      c = centre(g, s, l);
      left = c - half;
      right = c + half;
      if (noisy) begin
        noise = eye_w[g][s][l] * noise_pct / 100.0;
        left  = left + (2.0 * noise_unit() - 1.0) * noise;
        right = right + (2.0 * noise_unit() - 1.0) * noise;
      end
      return real'(code) >= left && real'(code) <= right;
    endfunction

    // Capture all lanes of one burst, one noise draw per lane and edge
    function lanes_t capture(int g, int s, int codes[LANES], int vref);
      lanes_t passed;
      for (int l = 0; l < LANES; l++) begin
        passed[l] = pass(g, s, l, codes[l], vref, 1'b1);
      end
      return passed;
    endfunction

    // Set one eye; a write eye's centre applies at both set points, as the tracking
    // tests expect one write centre
    function void set_eye(int g, int s, int l, int c, int width, int vref_centre,
                          int half_height);
      eye_c0[g][s][l] = real'(c);
      eye_w[g][s][l] = real'(width);
      eye_v0[g][s][l] = real'(vref_centre);
      eye_h[g][s][l] = real'(half_height > 0 ? half_height : 0);
      if (g == GROUP_WRITE) begin
        tb_dev_state st;
        st = dev_get(ch, rank);
        st.set_wdq_centre_sp(s, l, real'(c));
      end
    endfunction

    function void set_shape(int g, int s, int l, int shape, int band);
      eye_shape[g][s][l] = shape == SHAPE_MIXED ? SHAPE_ELLIPSE : shape;
      eye_flat[g][s][l]  = shape == SHAPE_FLAT ? real'(band) : 0.0;
    endfunction

    function void set_island(int g, int s, int l, int start, int length);
      island_start[g][s][l] = start;
      island_len[g][s][l]   = length;
    endfunction

    function void set_closed(int g, int s, int l);
      eye_h[g][s][l] = 0.0;
    endfunction

    function int true_centre_sp(int g, int s, int l);
      return int'($floor(centre(g, s & 1, l) + 0.5));
    endfunction

    // Width of the composite eye in common offsets, each lane deskewed to its own centre
    function real opening(int g, int s, int vref);
      real half;
      real c;
      real lowest_right;
      real highest_left;
      real right;
      real left;
      lowest_right = 1.0e9;
      highest_left = -1.0e9;
      for (int l = 0; l < LANES; l++) begin
        half = half_width(g, s, l, vref);
        if (half < 0.0) begin
          return 0.0;
        end
        c = centre(g, s, l);
        right = half < real'(TAP_MAX) - c ? half : real'(TAP_MAX) - c;
        left = -half > -c ? -half : -c;
        lowest_right = right < lowest_right ? right : lowest_right;
        highest_left = left > highest_left ? left : highest_left;
      end
      return lowest_right > highest_left ? lowest_right - highest_left : 0.0;
    endfunction

    // Row of the widest composite opening among the rows swept, the middle row on a tie
    function int true_row(int g, int s, int start, int step_size, int row_first, int row_last);
      real best;
      real value;
      int first;
      int last;
      int code;
      best  = 0.0;
      first = -1;
      last  = -1;
      for (int row = row_first; row <= row_last; row++) begin
        code = (start + row * step_size) & VREF_MAX;
        value = opening(g, s, code);
        if (value > best + 1.0e-6) begin
          best  = value;
          first = row;
          last  = row;
        end else if (value > 0.0 && value >= best - 1.0e-6) begin
          last = row;
        end
      end
      if (first < 0) begin
        return -1;
      end
      return (first + last) >> 1;
    endfunction

    // Empty the write FIFO
    function void fifo_reset();
      wr_ptr = 0;
      rd_ptr = 0;
      wr_due.delete();
      wr_issue.delete();
      rd_pending.delete();
      for (int i = 0; i < FIFO_MAX; i++) begin
        fifo[i].written = 1'b0;
        fifo[i].pass = 0;
        fifo[i].vref = -1;
        fifo[i].cycle = -1;
        for (int b = 0; b < MAX_BEATS; b++) begin
          fifo[i].data[b] = '0;
          fifo[i].sent[b] = '0;
        end
        for (int l = 0; l < LANES; l++) begin
          fifo[i].codes[l] = -1;
        end
      end
    endfunction

    // Store one write burst as the device captured it
    function void fifo_write(lanes_t sent[MAX_BEATS], int codes[LANES], int vref, int s,
                             longint cycle);
      lanes_t passed;
      passed = capture(GROUP_WRITE, s, codes, vref);
      for (int b = 0; b < MAX_BEATS; b++) begin
        fifo[wr_ptr].sent[b] = sent[b];
        fifo[wr_ptr].data[b] = sent[b] ^ ~passed;
      end
      fifo[wr_ptr].codes = codes;
      fifo[wr_ptr].vref = vref;
      fifo[wr_ptr].pass = int'(passed);
      fifo[wr_ptr].cycle = cycle;
      fifo[wr_ptr].written = 1'b1;
      wr_ptr = (wr_ptr + 1) % fifo_depth;
    endfunction

    // Take the next entry for a read-FIFO burst
    function fifo_entry_t fifo_read();
      fifo_entry_t entry;
      entry = fifo[rd_ptr];
      rd_ptr = (rd_ptr + 1) % fifo_depth;
      rd_pending.push_back(entry);
      rfifo_count++;
      return entry;
    endfunction

    // Start the refresh check with a number of refreshes already owed
    function void ref_arm(real owed, longint cycle);
      ref_armed = 1'b1;
      ref_owed = owed;
      ref_owed_max = owed;
      ref_count = 0;
      ref_last = cycle;
      ref_max_gap = 0;
      ref_over = 1'b0;
      ref_clear();
    endfunction

    // End a warm run at init complete, which must find at most one refresh owed
    function void ref_end(longint cycle);
      if (ref_armed && ref_guarantee_owed() > 1) begin
        dev_get(ch, rank).violation("REF_END", $sformatf(
                                    "%0d refreshes owed when the run completed at clock %0d",
                                    ref_guarantee_owed(),
                                    cycle
                                    ));
      end
      ref_armed = 1'b0;
    endfunction

    // Add one clock's share of a refresh at tREFI scaled by MR4
    function void ref_clock(int s, int rate, longint cycle);
      real interval;
      int limit;
      int quarter;
      if (!ref_armed) begin
        return;
      end

      // Count the guarantee in quarter ticks of T_REFI at the clock's set point
      quarter = tbl_timing(s, T_REFI) / 4;
      quarter = quarter < 1 ? 1 : quarter;
      ref_timer++;
      if (ref_timer >= quarter) begin
        ref_timer = 0;
        ref_quarters += ref_weight(rate);
        ref_quarters = ref_quarters > 255 ? 255 : ref_quarters;
      end
      ref_quarters_max = ref_quarters > ref_quarters_max ? ref_quarters : ref_quarters_max;
      if (ref_limit_check && ref_guarantee_owed() > ref_postpone() && !ref_limit_over) begin
        ref_limit_over = 1'b1;
        dev_get(ch, rank).violation("REF_OWED", $sformatf(
                                    "%0d refreshes owed, limit %0d, %0d clocks after the last REFab",
                                    ref_guarantee_owed(),
                                    ref_postpone(),
                                    cycle - ref_last
                                    ));
      end
      interval = real'(tbl_timing(s, T_REFI)) * ref_multiplier(rate);
      if (interval <= 0.0) begin
        return;
      end
      ref_owed = ref_owed + 1.0 / interval;
      ref_owed_max = ref_owed > ref_owed_max ? ref_owed : ref_owed_max;
      limit = ref_postpone() + 1;
      if (ref_owed > real'(limit) && !ref_over) begin
        ref_over = 1'b1;
        dev_get(ch, rank).violation("T_REFI", $sformatf(
                                    "%0.2f refreshes owed, %0d clocks after the last REFab, limit %0d at tREFI %0.0f clocks",
                                    ref_owed,
                                    cycle - ref_last,
                                    limit,
                                    interval
                                    ));
      end
    endfunction

    // Take one REFab, which may be pulled in up to the pull-in limit
    function void ref_command(longint cycle);
      if (!ref_armed) begin
        return;
      end
      ref_count++;
      if (cycle - ref_last > ref_max_gap) begin
        ref_max_gap = cycle - ref_last;
      end
      ref_last = cycle;
      ref_owed = ref_owed - 1.0;
      ref_quarters -= 4;
      if (ref_guarantee_owed() <= ref_postpone()) begin
        ref_limit_over = 1'b0;
      end
      if (ref_owed < -real'(ref_pullin())) begin
        ref_owed = -real'(ref_pullin());
      end
      if (ref_owed <= real'(ref_postpone() + 1)) begin
        ref_over = 1'b0;
      end
    endfunction
  endclass

  tb_dq_state dq_states[MAX_CH][MAX_RANK];

  // DQ state of one rank, made on first use
  function automatic tb_dq_state dq_get(int ch, int rank);
    if (ch < 0 || ch >= MAX_CH || rank < 0 || rank >= MAX_RANK) begin
      $display("FATAL: no DQ state for channel %0d rank %0d", ch, rank);
      $fatal(1, "DQ index out of range");
    end
    if (dq_states[ch][rank] == null) begin
      dq_states[ch][rank] = new(ch, rank);
    end
    return dq_states[ch][rank];
  endfunction

endpackage
