// Known control outputs after reset

module pgw_top_known_chk (
    clk,
    rst_n,
    mc_dfi_rddata_valid,
    mc_dfi_init_complete,
    mc_dfi_phyupd_req,
    mc_dfi_phyupd_type,
    mc_dfi_ctrlupd_ack,
    phy_dfi_cke,
    phy_dfi_reset_n,
    phy_dfi_wrdata_en,
    phy_dfi_rddata_en,
    clk_sp_req,
    pready,
    pslverr,
    irq
);

  parameter integer NUM_CH = 4;
  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH*PGW_PHASES-1:0] mc_dfi_rddata_valid;
  input wire [NUM_CH-1:0] mc_dfi_init_complete;
  input wire [NUM_CH-1:0] mc_dfi_phyupd_req;
  input wire [NUM_CH*2-1:0] mc_dfi_phyupd_type;
  input wire [NUM_CH-1:0] mc_dfi_ctrlupd_ack;
  input wire [NUM_CH*PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  input wire [NUM_CH-1:0] phy_dfi_reset_n;
  input wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_wrdata_en;
  input wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_rddata_en;
  input wire clk_sp_req;
  input wire pready;
  input wire pslverr;
  input wire irq;

  reg reset_seen = 1'b0;
  reg released = 1'b0;
  integer checked = 0;
  integer unknown = 0;

  // Note the first reset
  always @(negedge rst_n) reset_seen <= 1'b1;

  // Check every control output on each clock after the reset is released
  always @(negedge clk) begin
    if (reset_seen && rst_n === 1'b1) begin
      if (!released) begin
        released = 1'b1;
        $display("known_chk: reset released at %0t, checking the control outputs", $time);
      end
      checked = checked + 1;
      if ($isunknown(
              {
                mc_dfi_rddata_valid,
                mc_dfi_init_complete,
                mc_dfi_phyupd_req,
                mc_dfi_phyupd_type,
                mc_dfi_ctrlupd_ack,
                phy_dfi_cke,
                phy_dfi_reset_n,
                phy_dfi_wrdata_en,
                phy_dfi_rddata_en,
                clk_sp_req,
                pready,
                pslverr,
                irq
              }
          )) begin
        unknown = unknown + 1;
        if (unknown <= 10) begin
          $display(
              "ERROR known_chk: unknown control output at %0t: init_complete %b phyupd_req %b phyupd_type %b ctrlupd_ack %b rddata_valid %b cke %b reset_n %b wrdata_en %b rddata_en %b clk_sp_req %b pready %b pslverr %b irq %b",
              $time, mc_dfi_init_complete, mc_dfi_phyupd_req, mc_dfi_phyupd_type,
              mc_dfi_ctrlupd_ack, mc_dfi_rddata_valid, phy_dfi_cke, phy_dfi_reset_n,
              phy_dfi_wrdata_en, phy_dfi_rddata_en, clk_sp_req, pready, pslverr, irq);
        end
      end
    end
  end

  // Report the count, and fail a run in which no clock was checked
  final begin
    $display("known_chk: %0d clocks checked after reset, %0d with an unknown control output",
             checked, unknown);
    if (checked == 0) $display("ERROR known_chk: no clock was checked after a reset");
  end

endmodule

bind pgw_top pgw_top_known_chk #(
    .NUM_CH  (NUM_CH),
    .NUM_RANK(NUM_RANK)
) u_known_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mc_dfi_rddata_valid (mc_dfi_rddata_valid),
    .mc_dfi_init_complete(mc_dfi_init_complete),
    .mc_dfi_phyupd_req   (mc_dfi_phyupd_req),
    .mc_dfi_phyupd_type  (mc_dfi_phyupd_type),
    .mc_dfi_ctrlupd_ack  (mc_dfi_ctrlupd_ack),
    .phy_dfi_cke         (phy_dfi_cke),
    .phy_dfi_reset_n     (phy_dfi_reset_n),
    .phy_dfi_wrdata_en   (phy_dfi_wrdata_en),
    .phy_dfi_rddata_en   (phy_dfi_rddata_en),
    .clk_sp_req          (clk_sp_req),
    .pready              (pready),
    .pslverr             (pslverr),
    .irq                 (irq)
);
