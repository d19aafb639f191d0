// Eye engine unit test

`timescale 1ns / 1ps

module tb_eye #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  localparam real CLK_HALF_NS = 0.938;
  localparam integer ROWS = 64;
  localparam integer COLS = 128;
  localparam integer WINDOWS = 1024;
  localparam integer ENTRY_W = 16;
  localparam integer TAPS = 5;
  localparam integer TAP_W = 8;
  localparam integer CLEAR_CLOCKS = 256;
  localparam integer JOB_LIMIT_CLOCKS = 20000;
  localparam integer DONE_AFTER_PICK = 18825;
  localparam integer FILL_WINDOW = 300;
  localparam integer STALL_CYCLES = 30000;
  localparam integer MAP_ACK_CYCLES = 64;
  localparam integer MAP_ACK_CLEAR_CYCLES = CLEAR_CLOCKS + 64;
  localparam integer DEFAULT_ROUNDS = 30;
  localparam integer MAX_PRINTED_ERRORS = 200;
  localparam integer ENTRY_EMPTY = 32'h8000;
  localparam integer MAP_ZERO = -2;
  localparam integer MAP_UNKNOWN = -1;

  // Reference model
  import "DPI-C" function int pgw_ref_eye_reset(input int id);
  import "DPI-C" function int pgw_ref_eye_clear(input int id);
  import "DPI-C" function int pgw_ref_eye_row(
    input int id,
    input int row,
    input int entry
  );
  import "DPI-C" function int pgw_ref_eye_entry(
    input int id,
    input int row
  );
  import "DPI-C" function int pgw_ref_eye_run(
    input int id,
    input int trials,
    input int r0,
    input int r1,
    input int r2,
    input int r3,
    input int r4,
    input int k0,
    input int k1,
    input int k2,
    input int k3,
    input int k4,
    input int value_margin,
    input int run_margin,
    input int min
  );
  import "DPI-C" function int pgw_ref_eye_window(
    input int id,
    input int index
  );
  import "DPI-C" function int pgw_ref_eye_result(
    input int id,
    input int what
  );

  reg clk;
  reg rst_n;
  reg [NUM_CH-1:0] chan_eye_row_we;
  reg [NUM_CH*6-1:0] chan_eye_row_addr;
  reg [NUM_CH*ENTRY_W-1:0] chan_eye_row_data;
  reg [NUM_CH-1:0] chan_eye_row_clear;
  reg [NUM_CH-1:0] chan_eye_req;
  reg [NUM_CH*4-1:0] chan_eye_trials;
  reg [NUM_CH-1:0] chan_eye_cancel;
  wire [NUM_CH-1:0] eye_row_lock;
  wire [NUM_CH-1:0] eye_done;
  wire [5:0] eye_res_row;
  wire [6:0] eye_res_col;
  wire [3:0] eye_res_max;
  wire eye_res_no_eye;
  reg [TAPS*TAP_W-1:0] csr_eye_row_coef;
  reg [TAPS*TAP_W-1:0] csr_eye_col_coef;
  reg [3:0] csr_eye_value_margin;
  reg [6:0] csr_eye_run_margin;
  reg [3:0] csr_eye_min;
  reg csr_eye_map_req;
  reg [9:0] csr_eye_map_addr;
  wire eye_map_ack;
  wire [31:0] eye_map_rdata;
  reg [7:0] csr_eye_rs_addr;
  wire [15:0] eye_rs_rdata;

  pgw_eye #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chan_eye_row_we     (chan_eye_row_we),
      .chan_eye_row_addr   (chan_eye_row_addr),
      .chan_eye_row_data   (chan_eye_row_data),
      .chan_eye_row_clear  (chan_eye_row_clear),
      .chan_eye_req        (chan_eye_req),
      .chan_eye_trials     (chan_eye_trials),
      .chan_eye_cancel     (chan_eye_cancel),
      .eye_row_lock        (eye_row_lock),
      .eye_done            (eye_done),
      .eye_res_row         (eye_res_row),
      .eye_res_col         (eye_res_col),
      .eye_res_max         (eye_res_max),
      .eye_res_no_eye      (eye_res_no_eye),
      .csr_eye_row_coef    (csr_eye_row_coef),
      .csr_eye_col_coef    (csr_eye_col_coef),
      .csr_eye_value_margin(csr_eye_value_margin),
      .csr_eye_run_margin  (csr_eye_run_margin),
      .csr_eye_min         (csr_eye_min),
      .csr_eye_map_req     (csr_eye_map_req),
      .csr_eye_map_addr    (csr_eye_map_addr),
      .eye_map_ack         (eye_map_ack),
      .eye_map_rdata       (eye_map_rdata),
      .csr_eye_rs_addr     (csr_eye_rs_addr),
      .eye_rs_rdata        (eye_rs_rdata)
  );

  // Run state
  int unsigned rng_state;
  int errors;
  longint cycles;
  int seed;
  int rounds;
  int reset_rounds;
  int watchdog_cycles;
  string round_name;

  // Inputs wanted in the next clock
  bit want_req[NUM_CH];
  bit want_cancel[NUM_CH];
  bit want_clear[NUM_CH];
  bit want_we[NUM_CH];
  int want_addr[NUM_CH];
  int want_data[NUM_CH];
  int want_trials[NUM_CH];

  // Expected engine state
  bit queued[NUM_CH];
  longint accept_cycle[NUM_CH];
  int job_trials[NUM_CH];
  int running;
  longint pick_cycle;
  longint clear_end_cycle;
  longint start_cycle;
  int last_served;
  int reads_in_job;
  longint last_progress;

  // Filter settings of the jobs
  int row_taps[TAPS];
  int col_taps[TAPS];
  int value_margin;
  int run_margin;
  int min_max;
  string taps_kind;

  // Results held since the last done
  reg [5:0] held_row;
  reg [6:0] held_col;
  reg [3:0] held_max;
  reg held_no_eye;

  // Row-store read in flight
  int rs_addr_q;
  int rs_expect_q;
  bit rs_valid_q;

  // Map read in flight
  bit map_open;
  int map_index;
  int map_source;
  int map_wait;
  int map_limit;
  bit map_taken;
  bit map_ack_now;
  bit map_hold;
  int map_data;
  int map_background_percent;
  int map_source_now;
  int map_compared;

  // Totals
  int total_jobs;
  int total_cancels;
  int total_running_cancels;
  int total_no_eye;
  int total_ignored;
  int total_windows;
  int total_background_reads;
  int total_rs_reads;
  int total_resets;
  longint longest_job;
  longint shortest_job;

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // Stop a hung run
  initial begin
    longint ticks;
    ticks = 0;
    watchdog_cycles = 20000000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    while (ticks < longint'(watchdog_cycles)) begin
      @(posedge clk);
      ticks = ticks + 1;
    end
    $display("FATAL: watchdog after %0d cycles", watchdog_cycles);
    $display("TEST FAILED");
    $fatal(1);
  end

  // Draw from a seeded xorshift generator
  `include "tb_unit_rng.svh"

  task automatic fail(input string what);
    /*verilator no_inline_task*/
    errors = errors + 1;
    if (errors <= MAX_PRINTED_ERRORS) begin
      $display("ERROR %0s (seed %0d, cycle %0d, time %0t, %0s)", what, seed, cycles, $time,
               round_name);
    end else if (errors == MAX_PRINTED_ERRORS + 1) begin
      $display("ERROR further errors are counted but not printed");
    end
  endtask

  function automatic int any_queued();
    int c;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (queued[c]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int entry(input int left, input int right);
    return (left & 127) | ((right & 127) << 7);
  endfunction

  // Clear every wanted input
  task automatic clear_wants();
    /*verilator no_inline_task*/
    int c;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      want_req[c] = 1'b0;
      want_cancel[c] = 1'b0;
      want_clear[c] = 1'b0;
      want_we[c] = 1'b0;
      want_addr[c] = 0;
      want_data[c] = 0;
      want_trials[c] = 0;
    end
  endtask

  // Compare the filtered map of the model with one window read
  function automatic int window_expected(input int source, input int index);
    if (source == MAP_ZERO) begin
      return 0;
    end
    return pgw_ref_eye_window(source, index);
  endfunction

  // Check one job's result against the model
  task automatic check_done(input int c);
    /*verilator no_inline_task*/
    int row;
    int col;
    int max;
    int no_eye;
    longint length;
    void'(pgw_ref_eye_run(
        c,
        job_trials[c],
        row_taps[0],
        row_taps[1],
        row_taps[2],
        row_taps[3],
        row_taps[4],
        col_taps[0],
        col_taps[1],
        col_taps[2],
        col_taps[3],
        col_taps[4],
        value_margin,
        run_margin,
        min_max
    ));
    row = pgw_ref_eye_result(c, 0);
    col = pgw_ref_eye_result(c, 1);
    max = pgw_ref_eye_result(c, 2);
    no_eye = pgw_ref_eye_result(c, 3);
    if (eye_res_row !== 6'(row) || eye_res_col !== 7'(col) || eye_res_max !== 4'(max) ||
        eye_res_no_eye !== 1'(no_eye)) begin
      fail($sformatf(
           "channel %0d job: row %0d col %0d max %0d no eye %0d, expected row %0d col %0d max %0d no eye %0d",
           c,
           eye_res_row,
           eye_res_col,
           eye_res_max,
           eye_res_no_eye,
           row,
           col,
           max,
           no_eye
           ));
    end
    // The done comes a fixed time after the pick, plus one clock per read during the fill
    length = cycles - start_cycle;
    if (length < longint'(DONE_AFTER_PICK) || length > longint'(DONE_AFTER_PICK + reads_in_job)) begin
      fail($sformatf(
           "channel %0d job took %0d clocks from its pick, expected %0d%0s",
           c,
           length,
           DONE_AFTER_PICK,
           reads_in_job == 0 ? "" : $sformatf(
               " to %0d with %0d debug reads", DONE_AFTER_PICK + reads_in_job, reads_in_job
           )
           ));
    end
    if (length + 1 > longint'(JOB_LIMIT_CLOCKS)) begin
      fail($sformatf(
           "channel %0d job took %0d clocks, over the %0d of the plan",
           c,
           length + 1,
           JOB_LIMIT_CLOCKS
           ));
    end
    if (length > longest_job) begin
      longest_job = length;
    end
    if (length < shortest_job) begin
      shortest_job = length;
    end
    total_jobs = total_jobs + 1;
    if (no_eye != 0) begin
      total_no_eye = total_no_eye + 1;
    end
    $display(
        "tb_eye: job %0d channel %0d N %0d: row %0d col %0d max %0d%0s, best run %0d, %0d tie rows, %0d clocks",
        total_jobs, c, job_trials[c], row, col, max, no_eye != 0 ? " no eye" : "",
        pgw_ref_eye_result(c, 4), pgw_ref_eye_result(c, 7), length);
  endtask

  // Observe the outputs of the clock that has just begun
  task automatic observe();
    /*verilator no_inline_task*/
    int c;
    bit any_done;

    // Take done pulses
    any_done = 1'b0;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (eye_done[c] === 1'b1) begin
        any_done = 1'b1;
        if (!queued[c]) begin
          fail($sformatf("done of channel %0d without a job", c));
        end else if (running != c) begin
          fail($sformatf(
               "done of channel %0d while the round-robin order runs channel %0d", c, running));
          queued[c] = 1'b0;
        end else begin
          check_done(c);
          queued[c] = 1'b0;
          running = -1;
          pick_cycle = cycles;
          last_progress = cycles;
          map_source_now = any_queued() ? MAP_UNKNOWN : c;
        end
      end else if (eye_done[c] !== 1'b0) begin
        fail($sformatf("done of channel %0d is %b", c, eye_done[c]));
      end
    end
    if ($countones(eye_done) > 1) begin
      fail($sformatf("done pulses 0x%0h at once", eye_done));
    end

    // Check the held results
    if (any_done) begin
      held_row = eye_res_row;
      held_col = eye_res_col;
      held_max = eye_res_max;
      held_no_eye = eye_res_no_eye;
    end else if (eye_res_row !== held_row || eye_res_col !== held_col ||
                 eye_res_max !== held_max || eye_res_no_eye !== held_no_eye) begin
      fail($sformatf(
           "results changed to row %0d col %0d max %0d no eye %0d without a done",
           eye_res_row,
           eye_res_col,
           eye_res_max,
           eye_res_no_eye
           ));
      held_row = eye_res_row;
      held_col = eye_res_col;
      held_max = eye_res_max;
      held_no_eye = eye_res_no_eye;
    end

    // Check the locks
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (eye_row_lock[c] !== queued[c]) begin
        fail($sformatf("lock of channel %0d is %b, expected %b", c, eye_row_lock[c], queued[c]));
      end
    end

    // Check the row-store read of the last clock
    if (rs_valid_q) begin
      total_rs_reads = total_rs_reads + 1;
      if (eye_rs_rdata !== 16'(rs_expect_q)) begin
        fail($sformatf(
             "row store channel %0d row %0d reads 0x%04h, expected 0x%04h",
             rs_addr_q >> 6,
             rs_addr_q & 63,
             eye_rs_rdata,
             rs_expect_q
             ));
      end
    end

    // Take a map read
    map_ack_now = eye_map_ack === 1'b1;
    if (eye_map_ack === 1'b1) begin
      if (!map_open) begin
        fail("map read acknowledged without a request");
      end else begin
        map_taken = 1'b1;
        map_data  = int'(eye_map_rdata);
        map_open  = 1'b0;
        if (map_source != MAP_UNKNOWN && map_source_now == map_source) begin
          map_compared = map_compared + 1;
          if (map_data != window_expected(map_source, map_index)) begin
            fail($sformatf(
                 "map window %0d (row %0d, columns %0d to %0d) reads 0x%08h, expected 0x%08h",
                 map_index,
                 map_index >> 4,
                 (map_index & 15) * 8,
                 (map_index & 15) * 8 + 7,
                 map_data,
                 window_expected(
                     map_source, map_index
                 )
                 ));
          end
        end
      end
    end else if (eye_map_ack !== 1'b0) begin
      fail($sformatf("map acknowledge is %b", eye_map_ack));
    end else if (map_open) begin
      map_wait = map_wait + 1;
      if (map_wait > map_limit) begin
        fail($sformatf(
             "map read of window %0d not acknowledged within %0d clocks", map_index, map_limit));
        map_open = 1'b0;
      end
    end
  endtask

  // Pick the next job in round-robin order among jobs accepted before this clock
  task automatic pick_job();
    /*verilator no_inline_task*/
    int c;
    int first;
    int pick;
    if (running >= 0 || cycles < pick_cycle) begin
      return;
    end
    pick = -1;
    for (first = 1; first <= NUM_CH && pick < 0; first = first + 1) begin
      c = (last_served + first) % NUM_CH;
      if (queued[c] && accept_cycle[c] < cycles) begin
        pick = c;
      end
    end
    if (pick >= 0) begin
      running = pick;
      last_served = pick;
      start_cycle = cycles;
      reads_in_job = map_open ? 1 : 0;
      map_source_now = MAP_UNKNOWN;
    end
  endtask

  // Drive the wanted inputs for one clock and observe the next
  task automatic next_clock();
    /*verilator no_inline_task*/
    int c;
    int rs_channel;

    // Name a row-store entry to read, as it stands before this clock's writes
    rs_channel = below(NUM_CH);
    rs_addr_q = rs_channel * ROWS + below(ROWS);
    csr_eye_rs_addr = 8'(rs_addr_q);
    rs_expect_q = pgw_ref_eye_entry(rs_channel, rs_addr_q & 63);
    rs_valid_q = 1'b1;

    // Drive the channels and apply what the engine accepts
    for (c = 0; c < NUM_CH; c = c + 1) begin
      chan_eye_row_we[c] = want_we[c];
      chan_eye_row_addr[c*6+:6] = 6'(want_we[c] ? want_addr[c] : draw());
      chan_eye_row_data[c*ENTRY_W+:ENTRY_W] = ENTRY_W'(want_we[c] ? want_data[c] : draw());
      chan_eye_row_clear[c] = want_clear[c];
      chan_eye_req[c] = want_req[c];
      chan_eye_trials[c*4+:4] = 4'(want_req[c] ? want_trials[c] : draw());
      chan_eye_cancel[c] = want_cancel[c];
      if (!queued[c]) begin
        if (want_clear[c]) begin
          void'(pgw_ref_eye_clear(c));
        end
        if (want_we[c]) begin
          void'(pgw_ref_eye_row(c, want_addr[c], want_data[c]));
        end
        if (want_req[c] && !want_cancel[c]) begin
          queued[c] = 1'b1;
          accept_cycle[c] = cycles;
          job_trials[c] = want_trials[c] & 15;
          map_source_now = MAP_UNKNOWN;
        end
      end else begin
        if (want_clear[c] || want_we[c] || want_req[c]) begin
          total_ignored = total_ignored + 1;
        end
        if (want_cancel[c]) begin
          queued[c] = 1'b0;
          total_cancels = total_cancels + 1;
          last_progress = cycles;
          if (running == c) begin
            total_running_cancels = total_running_cancels + 1;
            $display("tb_eye: cancel of the running job of channel %0d after %0d clocks", c,
                     cycles - start_cycle);
            running = -1;
            pick_cycle = cycles + 1;
          end else begin
            $display("tb_eye: cancel of the queued job of channel %0d", c);
          end
        end
      end
    end
    clear_wants();
    pick_job();

    // Keep a map read open or start a background one, in the clock of an acknowledge only when holding
    if (map_open) begin
      csr_eye_map_req = 1'b1;
    end else if ((!map_ack_now || map_hold) && map_background_percent > 0 && below(
            100
        ) < map_background_percent) begin
      start_map_read(below(WINDOWS));
      total_background_reads = total_background_reads + 1;
    end else begin
      csr_eye_map_req  = 1'b0;
      csr_eye_map_addr = 10'(draw());
    end

    @(negedge clk);
    cycles = cycles + 1;
    observe();
  endtask

  // Open one map read, checked when the map is known
  task automatic start_map_read(input int index);
    /*verilator no_inline_task*/
    map_open = 1'b1;
    map_taken = 1'b0;
    map_index = index;
    map_source = map_source_now;
    map_wait = 0;
    map_limit = cycles <= clear_end_cycle + 4 ? MAP_ACK_CLEAR_CYCLES : MAP_ACK_CYCLES;
    csr_eye_map_req = 1'b1;
    csr_eye_map_addr = 10'(index);
    if (running >= 0 && cycles - start_cycle < FILL_WINDOW) begin
      reads_in_job = reads_in_job + 1;
    end
  endtask

  // Read every map window and compare it with the model
  task automatic check_map(input string why, input int required);
    /*verilator no_inline_task*/
    int index;
    int source;
    int errors_before;
    errors_before = errors;
    source = map_source_now;
    map_compared = 0;
    if (source == MAP_UNKNOWN) begin
      if (required != 0) begin
        fail($sformatf("map check (%0s) while the map is not known", why));
      end else begin
        $display("tb_eye: map check (%0s) left out, the last job to touch the map was cancelled",
                 why);
      end
      return;
    end
    for (index = 0; index < WINDOWS; index = index + 1) begin
      while (map_open || (map_ack_now && !map_hold)) begin
        next_clock();
      end
      start_map_read(index);
      next_clock();
      while (map_open) begin
        next_clock();
      end
      total_windows = total_windows + 1;
      if (!map_taken) begin
        return;
      end
      if (errors - errors_before > 8) begin
        $display("tb_eye: map check (%0s) stopped after %0d errors", why, errors - errors_before);
        return;
      end
    end
    if (map_compared != WINDOWS) begin
      fail($sformatf(
           "map check (%0s) compared %0d of %0d windows, the map changed during the check",
           why,
           map_compared,
           WINDOWS
           ));
    end else begin
      $display("tb_eye: map check (%0s): %0d windows of %0s match", why, map_compared,
               source == MAP_ZERO ? "the cleared map" : $sformatf("channel %0d", source));
    end
  endtask

  // Reset the engine and the expected state
  task automatic reset_engine(input int low_clocks);
    /*verilator no_inline_task*/
    int c;
    rst_n = 1'b0;
    clear_wants();
    chan_eye_row_we = '0;
    chan_eye_row_clear = '0;
    chan_eye_req = '0;
    chan_eye_cancel = '0;
    csr_eye_map_req = 1'b0;
    map_open = 1'b0;
    map_ack_now = 1'b0;
    repeat (low_clocks) @(negedge clk);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      void'(pgw_ref_eye_reset(c));
      queued[c] = 1'b0;
      accept_cycle[c] = 0;
      job_trials[c] = 0;
    end
    running = -1;
    last_served = NUM_CH - 1;
    held_row = '0;
    held_col = '0;
    held_max = '0;
    held_no_eye = 1'b0;
    rs_valid_q = 1'b0;
    map_source_now = MAP_ZERO;
    cycles = cycles + low_clocks;
    rst_n = 1'b1;
    clear_end_cycle = cycles + CLEAR_CLOCKS;
    pick_cycle = clear_end_cycle;
    last_progress = cycles;
    total_resets = total_resets + 1;
    next_clock();
  endtask

  // Run clocks until every job has ended
  task automatic wait_idle();
    /*verilator no_inline_task*/
    while (any_queued()) begin
      next_clock();
      if (cycles - last_progress > STALL_CYCLES) begin
        fail($sformatf("no job ended for %0d clocks, running %0d", STALL_CYCLES, running));
        reset_engine(3);
      end
    end
  endtask

  // Run clocks until the engine runs a job of the given channel
  task automatic wait_running(input int c);
    /*verilator no_inline_task*/
    longint since;
    since = cycles;
    while (running != c && queued[c] && cycles - since < STALL_CYCLES) begin
      next_clock();
    end
  endtask

  // Choose the filter taps and the argmax settings
  task automatic pick_settings();
    /*verilator no_inline_task*/
    int k;
    int kind;
    kind = below(10);
    for (k = 0; k < TAPS; k = k + 1) begin
      row_taps[k] = 0;
      col_taps[k] = 0;
    end
    if (kind < 3) begin
      taps_kind = "default";
      row_taps  = '{4, 16, 24, 16, 4};
      col_taps  = '{4, 16, 24, 16, 4};
    end else if (kind < 5) begin
      taps_kind = "asymmetric";
      row_taps = '{
          between(-20, 10),
          between(0, 30),
          between(10, 50),
          between(-10, 30),
          between(-30, 5)
      };
      col_taps = '{
          between(-30, 5),
          between(-10, 30),
          between(10, 50),
          between(0, 30),
          between(-20, 10)
      };
    end else if (kind < 6) begin
      taps_kind = "sharpening";
      row_taps  = '{-8, -16, between(96, 127), -16, -8};
      col_taps  = '{between(-16, 0), -8, between(80, 127), -8, between(-16, 0)};
    end else if (kind < 7) begin
      taps_kind = "identity";
      row_taps  = '{0, 0, 64, 0, 0};
      col_taps  = '{0, 0, 64, 0, 0};
      if (below(2) == 0) begin
        taps_kind = "split";
        row_taps  = below(2) == 0 ? '{64, 0, 0, 0, 64} : '{0, 64, 0, 64, 0};
      end
      if (below(2) == 0) begin
        taps_kind = "split";
        col_taps  = below(2) == 0 ? '{64, 0, 0, 0, 64} : '{32, 0, 0, 0, 32};
      end
    end else if (kind < 8) begin
      taps_kind = "extreme";
      for (k = 0; k < TAPS; k = k + 1) begin
        row_taps[k] = below(3) == 0 ? -128 : (below(2) == 0 ? 127 : between(-128, 127));
        col_taps[k] = below(3) == 0 ? -128 : (below(2) == 0 ? 127 : between(-128, 127));
      end
    end else begin
      taps_kind = "random";
      for (k = 0; k < TAPS; k = k + 1) begin
        row_taps[k] = between(-128, 127);
        col_taps[k] = between(-128, 127);
      end
    end
    value_margin = below(3) == 0 ? below(16) : below(3);
    run_margin = below(4) == 0 ? below(128) : below(9);
    min_max = below(4) == 0 ? below(16) : between(1, 3);
    for (k = 0; k < TAPS; k = k + 1) begin
      csr_eye_row_coef[k*TAP_W+:TAP_W] = TAP_W'(row_taps[k]);
      csr_eye_col_coef[k*TAP_W+:TAP_W] = TAP_W'(col_taps[k]);
    end
    csr_eye_value_margin = 4'(value_margin);
    csr_eye_run_margin = 7'(run_margin);
    csr_eye_min = 4'(min_max);
    map_hold = below(3) == 0;
    $display("tb_eye: %0s map reads", map_hold ? "back-to-back" : "spaced");
    $display(
        "tb_eye: taps %0s row %0d %0d %0d %0d %0d column %0d %0d %0d %0d %0d margins %0d %0d min %0d",
        taps_kind, row_taps[0], row_taps[1], row_taps[2], row_taps[3], row_taps[4], col_taps[0],
        col_taps[1], col_taps[2], col_taps[3], col_taps[4], value_margin, run_margin, min_max);
  endtask

  // Make the 64 row entries of one map shape
  task automatic make_rows(output int rows_out[ROWS], output string kind_name);
    /*verilator no_inline_task*/
    int  kind;
    int  r;
    int  centre_row;
    int  centre_col;
    int  half_rows;
    int  half_cols;
    int  half;
    int  left;
    int  right;
    int  noise;
    int  flags;
    real t;
    kind = below(20);
    centre_row = between(4, 59);
    centre_col = between(10, 117);
    half_rows = between(2, 34);
    half_cols = between(3, 70);
    noise = below(3) == 0 ? 0 : between(1, 4);
    for (r = 0; r < ROWS; r = r + 1) begin
      rows_out[r] = ENTRY_EMPTY;
    end
    if (kind < 4) begin
      kind_name = "ellipse";
      for (r = 0; r < ROWS; r = r + 1) begin
        t = real'(r - centre_row) / real'(half_rows);
        if (t * t < 1.0) begin
          half  = int'(real'(half_cols) * $sqrt(1.0 - t * t));
          left  = centre_col - half + between(-noise, noise);
          right = centre_col + half + between(-noise, noise);
          flags = 0;
          if (left < 0) begin
            left  = 0;
            flags = 32'h4000;
          end
          if (right > COLS - 1) begin
            right = COLS - 1;
            flags = 32'h4000;
          end
          rows_out[r] = left <= right ? entry(left, right) | flags : ENTRY_EMPTY;
        end
      end
    end else if (kind < 7) begin
      kind_name = "diamond";
      for (r = 0; r < ROWS; r = r + 1) begin
        half = half_cols - (half_cols * (r > centre_row ? r - centre_row : centre_row - r)) /
            half_rows;
        if (half >= 0) begin
          left = centre_col - half + between(-noise, noise);
          right = centre_col + half + between(-noise, noise);
          left = left < 0 ? 0 : left;
          right = right > COLS - 1 ? COLS - 1 : right;
          rows_out[r] = left <= right ? entry(left, right) : ENTRY_EMPTY;
        end
      end
    end else if (kind < 10) begin
      kind_name = "flat top";
      for (r = centre_row - half_rows / 2; r <= centre_row + half_rows / 2; r = r + 1) begin
        if (r >= 0 && r < ROWS) begin
          left = centre_col - half_cols / 2 + (noise > 0 ? below(2) : 0);
          right = centre_col + half_cols / 2 - (noise > 0 ? below(2) : 0);
          left = left < 0 ? 0 : left;
          right = right > COLS - 1 ? COLS - 1 : right;
          rows_out[r] = entry(left, right);
        end
      end
    end else if (kind < 12) begin
      kind_name = "islands";
      for (r = 0; r < ROWS; r = r + 1) begin
        if (below(4) == 0) begin
          left = below(COLS);
          right = left + below(4);
          rows_out[r] = entry(left, right > COLS - 1 ? COLS - 1 : right);
        end
      end
    end else if (kind < 13) begin
      kind_name = "empty";
    end else if (kind < 14) begin
      kind_name = "all full";
      for (r = 0; r < ROWS; r = r + 1) begin
        rows_out[r] = entry(0, COLS - 1) | (below(2) == 0 ? 32'h4000 : 0);
      end
    end else if (kind < 15) begin
      kind_name = "single cell";
      rows_out[centre_row] = entry(centre_col, centre_col);
    end else if (kind < 17) begin
      kind_name = "twin eyes";
      for (r = 0; r < ROWS; r = r + 1) begin
        if ((r >= 5 && r < 5 + half_rows / 2) || (r >= 40 && r < 40 + half_rows / 2)) begin
          rows_out[r] = entry(
              centre_col - half_cols / 3 < 0 ? 0 : centre_col - half_cols / 3,
              centre_col + half_cols / 3 > 127 ? 127 : centre_col + half_cols / 3
          );
        end
      end
    end else begin
      kind_name = "raw";
      for (r = 0; r < ROWS; r = r + 1) begin
        rows_out[r] = int'(draw() & 32'hFFFF);
      end
    end
  endtask

  // Write the rows of several channels, one entry per channel and clock
  task automatic load_maps(input bit channels[NUM_CH]);
    /*verilator no_inline_task*/
    int rows_of[NUM_CH][ROWS];
    int one[ROWS];
    string kind_name;
    string names;
    int c;
    int r;
    names = "";
    for (c = 0; c < NUM_CH; c = c + 1) begin
      if (channels[c]) begin
        make_rows(one, kind_name);
        rows_of[c] = one;
        names = {names, $sformatf(" %0d:%0s", c, kind_name)};
      end
    end
    $display("tb_eye: maps%0s", names);

    // Clear first now and then, writing only the rows that are not empty
    for (c = 0; c < NUM_CH; c = c + 1) begin
      want_clear[c] = channels[c] && below(2) == 0;
    end
    for (r = 0; r < ROWS; r = r + 1) begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (channels[c] && (!want_clear[c] || rows_of[c][r] != ENTRY_EMPTY || below(4) == 0)) begin
          want_we[c]   = 1'b1;
          want_addr[c] = r;
          want_data[c] = rows_of[c][r];
        end
      end
      next_clock();
    end
  endtask

  // Try writes, clears and requests on locked channels
  task automatic poke_locked(input int clocks);
    /*verilator no_inline_task*/
    int c;
    repeat (clocks) begin
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (queued[c] && below(3) == 0) begin
          case (below(
              4
          ))
            0: want_clear[c] = 1'b1;
            1: begin
              want_req[c] = 1'b1;
              want_trials[c] = below(16);
            end
            default: begin
              want_we[c]   = 1'b1;
              want_addr[c] = below(ROWS);
              want_data[c] = int'(draw() & 32'hFFFF);
            end
          endcase
        end
      end
      next_clock();
    end
  endtask

  function automatic int pick_trials();
    int choice;
    choice = below(10);
    return choice == 0 ? 0 : (choice < 4 ? 15 : between(1, 15));
  endfunction

  // One job of one channel, with its map checked
  task automatic round_single(input int round);
    /*verilator no_inline_task*/
    bit channels[NUM_CH];
    int c;
    int chosen;
    chosen = below(NUM_CH);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      channels[c] = c == chosen;
    end
    round_name = $sformatf("round %0d single", round);
    $display("tb_eye: %0s, channel %0d", round_name, chosen);
    pick_settings();
    load_maps(channels);
    want_req[chosen] = 1'b1;
    want_trials[chosen] = pick_trials();
    next_clock();
    poke_locked(between(1, 40));
    wait_idle();
    check_map($sformatf("after the job of channel %0d", chosen), 1);
  endtask

  // Jobs of every channel, asked together or staggered
  task automatic round_burst(input int round, input int cancels);
    /*verilator no_inline_task*/
    bit channels[NUM_CH];
    int c;
    int gap;
    int victim;
    int order[NUM_CH];
    int k;
    int swap;
    int tmp;
    bit asked;
    int other;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      channels[c] = below(5) != 0;
      order[c] = c;
    end
    channels[below(NUM_CH)] = 1'b1;
    round_name = $sformatf("round %0d burst%0s", round, cancels != 0 ? " with cancels" : "");
    $display("tb_eye: %0s", round_name);
    pick_settings();
    load_maps(channels);

    // Ask in a random order, together or a few clocks apart
    gap = below(3) == 0 ? 0 : between(1, 30);
    for (k = NUM_CH - 1; k > 0; k = k - 1) begin
      swap = below(k + 1);
      tmp = order[k];
      order[k] = order[swap];
      order[swap] = tmp;
    end
    for (k = 0; k < NUM_CH; k = k + 1) begin
      c = order[k];
      if (channels[c]) begin
        want_req[c] = 1'b1;
        want_trials[c] = pick_trials();
        if (cancels != 0 && below(6) == 0) begin
          want_cancel[c] = 1'b1;
        end
        if (gap > 0) begin
          next_clock();
          poke_locked(below(gap));
        end
      end
    end
    next_clock();

    // Cancel a queued job and a running one
    if (cancels != 0) begin
      victim = -1;
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (queued[c] && c != running && below(2) == 0) begin
          victim = c;
        end
      end
      if (victim >= 0) begin
        poke_locked(below(10));
        if (queued[victim] && running != victim) begin
          want_cancel[victim] = 1'b1;
          next_clock();
        end
      end
      if (running >= 0) begin
        victim = running;
        poke_locked(below(3) == 0 ? below(300) : between(300, 18500));
        if (running == victim) begin
          want_cancel[victim] = 1'b1;
          next_clock();
        end
      end
    end

    // Ask again from the clock of a done now and then
    asked = 1'b0;
    while (any_queued() || asked) begin
      next_clock();
      asked = 1'b0;
      if (cycles - last_progress > STALL_CYCLES) begin
        fail($sformatf("no job ended for %0d clocks, running %0d", STALL_CYCLES, running));
        reset_engine(3);
      end
      for (c = 0; c < NUM_CH; c = c + 1) begin
        if (eye_done[c] === 1'b1) begin
          if (below(4) == 0) begin
            want_req[c] = 1'b1;
            want_trials[c] = pick_trials();
            asked = 1'b1;
            $display("tb_eye: channel %0d asks again in the clock of its done", c);
          end

          // Ask from another channel in the clock of the pick, which leaves it for the next pick
          other = below(NUM_CH);
          if (other != c && !queued[other] && below(3) == 0) begin
            want_req[other] = 1'b1;
            want_trials[other] = pick_trials();
            asked = 1'b1;
            $display("tb_eye: channel %0d asks in the clock of the done of channel %0d", other, c);
          end

          // Cancel the next job in the clock of its pick
          if (cancels != 0 && below(2) == 0) begin
            for (k = NUM_CH - 1; k >= 1; k = k - 1) begin
              if (queued[(c+k)%NUM_CH]) begin
                other = (c + k) % NUM_CH;
              end
            end
            if (queued[other]) begin
              want_cancel[other] = 1'b1;
              $display("tb_eye: cancel of channel %0d in the clock of the done of channel %0d",
                       other, c);
            end
          end
        end
      end
    end
    check_map("after the last job of the burst", 0);
  endtask

  // Reset in the middle of a job and check the state that follows
  task automatic round_reset(input int round);
    /*verilator no_inline_task*/
    bit channels[NUM_CH];
    int c;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      channels[c] = 1'b1;
    end
    round_name = $sformatf("round %0d reset mid-job", round);
    $display("tb_eye: %0s", round_name);
    pick_settings();
    load_maps(channels);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      want_req[c] = 1'b1;
      want_trials[c] = pick_trials();
    end
    next_clock();
    repeat (between(10, 19000)) next_clock();
    $display("tb_eye: reset with channel %0d running", running);
    reset_engine(between(1, 4));
    check_map("cleared after reset", 1);
  endtask

  // Reset at a random clock of a job or of the clear, then run jobs at once from the reset state
  task automatic round_reset_job(input int round);
    /*verilator no_inline_task*/
    bit channels[NUM_CH];
    int c;
    int when;
    for (c = 0; c < NUM_CH; c = c + 1) begin
      channels[c] = 1'b1;
    end
    round_name = $sformatf("round %0d reset and jobs", round);
    pick_settings();
    load_maps(channels);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      want_req[c] = 1'b1;
      want_trials[c] = pick_trials();
    end
    next_clock();

    // Favour the first clocks of each phase, where the pipeline and the RAM port are busiest
    case (below(4))
      0: when = between(0, 300);
      1: when = between(8190, 8500);
      2: when = between(16440, 16800);
      default: when = between(0, 19000);
    endcase
    repeat (when) next_clock();
    $display("tb_eye: %0s, reset %0d clocks into the job of channel %0d", round_name, when, running);
    reset_engine(between(1, 4));
    if (below(4) == 0) begin
      repeat (between(0, CLEAR_CLOCKS)) next_clock();
      $display("tb_eye: reset again during the clear");
      reset_engine(between(1, 4));
    end

    // Ask at once, so that the first pick follows the clear
    load_maps(channels);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      want_req[c] = 1'b1;
      want_trials[c] = pick_trials();
    end
    next_clock();
    wait_idle();
    check_map("after the jobs that follow a reset", 1);
  endtask

  // Ask for every job during the clear after reset
  task automatic round_during_clear(input int round);
    /*verilator no_inline_task*/
    int c;
    round_name = $sformatf("round %0d jobs during the clear", round);
    $display("tb_eye: %0s", round_name);
    reset_engine(2);
    for (c = 0; c < NUM_CH; c = c + 1) begin
      want_req[c] = 1'b1;
      want_trials[c] = pick_trials();
    end
    next_clock();
    wait_idle();
    check_map("after the jobs of empty maps", 1);
  endtask

  // Tests
  initial begin
    int round;
    int kind;
    errors = 0;
    cycles = 0;
    total_jobs = 0;
    total_cancels = 0;
    total_running_cancels = 0;
    total_no_eye = 0;
    total_ignored = 0;
    total_windows = 0;
    total_background_reads = 0;
    total_rs_reads = 0;
    total_resets = 0;
    longest_job = 0;
    shortest_job = 64'h7FFFFFFF;
    seed = 1;
    rounds = DEFAULT_ROUNDS;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    reset_rounds = 0;
    void'($value$plusargs("resets=%d", reset_rounds));
    rng_state = 32'h9E3779B9 ^ (int'(seed) * 32'h01000193);
    if (rng_state == 0) begin
      rng_state = 1;
    end
    round_name = "reset";
    if (reset_rounds > 0) rounds = reset_rounds + 1;
    $display("tb_eye: seed %0d, %0d rounds, NUM_CH=%0d", seed, rounds, NUM_CH);

    // Reset
    clear_wants();
    csr_eye_row_coef = '0;
    csr_eye_col_coef = '0;
    csr_eye_value_margin = '0;
    csr_eye_run_margin = '0;
    csr_eye_min = '0;
    csr_eye_map_req = 1'b0;
    csr_eye_map_addr = '0;
    csr_eye_rs_addr = '0;
    chan_eye_row_we = '0;
    chan_eye_row_addr = '0;
    chan_eye_row_data = '0;
    chan_eye_row_clear = '0;
    chan_eye_req = '0;
    chan_eye_trials = '0;
    chan_eye_cancel = '0;
    map_background_percent = 0;
    map_open = 1'b0;
    reset_engine(5);

    // The map reads zero once the clear has ended
    pick_settings();
    check_map("cleared after reset", 1);

    // Run random rounds with background map reads during the jobs
    for (round = 1; round <= rounds; round = round + 1) begin
      map_background_percent = below(2) == 0 ? 0 : between(1, 5);
      kind = below(10);
      if (reset_rounds > 0 && round > 1) begin
        round_reset_job(round);
      end else if (round == 1) begin
        round_burst(round, 0);
      end else if (round == 2) begin
        round_burst(round, 1);
      end else if (round == 3 && rounds > 4) begin
        round_reset(round);
      end else if (round == 4 && rounds > 4) begin
        round_during_clear(round);
      end else if (kind < 4) begin
        round_single(round);
      end else if (kind < 7) begin
        round_burst(round, 0);
      end else begin
        round_burst(round, 1);
      end
      map_background_percent = 0;
      while (map_open) begin
        next_clock();
      end
    end
    round_name = "end";
    wait_idle();

    $display("tb_eye: %0d jobs, %0d without an eye, %0d cancels (%0d of running jobs), %0d resets",
             total_jobs, total_no_eye, total_cancels, total_running_cancels, total_resets);
    $display("tb_eye: %0d to %0d clocks from pick to done, %0d expected without debug reads",
             shortest_job, longest_job, DONE_AFTER_PICK);
    $display(
        "tb_eye: %0d map windows checked, %0d background map reads, %0d row-store reads, %0d locked inputs ignored",
        total_windows, total_background_reads, total_rs_reads, total_ignored);
    if (total_jobs == 0) begin
      fail("no job ran");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_eye: %0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
