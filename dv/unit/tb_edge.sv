// Edge search unit test

`timescale 1ns / 1ps

module tb_edge #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  localparam real CLK_HALF_NS = 0.938;
  localparam integer LANES = 18;
  localparam integer CODE_W = 7;
  localparam integer CNT_W = 4;
  localparam integer STAT_W = 4;
  localparam integer DEFAULT_SEARCHES = 400;
  localparam integer STALL_CYCLES = 5000;
  localparam integer DONE_CYCLES = 64;
  localparam integer ABORT_CYCLES = 64;
  localparam integer IDLE_BUSY_CYCLES = 8;
  localparam integer MAX_PRINTED_ERRORS = 200;

  // Reference model
  import "DPI-C" function int pgw_ref_edge_init(
    input int id,
    input int seed,
    input int coarse,
    input int hyst,
    input int thresh,
    input int bound,
    input int trials
  );
  import "DPI-C" function int pgw_ref_edge_probe(
    input int id,
    input int code,
    input int count
  );
  import "DPI-C" function int pgw_ref_edge_expected(input int id);
  import "DPI-C" function int pgw_ref_edge_result(
    input int id,
    input int what
  );

  reg clk;
  reg rst_n;
  reg edge_start;
  reg edge_abort;
  reg [LANES-1:0] edge_lane_en;
  reg [LANES*CODE_W-1:0] edge_seed;
  reg [3:0] edge_coarse;
  reg [2:0] edge_hyst;
  reg [CNT_W-1:0] edge_thresh;
  reg [7:0] edge_bound;
  wire edge_busy;
  wire prb_req_valid;
  reg prb_req_ready;
  wire [LANES-1:0] prb_req_mask;
  wire [LANES*CODE_W-1:0] prb_req_codes;
  reg prb_rsp_valid;
  reg [LANES*CNT_W-1:0] prb_rsp_count;
  wire edge_done;
  wire [LANES*CODE_W-1:0] edge_left;
  wire [LANES*CODE_W-1:0] edge_right;
  wire [LANES*CODE_W-1:0] edge_centre;
  wire [LANES*STAT_W-1:0] edge_status;

  pgw_edge dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .edge_start   (edge_start),
      .edge_abort   (edge_abort),
      .edge_lane_en (edge_lane_en),
      .edge_seed    (edge_seed),
      .edge_coarse  (edge_coarse),
      .edge_hyst    (edge_hyst),
      .edge_thresh  (edge_thresh),
      .edge_bound   (edge_bound),
      .edge_busy    (edge_busy),
      .prb_req_valid(prb_req_valid),
      .prb_req_ready(prb_req_ready),
      .prb_req_mask (prb_req_mask),
      .prb_req_codes(prb_req_codes),
      .prb_rsp_valid(prb_rsp_valid),
      .prb_rsp_count(prb_rsp_count),
      .edge_done    (edge_done),
      .edge_left    (edge_left),
      .edge_right   (edge_right),
      .edge_centre  (edge_centre),
      .edge_status  (edge_status)
  );

  // Run state
  int unsigned rng_state;
  int errors;
  longint cycles;
  int seed;
  int searches;
  int watchdog_cycles;
  int hold_config;

  // Search configuration
  int cfg_trials;
  int cfg_thresh;
  int cfg_coarse;
  int cfg_hyst;
  int cfg_bound;
  reg [LANES-1:0] cfg_lanes;
  int cfg_seed[LANES];

  // Behavioural eyes
  int eye_low[LANES];
  int eye_high[LANES];
  int eye_jitter[LANES];
  int island_low[LANES];
  int island_high[LANES];
  string eye_kind[LANES];

  // Handshake and pacing
  int ready_percent;
  int response_delay_max;
  reg req_valid_q;
  reg req_ready_q;
  reg [LANES-1:0] req_mask_q;
  reg [LANES*CODE_W-1:0] req_codes_q;
  reg probe_open;
  reg [LANES-1:0] probe_mask;
  reg [LANES*CODE_W-1:0] probe_codes;
  int probe_wait;
  int probes_done;

  // Results seen at the last done
  reg [LANES*CODE_W-1:0] held_left;
  reg [LANES*CODE_W-1:0] held_right;
  reg [LANES*CODE_W-1:0] held_centre;
  reg [LANES*STAT_W-1:0] held_status;

  // Totals
  int total_probes;
  int total_done;
  int total_aborts;
  int lanes_no_pass;
  int lanes_bound;
  int lanes_clip_low;
  int lanes_clip_high;
  int lanes_found;

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycles = 0;
    watchdog_cycles = 3000000;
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
      $display("ERROR %0s (cycle %0d)", what, cycles);
    end else if (errors == MAX_PRINTED_ERRORS + 1) begin
      $display("ERROR further errors are counted but not printed");
    end
  endtask

  // Count the passing trials of one lane at one code
  function automatic int eye_count(input int lane, input int code);
    int count;
    int trial;
    int low;
    int high;
    int pass;
    count = 0;
    for (trial = 0; trial < cfg_trials; trial = trial + 1) begin
      low  = eye_low[lane];
      high = eye_high[lane];
      if (eye_jitter[lane] > 0) begin
        low  = low + between(-eye_jitter[lane], eye_jitter[lane]);
        high = high + between(-eye_jitter[lane], eye_jitter[lane]);
      end
      pass = (code >= low && code <= high) ? 1 : 0;
      if (code >= island_low[lane] && code <= island_high[lane] && below(2) == 1) begin
        pass = 1;
      end
      count = count + pass;
    end
    return count;
  endfunction

  // Choose one lane's eye
  task automatic pick_eye(input int lane);
    int kind;
    int width;
    int centre;
    kind = below(100);
    island_low[lane] = 1000;
    island_high[lane] = -1000;
    eye_jitter[lane] = 0;
    if (kind < 10) begin
      eye_kind[lane] = "closed";
      eye_low[lane]  = 1000;
      eye_high[lane] = -1000;
    end else if (kind < 20) begin
      eye_kind[lane] = "wide";
      eye_low[lane]  = below(3) == 0 ? between(1, 30) : -between(1, 40);
      eye_high[lane] = below(3) == 0 ? between(97, 126) : between(128, 170);
    end else if (kind < 35) begin
      eye_kind[lane] = "slim";
      width = between(1, 4);
      eye_low[lane] = between(0, 128 - width);
      eye_high[lane] = eye_low[lane] + width - 1;
    end else begin
      eye_kind[lane] = "normal";
      width = between(5, 90);
      centre = between(-10, 137);
      eye_low[lane] = centre - width / 2;
      eye_high[lane] = eye_low[lane] + width - 1;
    end

    // Jitter each edge by 5% of the eye width
    if (eye_low[lane] <= eye_high[lane] && below(4) != 0) begin
      eye_jitter[lane] = ((eye_high[lane] - eye_low[lane] + 1) * 5 + 50) / 100;
      if (eye_jitter[lane] == 0) begin
        eye_jitter[lane] = 1;
      end
    end

    // Add a pass island now and then
    if (below(5) == 0) begin
      island_low[lane]  = between(0, 125);
      island_high[lane] = island_low[lane] + between(0, 2);
    end
  endtask

  // Choose a search configuration
  task automatic pick_config(input int force_lanes, input reg [LANES-1:0] lanes);
    int lane;
    int choice;
    cfg_trials = between(1, 15);
    choice = below(10);
    cfg_thresh = choice < 6 ? cfg_trials : (choice < 9 ? below(cfg_trials) : 0);
    cfg_coarse = below(16);
    cfg_hyst = below(2) == 0 ? below(3) : below(8);
    choice = below(20);
    cfg_bound = choice < 14 ? 255 : (choice < 17 ? between(0, 8) : between(9, 120));
    if (force_lanes != 0) begin
      cfg_lanes = lanes;
    end else begin
      choice = below(10);
      if (choice < 4) begin
        cfg_lanes = {LANES{1'b1}};
      end else if (choice < 9) begin
        cfg_lanes = LANES'(draw());
      end else begin
        cfg_lanes = LANES'(1) << below(LANES);
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      choice = below(10);
      cfg_seed[lane] = choice == 0 ? 0 : (choice == 1 ? 127 : below(128));
      pick_eye(lane);
    end
    ready_percent = below(3) == 0 ? 100 : between(15, 90);
    response_delay_max = below(3) == 0 ? 0 : between(1, 20);
  endtask

  // Drive the configuration inputs
  task automatic drive_config();
    int lane;
    edge_lane_en = cfg_lanes;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      edge_seed[lane*CODE_W+:CODE_W] = CODE_W'(cfg_seed[lane]);
    end
    edge_coarse = 4'(cfg_coarse);
    edge_hyst   = 3'(cfg_hyst);
    edge_thresh = CNT_W'(cfg_thresh);
    edge_bound  = 8'(cfg_bound);
  endtask

  // Scramble the configuration, which is sampled at start
  task automatic scramble_config();
    int lane;
    if (hold_config != 0) begin
      return;
    end
    edge_lane_en = LANES'(draw());
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      edge_seed[lane*CODE_W+:CODE_W] = CODE_W'(draw());
    end
    edge_coarse = 4'(draw());
    edge_hyst   = 3'(draw());
    edge_thresh = CNT_W'(draw());
    edge_bound  = 8'(draw());
  endtask

  function automatic reg [LANES-1:0] expected_mask();
    int lane;
    reg [LANES-1:0] mask;
    mask = '0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (cfg_lanes[lane] && pgw_ref_edge_expected(lane) >= 0) begin
        mask[lane] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Check one accepted probe against the model
  task automatic check_probe(input int search, input reg [LANES-1:0] mask,
                             input reg [LANES*CODE_W-1:0] codes);
    int lane;
    int expected;
    int code;
    reg [LANES-1:0] model_mask;
    model_mask = expected_mask();
    if (mask !== model_mask) begin
      fail($sformatf(
           "search %0d probe %0d: mask 0x%05h, expected 0x%05h",
           search,
           probes_done,
           mask,
           model_mask
           ));
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (mask[lane] && model_mask[lane]) begin
        expected = pgw_ref_edge_expected(lane);
        code = int'(codes[lane*CODE_W+:CODE_W]);
        if (code != expected) begin
          fail($sformatf(
               "search %0d probe %0d lane %0d: code %0d, expected %0d",
               search,
               probes_done,
               lane,
               code,
               expected
               ));
        end
      end
    end
  endtask

  // Serve one probe from the eyes and feed the model the same counts
  task automatic respond(input reg [LANES-1:0] mask, input reg [LANES*CODE_W-1:0] codes);
    int lane;
    int count;
    int code;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (mask[lane]) begin
        code  = int'(codes[lane*CODE_W+:CODE_W]);
        count = eye_count(lane, code);
        if (cfg_lanes[lane] && pgw_ref_edge_expected(lane) >= 0) begin
          void'(pgw_ref_edge_probe(lane, code, count));
        end
      end else begin
        count = below(16);
      end
      prb_rsp_count[lane*CNT_W+:CNT_W] = CNT_W'(count);
    end
    prb_rsp_valid = 1'b1;
  endtask

  function automatic int model_finished();
    return expected_mask() == '0 ? 1 : 0;
  endfunction

  // Compare one result field of one lane
  task automatic check_field(input int search, input int lane, input string field, input int seen,
                             input int expected);
    if (seen != expected) begin
      fail($sformatf(
           "search %0d lane %0d: %0s %0d, expected %0d", search, lane, field, seen, expected));
    end
  endtask

  // Check every enabled lane's result against the model
  task automatic check_results(input int search);
    int lane;
    int flags;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (cfg_lanes[lane]) begin
        check_field(search, lane, "left", int'(edge_left[lane*CODE_W+:CODE_W]), pgw_ref_edge_result(
                    lane, 0));
        check_field(search, lane, "right", int'(edge_right[lane*CODE_W+:CODE_W]),
                    pgw_ref_edge_result(lane, 1));
        check_field(search, lane, "centre", int'(edge_centre[lane*CODE_W+:CODE_W]),
                    pgw_ref_edge_result(lane, 2));
        check_field(search, lane, "status", int'(edge_status[lane*STAT_W+:STAT_W]),
                    pgw_ref_edge_result(lane, 3));

        // Tally the outcomes
        flags = pgw_ref_edge_result(lane, 3);
        if (flags < 0) begin
          flags = 0;
        end
        if (flags[0]) lanes_no_pass = lanes_no_pass + 1;
        if (flags[1]) lanes_clip_low = lanes_clip_low + 1;
        if (flags[2]) lanes_clip_high = lanes_clip_high + 1;
        if (flags[3]) lanes_bound = lanes_bound + 1;
        if (flags == 0) lanes_found = lanes_found + 1;
      end else begin
        check_field(search, lane, "disabled left", int'(edge_left[lane*CODE_W+:CODE_W]), 0);
        check_field(search, lane, "disabled right", int'(edge_right[lane*CODE_W+:CODE_W]), 0);
        check_field(search, lane, "disabled centre", int'(edge_centre[lane*CODE_W+:CODE_W]), 0);
        check_field(search, lane, "disabled status", int'(edge_status[lane*STAT_W+:STAT_W]), 0);
      end
    end
    held_left   = edge_left;
    held_right  = edge_right;
    held_centre = edge_centre;
    held_status = edge_status;
  endtask

  // Check that the results are held while idle
  task automatic check_held(input int search);
    int lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if ((edge_left[lane*CODE_W+:CODE_W] !== held_left[lane*CODE_W+:CODE_W] ||
           edge_right[lane*CODE_W+:CODE_W] !== held_right[lane*CODE_W+:CODE_W] ||
           edge_centre[lane*CODE_W+:CODE_W] !== held_centre[lane*CODE_W+:CODE_W] ||
           edge_status[lane*STAT_W+:STAT_W] !== held_status[lane*STAT_W+:STAT_W])) begin
        fail($sformatf("search %0d lane %0d: result changed while idle", search, lane));
      end
    end
  endtask

  // Run one search, aborting it after abort_after responses when that is positive
  task automatic run_search(input int search, input int abort_after, input int abort_holding);
    int lane;
    int since_start;
    int since_progress;
    int finished;
    int ended;
    int aborting;
    int abort_wait;
    int done_wait;
    int abort_sent;
    int errors_before;
    int hold_wait;
    int idle;
    longint start_cycle;
    string kinds;

    // Start the model lanes
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (cfg_lanes[lane]) begin
        void'(pgw_ref_edge_init(lane, cfg_seed[lane], cfg_coarse, cfg_hyst, cfg_thresh, cfg_bound,
                                cfg_trials));
      end
    end
    kinds = "";
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (cfg_lanes[lane]) begin
        kinds = {kinds, " ", eye_kind[lane].substr(0, 0)};
      end
    end
    $display(
        "tb_edge: search %0d: lanes 0x%05h N %0d T %0d S %0d k %0d B %0d ready %0d%% delay %0d%0s%0s",
        search, cfg_lanes, cfg_trials, cfg_thresh, cfg_coarse, cfg_hyst, cfg_bound, ready_percent,
        response_delay_max, abort_after > 0 ? $sformatf(" abort after %0d", abort_after) : "",
        kinds);

    // Pulse start
    @(negedge clk);
    drive_config();
    edge_start = 1'b1;
    prb_req_ready = 1'b0;
    req_valid_q = 1'b0;
    req_ready_q = 1'b0;
    probe_open = 1'b0;
    probes_done = 0;
    since_start = 0;
    since_progress = 0;
    ended = 0;
    aborting = 0;
    abort_sent = 0;
    abort_wait = 0;
    done_wait = 0;
    hold_wait = 0;
    errors_before = errors;
    start_cycle = cycles;
    finished = model_finished();

    while (ended == 0) begin
      @(negedge clk);
      since_start = since_start + 1;
      since_progress = since_progress + 1;
      if (edge_start) begin
        edge_start = 1'b0;
        scramble_config();
      end
      edge_abort = 1'b0;

      // Retire the response of the last clock
      if (prb_rsp_valid) begin
        prb_rsp_valid = 1'b0;
        prb_rsp_count = (LANES * CNT_W)'({draw(), draw(), draw()});
      end

      // Account for a probe accepted at the last edge
      if (req_valid_q && req_ready_q) begin
        if (probe_open || finished != 0) begin
          fail($sformatf(
               "search %0d: probe accepted while %0s",
               search,
               probe_open ? "another probe is open" : "the model has ended"
               ));
        end
        check_probe(search, req_mask_q, req_codes_q);
        probe_open = 1'b1;
        probe_mask = req_mask_q;
        probe_codes = req_codes_q;
        probe_wait = below(response_delay_max + 1);
        since_progress = 0;
      end else if (req_valid_q && aborting == 0 && abort_sent == 0) begin
        if (!prb_req_valid || prb_req_mask !== req_mask_q || prb_req_codes !== req_codes_q) begin
          fail($sformatf("search %0d: probe request changed before it was accepted", search));
        end
      end

      // Send the response after its delay
      if (probe_open) begin
        if (probe_wait == 0) begin
          respond(probe_mask, probe_codes);
          probe_open = 1'b0;
          probes_done = probes_done + 1;
          total_probes = total_probes + 1;
          finished = model_finished();
        end else begin
          probe_wait = probe_wait - 1;
        end
      end

      // Check the busy flag around probes
      if ((prb_req_valid || probe_open) && !edge_busy && abort_sent == 0) begin
        fail($sformatf("search %0d: busy low with a probe in flight", search));
      end

      // Take the done flag, allowing one clock for a held done to clear after start
      if (edge_done === 1'b1 && abort_sent == 0 && ended == 0) begin
        if (finished == 0) begin
          if (since_start >= 2) begin
            fail($sformatf(
                 "search %0d: done after %0d probes while the model still searches",
                 search,
                 probes_done
                 ));
            ended = 1;
          end
        end else if (probe_open || prb_rsp_valid || prb_req_valid) begin
          fail($sformatf("search %0d: done with a probe still in flight", search));
          ended = 1;
        end else begin
          check_results(search);
          total_done = total_done + 1;
          ended = 1;
        end
      end
      if (finished != 0 && abort_sent == 0 && !probe_open && !prb_rsp_valid) begin
        done_wait = done_wait + 1;
        if (done_wait > DONE_CYCLES && ended == 0) begin
          fail($sformatf(
               "search %0d: no done within %0d clocks of the model's end", search, DONE_CYCLES));
          ended = 1;
        end
      end

      // Abort between probes, holding a request off now and then
      if (ended == 0 && abort_after > 0 && abort_sent == 0 && finished == 0 &&
          probes_done >= abort_after && !probe_open && !prb_rsp_valid) begin
        aborting = 1;
        if (abort_holding == 0 || prb_req_valid || hold_wait >= 10) begin
          edge_abort   = 1'b1;
          abort_sent   = 1;
          abort_wait   = 0;
          total_aborts = total_aborts + 1;
          $display("tb_edge: search %0d: abort after %0d probes%0s", search, probes_done,
                   prb_req_valid ? " with a request waiting" : "");
        end
        hold_wait = hold_wait + 1;
      end else if (abort_sent != 0) begin
        abort_wait = abort_wait + 1;
        if (!edge_busy && !prb_req_valid) begin
          ended = 1;
        end else if (abort_wait > ABORT_CYCLES) begin
          fail($sformatf("search %0d: still busy %0d clocks after the abort", search, ABORT_CYCLES
               ));
          ended = 1;
        end
      end

      // Stop a stalled search
      if (since_progress > STALL_CYCLES && ended == 0) begin
        fail($sformatf(
             "search %0d: no probe or done for %0d clocks after %0d probes",
             search,
             STALL_CYCLES,
             probes_done
             ));
        ended = 1;
      end

      // Drive ready for the next edge
      prb_req_ready = (aborting == 0 && below(100) < ready_percent) ? 1'b1 : 1'b0;
      req_valid_q = prb_req_valid;
      req_mask_q = prb_req_mask;
      req_codes_q = prb_req_codes;
      req_ready_q = prb_req_ready;
    end

    // Idle a while and check that nothing moves
    prb_req_ready = 1'b0;
    idle = between(1, 16);
    repeat (idle) begin
      @(negedge clk);
      edge_abort = 1'b0;
      prb_rsp_valid = 1'b0;
      if (prb_req_valid) begin
        fail($sformatf("search %0d: probe request while idle", search));
      end
    end
    if (abort_sent == 0) begin
      if (edge_busy && idle >= IDLE_BUSY_CYCLES) begin
        fail($sformatf("search %0d: busy %0d clocks after done", search, idle));
      end
      check_held(search);
    end

    // Reset the engine after a failed search so that the next one means something
    if (errors != errors_before) begin
      $display("tb_edge: search %0d: %0d errors, resetting the engine", search,
               errors - errors_before);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
    end
    $display("tb_edge: search %0d: %0s after %0d probes, %0d clocks", search,
             abort_sent != 0 ? "aborted" : "done", probes_done, cycles - start_cycle);
  endtask

  // Tests
  initial begin
    int search;
    int abort_after;
    errors = 0;
    total_probes = 0;
    total_done = 0;
    total_aborts = 0;
    lanes_no_pass = 0;
    lanes_bound = 0;
    lanes_clip_low = 0;
    lanes_clip_high = 0;
    lanes_found = 0;
    seed = 1;
    searches = DEFAULT_SEARCHES;
    hold_config = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("searches=%d", searches));
    if ($test$plusargs("hold_config")) begin
      hold_config = 1;
    end
    rng_state = 32'h9E3779B9 ^ (int'(seed) * 32'h01000193);
    if (rng_state == 0) begin
      rng_state = 1;
    end
    $display("tb_edge: seed %0d, %0d searches, build NUM_CH=%0d NUM_RANK=%0d", seed, searches,
             NUM_CH, NUM_RANK);

    // Reset
    rst_n = 1'b0;
    edge_start = 1'b0;
    edge_abort = 1'b0;
    edge_lane_en = '0;
    edge_seed = '0;
    edge_coarse = '0;
    edge_hyst = '0;
    edge_thresh = '0;
    edge_bound = '0;
    prb_req_ready = 1'b0;
    prb_rsp_valid = 1'b0;
    prb_rsp_count = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (edge_busy !== 1'b0 || prb_req_valid !== 1'b0) begin
      fail("busy or a probe request after reset");
    end

    // Start with no lane enabled
    pick_config(1, '0);
    run_search(0, 0, 0);

    // Run random searches, aborting some and restarting after them
    for (search = 1; search <= searches; search = search + 1) begin
      pick_config(0, '0);
      abort_after = 0;
      if (search == 2 || search == 3 || below(6) == 0) begin
        abort_after = between(1, 12);
      end
      run_search(search, abort_after, below(2));
    end

    // One more search with every lane after an abort
    pick_config(1, {LANES{1'b1}});
    run_search(searches + 1, 2, 1);
    pick_config(1, {LANES{1'b1}});
    run_search(searches + 2, 0, 0);

    $display("tb_edge: %0d searches done, %0d aborted, %0d probes", total_done, total_aborts,
             total_probes);
    $display("tb_edge: lanes found %0d, no pass %0d, bound %0d, clipped low %0d, clipped high %0d",
             lanes_found, lanes_no_pass, lanes_bound, lanes_clip_low, lanes_clip_high);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_edge: %0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
