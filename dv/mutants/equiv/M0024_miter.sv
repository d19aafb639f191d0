// Command issue wait miter

module tb_m0024_miter (
    clk,
    rst_n,
    tbl_cur,
    own_state,
    eng_run,
    mc_dfi_init_start,
    mc_cke_last,
    mc_dfi_reset_n,
    phy_dfi_address,
    phy_dfi_cs,
    phy_dfi_rddata,
    phy_dfi_rddata_valid,
    phy_dq_sample,
    ctrl_rd_zero,
    cmd_valid,
    cmd_op,
    cmd_rank,
    cmd_addr,
    cmd_data,
    cmd_ca,
    cmd_wait_idx
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  localparam integer TIMING_BUS_W = PGW_TIMING_ENTRIES * PGW_TBL_W;
  localparam integer RSP_W = 16;

  input wire clk;
  input wire rst_n;
  input wire [TIMING_BUS_W-1:0] tbl_cur;
  input wire [1:0] own_state;
  input wire eng_run;
  input wire mc_dfi_init_start;
  input wire [NUM_RANK-1:0] mc_cke_last;
  input wire mc_dfi_reset_n;
  input wire [PGW_ADDR_W-1:0] phy_dfi_address;
  input wire [PGW_PHASES*NUM_RANK-1:0] phy_dfi_cs;
  input wire [PGW_DATA_W-1:0] phy_dfi_rddata;
  input wire [PGW_PHASES-1:0] phy_dfi_rddata_valid;
  input wire [PGW_DQ_W-1:0] phy_dq_sample;
  input wire ctrl_rd_zero;
  input wire cmd_valid;
  input wire [PGW_OP_W-1:0] cmd_op;
  input wire cmd_rank;
  input wire [5:0] cmd_addr;
  input wire [7:0] cmd_data;
  input wire [PGW_CA_W-1:0] cmd_ca;
  input wire [PGW_TIDX_W-1:0] cmd_wait_idx;

  wire orig_cmd_ready;
  wire orig_rsp_valid;
  wire [RSP_W-1:0] orig_rsp_data;
  wire orig_cmd_idle;
  wire [PGW_ADDR_W-1:0] orig_eng_address;
  wire [PGW_PHASES*NUM_RANK-1:0] orig_eng_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] orig_eng_cke;
  wire orig_eng_reset_n;
  wire [PGW_PHASES-1:0] orig_eng_rddata_en;
  wire orig_blk_rd_busy;
  wire orig_blk_quiet;
  wire mut_cmd_ready;
  wire mut_rsp_valid;
  wire [RSP_W-1:0] mut_rsp_data;
  wire mut_cmd_idle;
  wire [PGW_ADDR_W-1:0] mut_eng_address;
  wire [PGW_PHASES*NUM_RANK-1:0] mut_eng_cs;
  wire [PGW_PHASES*NUM_RANK-1:0] mut_eng_cke;
  wire mut_eng_reset_n;
  wire [PGW_PHASES-1:0] mut_eng_rddata_en;
  wire mut_blk_rd_busy;
  wire mut_blk_quiet;

  // Original unit
  pgw_dfi_cmd #(
      .NUM_RANK(NUM_RANK)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_cur(tbl_cur),
      .own_state(own_state),
      .eng_run(eng_run),
      .mc_dfi_init_start(mc_dfi_init_start),
      .mc_cke_last(mc_cke_last),
      .mc_dfi_reset_n(mc_dfi_reset_n),
      .phy_dfi_address(phy_dfi_address),
      .phy_dfi_cs(phy_dfi_cs),
      .phy_dfi_rddata(phy_dfi_rddata),
      .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
      .phy_dq_sample(phy_dq_sample),
      .ctrl_rd_zero(ctrl_rd_zero),
      .cmd_valid(cmd_valid),
      .cmd_ready(orig_cmd_ready),
      .cmd_op(cmd_op),
      .cmd_rank(cmd_rank),
      .cmd_addr(cmd_addr),
      .cmd_data(cmd_data),
      .cmd_ca(cmd_ca),
      .cmd_wait_idx(cmd_wait_idx),
      .rsp_valid(orig_rsp_valid),
      .rsp_data(orig_rsp_data),
      .cmd_idle(orig_cmd_idle),
      .eng_address(orig_eng_address),
      .eng_cs(orig_eng_cs),
      .eng_cke(orig_eng_cke),
      .eng_reset_n(orig_eng_reset_n),
      .eng_rddata_en(orig_eng_rddata_en),
      .blk_rd_busy(orig_blk_rd_busy),
      .blk_quiet(orig_blk_quiet)
  );

  // Mutant unit
  pgw_dfi_cmd_mut #(
      .NUM_RANK(NUM_RANK)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_cur(tbl_cur),
      .own_state(own_state),
      .eng_run(eng_run),
      .mc_dfi_init_start(mc_dfi_init_start),
      .mc_cke_last(mc_cke_last),
      .mc_dfi_reset_n(mc_dfi_reset_n),
      .phy_dfi_address(phy_dfi_address),
      .phy_dfi_cs(phy_dfi_cs),
      .phy_dfi_rddata(phy_dfi_rddata),
      .phy_dfi_rddata_valid(phy_dfi_rddata_valid),
      .phy_dq_sample(phy_dq_sample),
      .ctrl_rd_zero(ctrl_rd_zero),
      .cmd_valid(cmd_valid),
      .cmd_ready(mut_cmd_ready),
      .cmd_op(cmd_op),
      .cmd_rank(cmd_rank),
      .cmd_addr(cmd_addr),
      .cmd_data(cmd_data),
      .cmd_ca(cmd_ca),
      .cmd_wait_idx(cmd_wait_idx),
      .rsp_valid(mut_rsp_valid),
      .rsp_data(mut_rsp_data),
      .cmd_idle(mut_cmd_idle),
      .eng_address(mut_eng_address),
      .eng_cs(mut_eng_cs),
      .eng_cke(mut_eng_cke),
      .eng_reset_n(mut_eng_reset_n),
      .eng_rddata_en(mut_eng_rddata_en),
      .blk_rd_busy(mut_blk_rd_busy),
      .blk_quiet(mut_blk_quiet)
  );

  // Hold reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @* begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Compare every output in every cycle
  always @* begin
    assert (orig_cmd_ready == mut_cmd_ready);
    assert (orig_rsp_valid == mut_rsp_valid);
    assert (orig_rsp_data == mut_rsp_data);
    assert (orig_cmd_idle == mut_cmd_idle);
    assert (orig_eng_address == mut_eng_address);
    assert (orig_eng_cs == mut_eng_cs);
    assert (orig_eng_cke == mut_eng_cke);
    assert (orig_eng_reset_n == mut_eng_reset_n);
    assert (orig_eng_rddata_en == mut_eng_rddata_en);
    assert (orig_blk_rd_busy == mut_blk_rd_busy);
    assert (orig_blk_quiet == mut_blk_quiet);
  end

endmodule
