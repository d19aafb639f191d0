// Clock unit and device switch rules test

`timescale 1ns / 1ps

module tb_clkunit_test #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  import tb_pkg::*;

  localparam int WATCHDOG_NS = 400000;
  localparam int CODE = 64;

  reg rst_n;
  reg sp_req;
  wire clk;
  wire sp_cur;
  reg reset_n;
  reg [23:0] ca;
  reg [3:0] cs;
  reg [3:0] cke;
  wire [167:0] ca_code = {24{7'(CODE)}};
  wire [6:0] cs_code = 7'(CODE);
  wire [15:0] dq_oe;
  wire [15:0] dq_out;
  integer errors;

  tb_clkunit dut (
      .rst_n (rst_n),
      .sp_req(sp_req),
      .clk   (clk),
      .sp_cur(sp_cur)
  );

  tb_lpddr4 #(
      .CH  (0),
      .RANK(0)
  ) dev (
      .clk        (clk),
      .reset_n    (reset_n),
      .ca         (ca),
      .cs         (cs),
      .cke        (cke),
      .ca_code    (ca_code),
      .cs_code    (cs_code),
      .train_dq_oe(16'h0),
      .train_dq   (16'h0),
      .train_dqs  (2'b00),
      .dq_oe      (dq_oe),
      .dq_out     (dq_out)
  );

  function automatic void fail(string what);
    errors++;
    $display("ERROR tb_clkunit_test: %s at %0t", what, $time);
  endfunction

  function automatic void check_eq(string what, int seen, int expected);
    if (seen != expected) begin
      fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
    end
  endfunction

  function automatic int hits(string rule);
    tb_dev_state st;
    st = dev_get(0, 0);
    return st.rule_hits.exists(rule) ? st.rule_hits[rule] : 0;
  endfunction

  // Measure every phase of the clock and the period of each set point
  realtime last_edge;
  realtime short_phase;
  realtime period_seen [2];

  initial begin
    last_edge = 0;
    short_phase = 1.0e9;
    period_seen[0] = 0;
    period_seen[1] = 0;
  end

  always @(clk) begin : phase_monitor
    realtime width;
    width = $realtime - last_edge;
    if (last_edge > 0 && width < short_phase) begin
      short_phase = width;
    end
    if (!clk && last_edge > 0) begin
      period_seen[dut.sp_clock] = 2 * width;
    end
    last_edge = $realtime;
  end

  // Drive one clock of DES
  task automatic idle(int clocks);
    repeat (clocks) begin
      @(negedge clk);
      cs = 4'h0;
      ca = '0;
    end
  endtask

  // Send an MRW on the four phases of one clock
  task automatic mrw(int ma, int op);
    @(negedge clk);
    cs = 4'b0101;
    ca[0+:6] = {op[7], 5'b00110};
    ca[6+:6] = 6'(ma);
    ca[12+:6] = {op[6], 5'b10110};
    ca[18+:6] = 6'(op);
    @(negedge clk);
    cs = 4'h0;
    ca = '0;
  endtask

  task automatic set_cke(bit level);
    @(negedge clk);
    cke = {4{level}};
  endtask

  // Request a set point and wait for the clock unit to report it
  task automatic switch_to(int sp);
    int n;
    @(negedge clk);
    sp_req = sp[0];
    n = 0;
    while (!(sp_cur === sp[0] && !dut.busy) && n < 5000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 5000) begin
      fail($sformatf("switch to set point %0d did not complete", sp));
    end
  endtask

  initial begin : watchdog
    #(WATCHDOG_NS);
    $display("ERROR tb_clkunit_test: watchdog at %0t", $time);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  initial begin : main
    tb_dev_state st;
    int earlier;
    int mr13;
    errors = 0;
    rst_n = 1'b0;
    sp_req = 1'b0;
    reset_n = 1'b0;
    cs = 4'h0;
    cke = 4'h0;
    ca = '0;
    st = dev_get(0, 0);
    st.expect_violations = 1'b1;

    // Start at set point 0
    repeat (20) @(posedge clk);
    $display("tb_clkunit_test: start at set point %0d", dut.current_sp());
    check_eq("set point after start", int'(sp_cur), 0);
    check_eq("device set point after start", st.sp, 0);

    // Switch both ways with the devices in reset
    $display("tb_clkunit_test: switches with the devices in reset");
    switch_to(1);
    check_eq("set point shown", int'(sp_cur), 1);
    check_eq("device set point", st.sp, 1);
    repeat (20) @(posedge clk);
    switch_to(0);
    check_eq("switches so far", dut.switch_count(), 2);
    if (dut.last_switch_clocks() > tbl_block(TBL_SW_MAX) - 4) begin
      fail($sformatf(
           "switch took %0d clocks, bound %0d", dut.last_switch_clocks(), tbl_block(TBL_SW_MAX)));
    end
    check_eq("CLK_SWITCH in reset", hits("CLK_SWITCH"), 0);

    // Bring the device up at set point 0
    $display("tb_clkunit_test: power-up at set point 0");
    rst_n = 1'b1;
    idle(tbl_timing(0, T_INIT1) + 2);
    reset_n = 1'b1;
    idle(tbl_timing(0, T_INIT3) + 2);
    set_cke(1'b1);
    idle(tbl_timing(0, T_INIT5) + 2);
    mrw(1, 'h34);
    idle(10);
    check_eq("violations after power-up", st.errors, 0);

    // Fail a switch with CKE high
    $display("tb_clkunit_test: switch with CKE high");
    switch_to(1);
    repeat (2) @(posedge clk);
    check_eq("CLK_SWITCH with CKE high", hits("CLK_SWITCH"), 1);

    // Flag commands while FSP-OP belongs to the other set point
    $display("tb_clkunit_test: commands against the FSP-OP copy");
    idle(20);
    mrw(1, 'h74);
    idle(10);
    check_eq("FSP with FSP-OP 0 at set point 1", hits("FSP"), 1);
    mr13 = tbl_field_put(F_FSP_OP, tbl_field_put(F_FSP_WR, 0, 1), 1);
    mrw(tbl_field_ma(F_FSP_OP), mr13);
    idle(10);
    mrw(1, 'h74);
    idle(10);
    check_eq("FSP after FSP-OP 1", hits("FSP"), 1);
    check_eq("FSP-OP", st.fsp_op(), 1);

    // Switch too soon after CKE low, then raise CKE too soon
    $display("tb_clkunit_test: switch waits around CKE");
    dut.set_delay(1, 1);
    @(negedge clk);
    cke = 4'h0;
    sp_req = 1'b0;
    wait (sp_cur === 1'b0 && !dut.busy);
    @(negedge clk);
    cke = 4'hF;
    repeat (2) @(posedge clk);
    check_eq("T_SW_CKEL", hits("T_SW_CKEL"), 1);
    check_eq("T_SW_CKEH", hits("T_SW_CKEH"), 1);
    check_eq("CLK_SWITCH with CKE low", hits("CLK_SWITCH"), 1);

    // Make a switch that keeps both waits
    $display("tb_clkunit_test: switch with both waits kept");
    dut.set_delay(1, -1);
    idle(20);
    earlier = st.errors;
    set_cke(1'b0);
    idle(tbl_block(TBL_SW_CKEL));
    switch_to(1);
    idle(tbl_block(TBL_SW_CKEH));
    set_cke(1'b1);
    idle(10);
    mrw(1, 'h74);
    idle(10);
    check_eq("violations of a clean switch", st.errors, earlier);
    check_eq("device set point after a clean switch", st.sp, 1);

    // Use the FSP-WR copy for VREF(CA) only while CKE is low in CBT
    $display("tb_clkunit_test: VREF(CA) copy in CBT");
    mrw(tbl_field_ma(F_VREF_CA), 'h30);
    idle(10);
    mr13 = tbl_field_put(F_FSP_OP, 0, 1);
    mrw(tbl_field_ma(F_FSP_OP), mr13);
    idle(10);
    mrw(tbl_field_ma(F_VREF_CA), 'h50);
    idle(10);
    mrw(tbl_field_ma(F_CBT), tbl_field_put(F_CBT, mr13, 1));
    idle(10);
    check_eq("VREF(CA) in CBT with CKE high", st.vref_ca(), 'h30);
    set_cke(1'b0);
    idle(2);
    check_eq("VREF(CA) in CBT with CKE low", st.vref_ca(), 'h50);
    idle(tbl_timing(1, T_CAENT) + 2);
    set_cke(1'b1);
    idle(tbl_timing(1, T_XCBT) + 2);
    mrw(tbl_field_ma(F_CBT), mr13);
    idle(tbl_timing(1, T_CAEXT) + 2);
    check_eq("in CBT after the exit", int'(st.cbt), 0);
    check_eq("VREF(CA) after the exit", st.vref_ca(), 'h30);

    // Stretch one switch past the bound, then hold one that never completes
    $display("tb_clkunit_test: late and stalled switches");
    earlier = dut.switch_count();
    set_cke(1'b0);
    idle(tbl_block(TBL_SW_CKEL));
    dut.set_stall(5);
    switch_to(0);
    check_eq("clocks of a late switch", dut.last_switch_clocks(), tbl_block(TBL_SW_MAX) + 5);
    dut.set_stall(-1);
    @(negedge clk);
    sp_req = 1'b1;
    repeat (tbl_block(TBL_SW_MAX) + 100) @(posedge clk);
    check_eq("set point of a stalled switch", int'(sp_cur), 0);
    check_eq("device set point of a stalled switch", st.sp, 0);
    @(negedge clk);
    sp_req = 1'b0;
    repeat (4) @(posedge clk);
    check_eq("busy after a withdrawn request", int'(dut.busy), 0);
    check_eq("switches after a withdrawn request", dut.switch_count(), earlier + 1);

    // Check the periods and that no phase was short
    $display("tb_clkunit_test: periods %0.3f ns and %0.3f ns, shortest phase %0.3f ns",
             period_seen[0], period_seen[1], short_phase);
    if (period_seen[0] < 4.999 || period_seen[0] > 5.001) begin
      fail($sformatf("set point 0 period %0.3f ns", period_seen[0]));
    end
    if (period_seen[1] < 1.875 || period_seen[1] > 1.877) begin
      fail($sformatf("set point 1 period %0.3f ns", period_seen[1]));
    end
    if (short_phase < 0.937) begin
      fail($sformatf("clock phase of %0.3f ns", short_phase));
    end
    check_eq("clock unit errors", dut.error_count(), 0);

    $display("tb_clkunit_test: %0d switches, %0d expected device violations, %0d errors",
             dut.switch_count(), st.errors, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
