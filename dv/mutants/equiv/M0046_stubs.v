// Proof stand-ins for the map RAM macro and the row stores

module fakeram_256x128 (
    output reg  [127:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [127:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  // Load an undriven word, which the proof reads as a free value, on every access. The miter
  // ties the words of both copies together where both read one address in the same clock.
  wire [127:0] fetch;

  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= fetch;
    end
  end

endmodule

module pgw_eye_rows (
    clk,
    rst_n,
    rows_we,
    rows_addr,
    rows_data,
    rows_clear,
    fill_chan,
    fill_row,
    fill_entry,
    dbg_addr,
    dbg_entry
);

  parameter integer NUM_CH = 4;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH-1:0] rows_we;
  input wire [NUM_CH*6-1:0] rows_addr;
  input wire [NUM_CH*16-1:0] rows_data;
  input wire [NUM_CH-1:0] rows_clear;
  input wire [1:0] fill_chan;
  input wire [5:0] fill_row;
  output wire [15:0] fill_entry;
  input wire [7:0] dbg_addr;
  output wire [15:0] dbg_entry;

  // Leave the entries undriven, so the proof reads them as free values, which the miter makes
  // equal in both copies.

endmodule
