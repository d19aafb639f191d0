// Reset synchronizer smoke test

`timescale 1ns / 1ps

module tb_smoke #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  localparam real CLK_HALF_NS = 0.938;
  localparam integer TRIALS = 20;
  localparam integer WATCHDOG_CYCLES = 2000;

  reg clk;
  reg rst_async_n;
  wire rst_sync_n;
  integer errors;
  integer cycles;
  integer trial;
  integer gap;

  pgw_rst_sync dut (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_sync_n)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // Stop a hung run
  initial begin
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles = cycles + 1;
    end
    $display("FATAL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  task automatic check(input reg expected, input [8*32-1:0] what);
    if (rst_sync_n !== expected) begin
      $display("ERROR: %0s: rst_sync_n is %b, expected %b at %0t", what, rst_sync_n, expected,
               $time);
      errors = errors + 1;
    end
  endtask

  // Assert between edges, then release and count edges
  initial begin
    errors = 0;
    $display("tb_smoke: build NUM_CH=%0d NUM_RANK=%0d, %0d trials", NUM_CH, NUM_RANK, TRIALS);
    rst_async_n = 1'b1;
    repeat (3) @(posedge clk);
    for (trial = 0; trial < TRIALS; trial = trial + 1) begin
      gap = 1 + ($urandom % 4);
      #(0.2 + 0.1 * ($urandom % 5));
      rst_async_n = 1'b0;
      #0.1;
      check(1'b0, "assert without a clock");
      repeat (gap) @(posedge clk);
      #0.1;
      check(1'b0, "held in reset");
      #0.3;
      rst_async_n = 1'b1;
      @(posedge clk);
      #0.1;
      check(1'b0, "first edge after release");
      @(posedge clk);
      #0.1;
      check(1'b1, "second edge after release");
      repeat (gap) @(posedge clk);
      #0.1;
      check(1'b1, "stays released");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d checks failed", errors);
    end
    $finish;
  end

endmodule
