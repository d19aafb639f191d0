// Switch-safe report proof wrapper

module pgw_dfi_fv (
    clk,
    rst_n,
    csr_table_valid,
    csr_table,
    csr_blackout_limit,
    mc_dfi_address,
    mc_dfi_cs,
    mc_dfi_cke,
    mc_dfi_reset_n,
    mc_dfi_wrdata,
    mc_dfi_wrdata_mask,
    mc_dfi_wrdata_en,
    mc_dfi_rddata_en,
    mc_dfi_init_start,
    mc_dfi_frequency,
    mc_dfi_phyupd_ack,
    mc_dfi_ctrlupd_req,
    phy_dfi_rddata,
    phy_dfi_rddata_dbi,
    phy_dfi_rddata_valid,
    phy_dq_sample,
    seq_init_done,
    cmd_valid,
    cmd_op,
    cmd_rank,
    cmd_addr,
    cmd_data,
    cmd_ca,
    cmd_wait_idx,
    upd_req,
    upd_grant,
    upd_done,
    csr_backoff,
    upd_len,
    clk_sp,
    clk_sw_busy,
    seq_held,
    cmd_wrdata
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;
  input wire csr_table_valid;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire [7:0] csr_blackout_limit;
  input wire [PGW_ADDR_W-1:0] mc_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cs;
  input wire [PGW_PHASES*NUM_RANK-1:0] mc_dfi_cke;
  input wire mc_dfi_reset_n;
  input wire [PGW_DATA_W-1:0] mc_dfi_wrdata;
  input wire [PGW_MASK_W-1:0] mc_dfi_wrdata_mask;
  input wire [PGW_PHASES-1:0] mc_dfi_wrdata_en;
  input wire [PGW_PHASES-1:0] mc_dfi_rddata_en;
  input wire mc_dfi_init_start;
  input wire mc_dfi_frequency;
  input wire mc_dfi_phyupd_ack;
  input wire mc_dfi_ctrlupd_req;
  input wire [PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [PGW_MASK_W-1:0] phy_dfi_rddata_dbi;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_valid;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;
  input wire seq_init_done;
  input wire cmd_valid;
  input wire [PGW_OP_W-1:0] cmd_op;
  input wire cmd_rank;
  input wire [5:0] cmd_addr;
  input wire [7:0] cmd_data;
  input wire [PGW_CA_W-1:0] cmd_ca;
  input wire [PGW_TIDX_W-1:0] cmd_wait_idx;
  input wire upd_req;
  input wire upd_grant;
  input wire upd_done;
  input wire [15:0] csr_backoff;
  input wire [7:0] upd_len;
  input wire clk_sp;
  input wire clk_sw_busy;
  input wire seq_held;
  input wire [2*PGW_BEATS*PGW_LANES-1:0] cmd_wrdata;

  wire [PGW_DATA_W-1:0] mc_dfi_rddata;
  wire [PGW_MASK_W-1:0] mc_dfi_rddata_dbi;
  wire [PGW_PHASES-1:0] mc_dfi_rddata_valid;
  wire mc_dfi_init_complete;
  wire mc_dfi_phyupd_req;
  wire [1:0] mc_dfi_phyupd_type;
  wire mc_dfi_ctrlupd_ack;
  wire [PGW_ADDR_W-1:0] phy_dfi_address;
  wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cke;
  wire phy_dfi_reset_n;
  wire [PGW_DATA_W-1:0] phy_dfi_wrdata;
  wire [PGW_MASK_W-1:0] phy_dfi_wrdata_mask;
  wire [PGW_PHASES-1:0] phy_dfi_wrdata_en;
  wire [PGW_PHASES-1:0] phy_dfi_rddata_en;
  wire dfi_init_req;
  wire dfi_init_sp;
  wire dfi_init_restart;
  wire [1:0] dfi_own_state;
  wire cmd_ready;
  wire rsp_valid;
  wire [15:0] rsp_data;
  wire dfi_cmd_idle;
  wire dfi_upd_open;
  wire dfi_proto_err;
  wire [7:0] dfi_blk_max;
  wire dfi_blk_over;
  wire [15:0] dfi_blk_count;
  wire dfi_upd_req;
  wire dfi_upd_go;
  wire [31:0] dfi_upd_stat;
  wire dfi_sw_safe;
  wire dfi_rd_trial_valid;
  wire [PGW_BEATS*PGW_LANES-1:0] dfi_rd_trial_data;

  pgw_dfi #(
      .NUM_RANK(NUM_RANK)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table_valid(csr_table_valid),
      .csr_table(csr_table),
      .csr_blackout_limit(csr_blackout_limit),
      .mc_dfi_address(mc_dfi_address),
      .mc_dfi_cs(mc_dfi_cs),
      .mc_dfi_cke(mc_dfi_cke),
      .mc_dfi_reset_n(mc_dfi_reset_n),
      .mc_dfi_wrdata(mc_dfi_wrdata),
      .mc_dfi_wrdata_mask(mc_dfi_wrdata_mask),
      .mc_dfi_wrdata_en(mc_dfi_wrdata_en),
      .mc_dfi_rddata_en(mc_dfi_rddata_en),
      .mc_dfi_init_start(mc_dfi_init_start),
      .mc_dfi_frequency(mc_dfi_frequency),
      .mc_dfi_phyupd_ack(mc_dfi_phyupd_ack),
      .mc_dfi_ctrlupd_req(mc_dfi_ctrlupd_req),
      .phy_dfi_rddata(phy_dfi_rddata),
      .phy_dfi_rddata_dbi(phy_dfi_rddata_dbi),
      .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
      .phy_dq_sample(phy_dq_sample),
      .seq_init_done(seq_init_done),
      .cmd_valid(cmd_valid),
      .cmd_op(cmd_op),
      .cmd_rank(cmd_rank),
      .cmd_addr(cmd_addr),
      .cmd_data(cmd_data),
      .cmd_ca(cmd_ca),
      .cmd_wait_idx(cmd_wait_idx),
      .upd_req(upd_req),
      .upd_grant(upd_grant),
      .upd_done(upd_done),
      .csr_backoff(csr_backoff),
      .upd_len(upd_len),
      .clk_sp(clk_sp),
      .clk_sw_busy(clk_sw_busy),
      .seq_held(seq_held),
      .cmd_wrdata(cmd_wrdata),
      .mc_dfi_rddata(mc_dfi_rddata),
      .mc_dfi_rddata_dbi(mc_dfi_rddata_dbi),
      .mc_dfi_rddata_valid(mc_dfi_rddata_valid),
      .mc_dfi_init_complete(mc_dfi_init_complete),
      .mc_dfi_phyupd_req(mc_dfi_phyupd_req),
      .mc_dfi_phyupd_type(mc_dfi_phyupd_type),
      .mc_dfi_ctrlupd_ack(mc_dfi_ctrlupd_ack),
      .phy_dfi_address(phy_dfi_address),
      .phy_dfi_cs(phy_dfi_cs),
      .phy_dfi_cke(phy_dfi_cke),
      .phy_dfi_reset_n(phy_dfi_reset_n),
      .phy_dfi_wrdata(phy_dfi_wrdata),
      .phy_dfi_wrdata_mask(phy_dfi_wrdata_mask),
      .phy_dfi_wrdata_en(phy_dfi_wrdata_en),
      .phy_dfi_rddata_en(phy_dfi_rddata_en),
      .dfi_init_req(dfi_init_req),
      .dfi_init_sp(dfi_init_sp),
      .dfi_init_restart(dfi_init_restart),
      .dfi_own_state(dfi_own_state),
      .cmd_ready(cmd_ready),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .dfi_cmd_idle(dfi_cmd_idle),
      .dfi_upd_open(dfi_upd_open),
      .dfi_proto_err(dfi_proto_err),
      .dfi_blk_max(dfi_blk_max),
      .dfi_blk_over(dfi_blk_over),
      .dfi_blk_count(dfi_blk_count),
      .dfi_upd_req(dfi_upd_req),
      .dfi_upd_go(dfi_upd_go),
      .dfi_upd_stat(dfi_upd_stat),
      .dfi_sw_safe(dfi_sw_safe),
      .dfi_rd_trial_valid(dfi_rd_trial_valid),
      .dfi_rd_trial_data(dfi_rd_trial_data)
  );

  // Hold the previous clock
  reg past_valid = 1'b0;
  reg past_rst_n;
  reg past_busy;
  reg [1:0] past_own;
  reg [1:0] past2_own;
  reg [PGW_PHASES*NUM_RANK-1:0] past_cke;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
    past_busy  <= clk_sw_busy;
    past_own   <= dfi_own_state;
    past2_own  <= past_own;
    past_cke   <= phy_dfi_cke;
  end

  wire checked = past_valid && past_rst_n && rst_n;

  always @(*) begin
    if (!past_valid) assume (!rst_n);
  end

  // Leave out the reset hold
  // A hold is entered only after the engine has taken its RST_LO, which a free
  // sequencer input cannot promise, so the hold is assumed off here.
  always @(*) begin
    assume (!seq_held);
  end

`ifdef PGW_FV_SAFE
  // Report a safe switch only with every CKE low or the devices in reset
  always @(posedge clk) begin
    if (rst_n) begin
      a_safe_cke : assert (!dfi_sw_safe || !phy_dfi_reset_n || (phy_dfi_cke == '0));
    end
  end

`else
  // Raise no CKE in INIT while a switch is in flight
  // The first INIT clock after MC still shows the controller's CKE, so the check
  // starts one clock later.
  wire settled_init = (dfi_own_state == PGW_OWN_INIT) && (past_own == PGW_OWN_INIT) && (past2_own == PGW_OWN_INIT);

  always @(posedge clk) begin
    if (checked) begin
      a_busy_cke :
      assert (!clk_sw_busy || !past_busy || !settled_init || !phy_dfi_reset_n || ((phy_dfi_cke & ~past_cke) == '0));
    end
  end
`endif

endmodule
