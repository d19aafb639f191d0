// Refresh owed in warm starts

module pgw_owed_chk #(
    parameter integer NUM_CH = 4,
    parameter integer NUM_RANK = 2,
    parameter integer PHASES = 4,
    parameter integer CA_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_CH-1:0] mc_dfi_init_start,
    input wire [NUM_CH-1:0] mc_dfi_init_complete,
    input wire [NUM_CH*PHASES*CA_W-1:0] phy_dfi_address,
    input wire [NUM_CH*PHASES*NUM_RANK-1:0] phy_dfi_cs,
    input wire [NUM_CH*PHASES*NUM_RANK-1:0] phy_dfi_cke,
    input wire [NUM_CH-1:0] phy_dfi_reset_n,
    input wire clk_sp_cur
);

  localparam integer CMD_W = PHASES * NUM_RANK;
  localparam integer REF_POSTPONE_ENTRY = 'hB0;
  localparam integer COUNT_MAX = 255;

  localparam integer REF_PULLIN_ENTRY = 'hB3;

  bit enabled;
  initial enabled = $test$plusargs("owed_chk");

  // State of one run per channel
  bit running[NUM_CH];
  bit start_seen[NUM_CH];
  bit cold[NUM_CH];
  bit commanded[NUM_CH];
  bit reset_seen[NUM_CH];
  integer quarter[NUM_CH];
  integer run_start[NUM_CH];
  integer count[NUM_CH][NUM_RANK];
  integer owed_max[NUM_CH][NUM_RANK];
  integer owed_max_cycle[NUM_CH][NUM_RANK];
  integer ahead_max[NUM_CH][NUM_RANK];
  integer refs[NUM_CH][NUM_RANK];
  bit over_reported[NUM_CH][NUM_RANK];
  bit ahead_reported[NUM_CH][NUM_RANK];
  real exact[NUM_CH][NUM_RANK];
  real exact_max[NUM_CH][NUM_RANK];
  integer cycle;
  integer warm_runs;
  integer errors;

  // Worst quarter count and worst credit of every warm run, over the whole test
  integer worst_quarters;
  integer worst_ahead;

  initial begin
    cycle = 0;
    warm_runs = 0;
    errors = 0;
    worst_quarters = 0;
    worst_ahead = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      running[c] = 1'b0;
      start_seen[c] = 1'b0;
    end
  end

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

  // Judge one run when it completes or starts over
  task automatic close_run(input integer c, input bit complete);
    /*verilator no_inline_task*/
    for (int r = 0; r < NUM_RANK; r++) begin
      if (cold[c]) begin
        if (refs[c][r] != 0) begin
          $error("pgw_owed_chk: ch%0d rank%0d got %0d REFab in a cold start", c, r, refs[c][r]);
          errors++;
        end
        continue;
      end
      $display(
          "owed_chk: ch%0d rank%0d warm run %0s of %0d clocks, %0d REFab, at most %0d owed at cycle %0d (limit %0d), %0d owed at init_complete",
          c, r, complete ? "completed" : "started over", cycle - run_start[c], refs[c][r], owed_max[c][r] / 4,
          owed_max_cycle[c][r], limit(), owed_of(count[c][r]));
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
    if (!cold[c]) warm_runs++;
  endtask

  always @(posedge clk) begin : count_owed
    integer q;
    integer w;
    reg [CA_W-1:0] ca;
    cycle++;
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        running[c] = 1'b0;
        start_seen[c] = 1'b0;
      end
    end else if (enabled) begin
      for (int c = 0; c < NUM_CH; c++) begin

        // Start a run in the first clock with init_start low after it was high
        if (mc_dfi_init_start[c] === 1'b1) begin
          if (running[c]) close_run(c, 1'b0);
          start_seen[c] = 1'b1;
          running[c] = 1'b0;
        end else if (start_seen[c]) begin
          start_seen[c] = 1'b0;
          running[c] = 1'b1;
          cold[c] = 1'b0;
          commanded[c] = 1'b0;
          reset_seen[c] = 1'b0;
          quarter[c] = 0;
          run_start[c] = cycle;
          for (int r = 0; r < NUM_RANK; r++) begin
            count[c][r] = 0;
            owed_max[c][r] = 0;
            owed_max_cycle[c][r] = cycle;
            ahead_max[c][r] = 0;
            refs[c][r] = 0;
            over_reported[c][r] = 1'b0;
            ahead_reported[c][r] = 1'b0;
            exact[c][r] = 0.0;
            exact_max[c][r] = 0.0;
          end
          continue;
        end
        if (!running[c]) continue;

        // Take a run as cold when its devices go into reset before the block sent any command,
        // because a warm run reaches the reset fallback only after a step has failed
        if (phy_dfi_reset_n[c] !== 1'b1) begin
          if (!commanded[c] && !reset_seen[c]) cold[c] = 1'b1;
          reset_seen[c] = 1'b1;
        end
        for (int p = 0; p < CMD_W; p++) begin
          if (phy_dfi_cs[c*CMD_W+p] === 1'b1) commanded[c] = 1'b1;
        end

        // Advance the quarter timer of the clock's set point
        q = tb_pkg::tbl_timing(clk_sp_cur ? 1 : 0, tb_pkg::T_REFI) / 4;
        if (q == 0) q = 1;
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

        // Take every REFab that the PHY sends to a rank with CKE high
        for (int r = 0; r < NUM_RANK; r++) begin
          for (int p = 0; p < PHASES; p++) begin
            ca = phy_dfi_address[(c*PHASES+p)*CA_W+:CA_W];
            if (phy_dfi_cs[c*CMD_W+p*NUM_RANK+r] === 1'b1 &&
                phy_dfi_cke[c*CMD_W+p*NUM_RANK+r] === 1'b1 && ca === 6'b101000) begin
              refs[c][r]++;
              count[c][r] -= 4;
              exact[c][r] -= 1.0;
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
          if (!cold[c] && !reset_seen[c] && owed_of(count[c][r]) > limit() && !over_reported[c][r]) begin
            $error("pgw_owed_chk: ch%0d rank%0d owes %0d/4 tREFI at cycle %0d, more than the limit of %0d REFab",
                   c, r, count[c][r], cycle, limit());
            over_reported[c][r] = 1'b1;
            errors++;
          end
          if (!cold[c] && -owed_of(count[c][r]) > pullin() && !ahead_reported[c][r]) begin
            $error("pgw_owed_chk: ch%0d rank%0d ahead by %0d/4 tREFI at cycle %0d, more than the pull-in limit of %0d REFab",
                   c, r, -count[c][r], cycle, pullin());
            ahead_reported[c][r] = 1'b1;
            errors++;
          end
        end

        if (mc_dfi_init_complete[c] === 1'b1) begin
          running[c] = 1'b0;
          close_run(c, 1'b1);
        end
      end
    end
  end

  final begin
    if (enabled)
      $display("owed_chk: %0d warm runs judged, worst %0d/4 tREFI owed, worst %0d/4 tREFI ahead, %0d errors",
               warm_runs, worst_quarters, worst_ahead, errors);
  end

endmodule

bind pgw_top pgw_owed_chk #(
    .NUM_CH(NUM_CH),
    .NUM_RANK(NUM_RANK)
) u_owed_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mc_dfi_init_start(mc_dfi_init_start),
    .mc_dfi_init_complete(mc_dfi_init_complete),
    .phy_dfi_address(phy_dfi_address),
    .phy_dfi_cs(phy_dfi_cs),
    .phy_dfi_cke(phy_dfi_cke),
    .phy_dfi_reset_n(phy_dfi_reset_n),
    .clk_sp_cur(clk_sp_cur)
);
