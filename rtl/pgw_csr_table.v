// Timing table and watchdog bounds

module pgw_csr_table (
    clk,
    rst_n,
    table_wr,
    wdog_wr,
    apb_idx,
    apb_wdata,
    table_rd,
    wdog_rd,
    csr_table,
    csr_wdog
);

  `include "pgw_defs.vh"
  `include "pgw_table.vh"
  `include "pgw_regs.vh"

  localparam integer IDX_W = PGW_RES_ADDR_W;

  // Read arrays padded to a power of two so that every index reads a defined value
  localparam integer WDOG_SLOTS = 16;
  localparam integer TBL_SLOTS = 1 << PGW_TBL_IDX_W;

  input wire clk;
  input wire rst_n;

  // Register access
  input wire table_wr;
  input wire wdog_wr;
  input wire [IDX_W-1:0] apb_idx;
  input wire [PGW_TBL_W-1:0] apb_wdata;
  output wire [PGW_TBL_W-1:0] table_rd;
  output wire [PGW_TIME_W-1:0] wdog_rd;

  // Broadcast contents
  output wire [PGW_TBL_BUS_W-1:0] csr_table;
  output wire [PGW_NUM_WDOG*PGW_TIME_W-1:0] csr_wdog;

  // Watchdog bounds
  wire [PGW_TIME_W-1:0] wdog_entry[0:WDOG_SLOTS-1];

  genvar gw;
  generate
    for (gw = 0; gw < PGW_NUM_WDOG; gw = gw + 1) begin : g_wdog
      reg [PGW_TIME_W-1:0] wdog_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wdog_q <= PGW_RST_WDOG[PGW_TIME_W-1:0];
        end else if (wdog_wr && apb_idx == gw) begin
          wdog_q <= apb_wdata[PGW_TIME_W-1:0];
        end
      end
      assign wdog_entry[gw] = wdog_q;
      assign csr_wdog[gw*PGW_TIME_W+:PGW_TIME_W] = wdog_q;
    end

    for (gw = PGW_NUM_WDOG; gw < WDOG_SLOTS; gw = gw + 1) begin : g_wdog_pad
      assign wdog_entry[gw] = {PGW_TIME_W{1'b0}};
    end
  endgenerate

  assign wdog_rd = wdog_entry[apb_idx[3:0]];

  // Timing and mode-register table
  wire [PGW_TBL_W-1:0] table_entry[0:TBL_SLOTS-1];

  genvar gt;
  generate
    for (gt = 0; gt < PGW_TBL_ENTRIES; gt = gt + 1) begin : g_table
      reg [PGW_TBL_W-1:0] entry_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q <= {PGW_TBL_W{1'b0}};
        end else if (table_wr && apb_idx == gt) begin
          entry_q <= apb_wdata;
        end
      end
      assign table_entry[gt] = entry_q;
      assign csr_table[gt*PGW_TBL_W+:PGW_TBL_W] = entry_q;
    end

    for (gt = PGW_TBL_ENTRIES; gt < TBL_SLOTS; gt = gt + 1) begin : g_table_pad
      assign table_entry[gt] = {PGW_TBL_W{1'b0}};
    end
  endgenerate

  assign table_rd = table_entry[apb_idx[PGW_TBL_IDX_W-1:0]];

endmodule
