// LPDDR4X device model

`timescale 1ns / 1ps

module tb_lpddr4 #(
    parameter integer CH   = 0,
    parameter integer RANK = 0
) (
    input  wire         clk,
    input  wire         reset_n,
    input  wire [ 23:0] ca,
    input  wire [  3:0] cs,
    input  wire [  3:0] cke,
    input  wire [167:0] ca_code,
    input  wire [  6:0] cs_code,
    input  wire [ 15:0] train_dq_oe,
    input  wire [ 15:0] train_dq,
    input  wire [  1:0] train_dqs,
    output reg  [ 15:0] dq_oe,
    output reg  [ 15:0] dq_out,
    input  wire [ 13:0] wdqs_code
);

  import tb_pkg::*;

  localparam longint NEVER = -(64'sd1 <<< 40);
  localparam integer CODE_SET_W = 42;
  localparam integer CMD_LOG_MAX = 256;

  // Command parts by their first cycle
  localparam int P_MPC = 0;
  localparam int P_PRE = 1;
  localparam int P_REF = 2;
  localparam int P_SRE = 3;
  localparam int P_WR1 = 4;
  localparam int P_SRX = 5;
  localparam int P_MWR1 = 6;
  localparam int P_RD1 = 7;
  localparam int P_CAS2 = 8;
  localparam int P_MRW1 = 9;
  localparam int P_MRW2 = 10;
  localparam int P_MRR1 = 11;
  localparam int P_ACT1 = 12;
  localparam int P_ACT2 = 13;
  localparam int P_RFU = 14;
  localparam int P_NONE = 15;

  tb_dev_state st;
  tb_dq_pkg::tb_dq_state dq;
  longint vref_dq_cycle;

  // Decoder
  bit want_second;
  int part;
  logic [5:0] part_ca1;
  longint part_t;
  bit part_mangled;
  int open_part;
  logic [5:0] open_ca1;
  logic [5:0] open_ca2;
  longint open_t;
  bit open_mangled;
  int row_open[8];

  // Event times in CK phases
  longint t_mrw;
  longint t_mrr;
  longint t_mpc;
  longint t_ref;
  longint t_zq_start;
  longint t_zq_latch;
  longint t_cbt_entry;
  longint t_cbt_exit;
  longint t_xp;
  longint t_cke_rise;
  longint t_cke_fall;
  longint t_reset_fall;
  longint t_reset_rise;
  longint t_init_cke;
  longint t_strobe;
  longint t_vref_change;
  longint t_pulse;
  int strobe_rule;
  bit seen_reset;
  bit want_init3;
  bit want_init5;
  bit cbt_cke_low;
  bit cke_prev;
  bit reset_cke_reported;
  bit reset_cs_reported;
  logic [13:0] vref_lanes_prev;

  // Clock switches seen and the restart of the last one
  int seen_switches;
  longint t_restart;

  // Feedback of CBT captures
  longint fb_due[$];
  logic [5:0] fb_value[$];
  logic [15:0] fb_oe;
  logic [15:0] fb_level;
  logic [5:0] last_capture;

  // Write leveling
  tb_wl_pkg::tb_wl_state wl;
  bit wl_on;
  longint wl_entry_cycle;
  longint wl_last_pulse[2];
  longint wl_fb_due[$];
  int wl_fb_byte[$];
  bit wl_fb_value[$];
  logic [15:0] wl_oe;
  logic [15:0] wl_out;

  function automatic string rule_name(int index);
    case (index)
      T_INIT1: return "T_INIT1";
      T_INIT3: return "T_INIT3";
      T_INIT5: return "T_INIT5";
      T_ZQCAL: return "T_ZQCAL";
      T_ZQLAT: return "T_ZQLAT";
      T_MRW: return "T_MRW";
      T_MRD: return "T_MRD";
      T_MRR: return "T_MRR";
      T_CACKEL: return "T_CACKEL";
      T_CAENT: return "T_CAENT";
      T_DSTRAIN: return "T_DSTRAIN";
      T_DHTRAIN: return "T_DHTRAIN";
      T_VREFCA_LONG: return "T_VREFCA_LONG";
      T_VREFCA_SHORT: return "T_VREFCA_SHORT";
      T_CACD: return "T_CACD";
      T_XCBT: return "T_XCBT";
      T_CAEXT: return "T_CAEXT";
      T_CKE: return "T_CKE";
      T_XP: return "T_XP";
      T_RFCAB: return "T_RFCAB";
      T_MPC: return "T_MPC";
      default: return $sformatf("timing %0d", index);
    endcase
  endfunction

  function automatic string part_name(int p);
    case (p)
      P_MPC:   return "MPC";
      P_PRE:   return "PRE";
      P_REF:   return "REF";
      P_SRE:   return "SRE";
      P_WR1:   return "WR-1";
      P_SRX:   return "SRX";
      P_MWR1:  return "MWR-1";
      P_RD1:   return "RD-1";
      P_CAS2:  return "CAS-2";
      P_MRW1:  return "MRW-1";
      P_MRW2:  return "MRW-2";
      P_MRR1:  return "MRR-1";
      P_ACT1:  return "ACT-1";
      P_ACT2:  return "ACT-2";
      default: return "RFU";
    endcase
  endfunction

  // Classify the first cycle of a command part
  function automatic int classify(logic [5:0] value);
    if (value[0]) begin
      return value[1] ? P_ACT2 : P_ACT1;
    end
    case (value[4:1])
      4'b0000: return P_MPC;
      4'b1000: return P_PRE;
      4'b0100: return P_REF;
      4'b1100: return P_SRE;
      4'b0010: return P_WR1;
      4'b1010: return P_SRX;
      4'b0110: return P_MWR1;
      4'b0001: return P_RD1;
      4'b1001: return P_CAS2;
      4'b0011: return P_MRW1;
      4'b1011: return P_MRW2;
      4'b0111: return P_MRR1;
      default: return P_RFU;
    endcase
  endfunction

  // Check a minimum gap in DFI clocks between two event times
  function automatic void gap(longint t, longint mark, int index, string what);
    longint need;
    if (mark == NEVER) begin
      return;
    end
    need = 4 * longint'(tbl_timing(st.sp, index));
    if (t - mark < need) begin
      st.violation(rule_name(index), $sformatf(
                   "%s %0d CK after the previous event, minimum %0d DFI clocks (%0d CK)",
                   what,
                   t - mark,
                   need / 4,
                   need
                   ));
    end
  endfunction

  // Check a minimum gap given by a block-wide entry, in clocks of the clock that runs now
  function automatic void gap_block(longint t, longint mark, int index, string rule, string what);
    longint need;
    if (mark == NEVER) begin
      return;
    end
    need = 4 * longint'(tbl_block(index));
    if (t - mark < need) begin
      st.violation(rule, $sformatf(
                   "%s %0d CK after the previous event, minimum %0d DFI clocks (%0d CK)",
                   what,
                   t - mark,
                   need / 4,
                   need
                   ));
    end
  endfunction

  // Check a clock switch at the first edge after the restart
  function automatic void clock_restart(longint t);
    if (st.in_reset) begin
      t_restart = t;
      return;
    end
    if (cke_prev) begin
      st.violation("CLK_SWITCH", $sformatf(
                   "clock switched to set point %0d while CKE is high", st.sp));
    end else begin
      gap_block(t, t_cke_fall, TBL_SW_CKEL, "T_SW_CKEL", "clock switch");
    end
    t_restart = t;
  endfunction

  function automatic void gap_strobe(longint t, string what);
    if (t_strobe != NEVER && t_strobe >= t_cke_fall) begin
      gap(t, t_strobe, strobe_rule, what);
    end
  endfunction

  function automatic string codes_text(int p);
    return $sformatf(
        "codes %0d %0d %0d %0d %0d %0d cs %0d",
        ca_code[p*CODE_SET_W+0*7+:7],
        ca_code[p*CODE_SET_W+1*7+:7],
        ca_code[p*CODE_SET_W+2*7+:7],
        ca_code[p*CODE_SET_W+3*7+:7],
        ca_code[p*CODE_SET_W+4*7+:7],
        ca_code[p*CODE_SET_W+5*7+:7],
        cs_code
    );
  endfunction

  // Capture CA of one phase through the eye
  function automatic logic [5:0] capture(int p, int vref);
    logic [5:0] value;
    for (int i = 0; i < CA_BITS; i++) begin
      if (st.eye_pass(st.sp, i, int'(ca_code[p*CODE_SET_W+i*7+:7]), vref, 1'b1)) begin
        value[i] = ca[p*6+i];
      end else begin
        value[i] = ~ca[p*6+i];
      end
    end
    return value;
  endfunction

  function automatic void eye_error(string detail);
    if (st.cmd_eye_check) begin
      st.violation("CMD_EYE", detail);
    end
  endfunction

  // Report a protocol error unless a capture error caused it
  function automatic void protocol(bit mangled, string detail);
    if (!mangled) begin
      st.violation("PROTOCOL", detail);
    end
  endfunction

  function automatic void feedback_stop();
    fb_due.delete();
    fb_value.delete();
    fb_oe = '0;
    fb_level = '0;
    last_capture = '0;
  endfunction

  function automatic void clear_marks();
    t_mrw = NEVER;
    t_mrr = NEVER;
    t_mpc = NEVER;
    t_ref = NEVER;
    t_zq_start = NEVER;
    t_zq_latch = NEVER;
    t_cbt_entry = NEVER;
    t_cbt_exit = NEVER;
    t_xp = NEVER;
    t_cke_rise = NEVER;
    t_cke_fall = NEVER;
    t_init_cke = NEVER;
    t_strobe = NEVER;
    t_pulse = NEVER;
    want_second = 1'b0;
    open_part = P_NONE;
  endfunction

  // Assert the reset state
  function automatic void check_reset_state(string when);
    assert (!st.cbt && st.vref_ca() == st.vref_default)
    else
      st.violation(
          "RESET", $sformatf(
          "%s: in CBT %0d, VREF(CA) %0d, default %0d", when, st.cbt, st.vref_ca(), st.vref_default
          ));
  endfunction

  function automatic void enter_reset(longint t);
    st.in_reset = 1'b1;
    st.reset_registers();
    st.cbt = 1'b0;
    st.cmd_log.delete();
    st.reads.delete();
    dq.fifo_reset();
    dq.ref_armed = 1'b0;
    feedback_stop();
    wl_stop();
    clear_marks();
    cbt_cke_low = 1'b0;
    t_reset_fall = t;
    seen_reset = 1'b1;
    want_init3 = 1'b0;
    want_init5 = 1'b0;
    reset_cke_reported = 1'b0;
    reset_cs_reported = 1'b0;
    check_reset_state("reset entry");
  endfunction

  function automatic void leave_reset(longint t);
    st.in_reset = 1'b0;
    gap(t, t_reset_fall, T_INIT1, "RESET_n high");
    t_reset_rise = t;
    want_init3   = 1'b1;
    check_reset_state("reset release");
  endfunction

  function automatic void cke_rise(longint t);
    gap(t, t_cke_fall, T_CKE, "CKE high");
    gap_block(t, t_restart, TBL_SW_CKEH, "T_SW_CKEH", "CKE high");
    if (want_init3) begin
      gap(t, t_reset_rise, T_INIT3, "CKE high");
      want_init3 = 1'b0;
      want_init5 = 1'b1;
      t_init_cke = t;
    end
    if (st.cbt) begin
      gap_strobe(t, "CKE high");
      feedback_stop();
    end else begin
      t_xp = t;
    end
    t_cke_rise = t;
  endfunction

  function automatic void cke_fall(longint t);
    gap(t, t_cke_rise, T_CKE, "CKE low");
    if (st.cbt) begin
      gap(t, t_cbt_entry, T_CACKEL, "CKE low");
      cbt_cke_low = 1'b1;
    end
    t_cke_fall  = t;
    want_second = 1'b0;
    open_part   = P_NONE;
  endfunction

  function automatic void check_mode_lane(string what);
    int lane;
    lane = tbl_lane_cbt_mode();
    if (!(train_dq_oe[lane] && train_dq[lane])) begin
      st.violation("CBT_MODE_LANE", $sformatf("DQ%0d is not held high at a %s", lane, what));
    end
  endfunction

  // Capture one CS pulse in CBT
  function automatic void cbt_pulse(int p, longint t);
    cbt_trial_t trial;
    logic [5:0] value;
    int vref;
    gap(t, t_cke_fall, T_CAENT, "CS pulse");
    gap_block(t, t_restart, TBL_SW_CKEH, "T_SW_CKEH", "CS pulse");
    gap_strobe(t, "CS pulse");
    gap(t, t_pulse, T_CACD, "CS pulse");
    check_mode_lane("CS pulse");
    t_pulse = t;
    vref = st.vref_at(t);
    trial.ch = CH;
    trial.rank = RANK;
    for (int i = 0; i < CA_BITS; i++) begin
      trial.codes[i] = int'(ca_code[p*CODE_SET_W+i*7+:7]);
    end
    trial.cs_code = int'(cs_code);
    trial.pattern = int'(ca[p*6+:6]);
    trial.vref = vref;
    trial.cycle = st.cycle;

    // Record a missed pulse with the feedback that stays on the lanes. A miss is a normal
    // outcome of CS training, so it is no violation.
    if (!st.eye_pass(st.sp, EYE_CS, int'(cs_code), vref, 1'b1)) begin
      trial.cs_pass   = 1'b0;
      trial.pass_mask = 0;
      trial.captured  = int'(last_capture);
      cbt_trials.push_back(trial);
      return;
    end
    value = capture(p, vref);
    trial.cs_pass = 1'b1;
    trial.pass_mask = int'(6'(~(value ^ ca[p*6+:6])));
    trial.captured = int'(value);
    cbt_trials.push_back(trial);
    last_capture = value;
    fb_due.push_back(st.cycle + longint'(tbl_timing(st.sp, T_ADR)) - 1);
    fb_value.push_back(value);
  endfunction

  // Latch VREF(CA) from the lanes at a strobe
  function automatic void strobe(longint t);
    logic [6:0] value;
    logic [6:0] driven;
    int previous;
    for (int i = 0; i < 7; i++) begin
      value[i]  = train_dq[tbl_lane_vref(i)];
      driven[i] = train_dq_oe[tbl_lane_vref(i)];
    end
    gap(t, t_cke_fall, T_CAENT, "VREF(CA) strobe");
    gap_block(t, t_restart, TBL_SW_CKEH, "T_SW_CKEH", "VREF(CA) strobe");
    gap(t, t_vref_change, T_DSTRAIN, "VREF(CA) strobe");
    check_mode_lane("VREF(CA) strobe");
    if (driven != 7'h7F) begin
      st.violation("VREF_CA", $sformatf("VREF(CA) lanes driven 0x%02h at the strobe", driven));
    end
    previous = st.vref_at(t);
    if (int'(value) - previous <= 1 && previous - int'(value) <= 1) begin
      strobe_rule = T_VREFCA_SHORT;
    end else begin
      strobe_rule = T_VREFCA_LONG;
    end
    st.vref_pending = 1'b1;
    st.vref_pending_code = int'(value);
    st.vref_effect_t = t + 4 * longint'(tbl_timing(st.sp, strobe_rule));
    t_strobe = t;
  endfunction

  // Track the VREF(CA) lanes for the setup and hold rules
  function automatic void watch_vref_lanes(longint t);
    logic [13:0] lanes;
    for (int i = 0; i < 7; i++) begin
      lanes[i]   = train_dq[tbl_lane_vref(i)] & train_dq_oe[tbl_lane_vref(i)];
      lanes[7+i] = train_dq_oe[tbl_lane_vref(i)];
    end
    if (lanes != vref_lanes_prev) begin
      if (st.cbt && cbt_cke_low && t_strobe != NEVER && t_strobe >= t_cke_fall) begin
        gap(t, t_strobe, T_DHTRAIN, "VREF(CA) change");
      end
      t_vref_change = t;
    end
    vref_lanes_prev = lanes;
  endfunction

  function automatic tb_read_t make_read(bit is_mrr, int value, int bank, int row, int col,
                                        longint t, bit is_cal, bit is_fifo);
    tb_read_t entry;
    entry.rank = RANK;
    entry.cycle = st.cycle;
    entry.t = t;
    entry.is_mrr = is_mrr;
    entry.is_cal = is_cal;
    entry.is_fifo = is_fifo;
    entry.value = value;
    entry.bank = bank;
    entry.row = row;
    entry.col = col;
    for (int b = 0; b < 16; b++) begin
      entry.beats[b] = '0;
    end
    return entry;
  endfunction

  function automatic void push_read(bit is_mrr, int value, int bank, int row, int col, longint t);
    st.reads.push_back(make_read(is_mrr, value, bank, row, col, t, 1'b0, 1'b0));
  endfunction

  // Queue a read DQ calibration burst: MR32 and MR40 with the MR15 and MR20 inversion
  function automatic void push_calibration(longint t);
    tb_read_t entry;
    int pattern;
    int invert;
    pattern = st.mr_read(tbl_field_ma(F_RDQ_PAT0)) | (st.mr_read(tbl_field_ma(F_RDQ_PAT1)) << 8);
    invert = st.mr_read(tbl_field_ma(F_RDQ_INV0)) | (st.mr_read(tbl_field_ma(F_RDQ_INV1)) << 8);
    entry = make_read(1'b0, pattern, invert, 0, 0, t, 1'b1, 1'b0);
    for (int b = 0; b < 16; b++) begin
      entry.beats[b] = tb_dq_pkg::cal_beat(pattern, invert, b, dq.dbi_invert);
    end
    st.reads.push_back(entry);
    dq.rdcal_count++;
  endfunction

  // Queue a read-FIFO burst of the entry at the read pointer
  function automatic void push_fifo_read(longint t);
    tb_dq_pkg::fifo_entry_t fifo_entry;
    tb_read_t entry;
    fifo_entry = dq.fifo_read();
    entry = make_read(1'b0, 0, 0, 0, 0, t, 1'b1, 1'b1);
    for (int b = 0; b < 16; b++) begin
      entry.beats[b] = fifo_entry.data[b];
    end
    st.reads.push_back(entry);
  endfunction

  // Expect the data of a write-FIFO burst T_WRLAT clocks after the command
  function automatic void push_fifo_write();
    int latency;
    latency = tbl_timing(st.sp, tb_dq_pkg::T_WRLAT);
    if (latency < 1) begin
      latency = 1;
    end
    if (st.cycle - vref_dq_cycle < longint'(tbl_timing(st.sp, T_VREFCA_LONG))) begin
      st.violation("T_VREF_DQ", $sformatf(
                   "write-FIFO burst %0d clocks after the MRW of VREF(DQ), minimum %0d",
                   st.cycle - vref_dq_cycle,
                   tbl_timing(st.sp, T_VREFCA_LONG)
                   ));
    end
    dq.wr_due.push_back(st.cycle + longint'(latency));
    dq.wr_issue.push_back(st.cycle);
    dq.wfifo_count++;
  endfunction

  // Start a DQS oscillator run, timed by F_OSC_RUNTIME in units of 16 CK, or open-ended at zero
  function automatic void osc_start(longint t);
    int runtime;
    st.osc_update(t);
    runtime = st.field(st.fsp_wr(), F_OSC_RUNTIME);
    st.osc_running = 1'b1;
    st.osc_start_t = t;
    st.osc_end_t = (runtime == 0) ? -1 : t + 16 * longint'(runtime);
    st.osc_runs++;
    trk_event(CH, RANK, EV_OSC_START, 0, st.cycle);
  endfunction

  // Stop an open-ended run and latch its count, a stop of a timed run latches it early
  function automatic void osc_stop(longint t);
    st.osc_update(t);
    if (st.osc_running) begin
      st.osc_latch($realtime);
    end
  endfunction

  // Flag a count read while a run is still going, which returns the previous count
  function automatic void osc_read(int ma, longint t);
    st.osc_update(t);
    st.osc_reads++;
    if (st.osc_running) begin
      if (st.osc_end_t < 0) begin
        st.violation("OSC", $sformatf("MR%0d read while an open-ended oscillator run is going", ma
                     ));
      end else begin
        st.violation("OSC", $sformatf(
                     "MR%0d read %0d CK after the oscillator start, %0d CK before the run ends",
                     ma,
                     t - st.osc_start_t,
                     st.osc_end_t - t
                     ));
      end
    end
  endfunction

  // Check the gaps before a command
  function automatic void command_timing(int p, longint t, bit zq_latch);
    bit is_mrw;
    is_mrw = p == P_MRW1;
    gap(t, t_mrw, is_mrw ? T_MRW : T_MRD, part_name(p));
    gap(t, t_mrr, T_MRR, part_name(p));
    gap(t, t_mpc, T_MPC, part_name(p));
    gap(t, t_ref, T_RFCAB, part_name(p));
    gap(t, t_zq_latch, T_ZQLAT, part_name(p));
    gap(t, t_cbt_exit, T_CAEXT, part_name(p));
    gap(t, t_xp, T_XP, part_name(p));
    if (want_init5) begin
      gap(t, t_init_cke, T_INIT5, part_name(p));
    end
    if (st.cbt && is_mrw && cbt_cke_low) begin
      gap(t, t_cke_rise, T_XCBT, "MRW in CBT");
    end
    if (zq_latch) begin
      if (t_zq_start == NEVER) begin
        st.violation("T_ZQCAL", "ZQ latch without a ZQ start");
      end else begin
        gap(t, t_zq_start, T_ZQCAL, "ZQ latch");
      end
    end
  endfunction

  // Carry out a whole command
  function automatic void finish_command(int p, logic [5:0] a1, logic [5:0] a2, logic [5:0] b1,
                                         logic [5:0] b2, longint t, bit mangled);
    int op;
    int ma;
    bit cbt_field;
    bit nop;
    bit zq_latch;
    op = 0;
    nop = 1'b0;
    zq_latch = 1'b0;
    if (p == P_MPC) begin
      op = int'({a1[5], a2});
      nop = op == 0;
      zq_latch = op == tbl_mpc(MPC_ZQ_LATCH);
    end
    if (nop) begin
      return;
    end
    if (!mangled) begin
      if (st.cbt && p != P_MRW1) begin
        st.violation("CBT", $sformatf("%s while in CBT", part_name(p)));
      end
      if (wl_on && p != P_MRW1) begin
        st.violation("WRLEV", $sformatf("%s while in write leveling", part_name(p)));
      end
      command_timing(p, t, zq_latch);

      // Latencies and VREFs come from the FSP-OP copy, so it must belong to the clock
      if (st.fsp_op() != st.sp && !(p == P_MRW1 && int'(a2) == tbl_field_ma(F_FSP_OP))) begin
        st.violation(
            "FSP", $sformatf(
            "%s with FSP-OP %0d at the set point %0d clock", part_name(p), st.fsp_op(), st.sp));
      end
    end
    want_init5 = 1'b0;

    // Log the first commands after reset
    if (st.cmd_log.size() < CMD_LOG_MAX) begin
      if (p == P_MRW1) st.cmd_log.push_back((1 << 16) | (int'(a2) << 8) | int'({a1[5], b1[5], b2}));
      else if (p == P_MPC) st.cmd_log.push_back((2 << 16) | op);
      else st.cmd_log.push_back((3 << 16) | p);
    end
    case (p)
      P_MRW1: begin
        ma = int'(a2);
        op = int'({a1[5], b1[5], b2});
        st.mr_write(ma, op);
        if (ma == tbl_field_ma(F_VREF_DQ)) begin
          vref_dq_cycle = st.cycle;
        end
        wl_mode_update(t);
        cbt_field = st.field(0, F_CBT) != 0;

        // Flag an MRW in CBT other than the one that clears the CBT field
        if (st.cbt && cbt_field && !mangled) begin
          st.violation("CBT", $sformatf("MRW MR%0d 0x%02h in CBT leaves F_CBT set", ma, 8'(op)));
        end
        if (!st.cbt && cbt_field) begin
          st.cbt = 1'b1;
          t_cbt_entry = t;
          cbt_cke_low = 1'b0;
          t_strobe = NEVER;
          t_pulse = NEVER;
        end else if (st.cbt && !cbt_field) begin
          st.cbt = 1'b0;
          t_cbt_exit = t;
          cbt_cke_low = 1'b0;
          feedback_stop();
        end
        t_mrw = t;
      end
      P_MRR1: begin
        ma = int'(a2);
        if (ma == tbl_field_ma(F_OSC_LSB) || ma == tbl_field_ma(F_OSC_MSB)) begin
          osc_read(ma, t);
        end
        push_read(1'b1, st.mr_read(ma), 0, 0, 0, t);
        if (ma == tbl_field_ma(F_OSC_LSB)) begin
          trk_event(CH, RANK, EV_OSC_LSB, st.mr_read(ma), st.cycle);
        end else if (ma == tbl_field_ma(F_OSC_MSB)) begin
          trk_event(CH, RANK, EV_OSC_MSB, st.mr_read(ma), st.cycle);
        end else if (ma == tbl_field_ma(F_REF_RATE)) begin
          trk_event(CH, RANK, EV_MR4, st.mr_read(ma), st.cycle);
        end
        t_mrr = t;
      end
      P_MPC: begin
        if (op == tbl_mpc(MPC_ZQ_START)) begin
          t_zq_start = t;
        end
        if (op == tbl_mpc(MPC_OSC_START)) begin
          osc_start(t);
        end
        if (op == tbl_mpc(MPC_OSC_STOP)) begin
          osc_stop(t);
        end
        if (op == tbl_mpc(MPC_RD_DQCAL)) begin
          push_calibration(t);
        end else if (op == tbl_mpc(MPC_RD_FIFO)) begin
          push_fifo_read(t);
        end else if (op == tbl_mpc(MPC_WR_FIFO)) begin
          push_fifo_write();
        end
        if (zq_latch) begin
          t_zq_latch = t;
        end

        // An MPC that returns a read burst is timed like an MRR
        if (op == tbl_mpc(MPC_RD_DQCAL) || op == tbl_mpc(MPC_RD_FIFO)) begin
          t_mrr = t;
        end else begin
          t_mpc = t;
        end
      end
      P_REF: begin
        if (a1[5]) begin
          t_ref = t;
          dq.ref_command(st.cycle);
        end
      end
      P_ACT1: begin
        row_open[a2[2:0]] = int'({a1[5:2], a2[4], a2[5], b1[5:2], b2});
      end
      P_RD1: begin
        push_read(1'b0, 0, int'(a2[2:0]), row_open[a2[2:0]], int'({a2[4], b1[5], b2, 2'b00}), t);
      end
      default: begin
      end
    endcase
  endfunction

  // Stop the leveling feedback and forget the samples in flight
  function automatic void wl_stop();
    wl_on = 1'b0;
    wl.leveling = 1'b0;
    wl_fb_due.delete();
    wl_fb_byte.delete();
    wl_fb_value.delete();
    wl_oe  = '0;
    wl_out = '0;
  endfunction

  // Enter or leave write leveling after an MRW issued at a time, by the FSP_WR copy of the field
  function automatic void wl_mode_update(longint t);
    bit field_set;
    field_set = st.field(st.fsp_wr(), F_WRLEV) != 0;
    if (field_set && !wl_on) begin
      tb_wl_pkg::wl_sample_t mark;
      wl_on = 1'b1;
      wl.leveling = 1'b1;
      wl_entry_cycle = t / 4;
      wl.wl_entries++;
      mark.ch = CH;
      mark.rank = RANK;
      mark.y = -1;
      mark.code = -1;
      mark.level = 0;
      mark.cycle = t / 4;
      if (tb_wl_pkg::record) begin
        tb_wl_pkg::wl_samples.push_back(mark);
      end
      wl_last_pulse[0] = NEVER;
      wl_last_pulse[1] = NEVER;
      if (st.cbt) begin
        st.violation("WRLEV", "write leveling entered while in CBT");
      end
    end else if (!field_set && wl_on) begin
      wl_stop();
    end
  endfunction

  // Sample CK with the DQS rising edges of one byte and queue the level for its feedback lane
  function automatic void wl_pulse(int y);
    tb_wl_pkg::wl_sample_t sample;
    int code;
    int delay;
    code = int'(wdqs_code[y*7+:7]);
    if (st.cycle - wl_entry_cycle < longint'(tbl[tb_wl_pkg::TBL_WL_ENTRY])) begin
      st.violation("WRLEV_ENTRY", $sformatf(
                   "DQS%0d pulse %0d clocks after the leveling MRW, minimum %0d",
                   y,
                   st.cycle - wl_entry_cycle,
                   tbl[tb_wl_pkg::TBL_WL_ENTRY]
                   ));
    end
    sample.ch = CH;
    sample.rank = RANK;
    sample.y = y;
    sample.code = code;
    sample.level = wl.muted() ? 0 : int'(wl.wl_level(st.sp, y, code));
    sample.cycle = st.cycle;
    if (tb_wl_pkg::record) begin
      tb_wl_pkg::wl_samples.push_back(sample);
    end
    wl.wl_pulses++;
    delay = int'(tbl[tb_wl_pkg::TBL_WL_FB_DELAY]);
    if (delay == 0) begin
      delay = 1;
    end
    if (wl_last_pulse[y] != NEVER && st.cycle <= wl_last_pulse[y] + longint'(delay)) begin
      st.violation("T_WLO", $sformatf(
                   "DQS%0d pulse %0d clocks after the previous one, before its level was taken",
                   y,
                   st.cycle - wl_last_pulse[y]
                   ));
    end
    wl_last_pulse[y] = st.cycle;
    wl_fb_due.push_back(st.cycle + longint'(delay) - 1);
    wl_fb_byte.push_back(y);
    wl_fb_value.push_back(sample.level != 0);
  endfunction

  // Join command parts into commands
  function automatic void complete_part(int p, logic [5:0] c1, logic [5:0] c2, longint t,
                                        bit mangled);
    int expected;
    if (open_part != P_NONE) begin
      if (open_part == P_MRW1) begin
        expected = P_MRW2;
      end else if (open_part == P_ACT1) begin
        expected = P_ACT2;
      end else begin
        expected = P_CAS2;
      end
      if (p == expected) begin
        finish_command(open_part, open_ca1, open_ca2, c1, c2, open_t, open_mangled | mangled);
        open_part = P_NONE;
        return;
      end
      protocol(open_mangled | mangled, $sformatf(
               "%s is followed by %s instead of %s",
               part_name(
                   open_part
               ),
               part_name(
                   p
               ),
               part_name(
                   expected
               )
               ));
      open_part = P_NONE;
    end
    case (p)
      P_MRW2, P_CAS2, P_ACT2: begin
        protocol(mangled, $sformatf("%s without a first part", part_name(p)));
      end
      P_RFU: begin
        protocol(mangled, $sformatf("undecodable command, CA 0x%02h", c1));
      end
      P_MRW1, P_MRR1, P_RD1, P_WR1, P_MWR1, P_ACT1: begin
        open_part = p;
        open_ca1 = c1;
        open_ca2 = c2;
        open_t = t;
        open_mangled = mangled;
      end
      default: begin
        finish_command(p, c1, c2, 6'd0, 6'd0, t, mangled);
      end
    endcase
  endfunction

  // Take one CK phase
  function automatic void step_phase(int p, longint t);
    logic [5:0] value;
    int vref;
    if (cke[p] && !cke_prev) begin
      cke_rise(t);
    end else if (!cke[p] && cke_prev) begin
      cke_fall(t);
    end
    cke_prev = cke[p];
    st.cke   = cke[p];
    if (!cs[p] && !want_second) begin
      return;
    end

    // Take pulses and stray CS while CKE is low
    if (!cke[p]) begin
      if (st.cbt) begin
        cbt_pulse(p, t);
      end else begin
        st.violation("CKE", $sformatf("CS high in phase %0d while CKE is low outside CBT", p));
      end
      return;
    end
    vref = st.vref_at(t);

    // Take the second cycle of a part
    if (want_second) begin
      if (cs[p]) begin
        st.violation("PROTOCOL", $sformatf("CS high in the second cycle of %s", part_name(part)));
      end
      value = capture(p, vref);
      if (value != ca[p*6+:6]) begin
        eye_error($sformatf(
                  "second cycle of %s captured 0x%02h, bus 0x%02h, phase %0d, %s, VREF(CA) %0d",
                  part_name(
                      part
                  ),
                  value,
                  ca[p*6+:6],
                  p,
                  codes_text(
                      p
                  ),
                  vref
                  ));
      end
      want_second = 1'b0;
      complete_part(part, part_ca1, value, part_t, part_mangled | (value != ca[p*6+:6]));
      return;
    end

    // Take the first cycle of a part
    if (!st.eye_pass(st.sp, EYE_CS, int'(cs_code), vref, 1'b1)) begin
      eye_error(
          $sformatf(
          "CS missed, phase %0d, CA 0x%02h, %s, VREF(CA) %0d", p, ca[p*6+:6], codes_text(p), vref));
      return;
    end
    value = capture(p, vref);
    if (value != ca[p*6+:6]) begin
      eye_error($sformatf(
                "command captured 0x%02h, bus 0x%02h, phase %0d, %s, VREF(CA) %0d",
                value,
                ca[p*6+:6],
                p,
                codes_text(
                    p
                ),
                vref
                ));
    end
    part = classify(value);
    part_ca1 = value;
    part_t = t;
    part_mangled = value != ca[p*6+:6];
    want_second = 1'b1;
  endfunction

  initial begin
    st = dev_get(CH, RANK);
    dq = tb_dq_pkg::dq_get(CH, RANK);
    vref_dq_cycle = NEVER;
    clear_marks();
    t_reset_fall = NEVER;
    t_reset_rise = NEVER;
    t_vref_change = NEVER;
    strobe_rule = T_VREFCA_LONG;
    seen_reset = 1'b0;
    want_init3 = 1'b0;
    want_init5 = 1'b0;
    cbt_cke_low = 1'b0;
    cke_prev = 1'b0;
    vref_lanes_prev = '0;
    seen_switches = 0;
    t_restart = NEVER;
    foreach (row_open[i]) begin
      row_open[i] = 0;
    end
    feedback_stop();
    wl = tb_wl_pkg::wl_get(CH, RANK);
    wl_stop();
    wl_entry_cycle = 0;
    wl_last_pulse[0] = NEVER;
    wl_last_pulse[1] = NEVER;
    dq_oe  = '0;
    dq_out = '0;
    if ((tbl[tb_wl_pkg::TBL_WL_FB_LANE] | tbl[tb_wl_pkg::TBL_WL_FB_LANE+1]) > 15) begin
      st.violation("TABLE", "a leveling feedback lane entry is not a DQ lane of 0 to 15");
    end
    if (tbl_timing(0, T_ADR) == 0 || tbl_timing(1, T_ADR) == 0) begin
      st.violation("TABLE", "T_ADR is zero, feedback needs at least one clock");
    end
    for (int i = 0; i < 7; i++) begin
      if ((tbl[TBL_LANE_VREF+i] | tbl[TBL_LANE_CAFB+(i%6)]) > 15) begin
        st.violation("TABLE", "a CBT lane entry is not a DQ lane of 0 to 15");
      end
    end
  end

  // Take one DFI clock
  always @(posedge clk) begin : clock_step
    longint t0;
    st.cycle = st.cycle + 1;
    t0 = 4 * st.cycle;
    if (clk_switches != seen_switches) begin
      clock_restart(t0);
      seen_switches = clk_switches;
    end
    if (reset_n !== 1'b1) begin
      if (!st.in_reset) begin
        enter_reset(t0);
      end
      if (cke != 4'd0 && !reset_cke_reported) begin
        st.violation("RESET", "CKE high while RESET_n is low");
        reset_cke_reported = 1'b1;
      end
      if (cs != 4'd0) begin
        st.reset_cs_clocks++;
      end
      if (cs != 4'd0 && !st.reset_cs_ok && !reset_cs_reported) begin
        st.violation("RESET", "CS high while RESET_n is low");
        reset_cs_reported = 1'b1;
      end
      cke_prev = cke[3];
      st.cke   = cke[3];
      dq.ref_clear();
    end else begin
      if (st.in_reset) begin
        leave_reset(t0);
      end
      st.osc_update(t0);
      dq.ref_clock(st.sp, st.ref_rate, st.cycle);
      watch_vref_lanes(t0);
      if (train_dqs[tbl_vref_strobe_byte()] && st.cbt && !cke[0]) begin
        strobe(t0);
      end
      for (int p = 0; p < 4; p++) begin
        step_phase(p, t0 + longint'(p));
      end
      if (wl_on) begin
        for (int y = 0; y < BYTES; y++) begin
          if (train_dqs[y]) begin
            wl_pulse(y);
          end
        end
      end
    end

    // Drive feedback that is due
    while (fb_due.size() > 0 && fb_due[0] <= st.cycle) begin
      logic [5:0] value;
      value = fb_value.pop_front();
      void'(fb_due.pop_front());
      for (int i = 0; i < CA_BITS; i++) begin
        fb_oe[tbl_lane_cafb(i)] = 1'b1;
        fb_level[tbl_lane_cafb(i)] = value[i];
      end
    end

    // Drive leveling feedback that is due, holding each byte's last level
    while (wl_fb_due.size() > 0 && wl_fb_due[0] <= st.cycle) begin
      int lane;
      lane = tb_wl_pkg::tbl_lane_wlfb(wl_fb_byte.pop_front());
      void'(wl_fb_due.pop_front());
      wl_oe[lane]  = !wl.muted();
      wl_out[lane] = wl_fb_value.pop_front();
    end
    dq_oe  <= fb_oe | wl_oe;
    dq_out <= (fb_level & fb_oe) | (wl_out & wl_oe);
  end

endmodule
