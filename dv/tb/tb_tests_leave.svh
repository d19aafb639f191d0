// Refresh leave and store abort tests

localparam integer LEAVE_TBL_BACK_CBT = 'hB4;

// Ways back of one rank by model phase and search state
integer leave_rank[MAX_CH][MAX_RANK][9][9];

// Set the refresh rate and limits of ref_set_rate, and the way back of CBT from +back_cbt
task automatic leave_set_refresh();
  /*verilator no_inline_task*/
  integer back;
  back = table_entry(LEAVE_TBL_BACK_CBT) & 'hF;
  if ($value$plusargs("back_cbt=%d", back)) tb_pkg::tbl[LEAVE_TBL_BACK_CBT] = back;
  reg_write(PGW_REG_TABLE_BASE + 16'(4 * LEAVE_TBL_BACK_CBT), 32'(back));
  ref_set_rate();
  $display("leave: REF_BACK_CBT %0d", back);
endtask

// Clear the ways back of every rank
task automatic leave_clear();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer p;
  integer s;
  for (c = 0; c < MAX_CH; c = c + 1)
  for (r = 0; r < MAX_RANK; r = r + 1)
  for (p = 0; p < 9; p = p + 1) for (s = 0; s < 9; s = s + 1) leave_rank[c][r][p][s] = 0;
endtask

// Replay one rank through the model and keep its ways back apart from the other ranks'
task automatic leave_analyse(input integer c, input integer r, output cbt2d_t m);
  /*verilator no_inline_task*/
  integer seen_before[9][9];
  integer p;
  integer s;
  for (p = 0; p < 9; p = p + 1) for (s = 0; s < 9; s = s + 1) seen_before[p][s] = cbt2d_leaves[p][s];
  cbt2d_analyse(c, r, m);
  for (p = 0; p < 9; p = p + 1)
  for (s = 0; s < 9; s = s + 1) leave_rank[c][r][p][s] = cbt2d_leaves[p][s] - seen_before[p][s];
endtask

// Count the ways back of one rank in one model phase
function automatic integer leave_in_phase(input integer c, input integer r, input integer phase);
  integer s;
  integer n;
  n = 0;
  for (s = 0; s < 9; s = s + 1) n = n + leave_rank[c][r][phase][s];
  return n;
endfunction

// Print the ways back of one rank by phase and search part
task automatic leave_print_rank(input integer c, input integer r);
  /*verilator no_inline_task*/
  integer p;
  integer s;
  for (p = 0; p < 9; p = p + 1)
  for (s = 0; s < 9; s = s + 1)
  if (leave_rank[c][r][p][s] != 0)
    $display("leave_search: ch%0d rank%0d %0d ways back in %0s, %0s%0s search", c, r,
             leave_rank[c][r][p][s], cbt2d_phase_name(p),
             (s >= 2 && s <= 4) ? "right " : (s >= 5 && s <= 7) ? "left " : "",
             cbt2d_search_name(s));
endtask

// Train cold with the VREF(CA) eye at one row, move the eye to another row and retrain warm at
// four times the nominal refresh rate. Every pulse is replayed through the reference model, a
// way back must fall inside the coarse, binary and linear parts of a CS and a CA search, and
// the VREF(CA) that the retrain chose must reach the results store, the devices and a restore.
task automatic test_leave_search();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer rows;
  integer height;
  integer centre[2];
  integer returns;
  integer returns_start[MAX_CH][MAX_RANK];
  integer late;
  integer late_new;
  integer checked;
  integer distinct;
  integer model_code[MAX_CH][MAX_RANK];
  reg [31:0] v;
  cbt2d_t m;

  // Configure a short sweep from just below the boot VREF(CA), which the device initialization
  // needs inside every eye, with the two eye rows at its ends
  config_random();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 0;
  if (!$value$plusargs("rows=%d", rows)) rows = 6;
  if (!$value$plusargs("height=%d", height)) height = 8;
  config_list_vref(cfg_sp);
  cfg_boot_apart = 1'b1;
  cfg_vca_boot = cfg_vca_start;
  cfg_vdq_boot = cfg_vdq_start;
  cfg_hv_boot = cfg_hv_start;
  cfg_vca_step = 1;
  cfg_vca_start = cfg_vca_boot - 2;
  cfg_row_first = 0;
  cfg_row_last = rows - 1;
  centre[0] = row_code(cfg_row_first);
  centre[1] = row_code(cfg_row_last);
  leave_clear();
  $display("leave_search: set point %0d, VREF(CA) rows %0d to %0d (codes %0d to %0d), eyes centred at %0d cold and %0d warm",
           cfg_sp, cfg_row_first, cfg_row_last, row_code(cfg_row_first), row_code(cfg_row_last),
           centre[0], centre[1]);

  // Train cold
  eyes_around(centre[0], height, height);
  if (cfg_sp == 0) begin
    cold_start_all(1'b0);
    wait_inits();
    check_trained(0, 1'b1);
  end else begin
    clk_cold_start_sp1();
    clk_check_cold_sp1({NUM_CH{1'b1}}, 0);
  end
  save_results(0);
  if (cfg_sp == 1) save_results(1);
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  $display("leave_search: ch%0d rank%0d stores VREF(CA) %0d after the cold start", c, r,
           saved_set[c][r][cfg_sp][PGW_SLOT_VREF_CA]);

  // Move the eyes and retrain warm
  eyes_around(centre[1], height, height);
  leave_set_refresh();
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  clear_monitor(1'b0);
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1) returns_start[c][r] = cbt_returns[c][r];
  ref_dev_on = 1'b1;
  $display("leave_search: warm retrain of set point %0d", cfg_sp);
  request_init_all(cfg_sp);
  wait_inits();
  ref_dev_on = 1'b0;
  returns = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("leave_search: ch%0d CH_STATE 0x%08h after the warm retrain", c, v);
    if (v[10]) fail($sformatf("ch%0d failed the warm retrain", c));
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      $display("leave_search: ch%0d rank%0d left CBT for refresh %0d times", c, r,
               cbt_returns[c][r] - returns_start[c][r]);
      returns = returns + cbt_returns[c][r] - returns_start[c][r];
    end
  end
  if (returns == 0) fail("command bus training never left CBT for refresh");

  // Replay every rank from the codes and VREF(CA) that the cold start stored
  cbt2d_expect_from_pulses();
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      for (b = 0; b < PGW_CA_W; b = b + 1)
        cbt2d_start_code[c][r][b] = saved_set[c][r][cfg_sp][PGW_SLOT_CA+b];
      cbt2d_start_code[c][r][PGW_CA_W] = saved_set[c][r][cfg_sp][PGW_SLOT_CS];
      cbt2d_entry_vref[c][r] = saved_set[c][r][cfg_sp][PGW_SLOT_VREF_CA];
    end
  end
  late = 0;
  late_new = 0;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      model_code[c][r] = -1;
      leave_analyse(c, r, m);
      leave_print_rank(c, r);
      if (m.sessions != 1)
        fail($sformatf("ch%0d rank%0d: %0d CBT sessions in the model, expected 1", c, r,
                       m.sessions));
      if (m.mismatches != 0)
        fail($sformatf("ch%0d rank%0d: %0d CBT pulses differ from the model", c, r, m.mismatches));
      if (!m.complete) begin
        fail($sformatf("ch%0d rank%0d: the model's CBT did not complete", c, r));
        continue;
      end
      model_code[c][r] = m.vref_code;
      cbt2d_check_codes(c, r, m);
      cbt2d_check_results(c, r, cfg_sp, m);

      // The chosen VREF(CA) sits in the stored slot and in the devices' copy
      reg_read(results_addr(c, r, cfg_sp, PGW_SLOT_VREF_CA), v);
      $display("leave_search: ch%0d rank%0d chose row %0d, VREF(CA) %0d, stored %0d, %0d before, %0d ways back in the CS re-centering",
               c, r, m.vref_row, m.vref_code, v, saved_set[c][r][cfg_sp][PGW_SLOT_VREF_CA],
               leave_in_phase(c, r, CBT2D_PHASE_CS_RECENTER));
      check_eq($sformatf("ch%0d rank%0d stored VREF(CA)", c, r), v, m.vref_code);
      check_eq($sformatf("ch%0d rank%0d FSP %0d VREF(CA) in the device", c, r, cfg_sp),
               clk_dev_field(c, r, cfg_sp, tb_pkg::F_VREF_CA), m.vref_code);
      if (leave_in_phase(c, r, CBT2D_PHASE_CS_RECENTER) > 0) begin
        late = late + 1;
        if (m.vref_code != saved_set[c][r][cfg_sp][PGW_SLOT_VREF_CA]) late_new = late_new + 1;
      end
    end
  end
  cbt2d_check_leave_cover();
  $display("leave_search: %0d ranks left CBT after their final codes, %0d of them with a VREF(CA) row new to the step",
           late, late_new);
  if ($test$plusargs("need_late") && late_new == 0)
    fail("no rank left CBT after its final codes with a new VREF(CA) row, a lost slot write would not show");

  // Restore and check the devices and the codes against the stored set
  save_results(cfg_sp);
  clear_irq();
  clear_monitor(1'b0);
  $display("leave_search: restore of set point %0d", cfg_sp);
  request_init_all(cfg_sp);
  wait_inits();
  check_codes_stored(cfg_sp, cfg_default_code, hv_boot(), "after the restore", checked, distinct);
  for (c = 0; c < NUM_CH; c = c + 1)
  for (r = 0; r < NUM_RANK; r = r + 1)
  if (model_code[c][r] >= 0)
    check_eq($sformatf("ch%0d rank%0d FSP %0d VREF(CA) after the restore", c, r, cfg_sp),
             clk_dev_field(c, r, cfg_sp, tb_pkg::F_VREF_CA), model_code[c][r]);
  $display("leave_search: %0d PHY codes equal the stored set after the restore", checked);
  cfg_boot_apart = 1'b0;
endtask

// Store write aborts

localparam integer LEAVE_NONE = 0;
localparam integer LEAVE_ABORT = 1;
localparam integer LEAVE_START = 2;

// Clocks of each channel's result set write, taken from store_go_write and store_busy of its
// result store unit by hierarchical reference, and the clocks at which init_start falls and
// rises and an APB write lands, all as cyc at the rising edge that samples them
integer leave_write_start[MAX_CH];
integer leave_write_end[MAX_CH];
integer leave_fall[MAX_CH];
integer leave_rise[MAX_CH];
integer leave_done[MAX_CH];
integer leave_apb_cyc = -1;
reg [15:0] leave_apb_addr;
reg [NUM_CH-1:0] leave_start_q = '0;
reg [NUM_CH-1:0] leave_complete_q = '0;

generate
  for (genvar gw = 0; gw < NUM_CH; gw = gw + 1) begin : g_leave_store
    wire go_write = dut.g_chan[gw].u_chan.u_seq.u_res.store_go_write;
    wire go_restore = dut.g_chan[gw].u_chan.u_seq.u_res.store_go_restore;
    wire busy = dut.g_chan[gw].u_chan.u_seq.u_res.store_busy;
    reg writing = 1'b0;

    always @(posedge clk) begin
      if (!writing && go_write === 1'b1 && go_restore === 1'b0) begin
        writing = 1'b1;
        leave_write_start[gw] = cyc;
      end else if (writing && busy !== 1'b1) begin
        writing = 1'b0;
        leave_write_end[gw] = cyc - 1;
      end
      if (leave_start_q[gw] === 1'b1 && mc_dfi_init_start[gw] === 1'b0) leave_fall[gw] = cyc;
      if (leave_start_q[gw] === 1'b0 && mc_dfi_init_start[gw] === 1'b1) leave_rise[gw] = cyc;
      if (leave_complete_q[gw] === 1'b0 && mc_dfi_init_complete[gw] === 1'b1) leave_done[gw] = cyc;
      leave_start_q[gw] <= mc_dfi_init_start[gw];
      leave_complete_q[gw] <= mc_dfi_init_complete[gw];
    end
  end
endgenerate

always @(posedge clk) begin : leave_apb_watch
  if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1) begin
    leave_apb_cyc  = cyc;
    leave_apb_addr = paddr;
  end
end

initial begin : leave_store_init
  integer c;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    leave_write_start[c] = -1;
    leave_write_end[c] = -1;
    leave_fall[c] = -1;
    leave_rise[c] = -1;
    leave_done[c] = -1;
  end
end

// Result sets of the two eye placements
integer leave_set[2][MAX_CH][MAX_RANK][64];

// Tell which placement's set a rank stores, -1 for neither
function automatic integer leave_set_match(input integer c, input integer r);
  integer k;
  integer i;
  bit same;
  for (k = 0; k < 2; k = k + 1) begin
    same = 1'b1;
    for (i = 0; i < 64; i = i + 1) if (saved_set[c][r][cfg_sp][i] != leave_set[k][c][r][i]) same = 1'b0;
    if (same) return k;
  end
  return -1;
endfunction

// Keep the stored sets of one channel as the sets of a placement
task automatic leave_keep_set(input integer c, input integer which);
  /*verilator no_inline_task*/
  integer r;
  integer i;
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (i = 0; i < 64; i = i + 1) leave_set[which][c][r][i] = saved_set[c][r][cfg_sp][i];
endtask

// Tell whether one channel stores the kept sets of a placement
function automatic bit leave_holds(input integer c, input integer which);
  integer r;
  for (r = 0; r < NUM_RANK; r = r + 1) if (leave_set_match(c, r) != which) return 1'b0;
  return 1'b1;
endfunction

// Clocks between the call of reg_write and the rising edge at which the write lands
integer leave_apb_lead;

task automatic leave_measure_apb_lead();
  /*verilator no_inline_task*/
  integer from;
  @(posedge clk);
  from = cyc;
  reg_write(PGW_REG_IRQ_MASK, apb.group_mask());

  // Let the watcher see the edge at which the transfer ended
  @(negedge clk);
  leave_apb_lead = leave_apb_cyc - from;
  $display("leave_store_abort: an APB write lands %0d clocks after it is called", leave_apb_lead);
endtask

// Retrain channel c toward the placed eyes. With kind ABORT or START, write ABORT or raise its
// init_start for hold clocks so that the DUT samples it aim clocks after the fall of init_start.
// Return the clock at which the event landed, counted from the fall.
task automatic leave_store_run(input integer c, input integer kind, input integer aim,
                               input integer hold, output integer landed);
  /*verilator no_inline_task*/
  integer fall;
  reg_write(PGW_REG_CTRL, (32'h1 << PGW_CTRL_TABLE_VALID) | (32'h1 << PGW_CTRL_RETRAIN));
  clear_irq();
  leave_write_start[c] = -1;
  leave_write_end[c] = -1;
  leave_fall[c] = -1;
  leave_rise[c] = -1;
  leave_done[c] = -1;
  landed = -1;
  request_init(c, cfg_sp);
  while (leave_fall[c] < 0) @(posedge clk);
  fall = leave_fall[c];
  leave_rise[c] = -1;
  if (kind == LEAVE_ABORT) begin
    while (cyc < fall + aim - leave_apb_lead) @(posedge clk);
    reg_write(PGW_REG_ABORT, 32'(1 << c));
    @(negedge clk);
    if (leave_apb_addr != PGW_REG_ABORT) fail("the last APB write seen is not the ABORT write");
    landed = leave_apb_cyc - fall;
  end else if (kind == LEAVE_START) begin
    while (cyc < fall + aim - 1) @(posedge clk);
    mc_force_start[c] <= 1'b1;
    repeat (hold) @(posedge clk);
    mc_force_start[c] <= 1'b0;
    while (leave_rise[c] < 0) @(posedge clk);
    landed = leave_rise[c] - fall;

    // Wait for the init_complete that follows the rise, also when the rise came after one
    while (leave_done[c] <= leave_rise[c] && cyc < leave_rise[c] + 1000000) @(posedge clk);
  end
  wait_inits();
  leave_fall[c] = fall;
endtask

// Calibrated write of one direction: start clock from the fall, length, and stored set
integer leave_cal_at[2];
integer leave_cal_len[2];

// Retrain toward a placement without an event and keep its write's clocks
task automatic leave_store_clean(input integer c, input integer which, output bit same);
  /*verilator no_inline_task*/
  integer landed;
  integer at;
  integer len;
  rel_place_eyes(which);
  leave_store_run(c, LEAVE_NONE, 0, 0, landed);
  save_results(cfg_sp);
  at  = leave_write_start[c] - leave_fall[c];
  len = leave_write_end[c] - leave_write_start[c] + 1;
  if (leave_write_start[c] < 0 || leave_write_end[c] < 0) begin
    fail($sformatf("ch%0d wrote no result set in a clean retrain", c));
    len = 0;
  end
  same = (at == leave_cal_at[which]) && (len == leave_cal_len[which]) && leave_holds(c, which);
  $display("leave_store_abort: ch%0d clean retrain to placement %0d writes its set from clock %0d after the fall for %0d clocks",
           c, which, at, len);
  leave_cal_at[which]  = at;
  leave_cal_len[which] = len;
  leave_keep_set(c, which);
endtask

// Aborts and rises of init_start at clocks of one channel's result set write, each followed by
// a restore whose codes equal one whole stored set
task automatic test_leave_store_abort();
  /*verilator no_inline_task*/
  integer c;
  integer r;
  integer b;
  integer k;
  integer i;
  integer kind;
  integer target;
  integer stored;
  integer landed;
  integer at;
  integer hold;
  integer spread;
  integer margin;
  integer checked;
  integer distinct;
  integer length;
  integer first;
  integer last;
  integer aborts;
  integer starts;
  integer kinds[$];
  integer aims[$];
  bit abort_hit[int];
  bit start_hit[int];
  bit same;
  bit settled;
  bit in_write;
  reg [31:0] v;
  string name;
  config_random();
  cfg_sp = 0;
  cfg_row_last = cfg_row_first + 1;
  if (!$value$plusargs("ch=%d", c)) c = 0;
  if (!$value$plusargs("spread=%d", spread)) spread = 0;
  if (!$value$plusargs("margin=%d", margin)) margin = 3;
  for (r = 0; r < NUM_RANK; r = r + 1)
  for (b = 0; b < EYE_BITS; b = b + 1) begin
    rel_centre[0][c][r][b] = cfg_default_code - 4 + $urandom_range(0, 8);
    rel_centre[1][c][r][b] = rel_centre[0][c][r][b] + (($urandom_range(0, 1) == 0) ? -6 : 6);
  end
  for (k = 0; k < NUM_CH; k = k + 1) begin
    if (k == c) continue;
    for (r = 0; r < NUM_RANK; r = r + 1)
    for (b = 0; b < EYE_BITS; b = b + 1) begin
      rel_centre[0][k][r][b] = cfg_default_code;
      rel_centre[1][k][r][b] = cfg_default_code;
    end
  end
  leave_cal_at = '{-1, -1};
  leave_cal_len = '{-1, -1};

  // Train placement 0 cold, then retrain ch alone to each placement until both directions
  // repeat their write clocks and sets, because a retrain starts from the stored VREF(CA)
  rel_place_eyes(0);
  cold_start_all(1'b0);
  wait_inits();
  check_trained(cfg_sp, 1'b1);
  save_results(cfg_sp);
  leave_keep_set(c, 0);
  leave_measure_apb_lead();
  settled = 1'b0;
  for (k = 0; k < 4 && !settled; k = k + 1) begin
    leave_store_clean(c, 1, same);
    settled = same;
    leave_store_clean(c, 0, same);
    settled = settled && same && k > 0;
  end
  if (!settled) begin
    fail("clean retrains never repeated their write clocks and sets");
    return;
  end
  for (r = 0; r < NUM_RANK; r = r + 1)
  if (leave_set[0][c][r][PGW_SLOT_CA] == leave_set[1][c][r][PGW_SLOT_CA])
    fail($sformatf("ch%0d rank%0d: both placements store CA0 %0d, a mix would not show", c, r,
                   leave_set[0][c][r][PGW_SLOT_CA]));
  if (leave_cal_len[0] != leave_cal_len[1])
    fail($sformatf("the writes of the two placements take %0d and %0d clocks", leave_cal_len[0],
                   leave_cal_len[1]));
  length = leave_cal_len[0];
  $display("leave_store_abort: ch%0d writes %0d clocks from clock %0d (placement 0) or %0d (placement 1) after the fall",
           c, length, leave_cal_at[0], leave_cal_at[1]);

  // Every clock of the write from +first to +last with a margin on both sides, or a spread of
  // them, for the kinds that +kind names
  if (!$value$plusargs("first=%d", first)) first = 0;
  if (!$value$plusargs("last=%d", last) || last > length - 1) last = length - 1;
  if (!$value$plusargs("kind=%s", name)) name = "both";
  for (kind = LEAVE_ABORT; kind <= LEAVE_START; kind = kind + 1) begin
    if (name == "abort" && kind != LEAVE_ABORT || name == "start" && kind != LEAVE_START) continue;
    for (k = first - margin; k < first; k = k + 1) aims.push_back(k);
    if (spread > 1)
      for (i = 0; i < spread; i = i + 1) aims.push_back(first + (i * (last - first)) / (spread - 1));
    else for (k = first; k <= last; k = k + 1) aims.push_back(k);
    for (k = last + 1; k <= last + margin; k = k + 1) aims.push_back(k);
    while (kinds.size() < aims.size()) kinds.push_back(kind);
  end
  aborts = 0;
  starts = 0;
  foreach (kinds[i]) if (kinds[i] == LEAVE_ABORT) aborts = aborts + 1; else starts = starts + 1;
  $display("leave_store_abort: %0d runs, %0d with an abort and %0d with a rise of init_start, at write clocks %0d to %0d and %0d on each side",
           aims.size(), aborts, starts, first, last, margin);

  stored = 0;
  for (i = 0; i < aims.size(); i = i + 1) begin
    kind = kinds[i];
    name = (kind == LEAVE_ABORT) ? "abort" : "init_start rise";
    target = 1 - stored;
    rel_place_eyes(target);
    hold = $urandom_range(1, 2 * length);
    clear_monitor(1'b0);
    leave_store_run(c, kind, leave_cal_at[target] + aims[i], hold, landed);
    save_results(cfg_sp);

    // Name the write clock at which the event landed
    in_write = leave_write_start[c] >= 0 && landed + leave_fall[c] >= leave_write_start[c] &&
        landed + leave_fall[c] <= leave_write_end[c];
    at = (leave_write_start[c] >= 0) ? landed + leave_fall[c] - leave_write_start[c] :
        landed - leave_cal_at[target];
    $display("leave_store_abort: %0s at write clock %0d of %0d (%0s the write), toward placement %0d%0s: ch%0d rank0 holds placement %0d",
             name, at, length, in_write ? "inside" : "outside", target,
             kind == LEAVE_START ? $sformatf(", held %0d clocks", hold) : "", c,
             leave_set_match(c, 0));
    if (in_write && kind == LEAVE_ABORT) abort_hit[at] = 1'b1;
    if (in_write && kind == LEAVE_START) start_hit[at] = 1'b1;
    for (r = 0; r < NUM_RANK; r = r + 1) begin
      if (leave_set_match(c, r) < 0)
        fail($sformatf("ch%0d rank%0d: %0s at write clock %0d left a set that is neither placement",
                       c, r, name, at));
      if (r > 0 && leave_set_match(c, r) != leave_set_match(c, 0))
        fail($sformatf("ch%0d: ranks hold sets of different trainings after the %0s at write clock %0d",
                       c, name, at));
      if (in_write) check_eq($sformatf("ch%0d rank%0d placement stored after the %0s at write clock %0d",
                                     c, r, name, at), leave_set_match(c, r), target);
    end

    // An abort inside the write is ignored, and a rise there starts a restore after it
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    if (in_write && kind == LEAVE_ABORT) begin
      check_eq($sformatf("ch%0d failed after the abort at write clock %0d", c, at), v[10], 0);
      check_eq($sformatf("ch%0d aborted after the abort at write clock %0d", c, at), v[11], 0);
    end
    if (in_write && kind == LEAVE_START) begin
      reg_read(ch_reg(c, PGW_REG_CH_TIME), v);
      $display("leave_store_abort: ch%0d CH_TIME %0d after the rise, %0d clocks from the rise to init_complete",
               c, v, leave_done[c] - (landed + leave_fall[c]));
      if (integer'(v) > leave_done[c] - (landed + leave_fall[c]))
        fail($sformatf("ch%0d: CH_TIME %0d is longer than the time from the rise at write clock %0d to init_complete, so no new run followed the write",
                       c, v, at));
    end

    // Restore after an abort, then compare every code with the stored set
    if (kind == LEAVE_ABORT) begin
      clear_irq();
      request_init(c, cfg_sp);
      wait_inits();
    end
    check_codes_stored(cfg_sp, cfg_default_code, hv_boot(),
                       $sformatf("after the %0s at write clock %0d", name, at), checked, distinct);
    if (leave_set_match(c, 0) >= 0) stored = leave_set_match(c, 0);
  end

  // Every aimed clock inside the write was hit by both kinds
  for (kind = LEAVE_ABORT; kind <= LEAVE_START; kind = kind + 1) begin
    name = (kind == LEAVE_ABORT) ? "abort" : "init_start rise";
    for (i = 0; i < aims.size(); i = i + 1) begin
      if (kinds[i] != kind || aims[i] < 0 || aims[i] >= length) continue;
      if (kind == LEAVE_ABORT ? !abort_hit.exists(aims[i]) : !start_hit.exists(aims[i]))
        fail($sformatf("no %0s landed at write clock %0d", name, aims[i]));
    end
    $display("leave_store_abort: %0s landed at %0d distinct clocks of the write", name,
             kind == LEAVE_ABORT ? abort_hit.num() : start_hit.num());
    if (kind == LEAVE_ABORT ? abort_hit.num() == 0 && aborts > 0 : start_hit.num() == 0 && starts > 0)
      fail($sformatf("no %0s landed inside the write", name));
  end
endtask

// Run a test of this file by name
task automatic run_leave_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "leave_search": test_leave_search();
    "leave_store_abort": test_leave_store_abort();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
