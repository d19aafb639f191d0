// Refresh owed in warm starts

module pgw_owed_chk #(
    parameter integer NUM_CH = 4,
    parameter integer NUM_RANK = 2,
    parameter integer PHASES = 4,
    parameter integer CA_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [15:0] paddr,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [31:0] pwdata,
    input wire pready,
    input wire pslverr,
    input wire [NUM_CH-1:0] mc_dfi_init_start,
    input wire [NUM_CH-1:0] mc_dfi_frequency,
    input wire [NUM_CH-1:0] mc_dfi_init_complete,
    input wire [NUM_CH*PHASES*CA_W-1:0] phy_dfi_address,
    input wire [NUM_CH*PHASES*NUM_RANK-1:0] phy_dfi_cs,
    input wire [NUM_CH*PHASES*NUM_RANK-1:0] phy_dfi_cke,
    input wire [NUM_CH-1:0] phy_dfi_reset_n,
    input wire clk_sp_cur
);

  `include "pgw_regs.vh"

  localparam integer CMD_W = PHASES * NUM_RANK;
  localparam integer REF_POSTPONE_ENTRY = 'hB0;
  localparam integer COUNT_MAX = 255;

  localparam integer REF_PULLIN_ENTRY = 'hB3;

  bit enabled;
  initial enabled = $test$plusargs("owed_chk");

  // State of one run per channel
  bit running[NUM_CH];
  bit start_seen[NUM_CH];
  bit restarting[NUM_CH];
  bit cold[NUM_CH];
  bit decided[NUM_CH];
  bit reset_seen[NUM_CH];
  integer restarts[NUM_CH];
  integer quarter[NUM_CH];
  integer run_start[NUM_CH];
  integer count[NUM_CH][NUM_RANK];
  integer owed_max[NUM_CH][NUM_RANK];
  integer owed_max_cycle[NUM_CH][NUM_RANK];
  integer ahead_max[NUM_CH][NUM_RANK];
  integer refs[NUM_CH][NUM_RANK];
  integer run_refs[NUM_CH][NUM_RANK];
  bit over_reported[NUM_CH][NUM_RANK];
  bit ahead_reported[NUM_CH][NUM_RANK];
  real exact[NUM_CH][NUM_RANK];
  real exact_max[NUM_CH][NUM_RANK];

  // Start rules, from the register writes and the device initializations seen on the PHY side
  bit table_valid;
  bit step_en_init;
  bit cold_mark[NUM_CH];
  bit dev_done[NUM_CH];
  bit zq_latched[NUM_CH][NUM_RANK];
  bit mpc_open[NUM_CH][NUM_RANK];
  bit mpc_op_high[NUM_CH][NUM_RANK];
  integer done_at[NUM_CH];
  bit accept_pending[NUM_CH];
  bit accept_start_q[NUM_CH];
  bit start_sp[NUM_CH];
  bit run_sp[NUM_CH];
  bit in_change[NUM_CH];
  bit fallback_init[NUM_CH];
  bit dev_reset_q[NUM_CH];
  bit next_cold[NUM_CH];
  string next_reason[NUM_CH];
  bit rule_cold[NUM_CH];
  bit tail[NUM_CH];
  integer cycle;
  integer warm_runs;
  integer cold_runs;
  integer restarts_seen;
  integer fallback_restarts;
  integer errors;

  // Worst quarter count and worst credit of every warm run, over the whole test
  integer worst_quarters;
  integer worst_ahead;

  initial begin
    cycle = 0;
    warm_runs = 0;
    cold_runs = 0;
    restarts_seen = 0;
    fallback_restarts = 0;
    errors = 0;
    worst_quarters = 0;
    worst_ahead = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      running[c] = 1'b0;
      start_seen[c] = 1'b0;
      restarting[c] = 1'b0;
    end
    clear_rules();
  end

  // Forget every mark and device initialization at reset
  task automatic clear_rules();
    /*verilator no_inline_task*/
    table_valid = 1'b0;
    step_en_init = PGW_RST_STEP_EN[0];
    for (int c = 0; c < NUM_CH; c++) begin
      cold_mark[c] = 1'b0;
      accept_pending[c] = 1'b0;
      accept_start_q[c] = 1'b0;
      next_cold[c] = 1'b1;
      next_reason[c] = "the first start after reset";
      rule_cold[c] = 1'b1;
      tail[c] = 1'b0;
      start_sp[c] = 1'b0;
      run_sp[c] = 1'b0;
      in_change[c] = 1'b0;
      fallback_init[c] = 1'b0;
      dev_reset_q[c] = 1'b1;
      clear_init(c);
    end
  endtask

  // Take the devices of a channel as not initialized
  task automatic clear_init(input integer c);
    /*verilator no_inline_task*/
    dev_done[c] = 1'b0;
    done_at[c] = -1;
    for (int r = 0; r < NUM_RANK; r++) begin
      zq_latched[c][r] = 1'b0;
      mpc_open[c][r] = 1'b0;
    end
  endtask

  // Judge a start at its acceptance by the start rules, and consume the channel's cold mark
  task automatic accept_start(input integer c);
    /*verilator no_inline_task*/
    accept_pending[c] = 1'b0;
    run_sp[c] = start_sp[c];
    in_change[c] = (start_sp[c] != clk_sp_cur);

    // Let the reset fallback's device initialization end first, so its devices count as initialized
    if (!dev_done[c] && !fallback_init[c]) begin
      next_cold[c] = 1'b1;
      next_reason[c] = "its devices have not completed a device initialization since their reset";
    end else if (cold_mark[c] && step_en_init) begin
      next_cold[c] = 1'b1;
      next_reason[c] = "CTRL.COLD_START marked it";
    end else if (!dev_done[c]) begin
      next_cold[c] = 1'b0;
      next_reason[c] = "the reset fallback's device initialization runs to its end first";
      fallback_restarts++;
    end else begin
      next_cold[c] = 1'b0;
      next_reason[c] = cold_mark[c] ? "CTRL.COLD_START marked it with STEP_EN[0] clear" : "no cold mark";
    end
    cold_mark[c] = 1'b0;

    // Count the device initialization as started, so that a restart before it completes is cold
    if (next_cold[c]) clear_init(c);
  endtask

  function automatic integer weight_of(input integer f);
    if (f >= 5) return 4;
    if (f == 4) return 2;
    return 1;
  endfunction

  // Count whole refreshes, owed or ahead (negative), rounded toward zero. The block reads MR4 only
  // after its first tick and weighs that tick as 4, so at 1x and 2x the count taken with the MR4
  // weights runs up to three quarters below the block's own, and a part of one REFab either way
  // is current.
  function automatic integer owed_of(input integer value);
    return value / 4;
  endfunction

  function automatic integer limit();
    return integer'(tb_pkg::tbl[REF_POSTPONE_ENTRY] & 'hF);
  endfunction

  function automatic integer pullin();
    return integer'(tb_pkg::tbl[REF_PULLIN_ENTRY] & 'hF);
  endfunction

  // Judge one run when it completes, or a cold run when it starts over
  task automatic close_run(input integer c, input bit complete);
    /*verilator no_inline_task*/
    if (cold[c] != rule_cold[c])
      $display("owed_chk: ch%0d run judged %0s from its commands, %0s by the start rules", c,
               cold[c] ? "cold" : "warm", rule_cold[c] ? "cold" : "warm");
    if (cold[c] && tail[c])
      $display("owed_chk: ch%0d cold run after a restart %0s without a device reset", c,
               complete ? "completed" : "started over");
    for (int r = 0; r < NUM_RANK; r++) begin
      if (cold[c]) begin
        if (run_refs[c][r] != 0) begin
          $error("pgw_owed_chk: ch%0d rank%0d got %0d REFab in a cold start", c, r, run_refs[c][r]);
          errors++;
        end
        continue;
      end
      $display(
          "owed_chk: ch%0d rank%0d warm run %0s of %0d clocks and %0d restarts, %0d REFab, at most %0d owed at cycle %0d (limit %0d), %0d owed at init_complete",
          c, r, complete ? "completed" : "started over", cycle - run_start[c], restarts[c], refs[c][r],
          owed_max[c][r] / 4, owed_max_cycle[c][r], limit(), owed_of(count[c][r]));
      $display(
          "owed: ch%0d rank %0d worst %0d/4 tREFI, most ahead %0d/4 tREFI, %0d/4 tREFI at the %0s, limits %0d owed and %0d ahead, exact worst %0.3f%0s",
          c, r, owed_max[c][r], ahead_max[c][r], count[c][r], complete ? "hand-back" : "restart",
          limit(), pullin(), exact_max[c][r], reset_seen[c] ? ", after a device reset" : "");
      if (owed_max[c][r] > worst_quarters) worst_quarters = owed_max[c][r];
      if (ahead_max[c][r] > worst_ahead) worst_ahead = ahead_max[c][r];

      // Fail a hand-back with a whole refresh owed or a whole refresh of credit left
      if (complete && owed_of(count[c][r]) != 0) begin
        $error("pgw_owed_chk: ch%0d rank%0d at %0d/4 tREFI when init_complete rose at cycle %0d, not zero (%0s)",
               c, r, count[c][r], cycle, count[c][r] < 0 ? "still ahead" : "refresh owed");
        errors++;
      end
    end
    if (cold[c]) cold_runs++;
    else warm_runs++;
  endtask

  // Count a run from zero
  task automatic open_run(input integer c);
    /*verilator no_inline_task*/
    running[c] = 1'b1;
    cold[c] = 1'b0;
    decided[c] = 1'b0;
    tail[c] = 1'b0;
    reset_seen[c] = 1'b0;
    restarts[c] = 0;
    quarter[c] = 0;
    run_start[c] = cycle;
    for (int r = 0; r < NUM_RANK; r++) begin
      count[c][r] = 0;
      owed_max[c][r] = 0;
      owed_max_cycle[c][r] = cycle;
      ahead_max[c][r] = 0;
      refs[c][r] = 0;
      run_refs[c][r] = 0;
      over_reported[c][r] = 1'b0;
      ahead_reported[c][r] = 1'b0;
      exact[c][r] = 0.0;
      exact_max[c][r] = 0.0;
    end
  endtask

  // Log a restart with the count that it carries
  task automatic log_restart(input integer c, input string where);
    /*verilator no_inline_task*/
    string counts;
    counts = cold[c] ? " counting from zero at the fall" : "";
    for (int r = 0; r < NUM_RANK && !cold[c]; r++)
      counts = {counts, $sformatf(" rank%0d %0d/4 tREFI", r, count[c][r])};
    $display("owed_chk: ch%0d restart %0s at cycle %0d of a %0s run,%0s", c, where, cycle,
             cold[c] ? "cold" : "warm", counts);
  endtask

  // Take a register write that the block completed without refusal
  task automatic watch_writes();
    /*verilator no_inline_task*/
    if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1 &&
        pslverr === 1'b0) begin
      if (paddr[15:2] == PGW_REG_CTRL[15:2]) begin
        table_valid = pwdata[PGW_CTRL_TABLE_VALID];
        if (pwdata[PGW_CTRL_COLD_START]) for (int c = 0; c < NUM_CH; c++) cold_mark[c] = 1'b1;
      end
      if (paddr[15:2] == PGW_REG_STEP_EN[15:2]) step_en_init = pwdata[0];
    end
  endtask

  // Follow the device initialization of every channel from its ZQ latch commands. A device
  // reset starts it over, and it completes T_ZQLAT after the latch of the last rank.
  task automatic watch_init();
    /*verilator no_inline_task*/
    reg [CA_W-1:0] ca;
    integer op;
    for (int c = 0; c < NUM_CH; c++) begin
      if (phy_dfi_reset_n[c] !== 1'b1) begin
        clear_init(c);
        continue;
      end

      // Decode each MPC from its first cycle (CS and CKE high, CA[4:0] low) and the next phase
      for (int p = 0; p < PHASES; p++) begin
        ca = phy_dfi_address[(c*PHASES+p)*CA_W+:CA_W];
        for (int r = 0; r < NUM_RANK; r++) begin
          if (mpc_open[c][r]) begin
            mpc_open[c][r] = 1'b0;
            op = integer'({mpc_op_high[c][r], ca});
            if (op == tb_pkg::tbl_mpc(tb_pkg::MPC_ZQ_LATCH)) zq_latched[c][r] = 1'b1;
          end else if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
                       phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 && ca[4:0] === 5'b00000) begin
            mpc_open[c][r] = 1'b1;
            mpc_op_high[c][r] = ca[5];
          end
        end
      end

      // Complete the initialization once every rank has latched
      if (!dev_done[c] && done_at[c] < 0) begin
        done_at[c] = cycle + tb_pkg::tbl_timing(clk_sp_cur ? 1 : 0, tb_pkg::T_ZQLAT);
        for (int r = 0; r < NUM_RANK; r++) if (!zq_latched[c][r]) done_at[c] = -1;
      end
      if (done_at[c] >= 0 && cycle >= done_at[c]) begin
        dev_done[c] = 1'b1;
        done_at[c] = -1;
        fallback_init[c] = 1'b0;
      end
    end
  endtask

  // Take the acceptance of a start in the first clock from its rise in which the channel is in
  // INIT with TABLE_VALID set. A start from MC is therefore taken one clock late, when
  // init_complete has fallen.
  task automatic watch_accept();
    /*verilator no_inline_task*/
    for (int c = 0; c < NUM_CH; c++) begin
      if (mc_dfi_init_start[c] === 1'b1 && !accept_start_q[c]) accept_pending[c] = 1'b1;
      if (mc_dfi_init_start[c] === 1'b1) start_sp[c] = mc_dfi_frequency[c];
      accept_start_q[c] = (mc_dfi_init_start[c] === 1'b1);
      if (accept_pending[c] && table_valid && mc_dfi_init_complete[c] !== 1'b1) begin
        accept_start(c);

        // Judge a run already handed over, which the block accepted after the fall
        if (mc_dfi_init_start[c] !== 1'b1 && !restarting[c]) rule_cold[c] = next_cold[c];
      end
    end
  endtask

  always @(posedge clk) begin : count_owed
    integer q;
    integer w;
    reg [CA_W-1:0] ca;
    bit start_before;
    bit old_cold;
    cycle++;
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        running[c] = 1'b0;
        start_seen[c] = 1'b0;
        restarting[c] = 1'b0;
      end
      clear_rules();
    end else begin
      watch_writes();
      watch_init();
      watch_accept();
    end
    if (rst_n && enabled) begin
      for (int c = 0; c < NUM_CH; c++) begin

        // Take a rise inside an open run as a restart, which keeps the run open. A REFab in the
        // clock of the rise was issued before the block could see it.
        start_before = start_seen[c];
        if (mc_dfi_init_start[c] === 1'b1) begin
          if (!start_seen[c] && running[c] && !restarting[c]) begin
            restarting[c] = 1'b1;
            log_restart(c, "rise");
          end
          start_seen[c] = 1'b1;
        end

        if (mc_dfi_init_start[c] !== 1'b1 && start_seen[c]) begin
          start_seen[c] = 1'b0;

          // Count a new run from zero at a fall that hands the channel over
          if (!restarting[c]) begin
            open_run(c);
            rule_cold[c] = next_cold[c];
            continue;
          end
          restarting[c] = 1'b0;
          restarts[c]++;
          restarts_seen++;
          log_restart(c, "fall");
          if (accept_pending[c]) begin
            $display("owed_chk: ch%0d restart not accepted by its fall, judged at the fall", c);
            accept_start(c);
          end
          old_cold = rule_cold[c];
          $display("owed_chk: ch%0d the run after the restart is %0s, because %0s", c,
                   next_cold[c] ? "cold" : "warm", next_reason[c]);

          // Count from this fall when the run that starts over is cold
          if (old_cold) begin
            cold[c] = 1'b1;
            close_run(c, 1'b0);
            open_run(c);
          end

          // Judge the new run by the start rules. Until the device reset of a new cold run, the
          // old run cleans up and its count goes on.
          cold[c] = next_cold[c];
          rule_cold[c] = next_cold[c];
          decided[c] = 1'b1;
          tail[c] = next_cold[c];
          for (int r = 0; r < NUM_RANK; r++) run_refs[c][r] = 0;
        end
        if (!running[c]) continue;

        // Mark a run that works at a clock other than the one it named as part of a change
        if (clk_sp_cur != run_sp[c]) in_change[c] = 1'b1;

        // Take a device reset of a warm run at the set point 0 clock outside a change as the reset
        // fallback's, since the other resets of a warm run are holds. A reset that follows a rise
        // belongs to the restart's abort and is left out.
        if (dev_reset_q[c] && phy_dfi_reset_n[c] !== 1'b1 && !rule_cold[c] && !tail[c] &&
            !restarting[c] && !accept_pending[c] && clk_sp_cur == 1'b0 && !in_change[c] &&
            !fallback_init[c]) begin
          fallback_init[c] = 1'b1;
          $display("owed_chk: ch%0d device reset of a warm run at cycle %0d, taken as the reset fallback's",
                   c, cycle);
        end

        // Take a run as cold when its devices go into reset before the block sent any command,
        // because a warm run reaches the reset fallback only after a step has failed
        if (phy_dfi_reset_n[c] !== 1'b1) begin
          if (!decided[c]) cold[c] = 1'b1;
          decided[c] = 1'b1;
          reset_seen[c] = 1'b1;
          if (tail[c]) begin
            for (int r = 0; r < NUM_RANK; r++)
              $display("owed_chk: ch%0d rank%0d device reset of the cold run at cycle %0d, at most %0d/4 tREFI owed before it",
                       c, r, cycle, owed_max[c][r]);
            tail[c] = 1'b0;
          end
        end
        for (int p = 0; p < CMD_W; p++) begin
          if (phy_dfi_cs[c*CMD_W+p] === 1'b1) decided[c] = 1'b1;
        end

        // Advance the quarter timer of the clock's set point while the count runs
        q = tb_pkg::tbl_timing(clk_sp_cur ? 1 : 0, tb_pkg::T_REFI) / 4;
        if (q == 0) q = 1;
        if (!cold[c] || tail[c]) begin
          quarter[c]++;
          for (int r = 0; r < NUM_RANK; r++) begin
            w = weight_of(tb_pkg::dev_get(c, r).ref_rate);
            exact[c][r] += real'(w) / real'(4 * q);
          end
          if (quarter[c] >= q) begin
            quarter[c] = 0;
            for (int r = 0; r < NUM_RANK; r++) begin
              count[c][r] += weight_of(tb_pkg::dev_get(c, r).ref_rate);
              if (count[c][r] > COUNT_MAX) count[c][r] = COUNT_MAX;
            end
          end
        end

        // Take every REFab that the PHY sends to a rank with CKE high. One in the cleanup ahead
        // of a cold run's device reset belongs to the old run.
        for (int r = 0; r < NUM_RANK; r++) begin
          for (int p = 0; p < PHASES; p++) begin
            ca = phy_dfi_address[(c*PHASES+p)*CA_W+:CA_W];
            if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
                phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 && ca === 6'b101000) begin
              refs[c][r]++;
              if (!tail[c]) run_refs[c][r]++;
              count[c][r] -= 4;
              exact[c][r] -= 1.0;
              if (mc_dfi_init_start[c] === 1'b1 && start_before) begin
                $error("pgw_owed_chk: ch%0d rank%0d got a REFab at cycle %0d with init_start high past the clock of its rise",
                       c, r, cycle);
                errors++;
              end
            end
          end

          // Clear the count while the devices are in reset, because they then hold no data
          if (phy_dfi_reset_n[c] !== 1'b1) begin
            count[c][r] = 0;
            exact[c][r] = 0.0;
          end
          if (count[c][r] > owed_max[c][r]) begin
            owed_max[c][r] = count[c][r];
            owed_max_cycle[c][r] = cycle;
          end
          if (-count[c][r] > ahead_max[c][r]) ahead_max[c][r] = -count[c][r];
          if (exact[c][r] > exact_max[c][r]) exact_max[c][r] = exact[c][r];

          // Fail in the first clock past either limit
          // Hold the limit only while the devices keep data, which they lose at a reset
          if ((!cold[c] || tail[c]) && !reset_seen[c] && owed_of(count[c][r]) > limit() &&
              !over_reported[c][r]) begin
            $error("pgw_owed_chk: ch%0d rank%0d owes %0d/4 tREFI at cycle %0d, more than the limit of %0d REFab",
                   c, r, count[c][r], cycle, limit());
            over_reported[c][r] = 1'b1;
            errors++;
          end
          if ((!cold[c] || tail[c]) && -owed_of(count[c][r]) > pullin() && !ahead_reported[c][r]) begin
            $error("pgw_owed_chk: ch%0d rank%0d ahead by %0d/4 tREFI at cycle %0d, more than the pull-in limit of %0d REFab",
                   c, r, -count[c][r], cycle, pullin());
            ahead_reported[c][r] = 1'b1;
            errors++;
          end
        end

        // Close the run at init_complete, also when it rises in a high pulse that is then no restart
        if (mc_dfi_init_complete[c] === 1'b1) begin
          if (restarting[c]) $display("owed_chk: ch%0d init_complete at cycle %0d ends the run, the rise was no restart", c, cycle);
          running[c] = 1'b0;
          restarting[c] = 1'b0;
          fallback_init[c] = 1'b0;
          close_run(c, 1'b1);
        end
      end
    end

    // Keep the device reset of every channel for the edge in the next clock
    for (int c = 0; c < NUM_CH; c++) dev_reset_q[c] = (phy_dfi_reset_n[c] === 1'b1);
  end

  final begin
    if (enabled)
      $display("owed_chk: %0d warm runs judged, %0d cold runs, %0d restarts, worst %0d/4 tREFI owed, worst %0d/4 tREFI ahead, %0d errors",
               warm_runs, cold_runs, restarts_seen, worst_quarters, worst_ahead, errors);
  end

endmodule

bind pgw_top pgw_owed_chk #(
    .NUM_CH(NUM_CH),
    .NUM_RANK(NUM_RANK)
) u_owed_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .mc_dfi_init_start(mc_dfi_init_start),
    .mc_dfi_frequency(mc_dfi_frequency),
    .mc_dfi_init_complete(mc_dfi_init_complete),
    .phy_dfi_address(phy_dfi_address),
    .phy_dfi_cs(phy_dfi_cs),
    .phy_dfi_cke(phy_dfi_cke),
    .phy_dfi_reset_n(phy_dfi_reset_n),
    .clk_sp_cur(clk_sp_cur)
);
