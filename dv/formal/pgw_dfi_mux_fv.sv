// DFI register stage proof wrapper

module pgw_dfi_mux_fv (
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
    eng_address,
    eng_cs,
    eng_cke,
    eng_reset_n,
    eng_rddata_en,
    eng_wrdata_en,
    eng_wrdata,
    eng_wrdata_mask,
    phy_dfi_rddata,
    phy_dfi_rddata_dbi,
    phy_dfi_rddata_valid,
    blk_rd_busy
);

  parameter integer NUM_RANK = 1;

  `include "pgw_defs.vh"

  localparam integer CMD_W = PGW_ADDR_W + 2 * PGW_PHASES * NUM_RANK + 1 + 2 * PGW_PHASES;
  localparam integer WR_W = PGW_DATA_W + PGW_MASK_W;
  localparam integer RD_W = PGW_DATA_W + PGW_MASK_W;

  input wire clk;
  input wire rst_n;
  input wire [1:0] own_state;
  input wire [PGW_ADDR_W-1:0] mc_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cke;
  input wire mc_dfi_reset_n;
  input wire [PGW_DATA_W-1:0] mc_dfi_wrdata;
  input wire [PGW_MASK_W-1:0] mc_dfi_wrdata_mask;
  input wire [PGW_PHASES-1:0] mc_dfi_wrdata_en;
  input wire [PGW_PHASES-1:0] mc_dfi_rddata_en;
  input wire [PGW_ADDR_W-1:0] eng_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] eng_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] eng_cke;
  input wire eng_reset_n;
  input wire [PGW_PHASES-1:0] eng_rddata_en;
  input wire [PGW_PHASES-1:0] eng_wrdata_en;
  input wire [PGW_DATA_W-1:0] eng_wrdata;
  input wire [PGW_MASK_W-1:0] eng_wrdata_mask;
  input wire [PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_valid;
  input wire blk_rd_busy;

  wire [PGW_DATA_W-1:0] mc_dfi_rddata;
  wire [PGW_MASK_W-1:0] mc_dfi_rddata_dbi;
  wire [PGW_PHASES-1:0] mc_dfi_rddata_valid;
  wire [PGW_ADDR_W-1:0] phy_dfi_address;
  wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  wire phy_dfi_reset_n;
  wire [PGW_DATA_W-1:0] phy_dfi_wrdata;
  wire [PGW_MASK_W-1:0] phy_dfi_wrdata_mask;
  wire [PGW_PHASES-1:0] phy_dfi_wrdata_en;
  wire [PGW_PHASES-1:0] phy_dfi_rddata_en;
  wire ctrl_rd_zero;

  pgw_dfi_mux #(
      .NUM_RANK(NUM_RANK)
  ) u_dut (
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
      .blk_rd_busy(blk_rd_busy),
      .ctrl_rd_zero(ctrl_rd_zero),
      .eng_wrdata_en(eng_wrdata_en),
      .eng_wrdata(eng_wrdata),
      .eng_wrdata_mask(eng_wrdata_mask)
  );

  // Group the command bus of each side
  wire [CMD_W-1:0] mc_cmd = {
    mc_dfi_address, mc_dfi_cs, mc_dfi_cke, mc_dfi_reset_n, mc_dfi_wrdata_en, mc_dfi_rddata_en
  };
  wire [CMD_W-1:0] eng_cmd = {
    eng_address, eng_cs, eng_cke, eng_reset_n, eng_wrdata_en, eng_rddata_en
  };
  wire [CMD_W-1:0] phy_cmd = {
    phy_dfi_address, phy_dfi_cs, phy_dfi_cke, phy_dfi_reset_n, phy_dfi_wrdata_en, phy_dfi_rddata_en
  };
  wire [WR_W-1:0] mc_wr = {mc_dfi_wrdata, mc_dfi_wrdata_mask};
  wire [WR_W-1:0] eng_wr = {eng_wrdata, eng_wrdata_mask};
  wire [WR_W-1:0] phy_wr = {phy_dfi_wrdata, phy_dfi_wrdata_mask};

  // Hold the previous clock
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg past_mc;
  reg past_blk_rd_busy;
  reg [CMD_W-1:0] past_mc_cmd;
  reg [CMD_W-1:0] past_eng_cmd;
  reg [WR_W-1:0] past_mc_wr;
  reg [WR_W-1:0] past_eng_wr;
  reg [RD_W-1:0] past_phy_rd;
  reg [PGW_PHASES-1:0] past_phy_valid;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    past_mc <= (own_state == PGW_OWN_MC);
    past_blk_rd_busy <= blk_rd_busy;
    past_mc_cmd <= mc_cmd;
    past_eng_cmd <= eng_cmd;
    past_mc_wr <= mc_wr;
    past_eng_wr <= eng_wr;
    past_phy_rd <= {phy_dfi_rddata, phy_dfi_rddata_dbi};
    past_phy_valid <= phy_dfi_rddata_valid;
  end

  wire checked = past_valid && past_rst_n && rst_n;

  // Start in reset
  always @(*) begin
    if (!past_valid) assume (!rst_n);
  end

  // Check the one-clock register stage and its owner
  always @(posedge clk) begin
    if (checked) begin
      a_cmd_mc : assert (!past_mc || (phy_cmd == past_mc_cmd));
      a_cmd_eng : assert (past_mc || (phy_cmd == past_eng_cmd));
      a_wr_mc : assert (!past_mc || (phy_wr == past_mc_wr));
      a_wr_eng : assert (past_mc || (phy_wr == past_eng_wr));
      a_rd_data : assert ({mc_dfi_rddata, mc_dfi_rddata_dbi} == past_phy_rd);
      a_rd_valid_mc :
      assert (!past_mc || past_blk_rd_busy || (mc_dfi_rddata_valid == past_phy_valid));
      a_rd_valid_blk : assert (!past_blk_rd_busy || (mc_dfi_rddata_valid == '0));
    end
  end

  // Count the controller's read phases that the PHY has not returned
  localparam integer CTRL_W = 9;
  localparam [CTRL_W-1:0] CTRL_MAX = 9'd255;

  function automatic [2:0] phases;
    input [PGW_PHASES-1:0] bits;
    phases = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
  endfunction

  reg [CTRL_W-1:0] ctrl_owed;
  reg past_ctrl_open;

  wire [CTRL_W-1:0] ctrl_issued = (past_valid && past_rst_n && past_mc) ? {6'd0, phases(
      phy_dfi_rddata_en
  )} : '0;
  wire [CTRL_W-1:0] ctrl_open = ctrl_owed + ctrl_issued;
  wire [CTRL_W-1:0] ctrl_returned = blk_rd_busy ? '0 : {6'd0, phases(phy_dfi_rddata_valid)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_owed <= '0;
    end else begin
      ctrl_owed <= ctrl_open - ctrl_returned;
    end
  end

  always @(posedge clk) begin
    past_ctrl_open <= (ctrl_open != '0);
  end

`ifdef PGW_FV_READS
  // Return only reads in flight, and keep the count small
  always @(*) begin
    if (rst_n) assume (ctrl_returned <= ctrl_open);
    if (ctrl_open > CTRL_MAX - 9'd8) assume (mc_dfi_rddata_en == '0);
  end

  // Give the controller each of its returns once and nothing else
  always @(posedge clk) begin
    if (checked) begin
      a_rd_owed :
      assert (!past_ctrl_open || past_blk_rd_busy || (mc_dfi_rddata_valid == past_phy_valid));
      a_rd_not_owed : assert (past_mc || past_ctrl_open || (mc_dfi_rddata_valid == '0));
      a_rd_none_extra : assert ((mc_dfi_rddata_valid & ~past_phy_valid) == '0);
    end
  end

  // Relate the stage's own count to the tracked one
  always @(posedge clk) begin
    if (checked) begin
      l_issue_flag : assert (u_dut.rd_en_mc_q == past_mc);
      l_count : assert ({3'd0, u_dut.ctrl_rd_q} == {3'd0, ctrl_owed} + {12'd0, u_dut.rd_ret_q});
      l_zero : assert (u_dut.ctrl_rd_zero_q == (ctrl_open == '0));
    end
  end
`endif

  // Check the reset values at the PHY
  always @(*) begin
    if (!rst_n) begin
      a_rst_idle :
      assert ((phy_dfi_cs == '0) && (phy_dfi_cke == '0) && !phy_dfi_reset_n &&
          (phy_dfi_wrdata_en == '0) && (phy_dfi_rddata_en == '0) && (mc_dfi_rddata_valid == '0));
    end
  end

endmodule
