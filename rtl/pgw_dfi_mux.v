// DFI register stage and read return

module pgw_dfi_mux (
    clk,
    rst_n,
    own_state,
    mc_dfi_address,
    mc_dfi_cs,
    mc_dfi_cke,
    mc_dfi_reset_n,
    mc_dfi_wrdata,
    mc_dfi_wrdata_mask,
    mc_dfi_wrdata_en,
    mc_dfi_rddata_en,
    mc_dfi_rddata,
    mc_dfi_rddata_dbi,
    mc_dfi_rddata_valid,
    eng_address,
    eng_cs,
    eng_cke,
    eng_reset_n,
    eng_rddata_en,
    phy_dfi_address,
    phy_dfi_cs,
    phy_dfi_cke,
    phy_dfi_reset_n,
    phy_dfi_wrdata,
    phy_dfi_wrdata_mask,
    phy_dfi_wrdata_en,
    phy_dfi_rddata_en,
    phy_dfi_rddata,
    phy_dfi_rddata_dbi,
    phy_dfi_rddata_valid,
    blk_rd_busy,
    ctrl_rd_zero,
    eng_wrdata_en,
    eng_wrdata,
    eng_wrdata_mask
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"

  // Controller read phases in flight, far above what a read latency allows
  localparam integer RD_CNT_W = 12;
  localparam integer PHASE_CNT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [1:0] own_state;

  // Controller side
  input wire [PGW_ADDR_W-1:0] mc_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cke;
  input wire mc_dfi_reset_n;
  input wire [PGW_DATA_W-1:0] mc_dfi_wrdata;
  input wire [PGW_MASK_W-1:0] mc_dfi_wrdata_mask;
  input wire [PGW_PHASES-1:0] mc_dfi_wrdata_en;
  input wire [PGW_PHASES-1:0] mc_dfi_rddata_en;
  output reg [PGW_DATA_W-1:0] mc_dfi_rddata;
  output reg [PGW_MASK_W-1:0] mc_dfi_rddata_dbi;
  output reg [PGW_PHASES-1:0] mc_dfi_rddata_valid;

  // Command engine
  input wire [PGW_ADDR_W-1:0] eng_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] eng_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] eng_cke;
  input wire eng_reset_n;
  input wire [PGW_PHASES-1:0] eng_rddata_en;

  // PHY side
  output reg [PGW_ADDR_W-1:0] phy_dfi_address;
  output reg [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  output reg [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  output reg phy_dfi_reset_n;
  output reg [PGW_DATA_W-1:0] phy_dfi_wrdata;
  output reg [PGW_MASK_W-1:0] phy_dfi_wrdata_mask;
  output reg [PGW_PHASES-1:0] phy_dfi_wrdata_en;
  output reg [PGW_PHASES-1:0] phy_dfi_rddata_en;
  input wire [PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_valid;

  // Read ownership
  input wire blk_rd_busy;
  output wire ctrl_rd_zero;

  // Write data of the command engine
  input wire [PGW_PHASES-1:0] eng_wrdata_en;
  input wire [PGW_DATA_W-1:0] eng_wrdata;
  input wire [PGW_MASK_W-1:0] eng_wrdata_mask;

  // Count the set phases of a clock
  function automatic [PHASE_CNT_W-1:0] phase_count;
    input [PGW_PHASES-1:0] phases;
    integer k;
    begin
      phase_count = {PHASE_CNT_W{1'b0}};
      for (k = 0; k < PGW_PHASES; k = k + 1) begin
        phase_count = phase_count + {{(PHASE_CNT_W - 1) {1'b0}}, phases[k]};
      end
    end
  endfunction

  wire own_mc = (own_state == PGW_OWN_MC);

  // Register the command bus from its owner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_dfi_address <= {PGW_ADDR_W{1'b0}};
      phy_dfi_cs <= {PGW_PHASES * NUM_RANK{1'b0}};
      phy_dfi_cke <= {PGW_PHASES * NUM_RANK{1'b0}};
      phy_dfi_reset_n <= 1'b0;
      phy_dfi_wrdata_en <= {PGW_PHASES{1'b0}};
      phy_dfi_rddata_en <= {PGW_PHASES{1'b0}};
    end else if (own_mc) begin
      phy_dfi_address <= mc_dfi_address;
      phy_dfi_cs <= mc_dfi_cs;
      phy_dfi_cke <= mc_dfi_cke;
      phy_dfi_reset_n <= mc_dfi_reset_n;
      phy_dfi_wrdata_en <= mc_dfi_wrdata_en;
      phy_dfi_rddata_en <= mc_dfi_rddata_en;
    end else begin
      phy_dfi_address <= eng_address;
      phy_dfi_cs <= eng_cs;
      phy_dfi_cke <= eng_cke;
      phy_dfi_reset_n <= eng_reset_n;
      phy_dfi_wrdata_en <= eng_wrdata_en;
      phy_dfi_rddata_en <= eng_rddata_en;
    end
  end

  // Register write data without reset
  always @(posedge clk) begin
    if (own_mc) begin
      phy_dfi_wrdata <= mc_dfi_wrdata;
      phy_dfi_wrdata_mask <= mc_dfi_wrdata_mask;
    end else begin
      phy_dfi_wrdata <= eng_wrdata;
      phy_dfi_wrdata_mask <= eng_wrdata_mask;
    end
  end

  // Count controller read phases in flight
  reg [RD_CNT_W-1:0] ctrl_rd_q;
  reg ctrl_rd_zero_q;
  reg rd_en_mc_q;
  reg [PHASE_CNT_W-1:0] rd_ret_q;

  // Mark read enables that the controller put on the PHY side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_mc_q <= 1'b0;
    end else begin
      rd_en_mc_q <= own_mc;
    end
  end

  // Count issues at the output register and returns one clock late, so that no
  // input port reaches the adder. The zero flag adds this clock's returns and
  // controller reads back in and so stays exact.
  wire [PHASE_CNT_W-1:0] rd_issued = rd_en_mc_q ? phase_count(
      phy_dfi_rddata_en
  ) : {PHASE_CNT_W{1'b0}};
  wire [PHASE_CNT_W-1:0] rd_returned = blk_rd_busy ? {PHASE_CNT_W{1'b0}} : phase_count(
      phy_dfi_rddata_valid
  );
  wire [RD_CNT_W:0] rd_sum = {1'b0, ctrl_rd_q} + {{(RD_CNT_W - PHASE_CNT_W + 1) {1'b0}}, rd_issued};
  wire [RD_CNT_W:0] rd_left = rd_sum - {{(RD_CNT_W - PHASE_CNT_W + 1) {1'b0}}, rd_ret_q};
  wire rd_under = (rd_sum < {{(RD_CNT_W - PHASE_CNT_W + 1) {1'b0}}, rd_ret_q});
  wire [RD_CNT_W-1:0] ctrl_rd_next = rd_under ? {RD_CNT_W{1'b0}} :
      (rd_left[RD_CNT_W] ? {RD_CNT_W{1'b1}} : rd_left[RD_CNT_W-1:0]);

  // Find the count empty after this clock's returns
  wire rd_next_small = ~|ctrl_rd_next[RD_CNT_W-1:PHASE_CNT_W];
  wire rd_drained = rd_next_small & (ctrl_rd_next[PHASE_CNT_W-1:0] <= rd_returned);
  wire rd_new = own_mc & |mc_dfi_rddata_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_rd_q <= {RD_CNT_W{1'b0}};
      rd_ret_q <= {PHASE_CNT_W{1'b0}};
      ctrl_rd_zero_q <= 1'b1;
    end else begin
      ctrl_rd_q <= ctrl_rd_next;
      rd_ret_q <= rd_returned;
      ctrl_rd_zero_q <= rd_drained & ~rd_new;
    end
  end

  assign ctrl_rd_zero = ctrl_rd_zero_q;

  // Return reads to the controller unless the block owns them
  wire rd_to_mc = ~blk_rd_busy & (own_mc | ~ctrl_rd_zero_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_dfi_rddata_valid <= {PGW_PHASES{1'b0}};
    end else begin
      mc_dfi_rddata_valid <= rd_to_mc ? phy_dfi_rddata_valid : {PGW_PHASES{1'b0}};
    end
  end

  always @(posedge clk) begin
    mc_dfi_rddata <= phy_dfi_rddata;
    mc_dfi_rddata_dbi <= phy_dfi_rddata_dbi;
  end

endmodule
