// DQ training model test

`timescale 1ns / 1ps

module tb_dq_model_test #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  import tb_pkg::*;
  import tb_dq_pkg::*;
  localparam int WATCHDOG_NS = 2000000;
  localparam int CODE = 64;
  localparam int PAT0 = 'h5A;
  localparam int PAT1 = 'h3C;
  localparam int INV0 = 'h55;
  localparam int INV1 = 'h0F;

  reg rst_n;
  reg sp_req;
  wire clk;
  wire sp_cur;
  reg reset_n;
  reg [23:0] ca;
  reg [4*NUM_RANK-1:0] cs;
  reg [4*NUM_RANK-1:0] cke;
  reg [127:0] wrdata;
  reg [15:0] wrdata_mask;
  reg [3:0] wrdata_en;
  reg [3:0] rddata_en;
  reg [NUM_RANK*126-1:0] rdq_code;
  reg [NUM_RANK*126-1:0] wdq_code;
  reg [6:0] hvref_code;
  wire [127:0] rddata;
  wire [15:0] rddata_dbi;
  wire [3:0] rddata_valid;
  wire [15:0] dq_sample;
  wire [1:0] gate_dqs;
  wire [NUM_RANK*2-1:0] trk_dqs;
  wire trk_valid;
  integer errors;
  lanes_t returned[$];

  tb_clkunit dut (
      .rst_n (rst_n),
      .sp_req(sp_req),
      .clk   (clk),
      .sp_cur(sp_cur)
  );

  tb_phy #(
      .NUM_RANK(NUM_RANK),
      .CH      (0)
  ) u_phy (
      .clk             (clk),
      .dfi_address     (ca),
      .dfi_cs          (cs),
      .dfi_cke         (cke),
      .dfi_reset_n     (reset_n),
      .dfi_wrdata      (wrdata),
      .dfi_wrdata_mask (wrdata_mask),
      .dfi_wrdata_en   (wrdata_en),
      .dfi_rddata_en   (rddata_en),
      .dfi_rddata      (rddata),
      .dfi_rddata_dbi  (rddata_dbi),
      .dfi_rddata_valid(rddata_valid),
      .ca_code         ({(NUM_RANK * 6) {7'(CODE)}}),
      .cs_code         ({NUM_RANK{7'(CODE)}}),
      .wdqs_code       ({(NUM_RANK * 2) {7'(CODE)}}),
      .gate_code       ({(NUM_RANK * 2) {7'(CODE)}}),
      .gate_coarse     ({(NUM_RANK * 2) {4'd0}}),
      .trk_code        ({(NUM_RANK * 2) {7'(CODE)}}),
      .rdq_code        (rdq_code),
      .wdq_code        (wdq_code),
      .hvref_code      (hvref_code),
      .train_dq_oe     (16'h0),
      .train_dq        (16'h0),
      .train_dqs       (2'b00),
      .dq_sample       (dq_sample),
      .gate_dqs        (gate_dqs),
      .trk_dqs         (trk_dqs),
      .trk_valid       (trk_valid)
  );

  function automatic void fail(string what);
    errors++;
    $display("ERROR tb_dq_model_test: %s at %0t", what, $time);
  endfunction

  function automatic void check_eq(string what, longint seen, longint expected);
    if (seen != expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endfunction

  function automatic int hits(int rank, string rule);
    tb_dev_state st;
    st = dev_get(0, rank);
    return st.rule_hits.exists(rule) ? st.rule_hits[rule] : 0;
  endfunction

  function automatic int phy_hits(string rule);
    return u_phy.phy_rule_hits.exists(rule) ? u_phy.phy_rule_hits[rule] : 0;
  endfunction

  // Collect every returned beat, DQ and DBI
  always @(posedge clk) begin : collect
    for (int p = 0; p < 4; p++) begin
      if (rddata_valid[p]) begin
        for (int j = 0; j < 2; j++) begin
          lanes_t beat;
          beat[15:0] = rddata[(2*p+j)*16+:16];
          beat[17:16] = rddata_dbi[(2*p+j)*2+:2];
          returned.push_back(beat);
        end
      end
    end
  end

  task automatic idle(int clocks);
    repeat (clocks) begin
      @(negedge clk);
      cs = '0;
      ca = '0;
      rddata_en = '0;
    end
  endtask

  // Raise CS of one rank in the listed phases
  function automatic logic [4*NUM_RANK-1:0] cs_of(int rank, logic [3:0] phases);
    logic [4*NUM_RANK-1:0] value;
    value = '0;
    for (int p = 0; p < 4; p++) begin
      value[p*NUM_RANK+rank] = phases[p];
    end
    return value;
  endfunction

  task automatic mrw(int rank, int ma, int op);
    @(negedge clk);
    cs = cs_of(rank, 4'b0101);
    ca[0+:6] = {op[7], 5'b00110};
    ca[6+:6] = 6'(ma);
    ca[12+:6] = {op[6], 5'b10110};
    ca[18+:6] = 6'(op);
    idle(12);
  endtask

  // Send an MPC, with the read enables of a BL16 burst when it reads
  task automatic mpc(int rank, int op, bit read_burst);
    @(negedge clk);
    cs = cs_of(rank, 4'b0001);
    ca = '0;
    ca[0+:6] = {op[6], 5'b00000};
    ca[6+:6] = 6'(op);
    rddata_en = read_burst ? 4'hF : 4'h0;
    @(negedge clk);
    cs = '0;
    ca = '0;
  endtask

  task automatic refab(int rank);
    @(negedge clk);
    cs = cs_of(rank, 4'b0001);
    ca = '0;
    ca[0+:6] = 6'b101000;
    @(negedge clk);
    cs = '0;
    ca = '0;
  endtask

  // Send a read DQ calibration or read-FIFO burst and take its 16 beats
  task automatic read_burst(int rank, int op, output lanes_t beats[16]);
    returned.delete();
    mpc(rank, op, 1'b1);
    idle(tbl_timing(0, T_RDLAT) + 8);
    check_eq("beats returned", returned.size(), 16);
    for (int b = 0; b < 16; b++) begin
      beats[b] = (b < returned.size()) ? returned[b] : '0;
    end
  endtask

  // Send a write-FIFO burst with its data at T_WRLAT, or a clock late
  task automatic write_burst(int rank, lanes_t beats[16], int late);
    int latency;
    latency = tbl_timing(0, T_WRLAT);
    latency = latency < 1 ? 1 : latency;
    mpc(rank, tbl_mpc(MPC_WR_FIFO), 1'b0);
    repeat (latency - 1 + late) @(negedge clk);
    for (int c = 0; c < 2; c++) begin
      wrdata_en = 4'hF;
      for (int b = 0; b < 8; b++) begin
        wrdata[b*16+:16] = beats[c*8+b][15:0];
        wrdata_mask[b*2+:2] = beats[c*8+b][17:16];
      end
      @(negedge clk);
    end
    wrdata_en = 4'h0;
    wrdata = '0;
    wrdata_mask = '0;
    idle(12);
  endtask

  // Calibration beat as the interface specification gives it
  function automatic lanes_t cal_expected(int b);
    lanes_t beat;
    int bit_value;
    bit_value = b < 8 ? (PAT0 >> b) & 1 : (PAT1 >> (b - 8)) & 1;
    for (int d = 0; d < 16; d++) begin
      beat[d] = bit_value[0] ^ (d < 8 ? INV0[d] : INV1[d-8]);
    end
    beat[16] = bit_value[0];
    beat[17] = bit_value[0];
    return beat;
  endfunction

  function automatic void set_codes(int rank, int read_code, int write_code);
    for (int l = 0; l < LANES; l++) begin
      rdq_code[(rank*LANES+l)*7+:7] = 7'(read_code);
      wdq_code[(rank*LANES+l)*7+:7] = 7'(write_code);
    end
  endfunction

  // Open every read and write eye of a rank around the codes in use
  function automatic void open_eyes(int rank);
    tb_dq_state dq;
    dq = dq_get(0, rank);
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < NUM_SP; s++) begin
        dq.set_eye(GROUP_READ, s, l, CODE, 40, int'(hvref_code), 50);
        dq.set_eye(GROUP_WRITE, s, l, CODE, 40, u_phy.vref_dq(rank), 50);
        dq.set_island(GROUP_READ, s, l, 0, 0);
        dq.set_island(GROUP_WRITE, s, l, 0, 0);
      end
    end
  endfunction

  initial begin : watchdog
    #(WATCHDOG_NS);
    $display("ERROR tb_dq_model_test: watchdog at %0t", $time);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  initial begin : main
    lanes_t beats[16];
    lanes_t sent[4][16];
    tb_dq_state dq;
    dq_trial_t trial;
    int passes;
    int records;
    int quarter;
    errors = 0;
    rst_n = 1'b0;
    sp_req = 1'b0;
    reset_n = 1'b0;
    cs = '0;
    cke = '0;
    ca = '0;
    wrdata = '0;
    wrdata_mask = '0;
    wrdata_en = '0;
    rddata_en = '0;
    hvref_code = 7'd32;
    set_codes(0, CODE, CODE);
    set_codes(1, CODE, CODE);
    dq = dq_get(0, 0);
    u_phy.set_expect_violations(1'b1);

    // Bring the devices up at set point 0
    $display("tb_dq_model_test: power-up at set point 0");
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    idle(tbl_timing(0, T_INIT1) + 2);
    reset_n = 1'b1;
    idle(tbl_timing(0, T_INIT3) + 2);
    @(negedge clk);
    cke = '1;
    idle(tbl_timing(0, T_INIT5) + 2);
    for (int r = 0; r < NUM_RANK; r++) begin
      mrw(r, tbl_field_ma(F_RDQ_PAT0), PAT0);
      mrw(r, tbl_field_ma(F_RDQ_PAT1), PAT1);
      mrw(r, tbl_field_ma(F_RDQ_INV0), INV0);
      mrw(r, tbl_field_ma(F_RDQ_INV1), INV1);
    end
    open_eyes(0);
    open_eyes(1);
    idle(20);
    check_eq("violations after power-up", u_phy.error_count(), 0);

    // Read DQ calibration: MR32 and MR40 beats, MR15 and MR20 inversion, DBI uninverted
    $display("tb_dq_model_test: read DQ calibration pattern");
    tb_dq_pkg::dq_trials.delete();
    read_burst(0, tbl_mpc(MPC_RD_DQCAL), beats);
    for (int b = 0; b < 16; b++) begin
      check_eq($sformatf("calibration beat %0d", b), beats[b], cal_expected(b));
    end
    check_eq("calibration records", tb_dq_pkg::dq_trials.size(), 1);
    if (tb_dq_pkg::dq_trials.size() > 0) begin
      trial = tb_dq_pkg::dq_trials[0];
      check_eq("record kind", trial.kind, KIND_RDCAL);
      check_eq("record beats", trial.beats, 16);
      check_eq("record pass", trial.pass, 'h3FFFF);
      check_eq("record VREF", trial.vref, 32);
    end

    // A closed read eye returns its lane inverted on every beat
    $display("tb_dq_model_test: closed read eye");
    u_phy.set_rdq_closed(0, 5, 0);
    u_phy.set_rdq_closed(0, 17, 0);
    read_burst(0, tbl_mpc(MPC_RD_DQCAL), beats);
    for (int b = 0; b < 16; b++) begin
      check_eq($sformatf("closed-lane beat %0d", b), beats[b], cal_expected(b) ^ 18'h20020);
    end
    check_eq("closed-lane record pass", tb_dq_pkg::dq_trials[$].pass, 'h3FFFF & ~'h20020);
    open_eyes(0);

    // A read one host VREF clock too early breaks the settling rule
    $display("tb_dq_model_test: host VREF settling");
    @(negedge clk);
    hvref_code = 7'd33;
    idle(2);
    read_burst(0, tbl_mpc(MPC_RD_DQCAL), beats);
    check_eq("T_HVREF hits", phy_hits("T_HVREF"), 1);
    hvref_code = 7'd32;
    idle(tbl[TBL_T_HVREF] + 2);

    // Write three bursts, then read them back in order
    $display("tb_dq_model_test: write FIFO and read FIFO");
    for (int k = 0; k < 3; k++) begin
      for (int b = 0; b < 16; b++) begin
        sent[k][b] = 18'(tb_read_word(0, 0, k, 0, 0, b)) ^ (18'(b) << 14);
      end
      write_burst(0, sent[k], 0);
    end
    check_eq("write pointer", u_phy.wfifo_ptr(0), 3);
    records = tb_dq_pkg::dq_trials.size();
    for (int k = 0; k < 3; k++) begin
      read_burst(0, tbl_mpc(MPC_RD_FIFO), beats);
      for (int b = 0; b < 16; b++) begin
        check_eq($sformatf("FIFO entry %0d beat %0d", k, b), beats[b], sent[k][b]);
      end
    end
    check_eq("FIFO records", tb_dq_pkg::dq_trials.size(), records + 3);
    check_eq("FIFO record pass", tb_dq_pkg::dq_trials[$].pass, 'h3FFFF);
    check_eq("FIFO record kind", tb_dq_pkg::dq_trials[$].kind, KIND_FIFO);
    check_eq("FIFO record VREF", tb_dq_pkg::dq_trials[$].vref, u_phy.vref_dq(0));

    // A closed write eye stores its lane inverted, and the record fails the lane
    $display("tb_dq_model_test: closed write eye");
    u_phy.set_wdq_closed(0, 9, 0);
    write_burst(0, sent[0], 0);
    read_burst(0, tbl_mpc(MPC_RD_FIFO), beats);
    for (int b = 0; b < 16; b++) begin
      check_eq($sformatf("closed write lane beat %0d", b), beats[b], sent[0][b] ^ 18'h00200);
    end
    check_eq("closed write record pass", tb_dq_pkg::dq_trials[$].pass, 'h3FFFF & ~'h00200);
    check_eq("closed write record write pass", tb_dq_pkg::dq_trials[$].write_pass,
             'h3FFFF & ~'h00200);
    open_eyes(0);

    // The write pointer wraps at the FIFO depth
    for (int k = 0; k < 4; k++) begin
      write_burst(1, sent[k%3], 0);
    end
    check_eq("rank 1 write pointer", u_phy.wfifo_ptr(1), 4);
    check_eq("rank 0 write pointer after wrap", u_phy.wfifo_ptr(0), 4);
    for (int k = 0; k < 4; k++) begin
      read_burst(1, tbl_mpc(MPC_RD_FIFO), beats);
      check_eq($sformatf("rank 1 entry %0d beat 3", k), beats[3], sent[k%3][3]);
    end

    // Data a clock late breaks the write latency
    $display("tb_dq_model_test: late write data and early VREF(DQ)");
    write_burst(0, sent[1], 1);
    if (phy_hits("WRLAT") == 0) begin
      fail("late write data was not reported");
    end
    mrw(0, tbl_field_ma(F_VREF_DQ), u_phy.vref_dq(0));
    write_burst(0, sent[1], 0);
    check_eq("T_VREF_DQ hits", hits(0, "T_VREF_DQ"), 1);
    idle(tbl_timing(0, T_VREFCA_LONG));

    // Noise moves each edge by up to 5% of the width
    $display("tb_dq_model_test: edge noise");
    passes = 0;
    for (int i = 0; i < 400; i++) begin
      passes += dq.pass(GROUP_READ, 0, 2, CODE + 20, 32, 1'b1);
    end
    if (passes < 120 || passes > 280) begin
      fail($sformatf("code on the edge passed %0d of 400 captures", passes));
    end
    passes = 0;
    for (int i = 0; i < 400; i++) begin
      passes += dq.pass(GROUP_READ, 0, 2, CODE + 17, 32, 1'b1);
      passes += dq.pass(GROUP_READ, 0, 2, CODE + 23, 32, 1'b1) ? 1000 : 0;
    end
    check_eq("captures 3 taps inside and outside the edge", passes, 400);
    check_eq("true read centre", u_phy.true_rdq_centre(0, 2), CODE);
    check_eq("read opening at the VREF centre", int'(u_phy.rdq_opening(0, 32)), 40);

    // A device reset right after a write-FIFO command drops its data and the FIFO
    $display("tb_dq_model_test: reset after a write-FIFO command");
    records = phy_hits("WRLAT");
    mpc(0, tbl_mpc(MPC_WR_FIFO), 1'b0);
    repeat (tbl_timing(0, T_WRLAT) - 1) @(negedge clk);
    reset_n = 1'b0;
    cke = '0;
    idle(tbl_timing(0, T_INIT1) + 2);
    check_eq("WRLAT after a reset", phy_hits("WRLAT"), records);
    check_eq("write pointer after a reset", u_phy.wfifo_ptr(0), 0);
    reset_n = 1'b1;
    idle(tbl_timing(0, T_INIT3) + 2);
    @(negedge clk);
    cke = '1;
    idle(tbl_timing(0, T_INIT5) + 2);

    // Refresh at four times the rate: refresh in time, then let the count run over
    $display("tb_dq_model_test: refresh check at the 4x rate");
    u_phy.set_ref_rate(0, 5);
    u_phy.set_ref_rate(1, 5);
    quarter = tbl_timing(0, T_REFI) / 4;
    u_phy.ref_arm(0.0);
    for (int i = 0; i < 12; i++) begin
      idle(quarter - tbl_timing(0, T_RFCAB) - 10);
      refab(0);
      idle(tbl_timing(0, T_RFCAB));
      refab(1);
    end
    check_eq("REF_OWED in time", hits(0, "REF_OWED") + hits(1, "REF_OWED"), 0);
    check_eq("T_REFI in time", hits(0, "T_REFI") + hits(1, "T_REFI"), 0);
    check_eq("REFab counted", u_phy.ref_count(0), 12);
    idle(quarter * (ref_postpone() + 2));
    check_eq("REF_OWED when late", hits(0, "REF_OWED"), 1);
    check_eq("T_REFI when late", hits(0, "T_REFI"), 1);
    u_phy.ref_end();
    check_eq("REF_END", hits(0, "REF_END"), 1);
    $display("tb_dq_model_test: rank 0 longest REFab interval %0d clocks, owed at most %0d",
             u_phy.ref_max_gap(0), u_phy.ref_owed_count_max(0));

    $display("tb_dq_model_test: %0d expected violations, %0d errors", u_phy.error_count(),
             errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
