// Known control outputs after reset

module pgw_top_known_chk (
    clk,
    rst_n,
    mc_dfi_rddata_valid,
    mc_dfi_init_complete,
    mc_dfi_phyupd_req,
    mc_dfi_phyupd_type,
    mc_dfi_ctrlupd_ack,
    phy_dfi_cs,
    phy_dfi_cke,
    phy_dfi_reset_n,
    phy_dfi_wrdata_en,
    phy_dfi_rddata_en,
    phy_ca_code,
    phy_cs_code,
    phy_wdqs_code,
    phy_gate_code,
    phy_gate_coarse,
    phy_trk_code,
    phy_rdq_code,
    phy_wdq_code,
    phy_hvref_code,
    phy_train_dq_oe,
    phy_train_dqs,
    clk_sp_req,
    pready,
    pslverr,
    irq
);

  parameter integer NUM_CH = 4;
  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"

  localparam integer GROUPS = 23;

  input wire clk;
  input wire rst_n;
  input wire [NUM_CH*PGW_PHASES-1:0] mc_dfi_rddata_valid;
  input wire [NUM_CH-1:0] mc_dfi_init_complete;
  input wire [NUM_CH-1:0] mc_dfi_phyupd_req;
  input wire [NUM_CH*2-1:0] mc_dfi_phyupd_type;
  input wire [NUM_CH-1:0] mc_dfi_ctrlupd_ack;
  input wire [NUM_CH*PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  input wire [NUM_CH*PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  input wire [NUM_CH-1:0] phy_dfi_reset_n;
  input wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_wrdata_en;
  input wire [NUM_CH*PGW_PHASES-1:0] phy_dfi_rddata_en;
  input wire [NUM_CH*NUM_RANK*PGW_CA_W*PGW_TAP_W-1:0] phy_ca_code;
  input wire [NUM_CH*NUM_RANK*PGW_TAP_W-1:0] phy_cs_code;
  input wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_wdqs_code;
  input wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_gate_code;
  input wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_COARSE_W-1:0] phy_gate_coarse;
  input wire [NUM_CH*NUM_RANK*PGW_BYTES*PGW_TAP_W-1:0] phy_trk_code;
  input wire [NUM_CH*NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] phy_rdq_code;
  input wire [NUM_CH*NUM_RANK*PGW_LANES*PGW_TAP_W-1:0] phy_wdq_code;
  input wire [NUM_CH*PGW_VCODE_W-1:0] phy_hvref_code;
  input wire [NUM_CH*PGW_DQ_W-1:0] phy_train_dq_oe;
  input wire [NUM_CH*PGW_BYTES-1:0] phy_train_dqs;
  input wire clk_sp_req;
  input wire pready;
  input wire pslverr;
  input wire irq;

  reg reset_seen = 1'b0;
  reg released = 1'b0;
  integer checked = 0;
  integer unknown = 0;
  reg [GROUPS-1:0] unknown_groups;
  reg [32*8-1:0] group_name[0:GROUPS-1];
  integer group;

  // Name each checked output
  initial begin
    group_name[0]  = "mc_dfi_rddata_valid";
    group_name[1]  = "mc_dfi_init_complete";
    group_name[2]  = "mc_dfi_phyupd_req";
    group_name[3]  = "mc_dfi_phyupd_type";
    group_name[4]  = "mc_dfi_ctrlupd_ack";
    group_name[5]  = "phy_dfi_cs";
    group_name[6]  = "phy_dfi_cke";
    group_name[7]  = "phy_dfi_reset_n";
    group_name[8]  = "phy_dfi_wrdata_en";
    group_name[9]  = "phy_dfi_rddata_en";
    group_name[10] = "phy_ca_code";
    group_name[11] = "phy_cs_code";
    group_name[12] = "phy_wdqs_code";
    group_name[13] = "phy_gate_code";
    group_name[14] = "phy_gate_coarse";
    group_name[15] = "phy_trk_code";
    group_name[16] = "phy_rdq_code";
    group_name[17] = "phy_wdq_code";
    group_name[18] = "phy_hvref_code";
    group_name[19] = "phy_train_dq_oe";
    group_name[20] = "phy_train_dqs";
    group_name[21] = "clk_sp_req";
    group_name[22] = "pready, pslverr or irq";
  end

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
      unknown_groups = {
        $isunknown({pready, pslverr, irq}),
        $isunknown(clk_sp_req),
        $isunknown(phy_train_dqs),
        $isunknown(phy_train_dq_oe),
        $isunknown(phy_hvref_code),
        $isunknown(phy_wdq_code),
        $isunknown(phy_rdq_code),
        $isunknown(phy_trk_code),
        $isunknown(phy_gate_coarse),
        $isunknown(phy_gate_code),
        $isunknown(phy_wdqs_code),
        $isunknown(phy_cs_code),
        $isunknown(phy_ca_code),
        $isunknown(phy_dfi_rddata_en),
        $isunknown(phy_dfi_wrdata_en),
        $isunknown(phy_dfi_reset_n),
        $isunknown(phy_dfi_cke),
        $isunknown(phy_dfi_cs),
        $isunknown(mc_dfi_ctrlupd_ack),
        $isunknown(mc_dfi_phyupd_type),
        $isunknown(mc_dfi_phyupd_req),
        $isunknown(mc_dfi_init_complete),
        $isunknown(mc_dfi_rddata_valid)
      };
      if (|unknown_groups) begin
        unknown = unknown + 1;
        if (unknown <= 10) begin
          for (group = 0; group < GROUPS; group = group + 1) begin
            if (unknown_groups[group]) begin
              $display("ERROR known_chk: unknown control output %0s at %0t", group_name[group],
                       $time);
            end
          end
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
    .phy_dfi_cs          (phy_dfi_cs),
    .phy_dfi_cke         (phy_dfi_cke),
    .phy_dfi_reset_n     (phy_dfi_reset_n),
    .phy_dfi_wrdata_en   (phy_dfi_wrdata_en),
    .phy_dfi_rddata_en   (phy_dfi_rddata_en),
    .phy_ca_code         (phy_ca_code),
    .phy_cs_code         (phy_cs_code),
    .phy_wdqs_code       (phy_wdqs_code),
    .phy_gate_code       (phy_gate_code),
    .phy_gate_coarse     (phy_gate_coarse),
    .phy_trk_code        (phy_trk_code),
    .phy_rdq_code        (phy_rdq_code),
    .phy_wdq_code        (phy_wdq_code),
    .phy_hvref_code      (phy_hvref_code),
    .phy_train_dq_oe     (phy_train_dq_oe),
    .phy_train_dqs       (phy_train_dqs),
    .clk_sp_req          (clk_sp_req),
    .pready              (pready),
    .pslverr             (pslverr),
    .irq                 (irq)
);
