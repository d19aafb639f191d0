// DFI register stage assertions

module pgw_dfi_mux_chk #(
    parameter integer NUM_RANK = 2,
    parameter integer PHASES = 4,
    parameter integer ADDR_W = 24,
    parameter integer DATA_W = 128,
    parameter integer MASK_W = 16,
    parameter [1:0] OWN_MC = 2'd2
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] own_state,
    input wire [ADDR_W-1:0] mc_dfi_address,
    input wire [PHASES*NUM_RANK-1:0] mc_dfi_cs,
    input wire [PHASES*NUM_RANK-1:0] mc_dfi_cke,
    input wire mc_dfi_reset_n,
    input wire [DATA_W-1:0] mc_dfi_wrdata,
    input wire [MASK_W-1:0] mc_dfi_wrdata_mask,
    input wire [PHASES-1:0] mc_dfi_wrdata_en,
    input wire [PHASES-1:0] mc_dfi_rddata_en,
    input wire [DATA_W-1:0] mc_dfi_rddata,
    input wire [MASK_W-1:0] mc_dfi_rddata_dbi,
    input wire [PHASES-1:0] mc_dfi_rddata_valid,
    input wire [ADDR_W-1:0] eng_address,
    input wire [PHASES*NUM_RANK-1:0] eng_cs,
    input wire [PHASES*NUM_RANK-1:0] eng_cke,
    input wire eng_reset_n,
    input wire [PHASES-1:0] eng_rddata_en,
    input wire [PHASES-1:0] eng_wrdata_en,
    input wire [DATA_W-1:0] eng_wrdata,
    input wire [MASK_W-1:0] eng_wrdata_mask,
    input wire [ADDR_W-1:0] phy_dfi_address,
    input wire [PHASES*NUM_RANK-1:0] phy_dfi_cs,
    input wire [PHASES*NUM_RANK-1:0] phy_dfi_cke,
    input wire phy_dfi_reset_n,
    input wire [DATA_W-1:0] phy_dfi_wrdata,
    input wire [MASK_W-1:0] phy_dfi_wrdata_mask,
    input wire [PHASES-1:0] phy_dfi_wrdata_en,
    input wire [PHASES-1:0] phy_dfi_rddata_en,
    input wire [DATA_W-1:0] phy_dfi_rddata,
    input wire [MASK_W-1:0] phy_dfi_rddata_dbi,
    input wire [PHASES-1:0] phy_dfi_rddata_valid,
    input wire blk_rd_busy
);

  wire own_mc = (own_state == OWN_MC);
  wire [ADDR_W+2*PHASES*NUM_RANK+1+2*PHASES+DATA_W+MASK_W-1:0] mc_bus = {
    mc_dfi_address,
    mc_dfi_cs,
    mc_dfi_cke,
    mc_dfi_reset_n,
    mc_dfi_wrdata_en,
    mc_dfi_rddata_en,
    mc_dfi_wrdata,
    mc_dfi_wrdata_mask
  };
  wire [ADDR_W+2*PHASES*NUM_RANK+1+2*PHASES+DATA_W+MASK_W-1:0] eng_bus = {
    eng_address,
    eng_cs,
    eng_cke,
    eng_reset_n,
    eng_wrdata_en,
    eng_rddata_en,
    eng_wrdata,
    eng_wrdata_mask
  };
  wire [ADDR_W+2*PHASES*NUM_RANK+1+2*PHASES+DATA_W+MASK_W-1:0] phy_bus = {
    phy_dfi_address,
    phy_dfi_cs,
    phy_dfi_cke,
    phy_dfi_reset_n,
    phy_dfi_wrdata_en,
    phy_dfi_rddata_en,
    phy_dfi_wrdata,
    phy_dfi_wrdata_mask
  };

  // Give the PHY bus to one owner through one register stage
  a_stage_mc :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      own_mc
  ) |-> (phy_bus == $past(
      mc_bus
  )))
  else $error("pgw_dfi_mux: PHY bus is not the controller's previous clock in MC");

  a_stage_eng :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      own_mc
  ) |-> (phy_bus == $past(
      eng_bus
  )))
  else $error("pgw_dfi_mux: PHY bus is not the engine's previous clock outside MC");

  // Return reads through one register stage to their owner
  a_stage_rd_data :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ({mc_dfi_rddata, mc_dfi_rddata_dbi} == $past(
      {phy_dfi_rddata, phy_dfi_rddata_dbi}
  )))
  else $error("pgw_dfi_mux: read data is not the PHY's previous clock");

  a_stage_rd_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      own_mc && !blk_rd_busy
  ) |-> (mc_dfi_rddata_valid == $past(
      phy_dfi_rddata_valid
  )))
  else $error("pgw_dfi_mux: controller read valid lost in MC");

  a_stage_rd_blk :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      blk_rd_busy
  ) |-> (mc_dfi_rddata_valid == '0))
  else $error("pgw_dfi_mux: a block read returned to the controller");

  // Keep the PHY bus idle in reset. Start one edge into the reset, because a
  // reset that is low from the first clock gives the flops no edge before it.
  logic reset_held = 1'b0;

  always_ff @(posedge clk) reset_held <= !rst_n;

  a_stage_reset :
  assert property (@(posedge clk)
      !rst_n && reset_held |-> ((phy_dfi_cs == '0) && (phy_dfi_cke == '0) && !phy_dfi_reset_n &&
      (phy_dfi_wrdata_en == '0) && (phy_dfi_rddata_en == '0) && (mc_dfi_rddata_valid == '0)))
  else $error("pgw_dfi_mux: PHY bus not idle in reset");

endmodule

bind pgw_dfi_mux pgw_dfi_mux_chk #(
    .NUM_RANK(NUM_RANK),
    .PHASES  (PGW_PHASES),
    .ADDR_W  (PGW_ADDR_W),
    .DATA_W  (PGW_DATA_W),
    .MASK_W  (PGW_MASK_W),
    .OWN_MC  (PGW_OWN_MC)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .own_state(own_state),
    .mc_dfi_address(mc_dfi_address),
    .mc_dfi_cs(mc_dfi_cs),
    .mc_dfi_cke(mc_dfi_cke),
    .mc_dfi_reset_n(mc_dfi_reset_n),
    .mc_dfi_wrdata(mc_dfi_wrdata),
    .mc_dfi_wrdata_mask(mc_dfi_wrdata_mask),
    .mc_dfi_wrdata_en(mc_dfi_wrdata_en),
    .mc_dfi_rddata_en(mc_dfi_rddata_en),
    .mc_dfi_rddata(mc_dfi_rddata),
    .mc_dfi_rddata_dbi(mc_dfi_rddata_dbi),
    .mc_dfi_rddata_valid(mc_dfi_rddata_valid),
    .eng_address(eng_address),
    .eng_cs(eng_cs),
    .eng_cke(eng_cke),
    .eng_reset_n(eng_reset_n),
    .eng_rddata_en(eng_rddata_en),
    .eng_wrdata_en(eng_wrdata_en),
    .eng_wrdata(eng_wrdata),
    .eng_wrdata_mask(eng_wrdata_mask),
    .phy_dfi_address(phy_dfi_address),
    .phy_dfi_cs(phy_dfi_cs),
    .phy_dfi_cke(phy_dfi_cke),
    .phy_dfi_reset_n(phy_dfi_reset_n),
    .phy_dfi_wrdata(phy_dfi_wrdata),
    .phy_dfi_wrdata_mask(phy_dfi_wrdata_mask),
    .phy_dfi_wrdata_en(phy_dfi_wrdata_en),
    .phy_dfi_rddata_en(phy_dfi_rddata_en),
    .phy_dfi_rddata(phy_dfi_rddata),
    .phy_dfi_rddata_dbi(phy_dfi_rddata_dbi),
    .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
    .blk_rd_busy(blk_rd_busy)
);
