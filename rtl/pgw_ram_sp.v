// Single-port RAM

module pgw_ram_sp #(
    parameter integer DEPTH  = 16,
    parameter integer WIDTH  = 8,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              ram_ce,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_DEPTH = 256;
  localparam integer MACRO_ADDR_W = 8;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      // Write a whole word
      always @(posedge clk) begin
        if (ram_ce && ram_we) begin
          ram_mem[ram_addr] <= ram_wdata;
        end
      end

      // Register read data until the next read
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_rdata_q <= {WIDTH{1'b0}};
        end else if (ram_ce && !ram_we) begin
          ram_rdata_q <= ram_mem[ram_addr];
        end
      end

      assign ram_rdata = ram_rdata_q;
    end else if (DEPTH == MACRO_DEPTH && WIDTH == 64 && ADDR_W == MACRO_ADDR_W) begin : g_macro_64
      fakeram_256x64 u_macro (
          .rd_out (ram_rdata),
          .addr_in(ram_addr),
          .we_in  (ram_we),
          .wd_in  (ram_wdata),
          .clk    (clk),
          .ce_in  (ram_ce)
      );
    end else if (DEPTH == MACRO_DEPTH && WIDTH == 128 && ADDR_W == MACRO_ADDR_W) begin : g_macro_128
      fakeram_256x128 u_macro (
          .rd_out (ram_rdata),
          .addr_in(ram_addr),
          .we_in  (ram_we),
          .wd_in  (ram_wdata),
          .clk    (clk),
          .ce_in  (ram_ce)
      );
    end else begin : g_no_macro
      // Stop elaboration on a size with no macro, since an instance of an undefined module is an error in every tool.
      pgw_ram_sp_size_has_no_macro u_no_macro ();
    end
  endgenerate

endmodule
