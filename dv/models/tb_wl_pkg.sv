// Write leveling and read gate models

package tb_wl_pkg;

  import tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // Table entries of write leveling
  localparam int TBL_WL_FB_LANE = 'h9F;
  localparam int TBL_WL_ENTRY = 'hA6;
  localparam int TBL_WL_FB_DELAY = 'hA7;

  // Read burst of 16 beats, in CK periods
  localparam int BURST_CK = 8;

  // Draw streams of this package, beside the streams of tb_pkg
  localparam int STREAM_WL = 5;
  localparam int STREAM_WL_NOISE = 6;

  // One write leveling sample, as the device took it, or an entry mark with byte -1
  typedef struct {
    int ch;
    int rank;
    int y;
    int code;
    int level;
    longint cycle;
  } wl_sample_t;

  // One gate sample of a read burst, as the PHY took it
  typedef struct {
    int ch;
    int rank;
    int y;
    int position;
    int level;
    bit is_cal;
    longint cycle;
  } gate_sample_t;

  // Sample records, kept only while a test asks for them
  bit record;
  wl_sample_t wl_samples[$];
  gate_sample_t gate_samples[$];

  // Seeded skews and noise of one rank
  class tb_wl_state;
    int ch;
    int rank;
    int seed;
    real noise_pct;
    longint unsigned rng_draw;
    longint unsigned rng_noise;

    // Delay in taps from CK at the device to DQS at the device, at write DQS code zero
    real wl_skew[BYTES];
    bit leveling;
    int mute_entries;
    int wl_pulses;
    int wl_entries;
    int gate_bursts;

    function new(int ch_index, int rank_index);
      real lo;
      real hi;
      ch   = ch_index;
      rank = rank_index;
      if (!$value$plusargs("seed=%d", seed)) begin
        seed = 1;
      end
      if (!$value$plusargs("edge_noise_pct=%f", noise_pct)) begin
        noise_pct = 5.0;
      end
      rng_draw  = seed_of(seed, ch, rank, STREAM_WL);
      rng_noise = seed_of(seed, ch, rank, STREAM_WL_NOISE);

      // Draw the write DQS skews with a half-tap fraction, so that no code sits on an edge
      lo = 0.0;
      hi = 127.0;
      void'($value$plusargs("wl_skew_lo=%f", lo));
      void'($value$plusargs("wl_skew_hi=%f", hi));
      for (int y = 0; y < BYTES; y++) begin
        wl_skew[y] = $floor(lo + unit(1'b0) * (hi - lo)) + 0.5;
      end

      // Spread the read DQS arrival when asked, in combined gate taps
      if ($value$plusargs("gate_edge_lo=%f", lo) && $value$plusargs("gate_edge_hi=%f", hi)) begin
        tb_dev_state st;
        st = dev_get(ch, rank);
        for (int y = 0; y < BYTES; y++) begin
          st.rdqs_edge0[y] = $floor(lo + unit(1'b0) * (hi - lo)) + 0.5 - st.drift_now(y);
        end
      end
      leveling = 1'b0;
      // Leave the feedback lanes undriven in the first leveling entries when asked
      mute_entries = 0;
      if (!$value$plusargs("wl_mute=%d", mute_entries) && $test$plusargs("wl_mute")) begin
        mute_entries = 1 << 30;
      end
      wl_pulses = 0;
      wl_entries = 0;
      gate_bursts = 0;
    endfunction

    function bit muted();
      return wl_entries <= mute_entries;
    endfunction

    // Draw new write DQS skews and read DQS edges for another run of the same seed
    function void redraw(real skew_lo, real skew_hi, real edge_lo, real edge_hi);
      tb_dev_state st;
      st = dev_get(ch, rank);
      for (int y = 0; y < BYTES; y++) begin
        wl_skew[y] = $floor(skew_lo + unit(1'b0) * (skew_hi - skew_lo)) + 0.5;
        st.rdqs_edge0[y] = $floor(edge_lo + unit(1'b0) * (edge_hi - edge_lo)) + 0.5 -
            st.drift_now(y);
      end
    endfunction

    // Draw a unit real from the draw or the noise stream, splitmix64
    function real unit(bit noise_stream);
      longint unsigned z;
      if (noise_stream) begin
        rng_noise += 64'h9E37_79B9_7F4A_7C15;
        z = mix64(rng_noise);
      end else begin
        rng_draw += 64'h9E37_79B9_7F4A_7C15;
        z = mix64(rng_draw);
      end
      return real'(longint'(z >> 11)) / 9007199254740992.0;
    endfunction

    // Edge noise in taps, a share of the high half of one CK period
    function real noise_taps(int sp);
      return real'(tbl_timing(sp, T_TAPS_PER_CK)) / 2.0 * noise_pct / 100.0;
    endfunction

    function real noisy(int sp);
      return (2.0 * unit(1'b1) - 1.0) * noise_taps(sp);
    endfunction

    // Level of a clock of period P taps that rises at phase zero and stays high for a width,
    // each edge with fresh noise
    function bit clock_level(int sp, real phase, real high_width);
      real period;
      real k;
      real rise;
      real fall;
      period = real'(tbl_timing(sp, T_TAPS_PER_CK));
      if (period <= 0.0) begin
        return 1'b0;
      end

      // Take the high part nearest to the phase
      k = $floor((phase - high_width / 2.0) / period + 0.5);
      rise = k * period + noisy(sp);
      fall = k * period + high_width + noisy(sp);
      return phase >= rise && phase < fall;
    endfunction

    // CK level that a DQS rising edge samples at the device, CK being high for half a period
    function bit wl_level(int sp, int y, int code);
      return clock_level(sp, real'(code) + wl_skew[y], real'(tbl_timing(sp, T_TAPS_PER_CK)) / 2.0);
    endfunction

    // Write DQS code in (0, P] at which the DQS edge meets a CK rising edge, no noise
    function real wl_true(int sp, int y);
      real period;
      real w;
      period = real'(tbl_timing(sp, T_TAPS_PER_CK));
      w = period * $ceil(wl_skew[y] / period) - wl_skew[y];
      return w > 0.0 ? w : period;
    endfunction

    // DQS level at a gate position of a read burst whose first rising edge after the preamble
    // is at an edge: low before it, toggling with a high part of floor(P/2) for the burst,
    // low after it
    function bit gate_level(int sp, real edge_position, int position);
      int  period;
      real phase;
      period = tbl_timing(sp, T_TAPS_PER_CK);
      phase  = real'(position) - edge_position;
      if (phase < -real'(period) / 4.0) begin
        return 1'b0;
      end
      if (phase >= real'(BURST_CK * period) - real'(period) / 4.0) begin
        return 1'b0;
      end
      return clock_level(sp, phase, real'(period / 2));
    endfunction
  endclass

  tb_wl_state wl_states[MAX_CH][MAX_RANK];

  // Leveling and gate state of one rank, made on first use
  function automatic tb_wl_state wl_get(int ch, int rank);
    if (ch < 0 || ch >= MAX_CH || rank < 0 || rank >= MAX_RANK) begin
      $display("FATAL: no leveling state for channel %0d rank %0d", ch, rank);
      $fatal(1, "leveling index out of range");
    end
    if (wl_states[ch][rank] == null) begin
      wl_states[ch][rank] = new(ch, rank);
    end
    return wl_states[ch][rank];
  endfunction

  function automatic int tbl_lane_wlfb(int y);
    return int'(tbl[TBL_WL_FB_LANE+y] & 'hF);
  endfunction

endpackage
