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

  // Read burst in return and the write-FIFO burst taking data
  int burst_phases;
  longint hvref_change;
  logic [6:0] hvref_prev;
  tb_dq_pkg::lanes_t burst_pass;
  bit wcol_active;
  int wcol_rank;
  int wcol_got;
  longint wcol_issue;
  tb_dq_pkg::lanes_t wcol_data[tb_dq_pkg::MAX_BEATS];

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

  // Codes of one rank's read or write DQ group
  function automatic void group_codes(int rank, bit write, output int codes[LANES]);
    for (int l = 0; l < LANES; l++) begin
      codes[l] = write ? int'(wdq_code[(rank*LANES+l)*7+:7]) : int'(rdq_code[(rank*LANES+l)*7+:7]);
    end
  endfunction

  // Take a calibration or FIFO burst as BL16 when its read enable goes on into the clock
  // after its command and no other read was issued in that clock, as a DQ training burst
  // does. The tracking bursts enable one clock and return eight beats.
  function automatic bit long_burst();
    bit enabled;
    enabled = 1'b0;
    foreach (rd_slots[i]) begin
      if (rd_slots[i].cycle == burst.cycle + 1) begin
        enabled = 1'b1;
      end
    end
    for (int r = 0; r < NUM_RANK; r++) begin
      tb_dev_state st;
      st = dev_get(CH, r);
      foreach (st.reads[i]) begin
        if (st.reads[i].cycle == burst.cycle + 1) begin
          enabled = 1'b0;
        end
      end
    end
    return enabled;
  endfunction

  // Capture an MPC read burst through the read eyes and record it as a trial
  function automatic void start_dq_burst();
    tb_dq_pkg::dq_trial_t trial;
    tb_dq_pkg::tb_dq_state dq;
    tb_dq_pkg::fifo_entry_t entry;
    int codes[LANES];
    int sp;
    int beats;
    sp = dev_get(CH, 0).sp;
    beats = 2 * burst_phases;
    dq = tb_dq_pkg::dq_get(CH, burst.rank);
    if (burst.cycle - hvref_change < longint'(tbl[tb_dq_pkg::TBL_T_HVREF] & 'hFF)) begin
      phy_violation("T_HVREF", $sformatf(
                    "read burst %0d clocks after the host VREF code changed to %0d, minimum %0d",
                    burst.cycle - hvref_change,
                    hvref_code,
                    tbl[tb_dq_pkg::TBL_T_HVREF] & 'hFF
                    ));
    end
    group_codes(burst.rank, 1'b0, codes);
    burst_pass = dq.capture(tb_dq_pkg::GROUP_READ, sp, codes, int'(hvref_code));
    trial.ch = CH;
    trial.rank = burst.rank;
    trial.cycle = cycle;
    trial.read_pass = int'(burst_pass);
    trial.read_codes = codes;
    trial.read_vref = int'(hvref_code);
    trial.beats = beats;
    if (!burst.is_fifo) begin
      trial.kind = tb_dq_pkg::KIND_RDCAL;
      trial.codes = codes;
      trial.vref = int'(hvref_code);
      trial.pass = int'(burst_pass);
      trial.write_pass = 0;
      trial.write_cycle = -1;
    end else begin
      tb_dq_pkg::lanes_t same;
      if (dq.rd_pending.size() == 0) begin
        phy_violation("DQ_MODEL", "read-FIFO burst without a FIFO entry");
        return;
      end
      entry = dq.rd_pending.pop_front();
      same = '1;
      for (int b = 0; b < beats; b++) begin
        same = same & ~((entry.data[b] ^ ~burst_pass) ^ entry.sent[b]);
      end
      trial.kind = tb_dq_pkg::KIND_FIFO;
      trial.codes = entry.codes;
      trial.vref = entry.vref;
      trial.pass = entry.written ? int'(same) : 0;
      trial.write_pass = entry.pass;
      trial.write_cycle = entry.written ? entry.cycle : -1;
    end
    if (tb_dq_pkg::record) begin
      tb_dq_pkg::dq_trials.push_back(trial);
    end
  endfunction

  // Take the data of the write-FIFO bursts that are due, phase 0 of the due clock first
  function automatic void write_capture(int sp);
    tb_dq_pkg::tb_dq_state dq;
    int beats;
    int codes[LANES];
    beats = tb_dq_pkg::MAX_BEATS;
    for (int r = 0; r < NUM_RANK; r++) begin
      dq = tb_dq_pkg::dq_get(CH, r);
      while (dq.wr_due.size() > 0 && dq.wr_due[0] <= cycle) begin
        if (wcol_active || dq.wr_due[0] < cycle) begin
          phy_violation("WRLAT", $sformatf(
                        "write-FIFO burst of rank %0d issued at clock %0d overlaps another burst's data",
                        r,
                        dq.wr_issue[0]
                        ));
        end else begin
          wcol_active = 1'b1;
          wcol_rank = r;
          wcol_got = 0;
          wcol_issue = dq.wr_issue[0];
        end
        void'(dq.wr_due.pop_front());
        void'(dq.wr_issue.pop_front());
      end
    end
    if (!wcol_active) begin
      return;
    end
    for (int p = 0; p < 4 && wcol_got < beats; p++) begin
      if (!dfi_wrdata_en[p]) begin
        phy_violation("WRLAT", $sformatf(
                      "no write data in phase %0d, clock %0d after the write-FIFO command of rank %0d",
                      p,
                      cycle - wcol_issue,
                      wcol_rank
                      ));
      end
      for (int j = 0; j < 2; j++) begin
        wcol_data[wcol_got][15:0] = dfi_wrdata[(2*p+j)*16+:16];
        wcol_data[wcol_got][16]   = dfi_wrdata_mask[(2*p+j)*2];
        wcol_data[wcol_got][17]   = dfi_wrdata_mask[(2*p+j)*2+1];
        wcol_got++;
      end
    end
    if (wcol_got >= beats) begin
      for (int b = beats; b < tb_dq_pkg::MAX_BEATS; b++) begin
        wcol_data[b] = '0;
      end
      dq = tb_dq_pkg::dq_get(CH, wcol_rank);
      group_codes(wcol_rank, 1'b1, codes);
      dq.fifo_write(wcol_data, codes, vref_dq(wcol_rank), sp, cycle);
      wcol_active = 1'b0;
    end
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
    burst_phases = 4;
    hvref_change = -(64'sd1 <<< 40);
    hvref_prev = '0;
    burst_pass = '1;
    wcol_active = 1'b0;
    wcol_rank = 0;
    wcol_got = 0;
    wcol_issue = 0;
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
      void'(tb_dq_pkg::dq_get(CH, r));
    end
  end

  // Return read data and watch the DQ lanes
  always @(posedge clk) begin : clock_step
    logic [127:0] data;
    logic [15:0] dbi;
    logic [3:0] valid;
    logic [15:0] contention;
    logic [15:0] driven;
    int rdlat;
    int sp;
    cycle = cycle + 1;
    last_rank <= phase3_rank;
    sp = dev_get(CH, 0).sp;

    // Forget the reads in flight and the write data still due while the devices are in reset,
    // because a reset cuts the bursts short
    if (dfi_reset_n !== 1'b1) begin
      rd_slots.delete();
      burst_valid = 1'b0;
      wcol_active = 1'b0;
      for (int r = 0; r < NUM_RANK; r++) begin
        tb_dq_pkg::tb_dq_state state;
        state = tb_dq_pkg::dq_get(CH, r);
        state.wr_due.delete();
        state.wr_issue.delete();
      end
    end else begin
      write_capture(sp);
    end
    if (hvref_code !== hvref_prev) begin
      hvref_change = cycle;
      hvref_prev   = hvref_code;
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
    dbi = '0;
    valid = '0;
    trk_levels = '0;
    trk_taken = 1'b0;
    gate_levels = '0;
    while (rd_slots.size() > 0 && rd_slots[0].due <= cycle) begin
      rd_slot_t slot;
      slot = rd_slots.pop_front();
      valid[slot.phase] = 1'b1;
      if (!burst_valid || burst_used == burst_phases) begin
        burst_valid = next_burst(slot.cycle);
        burst_used  = 0;
        burst_phases = 4;
        if (burst_valid && burst.is_cal) begin
          burst_phases = long_burst() ? 8 : 4;
          start_dq_burst();
        end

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
          tb_dq_pkg::lanes_t lanes;
          lanes = burst.beats[2*burst_used+j] ^ ~burst_pass;
          word = lanes[15:0];
          dbi[(2*slot.phase+j)*2+:2] = lanes[17:16];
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
    dfi_rddata_dbi <= dbi;

    // Report a lane driven from both ends
    contention = 16'd0;
    driven = train_dq_oe;
    for (int r = 0; r < NUM_RANK; r++) begin
      contention = contention | (driven & dev_oe[r*16+:16]);
      driven = driven | dev_oe[r*16+:16];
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
    st.set_wdq_centre_sp(0, lane, centre);
    st.set_wdq_centre_sp(1, lane, centre);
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

  // DQ training API

  function automatic tb_dq_pkg::tb_dq_state dq(int rank);
    void'(dev(rank));
    return tb_dq_pkg::dq_get(CH, rank);
  endfunction

  function automatic void set_rdq_eye(int rank, int lane, int sp, int centre, int width,
                                      int vref_centre, int half_height);
    dq(rank).set_eye(tb_dq_pkg::GROUP_READ, sp & 1, lane, centre, width, vref_centre, half_height);
  endfunction

  function automatic void set_wdq_eye(int rank, int lane, int sp, int centre, int width,
                                      int vref_centre, int half_height);
    dq(rank).set_eye(tb_dq_pkg::GROUP_WRITE, sp & 1, lane, centre, width, vref_centre,
                     half_height);
  endfunction

  function automatic void set_rdq_island(int rank, int lane, int sp, int start, int length);
    dq(rank).set_island(tb_dq_pkg::GROUP_READ, sp & 1, lane, start, length);
  endfunction

  function automatic void set_wdq_island(int rank, int lane, int sp, int start, int length);
    dq(rank).set_island(tb_dq_pkg::GROUP_WRITE, sp & 1, lane, start, length);
  endfunction

  function automatic void set_rdq_shape(int rank, int lane, int sp, int shape, int band);
    dq(rank).set_shape(tb_dq_pkg::GROUP_READ, sp & 1, lane, shape, band);
  endfunction

  function automatic void set_wdq_shape(int rank, int lane, int sp, int shape, int band);
    dq(rank).set_shape(tb_dq_pkg::GROUP_WRITE, sp & 1, lane, shape, band);
  endfunction

  function automatic void set_rdq_closed(int rank, int lane, int sp);
    dq(rank).set_closed(tb_dq_pkg::GROUP_READ, sp & 1, lane);
  endfunction

  function automatic void set_wdq_closed(int rank, int lane, int sp);
    dq(rank).set_closed(tb_dq_pkg::GROUP_WRITE, sp & 1, lane);
  endfunction

  function automatic int true_rdq_centre(int rank, int lane);
    return dq(rank).true_centre_sp(tb_dq_pkg::GROUP_READ, get_sp(), lane);
  endfunction

  function automatic int true_rdq_centre_sp(int rank, int lane, int sp);
    return dq(rank).true_centre_sp(tb_dq_pkg::GROUP_READ, sp, lane);
  endfunction

  function automatic int true_wdq_centre(int rank, int lane);
    return dq(rank).true_centre_sp(tb_dq_pkg::GROUP_WRITE, get_sp(), lane);
  endfunction

  function automatic int true_wdq_centre_sp(int rank, int lane, int sp);
    return dq(rank).true_centre_sp(tb_dq_pkg::GROUP_WRITE, sp, lane);
  endfunction

  function automatic int true_hvref_row(int start, int step, int row_first, int row_last);
    return dq(0).true_row(tb_dq_pkg::GROUP_READ, get_sp(), start, step, row_first, row_last);
  endfunction

  function automatic int true_vref_dq_row(int rank, int start, int step, int row_first,
                                          int row_last);
    return dq(rank).true_row(tb_dq_pkg::GROUP_WRITE, get_sp(), start, step, row_first, row_last);
  endfunction

  function automatic bit rdq_pass(int rank, int lane, int code, int vref);
    return dq(rank).pass(tb_dq_pkg::GROUP_READ, get_sp(), lane, code, vref, 1'b0);
  endfunction

  function automatic bit wdq_pass(int rank, int lane, int code, int vref);
    return dq(rank).pass(tb_dq_pkg::GROUP_WRITE, get_sp(), lane, code, vref, 1'b0);
  endfunction

  function automatic real rdq_opening(int rank, int vref);
    return dq(rank).opening(tb_dq_pkg::GROUP_READ, get_sp(), vref);
  endfunction

  function automatic real wdq_opening(int rank, int vref);
    return dq(rank).opening(tb_dq_pkg::GROUP_WRITE, get_sp(), vref);
  endfunction

  // VREF(DQ) code in effect, from the FSP-OP copy
  function automatic int vref_dq(int rank);
    tb_dev_state st;
    st = dev(rank);
    return st.field(st.fsp_op(), F_VREF_DQ);
  endfunction

  function automatic int rdcal_bursts(int rank);
    return dq(rank).rdcal_count;
  endfunction

  function automatic int wfifo_bursts(int rank);
    return dq(rank).wfifo_count;
  endfunction

  function automatic int rfifo_bursts(int rank);
    return dq(rank).rfifo_count;
  endfunction

  function automatic int wfifo_ptr(int rank);
    return dq(rank).wr_ptr;
  endfunction

  function automatic int rfifo_ptr(int rank);
    return dq(rank).rd_ptr;
  endfunction

  // Refresh check of every rank of the channel
  function automatic void ref_arm(real owed);
    for (int r = 0; r < NUM_RANK; r++) begin
      dq(r).ref_arm(owed, dev(r).cycle);
    end
  endfunction

  function automatic void ref_disarm();
    for (int r = 0; r < NUM_RANK; r++) begin
      tb_dq_pkg::tb_dq_state state;
      state = dq(r);
      state.ref_armed = 1'b0;
    end
  endfunction

  // End the warm run at init complete, checking the owed count of every rank
  function automatic void ref_end();
    for (int r = 0; r < NUM_RANK; r++) begin
      dq(r).ref_end(dev(r).cycle);
    end
  endfunction

  // Check the guarantee's bound of REF_POSTPONE in every clock, off for a run with CBT
  function automatic void set_ref_limit_check(bit enable);
    for (int r = 0; r < NUM_RANK; r++) begin
      tb_dq_pkg::tb_dq_state state;
      state = dq(r);
      state.ref_limit_check = enable;
    end
  endfunction

  function automatic int ref_owed_count(int rank);
    return dq(rank).ref_guarantee_owed();
  endfunction

  function automatic int ref_owed_count_max(int rank);
    return dq(rank).ref_quarters_max / 4;
  endfunction

  function automatic int ref_count(int rank);
    return dq(rank).ref_count;
  endfunction

  // Longest interval between REFab since the arm, the open interval up to now included
  function automatic longint ref_max_gap(int rank);
    tb_dq_pkg::tb_dq_state state;
    longint open_gap;
    state = dq(rank);
    open_gap = state.ref_armed ? dev(rank).cycle - state.ref_last : 0;
    return open_gap > state.ref_max_gap ? open_gap : state.ref_max_gap;
  endfunction

  function automatic real ref_owed(int rank);
    return dq(rank).ref_owed;
  endfunction

  function automatic real ref_owed_max(int rank);
    return dq(rank).ref_owed_max;
  endfunction

endmodule
