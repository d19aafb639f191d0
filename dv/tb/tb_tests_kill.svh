// Planted-fault kill tests

// Widen F_VREF_CA to all eight bits of MR12 (the table allows a field of width 8), train the
// command bus and read back the whole MR12 byte of each device. The field write puts the 7-bit
// VREF(CA) code into an 8-bit mask, so bit 7 of the byte must stay clear.
task automatic test_fault_vca_field();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer ma;
  integer code;
  reg [31:0] v;
  config_random();
  pick_sp();

  // Widen the field descriptor to OP[7:0]
  tb_pkg::tbl[PGW_TBL_FIELD+tb_pkg::F_VREF_CA] = 'h00700C;
  ma = tb_pkg::tbl_field_ma(tb_pkg::F_VREF_CA);
  $display("fault_vca_field: F_VREF_CA descriptor 0x%06h (MR%0d, 8 bits), set point %0d",
           table_entry(PGW_TBL_FIELD + tb_pkg::F_VREF_CA), ma, cfg_sp);

  // Train the command bus
  cold_start_all(1'b1);
  wait_inits();
  $display("fault_vca_field: training done, check the results");
  check_trained(cfg_sp, 1'b1);

  // Compare each device's MR12 byte with the stored code
  q_mr_fsp = cfg_sp;
  q_mr_ma  = ma;
  phy_query();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      reg_read(results_addr(c, r, cfg_sp, PGW_SLOT_VREF_CA), v);
      code = integer'(v[6:0]);
      $display("fault_vca_field: ch%0d rank%0d FSP%0d MR%0d 0x%02h, stored VREF(CA) code %0d", c,
               r, cfg_sp, ma, q_mr[c][r], code);
      check_eq($sformatf("ch%0d rank%0d FSP%0d MR%0d byte", c, r, cfg_sp, ma), q_mr[c][r], code);
    end
  end
endtask

task automatic run_fault_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "fault_vca_field": test_fault_vca_field();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
