// Race tests of leveling aborts, update windows and window programs

localparam integer RACE_MR4_4X = 5;
localparam integer RACE_REMAINDER_W = 12;
localparam integer RACE_ACCEPT_TIMEOUT = 2000;
localparam integer RACE_COMPLETE_TIMEOUT = 400000;

// Leveling entries of every rank at the device model
bit race_watch = 1'b0;
integer race_entry_cycle[MAX_CH][MAX_RANK];
integer race_entries[MAX_CH][MAX_RANK];
integer race_refs[MAX_CH][MAX_RANK];
bit race_verbose = 1'b0;
reg race_prev_leveling[MAX_CH][MAX_RANK];
reg [MAX_CH-1:0] race_prev_complete = '0;

initial begin : race_watch_init
  integer c;
  integer r;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    for (r = 0; r < MAX_RANK; r = r + 1) begin
      race_entry_cycle[c][r] = -1;
      race_entries[c][r] = 0;
      race_refs[c][r] = 0;
      race_prev_leveling[c][r] = 1'b0;
    end
  end
end

// Log leveling entries, and judge every rank at each rise of init_complete
always @(negedge clk) begin : race_wl_watch
  integer c;
  integer r;
  integer f;
  bit now_leveling;
  if (race_watch && rst_n) begin
    for (c = 0; c < NUM_CH; c = c + 1) begin
      for (r = 0; r < NUM_RANK; r = r + 1) begin
        now_leveling = tb_wl_pkg::wl_get(c, r).leveling;
        if (now_leveling && !race_prev_leveling[c][r]) begin
          race_entry_cycle[c][r] = cyc;
          race_entries[c][r] = race_entries[c][r] + 1;
        end
        if (race_verbose && now_leveling != race_prev_leveling[c][r])
          $display("race: ch%0d rank%0d %0s write leveling at cycle %0d", c, r,
                   now_leveling ? "enters" : "leaves", cyc);
        if (race_verbose && wl_refs[c][r] != race_refs[c][r])
          $display("race: ch%0d rank%0d REFab at cycle %0d", c, r, cyc);
        race_refs[c][r] = wl_refs[c][r];
        race_prev_leveling[c][r] = now_leveling;
      end

      if (mc_dfi_init_complete[c] === 1'b1 && !race_prev_complete[c]) begin
        for (r = 0; r < NUM_RANK; r = r + 1) begin
          if (tb_wl_pkg::wl_get(c, r).leveling)
            fail($sformatf("ch%0d rank%0d still in write leveling at init_complete", c, r));
          for (f = 0; f < 2; f = f + 1)
            if (tb_pkg::dev_get(c, r).field(f, tb_pkg::F_WRLEV) != 0)
              fail($sformatf("ch%0d rank%0d F_WRLEV of FSP copy %0d set at init_complete", c, r, f));
        end
      end
    end
  end
  race_prev_complete = MAX_CH'(mc_dfi_init_complete);
end

// Starts

// Raise init_start on every channel at once, hold it for a few clocks after init_complete falls,
// and return the cycle of the fall of init_start
task automatic race_start_all(input integer sp, input integer hold, output integer fall_cycle);
  /*verilator no_inline_task*/
  integer c;
  integer n;
  for (c = 0; c < NUM_CH; c = c + 1) mc_freq[c] <= sp[0];
  repeat (2) @(posedge clk);
  @(negedge clk);
  mc_force_start = '1;
  n = 0;
  while (mc_dfi_init_complete != '0 && n < RACE_ACCEPT_TIMEOUT) begin
    @(negedge clk);
    n = n + 1;
  end
  if (mc_dfi_init_complete != '0)
    fail($sformatf("init_complete %b still high %0d clocks after init_start", mc_dfi_init_complete,
                   n));
  repeat (hold) @(negedge clk);
  mc_force_start = '0;
  @(posedge clk);
  fall_cycle = cyc;
endtask

// Wait for every channel's init_complete, and fail at the time-out
task automatic race_wait_complete(output bit done);
  /*verilator no_inline_task*/
  integer n;
  n = 0;
  while (mc_dfi_init_complete != {NUM_CH{1'b1}} && n < RACE_COMPLETE_TIMEOUT) begin
    @(negedge clk);
    n = n + 1;
  end
  done = mc_dfi_init_complete == {NUM_CH{1'b1}};
  if (!done)
    fail($sformatf("init_complete %b after %0d clocks", mc_dfi_init_complete,
                   RACE_COMPLETE_TIMEOUT));
endtask

// Wait until a cycle, or return at once when it has passed
task automatic race_wait_cycle(input integer target);
  /*verilator no_inline_task*/
  while (cyc < target) @(posedge clk);
endtask

// Write leveling aborts

// Configure and train every channel cold with write leveling and read gate training
task automatic race_wl_setup();
  /*verilator no_inline_task*/
  wl_config_values();
  if (!$value$plusargs("sp=%d", cfg_sp)) cfg_sp = 0;
  wl_draw(0, cfg_sp);
  race_verbose = $test$plusargs("race_verbose");
  wl_cold_start(WL_STEP_EN);
  wait_inits();

  // Aborted runs leave the step models behind, so only the device checks judge from here
  wl_model_on = 1'b0;
  tb_wl_pkg::record = 1'b0;
  race_watch = 1'b1;
endtask

// Judge one channel after a run that the abort met. A rank that entered write leveling before
// the abort was written proves that step 2 ran, so that run must end aborted in step 2.
task automatic race_wl_judge(input integer c, input integer run, input integer abort_cycle,
                             input integer run_start, input bit gate_too, output bit aborted);
  /*verilator no_inline_task*/
  reg [31:0] v;
  bit entered;
  integer r;
  entered = 1'b0;
  for (r = 0; r < NUM_RANK; r = r + 1)
    if (race_entry_cycle[c][r] >= run_start && race_entry_cycle[c][r] < abort_cycle) entered = 1'b1;
  reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
  aborted = v[11];
  $display("race: run %0d ch%0d CH_STATE 0x%08h (%0s, error %0d, step %0d), rank 0 entered leveling %0s",
           run, c, v, v[11] ? "aborted" : v[10] ? "failed" : "passed", v[19:16], v[23:20],
           race_entry_cycle[c][0] < run_start ? "never" :
           $sformatf("%0d clocks after the fall", race_entry_cycle[c][0] - run_start));
  check_eq($sformatf("run %0d ch%0d CH_STATE.OWN", run, c), v[1:0], PGW_OWN_MC);
  check_eq($sformatf("run %0d ch%0d CH_STATE.BUSY", run, c), v[8], 0);
  check_eq($sformatf("run %0d ch%0d CH_STATE.DONE", run, c), v[9], 1);
  if (entered || v[11]) begin
    check_eq($sformatf("run %0d ch%0d CH_STATE.ABORTED", run, c), v[11], 1);
    check_eq($sformatf("run %0d ch%0d CH_STATE.FAILED", run, c), v[10], 1);
    check_eq($sformatf("run %0d ch%0d CH_STATE.ERR", run, c), v[19:16], PGW_ERR_ABORTED);
    if (!gate_too || v[23:20] != PGW_STEP_GATE)
      check_eq($sformatf("run %0d ch%0d CH_STATE.FAIL_STEP", run, c), v[23:20], PGW_STEP_WLVL);
  end else begin
    check_eq($sformatf("run %0d ch%0d CH_STATE.FAILED without an abort", run, c), v[10], 0);
  end
  wl_check_devices(c);
endtask

// Abort warm retrains of write leveling one clock apart around the first leveling MRW of rank 0.
// A first retrain runs whole and gives the clock of that entry after the fall of init_start, which
// moves with the pull-in of refresh before it. The aborts then go from +abort_lo to +abort_hi
// clocks from that entry.
task automatic test_race_wl_abort();
  /*verilator no_inline_task*/
  integer runs;
  integer lo;
  integer hi;
  integer run;
  integer delay;
  integer entry;
  integer fall;
  integer written;
  integer c;
  integer hits_before;
  integer hits_after;
  reg [31:0] state;
  bit state_first;
  bit step_seen;
  bit done;
  bit aborted;
  if (!$value$plusargs("runs=%d", runs)) runs = 6;
  if (!$value$plusargs("abort_lo=%d", lo)) lo = -12;
  if (!$value$plusargs("abort_hi=%d", hi)) hi = 13;
  state_first = $test$plusargs("state_first");
  race_wl_setup();

  // Time the first entry of rank 0 of ch0 in a whole retrain
  $display("race: whole warm retrain at set point %0d to time the first entry", cfg_sp);
  clear_irq();
  reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_RETRAIN)));
  race_start_all(cfg_sp, 2, fall);
  race_wait_complete(done);
  if (!done) return;
  for (c = 0; c < NUM_CH; c = c + 1) begin
    race_wl_judge(c, 0, fall, fall, 1'b0, aborted);
    if (aborted) fail($sformatf("ch%0d whole retrain ended aborted", c));
  end
  if (race_entry_cycle[0][0] < fall) begin
    fail("rank 0 of ch0 never entered write leveling in the whole retrain");
    return;
  end
  entry = race_entry_cycle[0][0] - fall;
  $display("race: whole retrain, rank 0 of ch0 enters leveling %0d clocks after the fall", entry);

  // The CH_STATE read and the early APB write need 5 clocks after the fall
  if (entry + lo < 5) begin
    fail($sformatf("first abort %0d clocks after the fall is too early to write", entry + lo));
    return;
  end

  hits_before = 0;
  hits_after = 0;
  for (run = 1; run <= runs; run = run + 1) begin
    delay = entry + ((runs > 1) ? lo + ((run - 1) * (hi - lo)) / (runs - 1) : lo);
    $display("race: run %0d, warm retrain at set point %0d, abort %0d clocks after the fall of init_start, %0d from the timed entry",
             run, cfg_sp, delay, delay - entry);
    clear_irq();
    reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_RETRAIN)));
    race_start_all(cfg_sp, 2, fall);

    // Start the APB write two clocks early, so that it returns about delay clocks after the fall.
    // With +state_first a read of ch0's CH_STATE goes right before it, and a step 2 that the read
    // shows running must end aborted.
    step_seen = 1'b0;
    if (state_first) begin
      race_wait_cycle(fall + delay - 5);
      reg_read(ch_reg(0, PGW_REG_CH_STATE), state);
      step_seen = state[8] && state[7:4] == PGW_STEP_WLVL;
      $display("race: run %0d ch0 CH_STATE 0x%08h read at cycle %0d, %0d clocks after the fall",
               run, state, cyc, cyc - fall);
    end
    race_wait_cycle(fall + delay - 2);
    reg_write(PGW_REG_ABORT, 32'((1 << NUM_CH) - 1));
    written = cyc;
    reg_read(ch_reg(0, PGW_REG_CH_STATE), state);
    $display("race: run %0d abort written at cycle %0d, %0d clocks after the fall, ch0 CH_STATE then 0x%08h, rank 0 of ch0 entered leveling %0s",
             run, written, written - fall, state, race_entry_cycle[0][0] >= fall ?
             $sformatf("%0d clocks after the fall", race_entry_cycle[0][0] - fall) : "not yet");
    race_wait_complete(done);
    if (!done) break;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      race_wl_judge(c, run, written, fall, 1'b0, aborted);
      if (c == 0 && step_seen && !aborted)
        fail($sformatf("run %0d ch0 showed step 2 running before the abort, and the run ended without it",
                       run));
      if (aborted && race_entry_cycle[c][0] >= fall && race_entry_cycle[c][0] < written)
        hits_after = hits_after + 1;
      if (aborted && (race_entry_cycle[c][0] < fall || race_entry_cycle[c][0] >= written))
        hits_before = hits_before + 1;
    end
  end
  $display("race: %0d aborted runs met rank 0 before its leveling entry, %0d after it",
           hits_before, hits_after);
  if (hits_before == 0) fail("no abort met write leveling before the rank 0 entry");
  if (hits_after == 0) fail("no abort met write leveling after the rank 0 entry");
endtask

// Abort warm retrains of write leveling with MR4 at four times the refresh rate, so that the step
// leaves the mode for refresh and enters it again. A first retrain runs whole and gives the clock
// of rank 0's re-entry after the fall of init_start. Every later retrain is aborted at a random
// clock from T_RFCAB + 8 clocks before that re-entry to 8 clocks after it, where the re-entry MRW
// waits out the gap of the last REFab.
task automatic test_race_wl_reentry();
  /*verilator no_inline_task*/
  integer runs;
  integer run;
  integer c;
  integer fall;
  integer first_entry;
  integer reentry;
  integer target;
  integer written;
  integer met;
  integer spread;
  integer aborted_runs;
  bit done;
  bit aborted;
  if (!$value$plusargs("runs=%d", runs)) runs = 6;
  race_wl_setup();
  for (c = 0; c < NUM_CH; c = c + 1) set_ref_rate_all(c, RACE_MR4_4X);
  spread = timing(cfg_sp, PGW_T_RFCAB) + 8;
  $display("race: MR4 refresh rate %0d on every rank, T_REFI %0d, T_RFCAB %0d", RACE_MR4_4X,
           timing(cfg_sp, PGW_T_REFI), timing(cfg_sp, PGW_T_RFCAB));

  // Time a whole retrain: the first entry of rank 0 of ch0, its leave and its re-entry
  clear_irq();
  reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_RETRAIN)));
  race_start_all(cfg_sp, 2, fall);
  first_entry = -1;
  reentry = -1;
  while (mc_dfi_init_complete[0] !== 1'b1 && cyc - fall < RACE_COMPLETE_TIMEOUT) begin
    @(negedge clk);
    if (first_entry < 0 && race_entry_cycle[0][0] >= fall) first_entry = race_entry_cycle[0][0];
    if (first_entry >= 0 && reentry < 0 && race_entry_cycle[0][0] > first_entry)
      reentry = race_entry_cycle[0][0];
  end
  race_wait_complete(done);
  if (!done) return;
  for (c = 0; c < NUM_CH; c = c + 1) wl_check_devices(c);
  if (reentry < 0) begin
    fail("rank 0 of ch0 never left write leveling for refresh and entered it again");
    return;
  end
  reentry = reentry - fall;
  $display("race: whole retrain, rank 0 of ch0 enters leveling %0d clocks after the fall and again %0d clocks after it",
           first_entry - fall, reentry);

  // Abort around the re-entry
  met = 0;
  aborted_runs = 0;
  for (run = 1; run < runs; run = run + 1) begin
    target = reentry + $urandom_range(0, spread + 8) - spread;
    clear_irq();
    reg_write(PGW_REG_CTRL, 32'((1 << PGW_CTRL_TABLE_VALID) | (1 << PGW_CTRL_RETRAIN)));
    race_start_all(cfg_sp, 2, fall);
    race_wait_cycle(fall + target - 2);
    reg_write(PGW_REG_ABORT, 32'((1 << NUM_CH) - 1));
    written = cyc;
    $display("race: run %0d abort written %0d clocks after the fall, %0d from the timed re-entry",
             run, written - fall, written - fall - reentry);
    race_wait_complete(done);
    if (!done) break;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      race_wl_judge(c, run, written, fall, 1'b1, aborted);
      if (aborted) aborted_runs = aborted_runs + 1;
    end
    if (race_entries[0][0] > 0 && race_entry_cycle[0][0] >= written - 4) begin
      met = met + 1;
      $display("race: run %0d rank 0 of ch0 entered leveling again at cycle %0d, %0d clocks after the abort was written",
               run, race_entry_cycle[0][0], race_entry_cycle[0][0] - written);
    end
  end
  $display("race: %0d of %0d aborted runs saw rank 0 of ch0 enter leveling within 4 clocks of the abort or after it",
           met, runs - 1);
  if (runs > 1 && aborted_runs == 0) fail("no retrain ended aborted");
  if (runs > 1 && met == 0) fail("no abort came near the re-entry of rank 0 of ch0");
endtask

// init_start inside an update window

// Wait for a window of one kind on a channel, then a number of clocks into it
task automatic race_wait_window(input integer c, input bit ctrl, input integer into,
                                output bit found);
  /*verilator no_inline_task*/
  integer n;
  found = 1'b0;
  n = 0;
  while (!found && n < 400000) begin
    @(negedge clk);
    n = n + 1;
    if (ctrl) found = mc_dfi_ctrlupd_ack[c] === 1'b1 && mc_dfi_ctrlupd_req[c] === 1'b1;
    else found = mc_dfi_phyupd_req[c] === 1'b1 && mc_dfi_phyupd_ack[c] === 1'b1;
  end
  if (!found) begin
    fail($sformatf("ch%0d opened no %0s window", c, ctrl ? "ctrlupd" : "phyupd"));
    return;
  end
  repeat (into) @(negedge clk);
endtask

// Raise init_start for 1, 3 or 60 clocks a few clocks into phyupd and ctrlupd windows, naming
// the set point that the clock runs at, and follow the initialization to init_complete
task automatic test_race_upd_start();
  /*verilator no_inline_task*/
  integer starts;
  integer sp;
  integer it;
  integer c;
  integer len;
  integer into;
  integer n;
  integer fell;
  integer rose;
  integer held_back;
  integer lens[3];
  string kinds;
  bit ctrl;
  bit found;
  reg [31:0] v;
  lens[0] = 1;
  lens[1] = 3;
  lens[2] = 60;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("starts=%d", starts)) starts = 6;
  if (!$value$plusargs("sp=%d", sp)) sp = 1;
  if (!$value$plusargs("upd_kind=%s", kinds)) kinds = "both";
  trk_cold_start(sp);

  // Judge the windows and the initializations here, not the tracking codes
  trk_model_on = '0;
  held_back = 0;
  for (it = 0; it < starts; it = it + 1) begin
    c = it % NUM_CH;
    ctrl = (it / 3) % 2;
    if (kinds == "phyupd") ctrl = 1'b0;
    if (kinds == "ctrlupd") ctrl = 1'b1;
    len = lens[it % 3];
    void'($value$plusargs("start_len=%d", len));
    into = $urandom_range(2, 10);
    mc_ctrlupd_en[c] = ctrl;
    mc_ctrlupd_hold[c*16+:16] = ctrl ? 16'd40 : 16'd0;
    mc_ctrlupd_odds[c*8+:8] = ctrl ? 8'd16 : 8'd0;
    mc_phyupd_delay[c*16+:16] = ctrl ? 16'd120 : 16'd0;
    $display("race: start %0d, ch%0d %0s window, init_start for %0d clocks from %0d clocks into it",
             it, c, ctrl ? "ctrlupd" : "phyupd", len, into);
    race_wait_window(c, ctrl, into, found);
    if (!found) break;

    // Raise init_start for len clocks and watch for its acceptance
    mc_force_start[c] = 1'b1;
    $display("race: ch%0d init_start high at cycle %0d, window open for %0d clocks", c, cyc + 1,
             win_len[c]);
    n = 0;
    fell = -1;
    while (n < RACE_ACCEPT_TIMEOUT && (n < len || fell < 0)) begin
      @(negedge clk);
      n = n + 1;
      if (n == len) mc_force_start[c] = 1'b0;
      if (fell < 0 && mc_dfi_init_complete[c] === 1'b0) begin
        fell = n;
        $display("race: ch%0d init_complete fell %0d clocks after init_start rose", c, n);
        if (n > 2) held_back = held_back + 1;
      end
      if (fell >= 0 && n == fell + 1 && window_open(c))
        fail($sformatf("ch%0d update window still open a clock after init_complete fell", c));
    end
    mc_force_start[c] = 1'b0;
    if (fell < 0) begin
      fail($sformatf(
           "ch%0d init_start of %0d clocks inside the window not accepted within %0d clocks (phyupd_req %b, ctrlupd_ack %b)",
           c, len, RACE_ACCEPT_TIMEOUT, mc_dfi_phyupd_req[c], mc_dfi_ctrlupd_ack[c]));
      break;
    end

    // The initialization runs to init_complete
    n = 0;
    while (mc_dfi_init_complete[c] !== 1'b1 && n < RACE_COMPLETE_TIMEOUT) begin
      @(negedge clk);
      n = n + 1;
    end
    rose = n;
    if (mc_dfi_init_complete[c] !== 1'b1) begin
      fail($sformatf("ch%0d init_complete did not rise within %0d clocks", c,
                     RACE_COMPLETE_TIMEOUT));
      break;
    end
    reg_read(ch_reg(c, PGW_REG_CH_STATE), v);
    $display("race: ch%0d init_complete high %0d clocks later, CH_STATE 0x%08h", c, rose, v);
    check_eq($sformatf("start %0d ch%0d CH_STATE.OWN", it, c), v[1:0], PGW_OWN_MC);
    check_eq($sformatf("start %0d ch%0d CH_STATE.DONE", it, c), v[9], 1);
    check_eq($sformatf("start %0d ch%0d CH_STATE.FAILED", it, c), v[10], 0);
    check_eq($sformatf("start %0d ch%0d CH_STATE.SP", it, c), v[26], sp);
    mc_ctrlupd_en[c] = 1'b0;
    mc_phyupd_delay[c*16+:16] = 16'd0;
  end
  mc_ctrlupd_en = '0;
  for (c = 0; c < NUM_CH; c = c + 1)
    $display("race: ch%0d %0d windows, longest %0d clocks", c, win_count[c], win_max[c]);

  // A start taken within 2 clocks met no command of the window in flight
  $display("race: %0d of %0d starts waited for the window's commands", held_back, starts);
  if (held_back == 0) fail("no start met a window with its commands in flight");
endtask

// Window program length

// Worst-case window length of the unit specification's drift tracking section
function automatic integer race_full_w(input integer sp, input integer bursts);
  integer g;
  integer h;
  integer k;
  integer n;
  integer tail;
  integer w;
  g = timing(sp, PGW_T_MRR);
  if (g < 2) g = 2;
  h = timing(sp, PGW_T_MPC);
  k = (h > 4) ? h : 4;
  if (h < 2) h = 2;
  if (bursts == 0) bursts = 1;
  n = NUM_RANK * (2 + bursts) + 1;
  tail = timing(sp, PGW_T_RDLAT) + 11;
  if (g + (NUM_RANK - 1) * h + k > tail) tail = g + (NUM_RANK - 1) * h + k;
  w = (n - 1) * g + tail + 6;
  return (w > 255) ? 255 : w;
endfunction

bit race_len_on = 1'b0;
integer race_len_sp = 0;
integer race_len_full[MAX_CH];
integer race_len_rem[MAX_CH];
integer race_len_max[MAX_CH];
integer race_len_errors = 0;

initial begin : race_len_init
  integer c;
  for (c = 0; c < MAX_CH; c = c + 1) begin
    race_len_full[c] = 0;
    race_len_rem[c] = 0;
    race_len_max[c] = 0;
  end
end

// Time each window program at the tracking unit's window handshake: from dfi_upd_go, the first
// accepted command, to trk_upd_done
genvar race_gc;
generate
  for (race_gc = 0; race_gc < NUM_CH; race_gc = race_gc + 1) begin : g_race_len
    integer go_at = -1;
    integer first_at = -1;
    integer len_at_go = 0;

    always @(negedge clk) begin : watch
      integer len;
      integer bound;
      integer w;
      if (!rst_n || !race_len_on) begin
        go_at = -1;
        first_at = -1;
      end else begin
        if (dut.g_chan[race_gc].u_chan.u_trk.dfi_upd_go === 1'b1) begin
          go_at = cyc;
          first_at = -1;
          len_at_go = integer'(dut.g_chan[race_gc].u_chan.u_trk.trk_upd_len);
        end
        if (go_at >= 0 && first_at < 0 &&
            dut.g_chan[race_gc].u_chan.u_trk.trk_cmd_valid === 1'b1 &&
            dut.g_chan[race_gc].u_chan.u_trk.cmd_ready === 1'b1)
          first_at = cyc;
        if (go_at >= 0 && dut.g_chan[race_gc].u_chan.u_trk.trk_upd_done === 1'b1) begin
          if (first_at >= 0) begin
            w = race_full_w(race_len_sp, trk_bursts);
            len = cyc - first_at;
            race_len_full[race_gc] = race_len_full[race_gc] + 1;
          end else begin
            w = RACE_REMAINDER_W;
            len = cyc - go_at;
            race_len_rem[race_gc] = race_len_rem[race_gc] + 1;
          end
          bound = w - 4;
          if (len > race_len_max[race_gc]) race_len_max[race_gc] = len;
          if (len > bound) begin
            $display("ERROR race: ch%0d %0s window program ended %0d clocks after %0s at cycle %0d, W %0d allows %0d",
                     race_gc, first_at >= 0 ? "full" : "remainder", len,
                     first_at >= 0 ? "its first command" : "dfi_upd_go", cyc, w, bound);
            race_len_errors = race_len_errors + 1;
          end
          if (len_at_go != w) begin
            $display("ERROR race: ch%0d window announced W %0d, the formula gives %0d at cycle %0d",
                     race_gc, len_at_go, w, cyc);
            race_len_errors = race_len_errors + 1;
          end
          go_at = -1;
          first_at = -1;
        end
      end
    end
  end
endgenerate

// Track at one set point (+sp, 0 by default) with +trk_bursts and an optional +t_rdlat, and hold
// every window program within W - 4 clocks
task automatic test_race_trk_len();
  /*verilator no_inline_task*/
  integer c;
  integer us;
  integer sp;
  integer rdlat;
  real taps;
  taps = 0.0;
  config_defaults();
  trk_config_defaults();
  if (!$value$plusargs("run_us=%d", us)) us = 100;
  if (!$value$plusargs("sp=%d", sp)) sp = 0;
  if ($value$plusargs("t_rdlat=%d", rdlat))
    tb_pkg::tbl[(sp ? PGW_TBL_TIMING_SP1 : PGW_TBL_TIMING_SP0)+PGW_T_RDLAT] = rdlat;
  race_len_sp = sp;
  $display("race: set point %0d, %0d ranks, %0d bursts, T_MRR %0d, T_MPC %0d, T_RDLAT %0d, full W %0d",
           sp, NUM_RANK, trk_bursts, timing(sp, PGW_T_MRR), timing(sp, PGW_T_MPC),
           timing(sp, PGW_T_RDLAT), race_full_w(sp, trk_bursts));
  race_len_on = 1'b1;
  trk_cold_start(sp);
  mc_traffic_en = $test$plusargs("traffic") ? '1 : '0;

  // A drift step past the step limit (+trk_step, in taps) brings remainder windows, and the
  // residual is then not judged
  if ($value$plusargs("trk_step=%f", taps)) begin
    for (c = 0; c < NUM_CH; c = c + 1) step_channel(c, taps);
    $display("race: drift stepped by %0.1f taps", taps);
  end else begin
    for (c = 0; c < NUM_CH; c = c + 1) drift_channel(c, DRIFT_MAX);
    trk_residual_on = '1;
  end
  trk_run_us(us);
  trk_require_windows(us / 10);
  for (c = 0; c < NUM_CH; c = c + 1) begin
    $display("race: ch%0d %0d full and %0d remainder programs timed, longest %0d clocks", c,
             race_len_full[c], race_len_rem[c], race_len_max[c]);
    if (race_len_full[c] < us / 10)
      fail($sformatf("ch%0d timed %0d full programs, at least %0d expected", c, race_len_full[c],
                     us / 10));
    if (taps != 0.0 && race_len_rem[c] == 0)
      fail($sformatf("ch%0d timed no remainder program after the drift step", c));
  end
  trk_report();
  race_len_on = 1'b0;
  if (race_len_errors != 0) fail($sformatf("%0d window programs over their bound", race_len_errors));
endtask

task automatic run_race_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "race_wl_abort": test_race_wl_abort();
    "race_wl_reentry": test_race_wl_reentry();
    "race_upd_start": test_race_upd_start();
    "race_trk_len": test_race_trk_len();
    default: fail($sformatf("unknown test '%0s'", name));
  endcase
endtask
