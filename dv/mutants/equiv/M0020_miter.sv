// Result store mask miter

module tb_m0020_miter (
    clk,
    rst_n,
    csr_table,
    store_go_write,
    store_go_restore,
    store_sp,
    store_stop,
    store_edge,
    cmd_ready,
    dly_req_ready,
    dly_rsp_valid,
    dly_rd_data,
    res_ready,
    res_rvalid,
    res_rdata
);

  parameter integer NUM_RANK = 2;

  `include "pgw_defs.vh"
  `include "pgw_table.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGW_TBL_BUS_W-1:0] csr_table;
  input wire store_go_write;
  input wire store_go_restore;
  input wire store_sp;
  input wire store_stop;
  input wire [NUM_RANK*32-1:0] store_edge;
  input wire cmd_ready;
  input wire dly_req_ready;
  input wire dly_rsp_valid;
  input wire [PGW_TAP_W-1:0] dly_rd_data;
  input wire res_ready;
  input wire res_rvalid;
  input wire [15:0] res_rdata;

  wire orig_store_busy;
  wire orig_store_cmd_valid;
  wire [PGW_OP_W-1:0] orig_store_cmd_op;
  wire orig_store_cmd_rank;
  wire [5:0] orig_store_cmd_addr;
  wire [7:0] orig_store_cmd_data;
  wire orig_store_dly_valid;
  wire [PGW_DLY_OP_W-1:0] orig_store_dly_op;
  wire orig_store_dly_rank;
  wire [PGW_GRP_W-1:0] orig_store_dly_group;
  wire [PGW_LANES-1:0] orig_store_dly_mask;
  wire [PGW_LANE_CODES_W-1:0] orig_store_dly_codes;
  wire orig_seq_dly_rd_rank;
  wire [PGW_SLOT_W-1:0] orig_seq_dly_rd_slot;
  wire orig_seq_res_valid;
  wire orig_seq_res_we;
  wire [7:0] orig_seq_res_addr;
  wire [15:0] orig_seq_res_wdata;
  wire mut_store_busy;
  wire mut_store_cmd_valid;
  wire [PGW_OP_W-1:0] mut_store_cmd_op;
  wire mut_store_cmd_rank;
  wire [5:0] mut_store_cmd_addr;
  wire [7:0] mut_store_cmd_data;
  wire mut_store_dly_valid;
  wire [PGW_DLY_OP_W-1:0] mut_store_dly_op;
  wire mut_store_dly_rank;
  wire [PGW_GRP_W-1:0] mut_store_dly_group;
  wire [PGW_LANES-1:0] mut_store_dly_mask;
  wire [PGW_LANE_CODES_W-1:0] mut_store_dly_codes;
  wire mut_seq_dly_rd_rank;
  wire [PGW_SLOT_W-1:0] mut_seq_dly_rd_slot;
  wire mut_seq_res_valid;
  wire mut_seq_res_we;
  wire [7:0] mut_seq_res_addr;
  wire [15:0] mut_seq_res_wdata;

  // Original unit
  pgw_seq_res #(
      .NUM_RANK(NUM_RANK)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .store_go_write(store_go_write),
      .store_go_restore(store_go_restore),
      .store_sp(store_sp),
      .store_stop(store_stop),
      .store_edge(store_edge),
      .store_busy(orig_store_busy),
      .store_cmd_valid(orig_store_cmd_valid),
      .cmd_ready(cmd_ready),
      .store_cmd_op(orig_store_cmd_op),
      .store_cmd_rank(orig_store_cmd_rank),
      .store_cmd_addr(orig_store_cmd_addr),
      .store_cmd_data(orig_store_cmd_data),
      .store_dly_valid(orig_store_dly_valid),
      .dly_req_ready(dly_req_ready),
      .store_dly_op(orig_store_dly_op),
      .store_dly_rank(orig_store_dly_rank),
      .store_dly_group(orig_store_dly_group),
      .store_dly_mask(orig_store_dly_mask),
      .store_dly_codes(orig_store_dly_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .seq_dly_rd_rank(orig_seq_dly_rd_rank),
      .seq_dly_rd_slot(orig_seq_dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .seq_res_valid(orig_seq_res_valid),
      .res_ready(res_ready),
      .seq_res_we(orig_seq_res_we),
      .seq_res_addr(orig_seq_res_addr),
      .seq_res_wdata(orig_seq_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata)
  );

  // Mutant unit
  pgw_seq_res_mut #(
      .NUM_RANK(NUM_RANK)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_table(csr_table),
      .store_go_write(store_go_write),
      .store_go_restore(store_go_restore),
      .store_sp(store_sp),
      .store_stop(store_stop),
      .store_edge(store_edge),
      .store_busy(mut_store_busy),
      .store_cmd_valid(mut_store_cmd_valid),
      .cmd_ready(cmd_ready),
      .store_cmd_op(mut_store_cmd_op),
      .store_cmd_rank(mut_store_cmd_rank),
      .store_cmd_addr(mut_store_cmd_addr),
      .store_cmd_data(mut_store_cmd_data),
      .store_dly_valid(mut_store_dly_valid),
      .dly_req_ready(dly_req_ready),
      .store_dly_op(mut_store_dly_op),
      .store_dly_rank(mut_store_dly_rank),
      .store_dly_group(mut_store_dly_group),
      .store_dly_mask(mut_store_dly_mask),
      .store_dly_codes(mut_store_dly_codes),
      .dly_rsp_valid(dly_rsp_valid),
      .seq_dly_rd_rank(mut_seq_dly_rd_rank),
      .seq_dly_rd_slot(mut_seq_dly_rd_slot),
      .dly_rd_data(dly_rd_data),
      .seq_res_valid(mut_seq_res_valid),
      .res_ready(res_ready),
      .seq_res_we(mut_seq_res_we),
      .seq_res_addr(mut_seq_res_addr),
      .seq_res_wdata(mut_seq_res_wdata),
      .res_rvalid(res_rvalid),
      .res_rdata(res_rdata)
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
    assert (orig_store_busy == mut_store_busy);
    assert (orig_store_cmd_valid == mut_store_cmd_valid);
    assert (orig_store_cmd_op == mut_store_cmd_op);
    assert (orig_store_cmd_rank == mut_store_cmd_rank);
    assert (orig_store_cmd_addr == mut_store_cmd_addr);
    assert (orig_store_cmd_data == mut_store_cmd_data);
    assert (orig_store_dly_valid == mut_store_dly_valid);
    assert (orig_store_dly_op == mut_store_dly_op);
    assert (orig_store_dly_rank == mut_store_dly_rank);
    assert (orig_store_dly_group == mut_store_dly_group);
    assert (orig_store_dly_mask == mut_store_dly_mask);
    assert (orig_store_dly_codes == mut_store_dly_codes);
    assert (orig_seq_dly_rd_rank == mut_seq_dly_rd_rank);
    assert (orig_seq_dly_rd_slot == mut_seq_dly_rd_slot);
    assert (orig_seq_res_valid == mut_seq_res_valid);
    assert (orig_seq_res_we == mut_seq_res_we);
    assert (orig_seq_res_addr == mut_seq_res_addr);
    assert (orig_seq_res_wdata == mut_seq_res_wdata);
  end

endmodule
