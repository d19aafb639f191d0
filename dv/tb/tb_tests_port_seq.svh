// Sequencer hold tests

// Stop a restore at the set point 1 clock, which holds the devices in reset, then recover with a
// start naming set point 0, warm or cold (+cold), and a cold start naming set point 1
task automatic test_port_seq_restore_stop();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer shortest;
  bit cold;
  reg [31:0] v;
  config_random();
  cold = $test$plusargs("cold");
  cfg_sp = 1;
  cfg_seed_code = cfg_default_code;

  // Keep the default codes outside every CA eye of set point 1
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

  // Train both set points
  $display("port_seq_restore_stop: cold start naming set point 1");
  clk_cold_start_sp1();
  clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  save_results(0);
  save_results(1);
  port_check_device_rules("after the cold start");

  // Time one restore, then stop the next one with a third of that bound
  clear_irq();
  clear_monitor(1'b0);
  request_init_all(1);
  wait_inits();
  shortest = 32'h7FFF_FFFF;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
    if (integer'(v) < shortest) shortest = integer'(v);
  end
  cfg_wdog[PGW_STEP_CLEANUP] = (shortest / 3 > 0) ? shortest / 3 : 1;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), 32'(cfg_wdog[PGW_STEP_CLEANUP]));
  $display("port_seq_restore_stop: restore of %0d clocks stopped with WDOG[9] %0d", shortest,
           cfg_wdog[PGW_STEP_CLEANUP]);
  clear_irq();
  port_clear();
  request_init_all(1);
  wait_inits();

  // The stopped restore must hold the devices rather than leave them with the default codes
  for (c = 0; c < NUM_CH; c = c + 1)
    stop_check_held(c, 1, PGW_STEP_RESTORE, 1'b0, "after the stopped restore");
  check_eq("clk_sp_cur after the stopped restore", clk_sp_cur, 1);
  port_check_device_rules("in the stopped restore");
  port_check_no_cmd_in_reset("in the stopped restore");
  stop_hold_on = {NUM_CH{1'b1}};
  stop_send_traffic({NUM_CH{1'b1}}, "after the stopped restore");
  repeat (200) @(posedge clk);
  stop_hold_end("after the stopped restore");

  // Change to set point 0, a cold start either way because of the hold
  cfg_wdog[PGW_STEP_CLEANUP] = PGW_RST_WDOG;
  reg_write(PGW_REG_WDOG_BASE + 16'(4 * PGW_STEP_CLEANUP), PGW_RST_WDOG);
  if (cold)
    reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_COLD_START));
  clear_irq();
  clear_monitor(1'b0);
  clk_log_clear();
  port_clear();
  $display("port_seq_restore_stop: %0s start naming set point 0 at the set point 1 clock",
           cold ? "cold" : "warm");
  request_init_all(0);
  wait_inits();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("port_seq_restore_stop: ch%0d %0d command clocks at the set point 1 clock", c,
             port_cmds_at_sp1[c]);
    check_eq($sformatf("ch%0d command clocks at the set point 1 clock", c), port_cmds_at_sp1[c],
             0);
  end
  stop_check_recovered(0, "after the recovering start naming set point 0");

  // Back to set point 1 with a cold start
  $display("port_seq_restore_stop: cold start naming set point 1");
  stop_cold_start(1);
  stop_check_recovered(1, "after the cold start naming set point 1");
endtask

task automatic run_port_seq_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "port_seq_restore_stop": test_port_seq_restore_stop();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
