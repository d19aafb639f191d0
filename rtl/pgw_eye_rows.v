// Eye row stores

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

  `include "pgw_eye.vh"

  localparam integer CH_IDX_W = 2;

  input wire clk;
  input wire rst_n;

  // Writes and clears, already filtered by the lock
  input wire [NUM_CH-1:0] rows_we;
  input wire [NUM_CH*PGW_EYE_ROW_W-1:0] rows_addr;
  input wire [NUM_CH*PGW_EYE_ENTRY_W-1:0] rows_data;
  input wire [NUM_CH-1:0] rows_clear;

  // Fill read
  input wire [CH_IDX_W-1:0] fill_chan;
  input wire [PGW_EYE_ROW_W-1:0] fill_row;
  output reg [PGW_EYE_ENTRY_W-1:0] fill_entry;

  // Debug read, {channel, row}
  input wire [PGW_EYE_RS_IDX_W-1:0] dbg_addr;
  output wire [PGW_EYE_ENTRY_W-1:0] dbg_entry;

  wire [PGW_EYE_ENTRY_W-1:0] entry_fill_ch[0:NUM_CH-1];
  wire [PGW_EYE_ENTRY_W-1:0] entry_dbg_ch[0:NUM_CH-1];
  wire [CH_IDX_W-1:0] dbg_chan = dbg_addr[PGW_EYE_RS_IDX_W-1-:CH_IDX_W];
  wire [PGW_EYE_ROW_W-1:0] dbg_row = dbg_addr[PGW_EYE_ROW_W-1:0];

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_chan
      reg [PGW_EYE_ENTRY_W-1:0] entry_q[0:PGW_EYE_ROWS-1];
      wire [PGW_EYE_ROW_W-1:0] write_row = rows_addr[gc*PGW_EYE_ROW_W+:PGW_EYE_ROW_W];
      integer ir;

      // Clear first, then let a write of the same clock land
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (ir = 0; ir < PGW_EYE_ROWS; ir = ir + 1) begin
            entry_q[ir] <= PGW_EYE_ENTRY_EMPTY;
          end
        end else begin
          for (ir = 0; ir < PGW_EYE_ROWS; ir = ir + 1) begin
            if (rows_we[gc] && write_row == ir[PGW_EYE_ROW_W-1:0]) begin
              entry_q[ir] <= rows_data[gc*PGW_EYE_ENTRY_W+:PGW_EYE_ENTRY_W];
            end else if (rows_clear[gc]) begin
              entry_q[ir] <= PGW_EYE_ENTRY_EMPTY;
            end
          end
        end
      end

      assign entry_fill_ch[gc] = entry_q[fill_row];
      assign entry_dbg_ch[gc]  = entry_q[dbg_row];
    end
  endgenerate

  // Select the job's channel for the fill
  integer ic;
  always @(*) begin
    fill_entry = PGW_EYE_ENTRY_EMPTY;
    for (ic = 0; ic < NUM_CH; ic = ic + 1) begin
      if (fill_chan == ic[CH_IDX_W-1:0]) begin
        fill_entry = entry_fill_ch[ic];
      end
    end
  end

  // Register the debug read, zero for a channel the build does not have
  reg [PGW_EYE_ENTRY_W-1:0] dbg_entry_q;
  reg [PGW_EYE_ENTRY_W-1:0] dbg_pick;
  integer id;

  always @(*) begin
    dbg_pick = {PGW_EYE_ENTRY_W{1'b0}};
    for (id = 0; id < NUM_CH; id = id + 1) begin
      if (dbg_chan == id[CH_IDX_W-1:0]) begin
        dbg_pick = entry_dbg_ch[id];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_entry_q <= {PGW_EYE_ENTRY_W{1'b0}};
    end else begin
      dbg_entry_q <= dbg_pick;
    end
  end

  assign dbg_entry = dbg_entry_q;

endmodule
