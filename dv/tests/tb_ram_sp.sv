// RAM wrapper test

`timescale 1ns / 1ps

module tb_ram_sp #(
    parameter integer NUM_CH   = 4,
    parameter integer NUM_RANK = 2
);

  localparam real CLK_HALF_NS = 0.938;
  localparam integer OPS = 3000;
  localparam integer WATCHDOG_CYCLES = 10000;

  reg clk;
  reg rst_n;
  reg ram_ce;
  reg ram_we;
  reg [7:0] ram_addr;
  reg [127:0] ram_wdata;
  wire [63:0] rdata_64;
  wire [127:0] rdata_128;
  wire [7:0] rdata_flop;
  reg [127:0] model_mem[0:255];
  reg [255:0] model_written;
  reg [7:0] flop_mem[0:15];
  reg [15:0] flop_written;
  reg [127:0] expected;
  reg [7:0] flop_expected;
  reg expect_valid;
  integer errors;
  integer op;
  integer cycles;

  pgw_ram_sp #(
      .DEPTH(256),
      .WIDTH(64)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata[63:0]),
      .ram_rdata(rdata_64)
  );

  pgw_ram_sp #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_ram_128 (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(rdata_128)
  );

  pgw_ram_sp #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram_flop (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr[3:0]),
      .ram_wdata(ram_wdata[7:0]),
      .ram_rdata(rdata_flop)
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

  // Compare read data with the models after each read, and while it is held
  always @(negedge clk) begin
    if (rst_n && expect_valid) begin
      if (rdata_64 !== expected[63:0]) begin
        $display("ERROR: 256x64 read %h, expected %h at %0t", rdata_64, expected[63:0], $time);
        errors = errors + 1;
      end
      if (rdata_128 !== expected) begin
        $display("ERROR: 256x128 read %h, expected %h at %0t", rdata_128, expected, $time);
        errors = errors + 1;
      end
    end
    if (rst_n && rdata_flop !== flop_expected) begin
      $display("ERROR: 16x8 read %h, expected %h at %0t", rdata_flop, flop_expected, $time);
      errors = errors + 1;
    end
  end

  // Write and read at random, idle cycles between
  initial begin
    errors = 0;
    expect_valid = 1'b0;
    flop_expected = 8'd0;
    model_written = {256{1'b0}};
    flop_written = 16'd0;
    rst_n = 1'b0;
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = 8'd0;
    ram_wdata = 128'd0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
    for (op = 0; op < OPS; op = op + 1) begin
      @(negedge clk);
      ram_ce = ($urandom % 4) != 0;
      ram_we = ($urandom % 2) == 0;
      ram_addr = ($urandom % 3 == 0) ? ($urandom % 16) : $urandom;
      ram_wdata = {$urandom, $urandom, $urandom, $urandom};

      // Write a word before its first read, since unwritten words hold unknown data
      if (ram_ce && !ram_we && !(model_written[ram_addr] && flop_written[ram_addr[3:0]])) begin
        ram_we = 1'b1;
      end
      @(posedge clk);
      if (ram_ce && ram_we) begin
        model_mem[ram_addr] = ram_wdata;
        model_written[ram_addr] = 1'b1;
        flop_mem[ram_addr[3:0]] = ram_wdata[7:0];
        flop_written[ram_addr[3:0]] = 1'b1;
        expect_valid = 1'b0;
      end else if (ram_ce) begin
        expected = model_mem[ram_addr];
        flop_expected = flop_mem[ram_addr[3:0]];
        expect_valid = 1'b1;
      end
    end
    @(negedge clk);
    ram_ce = 1'b0;
    repeat (2) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d checks failed", errors);
    end
    $finish;
  end

endmodule
