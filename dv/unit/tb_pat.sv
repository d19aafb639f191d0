// Pattern unit test

`timescale 1ns / 1ps

module tb_pat #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  localparam real CLK_HALF_NS = 0.938;
  localparam real SETTLE_NS = 0.2;
  localparam integer LANES = 18;
  localparam integer BEATS = 8;
  localparam integer WORD_W = BEATS * LANES;
  localparam integer CNT_W = 4;
  localparam integer FIFO_DEPTH = 8;
  localparam integer MODEL_ID = 0;
  localparam integer DEFAULT_RUNS = 1000;
  localparam integer RESULT_LATENCY_MAX = 4;
  localparam integer STALL_CYCLES = 3000;
  localparam integer CLEAR_QUIET_CYCLES = 12;
  localparam integer RESET_QUIET_CYCLES = 12;
  localparam integer MAX_PRINTED_ERRORS = 200;

  // Reference model
  import "DPI-C" function int pgw_ref_pat_init(
    input int id,
    input int mode,
    input int seed,
    input int lanes,
    input int beats
  );
  import "DPI-C" function int pgw_ref_pat_next_bit(
    input int id,
    input int lane
  );
  import "DPI-C" function int pgw_ref_pat_set_enable(
    input int id,
    input int mask
  );
  import "DPI-C" function int pgw_ref_pat_compare_bit(
    input int id,
    input int lane,
    input int returned
  );
  import "DPI-C" function int pgw_ref_pat_end_trial(input int id);
  import "DPI-C" function int pgw_ref_pat_count(
    input int id,
    input int lane
  );

  reg clk;
  reg rst_n;
  reg pat_start;
  reg pat_clear;
  reg [1:0] pat_mode;
  reg [22:0] pat_seed;
  reg [CNT_W-1:0] pat_trials;
  reg [3:0] pat_beats;
  reg [4:0] pat_lanes;
  reg [LANES-1:0] pat_lane_en;
  wire gen_valid;
  reg gen_ready;
  wire [WORD_W-1:0] gen_data;
  reg cmp_valid;
  reg [WORD_W-1:0] cmp_data;
  wire res_valid;
  wire [LANES*CNT_W-1:0] res_count;
  wire [CNT_W-1:0] res_all_count;

  pgw_pat dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pat_start    (pat_start),
      .pat_clear    (pat_clear),
      .pat_mode     (pat_mode),
      .pat_seed     (pat_seed),
      .pat_trials   (pat_trials),
      .pat_beats    (pat_beats),
      .pat_lanes    (pat_lanes),
      .pat_lane_en  (pat_lane_en),
      .gen_valid    (gen_valid),
      .gen_ready    (gen_ready),
      .gen_data     (gen_data),
      .cmp_valid    (cmp_valid),
      .cmp_data     (cmp_data),
      .res_valid    (res_valid),
      .res_count    (res_count),
      .res_all_count(res_all_count),
      .pat_pair     (1'b0),
      .pat_fixed    (1'b0),
      .pat_fix_pattern(16'h0000),
      .pat_fix_invert(16'h0000)
  );

  // Run state
  int unsigned rng_state;
  int errors;
  longint cycles;
  longint edges;
  int seed;
  int runs;
  int empty_runs;
  int watchdog_cycles;

  // Run configuration
  int cfg_mode;
  int cfg_seed;
  int cfg_trials;
  int cfg_beats;
  int cfg_lanes;
  int eff_beats;
  int eff_lanes;
  reg [LANES-1:0] cfg_enable;
  int ready_percent;
  int delay_min;
  int delay_max;
  int corrupt_percent;
  int garbage_percent;

  // Values driven before the next edge
  reg pre_rst_n;
  reg counts_cleared;
  reg pre_start;
  reg pre_clear;
  reg pre_gen_valid;
  reg pre_gen_ready;
  reg [WORD_W-1:0] pre_gen_data;
  reg pre_cmp_valid;
  reg [WORD_W-1:0] pre_cmp_data;

  // Scoreboard
  int run_index;
  int run_live;
  int gen_count;
  int cmp_count;
  reg [WORD_W-1:0] next_word;
  reg [WORD_W-1:0] used_bits;
  reg [WORD_W-1:0] beat_bits;
  reg [LANES-1:0] lane_bits;
  reg [WORD_W-1:0] ret_word[$];
  reg [LANES-1:0] ret_pass[$];
  longint ret_due[$];
  longint last_due;
  int my_count[LANES];
  int my_all;
  int result_wanted;
  int result_seen;
  int result_missed;
  int dropped;
  longint result_first;
  longint result_last;
  longint progress_edge;

  // Totals
  int total_runs;
  int total_empty;
  int total_cleared;
  int total_resets;
  int total_trials;
  int total_compares;
  int total_corrupt;
  int full_hits;
  int max_ahead;
  int latency_hist[RESULT_LATENCY_MAX+1];
  int mode_runs[4];

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycles = 0;
    watchdog_cycles = 2000000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    while (cycles < longint'(watchdog_cycles)) begin
      @(posedge clk);
      cycles = cycles + 1;
    end
    $display("FATAL: watchdog after %0d cycles", watchdog_cycles);
    $display("TEST FAILED");
    $fatal(1);
  end

  // Draw from a seeded xorshift generator
  `include "tb_unit_rng.svh"

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= MAX_PRINTED_ERRORS) begin
      $display("ERROR %0s (edge %0d, time %0t)", what, edges, $time);
    end else if (errors == MAX_PRINTED_ERRORS + 1) begin
      $display("ERROR further errors are counted but not printed");
    end
  endtask

  function automatic string mode_name(input int mode);
    case (mode)
      0: return "PRBS7";
      1: return "PRBS15";
      2: return "PRBS23";
      default: return "WALK1";
    endcase
  endfunction

  function automatic int mode_width(input int mode);
    case (mode)
      0: return 7;
      1: return 15;
      default: return 23;
    endcase
  endfunction

  // Build the next trial word from the model
  function automatic reg [WORD_W-1:0] model_word();
    reg [WORD_W-1:0] word;
    int beat;
    int lane;
    word = '0;
    for (beat = 0; beat < eff_beats; beat = beat + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        word[beat*LANES+lane] = pgw_ref_pat_next_bit(MODEL_ID, lane) == 1 ? 1'b1 : 1'b0;
      end
    end
    return word;
  endfunction

  // Feed one returned trial to the model and return its passing lanes
  function automatic reg [LANES-1:0] model_compare(input reg [WORD_W-1:0] word);
    int beat;
    int lane;
    int pass;
    for (lane = 0; lane < eff_lanes; lane = lane + 1) begin
      for (beat = 0; beat < eff_beats; beat = beat + 1) begin
        void'(pgw_ref_pat_compare_bit(MODEL_ID, lane, word[beat*LANES+lane] ? 1 : 0));
      end
    end
    pass = pgw_ref_pat_end_trial(MODEL_ID);
    return LANES'(pass);
  endfunction

  // Choose a run configuration
  task automatic pick_config(input int empty);
    int choice;
    int lane;
    int mask;
    cfg_mode = below(4);
    choice   = below(10);
    if (choice == 0) begin
      cfg_seed = 0;
    end else if (choice == 1) begin

      // Make one lane's state zero before its replacement by 1
      lane = below(LANES);
      mask = (1 << mode_width(cfg_mode)) - 1;
      cfg_seed = (37 * lane + 1) & mask;
      if (below(2) == 0) begin
        cfg_seed = cfg_seed | (int'(draw()) & ~mask & 32'h007F_FFFF);
      end
    end else begin
      cfg_seed = int'(draw() & 32'h007F_FFFF);
    end
    choice = below(10);
    cfg_trials = empty != 0 ?
        0 : (choice == 0 && empty_runs != 0 ? 0 : (choice < 3 ? 15 : between(1, 15)));
    choice = below(10);
    cfg_beats = choice == 0 ? 0 : (choice < 3 ? 1 : (choice < 5 ? 8 : between(0, 15)));
    choice = below(10);
    cfg_lanes = choice == 0 ? 0 : (choice < 3 ? 6 : (choice < 5 ? 18 : between(0, 31)));
    eff_beats = cfg_beats == 0 ? 1 : (cfg_beats > BEATS ? BEATS : cfg_beats);
    eff_lanes = cfg_lanes == 0 ? 1 : (cfg_lanes > LANES ? LANES : cfg_lanes);
    choice = below(10);
    cfg_enable = choice < 3 ? {LANES{1'b1}} : (choice == 3 ? '0 : LANES'(draw()));
    ready_percent = below(3) == 0 ? 100 : between(10, 90);
    choice = below(4);
    delay_min = 1;
    delay_max = choice == 0 ? 1 : (choice == 1 ? between(1, 4) : between(5, 40));
    if (below(5) == 0) begin
      delay_min = between(1, delay_max);
    end
    choice = below(5);
    corrupt_percent = choice == 0 ? 0 : (choice == 1 ? 100 : between(10, 60));
    garbage_percent = below(2) == 0 ? 0 : between(20, 100);
  endtask

  // Drive the configuration inputs
  task automatic drive_config();
    pat_mode = 2'(cfg_mode);
    pat_seed = 23'(cfg_seed);
    pat_trials = CNT_W'(cfg_trials);
    pat_beats = 4'(cfg_beats);
    pat_lanes = 5'(cfg_lanes);
    pat_lane_en = cfg_enable;
  endtask

  // Mark the bits that the run compares
  task automatic mark_used_bits();
    int beat;
    int lane;
    used_bits = '0;
    beat_bits = '0;
    lane_bits = '0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_bits[lane] = lane < eff_lanes ? 1'b1 : 1'b0;
      for (beat = 0; beat < eff_beats; beat = beat + 1) begin
        used_bits[beat*LANES+lane] = lane_bits[lane];
        beat_bits[beat*LANES+lane] = 1'b1;
      end
    end
  endtask

  // Forget the live run
  task automatic drop_run();
    run_live = 0;
    dropped = 1;
    result_wanted = 0;
    ret_word.delete();
    ret_pass.delete();
    ret_due.delete();
  endtask

  // Return a trial later, with some lanes and unused bits corrupted
  task automatic schedule_return(input reg [WORD_W-1:0] word);
    reg [WORD_W-1:0] returned;
    reg [LANES-1:0] pass;
    reg [BEATS-1:0] flips;
    int lane;
    int beat;
    longint due;
    returned = word;
    pass = lane_bits;
    if (below(100) < corrupt_percent) begin
      for (lane = 0; lane < eff_lanes; lane = lane + 1) begin
        if (below(3) == 0) begin
          pass[lane] = 1'b0;

          // Flip at least one of the lane's beats
          flips = BEATS'(draw()) & BEATS'((1 << eff_beats) - 1);
          if (flips == '0) begin
            flips[below(eff_beats)] = 1'b1;
          end
          for (beat = 0; beat < eff_beats; beat = beat + 1) begin
            if (flips[beat]) begin
              returned[beat*LANES+lane] = ~returned[beat*LANES+lane];
            end
          end
        end
      end
      if (pass != lane_bits) begin
        total_corrupt = total_corrupt + 1;
      end
    end
    if (below(100) < garbage_percent) begin
      returned = returned ^ (WORD_W'({draw(), draw(), draw(), draw(), draw()}) & ~used_bits);
    end
    due = edges + longint'(between(delay_min, delay_max));
    if (due <= last_due) begin
      due = last_due + 1;
    end
    last_due = due;
    ret_word.push_back(returned);
    ret_pass.push_back(pass);
    ret_due.push_back(due);
  endtask

  // Report the first differing bit of two words
  function automatic string word_diff(input reg [WORD_W-1:0] seen, input reg [WORD_W-1:0] expected,
                                      input reg [WORD_W-1:0] mask);
    int bit_index;
    int differ;
    string first;
    differ = 0;
    first  = "";
    for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
      if (mask[bit_index] && seen[bit_index] !== expected[bit_index]) begin
        if (differ == 0) begin
          first = $sformatf(
              "beat %0d lane %0d is %0b, expected %0b",
              bit_index / LANES,
              bit_index % LANES,
              seen[bit_index],
              expected[bit_index]
          );
        end
        differ = differ + 1;
      end
    end
    return $sformatf("%0d bits differ, first %0s", differ, first);
  endfunction

  // Check the counts at a result
  task automatic check_result();
    int lane;
    int seen;
    int model;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      seen  = int'(res_count[lane*CNT_W+:CNT_W]);
      model = lane < eff_lanes ? pgw_ref_pat_count(MODEL_ID, lane) : 0;
      if (lane < eff_lanes && model != my_count[lane]) begin
        fail($sformatf(
             "run %0d lane %0d: model count %0d disagrees with the bench count %0d",
             run_index,
             lane,
             model,
             my_count[lane]
             ));
      end
      if (seen != my_count[lane]) begin
        fail($sformatf(
             "run %0d lane %0d: count %0d, expected %0d", run_index, lane, seen, my_count[lane]));
      end
    end
    seen  = int'(res_all_count);
    model = pgw_ref_pat_count(MODEL_ID, -1);
    if (model != my_all) begin
      fail($sformatf(
           "run %0d: model composite count %0d disagrees with the bench count %0d",
           run_index,
           model,
           my_all
           ));
    end
    if (seen != my_all) begin
      fail($sformatf("run %0d: composite count %0d, expected %0d", run_index, seen, my_all));
    end
  endtask

  // Account for the edge just passed and check the outputs after it
  task automatic observe();
    reg [LANES-1:0] pass;
    reg [LANES-1:0] model_pass;
    reg [WORD_W-1:0] word;
    int lane;
    int ahead;
    int latency;

    // Hold everything while in reset
    if (!pre_rst_n || !rst_n) begin
      counts_cleared = 1'b1;
      if (res_valid !== 1'b0) begin
        fail("res_valid high in reset");
      end
      if (gen_valid !== 1'b0) begin
        fail("gen_valid high in reset");
      end
      return;
    end

    // Check that the counts read zero from a reset or clear to the next start
    if (counts_cleared && !pre_start &&
        (res_count !== {LANES * CNT_W{1'b0}} || res_all_count !== {CNT_W{1'b0}})) begin
      fail("counts not zero after a reset or clear");
    end
    if (pre_clear) begin
      counts_cleared = 1'b1;
    end

    // Take a start
    if (pre_start) begin
      counts_cleared = 1'b0;
      progress_edge = edges;
      // An empty run answers two clocks after its start
      if (cfg_trials == 0) begin
        result_wanted = 1;
        result_first  = edges + 1;
        result_last   = edges + 1;
      end
    end

    // Take a clear
    if (pre_clear) begin
      drop_run();
    end

    // Take a generated trial
    if (pre_gen_valid && pre_gen_ready && !pre_clear) begin
      if (run_live == 0 || gen_count >= cfg_trials || pre_start) begin
        fail($sformatf(
             "run %0d: trial taken outside a run (%0d of %0d generated)",
             run_index,
             gen_count,
             cfg_trials
             ));
      end else begin
        if ((pre_gen_data & beat_bits) !== next_word) begin
          fail($sformatf(
               "run %0d trial %0d: %0s",
               run_index,
               gen_count,
               word_diff(
                   pre_gen_data, next_word, beat_bits
               )
               ));
        end
        schedule_return(next_word);
        gen_count = gen_count + 1;
        total_trials = total_trials + 1;
        progress_edge = edges;
        if (gen_count < cfg_trials) begin
          next_word = model_word();
        end
      end
    end else if (pre_gen_valid && !pre_gen_ready && !pre_clear && !pre_start) begin
      if (gen_valid !== 1'b1 || gen_data !== pre_gen_data) begin
        fail($sformatf(
             "run %0d trial %0d: offered trial withdrawn or changed before it was taken",
             run_index,
             gen_count
             ));
      end
    end

    // Take a returned trial
    if (pre_cmp_valid) begin
      if (ret_word.size() == 0) begin
        fail("bench sent a compare with nothing outstanding");
      end else begin
        word = ret_word.pop_front();
        pass = ret_pass.pop_front();
        void'(ret_due.pop_front());
        if (word !== pre_cmp_data) begin
          fail("bench sent a compare out of order");
        end
        for (lane = 0; lane < eff_lanes; lane = lane + 1) begin
          if (pass[lane]) begin
            my_count[lane] = my_count[lane] + 1;
          end
        end
        if ((~pass & cfg_enable & lane_bits) == '0) begin
          my_all = my_all + 1;
        end
        model_pass = model_compare(pre_cmp_data) & lane_bits;
        if (model_pass != pass) begin
          fail($sformatf(
               "run %0d trial %0d: model pass mask 0x%05h, bench 0x%05h",
               run_index,
               cmp_count,
               model_pass,
               pass
               ));
        end
        cmp_count = cmp_count + 1;
        total_compares = total_compares + 1;
        progress_edge = edges;
        if (cmp_count == cfg_trials) begin
          result_wanted = 1;
          result_first  = edges;
          result_last   = edges + RESULT_LATENCY_MAX - 1;
        end
      end
    end

    // Check how far generation runs ahead
    ahead = gen_count - cmp_count;
    if (run_live != 0 && ahead > FIFO_DEPTH) begin
      fail($sformatf("run %0d: %0d trials generated ahead of the compares", run_index, ahead));
    end
    if (run_live != 0 && ahead == FIFO_DEPTH && pre_gen_valid && pre_gen_ready) begin
      full_hits = full_hits + 1;
    end
    if (run_live != 0 && ahead > max_ahead) begin
      max_ahead = ahead;
    end

    // Check the result flag
    if (res_valid === 1'b1) begin
      if (result_wanted != 0 && result_seen == 0 && edges >= result_first &&
          edges <= result_last) begin
        latency = int'(edges - result_first);
        latency_hist[latency] = latency_hist[latency] + 1;
        check_result();
        result_seen = 1;
        run_live = 0;
      end else if (dropped != 0) begin
        fail($sformatf("res_valid after the clear or reset of run %0d", run_index));
      end else if (result_seen != 0) begin
        fail($sformatf("run %0d: second res_valid", run_index));
      end else if (run_live != 0) begin
        fail($sformatf(
             "run %0d: res_valid after %0d of %0d compares", run_index, cmp_count, cfg_trials));
      end else begin
        fail($sformatf("res_valid with no run (after run %0d)", run_index));
      end
    end else if (res_valid !== 1'b0) begin
      fail("res_valid unknown");
    end
    if (result_wanted != 0 && result_seen == 0 && result_missed == 0 && edges >= result_last) begin
      fail($sformatf(
           "run %0d: no res_valid within %0d clocks of the %0s",
           run_index,
           1 + result_last - result_first,
           cfg_trials == 0 ? "start" : "last compare"
           ));
      result_missed = 1;
      run_live = 0;
    end

    // Check that nothing is offered outside a run
    if (gen_valid === 1'b1 && (run_live == 0 || gen_count >= cfg_trials)) begin
      fail($sformatf(
           "run %0d: gen_valid with %0s",
           run_index,
           run_live == 0 ? "no live run" : "every trial generated"
           ));
    end else if (gen_valid !== 1'b1 && gen_valid !== 1'b0) begin
      fail("gen_valid unknown");
    end
  endtask

  // Sample what the next edge takes, wait for it and check the result
  task automatic tick();
    #(SETTLE_NS);
    pre_rst_n = rst_n;
    pre_start = pat_start;
    pre_clear = pat_clear;
    pre_gen_valid = gen_valid;
    pre_gen_ready = gen_ready;
    pre_gen_data = gen_data;
    pre_cmp_valid = cmp_valid;
    pre_cmp_data = cmp_data;
    @(negedge clk);
    edges = edges + 1;
    observe();
  endtask

  // Drive the stimulus for the next edge
  task automatic drive_idle();
    pat_start = 1'b0;
    pat_clear = 1'b0;
    gen_ready = below(2) == 0 ? 1'b1 : 1'b0;
    cmp_valid = 1'b0;
    cmp_data  = WORD_W'({draw(), draw(), draw(), draw(), draw()});
  endtask

  task automatic drive_run();
    pat_start = 1'b0;
    pat_clear = 1'b0;
    gen_ready = (run_live != 0 && below(100) < ready_percent) ? 1'b1 : 1'b0;
    if (ret_due.size() != 0 && ret_due[0] <= edges + 1) begin
      cmp_valid = 1'b1;
      cmp_data  = ret_word[0];
    end else begin
      cmp_valid = 1'b0;
      cmp_data  = WORD_W'({draw(), draw(), draw(), draw(), draw()});
    end
  endtask

  // Idle for some clocks, checking that nothing moves
  task automatic idle(input int clocks);
    repeat (clocks) begin
      drive_idle();
      tick();
    end
  endtask

  // Hold reset for some clocks
  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    drop_run();
    total_resets = total_resets + 1;
    repeat (clocks) begin
      drive_idle();
      tick();
    end
    rst_n = 1'b1;
  endtask

  // Run one trial run, ended early by a positive clear_after or reset_after
  task automatic run_one(input int index, input int clear_after, input int reset_after);
    int lane;
    int ended;
    int errors_before;
    int quiet;
    longint began;
    run_index = index;
    errors_before = errors;
    mark_used_bits();
    $display(
        "tb_pat: run %0d: %0s seed 0x%06h N %0d B %0d L %0d lanes 0x%05h ready %0d%% delay %0d-%0d corrupt %0d%%%0s%0s",
        index, mode_name(cfg_mode), cfg_seed, cfg_trials, cfg_beats, cfg_lanes, cfg_enable,
        ready_percent, delay_min, delay_max, corrupt_percent, clear_after > 0 ? $sformatf
        (" clear after %0d", clear_after) : "", reset_after > 0 ? $sformatf(" reset after %0d",
                                                                            reset_after) : "");

    // Start the model
    void'(pgw_ref_pat_init(MODEL_ID, cfg_mode, cfg_seed, cfg_lanes, cfg_beats));
    void'(pgw_ref_pat_set_enable(MODEL_ID, int'(cfg_enable)));
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      my_count[lane] = 0;
    end
    my_all = 0;
    gen_count = 0;
    cmp_count = 0;
    result_wanted = 0;
    result_seen = 0;
    result_missed = 0;
    dropped = 0;
    last_due = edges;
    ret_word.delete();
    ret_pass.delete();
    ret_due.delete();
    if (cfg_trials > 0) begin
      next_word = model_word();
    end
    mode_runs[cfg_mode] = mode_runs[cfg_mode] + 1;

    // Pulse start
    drive_config();
    pat_start = 1'b1;
    pat_clear = 1'b0;
    gen_ready = below(2) == 0 ? 1'b1 : 1'b0;
    cmp_valid = 1'b0;
    run_live = 1;
    began = edges;
    tick();

    // Serve the run
    ended = 0;
    while (ended == 0) begin
      drive_run();
      if (clear_after > 0 && run_live != 0 && gen_count + cmp_count >= clear_after) begin
        pat_clear = 1'b1;
        gen_ready = below(2) == 0 ? 1'b1 : 1'b0;
        cmp_valid = 1'b0;
        total_cleared = total_cleared + 1;
        $display("tb_pat: run %0d: clear after %0d trials and %0d compares", index, gen_count,
                 cmp_count);
        tick();
        idle(CLEAR_QUIET_CYCLES);
        ended = 1;
      end else if (reset_after > 0 && run_live != 0 && gen_count + cmp_count >= reset_after) begin
        $display("tb_pat: run %0d: reset after %0d trials and %0d compares", index, gen_count,
                 cmp_count);
        apply_reset(between(1, 3));
        quiet = below(2) == 0 ? 0 : RESET_QUIET_CYCLES;
        idle(quiet);
        ended = 1;
      end else begin
        tick();
        if (result_seen != 0 || result_missed != 0) begin
          ended = 1;
        end else if (edges - progress_edge > STALL_CYCLES) begin
          fail($sformatf(
               "run %0d: stalled after %0d trials and %0d compares", index, gen_count, cmp_count));
          ended = 1;
        end
      end
    end
    if (result_seen != 0) begin
      total_runs = total_runs + 1;
      if (cfg_trials == 0) begin
        total_empty = total_empty + 1;
      end
    end

    // Reset the unit after a failed run so that the next one means something
    if (errors != errors_before) begin
      $display("tb_pat: run %0d: %0d errors, resetting the unit", index, errors - errors_before);
      apply_reset(2);
      idle(2);
    end
    $display("tb_pat: run %0d: %0s after %0d clocks, %0d trials, composite %0d", index,
             result_seen != 0 ? "done" : "ended", edges - began, gen_count, my_all);
  endtask

  // Tests
  initial begin
    int index;
    int clear_after;
    int reset_after;
    int choice;
    int latency;
    errors = 0;
    edges = 0;
    total_runs = 0;
    total_empty = 0;
    total_cleared = 0;
    total_resets = 0;
    total_trials = 0;
    total_compares = 0;
    total_corrupt = 0;
    full_hits = 0;
    max_ahead = 0;
    run_index = 0;
    run_live = 0;
    result_wanted = 0;
    result_seen = 0;
    result_missed = 0;
    dropped = 0;
    for (latency = 0; latency <= RESULT_LATENCY_MAX; latency = latency + 1) begin
      latency_hist[latency] = 0;
    end
    for (choice = 0; choice < 4; choice = choice + 1) begin
      mode_runs[choice] = 0;
    end
    seed = 1;
    runs = DEFAULT_RUNS;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("runs=%d", runs));
    empty_runs = 1;
    void'($value$plusargs("empty_runs=%d", empty_runs));
    rng_state = 32'h9E3779B9 ^ (int'(seed) * 32'h01000193);
    if (rng_state == 0) begin
      rng_state = 1;
    end
    $display("tb_pat: seed %0d, %0d runs%0s, build NUM_CH=%0d NUM_RANK=%0d", seed, runs,
             empty_runs != 0 ? "" : " without empty runs", NUM_CH, NUM_RANK);

    // Reset with random inputs, then start in the first clock after it
    rst_n = 1'b0;
    pat_start = 1'b0;
    pat_clear = 1'b0;
    pat_mode = '0;
    pat_seed = '0;
    pat_trials = '0;
    pat_beats = '0;
    pat_lanes = '0;
    pat_lane_en = '0;
    gen_ready = 1'b0;
    cmp_valid = 1'b0;
    cmp_data = '0;
    #(SETTLE_NS);
    @(negedge clk);
    apply_reset(4);
    $display("tb_pat: start in the first clock after reset");
    pick_config(0);
    cfg_trials = between(1, 15);
    run_one(0, 0, 0);

    // Reset and idle, then an empty run right after reset
    apply_reset(3);
    $display("tb_pat: idle after reset");
    idle(RESET_QUIET_CYCLES);
    apply_reset(2);
    pick_config(empty_runs);
    run_one(1, 0, 0);

    // Clear while idle
    $display("tb_pat: clear while idle");
    drive_idle();
    pat_clear = 1'b1;
    gen_ready = 1'b0;
    tick();
    idle(CLEAR_QUIET_CYCLES);

    // Random runs, some cleared or reset part way
    for (index = 2; index < runs; index = index + 1) begin
      pick_config(0);
      clear_after = 0;
      reset_after = 0;
      choice = below(12);
      if (cfg_trials > 0 && (index == 3 || choice == 0)) begin
        clear_after = between(1, 2 * cfg_trials - 1);
      end else if (cfg_trials > 0 && (index == 5 || choice == 1)) begin
        reset_after = between(1, 2 * cfg_trials - 1);
      end
      run_one(index, clear_after, reset_after);

      // Leave a gap, a clear or nothing before the next start
      choice = below(8);
      if (choice == 0) begin
        drive_idle();
        pat_clear = 1'b1;
        gen_ready = 1'b0;
        tick();
      end else if (choice < 4) begin
        idle(between(1, 6));
      end
    end

    $display("tb_pat: %0d runs with a result (%0d empty), %0d cleared, %0d resets", total_runs,
             total_empty, total_cleared, total_resets);
    $display("tb_pat: %0d trials, %0d compares, %0d corrupted, FIFO full %0d times, most ahead %0d",
             total_trials, total_compares, total_corrupt, full_hits, max_ahead);
    $display("tb_pat: runs per mode PRBS7 %0d PRBS15 %0d PRBS23 %0d WALK1 %0d", mode_runs[0],
             mode_runs[1], mode_runs[2], mode_runs[3]);
    for (latency = 0; latency <= RESULT_LATENCY_MAX; latency = latency + 1) begin
      if (latency_hist[latency] != 0) begin
        $display("tb_pat: %0d results %0d clocks after the last compare or start",
                 latency_hist[latency], latency + 1);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_pat: %0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
