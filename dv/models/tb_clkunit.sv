// SoC clock unit model

`timescale 1ns / 1ps

module tb_clkunit (
    input  wire rst_n,
    input  wire sp_req,
    output reg  clk = 1'b0,
    output reg  sp_cur = 1'b0
);

  import tb_pkg::*;

  localparam real START_NS = 4.0;
  localparam int MARGIN = 4;
  localparam int NEVER_DONE = -1;
  localparam int MIN_CLOCKS = 2;

  // Period and switch state
  real half_ns[NUM_SP];
  int sp_clock;
  int target;
  bit busy;
  bit stop_due;
  int elapsed;
  int stop_at;
  int done_at;
  int lag;
  bit reset_seen;
  int stall_extra;
  bit stall_armed;
  int delay_lo;
  int delay_hi;
  real stop_lo_ns;
  real stop_hi_ns;
  longint unsigned rng;

  // Record for the tests
  int switches;
  int errors;
  int last_clocks;
  real last_stop_ns;
  event switch_start_ev;
  event switch_done_ev;

  function automatic void violation(string rule, string detail);
    errors++;
    report(-1, -1, rule, detail, 1'b0);
  endfunction

  function automatic int draw(int lo, int hi);
    rng = mix64(rng + 64'h9E37_79B9_7F4A_7C15);
    if (hi <= lo) begin
      return lo;
    end
    return lo + int'(rng % longint'(hi - lo + 1));
  endfunction

  function automatic int sw_max();
    return int'(tbl[TBL_SW_MAX] & TBL_VALUE_MAX);
  endfunction

  // Plan the running clocks of one switch
  function automatic void plan_switch();
    int lo;
    int hi;
    hi = delay_hi;
    if (hi < 0) begin
      hi = sw_max() - MARGIN;
    end
    lo = (delay_lo < MIN_CLOCKS) ? MIN_CLOCKS : delay_lo;
    if (hi < lo) begin
      hi = lo;
    end
    done_at = draw(lo, hi);
    if (stall_armed) begin
      done_at = (stall_extra < 0) ? NEVER_DONE : sw_max() + stall_extra;
      stall_armed = 1'b0;
    end

    // Show the new set point during the stop or one or two clocks after the restart
    if (done_at == NEVER_DONE) begin
      stop_at = NEVER_DONE;
      lag = 0;
    end else begin
      lag = draw(0, 2);
      if (lag > done_at - MIN_CLOCKS) begin
        lag = done_at - MIN_CLOCKS;
      end
      stop_at = done_at - 1 - lag;
    end
  endfunction

  // Test knobs

  function automatic void set_delay(int lo, int hi);
    delay_lo = lo;
    delay_hi = hi;
  endfunction

  function automatic void set_stall(int extra);
    stall_extra = extra;
    stall_armed = 1'b1;
  endfunction

  function automatic void set_stop_ns(real lo, real hi);
    stop_lo_ns = lo;
    stop_hi_ns = hi;
  endfunction

  function automatic int switch_count();
    return switches;
  endfunction

  function automatic int last_switch_clocks();
    return last_clocks;
  endfunction

  function automatic int current_sp();
    return sp_clock;
  endfunction

  function automatic int error_count();
    return errors;
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("clk_half_sp0=%f", half_ns[0])) begin
      half_ns[0] = 2.5;
    end
    if (!$value$plusargs("clk_half_sp1=%f", half_ns[1])) begin
      half_ns[1] = 0.938;
    end
    rng = seed_of(seed, 7, 7, 9);
    sp_clock = 0;
    target = 0;
    busy = 1'b0;
    stop_due = 1'b0;
    elapsed = 0;
    stop_at = NEVER_DONE;
    done_at = NEVER_DONE;
    lag = 0;
    reset_seen = 1'b0;
    stall_armed = 1'b0;
    stall_extra = 0;
    delay_lo = MIN_CLOCKS;
    delay_hi = -1;
    stop_lo_ns = 5.0;
    stop_hi_ns = 60.0;
    switches = 0;
    errors = 0;
    last_clocks = 0;
    last_stop_ns = 0.0;
    clk_sp = 0;
  end

  // Generate the clock, stopping it low between two whole periods
  initial begin : generator
    real stop_ns;
    #(START_NS);
    forever begin
      clk = 1'b1;
      #(half_ns[sp_clock]);
      clk = 1'b0;
      #(half_ns[sp_clock]);
      if (stop_due) begin
        stop_ns = stop_lo_ns + (stop_hi_ns - stop_lo_ns) * real'(draw(0, 1000)) / 1000.0;
        last_stop_ns = stop_ns;
        #(stop_ns / 2.0);
        sp_clock = target;
        clock_switched(target);
        if (lag == 0) begin
          sp_cur = target[0];
        end
        #(stop_ns / 2.0);
        stop_due = 1'b0;
      end
    end
  end

  // Follow the request, counting running clocks from the first edge that sees it
  always @(posedge clk) begin : control
    if (!busy) begin
      if (sp_req === 1'b0 || sp_req === 1'b1) begin
        if (int'(sp_req) != sp_clock) begin
          busy = 1'b1;
          target = int'(sp_req);
          elapsed = 0;
          reset_seen = rst_n !== 1'b1;
          plan_switch();
          if (done_at == NEVER_DONE) begin
            $display("tb_clkunit: switch to set point %0d requested at %0t, never completes",
                     target, $time);
          end else begin
            $display(
                "tb_clkunit: switch to set point %0d requested at %0t, stop after %0d clocks, shown after %0d",
                target, $time, stop_at, done_at);
          end
          ->switch_start_ev;
        end
      end else if (rst_n === 1'b1) begin
        violation("CLK_REQ", $sformatf("set-point request is %b", sp_req));
      end
    end else begin
      elapsed++;
      reset_seen = reset_seen || rst_n !== 1'b1;

      // Drop a request withdrawn before the clock stopped
      if (int'(sp_req) == sp_clock && sp_clock != target && !stop_due) begin
        $display("tb_clkunit: request for set point %0d withdrawn after %0d clocks at %0t", target,
                 elapsed, $time);
        busy   = 1'b0;
        target = sp_clock;
      end else begin
        if (int'(sp_req) != target && !reset_seen) begin
          violation(
              "CLK_REQ", $sformatf(
              "request moved to set point %0d while the switch to %0d is running", sp_req, target));
          reset_seen = 1'b1;
        end
        if (elapsed == stop_at) begin
          stop_due = 1'b1;
        end
        if (lag > 0 && elapsed == done_at - 1) begin
          sp_cur <= target[0];
        end
        if (elapsed == done_at) begin
          busy = 1'b0;
          switches++;
          last_clocks = elapsed;
          $display("tb_clkunit: clock at set point %0d after %0d running clocks at %0t", target,
                   elapsed, $time);
          ->switch_done_ev;
        end
      end
    end
  end

  // Check the table bound once the table is loaded
  initial begin
    #(START_NS);
    if (sw_max() < MARGIN + 2) begin
      violation("TABLE", $sformatf(
                "T_SW_MAX %0d is below the model's minimum of %0d", sw_max(), MARGIN + 2));
    end
  end

endmodule
