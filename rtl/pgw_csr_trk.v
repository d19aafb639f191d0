// Update window and tracking registers

module pgw_csr_trk (
    clk,
    rst_n,
    paddr,
    trk_dec_hit,
    trk_dec_idx,
    trk_dec_unit_bad,
    trk_dec_read_only,
    trk_dec_guarded,
    trk_wr,
    apb_idx,
    apb_wdata,
    trk_rd_data,
    csr_backoff,
    csr_trk_en,
    csr_trk_bursts,
    csr_trk_bound,
    csr_trk_dist,
    csr_trk_period,
    csr_trk_gain,
    csr_trk_mr4_low,
    csr_trk_mr4_high,
    ch_upd_stat,
    ch_trk_stat
);

  parameter integer NUM_CH = 4;

  `include "pgw_defs.vh"
  `include "pgw_regs.vh"

  // Local sizes
  localparam integer IDX_W = PGW_RES_ADDR_W;
  localparam integer SUB_W = 5;
  localparam integer STAT_W = 32;
  localparam integer WORD_LSB = 2;
  localparam integer CH_BLOCK_LSB = 8;
  localparam integer CH_STRIDE_LSB = 5;
  localparam integer CH_NUM_W = 3;

  // Register indices inside the block
  localparam [SUB_W-1:0] SUB_UPD_CFG = 5'd0;
  localparam [SUB_W-1:0] SUB_TRK_CTRL = 5'd1;
  localparam [SUB_W-1:0] SUB_TRK_PERIOD = 5'd2;
  localparam [SUB_W-1:0] SUB_TRK_GAIN = 5'd3;
  localparam [SUB_W-1:0] SUB_TRK_MR4 = 5'd4;
  localparam [1:0] SUB_CH_TRK = 2'd1;
  localparam [1:0] SUB_CH_UPD = 2'd2;
  localparam [CH_NUM_W-1:0] CH_LIMIT = NUM_CH[CH_NUM_W-1:0];

  input wire clk;
  input wire rst_n;

  // Setup-cycle decode
  input wire [PGW_APB_ADDR_W-1:0] paddr;
  output reg trk_dec_hit;
  output reg [IDX_W-1:0] trk_dec_idx;
  output reg trk_dec_unit_bad;
  output reg trk_dec_read_only;
  output reg trk_dec_guarded;

  // Access-cycle write and read
  input wire trk_wr;
  input wire [IDX_W-1:0] apb_idx;
  input wire [PGW_APB_DATA_W-1:0] apb_wdata;
  output reg [PGW_APB_DATA_W-1:0] trk_rd_data;

  // Configuration
  output wire [15:0] csr_backoff;
  output wire csr_trk_en;
  output wire [1:0] csr_trk_bursts;
  output wire [7:0] csr_trk_bound;
  output wire [7:0] csr_trk_dist;
  output wire [31:0] csr_trk_period;
  output wire [15:0] csr_trk_gain;
  output wire [7:0] csr_trk_mr4_low;
  output wire [7:0] csr_trk_mr4_high;

  // Channel status
  input wire [NUM_CH*STAT_W-1:0] ch_upd_stat;
  input wire [NUM_CH*STAT_W-1:0] ch_trk_stat;

  // Ignore the byte offset and the index bits above the block's
  wire unused_trk = &{1'b0, paddr[WORD_LSB-1:0], apb_idx[IDX_W-1:SUB_W]};

  // Decode the block's addresses
  wire [PGW_APB_ADDR_W-1:0] word_addr = {paddr[PGW_APB_ADDR_W-1:WORD_LSB], 2'b00};
  wire [PGW_APB_ADDR_W-1:CH_BLOCK_LSB] addr_page = paddr[PGW_APB_ADDR_W-1:CH_BLOCK_LSB];
  wire in_chan_block = addr_page == PGW_REG_CH_BASE[PGW_APB_ADDR_W-1:CH_BLOCK_LSB];
  wire [CH_NUM_W-1:0] dec_chan = paddr[CH_BLOCK_LSB-1:CH_STRIDE_LSB];
  wire [4:0] dec_chan_ofs = {paddr[CH_STRIDE_LSB-1:WORD_LSB], 2'b00};

  always @(*) begin
    trk_dec_hit = 1'b0;
    trk_dec_idx = {IDX_W{1'b0}};
    trk_dec_unit_bad = 1'b0;
    trk_dec_read_only = 1'b0;
    trk_dec_guarded = 1'b0;
    if (in_chan_block) begin
      trk_dec_unit_bad  = dec_chan >= CH_LIMIT;
      trk_dec_read_only = 1'b1;
      case (dec_chan_ofs)
        PGW_REG_CH_TRK[4:0]: begin
          trk_dec_hit = 1'b1;
          trk_dec_idx = {{(IDX_W - 2 - CH_NUM_W) {1'b0}}, SUB_CH_TRK, dec_chan};
        end
        PGW_REG_CH_UPD[4:0]: begin
          trk_dec_hit = 1'b1;
          trk_dec_idx = {{(IDX_W - 2 - CH_NUM_W) {1'b0}}, SUB_CH_UPD, dec_chan};
        end
        default: trk_dec_hit = 1'b0;
      endcase
    end else begin
      trk_dec_hit = 1'b1;
      case (word_addr)
        PGW_REG_UPD_CFG: trk_dec_idx = {{(IDX_W - SUB_W) {1'b0}}, SUB_UPD_CFG};
        PGW_REG_TRK_CTRL: trk_dec_idx = {{(IDX_W - SUB_W) {1'b0}}, SUB_TRK_CTRL};
        PGW_REG_TRK_PERIOD: trk_dec_idx = {{(IDX_W - SUB_W) {1'b0}}, SUB_TRK_PERIOD};
        PGW_REG_TRK_GAIN: trk_dec_idx = {{(IDX_W - SUB_W) {1'b0}}, SUB_TRK_GAIN};
        PGW_REG_TRK_MR4: trk_dec_idx = {{(IDX_W - SUB_W) {1'b0}}, SUB_TRK_MR4};
        default: trk_dec_hit = 1'b0;
      endcase

      // Refuse tracking configuration while a channel is busy, but let the
      // back-off change at any time
      trk_dec_guarded = (word_addr != PGW_REG_UPD_CFG);
    end
  end

  // Configuration registers
  reg [15:0] backoff_q;
  reg trk_en_q;
  reg [1:0] trk_bursts_q;
  reg [7:0] trk_bound_q;
  reg [7:0] trk_dist_q;
  reg [31:0] trk_period_q;
  reg [15:0] trk_gain_q;
  reg [7:0] trk_mr4_low_q;
  reg [7:0] trk_mr4_high_q;

  wire [SUB_W-1:0] apb_sub = apb_idx[SUB_W-1:0];
  wire wr_upd_cfg = trk_wr && apb_sub == SUB_UPD_CFG;
  wire wr_trk_ctrl = trk_wr && apb_sub == SUB_TRK_CTRL;
  wire wr_trk_period = trk_wr && apb_sub == SUB_TRK_PERIOD;
  wire wr_trk_gain = trk_wr && apb_sub == SUB_TRK_GAIN;
  wire wr_trk_mr4 = trk_wr && apb_sub == SUB_TRK_MR4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backoff_q <= PGW_RST_UPD_CFG[PGW_UC_BACKOFF_LSB+:16];
      trk_en_q <= PGW_RST_TRK_CTRL[PGW_TK_EN_BIT];
      trk_bursts_q <= PGW_RST_TRK_CTRL[PGW_TK_BURSTS_LSB+:2];
      trk_bound_q <= PGW_RST_TRK_CTRL[PGW_TK_BOUND_LSB+:8];
      trk_dist_q <= PGW_RST_TRK_CTRL[PGW_TK_DIST_LSB+:8];
      trk_period_q <= PGW_RST_TRK_PERIOD;
      trk_gain_q <= PGW_RST_TRK_GAIN[15:0];
      trk_mr4_low_q <= PGW_RST_TRK_MR4[PGW_TM_LOW_LSB+:8];
      trk_mr4_high_q <= PGW_RST_TRK_MR4[PGW_TM_HIGH_LSB+:8];
    end else begin
      if (wr_upd_cfg) backoff_q <= apb_wdata[PGW_UC_BACKOFF_LSB+:16];
      if (wr_trk_ctrl) begin
        trk_en_q <= apb_wdata[PGW_TK_EN_BIT];
        trk_bursts_q <= apb_wdata[PGW_TK_BURSTS_LSB+:2];
        trk_bound_q <= apb_wdata[PGW_TK_BOUND_LSB+:8];
        trk_dist_q <= apb_wdata[PGW_TK_DIST_LSB+:8];
      end
      if (wr_trk_period) trk_period_q <= apb_wdata;
      if (wr_trk_gain) trk_gain_q <= apb_wdata[15:0];
      if (wr_trk_mr4) begin
        trk_mr4_low_q  <= apb_wdata[PGW_TM_LOW_LSB+:8];
        trk_mr4_high_q <= apb_wdata[PGW_TM_HIGH_LSB+:8];
      end
    end
  end

  // Select the channel status words
  reg [STAT_W-1:0] chan_trk_rd;
  reg [STAT_W-1:0] chan_upd_rd;
  integer ic;

  always @(*) begin
    chan_trk_rd = {STAT_W{1'b0}};
    chan_upd_rd = {STAT_W{1'b0}};
    for (ic = 0; ic < NUM_CH; ic = ic + 1) begin
      if (apb_idx[CH_NUM_W-1:0] == ic[CH_NUM_W-1:0]) begin
        chan_trk_rd = ch_trk_stat[ic*STAT_W+:STAT_W];
        chan_upd_rd = ch_upd_stat[ic*STAT_W+:STAT_W];
      end
    end
  end

  // Read the selected register
  wire [1:0] apb_ch_sub = apb_idx[CH_NUM_W+:2];

  always @(*) begin
    trk_rd_data = {PGW_APB_DATA_W{1'b0}};
    if (apb_ch_sub == SUB_CH_TRK) begin
      trk_rd_data = chan_trk_rd & PGW_CH_TRK_MASK;
    end else if (apb_ch_sub == SUB_CH_UPD) begin
      trk_rd_data = chan_upd_rd;
    end else begin
      case (apb_sub)
        SUB_UPD_CFG: trk_rd_data[PGW_UC_BACKOFF_LSB+:16] = backoff_q;
        SUB_TRK_CTRL: begin
          trk_rd_data[PGW_TK_EN_BIT] = trk_en_q;
          trk_rd_data[PGW_TK_BURSTS_LSB+:2] = trk_bursts_q;
          trk_rd_data[PGW_TK_BOUND_LSB+:8] = trk_bound_q;
          trk_rd_data[PGW_TK_DIST_LSB+:8] = trk_dist_q;
        end
        SUB_TRK_PERIOD: trk_rd_data = trk_period_q;
        SUB_TRK_GAIN: trk_rd_data[15:0] = trk_gain_q;
        SUB_TRK_MR4: begin
          trk_rd_data[PGW_TM_LOW_LSB+:8]  = trk_mr4_low_q;
          trk_rd_data[PGW_TM_HIGH_LSB+:8] = trk_mr4_high_q;
        end
        default: trk_rd_data = {PGW_APB_DATA_W{1'b0}};
      endcase
    end
  end

  // Configuration outputs
  assign csr_backoff = backoff_q;
  assign csr_trk_en = trk_en_q;
  assign csr_trk_bursts = trk_bursts_q;
  assign csr_trk_bound = trk_bound_q;
  assign csr_trk_dist = trk_dist_q;
  assign csr_trk_period = trk_period_q;
  assign csr_trk_gain = trk_gain_q;
  assign csr_trk_mr4_low = trk_mr4_low_q;
  assign csr_trk_mr4_high = trk_mr4_high_q;

endmodule
