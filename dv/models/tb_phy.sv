// PHY model of one channel

`timescale 1ns / 1ps

module tb_phy #(
    parameter integer NUM_RANK = 2,
    parameter integer CH       = 0
) (
    input  wire                  clk,
    input  wire [          23:0] dfi_address,
    input  wire [4*NUM_RANK-1:0] dfi_cs,
    input  wire [4*NUM_RANK-1:0] dfi_cke,
    input  wire                  dfi_reset_n,
    input  wire [         127:0] dfi_wrdata,
    input  wire [          15:0] dfi_wrdata_mask,
    input  wire [           3:0] dfi_wrdata_en,
    input  wire [           3:0] dfi_rddata_en,
    output reg  [         127:0] dfi_rddata,
    output reg  [          15:0] dfi_rddata_dbi,
    output reg  [           3:0] dfi_rddata_valid,

    input wire [ NUM_RANK*42-1:0] ca_code,
    input wire [  NUM_RANK*7-1:0] cs_code,
    input wire [ NUM_RANK*14-1:0] wdqs_code,
    input wire [ NUM_RANK*14-1:0] gate_code,
    input wire [  NUM_RANK*8-1:0] gate_coarse,
    input wire [ NUM_RANK*14-1:0] trk_code,
    input wire [NUM_RANK*126-1:0] rdq_code,
    input wire [NUM_RANK*126-1:0] wdq_code,
    input wire [             6:0] hvref_code,

    input  wire [          15:0] train_dq_oe,
    input  wire [          15:0] train_dq,
    input  wire [           1:0] train_dqs,
    output wire [          15:0] dq_sample,
    output reg  [           1:0] gate_dqs,
    output reg  [NUM_RANK*2-1:0] trk_dqs,
    output reg                   trk_valid
);

  import tb_pkg::*;

  localparam integer CODE_SET_W = 42;

  // Read enables waiting for their return clock
  typedef struct {
    longint due;
    longint cycle;
    int phase;
  } rd_slot_t;

  longint cycle;
  int phy_errors;
  int phy_rule_hits[string];
  int last_rank;
  int phase3_rank;
  reg [4*CODE_SET_W-1:0] phase_code;
  wire [NUM_RANK*16-1:0] dev_oe;
  wire [NUM_RANK*16-1:0] dev_dq;
  reg [15:0] dev_level;
  reg [15:0] contention_prev;
  rd_slot_t rd_slots[$];
  tb_read_t burst;
  bit burst_valid;
  int burst_used;
  bit rdlat_reported;

  // Select the code set of the addressed rank per phase
  always @* begin : code_select
    int sel;
    int previous;
    previous = last_rank;
    for (int p = 0; p < 4; p++) begin
      sel = -1;
      for (int r = NUM_RANK - 1; r >= 0; r--) begin
        if (dfi_cs[p*NUM_RANK+r]) begin
          sel = r;
        end
      end
      if (sel < 0) begin
        sel = previous;
      end
      phase_code[p*CODE_SET_W+:CODE_SET_W] = ca_code[sel*CODE_SET_W+:CODE_SET_W];
      previous = sel;
    end
    phase3_rank = previous;
  end

  // Devices
  genvar g;
  genvar q;
  generate
    for (g = 0; g < NUM_RANK; g = g + 1) begin : g_rank
      wire [3:0] rank_cs;
      wire [3:0] rank_cke;
      for (q = 0; q < 4; q = q + 1) begin : g_phase
        assign rank_cs[q]  = dfi_cs[q*NUM_RANK+g];
        assign rank_cke[q] = dfi_cke[q*NUM_RANK+g];
      end
      tb_lpddr4 #(
          .CH  (CH),
          .RANK(g)
      ) u_dev (
          .clk        (clk),
          .reset_n    (dfi_reset_n),
          .ca         (dfi_address),
          .cs         (rank_cs),
          .cke        (rank_cke),
          .ca_code    (phase_code),
          .cs_code    (cs_code[g*7+:7]),
          .train_dq_oe(train_dq_oe),
          .train_dq   (train_dq),
          .train_dqs  (train_dqs),
          .dq_oe      (dev_oe[g*16+:16]),
          .dq_out     (dev_dq[g*16+:16]),
          .wdqs_code  (wdqs_code[g*14+:14])
      );
    end
  endgenerate

  // Mix the PHY's own drive with the devices'
  always @* begin : device_level
    dev_level = 16'd0;
    for (int r = 0; r < NUM_RANK; r++) begin
      dev_level = dev_level | (dev_oe[r*16+:16] & dev_dq[r*16+:16]);
    end
  end

  assign dq_sample = (train_dq_oe & train_dq) | (~train_dq_oe & dev_level);

  // Tracking sampler position of a rank and byte in taps
  function automatic int sampler_position(int rank, int y);
    int sp;
    sp = dev_get(CH, 0).sp;
    return int'(gate_coarse[(rank*2+y)*4+:4]) * tbl_timing(
        sp, T_TAPS_PER_CK
    ) + int'(trk_code[(rank*2+y)*7+:7]);
  endfunction

  // Level of the tracking sampler, high at or past the read DQS edge
  function automatic bit sampler_level(int rank, int y);
    return real'(sampler_position(rank, y)) >= dev_get(CH, rank).rdqs_edge(y);
  endfunction

  // Gate position of a rank and byte in taps, on the tracking sampler's scale
  function automatic int gate_position(int rank, int y);
    int sp;
    sp = dev_get(CH, 0).sp;
    return int'(gate_coarse[(rank*2+y)*4+:4]) * tbl_timing(
        sp, T_TAPS_PER_CK
    ) + int'(gate_code[(rank*2+y)*7+:7]);
  endfunction

  // Sample DQS of both bytes at the gate when a burst starts to return
  function automatic logic [1:0] gate_sample(int rank, bit is_cal);
    tb_wl_pkg::gate_sample_t sample;
    tb_wl_pkg::tb_wl_state wl;
    logic [1:0] levels;
    wl = tb_wl_pkg::wl_get(CH, rank);
    wl.gate_bursts++;
    for (int y = 0; y < 2; y++) begin
      sample.ch = CH;
      sample.rank = rank;
      sample.y = y;
      sample.position = gate_position(rank, y);
      sample.level = int'(wl.gate_level(
          dev_get(CH, 0).sp, dev_get(CH, rank).rdqs_edge(y), sample.position
      ));
      sample.is_cal = is_cal;
      sample.cycle = cycle;
      if (tb_wl_pkg::record) begin
        tb_wl_pkg::gate_samples.push_back(sample);
      end
      levels[y] = sample.level != 0;
    end
    return levels;
  endfunction

  logic [1:0] gate_burst_levels;
  logic [1:0] gate_levels;

  int trk_sample_count[NUM_RANK];
  logic [NUM_RANK*2-1:0] burst_levels;
  logic [NUM_RANK*2-1:0] trk_levels;
  bit trk_taken;

  function automatic void phy_violation(string rule, string detail);
    phy_errors++;
    if (phy_rule_hits.exists(rule)) begin
      phy_rule_hits[rule]++;
    end else begin
      phy_rule_hits[rule] = 1;
    end
    report(CH, -1, rule, detail, dev_get(CH, 0).expect_violations);
  endfunction

  // Take the oldest read burst decoded by any rank up to a clock
  function automatic bit next_burst(longint upto);
    int best_rank;
    longint best_t;
    best_rank = -1;
    best_t = 0;
    for (int r = 0; r < NUM_RANK; r++) begin
      tb_dev_state st;
      st = dev_get(CH, r);
      if (st.reads.size() > 0 && st.reads[0].cycle <= upto) begin
        if (best_rank < 0 || st.reads[0].t < best_t) begin
          best_rank = r;
          best_t = st.reads[0].t;
        end
      end
    end
    if (best_rank < 0) begin
      return 1'b0;
    end
    burst = dev_get(CH, best_rank).reads.pop_front();
    return 1'b1;
  endfunction

  initial begin
    cycle = 0;
    phy_errors = 0;
    last_rank = 0;
    contention_prev = 16'd0;
    burst_valid = 1'b0;
    burst_used = 0;
    rdlat_reported = 1'b0;
    dfi_rddata = '0;
    dfi_rddata_dbi = '0;
    dfi_rddata_valid = '0;
    trk_dqs = '0;
    trk_valid = 1'b0;
    gate_dqs = '0;
    gate_burst_levels = '0;
    for (int r = 0; r < NUM_RANK; r++) begin
      trk_sample_count[r] = 0;
    end
    for (int r = 0; r < NUM_RANK; r++) begin
      void'(dev_get(CH, r));
    end
  end

  // Return read data and watch the DQ lanes
  always @(posedge clk) begin : clock_step
    logic [127:0] data;
    logic [3:0] valid;
    logic [15:0] contention;
    int rdlat;
    int sp;
    cycle = cycle + 1;
    last_rank <= phase3_rank;
    sp = dev_get(CH, 0).sp;

    // Forget the reads in flight while the devices are in reset, as the devices do
    if (dfi_reset_n !== 1'b1) begin
      rd_slots.delete();
      burst_valid = 1'b0;
    end

    // Queue the read enables
    rdlat = tbl_timing(sp, T_RDLAT);
    if (rdlat < 2 && !rdlat_reported) begin
      phy_violation("TABLE", $sformatf("T_RDLAT %0d is below the model's minimum of 2", rdlat));
      rdlat_reported = 1'b1;
    end
    for (int p = 0; p < 4; p++) begin
      if (dfi_rddata_en[p]) begin
        rd_slot_t slot;
        slot.due   = cycle + longint'(rdlat) - 1;
        slot.cycle = cycle;
        slot.phase = p;
        rd_slots.push_back(slot);
      end
    end

    // Fill the phases that are due
    data = '0;
    valid = '0;
    trk_levels = '0;
    trk_taken = 1'b0;
    gate_levels = '0;
    while (rd_slots.size() > 0 && rd_slots[0].due <= cycle) begin
      rd_slot_t slot;
      slot = rd_slots.pop_front();
      valid[slot.phase] = 1'b1;
      if (!burst_valid || burst_used == 4) begin
        burst_valid = next_burst(slot.cycle);
        burst_used  = 0;

        // Sample DQS of both bytes of the burst's rank when the burst starts to return
        if (burst_valid) begin
          burst_levels = '0;
          for (int y = 0; y < 2; y++) begin
            burst_levels[burst.rank*2+y] = sampler_level(burst.rank, y);
          end
          gate_burst_levels = gate_sample(burst.rank, burst.is_cal);
          if (burst.is_cal) begin
            trk_sample_count[burst.rank]++;
            trk_event(CH, burst.rank, EV_SAMPLE, int'(burst_levels[burst.rank*2+:2]), cycle);
          end
        end
      end

      // Show the levels of the first burst that returns in this clock
      if (burst_valid && !trk_taken) begin
        trk_levels  = burst_levels;
        gate_levels = gate_burst_levels;
        trk_taken   = 1'b1;
      end
      if (!burst_valid) begin
        phy_violation("READ", $sformatf(
                      "read enable in phase %0d without a read command", slot.phase));
        continue;
      end
      for (int j = 0; j < 2; j++) begin
        logic [15:0] word;
        if (burst.is_mrr) begin
          word = {8'h00, burst.value[7:0]};
        end else if (burst.is_cal) begin
          word = tb_cal_word(burst.value, burst.bank, 2 * burst_used + j);
        end else begin
          word = tb_read_word(CH, burst.rank, burst.bank, burst.row, burst.col, 2 * burst_used + j);
        end
        data[(2*slot.phase+j)*16+:16] = word;
      end
      burst_used++;
    end
    dfi_rddata <= data;
    dfi_rddata_valid <= valid;
    trk_valid <= valid != 4'h0;
    trk_dqs <= trk_levels;
    gate_dqs <= gate_levels;
    dfi_rddata_dbi <= '0;

    // Report a lane driven from both ends
    contention = 16'd0;
    for (int l = 0; l < 16; l++) begin
      int drivers;
      drivers = train_dq_oe[l] ? 1 : 0;
      for (int r = 0; r < NUM_RANK; r++) begin
        drivers += dev_oe[r*16+l] ? 1 : 0;
      end
      contention[l] = drivers > 1;
    end
    if ((contention & ~contention_prev) != 16'd0) begin
      phy_violation("DQ", $sformatf(
                    "lanes 0x%04h driven by more than one side", contention & ~contention_prev));
    end
    contention_prev = contention;
  end

  // Test API
  function automatic tb_dev_state dev(int rank);
    if (rank < 0 || rank >= NUM_RANK) begin
      $display("FATAL: channel %0d has no rank %0d", CH, rank);
      $fatal(1, "rank out of range");
    end
    return dev_get(CH, rank);
  endfunction

  function automatic void set_ca_eye(int rank, int bit_index, int sp, int centre, int width,
                                     int vref_centre, int half_height);
    dev(rank).set_eye(sp, bit_index, centre, width, vref_centre, half_height);
  endfunction

  function automatic void set_island(int rank, int bit_index, int sp, int start, int length);
    dev(rank).set_island(sp, bit_index, start, length);
  endfunction

  function automatic void set_drift(int rank, int bit_index, int sp, real taps_per_us);
    dev(rank).set_drift(sp, bit_index, taps_per_us);
  endfunction

  function automatic int true_ca_centre(int rank, int bit_index);
    return dev(rank).true_centre(bit_index);
  endfunction

  function automatic int true_ca_centre_sp(int rank, int bit_index, int sp);
    return dev(rank).true_centre_sp(sp, bit_index);
  endfunction

  function automatic int true_ca_left(int rank, int bit_index);
    return dev(rank).true_left(bit_index);
  endfunction

  function automatic int true_ca_right(int rank, int bit_index);
    return dev(rank).true_right(bit_index);
  endfunction

  function automatic int true_ca_centre_at(int rank, int bit_index, int vref);
    return dev(rank).true_centre_at(bit_index, vref);
  endfunction

  function automatic int true_vref_ca_row(int rank, int start, int step, int row_first,
                                          int row_last);
    return dev(rank).true_vref_row(start, step, row_first, row_last);
  endfunction

  function automatic real composite_opening(int rank, int vref);
    return dev(rank).composite_opening(vref);
  endfunction

  function automatic void set_eye_shape(int rank, int bit_index, int sp, int shape, int band);
    dev(rank).set_shape(sp, bit_index, shape, band);
  endfunction

  function automatic void set_eye_closed(int rank, int bit_index, int sp);
    tb_dev_state st;
    st = dev(rank);
    st.eye_h[sp&1][bit_index] = 0.0;
  endfunction

  function automatic bit eye_pass(int rank, int bit_index, int code, int vref);
    return dev(rank).eye_pass(dev(rank).sp, bit_index, code, vref, 1'b0);
  endfunction

  function automatic bit in_cbt(int rank);
    return dev(rank).cbt;
  endfunction

  function automatic int vref_ca(int rank);
    return dev(rank).vref_ca();
  endfunction

  function automatic int mr(int rank, int fsp, int ma);
    tb_dev_state st;
    st = dev(rank);
    return st.mr[fsp&1][ma&'h3F];
  endfunction

  function automatic bit cke(int rank);
    return dev(rank).cke;
  endfunction

  function automatic int error_count();
    int total;
    total = phy_errors;
    for (int r = 0; r < NUM_RANK; r++) begin
      total += dev(r).errors;
    end
    return total;
  endfunction

  // Count the violations of one rule on this channel
  function automatic int violation_count(string rule);
    int total;
    total = phy_rule_hits.exists(rule) ? phy_rule_hits[rule] : 0;
    for (int r = 0; r < NUM_RANK; r++) begin
      tb_dev_state st;
      st = dev(r);
      if (st.rule_hits.exists(rule)) begin
        total += st.rule_hits[rule];
      end
    end
    return total;
  endfunction

  function automatic void set_cmd_eye_check(bit enable);
    for (int r = 0; r < NUM_RANK; r++) begin
      tb_dev_state st;
      st = dev(r);
      st.cmd_eye_check = enable;
    end
  endfunction

  function automatic void set_expect_violations(bit enable);
    for (int r = 0; r < NUM_RANK; r++) begin
      tb_dev_state st;
      st = dev(r);
      st.expect_violations = enable;
    end
  endfunction

  function automatic int get_sp();
    return dev(0).sp;
  endfunction

  // Tracking API

  function automatic void set_trk_rate(int rank, int y, real taps_per_us);
    dev(rank).set_trk_rate(y, taps_per_us);
  endfunction

  function automatic void step_trk(int rank, int y, real taps);
    dev(rank).step_trk(y, taps);
  endfunction

  function automatic real trk_drift(int rank, int y);
    return dev(rank).drift_now(y);
  endfunction

  function automatic void set_rdqs_edge(int rank, int y, real position);
    tb_dev_state st;
    st = dev(rank);
    st.rdqs_edge0[y] = position - st.drift_now(y);
  endfunction

  function automatic real rdqs_edge(int rank, int y);
    return dev(rank).rdqs_edge(y);
  endfunction

  function automatic void set_wdq_centre(int rank, int lane, real centre);
    tb_dev_state st;
    st = dev(rank);
    st.wdq_centre0[lane] = centre - st.drift_now((lane < 16) ? lane / 8 : lane - 16);
  endfunction

  function automatic real wdq_centre(int rank, int lane);
    return dev(rank).wdq_centre(lane);
  endfunction

  function automatic void set_osc(int rank, int base, real counts_per_tap);
    tb_dev_state st;
    st = dev(rank);
    if (base >= 0) begin
      st.osc_base = base;
    end
    st.osc_per_tap = counts_per_tap;
  endfunction

  function automatic int osc_now(int rank);
    return dev(rank).osc_value($realtime);
  endfunction

  function automatic int osc_runs(int rank);
    return dev(rank).osc_runs;
  endfunction

  function automatic int osc_reads(int rank);
    return dev(rank).osc_reads;
  endfunction

  function automatic void set_ref_rate(int rank, int value);
    dev(rank).set_ref_rate(value);
  endfunction

  function automatic int trk_samples(int rank);
    return trk_sample_count[rank];
  endfunction

  function automatic int trk_position(int rank, int y);
    return sampler_position(rank, y);
  endfunction

endmodule
