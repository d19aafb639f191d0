// Simulation model of the 256x64 RAM macro

module fakeram_256x64 (
    output reg  [63:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  reg [63:0] mem[0:255];

  // Write a whole word
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Register read data, unknown after a write
  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? {64{1'bx}} : mem[addr_in];
    end
  end

endmodule
